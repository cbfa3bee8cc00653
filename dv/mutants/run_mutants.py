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


def holders_of(lines, text):
    """Return the line numbers that hold the drawn text."""
    return [index + 1 for index, line in enumerate(lines) if text in line]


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
        # Refuse a row whose drawn line no longer holds its text
        # Another line with the same text may be another statement, so the
        # fault is never moved there.
        source_file = pathlib.Path(row["file"])
        if not source_file.exists():
            return row, "error", "the file is gone"
        lines = source_file.read_text().splitlines(keepends=True)
        number = int(row["line"])
        if number > len(lines) or row["old"] not in lines[number - 1]:
            holders = holders_of(lines, row["old"])
            where = (f"the text is at line {', '.join(str(n) for n in holders)}" if holders else
                     "the file no longer holds it")
            return row, "error", (f"line {number} does not hold the drawn text, and {where}. "
                                  "Renumber the table with draw_mutants.py --renumber")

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

        # Apply the fault to its drawn line in the copy
        lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
        (copy / row["file"]).write_text("".join(lines))

        try:
            result = subprocess.run(["make", "--no-print-directory", row["test"]], cwd=copy,
                                    capture_output=True, text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return row, "error", "wall-clock time-out, which is no kill"
        finally:
            # Keep only the log, because 30 unit builds would take gigabytes of disk
            for item in COPY_ITEMS + ["build"]:
                path = copy / item
                if path.is_dir():
                    shutil.rmtree(path)
                elif path.exists():
                    path.unlink()
        log = result.stdout + result.stderr
        (copy / "mutant.log").write_text(log)
        if result.returncode == 0:
            return row, "survived", ""
        if "FAIL" in log and "build failed" not in log:
            return row, "killed", ""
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
