// PRELOADS OF DUT STATE

// 2^32 records or ticks cannot be simulated, so the counters and the tick counter are
// preloaded by a force of a few time steps in the middle of a cycle. A released variable keeps
// the forced value until the design next assigns it, so counting resumes from the preload.
// The coverage build cannot release a variable that the design assigns, so under Verilator
// the same value is written by a nonblocking assignment in the same time step instead.
logic [RSN_COUNT*32-1:0] preload_counters_value;
logic [TICK_W-1:0] preload_tick_value;

task automatic preload_counter(int code, int unsigned value);
  wait_quiet();
  wait_cycles(4);
  tally[code] = value;
  for (int r = 0; r < RSN_COUNT; r++) preload_counters_value[32*r+:32] = tally[r];
  @(posedge clk);
  #1;
`ifdef GATE_NETLIST
  $fatal(1, "a netlist has no counter register to preload");
`elsif VERILATOR
  `SPTR_DUT.u_core.u_csr.counters <= preload_counters_value;
`else
  force `SPTR_DUT.u_core.u_csr.counters = preload_counters_value;
  #2;
  release `SPTR_DUT.u_core.u_csr.counters;
`endif
endtask

// The checker's one-step assertion on the tick is held off across the jump.
task automatic preload_tick(longint unsigned value);
  @(posedge clk);
  #1;
`ifdef GATE_NETLIST
  $fatal(1, "a netlist has no tick register to preload");
`else
  $assertkill(0, `SPTR_DUT.u_core.u_csr.u_csr_checker.a_tick_steps);
  preload_tick_value = value[TICK_W-1:0];
  m_tick = value;
`endif
`ifdef GATE_NETLIST
`elsif VERILATOR
  `SPTR_DUT.u_core.u_csr.csr_tick <= preload_tick_value;
`else
  force `SPTR_DUT.u_core.u_csr.csr_tick = preload_tick_value;
  #2;
  release `SPTR_DUT.u_core.u_csr.csr_tick;
`endif
  @(posedge clk);
  #1;
`ifndef GATE_NETLIST
  $asserton(0, `SPTR_DUT.u_core.u_csr.u_csr_checker.a_tick_steps);
`endif
endtask

// Messages since a given input index whose record has a given reason
function automatic int reasons_since(int first_id, int reason, int acct);
  int n;
  n = 0;
  foreach (hist_q[i])
    if (hist_q[i].id >= first_id && hist_q[i].reason == reason &&
        (acct < 0 || msg_acct(hist_q[i]) == acct))
      n++;
  return n;
endfunction

// COUNTER WRAP

task automatic t_counter_wrap();
  int unsigned w[11];
  int first;
  int wrapped[7];
  wrapped = '{RSN_PASS, RSN_FRAMING, RSN_CRC, RSN_SEQUENCE, RSN_KILL_GLOBAL, RSN_PARITY, RSN_RATE};
  setup_basic();
  for (int i = 0; i < 4; i++) send(order_ok(i, i));
  send(runt(3));
  wait_quiet();
  check_counters();

  // passes one at a time across the wrap
  preload_counter(RSN_PASS, 32'hFFFF_FFFD);
  reg_check(REG_COUNT, 32'hFFFF_FFFF, 32'hFFFF_FFFD, "COUNT 0 after the preload");
  for (int i = 0; i < 4; i++) begin
    send(order_ok(1 + i % 3, 2));
    wait_quiet();
    reg_check(REG_COUNT, 32'hFFFF_FFFF, tally[RSN_PASS], "COUNT 0 across the wrap");
  end
  if (tally[RSN_PASS] != 1) begin
    $error("testbench: four passes left counter 0 at %h, not 1", tally[RSN_PASS]);
    n_err++;
  end

  // one FRAMING record in every cycle across the wrap
  preload_counter(RSN_FRAMING, 32'hFFFF_FFF9);
  for (int i = 0; i < 12; i++) send(runt(1));
  wait_quiet();
  reg_check(REG_COUNT + 4 * RSN_FRAMING, 32'hFFFF_FFFF, 32'h0000_0005, "COUNT 1 after 12 runts");

  // a counter at the top that never advances in the Gate build keeps its value
  preload_counter(RSN_NO_HANDLE, 32'hFFFF_FFFF);

  // every other counter near the top, then mixed traffic: RATE from an account with no
  // refill, PARITY from a corrupt account entry, KILL_GLOBAL from the global kill
  commit_acc(5, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 0, 1);
  reg_wr(REG_INJECT, 32'h02);
  w_acc(w, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
        64'd100_000_000_000_000, 4, 1000);
  commit(1, 6, w);
  wait_quiet();
  for (int r = 0; r < RSN_COUNT - 1; r++) preload_counter(r, 32'hFFFF_FFFF - r % 3);
  check_counters();
  first = n_in_msgs;
  for (int i = 0; i < 240; i++) begin
    sptr_msg m;
    while (drv_q.size() > 3) @(posedge clk);
    case (i % 8)
      0: send(rand_bad());
      1: send(order_ok(5, i % n_def_ins));
      2: send(order_ok(6, i % n_def_ins));
      3: send(runt(1 + $urandom % 7));
      4: begin
        m = order_ok(i % n_def_acc, 1);
        if (i % 16 == 4) m.data[7][40] ^= 1'b1;
        else begin
          m.data[0][63:32] = 1;
          fix_crc(m);
        end
        send(m);
      end
      default: send(rand_order());
    endcase
    if (i == 200) begin
      wait_quiet();
      reg_wr(REG_CONTROL, 1);
      for (int k = 0; k < 4; k++) send(order_ok(k, k));
      wait_quiet();
      reg_wr(REG_CONTROL, 0);
    end
  end
  wait_quiet();

  // the reasons generated on purpose have all wrapped
  foreach (wrapped[i])
    if (tally[wrapped[i]] > 1000 || tally[wrapped[i]] < 0) begin
      $error("testbench: counter %0d at %h has not wrapped", wrapped[i], tally[wrapped[i]]);
      n_err++;
    end
  check_counters();

  // reset clears every counter, including one just past the wrap
  tb_reset();
  check_counters();
  setup_basic();
  send(order_ok(1, 1));
  wait_quiet();
  check_counters();
  check_exposure();
endtask

// TICK COUNTER ABOVE 2^32

localparam longint unsigned TICK_CARRY = 64'h0000_0001_0000_0000;
localparam longint unsigned TICK_WRAP = 64'h0001_0000_0000_0000;

bit [15:0] tick_latch;  // TICK_HI as the last TICK_LO read left it

task automatic tick_lo_read(bit [11:0] addr, output longint c);
  bit [31:0] d;
  bit [1:0] resp;
  longint want;
  axil_read(addr, d, resp, c);
  want = tick_at(c);
  if (resp !== RESP_OKAY || want < 0 || d !== want[31:0]) begin
    $error("TICK_LO at %03h: %h response %b in cycle %0d, mirror %h", addr, d, resp, c, want);
    n_err++;
  end
  tick_latch = want[47:32];
endtask

task automatic tick_hi_read(bit [11:0] addr, string what);
  bit [31:0] d;
  bit [1:0] resp;
  longint c;
  axil_read(addr, d, resp, c);
  if (resp !== RESP_OKAY || d[15:0] !== tick_latch) begin
    $error("%s: TICK_HI at %03h reads %h response %b, latched %h (tick now %h)", what, addr, d,
           resp, tick_latch, tick_at(c));
    n_err++;
  end
endtask

// TICK_LO and TICK_HI read back to back from a preload just under a carry, for a range of
// distances, so the carry falls before, between and after the two reads
task automatic tick_pairs(longint unsigned edge_value, string what);
  longint c_lo;
  int straddled;
  straddled = 0;
  for (int off = 1; off <= 14; off++) begin
    preload_tick(edge_value - off);
    tick_lo_read(REG_TICK_LO, c_lo);
    if (tick_at(c_lo) < edge_value && m_tick >= edge_value) straddled++;
    tick_hi_read(REG_TICK_HI, what);
  end
  if (straddled == 0) begin
    $error("testbench: no %s read pair had the carry between TICK_LO and TICK_HI", what);
    n_err++;
  end
endtask

// Two orders of account 7 at one frozen tick: the first has the given reason, the second
// finds the bucket empty with nothing elapsed
task automatic frozen_pair(longint unsigned tick, int reason);
  int first;
  preload_tick(tick);
  first = n_in_msgs;
  send(order_ok(7, 1));
  send(order_ok(7, 1));
  wait_quiet();
  foreach (hist_q[i]) begin
    if (hist_q[i].id == first && hist_q[i].reason != reason ||
        hist_q[i].id == first + 1 && hist_q[i].reason != RSN_RATE) begin
      $error("testbench: bucket rules give reason %0d for message %0d at tick %h, model %0d",
             (hist_q[i].id == first) ? reason : RSN_RATE, hist_q[i].id, tick, hist_q[i].reason);
      n_err++;
    end
    if (hist_q[i].id >= first && hist_q[i].tick != tick) begin
      $error("testbench: message %0d took tick %h, frozen at %h", hist_q[i].id, hist_q[i].tick,
             tick);
      n_err++;
    end
  end
endtask

task automatic t_tick_wrap();
  longint c;
  int first, after_carry;
  setup_basic();
  tick_lo_read(REG_TICK_LO, c);

  // the latch is not touched by the counter, only by a TICK_LO read
  preload_tick(TICK_CARRY - 60);
  tick_hi_read(REG_TICK_HI, "after the preload");
  tick_lo_read(REG_TICK_LO, c);
  while (m_tick < TICK_CARRY + 8) @(posedge clk);
  tick_hi_read(REG_TICK_HI, "after the carry, latched before it");
  tick_lo_read(REG_TICK_LO, c);
  tick_hi_read(REG_TICK_HI, "after the carry");
  tick_check();
  tick_pairs(TICK_CARRY, "carry into bit 32");
  tick_pairs(TICK_CARRY << 8, "carry into bit 40");

  // the same at the top of the 48-bit counter
  preload_tick(TICK_WRAP - 50);
  tick_lo_read(REG_TICK_LO, c);
  if (tick_latch != 16'hFFFF) begin
    $error("testbench: preload under the 48-bit wrap not seen by the mirror");
    n_err++;
  end
  while (m_tick < TICK_WRAP + 8) @(posedge clk);
  tick_hi_read(REG_TICK_HI, "after the wrap, latched before it");
  tick_lo_read(REG_TICK_LO, c);
  tick_hi_read(REG_TICK_HI, "after the wrap");
  tick_check();
  tick_pairs(TICK_WRAP, "48-bit wrap");

  // a prescaled counter across the carry
  reg_wr(REG_PRESCALE, 7);
  for (int off = 1; off <= 3; off++) begin
    preload_tick(TICK_CARRY - off);
    for (int i = 0; i < 6; i++) begin
      tick_check();
      wait_cycles(3);
    end
  end

  // BUCKETS ACROSS THE CARRY INTO BIT 32
  // Account 5 takes one token a tick with a burst of one, with orders 9 cycles apart over
  // 16-cycle ticks, so every outcome depends on the exact tick edge. Account 6 is drained
  // just under the carry and stays idle across it.
  commit_acc(5, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 1);
  commit_acc(6, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 3);
  reg_wr(REG_PRESCALE, 15);
  wait_quiet();
  preload_tick(TICK_CARRY - 40);
  first = n_in_msgs;
  for (int i = 0; i < 10; i++) send(order_ok(6, 1));
  for (int i = 0; i < 96; i++) begin
    sptr_msg m;
    m = order_ok(5, 1);
    m.gap[0] = 1;
    send(m);
  end
  wait_quiet();
  if (m_tick < TICK_CARRY + 4) begin
    $error("testbench: orders ended at tick %h, before the carry", m_tick);
    n_err++;
  end
  after_carry = n_in_msgs;
  for (int i = 0; i < 5; i++) send(order_ok(6, 1));
  wait_quiet();
  $display("bucket across the carry: account 5 %0d passes %0d RATE, account 6 %0d passes %0d RATE",
           reasons_since(first, RSN_PASS, 5), reasons_since(first, RSN_RATE, 5),
           reasons_since(first, RSN_PASS, 6), reasons_since(first, RSN_RATE, 6));
  if (reasons_since(first, RSN_RATE, 6) == reasons_since(after_carry, RSN_RATE, 6) ||
      reasons_since(after_carry, RSN_PASS, 6) < 3) begin
    $error("testbench: account 6 was not drained before the carry and refilled after it");
    n_err++;
  end

  // FROZEN TICK
  // With PRESCALE at its top the tick does not advance within a test, so every order sees
  // exactly the preloaded tick. Account 7 takes one token a tick with a burst of one, so an
  // order passes only when its elapsed count is nonzero. The reasons follow from the bucket
  // rules alone: an elapsed count of exactly 2^32 or 2^16 ticks saturates, and a tick below
  // the last one refills nothing, as at the 48-bit wrap. The write-back at that lower tick
  // brings the bucket back in step.
  commit_acc(7, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 1);
  reg_wr(REG_PRESCALE, 32'hFFFF_FFFF);
  wait_quiet();
  frozen_pair(TICK_CARRY - 1, RSN_PASS);
  frozen_pair(TICK_CARRY, RSN_PASS);
  frozen_pair(2 * TICK_CARRY, RSN_PASS);
  frozen_pair(2 * TICK_CARRY + 65_536, RSN_PASS);
  frozen_pair(2 * TICK_CARRY + 65_535, RSN_RATE);
  frozen_pair(TICK_WRAP - 1, RSN_PASS);
  frozen_pair(0, RSN_RATE);
  frozen_pair(5, RSN_PASS);
  reg_wr(REG_PRESCALE, 0);
  wait_cycles(4);

  // BUCKETS ACROSS THE 48-BIT WRAP
  // The first order of an account after the wrap finds the tick below its last one and
  // refills nothing.
  commit_acc(4, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 2);
  reg_wr(REG_PRESCALE, 15);
  wait_quiet();
  preload_tick(TICK_WRAP - 30);
  first = n_in_msgs;
  for (int i = 0; i < 3; i++) send(order_ok(4, 1));
  for (int i = 0; i < 80; i++) begin
    sptr_msg m;
    m = order_ok(5, 1);
    m.gap[0] = 1;
    send(m);
  end
  wait_quiet();
  while (m_tick < TICK_WRAP + 6) @(posedge clk);
  for (int i = 0; i < 3; i++) send(order_ok(4, 1));
  wait_quiet();
  $display("bucket across the wrap: account 4 %0d passes %0d RATE, account 5 %0d passes %0d RATE",
           reasons_since(first, RSN_PASS, 4), reasons_since(first, RSN_RATE, 4),
           reasons_since(first, RSN_PASS, 5), reasons_since(first, RSN_RATE, 5));
  tick_check();
  reg_wr(REG_PRESCALE, 0);
  check_counters();
  check_exposure();
endtask

// UNALIGNED REGISTER ADDRESSES

function automatic bit [11:0] word_of(bit [11:0] addr);
  return {addr[11:2], 2'b00};
endfunction

// The write monitor mirrors an unaligned write at the word that contains it
task automatic ua_write(bit [11:0] addr, int unsigned data, bit [3:0] strb,
                        output sptr_action act);
  longint h;
  reg_write_strb(addr, data, strb, act, h);
endtask

task automatic ua_wr(bit [11:0] addr, int unsigned data);
  sptr_action act;
  ua_write(addr, data, 4'hF, act);
endtask

task automatic ua_rd(bit [11:0] addr, output int unsigned data);
  bit [31:0] d;
  bit [1:0] resp;
  longint c;
  axil_read(addr, d, resp, c);
  data = d;
  if (resp !== (addr_mapped(word_of(addr)) ? RESP_OKAY : RESP_DECERR) ||
      (!addr_mapped(word_of(addr)) && d !== 0)) begin
    $error("read of %03h: %h response %b", addr, d, resp);
    n_err++;
  end
endtask

task automatic ua_poll_clear(bit [11:0] addr, int bitpos, string what);
  int unsigned d;
  for (int i = 0; i < 100; i++) begin
    ua_rd(addr, d);
    if (!d[bitpos]) return;
  end
  $error("%s: bit %0d of %03h still set after 100 reads", what, bitpos, addr);
  n_err++;
endtask

task automatic ua_check(bit [11:0] addr, int unsigned mask, int unsigned expect_value,
                        string what);
  int unsigned d;
  ua_rd(addr, d);
  if ((d & mask) !== (expect_value & mask)) begin
    $error("%s: %03h reads %h, expected %h under mask %h", what, addr, d, expect_value, mask);
    n_err++;
  end
endtask

// Aligned read of a word, then the same word at its three unaligned addresses
task automatic ua_read_word(bit [11:0] word);
  int unsigned aligned;
  ua_rd(word, aligned);
  for (int off = 1; off < 4; off++)
    ua_check(word + off, 32'hFFFF_FFFF, aligned, "unaligned read");
endtask

task automatic t_reg_unaligned();
  bit [11:0] words[$];
  bit [11:0] unmapped[$];
  int unsigned v, old, mv;
  int perr;
  longint c;
  sptr_action act;
  int unsigned w[11];
  setup_basic();
  send(order_ok(1, 1));
  send(runt(2));
  wait_quiet();

  // READS OF EVERY KIND OF WORD
  words = '{REG_ID, REG_BUILD, REG_CONTROL, REG_STATUS, REG_PARITY, REG_INJECT, REG_BUSDATE,
            REG_SEQ_LAST, REG_PRESCALE, REG_INS_STAGE, REG_INS_STAGE + 24, REG_ACC_STAGE + 40,
            REG_ISS_STAGE + 8, REG_INS_CMD, REG_ACC_CMD, REG_ISS_CMD, REG_INS_RDBK + 24,
            REG_ACC_RDBK, REG_ISS_RDBK + 8, REG_XACC_CMD, REG_XACC_STATUS, REG_XACC_A_LO,
            REG_XACC_B_HI, REG_XACC_RA_LO, REG_XACC_RB_HI, REG_COUNT, REG_COUNT + 4 * RSN_FRAMING,
            REG_COUNT + 4 * (RSN_COUNT - 1)};
  unmapped = '{12'h02C, 12'h030, 12'h0FC, 12'h11C, 12'h16C, 12'h18C, 12'h1CC, 12'h21C, 12'h26C,
               12'h28C, 12'h308, 12'h30C, 12'h330, 12'h450, 12'hFFC};
  foreach (words[i]) ua_read_word(words[i]);
  foreach (unmapped[i]) ua_read_word(unmapped[i]);

  // tick: TICK_LO at an unaligned address latches TICK_HI
  for (int off = 1; off < 4; off++) begin
    tick_lo_read(REG_TICK_LO + off, c);
    tick_hi_read(REG_TICK_HI + (4 - off) % 4, "unaligned TICK_HI");
  end

  // WRITES TO READ-WRITE WORDS
  for (int off = 1; off < 4; off++) begin
    for (int k = 0; k < 7; k++) begin
      v = $urandom;
      ua_wr(REG_INS_STAGE + 4 * k + off, v);
      ua_check(REG_INS_STAGE + 4 * k + (off + 1) % 4, stage_field_mask(0, k), v,
               "INS_STAGE after an unaligned write");
      reg_check(REG_INS_STAGE + 4 * k, 32'hFFFF_FFFF, v & stage_field_mask(0, k),
                "INS_STAGE after an unaligned write");
    end
    v = $urandom;
    ua_wr(REG_ACC_STAGE + 40 + off, v);
    reg_check(REG_ACC_STAGE + 40, 32'hFFFF_FFFF, v & 32'hFFFF, "ACC_STAGE word 10");
    v = $urandom;
    ua_wr(REG_XACC_B_LO + off, v);
    reg_check(REG_XACC_B_LO, 32'hFFFF_FFFF, v, "XACC_B_LO after an unaligned write");
    v = $urandom;
    ua_wr(REG_SEQ_LAST + off, v);
    reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, v, "SEQ_LAST after an unaligned write");
    ua_wr(REG_CONTROL + off, off % 2);
    reg_check(REG_CONTROL, 32'h1, off % 2, "CONTROL after an unaligned write");
    ua_wr(REG_PRESCALE + off, 32'h100 * off + 3);
    reg_check(REG_PRESCALE, 32'hFFFF_FFFF, 32'h100 * off + 3, "PRESCALE after an unaligned write");

    // byte strobes pick the byte lanes whatever the low address bits say
    reg_rd(REG_BUSDATE, old);
    v = $urandom;
    ua_write(REG_BUSDATE + off, v, 4'b0001 << off, act);
    reg_check(REG_BUSDATE, 32'hFFFF_FFFF, merge_strb(old, v, 4'b0001 << off),
              "BUSDATE after an unaligned byte write");
    reg_rd(REG_BUSDATE, old);
    ua_write(REG_BUSDATE + off, ~v, 4'b0101, act);
    reg_check(REG_BUSDATE, 32'hFFFF_FFFF, merge_strb(old, ~v, 4'b0101),
              "BUSDATE after an unaligned two-byte write");
  end
  reg_wr(REG_PRESCALE, 0);
  wait_cycles(4);
  tick_calibrate();
  ua_wr(REG_BUSDATE + 3, dw(2026, 12, 21));
  ua_wr(REG_SEQ_LAST + 2, next_seq);
  ua_wr(REG_CONTROL + 1, 0);
  reg_check(REG_BUSDATE, 32'hFFFF_FFFF, dw(2026, 12, 21), "BUSDATE");

  // WRITES TO READ-ONLY AND UNMAPPED WORDS
  for (int off = 1; off < 4; off++) begin
    ua_wr(REG_ID + off, 32'h1234_5678);
    ua_wr(REG_STATUS + off, 32'hFFFF_FFFF);
    ua_wr(REG_TICK_LO + off, 32'hFFFF_FFFF);
    ua_wr(REG_TICK_HI + off, 32'hFFFF_FFFF);
    ua_wr(REG_INS_RDBK + off, 32'hFFFF_FFFF);
    ua_wr(REG_XACC_STATUS + off, 32'hFFFF_FFFF);
    ua_wr(REG_XACC_RA_LO + off, 32'hFFFF_FFFF);
    ua_wr(REG_COUNT + 4 * (RSN_COUNT - 1) + off, 32'hFFFF_FFFF);
    ua_wr(REG_COUNT + off, 32'hFFFF_FFFF);
    ua_wr(12'h030 + off, 32'hFFFF_FFFF);
    ua_wr(12'h11C + off, 32'hFFFF_FFFF);
    ua_wr(12'h1CC + off, 32'hFFFF_FFFF);
    ua_wr(12'h30C + off, 32'hFFFF_FFFF);
    ua_wr(12'h450 + off, 32'hFFFF_FFFF);
  end
  ua_read_word(REG_ID);
  reg_check(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID after unaligned writes");
  reg_check(REG_INS_STAGE + 24, stage_field_mask(0, 6), sh_stage[0][6],
            "INS_STAGE word 6 after a write beyond it");
  reg_check(REG_ISS_CMD, 32'h3, 32'h0, "ISS_CMD after a write beyond it");
  tick_check();

  // COMMANDS
  // instrument 9 staged and committed through unaligned addresses, with parity injected at
  // an unaligned INJECT address, then read back and priced
  w_ins(w, 1, 3, 2, 1, 2, 6_125_000, dw(2034, 8, 31), dw(2024, 2, 29), dw(2024, 5, 31),
        99_000_000, 800);
  for (int k = 0; k < 7; k++) ua_wr(REG_INS_STAGE + 4 * k + 1 + k % 3, w[k]);
  ua_wr(REG_INJECT + 2, 32'h01);
  ua_check(REG_INJECT + 3, 32'h3F, 32'h01, "INJECT");

  // a command with partial strobes at an unaligned address answers SLVERR and does nothing
  ua_write(REG_INS_CMD + 1, 9, 4'b0111, act);
  ua_check(REG_INS_CMD + 2, 32'h1, 32'h0, "INS_CMD after a partial write");
  ua_check(REG_INJECT + 1, 32'h3F, 32'h01, "INJECT after a refused command");
  ua_wr(REG_INS_CMD + 3, 9);
  ua_poll_clear(REG_INS_CMD + 1, 0, "unaligned commit");
  ua_check(REG_INJECT + 1, 32'h3F, 32'h00, "INJECT after an unaligned commit");
  clear_parity_reg();
  send(order(2, 9, 0, 99_500_000, 250_000, settle_day(3)));
  wait_quiet();
  ua_check(REG_PARITY + 1, 32'hFFFF_00F1, 32'h0009_0001, "PARITY after the corrupt instrument");
  ua_check(REG_STATUS + 2, 32'h2, 32'h2, "STATUS parity bit");
  ua_write(REG_PARITY + 3, 32'h1, 4'b0001, act);
  ua_check(REG_PARITY + 2, 32'h1, 32'h0, "PARITY after an unaligned clear");
  ua_wr(REG_INS_CMD + 2, 32'h8000_0009);
  ua_poll_clear(REG_INS_CMD, 0, "unaligned read-back");
  for (int k = 0; k < 7; k++) begin
    sptr_m_readback(0, 9, k, mv, perr);
    ua_check(REG_INS_RDBK + 4 * k + 3 - k % 3, 32'hFFFF_FFFF, mv, "INS_RDBK");
  end
  sptr_m_readback(0, 9, 0, mv, perr);
  ua_check(REG_INS_CMD + 1, 32'h2, perr << 1, "INS_CMD read-back parity bit");

  // repair, then price
  ua_wr(REG_INS_CMD + 1, 9);
  ua_poll_clear(REG_INS_CMD + 3, 0, "unaligned repair");
  clear_parity_reg();
  send(order(2, 9, 0, 99_500_000, 250_000, settle_day(3)));
  send(order(3, 9, 1, 98_700_000, 1_000_000, settle_day(5)));
  wait_quiet();
  check_parity_reg(0, 0, 0);
  check_readback(0, 9);

  // an exposure set and read through unaligned operand, command and result addresses
  ua_wr(REG_XACC_A_LO + 1, 32'h0000_1234);
  ua_wr(REG_XACC_A_HI + 2, 32'h0000_0001);
  ua_wr(REG_XACC_B_LO + 3, 32'h0000_5678);
  ua_wr(REG_XACC_B_HI + 1, 32'h0000_0000);
  ua_write(REG_XACC_CMD + 2, (XOP_SET << XCMD_OP_LSB) | 4, 4'hF, act);
  if (act == null) begin
    $error("testbench: unaligned exposure command not mirrored");
    n_err++;
  end else begin
    ua_poll_clear(REG_XACC_STATUS + 3, 0, "unaligned exposure set");
    while (!act.applied) @(posedge clk);
    ua_check(REG_XACC_RA_LO + 1, 32'hFFFF_FFFF, act.ra[31:0], "RA low");
    ua_check(REG_XACC_RA_HI + 2, 32'hFFFF_FFFF, act.ra[63:32], "RA high");
    ua_check(REG_XACC_RB_LO + 3, 32'hFFFF_FFFF, act.rb[31:0], "RB low");
    ua_check(REG_XACC_RB_HI + 1, 32'hFFFF_FFFF, act.rb[63:32], "RB high");
    ua_check(REG_XACC_CMD + 3, 32'h3, act.perr << 1, "XACC_CMD after the access");
  end
  touched_acct[4] = 1;
  send(order(4, 1, 0, 100_000_000, 10_000, settle_day(2)));
  wait_quiet();
  check_counters();
  check_exposure();
endtask

// PARITY INJECTION UNDER TRAFFIC

// Orders at line rate over the default entries, with one-beat runts, which read no table
task automatic line_orders(int n);
  for (int i = 0; i < n && rst_n; i++) begin
    while (drv_q.size() > 2 && rst_n) @(posedge clk);
    if (!rst_n) break;
    if (i % 11 == 5) send(runt(1));
    else send(rand_order());
  end
endtask

function automatic void default_words(int t, int idx, output int unsigned w[11]);
  case (t)
    0:
    w_ins(w, 1, idx % 5, 1, 0, idx % 4, 2_500_000 + 250_000 * (idx % 16), dw(2031, 6, 15),
          dw(2021, 6, 15), dw(2021, 12, 15), 100_000_000, 500);
    1:
    w_acc(w, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
          64'd100_000_000_000_000, 4, 1000);
    default: w_iss(w, 1, 64'd1_000_000_000_000_000);
  endcase
endfunction

task automatic lock_entry(int t, int idx, int step);
  if (t == 0) lock_instr[idx] = (lock_instr.exists(idx) ? lock_instr[idx] : 0) + step;
  if (t == 1) lock_acct[idx] = (lock_acct.exists(idx) ? lock_acct[idx] : 0) + step;
  if (t == 2) lock_issuer[idx] = (lock_issuer.exists(idx) ? lock_issuer[idx] : 0) + step;
endtask

// Entry a of table t is committed and, while that command may still be in flight, INJECT
// bit t is written and entry b committed. The command for b stalls until a is written and
// takes the bit, so a stays clean and b is stored with bad parity.
int n_inject_in_flight;

function automatic bit [11:0] stage_base(int t);
  return (t == 0) ? REG_INS_STAGE : (t == 1) ? REG_ACC_STAGE : REG_ISS_STAGE;
endfunction

// The command of table t and the INJECT write as close as the port takes them. A read of the
// command register follows the INJECT handshake, so a busy bit seen there was also set when
// INJECT was written.
task automatic command_then_inject(int t, int idx, output longint h_cmd);
  bit aw_done, w_done, r_done;
  int n_b;
  longint start;
  axil_lock();
  s_axil_bready  <= 1;
  s_axil_awaddr  <= REG_INS_CMD + 4 * t;
  s_axil_wdata   <= idx;
  s_axil_wstrb   <= 4'hF;
  s_axil_awvalid <= 1;
  s_axil_wvalid  <= 1;
  aw_done = 0;
  w_done  = 0;
  while (!(aw_done && w_done)) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      s_axil_wvalid <= 0;
    end
  end
  h_cmd = cyc;
  s_axil_awaddr  <= REG_INJECT;
  s_axil_wdata   <= 1 << t;
  s_axil_awvalid <= 1;
  s_axil_wvalid  <= 1;
  aw_done = 0;
  w_done  = 0;
  r_done  = 0;
  n_b     = 0;
  start   = cyc;
  while (!(aw_done && w_done && r_done && n_b == 2) && cyc - start < 200) begin
    @(posedge clk);
    if (s_axil_bvalid && s_axil_bready) begin
      n_b++;
      if (s_axil_bresp !== RESP_OKAY) begin
        $error("command or INJECT write: response %b", s_axil_bresp);
        n_err++;
      end
      if (n_b == 2) s_axil_bready <= 0;
    end
    if (s_axil_rvalid && s_axil_rready) begin
      r_done = 1;
      n_inject_in_flight += s_axil_rdata[0];
      s_axil_rready <= 0;
    end
    if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 0;
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      s_axil_wvalid <= 0;
    end
    if (aw_done && w_done && !s_axil_arvalid && !r_done && !s_axil_rready) begin
      s_axil_araddr  <= REG_INS_CMD + 4 * t;
      s_axil_arvalid <= 1;
      s_axil_rready  <= 1;
    end
  end
  if (!(aw_done && w_done && r_done && n_b == 2)) begin
    $error("command and INJECT write of table %0d not completed", t);
    n_err++;
  end
  axil_abort();
endtask

task automatic commit_pair_in_traffic(int t, int idx_a, int idx_b);
  int unsigned wa[11], wb[11];
  sptr_action act_b;
  longint h_a, h_b, s;
  int n_before, nwords;
  nwords = (t == 0) ? 7 : (t == 1) ? 11 : 3;
  default_words(t, idx_a, wa);
  default_words(t, idx_b, wb);
  lock_entry(t, idx_a, 1);
  lock_entry(t, idx_b, 1);
  n_before = msg_sent;
  while (msg_b1_seen < n_before && rst_n) @(posedge clk);
  wait_cycles(LKP_OFS + 2);
  for (int i = 0; i < nwords; i++) reg_wr(stage_base(t) + 4 * i, wa[i]);
  command_then_inject(t, idx_a, h_a);
  stage_and_command(t, idx_b, wb, nwords, act_b, h_b);
  wait_cmd_clear(REG_INS_CMD + 4 * t, 0, s);
  check_window(t, idx_a, h_a - LKP_OFS, s, 0, "commit");
  check_window(t, idx_b, h_b - LKP_OFS, s, 0, "commit");
  @(posedge clk);
  lock_entry(t, idx_a, -1);
  lock_entry(t, idx_b, -1);
endtask

// PARITY after a phase: valid with the corrupt word exactly when an order read it
task automatic expect_parity_hits(int first, int t, int idx, string what);
  int hits;
  hits = reasons_since(first, RSN_PARITY, -1);
  $display("%s: %0d PARITY records", what, hits);
  if (hits == 0) begin
    $error("testbench: no order read the corrupt word of table %0d index %0d (%s)", t, idx, what);
    n_err++;
  end
  check_parity_reg(1, t, idx);
endtask

task automatic t_parity_traffic();
  int idx[6], other[6];
  int unsigned w[11];
  int first, acct;
  longint c0;
  bit [63:0] ra, rb;
  int perr;
  setup_basic();
  measure_reg_wr_lead();
  expect_lat48 = 1;
  expect_tready_high = 1;
  idx = '{3, 2, 1, 5, 2, 0};
  other = '{4, 3, 0, 0, 0, 0};
  n_inject_in_flight = 0;

  // CONFIGURATION TABLES
  // three rounds a table, the commands moved against the order stream
  for (int round = 0; round < 9; round++) begin
    int t;
    t = round % 3;
    clear_parity_reg();
    first = n_in_msgs;
    fork
      line_orders(160);
      begin
        wait_cycles(60 + round);
        commit_pair_in_traffic(t, other[t], idx[t]);
      end
    join
    wait_quiet();
    reg_check(REG_INJECT, 32'h3F, 32'h0, "INJECT after the commit under traffic");
    expect_parity_hits(first, t, idx[t], $sformatf("table %0d injected", t));
    check_readback(t, idx[t]);
    check_readback(t, other[t]);

    // repair under traffic, then no more errors
    default_words(t, idx[t], w);
    fork
      line_orders(100);
      begin
        wait_cycles(40);
        commit_in_traffic(t, idx[t], w);
      end
    join
    wait_quiet();
    clear_parity_reg();
    first = n_in_msgs;
    line_orders(100);
    wait_quiet();
    check_parity_reg(0, 0, 0);
    if (reasons_since(first, RSN_PARITY, -1) != 0) begin
      $error("testbench: model rejects with PARITY after the repair of table %0d", t);
      n_err++;
    end
    check_readback(t, idx[t]);
  end
  $display("parity under traffic: INJECT written while a commit of its table was busy in %0d of 9",
           n_inject_in_flight);

  // EXPOSURE WORDS
  for (int target = 0; target < 2; target++) begin
    int t;
    t = 3 + target;
    clear_parity_reg();
    first = n_in_msgs;
    fork
      line_orders(180);
      begin
        wait_cycles(50);
        default_words(0, 6, w);
        commit_in_traffic(0, 6, w);
        reg_wr(REG_INJECT, 1 << t);
        xacc_in_traffic(XOP_SET, target, idx[t], 64'd5_000, 64'd7_000);
      end
    join
    wait_quiet();
    reg_check(REG_INJECT, 32'h3F, 32'h0, "INJECT after the exposure set under traffic");
    expect_parity_hits(first, t, idx[t], $sformatf("table %0d injected", t));

    // the repairing set reads the bad word, so it reports parity once more
    clear_parity_reg();
    fork
      line_orders(100);
      xacc_in_traffic(XOP_SET, target, idx[t], 64'd9_000, 64'd3_000);
    join
    wait_quiet();
    check_parity_reg(1, t, idx[t]);
    clear_parity_reg();
    first = n_in_msgs;
    line_orders(100);
    wait_quiet();
    check_parity_reg(0, 0, 0);
    xacc(XOP_READ, target, idx[t], 0, 0, ra, rb, perr);
    if (target == 0) touched_acct[idx[t]] = 1;
    else touched_issuer[idx[t]] = 1;
  end

  // TOKEN BUCKETS
  // INJECT written in mid-traffic: the model decides which order's bucket write takes it, the
  // next order of that account finds it corrupt and rewrites it as an empty bucket
  clear_parity_reg();
  first = n_in_msgs;
  fork
    line_orders(200);
    begin
      wait_cycles(80 + $urandom % 8);
      reg_wr(REG_INJECT, 32'h20);
    end
  join
  wait_quiet();
  reg_check(REG_INJECT, 32'h3F, 32'h0, "INJECT after bucket writes under traffic");
  acct = -1;
  foreach (hist_q[i])
    if (acct < 0 && hist_q[i].id >= first && hist_q[i].reason == RSN_PARITY)
      acct = msg_acct(hist_q[i]);
  if (acct < 0) begin
    $error("testbench: no order found the injected bucket");
    n_err++;
  end else begin
    check_parity_reg(1, 5, acct);
    if (model_bucket_bad(acct)) begin
      $error("testbench: bucket of account %0d not repaired in the model", acct);
      n_err++;
    end
  end

  // back to back on one account: A takes the first bit, a second write lands between A's and
  // B's bucket writes, B finds A's bucket corrupt and its empty rewrite takes the second bit,
  // C finds it corrupt again and repairs it
  clear_parity_reg();
  reg_wr(REG_INJECT, 32'h20);
  wait_cycles(4);
  first = n_in_msgs;
  for (int i = 0; i < 6; i++) send(order_ok(2, 1 + i));
  wait_first_beat(c0);
  reg_wr_at(REG_INJECT, 32'h20, c0 + 45);
  wait_quiet();
  reg_check(REG_INJECT, 32'h3F, 32'h0, "INJECT after the rewrite of a corrupt bucket");
  if (reasons_since(first, RSN_PARITY, 2) != 2) begin
    $error("testbench: model gives %0d PARITY records for the doubly injected bucket, not 2",
           reasons_since(first, RSN_PARITY, 2));
    n_err++;
  end
  check_parity_reg(1, 5, 2);
  clear_parity_reg();
  line_orders(60);
  wait_quiet();
  check_parity_reg(0, 0, 0);
  expect_lat48 = 0;
  expect_tready_high = 0;
  check_counters();
  check_exposure();
endtask

// WRITE OF ZERO OVER A PENDING BUCKET INJECTION

// INJECT is read-write, so a write that clears bit 5 before a bucket write takes it withdraws
// the injection. A bucket write in the cycle of that write's handshake still takes the bit,
// as with a write that sets it.
task automatic t_inject_withdraw();
  longint c0;
  sptr_action act;
  longint h;
  int bad_a, n_taken;
  setup_basic();
  measure_reg_wr_lead();
  clear_parity_reg();

  // set, then cleared by a write of zero before any order
  reg_wr(REG_INJECT, 32'h20);
  reg_check(REG_INJECT, 32'h3F, 32'h20, "INJECT with a bucket injection pending");
  reg_wr(REG_INJECT, 32'h00);
  reg_check(REG_INJECT, 32'h3F, 32'h00, "INJECT after a write of zero");
  probe_buckets(1, 2);
  probe_buckets(1, 2);
  check_parity_reg(0, 0, 0);

  // a write of zero whose strobes leave byte 0 out changes nothing
  reg_wr(REG_INJECT, 32'h20);
  reg_write_strb(REG_INJECT, 32'h0, 4'b1110, act, h);
  reg_check(REG_INJECT, 32'h3F, 32'h20, "INJECT after a zero write without byte 0");
  send(order_ok(1, 1));
  wait_quiet();
  reg_check(REG_INJECT, 32'h3F, 32'h00, "INJECT after the bucket write");
  probe_buckets(1, 2);
  probe_buckets(1, 2);

  // a write that moves the pending bit from the buckets to the instrument table
  reg_wr(REG_INJECT, 32'h20);
  reg_wr(REG_INJECT, 32'h01);
  reg_check(REG_INJECT, 32'h3F, 32'h01, "INJECT moved to the instrument table");
  probe_buckets(3, 4);
  commit_ins_default(9);
  reg_check(REG_INJECT, 32'h3F, 32'h00, "INJECT after the instrument commit");
  send(order_ok(1, 9));
  wait_quiet();
  check_parity_reg(1, 0, 9);
  clear_parity_reg();
  commit_ins_default(9);

  // bits 0 and 5 both withdrawn by one write
  reg_wr(REG_INJECT, 32'h21);
  reg_wr(REG_INJECT, 32'h00);
  commit_ins_default(9);
  probe_buckets(1, 2);
  send(order_ok(1, 9));
  wait_quiet();
  check_parity_reg(0, 0, 0);
  check_readback(0, 9);

  // the write of zero swept across order A's bucket write, 42 cycles after its first beat:
  // from 8 cycles before it A writes a clean bucket, from its own cycle on A takes the bit
  n_taken = 0;
  for (int d = -8; d <= 4; d++) begin
    reg_wr(REG_INJECT, 32'h20);
    wait_cycles(4);
    send(order_ok(3, 1));
    wait_first_beat(c0);
    reg_wr_at(REG_INJECT, 32'h00, c0 + 42 + d);
    wait_quiet();
    reg_check(REG_INJECT, 32'h3F, 32'h00, $sformatf("INJECT after a zero write at offset %0d", d));
    bad_a = model_bucket_bad(3);
    n_taken += bad_a;
    if (bad_a != (d >= 0)) begin
      $error("testbench: zero write at offset %0d, model bucket parity %0d", d, bad_a);
      n_err++;
    end
    send(order_ok(4, 1));
    wait_quiet();
    probe_buckets(3, 4);
  end
  $display("inject withdraw: A took the bit in %0d of 13 offsets", n_taken);
  check_counters();
  check_exposure();
endtask

// RESET ON EVERY PORT AT ONCE

// Orders run at line rate. An exposure set is accepted, its response held, a read is accepted
// with its data held, and a second write waits behind the first when reset falls. The order
// stream and both register channels are offered again as reset ends.
task automatic t_reset_ports();
  sptr_msg m;
  longint ar_cyc, aw_cyc, w_cyc, b_cyc, r_cyc, rise;
  bit [31:0] rdata;
  bit [1:0] bresp, rresp;
  bit [63:0] ra, rb;
  int perr, n_pending;
  n_pending = 0;
  for (int k = 0; k < 4; k++) begin
    setup_basic();
    reg_wr(REG_XACC_A_LO, 32'h0000_0123);
    reg_wr(REG_XACC_A_HI, 0);
    reg_wr(REG_XACC_B_LO, 32'h0000_0456);
    reg_wr(REG_XACC_B_HI, 0);
    fork
      line_orders(100000);
    join_none
    wait_cycles(150 + 37 * k);

    // an exposure set accepted with its response held back
    axil_lock();
    s_axil_bready  <= 0;
    s_axil_awaddr  <= REG_XACC_CMD;
    s_axil_wdata   <= (XOP_SET << XCMD_OP_LSB) | 3;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1;
    s_axil_wvalid  <= 1;
    aw_cyc = -1;
    w_cyc  = -1;
    while (aw_cyc < 0 || w_cyc < 0) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_cyc = cyc;
        s_axil_awvalid <= 0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_cyc = cyc;
        s_axil_wvalid <= 0;
      end
    end

    // XACC_STATUS read accepted with its data held back; the data offered shows whether the
    // set is still pending
    s_axil_rready  <= 0;
    s_axil_araddr  <= REG_XACC_STATUS;
    s_axil_arvalid <= 1;
    do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
    s_axil_arvalid <= 0;
    while (!s_axil_rvalid) @(posedge clk);
    n_pending += s_axil_rdata[0];

    // a second write waits behind the first
    s_axil_awaddr  <= REG_INS_STAGE + 4;
    s_axil_wdata   <= 32'hDEAD_BEEF;
    s_axil_awvalid <= 1;
    s_axil_wvalid  <= 1;
    wait_cycles(k % 2);

    // reset, with an order and both register channels offered from inside it
    #3;
    rst_n = 0;
    s_axil_awvalid <= 0;
    s_axil_wvalid  <= 0;
    flush_tb_state();
    drv_pending = drv_pending - drv_q.size();
    drv_q.delete();
    m = order_ok(1, 1);
    drv_keep_in_reset = 1;
    send(m);
    repeat (2 + k) @(posedge clk);
    disable fork;
    #7;
    s_axil_araddr  <= REG_TICK_LO;
    s_axil_arvalid <= 1;
    s_axil_rready  <= 1;
    s_axil_awaddr  <= REG_SEQ_LAST;
    s_axil_wdata   <= 32'd5;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1;
    s_axil_wvalid  <= 1;
    s_axil_bready  <= 1;
    rst_n = 1;
    drv_keep_in_reset = 0;
    rise = cyc;

    // both accesses complete, and no response is left over from before reset
    ar_cyc = -1;
    aw_cyc = -1;
    w_cyc  = -1;
    b_cyc  = -1;
    r_cyc  = -1;
    while ((b_cyc < 0 || r_cyc < 0) && cyc - rise < 64) begin
      @(posedge clk);
      if (s_axil_rvalid && r_cyc < 0) begin
        if (ar_cyc < 0) begin
          $error("read data offered at cycle %0d after reset before any read was accepted",
                 cyc - rise);
          n_err++;
        end
        r_cyc = cyc;
        rdata = s_axil_rdata;
        rresp = s_axil_rresp;
        s_axil_rready <= 0;
      end
      if (s_axil_bvalid && b_cyc < 0) begin
        if (aw_cyc < 0 || w_cyc < 0) begin
          $error("write response offered at cycle %0d after reset before any write was accepted",
                 cyc - rise);
          n_err++;
        end
        b_cyc = cyc;
        bresp = s_axil_bresp;
        s_axil_bready <= 0;
      end
      if (s_axil_arvalid && s_axil_arready && ar_cyc < 0) begin
        ar_cyc = cyc;
        s_axil_arvalid <= 0;
      end
      if (s_axil_awvalid && s_axil_awready && aw_cyc < 0) begin
        aw_cyc = cyc;
        s_axil_awvalid <= 0;
      end
      if (s_axil_wvalid && s_axil_wready && w_cyc < 0) begin
        w_cyc = cyc;
        s_axil_wvalid <= 0;
      end
    end
    axil_abort();
    in_reset_first_read = 0;
    $display("reset %0d: read accepted %0d, write accepted %0d and %0d cycles after rst_n rose",
             k, ar_cyc - rise, aw_cyc - rise, w_cyc - rise);
    if (b_cyc < 0 || r_cyc < 0) begin
      $error("register accesses offered as reset ended not answered");
      n_err++;
    end
    if (ar_cyc - rise > 8 || aw_cyc - rise > 8 || w_cyc - rise > 8) begin
      $error("register port took more than 8 cycles after reset to accept an access");
      n_err++;
    end
    if (bresp !== RESP_OKAY || rresp !== RESP_OKAY) begin
      $error("first accesses after reset: write response %b, read response %b", bresp, rresp);
      n_err++;
    end

    // the tick counts from zero after reset, and this read calibrates the mirror
    if (rdata > ar_cyc - rise + 1) begin
      $error("TICK_LO reads %0d in cycle %0d after reset", rdata, ar_cyc - rise);
      n_err++;
    end
    tick_cal_value = rdata;
    tick_cal_cyc   = ar_cyc;
    tick_cal_req   = 1;
    @(posedge clk);
    while (tick_cal_req) @(posedge clk);

    // the SEQ_LAST write of the first cycle applies to the order held through reset
    next_seq = 5;
    reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, 5, "SEQ_LAST written in the first cycle");
    reg_check(REG_INS_STAGE + 4, 32'hFFFF_FFFF, 0, "staging word behind the cut write");
    reg_check(REG_XACC_STATUS, 32'h3, 32'h0, "XACC_STATUS after reset");
    reg_check(REG_COUNT, 32'hFFFF_FFFF, 0, "COUNT 0 after reset");
    while (!sweep_seen) @(posedge clk);
    check_order_at_sweep();
    wait_quiet();
    tick_check();

    // the exposure set cut by reset is lost
    xacc(XOP_READ, 0, 3, 0, 0, ra, rb, perr);
    if (ra !== 0 || rb !== 0) begin
      $error("account 3 exposure after reset: %0d and %0d", ra, rb);
      n_err++;
    end
  end
  $display("reset with orders in flight: exposure set still busy when reset fell in %0d of 4",
           n_pending);
  if (n_pending == 0) begin
    $error("testbench: no exposure set was pending when reset fell");
    n_err++;
  end
  setup_basic();
  for (int i = 0; i < 20; i++) send(rand_order());
  wait_quiet();
  check_counters();
  check_exposure();
endtask

// A master that holds bready low with a second write ready: the port takes nothing of the
// second write until the first response is taken, so one write is outstanding at a time.
task automatic t_axil_b_held();
  longint start, b1_cyc, aw2_cyc, w2_cyc;
  bit aw_done, w_done;
  int n_b;
  setup_basic();
  axil_lock();
  s_axil_bready  <= 0;
  s_axil_awaddr  <= REG_SEQ_LAST;
  s_axil_wdata   <= 32'd1234;
  s_axil_wstrb   <= 4'hF;
  s_axil_awvalid <= 1;
  s_axil_wvalid  <= 1;
  aw_done = 0;
  w_done  = 0;
  start   = cyc;
  while (!(aw_done && w_done) && cyc - start < 100) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      s_axil_wvalid <= 0;
    end
  end
  if (!(aw_done && w_done)) begin
    $error("first write not taken");
    n_err++;
  end

  // Second write offered at once, with the first response held for 12 cycles.
  s_axil_awaddr  <= REG_PRESCALE;
  s_axil_wdata   <= 32'd77;
  s_axil_awvalid <= 1;
  s_axil_wvalid  <= 1;
  aw_done = 0;
  w_done  = 0;
  n_b     = 0;
  b1_cyc  = -1;
  aw2_cyc = -1;
  w2_cyc  = -1;
  start   = cyc;
  while (!(aw_done && w_done && n_b == 2) && cyc - start < 200) begin
    @(posedge clk);
    if (s_axil_bvalid && s_axil_bready) begin
      n_b++;
      if (n_b == 1) b1_cyc = cyc;
      if (s_axil_bresp !== RESP_OKAY) begin
        $error("write response %0d: %b", n_b, s_axil_bresp);
        n_err++;
      end
    end
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      aw2_cyc = cyc;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      w2_cyc = cyc;
      s_axil_wvalid <= 0;
    end
    s_axil_bready <= (cyc - start >= 12);
  end
  axil_abort();
  $display("bready held: first response taken at +%0d, second write address at +%0d, data at +%0d",
           b1_cyc - start, aw2_cyc - start, w2_cyc - start);
  if (n_b != 2 || !aw_done || !w_done) begin
    $error("second write not completed: %0d responses", n_b);
    n_err++;
  end else if (aw2_cyc < b1_cyc || w2_cyc < b1_cyc) begin
    $error("second write taken at cycles %0d and %0d, before the first response at %0d",
           aw2_cyc, w2_cyc, b1_cyc);
    n_err++;
  end
  reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, 1234, "SEQ_LAST after the held response");
  reg_check(REG_PRESCALE, 32'hFFFF_FFFF, 77, "PRESCALE written behind the held response");
endtask

// A MASTER THAT RAISES WVALID APART FROM AWVALID

// In Gate-X the venue closes open orders when the free list runs low, so that orders keep
// passing rather than meeting NO_HANDLE
task automatic late_room();
  if (GATE_X && sptr_m_free_count() < orders_in_flight() + 8 && live.size() > 0)
    venue_make_room(live.size());
endtask

// SEQ_LAST written at a quiet point, then orders on both sides of the value it leaves
task automatic seq_write_quiet(int unsigned data, bit [3:0] strb);
  sptr_action act;
  longint h;
  int unsigned want;
  wait_quiet();
  late_room();
  want = merge_strb(sptr_m_get_seq_last(), data, strb);
  reg_write_strb(REG_SEQ_LAST, data, strb, act, h);
  wait_quiet();
  if (sptr_m_get_seq_last() !== want) begin
    $error("testbench: SEQ_LAST write of %h strobes %b left the model at %h, expected %h", data,
           strb, sptr_m_get_seq_last(), want);
    n_err++;
  end
  reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, sptr_m_get_seq_last(),
            $sformatf("SEQ_LAST after a write with strobes %b", strb));

  // the value itself is repeated, then the next number, a forward gap and a step back
  send(mk_order(1, 2, 0, 100_000_000, 5000, settle_day(2), want, {32'hA11A_0000, want}));
  next_seq = want;
  send(order_ok(1 + $urandom % (n_def_acc - 1), $urandom % n_def_ins));
  next_seq += $urandom % 1000;
  send(order_ok($urandom % n_def_acc, $urandom % n_def_ins));
  send(mk_order(2, 3, 1, 100_000_000, 5000, settle_day(3), want + 1, {32'hA11B_0000, want}));
  send(order_ok($urandom % n_def_acc, $urandom % n_def_ins));
  wait_quiet();
  reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, sptr_m_get_seq_last(), "SEQ_LAST after the orders");
endtask

// Data with the strobed bytes of value and random bytes elsewhere
function automatic int unsigned strobed_random(int unsigned value, bit [3:0] strb);
  return merge_strb($urandom, value, strb);
endfunction

// A SEQ_LAST write with byte 0 unstrobed is placed from 3 cycles before to 3 cycles after the
// anchor of order A, which passes and differs from the old value in byte 0. Byte 0 keeps A's
// number when A is anchored 2 or more cycles before the handshake, and the old byte when A is
// anchored up to 1 cycle after it. A later A is checked against the written value, which
// is below its own, so it passes and stands. Order B is numbered between the two candidate
// values, so it passes or is rejected SEQUENCE by the base that was taken.
task automatic seq_base_sweep();
  int unsigned old_value, seq_a, seq_b, data, want;
  int n_seq, b_in_order;
  longint b0;
  sptr_in_rec m;
  string line;
  measure_reg_wr_lead();
  line = "SEQ_LAST base across an anchor, order B by handshake offset:";
  for (int d = -3; d <= 3; d++) begin
    wait_quiet();
    late_room();
    old_value = {8'h40 + 8'(d + 3), 16'($urandom), 8'($urandom % 128)};
    seq_a = old_value + 2 + $urandom % 126;
    data = {8'h10 + 8'($urandom % 48), 24'($urandom)};
    seq_b = {data[31:8], old_value[7:0] + 8'd1 + 8'($urandom % (seq_a[7:0] - old_value[7:0] - 1))};
    reg_wr(REG_SEQ_LAST, old_value);
    wait_quiet();
    n_seq = tally[RSN_SEQUENCE];

    // handshake at A's anchor plus d, the eighth beat of a gap-free order
    send(mk_order(1, 2, 0, 100_000_000, 5000, settle_day(2), seq_a, {32'hA11C_0000, seq_a}));
    wait_first_beat(b0);
    m = in_q[in_q.size()-1];
    reg_wr_strb_at(REG_SEQ_LAST, data, 4'b1110, b0 + 7 + d);
    wait_quiet();
    if (m.anchor != b0 + 7) begin
      $error("testbench: order A anchored in cycle %0d, planned %0d", m.anchor, b0 + 7);
      n_err++;
    end
    if (d >= 2) want = {data[31:8], seq_a[7:0]};
    else if (d >= -1) want = {data[31:8], old_value[7:0]};
    else want = seq_a;
    if (sptr_m_get_seq_last() !== want) begin
      $error("testbench: SEQ_LAST write %0d cycles after the anchor left the model at %h, not %h",
             d, sptr_m_get_seq_last(), want);
      n_err++;
    end
    reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, sptr_m_get_seq_last(),
              $sformatf("SEQ_LAST after a write %0d cycles after the anchor", d));

    // B passes only when byte 0 kept the old value
    send(mk_order(2, 3, 1, 100_000_000, 5000, settle_day(3), seq_b, {32'hA11D_0000, seq_b}));
    wait_quiet();
    b_in_order = (tally[RSN_SEQUENCE] == n_seq);
    if (tally[RSN_SEQUENCE] - n_seq != (seq_b <= want)) begin
      $error("SEQ_LAST write %0d cycles after the anchor: %0d SEQUENCE rejects, expected %0d", d,
             tally[RSN_SEQUENCE] - n_seq, seq_b <= want);
      n_err++;
    end
    reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, sptr_m_get_seq_last(),
              $sformatf("SEQ_LAST after order B, write %0d cycles after the anchor", d));
    line = {line, $sformatf(" %0d:%s", d, b_in_order ? "in order" : "SEQUENCE")};
  end
  $display("%s", line);
endtask

// The register sweep, SEQ_LAST with each strobe pattern at quiet points, and SEQ_LAST,
// BUSDATE, PRESCALE and CONTROL writes among orders sent back to back go through the late-data
// master. The SEQ_LAST base sweep between them places each handshake on a cycle, so it uses
// the plain master.
task automatic t_axil_w_late();
  bit [3:0] seq_strb[8];
  bit [3:0] strb;
  int unsigned v, busdate0;
  int n_seq_rej;
  sptr_action act;
  longint h;
  axil_w_late = 1;
  rw_readback_all();

  // SEQ_LAST AT QUIET POINTS
  setup_basic();
  next_seq = 0;
  n_seq_rej = tally[RSN_SEQUENCE];
  for (int k = 0; k < 16; k++) seq_write_quiet($urandom, 4'(k));
  seq_write_quiet(32'hFFFF_FF00, 4'b1110);
  seq_write_quiet(32'h0000_0010, 4'b0001);
  for (int k = 0; k < 6; k++) seq_write_quiet($urandom, 4'hF);
  $display("quiet SEQ_LAST writes: %0d sequence rejects", tally[RSN_SEQUENCE] - n_seq_rej);

  // SEQ_LAST BASE ACROSS AN ANCHOR
  axil_w_late = 0;
  seq_base_sweep();
  axil_w_late = 1;

  // WRITES AMONG BACK-TO-BACK ORDERS
  seq_strb = '{4'hF, 4'b0001, 4'b0011, 4'b1110, 4'hF, 4'b0111, 4'b0010, 4'b1100};
  busdate0 = sh_busdate;
  reg_wr(REG_SEQ_LAST, 1000);
  next_seq = 1000;
  wait_cycles(4);
  for (int round = 0; round < 96; round++) begin
    late_room();

    // a partial write that carried into a higher byte is followed from near its value, so
    // that most orders still pass
    v = sptr_m_get_seq_last();
    if (int'(v - next_seq) > 4) next_seq = v - 2;

    // the driver is kept busy without a backlog, so that each write lands among the orders
    // just sent
    while (drv_q.size() > 2) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      if (i == 2) send(runt(1 + $urandom % 3));
      send(order_ok($urandom % n_def_acc, $urandom % n_def_ins));
    end
    wait_cycles(8 + $urandom % 24);
    case (round % 4)
      0: begin
        // near the model, which lags the port, or among the orders still in the driver
        case ((round / 4) % 4)
          0: v = sptr_m_get_seq_last() + 2;
          1: v = sptr_m_get_seq_last() - 30;
          2: v = next_seq - 3;
          default: v = sptr_m_get_seq_last();
        endcase
        strb = seq_strb[(round / 4) % 8];
        reg_write_strb(REG_SEQ_LAST, strobed_random(v, strb), strb, act, h);
      end
      1: begin
        // the business date moves by a day through the day byte alone or the whole word
        v = (round % 8 == 1) ? date_add(busdate0, 1) : busdate0;
        strb = ($urandom % 2) ? 4'b0001 : 4'hF;
        reg_write_strb(REG_BUSDATE, strobed_random(v, strb), strb, act, h);
      end
      2: begin
        strb = ($urandom % 2) ? 4'b0001 : 4'b0011;
        reg_write_strb(REG_PRESCALE, strobed_random($urandom % 200, strb), strb, act, h);
      end
      default: begin
        // Every other CONTROL round engages the kill for a few orders. A write without byte 0
        // changes nothing.
        if (round % 8 == 3) begin
          reg_write_strb(REG_CONTROL, strobed_random(1, 4'b0001), 4'b0001, act, h);
          wait_cycles(8 + $urandom % 24);
        end
        reg_write_strb(REG_CONTROL, $urandom | 1, 4'b1110, act, h);
        strb = ($urandom % 2) ? 4'b0001 : 4'hF;
        reg_write_strb(REG_CONTROL, strobed_random(0, strb), strb, act, h);
      end
    endcase
  end
  wait_quiet();
  reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, sptr_m_get_seq_last(), "SEQ_LAST after the traffic");
  reg_check(REG_BUSDATE, 32'hFFFF_FFFF, sh_busdate, "BUSDATE after the traffic");
  reg_check(REG_PRESCALE, 32'hFFFF_FFFF, sh_prescale, "PRESCALE after the traffic");
  reg_check(REG_CONTROL, 32'h1, sh_control, "CONTROL after the traffic");
  tick_check();
  if (GATE_X) check_gatex_end();
  else begin
    check_counters();
    check_exposure();
  end
  axil_w_late = 0;
endtask

task automatic run_corners(input string name, output bit found);
  found = 1;
  case (name)
    "counter_wrap": t_counter_wrap();
    "tick_wrap": t_tick_wrap();
    "reg_unaligned": t_reg_unaligned();
    "parity_traffic": t_parity_traffic();
    "inject_withdraw": t_inject_withdraw();
    "reset_ports": t_reset_ports();
    "axil_b_held": t_axil_b_held();
    "axil_w_late": t_axil_w_late();
    default: found = 0;
  endcase
endtask
