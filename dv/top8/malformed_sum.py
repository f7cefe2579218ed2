#!/usr/bin/env python3
import argparse
import math
import pathlib
import re
import sys

HEADER = re.compile(r"^malformed_load: (\d+) pairs from seed (\d+), (\d+) bad and (\d+) redirected frames in 1000$")
PAIR = re.compile(r"^malformed pair: seed (\d+) good (\d+) (\d+) bad_cycles (\d+) all_cycles (\d+) bad_frames (\d+)$")

# The spread must be this far under the share for the verdict to count.
RESOLUTION = 3.0


def read_log(path):
    """Return the pairs of one log and the problems that keep it from counting."""
    pairs = []
    problems = []
    expected = None
    text = path.read_text(errors="replace")
    for line in text.splitlines():
        header = HEADER.match(line)
        if header:
            expected = int(header.group(1))
            if int(header.group(3)) == 0:
                problems.append("no malformed frames in this run")
            continue
        pair = PAIR.match(line)
        if pair:
            seed, good_clean, good_bad, bad_cycles, all_cycles, bad_frames = map(int, pair.groups())
            pairs.append({"seed": seed, "clean": good_clean, "bad": good_bad, "bad_cycles": bad_cycles,
                          "all_cycles": all_cycles, "bad_frames": bad_frames})
    if expected is None:
        problems.append("no malformed_load header")
    elif len(pairs) != expected:
        problems.append(f"{len(pairs)} of {expected} pairs")
    if "TEST PASSED" not in text:
        problems.append("no TEST PASSED")
    if "TEST FAILED" in text or "%Error" in text:
        problems.append("failed")
    return pairs, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="+", help="logs of the malformed_load8_part tests")
    parser.add_argument("--partial", action="store_true",
                        help="sum the pairs of unfinished logs too, still failing the verdict")
    options = parser.parse_args()

    pairs = []
    incomplete = []
    for name in options.logs:
        path = pathlib.Path(name)
        if not path.exists():
            incomplete.append(f"{name}: missing")
            continue
        found, problems = read_log(path)
        if problems:
            incomplete.append(f"{name}: " + ", ".join(problems))
        if not problems or options.partial:
            pairs += found

    seeds = [pair["seed"] for pair in pairs]
    if len(set(seeds)) != len(seeds):
        incomplete.append("a seed appears in more than one pair")
    for line in incomplete:
        print(f"not counted: {line}")
    if len(pairs) < 2:
        print("FAIL malformed load: fewer than two pairs to sum")
        return 1

    # fall as a ratio of sums, and its standard error from the spread between pairs
    clean = sum(pair["clean"] for pair in pairs)
    bad = sum(pair["bad"] for pair in pairs)
    fall = 1.0 - bad / clean
    share = sum(pair["bad_cycles"] for pair in pairs) / sum(pair["all_cycles"] for pair in pairs)
    count = len(pairs)
    residual = sum((pair["clean"] - pair["bad"] - fall * pair["clean"]) ** 2 for pair in pairs)
    spread = math.sqrt(count / (count - 1) * residual) / clean

    print("seed  good all-good  good malformed     fall    share  bad frames")
    for pair in sorted(pairs, key=lambda pair: pair["seed"]):
        print(f"{pair['seed']:4d}  {pair['clean']:13d}  {pair['bad']:14d}  {1.0 - pair['bad'] / pair['clean']:7.4f}"
              f"  {pair['bad_cycles'] / pair['all_cycles']:7.4f}  {pair['bad_frames']:10d}")
    print(f"{count} pairs: good-packet throughput falls by {fall:.4f} of the all-good rate, "
          f"share of the bad frames {share:.4f}, spread of the method {spread:.4f} (standard error)")

    resolved = spread * RESOLUTION <= share
    verdict = fall <= share and resolved and not incomplete
    if not resolved:
        print(f"FAIL malformed load: spread {spread:.4f} is not under a third of the share {share:.4f}")
    elif incomplete:
        print("FAIL malformed load: not every run counted")
    elif fall > share:
        print(f"FAIL malformed load: fall {fall:.4f} above the share {share:.4f}")
    else:
        print(f"PASS malformed load: fall {fall:.4f} within the share {share:.4f}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
