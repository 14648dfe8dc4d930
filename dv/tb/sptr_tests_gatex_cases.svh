// GATE-X DIRECTED CASES

localparam int XC_PRICE = 100_000_000;
localparam int XC_OOT_BUSY_MAX = 12;  // OOT_CMD busy after the write handshake, after the sweep
localparam int XC_XACC_BUSY_MAX = 42;  // XACC busy after the write handshake in Gate-X
localparam int XC_FREE_ACCT = 20;  // no order or report uses it

// HELPERS

// Default tables with the global kill left engaged
task automatic xc_tables();
  reg_wr(REG_BUSDATE, dw(2026, 12, 21));
  for (int i = 0; i < n_def_iss; i++) commit_iss(i, 1, 64'd1_000_000_000_000_000);
  for (int i = 0; i < n_def_acc; i++) commit_acc_default(i);
  for (int i = 0; i < n_def_ins; i++) commit_ins_default(i);
  wait_quiet();
endtask

function automatic sptr_msg xc_order(int acct, int instr, int side, longint unsigned qty);
  return order(acct, instr, side, XC_PRICE, qty, settle_day(3));
endfunction

// Notional at the test price and settlement, from the model's calendar and amount functions
function automatic longint unsigned xc_notional(int instr, longint unsigned qty);
  /* verilator no_inline_task */
  int unsigned w0, prev, next, start, settle;
  int n, d;
  longint unsigned prin, accr;
  settle = settle_day(3);
  w0 = tb_ins[instr][0];
  sptr_m_coupon_dates(settle, tb_ins[instr][2], (w0 >> 4) & 3, (w0 >> 6) & 1, prev, next);
  start = (settle < tb_ins[instr][4]) ? tb_ins[instr][3] : prev;
  sptr_m_day_count((w0 >> 1) & 7, (w0 >> 4) & 3, start, settle, prev, next, n, d);
  sptr_m_amounts(qty, XC_PRICE, tb_ins[instr][1], n, d, prin, accr);
  return prin + accr;
endfunction

// Order that must pass and take the handle at the head of the list
task automatic xc_open(int acct, int instr, int side, longint unsigned qty, output int handle);
  int want;
  want = sptr_m_free_handle(0);
  order_to_venue(xc_order(acct, instr, side, qty), handle);
  if (handle < 0 || handle != want) begin
    $error("order of account %0d: handle %0d, head of the free list %0d", acct, handle, want);
    n_err++;
  end
endtask

// Report with a good CRC, also applied to the venue's view of a live handle
task automatic xc_report(int rtype, int handle, longint unsigned qty, output int id);
  id = rpt_sent;
  send_report(mk_report(rtype, handle, (rtype <= RPT_TYPE_PARTIAL) ? XC_PRICE : 0, qty));
  if (live.exists(handle)) begin
    if (rtype == RPT_TYPE_PARTIAL && qty < live[handle].remaining)
      live[handle].remaining -= qty;
    else venue_close(handle);
  end
endtask

function automatic sptr_in_rec xc_msg(int id);
  foreach (hist_q[i]) if (hist_q[i].id == id) return hist_q[i];
  foreach (in_q[i]) if (in_q[i].id == id) return in_q[i];
  return null;
endfunction

// The model's outcome of report id against the one the specification gives
task automatic xc_expect(int id, int outcome, string what);
  int seen;
  wait_quiet();
  seen = report_outcome(id);
  if (seen != outcome) begin
    $error("testbench: %s: report %0d counted by the model as %0d, specified %0d", what, id, seen,
           outcome);
    n_err++;
  end
endtask

task automatic xc_expect_reason(int id, int reason, string what);
  sptr_in_rec m;
  wait_quiet();
  m = xc_msg(id);
  if (m == null || m.reason != reason) begin
    $error("testbench: %s: message %0d has reason %0d in the model, specified %0d", what, id,
           (m == null) ? -1 : m.reason, reason);
    n_err++;
  end
endtask

// An exposure word read through the access, against the model (inside xacc) and against a
// value worked out by the test
task automatic xc_expect_word(int target, int idx, int side, bit [63:0] want, string what);
  bit [63:0] ra, rb;
  int perr;
  xacc(XOP_READ, target, idx, 0, 0, ra, rb, perr);
  if ((side ? rb : ra) !== want) begin
    $error("%s: target %0d index %0d side %0d reads %0d, expected %0d", what, target, idx, side,
           side ? rb : ra, want);
    n_err++;
  end
endtask

task automatic xc_expect_free(int count, string what);
  if (sptr_m_free_count() != count) begin
    $error("testbench: %s: model free list holds %0d handles, expected %0d", what,
           sptr_m_free_count(), count);
    n_err++;
  end
  reg_check(REG_XSTATUS, 32'h7FFF, count, what);
endtask

// Close every order the venue holds, one report each
task automatic xc_close_all();
  int keys[$];
  foreach (live[h]) keys.push_back(h);
  foreach (keys[i]) send_report(live_report_closing(keys[i]));
  wait_quiet();
endtask

// Results and parity bit of an access against the model's
task automatic xc_xacc_results(sptr_action act, string what);
  int unsigned lo, hi, st;
  bit [63:0] ra, rb;
  reg_rd(REG_XACC_RA_LO, lo);
  reg_rd(REG_XACC_RA_HI, hi);
  ra = {hi, lo};
  reg_rd(REG_XACC_RB_LO, lo);
  reg_rd(REG_XACC_RB_HI, hi);
  rb = {hi, lo};
  reg_rd(REG_XACC_STATUS, st);
  if (act == null) return;
  while (!act.applied && rst_n) @(posedge clk);
  if (ra !== act.ra || rb !== act.rb || st[1] !== (act.perr != 0)) begin
    $error("%s: op %0d target %0d index %0d gives RA %0d RB %0d parity %0d, model %0d %0d %0d",
           what, act.op, act.target, act.index, ra, rb, st[1], act.ra, act.rb, act.perr);
    n_err++;
  end
endtask

task automatic xc_operands(bit [63:0] a, bit [63:0] b);
  reg_wr(REG_XACC_A_LO, a[31:0]);
  reg_wr(REG_XACC_A_HI, a[63:32]);
  reg_wr(REG_XACC_B_LO, b[31:0]);
  reg_wr(REG_XACC_B_HI, b[63:32]);
endtask

function automatic int unsigned xc_xacc_word(int op, int target, int idx);
  return (target[1] << XCMD_TARGET_HI_BIT) | (op << XCMD_OP_LSB) | (target[0] << XCMD_TARGET_BIT) |
         idx;
endfunction

// Command write, then status reads until busy is clear. The access completed before the
// address handshake of the first read that shows it clear. A read at or past the bound that
// still shows busy fails.
task automatic xc_command_bound(bit [11:0] cmd_addr, bit [11:0] status_addr, int unsigned data,
                                int bound, string what, output sptr_action act,
                                output int latency, output longint h);
  longint c;
  bit [31:0] d;
  bit [1:0] resp;
  reg_write_strb(cmd_addr, data, 4'hF, act, h);
  latency = -1;
  while (rst_n) begin
    axil_read(status_addr, d, resp, c);
    if (!d[0]) begin
      latency = c - h;
      return;
    end
    if (c - h >= bound) begin
      $error("%s: busy in a status read %0d cycles after the write handshake", what, c - h);
      n_err++;
      latency = c - h;
      return;
    end
  end
endtask

// Let the record of message id carry either its own reason or another one
task automatic xc_allow_reason(int id, int reason);
  sptr_exp_rec e;
  while (!exp_has(id) && rst_n) @(posedge clk);
  e = exp_find(id);
  if (e == null || e.is_pass) return;
  e.has_alt = 1;
  e.rec_alt = e.rec;
  e.rec_alt[255:248] = reason;
endtask

// Report and order sent together so that the order's anchor falls k cycles after the
// report's (neither has idle cycles). Both drivers must be idle.
task automatic xc_pair(sptr_msg rpt, sptr_msg ord, int k, output int rid, output int oid);
  if (k >= 4) ord.gap[0] = k - 4;
  else rpt.gap[0] = 4 - k;
  @(posedge clk);
  rid = rpt_sent;
  oid = msg_sent;
  send_report(rpt);
  send(ord);
endtask

// Anchor of the order minus anchor of the report, from the monitors
task automatic xc_pair_offset(int rid, int oid, int k);
  sptr_rpt_rec r;
  sptr_in_rec m;
  r = report_by_id(rid);
  m = xc_msg(oid);
  if (r == null || m == null || !r.anchored || !m.anchored) begin
    $error("testbench: report %0d or order %0d not seen", rid, oid);
    n_err++;
  end else if (m.anchor - r.anchor != k) begin
    $error("testbench: order anchored %0d cycles after the report, wanted %0d",
           m.anchor - r.anchor, k);
    n_err++;
  end
endtask

// HANDLE STAMPING

// The pass as seen against its input: the handle in bits 13:0 of bytes 40-41, every other
// byte of bytes 0 to 59 unchanged, and the CRC of the new bytes
task automatic xc_check_stamp(sptr_msg m, int handle, string what);
  bit [63:0] want;
  for (int i = 0; i < 8; i++) begin
    want = m.data[i];
    if (i == 5) want[15:0] = handle;
    if (i == 7) want[63:32] = crc32_beats(pass_seen, 60);
    if (pass_seen[i] !== want) begin
      $error("%s: pass beat %0d is %h, expected %h", what, i, pass_seen[i], want);
      n_err++;
    end
  end
endtask

task automatic t_x_stamp();
  bit [15:0] fields[$];
  sptr_msg m;
  int h, keys[$];
  setup_gatex();
  fields = '{16'hFFFF, 16'h0000, 16'h3FFF, 16'hC000, 16'h8000, 16'h4000, 16'h0001, 16'h5A5A,
             16'hA5A5, 16'h7FFF, 16'h2AAA, 16'h1555};
  foreach (fields[i]) begin
    m = xc_order(1 + i % 4, i % 8, i % 2, 10_000 + i);
    m.data[5][15:0] = fields[i];
    fix_crc(m);
    xc_open_msg(m, h);
    xc_check_stamp(m, h, $sformatf("handle field %h", fields[i]));
  end

  // a field that already holds the handle leaves the CRC as it was
  m = xc_order(2, 3, 0, 77_000);
  m.data[5][15:0] = sptr_m_free_handle(0);
  fix_crc(m);
  xc_open_msg(m, h);
  xc_check_stamp(m, h, "field equal to the handle");
  if (pass_seen[7][63:32] !== m.data[7][63:32]) begin
    $error("pass CRC %h differs from the input CRC %h, with the field equal to the handle",
           pass_seen[7][63:32], m.data[7][63:32]);
    n_err++;
  end
  xc_close_all();

  // back to back at line rate with random fields, then every handle closed again, so that
  // the handles go round the list several times
  expect_lat48 = 1;
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < handle_count() - 2; i++) begin
      m = rand_order();
      if (i % 5 == 0) begin
        m.data[5][15:0] = 16'hFFFF;
        fix_crc(m);
      end
      send(m);
    end
    wait_quiet();
    xc_close_all();
  end
  expect_lat48 = 0;
  check_gatex_end();
endtask

// Order sent alone that must pass with the handle at the head
task automatic xc_open_msg(sptr_msg m, output int handle);
  int want;
  want = sptr_m_free_handle(0);
  order_to_venue(m, handle);
  if (handle < 0 || handle != want) begin
    $error("order: handle %0d, head of the free list %0d", handle, want);
    n_err++;
  end
endtask

// REPORTS ON HANDLES THAT ARE NOT OPEN

// A rejected order takes no handle, so a report on the field it carried is classified by the
// handle it names
task automatic t_x_rejected_handle();
  sptr_msg m;
  int h, h0, id, oid;
  setup_gatex();
  commit_acc(2, 1, 0, 64'd5_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
             64'd100_000_000_000_000, 4, 1000);
  xc_open(1, 1, 0, 10_000, h0);

  // B is rejected for its face and carries handle 1 in its field, the head of the list
  m = xc_order(2, 1, 0, 9_000);
  m.data[5][15:0] = sptr_m_free_handle(0);
  fix_crc(m);
  oid = msg_sent;
  order_to_venue(m, h);
  xc_expect_reason(oid, RSN_MAX_FACE, "order over its face");
  for (int t = RPT_TYPE_FILL; t <= RPT_TYPE_VENUE_REJECT; t++) begin
    xc_report(t, m.data[5][15:0], 9_000, id);
    xc_expect(id, XOUT_NOT_OPEN, "report on the field of a rejected order");
  end
  check_reports();
  xc_expect_word(XTGT_RSV, m.data[5][15:0], 0, 0, "reservation of the rejected order's field");
  xc_expect_word(XTGT_FNET, 2, 0, 0, "filled net of the rejected order's account");

  // the next pass takes that handle all the same, and six more empty the list
  xc_open(3, 2, 1, 20_000, h);
  if (h != 1) begin
    $error("pass after the rejected order took handle %0d, expected 1", h);
    n_err++;
  end
  for (int i = 0; i < 6; i++) xc_open(3 + i % 3, 3 + i, i % 2, 30_000 + 1000 * i, h);
  xc_expect_free(0, "XSTATUS free count with every handle open");

  // C passes every other check and is rejected with NO_HANDLE, its field out of range
  m = xc_order(4, 5, 0, 12_000);
  m.data[5][15:0] = handle_count();
  fix_crc(m);
  oid = msg_sent;
  order_to_venue(m, h);
  xc_expect_reason(oid, RSN_NO_HANDLE, "order with the list empty");
  xc_report(RPT_TYPE_FILL, handle_count(), 12_000, id);
  xc_expect(id, XOUT_NOT_OPEN, "fill on the field of a NO_HANDLE order");

  // D is rejected with NO_HANDLE naming handle 5, which another order holds, so the fill on
  // that field applies to the order holding handle 5
  m = xc_order(4, 5, 0, 12_000);
  m.data[5][15:0] = 5;
  fix_crc(m);
  oid = msg_sent;
  order_to_venue(m, h);
  xc_expect_reason(oid, RSN_NO_HANDLE, "second order with the list empty");
  xc_report(RPT_TYPE_PARTIAL, 5, 1_000, id);
  xc_expect(id, XOUT_PARTIAL, "partial fill on a field that an open order holds");

  // a cancel frees handle 0, and E names it while rejected for its face
  xc_report(RPT_TYPE_CANCEL, h0, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel of the first order");
  m = xc_order(2, 6, 1, 8_000);
  m.data[5][15:0] = h0;
  fix_crc(m);
  oid = msg_sent;
  order_to_venue(m, h);
  xc_expect_reason(oid, RSN_MAX_FACE, "order over its face with one handle free");
  xc_report(RPT_TYPE_FILL, h0, 8_000, id);
  xc_expect(id, XOUT_NOT_OPEN, "fill on a free handle named by a rejected order");
  xc_expect_free(1, "XSTATUS free count with handle 0 free");
  xc_close_all();
  xc_expect_free(handle_count(), "XSTATUS free count after every close");
  check_gatex_end();
endtask

// Reports on an order already fully filled, and on one closed by a cancel
task automatic t_x_closed_handle();
  int h0, h1, id;
  longint unsigned n1;
  setup_gatex();
  xc_open(1, 2, 0, 30_000, h0);
  xc_open(2, 3, 1, 40_000, h1);
  n1 = xc_notional(3, 40_000);
  xc_expect_word(XTGT_RSV, h1, 0, n1, "reservation of an open order");
  xc_report(RPT_TYPE_PARTIAL, h0, 10_000, id);
  xc_expect(id, XOUT_PARTIAL, "partial fill");
  xc_report(RPT_TYPE_FILL, h0, 20_000, id);
  xc_expect(id, XOUT_FILL, "fill of the remaining quantity");
  xc_report(RPT_TYPE_CANCEL, h1, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel");
  check_reports();

  // the venue repeats itself on both closed handles
  for (int t = RPT_TYPE_FILL; t <= RPT_TYPE_VENUE_REJECT; t++) begin
    xc_report(t, h0, 20_000, id);
    xc_expect(id, XOUT_NOT_OPEN, "report on a filled handle");
    xc_report(t, h1, 40_000, id);
    xc_expect(id, XOUT_NOT_OPEN, "report on a cancelled handle");
  end

  // back to back, four cycles apart
  for (int i = 0; i < 8; i++) xc_report(RPT_TYPE_FILL + i % 4, (i % 2) ? h1 : h0, 5_000, id);
  wait_quiet();
  check_reports();
  xc_expect_word(XTGT_RSV, h0, 0, 0, "reservation of the filled handle");
  xc_expect_word(XTGT_RSV, h1, 0, 0, "reservation of the cancelled handle");
  xc_expect_word(XTGT_ACCT, 1, 0, 0, "open buy of the filled order's account");
  xc_expect_word(XTGT_ACCT, 2, 1, 0, "open sell of the cancelled order's account");
  xc_expect_word(XTGT_ISSUER, 2, 0, 0, "issuer of the filled order");
  xc_expect_word(XTGT_ISSUER, 3, 0, 0, "issuer of the cancelled order");
  xc_expect_word(XTGT_FNET, 2, 0, 0, "filled net of the cancelled order's account");
  xc_expect_free(handle_count(), "XSTATUS free count");
  check_readback(6, h0);
  check_readback(6, h1);
  check_gatex_end();
endtask

// Reports on handles never opened since the sweep, and handle fields at and above the count
task automatic t_x_never_opened();
  int h0, h1, id;
  int fields[$];
  setup_gatex();
  xc_open(1, 1, 0, 50_000, h0);
  xc_open(2, 2, 1, 60_000, h1);
  for (int h = 2; h < handle_count(); h++) fields.push_back(h);

  // fields whose low bits name the open handles 0 and 1
  fields.push_back(handle_count());
  fields.push_back(handle_count() + 1);
  fields.push_back(16'h3FFF);
  fields.push_back(16'h4000);
  fields.push_back(16'h4001);
  fields.push_back(16'h8000);
  fields.push_back(16'hC000);
  fields.push_back(16'hC001);
  fields.push_back(16'hFFFF);
  foreach (fields[i]) begin
    xc_report(RPT_TYPE_FILL + i % 4, fields[i], 50_000, id);
    xc_expect(id, XOUT_NOT_OPEN, $sformatf("report on handle field %h", fields[i]));
  end

  // the same back to back
  foreach (fields[i]) xc_report(RPT_TYPE_FILL + (i + 1) % 4, fields[i], 60_000, id);
  wait_quiet();
  check_reports();
  check_readback(6, h0);
  check_readback(6, h1);
  xc_expect_word(XTGT_RSV, h0, 0, xc_notional(1, 50_000), "reservation of open handle 0");
  xc_expect_word(XTGT_RSV, h1, 0, xc_notional(2, 60_000), "reservation of open handle 1");
  xc_expect_word(XTGT_FNET, 1, 0, 0, "filled net of account 1");
  xc_expect_word(XTGT_FNET, 2, 0, 0, "filled net of account 2");
  xc_expect_free(handle_count() - 2, "XSTATUS free count");

  // both orders are still open
  xc_report(RPT_TYPE_PARTIAL, h0, 1_000, id);
  xc_expect(id, XOUT_PARTIAL, "partial fill on handle 0 after the stray reports");
  xc_report(RPT_TYPE_CANCEL, h1, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel on handle 1 after the stray reports");
  check_gatex_end();
endtask

// OVERFILL

task automatic t_x_overfill();
  int h[4], id;
  setup_gatex();
  xc_open(1, 1, 0, 50_000, h[0]);
  xc_open(2, 2, 1, 30_000, h[1]);
  xc_open(3, 3, 0, 1_000, h[2]);
  xc_open(4, 4, 1, 20_000, h[3]);

  // a fill above the remaining quantity after two partial fills
  xc_report(RPT_TYPE_PARTIAL, h[0], 10_000, id);
  xc_expect(id, XOUT_PARTIAL, "first partial fill");
  xc_report(RPT_TYPE_PARTIAL, h[0], 15_000, id);
  xc_expect(id, XOUT_PARTIAL, "second partial fill");
  xc_report(RPT_TYPE_FILL, h[0], 40_000, id);
  xc_expect(id, XOUT_OVERFILL, "fill of 40,000 with 25,000 remaining");

  // a partial fill above the remaining quantity
  xc_report(RPT_TYPE_PARTIAL, h[1], 29_999, id);
  xc_expect(id, XOUT_PARTIAL, "partial fill leaving 1");
  xc_report(RPT_TYPE_PARTIAL, h[1], 2, id);
  xc_expect(id, XOUT_OVERFILL, "partial fill of 2 with 1 remaining");

  // the largest quantity, and exactly one above
  xc_report(RPT_TYPE_FILL, h[2], 40'hFF_FFFF_FFFF, id);
  xc_expect(id, XOUT_OVERFILL, "fill of the largest quantity");
  xc_report(RPT_TYPE_FILL, h[3], 20_001, id);
  xc_expect(id, XOUT_OVERFILL, "fill one above the order quantity");
  check_reports();

  // the whole reservation released and every handle returned
  for (int i = 0; i < 4; i++) xc_expect_word(XTGT_RSV, h[i], 0, 0, "reservation after an overfill");
  xc_expect_word(XTGT_ACCT, 1, 0, 0, "open buy of account 1");
  xc_expect_word(XTGT_ACCT, 2, 1, 0, "open sell of account 2");
  xc_expect_word(XTGT_ACCT, 3, 0, 0, "open buy of account 3");
  xc_expect_word(XTGT_ACCT, 4, 1, 0, "open sell of account 4");
  for (int i = 1; i < 4; i++) xc_expect_word(XTGT_ISSUER, i, 0, 0, "issuer after the overfills");
  xc_expect_free(handle_count(), "XSTATUS free count after the overfills");
  for (int i = 0; i < 4; i++) check_readback(6, h[i]);
  check_gatex_end();
endtask

// NO FREE HANDLE

task automatic t_x_no_handle();
  int h, id, rid, oid, hc, live_keys[$];
  int offsets[$];
  sptr_in_rec m;
  setup_gatex();

  // account 1 holds 9 tokens and the tick is held, so every token spent shows
  commit_acc(1, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
             64'd100_000_000_000_000, 1, 9);
  commit_acc(2, 1, 0, 64'd5_000, 64'd10_000_000_000_000, 64'd100_000_000_000_000,
             64'd100_000_000_000_000, 4, 1000);
  reg_wr(REG_PRESCALE, 32'hFFFF_FFFF);
  for (int i = 0; i < handle_count(); i++) xc_open(1, i % 8, i % 2, 10_000 + 100 * i, h);
  xc_expect_free(0, "XSTATUS free count with every handle open");

  // an order that passes every other check takes no handle and no token
  oid = msg_sent;
  order_to_venue(xc_order(1, 3, 0, 5_000), h);
  xc_expect_reason(oid, RSN_NO_HANDLE, "order with the list empty");
  oid = msg_sent;
  order_to_venue(xc_order(1, 4, 1, 6_000), h);
  xc_expect_reason(oid, RSN_NO_HANDLE, "second order with the list empty");

  // an order failing an earlier check keeps its own reason
  oid = msg_sent;
  order_to_venue(xc_order(2, 4, 1, 6_000), h);
  xc_expect_reason(oid, RSN_MAX_FACE, "order over its face with the list empty");

  // account 1 has one token left: the order after a cancel passes, the next one is RATE
  xc_report(RPT_TYPE_CANCEL, 3, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel of handle 3");
  xc_open(1, 5, 0, 7_000, h);
  if (h != 3) begin
    $error("order after the cancel took handle %0d, expected 3", h);
    n_err++;
  end
  xc_report(RPT_TYPE_VENUE_REJECT, 4, 0, id);
  xc_expect(id, XOUT_VENUE_REJECT, "venue reject of handle 4");
  oid = msg_sent;
  order_to_venue(xc_order(1, 5, 0, 7_000), h);
  xc_expect_reason(oid, RSN_RATE, "order of account 1 with its bucket empty");
  xc_open(3, 5, 0, 7_000, h);
  reg_wr(REG_PRESCALE, 0);
  check_counters();
  check_reports();

  // a closing report and an order when the list is empty, on both sides of the window
  offsets = '{8, 9, 10, 15, 16, 17, 10, 15};
  foreach (offsets[i]) begin
    live_keys.delete();
    foreach (live[k]) live_keys.push_back(k);
    hc = live_keys[$urandom % live_keys.size()];
    venue_close(hc);
    xc_pair(mk_report(RPT_TYPE_CANCEL, hc, 0, 0), xc_order(3, 6, i % 2, 4_000 + i), offsets[i],
            rid, oid);
    wait_quiet();
    xc_pair_offset(rid, oid, offsets[i]);
    m = xc_msg(oid);
    if (offsets[i] <= 10) begin
      xc_expect_reason(oid, RSN_NO_HANDLE, $sformatf("order %0d cycles after the close", offsets[i]));
      xc_open(3, 6, 0, 3_000, h);
    end else begin
      xc_expect_reason(oid, RSN_PASS, $sformatf("order %0d cycles after the close", offsets[i]));
      if (pass_seen[5][13:0] != hc) begin
        $error("order %0d cycles after the close took handle %0d, the close returned %0d",
               offsets[i], pass_seen[5][13:0], hc);
        n_err++;
      end
    end
    xc_expect_free(0, "XSTATUS free count after the close and its order");
  end
  xc_close_all();
  check_gatex_end();
endtask

// HANDLE REUSE

// The list is first in, first out: a pass takes the head and a close appends at the tail,
// in the order of the reports
task automatic t_x_handle_reuse();
  int fifo[$], keys[$];
  int h, id, want, n, acct_old, acct_new;
  for (int i = 0; i < handle_count(); i++) fifo.push_back(i);
  setup_gatex();
  for (int round = 0; round < 40; round++) begin

    // the second half with both output ports held off at random
    bp_mode_pass = (round >= 20);
    bp_mode_rej  = (round >= 20);
    bp_pct_pass  = 40;
    bp_pct_rej   = 40;
    n = 1 + $urandom % fifo.size();
    for (int i = 0; i < n; i++) begin
      want = fifo.pop_front();
      order_to_venue(xc_order(1 + $urandom % 7, $urandom % 16, $urandom % 2,
                              1_000 + $urandom % 90_000), h);
      if (h != want) begin
        $error("round %0d: pass took handle %0d, the list gives %0d", round, h, want);
        n_err++;
      end
    end

    // close a random share of the open orders, back to back
    keys.delete();
    foreach (live[k]) keys.push_back(k);
    keys.shuffle();
    n = (fifo.size() == 0) ? 1 + $urandom % keys.size() : $urandom % (keys.size() + 1);
    for (int i = 0; i < n; i++) begin
      send_report(live_report_closing(keys[i]));
      fifo.push_back(keys[i]);
    end
    wait_quiet();
    if (round % 10 == 9) check_reports();
  end
  bp_mode_pass = 0;
  bp_mode_rej  = 0;

  // a report meant for the old order of a reused handle applies to the new one (account 0
  // has had no order before)
  xc_close_all();
  acct_old = 0;
  xc_open(acct_old, 3, 0, 50_000, h);
  xc_report(RPT_TYPE_CANCEL, h, 0, id);
  for (int i = 0; i < handle_count(); i++) begin
    int other;
    xc_open(5, 6, 1, 40_000, other);
    if (other == h) break;
  end
  acct_new = 5;
  xc_report(RPT_TYPE_PARTIAL, h, 10_000, id);
  xc_expect(id, XOUT_PARTIAL, "partial fill on a reused handle");
  if (report_by_id(id) == null || report_by_id(id).acct != acct_new) begin
    $error("testbench: report on the reused handle went to account %0d, not %0d",
           (report_by_id(id) == null) ? -1 : report_by_id(id).acct, acct_new);
    n_err++;
  end
  xc_expect_word(XTGT_FNET, acct_old, 0, 0, "filled net of the old order's account");
  xc_close_all();
  check_gatex_end();
endtask

// REPORT AND ORDER AT THE EXPOSURE STAGE

// The list is empty, so an order at its limit is rejected with ACCOUNT_LIMIT (or
// ISSUER_LIMIT) unless it sees the release of a partial fill on the same account (or
// issuer), and with NO_HANDLE when it does. Both are rejects with the same amounts, so
// inside the window of the specification the record may carry either reason.
task automatic xc_meet(bit by_issuer, int k, int handle, ref int n_seen, ref int n_window);
  longint unsigned np, lim, qty;
  int rid, oid, acct, instr, limit_reason, model_reason, alt0;
  bit [63:0] ra, rb;
  int perr;
  sptr_in_rec m;
  acct = by_issuer ? 6 : 1;
  instr = by_issuer ? 7 : 2;
  limit_reason = by_issuer ? RSN_ISSUER_LIMIT : RSN_ACCOUNT_LIMIT;
  qty = 20_000 + $urandom % 1000;
  np = xc_notional(instr, qty);

  // one cent over the limit before the release
  if (by_issuer) begin
    lim = {tb_iss[3][2], tb_iss[3][1]};
    xacc(XOP_SET, XTGT_ISSUER, 3, lim - np + 1, 0, ra, rb, perr);
  end else begin
    lim = {tb_acc[1][6], tb_acc[1][5]};
    xacc(XOP_SET, XTGT_ACCT, 1, lim - np + 1, sptr_m_acct_open(1, 1), ra, rb, perr);
  end
  alt0 = n_alt_seen;
  xc_pair(mk_report(RPT_TYPE_PARTIAL, handle, XC_PRICE, 1_000), xc_order(acct, instr, 0, qty), k,
          rid, oid);
  if (live.exists(handle)) live[handle].remaining -= 1_000;
  if (k > 6 && k < 12) begin
    n_window++;
    xc_allow_reason(oid, RSN_NO_HANDLE);
  end
  wait_quiet();
  xc_pair_offset(rid, oid, k);
  m = xc_msg(oid);
  model_reason = (m == null) ? -1 : m.reason;
  if (k <= 6 && model_reason != limit_reason || k >= 12 && model_reason != RSN_NO_HANDLE ||
      model_reason != limit_reason && model_reason != RSN_NO_HANDLE) begin
    $error("testbench: order %0d cycles after the report has reason %0d in the model", k,
           model_reason);
    n_err++;
  end

  // the counters follow the record that left
  if (n_alt_seen != alt0) begin
    tally[model_reason]--;
    tally[RSN_NO_HANDLE]++;
  end
  if (n_alt_seen != alt0 || model_reason == RSN_NO_HANDLE) n_seen++;
  $display("%s: order %0d cycles after the report, %s", by_issuer ? "issuer" : "account", k,
           (n_alt_seen != alt0 || model_reason == RSN_NO_HANDLE) ? "release seen" :
           "release not seen");
endtask

task automatic t_x_expo_meet();
  int h[8], n_seen, n_window;
  setup_gatex();

  // four orders of account 1 on issuer 1 and four of account 5 on issuer 3 fill the list
  for (int i = 0; i < 4; i++) xc_open(1, 1, 0, 2_000_000, h[i]);
  for (int i = 4; i < 8; i++) xc_open(5, 3, 0, 2_000_000, h[i]);
  xc_expect_free(0, "XSTATUS free count with every handle open");
  for (int by_issuer = 0; by_issuer < 2; by_issuer++) begin
    n_seen = 0;
    n_window = 0;
    for (int k = 2; k <= 16; k++) xc_meet(by_issuer, k, h[4*by_issuer+k%4], n_seen, n_window);
    for (int k = 16; k >= 2; k--) xc_meet(by_issuer, k, h[4*by_issuer+k%4], n_seen, n_window);
    $display("%s: release seen by %0d of 30 orders, %0d of them inside the window",
             by_issuer ? "issuer" : "account", n_seen, n_window);
  end
  check_counters();
  check_exposure();
  xc_close_all();
  check_gatex_end();
endtask

// LIMIT AND INSTRUMENT COMMITS BETWEEN AN ORDER AND ITS REPORTS

task automatic t_x_limit_commit();
  int ha, hc, id, oid;
  longint unsigned na, nc;
  int unsigned w[11];
  setup_gatex();
  xc_open(1, 6, 0, 200_000, ha);
  na = xc_notional(6, 200_000);
  xc_expect_word(XTGT_RSV, ha, 0, na, "reservation at the pass");
  xc_expect_word(XTGT_ACCT, 1, 0, na, "open buy at the pass");

  // the buy limit lowered below the open notional, and the instrument rewritten with another
  // coupon and convention, before the partial fill
  commit_acc(1, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, na / 2,
             64'd100_000_000_000_000, 4, 1000);
  commit_ins(6, 1, 3, 2, 1, 2, 7_250_000, dw(2031, 6, 15), dw(2021, 6, 15), dw(2021, 12, 15),
             100_000_000, 500);
  xc_report(RPT_TYPE_PARTIAL, ha, 50_000, id);
  xc_expect(id, XOUT_PARTIAL, "partial fill after the commits");
  oid = msg_sent;
  send(xc_order(1, 4, 0, 1_000));
  xc_expect_reason(oid, RSN_ACCOUNT_LIMIT, "order of account 1 over the lowered limit");

  // an account commit racing the closing fill, and the instrument changed once more
  commit_ins(6, 1, 1, 3, 0, 2, 1_125_000, dw(2031, 6, 15), dw(2021, 6, 15), dw(2021, 12, 15),
             100_000_000, 500);
  xc_report(RPT_TYPE_FILL, ha, 150_000, id);
  w_acc(w, 1, 0, 64'd10_000_000_000, 64'd10_000_000_000_000, na / 3, 64'd100_000_000_000_000, 4,
        1000);
  commit(1, 1, w);
  xc_expect(id, XOUT_FILL, "closing fill");

  // the releases over the order's life add up to its notional at the pass
  xc_expect_word(XTGT_ACCT, 1, 0, 0, "open buy after the close");
  xc_expect_word(XTGT_ISSUER, 2, 0, 0, "issuer after the close");
  xc_expect_word(XTGT_RSV, ha, 0, 0, "reservation after the close");

  // the sell side with an issuer commit between the order and its cancel
  xc_open(2, 7, 1, 90_000, hc);
  nc = xc_notional(7, 90_000);
  commit_iss(3, 1, nc / 4);
  xc_report(RPT_TYPE_PARTIAL, hc, 30_000, id);
  commit_iss(3, 1, nc / 5);
  xc_report(RPT_TYPE_CANCEL, hc, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel after the issuer commits");
  xc_expect_word(XTGT_ACCT, 2, 1, 0, "open sell after the cancel");
  xc_expect_word(XTGT_ISSUER, 3, 0, 0, "issuer after the cancel");
  check_gatex_end();
endtask

// OLD REPORTS AFTER A RESET

task automatic t_x_reset_old();
  int old_h[$], h, id, oid;
  int unsigned d;
  setup_gatex();
  for (int i = 0; i < 5; i++) begin
    xc_open(1 + i, 1 + i, i % 2, 40_000 + 1000 * i, h);
    old_h.push_back(h);
  end
  xc_report(RPT_TYPE_PARTIAL, old_h[1], 5_000, id);
  wait_quiet();

  // reset alone, with the orders live at the venue
  tb_reset();
  reg_check(REG_CONTROL, 32'h1, 32'h1, "global kill after reset");
  xc_tables();
  reg_check(REG_CONTROL, 32'h1, 32'h1, "global kill before the old reports drain");

  // every old report finds its handle closed and changes nothing
  foreach (old_h[i]) begin
    xc_report(RPT_TYPE_FILL + i % 4, old_h[i], 40_000, id);
    xc_expect(id, XOUT_NOT_OPEN, "old report after reset");
  end
  foreach (old_h[i]) xc_report(RPT_TYPE_PARTIAL, old_h[i], 1_000, id);
  wait_quiet();

  // an order while the kill is engaged takes no handle
  oid = msg_sent;
  send(xc_order(2, 2, 0, 10_000));
  xc_expect_reason(oid, RSN_KILL_GLOBAL, "order with the kill engaged after reset");
  check_reports();
  reg_check(REG_XCOUNT + 4 * XOUT_NOT_OPEN, 32'hFFFF_FFFF, 2 * old_h.size(),
            "NOT_OPEN count of the old reports");
  xc_expect_free(handle_count(), "XSTATUS free count after the old reports");
  foreach (old_h[i]) xc_expect_word(XTGT_RSV, old_h[i], 0, 0, "reservation after reset");
  for (int a = 1; a <= 5; a++) begin
    xc_expect_word(XTGT_FNET, a, 0, 0, "filled net after reset");
    xc_expect_word(XTGT_ACCT, a, a % 2 == 0, 0, "open notional after reset");
  end

  // with the kill released, new orders start again at handle 0
  reg_wr(REG_CONTROL, 0);
  xc_open(3, 3, 0, 12_000, h);
  if (h != 0) begin
    $error("first pass after reset took handle %0d, expected 0", h);
    n_err++;
  end
  xc_open(4, 4, 1, 13_000, h);
  if (h != 1) begin
    $error("second pass after reset took handle %0d, expected 1", h);
    n_err++;
  end
  check_counters();
  xc_close_all();
  check_gatex_end();
endtask

// INSTRUMENT PARITY UNDER REPORTS

task automatic t_x_ins_parity();
  int ha, hb, hc, id;
  longint unsigned nc;
  setup_gatex();
  clear_parity_reg();
  xc_open(1, 5, 0, 100_000, ha);
  xc_open(2, 5, 1, 60_000, hb);
  xc_open(3, 5, 0, 80_000, hc);
  nc = xc_notional(5, 80_000);

  // instrument 5 committed with inverted parity
  reg_wr(REG_INJECT, 32'h1);
  commit_ins_default(5);

  // a closing fill releases the whole reservation and returns the handle, unbooked
  xc_report(RPT_TYPE_FILL, ha, 100_000, id);
  xc_expect(id, XOUT_UNPRICED, "fill on a corrupt instrument");
  check_parity_reg(1, TID_INSTR, 5);
  xc_expect_word(XTGT_RSV, ha, 0, 0, "reservation after the unpriced fill");
  xc_expect_word(XTGT_ACCT, 1, 0, 0, "open buy after the unpriced fill");
  xc_expect_word(XTGT_FNET, 1, 0, 0, "filled net after the unpriced fill");
  xc_expect_free(handle_count() - 2, "XSTATUS free count after the unpriced fill");

  // a cancel does the same
  xc_report(RPT_TYPE_CANCEL, hb, 0, id);
  xc_expect(id, XOUT_UNPRICED, "cancel on a corrupt instrument");
  xc_expect_word(XTGT_RSV, hb, 0, 0, "reservation after the unpriced cancel");
  xc_expect_word(XTGT_ACCT, 2, 1, 0, "open sell after the unpriced cancel");

  // a partial fill keeps its reservation and releases nothing
  xc_report(RPT_TYPE_PARTIAL, hc, 30_000, id);
  xc_expect(id, XOUT_UNPRICED, "partial fill on a corrupt instrument");
  xc_expect_word(XTGT_RSV, hc, 0, nc, "reservation after the unpriced partial fill");
  xc_expect_word(XTGT_ACCT, 3, 0, nc, "open buy after the unpriced partial fill");
  xc_expect_word(XTGT_FNET, 3, 0, 0, "filled net after the unpriced partial fill");
  check_readback(6, hc);
  xc_expect_word(XTGT_ISSUER, 1, 0, nc, "issuer with one order open");
  check_reports();

  // repaired, the closing fill is booked and releases the whole reservation
  clear_parity_reg();
  commit_ins_default(5);
  xc_report(RPT_TYPE_FILL, hc, 50_000, id);
  xc_expect(id, XOUT_FILL, "fill after the repair");
  check_parity_reg(0, 0, 0);
  xc_expect_word(XTGT_RSV, hc, 0, 0, "reservation after the fill");
  xc_expect_word(XTGT_ACCT, 3, 0, 0, "open buy after the fill");
  xc_expect_word(XTGT_ISSUER, 1, 0, 0, "issuer after the fill");
  xc_expect_free(handle_count(), "XSTATUS free count after every close");
  check_gatex_end();
endtask

// EXPOSURE PARITY UNDER REPORTS

// Set a word to the value it holds, with its parity inverted
task automatic xc_corrupt(int target, int idx);
  bit [63:0] a, b, ra, rb;
  int perr;
  if (target == XTGT_ACCT) begin
    a = sptr_m_acct_open(idx, 0);
    b = sptr_m_acct_open(idx, 1);
  end else if (target == XTGT_ISSUER) begin
    a = sptr_m_issuer_open(idx);
    b = 0;
  end else if (target == XTGT_RSV) begin
    sptr_m_rsv(idx, a, perr);
    b = 0;
  end else begin
    sptr_m_fnet(idx, a, perr);
    b = 0;
  end
  reg_wr(REG_INJECT, 1 << ((target < 2) ? TID_AEXPO + target : TID_RSV + target - 2));
  xacc(XOP_SET, target, idx, a, b, ra, rb, perr);
endtask

task automatic t_x_expo_parity();
  int ha, hb, hc, hd, he, id;
  longint unsigned na, nb, nc, nd, ne;
  bit [63:0] ra, rb;
  int perr;
  setup_gatex();
  clear_parity_reg();
  xc_open(3, 1, 0, 70_000, ha);
  xc_open(4, 2, 0, 50_000, hb);
  xc_open(5, 3, 1, 40_000, hc);
  xc_open(6, 7, 0, 60_000, hd);
  xc_open(7, 4, 0, 30_000, he);
  na = xc_notional(1, 70_000);
  nb = xc_notional(2, 50_000);
  nc = xc_notional(3, 40_000);
  nd = xc_notional(7, 60_000);
  ne = xc_notional(4, 30_000);

  // account word corrupt under a closing fill: the issuer is released, the account word is
  // left as stored, the filled net is booked and the handle returns
  xc_corrupt(XTGT_ACCT, 3);
  xc_report(RPT_TYPE_FILL, ha, 70_000, id);
  xc_expect(id, XOUT_EXPO_PARITY, "fill with the account word corrupt");
  check_parity_reg(1, TID_AEXPO, 3);
  xc_expect_word(XTGT_ISSUER, 1, 0, 0, "issuer of the fill");
  xc_expect_word(XTGT_RSV, ha, 0, 0, "reservation of the fill");
  xacc(XOP_READ, XTGT_ACCT, 3, 0, 0, ra, rb, perr);
  if (!perr || ra !== na) begin
    $error("corrupt account word reads %0d with parity bit %0d, expected %0d and 1", ra, perr, na);
    n_err++;
  end
  xacc(XOP_SET, XTGT_ACCT, 3, 0, 0, ra, rb, perr);
  xc_expect_word(XTGT_ACCT, 3, 0, 0, "account word set by software");
  xc_expect_free(handle_count() - 4, "XSTATUS free count after the fill");
  clear_parity_reg();

  // issuer word corrupt under a closing fill
  xc_corrupt(XTGT_ISSUER, 2);
  xc_report(RPT_TYPE_FILL, hb, 50_000, id);
  xc_expect(id, XOUT_EXPO_PARITY, "fill with the issuer word corrupt");
  check_parity_reg(1, TID_IEXPO, 2);
  xc_expect_word(XTGT_ACCT, 4, 0, 0, "account of the fill with the issuer corrupt");
  xacc(XOP_SET, XTGT_ISSUER, 2, 0, 0, ra, rb, perr);
  clear_parity_reg();

  // reservation word corrupt under a cancel: nothing released, the word rewritten as zero
  xc_corrupt(XTGT_RSV, hc);
  xc_report(RPT_TYPE_CANCEL, hc, 0, id);
  xc_expect(id, XOUT_EXPO_PARITY, "cancel with the reservation corrupt");
  check_parity_reg(1, TID_RSV, hc);
  xc_expect_word(XTGT_RSV, hc, 0, 0, "reservation rewritten by the cancel");
  xc_expect_word(XTGT_ACCT, 5, 1, nc, "open sell kept by the cancel");
  xc_expect_word(XTGT_ISSUER, 3, 0, nc + nd, "issuer kept by the cancel");
  xacc(XOP_ADJUST, XTGT_ACCT, 5, 0, -nc, ra, rb, perr);
  xacc(XOP_ADJUST, XTGT_ISSUER, 3, -nc, 0, ra, rb, perr);
  clear_parity_reg();

  // reservation word corrupt under a partial fill: rewritten as B, nothing released
  xc_corrupt(XTGT_RSV, hd);
  xc_report(RPT_TYPE_PARTIAL, hd, 20_000, id);
  xc_expect(id, XOUT_EXPO_PARITY, "partial fill with the reservation corrupt");
  xc_expect_word(XTGT_RSV, hd, 0, xc_notional(7, 40_000), "reservation rewritten as B");
  xc_expect_word(XTGT_ACCT, 6, 0, nd, "open buy kept by the partial fill");
  clear_parity_reg();

  // filled net corrupt under a closing fill: released, the filled net left as stored
  xc_corrupt(XTGT_FNET, 7);
  xc_report(RPT_TYPE_FILL, he, 30_000, id);
  xc_expect(id, XOUT_EXPO_PARITY, "fill with the filled net corrupt");
  check_parity_reg(1, TID_FNET, 7);
  xc_expect_word(XTGT_ACCT, 7, 0, 0, "account of the fill with the filled net corrupt");
  xc_expect_word(XTGT_ISSUER, 0, 0, 0, "issuer of the fill with the filled net corrupt");
  xacc(XOP_SET, XTGT_FNET, 7, 0, 0, ra, rb, perr);
  clear_parity_reg();

  // the last order closes normally
  xc_report(RPT_TYPE_FILL, hd, 40_000, id);
  xc_expect(id, XOUT_FILL, "fill of the last order");
  xc_expect_free(handle_count(), "XSTATUS free count after every close");
  check_gatex_end();
endtask

// REPORT PARITY AFTER THE ENTRY HAS CHANGED

task automatic t_x_parity_changed();
  int ha, hb, id, id2;
  longint unsigned na, nb, b_left;
  int unsigned w[11];
  sptr_rpt_rec r;
  bit [63:0] ra, rb;
  int perr;
  setup_gatex();
  measure_reg_wr_lead();
  clear_parity_reg();

  // instrument corrupt under a partial fill, with a fill on the same handle 4 cycles later:
  // the partial fill keeps the reservation, the fill releases all of it
  xc_open(1, 1, 0, 100_000, ha);
  na = xc_notional(1, 100_000);
  reg_wr(REG_INJECT, 32'h1);
  commit_ins_default(1);
  xc_report(RPT_TYPE_PARTIAL, ha, 30_000, id);
  xc_report(RPT_TYPE_FILL, ha, 70_000, id2);
  wait_quiet();
  r = report_by_id(id2);
  if (r == null || r.anchor - report_by_id(id).anchor != 4) begin
    $error("testbench: the two reports are not 4 cycles apart");
    n_err++;
  end
  xc_expect(id, XOUT_UNPRICED, "partial fill on a corrupt instrument");
  xc_expect(id2, XOUT_UNPRICED, "fill 4 cycles later on a corrupt instrument");
  xc_expect_word(XTGT_RSV, ha, 0, 0, "reservation after both");
  xc_expect_word(XTGT_ACCT, 1, 0, 0, "open buy after both");
  xc_expect_word(XTGT_ISSUER, 1, 0, 0, "issuer after both");
  xc_expect_word(XTGT_FNET, 1, 0, 0, "filled net after both");
  commit_ins_default(1);
  clear_parity_reg();

  // account word corrupt under a partial fill whose entry is rewritten by an open-order
  // commit after its classification and before its exposure stage
  xc_open(2, 2, 0, 100_000, hb);
  nb = xc_notional(2, 100_000);
  xc_corrupt(XTGT_ACCT, 2);
  w_oot(w, 1, 1, 4, 3, 3, 60_000, 99_000_000, settle_day(3));
  for (int i = 0; i < 6; i++) reg_wr(REG_OOT_STAGE + 4 * i, w[i]);
  xc_report(RPT_TYPE_PARTIAL, hb, 40_000, id);
  while ((report_by_id(id) == null || !report_by_id(id).anchored) && rst_n) @(posedge clk);
  reg_wr_at(REG_OOT_CMD, hb, report_by_id(id).anchor + 8);
  wait_quiet();
  xc_expect(id, XOUT_EXPO_PARITY, "partial fill with its account word corrupt");
  check_parity_reg(1, TID_AEXPO, 2);

  // its effects follow its own classification: account 2 buy and issuer 2
  b_left = xc_notional(2, 60_000);
  xc_expect_word(XTGT_RSV, hb, 0, b_left, "reservation after the partial fill");
  xc_expect_word(XTGT_ISSUER, 2, 0, b_left, "issuer 2 after the partial fill");
  xc_expect_word(XTGT_ACCT, 4, 1, 0, "account 4 of the committed entry");
  xc_expect_word(XTGT_ISSUER, 3, 0, 0, "issuer 3 of the committed entry");
  xc_expect_word(XTGT_FNET, 4, 0, 0, "filled net of account 4");
  sptr_m_fnet(2, ra, perr);
  if (ra == 0) begin
    $error("testbench: partial fill not booked to account 2 in the model");
    n_err++;
  end
  xc_expect_word(XTGT_FNET, 2, 0, ra, "filled net of account 2");
  check_readback(6, hb);
  xacc(XOP_SET, XTGT_ACCT, 2, nb, 0, ra, rb, perr);
  clear_parity_reg();

  // the next report sees the committed entry: account 4 sell, issuer 3
  xc_report(RPT_TYPE_FILL, hb, 60_000, id);
  xc_expect(id, XOUT_FILL, "fill on the committed entry");
  if (report_by_id(id) == null || report_by_id(id).acct != 4 || report_by_id(id).side != 1) begin
    $error("testbench: fill on the committed entry classified against another entry");
    n_err++;
  end
  xc_expect_word(XTGT_RSV, hb, 0, 0, "reservation after the fill");
  xc_expect_word(XTGT_ACCT, 4, 1, 0, "open sell of account 4, released from zero");
  xc_expect_word(XTGT_ISSUER, 3, 0, 0, "issuer 3, released from zero");
  xc_expect_word(XTGT_ACCT, 2, 0, nb, "account 2 left as software set it");
  xc_expect_free(handle_count(), "XSTATUS free count after every close");
  touched_acct[4] = 1;
  touched_issuer[3] = 1;
  check_gatex_end();
endtask

// REPORTS RACING EACH OTHER, AN ORDER'S DECISION AND AN OPEN-ORDER COMMIT

// A fill whose anchor falls d cycles after the anchor of the order that takes its handle.
// With d from 32 on, a partial fill on another handle is anchored 4 cycles before it, so that
// at d = 32 its entry write falls in the cycle of the order's.
task automatic xc_race_decision(int d, int other);
  sptr_msg ord, fill, part;
  int hd, rid, oid, pid;
  longint unsigned qty;
  sptr_rpt_rec r;
  sptr_in_rec m;
  wait_quiet();
  hd = sptr_m_free_handle(0);
  qty = 20_000 + d;
  ord = xc_order(3, 5, 1, qty);
  fill = mk_report(RPT_TYPE_FILL, hd, XC_PRICE, qty);
  @(posedge clk);
  oid = msg_sent;
  send(ord);
  pid = -1;
  if (d >= 32) begin
    part = mk_report(RPT_TYPE_PARTIAL, other, XC_PRICE, 100);
    part.gap[0] = d;
    fill.gap[0] = 0;
    pid = rpt_sent;
    send_report(part);
    live[other].remaining -= 100;
  end else fill.gap[0] = d + 4;
  rid = rpt_sent;
  send_report(fill);
  wait_quiet();
  r = report_by_id(rid);
  m = xc_msg(oid);
  if (r == null || m == null || r.anchor - m.anchor != d) begin
    $error("testbench: fill anchored %0d cycles after the order, wanted %0d",
           (r == null || m == null) ? -1 : r.anchor - m.anchor, d);
    n_err++;
  end
  if (pid >= 0 && report_by_id(pid).anchor != r.anchor - 4) begin
    $error("testbench: partial fill on the other handle not 4 cycles before the fill");
    n_err++;
  end
  if (d >= 32) begin
    xc_expect(rid, XOUT_FILL, $sformatf("fill %0d cycles after the order", d));
    venue_close(hd);
  end else begin
    xc_expect(rid, XOUT_NOT_OPEN, $sformatf("fill %0d cycles after the order", d));
    xc_report(RPT_TYPE_CANCEL, hd, 0, rid);
    xc_expect(rid, XOUT_CANCEL, "cancel of the order the early fill missed");
  end
  if (pid >= 0) xc_expect(pid, XOUT_PARTIAL, "partial fill on the other handle");
  xc_expect_word(XTGT_RSV, hd, 0, 0, "reservation after the race");
  xc_expect_word(XTGT_ACCT, 3, 1, 0, "open sell of account 3 after the race");
endtask

// An open-order commit of the entry as it stands, its write handshake k cycles after the anchor
// of a partial fill on the same handle. From k = 6 on the commit applies after the report and
// the committed entry stands, so the fill's decrement is overwritten. When the report's first
// beat comes after busy is seen clear (k = XR_COMMIT_FIRST) the report applies to the committed
// entry. Between, either, and the exposure effects are the same both ways, so the model follows
// the entry that the read-back shows.
localparam int XR_COMMIT_FIRST = -100;

task automatic xc_commit_race(int k, ref int n_commit_first, ref int n_report_first);
  sptr_action act;
  sptr_msg rpt;
  sptr_rpt_rec r;
  longint h, s, b0;
  int hd, id, perr;
  int unsigned w[11], d_lo, d_hi;
  longint unsigned q, seen, model_left, left_commit_first, left_report_first;
  bit commit_first_ok, report_first_ok;
  xc_open(4, 4, 0, 60_000, hd);
  for (int i = 0; i < 6; i++) sptr_m_readback(6, hd, i, w[i], perr);
  for (int i = 0; i < 6; i++) reg_wr(REG_OOT_STAGE + 4 * i, w[i]);
  q = 1_000 + k + 128;
  rpt = mk_report(RPT_TYPE_PARTIAL, hd, XC_PRICE, q);
  id = rpt_sent;
  if (k == XR_COMMIT_FIRST) begin
    reg_write_strb(REG_OOT_CMD, hd, 4'hF, act, h);
    wait_cmd_clear(REG_OOT_CMD, 0, s);
    send_report(rpt);
  end else begin
    // idle cycles after the first beat put the anchor 15 cycles after it
    rpt.gap[1] = 12;
    send_report(rpt);
    while ((report_by_id(id) == null) && rst_n) @(posedge clk);
    b0 = report_by_id(id).b0;
    while (cyc < b0 + 15 + k - reg_wr_lead) @(posedge clk);
    reg_write_strb(REG_OOT_CMD, hd, 4'hF, act, h);
    wait_cmd_clear(REG_OOT_CMD, 0, s);
  end
  live[hd].remaining -= q;
  xc_expect(id, XOUT_PARTIAL, $sformatf("partial fill against a commit %0d cycles after it", k));
  r = report_by_id(id);
  if (k != XR_COMMIT_FIRST && (r == null || h - r.anchor != k)) begin
    $error("testbench: commit handshake %0d cycles after the report's anchor, wanted %0d",
           (r == null) ? 0 : h - r.anchor, k);
    n_err++;
  end

  // remaining quantity read back, against both sides of the window
  reg_write_strb(REG_OOT_CMD, 32'h8000_0000 | hd, 4'hF, act, h);
  wait_cmd_clear(REG_OOT_CMD, 0, s);
  reg_rd(REG_OOT_RDBK + 8, d_lo);
  reg_rd(REG_OOT_RDBK + 12, d_hi);
  seen = {d_hi[7:0], d_lo};
  left_commit_first = 60_000 - q;
  left_report_first = 60_000;
  sptr_m_readback(6, hd, 2, d_lo, perr);
  sptr_m_readback(6, hd, 3, d_hi, perr);
  model_left = {d_hi[7:0], d_lo};
  commit_first_ok = k <= 5;
  report_first_ok = k != XR_COMMIT_FIRST;
  if (seen == left_commit_first && commit_first_ok) n_commit_first++;
  else if (seen == left_report_first && report_first_ok) n_report_first++;
  else begin
    $error("open-order commit %0d cycles after a partial fill leaves remaining %0d, allowed %s%0d%s",
           k, seen, commit_first_ok ? "" : "only ", report_first_ok ? left_report_first :
           left_commit_first, (commit_first_ok && report_first_ok) ?
           $sformatf(" or %0d", left_commit_first) : "");
    n_err++;
  end
  $display("open-order commit, handshake %0d cycles after a partial fill's anchor: %s", k,
           (seen == left_commit_first) ? "report applied to the committed entry" :
           "committed entry stands as written");
  if (seen != model_left && (seen == left_commit_first || seen == left_report_first)) begin
    w[2] = seen[31:0];
    w[3] = seen[39:32];
    for (int i = 0; i < 6; i++) sptr_m_stage_word(6, i, w[i]);
    sptr_m_commit(6, hd, 0);
  end
  live[hd].remaining = seen;
  check_readback(6, hd);
  xc_report(RPT_TYPE_CANCEL, hd, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel after the commit race");
  xc_expect_word(XTGT_RSV, hd, 0, 0, "reservation after the cancel");
endtask

task automatic t_x_report_race();
  int hx, hy, id, id2, n_commit_first, n_report_first;
  int unsigned w[11];
  sptr_action act;
  longint h, s;
  setup_gatex();
  measure_reg_wr_lead();
  xc_open(6, 6, 0, 1_000_000, hx);

  // a fill swept across the decision of the order that takes its handle
  for (int d = 26; d <= 38; d++) xc_race_decision(d, hx);
  check_reports();

  // two reports of one handle 4 cycles apart
  xc_open(2, 2, 0, 50_000, hy);
  xc_report(RPT_TYPE_PARTIAL, hy, 10_000, id);
  xc_report(RPT_TYPE_PARTIAL, hy, 15_000, id2);
  xc_expect(id, XOUT_PARTIAL, "first of two partial fills");
  xc_expect(id2, XOUT_PARTIAL, "second of two partial fills");
  xc_report(RPT_TYPE_PARTIAL, hy, 5_000, id);
  xc_report(RPT_TYPE_FILL, hy, 20_000, id2);
  xc_expect(id, XOUT_PARTIAL, "partial fill before a fill");
  xc_expect(id2, XOUT_FILL, "fill 4 cycles after a partial fill");
  xc_expect_word(XTGT_ACCT, 2, 0, 0, "open buy after the fill");
  xc_open(2, 2, 1, 40_000, hy);
  xc_report(RPT_TYPE_FILL, hy, 40_000, id);
  xc_report(RPT_TYPE_FILL, hy, 40_000, id2);
  xc_expect(id, XOUT_FILL, "first of two fills");
  xc_expect(id2, XOUT_NOT_OPEN, "second of two fills");
  xc_expect_word(XTGT_ACCT, 2, 1, 0, "open sell after two fills");
  check_reports();

  // an open-order commit on the handle of a partial fill, 6 or more cycles after its anchor,
  // stands, and the next report sees it
  for (int k = 6; k <= 16; k += 2) begin
    xc_open(4, 4, 0, 60_000, hy);
    w_oot(w, 1, 0, 4, 4, 0, 30_000 + k, XC_PRICE, settle_day(3));
    for (int i = 0; i < 6; i++) reg_wr(REG_OOT_STAGE + 4 * i, w[i]);
    xc_report(RPT_TYPE_PARTIAL, hy, 1_000, id);
    while ((report_by_id(id) == null || !report_by_id(id).anchored) && rst_n) @(posedge clk);
    reg_wr_at(REG_OOT_CMD, hy, report_by_id(id).anchor + k);
    wait_cmd_clear(REG_OOT_CMD, 0, s);
    xc_expect(id, XOUT_PARTIAL, $sformatf("partial fill %0d cycles before the commit", k));
    check_readback(6, hy);
    live[hy].remaining = 30_000 + k;
    xc_report(RPT_TYPE_PARTIAL, hy, 30_000 + k, id);
    xc_expect(id, XOUT_PARTIAL, "partial fill of the committed remaining quantity");
  end
  check_reports();

  // a commit of the entry as it stands, swept across the report's classification
  n_commit_first = 0;
  n_report_first = 0;
  xc_commit_race(XR_COMMIT_FIRST, n_commit_first, n_report_first);
  for (int k = -8; k <= 16; k++) xc_commit_race(k, n_commit_first, n_report_first);
  $display("open-order commit against a partial fill: report on the committed entry %0d times, committed entry as written %0d times",
           n_commit_first, n_report_first);
  if (n_commit_first < 2 || n_report_first < 2) begin
    $error("testbench: the commit sweep did not show both sides of the window");
    n_err++;
  end
  check_readback(6, hx);
  xc_close_all();
  check_gatex_end();
endtask

// EXPOSURE ACCESSES AND OPEN-ORDER COMMANDS AGAINST REPORTS AT FULL RATE

int xc_worst;
int xc_count;
int xc_phase_worst[8];  // by the handshake's cycle within the order period
int xc_phase_count[8];

// Worst busy time by the phase of the write handshake against the last order's first beat
task automatic xc_phase_note(longint h, int lat);
  longint last;
  int phase;
  last = -1;
  foreach (hist_q[i]) if (hist_q[i].b0 <= h && hist_q[i].b0 > last) last = hist_q[i].b0;
  foreach (in_q[i]) if (in_q[i].b0 <= h && in_q[i].b0 > last) last = in_q[i].b0;
  if (lat > xc_worst) xc_worst = lat;
  if (last < 0 || h - last >= 8) return;
  phase = h - last;
  xc_phase_count[phase]++;
  if (lat > xc_phase_worst[phase]) xc_phase_worst[phase] = lat;
endtask

// A command on a word that the traffic writes is kept out of the windows in which an order or
// report on that word may land either side of it (Where requests meet). The word is locked, so
// that orders and reports chosen from then on keep away from it, and the command waits until
// every order and report chosen before the lock has been anchored.
localparam int XC_LOCK_LEAD = 48;

int xc_changed;  // commands on a word the traffic changed since the previous command on it
bit [63:0] xc_last_word[int];
int xc_later_handle[$];  // free handles under a command, to be taken by a later order
bit [63:0] xc_later_word[$];

// The model's word under a command, noted when the command is issued
function automatic bit [63:0] xc_word_now(int target, int idx);
  bit [63:0] value;
  int perr;
  int unsigned w;
  case (target)
    XTGT_ACCT: value = sptr_m_acct_open(idx, 0) ^ {sptr_m_acct_open(idx, 1)[31:0], 32'h0};
    XTGT_ISSUER: value = sptr_m_issuer_open(idx);
    XTGT_RSV: sptr_m_rsv(idx, value, perr);
    XTGT_FNET: sptr_m_fnet(idx, value, perr);
    default: begin
      sptr_m_readback(6, idx, 2, w, perr);
      value = w;
      sptr_m_readback(6, idx, 0, w, perr);
      value = {value[31:0], w};
    end
  endcase
  return value;
endfunction

function automatic void xc_note_word(int target, int idx);
  bit [63:0] value;
  int key;
  key = (target << 16) | idx;
  value = xc_word_now(target, idx);
  if (xc_last_word.exists(key) && xc_last_word[key] != value) xc_changed++;
  xc_last_word[key] = value;
endfunction

task automatic xc_lock(int target, int idx);
  case (target)
    XTGT_ISSUER: lock_issuer[idx] = lock_issuer.exists(idx) ? lock_issuer[idx] + 1 : 1;
    XTGT_RSV: lock_handle[idx] = lock_handle.exists(idx) ? lock_handle[idx] + 1 : 1;
    default: lock_acct[idx] = lock_acct.exists(idx) ? lock_acct[idx] + 1 : 1;
  endcase
endtask

task automatic xc_unlock(int target, int idx);
  case (target)
    XTGT_ISSUER: lock_issuer[idx]--;
    XTGT_RSV: lock_handle[idx]--;
    default: lock_acct[idx]--;
  endcase
endtask

// Accesses back to back to the accounts, issuers, filled nets and reservations that the orders
// and reports write, each at a random phase of the order stream. A set raises the word well
// above what the orders still in flight can add, and an adjust of an open notional only adds,
// so that no release saturates against a word software has lowered.
task automatic xc_access_stream();
  sptr_action act;
  int op, target, idx, lat, perr;
  longint h;
  bit [63:0] a, b, value;
  while (traffic_on && rst_n) begin
    op = xc_count % 3;
    target = (xc_count / 3) % 4;
    case (target)
      XTGT_ISSUER: idx = $urandom % n_def_iss;
      XTGT_RSV: begin
        idx = pick_live();
        op = XOP_READ;
        if (idx < 0) begin
          target = XTGT_ACCT;
          idx = $urandom % n_def_acc;
        end
      end
      default: idx = $urandom % n_def_acc;
    endcase
    xc_lock(target, idx);
    wait_cycles(XC_LOCK_LEAD + $urandom % 8);
    case (target)
      XTGT_ACCT: begin
        a = sptr_m_acct_open(idx, 0);
        b = sptr_m_acct_open(idx, 1);
      end
      XTGT_ISSUER: begin
        a = sptr_m_issuer_open(idx);
        b = 0;
      end
      default: begin
        a = 0;
        b = 0;
      end
    endcase
    if (target == XTGT_FNET) begin
      a = (op == XOP_ADJUST) ? 64'($urandom % 1000) - 400 : 64'(signed'($urandom));
      b = 64'($urandom % 5000);
    end else if (op == XOP_SET && a < (64'd1 << 45) && b < (64'd1 << 45)) begin
      a += (64'd1 << 43) + $urandom;
      b += (64'd1 << 43) + $urandom;
    end else if (op == XOP_SET) op = XOP_READ;
    else begin
      a = 64'($urandom % 1_000_000) * 1000;
      b = 64'($urandom % 1_000_000) * 1000;
    end
    if (op != XOP_READ) xc_operands(a, b);
    xc_command_bound(REG_XACC_CMD, REG_XACC_STATUS, xc_xacc_word(op, target, idx),
                     XC_XACC_BUSY_MAX, "exposure access against reports", act, lat, h);
    xc_phase_note(h, lat);
    xc_xacc_results(act, "exposure access against reports");
    xc_note_word(target, idx);
    xc_unlock(target, idx);
    xc_count++;
  end
endtask

// Open-order commits and read-backs on handles the traffic writes: an order open at the venue,
// whose entry is committed again with a larger remaining quantity, and a free handle 16 to 31
// places from the head of the list, which an order takes a little later
task automatic xc_oot_stream();
  sptr_action act;
  int idx, lat, perr;
  bit live_handle;
  longint h;
  int unsigned w[11], d, mv;
  longint unsigned remaining;
  while (traffic_on && rst_n) begin
    wait_cycles($urandom % 8);
    idx = (xc_count % 4 < 2) ? pick_live() : -1;
    live_handle = idx >= 0;
    if (live_handle) begin
      xc_lock(XTGT_RSV, idx);
      wait_cycles(XC_LOCK_LEAD);
    end else begin
      if (sptr_m_free_count() < 64) begin
        wait_cycles(8);
        continue;
      end
      idx = sptr_m_free_handle(16 + $urandom % 16);
    end
    if (xc_count % 2 == 0) begin
      if (live_handle) begin
        for (int i = 0; i < 6; i++) sptr_m_readback(6, idx, i, w[i], perr);
        remaining = {w[3][7:0], w[2]} + 1 + $urandom % 100;
        w[2] = remaining[31:0];
        w[3] = remaining[39:32];
        live[idx].remaining = remaining;
      end else
        w_oot(w, 0, $urandom % 2, $urandom % 64, $urandom % 256, $urandom % 16,
              {$urandom, $urandom}, $urandom, $urandom);
      for (int i = 0; i < 6; i++) reg_wr(REG_OOT_STAGE + 4 * i, w[i]);
      xc_command_bound(REG_OOT_CMD, REG_OOT_CMD, idx, XC_OOT_BUSY_MAX,
                       "open-order commit against reports", act, lat, h);
      while (act != null && !act.applied && rst_n) @(posedge clk);
    end else begin
      xc_command_bound(REG_OOT_CMD, REG_OOT_CMD, 32'h8000_0000 | idx, XC_OOT_BUSY_MAX,
                       "open-order read-back against reports", act, lat, h);
      for (int i = 0; i < 6; i++) begin
        sptr_m_readback(6, idx, i, mv, perr);
        reg_rd(REG_OOT_RDBK + 4 * i, d);
        if (d !== mv) begin
          $error("open-order read-back of %0d word %0d in traffic: %h, model %h", idx, i, d, mv);
          n_err++;
        end
      end
    end
    if (live_handle) begin
      xc_changed++;
      xc_unlock(XTGT_RSV, idx);
    end else begin
      xc_later_handle.push_back(idx);
      xc_later_word.push_back(xc_word_now(4, idx));
    end
    xc_phase_note(h, lat);
    xc_count++;
  end
endtask

// Orders at one every 8 cycles and reports at one every 4, the report stream started at each
// of four phases of the order stream, with one command stream beside them
task automatic xc_full_rate(bit oot);
  setup_gatex();
  xc_worst = 0;
  xc_count = 0;
  xc_changed = 0;
  xc_last_word.delete();
  for (int i = 0; i < 8; i++) begin
    xc_phase_worst[i] = 0;
    xc_phase_count[i] = 0;
  end
  expect_lat48 = 1;
  expect_tready_high = 1;
  n_exe_tready_low = 0;
  n_tready_low = 0;
  for (int phase = 0; phase < 8; phase += 2) begin
    traffic_on = 1;
    fork
      x_feed(1200, 0, 0, 0);
      begin
        wait_cycles(phase);
        venue_run(0, 3, 5, 0, 0, 0);
      end
      if (oot) xc_oot_stream();
      else xc_access_stream();
    join
    wait_quiet();

    // a free handle counts once an order has written its entry
    foreach (xc_later_handle[i]) xc_changed += xc_word_now(4, xc_later_handle[i]) != xc_later_word[i];
    xc_later_handle.delete();
    xc_later_word.delete();
  end
  expect_tready_high = 0;
  expect_lat48 = 0;
  $display("%s against reports at full rate: %0d commands, busy seen clear at most %0d cycles after the write handshake",
           oot ? "open-order commands" : "exposure accesses", xc_count, xc_worst);
  for (int i = 0; i < 8; i++) begin
    $display("  handshake %0d cycles after an order's first beat: %0d commands, worst %0d", i,
             xc_phase_count[i], xc_phase_worst[i]);
    if (xc_phase_count[i] == 0) begin
      $error("testbench: no command with its handshake %0d cycles after an order's first beat",
             i);
      n_err++;
    end
  end
  $display("latency min %0d max %0d, s_ord_tready low %0d cycles, s_exe_tready low %0d cycles",
           lat_min, lat_max, n_tready_low, n_exe_tready_low);
  if (oot)
    $display("%0d commands on an entry that an order and its reports wrote, before the command or after it",
             xc_changed);
  else
    $display("%0d commands found their word changed by orders or reports since the previous command on it",
             xc_changed);
  if (xc_count < 100) begin
    $error("testbench: only %0d commands ran beside the traffic", xc_count);
    n_err++;
  end
  if (xc_changed * 4 < xc_count) begin
    $error("testbench: only %0d of %0d commands met a word the traffic had changed", xc_changed,
           xc_count);
    n_err++;
  end
  if (n_tready_low != 0 || n_exe_tready_low != 0) begin
    $error("tready fell: orders %0d cycles, reports %0d cycles", n_tready_low, n_exe_tready_low);
    n_err++;
  end
  venue_make_room(live.size());
  check_gatex_end();
endtask

task automatic t_x_starve();
  xc_full_rate(0);
endtask

task automatic t_x_oot_starve();
  xc_full_rate(1);
endtask

// RESERVATION ACCESS NEXT TO AN ORDER ON THE SAME HANDLE

// One access to the reservation of the handle at the head of the list, its write handshake k
// cycles after the anchor of the order that takes that handle. The access applies after the
// order from k = 2 on, and before it when the order's first beat comes after busy is seen clear
// (k = XR_ACCESS_FIRST). Between, either is allowed: ahead of the order a read returns the old
// reservation, and an adjust is overwritten by the order's commit. The model takes the access
// first for k up to 1 and follows the other side when the results show it.
localparam int XR_ACCESS_FIRST = -100;

task automatic xc_rsv_access_at(int k, int op, ref int n_first, ref int n_after);
  sptr_action act;
  sptr_msg m;
  longint b0, h, s;
  int hd, handle, id, acct, instr, perr, oid;
  longint unsigned n, add, old;
  bit [63:0] ra, ra_first, ra_after, rsv_first, rsv_after, value;
  bit first_ok, after_ok, seen_first;
  sptr_in_rec rec;
  wait_quiet();
  hd = sptr_m_free_handle(0);
  sptr_m_rsv(hd, old, perr);
  acct = 1 + (k + 128) % 5;
  instr = (k + 128) % 16;
  add = 1_000 + 17 * (k + 128);
  n = xc_notional(instr, 30_000 + k + 128);
  xc_operands(add, 0);
  m = xc_order(acct, instr, 0, 30_000 + k + 128);
  oid = msg_sent;
  if (k == XR_ACCESS_FIRST) begin
    reg_write_strb(REG_XACC_CMD, xc_xacc_word(op, XTGT_RSV, hd), 4'hF, act, h);
    wait_cmd_clear(REG_XACC_STATUS, 0, s);
    send(m);
  end else begin
    // idle cycles after the first beat put the anchor 17 cycles after it
    m.gap[1] = 10;
    send(m);
    wait_first_beat(b0);
    while (cyc < b0 + 17 + k - reg_wr_lead) @(posedge clk);
    reg_write_strb(REG_XACC_CMD, xc_xacc_word(op, XTGT_RSV, hd), 4'hF, act, h);
    wait_cmd_clear(REG_XACC_STATUS, 0, s);
  end
  reg_rd(REG_XACC_RA_LO, ra[31:0]);
  reg_rd(REG_XACC_RA_HI, ra[63:32]);
  wait_quiet();
  rec = xc_msg(oid);
  if (k != XR_ACCESS_FIRST && (rec == null || h - rec.anchor != k)) begin
    $error("testbench: access handshake %0d cycles after the order's anchor, wanted %0d",
           (rec == null) ? 0 : h - rec.anchor, k);
    n_err++;
  end
  handle = pass_seen[5][13:0];
  if (handle != hd) begin
    $error("order took handle %0d, expected %0d", handle, hd);
    n_err++;
  end

  // both sides from the specification, and the side the model took
  ra_first = (op == XOP_ADJUST) ? old + add : old;
  rsv_first = n;
  ra_after = (op == XOP_ADJUST) ? n + add : n;
  rsv_after = ra_after;
  first_ok = k <= 1;
  after_ok = k != XR_ACCESS_FIRST;
  seen_first = act != null && act.ra === ra_first && k <= 1;
  if (act == null || act.ra !== (seen_first ? ra_first : ra_after)) begin
    $error("testbench: reservation access %0d cycles after the order gives %0d in the model",
           k, (act == null) ? 0 : act.ra);
    n_err++;
  end
  if (ra === ra_first && first_ok) begin
    n_first++;
    if (!seen_first) sptr_m_xacc(XOP_SET, XTGT_RSV, hd, rsv_first, 0, 0, value, value, perr);
  end else if (ra === ra_after && after_ok) begin
    n_after++;
    if (seen_first) sptr_m_xacc(XOP_SET, XTGT_RSV, hd, rsv_after, 0, 0, value, value, perr);
  end else begin
    $error("reservation %s %0d cycles after the order returns %0d, allowed %s%0d%s%0d",
           (op == XOP_ADJUST) ? "adjust" : "read", k, ra, first_ok ? "" : "only ",
           first_ok ? ra_first : ra_after, (first_ok && after_ok) ? " or " : "",
           (first_ok && after_ok) ? ra_after : 0);
    n_err++;
  end
  $display("reservation %s, handshake %0d cycles after the order's anchor: %s", (op == XOP_ADJUST)
           ? "adjust" : "read", k, (ra === ra_first && first_ok) ? "access first" :
           "order first");
  xc_expect_word(XTGT_RSV, hd, 0, (ra === ra_first && first_ok) ? rsv_first : rsv_after,
                 "reservation after the access");

  // the closing fill releases what the reservation holds
  xc_report(RPT_TYPE_FILL, hd, 30_000 + k + 128, id);
  xc_expect(id, XOUT_FILL, "fill after the access");
  xc_expect_word(XTGT_RSV, hd, 0, 0, "reservation after the fill");
endtask

task automatic t_x_rsv_access();
  int n_first, n_after;
  setup_gatex();
  measure_reg_wr_lead();
  n_first = 0;
  n_after = 0;
  for (int op = XOP_READ; op <= XOP_ADJUST; op += XOP_ADJUST) begin
    xc_rsv_access_at(XR_ACCESS_FIRST, op, n_first, n_after);
    for (int k = -7; k <= 12; k++) xc_rsv_access_at(k, op, n_first, n_after);
  end
  $display("reservation access against an order on its handle: %0d accesses first, %0d after",
           n_first, n_after);
  if (n_first < 2 || n_after < 2) begin
    $error("testbench: the sweep did not show both sides of the window");
    n_err++;
  end
  check_gatex_end();
endtask

// RESERVATION SET NEXT TO A PARTIAL FILL ON THE SAME HANDLE

// A reservation set on the handle of an open order, its write handshake d cycles after the
// anchor of a partial fill on that handle. The report applies first when d is 13 or more, and
// the set first when the report's first beat follows busy seen clear (d = XM_SET_FIRST).
// Between, either is allowed, and the model is moved to the side the gate took.
localparam int XM_SET_FIRST = -100;
localparam int XM_REPORT_FIRST_MIN = 13;
localparam int XM_D_MIN = -10;
localparam int XM_D_MAX = 16;

function automatic bit [63:0] xm_release(bit [63:0] value, bit [63:0] amount);
  return (amount > value) ? 64'd0 : value - amount;
endfunction

// Exposure read whose results are taken as the gate gives them
task automatic xm_read(int target, int idx, output bit [63:0] ra, output bit [63:0] rb);
  sptr_action act;
  longint h, s;
  bit perr;
  reg_write_strb(REG_XACC_CMD, xc_xacc_word(XOP_READ, target, idx), 4'hF, act, h);
  wait_cmd_clear(REG_XACC_STATUS, 0, s);
  xw_results(ra, rb, perr);
  if (perr) begin
    $error("exposure read of target %0d index %0d: parity error", target, idx);
    n_err++;
  end
endtask

// Set values: 0 between B and the reservation, 1 exactly B, 2 one below B. Fill sizes: 0 a
// tenth of the order, 1 nine tenths.
task automatic xm_round(int d, int set_kind, int fill_kind, ref int n_report_first,
                        ref int n_set_first);
  sptr_action act;
  sptr_msg rpt;
  sptr_rpt_rec r;
  longint b0, h, want;
  int hd, id, acct, instr, iss, perr, lat, round, gap;
  longint unsigned qty, q, n, b, a, s, rsv0, fnet0;
  bit [63:0] open0, iss0, ra, rb;
  bit [63:0] rsv_rf, open_rf, iss_rf, rsv_sf, open_sf, iss_sf, rel_sf;
  bit [63:0] m_rsv, m_open, seen_rsv, seen_open, seen_iss, keep_rsv, keep_open, keep_iss;
  bit model_rf, model_sf, seen_rf, seen_sf, rf_ok, sf_ok;
  string what;

  // order on the handle at the head of the list
  wait_quiet();
  round = (d + 128) * 6 + set_kind * 2 + fill_kind;
  acct = 1 + round % 5;
  instr = round % 16;
  iss = ins_issuer_of(instr);
  qty = 40_000 + 10 * round;
  q = fill_kind ? qty * 9 / 10 : qty / 10;
  xc_open(acct, instr, 0, qty, hd);
  n = xc_notional(instr, qty);
  b = xc_notional(instr, qty - q);
  a = xc_notional(instr, q);
  case (set_kind)
    0: s = b + (n - b) / 2;
    1: s = b;
    default: s = b - 1;
  endcase
  sptr_m_rsv(hd, rsv0, perr);
  if (rsv0 != n || n - b < 4) begin
    $error("testbench: reservation %0d in the model, notional %0d, B %0d", rsv0, n, b);
    n_err++;
  end
  open0 = sptr_m_acct_open(acct, 0);
  iss0 = sptr_m_issuer_open(iss);
  sptr_m_fnet(acct, fnet0, perr);

  // both orders from the report table
  rsv_rf = s;
  open_rf = xm_release(open0, n - b);
  iss_rf = xm_release(iss0, n - b);
  rsv_sf = (s >= b) ? b : s;
  rel_sf = (s >= b) ? s - b : 0;
  open_sf = xm_release(open0, rel_sf);
  iss_sf = xm_release(iss0, rel_sf);

  // the partial fill and the set
  what = (d == XM_SET_FIRST) ? "set before a partial fill" :
      $sformatf("set %0d cycles after a partial fill", d);
  xc_operands(s, 0);
  rpt = mk_report(RPT_TYPE_PARTIAL, hd, XC_PRICE, q);
  id = rpt_sent;
  if (d == XM_SET_FIRST) begin
    xc_command_bound(REG_XACC_CMD, REG_XACC_STATUS, xc_xacc_word(XOP_SET, XTGT_RSV, hd),
                     XC_XACC_BUSY_MAX, what, act, lat, h);
    xc_xacc_results(act, what);
    send_report(rpt);
  end else begin
    // a set due before the anchor needs idle cycles after the first beat
    gap = (reg_wr_lead + 2 - d > 0) ? reg_wr_lead + 2 - d : 0;
    rpt.gap[1] = gap;
    send_report(rpt);
    while (report_by_id(id) == null && rst_n) @(posedge clk);
    b0 = report_by_id(id).b0;
    want = b0 + 3 + gap + d;
    if (cyc > want - reg_wr_lead) begin
      $error("testbench: set for cycle %0d started too late (cycle %0d)", want, cyc);
      n_err++;
    end
    while (cyc < want - reg_wr_lead) @(posedge clk);
    xc_command_bound(REG_XACC_CMD, REG_XACC_STATUS, xc_xacc_word(XOP_SET, XTGT_RSV, hd),
                     XC_XACC_BUSY_MAX, what, act, lat, h);
    xc_xacc_results(act, what);
  end
  live[hd].remaining -= q;
  xc_expect(id, XOUT_PARTIAL, what);
  r = report_by_id(id);
  if (r == null || !r.anchored) begin
    $error("testbench: partial fill %0d not seen", id);
    n_err++;
  end else if (d != XM_SET_FIRST && h - r.anchor != d) begin
    $error("testbench: set handshake %0d cycles after the report's anchor, wanted %0d",
           h - r.anchor, d);
    n_err++;
  end else if (d == XM_SET_FIRST && r.b0 <= h + lat) begin
    $error("testbench: partial fill's first beat at %0d, busy seen clear at %0d", r.b0, h + lat);
    n_err++;
  end

  // the side the model took, which the specification fixes outside the window
  rf_ok = d != XM_SET_FIRST;
  sf_ok = d < XM_REPORT_FIRST_MIN;
  sptr_m_rsv(hd, m_rsv, perr);
  m_open = sptr_m_acct_open(acct, 0);
  model_rf = m_rsv == rsv_rf && m_open == open_rf && sptr_m_issuer_open(iss) == iss_rf;
  model_sf = m_rsv == rsv_sf && m_open == open_sf && sptr_m_issuer_open(iss) == iss_sf;
  if (!(model_rf && rf_ok) && !(model_sf && sf_ok)) begin
    $error("testbench: %s: model reservation %0d open buy %0d, report first %0d %0d, set first %0d %0d",
           what, m_rsv, m_open, rsv_rf, open_rf, rsv_sf, open_sf);
    n_err++;
  end

  // the side the gate took
  xm_read(XTGT_RSV, hd, seen_rsv, rb);
  xm_read(XTGT_ACCT, acct, seen_open, rb);
  xm_read(XTGT_ISSUER, iss, seen_iss, rb);
  seen_rf = seen_rsv == rsv_rf && seen_open == open_rf && seen_iss == iss_rf;
  seen_sf = seen_rsv == rsv_sf && seen_open == open_sf && seen_iss == iss_sf;
  if (seen_rf && rf_ok) begin
    n_report_first++;
    keep_rsv = rsv_rf;
    keep_open = open_rf;
    keep_iss = iss_rf;
  end else if (seen_sf && sf_ok) begin
    n_set_first++;
    keep_rsv = rsv_sf;
    keep_open = open_sf;
    keep_iss = iss_sf;
  end else begin
    $error("%s: reservation %0d open buy %0d issuer %0d, allowed%s%s",
           what, seen_rsv, seen_open, seen_iss,
           rf_ok ? $sformatf(" report first %0d %0d %0d", rsv_rf, open_rf, iss_rf) : "",
           sf_ok ? $sformatf(" set first %0d %0d %0d", rsv_sf, open_sf, iss_sf) : "");
    n_err++;
    keep_rsv = m_rsv;
    keep_open = m_open;
    keep_iss = sptr_m_issuer_open(iss);
  end
  $display("reservation set %0d (B %0d, R %0d), fill of %0d, %s: %s", s, b, n, q, what,
           (seen_rf && rf_ok) ? "report first" : (seen_sf && sf_ok) ? "set first" : "neither");
  if (m_rsv != keep_rsv || m_open != keep_open) begin
    sptr_m_xacc(XOP_SET, XTGT_RSV, hd, keep_rsv, 0, 0, ra, rb, perr);
    sptr_m_xacc(XOP_SET, XTGT_ACCT, acct, keep_open, sptr_m_acct_open(acct, 1), 0, ra, rb, perr);
    sptr_m_xacc(XOP_SET, XTGT_ISSUER, iss, keep_iss, 0, 0, ra, rb, perr);
  end

  // every word against the model and the side taken
  xc_expect_word(XTGT_RSV, hd, 0, keep_rsv, what);
  xc_expect_word(XTGT_ACCT, acct, 0, keep_open, what);
  xc_expect_word(XTGT_ISSUER, iss, 0, keep_iss, what);
  xc_expect_word(XTGT_FNET, acct, 0, fnet0 + a, what);
  check_readback(6, hd);

  // the cancel releases what the reservation then holds
  xc_report(RPT_TYPE_CANCEL, hd, 0, id);
  xc_expect(id, XOUT_CANCEL, "cancel after the set");
  xc_expect_word(XTGT_RSV, hd, 0, 0, "reservation after the cancel");
  xc_expect_word(XTGT_ACCT, acct, 0, xm_release(keep_open, keep_rsv), "open buy after the cancel");
endtask

task automatic t_x_rsv_report_meet();
  int n_report_first, n_set_first;
  setup_gatex();
  measure_reg_wr_lead();
  n_report_first = 0;
  n_set_first = 0;
  for (int set_kind = 0; set_kind < 3; set_kind++) begin
    for (int fill_kind = 0; fill_kind < 2; fill_kind++) begin
      for (int d = XM_D_MAX; d >= XM_D_MIN; d--)
        xm_round(d, set_kind, fill_kind, n_report_first, n_set_first);
      xm_round(XM_SET_FIRST, set_kind, fill_kind, n_report_first, n_set_first);
    end
  end
  $display("reservation set against a partial fill on its handle: %0d report first, %0d set first",
           n_report_first, n_set_first);
  if (n_report_first < 6 || n_set_first < 6) begin
    $error("testbench: the sweep did not show both sides of the window");
    n_err++;
  end
  check_gatex_end();
endtask

// RESET ON EVERY PORT

// Orders and reports run at full rate and an exposure set waits with its response held when
// reset falls. As reset ends an order, a report, a TICK_LO read and a SEQ_LAST write are
// offered together.
task automatic t_x_reset_ports();
  sptr_msg m;
  longint ar_cyc, aw_cyc, w_cyc, b_cyc, r_cyc, rise;
  bit [31:0] rdata;
  bit [1:0] bresp, rresp;
  bit [63:0] ra, rb;
  int perr, rid, oid;
  sptr_rpt_rec r;
  sptr_msg rpt;
  int mid_ord, mid_rpt;
  mid_ord = 0;
  mid_rpt = 0;
  setup_gatex();
  for (int k = 0; k < 4; k++) begin
    xc_operands(64'h123, 64'h456);
    traffic_on = 1;
    fork
      x_feed(100000, 10, 0, 0);
      venue_run(0, 5, 10, 0, 0, 0);
    join_none
    wait_cycles(300 + 37 * k);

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
    wait_cycles(k % 3);

    // reset in mid-traffic, with an order offered from inside it
    mid_ord += in_msg;
    mid_rpt += exe_in_msg;
    #3;
    rst_n = 0;
    s_axil_awvalid <= 0;
    s_axil_wvalid  <= 0;
    disable fork;
    traffic_on = 0;
    flush_tb_state();
    drv_pending = drv_pending - drv_q.size();
    drv_q.delete();
    oid = msg_sent;
    m = order_ok(1, 1);
    drv_keep_in_reset = 1;
    send(m);
    repeat (2 + k) @(posedge clk);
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

    // A report on a handle open before the reset. Its first beat is driven here so that it is
    // offered at the first edge, where the driver takes over with the same beat.
    rid = rpt_sent;
    rpt = mk_report(RPT_TYPE_FILL, k, XC_PRICE, 1_000);
    s_exe_tvalid <= 1;
    s_exe_tdata  <= rpt.data[0];
    s_exe_tkeep  <= rpt.keep[0];
    s_exe_tlast  <= rpt.last[0];
    send_report(rpt);
    rst_n = 1;
    drv_keep_in_reset = 0;
    rise = cyc;

    // both register accesses complete, and no response is left over from before reset
    ar_cyc = -1;
    aw_cyc = -1;
    w_cyc  = -1;
    b_cyc  = -1;
    r_cyc  = -1;
    @(posedge clk);
    if (s_ord_tvalid !== 1'b1 || s_exe_tvalid !== 1'b1 || s_axil_arvalid !== 1'b1 ||
        s_axil_awvalid !== 1'b1 || s_axil_wvalid !== 1'b1) begin
      $error("testbench: an access not offered at the first edge after reset");
      n_err++;
    end
    while ((b_cyc < 0 || r_cyc < 0) && cyc - rise < 64) begin
      if (s_axil_rvalid && r_cyc < 0) begin
        if (ar_cyc < 0) begin
          $error("read data offered %0d cycles after reset before any read was accepted",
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
          $error("write response offered %0d cycles after reset before any write was accepted",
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
      @(posedge clk);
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
    if (rdata > ar_cyc - rise + 1) begin
      $error("TICK_LO reads %0d in cycle %0d after reset", rdata, ar_cyc - rise);
      n_err++;
    end
    tick_cal_value = rdata;
    tick_cal_cyc   = ar_cyc;
    tick_cal_req   = 1;
    @(posedge clk);
    while (tick_cal_req) @(posedge clk);
    next_seq = 5;
    reg_check(REG_SEQ_LAST, 32'hFFFF_FFFF, 5, "SEQ_LAST written in the first cycle");
    reg_check(REG_XACC_STATUS, 32'h3, 32'h0, "XACC_STATUS after reset");

    // the order and the report are both taken in the cycle the sweep ends
    while (!sweep_seen) @(posedge clk);
    check_order_at_sweep();
    r = report_by_id(rid);
    if (r == null || r.b0 != sweep_cyc) begin
      $error("report offered through the sweep taken at cycle %0d, sweep ended at %0d",
             (r == null) ? -1 : r.b0, sweep_cyc);
      n_err++;
    end
    xc_expect(rid, XOUT_NOT_OPEN, "report on a handle open before reset");
    tick_check();
    check_reports();
    xc_expect_free(handle_count(), "XSTATUS free count after the sweep");

    // the exposure set cut by reset is lost
    xc_expect_word(XTGT_ACCT, 3, 0, 0, "account 3 after reset");
    xc_expect_word(XTGT_ACCT, 3, 1, 0, "account 3 sell after reset");
    reg_wr(REG_BUSDATE, dw(2026, 12, 21));
    for (int i = 0; i < n_def_iss; i++) commit_iss(i, 1, 64'd1_000_000_000_000_000);
    for (int i = 0; i < n_def_acc; i++) commit_acc_default(i);
    for (int i = 0; i < n_def_ins; i++) commit_ins_default(i);
    reg_wr(REG_CONTROL, 0);
    wait_quiet();
  end
  $display("reset fell inside an order in %0d and inside a report in %0d of 4 resets", mid_ord,
           mid_rpt);
  if (mid_ord == 0 || mid_rpt == 0) begin
    $error("testbench: reset never fell inside an order or a report");
    n_err++;
  end
  traffic_on = 1;
  fork
    x_feed(200, 10, 10, 2);
    venue_run(0, 5, 10, 20, 6, 10);
  join
  wait_quiet();
  venue_make_room(live.size());
  check_gatex_end();
endtask

// OPEN-ORDER ENTRY PARITY UNDER TRAFFIC

// Open-order read-back through the registers, against the model once the commands before it
// have reached the model
task automatic xe_readback(int handle, output int unsigned w[11]);
  sptr_action act;
  longint h, s;
  int unsigned d, mv, st;
  int perr;
  for (int i = 0; i < 11; i++) w[i] = 0;
  reg_write_strb(REG_OOT_CMD, 32'h8000_0000 | handle, 4'hF, act, h);
  wait_cmd_clear(REG_OOT_CMD, 0, s);
  for (int i = 0; i < 6; i++) begin
    reg_rd(REG_OOT_RDBK + 4 * i, d);
    w[i] = d;
    sptr_m_readback(6, handle, i, mv, perr);
    if (d !== mv) begin
      $error("open-order read-back of %0d word %0d in traffic: %h, model %h", handle, i, d, mv);
      n_err++;
    end
  end
  reg_rd(REG_OOT_CMD, st);
  if (st[1] !== (perr != 0)) begin
    $error("open-order read-back of %0d in traffic: parity bit %0d, model %0d", handle, st[1],
           perr);
    n_err++;
  end
endtask

// Open-order commit of words w, with INJECT bit 6 written first when corrupt is set. The
// command must have reached the model before a report on the handle is sent.
task automatic xe_commit(int handle, int unsigned w[11], bit corrupt);
  sptr_action act;
  longint h, s;
  for (int i = 0; i < 6; i++) reg_wr(REG_OOT_STAGE + 4 * i, w[i]);
  if (corrupt) reg_wr(REG_INJECT, 32'h40);
  reg_write_strb(REG_OOT_CMD, handle, 4'hF, act, h);
  wait_cmd_clear(REG_OOT_CMD, 0, s);
  while (act != null && !act.applied && rst_n) @(posedge clk);
endtask

// A report on the locked handle, waited for until the gate has counted it
task automatic xe_report(int rtype, int handle, longint unsigned qty, int outcome, string what);
  int id;
  id = rpt_sent;
  send_report(mk_report(rtype, handle, (rtype <= RPT_TYPE_PARTIAL) ? XC_PRICE : 0, qty));
  while (report_outcome(id) < 0 && rst_n) @(posedge clk);
  wait_cycles(48);
  if (report_outcome(id) != outcome) begin
    $error("testbench: %s: report %0d counted by the model as %0d, specified %0d", what, id,
           report_outcome(id), outcome);
    n_err++;
  end
endtask

// One live order of the venue, its entry corrupted by a commit of the words read back, then a
// report on it. An open repair puts the same words back and the next partial fill applies. A
// closed repair follows a dropped closing report: the entry is closed and the reservation
// that stays booked is taken off the account side and the issuer by exposure adjusts.
task automatic xe_case(bit closing, output int done);
  int h, acct, side, issuer, lost_before;
  int unsigned w[11];
  bit [63:0] rsv, ra, rb;
  int perr;
  sptr_live_order o;
  done = 0;
  h = pick_live();
  if (h < 0 || live[h].remaining < 4) return;
  o = live[h];
  acct = o.acct;
  side = o.side;
  issuer = ins_issuer_of(o.instr);
  lock_handle[h] = 1;
  if (closing) begin
    lock_acct[acct] = lock_acct.exists(acct) ? lock_acct[acct] + 1 : 1;
    lock_issuer[issuer] = lock_issuer.exists(issuer) ? lock_issuer[issuer] + 1 : 1;
  end

  // reports already sent on the handle reach their exposure stage first
  wait_reports();
  wait_cycles(RPT_APPLY_LAG + 8);
  xe_readback(h, w);
  xe_commit(h, w, 1);
  clear_parity_reg();
  xe_readback(h, w);
  lost_before = sptr_m_lost();
  if (!closing) begin
    xe_report(RPT_TYPE_PARTIAL, h, 1, XOUT_ENTRY_PARITY, "partial fill on a corrupt entry");
  end else begin
    xe_report(($urandom % 2) ? RPT_TYPE_FILL : RPT_TYPE_CANCEL, h, o.remaining, XOUT_ENTRY_PARITY,
              "closing report on a corrupt entry");
  end
  if (sptr_m_lost() != lost_before + closing) begin
    $error("testbench: XLOST in the model went from %0d to %0d", lost_before, sptr_m_lost());
    n_err++;
  end
  check_parity_reg(1, 6, h);
  reg_check(REG_XLOST, 32'h7FFF, sptr_m_lost(), "XLOST after a report on a corrupt entry");
  clear_parity_reg();

  // repair from the read-back, which sets PARITY again
  xe_readback(h, w);
  if (closing) w[0][0] = 0;
  xe_commit(h, w, 0);
  check_parity_reg(1, 6, h);
  clear_parity_reg();
  xe_readback(h, w);
  if (!closing) begin
    xe_report(RPT_TYPE_PARTIAL, h, 1, XOUT_PARTIAL, "partial fill after the repair");
    live[h].remaining -= 1;
  end else begin
    // The venue closed the order, so its handle is lost until reset and its reservation is
    // released by software.
    venue_close(h);
    sptr_m_rsv(h, rsv, perr);
    n_orders_wait();
    xacc(XOP_ADJUST, XTGT_ACCT, acct, side ? 0 : -rsv, side ? -rsv : 0, ra, rb, perr);
    xacc(XOP_ADJUST, XTGT_ISSUER, issuer, -rsv, 0, ra, rb, perr);
    xacc(XOP_SET, XTGT_RSV, h, 0, 0, ra, rb, perr);
    lock_acct[acct]--;
    lock_issuer[issuer]--;
  end
  check_parity_reg(0, 0, 0);
  lock_handle[h] = 0;
  done = 1;
endtask

// Orders and reports of the account or issuer under adjustment, sent before the lock, have
// passed their exposure stage
task automatic n_orders_wait();
  int n_orders, n_reports;
  n_orders = msg_sent;
  n_reports = rpt_sent;
  while ((msg_started < n_orders || n_rpt_in < n_reports) && rst_n) @(posedge clk);
  wait_cycles(RPT_APPLY_LAG + 48);
endtask

task automatic xe_feed();
  sptr_msg m;
  while (traffic_on && rst_n) begin
    while ((drv_q.size() > 2 || orders_hold) && rst_n) @(posedge clk);
    m = (($urandom % 100) < 10) ? rand_bad() : rand_order();
    if (($urandom % 100) < 10) add_gaps(m, 2);
    send(m);
  end
  wait_driver();
endtask

task automatic t_x_entry_parity();
  int done, n_open, n_closing;
  setup_gatex();
  n_open = 0;
  n_closing = 0;
  traffic_on = 1;
  fork
    xe_feed();
    venue_run(0, 3, 5, 20, 6, 5);
    begin
      wait_cycles(2000);
      for (int i = 0; i < 12 && rst_n; i++) begin
        xe_case(i % 3 == 2, done);
        if (done && i % 3 == 2) n_closing++;
        else if (done) n_open++;
        wait_cycles(100 + $urandom % 200);
      end
      traffic_on = 0;
    end
  join
  wait_quiet();
  $display("entry parity under traffic: %0d open repairs and %0d closed repairs, XLOST %0d",
           n_open, n_closing, sptr_m_lost());
  if (n_open < 4 || n_closing < 2) begin
    $error("testbench: only %0d open and %0d closed repairs ran", n_open, n_closing);
    n_err++;
  end
  venue_make_room(live.size());
  check_gatex_end();
endtask

task automatic run_gatex_cases(input string name, output bit found);
  found = 1;
  case (name)
    "x_stamp": t_x_stamp();
    "x_rejected_handle": t_x_rejected_handle();
    "x_closed_handle": t_x_closed_handle();
    "x_never_opened": t_x_never_opened();
    "x_overfill": t_x_overfill();
    "x_no_handle": t_x_no_handle();
    "x_handle_reuse": t_x_handle_reuse();
    "x_expo_meet": t_x_expo_meet();
    "x_limit_commit": t_x_limit_commit();
    "x_reset_old": t_x_reset_old();
    "x_ins_parity": t_x_ins_parity();
    "x_expo_parity": t_x_expo_parity();
    "x_parity_changed": t_x_parity_changed();
    "x_report_race": t_x_report_race();
    "x_starve": t_x_starve();
    "x_oot_starve": t_x_oot_starve();
    "x_rsv_access": t_x_rsv_access();
    "x_rsv_report_meet": t_x_rsv_report_meet();
    "x_reset_ports": t_x_reset_ports();
    "x_entry_parity": t_x_entry_parity();
    default: found = 0;
  endcase
endtask
