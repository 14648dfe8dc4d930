#!/usr/bin/env python3
"""Check that the C register header gives every register the address of the register map."""
import os
import re
import subprocess
import sys

VH = "rtl/include/sptr_regs.vh"
HEADER = "sw/sptr_regs.h"
INDEXED = {"INS_STAGE", "ACC_STAGE", "ISS_STAGE", "INS_RDBK", "ACC_RDBK", "ISS_RDBK", "COUNT"}


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build/regs"
    os.makedirs(build, exist_ok=True)
    registers = {}
    with open(VH) as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s+\[11:0\]\s+REG_(\w+)\s*=\s*12'h([0-9A-Fa-f]+)", line)
            if match:
                registers[match.group(1)] = int(match.group(2), 16)
    if not registers:
        print(f"no registers found in {VH}")
        return 1

    lines = ["#include <stdio.h>", '#include "sptr_regs.h"', "int main(void) {"]
    for name in registers:
        expr = f"SPTR_{name}(0)" if name in INDEXED else f"SPTR_{name}"
        lines.append(f'  printf("{name} %u\\n", (unsigned)({expr}));')
    lines += ["  return 0;", "}"]
    source = os.path.join(build, "regs_check.c")
    binary = os.path.join(build, "regs_check")
    with open(source, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", "sw", source, "-o",
                    binary], check=True)
    output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout

    mismatches = 0
    seen = 0
    for line in output.split("\n"):
        if line:
            name, value = line.split()
            seen += 1
            if int(value) != registers[name]:
                print(f"{name}: header 0x{int(value):03X}, register map 0x{registers[name]:03X}")
                mismatches += 1
    print(f"{seen} register addresses compared, {mismatches} mismatches")
    print(f"registers: {seen - mismatches} passed, {mismatches} failed, 0 known failures")
    return 1 if mismatches or seen != len(registers) else 0


if __name__ == "__main__":
    sys.exit(main())
