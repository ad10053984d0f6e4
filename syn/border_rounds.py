#!/usr/bin/env python3
"""Border budget table balanced over rounds of unit synthesis."""

import argparse
import shutil
import subprocess
import sys
import time
from pathlib import Path

import border_budgets
from border_budgets import TableError


def read_worst(path):
    """Unit to (slack, start, end) from the table of worst slacks."""
    lines = Path(path).read_text().splitlines()
    if not lines or lines[0] != "unit\tslack\tstart\tend":
        raise TableError(f"{path}: no header line")
    worst = {}
    for line in lines[1:]:
        unit, slack, start, end = line.split("\t")
        worst[unit] = (float(slack), start, end)
    return worst


def synthesize(make, jobs, units, folder, table):
    targets = [f"border-unit-{unit}" for unit in units]
    command = [*make.split(), "--no-print-directory", f"-j{jobs}", "NPROC=1", f"PNR_DIR={folder}",
               f"GSN_UNIT_BUDGETS={Path(table).resolve()}", *targets]
    start = time.monotonic()
    result = subprocess.run(command, stdin=subprocess.DEVNULL)
    if result.returncode != 0:
        raise TableError(f"unit synthesis in {folder} failed")
    return time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--times", required=True, help="border times of the router")
    parser.add_argument("--top", required=True, help="gsn_top.v, for the modules of its instances")
    parser.add_argument("--units", required=True, help="modules that gsn_top instantiates")
    parser.add_argument("--work", required=True, help="folder of the rounds")
    parser.add_argument("--rounds", type=int, default=3, help="rounds of unit synthesis at most")
    parser.add_argument("--make", default="make", help="make command for the unit synthesis")
    parser.add_argument("--read", required=True,
                        help="command that writes the port slacks (--ports) and worst slacks (--worst)"
                             " of unit synthesis folders")
    parser.add_argument("--jobs", type=int, default=2, help="unit runs at a time")
    parser.add_argument("--out", required=True, help="table of budgets to write")
    arguments = parser.parse_args()
    units = arguments.units.split()
    work = Path(arguments.work)

    try:
        # Rounds
        # Round N synthesizes every unit with the table balanced by the
        # slacks of rounds 1 to N-1; the first takes the proportional split.
        slack_files = []
        measured = []
        for number in range(1, arguments.rounds + 1):
            folder = work / f"round{number}"
            folder.mkdir(parents=True, exist_ok=True)
            table = folder / "budgets.tsv"
            result = border_budgets.budgets(arguments.times, arguments.top, slack_files)
            border_budgets.write_table(table, result, arguments.times, "syn/border_rounds.py")
            shutil.copy(Path(__file__).with_name("gsn_unit_borders.tcl"), folder)
            if result["history"]:
                print(f"round {number}: {result['history'][-1]['moved']} nets moved by the slacks of"
                      f" round {number - 1}")

            seconds = synthesize(arguments.make, arguments.jobs, units, folder, table)
            slack_file = folder / "slacks.tsv"
            worst_file = folder / "worst.tsv"
            command = [*arguments.read.split(), "--ports", str(slack_file), "--worst", str(worst_file),
                       *(str(folder / unit) for unit in units)]
            if subprocess.run(command, stdin=subprocess.DEVNULL).returncode != 0:
                raise TableError(f"the unit runs of {folder} cannot be read")
            worst = read_worst(worst_file)
            if sorted(worst) != sorted(units):
                raise TableError(f"{worst_file} does not list every unit")
            slack_files.append(slack_file)
            lowest = min(slack for slack, _, _ in worst.values())

            # Border nets whose two sides have a negative slack together
            unbalanced = border_budgets.budgets(arguments.times, arguments.top,
                                                slack_files)["history"][-1]["unbalanced"]
            lines = [f"{driver}\t{driver_slack:.1f}\t{load}\t{load_slack:.1f}\t{total:.1f}"
                     for total, driver, driver_slack, load, load_slack in unbalanced]
            (folder / "unbalanced.tsv").write_text("driver\tslack\tload\tslack\tsum\n"
                                                   + "".join(line + "\n" for line in lines))
            measured.append((number, lowest, result, worst, unbalanced))

            print(f"round {number}: unit synthesis {seconds:.0f} s, worst slack {lowest:.1f} ps,"
                  f" {sum(1 for path in worst.values() if path[0] < 0)} of {len(units)} units miss,"
                  f" {len(unbalanced)} border nets with a negative summed slack")
            for unit in units:
                slack, start, end = worst[unit]
                print(f"  {unit:16s} {slack:8.1f}  {start} to {end}")
            if lowest >= 0:
                break

        # The round with the best worst slack over all units
        number, lowest, result, worst, unbalanced = max(measured, key=lambda item: (item[1], -item[0]))
        notes = [f"Round {item[0]} of unit synthesis: worst unit slack {item[1]:.1f} ps,"
                 f" {len(item[4])} border nets with a negative summed slack." for item in measured]
        notes.append(f"This is the table that round {number} synthesized.")
        border_budgets.write_table(arguments.out, result, arguments.times, "syn/border_rounds.py", notes)

        # Nets that no split can mend, in the round of this table
        print(f"{len(unbalanced)} border nets with a negative summed slack in round {number}:")
        for total, driver, driver_slack, load, load_slack in unbalanced:
            print(f"  {driver} ({driver_slack:.1f}) to {load} ({load_slack:.1f}): {total:.1f} ps")
    except (TableError, OSError) as error:
        print(f"border_rounds.py: {error}", file=sys.stderr)
        return 1
    print(f"border_rounds.py: table of round {number} (worst slack {lowest:.1f} ps) in {arguments.out}")
    border_budgets.summary(result, arguments.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
