// OUTPUT QUEUES WITHOUT REGISTER TRAFFIC

// No register access runs beside the orders, so a record that is never offered ends the test
// at the watchdog instead of being hidden by register progress.
task automatic t_mut_launch();
  setup_basic();
  for (int round = 0; round < 3; round++) begin
    bp_mode_pass = (round == 0) ? 0 : 1;
    bp_mode_rej  = (round == 0) ? 0 : 1;
    bp_pct_pass  = 40;
    bp_pct_rej   = 40;
    for (int i = 0; i < 60; i++) begin
      case ($urandom % 4)
        0: send(runt(1 + $urandom % 7));
        1: send(rand_order());
        default: send(order_ok($urandom % n_def_acc, $urandom % n_def_ins));
      endcase
    end
    wait_quiet();
  end
  bp_mode_pass = 0;
  bp_mode_rej  = 0;
  if (n_pass_out == 0 || n_rej_out == 0) begin
    $error("mut_launch: %0d passes and %0d rejects, expected both kinds", n_pass_out, n_rej_out);
    n_err++;
  end
  check_counters();
  check_exposure();
endtask

// COMMAND BUSY BITS IN STATUS

// Commands written during the sweep stay pending until it ends, so STATUS bits 2 to 4 and
// bit 0 of each command register can be read while they are set.
task automatic t_mut_status_busy();
  int unsigned d;
  int unsigned cmd;
  int unsigned w[11];
  sptr_action act;
  longint h, s;
  setup_basic();
  send(order_ok(1, 1));
  wait_quiet();

  // stage every word, so that the expected entries do not rest on the staging reset value
  pulse_reset(4);
  tick_calibrate();
  w_ins(w, 1, 2, 1, 0, 1, 3_000_000, dw(2030, 3, 1), dw(2020, 3, 1), dw(2020, 9, 1),
        101_000_000, 300);
  for (int i = 0; i < 7; i++) reg_wr(12'h100 + 4 * i, w[i]);
  w_acc(w, 1, 0, 64'd20_000_000_000, 64'd30_000_000_000_000, 64'd40_000_000_000_000,
        64'd50_000_000_000_000, 6, 900);
  for (int i = 0; i < 11; i++) reg_wr(12'h140 + 4 * i, w[i]);
  w_iss(w, 1, 64'd7_000_000_000_000);
  for (int i = 0; i < 3; i++) reg_wr(12'h180 + 4 * i, w[i]);
  for (int t = 0; t < 3; t++) reg_write_strb(12'h1C0 + 4 * t, t + 1, 4'hF, act, h);
  reg_rd(12'h00C, d);
  if (sweep_seen) begin
    $error("mut_status_busy: the sweep ended before STATUS was read");
    n_err++;
  end else begin
    for (int t = 0; t < 3; t++) begin
      reg_rd(12'h1C0 + 4 * t, cmd);
      if (!cmd[0]) begin
        $error("command of table %0d not busy during the sweep", t);
        n_err++;
      end
      if (d[2+t] !== cmd[0]) begin
        $error("STATUS bit %0d is %b while the command of table %0d reads busy %b", 2 + t,
               d[2+t], t, cmd[0]);
        n_err++;
      end
    end
    if (d[0]) begin
      $error("STATUS bit 0 set during the sweep");
      n_err++;
    end
  end

  while (!sweep_seen) @(posedge clk);
  for (int t = 0; t < 3; t++) wait_cmd_clear(12'h1C0 + 4 * t, 0, s);
  reg_check(12'h00C, 32'h1D, 32'h01, "STATUS after the commands completed");
  for (int t = 0; t < 3; t++) check_readback(t, t + 1);
  wait_quiet();
endtask

// INJECT READ-BACK

// Bit 5 is left out: the testbench mirror hands it to the next bucket write at once.
task automatic t_mut_inject_rw();
  int unsigned pattern[6] = '{32'h01, 32'h02, 32'h04, 32'h08, 32'h10, 32'h15};
  int unsigned w[11];
  setup_basic();
  foreach (pattern[i]) begin
    reg_wr(12'h014, pattern[i]);
    reg_check(12'h014, 32'h1F, sh_inject, $sformatf("INJECT after writing %02h", pattern[i]));
  end
  reg_wr(12'h014, 32'h0A);
  reg_check(12'h014, 32'h1F, sh_inject, "INJECT after writing 0A");

  // the account commit takes bit 1 and leaves bit 3
  w_acc(w, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
        64'd100_000_000_000_000, 4, 1000);
  commit(1, 5, w);
  reg_check(12'h014, 32'h1F, sh_inject, "INJECT after an account commit");
  check_readback(1, 5);
  reg_wr(12'h014, 32'h00);
  reg_check(12'h014, 32'h1F, sh_inject, "INJECT after writing 00");

  // repair the account entry and run an order over it
  commit(1, 5, w);
  check_readback(1, 5);
  send(order_ok(5, 3));
  wait_quiet();
  check_counters();
endtask

task automatic run_mutants(input string name, output bit found);
  found = 1;
  case (name)
    "mut_launch": t_mut_launch();
    "mut_status_busy": t_mut_status_busy();
    "mut_inject_rw": t_mut_inject_rw();
    default: found = 0;
  endcase
endtask
