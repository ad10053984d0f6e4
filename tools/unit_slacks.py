#!/usr/bin/env python3
"""Worst slack and port slacks of unit synthesis runs or unit layouts, in tables of their own."""

import argparse
import re
import sys
from pathlib import Path

from synth_report import ESTIMATE_PATH, RunError, read, summarize

PORT_LINE = re.compile(r"[^\t]+\t(input|output)\t(-|-?\d+\.\d)")

# Max delay lines of the SDC that the flow writes with a layout
PORT_NAME = r"\[get_ports (?:\{([^{}]+)\}|([^{}\s\]]+))\]"
DELAY_LINE = re.compile(r"set_(input|output)_delay\s+(-?[\d.]+)\s+(.*)" + PORT_NAME + r"\s*")
CLOCK_LINE = re.compile(r"create_clock .*" + PORT_NAME + r"\s*")


def port_lines(folder, name):
    lines = read(folder / name).splitlines()
    if not lines or lines[0] != "port\tdirection\tslack":
        raise RunError(f"{folder}/{name}: no header line")
    for number, line in enumerate(lines[1:], 2):
        if not PORT_LINE.fullmatch(line):
            raise RunError(f"{folder}/{name}:{number}: cannot read '{line[:80]}'")
    return lines[1:]


def layout_delays(folder, unit, ports):
    """Max delay of every port bit in the SDC of the unit's finished layout."""
    path = folder / "flow" / "results" / "asap7" / unit / "base" / "6_final.sdc"
    delays = {}
    clocks = set()
    for line in read(path).splitlines():
        clock = CLOCK_LINE.fullmatch(line)
        if clock:
            clocks.add(clock.group(1) or clock.group(2))
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = DELAY_LINE.fullmatch(line)
        if not match:
            raise RunError(f"{path}: cannot read '{line[:80]}'")
        direction, delay, options, braced, bare = match.groups()
        port = braced or bare
        if " -min " in f" {options} ":
            continue
        delays[port] = (direction, float(delay))
    lines = []
    for line in ports:
        port, direction, _ = line.split("\t")
        if port in clocks:
            continue
        if port not in delays or delays[port][0] != direction:
            raise RunError(f"{path}: no max {direction} delay for {port}")
        lines.append(f"{unit}\t{port}\t{direction}\t{delays[port][1]:.1f}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ports", type=Path, required=True, help="port slacks of every unit, written")
    parser.add_argument("--worst", type=Path, help="worst slack of every unit, written")
    parser.add_argument("--layout-delays", type=Path,
                        help="max delay of every port bit in each layout's SDC, written; the port slacks"
                             " are then those of the layouts (layout_ports.tsv)")
    parser.add_argument("folders", type=Path, nargs="+",
                        help="unit folders, each with its synthesis in synth/ and the router's ports.tsv")
    arguments = parser.parse_args()
    if (arguments.worst is None) == (arguments.layout_delays is None):
        parser.error("give either --worst or --layout-delays")

    ports = ["unit\tport\tdirection\tslack"]
    worst = ["unit\tslack\tstart\tend"]
    delays = ["unit\tport\tdirection\tmax_delay"]
    try:
        # Layouts
        for folder in arguments.folders if arguments.layout_delays else []:
            unit = folder.name
            lines = port_lines(folder, "layout_ports.tsv")
            ports.extend(f"{unit}\t{line}" for line in lines)
            delays.extend(layout_delays(folder, unit, lines))
        if arguments.layout_delays:
            arguments.ports.write_text("\n".join(ports) + "\n")
            arguments.layout_delays.write_text("\n".join(delays) + "\n")
            return 0

        # Synthesis runs
        for folder in arguments.folders:
            unit = folder.name
            run = summarize(folder / "synth", [])

            # The estimate's own paths give the slack to a tenth of a ps; the
            # result line rounds it to whole ps.
            paths = [float(value) for value in ESTIMATE_PATH.findall(read(folder / "synth" / "estimate.txt"))]
            slack = min(paths) if paths and abs(min(paths) - run["slack"]) <= 1.0 else run["slack"]
            worst.append(f"{unit}\t{slack:.1f}\t{run['start']}\t{run['end']}")

            ports.extend(f"{unit}\t{line}" for line in port_lines(folder, "ports.tsv"))
    except (RunError, ValueError, KeyError) as error:
        print(f"unit_slacks: {error}", file=sys.stderr)
        return 1
    arguments.ports.write_text("\n".join(ports) + "\n")
    arguments.worst.write_text("\n".join(worst) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
