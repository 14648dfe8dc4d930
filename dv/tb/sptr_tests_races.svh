// REGISTER WRITE TIMED ON A CYCLE

// Cycles from the call of a register write to its handshake, measured on an operand register
longint reg_wr_lead = -1;

task automatic measure_reg_wr_lead();
  sptr_action act;
  longint s, h;
  @(posedge clk);
  s = cyc;
  reg_write_strb(12'h310, sh_xacc_a_lo, 4'hF, act, h);
  reg_wr_lead = h - s;
endtask

// Write so that the handshake falls exactly in cycle target
task automatic reg_wr_strb_at(bit [11:0] addr, int unsigned data, bit [3:0] strb, longint target);
  sptr_action act;
  longint h;
  if (axil_w_late) begin
    $error("testbench: write to %03h for cycle %0d needs the master without late data", addr,
           target);
    n_err++;
  end
  if (reg_wr_lead < 0) measure_reg_wr_lead();
  if (cyc > target - reg_wr_lead) begin
    $error("testbench: write to %03h for cycle %0d started too late (cycle %0d)", addr, target,
           cyc);
    n_err++;
  end
  while (cyc < target - reg_wr_lead) @(posedge clk);
  reg_write_strb(addr, data, strb, act, h);
  if (h != target) begin
    $error("testbench: write to %03h handshake in cycle %0d, wanted %0d", addr, h, target);
    n_err++;
  end
endtask

task automatic reg_wr_at(bit [11:0] addr, int unsigned data, longint target);
  reg_wr_strb_at(addr, data, 4'hF, target);
endtask

// First beat cycle of the next message to start
task automatic wait_first_beat(output longint b0);
  int n0;
  n0 = msg_started;
  while (msg_started == n0) @(posedge clk);
  b0 = in_q[in_q.size()-1].b0;
endtask

// Bucket parity of an account as the model holds it
function automatic int model_bucket_bad(int acct);
  int level, perr;
  longint unsigned last;
  sptr_m_bucket(acct, level, last, perr);
  return perr;
endfunction

// Order on each account, and PARITY as the model's buckets say
task automatic probe_buckets(int acct_a, int acct_b);
  int bad_a, bad_b;
  bad_a = model_bucket_bad(acct_a);
  bad_b = model_bucket_bad(acct_b);
  clear_parity_reg();
  send(order_ok(acct_a, 1));
  wait_quiet();
  check_parity_reg(bad_a, 5, acct_a);
  clear_parity_reg();
  send(order_ok(acct_b, 1));
  wait_quiet();
  check_parity_reg(bad_b, 5, acct_b);
  clear_parity_reg();
endtask

// INJECT WRITE IN THE CYCLE OF A BUCKET WRITE

// Order A's bucket write is at its j32, 42 cycles after its first beat. A second INJECT write
// lands in exactly that cycle: A takes the pending bit, the write sets it again for B, and C
// on B's account is rejected PARITY. Then the write is moved across the bucket write, and the
// model decides which order takes the bit.
task automatic t_inject_race();
  longint c0;
  int bad_a, bad_b;
  setup_basic();
  measure_reg_wr_lead();
  clear_parity_reg();

  reg_wr(12'h014, 32'h20);
  wait_cycles(4);
  send(order_ok(1, 1));
  wait_first_beat(c0);
  reg_wr_at(12'h014, 32'h20, c0 + 42);
  wait_quiet();
  reg_check(12'h014, 32'h3F, 32'h20, "INJECT after a write in the cycle of a bucket write");
  bad_a = model_bucket_bad(1);
  bad_b = model_bucket_bad(2);
  if (bad_a != 1 || bad_b != 0) begin
    $error("testbench: model buckets after A: account 1 parity %0d, account 2 parity %0d",
           bad_a, bad_b);
    n_err++;
  end

  // B takes the bit, C finds the corrupt bucket
  send(order_ok(2, 1));
  wait_quiet();
  reg_check(12'h014, 32'h3F, 32'h00, "INJECT after B's bucket write");
  check_parity_reg(0, 0, 0);
  send(order_ok(2, 1));
  wait_quiet();
  check_parity_reg(1, 5, 2);
  clear_parity_reg();

  // A's own bucket took the first bit
  send(order_ok(1, 1));
  wait_quiet();
  check_parity_reg(1, 5, 1);
  clear_parity_reg();
  send(order_ok(1, 1));
  send(order_ok(2, 1));
  wait_quiet();
  check_parity_reg(0, 0, 0);

  // one write placed from A's anchor to 4 cycles after its bucket write
  for (int d = -34; d <= 4; d++) begin
    send(order_ok(3, 1));
    wait_first_beat(c0);
    reg_wr_at(12'h014, 32'h20, c0 + 42 + d);
    wait_quiet();
    send(order_ok(4, 1));
    wait_quiet();
    probe_buckets(3, 4);
  end
  check_counters();
  check_exposure();
endtask

// STAGING OVERWRITTEN WHILE A COMMIT WAITS FOR THE SWEEP

// During the sweep entry X of every table is staged and committed, and at once entry Y is
// staged in the same registers while X still waits. Y's commands stall until X is written.
// Afterwards index i must hold X whole and index j Y, by read-back and by orders.
task automatic t_commit_sweep();
  int unsigned x[3][11], y[3][11], w[11];
  int xi[3], yi[3];
  int unsigned d;
  longint s;
  sptr_action act;
  longint h;
  int nwords[3];
  nwords = '{7, 11, 3};
  xi = '{40, 20, 9};
  yi = '{41, 21, 10};
  w_ins(w, 1, 1, 1, 0, xi[2], 4_500_000, dw(2033, 5, 15), dw(2023, 5, 15), dw(2023, 11, 15),
        101_000_000, 400);
  x[0] = w;
  w_ins(w, 1, 3, 2, 1, yi[2], 6_125_000, dw(2030, 8, 31), dw(2020, 8, 31), dw(2020, 11, 30),
        98_000_000, 700);
  y[0] = w;
  w_acc(w, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
        64'd100_000_000_000_000, 4, 1000);
  x[1] = w;
  w_acc(w, 1, 0, 64'd5_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
        64'd100_000_000_000_000, 2, 500);
  y[1] = w;
  w_iss(w, 1, 64'd1_000_000_000_000_000);
  x[2] = w;
  w_iss(w, 1, 64'd1_000_000);
  y[2] = w;

  pulse_reset(4);
  tick_calibrate();
  for (int t = 0; t < 3; t++) begin
    for (int k = 0; k < nwords[t]; k++) w[k] = x[t][k];
    stage_and_command(t, xi[t], w, nwords[t], act, h);
  end
  for (int t = 0; t < 3; t++)
    for (int k = 0; k < nwords[t]; k++)
      reg_wr(((t == 0) ? 12'h100 : (t == 1) ? 12'h140 : 12'h180) + 4 * k, y[t][k]);
  for (int t = 0; t < 3; t++) begin
    reg_rd(12'h1C0 + 4 * t, d);
    if (!d[0] || sweep_seen) begin
      $error("testbench: commit of table %0d no longer waits when the next entry is staged", t);
      n_err++;
    end
  end
  for (int t = 0; t < 3; t++) reg_write_strb(12'h1C0 + 4 * t, yi[t], 4'hF, act, h);
  while (!sweep_seen) @(posedge clk);
  reg_check(12'h00C, 32'h1, 32'h1, "STATUS after the sweep");
  for (int t = 0; t < 3; t++) wait_cmd_clear(12'h1C0 + 4 * t, 0, s);
  tick_check();

  // read-back of both entries of every table against the model
  for (int t = 0; t < 3; t++) begin
    check_readback(t, xi[t]);
    check_readback(t, yi[t]);
  end

  // orders through X and Y: amounts, maximum face and issuer limit tell the entries apart
  setup_basic();
  send(order(xi[1], xi[0], 0, 101_000_000, 2_000_000, settle_day(3)));
  send(order(yi[1], yi[0], 1, 98_000_000, 4_000, settle_day(3)));
  send(order(yi[1], xi[0], 0, 101_000_000, 6_000, settle_day(4)));
  send(order(xi[1], yi[0], 0, 98_000_000, 2_000_000, settle_day(4)));
  send(order(xi[1], yi[0], 1, 98_000_000, 500, settle_day(5)));
  send(order(1, xi[0], 1, 100_500_000, 750_000, settle_day(6)));
  wait_quiet();
  check_counters();
  check_exposure();
endtask

task automatic run_races(input string name, output bit found);
  found = 1;
  case (name)
    "inject_race": t_inject_race();
    "commit_sweep": t_commit_sweep();
    default: found = 0;
  endcase
endtask
