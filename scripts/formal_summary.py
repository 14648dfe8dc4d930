#!/usr/bin/env python3
"""Read the status of every formal run and print one summary line; fails unless all passed."""
import os
import sys


def main():
    build, runs = sys.argv[1], sys.argv[2:]
    passed = failed = 0
    for run in runs:
        task = run.rsplit(".", 1)[-1]
        path = os.path.join(build, f"{run}_{task}", "status")
        try:
            with open(path) as handle:
                words = handle.read().split()
        except OSError:
            words = []
        state = words[0] if words else "MISSING"
        if state == "PASS":
            passed += 1
        else:
            failed += 1
        print(f"{state:<10} {run}")
    print(f"formal: {passed} passed, {failed} failed, 0 known failures")
    return 1 if failed or not runs else 0


if __name__ == "__main__":
    sys.exit(main())
