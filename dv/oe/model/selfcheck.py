#!/usr/bin/env python3
import argparse
import ctypes
import os
import random
import struct
import subprocess
import sys
import time

import oe_engine

HERE = os.path.dirname(os.path.abspath(__file__))
SOURCES = ["sptr_oe_proto.c", "sptr_oe_venue.c", "sptr_oe_model.c"]

FIELDS = ["dst_mac", "src_mac", "ethertype", "tos", "ip_total", "ip_id", "ip_frag", "ttl",
          "protocol", "ip_checksum", "src_ip", "dst_ip", "src_port", "dst_port", "seq", "ack",
          "data_offset", "flags", "window", "tcp_checksum", "urgent", "mss", "payload_offset",
          "payload_length"]
INDEX = {name: i for i, name in enumerate(FIELDS)}

OK, ETHERTYPE, IP_HEADER, IP_CHECKSUM, PROTOCOL, TCP_HEADER, TCP_CHECKSUM = range(7)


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
            print(f"{group:40s} {self.counts[group]:9d} checks {fails:6d} mismatches")
            for example in self.examples.get(group, []):
                print(f"    {example}")
        return total_fail


def build(folder):
    os.makedirs(folder, exist_ok=True)
    library = os.path.join(folder, "libsptr_oe_model.so")
    command = ["gcc", "-O2", "-Wall", "-Wextra", "-Werror", "-shared", "-fPIC", "-I", HERE,
               "-o", library] + [os.path.join(HERE, name) for name in SOURCES]
    subprocess.run(command, check=True)
    return library


def load(library):
    lib = ctypes.CDLL(library)
    u8p, u64p = ctypes.c_char_p, ctypes.POINTER(ctypes.c_uint64)
    u16, u32, u64, i32 = ctypes.c_uint16, ctypes.c_uint32, ctypes.c_uint64, ctypes.c_int
    p_i32, p_u32 = ctypes.POINTER(i32), ctypes.POINTER(u32)
    signatures = {
        "sptr_oe_p_sum": (u32, [u8p, i32, u32]),
        "sptr_oe_p_fold": (u16, [u32]),
        "sptr_oe_p_ip_checksum": (u16, [u8p]),
        "sptr_oe_p_tcp_checksum": (u16, [u32, u32, u8p, i32]),
        "sptr_oe_p_encode_flat": (i32, [u64p, u8p, i32, ctypes.c_void_p]),
        "sptr_oe_p_decode_flat": (i32, [u8p, i32, u64p]),
        "sptr_oe_p_beat": (u64, [u8p, i32, i32, p_i32, p_i32]),
        "sptr_oe_reset": (None, [i32, i32, i32, i32]),
        "sptr_oe_reg_write": (None, [i32, u32, u64]),
        "sptr_oe_v_config": (None, [i32, u64, u32, i32, u32, i32, i32]),
        "sptr_oe_v_set_ack_delay": (None, [i32, i32]),
        "sptr_oe_v_set_rto": (None, [i32, i32, i32]),
        "sptr_oe_v_set_rcv_window": (None, [i32, i32, u64]),
        "sptr_oe_v_set_segment_max": (None, [i32, i32]),
        "sptr_oe_v_set_shrink": (None, [i32, i32]),
        "sptr_oe_v_set_segment_min": (None, [i32, i32]),
        "sptr_oe_v_rx_error_next": (None, [i32]),
        "sptr_oe_v_send": (None, [i32, i32, u64]),
        "sptr_oe_v_close": (None, [i32, u64]),
        "sptr_oe_v_count": (u32, [i32, i32]),
        "sptr_oe_v_state": (i32, [i32]),
        "sptr_oe_v_rx_length": (i32, [i32]),
        "sptr_oe_v_tx_acked": (i32, [i32]),
        "sptr_oe_vrd": (None, [u32, u64]),
        "sptr_oe_app_beat": (None, [u64, i32, i32, u32, u64]),
        "sptr_oe_mac_tx_beat": (i32, [u64, i32, i32, i32, u64, u64]),
        "sptr_oe_mac_rx_poll": (i32, [u64]),
        "sptr_oe_mac_rx_beat": (u64, [i32, u64, p_i32, p_i32, p_i32]),
        "sptr_oe_rx_beat": (None, [u64, i32, i32, i32, i32, u64]),
        "sptr_oe_sts": (i32, [u64, u64, u64p]),
        "sptr_oe_errors": (i32, []),
        "sptr_oe_error": (ctypes.c_char_p, [i32]),
        "sptr_oe_final": (i32, [u64]),
        "sptr_oe_m_count": (u32, [i32]),
        "sptr_oe_m_snd_nxt": (u32, [i32]),
        "sptr_oe_m_rcv_nxt": (u32, [i32]),
        "sptr_oe_m_state": (i32, [i32]),
        "sptr_oe_m_session_count": (u32, [i32, i32]),
        "sptr_oe_m_retransmits": (u32, [i32]),
        "sptr_oe_m_drops": (None, [i32, p_u32, p_u32]),
        "sptr_oe_set_net_hook": (None, [ctypes.c_void_p, ctypes.c_void_p]),
        "sptr_oe_set_rx_buffer": (None, [i32]),
        "sptr_oe_set_window": (None, [i32, i32]),
        "sptr_oe_set_host_fifo": (None, [i32]),
        "sptr_oe_v_set_impair": (None, [i32, i32, i32, i32]),
        "sptr_oe_v_drop_next": (None, [i32, i32, i32]),
        "sptr_oe_v_set_silent": (None, [i32, i32]),
        "sptr_oe_v_set_probe_answer": (None, [i32, i32]),
        "sptr_oe_v_send_rst": (None, [i32, i32, i32, u64]),
        "sptr_oe_v_send_syn": (None, [i32, u64]),
        "sptr_oe_v_send_answer": (None, [i32, i32, u32, u64]),
        "sptr_oe_v_send_stray": (None, [i32, i32, i32, u64]),
        "sptr_oe_v_set_refuse": (None, [i32, i32]),
        "sptr_oe_v_host_frame": (None, [i32, i32, u64]),
        "sptr_oe_v_abort": (None, [i32, u64]),
        "sptr_oe_host_tx_beat": (None, [u64, i32, i32, u64]),
        "sptr_oe_host_rx_beat": (None, [u64, i32, i32, i32, u64]),
        "sptr_oe_reg_read": (i32, [i32, u32, u64, p_u32]),
        "sptr_oe_event": (i32, [u32, u64, p_u32]),
        "sptr_oe_m_counter": (None, [i32, p_u32, p_u32]),
        "sptr_oe_m_events_left": (i32, []),
        "sptr_oe_m_rto": (None, [i32, p_i32, p_i32]),
    }
    for name, (restype, argtypes) in signatures.items():
        function = getattr(lib, name)
        function.restype = restype
        function.argtypes = argtypes
    return lib


# REFERENCE CODEC


def ones_sum(data, total=0):
    if len(data) % 2:
        data = data + b"\x00"
    for (word,) in struct.iter_unpack("!H", data):
        total += word
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def checksum(data, total=0):
    return ~ones_sum(data, total) & 0xFFFF


def pseudo(src_ip, dst_ip, length):
    return struct.pack("!IIBBH", src_ip, dst_ip, 0, 6, length)


def mac_bytes(value):
    return value.to_bytes(6, "big")


def ref_encode(h, payload):
    options = struct.pack("!BBH", 2, 4, h["mss"]) if h["mss"] >= 0 else b""
    offset = (20 + len(options)) // 4
    tcp = struct.pack("!HHIIBBHHH", h["src_port"], h["dst_port"], h["seq"], h["ack"],
                      offset << 4, h["flags"], h["window"], 0, h["urgent"]) + options + payload
    tcp_sum = checksum(pseudo(h["src_ip"], h["dst_ip"], len(tcp)) + tcp)
    tcp = tcp[:16] + struct.pack("!H", tcp_sum) + tcp[18:]
    total = 20 + len(tcp)
    ip = struct.pack("!BBHHHBBHII", 0x45, h["tos"], total, h["ip_id"], h["ip_frag"], h["ttl"],
                     h["protocol"], 0, h["src_ip"], h["dst_ip"])
    ip_sum = checksum(ip)
    ip = ip[:10] + struct.pack("!H", ip_sum) + ip[12:]
    eth = mac_bytes(h["dst_mac"]) + mac_bytes(h["src_mac"]) + struct.pack("!H", h["ethertype"])
    out = dict(h, ip_total=total, ip_checksum=ip_sum, data_offset=offset, tcp_checksum=tcp_sum,
               payload_offset=14 + 20 + 4 * offset, payload_length=len(payload))
    return eth + ip + tcp, out


def ref_options_mss(options):
    at = 0
    while at < len(options):
        kind = options[at]
        if kind == 0:
            return -1
        if kind == 1:
            at += 1
            continue
        if at + 1 >= len(options):
            return -1
        size = options[at + 1]
        if size < 2 or at + size > len(options):
            return -1
        if kind == 2 and size == 4:
            return struct.unpack_from("!H", options, at + 2)[0]
        at += size
    return -1


def ref_decode(frame):
    """Returns (result, fields) with the fields compared only for a frame that passes."""
    if len(frame) < 14 or struct.unpack_from("!H", frame, 12)[0] != 0x0800:
        return ETHERTYPE, None
    if len(frame) < 34:
        return IP_HEADER, None
    (vihl, tos, total, ident, frag, ttl, proto, ip_sum, src_ip,
     dst_ip) = struct.unpack_from("!BBHHHBBHII", frame, 14)
    if vihl != 0x45 or total < 20 or total > len(frame) - 14 or frag & 0x3FFF:
        return IP_HEADER, None
    if checksum(frame[14:34]) != 0:
        return IP_CHECKSUM, None
    if proto != 6:
        return PROTOCOL, None
    segment = frame[34:14 + total]
    if len(segment) < 20:
        return TCP_HEADER, None
    (sport, dport, seq, ack, offset_byte, flags, window, tcp_sum,
     urgent) = struct.unpack_from("!HHIIBBHHH", segment, 0)
    offset = offset_byte >> 4
    if offset < 5 or 4 * offset > len(segment):
        return TCP_HEADER, None
    if checksum(pseudo(src_ip, dst_ip, len(segment)) + segment) != 0:
        return TCP_CHECKSUM, None
    fields = dict(dst_mac=int.from_bytes(frame[0:6], "big"), src_mac=int.from_bytes(frame[6:12], "big"),
                  ethertype=0x0800, tos=tos, ip_total=total, ip_id=ident, ip_frag=frag, ttl=ttl,
                  protocol=proto, ip_checksum=ip_sum, src_ip=src_ip, dst_ip=dst_ip, src_port=sport,
                  dst_port=dport, seq=seq, ack=ack, data_offset=offset, flags=flags, window=window,
                  tcp_checksum=tcp_sum, urgent=urgent, mss=ref_options_mss(segment[20:4 * offset]),
                  payload_offset=34 + 4 * offset, payload_length=len(segment) - 4 * offset)
    return OK, fields


def ref_beats(data):
    beats = []
    for base in range(0, max(len(data), 1), 8):
        chunk = data[base:base + 8]
        beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1,
                      int(base + 8 >= len(data))))
    return beats


# C CALLS


def c_encode(lib, h, payload):
    fields = (ctypes.c_uint64 * len(FIELDS))()
    for name in FIELDS:
        value = h.get(name, 0)
        fields[INDEX[name]] = value & 0xFFFFFFFFFFFFFFFF
    frame = ctypes.create_string_buffer(len(payload) + 64)
    length = lib.sptr_oe_p_encode_flat(fields, payload, len(payload), frame)
    out = {name: fields[INDEX[name]] for name in FIELDS}
    out["mss"] = ctypes.c_int64(out["mss"]).value
    return frame.raw[:length], out


def c_decode(lib, frame):
    fields = (ctypes.c_uint64 * len(FIELDS))()
    result = lib.sptr_oe_p_decode_flat(frame, len(frame), fields)
    out = {name: fields[INDEX[name]] for name in FIELDS}
    out["mss"] = ctypes.c_int64(out["mss"]).value
    return result, out


# RANDOM HEADERS


def random_header(rng):
    pick = rng.random()
    return dict(
        dst_mac=rng.getrandbits(48), src_mac=rng.getrandbits(48), ethertype=0x0800,
        tos=rng.getrandbits(8), ip_id=rng.getrandbits(16),
        ip_frag=rng.choice([0x4000, 0x4000, 0x0000, 0x8000 & rng.getrandbits(16)]),
        ttl=rng.getrandbits(8), protocol=6, src_ip=rng.getrandbits(32), dst_ip=rng.getrandbits(32),
        src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16),
        seq=rng.choice([rng.getrandbits(32), 0xFFFFFFFF, 0, 0xFFFFFF00 | rng.getrandbits(8)]),
        ack=rng.getrandbits(32), flags=rng.getrandbits(8), window=rng.getrandbits(16),
        urgent=rng.choice([0, 0, rng.getrandbits(16)]),
        mss=rng.getrandbits(16) if pick < 0.3 else -1)


def random_payload(rng):
    size = rng.choice([0, 1, 2, 3, 7, 8, 9, 15, 16, 17, 511, 512, rng.randrange(1, 513),
                       rng.randrange(1, 1461), rng.randrange(1, 1461)])
    fill = rng.random()
    if fill < 0.1:
        return b"\xff" * size
    if fill < 0.2:
        return b"\x00" * size
    return rng.randbytes(size)


def random_options(rng, words):
    """Option bytes filling exactly `words` 32-bit words, with an MSS at a random place."""
    out = b""
    room = 4 * words
    while len(out) < room:
        left = room - len(out)
        kind = rng.random()
        if kind < 0.25 and left >= 4:
            out += struct.pack("!BBH", 2, 4, rng.getrandbits(16))
        elif kind < 0.45:
            out += b"\x01"
        elif kind < 0.55:
            # End of list: an MSS after it must not be read
            tail = rng.randbytes(left - 1)
            if left >= 6 and rng.random() < 0.5:
                tail = b"\x02\x02\x04" + tail[3:]
            out += b"\x00" + tail
        elif kind < 0.75 and left >= 10:
            out += struct.pack("!BBII", 8, 10, rng.getrandbits(32), rng.getrandbits(32))
        elif kind < 0.85 and left >= 3:
            out += struct.pack("!BBB", 3, 3, rng.randrange(15))
        elif kind < 0.88:
            out += bytes([rng.randrange(256)]) + rng.randbytes(left - 1)
        elif kind < 0.92 and left >= 3:
            if left == 3:
                out += b"\x02\x04" + rng.randbytes(1)
            else:
                size = min(rng.choice([2, 3, 5, 6, 8]), left)
                out += bytes([2, size]) + rng.randbytes(size - 2)
        elif left >= 2:
            size = rng.randrange(2, left + 1)
            out += bytes([rng.randrange(9, 255), size]) + rng.randbytes(size - 2)
        else:
            out += b"\x01"
    return out[:room]


def ref_frame_with_options(h, options, payload, pad):
    """A frame built by the reference alone, with any option bytes and trailing padding."""
    offset = 5 + len(options) // 4
    tcp = struct.pack("!HHIIBBHHH", h["src_port"], h["dst_port"], h["seq"], h["ack"],
                      offset << 4, h["flags"], h["window"], 0, h["urgent"]) + options + payload
    tcp_sum = checksum(pseudo(h["src_ip"], h["dst_ip"], len(tcp)) + tcp)
    tcp = tcp[:16] + struct.pack("!H", tcp_sum) + tcp[18:]
    ip = struct.pack("!BBHHHBBHII", 0x45, h["tos"], 20 + len(tcp), h["ip_id"], h["ip_frag"],
                     h["ttl"], 6, 0, h["src_ip"], h["dst_ip"])
    ip = ip[:10] + struct.pack("!H", checksum(ip)) + ip[12:]
    eth = mac_bytes(h["dst_mac"]) + mac_bytes(h["src_mac"]) + b"\x08\x00"
    return eth + ip + tcp + pad


# CHECKS


def check_known_vectors(lib, chk):
    group = "checksum known vectors"
    rfc = bytes([0x00, 0x01, 0xF2, 0x03, 0xF4, 0xF5, 0xF6, 0xF7])
    got = lib.sptr_oe_p_fold(lib.sptr_oe_p_sum(rfc, len(rfc), 0))
    chk.check(group, got == 0xDDF2, f"RFC 1071 example sum {got:04x} != ddf2")
    chk.check(group, (~got & 0xFFFF) == 0x220D, "RFC 1071 example checksum")
    chk.check(group, ones_sum(rfc) == 0xDDF2, "reference sum of the RFC 1071 example")
    swapped = bytes(b for pair in zip(rfc[1::2], rfc[0::2]) for b in pair)
    got_swapped = lib.sptr_oe_p_fold(lib.sptr_oe_p_sum(swapped, len(swapped), 0))
    chk.check(group, got_swapped == 0xF2DD, f"byte-swapped sum {got_swapped:04x} != f2dd")
    partial = lib.sptr_oe_p_sum(rfc[4:], 4, lib.sptr_oe_p_sum(rfc[:4], 4, 0))
    chk.check(group, lib.sptr_oe_p_fold(partial) == 0xDDF2, "sum carried over two calls")
    # IPv4 header with its checksum field zeroed, whose checksum is 0xB861
    header = bytes.fromhex("450000730000400040110000c0a80001c0a800c7")
    got = lib.sptr_oe_p_ip_checksum(header)
    chk.check(group, got == 0xB861, f"IPv4 header example {got:04x} != b861")
    chk.check(group, checksum(header) == 0xB861, "reference IPv4 header example")
    for data, want in ((b"", 0), (b"\x01", 0x0100), (b"\xff\xff", 0xFFFF), (b"\xff\xff\x00\x01", 0x0001),
                       (b"\x80\x00" * 2, 0x0001)):
        got = lib.sptr_oe_p_fold(lib.sptr_oe_p_sum(data, len(data), 0))
        chk.check(group, got == want, f"{data.hex()}: {got:04x} != {want:04x}")


def check_sums(lib, chk, rng, cases):
    for _ in range(cases):
        data = random_payload(rng)
        start = rng.choice([0, rng.getrandbits(16), rng.getrandbits(32)])
        got = lib.sptr_oe_p_fold(lib.sptr_oe_p_sum(data, len(data), start))
        want = ones_sum(data, start)
        chk.check("payload sum random", got == want, f"{len(data)} bytes from {start:x}: {got:04x} != {want:04x}")
        if len(data) >= 2 and len(data) % 2 == 0:
            cut = 2 * rng.randrange(len(data) // 2 + 1)
            split = lib.sptr_oe_p_sum(data[cut:], len(data) - cut, lib.sptr_oe_p_sum(data[:cut], cut, 0))
            chk.check("payload sum in pieces", lib.sptr_oe_p_fold(split) == ones_sum(data),
                      f"{len(data)} bytes cut at {cut}")
    for _ in range(cases // 4):
        src, dst = rng.getrandbits(32), rng.getrandbits(32)
        segment = bytearray(rng.randbytes(rng.randrange(20, 600)))
        segment[16:18] = b"\x00\x00"
        got = lib.sptr_oe_p_tcp_checksum(src, dst, bytes(segment), len(segment))
        want = checksum(pseudo(src, dst, len(segment)) + bytes(segment))
        chk.check("tcp checksum random", got == want, f"{len(segment)} bytes: {got:04x} != {want:04x}")
        segment[16:18] = rng.randbytes(2)
        got_again = lib.sptr_oe_p_tcp_checksum(src, dst, bytes(segment), len(segment))
        chk.check("tcp checksum ignores its field", got_again == want, "field not ignored")
        header = rng.randbytes(20)
        want_ip = checksum(header[:10] + b"\x00\x00" + header[12:])
        chk.check("ip checksum random", lib.sptr_oe_p_ip_checksum(header) == want_ip, header.hex())


def check_encode(lib, chk, rng, cases):
    for _ in range(cases):
        h = random_header(rng)
        payload = random_payload(rng)
        got, got_fields = c_encode(lib, h, payload)
        want, want_fields = ref_encode(h, payload)
        chk.check("encode bytes", got == want, f"{h} {len(payload)}: first difference at "
                  f"{next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))}")
        chk.check("encode fields", got_fields == want_fields,
                  f"{[k for k in FIELDS if got_fields[k] != want_fields[k]]}")
        result, fields = c_decode(lib, got)
        ok = result == (OK if not h["ip_frag"] & 0x3FFF else IP_HEADER)
        if result == OK:
            ok = ok and fields == want_fields
        chk.check("encode then decode", ok, f"result {result}, {h}")


def check_decode(lib, chk, rng, cases):
    reached = set()
    for case in range(cases):
        h = random_header(rng)
        h["ip_frag"] = rng.choice([0x4000, 0])
        words = rng.choice([0, 0, 1, rng.randrange(11)])
        options = random_options(rng, words)
        payload = random_payload(rng)
        pad = rng.randbytes(rng.choice([0, 0, rng.randrange(1, 46)]))
        frame = ref_frame_with_options(h, options, payload, pad)
        want_result, want_fields = ref_decode(frame)
        result, fields = c_decode(lib, frame)
        ok = result == want_result == OK and fields == want_fields
        chk.check("decode with options and padding", ok,
                  f"result {result}/{want_result} options {options.hex()} "
                  f"{[k for k in FIELDS if want_fields and fields[k] != want_fields[k]]}")

        # One fault per frame, each decided by both implementations
        bad = bytearray(frame)
        fault = case % 9
        if fault == 0:
            at = rng.randrange(len(bad))
            bad[at] ^= 1 << rng.randrange(8)
        elif fault == 1:
            bad[12:14] = rng.choice([b"\x86\xdd", b"\x08\x06", rng.randbytes(2)])
        elif fault == 2:
            bad[14] = rng.choice([0x46, 0x44, 0x55, rng.randrange(256)])
        elif fault == 3:
            total = struct.unpack_from("!H", bad, 16)[0]
            struct.pack_into("!H", bad, 16, rng.choice([total + 1, total + rng.randrange(1, 100), 19, 0,
                                                         len(bad) - 14 + 1]))
        elif fault == 4:
            struct.pack_into("!H", bad, 20, rng.choice([0x2000, 0x0001, 0x6000, 0x4001, rng.getrandbits(16)]))
        elif fault == 5:
            bad[23] = rng.choice([17, 1, rng.randrange(256)])
            bad[24:26] = b"\x00\x00"
            bad[24:26] = struct.pack("!H", checksum(bytes(bad[14:34])))
        elif fault == 6:
            bad[46] = (rng.choice([0, 1, 4, 15, rng.randrange(16)]) << 4) | (bad[46] & 0x0F)
        elif fault == 7:
            bad = bad[:rng.randrange(len(bad))]
        else:
            at = 34 + rng.randrange(len(bad) - 34 - len(pad)) if len(bad) - len(pad) > 34 else 0
            bad[at] ^= 1 << rng.randrange(8)
        bad = bytes(bad)
        want_result, want_fields = ref_decode(bad)
        result, fields = c_decode(lib, bad)
        ok = result == want_result and (result != OK or fields == want_fields)
        chk.check(f"decode fault {fault}", ok, f"result {result} != {want_result}: {bad.hex()}")
        reached.add(want_result)
    missing = set(range(7)) - reached
    chk.check("decode faults reach every result", not missing, f"never reached: {sorted(missing)}")


def check_control_frames(lib, chk, rng, cases):
    """FIN, RST, probe and SYN frames as the engine and the venue build them, and frames for the
    host, each by both codecs."""
    kinds = {"FIN ACK": (0x11, -1, 0), "RST ACK": (0x14, -1, 0), "RST": (0x04, -1, 0),
             "probe": (0x10, -1, 0), "SYN with MSS": (0x02, None, 0), "SYN ACK with MSS": (0x12, None, 0)}
    for name, (flags, mss, size) in kinds.items():
        for _ in range(cases):
            h = random_header(rng)
            h.update(flags=flags, ip_frag=0x4000, mss=rng.getrandbits(16) if mss is None else mss)
            if name == "probe":
                h["seq"] = (rng.getrandbits(32) - 1) & 0xFFFFFFFF
            if flags & 0x10 == 0:
                h["ack"] = 0 if flags == 0x02 else h["ack"]
            got, got_fields = c_encode(lib, h, b"")
            want, want_fields = ref_encode(h, b"")
            chk.check(f"codec {name} frames", got == want and got_fields == want_fields,
                      f"{h}: {got.hex()} != {want.hex()}")
            result, fields = c_decode(lib, got)
            chk.check(f"codec {name} frames", result == OK and fields == want_fields
                      and fields["data_offset"] == (6 if mss is None else 5)
                      and fields["payload_length"] == 0,
                      f"decode {result}: {fields}")
    for _ in range(cases):
        # A frame for the host: not IPv4, or IPv4 that is not TCP, with padding
        size = rng.randrange(14, 1515)
        frame = bytearray(rng.randbytes(size))
        frame[12:14] = rng.choice([b"\x08\x06", b"\x86\xdd", b"\x88\xcc"])
        result, _ = c_decode(lib, bytes(frame))
        chk.check("codec host frames", result == ETHERTYPE == ref_decode(bytes(frame))[0],
                  f"{bytes(frame[:16]).hex()}: {result}")
        h = random_header(rng)
        h["ip_frag"] = 0x4000
        udp, _ = ref_encode(h, rng.randbytes(rng.randrange(0, 200)))
        udp = bytearray(udp)
        udp[23] = rng.choice([1, 17, 47])
        udp[24:26] = b"\x00\x00"
        udp[24:26] = struct.pack("!H", checksum(bytes(udp[14:34])))
        udp = bytes(udp) + rng.randbytes(rng.choice([0, 0, 20]))
        result, _ = c_decode(lib, udp)
        chk.check("codec host frames", result == PROTOCOL == ref_decode(udp)[0], f"{udp[:40].hex()}: {result}")


def check_beats(lib, chk, rng, cases):
    keep, last = ctypes.c_int(), ctypes.c_int()
    for _ in range(cases):
        data = rng.randbytes(rng.randrange(1, 600))
        for index, want in enumerate(ref_beats(data)):
            got = (lib.sptr_oe_p_beat(data, len(data), index, ctypes.byref(keep), ctypes.byref(last)),
                   keep.value, last.value)
            chk.check("beats", got == want, f"{len(data)} bytes beat {index}: {got} != {want}")


# SCENARIOS

HOOK = ctypes.CFUNCTYPE(ctypes.c_int, ctypes.c_int, ctypes.POINTER(ctypes.c_uint8),
                        ctypes.POINTER(ctypes.c_int), ctypes.c_uint64, ctypes.c_void_p)

FAULTS = ["late_commit", "seq_gap", "ack_minus_one", "rx_flip", "status_seq", "pairing_shift",
          "bad_checksum", "ignore_window", "false_room_drop", "padding", "id_skip",
          "id_aborted_not_counted", "early_same_session", "tx_disable_ignored",
          "launch_despite_drop", "fin_before_queued", "launch_after_abort", "room_payload_only"]

CONFIGS = [
    ("default sizes", {}),
    ("small buffer", dict(venue_window=1500, words=16, descriptors=4)),
    ("tight window", dict(venue_window=700, words=64, descriptors=8, inflight=900, spec_delay=5,
                          ack_delay=0)),
    ("one session", dict(sessions=1, venue_window=3000, spec_delay=60)),
    ("transmit paused", dict(tx_pause=True)),
]


def errors_of(lib):
    count = lib.sptr_oe_errors()
    return count, [lib.sptr_oe_error(i).decode() for i in range(min(count, 3))]


def run_scenario(lib, seed, fault=None, messages=250, report_bytes=2500, shrink=False, loss=0.0,
                 mac_errors=False, segment=None, tx_pause=False, close=False, impair=0, **config):
    rng = random.Random(seed)
    engine = oe_engine.Engine(lib, rng, seed=seed, fault=fault, **config)
    hook = None
    if loss:
        drop_rng = random.Random(seed + 7)

        def drop(to_engine, frame, length, cycle, context):
            # Only the venue's data segments are lost, so the open and the engine's side stand
            return 0 if to_engine and length[0] > 54 and drop_rng.random() < loss else 1

        hook = HOOK(drop)
        lib.sptr_oe_set_net_hook(ctypes.cast(hook, ctypes.c_void_p), None)
    if loss or mac_errors or impair or config.get("rx_busy"):
        for session in range(len(engine.sessions)):
            lib.sptr_oe_v_set_rto(session, 3000, 12000)
    for session in range(len(engine.sessions) if impair else 0):
        for to_engine in (0, 1):
            for kind in range(5 if to_engine else 4):
                lib.sptr_oe_v_set_impair(session, to_engine, kind, 1 + rng.randrange(impair))
    engine.add_messages(8, 1, gap=(0, 3))
    end = engine.add_messages(messages, 300)
    for session in range(len(engine.sessions)):
        lib.sptr_oe_v_send(session, report_bytes, 0)
        if close:
            lib.sptr_oe_v_set_close_on_fin(session, 1)
        if rng.random() < 0.5:
            lib.sptr_oe_v_set_segment_max(session, rng.choice([64, 300] if loss else [1, 64, 300]))
        if shrink == "allowed":
            lib.sptr_oe_v_set_shrink(session, 1)
        if segment:
            lib.sptr_oe_v_set_segment_min(session, segment[0])
            lib.sptr_oe_v_set_segment_max(session, segment[1])
    engine.open_all()
    if shrink:
        middle = (300 + end) // 2
        engine.run(middle)
        for session in range(len(engine.sessions)):
            lib.sptr_oe_v_set_rcv_window(session, 0, engine.cycle)
        engine.run(middle + 12000)
        for session in range(len(engine.sessions)):
            lib.sptr_oe_v_set_rcv_window(session, 4000, engine.cycle)
    if close:
        engine.run((300 + end) // 2)
        engine.close(0)
        engine.close(1)
        while engine.cycle < end and not any(q["session"] == 2 and q["outcome"] is None and "last" in q
                                             for q in engine.queue):
            engine.run(engine.cycle + 1)
        engine.abort(2)
        lib.sptr_oe_v_close(3, engine.cycle)
        engine.run(engine.cycle + (end - engine.cycle) // 2)
        engine.close(3)
    if tx_pause:
        for step in range(1, 4):
            engine.run(300 + (end - 300) * step // 4)
            engine.write(0x004, 2)
            engine.run(engine.cycle + 1500)
            engine.write(0x004, 3)
    if mac_errors:
        for step in range(1, 9):
            engine.run(300 + (end - 300) * step // 10)
            for session in range(len(engine.sessions)):
                lib.sptr_oe_v_rx_error_next(session)
    engine.run(end + 2000)
    limit = engine.cycle + (800000 if loss or mac_errors or impair or config.get("rx_busy") else 100000)
    while engine.cycle < limit and not (engine.idle() and all(
            lib.sptr_oe_v_tx_acked(s) == report_bytes or engine.sessions[s].state == oe_engine.S_CLOSED
            for s in range(len(engine.sessions)))):
        engine.run(engine.cycle + 1000)
    engine.run(engine.cycle + 1000)
    lib.sptr_oe_final(engine.cycle)
    if hook:
        lib.sptr_oe_set_net_hook(None, None)
    return engine


# SESSION CONTROL SCENARIOS

SESSION_KINDS = ["retry_reset", "open_failed", "probes", "rfc5961", "close_paths", "host", "fast",
                 "impairments", "refused", "early", "fast_walk"]


def run_session(lib, seed, kind, fault=None, hook=None):
    """Four sessions opened with timers of a few hundred cycles, messages and reports, the
    venue acting as the kind asks, and EVENT read every 50 cycles. Returns the engine."""
    rng = random.Random(seed)
    engine = oe_engine.Engine(lib, rng, seed=seed, fault=fault, ack_delay=40, venue_window=8000,
                              host_busy=0.5 if kind == "host" else 0.0, host_aw=7,
                              rto_min=60 if kind == "fast_walk" else 20)
    engine.event_period = 50
    if hook:
        lib.sptr_oe_set_net_hook(ctypes.cast(hook, ctypes.c_void_p), None)
    sessions = len(engine.sessions)
    for session in range(sessions):
        lib.sptr_oe_v_set_ack_delay(session, 30)
        lib.sptr_oe_v_set_rto(session, 3000, 12000)
        lib.sptr_oe_v_send(session, 600, 0)
        if kind == "impairments":
            for to_engine in (0, 1):
                for what in range(5 if to_engine else 4):
                    lib.sptr_oe_v_set_impair(session, to_engine, what, 1 + rng.randrange(3))
    end = engine.add_messages(60, 400, gap=(20, 60), size=(1, 200), bad_rate=0.0)
    if kind == "open_failed":
        for session in (1, 2, 3):
            lib.sptr_oe_v_set_silent(session, 1)
        # Session 2 is closed and session 3 aborted while their SYNs wait: CLOSED and no RST
        engine.later.append((900, lambda: engine.close(2)))
        engine.later.append((900, lambda: engine.abort(3)))
    if kind == "refused":
        # The SYN refused: RST ACK (OPEN_FAILED), a wrong ACK number and no ACK flag (both
        # dropped, the SYN sent again and answered)
        for session in (1, 2, 3):
            lib.sptr_oe_v_set_refuse(session, session)
    if kind == "early":
        # Transmit holds every SYN while answers for ISS + 1 arrive: SYN-ACKs on sessions 1
        # and 3, an RST ACK on session 2. All three are dropped, and the SYNs then open.
        engine.write(0x004, 2)
        for session, rst in ((1, 0), (2, 1), (3, 0)):
            ack = (engine.sessions[session].iss + 1) & 0xFFFFFFFF
            engine.later.append((300 + 200 * session, lambda s=session, r=rst, a=ack:
                                 lib.sptr_oe_v_send_answer(s, r, a, engine.cycle)))
        engine.later.append((1500, lambda: engine.write(0x004, 3)))
    engine.open_all()
    if kind == "retry_reset":
        # Sessions 1 and 2 fall silent in traffic: their data and FIN go unanswered
        engine.run(end // 2)
        lib.sptr_oe_v_set_silent(1, 1)
        lib.sptr_oe_v_set_silent(2, 1)
    elif kind == "probes":
        # E5: a zero window held for many RTO_MAX periods with the probes answered, then a
        # venue that stops answering them
        engine.run(end + 2000)
        lib.sptr_oe_v_set_shrink(1, 1)
        lib.sptr_oe_v_set_shrink(2, 1)
        lib.sptr_oe_v_set_rcv_window(1, 0, engine.cycle)
        engine.run(engine.cycle + 40000)
        lib.sptr_oe_v_set_rcv_window(1, 8000, engine.cycle)
        engine.run(engine.cycle + 3000)
        lib.sptr_oe_v_set_rcv_window(2, 0, engine.cycle)
        engine.run(engine.cycle + 6000)
        lib.sptr_oe_v_set_probe_answer(2, 0)
        engine.run(engine.cycle + 40000)
    elif kind == "rfc5961":
        engine.run(end // 2)
        engine.run(engine.cycle + 3000)
        lib.sptr_oe_v_send_rst(1, 100, 1, engine.cycle)      # in the window: challenge ACK
        engine.run(engine.cycle + 500)
        lib.sptr_oe_v_send_rst(1, 100000, 1, engine.cycle)   # beyond it: dropped
        engine.run(engine.cycle + 500)
        lib.sptr_oe_v_send_syn(1, engine.cycle)              # challenge ACK
        engine.run(engine.cycle + 500)
        for stray, offset in ((0, 70000), (1, 200), (4, 0)):  # ACK beyond, data beyond, old data
            lib.sptr_oe_v_send_stray(1, stray, offset, engine.cycle)
            engine.run(engine.cycle + 500)
        lib.sptr_oe_v_send_rst(2, 0, 1, engine.cycle)        # at rcv_nxt: PEER_RST
    elif kind == "close_paths":
        engine.run(end // 2)
        engine.close(0)                                      # ours first: FIN_WAIT to TIME_WAIT
        lib.sptr_oe_v_set_close_on_fin(0, 1)
        lib.sptr_oe_v_close(1, engine.cycle)                 # the venue's first: CLOSE_WAIT
        engine.later.append((engine.cycle + 3000, lambda: engine.close(1)))
        engine.abort(2)
        lib.sptr_oe_v_close(3, engine.cycle)                 # both at once: CLOSING
        engine.close(3)
    elif kind == "host":
        for number in range(40):
            at = 500 + 400 * number
            host_kind = (0, 1, 2)[number % 3]
            engine.later.append((at, lambda k=host_kind: lib.sptr_oe_v_host_frame(
                k, rng.randrange(14, 1515), engine.cycle)))
            size = 1515 + number if number % 5 == 4 else rng.choice([14, 60, 61, 200, 1514])
            engine.later.append((at + 200, lambda size=size: engine.send_host(rng.randbytes(size))))
    elif kind == "fast":
        # One lost data segment while later ones arrive: three duplicate ACKs, and the fast
        # retransmission demanded within 100 cycles of a quiet wire
        lib.sptr_oe_set_window(4, 100)
        for number in range(4):
            at = end + 1000 + 1500 * number
            engine.later.append((at, lambda n=number: lib.sptr_oe_v_drop_next(n, 0, 1)))
            engine.add_messages(6, at + 10, spec_rate=0.0, bad_rate=0.0, gap=(2, 4), size=(40, 60),
                                session=number)
        end += 7000
    elif kind == "fast_walk":
        # Six segments lost and then the walk's first resend: the walk's later resends arrive
        # out of order, and their duplicate ACKs owe a fast retransmission while the walk is
        # under way
        lib.sptr_oe_set_window(4, 100)
        for number in range(4):
            at = end + 1000 + 3000 * number
            engine.later.append((at, lambda n=number: lib.sptr_oe_v_drop_next(n, 0, 7)))
            engine.add_messages(6, at + 10, spec_rate=0.0, bad_rate=0.0, gap=(2, 4), size=(250, 300),
                                session=number)
        end += 13000
    engine.run(end + (20000 if kind == "open_failed" else 2000))
    limit = engine.cycle + 400000
    while engine.cycle < limit and not (engine.idle() and not engine.later and all(
            lib.sptr_oe_v_tx_acked(s) == 600 or engine.sessions[s].state == oe_engine.S_CLOSED
            for s in range(sessions))):
        engine.run(engine.cycle + 1000)
    engine.host_busy = engine.host_hold = 0
    engine.run(engine.cycle + 3000)
    engine.event_period = 0
    while engine.events:
        engine.read_event()
    lib.sptr_oe_final(engine.cycle)
    return engine


def check_session_scenarios(lib, chk, seeds):
    least, most = ctypes.c_uint32(), ctypes.c_uint32()
    for kind in SESSION_KINDS:
        group = f"session control {kind}"
        for seed in range(seeds):
            engine = run_session(lib, 700 + 10 * seed + SESSION_KINDS.index(kind), kind)
            count, shown = errors_of(lib)
            chk.check(group, count == 0 and engine.mismatch == 0,
                      f"seed {seed}: {count} errors {shown}, {engine.mismatch} mismatches")
            chk.check(group, lib.sptr_oe_m_events_left() == 0 or engine.events_lost,
                      f"seed {seed}: {lib.sptr_oe_m_events_left()} events never read")
            states = [lib.sptr_oe_m_state(s) for s in range(4)]
            chk.check(group, states == [e.state for e in engine.sessions],
                      f"seed {seed}: model states {states}, engine {[e.state for e in engine.sessions]}")
            for session in range(4):
                lib.sptr_oe_m_counter(0x204 + 16 * session, ctypes.byref(least), ctypes.byref(most))
                chk.check(group, least.value == most.value == engine.retransmits[session],
                          f"seed {seed}: session {session} retransmissions {least.value} to {most.value}, "
                          f"engine {engine.retransmits[session]}")
            closed = [s for s in range(4) if states[s] == oe_engine.S_CLOSED]
            venue = [lib.sptr_oe_v_count(s, k) for s in range(4) for k in (7, 9, 10, 11, 12)]
            if kind == "retry_reset":
                ok = closed == [1, 2] and engine.events_read > 0
            elif kind == "open_failed":
                ok = closed == [1, 2, 3] and lib.sptr_oe_v_count(1, 12) == 0
            elif kind == "probes":
                ok = closed == [2] and lib.sptr_oe_v_count(1, 6) > 8
            elif kind == "rfc5961":
                ok = closed == [2] and lib.sptr_oe_v_count(1, 11) >= 2
            elif kind == "close_paths":
                ok = closed == [0, 1, 2, 3]
            elif kind == "host":
                lib.sptr_oe_m_counter(0x180, ctypes.byref(least), ctypes.byref(most))
                rx = least.value
                lib.sptr_oe_m_counter(0x184, ctypes.byref(least), ctypes.byref(most))
                tx = least.value
                lib.sptr_oe_m_counter(0x18C, ctypes.byref(least), ctypes.byref(most))
                ok = rx > 10 and tx > 10 and least.value > 0
            elif kind == "fast":
                ok = engine.fast_sent > 0
            elif kind == "fast_walk":
                ok = engine.fast_joins > 0
            elif kind == "refused":
                ok = closed == [1] and states[2:] == [oe_engine.S_ESTABLISHED] * 2
            elif kind == "early":
                ok = states == [oe_engine.S_ESTABLISHED] * 4 and engine.drops["segment"] >= 3
            else:
                ok = sum(lib.sptr_oe_v_count(s, 13) for s in range(4)) > 0 and sum(engine.retransmits) > 0
            chk.check(group, ok, f"seed {seed}: scenario did not act: closed {closed}, venue counts "
                      f"{venue}, retransmissions {engine.retransmits}")


# Deliberate engine bugs in session control, each with the scenario that makes it act
SESSION_FAULTS = [("no_backoff", "retry_reset"), ("retry_reset_early", "retry_reset"),
                  ("syn_extra", "open_failed"), ("probe_counts_answered", "probes"),
                  ("fast_never", "fast"), ("rst_after_syn_abort", "open_failed"),
                  ("time_wait_short", "close_paths"), ("peer_rst_ignored", "rfc5961"),
                  ("early_answer_taken", "early"), ("fast_apart", "fast_walk")]


def check_session_faults(lib, chk, seeds):
    for fault, kind in SESSION_FAULTS:
        for seed in range(seeds):
            engine = run_session(lib, 900 + 10 * seed + SESSION_KINDS.index(kind), kind, fault=fault)
            count, _ = errors_of(lib)
            found = count > 0 or engine.mismatch > 0 or lib.sptr_oe_m_events_left() > 0
            chk.check(f"planted engine fault {fault} found", found, f"seed {seed}: no error reported")


def check_venue_twice(lib, chk, seeds):
    """Under every impairment, a byte sent again with other contents (checksum made good) is
    still reported: by the venue when it holds the first copy, at the end when the first copy
    was lost."""
    for seed in range(seeds):
        seen = set()
        done = []

        def alter(to_engine, frame, length, cycle, context):
            data = bytes(frame[:length[0]])
            if to_engine or done or length[0] <= 54 or data[47] & 0x02:
                return 1
            seq = struct.unpack_from("!I", data, 38)[0]
            key = (data[36:38], seq)
            if key not in seen:
                seen.add(key)
                return 1
            # A retransmission: its first byte changed, its TCP checksum made good
            total = struct.unpack_from("!H", data, 16)[0]
            frame[54] ^= 0x5A
            frame[50] = frame[51] = 0
            segment = bytes(frame[34:14 + total])
            value = checksum(bytes(frame[26:34]) + struct.pack("!BBH", 0, 6, len(segment)) + segment)
            frame[50], frame[51] = value >> 8, value & 0xFF
            done.append(seq)
            return 1

        hook = HOOK(alter)
        run_session(lib, 950 + seed, "impairments", hook=hook)
        lib.sptr_oe_set_net_hook(None, None)
        count, shown = errors_of(lib)
        chk.check("venue finds a byte sent twice with other contents under impairments",
                  done and any(("venue" in text and "earlier copy" in text) or "other contents" in text
                               for text in shown),
                  f"seed {seed}: altered {done}, errors {shown}")


def check_counters(lib, chk, engine, group):
    """The model's counter predictions against the Python engine's own counts."""
    least, most = ctypes.c_uint32(), ctypes.c_uint32()
    for cause, key in ((0, "mac"), (6, "room"), (8, "segment")):
        lib.sptr_oe_m_drops(cause, ctypes.byref(least), ctypes.byref(most))
        chk.check(group, least.value <= engine.drops[key] <= most.value,
                  f"drops {key}: engine {engine.drops[key]}, model {least.value} to {most.value}")
    for session in range(len(engine.sessions)):
        for outcome in range(10):
            got = lib.sptr_oe_m_session_count(session, outcome)
            chk.check(group, got == engine.session_outcomes.get((session, outcome), 0),
                      f"session {session} outcome {outcome}: model {got}")
        got = lib.sptr_oe_m_retransmits(session)
        chk.check(group, got == engine.retransmits[session],
                  f"session {session} retransmissions: model {got}, engine {engine.retransmits[session]}")


def check_scenarios(lib, chk, seeds):
    reached = {}
    for name, config in CONFIGS:
        for seed in range(seeds):
            engine = run_scenario(lib, 100 + seed, **config)
            count, shown = errors_of(lib)
            chk.check(f"scenario {name}", count == 0 and engine.mismatch == 0,
                      f"seed {seed}: {count} errors {shown}")
            chk.check(f"scenario {name}", engine.records == len(engine.plan),
                      f"seed {seed}: {engine.records} records for {len(engine.plan)} messages")
            for outcome, number in engine.outcomes.items():
                reached[outcome] = reached.get(outcome, 0) + number
            model_counts = sum(lib.sptr_oe_m_count(code) for code in range(10))
            chk.check(f"scenario {name}", model_counts == engine.records, "outcome counters")
            sessions = len(engine.sessions)
            received = sum(lib.sptr_oe_v_rx_length(s) for s in range(sessions))
            chk.check(f"scenario {name}", received > 0, f"seed {seed}: venue received nothing")
            check_counters(lib, chk, engine, f"counters {name}")

    for seed in range(seeds):
        engine = run_scenario(lib, 200 + seed, shrink=True, venue_window=2000)
        count, shown = errors_of(lib)
        chk.check("scenario window closed to zero and reopened", count == 0, f"seed {seed}: {shown}")
        chk.check("scenario window closed to zero and reopened", engine.outcomes.get(oe_engine.WINDOW, 0) > 0,
                  f"seed {seed}: no WINDOW outcome while the window was zero")

        # Bytes beyond a shrunk window are refused by the venue and sent again on expiry
        engine = run_scenario(lib, 250 + seed, shrink="allowed", venue_window=4000)
        count, shown = errors_of(lib)
        dropped = sum(lib.sptr_oe_v_count(s, 4) for s in range(len(engine.sessions)))
        chk.check("scenario window shrunk, in-flight bytes refused and sent again", dropped > 0,
                  f"seed {seed}: no segment refused outside the window")
        chk.check("scenario window shrunk, in-flight bytes refused and sent again",
                  count == 0 and sum(engine.retransmits) > 0,
                  f"seed {seed}: {sum(engine.retransmits)} retransmissions, errors {shown}")

        engine = run_scenario(lib, 300 + seed, loss=0.1, messages=120)
        count, shown = errors_of(lib)
        retransmits = sum(lib.sptr_oe_v_count(s, 5) for s in range(len(engine.sessions)))
        chk.check("scenario venue data lost, retransmitted", count == 0, f"seed {seed}: {shown}")
        chk.check("scenario venue data lost, retransmitted", retransmits > 0, "no retransmission")
        acked = sum(lib.sptr_oe_v_tx_acked(s) for s in range(len(engine.sessions)))
        chk.check("scenario venue data lost, retransmitted", acked == 2500 * len(engine.sessions),
                  f"seed {seed}: {acked} report bytes acknowledged")

        engine = run_scenario(lib, 350 + seed, mac_errors=True, segment=(6, 6), messages=120)
        count, shown = errors_of(lib)
        retransmits = sum(lib.sptr_oe_v_count(s, 5) for s in range(len(engine.sessions)))
        acked = sum(lib.sptr_oe_v_tx_acked(s) for s in range(len(engine.sessions)))
        chk.check("scenario MAC errors, minimum venue frames", count == 0, f"seed {seed}: {shown}")
        check_counters(lib, chk, engine, "counters with MAC errors")
        chk.check("counters with MAC errors", engine.drops["mac"] > 0 and engine.drops["segment"] > 0,
                  f"seed {seed}: drops {engine.drops}")
        chk.check("scenario MAC errors, minimum venue frames", retransmits > 0, "no retransmission")
        chk.check("scenario MAC errors, minimum venue frames", acked == 2500 * len(engine.sessions),
                  f"seed {seed}: {acked} report bytes acknowledged")

        engine = run_scenario(lib, 370 + seed, messages=150, report_bytes=6000, rbuf_aw=7, rx_busy=0.5)
        count, shown = errors_of(lib)
        acked = sum(lib.sptr_oe_v_tx_acked(s) for s in range(len(engine.sessions)))
        chk.check("scenario m_rx held, segments dropped for room", count == 0, f"seed {seed}: {shown}")
        check_counters(lib, chk, engine, "counters with room drops")
        chk.check("scenario m_rx held, segments dropped for room", engine.room_drops > 0, "no drop for room")
        chk.check("scenario m_rx held, segments dropped for room", acked == 6000 * len(engine.sessions),
                  f"seed {seed}: {acked} report bytes acknowledged")

        engine = run_scenario(lib, 390 + seed, messages=200, close=True)
        count, shown = errors_of(lib)
        states = [lib.sptr_oe_m_state(s) for s in range(4)]
        chk.check("scenario close and abort", count == 0, f"seed {seed}: {shown}")
        # TIME_WAIT has ended on every session by the end of the run
        chk.check("scenario close and abort", states == [oe_engine.S_CLOSED] * 4,
                  f"seed {seed}: model states {states}")
        chk.check("scenario close and abort", engine.session_outcomes.get((3, oe_engine.SENT), 0) > 0,
                  f"seed {seed}: session 3 sent nothing")
        chk.check("scenario close and abort", [e.state for e in engine.sessions] == states,
                  f"seed {seed}: engine states {[e.state for e in engine.sessions]}")
        chk.check("scenario close and abort", engine.outcomes.get(oe_engine.STATE, 0) > 20,
                  f"seed {seed}: {engine.outcomes.get(oe_engine.STATE, 0)} STATE outcomes")
        chk.check("scenario close and abort", engine.outcomes.get(oe_engine.CLOSED_OUT, 0) > 0,
                  f"seed {seed}: no CLOSED outcome")

    missing = [code for code in (oe_engine.SENT, oe_engine.DROPPED, oe_engine.LATE, oe_engine.PAIRING,
                                 oe_engine.STATE, oe_engine.LENGTH, oe_engine.SPACE, oe_engine.WINDOW)
               if not reached.get(code)]
    chk.check("scenarios reach every built outcome", not missing, f"never reached: {missing}")
    print("outcomes reached by the scenarios:", " ".join(f"{code}={number}" for code, number in sorted(reached.items())))


def check_reset_mid_message(lib, chk):
    """A reset taken in the middle of a message leaves nothing of it behind."""
    lib.sptr_oe_reset(2, 8, 6, 1)
    lib.sptr_oe_app_beat(0x0706050403020100, 0xFF, 0, (64 << 16) | 0x1234, 10)
    engine = run_scenario(lib, 160, messages=60)
    count, shown = errors_of(lib)
    chk.check("reset in the middle of a message", count == 0 and engine.mismatch == 0,
              f"{count} errors {shown}")
    chk.check("reset in the middle of a message", engine.records == len(engine.plan),
              f"{engine.records} records for {len(engine.plan)} messages")


def check_faults(lib, chk, seeds):
    for fault in FAULTS:
        config = dict(CONFIGS[2][1]) if fault == "ignore_window" else {}
        if fault == "id_aborted_not_counted":
            config = dict(id_counts_aborted=False)
        if fault == "tx_disable_ignored":
            config = dict(tx_pause=True)
        if fault in ("fin_before_queued", "launch_after_abort"):
            config = dict(close=True)
        if fault == "room_payload_only":
            config = dict(report_bytes=6000, rbuf_aw=7, rx_busy=0.5)
        fired_runs = 0
        seed = 0
        while fired_runs < seeds and seed < 10 * seeds:
            engine = run_scenario(lib, 400 + seed, fault=fault, messages=150, **config)
            seed += 1
            if ((fault in ("late_commit", "fin_before_queued", "room_payload_only") and not engine.fired)
                or (fault == "false_room_drop" and not engine.room_drops)):
                continue
            fired_runs += 1
            count, _ = errors_of(lib)
            chk.check(f"planted engine fault {fault} found", count > 0, f"seed {seed - 1}: no error reported")
        chk.check(f"planted engine fault {fault} found", fired_runs == seeds,
                  f"the fault acted in {fired_runs} of {seed} runs")


def main():
    parser = argparse.ArgumentParser(
        description="Build the order-entry model and check it against an independent Python codec "
        "and scenario runs.")
    parser.add_argument("build", nargs="?", default=os.path.join("build", "oe_model"),
                        help="folder for the shared library (default build/oe_model)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=4000, help="random cases per group")
    parser.add_argument("--seeds", type=int, default=3, help="seeds per scenario")
    args = parser.parse_args()

    started = time.time()
    lib = load(build(args.build))
    rng = random.Random(args.seed)
    chk = Checker()

    check_known_vectors(lib, chk)
    check_sums(lib, chk, rng, args.cases)
    check_encode(lib, chk, rng, args.cases)
    check_decode(lib, chk, rng, args.cases)
    check_beats(lib, chk, rng, args.cases // 4)
    check_control_frames(lib, chk, rng, args.cases // 8)
    check_reset_mid_message(lib, chk)
    check_scenarios(lib, chk, args.seeds)
    check_session_scenarios(lib, chk, args.seeds)
    check_faults(lib, chk, max(1, args.seeds - 1))
    check_session_faults(lib, chk, max(1, args.seeds - 1))
    check_venue_twice(lib, chk, max(1, args.seeds - 1))

    failures = chk.report()
    total = sum(chk.counts.values())
    print(f"total {total} checks, {failures} mismatches, {time.time() - started:.1f} s, seed {args.seed}")
    print(f"oe-model: {total - failures} passed, {failures} failed, 0 known failures")
    return 1 if failures or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
