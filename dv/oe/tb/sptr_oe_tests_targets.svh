// PLAIN LATENCY

// A plain 64-byte message with the MAC idle and ready and nothing ahead of it: its first frame
// beat is offered exactly 4 cycles after its last beat, for every message.
task automatic t_latency_plain();
  open_sessions(SESSIONS);
  for (int i = 0; i < 200; i++) begin
    oe_msg m;
    m = new_msg($urandom % SESSIONS, 0, 64);
    build_beats(m, (i % 2) ? 20 : 0);
    m.measure_plain = 1;
    send(m);
    wait_record(m);
    wait_mac_idle($urandom % 32);
  end
endtask

// E3: SPECULATIVE LAUNCH WITH ACKS AROUND IT

// Other sessions take venue data all the time and owe ACKs due a few cycles apart, so control
// frames are waiting around every launch cycle. The speculative message must still leave
// exactly SPEC_DELAY cycles after its first beat.
task automatic t_spec_launch();
  int delay;
  open_sessions(SESSIONS);
  if (!$value$plusargs("spec_delay=%d", delay)) delay = 40;
  reg_wr(OE_REG_SPEC_DELAY, delay);
  reg_wr(OE_REG_ACK_DELAY, 16 + $urandom % 16);
  for (int i = 0; i < 200; i++) begin
    oe_msg m;
    int s, max_length;
    s = $urandom % SESSIONS;

    // complete by its launch cycle: E + 4 <= F + SPEC_DELAY
    max_length = 8 * (delay - OE_PLAIN_LAT + 1);
    if (max_length > 512) max_length = 512;
    m = new_msg(s, 1, 1 + $urandom % max_length);
    build_beats(m);
    m.measure_spec = 1;
    for (int k = 0; k < 4; k++) begin
      int other;
      other = (s + 1 + $urandom % (SESSIONS - 1)) % SESSIONS;
      sptr_oe_v_send(other, 1 + $urandom % 200, cyc);
    end
    wait_cycles($urandom % 40);
    send(m);
    // The verdict comes after the launch cycle, still in time, so that the message leaves
    // speculatively and not as a plain message.
    give_verdict(m, ($urandom % 4) != 0, VM_FIXED, delay + 1 + $urandom % 4);
    wait_record(m);
    wait_mac_idle();
  end
  $display("speculative launch: %0d pure ACK frames beside %0d messages", sum_ack_frames(), msgs.size());
endtask

function automatic int sum_ack_frames();
  int n;
  n = 0;
  for (int s = 0; s < SESSIONS; s++) n += ack_frames[s];
  return n;
endfunction

// E4: A SPECULATIVE HEAD SHORT OF ITS PAYLOAD BLOCKS NOTHING

// Session 0's speculative 512-byte message stalls after 10 beats for 3000 cycles, while every
// other session receives venue data and owes an ACK. Each of them must get its pure ACK out
// during the stall. Then a 512-byte message arrives at full rate with SPEC_DELAY 31 while
// ACKs are owed.
task automatic t_e4_stall();
  int ack_before[16];
  oe_msg m;
  longint stall_end;
  open_sessions(SESSIONS);
  reg_wr(OE_REG_SPEC_DELAY, 31);
  reg_wr(OE_REG_ACK_DELAY, 32);
  for (int round = 0; round < 3; round++) begin
    wait_quiet();
    for (int s = 0; s < SESSIONS; s++) ack_before[s] = ack_frames[s];
    m = new_msg(0, 1, 512);
    build_beats(m, 0, 10, 3000);
    send(m);
    give_verdict(m, 1, VM_FIXED, 48);
    wait_cycles(100);
    for (int s = 1; s < SESSIONS; s++) sptr_oe_v_send(s, 1 + $urandom % 600, cyc);
    stall_end = cyc + 2600;
    while (cyc < stall_end) @(posedge clk);
    if (m.complete) tb_fail("stall: the message completed before the end of its stall");
    for (int s = 1; s < SESSIONS; s++)
      if (ack_frames[s] == ack_before[s])
        tb_fail($sformatf("stall: session %0d sent no pure ACK during session 0's stall", s));
    wait_record(m);
  end

  // a long speculative message at full rate, ACKs owed meanwhile
  for (int i = 0; i < 20; i++) begin
    for (int s = 1; s < SESSIONS; s++) ack_before[s] = ack_frames[s];
    for (int s = 1; s < SESSIONS; s++) sptr_oe_v_send(s, 1 + $urandom % 100, cyc);
    wait_cycles(20);
    m = new_msg(0, 1, 512);
    build_beats(m);
    send(m);
    give_verdict(m, 1, VM_FIXED, 48);
    wait_record(m);
    wait_quiet();
  end
endtask

// BACK TO BACK

// Plain messages queued faster than the MAC takes them: whenever the MAC takes the last beat
// of a frame while a message is free to leave, the next first beat is offered in the next
// cycle.
task automatic t_b2b();
  open_sessions(SESSIONS);
  b2b_check = 1;
  for (int i = 0; i < 1000; i++) begin
    send_msg($urandom % SESSIONS, 0, rand_length());
    while (msgs.size() - sts_idx > 40) @(posedge clk);
  end
  wait_records();
endtask

// RECEIVE THROUGHPUT

// The venue sends 6-byte segments on every session, so every frame on s_mac is a minimum
// frame, driven back to back at one beat per cycle, while plain messages keep the
// transmit side at the MAC's rate. No segment may be dropped.
task automatic t_rx_throughput();
  int per_session, packets, retransmits, target;
  longint busy_start, cyc_start;
  open_sessions(SESSIONS);
  if (!$value$plusargs("frames=%d", target)) target = 10000;
  per_session = (target + SESSIONS * 40) / SESSIONS;
  b2b_check = 1;
  for (int s = 0; s < SESSIONS; s++) begin
    sptr_oe_v_set_segment_max(s, 6);
    sptr_oe_v_set_segment_min(s, 6);
  end
  rxd_run_max = 0;
  busy_start = mtx_busy_cycles;
  cyc_start = cyc;
  for (int s = 0; s < SESSIONS; s++) sptr_oe_v_send(s, 6 * per_session, cyc);
  while (rxd_data_frames < target + SESSIONS * 20 && rst_n) begin
    send_msg($urandom % SESSIONS, 0, 64 + $urandom % 449);
    while (msgs.size() - sts_idx > 40) @(posedge clk);
  end
  $display("receive throughput: transmit wire busy %0d of %0d cycles while the frames came in",
           mtx_busy_cycles - busy_start, cyc - cyc_start);
  wait_records();
  wait_quiet();
  packets = 0;
  retransmits = 0;
  for (int s = 0; s < SESSIONS; s++) begin
    packets += rx_packets[s];
    retransmits += sptr_oe_v_count(s, VC_RETRANSMITS);
  end
  $display("target receive throughput: %0d frames back to back at one beat per cycle (at least %0d required), %0d segments with payload, %0d packets on m_rx, %0d venue retransmissions: %s",
           rxd_run_max, target, rxd_data_frames, packets, retransmits,
           (rxd_run_max >= target && packets == rxd_data_frames && retransmits == 0) ? "met" : "MISSED");
  if (rxd_run_max >= target) cover_hit("c_receive_run_target");
  if (rxd_run_max < target)
    tb_fail($sformatf("receive throughput: longest back-to-back run %0d frames", rxd_run_max));
  if (packets != rxd_data_frames || retransmits != 0)
    tb_fail($sformatf("receive throughput: %0d segments gave %0d packets, %0d retransmissions",
                      rxd_data_frames, packets, retransmits));
endtask

task automatic run_targets(input string name, output bit found);
  found = 1;
  case (name)
    "latency_plain": t_latency_plain();
    "spec_launch": t_spec_launch();
    "e4_stall": t_e4_stall();
    "b2b": t_b2b();
    "rx_throughput": t_rx_throughput();
    default: found = 0;
  endcase
endtask
