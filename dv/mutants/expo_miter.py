#!/usr/bin/env python3
# Equivalence of the exposure mutants m31, m32 and m36 with the design, by a SymbiYosys miter.
# Run from the top of the repository after the mutant run: dv/mutants/expo_miter.py m31 m32 m36
# The units are built as in the Gate build (GATE_X = 0, the Gate-X inputs tied off as sptr_core
# ties them), or with --gatex as in Gate-X (GATE_X = 1, HANDLE_AW = 2, the Gate-X inputs free,
# within the scheduler's legal bookings where the hold rule is assumed).
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

UNIT_FILES = ["sptr_ram_sp.v", "sptr_expo_wbuf.v", "sptr_expo_sel.v", "sptr_expo_rsv.v",
              "sptr_expo_report.v", "sptr_expo.v"]
INCLUDES = ["sptr_msg.vh", "sptr_tbl.vh", "sptr_stage.vh", "sptr_reason.vh"]
MODULES = re.compile(r"\b(sptr_expo|sptr_expo_sel|sptr_expo_wbuf|sptr_expo_rsv|sptr_expo_report|"
                     r"sptr_ram_sp)\b")

# The hold rule is the register block's own guarantee, and in Gate-X it brings the scheduler's
# legal bookings with it. It is needed only where the mutant changes the new word of an
# access, whose write is decided a cycle after the select.
MUTANTS = {
    "m31": ["HOLD_RULE", "FREE_ACCT_NEW"],
    "m32": ["HOLD_RULE", "FREE_ISS_NEW"],
    "m36": [],
}

COVER_OPTIONS = "cover: mode cover\ncover: depth 10\n"

SBY = """[tasks]
{tasks}

[options]
prove: mode prove
prove: depth {depth}
{cover_options}timeout {timeout}

[engines]
{engine}

[script]
read_slang {defines} -I include {gold} {gate} --top sptr_expo_miter
prep -top sptr_expo_miter

[files]
{files}
"""


def write_gate(source_rtl, path):
    """The mutated unit in one file, with its module names given a suffix."""
    with open(path, "w") as out:
        for name in UNIT_FILES:
            with open(os.path.join(source_rtl, name)) as handle:
                out.write(MODULES.sub(r"\1_mutant", handle.read()) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+", choices=sorted(MUTANTS))
    parser.add_argument("--gold", default="rtl", help="RTL of the design")
    parser.add_argument("--mutants", default="build/mutants",
                        help="where the mutant run wrote its copies")
    parser.add_argument("--build", default="build/mutants", help="where the proofs run")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--engine", default="smtbmc bitwuzla")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per proof")
    parser.add_argument("--gatex", action="store_true",
                        help="GATE_X = 1 and HANDLE_AW = 2, the Gate-X inputs free")
    parser.add_argument("--jobs", type=int, default=0, help="proofs at once, default all")
    args = parser.parse_args()

    here = os.path.dirname(os.path.abspath(__file__))

    def prove(ident):
        gate_rtl = os.path.join(args.mutants, ident, "rtl")
        if not os.path.isdir(gate_rtl):
            return False, f"{ident}: no mutant copy at {gate_rtl}"
        work = os.path.abspath(os.path.join(args.build, ident,
                                            "miter_gatex" if args.gatex else "miter"))
        if os.path.exists(work):
            shutil.rmtree(work)
        os.makedirs(work)
        write_gate(gate_rtl, os.path.join(work, "sptr_expo_mutant.v"))

        files = [f"include/{name} {os.path.abspath(os.path.join(args.gold, 'include', name))}"
                 for name in INCLUDES]
        files += [f"{name} {os.path.abspath(os.path.join(args.gold, name))}" for name in UNIT_FILES]
        files += [f"gate/sptr_expo_mutant.v {os.path.join(work, 'sptr_expo_mutant.v')}",
                  f"sptr_expo_miter.sv {os.path.join(here, 'expo_miter.sv')}"]
        defines = " ".join(f"-D {name}" for name in MUTANTS[ident] + ["GATEX"] * args.gatex)
        # Where an input rule is assumed, covers show that it still lets accesses through.
        tasks = ["prove", "cover"] if MUTANTS[ident] else ["prove"]
        with open(os.path.join(work, "miter.sby"), "w") as handle:
            handle.write(SBY.format(tasks="\n".join(tasks), depth=args.depth,
                                    cover_options=COVER_OPTIONS if "cover" in tasks else "",
                                    engine=args.engine,
                                    timeout=args.timeout,
                                    defines=defines, gold=" ".join(UNIT_FILES),
                                    gate="gate/sptr_expo_mutant.v sptr_expo_miter.sv",
                                    files="\n".join(files)))

        result = subprocess.run(["sby", "-f", "miter.sby", "--prefix", "proof"], cwd=work,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        with open(os.path.join(work, "sby.log"), "w") as handle:
            handle.write(result.stdout)
        states = []
        for task in tasks:
            status = os.path.join(work, f"proof_{task}", "status")
            state = open(status).read().split()[0] if os.path.exists(status) else "ERROR"
            states.append(f"{task} {state}")
        passed = result.returncode == 0 and all(state.endswith(" PASS") for state in states)
        rules = " ".join(MUTANTS[ident]) or "no input rule"
        verdict = "equivalent" if passed else "NOT proved"
        build = "Gate-X" if args.gatex else "Gate"
        return passed, (f"{ident}: {verdict} ({', '.join(states)}, {build} build, depth "
                        f"{args.depth}, {rules})"
                        f"  {work}")

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs or len(args.ids)) as pool:
        for passed, line in pool.map(prove, args.ids):
            print(line)
            failures += not passed
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
