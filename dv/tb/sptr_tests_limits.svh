// EXACT LIMITS

localparam longint unsigned BIG = 64'd100_000_000_000_000;

// Instrument 20: no coupon and a wide collar, so an order's notional is its principal
task automatic commit_ins_plain(int idx, int issuer);
  commit_ins(idx, 1, 2, 1, 0, issuer, 0, dw(2035, 6, 15), dw(2020, 6, 15), dw(2020, 12, 15),
             100_000_000, 65535);
endtask

task automatic t_limit_exact();
  longint unsigned n1, n2;
  int unsigned s;
  bit [63:0] ra, rb;
  int perr;
  setup_basic();
  s = settle_day(3);

  // buy side taken exactly to its limit by the first of two back-to-back orders
  model_notional(2, 1_000_000, 100_000_000, s, n1);
  commit_acc(1, 1, 0, 64'd10_000_000_000, BIG, n1, BIG, 4, 1000);
  send(order(1, 2, 0, 100_000_000, 1_000_000, s));
  send(order(1, 2, 0, 100_000_000, 1000, s));
  send(order(1, 2, 1, 100_000_000, 1000, s));
  wait_quiet();

  // sell side, with accrued interest under each convention
  for (int c = 0; c < 5; c++) begin
    model_notional(c, 777_000, 99_500_000, s, n1);
    model_notional(c + 5, 3_000, 100_500_000, s, n2);
    commit_acc(2, 1, 0, 64'd10_000_000_000, BIG, BIG, n1 + n2, 4, 1000);
    xacc(1, 0, 2, 0, 0, ra, rb, perr);
    send(order(2, c, 1, 99_500_000, 777_000, s));
    send(order(2, c + 5, 1, 100_500_000, 3_000, s));
    send(order(2, c, 1, 99_500_000, 1, s));
    wait_quiet();
  end

  // one cent of headroom, used by a one-cent order, then none left
  commit_ins_plain(20, 0);
  commit_acc(3, 1, 0, 64'd10_000_000_000, BIG, 64'd5_000_000, BIG, 4, 1000);
  xacc(1, 0, 3, 64'd4_999_999, 0, ra, rb, perr);
  send(order(3, 20, 0, 1_000_000, 1, s));
  send(order(3, 20, 0, 1_000_000, 1, s));
  send(order(3, 20, 0, 1_000_000, 0, s));
  wait_quiet();

  // limits at the top of the 64-bit range: the sum must not wrap
  commit_iss(0, 1, 64'hFFFF_FFFF_FFFF_FFFF);
  commit_acc(4, 1, 0, 64'd10_000_000_000, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF,
             64'hFFFF_FFFF_FFFF_FFFF, 4, 1000);
  xacc(1, 0, 4, 64'hFFFF_FFFF_FFFF_FF00, 64'hFFFF_FFFF_FFFF_FFFF, ra, rb, perr);
  xacc(1, 1, 0, 0, 0, ra, rb, perr);
  send(order(4, 20, 0, 1_000_000, 255, s));
  send(order(4, 20, 0, 1_000_000, 1, s));
  send(order(4, 20, 1, 1_000_000, 1, s));
  send(order(4, 20, 0, 100_000_000, 1_000_000, s));
  wait_quiet();
  xacc(1, 0, 4, 0, 0, ra, rb, perr);
  xacc(1, 1, 0, 64'hFFFF_FFFF_FFFF_FFF0, 0, ra, rb, perr);
  send(order(4, 20, 0, 1_000_000, 15, s));
  send(order(4, 20, 0, 1_000_000, 1, s));
  send(order(4, 20, 1, 100_000_000, 1_000_000, s));
  wait_quiet();
  xacc(1, 1, 0, 0, 0, ra, rb, perr);
  check_exposure();
  check_counters();
endtask

task automatic t_issuer_limit();
  longint unsigned n1, n2;
  int unsigned s;
  bit [63:0] ra, rb;
  int perr;
  setup_basic();
  s = settle_day(4);
  model_notional(3, 400_000, 101_000_000, s, n1);
  model_notional(7, 250_000, 98_000_000, s, n2);
  commit_iss(3, 1, n1 + n2);
  send(order(1, 3, 0, 101_000_000, 400_000, s));
  send(order(2, 7, 1, 98_000_000, 250_000, s));
  send(order(3, 11, 0, 100_000_000, 1000, s));
  send(order(4, 15, 1, 100_000_000, 1000, s));
  wait_quiet();
  xacc_read(1, 3);

  // release by software, then the same orders fit again
  xacc(2, 1, 3, -n1, 0, ra, rb, perr);
  send(order(5, 3, 1, 101_000_000, 400_000, s));
  send(order(5, 11, 0, 100_000_000, 1000, s));
  wait_quiet();
  xacc(1, 1, 3, 0, 0, ra, rb, perr);
  send(order(6, 15, 0, 100_000_000, 1000, s));
  wait_quiet();

  // the issuer limit holds across accounts under random orders
  commit_iss(3, 1, 64'd2_000_000_000);
  for (int i = 0; i < 60; i++)
    send(order(i % n_def_acc, 3 + 4 * ($urandom % 4), $urandom % 2, 100_000_000,
               1000 * (1 + $urandom % 5000), s));
  wait_quiet();
  check_exposure();
  check_counters();
endtask

// EVERY REASON CODE

task automatic t_limit_reasons();
  int unsigned s, sat;
  longint unsigned n1;
  setup_basic();
  s = settle_day(2);

  // KILL_GLOBAL
  reg_wr(12'h008, 1);
  wait_cycles(2);
  send(order_ok(1, 1));
  wait_quiet();
  reg_wr(12'h008, 0);

  // UNKNOWN: account and instrument out of range, disabled entries, issuer out of range
  send(order_ok(1 << ACCT_AW, 1));
  send(order_ok(65535, 1));
  send(order_ok(1, 1 << INSTR_AW));
  send(order_ok(1, 65535));
  commit_acc(10, 0, 0, 64'd10_000_000_000, BIG, BIG, BIG, 4, 1000);
  send(order_ok(10, 1));
  send(order_ok(1, 30));
  commit_ins(31, 1, 2, 1, 0, 1000, 1_000_000, dw(2030, 1, 15), dw(2020, 1, 15),
             dw(2020, 7, 15), 100_000_000, 500);
  send(order_ok(1, 31));
  commit_ins(32, 1, 2, 1, 0, 9, 1_000_000, dw(2030, 1, 15), dw(2020, 1, 15), dw(2020, 7, 15),
             100_000_000, 500);
  send(order_ok(1, 32));
  commit_iss(9, 1, BIG);
  send(order_ok(1, 32));
  wait_quiet();

  // KILL_ACCOUNT
  commit_acc(11, 1, 1, 64'd10_000_000_000, BIG, BIG, BIG, 4, 1000);
  send(order_ok(11, 1));
  commit_acc(11, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 4, 1000);
  send(order_ok(11, 1));
  wait_quiet();

  // DATE_QTY: impossible settlement, zero quantity, before the dated date, bad table dates
  send(order(1, 1, 0, 100_000_000, 1000, dw(2026, 2, 29)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2026, 12, 32)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2026, 13, 1)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2300, 1, 2)));
  send(order(1, 1, 0, 100_000_000, 0, s));
  commit_ins(33, 1, 0, 1, 0, 1, 3_000_000, dw(2035, 1, 15), dw(2027, 1, 15), dw(2027, 7, 15),
             100_000_000, 500);
  send(order_ok(1, 33));
  commit_ins(34, 1, 0, 1, 0, 1, 3_000_000, dw(2035, 2, 30), dw(2020, 1, 15), dw(2020, 7, 15),
             100_000_000, 500);
  send(order_ok(1, 34));
  commit_ins(35, 1, 0, 1, 0, 1, 3_000_000, dw(2035, 1, 15), dw(2020, 0, 15), dw(2020, 7, 15),
             100_000_000, 500);
  send(order_ok(1, 35));
  commit_ins(36, 1, 0, 1, 0, 1, 3_000_000, dw(2035, 1, 15), dw(2020, 1, 15), dw(1899, 7, 15),
             100_000_000, 500);
  send(order_ok(1, 36));
  wait_quiet();
  reg_wr(12'h018, dw(2026, 2, 30));
  wait_cycles(2);
  send(order_ok(1, 1));
  wait_quiet();
  reg_wr(12'h018, dw(2026, 12, 21));

  // UNSUPPORTED: undefined conventions, ACT/ACT ICMA before the first coupon
  for (int c = 5; c < 8; c++) begin
    commit_ins(37, 1, c, 1, 0, 1, 3_000_000, dw(2035, 1, 15), dw(2020, 1, 15),
               dw(2020, 7, 15), 100_000_000, 500);
    send(order_ok(1, 37));
    wait_quiet();
  end
  commit_ins(38, 1, 4, 1, 0, 1, 3_000_000, dw(2035, 1, 15), dw(2026, 6, 1), dw(2027, 3, 1),
             100_000_000, 500);
  send(order_ok(1, 38));
  commit_ins(39, 1, 2, 1, 0, 1, 3_000_000, dw(2035, 1, 15), dw(2026, 6, 1), dw(2027, 3, 1),
             100_000_000, 500);
  send(order_ok(1, 39));
  wait_quiet();

  // SETTLE_WINDOW, SETTLE_WEEKEND, SETTLE_MATURITY
  send(order(1, 1, 0, 100_000_000, 1000, dw(2026, 12, 18)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2026, 12, 21)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2027, 1, 20)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2027, 1, 21)));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2027, 1, 22)));
  sat = dw(2026, 12, 26);
  send(order(1, 1, 0, 100_000_000, 1000, sat));
  send(order(1, 1, 0, 100_000_000, 1000, dw(2026, 12, 27)));
  commit_ins(40, 1, 2, 1, 0, 1, 3_000_000, dw(2026, 12, 28), dw(2020, 6, 28), dw(2020, 12, 28),
             100_000_000, 500);
  send(order(1, 40, 0, 100_000_000, 1000, dw(2026, 12, 24)));
  send(order(1, 40, 0, 100_000_000, 1000, dw(2026, 12, 28)));
  send(order(1, 40, 0, 100_000_000, 1000, dw(2026, 12, 29)));
  wait_quiet();

  // MAX_FACE at and above the limit
  commit_acc(12, 1, 0, 64'd50_000, BIG, BIG, BIG, 4, 1000);
  send(order(12, 1, 0, 100_000_000, 50_000, s));
  send(order(12, 1, 0, 100_000_000, 50_001, s));
  send(order(12, 1, 0, 100_000_000, 64'hFF_FFFF_FFFF, s));

  // PRICE_COLLAR at and beyond 500 bp of 100
  send(order(13 % n_def_acc, 1, 0, 105_000_000, 1000, s));
  send(order(1, 1, 0, 105_000_001, 1000, s));
  send(order(1, 1, 0, 95_000_000, 1000, s));
  send(order(1, 1, 0, 94_999_999, 1000, s));
  send(order(1, 1, 0, 0, 1000, s));
  send(order(1, 1, 0, 32'hFFFF_FFFF, 1000, s));

  // collar products at their widest: reference 0xFFFFFFFF and a price of zero
  commit_ins(41, 1, 2, 1, 0, 1, 0, dw(2035, 1, 15), dw(2020, 1, 15), dw(2020, 7, 15),
             32'hFFFF_FFFF, 10000);
  send(order(1, 41, 0, 0, 1000, s));
  send(order(1, 41, 0, 1, 1000, s));
  wait_quiet();
  commit_ins(41, 1, 2, 1, 0, 1, 0, dw(2035, 1, 15), dw(2020, 1, 15), dw(2020, 7, 15),
             32'hFFFF_FFFF, 9999);
  send(order(1, 41, 0, 0, 1000, s));
  send(order(1, 41, 0, 32'hFFFF_FFFF, 1000, s));
  wait_quiet();
  commit_ins(41, 1, 2, 1, 0, 1, 0, dw(2035, 1, 15), dw(2020, 1, 15), dw(2020, 7, 15),
             32'd1, 65535);
  send(order(1, 41, 0, 32'hFFFF_FFFF, 1000, s));
  send(order(1, 41, 0, 7, 1000, s));
  send(order(1, 41, 0, 6, 1000, s));
  wait_quiet();

  // MAX_NOTIONAL at and above the limit
  model_notional(2, 300_000, 100_000_000, s, n1);
  commit_acc(14, 1, 0, 64'd10_000_000_000, n1, BIG, BIG, 4, 1000);
  send(order(14, 2, 0, 100_000_000, 300_000, s));
  send(order(14, 2, 1, 100_000_000, 300_001, s));

  // RATE: a bucket that never fills
  commit_acc(15, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 0, 1000);
  send(order_ok(15, 1));
  wait_quiet();

  // ACCOUNT_LIMIT and ISSUER_LIMIT
  commit_acc(16, 1, 0, 64'd10_000_000_000, BIG, 64'd1000, BIG, 4, 1000);
  send(order(16, 1, 0, 100_000_000, 1000, s));
  send(order(16, 1, 0, 100_000_000, 100_000, s));
  commit_iss(2, 1, 64'd100);
  send(order(1, 2, 0, 100_000_000, 10_000, s));
  wait_quiet();
  for (int r = 4; r <= 18; r++) begin
    if (r == RSN_PARITY) continue;
    if (tally[r] == 0) begin
      $error("reason %0d never produced", r);
      n_err++;
    end
  end
  check_counters();
  check_exposure();
endtask

// A LIMIT COMMIT BETWEEN TWO ORDERS OF ONE ACCOUNT

task automatic t_limit_commit();
  int unsigned w[11];
  longint unsigned n1;
  int unsigned s;
  sptr_action act;
  longint h, hs;
  longint unsigned lims[4];
  setup_basic();
  s = settle_day(3);
  model_notional(2, 500_000, 100_000_000, s, n1);
  lims = '{n1 * 2 - 1, n1 * 2, n1 * 3, 0};
  foreach (lims[k]) begin
    commit_acc(5, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 4, 1000);
    begin
      bit [63:0] ra, rb;
      int perr;
      xacc(1, 0, 5, 0, 0, ra, rb, perr);
    end
    w_acc(w, 1, 0, 64'd10_000_000_000, BIG, lims[k], BIG, 4, 1000);
    for (int i = 0; i < 11; i++) reg_wr(12'h140 + 4 * i, w[i]);
    send(order(5, 2, 0, 100_000_000, 500_000, s));
    while (msg_b1_seen < msg_sent) @(posedge clk);
    wait_cycles(LKP_OFS + 1 + k);
    reg_write_strb(12'h1C4, 5, 4'hF, act, h);
    wait_cmd_clear(12'h1C4, 0, hs);
    send(order(5, 2, 0, 100_000_000, 500_000, s));
    wait_quiet();
  end
  check_exposure();
endtask

// EXPOSURE ACCESS NEXT TO ORDERS

task automatic xacc_load(bit [63:0] a, bit [63:0] b);
  reg_wr(12'h310, a[31:0]);
  reg_wr(12'h314, a[63:32]);
  reg_wr(12'h318, b[31:0]);
  reg_wr(12'h31C, b[63:32]);
endtask

task automatic t_xacc_mixed();
  bit [63:0] ra, rb;
  int perr, op;
  longint b0;
  sptr_action act;
  longint h, s;
  int unsigned st, lo, hi;
  setup_basic();
  xacc(1, 0, 1, 64'd1000, 64'd2000, ra, rb, perr);
  xacc(0, 0, 1, 0, 0, ra, rb, perr);
  xacc(2, 0, 1, 64'd5, -64'd3, ra, rb, perr);
  xacc(2, 0, 1, -64'd5000, 64'd0, ra, rb, perr);
  xacc(2, 0, 1, 64'hFFFF_FFFF_FFFF_FFF0, 64'h7FFF_FFFF_FFFF_FFFF, ra, rb, perr);
  xacc(2, 0, 1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, ra, rb, perr);
  xacc(2, 0, 1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h0, ra, rb, perr);
  xacc(1, 1, 1, 64'd77, 64'd0, ra, rb, perr);
  xacc(2, 1, 1, -64'd100, 64'd0, ra, rb, perr);
  xacc(0, 1, 1, 0, 0, ra, rb, perr);
  xacc(0, 0, 1 << ACCT_AW, 0, 0, ra, rb, perr);
  xacc(1, 1, 1 << ISSUER_AW, 64'd5, 0, ra, rb, perr);
  xacc(1, 0, 1, 0, 0, ra, rb, perr);
  xacc(1, 1, 1, 0, 0, ra, rb, perr);

  // an access issued k cycles after the 44-cycle bound of an order of the same account and
  // issuer, then an order right after the access completes
  for (int k = 0; k < 12; k++) begin
    op = k % 3;
    xacc_load(64'd1000 + k, 64'd10 * k);
    send(order(1, 5, k % 2, 100_000_000, 3000 + k, settle_day(2)));
    while (msg_started < msg_sent) @(posedge clk);
    b0 = in_q[in_q.size()-1].b0;
    while (cyc < b0 + 44 + k - 2) @(posedge clk);
    reg_write_strb(12'h300, (op << 17) | (0 << 16) | 1, 4'hF, act, h);
    if (h < b0 + 44) begin
      $error("testbench: access handshake %0d before the bound %0d", h, b0 + 44);
      n_err++;
    end
    wait_cmd_clear(12'h304, 0, s);
    send(order(1, 5, k % 2, 100_000_000, 3000 + k, settle_day(2)));
    reg_rd(12'h320, lo);
    reg_rd(12'h324, hi);
    ra = {hi, lo};
    reg_rd(12'h328, lo);
    reg_rd(12'h32C, hi);
    rb = {hi, lo};
    while (!act.applied) @(posedge clk);
    if (ra !== act.ra || rb !== act.rb) begin
      $error("access %0d next to an order: RA %0d RB %0d, model %0d %0d", k, ra, rb, act.ra,
             act.rb);
      n_err++;
    end
    wait_quiet();
  end

  // the same for issuer 1, reached through instrument 5
  for (int k = 0; k < 6; k++) begin
    op = 2 - k % 2;
    xacc_load(64'd500 + k, 64'd0);
    send(order(k % n_def_acc, 5, 0, 100_000_000, 2000 + k, settle_day(2)));
    while (msg_started < msg_sent) @(posedge clk);
    b0 = in_q[in_q.size()-1].b0;
    while (cyc < b0 + 44 + k - 2) @(posedge clk);
    reg_write_strb(12'h300, (op << 17) | (1 << 16) | 1, 4'hF, act, h);
    wait_cmd_clear(12'h304, 0, s);
    send(order((k + 1) % n_def_acc, 9, 0, 100_000_000, 2000 + k, settle_day(2)));
    reg_rd(12'h320, lo);
    reg_rd(12'h324, hi);
    ra = {hi, lo};
    while (!act.applied) @(posedge clk);
    if (ra !== act.ra) begin
      $error("issuer access %0d next to an order: RA %0d, model %0d", k, ra, act.ra);
      n_err++;
    end
    wait_quiet();
  end

  // inside the free window: the adjust and the order commute, so the sums are exact and the
  // adjust returns either order of the two
  for (int k = 0; k < 8; k++) begin
    longint unsigned nc;
    int side;
    side = k % 2;
    xacc_load(64'd100 + k, 64'd200 + k);
    model_notional(5, 4000 + k, 100_000_000, settle_day(2), nc);
    send(order(1, 5, side, 100_000_000, 4000 + k, settle_day(2)));
    while (msg_started < msg_sent) @(posedge clk);
    b0 = in_q[in_q.size()-1].b0;
    while (cyc < b0 + 30 + 2 * k) @(posedge clk);
    reg_write_strb(12'h300, (2 << 17) | 1, 4'hF, act, h);
    wait_cmd_clear(12'h304, 0, s);
    reg_rd(12'h320, lo);
    reg_rd(12'h324, hi);
    ra = {hi, lo};
    reg_rd(12'h328, lo);
    reg_rd(12'h32C, hi);
    rb = {hi, lo};
    while (!act.applied) @(posedge clk);
    if (!((ra === act.ra && rb === act.rb) ||
          (side == 0 && (ra === act.ra + nc || ra === act.ra - nc) && rb === act.rb) ||
          (side == 1 && ra === act.ra && (rb === act.rb + nc || rb === act.rb - nc)))) begin
      $error("adjust in the window of an order: RA %0d RB %0d, model %0d %0d, order %0d", ra,
             rb, act.ra, act.rb, nc);
      n_err++;
    end
    wait_quiet();
  end
  touched_acct[1] = 1;
  touched_issuer[1] = 1;
  check_exposure();
endtask

// TOKEN BUCKETS

task automatic t_bucket();
  setup_basic();
  commit_acc(5, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 3);
  commit_acc(6, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 2, 7);
  reg_wr(12'h020, 999);
  wait_cycles(4);
  tick_check();

  // drain: burst of 3, then empty
  for (int i = 0; i < 6; i++) send(order_ok(5, 1));
  wait_quiet();

  // refill two ticks, then empty again
  wait_cycles(2 * 1000 + 10);
  for (int i = 0; i < 4; i++) send(order_ok(5, 1));
  wait_quiet();

  // long idle: the burst caps the level
  wait_cycles(12 * 1000);
  for (int i = 0; i < 5; i++) send(order_ok(5, 1));
  wait_quiet();
  tick_check();

  // orders across tick edges, two accounts interleaved
  reg_wr(12'h020, 5);
  for (int i = 0; i < 80; i++) begin
    send(order_ok(5 + i % 2, 1));
    if (i % 7 == 0) send(runt(1 + $urandom % 3));
  end
  wait_quiet();
  // large rates: e times rate needs more than 16 bits
  for (int r = 0; r < 3; r++) begin
    int rates[3];
    rates = '{32'h8000, 32'hFFFF, 32'h4001};
    commit_acc(10, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, rates[r], 3);
    reg_wr(12'h020, 499);
    for (int w = 1; w <= 4; w++) begin
      for (int i = 0; i < 5; i++) send(order_ok(10, 1));
      wait_quiet();
      wait_cycles(500 * w);
    end
  end

  // one token a tick and a burst of one, orders 9 cycles apart over 16-cycle ticks, so the
  // outcome of each order depends on the exact cycle of every tick edge
  commit_acc(9, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 1);
  reg_wr(12'h020, 15);
  for (int i = 0; i < 64; i++) begin
    sptr_msg m;
    m = order_ok(9, 1);
    m.gap[0] = 1;
    send(m);
  end
  wait_quiet();
  reg_wr(12'h020, 0);
  for (int i = 0; i < 20; i++) send(order_ok(6, 1));
  wait_quiet();
  tick_check();
  check_counters();
endtask

// An account idle for more than 65,535 ticks: the elapsed count saturates, it does not wrap
task automatic t_bucket_idle();
  longint t1, target;
  sptr_in_rec m;
  setup_basic();
  commit_acc(7, 1, 0, 64'd10_000_000_000, BIG, BIG, BIG, 1, 65535);
  reg_wr(12'h020, 3);

  // a corrupt bucket is repaired as empty at the order's tick
  reg_wr(12'h014, 32'h20);
  wait_cycles(4);
  send(order_ok(7, 1));
  wait_quiet();
  send(order_ok(7, 1));
  wait_quiet();
  clear_parity_reg();
  m = hist_q[hist_q.size()-1];
  t1 = m.tick;

  // next order exactly 65,536 ticks later: found at the first cycle of tick t1 + 65533, the
  // order's job cycle (11 or 12 cycles on) falls in the middle of tick t1 + 65536
  target = -1;
  while (target < 0) begin
    @(posedge clk);
    if (tick_hist.exists(cyc - 2) && tick_hist[cyc-1] == t1 + 65533 &&
        tick_hist[cyc-2] == t1 + 65532)
      target = cyc;
  end
  send(order_ok(7, 1));
  wait_quiet();
  m = hist_q[hist_q.size()-1];
  $display("idle bucket: order ticks %0d and %0d, %0d apart", t1, m.tick, m.tick - t1);
  if (m.tick - t1 != 65536) begin
    $error("testbench: idle order placed %0d ticks after the repair, not 65536", m.tick - t1);
    n_err++;
  end
  send(order_ok(7, 1));
  wait_quiet();
  tick_check();
  check_counters();
endtask

// KILL SWITCHES IN MID-TRAFFIC

task automatic t_kill();
  int unsigned w[11];
  setup_basic();
  traffic_on = 1;
  fork
    feed(1500, 10, 10, 2);
    begin
      while (traffic_on) begin
        wait_cycles(200 + $urandom % 400);
        reg_wr(12'h008, 1);
        wait_cycles($urandom % 100);
        reg_wr(12'h008, 0);
      end
    end
    begin
      // business date moves by a day and back, so settlement windows open and close
      while (traffic_on) begin
        wait_cycles(400 + $urandom % 400);
        if (!traffic_on) break;
        reg_wr(12'h018, dw(2026, 12, 22));
        wait_cycles($urandom % 300);
        reg_wr(12'h018, dw(2026, 12, 21));
      end
    end
    begin
      int a;
      while (traffic_on) begin
        wait_cycles(300 + $urandom % 300);
        a = $urandom % n_def_acc;
        w_acc(w, 1, 1, 64'd10_000_000_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
              64'd100_000_000_000_000, 4, 1000);
        commit_in_traffic(1, a, w);
        wait_cycles($urandom % 300);
        w[0] = 1;
        commit_in_traffic(1, a, w);
      end
    end
  join
  wait_quiet();
  check_counters();
  check_exposure();
endtask

task automatic run_limits(input string name, output bit found);
  found = 1;
  case (name)
    "limit_exact": t_limit_exact();
    "issuer_limit": t_issuer_limit();
    "limit_reasons": t_limit_reasons();
    "limit_commit": t_limit_commit();
    "xacc_mixed": t_xacc_mixed();
    "bucket": t_bucket();
    "bucket_idle": t_bucket_idle();
    "kill": t_kill();
    default: found = 0;
  endcase
endtask
