// HELPERS OF THE TESTS

// Wait for the status record of one message
task automatic wait_record(oe_msg m);
  while (rst_n && !m.has_rec) @(posedge clk);
endtask

// Wait until the MAC holds no frame and its wire is free
task automatic wait_mac_idle(int extra = 0);
  while (rst_n && (mtx_in_frame || m_mac_tvalid || cyc < mtx_wire_free)) @(posedge clk);
  repeat (extra) @(posedge clk);
endtask

function automatic int rand_open_session(int count);
  return $urandom % count;
endfunction

// Venue reports on random sessions
task automatic venue_reports(int count, int max_bytes);
  for (int i = 0; i < count; i++) sptr_oe_v_send($urandom % SESSIONS, 1 + $urandom % max_bytes, cyc);
endtask

task automatic check_outcome(oe_msg m, int expected, string what);
  wait_record(m);
  if (m.outcome != expected)
    tb_fail($sformatf("%s: message %0d on session %0d is %s, expected %s", what, m.id, m.session,
                      outcome_name(m.outcome), outcome_name(expected)));
endtask

// OPEN ALL SESSIONS

task automatic t_open_all();
  int unsigned d;
  reg_check(OE_REG_ID, 32'hFFFF_FFFF, OE_ID_VALUE, "ID");
  reg_check(OE_REG_SPEC_DELAY, 32'hFF, OE_RST_SPEC_DELAY, "SPEC_DELAY after reset");
  reg_check(OE_REG_ACK_DELAY, 32'hFFFF, OE_RST_ACK_DELAY, "ACK_DELAY after reset");
  reg_check(OE_REG_MAC_RATE, 32'hFFFF, OE_RST_MAC_RATE, "MAC_RATE after reset");
  reg_check(OE_REG_LOCAL_MSS, 32'hFFFF, OE_RST_LOCAL_MSS, "LOCAL_MSS after reset");
  reg_check(OE_REG_IP_CFG, 32'hFF, OE_RST_TTL, "TTL after reset");
  reg_check(OE_REG_CONTROL, 32'h3, 0, "CONTROL after reset");
  reg_check(sreg(0, OE_SR_INFLIGHT), 32'hFFFF, 16'hFFFF, "INFLIGHT after reset");
  for (int o = 0; o < 7; o++)
    reg_check(sreg(SESSIONS - 1, 4 * o), 32'hFFFF_FFFF, 0,
              $sformatf("session configuration word %0d after reset", o));
  for (int s = 0; s < SESSIONS; s++)
    reg_check(sreg(s, OE_SR_STATE), 32'hF, OE_ST_CLOSED, $sformatf("session %0d after reset", s));
  reg_check(OE_REG_EVENT, 32'h8000_0000, 0, "EVENT after reset");
  if (irq !== 1'b0) tb_fail("irq high after reset");

  open_sessions(SESSIONS);
  reg_check(OE_REG_EVENT, 32'h8000_0000, 0, "EVENT after the OPENED events");
  reg_check(OE_REG_STATUS, 32'h1, 0, "STATUS event bit after the OPENED events");
  if (irq !== 1'b0) tb_fail("irq high with the event FIFO empty");

  // a message on every session
  for (int s = 0; s < SESSIONS; s++) send_msg(s, 0, 1 + $urandom % 512);
  for (int s = 0; s < SESSIONS; s++) send_msg(s, 1, 1 + $urandom % 512, 0, 1, VM_NOW, 0);
  wait_records();
  for (int i = 0; i < msgs.size(); i++) check_outcome(msgs[i], OE_OUT_SENT, "open_all");
  wait_quiet();
  for (int s = 0; s < SESSIONS; s++) begin
    reg_check(sreg(s, OE_SR_SND_NXT), 32'hFFFF_FFFF, sent_seq_next[s],
              $sformatf("session %0d SND_NXT after traffic", s));
    reg_check(sreg(s, OE_SR_SND_UNA), 32'hFFFF_FFFF, sent_seq_next[s],
              $sformatf("session %0d SND_UNA after traffic", s));
  end
endtask

// RANDOM PLAIN AND SPECULATIVE MESSAGES

task automatic t_plain_spec_random();
  int n;
  if (!$value$plusargs("messages=%d", n)) n = 600;
  open_sessions(SESSIONS);
  for (int i = 0; i < n; i++) begin
    bit spec;
    int vmode, vparam;
    spec = $urandom % 2;
    case ($urandom % 4)
      0: begin
        vmode = VM_NOW;
        vparam = 0;
      end
      1: begin
        vmode = VM_FIXED;
        vparam = 48;
      end
      2: begin
        vmode = VM_FIXED;
        vparam = 10 + $urandom % 200;
      end
      default: begin
        vmode = VM_FIXED;
        vparam = $urandom % 40;
      end
    endcase
    send_msg($urandom % SESSIONS, spec, rand_length(), 10, ($urandom % 5) != 0, vmode, vparam);
    if ($urandom % 16 == 0) venue_reports(1, 300);
    while (msgs.size() - sts_idx > 40) @(posedge clk);
  end
endtask

// MESSAGE LENGTHS

// Lengths 1 to 512 with the beat boundaries, then lengths that break the stated length or
// the tkeep rule, each refused with LENGTH, and a good message right behind each.
task automatic t_lengths();
  int lengths[$];
  open_sessions(SESSIONS);
  lengths = '{1, 2, 7, 8, 9, 15, 16, 17, 63, 64, 65, 255, 256, 257, 504, 505, 510, 511, 512};
  foreach (lengths[i]) begin
    send_msg(i % SESSIONS, 0, lengths[i], 0);
    send_msg((i + 3) % SESSIONS, 1, lengths[i], 20, 1, VM_NOW, 0);
  end
  for (int i = 0; i < 200; i++) send_msg($urandom % SESSIONS, $urandom % 2, 1 + $urandom % 512, 15);
  wait_records();
  foreach (msgs[i]) check_outcome(msgs[i], OE_OUT_SENT, "lengths");

  for (int i = 0; i < 70; i++) begin
    oe_msg m;
    int length, s;
    s = $urandom % SESSIONS;
    length = 1 + $urandom % 512;
    m = new_msg(s, $urandom % 2, length);
    case (i % 7)
      0: m.stated = 0;
      1: m.stated = 513 + $urandom % 511;
      2: m.stated = length + 1 + $urandom % 8;
      3: m.stated = (length > 1) ? length - 1 - $urandom % ((length > 8) ? 8 : length - 1) : 2;
      default: ;
    endcase
    build_beats(m, 10);
    if (i % 7 == 4 && m.beat_data.size() > 1) begin
      m.beat_keep[0] = 8'h7F;
      m.bad_keep = 1;
    end
    if (i % 7 == 5) begin
      m.beat_keep[m.beat_keep.size()-1] = 8'h02 | m.beat_keep[m.beat_keep.size()-1] << 2;
      m.bad_keep = 1;
    end

    // a last beat with no byte
    if (i % 7 == 6) begin
      m.beat_last[m.beat_last.size()-1] = 0;
      m.beat_data.push_back($urandom);
      m.beat_keep.push_back(0);
      m.beat_last.push_back(1);
      m.beat_gap.push_back(0);
      m.bad_keep = 1;
    end
    if (!m.length_bad()) m.stated = 0;
    send(m);
    if (m.spec) give_verdict(m, 1, VM_FIXED, 30);
    send_msg(s, $urandom % 2, 1 + $urandom % 512, 0, 1, VM_FIXED, 20);
  end
endtask

// WINDOW LIMITS

// Session 3's venue announces an MSS of 100; session 4 has an in-flight cap of 300 with a
// venue that acknowledges late; session 5's venue keeps a window of 400 bytes.
task automatic t_window();
  oe_msg m;
  venue_mss[3] = 100;
  venue_window[5] = 400;
  sess_inflight[4] = 300;
  open_sessions(SESSIONS);

  // peer MSS
  for (int i = 0; i < 20; i++) begin
    int length;
    length = (i % 2) ? 101 + $urandom % 400 : 1 + $urandom % 100;
    m = new_msg(3, i % 4 == 1, length);
    build_beats(m);
    send(m);
    if (m.spec) give_verdict(m, 1, VM_NOW, 0);
    check_outcome(m, (i % 2) ? OE_OUT_WINDOW : OE_OUT_SENT, "peer MSS");
  end

  // in-flight cap
  sptr_oe_v_set_ack_delay(4, 3000);
  m = new_msg(4, 0, 200);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, "in-flight cap, first message");
  for (int i = 0; i < 5; i++) begin
    m = new_msg(4, 0, 101 + $urandom % 200);
    build_beats(m);
    send(m);
    check_outcome(m, OE_OUT_WINDOW, "in-flight cap");
  end
  m = new_msg(4, 0, 100);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, "in-flight cap, message that fits");
  wait_quiet();
  m = new_msg(4, 0, 300);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, "in-flight cap after the ACK");
  sptr_oe_v_set_ack_delay(4, 0);

  // peer window: the venue keeps its window at 400 bytes and acknowledges late
  sptr_oe_v_set_ack_delay(5, 3000);
  m = new_msg(5, 0, 300);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, "peer window, first message");
  m = new_msg(5, 1, 300);
  build_beats(m);
  send(m);
  give_verdict(m, 1, VM_NOW, 0);
  check_outcome(m, OE_OUT_WINDOW, "peer window");
  m = new_msg(5, 0, 100);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, "peer window, message that fits");
  wait_quiet();
  m = new_msg(5, 0, 401 + $urandom % 112);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_WINDOW, "peer window, message longer than the window");
  m = new_msg(5, 0, 400);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, "peer window after the ACK");
  sptr_oe_v_set_ack_delay(5, 0);

  // everything at random around the limits
  for (int i = 0; i < 200; i++) send_msg(3 + $urandom % 3, $urandom % 2, rand_length(), 5, 1, VM_NOW, 0);
endtask

// VENUE REPORTS BETWEEN ORDERS

task automatic t_reports();
  open_sessions(SESSIONS);
  for (int i = 0; i < 600; i++) begin
    send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, 1, VM_FIXED, 20);
    if ($urandom % 3 == 0) venue_reports(1, 1460);
    if ($urandom % 64 == 0) sptr_oe_v_set_ack_delay($urandom % SESSIONS, $urandom % 2000);
    while (msgs.size() - sts_idx > 30) @(posedge clk);
  end
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_send(s, 3000, cyc);
endtask

// MAC ERRORS ON RECEIVE

// Venue frames that end with the MAC's error flag are dropped whole; the venue retransmits
// them and m_rx still carries each session's stream once, in order.
task automatic t_rx_mac_error();
  int errors;
  space_check = 0;  // receive drops hide which venue ACKs the engine took
  open_sessions(SESSIONS);
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_set_rto(s, 3000, 24000);
  errors = 0;
  for (int i = 0; i < 400; i++) begin
    send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, 1, VM_FIXED, 20);
    if ($urandom % 2 == 0) venue_reports(1, 1460);
    if ($urandom % 8 == 0) begin
      sptr_oe_v_rx_error_next($urandom % SESSIONS);
      errors++;
    end
    while (msgs.size() - sts_idx > 30) @(posedge clk);
  end
  $display("MAC errors: %0d frames marked, %0d frames with the error flag driven", errors,
           rxd_error_frames);
  if (rxd_error_frames == 0) tb_fail("MAC errors: no frame carried the error flag");
endtask

// BACKPRESSURE ON THE STATUS AND RECEIVE PORTS

// Hold-offs short enough that the receive buffer never runs out of room.
task automatic t_backpressure();
  space_check = 0;  // receive drops hide which venue ACKs the engine took
  open_sessions(SESSIONS);
  sts_mode = BP_RANDOM;
  sts_pct  = 50;
  rx_mode  = BP_RANDOM;
  rx_pct   = 60;
  for (int i = 0; i < 800; i++) begin
    send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 5, ($urandom % 4) != 0,
             VM_FIXED, 10 + $urandom % 60);
    if ($urandom % 2 == 0) venue_reports(1, 1460);
    if (i % 100 == 50) begin
      sts_mode = BP_HOLD;
      rx_mode  = BP_HOLD;
      wait_cycles(400);
      sts_mode = BP_RANDOM;
      rx_mode  = BP_RANDOM;
    end
    while (msgs.size() - sts_idx > 60) @(posedge clk);
  end
  wait_records();
  sts_mode = BP_READY;
  rx_mode  = BP_READY;
endtask

// m_rx held off for 3,000 cycles at a time while the venues send reports: the receive buffer
// fills, later segments are dropped whole for room and the venues retransmit them.
task automatic t_rx_overflow();
  int unsigned d;
  space_check = 0;  // receive drops hide which venue ACKs the engine took
  open_sessions(SESSIONS);
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_set_rto(s, 2000, 16000);
  for (int round = 0; round < 3; round++) begin
    rx_mode = BP_HOLD;
    for (int i = 0; i < 60; i++) begin
      venue_reports(1, 1460);
      send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 5, 1, VM_FIXED, 20);
      wait_cycles(40);
    end
    wait_cycles(600);
    rx_mode = BP_RANDOM;
    rx_pct  = 30;
    wait_cycles(3000);
  end
  rx_mode = BP_READY;
  wait_quiet();
  reg_rd(OE_REG_CNT_DROP + 4 * OE_DROP_NO_ROOM, d);
  $display("receive overflow: %0d segments dropped for room", d);
  if (d == 0) tb_fail("receive overflow: no segment was dropped for room");
endtask

// RESET IN TRAFFIC

task automatic t_reset_mid();
  longint first;
  int unsigned d;
  bit [1:0] resp;
  longint c;
  open_sessions(SESSIONS);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 150; i++) begin
      send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, 1, VM_FIXED, 40);
      if (i % 4 == 0) venue_reports(1, 1460);
    end
    wait_cycles(1500 + $urandom % 3000);
    $display("reset at cycle %0d with %0d messages resolved of %0d, frame on m_mac %0d", cyc,
             sts_idx, msgs.size(), mtx_in_frame);
    pulse_reset(3 + $urandom % 5, first);

    // an access in the first cycle after reset
    axil_read(OE_REG_ID, d, resp, c);
    if (d !== OE_ID_VALUE || resp !== 2'b00)
      tb_fail($sformatf("first read after reset: ID %h response %b", d, resp));
    $display("first read after reset: address accepted %0d cycles after the first cycle",
             c - first);
    // the engine leaves reset through a two-stage synchronizer
    if (c - first <= 2) cover_hit("c_register_first_cycle");
    else tb_fail($sformatf("first read after reset: offered in the first cycle, taken %0d cycles later",
                           c - first));
    reg_wr(OE_REG_SPEC_DELAY, 40);
    reg_check(OE_REG_SPEC_DELAY, 32'hFF, 40, "SPEC_DELAY written after reset");
    for (int s = 0; s < SESSIONS; s++)
      reg_check(sreg(s, OE_SR_STATE), 32'hF, OE_ST_CLOSED, $sformatf("session %0d after reset", s));
    open_sessions(SESSIONS);
  end
  for (int i = 0; i < 200; i++) send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, 1, VM_FIXED, 40);
endtask

// COUNTERS

// Outcome, pairing, per-session and drop counters against the records and frames seen, after
// mixed traffic with every outcome the first step of the engine produces.
task automatic t_counters();
  int unsigned d;
  int sent[16];
  open_sessions(SESSIONS - 1);
  for (int i = 0; i < 400; i++) begin
    oe_msg m;
    int s;
    s = $urandom % SESSIONS;
    m = new_msg(s, $urandom % 2, rand_length());
    if (i % 17 == 0) m.stated = 0;
    build_beats(m, 5);
    send(m);
    if (m.spec) give_verdict(m, $urandom % 3 != 0, (i % 3 == 0) ? VM_AFTER : VM_FIXED, 20,
                             $urandom % 10 == 0);
    if ($urandom % 4 == 0) venue_reports(1, 1460);
    while (msgs.size() - sts_idx > 20) @(posedge clk);
  end
  wait_quiet();
  for (int o = 0; o < OE_OUT_COUNT; o++)
    reg_check(OE_REG_CNT_OUTCOME + 4 * o, 32'hFFFF_FFFF, outcome_count[o],
              $sformatf("CNT_OUTCOME %s", outcome_name(o)));
  reg_check(OE_REG_CNT_PAIRING, 32'hFFFF_FFFF, outcome_count[OE_OUT_PAIRING], "CNT_PAIRING");
  for (int o = 0; o < OE_DROP_COUNT; o++) begin
    reg_rd(OE_REG_CNT_DROP + 4 * o, d);
    $display("counters: drop cause %0d counted %0d", o, d);
  end
  reg_check(OE_REG_CNT_DROP + 4 * OE_DROP_MAC_ERROR, 32'hFFFF_FFFF, 0, "CNT_DROP MAC_ERROR");
  reg_check(OE_REG_CNT_DROP + 4 * OE_DROP_NO_ROOM, 32'hFFFF_FFFF, 0, "CNT_DROP NO_ROOM");
  for (int s = 0; s < SESSIONS; s++) sent[s] = 0;
  foreach (msgs[i]) if (msgs[i].has_rec && msgs[i].outcome == OE_OUT_SENT) sent[msgs[i].session]++;
  for (int s = 0; s < SESSIONS; s++) begin
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_SENT, 32'hFFFF_FFFF, sent[s],
              $sformatf("session %0d messages sent", s));
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_RCVD, 32'hFFFF_FFFF, rx_session_frames[s],
              $sformatf("session %0d segments received", s));
  end
endtask

// TRANSMIT AND RECEIVE ENABLES

// With transmit disabled no frame starts, while messages are still taken; with receive
// disabled every frame that starts arriving is ignored, so none of its payload reaches m_rx.
task automatic t_enables();
  longint quiet_from, quiet_to;
  oe_msg held[$];
  space_check = 0;  // receive drops hide which venue ACKs the engine took
  open_sessions(SESSIONS);
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_set_rto(s, 3000, 12000);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 40; i++) send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 5, 1, VM_FIXED, 20);
    wait_records();
    wait_mac_idle();

    // transmit off
    reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_RX_EN);
    wait_mac_idle();
    quiet_from = cyc + 16;
    held.delete();
    for (int i = 0; i < 10; i++) begin
      oe_msg m;
      m = new_msg($urandom % SESSIONS, 0, rand_length());
      build_beats(m);
      send(m);
      held.push_back(m);
    end
    venue_reports(8, 400);
    wait_cycles(1500);
    if (mtx_first_offer > quiet_from || (m_mac_tvalid && !mtx_in_frame))
      tb_fail($sformatf("transmit disabled: a frame started at cycle %0d", mtx_first_offer));
    foreach (held[i])
      if (held[i].f_acc < 0) tb_fail($sformatf("transmit disabled: message %0d not taken", held[i].id));
    reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
    wait_records();
    foreach (held[i]) check_outcome(held[i], OE_OUT_SENT, "message held while transmit was disabled");

    // receive off
    wait_quiet();
    // The venues send only inside the window, and retransmit after it, because their
    // retransmission timeout is longer than the window.
    reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_TX_EN);
    wait_cycles(16);
    rx_ignore_expected = 1;
    quiet_from = cyc;
    venue_reports(16, 600);
    wait_cycles(1500);
    while (rxd_n != 0) @(posedge clk);
    rx_ignore_expected = 0;
    quiet_to = cyc;
    reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
    wait_quiet();
    $display("receive disabled from cycle %0d to %0d", quiet_from, quiet_to);
  end
endtask

task automatic run_basic(input string name, output bit found);
  found = 1;
  case (name)
    "open_all": t_open_all();
    "plain_spec_random": t_plain_spec_random();
    "lengths": t_lengths();
    "window": t_window();
    "reports": t_reports();
    "backpressure": t_backpressure();
    "rx_mac_error": t_rx_mac_error();
    "rx_overflow": t_rx_overflow();
    "counters": t_counters();
    "enables": t_enables();
    "reset_mid": t_reset_mid();
    default: found = 0;
  endcase
endtask
