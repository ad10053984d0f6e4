#!/usr/bin/env python3
"""Check of the timing of gsn_top from the unit layouts (pnr_top_timing.tcl)."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("max", "min")
SCOPES = ("all", "units", "ports")
SECTION = re.compile(r"^=== (units|annotation|borders|(WC|BC) latency|(WC|BC) (max|min) (all|units|ports))$")
UNIT = re.compile(r"^(\S+) (\S+) (layout|synthesis) (\S+)$")
ANNOTATION = re.compile(r"^Found (\d+) (unannotated|partially unannotated) drivers\.$")
LATENCY = re.compile(r"^(\S+) (-?\d+\.\d+) (-?\d+\.\d+) (-?\d+\.\d+)$")
BORDER = re.compile(r"^(WC|BC) (max|min) (-?\d+\.\d+) (\S+) (\S+)((?: [^ >]+>[^ >]+)+)$")
PATH = re.compile(r"^(\S+)(?: \([^()]*\))? +(\S+)(?: \([^()]*\))? +(-?\d+\.\d+)$")
HEADER = re.compile(r"^(Startpoint\s+Endpoint\s+Slack|-+)$")
# A timing arc that the fast library lacks, which the timer passes over
NOTE = re.compile(r"^\[WARNING STA-1122\] ")
MESSAGE = re.compile(r"^\[(WARNING|ERROR) ([A-Z]+-\d+)\] ")
# Messages of the log that say nothing against the result: the macros' one
# Liberty read again for the second corner, the arc above, a design linked
# without LEF for timing alone, nets without parasitics or with some pins
# outside them, which the annotation section counts, and the chip's clock
# defined anew as a virtual clock. Any other message (a connection to no
# port, an undriven net) fails.
LOG_NOTES = {"STA-1140", "STA-1122", "LPN-0068", "STA-3192", "STA-3366", "STA-9735"}


class CheckError(Exception):
    pass


def sections(path):
    """The lines of each section of the report, by its name."""
    try:
        text = path.read_text()
    except OSError as error:
        raise CheckError(f"{path}: {error.strerror}") from error
    found = {}
    name = None
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if not line or HEADER.match(line) or NOTE.match(line):
            continue
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            found[name] = []
        elif name is None:
            raise CheckError(f"{path}:{number}: line before any section '{line}'")
        else:
            found[name].append((number, line))
    expected = ["units", "annotation", "borders"] + [f"{corner} latency" for corner in CORNERS]
    expected += [f"{corner} {check} {scope}" for corner in CORNERS for check in CHECKS for scope in SCOPES]
    for name in expected:
        if not found.get(name):
            raise CheckError(f"{path}: section '{name}' is missing or empty")
    return found


def log_messages(path):
    """Lines of the log with a message that is not known to be harmless."""
    try:
        text = path.read_text()
    except OSError as error:
        raise CheckError(f"{path}: {error.strerror}") from error
    return [line for line in text.splitlines()
            if (match := MESSAGE.match(line)) and match.group(2) not in LOG_NOTES]


def parse(path, lines, pattern):
    result = []
    for number, line in lines:
        match = pattern.match(line)
        if not match:
            raise CheckError(f"{path}:{number}: unparsed line '{line}'")
        result.append(match.groups())
    return result


def balanced(path, lines, instances):
    """Each unit's first and last clock arrival and added latency, which must
    bring every last arrival to the same time."""
    rows = {instance: tuple(float(value) for value in values)
            for instance, *values in parse(path, lines, LATENCY)}
    if sorted(rows) != sorted(instances):
        raise CheckError(f"{path}: the latency rows do not name exactly the unit instances")
    common = max(last for _, last, _ in rows.values())
    for instance, (_, last, added) in rows.items():
        if abs(last + added - common) > 0.011:
            raise CheckError(f"{path}: {instance} reaches {last + added:.2f} ps, not {common:.2f} ps")
    return common, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    folder = parser.parse_args().folder
    path = folder / "report.txt"
    try:
        messages = log_messages(folder / "timing.log")
        found = sections(path)
        unit_rows = parse(path, found["units"], UNIT)
        counts = {kind: int(count) for count, kind in parse(path, found["annotation"], ANNOTATION)}
        if len(counts) != 2:
            raise CheckError(f"{path}: the annotation section lacks a count")
        instances = [row[0] for row in unit_rows]
        latency = {corner: balanced(path, found[f"{corner} latency"], instances) for corner in CORNERS}
        borders = parse(path, found["borders"], BORDER)
        for corner in CORNERS:
            for check in CHECKS:
                if not any(row[:2] == (corner, check) for row in borders):
                    raise CheckError(f"{path}: no path across a border at {corner} {check}")
        reports = {}
        for corner in CORNERS:
            for check in CHECKS:
                for scope in SCOPES:
                    paths = parse(path, found[f"{corner} {check} {scope}"], PATH)
                    reports[corner, check, scope] = sorted((float(slack), start, end)
                                                           for start, end, slack in paths)[:10]
    except CheckError as error:
        print(f"pnr_top_check: {error}", file=sys.stderr)
        return 1

    out = [f"Timing of gsn_top from the unit layouts ({folder})", "", "Units"]
    out += [f"  {instance:16} {unit:16} {kind:9} {source}" for instance, unit, kind, source in unit_rows]
    out += ["", "Balanced top clock tree, in ps: first and last arrival at each unit's registers",
            "through its own tree, and the source latency added to its clock pin, so that the",
            "last arrivals meet. The chip's pins are timed against that common arrival. The top",
            "tree's own skew and on-chip variation are not modelled.",
            "  " + " " * 16 + "".join(f" {corner + ' first':>9} {'last':>8} {'added':>8}"
                                      for corner in CORNERS)]
    for instance in instances:
        out.append(f"  {instance:16}" + "".join(" {:9.2f} {:8.2f} {:8.2f}".format(*latency[corner][1][instance])
                                                  for corner in CORNERS))
    out.append(f"  {'common arrival':16}" + "".join(f" {'':9} {latency[corner][0]:8.2f} {'':8}"
                                                       for corner in CORNERS))
    out += ["", f"Drivers without parasitics: {counts['unannotated']}, "
            f"with parasitics in part: {counts['partially unannotated']}", "",
            "Worst slack in ps: over all paths, between registers of two units, at the chip's pins",
            f"  {'corner':6} {'check':5} {'scope':6} {'slack':>9}  startpoint -> endpoint"]
    for (corner, check, scope), paths in reports.items():
        slack, start, end = paths[0]
        out.append(f"  {corner:6} {check:5} {scope:6} {slack:9.2f}  {start} -> {end}")
    out += ["", "Worst paths between registers of two units"]
    for (corner, check, scope), paths in reports.items():
        if scope == "units":
            out.append(f"  {corner} {check}")
            out += [f"    {slack:9.2f}  {start} -> {end}" for slack, start, end in paths]

    out += ["", "Worst path across borders into each unit, where it fails, or the worst one,",
            "with the unit ports that it passes, driver side first"]
    for corner in CORNERS:
        for check in CHECKS:
            rows = sorted((float(slack), start, end, ports) for row_corner, row_check, slack, start, end, ports
                          in borders if (row_corner, row_check) == (corner, check))
            out.append(f"  {corner} {check}")
            for slack, start, end, ports in [row for row in rows if row[0] < 0] or rows[:1]:
                out.append(f"    {slack:9.2f}  {start} -> {end}")
                out += [f"               {port.replace('>', ' -> ')}" for port in ports.split()]

    failures = [f"{corner} {check}: {paths[0][0]:.2f} ps from {paths[0][1]} to {paths[0][2]}"
                for (corner, check, scope), paths in reports.items() if scope == "all" and paths[0][0] < 0]
    standins = [unit for _, unit, kind, _ in unit_rows if kind == "synthesis"]
    out += [""]
    out += [f"FAIL message of the timer, {message}" for message in messages]
    out += [f"FAIL negative slack, {failure}" for failure in failures]
    if standins:
        out.append("FAIL stand-ins of synthesis, not layouts: " + " ".join(sorted(set(standins))))
    if not failures and not standins and not messages:
        out.append("PASS no negative setup or hold slack at WC and BC")
    text = "\n".join(out) + "\n"
    (folder / "timing.txt").write_text(text)
    print(text, end="")
    return 1 if failures or standins or messages else 0


if __name__ == "__main__":
    sys.exit(main())
