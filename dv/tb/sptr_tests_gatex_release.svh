// RELEASES THAT DECIDE ORDERS

localparam int XR_ACCOUNTS = 4;  // accounts 0 to 3 carry the tight limits
localparam int XR_INSTRUMENTS = 8;  // issuer i mod 4 in the default tables
localparam longint unsigned XR_QTY_MIN = 20_000;
localparam int XR_QTY_SPAN = 40_000;
localparam int XR_FLOOR_PCT = 5;  // orders that pass only because of a release, least share

bit xr_hold;  // the pair sender has both drivers to itself
int xr_pairs;
int xr_orders;
int xr_rpt_then_ord_acct;  // job spacing of 2 at the exposure stage, report first
int xr_rpt_then_ord_issuer;
int xr_ord_then_rpt_acct;  // order first
int xr_ord_then_rpt_issuer;

function automatic sptr_msg xr_order(int acct, int instr, int side);
  longint unsigned qty;
  int unsigned px;
  qty = XR_QTY_MIN + $urandom % XR_QTY_SPAN;
  px = 99_000_000 + $urandom % 2_000_000;
  return order(acct, instr, side, px, qty, settle_day(2 + $urandom % 8));
endfunction

// Account sides near a few notionals in rounds 0 and 2, issuers in rounds 1 and 2
task automatic xr_limits(int round);
  longint unsigned buy, sell, iss;
  for (int a = 0; a < XR_ACCOUNTS; a++) begin
    buy = 64'd8_000_000 + longint'($urandom % 8_000) * 1000;
    sell = 64'd8_000_000 + longint'($urandom % 8_000) * 1000;
    if (round == 1) begin
      buy = 64'd1_000_000_000;
      sell = 64'd1_000_000_000;
    end
    commit_acc(a, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, buy, sell, 4, 1000);
  end
  for (int i = 0; i < 4; i++) begin
    iss = (round == 0) ? 64'd1_000_000_000_000 : 64'd14_000_000 + longint'($urandom % 10_000) * 1000;
    commit_iss(i, 1, iss);
  end
  wait_quiet();
endtask

task automatic xr_feed(int n);
  sptr_msg m;
  int sent;
  sent = 0;
  while (sent < n && rst_n) begin
    while ((drv_q.size() > 1 || orders_hold || xr_hold) && rst_n) @(posedge clk);
    if ($urandom % 100 < 40) wait_cycles($urandom % 13);
    if (orders_hold || xr_hold) continue;
    if ($urandom % 100 < 4) m = rand_bad();
    else begin
      m = xr_order($urandom % XR_ACCOUNTS, $urandom % XR_INSTRUMENTS, $urandom % 2);
      xr_orders++;
    end
    if ($urandom % 100 < 5) add_gaps(m, 2);
    send(m);
    sent++;
  end
  wait_driver();
  traffic_on = 0;
endtask

task automatic xr_venue();
  sptr_msg m;
  while (traffic_on && rst_n) begin
    while ((exe_q.size() > 1 || xr_hold) && rst_n && traffic_on) @(posedge clk);
    if ($urandom % 100 < 35) wait_cycles($urandom % 9);
    if (xr_hold || !traffic_on) continue;
    if (sptr_m_free_count() == 0 && live.size() > 0 && !venue_close_ok()) begin
      venue_make_room(1 + live.size() / 2);
      continue;
    end
    m = venue_next(3, 5);
    if ($urandom % 100 < 5) add_gaps(m, 2);
    send_report(m);
  end
  wait_reports();
endtask

// A report on a live order and a new order of its account, side and instrument, the order
// anchored 2 to 16 cycles after the report, with both drivers idle
task automatic xr_pair_run();
  sptr_msg rpt, ord;
  sptr_live_order o;
  int h, k, rid, oid;
  while (traffic_on && rst_n) begin
    wait_cycles(80 + $urandom % 160);
    if (!traffic_on || orders_hold) continue;
    xr_hold = 1;
    while ((drv_q.size() > 0 || drv_busy || exe_q.size() > 0 || exe_busy) && rst_n) @(posedge clk);
    h = pick_live();
    if (h >= 0 && live[h].acct < XR_ACCOUNTS) begin
      o = live[h];
      rpt = live_report(h, venue_close_ok());
      if (rpt != null) begin
        ord = xr_order(o.acct, o.instr, o.side);
        xr_orders++;
        k = 2 + $urandom % 15;
        xc_pair(rpt, ord, k, rid, oid);
        xr_pairs++;
      end
    end
    xr_hold = 0;
  end
endtask

// Order jobs against report B jobs at the exposure unit's ports. Both arrive 29 cycles after
// their job, so a spacing of 2 there is a spacing of 2 at the exposure stage.
task automatic xr_spacing_monitor();
  longint order_cyc, report_cyc;
  int order_acct, order_side, order_issuer, report_acct, report_side, report_issuer;
  bit same_acct, same_issuer;
  order_cyc = -100;
  report_cyc = -100;
`ifdef GATE_NETLIST
  // A netlist keeps no unit ports, so the spacing cannot be counted there.
  $error("the exposure spacing monitor needs the exposure unit's ports, which a netlist lacks");
  n_err++;
`else
  while (traffic_on && rst_n) begin
    @(posedge clk);
    if (`SPTR_DUT.u_core.u_expo.rx_job_valid === 1'b1) begin
      order_acct = `SPTR_DUT.u_core.u_expo.rx_job_acct;
      order_side = `SPTR_DUT.u_core.u_expo.rx_job_side;
      order_issuer = ins_issuer_of(`SPTR_DUT.u_core.u_expo.rx_job_instr);
      order_cyc = cyc;
      same_acct = report_acct == order_acct && report_side == order_side;
      same_issuer = report_issuer == order_issuer;
      if (order_cyc - report_cyc == EXPO_GAP) begin
        xr_rpt_then_ord_acct += same_acct;
        xr_rpt_then_ord_issuer += same_issuer;
      end
    end
    if (`SPTR_DUT.u_core.u_expo.sched_rpt_valid === 1'b1) begin
      report_acct = `SPTR_DUT.u_core.u_expo.sched_rpt_acct;
      report_side = `SPTR_DUT.u_core.u_expo.sched_rpt_side;
      report_issuer = `SPTR_DUT.u_core.u_expo.sched_rpt_issuer;
      report_cyc = cyc;
      same_acct = report_acct == order_acct && report_side == order_side;
      same_issuer = report_issuer == order_issuer;
      if (report_cyc - order_cyc == EXPO_GAP) begin
        xr_ord_then_rpt_acct += same_acct;
        xr_ord_then_rpt_issuer += same_issuer;
      end
    end
  end
`endif
endtask

task automatic t_x_release();
  int unsigned passes_before, compares_before, by_release;
  int orders_per_round, limit_rejects, passes;
  real share;
  setup_gatex();
  if (!$value$plusargs("orders=%d", orders_per_round)) orders_per_round = 1500;
  release_window_on = 1;
  xr_orders = 0;
  xr_pairs = 0;
  passes_before = sptr_m_release_passes();
  compares_before = sptr_m_limit_compares();
  for (int round = 0; round < 3; round++) begin
    xr_limits(round);
    traffic_on = 1;
    fork
      xr_feed(orders_per_round);
      xr_venue();
      xr_pair_run();
      xr_spacing_monitor();
    join
    wait_quiet();
    check_counters();
    check_exposure();
    check_reservations();
    check_reports();
    $display("release round %0d: %0d orders so far, %0d passed only because of a release", round,
             xr_orders, sptr_m_release_passes() - passes_before);
  end
  release_window_on = 0;
  venue_make_room(live.size());
  check_gatex_end();

  by_release = sptr_m_release_passes() - passes_before;
  passes = tally[RSN_PASS];
  limit_rejects = tally[RSN_ACCOUNT_LIMIT] + tally[RSN_ISSUER_LIMIT];
  share = (xr_orders > 0) ? 100.0 * by_release / xr_orders : 0.0;
  $display("release: %0d orders (%0d of them in report and order pairs), %0d passes, %0d limit rejects, %0d limit compares",
           xr_orders, xr_pairs, passes, limit_rejects, sptr_m_limit_compares() - compares_before);
  $display("release: %0d orders passed only because of a release, %0.1f %% of the orders, floor %0d %%",
           by_release, share, XR_FLOOR_PCT);
  $display("release: %0d orders decided inside a release window with another outcome possible, %0d records showed it",
           n_window_orders, n_window_taken);
  $display("release: exposure jobs 2 cycles apart, report then order %0d (account side) %0d (issuer), order then report %0d (account side) %0d (issuer)",
           xr_rpt_then_ord_acct, xr_rpt_then_ord_issuer, xr_ord_then_rpt_acct,
           xr_ord_then_rpt_issuer);
  if (by_release * 100 < XR_FLOOR_PCT * xr_orders) begin
    $error("only %0d of %0d orders passed because of a release, floor %0d %%", by_release,
           xr_orders, XR_FLOOR_PCT);
    n_err++;
  end
  if (xr_rpt_then_ord_acct == 0 || xr_rpt_then_ord_issuer == 0 || xr_ord_then_rpt_acct == 0 ||
      xr_ord_then_rpt_issuer == 0) begin
    $error("a report and an order of one account side or issuer never reached the exposure stage 2 cycles apart in each order");
    n_err++;
  end
endtask

task automatic run_gatex_release(input string name, output bit found);
  found = 1;
  case (name)
    "x_release": t_x_release();
    default: found = 0;
  endcase
endtask
