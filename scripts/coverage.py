#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator, and the test plan's cover points."""
import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

from testlist import read_list

TARGET = 90.0  # percent of lines and of branches, from the requirements
COVER_DIR = "dv/coverage"  # every cover module of the test plan lives here
PASS_PATTERN = re.compile(r"^TEST PASSED", re.M)
BRANCH_LINE_POINTS = ("if", "else", "elsif", "case")


def read_f(path, seen=None):
    """Source files named by a .f list, following nested -f."""
    files = []
    seen = seen if seen is not None else set()
    if path in seen:
        return files
    seen.add(path)
    with open(path) as handle:
        words = handle.read().split()
    i = 0
    while i < len(words):
        word = words[i]
        if word == "-f":
            files += read_f(words[i + 1], seen)
            i += 2
            continue
        if not word.startswith(("+", "-")):
            files.append(os.path.normpath(word))
        i += 1
    return files


def run(command, log_path, timeout=None):
    start = time.time()
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    return code, time.time() - start


def build(args, name, files, top, params, model_obj):
    tag = name + "".join("_" + p.replace("=", "") for p in params)
    mdir = os.path.join(args.build, "obj", tag)
    os.makedirs(mdir, exist_ok=True)
    sources = []
    for word in shlex.split(files):
        sources.append(model_obj if word.endswith(".c") else word)
    command = [args.verilator, "--binary", "--timing", "--assert",
               "--coverage-line", "--coverage-user",
               # Task inlining multiplies the testbench's code many times over; tasks left as
               # functions that touch module variables are reported IMPURE, which only costs speed
               "-fno-inline-funcs", "-Wno-IMPURE",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-j", str(args.jobs), "--top-module", top, "--Mdir", mdir,
               "-o", "V" + top] + sources + ["-G" + p for p in params]
    log = os.path.join(args.build, "logs", f"build_{tag}.log")
    code, elapsed = run(command, log)
    print(f"build {tag:<32} {'ok' if code == 0 else 'FAILED (exit %s)' % code:<16} "
          f"{elapsed:6.1f} s  {log}", flush=True)
    return (os.path.join(mdir, "V" + top) if code == 0 else None), tag


def run_test(job):
    key, binary, test, seed, dat, log, timeout = job
    command = [binary, f"+test={test}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{dat}"]
    code, elapsed = run(command, log, timeout)
    with open(log, errors="replace") as handle:
        passed = code == 0 and PASS_PATTERN.search(handle.read()) is not None
    if passed and not os.path.exists(dat):
        passed = False
        code = "no coverage data"
    return key, passed, code, elapsed, log


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or not parts[2].strip():
                raise SystemExit(f"{path}:{number}: exclusion without a reason")
            rules.append({"file": parts[0], "what": parts[1], "reason": parts[2],
                          "where": f"{path}:{number}", "lines": set()})
    return rules


def resolve_exclusions(rules):
    """Turn each rule into a set of source lines; a rule that matches nothing fails."""
    for rule in rules:
        if not os.path.exists(rule["file"]):
            raise SystemExit(f"{rule['where']}: no file {rule['file']}")
        with open(rule["file"]) as handle:
            text = handle.read().splitlines()
        what = rule["what"]
        if what.startswith("re:"):
            pattern = re.compile(what[3:])
            rule["lines"] = {i for i, line in enumerate(text, 1) if pattern.search(line)}
        elif what.startswith("function:"):
            # a constant function, from its header to its endfunction
            header = re.compile(r"\bfunction\b.*\b" + re.escape(what[9:]) + r"\s*[;(]")
            inside = False
            for i, line in enumerate(text, 1):
                inside = inside or header.search(line) is not None
                if inside:
                    rule["lines"].add(i)
                    if re.search(r"\bendfunction\b", line):
                        break
        else:
            low, _, high = what.partition("-")
            rule["lines"] = set(range(int(low), int(high or low) + 1))
        if not rule["lines"]:
            raise SystemExit(f"{rule['where']}: {what} matches no line of {rule['file']}")
    return rules


def read_info(path):
    """Line counts per source line, as verilator_coverage writes them for lcov."""
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    current = None
    with open(path) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                current = os.path.normpath(raw[3:])
            elif raw.startswith("DA:"):
                number, count = raw[3:].split(",")[:2]
                lines[current][int(number)] += int(count)
            elif raw == "end_of_record" or raw.startswith(("TN:", "LF:", "LH:", "BRF:", "BRH:",
                                                            "BRDA:", "FN")):
                continue
            elif raw:
                raise SystemExit(f"{path}: unparsed line: {raw}")
    return lines


def read_dat(path):
    """Every point of a coverage data file as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            if not raw.startswith("C '"):
                raise SystemExit(f"{path}: unparsed line: {raw.strip()}")
            body, _, count = raw.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(count)))
    return points


def read_branches(points):
    """Branch arms (if, else, case items and ?: arms), summed over builds and instances."""
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    for fields, count in points:
        kind, comment = fields.get("t"), fields.get("o", "")
        if kind == "branch" or (kind == "line" and comment in BRANCH_LINE_POINTS):
            path = os.path.normpath(fields.get("f", ""))
            key = (int(fields["l"]), fields.get("n", ""), comment)
            branches[path][key] += count
    return branches


def read_cover_points(all_points):
    """Cover points of the cover modules, summed over builds and instances."""
    points = collections.OrderedDict()
    for fields, count in all_points:
        if os.path.dirname(os.path.normpath(fields.get("f", ""))) != COVER_DIR:
            continue
        if fields.get("t") == "user":
            name = fields.get("o", "?")
        elif fields.get("t") == "covergroup":
            name = fields.get("h", "?")
        else:
            continue
        points[name] = points.get(name, 0) + count
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", required=True,
                        help="name|files|top|dut|list, as for the test runner")
    parser.add_argument("--cover-f", action="append", default=[],
                        help="suite=file.f, a file list added to that suite's build")
    parser.add_argument("--known", default="", help="known failures, as for the test runner")
    parser.add_argument("--rtl", required=True, action="append",
                        help=".f list of the RTL measured, once per build")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--cc", default="cc")
    parser.add_argument("--report-only", action="store_true",
                        help="report on the data of the last run without building or running")
    args = parser.parse_args()

    start = time.time()
    for folder in ("logs", "data", "obj"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    if not args.report_only:
        for old in os.listdir(os.path.join(args.build, "data")):
            os.remove(os.path.join(args.build, "data", old))

    rules = resolve_exclusions(read_exclusions(args.exclusions))
    known = {}
    if args.known and os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, reason = line.partition(" ")
                    known[key] = reason.strip()
    extra = dict(item.split("=", 1) for item in args.cover_f)

    # The model is C; Verilator compiles its sources as C++, so it is linked as an object
    model_obj = os.path.abspath(os.path.join(args.build, "obj", "sptr_model.o"))
    code = 0
    if not args.report_only:
        code, _ = run([args.cc, "-O2", "-c", "-Idv/model", "dv/model/sptr_model.c", "-o",
                       model_obj], os.path.join(args.build, "logs", "model.log"))
    if code != 0:
        print("FAIL: the reference model does not compile")
        return 1

    failures = []
    jobs = []
    for suite in [] if args.report_only else args.suite:
        name, files, top, _, list_path = suite.split("|")
        if name in extra:
            files += " -f " + extra[name]
        groups = collections.OrderedDict()
        for test, seed, params in read_list(list_path):
            groups.setdefault(params, []).append((test, seed))
        for params, tests in groups.items():
            binary, tag = build(args, name, files, top, params, model_obj)
            if binary is None:
                failures.append(f"build {tag}")
                continue
            for test, seed in tests:
                key = f"{name}:{test}:{seed}"
                base = f"{tag}_{test}_{seed}"
                jobs.append((key, binary, test, seed,
                             os.path.join(args.build, "data", base + ".dat"),
                             os.path.join(args.build, "logs", base + ".log"), args.timeout))

    tally = [0, 0, 0]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for key, passed, code, elapsed, log in pool.map(run_test, jobs):
            if passed:
                state = "PASS"
                tally[0] += 1
            elif key in known:
                state = f"KNOWN FAILURE ({known[key]})"
                tally[2] += 1
            else:
                state = f"FAIL (exit {code})"
                failures.append(key)
                tally[1] += 1
            print(f"{state:<24} {key:<40} {elapsed:7.1f} s  {log}", flush=True)

    # MERGE
    data = sorted(os.path.join(args.build, "data", d)
                  for d in os.listdir(os.path.join(args.build, "data")))
    merged = os.path.join(args.build, "merged.dat")
    info = os.path.join(args.build, "merged.info")
    steps = [[args.verilator_coverage, "--write", merged] + data,
             [args.verilator_coverage, "--write-info", info, merged],
             [args.verilator_coverage, "--annotate", os.path.join(args.build, "annotated"),
              "--annotate-min", "1", merged]]
    for step in steps:
        if not data or run(step, os.path.join(args.build, "logs", "merge.log"))[0] != 0:
            print("FAIL: coverage data could not be merged")
            return 1

    # LINES AND BRANCHES
    rtl = sorted(set(f for path in args.rtl for f in read_f(path) if f.endswith(".v")))
    lines = read_info(info)
    all_points = read_dat(merged)
    branches = read_branches(all_points)
    excluded_lines = collections.defaultdict(set)
    for rule in rules:
        excluded_lines[os.path.normpath(rule["file"])] |= rule["lines"]
    used = collections.Counter()
    rows = []
    total = [0, 0, 0, 0]
    for path in rtl:
        skip = excluded_lines.get(path, set())
        file_lines = {n: c for n, c in lines.get(path, {}).items() if n not in skip}
        file_branches = {k: c for k, c in branches.get(path, {}).items() if k[0] not in skip}
        for rule in rules:
            if os.path.normpath(rule["file"]) == path:
                used[rule["where"]] += sum(1 for n in lines.get(path, {}) if n in rule["lines"])
                used[rule["where"]] += sum(1 for k in branches.get(path, {}) if k[0] in rule["lines"])
        counts = [sum(1 for c in file_lines.values() if c > 0), len(file_lines),
                  sum(1 for c in file_branches.values() if c > 0), len(file_branches)]
        if counts[1] == 0:
            with open(path) as handle:
                procedural = re.search(r"\b(always|initial|function|task)\b", handle.read())
            if procedural:
                failures.append(f"no line coverage data for {path}")
            else:
                rows.append((path + " (structural)", None))
                continue
        for i in range(4):
            total[i] += counts[i]
        rows.append((path, counts))

    def pct(hit, all_):
        return 100.0 * hit / all_ if all_ else 0.0

    def cell(hit, all_):
        return f"{hit:5d}/{all_:<5d} {pct(hit, all_):5.1f}%" if all_ else f"{'-':>18}"

    report = ["file                           lines              branches",
              "-----------------------------  -----------------  -----------------"]
    for path, c in rows + [("total", total)]:
        if c is None:
            report.append(f"{path:<30}     no lines or branches")
            continue
        report.append(f"{path:<30} {cell(c[0], c[1])}  {cell(c[2], c[3])}")
    report.append("")
    report.append("exclusions:")
    for rule in rules:
        report.append(f"  {rule['file']} {rule['what']}: {len(rule['lines'])} source lines, "
                      f"{used[rule['where']]} points ({rule['reason']})")
        if used[rule["where"]] == 0:
            failures.append(f"exclusion {rule['where']} removes no coverage point")
    line_pct, branch_pct = pct(total[0], total[1]), pct(total[2], total[3])
    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f}% below {TARGET}%")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% below {TARGET}%")

    # COVER POINTS
    points = read_cover_points(all_points)
    report.append("")
    report.append("cover points:")
    if not points:
        failures.append("no cover point data")
    for name, count in points.items():
        report.append(f"  {count:10d}  {name}")
        if count == 0:
            failures.append(f"cover point {name} never hit")

    text = "\n".join(report)
    print(text)
    with open(os.path.join(args.build, "report.txt"), "w") as handle:
        handle.write(text + "\n")
    print(f"{len(jobs)} runs in {time.time() - start:.0f} s")
    for failure in failures:
        print(f"FAIL: {failure}")
    print(f"coverage: {tally[0]} passed, {len(failures)} failed, {tally[2]} known failures")
    return 1 if failures or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
