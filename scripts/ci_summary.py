#!/usr/bin/env python3
"""Add up the summary line of every runner in a CI log and print one overall line.

Fails when the build failed, a runner failed or is missing, a summary line appears twice, or
nothing passed at all."""
import argparse
import re
import sys

SUMMARY = re.compile(r"^([A-Za-z][\w-]*): (\d+) passed, (\d+) failed, (\d+) known failures$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--status", type=int, required=True, help="exit status of the build")
    parser.add_argument("--expect", required=True, help="comma-separated runner labels")
    args = parser.parse_args()

    counts = {}
    repeated = []
    with open(args.log, errors="replace") as handle:
        for line in handle:
            match = SUMMARY.match(line.strip())
            if not match:
                continue
            label = match.group(1)
            if label in counts:
                repeated.append(label)
            counts[label] = tuple(int(match.group(index)) for index in (2, 3, 4))

    expected = [label for label in args.expect.split(",") if label]
    missing = [label for label in expected if label not in counts]
    unexpected = sorted(set(counts) - set(expected))
    passed = sum(count[0] for count in counts.values())
    failed = sum(count[1] for count in counts.values())
    known = sum(count[2] for count in counts.values())

    for label in expected:
        if label in counts:
            print(f"  {label:<16} {counts[label][0]:>6} passed {counts[label][1]:>4} failed "
                  f"{counts[label][2]:>3} known failures")
    problems = []
    if args.status:
        problems.append(f"the build exited with status {args.status}")
    if missing:
        problems.append("no summary from " + ", ".join(missing))
    if unexpected:
        problems.append("summary from a runner not listed: " + ", ".join(unexpected))
    if repeated:
        problems.append("summary printed twice: " + ", ".join(sorted(set(repeated))))
    if passed == 0:
        problems.append("nothing passed")
    for problem in problems:
        print(f"ci: {problem}")
    if known:
        print(f"ci: {known} known failures, listed in the README")
    # A missing runner counts as a failure, and any other problem as one at least, so the last
    # line never reads clean when the run failed.
    failed += len(missing)
    if problems and not failed:
        failed = 1
    # The closing line stands alone, in the plain form that CI services read.
    print(f"{passed} passed, {failed} failed")
    return 1 if problems or failed else 0


if __name__ == "__main__":
    sys.exit(main())
