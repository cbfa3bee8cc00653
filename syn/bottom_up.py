#!/usr/bin/env python3
"""Bottom-up timing of rim_top"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parent / "sta_bottom_up.tcl"
RESET_SCRIPT = Path(__file__).resolve().parent / "sta_reset_release.tcl"
INSTANCE_PARAMETERS = re.compile(r"^(  rim_[a-z_]+) #\(\n(?:    \.\w+\([^()\n]*\),?\n)*  \)", re.M)
PROGRESS_LINE = re.compile(r"^bottom-up: ")
RESET_PROGRESS_LINE = re.compile(r"^reset-release: ")
RESET_LINE = re.compile(r"^(reset_(?:recovery_wc|removal_bc|budget_max_wc|budget_min_bc)) "
                        r"(-?\d+(?:\.\d+)?) (\S+) (\S+)$")
RESET_KEYS = ("reset_recovery_wc", "reset_removal_bc", "reset_budget_max_wc", "reset_budget_min_bc")
PATH_LINE = re.compile(r"^(whole|between|inside)_(\w+)_(setup|hold)_(wc|bc) (-?\d+(?:\.\d+)?) (\S+) (\S+)$")
WHOLE_LINE = re.compile(r"^whole_(setup|hold|internal)_(wc|bc) (-?\d+(?:\.\d+)?) (\S+) (\S+)$")
CELLS_LINE = re.compile(r"^cells_(\w+) (\d+)$")
WHOLE_KEYS = ("whole_setup_wc", "whole_hold_bc", "whole_setup_bc", "whole_hold_wc", "whole_internal_wc")


class BottomUpError(Exception):
    pass


def reports_of(netlist):
    # Find the reports folder of a flow result
    parts = list(netlist.parts)
    if "results" not in parts:
        raise BottomUpError(f"{netlist} is not in a results folder of the flow")
    parts[len(parts) - 1 - parts[::-1].index("results")] = "reports"
    return Path(*parts).parent


def read_commit(netlist):
    commit_file = reports_of(netlist) / "rtl_commit.txt"
    if not commit_file.is_file():
        raise BottomUpError(f"no rtl_commit.txt beside {netlist.name} of {netlist.parent.parent.name}")
    commit = commit_file.read_text().strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}", commit):
        raise BottomUpError(f"{netlist.parent.parent.name} read RTL {commit!r}, not a clean commit")
    return commit


def git_text(commit, path):
    result = subprocess.run(["git", "show", f"{commit}:{path}"], capture_output=True, text=True)
    if result.returncode != 0:
        raise BottomUpError(f"cannot read {path} at {commit}: {result.stderr.strip()}")
    return result.stdout


def git_files(commit, folder):
    result = subprocess.run(["git", "ls-tree", "-r", "--name-only", commit, "--", folder],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise BottomUpError(f"cannot list {folder} at {commit}: {result.stderr.strip()}")
    return [name for name in result.stdout.split() if name.endswith((".sv", ".v"))]


def unit_sources(commit, unit):
    # List the sources that the unit's netlist can read
    # The unit's own folder, and each common module or package whose name
    # appears in a source already listed, found again until nothing is added.
    # File lists are left out, because a line added for another module does
    # not change the unit's netlist.
    sources = git_files(commit, f"rtl/{unit}")
    texts = [git_text(commit, name) for name in sources]
    common = {Path(name).stem: name for name in git_files(commit, "rtl/common")}
    added = True
    while added:
        added = False
        for stem, name in sorted(common.items()):
            if name in sources:
                continue
            if any(re.search(rf"\b{stem}\b", text) for text in texts):
                sources.append(name)
                texts.append(git_text(commit, name))
                added = True
    return sorted(sources)


def same_rtl(glue_commit, unit_commit, unit, build):
    # Compare only what the unit's netlist reads
    # A unit run reads the build's file list, but its netlist elaborates only
    # rim_<unit>, which uses modules and packages of its own folder, of
    # rtl/common and of rtl/cfg and of no other unit, so a unit whose RTL is
    # unchanged need not be synthesized again.
    sources = unit_sources(glue_commit, unit)
    if sources != unit_sources(unit_commit, unit):
        return False
    paths = sources + ["rtl/cfg", f"rtl/rim_{build}.f"]
    result = subprocess.run(["git", "diff", "--quiet", glue_commit, unit_commit, "--", *paths],
                            capture_output=True)
    if result.returncode == 1:
        return False
    if result.returncode != 0:
        raise BottomUpError(f"cannot compare the RTL of {glue_commit} and {unit_commit}: "
                            f"{result.stderr.decode().strip()}")
    return True


def run_sta(script, environment, log_path, progress):
    # Pass progress lines through and stop at the first other line
    unparsed = []
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sta", "-exit", "-no_init", "-no_splash", str(script)],
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   env=environment)
        for line in process.stdout:
            log.write(line)
            line = line.rstrip("\n")
            if progress.match(line):
                print(line, flush=True)
                continue

            # Stop at the first line that is not progress, such as a link warning
            print("    " + line, flush=True)
            unparsed.append(line)
            process.terminate()
        status = process.wait()
    if status != 0 or unparsed:
        first = unparsed[0] if unparsed else f"exit {status}"
        raise BottomUpError(f"OpenSTA stopped or printed an unparsed line in {script.name}: {first!r}")


def parse_reset_summary(text):
    # Accept only the four release lines, each once
    values = {}
    for line in text.splitlines():
        match = RESET_LINE.match(line)
        if not match:
            raise BottomUpError(f"unparsed line in reset_release_summary.txt: {line!r}")
        if match.group(1) in values:
            raise BottomUpError(f"repeated {match.group(1)} in reset_release_summary.txt")
        values[match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
    for key in RESET_KEYS:
        if key not in values:
            raise BottomUpError(f"no {key} in reset_release_summary.txt")
    return values


def parse_summary(text, units):
    # Accept only the listed lines, each once
    values = {}
    cells = {}
    for line in text.splitlines():
        whole = WHOLE_LINE.match(line)
        path = PATH_LINE.match(line)
        count = CELLS_LINE.match(line)
        if whole:
            key = f"whole_{whole.group(1)}_{whole.group(2)}"
            entry = (float(whole.group(3)), whole.group(4), whole.group(5))
        elif path:
            key = f"{path.group(1)}_{path.group(2)}_{path.group(3)}_{path.group(4)}"
            entry = (float(path.group(5)), path.group(6), path.group(7))
        elif count and count.group(1) in units:
            cells[count.group(1)] = int(count.group(2))
            continue
        else:
            raise BottomUpError(f"unparsed line in bottom_up_summary.txt: {line!r}")
        if key in values:
            raise BottomUpError(f"repeated {key} in bottom_up_summary.txt")
        values[key] = entry
    needed = list(WHOLE_KEYS)
    for unit in units:
        needed += [f"between_{unit}_setup_wc", f"between_{unit}_hold_bc",
                   f"inside_{unit}_setup_wc", f"inside_{unit}_hold_bc"]
    for key in needed:
        if key not in values:
            raise BottomUpError(f"no {key} in bottom_up_summary.txt")
    for unit in units:
        if unit not in cells:
            raise BottomUpError(f"no cell count of rim_{unit} in bottom_up_summary.txt")
    return values, cells


def unit_of(name, units):
    match = re.match(r"u_([a-z_]+)/", name)
    if match and match.group(1) in units:
        return "rim_" + match.group(1)
    return "glue"


def run(args):
    reports = Path(args.reports)
    reports.mkdir(parents=True, exist_ok=True)
    units = args.units

    # Find the eleven netlists
    top = Path(args.top).resolve()
    netlists = {"top": top}
    for unit in units:
        netlists[unit] = (Path(args.units_dir).resolve() / "results" / "asap7" /
                          f"rim_{args.build}_{unit}" / "base" / "1_2_yosys.v")
    missing = [name for name, path in netlists.items() if not path.is_file()]
    if missing:
        raise BottomUpError("no netlist of " + ", ".join(f"rim_{name}" for name in missing))

    # Check that every netlist read the same RTL
    commits = {name: read_commit(path) for name, path in netlists.items()}
    for name, commit in commits.items():
        print(f"bottom-up: rim_{name} netlist of RTL commit {commit}")
    changed = [unit for unit in units
               if not same_rtl(commits["top"], commits[unit], unit, args.build)]
    if changed:
        raise BottomUpError("the netlists of " + ", ".join(f"rim_{unit}" for unit in changed) +
                            f" read other RTL of their units than the glue's {commits['top']}")

    # Drop the parameters of the unit instances in the glue
    # Yosys writes the parameters of a black box on its instance, and OpenSTA
    # reads no parameters. The unit runs read the same values.
    glue_text = top.read_text()
    glue_text, stripped = INSTANCE_PARAMETERS.subn(r"\1", glue_text)
    glue = reports / "rim_top_glue.v"
    glue.write_text(glue_text)
    print(f"bottom-up: parameters dropped from {stripped} unit instances of the glue")

    # Time the design
    environment = dict(os.environ)
    environment["RIM_REPORTS"] = str(reports.resolve())
    environment["RIM_UNITS"] = " ".join(units)
    environment["RIM_NETLISTS"] = " ".join([str(glue.resolve())] +
                                           [str(netlists[unit]) for unit in units])
    log_path = reports / "sta.log"
    (reports / "bottom_up_summary.txt").unlink(missing_ok=True)
    print(f"bottom-up: timing in OpenSTA, log in {log_path}")
    run_sta(SCRIPT, environment, log_path, PROGRESS_LINE)

    # Time the reset release on the glue alone
    environment["RIM_GLUE"] = str(glue.resolve())
    reset_log = reports / "sta_reset_release.log"
    (reports / "reset_release_summary.txt").unlink(missing_ok=True)
    print(f"bottom-up: reset release in OpenSTA, log in {reset_log}")
    run_sta(RESET_SCRIPT, environment, reset_log, RESET_PROGRESS_LINE)

    values, cells = parse_summary((reports / "bottom_up_summary.txt").read_text(), units)
    summary = reports / "reset_release_summary.txt"
    if not summary.is_file():
        raise BottomUpError("no reset_release_summary.txt")
    values.update(parse_reset_summary(summary.read_text()))
    return values, cells, commits


def print_tables(values, cells, units):
    print(f"{'figure':<28} {'slack ps':>9}  path")
    for key in WHOLE_KEYS:
        slack, start, end = values[key]
        print(f"{key:<28} {slack:>9.1f}  {start} -> {end}")

    for key in RESET_KEYS:
        slack, start, end = values[key]
        print(f"{key:<28} {slack:>9.1f}  {start} -> {end}")

    # Take the worst path between units over every unit it leaves
    for check in ("setup_wc", "hold_bc"):
        keys = [key for key in values if key.startswith("between_") and key.endswith(check)]
        worst = min(keys, key=lambda key: values[key][0])
        slack, start, end = values[worst]
        print(f"{'between units ' + check:<28} {slack:>9.1f}  {start} ({unit_of(start, units)}) -> "
              f"{end} ({unit_of(end, units)})")

    print()
    print(f"{'unit':<12} {'cells':>8} {'inside setup ps':>16} {'inside hold ps':>15} "
          f"{'leaving setup ps':>17} {'leaving hold ps':>16}")
    for unit in units:
        print(f"rim_{unit:<8} {cells[unit]:>8} {values[f'inside_{unit}_setup_wc'][0]:>16.1f} "
              f"{values[f'inside_{unit}_hold_bc'][0]:>15.1f} "
              f"{values[f'between_{unit}_setup_wc'][0]:>17.1f} "
              f"{values[f'between_{unit}_hold_bc'][0]:>16.1f}")
    for unit in units:
        slack, start, end = values[f"inside_{unit}_setup_wc"]
        print(f"rim_{unit} worst setup path inside: {start} -> {end}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True, help="netlist of rim_top with the units as black boxes")
    parser.add_argument("--units-dir", required=True, help="work folder of the unit runs")
    parser.add_argument("--reports", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"bottom-up: rim_top of the {args.build} build from {len(args.units)} unit netlists")
    try:
        values, cells, commits = run(args)
    except BottomUpError as error:
        print(f"FAIL sta-bottom-up ({error})")
        return 1
    print_tables(values, cells, args.units)

    failed = [key for key, (slack, _, _) in values.items() if slack < 0]
    if failed:
        print(f"FAIL sta-bottom-up (negative slack in {', '.join(failed)})")
        return 1
    print(f"PASS sta-bottom-up (RTL commit {commits['top']})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
