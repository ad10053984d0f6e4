#!/usr/bin/env python3
"""Line, branch and cover-point report of the merged Verilator coverage."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
POINT = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b")


def fail(message):
    print("coverage: " + message, file=sys.stderr)
    sys.exit(1)


def shipped_files():
    """The RTL files of rtl/gsn.f, as paths from the repository root."""
    names = []
    with open(os.path.join(ROOT, "rtl", "gsn.f")) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("//", "+", "-")):
                names.append("rtl/" + line)
    return names


def counted_code(name):
    """Whether a file holds code that line and branch coverage count. Verilator
    writes no line point for instances, nets or continuous assignments, so a
    file of those alone (gsn_top.v) leaves no data even when a build ran it. A
    ?: may count as a branch, so a file with one is still expected to have data."""
    with open(os.path.join(ROOT, name)) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    return re.search(r"\balways\w*\b|\binitial\b|\?", text) is not None


def read_table(path, columns):
    """Rows of a file of fields split by ' | ', comments and blank lines left out."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split(" | ")]
            if len(fields) != columns or not all(fields):
                fail("%s:%d: expected %d fields split by ' | '" % (path, number, columns))
            rows.append((number, fields))
    return rows


def excluded_lines(path):
    """Lines excluded, by file. Each range is found from the text of its first
    and last lines, so that edits above it do not move it."""
    lines = {}
    for number, (name, first, last, reason) in read_table(path, 4):
        try:
            with open(os.path.join(ROOT, name)) as handle:
                source = [line.strip() for line in handle.read().split("\n")]
        except OSError:
            fail("%s:%d: no file %s" % (path, number, name))
        found = [index for index, line in enumerate(source) if line == first]
        if len(found) != 1:
            fail("%s:%d: '%s' is on %d lines of %s, not on exactly one" % (path, number, first, len(found), name))
        ends = [index for index in range(found[0], len(source)) if source[index] == last]
        if not ends:
            fail("%s:%d: no line '%s' at or after '%s' in %s" % (path, number, last, first, name))
        lines.setdefault(name, set()).update(range(found[0] + 1, ends[0] + 2))
    return lines


def merge(folders, work):
    files = sorted(name for data in folders for name in glob.glob(os.path.join(data, "*.dat")))
    runs = [name for name in files if os.path.getsize(name) > 0]
    empty = len(files) - len(runs)
    if not runs:
        fail("no coverage data in %s; run make test COVERAGE=1 first" % " ".join(folders))
    os.makedirs(work, exist_ok=True)
    merged = os.path.join(work, "merged.dat")
    info = os.path.join(work, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + runs, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True,
                   stdout=subprocess.DEVNULL)
    return runs, empty, merged, info


def read_points(merged):
    """Points of the merged data: code points by file and user points by checker and name.

    A code point is one block or branch arm of a file, merged over every
    instance and parameter set of its module, and hit when any of them was.
    Branch arms are the if and else arms, the arms of ?: and the items of case
    and else-if chains. A line is hit when a hit point spans it."""
    code = {}
    users = {}
    with open(merged, errors="replace") as handle:
        for record in handle:
            if not record.startswith("C '"):
                continue
            key, count = record[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            count = int(count)
            kind = fields.get("t")
            name = os.path.relpath(os.path.abspath(os.path.join(ROOT, fields.get("f", ""))), ROOT)
            if kind == "user":
                point = (os.path.basename(name), fields.get("o", ""))
                users[point] = users.get(point, 0) + count
                continue
            comment = fields.get("o", "")
            branch = kind == "branch" or comment in ("case", "elsif", "if", "else")
            lines = []
            for span in fields.get("S", fields.get("l", "0")).split(","):
                low, _, high = span.partition("-")
                lines.extend(range(int(low), int(high or low) + 1))
            point = (int(fields.get("l", "0")), fields.get("n", ""), comment, branch)
            entry = code.setdefault(name, {}).setdefault(point, [0, lines])
            entry[0] += count
    return code, users


def tally(points, skip):
    """Lines and branch arms of one file, with and without hits, the excluded lines left out."""
    lines = {}
    arms = [0, 0]
    for (line, _, _, branch), (count, spans) in points.items():
        if line in skip:
            continue
        if branch:
            arms[0] += 1
            arms[1] += count > 0
        for number in spans:
            if number not in skip:
                lines[number] = lines.get(number, False) or count > 0
    return [len(lines), sum(lines.values()), arms[0], arms[1]]


def listed_points():
    """The cover points written in dv/checkers/gsn_cover_*.sv."""
    points = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "gsn_cover_*.sv"))):
        with open(path) as handle:
            for line in handle:
                match = POINT.match(line)
                if match:
                    points.append((os.path.basename(path), match.group(1)))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, action="append", help="folder of the runs' .dat files")
    parser.add_argument("--work", required=True, help="folder for the merged files and the report")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="the test plan's cover points")
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    parser.add_argument("--unit-floor", type=float, required=True,
                        help="least line and branch share of every file")
    args = parser.parse_args()

    excluded = excluded_lines(args.exclusions)
    runs, empty, merged, info = merge(args.data, args.work)
    code, counts = read_points(merged)
    problems = []
    report = []

    tests = sorted({os.path.basename(run).split(".")[0] for run in runs})
    report.append("Runs merged: %d from %d tests, %d left no data (a run that stopped early)"
                  % (len(runs), len(tests), empty))
    report.append("")
    report.append("%-28s %7s %7s %7s %9s %9s %7s %9s" % ("File", "Lines", "Hit", "Line %", "Branches", "Hit",
                                                         "Br %", "Excluded lines and arms"))
    total = [0, 0, 0, 0]
    for name in shipped_files():
        if name not in code and not counted_code(name):
            report.append("%-28s no code to count" % name)
            continue
        if name not in code:
            problems.append("%s has no coverage data, so no build that ran compiled it" % name)
            report.append("%-28s no data" % name)
            continue
        used = tally(code[name], excluded.get(name, set()))
        whole = tally(code[name], set())
        dropped = whole[0] - used[0] + whole[2] - used[2]
        total = [a + b for a, b in zip(total, used)]
        line_share = percent(used[1], used[0])
        branch_share = percent(used[3], used[2])
        report.append("%-28s %7d %7d %6.1f%% %9d %9d %6.1f%% %9d" % (name, used[0], used[1], line_share, used[2],
                                                                   used[3], branch_share, dropped))
        if line_share < args.unit_floor or branch_share < args.unit_floor:
            problems.append("%s is below the floor of %.0f%% (lines %.1f%%, branches %.1f%%)"
                            % (name, args.unit_floor, line_share, branch_share))
    line_share = percent(total[1], total[0])
    branch_share = percent(total[3], total[2])
    report.append("%-28s %7d %7d %6.1f%% %9d %9d %6.1f%%" % ("Total", total[0], total[1], line_share, total[2],
                                                             total[3], branch_share))
    if line_share < args.line_goal:
        problems.append("lines at %.1f%%, below %.0f%%" % (line_share, args.line_goal))
    if branch_share < args.branch_goal:
        problems.append("branches at %.1f%%, below %.0f%%" % (branch_share, args.branch_goal))

    # Cover points
    report.append("")
    report.append("%-24s %-32s %12s" % ("Checker", "Cover point", "Hits"))
    written = listed_points()
    for checker, point in written:
        count = counts.get((checker, point))
        report.append("%-24s %-32s %12s" % (checker, point, "not built" if count is None else count))
        if count is None:
            problems.append("cover point %s of %s is in no build that ran" % (point, checker))
        elif count == 0:
            problems.append("cover point %s of %s was never hit" % (point, checker))
    report.append("")
    report.append("Test plan items")
    for number, (item, checker, point) in read_table(args.plan, 3):
        known = (checker, point) in written
        count = counts.get((checker, point), 0)
        state = "hit" if known and count else ("not written" if not known else "missed")
        report.append("  %-60s %s %s" % (item, point, state))
        if not known:
            problems.append("test plan item '%s' names %s of %s, which is not written" % (item, point, checker))

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.work, "report.txt"), "w") as handle:
        handle.write(text)
        for problem in problems:
            handle.write("FAIL " + problem + "\n")
    sys.stdout.write(text)
    for problem in problems:
        print("FAIL " + problem)
    if problems:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
