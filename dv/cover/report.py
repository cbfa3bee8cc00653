#!/usr/bin/env python3
# Coverage report

import argparse
import collections
import glob
import re
import shutil
import subprocess
import sys
from pathlib import Path

TARGET_PERCENT = 90.0
BRANCH_COMMENTS = {"if", "else", "elsif", "case"}
COVER_DIR = "dv/cover"
EXCLUSIONS = "dv/cover/exclusions.txt"
KNOWN_MISSES = "dv/cover/known_misses.txt"


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def line_set(ranges, line):
    if not ranges:
        return set()
    lines = set()
    for part in ranges.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions():
    # Each line names a file, or a file and line, and its reason
    excluded = {}
    for number, text in enumerate(Path(EXCLUSIONS).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            fail(f"{EXCLUSIONS}:{number} gives no reason")
        excluded[fields[0]] = fields[1]
    return excluded


def is_excluded(path, line, excluded):
    if path.endswith("_checker.sv") or path.startswith("rtl/common/models/"):
        return True
    return path in excluded or f"{path}:{line}" in excluded


def read_known_misses():
    # Each line names a target or point, its figure and its reason
    known = {}
    for number, text in enumerate(Path(KNOWN_MISSES).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            fail(f"{KNOWN_MISSES}:{number} needs a name, a figure and a reason")
        known[fields[0]] = fields[1]
    return known


def declared_points():
    # Every labelled cover property in the cover modules
    points = set()
    for source in sorted(glob.glob(f"{COVER_DIR}/*.sv")):
        text = Path(source).read_text()
        module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
        for label in re.findall(r"^\s*(\w+)\s*:\s*(?:\n\s*)?cover\s+property", text, re.M):
            points.add(f"{module}.{label}")
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("data_dirs", nargs="+")
    args = parser.parse_args()

    # Check the tool and the data
    if shutil.which("verilator_coverage") is None:
        fail("verilator_coverage is not on PATH")
    files = []
    for data_dir in args.data_dirs:
        expected = Path(data_dir) / "expected.txt"
        if not expected.is_file():
            fail(f"no data from {Path(data_dir).name}; run make test first")
        names = expected.read_text().split()
        if not names:
            fail(f"{expected} lists no data file")
        for name in names:
            if not Path(name).is_file() or Path(name).stat().st_size == 0:
                fail(f"data file {name} is missing or empty")
            files.append(name)
    print(f"coverage: merging {len(files)} data files from {len(args.data_dirs)} runs")

    # Merge, and write lcov data beside the merged file
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    for command in (["verilator_coverage", "--write", str(merged)] + files,
                    ["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            fail(f"{command[0]} {command[1]} failed")

    # Read the merged points
    excluded = read_exclusions()
    line_hits = {}
    branch_hits = {}
    point_hits = {}
    comments = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in merged.read_text().splitlines():
        match = pattern.match(text)
        if not match:
            if text.startswith("C "):
                fail(f"unparsed line in {merged}: {text[:80]!r}")
            continue
        fields = parse_key(match.group(1))
        count = int(match.group(2))
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" and path.startswith(f"{COVER_DIR}/"):
            module = fields.get("page", "").split("/")[-1]
            name = f"{module}.{fields.get('o', '')}"
            point_hits[name] = point_hits.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        line = int(fields.get("l", "0"))
        if is_excluded(path, line, excluded):
            continue
        comment = fields.get("o", "")
        comments[comment] += 1
        for covered in line_set(fields.get("S", ""), line):
            if not is_excluded(path, covered, excluded):
                key = (path, covered)
                line_hits[key] = line_hits.get(key, False) or count > 0
        if comment in BRANCH_COMMENTS or kind == "branch":
            key = (path, line, fields.get("n", ""), comment)
            branch_hits[key] = branch_hits.get(key, False) or count > 0

    # Every section must be present
    if not line_hits:
        fail("no line points of the design in the data")
    if not branch_hits:
        fail("no branch points of the design in the data")
    declared = declared_points()
    if not declared:
        fail(f"no cover property found in {COVER_DIR}")
    absent = sorted(declared - set(point_hits))
    if absent:
        fail(f"cover points missing from the data: {', '.join(absent)}")

    # Figures per unit and in total
    figures = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in line_hits.items():
        for unit in (unit_of(path), "total"):
            figures[unit][0] += hit
            figures[unit][1] += 1
    for (path, *_), hit in branch_hits.items():
        for unit in (unit_of(path), "total"):
            figures[unit][2] += hit
            figures[unit][3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    report = [f"{'unit':<10} {'lines':>16} {'line %':>7} {'branches':>16} {'branch %':>9}"]
    for unit in sorted(figures, key=lambda name: (name == "total", name)):
        lines_hit, lines_total, branches_hit, branches_total = figures[unit]
        report.append(f"{unit:<10} {lines_hit:>7} of {lines_total:<5} "
                      f"{percent(lines_hit, lines_total):>6.1f}% {branches_hit:>7} of "
                      f"{branches_total:<5} {percent(branches_hit, branches_total):>8.1f}%")

    # Missed lines and branches, for filling holes
    with open(out / "missed.txt", "w") as missed:
        for (path, line), hit in sorted(line_hits.items()):
            if not hit:
                missed.write(f"line {path}:{line}\n")
        for (path, line, column, comment), hit in sorted(branch_hits.items()):
            if not hit:
                missed.write(f"branch {path}:{line}:{column} {comment}\n")

    # Targets and cover points against the known misses
    known = read_known_misses()
    misses = []
    total = figures["total"]
    for name, hit, count in (("total-lines", total[0], total[1]),
                             ("total-branches", total[2], total[3])):
        figure = percent(hit, count)
        if figure < TARGET_PERCENT:
            misses.append((name, f"{figure:.1f}%"))
    report.append("")
    report.append(f"cover points: {sum(1 for name in declared if point_hits[name] > 0)} of "
                  f"{len(declared)} hit")
    for name in sorted(declared):
        state = "hit" if point_hits[name] > 0 else "MISSED"
        report.append(f"  {state:<6} {name} ({point_hits[name]})")
        if point_hits[name] == 0:
            misses.append((name, "0"))

    # Cross-check against the lcov data, which counts branches per instance
    lcov = [0, 0, 0, 0]
    counted = False
    for text in (out / "merged.info").read_text().splitlines():
        if text.startswith("SF:"):
            path = text[3:]
            counted = path.startswith("rtl/") and not is_excluded(path, 0, excluded)
        elif counted and text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            if not is_excluded(path, int(line), excluded):
                lcov[0] += int(count) > 0
                lcov[1] += 1
        elif counted and text.startswith("BRDA:"):
            count = text[5:].split(",")[3]
            lcov[2] += count not in ("0", "-")
            lcov[3] += 1
    if lcov[1] == 0 or lcov[3] == 0:
        fail("the lcov data holds no line or branch of the design")
    report.append("")
    report.append(f"lcov data: lines {lcov[0]} of {lcov[1]} ({percent(lcov[0], lcov[1]):.1f}%), "
                  f"branches per instance {lcov[2]} of {lcov[3]} "
                  f"({percent(lcov[2], lcov[3]):.1f}%)")

    print("\n".join(report))
    (out / "report.txt").write_text("\n".join(report) + "\n")

    unknown = 0
    missed_names = {name for name, _ in misses}
    for name, figure in misses:
        if name in known:
            print(f"KNOWN MISS {name} at {figure} (listed at {known[name]})")
        else:
            print(f"MISS {name} at {figure} is not in {KNOWN_MISSES}")
            unknown += 1
    for name in sorted(set(known) - missed_names):
        print(f"NOTE {name} is listed as a known miss but meets its target")
    print(f"coverage: lines {percent(total[0], total[1]):.1f}%, branches "
          f"{percent(total[2], total[3]):.1f}%, target {TARGET_PERCENT:.0f}%, "
          f"{len(misses)} misses, {unknown} not listed")
    print(f"coverage: design points by comment: {dict(sorted(comments.items()))}")
    if unknown:
        fail(f"{unknown} misses are not listed")
    print("coverage: PASS")


if __name__ == "__main__":
    main()
