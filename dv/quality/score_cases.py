#!/usr/bin/env python3
"""Disparity quality of replayed quality cases, scored from the words the RTL sent."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from quality_run import GOOD_SHARE_TARGET, RMS_SCENES, RMS_TARGET  # noqa: E402
from scenes import gsn_quality  # noqa: E402


def read_words(path):
    with open(path) as source:
        return [int(line.split()[0], 16) for line in source if line.strip()]


def score_case(folder):
    """Result row of one case folder, or a reason it cannot be scored."""
    with open(os.path.join(folder, "case_info.json")) as source:
        info = json.load(source)
    observed_path = os.path.join(folder, "observed_out.txt")
    if not os.path.exists(observed_path):
        return None, f"{info['name']}: no observed_out.txt (the run did not finish)"
    expected = read_words(os.path.join(folder, "expected_out.txt"))
    observed = read_words(observed_path)
    size = info["width"] * info["height"]
    if len(observed) < size:
        return None, f"{info['name']}: {len(observed)} words observed, a frame has {size}"
    model = np.load(os.path.join(folder, "model.npz"))
    words = np.array(observed[:size], dtype=np.int64).reshape(info["height"], info["width"])
    result = gsn_quality.quality(words, model["truth_0"], model["mask_0"])
    name = info["name"]
    kind = name.split("_")[1]
    result.update(name=name, kind=kind, exact=observed == expected,
                  model=info["frames"][0]["model_quality"])
    return result, None


def table(results):
    lines = ["| Case | Pixels scored | Within 1, RTL | RMS, RTL | Within 1, model | RMS, model | Words |",
             "|---|---|---|---|---|---|---|"]
    for result in results:
        model = result["model"]
        lines.append(f"| {result['name']} | {result['pixels']} | {100 * result['good_share']:.2f}% | "
                     f"{result['rms']:.3f} | {100 * model['good_share']:.2f}% | {model['rms']:.3f} | "
                     f"{'as the model' if result['exact'] else 'differ'} |")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="case folders after the testbench has run")
    args = parser.parse_args()
    results, problems = [], []
    for folder in args.folders:
        result, problem = score_case(folder)
        if problem:
            problems.append(problem)
        else:
            results.append(result)
            if not result["exact"]:
                problems.append(f"{result['name']}: observed words differ from the model's")
    print(table(results))
    print(f"Targets at full size: within 1 at least {100 * GOOD_SHARE_TARGET:.0f}%, RMS at most "
          f"{RMS_TARGET} pixel on the {', '.join(RMS_SCENES)} scene")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
