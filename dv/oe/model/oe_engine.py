import ctypes
import struct

SENT, DROPPED, LATE, PAIRING, STATE, LENGTH, SPACE, WINDOW, PARITY, CLOSED_OUT = range(10)
(S_CLOSED, S_SYN_SENT, S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2, S_CLOSING, S_TIME_WAIT,
 S_CLOSE_WAIT, S_LAST_ACK) = range(9)
SYNCHRONIZED = (S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2, S_CLOSING, S_TIME_WAIT, S_CLOSE_WAIT,
                S_LAST_ACK)
FIN, SYN, RST, PSH, ACK = 0x01, 0x02, 0x04, 0x08, 0x10

LOCAL_MAC = 0x02AABBCCDD01
LOCAL_IP = 0x0A000001
VENUE_MAC = 0x02112233440
VENUE_IP = 0x0A0000F0
TTL, DSCP = 61, 10


def ones(data, total=0):
    if len(data) % 2:
        data += b"\x00"
    for (word,) in struct.iter_unpack("!H", data):
        total += word
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def checksum(data):
    return ~ones(data) & 0xFFFF


def frame(dst_mac, src_mac, src_ip, dst_ip, ident, sport, dport, seq, ack, flags, window,
          payload=b"", mss=None):
    options = struct.pack("!BBH", 2, 4, mss) if mss is not None else b""
    offset = 5 + len(options) // 4
    tcp = struct.pack("!HHIIBBHHH", sport, dport, seq & 0xFFFFFFFF, ack & 0xFFFFFFFF, offset << 4,
                      flags, window, 0, 0) + options + payload
    pseudo = struct.pack("!IIBBH", src_ip, dst_ip, 0, 6, len(tcp))
    tcp = tcp[:16] + struct.pack("!H", checksum(pseudo + tcp)) + tcp[18:]
    ip = struct.pack("!BBHHHBBHII", 0x45, DSCP << 2, 20 + len(tcp), ident & 0xFFFF, 0x4000, TTL, 6, 0,
                     src_ip, dst_ip)
    ip = ip[:10] + struct.pack("!H", checksum(ip)) + ip[12:]
    return dst_mac.to_bytes(6, "big") + src_mac.to_bytes(6, "big") + b"\x08\x00" + ip + tcp


def parse(data):
    """Header fields and payload of a well-formed frame from the venue."""
    total = struct.unpack_from("!H", data, 16)[0]
    src_ip, dst_ip = struct.unpack_from("!II", data, 26)
    sport, dport, seq, ack, offset, flags, window = struct.unpack_from("!HHIIBBH", data, 34)
    header = 4 * (offset >> 4)
    mss = None
    options = data[54:34 + header]
    at = 0
    while at < len(options) and options[at] != 0:
        if options[at] == 1:
            at += 1
            continue
        if options[at] == 2:
            mss = struct.unpack_from("!H", options, at + 2)[0]
        at += options[at + 1]
    return dict(src_ip=src_ip, dst_ip=dst_ip, sport=sport, dport=dport, seq=seq, ack=ack,
                flags=flags, window=window, mss=mss, payload=data[34 + header:14 + total],
                total=total)


def beats(data):
    out = []
    for base in range(0, len(data), 8):
        chunk = data[base:base + 8]
        out.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, int(base + 8 >= len(data))))
    return out


def lt(a, b):
    return ((a - b) & 0xFFFFFFFF) >= 0x80000000


def le(a, b):
    return a == b or lt(a, b)


class Session:
    def __init__(self, index, iss):
        self.index = index
        self.iss = iss
        self.state = S_CLOSED
        self.snd_nxt = iss
        self.snd_una = iss
        self.snd_wnd = 0
        self.rcv_nxt = 0
        self.peer_mss = 536
        self.ack_due = None
        self.syn_due = False
        self.words = 0
        self.descriptors = 0
        self.sent = []          # (end sequence, words) of committed messages awaiting ACK
        self.local_port = 40000 + index
        self.last_end = -10
        self.close_req = False
        self.fin_sent = False
        self.rst_due = False
        self.remote_port = 9000 + index


class Engine:
    """Faults (each a deliberate engine bug the model must catch) are listed in selfcheck.py;
    room_payload_only counts a segment's room by its payload instead of its frame."""

    def __init__(self, lib, rng, sessions=4, seed=1, fault=None, spec_delay=24, ack_delay=40,
                 rcv_wnd=4096, venue_window=65535, words=256, descriptors=64, inflight=0xFFFF,
                 rbuf_aw=10, rx_busy=0.0, id_counts_aborted=True):
        self.lib, self.rng, self.fault = lib, rng, fault
        self.spec_delay, self.ack_delay = spec_delay, ack_delay
        self.rcv_wnd, self.words, self.descriptors = rcv_wnd, words, descriptors
        self.inflight = inflight
        self.id_counts_aborted = id_counts_aborted
        self.rbuf_words = 1 << rbuf_aw
        self.rbuf_held = []     # [words, freed, frame words] per segment held, in arrival order
        self.rx_busy = rx_busy
        self.rx_hold = 0
        self.room_drops = 0
        self.cycle = 0
        self.sessions = [Session(i, rng.getrandbits(32)) for i in range(sessions)]
        self.plan = []          # message plan: (start cycle, session, spec, stated, tag, payload, keep_bad)
        self.verdicts = []      # (cycle, data), in speculative message order
        self.arrived = []       # verdict arrival cycles and data, in order
        self.spec_seen = 0
        self.queue = []         # launch queue of message records
        self.tx = []            # beats left of the frame on m_mac
        self.tx_end = None
        self.rx = []            # beats left of the frame on s_mac
        self.mrx = []           # m_rx beats waiting
        self.ident = 0
        self.records = 0
        self.mismatch = 0
        self.outcomes = {}
        self.drops = {"mac": 0, "room": 0, "segment": 0}
        self.session_outcomes = {}
        self.later = []
        self.fired = 0
        self.control = 0
        self.pending_app = None
        self.current = None
        self.refused_spec = []
        sess_aw = max(1, (sessions - 1).bit_length())
        lib.sptr_oe_reset(sess_aw, words.bit_length() - 1, descriptors.bit_length() - 1, seed)
        lib.sptr_oe_set_rx_buffer(rbuf_aw)
        # This engine frees a packet's words only at its last beat, so the model may hold it to
        # no read-ahead and find a segment kept without room
        lib.sptr_oe_set_window(3, 0)
        self.write(0x010, LOCAL_MAC >> 32)
        self.write(0x014, LOCAL_MAC & 0xFFFFFFFF)
        self.write(0x018, LOCAL_IP)
        self.write(0x01C, TTL | (DSCP << 8))
        self.write(0x020, spec_delay)
        self.write(0x024, ack_delay)
        self.write(0x004, 3)
        for s in self.sessions:
            base = 0x400 + 64 * s.index
            self.write(base + 0x00, 1)
            self.write(base + 0x04, (VENUE_MAC + s.index) >> 32)
            self.write(base + 0x08, (VENUE_MAC + s.index) & 0xFFFFFFFF)
            self.write(base + 0x0C, VENUE_IP + s.index)
            self.write(base + 0x10, (s.local_port << 16) | s.remote_port)
            self.write(base + 0x14, s.iss)
            self.write(base + 0x18, rcv_wnd)
            self.write(base + 0x1C, inflight)
            lib.sptr_oe_v_config(s.index, VENUE_MAC + s.index, VENUE_IP + s.index, s.remote_port,
                                 rng.getrandbits(32), 1460, venue_window)
            lib.sptr_oe_v_set_ack_delay(s.index, rng.choice([0, 0, 30, 200]))
            lib.sptr_oe_v_set_rto(s.index, 400000, 800000)

    def write(self, address, data):
        self.lib.sptr_oe_reg_write(address, data & 0xFFFFFFFF, self.cycle)
        if address == 0x004:
            self.control = data & 3

    def open_all(self):
        for s in self.sessions:
            self.write(0x400 + 64 * s.index + 0x20, 1)
            s.state = S_SYN_SENT
            s.snd_una = s.iss
            s.snd_nxt = (s.iss + 1) & 0xFFFFFFFF
            s.syn_due = True

    # A command takes effect from the cycle after its write
    def close(self, index):
        self.write(0x400 + 64 * index + 0x20, 2)
        self.later.append((self.cycle + 1, lambda: self.take_close(self.sessions[index])))

    def abort(self, index):
        self.write(0x400 + 64 * index + 0x20, 3)
        self.later.append((self.cycle + 1, lambda: self.take_abort(self.sessions[index])))

    def take_close(self, s):
        if s.state in (S_ESTABLISHED, S_CLOSE_WAIT):
            s.close_req = True

    def take_abort(self, s):
        if s.state != S_CLOSED:
            s.state = S_CLOSED
            s.close_req = True
            s.rst_due = True
            s.ack_due = None

    # PLAN

    def add_messages(self, count, start, spec_rate=0.5, bad_rate=0.05, gap=(0, 20), size=(1, 512)):
        cycle = start
        for number in range(count):
            session = self.rng.randrange(len(self.sessions))
            length = self.rng.randrange(size[0], size[1] + 1)
            spec = int(self.rng.random() < spec_rate)
            stated, keep_bad = length, False
            pick = self.rng.random()
            if pick < bad_rate / 3:
                stated = self.rng.choice([0, 513, 1023])
            elif pick < 2 * bad_rate / 3:
                stated = length + self.rng.choice([-1, 1]) if length > 1 else 2
            elif pick < bad_rate:
                keep_bad = True
            tag = self.rng.getrandbits(16)
            payload = struct.pack("<HH", number & 0xFFFF, tag) + self.rng.randbytes(max(0, length - 4))
            payload = payload[:length]
            self.plan.append((cycle, session, spec, stated, tag, payload, keep_bad))
            beats_count = (length + 7) // 8
            if spec:
                launch = max(cycle + beats_count - 1 + 4, cycle + self.spec_delay)
                end = launch + (54 + length + 7) // 8 - 1
                delta = self.rng.choice([-200, -60, -8, -3, -2, -1, 0, 3, 40, None])
                target = cycle - 3 if delta is None else end + delta
                if self.verdicts:
                    target = max(target, self.verdicts[-1][0] + 1)
                send = self.rng.random() < 0.7
                vtag = tag if self.rng.random() < 0.93 else tag ^ (1 << self.rng.randrange(16))
                self.verdicts.append((target, vtag | (send << 16)))
            cycle += beats_count + self.rng.randrange(*gap)
        return cycle

    # CYCLE

    def run(self, until):
        if self.pending_app is None:
            self.pending_app = list(self.plan)
            self.pending_verdicts = list(self.verdicts)
        app, verdicts = self.pending_app, self.pending_verdicts
        current = self.current
        while self.cycle < until:
            c = self.cycle
            for due, action in [item for item in self.later if item[0] <= c]:
                action()
            self.later = [item for item in self.later if item[0] > c]
            while verdicts and verdicts[0][0] <= c:
                data = verdicts.pop(0)[1]
                self.lib.sptr_oe_vrd(data, c)
                self.arrived.append((c, data))
            if current is None and app and app[0][0] <= c:
                current = self.start_message(app.pop(0))
            if current is not None:
                if self.app_beat(current):
                    current = None
            self.mac_tx()
            self.mac_rx()
            if self.rx_hold:
                self.rx_hold -= 1
            elif self.rx_busy and self.rng.random() < self.rx_busy / 500:
                self.rx_hold = self.rng.randrange(100, 1500)
            if self.mrx and not self.rx_hold and self.rng.random() >= self.rx_busy:
                data, keep, last, dest, held = self.mrx.pop(0)
                self.lib.sptr_oe_rx_beat(data, keep, last, dest, 0, c)
                if last:
                    self.free_words(held)
            self.cycle += 1
        self.current = current

    def idle(self):
        return not (self.queue or self.tx or self.rx or self.mrx or self.current or self.pending_app
                    or any(s.ack_due is not None for s in self.sessions))

    # INTAKE

    def start_message(self, item):
        start, session, spec, stated, tag, payload, keep_bad = item
        s = self.sessions[session]
        m = dict(session=session, spec=spec, stated=stated, tag=tag, payload=payload, first=self.cycle,
                 keep_bad=keep_bad, beat=0, outcome=None, spec_index=None, words=0)
        if spec:
            m["spec_index"] = self.spec_seen
            self.spec_seen += 1
        if s.state not in (S_ESTABLISHED, S_CLOSE_WAIT) or s.close_req:
            m["outcome"] = STATE
        elif stated == 0 or stated > 512:
            m["outcome"] = LENGTH
        else:
            need = (stated + 15) // 16
            if s.words + need > self.words or s.descriptors >= self.descriptors:
                m["outcome"] = SPACE
            else:
                m["words"] = need
                s.words += need
                s.descriptors += 1
        if spec and m["outcome"] is not None:
            self.refused_spec.append(m["spec_index"])
        self.queue.append(m)
        return m

    def app_beat(self, m):
        payload = m["payload"]
        index = m["beat"]
        chunk = payload[8 * index:8 * index + 8]
        last = 8 * index + 8 >= len(payload)
        keep = (1 << len(chunk)) - 1
        if m["keep_bad"] and last:
            keep |= 0x80 if len(chunk) < 7 else 0
            if len(chunk) >= 7:
                keep = 0x7D
        tuser = m["tag"] | ((m["stated"] & 0x3FF) << 16) | (m["spec"] << 26) | (m["session"] << 28)
        self.lib.sptr_oe_app_beat(int.from_bytes(chunk, "little"), keep, int(last), tuser, self.cycle)
        m["beat"] += 1
        if last:
            m["last"] = self.cycle
            m["complete"] = self.cycle + 4
            if m["outcome"] is None and (m["keep_bad"] or len(payload) != m["stated"]):
                m["outcome"] = LENGTH
                self.release(m)
                if m["spec"]:
                    self.refused_spec.append(m["spec_index"])
        return last

    def release(self, m):
        if m["words"]:
            s = self.sessions[m["session"]]
            s.words -= m["words"]
            s.descriptors -= 1
            m["words"] = 0

    def verdict(self, m):
        """The verdict of a speculative message if it has arrived: (cycle, tag, send)."""
        index = m["spec_index"]
        if index is None:
            return None
        if self.fault == "pairing_shift":
            if m["outcome"] in (STATE, LENGTH, SPACE):
                return None
            index -= sum(1 for q in self.refused_spec if q < index)
        if index >= len(self.arrived):
            return None
        cycle, data = self.arrived[index]
        return cycle, data & 0xFFFF, (data >> 16) & 1

    # TRANSMIT

    def send_frame(self, data, decide=None):
        if self.fault == "padding" and len(data) < 60:
            data += bytes(60 - len(data))
        self.tx = beats(data)
        self.tx_decide = decide
        self.ident += 1

    def header(self, s, seq, flags, payload=b"", mss=None):
        if self.fault == "id_skip" and self.rng.random() < 0.02:
            self.ident += 1
        ack = 0 if flags == SYN else s.rcv_nxt
        if self.fault == "ack_minus_one" and payload:
            ack -= 1
        return frame(VENUE_MAC + s.index, LOCAL_MAC, LOCAL_IP, VENUE_IP + s.index, self.ident,
                     s.local_port, s.remote_port, seq, ack, flags, self.rcv_wnd, payload, mss)

    def status(self, m, outcome, seq=0):
        record = m["tag"] | (m["session"] << 16) | (outcome << 20) | (m["spec"] << 24)
        if outcome == SENT:
            record |= ((seq + (1 if self.fault == "status_seq" else 0)) & 0xFFFFFFFF) << 32
        expected = ctypes.c_uint64()
        if not self.lib.sptr_oe_sts(record, self.cycle, ctypes.byref(expected)):
            self.mismatch += 1
        self.records += 1
        self.outcomes[outcome] = self.outcomes.get(outcome, 0) + 1
        key = (m["session"], outcome)
        self.session_outcomes[key] = self.session_outcomes.get(key, 0) + 1

    def resolve(self, m, outcome):
        self.queue.pop(0)
        self.release(m)
        self.status(m, outcome)

    def mac_tx(self):
        if not self.tx:
            self.choose()
        if self.tx:
            data, keep, last = self.tx.pop(0)
            after = None
            bad = 0
            if last and self.tx_decide:
                bad, after = self.tx_decide()
            self.lib.sptr_oe_mac_tx_beat(data, keep, last, bad, self.cycle, self.cycle)
            if after:
                after()

    def choose(self):
        c = self.cycle
        if not self.control & 1 and self.fault != "tx_disable_ignored":
            return
        if self.queue and "last" in self.queue[0]:
            m = self.queue[0]
            s = self.sessions[m["session"]]
            if m["outcome"] in (STATE, LENGTH, SPACE):
                self.queue.pop(0)
                self.status(m, m["outcome"])
                return
            v = self.verdict(m) if m["spec"] else None
            known = v is not None and v[0] < c
            plain = known and v[0] + 3 <= c
            ready = (c >= m["complete"] and c >= s.last_end + 3
                     and (not m["spec"] or plain or c >= m["first"] + self.spec_delay))
            if (known and (v[1] != m["tag"] or not v[2]) and c >= m["complete"]
                    and self.fault != "launch_despite_drop"):
                self.resolve(m, PAIRING if v[1] != m["tag"] else DROPPED)
                return
            if ready:
                length = len(m["payload"])
                if known and (v[1] != m["tag"] or not v[2]) and self.fault != "launch_despite_drop":
                    self.resolve(m, PAIRING if v[1] != m["tag"] else DROPPED)
                    return
                if s.state not in (S_ESTABLISHED, S_CLOSE_WAIT) and self.fault != "launch_after_abort":
                    self.resolve(m, CLOSED_OUT)
                    return
                in_flight = (s.snd_nxt - s.snd_una) & 0xFFFFFFFF
                fits = (in_flight + length <= s.snd_wnd and in_flight + length <= self.inflight
                        and length <= s.peer_mss)
                if not fits and self.fault != "ignore_window":
                    self.resolve(m, WINDOW)
                    return
                self.queue.pop(0)
                data = self.header(s, s.snd_nxt, ACK | PSH, m["payload"])
                if self.fault == "bad_checksum" and self.rng.random() < 0.2:
                    data = data[:40] + bytes([data[40] ^ 1]) + data[41:]
                end = c + (len(data) + 7) // 8 - 1

                s.last_end = end
                if self.fault == "early_same_session":
                    s.last_end = -10

                def decide(m=m, s=s, end=end, length=length):
                    v = self.verdict(m) if m["spec"] else None
                    lead = 1 if self.fault == "late_commit" else 2
                    if (self.fault == "late_commit" and v is not None and v[0] == end - 1
                            and v[1] == m["tag"] and v[2]):
                        self.fired += 1
                    if not m["spec"]:
                        outcome = SENT
                    elif v is None or v[0] > end - lead:
                        outcome = LATE
                    elif v[1] != m["tag"]:
                        outcome = PAIRING
                    else:
                        outcome = SENT if v[2] else DROPPED
                    seq = s.snd_nxt
                    if outcome == SENT:
                        s.snd_nxt = (s.snd_nxt + length) & 0xFFFFFFFF
                        s.sent.append(((seq + length) & 0xFFFFFFFF, m))
                        s.ack_due = None
                    else:
                        if not self.id_counts_aborted:
                            self.ident -= 1
                        if self.fault == "seq_gap":
                            s.snd_nxt = (s.snd_nxt + length) & 0xFFFFFFFF
                        self.release(m)
                    return int(outcome != SENT), lambda: self.status(m, outcome, seq)

                self.send_frame(data, decide)
                return
        for s in self.sessions:
            if s.rst_due:
                s.rst_due = False
                self.send_frame(self.header(s, s.snd_nxt, RST | ACK))
                return
            queued = any(q["session"] == s.index and q["outcome"] is None for q in self.queue)
            if (s.close_req and not s.fin_sent and s.state in (S_ESTABLISHED, S_CLOSE_WAIT)
                    and (self.fault == "fin_before_queued" or not queued)):
                if queued:
                    self.fired += 1
                s.fin_sent = True
                s.state = S_FIN_WAIT_1 if s.state == S_ESTABLISHED else S_LAST_ACK
                self.send_frame(self.header(s, s.snd_nxt, FIN | ACK))
                s.snd_nxt = (s.snd_nxt + 1) & 0xFFFFFFFF
                s.ack_due = None
                return
            if s.syn_due:
                s.syn_due = False
                self.send_frame(self.header(s, s.iss, SYN, mss=1460))
                return
            if s.ack_due is not None and c >= s.ack_due and s.state in SYNCHRONIZED:
                s.ack_due = None
                self.send_frame(self.header(s, s.snd_nxt, ACK))
                return

    # RECEIVE

    def mac_rx(self):
        if not self.rx:
            count = self.lib.sptr_oe_mac_rx_poll(self.cycle)
            if not count:
                return
            self.rx = list(range(count))
            self.rx_bytes = b""
        index = self.rx.pop(0)
        keep, last, error = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
        data = self.lib.sptr_oe_mac_rx_beat(index, self.cycle, ctypes.byref(keep), ctypes.byref(last),
                                            ctypes.byref(error))
        width = bin(keep.value).count("1")
        self.rx_bytes += data.to_bytes(8, "little")[:width]
        if last.value:
            self.rx = []
            if error.value:
                self.drops["mac"] += 1
            else:
                self.segment(parse(self.rx_bytes))

    def free_words(self, held):
        """Words leave the receive buffer in arrival order; a segment session control dropped
        goes with the ones before it."""
        held[1] = True
        while self.rbuf_held and self.rbuf_held[0][1]:
            self.rbuf_held.pop(0)

    def segment(self, f):
        for s in self.sessions:
            if f["sport"] == s.remote_port and f["dport"] == s.local_port:
                break
        else:
            return
        c = self.cycle
        if s.state == S_SYN_SENT:
            if f["flags"] & (SYN | ACK) == SYN | ACK and f["ack"] == (s.iss + 1) & 0xFFFFFFFF:
                s.state = S_ESTABLISHED
                s.rcv_nxt = (f["seq"] + 1) & 0xFFFFFFFF
                s.snd_una = (s.iss + 1) & 0xFFFFFFFF
                s.snd_wnd = f["window"]
                s.peer_mss = f["mss"] if f["mss"] is not None else 536
                s.ack_due = c + 1
            else:
                self.drops["segment"] += 1
            return
        if s.state not in SYNCHRONIZED:
            return
        length = len(f["payload"])
        if not length:
            self.take(s, f, length, None)
            return
        # Room in 16-byte words from the frame's first byte, one word of the buffer kept empty
        frame_words = words = -(-(14 + f["total"]) // 16)
        if self.fault == "room_payload_only":
            words = -(-length // 16)
        used = sum(entry[0] for entry in self.rbuf_held)
        if (used + words > self.rbuf_words - 1
                or (self.fault == "false_room_drop" and self.rng.random() < 0.05)):
            self.room_drops += 1
            self.drops["room"] += 1
            return
        # The fault shows only where the frame would not fit even with the packet at the head
        # of delivery gone, because delivery may read that packet ahead
        head = self.mrx[0][4] if self.mrx else None
        frame_used = sum(entry[2] for entry in self.rbuf_held if entry is not head)
        if frame_used + frame_words > self.rbuf_words - 1:
            self.fired += 1
        held = [words, False, frame_words]
        self.rbuf_held.append(held)
        if not self.take(s, f, length, held):
            self.free_words(held)

    def take(self, s, f, length, held):
        """Session control's rules for a checked segment; true when it delivers a packet."""
        c = self.cycle
        if length == 0:
            if f["seq"] != s.rcv_nxt:
                self.drops["segment"] += 1
                return False
        elif not (le(f["seq"], s.rcv_nxt) and lt(s.rcv_nxt, (f["seq"] + length) & 0xFFFFFFFF)):
            s.ack_due = c + 1
            self.drops["segment"] += 1
            return False
        if not f["flags"] & ACK or lt(s.snd_nxt, f["ack"]):
            self.drops["segment"] += 1
            return False
        if lt(s.snd_una, f["ack"]):
            s.snd_una = f["ack"]
            s.snd_wnd = f["window"]
            while s.sent and le(s.sent[0][0], s.snd_una):
                self.release(s.sent.pop(0)[1])
        elif f["ack"] == s.snd_una:
            s.snd_wnd = f["window"]
        if s.fin_sent and f["ack"] == s.snd_nxt:
            s.state = {S_FIN_WAIT_1: S_FIN_WAIT_2, S_CLOSING: S_TIME_WAIT,
                       S_LAST_ACK: S_CLOSED}.get(s.state, s.state)
        if length and s.state not in (S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2):
            length = 0
        if length:
            skip = (s.rcv_nxt - f["seq"]) & 0xFFFFFFFF
            new = bytearray(f["payload"][skip:])
            if self.fault == "rx_flip" and self.rng.random() < 0.3:
                new[0] ^= 0x40
            for data, keep, last in beats(bytes(new)):
                self.mrx.append((data, keep, last, s.index, held))
            s.rcv_nxt = (f["seq"] + length) & 0xFFFFFFFF
            if s.ack_due is None:
                s.ack_due = c + self.ack_delay
        if f["flags"] & FIN and (f["seq"] + length) & 0xFFFFFFFF == s.rcv_nxt:
            s.rcv_nxt = (s.rcv_nxt + 1) & 0xFFFFFFFF
            s.state = {S_ESTABLISHED: S_CLOSE_WAIT, S_FIN_WAIT_1: S_CLOSING,
                       S_FIN_WAIT_2: S_TIME_WAIT}.get(s.state, s.state)
            s.ack_due = c + 1
        return bool(length)
