// GATE-X HELPERS

// Business date, default tables and kill release, as in the Gate tests
task automatic setup_gatex();
  if (!GATE_X) begin
    $error("Gate-X test on the Gate build: set GATE_X=1 in the test list");
    n_err++;
  end
  setup_basic();
endtask

// Keep the order driver fed, holding off while the venue makes room in the free list
task automatic x_feed(int n, int bad_pct, int gap_pct, int maxgap);
  sptr_msg m;
  traffic_on = 1;
  for (int i = 0; i < n && rst_n; i++) begin
    while ((drv_q.size() > 2 || orders_hold) && rst_n) @(posedge clk);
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

// Reports from the venue while traffic_on is set, or n of them when n is positive. With
// idle_pct, a report is preceded by up to maxidle idle cycles; gap_pct spreads idle cycles
// inside reports.
task automatic venue_run(int n, int bad_pct, int stray_pct, int idle_pct, int maxidle,
                         int gap_pct);
  sptr_msg m;
  int sent;
  sent = 0;
  while (rst_n && (n > 0 ? sent < n : traffic_on)) begin
    while (exe_q.size() > 1 && rst_n) @(posedge clk);
    if (($urandom % 100) < idle_pct) wait_cycles($urandom % (maxidle + 1));

    // with the free list empty and every open order waiting for a close, orders stop
    if (sptr_m_free_count() == 0 && live.size() > 0 && !venue_close_ok()) begin
      venue_make_room(1 + live.size() / 2);
      continue;
    end
    m = venue_next(bad_pct, stray_pct);
    if (($urandom % 100) < gap_pct) add_gaps(m, 2);
    send_report(m);
    sent++;
  end
  wait_reports();
endtask

// Send one order, wait until it has left, and give the handle its pass carried (-1 if rejected)
task automatic order_to_venue(sptr_msg m, output int handle);
  int passes_before;
  passes_before = n_pass_out;
  send(m);
  wait_quiet();
  handle = (n_pass_out > passes_before) ? pass_seen[5][13:0] : -1;
endtask

// Every comparison a Gate-X test ends with
task automatic check_gatex_end();
  check_counters();
  check_exposure();
  check_reservations();
  check_reports();
  check_open_orders();
endtask

// SMOKE

task automatic t_x_smoke();
  int h[4];
  longint unsigned qty[4];
  sptr_msg m;
  setup_gatex();
  for (int i = 0; i < 4; i++) begin
    m = order_ok(1 + i % 2, 2 + i);
    qty[i] = m.data[2][39:0];
    order_to_venue(m, h[i]);
  end
  for (int i = 0; i < 4; i++) begin
    if (h[i] != i) begin
      $error("order %0d took handle %0d, expected %0d", i, h[i], i);
      n_err++;
    end
  end

  // one report of each kind, a report on a closed handle, one out of range, a bad CRC
  send_report(mk_report(8'h11, 0, 100_500_000, qty[0]));
  send_report(mk_report(8'h12, 1, 99_500_000, qty[1] / 3));
  send_report(mk_report(8'h13, 2, 0, 0));
  send_report(mk_report(8'h14, 1, 0, 0));
  send_report(mk_report(8'h11, 0, 100_000_000, 10));
  send_report(mk_report(8'h11, handle_count(), 100_000_000, 10));
  m = mk_report(8'h12, 3, 100_000_000, 10);
  m.data[3][63] ^= 1;
  send_report(m);
  send_report(mk_report(8'h12, 3, 100_000_000, qty[3] + 7));
  wait_quiet();
  live.delete();

  // the next order takes the head of the list, which is handle 4
  order_to_venue(order_ok(1, 3), h[0]);
  if (h[0] != 4) begin
    $error("order after the reports took handle %0d, expected 4", h[0]);
    n_err++;
  end

  check_gatex_end();
endtask

// A handle returns with a corrupt word; the orders take the rest of the list, the next one
// meets the corrupt head and the one after finds the list empty
task automatic t_x_lost_head();
  int h;
  setup_gatex();
  order_to_venue(order_ok(1, 2), h);
  reg_wr(12'h014, 32'h200);
  send_report(mk_report(8'h13, h, 0, 0));
  wait_quiet();
  live.delete();
  for (int i = 0; i < handle_count() + 1; i++) send(order_ok(1 + i % 2, 2 + i % 4));
  wait_quiet();
  if (tally[RSN_PARITY] != 1 || tally[RSN_NO_HANDLE] != 1) begin
    $error("corrupt handle word: %0d PARITY and %0d NO_HANDLE rejects, expected 1 and 1",
           tally[RSN_PARITY], tally[RSN_NO_HANDLE]);
    n_err++;
  end
  check_parity_reg(1, 9, sptr_m_lost_position());
  clear_parity_reg();
  check_gatex_end();
endtask

// CORRUPT HANDLE WORDS AT LIST POSITIONS

// Positions by the specification: a take advances the head, and a return writes at position
// (head + count) mod the list size

// An order that must take the handle at the head of the list
task automatic x_take(ref int head, ref int count, ref int passes);
  int h, want;
  want = sptr_m_free_handle(0);
  if (sptr_m_free_bad(0) != 0) begin
    $error("testbench: the order meant to pass at position %0d meets a corrupt word", head);
    n_err++;
  end
  order_to_venue(order_ok(1 + $urandom % 7, $urandom % 16), h);
  if (h < 0 || h != want) begin
    $error("order at list position %0d took handle %0d, the list gives %0d", head, h, want);
    n_err++;
  end
  head = (head + 1) % handle_count();
  count--;
  passes++;
endtask

// Close a live order so that its handle returns at the tail, with a corrupt word if asked;
// an order takes a handle first when the venue holds none
task automatic x_return(bit corrupt, ref int head, ref int count, ref int passes);
  int keys[$], tail;
  if (live.size() == 0) x_take(head, count, passes);
  tail = (head + count) % handle_count();
  if (live.size() == 0) begin
    $error("no open order to close for the return at list position %0d", tail);
    n_err++;
    return;
  end
  foreach (live[k]) keys.push_back(k);
  if (corrupt) reg_wr(REG_INJECT, 32'h200);
  send_report(live_report_closing(keys[$urandom % keys.size()]));
  wait_quiet();
  count++;
  if (sptr_m_free_count() != count || sptr_m_free_bad(count - 1) != corrupt) begin
    $error("testbench: return to position %0d: model list holds %0d, last word bad %0d, %s",
           tail, sptr_m_free_count(), sptr_m_free_bad(count - 1),
           $sformatf("expected %0d and %0d", count, corrupt));
    n_err++;
  end
endtask

// Corrupt words at each index bit alone, at the highest position and, after the list has
// wrapped, at an odd and an even position. Each is met by an order after the clean words ahead
// of it. Every other corrupt word has a clean word behind it, which the next order takes;
// otherwise the next order finds the list empty.
task automatic t_x_lost_position();
  int targets[$];
  string line;
  int n, head, count, tail, p, next, passes, n_parity, n_no_handle, h;
  bit trail;
  setup_gatex();
  n = handle_count();
  for (int b = 0; b < HANDLE_AW; b++) targets.push_back(1 << b);
  targets.push_back(n - 1);
  targets.push_back(3);
  targets.push_back(n / 2 + 2);
  head = 0;
  count = n;
  passes = 0;
  n_parity = 0;
  n_no_handle = 0;
  line = "lost positions:";
  foreach (targets[k]) begin
    p = targets[k];
    if (p >= n) begin
      $error("list position %0d is outside a list of %0d handles", p, n);
      n_err++;
      continue;
    end
    next = (k + 1 < targets.size()) ? targets[k + 1] : -1;
    trail = (k % 2 == 1) && next != (p + 1) % n;

    // clean returns up to the position, then the corrupt one
    tail = (head + count) % n;
    for (int i = 0; i < n && tail != p && rst_n; i++) begin
      x_return(0, head, count, passes);
      tail = (head + count) % n;
    end
    if (tail != p) begin
      $error("testbench: returns did not reach list position %0d, tail at %0d", p, tail);
      n_err++;
    end
    x_return(1, head, count, passes);
    if (trail && (live.size() > 0 || head != p)) x_return(0, head, count, passes);
    else trail = 0;

    // orders up to the corrupt head, then the one that meets it
    for (int i = 0; i < n && head != p && rst_n; i++) x_take(head, count, passes);
    if (head != p) begin
      $error("testbench: takes did not reach list position %0d, head at %0d", p, head);
      n_err++;
    end
    check_parity_reg(0, 0, 0);
    order_to_venue(order_ok(1 + $urandom % 7, $urandom % 16), h);
    n_parity++;
    head = (head + 1) % n;
    count--;
    if (h >= 0) begin
      $error("order at corrupt list position %0d took handle %0d", p, h);
      n_err++;
    end
    if (sptr_m_lost_position() != p || sptr_m_lost() != n_parity) begin
      $error("testbench: model lost position %0d and count %0d, expected %0d and %0d",
             sptr_m_lost_position(), sptr_m_lost(), p, n_parity);
      n_err++;
    end
    check_parity_reg(1, 9, sptr_m_lost_position());
    reg_check(REG_XLOST, 32'h7FFF, sptr_m_lost(), $sformatf("XLOST after position %0d", p));
    reg_check(REG_XSTATUS, 32'h7FFF, count, $sformatf("XSTATUS after position %0d", p));

    // the clean word behind it, or the empty list
    if (trail) x_take(head, count, passes);
    else begin
      order_to_venue(order_ok(1 + $urandom % 7, $urandom % 16), h);
      n_no_handle++;
      if (h >= 0) begin
        $error("order on the empty list after position %0d took handle %0d", p, h);
        n_err++;
      end
    end
    if (tally[RSN_PARITY] != n_parity || tally[RSN_NO_HANDLE] != n_no_handle ||
        tally[RSN_PASS] != passes) begin
      $error("after position %0d: %0d PARITY, %0d NO_HANDLE and %0d passes, %s", p,
             tally[RSN_PARITY], tally[RSN_NO_HANDLE], tally[RSN_PASS],
             $sformatf("expected %0d, %0d and %0d", n_parity, n_no_handle, passes));
      n_err++;
    end
    clear_parity_reg();
    line = {line, $sformatf(" %0d", p)};
  end
  $display("%s, %0d passes, %0d NO_HANDLE", line, passes, n_no_handle);

  // close what is left
  venue_make_room(live.size());
  check_parity_reg(0, 0, 0);
  check_gatex_end();
endtask

// CLOSING REPORT AND ORDER ON AN EMPTY LIST

// The order's anchor is swept from 8 to 17 cycles after the closing report's anchor: it is
// rejected NO_HANDLE up to 10, takes the returned handle from 15, and may do either between,
// where the model follows the record (handle_window)
task automatic t_x_handle_window();
  int h, keys[$], took[int], passes_before;
  bit passed;
  longint c, a, o;
  sptr_rpt_rec r;
  sptr_in_rec m;
  setup_gatex();
  for (int i = 0; i < handle_count(); i++) order_to_venue(order_ok(1 + i % 2, 2 + i % 4), h);
  for (int pass = 0; pass < 3; pass++) begin
    for (int d = 8; d <= 17; d++) begin
      keys.delete();
      foreach (live[k]) keys.push_back(k);
      h = keys[$urandom%keys.size()];
      c = cyc + 4;
      passes_before = n_pass_out;
      wait_until(c);
      send_report(live_report_closing(h));
      wait_until(c + d - 4);
      send(order_ok(1, 2));
      wait_quiet();
      r = rpt_hist[$];
      m = hist_q[$];
      a = r.anchor;
      o = m.anchor;
      passed = n_pass_out > passes_before;
      took[o - a] = passed;
      if ((o - a <= 10 && passed) || (o - a >= 15 && !passed)) begin
        $error("order anchored %0d cycles after a closing report %s", o - a,
               passed ? "took the handle" : "was rejected");
        n_err++;
      end

      // empty the list again
      if (!passed) order_to_venue(order_ok(1, 2), h);
    end
  end
  foreach (took[k]) $display("handle window: order %0d cycles after the report %s", k,
                             took[k] ? "took the handle" : "was rejected NO_HANDLE");
  check_gatex_end();
endtask

// RANDOM VENUE

task automatic t_x_venue();
  setup_gatex();
  reg_wr(12'h020, $urandom % 4);
  for (int round = 0; round < 3; round++) begin
    bp_mode_pass = (round == 0) ? 0 : 1;
    bp_mode_rej  = (round == 0) ? 0 : 1;
    bp_pct_pass  = 20 * round;
    bp_pct_rej   = 30;
    traffic_on = 1;
    fork
      x_feed(700, 20, 15, 3);
      venue_run(0, 6, 10, 40, 12, 15);
      if (round == 2) commits_during_traffic(600);
      if (round == 2) x_accesses_during_traffic(900);
    join
    wait_quiet();
    check_counters();
    check_exposure();
    check_reservations();
    check_reports();
  end
  bp_mode_pass = 0;
  bp_mode_rej  = 0;

  // close what is left, then every handle is free again
  venue_make_room(live.size());
  check_gatex_end();
endtask

// THROUGHPUT

// One report every 4 cycles alongside one order every 8, both output ports ready
task automatic t_x_rate();
  longint start, phase_end, first_b0, last_b0;
  int n_rpt_before, n_rpts, n_orders, n_applied;
  setup_gatex();
  expect_lat48 = 1;
  expect_tready_high = 1;
  n_exe_tready_low = 0;
  n_tready_low = 0;
  n_rpt_before = n_rpt_in;
  start = cyc;
  traffic_on = 1;
  fork
    x_feed(5400, 10, 0, 0);
    venue_run(0, 4, 8, 0, 0, 0);
  join
  n_rpts = n_rpt_in - n_rpt_before;
  n_orders = n_in_msgs;
  n_applied = n_rpt_applied;
  phase_end = cyc;
  first_b0 = rpt_first_b0;
  last_b0 = rpt_last_b0;

  // then one-beat reports in every cycle, and runs of them among whole ones
  traffic_on = 1;
  fork
    x_feed(400, 10, 0, 0);
    while (traffic_on) begin
      while (exe_q.size() > 1 && rst_n) @(posedge clk);
      if ($urandom % 4 == 0) send_report(venue_next(0, 10));
      else send_report(bad_report_beats(1));
    end
  join
  wait_quiet();
  expect_tready_high = 0;
  $display("throughput: %0d reports and %0d orders in %0d cycles, %0d reports applied",
           n_rpts, n_orders, phase_end - start, n_applied);
  $display("throughput: first beats of reports %0.2f cycles apart on average, of orders %0.2f",
           real'(last_b0 - first_b0) / (n_rpts - 1), real'(phase_end - start) / n_orders);
  $display("throughput: then %0d reports, most of them one beat long, with %0d orders",
           n_rpt_in - n_rpt_before - n_rpts, n_in_msgs - n_orders);
  $display("throughput: order latency min %0d max %0d, s_ord_tready low %0d cycles, s_exe_tready low %0d cycles",
           lat_min, lat_max, n_tready_low, n_exe_tready_low);
  if (n_rpts < 10_000) begin
    $error("only %0d reports sent", n_rpts);
    n_err++;
  end
  if (lat_min != 48 || lat_max != 48) begin
    $error("latency spread: min %0d max %0d", lat_min, lat_max);
    n_err++;
  end
  if (n_exe_tready_low != 0 || n_tready_low != 0) begin
    $error("tready fell: orders %0d cycles, reports %0d cycles", n_tready_low, n_exe_tready_low);
    n_err++;
  end
  check_gatex_end();
endtask

task automatic run_gatex(input string name, output bit found);
  found = 1;
  case (name)
    "x_smoke": t_x_smoke();
    "x_lost_head": t_x_lost_head();
    "x_lost_position": t_x_lost_position();
    "x_handle_window": t_x_handle_window();
    "x_venue": t_x_venue();
    "x_rate": t_x_rate();
    default: found = 0;
  endcase
endtask
