// DATES

function automatic int unsigned dw(int y, int m, int d);
  return (y << 16) | (m << 8) | d;
endfunction

function automatic bit is_leap(int y);
  return (y % 4 == 0 && y % 100 != 0) || (y % 400 == 0);
endfunction

function automatic int month_days(int y, int m);
  case (m)
    2: return is_leap(y) ? 29 : 28;
    4, 6, 9, 11: return 30;
    default: return 31;
  endcase
endfunction

function automatic int unsigned date_add(int unsigned d, int n);
  /* verilator no_inline_task */
  int y, m, dd;
  y  = d >> 16;
  m  = (d >> 8) & 8'hFF;
  dd = d & 8'hFF;
  for (int i = 0; i < n; i++) begin
    dd++;
    if (dd > month_days(y, m)) begin
      dd = 1;
      m++;
      if (m > 12) begin
        m = 1;
        y++;
      end
    end
  end
  return dw(y, m, dd);
endfunction

// Weekday from the days since 1900-01-01 (a Monday), counted here
function automatic int weekday_of(int unsigned d);
  /* verilator no_inline_task */
  int y, m, dd, n;
  y  = d >> 16;
  m  = (d >> 8) & 8'hFF;
  dd = d & 8'hFF;
  n  = 0;
  for (int k = 1900; k < y; k++) n += is_leap(k) ? 366 : 365;
  for (int k = 1; k < m; k++) n += month_days(y, k);
  n += dd - 1;
  return n % 7;
endfunction

function automatic int unsigned date_back(int unsigned d, int n);
  /* verilator no_inline_task */
  int y, m, dd;
  y  = d >> 16;
  m  = (d >> 8) & 8'hFF;
  dd = d & 8'hFF;
  for (int i = 0; i < n; i++) begin
    dd--;
    if (dd < 1) begin
      m--;
      if (m < 1) begin
        m = 12;
        y--;
      end
      dd = month_days(y, m);
    end
  end
  return dw(y, m, dd);
endfunction

// The k-th weekday on or after the business date, k from 0
function automatic int unsigned settle_day(int k);
  int unsigned d;
  int found;
  d = sh_busdate;
  found = -1;
  for (int i = 0; i <= 40; i++) begin
    if (weekday_of(d) < 5) begin
      found++;
      if (found == k) return d;
    end
    d = date_add(d, 1);
  end
  return d;
endfunction

// ORDERS

bit rsv_random = 1;
int unsigned next_seq;

function automatic void fix_crc(sptr_msg m);
  /* verilator no_inline_task */
  bit [63:0] b[8];
  if (m.data.size() < 8) return;
  for (int i = 0; i < 8; i++) b[i] = m.data[i];
  m.data[7][63:32] = crc32_order(b);
endfunction

function automatic void set_byte(sptr_msg m, int i, bit [7:0] v);
  m.data[i/8][8*(i%8)+:8] = v;
endfunction

function automatic sptr_msg mk_order(int acct, int instr, int side, int unsigned price,
                                     longint unsigned qty, int unsigned settle,
                                     int unsigned seq, bit [63:0] clid);
  sptr_msg m;
  bit [63:0] b[8];
  m = new();
  b[0] = {seq, acct[15:0], 8'd64, 8'h01};
  b[1] = {price, (rsv_random ? 8'($urandom) : 8'h00), side[7:0], instr[15:0]};
  b[2] = {(rsv_random ? 24'($urandom) : 24'h0), qty[39:0]};
  b[3] = {(rsv_random ? 32'($urandom) : 32'h0), settle};
  b[4] = clid;
  b[5] = rsv_random ? {32'($urandom), 32'($urandom)} : 64'h0;
  b[6] = rsv_random ? {32'($urandom), 32'($urandom)} : 64'h0;
  b[7] = rsv_random ? {32'h0, 32'($urandom)} : 64'h0;
  for (int i = 0; i < 8; i++) m.add_beat(b[i], 8'hFF, i == 7, 0);
  fix_crc(m);
  return m;
endfunction

// An order with the next sequence number
function automatic sptr_msg order(int acct, int instr, int side, int unsigned price,
                                  longint unsigned qty, int unsigned settle);
  next_seq++;
  return mk_order(acct, instr, side, price, qty, settle, next_seq,
                  {16'hC1D0, 16'(acct), 32'(next_seq)});
endfunction

// A plain order against the default tables
function automatic sptr_msg order_ok(int acct, int instr);
  return order(acct, instr, $urandom % 2, 100_000_000, 1000 + $urandom % 100000,
               settle_day(2 + $urandom % 10));
endfunction

// A message of n beats of random bytes, tlast on the last
function automatic sptr_msg runt(int n);
  sptr_msg m;
  m = new();
  for (int i = 0; i < n; i++) m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, i == n - 1, 0);
  return m;
endfunction

// Spread idle cycles inside a message
function automatic void add_gaps(sptr_msg m, int maxgap);
  for (int i = 1; i < m.data.size(); i++) m.gap[i] = $urandom % (maxgap + 1);
endfunction

// TABLES

int unsigned ins_def[7];
int unsigned acc_def[11];
int unsigned iss_def[3];

task automatic stage_and_command(int t, int idx, int unsigned w[11], int nwords,
                                 output sptr_action act, output longint h);
  bit [11:0] base;
  longint hh;
  base = (t == 0) ? 12'h100 : (t == 1) ? 12'h140 : 12'h180;
  for (int i = 0; i < nwords; i++) reg_wr(base + 4 * i, w[i]);
  reg_write_strb(12'h1C0 + 4 * t, idx, 4'hF, act, hh);
  h = hh;
endtask

// Cycle of the read that saw a command's busy bit clear
task automatic wait_cmd_clear(bit [11:0] addr, int bitpos, output longint seen);
  int unsigned d;
  bit [1:0] resp;
  bit [31:0] rd;
  longint c;
  seen = -1;
  for (int i = 0; i < 20000 && rst_n; i++) begin
    axil_read(addr, rd, resp, c);
    if (!rd[bitpos]) begin
      seen = cyc;
      return;
    end
  end
  $error("command at %03h still busy", addr);
  n_err++;
endtask

bit strict_windows = 1;

// Messages in the free window of an update to (kind, index)
task automatic check_window(int t, int idx, longint lo, longint hi, bit use_b0, string what);
  sptr_in_rec q[$];
  q = hist_q;
  foreach (in_q[i]) q.push_back(in_q[i]);
  foreach (q[i]) begin
    longint k;
    bit hit;
    if (q[i].nbeats < 2) continue;

    // a message rejected at the input never uses the entry
    if (q[i].reason >= 1 && q[i].reason <= 3) continue;
    if (q[i].done && q[i].nbeats < 8) continue;
    if (q[i].data[0][7:0] != 8'h01 || q[i].data[0][15:8] != 8'd64) continue;

    // out-of-range fields make the order UNKNOWN whatever the entry holds
    if (msg_instr(q[i]) >= (1 << INSTR_AW) && (t == 0 || t == 2 || t == 4)) continue;
    if (msg_acct(q[i]) >= (1 << ACCT_AW) && (t == 1 || t == 3)) continue;
    k = use_b0 ? q[i].b0 : q[i].b1;
    if (k < lo || k > hi) continue;
    hit = 0;
    case (t)
      0: hit = msg_instr(q[i]) == idx;
      1: hit = msg_acct(q[i]) == idx;
      2: hit = ins_issuer_of(msg_instr(q[i])) == idx;
      3: hit = msg_acct(q[i]) == idx;
      4: hit = ins_issuer_of(msg_instr(q[i])) == idx;
      default: ;
    endcase
    if (hit && strict_windows) begin
      $error("testbench stimulus: message %0d (account %0d instrument %0d, second beat %0d) in the free window [%0d, %0d] of %s %0d of table %0d",
             q[i].id, msg_acct(q[i]), msg_instr(q[i]), q[i].b1, lo, hi, what, idx, t);
      n_err++;
    end
  end
endtask

task automatic commit(int t, int idx, int unsigned w[11]);
  sptr_action act;
  longint h, s;
  int nwords;
  nwords = (t == 0) ? 7 : (t == 1) ? 11 : 3;
  stage_and_command(t, idx, w, nwords, act, h);
  wait_cmd_clear(12'h1C0 + 4 * t, 0, s);
  if (act != null) check_window(t, idx, h - LKP_OFS, s, 0, "commit");
endtask

function automatic void w_ins(output int unsigned w[11], input int en, int conv, int freq,
                              int eom, int issuer, int unsigned coupon, int unsigned mat,
                              int unsigned dated, int unsigned first, int unsigned refpx,
                              int collar);
  /* verilator no_inline_task */
  for (int i = 0; i < 11; i++) w[i] = 0;
  w[0] = (en & 1) | ((conv & 7) << 1) | ((freq & 3) << 4) | ((eom & 1) << 6) |
         ((issuer & 32'h3FF) << 16);
  w[1] = coupon;
  w[2] = mat;
  w[3] = dated;
  w[4] = first;
  w[5] = refpx;
  w[6] = collar & 16'hFFFF;
endfunction

function automatic void w_acc(output int unsigned w[11], input int en, int kill,
                              longint unsigned maxface, longint unsigned maxnot,
                              longint unsigned buylim, longint unsigned selllim, int rate,
                              int burst);
  /* verilator no_inline_task */
  w[0]  = (en & 1) | ((kill & 1) << 1);
  w[1]  = maxface[31:0];
  w[2]  = maxface[39:32];
  w[3]  = maxnot[31:0];
  w[4]  = maxnot[63:32];
  w[5]  = buylim[31:0];
  w[6]  = buylim[63:32];
  w[7]  = selllim[31:0];
  w[8]  = selllim[63:32];
  w[9]  = rate & 16'hFFFF;
  w[10] = burst & 16'hFFFF;
endfunction

function automatic void w_iss(output int unsigned w[11], input int en, longint unsigned lim);
  /* verilator no_inline_task */
  for (int i = 0; i < 11; i++) w[i] = 0;
  w[0] = en & 1;
  w[1] = lim[31:0];
  w[2] = lim[63:32];
endfunction

task automatic commit_ins(int idx, int en, int conv, int freq, int eom, int issuer,
                          int unsigned coupon, int unsigned mat, int unsigned dated,
                          int unsigned first, int unsigned refpx, int collar);
  int unsigned w[11];
  w_ins(w, en, conv, freq, eom, issuer, coupon, mat, dated, first, refpx, collar);
  commit(0, idx, w);
endtask

task automatic commit_acc(int idx, int en, int kill, longint unsigned maxface,
                          longint unsigned maxnot, longint unsigned buylim,
                          longint unsigned selllim, int rate, int burst);
  int unsigned w[11];
  w_acc(w, en, kill, maxface, maxnot, buylim, selllim, rate, burst);
  commit(1, idx, w);
endtask

task automatic commit_iss(int idx, int en, longint unsigned lim);
  int unsigned w[11];
  w_iss(w, en, lim);
  commit(2, idx, w);
endtask

// Default instrument i: conventions 0 to 4 in turn, semiannual, issuer i mod 4
task automatic commit_ins_default(int i);
  commit_ins(i, 1, i % 5, 1, 0, i % 4, 2_500_000 + 250_000 * (i % 16), dw(2031, 6, 15),
             dw(2021, 6, 15), dw(2021, 12, 15), 100_000_000, 500);
endtask

task automatic commit_acc_default(int i);
  commit_acc(i, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000,
             64'd100_000_000_000_000, 64'd100_000_000_000_000, 4, 1000);
endtask

// Business date, tables and kill release used by most tests
int n_def_ins = 16;
int n_def_acc = 8;
int n_def_iss = 4;

task automatic setup_basic();
  reg_wr(12'h018, dw(2026, 12, 21));
  for (int i = 0; i < n_def_iss; i++) commit_iss(i, 1, 64'd1_000_000_000_000_000);
  for (int i = 0; i < n_def_acc; i++) commit_acc_default(i);
  for (int i = 0; i < n_def_ins; i++) commit_ins_default(i);
  reg_wr(12'h008, 0);
  wait_quiet();
endtask

// Compare a table entry read back through the register port with the model
task automatic check_readback(int t, int idx);
  int unsigned d, mv;
  int perr, nwords;
  sptr_action act;
  longint h, s;
  bit [11:0] base;
  bit [11:0] cmd;
  wait_quiet();
  nwords = (t == 0) ? 7 : (t == 1) ? 11 : (t == 2) ? 3 : 6;
  base = (t == 0) ? 12'h200 : (t == 1) ? 12'h240 : (t == 2) ? 12'h280 : 12'h2C0;
  cmd = (t == 6) ? 12'h1CC : 12'h1C0 + 4 * t;
  reg_write_strb(cmd, 32'h8000_0000 | idx, 4'hF, act, h);
  wait_cmd_clear(cmd, 0, s);
  for (int w = 0; w < nwords; w++) begin
    sptr_m_readback(t, idx, w, mv, perr);
    reg_rd(base + 4 * w, d);
    if (d !== mv) begin
      $error("read-back table %0d entry %0d word %0d: %h, model %h", t, idx, w, d, mv);
      n_err++;
    end
  end
  sptr_m_readback(t, idx, 0, mv, perr);
  reg_rd(cmd, d);
  if (d[1] !== (perr != 0)) begin
    $error("read-back parity bit of table %0d entry %0d: %b, model %0d", t, idx, d[1], perr);
    n_err++;
  end
endtask

// EXPOSURE ACCESS

// Issue an access, wait for it, and compare its results with the model
task automatic xacc(int op, int target, int idx, bit [63:0] a, bit [63:0] b,
                    output bit [63:0] ra, output bit [63:0] rb, output int perr);
  sptr_action act;
  longint h, s;
  int unsigned lo, hi, st;
  reg_wr(12'h310, a[31:0]);
  reg_wr(12'h314, a[63:32]);
  reg_wr(12'h318, b[31:0]);
  reg_wr(12'h31C, b[63:32]);
  reg_write_strb(12'h300, (target[1] << 19) | (op << 17) | (target[0] << 16) |
                 (idx & ((target == 2) ? 14'h3FFF : 12'hFFF)), 4'hF, act, h);
  wait_cmd_clear(12'h304, 0, s);
  reg_rd(12'h320, lo);
  reg_rd(12'h324, hi);
  ra = {hi, lo};
  reg_rd(12'h328, lo);
  reg_rd(12'h32C, hi);
  rb = {hi, lo};
  reg_rd(12'h304, st);
  perr = st[1];
  if (act == null) return;
  check_window(3 + target, idx, h - 43, s, 1, "exposure access");
  while (!act.applied && rst_n) @(posedge clk);
  if (!rst_n) return;
  if ((st[1] != 0) !== (act.perr != 0)) begin
    $error("exposure access op %0d target %0d index %0d: parity bit %0d, model %0d", op, target,
           idx, st[1], act.perr);
    n_err++;
  end
  if (ra !== act.ra) begin
    $error("exposure access op %0d target %0d index %0d: RA %0d, model %0d", op, target, idx, ra,
           act.ra);
    n_err++;
  end
  if (rb !== act.rb) begin
    $error("exposure access op %0d target %0d index %0d: RB %0d, model %0d", op, target, idx, rb,
           act.rb);
    n_err++;
  end
endtask

task automatic xacc_read(int target, int idx);
  bit [63:0] ra, rb;
  int perr;
  xacc(0, target, idx, 0, 0, ra, rb, perr);
endtask

// Read every touched account and issuer and compare with the model's running sums
task automatic check_exposure();
  int keys[$];
  wait_quiet();
  foreach (touched_acct[k]) keys.push_back(k);
  foreach (keys[i]) xacc_read(0, keys[i]);
  keys.delete();
  foreach (touched_issuer[k]) keys.push_back(k);
  foreach (keys[i]) xacc_read(1, keys[i]);
endtask

// COUNTERS AND PARITY STATUS

task automatic check_counters();
  wait_quiet();
  for (int r = 0; r < 20; r++) reg_check(12'h400 + 4 * r, 32'hFFFF_FFFF, tally[r], "counter");
endtask

task automatic check_parity_reg(bit valid, int t, int idx);
  int unsigned d;
  reg_rd(12'h010, d);
  if (d[0] !== valid || (valid && (d[7:4] !== t[3:0] || d[31:16] !== idx[15:0]))) begin
    $error("PARITY reads %h, expected valid %0d table %0d index %0d", d, valid, t, idx);
    n_err++;
  end
endtask

task automatic clear_parity_reg();
  reg_wr(12'h010, 1);
endtask

// RESET

task automatic flush_tb_state();
  in_q.delete();
  cur_in = null;
  exp_q.delete();
  act_q.delete();
  hist_q.delete();
  out_active = 0;
  missed_id = -1;
  out_beat = 0;
  pass_hold = 0;
  rej_hold = 0;
  prev_done = -1000;
  in_msg = 0;
  ring_used = 0;
  desc_used = 0;
  full_hist = 0;
  tick_cal = 0;
  tick_cal_req = 0;
  tick_hist.delete();
  m_tick = 0;
  m_pcnt = 0;
  prescale_now = 0;
  prescale_pend = 0;
  sweep_seen = 0;
  sh_control = 1;
  sh_busdate = 0;
  sh_prescale = 0;
  sh_inject = 0;
  for (int t = 0; t < 3; t++) for (int w = 0; w < 11; w++) sh_stage[t][w] = 0;
  sh_xacc_a_lo = 0;
  sh_xacc_a_hi = 0;
  sh_xacc_b_lo = 0;
  sh_xacc_b_hi = 0;
  next_seq = 0;
  n_in_msgs = 0;
  msg_started = 0;
  msg_sent = 0;
  msg_b1_seen = 0;
  for (int i = 0; i < 32; i++) tally[i] = 0;
  touched_acct.delete();
  touched_issuer.delete();
  lock_acct.delete();
  lock_instr.delete();
  lock_issuer.delete();
  tb_ins.delete();
  tb_acc.delete();
  tb_iss.delete();
  for (int w = 0; w < 6; w++) sh_oot_stage[w] = 0;
  venue_flush();
  if (GATE_X) sptr_m_reset_x(INSTR_AW, ACCT_AW, ISSUER_AW, HANDLE_AW);
  else sptr_m_reset(INSTR_AW, ACCT_AW, ISSUER_AW);
endtask

// Assert reset in the middle of a cycle, hold it, release it in the middle of a cycle
task automatic pulse_reset(int hold);
  #3;
  rst_n = 0;
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  s_axil_arvalid <= 0;
  flush_tb_state();
  repeat (hold) @(posedge clk);
  #7;
  rst_n = 1;
endtask

// The same, with an order offered on the input port from inside reset
task automatic pulse_reset_order(int hold, int acct, int instr);
  sptr_msg m;
  #3;
  rst_n = 0;
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  s_axil_arvalid <= 0;
  flush_tb_state();
  drv_pending = drv_pending - drv_q.size();
  drv_q.delete();
  m = order_ok(acct, instr);
  m.gap[0] = 0;
  drv_keep_in_reset = 1;
  send(m);
  repeat (hold) @(posedge clk);
  #7;
  if (s_ord_tvalid !== 1'b1) begin
    $error("testbench: order not on the input port when reset ends");
    n_err++;
  end
  rst_n = 1;
  drv_keep_in_reset = 0;
endtask

// The order offered through reset is taken in the cycle the sweep ends, as its first beat
task automatic check_order_at_sweep();
  sptr_in_rec first;
  while (!sweep_seen) @(posedge clk);
  @(posedge clk);
  first = null;
  foreach (hist_q[i]) if (hist_q[i].id == 0) first = hist_q[i];
  foreach (in_q[i]) if (in_q[i].id == 0) first = in_q[i];
  if (first == null) begin
    $error("order offered through reset not taken when the sweep ended");
    n_err++;
  end else if (first.b0 != sweep_cyc) begin
    $error("order offered through reset taken at cycle %0d, sweep ended at %0d", first.b0,
           sweep_cyc);
    n_err++;
  end
endtask

// After reset: calibrate the tick mirror with the first register access, then wait the sweep
task automatic after_reset();
  int unsigned d;
  tick_calibrate();
  reg_check(12'h000, 32'hFFFF_FFFF, 32'h5350_5452, "ID after reset");
  while (!sweep_seen) @(posedge clk);
  reg_check(12'h00C, 32'h1, 32'h1, "STATUS after the sweep");
  tick_check();
endtask

task automatic tb_reset();
  pulse_reset(5);
  after_reset();
endtask

// REPORT

task automatic final_report();
  string line;
  $display("messages in %0d, passes out %0d, rejects out %0d", n_in_msgs, n_pass_out, n_rej_out);
  line = "records by reason since the last reset:";
  for (int r = 0; r < 20; r++) if (tally[r] != 0) line = {line, $sformatf(" %0d:%0d", r, tally[r])};
  $display("%s", line);
  if (n_out > 0)
    $display("latency min %0d max %0d spread %0d over %0d records", lat_min, lat_max,
             lat_max - lat_min, n_out);
  venue_report();
endtask

task automatic end_test();
  wait_quiet();
  if (exp_q.size() != 0 || in_q.size() != 0) begin
    $error("records outstanding at the end: %0d expected, %0d at the input", exp_q.size(),
           in_q.size());
    n_err++;
  end
  final_report();
  if (n_err == 0) $display("TEST PASSED");
  else $display("TEST FAILED with %0d errors", n_err);
  $finish;
endtask

// RANDOM STIMULUS

// Valid-looking order over configured entries that no update holds locked
function automatic sptr_msg rand_order();
  int acct, instr, tries;
  int unsigned px;
  longint unsigned qty;
  int keys_a[$], keys_i[$];
  foreach (tb_acc[k]) if (!lock_acct.exists(k) || lock_acct[k] == 0) keys_a.push_back(k);
  foreach (tb_ins[k])
    if ((!lock_instr.exists(k) || lock_instr[k] == 0) &&
        (!lock_issuer.exists(ins_issuer_of(k)) || lock_issuer[ins_issuer_of(k)] == 0))
      keys_i.push_back(k);
  acct  = (keys_a.size() > 0) ? keys_a[$urandom % keys_a.size()] : (1 << ACCT_AW) - 1;
  instr = (keys_i.size() > 0) ? keys_i[$urandom % keys_i.size()] : (1 << INSTR_AW) - 1;
  if (tb_ins.exists(instr)) px = tb_ins[instr][5];
  else px = 100_000_000;
  if (px == 0) px = 100_000_000;
  px  = px - px / 50 + ($urandom % (px / 25 + 1));
  qty = (longint'($urandom % 2_000) + 1) * 1000;
  if ($urandom % 16 == 0) qty = longint'($urandom) * 64 + $urandom % 1000;
  if ($urandom % 8 == 0)
    return order(acct, instr, $urandom % 2, px, qty, date_add(date_back(sh_busdate, 5),
                                                                   $urandom % 45));
  return order(acct, instr, $urandom % 2, px, qty, settle_day($urandom % 20));
endfunction

// A malformed or unusual message of any kind
function automatic sptr_msg rand_bad();
  sptr_msg m;
  int k;
  k = $urandom % 10;
  case (k)
    0: m = runt(1 + $urandom % 7);
    1: begin
      int crc_bit;
      m = rand_order();
      crc_bit = 32 + $urandom % 32;
      m.data[7][crc_bit] ^= 1;
    end
    2: begin
      m = rand_order();
      set_byte(m, 0, $urandom % 4);
      fix_crc(m);
    end
    3: begin
      m = rand_order();
      set_byte(m, 1, 32 + $urandom % 64);
      fix_crc(m);
    end
    4: begin
      m = rand_order();
      set_byte(m, 10, 2 + $urandom % 200);
      fix_crc(m);
    end
    5: begin
      m = rand_order();
      m.keep[$urandom%8] = 8'($urandom) & 8'hFE;
    end
    6: begin
      m = rand_order();
      m.last[7] = 0;
      for (int i = 0; i < 1 + $urandom % 4; i++)
        m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, 0, 0);
      m.last[m.last.size()-1] = 1;
    end
    7: begin
      m = rand_order();
      m.data[0][63:32] = next_seq - 1 - $urandom % 3;
      fix_crc(m);
    end
    8: begin
      m = rand_order();
      m.data[2][39:0] = 0;
      fix_crc(m);
    end
    default: begin
      m = rand_order();
      m.data[0][31:16] = (1 << ACCT_AW) + $urandom % 100;
      fix_crc(m);
    end
  endcase
  return m;
endfunction

// Random table entries over a reduced index range, some of them odd
task automatic random_tables(int n_ins, int n_acc, int n_iss);
  int unsigned w[11];
  int y, mo, d;
  int unsigned mat, dated, first;
  for (int i = 0; i < n_iss; i++)
    commit_iss(i, ($urandom % 8) != 0, 64'd2_000_000_000 + longint'($urandom % 20_000) * 1_000_000);
  for (int i = 0; i < n_acc; i++)
    commit_acc(i, ($urandom % 10) != 0, ($urandom % 8) == 0,
               64'd100_000 + longint'($urandom % 3_000_000),
               64'd10_000_000 + longint'($urandom % 300_000_000),
               64'd500_000_000 + longint'($urandom % 5_000) * 1_000_000,
               64'd500_000_000 + longint'($urandom % 5_000) * 1_000_000, 1 + $urandom % 3,
               ($urandom % 2) ? 2 + $urandom % 8 : 5 + $urandom % 60);
  for (int i = 0; i < n_ins; i++) begin
    y = 2027 + $urandom % 20;
    mo = 1 + $urandom % 12;
    d = 1 + $urandom % month_days(y, mo);
    if ($urandom % 4 == 0) d = month_days(y, mo);
    mat = dw(y, mo, d);
    if ($urandom % 10 == 0) mat = date_add(sh_busdate, $urandom % 40);
    dated = dw(2015 + $urandom % 11, 1 + $urandom % 12, 1 + $urandom % 28);
    first = date_add(dated, 30 + $urandom % 300);
    if ($urandom % 8 == 0) first = date_add(sh_busdate, $urandom % 60);
    commit_ins(i, ($urandom % 12) != 0, ($urandom % 9 == 0) ? 5 + $urandom % 3 : $urandom % 5,
               $urandom % 4, $urandom % 2, $urandom % (n_iss + 1), $urandom % 12_000_000, mat,
               dated, first, 80_000_000 + $urandom % 40_000_000, 50 + $urandom % 600);
  end
endtask

// UPDATES DURING TRAFFIC


// Commit while random traffic runs: orders keep away from the entry until busy is seen clear
task automatic commit_in_traffic(int t, int idx, int unsigned w[11]);
  int n_before;
  if (t == 0) lock_instr[idx] = lock_instr.exists(idx) ? lock_instr[idx] + 1 : 1;
  if (t == 1) lock_acct[idx] = lock_acct.exists(idx) ? lock_acct[idx] + 1 : 1;
  if (t == 2) lock_issuer[idx] = lock_issuer.exists(idx) ? lock_issuer[idx] + 1 : 1;
  n_before = msg_sent;
  while (msg_b1_seen < n_before && rst_n) @(posedge clk);

  // reports on the instrument sent before the lock have their lookup behind them
  if (GATE_X && t == 0) begin
    n_before = rpt_sent;
    while (n_rpt_in < n_before && rst_n) @(posedge clk);
    wait_cycles(8);
  end
  wait_cycles(LKP_OFS + 2);
  commit(t, idx, w);
  @(posedge clk);

  // orders that looked up the old entry are still ahead of the model, and a report on the
  // instrument must not be classified before them
  if (GATE_X && t == 0) wait_cycles(48);
  if (t == 0) lock_instr[idx]--;
  if (t == 1) lock_acct[idx]--;
  if (t == 2) lock_issuer[idx]--;
endtask

// Exposure access while random traffic runs
task automatic xacc_in_traffic(int op, int target, int idx, bit [63:0] a, bit [63:0] b);
  int n_before;
  bit [63:0] ra, rb;
  int perr;
  if (target == 0) lock_acct[idx] = lock_acct.exists(idx) ? lock_acct[idx] + 1 : 1;
  else lock_issuer[idx] = lock_issuer.exists(idx) ? lock_issuer[idx] + 1 : 1;
  n_before = msg_sent;
  while (msg_started < n_before && rst_n) @(posedge clk);

  // reports sent before the lock have their exposure stage behind them
  if (GATE_X) begin
    n_before = rpt_sent;
    while (n_rpt_in < n_before && rst_n) @(posedge clk);
    wait_cycles(RPT_APPLY_LAG + 4);
  end
  wait_cycles(48);
  xacc(op, target, idx, a, b, ra, rb, perr);
  @(posedge clk);
  if (target == 0) lock_acct[idx]--;
  else lock_issuer[idx]--;
endtask

// Notional of an order from the model's own calendar and amount functions
task automatic model_notional(int instr, longint unsigned qty, int unsigned price,
                              int unsigned settle, output longint unsigned notional);
  int unsigned w0, prev, next, start;
  int n, d;
  longint unsigned prin, accr;
  w0 = tb_ins[instr][0];
  sptr_m_coupon_dates(settle, tb_ins[instr][2], (w0 >> 4) & 3, (w0 >> 6) & 1, prev, next);
  start = (settle < tb_ins[instr][4]) ? tb_ins[instr][3] : prev;
  sptr_m_day_count((w0 >> 1) & 7, (w0 >> 4) & 3, start, settle, prev, next, n, d);
  sptr_m_amounts(qty, price, tb_ins[instr][1], n, d, prin, accr);
  notional = prin + accr;
endtask

// Send and let it all drain
task automatic send_all(sptr_msg q[$]);
  foreach (q[i]) send(q[i]);
  wait_quiet();
endtask
