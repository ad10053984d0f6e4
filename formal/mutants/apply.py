#!/usr/bin/env python3
"""Write the mutated copy of one row of the mutant table into a folder."""

import csv
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")


def main():
    if len(sys.argv) != 3:
        print("usage: apply.py ID FOLDER", file=sys.stderr)
        return 2
    ident, folder = sys.argv[1:]
    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == ident]
    if len(rows) != 1:
        print(f"apply: {ident} is not a row of the mutant table", file=sys.stderr)
        return 1
    row = rows[0]

    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")

    # Same lookup as the mutant runner, by text when the line has moved
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            print(f"apply: the line of {ident} is gone from {row['file']}", file=sys.stderr)
            return 1
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]

    os.makedirs(folder, exist_ok=True)
    target = os.path.join(folder, os.path.basename(row["file"]))
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    print(f"apply: {ident} line {index + 1} of {row['file']} -> {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
