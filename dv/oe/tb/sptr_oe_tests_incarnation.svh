// FRAMES OF AN EARLIER INCARNATION

// what of session A waits behind B's long frame
localparam INC_PLAIN = 0;
localparam INC_SPEC_BEFORE = 1;     // speculative, its send verdict accepted before the close
localparam INC_SPEC_AFTER = 2;      // speculative, its verdict accepted after its record
localparam INC_RTX = 3;             // retransmission owed by the third duplicate ACK
localparam INC_VARIANTS = 4;

// how A reaches CLOSED, and whether it is opened again at once
localparam INC_ABORT_REOPEN = 0;
localparam INC_ABORT_STAY = 1;
localparam INC_RST_REOPEN = 2;
localparam INC_RST_STAY = 3;
localparam INC_PATHS = 4;

localparam INC_A_BYTES = 26;
localparam INC_B_BYTES = 500;
localparam INC_CLOSE_LATE = 8;      // a command or a segment takes effect by then
localparam INC_LATE_WATCH = 300;    // cycles watched for a late frame when A stays closed

int     inc_lag;
int     inc_cases;
int     inc_withdrawn[INC_VARIANTS][INC_PATHS];  // no frame of A after the close
int     inc_started[INC_VARIANTS][INC_PATHS];    // A's frame started before A reached CLOSED
int     inc_behind[INC_VARIANTS][INC_PATHS];     // ... and right behind B's frame
int     inc_offsets[INC_PATHS][int];             // close measured from A's first beat, by case
int     inc_open_early;                          // opens written before A's frame could start

function automatic string inc_variant_name(int variant);
  case (variant)
    INC_PLAIN: return "plain message";
    INC_SPEC_BEFORE: return "speculative message, verdict before";
    INC_SPEC_AFTER: return "speculative message, verdict after";
    default: return "retransmission";
  endcase
endfunction

function automatic string inc_path_name(int path);
  case (path)
    INC_ABORT_REOPEN: return "abort and open";
    INC_ABORT_STAY: return "abort";
    INC_RST_REOPEN: return "peer RST and open";
    default: return "peer RST";
  endcase
endfunction

// A whole descriptor ring that fills the send buffer, every second message speculative with
// its send verdict at once. Every one must be SENT, so the earlier incarnation gave back all
// its space and took each of its verdicts once.
task automatic inc_fill(int s, string what);
  oe_msg ring[$];
  int n, bytes;
  n = 1 << DESC_AW;
  bytes = 16 * (1 << SBUF_AW) / n;
  if (bytes > OE_MSG_MAX) bytes = OE_MSG_MAX;
  for (int i = 0; i < n; i++) begin
    oe_msg m;
    m = new_msg(s, i % 2, bytes);
    build_beats(m);
    send(m);
    if (m.spec) give_verdict(m, 1, VM_NOW, 0);
    ring.push_back(m);
  end
  foreach (ring[i]) expect_outcome(ring[i], OE_OUT_SENT, {what, ", ring after the open"});
endtask

// One case. A's frame waits behind B's 500-byte frame, and p is the cycle after the MAC takes
// B's last beat, the first in which A's first beat can be offered. A reaches CLOSED by an abort written, or a peer RST whose
// last beat arrives, offset cycles from p, and is opened again at once or left CLOSED.
task automatic inc_case(int a, int b, int variant, int path, int offset, output bit ok);
  oe_msg m, big, lost;
  oe_msg list[$];
  oe_seg g, syn;
  longint p, call, close_h, effect, open_h, deadline;
  int unsigned snd_old, rcv_old, snd_end, iss;
  int mark, rmark, index, errors, rsts, rtx_seen, expected;
  bit reopen, by_rst, rtx_behind;
  string what;

  reopen = path == INC_ABORT_REOPEN || path == INC_RST_REOPEN;
  by_rst = path == INC_RST_REOPEN || path == INC_RST_STAY;
  what = $sformatf("%s, %s at %0d", inc_variant_name(variant), inc_path_name(path), offset);
  errors = n_err;
  ok = 0;
  m = null;
  lost = null;
  open_h = -1;
  iss = 0;

  // venue data, so that rcv_nxt is not zero
  sptr_oe_v_send(a, 40 + $urandom % 200, cyc);
  wait_quiet();
  snd_old = frame_seq_next[a];
  rcv_old = rx_next[a];
  if (!rx_base_known[a] || rcv_old != sptr_oe_m_rcv_nxt(a) || snd_old != sptr_oe_m_snd_nxt(a))
    tb_fail($sformatf("%s: snd_nxt %h and rcv_nxt %h from the ports, the model has %h and %h",
                      what, snd_old, rcv_old, sptr_oe_m_snd_nxt(a), sptr_oe_m_rcv_nxt(a)));
  mark = tx_segs.size();

  // A's frame handed over behind B's
  if (variant == INC_RTX) begin
    sptr_oe_v_drop_next(a, 0, 1);
    for (int i = 0; i < 4; i++) begin
      oe_msg x;
      x = new_msg(a, 0, INC_A_BYTES);
      build_beats(x);
      send(x);
      list.push_back(x);
    end
    lost = list[0];
  end
  big = new_msg(b, 0, INC_B_BYTES);
  build_beats(big);
  send(big);
  if (variant != INC_RTX) begin
    m = new_msg(a, variant != INC_PLAIN, INC_A_BYTES);
    build_beats(m);
    send(m);
    if (variant == INC_SPEC_BEFORE) give_verdict(m, 1, VM_NOW, 0);
    if (variant == INC_SPEC_AFTER) give_verdict(m, 1, VM_AFTER, 4);
    list.push_back(m);
  end
  deadline = cyc + 4000;
  while (rst_n && !(big.e_acc >= 0 && frame_of_session_on(b, big.e_acc, INC_B_BYTES)) &&
         cyc < deadline)
    @(posedge clk);
  if (!frame_of_session_on(b, big.e_acc, INC_B_BYTES)) begin
    tb_fail($sformatf("%s: B's frame did not start", what));
    return;
  end
  p = mtx_first_take + beat_pace((54 + INC_B_BYTES + 7) / 8 - 1) + 1;

  // A reaches CLOSED
  sess_known[a] = 0;
  if (!by_rst) begin
    // the venue of the earlier incarnation hears nothing more
    sptr_oe_v_set_silent(a, 1);
    ev_expect(a, OE_EV_ABORTED);
    write_at(sreg(a, OE_SR_COMMAND), OE_CMD_ABORT, p + offset, close_h);
  end else begin
    ev_expect(a, OE_EV_PEER_RST);
    while (rst_n && cyc < p + offset - inc_lag) @(posedge clk);
    @(negedge clk);
    rmark = rx_segs.size();
    call = cyc;
    sptr_oe_v_send_rst(a, 0, 1, cyc);
    venue_wait(a, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 400, what, g, index);
    if (g == null) return;
    close_h = g.last;
    inc_lag = g.last - call;
  end
  effect = close_h + INC_CLOSE_LATE;
  sess_reset_seen(a);
  inc_offsets[path][close_h-p] = 1;

  // next incarnation, far from the earlier one's sequence space
  if (reopen) begin
    while (rst_n && cyc < effect + 1) @(posedge clk);
    iss = snd_old + 32'h4000_0000 + ($urandom & 32'hFFFF);
    sess_iss[a] = iss;
    reg_wr(sreg(a, OE_SR_ISS), iss);
    sess_epoch[a] = cyc;
    rx_base_known[a] = 0;
    rx_delivered[a] = 0;
    venue_renew_session = a;
    venue_renew_iss = $urandom;
    ev_expect(a, OE_EV_OPENED);
    write_at(sreg(a, OE_SR_COMMAND), OE_CMD_OPEN, cyc + 1, open_h);
    if (open_h < p) inc_open_early++;
  end

  // records, verdicts and events
  wait_records();
  if (reopen) begin
    ev_wait(a, OE_EV_OPENED, 20000, {what, ", open"});
    state_check(a, OE_ST_ESTABLISHED, {what, ", after OPENED"});
  end else begin
    ev_wait(a, by_rst ? OE_EV_PEER_RST : OE_EV_ABORTED, 4000, what);
    state_check(a, OE_ST_CLOSED, what);
    if (!by_rst) tx_wait(a, F_RST, mark, 2000, {what, ", RST of the abort"}, g, index);
    repeat (INC_LATE_WATCH) @(posedge clk);
  end
  if (sptr_oe_m_owed() != 0)
    tb_fail($sformatf("%s: the model holds %0d verdicts owed once every verdict was accepted", what,
                      sptr_oe_m_owed()));
  snd_end = frame_seq_next[a];

  // every frame since the case began
  rsts = 0;
  rtx_seen = 0;
  rtx_behind = 0;
  syn = null;
  for (int i = mark; i < tx_segs.size(); i++) begin
    int unsigned ahead;
    g = tx_segs[i];
    if (i > mark && g.ip_id != ((tx_segs[i-1].ip_id + 1) & 16'hFFFF))
      tb_fail($sformatf("%s: frame of session %0d offered at %0d has identification %0d, the frame before %0d",
                        what, g.session, g.offered, g.ip_id, tx_segs[i-1].ip_id));
    if (g.session != a) continue;
    if (g.flags == F_SYN) begin
      if (!reopen || syn != null)
        tb_fail($sformatf("%s: SYN offered at %0d", what, g.offered));
      else if (g.seq != iss || g.ack != 0 || g.offered <= open_h)
        tb_fail($sformatf("%s: SYN offered at %0d with sequence %h and ACK %h, open written at %0d with ISS %h",
                          what, g.offered, g.seq, g.ack, open_h, iss));
      syn = g;
      continue;
    end

    // the new incarnation sends in its own sequence space
    if (syn != null) begin
      ahead = g.seq - (iss + 1);
      if (ahead >= 32'h0010_0000)
        tb_fail($sformatf("%s: frame with flags %h, sequence %h and ACK %h offered at %0d after the new incarnation's SYN (ISS %h)",
                          what, g.flags, g.seq, g.ack, g.offered, iss));
      continue;
    end

    // the earlier incarnation
    if (g.ack != rcv_old)
      tb_fail($sformatf("%s: frame with flags %h and sequence %h offered at %0d carries ACK %h, the earlier incarnation's rcv_nxt is %h",
                        what, g.flags, g.seq, g.offered, g.ack, rcv_old));
    if (g.flags == F_RST) begin
      rsts++;
      if (by_rst) tb_fail($sformatf("%s: RST offered at %0d after the peer's RST", what, g.offered));
      else if (g.seq != snd_end)
        tb_fail($sformatf("%s: RST at %h, snd_nxt %h", what, g.seq, snd_end));
      if (reopen && g.offered > open_h + INC_CLOSE_LATE)
        tb_fail($sformatf("%s: RST of the earlier incarnation offered at %0d, the open written at %0d",
                          what, g.offered, open_h));
      continue;
    end
    if (g.offered > effect)
      tb_fail($sformatf("%s: frame of session %0d with flags %h, sequence %h and ACK %h offered at %0d, the session CLOSED by %0d (close at %0d, B's last beat taken at %0d)%s",
                        what, a, g.flags, g.seq, g.ack, g.offered, effect, close_h, p - 1,
                        reopen ? $sformatf(", open written at %0d", open_h) : ""));
    if (lost != null && g.length == INC_A_BYTES && g.seq == lost.frame_seq &&
        g.offered > lost.frame_t) begin
      rtx_seen++;
      if (g.offered == p) rtx_behind = 1;
    end
  end
  if (reopen && syn == null) tb_fail({what, ": no SYN after the open"});
  if (!reopen && !by_rst && rsts != 1)
    tb_fail($sformatf("%s: %0d RSTs after the abort, one owed", what, rsts));
  if (reopen && rsts > 1) tb_fail($sformatf("%s: %0d RSTs for one abort", what, rsts));

  // outcomes
  if (variant == INC_RTX) begin
    foreach (list[i]) expect_outcome(list[i], OE_OUT_SENT, what);
    if (rtx_seen > 1) tb_fail($sformatf("%s: the lost segment resent %0d times", what, rtx_seen));
    if (rtx_seen > 0) inc_started[variant][path]++;
    else inc_withdrawn[variant][path]++;
    if (rtx_behind) inc_behind[variant][path]++;
  end else if (m.framed) begin
    expected = variant == INC_SPEC_AFTER ? OE_OUT_LATE : OE_OUT_SENT;
    expect_outcome(m, expected, what);
    inc_started[variant][path]++;
    if (m.frame_start == p) inc_behind[variant][path]++;
  end else begin
    expect_outcome(m, OE_OUT_CLOSED, {what, ", message without a frame"});
    inc_withdrawn[variant][path]++;
  end
  $display("%s: B's last beat taken at %0d, close at %0d, %s, A's frame %s, RSTs %0d", what, p - 1,
           close_h, reopen ? $sformatf("open at %0d", open_h) : "no open",
           variant == INC_RTX ? $sformatf("resent %0d times%s", rtx_seen, rtx_behind ? " at p" : "") :
           m.framed ? $sformatf("%0d to %0d, %s", m.frame_start, m.frame_t, outcome_name(m.outcome)) :
           $sformatf("withdrawn, %s", outcome_name(m.outcome)), rsts);

  // the next incarnation gets the whole buffer and ring
  if (!reopen) begin
    sptr_oe_v_set_silent(a, 0);
    iss = $urandom;
    open_one(a, iss, $urandom);
  end else if (rx_base_known[a])
    reg_check(sreg(a, OE_SR_RCV_NXT), 32'hFFFF_FFFF, venue_iss[a] + 1,
              {what, ", RCV_NXT of the new incarnation"});
  incarnation_start(a, iss);
  inc_fill(a, what);
  wait_quiet();
  inc_cases++;
  ok = n_err == errors;
endtask

// Every variant on every path, the close swept from well before A's first beat could be
// offered to just after it. A retransmission is handed over at most SPEC_DELAY + 1 cycles
// before its wire time ends, and a speculative message without its verdict 3 cycles before
// its first beat, which comes a few cycles after p, so those two sweep a shorter range.
task automatic t_incarnation_on_wire();
  int long_offsets[13] = '{-70, -40, -20, -12, -8, -5, -3, -2, -1, 0, 1, 2, 3};
  int short_offsets[14] = '{-20, -12, -8, -5, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6};
  bit ok, all;
  string line;
  all = $test$plusargs("inc_all");
  sess_setup(2);
  reg_wr(OE_REG_ACK_DELAY, 64);
  sptr_oe_v_set_ack_delay(1, 200);
  inc_lag = 8;
  inc_cases = 0;
  inc_open_early = 0;
  ok = 1;
  for (int path = 0; path < INC_PATHS && (ok || all); path++)
    for (int variant = 0; variant < INC_VARIANTS && (ok || all); variant++) begin
      inc_withdrawn[variant][path] = 0;
      inc_started[variant][path] = 0;
      inc_behind[variant][path] = 0;
      if (variant == INC_PLAIN || variant == INC_SPEC_BEFORE) begin
        foreach (long_offsets[i]) if (ok || all) inc_case(0, 1, variant, path, long_offsets[i], ok);
      end else begin
        foreach (short_offsets[i]) if (ok || all) inc_case(0, 1, variant, path, short_offsets[i], ok);
      end
    end
  if (!ok && !all) begin
    $display("incarnation_on_wire: the sweep stops at the first failing case");
    sess_finish("incarnation_on_wire");
    return;
  end

  // what the sweep reached
  for (int path = 0; path < INC_PATHS; path++) begin
    int offsets[int];
    offsets = inc_offsets[path];
    line = "";
    foreach (offsets[o]) line = {line, $sformatf(" %0d", o)};
    $display("incarnation_on_wire, %s: close at%s cycles from p", inc_path_name(path), line);
    for (int variant = 0; variant < INC_VARIANTS; variant++) begin
      $display("incarnation_on_wire, %s, %s: %0d withdrawn, %0d started before CLOSED (%0d right behind B)",
               inc_variant_name(variant), inc_path_name(path), inc_withdrawn[variant][path],
               inc_started[variant][path], inc_behind[variant][path]);
      // a speculative message without its verdict is handed over only 3 cycles before its
      // first beat, so it never starts right behind B
      if (inc_withdrawn[variant][path] == 0 ||
          (variant == INC_SPEC_AFTER ? inc_started[variant][path] : inc_behind[variant][path]) == 0)
        tb_fail($sformatf("%s, %s: the sweep did not both withdraw A's frame and let it start%s",
                          inc_variant_name(variant), inc_path_name(path),
                          variant == INC_SPEC_AFTER ? "" : " right behind B"));
    end
  end
  $display("incarnation_on_wire: %0d cases, %0d opens written before A's frame could start",
           inc_cases, inc_open_early);
  if (inc_open_early == 0) tb_fail("no open was written before A's frame could start");
  sess_finish("incarnation_on_wire");
endtask

// ONE ANSWER FOR AN ACK OWED AT ONCE

localparam ONE_WATCH = 200;      // cycles after the later of the segment and the wire time
localparam ONE_KINDS = 6;

int one_rounds[2][ONE_KINDS];
int one_before[2][ONE_KINDS];    // pure ACK offered by T + 3, so handed over by the frame's T
int one_after[2][ONE_KINDS];     // segment's last beat after T, so owed after the commit
int one_most[2][ONE_KINDS];      // longest delay past the bound's start
int one_failed[2][ONE_KINDS];    // rounds that failed a check

int one_reported;                // failed checks reported one by one, per sweep (4)

task automatic one_fail(int ready, int kind, string what);
  one_failed[ready][kind]++;
  if (one_failed[ready][kind] <= one_reported) tb_fail(what);
endtask

function automatic string one_name(int kind);
  case (kind)
    0: return "ACK beyond snd_nxt";
    1: return "ACK at the end of the frame on the wire";
    2: return "segment beyond rcv_nxt";
    3: return "RST in the window";
    4: return "old segment";
    default: return "FIN sent again";
  endcase
endfunction

// One round: a 200-byte message frame of session s, and a stray segment whose last beat is
// placed target cycles after the frame's first beat. Whether the segment owes an answer is the
// model's drop count where the commit decides it (the ACK at the frame's end), and certain
// otherwise. Every pure ACK of the session offered after the segment's last beat is counted.
task automatic one_round(int ready, int kind, int target, inout longint lag, output int seen,
                         output int length);
  oe_msg m;
  oe_seg g, first;
  int s, stray, offset, rmark, mark, acks, owed;
  int unsigned least0, most0, least1, most1, snd;
  longint start, call, wire_free, bound_from, watch_end;
  string what;
  s = kind == 5 ? 1 : 0;
  case (kind)
    0: begin stray = STRAY_ACK_AHEAD; offset = 1000; end
    1: begin stray = STRAY_ACK_AHEAD; offset = LAUNCH_MSG_BYTES; end
    2: begin stray = STRAY_DATA_AHEAD; offset = 1000; end
    3: begin stray = STRAY_RST_IN_WINDOW; offset = 100; end
    4: begin stray = STRAY_DATA_OLD; offset = 0; end
    default: begin stray = STRAY_FIN_AGAIN; offset = 0; end
  endcase
  seen = 9999;
  length = 0;
  m = new_msg(s, 0, LAUNCH_MSG_BYTES);
  build_beats(m);
  send(m);
  while (rst_n && m.f_acc < 0) @(posedge clk);
  start = m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT;
  while (rst_n && cyc < start + target - lag) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  mark = tx_segs.size();
  call = cyc;
  sptr_oe_m_drops(OE_DROP_SEGMENT, least0, most0);
  sptr_oe_v_send_stray(s, stray, offset, cyc);
  venue_next_frame(s, rmark, 400, one_name(kind), g);
  wait_record(m);
  if (g == null || !m.framed) begin
    one_fail(ready, kind, $sformatf("%s: round at %0d has no segment or no message frame", one_name(kind), target));
    return;
  end
  lag = g.last - call;
  seen = g.last - m.frame_start;
  length = m.frame_t - m.frame_start;
  what = $sformatf("%s, MAC %s, segment's last beat at %0d, frame %0d to T %0d", one_name(kind),
                   ready ? "always ready" : "at MAC_RATE", g.last, m.frame_start, m.frame_t);

  // every frame of the session until the watch ends
  wire_free = m.frame_take + wire_cycles(54 + LAUNCH_MSG_BYTES);
  bound_from = g.last > wire_free ? g.last : wire_free;
  watch_end = bound_from + ONE_WATCH;
  while (rst_n && (cyc < watch_end || mtx_in_frame)) @(posedge clk);
  sptr_oe_m_drops(OE_DROP_SEGMENT, least1, most1);
  owed = (kind != 1 || least1 > least0) ? 1 : (most1 == most0) ? 0 : -1;
  acks = 0;
  first = null;
  for (int i = mark; i < tx_segs.size(); i++) begin
    oe_seg f;
    f = tx_segs[i];
    if (f.session != s || f.offered <= g.last) continue;
    if (f.flags == F_ACK && f.length == 0) begin
      acks++;
      if (first == null) first = f;
      // snd_nxt moves at the message frame's commit, so a pure ACK ahead of that frame
      // carries the frame's own sequence number
      snd = f.offered < m.frame_start ? m.frame_seq : m.frame_seq + LAUNCH_MSG_BYTES;
      if (f.ack != sptr_oe_m_rcv_nxt(s) || f.seq != snd)
        one_fail(ready, kind, $sformatf("%s: pure ACK offered at %0d at sequence %h with ACK %h, snd_nxt %h and rcv_nxt %h",
                          what, f.offered, f.seq, f.ack, snd, sptr_oe_m_rcv_nxt(s)));
    end else if (f.offered != m.frame_start)
      one_fail(ready, kind, $sformatf("%s: frame with flags %h offered at %0d, only an ACK was owed", what,
                        f.flags, f.offered));
  end

  // one answer, in time
  if (acks > 1)
    one_fail(ready, kind, $sformatf("%s: %0d pure ACKs with the same numbers, at %0d and later; one answer is owed",
                      what, acks, first.offered));
  if (owed == 0 && acks > 0)
    one_fail(ready, kind, $sformatf("%s: pure ACK at %0d, the ACK was acceptable when judged", what,
                      first.offered));
  if (owed == 1 && acks == 0 && m.frame_start <= g.last)
    one_fail(ready, kind, $sformatf("%s: no ACK answered the segment", what));
  if (first != null && m.frame_start <= g.last) begin
    if (first.offered - bound_from > one_most[ready][kind])
      one_most[ready][kind] = first.offered - bound_from;
    if (first.offered > bound_from + ACK_AT_ONCE)
      one_fail(ready, kind, $sformatf("%s: pure ACK at %0d, %0d cycles after the later of the segment and the end of the wire time at %0d, bound %0d",
                        what, first.offered, first.offered - bound_from, wire_free, ACK_AT_ONCE));
    if (first.offered <= m.frame_t + 3) one_before[ready][kind]++;
  end
  if (first != null && g.last > m.frame_t) one_after[ready][kind]++;
  one_rounds[ready][kind]++;
  if ($test$plusargs("trace"))
    $display("trace: %s: owed %0d, %0d pure ACKs%s", what, owed, acks,
             first != null ? $sformatf(", first at %0d", first.offered) : "");
  launch_settle(3000, one_name(kind));
endtask

// The ACK at the frame's end is swept only while its last beat comes 8 or more cycles before
// T, where it lies beyond snd_nxt at t + 4 whatever the commit. Closer to T the reference model
// judges it against snd_nxt as it stands at the segment's arrival, not at t + 4.
function automatic int one_last_target(int kind, int frame_length);
  return kind == 1 ? frame_length - 8 : frame_length + LAUNCH_MARGIN;
endfunction

task automatic one_sweep(int ready, int kind);
  bit hit[int];
  int seen, length, frame_length;
  longint lag;
  string list;
  frame_length = -1;
  lag = 8;
  for (int target = -LAUNCH_MARGIN;
       rst_n && (frame_length < 0 || target <= one_last_target(kind, frame_length)); target++) begin
    one_round(ready, kind, target, lag, seen, length);
    if (frame_length < 0) frame_length = length;
    hit[seen] = 1;
  end
  list = "";
  for (int o = -LAUNCH_MARGIN / 2; o <= one_last_target(kind, frame_length) - LAUNCH_MARGIN / 2; o++)
    if (!hit.exists(o)) list = {list, $sformatf(" %0d", o)};
  if (list != "")
    tb_fail($sformatf("%s: the sweep never placed the segment's last beat at%s", one_name(kind),
                      list));
  $display("%s, MAC %s: %0d rounds, %0d failed checks, %0d answered by a pure ACK offered by T + 3, %0d owed after T, longest delay %0d past the later of the segment and the wire time (bound %0d)",
           one_name(kind), ready ? "always ready" : "at MAC_RATE", one_rounds[ready][kind],
           one_failed[ready][kind], one_before[ready][kind], one_after[ready][kind], one_most[ready][kind], ACK_AT_ONCE);
  if (one_failed[ready][kind] > one_reported)
    tb_fail($sformatf("%s, MAC %s: %0d failed checks in %0d rounds, the first %0d reported above",
                      one_name(kind), ready ? "always ready" : "at MAC_RATE",
                      one_failed[ready][kind], one_rounds[ready][kind], one_reported));
  if (one_before[ready][kind] == 0 || (one_after[ready][kind] == 0 && kind != 1))
    tb_fail($sformatf("%s, MAC %s: the sweep did not answer both behind the frame and after its commit",
                      one_name(kind), ready ? "always ready" : "at MAC_RATE"));
endtask

// Session 0 takes the ACKs beyond snd_nxt, the segment beyond rcv_nxt, the RST in the window
// and the old segment; session 1 is in CLOSE_WAIT and takes the FIN sent again. Each sweep
// runs with a MAC that keeps to MAC_RATE and again with one that is always ready.
task automatic t_ack_once();
  if (!$value$plusargs("one_report=%d", one_reported)) one_reported = 4;
  sess_setup(2);
  for (int s = 0; s < 2; s++) sptr_oe_v_set_ack_delay(s, 100);
  sptr_oe_v_send(0, 300, cyc);
  ev_expect(1, OE_EV_PEER_FIN);
  sptr_oe_v_close(1, cyc);
  ev_wait(1, OE_EV_PEER_FIN, 3000, "peer FIN");
  state_check(1, OE_ST_CLOSE_WAIT, "peer FIN in ESTABLISHED");
  wait_quiet();
  for (int ready = 0; ready < 2; ready++) begin
    mac_pace_off = ready;
    for (int kind = 0; kind < ONE_KINDS; kind++) begin
      one_rounds[ready][kind] = 0;
      one_before[ready][kind] = 0;
      one_after[ready][kind] = 0;
      one_most[ready][kind] = 0;
      one_failed[ready][kind] = 0;
      one_sweep(ready, kind);
    end
  end
  mac_pace_off = 0;
  state_check(0, OE_ST_ESTABLISHED, "after the stray segments");
  state_check(1, OE_ST_CLOSE_WAIT, "after the FIN sent again");
  sess_finish("ack_once");
endtask

// ONE ANSWER PER OWED ACK, MORE CASES

localparam MORE_DELAY = 40;          // ACK_DELAY of the delayed part, below the frame's wire time
localparam MORE_RIDE_BYTES = 512;
localparam MORE_VENUE_BYTES = 1;     // one segment, whatever the venue draws
localparam MORE_HOLD_BYTES = 200;
localparam MORE_OTHER_BYTES = 60;    // another session's frame between the held frame and the ACK
localparam MORE_WATCH = 200;

int more_rounds[2];
int more_failed[2];                  // rounds that failed a check, delayed part and held part
int more_ride_hit[int];              // delayed part: frame offset from the segment, plain frames
int more_aborted_acks[3];            // pure ACKs after an aborted frame, by count
int more_one[4];                     // held part: rounds that owe exactly one, by hold less 3
int more_behind[4];                  // ... of them with the pure ACK right behind the held frame
int more_loose;                      // held part: rounds that may owe one or two
int more_reported;

task automatic more_fail(int part, string what);
  more_failed[part]++;
  if (more_failed[part] <= more_reported) tb_fail(what);
endtask

// Pure ACKs of session s in the log from index mark, offered after cycle from
task automatic more_pure_acks(int s, int mark, longint from, output oe_seg list[$]);
  list.delete();
  for (int i = mark; i < tx_segs.size(); i++)
    if (tx_segs[i].session == s && tx_segs[i].flags == F_ACK && tx_segs[i].length == 0 &&
        tx_segs[i].offered > from)
      list.push_back(tx_segs[i]);
endtask

// First venue frame of session s with payload in the log from index from
task automatic more_venue_data(int s, int from, int limit, output oe_seg g);
  longint deadline;
  deadline = cyc + limit;
  g = null;
  while (rst_n && g == null && cyc < deadline) begin
    for (int i = from; i < rx_segs.size() && g == null; i++)
      if (rx_segs[i].session == s && rx_segs[i].length > 0) g = rx_segs[i];
    if (g == null) @(posedge clk);
  end
endtask

// Delayed part. Venue data owes a delayed ACK, and a 512-byte message frame of the session
// starts target cycles after the segment's last beat t. Offered from t + 8 to t + 1 + ACK_DELAY
// it carries the ACK, and its wire time outlasts the deadline, so no pure ACK may follow unless
// the frame is aborted (a speculative message whose verdict comes after its record).
task automatic more_ride_round(int s, int target, bit aborted, inout longint lag, output int offset);
  oe_msg m;
  oe_seg g, frame;
  oe_seg acks[$];
  int rmark, mark;
  longint start, call, watch_end;
  int unsigned rcv_after;
  bit rides;
  string what;
  offset = -9999;
  m = new_msg(s, aborted, MORE_RIDE_BYTES);
  build_beats(m);
  send(m);
  if (aborted) give_verdict(m, 1, VM_AFTER, 4);
  while (rst_n && m.f_acc < 0) @(posedge clk);
  start = m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT;
  while (rst_n && cyc < start - target - lag) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  mark = tx_segs.size();
  call = cyc;
  sptr_oe_v_send(s, MORE_VENUE_BYTES, cyc);
  more_venue_data(s, rmark, 400, g);
  wait_record(m);
  if (g == null || !m.framed) begin
    more_fail(0, $sformatf("delayed ACK, offset %0d: no venue data or no message frame", target));
    return;
  end
  lag = g.last - call;
  offset = m.frame_start - g.last;
  what = $sformatf("delayed ACK, %s frame offered at %0d, %0d cycles after the venue data's last beat at %0d, T %0d",
                   aborted ? "aborted" : "plain", m.frame_start, offset, g.last, m.frame_t);
  watch_end = m.frame_t + MORE_DELAY + MORE_WATCH;
  while (rst_n && (cyc < watch_end || mtx_in_frame)) @(posedge clk);
  rcv_after = sptr_oe_m_rcv_nxt(s);
  frame = null;
  for (int i = mark; i < tx_segs.size(); i++)
    if (tx_segs[i].session == s && tx_segs[i].offered == m.frame_start) frame = tx_segs[i];
  more_pure_acks(s, mark, g.last, acks);
  rides = offset >= 8 && offset <= MORE_DELAY + 1;
  if (!aborted && rides) more_ride_hit[offset] = 1;

  if (frame == null) more_fail(0, {what, ": message frame not in the log"});
  else if (rides && frame.ack != rcv_after)
    more_fail(0, $sformatf("%s: the frame carries ACK %h, rcv_nxt after the data is %h", what,
                           frame.ack, rcv_after));
  if (acks.size() > 1)
    more_fail(0, $sformatf("%s: %0d pure ACKs, at %0d and %0d; one ACK was owed", what,
                           acks.size(), acks[0].offered, acks[1].offered));
  if (!aborted && rides && acks.size() > 0)
    more_fail(0, $sformatf("%s: pure ACK offered at %0d, the ACK rode on the frame", what,
                           acks[0].offered));
  if (!aborted && acks.size() == 0 && frame != null && frame.ack != rcv_after)
    more_fail(0, $sformatf("%s: no frame carried the ACK of the venue data", what));
  foreach (acks[i])
    if (acks[i].ack != rcv_after)
      more_fail(0, $sformatf("%s: pure ACK offered at %0d carries ACK %h, rcv_nxt %h", what,
                             acks[i].offered, acks[i].ack, rcv_after));
  if (aborted) begin
    expect_outcome(m, OE_OUT_LATE, what);
    more_aborted_acks[acks.size() > 2 ? 2 : acks.size()]++;
  end else expect_outcome(m, OE_OUT_SENT, what);
  if ($test$plusargs("trace"))
    $display("trace: %s: %0d pure ACKs%s", what, acks.size(),
             acks.size() > 0 ? $sformatf(", the first at %0d", acks[0].offered) : "");
  more_rounds[0]++;
  launch_settle(3000, "delayed ACK");
endtask

// Held part. A 200-byte message frame of the session is on the wire and the MAC holds its last
// beat hold cycles past its pace. A first segment, whose last beat t1 comes near1 cycles after
// the frame's first beat, owes an ACK, and a second one at t2, near2 cycles from the frame's
// predicted T, owes another. Each is a stray segment, which owes an ACK at once, or one byte of
// in-order venue data, which owes a delayed ACK that rides on any frame offered within
// ACK_DELAY. The first pure ACK answers both when its first beat comes after t2 + 8. Offered
// before t2 + 1 it cannot answer the second, so a second must follow.
localparam MORE_IN_ORDER = -1;      // a segment of one byte of the venue's stream
localparam MORE_HOLD_DELAY = 30;    // ACK_DELAY of the held part, so a delayed ACK falls due near T

function automatic string more_kind_name(int kind);
  return kind == MORE_IN_ORDER ? "in-order byte" : stray_name(kind);
endfunction

task automatic more_segment(int s, int kind);
  if (kind == MORE_IN_ORDER) sptr_oe_v_send(s, 1, cyc);
  else sptr_oe_v_send_stray(s, kind, 1000, cyc);
endtask

// Is ACK number ack right for a frame offered at cycle offered? An in-order byte whose last beat
// came at t counts in rcv_nxt from t + 8 and in no frame offered before t + 1.
function automatic bit more_ack_ok(int unsigned ack, longint offered, int unsigned rcv, oe_seg g1,
                                   int kind1, oe_seg g2, int kind2);
  int unsigned least, most;
  least = rcv;
  most = rcv;
  if (kind1 == MORE_IN_ORDER && offered < g1.last + 8) least--;
  if (kind1 == MORE_IN_ORDER && offered <= g1.last) most--;
  if (kind2 == MORE_IN_ORDER && offered < g2.last + 8) least--;
  if (kind2 == MORE_IN_ORDER && offered <= g2.last) most--;
  return ack - least <= most - least;
endfunction

task automatic more_hold_round(int s, int hold, int near1, int near2, int kind1, int kind2,
                               inout longint lag1, inout longint lag2, input int other = -1);
  oe_msg m, x;
  oe_seg g1, g2;
  oe_seg acks[$];
  int rmark, mark;
  longint start, t_pred, call1, call2, watch_end;
  int unsigned snd, rcv;
  string what;
  mac_last_hold = hold;
  m = new_msg(s, 0, MORE_HOLD_BYTES);
  build_beats(m);
  send(m);
  while (rst_n && m.f_acc < 0) @(posedge clk);
  start = m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT;
  t_pred = start + beat_pace((54 + MORE_HOLD_BYTES + 7) / 8 - 2) + 1;

  // another session's frame right behind it, the frame ahead of the pure ACK
  x = null;
  if (other >= 0) begin
    x = new_msg(other, 0, MORE_OTHER_BYTES);
    build_beats(x);
    send(x);
    start = start + beat_pace((54 + MORE_HOLD_BYTES + 7) / 8 - 1) + hold + 1;
    if (start < m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT + wire_cycles(54 + MORE_HOLD_BYTES))
      start = m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT + wire_cycles(54 + MORE_HOLD_BYTES);
    t_pred = start + beat_pace((54 + MORE_OTHER_BYTES + 7) / 8 - 2) + 1;
    start = m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT;
  end

  // the two segments, the second called once the first has left the venue
  while (rst_n && cyc < start + near1 - lag1) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  mark = tx_segs.size();
  call1 = cyc;
  more_segment(s, kind1);
  @(posedge clk);
  while (rst_n && !s_mac_tvalid) @(posedge clk);
  while (rst_n && cyc < t_pred + near2 - lag2) @(posedge clk);
  @(negedge clk);
  call2 = cyc;
  more_segment(s, kind2);
  venue_next_frame(s, rmark, 400, "held part, first segment", g1);
  g2 = null;
  if (g1 != null) venue_next_frame(s, rmark + 1, 400, "held part, second segment", g2);
  wait_record(m);
  if (x != null) wait_record(x);
  if (g1 == null || g2 == null || !m.framed) begin
    more_fail(1, "held part: a segment or the message frame is missing");
    mac_last_hold = 0;
    return;
  end
  lag1 = g1.last - call1;
  lag2 = g2.last - call2;
  what = $sformatf("held last beat, hold %0d, frame %0d to T %0d%s, %s at %0d and %s at %0d",
                   hold, m.frame_start, m.frame_t,
                   x != null && x.framed ? $sformatf(", session %0d's frame %0d to T %0d", other,
                                                     x.frame_start, x.frame_t) : "",
                   more_kind_name(kind1), g1.last, more_kind_name(kind2), g2.last);
  watch_end = (g2.last > m.frame_t ? g2.last : m.frame_t) + 8 + MORE_HOLD_DELAY + MORE_WATCH;
  while (rst_n && (cyc < watch_end || mtx_in_frame)) @(posedge clk);
  mac_last_hold = 0;
  more_pure_acks(s, mark, g1.last, acks);
  rcv = sptr_oe_m_rcv_nxt(s);

  // which answers are owed
  if (m.frame_start > g1.last) begin
    if ($test$plusargs("trace")) $display("trace: %s: the frame started after the first segment", what);
  end else if (acks.size() == 0) begin
    more_fail(1, {what, ": no pure ACK"});
  end else if (acks[0].offered > g2.last + 8) begin
    more_one[hold - 3]++;
    if (acks[0].offered <= (x != null ? x.frame_t : m.frame_t) + hold + 2) more_behind[hold - 3]++;
    if (acks.size() != 1)
      more_fail(1, $sformatf("%s: %0d pure ACKs, at %0d and %0d; the first came after both ACKs were owed",
                             what, acks.size(), acks[0].offered, acks[1].offered));
  end else if (acks[0].offered <= g2.last) begin
    if (acks.size() != 2)
      more_fail(1, $sformatf("%s: %0d pure ACKs, the first at %0d before the second segment, so two were owed",
                             what, acks.size(), acks[0].offered));
  end else begin
    more_loose++;
    if (acks.size() > 2)
      more_fail(1, $sformatf("%s: %0d pure ACKs, at most two owed", what, acks.size()));
  end

  // the numbers of each
  foreach (acks[i]) begin
    snd = acks[i].offered < m.frame_start ? m.frame_seq : m.frame_seq + MORE_HOLD_BYTES;
    if (!more_ack_ok(acks[i].ack, acks[i].offered, rcv, g1, kind1, g2, kind2) ||
        acks[i].seq != snd)
      more_fail(1, $sformatf("%s: pure ACK offered at %0d at sequence %h with ACK %h, snd_nxt %h and rcv_nxt %h at the end",
                             what, acks[i].offered, acks[i].seq, acks[i].ack, snd, rcv));
  end
  if ($test$plusargs("trace"))
    $display("trace: %s: %0d pure ACKs%s", what, acks.size(),
             acks.size() > 0 ? $sformatf(", the first at %0d", acks[0].offered) : "");
  expect_outcome(m, OE_OUT_SENT, what);
  if (x != null) expect_outcome(x, OE_OUT_SENT, what);
  more_rounds[1]++;
  launch_settle(3000, "held last beat");
endtask

bit more_sts_follow;

// Status records wait while a frame is on m_mac, so that the model sees a frame whose last beat
// the MAC holds before the record that its T writes.
task automatic more_sts_gate();
  while (more_sts_follow && rst_n) begin
    @(negedge clk);
    sts_mode = mtx_in_frame ? BP_HOLD : BP_READY;
  end
  sts_mode = BP_READY;
endtask

task automatic t_ack_once_more();
  longint lag, lag1, lag2, hold_t;
  int offset;
  string list;
  if (!$value$plusargs("more_report=%d", more_reported)) more_reported = 6;
  sess_setup(2);
  for (int s = 0; s < 2; s++) sptr_oe_v_set_ack_delay(s, 100);
  foreach (more_rounds[i]) begin
    more_rounds[i] = 0;
    more_failed[i] = 0;
  end

  // delayed ACK riding on a frame still on the wire at its deadline
  reg_wr(OE_REG_ACK_DELAY, MORE_DELAY);
  lag = 12;
  for (int target = 2; target <= MORE_DELAY + 12 && rst_n; target++)
    for (int tries = 0; tries < 4 && rst_n; tries++) begin
      more_ride_round(0, target, 0, lag, offset);
      if (offset == target) break;
    end
  for (int target = 2; target <= MORE_DELAY + 12 && rst_n; target += 3)
    more_ride_round(0, target, 1, lag, offset);
  list = "";
  for (int o = 8; o <= MORE_DELAY + 1; o++) if (!more_ride_hit.exists(o)) list = {list, $sformatf(" %0d", o)};
  if (list != "") tb_fail({"delayed ACK: the sweep never offered the frame at", list, " cycles after the data"});
  $display("delayed ACK: %0d rounds, %0d failed; after an aborted frame %0d rounds had no pure ACK and %0d one",
           more_rounds[0], more_failed[0], more_aborted_acks[0], more_aborted_acks[1]);

  // last beat held, a pure ACK behind it, and a second ACK owed before its first beat
  reg_wr(OE_REG_ACK_DELAY, MORE_HOLD_DELAY);
  more_sts_follow = 1;
  fork
    more_sts_gate();
  join_none
  lag1 = 10;
  lag2 = 10;
  hold_t = beat_pace((54 + MORE_HOLD_BYTES + 7) / 8 - 2) + 1;
  for (int hold = 3; hold <= 6; hold++)
    for (int near1 = 2; near1 <= hold_t + hold; near1 += 3)
      for (int near2 = near1 + 8 - hold_t; near2 <= hold - 4 && rst_n; near2 += 2) begin
        int kinds[3] = '{STRAY_ACK_AHEAD, STRAY_DATA_AHEAD, MORE_IN_ORDER};
        more_hold_round(0, hold, near1, near2, kinds[(near1 / 3) % 3], kinds[(near2 + 30) % 3],
                        lag1, lag2);
      end
  for (int hold = 3; hold <= 6; hold++)
    for (int near1 = 2; near1 <= hold_t; near1 += 6)
      for (int near2 = -16; near2 <= hold - 4 && rst_n; near2++) begin
        int kinds[3] = '{STRAY_ACK_AHEAD, STRAY_DATA_AHEAD, MORE_IN_ORDER};
        more_hold_round(0, hold, near1, near2, kinds[(near1 / 6) % 2], kinds[(near2 + 30) % 3],
                        lag1, lag2, 1);
      end
  more_sts_follow = 0;
  for (int hold = 3; hold <= 6; hold++) begin
    $display("held last beat, hold %0d: %0d rounds owed exactly one pure ACK, %0d of them with it right behind the held frame",
             hold, more_one[hold - 3], more_behind[hold - 3]);
    if (more_behind[hold - 3] == 0)
      tb_fail($sformatf("held last beat, hold %0d: no round had a pure ACK right behind the frame that answered both ACKs",
                        hold));
  end
  $display("held last beat: %0d rounds, %0d failed, %0d might owe one or two",
           more_rounds[1], more_failed[1], more_loose);
  foreach (more_failed[i])
    if (more_failed[i] > more_reported)
      tb_fail($sformatf("%s: %0d failed rounds, the first %0d reported above",
                        i == 0 ? "delayed ACK" : "held last beat", more_failed[i], more_reported));
  state_check(0, OE_ST_ESTABLISHED, "after the stray segments");
  sess_finish("ack_once_more");
endtask

// A WITHDRAWN FRAME GIVES ITS WIRE TIME BACK

localparam WD_BYTES = 512;        // the frame on the wire and the frame withdrawn behind it
localparam WD_SPEC_BYTES = 24;    // speculative message waiting behind them, send verdict known
localparam WD_HOST_BYTES = 120;
localparam WD_ON_WIRE = 0;        // sessions by part
localparam WD_ABORTED = 1;
localparam WD_OWES_ACK = 2;
localparam WD_SPEC = 3;
localparam WD_LEAD = 14;          // CLOSED by c + 8, the withdrawn message's hold and a hand-over

int     wd_rounds;
int     wd_after_free;            // aborts written after the message was free to leave
longint wd_late_most;             // longest first beat past the cycle the MAC could take it
int     wd_failed;
int     wd_orders[string];        // rounds by the order of D (D), the RST (R), the ACK (A), host (H)

// One round. B's 512-byte frame is on the wire, and A's 512-byte plain message queues behind
// it, then D's speculative message with its send verdict. C owes a duplicate ACK and an s_host
// frame is whole before B's frame ends. A is aborted offset cycles from the cycle its last beat
// was accepted. The frames left then go back to back from the end of B's wire time, in launch
// order: D's message, A's RST, C's ACK and the host frame.
task automatic wd_round(int offset, output longint abort_at, output longint end_at);
  oe_msg b, a, d;
  oe_seg g, rst;
  longint wire_end, at, abort_h, deadline;
  int unsigned snd_old, rcv_old;
  int mark, flog_mark, index, errors, host_before;
  bit seen_d, seen_rst, seen_ack;
  string what, order;

  errors = n_err;
  abort_at = 0;
  end_at = 0;
  wait_mac_idle(4);
  mark = tx_segs.size();
  flog_mark = flog_cls.size();
  host_before = host_tx_frames;
  snd_old = frame_seq_next[WD_ABORTED];
  rcv_old = sptr_oe_m_rcv_nxt(WD_ABORTED);

  b = new_msg(WD_ON_WIRE, 0, WD_BYTES);
  build_beats(b);
  send(b);
  a = new_msg(WD_ABORTED, 0, WD_BYTES);
  build_beats(a);
  send(a);
  d = new_msg(WD_SPEC, 1, WD_SPEC_BYTES);
  build_beats(d);
  send(d);
  give_verdict(d, 1, VM_NOW, 0);

  // B on the wire, the host frame and C's segment behind it
  deadline = cyc + 2000;
  while (rst_n && !(b.e_acc >= 0 && frame_of_session_on(WD_ON_WIRE, b.e_acc, WD_BYTES)) &&
         cyc < deadline)
    @(posedge clk);
  if (!frame_of_session_on(WD_ON_WIRE, b.e_acc, WD_BYTES)) begin
    tb_fail($sformatf("withdraw_wire at %0d: B's frame did not start", offset));
    return;
  end
  wire_end = mtx_first_take + wire_cycles(54 + WD_BYTES);
  shost_send(host_tx_frame(WD_HOST_BYTES));
  repeat (4) @(posedge clk);
  @(negedge clk);
  sptr_oe_v_send_stray(WD_OWES_ACK, STRAY_DATA_AHEAD, 1000, cyc);

  // A aborted, its last beat predicted from its first, since its beats follow without a gap
  while (rst_n && a.f_acc < 0) @(posedge clk);
  at = a.f_acc + a.beat_data.size() - 1 + offset;
  if (at + WD_LEAD > wire_end) begin
    tb_fail($sformatf("withdraw_wire: the abort at %0d falls within %0d cycles of the end of B's wire time at %0d",
                      at, WD_LEAD, wire_end));
    return;
  end
  sess_known[WD_ABORTED] = 0;
  sptr_oe_v_set_silent(WD_ABORTED, 1);
  ev_expect(WD_ABORTED, OE_EV_ABORTED);
  write_at(sreg(WD_ABORTED, OE_SR_COMMAND), OE_CMD_ABORT, at, abort_h);
  sess_reset_seen(WD_ABORTED);
  while (rst_n && a.e_acc < 0) @(posedge clk);
  abort_at = abort_h - a.e_acc;
  what = $sformatf("withdraw_wire, abort %0d cycles after A's last beat (at %0d, B's wire time ends at %0d)",
                   abort_at, abort_h, wire_end);
  if (abort_h + WD_LEAD > wire_end) begin
    tb_fail($sformatf("%s: the write was taken too late", what));
    return;
  end
  if (abort_h > a.e_acc + OE_PLAIN_LAT) wd_after_free++;

  // the frames left
  wait_records();
  tx_wait(WD_ABORTED, F_RST, mark, 3000, {what, ", RST of the abort"}, rst, index);
  deadline = cyc + 3000;
  while (rst_n && host_tx_frames == host_before && cyc < deadline) @(posedge clk);
  ev_wait(WD_ABORTED, OE_EV_ABORTED, 4000, what);
  repeat (40) @(posedge clk);
  flog_index();

  expect_outcome(b, OE_OUT_SENT, {what, ", B"});
  expect_outcome(a, OE_OUT_CLOSED, {what, ", A"});
  expect_outcome(d, OE_OUT_SENT, {what, ", D"});
  if (a.framed) tb_fail($sformatf("%s: A's frame offered at %0d", what, a.frame_start));
  if (rst != null && (rst.seq != snd_old || rst.ack != rcv_old))
    tb_fail($sformatf("%s: RST at sequence %h with ACK %h, snd_nxt %h and rcv_nxt %h", what,
                      rst.seq, rst.ack, snd_old, rcv_old));

  // back to back from the end of B's wire time. Which goes first depends on whether A was
  // still queued, but the RST goes before the ACK (lowest session first) and the host frame last.
  order = "";
  seen_d = 0;
  seen_rst = 0;
  seen_ack = 0;
  for (int i = flog_mark; i < flog_cls.size() && order.len() < 4; i++) begin
    string name;
    longint can;
    name = flog_name(i);
    if (flog_offer[i] <= b.frame_start) continue;
    if (flog_msg.exists(i) && flog_msg[i] == d && !seen_d) begin
      seen_d = 1;
      order = {order, "D"};
    end else if (flog_seg.exists(i) && flog_seg[i].session == WD_ABORTED &&
                 flog_seg[i].flags == F_RST && !seen_rst) begin
      seen_rst = 1;
      order = {order, "R"};
    end else if (flog_seg.exists(i) && flog_seg[i].session == WD_OWES_ACK &&
                 flog_seg[i].flags == F_ACK && !seen_ack && seen_rst) begin
      seen_ack = 1;
      order = {order, "A"};
    end else if (flog_cls[i] == TX_OTHER && order.len() == 3) begin
      order = {order, "H"};
    end else begin
      tb_fail($sformatf("%s: %s after the frames %s", what, name, order));
      wd_failed++;
      break;
    end
    can = order.len() == 1 ? wire_end : flog_free[i-1];
    if (flog_offer[i] - can > wd_late_most) wd_late_most = flog_offer[i] - can;
    if (flog_offer[i] > can) begin
      tb_fail($sformatf("%s: %s %0d cycles after the MAC could take it at %0d",
                        what, name, flog_offer[i] - can, can));
      wd_failed++;
    end
    end_at = flog_offer[i];
  end
  if (order.len() < 4) tb_fail($sformatf("%s: only %0d of the 4 waiting frames seen", what, order.len()));
  wd_orders[order]++;

  // A took no identification
  for (int i = mark + 1; i < tx_segs.size(); i++)
    if (tx_segs[i].ip_id != ((tx_segs[i-1].ip_id + 1) & 16'hFFFF))
      tb_fail($sformatf("%s: frame of session %0d offered at %0d has identification %0d, the frame before %0d",
                        what, tx_segs[i].session, tx_segs[i].offered, tx_segs[i].ip_id,
                        tx_segs[i-1].ip_id));
  if ($test$plusargs("trace"))
    $display("trace: %s: B from %0d, frames after it %s, the last at %0d", what, b.frame_start,
             order, end_at);

  // A again, for the next round
  wait_quiet();
  sptr_oe_v_set_silent(WD_ABORTED, 0);
  open_one(WD_ABORTED, $urandom, $urandom);
  incarnation_start(WD_ABORTED, sess_iss[WD_ABORTED]);
  if (n_err == errors) wd_rounds++;
endtask

// The abort swept from 8 cycles before A's last beat is accepted, while A is queued, to
// WD_LEAD cycles before the end of B's wire time, while A's frame waits in the framer.
task automatic t_withdraw_wire();
  longint abort_at, end_at;
  int last_offset;
  sess_setup(4);
  reg_wr(OE_REG_ACK_DELAY, 200);
  flog_run = 1;
  fork
    frame_log_monitor();
  join_none
  wd_rounds = 0;
  wd_after_free = 0;
  wd_late_most = 0;
  wd_failed = 0;
  // B's wire time ends about 31 cycles after A's last beat at the default rate
  last_offset = wire_cycles(54 + WD_BYTES) - (WD_BYTES / 8) + OE_PLAIN_LAT - WD_LEAD - 4;
  for (int offset = -8; offset <= last_offset && rst_n; offset++) begin
    wd_round(offset, abort_at, end_at);
  end
  flog_run = 0;
  $display("withdraw_wire: %0d of %0d rounds passed, %0d aborts after A was free to leave, a waiting frame offered at most %0d cycles after the MAC could take it",
           wd_rounds, last_offset + 9, wd_after_free, wd_late_most);
  foreach (wd_orders[o]) $display("withdraw_wire: order %s in %0d rounds", o, wd_orders[o]);
  if (wd_after_free == 0) tb_fail("withdraw_wire: no abort came after A was free to leave");
  sess_finish("withdraw_wire");
endtask

task automatic run_incarnation(input string name, output bit found);
  found = 1;
  case (name)
    "incarnation_on_wire": t_incarnation_on_wire();
    "ack_once": t_ack_once();
    "withdraw_wire": t_withdraw_wire();
    "ack_once_more": t_ack_once_more();
    default: found = 0;
  endcase
endtask
