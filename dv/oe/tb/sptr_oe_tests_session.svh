// SET-UP OF THE SESSION TESTS

// Timers run on ticks of 10 cycles here, so every timeout is a few hundred cycles.
localparam SESS_TICK = 10;

// model settings and venue counters used here
localparam WIN_TIMER_LATE = 4;
localparam VC_PROBES = 6;
localparam VC_CHALLENGES = 11;

int tm_rto_init;
int tm_rto_min;
int tm_rto_max;
int tm_retry_max;
int tm_time_wait;

task automatic timers_set(int rto_init, int rto_min, int rto_max, int retry_max, int time_wait);
  tm_rto_init  = rto_init;
  tm_rto_min   = rto_min;
  tm_rto_max   = rto_max;
  tm_retry_max = retry_max;
  tm_time_wait = time_wait;
  reg_wr(OE_REG_PRESCALE, SESS_TICK - 1);
  reg_wr(OE_REG_RTO_INIT, rto_init);
  reg_wr(OE_REG_RTO_MIN, rto_min);
  reg_wr(OE_REG_RTO_MAX, rto_max);
  reg_wr(OE_REG_RETRY_MAX, retry_max);
  reg_wr(OE_REG_TIME_WAIT, time_wait);
endtask

// Timers first, then the sessions; ACK_DELAY is long, so an ACK sent within a few cycles of
// a segment can only be one that the rules send at once.
task automatic sess_setup(int count, int rto_init = 40, int rto_max = 120, int retry_max = 6,
                          int time_wait = 50);
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  timers_set(rto_init, 20, rto_max, retry_max, time_wait);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(count);
  ev_drain("after the open");
endtask

// FRAMES OF A SESSION

localparam bit [7:0] F_ACK = 1 << OE_TCP_ACK;
localparam bit [7:0] F_FIN = (1 << OE_TCP_FIN) | (1 << OE_TCP_ACK);
localparam bit [7:0] F_RST = (1 << OE_TCP_RST) | (1 << OE_TCP_ACK);
localparam bit [7:0] F_SYN = 1 << OE_TCP_SYN;
localparam bit [7:0] F_DATA = (1 << OE_TCP_ACK) | (1 << OE_TCP_PSH);

// cycles from the last beat of a segment to the first beat of the ACK it owes at once, with
// the wire idle and nothing else owed
localparam ACK_AT_ONCE = 12;

// Next frame of session s on m_mac with exactly these flags, from index from of the log
task automatic tx_wait(int s, bit [7:0] flags, int from, int limit, string what, output oe_seg g,
                       output int index, input bit quiet = 0);
  longint deadline;
  deadline = cyc + limit;
  g = null;
  index = from;
  while (rst_n && cyc < deadline) begin
    for (; index < tx_segs.size(); index++)
      if (tx_segs[index].session == s && tx_segs[index].flags == flags) begin
        g = tx_segs[index];
        index++;
        return;
      end
    @(posedge clk);
  end
  if (!quiet)
    tb_fail($sformatf("%s: no frame of session %0d with flags %h within %0d cycles", what, s, flags,
                      limit));
endtask

task automatic venue_wait(int s, bit [7:0] mask, bit [7:0] flags, int from, int limit, string what,
                       output oe_seg g, output int index);
  longint deadline;
  deadline = cyc + limit;
  g = null;
  index = from;
  while (rst_n && cyc < deadline) begin
    for (; index < rx_segs.size(); index++)
      if (rx_segs[index].session == s && (rx_segs[index].flags & mask) == flags) begin
        g = rx_segs[index];
        index++;
        return;
      end
    @(posedge clk);
  end
  tb_fail($sformatf("%s: no venue frame of session %0d with flags %h within %0d cycles", what, s,
                    flags, limit));
endtask

// Index in the log just after the message frame of m
function automatic int after_frame(oe_msg m);
  for (int i = tx_segs.size() - 1; i >= 0; i--)
    if (tx_segs[i].session == m.session && tx_segs[i].offered == m.frame_start) return i + 1;
  return tx_segs.size();
endfunction

// Frames of session s with these flags in the log from index from
function automatic int tx_count(int s, bit [7:0] flags, int from, int length = -1);
  int n;
  n = 0;
  for (int i = from; i < tx_segs.size(); i++)
    if (tx_segs[i].session == s && tx_segs[i].flags == flags &&
        (length < 0 || tx_segs[i].length == length))
      n++;
  return n;
endfunction

// No frame of session s for the given cycles
task automatic tx_none(int s, int cycles, string what);
  int from;
  from = tx_segs.size();
  repeat (cycles) @(posedge clk);
  for (int i = from; i < tx_segs.size(); i++)
    if (tx_segs[i].session == s)
      tb_fail($sformatf("%s: session %0d sent a frame with flags %h at cycle %0d", what, s,
                        tx_segs[i].flags, tx_segs[i].offered));
endtask

// An interval measured at the ports against a timeout in ticks. The expiry may come up to a
// tick early, because the timer starts inside a tick, and late by the scan of every session
// and the launch of the frame behind a frame already on the wire.
function automatic longint late_slack();
  return 2 * SESS_TICK + SESSIONS + 160;
endfunction

task automatic check_timeout(string what, longint measured, int least, int most);
  longint low, high;
  low  = longint'(least) * SESS_TICK - SESS_TICK - 8;
  high = longint'(most) * SESS_TICK + late_slack();
  $display("%s: %0d cycles, timeout %0d to %0d ticks", what, measured, least, most);
  if (measured < low || measured > high)
    tb_fail($sformatf("%s: %0d cycles, expected %0d to %0d for a timeout of %0d to %0d ticks", what,
                      measured, low, high, least, most));
endtask

// Records in and every byte acknowledged both ways, without waiting for the links to fall
// quiet, for tests in which probes or resends never stop
task automatic wait_settled(int limit, string what);
  longint deadline;
  deadline = cyc + limit;
  wait_records();
  while (rst_n && cyc < deadline && !sessions_settled()) @(posedge clk);
  if (!sessions_settled()) tb_fail($sformatf("%s: traffic not settled in %0d cycles", what, limit));
endtask

// The model's RTO of a session, in ticks
task automatic model_rto(int s, output int least, output int most);
  sptr_oe_m_rto(s, least, most);
endtask

function automatic int min_int(int a, int b);
  return a < b ? a : b;
endfunction

// One message of the session, waited for until its record
task automatic send_one(int s, int length, output oe_msg m, input bit spec = 0);
  m = new_msg(s, spec, length);
  build_beats(m);
  send(m);
  if (spec) give_verdict(m, 1, VM_NOW, 0);
  wait_record(m);
endtask

task automatic expect_outcome(oe_msg m, int outcome, string what);
  wait_record(m);
  if (m.outcome != outcome)
    tb_fail($sformatf("%s: message %0d of session %0d is %s, expected %s", what, m.id, m.session,
                      outcome_name(m.outcome), outcome_name(outcome)));
endtask

// Quiet end of a session test: events, counters and the model's view of every register
task automatic sess_finish(string what);
  wait_quiet();
  ev_drain(what);
  counters_check(what);
  for (int s = 0; s < SESSIONS; s++) if (sess_known[s] == 1) seq_check(s, what);
endtask

// RETRANSMISSION TIMEOUT, BACKOFF, RTT AND KARN'S RULE

// A lost segment and two lost retransmissions: each resend repeats the segment, after
// RTO_INIT, twice that, and RTO_MAX. Then venue ACKs that come late give RTT samples, and the
// next loss is resent after the RTO that the samples gave. Then an ACK slower than the RTO
// makes a spurious retransmission, whose ACK gives no sample, so the doubled RTO stays.
task automatic t_rto_backoff();
  oe_msg m;
  oe_seg g, prev;
  int mark, index, least, most, before_least, before_most;
  longint start;
  sess_setup(2, 40, 120, 8);

  // lost three times
  sptr_oe_v_drop_next(0, 0, 3);
  mark = tx_segs.size();
  send_one(0, 100, m);
  expect_outcome(m, OE_OUT_SENT, "first message");
  mark = after_frame(m);
  start = m.frame_t;
  prev = null;
  for (int i = 0; i < 3; i++) begin
    int timeout;
    tx_wait(0, F_DATA, mark, 4000, $sformatf("retransmission %0d", i + 1), g, mark);
    if (g == null) break;
    if (g.seq != m.frame_seq || g.length != 100)
      tb_fail($sformatf("retransmission %0d at %h of %0d bytes, the segment was at %h of 100",
                        i + 1, g.seq, g.length, m.frame_seq));
    if (g.cls != TX_RETRANSMIT) tb_fail($sformatf("retransmission %0d: class %0d", i + 1, g.cls));
    timeout = min_int(tm_rto_init << i, tm_rto_max);
    check_timeout($sformatf("retransmission %0d after the %s", i + 1,
                            i == 0 ? "commit" : "previous expiry"),
                  g.offered - start, timeout, timeout);
    start = g.offered;
    prev = g;
  end
  wait_quiet();
  if (sptr_oe_m_retransmits(0) != 3)
    tb_fail($sformatf("model counts %0d retransmissions, 3 were sent", sptr_oe_m_retransmits(0)));

  // RTT samples from a venue that acknowledges after 600 cycles, under a higher RTO_MAX
  reg_wr(OE_REG_RTO_MAX, 600);
  tm_rto_max = 600;
  sptr_oe_v_set_ack_delay(0, 600);
  for (int i = 0; i < 4; i++) begin
    send_one(0, 64, m);
    wait_quiet();
  end
  sptr_oe_v_set_ack_delay(0, 0);
  model_rto(0, least, most);
  $display("RTO after four samples of about 60 ticks: %0d to %0d ticks", least, most);
  if (most <= 2 * tm_rto_init)
    tb_fail($sformatf("model RTO %0d to %0d ticks after samples of 60 ticks", least, most));
  sptr_oe_v_drop_next(0, 0, 1);
  mark = tx_segs.size();
  send_one(0, 64, m);
  tx_wait(0, F_DATA, after_frame(m), 8000, "retransmission after the samples", g, index);
  if (g != null) check_timeout("retransmission after RTT samples", g.offered - m.frame_t, least, most);
  wait_quiet();

  // Karn's rule
  model_rto(0, before_least, before_most);
  sptr_oe_v_set_ack_delay(0, before_most * SESS_TICK + 1500);
  mark = tx_segs.size();
  send_one(0, 64, m);
  tx_wait(0, F_DATA, after_frame(m), before_most * SESS_TICK + 1000, "spurious retransmission", g,
          index);
  wait_quiet();
  sptr_oe_v_set_ack_delay(0, 0);
  model_rto(0, least, most);
  $display("RTO before the spurious retransmission %0d to %0d, after %0d to %0d ticks",
           before_least, before_most, least, most);
  if (least < min_int(2 * before_least, tm_rto_max) - 1)
    tb_fail($sformatf("model RTO %0d after a backoff from %0d without a sample", least,
                      before_least));
  sptr_oe_v_drop_next(0, 0, 1);
  mark = tx_segs.size();
  send_one(0, 64, m);
  tx_wait(0, F_DATA, after_frame(m), tm_rto_max * SESS_TICK + 2000,
          "retransmission after Karn's rule", g, index);
  if (g != null)
    check_timeout("retransmission after a retransmitted segment's ACK", g.offered - m.frame_t,
                  least, most);
  sess_finish("rto_backoff");
endtask

// FAST RETRANSMIT

// The first of six segments is lost; the venue's duplicate ACKs for the others bring one
// resend of it long before the timeout, and the timer and RTO are left alone.
task automatic t_fast_retransmit();
  oe_msg m[6];
  oe_seg g;
  int mark, rmark, index, dups, least, most, least_after, most_after;
  sess_setup(2, 400, 1000, 8);
  sptr_oe_v_set_ack_delay(0, 0);
  model_rto(0, least, most);
  sptr_oe_v_drop_next(0, 0, 1);
  mark = tx_segs.size();
  rmark = rx_segs.size();
  for (int i = 0; i < 6; i++) begin
    m[i] = new_msg(0, 0, 64);
    build_beats(m[i]);
    send(m[i]);
  end
  wait_record(m[5]);
  tx_wait(0, F_DATA, after_frame(m[5]), 3000, "fast retransmission", g, index);
  if (g != null) begin
    if (g.seq != m[0].frame_seq)
      tb_fail($sformatf("fast retransmission at %h, the lost segment is at %h", g.seq,
                        m[0].frame_seq));
    if (g.offered - m[0].frame_t > tm_rto_init * SESS_TICK / 2)
      tb_fail($sformatf("fast retransmission %0d cycles after the commit, RTO is %0d cycles",
                        g.offered - m[0].frame_t, tm_rto_init * SESS_TICK));
  end
  dups = 0;
  for (int i = rmark; i < rx_segs.size(); i++)
    if (rx_segs[i].session == 0 && rx_segs[i].ack == m[0].frame_seq && rx_segs[i].length == 0)
      dups++;
  if (dups < 3) tb_fail($sformatf("the venue sent %0d duplicate ACKs, 3 at least needed", dups));
  wait_quiet();
  repeat (2 * tm_rto_init * SESS_TICK) @(posedge clk);
  if (tx_count(0, F_DATA, mark) != 7)
    tb_fail($sformatf("%0d data frames for 6 messages and one fast retransmission",
                      tx_count(0, F_DATA, mark)));
  model_rto(0, least_after, most_after);
  $display("fast retransmit: %0d duplicate ACKs, RTO %0d to %0d before, %0d to %0d after", dups,
           least, most, least_after, most_after);
  sess_finish("fast_retransmit");
endtask

// RETRY_RESET AGAINST A SILENT VENUE

// RETRY_MAX expiries without an answer: RETRY_MAX - 1 resends with backoff, then RST, CLOSED
// and RETRY_RESET. A RETRY_MAX of 0 acts as 1: the first expiry resets.
task automatic retry_case(int s, int retry_max);
  oe_msg m;
  oe_seg g;
  int mark, index, resends, expected;
  longint start;
  reg_wr(OE_REG_RETRY_MAX, retry_max);
  tm_retry_max = retry_max;
  expected = (retry_max == 0) ? 0 : retry_max - 1;
  sptr_oe_v_set_silent(s, 1);
  mark = tx_segs.size();
  send_one(s, 200, m);
  expect_outcome(m, OE_OUT_SENT, "message to a silent venue");
  mark = after_frame(m);
  start = m.frame_t;
  ev_expect(s, OE_EV_RETRY_RESET);
  resends = 0;
  for (int i = 0; i <= expected; i++) begin
    int timeout;
    timeout = min_int(tm_rto_init << i, tm_rto_max);
    if (i < expected) begin
      tx_wait(s, F_DATA, mark, 2 * timeout * SESS_TICK + 1000,
              $sformatf("session %0d resend %0d", s, i + 1), g, mark);
      if (g == null) return;
      resends++;
      if (g.seq != m.frame_seq) tb_fail($sformatf("resend at %h, segment at %h", g.seq, m.frame_seq));
    end else begin
      tx_wait(s, F_RST, mark, 2 * timeout * SESS_TICK + 1000, $sformatf("session %0d RST", s), g,
              index);
      if (g == null) return;
      if (g.seq != m.frame_seq + 200)
        tb_fail($sformatf("RST at %h, snd_nxt is %h", g.seq, m.frame_seq + 200));
      sess_reset_seen(s);
    end
    check_timeout($sformatf("session %0d expiry %0d", s, i + 1), g.offered - start, timeout,
                  timeout);
    start = g.offered;
  end
  if (tx_count(s, F_DATA, mark) != 0)
    tb_fail($sformatf("session %0d: %0d resends after the RST", s, tx_count(s, F_DATA, mark)));
  ev_wait(s, OE_EV_RETRY_RESET, 2000, "retry reset");
  state_check(s, OE_ST_CLOSED, "after RETRY_RESET");
  sess_known[s] = 2;
  send_one(s, 20, m);
  expect_outcome(m, OE_OUT_STATE, "message after RETRY_RESET");
  sptr_oe_v_set_silent(s, 0);
  $display("session %0d, RETRY_MAX %0d: %0d resends, then RST", s, retry_max, resends);
endtask

task automatic t_retry_reset();
  sess_setup(3, 40, 120, 4);
  retry_case(0, 4);
  retry_case(1, 0);
  retry_case(2, 1);
  sess_finish("retry_reset");
endtask

// ZERO WINDOW, DESIGN REVIEW E5

// The venue's window closes with everything acknowledged. Probes at snd_una - 1 back off to
// RTO_MAX and are answered for many RTO_MAX periods, far more than RETRY_MAX expiries, and the
// session stays up. A message then is refused for the window. On session 1 the window opens
// again and the probes stop. Then session 0's venue falls silent, and RETRY_MAX unanswered
// expiries reset it.
task automatic t_e5_zero_window();
  oe_msg m;
  oe_seg g;
  int mark, probes, index;
  longint last, start, stop;
  venue_window[0] = 1000;
  venue_window[1] = 1000;
  sess_setup(2, 40, 100, 4);
  for (int s = 0; s < 2; s++) sptr_oe_v_set_rcv_window(s, 0, cyc);
  mark = tx_segs.size();
  for (int s = 0; s < 2; s++) begin
    send_one(s, 512, m);
    expect_outcome(m, OE_OUT_SENT, "first half of the window");
    send_one(s, 488, m);
    expect_outcome(m, OE_OUT_SENT, "second half of the window");
  end
  wait_settled(5000, "window filled");
  repeat (16) @(posedge clk);
  for (int s = 0; s < 2; s++)
    reg_check(sreg(s, OE_SR_WINDOW), 32'hFFFF, 0, $sformatf("session %0d peer window at cycle %0d", s, cyc));
  start = cyc;

  // answered probes for ten RTO_MAX periods
  send_one(0, 10, m);
  expect_outcome(m, OE_OUT_WINDOW, "message into a zero window");
  mark = tx_segs.size();
  last = -1;
  probes = 0;
  while (cyc < start + 10 * tm_rto_max * SESS_TICK) begin
    tx_wait(0, F_ACK, mark, 2 * tm_rto_max * SESS_TICK, "probe", g, mark);
    if (g == null) break;
    if (g.length != 0 || g.seq != sptr_oe_m_snd_una(0) - 1) continue;
    probes++;
    if (last >= 0 && g.offered - last > longint'(tm_rto_max) * SESS_TICK + late_slack())
      tb_fail($sformatf("probe %0d comes %0d cycles after the one before, RTO_MAX is %0d cycles",
                        probes, g.offered - last, tm_rto_max * SESS_TICK));
    last = g.offered;
    if (probes == 3) begin
      sptr_oe_v_set_rcv_window(1, 4000, cyc);
      stop = cyc;
    end
  end
  $display("e5: %0d answered probes in %0d cycles, RETRY_MAX %0d", probes, cyc - start,
           tm_retry_max);
  if (probes < tm_retry_max + 4)
    tb_fail($sformatf("%0d probes in ten RTO_MAX periods", probes));
  state_check(0, OE_ST_ESTABLISHED, "after answered probes");
  if (sptr_oe_v_count(0, VC_PROBES) < probes - 1)
    tb_fail($sformatf("the venue answered %0d probes of %0d", sptr_oe_v_count(0, VC_PROBES),
                      probes));

  // session 1: the window opened, so its probes stopped and data flows
  begin
    int late;
    late = 0;
    for (int i = 0; i < tx_segs.size(); i++)
      if (tx_segs[i].session == 1 && tx_segs[i].length == 0 && tx_segs[i].flags == F_ACK &&
          tx_segs[i].offered > stop + 2 * tm_rto_max * SESS_TICK)
        late++;
    if (late > 0) tb_fail($sformatf("session 1: %0d probes after its window opened", late));
  end
  send_one(1, 300, m);
  expect_outcome(m, OE_OUT_SENT, "message after the window opened");

  // silence
  sptr_oe_v_set_silent(0, 1);
  mark = tx_segs.size();
  ev_expect(0, OE_EV_RETRY_RESET);
  tx_wait(0, F_RST, mark, (tm_retry_max + 2) * tm_rto_max * SESS_TICK, "RST after silent probes", g,
          index);
  if (g != null) begin
    probes = 0;
    for (int i = mark; i < index; i++)
      if (tx_segs[i].session == 0 && tx_segs[i].flags == F_ACK && tx_segs[i].length == 0) probes++;
    $display("e5: %0d unanswered probes, then RST", probes);
    if (probes < tm_retry_max - 1 || probes > tm_retry_max)
      tb_fail($sformatf("%0d probes to a silent venue before the RST, RETRY_MAX %0d", probes,
                        tm_retry_max));
    sess_reset_seen(0);
  end
  ev_wait(0, OE_EV_RETRY_RESET, 4000, "silent probes");
  state_check(0, OE_ST_CLOSED, "after silent probes");
  sptr_oe_v_set_silent(0, 0);
  sess_finish("e5_zero_window");
endtask

// RST AND SYN, RFC 5961

// An ACK of session s sent within a few cycles of the venue frame at index at
task automatic challenge_check(int s, int at, int mark, string what);
  oe_seg g;
  int index;
  tx_wait(s, F_ACK, mark, 400, what, g, index);
  if (g == null) return;
  $display("%s: challenge ACK offered %0d cycles after the segment's last beat", what,
           g.offered - rx_segs[at].last);
  if (g.offered - rx_segs[at].last > 64)
    tb_fail($sformatf("%s: challenge ACK %0d cycles after the segment", what,
                      g.offered - rx_segs[at].last));
  if (g.ack != sptr_oe_m_rcv_nxt(s))
    tb_fail($sformatf("%s: challenge ACK number %h, rcv_nxt %h", what, g.ack, sptr_oe_m_rcv_nxt(s)));
endtask

task automatic t_rst_rfc5961();
  oe_msg m;
  oe_seg g;
  int mark, rmark, index, challenges;
  int out_offsets[3] = '{65535 + 200, 70000, -100};
  sess_setup(4);
  for (int s = 0; s < 4; s++) sptr_oe_v_send(s, 300, cyc);
  wait_quiet();
  challenges = sptr_oe_v_count(0, VC_CHALLENGES);

  // SYN in ESTABLISHED
  mark = tx_segs.size();
  rmark = rx_segs.size();
  sptr_oe_v_send_syn(0, cyc);
  venue_wait(0, F_SYN, F_SYN, rmark, 2000, "SYN", g, index);
  if (g != null) challenge_check(0, index - 1, mark, "SYN in ESTABLISHED");
  wait_quiet();

  // RST inside the window
  mark = tx_segs.size();
  rmark = rx_segs.size();
  sptr_oe_v_send_rst(0, 100, 1, cyc);
  venue_wait(0, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 2000, "RST in window", g, index);
  if (g != null) challenge_check(0, index - 1, mark, "RST inside the window");
  wait_quiet();
  if (sptr_oe_v_count(0, VC_CHALLENGES) != challenges + 2)
    tb_fail($sformatf("the venue saw %0d challenge ACKs, 2 expected",
                      sptr_oe_v_count(0, VC_CHALLENGES) - challenges));
  state_check(0, OE_ST_ESTABLISHED, "after a SYN and an RST in the window");

  // RSTs outside the window, without and with the ACK flag, and below rcv_nxt
  foreach (out_offsets[i]) begin
    rmark = rx_segs.size();
    sptr_oe_v_send_rst(0, out_offsets[i], i != 1, cyc);
    venue_wait(0, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 2000,
               $sformatf("RST at rcv_nxt %0d", out_offsets[i]), g, index);
    tx_none(0, 600, $sformatf("RST at rcv_nxt %0d", out_offsets[i]));
  end
  state_check(0, OE_ST_ESTABLISHED, "after RSTs outside the window");

  // RST at rcv_nxt
  mark = tx_segs.size();
  rmark = rx_segs.size();
  ev_expect(1, OE_EV_PEER_RST);
  sptr_oe_v_send_rst(1, 0, 1, cyc);
  venue_wait(1, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 2000, "RST at rcv_nxt", g, index);
  sess_reset_seen(1);
  tx_none(1, 1000, "RST at rcv_nxt");
  ev_wait(1, OE_EV_PEER_RST, 2000, "RST at rcv_nxt");
  state_check(1, OE_ST_CLOSED, "after an RST at rcv_nxt");
  sess_known[1] = 2;
  send_one(1, 40, m);
  expect_outcome(m, OE_OUT_STATE, "message after PEER_RST");

  // an RST in CLOSED is dropped
  sptr_oe_v_send_rst(1, 0, 1, cyc);
  tx_none(1, 1000, "RST in CLOSED");

  // the other sessions carry on
  for (int i = 0; i < 20; i++) send_msg(i % 4 == 1 ? 0 : i % 4, i % 2, rand_length(), 0, 1, VM_NOW, 10);
  for (int s = 0; s < 4; s++) if (s != 1) sptr_oe_v_send(s, 500, cyc);
  sess_finish("rst_rfc5961");
endtask

// CLOSE BY US

// Close with data acknowledged late: FIN at the end of the data, FIN_WAIT_1 while the ACK of
// the FIN is lost, the FIN again on expiry, FIN_WAIT_2 on its ACK, TIME_WAIT on the peer's FIN (ACKed at once), CLOSED with the CLOSED event after
// TIME_WAIT ticks. Then the session opens again and carries data.
task automatic t_close_ours();
  oe_msg m;
  oe_seg g, fin;
  int mark, rmark, index;
  longint peer_fin;
  sess_setup(2);
  sptr_oe_v_set_ack_delay(0, 200);
  for (int i = 0; i < 3; i++) send_msg(0, 0, 100);
  wait_records();
  wait_quiet();
  mark = tx_segs.size();
  sptr_oe_v_drop_next(0, 1, 1);
  cmd_close(0);
  tx_wait(0, F_FIN, mark, 1000, "FIN", fin, index);
  if (fin != null && fin.seq != frame_seq_next[0])
    tb_fail($sformatf("FIN at %h, snd_nxt %h", fin.seq, frame_seq_next[0]));
  repeat (40) @(posedge clk);
  state_check(0, OE_ST_FIN_WAIT_1, "FIN sent, its ACK lost");
  tx_wait(0, F_FIN, index, 2 * tm_rto_init * SESS_TICK + 1000, "FIN sent again", g, index);
  if (g != null && fin != null && g.seq != fin.seq)
    tb_fail($sformatf("FIN sent again at %h, first at %h", g.seq, fin.seq));
  state_wait(0, OE_ST_FIN_WAIT_2, 2000, "FIN acknowledged");
  reg_check(sreg(0, OE_SR_SND_NXT), 32'hFFFF_FFFF, frame_seq_next[0] + 1, "SND_NXT after the FIN");
  reg_check(sreg(0, OE_SR_SND_UNA), 32'hFFFF_FFFF, frame_seq_next[0] + 1, "SND_UNA after the FIN");
  send_one(0, 30, m);
  expect_outcome(m, OE_OUT_STATE, "message in FIN_WAIT_2");
  repeat (1000) @(posedge clk);
  state_check(0, OE_ST_FIN_WAIT_2, "FIN_WAIT_2 has no time limit");

  // peer FIN
  mark = tx_segs.size();
  rmark = rx_segs.size();
  ev_expect(0, OE_EV_CLOSED);
  sptr_oe_v_close(0, cyc);
  venue_wait(0, 1 << OE_TCP_FIN, 1 << OE_TCP_FIN, rmark, 3000, "peer FIN", g, index);
  if (g != null) begin
    int unsigned fin_end;
    peer_fin = g.last;
    fin_end = g.seq + g.length + 1;
    tx_wait(0, F_ACK, mark, 400, "ACK of the peer FIN", g, index);
    if (g != null && g.ack != fin_end)
      tb_fail($sformatf("ACK of the peer FIN carries %h, expected %h", g.ack, fin_end));
    if (g != null)
      $display("ACK of the peer FIN offered %0d cycles after its last beat", g.offered - peer_fin);
    if (g != null && (g.offered <= peer_fin || g.offered - peer_fin > ACK_AT_ONCE))
      tb_fail($sformatf("ACK of the peer FIN %0d cycles after it, bound %0d", g.offered - peer_fin,
                        ACK_AT_ONCE));
    state_check(0, OE_ST_TIME_WAIT, "peer FIN in FIN_WAIT_2");
    ev_wait(0, OE_EV_CLOSED, tm_time_wait * SESS_TICK + 2000, "TIME_WAIT");
    check_timeout("TIME_WAIT, from the peer FIN to the CLOSED event read", cyc - peer_fin,
                  tm_time_wait, tm_time_wait + 8);
  end
  state_check(0, OE_ST_CLOSED, "after TIME_WAIT");
  sess_known[0] = 2;

  // a new incarnation
  open_one(0, 32'h1234_5678, 32'h8765_4321);
  for (int i = 0; i < 5; i++) send_msg(0, i % 2, rand_length(), 0, 1, VM_NOW, 5);
  sptr_oe_v_send(0, 700, cyc);
  sess_finish("close_ours");
endtask

// CLOSE BY THE PEER FIRST

// The venue closes first: CLOSE_WAIT with PEER_FIN, messages still SENT, a FIN sent again by
// the venue (our ACK of it lost) is ACKed again, then our close: LAST_ACK and CLOSED with the
// CLOSED event on the ACK of our FIN.
task automatic t_close_peer_first();
  oe_msg m;
  oe_seg g;
  int mark, rmark, index, acks;
  int unsigned fin_ack;
  sess_setup(2);
  sptr_oe_v_set_rto(1, 600, 2400);
  sptr_oe_v_send(1, 200, cyc);
  wait_quiet();
  rmark = rx_segs.size();
  mark = tx_segs.size();
  ev_expect(1, OE_EV_PEER_FIN);
  sptr_oe_v_drop_next(1, 0, 1);
  sptr_oe_v_close(1, cyc);
  venue_wait(1, 1 << OE_TCP_FIN, 1 << OE_TCP_FIN, rmark, 3000, "peer FIN", g, index);
  fin_ack = (g != null) ? g.seq + g.length + 1 : 0;
  ev_wait(1, OE_EV_PEER_FIN, 2000, "peer FIN");
  state_check(1, OE_ST_CLOSE_WAIT, "peer FIN in ESTABLISHED");
  reg_check(sreg(1, OE_SR_RCV_NXT), 32'hFFFF_FFFF, fin_ack, "RCV_NXT after the peer FIN");

  // the venue resends its FIN
  venue_wait(1, 1 << OE_TCP_FIN, 1 << OE_TCP_FIN, index, 4000, "peer FIN again", g, index);
  repeat (200) @(posedge clk);
  acks = 0;
  for (int i = mark; i < tx_segs.size(); i++)
    if (tx_segs[i].session == 1 && tx_segs[i].flags == F_ACK && tx_segs[i].ack == fin_ack) acks++;
  if (acks != 2) tb_fail($sformatf("%0d ACKs of the peer FIN, sent and sent again", acks));

  // data still flows out in CLOSE_WAIT
  for (int i = 0; i < 4; i++) begin
    send_one(1, 64 + i, m);
    expect_outcome(m, OE_OUT_SENT, "message in CLOSE_WAIT");
  end
  wait_quiet();
  sptr_oe_v_set_ack_delay(1, 200);
  mark = tx_segs.size();
  ev_expect(1, OE_EV_CLOSED);
  sptr_oe_v_drop_next(1, 1, 1);
  cmd_close(1);
  tx_wait(1, F_FIN, mark, 1000, "our FIN", g, index);
  if (g != null && g.seq != frame_seq_next[1])
    tb_fail($sformatf("FIN at %h, snd_nxt %h", g.seq, frame_seq_next[1]));
  repeat (40) @(posedge clk);
  state_check(1, OE_ST_LAST_ACK, "our FIN after the peer's, its ACK lost");
  ev_wait(1, OE_EV_CLOSED, 2 * tm_rto_init * SESS_TICK + 3000, "ACK of our FIN sent again");
  state_check(1, OE_ST_CLOSED, "LAST_ACK acknowledged");
  sess_known[1] = 2;
  tx_none(1, 500, "after LAST_ACK");
  sess_finish("close_peer_first");
endtask

// SIMULTANEOUS CLOSE AND A LOST FIN

// Session 0: our FIN is lost, the venue's FIN (which cannot acknowledge ours) arrives in
// FIN_WAIT_1, so CLOSING; our FIN is sent again on expiry at snd_nxt - 1, its ACK gives
// TIME_WAIT, then CLOSED. Session 1: a lost FIN alone is sent again after the RTO, and
// FIN_WAIT_1 lasts until its ACK.
task automatic t_close_simultaneous();
  oe_seg g, first;
  int mark, rmark, index;
  sess_setup(2);
  mark = tx_segs.size();
  sptr_oe_v_drop_next(0, 0, 1);
  ev_expect(0, OE_EV_CLOSED);
  cmd_close(0);
  tx_wait(0, F_FIN, mark, 1000, "FIN", first, mark);
  rmark = rx_segs.size();
  sptr_oe_v_close(0, cyc);
  venue_wait(0, 1 << OE_TCP_FIN, 1 << OE_TCP_FIN, rmark, 3000, "peer FIN", g, index);
  repeat (40) @(posedge clk);
  state_check(0, OE_ST_CLOSING, "peer FIN in FIN_WAIT_1");
  tx_wait(0, F_FIN, mark, 2 * tm_rto_init * SESS_TICK + 1000, "FIN sent again", g, index);
  if (g != null && first != null) begin
    if (g.seq != first.seq) tb_fail($sformatf("FIN sent again at %h, first at %h", g.seq, first.seq));
    check_timeout("FIN sent again", g.offered - first.last, tm_rto_init, tm_rto_init);
  end
  ev_wait(0, OE_EV_CLOSED, tm_time_wait * SESS_TICK + 4000, "CLOSING to CLOSED");
  state_check(0, OE_ST_CLOSED, "after CLOSING and TIME_WAIT");
  sess_known[0] = 2;

  // lost FIN
  mark = tx_segs.size();
  sptr_oe_v_drop_next(1, 0, 1);
  cmd_close(1);
  tx_wait(1, F_FIN, mark, 1000, "FIN", first, mark);
  repeat (tm_rto_init * SESS_TICK / 2) @(posedge clk);
  state_check(1, OE_ST_FIN_WAIT_1, "FIN lost");
  tx_wait(1, F_FIN, mark, 2 * tm_rto_init * SESS_TICK + 1000, "lost FIN sent again", g, index);
  if (g != null && first != null) begin
    if (g.seq != first.seq) tb_fail($sformatf("FIN sent again at %h, first at %h", g.seq, first.seq));
    check_timeout("lost FIN sent again", g.offered - first.last, tm_rto_init, tm_rto_init);
  end
  state_wait(1, OE_ST_FIN_WAIT_2, 2000, "FIN sent again and acknowledged");
  sess_finish("close_simultaneous");
endtask

// CLOSE AND ABORT WITH MESSAGES QUEUED AND IN FLIGHT

// Messages are queued faster than the MAC takes them, and the venue acknowledges late. A
// close lets every message taken before it launch first, then the FIN follows at the end of
// their data; messages after it are refused with STATE. An abort closes at once: RST at
// snd_nxt, the ABORTED event, and every message still queued resolves CLOSED, its verdict
// still taken.
task automatic queue_burst(int s, int count, output oe_msg list[$]);
  for (int i = 0; i < count; i++) begin
    oe_msg m;
    m = new_msg(s, i % 3 == 2, 100 + i);
    build_beats(m);
    send(m);
    if (m.spec) give_verdict(m, 1, VM_NOW, 0);
    list.push_back(m);
  end
endtask

task automatic t_close_queued();
  oe_msg burst[$], late[$];
  oe_seg fin;
  int mark, index, sent_end;
  longint c;
  bit [1:0] resp;
  sess_setup(2);
  sptr_oe_v_set_ack_delay(0, 300);
  mark = tx_segs.size();
  queue_burst(0, 7, burst);
  while (burst[6].f_acc < 0) @(posedge clk);
  reg_wr(sreg(0, OE_SR_COMMAND), OE_CMD_CLOSE);
  c = cyc;
  sess_known[0] = 0;
  repeat (16) @(posedge clk);
  queue_burst(0, 3, late);
  wait_records();
  sent_end = sess_iss[0] + 1;
  foreach (burst[i]) begin
    if (burst[i].f_acc < c - 2) expect_outcome(burst[i], OE_OUT_SENT, "message taken before the close");
    if (burst[i].outcome == OE_OUT_SENT) sent_end = burst[i].rec_seq + burst[i].payload.size();
    if (burst[i].f_acc > c + 8) expect_outcome(burst[i], OE_OUT_STATE, "message after the close");
  end
  foreach (late[i]) expect_outcome(late[i], OE_OUT_STATE, "message after the close");
  tx_wait(0, F_FIN, mark, 4000, "FIN after queued messages", fin, index);
  if (fin != null) begin
    if (fin.seq != sent_end) tb_fail($sformatf("FIN at %h, the SENT data ends at %h", fin.seq, sent_end));
    for (int i = index; i < tx_segs.size(); i++)
      if (tx_segs[i].session == 0 && tx_segs[i].flags == F_DATA && tx_segs[i].cls == TX_MESSAGE)
        tb_fail("a message frame after the FIN");
    foreach (burst[i])
      if (burst[i].framed && fin.offered < burst[i].frame_t) tb_fail("FIN ahead of a queued message");
  end
  state_wait(0, OE_ST_FIN_WAIT_2, 6000, "queued data and FIN acknowledged");
  sess_finish("close_queued");
endtask

task automatic t_abort_queued();
  oe_msg burst[$], late[$];
  oe_seg rst;
  int mark, index, closed, sent;
  longint c;
  sess_setup(2);
  sptr_oe_v_set_ack_delay(0, 300);
  mark = tx_segs.size();
  queue_burst(0, 7, burst);
  while (burst[6].f_acc < 0) @(posedge clk);
  ev_expect(0, OE_EV_ABORTED);
  reg_wr(sreg(0, OE_SR_COMMAND), OE_CMD_ABORT);
  c = cyc;
  sess_known[0] = 0;
  repeat (16) @(posedge clk);
  queue_burst(0, 3, late);
  wait_records();
  tx_wait(0, F_RST, mark, 2000, "RST of the abort", rst, index);
  closed = 0;
  sent = 0;
  foreach (burst[i]) begin
    if (burst[i].outcome == OE_OUT_CLOSED) closed++;
    else if (burst[i].outcome == OE_OUT_SENT) begin
      sent++;
      if (closed > 0) tb_fail($sformatf("message %0d SENT after a CLOSED one", burst[i].id));
      if (rst != null && burst[i].frame_start > rst.offered)
        tb_fail($sformatf("message %0d framed after the RST", burst[i].id));
    end else if (burst[i].f_acc < c)
      tb_fail($sformatf("message %0d queued at the abort is %s", burst[i].id,
                        outcome_name(burst[i].outcome)));
  end
  foreach (late[i]) expect_outcome(late[i], OE_OUT_STATE, "message after the abort");
  if (closed == 0) tb_fail("no queued message was left to resolve CLOSED");
  if (rst != null && rst.seq != frame_seq_next[0])
    tb_fail($sformatf("RST at %h, snd_nxt %h", rst.seq, frame_seq_next[0]));
  $display("abort: %0d messages SENT, %0d CLOSED", sent, closed);
  ev_wait(0, OE_EV_ABORTED, 2000, "abort");
  state_check(0, OE_ST_CLOSED, "after the abort");
  sess_reset_seen(0);
  tx_none(0, 1000, "after the abort's RST");

  // the whole send buffer comes back: a new incarnation fills it
  open_one(0, 32'h7FFF_FFF0, 32'h0000_0100);
  for (int i = 0; i < (1 << DESC_AW); i++) send_msg(0, 0, 16 * (1 << SBUF_AW) / (1 << DESC_AW));
  wait_records();
  for (int i = msgs.size() - (1 << DESC_AW); i < msgs.size(); i++)
    expect_outcome(msgs[i], OE_OUT_SENT, "message of the new incarnation");
  sess_finish("abort_queued");
endtask

// SYN RETRIES AND CLOSE IN SYN_SENT

// A silent venue: RETRY_MAX SYNs at ISS with backoff, then OPEN_FAILED and CLOSED. A close in
// SYN_SENT ends the open at once with the CLOSED event and no further SYN. Both open once the
// venue answers.
task automatic t_syn_retries();
  oe_seg g;
  int mark, index;
  longint start;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  timers_set(40, 20, 120, 4, 50);
  config_global();
  for (int s = 0; s < 2; s++) begin
    config_session(s, 32'hFFFF_FFFE - s, 65535, sess_inflight[s]);
    sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], 32'h4000_0000 * s, venue_mss[s],
                     venue_window[s]);
    sptr_oe_v_set_silent(s, 1);
  end

  // retries
  mark = tx_segs.size();
  ev_expect(0, OE_EV_OPEN_FAILED);
  cmd_open(0);
  start = -1;
  for (int i = 0; i < tm_retry_max; i++) begin
    tx_wait(0, F_SYN, mark, 2 * tm_rto_max * SESS_TICK + 1000, $sformatf("SYN %0d", i + 1), g, mark);
    if (g == null) break;
    if (g.seq != sess_iss[0]) tb_fail($sformatf("SYN %0d at %h, ISS %h", i + 1, g.seq, sess_iss[0]));
    if (i == 0) state_check(0, OE_ST_SYN_SENT, "SYN sent");
    if (start >= 0)
      check_timeout($sformatf("SYN %0d", i + 1), g.offered - start,
                    min_int(tm_rto_init << (i - 1), tm_rto_max),
                    min_int(tm_rto_init << (i - 1), tm_rto_max));
    start = g.offered;
  end
  ev_wait(0, OE_EV_OPEN_FAILED, 2 * tm_rto_max * SESS_TICK + 2000, "SYN retries");
  if (tx_count(0, F_SYN, 0) != tm_retry_max)
    tb_fail($sformatf("%0d SYNs, RETRY_MAX %0d", tx_count(0, F_SYN, 0), tm_retry_max));
  state_check(0, OE_ST_CLOSED, "after OPEN_FAILED");
  reg_check(sreg(0, OE_SR_SND_UNA), 32'hFFFF_FFFF, sess_iss[0], "SND_UNA after OPEN_FAILED");

  // close in SYN_SENT
  mark = tx_segs.size();
  ev_expect(1, OE_EV_CLOSED);
  cmd_open(1);
  tx_wait(1, F_SYN, mark, 1000, "SYN", g, index);
  cmd_close(1);
  ev_wait(1, OE_EV_CLOSED, 1000, "close in SYN_SENT");
  state_check(1, OE_ST_CLOSED, "close in SYN_SENT");
  tx_none(1, 3 * tm_rto_init * SESS_TICK, "close in SYN_SENT");

  // the venue answers
  for (int s = 0; s < 2; s++) begin
    sptr_oe_v_set_silent(s, 0);
    open_one(s, sess_iss[s], 32'h4000_0000 * s + 77);
    for (int i = 0; i < 4; i++) send_msg(s, 0, rand_length());
    sptr_oe_v_send(s, 400, cyc);
  end
  sess_finish("syn_retries");
endtask

// REOPEN: A MESSAGE OF THE OLD INCARNATION

// With m_sts held off, launches stop once the status FIFO is full, so messages of session 0
// stay queued. The session is aborted and opened again; released, those messages resolve
// CLOSED and never reach the new connection, while messages taken after the open are SENT on it.
task automatic t_reopen_incarnation();
  oe_msg m, old[$], fresh[$];
  longint last_frame;
  sess_setup(2);
  sts_mode = BP_HOLD;

  // fill the status FIFO with session 1 until launches stop
  last_frame = cyc;
  for (int i = 0; i < 200 && cyc - last_frame < 600; i++) begin
    int frames;
    frames = mtx_frames;
    m = new_msg(1, 0, 32);
    build_beats(m);
    send(m);
    repeat (120) @(posedge clk);
    if (mtx_frames != frames) last_frame = cyc;
  end
  for (int i = 0; i < 2; i++) begin
    m = new_msg(0, i, 40 + i);
    build_beats(m);
    send(m);
    if (m.spec) give_verdict(m, 1, VM_NOW, 0);
    old.push_back(m);
  end
  while (old[1].f_acc < 0 && cyc - last_frame < 20000) @(posedge clk);
  if (old[1].f_acc < 0) tb_fail("messages of session 0 not taken while launches were stopped");
  repeat (100) @(posedge clk);
  foreach (old[i]) if (old[i].framed) tb_fail("a message of session 0 was launched");

  ev_expect(0, OE_EV_ABORTED);
  cmd_abort(0);
  ev_wait(0, OE_EV_ABORTED, 2000, "abort");
  sess_reset_seen(0);
  open_one(0, 32'hFFFF_FFF8, 32'hFFFF_FF00);
  for (int i = 0; i < 2; i++) begin
    m = new_msg(0, 0, 50 + i);
    build_beats(m);
    send(m);
    fresh.push_back(m);
  end
  repeat (50) @(posedge clk);
  sts_mode = BP_READY;
  foreach (old[i]) expect_outcome(old[i], OE_OUT_CLOSED, "message of the old incarnation");
  foreach (fresh[i]) expect_outcome(fresh[i], OE_OUT_SENT, "message of the new incarnation");
  sess_known[0] = 1;
  sess_finish("reopen_incarnation");
endtask

// SEQUENCE NUMBERS ACROSS 2^32

// Both sides start just below 2^32, traffic crosses the wrap both ways with segments lost in
// both directions, so retransmissions, ACKs, duplicate ACKs and the FIN all meet the wrap.
task automatic t_seq_wrap();
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  timers_set(40, 20, 120, 8, 50);
  reg_wr(OE_REG_ACK_DELAY, 200);
  config_global();
  for (int s = 0; s < SESSIONS; s++) begin
    sess_known[s] = 2;
    open_one(s, 32'hFFFF_FFFF - 700 * s - 1, 32'hFFFF_FFFF - 600 * s - 3);
  end
  for (int round = 0; round < 4; round++) begin
    for (int s = 0; s < SESSIONS; s++) begin
      if (round == 1) sptr_oe_v_drop_next(s, 0, 1);
      if (round == 2) sptr_oe_v_drop_next(s, 1, 1);
      for (int i = 0; i < 3; i++) send_msg(s, i == 1, 1 + $urandom % 300, 0, 1, VM_NOW, 10);
      sptr_oe_v_send(s, 1 + $urandom % 500, cyc);
    end
    wait_quiet();
  end
  if (!cover_hits.exists("c_sent_across_sequence_wrap") ||
      !cover_hits.exists("c_rx_across_sequence_wrap"))
    tb_fail("traffic did not cross 2^32 in both directions");
  for (int s = 0; s < SESSIONS; s++) begin
    oe_seg g;
    int mark, index;
    mark = tx_segs.size();
    cmd_close(s);
    tx_wait(s, F_FIN, mark, 2000, "FIN after the wrap", g, index);
    if (g != null && g.seq != frame_seq_next[s])
      tb_fail($sformatf("session %0d FIN at %h, snd_nxt %h", s, g.seq, frame_seq_next[s]));
    state_wait(s, OE_ST_FIN_WAIT_2, 4000, "FIN after the wrap acknowledged");
    sess_known[s] = 3;
  end
  sess_finish("seq_wrap");
endtask

// RST ON THE WIRE AND AN RST OWED ACROSS AN OPEN

// Session 0: the venue's RST at rcv_nxt arrives while a 512-byte message frame of the session
// is on the wire; the frame finishes with a good FCS and its record stays SENT, and the
// session closes with PEER_RST. Session 1: aborted while transmit is disabled, so its RST is
// owed, then opened again before transmit returns: the RST of the old incarnation is never
// sent, the SYN is, and the session opens.
task automatic t_rst_timing();
  oe_msg m;
  oe_seg g;
  int mark, rmark, index;
  sess_setup(2);

  // RST during a frame
  m = new_msg(0, 0, 512);
  build_beats(m);
  send(m);
  while (rst_n && !(mtx_in_frame && frame_pending.size() > 0 && m.f_acc >= 0 && m_mac_tvalid &&
         cyc > m.e_acc + 4))
    @(posedge clk);
  rmark = rx_segs.size();
  ev_expect(0, OE_EV_PEER_RST);
  sptr_oe_v_send_rst(0, 0, 1, cyc);
  sess_reset_seen(0);
  venue_wait(0, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 1000, "RST during a frame", g, index);
  expect_outcome(m, OE_OUT_SENT, "message on the wire when the RST came");
  if (g != null && m.framed && !(g.last > m.frame_start && g.last < m.frame_t))
    tb_fail($sformatf("the RST's last beat at %0d is outside the frame, %0d to %0d", g.last,
                      m.frame_start, m.frame_t));
  if (m.frame_bad) tb_fail("the frame on the wire was aborted by the RST");
  ev_wait(0, OE_EV_PEER_RST, 2000, "RST during a frame");
  state_check(0, OE_ST_CLOSED, "after the RST during a frame");

  // RST owed across an open
  reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_RX_EN);
  mark = tx_segs.size();
  ev_expect(1, OE_EV_ABORTED);
  cmd_abort(1);
  ev_wait(1, OE_EV_ABORTED, 2000, "abort with transmit disabled");
  sess_reset_seen(1);
  config_session(1, 32'h0BAD_F00D, 65535, sess_inflight[1]);
  sptr_oe_v_config(1, sess_rmac[1], sess_rip[1], sess_rport[1], 32'h600D_F00D, venue_mss[1],
                   venue_window[1]);
  sent_list[1].delete();
  rx_base_known[1] = 0;
  rx_delivered[1] = 0;
  sess_epoch[1] = cyc;
  ev_expect(1, OE_EV_OPENED);
  cmd_open(1);
  repeat (100) @(posedge clk);
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
  ev_wait(1, OE_EV_OPENED, 4000, "open after an abort with transmit disabled");
  if (tx_count(1, F_RST, mark) != 0)
    tb_fail("the RST of the old incarnation was sent after the open");
  if (tx_count(1, F_SYN, mark) != 1)
    tb_fail($sformatf("%0d SYNs for one open", tx_count(1, F_SYN, mark)));
  sent_seq_next[1] = sess_iss[1] + 1;
  frame_seq_next[1] = sess_iss[1] + 1;
  sess_known[1] = 1;
  for (int i = 0; i < 4; i++) send_msg(1, i % 2, rand_length(), 0, 1, VM_NOW, 5);
  sptr_oe_v_send(1, 300, cyc);
  sess_finish("rst_timing");
endtask

// REOPEN AFTER AN ORDERLY CLOSE

// A new incarnation after an orderly close: its SYN at the new ISS, its first message SENT at
// ISS + 1, and with the venue holding its ACKs the whole descriptor ring taken again, one more
// message refused with SPACE. The old incarnation's space must therefore all have come back.
task automatic reopen_fill(int s, int unsigned iss, string what);
  oe_msg list[$], extra;
  oe_seg g;
  int n, length, mark, index;
  mark = tx_segs.size();
  open_one(s, iss, $urandom);
  tx_wait(s, F_SYN, mark, 100, {what, ", SYN"}, g, index);
  if (g != null && g.seq != iss) tb_fail($sformatf("%s: SYN at %h, ISS %h", what, g.seq, iss));
  if (tx_count(s, F_SYN, mark) != 1)
    tb_fail($sformatf("%s: %0d SYNs for one open", what, tx_count(s, F_SYN, mark)));
  n = 1 << DESC_AW;
  length = 16 * (1 << SBUF_AW) / n;
  if (length > 512) length = 512;
  sptr_oe_v_set_ack_delay(s, 1500);
  for (int i = 0; i < n; i++) begin
    oe_msg m;
    m = new_msg(s, i % 2, length);
    build_beats(m);
    send(m);
    if (m.spec) give_verdict(m, 1, VM_NOW, 0);
    list.push_back(m);
  end
  extra = new_msg(s, 0, 16);
  build_beats(extra);
  send(extra);
  foreach (list[i]) expect_outcome(list[i], OE_OUT_SENT, {what, ", message filling the ring"});
  expect_outcome(extra, OE_OUT_SPACE, {what, ", message beyond the ring"});
  if (list[0].rec_seq != iss + 1)
    tb_fail($sformatf("%s: first message SENT at %h, ISS + 1 is %h", what, list[0].rec_seq, iss + 1));
  sptr_oe_v_set_ack_delay(s, 0);
  sptr_oe_v_send(s, 300, cyc);
  wait_quiet();
endtask

// Session 0 closes after the venue (CLOSE_WAIT, LAST_ACK), session 1 first (FIN_WAIT_2,
// TIME_WAIT) and is sent an open during TIME_WAIT, which must be ignored, and session 2
// closes with the venue at once, its FIN lost (CLOSING). Each is opened again once CLOSED.
task automatic t_reopen_after_close();
  oe_seg g;
  int mark, rmark, index;
  sess_setup(3, 400, 1000, 6, 50);
  for (int s = 0; s < 3; s++) begin
    for (int i = 0; i < 3; i++) send_msg(s, i % 2, rand_length(), 0, 1, VM_NOW, 5);
    sptr_oe_v_send(s, 200, cyc);
  end
  wait_quiet();

  // CLOSE_WAIT and LAST_ACK
  ev_expect(0, OE_EV_PEER_FIN);
  sptr_oe_v_close(0, cyc);
  ev_wait(0, OE_EV_PEER_FIN, 3000, "peer FIN");
  state_check(0, OE_ST_CLOSE_WAIT, "peer FIN in ESTABLISHED");
  ev_expect(0, OE_EV_CLOSED);
  cmd_close(0);
  ev_wait(0, OE_EV_CLOSED, 3000, "close in CLOSE_WAIT");
  state_check(0, OE_ST_CLOSED, "after LAST_ACK");
  sess_known[0] = 2;
  reopen_fill(0, 32'h0000_0FFF, "session 0 reopened after LAST_ACK");

  // FIN_WAIT_2 and TIME_WAIT, with an open that TIME_WAIT ignores
  cmd_close(1);
  state_wait(1, OE_ST_FIN_WAIT_2, 3000, "FIN acknowledged");
  ev_expect(1, OE_EV_CLOSED);
  rmark = rx_segs.size();
  sptr_oe_v_close(1, cyc);
  venue_wait(1, 1 << OE_TCP_FIN, 1 << OE_TCP_FIN, rmark, 3000, "peer FIN in FIN_WAIT_2", g, index);
  state_wait(1, OE_ST_TIME_WAIT, 200, "peer FIN in FIN_WAIT_2");
  mark = tx_segs.size();
  cmd(1, OE_CMD_OPEN);
  repeat (20) @(posedge clk);
  state_check(1, OE_ST_TIME_WAIT, "open command in TIME_WAIT");
  ev_wait(1, OE_EV_CLOSED, tm_time_wait * SESS_TICK + 2000, "TIME_WAIT");
  state_check(1, OE_ST_CLOSED, "after TIME_WAIT");
  if (tx_count(1, F_SYN, mark) != 0) tb_fail("an open command in TIME_WAIT sent a SYN");
  sess_known[1] = 2;
  reopen_fill(1, 32'hFFFF_FFC0, "session 1 reopened after TIME_WAIT");

  // CLOSING
  mark = tx_segs.size();
  sptr_oe_v_drop_next(2, 0, 1);
  ev_expect(2, OE_EV_CLOSED);
  cmd_close(2);
  tx_wait(2, F_FIN, mark, 1000, "FIN", g, mark);
  sptr_oe_v_close(2, cyc);
  ev_wait(2, OE_EV_CLOSED, 2 * tm_rto_init * SESS_TICK + tm_time_wait * SESS_TICK + 4000,
          "CLOSING to CLOSED");
  state_check(2, OE_ST_CLOSED, "after CLOSING and TIME_WAIT");
  sess_known[2] = 2;
  reopen_fill(2, 32'h8000_0000, "session 2 reopened after CLOSING");
  sess_finish("reopen_after_close");
endtask

// RETRANSMISSIONS AFTER ACKNOWLEDGED SEGMENTS

// Data frames of session s from index from that start below lowest, which the venue had
// acknowledged before the expiry
task automatic rtx_below(int s, int from, int unsigned lowest, string what);
  for (int i = from; i < tx_segs.size(); i++) begin
    int unsigned behind;
    behind = tx_segs[i].seq - lowest;
    if (tx_segs[i].session == s && tx_segs[i].flags == F_DATA && behind[31])
      tb_fail($sformatf("%s: data frame at %h offered at %0d, below %h, acknowledged before", what,
                        tx_segs[i].seq, tx_segs[i].offered, lowest));
  end
endtask

// An expiry resends only what is unacknowledged. Session 0: a segment acknowledged with
// nothing else in flight, then one lost. Session 1: two segments in flight, the second lost
// after the first reached the venue. Session 2: the same after the descriptor ring has wrapped
// three times, with a third segment behind the lost one that must be resent after it. Session
// 3: a dropped message between acknowledged ones, then a loss.
task automatic t_rtx_acked();
  oe_msg a, b, c;
  oe_seg g;
  int mark, index;
  sess_setup(4, 40, 120, 8);

  // acknowledged, then lost
  send_one(0, 100, a);
  wait_quiet();
  sptr_oe_v_drop_next(0, 0, 1);
  send_one(0, 120, b);
  mark = after_frame(b);
  tx_wait(0, F_DATA, mark, 2 * tm_rto_init * SESS_TICK + 1000, "session 0 resend", g, index);
  if (g != null && g.seq != b.frame_seq)
    tb_fail($sformatf("session 0: resend at %h, the lost segment is at %h", g.seq, b.frame_seq));
  wait_quiet();
  rtx_below(0, mark, b.frame_seq, "session 0");

  // both in flight, the second lost
  a = new_msg(1, 0, 200);
  build_beats(a);
  send(a);
  b = new_msg(1, 0, 150);
  build_beats(b);
  send(b);
  while (rst_n && a.frame_t < 0) @(posedge clk);
  sptr_oe_v_drop_next(1, 0, 1);
  wait_record(b);
  mark = after_frame(b);
  tx_wait(1, F_DATA, mark, 2 * tm_rto_init * SESS_TICK + 1000, "session 1 resend", g, index);
  if (g != null && g.seq != b.frame_seq)
    tb_fail($sformatf("session 1: resend at %h, the lost segment is at %h", g.seq, b.frame_seq));
  wait_quiet();
  rtx_below(1, mark, b.frame_seq, "session 1");

  // the ring wrapped, then a loss with a segment behind it
  for (int i = 0; i < 3 * (1 << DESC_AW); i++) send_msg(2, i % 2, 16 + i, 0, 1, VM_NOW, 5);
  wait_records();
  wait_quiet();
  a = new_msg(2, 0, 64);
  build_beats(a);
  send(a);
  b = new_msg(2, 0, 80);
  build_beats(b);
  send(b);
  c = new_msg(2, 0, 90);
  build_beats(c);
  send(c);
  while (rst_n && a.frame_t < 0) @(posedge clk);
  sptr_oe_v_drop_next(2, 0, 1);
  wait_record(c);
  mark = after_frame(c);
  tx_wait(2, F_DATA, mark, 2 * tm_rto_init * SESS_TICK + 1000, "session 2 resend", g, index);
  if (g != null && g.seq != b.frame_seq)
    tb_fail($sformatf("session 2: first resend at %h, the lost segment is at %h", g.seq,
                      b.frame_seq));
  wait_quiet();
  rtx_below(2, mark, b.frame_seq, "session 2");
  if (tx_count(2, F_DATA, mark, 90) == 0)
    tb_fail("session 2: the segment behind the lost one was not resent with it");

  // Session 3: a dropped speculative message between two acknowledged ones, then a loss
  send_one(3, 120, a);
  send_msg(3, 1, 85, 0, 0, VM_NOW, 0);
  wait_records();
  wait_quiet();
  send_one(3, 100, b);
  wait_quiet();
  sptr_oe_v_drop_next(3, 0, 1);
  send_one(3, 140, c);
  mark = after_frame(c);
  tx_wait(3, F_DATA, mark, 2 * tm_rto_init * SESS_TICK + 1000, "session 3 resend", g, index);
  if (g != null && g.seq != c.frame_seq)
    tb_fail($sformatf("session 3: resend at %h, the lost segment is at %h", g.seq, c.frame_seq));
  wait_quiet();
  rtx_below(3, mark, c.frame_seq, "session 3");
  sess_finish("rtx_acked");
endtask

// COMMANDS AND WRITES THE STATE DOES NOT TAKE

// A session's configuration read back as it was written at the open
task automatic config_same(int s, string what);
  reg_check(sreg(s, OE_SR_CFG), 32'hFFFF_FFFF, 1 << OE_SR_CFG_SEND_EN, {what, ", CFG"});
  reg_check(sreg(s, OE_SR_REMOTE_MAC_HI), 32'hFFFF_FFFF, sess_rmac[s][47:32], {what, ", REMOTE_MAC_HI"});
  reg_check(sreg(s, OE_SR_REMOTE_MAC_LO), 32'hFFFF_FFFF, sess_rmac[s][31:0], {what, ", REMOTE_MAC_LO"});
  reg_check(sreg(s, OE_SR_REMOTE_IP), 32'hFFFF_FFFF, sess_rip[s], {what, ", REMOTE_IP"});
  reg_check(sreg(s, OE_SR_PORTS), 32'hFFFF_FFFF, {sess_lport[s][15:0], sess_rport[s][15:0]},
            {what, ", PORTS"});
  reg_check(sreg(s, OE_SR_ISS), 32'hFFFF_FFFF, sess_iss[s], {what, ", ISS"});
  reg_check(sreg(s, OE_SR_RCV_WND), 32'hFFFF_FFFF, sess_rcv_wnd[s], {what, ", RCV_WND"});
  reg_check(sreg(s, OE_SR_INFLIGHT), 32'hFFFF_FFFF, sess_inflight[s], {what, ", INFLIGHT"});
endtask

// Every configuration register of a session written with other values
task automatic config_scribble(int s);
  reg_wr(sreg(s, OE_SR_CFG), 0);
  reg_wr(sreg(s, OE_SR_REMOTE_MAC_HI), ~sess_rmac[s][47:32]);
  reg_wr(sreg(s, OE_SR_REMOTE_MAC_LO), ~sess_rmac[s][31:0]);
  reg_wr(sreg(s, OE_SR_REMOTE_IP), ~sess_rip[s]);
  reg_wr(sreg(s, OE_SR_PORTS), ~{sess_lport[s][15:0], sess_rport[s][15:0]});
  reg_wr(sreg(s, OE_SR_ISS), ~sess_iss[s]);
  reg_wr(sreg(s, OE_SR_RCV_WND), 100);
  reg_wr(sreg(s, OE_SR_INFLIGHT), 10);
endtask

// Commands that the state does not take, and configuration written outside CLOSED, change
// nothing: no frame, no event, the same state, and the frames and limits of the session as
// configured at the open. Session 0 in ESTABLISHED, 1 in FIN_WAIT_2, 2 in CLOSE_WAIT, 3 in
// CLOSED after an abort, where a second abort and a close are ignored and a write is taken.
task automatic t_ignored_commands();
  oe_msg m;
  oe_seg g;
  int mark, rmark, index;
  sess_setup(4);

  // ESTABLISHED
  mark = tx_segs.size();
  cmd(0, OE_CMD_OPEN);
  config_scribble(0);
  tx_none(0, 300, "open and configuration in ESTABLISHED");
  state_check(0, OE_ST_ESTABLISHED, "open in ESTABLISHED");
  config_same(0, "configuration written in ESTABLISHED");
  send_one(0, 200, m);
  expect_outcome(m, OE_OUT_SENT, "message after writes in ESTABLISHED");

  // FIN_WAIT_2
  cmd_close(1);
  state_wait(1, OE_ST_FIN_WAIT_2, 3000, "FIN acknowledged");
  mark = tx_segs.size();
  cmd(1, OE_CMD_OPEN);
  cmd(1, OE_CMD_CLOSE);
  config_scribble(1);
  tx_none(1, 300, "open, close and configuration in FIN_WAIT_2");
  state_check(1, OE_ST_FIN_WAIT_2, "open and close in FIN_WAIT_2");
  config_same(1, "configuration written in FIN_WAIT_2");

  // CLOSE_WAIT
  ev_expect(2, OE_EV_PEER_FIN);
  sptr_oe_v_close(2, cyc);
  ev_wait(2, OE_EV_PEER_FIN, 3000, "peer FIN");
  mark = tx_segs.size();
  cmd(2, OE_CMD_OPEN);
  config_scribble(2);
  tx_none(2, 300, "open and configuration in CLOSE_WAIT");
  state_check(2, OE_ST_CLOSE_WAIT, "open in CLOSE_WAIT");
  config_same(2, "configuration written in CLOSE_WAIT");
  send_one(2, 300, m);
  expect_outcome(m, OE_OUT_SENT, "message after writes in CLOSE_WAIT");

  // CLOSED
  ev_expect(3, OE_EV_ABORTED);
  cmd_abort(3);
  ev_wait(3, OE_EV_ABORTED, 2000, "abort");
  sess_reset_seen(3);
  tx_wait(3, F_RST, 0, 2000, "RST of the abort", g, index);
  mark = tx_segs.size();
  cmd(3, OE_CMD_ABORT);
  cmd(3, OE_CMD_CLOSE);
  tx_none(3, 300, "abort and close in CLOSED");
  state_check(3, OE_ST_CLOSED, "abort and close in CLOSED");
  reg_wr(sreg(3, OE_SR_RCV_WND), 4321);
  reg_check(sreg(3, OE_SR_RCV_WND), 32'hFFFF_FFFF, 4321, "RCV_WND written in CLOSED");
  reg_wr(sreg(3, OE_SR_RCV_WND), sess_rcv_wnd[3]);

  // traffic on the open sessions, then no event beyond those expected
  for (int i = 0; i < 8; i++) send_msg(i % 3 == 1 ? 0 : i % 3, i % 2, rand_length(), 0, 1, VM_NOW, 5);
  sptr_oe_v_send(0, 400, cyc);
  sptr_oe_v_send(1, 300, cyc);
  sess_finish("ignored_commands");
endtask

// AN OPEN REFUSED WITH AN RST

// A session opened with the venue's refusal set up: its configuration and the venue's, the
// testbench's record started afresh, and the open command
task automatic refused_open(int s, int mode);
  config_session(s, 32'h1000_0000 * (s + 1) + 5, 65535, sess_inflight[s]);
  sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], 32'h2000_0000 * (s + 1),
                   venue_mss[s], venue_window[s]);
  sptr_oe_v_set_refuse(s, mode);
  sent_list[s].delete();
  rx_base_known[s] = 0;
  rx_delivered[s] = 0;
  sess_epoch[s] = cyc;
  cmd_open(s);
endtask

// Session 0: the venue answers the SYN with RST|ACK acknowledging it, so the session is CLOSED
// with OPEN_FAILED, sends nothing more, and opens normally afterwards. Sessions 1 and 2: an
// RST whose ACK number is not ISS + 1, or that has no ACK flag, is dropped; the session stays
// in SYN_SENT and its SYN sent again after RTO_INIT opens it.
task automatic t_open_refused();
  oe_seg g, syn;
  int mark, rmark, index;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  timers_set(40, 20, 120, 4, 50);
  config_global();

  // refused
  mark = tx_segs.size();
  rmark = rx_segs.size();
  ev_expect(0, OE_EV_OPEN_FAILED);
  refused_open(0, 1);
  tx_wait(0, F_SYN, mark, 1000, "SYN to a refusing venue", syn, index);
  venue_wait(0, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 2000, "RST refusing the SYN", g, index);
  if (g != null && syn != null && g.ack != syn.seq + 1)
    tb_fail($sformatf("the venue's RST acknowledges %h, the SYN is at %h", g.ack, syn.seq));
  ev_wait(0, OE_EV_OPEN_FAILED, 2000, "RST with the SYN's ACK");
  state_check(0, OE_ST_CLOSED, "after an RST with the SYN's ACK");
  sess_known[0] = 2;
  tx_none(0, 3 * tm_rto_init * SESS_TICK, "after OPEN_FAILED by RST");
  if (tx_count(0, F_SYN, mark) != 1 || tx_count(0, F_RST, mark) != 0)
    tb_fail($sformatf("refused open: %0d SYNs and %0d RSTs sent", tx_count(0, F_SYN, mark),
                      tx_count(0, F_RST, mark)));

  // RSTs that do not acknowledge the SYN
  for (int s = 1; s < 3; s++) begin
    oe_seg again;
    int after_syn;
    mark = tx_segs.size();
    rmark = rx_segs.size();
    ev_expect(s, OE_EV_OPENED);
    refused_open(s, s + 1);
    tx_wait(s, F_SYN, mark, 1000, $sformatf("session %0d SYN", s), syn, after_syn);
    venue_wait(s, 1 << OE_TCP_RST, 1 << OE_TCP_RST, rmark, 2000,
               $sformatf("session %0d RST not acknowledging the SYN", s), g, index);
    repeat (20) @(posedge clk);
    state_check(s, OE_ST_SYN_SENT, $sformatf("session %0d after an RST %s", s,
                                              s == 1 ? "with a wrong ACK" : "without ACK"));
    tx_wait(s, F_SYN, after_syn, 2 * tm_rto_init * SESS_TICK + 1000,
            $sformatf("session %0d SYN sent again", s), again, index);
    if (again != null && syn != null) begin
      if (again.seq != syn.seq) tb_fail($sformatf("SYN sent again at %h, first at %h", again.seq, syn.seq));
      check_timeout($sformatf("session %0d SYN sent again", s), again.offered - syn.offered,
                    tm_rto_init, tm_rto_init);
    end
    ev_wait(s, OE_EV_OPENED, 4000, $sformatf("session %0d open after a dropped RST", s));
    state_check(s, OE_ST_ESTABLISHED, "open after a dropped RST");
    sent_seq_next[s] = sess_iss[s] + 1;
    frame_seq_next[s] = sess_iss[s] + 1;
    sess_known[s] = 1;
  end

  // the refused session opens, and all three carry traffic
  open_one(0, 32'h0BAD_CAFE, 32'h1234_0000);
  for (int i = 0; i < 9; i++) send_msg(i % 3, i % 2, rand_length(), 0, 1, VM_NOW, 5);
  for (int s = 0; s < 3; s++) sptr_oe_v_send(s, 250, cyc);
  sess_finish("open_refused");
endtask

// EVENT FIFO FULL

// Twenty PAIRING events with nobody reading EVENT: the FIFO keeps the first 16, STATUS shows an
// event waiting and one lost, irq follows IRQ_ENABLE, the 17th read is empty, the lost bit
// stays until CONTROL bit 2 clears it, and a later event is kept again.
task automatic t_event_overflow();
  oe_msg list[$];
  int unsigned d;
  sess_setup(4);
  for (int i = 0; i < 20; i++) begin
    oe_msg m;
    m = new_msg(i % 4, 1, 16 + i);
    build_beats(m);
    send(m);
    give_verdict(m, 1, VM_NOW, 0, 1);
    list.push_back(m);
  end
  foreach (list[i]) expect_outcome(list[i], OE_OUT_PAIRING, "message with a wrong tag");
  repeat (20) @(posedge clk);
  reg_check(OE_REG_STATUS, 32'h3, 32'h3, "STATUS with 20 events raised and none read");
  if (irq !== 1'b1) tb_fail("irq low with events waiting and IRQ_ENABLE set");
  reg_wr(OE_REG_IRQ_ENABLE, 0);
  repeat (4) @(posedge clk);
  if (irq !== 1'b0) tb_fail("irq high with IRQ_ENABLE clear");
  reg_wr(OE_REG_IRQ_ENABLE, 1);
  repeat (4) @(posedge clk);
  if (irq !== 1'b1) tb_fail("irq low with events waiting once IRQ_ENABLE is set again");

  // the first 16, in order
  for (int i = 0; i < 16; i++) begin
    reg_rd(OE_REG_EVENT, d);
    if (!d[OE_EVW_VALID] || d[OE_EVW_CODE_LSB+:4] != OE_EV_PAIRING ||
        d[OE_EVW_SESS_LSB+:4] != list[i].session)
      tb_fail($sformatf("event %0d reads %h, expected PAIRING of session %0d", i, d,
                        list[i].session));
  end
  reg_rd(OE_REG_EVENT, d);
  if (d != 0) tb_fail($sformatf("a 17th event %h from a FIFO of 16", d));
  ev_lost_known = 4;
  repeat (4) @(posedge clk);
  if (irq !== 1'b0) tb_fail("irq high with the event FIFO empty");
  reg_check(OE_REG_STATUS, 32'h3, 32'h2, "STATUS after the FIFO was emptied");
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN) | (1 << OE_CTRL_PAR_CLEAR));
  reg_check(OE_REG_STATUS, 32'h3, 0, "STATUS after CONTROL bit 2");

  // a later event is kept
  begin
    oe_msg m;
    m = new_msg(1, 1, 40);
    build_beats(m);
    send(m);
    give_verdict(m, 0, VM_NOW, 0, 1);
    expect_outcome(m, OE_OUT_PAIRING, "message with a wrong tag after the clear");
  end
  repeat (20) @(posedge clk);
  reg_check(OE_REG_STATUS, 32'h3, 32'h1, "STATUS with one event after the clear");
  reg_rd(OE_REG_EVENT, d);
  if (d != ((1 << OE_EVW_VALID) | (1 << OE_EVW_SESS_LSB) | OE_EV_PAIRING))
    tb_fail($sformatf("event after the clear reads %h, expected PAIRING of session 1", d));
  for (int i = 0; i < 8; i++) send_msg(i % 4, i % 2, rand_length(), 0, 1, VM_NOW, 5);
  sess_finish("event_overflow");
endtask

// REGISTER WRITES AT A CHOSEN CYCLE

// A register write started so that its handshake falls near cycle at; hcyc is the cycle of the
// handshake, which the model and the checks below go by.
task automatic write_at(bit [11:0] addr, int unsigned data, longint at, output longint hcyc);
  bit [1:0] resp;
  while (rst_n && cyc < at - 1) @(posedge clk);
  axil_write(addr, data, resp, hcyc);
  if ($test$plusargs("trace")) $display("trace: write %h to %03h taken at %0d", data, addr, hcyc);
  if (rst_n && resp !== 2'b00) tb_fail($sformatf("write of %h to %03h: response %b", data, addr, resp));
endtask

// T of the frame whose first beat the MAC has just taken, from its length and the MAC's pacing
function automatic longint frame_t_pred(int payload);
  int beats;
  beats = (54 + payload + 7) / 8;
  return mtx_first_take + beat_pace(beats - 2) + 1;
endfunction

// Is a data frame of session s with this payload length on the wire, its first beat taken
// after cycle after?
function automatic bit frame_of_session_on(int s, longint after, int payload);
  if (!mtx_in_frame || mtx_first_take <= after || mtx_bytes.size() < 38) return 0;
  if ({mtx_bytes[16], mtx_bytes[17]} != 40 + payload) return 0;
  return session_of_ports({mtx_bytes[34], mtx_bytes[35]}, {mtx_bytes[36], mtx_bytes[37]}) == s;
endfunction

// The testbench's record of a session starts afresh with the incarnation opened at ISS iss
task automatic incarnation_start(int s, int unsigned iss);
  int i;
  sent_list[s].delete();
  sent_seq_next[s] = iss + 1;
  frame_seq_next[s] = iss + 1;
  i = 0;
  while (i < unacked.size()) begin
    if (unacked[i].session == s) unacked.delete(i);
    else i++;
  end
  sess_known[s] = 1;
endtask

// ABORT AND OPEN WHILE A MESSAGE FRAME IS ON THE WIRE

// Cases of each variant whose old frame resolved before the open took effect, and after it
int reopen_seen[2][2];
int reopen_spec_framed;

// The session is aborted while a 512-byte message frame of it is on the wire (plain), or just
// before a speculative one starts, and opened again with its write swept across that frame's T.
// The old venue is silent from before the abort, so neither the frame nor the RST reaches it.
// The new connection then sends two send buffers' worth of 512-byte messages, each written
// once the venue's ACK of the one before has freed its space, and every one must be SENT.
task automatic reopen_case(int s, bit spec, int open_offset, int abort_lead, output bit ok);
  oe_msg old, m;
  oe_seg g;
  longint t_pred, abort_h, open_h, launch, deadline;
  int unsigned iss, sent;
  int count, mark, errors;
  string what;
  what = $sformatf("%s frame, open at T %0d", spec ? "speculative" : "plain", open_offset);
  errors = n_err;
  ok = 0;

  sptr_oe_v_set_silent(s, 1);
  old = new_msg(s, spec, 512);
  build_beats(old);
  send(old);
  if (spec) give_verdict(old, 1, VM_DEADLINE, -8);
  while (rst_n && old.e_acc < 0) @(posedge clk);
  deadline = old.e_acc + 1000;
  if (!spec) begin
    while (rst_n && !frame_of_session_on(s, old.e_acc, 512) && cyc < deadline) @(posedge clk);
    if (!frame_of_session_on(s, old.e_acc, 512)) begin
      tb_fail($sformatf("%s: the message to abort on the wire was not sent", what));
      return;
    end
    t_pred = frame_t_pred(512);
  end
  ev_expect(s, OE_EV_ABORTED);
  sess_known[s] = 0;
  if (!spec) begin
    write_at(sreg(s, OE_SR_COMMAND), OE_CMD_ABORT, mtx_first_take + abort_lead, abort_h);
  end else begin
    launch = old.f_acc + spec_delay;
    write_at(sreg(s, OE_SR_COMMAND), OE_CMD_ABORT, launch - abort_lead, abort_h);
    while (rst_n && cyc < launch + 8) @(posedge clk);
    if (frame_of_session_on(s, abort_h, 512)) begin
      reopen_spec_framed++;
      t_pred = frame_t_pred(512);
    end else t_pred = launch + 90;
  end
  sess_reset_seen(s);

  // next incarnation, far from the old sequence space so that nothing of it is acknowledged
  // by chance
  while (rst_n && cyc < abort_h + 9) @(posedge clk);
  iss = frame_seq_next[s] + 512 - 32'h4000_0000 + ($urandom & 32'hFFF);
  sess_iss[s] = iss;
  reg_wr(sreg(s, OE_SR_ISS), iss);
  sess_epoch[s] = cyc;
  rx_base_known[s] = 0;
  rx_delivered[s] = 0;
  venue_renew_session = s;
  venue_renew_iss = $urandom;
  ev_expect(s, OE_EV_OPENED);
  write_at(sreg(s, OE_SR_COMMAND), OE_CMD_OPEN, t_pred + open_offset, open_h);
  wait_record(old);
  ev_wait(s, OE_EV_OPENED, 20000, {what, ", open"});
  state_check(s, OE_ST_ESTABLISHED, {what, ", after OPENED"});
  incarnation_start(s, iss);
  mark = tx_segs.size();

  if (!spec && !(old.framed && old.frame_start < abort_h))
    tb_fail($sformatf("%s: the old frame (%0d to %0d) was not on the wire at the abort (%0d)",
                      what, old.frame_start, old.frame_t, abort_h));
  if (old.framed && old.frame_t <= open_h) reopen_seen[spec][0]++;
  if (old.framed && old.frame_t > open_h + 8) reopen_seen[spec][1]++;
  $display("%s: abort at %0d, old frame %0d to T %0d (%s), open at %0d", what, abort_h,
           old.frame_start, old.frame_t, outcome_name(old.outcome), open_h);

  // two send buffers' worth on the new connection, one at a time
  count = 2 * ((1 << SBUF_AW) / 32) + 2;
  sent = 0;
  for (int i = 0; i < count; i++) begin
    send_one(s, 512, m);
    if (m.outcome != OE_OUT_SENT) begin
      tb_fail($sformatf("%s: message %0d of %0d on the new connection is %s, expected SENT", what,
                        i + 1, count, outcome_name(m.outcome)));
      break;
    end
    sent += 512;
    deadline = cyc + 4000;
    while (rst_n && m.acked_cyc < 0 && cyc < deadline) @(posedge clk);
    if (m.acked_cyc < 0) begin
      tb_fail($sformatf("%s: message %0d never acknowledged by the venue", what, i + 1));
      break;
    end
    while (rst_n && cyc < m.acked_cyc + 16 + (1 << SESS_AW) + 8) @(posedge clk);
  end

  // nothing of the old segment on the new connection
  for (int i = mark; i < tx_segs.size(); i++) begin
    int unsigned offset;
    g = tx_segs[i];
    offset = g.seq - (iss + 1);
    if (g.session == s && g.length > 0 && offset >= sent)
      tb_fail($sformatf("%s: data frame at %h offered at %0d, the new connection sent %h to %h",
                        what, g.seq, g.offered, iss + 1, iss + 1 + sent));
  end
  wait_quiet();
  ok = n_err == errors;
endtask

task automatic t_reopen_on_wire();
  int offsets[7] = '{-40, -12, -6, 0, 4, 10, 30};
  bit ok;

  // a failing case may leave space held for good or the model out of step, so the sweep
  // stops there
  sess_setup(2);
  sptr_oe_v_set_ack_delay(0, 0);
  foreach (reopen_seen[i, j]) reopen_seen[i][j] = 0;
  reopen_spec_framed = 0;
  ok = 1;
  foreach (offsets[i]) if (ok) reopen_case(0, 0, offsets[i], 4, ok);
  reg_wr(OE_REG_SPEC_DELAY, 100);
  foreach (offsets[i]) if (ok) reopen_case(0, 1, offsets[i], 2 + i % 4, ok);
  if (!ok) begin
    sess_finish("reopen_on_wire");
    return;
  end
  $display("reopen_on_wire: plain frames resolved %0d times before the open took effect and %0d after; speculative frames started after the abort %0d times, resolved %0d before and %0d after",
           reopen_seen[0][0], reopen_seen[0][1], reopen_spec_framed, reopen_seen[1][0],
           reopen_seen[1][1]);
  if (reopen_seen[0][0] == 0 || reopen_seen[0][1] == 0)
    tb_fail("the sweep did not put a plain frame's T on both sides of the open");
  if (reopen_spec_framed == 0)
    tb_fail("no speculative frame started after the abort");
  else if (reopen_seen[1][1] == 0)
    tb_fail("no speculative frame that started after the abort resolved after the open");
  sess_finish("reopen_on_wire");
endtask

// RTO_MIN AND RTO_MAX

// One RTT sample with the venue acknowledging sample_delay cycles late sets RTO, then a
// segment is lost three times. The first resend must come RTO after the commit and each
// later one the doubled RTO after the one before, capped at RTO_MAX. limit is the RTO that
// the specification gives whatever the sample, or -1 when the sample puts it between the
// limits, and then the model's range must lie strictly between them.
task automatic rto_limit_case(int s, int rto_min, int rto_max, int sample_delay, int limit,
                              string what);
  oe_msg m;
  oe_seg g;
  int least, most, mark;
  longint start;
  timers_set(100, rto_min, rto_max, 8, 50);
  sptr_oe_v_set_ack_delay(s, sample_delay);
  send_one(s, 100, m);
  expect_outcome(m, OE_OUT_SENT, {what, ", sample"});
  wait_quiet();
  sptr_oe_v_set_ack_delay(s, 0);
  model_rto(s, least, most);
  $display("%s: RTO_MIN %0d, RTO_MAX %0d, model RTO %0d to %0d ticks", what, rto_min, rto_max,
           least, most);
  if (limit >= 0 && (least != limit || most != limit))
    tb_fail($sformatf("%s: model RTO %0d to %0d ticks, the specification gives %0d", what, least,
                      most, limit));
  if (limit < 0 && !(least > rto_min && most < rto_max))
    tb_fail($sformatf("%s: model RTO %0d to %0d ticks is not between the limits", what, least,
                      most));
  if (limit >= 0) begin
    least = limit;
    most  = limit;
  end

  sptr_oe_v_drop_next(s, 0, 3);
  send_one(s, 80, m);
  expect_outcome(m, OE_OUT_SENT, {what, ", lost message"});
  mark = after_frame(m);
  start = m.frame_t;
  for (int i = 0; i < 3; i++) begin
    tx_wait(s, F_DATA, mark, 4 * most * SESS_TICK + 2000, $sformatf("%s, resend %0d", what, i + 1),
            g, mark);
    if (g == null) break;
    if (g.seq != m.frame_seq || g.length != 80)
      tb_fail($sformatf("%s: resend %0d at %h of %0d bytes, the segment was at %h of 80", what,
                        i + 1, g.seq, g.length, m.frame_seq));
    check_timeout($sformatf("%s: resend %0d after the %s", what, i + 1,
                            i == 0 ? "commit" : "resend before"), g.offered - start, least, most);
    start = g.offered;
    least = min_int(2 * least, rto_max);
    most  = min_int(2 * most, rto_max);
  end
  wait_quiet();
endtask

// Ticks of 10 cycles. Session 0: RTO_MIN 300 above RTO_MAX 100, so RTO_MAX wins. Session 1: a
// short sample raised to RTO_MIN. Session 2: a sample of about 30 ticks between the limits.
// Session 3: the same sample lowered to RTO_MAX.
task automatic t_rto_limits();
  sess_setup(4, 100, 1000, 8);
  rto_limit_case(0, 300, 100, 0, 100, "limits crossed");
  rto_limit_case(1, 60, 1000, 0, 60, "below RTO_MIN");
  rto_limit_case(2, 20, 1000, 300, -1, "between the limits");
  rto_limit_case(3, 20, 50, 300, 50, "above RTO_MAX");
  sess_finish("rto_limits");
endtask

// AN RST OWED ACROSS AN OPEN

// Open writes before the RST could leave, around its send and after it
int rst_open_seen[3];

// Session a carries data both ways, then 500-byte message frames of sessions b and c hold the
// wire back to back, a is aborted during the first, so its RST waits behind both, and a is opened again
// with the write swept across the RST's send. No RST of the earlier incarnation may be offered
// after the open took effect, and one offered before carries that incarnation's snd_nxt and
// rcv_nxt.
task automatic rst_open_case(int a, int b, int c, int open_offset, output bit ok);
  oe_msg m, first, second;
  oe_seg g;
  longint abort_h, open_h, t_pred;
  int unsigned iss, snd_old, rcv_old;
  int mark, rsts, errors;
  string what;
  what = $sformatf("open at T %0d of the last frame ahead of the RST", open_offset);
  errors = n_err;

  sptr_oe_v_send(a, 100 + $urandom % 400, cyc);
  send_one(a, 40 + $urandom % 200, m);
  wait_quiet();
  snd_old = frame_seq_next[a];
  rcv_old = rx_next[a];
  if (!rx_base_known[a] || rcv_old != sptr_oe_m_rcv_nxt(a) || snd_old != sptr_oe_m_snd_nxt(a))
    tb_fail($sformatf("%s: snd_nxt %h and rcv_nxt %h from the ports, the model has %h and %h", what,
                      snd_old, rcv_old, sptr_oe_m_snd_nxt(a), sptr_oe_m_rcv_nxt(a)));

  sptr_oe_v_set_silent(a, 1);
  mark = tx_segs.size();
  first = new_msg(b, 0, 500);
  build_beats(first);
  send(first);
  second = new_msg(c, 0, 500);
  build_beats(second);
  send(second);
  while (rst_n && !(first.e_acc >= 0 && frame_of_session_on(b, first.e_acc, 500))) @(posedge clk);
  ev_expect(a, OE_EV_ABORTED);
  sess_known[a] = 0;
  write_at(sreg(a, OE_SR_COMMAND), OE_CMD_ABORT, cyc + 2, abort_h);
  sess_reset_seen(a);
  while (rst_n && cyc < abort_h + 9) @(posedge clk);
  iss = snd_old + 32'h2000_0000 + ($urandom & 32'hFFFF);
  sess_iss[a] = iss;
  reg_wr(sreg(a, OE_SR_ISS), iss);

  // the RST can leave once the frame of c has ended
  while (rst_n && !(first.framed && frame_of_session_on(c, first.frame_t, 500))) @(posedge clk);
  t_pred = frame_t_pred(500);
  sess_epoch[a] = cyc;
  rx_base_known[a] = 0;
  rx_delivered[a] = 0;
  venue_renew_session = a;
  venue_renew_iss = $urandom;
  ev_expect(a, OE_EV_OPENED);
  write_at(sreg(a, OE_SR_COMMAND), OE_CMD_OPEN, t_pred + open_offset, open_h);
  ev_wait(a, OE_EV_OPENED, 20000, {what, ", open"});
  state_check(a, OE_ST_ESTABLISHED, {what, ", after OPENED"});
  wait_record(second);

  rsts = 0;
  for (int i = mark; i < tx_segs.size(); i++) begin
    g = tx_segs[i];
    if (g.session != a || g.flags != F_RST) continue;
    rsts++;
    $display("%s: abort at %0d, RST %0d to %0d, open at %0d, T of the frame ahead %0d", what,
             abort_h, g.offered, g.last, open_h, second.frame_t);
    if (g.offered > open_h + 8)
      tb_fail($sformatf("%s: RST of the earlier incarnation offered at %0d, the open written at %0d took effect by %0d",
                        what, g.offered, open_h, open_h + 8));
    else if (g.seq != snd_old || g.ack != rcv_old)
      tb_fail($sformatf("%s: RST offered at %0d with sequence %h and ACK %h, the earlier incarnation's snd_nxt is %h and rcv_nxt %h",
                        what, g.offered, g.seq, g.ack, snd_old, rcv_old));
    if (g.last < open_h) rst_open_seen[2]++;
    else if (g.offered <= open_h) rst_open_seen[1]++;
  end
  if (rsts > 1) tb_fail($sformatf("%s: %0d RSTs for one abort", what, rsts));
  if (rsts == 0) begin
    $display("%s: abort at %0d, no RST, open at %0d, T of the frame ahead %0d", what, abort_h,
             open_h, second.frame_t);
    if (open_h < second.frame_t) rst_open_seen[0]++;
  end
  incarnation_start(a, iss);
  ok = n_err == errors;
endtask

task automatic t_rst_across_open();
  int offsets[13] = '{-60, -24, -10, -6, -3, -1, 0, 1, 3, 6, 10, 16, 30};
  bit ok;

  // after a failing case the model no longer follows the session, so the sweep stops there
  sess_setup(3);
  foreach (rst_open_seen[i]) rst_open_seen[i] = 0;
  ok = 1;
  foreach (offsets[i]) if (ok) rst_open_case(0, 1, 2, offsets[i], ok);
  if (!ok) begin
    sess_finish("rst_across_open");
    return;
  end
  $display("rst_across_open: open written while the RST waited %0d times, during its frame %0d, after it %0d",
           rst_open_seen[0], rst_open_seen[1], rst_open_seen[2]);
  if (rst_open_seen[0] == 0 || rst_open_seen[2] == 0)
    tb_fail("the sweep did not write the open both before the RST could leave and after it left");
  sess_finish("rst_across_open");
endtask

// REOPEN TWICE AND MORE WITH MESSAGES QUEUED

// Launches held back: m_sts is held off and session 1 sends until one of its messages stays
// without a frame for 400 cycles on an idle MAC. The status FIFO is then full, so no message
// launches or resolves until m_sts is released, and that message is next in launch order.
task automatic rq_hold(string what, output oe_msg held);
  sts_mode = BP_HOLD;
  held = null;
  for (int i = 0; i < 64; i++) begin
    oe_msg m;
    longint start;
    m = new_msg(1, 0, 24);
    build_beats(m);
    send(m);
    while (rst_n && m.e_acc < 0) @(posedge clk);
    start = cyc;
    while (rst_n && !m.framed && cyc - start < 400) @(posedge clk);
    if (!m.framed) begin
      held = m;
      return;
    end
  end
  tb_fail($sformatf("%s: launches not held back with m_sts held", what));
endtask

// Cycle in which the register port has taken both halves of the next write of value to
// address; writes are never interleaved here
task automatic rq_write_taken(bit [11:0] address, int unsigned value, output longint c);
  bit aw, w;
  bit [11:0] a;
  bit [31:0] d;
  aw = 0;
  w  = 0;
  c  = -1;
  while (rst_n) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw = 1;
      a  = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w = 1;
      d = s_axil_wdata;
    end
    if (aw && w) begin
      if (a == address && d == value) begin
        c = cyc;
        return;
      end
      aw = 0;
      w  = 0;
    end
  end
endtask

// The beats of m held back by its stall go on at once
task automatic rq_unstall(oe_msg m);
  while (rst_n && !(app_cur == m && app_gap > 0)) @(posedge clk);
  app_gap = 0;
endtask

// round kinds
localparam RQ_QUEUED = 0;        // launches released once the last incarnation's messages wait
localparam RQ_RELEASE = 1;       // launches released offset cycles after the last open is taken
localparam RQ_STALL = 2;         // a message's last beat offset cycles after the last open
localparam RQ_STALL_OPENED = 3;  // a message's second half after the last OPENED

longint rq_open_taken;
int     rq_sides[2];  // release rounds resolved before the SYN-ACK, and after it took effect

// The open command of session 0 is watched, and offset cycles after it is taken the round's
// action at the last open is done.
task automatic rq_watch_open(int kind, int offset, oe_msg stalled);
  rq_write_taken(sreg(0, OE_SR_COMMAND), OE_CMD_OPEN, rq_open_taken);
  if (kind != RQ_RELEASE && kind != RQ_STALL) return;
  repeat (offset) @(posedge clk);
  if (kind == RQ_RELEASE) sts_mode = BP_READY;
  else rq_unstall(stalled);
endtask

// A message of session 0, plain or speculative with a send verdict at once
task automatic rq_queue(int length, bit spec, ref oe_msg list[$], input int stall_beat = -1);
  oe_msg m;
  m = new_msg(0, spec, length);
  build_beats(m, 0, stall_beat, stall_beat < 0 ? 0 : 1_000_000);
  send(m);
  if (spec) give_verdict(m, 1, VM_NOW, 0);
  list.push_back(m);
endtask

// Two send buffers' worth of session 0, each time a whole descriptor ring of messages with
// the venue holding its ACKs, so every word and descriptor must be free at once
task automatic rq_space(string what);
  int n, length;
  n = 1 << DESC_AW;
  length = 16 * (1 << SBUF_AW) / n;
  if (length > 512) length = 512;
  for (int fill = 0; fill < 2; fill++) begin
    oe_msg list[$];
    sptr_oe_v_set_ack_delay(0, 3000);
    for (int i = 0; i < n; i++) begin
      oe_msg m;
      m = new_msg(0, i % 2, length);
      build_beats(m);
      send(m);
      if (m.spec) give_verdict(m, 1, VM_NOW, 0);
      list.push_back(m);
    end
    foreach (list[i])
      expect_outcome(list[i], OE_OUT_SENT, $sformatf("%s, send buffer %0d after the opens", what,
                                                     fill + 1));
    sptr_oe_v_set_ack_delay(0, 0);
    wait_quiet();
  end
endtask

// Messages of session 0 wait behind the held launches, then the session is aborted and opened
// again, opens times, each open completing its handshake. A message is taken in each of the
// first three new incarnations that is not the last, or one message stalls between its beats
// from before the first abort to after the last open. Messages of the last incarnation are
// taken too. Every older message must resolve CLOSED and no data frame of its length may
// leave, every newer one must be SENT, and with fill set two send buffers' worth must then
// be SENT.
task automatic rq_round(int opens, int kind, int offset, bit fill, bit stall_spec = 0);
  oe_msg old[$], fresh[$], stalled, held;
  oe_seg synack;
  longint first_abort;
  int mark, rmark, index;
  bit stall;
  string what;
  stall = kind == RQ_STALL || kind == RQ_STALL_OPENED;
  case (kind)
    RQ_QUEUED: what = $sformatf("%0d opens", opens);
    RQ_RELEASE:
    what = $sformatf("%0d opens, launches released %0d cycles after the last open", opens, offset);
    RQ_STALL:
    what = $sformatf("%0d opens, %s message's last beat %0d cycles after the last open", opens,
                     stall_spec ? "speculative" : "plain", offset);
    default: what = $sformatf("%0d opens, %s message's second half after the last OPENED", opens,
                              stall_spec ? "speculative" : "plain");
  endcase
  $display("reopen_twice_queued: %s", what);
  rq_hold(what, held);

  // messages of the incarnation about to end
  stalled = null;
  rq_queue(40, 0, old);
  if (stall) begin
    rq_queue(250, stall_spec, old, kind == RQ_STALL ? 31 : 16);
    stalled = old[old.size()-1];
    while (rst_n && !(app_cur == stalled && app_gap > 0)) @(posedge clk);
  end else begin
    rq_queue(300, 1, old);
    if (opens < 4) rq_queue(1, 0, old);
    while (rst_n && old[old.size()-1].e_acc < 0) @(posedge clk);
  end
  repeat (100) @(posedge clk);
  foreach (old[i])
    if (old[i].framed || old[i].has_rec)
      tb_fail($sformatf("%s: message %0d of session 0 launched while launches were held", what,
                        old[i].id));

  // aborts and opens
  mark = tx_segs.size();
  first_abort = cyc;
  for (int k = 0; k < opens; k++) begin
    ev_expect(0, OE_EV_ABORTED);
    cmd_abort(0);
    ev_wait(0, OE_EV_ABORTED, 2000, {what, ", abort"});
    sess_reset_seen(0);
    foreach (old[i])
      if (old[i].has_rec)
        tb_fail($sformatf("%s: message %0d resolved while launches were held", what, old[i].id));
    rq_open_taken = -1;
    rmark = rx_segs.size();
    fork
      rq_watch_open(k == opens - 1 ? kind : -1, offset, stalled);
    join_none
    open_one(0, $urandom, $urandom);
    if (rq_open_taken < 0) tb_fail({what, ", the open command was not seen"});
    if (!stall && k < opens - 1 && k < 3) begin
      rq_queue(k == 1 ? 150 : (k == 0 ? 77 : 33), k == 1, old);
      while (rst_n && old[old.size()-1].e_acc < 0) @(posedge clk);
    end
  end
  venue_wait(0, (1 << OE_TCP_SYN) | (1 << OE_TCP_ACK), (1 << OE_TCP_SYN) | (1 << OE_TCP_ACK), rmark,
             10, {what, ", SYN-ACK of the last open"}, synack, index);
  if (kind == RQ_STALL_OPENED) rq_unstall(stalled);

  // messages of the last incarnation
  rq_queue(200, 0, fresh);
  rq_queue(96, 1, fresh);
  while (rst_n && fresh[1].e_acc < 0) @(posedge clk);
  if (kind != RQ_RELEASE) begin
    repeat (50) @(posedge clk);
    foreach (old[i])
      if (old[i].has_rec)
        tb_fail($sformatf("%s: message %0d resolved while launches were held", what, old[i].id));
    sts_mode = BP_READY;
  end
  if (stall) begin
    if (stalled.f_acc >= first_abort)
      tb_fail($sformatf("%s: the stalled message's first beat at %0d, after the abort at %0d",
                        what, stalled.f_acc, first_abort));
    if (stalled.e_acc <= rq_open_taken)
      tb_fail($sformatf("%s: the stalled message's last beat at %0d, before the open at %0d",
                        what, stalled.e_acc, rq_open_taken));
    $display("%s: first beat %0d cycles before the first abort, last beat %0d after the last open",
             what, first_abort - stalled.f_acc, stalled.e_acc - rq_open_taken);
  end

  // outcomes
  foreach (old[i]) begin
    expect_outcome(old[i], OE_OUT_CLOSED, {what, ", message of an earlier incarnation"});
    if (old[i].framed)
      tb_fail($sformatf("%s: message %0d of an earlier incarnation has a frame at %0d", what,
                        old[i].id, old[i].frame_start));
  end
  foreach (fresh[i])
    expect_outcome(fresh[i], OE_OUT_SENT, {what, ", message of the last incarnation"});
  if (kind == RQ_RELEASE && synack != null) begin
    if (old[0].rec_cyc <= synack.last) rq_sides[0]++;
    else if (held.frame_t >= synack.last + 8) rq_sides[1]++;
    $display("%s: SYN-ACK %0d cycles after the open, first old record %0d after the SYN-ACK, the held message's T %0d",
             what, synack.last - rq_open_taken, old[0].rec_cyc - synack.last,
             held.frame_t - synack.last);
  end
  wait_quiet();
  if (fill) rq_space(what);
  foreach (old[i])
    if (tx_count(0, F_DATA, mark, old[i].payload.size()) != 0)
      tb_fail($sformatf("%s: a data frame of session 0 with the %0d bytes of message %0d", what,
                        old[i].payload.size(), old[i].id));
endtask

// Every kind of round, then launches released at a sweep of cycles across the last open's
// handshake, which must resolve the old messages both before the SYN-ACK and after it took
// effect; the last round of the sweep checks the space of all of them.
task automatic t_reopen_twice_queued();
  sess_setup(2, 40, 400, 8);
  reg_wr(OE_REG_ACK_DELAY, 200);
  rq_round(2, RQ_QUEUED, 0, 1);
  rq_round(3, RQ_QUEUED, 0, 1);
  rq_round(4, RQ_QUEUED, 0, 1);
  rq_round(17, RQ_QUEUED, 0, 1);
  rq_round(2, RQ_STALL, 0, 1, 0);
  rq_round(2, RQ_STALL, 9, 1, 1);
  rq_round(2, RQ_STALL_OPENED, 0, 1, 0);
  rq_round(3, RQ_STALL_OPENED, 0, 1, 1);
  rq_sides[0] = 0;
  rq_sides[1] = 0;
  for (int d = 0; d <= 24; d += 3) rq_round(2, RQ_RELEASE, d, d == 24);
  if (rq_sides[0] == 0 || rq_sides[1] == 0)
    tb_fail($sformatf("launch release sweep: %0d rounds resolved before the SYN-ACK, %0d after it took effect",
                      rq_sides[0], rq_sides[1]));
  sess_finish("reopen_twice_queued");
endtask

// AN ANSWER THAT COMES BEFORE THE SYN

// Round kinds and the session's history
localparam SE_SYNACK = 0;     // a SYN-ACK for ISS + 1 while transmit holds the SYN
localparam SE_RST = 1;        // an RST ACK for ISS + 1 while transmit holds the SYN
localparam SE_CONTROL = 2;    // the venue's own SYN-ACK right after the SYN
localparam SE_KINDS = 3;

// cycles from the SYN's last beat to the first beat of a control round's SYN-ACK, at most
localparam SE_CONTROL_LEAD = 4;

int se_ran[SE_KINDS][2];      // rounds completed, by kind and by fresh (0) or reopened (1)

function automatic string se_kind_name(int kind);
  case (kind)
    SE_SYNACK: return "early SYN-ACK";
    SE_RST: return "early RST";
    default: return "control";
  endcase
endfunction

function automatic int unsigned se_drops();
  int unsigned least, most;
  sptr_oe_m_drops(OE_DROP_SEGMENT, least, most);
  return least;
endfunction

// An early answer on s_mac with the given ACK number, then the state it must have left alone.
// held is cleared when the session left SYN_SENT.
task automatic se_answer(int s, int kind, int unsigned ack, int unsigned snd_nxt, string what,
                         output longint last, output int unsigned dropped, output bit held);
  oe_seg g;
  bit valid;
  int rmark, index, es, ec, st;
  int unsigned count_before, count_after, nxt, una;
  bit [7:0] flags;
  flags = kind == SE_RST ? F_RST : (F_SYN | F_ACK);
  reg_rd(OE_REG_CNT_DROP + 4 * OE_DROP_SEGMENT, count_before);
  rmark = rx_segs.size();
  sptr_oe_v_send_answer(s, kind == SE_RST, ack, cyc);
  venue_wait(s, 8'hFF, flags, rmark, 2000, what, g, index);
  last = g == null ? -1 : g.last;
  if (g != null && g.ack != ack)
    tb_fail($sformatf("%s: the answer carries ACK %h, %h was asked for", what, g.ack, ack));
  repeat (40) @(posedge clk);

  // dropped, counted, and nothing else
  reg_rd(OE_REG_CNT_DROP + 4 * OE_DROP_SEGMENT, count_after);
  ev_pop(valid, es, ec, what);
  state_read(s, st);
  reg_rd(sreg(s, OE_SR_SND_NXT), nxt);
  reg_rd(sreg(s, OE_SR_SND_UNA), una);
  dropped = count_after - count_before;
  held = st == OE_ST_SYN_SENT;
  $display("%s: last beat at %0d, DROP_SEGMENT %0d to %0d, event %s, %s, SND_NXT %h, SND_UNA %h",
           what, last, count_before, count_after, valid ? event_name(ec) : "none", state_name(st),
           nxt, una);
  if (dropped != 1)
    tb_fail($sformatf("%s: DROP_SEGMENT went from %0d to %0d, expected one drop", what,
                      count_before, count_after));
  if (valid)
    tb_fail($sformatf("%s: event %s of session %0d raised by a segment that must be dropped",
                      what, event_name(ec), es));
  if (!held)
    tb_fail($sformatf("%s: session %0d is %s, expected SYN_SENT", what, s, state_name(st)));
  if (nxt != snd_nxt)
    tb_fail($sformatf("%s: SND_NXT reads %h, expected the old %h", what, nxt, snd_nxt));
  if (una != sess_iss[s])
    tb_fail($sformatf("%s: SND_UNA reads %h, expected ISS %h", what, una, sess_iss[s]));
endtask

// One round on a CLOSED session whose venue listens. Early rounds open with transmit held,
// present the answer for ISS + 1 and then one for the old snd_nxt, and only then let the SYN
// go; the control round opens with transmit on. Every round then completes the open with the
// venue's own SYN-ACK and sends three messages and a report. A session that an answer moved
// out of SYN_SENT is aborted instead, and opened is cleared.
task automatic se_round(int s, int kind, bit reopened, int unsigned iss, int unsigned viss,
                        output bit opened);
  oe_seg syn, synack;
  oe_msg m;
  int mark, rmark, index;
  int unsigned old_nxt, next_seq, dropped, total_dropped, drops_before;
  longint answer_last, old_last;
  bit held;
  string what;
  what = $sformatf("session %0d %s %s", s, reopened ? "reopened" : "fresh", se_kind_name(kind));
  opened = 0;

  // the old snd_nxt, which the ACK number ISS + 1 must not match
  reg_rd(sreg(s, OE_SR_SND_NXT), old_nxt);
  if (iss + 1 == old_nxt) iss += 32'h100;
  config_session(s, iss, 65535, sess_inflight[s]);
  sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], viss, venue_mss[s],
                   venue_window[s]);
  sent_list[s].delete();
  rx_base_known[s] = 0;
  rx_delivered[s] = 0;
  total_dropped = 0;
  answer_last = -1;
  old_last = -1;
  drops_before = se_drops();

  // open, held or not
  if (kind != SE_CONTROL) reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_RX_EN);
  mark = tx_segs.size();
  rmark = rx_segs.size();
  sess_epoch[s] = cyc;
  cmd_open(s);
  if (kind != SE_CONTROL) begin
    repeat (40) @(posedge clk);
    state_check(s, OE_ST_SYN_SENT, $sformatf("%s: after the open", what));
    reg_check(sreg(s, OE_SR_SND_NXT), 32'hFFFF_FFFF, old_nxt,
              $sformatf("%s: SND_NXT with the SYN held", what));
    se_answer(s, kind, iss + 1, old_nxt, $sformatf("%s for ISS + 1", what), answer_last, dropped,
              held);
    total_dropped += dropped;
    if (held) begin
      se_answer(s, kind, old_nxt, old_nxt, $sformatf("%s for the old snd_nxt", what), old_last,
                dropped, held);
      total_dropped += dropped;
    end
    if (tx_segs.size() != mark) tb_fail($sformatf("%s: a frame left with transmit disabled", what));
    if (!held) begin
      int st;
      state_read(s, st);
      if (st != OE_ST_CLOSED) begin
        ev_expect(s, OE_EV_ABORTED);
        cmd_abort(s);
        ev_wait(s, OE_EV_ABORTED, 2000, $sformatf("%s: abort after the failed round", what));
      end
      sess_reset_seen(s);
      reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
      repeat (400) @(posedge clk);
      ev_drain($sformatf("%s: after the failed round", what));
      return;
    end
    rmark = rx_segs.size();
    reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
  end

  // the SYN and the venue's SYN-ACK
  ev_expect(s, OE_EV_OPENED);
  tx_wait(s, F_SYN, mark, 2000, $sformatf("%s: SYN", what), syn, index);
  if (syn != null && (syn.seq != iss || syn.ack != 0))
    tb_fail($sformatf("%s: SYN at %h with ACK number %h, ISS %h", what, syn.seq, syn.ack, iss));
  venue_wait(s, 8'hFF, F_SYN | F_ACK, rmark, 2000, $sformatf("%s: SYN-ACK", what), synack, index);
  ev_wait(s, OE_EV_OPENED, 4000, what);
  state_check(s, OE_ST_ESTABLISHED, $sformatf("%s: after OPENED", what));
  reg_check(sreg(s, OE_SR_SND_NXT), 32'hFFFF_FFFF, iss + 1, $sformatf("%s: SND_NXT open", what));
  reg_check(sreg(s, OE_SR_SND_UNA), 32'hFFFF_FFFF, iss + 1, $sformatf("%s: SND_UNA open", what));
  reg_check(sreg(s, OE_SR_RCV_NXT), 32'hFFFF_FFFF, viss + 1, $sformatf("%s: RCV_NXT open", what));
  if (tx_count(s, F_SYN, mark) != 1 || tx_count(s, F_RST, mark) != 0)
    tb_fail($sformatf("%s: %0d SYNs and %0d RSTs for one open", what, tx_count(s, F_SYN, mark),
                      tx_count(s, F_RST, mark)));
  if (kind == SE_CONTROL && se_drops() != drops_before)
    tb_fail($sformatf("%s: the model counts %0d segments dropped", what, se_drops() - drops_before));
  sent_seq_next[s] = iss + 1;
  frame_seq_next[s] = iss + 1;
  sess_known[s] = 1;
  opened = 1;

  // messages at ISS + 1 on
  next_seq = iss + 1;
  for (int i = 0; i < 3; i++) begin
    send_one(s, 1 + $urandom % 300, m, i == 1);
    if (m.outcome != OE_OUT_SENT || m.rec_seq != next_seq)
      tb_fail($sformatf("%s: message %0d is %s at %h, expected SENT at %h", what, i,
                        outcome_name(m.outcome), m.rec_seq, next_seq));
    next_seq = m.rec_seq + m.payload.size();
  end
  sptr_oe_v_send(s, 100 + $urandom % 200, cyc);
  wait_quiet();

  if (syn != null && synack != null) begin
    $display("%s: old SND_NXT %h, ISS %h, %0d answers dropped, SYN %0d to %0d, SYN-ACK %0d to %0d (%0d after the SYN), messages from %h",
             what, old_nxt, iss, total_dropped, syn.offered, syn.last, synack.offered, synack.last,
             synack.offered - syn.last, iss + 1);
    if (kind == SE_CONTROL && synack.offered - syn.last > SE_CONTROL_LEAD)
      tb_fail($sformatf("%s: the SYN-ACK started %0d cycles after the SYN's last beat, more than %0d",
                        what, synack.offered - syn.last, SE_CONTROL_LEAD));
    else if (kind == SE_CONTROL || (answer_last >= 0 && old_last >= 0 && old_last < syn.offered))
      se_ran[kind][reopened]++;
  end
endtask

// The session closes by abort, so that its snd_nxt stays where the data left it
task automatic se_close(int s);
  ev_expect(s, OE_EV_ABORTED);
  cmd_abort(s);
  ev_wait(s, OE_EV_ABORTED, 2000, $sformatf("abort of session %0d", s));
  sess_reset_seen(s);
  repeat (200) @(posedge clk);
endtask

// Three passes over three sessions, each kind on each session once: fresh sessions first,
// then reopened with the same ISS, then reopened with another.
task automatic t_synack_early();
  int unsigned iss[3], viss[3];
  int missing;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  timers_set(40, 20, 120, 6, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  config_global();
  ev_drain("before the first open");
  for (int s = 0; s < 3; s++) begin
    iss[s] = $urandom;
    viss[s] = $urandom;
  end
  for (int pass = 0; pass < 3; pass++)
    for (int s = 0; s < 3; s++) begin
      bit opened;
      if (pass == 2) iss[s] = $urandom;
      se_round(s, (s + pass) % SE_KINDS, pass > 0, iss[s], viss[s] + pass, opened);
      if (pass < 2 && opened) se_close(s);
    end

  missing = 0;
  for (int k = 0; k < SE_KINDS; k++)
    for (int r = 0; r < 2; r++) begin
      $display("synack_early: %s on a %s session, %0d rounds", se_kind_name(k),
               r ? "reopened" : "fresh", se_ran[k][r]);
      if (se_ran[k][r] == 0) missing++;
    end
  if (missing != 0) tb_fail($sformatf("synack_early: %0d kinds of round did not run", missing));
  sess_finish("synack_early");
endtask

task automatic run_session(input string name, output bit found);
  found = 1;
  case (name)
    "rto_backoff": t_rto_backoff();
    "fast_retransmit": t_fast_retransmit();
    "retry_reset": t_retry_reset();
    "e5_zero_window": t_e5_zero_window();
    "rst_rfc5961": t_rst_rfc5961();
    "close_ours": t_close_ours();
    "close_peer_first": t_close_peer_first();
    "close_simultaneous": t_close_simultaneous();
    "close_queued": t_close_queued();
    "abort_queued": t_abort_queued();
    "syn_retries": t_syn_retries();
    "reopen_incarnation": t_reopen_incarnation();
    "seq_wrap": t_seq_wrap();
    "rst_timing": t_rst_timing();
    "reopen_after_close": t_reopen_after_close();
    "rtx_acked": t_rtx_acked();
    "ignored_commands": t_ignored_commands();
    "open_refused": t_open_refused();
    "event_overflow": t_event_overflow();
    "reopen_on_wire": t_reopen_on_wire();
    "rto_limits": t_rto_limits();
    "rst_across_open": t_rst_across_open();
    "reopen_twice_queued": t_reopen_twice_queued();
    "synack_early": t_synack_early();
    default: found = 0;
  endcase
endtask
