// TRAFFIC HELPERS

bit traffic_on;

// Keep the driver fed so that messages follow each other without idle cycles
task automatic feed(int n, int bad_pct, int gap_pct, int maxgap);
  sptr_msg m;
  traffic_on = 1;
  for (int i = 0; i < n && rst_n; i++) begin
    while (drv_q.size() > 2 && rst_n) @(posedge clk);
    if (($urandom % 100) < bad_pct) m = rand_bad();
    else m = rand_order();
    if (($urandom % 100) < gap_pct) begin
      add_gaps(m, maxgap);
      m.gap[0] = $urandom % (maxgap + 1);
    end
    send(m);
  end
  wait_driver();
  traffic_on = 0;
endtask

// Rewrite random configured entries while traffic runs
task automatic commits_during_traffic(int spacing);
  int unsigned w[11];
  int t, idx, keys[$];
  while (traffic_on && rst_n) begin
    wait_cycles(spacing / 2 + $urandom % spacing);
    if (!traffic_on) break;
    t = $urandom % 3;
    keys.delete();
    if (t == 0) foreach (tb_ins[k]) keys.push_back(k);
    if (t == 1) foreach (tb_acc[k]) keys.push_back(k);
    if (t == 2) foreach (tb_iss[k]) keys.push_back(k);
    if (keys.size() == 0) continue;
    idx = keys[$urandom%keys.size()];
    if (t == 0) begin
      for (int i = 0; i < 7; i++) w[i] = tb_ins[idx][i];
      w[1] = $urandom % 10_000_000;
      w[6] = 100 + $urandom % 900;
    end
    if (t == 1) begin
      for (int i = 0; i < 11; i++) w[i] = tb_acc[idx][i];
      w[1] = 1_000_000 + $urandom % 100_000_000;
      w[10] = 50 + $urandom % 1000;
    end
    if (t == 2) begin
      for (int i = 0; i < 3; i++) w[i] = tb_iss[idx][i];
      w[1] = $urandom;
    end
    commit_in_traffic(t, idx, w);
  end
endtask

task automatic accesses_during_traffic(int spacing);
  int keys[$];
  int op, target, idx;
  bit [63:0] a, b;
  while (traffic_on && rst_n) begin
    wait_cycles(spacing / 2 + $urandom % spacing);
    if (!traffic_on) break;
    target = $urandom % 2;
    keys.delete();
    if (target == 0) foreach (tb_acc[k]) keys.push_back(k);
    else foreach (tb_iss[k]) keys.push_back(k);
    if (keys.size() == 0) continue;
    idx = keys[$urandom%keys.size()];
    op = $urandom % 3;
    if (op == 2) begin
      a = longint'(int'($urandom % 2_000_000) - 1_000_000) * 1000;
      b = -(longint'($urandom % 1000) * 1000);
    end else begin
      a = longint'($urandom % 1_000_000) * 1000;
      b = longint'($urandom % 1_000_000) * 1000;
    end
    xacc_in_traffic(op, target, idx, a, b);
  end
endtask

bit saw_tready_low;
always @(posedge clk) if (rst_n && sweep_seen && !s_ord_tready) saw_tready_low = 1;

// FLOW CONTROL

task automatic t_flow_runt();
  setup_basic();

  // one-beat messages in every cycle with the reject port held off
  for (int round = 0; round < 2; round++) begin
    saw_tready_low = 0;
    bp_mode_rej = 2;
    for (int i = 0; i < 300; i++) send(runt(1 + (round ? $urandom % 2 : 0)));
    while (!saw_tready_low) @(posedge clk);
    wait_cycles(200);
    bp_mode_rej = 0;
    wait_quiet();
    if (!saw_tready_low) begin
      $error("s_ord_tready never fell with the reject port held off");
      n_err++;
    end
  end

  // runts mixed with orders, reject port pulsed
  bp_mode_rej = 1;
  bp_pct_rej  = 90;
  for (int i = 0; i < 400; i++) begin
    if (i % 10 == 0) send(rand_order());
    else send(runt(1));
  end
  wait_quiet();
  bp_mode_rej = 0;
  check_counters();
endtask

task automatic t_flow_pass();
  setup_basic();
  for (int round = 0; round < 2; round++) begin
    saw_tready_low = 0;
    bp_mode_pass = 2;
    for (int i = 0; i < 40; i++) begin
      send(rand_order());
      if (round == 1 && i % 3 == 0) send(runt(2));
    end
    while (!saw_tready_low) @(posedge clk);
    wait_cycles(300);
    bp_mode_pass = 0;
    wait_quiet();
  end

  // pass port held off for a long time, then pulsed
  bp_mode_pass = 2;
  for (int i = 0; i < 30; i++) send(rand_order());
  wait_cycles(2000);
  bp_mode_pass = 1;
  bp_pct_pass  = 80;
  wait_quiet();
  bp_mode_pass = 0;
  check_counters();
  check_exposure();
endtask

task automatic t_flow_random_bp();
  setup_basic();
  for (int round = 0; round < 4; round++) begin
    bp_mode_pass = 1;
    bp_mode_rej  = 1;
    bp_pct_pass  = 10 + 25 * round;
    bp_pct_rej   = 85 - 25 * round;
    feed(400, 30, 20, 3);
  end
  wait_quiet();
  bp_mode_pass = 0;
  bp_mode_rej  = 0;
  check_counters();
  check_exposure();
endtask

// LATENCY

task automatic t_latency();
  setup_basic();
  expect_lat48 = 1;
  expect_tready_high = 1;
  traffic_on = 1;
  fork
    feed(10000, 30, 0, 0);
    commits_during_traffic(300);
  join
  wait_quiet();

  // single-beat messages in every cycle, then runs of them between orders
  for (int i = 0; i < 2000; i++) begin
    while (drv_q.size() > 4) @(posedge clk);
    send(runt(1));
  end
  for (int i = 0; i < 3000; i++) begin
    while (drv_q.size() > 4) @(posedge clk);
    if (i % 5 == 0) send(rand_order());
    else send(runt(1 + ($urandom % 8 == 0)));
  end
  wait_quiet();
  expect_tready_high = 0;
  if (lat_max != 48 || lat_min != 48) begin
    $error("latency spread: min %0d max %0d", lat_min, lat_max);
    n_err++;
  end
  check_counters();
  check_exposure();
endtask

// Idle cycles inside messages move the due cycle
task automatic t_latency_gaps();
  setup_basic();
  feed(800, 30, 70, 4);
  wait_quiet();
  check_counters();
endtask

// RANDOM

task automatic t_random();
  n_def_ins = 40;
  n_def_acc = 20;
  n_def_iss = 8;
  reg_wr(12'h018, dw(2026, 12, 21));
  random_tables(n_def_ins, n_def_acc, n_def_iss);
  reg_wr(12'h020, 100 + $urandom % 300);
  reg_wr(12'h008, 0);
  bp_mode_pass = 1;
  bp_mode_rej  = 1;
  bp_pct_pass  = 30;
  bp_pct_rej   = 30;
  axil_slow    = 1;
  for (int chunk = 0; chunk < 3; chunk++) begin
    traffic_on = 1;
    fork
      feed(1000, 25, 20, 3);
      commits_during_traffic(400);
      accesses_during_traffic(500);
      begin
        while (traffic_on) begin
          wait_cycles(1000 + $urandom % 2000);
          if (!traffic_on) break;
          reg_wr(12'h008, 1);
          wait_cycles($urandom % 200);
          reg_wr(12'h008, 0);
        end
      end
      begin
        // prescaler changes under traffic move the tick edges that the buckets see
        while (traffic_on) begin
          wait_cycles(500 + $urandom % 1500);
          if (!traffic_on) break;
          reg_wr(12'h020, $urandom % 400);
        end
      end
    join
    wait_quiet();
    check_counters();
    check_exposure();
    tick_check();
  end
  axil_slow = 0;
  for (int i = 0; i < 4; i++) check_readback($urandom % 3, $urandom % 8);
endtask

task automatic run_flow(input string name, output bit found);
  found = 1;
  case (name)
    "flow_runt": t_flow_runt();
    "flow_pass": t_flow_pass();
    "flow_random_bp": t_flow_random_bp();
    "latency": t_latency();
    "latency_gaps": t_latency_gaps();
    "random": t_random();
    default: found = 0;
  endcase
endtask
