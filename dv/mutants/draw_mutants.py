#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import csv
import io
import pathlib
import random
import re
import subprocess
import sys

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1'b1", "- 1'b1"),
    ("- 1'b1", "+ 1'b1"),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    ("!(", "("),
    ("~(", "("),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|valid|ready|state|grant|enable|fire|take|pop|push|busy|full|empty)\b|==|!=|&&|\|\|")

FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]


def candidate_lines(path):
    """Return (number, text) of lines that hold logic and an operator."""
    lines = []
    in_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"^(input|output|logic|localparam|parameter|typedef|module|import|"
                    r"end|begin|endmodule|\)|\.|assert|a_|c_|bind)", stripped):
            continue
        if any(old in text for old, _ in OPERATORS):
            lines.append((number, text))
    return lines


def mutate(text, rng):
    """Apply the first applicable operator from a shuffled copy of the list."""
    operators = OPERATORS[:]
    rng.shuffle(operators)
    for old, new in operators:
        if old in text:
            return text.replace(old, new, 1)
    return None


def git(*args):
    """Return the output of a git command."""
    return subprocess.run(["git", *args], capture_output=True, text=True, check=True).stdout


def table_history(table):
    """Return (commit, rows by id) for every commit that changed the table, oldest first."""
    history = []
    for commit in git("log", "--format=%H", "--reverse", "--", str(table)).split():
        text = git("show", f"{commit}:{table}")
        rows = {row["id"]: row for row in csv.DictReader(io.StringIO(text), delimiter="\t")}
        history.append((commit, rows))
    return history


def numbered_since(history, row):
    """Return the oldest commit since which the table has given the row its present line."""
    since = None
    for commit, rows in reversed(history):
        past = rows.get(row["id"])
        if past is None or any(past[key] != row[key] for key in ("file", "line", "old")):
            break
        since = commit
    return since


def follow_line(commit, path, number):
    """Return where a line of a file at a commit is now, or None if it changed."""
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@",
                            git("diff", "-U0", commit, "--", path), re.M):
        old_start = int(hunk.group(1))
        old_count = int(hunk.group(2) or 1)
        new_count = int(hunk.group(3) or 1)
        if old_count == 0:
            if old_start < number:
                shift += new_count
        elif old_start + old_count - 1 < number:
            shift += new_count - old_count
        elif old_start <= number:
            return None
    return number + shift


def renumber(table, rows):
    """Move every row to the line that its drawn statement holds now."""
    history = table_history(table)
    gone = []
    for row in rows:
        since = numbered_since(history, row)
        if since is None:
            print(f"renumber: {row['id']} is not in the committed table, commit it first")
            return None
        drawn = git("show", f"{since}:{row['file']}").splitlines()
        number = int(row["line"])
        if number > len(drawn) or row["old"] not in drawn[number - 1]:
            print(f"renumber: {row['id']} {row['file']}:{number} did not hold its text "
                  f"at {since[:7]}, where the table gave it that line")
            return None
        now = follow_line(since, row["file"], number)
        lines = pathlib.Path(row["file"]).read_text().splitlines()
        if now is None or now > len(lines) or row["old"] not in lines[now - 1]:
            print(f"renumber: {row['id']} {row['file']}:{number}: the drawn line is gone")
            gone.append(row["id"])
            continue
        if now != number:
            print(f"renumber: {row['id']} {row['file']}: line {number} is now line {now}")
            row["line"] = str(now)
    return gone


def write_table(table, rows):
    """Write the table with its header."""
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", help="unit=test,... e.g. order=test-order")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row of this class instead of half of each")
    parser.add_argument("--renumber", action="store_true",
                        help="follow each row's drawn line through the edits since the table "
                        "gave it that line, and draw nothing")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        with table.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))

    # A row whose line is gone leaves the table, and a new draw replaces it
    if args.renumber:
        gone = renumber(table, rows)
        if gone is None:
            return 1
        rows = [row for row in rows if row["id"] not in gone]
        write_table(table, rows)
        left = f", {' '.join(gone)} left the table" if gone else ""
        print(f"renumber: {len(rows)} rows in {table}{left}")
        return 0

    if not args.units:
        parser.error("--units is needed for a draw")
    units = dict(item.split("=") for item in args.units.split(","))
    rng = random.Random(args.seed)
    taken = {(row["file"], row["line"]) for row in rows}

    pools = {"control": [], "data": []}
    for unit in units:
        for path in sorted(pathlib.Path("rtl", unit).glob("rim_*.sv")):
            if path.name.endswith("_checker.sv"):
                continue
            for number, text in candidate_lines(path):
                if (str(path), str(number)) in taken:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append((unit, path, number, text))

    # Shuffle each pool with shuf, seeded, so the draw can be repeated
    drawn = []
    kinds = (args.kind,) if args.kind else ("control", "data")
    for kind in kinds:
        listing = "\n".join(f"{i}" for i in range(len(pools[kind])))
        seeded = subprocess.run(
            ["bash", "-c", f"shuf --random-source=<(yes {args.seed})"],
            input=listing, capture_output=True, text=True, check=True)
        picks = [int(v) for v in seeded.stdout.split()]
        need = args.count // len(kinds)
        for index in picks:
            if need == 0:
                break
            unit, path, number, text = pools[kind][index]
            new = mutate(text, rng)
            if new is None or new == text:
                continue
            drawn.append((unit, path, number, kind, text, new))
            need -= 1

    # Number after the highest id the table has ever held, so that a row
    # whose line is gone leaves its id unused
    used = {row["id"] for row in rows}
    for _, past_rows in table_history(table):
        used.update(past_rows)
    next_id = max((int(row_id[1:]) for row_id in used), default=0) + 1
    for unit, path, number, kind, text, new in drawn:
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": str(path), "line": str(number),
            "class": kind, "old": text.strip(), "new": new.strip(), "test": units[unit],
            "waiver": ""})
        next_id += 1

    write_table(table, rows)
    print(f"draw: {len(drawn)} rows added, {len(rows)} in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
