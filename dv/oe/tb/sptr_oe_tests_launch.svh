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
longint flog_free[$];   // cycle from which the MAC can take the next first beat
int     flog_bytes[$];
longint shost_done[$];  // last beat of every s_host frame taken, in order
bit     flog_run;

task automatic frame_log_monitor();
  int frames, counts[8], taken;
  frames = mtx_frames;
  taken = shost_taken;
  foreach (counts[i]) counts[i] = mtx_class_count[i];
  while (flog_run && rst_n) begin
    @(negedge clk);
    if (shost_taken != taken && shost_exp.size() > 0)
      shost_done.push_back(shost_exp[shost_exp.size()-1].last_cyc);
    taken = shost_taken;
    if (mtx_frames != frames) begin
      int cls;
      cls = 0;
      foreach (counts[i]) if (mtx_class_count[i] != counts[i]) cls = i;
      flog_cls.push_back(cls);
      flog_offer.push_back(mtx_first_offer);
      flog_free.push_back(mtx_wire_free);
      flog_bytes.push_back(mtx_bytes.size());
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

// Messages of 300 bytes alternating between sessions first and first + 1, more than the launch
// queue holds, so message frames leave back to back and none waits for its own session's commit
task automatic message_stream(int count, output oe_msg list[$], input int first = 2);
  for (int i = 0; i < count; i++) begin
    oe_msg m;
    m = new_msg(first + i % 2, 0, 300);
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

localparam STARVE_VENUE_HOLD = 1000;  // venue ACK delay on the resending sessions, cycles
localparam VC_LOST = 13;              // venue counter of frames lost by its impairments

// Two retransmissions, two control frames and two s_host frames wait with transmit disabled
// while messages queue; from the write that enables transmit, each may see at most 8 frames
// of higher classes leave ahead of it.
//
// A resend carries an ACK owed before its first beat, so the duplicate ACKs are owed on
// sessions 2 and 3, which send nothing else. Sessions 0 and 1 resend and take the messages.
// The venue loses its ACK rather than the segment, so the messages arrive in order and draw
// no duplicate ACKs, and it holds its ACKs until the resends are handed over, because an ACK
// that came first would leave nothing to resend.
task automatic starve_all_classes();
  oe_msg m, list[$];
  oe_seg stray;
  int rmark[2], host_before, host_tx_before, rtx_before, acks_before[2], lost_before;
  int ctl_seen, rtx_seen, host_seen, counted;
  longint commit_last, enable, deadline;
  string order;
  commit_last = 0;
  for (int s = 0; s < 2; s++) begin
    lost_before = sptr_oe_v_count(s, VC_LOST);
    sptr_oe_v_drop_next(s, 1, 1);
    send_one(s, 100, m);
    expect_outcome(m, OE_OUT_SENT, "message whose ACK is lost");
    if (m.frame_t > commit_last) commit_last = m.frame_t;
    deadline = cyc + 400;
    while (rst_n && cyc < deadline && sptr_oe_v_count(s, VC_LOST) == lost_before) @(posedge clk);
    if (sptr_oe_v_count(s, VC_LOST) == lost_before)
      tb_fail($sformatf("all classes: the venue's ACK on session %0d was not lost within 400 cycles",
                        s));
    sptr_oe_v_set_ack_delay(s, STARVE_VENUE_HOLD);
  end
  reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_RX_EN);
  for (int s = 0; s < 2; s++) begin
    @(negedge clk);
    rmark[s] = rx_segs.size();
    sptr_oe_v_send_stray(2 + s, STRAY_DATA_AHEAD, 1000, cyc);
  end
  host_before = shost_taken;
  shost_send(host_tx_frame(200));
  shost_send(host_tx_frame(320));
  message_stream(24, list, 0);
  for (int s = 0; s < 2; s++)
    venue_next_frame(2 + s, rmark[s], 2000, "segment beyond rcv_nxt", stray);

  // past the first expiry of both timers, and short of the second
  deadline = commit_last + tm_rto_init * SESS_TICK + late_slack();
  while (rst_n && (cyc < deadline || shost_taken < host_before + 2)) @(posedge clk);
  host_tx_before = host_tx_frames;
  rtx_before = mtx_class_count[TX_RETRANSMIT];
  for (int s = 0; s < 2; s++) acks_before[s] = ack_frames[2 + s];
  enable = cyc;
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
  wait_records();
  deadline = cyc + 20000;
  while (rst_n && cyc < deadline &&
         (host_tx_frames < host_tx_before + 2 || mtx_class_count[TX_RETRANSMIT] < rtx_before + 2 ||
          ack_frames[2] == acks_before[0] || ack_frames[3] == acks_before[1]))
    @(posedge clk);
  launch_settle(6000, "all classes");
  for (int s = 0; s < 2; s++) sptr_oe_v_set_ack_delay(s, 0);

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
  sess_setup(4, 100, 400);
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

// A WAITING FRAME COUNTS ITS OWN WAIT

localparam JOIN_MSG_BYTES = 200;    // the stream, sessions 0 and 1 in turn
localparam JOIN_LOST_BYTES = 100;   // message a retransmission round loses
localparam JOIN_WARM = 16;          // message frames before the first waiting frame
localparam JOIN_STRAY_GAP = 12;     // cycles between segments beyond rcv_nxt
localparam JOIN_SPAN = 2400;        // cycles the control and host sources run
localparam JOIN_RTO = 1000;         // ticks of one cycle, so each round owes one resend
localparam JOIN_ROUNDS = 4;         // retransmission rounds per session
localparam JOIN_HOST_BURST = 4;     // s_host frames taken at once before the steady flow
localparam JOIN_HOST_GAP = 60;
localparam WALK_HOLD = 8;           // cycles a due walk's first read may hold every hand-over

oe_msg  flog_msg[int];    // message of each message frame in the log
oe_seg  flog_seg[int];    // session frame of each entry
longint wait_early[int];  // earliest and latest cycle each lower-class frame began to wait
longint wait_late[int];
bit     join_feed;
int     join_done;

// Messages and session frames of the log, by index
task automatic flog_index();
  oe_msg by_start[longint];
  oe_seg by_offer[longint];
  foreach (msgs[i]) if (msgs[i].framed) by_start[msgs[i].frame_start] = msgs[i];
  foreach (tx_segs[i]) by_offer[tx_segs[i].offered] = tx_segs[i];
  flog_msg.delete();
  flog_seg.delete();
  foreach (flog_cls[i]) begin
    if (by_offer.exists(flog_offer[i])) flog_seg[i] = by_offer[flog_offer[i]];
    if (flog_cls[i] != TX_MESSAGE) continue;
    if (by_start.exists(flog_offer[i])) flog_msg[i] = by_start[flog_offer[i]];
    else tb_fail($sformatf("message frame offered at cycle %0d matches no message", flog_offer[i]));
  end
  wait_early.delete();
  wait_late.delete();
endtask

// The head of the launch queue when the frame of log entry i was chosen: the first message,
// in message order, neither offered nor resolved before it
function automatic oe_msg head_at(int i, inout int pointer);
  while (pointer < msgs.size() &&
         (msgs[pointer].framed && msgs[pointer].frame_start < flog_offer[i] ||
          !msgs[pointer].framed && msgs[pointer].has_rec &&
          msgs[pointer].rec_cyc < flog_offer[i]))
    pointer++;
  return pointer < msgs.size() ? msgs[pointer] : null;
endfunction

// Cycle from which message m, the head at log entry i, is free to leave: its complete cycle,
// and the T + 3 of the message frame before it when that frame is of the same session
function automatic longint message_free(oe_msg m, int i);
  longint free;
  if (m == null || !m.complete) return longint'(1) << 60;
  free = m.e_acc + OE_PLAIN_LAT;
  for (int j = i - 1; j >= 0; j--)
    if (flog_cls[j] == TX_MESSAGE) begin
      if (flog_msg.exists(j) && flog_msg[j].session == m.session && flog_msg[j].frame_t + 3 > free)
        free = flog_msg[j].frame_t + 3;
      break;
    end
  return free;
endfunction

// Frames of classes above cls first offered after cycle start (or from it) and before stop
function automatic int higher_offered(int cls, longint start, bit from_start, longint stop);
  int n;
  n = 0;
  foreach (flog_cls[i])
    if (flog_cls[i] >= TX_MESSAGE && flog_cls[i] < cls && flog_offer[i] < stop &&
        (flog_offer[i] > start || from_start && flog_offer[i] == start))
      n++;
  return n;
endfunction

function automatic string flog_name(int i);
  string name;
  name = class_name(flog_cls[i]);
  if (flog_seg.exists(i)) name = $sformatf("%s frame of session %0d", name, flog_seg[i].session);
  else name = $sformatf("%s frame", name);
  return $sformatf("%s offered at cycle %0d", name, flog_offer[i]);
endfunction

int     judge_worst;   // most frames of higher classes a lower-class frame saw
int     judge_ahead;   // lower-class frames that went while a message was free to leave
int     judge_fewest;  // fewest frames of higher classes one of them may have seen
int     judge_waits;   // lower-class frames judged
longint judge_late;    // longest first beat past the cycle the MAC could take a free message
longint judge_hold;    // longest hold of the message stream
int     judge_run;     // most lower-class frames between two message frames
string  judge_order;   // first letters of the classes of the first frames judged
int     judge_count[5];  // failures by check

localparam JUDGE_REPORTED = 4;  // failures reported one by one, per check and source
localparam J_LATE = 0;
localparam J_NONE = 1;
localparam J_SEEN = 2;
localparam J_AHEAD = 3;
localparam J_RUN = 4;

function automatic string judge_check(int kind);
  case (kind)
    J_LATE: return "free frame not offered when the MAC could take it";
    J_NONE: return "frame owed by nothing the test made";
    J_SEEN: return "more than 8 frames of higher classes seen";
    J_AHEAD: return "frame not due went ahead of a free message";
    default: return "message stream held too long";
  endcase
endfunction

task automatic judge_fail(int kind, string what);
  judge_count[kind]++;
  if (judge_count[kind] <= JUDGE_REPORTED) tb_fail(what);
endtask

// Every frame first offered from cycle from to cycle upto:
// * a lower-class frame sees at most 8 frames of higher classes offered after the latest cycle
//   its wait can have begun, counting the one that may have been handed over before;
// * one that goes while the head message is free to leave (free by the first beat of the
//   frame before it, the earliest hand-over) has seen 8 counted from the earliest such cycle;
// * while the head message is free, each frame is offered by the cycle the MAC can take it,
//   plus allowance;
// * between two message frames at most run_limit lower-class frames leave, when it is not
//   negative, and the stream is held at most by their wire times.
task automatic join_judge(string what, longint from, longint upto, int allowance, int run_limit);
  int pointer;
  judge_worst = 0;
  judge_ahead = 0;
  judge_fewest = 1 << 30;
  judge_waits = 0;
  judge_late = 0;
  judge_hold = 0;
  judge_run = 0;
  judge_order = "";
  foreach (judge_count[k]) judge_count[k] = 0;
  pointer = 0;
  for (int i = 1; i < flog_cls.size(); i++) begin
    int cls, seen, counted;
    longint offer, free, can;
    oe_msg head;
    offer = flog_offer[i];
    if (offer < from || offer > upto) continue;
    cls = flog_cls[i];
    if (judge_order.len() < 60) judge_order = {judge_order, class_name(cls).substr(0, 0)};
    head = head_at(i, pointer);
    free = message_free(head, i);

    // back to back
    if (free < offer) begin
      can = free > flog_free[i-1] ? free : flog_free[i-1];
      if (offer - can > judge_late) judge_late = offer - can;
      if (offer > can + allowance)
        judge_fail(J_LATE, $sformatf("%s: %s, %0d cycles after the MAC could take it (from %0d) with the message of session %0d free to leave from %0d",
                          what, flog_name(i), offer - can, flog_free[i-1],
                          head.session, free));
    end

    // its own wait
    if (cls > TX_MESSAGE) begin
      if (!wait_late.exists(i)) begin
        judge_fail(J_NONE, $sformatf("%s: %s owed by nothing the test made", what, flog_name(i)));
        continue;
      end
      judge_waits++;
      seen = higher_offered(cls, wait_late[i], 0, offer);
      if (seen > judge_worst) judge_worst = seen;
      if (seen > LAUNCH_GUARD)
        judge_fail(J_SEEN, $sformatf("%s: %s saw %0d frames of higher classes offered after cycle %0d, the latest its wait can have begun",
                          what, flog_name(i), seen, wait_late[i]));
      if (free <= flog_offer[i-1]) begin
        counted = higher_offered(cls, wait_early[i], 1, offer);
        judge_ahead++;
        if (counted < judge_fewest) judge_fewest = counted;
        if (counted < LAUNCH_GUARD)
          judge_fail(J_AHEAD, $sformatf("%s: %s went ahead of the message of session %0d, free to leave from %0d, having seen at most %0d frames of higher classes since cycle %0d",
                            what, flog_name(i), head.session, free, counted,
                            wait_early[i]));
      end
    end

    // hold of the message stream
    if (cls == TX_MESSAGE) begin
      int j, run;
      longint start, busy;
      j = i - 1;
      while (j >= 0 && flog_cls[j] != TX_MESSAGE) j--;
      if (j < 0 || flog_offer[j] < from) continue;
      run = i - j - 1;
      start = flog_free[j] > free ? flog_free[j] : free;
      busy = 0;
      for (int k = j + 1; k < i; k++) busy += wire_cycles(flog_bytes[k]) + allowance;
      if (run > judge_run) judge_run = run;
      if (offer - start > judge_hold) judge_hold = offer - start;
      if (run_limit >= 0 && run > run_limit)
        judge_fail(J_RUN, $sformatf("%s: %0d frames of lower classes between the message frames offered at %0d and %0d, at most %0d can be due",
                          what, run, flog_offer[j], offer, run_limit));
      if (offer - start > busy + allowance)
        judge_fail(J_RUN, $sformatf("%s: message frame at %0d held %0d cycles from %0d behind %0d frames of %0d cycles on the wire",
                          what, offer, offer - start, start, run, busy));
    end
  end
  foreach (judge_count[k])
    if (judge_count[k] > 0)
      tb_fail($sformatf("%s: %0d times %s", what, judge_count[k], judge_check(k)));
endtask

// Plain messages of sessions 0 and 1 in turn, one or two waiting at s_app, so that the launch
// queue stays full while join_feed is set
task automatic join_feeder(int bytes);
  int n;
  n = 0;
  while (join_feed && rst_n) begin
    if (msgs.size() - drv_idx < 2) begin
      oe_msg m;
      m = new_msg(n % 2, 0, bytes);
      build_beats(m);
      send(m);
      n++;
    end
    @(posedge clk);
  end
endtask

// CONTROL FRAMES JOINING

// Segments beyond rcv_nxt to sessions 2 to 2 + count - 1 in turn, one every 12 cycles
task automatic join_strays(int count, int span);
  longint stop;
  int s;
  stop = cyc + span;
  s = 0;
  while (rst_n && cyc < stop) begin
    @(negedge clk);
    sptr_oe_v_send_stray(2 + s, STRAY_DATA_AHEAD, 1000, cyc);
    s = (s + 1) % count;
    repeat (JOIN_STRAY_GAP - 1) @(posedge clk);
  end
endtask

// Last ACK-carrying frame of session s offered before cycle limit_cycle, null when none
function automatic oe_seg ack_frame_before(int s, longint limit_cycle);
  oe_seg last;
  last = null;
  foreach (tx_segs[i])
    if (tx_segs[i].session == s && tx_segs[i].flags[OE_TCP_ACK] && tx_segs[i].offered < limit_cycle)
      last = tx_segs[i];
  return last;
endfunction

function automatic longint ack_before(int s, longint limit_cycle);
  oe_seg g;
  g = ack_frame_before(s, limit_cycle);
  return g == null ? -1 : g.offered;
endfunction

// The wait of each duplicate ACK. A segment whose last beat came at t is owed from a cycle o in
// t + 1 to t + 8, and answered by the first ACK-carrying frame of its session offered from o.
// ACK a follows the session's pure ACK offered at p with its T at q, so it answers only
// segments with p <= t + 8 and t < a. Such a segment, when owed after p, is owed again, and its
// wait begins at the later of o and the processing of that pure ACK's commit (q + 1 to q + 8).
// So it begins from max(t, q) + 1 to max(t, q) + 8. ACK a surely answers the segments with
// p <= t whose wait surely began before a, and its own wait is that of the first of them.
int join_again;  // duplicate ACKs whose wait may begin at the commit of the pure ACK before it

task automatic join_control_waits(int count, longint from, longint upto);
  join_again = 0;
  foreach (flog_cls[i]) begin
    longint p, q, early, late_any, late_sure;
    oe_seg prior;
    int s;
    if (flog_cls[i] != TX_CONTROL || flog_offer[i] < from || flog_offer[i] > upto ||
        !flog_seg.exists(i))
      continue;
    s = flog_seg[i].session;
    if (s < 2 || s >= 2 + count || flog_seg[i].flags != F_ACK) continue;
    prior = ack_frame_before(s, flog_offer[i]);
    p = prior == null ? -1 : prior.offered;
    q = prior == null ? -1 : prior.last;
    early = -1;
    late_any = -1;
    late_sure = -1;
    foreach (rx_segs[k]) begin
      oe_seg g;
      longint start;
      g = rx_segs[k];
      if (g.session != s || g.length == 0 || g.last + 8 < p || g.last >= flog_offer[i]) continue;
      start = g.last > q ? g.last : q;
      if (early < 0) early = start + 1;
      late_any = start + 8;
      if (late_sure < 0 && g.last >= p && start + 8 < flog_offer[i]) late_sure = start + 8;
    end
    if (early < 0) continue;
    if (early == q + 1) join_again++;
    wait_early[i] = early;
    wait_late[i] = late_sure >= 0 ? late_sure : late_any;
  end
endtask

// Every segment beyond rcv_nxt answered by an ACK-carrying frame offered after its last beat
task automatic join_control_answered(int count, longint from, longint limit);
  longint deadline;
  bit done;
  deadline = cyc + limit;
  done = 0;
  while (rst_n && !done && cyc < deadline) begin
    done = 1;
    for (int s = 2; s < 2 + count; s++) begin
      longint last;
      last = -1;
      foreach (rx_segs[k])
        if (rx_segs[k].session == s && rx_segs[k].length > 0 && rx_segs[k].last >= from)
          last = rx_segs[k].last;
      if (last >= 0 && ack_before(s, longint'(1) << 60) <= last) done = 0;
    end
    if (!done) repeat (16) @(posedge clk);
  end
  if (!done) tb_fail($sformatf("joiners: a segment beyond rcv_nxt still unanswered %0d cycles after the last", limit));
endtask

// RETRANSMISSIONS JOINING

oe_msg rtx_lost[$];     // message each round lost
oe_seg rtx_resend[$];   // its resend

// Rounds of session s: a message whose frame the venue loses, its resend after the expiry,
// and the venue's ACK of it
task automatic join_rtx_rounds(int s, int rounds, int delay);
  repeat (delay) @(posedge clk);
  for (int r = 0; r < rounds && rst_n; r++) begin
    oe_msg m;
    oe_seg g;
    int index;
    longint deadline;
    sptr_oe_v_drop_next(s, 0, 1);
    m = new_msg(s, 0, JOIN_LOST_BYTES);
    build_beats(m);
    send(m);
    while (rst_n && !m.framed) @(posedge clk);
    tx_wait(s, F_DATA, after_frame(m), JOIN_RTO + 6000, $sformatf("resend of session %0d", s), g,
            index);
    if (g == null) break;
    rtx_lost.push_back(m);
    rtx_resend.push_back(g);
    deadline = cyc + 4000;
    while (rst_n && cyc < deadline && venue_ack[s] != m.frame_seq + m.payload.size())
      @(posedge clk);
    if (venue_ack[s] != m.frame_seq + m.payload.size())
      tb_fail($sformatf("session %0d: the resend at %h not acknowledged", s, m.frame_seq));
    repeat ($urandom % 64) @(posedge clk);
  end
  join_done++;
endtask

// A resend waits from the expiry. The commit starts the timer from T + 1 to T + 8, it falls
// due RTO one-cycle ticks later, and the expiry is taken within 2^SESS_AW + 8 cycles of that.
task automatic join_rtx_waits();
  foreach (rtx_resend[r])
    foreach (flog_cls[i])
      if (flog_offer[i] == rtx_resend[r].offered && flog_cls[i] == TX_RETRANSMIT) begin
        wait_early[i] = rtx_lost[r].frame_t + JOIN_RTO;
        wait_late[i] = rtx_lost[r].frame_t + 8 + JOIN_RTO + 1 + SESSIONS + 8;
      end
endtask

// HOST FRAMES JOINING

task automatic join_host(int span);
  longint stop;
  stop = cyc + span;
  for (int k = 0; k < JOIN_HOST_BURST; k++) shost_send(host_tx_frame(64 + 40 * k));
  while (rst_n && cyc < stop) begin
    repeat (JOIN_HOST_GAP) @(posedge clk);
    shost_send(host_tx_frame(64 + $urandom % 160));
  end
endtask

// A host frame waits from the cycle after its last beat was taken on s_host; the k-th host
// frame on m_mac is the k-th taken.
task automatic join_host_waits();
  int k;
  k = 0;
  foreach (flog_cls[i]) begin
    if (flog_cls[i] != TX_OTHER) continue;
    if (k < shost_done.size()) begin
      wait_early[i] = shost_done[k] + 1;
      wait_late[i] = shost_done[k] + 1;
    end
    k++;
  end
endtask

// The window of a source closes once two more message frames have left, so that the judge
// sees the message that its last frames went ahead of.
task automatic join_close(output longint upto);
  int frames;
  longint deadline;
  frames = mtx_class_count[TX_MESSAGE];
  deadline = cyc + 6000;
  while (rst_n && cyc < deadline && mtx_class_count[TX_MESSAGE] < frames + 2) @(posedge clk);
  upto = cyc;
endtask

task automatic join_report(string what, int cls);
  $display("%s: %0d %s frames, at most %0d frames of higher classes seen after the wait began (bound %0d); %0d went while a message was free, the fewest they can have seen %0d (at least %0d)",
           what, judge_waits, class_name(cls), judge_worst, LAUNCH_GUARD, judge_ahead,
           judge_ahead > 0 ? judge_fewest : 0, LAUNCH_GUARD);
  $display("%s: message stream held at most %0d cycles, at most %0d frames of lower classes between two message frames, a free frame offered at most %0d cycles after the MAC could take it; frames in order %s",
           what, judge_hold, judge_run, judge_late, judge_order);
endtask

task automatic t_starve_joiners();
  int others, started;
  longint from, upto;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  tm_rto_init = JOIN_RTO;
  tm_rto_min = JOIN_RTO;
  tm_rto_max = JOIN_RTO;
  tm_retry_max = 8;
  tm_time_wait = 50;
  reg_wr(OE_REG_PRESCALE, 0);
  reg_wr(OE_REG_RTO_INIT, JOIN_RTO);
  reg_wr(OE_REG_RTO_MIN, JOIN_RTO);
  reg_wr(OE_REG_RTO_MAX, JOIN_RTO);
  reg_wr(OE_REG_RETRY_MAX, 8);
  reg_wr(OE_REG_TIME_WAIT, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(SESSIONS);
  ev_drain("after the open");
  others = SESSIONS - 2;
  flog_run = 1;
  join_feed = 1;
  fork
    frame_log_monitor();
    join_feeder(JOIN_MSG_BYTES);
  join_none
  while (rst_n && mtx_class_count[TX_MESSAGE] < JOIN_WARM) @(posedge clk);

  // duplicate ACKs
  from = cyc;
  join_strays(others, JOIN_SPAN);
  join_control_answered(others, from, 8000);
  join_close(upto);
  flog_index();
  join_control_waits(others, from, upto);
  join_judge("control frames joining", from, upto, 0, others);
  join_report("control frames joining", TX_CONTROL);
  $display("control frames joining: %0d duplicate ACKs may be owed again, their wait counted from the commit of the pure ACK before",
           join_again);
  if (judge_waits < JOIN_SPAN / JOIN_STRAY_GAP / 8)
    tb_fail($sformatf("control frames joining: only %0d duplicate ACKs", judge_waits));

  // retransmissions
  repeat (400) @(posedge clk);
  from = cyc;
  join_done = 0;
  rtx_lost.delete();
  rtx_resend.delete();
  for (int k = 0; k < others; k++) begin
    fork
      automatic int s = 2 + k;
      join_rtx_rounds(s, JOIN_ROUNDS, 150 * (s - 2));
    join_none
  end
  while (rst_n && join_done < others) @(posedge clk);
  join_close(upto);
  flog_index();
  join_rtx_waits();
  join_judge("retransmissions joining", from, upto, WALK_HOLD, others);
  join_report("retransmissions joining", TX_RETRANSMIT);
  if (rtx_resend.size() != others * JOIN_ROUNDS)
    tb_fail($sformatf("retransmissions joining: %0d resends, %0d rounds", rtx_resend.size(),
                      others * JOIN_ROUNDS));

  // host frames
  repeat (400) @(posedge clk);
  from = cyc;
  started = shost_taken;
  join_host(JOIN_SPAN);
  while (rst_n && host_tx_frames < shost_taken && cyc < from + JOIN_SPAN + 8000) @(posedge clk);
  join_close(upto);
  flog_index();
  join_host_waits();
  join_judge("host frames joining", from, upto, 0, -1);
  join_report("host frames joining", TX_OTHER);
  if (host_tx_frames != shost_taken)
    tb_fail($sformatf("host frames joining: %0d of %0d s_host frames sent", host_tx_frames,
                      shost_taken));

  join_feed = 0;
  wait_records();
  flog_run = 0;
  foreach (msgs[i])
    if (msgs[i].outcome != OE_OUT_SENT)
      tb_fail($sformatf("message %0d of session %0d: %s, the stream assumes every message SENT",
                        msgs[i].id, msgs[i].session, outcome_name(msgs[i].outcome)));
  sess_finish("starve_joiners");
endtask

// A DUE WALK THAT FINDS EVERYTHING ACKNOWLEDGED

localparam NOHOLD_RTO = 60;         // ticks of one cycle, RTO_INIT, RTO_MIN and RTO_MAX alike
localparam NOHOLD_SPAN = 20000;
localparam NOHOLD_ACK_LOW = 60;     // venue ACK delays drawn for sessions 0 and 1, cycles
localparam NOHOLD_ACK_HIGH = 200;
localparam NOHOLD_GAP = 2;          // most idle cycles before a message
localparam NOHOLD_OTHER = 34;       // percent of the messages on session 2
localparam NOHOLD_LONG = 30;        // percent of the messages of sessions 0 and 1 of 280 bytes
localparam NOHOLD_LONG_BYTES = 280;

// Words and descriptors of session s held by messages not yet acknowledged by the venue or
// resolved otherwise
task automatic held_of(int s, int from, output int words, output int count);
  words = 0;
  count = 0;
  for (int i = from; i < msgs.size(); i++)
    if (msgs[i].session == s &&
        (!msgs[i].has_rec || msgs[i].outcome == OE_OUT_SENT && msgs[i].acked_cyc < 0)) begin
      words += (msgs[i].payload.size() + 15) / 16;
      count++;
    end
endtask

// Plain messages of sessions 0, 1 and 2, each after up to NOHOLD_GAP idle cycles, so that the
// launch queue stays nearly full. Sessions 0 and 1 mix one-beat messages with long ones, whose
// resends keep the wire busy while the venue's ACK overtakes the walk. A message waits while
// its session holds all but four descriptors or would leave fewer than 16 words free, because a
// segment acknowledged during its resend keeps its space until the resend's last beat, and no
// message may be refused for space.
task automatic nohold_feeder(longint stop, int from);
  while (rst_n && cyc < stop) begin
    int s, length, words, count;
    oe_msg m;
    s = ($urandom % 100) < NOHOLD_OTHER ? 2 : $urandom % 2;
    length = (s < 2 && ($urandom % 100) < NOHOLD_LONG) ? NOHOLD_LONG_BYTES : 1 + $urandom % 8;
    held_of(s, from, words, count);
    if (count < (1 << DESC_AW) - 4 && words + (length + 15) / 16 + 16 <= (1 << SBUF_AW)) begin
      m = new_msg(s, 0, length);
      build_beats(m);
      m.beat_gap[0] = $urandom % (NOHOLD_GAP + 1);
      send(m);
      while (rst_n && drv_idx < msgs.size()) @(posedge clk);
    end
    @(posedge clk);
  end
endtask

// Venue ACK delays of sessions 0 and 1 drawn afresh every 100 cycles, so that ACKs land before
// an expiry, between the expiry and the walk's read, and after the walk has resent
task automatic nohold_venue(longint stop);
  while (rst_n && cyc < stop) begin
    for (int s = 0; s < 2; s++)
      sptr_oe_v_set_ack_delay(s, NOHOLD_ACK_LOW + $urandom % (NOHOLD_ACK_HIGH - NOHOLD_ACK_LOW + 1));
    repeat (100) @(posedge clk);
  end
  for (int s = 0; s < 2; s++) sptr_oe_v_set_ack_delay(s, 0);
endtask

// Expiries that the ports show were taken with data in flight and whose walk resent nothing.
// The timer of session s last (re)started by cycle restart: the commit of a frame sent with
// nothing in flight, or a venue ACK that advanced snd_una and left data in flight, each taking
// effect within 8 cycles. An advancing ACK whose last beat comes more than RTO + 2^SESS_AW + 17
// cycles after that follows at least one expiry. When it covers every segment committed by the
// latest such expiry and no segment below it is ever resent, that expiry's walk found
// everything acknowledged.
function automatic int empty_walks(int s);
  int n, c, a;
  int unsigned una, sent_end;
  longint restart;
  oe_seg commits[$], acks[$];
  n = 0;
  foreach (tx_segs[i])
    if (tx_segs[i].session == s && tx_segs[i].cls == TX_MESSAGE && !tx_segs[i].bad)
      commits.push_back(tx_segs[i]);
  foreach (rx_segs[i])
    if (rx_segs[i].session == s && rx_segs[i].flags[OE_TCP_ACK] && !rx_segs[i].flags[OE_TCP_SYN])
      acks.push_back(rx_segs[i]);
  una = sess_iss[s] + 1;
  sent_end = una;
  restart = -1;
  c = 0;
  a = 0;
  while (a < acks.size()) begin
    int unsigned ahead, beyond;
    if (c < commits.size() && commits[c].last <= acks[a].last) begin
      if (sent_end == una) restart = commits[c].last + 8;
      sent_end = commits[c].seq + commits[c].length;
      c++;
      continue;
    end
    ahead = acks[a].ack - una;
    beyond = acks[a].ack - sent_end;
    if (ahead == 0 || ahead[31] || beyond != 0 && !beyond[31]) begin
      a++;
      continue;
    end
    if (restart >= 0 && acks[a].last > restart + NOHOLD_RTO + SESSIONS + 17) begin
      bit covered, resent;
      covered = 1;
      foreach (commits[k]) begin
        int unsigned over;
        over = commits[k].seq + commits[k].length - acks[a].ack;
        if (commits[k].last <= restart + NOHOLD_RTO + SESSIONS + 17 && over != 0 && !over[31])
          covered = 0;
      end
      resent = 0;
      foreach (tx_segs[k]) begin
        int unsigned below;
        below = acks[a].ack - tx_segs[k].seq;
        if (tx_segs[k].session == s && tx_segs[k].cls == TX_RETRANSMIT &&
            tx_segs[k].offered > restart && below != 0 && !below[31])
          resent = 1;
      end
      if (covered && !resent) n++;
    end
    una = acks[a].ack;
    restart = una == sent_end ? -1 : acks[a].last + 8;
    a++;
  end
  return n;
endfunction

int nohold_counts[int];   // holds by length

localparam NOFRAME_HOLD = 5;  // a message resolved without a frame: 2 cycles of choice, 3 to the first beat

task automatic t_starve_no_hold();
  longint from, upto;
  int first, holds, over, resends, empty, pointer, refused, next_refused, noframe_held;
  longint longest, noframe[$];
  string line;
  sptr_oe_set_window(WIN_TIMER_LATE, 200);
  tm_rto_init = NOHOLD_RTO;
  tm_rto_min = NOHOLD_RTO;
  tm_rto_max = NOHOLD_RTO;
  tm_retry_max = 15;
  tm_time_wait = 50;
  reg_wr(OE_REG_PRESCALE, 0);
  reg_wr(OE_REG_RTO_INIT, NOHOLD_RTO);
  reg_wr(OE_REG_RTO_MIN, NOHOLD_RTO);
  reg_wr(OE_REG_RTO_MAX, NOHOLD_RTO);
  reg_wr(OE_REG_RETRY_MAX, 15);
  reg_wr(OE_REG_TIME_WAIT, 50);
  reg_wr(OE_REG_ACK_DELAY, 2000);
  open_sessions(3);
  ev_drain("after the open");
  flog_run = 1;
  fork
    frame_log_monitor();
  join_none
  from = cyc;
  first = msgs.size();
  fork
    nohold_venue(from + NOHOLD_SPAN);
  join_none
  nohold_feeder(from + NOHOLD_SPAN, first);
  wait_records();
  while (rst_n && mtx_in_frame) @(posedge clk);
  upto = cyc;
  flog_run = 0;
  flog_index();

  // Messages resolved without a frame, by record. Each holds the choice of the next frame for
  // 2 cycles, and it resolved no later than its record.
  refused = 0;
  for (int i = first; i < msgs.size(); i++)
    if (msgs[i].has_rec && !msgs[i].framed) begin
      noframe.push_back(msgs[i].rec_cyc);
      if (msgs[i].outcome == OE_OUT_SPACE) refused++;
    end

  // every frame offered once the MAC could take it while a message was free to leave, but
  // for a due walk's first read and the hold of messages resolved without a frame
  holds = 0;
  over = 0;
  longest = 0;
  noframe_held = 0;
  nohold_counts.delete();
  pointer = 0;
  next_refused = 0;
  for (int i = 1; i < flog_cls.size(); i++) begin
    oe_msg head;
    longint free, can, hold, resolved;
    int run;
    head = head_at(i, pointer);
    resolved = -1;
    while (next_refused < noframe.size() && noframe[next_refused] < flog_offer[i])
      resolved = noframe[next_refused++];
    if (flog_offer[i] < from || flog_offer[i] > upto) continue;

    // a run of them at the head is passed over to the message behind it
    run = pointer;
    while (run < msgs.size() && msgs[run].has_rec && !msgs[run].framed) begin
      if (msgs[run].rec_cyc > resolved) resolved = msgs[run].rec_cyc;
      run++;
    end
    if (run != pointer) head = run < msgs.size() ? msgs[run] : null;
    free = message_free(head, i);
    if (free >= flog_offer[i]) continue;
    can = free > flog_free[i-1] ? free : flog_free[i-1];
    if (resolved >= 0 && resolved + NOFRAME_HOLD > can) begin
      can = resolved + NOFRAME_HOLD;
      if (can < flog_offer[i]) noframe_held++;
    end
    hold = flog_offer[i] - can;
    if (hold <= 0) continue;
    holds++;
    if (hold > longest) longest = hold;
    if (nohold_counts.exists(hold)) nohold_counts[hold]++;
    else nohold_counts[hold] = 1;
    if (hold > WALK_HOLD) over++;
    if (hold > WALK_HOLD && over <= JUDGE_REPORTED)
      tb_fail($sformatf("no hold: %s, %0d cycles after the MAC could take a first beat (from %0d) with the message of session %0d free to leave from %0d",
                        flog_name(i), hold, flog_free[i-1], head.session, free));
  end
  line = "";
  foreach (nohold_counts[h]) line = {line, $sformatf(" %0d:%0d", h, nohold_counts[h])};
  resends = mtx_class_count[TX_RETRANSMIT];
  empty = empty_walks(0) + empty_walks(1);
  $display("no hold: %0d frames, %0d resends, %0d walks seen at the ports to find everything acknowledged; %0d frames held while a message was free, the longest %0d cycles (bound %0d; cycles:frames%s)",
           flog_cls.size(), resends, empty, holds, longest, WALK_HOLD, line);
  $display("no hold: %0d messages refused for space, %0d frames judged from the hold of messages resolved without a frame",
           refused, noframe_held);
  if (longest > WALK_HOLD)
    tb_fail($sformatf("no hold: %0d frames held up to %0d cycles while a message was free to leave, bound %0d",
                      over, longest, WALK_HOLD));
  if (resends == 0 || empty == 0)
    tb_fail($sformatf("no hold: %0d resends and %0d walks that found everything acknowledged, the case needs both",
                      resends, empty));
  // SPACE is judged by the model and the space check; nothing else may keep a message here
  foreach (msgs[i])
    if (msgs[i].outcome != OE_OUT_SENT && msgs[i].outcome != OE_OUT_SPACE)
      tb_fail($sformatf("message %0d of session %0d: %s, only SENT or SPACE can come here",
                        msgs[i].id, msgs[i].session, outcome_name(msgs[i].outcome)));
  sess_finish("starve_no_hold");
endtask

// A HOST LENGTH WORD THAT FAILS PARITY UNDER LOAD

localparam HLEN_HELD = 8;        // s_host frames taken at the start of a round
localparam HLEN_EARLY = 3;       // of them taken first, the rest after HLEN_LAG higher frames
localparam HLEN_LAG = 3;
localparam HLEN_AFTER = 4;       // s_host frames taken once PARITY shows the drop
localparam HLEN_AHEAD = 3;       // frames between the oldest unsent one and the failing one
localparam HLEN_STRAY_GAP = 30;  // cycles between segments beyond rcv_nxt
localparam HLEN_MODEL_RAM = 6;   // the model's code for a transmit-side length word

oe_frame hlen_dropped[$];
int      hlen_dropped_seen;  // frames to the MAC equal to a dropped frame
bit      hlen_run;

// Frames of the message and control classes that have offered their first beat
function automatic int higher_started();
  return mtx_class_count[TX_MESSAGE] + mtx_class_count[TX_CONTROL] +
         (mtx_in_frame && mtx_bytes.size() >= 14 && {mtx_bytes[12], mtx_bytes[13]} == 16'h0800);
endfunction

function automatic bit same_bytes(bit [7:0] a[$], bit [7:0] b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] !== b[i]) return 0;
  return 1;
endfunction

task automatic hlen_drop_monitor();
  int frames;
  frames = mtx_frames;
  while (hlen_run && rst_n) begin
    @(negedge clk);
    if (mtx_frames == frames) continue;
    frames = mtx_frames;
    foreach (hlen_dropped[k])
      if (same_bytes(hlen_dropped[k].bytes, mtx_bytes)) begin
        hlen_dropped_seen++;
        tb_fail($sformatf("m_mac: dropped s_host frame of %0d bytes sent at cycle %0d",
                          mtx_bytes.size(), mtx_first_offer));
      end
  end
endtask

// Segments beyond rcv_nxt to sessions 2 and 3 in turn, each answered at once by a pure ACK
task automatic hlen_strays();
  int s;
  s = 0;
  while (hlen_run && rst_n) begin
    @(negedge clk);
    sptr_oe_v_send_stray(2 + s, STRAY_DATA_AHEAD, 1000, cyc);
    s = 1 - s;
    repeat (HLEN_STRAY_GAP - 1) @(posedge clk);
  end
endtask

// End of a round's traffic and monitors
task automatic hlen_stop();
  hlen_run = 0;
  join_feed = 0;
  wait_records();
  flog_run = 0;
endtask

// Host frames wait behind a stream of plain messages on sessions 0 and 1, with duplicate ACKs
// of sessions 2 and 3 beside it. The later frames begin to wait a few higher frames after the
// first ones, so the drop finds a frame whose count is neither zero nor due. Once all are
// whole, the length word of one of them fails parity. It and every frame behind it must be
// dropped uncounted, the frames ahead of it and those taken after PARITY shows the drop must
// leave whole and in order, and each of these is judged by its own wait.
//
// The FIFO reads the lengths of the two frames past the one it launched last, and besides the
// frame on the wire the next one may have been launched. So the failing frame is the fourth
// behind the oldest frame not yet sent, and its length word is still unread when it flips.
task automatic parity_host_tx_len(int round);
  int sent_before, taken_before, gone, target, position, which, flip_bit, seen, k;
  int survivors[$];
  int unsigned d;
  longint from, upto, deadline, flipped, shown, wait_start;
  bit [143:0] word;
  oe_frame f;
  string what, counts;
  what = $sformatf("parity, transmit-side host FIFO length word, round %0d", round);
  flog_cls.delete();
  flog_offer.delete();
  flog_free.delete();
  flog_bytes.delete();
  shost_done.delete();
  hlen_dropped.delete();
  hlen_dropped_seen = 0;
  flog_run = 1;
  join_feed = 1;
  hlen_run = 1;
  fork
    frame_log_monitor();
    join_feeder(JOIN_MSG_BYTES);
    hlen_strays();
    hlen_drop_monitor();
  join_none
  seen = mtx_class_count[TX_MESSAGE];
  while (rst_n && mtx_class_count[TX_MESSAGE] < seen + JOIN_WARM) @(posedge clk);
  from = cyc;

  // frames that wait with live counts
  sent_before = host_tx_frames;
  taken_before = shost_taken;
  deadline = cyc + 4000;
  for (int i = 0; i < HLEN_EARLY; i++) shost_send(host_tx_frame(60 + $urandom % 100), $urandom % 8);
  while (rst_n && shost_taken < taken_before + HLEN_EARLY && cyc < deadline) @(posedge clk);
  seen = higher_started();
  while (rst_n && higher_started() < seen + HLEN_LAG && cyc < deadline) @(posedge clk);
  for (int i = HLEN_EARLY; i < HLEN_HELD; i++)
    shost_send(host_tx_frame(60 + $urandom % 100), $urandom % 8);
  while (rst_n && shost_taken < taken_before + HLEN_HELD && cyc < deadline) @(posedge clk);
  wait_cycles(16);
  if (shost_taken != taken_before + HLEN_HELD) begin
    tb_fail($sformatf("%s: %0d of %0d s_host frames taken", what, shost_taken - taken_before,
                      HLEN_HELD));
    hlen_stop();
    return;
  end

  // the flip
  gone = host_tx_frames - sent_before;
  target = gone + 1 + HLEN_AHEAD;
  if (target >= HLEN_HELD - 1) begin
    tb_fail($sformatf("%s: %0d of %0d frames left before the flip, none has a whole frame behind it",
                      what, gone, HLEN_HELD));
    hlen_stop();
    return;
  end
  position = shost_exp.size() - HLEN_HELD + target;
  f = shost_exp[position];
  k = host_find(PAR_HTX, f.bytes);
  word = k < 0 ? 0 : par_peek(PAR_HTX_LEN, k);
  if (k < 0 || word[10:0] != f.bytes.size() - 1) begin
    tb_fail($sformatf("%s: length word of the %0d-byte frame not found (first word %0d)", what,
                      f.bytes.size(), k));
    hlen_stop();
    return;
  end
  flip_bit = round == 0 ? 0 : round == 1 ? 11 : 5;
  which = shost_taken - shost_long - shost_exp.size() + position;
  par_flip(PAR_HTX_LEN, k, flip_bit);
  sptr_oe_parity(HLEN_MODEL_RAM, 0, which, cyc);
  flipped = cyc;
  while (shost_exp.size() > position) hlen_dropped.push_front(shost_exp.pop_back());
  ev_expect(0, OE_EV_PARITY);

  // the drop shows in PARITY once the length word has been read
  d = 0;
  deadline = cyc + 20000;
  while (rst_n && d == 0 && cyc < deadline) begin
    reg_rd(OE_REG_PARITY, d);
    if (d == 0) wait_cycles(8);
  end
  $display("%s: %0d frames held, %0d sent at the flip, bit %0d of the length word of frame %0d (first word %0d) flipped, PARITY %h %0d cycles later",
           what, HLEN_HELD, gone, flip_bit, target, k, d, cyc - flipped);
  if (d == 0) begin
    tb_fail($sformatf("%s: PARITY still zero %0d cycles after the flip", what, cyc - flipped));
    hlen_stop();
    return;
  end
  shown = cyc;
  parity_record_check(4, (1 << 23) | k, what);
  ev_wait(0, OE_EV_PARITY, 4000, what);

  // frames written after the drop
  for (int i = 0; i < HLEN_AFTER; i++) shost_send(host_tx_frame(60 + $urandom % 400), $urandom % 60);
  deadline = cyc + 20000;
  while (rst_n && host_tx_frames < sent_before + target + HLEN_AFTER && cyc < deadline)
    @(posedge clk);
  wait_cycles(400);
  hlen_run = 0;
  join_control_answered(2, from, 8000);
  join_close(upto);

  // each frame that left judged by its own wait
  flog_index();
  join_control_waits(2, from, upto);
  for (int i = 0; i < shost_done.size(); i++)
    if (i < target || i >= HLEN_HELD) survivors.push_back(i);
  k = 0;
  foreach (flog_cls[i]) begin
    if (flog_cls[i] != TX_OTHER) continue;
    if (k < survivors.size()) begin
      wait_early[i] = shost_done[survivors[k]] + 1;
      wait_late[i] = shost_done[survivors[k]] + 1;
    end
    k++;
  end
  join_judge(what, from, upto, 0, -1);
  counts = "";
  foreach (flog_cls[i])
    if (flog_cls[i] == TX_OTHER && wait_late.exists(i))
      counts = {counts, $sformatf(" %0d", higher_offered(TX_OTHER, wait_late[i], 0, flog_offer[i]))};
  $display("%s: frames of higher classes seen by each host frame that left:%s (bound %0d); with the duplicate ACKs %0d frames judged, %0d of them went while a message was free and had seen at least %0d",
           what, counts, LAUNCH_GUARD, judge_waits, judge_ahead, judge_ahead > 0 ? judge_fewest : 0);

  // the frame just ahead of the failing one, which still waits at the drop
  wait_start = shost_done[target - 1] + 1;
  k = 0;
  foreach (flog_cls[i])
    if (flog_cls[i] == TX_OTHER) begin
      if (k == target - 1) begin
        int at_flip, at_shown;
        at_flip = higher_offered(TX_OTHER, wait_start, 0, flipped + 1);
        at_shown = higher_offered(TX_OTHER, wait_start, 0, shown + 1);
        $display("%s: frame %0d had seen %0d frames of higher classes at the flip and %0d when PARITY showed the drop, %0d when it left at cycle %0d",
                 what, target - 1, at_flip, at_shown,
                 higher_offered(TX_OTHER, wait_start, 0, flog_offer[i]), flog_offer[i]);
        if (flog_offer[i] <= shown || at_flip == 0 || at_shown >= LAUNCH_GUARD)
          tb_fail($sformatf("%s: the drop did not meet a frame waiting with a count from 1 to 7",
                            what));
      end
      k++;
    end
  hlen_stop();
  $display("%s: %0d frames dropped and %0d of them sent, %0d host frames sent in all, %0d expected (%0d ahead of the drop, %0d after it)",
           what, hlen_dropped.size(), hlen_dropped_seen, host_tx_frames - sent_before,
           target + HLEN_AFTER, target, HLEN_AFTER);
  if (k != target + HLEN_AFTER || host_tx_frames - sent_before != target + HLEN_AFTER)
    tb_fail($sformatf("%s: %0d host frames logged and %0d sent, expected %0d", what, k,
                      host_tx_frames - sent_before, target + HLEN_AFTER));
  if (shost_exp.size() != 0)
    tb_fail($sformatf("%s: %0d s_host frames never sent", what, shost_exp.size()));
  reg_check(OE_REG_CNT_HOST_TX, 32'hFFFF_FFFF, host_tx_frames, {what, ": CNT_HOST_TX"});
  reg_check(OE_REG_CNT_HOST_TX + 8, 32'hFFFF_FFFF, shost_long, {what, ": CNT_HOST_TX_DROP"});
  foreach (msgs[i])
    if (msgs[i].has_rec && msgs[i].outcome != OE_OUT_SENT)
      tb_fail($sformatf("message %0d of session %0d: %s, the stream assumes every message SENT",
                        msgs[i].id, msgs[i].session, outcome_name(msgs[i].outcome)));
endtask

task automatic run_launch(input string name, output bit found);
  found = 1;
  case (name)
    "ack_owed_on_wire": t_ack_owed_on_wire();
    "starve_classes": t_starve_classes();
    "expiry_meets_ack": t_expiry_meets_ack();
    "ack_at_once": t_ack_at_once();
    "starve_joiners": t_starve_joiners();
    "starve_no_hold": t_starve_no_hold();
    default: found = 0;
  endcase
endtask
