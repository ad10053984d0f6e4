#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test there."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
ENABLED = os.path.join(HERE, "enabled.txt")
WAIVERS = os.path.join(HERE, "waivers.tsv")
EQUIVALENT = os.path.join(HERE, "equivalent.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
RUNTIME = os.path.join(ROOT, "build", "verilator_runtime")
OPTIMIZATION = "-O1"
MAX_WAIVERS = 2


def read_reasons(path):
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}


def apply(row, tree):
    """Writes the mutant's line into the copy, or says why it cannot."""
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # The line is looked up by its text when edits above it have moved it
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_one(row, timeout, keep):
    tree = os.path.join(WORK, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    try:
        problem = apply(row, tree)
        if problem:
            return problem
        log = os.path.join(WORK, row["id"] + ".log")
        # The copy links the run-time library of the tree's own test run when
        # it is there, and takes its compile jobs from the job server of the
        # make that started this script. Each build serves one test, so its C++
        # is compiled at the lower level.
        command = [os.environ.get("MAKE", "make"), "--no-print-directory", row["test"],
                   "VERILATOR_OPT=" + OPTIMIZATION]
        if os.path.exists(os.path.join(RUNTIME, "flags.txt")):
            command.append("VERILATOR_RUNTIME=" + RUNTIME)
        try:
            with open(log, "w") as handle:
                result = subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=timeout)
        except subprocess.TimeoutExpired:
            return "survived (wall-clock time-out is no kill)"
        if result.returncode == 0:
            return "survived"
        with open(log) as handle:
            text = handle.read()
        # A build error, of Verilator or of the C++, is no kill
        if "Exiting due to" in text or "verilator_build.sh: the build in" in text:
            return "does not build"
        return "killed"
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--keep", action="store_true",
                        help="keep each mutant's copy of the tree, which is deleted after its run")
    parser.add_argument("--table", default=TABLE,
                        help="rows to run, mutants.tsv unless given (removed.tsv rechecks rows that left)")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split("#")[0].strip() for line in handle} - {""}
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print("mutants: no mutant selected", file=sys.stderr)
        return 1

    waived = read_reasons(WAIVERS)
    proved = read_reasons(EQUIVALENT)

    os.makedirs(WORK, exist_ok=True)
    counts = {"killed": 0, "proved": 0, "waived": 0, "open": 0}
    # The results also go to a file, because the caller's output may be held
    # back until the run ends.
    with open(os.path.join(WORK, "results.txt"), "w") as results:
        def report(line):
            print(line, flush=True)
            results.write(line + "\n")
            results.flush()

        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            outcomes = pool.map(lambda row: (row, run_one(row, args.timeout, args.keep)), rows)
            for row, outcome in outcomes:
                if outcome == "killed":
                    counts["killed"] += 1
                elif outcome == "survived" and row["id"] in proved:
                    counts["proved"] += 1
                    outcome = "survived, proved equivalent (%s)" % proved[row["id"]]
                elif outcome == "survived" and row["id"] in waived:
                    counts["waived"] += 1
                    outcome = "survived, waived"
                else:
                    counts["open"] += 1
                report("%s %-12s %-28s %s, log in %s" % (row["id"], row["unit"], row["test"], outcome,
                                                         os.path.relpath(os.path.join(WORK, row["id"] + ".log"), ROOT)))

        # Waivers count over the whole table, whichever rows ran
        table_waivers = len(waived)
        report("%d rows, %d killed, %d proved equivalent, %d waived, %d survived without a proof or a waiver"
               % (len(rows), counts["killed"], counts["proved"], counts["waived"], counts["open"]))
        report("%d waivers in waivers.tsv, at most %d allowed" % (table_waivers, MAX_WAIVERS))
    if counts["open"]:
        print("mutants: FAIL, %d rows neither killed, proved nor waived" % counts["open"], file=sys.stderr)
        return 1
    if table_waivers > MAX_WAIVERS:
        print("mutants: FAIL, %d waivers" % table_waivers, file=sys.stderr)
        return 1
    return 0

if __name__ == "__main__":
    sys.exit(main())
