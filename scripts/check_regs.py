#!/usr/bin/env python3
"""Check the C register headers against the register maps and field constants of both builds and
of the order-entry engine."""
import os
import re
import subprocess
import sys

INCLUDES = ["rtl/include/sptr_regs.vh", "rtl/include/sptr_tbl.vh", "rtl/include/sptr_reason.vh",
            "rtl/include/sptr_msg.vh"]
HEADER = "sw/sptr_regs.h"
INDEXED = {"INS_STAGE", "ACC_STAGE", "ISS_STAGE", "INS_RDBK", "ACC_RDBK", "ISS_RDBK", "COUNT",
           "OOT_STAGE", "OOT_RDBK", "XCOUNT"}
PREFIXES = ["TID", "RSN", "XOUT", "XTGT", "XOP", "RPT_TYPE"]
C_NAMES = {"TID": "TID", "RSN": "RSN", "XOUT": "XOUT", "XTGT": "XTARGET", "XOP": "XOP",
           "RPT_TYPE": "RPT"}
XTGT_C = {"ACCT": "ACCT", "ISSUER": "ISSUER", "RSV": "RSV", "FNET": "FNET"}
TID_C = {"INSTR": "INSTR", "ACCT": "ACCT", "ISSUER": "ISSUER", "AEXPO": "AEXPO",
         "IEXPO": "IEXPO", "BUCKET": "BUCKET", "OOT": "OOT", "RSV": "RSV", "FNET": "FNET",
         "FREE": "FREE"}
OE_INCLUDES = ["rtl/include/sptr_oe_regs.vh", "rtl/include/sptr_oe_defs.vh"]
OE_HEADER = "sw/sptr_oe_regs.h"
OE_INDEXED = {"CNT_OUTCOME", "CNT_DROP", "CNT_SESSION", "SESSION"}
OE_CODES = ["OUT", "ST", "EV", "DROP", "CMD"]
OE_RAM_CODES = {"OE_PRAM_SEND_BUF": "SPTR_OE_RAM_SEND_BUF", "OE_PRAM_RECV_BUF": "SPTR_OE_RAM_RECV_BUF",
                "OE_PRAM_DESC": "SPTR_OE_RAM_DESC", "OE_PRAM_HOST_FIFO": "SPTR_OE_RAM_HOST_FIFO"}
OE_BITS = {"CTRL": "CONTROL", "STAT": "STATUS"}
STATUS_BITS = {"ST_READY": "SPTR_STATUS_READY", "ST_PARITY": "SPTR_STATUS_PARITY",
               "ST_INS_BUSY": "SPTR_STATUS_INS_BUSY", "ST_ACC_BUSY": "SPTR_STATUS_ACC_BUSY",
               "ST_ISS_BUSY": "SPTR_STATUS_ISS_BUSY", "ST_XACC_BUSY": "SPTR_STATUS_XACC_BUSY",
               "XST_OOT_BUSY": "SPTR_XSTATUS_OOT_BUSY", "XST_OVERFLOW": "SPTR_XSTATUS_OVERFLOW",
               "CMDST_BUSY": "SPTR_CMD_BUSY", "CMDST_RPERR": "SPTR_CMD_RPERR"}


def parse_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9A-Fa-f]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def read_localparams(paths=INCLUDES):
    values = {}
    for path in paths:
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s+)?(\w+)\s*=\s*([^;]+);", line)
                if match:
                    value = parse_value(match.group(2))
                    if value is not None:
                        values[match.group(1)] = value
    return values


def checks(values):
    """Pairs of (label, C expression, expected value)."""
    items = []
    for name, value in values.items():
        if name.startswith("REG_"):
            register = name[len("REG_"):]
            expr = f"SPTR_{register}(0)" if register in INDEXED else f"SPTR_{register}"
            items.append((f"address {register}", expr, value))
    for name, value in values.items():
        for prefix in PREFIXES:
            if not name.startswith(prefix + "_"):
                continue
            rest = name[len(prefix) + 1:]
            if prefix == "TID" and rest in TID_C:
                items.append((name, f"SPTR_TID_{TID_C[rest]}", value))
            elif prefix == "XTGT" and rest in XTGT_C:
                items.append((name, f"SPTR_XTARGET_{XTGT_C[rest]}", value))
            elif prefix in ("RSN", "XOUT", "XOP", "RPT_TYPE") and rest != "W":
                items.append((name, f"SPTR_{C_NAMES[prefix]}_{rest}", value))
    for name, macro in STATUS_BITS.items():
        items.append((name, macro, 1 << values[name]))
    items += [
        ("ID_VALUE", "SPTR_ID_VALUE", values["ID_VALUE"]),
        ("CMD_OP_BIT", "SPTR_CMD_READBACK(0)", 1 << values["CMD_OP_BIT"]),
        ("XCMD_OP_LSB", "SPTR_XACC_CMD_WORD(1, 0, 0)", 1 << values["XCMD_OP_LSB"]),
        ("XCMD_TARGET_BIT", "SPTR_XACC_CMD_WORD(0, 1, 0)", 1 << values["XCMD_TARGET_BIT"]),
        ("XCMD_TARGET_BIT Gate-X", "SPTR_XACC_CMD_WORD_X(0, 1, 0)",
         1 << values["XCMD_TARGET_BIT"]),
        ("XCMD_TARGET_HI_BIT", "SPTR_XACC_CMD_WORD_X(0, 2, 0)",
         1 << values["XCMD_TARGET_HI_BIT"]),
        ("XCMD_OP_LSB Gate-X", "SPTR_XACC_CMD_WORD_X(2, 0, 0)", 2 << values["XCMD_OP_LSB"]),
        ("XCMD_HANDLE_W", "SPTR_XACC_CMD_WORD_X(0, 0, 0xFFFFFFFFu)",
         (1 << values["XCMD_HANDLE_W"]) - 1),
        ("BUILD_HANDLE_AW_LSB",
         f"SPTR_BUILD_HANDLE_AW({13 << values['BUILD_HANDLE_AW_LSB']}u)", 13),
        ("XST_FREE_LSB", f"SPTR_XSTATUS_FREE({0x7FFF << values['XST_FREE_LSB']}u)", 0x7FFF),
        ("INJECT bit of TID_FREE", "SPTR_INJECT_BIT(SPTR_TID_FREE)", 1 << values["TID_FREE"]),
        ("XOUT_COUNT words", "SPTR_XCOUNT(SPTR_XOUT_COUNT) - SPTR_XCOUNT(0)",
         4 * values["XOUT_COUNT"]),
        ("OOT_WORDS", "SPTR_OOT_STAGE(6) - SPTR_OOT_STAGE(0)", 4 * values["OOT_WORDS"]),
    ]
    return items


def oe_checks(values):
    """Pairs of (label, C expression, expected value) of the order-entry engine."""
    items = []
    for name, value in values.items():
        if name.startswith("OE_REG_"):
            register = name[len("OE_REG_"):]
            expr = f"SPTR_OE_{register}(0)" if register in OE_INDEXED else f"SPTR_OE_{register}"
            items.append((f"address {register}", expr, value))
        elif name == "OE_SR_CFG_SEND_EN":
            items.append((name, "SPTR_OE_CFG_SEND_EN", 1 << value))
        elif name.startswith("OE_SR_"):
            items.append((f"address SESSION {name[6:]}", f"SPTR_{name}", value))
        elif name.startswith("OE_CNT_SESS_") or name.startswith("OE_RST_") or name == "OE_ID_VALUE":
            items.append((name, f"SPTR_{name}", value))
        for prefix in OE_CODES:
            if name.startswith(f"OE_{prefix}_") and name != f"OE_{prefix}_W":
                items.append((name, f"SPTR_{name}", value))
        for prefix, register in OE_BITS.items():
            if name.startswith(f"OE_{prefix}_"):
                items.append((name, f"SPTR_OE_{register}_{name[len(prefix) + 4:]}", 1 << value))
    for name, macro in OE_RAM_CODES.items():
        items.append((name, macro, values[name]))
    # Fields of the PARITY record and strides of the indexed blocks, as the map gives them.
    items += [
        ("OE_PAR_RAM_LSB", f"SPTR_OE_PARITY_RAM({0xF << values['OE_PAR_RAM_LSB']}u)", 0xF),
        ("OE_PAR_ADDR_LSB", f"SPTR_OE_PARITY_ADDR({0xFFFFFF << values['OE_PAR_ADDR_LSB']}u)",
         0xFFFFFF),
        ("OE_PAR_HOST_TX_BIT", "SPTR_OE_PARITY_HOST_TX", 1 << values["OE_PAR_HOST_TX_BIT"]),
        ("OE_EVW_VALID", "SPTR_OE_EVENT_VALID", 1 << values["OE_EVW_VALID"]),
        ("OE_EVW_SESS_LSB", f"SPTR_OE_EVENT_SESS({0xF << values['OE_EVW_SESS_LSB']}u)", 0xF),
        ("OE_EVW_CODE_LSB", f"SPTR_OE_EVENT_CODE({0xF << values['OE_EVW_CODE_LSB']}u)", 0xF),
        ("outcome counter stride", "SPTR_OE_CNT_OUTCOME(1) - SPTR_OE_CNT_OUTCOME(0)", 4),
        ("drop counter stride", "SPTR_OE_CNT_DROP(1) - SPTR_OE_CNT_DROP(0)", 4),
        ("session counter stride", "SPTR_OE_CNT_SESSION(1) - SPTR_OE_CNT_SESSION(0)", 16),
        ("session block stride", "SPTR_OE_SESSION(1) - SPTR_OE_SESSION(0)", 64),
    ]
    return items


def compare(build, stem, header, items):
    """Compiles the header's value of every item and returns (addresses, seen, mismatches)."""
    lines = ["#include <stdio.h>", f'#include "{header}"', "int main(void) {"]
    for number, (_, expr, _) in enumerate(items):
        lines.append(f'  printf("{number} %lu\\n", (unsigned long)({expr}));')
    lines += ["  return 0;", "}"]
    source = os.path.join(build, f"{stem}.c")
    binary = os.path.join(build, stem)
    with open(source, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", "sw", source, "-o",
                    binary], check=True)
    output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout

    mismatches = 0
    seen = 0
    for line in output.split("\n"):
        if line:
            number, value = (int(field) for field in line.split())
            label, expr, expected = items[number]
            seen += 1
            if value != expected:
                print(f"{label}: header {expr} = 0x{value:X}, include files 0x{expected:X}")
                mismatches += 1
    addresses = sum(1 for label, _, _ in items if label.startswith("address "))
    return addresses, seen, mismatches


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build/regs"
    os.makedirs(build, exist_ok=True)
    values = read_localparams()
    oe_values = read_localparams(OE_INCLUDES)
    if not any(name.startswith("REG_") for name in values):
        print(f"no registers found in {INCLUDES[0]}")
        return 1
    if not any(name.startswith("OE_REG_") for name in oe_values):
        print(f"no registers found in {OE_INCLUDES[0]}")
        return 1
    try:
        items = checks(values)
        oe_items = oe_checks(oe_values)
    except KeyError as missing:
        print(f"constant {missing} not found in the include files")
        return 1

    addresses, seen, mismatches = compare(build, "regs_check", "sptr_regs.h", items)
    print(f"{addresses} register addresses and {seen - addresses} constants of both builds "
          f"compared, {mismatches} mismatches")
    oe_addresses, oe_seen, oe_mismatches = compare(build, "oe_regs_check", "sptr_oe_regs.h",
                                                   oe_items)
    print(f"{oe_addresses} register addresses and {oe_seen - oe_addresses} constants of the "
          f"order-entry engine compared, {oe_mismatches} mismatches")

    total = seen + oe_seen
    failed = mismatches + oe_mismatches
    print(f"registers: {total - failed} passed, {failed} failed, 0 known failures")
    complete = seen == len(items) and oe_seen == len(oe_items)
    return 1 if failed or not complete else 0


if __name__ == "__main__":
    sys.exit(main())
