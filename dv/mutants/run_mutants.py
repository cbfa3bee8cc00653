#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys
import time

COPY_ITEMS = ["rtl", "dv", "syn", "Makefile"]


def locate(lines, drawn, text):
    """Return the index of the line holding the drawn text, nearest the drawn line."""
    holders = [index for index, line in enumerate(lines) if text in line]
    if not holders:
        return None
    return min(holders, key=lambda index: (abs(index - drawn), index))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True, help="comma-separated units whose share runs")
    parser.add_argument("--rows", default="", help="comma-separated row ids to run, default all")
    parser.add_argument("--test-of", default="",
                        help="unit=target,... runs the rows of a unit against its own unit test")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--known", default="dv/mutants/known_survivors.txt")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    if not table.exists():
        print(f"mutants: table {table} is missing")
        return 1
    with table.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    units = set(args.units.split(","))
    row_ids = set(args.rows.split(",")) if args.rows else set()
    test_of = dict(item.split("=", 1) for item in args.test_of.split(",") if item)

    # Survivors that the known-issues list already names
    known = set()
    known_file = pathlib.Path(args.known)
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])

    work = pathlib.Path(args.work)
    selected = [row for row in rows
                if row["unit"] in units and (not row_ids or row["id"] in row_ids)]

    # Rows drawn before their unit had a testbench name the top-level test
    for row in selected:
        if row["unit"] in test_of and row["test"] != test_of[row["unit"]]:
            print(f"mutants: {row['id']} runs {test_of[row['unit']]} "
                  f"in place of {row['test']}, the unit's own test")
            row["test"] = test_of[row["unit"]]
    for row in rows:
        if row["unit"] not in units:
            print(f"mutants: {row['id']} {row['unit']}: unit not in this run")

    def run_one(row):
        """Return (row, verdict, note, seconds) for one mutant."""
        start = time.monotonic()
        row, verdict, note = apply_and_run(row)
        return row, verdict, note, time.monotonic() - start

    def apply_and_run(row):
        """Return (row, verdict, note) for one mutant."""
        copy = work / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        copy.mkdir(parents=True)
        for item in COPY_ITEMS:
            source = pathlib.Path(item)
            if source.is_dir():
                shutil.copytree(source, copy / item)
            else:
                shutil.copy2(source, copy / item)

        # Apply the fault to its line in the copy
        target = copy / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        number = locate(lines, int(row["line"]) - 1, row["old"])
        if number is None:
            return row, "error", "the file no longer holds the drawn text"
        moved = "" if number == int(row["line"]) - 1 else f"line moved to {number + 1}"
        lines[number] = lines[number].replace(row["old"], row["new"], 1)
        target.write_text("".join(lines))

        try:
            result = subprocess.run(["make", "--no-print-directory", row["test"]], cwd=copy,
                                    capture_output=True, text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return row, "error", "wall-clock time-out, which is no kill"
        log = result.stdout + result.stderr
        (copy / "mutant.log").write_text(log)
        shutil.rmtree(copy / "rtl")
        if result.returncode == 0:
            return row, "survived", moved
        if "FAIL" in log and "build failed" not in log:
            return row, "killed", moved
        return row, "error", "the test did not run to a verdict"

    survivors = []
    known_survivors = []
    waived = []
    errors = []
    ran = len(selected)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, note, seconds in pool.map(run_one, selected):
            label = (f"mutants: {row['id']} {row['file']}:{row['line']} {row['test']} "
                     f"({seconds:.0f} s)")
            # Name the line a fault now sits on when edits above it moved it
            if verdict != "error" and note:
                label += f" ({note})"
            if verdict == "killed":
                known_note = ", named as a survivor in the known-issues list" if row["id"] in known else ""
                print(f"{label}: killed{known_note}")
            elif verdict == "survived" and row.get("waiver"):
                print(f"{label}: SURVIVED, waived: {row['waiver']}")
                waived.append(row["id"])
            elif verdict == "survived" and row["id"] in known:
                print(f"{label}: SURVIVED, named in the known-issues list")
                known_survivors.append(row["id"])
            elif verdict == "survived":
                print(f"{label}: SURVIVED")
                survivors.append(row["id"])
            else:
                print(f"{label}: ERROR {note}")
                errors.append(row["id"])

    print(f"mutants: {ran} run, {len(survivors)} new survivors, "
          f"{len(known_survivors)} known survivors, {len(waived)} waived, "
          f"{len(errors)} without a verdict")
    if survivors:
        print(f"mutants: survivors {' '.join(survivors)}")
    if errors:
        print(f"mutants: no verdict {' '.join(errors)}")
    return 1 if (survivors or errors or ran == 0) else 0


if __name__ == "__main__":
    sys.exit(main())
