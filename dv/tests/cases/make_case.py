#!/usr/bin/env python3
"""Write one named case directory for the testbench."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cases  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?", help="case name (see --list)")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=1, help="seed of the scenes")
    parser.add_argument("--list", action="store_true", help="print the case names")
    args = parser.parse_args()
    if args.list:
        for name in cases.names():
            print(name)
        return 0
    if not args.name or not args.outdir:
        parser.error("NAME and OUTDIR are required")
    if args.name not in cases.CASES:
        print(f"unknown case {args.name}; --list gives the names", file=sys.stderr)
        return 2
    info = cases.make(args.name, args.outdir, args.seed)
    print(f"{args.name}: {info['frames_in']} frames in, {info['frames_out']} out, errors "
          f"{','.join(info['errors']) or 'none'} -> {args.outdir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
