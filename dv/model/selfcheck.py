#!/usr/bin/env python3
import argparse
import calendar
import ctypes
import datetime
import os
import random
import subprocess
import sys
import time
import zlib

HERE = os.path.dirname(os.path.abspath(__file__))
SOURCE = os.path.join(HERE, "sptr_model.c")

FIRST = datetime.date(1900, 1, 1)
LAST = datetime.date(2299, 12, 31)
FREQS = (1, 2, 4, 12)


class Checker:
    def __init__(self):
        self.counts = {}
        self.failures = {}
        self.examples = {}

    def check(self, group, ok, detail):
        self.counts[group] = self.counts.get(group, 0) + 1
        if not ok:
            self.failures[group] = self.failures.get(group, 0) + 1
            shown = self.examples.setdefault(group, [])
            if len(shown) < 5:
                shown.append(detail)

    def report(self):
        total_fail = 0
        for group in self.counts:
            fails = self.failures.get(group, 0)
            total_fail += fails
            print(f"{group:28s} {self.counts[group]:9d} checks {fails:6d} mismatches")
            for example in self.examples.get(group, []):
                print(f"    {example}")
        return total_fail


def build(folder, source):
    os.makedirs(folder, exist_ok=True)
    library = os.path.join(folder, "libsptr_model.so")
    command = ["gcc", "-O2", "-Wall", "-Wextra", "-shared", "-fPIC", "-I", HERE, "-o", library, source]
    subprocess.run(command, check=True)
    return library


def load(library):
    lib = ctypes.CDLL(library)
    u32, u64, i32 = ctypes.c_uint32, ctypes.c_uint64, ctypes.c_int
    p_u32, p_u64, p_i32 = ctypes.POINTER(u32), ctypes.POINTER(u64), ctypes.POINTER(i32)
    signatures = {
        "sptr_m_date_ok": (i32, [u32]),
        "sptr_m_day_number": (i32, [u32]),
        "sptr_m_weekday": (i32, [u32]),
        "sptr_m_coupon_dates": (None, [u32, u32, i32, i32, p_u32, p_u32]),
        "sptr_m_day_count": (None, [i32, i32, u32, u32, u32, u32, p_i32, p_i32]),
        "sptr_m_amounts": (None, [u64, u32, u32, i32, i32, p_u64, p_u64]),
        "sptr_m_crc32_order": (u32, [u64] * 8),
        "sptr_m_crc32_bytes": (u32, [ctypes.c_char_p, i32]),
        "sptr_m_reset": (None, [i32, i32, i32]),
        "sptr_m_set_kill": (None, [i32]),
        "sptr_m_set_busdate": (None, [u32]),
        "sptr_m_set_seq_last": (None, [u32]),
        "sptr_m_get_seq_last": (u32, []),
        "sptr_m_stage_word": (None, [i32, i32, u32]),
        "sptr_m_commit": (None, [i32, i32, i32]),
        "sptr_m_readback": (None, [i32, i32, i32, p_u32, p_i32]),
        "sptr_m_xacc": (None, [i32, i32, i32, u64, u64, i32, p_u64, p_u64, p_i32]),
        "sptr_m_inject_bucket": (None, []),
        "sptr_m_inject_bucket_withdraw": (None, []),
        "sptr_m_bucket": (None, [i32, p_i32, p_u64, p_i32]),
        "sptr_m_msg_beat": (None, [u64, i32, i32]),
        "sptr_m_msg_end": (None, [u64, p_i32, p_u64, p_u64, p_u64, p_u64]),
        "sptr_m_msg_count": (i32, []),
        "sptr_m_acct_open": (u64, [i32, i32]),
        "sptr_m_issuer_open": (u64, [i32]),
        "sptr_m_reset_x": (None, [i32, i32, i32, i32]),
        "sptr_m_last_handle": (i32, []),
        "sptr_m_pass_beat": (u64, [i32]),
        "sptr_m_order_flip": (i32, [i32]),
        "sptr_m_rpt_beat": (None, [u64, i32, i32]),
        "sptr_m_rpt_classify": (i32, []),
        "sptr_m_rpt_apply": (i32, []),
        "sptr_m_rpt_pending": (i32, []),
        "sptr_m_inject_free": (None, []),
        "sptr_m_rsv": (None, [i32, p_u64, p_i32]),
        "sptr_m_fnet": (None, [i32, p_u64, p_i32]),
        "sptr_m_free_count": (i32, []),
        "sptr_m_free_handle": (i32, [i32]),
        "sptr_m_free_bad": (i32, [i32]),
        "sptr_m_lost": (i32, []),
        "sptr_m_lost_position": (i32, []),
        "sptr_m_free_overflow": (i32, []),
        "sptr_m_xcount": (u32, [i32]),
        "sptr_m_order_window": (u32, [i32]),
        "sptr_m_order_window_take": (i32, [i32, i32]),
        "sptr_m_release_passes": (u32, []),
        "sptr_m_limit_compares": (u32, []),
    }
    for name, (restype, argtypes) in signatures.items():
        function = getattr(lib, name)
        function.restype = restype
        function.argtypes = argtypes
    return lib


def word(year, month, day):
    return (year << 16) | (month << 8) | day


def unword(value):
    return (value >> 16, (value >> 8) & 0xFF, value & 0xFF)


def date_word(date):
    return word(date.year, date.month, date.day)


# CRC-32


def check_crc(lib, chk, rng):
    vectors = [b"", b"a", b"123456789", b"The quick brown fox jumps over the lazy dog",
               bytes(64), b"\xff" * 64, bytes(range(64))]
    for data in vectors:
        got = lib.sptr_m_crc32_bytes(data, len(data))
        chk.check("crc32 known vectors", got == zlib.crc32(data), f"{data!r}: {got:08x}")
    chk.check("crc32 known vectors", lib.sptr_m_crc32_bytes(b"123456789", 9) == 0xCBF43926,
              "check value of 123456789")

    for length in range(65):
        for _ in range(60):
            data = rng.randbytes(length)
            got = lib.sptr_m_crc32_bytes(data, length)
            chk.check("crc32 random buffers", got == zlib.crc32(data),
                      f"{data.hex()}: {got:08x}")

    for _ in range(3000):
        data = rng.randbytes(64)
        beats = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(8)]
        got = lib.sptr_m_crc32_order(*beats)
        chk.check("crc32 order bytes 0-59", got == zlib.crc32(data[:60]), data.hex())


# CALENDAR


def check_calendar(lib, chk):
    day = datetime.timedelta(days=1)
    date = datetime.date(1899, 1, 1)
    end = datetime.date(2300, 12, 31)
    while date <= end:
        value = date_word(date)
        in_range = FIRST <= date <= LAST
        number = (date - FIRST).days
        chk.check("date_ok every date", lib.sptr_m_date_ok(value) == int(in_range),
                  f"{date} ok {lib.sptr_m_date_ok(value)}")
        got = lib.sptr_m_day_number(value)
        chk.check("day_number every date", got == number, f"{date}: {got} != {number}")
        got = lib.sptr_m_weekday(value)
        chk.check("weekday every date", got == date.weekday(), f"{date}: {got}")
        date += day

    for year in range(1899, 2301):
        for month in range(14):
            for day_of_month in range(33):
                try:
                    valid = FIRST <= datetime.date(year, month, day_of_month) <= LAST
                except ValueError:
                    valid = False
                got = lib.sptr_m_date_ok(word(year, month, day_of_month))
                chk.check("date_ok year-month-day grid", got == int(valid),
                          f"{year}-{month}-{day_of_month}: {got}")

    odd = [word(0, 1, 1), word(65535, 12, 31), word(2000, 255, 1), word(2000, 1, 255),
           word(1900, 1, 0), word(2299, 12, 32), word(1900, 0, 1), word(2299, 13, 31)]
    for value in odd:
        chk.check("date_ok odd fields", lib.sptr_m_date_ok(value) == 0, f"{value:08x}")


# COUPON DATES


def month_end(year, month):
    return calendar.monthrange(year, month)[1]


def schedule_date(maturity, months_back, eom):
    """Coupon date lying months_back months before the maturity month."""
    year, month, day = maturity
    index = year * 12 + month - 1 - months_back
    year, month = index // 12, index % 12 + 1
    length = month_end(year, month)
    return (year, month, length if eom else min(day, length))


def brute_coupon_dates(settle, maturity, freq, eom):
    """Walk the schedule from maturity one period at a time until it brackets settlement."""
    period = 12 // freq
    k = 0
    while schedule_date(maturity, k * period, eom) <= settle:
        k -= 1
    while schedule_date(maturity, k * period, eom) > settle:
        k += 1
    prev = schedule_date(maturity, k * period, eom)
    next_date = schedule_date(maturity, (k - 1) * period, eom)
    assert prev <= settle < next_date
    for step in range(k - 1, k + 2):
        assert schedule_date(maturity, step * period, eom) > schedule_date(
            maturity, (step + 1) * period, eom)
    return prev, next_date


def random_date(rng, lo=FIRST, hi=LAST):
    return lo + datetime.timedelta(days=rng.randrange((hi - lo).days + 1))


def biased_date(rng):
    """A valid date with month ends, 28ths to 31sts and February weighted up."""
    choice = rng.random()
    if choice < 0.4:
        return random_date(rng)
    year = rng.randrange(1900, 2300)
    month = 2 if choice < 0.6 else rng.randrange(1, 13)
    length = month_end(year, month)
    day = rng.choice([length, length - 1, min(28, length), min(30, length), min(29, length), 1])
    return datetime.date(year, month, day)


def near_date(rng, centre, span):
    offset = rng.randrange(-span, span + 1)
    date = centre + datetime.timedelta(days=offset)
    return min(max(date, FIRST), LAST)


def check_coupon_dates(lib, chk, rng, cases):
    prev, next_date = ctypes.c_uint32(), ctypes.c_uint32()
    mat_year_step = {1: 30, 2: 15, 4: 8, 12: 3}
    for code, freq in enumerate(FREQS):
        for eom in (0, 1):
            group = f"coupon dates f={freq} eom={eom}"
            for case in range(cases):
                maturity = biased_date(rng)
                kind = case % 4
                if kind == 0:
                    settle = random_date(rng)
                elif kind == 1:
                    settle = near_date(rng, maturity, 366 * mat_year_step[freq])
                elif kind == 2:
                    back = rng.randrange(-8, 40) * (12 // freq)
                    on = schedule_date((maturity.year, maturity.month, maturity.day), back, eom)
                    try:
                        settle = datetime.date(*on) + datetime.timedelta(days=rng.choice([-1, 0, 0, 1]))
                    except ValueError:
                        settle = maturity
                    settle = min(max(settle, FIRST), LAST)
                else:
                    settle = rng.choice([FIRST, LAST, FIRST + datetime.timedelta(days=rng.randrange(400)),
                                         LAST - datetime.timedelta(days=rng.randrange(400))])
                mat = (maturity.year, maturity.month, maturity.day)
                want = brute_coupon_dates((settle.year, settle.month, settle.day), mat, freq, eom)
                lib.sptr_m_coupon_dates(date_word(settle), date_word(maturity), code, eom,
                                        ctypes.byref(prev), ctypes.byref(next_date))
                got = (unword(prev.value), unword(next_date.value))
                chk.check(group, got == want, f"settle {settle} maturity {maturity}: {got} != {want}")


# DAY COUNTS


def reference_day_count(conv, freq, start, settle, prev, next_date):
    y1, m1, d1 = start
    y2, m2, d2 = settle
    if conv in (0, 1):
        day1 = 30 if d1 == 31 else d1
        if conv == 0:
            day2 = 30 if (d2 == 31 and day1 == 30) else d2
        else:
            day2 = 30 if d2 == 31 else d2
        return (y2 - y1) * 360 + (m2 - m1) * 30 + day2 - day1, 360
    actual = (datetime.date(*settle) - datetime.date(*start)).days
    if conv == 2:
        return actual, 360
    if conv == 3:
        return actual, 365
    if conv == 4:
        return actual, freq * (datetime.date(*next_date) - datetime.date(*prev)).days
    raise ValueError(conv)


def corner_dates():
    dates = []
    for year in (1900, 2000, 2023, 2024, 2100):
        for month in (1, 2, 3, 4, 12):
            length = month_end(year, month)
            for day in sorted({1, 28, min(29, length), min(30, length), length}):
                dates.append((year, month, day))
    return dates


def check_day_counts(lib, chk, rng, cases):
    n, d = ctypes.c_int(), ctypes.c_int()
    corners = corner_dates()

    def run(conv, code, start, settle, prev, next_date, group):
        want = reference_day_count(conv, FREQS[code], start, settle, prev, next_date)
        lib.sptr_m_day_count(conv, code, word(*start), word(*settle), word(*prev), word(*next_date),
                             ctypes.byref(n), ctypes.byref(d))
        got = (n.value, d.value)
        chk.check(group, got == want,
                  f"conv {conv} f {FREQS[code]} {start}->{settle} ({prev},{next_date}): {got} != {want}")

    for start in corners:
        for settle in corners:
            if settle < start:
                continue
            for conv in (0, 1, 2, 3):
                run(conv, 0, start, settle, start, settle, "day count corner pairs")

    for _ in range(cases):
        code = rng.randrange(4)
        freq = FREQS[code]
        eom = rng.randrange(2)
        maturity = biased_date(rng)
        settle = biased_date(rng)
        mat = (maturity.year, maturity.month, maturity.day)
        prev, next_date = brute_coupon_dates((settle.year, settle.month, settle.day), mat, freq, eom)
        if rng.random() < 0.5 and datetime.date(*prev) >= FIRST:
            start = prev
        else:
            start = biased_date(rng)
            if start > settle:
                start, settle = settle, start
            start = (start.year, start.month, start.day)
        settle_t = (settle.year, settle.month, settle.day)
        for conv in range(5):
            run(conv, code, start, settle_t, prev, next_date, "day count random")

    for conv in (5, 6, 7):
        lib.sptr_m_day_count(conv, 0, word(2000, 1, 1), word(2000, 2, 1), word(2000, 1, 1),
                             word(2001, 1, 1), ctypes.byref(n), ctypes.byref(d))
        chk.check("day count undefined codes", d.value == 0, f"conv {conv}: d {d.value}")


# AMOUNTS


def check_amounts(lib, chk, rng, cases):
    principal, accrued = ctypes.c_uint64(), ctypes.c_uint64()
    bases = [360, 365] + [f * days for f, spans in
                          ((1, (365, 366)), (2, range(181, 185)), (4, range(89, 93)), (12, range(28, 32)))
                          for days in spans]

    def run(qty, price, coupon, days, basis, group):
        lib.sptr_m_amounts(qty, price, coupon, days, basis, ctypes.byref(principal), ctypes.byref(accrued))
        want = (qty * price // 10**6, qty * coupon * days // (basis * 10**6))
        got = (principal.value, accrued.value)
        chk.check(group, got == want, f"Q {qty} P {price} C {coupon} N {days} D {basis}: {got} != {want}")

    edges = [0, 1, 999999, 1000000, (1 << 32) - 1]
    for qty in (0, 1, 10**6, (1 << 40) - 1):
        for price in edges:
            for coupon in edges:
                for days in (0, 1, 181, (1 << 18) - 1):
                    for basis in (336, 360, 365, 372):
                        run(qty, price, coupon, days, basis, "amounts edges")

    def bits(width):
        return rng.getrandbits(rng.randrange(1, width + 1))

    for _ in range(cases):
        run(bits(40), bits(32), bits(32), rng.randrange(1 << 18), rng.choice(bases), "amounts random")

    # Products placed exactly on and next to a multiple of the divisor
    for _ in range(cases // 4):
        basis = rng.choice(bases)
        days = rng.randrange(1, 1 << 18)
        coupon = rng.randrange(1, 1 << 32)
        step = basis * 10**6
        target = rng.randrange(1, ((1 << 40) * coupon * days) // step) * step
        qty = target // (coupon * days)
        for delta in (-1, 0, 1):
            if 0 < qty + delta < (1 << 40):
                run(qty + delta, rng.randrange(1 << 32), coupon, days, basis, "amounts near divisor")


# MESSAGES AND STATE

REASONS = {name: code for code, name in enumerate(
    "PASS FRAMING CRC SEQUENCE KILL_GLOBAL PARITY UNKNOWN KILL_ACCOUNT DATE_QTY UNSUPPORTED "
    "SETTLE_WINDOW SETTLE_WEEKEND SETTLE_MATURITY MAX_FACE PRICE_COLLAR MAX_NOTIONAL RATE "
    "ACCOUNT_LIMIT ISSUER_LIMIT NO_HANDLE".split())}

BUSDATE = datetime.date(2026, 12, 21)
SETTLE = datetime.date(2026, 12, 23)
QTY = 1_000_000
PRICE = 101_500_000
COUPON = 5_000_000


def order_bytes(acct=3, instr=5, side=0, price=PRICE, qty=QTY, settle=SETTLE, seq=1,
                clid=0x1122334455667788, msg_type=1, length=64, crc_ok=True, handle=None):
    data = bytearray(64)
    data[0], data[1] = msg_type, length
    data[2:4] = acct.to_bytes(2, "little")
    data[4:8] = seq.to_bytes(4, "little")
    data[8:10] = instr.to_bytes(2, "little")
    data[10] = side
    data[11] = 0x5A
    data[12:16] = price.to_bytes(4, "little")
    data[16:21] = qty.to_bytes(5, "little")
    settle_word = settle if isinstance(settle, int) else date_word(settle)
    data[24:28] = settle_word.to_bytes(4, "little")
    data[32:40] = clid.to_bytes(8, "little")
    data[40:60] = bytes(range(0xA0, 0xB4))
    if handle is not None:
        data[40:42] = handle.to_bytes(2, "little")
    crc = zlib.crc32(bytes(data[:60])) ^ (0 if crc_ok else 1)
    data[60:64] = crc.to_bytes(4, "little")
    return [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(8)]


class Gate:
    def __init__(self, lib, aw=(4, 4, 2)):
        self.lib = lib
        self.seq = 0
        lib.sptr_m_reset(*aw)

    def send(self, beats, tick=1000, keeps=None, lasts=None):
        count = len(beats)
        for i, beat in enumerate(beats):
            keep = keeps[i] if keeps else 0xFF
            last = lasts[i] if lasts else int(i == count - 1)
            self.lib.sptr_m_msg_beat(beat, keep, last)
        is_pass = ctypes.c_int()
        words = [ctypes.c_uint64() for _ in range(4)]
        self.lib.sptr_m_msg_end(tick, ctypes.byref(is_pass), *[ctypes.byref(w) for w in words])
        r0, r1, r2, r3 = (w.value for w in words)
        return {"pass": is_pass.value, "clid": r0, "principal": r1, "accrued": r2,
                "seq": r3 & 0xFFFFFFFF, "ingress": (r3 >> 32) & 0xFFFF, "beats": (r3 >> 48) & 0xFF,
                "reason": r3 >> 56}

    def order(self, tick=1000, **fields):
        self.seq += 1
        fields.setdefault("seq", self.seq)
        return self.send(order_bytes(**fields), tick)

    def commit(self, table, index, words, bad=0):
        for i, value in enumerate(words):
            self.lib.sptr_m_stage_word(table, i, value)
        self.lib.sptr_m_commit(table, index, bad)

    def instrument(self, index=5, enabled=1, conv=0, freq_code=1, eom=0, issuer=2, coupon=COUPON,
                   maturity=word(2031, 2, 15), dated=word(2021, 2, 15), first=word(2021, 8, 15),
                   ref=100_000_000, collar=200, bad=0):
        word0 = enabled | conv << 1 | freq_code << 4 | eom << 6 | issuer << 16
        self.commit(0, index, [word0, coupon, maturity, dated, first, ref, collar], bad)

    def account(self, index=3, enabled=1, kill=0, max_face=10**9, max_notional=10**12,
                buy_limit=10**13, sell_limit=10**13, rate=1, burst=100, bad=0):
        def split(value):
            return [value & 0xFFFFFFFF, value >> 32]
        words = [enabled | kill << 1] + split(max_face) + split(max_notional) + split(buy_limit)
        words += split(sell_limit) + [rate, burst]
        self.commit(1, index, words, bad)

    def issuer(self, index=2, enabled=1, limit=10**14, bad=0):
        self.commit(2, index, [enabled, limit & 0xFFFFFFFF, limit >> 32], bad)

    def standard(self):
        self.instrument()
        self.account()
        self.issuer()
        self.lib.sptr_m_set_busdate(date_word(BUSDATE))
        self.lib.sptr_m_set_kill(0)

    def xacc(self, op, target, index, a=0, b=0, bad=0):
        ra, rb, perr = ctypes.c_uint64(), ctypes.c_uint64(), ctypes.c_int()
        self.lib.sptr_m_xacc(op, target, index, a, b, bad, ctypes.byref(ra), ctypes.byref(rb),
                             ctypes.byref(perr))
        return ra.value, rb.value, perr.value

    def bucket(self, acct=3):
        level, tick, perr = ctypes.c_int(), ctypes.c_uint64(), ctypes.c_int()
        self.lib.sptr_m_bucket(acct, ctypes.byref(level), ctypes.byref(tick), ctypes.byref(perr))
        return level.value, tick.value, perr.value


def expected_accrued(days, basis):
    return QTY * COUPON * days // (basis * 10**6)


BASE_PRINCIPAL = QTY * PRICE // 10**6
BASE_ACCRUED = expected_accrued(128, 360)  # 30/360 from 2026-08-15 to 2026-12-23


def check_reasons(lib, chk):
    """One order on the standard set-up with one thing changed, against a reason chosen by hand."""
    group = "message reasons"
    act_days = (SETTLE - datetime.date(2026, 8, 15)).days
    period = (datetime.date(2027, 2, 15) - datetime.date(2026, 8, 15)).days
    ok = ("PASS", BASE_PRINCIPAL, BASE_ACCRUED)

    def scenario(name, want, setup=None, **fields):
        gate = Gate(lib)
        gate.standard()
        if setup:
            setup(gate)
        result = gate.order(**fields)
        reason, principal, accrued = want
        got = (result["reason"], result["principal"], result["accrued"])
        expect = (REASONS[reason], principal, accrued)
        chk.check(group, got == expect and result["pass"] == (reason == "PASS"),
                  f"{name}: got {got} pass {result['pass']}, want {expect}")
        return gate, result

    def rejected(reason):
        return (reason, 0, 0)

    def priced(reason):
        return (reason, BASE_PRINCIPAL, BASE_ACCRUED)

    scenario("standard order", ok)
    scenario("30E/360", ok, lambda g: g.instrument(conv=1))
    scenario("ACT/360", ("PASS", BASE_PRINCIPAL, expected_accrued(act_days, 360)),
             lambda g: g.instrument(conv=2))
    scenario("ACT/365", ("PASS", BASE_PRINCIPAL, expected_accrued(act_days, 365)),
             lambda g: g.instrument(conv=3))
    scenario("ACT/ACT ICMA", ("PASS", BASE_PRINCIPAL, expected_accrued(act_days, 2 * period)),
             lambda g: g.instrument(conv=4))
    scenario("before first coupon accrues from dated", ("PASS", BASE_PRINCIPAL, expected_accrued(22, 360)),
             lambda g: g.instrument(dated=word(2026, 12, 1), first=word(2027, 2, 15)))
    scenario("settle on coupon date", ("PASS", BASE_PRINCIPAL, 0),
             lambda g: g.instrument(maturity=word(2031, 6, 23)))
    scenario("settle on first coupon date", ("PASS", BASE_PRINCIPAL, 0),
             lambda g: g.instrument(conv=4, maturity=word(2031, 6, 23), dated=word(2026, 6, 1),
                                    first=word(2026, 12, 23)))

    scenario("global kill", rejected("KILL_GLOBAL"), lambda g: lib.sptr_m_set_kill(1))
    scenario("instrument parity", rejected("PARITY"), lambda g: g.instrument(bad=1))
    scenario("account parity", rejected("PARITY"), lambda g: g.account(bad=1))
    scenario("issuer parity", rejected("PARITY"), lambda g: g.issuer(bad=1))
    scenario("account exposure parity", rejected("PARITY"), lambda g: g.xacc(1, 0, 3, 0, 0, bad=1))
    scenario("issuer exposure parity", rejected("PARITY"), lambda g: g.xacc(1, 1, 2, 0, 0, bad=1))
    scenario("parity beats kill account", rejected("PARITY"), lambda g: g.account(kill=1, bad=1))
    scenario("parity with account out of range", rejected("PARITY"), lambda g: g.instrument(bad=1),
             acct=16)
    scenario("parity with disabled issuer", rejected("PARITY"),
             lambda g: (g.issuer(enabled=0), g.xacc(1, 1, 2, 0, 0, bad=1)))
    scenario("other account exposure parity", ok, lambda g: g.xacc(1, 0, 4, 0, 0, bad=1))

    scenario("account out of range", rejected("UNKNOWN"), acct=16)
    scenario("instrument out of range", rejected("UNKNOWN"), instr=16)
    scenario("instrument out of range, issuer 2 parity", rejected("UNKNOWN"),
             lambda g: g.issuer(bad=1), instr=16)
    scenario("account disabled", rejected("UNKNOWN"), lambda g: g.account(enabled=0, kill=1))
    scenario("instrument disabled", rejected("UNKNOWN"), lambda g: g.instrument(enabled=0))
    scenario("issuer disabled", rejected("UNKNOWN"), lambda g: g.issuer(enabled=0))
    scenario("issuer out of range", rejected("UNKNOWN"), lambda g: g.instrument(issuer=4))
    scenario("account kill", rejected("KILL_ACCOUNT"), lambda g: g.account(kill=1))

    scenario("settlement invalid", rejected("DATE_QTY"), settle=word(2026, 2, 29))
    scenario("settlement 2100-02-29", rejected("DATE_QTY"), settle=word(2100, 2, 29))
    scenario("business date zero", rejected("DATE_QTY"), lambda g: lib.sptr_m_set_busdate(0))
    scenario("maturity invalid", rejected("DATE_QTY"), lambda g: g.instrument(maturity=word(2300, 1, 1)))
    scenario("dated invalid", rejected("DATE_QTY"), lambda g: g.instrument(dated=word(2021, 4, 31)))
    scenario("first coupon invalid", rejected("DATE_QTY"), lambda g: g.instrument(first=word(2021, 13, 1)))
    scenario("settlement before dated", rejected("DATE_QTY"),
             lambda g: g.instrument(dated=word(2026, 12, 24), first=word(2027, 2, 15)))
    scenario("zero quantity", rejected("DATE_QTY"), qty=0)
    scenario("convention 5", rejected("UNSUPPORTED"), lambda g: g.instrument(conv=5))
    scenario("convention 7", rejected("UNSUPPORTED"), lambda g: g.instrument(conv=7))
    scenario("ICMA before first coupon", rejected("UNSUPPORTED"),
             lambda g: g.instrument(conv=4, dated=word(2026, 12, 1), first=word(2027, 2, 15)))

    scenario("settlement before business date", priced("SETTLE_WINDOW"),
             lambda g: lib.sptr_m_set_busdate(word(2026, 12, 24)))
    scenario("settlement 31 days out", ("SETTLE_WINDOW", BASE_PRINCIPAL, expected_accrued(128, 360)),
             lambda g: lib.sptr_m_set_busdate(word(2026, 11, 22)))
    scenario("settlement 30 days out", ok, lambda g: lib.sptr_m_set_busdate(word(2026, 11, 23)))
    scenario("settlement on Saturday", ("SETTLE_WEEKEND", BASE_PRINCIPAL, expected_accrued(131, 360)),
             settle=word(2026, 12, 26))
    scenario("settlement on Sunday", ("SETTLE_WEEKEND", BASE_PRINCIPAL, expected_accrued(132, 360)),
             settle=word(2026, 12, 27))
    scenario("settlement on maturity", ("SETTLE_MATURITY", BASE_PRINCIPAL, 0),
             lambda g: g.instrument(maturity=word(2026, 12, 23)))
    scenario("settlement after maturity", ("SETTLE_MATURITY", BASE_PRINCIPAL, expected_accrued(8, 360)),
             lambda g: g.instrument(maturity=word(2026, 12, 15)))
    scenario("quantity above maximum face", priced("MAX_FACE"), lambda g: g.account(max_face=QTY - 1))
    scenario("quantity at maximum face", ok, lambda g: g.account(max_face=QTY))
    scenario("price at collar", ok, lambda g: g.instrument(collar=150))
    scenario("price above collar by one", priced("PRICE_COLLAR"), lambda g: g.instrument(collar=149))
    high = 100_000_000 + 2_000_001
    scenario("price above collar", ("PRICE_COLLAR", QTY * high // 10**6, BASE_ACCRUED), price=high)
    low = 100_000_000 - 2_000_000
    scenario("price at lower collar", ("PASS", QTY * low // 10**6, BASE_ACCRUED), price=low)
    scenario("price below collar", ("PRICE_COLLAR", QTY * (low - 1) // 10**6, BASE_ACCRUED), price=low - 1)
    notional = BASE_PRINCIPAL + BASE_ACCRUED
    scenario("notional above maximum", priced("MAX_NOTIONAL"), lambda g: g.account(max_notional=notional - 1))
    scenario("notional at maximum", ok, lambda g: g.account(max_notional=notional))
    scenario("bucket empty", priced("RATE"), lambda g: g.account(rate=0))
    scenario("buy limit", priced("ACCOUNT_LIMIT"), lambda g: g.account(buy_limit=notional - 1))
    scenario("buy limit exact", ok, lambda g: g.account(buy_limit=notional))
    scenario("sell limit", priced("ACCOUNT_LIMIT"), lambda g: g.account(sell_limit=notional - 1), side=1)
    scenario("sell order ignores buy limit", ok, lambda g: g.account(buy_limit=0), side=1)
    scenario("issuer limit", priced("ISSUER_LIMIT"), lambda g: g.issuer(limit=notional - 1))
    scenario("issuer limit exact", ok, lambda g: g.issuer(limit=notional))
    scenario("limit and parity order", rejected("PARITY"),
             lambda g: (g.issuer(limit=0, bad=1), g.account(max_face=0)))
    scenario("unknown before date", rejected("UNKNOWN"), lambda g: g.instrument(enabled=0), qty=0)
    scenario("date before window", rejected("DATE_QTY"), lambda g: lib.sptr_m_set_busdate(word(2027, 1, 1)),
             qty=0)


def check_framing(lib, chk):
    group = "message framing"
    gate = Gate(lib)
    gate.standard()
    beats = order_bytes(seq=7)

    def expect(name, result, reason, stored, clid, seq=7):
        got = (result["reason"], result["beats"], result["clid"], result["seq"], result["principal"],
               result["accrued"], result["pass"])
        want = (REASONS[reason], stored, clid, seq, 0, 0, 0)
        chk.check(group, got == want, f"{name}: {got} != {want}")

    clid = 0x1122334455667788
    expect("one beat", gate.send(beats[:1]), "FRAMING", 1, 0)
    expect("four beats", gate.send(beats[:4]), "FRAMING", 4, 0)
    expect("five beats", gate.send(beats[:5]), "FRAMING", 5, clid)
    expect("seven beats", gate.send(beats[:7]), "FRAMING", 7, clid)
    expect("twelve beats", gate.send(beats + beats[:4]), "FRAMING", 8, clid)
    expect("nine beats", gate.send(beats + [0]), "FRAMING", 8, clid)
    for index in range(8):
        keeps = [0xFF] * 8
        keeps[index] = 0x7F
        expect(f"tkeep on beat {index}", gate.send(beats, keeps=keeps), "FRAMING", 8, clid)
    expect("tkeep after beat 8 ignored, no tlast", gate.send(beats + [0], keeps=[0xFF] * 8 + [0]),
           "FRAMING", 8, clid)
    expect("type", gate.send(order_bytes(seq=7, msg_type=2)), "FRAMING", 8, clid)
    expect("length", gate.send(order_bytes(seq=7, length=63)), "FRAMING", 8, clid)
    expect("side", gate.send(order_bytes(seq=7, side=2)), "FRAMING", 8, clid)
    expect("crc", gate.send(order_bytes(seq=7, crc_ok=False)), "CRC", 8, clid)
    chk.check(group, lib.sptr_m_get_seq_last() == 0, "sequence moved on a rejected message")
    expect("runt does not touch the bucket", gate.send(beats[:3]), "FRAMING", 3, 0)
    chk.check(group, gate.bucket() == (0, 0, 0), f"bucket {gate.bucket()}")

    result = gate.send(beats, tick=1000)
    chk.check(group, result["reason"] == 0 and result["pass"] == 1, f"first valid order {result}")
    chk.check(group, lib.sptr_m_get_seq_last() == 7, "sequence not updated")
    expect("repeated sequence", gate.send(beats), "SEQUENCE", 8, clid)
    expect("backward sequence", gate.send(order_bytes(seq=6)), "SEQUENCE", 8, clid, seq=6)
    result = gate.send(order_bytes(seq=8, qty=0))
    chk.check(group, result["reason"] == REASONS["DATE_QTY"] and lib.sptr_m_get_seq_last() == 8,
              "a later reject still takes the sequence number")
    lib.sptr_m_set_seq_last(0xFFFFFFFE)
    result = gate.send(order_bytes(seq=0xFFFFFFFF))
    chk.check(group, result["reason"] == 0, f"sequence 0xFFFFFFFF {result}")
    result = gate.send(order_bytes(seq=1))
    chk.check(group, result["reason"] == REASONS["SEQUENCE"], "sequence is unsigned, no wrap")
    chk.check(group, lib.sptr_m_msg_count() == 26, f"message count {lib.sptr_m_msg_count()}")

    # Ingress count is 16 bits wide in the record
    gate = Gate(lib)
    for index in range(65537):
        lib.sptr_m_msg_beat(index, 0xFF, 1)
        if index in (0, 1, 65535, 65536):
            result = gate.send([])
            chk.check(group, result["ingress"] == index & 0xFFFF and result["beats"] == 1,
                      f"ingress {index}: {result}")
        else:
            lib.sptr_m_msg_end(0, ctypes.byref(ctypes.c_int()), *[ctypes.byref(ctypes.c_uint64())
                                                                  for _ in range(4)])


def check_state(lib, chk):
    group = "state and buckets"
    gate = Gate(lib)
    gate.standard()
    notional = BASE_PRINCIPAL + BASE_ACCRUED

    def reason_of(result):
        return result["reason"]

    # Token bucket: rate 1, burst 2
    gate.account(rate=1, burst=2)
    chk.check(group, reason_of(gate.order(tick=0)) == REASONS["RATE"], "empty bucket at tick 0")
    chk.check(group, gate.bucket() == (0, 0, 0), f"bucket {gate.bucket()}")
    chk.check(group, reason_of(gate.order(tick=5)) == 0, "refill to burst")
    chk.check(group, gate.bucket() == (1, 5, 0), f"bucket after pass {gate.bucket()}")
    chk.check(group, reason_of(gate.order(tick=5)) == 0, "second token")
    chk.check(group, reason_of(gate.order(tick=5)) == REASONS["RATE"], "bucket drained")
    chk.check(group, gate.bucket() == (0, 5, 0), f"bucket drained {gate.bucket()}")
    chk.check(group, reason_of(gate.order(tick=3)) == REASONS["RATE"], "tick behind last")
    chk.check(group, gate.bucket() == (0, 3, 0), f"bucket written at T {gate.bucket()}")
    chk.check(group, reason_of(gate.order(tick=4)) == 0, "one tick one token")
    chk.check(group, lib.sptr_m_acct_open(3, 0) == 3 * notional and lib.sptr_m_issuer_open(2) == 3 * notional,
              f"running sums {lib.sptr_m_acct_open(3, 0)} {lib.sptr_m_issuer_open(2)}")
    chk.check(group, gate.order(tick=100, side=1)["reason"] == 0, "sell")
    chk.check(group, lib.sptr_m_acct_open(3, 1) == notional and lib.sptr_m_issuer_open(2) == 4 * notional,
              "sell sum")

    # Rejects still refill and write the bucket; kill and parity too
    gate.account(rate=3, burst=1000)
    lib.sptr_m_set_kill(1)
    chk.check(group, reason_of(gate.order(tick=110)) == REASONS["KILL_GLOBAL"], "kill")
    chk.check(group, gate.bucket() == (31, 110, 0), f"refill under kill {gate.bucket()}")
    lib.sptr_m_set_kill(0)
    gate.account(rate=1000, burst=60000)
    chk.check(group, reason_of(gate.order(tick=110 + 70000)) == 0, "saturated elapsed")
    chk.check(group, gate.bucket() == (59999, 70110, 0), f"elapsed saturates {gate.bucket()}")
    gate.account(rate=1, burst=10)
    chk.check(group, reason_of(gate.order(tick=70111)) == 0, "burst lowered")
    chk.check(group, gate.bucket() == (9, 70111, 0), f"level capped by new burst {gate.bucket()}")
    gate.account(rate=1, burst=10, max_face=0)
    chk.check(group, reason_of(gate.order(tick=70112)) == REASONS["MAX_FACE"], "reject keeps token")
    chk.check(group, gate.bucket() == (10, 70112, 0), f"no token taken {gate.bucket()}")
    chk.check(group, reason_of(gate.order(tick=70113, acct=16)) == REASONS["UNKNOWN"], "out of range")

    # Bucket parity: injected on the next bucket write, repaired as an empty bucket
    gate.account(rate=1, burst=10)
    lib.sptr_m_inject_bucket()
    chk.check(group, reason_of(gate.order(tick=70120, acct=4)) == REASONS["UNKNOWN"], "other account")
    chk.check(group, gate.bucket(4) == (0, 70120, 1), f"injected write {gate.bucket(4)}")
    chk.check(group, reason_of(gate.order(tick=70121)) == 0, "own bucket clean")
    gate.account(index=4)
    chk.check(group, reason_of(gate.order(tick=70125, acct=4)) == REASONS["PARITY"], "bucket parity")
    chk.check(group, gate.bucket(4) == (0, 70125, 0), f"repaired bucket {gate.bucket(4)}")
    chk.check(group, reason_of(gate.order(tick=70126, acct=4)) == 0, "after repair")
    chk.check(group, gate.bucket(4) == (0, 70126, 0), f"after repair {gate.bucket(4)}")
    lib.sptr_m_inject_bucket()
    lib.sptr_m_inject_bucket_withdraw()
    gate.order(tick=70127, acct=4)
    chk.check(group, gate.bucket(4)[2] == 0, f"withdrawn injection {gate.bucket(4)}")

    # Exposure access
    top = (1 << 64) - 1
    chk.check(group, gate.xacc(1, 0, 5, top - 10, 50) == (top - 10, 50, 0), "set")
    chk.check(group, gate.xacc(2, 0, 5, 100, (-80) & top) == (top, 0, 0), "adjust saturates")
    chk.check(group, gate.xacc(0, 0, 5) == (top, 0, 0), "read")
    chk.check(group, gate.xacc(2, 0, 5, (-(1 << 63)) & top, 7) == (top - (1 << 63), 7, 0), "adjust down")
    chk.check(group, gate.xacc(1, 1, 3, 42, 99) == (42, 0, 0), "issuer set")
    chk.check(group, gate.xacc(2, 1, 3, (-43) & top, 0) == (0, 0, 0), "issuer adjust to zero")
    chk.check(group, gate.xacc(1, 0, 6, 11, 12, bad=1) == (11, 12, 0), "set with bad parity")
    chk.check(group, gate.xacc(0, 0, 6) == (11, 12, 1), "read bad word")
    chk.check(group, gate.xacc(2, 0, 6, 1, 1) == (11, 12, 1), "adjust bad word changes nothing")
    chk.check(group, gate.xacc(1, 0, 6, 20, 21) == (11, 12, 1), "set repairs, returns stored")
    chk.check(group, gate.xacc(0, 0, 6) == (20, 21, 0), "after repair")
    chk.check(group, gate.xacc(0, 0, 16) == (20, 21, 0), "index out of range ignored")
    chk.check(group, gate.xacc(0, 1, 4) == (20, 21, 0), "issuer index out of range ignored")

    # Staged commit keeps listed bits only; read-back and parity
    for table, count in ((0, 7), (1, 11), (2, 3)):
        for index in range(count):
            lib.sptr_m_stage_word(table, index, 0xFFFFFFFF)
        lib.sptr_m_commit(table, 1, table == 1)
    masks = {0: [0x03FF007F] + [0xFFFFFFFF] * 5 + [0xFFFF],
             1: [3, 0xFFFFFFFF, 0xFF] + [0xFFFFFFFF] * 6 + [0xFFFF, 0xFFFF],
             2: [1, 0xFFFFFFFF, 0xFFFFFFFF]}
    value, perr = ctypes.c_uint32(), ctypes.c_int()
    for table, mask in masks.items():
        for index, want in enumerate(mask):
            lib.sptr_m_readback(table, 1, index, ctypes.byref(value), ctypes.byref(perr))
            chk.check(group, (value.value, perr.value) == (want, int(table == 1)),
                      f"read-back table {table} word {index}: {value.value:08x} {perr.value}")
    lib.sptr_m_readback(2, 0, 1, ctypes.byref(value), ctypes.byref(perr))
    chk.check(group, (value.value, perr.value) == (0, 0), "read-back of a reset entry")
    lib.sptr_m_readback(2, 9, 1, ctypes.byref(value), ctypes.byref(perr))
    chk.check(group, (value.value, perr.value) == (0, 0), "read-back out of range keeps registers")

    # Reset clears everything
    gate = Gate(lib)
    chk.check(group, gate.bucket(4) == (0, 0, 0) and lib.sptr_m_acct_open(3, 0) == 0 and
              lib.sptr_m_issuer_open(2) == 0 and lib.sptr_m_get_seq_last() == 0 and
              lib.sptr_m_msg_count() == 0, "reset state")
    gate.instrument()
    gate.account()
    gate.issuer()
    lib.sptr_m_set_busdate(date_word(BUSDATE))
    chk.check(group, gate.order()["reason"] == REASONS["KILL_GLOBAL"], "kill engaged at reset")


# RANDOM ORDERS AGAINST A SECOND IMPLEMENTATION

STAGE_MASKS = ([0x03FF007F] + [0xFFFFFFFF] * 5 + [0xFFFF],
               [3, 0xFFFFFFFF, 0xFF] + [0xFFFFFFFF] * 6 + [0xFFFF, 0xFFFF],
               [1, 0xFFFFFFFF, 0xFFFFFFFF])


def date_valid(value):
    year, month, day = unword(value)
    try:
        return FIRST <= datetime.date(year, month, day) <= LAST
    except ValueError:
        return False


def as_date(value):
    return datetime.date(*unword(value))


class ShadowGate:
    """The message rules of the specification, written a second time over Python integers."""

    def __init__(self, aw):
        self.size = [1 << width for width in aw]
        self.entries = [{}, {}, {}]
        self.staging = [[0] * len(mask) for mask in STAGE_MASKS]
        self.acct_expo = {}
        self.issuer_expo = {}
        self.buckets = {}
        self.inject_bucket = False
        self.kill = True
        self.busdate = 0
        self.seq_last = 0
        self.ingress = 0

    def commit(self, table, index, bad):
        if index < self.size[table]:
            words = [value & mask for value, mask in zip(self.staging[table], STAGE_MASKS[table])]
            self.entries[table][index] = (words, bad)

    def entry(self, table, index):
        return self.entries[table].get(index, ([0] * len(STAGE_MASKS[table]), False))

    def xacc(self, op, target, index, a, b, bad):
        store = self.acct_expo if target == 0 else self.issuer_expo
        if index >= self.size[1 if target == 0 else 2]:
            return
        values, was_bad = store.get(index, ([0, 0], False))
        if op == 1:
            store[index] = ([a, b if target == 0 else 0], bad)
        elif op == 2 and not was_bad:
            def adjust(value, delta):
                delta -= (1 << 64) if delta >> 63 else 0
                return min(max(value + delta, 0), (1 << 64) - 1)
            store[index] = ([adjust(values[0], a), adjust(values[1], b) if target == 0 else 0], bad)

    def message(self, beats, keeps, lasts, tick):
        data = b"".join(beat.to_bytes(8, "little") for beat in beats[:8])
        stored = min(len(beats), 8)
        record = {"clid": int.from_bytes(data[32:40], "little") if stored >= 5 else 0,
                  "seq": int.from_bytes(data[4:8], "little"), "ingress": self.ingress & 0xFFFF,
                  "beats": stored, "principal": 0, "accrued": 0}
        self.ingress += 1
        framing = (len(beats) != 8 or not lasts[7] or any(k != 0xFF for k in keeps[:8]) or
                   data[0] != 1 or data[1] != 64 or data[10] > 1)
        if framing:
            record["reason"] = REASONS["FRAMING"]
        elif zlib.crc32(data[:60]) != int.from_bytes(data[60:64], "little"):
            record["reason"] = REASONS["CRC"]
        elif record["seq"] <= self.seq_last:
            record["reason"] = REASONS["SEQUENCE"]
        else:
            self.seq_last = record["seq"]
            record["reason"] = self.order(data, tick, record)
        record["pass"] = int(record["reason"] == 0)
        return record

    def admit(self, acct, instr, instr_words, sell, qty, price, settle, notional, record):
        return "PASS"

    def order(self, data, tick, record):
        acct = int.from_bytes(data[2:4], "little")
        instr = int.from_bytes(data[8:10], "little")
        sell = data[10]
        price = int.from_bytes(data[12:16], "little")
        qty = int.from_bytes(data[16:21], "little")
        settle = int.from_bytes(data[24:28], "little")

        acct_ok, instr_ok = acct < self.size[1], instr < self.size[0]
        iw, ibad = self.entry(0, instr) if instr_ok else ([0] * 7, False)
        aw, abad = self.entry(1, acct) if acct_ok else ([0] * 11, False)
        issuer = (iw[0] >> 16) & 0x3FF
        issuer_ok = instr_ok and issuer < self.size[2]
        sw, sbad = self.entry(2, issuer) if issuer_ok else ([0] * 3, False)
        aexpo, aexpo_bad = self.acct_expo.get(acct, ([0, 0], False))
        iexpo, iexpo_bad = self.issuer_expo.get(issuer, ([0, 0], False))
        level, last, bucket_bad = self.buckets.get(acct, (0, 0, False))

        rate, burst = aw[9], aw[10]
        if not bucket_bad:
            elapsed = min(tick - last, 65535) if tick >= last else 0
            level = min(burst, level + elapsed * rate)
        parity = ((instr_ok and ibad) or (acct_ok and (abad or aexpo_bad or bucket_bad)) or
                  (issuer_ok and (sbad or iexpo_bad)))

        conv, code, eom = (iw[0] >> 1) & 7, (iw[0] >> 4) & 3, (iw[0] >> 6) & 1
        coupon, maturity, dated, first, ref, collar = iw[1:7]
        reason = None
        if self.kill:
            reason = "KILL_GLOBAL"
        elif parity:
            reason = "PARITY"
        elif not (acct_ok and instr_ok and issuer_ok and aw[0] & 1 and iw[0] & 1 and sw[0] & 1):
            reason = "UNKNOWN"
        elif aw[0] & 2:
            reason = "KILL_ACCOUNT"
        elif (not all(date_valid(v) for v in (settle, self.busdate, maturity, dated, first))
              or as_date(settle) < as_date(dated) or qty == 0):
            reason = "DATE_QTY"
        elif conv > 4 or (conv == 4 and as_date(settle) < as_date(first)):
            reason = "UNSUPPORTED"

        if reason is None:
            freq = FREQS[code]
            prev, next_date = brute_coupon_dates(unword(settle), unword(maturity), freq, eom)
            start = unword(dated) if as_date(settle) < as_date(first) else prev
            days, basis = reference_day_count(conv, freq, start, unword(settle), prev, next_date)
            principal = qty * price // 10**6
            accrued = qty * coupon * days // (basis * 10**6)
            notional = principal + accrued
            record["principal"], record["accrued"] = principal, accrued
            face = aw[1] | (aw[2] << 32)
            limits = (aw[5] | aw[6] << 32, aw[7] | aw[8] << 32)
            gap = (as_date(settle) - as_date(self.busdate)).days
            if not 0 <= gap <= 30:
                reason = "SETTLE_WINDOW"
            elif as_date(settle).weekday() >= 5:
                reason = "SETTLE_WEEKEND"
            elif as_date(settle) >= as_date(maturity):
                reason = "SETTLE_MATURITY"
            elif qty > face:
                reason = "MAX_FACE"
            elif abs(price - ref) * 10000 > collar * ref:
                reason = "PRICE_COLLAR"
            elif notional > (aw[3] | aw[4] << 32):
                reason = "MAX_NOTIONAL"
            elif level == 0:
                reason = "RATE"
            elif aexpo[sell] + notional > limits[sell]:
                reason = "ACCOUNT_LIMIT"
            elif iexpo[0] + notional > (sw[1] | sw[2] << 32):
                reason = "ISSUER_LIMIT"
            else:
                reason = self.admit(acct, instr, iw, sell, qty, price, settle, notional, record)
            if reason == "PASS":
                aexpo = list(aexpo)
                aexpo[sell] += notional
                self.acct_expo[acct] = (aexpo, False)
                self.issuer_expo[issuer] = ([iexpo[0] + notional, 0], False)
                level -= 1

        if acct_ok:
            self.buckets[acct] = (0 if bucket_bad else level, tick, self.inject_bucket)
            self.inject_bucket = False
        return REASONS[reason]


def random_instrument(rng, gate_size):
    conv = rng.choice([0, 0, 1, 1, 2, 3, 4, 4, 4, 5, 7])
    eom = rng.randrange(2)
    maturity = rng.choice([biased_date(rng) if rng.random() < 0.3 else LAST, BUSDATE + datetime.timedelta(days=rng.randrange(9000)),
                           BUSDATE + datetime.timedelta(days=rng.randrange(9000)),
                           near_date(rng, BUSDATE, 40)])
    dated = BUSDATE - datetime.timedelta(days=rng.randrange(-20, 4000))
    first = dated + datetime.timedelta(days=rng.randrange(0, 400))
    words = [rng.random() < 0.97 or 0, conv, rng.randrange(4), eom, rng.choice(list(range(gate_size)) * 6 + [gate_size])]
    word0 = int(bool(words[0])) | words[1] << 1 | words[2] << 4 | words[3] << 6 | words[4] << 16
    word0 |= rng.getrandbits(32) & ~0x03FF007F if rng.random() < 0.2 else 0
    dates = [date_word(maturity), date_word(dated), date_word(min(first, LAST))]
    if rng.random() < 0.05:
        dates[rng.randrange(3)] = rng.choice([word(2100, 2, 29), word(2024, 4, 31), word(1899, 12, 31)])
    collar = rng.choice([0, 200, 1000, 5000, 0xFFFF, 0xFFFF])
    return [word0, rng.randrange(12_000_000), *dates, rng.randrange(90_000_000, 110_000_000), collar]


def random_account(rng):
    def split(value):
        return [value & 0xFFFFFFFF, value >> 32]
    flags = int(rng.random() < 0.97) | (int(rng.random() < 0.06) << 1)
    face = rng.choice([10**5, 10**6, 10**7, 10**7, (1 << 40) - 1, (1 << 40) - 1])
    most = rng.choice([10**8, 10**9, 10**10, 10**10, (1 << 64) - 1])
    limits = [rng.choice([10**8, 10**9, 5 * 10**9, 10**11, (1 << 64) - 1]) for _ in range(2)]
    words = [flags] + split(face) + split(most) + split(limits[0]) + split(limits[1])
    return words + [rng.choice([0, 1, 1, 2, 7]), rng.choice([0, 1, 3, 5, 100, 100])]


def check_random_orders(lib, chk, rng, count):
    group = "random orders vs second model"
    aw = (3, 3, 2)
    gate = Gate(lib, aw)
    shadow = ShadowGate(aw)
    seen = [0] * 20
    tick = 0

    def commit(table, index, words, bad):
        for position, value in enumerate(words):
            lib.sptr_m_stage_word(table, position, value)
            shadow.staging[table][position] = value
        lib.sptr_m_commit(table, index, bad)
        shadow.commit(table, index, bad)

    def set_busdate(value):
        lib.sptr_m_set_busdate(value)
        shadow.busdate = value

    for index in range(9):
        commit(0, index, random_instrument(rng, 4), 0)
        commit(1, index, random_account(rng), 0)
        commit(2, index, [int(rng.random() < 0.97), rng.getrandbits(32), rng.randrange(4)], 0)
    set_busdate(date_word(BUSDATE))
    lib.sptr_m_set_kill(0)
    shadow.kill = False

    for number in range(count):
        event = rng.random()
        if event < 0.08:
            table = rng.randrange(3)
            words = (random_instrument(rng, 4), random_account(rng),
                     [int(rng.random() < 0.97), rng.getrandbits(32), rng.randrange(4)])[table]
            commit(table, rng.randrange(9), words, int(rng.random() < 0.03))
        elif event < 0.11:
            op, target = rng.choice([1, 1, 2]), rng.randrange(2)
            index = rng.randrange(10)
            a = rng.choice([0, rng.getrandbits(33), (-rng.getrandbits(33)) & ((1 << 64) - 1)])
            b = rng.choice([0, rng.getrandbits(33), (1 << 64) - 1])
            bad = int(rng.random() < 0.03)
            gate.xacc(op, target, index, a, b, bad)
            shadow.xacc(op, target, index, a, b, bad)
        elif event < 0.115:
            lib.sptr_m_inject_bucket()
            shadow.inject_bucket = True
        elif event < 0.13:
            on = int(rng.random() < 0.5)
            lib.sptr_m_set_kill(on)
            shadow.kill = bool(on)
        elif event < 0.14:
            set_busdate(rng.choice([date_word(near_date(rng, BUSDATE, 20)), 0, word(2026, 2, 30)]))
        elif event < 0.15:
            value = shadow.seq_last + rng.randrange(-5, 5)
            lib.sptr_m_set_seq_last(value & 0xFFFFFFFF)
            shadow.seq_last = value & 0xFFFFFFFF
        if shadow.kill and rng.random() < 0.2:
            lib.sptr_m_set_kill(0)
            shadow.kill = False
        if not date_valid(shadow.busdate) and rng.random() < 0.3:
            set_busdate(date_word(BUSDATE))

        bus = as_date(shadow.busdate) if date_valid(shadow.busdate) else BUSDATE
        settle = bus + datetime.timedelta(days=rng.randrange(-2, 33) if rng.random() < 0.2
                                          else rng.randrange(0, 31))
        if settle.weekday() >= 5 and rng.random() < 0.8:
            settle += datetime.timedelta(days=2)
        settle = min(settle, LAST)
        settle_word = date_word(settle) if rng.random() < 0.97 else rng.choice(
            [word(2026, 2, 29), word(2100, 2, 29), 0])
        instr = rng.randrange(8) if rng.random() < 0.95 else 8
        reference = shadow.entry(0, instr)[0][5] if instr < 8 else 100_000_000
        if rng.random() < 0.9:
            price = max(0, reference + rng.randrange(-3_000_000, 3_000_000))
        else:
            price = rng.getrandbits(32)
        seq = shadow.seq_last + (1 if rng.random() < 0.93 else rng.randrange(-2, 1))
        qty = rng.choice([0, 1, 10**5, 10**6, 10**6, 3 * 10**6, 3 * 10**6, 3 * 10**6, rng.getrandbits(40)])
        beats = order_bytes(acct=rng.randrange(8) if rng.random() < 0.95 else 8, instr=instr, side=rng.choice([0, 1] * 20 + [2]),
                            price=price, qty=qty, settle=settle_word, seq=seq & 0xFFFFFFFF,
                            clid=rng.getrandbits(64), crc_ok=rng.random() < 0.97,
                            msg_type=1 if rng.random() < 0.98 else 3,
                            length=64 if rng.random() < 0.98 else 65)
        keeps = [0xFF] * len(beats)
        lasts = [0] * 7 + [1]
        shape = rng.random()
        if shape < 0.02:
            beats = beats[:rng.randrange(1, 8)]
            keeps, lasts = keeps[:len(beats)], [0] * (len(beats) - 1) + [1]
        elif shape < 0.04:
            extra = rng.randrange(1, 5)
            beats = beats + [rng.getrandbits(64) for _ in range(extra)]
            keeps, lasts = [0xFF] * len(beats), [0] * (len(beats) - 1) + [1]
        elif shape < 0.05:
            keeps[rng.randrange(8)] = rng.randrange(255)
        tick += rng.choice([0, 0, 1, 1, 2, 5, 40])

        got = gate.send(beats, tick, keeps, lasts)
        want = shadow.message(beats, keeps, lasts, tick)
        seen[want["reason"]] += 1
        chk.check(group, got == want, f"message {number}: {got} != {want}")
        acct = beats[0] >> 16 & 0xFFFF
        if acct < 8:
            level, last, bad = shadow.buckets.get(acct, (0, 0, False))
            chk.check(group, gate.bucket(acct) == (level, last, int(bad)),
                      f"message {number} bucket {gate.bucket(acct)} != {(level, last, bad)}")
            values = shadow.acct_expo.get(acct, ([0, 0], False))[0]
            chk.check(group, [lib.sptr_m_acct_open(acct, side) for side in (0, 1)] == values,
                      f"message {number} account {acct} sums")
        for issuer in range(4):
            value = shadow.issuer_expo.get(issuer, ([0, 0], False))[0][0]
            chk.check(group, lib.sptr_m_issuer_open(issuer) == value, f"message {number} issuer {issuer}")
        chk.check(group, lib.sptr_m_get_seq_last() == shadow.seq_last, f"message {number} sequence")

    missing = [name for name, code in REASONS.items() if code < 19 and not seen[code]]
    chk.check("random orders reach every reason", not missing, f"never reached: {missing}")
    print("reasons reached by random orders:",
          " ".join(f"{name}={seen[code]}" for name, code in REASONS.items() if code < 19))


# GATE-X

OUTCOMES = {name: code for code, name in enumerate(
    "FILL PARTIAL CANCEL VENUE_REJECT OVERFILL NOT_OPEN FRAMING CRC ENTRY_PARITY UNPRICED "
    "EXPO_PARITY".split())}
OOT_MASKS = [0x03FF0003, 0x3FFF0FFF, 0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFFFFFFFF]
TOP = (1 << 64) - 1


def report_bytes(kind=0x11, handle=0, price=PRICE, qty=QTY, length=32, crc_ok=True, filler=0x5A):
    data = bytearray([filler]) * 32
    data[0], data[1] = kind, length
    data[2:4] = handle.to_bytes(2, "little")
    data[4:8] = price.to_bytes(4, "little")
    data[8:13] = qty.to_bytes(5, "little")
    crc = zlib.crc32(bytes(data[:28])) ^ (0 if crc_ok else 0x100)
    data[28:32] = crc.to_bytes(4, "little")
    return [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(4)]


def handle_patch(delta):
    """Column sum of the CRC's linear map over the handle field, from zlib alone."""
    zero = bytes(60)
    patched = bytearray(zero)
    patched[40:42] = delta.to_bytes(2, "little")
    return zlib.crc32(bytes(patched)) ^ zlib.crc32(zero)


def signed(value):
    return value - (1 << 64) if value >> 63 else value


class GateX(Gate):
    def __init__(self, lib, aw=(4, 4, 2), handle_aw=3):
        super().__init__(lib, aw)
        lib.sptr_m_reset_x(*aw, handle_aw)

    def report(self, beats, keeps=None, lasts=None):
        for i, beat in enumerate(beats):
            keep = keeps[i] if keeps else 0xFF
            last = lasts[i] if lasts else int(i == len(beats) - 1)
            self.lib.sptr_m_rpt_beat(beat, keep, last)
        return self.lib.sptr_m_rpt_classify()

    def pass_beats(self):
        return [self.lib.sptr_m_pass_beat(i) for i in range(8)]

    def rsv(self, handle):
        value, perr = ctypes.c_uint64(), ctypes.c_int()
        self.lib.sptr_m_rsv(handle, ctypes.byref(value), ctypes.byref(perr))
        return value.value, perr.value

    def fnet(self, acct):
        value, perr = ctypes.c_uint64(), ctypes.c_int()
        self.lib.sptr_m_fnet(acct, ctypes.byref(value), ctypes.byref(perr))
        return signed(value.value), perr.value

    def free_list(self):
        return [(self.lib.sptr_m_free_handle(i), self.lib.sptr_m_free_bad(i))
                for i in range(self.lib.sptr_m_free_count())]

    def xcount(self):
        return [self.lib.sptr_m_xcount(i) for i in range(11)]

    def oot_commit(self, handle, words, bad=0):
        self.commit(6, handle, words, bad)

    def oot_words(self, handle):
        value, perr = ctypes.c_uint32(), ctypes.c_int()
        words = []
        for w in range(6):
            self.lib.sptr_m_readback(6, handle, w, ctypes.byref(value), ctypes.byref(perr))
            words.append(value.value)
        return words, perr.value


def oot_entry_words(open_flag, side, acct, instr, issuer, remaining, price, settle):
    return [open_flag | side << 1 | issuer << 16, acct | instr << 16, remaining & 0xFFFFFFFF,
            remaining >> 32, price, settle]


def stamped_ok(inputs, sent, handle):
    """Every byte as input except the handle field and the CRC, which is a plain CRC."""
    data_in = b"".join(beat.to_bytes(8, "little") for beat in inputs)
    data_out = b"".join(beat.to_bytes(8, "little") for beat in sent)
    crc_out = int.from_bytes(data_out[60:64], "little")
    field_in = int.from_bytes(data_in[40:42], "little")
    return (data_out[:40] == data_in[:40] and data_out[42:60] == data_in[42:60] and
            int.from_bytes(data_out[40:42], "little") == handle and
            crc_out == zlib.crc32(data_out[:60]) and
            crc_out == int.from_bytes(data_in[60:64], "little") ^ handle_patch(field_in ^ handle))


def check_handle_patch(chk):
    group = "gate-x crc patch columns"
    for bit, want in ((0, 0x65673B46), (1, 0xCACE768C), (8, 0xD7E28058), (15, 0x9A11D850)):
        chk.check(group, handle_patch(1 << bit) == want, f"column {bit}: {handle_patch(1 << bit):08x}")
    chk.check(group, handle_patch(0x1234) == 0xD3212D8C, f"L(0x1234) {handle_patch(0x1234):08x}")


def check_release_accounting(lib, chk):
    group = "release accounting"
    gate = GateX(lib)
    gate.standard()
    notional = BASE_PRINCIPAL + BASE_ACCRUED
    gate.account(buy_limit=2 * notional)

    # Two orders fill the buy limit with no release before them; the third is rejected
    for _ in range(2):
        chk.check(group, gate.order()["pass"] == 1, "order within the limit")
    result = gate.order()
    chk.check(group, result["reason"] == REASONS["ACCOUNT_LIMIT"], f"third order {result}")
    chk.check(group, lib.sptr_m_release_passes() == 0 and lib.sptr_m_limit_compares() == 3,
              "no pass depends on a release yet")

    # A fill classified after it may have been seen in the window: the order can pass instead
    chk.check(group, gate.report(report_bytes(0x11, 0, PRICE, QTY)) == -1, "fill waits")
    mask = lib.sptr_m_order_window(1)
    chk.check(group, mask == 1 << REASONS["PASS"], f"window reasons {mask:#x}")
    chk.check(group, lib.sptr_m_order_window_take(result["ingress"], REASONS["NO_HANDLE"]) == -1,
              "a reason outside the window is refused")
    chk.check(group, lib.sptr_m_order_window_take(result["ingress"], REASONS["PASS"]) == 0 and
              lib.sptr_m_last_handle() == 2, f"decided again as a pass on handle {lib.sptr_m_last_handle()}")
    chk.check(group, lib.sptr_m_acct_open(3, 0) == 3 * notional and gate.rsv(2) == (notional, 0),
              "pass booked on the words as they stand")
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["FILL"] and
              lib.sptr_m_acct_open(3, 0) == 2 * notional, "fill releases after the pass")
    chk.check(group, lib.sptr_m_release_passes() == 1, "window pass counted")

    # A release between two compares lets the next order pass only because of it
    gate.report(report_bytes(0x13, 1, 0, 0))
    lib.sptr_m_rpt_apply()
    chk.check(group, gate.order()["pass"] == 1 and lib.sptr_m_release_passes() == 2,
              f"pass after a cancel, count {lib.sptr_m_release_passes()}")
    chk.check(group, gate.order()["reason"] == REASONS["ACCOUNT_LIMIT"] and
              lib.sptr_m_order_window(0) == 0, "no release since the last compare")

    # An exposure adjust starts the count again
    gate.report(report_bytes(0x14, 2, 0, 0))
    lib.sptr_m_rpt_apply()
    gate.xacc(2, 0, 3, 0, 0)
    chk.check(group, gate.order()["pass"] == 1 and lib.sptr_m_release_passes() == 2,
              "a pass after an adjust is not counted")


def check_gate_x_directed(lib, chk, rng):
    group = "gate-x directed"
    gate = GateX(lib)
    gate.standard()
    gate.account(rate=1000, burst=60000)
    notional = BASE_PRINCIPAL + BASE_ACCRUED

    # Eight passes take handles 0 to 7 whatever their own handle field holds
    for handle in range(8):
        field = rng.choice([0, 0xFFFF, 0xC000, rng.getrandbits(16)])
        beats = order_bytes(seq=handle + 1, handle=field)
        result = gate.send(beats)
        chk.check(group, result["pass"] == 1 and lib.sptr_m_last_handle() == handle,
                  f"order {handle}: {result} handle {lib.sptr_m_last_handle()}")
        chk.check(group, stamped_ok(beats, gate.pass_beats(), handle), f"stamp of handle {handle}")
        chk.check(group, gate.rsv(handle) == (notional, 0), f"reservation {handle} {gate.rsv(handle)}")
    chk.check(group, lib.sptr_m_free_count() == 0, "free list empty")
    chk.check(group, lib.sptr_m_acct_open(3, 0) == 8 * notional, "eight reservations booked")

    # A ninth order passes every other check and finds no handle; no token is taken
    level = gate.bucket()[0]
    result = gate.send(order_bytes(seq=9), tick=1000)
    chk.check(group, (result["reason"], result["principal"], result["accrued"]) ==
              (REASONS["NO_HANDLE"], BASE_PRINCIPAL, BASE_ACCRUED), f"NO_HANDLE {result}")
    chk.check(group, lib.sptr_m_last_handle() == -1 and gate.bucket()[0] == level,
              f"no handle, bucket {gate.bucket()} was {level}")
    chk.check(group, lib.sptr_m_acct_open(3, 0) == 8 * notional, "no exposure on NO_HANDLE")

    # A full fill releases the whole reservation, books the fill and returns the handle
    exec_price = 101_000_000
    fill_amount = QTY * exec_price // 10**6 + BASE_ACCRUED
    chk.check(group, gate.report(report_bytes(0x11, 2, exec_price, QTY)) == -1, "fill waits")
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["FILL"], "fill outcome")
    chk.check(group, lib.sptr_m_acct_open(3, 0) == 7 * notional and
              lib.sptr_m_issuer_open(2) == 7 * notional, "fill releases its reservation")
    chk.check(group, gate.fnet(3) == (fill_amount, 0), f"filled net {gate.fnet(3)}")
    chk.check(group, gate.free_list() == [(2, 0)] and gate.rsv(2) == (0, 0), "handle 2 returned")
    chk.check(group, gate.oot_words(2)[0][0] & 1 == 0 and gate.oot_words(2)[0][2] == 0, "entry closed")
    result = gate.send(order_bytes(seq=10, side=1))
    chk.check(group, result["pass"] and lib.sptr_m_last_handle() == 2, "returned handle taken again")

    # Partial fill of a quarter: B is the rest at the order price
    rest = QTY - QTY // 4
    rest_amount = rest * PRICE // 10**6 + rest * COUPON * 128 // (360 * 10**6)
    gate.report(report_bytes(0x12, 0, exec_price, QTY // 4))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["PARTIAL"], "partial outcome")
    chk.check(group, gate.rsv(0) == (rest_amount, 0), f"reservation after partial {gate.rsv(0)}")
    chk.check(group, lib.sptr_m_acct_open(3, 0) == 6 * notional + rest_amount, "partial release")
    chk.check(group, gate.oot_words(0)[0][2] == rest and gate.oot_words(0)[0][0] & 1, "remaining")
    # then an overfill closes it at the quantity reported
    over = rest + 5
    over_amount = over * exec_price // 10**6 + over * COUPON * 128 // (360 * 10**6)
    gate.report(report_bytes(0x12, 0, exec_price, over))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["OVERFILL"], "overfill outcome")
    chk.check(group, gate.rsv(0) == (0, 0) and lib.sptr_m_acct_open(3, 0) == 6 * notional, "overfill release")
    chk.check(group, gate.fnet(3)[0] == fill_amount + QTY // 4 * exec_price // 10**6 +
              QTY // 4 * COUPON * 128 // (360 * 10**6) + over_amount, f"filled net {gate.fnet(3)}")

    # Reports that change nothing
    before = (gate.free_list(), [gate.rsv(h) for h in range(8)], gate.fnet(3), lib.sptr_m_acct_open(3, 0))
    drops = [("closed handle", report_bytes(0x11, 0), "NOT_OPEN"),
             ("handle 8", report_bytes(0x11, 8), "NOT_OPEN"),
             ("handle 0xFFFF", report_bytes(0x13, 0xFFFF), "NOT_OPEN"),
             ("three beats", report_bytes(0x11, 1)[:3], "FRAMING"),
             ("type 0x15", report_bytes(0x15, 1), "FRAMING"),
             ("type 0x10", report_bytes(0x10, 1), "FRAMING"),
             ("length 31", report_bytes(0x11, 1, length=31), "FRAMING"),
             ("five beats", report_bytes(0x11, 1) + [0], "FRAMING"),
             ("bad crc", report_bytes(0x11, 1, crc_ok=False), "CRC")]
    for name, beats, outcome in drops:
        chk.check(group, gate.report(beats) == OUTCOMES[outcome], name)
    chk.check(group, gate.report(report_bytes(0x11, 1), keeps=[0xFF, 0xFF, 0x7F, 0xFF]) ==
              OUTCOMES["FRAMING"], "tkeep")
    for beat in report_bytes(0x11, 1):
        lib.sptr_m_rpt_beat(beat, 0xFF, 0)
    lib.sptr_m_rpt_beat(0, 0xFF, 1)
    chk.check(group, lib.sptr_m_rpt_classify() == OUTCOMES["FRAMING"], "no tlast on the fourth beat")
    after = (gate.free_list(), [gate.rsv(h) for h in range(8)], gate.fnet(3), lib.sptr_m_acct_open(3, 0))
    chk.check(group, before == after, "dropped reports change nothing")

    # Cancel and venue reject of a sell release and book nothing; the sell order is handle 2
    gate.report(report_bytes(0x13, 2, 0, 777))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["CANCEL"], "cancel")
    chk.check(group, lib.sptr_m_acct_open(3, 1) == 0 and gate.fnet(3) == after[2], "cancel release")
    gate.report(report_bytes(0x14, 1, 0, 0))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["VENUE_REJECT"], "venue reject")

    # Instrument parity: the closing fill releases everything, the partial keeps its reservation
    gate.instrument(bad=1)
    net = gate.fnet(3)
    gate.report(report_bytes(0x12, 3, exec_price, 10))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["UNPRICED"], "unpriced partial")
    chk.check(group, gate.rsv(3) == (notional, 0) and gate.oot_words(3)[0][2] == QTY - 10,
              "unpriced partial keeps its reservation, entry updated")
    gate.report(report_bytes(0x11, 3, exec_price, QTY - 10))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["UNPRICED"], "unpriced fill")
    chk.check(group, gate.rsv(3) == (0, 0) and gate.fnet(3) == net and
              gate.free_list()[-1] == (3, 0), "unpriced fill releases all, books nothing")
    gate.instrument()

    # Reservation parity: nothing released, rewritten as B
    gate.xacc(1, 2, 4, notional, 0, bad=1)
    open_before = lib.sptr_m_acct_open(3, 0)
    gate.report(report_bytes(0x12, 4, exec_price, QTY // 4))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["EXPO_PARITY"], "reservation parity")
    chk.check(group, gate.rsv(4) == (rest_amount, 0) and lib.sptr_m_acct_open(3, 0) == open_before,
              f"reservation repaired as B, nothing released {gate.rsv(4)}")

    # Account word parity: the issuer is released, the account word is left
    gate.xacc(1, 0, 3, 123, 456, bad=1)
    issuer_before = lib.sptr_m_issuer_open(2)
    gate.report(report_bytes(0x13, 5))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["EXPO_PARITY"], "account parity")
    chk.check(group, lib.sptr_m_issuer_open(2) == issuer_before - notional and
              gate.xacc(0, 0, 3) == (123, 456, 1), "issuer released, account left")
    gate.xacc(1, 0, 3, 10 * notional, 10 * notional)

    # Filled-net parity: booked nothing, counted
    gate.xacc(1, 3, 3, 5, 0, bad=1)
    gate.report(report_bytes(0x11, 6, exec_price, QTY))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["EXPO_PARITY"], "filled-net parity")
    chk.check(group, gate.fnet(3) == (5, 1), f"filled net left {gate.fnet(3)}")
    chk.check(group, gate.xacc(2, 3, 3, (-(1 << 63)) & TOP, 0) == (5, 0, 1), "adjust of a bad word")
    gate.xacc(1, 3, 3, ((1 << 63) - 10) & TOP, 0)
    chk.check(group, gate.xacc(2, 3, 3, 100, 0) == ((1 << 63) - 1, 0, 0), "filled net saturates high")
    chk.check(group, gate.xacc(1, 3, 3, (-(1 << 63) + 10) & TOP, 0)[2] == 0, "set low")
    chk.check(group, gate.xacc(2, 3, 3, (-100) & TOP, 0) == (1 << 63, 0, 0), "filled net saturates low")
    chk.check(group, gate.xacc(3, 3, 3, 1, 0) == (1 << 63, 0, 0), "operation 3 ignored")
    chk.check(group, gate.xacc(0, 2, 8) == (1 << 63, 0, 0), "reservation index out of range ignored")

    # Open-order entry parity drops the report; a commit repairs it
    words, _ = gate.oot_words(7)
    gate.oot_commit(7, words, bad=1)
    chk.check(group, gate.oot_words(7)[1] == 1, "entry parity read back")
    chk.check(group, gate.report(report_bytes(0x11, 7)) == OUTCOMES["ENTRY_PARITY"], "entry parity")
    chk.check(group, gate.report(report_bytes(0x12, 7, qty=1)) == OUTCOMES["ENTRY_PARITY"] and
              lib.sptr_m_lost() == 1, f"a dropped fill strands its handle, a partial does not {lib.sptr_m_lost()}")
    gate.oot_commit(7, words)
    gate.report(report_bytes(0x13, 7))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["CANCEL"], "after repair")

    # Closed handles wait in the order they were returned
    chk.check(group, [handle for handle, _ in gate.free_list()] == [0, 2, 1, 3, 5, 6, 7],
              f"free list {gate.free_list()}")
    chk.check(group, gate.xcount() == [1, 1, 2, 1, 1, 3, 7, 1, 2, 2, 3], f"counters {gate.xcount()}")

    # A corrupt reservation under an unpriced partial fill has no B and stays as stored
    gate.xacc(1, 2, 4, 999, 0, bad=1)
    gate.instrument(bad=1)
    gate.report(report_bytes(0x12, 4, exec_price, 1))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["EXPO_PARITY"] and gate.rsv(4) == (999, 1),
              f"corrupt reservation kept {gate.rsv(4)}")
    gate.instrument()

    # Free-handle parity: the corrupt handle rejects an order with PARITY and is lost
    gate = GateX(lib)
    gate.standard()
    gate.account(rate=1000, burst=60000)
    for seq in range(1, 9):
        gate.send(order_bytes(seq=seq))
    lib.sptr_m_inject_free()
    gate.report(report_bytes(0x13, 5))
    gate.lib.sptr_m_rpt_apply()
    gate.report(report_bytes(0x13, 6))
    gate.lib.sptr_m_rpt_apply()
    chk.check(group, gate.free_list() == [(5, 1), (6, 0)], f"injected push {gate.free_list()}")
    chk.check(group, gate.send(order_bytes(seq=9, qty=0))["reason"] == REASONS["DATE_QTY"] and
              lib.sptr_m_free_count() == 2, "a rejected order leaves the corrupt head")
    result = gate.send(order_bytes(seq=10))
    chk.check(group, (result["reason"], result["principal"], result["accrued"]) == (REASONS["PARITY"], 0, 0),
              f"corrupt head rejects with PARITY {result}")
    chk.check(group, lib.sptr_m_lost() == 1 and gate.free_list() == [(6, 0)], "corrupt head lost")
    chk.check(group, lib.sptr_m_lost_position() == 0, f"list position {lib.sptr_m_lost_position()}")
    result = gate.send(order_bytes(seq=11))
    chk.check(group, result["pass"] and lib.sptr_m_last_handle() == 6, "next handle")

    # The other side of the closing-report window: a pass given back, a NO_HANDLE made a pass
    gate = GateX(lib)
    gate.standard()
    gate.account(rate=1000, burst=60000)
    for seq in range(1, 9):
        gate.send(order_bytes(seq=seq))
    gate.report(report_bytes(0x13, 2))
    lib.sptr_m_rpt_apply()
    level = gate.bucket()[0]
    open_before = lib.sptr_m_acct_open(3, 0)
    beats = order_bytes(seq=9)
    result = gate.send(beats)
    chk.check(group, result["pass"] and lib.sptr_m_last_handle() == 2, "pass on the returned handle")
    chk.check(group, lib.sptr_m_order_flip(7) == -1, "only the last order can be turned")
    chk.check(group, lib.sptr_m_order_flip(8) == REASONS["NO_HANDLE"], "pass turned to NO_HANDLE")
    chk.check(group, gate.free_list() == [(2, 0)] and gate.rsv(2) == (0, 0) and
              gate.oot_words(2)[0][0] & 1 == 0 and lib.sptr_m_acct_open(3, 0) == open_before
              and gate.bucket()[0] == level, f"booking undone {gate.free_list()} {gate.rsv(2)}")
    chk.check(group, lib.sptr_m_order_flip(8) == REASONS["PASS"] and gate.free_list() == [] and
              stamped_ok(beats, gate.pass_beats(), 2) and gate.rsv(2) == (notional, 0) and
              lib.sptr_m_acct_open(3, 0) == open_before + notional, "NO_HANDLE turned to a pass again")
    result = gate.send(order_bytes(seq=10))
    chk.check(group, result["reason"] == REASONS["NO_HANDLE"] and lib.sptr_m_order_flip(9) == -1,
              "no handle to take")
    gate.report(report_bytes(0x14, 3))
    lib.sptr_m_rpt_apply()
    chk.check(group, lib.sptr_m_order_flip(9) == REASONS["PASS"] and lib.sptr_m_last_handle() == 3 and
              gate.free_list() == [], "NO_HANDLE turned to a pass on the handle returned after it")

    # A commit that opens a free handle can overfill the list
    gate = GateX(lib)
    gate.standard()
    gate.oot_commit(5, oot_entry_words(1, 0, 3, 5, 2, QTY, PRICE, date_word(SETTLE)))
    gate.report(report_bytes(0x13, 5))
    chk.check(group, lib.sptr_m_rpt_apply() == OUTCOMES["CANCEL"] and lib.sptr_m_free_overflow() == 1 and
              lib.sptr_m_free_count() == 8, "push into a full list is discarded")
    shown = gate.oot_words(5)
    chk.check(group, shown[0][0] & 1 == 0 and gate.oot_words(9) == shown, "read-back out of range")
    chk.check(group, gate.xcount() == [0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0], f"counters {gate.xcount()}")



class ShadowGateX(ShadowGate):
    """The Gate-X report table and free-list rules, written a second time over Python integers."""

    def __init__(self, aw, handle_aw):
        super().__init__(aw)
        self.handles = 1 << handle_aw
        self.oot = {}
        self.rsv = {}
        self.fnet = {}
        self.free = [(h, False) for h in range(self.handles)]
        self.overflow = False
        self.lost = 0
        self.inject_free = False
        self.xcount = [0] * 11
        self.pending = []
        self.oot_staging = [0] * 6
        self.last_handle = -1

    def message(self, beats, keeps, lasts, tick):
        self.last_handle = -1
        return super().message(beats, keeps, lasts, tick)

    def admit(self, acct, instr, instr_words, sell, qty, price, settle, notional, record):
        if not self.free:
            return "NO_HANDLE"
        handle, bad = self.free.pop(0)
        if bad:
            self.lost += 1
            record["principal"], record["accrued"] = 0, 0
            return "PARITY"
        self.oot[handle] = ([1, sell, acct, instr, (instr_words[0] >> 16) & 0x3FF, qty, price, settle], False)
        self.rsv[handle] = (notional, False)
        self.last_handle = handle
        return "PASS"

    def xacc(self, op, target, index, a, b, bad):
        if target < 2:
            return super().xacc(op, target, index, a, b, bad)
        store = self.rsv if target == 2 else self.fnet
        if index >= (self.handles if target == 2 else self.size[1]) or op not in (1, 2):
            return
        value, was_bad = store.get(index, (0, False))
        if op == 1:
            store[index] = (a if target == 2 else signed(a), bad)
        elif not was_bad:
            if target == 2:
                store[index] = (min(max(value + signed(a), 0), TOP), bad)
            else:
                store[index] = (min(max(value + signed(a), -(1 << 63)), (1 << 63) - 1), bad)

    def oot_commit(self, handle, bad):
        if handle < self.handles:
            w = [value & mask for value, mask in zip(self.oot_staging, OOT_MASKS)]
            self.oot[handle] = ([w[0] & 1, (w[0] >> 1) & 1, w[1] & 0xFFF, w[1] >> 16, w[0] >> 16,
                                 w[2] | w[3] << 32, w[4], w[5]], bad)

    def amount(self, instr, settle, qty, price):
        if instr >= self.size[0]:
            return None
        iw, bad = self.entry(0, instr)
        conv, code, eom = (iw[0] >> 1) & 7, (iw[0] >> 4) & 3, (iw[0] >> 6) & 1
        coupon, maturity, dated, first = iw[1:5]
        if bad or not all(date_valid(v) for v in (settle, maturity, dated, first)):
            return None
        if as_date(settle) < as_date(dated) or conv > 4 or (conv == 4 and as_date(settle) < as_date(first)):
            return None
        prev, next_date = brute_coupon_dates(unword(settle), unword(maturity), FREQS[code], eom)
        start = unword(dated) if as_date(settle) < as_date(first) else prev
        days, basis = reference_day_count(conv, FREQS[code], start, unword(settle), prev, next_date)
        return qty * price // 10**6 + qty * coupon * days // (basis * 10**6)

    def classify(self, beats, keeps, lasts):
        data = b"".join(beat.to_bytes(8, "little") for beat in beats[:4])
        handle = int.from_bytes(data[2:4], "little") if len(data) >= 4 else 0
        if (len(beats) != 4 or not lasts[3] or any(k != 0xFF for k in keeps[:4]) or
                not 0x11 <= data[0] <= 0x14 or data[1] != 32):
            outcome = "FRAMING"
        elif zlib.crc32(data[:28]) != int.from_bytes(data[28:32], "little"):
            outcome = "CRC"
        elif handle >= self.handles:
            outcome = "NOT_OPEN"
        elif self.oot.get(handle, (None, False))[1]:
            outcome = "ENTRY_PARITY"
            self.lost += data[0] != 0x12
        elif not self.oot.get(handle, ([0], False))[0][0]:
            outcome = "NOT_OPEN"
        else:
            outcome = None
        if outcome:
            self.xcount[OUTCOMES[outcome]] += 1
            return OUTCOMES[outcome]
        entry = self.oot[handle][0]
        kind = data[0] - 0x11
        fill = kind < 2
        qty = int.from_bytes(data[8:13], "little") if fill else 0
        remaining = entry[5]
        if fill and qty > remaining:
            table, closing = "OVERFILL", True
        elif kind == 0:
            table, closing = "FILL", True
        elif kind == 1:
            table, closing = "PARTIAL", qty == remaining
        else:
            table, closing = ("CANCEL", "VENUE_REJECT")[kind - 2], True
        after = 0 if closing else remaining - qty
        a = self.amount(entry[3], entry[7], qty, int.from_bytes(data[4:8], "little"))
        b = self.amount(entry[3], entry[7], after, entry[6])
        entry[5] = after
        if closing:
            entry[0] = 0
        self.pending.append((handle, table, closing, fill, entry[1], entry[2], entry[4],
                             a is not None and b is not None, a, b))
        return -1

    def apply(self):
        handle, table, closing, fill, sell, acct, issuer, ok, a, b = self.pending.pop(0)
        reserved, rsv_bad = self.rsv.get(handle, (0, False))
        new = (b if ok else 0) if closing else (b if ok else reserved)
        release, failed = 0, rsv_bad
        if rsv_bad and (closing or ok):
            self.rsv[handle] = (new, False)
        elif reserved >= new:
            release = reserved - new
            self.rsv[handle] = (new, False)
        values, acct_bad = self.acct_expo.get(acct, ([0, 0], False))
        if acct_bad:
            failed = True
        else:
            values = list(values)
            values[sell] = max(values[sell] - release, 0)
            self.acct_expo[acct] = (values, False)
        net, net_bad = self.fnet.get(acct, (0, False))
        if net_bad:
            failed = True
        elif ok and fill:
            self.fnet[acct] = (min(max(net + (-a if sell else a), -(1 << 63)), (1 << 63) - 1), False)
        values, issuer_bad = self.issuer_expo.get(issuer, ([0, 0], False))
        if issuer_bad:
            failed = True
        else:
            self.issuer_expo[issuer] = ([max(values[0] - release, 0), 0], False)
        if closing:
            if len(self.free) >= self.handles:
                self.overflow = True
            else:
                self.free.append((handle, self.inject_free))
                self.inject_free = False
        outcome = "EXPO_PARITY" if failed else table if ok else "UNPRICED"
        self.xcount[OUTCOMES[outcome]] += 1
        return OUTCOMES[outcome], release


def check_gate_x_random(lib, chk, rng, count, invariants_only):
    """Random orders and reports through the model and the second implementation. With
    invariants_only, no commit, access or parity event runs, and every closed order must have
    released exactly the reservation it took at its pass."""
    group = "gate-x invariants" if invariants_only else "gate-x random vs second model"
    aw, handle_aw = (3, 3, 2), rng.choice([2, 3, 4])
    gate = GateX(lib, aw, handle_aw)
    shadow = ShadowGateX(aw, handle_aw)
    tick = 0
    seq = 0
    life = {}     # handle -> [notional at pass, released so far]

    def commit(table, index, words, bad=0):
        for position, value in enumerate(words):
            lib.sptr_m_stage_word(table, position, value)
            if table == 6:
                shadow.oot_staging[position] = value
            else:
                shadow.staging[table][position] = value
        lib.sptr_m_commit(table, index, bad)
        if table == 6:
            shadow.oot_commit(index, bool(bad))
        else:
            shadow.commit(table, index, bool(bad))

    def instrument_words(index, coupon=None):
        conv = index % 5
        first = word(2021, 8, 15) if index % 3 else word(2027, 2, 15)
        return [1 | conv << 1 | (index % 4) << 4 | (index % 2) << 6 | (index % 4) << 16,
                coupon if coupon is not None else 1_000_000 * (index + 1), word(2031, 2, 15),
                word(2021, 2, 15), first, 100_000_000, 300]

    for index in range(8):
        commit(0, index, instrument_words(index))
        commit(1, index, [1, 0xFFFFFFFF, 0xFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF,
                          0xFFFFFFFF, 0xFFFFFFFF, 1000, 60000])
    for index in range(4):
        commit(2, index, [1, 0xFFFFFFFF, 0xFFFFFFFF])
    lib.sptr_m_set_busdate(date_word(BUSDATE))
    shadow.busdate = date_word(BUSDATE)
    lib.sptr_m_set_kill(0)
    shadow.kill = False

    def compare(where):
        chk.check(group, gate.free_list() == [(h, int(bad)) for h, bad in shadow.free],
                  f"{where}: free list {gate.free_list()} != {shadow.free}")
        for handle in range(shadow.handles):
            value, bad = shadow.rsv.get(handle, (0, False))
            chk.check(group, gate.rsv(handle) == (value, int(bad)), f"{where}: reservation {handle}")
            entry, bad = shadow.oot.get(handle, ([0] * 8, False))
            chk.check(group, gate.oot_words(handle) == (oot_entry_words(*entry), int(bad)),
                      f"{where}: entry {handle} {gate.oot_words(handle)} != {entry}")
        for acct in range(8):
            value, bad = shadow.fnet.get(acct, (0, False))
            chk.check(group, gate.fnet(acct) == (value, int(bad)), f"{where}: filled net {acct}")
            values = shadow.acct_expo.get(acct, ([0, 0], False))[0]
            chk.check(group, [lib.sptr_m_acct_open(acct, side) for side in (0, 1)] == values,
                      f"{where}: account {acct}")
        for issuer in range(4):
            chk.check(group, lib.sptr_m_issuer_open(issuer) == shadow.issuer_expo.get(issuer, ([0], 0))[0][0],
                      f"{where}: issuer {issuer}")
        chk.check(group, gate.xcount() == shadow.xcount, f"{where}: counters {gate.xcount()} != {shadow.xcount}")
        chk.check(group, (lib.sptr_m_lost(), lib.sptr_m_free_overflow()) == (shadow.lost, int(shadow.overflow)),
                  f"{where}: lost or overflow")

    def check_invariants(where):
        free = [handle for handle, _ in gate.free_list()]
        entries = {h: gate.oot_words(h)[0] for h in range(shadow.handles)}
        open_handles = [h for h in range(shadow.handles) if entries[h][0] & 1]
        chk.check(group, sorted(free + open_handles) == list(range(shadow.handles)) or
                  lib.sptr_m_rpt_pending() > 0,
                  f"{where}: handles lost or duplicated, free {free} open {open_handles}")
        if lib.sptr_m_rpt_pending() == 0:
            for acct in range(8):
                for side in (0, 1):
                    held = sum(gate.rsv(h)[0] for h in open_handles
                               if entries[h][1] & 0xFFF == acct and entries[h][0] >> 1 & 1 == side)
                    chk.check(group, lib.sptr_m_acct_open(acct, side) == held,
                              f"{where}: account {acct} side {side} open {lib.sptr_m_acct_open(acct, side)} reserved {held}")

    for number in range(count):
        event = rng.random()
        where = f"event {number}"
        if event < 0.38:
            seq += 1 if rng.random() < 0.97 else 0
            tick += rng.choice([0, 1, 3])
            qty = rng.choice([1, 999, 10**5, 10**6, 3 * 10**6, rng.randrange(1, 10**7)])
            if rng.random() < 0.04:
                qty = 0
            beats = order_bytes(acct=rng.randrange(9), instr=rng.randrange(8), side=rng.randrange(2),
                                price=rng.randrange(98_000_000, 102_000_000), qty=qty,
                                settle=SETTLE + datetime.timedelta(days=rng.choice([0, 1, 6, 7, 8])),
                                seq=seq, handle=rng.getrandbits(16), crc_ok=rng.random() < 0.97)
            got = gate.send(beats, tick)
            want = shadow.message(beats, [0xFF] * 8, [0] * 7 + [1], tick)
            chk.check(group, got == want, f"{where}: order {got} != {want}")
            chk.check(group, lib.sptr_m_last_handle() == shadow.last_handle, f"{where}: handle")
            if got["pass"]:
                chk.check(group, stamped_ok(beats, gate.pass_beats(), shadow.last_handle), f"{where}: stamp")
                life[shadow.last_handle] = [gate.rsv(shadow.last_handle)[0], 0]
        elif event < 0.85:
            open_handles = [h for h, (e, bad) in shadow.oot.items() if e[0] and not bad]
            pick = rng.random()
            if open_handles and pick < 0.75:
                handle = rng.choice(open_handles)
            elif pick < 0.95:
                handle = rng.randrange(shadow.handles)
            else:
                handle = rng.choice([shadow.handles, 0x3FFF, 0xC000 | rng.randrange(shadow.handles), 0xFFFF])
            remaining = shadow.oot.get(handle, ([0] * 8, False))[0][5]
            kind = rng.choice([0x11, 0x11, 0x12, 0x12, 0x12, 0x13, 0x14])
            qty = rng.choice([remaining, remaining, max(remaining - 1, 0), rng.randrange(remaining + 1),
                              remaining + 1, rng.getrandbits(40), 0])
            beats = report_bytes(kind, handle, rng.randrange(95_000_000, 105_000_000), qty,
                                 filler=rng.getrandbits(8))
            keeps, lasts = [0xFF] * 4, [0, 0, 0, 1]
            if not invariants_only and rng.random() < 0.08:
                shape = rng.randrange(5)
                if shape == 0:
                    beats = beats[:rng.randrange(1, 4)]
                    keeps, lasts = keeps[:len(beats)], [0] * (len(beats) - 1) + [1]
                elif shape == 1:
                    beats = beats + [rng.getrandbits(64)]
                    keeps, lasts = [0xFF] * 5, [0, 0, 0, 0, 1]
                elif shape == 2:
                    keeps[rng.randrange(4)] = 0xFE
                elif shape == 3:
                    beats[3] ^= 1 << 40
                else:
                    beats = report_bytes(rng.choice([0x10, 0x15, 0x91]), handle, PRICE, qty)
            before = lib.sptr_m_issuer_open(shadow.oot.get(handle, ([0] * 8, False))[0][4])
            got = gate.report(beats, keeps, lasts)
            want = shadow.classify(beats, keeps, lasts)
            chk.check(group, got == want, f"{where}: classification {got} != {want}")
            while lib.sptr_m_rpt_pending() > (0 if invariants_only else rng.randrange(3)):
                issuer = shadow.pending[0][6]
                owner = shadow.pending[0][0]
                closing = shadow.pending[0][2]
                before = lib.sptr_m_issuer_open(issuer)
                got = lib.sptr_m_rpt_apply()
                want, release = shadow.apply()
                chk.check(group, got == want, f"{where}: outcome {got} != {want}")
                if invariants_only:
                    chk.check(group, before - lib.sptr_m_issuer_open(issuer) == release,
                              f"{where}: release {before - lib.sptr_m_issuer_open(issuer)} != {release}")
                    life[owner][1] += release
                    if closing:
                        chk.check(group, life[owner][0] == life[owner][1],
                                  f"{where}: handle {owner} reserved {life[owner][0]}, released {life[owner][1]}")
        elif invariants_only:
            continue
        elif event < 0.89:
            index = rng.randrange(8)
            words = instrument_words(index, rng.randrange(12_000_000))
            if rng.random() < 0.2:
                words[2] = word(2100, 2, 29)
            commit(0, index, words, int(rng.random() < 0.15))
        elif event < 0.94:
            op, target = rng.choice([0, 1, 2]), rng.randrange(4)
            index = rng.randrange(shadow.handles + 1 if target == 2 else 9)
            a = rng.choice([0, rng.getrandbits(30), (-rng.getrandbits(30)) & TOP, TOP, 1 << 63])
            b = rng.getrandbits(30)
            bad = int(rng.random() < 0.2)
            gate.xacc(op, target, index, a, b, bad)
            shadow.xacc(op, target, index, a, b, bool(bad))
        elif event < 0.96:
            lib.sptr_m_inject_free()
            shadow.inject_free = True
        else:
            handle = rng.randrange(shadow.handles + 1)
            entry = shadow.oot.get(handle, ([0] * 8, False))[0] if handle < shadow.handles else [0] * 8
            words = oot_entry_words(*entry)
            if rng.random() < 0.5:
                words[2] = rng.getrandbits(20)
            commit(6, handle, words, int(rng.random() < 0.3))
        compare(where)
        if invariants_only:
            check_invariants(where)


def main():
    parser = argparse.ArgumentParser(
        description="Build the reference model and check it against zlib, datetime and "
        "independent Python implementations.")
    parser.add_argument("build", nargs="?", default=os.path.join("build", "model"),
                        help="folder for the shared library (default build/model)")
    parser.add_argument("--source", default=SOURCE, help="model source to build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=4000, help="random cases per group")
    parser.add_argument("--orders", type=int, default=10000, help="random messages")
    parser.add_argument("--reports", type=int, default=8000, help="random Gate-X events")
    args = parser.parse_args()

    started = time.time()
    lib = load(build(args.build, args.source))
    rng = random.Random(args.seed)
    chk = Checker()

    check_crc(lib, chk, rng)
    check_calendar(lib, chk)
    check_coupon_dates(lib, chk, rng, args.cases)
    check_day_counts(lib, chk, rng, args.cases * 2)
    check_amounts(lib, chk, rng, args.cases * 5)
    check_reasons(lib, chk)
    check_framing(lib, chk)
    check_state(lib, chk)
    check_random_orders(lib, chk, rng, args.orders)
    check_handle_patch(chk)
    check_gate_x_directed(lib, chk, rng)
    check_release_accounting(lib, chk)
    reached = [0] * 11
    for _ in range(4):
        check_gate_x_random(lib, chk, rng, args.reports // 8, True)
        check_gate_x_random(lib, chk, rng, args.reports // 8, False)
        reached = [total + lib.sptr_m_xcount(code) for code, total in enumerate(reached)]
    missing = [name for name, code in OUTCOMES.items() if not reached[code]]
    chk.check("random reports reach every outcome", not missing, f"never reached: {missing}")
    print("outcomes reached by random reports:", " ".join(f"{name}={reached[code]}" for name, code in OUTCOMES.items()))

    failures = chk.report()
    total = sum(chk.counts.values())
    print(f"total {total} checks, {failures} mismatches, "
          f"{time.time() - started:.1f} s, seed {args.seed}")
    print(f"model: {total - failures} passed, {failures} failed, 0 known failures")
    return 1 if failures or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
