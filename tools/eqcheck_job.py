#!/usr/bin/env python3
"""Job file of the equivalence checker for one unit, on standard output."""

import argparse
import sys
from pathlib import Path

# Findings of the reference that leave a value open in the RTL
OPEN_VALUES = {"x", "undriven", "full_case", "parallel_case", "z"}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--budget", type=int, required=True)
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--findings", type=Path, required=True)
    parser.add_argument("--lib", action="append", required=True)
    arguments = parser.parse_args()

    kinds = set()
    for line in arguments.findings.read_text().splitlines():
        words = line.split()
        if words:
            kinds.add(words[0])
    if "stop" in kinds:
        print(f"{arguments.findings}: the reference was not written", file=sys.stderr)
        return 1
    open_kinds = sorted(kinds & OPEN_VALUES)

    libraries = ", ".join(f"'{path}'" for path in arguments.lib)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{arguments.top}'",
        f"verilog_design2_top: '{arguments.top}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        # An x of the RTL (a read past a RAM's depth, say) may take any value
        # in the netlist only where the reference says that the RTL has one.
        f"golden_x: {'dont_care' if open_kinds else 'free'}",
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        f"budget_wall_s: {arguments.budget}",
        f"threads: {arguments.threads}",
        "report_json: 'report.json'",
    ]
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
