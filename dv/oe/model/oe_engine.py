import ctypes
import struct
from fractions import Fraction

SENT, DROPPED, LATE, PAIRING, STATE, LENGTH, SPACE, WINDOW, PARITY, CLOSED_OUT = range(10)
(S_CLOSED, S_SYN_SENT, S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2, S_CLOSING, S_TIME_WAIT,
 S_CLOSE_WAIT, S_LAST_ACK) = range(9)
SYNCHRONIZED = (S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2, S_CLOSING, S_TIME_WAIT, S_CLOSE_WAIT,
                S_LAST_ACK)
FIN, SYN, RST, PSH, ACK = 0x01, 0x02, 0x04, 0x08, 0x10
(EV_OPENED, EV_OPEN_FAILED, EV_PEER_FIN, EV_CLOSED, EV_PEER_RST, EV_RETRY_RESET, EV_PAIRING,
 EV_PARITY, EV_ABORTED) = range(1, 10)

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


def classify(data, sessions):
    """The receive checks that decide a frame's fate: ('host',), ('drop', cause) or ('segment',
    session)."""
    if len(data) < 14 or data[12:14] != b"\x08\x00":
        return ("host",)
    if data[0:6] != LOCAL_MAC.to_bytes(6, "big") and data[0:6] != b"\xff" * 6:
        return ("drop", 1)
    if len(data) < 34 or data[14] != 0x45:
        return ("drop", 2)
    total, frag = struct.unpack_from("!H", data, 16)[0], struct.unpack_from("!H", data, 20)[0]
    if total < 20 or total > len(data) - 14 or frag & 0x3FFF or data[30:34] != LOCAL_IP.to_bytes(4, "big"):
        return ("drop", 2)
    if checksum(data[14:34]) != 0:
        return ("drop", 3)
    if data[23] != 6:
        return ("host",)
    segment = data[34:14 + total]
    if len(segment) < 20 or (segment[12] >> 4) < 5 or 4 * (segment[12] >> 4) > len(segment):
        return ("drop", 4)
    if checksum(data[26:34] + struct.pack("!BBH", 0, 6, len(segment)) + segment) != 0:
        return ("drop", 5)
    src_ip = struct.unpack_from("!I", data, 26)[0]
    sport, dport = struct.unpack_from("!HH", data, 34)
    for s in sessions:
        if (s.state != S_CLOSED and sport == s.remote_port and dport == s.local_port
                and src_ip == VENUE_IP + s.index):
            return ("segment", s)
    return ("host",)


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
        self.timer = None       # "data", "probe" or "syn"
        self.timer_left = 0
        self.rto = 0
        self.srtt = None
        self.rttvar = 0
        self.timing = None      # (end sequence, tick) of the segment timed
        self.retries = 0
        self.dup = 0
        self.fast_due = False
        self.fast_joined = False  # the walk owes one more resend for a fast retransmission
        self.walk = []          # (seq, message) to send again, then None for the FIN
        self.probe_due = False
        self.tw_left = None
        self.syn_barred = False


class Engine:
    """Faults (each a deliberate engine bug the model must catch) are listed in selfcheck.py;
    room_payload_only counts a segment's room by its payload instead of its frame."""

    def __init__(self, lib, rng, sessions=4, seed=1, fault=None, spec_delay=24, ack_delay=40,
                 rcv_wnd=4096, venue_window=65535, words=256, descriptors=64, inflight=0xFFFF,
                 rbuf_aw=10, rx_busy=0.0, id_counts_aborted=True, prescale=9, rto_init=80,
                 rto_min=20, rto_max=640, retry_max=4, time_wait=60, host_aw=8, host_busy=0.0):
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
        self.prescale, self.rto_init, self.rto_min, self.rto_max = prescale, rto_init, rto_min, rto_max
        self.retry_max, self.time_wait = retry_max, time_wait
        self.ticks = 0
        self.events = []        # the event FIFO, 16 entries
        self.events_lost = 0
        self.events_read = 0
        self.host_words = 1 << host_aw
        self.host_held = []     # [words, done] of frames in the receive-side host FIFO
        self.mhost = []         # m_host beats waiting
        self.host_busy = host_busy
        self.host_hold = 0
        self.host_tx = []       # s_host frames complete, waiting for m_mac
        self.host_in = []       # s_host beats still to give
        self.retransmits = [0] * sessions
        self.streak = 0
        self.event_period = 0   # cycles between EVENT reads, none when 0
        self.fast_sent = 0
        self.fast_joins = 0     # fast retransmissions served by a walk
        sess_aw = max(1, (sessions - 1).bit_length())
        lib.sptr_oe_reset(sess_aw, words.bit_length() - 1, descriptors.bit_length() - 1, seed)
        lib.sptr_oe_set_rx_buffer(rbuf_aw)
        lib.sptr_oe_set_host_fifo(host_aw)
        lib.sptr_oe_set_window(4, 600)
        # This engine frees a packet's words only at its last beat, so the model may hold it to
        # no read-ahead and find a segment kept without room
        lib.sptr_oe_set_window(3, 0)
        self.write(0x010, LOCAL_MAC >> 32)
        self.write(0x014, LOCAL_MAC & 0xFFFFFFFF)
        self.write(0x018, LOCAL_IP)
        self.write(0x01C, TTL | (DSCP << 8))
        self.write(0x020, spec_delay)
        self.write(0x024, ack_delay)
        self.write(0x028, prescale)
        self.write(0x02C, rto_init)
        self.write(0x030, rto_min)
        self.write(0x034, rto_max)
        self.write(0x038, retry_max)
        self.write(0x03C, time_wait)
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
            self.open(s)

    def open(self, s):
        self.write(0x400 + 64 * s.index + 0x20, 1)
        s.state = S_SYN_SENT
        s.snd_una = s.iss
        s.syn_due = True
        s.rst_due = False
        s.syn_barred = False
        s.close_req = s.fin_sent = False
        s.rto = self.rto_init
        s.srtt, s.timing, s.retries, s.dup, s.walk = None, None, 0, 0, []
        s.fast_due = s.probe_due = s.fast_joined = False
        s.tw_left = None
        s.timer = None

    # EVENTS AND TIMERS

    def event(self, s, code):
        if len(self.events) >= 16:
            self.events_lost += 1
        else:
            self.events.append((s.index << 8) | code)

    def read_event(self):
        """One read of EVENT, checked by the model."""
        word = (1 << 31) | self.events.pop(0) if self.events else 0
        expected = ctypes.c_uint32()
        if not self.lib.sptr_oe_event(word, self.cycle, ctypes.byref(expected)):
            self.mismatch += 1
        self.events_read += 1

    def start_timer(self, s, kind):
        s.timer = kind
        s.timer_left = s.rto

    def tick(self):
        self.ticks += 1
        for s in self.sessions:
            if s.tw_left is not None:
                s.tw_left -= 1
                if s.tw_left <= (self.time_wait // 2 if self.fault == "time_wait_short" else 0):
                    s.tw_left = None
                    if s.state == S_TIME_WAIT:
                        s.state = S_CLOSED
                        self.event(s, EV_CLOSED)
            if s.timer in ("data", "probe", "syn"):
                s.timer_left -= 1
                if s.timer_left <= 0:
                    self.expire(s)

    def expire(self, s):
        limit = self.retry_max or 1
        if self.fault == "retry_reset_early":
            limit = max(1, limit - 1)
        s.retries += 1
        if s.timer == "syn":
            if s.retries >= limit and self.fault != "syn_extra":
                s.state, s.timer = S_CLOSED, None
                self.event(s, EV_OPEN_FAILED)
                return
            if s.retries >= limit + 1:
                s.state, s.timer = S_CLOSED, None
                self.event(s, EV_OPEN_FAILED)
                return
            s.syn_due = True
        elif s.retries >= limit:
            s.state, s.timer = S_CLOSED, None
            s.rst_due = True
            s.walk = []
            s.probe_due = s.fast_due = s.fast_joined = False
            s.ack_due = None
            self.event(s, EV_RETRY_RESET)
            return
        elif s.timer == "data":
            s.walk = [(seq, m) for end, m, seq in s.sent]
            if s.fast_due and self.fault != "fast_apart":
                s.fast_due, s.fast_joined = False, True
                self.fast_joins += 1
            if s.fin_sent and s.snd_una != s.snd_nxt:
                s.walk.append(None)
        else:
            s.probe_due = True
        if self.fault != "no_backoff":
            s.rto = min(2 * s.rto, self.rto_max)
        s.timer_left = s.rto

    def rtt_sample(self, s, r):
        # RFC 6298 section 2 in exact fractions
        if s.srtt is None:
            s.srtt, s.rttvar = Fraction(r), Fraction(r, 2)
        else:
            s.rttvar = Fraction(3, 4) * s.rttvar + Fraction(1, 4) * abs(s.srtt - r)
            s.srtt = Fraction(7, 8) * s.srtt + Fraction(1, 8) * r
        rto = int(s.srtt + max(1, 4 * s.rttvar))
        s.rto = min(max(rto, min(self.rto_min, self.rto_max)), self.rto_max)

    def probe_timer(self, s):
        zero = s.snd_wnd == 0 and s.snd_una == s.snd_nxt and s.state in (S_ESTABLISHED, S_CLOSE_WAIT)
        if zero and s.timer != "probe":
            self.start_timer(s, "probe")
        elif not zero and s.timer == "probe":
            s.timer = None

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
        elif s.state == S_SYN_SENT:
            s.state, s.timer, s.syn_due = S_CLOSED, None, False
            self.event(s, EV_CLOSED)

    def take_abort(self, s):
        if s.state != S_CLOSED:
            s.rst_due = s.state != S_SYN_SENT or self.fault == "rst_after_syn_abort"
            s.state = S_CLOSED
            s.close_req = True
            s.syn_due = False
            s.ack_due = None
            s.timer, s.walk, s.tw_left = None, [], None
            s.probe_due = s.fast_due = s.fast_joined = False
            self.event(s, EV_ABORTED)

    # PLAN

    def add_messages(self, count, start, spec_rate=0.5, bad_rate=0.05, gap=(0, 20), size=(1, 512),
                     session=None):
        cycle = start
        chosen = session
        for number in range(count):
            session = self.rng.randrange(len(self.sessions)) if chosen is None else chosen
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
        # Plain messages added later may start among earlier ones; speculative ones keep their
        # order, so their verdicts still pair by count
        self.plan.sort(key=lambda item: item[0])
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
            if c % (self.prescale + 1) == self.prescale:
                self.tick()
            if self.event_period and c % self.event_period == 0:
                self.read_event()
            self.mac_tx()
            self.mac_rx()
            self.host_ports()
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
                    or self.mhost or self.host_tx or self.host_in
                    or any(s.ack_due is not None or s.walk or s.fast_due
                           or (s.state in SYNCHRONIZED and s.snd_una != s.snd_nxt)
                           for s in self.sessions))

    # HOST PORTS

    def send_host(self, data):
        """A frame from software on s_host, one beat per cycle from now."""
        self.host_in.extend((d, k, l, data) for d, k, l in beats(data))

    def host_ports(self):
        if self.host_in:
            d, k, l, data = self.host_in.pop(0)
            self.lib.sptr_oe_host_tx_beat(d, k, l, self.cycle)
            if l and len(data) <= 1514:
                self.host_tx.append((self.cycle, data))
        if self.host_hold:
            self.host_hold -= 1
        elif self.host_busy and self.rng.random() < self.host_busy / 300:
            self.host_hold = self.rng.randrange(100, 2000)
        if self.mhost and not self.host_hold:
            d, k, l, held = self.mhost.pop(0)
            self.lib.sptr_oe_host_rx_beat(d, k, l, 0, self.cycle)
            if l:
                held[1] = True
                while self.host_held and self.host_held[0][1]:
                    self.host_held.pop(0)

    def host_frame_in(self, data):
        words = -(-len(data) // 16)
        if sum(h[0] for h in self.host_held) + words > self.host_words:
            self.drops["host"] = self.drops.get("host", 0) + 1
            return
        held = [words, False]
        self.host_held.append(held)
        for d, k, l in beats(data):
            self.mhost.append((d, k, l, held))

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

    def send_frame(self, data, decide=None, host=False):
        if self.fault == "padding" and len(data) < 60 and not host:
            data += bytes(60 - len(data))
        self.tx = beats(data)
        self.tx_decide = decide
        if not host:
            self.ident += 1

    def retransmit(self, s, seq, m):
        if self.fault != "karn_ignored":
            s.timing = None
        self.retransmits[s.index] += 1
        self.send_frame(self.header(s, seq, ACK | PSH, m["payload"]))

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
        if outcome == PAIRING:
            self.event(self.sessions[m["session"]], EV_PAIRING)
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
        """Launch order: messages, control frames, retransmissions, host frames; a lower class
        waiting while 8 frames of higher ones have left in a row goes next."""
        c = self.cycle
        if not self.control & 1 and self.fault != "tx_disable_ignored":
            return
        lower = (any(s.walk or s.fast_due for s in self.sessions)
                 or bool(self.host_tx and self.host_tx[0][0] < c))
        if lower and self.streak >= 8 and (self.choose_retransmit(c) or self.choose_host(c)):
            self.streak = 0
            return
        if self.choose_message(c) or self.choose_control(c):
            if self.tx and lower:
                self.streak += 1
            return
        if self.choose_retransmit(c) or self.choose_host(c):
            self.streak = 0

    def choose_message(self, c):
        if self.queue and "last" in self.queue[0]:
            m = self.queue[0]
            s = self.sessions[m["session"]]
            if m["outcome"] in (STATE, LENGTH, SPACE):
                self.queue.pop(0)
                self.status(m, m["outcome"])
                return True
            v = self.verdict(m) if m["spec"] else None
            known = v is not None and v[0] < c
            plain = known and v[0] + 3 <= c
            ready = (c >= m["complete"] and c >= s.last_end + 3
                     and (not m["spec"] or plain or c >= m["first"] + self.spec_delay))
            if (known and (v[1] != m["tag"] or not v[2]) and c >= m["complete"]
                    and self.fault != "launch_despite_drop"):
                self.resolve(m, PAIRING if v[1] != m["tag"] else DROPPED)
                return True
            if ready:
                length = len(m["payload"])
                if known and (v[1] != m["tag"] or not v[2]) and self.fault != "launch_despite_drop":
                    self.resolve(m, PAIRING if v[1] != m["tag"] else DROPPED)
                    return True
                if s.state not in (S_ESTABLISHED, S_CLOSE_WAIT) and self.fault != "launch_after_abort":
                    self.resolve(m, CLOSED_OUT)
                    return True
                in_flight = (s.snd_nxt - s.snd_una) & 0xFFFFFFFF
                fits = (in_flight + length <= s.snd_wnd and in_flight + length <= self.inflight
                        and length <= s.peer_mss)
                if not fits and self.fault != "ignore_window":
                    self.resolve(m, WINDOW)
                    return True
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
                        s.sent.append(((seq + length) & 0xFFFFFFFF, m, seq))
                        s.ack_due = None
                        if s.timer != "data":
                            self.start_timer(s, "data")
                        if s.timing is None:
                            s.timing = (s.snd_nxt, self.ticks)
                    else:
                        if not self.id_counts_aborted:
                            self.ident -= 1
                        if self.fault == "seq_gap":
                            s.snd_nxt = (s.snd_nxt + length) & 0xFFFFFFFF
                        self.release(m)
                    if outcome == PAIRING:
                        self.event(s, EV_PAIRING)
                    return int(outcome != SENT), lambda: self.status(m, outcome, seq)

                self.send_frame(data, decide)
                return True
        return False

    def choose_control(self, c):
        for s in self.sessions:
            if s.rst_due:
                s.rst_due = False
                self.send_frame(self.header(s, s.snd_nxt, RST | ACK))
                return True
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
                if s.timer != "data":
                    s.timer = None
                    self.later.append((c + len(self.tx), lambda s=s: s.timer is None
                                       and s.snd_una != s.snd_nxt and self.start_timer(s, "data")))
                return True
            if s.syn_due:
                s.syn_due = False
                # The SYN's timer starts when the first SYN has been sent (its last beat);
                # expiries restart it
                self.send_frame(self.header(s, s.iss, SYN, mss=1460))
                # snd_nxt keeps its old value until the SYN has been sent
                self.later.append((c + len(self.tx), lambda s=s: s.state == S_SYN_SENT
                                   and setattr(s, "snd_nxt", (s.iss + 1) & 0xFFFFFFFF)))
                if s.timer != "syn":
                    s.timer = "starting"
                    self.later.append((c + len(self.tx), lambda s=s: s.timer == "starting"
                                       and self.start_timer(s, "syn")))
                return True
            if s.ack_due is not None and c >= s.ack_due and s.state in SYNCHRONIZED:
                s.ack_due = None
                self.send_frame(self.header(s, s.snd_nxt, ACK))
                return True
            if s.probe_due:
                s.probe_due = False
                if s.state in (S_ESTABLISHED, S_CLOSE_WAIT):
                    self.send_frame(self.header(s, s.snd_una - 1, ACK))
                    return True
        return False

    def choose_retransmit(self, c):
        for s in self.sessions:
            if s.fast_due and s.walk and self.fault != "fast_apart":
                s.fast_due, s.fast_joined = False, True
                self.fast_joins += 1
            if s.fast_due:
                s.fast_due = False
                if s.sent and s.state in SYNCHRONIZED:
                    end, m, seq = s.sent[0]
                    self.fast_sent += 1
                    self.retransmit(s, seq, m)
                    return True
            while s.walk and s.state in SYNCHRONIZED:
                item = s.walk.pop(0)
                if item is None:
                    if s.snd_una != s.snd_nxt:
                        s.timing = None
                        self.send_frame(self.header(s, s.snd_nxt - 1, FIN | ACK))
                        return True
                    continue
                seq, m = item
                if lt(s.snd_una, (seq + len(m["payload"])) & 0xFFFFFFFF):
                    s.fast_joined = False
                    self.retransmit(s, seq, m)
                    return True
            # A walk that served a fast retransmission and resent nothing since it joined
            # resends the next unacknowledged segment, wherever it lies
            if s.fast_joined and not s.walk:
                s.fast_joined = False
                if s.sent and s.state in SYNCHRONIZED:
                    end, m, seq = s.sent[0]
                    self.retransmit(s, seq, m)
                    return True
        return False

    def choose_host(self, c):
        if self.host_tx and self.host_tx[0][0] < c:
            self.send_frame(self.host_tx.pop(0)[1], host=True)
            return True
        return False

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
                return
            fate = classify(self.rx_bytes, self.sessions)
            if fate[0] == "host":
                self.host_frame_in(self.rx_bytes)
            elif fate[0] == "drop":
                self.drops[fate[1]] = self.drops.get(fate[1], 0) + 1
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
            answers = f["ack"] == (s.iss + 1) & 0xFFFFFFFF and (
                f["ack"] == s.snd_nxt or self.fault == "early_answer_taken")
            if f["flags"] & (SYN | ACK) == SYN | ACK and not f["flags"] & RST and answers:
                s.state = S_ESTABLISHED
                s.rcv_nxt = (f["seq"] + 1) & 0xFFFFFFFF
                s.snd_una = (s.iss + 1) & 0xFFFFFFFF
                s.snd_wnd = f["window"]
                s.peer_mss = f["mss"] if f["mss"] is not None else 536
                s.ack_due = c + 1
                s.timer, s.retries, s.syn_due = None, 0, False
                self.event(s, EV_OPENED)
                self.probe_timer(s)
            elif f["flags"] & RST and f["flags"] & ACK and answers:
                s.state, s.timer, s.syn_due = S_CLOSED, None, False
                self.event(s, EV_OPEN_FAILED)
            else:
                self.drops["segment"] += 1
            return
        if s.state not in SYNCHRONIZED:
            return
        if self.fault != "probe_counts_answered":
            s.retries = 0
        # RFC 5961
        if f["flags"] & RST:
            if f["seq"] == s.rcv_nxt and self.fault != "peer_rst_ignored":
                s.state, s.timer, s.walk, s.tw_left = S_CLOSED, None, [], None
                s.ack_due = None
                s.probe_due = s.fast_due = s.fast_joined = False
                self.event(s, EV_PEER_RST)
            else:
                # Challenged in the window, dropped outside it, counted either way
                self.drops["segment"] += 1
                if lt(s.rcv_nxt, f["seq"]) and lt(f["seq"], (s.rcv_nxt + self.rcv_wnd) & 0xFFFFFFFF):
                    s.ack_due = c + 1
            return
        if f["flags"] & SYN:
            self.drops["segment"] += 1
            s.ack_due = c + 1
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
            if s.timing is not None and le(s.timing[0], s.snd_una):
                self.rtt_sample(s, self.ticks - s.timing[1])
                s.timing = None
            if s.snd_una != s.snd_nxt:
                self.start_timer(s, "data")
            elif s.timer == "data":
                s.timer = None
            s.dup = 0
            if s.fin_sent and f["ack"] == s.snd_nxt:
                before = s.state
                s.state = {S_FIN_WAIT_1: S_FIN_WAIT_2, S_CLOSING: S_TIME_WAIT,
                           S_LAST_ACK: S_CLOSED}.get(s.state, s.state)
                if before == S_LAST_ACK:
                    self.event(s, EV_CLOSED)
                if s.state == S_TIME_WAIT and before != S_TIME_WAIT:
                    s.tw_left = self.time_wait
        elif f["ack"] == s.snd_una:
            s.snd_wnd = f["window"]
            fin_in_flight = 1 if s.fin_sent else 0
            if (length == 0 and not f["flags"] & FIN
                    and lt(s.snd_una, (s.snd_nxt - fin_in_flight) & 0xFFFFFFFF)):
                s.dup += 1
                if s.dup == 3:
                    s.dup = 0
                    s.fast_due = self.fault != "fast_never"
        self.probe_timer(s)
        if length and s.state not in (S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2):
            if lt(s.rcv_nxt, (f["seq"] + length) & 0xFFFFFFFF):
                self.drops["segment"] += 1
                s.ack_due = c + 1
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
            before = s.state
            s.state = {S_ESTABLISHED: S_CLOSE_WAIT, S_FIN_WAIT_1: S_CLOSING,
                       S_FIN_WAIT_2: S_TIME_WAIT}.get(s.state, s.state)
            if s.state == S_CLOSE_WAIT and before == S_ESTABLISHED:
                self.event(s, EV_PEER_FIN)
            if s.state == S_TIME_WAIT and before != S_TIME_WAIT:
                s.tw_left = self.time_wait
            s.ack_due = c + 1
            self.probe_timer(s)
        elif f["flags"] & FIN:
            # A FIN already taken is ACKed again
            s.ack_due = c + 1
        return bool(length)
