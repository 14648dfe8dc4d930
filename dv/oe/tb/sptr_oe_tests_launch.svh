// STRAY SEGMENTS AND THE LAUNCH ORDER

// venue segments that session control drops and answers at once
localparam STRAY_ACK_AHEAD = 0;
localparam STRAY_DATA_AHEAD = 1;
localparam STRAY_RST_IN_WINDOW = 2;
localparam STRAY_FIN_AGAIN = 3;
localparam STRAY_DATA_OLD = 4;

localparam LAUNCH_GUARD = 8;           // frames of higher classes a waiting frame may see
localparam LAUNCH_ANSWER_CYCLES = 64;  // an ACK sent at once, as the session tests take it
localparam LAUNCH_MARGIN = 10;         // offsets swept beyond each end of the message frame
localparam LAUNCH_MSG_BYTES = 200;

function automatic string stray_name(int kind);
  case (kind)
    STRAY_ACK_AHEAD: return "ACK beyond snd_nxt";
    STRAY_DATA_AHEAD: return "segment beyond rcv_nxt";
    STRAY_RST_IN_WINDOW: return "RST in the window";
    STRAY_FIN_AGAIN: return "FIN sent again";
    default: return "old segment";
  endcase
endfunction

function automatic bit [7:0] stray_flags(int kind);
  case (kind)
    STRAY_ACK_AHEAD: return F_ACK;
    STRAY_RST_IN_WINDOW: return F_RST;
    STRAY_FIN_AGAIN: return F_FIN;
    default: return F_DATA;
  endcase
endfunction

// First venue frame of session s in the log from index from
task automatic venue_next_frame(int s, int from, int limit, string what, output oe_seg g);
  longint deadline;
  deadline = cyc + limit;
  g = null;
  while (rst_n && g == null && cyc < deadline) begin
    for (int i = from; i < rx_segs.size() && g == null; i++)
      if (rx_segs[i].session == s) g = rx_segs[i];
    if (g == null) @(posedge clk);
  end
  if (g == null)
    tb_fail($sformatf("%s: no venue frame of session %0d within %0d cycles", what, s, limit));
endtask

// Records in, links quiet and every SENT byte acknowledged by the venue. Unlike wait_quiet it
// does not wait out ACK_DELAY, and venue data the engine has not acknowledged yet is allowed.
task automatic launch_settle(int limit, string what);
  longint deadline;
  bit done;
  deadline = cyc + limit;
  wait_records();
  done = 0;
  while (rst_n && !done && cyc < deadline) begin
    done = !mtx_in_frame && !m_mac_tvalid && rxd_n == 0;
    for (int s = 0; s < SESSIONS; s++)
      if (sess_known[s] == 1 && (sptr_oe_v_rx_length(s) != sent_bytes(s) ||
                                 venue_ack[s] != sent_seq_next[s]))
        done = 0;
    if (!done) @(posedge clk);
  end
  if (!done) tb_fail($sformatf("%s: traffic not settled in %0d cycles", what, limit));
  repeat (8) @(posedge clk);
endtask

// ACK OWED AT ONCE WHILE A FRAME OF THE SESSION IS ON THE WIRE

// One round: a message frame of session s, and a stray segment whose last beat is placed
// target cycles after the frame's first beat. Its answer is a frame of the session carrying
// the ACK flag whose first beat is offered after that last beat and within 64 cycles of the
// later of that beat and the frame's T; a frame that starts after the segment carries the ACK
// as well as a pure ACK does.
task automatic owed_round(int s, int kind, int offset, int target, inout longint lag,
                          output int seen, output int length, output bit answered);
  oe_msg m;
  oe_seg g, answer;
  int rmark;
  longint start, call, limit;
  m = new_msg(s, 0, LAUNCH_MSG_BYTES);
  build_beats(m);
  send(m);
  while (rst_n && m.f_acc < 0) @(posedge clk);
  start = m.f_acc + m.beat_data.size() - 1 + OE_PLAIN_LAT;
  while (rst_n && cyc < start + target - lag) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  call = cyc;
  sptr_oe_v_send_stray(s, kind, offset, cyc);
  venue_next_frame(s, rmark, 400, stray_name(kind), g);
  wait_record(m);
  seen = 9999;
  length = 0;
  answered = 0;
  if (g == null || !m.framed) begin
    tb_fail($sformatf("%s: round at offset %0d has no segment or no message frame",
                      stray_name(kind), target));
    return;
  end
  if (g.flags != stray_flags(kind))
    tb_fail($sformatf("%s: the venue's next frame has flags %h", stray_name(kind), g.flags));
  lag = g.last - call;
  seen = g.last - m.frame_start;
  length = m.frame_t - m.frame_start;

  // the answer
  limit = ((g.last > m.frame_t) ? g.last : m.frame_t) + LAUNCH_ANSWER_CYCLES;
  while (rst_n && cyc < limit + 32) @(posedge clk);
  answer = null;
  foreach (tx_segs[i])
    if (answer == null && tx_segs[i].session == s && tx_segs[i].offered > g.last &&
        tx_segs[i].offered <= limit && tx_segs[i].flags[OE_TCP_ACK] &&
        !tx_segs[i].flags[OE_TCP_RST] && !tx_segs[i].flags[OE_TCP_SYN])
      answer = tx_segs[i];
  answered = answer != null;
  if (answered && answer.ack != sptr_oe_m_rcv_nxt(s))
    tb_fail($sformatf("%s: answer at cycle %0d carries ACK %h, rcv_nxt %h", stray_name(kind),
                      answer.offered, answer.ack, sptr_oe_m_rcv_nxt(s)));
  if ($test$plusargs("trace"))
    $display("trace: %s, last beat %0d (frame %0d to T %0d): %s", stray_name(kind), g.last,
             m.frame_start, m.frame_t,
             answered ? $sformatf("answered at %0d", answer.offered) : "no answer");
  launch_settle(3000, stray_name(kind));
endtask

// The stray segment's last beat swept from before the frame's first beat to after its T
task automatic owed_sweep(int s, int kind, int offset);
  bit hit[int];
  int missed[$];
  int seen, length, frame_length, rounds;
  longint lag;
  bit answered;
  string list;
  frame_length = -1;
  lag = 8;
  rounds = 0;
  for (int target = -LAUNCH_MARGIN;
       rst_n && (frame_length < 0 || target <= frame_length + LAUNCH_MARGIN); target++) begin
    owed_round(s, kind, offset, target, lag, seen, length, answered);
    if (frame_length < 0) frame_length = length;
    hit[seen] = 1;
    rounds++;
    if (!answered) missed.push_back(seen);
  end
  list = "";
  foreach (missed[i]) list = {list, $sformatf(" %0d", missed[i])};
  if (missed.size() > 0)
    tb_fail($sformatf("%s on session %0d: no ACK answered the segment whose last beat came at%s cycles from the first beat of a frame of the session (its T at %0d)",
                      stray_name(kind), s, list, frame_length));
  list = "";
  for (int o = -LAUNCH_MARGIN / 2; o <= frame_length + LAUNCH_MARGIN / 2; o++)
    if (!hit.exists(o)) list = {list, $sformatf(" %0d", o)};
  if (list != "")
    tb_fail($sformatf("%s: the sweep never placed the segment's last beat at%s", stray_name(kind),
                      list));
  $display("%s on session %0d: %0d rounds, last beat from %0d to %0d cycles after the frame's first beat (T at %0d), %0d unanswered",
           stray_name(kind), s, rounds, -LAUNCH_MARGIN, frame_length + LAUNCH_MARGIN,
           frame_length, missed.size());
endtask

// Session 0 takes the ACK beyond snd_nxt, the segment beyond rcv_nxt, the RST in the window and
// the old segment; session 1 is in CLOSE_WAIT and takes the FIN sent again. The venues
// acknowledge 100 cycles late, so their ACKs stay clear of the frames swept.
task automatic t_ack_owed_on_wire();
  sess_setup(2);
  for (int s = 0; s < 2; s++) sptr_oe_v_set_ack_delay(s, 100);
  sptr_oe_v_send(0, 300, cyc);
  ev_expect(1, OE_EV_PEER_FIN);
  sptr_oe_v_close(1, cyc);
  ev_wait(1, OE_EV_PEER_FIN, 3000, "peer FIN");
  state_check(1, OE_ST_CLOSE_WAIT, "peer FIN in ESTABLISHED");
  wait_quiet();
  owed_sweep(0, STRAY_ACK_AHEAD, 32'h0001_0000);
  owed_sweep(0, STRAY_DATA_AHEAD, 1000);
  owed_sweep(0, STRAY_RST_IN_WINDOW, 100);
  owed_sweep(0, STRAY_DATA_OLD, 0);
  owed_sweep(1, STRAY_FIN_AGAIN, 0);
  state_check(0, OE_ST_ESTABLISHED, "after the stray segments");
  state_check(1, OE_ST_CLOSE_WAIT, "after the FIN sent again");
  sess_finish("ack_owed_on_wire");
endtask

// STARVATION GUARD WITH SEVERAL FRAMES WAITING

// Every frame to the MAC with its class and first beat, sampled between edges so that the
// next frame's first beat has not replaced it yet
int     flog_cls[$];
longint flog_offer[$];
bit     flog_run;

task automatic frame_log_monitor();
  int frames, counts[8];
  frames = mtx_frames;
  foreach (counts[i]) counts[i] = mtx_class_count[i];
  while (flog_run && rst_n) begin
    @(negedge clk);
    if (mtx_frames != frames) begin
      int cls;
      cls = 0;
      foreach (counts[i]) if (mtx_class_count[i] != counts[i]) cls = i;
      flog_cls.push_back(cls);
      flog_offer.push_back(mtx_first_offer);
      frames = mtx_frames;
      foreach (counts[i]) counts[i] = mtx_class_count[i];
    end
  end
endtask

// Frames of classes above cls whose first beat came after cycle start and before cycle stop
function automatic int higher_between(int cls, longint start, longint stop);
  int n;
  n = 0;
  foreach (flog_cls[i])
    if (flog_cls[i] >= TX_MESSAGE && flog_cls[i] < cls && flog_offer[i] > start &&
        flog_offer[i] < stop)
      n++;
  return n;
endfunction

function automatic string class_name(int cls);
  case (cls)
    TX_MESSAGE: return "message";
    TX_CONTROL: return "control";
    TX_RETRANSMIT: return "retransmission";
    TX_OTHER: return "host";
    default: return $sformatf("class %0d", cls);
  endcase
endfunction

int starve_worst[8];

// A waiting frame may see 8 frames of higher classes leave, and one more that may already have
// been handed to the framer when the wait began.
task automatic starve_note(int cls, int seen, string what);
  if (seen > starve_worst[cls]) starve_worst[cls] = seen;
  if (seen > LAUNCH_GUARD + 1)
    tb_fail($sformatf("%s: %0d frames of higher classes left ahead of it", what, seen));
endtask

// Messages of 300 bytes alternating between sessions 2 and 3, more than the launch queue
// holds, so message frames leave back to back and none waits for its own session's commit
task automatic message_stream(int count, output oe_msg list[$]);
  for (int i = 0; i < count; i++) begin
    oe_msg m;
    m = new_msg(2 + i % 2, 0, 300);
    build_beats(m);
    send(m);
    list.push_back(m);
  end
endtask

// Sessions 0 and 1 each take a segment beyond rcv_nxt, gap cycles apart, delay cycles after the
// second message frame of the stream ended. Each owes a duplicate ACK from 8 cycles after its
// segment's last beat at the latest, and counts the message frames that start after that.
task automatic starve_control_round(int delay, int gap);
  oe_msg list[$];
  oe_seg stray[2], answer;
  int rmark[2], index, from, seen[2];
  seen = '{-1, -1};
  message_stream(24, list);
  while (rst_n && !list[1].framed) @(posedge clk);
  from = tx_segs.size();
  repeat (delay) @(posedge clk);
  for (int s = 0; s < 2; s++) begin
    if (s == 1) repeat (gap) @(posedge clk);
    @(negedge clk);
    rmark[s] = rx_segs.size();
    sptr_oe_v_send_stray(s, STRAY_DATA_AHEAD, 1000, cyc);
  end
  for (int s = 0; s < 2; s++)
    venue_next_frame(s, rmark[s], 2000, "segment beyond rcv_nxt", stray[s]);
  wait_records();
  for (int s = 0; s < 2; s++) begin
    if (stray[s] == null) continue;
    tx_wait(s, F_ACK, from, 4000, $sformatf("duplicate ACK of session %0d", s), answer, index);
    if (answer == null) continue;
    if (answer.cls != TX_CONTROL)
      tb_fail($sformatf("duplicate ACK of session %0d taken as class %0d", s, answer.cls));
    seen[s] = higher_between(TX_CONTROL, stray[s].last + 8, answer.offered);
    starve_note(TX_CONTROL, seen[s],
                $sformatf("duplicate ACK of session %0d owed from cycle %0d, offered at %0d", s,
                          stray[s].last + 8, answer.offered));
  end
  $display("control round, segments %0d cycles apart: duplicate ACKs after %0d and %0d message frames",
           gap, seen[0], seen[1]);
  launch_settle(6000, "control round");
endtask

// Two retransmissions, two control frames and two s_host frames wait with transmit disabled
// while messages queue; from the write that enables transmit, each may see at most 8 frames
// of higher classes leave ahead of it.
task automatic starve_all_classes();
  oe_msg m, list[$];
  oe_seg stray;
  int rmark[2], host_before, host_tx_before, rtx_before, acks_before[2];
  int ctl_seen, rtx_seen, host_seen, counted;
  longint commit_last, enable, deadline;
  string order;
  commit_last = 0;
  for (int s = 0; s < 2; s++) begin
    sptr_oe_v_drop_next(s, 0, 1);
    send_one(s, 100, m);
    expect_outcome(m, OE_OUT_SENT, "message whose frame is lost");
    if (m.frame_t > commit_last) commit_last = m.frame_t;
  end
  reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_RX_EN);
  for (int s = 0; s < 2; s++) begin
    @(negedge clk);
    rmark[s] = rx_segs.size();
    sptr_oe_v_send_stray(s, STRAY_DATA_AHEAD, 1000, cyc);
  end
  host_before = shost_taken;
  shost_send(host_tx_frame(200));
  shost_send(host_tx_frame(320));
  message_stream(24, list);
  for (int s = 0; s < 2; s++)
    venue_next_frame(s, rmark[s], 2000, "segment beyond rcv_nxt", stray);

  // past the first expiry of both timers, and short of the second
  deadline = commit_last + tm_rto_init * SESS_TICK + late_slack();
  while (rst_n && (cyc < deadline || shost_taken < host_before + 2)) @(posedge clk);
  host_tx_before = host_tx_frames;
  rtx_before = mtx_class_count[TX_RETRANSMIT];
  for (int s = 0; s < 2; s++) acks_before[s] = ack_frames[s];
  enable = cyc;
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
  wait_records();
  deadline = cyc + 20000;
  while (rst_n && cyc < deadline &&
         (host_tx_frames < host_tx_before + 2 || mtx_class_count[TX_RETRANSMIT] < rtx_before + 2 ||
          ack_frames[0] == acks_before[0] || ack_frames[1] == acks_before[1]))
    @(posedge clk);
  launch_settle(6000, "all classes");

  ctl_seen = 0;
  rtx_seen = 0;
  host_seen = 0;
  order = "";
  foreach (flog_cls[i])
    if (flog_offer[i] > enable && order.len() < 40)
      order = {order, class_name(flog_cls[i]).substr(0, 0)};
  foreach (flog_cls[i]) begin
    if (flog_offer[i] <= enable || flog_cls[i] <= TX_MESSAGE || flog_cls[i] > TX_OTHER) continue;
    counted = higher_between(flog_cls[i], enable, flog_offer[i]);
    starve_note(flog_cls[i], counted,
                $sformatf("%s frame waiting since transmit was enabled at cycle %0d, offered at %0d",
                          class_name(flog_cls[i]), enable, flog_offer[i]));
    if (flog_cls[i] == TX_CONTROL) ctl_seen++;
    if (flog_cls[i] == TX_RETRANSMIT) rtx_seen++;
    if (flog_cls[i] == TX_OTHER) host_seen++;
  end
  $display("all classes waiting from cycle %0d: %0d control, %0d retransmission and %0d host frames after it, frames in order %s",
           enable, ctl_seen, rtx_seen, host_seen, order);
  if (ctl_seen < 2 || rtx_seen < 2 || host_seen != 2)
    tb_fail($sformatf("all classes: %0d control, %0d retransmission and %0d host frames, 2 of each waited",
                      ctl_seen, rtx_seen, host_seen));
endtask

task automatic t_starve_classes();
  sess_setup(4, 40, 400);
  foreach (starve_worst[i]) starve_worst[i] = 0;
  flog_run = 1;
  fork
    frame_log_monitor();
  join_none
  for (int round = 0; round < 6; round++) starve_control_round(7 + 11 * round, 1 + 3 * round);
  starve_all_classes();
  flog_run = 0;
  $display("starvation guard: at most %0d message frames ahead of a control frame, %0d higher frames ahead of a retransmission, %0d ahead of a host frame (%0d and one handed over before the wait allowed)",
           starve_worst[TX_CONTROL], starve_worst[TX_RETRANSMIT], starve_worst[TX_OTHER],
           LAUNCH_GUARD);
  sess_finish("starve_classes");
endtask

// AN EXPIRY MEETING THE ACK THAT RESTARTS ITS TIMER

localparam MEET_RTO = 30;          // ticks, RTO_INIT, RTO_MIN and RTO_MAX alike
localparam MEET_FIRST = -50;       // ACK offsets from the nominal due cycle
localparam MEET_LAST = 40;
localparam MEET_GO = 32;           // cycles a resend may take to start once it may leave
localparam MEET_SESSIONS = 4;
localparam MEET_VENUE_HOLD = 1_000_000;
localparam VC_SEGMENTS_OUT = 1;    // venue counter of frames it built

// Latest first beat of a resend that may leave from cycle free: it may wait behind the frame
// on the wire then, behind at most 8 frames of higher classes and behind retransmissions of
// other sessions, each taking the wire in its turn.
function automatic longint launch_bound(int s, longint free, longint offered);
  longint bound;
  int higher;
  bound = free + MEET_GO;
  higher = 0;
  foreach (tx_segs[i]) begin
    if (tx_segs[i].offered >= offered) break;
    if (tx_segs[i].last + 1 < free || tx_segs[i].offered > bound) continue;
    if (tx_segs[i].offered >= free) begin
      if (tx_segs[i].cls < TX_RETRANSMIT) begin
        if (higher == LAUNCH_GUARD + 1) continue;
        higher++;
      end else if (tx_segs[i].cls != TX_RETRANSMIT || tx_segs[i].session == s) continue;
    end
    if (tx_segs[i].last + MEET_GO > bound) bound = tx_segs[i].last + MEET_GO;
  end
  return bound;
endfunction

// Latest cycle at which the expiry of a timer started by cycle last is taken: it falls due
// MEET_RTO ticks on from the tick that holds its start, and is taken within 2^SESS_AW + 8 cycles
function automatic longint expiry_latest(longint last);
  return last + MEET_RTO * SESS_TICK + SESSIONS + 8;
endfunction

// Earliest first beat of a resend for a timer started by an event at cycle e, as the session
// tests take it: a tick before the timeout and 8 cycles more
function automatic longint resend_earliest(longint e);
  return e + (MEET_RTO - 1) * SESS_TICK - 8;
endfunction

int meet_rounds;
int meet_resent;       // rounds with a resend of the first timer
int meet_in_time;      // rounds where the ACK surely came first
int meet_late;         // rounds where the expiry surely came first
int meet_done;         // sessions whose sweep is over
bit meet_hit[int];

// One round on session s. Message 1 starts the timer and message 2 is lost. The venue's ACK of
// message 1 is placed offset cycles from the nominal due cycle, with 16 bytes of venue data
// right behind it, so that a second segment of the session holds back an expiry offered just
// then. The timer restarted by the ACK must resend message 2. Frames to the venue stay lost
// until the first timer's resends are over, so the venue reacts to none of them.
task automatic meet_round(int s, int offset);
  oe_msg m1, m2;
  oe_seg ack, r;
  int rmark, mark, w1, w2, built;
  longint due, t, free1, free2, lo1, lo2, limit;
  bit need_w2, ok;
  string what;

  // two segments in flight, both taken in one go so that nothing comes between them
  m1 = new_msg(s, 0, 100);
  build_beats(m1);
  m2 = new_msg(s, 0, 60);
  build_beats(m2);
  send(m1);
  send(m2);
  while (rst_n && !m1.framed) @(posedge clk);
  sptr_oe_v_drop_next(s, 0, 8);
  wait_record(m2);
  if (m1.outcome != OE_OUT_SENT || m2.outcome != OE_OUT_SENT || !m2.framed) begin
    tb_fail($sformatf("meet: session %0d messages %s and %s", s, outcome_name(m1.outcome),
                      outcome_name(m2.outcome)));
    return;
  end
  if (sptr_oe_v_rx_length(s) != sent_bytes(s) - m2.payload.size())
    tb_fail($sformatf("meet: session %0d, the venue holds %0d bytes, message 2 not lost", s,
                      sptr_oe_v_rx_length(s)));
  mark = tx_segs.size();

  // the venue's ACK and its data
  due = m1.frame_t + MEET_RTO * SESS_TICK;
  while (rst_n && cyc < due + offset - 8) @(posedge clk);
  @(negedge clk);
  rmark = rx_segs.size();
  built = sptr_oe_v_count(s, VC_SEGMENTS_OUT);
  sptr_oe_v_set_rcv_window(s, venue_window[s], cyc);
  while (rst_n && sptr_oe_v_count(s, VC_SEGMENTS_OUT) == built) @(negedge clk);
  sptr_oe_v_send(s, 16, cyc);
  venue_next_frame(s, rmark, 2000, "venue ACK", ack);
  if (ack == null) return;
  t = ack.last;
  need_w2 = ack.ack != m2.frame_seq + m2.payload.size();
  free1 = expiry_latest(m1.frame_t + 8) + 3;
  lo1 = resend_earliest(m1.frame_t);
  free2 = expiry_latest(t + 8) + 3;
  lo2 = resend_earliest(t);

  // the first timer's resends are lost, the second timer's are not
  while (rst_n && cyc < lo2 - 16) @(posedge clk);
  sptr_oe_v_drop_next(s, 0, 0);
  limit = free2 + 12 * MEET_GO;
  while (rst_n && cyc < limit && !(need_w2 && resend_since(s, mark, lo2))) @(posedge clk);
  while (rst_n && mtx_in_frame) @(posedge clk);

  // every resend of the session since message 2
  w1 = 0;
  w2 = 0;
  what = $sformatf("session %0d, ACK of message 1 at cycle %0d, %0d from the nominal due cycle %0d",
                   s, t, t - due, due);
  for (int i = mark; i < tx_segs.size(); i++) begin
    r = tx_segs[i];
    if (r.session != s || r.flags != F_DATA) continue;
    ok = 0;
    if (r.offered >= lo1 && r.offered <= launch_bound(s, free1, r.offered)) begin
      w1++;
      ok = 1;
    end else if (r.offered >= lo2 && r.offered <= launch_bound(s, free2, r.offered)) begin
      w2++;
      ok = 1;
    end
    if (!ok)
      tb_fail($sformatf("%s: resend at %h offered at cycle %0d, outside %0d to %0d for the first timer and %0d to %0d for the timer the ACK restarted",
                        what, r.seq, r.offered, lo1, launch_bound(s, free1, r.offered), lo2,
                        launch_bound(s, free2, r.offered)));
  end

  // who came first
  if (t + 8 < lo1 - 3) begin
    meet_in_time++;
    if (w1 != 0)
      tb_fail($sformatf("%s: %0d resends for the first timer, which the ACK restarted by cycle %0d",
                        what, w1, t + 8));
  end
  if (t + 1 > free1 - 3) begin
    meet_late++;
    if (w1 == 0)
      tb_fail($sformatf("%s: no resend for the first timer, whose expiry was due by cycle %0d",
                        what, free1 - 3));
  end
  if (w1 > 0) meet_resent++;
  if (need_w2 && w2 == 0)
    tb_fail($sformatf("%s: message 2 (at %h) not resent by cycle %0d, its timer restarted by the ACK",
                      what, m2.frame_seq, launch_bound(s, free2, cyc)));
  if (!need_w2 && w2 != 0)
    tb_fail($sformatf("%s: %0d resends after an ACK of everything", what, w2));
  meet_hit[t - due] = 1;
  meet_rounds++;
  if ($test$plusargs("trace"))
    $display("trace: meet %s: %0d resends for the first timer, %0d for the second", what, w1, w2);

  // the venue acknowledges everything
  limit = cyc + 4000;
  while (rst_n && cyc < limit &&
         (sptr_oe_v_rx_length(s) != sent_bytes(s) || venue_ack[s] != sent_seq_next[s] ||
          rx_delivered[s] != sptr_oe_v_tx_length(s))) begin
    @(negedge clk);
    sptr_oe_v_set_rcv_window(s, venue_window[s], cyc);
    repeat (100) @(posedge clk);
  end
  if (cyc >= limit) tb_fail($sformatf("meet: session %0d not settled", s));
endtask

// A resend of session s in the log from index from, offered at or after cycle since
function automatic bit resend_since(int s, int from, longint since);
  for (int i = from; i < tx_segs.size(); i++)
    if (tx_segs[i].session == s && tx_segs[i].flags == F_DATA && tx_segs[i].offered >= since)
      return 1;
  return 0;
endfunction

// Each session sweeps every offset, all four at once and each from its own start, so that
// the frames of the others keep the arbiter and the wire busy
task automatic meet_sweep(int s);
  int span;
  span = MEET_LAST - MEET_FIRST + 1;
  for (int i = 0; i < span && rst_n; i++)
    meet_round(s, MEET_FIRST + (i + s * span / MEET_SESSIONS) % span);
endtask

task automatic t_expiry_meets_ack();
  string list;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  timers_set(MEET_RTO, MEET_RTO, MEET_RTO, 8, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(MEET_SESSIONS);
  ev_drain("after the open");
  meet_rounds = 0;
  meet_resent = 0;
  meet_in_time = 0;
  meet_late = 0;
  meet_done = 0;
  meet_hit.delete();
  for (int s = 0; s < MEET_SESSIONS; s++) sptr_oe_v_set_ack_delay(s, MEET_VENUE_HOLD);
  for (int s = 0; s < MEET_SESSIONS; s++) begin
    fork
      automatic int session = s;
      begin
        repeat (37 * session) @(posedge clk);
        meet_sweep(session);
        meet_done++;
      end
    join_none
  end
  while (rst_n && meet_done < MEET_SESSIONS) @(posedge clk);

  // offsets the concurrent sweeps missed, once more on session 0
  for (int offset = MEET_FIRST + 10; offset <= MEET_LAST - 10 && rst_n; offset++)
    if (!meet_hit.exists(offset)) meet_round(0, offset);
  list = "";
  for (int offset = MEET_FIRST + 10; offset <= MEET_LAST - 10; offset++)
    if (!meet_hit.exists(offset)) list = {list, $sformatf(" %0d", offset)};
  if (list != "") tb_fail($sformatf("meet: no ACK landed at%s cycles from the due cycle", list));
  $display("expiry meets ACK: %0d rounds, %0d with the ACK surely first, %0d with the expiry surely first, %0d with a resend of the first timer",
           meet_rounds, meet_in_time, meet_late, meet_resent);
  if (meet_in_time == 0 || meet_late == 0)
    tb_fail("meet: the sweep did not reach both sides of the due cycle");
  for (int s = 0; s < MEET_SESSIONS; s++) sptr_oe_v_set_ack_delay(s, 0);
  sess_finish("expiry_meets_ack");
endtask

// ACKS OWED AT ONCE ON AN IDLE WIRE

localparam ONCE_SYNACK = 0;
localparam ONCE_ACK_AHEAD = 1;
localparam ONCE_DATA_AHEAD = 2;
localparam ONCE_DATA_OLD = 3;
localparam ONCE_RST = 4;
localparam ONCE_SYN = 5;
localparam ONCE_FIN = 6;
localparam ONCE_FIN_AGAIN = 7;
localparam ONCE_KINDS = 8;

localparam ONCE_SESSIONS = 4;        // sessions that take the rounds, spread over the range
localparam ONCE_WATCH = 64;          // cycles after the segment in which every frame is judged
localparam ONCE_VENUE_BYTES = 48;
localparam ONCE_ACK_DELAY = 300;
localparam ONCE_REPORTED = 4;        // rounds over the bound reported one by one, per kind
localparam ONCE_HOST_BYTES = 200;    // host frame whose wire time ends just before a segment

int     once_rounds[ONCE_KINDS];
longint once_least[ONCE_KINDS];
longint once_most[ONCE_KINDS];
int     once_over[ONCE_KINDS];
int     once_delays[ONCE_KINDS][int];   // rounds by measured delay
bit     once_residue[ONCE_KINDS][int];  // last beats seen, by cycle modulo the sweep
bit     once_lead[ONCE_KINDS][int];     // last beats seen, by cycles after the wire became free
longint once_offset[ONCE_KINDS];        // cycles from the gate to the segment's last beat

function automatic string once_name(int kind);
  case (kind)
    ONCE_SYNACK: return "ACK of the SYN-ACK";
    ONCE_ACK_AHEAD: return "answer to an ACK beyond snd_nxt";
    ONCE_DATA_AHEAD: return "duplicate ACK of a segment beyond rcv_nxt";
    ONCE_DATA_OLD: return "ACK of an old segment";
    ONCE_RST: return "challenge ACK of an RST in the window";
    ONCE_SYN: return "challenge ACK of a SYN";
    ONCE_FIN: return "ACK of the venue's FIN";
    default: return "ACK of the venue's FIN sent again";
  endcase
endfunction

function automatic bit [7:0] once_venue_flags(int kind);
  case (kind)
    ONCE_SYNACK: return F_SYN | F_ACK;
    ONCE_ACK_AHEAD: return F_ACK;
    ONCE_RST: return F_RST;
    ONCE_SYN: return F_SYN;
    ONCE_FIN, ONCE_FIN_AGAIN: return F_FIN;
    default: return F_DATA;
  endcase
endfunction

// The sweep places the segment's last beat at every cycle modulo this period, a multiple of
// the number of sessions.
function automatic int once_period();
  return SESSIONS < 8 ? 8 : SESSIONS;
endfunction

// Idle MAC: no frame either way, and the wire time of the last frame to the MAC has passed
task automatic once_idle();
  while (rst_n && (mtx_in_frame || m_mac_tvalid || rxd_n != 0 || cyc < mtx_wire_free + 2))
    @(posedge clk);
  repeat (4) @(posedge clk);
endtask

// One owing segment of session s. The venue's frames are held back on s_mac until a gate
// that places the segment's last beat at the given phase of the sweep, or, with a lead of 0 or
// more, that many cycles after the wire time of a host frame sent just before has passed.
// Nothing else is owed, the launch queue is empty and the wire is idle from that beat on, so
// the only session frame to the MAC until 64 cycles after it must be the answer: a pure ACK at
// snd_nxt with the expected ACK number and RCV_WND, offered 1 to 12 cycles after the beat.
// ack_before is rcv_nxt before the segment.
task automatic once_round(int s, int kind, int phase, int lead, int mark, int unsigned ack_before,
                        int unsigned seq_expected);
  oe_seg g, answer;
  int rmark, period, host_before;
  longint gate, delay, wire_free;
  int unsigned ack_expected;
  string what;
  what = $sformatf("%s on session %0d", once_name(kind), s);
  if (lead >= 0) what = $sformatf("%s, %0d cycles after the wire time of a host frame", what, lead);
  period = once_period();

  // the gate
  once_idle();
  rmark = rx_segs.size();
  host_before = host_tx_frames;
  if (lead < 0) gate = ((cyc + 8) / period + 1) * period + phase;
  else begin
    gate = cyc + 2000;
    shost_send(host_tx_frame(ONCE_HOST_BYTES));
    while (rst_n && !mtx_in_frame && cyc < gate) @(negedge clk);
    if (!mtx_in_frame) tb_fail($sformatf("%s: the host frame did not start", what));
    wire_free = mtx_first_take + wire_cycles(ONCE_HOST_BYTES);
    gate = wire_free + lead - once_offset[kind];
    if (gate <= cyc)
      tb_fail($sformatf("%s: the host frame leaves no time for the gate at cycle %0d", what, gate));
  end
  while (rst_n && cyc < gate) @(negedge clk);
  rxd_enable = 1;
  while (rst_n && rxd_n == 0 && cyc < gate + 200) @(negedge clk);
  rxd_enable = 0;
  venue_next_frame(s, rmark, 400, what, g);
  if (g == null) begin
    rxd_enable = 1;
    return;
  end
  if (g.flags != once_venue_flags(kind))
    tb_fail($sformatf("%s: the venue's frame has flags %h", what, g.flags));
  if (lead < 0) once_offset[kind] = g.last - gate;

  // the ACK number the rules give
  case (kind)
    ONCE_SYNACK, ONCE_FIN: ack_expected = g.seq + g.length + 1;
    default: ack_expected = ack_before;
  endcase
  if (kind == ONCE_FIN_AGAIN && ack_before != g.seq + 1)
    tb_fail($sformatf("%s: rcv_nxt %h before a FIN at %h", what, ack_before, g.seq));

  // every frame until the watch ends
  while (rst_n && (cyc < g.last + ONCE_WATCH || mtx_in_frame)) @(posedge clk);
  answer = null;
  for (int i = mark; i < tx_segs.size(); i++) begin
    oe_seg f;
    f = tx_segs[i];
    if (answer == null && f.session == s && f.offered > g.last) answer = f;
    else
      tb_fail($sformatf("%s: frame of session %0d with flags %h offered at cycle %0d, the segment's last beat at %0d, while only one ACK was owed",
                        what, f.session, f.flags, f.offered, g.last));
  end
  rxd_enable = 1;
  if (lead >= 0 && host_tx_frames != host_before + 1)
    tb_fail($sformatf("%s: the host frame was not sent", what));
  if (answer == null) begin
    tb_fail($sformatf("%s: no frame within %0d cycles of the segment's last beat at cycle %0d",
                      what, ONCE_WATCH, g.last));
    return;
  end
  if (answer.flags != F_ACK || answer.length != 0 || answer.seq != seq_expected ||
      answer.ack != ack_expected || answer.window != sess_rcv_wnd[s])
    tb_fail($sformatf("%s: answer with flags %h, %0d bytes, sequence %h, ACK %h, window %0d; expected flags %h, no payload, %h, %h, %0d",
                      what, answer.flags, answer.length, answer.seq, answer.ack, answer.window,
                      F_ACK, seq_expected, ack_expected, sess_rcv_wnd[s]));

  // the bound
  delay = answer.offered - g.last;
  once_rounds[kind]++;
  if (once_rounds[kind] == 1 || delay < once_least[kind]) once_least[kind] = delay;
  if (once_rounds[kind] == 1 || delay > once_most[kind]) once_most[kind] = delay;
  if (once_delays[kind].exists(delay)) once_delays[kind][delay]++;
  else once_delays[kind][delay] = 1;
  if (lead < 0) once_residue[kind][g.last % period] = 1;
  else once_lead[kind][g.last - wire_free] = 1;
  if (delay > ACK_AT_ONCE) begin
    once_over[kind]++;
    if (once_over[kind] <= ONCE_REPORTED)
      tb_fail($sformatf("%s: ACK offered at cycle %0d, %0d cycles after the segment's last beat at %0d, bound %0d",
                        what, answer.offered, delay, g.last, ACK_AT_ONCE));
  end
endtask

// A segment that the venue sends on demand, owed by session s at the phase or lead given
task automatic once_stray(int s, int kind, int phase, int lead = -1);
  int mark;
  int unsigned rcv_before;
  once_idle();
  @(negedge clk);
  rxd_enable = 0;
  mark = tx_segs.size();
  rcv_before = sptr_oe_m_rcv_nxt(s);
  case (kind)
    ONCE_ACK_AHEAD: sptr_oe_v_send_stray(s, STRAY_ACK_AHEAD, 1000, cyc);
    ONCE_DATA_AHEAD: sptr_oe_v_send_stray(s, STRAY_DATA_AHEAD, 1000, cyc);
    ONCE_DATA_OLD: sptr_oe_v_send_stray(s, STRAY_DATA_OLD, 0, cyc);
    ONCE_RST: sptr_oe_v_send_stray(s, STRAY_RST_IN_WINDOW, 100, cyc);
    ONCE_SYN: sptr_oe_v_send_syn(s, cyc);
    ONCE_FIN: sptr_oe_v_close(s, cyc);
    default: sptr_oe_v_send_stray(s, STRAY_FIN_AGAIN, 0, cyc);
  endcase
  once_round(s, kind, phase, lead, mark, rcv_before, frame_seq_next[s]);
endtask

// One incarnation of session s: the open with its SYN-ACK held back, venue data so that an
// old segment exists, the dropped segments, the venue's FIN and the FIN sent again, each
// placed at the same phase, then an abort. Every kind but the SYN-ACK and the first FIN
// is owed a second time behind a host frame, with the phase as its lead.
task automatic once_incarnation(int s, int phase);
  oe_seg syn, rst;
  int mark, index;
  int unsigned iss, viss;
  iss = $urandom;
  viss = $urandom;

  // open
  config_session(s, iss, sess_rcv_wnd[s], sess_inflight[s]);
  sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], viss, venue_mss[s],
                   venue_window[s]);
  sent_list[s].delete();
  rx_base_known[s] = 0;
  rx_delivered[s] = 0;
  once_idle();
  @(negedge clk);
  rxd_enable = 0;
  mark = tx_segs.size();
  ev_expect(s, OE_EV_OPENED);
  sess_epoch[s] = cyc;
  cmd_open(s);
  tx_wait(s, F_SYN, mark, 2000, $sformatf("SYN of session %0d", s), syn, index);
  if (syn == null) begin
    rxd_enable = 1;
    return;
  end
  once_round(s, ONCE_SYNACK, phase, -1, index, 0, iss + 1);
  ev_wait(s, OE_EV_OPENED, 2000, $sformatf("open of session %0d", s));
  state_check(s, OE_ST_ESTABLISHED, "after the SYN-ACK");
  sent_seq_next[s] = iss + 1;
  frame_seq_next[s] = iss + 1;
  sess_known[s] = 1;

  // venue data, acknowledged after ACK_DELAY
  sptr_oe_v_send(s, ONCE_VENUE_BYTES, cyc);
  wait_quiet();

  // dropped segments
  for (int kind = ONCE_ACK_AHEAD; kind <= ONCE_SYN; kind++) begin
    once_stray(s, kind, phase);
    once_stray(s, kind, phase, phase);
  end
  state_check(s, OE_ST_ESTABLISHED, "after the dropped segments");

  // the venue's FIN, and the FIN again
  ev_expect(s, OE_EV_PEER_FIN);
  once_stray(s, ONCE_FIN, phase);
  ev_wait(s, OE_EV_PEER_FIN, 2000, $sformatf("FIN of session %0d", s));
  once_stray(s, ONCE_FIN_AGAIN, phase);
  once_stray(s, ONCE_FIN_AGAIN, phase, phase);
  state_check(s, OE_ST_CLOSE_WAIT, "after the FIN sent again");

  // abort
  once_idle();
  mark = tx_segs.size();
  ev_expect(s, OE_EV_ABORTED);
  cmd_abort(s);
  tx_wait(s, F_RST, mark, 2000, $sformatf("RST of session %0d", s), rst, index);
  ev_wait(s, OE_EV_ABORTED, 2000, $sformatf("abort of session %0d", s));
  state_check(s, OE_ST_CLOSED, "after the abort");
  sess_reset_seen(s);
endtask

// Four sessions spread over the range each run one incarnation per phase of the sweep.
task automatic t_ack_at_once();
  int period, list[ONCE_SESSIONS];
  string line;
  sess_setup(0, 1000, 4000);
  reg_wr(OE_REG_ACK_DELAY, ONCE_ACK_DELAY);
  period = once_period();
  foreach (list[i]) begin
    list[i] = i * (SESSIONS - 1) / (ONCE_SESSIONS - 1);
    sess_rcv_wnd[list[i]] = 20000 + 1000 * i;
  end
  for (int kind = 0; kind < ONCE_KINDS; kind++) begin
    once_rounds[kind] = 0;
    once_over[kind] = 0;
  end
  for (int phase = 0; phase < period && rst_n; phase++)
    foreach (list[i]) once_incarnation(list[i], phase);

  // delays by kind
  for (int kind = 0; kind < ONCE_KINDS; kind++) begin
    int counts[int];
    counts = once_delays[kind];
    line = "";
    foreach (counts[d]) line = {line, $sformatf(" %0d:%0d", d, counts[d])};
    $display("%s: %0d rounds, first beat %0d to %0d cycles after the segment's last beat, bound %0d (cycles:rounds%s), %0d residues of %0d, %0d leads",
             once_name(kind), once_rounds[kind], once_least[kind], once_most[kind], ACK_AT_ONCE, line,
             once_residue[kind].num(), period, once_lead[kind].num());
    if (once_over[kind] > 0)
      tb_fail($sformatf("%s: %0d of %0d rounds above %0d cycles, %0d at most", once_name(kind),
                        once_over[kind], once_rounds[kind], ACK_AT_ONCE, once_most[kind]));
    for (int r = 0; r < period; r++)
      if (!once_residue[kind].exists(r))
        tb_fail($sformatf("%s: the sweep never placed the segment's last beat at cycle %0d modulo %0d",
                          once_name(kind), r, period));
    if (kind != ONCE_SYNACK && kind != ONCE_FIN)
      for (int l = 0; l < period; l++)
        if (!once_lead[kind].exists(l))
          tb_fail($sformatf("%s: the sweep never placed the segment's last beat %0d cycles after the wire time of the host frame",
                            once_name(kind), l));
  end
  sess_finish("ack_at_once");
endtask

task automatic run_launch(input string name, output bit found);
  found = 1;
  case (name)
    "ack_owed_on_wire": t_ack_owed_on_wire();
    "starve_classes": t_starve_classes();
    "expiry_meets_ack": t_expiry_meets_ack();
    "ack_at_once": t_ack_at_once();
    default: found = 0;
  endcase
endtask
