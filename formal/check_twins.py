#!/usr/bin/env python3
"""Check that every named SVA twin reported its run, with traffic, in a simulation log."""

import re
import sys

REPORT = re.compile(r"SVA twin gsn_formal_(\w+)_checker (\S+): (\d+) cycles(?:, (\d+) (?:pixels|W beats))?"
                    r"(?:, (\d+) rows checked)?")


def main():
    if len(sys.argv) < 3:
        print("usage: check_twins.py LOG TWIN...", file=sys.stderr)
        return 2
    log, names = sys.argv[1], sys.argv[2:]
    seen = {}
    with open(log) as handle:
        for line in handle:
            match = REPORT.search(line)
            if match:
                name, path, cycles, events, rows = match.groups()
                seen.setdefault(name, []).append((path, int(cycles), None if events is None else int(events),
                                                  None if rows is None else int(rows)))
    failed = 0
    for name in names:
        reports = seen.get(name, [])
        if not reports:
            print(f"twins: gsn_formal_{name}_checker did not report in {log}", file=sys.stderr)
            failed += 1
            continue
        for path, cycles, events, rows in reports:
            quiet = cycles == 0 or events == 0 or rows == 0
            print(f"{'FAIL' if quiet else 'PASS'} {name} {path}: {cycles} cycles"
                  + ("" if events is None else f", {events} events")
                  + ("" if rows is None else f", {rows} rows checked"))
            failed += quiet
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
