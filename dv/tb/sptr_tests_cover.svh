// ARRIVALS AT THE EXPOSURE STAGE

// Handles that the partial fills of x_arrivals keep open
int xa_handle[2];

// One round: a partial fill R1, an order anchored k cycles after it (before it when k is
// negative), a second partial fill anchored r2 cycles after R1 when r2 is nonzero, and an
// exposure read of target whose write handshake falls d cycles after the anchor of R1 when d
// is not negative. The order passes and is cancelled at the end of the round.
task automatic xa_round(int k, int r2, int d, int target);
  sptr_msg rpt, second, ord;
  sptr_action act;
  longint b0, h, want, seen;
  int rid, oid, id, hd, n0, index;
  wait_quiet();
  hd = sptr_m_free_handle(0);

  // a reservation that no request of the round touches, or an account that none uses
  index = (target == XTGT_RSV) ? sptr_m_free_handle(1) : XC_FREE_ACCT;
  rpt = mk_report(RPT_TYPE_PARTIAL, xa_handle[0], XC_PRICE, 1);
  ord = xc_order(3, 4, 0, 1_000);
  if (k >= 4) ord.gap[0] = k - 4;
  else rpt.gap[0] = 4 - k;

  @(posedge clk);
  rid = rpt_sent;
  oid = msg_sent;
  n0 = n_rpt_in;
  send_report(rpt);
  live[xa_handle[0]].remaining -= 1;
  if (r2 != 0) begin
    second = mk_report(RPT_TYPE_PARTIAL, xa_handle[1], XC_PRICE, 1);
    second.gap[0] = r2 - 4;
    send_report(second);
    live[xa_handle[1]].remaining -= 1;
  end
  send(ord);

  // the access, timed on the anchor of R1
  if (d >= 0) begin
    while (n_rpt_in == n0 && rst_n) @(posedge clk);
    b0 = rpt_last_b0;
    want = b0 + 3 + d;
    if (cyc > want - reg_wr_lead) begin
      $error("testbench: access for cycle %0d started too late (cycle %0d)", want, cyc);
      n_err++;
    end
    while (cyc < want - reg_wr_lead) @(posedge clk);
    reg_write_strb(REG_XACC_CMD, xc_xacc_word(XOP_READ, target, index), 4'hF, act, h);
    if (h != want) begin
      $error("testbench: access handshake in cycle %0d, wanted %0d", h, want);
      n_err++;
    end
    wait_cmd_clear(REG_XACC_STATUS, 0, seen);
    xc_xacc_results(act, $sformatf("access %0d cycles after a partial fill", d));
  end
  wait_quiet();
  xc_pair_offset(rid, oid, k);

  if (live.exists(hd)) begin
    xc_report(RPT_TYPE_CANCEL, hd, 0, id);
    xc_expect(id, XOUT_CANCEL, "cancel of the order of the round");
  end else begin
    $error("order %0d cycles after a partial fill took no handle", k);
    n_err++;
  end
endtask

// Offsets swept around four meetings: a report that waits 4 cycles behind an access and an
// order, an access that waits 7 cycles behind two reports and an order, an order, a report and
// a reservation access arriving 2 cycles apart, and an order entry that meets a report
// write-back and a report read of the open-order table.
task automatic t_x_arrivals();
  setup_gatex();
  measure_reg_wr_lead();
  xc_open(1, 1, 0, 5_000_000, xa_handle[0]);
  xc_open(2, 2, 1, 5_000_000, xa_handle[1]);

  for (int k = 8; k <= 11; k++) for (int d = 4; d <= 11; d++) xa_round(k, 0, d, XTGT_ACCT);
  for (int k = 9; k <= 12; k++) for (int d = 5; d <= 12; d++) xa_round(k, 5, d, XTGT_ACCT);
  for (int k = 4; k <= 8; k++) for (int d = 6; d <= 14; d++) xa_round(k, 0, d, XTGT_RSV);
  for (int k = -31; k <= -26; k++) for (int r2 = 5; r2 <= 7; r2++) xa_round(k, r2, -1, XTGT_ACCT);

  check_counters();
  check_exposure();
  xc_close_all();
  check_gatex_end();
endtask

// OPEN-ORDER STAGING WORDS

// Every staging word read back under the field mask of the staging word table, then committed
// as a closed entry to a free handle and read back from the table
task automatic t_x_oot_stage();
  int unsigned pat[3];
  int unsigned mask[6];
  int idx, id;
  longint seen;
  setup_gatex();
  mask = '{32'h03FF_0003, 32'h3FFF_0FFF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF,
           32'hFFFF_FFFF};
  idx = handle_count() - 1;
  pat = '{32'hFFFF_FFFF, $urandom, 32'h0000_0000};
  foreach (pat[p]) begin
    for (int w = 0; w < 6; w++)
      rw_check(REG_OOT_STAGE + 4 * w, mask[w], ~mask[w], pat[p] ^ w,
               $sformatf("OOT_STAGE word %0d", w));

    // the open flag cleared, so that the handle stays free
    reg_wr(REG_OOT_STAGE, pat[p] & ~32'h1);
    reg_wr(REG_OOT_CMD, idx);
    wait_cmd_clear(REG_OOT_CMD, 0, seen);
    check_readback(6, idx);
  end

  xc_report(RPT_TYPE_FILL, idx, 1_000, id);
  xc_expect(id, XOUT_NOT_OPEN, "fill on a free handle committed closed");
  xc_expect_free(handle_count(), "XSTATUS free count after the commits");
  check_gatex_end();
endtask

// RESERVATION REPAIRED BY A SET

// A set over a corrupt reservation returns the stored word with the parity bit and writes A
// with good parity; the closing fill then releases A
task automatic t_x_rsv_repair();
  int h, id, perr;
  bit [63:0] ra, rb;
  longint unsigned n;
  setup_gatex();
  xc_open(1, 1, 0, 40_000, h);
  n = xc_notional(1, 40_000);
  clear_parity_reg();
  xc_corrupt(XTGT_RSV, h);
  xacc(XOP_READ, XTGT_RSV, h, 0, 0, ra, rb, perr);
  check_parity_reg(1, TID_RSV, h);
  clear_parity_reg();

  xacc(XOP_SET, XTGT_RSV, h, n - 5, 0, ra, rb, perr);
  if (perr != 1) begin
    $error("set over a corrupt reservation: parity bit %0d, expected 1", perr);
    n_err++;
  end
  xc_expect_word(XTGT_RSV, h, 0, n - 5, "reservation after the repair");
  check_parity_reg(1, TID_RSV, h);
  clear_parity_reg();

  xc_report(RPT_TYPE_FILL, h, 40_000, id);
  xc_expect(id, XOUT_FILL, "fill after the repair");
  xc_expect_word(XTGT_RSV, h, 0, 0, "reservation after the fill");
  xc_expect_word(XTGT_ACCT, 1, 0, 5, "open buy left by the repaired reservation");
  check_gatex_end();
endtask

task automatic run_cover(input string name, output bit found);
  found = 1;
  case (name)
    "x_arrivals": t_x_arrivals();
    "x_oot_stage": t_x_oot_stage();
    "x_rsv_repair": t_x_rsv_repair();
    default: found = 0;
  endcase
endtask
