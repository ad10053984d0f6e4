#!/usr/bin/env python3
"""Check of the unit layouts made by pnr.mk, one table row per unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("max", "min")
SECTION = re.compile(r"^=== corner (WC|BC) (max|min)$")
GROUP = re.compile(r"^(max|min)_delay/(setup|hold) group (\S+)$")
ENDPOINT = re.compile(r"^(\S.*?)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
NETS = re.compile(r"^(routed|unrouted) (\d+)$")
HEADER = re.compile(r"^(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
# Notes that say nothing against the result: a timing arc that the fast
# library lacks, and the one latency of the border clock over both corners,
# which makes the ports read worse than they are
LIBRARY_NOTE = re.compile(r"^\[WARNING (STA-1122|LPN-0102)\] ")
DRC_VIOLATION = re.compile(r"^violation type: ")


class CheckError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise CheckError(f"{path}: {error.strerror}") from error


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise CheckError(f"{path}: not JSON ({error})") from error


def metric(table, path, key):
    if key not in table:
        raise CheckError(f"{path}: no {key}")
    return table[key]


def timing(path):
    """Worst slack by corner and check, and the counts of routed nets."""
    slack = {}
    nets = {}
    section = None
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        if not line or HEADER.match(line) or LIBRARY_NOTE.match(line):
            continue
        found = SECTION.match(line)
        if found:
            section = found.groups()
            slack.setdefault(section, [])
            continue
        if line == "=== nets":
            section = "nets"
            continue
        if section == "nets":
            found = NETS.match(line)
            if not found:
                raise CheckError(f"{path}:{number}: unparsed line '{line}'")
            nets[found.group(1)] = int(found.group(2))
            continue
        if section is None:
            raise CheckError(f"{path}:{number}: line before any section '{line}'")
        found = GROUP.match(line)
        if found:
            if found.group(1) != section[1]:
                raise CheckError(f"{path}:{number}: {found.group(1)} group in a {section[1]} section")
            continue
        found = ENDPOINT.match(line)
        if found:
            slack[section].append(float(found.group(4)))
            continue
        raise CheckError(f"{path}:{number}: unparsed line '{line}'")

    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            values = slack.get((corner, check))
            if values is None:
                raise CheckError(f"{path}: no section for {corner} {check}")
            if not values:
                raise CheckError(f"{path}: no timed path at {corner} {check}")
            worst[(corner, check)] = min(values)
    for kind in ("routed", "unrouted"):
        if kind not in nets:
            raise CheckError(f"{path}: no count of {kind} nets")
    return worst, nets


def drc_count(path):
    """Violations in the router's DRC report; an empty report has none."""
    return sum(1 for line in read(path).splitlines() if DRC_VIOLATION.match(line))


def summarize(folder):
    unit = folder.name
    base = Path("asap7") / unit / "base"
    logs = folder / "flow" / "logs" / base
    reports = folder / "flow" / "reports" / base
    results = folder / "flow" / "results" / base

    missing = [name for name in ("6_final.odb", "6_final.v", "6_final.gds", "6_final.spef")
               if not (results / name).is_file()]
    if missing:
        # Say how far routing got, where the flow stopped after it
        drc_report = reports / "5_route_drc.rpt"
        routed = ""
        if (logs / "5_2_route.json").is_file() and drc_report.is_file():
            routed = f" (detailed routing ended with {drc_count(drc_report)} DRC violations)"
        raise CheckError(f"{results}: {', '.join(missing)} missing{routed}")

    final_path = logs / "6_report.json"
    final = metrics(final_path)
    route_path = logs / "5_2_route.json"
    route = metrics(route_path)

    worst, nets = timing(folder / "timing.txt")

    drc_report = reports / "5_route_drc.rpt"
    drc = drc_count(drc_report)
    drc_metric = int(metric(route, route_path, "detailedroute__route__drc_errors"))
    if drc != drc_metric:
        raise CheckError(f"{drc_report}: {drc} violations, but the route metrics give {drc_metric}")

    row = {
        "unit": unit,
        "cells": int(metric(final, final_path, "finish__design__instance__count__stdcell")),
        "macros": int(metric(final, final_path, "finish__design__instance__count__macros")),
        "area": float(metric(final, final_path, "finish__design__instance__area")),
        "utilization": 100.0 * float(metric(final, final_path, "finish__design__instance__utilization")),
        "drc": drc,
        "antennas": int(metric(route, route_path, "detailedroute__antenna__violating__nets")),
        "routed": nets["routed"],
        "unrouted": nets["unrouted"],
    }
    for (corner, check), value in worst.items():
        row[f"{corner}_{'setup' if check == 'max' else 'hold'}"] = value

    misses = []
    if row["drc"]:
        misses.append(f"{row['drc']} DRC violations")
    if row["antennas"]:
        misses.append(f"{row['antennas']} nets with antenna violations")
    if row["unrouted"]:
        misses.append(f"{row['unrouted']} unrouted nets")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if row[f"{corner}_{kind}"] < 0:
                misses.append(f"{kind} slack {row[f'{corner}_{kind}']:.1f} ps at {corner}")
    row["misses"] = misses
    return row


COLUMNS = (
    ("Unit", "unit", "{}"),
    ("Cells", "cells", "{}"),
    ("Macros", "macros", "{}"),
    ("Area", "area", "{:.0f}"),
    ("Util %", "utilization", "{:.1f}"),
    ("WC setup", "WC_setup", "{:.1f}"),
    ("WC hold", "WC_hold", "{:.1f}"),
    ("BC setup", "BC_setup", "{:.1f}"),
    ("BC hold", "BC_hold", "{:.1f}"),
    ("DRC", "drc", "{}"),
    ("Unrouted", "unrouted", "{}"),
)


def table(rows):
    cells = [[title for title, _, _ in COLUMNS]]
    for row in rows:
        cells.append([form.format(row[key]) for _, key, form in COLUMNS])
    widths = [max(len(line[index]) for line in cells) for index in range(len(COLUMNS))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule]
    for number, line in enumerate(cells):
        lines.append("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
        if number == 0:
            lines.append(rule)
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("folders", type=Path, nargs="+")
    arguments = parser.parse_args()

    rows = []
    failures = []
    for folder in arguments.folders:
        try:
            row = summarize(folder)
        except CheckError as error:
            failures.append(f"{folder.name}: {error}")
            continue
        rows.append(row)
        for miss in row["misses"]:
            failures.append(f"{row['unit']}: {miss}")

    text = table(rows) if rows else "no unit could be read"
    print(text)
    arguments.out.parent.mkdir(parents=True, exist_ok=True)
    arguments.out.write_text(text + "\n")
    print("Slack in ps at the worst endpoint, area in um2 with macros, the router's DRC count after detailed routing.")
    for failure in failures:
        print(f"FAIL {failure}", file=sys.stderr)
    if failures:
        print(f"pnr-check: {len(failures)} failures over {len(arguments.folders)} units", file=sys.stderr)
        return 1
    print(f"pnr-check: {len(rows)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
