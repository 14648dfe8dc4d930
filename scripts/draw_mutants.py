#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and write them to the mutant table.

Every line of the chosen units (the gate's by default, or the order-entry engine's) on which an
operator applies is a candidate, classified as control or datapath. shuf, fed a fixed random
source, draws half of the rows from each class.
Each row's operator is drawn the same way from the operators that apply to its line. An
existing table is kept as it is: a later draw only adds rows, on lines not yet drawn.
"""
import argparse
import glob
import os
import re
import subprocess
import sys

UNITS = ["rx", "tx", "tbl", "csr", "date", "accr", "expo", "chk", "xrx", "oot", "scheduler"]
OE_UNITS = ["oe_txin", "oe_sbuf", "oe_txsched", "oe_txfrm", "oe_rx", "oe_rbuf", "oe_rxdel",
            "oe_ctl", "oe_csr", "oe_rtx", "oe_hostrx", "oe_hosttx"]

# Suites and the test each unit's rows run, before the keyword rules below.
UNIT_SUITE = {"date": "date:bench:1", "accr": "accr:bench:1"}
UNIT_DEFAULT_TEST = {
    "rx": "random",
    "tx": "random",
    "tbl": "random",
    "csr": "random",
    "expo": "random",
    "chk": "random",
    "xrx": "random",
    "oot": "random",
    "scheduler": "random",
}
UNIT_DEFAULT_TEST.update({unit: "oe:plain_spec_random" for unit in OE_UNITS})
UNIT_DEFAULT_TEST.update({"oe_rtx": "oe:stress_random", "oe_hostrx": "oe:host_load",
                          "oe_hosttx": "oe:host_load"})

# First matching rule picks the top-level test (unit, regular expression on the statement).
TEST_RULES = [
    ("rx", r"crc", "crc_seq"),
    ("rx", r"type|len|keep|framing", "framing"),
    ("rx", r"seq", "crc_seq"),
    ("tbl", r"perr|parity|inject", "parity"),
    ("tbl", r"sweep", "reset_first"),
    ("csr", r"perr|parity|inject", "parity"),
    ("csr", r"tick|prescale", "registers"),
    ("csr", r"xacc", "xacc_mixed"),
    ("csr", r"_cmd|_req\b|busy", "commit_race"),
    ("csr", r"32'h", "registers"),
    ("csr", r"\b(aw|w|ar|r|b)(valid|ready|resp|data|addr|strb)|rdata|wdata|araddr|awaddr|rsp_", "registers"),
    ("expo", r"perr|parity|inject", "parity"),
    ("expo", r"xacc", "xacc_mixed"),
    ("chk", r"perr|parity", "parity"),
    ("chk", r"bucket|token|level|bkt", "bucket"),
    ("chk", r"kill", "kill"),
    # Rows of the engine's second step run against the tests of its features.
    ("oe_ctl", r"sptr_oe_ctl_rcl", "oe:rtx_acked:321"),
    ("oe_ctl", r"sptr_oe_ctl(_rule|_tmr|_arb)?\.v ", "oe_ctl:proto:26"),
    ("oe_rtx", r".", "oe:stress_random:202"),
    ("oe_hostrx", r".", "oe:host_load:205"),
    ("oe_hosttx", r".", "oe:host_load:205"),
    ("oe_txfrm", r"host|htx", "oe:host_load:205"),
    ("oe_txfrm", r".", "oe:stress_random:202"),
    ("oe_txsched", r"host", "oe:host_load:205"),
    ("oe_txsched", r"rtx|epoch|starv|due", "oe:stress_random:202"),
    ("oe_txin", r"busy|epoch|word_tail|ring_empty", "oe:stress_random:202"),
    ("oe_rxdel", r"par|perr|tuser", "oe:parity:214"),
    ("oe_csr", r"first|after_reset|ready_q", "oe:reset_ports:201"),
    ("oe_csr", r"top_ev|hrx|htx|host|rtx", "oe:stress_random:202"),
    ("oe_csr", r".", "oe:counters"),
    ("oe_rx", r"room|rbuf|wr_base|ring", "oe:rx_overflow"),
    ("oe_rxdel", r".", "oe:backpressure"),
]

CONTROL_NAME = re.compile(
    r"valid|ready|_en\b|_en_|\ben_|enable|pop|push|credit|count|cnt|state|busy|free|stall|"
    r"pend|ptr|head|tail|full|empty|ack|req|kill|start|done|first|last|_wr\b|_rd\b|wr_|rd_|"
    r"sel|hit|_ok|flag|tick|accept|commit|release|due|stage|pipe|phase|in_msg|verdict|err|"
    r"bad|match|window|hold|prescale|announce|issue|_go\b|step|_end\b|launch|take|load|_we\b|we_|"
    r"occupancy|aged|fail|class")

SKIP_START = re.compile(
    r"^\s*(wire|reg|input|output|inout|localparam|parameter|integer|genvar|real|function|"
    r"endfunction|task|endtask|module|endmodule|always|initial|generate|endgenerate|for\s*\(|"
    r"case[xz]?\s*\(|endcase|default\s*:\s*begin|begin|end\s*$|end\s+else\s*(begin)?\s*$|else\s*begin|else\s*$|`|\.|\)|#)")

OPERATORS = ["eq_ne", "rel_bound", "logic_and_or", "bit_and_or", "add_sub", "invert_cond",
             "drop_not", "const_off", "drop_or_term", "stuck_zero"]


def run_shuf(lines, count, seed):
    """Return count lines drawn by shuf from lines with the fixed source `yes SEED`."""
    text = "".join(line + "\n" for line in lines)
    command = f"shuf -n {count} --random-source=<(yes {seed})"
    proc = subprocess.run(["bash", "-c", command], input=text, capture_output=True, text=True,
                          check=True)
    return [line for line in proc.stdout.split("\n") if line]


def code_mask(text):
    """Per character: True where an operator may be mutated (outside brackets and counts)."""
    mask = [True] * len(text)
    depth = 0
    for i, ch in enumerate(text):
        if ch == "[":
            depth += 1
        if depth > 0:
            mask[i] = False
        if ch == "]":
            depth = max(0, depth - 1)
    # replication counts {N{ and sized literals
    for match in re.finditer(r"(?=(\{[^{}]*\{))", text):
        for i in range(match.start(1), match.end(1)):
            mask[i] = False
    for match in re.finditer(r"\d+'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+", text):
        for i in range(match.start(), match.end()):
            mask[i] = False
    for i in range(label_end(text)):
        mask[i] = False
    return mask


def label_end(text):
    """End of a case label at the start of the line, or 0."""
    match = re.match(r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)", text)
    return match.end() if match else 0


def assign_lt_pos(text):
    """Position of a nonblocking assignment on the line, or -1."""
    match = re.match(r"^\s*[\w\[\]{}:,+\-\s'.]*?(<=)", text)
    if match and "(" not in text[:match.start(1)]:
        return match.start(1)
    return -1


def find_ops(text, pattern, mask, exclude=()):
    spots = []
    for match in re.finditer(pattern, text):
        if all(mask[i] for i in range(match.start(), match.end())) and match.start() not in exclude:
            spots.append(match)
    return spots


def operand_end(text, start):
    """End of the operand that begins at start (balanced brackets, stops at an operator)."""
    i = start
    while i < len(text) and text[i] == " ":
        i += 1
    depth = 0
    while i < len(text):
        ch = text[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (ch in "|&;,?:^" or text.startswith("==", i) or
                             text.startswith("!=", i)):
            break
        i += 1
    while i > start and text[i - 1] == " ":
        i -= 1
    return i


def apply_operator(op, text):
    """Return the mutated line for op, or None if op does not apply."""
    mask = code_mask(text)
    nb = assign_lt_pos(text)
    if op == "eq_ne":
        spots = find_ops(text, r"==|!=", mask)
        if spots:
            m = spots[0]
            new = "!=" if m.group() == "==" else "=="
            return text[:m.start()] + new + text[m.end():]
    elif op == "rel_bound":
        spots = find_ops(text, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", mask, exclude=(nb,))
        spots = [m for m in spots if not text[m.start() - 1:m.start()] == "-"]
        if spots:
            m = spots[0]
            new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group()]
            return text[:m.start()] + new + text[m.end():]
    elif op == "logic_and_or":
        spots = find_ops(text, r"&&|\|\|", mask)
        if spots:
            m = spots[0]
            new = "||" if m.group() == "&&" else "&&"
            return text[:m.start()] + new + text[m.end():]
    elif op == "bit_and_or":
        spots = find_ops(text, r"(?<=[\w)\]}'] )(?<![&|~])[&|](?![&|=])", mask)
        if spots:
            m = spots[0]
            new = "|" if m.group() == "&" else "&"
            return text[:m.start()] + new + text[m.end():]
    elif op == "add_sub":
        spots = find_ops(text, r"(?<=[\w)\]}'] )[+\-](?= )|^\s*[+\-](?= )", mask)
        if spots:
            m = spots[0]
            sign = m.group().strip()
            new = m.group().replace(sign, "-" if sign == "+" else "+")
            return text[:m.start()] + new + text[m.end():]
    elif op == "invert_cond":
        m = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin\s*)$", text)
        if m and m.group(2).count("(") == m.group(2).count(")"):
            return f"{m.group(1)}(!({m.group(2)})){m.group(3)}"
    elif op == "drop_not":
        spots = find_ops(text, r"(?<![!~=<>])[!~](?![=&|^])", mask)
        if spots:
            m = spots[0]
            return text[:m.start()] + text[m.end():]
    elif op == "const_off":
        for m in re.finditer(r"(\d+)'([bBdDhH])([0-9a-fA-F_]+)", text):
            if m.start() < label_end(text) or not all(code_mask_outside_brackets(text, m)):
                continue
            width = int(m.group(1))
            base = {"b": 2, "d": 10, "h": 16}[m.group(2).lower()]
            value = int(m.group(3).replace("_", ""), base)
            new_value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {2: format(new_value, "b"), 10: str(new_value),
                      16: format(new_value, "x")}[base]
            return text[:m.start()] + f"{width}'{m.group(2)}{digits}" + text[m.end():]
        for m in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])", text):
            if all(mask[i] for i in range(m.start(), m.end())):
                return text[:m.start()] + str(int(m.group(1)) + 1) + text[m.end():]
    elif op == "drop_or_term":
        spots = find_ops(text, r"(?<![|~])\|\|?(?![|=])", mask)
        for m in spots:
            before = text[:m.start()].rstrip()
            if not before or before[-1] in "(=?:":
                continue
            end = operand_end(text, m.end())
            if end > m.end():
                return text[:m.start()].rstrip() + text[end:] if text[end:].strip() else \
                    text[:m.start()].rstrip()
    elif op == "stuck_zero":
        m = re.match(r"^(\s*(?:assign\s+)?[\w\[\]:+\-. ]+?\s*(?:<=|=)\s*)(.+);(\s*)$", text)
        if m and "==" not in text[:m.end(1)] and m.group(2).strip() not in ("0", "1'b0"):
            if m.group(2).count("(") == m.group(2).count(")"):
                return f"{m.group(1)}0;{m.group(3)}"
    return None


def code_mask_outside_brackets(text, match):
    depth = 0
    for i, ch in enumerate(text[:match.start()]):
        if ch == "[":
            depth += 1
        elif ch == "]":
            depth -= 1
    inside_count = re.search(r"\{[^{}]*$", text[:match.start()]) and \
        re.match(r"[^{}]*\{", text[match.end():])
    return [depth == 0 and not inside_count]


def unit_files(rtl, units):
    files = []
    for unit in units:
        files += sorted(set([os.path.join(rtl, f"sptr_{unit}.v")] +
                            glob.glob(os.path.join(rtl, f"sptr_{unit}_*.v"))))
    return [f for f in files if os.path.exists(f)]


def added_lines(revision, path):
    """Line numbers of path that the working tree adds against revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], check=True,
                          capture_output=True, text=True).stdout
    if not diff:
        tracked = subprocess.run(["git", "ls-files", "--error-unmatch", path],
                                 capture_output=True).returncode == 0
        if not tracked:
            with open(path) as handle:
                return set(range(1, len(handle.read().split("\n")) + 1))
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def unit_of(path):
    name = os.path.basename(path)[len("sptr_"):-2]
    parts = name.split("_")
    return "_".join(parts[:2]) if parts[0] == "oe" else parts[0]


def candidates(path):
    """Yield (line number, text, statement, class) for every line an operator applies to."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    in_block_comment = False
    in_header = False
    in_instance = False
    statement_lhs = ""
    reset_depth = 0
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.strip().startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        code = text.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if re.match(r"^\s*module\b", code):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;", code):
                in_header = False
            continue
        if re.match(r"^\s*\w+\s*(#\s*\(|\w+\s*\()", code) and not re.match(
                r"^\s*(if|else|assign|case|for|always)\b", code):
            in_instance = True
        if in_instance:
            if re.search(r"\)\s*;", code):
                in_instance = False
            continue
        # Reset branches are left out: most reset values are loaded over before use.
        if reset_depth > 0:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin", code):
            reset_depth = 1
            continue
        if (not stripped or SKIP_START.match(code) or "assert" in code or "$" in code or
                re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code)):
            if re.match(r"^\s*(wire|reg)\b.*=", code):
                statement_lhs = ""
            continue
        if code != text.rstrip():
            continue  # a trailing comment would confuse the match; such lines are few
        lhs = re.match(r"^\s*(?:assign\s+)?([\w\[\]:{}, .+\-]+?)\s*(<=|=)(?!=)", code)
        if lhs:
            statement_lhs = lhs.group(1)
        applicable = [op for op in OPERATORS if apply_operator(op, code) not in (None, code)]
        if not applicable:
            continue
        is_control = is_control_line(code, statement_lhs)
        statement = statement_lhs + " " + code
        yield number, code, statement, "control" if is_control else "data", applicable


def is_control_line(code, lhs):
    """Conditions, state and handshake or counter updates are control, the rest datapath."""
    nb = assign_lt_pos(code)
    cond = code[:nb] + "  " + code[nb + 2:] if nb >= 0 else code
    if re.search(r"\bif\s*\(|\?|==|!=|(?<![<>=!])(<|>)(?![<>])|>=|<=|&&|\|\||!", cond):
        return True
    if CONTROL_NAME.search(lhs) or "rst_n" in code:
        return True
    rhs = re.split(r"<=|=", code, maxsplit=1)[-1] if re.search(r"<=|=", code) else code
    rhs = re.sub(r"\d+'[bB][01]", "", rhs)
    return bool(re.search(r"[&|~]", rhs)) and not re.search(r"[+\-*^\[{]|\d", rhs)


def pick_test(unit, statement):
    if unit in UNIT_SUITE:
        return UNIT_SUITE[unit]
    test = UNIT_DEFAULT_TEST[unit]
    for rule_unit, pattern, rule_test in TEST_RULES:
        if rule_unit == unit and re.search(pattern, statement, re.I):
            test = rule_test
            break
    return test if ":" in test else f"top:{test}"


def read_seeds(tests_list):
    seeds = {}
    with open(tests_list) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 2 and words[0] not in seeds:
                seeds[words[0]] = words[1]
    return seeds


HEADER = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(HEADER, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tb/tests.list")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--seed", default="soissons-ptr-mutants-1")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    parser.add_argument("--test", default="",
                        help="suite:name given to every row drawn, its seed from --tests")
    parser.add_argument("--since", default="",
                        help="draw only from lines added since this git revision")
    parser.add_argument("--engine", action="store_true",
                        help="draw from the order-entry engine's units instead of the gate's")
    args = parser.parse_args()

    seeds = read_seeds(args.tests)
    rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "data": []}
    info = {}
    for path in unit_files(args.rtl, OE_UNITS if args.engine else UNITS):
        rel = os.path.relpath(path)
        fresh = added_lines(args.since, path) if args.since else None
        for number, code, statement, kind, applicable in candidates(path):
            if (rel, number) in taken or (rel, code.strip()) in taken_text:
                continue
            if fresh is not None and number not in fresh:
                continue
            key = f"{rel}:{number}"
            pools[kind].append(key)
            info[key] = (rel, number, code, statement, kind, applicable)
    if args.list:
        for kind in pools:
            for key in pools[kind]:
                print(f"{kind}\t{key}\t{info[key][2].strip()}")
        print(f"control {len(pools['control'])}, data {len(pools['data'])}", file=sys.stderr)
        return 0

    half = args.count // 2
    drawn = run_shuf(pools["control"], args.count - half, f"{args.seed}-control")
    drawn += run_shuf(pools["data"], half, f"{args.seed}-data")
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    new_rows = []
    for key in drawn:
        rel, number, code, statement, kind, applicable = info[key]
        ident = f"m{next_id:02d}"
        # A stuck value is taken only where no other operator applies.
        choices = [op for op in applicable if op != "stuck_zero"] or applicable
        op = run_shuf(choices, 1, f"{args.seed}-{ident}")[0]
        unit = unit_of(rel)
        test = args.test or pick_test(unit, os.path.basename(rel) + " " + statement)
        if test.count(":") == 1:
            name = test.split(":")[1]
            test = f"{test}:{seeds[name]}"
        new_rows.append({"id": ident, "unit": f"sptr_{unit}", "file": rel, "line": str(number),
                         "class": kind, "operator": op, "old": code.strip(),
                         "new": apply_operator(op, code).strip(), "test": test})
        next_id += 1

    os.makedirs(os.path.dirname(args.table), exist_ok=True)
    with open(args.table, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, drawn by scripts/draw_mutants.py"
                     " unless README.rst says otherwise.\n")
        handle.write("# Each is applied to a copy of rtl/ by scripts/run_mutants.py, never to the product.\n")
        handle.write("\t".join(HEADER) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row[h] for h in HEADER) + "\n")
    print(f"{len(new_rows)} rows added, {len(rows) + len(new_rows)} in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
