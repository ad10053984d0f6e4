#!/usr/bin/env python3
"""Check of the timing of gsn_top from the unit layouts (pnr_top_timing.tcl)."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("max", "min")
SCOPES = ("all", "units", "ports")
SECTION = re.compile(r"^=== (units|annotation|(WC|BC) (max|min) (all|units|ports))$")
UNIT = re.compile(r"^(\S+) (\S+) (layout|synthesis) (\S+)$")
ANNOTATION = re.compile(r"^Found (\d+) (unannotated|partially unannotated) drivers\.$")
PATH = re.compile(r"^(\S+)(?: \([^()]*\))? +(\S+)(?: \([^()]*\))? +(-?\d+\.\d+)$")
HEADER = re.compile(r"^(Startpoint\s+Endpoint\s+Slack|-+)$")
# A timing arc that the fast library lacks, which the timer passes over
NOTE = re.compile(r"^\[WARNING STA-1122\] ")
MESSAGE = re.compile(r"^\[(WARNING|ERROR) ([A-Z]+-\d+)\] ")
# Messages of the log that say nothing against the result: the macros' one
# Liberty read again for the second corner, the arc above, a design linked
# without LEF for timing alone, and nets without parasitics or with some
# pins outside them, which the annotation section counts. Any other message
# (a connection to no port, an undriven net) fails.
LOG_NOTES = {"STA-1140", "STA-1122", "LPN-0068", "STA-3192", "STA-3366"}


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
    expected = ["units", "annotation"] + [f"{corner} {check} {scope}" for corner in CORNERS
                                          for check in CHECKS for scope in SCOPES]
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
