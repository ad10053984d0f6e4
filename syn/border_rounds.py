#!/usr/bin/env python3
"""Border budget table balanced over rounds of unit synthesis, and moved once more by the port slacks
of the unit layouts."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import border_budgets
from border_budgets import TableError, digest

LAYOUT_LABEL = "the routed unit layouts at WC"
TIMES_DIGEST = re.compile(r"# units kept whole \(build/border/times\.tsv, sha256 (\w+)\)\.")
SYNTHESIS_STEP = re.compile(r"# Balanced by the port slacks of unit synthesis round (\d+) \(sha256 (\w+)\)")
CHOSEN_ROUND = re.compile(r"# This is the table that round (\d+) synthesized\.")
RECORD_BASE = re.compile(r"# The unit layouts were made with the border table of sha256 (\w+)\.")


def units_short(worst):
    """How many units of a table of worst slacks miss their budget."""
    return sum(1 for slack, _, _ in worst.values() if slack < 0)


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


def comments(path):
    return [line for line in Path(path).read_text().splitlines() if line.startswith("#")]


def body(path):
    return [line for line in Path(path).read_text().splitlines() if not line.startswith("#")]


def layout_notes(notes, number, base_digest):
    kept = [note for note in notes if not note.startswith("This is the table")]
    return kept + [f"The unit layouts were made with the table that round {number} synthesized"
                   f" (sha256 {base_digest}), and the last step moves its splits by their port slacks."]


def apply_layout(times, top, slack_files, number, notes, base, record, out):
    """The table of the last synthesis round, moved by the port slacks of the layouts made with it."""
    named = [match.group(1) for match in map(RECORD_BASE.fullmatch, comments(record)) if match]
    if named != [digest(base)]:
        raise TableError(f"{record} was measured on layouts made with the table of sha256"
                         f" {' '.join(named) or '(none named)'}, not with {base} (sha256 {digest(base)})")
    labels = [f"unit synthesis round {index}" for index in range(1, len(slack_files) + 1)] + [LAYOUT_LABEL]
    result = border_budgets.budgets(times, top, [*slack_files, record], labels)
    border_budgets.write_table(out, result, times, "syn/border_rounds.py",
                               layout_notes(notes, number, digest(base)))
    return result


def layout_round(arguments):
    """Moves the committed table by the port slacks of the layouts that were made with it."""
    base = Path(arguments.base)
    header = comments(base)
    if any(LAYOUT_LABEL in line for line in header):
        raise TableError(f"{base} already holds a layout round; make border-budgets first")

    # The synthesis rounds behind the table, by the digests of its header
    times_digests = [match.group(1) for match in map(TIMES_DIGEST.fullmatch, header) if match]
    if times_digests != [digest(arguments.times)]:
        raise TableError(f"{base} was not made from {arguments.times} (sha256 {digest(arguments.times)})")
    slack_files = []
    for match in filter(None, map(SYNTHESIS_STEP.match, header)):
        path = Path(arguments.work) / f"round{match.group(1)}" / "slacks.tsv"
        if not path.exists() or digest(path) != match.group(2):
            raise TableError(f"{path} is not the port slack table of round {match.group(1)} that {base} names")
        slack_files.append(path)
    chosen = [int(match.group(1)) for match in map(CHOSEN_ROUND.fullmatch, header) if match]
    if len(chosen) != 1:
        raise TableError(f"{base} names no round of unit synthesis as its own")
    notes = [line[2:] for line in header if line.startswith(("# Round ", "# This is the table"))]
    folder = Path(arguments.out).parent
    folder.mkdir(parents=True, exist_ok=True)
    again = folder / "synthesis_budgets.tsv"
    result = border_budgets.budgets(arguments.times, arguments.top, slack_files)
    border_budgets.write_table(again, result, arguments.times, "syn/border_rounds.py", notes)
    if again.read_text() != base.read_text():
        raise TableError(f"{base} is not the table that its rounds give again ({again})")

    # Every layout was made with that table
    delays = {}
    for line in body(arguments.layout_delays)[1:]:
        module, port, direction, delay = line.split("\t")
        delays[(module, port)] = (direction, float(delay))
    differ = [key for key, (direction, delay, _) in result["rows"].items()
              if key not in delays or delays[key][0] != direction or abs(delays[key][1] - delay) > 0.05]
    if differ or len(delays) != len(result["rows"]):
        raise TableError(f"the layouts' SDCs do not give the delays of {base} on {len(differ)} port bits,"
                         f" such as {', '.join(' '.join(key) for key in differ[:5])}")

    # The port slacks, kept with the table that the layouts were made with
    ports = body(arguments.layout_ports)
    lines = ["# Generated by syn/border_rounds.py. Do not edit.",
             "# Worst setup slack in ps at WC through every unit port bit, from the routed and extracted unit",
             "# layouts with the SDC that the layout flow wrote (build/pnr, make border-layout-round).",
             f"# The unit layouts were made with the border table of sha256 {digest(base)}."]
    Path(arguments.record).write_text("\n".join(lines + ports) + "\n")
    result = apply_layout(arguments.times, arguments.top, slack_files, chosen[0], notes, base,
                          arguments.record, arguments.out)

    # What the layout step moved
    step = result["history"][-1]
    layout_slacks = border_budgets.read_slacks(arguments.record)
    print(f"layout round: {step['moved']} nets moved, {len(step['unbalanced'])} with a negative summed slack")
    for unit in sorted({module for module, _ in layout_slacks}):
        timed = [(slack, port) for (module, port), (_, slack) in layout_slacks.items()
                 if module == unit and slack is not None]
        if timed:
            slack, port = min(timed)
            print(f"  {unit:16s} worst port {slack:8.1f}  {port}")
    print("  largest moves of the split (+ gives the loads less time):")
    for move, net, driver, driver_slack, load, load_slack in \
            sorted(step["moves"], key=lambda item: -abs(item[0]))[:arguments.show]:
        print(f"    {move:+7.1f}  {driver} ({driver_slack:.1f}) to {load} ({load_slack:.1f})")
    for total, driver, driver_slack, load, load_slack in step["unbalanced"]:
        print(f"  negative sum: {driver} ({driver_slack:.1f}) to {load} ({load_slack:.1f}): {total:.1f} ps")
    print(f"border_rounds.py: layout round in {arguments.out}, port slacks in {arguments.record}")
    border_budgets.summary(result, arguments.out)
    return 0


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
    parser.add_argument("--layout-slacks",
                        help="port slacks of the unit layouts, as a layout round kept them, to move the"
                             " table of the chosen round by")
    parser.add_argument("--base", help="layout round: the table that the unit layouts were made with")
    parser.add_argument("--layout-ports", help="layout round: port slacks of every unit layout")
    parser.add_argument("--layout-delays", help="layout round: max delays of every unit layout's SDC")
    parser.add_argument("--record", help="layout round: the port slacks kept with their table, written")
    parser.add_argument("--show", type=int, default=20, help="layout round: moves listed")
    parser.add_argument("--make", default="make", help="make command for the unit synthesis")
    parser.add_argument("--read",
                        help="command that writes the port slacks (--ports) and worst slacks (--worst)"
                             " of unit synthesis folders")
    parser.add_argument("--jobs", type=int, default=2, help="unit runs at a time")
    parser.add_argument("--out", required=True, help="table of budgets to write")
    arguments = parser.parse_args()
    units = arguments.units.split()
    work = Path(arguments.work)
    layout = [arguments.base, arguments.layout_ports, arguments.layout_delays, arguments.record]
    if any(layout):
        if not all(layout):
            parser.error("a layout round needs --base, --layout-ports, --layout-delays and --record")
        try:
            return layout_round(arguments)
        except (TableError, OSError, ValueError) as error:
            print(f"border_rounds.py: {error}", file=sys.stderr)
            return 1
    if not arguments.read:
        parser.error("the rounds of unit synthesis need --read")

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
                  f" {units_short(worst)} of {len(units)} units miss,"
                  f" {len(unbalanced)} border nets with a negative summed slack")
            for unit in units:
                slack, start, end = worst[unit]
                print(f"  {unit:16s} {slack:8.1f}  {start} to {end}")
            if lowest >= 0:
                break

        # The round in which the fewest units miss, and of those the one with
        # the best worst slack over all units. A round that leaves one unit a
        # little further short is worth more than one that leaves several short.
        number, lowest, result, worst, unbalanced = max(
            measured, key=lambda item: (-units_short(item[3]), item[1], -item[0]))
        notes = [f"Round {item[0]} of unit synthesis: {units_short(item[3])} of {len(units)} units miss, worst unit"
                 f" slack {item[1]:.1f} ps, {len(item[4])} border nets with a negative summed slack."
                 for item in measured]
        notes.append(f"This is the table that round {number} synthesized.")
        if arguments.layout_slacks:
            # The layout round on top of the chosen round's table
            base = work / "synthesis_budgets.tsv"
            border_budgets.write_table(base, result, arguments.times, "syn/border_rounds.py", notes)
            result = apply_layout(arguments.times, arguments.top, slack_files[:number - 1], number, notes, base,
                                  arguments.layout_slacks, arguments.out)
        else:
            border_budgets.write_table(arguments.out, result, arguments.times, "syn/border_rounds.py", notes)

        # Nets that no split can mend, in the round of this table
        print(f"{len(unbalanced)} border nets with a negative summed slack in round {number}:")
        for total, driver, driver_slack, load, load_slack in unbalanced:
            print(f"  {driver} ({driver_slack:.1f}) to {load} ({load_slack:.1f}): {total:.1f} ps")
    except (TableError, OSError) as error:
        print(f"border_rounds.py: {error}", file=sys.stderr)
        return 1
    moved = " moved by the unit layouts" if arguments.layout_slacks else ""
    print(f"border_rounds.py: table of round {number} (worst slack {lowest:.1f} ps){moved} in {arguments.out}")
    border_budgets.summary(result, arguments.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
