// FINDINGS OF THE PROTOCOL MODELS

localparam MODELS_CASE_TRIES = 4;     // attempts to land a verdict on its cycle
localparam MODELS_P1_OFFSETS = 7;     // -3 to +3
localparam MODELS_P2_OFFSETS = 11;    // 0 to 10
localparam MODELS_MSG_BEATS = 9;      // frame of a 16-byte message, 70 bytes
localparam MODELS_ACK_BEATS = 7;      // pure ACK from the venue, 54 bytes
localparam MODELS_BURST_CYCLES = 4000;
localparam VC_DUPLICATE_BYTES = 2;    // venue counter of engine bytes received twice

int models_p1_hits[3][MODELS_P1_OFFSETS];
int models_p2_hits[MODELS_P2_OFFSETS];
int models_p2_bursts;

// Fresh engine: reset, session 0 opened, links quiet
task automatic models_fresh_session(bit restart);
  longint first;
  if (restart) pulse_reset(3, first);
  open_sessions(1);
  wait_quiet();
endtask

// P1: A VERDICT ACCEPTED IN THE CYCLE ITS MESSAGE TAKES ONE

localparam P1_REFUSED = 0;         // B sent once A's record and verdict are in
localparam P1_REFUSED_BEHIND = 1;  // B right behind A
localparam P1_FRAME = 2;

function automatic string p1_variant_name(int variant);
  case (variant)
    P1_REFUSED: return "refused";
    P1_REFUSED_BEHIND: return "refused, B behind";
    default: return "frame";
  endcase
endfunction

// Message A (tag 0001) takes its verdict either at the head, refused with LENGTH (stated 16,
// one beat of 8), or at the last beat of its speculative frame. Its send verdict is placed at
// offset cycles from A's status record or from the frame's T. Message B (tag 0002) follows
// with its send verdict before its launch cycle. A verdict due at or before the record is
// queued with A, lead cycles ahead of it, and may land a cycle off, so the landed offset and
// the record's distance from A's first beat are returned for the next attempt.
task automatic p1_case(int variant, int offset, int lead, output int landed,
                       output int lead_seen, output bit good);
  oe_msg a, b;
  int unsigned pairing;
  int expected_a;
  bit framed;
  longint reference;
  string what;
  framed = variant == P1_FRAME;

  // message A
  a = new_msg(0, 1, framed ? 64 : 8);
  a.tag = 16'h0001;
  if (!framed) a.stated = 16;
  build_beats(a);
  send(a);
  if (framed) give_verdict(a, 1, VM_DEADLINE, offset);
  else if (offset > 0) give_verdict(a, 1, VM_AFTER, offset);
  else give_verdict(a, 1, VM_NOW, (lead + offset > 0) ? lead + offset : 0);
  if (variant != P1_REFUSED_BEHIND) begin
    wait_record(a);
    while (rst_n && vrd_q.size() > 0) @(posedge clk);
    wait_cycles(4);
  end

  // message B
  b = new_msg(0, 1, 16);
  b.tag = 16'h0002;
  build_beats(b);
  send(b);
  give_verdict(b, 1, VM_FIXED, 8);
  wait_record(b);
  wait_quiet();
  reg_rd(OE_REG_CNT_PAIRING, pairing);

  // where the verdict landed
  good = 1;
  landed = 99;
  lead_seen = a.rec_cyc - a.f_offer;
  reference = framed ? a.frame_t : a.rec_cyc;
  if (framed && !a.framed) begin
    tb_fail($sformatf("p1: message %0d got no frame", a.id));
    good = 0;
  end else if (a.spec_index != 0 || b.spec_index != 1 || vrd_acc_cyc.size() != 2) begin
    tb_fail($sformatf("p1: speculative indices %0d and %0d, %0d verdicts accepted", a.spec_index,
                      b.spec_index, vrd_acc_cyc.size()));
    good = 0;
  end else landed = vrd_acc_cyc[0] - reference;

  // outcomes
  if (framed) expected_a = (landed <= -OE_VRD_LEAD) ? OE_OUT_SENT : OE_OUT_LATE;
  else expected_a = OE_OUT_LENGTH;
  what = $sformatf("p1 %s: verdict of A accepted at cycle %0d, %s %0d%s%0d",
                   p1_variant_name(variant), good ? vrd_acc_cyc[0] : -1,
                   framed ? "T" : "record", reference, landed < 0 ? "" : "+", landed);
  if (a.outcome != expected_a)
    tb_fail($sformatf("%s: A (message %0d) is %s, expected %s", what, a.id,
                      outcome_name(a.outcome), outcome_name(expected_a)));
  if (b.outcome != OE_OUT_SENT)
    tb_fail($sformatf("%s: B (message %0d, first beat %0d) is %s, expected SENT", what, b.id,
                      b.f_acc, outcome_name(b.outcome)));
  if (pairing != 0) tb_fail($sformatf("%s: CNT_PAIRING %0d", what, pairing));
  if (good && vrd_acc_cyc[1] >= b.f_acc + spec_delay) begin
    tb_fail($sformatf("%s: B's verdict accepted at %0d, its launch cycle is %0d", what,
                      vrd_acc_cyc[1], b.f_acc + spec_delay));
    good = 0;
  end
  $display("%s: A %s (first beat %0d), B %s at %h (first beat %0d), CNT_PAIRING %0d", what,
           outcome_name(a.outcome), a.f_offer, outcome_name(b.outcome), b.rec_seq, b.f_offer,
           pairing);
endtask

task automatic t_p1_verdict_at_resolve();
  int lead, shift, landed, lead_seen, cases;
  bit good, first_case;
  first_case = 1;
  cases = 0;
  lead = 0;
  shift = 1;
  foreach (models_p1_hits[v, o]) models_p1_hits[v][o] = 0;
  for (int variant = P1_REFUSED; variant <= P1_FRAME; variant++)
    for (int offset = 3; offset >= -3; offset--)
      for (int attempt = 0; attempt < MODELS_CASE_TRIES; attempt++) begin
        models_fresh_session(!first_case);
        first_case = 0;
        p1_case(variant, offset, lead + shift, landed, lead_seen, good);
        cases++;
        if (variant != P1_FRAME && offset <= 0 && good) shift += offset - landed;
        if (variant != P1_FRAME) lead = lead_seen;
        if (good && landed == offset) begin
          models_p1_hits[variant][offset+3]++;
          break;
        end
      end

  // the cases must have happened
  for (int variant = P1_REFUSED; variant <= P1_FRAME; variant++) begin
    string line;
    line = $sformatf("p1 %s: verdict landed at %s", p1_variant_name(variant),
                     variant == P1_FRAME ? "T" : "record");
    for (int offset = -3; offset <= 3; offset++) begin
      line = {line, $sformatf(" %s%0d:%0d", offset < 0 ? "" : "+", offset,
                              models_p1_hits[variant][offset+3])};
      if (models_p1_hits[variant][offset+3] == 0)
        tb_fail($sformatf("p1 %s: no verdict landed at offset %0d in %0d attempts",
                          p1_variant_name(variant), offset, MODELS_CASE_TRIES));
    end
    $display("%s", line);
  end
  $display("p1 summary: %0d cases, %0d PAIRING records in all", cases,
           outcome_count[OE_OUT_PAIRING]);
endtask

// P2: A VENUE ACK AROUND THE COMMIT OF A MESSAGE FRAME

// count plain 16-byte messages of session 0 queued back to back. The venue ACKs every segment
// at once, but s_mac is held idle except for one poll per message frame from the second on,
// so that the ACK's last beat arrives offset cycles after that frame's T. Only the last ACK of
// a burst can be seen apart from the others in SND_UNA, which is why most bursts are two
// messages long.
task automatic p2_burst(int offset, int count);
  oe_msg burst[$];
  longint gate[$];
  longint aimed[$];
  longint ack_end[$];
  int unsigned ack_number[$];
  longint seen_take, seen_ack, stop_at;
  int frames;
  int unsigned una;

  wait_quiet();
  @(negedge clk);
  rxd_enable = 0;
  seen_take = cyc;
  seen_ack = rxd_last_cyc;
  for (int i = 0; i < count; i++) begin
    oe_msg m;
    m = new_msg(0, 0, 16);
    build_beats(m);
    send(m);
    burst.push_back(m);
  end

  // ACK timing
  frames = 0;
  stop_at = cyc + MODELS_BURST_CYCLES;
  while (rst_n && ack_end.size() < count - 1 && cyc < stop_at) begin
    @(negedge clk);
    if (mtx_in_frame && mtx_first_take > seen_take) begin
      longint t;
      seen_take = mtx_first_take;
      if (frames > 0) begin
        t = mtx_first_take + beat_pace(MODELS_MSG_BEATS - 2) + 1;
        aimed.push_back(t);
        gate.push_back(t + offset - MODELS_ACK_BEATS);
      end
      frames++;
    end
    while (gate.size() > 0 && gate[0] < cyc) begin
      tb_fail($sformatf("p2: poll for cycle %0d missed at cycle %0d", gate[0], cyc));
      void'(gate.pop_front());
    end
    rxd_enable = gate.size() > 0 && gate[0] == cyc;
    if (rxd_enable) void'(gate.pop_front());
    if (rxd_last_cyc > seen_ack) begin
      seen_ack = rxd_last_cyc;
      ack_end.push_back(rxd_last_cyc);
      ack_number.push_back(venue_ack[0]);
    end
  end
  @(negedge clk);
  rxd_enable = 0;
  wait_record(burst[count-1]);
  if (ack_end.size() != count - 1)
    tb_fail($sformatf("p2 offset %0d: %0d venue ACKs for %0d frames by cycle %0d", offset,
                      ack_end.size(), count - 1, cyc));

  // every timed ACK taken: SND_UNA must reach the last one's number
  while (rst_n && cyc < seen_ack + 12) @(posedge clk);
  reg_rd(sreg(0, OE_SR_SND_UNA), una);
  if (ack_end.size() > 0 && una != ack_number[ack_number.size()-1])
    tb_fail($sformatf("p2 offset %0d: SND_UNA %h after the venue's ACK %h ending at cycle %0d, the message frame before it ended at T %0d",
                      offset, una, ack_number[ack_number.size()-1], ack_end[ack_end.size()-1],
                      aimed.size() >= ack_end.size() ? aimed[ack_end.size()-1] : -1));

  // the case: each ACK's last beat offset cycles after a message frame's T
  foreach (ack_end[i]) begin
    bit hit;
    hit = 0;
    foreach (burst[j])
      if (burst[j].framed && i < aimed.size() && burst[j].frame_t == aimed[i] &&
          ack_end[i] == burst[j].frame_t + offset)
        hit = 1;
    if (hit) models_p2_hits[offset]++;
    else
      $display("p2 offset %0d: ACK ending at %0d missed its frame's T (predicted %0d)", offset,
               ack_end[i], i < aimed.size() ? aimed[i] : -1);
  end
  models_p2_bursts++;
  @(negedge clk);
  rxd_enable = 1;
endtask

task automatic t_p2_ack_after_commit();
  int unsigned d;
  int sent, counts[5];
  counts = '{2, 4, 2, 8, 2};
  open_sessions(1);
  sptr_oe_v_set_ack_delay(0, 0);
  foreach (models_p2_hits[o]) models_p2_hits[o] = 0;
  models_p2_bursts = 0;
  for (int offset = 0; offset < MODELS_P2_OFFSETS; offset++)
    foreach (counts[round]) p2_burst(offset, counts[round]);
  rxd_enable = 1;
  wait_quiet();

  // every message SENT once, every ACK taken, nothing retransmitted
  sent = 0;
  foreach (msgs[i]) begin
    check_outcome(msgs[i], OE_OUT_SENT, "p2");
    if (msgs[i].outcome == OE_OUT_SENT) sent++;
  end
  reg_check(sreg(0, OE_SR_SND_UNA), 32'hFFFF_FFFF, sent_seq_next[0], "p2: SND_UNA after the run");
  if (venue_ack[0] != sent_seq_next[0])
    tb_fail($sformatf("p2: the venue's last ACK %h, SENT bytes end at %h", venue_ack[0],
                      sent_seq_next[0]));
  reg_check(OE_REG_CNT_SESSION + OE_CNT_SESS_RTX, 32'hFFFF_FFFF, 0,
            "p2: session 0 segments retransmitted");
  reg_check(OE_REG_CNT_SESSION + OE_CNT_SESS_SENT, 32'hFFFF_FFFF, sent,
            "p2: session 0 messages sent");
  if (mtx_class_count[TX_RETRANSMIT] != 0)
    tb_fail($sformatf("p2: %0d retransmitted frames on m_mac", mtx_class_count[TX_RETRANSMIT]));
  if (sptr_oe_v_count(0, VC_DUPLICATE_BYTES) != 0)
    tb_fail($sformatf("p2: the venue received %0d bytes twice",
                      sptr_oe_v_count(0, VC_DUPLICATE_BYTES)));

  // the cases must have happened
  begin
    string line;
    line = "p2: ACKs ending at T +";
    for (int offset = 0; offset < MODELS_P2_OFFSETS; offset++) begin
      line = {line, $sformatf(" %0d:%0d", offset, models_p2_hits[offset])};
      if (models_p2_hits[offset] == 0)
        tb_fail($sformatf("p2: no venue ACK ended exactly %0d cycles after a message frame's T",
                          offset));
    end
    $display("%s", line);
  end
  $display("p2 summary: %0d bursts, %0d messages SENT, %0d retransmitted frames", models_p2_bursts,
           sent, mtx_class_count[TX_RETRANSMIT]);
endtask

// P3: A DESCRIPTOR RING FULL OF RESOLVED MESSAGES

localparam P3_ACK_DELAY = 2000;    // venue ACK delay, so one ACK covers a whole ring

oe_msg p3_run[$];

// Every SENT byte acknowledged by the venue, then the longest time the specification gives
// the ring to return its space in order
task automatic p3_acknowledged(string what);
  longint stop_at;
  stop_at = cyc + P3_ACK_DELAY + 2000;
  while (rst_n && venue_ack[0] != sent_seq_next[0] && cyc < stop_at) @(posedge clk);
  if (venue_ack[0] != sent_seq_next[0])
    tb_fail($sformatf("p3 %s: the venue acknowledged %h of %h by cycle %0d", what, venue_ack[0],
                      sent_seq_next[0], cyc));
  wait_cycles(8 + (1 << DESC_AW) * ((1 << SESS_AW) + 8) + 16);
endtask

// count messages of session 0 in a row: plain, or speculative with a drop verdict ahead of
// each; the first plain_first of them are plain either way
task automatic p3_queue(int count, bit dead, int plain_first);
  p3_run.delete();
  for (int i = 0; i < count; i++) begin
    oe_msg m;
    bit spec;
    spec = dead && i >= plain_first;
    m = new_msg(0, spec, 16);
    build_beats(m);
    if (spec) give_verdict(m, 0, VM_NOW, 0);
    send(m);
    p3_run.push_back(m);
  end
  foreach (p3_run[i]) wait_record(p3_run[i]);
endtask

// A ring of plain messages all SENT and covered by one venue ACK after the last commit
task automatic p3_sent_ring(string what);
  longint last_t, acked;
  p3_queue(1 << DESC_AW, 0, 0);
  foreach (p3_run[i]) check_outcome(p3_run[i], OE_OUT_SENT, what);
  p3_acknowledged(what);
  last_t = p3_run[p3_run.size()-1].frame_t;
  acked = p3_run[0].acked_cyc;
  foreach (p3_run[i])
    if (p3_run[i].acked_cyc != acked || acked <= last_t) begin
      tb_fail($sformatf("p3 %s: message %0d first acknowledged at %0d, the ring's last frame ended at T %0d, its first was acknowledged at %0d",
                        what, p3_run[i].id, p3_run[i].acked_cyc, last_t, acked));
      break;
    end
  $display("p3 %s: %0d messages SENT, all committed by cycle %0d, one venue ACK at %0d", what,
           p3_run.size(), last_t, acked);
endtask

task automatic p3_one_plain(string what);
  oe_msg m;
  m = new_msg(0, 0, 16);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, what);
  p3_acknowledged(what);
endtask

task automatic t_p3_reclaim_full_ring();
  int count;
  longint last_rec;
  count = 1 << DESC_AW;
  open_sessions(1);
  sptr_oe_v_set_ack_delay(0, P3_ACK_DELAY);

  // sent and unacknowledged
  p3_sent_ring("sent ring");
  p3_one_plain("message after the sent ring");
  p3_sent_ring("sent ring again");

  // every descriptor dead
  p3_queue(count, 1, 0);
  foreach (p3_run[i]) check_outcome(p3_run[i], OE_OUT_DROPPED, "dead ring");
  $display("p3 dead ring: %0d messages DROPPED, records from cycle %0d to %0d", count,
           p3_run[0].rec_cyc, p3_run[count-1].rec_cyc);
  wait_cycles(count * ((1 << SESS_AW) + 8) + 16);
  p3_one_plain("message after the dead ring");
  p3_sent_ring("sent ring after the dead ring");

  // The oldest message is SENT and waits for its ACK, so in-order return holds every dead
  // descriptor behind it and the whole ring is resolved and held at once.
  p3_queue(count, 1, 1);
  check_outcome(p3_run[0], OE_OUT_SENT, "ring of one sent and dead messages");
  for (int i = 1; i < count; i++)
    check_outcome(p3_run[i], OE_OUT_DROPPED, "ring of one sent and dead messages");
  last_rec = p3_run[count-1].rec_cyc;
  p3_acknowledged("ring of one sent and dead messages");
  if (p3_run[0].acked_cyc <= last_rec)
    tb_fail($sformatf("p3 ring of one sent and dead messages: first message acknowledged at %0d, before the last record at %0d",
                      p3_run[0].acked_cyc, last_rec));
  $display("p3 ring of one sent message, %0d dropped: resolved by cycle %0d, acknowledged at %0d",
           count - 1, last_rec, p3_run[0].acked_cyc);
  p3_one_plain("message after the ring of one sent and dead messages");
  p3_sent_ring("sent ring at the end");

  sptr_oe_v_set_ack_delay(0, 0);
  $display("p3 summary: ring of %0d descriptors, %0d messages, SPACE %0d", count, msgs.size(),
           outcome_count[OE_OUT_SPACE]);
endtask

// P5: A VERDICT ALREADY IN THE FIFO WHEN ITS MESSAGE REACHES THE HEAD

// The verdict is accepted before the message's first beat, with the MAC idle and nothing
// queued ahead. A send verdict lets the message leave like a plain one at E + 4, and a drop
// resolves it without a frame.
task automatic t_p5_verdict_before_message();
  int lengths[$];
  int cases[2];
  lengths = '{1, 8, 9, 16, 64, 200, 511, 512};
  cases = '{0, 0};
  open_sessions(SESSIONS);
  for (int round = 0; round < 3; round++)
    foreach (lengths[l])
      for (int drop = 0; drop < 2; drop++) begin
        oe_msg m;
        string what;
        wait_mac_idle(4);
        m = new_msg((round + l) % SESSIONS, 1, lengths[l]);
        build_beats(m, round == 2 ? 20 : 0);
        give_verdict(m, !drop, VM_NOW, 0);
        while (rst_n && vrd_q.size() > 0) @(posedge clk);
        wait_cycles(2);
        send(m);
        wait_record(m);
        wait_mac_idle();
        what = $sformatf("p5 %s verdict ahead: message %0d of %0d bytes, first beat %0d, last %0d",
                         drop ? "drop" : "send", m.id, lengths[l], m.f_acc, m.e_acc);

        // the case
        if (m.spec_index < 0 || m.spec_index >= vrd_acc_cyc.size() ||
            vrd_acc_cyc[m.spec_index] >= m.f_acc) begin
          tb_fail($sformatf("%s: its verdict was not accepted before the first beat", what));
          continue;
        end
        cases[drop]++;

        if (drop) begin
          if (m.outcome != OE_OUT_DROPPED || m.framed)
            tb_fail($sformatf("%s: %s with%s a frame, expected DROPPED without one", what,
                              outcome_name(m.outcome), m.framed ? "" : "out"));
        end else begin
          if (m.outcome != OE_OUT_SENT || !m.framed)
            tb_fail($sformatf("%s: %s with%s a frame, expected SENT", what,
                              outcome_name(m.outcome), m.framed ? "" : "out"));
          else if (m.frame_start != m.e_acc + OE_PLAIN_LAT)
            tb_fail($sformatf("%s: first frame beat at %0d, expected E + %0d = %0d", what,
                              m.frame_start, OE_PLAIN_LAT, m.e_acc + OE_PLAIN_LAT));
        end
      end
  $display("p5 summary: %0d send and %0d drop verdicts accepted before their message", cases[0],
           cases[1]);
  if (cases[0] == 0 || cases[1] == 0) tb_fail("p5: a kind of verdict never ran ahead");
endtask

task automatic run_models(input string name, output bit found);
  found = 1;
  case (name)
    "p1_verdict_at_resolve": t_p1_verdict_at_resolve();
    "p2_ack_after_commit": t_p2_ack_after_commit();
    "p3_reclaim_full_ring": t_p3_reclaim_full_ring();
    "p5_verdict_before_message": t_p5_verdict_before_message();
    default: found = 0;
  endcase
endtask
