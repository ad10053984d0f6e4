#!/usr/bin/env python3
"""Worst slack and port slacks of unit synthesis runs, in tables of their own."""

import argparse
import re
import sys
from pathlib import Path

from synth_report import ESTIMATE_PATH, RunError, read, summarize

PORT_LINE = re.compile(r"[^\t]+\t(input|output)\t(-|-?\d+\.\d)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ports", type=Path, required=True, help="port slacks of every unit, written")
    parser.add_argument("--worst", type=Path, required=True, help="worst slack of every unit, written")
    parser.add_argument("folders", type=Path, nargs="+",
                        help="unit folders, each with its synthesis in synth/ and the router's ports.tsv")
    arguments = parser.parse_args()

    ports = ["unit\tport\tdirection\tslack"]
    worst = ["unit\tslack\tstart\tend"]
    try:
        for folder in arguments.folders:
            unit = folder.name
            run = summarize(folder / "synth", [])

            # The estimate's own paths give the slack to a tenth of a ps; the
            # result line rounds it to whole ps.
            paths = [float(value) for value in ESTIMATE_PATH.findall(read(folder / "synth" / "estimate.txt"))]
            slack = min(paths) if paths and abs(min(paths) - run["slack"]) <= 1.0 else run["slack"]
            worst.append(f"{unit}\t{slack:.1f}\t{run['start']}\t{run['end']}")

            lines = read(folder / "ports.tsv").splitlines()
            if not lines or lines[0] != "port\tdirection\tslack":
                raise RunError(f"{folder}/ports.tsv: no header line")
            for number, line in enumerate(lines[1:], 2):
                if not PORT_LINE.fullmatch(line):
                    raise RunError(f"{folder}/ports.tsv:{number}: cannot read '{line[:80]}'")
                ports.append(f"{unit}\t{line}")
    except (RunError, ValueError, KeyError) as error:
        print(f"unit_slacks: {error}", file=sys.stderr)
        return 1
    arguments.ports.write_text("\n".join(ports) + "\n")
    arguments.worst.write_text("\n".join(worst) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
