#!/usr/bin/env python3
"""Run simulation suites in parallel and summarize the results."""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

from testlist import plusargs, read_list


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, reason = line.partition(" ")
                    known[key] = reason.strip()
    return known


def run_one(job):
    key, command, log_path, pass_pattern, timeout = job
    start = time.time()
    try:
        with open(log_path, "w") as log:
            proc = subprocess.run(shlex.split(command), stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and re.search(pass_pattern, text, re.M) is not None
    return key, passed, code, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--suite", action="append", required=True,
                        help="name|files|top|dut|list")
    parser.add_argument("--known", default="")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--pass-pattern", default=r"^TEST PASSED")
    parser.add_argument("--param-fmt", default="", help="format of a NAME=VALUE word")
    parser.add_argument("--only", default="", help="regular expression on suite:test:seed")
    parser.add_argument("--label", default="test", help="name on the summary line")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    known = read_known(args.known)
    jobs = []
    for suite in args.suite:
        name, files, top, dut, list_path = suite.split("|")
        for test, seed, extra in read_list(list_path):
            key = f"{name}:{test}:{seed}"
            if args.only and not re.search(args.only, key):
                continue
            command = args.sim_cmd.format(files=files, top=top, seed=seed, dut=dut, args=plusargs(test, extra, args.param_fmt))
            log_path = os.path.join(args.build, f"{name}_{test}_{seed}.log")
            jobs.append((key, command, log_path, args.pass_pattern, args.timeout))

    failures = 0
    counts = {}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(run_one, jobs):
            results.append(result)
    for key, passed, code, elapsed, log_path in results:
        suite = key.split(":", 1)[0]
        tally = counts.setdefault(suite, [0, 0, 0])
        if passed:
            state = "PASS" if key not in known else "PASS (listed as a known failure)"
            tally[0] += 1
        elif key in known:
            state = f"KNOWN FAILURE ({known[key]})"
            tally[2] += 1
        else:
            state = f"FAIL (exit {code})"
            tally[1] += 1
            failures += 1
        print(f"{state:<40} {key:<48} {elapsed:7.1f} s  {log_path}")
    for suite, (passed, failed, listed) in sorted(counts.items()):
        print(f"{args.label} {suite}: {passed} passed, {failed} failed, {listed} known failures")
    total = [sum(tally[i] for tally in counts.values()) for i in range(3)]
    print(f"{args.label}: {total[0]} passed, {total[1]} failed, {total[2]} known failures")
    if not results:
        print(f"{args.label}: no run selected", file=sys.stderr)
    return 1 if failures or not results else 0


if __name__ == "__main__":
    sys.exit(main())
