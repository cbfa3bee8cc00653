#!/usr/bin/env python3
"""Synthesis and timing summary"""

import re
import sys
from pathlib import Path

MEMORY_LIMIT_TEXT = "exceeds SYNTH_MEMORY_MAX_BITS"
PATH_LINE = re.compile(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s+[v^]\s+(\S+)/(\S+)\s+\((\S+)\)")
SEQUENTIAL_CELL = re.compile(r"^(DFF|DHL|DLL|SDF|ICG|fakeregfile|fakeram)")
SUMMARY_KEYS = ("setup_wc_ps", "hold_bc_ps", "setup_bc_ps", "hold_wc_ps", "internal_wc_ps")
SUMMARY_LINE = re.compile(r"^(" + "|".join(SUMMARY_KEYS) + r") (-?\d+(?:\.\d+)?)$")
HIERARCHY_HEADER = "=== design hierarchy ==="


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    return path.read_text()


def refused_memories(log_text):
    # Collect the memory table rows above the limit
    rows = []
    limit = 4096
    match = re.search(r"SYNTH_MEMORY_MAX_BITS: (\d+)", log_text)
    if match:
        limit = int(match.group(1))
    for line in log_text.splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) == 5 and fields[0].isdigit() and fields[1].isdigit():
            if int(fields[0]) * int(fields[1]) > limit:
                rows.append(f"{fields[0]}x{fields[1]} in {fields[3]}")
    return rows


def read_summary(text):
    # Accept only the slack lines, each once
    values = {}
    for line in text.splitlines():
        match = SUMMARY_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in sta_summary.txt: {line!r}")
        if match.group(1) in values:
            raise ReportError(f"repeated {match.group(1)} in sta_summary.txt")
        values[match.group(1)] = float(match.group(2))
    for key in SUMMARY_KEYS:
        if key not in values:
            raise ReportError(f"no {key} in sta_summary.txt")
    return values


def read_stat(text, design):
    # A hierarchical netlist lists each kept module, then the whole design
    if HIERARCHY_HEADER in text:
        text = text.split(HIERARCHY_HEADER, 1)[1]
        area = re.search(r"^\s*Chip area for top module '\\" + re.escape(design) + r"': ([\d.]+)",
                         text, re.M)
    else:
        area = re.search(r"^\s*Chip area for module '\\" + re.escape(design) + r"': ([\d.]+)",
                         text, re.M)
    cells = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", text, re.M)
    if not (cells and area):
        raise ReportError("no cell count or area in synth_stat.txt")
    return int(cells.group(1)), float(area.group(1))


def worst_path(report_text, name):
    # Take the start, end and combinational cells of the worst path
    start = re.search(r"^Startpoint: (\S+)", report_text, re.M)
    end = re.search(r"^Endpoint: (\S+)", report_text, re.M)
    if not (start and end and "data arrival time" in report_text):
        raise ReportError(f"no path in {name}")
    levels = 0
    for line in report_text.splitlines():
        match = PATH_LINE.match(line)
        if match and not SEQUENTIAL_CELL.match(match.group(3)):
            levels += 1
        if "data arrival time" in line:
            break
    return start.group(1), end.group(1), levels


def summarize(work, build, unit):
    name = f"rim_{build}_{unit}"
    reports = work / "reports" / "asap7" / name / "base"
    logs = work / "logs" / "asap7" / name / "base"
    row = {"name": f"rim_{unit}", "build": build}

    # Check how synthesis ended
    synth_log = read_text(logs / "1_2_yosys.log") if (logs / "1_2_yosys.log").is_file() else ""
    if MEMORY_LIMIT_TEXT in synth_log:
        row["status"] = "refused: " + ", ".join(refused_memories(synth_log))
        return row
    try:
        row["cells"], row["area"] = read_stat(read_text(reports / "synth_stat.txt"), row["name"])

        # Read the timing of both corners
        row.update(read_summary(read_text(reports / "sta_summary.txt")))
        row["start"], row["end"], row["levels"] = worst_path(
            read_text(reports / "sta_setup.txt"), "sta_setup.txt")
        worst_path(read_text(reports / "sta_hold.txt"), "sta_hold.txt")
        row["commit"] = read_text(reports / "rtl_commit.txt").strip() or "unknown"
    except ReportError as error:
        row["status"] = str(error)
        return row

    met = row["setup_wc_ps"] >= 0 and row["hold_bc_ps"] >= 0
    row["status"] = "met" if met else "missed"
    return row


def main():
    work = Path(sys.argv[1])
    split = sys.argv.index("--")
    builds = sys.argv[2:split]
    units = sys.argv[split + 1:]
    runs = len(builds) * len(units)

    print(f"report: {runs} runs in {work}")
    header = (f"{'unit':<12} {'build':<6} {'cells':>8} {'area um2':>10} {'setup ps':>9} "
              f"{'hold ps':>8} {'reg-reg ps':>10} {'levels':>6}  {'commit':<14} result")
    print(header)
    print("-" * len(header))
    failed = 0
    for build in builds:
        for unit in units:
            row = summarize(work, build, unit)
            if row["status"] in ("met", "missed"):
                print(f"{row['name']:<12} {row['build']:<6} {row['cells']:>8} {row['area']:>10.1f} "
                      f"{row['setup_wc_ps']:>9.1f} {row['hold_bc_ps']:>8.1f} "
                      f"{row['internal_wc_ps']:>10.1f} {row['levels']:>6}  {row['commit']:<14} "
                      f"{row['status']}")
                print(f"{'':<12} worst setup path {row['start']} -> {row['end']}")
            else:
                print(f"{row['name']:<12} {row['build']:<6} {'-':>8} {'-':>10} {'-':>9} {'-':>8} "
                      f"{'-':>10} {'-':>6}  {'-':<14} {row['status']}")
            if row["status"] != "met":
                failed += 1

    print(f"report: {failed} of {runs} runs failed or missed timing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
