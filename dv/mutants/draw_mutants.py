#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import csv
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True, help="unit=test,... e.g. order=test-order")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row of this class instead of half of each")
    args = parser.parse_args()

    units = dict(item.split("=") for item in args.units.split(","))
    rng = random.Random(args.seed)

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        with table.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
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

    # Number after the highest id, since a row whose line is gone leaves the table
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for unit, path, number, kind, text, new in drawn:
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": str(path), "line": str(number),
            "class": kind, "old": text.strip(), "new": new.strip(), "test": units[unit],
            "waiver": ""})
        next_id += 1

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(drawn)} rows added, {len(rows)} in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
