// RETRANSMISSIONS RACING THE VENUE'S ACK

localparam RACE_RTO = 1200;            // ticks of one cycle, RTO_INIT, RTO_MIN and RTO_MAX alike
localparam RACE_HOLD = 1_000_000;      // venue ACK delay that holds its ACKs until asked
localparam RACE_COUNTS = 9;            // an ACK counts at a hand-over from t + 9
localparam RACE_PROBE_BYTES = 512;
localparam RACE_FILL_BYTES = 512;
localparam RACE_SPAN_LOW = -16;        // ACK offsets from the hand-over the sweeps aim at
localparam RACE_SPAN_HIGH = 4;
localparam RACE_ROUNDS = 44;           // rounds per kind of round, at most
localparam RACE_RUN_LOW = -14;         // ACK offsets from a run's last record that must be hit
localparam RACE_RUN_HIGH = 2;
localparam RACE_IMP_REORDER = 2;

localparam RACE_IDLE = 0;              // nothing else on the wire
localparam RACE_BUSY = 1;              // message frames of other sessions around the hand-over
localparam RACE_HELD = 2;              // a run of messages refused at intake holds the choice
localparam RACE_FAST = 3;              // fast retransmission, the choice held after the ACK
localparam RACE_KINDS = 4;

int     race_lag;                      // cycles from the venue call to the ACK's last beat
longint race_est[RACE_KINDS];          // hand-over after the nominal due cycle, last seen
int     race_rounds[RACE_KINDS];
int     race_before[RACE_KINDS];       // rounds with the ACK surely counted at the hand-over
int     race_resent[RACE_KINDS];       // rounds that resent the acknowledged segment
int     race_probes;                   // space probes judged against the rule without a resend
bit     race_hit[RACE_KINDS][int];     // ACK last beat minus the pinned hand-over
bit     race_run_hit[RACE_KINDS][int]; // ACK last beat minus the run's last record
int     race_violations;
string  race_kind_names[RACE_KINDS] = '{"idle", "busy", "held", "fast"};

// Frame of the log whose first beat was offered at cycle offered
function automatic int flog_at(longint offered);
  foreach (flog_offer[i]) if (flog_offer[i] == offered) return i;
  return -1;
endfunction

// Last beat of the frame of the log at index j, from the session frames
function automatic longint flog_last(int j);
  foreach (tx_segs[i]) if (tx_segs[i].offered == flog_offer[j]) return tx_segs[i].last;
  return flog_offer[j] + (flog_bytes[j] + 7) / 8 * 2;
endfunction

// Bounds of the hand-over of the frame at index j of the log. It is 3 cycles before the first
// beat, or earlier while the frame before is on the wire, which it is from its own first beat
// on. When the first beat came 3 or more cycles after the MAC could take it and after the frame
// before ended, nothing was on the wire and the hand-over is exact (pinned).
task automatic handover_bounds(int j, output longint early, output longint late,
                               output bit pinned);
  late = flog_offer[j] - 3;
  early = late;
  pinned = 1;
  if (j <= 0) return;
  if (flog_offer[j] >= flog_free[j-1] + 3 && flog_offer[j] >= flog_last(j - 1) + 4) return;
  pinned = 0;
  if (flog_offer[j-1] < early) early = flog_offer[j-1];
endtask

// The venue of session s sends a pure ACK of what it holds, its last beat aimed at target
task automatic race_ack(int s, longint target, output oe_seg g);
  int rmark;
  longint call;
  while (rst_n && cyc < target - race_lag) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  call = cyc;
  sptr_oe_v_set_rcv_window(s, venue_window[s], cyc);
  venue_next_frame(s, rmark, 400, "venue ACK", g);
  if (g != null) race_lag = g.last - call;
endtask

// The venue of session s acknowledges everything, asked every 100 cycles, and the wire falls
// quiet with no walk of the session left
task automatic race_settle(int s, string what);
  longint limit;
  wait_records();
  limit = cyc + 30000;
  while (rst_n && cyc < limit &&
         (sptr_oe_v_rx_length(s) != sent_bytes(s) || venue_ack[s] != sent_seq_next[s])) begin
    @(negedge clk);
    sptr_oe_v_set_rcv_window(s, venue_window[s], cyc);
    repeat (100) @(posedge clk);
  end
  if (cyc >= limit) tb_fail($sformatf("%s: session %0d not settled", what, s));
  while (rst_n && (mtx_in_frame || m_mac_tvalid || rxd_n != 0)) @(posedge clk);
  repeat (64) @(posedge clk);
endtask

// Plain message of session s, not waited for
function automatic oe_msg race_msg(int s, int length);
  oe_msg m;
  m = new_msg(s, 0, length);
  build_beats(m);
  msgs.push_back(m);
  return m;
endfunction

// A run of one-beat messages on a closed session. Each resolves with STATE at the head of the
// launch queue and holds the choice of the next frame, so no frame is handed over meanwhile.
oe_msg race_run_msgs[$];

task automatic race_run(int count);
  race_run_msgs.delete();
  for (int i = 0; i < count; i++) race_run_msgs.push_back(race_msg(SESSIONS - 1, 8));
endtask

// Cycle of the run's last record, or -1
function automatic longint race_run_end();
  longint last;
  last = -1;
  foreach (race_run_msgs[i])
    if (race_run_msgs[i].has_rec && race_run_msgs[i].rec_cyc > last) last = race_run_msgs[i].rec_cyc;
  return last;
endfunction

// Judges the resends of message m after the venue's ACK of it at t. A resend of m whose
// hand-over was at t + 9 or later breaks the rule. The first resend after the expiry must be m
// whenever it was offered by t, because m was then the oldest segment unacknowledged. Returns
// the first walk frame's index in the log, or -1.
task automatic race_judge(int kind, oe_msg m, longint t, longint from, string what,
                          output int first, output bit resent);
  first = -1;
  resent = 0;
  foreach (tx_segs[i]) begin
    longint early, late;
    bit pinned;
    int j;
    oe_seg g;
    g = tx_segs[i];
    if (g.session != m.session || g.cls != TX_RETRANSMIT || g.offered < from) continue;
    j = flog_at(g.offered);
    if (j < 0) begin
      tb_fail($sformatf("%s: resend offered at %0d missing from the frame log", what, g.offered));
      continue;
    end
    if (first < 0) begin
      first = j;
      if (g.seq != m.frame_seq && g.offered <= t)
        tb_fail($sformatf("%s: first resend at %h offered at %0d, before the ACK's last beat at %0d, while the segment at %h was the oldest unacknowledged",
                          what, g.seq, g.offered, t, m.frame_seq));
    end
    if (g.seq != m.frame_seq) continue;
    resent = 1;
    handover_bounds(j, early, late, pinned);
    if (t + RACE_COUNTS <= early) begin
      race_violations++;
      tb_fail($sformatf("%s: segment at %h acknowledged by the ACK whose last beat came at %0d resent with its first beat at %0d; its hand-over was at %0d at the earliest (%s), so the ACK counted from %0d",
                        what, m.frame_seq, t, g.offered, early,
                        pinned ? "nothing on the wire" :
                        $sformatf("the frame ahead offered at %0d", flog_offer[j-1]),
                        t + RACE_COUNTS));
    end
  end
endtask

bit     race_side_done;

// A frame started since cycle from, on the wire or done. The probe is sent only without one,
// because a resend allowed by the rule keeps the segment's space until its last beat, and on
// an idle or held wire such a resend starts by t + 11.
function automatic bit race_resend_since(longint from);
  if (mtx_in_frame && mtx_first_offer >= from) return 1;
  foreach (tx_segs[i])
    if (tx_segs[i].session == 0 && tx_segs[i].cls == TX_RETRANSMIT && tx_segs[i].offered >= from)
      return 1;
  return 0;
endfunction
longint race_ahead;                    // first beat of the busy round's frame ahead, as planned

// What holds the walk's hand-over back: a message frame of session 1 or 2 whose first beat is
// planned 40 cycles after the due cycle, past the latest cycle at which the expiry is taken,
// or a run of refused messages from 10 cycles before the due cycle
task automatic race_side(int kind, longint due);
  race_side_done = 0;
  if (kind == RACE_BUSY) begin
    int length;
    length = 120 + (race_rounds[kind] * 37) % 280;
    race_ahead = due + 40;
    while (rst_n && cyc < race_ahead - (length + 7) / 8 - OE_PLAIN_LAT - 1) @(posedge clk);
    void'(race_msg(1 + race_rounds[kind] % 2, length));
  end
  if (kind == RACE_HELD) begin
    while (rst_n && cyc < due - 10) @(posedge clk);
    race_run(SESSIONS + 32);
  end
  race_side_done = 1;
endtask

// One round on session 0. Message m starts the timer and reaches the venue, and fillers behind
// it are lost, so that the expiry walks and the send buffer is full but for one probe of 512
// bytes. The venue's ACK of m alone is aimed at offset cycles from the walk's expected
// hand-over. At t + 8 + 2^SESS_AW + 8 the probe arrives when nothing has been resent: it fits
// only once m's space is free, and it must fit when the rule kept m from being resent.
task automatic race_walk_round(int kind, int offset);
  oe_msg m, probe, fill[$];
  oe_seg ack;
  int fill_words, first, n_fill;
  longint due, t, early, late, from, probe_at;
  bit pinned, resent, walked;
  string what;

  m = race_msg(0, kind == RACE_BUSY ? 40 : 200);
  while (rst_n && !m.framed) @(posedge clk);
  fill_words = (1 << SBUF_AW) - RACE_PROBE_BYTES / 16;
  n_fill = (fill_words + RACE_FILL_BYTES / 16 - 1) / (RACE_FILL_BYTES / 16);
  sptr_oe_v_drop_next(0, 0, n_fill);
  for (int i = 0; i < n_fill; i++) begin
    int words;
    words = fill_words - i * (RACE_FILL_BYTES / 16);
    if (words > RACE_FILL_BYTES / 16) words = RACE_FILL_BYTES / 16;
    fill.push_back(race_msg(0, 16 * words));
  end
  wait_records();
  due = m.frame_t + RACE_RTO;
  from = due - 16;
  what = $sformatf("%s round %0d, ACK aimed %0d cycles from the hand-over",
                   race_kind_names[kind], race_rounds[kind], offset);
  race_run_msgs.delete();
  race_ahead = due + 40;
  fork
    race_side(kind, due);
  join_none

  // the ACK, then the probe
  race_ack(0, kind == RACE_BUSY ? race_ahead + 2 * offset : due + race_est[kind] + offset, ack);
  if (ack == null) return;
  t = ack.last;
  probe_at = t + 8 + SESSIONS + 8;
  while (rst_n && cyc < probe_at - 1) @(posedge clk);
  probe = null;
  if (kind != RACE_BUSY && !race_resend_since(from)) begin
    probe = race_msg(0, RACE_PROBE_BYTES);
    while (rst_n && probe.f_acc < 0) @(posedge clk);
  end
  while (rst_n && !race_side_done) @(posedge clk);
  race_settle(0, what);

  // the rule at every resend
  race_judge(kind, m, t, from, $sformatf("%s, ACK at %0d", what, t), first, resent);
  race_rounds[kind]++;
  if (resent) race_resent[kind]++;
  foreach (fill[i])
    if (fill[i].outcome != OE_OUT_SENT)
      tb_fail($sformatf("%s: filler %0d %s", what, i, outcome_name(fill[i].outcome)));
  if (first < 0) begin
    if ($test$plusargs("trace")) $display("trace: race %s: no walk frame", what);
    return;
  end

  // only a walk of the first expiry meets the ACK; a later one follows the restarted timer
  handover_bounds(first, early, late, pinned);
  walked = flog_offer[first] < t + RACE_RTO - 64;
  if (kind == RACE_HELD && race_run_end() >= 0) begin
    race_est[kind] = race_run_end() - due;
    if (walked) race_run_hit[kind][t - race_run_end()] = 1;
  end else if (walked) race_est[kind] = late - due;
  if (kind == RACE_BUSY && walked && !pinned) race_run_hit[kind][t - early] = 1;
  if (pinned && walked) race_hit[kind][t - late] = 1;
  if (t + RACE_COUNTS <= early && walked) begin
    race_before[kind]++;

    // space of a segment that the rule keeps from being resent
    if (probe != null && !resent && probe.f_acc >= probe_at) race_probes++;
    if (probe != null && probe.f_acc >= probe_at && probe.outcome == OE_OUT_SPACE)
      tb_fail($sformatf("%s: probe of %0d bytes refused with SPACE at %0d; the segment at %h acknowledged at %0d, whose hand-over could come no earlier than %0d, must be free by %0d",
                        what, RACE_PROBE_BYTES, probe.f_acc, m.frame_seq, t, early, probe_at));
  end
  if ($test$plusargs("trace"))
    $display("trace: race %s: ACK at %0d, run ends %0d, first walk frame offered at %0d, hand-over %0d to %0d%s, resent %0d, probe %s at %0d",
             what, t, race_run_end(), flog_offer[first], early, late, pinned ? " (pinned)" : "",
             resent, probe == null ? "not sent" : outcome_name(probe.outcome),
             probe == null ? -1 : probe.f_acc);

  // the ring returns the space of every message of the round in order
  repeat ((n_fill + 3) * (SESSIONS + 8)) @(posedge clk);
endtask

// One fast retransmission round. Message m reaches the venue only behind the next frame of
// session 0, because the venue holds it back. A 512-byte message m2 of the session follows,
// and while its frame is on the wire three window updates of the venue arrive, duplicate ACKs
// that owe a fast retransmission of m. With SPEC_DELAY at 8 the retransmission cannot be handed
// over while m2 is on the wire. m2 lets m through to the venue, whose ACK of both follows m2's
// last beat, and a run of run messages refused at intake, queued behind m2, holds the hand-over
// back from m2's resolution, so that the ACK comes before or after it.
task automatic race_fast_round(int run, int shift);
  oe_msg m, m2;
  oe_seg ack;
  int rmark, first, built;
  longint from, t, early, late, deadline;
  bit pinned, resent;
  string what;
  what = $sformatf("fast round, run of %0d, ACK held %0d cycles", run, shift);

  sptr_oe_v_set_impair(0, 0, RACE_IMP_REORDER, 100);
  m = race_msg(0, 60);
  while (rst_n && !m.framed) @(posedge clk);
  sptr_oe_v_set_impair(0, 0, RACE_IMP_REORDER, 0);
  repeat (16) @(posedge clk);
  from = cyc;

  // m2 and the run, then the duplicate ACKs while m2 is on the wire
  m2 = race_msg(0, 512);
  race_run(run);
  while (rst_n && !(m2.complete && mtx_in_frame)) @(posedge clk);
  repeat (4) @(posedge clk);
  rmark = rx_segs.size();
  for (int i = 0; i < 3; i++) begin
    @(negedge clk);
    built = sptr_oe_v_count(0, VC_SEGMENTS_OUT);
    sptr_oe_v_set_rcv_window(0, venue_window[0], cyc);
    while (rst_n && sptr_oe_v_count(0, VC_SEGMENTS_OUT) == built) @(negedge clk);
  end
  deadline = cyc + 200;
  while (rst_n && cyc < deadline && rx_segs.size() < rmark + 3) @(negedge clk);
  foreach (rx_segs[i])
    if (i >= rmark && (rx_segs[i].session != 0 || rx_segs[i].ack != m.frame_seq))
      tb_fail($sformatf("%s: venue frame at %0d is not a duplicate ACK of %h", what,
                        rx_segs[i].last, m.frame_seq));

  // the venue's ACK of m and m2, held back for shift cycles after m2's last beat
  rxd_enable = 0;
  rmark = rx_segs.size();
  while (rst_n && !m2.framed) @(posedge clk);
  repeat (shift) @(posedge clk);
  @(negedge clk);
  rxd_enable = 1;
  venue_next_frame(0, rmark, 400, "venue ACK", ack);
  wait_records();
  if (ack == null) return;
  t = ack.last;
  if (ack.ack != m2.frame_seq + m2.payload.size())
    tb_fail($sformatf("%s: venue ACK %h at %0d, expected %h", what, ack.ack, t,
                      m2.frame_seq + m2.payload.size()));
  race_settle(0, what);
  race_judge(RACE_FAST, m, t, from, $sformatf("%s, ACK at %0d", what, t), first, resent);
  race_rounds[RACE_FAST]++;
  if (resent) race_resent[RACE_FAST]++;
  if (race_run_end() >= 0) race_run_hit[RACE_FAST][t - race_run_end()] = 1;

  // the hand-over cannot come before the run's last record
  if (race_run_end() >= 0 && t + RACE_COUNTS <= race_run_end() - 2) race_before[RACE_FAST]++;
  if (first < 0) begin
    if ($test$plusargs("trace"))
      $display("trace: race %s: ACK at %0d, run ends %0d, no resend", what, t, race_run_end());
    return;
  end
  handover_bounds(first, early, late, pinned);
  if (pinned) race_hit[RACE_FAST][t - late] = 1;
  if ($test$plusargs("trace"))
    $display("trace: race %s: ACK at %0d, run ends %0d, first resend offered at %0d, hand-over %0d to %0d%s, resent %0d",
             what, t, race_run_end(), flog_offer[first], early, late, pinned ? " (pinned)" : "",
             resent);
endtask

// Offsets of a kind that its pinned rounds never reached, over the range judged
function automatic string race_missing(int kind, int low, int high);
  string list;
  list = "";
  for (int d = low; d <= high; d++)
    if (!race_run_hit[kind].exists(d)) list = {list, $sformatf(" %0d", d)};
  return list;
endfunction

task automatic t_rtx_ack_race();
  string line;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  tm_rto_init = RACE_RTO;
  tm_rto_min = RACE_RTO;
  tm_rto_max = RACE_RTO;
  tm_retry_max = 15;
  tm_time_wait = 50;
  reg_wr(OE_REG_PRESCALE, 0);
  reg_wr(OE_REG_RTO_INIT, RACE_RTO);
  reg_wr(OE_REG_RTO_MIN, RACE_RTO);
  reg_wr(OE_REG_RTO_MAX, RACE_RTO);
  reg_wr(OE_REG_RETRY_MAX, 15);
  reg_wr(OE_REG_TIME_WAIT, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(3);
  ev_drain("after the open");
  sptr_oe_v_set_ack_delay(0, RACE_HOLD);
  race_lag = 8;
  race_violations = 0;
  foreach (race_est[k]) race_est[k] = SESSIONS + 12;
  race_est[RACE_BUSY] = 60;
  race_est[RACE_HELD] = 2 * SESSIONS + 40;
  flog_run = 1;
  fork
    frame_log_monitor();
  join_none

  // expiry walks: offsets swept again where the pinned rounds left a gap
  for (int kind = RACE_IDLE; kind <= RACE_HELD && rst_n; kind++)
    for (int i = 0; i < RACE_ROUNDS && rst_n; i++) begin
      int offset;
      offset = RACE_SPAN_LOW + i % (RACE_SPAN_HIGH - RACE_SPAN_LOW + 1);
      if (i > RACE_SPAN_HIGH - RACE_SPAN_LOW && kind != RACE_HELD) break;
      if (i > RACE_SPAN_HIGH - RACE_SPAN_LOW && race_missing(kind, RACE_RUN_LOW, RACE_RUN_HIGH) == "")
        break;
      race_walk_round(kind, offset);
    end

  // fast retransmissions
  reg_wr(OE_REG_SPEC_DELAY, 8);
  for (int run = 0; run <= 14 && rst_n; run++)
    for (int shift = 0; shift < 2 && rst_n; shift++) race_fast_round(run, shift);
  flog_run = 0;

  for (int kind = 0; kind < RACE_KINDS; kind++) begin
    string runs;
    line = "";
    runs = "";
    for (int d = -40; d <= 40; d++) begin
      if (race_hit[kind].exists(d)) line = {line, $sformatf(" %0d", d)};
      if (race_run_hit[kind].exists(d)) runs = {runs, $sformatf(" %0d", d)};
    end
    $display("rtx_ack_race %s: %0d rounds, %0d with the ACK surely counted at the hand-over, %0d resent the acknowledged segment; ACK minus pinned first hand-over%s; ACK minus the run's last record%s",
             race_kind_names[kind], race_rounds[kind], race_before[kind], race_resent[kind], line,
             runs);
  end
  $display("rtx_ack_race: %0d resends against the rule, %0d space probes judged without a resend",
           race_violations, race_probes);
  for (int kind = RACE_IDLE; kind <= RACE_HELD; kind += 2)
    if (race_before[kind] == 0)
      tb_fail($sformatf("rtx_ack_race: no %s round had its ACK surely counted at the hand-over",
                        race_kind_names[kind]));
  foreach (race_kind_names[kind])
    if ((kind == RACE_HELD || kind == RACE_FAST) &&
        race_missing(kind, kind == RACE_FAST ? -12 : RACE_RUN_LOW, RACE_RUN_HIGH) != "")
      tb_fail($sformatf("rtx_ack_race: %s rounds never placed the ACK at%s cycles from the run's last record",
                        race_kind_names[kind],
                        race_missing(kind, kind == RACE_FAST ? -12 : RACE_RUN_LOW, RACE_RUN_HIGH)));
  if (race_before[RACE_FAST] == 0 || race_resent[RACE_FAST] == 0)
    tb_fail($sformatf("rtx_ack_race: fast rounds had %0d ACKs surely counted and %0d resends, both needed",
                      race_before[RACE_FAST], race_resent[RACE_FAST]));
  if (race_probes == 0) tb_fail("rtx_ack_race: no space probe was judged");
  sptr_oe_v_set_ack_delay(0, 0);
  sess_finish("rtx_ack_race");
endtask

// A RETRANSMISSION THAT CARRIES THE OWED ACK

localparam CARRY_RTO = 300;            // ticks of one cycle
localparam CARRY_ACK_DELAY = 150;
localparam CARRY_DELAYED = 0;          // one byte of venue data, a delayed ACK
localparam CARRY_AT_ONCE = 1;          // a segment beyond rcv_nxt, a duplicate ACK at once
localparam CARRY_LOW = -40;            // segment's last beat minus the resend's first beat
localparam CARRY_HIGH = 12;

int     carry_lag;
longint carry_est;
int     carry_answered[2];             // rounds the resend answered
int     carry_pure[2];                 // rounds a pure ACK answered after the resend
bit     carry_hit[2][int];

// One round: a lost message of session 0 is resent by its expiry, and the venue's segment that
// owes an ACK lands offset cycles from the resend's first beat. A resend that took its ACK
// number after the ACK became owed answers it, so no pure ACK may follow it; one that took its
// number before does not, and exactly one pure ACK must follow the segment.
task automatic carry_round(int kind, int offset);
  oe_msg m;
  oe_seg g, r;
  int rmark, mark, pure_after, pure_total, index;
  int unsigned rcv_before, rcv_after;
  longint call, t, limit;
  bit answered, owed_before;
  string what;
  what = $sformatf("%s, segment aimed %0d cycles from the resend",
                   kind == CARRY_DELAYED ? "delayed ACK" : "ACK at once", offset);

  sptr_oe_v_drop_next(0, 0, 1);
  m = race_msg(0, 100);
  while (rst_n && !m.framed) @(posedge clk);
  mark = tx_segs.size();

  // the segment that owes the ACK
  while (rst_n && cyc < m.frame_t + carry_est + offset - carry_lag) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  rcv_before = sptr_oe_m_rcv_nxt(0);
  call = cyc;
  if (kind == CARRY_DELAYED) sptr_oe_v_send(0, 1, cyc);
  else sptr_oe_v_send_stray(0, STRAY_DATA_AHEAD, 1000, cyc);
  venue_next_frame(0, rmark, 400, what, g);
  if (g == null) return;
  carry_lag = g.last - call;
  t = g.last;
  rcv_after = kind == CARRY_DELAYED ? rcv_before + 1 : rcv_before;

  // the resend, then every frame of the session until the deadline has long passed
  tx_wait(0, F_DATA, mark, 3 * CARRY_RTO + 2000, what, r, index);
  if (r == null) return;
  carry_est = r.offered - m.frame_t;
  limit = (t > r.offered ? t : r.offered) + CARRY_ACK_DELAY + 200;
  while (rst_n && (cyc < limit || mtx_in_frame)) @(posedge clk);
  pure_after = 0;
  pure_total = 0;
  for (int i = mark; i < tx_segs.size(); i++) begin
    oe_seg f;
    f = tx_segs[i];
    if (f.session != 0 || f.offered <= t) continue;
    if (f.flags == F_DATA && f.seq != m.frame_seq)
      tb_fail($sformatf("%s: data frame at %h offered at %0d", what, f.seq, f.offered));
    if (f.flags != F_ACK || f.length != 0) continue;
    pure_total++;
    if (f.offered > r.offered) pure_after++;
    if (f.ack != rcv_after)
      tb_fail($sformatf("%s: pure ACK offered at %0d carries %h, rcv_nxt %h", what, f.offered,
                        f.ack, rcv_after));
  end

  // what the resend's ACK number shows
  if (kind == CARRY_DELAYED) begin
    if (r.offered >= t + 8 && r.ack != rcv_after)
      tb_fail($sformatf("%s: resend offered at %0d carries ACK %h, the byte at %0d counts from %0d (rcv_nxt %h)",
                        what, r.offered, r.ack, t, t + 8, rcv_after));
    if (r.offered <= t && r.ack != rcv_before)
      tb_fail($sformatf("%s: resend offered at %0d, before the byte's last beat at %0d, carries ACK %h",
                        what, r.offered, t, r.ack));
    answered = r.ack == rcv_after;
    owed_before = !answered;
  end else begin
    answered = r.offered > t + 8;
    owed_before = r.offered <= t;
  end
  carry_hit[kind][t - r.offered] = 1;
  if (answered) begin
    carry_answered[kind]++;
    if (pure_after != 0)
      tb_fail($sformatf("%s: %0d pure ACKs after the resend offered at %0d with ACK %h, which answered the ACK owed by the segment whose last beat came at %0d",
                        what, pure_after, r.offered, r.ack, t));
  end
  if (owed_before) begin
    carry_pure[kind]++;
    if (pure_total != 1)
      tb_fail($sformatf("%s: %0d pure ACKs after the segment whose last beat came at %0d, the resend offered at %0d took its ACK number %h before; exactly one owed",
                        what, pure_total, t, r.offered, r.ack));
  end
  if (pure_total > 1)
    tb_fail($sformatf("%s: %0d pure ACKs after the segment whose last beat came at %0d", what,
                      pure_total, t));
  if ($test$plusargs("trace"))
    $display("trace: carry %s: segment at %0d, resend offered at %0d with ACK %h (rcv_nxt %h to %h), %0d pure ACKs, %0d after the resend",
             what, t, r.offered, r.ack, rcv_before, rcv_after, pure_total, pure_after);
  wait_quiet();
endtask

task automatic t_rtx_carries_ack();
  string line;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  tm_rto_init = CARRY_RTO;
  tm_rto_min = CARRY_RTO;
  tm_rto_max = CARRY_RTO;
  tm_retry_max = 15;
  tm_time_wait = 50;
  reg_wr(OE_REG_PRESCALE, 0);
  reg_wr(OE_REG_RTO_INIT, CARRY_RTO);
  reg_wr(OE_REG_RTO_MIN, CARRY_RTO);
  reg_wr(OE_REG_RTO_MAX, CARRY_RTO);
  reg_wr(OE_REG_RETRY_MAX, 15);
  reg_wr(OE_REG_TIME_WAIT, 50);
  reg_wr(OE_REG_ACK_DELAY, CARRY_ACK_DELAY);
  open_sessions(2);
  ev_drain("after the open");
  carry_lag = 8;
  carry_est = CARRY_RTO + SESSIONS + 12;
  for (int kind = CARRY_DELAYED; kind <= CARRY_AT_ONCE && rst_n; kind++) begin
    carry_answered[kind] = 0;
    carry_pure[kind] = 0;
    for (int offset = CARRY_LOW; offset <= CARRY_HIGH && rst_n; offset++)
      carry_round(kind, offset);
    line = "";
    for (int d = CARRY_LOW - 8; d <= CARRY_HIGH + 8; d++)
      if (carry_hit[kind].exists(d)) line = {line, $sformatf(" %0d", d)};
    $display("rtx_carries_ack %s: %0d rounds answered by the resend, %0d owing a pure ACK after it; segment minus resend first beat reached%s",
             kind == CARRY_DELAYED ? "delayed ACK" : "ACK at once", carry_answered[kind],
             carry_pure[kind], line);
    if (carry_answered[kind] == 0 || carry_pure[kind] == 0)
      tb_fail($sformatf("rtx_carries_ack: kind %0d reached %0d answered and %0d unanswered rounds, both needed",
                        kind, carry_answered[kind], carry_pure[kind]));
  end
  sess_finish("rtx_carries_ack");
endtask

// A FAST RETRANSMISSION MEETING AN EXPIRY WALK THAT HAS NOT FINISHED

localparam PENDING_RTO = 2400;             // ticks of one cycle, RTO_INIT, RTO_MIN and RTO_MAX alike
localparam PENDING_HOLD = 1_000_000;       // venue ACK delay that holds its ACKs until asked
localparam PENDING_OLD = 3;                // segments of session 0 in flight at its expiry
localparam PENDING_OLD_BYTES = 100;
localparam PENDING_WALK_BYTES = 300;       // wire time 58 cycles, above SPEC_DELAY + 1
localparam PENDING_NEW_BYTES = 60;
localparam PENDING_LONG_BYTES = 512;
localparam PENDING_FILL_BYTES = 64;
localparam PENDING_DUE = 8;                // frames of higher classes that make a waiting frame due
localparam PENDING_LATE = 400;             // cycles past the bound that the resend is waited for
localparam PENDING_REPORTED = 4;           // failed checks reported one by one, per kind of round

localparam PENDING_WAITING = 0;            // the walk waits for its first turn behind a due walk
localparam PENDING_PARKED = 1;             // the walk has resent its oldest segment and waits again
localparam PENDING_CONTROL = 2;            // no walk owed
localparam PENDING_KINDS = 3;

string  pending_kind_names[PENDING_KINDS] = '{"waiting", "parked", "control"};
int     pending_walkers[$];                // sessions whose walks take the turns
int     pending_segments;                  // segments each walker loses
int     pending_rounds[PENDING_KINDS];
int     pending_reached[PENDING_KINDS];        // rounds the ports show in their case
int     pending_in_bound[PENDING_KINDS];       // rounds resent once within the bound
int     pending_failed[PENDING_KINDS];
longint pending_least[PENDING_KINDS];          // resend's first beat minus the third duplicate ACK's last beat
longint pending_most[PENDING_KINDS];
longint pending_slack[PENDING_KINDS];          // least of the bound minus the resend's first beat
string  pending_missed[PENDING_KINDS];         // why rounds were not counted, first few
bit     pending_fill_done;

// Copies of the watched segment on m_mac after its own frame: first beat offered, and whether
// the payload is the segment's
oe_msg  pending_watch;
longint pending_copy_offer[$];
bit     pending_copy_same[$];

task automatic pending_monitor();
  int frames;
  frames = mtx_frames;
  while (flog_run && rst_n) begin
    int s, doff, plen, poff;
    int unsigned seq;
    bit same;
    @(negedge clk);
    if (mtx_frames == frames) continue;
    frames = mtx_frames;
    if (pending_watch == null || !pending_watch.framed || mtx_bytes.size() < 54) continue;
    if (mtx_first_offer == pending_watch.frame_start) continue;
    s = session_of_ports({mtx_bytes[34], mtx_bytes[35]}, {mtx_bytes[36], mtx_bytes[37]});
    seq = {mtx_bytes[38], mtx_bytes[39], mtx_bytes[40], mtx_bytes[41]};
    doff = mtx_bytes[46][7:4];
    poff = 34 + 4 * doff;
    plen = {mtx_bytes[16], mtx_bytes[17]} - 20 - 4 * doff;
    if (s != pending_watch.session || seq != pending_watch.frame_seq || plen != pending_watch.payload.size())
      continue;
    same = poff + plen <= mtx_bytes.size();
    for (int b = 0; b < plen && same; b++) same = mtx_bytes[poff+b] == pending_watch.payload[b];
    pending_copy_offer.push_back(mtx_first_offer);
    pending_copy_same.push_back(same);
  end
endtask

// Speculative message with its send verdict accepted at once
task automatic pending_spec(int s, int length, output oe_msg m);
  m = new_msg(s, 1, length);
  build_beats(m);
  send(m);
  give_verdict(m, 1, VM_NOW, 0);
endtask

// Speculative messages of sessions 2 and 3 in turn, each launched as the one before ends on the
// wire, from cycle first on. They are of a higher class than retransmissions, so they make every
// waiting walk due, and no walk that is not due goes ahead of them.
task automatic pending_fill(longint first, int count);
  longint span;
  oe_msg m;
  pending_fill_done = 0;
  span = wire_cycles(54 + PENDING_FILL_BYTES);
  for (int i = 0; i < count && rst_n; i++) begin
    while (rst_n && cyc < first + i * span - spec_delay - 2) @(posedge clk);
    pending_spec(2 + i % 2, PENDING_FILL_BYTES, m);
  end
  pending_fill_done = 1;
endtask

// Session frames by their first beat, for the judgement at the end of a round
oe_seg  pending_seg_of[longint];

task automatic pending_index();
  pending_seg_of.delete();
  foreach (tx_segs[i]) pending_seg_of[tx_segs[i].offered] = tx_segs[i];
endtask

function automatic int pending_session_at(int j);
  return pending_seg_of.exists(flog_offer[j]) ? pending_seg_of[flog_offer[j]].session : -1;
endfunction

// Earliest cycle of the hand-over of frame j of the log, as in handover_bounds. A control,
// retransmission or host frame is handed over early only if it ends on the wire within
// SPEC_DELAY + 1 cycles of its hand-over, so a longer one is handed over exactly 3 cycles before
// its first beat.
function automatic longint pending_early(int j);
  longint late, before_last;
  late = flog_offer[j] - 3;
  if (j <= 0) return late;
  if (flog_cls[j] > TX_MESSAGE && wire_cycles(flog_bytes[j]) > spec_delay + 1) return late;
  before_last = pending_seg_of.exists(flog_offer[j-1]) ? pending_seg_of[flog_offer[j-1]].last
                                                   : flog_offer[j-1] + (flog_bytes[j-1] + 7) / 8 * 2;
  if (flog_offer[j] >= flog_free[j-1] + 3 && flog_offer[j] >= before_last + 4) return late;
  return flog_offer[j-1] < late ? flog_offer[j-1] : late;
endfunction

// Frames of higher classes than retransmissions surely handed over from cycle from to cycle upto
function automatic int pending_sure(longint from, longint upto);
  int n;
  n = 0;
  foreach (flog_cls[j])
    if ((flog_cls[j] == TX_MESSAGE || flog_cls[j] == TX_CONTROL) && flog_offer[j] - 3 <= upto &&
        flog_offer[j] >= from && pending_early(j) >= from)
      n++;
  return n;
endfunction

// The most such frames a wait that began at cycle from may have counted by cycle upto: those
// that may have been handed over in that span, and one handed over before it that had not yet
// offered its first beat
function automatic int pending_possible(longint from, longint upto);
  int n;
  n = 1;
  foreach (flog_cls[j])
    if ((flog_cls[j] == TX_MESSAGE || flog_cls[j] == TX_CONTROL) && flog_offer[j] - 3 >= from &&
        flog_offer[j] <= upto + 1000 && pending_early(j) <= upto)
      n++;
  return n;
endfunction

// Retransmissions of session s offered from cycle from, other than those at sequence number
// skip (none when negative), as indices of the frame log
function automatic void pending_resends(int s, longint from, longint skip, ref int list[$]);
  list.delete();
  foreach (flog_cls[j])
    if (flog_cls[j] == TX_RETRANSMIT && flog_offer[j] >= from && pending_seg_of.exists(flog_offer[j]) &&
        pending_seg_of[flog_offer[j]].session == s && pending_seg_of[flog_offer[j]].length > 0 &&
        longint'(pending_seg_of[flog_offer[j]].seq) != skip)
      list.push_back(j);
endfunction

// Earliest and latest cycle at which the expiry of a timer started by the commit at T is taken:
// the commit starts it from T + 1 to T + 8, it falls due RTO one-cycle ticks later, and the
// expiry is taken within 2^SESS_AW + 8 cycles of that
function automatic longint pending_expiry_lo(longint t);
  return t + PENDING_RTO;
endfunction

function automatic longint pending_expiry_hi(longint t);
  return t + 8 + PENDING_RTO + 1 + SESSIONS + 8;
endfunction

// Venue frames of session s whose last beat came from cycle from to cycle upto
function automatic int pending_venue_frames(int s, longint from, longint upto);
  int n;
  n = 0;
  foreach (rx_segs[i])
    if (rx_segs[i].session == s && rx_segs[i].last >= from && rx_segs[i].last <= upto) n++;
  return n;
endfunction

// The venue of session s acknowledges everything it holds, asked every 100 cycles
task automatic pending_settle(int s, string what);
  longint limit;
  limit = cyc + 3 * PENDING_RTO + 8000;
  while (rst_n && cyc < limit &&
         (sptr_oe_v_rx_length(s) != sent_bytes(s) || venue_ack[s] != sent_seq_next[s])) begin
    @(negedge clk);
    sptr_oe_v_set_rcv_window(s, venue_window[s], cyc);
    repeat (100) @(posedge clk);
  end
  if (cyc >= limit) tb_fail($sformatf("%s: session %0d not settled", what, s));
endtask

// End of a round: every filler sent, nothing lost any more, everything acknowledged both ways
// and the wire quiet
task automatic pending_end_round(string what);
  while (rst_n && !pending_fill_done) @(posedge clk);
  foreach (pending_walkers[i]) sptr_oe_v_drop_next(pending_walkers[i], 0, 0);
  sptr_oe_v_drop_next(0, 0, 0);
  wait_records();
  foreach (pending_walkers[i]) pending_settle(pending_walkers[i], what);
  pending_settle(0, what);
  while (rst_n && (mtx_in_frame || m_mac_tvalid || rxd_n != 0)) @(posedge clk);
  repeat (64) @(posedge clk);
endtask

task automatic pending_fail(int kind, string what);
  pending_failed[kind]++;
  if (pending_failed[kind] <= PENDING_REPORTED) tb_fail(what);
  else n_err++;
endtask

// Whether a walker was due by cycle from, with its walk still owed after cycle owed_after and its
// venue silent until cycle upto, so that it took the turns before session 0's. Returns the
// walker, or -1.
function automatic int pending_due_walker(longint xlo[int], longint xhi[int], longint from,
                                      longint owed_after, longint upto);
  foreach (pending_walkers[i]) begin
    int s, list[$];
    bit owed;
    s = pending_walkers[i];
    if (pending_sure(xhi[s], from) < PENDING_DUE || pending_venue_frames(s, xlo[s], upto) != 0) continue;
    pending_resends(s, xlo[s], -1, list);
    owed = 0;
    foreach (list[k])
      if (flog_offer[list[k]] < xlo[s] + PENDING_RTO && pending_early(list[k]) > owed_after) owed = 1;
    if (owed) return s;
  end
  return -1;
endfunction

// One round. Session 0 has three segments in flight, which its venue holds unacknowledged. The
// walkers lose their segments, so that their expiry walks have every one to resend, and
// speculative messages after their expiries make those walks due. A new segment of session 0,
// committed after session 0's latest expiry and so above its walk's limit, is lost; once the
// venue has acknowledged everything below it, three window updates of the venue are duplicate
// ACKs that owe its fast retransmission, delay cycles after the later of that ACK and the new
// segment's T, plus 8.
// * waiting: session 0 expires while the walkers' due walks take the turns and it is not due,
//   so its walk has had no turn when the duplicate ACKs arrive. position is the number of walker
//   segments sent ahead of session 0's, which places its expiry along their walks.
// * parked: session 0's walk is due with the walkers' and resends its oldest segment, which the
//   venue answers with an ACK of everything. The new segment and a 512-byte speculative frame of
//   session 2 follow at once, so that the walkers' next turn, which comes before session 0's, is
//   handed over only after the duplicate ACKs.
// * control: the venue acknowledges session 0's segments at once, so that no walk is owed.
task automatic pending_round(int kind, int position, int delay);
  oe_msg old[$], walked[$], fresh, hold;
  oe_seg ack;
  int a_list[$], rmark, built, count, seen, walker, j1, next, turns;
  int unsigned old_end;
  longint t_first, alo, ahi, lo_min, hi_max, xhi[int], xlo[int], t_a, t3, dup_at, limit;
  longint found, first_copy, bound, next_lo, gave_up;
  bit reached, bad;
  string what, why, result;

  if (kind == PENDING_PARKED)
    what = $sformatf("fast_after_expiry %s round %0d, duplicate ACKs %0d cycles late",
                     pending_kind_names[kind], pending_rounds[kind], delay);
  else
    what = $sformatf("fast_after_expiry %s round %0d, session 0 behind %0d walker segments, duplicate ACKs %0d cycles late",
                     pending_kind_names[kind], pending_rounds[kind], position, delay);
  pending_rounds[kind]++;
  pending_watch = null;
  pending_copy_offer.delete();
  pending_copy_same.delete();
  pending_fill_done = 1;

  // segments in flight
  sptr_oe_v_set_ack_delay(0, kind == PENDING_CONTROL ? 0 : PENDING_HOLD);
  foreach (pending_walkers[i]) begin
    sptr_oe_v_set_ack_delay(pending_walkers[i], PENDING_HOLD);
    sptr_oe_v_drop_next(pending_walkers[i], 0, pending_segments);
  end
  if (kind == PENDING_PARKED) repeat (PENDING_OLD) old.push_back(race_msg(0, PENDING_OLD_BYTES));
  for (int i = 0; i < pending_segments * pending_walkers.size(); i++) begin
    if (kind != PENDING_PARKED && i == position)
      repeat (PENDING_OLD) old.push_back(race_msg(0, PENDING_OLD_BYTES));
    walked.push_back(race_msg(pending_walkers[i % pending_walkers.size()], PENDING_WALK_BYTES));
  end
  wait_records();
  bad = 0;
  foreach (old[i]) if (old[i].outcome != OE_OUT_SENT) bad = 1;
  foreach (walked[i]) if (walked[i].outcome != OE_OUT_SENT) bad = 1;
  foreach (pending_walkers[i])
    if (sptr_oe_v_rx_length(pending_walkers[i]) != sent_bytes(pending_walkers[i]) - pending_segments * PENDING_WALK_BYTES)
      bad = 1;
  if (bad) begin
    tb_fail($sformatf("%s: a segment was not SENT, or a walker's venue received one", what));
    pending_end_round(what);
    return;
  end
  old_end = old[PENDING_OLD-1].frame_seq + PENDING_OLD_BYTES;
  t_first = old[0].frame_t;
  alo = pending_expiry_lo(t_first);
  ahi = pending_expiry_hi(t_first);
  lo_min = kind == PENDING_PARKED ? alo : longint'(1) << 60;
  hi_max = kind == PENDING_PARKED ? ahi : 0;
  foreach (walked[i])
    if (!xlo.exists(walked[i].session)) begin
      xlo[walked[i].session] = pending_expiry_lo(walked[i].frame_t);
      xhi[walked[i].session] = pending_expiry_hi(walked[i].frame_t);
      if (xlo[walked[i].session] < lo_min) lo_min = xlo[walked[i].session];
      if (xhi[walked[i].session] > hi_max) hi_max = xhi[walked[i].session];
    end

  // fillers from before the first walk can start until every walk has surely counted 8 and more
  count = (hi_max - lo_min + 8) / wire_cycles(54 + PENDING_FILL_BYTES) + 1 + PENDING_DUE + 2;
  pending_fill_done = 0;
  fork
    pending_fill(lo_min - 8, count);
  join_none

  ack = null;
  if (kind != PENDING_PARKED) begin
    // the new segment, its first beat after session 0's latest expiry
    while (rst_n && cyc < ahi - spec_delay - 2) @(posedge clk);
    @(negedge clk);
    sptr_oe_v_drop_next(0, 0, 1);
    pending_spec(0, PENDING_NEW_BYTES, fresh);
    pending_watch = fresh;

    // the venue's ACK of the old segments: asked after the latest expiry, or sent at once
    if (kind == PENDING_WAITING) begin
      while (rst_n && cyc < ahi) @(posedge clk);
      @(negedge clk);
      rmark = rx_segs.size();
      sptr_oe_v_set_rcv_window(0, venue_window[0], cyc);
      venue_next_frame(0, rmark, 400, what, ack);
    end else
      foreach (rx_segs[i])
        if (ack == null && rx_segs[i].session == 0 && rx_segs[i].ack == old_end) ack = rx_segs[i];
  end else begin
    // Session 0's first resend after its expiry, seen from the beats that carry its ports and
    // sequence number, and at once the new segment and the long frame, so that both are queued
    // before the resend ends and the walkers' next resend cannot be handed over behind it. The
    // next frame is lost only once the resend has reached the venue.
    found = -1;
    limit = ahi + 4000;
    while (rst_n && found < 0 && cyc < limit) begin
      @(negedge clk);
      if (mtx_in_frame && mtx_first_offer >= alo && mtx_bytes.size() >= 42 &&
          session_of_ports({mtx_bytes[34], mtx_bytes[35]}, {mtx_bytes[36], mtx_bytes[37]}) == 0)
        found = mtx_first_offer;
    end
    if (found < 0) begin
      pending_fail(kind, $sformatf("%s: session 0 resent nothing by cycle %0d, its expiry was due by %0d",
                                   what, cyc, ahi));
      pending_end_round(what);
      return;
    end
    rmark = rx_segs.size();
    pending_spec(0, PENDING_NEW_BYTES, fresh);
    pending_spec(2, PENDING_LONG_BYTES, hold);
    pending_watch = fresh;
    while (rst_n && mtx_in_frame && mtx_first_offer == found) @(negedge clk);
    sptr_oe_v_drop_next(0, 0, 1);
    limit = cyc + 400;
    while (rst_n && ack == null && cyc < limit) begin
      for (int i = rmark; i < rx_segs.size(); i++)
        if (ack == null && rx_segs[i].session == 0 && rx_segs[i].ack == old_end) ack = rx_segs[i];
      if (ack == null) @(posedge clk);
    end
  end
  limit = cyc + 2000;
  while (rst_n && !fresh.framed && cyc < limit) @(posedge clk);
  if (ack == null || ack.ack != old_end || !fresh.framed) begin
    tb_fail($sformatf("%s: no venue ACK of session 0's segments up to %h, or no frame of the new segment",
                      what, old_end));
    pending_end_round(what);
    return;
  end
  t_a = ack.last;

  // three duplicate ACKs of the new snd_una, each a window update of the venue
  dup_at = (t_a > fresh.frame_t ? t_a : fresh.frame_t) + 8 + delay;
  while (rst_n && cyc < dup_at) @(posedge clk);
  rmark = rx_segs.size();
  for (int i = 0; i < 3; i++) begin
    @(negedge clk);
    built = sptr_oe_v_count(0, VC_SEGMENTS_OUT);
    sptr_oe_v_set_rcv_window(0, venue_window[0], cyc);
    while (rst_n && sptr_oe_v_count(0, VC_SEGMENTS_OUT) == built) @(negedge clk);
  end
  limit = cyc + 200;
  seen = 0;
  t3 = -1;
  bad = 0;
  while (rst_n && t3 < 0 && cyc < limit) begin
    seen = 0;
    for (int i = rmark; i < rx_segs.size(); i++)
      if (rx_segs[i].session == 0) begin
        seen++;
        if (rx_segs[i].ack != fresh.frame_seq || rx_segs[i].length != 0) bad = 1;
        if (seen == 3) t3 = rx_segs[i].last;
      end
    if (t3 < 0) @(posedge clk);
  end
  if (t3 < 0 || bad) begin
    tb_fail($sformatf("%s: the venue sent %0d frames from cycle %0d, not three duplicate ACKs of %h",
                      what, seen, dup_at, fresh.frame_seq));
    pending_end_round(what);
    return;
  end

  // the resend, waited for until the bound has long passed, and judged before anything more is
  // asked of the venue
  found = -1;
  while (rst_n && found < 0) begin
    repeat (8) @(posedge clk);
    foreach (pending_copy_offer[i]) if (found < 0 && pending_copy_offer[i] > t3) found = pending_copy_offer[i];
    if (found < 0 && cyc > launch_bound(0, t3 + 8, cyc) + PENDING_LATE) break;
  end
  gave_up = cyc;
  while (rst_n && (mtx_in_frame || m_mac_tvalid)) @(posedge clk);
  // The ACK restarts the timer when the new segment is in flight, otherwise that segment's
  // commit starts it, so session 0's next expiry comes no earlier than RTO after the later.
  next_lo = (t_a > fresh.frame_t ? t_a : fresh.frame_t) + PENDING_RTO;
  if (found >= 0) begin
    // the venue takes the resend, and nothing more may come before session 0's next expiry
    limit = cyc + 400;
    while (rst_n && cyc < limit && venue_ack[0] != fresh.frame_seq + PENDING_NEW_BYTES) begin
      @(negedge clk);
      sptr_oe_v_set_rcv_window(0, venue_window[0], cyc);
      repeat (50) @(posedge clk);
    end
    while (rst_n && cyc < t3 + 2000 && cyc < next_lo) @(posedge clk);
  end
  pending_end_round(what);
  pending_index();

  // what the ports show of session 0's walk at the third duplicate ACK
  pending_resends(0, alo, longint'(fresh.frame_seq), a_list);
  reached = 0;
  why = "";
  walker = -1;
  if (kind == PENDING_CONTROL) begin
    reached = t_a + 8 < alo;
    if (!reached) why = $sformatf("the venue's ACK at %0d may have come after the expiry from %0d", t_a, alo);
  end else if (t_a <= ahi || fresh.frame_t < ahi) begin
    why = $sformatf("the ACK at %0d or the new segment's T at %0d came by the latest expiry at %0d",
                    t_a, fresh.frame_t, ahi);
  end else if (kind == PENDING_WAITING) begin
    // no resend of session 0 handed over by t3 + 8, session 0 not due, and a walker due from
    // session 0's earliest expiry with its walk owed after t3 + 8
    reached = 1;
    foreach (a_list[i])
      if (pending_early(a_list[i]) <= t3 + 8) begin
        reached = 0;
        why = $sformatf("session 0 resent at %0d", flog_offer[a_list[i]]);
      end
    if (reached && pending_possible(alo, t3 + 8) >= PENDING_DUE) begin
      reached = 0;
      why = $sformatf("session 0 may have counted %0d frames of higher classes", pending_possible(alo, t3 + 8));
    end
    if (reached) begin
      walker = pending_due_walker(xlo, xhi, alo, t3 + 8, t3 + 8);
      reached = walker >= 0;
      if (!reached) why = "no walker was surely due and owed throughout";
    end
  end else begin
    // the walk's first resend was the oldest segment and nothing else of session 0 was handed
    // over by t3 + 8; a walker due at that resend's hand-over, with its walk still owed, takes
    // the next turn, and the next resend of another session was handed over after t3 + 8
    reached = a_list.size() > 0;
    if (!reached) why = "no resend of session 0";
    else begin
      j1 = a_list[0];
      if (pending_seg_of[flog_offer[j1]].seq != old[0].frame_seq)
        pending_fail(kind, $sformatf("%s: the walk of session 0 first resent %h at %0d, its oldest segment is at %h",
                                     what, pending_seg_of[flog_offer[j1]].seq, flog_offer[j1], old[0].frame_seq));
      for (int i = 1; i < a_list.size(); i++)
        if (pending_early(a_list[i]) <= t3 + 8) begin
          reached = 0;
          why = $sformatf("session 0 resent again at %0d", flog_offer[a_list[i]]);
        end
      next = -1;
      for (int j = j1 + 1; j < flog_cls.size() && next < 0; j++)
        if (flog_cls[j] == TX_RETRANSMIT && pending_session_at(j) != 0) next = j;
      if (reached && (next < 0 || pending_early(next) <= t3 + 8)) begin
        reached = 0;
        why = next < 0 ? "no resend of another session after session 0's"
                       : $sformatf("the next resend of another session was handed over from %0d", pending_early(next));
      end
      if (reached) begin
        walker = pending_due_walker(xlo, xhi, pending_early(j1), pending_early(j1), t3 + 8);
        reached = walker >= 0;
        if (!reached) why = "no walker was surely due and owed at session 0's resend";
      end
    end
  end
  // the resend: once, after the third duplicate ACK, within the bound, with its bytes
  first_copy = -1;
  count = 0;
  foreach (pending_copy_offer[i]) begin
    if (found < 0 || pending_copy_offer[i] >= next_lo) break;
    count++;
    if (pending_copy_offer[i] <= t3)
      pending_fail(kind, $sformatf("%s: session 0 segment %h resent at %0d, before the third duplicate ACK at %0d",
                                   what, fresh.frame_seq, pending_copy_offer[i], t3));
    else if (first_copy < 0) first_copy = pending_copy_offer[i];
    if (!pending_copy_same[i])
      pending_fail(kind, $sformatf("%s: the resend of %h at %0d does not carry the segment's bytes", what,
                                   fresh.frame_seq, pending_copy_offer[i]));
  end
  if (first_copy < 0) begin
    bound = launch_bound(0, t3 + 8, gave_up);
    result = pending_copy_offer.size() > 0 ? $sformatf("none by %0d, and the first resend at %0d once the venue was asked again", gave_up, pending_copy_offer[0])
                                       : $sformatf("none by %0d", gave_up);
    pending_fail(kind, $sformatf("%s: session 0 segment %h (%0d bytes, the oldest unacknowledged since the venue's ACK at %0d) not resent after the third duplicate ACK at %0d; expected its first beat on m_mac by %0d, seen %s",
                                 what, fresh.frame_seq, PENDING_NEW_BYTES, t_a, t3, bound, result));
  end else begin
    bound = launch_bound(0, t3 + 8, first_copy);
    if (first_copy - t3 < pending_least[kind]) pending_least[kind] = first_copy - t3;
    if (first_copy - t3 > pending_most[kind]) pending_most[kind] = first_copy - t3;
    if (bound - first_copy < pending_slack[kind]) pending_slack[kind] = bound - first_copy;
    if (first_copy > bound)
      pending_fail(kind, $sformatf("%s: session 0 segment %h resent with its first beat at %0d, %0d cycles after the third duplicate ACK at %0d; expected by %0d",
                                   what, fresh.frame_seq, first_copy, first_copy - t3, t3, bound));
    else if (count == 1) pending_in_bound[kind]++;
    result = $sformatf("at %0d, t3 + %0d, bound %0d", first_copy, first_copy - t3, bound);

    // Joined to a parked walk that is due, the resend waits only for the turns of the due walkers:
    // the turn under way at t3 + 8, then two turns of each, because the walk's own turn may end
    // without a resend.
    if (reached && kind == PENDING_PARKED && pending_sure(ahi, t3 + 8) >= PENDING_DUE) begin
      turns = 0;
      foreach (flog_cls[j])
        if (flog_cls[j] == TX_RETRANSMIT && flog_offer[j] < first_copy && pending_session_at(j) != 0 &&
            pending_early(j) > t3 + 8)
          turns++;
      if (turns > 1 + 2 * pending_walkers.size())
        pending_fail(kind, $sformatf("%s: session 0 segment %h resent at %0d behind %0d resends of other sessions handed over after %0d, while its retransmissions were due; at most %0d turns allowed",
                                     what, fresh.frame_seq, first_copy, turns, t3 + 8, 1 + 2 * pending_walkers.size()));
      result = {result, $sformatf(", %0d turns of walkers ahead", turns)};
    end
  end
  if (count > 1)
    pending_fail(kind, $sformatf("%s: session 0 segment %h resent %0d times for one fast retransmission",
                                 what, fresh.frame_seq, count));

  if (reached) begin
    pending_reached[kind]++;
    cover_hit($sformatf("c_fast_walk_%s", pending_kind_names[kind]));
  end else if (pending_missed[kind].len() < 400)
    pending_missed[kind] = {pending_missed[kind], $sformatf(" [round %0d: %s]", pending_rounds[kind] - 1, why)};
  $display("%s: segments of session 0 from %0d, its expiry %0d to %0d, venue ACK at %0d, new segment %h with T %0d, third duplicate ACK at %0d; %s; resend %s, %0d copies",
           what, t_first, alo, ahi, t_a, fresh.frame_seq, fresh.frame_t, t3,
           !reached ? {"case not shown, ", why} :
           kind == PENDING_CONTROL ? "no walk owed" : $sformatf("walk %s, walker %0d due", pending_kind_names[kind], walker),
           result, count);
endtask

task automatic t_fast_after_expiry();
  int total, step;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  tm_rto_init = PENDING_RTO;
  tm_rto_min = PENDING_RTO;
  tm_rto_max = PENDING_RTO;
  tm_retry_max = 15;
  tm_time_wait = 50;
  reg_wr(OE_REG_PRESCALE, 0);
  reg_wr(OE_REG_RTO_INIT, PENDING_RTO);
  reg_wr(OE_REG_RTO_MIN, PENDING_RTO);
  reg_wr(OE_REG_RTO_MAX, PENDING_RTO);
  reg_wr(OE_REG_RETRY_MAX, 15);
  reg_wr(OE_REG_TIME_WAIT, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(SESSIONS);
  ev_drain("after the open");
  pending_walkers.delete();
  if (SESSIONS >= 8) begin
    pending_walkers = '{1, 4, 5};
    pending_segments = 6;
  end else begin
    pending_walkers = '{1};
    pending_segments = 12;
  end
  foreach (pending_rounds[k]) begin
    pending_rounds[k] = 0;
    pending_reached[k] = 0;
    pending_in_bound[k] = 0;
    pending_failed[k] = 0;
    pending_least[k] = longint'(1) << 60;
    pending_most[k] = 0;
    pending_slack[k] = longint'(1) << 60;
    pending_missed[k] = "";
  end
  flog_run = 1;
  fork
    frame_log_monitor();
    pending_monitor();
  join_none

  // session 0's expiry placed along the walkers' due walks, and the control rounds at the same
  // places
  total = pending_segments * pending_walkers.size();
  step = (total * 2 / 3 - total / 3) / 5;
  if (step < 1) step = 1;
  for (int p = total / 3; p <= total * 2 / 3 + 1 && rst_n; p += step)
    for (int d = 0; d <= 24 && rst_n; d += 24) pending_round(PENDING_WAITING, p, d);
  for (int d = 0; d <= 64 && rst_n; d += 8) pending_round(PENDING_PARKED, 0, d);
  for (int p = total / 3; p <= total * 2 / 3 + 1 && rst_n; p += 2 * step) pending_round(PENDING_CONTROL, p, 0);
  flog_run = 0;

  foreach (pending_kind_names[k]) begin
    $display("fast_after_expiry %s: %0d rounds, %0d %s, %0d resent once within the bound, %0d failed checks; first resend %0d to %0d cycles after the third duplicate ACK, at least %0d cycles inside the bound",
             pending_kind_names[k], pending_rounds[k], pending_reached[k],
             k == PENDING_CONTROL ? "with no walk owed" : $sformatf("with the walk %s at the third duplicate ACK", pending_kind_names[k]),
             pending_in_bound[k], pending_failed[k], pending_in_bound[k] > 0 ? pending_least[k] : -1,
             pending_in_bound[k] > 0 ? pending_most[k] : -1, pending_in_bound[k] > 0 ? pending_slack[k] : -1);
    if (pending_missed[k] != "") $display("fast_after_expiry %s: rounds not counted:%s", pending_kind_names[k], pending_missed[k]);
  end
  foreach (pending_kind_names[k])
    if (pending_reached[k] == 0)
      tb_fail($sformatf("fast_after_expiry: no %s round reached its case", pending_kind_names[k]));
  foreach (pending_failed[k])
    if (pending_failed[k] > PENDING_REPORTED)
      tb_fail($sformatf("fast_after_expiry: %0d failed checks in %s rounds, the first %0d reported",
                        pending_failed[k], pending_kind_names[k], PENDING_REPORTED));
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_set_ack_delay(s, 0);
  sess_finish("fast_after_expiry");
endtask

// A FAST RETRANSMISSION AND AN EXPIRY SERVED BY ONE WALK

localparam JOINED_SEGMENTS = 5;            // session 0's lost segments in the walk rounds
localparam JOINED_BYTES = 300;             // wire time 58 cycles, above SPEC_DELAY + 1
localparam JOINED_OLD = 3;                 // session 0's segments in flight at its expiry
localparam JOINED_OLD_BYTES = 100;
localparam JOINED_LOST = 1000;             // frames to the venue lost in a walk round, at most
localparam JOINED_WAIT = 4000;             // cycles a walk is waited for after its expiry
localparam JOINED_NEAR_FIRST = 30;         // duplicate ACKs after the resend of the last segment but one
localparam JOINED_NEAR_LAST = 80;
localparam JOINED_SHORT = 3;               // short walk: segments whose resend may be handed over early
localparam JOINED_SHORT_BYTES = 100;
localparam JOINED_SHORT_LAST = 50;         // duplicate ACKs up to this many cycles after its second resend

localparam JOINED_UNDER_WAY = 0;           // third duplicate ACK while the walk has segments left
localparam JOINED_AFTER = 1;               // control: third duplicate ACK after the walk ended
localparam JOINED_EXPIRY = 2;              // expiry while the fast retransmission waits
localparam JOINED_NONE = 3;                // control: the same expiry with no duplicate ACK
localparam JOINED_LAST = 4;                // third duplicate ACK while the last resend is on the wire
localparam JOINED_PARKED = 5;              // the same with the FIN in flight, before the FIN's resend
localparam JOINED_KINDS = 6;

string  joined_kind_names[JOINED_KINDS] = '{"under way", "after the walk", "expiry", "no fast",
                                            "last resend", "before the FIN"};
string  joined_cover_names[JOINED_KINDS] = '{"under_way", "after_walk", "expiry", "no_fast",
                                             "last_resend", "before_fin"};
int     joined_rounds[JOINED_KINDS];       // rounds that aimed at the kind
int     joined_reached[JOINED_KINDS];      // rounds that the ports show in the kind's case
int     joined_in_bound[JOINED_KINDS];     // of them, rounds whose resend after t3 met the bound
int     joined_failed[JOINED_KINDS];
longint joined_least[JOINED_KINDS];        // first resend after t3, minus t3
longint joined_most[JOINED_KINDS];
longint joined_slack[JOINED_KINDS];        // least of the bound minus that resend's first beat
string  joined_missed[JOINED_KINDS];       // why rounds were not counted, first few

task automatic joined_fail(int kind, string what);
  joined_failed[kind]++;
  if (joined_failed[kind] <= PENDING_REPORTED) tb_fail(what);
  else n_err++;
endtask

function automatic string joined_segment(oe_msg list[$], int unsigned seq);
  foreach (list[i]) if (list[i].frame_seq == seq) return $sformatf("segment %0d at %h", i, seq);
  return $sformatf("the segment at %h", seq);
endfunction

// Three window updates of the venue of session 0, each a duplicate ACK of ack; returns the
// last beat of the third, or -1
task automatic joined_duplicates(int unsigned ack, string what, int kind, output longint t3);
  int rmark, built, seen;
  bit bad;
  longint limit;
  rmark = rx_segs.size();
  for (int i = 0; i < 3; i++) begin
    @(negedge clk);
    built = sptr_oe_v_count(0, VC_SEGMENTS_OUT);
    sptr_oe_v_set_rcv_window(0, venue_window[0], cyc);
    while (rst_n && sptr_oe_v_count(0, VC_SEGMENTS_OUT) == built) @(negedge clk);
  end
  limit = cyc + 200;
  t3 = -1;
  seen = 0;
  bad = 0;
  while (rst_n && t3 < 0 && cyc < limit) begin
    seen = 0;
    for (int i = rmark; i < rx_segs.size(); i++)
      if (rx_segs[i].session == 0) begin
        seen++;
        if (rx_segs[i].ack != ack || rx_segs[i].length != 0) bad = 1;
        if (seen == 3) t3 = rx_segs[i].last;
      end
    if (t3 < 0) @(posedge clk);
  end
  if (t3 < 0 || bad) begin
    joined_fail(kind, $sformatf("%s: the venue sent %0d frames, not three duplicate ACKs of %h", what,
                                seen, ack));
    t3 = -1;
  end
endtask

// Data resends of session 0 offered from cycle from and before cycle upto, as log indices
function automatic void joined_resends(longint from, longint upto, ref int list[$]);
  int all[$];
  pending_resends(0, from, -1, all);
  list.delete();
  foreach (all[i]) if (flog_offer[all[i]] < upto) list.push_back(all[i]);
endfunction

// The first resend offered after t3, as a log index, or -1
function automatic int joined_after(int list[$], longint t3);
  foreach (list[i]) if (flog_offer[list[i]] > t3) return list[i];
  return -1;
endfunction

// Launch order bounds a resend owed from cycle free: it waits for the frame on the wire, for at
// most 8 frames of higher classes and one handed over before its wait began, and for the turns
// of other sessions' retransmissions. launch_bound allows 32 cycles after each such frame, a
// figure of the tests' own, because the ports do not show the scheduler's choice.
task automatic joined_bound(int kind, bit reached, int j, longint t3, longint free, string what,
                            output string result);
  longint bound;
  if (j < 0) begin
    bound = launch_bound(0, free, cyc);
    joined_fail(kind, $sformatf("%s: nothing of session 0 resent after the third duplicate ACK at %0d; expected a resend with its first beat by %0d",
                                what, t3, bound));
    result = "no resend after t3";
    return;
  end
  bound = launch_bound(0, free, flog_offer[j]);
  if (flog_offer[j] > bound)
    joined_fail(kind, $sformatf("%s: first resend of session 0 after the third duplicate ACK at %0d offered at %0d; expected by %0d",
                                what, t3, flog_offer[j], bound));
  else if (reached) begin
    joined_in_bound[kind]++;
    if (flog_offer[j] - t3 < joined_least[kind]) joined_least[kind] = flog_offer[j] - t3;
    if (flog_offer[j] - t3 > joined_most[kind]) joined_most[kind] = flog_offer[j] - t3;
    if (bound - flog_offer[j] < joined_slack[kind]) joined_slack[kind] = bound - flog_offer[j];
  end
  result = $sformatf("first resend after t3 at %0d, t3 + %0d, bound %0d", flog_offer[j],
                     flog_offer[j] - t3, bound);
endtask

task automatic joined_note(int kind, bit reached, string why);
  if (reached) begin
    joined_reached[kind]++;
    cover_hit({"c_fast_joined_", joined_cover_names[kind]});
  end else if (joined_missed[kind].len() < 400)
    joined_missed[kind] = {joined_missed[kind], $sformatf(" [round %0d: %s]", joined_rounds[kind] - 1, why)};
endtask

// One walk round on session 0, alone on the wire. Its segments and every resend are lost, so
// that its expiry's walk resends them all, and three window updates of the venue, duplicate
// ACKs, are sent offset cycles after the first beat of the walk's resend of segment place.
// * under way: the walk hands its last segment over after t3 + 8, the latest cycle at which
//   the third duplicate ACK takes effect. The walk serves the fast retransmission: each
//   segment resent once, in order, and nothing more.
// * after the walk: the walk handed its last segment over by t3, so the fast retransmission
//   is owed on its own and resends the oldest segment once more.
// Between the two either outcome is allowed. A resend after t3 is due in every round.
// * last resend: the walk handed its last segment over by t3 and the third duplicate ACK came
//   before that segment's last beat. The walk has no segment left, so the oldest is resent.
// * before the FIN: session 0 is closed first, so its FIN is lost with the segments and the
//   walk resends it after the last segment. The FIN's resend was handed over after t3 + 8, so
//   the walk still owed it when the fast retransmission became owed, and the oldest segment
//   must be resent once more.
task automatic joined_walk_round(int kind, int place, int offset, int count = JOINED_SEGMENTS,
                                 int bytes = JOINED_BYTES);
  oe_msg seg[$];
  oe_seg fin, fin_again;
  int list[$], j, extra, mark, fin_at;
  longint alo, ahi, found, limit, t3, next_lo, last_hand, last_end, fin_hand;
  bit reached, under_way, after, closing;
  string what, why, result;

  closing = kind == JOINED_PARKED;
  what = $sformatf("fast_meets_walk %s round %0d, %0d segments of %0d bytes, duplicate ACKs %0d cycles after the resend of segment %0d",
                   joined_kind_names[kind], joined_rounds[kind], count, bytes, offset, place);
  joined_rounds[kind]++;

  // segments in flight, all lost, and the FIN behind them when closing
  sptr_oe_v_set_ack_delay(0, PENDING_HOLD);
  sptr_oe_v_drop_next(0, 0, JOINED_LOST);
  repeat (count) seg.push_back(race_msg(0, bytes));
  wait_records();
  foreach (seg[i])
    if (seg[i].outcome != OE_OUT_SENT) begin
      tb_fail($sformatf("%s: segment %0d %s", what, i, outcome_name(seg[i].outcome)));
      joined_walk_end(what, closing);
      return;
    end
  fin = null;
  if (closing) begin
    mark = tx_segs.size();
    cmd_close(0);
    tx_wait(0, F_FIN, mark, 2000, {what, ", FIN"}, fin, mark);
    if (fin == null) begin
      joined_walk_end(what, closing);
      return;
    end
  end
  alo = pending_expiry_lo(seg[0].frame_t);
  ahi = pending_expiry_hi(seg[0].frame_t);

  // the walk's resend of segment place, seen from the beats that carry its ports and sequence
  // number
  found = -1;
  limit = ahi + JOINED_WAIT;
  while (rst_n && found < 0 && cyc < limit) begin
    @(negedge clk);
    if (mtx_in_frame && mtx_first_offer >= alo && mtx_bytes.size() >= 42 &&
        session_of_ports({mtx_bytes[34], mtx_bytes[35]}, {mtx_bytes[36], mtx_bytes[37]}) == 0 &&
        {mtx_bytes[38], mtx_bytes[39], mtx_bytes[40], mtx_bytes[41]} == seg[place].frame_seq)
      found = mtx_first_offer;
  end
  if (found < 0) begin
    joined_fail(kind, $sformatf("%s: segment %0d not resent by cycle %0d, the expiry was due by %0d",
                                what, place, cyc, ahi));
    joined_walk_end(what, closing);
    return;
  end
  while (rst_n && cyc < found + offset) @(posedge clk);
  joined_duplicates(seg[0].frame_seq, what, kind, t3);
  if (t3 < 0) begin
    joined_walk_end(what, closing);
    return;
  end

  // every resend until the timer that the expiry restarted could expire again
  next_lo = alo + PENDING_RTO;
  while (rst_n && (cyc < next_lo || mtx_in_frame)) @(posedge clk);
  pending_index();
  joined_resends(alo, next_lo, list);

  // the walk: each segment once and in order
  for (int i = 0; i < count; i++)
    if (i >= list.size())
      joined_fail(kind, $sformatf("%s: the walk resent %0d segments by cycle %0d; segment %0d at %h not resent",
                                  what, list.size(), next_lo, i, seg[i].frame_seq));
    else if (pending_seg_of[flog_offer[list[i]]].seq != seg[i].frame_seq)
      joined_fail(kind, $sformatf("%s: resend %0d of the walk at %0d is %s; expected segment %0d at %h (the walk goes on in order and resends each segment once)",
                                  what, i, flog_offer[list[i]],
                                  joined_segment(seg, pending_seg_of[flog_offer[list[i]]].seq), i,
                                  seg[i].frame_seq));

  // what the ports show of the walk at the third duplicate ACK
  last_hand = -1;
  last_end = -1;
  if (list.size() >= count) begin
    last_hand = pending_early(list[count-1]);
    last_end = pending_seg_of[flog_offer[list[count-1]]].last;
  end
  under_way = last_hand > t3 + 8;
  after = last_hand >= 0 && flog_offer[list[count-1]] - 3 <= t3;

  // the FIN sent again after the walk's last segment
  fin_again = null;
  fin_at = -1;
  fin_hand = -1;
  if (closing && last_hand >= 0) begin
    foreach (flog_offer[i])
      if (fin_at < 0 && flog_offer[i] > flog_offer[list[count-1]] && flog_offer[i] < next_lo &&
          pending_seg_of.exists(flog_offer[i]) && pending_seg_of[flog_offer[i]].session == 0 &&
          pending_seg_of[flog_offer[i]].flags == F_FIN && pending_seg_of[flog_offer[i]].seq == fin.seq)
        fin_at = i;
    if (fin_at < 0)
      joined_fail(kind, $sformatf("%s: the FIN at %h not sent again after the walk's last segment at %0d and before %0d",
                                  what, fin.seq, flog_offer[list[count-1]], next_lo));
    else begin
      fin_again = pending_seg_of[flog_offer[fin_at]];
      fin_hand = pending_early(fin_at);
    end
  end
  extra = list.size() - count;
  if (under_way && extra > 0)
    joined_fail(kind, $sformatf("%s: the walk handed its last segment over from %0d, after the third duplicate ACK took effect by %0d, and %0d more resends followed, the first %s at %0d; expected none",
                                what, last_hand, t3 + 8, extra,
                                joined_segment(seg, pending_seg_of[flog_offer[list[count]]].seq),
                                flog_offer[list[count]]));
  if (!under_way && last_hand >= 0) begin
    if (extra > 1 || (after && extra != 1))
      joined_fail(kind, $sformatf("%s: the walk handed its last segment over at %0d, the third duplicate ACK came at %0d, and %0d resends followed; expected %s",
                                  what, last_hand, t3, extra, after ? "one" : "at most one"));
    else if (extra == 1 && (pending_seg_of[flog_offer[list[count]]].seq != seg[0].frame_seq ||
                            flog_offer[list[count]] <= t3))
      joined_fail(kind, $sformatf("%s: resend after the walk at %0d is %s; expected segment 0 at %h after the third duplicate ACK at %0d",
                                  what, flog_offer[list[count]],
                                  joined_segment(seg, pending_seg_of[flog_offer[list[count]]].seq),
                                  seg[0].frame_seq, t3));
  end

  // a resend after t3, by the bound
  case (kind)
    JOINED_UNDER_WAY: reached = under_way;
    JOINED_LAST: reached = after && t3 < last_end;
    JOINED_PARKED: reached = after && fin_hand > t3 + 8;
    default: reached = after;
  endcase
  j = joined_after(list, t3);
  joined_bound(kind, reached, j, t3, t3 + 8, what, result);
  why = last_hand < 0 ? "the walk did not end" :
        $sformatf("the walk handed its last segment over at %0d, its last beat at %0d, t3 at %0d%s", last_hand,
                  last_end, t3, fin_hand >= 0 ? $sformatf(", the FIN handed over from %0d", fin_hand) : "");
  joined_note(kind, reached, why);
  $display("%s: segments from %0d, expiry %0d to %0d, resend of segment %0d at %0d, third duplicate ACK at %0d; %s; %0d resends; %s",
           what, seg[0].frame_t, alo, ahi, place, found, t3, reached ? {"case shown, ", why} : {"case not shown, ", why},
           list.size(), result);
  joined_walk_end(what, closing);
endtask

// End of a walk round: the next walk delivers everything, which the venue then acknowledges. A
// closed session waits in FIN_WAIT_2 for the venue's ACK of the FIN, and is then aborted and
// opened again for the next round.
task automatic joined_walk_end(string what, bit closing = 0);
  longint limit;
  sptr_oe_v_drop_next(0, 0, 0);
  wait_records();
  limit = cyc + 2 * PENDING_RTO + 4000;
  while (rst_n && cyc < limit && sptr_oe_v_rx_length(0) != sent_bytes(0)) @(posedge clk);
  if (closing) begin
    state_wait(0, OE_ST_FIN_WAIT_2, 3 * PENDING_RTO + 8000, {what, ", ACK of the FIN"});
    while (rst_n && (mtx_in_frame || m_mac_tvalid || rxd_n != 0)) @(posedge clk);
    ev_expect(0, OE_EV_ABORTED);
    cmd_abort(0);
    ev_wait(0, OE_EV_ABORTED, 2000, {what, ", abort"});
    sess_reset_seen(0);
    open_one(0, $urandom, $urandom);
  end else pending_settle(0, what);
  while (rst_n && (mtx_in_frame || m_mac_tvalid || rxd_n != 0)) @(posedge clk);
  repeat (64) @(posedge clk);
endtask

// One expiry round, on the walkers of fast_after_expiry. Session 0 has three segments in flight,
// which the venue keeps unread, and they are sent behind position walker segments so that its
// expiry falls along the walkers' due walks. In an expiry round three window updates of the
// venue, duplicate ACKs, make the last beat of the third land lead cycles before session 0's
// earliest expiry, so that its fast retransmission waits behind the walkers' turns. At the
// latest expiry the venue reads the three segments and acknowledges them, and a new segment of
// session 0, lost, follows at once.
// * expiry: when the ports show that session 0's walk had no turn before the ACK counted and the
//   new segment's commit was processed, the walk finds every segment below the expiry's
//   snd_nxt acknowledged and must resend the new segment, once.
// * no fast: the same without the duplicate ACKs. The walk may resend nothing, and the new
//   segment, above the expiry's snd_nxt, must not be resent before its own timer could expire.
task automatic joined_expiry_round(int kind, int position, int lead);
  oe_msg old[$], walked[$], fresh;
  oe_seg ack;
  int list[$], j, walker, possible, last_old;
  int unsigned old_end;
  longint alo, ahi, lo_min, hi_max, xlo[int], xhi[int], t3, t_a, gate, next_lo, limit, start, free;
  bit reached, bad;
  string what, why, result;

  what = $sformatf("fast_meets_walk %s round %0d, session 0 behind %0d walker segments%s",
                   joined_kind_names[kind], joined_rounds[kind], position,
                   kind == JOINED_EXPIRY ? $sformatf(", third duplicate ACK %0d cycles before the expiry", lead) : "");
  joined_rounds[kind]++;
  pending_fill_done = 1;

  // segments in flight: the walkers' lost, session 0's kept from its venue
  sptr_oe_v_set_ack_delay(0, PENDING_HOLD);
  sptr_oe_v_keep_next(0, JOINED_OLD);
  foreach (pending_walkers[i]) begin
    sptr_oe_v_set_ack_delay(pending_walkers[i], PENDING_HOLD);
    sptr_oe_v_drop_next(pending_walkers[i], 0, pending_segments);
  end
  for (int i = 0; i < pending_segments * pending_walkers.size(); i++) begin
    if (i == position) repeat (JOINED_OLD) old.push_back(race_msg(0, JOINED_OLD_BYTES));
    walked.push_back(race_msg(pending_walkers[i % pending_walkers.size()], PENDING_WALK_BYTES));
  end
  wait_records();
  bad = 0;
  foreach (old[i]) if (old[i].outcome != OE_OUT_SENT) bad = 1;
  foreach (walked[i]) if (walked[i].outcome != OE_OUT_SENT) bad = 1;
  if (sptr_oe_v_rx_length(0) != sent_bytes(0) - JOINED_OLD * JOINED_OLD_BYTES) bad = 1;
  if (bad) begin
    tb_fail($sformatf("%s: a segment was not SENT, or session 0's venue read one", what));
    sptr_oe_v_release(0, cyc);
    pending_end_round(what);
    return;
  end
  old_end = old[JOINED_OLD-1].frame_seq + JOINED_OLD_BYTES;
  start = old[0].frame_t;
  alo = pending_expiry_lo(start);
  ahi = pending_expiry_hi(start);
  lo_min = longint'(1) << 60;
  hi_max = 0;
  foreach (walked[i])
    if (!xlo.exists(walked[i].session)) begin
      xlo[walked[i].session] = pending_expiry_lo(walked[i].frame_t);
      xhi[walked[i].session] = pending_expiry_hi(walked[i].frame_t);
      if (xlo[walked[i].session] < lo_min) lo_min = xlo[walked[i].session];
      if (xhi[walked[i].session] > hi_max) hi_max = xhi[walked[i].session];
    end
  pending_fill_done = 0;
  fork
    pending_fill(lo_min - 8, (hi_max - lo_min + 8) / wire_cycles(54 + PENDING_FILL_BYTES) + 1 + PENDING_DUE + 2);
  join_none

  // the duplicate ACKs
  t3 = -1;
  if (kind == JOINED_EXPIRY) begin
    while (rst_n && cyc < alo - lead - 24) @(posedge clk);
    joined_duplicates(old[0].frame_seq, what, kind, t3);
    if (t3 < 0) begin
      sptr_oe_v_release(0, cyc);
      pending_end_round(what);
      return;
    end
  end

  // at the latest expiry the venue reads the segments and acknowledges them, and the new
  // segment follows
  while (rst_n && cyc < ahi) @(posedge clk);
  @(negedge clk);
  sptr_oe_v_release(0, cyc);
  j = rx_segs.size();
  sptr_oe_v_set_rcv_window(0, venue_window[0], cyc);
  venue_next_frame(0, j, 400, what, ack);
  sptr_oe_v_drop_next(0, 0, 1);
  pending_spec(0, PENDING_NEW_BYTES, fresh);
  limit = cyc + 2000;
  while (rst_n && !fresh.framed && cyc < limit) @(posedge clk);
  if (ack == null || ack.ack != old_end || !fresh.framed) begin
    tb_fail($sformatf("%s: no venue ACK of session 0's segments up to %h, or no frame of the new segment",
                      what, old_end));
    pending_end_round(what);
    return;
  end
  t_a = ack.last;

  // every resend until the new segment's own timer could expire
  next_lo = (t_a > fresh.frame_t ? t_a : fresh.frame_t) + PENDING_RTO;
  while (rst_n && (cyc < next_lo || mtx_in_frame)) @(posedge clk);
  pending_end_round(what);
  pending_index();
  joined_resends(start, next_lo, list);

  // each segment at most once and in order, and none whose ACK counted at its hand-over
  last_old = -1;
  foreach (list[i]) begin
    oe_seg g;
    int k;
    g = pending_seg_of[flog_offer[list[i]]];
    k = -1;
    foreach (old[m]) if (old[m].frame_seq == g.seq) k = m;
    if (g.seq == fresh.frame_seq) k = JOINED_OLD;
    if (k <= last_old)
      joined_fail(kind, $sformatf("%s: resend at %0d is %s, after %s; each segment at most once and in order",
                                  what, flog_offer[list[i]], k < JOINED_OLD ? joined_segment(old, g.seq) : "the new segment",
                                  last_old < 0 ? "nothing" : last_old < JOINED_OLD ? joined_segment(old, old[last_old].frame_seq) : "the new segment"));
    if (k < JOINED_OLD && pending_early(list[i]) >= t_a + RACE_COUNTS)
      joined_fail(kind, $sformatf("%s: %s resent at %0d, handed over from %0d; the venue's ACK at %0d counted from %0d",
                                  what, joined_segment(old, g.seq), flog_offer[list[i]], pending_early(list[i]),
                                  t_a, t_a + RACE_COUNTS));
    if (k == JOINED_OLD && kind == JOINED_NONE)
      joined_fail(kind, $sformatf("%s: the new segment at %h, above the expiry's snd_nxt %h, resent at %0d with no fast retransmission owed; its own timer expires from %0d",
                                  what, fresh.frame_seq, old_end, flog_offer[list[i]], next_lo));
    if (k > last_old) last_old = k;
  end

  // what the ports show: session 0's walk had no turn until the ACK counted and the new
  // segment's commit was processed, because a walker was due throughout with its walk owed and
  // session 0 was not due
  free = (t_a + RACE_COUNTS > fresh.frame_t + 8) ? t_a + RACE_COUNTS : fresh.frame_t + 8;
  gate = free;
  reached = 0;
  why = "";
  walker = -1;
  possible = 0;
  if (kind == JOINED_EXPIRY && t3 + 8 >= alo)
    why = $sformatf("the third duplicate ACK at %0d may have taken effect after the expiry from %0d", t3, alo);
  else if (list.size() > 0 && pending_early(list[0]) <= gate)
    why = $sformatf("session 0 resent at %0d", flog_offer[list[0]]);
  else begin
    possible = pending_possible(kind == JOINED_EXPIRY ? t3 + 1 : alo, gate);
    if (possible >= PENDING_DUE)
      why = $sformatf("session 0 may have counted %0d frames of higher classes", possible);
    else begin
      walker = pending_due_walker(xlo, xhi, kind == JOINED_EXPIRY ? t3 + 1 : alo, gate, gate);
      if (walker < 0) why = "no walker was surely due and owed throughout";
      else reached = 1;
    end
  end

  // the resend the rule asks for
  result = "";
  if (kind == JOINED_EXPIRY) begin
    // Where the ports do not show the walk waiting, it may have read past every segment before
    // the new one was committed and ended with nothing to resend, so a resend is then judged
    // only when there is one.
    j = joined_after(list, t3);
    if (t3 + 8 < alo && (reached || j >= 0)) begin
      if ((j < 0 || pending_seg_of[flog_offer[j]].seq == fresh.frame_seq) && free > t3 + 8)
        joined_bound(kind, reached, j, t3, free, what, result);
      else joined_bound(kind, reached, j, t3, t3 + 8, what, result);
    end else result = "no resend after t3";
    if (reached && (list.size() != 1 || pending_seg_of[flog_offer[list[0]]].seq != fresh.frame_seq))
      joined_fail(kind, $sformatf("%s: %0d resends of session 0 by %0d%s; the walk found every segment below the expiry's snd_nxt acknowledged and must resend the new segment at %h once",
                                  what, list.size(), next_lo,
                                  list.size() > 0 ? $sformatf(", the first %s at %0d",
                                                              pending_seg_of[flog_offer[list[0]]].seq == fresh.frame_seq ? "the new segment" :
                                                              joined_segment(old, pending_seg_of[flog_offer[list[0]]].seq),
                                                              flog_offer[list[0]]) : "",
                                  fresh.frame_seq));
  end else begin
    if (reached && list.size() != 0)
      joined_fail(kind, $sformatf("%s: %0d resends of session 0 by %0d, the first at %0d; the walk found every segment acknowledged and no fast retransmission was owed",
                                  what, list.size(), next_lo, flog_offer[list[0]]));
    if (reached && list.size() == 0) joined_in_bound[kind]++;
    result = "";
  end
  joined_note(kind, reached, why);
  $display("%s: segments of session 0 from %0d, its expiry %0d to %0d, %svenue ACK at %0d, new segment %h with T %0d; %s; %0d resends%s",
           what, start, alo, ahi, t3 >= 0 ? $sformatf("third duplicate ACK at %0d, ", t3) : "", t_a,
           fresh.frame_seq, fresh.frame_t,
           reached ? $sformatf("walk waiting, walker %0d due, session 0 counted at most %0d", walker, possible)
                   : {"case not shown, ", why},
           list.size(), result == "" ? "" : {"; ", result});
endtask

task automatic t_fast_meets_walk();
  int total, step;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  tm_rto_init = PENDING_RTO;
  tm_rto_min = PENDING_RTO;
  tm_rto_max = PENDING_RTO;
  tm_retry_max = 15;
  tm_time_wait = 50;
  reg_wr(OE_REG_PRESCALE, 0);
  reg_wr(OE_REG_RTO_INIT, PENDING_RTO);
  reg_wr(OE_REG_RTO_MIN, PENDING_RTO);
  reg_wr(OE_REG_RTO_MAX, PENDING_RTO);
  reg_wr(OE_REG_RETRY_MAX, 15);
  reg_wr(OE_REG_TIME_WAIT, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(SESSIONS);
  ev_drain("after the open");
  pending_walkers.delete();
  if (SESSIONS >= 8) begin
    pending_walkers = '{1, 4, 5};
    pending_segments = 6;
  end else begin
    pending_walkers = '{1};
    pending_segments = 12;
  end
  foreach (joined_rounds[k]) begin
    joined_rounds[k] = 0;
    joined_reached[k] = 0;
    joined_in_bound[k] = 0;
    joined_failed[k] = 0;
    joined_least[k] = longint'(1) << 60;
    joined_most[k] = 0;
    joined_slack[k] = longint'(1) << 60;
    joined_missed[k] = "";
  end
  pending_watch = null;
  flog_run = 1;
  fork
    frame_log_monitor();
  join_none

  // the third duplicate ACK along the walk, then after it
  for (int place = 0; place < JOINED_SEGMENTS - 1 && rst_n; place++)
    for (int offset = 0; offset <= 40 && rst_n; offset += 20) joined_walk_round(JOINED_UNDER_WAY, place, offset);
  for (int offset = 80; offset <= 160 && rst_n; offset += 40)
    joined_walk_round(JOINED_AFTER, JOINED_SEGMENTS - 1, offset);

  // the third duplicate ACK around the hand-over of the walk's last segment
  for (int offset = JOINED_NEAR_FIRST; offset <= JOINED_NEAR_LAST && rst_n; offset += 2)
    joined_walk_round(JOINED_LAST, JOINED_SEGMENTS - 2, offset);
  for (int offset = 0; offset <= JOINED_SHORT_LAST && rst_n; offset++)
    joined_walk_round(JOINED_LAST, JOINED_SHORT - 2, offset, JOINED_SHORT, JOINED_SHORT_BYTES);

  // the expiry along the walkers' due walks, with and without the fast retransmission owed
  total = pending_segments * pending_walkers.size();
  step = (total * 2 / 3 - total / 3) / 5;
  if (step < 1) step = 1;
  for (int p = total / 3; p <= total * 2 / 3 + 1 && rst_n; p += step)
    for (int lead = 40; lead <= 200 && rst_n; lead += 160) joined_expiry_round(JOINED_EXPIRY, p, lead);
  for (int p = total / 3; p <= total * 2 / 3 + 1 && rst_n; p += 2 * step) joined_expiry_round(JOINED_NONE, p, 0);

  // the same with the FIN in flight, last because each round closes session 0 and opens it again
  for (int offset = JOINED_NEAR_FIRST; offset <= JOINED_NEAR_LAST && rst_n; offset += 2)
    joined_walk_round(JOINED_PARKED, JOINED_SEGMENTS - 2, offset);
  for (int offset = 0; offset <= JOINED_SHORT_LAST && rst_n; offset++)
    joined_walk_round(JOINED_PARKED, JOINED_SHORT - 2, offset, JOINED_SHORT, JOINED_SHORT_BYTES);
  flog_run = 0;

  foreach (joined_kind_names[k]) begin
    if (k == JOINED_NONE)
      $display("fast_meets_walk %s: %0d rounds, %0d shown in their case, %0d of them resent nothing, %0d failed checks",
               joined_kind_names[k], joined_rounds[k], joined_reached[k], joined_in_bound[k], joined_failed[k]);
    else
      $display("fast_meets_walk %s: %0d rounds, %0d shown in their case, %0d of them resent within the bound, %0d failed checks; first resend %0d to %0d cycles after the third duplicate ACK, at least %0d cycles inside the bound",
               joined_kind_names[k], joined_rounds[k], joined_reached[k], joined_in_bound[k], joined_failed[k],
               joined_in_bound[k] > 0 ? joined_least[k] : -1, joined_in_bound[k] > 0 ? joined_most[k] : -1,
               joined_in_bound[k] > 0 ? joined_slack[k] : -1);
    if (joined_missed[k] != "") $display("fast_meets_walk %s: rounds not counted:%s", joined_kind_names[k], joined_missed[k]);
  end
  foreach (joined_kind_names[k])
    if (joined_reached[k] == 0)
      tb_fail($sformatf("fast_meets_walk: no %s round reached its case", joined_kind_names[k]));
  foreach (joined_failed[k])
    if (joined_failed[k] > PENDING_REPORTED)
      tb_fail($sformatf("fast_meets_walk: %0d failed checks in %s rounds, the first %0d reported",
                        joined_failed[k], joined_kind_names[k], PENDING_REPORTED));
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_set_ack_delay(s, 0);
  sess_finish("fast_meets_walk");
endtask

task automatic run_rtx(input string name, output bit found);
  found = 1;
  case (name)
    "rtx_ack_race": t_rtx_ack_race();
    "rtx_carries_ack": t_rtx_carries_ack();
    "fast_after_expiry": t_fast_after_expiry();
    "fast_meets_walk": t_fast_meets_walk();
    default: found = 0;
  endcase
endtask
