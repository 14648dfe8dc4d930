// VERDICTS AROUND THE DEADLINE

// One speculative message at a time, its verdict placed at an offset from T, the cycle its
// frame's last beat is first offered. Offsets up to T - 2 are in time, T - 1 and later LATE.
task automatic t_deadline_sweep();
  int lengths[$];
  int rounds;
  open_sessions(SESSIONS);
  lengths = '{64, 65, 100, 200, 333, 512};
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  for (int round = 0; round < rounds; round++)
    for (int offset = -6; offset <= 2; offset++)
      foreach (lengths[l]) begin
        oe_msg m;
        m = new_msg((round * 7 + l) % SESSIONS, 1, lengths[l]);
        build_beats(m);
        send(m);
        give_verdict(m, (offset + l) % 3 != 0, VM_DEADLINE, offset);
        wait_record(m);
        wait_mac_idle($urandom % 20);
      end
  for (int offset = -6; offset <= 2; offset++)
    $display("deadline sweep: verdict at T%0s%0d: %0d in time, %0d LATE", offset < 0 ? "-" : "+",
             offset < 0 ? -offset : offset,
             vrd_dead_offsets.exists(offset) ? vrd_dead_offsets[offset] : 0,
             vrd_dead_late.exists(offset) ? vrd_dead_late[offset] : 0);
  for (int offset = -3; offset <= -1; offset++) begin
    longint in_time, late;
    in_time = vrd_dead_offsets.exists(offset) ? vrd_dead_offsets[offset] : 0;
    late = vrd_dead_late.exists(offset) ? vrd_dead_late[offset] : 0;
    if (in_time + late == 0) tb_fail($sformatf("deadline sweep: no verdict landed at T%0d", offset));
  end
endtask

// VERDICTS AT THE GATE'S LATENCY

// The gate answers 48 cycles after the message's first beat; with SPEC_DELAY 48 every verdict
// is in time, so no message may end LATE.
task automatic t_verdict48();
  open_sessions(SESSIONS);
  reg_wr(OE_REG_SPEC_DELAY, 48);
  for (int i = 0; i < 500; i++) begin
    oe_msg m;
    m = new_msg($urandom % SESSIONS, ($urandom % 8) != 0, rand_length());
    build_beats(m, 5);
    m.beat_gap[0] = $urandom % 48;
    send(m);
    if (m.spec) give_verdict(m, ($urandom % 5) != 0, VM_FIXED, 48);
    while (msgs.size() - sts_idx > 12) @(posedge clk);
  end
  wait_records();
  if (outcome_count[OE_OUT_LATE] != 0)
    tb_fail($sformatf("verdicts at latency 48 with SPEC_DELAY 48: %0d messages LATE",
                      outcome_count[OE_OUT_LATE]));
endtask

// E1: STATUS PORT HELD OFF WITH VERDICTS RUNNING AHEAD

// Records wait, the launch queue fills and s_app_tready falls, while the verdict source goes
// on answering messages that the engine has not yet taken.
task automatic t_e1_sts_held();
  int ahead, tready_low;
  open_sessions(SESSIONS);
  tready_low = 0;
  for (int round = 0; round < 4; round++) begin
    sts_mode = BP_HOLD;
    for (int i = 0; i < 80; i++) begin
      bit spec;
      spec = ($urandom % 6) != 0;
      send_msg($urandom % SESSIONS, spec, 1 + $urandom % 200, 0, ($urandom % 3) != 0,
               (i % 2) ? VM_NOW : VM_FIXED, (i % 2) ? 0 : 48);
    end
    wait_cycles(3000);
    if (s_app_tready === 1'b0 && s_app_tvalid) tready_low++;
    $display("status held: %0d records waiting, %0d messages taken, %0d verdicts accepted, s_app_tready %b",
             acc_idx - sts_idx, acc_idx, vrd_acc_cyc.size(), s_app_tready);
    sts_mode = BP_RANDOM;
    sts_pct  = 30;
    wait_records();
  end
  sts_mode = BP_READY;

  // the scenario itself: verdicts accepted before their message
  ahead = 0;
  foreach (msgs[i])
    if (msgs[i].spec && msgs[i].spec_index < vrd_acc_cyc.size() &&
        vrd_acc_cyc[msgs[i].spec_index] < msgs[i].f_acc)
      ahead++;
  $display("status held: %0d verdicts accepted before their message, s_app_tready low at %0d of 4 hold-offs",
           ahead, tready_low);
  if (ahead == 0) tb_fail("status held: no verdict ran ahead of its message");
endtask

// E1: LATE VERDICTS ARRIVING AFTER THEIR MESSAGE

task automatic t_e1_late_after();
  open_sessions(SESSIONS);
  for (int i = 0; i < 300; i++) begin
    oe_msg m;
    m = new_msg($urandom % SESSIONS, ($urandom % 8) != 0, rand_length());
    build_beats(m, 5);
    send(m);
    if (m.spec)
      case ($urandom % 4)
        0: give_verdict(m, 1, VM_AFTER, $urandom % 300);
        1: give_verdict(m, $urandom % 2, VM_NOW, 0);
        2: give_verdict(m, 1, VM_FIXED, 10);
        default: give_verdict(m, $urandom % 2, VM_AFTER, 0);
      endcase
    if ($urandom % 3 == 0) wait_record(m);
    while (msgs.size() - sts_idx > 8) @(posedge clk);
  end
  wait_records();
  if (outcome_count[OE_OUT_LATE] == 0) tb_fail("late verdicts: no message ended LATE");
  if (sptr_oe_m_owed() != 0) tb_fail($sformatf("model owes %0d verdicts at the end", sptr_oe_m_owed()));
endtask

// E1: REFUSED SPECULATIVE MESSAGES

function automatic int session_except(int a, int b);
  int s;
  do s = $urandom % SESSIONS; while (s == a || s == b);
  return s;
endfunction

// The last session stays closed (STATE), lengths break the rules (LENGTH), and session 6's
// venue acknowledges late so its send buffer and descriptors run out (SPACE). Every refused
// speculative message still takes its verdict.
task automatic t_e1_refused_spec();
  open_sessions(SESSIONS - 1);
  sptr_oe_v_set_ack_delay(6, 4000);
  for (int i = 0; i < 400; i++) begin
    oe_msg m;
    int kind;
    kind = $urandom % 5;
    case (kind)
      0: m = new_msg(SESSIONS - 1, 1, 1 + $urandom % 512);
      1: begin
        m = new_msg(session_except(6, SESSIONS - 1), 1, 1 + $urandom % 512);
        m.stated = (m.stated + 1 + $urandom % 20) % 1024;
        if (m.stated == m.payload.size() || m.stated == 0) m.stated = 600;
      end
      2: m = new_msg(6, 1, ($urandom % 2) ? 1 + $urandom % 8 : 400 + $urandom % 113);
      default: m = new_msg(session_except(6, SESSIONS - 1), ($urandom % 4) != 0, rand_length());
    endcase
    build_beats(m, 5);
    send(m);
    if (m.spec)
      case ($urandom % 3)
        0: give_verdict(m, $urandom % 2, VM_NOW, 0);
        1: give_verdict(m, ($urandom % 4) != 0, VM_FIXED, 20 + $urandom % 40);
        default: give_verdict(m, 1, VM_AFTER, $urandom % 50);
      endcase
    while (msgs.size() - sts_idx > 20) @(posedge clk);
  end
  wait_records();
  if (outcome_count[OE_OUT_STATE] == 0 || outcome_count[OE_OUT_LENGTH] == 0 ||
      outcome_count[OE_OUT_SPACE] == 0)
    tb_fail($sformatf("refused speculative messages: STATE %0d, LENGTH %0d, SPACE %0d, each must occur",
                      outcome_count[OE_OUT_STATE], outcome_count[OE_OUT_LENGTH],
                      outcome_count[OE_OUT_SPACE]));
  sptr_oe_v_set_ack_delay(6, 0);
endtask

// E1: TAG MISMATCH

task automatic t_e1_tag_mismatch();
  int unsigned d;
  int pairing_events, n_pairing;
  open_sessions(SESSIONS);
  for (int i = 0; i < 200; i++) begin
    oe_msg m;
    bit wrong;
    m = new_msg($urandom % SESSIONS, 1, rand_length());
    build_beats(m, 5);
    send(m);
    wrong = ($urandom % 4) == 0;
    give_verdict(m, $urandom % 2, (i % 2) ? VM_NOW : VM_FIXED, (i % 2) ? 0 : 20, wrong);
    if (i % 3 == 0) send_msg($urandom % SESSIONS, 0, rand_length());
    while (msgs.size() - sts_idx > 10) @(posedge clk);
  end
  wait_records();
  n_pairing = outcome_count[OE_OUT_PAIRING];
  if (n_pairing == 0) tb_fail("tag mismatch: no PAIRING record");

  // every mismatch raises PAIRING with its session; the FIFO holds 16
  pairing_events = 0;
  for (int i = 0; i < 40; i++) begin
    reg_rd(OE_REG_EVENT, d);
    if (!d[OE_EVW_VALID]) break;
    if (d[3:0] == OE_EV_PAIRING) pairing_events++;
    else tb_fail($sformatf("tag mismatch: event %h", d));
  end
  if (pairing_events != ((n_pairing < 16) ? n_pairing : 16))
    tb_fail($sformatf("tag mismatch: %0d PAIRING events read, %0d PAIRING records", pairing_events,
                      n_pairing));
  $display("tag mismatch: %0d PAIRING records, %0d events read", n_pairing, pairing_events);
endtask

// E2: DEAD DESCRIPTORS ARE RECLAIMED

// Session 5 takes a long run of dropped and LATE messages, several times its descriptors and
// buffer, then plain messages that must all be SENT.
task automatic t_e2_dead_run();
  oe_msg plain[$];
  open_sessions(SESSIONS);
  for (int i = 0; i < 300; i++) begin
    oe_msg m;
    m = new_msg(5, 1, ($urandom % 2) ? 1 + $urandom % 16 : 256 + $urandom % 257);
    build_beats(m);
    send(m);
    if ((i / 50) % 2 == 0) give_verdict(m, 0, VM_NOW, 0);
    else give_verdict(m, 1, VM_AFTER, 0);
    while (msgs.size() - sts_idx > 16) @(posedge clk);
  end
  wait_records();
  if (outcome_count[OE_OUT_SENT] != 0)
    tb_fail($sformatf("dead run: %0d messages SENT", outcome_count[OE_OUT_SENT]));
  wait_quiet();
  for (int i = 0; i < 100; i++) begin
    oe_msg m;
    m = new_msg(5, 0, rand_length());
    build_beats(m);
    send(m);
    plain.push_back(m);
    while (msgs.size() - sts_idx > 4) @(posedge clk);
  end
  foreach (plain[i]) check_outcome(plain[i], OE_OUT_SENT, "plain message after the dead run");
endtask

// E2: HIGH DROP RATE ON EVERY SESSION

task automatic t_e2_drop_random();
  oe_msg plain[$];
  open_sessions(SESSIONS);
  for (int i = 0; i < 1500; i++) begin
    int r;
    r = $urandom % 10;
    if (r < 6) send_msg($urandom % SESSIONS, 1, rand_length(), 5, 0, (r < 3) ? VM_NOW : VM_FIXED, 30);
    else if (r < 8) send_msg($urandom % SESSIONS, 1, rand_length(), 5, 1, VM_AFTER, 0);
    else send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 5, 1, VM_FIXED, 10);
    while (msgs.size() - sts_idx > 30) @(posedge clk);
  end
  wait_quiet();
  for (int i = 0; i < 64; i++) begin
    oe_msg m;
    m = new_msg(i % SESSIONS, 0, rand_length());
    build_beats(m);
    send(m);
    plain.push_back(m);
  end
  foreach (plain[i]) check_outcome(plain[i], OE_OUT_SENT, "plain message after the drops");
endtask

task automatic run_verdict(input string name, output bit found);
  found = 1;
  case (name)
    "deadline_sweep": t_deadline_sweep();
    "verdict48": t_verdict48();
    "e1_sts_held": t_e1_sts_held();
    "e1_late_after": t_e1_late_after();
    "e1_refused_spec": t_e1_refused_spec();
    "e1_tag_mismatch": t_e1_tag_mismatch();
    "e2_dead_run": t_e2_dead_run();
    "e2_drop_random": t_e2_drop_random();
    default: found = 0;
  endcase
endtask
