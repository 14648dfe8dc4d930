// SMOKE

task automatic t_smoke();
  sptr_msg m;
  setup_basic();
  send(order_ok(1, 2));
  m = order(1, 2, 0, 100_000_000, 0, settle_day(3));
  send(m);
  send(order_ok(3, 7));
  m = runt(3);
  send(m);
  wait_quiet();
  if (n_pass_out != 2 || n_rej_out != 2) begin
    $error("smoke: %0d passes and %0d rejects, expected 2 and 2", n_pass_out, n_rej_out);
    n_err++;
  end
  check_counters();
  check_exposure();
endtask

// REGISTERS

// Bits of a staging word that hold a field, from the staging word tables
function automatic int unsigned stage_field_mask(int t, int w);
  /* verilator no_inline_task */
  case (t)
    0: begin
      if (w == 0) return 32'h03FF_007F;
      if (w == 6) return 32'h0000_FFFF;
      return 32'hFFFF_FFFF;
    end
    1: begin
      if (w == 0) return 32'h0000_0003;
      if (w == 2) return 32'h0000_00FF;
      if (w == 9 || w == 10) return 32'h0000_FFFF;
      return 32'hFFFF_FFFF;
    end
    default: begin
      if (w == 0) return 32'h0000_0001;
      return 32'hFFFF_FFFF;
    end
  endcase
endfunction

// Write a register, then read it back: bits under mask hold the value, the rest read zero
task automatic rw_check(bit [11:0] addr, int unsigned mask, int unsigned zeros,
                        int unsigned value, string what);
  int unsigned d;
  reg_wr(addr, value);
  reg_rd(addr, d);
  if ((d & (mask | zeros)) !== (value & mask)) begin
    $error("%s: register %03h reads %h after writing %h, expected %h under mask %h", what, addr,
           d, value, value & mask, mask | zeros);
    n_err++;
  end
endtask

// Every read-write register against the written value, three patterns each
task automatic rw_readback_all();
  int unsigned pat[3];
  int unsigned d;
  bit [1:0] resp;
  bit [31:0] rd;
  longint c, s;
  pat = '{32'hFFFF_FFFF, $urandom, 32'h0000_0000};
  foreach (pat[p]) begin
    for (int w = 0; w < 7; w++)
      rw_check(12'h100 + 4 * w, stage_field_mask(0, w), ~stage_field_mask(0, w), pat[p] ^ w,
               $sformatf("INS_STAGE word %0d", w));
    for (int w = 0; w < 11; w++)
      rw_check(12'h140 + 4 * w, stage_field_mask(1, w), ~stage_field_mask(1, w), pat[p] ^ w,
               $sformatf("ACC_STAGE word %0d", w));
    for (int w = 0; w < 3; w++)
      rw_check(12'h180 + 4 * w, stage_field_mask(2, w), ~stage_field_mask(2, w), pat[p] ^ w,
               $sformatf("ISS_STAGE word %0d", w));
    for (int w = 0; w < 4; w++)
      rw_check(12'h310 + 4 * w, 32'hFFFF_FFFF, 0, pat[p] ^ (w << 8),
               $sformatf("XACC operand word %0d", w));
    rw_check(12'h008, 32'h1, 0, pat[p], "CONTROL");
    rw_check(12'h018, 32'hFFFF_FFFF, 0, pat[p], "BUSDATE");
    rw_check(12'h01C, 32'hFFFF_FFFF, 0, pat[p], "SEQ_LAST");
    rw_check(12'h020, 32'hFFFF_FFFF, 0, pat[p], "PRESCALE");

    // bit 5 stays clear: a pending bucket injection cannot be withdrawn from the model
    rw_check(12'h014, 32'h1F, 0, pat[p] & 32'h1F, "INJECT");
  end
  reg_wr(12'h014, 0);
  reg_wr(12'h008, 1);
  reg_wr(12'h020, 0);
  reg_wr(12'h01C, 0);
  reg_wr(12'h018, 0);

  // Command registers: the table ones read busy and the read-back parity bit. XACC_CMD has no
  // stated read value, so only its response is checked.
  for (int t = 0; t < 3; t++)
    reg_check(12'h1C0 + 4 * t, 32'h3, 32'h0, $sformatf("command register of table %0d idle", t));
  reg_wr(12'h300, (0 << 17) | (1 << 16) | 2);
  axil_read(12'h300, rd, resp, c);
  if (resp !== 2'b00) begin
    $error("XACC_CMD read: response %b", resp);
    n_err++;
  end
  wait_cmd_clear(12'h304, 0, s);
  reg_rd(12'h300, d);
  reg_wr(12'h310, 0);
  reg_wr(12'h314, 0);
  reg_wr(12'h318, 0);
  reg_wr(12'h31C, 0);
endtask

task automatic t_registers();
  bit [1:0] resp;
  bit [31:0] d;
  longint c;
  sptr_action act;
  longint h;
  reg_check(12'h000, 32'hFFFF_FFFF, 32'h5350_5452, "ID");
  reg_check(12'h004, 32'h1, 32'h0, "BUILD");
  reg_check(12'h008, 32'h1, 32'h1, "CONTROL after reset");
  reg_check(12'h018, 32'hFFFF_FFFF, 32'h0, "BUSDATE after reset");
  reg_check(12'h020, 32'hFFFF_FFFF, 32'h0, "PRESCALE after reset");
  reg_check(12'h01C, 32'hFFFF_FFFF, 32'h0, "SEQ_LAST after reset");
  reg_check(12'h010, 32'h1, 32'h0, "PARITY after reset");
  reg_check(12'h014, 32'h3F, 32'h0, "INJECT after reset");
  for (int w = 0; w < 7; w++) reg_check(12'h100 + 4 * w, 32'hFFFF_FFFF, 0, "INS_STAGE after reset");
  for (int w = 0; w < 11; w++) reg_check(12'h140 + 4 * w, 32'hFFFF_FFFF, 0, "ACC_STAGE after reset");
  for (int w = 0; w < 3; w++) reg_check(12'h180 + 4 * w, 32'hFFFF_FFFF, 0, "ISS_STAGE after reset");
  rw_readback_all();

  // unmapped and read-only
  axil_read(12'h030, d, resp, c);
  if (resp !== 2'b11 || d !== 0) begin
    $error("unmapped read: response %b data %h", resp, d);
    n_err++;
  end
  axil_read(12'h7FC, d, resp, c);
  if (resp !== 2'b11 || d !== 0) begin
    $error("unmapped read: response %b data %h", resp, d);
    n_err++;
  end
  reg_write_strb(12'h030, 32'h1234, 4'hF, act, h);
  reg_write_strb(12'h000, 32'h1234, 4'hF, act, h);
  reg_write_strb(12'h024, 32'h1234, 4'hF, act, h);
  reg_write_strb(12'h404, 32'h1234, 4'hF, act, h);
  reg_check(12'h000, 32'hFFFF_FFFF, 32'h5350_5452, "ID after a write");
  reg_check(12'h404, 32'hFFFF_FFFF, 32'h0, "COUNT after a write");

  // byte strobes
  reg_write_strb(12'h018, 32'h07EA_0C15, 4'hF, act, h);
  reg_write_strb(12'h018, 32'hAAAA_0116, 4'b0001, act, h);
  reg_check(12'h018, 32'hFFFF_FFFF, 32'h07EA_0C16, "BUSDATE after a byte write");
  reg_write_strb(12'h018, 32'h0000_0000, 4'b1100, act, h);
  reg_check(12'h018, 32'hFFFF_FFFF, 32'h0000_0C16, "BUSDATE after a half write");
  reg_wr(12'h018, dw(2026, 12, 21));
  reg_wr(12'h104, 32'hDEAD_BEEF);
  reg_check(12'h104, 32'hFFFF_FFFF, 32'hDEAD_BEEF, "INS_STAGE word 1");

  // a command with partial strobes answers SLVERR and does nothing
  reg_write_strb(12'h1C0, 32'h0000_0001, 4'b0011, act, h);
  reg_check(12'h1C0, 32'h1, 32'h0, "INS_CMD after a partial write");
  reg_write_strb(12'h300, 32'h0000_0001, 4'b0001, act, h);
  reg_check(12'h304, 32'h1, 32'h0, "XACC_STATUS after a partial write");

  // tick and prescaler
  tick_check();
  reg_wr(12'h020, 7);
  wait_cycles(100);
  tick_check();
  reg_wr(12'h020, 0);
  wait_cycles(37);
  tick_check();

  // read-back of an entry never written, then of one written
  check_readback(0, 5);
  check_readback(1, 3);
  check_readback(2, 1);
  setup_basic();
  check_readback(0, 5);
  check_readback(1, 3);
  check_readback(2, 1);
  // index out of range is ignored
  commit_ins(1 << INSTR_AW, 1, 0, 1, 0, 0, 1, dw(2030, 1, 1), dw(2020, 1, 1), dw(2020, 7, 1),
             100_000_000, 100);
  check_readback(0, 0);
  reg_check(12'h00C, 32'h3F, 32'h01, "STATUS idle");
endtask

// FRAMING

task automatic t_framing();
  sptr_msg m;
  setup_basic();
  send(order_ok(1, 1));

  // short messages, each length
  for (int n = 1; n < 8; n++) begin
    m = order_ok(2, 3);
    while (m.data.size() > n) begin
      void'(m.data.pop_back());
      void'(m.keep.pop_back());
      void'(m.last.pop_back());
      void'(m.gap.pop_back());
    end
    m.last[n-1] = 1;
    send(m);
  end
  send(order_ok(1, 1));

  // tlast missing on the eighth beat, with a long tail
  m = order_ok(2, 4);
  m.last[7] = 0;
  for (int i = 0; i < 40; i++) m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, i == 39, 0);
  send(m);

  // tkeep on each beat
  for (int b = 0; b < 8; b++) begin
    m = order_ok(3, 5);
    m.keep[b] = (b % 2) ? 8'h7F : 8'hFE;
    send(m);
  end

  // tkeep partial on the last beat only, a common framing slip
  m = order_ok(3, 5);
  m.keep[7] = 8'h0F;
  send(m);

  // type, length, side
  for (int i = 0; i < 12; i++) begin
    bit [7:0] v[12];
    int pos[12];
    v   = '{8'h00, 8'h02, 8'h11, 8'hFF, 8'd0, 8'd63, 8'd65, 8'd32, 8'd2, 8'd3, 8'd128, 8'd255};
    pos = '{0, 0, 0, 0, 1, 1, 1, 1, 10, 10, 10, 10};
    m = order_ok(4, 6);
    set_byte(m, pos[i], v[i]);
    fix_crc(m);
    send(m);
  end

  // framing with a bad CRC still reports FRAMING
  m = order_ok(5, 6);
  set_byte(m, 0, 8'h02);
  send(m);
  send(order_ok(1, 1));
  wait_quiet();
  check_counters();
endtask

// CRC AND SEQUENCE

task automatic t_crc_seq();
  sptr_msg m;
  int unsigned d;
  setup_basic();
  send(order_ok(1, 1));

  // CRC mismatch in the CRC field and in the payload
  m = order_ok(1, 2);
  m.data[7][40] ^= 1;
  send(m);
  m = order_ok(1, 2);
  m.data[2][3] ^= 1;
  send(m);
  m = order_ok(1, 2);
  m.data[6][63] ^= 1;
  send(m);
  m = order_ok(1, 2);
  m.data[7][31:0] ^= 32'h0000_0100;
  send(m);

  // the failed CRC did not advance the sequence, so the next number is accepted
  send(order_ok(2, 2));

  // repeated, backward, forward gap
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), next_seq, 64'hAAAA);
  send(m);
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), next_seq - 1, 64'hBBBB);
  send(m);
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), 0, 64'hCCCC);
  send(m);
  next_seq += 1000;
  send(order_ok(3, 3));
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), next_seq - 500, 64'hDDDD);
  send(m);
  send(order_ok(3, 3));

  // a rejected order that passed the sequence check still advances it
  m = order(2, 3, 0, 100_000_000, 0, settle_day(2));
  send(m);
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), next_seq, 64'hEEEE);
  send(m);
  wait_quiet();
  reg_check(12'h01C, 32'hFFFF_FFFF, sptr_m_get_seq_last(), "SEQ_LAST");

  // software sets the sequence state at a quiet point
  reg_wr(12'h01C, 32'hFFFF_FFF0);
  wait_cycles(4);
  send(order_ok(1, 1));
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), 32'hFFFF_FFF1, 64'h1);
  send(m);
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), 32'hFFFF_FFFF, 64'h2);
  send(m);
  m = mk_order(2, 3, 0, 100_000_000, 5000, settle_day(2), 32'h0000_0001, 64'h3);
  send(m);
  wait_quiet();
  reg_check(12'h01C, 32'hFFFF_FFFF, sptr_m_get_seq_last(), "SEQ_LAST");
  reg_wr(12'h01C, 100);
  wait_cycles(4);
  next_seq = 100;
  send(order_ok(1, 1));
  wait_quiet();
  check_counters();
endtask

// TRUNCATED MESSAGE FOLLOWED AT ONCE BY AN ORDER

task automatic t_trunc_next();
  sptr_msg m;
  setup_basic();
  for (int n = 1; n < 8; n++) begin
    m = order_ok(1, n);
    while (m.data.size() > n) begin
      void'(m.data.pop_back());
      void'(m.keep.pop_back());
      void'(m.last.pop_back());
      void'(m.gap.pop_back());
    end
    m.last[n-1] = 1;
    send(m);
    send(order_ok(2, n + 1));
  end

  // truncated messages back to back, then orders
  for (int n = 1; n < 8; n++) send(runt(n));
  send(order_ok(3, 4));
  send(order_ok(3, 5));

  // a long message without tlast, then an order in the very next cycle
  m = order_ok(4, 6);
  m.last[7] = 0;
  for (int i = 0; i < 300; i++) m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, i == 299, 0);
  send(m);
  send(order_ok(4, 7));

  // a long message with tlast on the ninth beat
  m = order_ok(4, 6);
  m.last[7] = 0;
  m.add_beat(64'h0, 8'hFF, 1, 0);
  send(m);
  send(order_ok(4, 7));
  wait_quiet();
  check_counters();
  check_exposure();
endtask

// COMMIT BETWEEN TWO ORDERS THAT READ THE SAME ENTRY

task automatic t_commit_race();
  sptr_msg a, b;
  int unsigned w[11];
  sptr_action act;
  longint h, s;
  setup_basic();

  // instrument: new coupon and collar between two orders of instrument 2
  for (int k = 0; k < 3; k++) begin
    w_ins(w, 1, k % 5, 1, 0, 1, 7_000_000 + k, dw(2030, 3, 31), dw(2020, 3, 31),
          dw(2020, 9, 30), 101_000_000, 50 + 100 * k);
    for (int i = 0; i < 7; i++) reg_wr(12'h100 + 4 * i, w[i]);
    a = order(1, 2, 0, 101_500_000, 250_000, settle_day(2));
    send(a);
    while (msg_b1_seen < msg_sent) @(posedge clk);
    wait_cycles(LKP_OFS + 1 + k);
    reg_write_strb(12'h1C0, 2, 4'hF, act, h);
    wait_cmd_clear(12'h1C0, 0, s);
    if (in_q.size() == 0 && exp_q.size() == 0) begin
      $error("commit race: the first order left before the commit completed");
      n_err++;
    end
    b = order(2, 2, 0, 101_500_000, 250_000, settle_day(2));
    send(b);
    wait_quiet();
  end

  // account: lower then restore the maximum face
  for (int k = 0; k < 2; k++) begin
    w_acc(w, 1, 0, k ? 64'd10_000_000_000 : 64'd1000, 64'd10_000_000_000_000,
          64'd100_000_000_000_000, 64'd100_000_000_000_000, 4, 1000);
    for (int i = 0; i < 11; i++) reg_wr(12'h140 + 4 * i, w[i]);
    send(order(3, 4, 1, 100_000_000, 5000, settle_day(2)));
    while (msg_b1_seen < msg_sent) @(posedge clk);
    wait_cycles(LKP_OFS + 1);
    reg_write_strb(12'h1C4, 3, 4'hF, act, h);
    wait_cmd_clear(12'h1C4, 0, s);
    send(order(3, 4, 1, 100_000_000, 5000, settle_day(2)));
    wait_quiet();
  end

  // issuer: disable then enable issuer 1 between two orders of instrument 5
  for (int k = 0; k < 2; k++) begin
    w_iss(w, k, 64'd1_000_000_000_000_000);
    for (int i = 0; i < 3; i++) reg_wr(12'h180 + 4 * i, w[i]);
    send(order(4, 5, 0, 100_000_000, 5000, settle_day(2)));
    while (msg_b1_seen < msg_sent) @(posedge clk);
    wait_cycles(LKP_OFS + 1);
    reg_write_strb(12'h1C8, 1, 4'hF, act, h);
    wait_cmd_clear(12'h1C8, 0, s);
    send(order(4, 5, 0, 100_000_000, 5000, settle_day(2)));
    wait_quiet();
  end

  // commands back to back to one table: the second stalls until the first is written
  for (int i = 0; i < 4; i++) begin
    w_ins(w, 1, i, 2, 1, 2, 3_000_000 * i, dw(2032, 2, 29), dw(2020, 2, 29), dw(2020, 5, 31),
          99_000_000, 300);
    for (int j = 0; j < 7; j++) reg_wr(12'h100 + 4 * j, w[j]);
    reg_write_strb(12'h1C0, 8 + i, 4'hF, act, h);
  end
  wait_cmd_clear(12'h1C0, 0, s);
  for (int i = 0; i < 4; i++) check_readback(0, 8 + i);
  for (int i = 0; i < 4; i++) send(order_ok(5, 8 + i));
  wait_quiet();
  check_readback(0, 2);
  check_readback(1, 3);
  check_readback(2, 1);
  check_exposure();
endtask

// PARITY INJECTION, ONE TABLE AT A TIME

task automatic t_parity();
  bit [63:0] ra, rb;
  int perr;
  setup_basic();
  clear_parity_reg();
  check_parity_reg(0, 0, 0);

  // instrument 3
  reg_wr(12'h014, 32'h01);
  commit_ins_default(3);
  reg_check(12'h014, 32'h3F, 32'h00, "INJECT after a commit");
  send(order_ok(1, 3));
  wait_quiet();
  check_parity_reg(1, 0, 3);
  reg_check(12'h00C, 32'h2, 32'h2, "STATUS parity bit");
  check_readback(0, 3);
  clear_parity_reg();
  check_parity_reg(0, 0, 0);
  commit_ins_default(3);
  send(order_ok(1, 3));
  wait_quiet();
  check_parity_reg(0, 0, 0);
  check_readback(0, 3);

  // account 2
  reg_wr(12'h014, 32'h02);
  commit_acc_default(2);
  send(order_ok(2, 1));
  wait_quiet();
  check_parity_reg(1, 1, 2);
  check_readback(1, 2);
  clear_parity_reg();
  commit_acc_default(2);
  send(order_ok(2, 1));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // issuer 1, read through instrument 5
  reg_wr(12'h014, 32'h04);
  commit_iss(1, 1, 64'd1_000_000_000_000_000);
  send(order_ok(3, 5));
  wait_quiet();
  check_parity_reg(1, 2, 1);
  check_readback(2, 1);
  clear_parity_reg();
  commit_iss(1, 1, 64'd1_000_000_000_000_000);
  send(order_ok(3, 5));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // account exposure 4: set with bad parity, read, order, repair
  reg_wr(12'h014, 32'h08);
  xacc(1, 0, 4, 64'd123, 64'd456, ra, rb, perr);
  check_parity_reg(0, 0, 0);
  xacc(0, 0, 4, 0, 0, ra, rb, perr);
  check_parity_reg(1, 3, 4);
  clear_parity_reg();
  send(order_ok(4, 2));
  wait_quiet();
  check_parity_reg(1, 3, 4);
  clear_parity_reg();
  xacc(2, 0, 4, 64'd10, 64'd10, ra, rb, perr);
  check_parity_reg(1, 3, 4);
  clear_parity_reg();

  // the repairing set is itself an access to a bad word, so it reports parity once more
  xacc(1, 0, 4, 64'd1000, 64'd2000, ra, rb, perr);
  check_parity_reg(1, 3, 4);
  clear_parity_reg();
  xacc(0, 0, 4, 0, 0, ra, rb, perr);
  send(order_ok(4, 2));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // issuer exposure 2, read through instrument 6
  reg_wr(12'h014, 32'h10);
  xacc(1, 1, 2, 64'd777, 64'd0, ra, rb, perr);
  send(order_ok(5, 6));
  wait_quiet();
  check_parity_reg(1, 4, 2);
  clear_parity_reg();
  xacc(0, 1, 2, 0, 0, ra, rb, perr);
  clear_parity_reg();
  xacc(1, 1, 2, 64'd0, 64'd0, ra, rb, perr);
  check_parity_reg(1, 4, 2);
  clear_parity_reg();
  send(order_ok(5, 6));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // bucket: the next bucket write is bad, the next order of that account repairs it
  reg_wr(12'h014, 32'h20);
  wait_cycles(4);
  send(order_ok(6, 1));
  wait_quiet();
  reg_check(12'h014, 32'h3F, 32'h00, "INJECT after a bucket write");
  check_parity_reg(0, 0, 0);
  send(order_ok(6, 1));
  wait_quiet();
  check_parity_reg(1, 5, 6);
  clear_parity_reg();
  send(order_ok(6, 1));
  send(order_ok(6, 1));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // account exposure 3 and issuer exposure 3 both bad for one order of instrument 7: the
  // account word is recorded, then the issuer word once the account word is repaired
  reg_wr(12'h014, 32'h08);
  xacc(1, 0, 3, 64'd300, 64'd400, ra, rb, perr);
  reg_wr(12'h014, 32'h10);
  xacc(1, 1, 3, 64'd500, 64'd0, ra, rb, perr);
  reg_check(12'h014, 32'h3F, 32'h00, "INJECT after two exposure sets");
  check_parity_reg(0, 0, 0);
  send(order_ok(3, 7));
  wait_quiet();
  check_parity_reg(1, 3, 3);
  clear_parity_reg();
  xacc(1, 0, 3, 64'd0, 64'd0, ra, rb, perr);
  check_parity_reg(1, 3, 3);
  clear_parity_reg();
  send(order_ok(3, 7));
  wait_quiet();
  check_parity_reg(1, 4, 3);
  clear_parity_reg();
  xacc(1, 1, 3, 64'd0, 64'd0, ra, rb, perr);
  check_parity_reg(1, 4, 3);
  clear_parity_reg();
  send(order_ok(3, 7));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // two tables bad in one order: the lowest table ID is recorded
  reg_wr(12'h014, 32'h01);
  commit_ins_default(9);
  reg_wr(12'h014, 32'h02);
  commit_acc_default(7);
  send(order_ok(7, 9));
  wait_quiet();
  check_parity_reg(1, 0, 9);
  clear_parity_reg();
  commit_ins_default(9);
  commit_acc_default(7);
  send(order_ok(7, 9));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // writing zero leaves PARITY valid, writing one clears it
  reg_wr(12'h014, 32'h01);
  commit_ins_default(9);
  send(order_ok(1, 9));
  wait_quiet();
  reg_wr(12'h010, 0);
  check_parity_reg(1, 0, 9);
  clear_parity_reg();
  check_parity_reg(0, 0, 0);
  commit_ins_default(9);

  // INJECT is taken by a command whose index is out of range, so the next commit is clean
  reg_wr(12'h014, 32'h02);
  commit_acc(1 << ACCT_AW, 1, 0, 64'd1000, 64'd1000, 64'd1000, 64'd1000, 1, 1);
  reg_check(12'h014, 32'h3F, 32'h00, "INJECT after an out-of-range commit");
  commit_acc_default(2);
  send(order_ok(2, 1));
  wait_quiet();
  check_parity_reg(0, 0, 0);
  check_readback(1, 2);

  // an out-of-range account never reports parity
  send(order_ok(1 << ACCT_AW, 1));
  wait_quiet();
  check_parity_reg(0, 0, 0);
  check_counters();
  check_exposure();
endtask

// RESET IN MID-TRAFFIC

task automatic traffic_thread(int n);
  for (int i = 0; i < n && rst_n; i++) begin
    while (drv_q.size() > 3 && rst_n) @(posedge clk);
    if (!rst_n) break;
    if ($urandom % 4 == 0) send(rand_bad());
    else send(rand_order());
  end
endtask

task automatic t_reset_mid();
  for (int k = 0; k < 4; k++) begin
    setup_basic();
    bp_mode_pass = (k >= 2) ? 1 : 0;
    bp_pct_pass  = 40;
    fork
      traffic_thread(100000);
      begin
        int unsigned d;
        // register traffic that the reset cuts in the middle of an access
        while (k == 3 && rst_n) begin
          reg_rd(12'h400 + 4 * ($urandom % 20), d);
          reg_wr(12'h100 + 4 * ($urandom % 7), $urandom);
        end
      end
    join_none
    wait_cycles(150 + 97 * k + $urandom % 50);
    if (k == 1) begin
      // the reset falls on the third beat of a pass, whose first beat follows a cycle without one
      bit pass_before = 1'b1;
      forever begin
        @(posedge clk);
        if (m_pass_tvalid && m_pass_tready && !pass_before) break;
        pass_before = m_pass_tvalid;
      end
      wait_cycles(2);
    end
    // an order waits at the input port from inside reset through the sweep, and a register
    // access follows at once
    pulse_reset_order(2 + k, 1, 1);
    wait_cycles(2);
    disable fork;
    axil_abort();
    bp_mode_pass = 0;
    after_reset();
    check_order_at_sweep();
    wait_quiet();
  end
  setup_basic();
  for (int i = 0; i < 20; i++) send(rand_order());
  wait_quiet();
  check_counters();
  check_exposure();
endtask

// ACCESSES IN THE FIRST CYCLE AFTER RESET AND AFTER THE SWEEP

task automatic t_reset_first();
  int unsigned w[11];
  int unsigned d, prev;
  sptr_action act;
  longint h;
  setup_basic();
  send(order_ok(1, 1));
  wait_quiet();

  // order queued while reset is asserted, so tvalid is high from the first cycle
  pulse_reset_order(4, 1, 1);
  tick_calibrate();

  // a commit issued during the sweep completes after it
  w_iss(w, 1, 64'd5000);
  for (int i = 0; i < 3; i++) reg_wr(12'h180 + 4 * i, w[i]);
  reg_write_strb(12'h1C8, 0, 4'hF, act, h);
  prev = 0;
  while (!sweep_seen) begin
    reg_rd(12'h00C, d);
    if (prev[0] && !d[0]) begin
      $error("STATUS sweep bit fell");
      n_err++;
    end
    if (d[0] && !sweep_seen && cyc - rst_rise_cyc < sweep_cycles()) begin
      $error("STATUS shows the sweep ended after %0d cycles", cyc - rst_rise_cyc);
      n_err++;
    end
    prev = d;
  end
  reg_rd(12'h00C, d);
  reg_check(12'h000, 32'hFFFF_FFFF, 32'h5350_5452, "ID after the sweep");
  check_order_at_sweep();
  wait_quiet();
  check_readback(2, 0);
  tick_check();

  // a reset that hits during the sweep
  pulse_reset(3);
  wait_cycles(sweep_cycles() / 2);
  pulse_reset_order(3, 2, 2);
  after_reset();
  check_order_at_sweep();
  setup_basic();
  for (int i = 0; i < 10; i++) send(rand_order());
  wait_quiet();
  check_counters();
endtask

// FULL TABLE SIZES

task automatic t_full_sizes();
  int top_i, top_a, top_s;
  if (INSTR_AW != 14 || ACCT_AW != 12 || ISSUER_AW != 10) begin
    $error("full_sizes runs with the default table sizes only");
    n_err++;
    return;
  end
  top_i = (1 << INSTR_AW) - 1;
  top_a = (1 << ACCT_AW) - 1;
  top_s = (1 << ISSUER_AW) - 1;
  setup_basic();
  commit_iss(top_s, 1, 64'd1_000_000_000_000);
  commit_acc_default(top_a);
  commit_ins(top_i, 1, 3, 2, 1, top_s, 4_125_000, dw(2040, 2, 29), dw(2020, 2, 29),
             dw(2020, 5, 31), 100_000_000, 1000);
  send(order_ok(top_a, top_i));
  send(order_ok(top_a, top_i));
  send(order_ok(top_a + 1, top_i));
  send(order_ok(top_a, top_i + 1));
  send(order_ok(1, 1));
  for (int i = 0; i < 100; i++) send(rand_order());
  wait_quiet();
  check_readback(0, top_i);
  check_readback(1, top_a);
  check_readback(2, top_s);
  check_exposure();
  check_counters();
endtask

task automatic run_basic(input string name, output bit found);
  found = 1;
  case (name)
    "smoke": t_smoke();
    "registers": t_registers();
    "framing": t_framing();
    "crc_seq": t_crc_seq();
    "trunc_next": t_trunc_next();
    "commit_race": t_commit_race();
    "commit_window": t_commit_window();
    "parity": t_parity();
    "reset_mid": t_reset_mid();
    "reset_first": t_reset_first();
    "full_sizes": t_full_sizes();
    "ingress_wrap": t_ingress_wrap();
    "seq_traffic": t_seq_traffic();
    default: found = 0;
  endcase
endtask

// AN ORDER INSIDE A COMMIT'S FREE WINDOW SEES ONE WHOLE ENTRY

// Account 20 has a zero maximum notional, so every priced order is rejected with its amounts
// shown. Order C reads instrument 21 while it is rewritten; its record must carry the amounts
// of the whole old entry (as order D before the command) or of the whole new one (as the model
// gives it).
task automatic t_commit_window();
  int unsigned w_old[11], w_new[11];
  sptr_action act;
  longint h, s;
  sptr_exp_rec ec;
  bit [255:0] rec_d;
  int c_id, n_old, n_new;
  int unsigned sd;
  setup_basic();
  n_alt_seen = 0;
  sd = settle_day(4);
  commit_acc(20 % n_def_acc, 1, 0, 64'd10_000_000_000, 0, 64'd100_000_000_000_000, 64'd100_000_000_000_000, 4, 1000);
  for (int k = 0; k < 16; k++) begin
    w_ins(w_old, 1, k % 4, 1, 0, 1, 3_000_000 + 1000 * k, dw(2031, 6, 15), dw(2021, 6, 15),
          dw(2021, 12, 15), 100_000_000, 500);
    w_ins(w_new, 1, (k + 1) % 4, 2, 1, 2, 7_000_000 + 1000 * k, dw(2033, 3, 31),
          dw(2022, 3, 31), dw(2022, 6, 30), 100_000_000, 900);
    commit(0, 21, w_old);

    // D reads the old entry
    send(order(20 % n_def_acc, 21, 0, 100_000_000, 1_000_000, sd));
    wait_quiet();
    rec_d = last_rec;

    // C races the command
    for (int i = 0; i < 7; i++) reg_wr(12'h100 + 4 * i, w_new[i]);
    c_id = n_in_msgs;
    send(order(20 % n_def_acc, 21, 0, 100_000_000, 1_000_000, sd));
    wait_cycles(k % 8);
    reg_write_strb(12'h1C0, 21, 4'hF, act, h);
    wait_cmd_clear(12'h1C0, 0, s);
    while (!exp_has(c_id)) @(posedge clk);
    ec = exp_find(c_id);
    ec.has_alt = 1;
    ec.rec_alt = ec.rec;
    ec.rec_alt[191:64] = rec_d[191:64];

    // E reads the new entry
    send(order(20 % n_def_acc, 21, 0, 100_000_000, 1_000_000, sd));
    wait_quiet();
  end
  $display("commit window: %0d orders took the old entry where the model took the new one",
           n_alt_seen);
endtask

function automatic bit exp_has(int id);
  foreach (exp_q[i]) if (exp_q[i].id == id) return 1;
  return 0;
endfunction

function automatic sptr_exp_rec exp_find(int id);
  foreach (exp_q[i]) if (exp_q[i].id == id) return exp_q[i];
  return null;
endfunction

// INGRESS COUNT WRAP

// More than 65,536 messages, so the ingress count in the records wraps
task automatic t_ingress_wrap();
  setup_basic();
  for (int i = 0; i < 66000; i++) begin
    while (drv_q.size() > 4) @(posedge clk);
    if (i % 1000 == 0 || (i > 65530 && i < 65540)) send(rand_order());
    else send(runt(1));
  end
  wait_quiet();
  check_counters();
endtask

// SEQ_LAST WRITES UNDER TRAFFIC

// Orders arrive back to back while software moves the sequence state up and down, so writes
// land next to anchors on every cycle offset.
task automatic t_seq_traffic();
  int unsigned v;
  setup_basic();
  reg_wr(12'h01C, 1000);
  next_seq = 1000;
  wait_cycles(4);
  for (int round = 0; round < 60; round++) begin
    for (int i = 0; i < 6; i++) begin
      if (i == 2) send(runt(1 + $urandom % 3));
      send(order_ok($urandom % n_def_acc, $urandom % n_def_ins));
    end
    wait_cycles(8 + $urandom % 24);
    v = sptr_m_get_seq_last();
    case (round % 4)
      0: v = v + 2;
      1: v = v - 30;
      2: v = v + 5;
      default: ;
    endcase
    reg_wr(12'h01C, v);
  end
  wait_quiet();
  reg_check(12'h01C, 32'hFFFF_FFFF, sptr_m_get_seq_last(), "SEQ_LAST");
  check_counters();
endtask
