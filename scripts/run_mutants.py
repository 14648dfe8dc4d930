#!/usr/bin/env python3
"""Run every mutant of the table on its own copy of the RTL and classify the result."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

from testlist import plusargs, read_list

HEADER = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
PASS_PATTERN = r"^TEST PASSED( \S.*)?$|^sptr_\w+: PASS$"
SEARCH_WINDOW = 400
LOG_LIMIT = 20 * 1024 * 1024


def read_tsv(path, header):
    rows = []
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == header[0]:
                    continue
                rows.append(dict(zip(header, fields)))
    return rows


def locate(lines, number, old):
    """Index of the line holding old: its recorded line, else the nearest match."""
    index = number - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    for distance in range(1, SEARCH_WINDOW):
        found = [candidate for candidate in (index - distance, index + distance)
                 if 0 <= candidate < len(lines) and lines[candidate].strip() == old]
        if len(found) == 1:
            return found[0]
        if found:
            return None  # two equally near matches
    return None


def unit_files(copy_rtl, path):
    """The row's own file first, then the other files of its unit."""
    name = os.path.basename(path)
    unit = "_".join(name[:-2].split("_")[:2])
    others = sorted(f for f in os.listdir(copy_rtl)
                    if f != name and (f == unit + ".v" or f.startswith(unit + "_")))
    return [name] + others


def rewrite_list(path, root, copy_rtl, work):
    """Return the lines of a file list with RTL paths on the copy and the rest absolute."""
    out = []
    with open(os.path.join(root, path)) as handle:
        for line in handle:
            entry = line.strip()
            if not entry or entry.startswith("//") or entry.startswith("#"):
                continue
            if entry.startswith("-f "):
                out.append("-f " + write_list(entry[3:].strip(), root, copy_rtl, work))
                continue
            prefix = ""
            if entry.startswith("+incdir+"):
                prefix, entry = "+incdir+", entry[len("+incdir+"):]
            if entry == "rtl" or entry.startswith("rtl/"):
                entry = os.path.join(copy_rtl, entry[len("rtl"):].lstrip("/"))
            elif not os.path.isabs(entry):
                entry = os.path.join(root, entry)
            out.append(prefix + entry)
    return out


def write_list(path, root, copy_rtl, work):
    """Write the rewritten list into the run's folder and return its path."""
    listed = rewrite_list(path, root, copy_rtl, work)
    name = os.path.join(work, os.path.basename(path))
    with open(name, "w") as handle:
        handle.write("\n".join(listed) + "\n")
    return name


def build_files(files, root, copy_rtl, work):
    """Rewrite the suite's file arguments so that the RTL comes from the copy."""
    words = shlex.split(files)
    result = []
    i = 0
    while i < len(words):
        word = words[i]
        if word == "-f" and i + 1 < len(words):
            result += ["-f", write_list(words[i + 1], root, copy_rtl, work)]
            i += 2
            continue
        if word.startswith("rtl/"):
            result.append(os.path.join(copy_rtl, word[len("rtl/"):]))
        elif word.startswith("-") or word.startswith("+"):
            result.append(word)
        else:
            result.append(os.path.join(root, word))
        i += 1
    return " ".join(shlex.quote(word) for word in result)


def prepare(row, root, build):
    """Copy rtl/ and apply the row's change. Return (work, copy_rtl, error)."""
    work = os.path.join(build, row["id"])
    copy_rtl = os.path.join(work, "rtl")
    if os.path.exists(work):
        shutil.rmtree(work)
    shutil.copytree(os.path.join(root, "rtl"), copy_rtl)
    if row.get("file") is None:
        return work, copy_rtl, None
    index = None
    for name in unit_files(copy_rtl, row["file"]):
        target = os.path.join(copy_rtl, name)
        if not os.path.exists(target):
            continue
        with open(target) as handle:
            lines = handle.read().split("\n")
        if name == os.path.basename(row["file"]):
            index = locate(lines, int(row["line"]), row["old"])
        else:
            matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
            index = matches[0] if len(matches) == 1 else None
        if index is not None:
            break
    if index is None:
        return work, copy_rtl, "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    row["found_line"] = index + 1
    row["found_file"] = os.path.join("rtl", os.path.basename(target))
    return work, copy_rtl, None


def run_capped(command, work, log_path, timeout, log_limit):
    """Run command with stdout to log_path, cut at log_limit bytes. Stop it at the wall clock."""
    with open(log_path, "wb") as out, open(log_path + ".err", "w") as err:
        proc = subprocess.Popen(shlex.split(command), stdout=subprocess.PIPE, stderr=err,
                                cwd=work, start_new_session=True)

        def stop():
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        expired = []
        timer = threading.Timer(timeout, lambda: (expired.append(1), stop()))
        timer.start()
        written = 0
        for chunk in iter(lambda: proc.stdout.read(65536), b""):
            if written < log_limit:
                out.write(chunk[:log_limit - written])
            written += len(chunk)
        proc.wait()
        timer.cancel()
        if written > log_limit:
            out.write(f"\n[log cut after {log_limit} of {written} bytes]\n".encode())
    return (None if expired else proc.returncode), "wall clock" if expired else ""


def simulate(sim_cmd, suites, tests_extra, test, root, work, copy_rtl, timeout, tag,
             param_fmt, log_limit=LOG_LIMIT):
    suite_name, name, seed = test.split(":")
    files, top, dut, list_path = suites[suite_name]
    args = plusargs(name, tests_extra.get((suite_name, name, seed), ()), param_fmt)
    command = sim_cmd.format(files=build_files(files, root, copy_rtl, work), top=top, seed=seed,
                             dut=dut, args=args)
    log_path = os.path.join(work, f"{tag}_{suite_name}_{name}_{seed}.log")
    start = time.time()
    code, cut = run_capped(command, work, log_path, timeout, log_limit)
    elapsed = time.time() - start
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    if code is None:
        failed = "checks had failed" if re.search(r"error|watchdog", text, re.I) else ""
        return "timeout", elapsed, log_path, f"{cut} {failed}".strip()
    # The simulator writes a build error to stderr before any simulation output.
    if code != 0 and not text.strip():
        with open(log_path + ".err", errors="replace") as handle:
            first = handle.readline().strip()
        return "no build", elapsed, log_path, first
    if code == 0 and re.search(PASS_PATTERN, text, re.M):
        return "survived", elapsed, log_path, ""
    reason = ""
    for line in text.split("\n"):
        if re.search(r"error|watchdog|fail", line, re.I):
            reason = line.strip()
            break
    return "killed", elapsed, log_path, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--param-fmt", default="", help="format of a NAME=VALUE word")
    parser.add_argument("--suite", action="append", required=True,
                        help="name|files|top|dut|list")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--resolved", default="dv/mutants/resolved.tsv")
    parser.add_argument("--ci-units", default="", help="comma-separated units in CI")
    parser.add_argument("--only", default="", help="comma-separated ids to run")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=120, help="wall-clock seconds per run")
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    suites = {}
    tests_extra = {}
    for suite in args.suite:
        name, files, top, dut, list_path = suite.split("|")
        suites[name] = (files, top, dut, list_path)
        if os.path.exists(list_path):
            for test, seed, extra in read_list(list_path):
                tests_extra[(name, test, seed)] = extra
    rows = read_tsv(args.table, HEADER)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    resolved = {row["id"]: row for row in read_tsv(args.resolved, ["id", "fate", "detail"])}
    ci_units = [unit for unit in args.ci_units.split(",") if unit]

    # Every test is first run on an unchanged copy: a test that fails there kills nothing.
    ids = {row["id"] for row in rows}
    tests = sorted({row["test"] for row in rows} |
                   {entry["detail"] for key, entry in resolved.items()
                    if entry["fate"] == "test" and key in ids})
    for test in tests:
        if test.split(":")[0] not in suites:
            print(f"unknown suite in {test}")
            return 1

    def run_baseline(test):
        tag = "baseline_" + test.replace(":", "_")
        work, copy_rtl, _ = prepare({"id": tag}, root, build)
        return test, simulate(args.sim_cmd, suites, tests_extra, test, root, work, copy_rtl,
                              args.timeout, "base", args.param_fmt)

    def run_row(row):
        work, copy_rtl, error = prepare(row, root, build)
        if error:
            return row, (error, 0.0, "", ""), None
        result = simulate(args.sim_cmd, suites, tests_extra, row["test"], root, work, copy_rtl,
                          args.timeout, row["id"], args.param_fmt)
        extra = None
        entry = resolved.get(row["id"])
        if result[0] in ("survived", "timeout") and entry and entry["fate"] == "test":
            extra = simulate(args.sim_cmd, suites, tests_extra, entry["detail"], root, work,
                             copy_rtl, args.timeout, row["id"] + "_new", args.param_fmt)
        return row, result, extra

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(pool.map(run_baseline, tests))
        results = list(pool.map(run_row, rows))

    failures = 0
    for test in tests:
        state, elapsed, log_path, _ = baseline[test]
        ok = state == "survived"
        print(f"{'baseline ' + ('passes' if ok else 'FAILS'):<20} {test:<28} {elapsed:6.1f} s  {log_path}")
        if not ok:
            failures += 1

    summary = {}
    waived = 0
    lines_out = []
    for row, (state, elapsed, log_path, reason), extra in results:
        unit = row["unit"]
        entry = resolved.get(row["id"])
        fate = ""
        in_ci = unit.replace("sptr_", "") in ci_units or unit in ci_units
        if state != "line gone" and baseline[row["test"]][0] != "survived":
            state = "test fails unchanged"
        if state in ("survived", "timeout") and entry:
            if entry["fate"] == "test" and extra is not None and extra[0] == "killed":
                fate = f"killed by {entry['detail']}"
            elif entry["fate"] == "test":
                fate = f"NOT killed by {entry['detail']} ({extra[0] if extra else 'not run'})"
            elif entry["fate"] in ("equivalent", "waived"):
                fate = f"{entry['fate']}: {entry['detail']}"
                waived += entry["fate"] == "waived"
        resolved_ok = fate.startswith("killed by") or fate.startswith("equivalent") or \
            fate.startswith("waived")
        bad = state != "killed" and not (state in ("survived", "timeout") and resolved_ok)
        if bad and in_ci:
            failures += 1
        counts = summary.setdefault(unit, {})
        counts[state] = counts.get(state, 0) + 1
        note = reason if state == "killed" else fate or reason
        moved = ""
        if row.get("found_file") and row["found_file"] != row["file"]:
            moved = f" (now {row['found_file']}:{row['found_line']})"
        elif row.get("found_line") and row["found_line"] != int(row["line"]):
            moved = f" (now line {row['found_line']})"
        lines_out.append(f"{row['id']:<5} {unit:<10} {state:<22} {row['test']:<24} {elapsed:6.1f} s"
                         f"  {row['file']}:{row['line']}{moved}  {note[:100]}")
    for line in lines_out:
        print(line)
    if waived > 2:
        print(f"{waived} waivers, more than the two allowed")
        failures += 1

    states = ["killed", "survived", "no build", "timeout", "line gone", "test fails unchanged"]
    print()
    print(f"{'unit':<10} {'drawn':>5} " + " ".join(f"{s:>9}" for s in states[:4]) + "  in CI")
    for unit in sorted(summary):
        counts = summary[unit]
        total = sum(counts.values())
        in_ci = "yes" if unit.replace("sptr_", "") in ci_units else "no"
        others = {k: v for k, v in counts.items() if k not in states[:4]}
        extra_text = " ".join(f"{k}: {v}" for k, v in others.items())
        print(f"{unit:<10} {total:>5} " + " ".join(f"{counts.get(s, 0):>9}" for s in states[:4])
              + f"  {in_ci:<5} {extra_text}")
    print(f"{len(results)} mutants in {time.time() - start:.0f} s, {failures} unresolved in CI units")
    print(f"mutants: {len(results) - failures} passed, {failures} failed, 0 known failures")
    return 1 if failures or not results else 0


if __name__ == "__main__":
    sys.exit(main())
