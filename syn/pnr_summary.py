#!/usr/bin/env python3
"""Layout summary"""

import argparse
import json
import re
import sys
from pathlib import Path

SLACK_KEYS = ("setup_wc_ps", "hold_wc_ps", "setup_bc_ps", "hold_bc_ps")
COUNT_KEYS = ("unrouted_nets",)
SUMMARY_LINE = re.compile(r"^([a-z_]+) (-?\d+(?:\.\d+)?)$")
FLOW_METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
    "drc": "detailedroute__route__drc_errors",
}
FINAL_STEP = "6_report"
STEP_NAMES = {
    "1": "synthesis",
    "2": "floorplan",
    "3": "placement",
    "4": "clock tree synthesis",
    "5_1": "global routing",
    "5_2": "detailed routing",
    "5_3": "filler cells",
    "6": "final report",
}
FLOW_FAILURE = re.compile(r"Error \d+|Killed|\[ERROR|out of memory", re.IGNORECASE)
COLUMNS = ("unit", "build", "RTL commit", "cells", "macros", "area (um2)", "utilization", "setup WC (ps)", "hold WC (ps)",
           "setup BC (ps)", "hold BC (ps)", "unrouted nets", "DRC", "result")


class ReportError(Exception):
    pass


def step_name(step):
    # Name a flow step by its stage
    prefix = step.split("_")
    return STEP_NAMES.get("_".join(prefix[:2]), STEP_NAMES.get(prefix[0], step))


def step_order(step):
    numbers = re.match(r"(\d+)_(\d+)?", step)
    return (int(numbers.group(1)), int(numbers.group(2) or 0), step) if numbers else (99, 0, step)


def check_finished(logs, flow_log):
    # Say where a run that has no final report stopped
    # The flow renames a step's .tmp.log when the step ends, so a step left
    # with one was stopped or is still running.
    if (logs / f"{FINAL_STEP}.log").is_file():
        return
    finished = sorted((path.name.removesuffix(".log") for path in logs.glob("*.log")
                       if not path.name.endswith(".tmp.log")), key=step_order)
    started = sorted((path.name.removesuffix(".tmp.log") for path in logs.glob("*.tmp.log")),
                     key=step_order)
    if not finished and not started:
        raise ReportError(f"no flow logs in {logs}")
    where = []
    if started:
        where.append(f"stopped in {started[-1]} ({step_name(started[-1])}) or still running there")
    if finished:
        where.append(f"last finished step {finished[-1]} ({step_name(finished[-1])})")
    if flow_log.is_file():
        failures = [line.strip() for line in flow_log.read_text(errors="replace").splitlines()
                    if FLOW_FAILURE.search(line)]
        if failures:
            where.append(f"flow log: {failures[-1][:120]}")
    raise ReportError("run not finished, " + ", ".join(where))


def read_metrics(logs):
    # Merge the metrics of every flow step
    paths = sorted(logs.glob("*.json"))
    if not paths:
        raise ReportError(f"no flow metrics in {logs}")
    metrics = {}
    for path in paths:
        try:
            metrics.update(json.loads(path.read_text()))
        except json.JSONDecodeError as error:
            raise ReportError(f"unparsed {path.name}: {error}") from error
    values = {}
    for name, key in FLOW_METRICS.items():
        if key not in metrics:
            raise ReportError(f"no {key} in the flow metrics")
        values[name] = float(metrics[key])
    return values


def read_summary(path):
    # Accept only the known lines, each exactly once
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    values = {}
    for line in path.read_text().splitlines():
        match = SUMMARY_LINE.match(line)
        if not match or match.group(1) not in SLACK_KEYS + COUNT_KEYS:
            raise ReportError(f"unparsed line in {path.name}: {line!r}")
        if match.group(1) in values:
            raise ReportError(f"repeated {match.group(1)} in {path.name}")
        values[match.group(1)] = float(match.group(2))
    for key in SLACK_KEYS + COUNT_KEYS:
        if key not in values:
            raise ReportError(f"no {key} in {path.name}")
    return values


def read_commit(path):
    # Expect one commit name, as make pnr writes it
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    lines = path.read_text().split()
    if len(lines) != 1 or not re.fullmatch(r"[0-9a-f]{7,40}(-dirty)?|unknown", lines[0]):
        raise ReportError(f"unparsed {path.name}: {path.read_text()!r}")
    return lines[0]


def unit_row(root, build, unit, row):
    name = f"rim_{build}_{unit}"
    reports = root / "reports" / "asap7" / name / "base"
    logs = root / "logs" / "asap7" / name / "base"
    if not logs.is_dir():
        raise ReportError(f"no layout run in {root}")
    commit = read_commit(reports / "rtl_commit.txt")
    row[2] = commit
    check_finished(logs, root / f"{name}.log")
    metrics = read_metrics(logs)
    summary = read_summary(reports / "pnr_summary.txt")

    # Name every criterion that the run misses
    misses = [key.removesuffix("_ps") for key in SLACK_KEYS if summary[key] < 0]
    if summary["unrouted_nets"] > 0:
        misses.append("unrouted nets")
    if metrics["drc"] > 0:
        misses.append("DRC")
    result = "pass" if not misses else "miss: " + ", ".join(misses)
    values = [f"{metrics['cells']:,.0f}", f"{metrics['macros']:.0f}", f"{metrics['area']:,.0f}",
              f"{metrics['utilization'] * 100:.0f}%"]
    values += [f"{summary[key]:,.1f}" for key in SLACK_KEYS]
    values += [f"{summary['unrouted_nets']:.0f}", f"{metrics['drc']:.0f}", result]
    row[3:] = values
    return not misses


def main():
    parser = argparse.ArgumentParser(description="Print the layout table of make pnr")
    parser.add_argument("root", type=Path, help="layout folder")
    parser.add_argument("build", help="build of the runs (small, large or reduced)")
    parser.add_argument("units", nargs="+", help="unit names without the rim_ prefix")
    args = parser.parse_args()
    rows = []
    failed = False
    for unit in args.units:
        print(f"pnr_summary: reading rim_{unit}, {args.build} build")
        row = [f"rim_{unit}", args.build] + [""] * (len(COLUMNS) - 2)
        try:
            passed = unit_row(args.root, args.build, unit, row)
        except ReportError as error:
            row[-1], passed = f"error: {error}", False
        rows.append(row)
        failed |= not passed

    # Print the table
    widths = [max(len(str(row[i])) for row in rows + [list(COLUMNS)]) for i in range(len(COLUMNS))]
    for row in [list(COLUMNS)] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"pnr_summary: {'a run missed or could not be read' if failed else 'every run passes'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
