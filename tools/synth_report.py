#!/usr/bin/env python3
"""Summary of gatesyn runs made by synth.tcl, one line per run."""

import argparse
import json
import re
import sys
from pathlib import Path

RESULT = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ps is (?:met with ([\d.]+) ps to spare|missed by ([\d.]+) ps)"
)
HEADROOM = re.compile(r"\[FLOW-041\] .*? a build for speed would have some (\d+) ps to spare")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);")
IDEAL = re.compile(r"^(worst slack|total negative slack) (\S+)$", re.M)
ESTIMATE_PATH = re.compile(r"^Path from .*slack (\S+)$", re.M)


class RunError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise RunError(f"{path}: {error.strerror}") from error


def register(pin):
    """u_pacer.step_reg[0]$_DFFE_PP_/QN -> u_pacer.step_reg[0]"""
    return re.sub(r"\$[^/]*", "", pin).rsplit("/", 1)[0]


def summarize(folder, macros, margin=0.0):
    record = json.loads(read(folder / "run.json"))
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise RunError(f"{folder}: run ended {record.get('end')}, exit code {record.get('exit_code')}")

    log = read(folder / "synth.log")
    found = RESULT.search(log)
    if not found:
        raise RunError(f"{folder}/synth.log: no result line (FLOW-040) in a form this script reads")
    cells, registers, area, period, spare, missed = found.groups()
    # The margin held back by the constraints counts as slack against the clock
    slack = (float(spare) if spare is not None else -float(missed)) + margin

    latest = LATEST.search(log)
    if not latest:
        raise RunError(f"{folder}/synth.log: no latest path (FLOW-046)")

    headroom = HEADROOM.search(log)

    ideal = dict(IDEAL.findall(read(folder / "results.txt")))
    if len(ideal) != 2:
        raise RunError(f"{folder}/results.txt: no worst or total negative slack")

    macro_count = 0
    macro_area = 0.0
    for line in read(folder / "cells.txt").splitlines():
        words = line.split()
        if len(words) == 3 and words[2] in macros:
            macro_count += int(words[0])
            macro_area += float(words[1])

    return {
        "name": folder.name,
        "cells": int(cells),
        "registers": int(registers),
        "area": float(area),
        "macros": macro_count,
        "macro_area": macro_area,
        "period": float(period),
        "slack": slack,
        "margin": margin,
        "relaxed": "[FLOW-042]" in log,
        "headroom": int(headroom.group(1)) if headroom else None,
        "ideal_wns": float(ideal["worst slack"]),
        "ideal_tns": float(ideal["total negative slack"]),
        "start": register(latest.group(1)),
        "end": register(latest.group(2)),
        "folder": folder,
    }


def table(runs):
    head = ("Run", "Clock", "Cells", "Regs", "Area um2", "Macros", "Macro um2", "Slack ps", "Margin ps", "Headroom ps", "Ideal WNS", "Ideal TNS", "Latest path")
    rows = [head]
    for run in runs:
        rows.append((
            run["name"],
            "met" if run["slack"] >= 0 else "missed",
            str(run["cells"]),
            str(run["registers"]),
            f"{run['area']:.0f}",
            str(run["macros"]),
            f"{run['macro_area']:.0f}",
            f"{run['slack']:.0f}" + (" (FLOW-042)" if run["relaxed"] else ""),
            f"{run['margin']:.0f}",
            "" if run["headroom"] is None else str(run["headroom"]),
            f"{run['ideal_wns']:.0f}",
            f"{run['ideal_tns']:.0f}",
            f"{run['start']} -> {run['end']}",
        ))
    if len(runs) > 1:
        rows.append((
            "sum",
            "met" if all(run["slack"] >= 0 for run in runs) else "missed",
            str(sum(run["cells"] for run in runs)),
            str(sum(run["registers"] for run in runs)),
            f"{sum(run['area'] for run in runs):.0f}",
            str(sum(run["macros"] for run in runs)),
            f"{sum(run['macro_area'] for run in runs):.0f}",
            "", "", "", "", "", "",
        ))
    widths = [max(len(row[column]) for row in rows) for column in range(len(head))]
    lines = []
    for index, row in enumerate(rows):
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
        if index == 0:
            lines.append("  ".join("-" * width for width in widths))
    return "\n".join(lines) + "\n"


def worst_paths(run, count):
    """The paths behind the estimate, as report_estimate lists them."""
    text = read(run["folder"] / "estimate.txt")
    blocks = re.split(r"\n(?=Path from )", text)
    paths = [block for block in blocks if block.startswith("Path from ")]
    return paths[:count]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="table to write")
    parser.add_argument("--macros", required=True, help="macro cell names, blank-separated")
    parser.add_argument("--paths", type=int, default=2, help="worst paths to print per missed run")
    parser.add_argument("--margin", type=float, default=0.0,
                        help="ps of the period that the constraints held back from the runs")
    parser.add_argument("folders", nargs="+", type=Path)
    arguments = parser.parse_args()

    macros = set(arguments.macros.split())
    runs = []
    errors = []
    for folder in arguments.folders:
        try:
            runs.append(summarize(folder, macros, arguments.margin))
        except (RunError, ValueError, KeyError) as error:
            errors.append(str(error))

    text = table(runs)
    arguments.out.write_text(text)
    print(text, end="")

    missed = [run for run in runs if run["slack"] < 0]
    for run in missed:
        print(f"\n{run['name']} misses the clock by {-run['slack']:.0f} ps; worst paths of the estimate "
              f"({run['folder']}/estimate.txt):\n")
        if run["margin"]:
            print(f"Slack in the estimate counts from the clock less the margin of {run['margin']:.0f} ps.\n")
        if run["relaxed"]:
            print("The clock is out of reach (FLOW-042), so the other paths were built for the period in "
                  "reach and may miss by as much. Mend the worst path first.\n")
        for path in worst_paths(run, arguments.paths):
            print(path.rstrip() + "\n")
    for error in errors:
        print(f"synth_report: {error}", file=sys.stderr)
    if errors or missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
