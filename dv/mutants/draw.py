#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table."""

import argparse
import csv
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
REMOVED = os.path.join(HERE, "removed.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|start|done|busy|hold|free|idle|state|count|strobe|first|last|en)\b|_(valid|ready|en|count|state|done|start|busy)"
)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire\s+\w+;|reg\s+\w+;|end|begin|else\s*$|\)|\(|$)")


ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]\.:`+ -]+?\s*(?:<=|=)\s*)(.*)$")


def split_assignment(body):
    """Keep the assignment operator out of reach, so only the right side is mutated."""
    match = ASSIGNMENT.match(body)
    if match and not match.group(1).lstrip().startswith(("if", "else", "for", "case")):
        return match.group(1), match.group(2)
    return "", body


def mutable_parts(body):
    """Split a line into (text, mutable) pieces: a condition and a right side are mutable."""
    stripped = body.lstrip()
    for keyword in ("else if", "if"):
        if stripped.startswith(keyword) and "(" in stripped:
            start = body.index("(")
            depth = 0
            for position in range(start, len(body)):
                depth += {"(": 1, ")": -1}.get(body[position], 0)
                if depth == 0:
                    head, tail = split_assignment(body[position + 1:])
                    return [(body[:position + 1], True), (head, False), (tail, True)]
            return [(body, False)]
    if stripped.startswith("else"):
        return [(body, False)]
    head, tail = split_assignment(body)
    return [(head, False), (tail, True)]


def mutate(text):
    body, _, comment = text.partition("//")
    parts = mutable_parts(body)
    for old, new in OPERATORS:
        for index, (piece, mutable) in enumerate(parts):
            if mutable and old in piece:
                mutated = piece.replace(old, new, 1)
                pieces = [p for p, _ in parts]
                pieces[index] = mutated
                return old, new, "".join(pieces) + ("//" + comment if comment else "")
    return None


def candidate_lines(path):
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0]
            if SKIP.match(text) or not body.strip():
                continue
            if mutate(text.rstrip("\n")):
                lines.append((number, text.rstrip("\n")))
    return lines


def shuffled(items, seed):
    source = os.path.join(ROOT, "build", "mutants", "seed_%d" % seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((("gossan-%d" % seed) * 4096).encode())
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="unit=test,... for the units to draw from")
    parser.add_argument("--count", type=int, help="faults per unit")
    parser.add_argument("--total", type=int,
                        help="faults drawn from the lines of all the units together, in place of --count")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["mixed", "control", "data"], default="mixed",
                        help="draw from control lines, data lines, or about half of each")
    args = parser.parse_args()

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    # Rows that left the table are never drawn again
    if os.path.exists(REMOVED):
        with open(REMOVED) as handle:
            taken |= {(row["file"], row["line"]) for row in csv.DictReader(handle, delimiter="\t")}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    if (args.count is None) == (args.total is None):
        parser.error("give exactly one of --count and --total")

    pooled = {"control": [], "data": []}
    tests = {}
    picks = []
    for pair in args.units.split(","):
        unit, test = pair.split("=")
        tests[unit] = test
        files = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl"))
                       if f == unit + ".v" or f.startswith(unit + "_"))
        control, data = [], []
        for name in files:
            for number, text in candidate_lines(os.path.join(ROOT, "rtl", name)):
                key = "%s:%d" % (name, number)
                if ("rtl/" + name, str(number)) in taken:
                    continue
                (control if CONTROL_WORDS.search(text) else data).append(key)
        pooled["control"] += ["%s:%s" % (unit, key) for key in control]
        pooled["data"] += ["%s:%s" % (unit, key) for key in data]
        if args.count is None:
            continue
        want_control = {"mixed": (args.count + 1) // 2, "control": args.count, "data": 0}[args.kind]
        unit_picks = [("control", k) for k in shuffled(control, args.seed)[:want_control]]
        unit_picks += [("data", k) for k in shuffled(data, args.seed)[:args.count - len(unit_picks)]]
        picks += [(kind, "%s:%s" % (unit, key)) for kind, key in unit_picks]

    # One shuffle over every unit's lines, so the draw picks the units as well
    if args.total is not None:
        want_control = {"mixed": (args.total + 1) // 2, "control": args.total, "data": 0}[args.kind]
        picks = [("control", k) for k in shuffled(pooled["control"], args.seed)[:want_control]]
        picks += [("data", k) for k in shuffled(pooled["data"], args.seed)[:args.total - len(picks)]]

    for kind, pick in picks:
        unit, name, number = pick.split(":")
        test = tests[unit]
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        old, new, mutated = mutate(text)
        rows.append({"id": "M%02d" % next_id, "unit": unit, "file": "rtl/" + name, "line": number,
                     "kind": kind, "old": text.strip(), "new": mutated.strip(), "test": test})
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    sys.exit(main())
