// EXPOSURE ACCESS AROUND AN ORDER OF THE SAME KEYS

// An order anchored this many cycles or more before the command's write handshake is applied
// before the access, and every later order after it
localparam int XW_ANCHOR_BEFORE = 30;

localparam int XW_BUSY_MAX = 8;  // handshake to busy clear, after the sweep

localparam int XW_BEFORE = 1;  // the access applied before the order
localparam int XW_AFTER = 2;

function automatic bit [63:0] xw_add_saturating(bit [63:0] value, bit [63:0] delta);
  bit [64:0] sum;
  if (!delta[63]) begin
    sum = {1'b0, value} + {1'b0, delta};
    return sum[64] ? 64'hFFFF_FFFF_FFFF_FFFF : sum[63:0];
  end
  return (-delta > value) ? 64'd0 : value + delta;
endfunction

// Access on a good word (wa, wb): its results and the word it leaves
function automatic void xw_apply(int op, int target, bit [63:0] a, bit [63:0] b, bit [63:0] wa,
                                 bit [63:0] wb, output bit [63:0] ra, output bit [63:0] rb,
                                 output bit [63:0] na, output bit [63:0] nb);
  na = wa;
  nb = wb;
  if (op == 1) begin
    na = a;
    nb = target ? 64'd0 : b;
  end
  if (op == 2) begin
    na = xw_add_saturating(wa, a);
    nb = target ? 64'd0 : xw_add_saturating(wb, b);
  end
  ra = na;
  rb = nb;
endfunction

// The word of (target, index) as the model holds it
function automatic void xw_model_word(int target, int index, output bit [63:0] wa,
                                      output bit [63:0] wb);
  if (target) begin
    wa = sptr_m_issuer_open(index);
    wb = 0;
  end else begin
    wa = sptr_m_acct_open(index, 0);
    wb = sptr_m_acct_open(index, 1);
  end
endfunction

task automatic xw_results(output bit [63:0] ra, output bit [63:0] rb, output bit perr);
  int unsigned lo, hi, st;
  reg_rd(12'h320, lo);
  reg_rd(12'h324, hi);
  ra = {hi, lo};
  reg_rd(12'h328, lo);
  reg_rd(12'h32C, hi);
  rb = {hi, lo};
  reg_rd(12'h304, st);
  perr = st[1];
endtask

// A read whose results are taken as seen, for words the model may hold in the other order
task automatic xw_raw_read(int target, int index, output bit [63:0] wa, output bit [63:0] wb);
  sptr_action act;
  longint h, s;
  bit perr;
  reg_write_strb(12'h300, (target << 16) | index, 4'hF, act, h);
  wait_cmd_clear(12'h304, 0, s);
  xw_results(wa, wb, perr);
  if (perr) begin
    $error("exposure read of target %0d index %0d: parity error", target, index);
    n_err++;
  end
endtask

// Busy must be clear in a status read whose address handshake is 8 cycles after the command's
task automatic xw_busy_bound(longint h);
  bit [31:0] d;
  bit [1:0] resp;
  longint c;
  while (cyc < h + XW_BUSY_MAX - 1) @(posedge clk);
  axil_read(12'h304, d, resp, c);
  if (c < h + XW_BUSY_MAX) begin
    $error("testbench: status read at %0d cycles after the handshake", c - h);
    n_err++;
  end else if (d[0]) begin
    $error("exposure access busy %0d cycles after its write handshake", c - h);
    n_err++;
  end
endtask

// The last message the model took
function automatic sptr_in_rec xw_last_message();
  return hist_q[hist_q.size()-1];
endfunction

// Outcome of one swept access, by offset of its handshake from the order's first beat
int xw_choice[int];

// One order of account 1 on instrument 5 (issuer 1), and one access to account 1 or issuer 1
// whose write handshake falls offset cycles after the order's first beat
task automatic xw_one(int op, int target, int offset, int side, int idle);
  bit [63:0] a, b, w0a, w0b, w1a, w1b, notional;
  bit [63:0] ra_before, rb_before, fa_before, fb_before;
  bit [63:0] ra_after, rb_after, fa_after, fb_after;
  bit [63:0] ra, rb, fa, fb, ma, mb, skip_a, skip_b;
  bit perr;
  bit before_ok, after_ok, must_after, model_before, model_after;
  longint unsigned qty, nc;
  longint base, h, s;
  sptr_action act;
  sptr_in_rec m;
  sptr_msg msg;
  int unsigned settle;
  int model_perr;
  string what;

  wait_quiet();
  settle = settle_day(2);
  qty = 1000 + $urandom % 50_000;
  model_notional(5, qty, 100_000_000, settle, nc);
  notional = nc;
  xw_model_word(target, 1, w0a, w0b);

  // operands: a set, an adjust that saturates at zero on one order of the two, or a plain
  // adjust; words stay far below the limits, so the order passes either way
  a = 64'($urandom % 1_000_000_000) + 5;
  b = 64'($urandom % 1_000_000_000) + 3;
  if (op == 2) begin
    case (offset % 3)
      0: begin
        a = -(w0a + notional / 2 + 1);
        b = -(w0b + notional / 2 + 1);
      end
      1: begin
        a = 64'd1000 + offset;
        b = -64'd1;
      end
      default: begin
        a = 3 * notional;
        b = 64'd7;
      end
    endcase
  end
  xacc_load(a, b);

  // both orders of the access and the order, from the word before either
  xw_apply(op, target, a, b, w0a, w0b, ra_before, rb_before, fa_before, fb_before);
  if (target == 1 || side == 0) fa_before = fa_before + notional;
  else fb_before = fb_before + notional;
  w1a = w0a;
  w1b = w0b;
  if (target == 1 || side == 0) w1a = w0a + notional;
  else w1b = w0b + notional;
  xw_apply(op, target, a, b, w1a, w1b, ra_after, rb_after, fa_after, fb_after);

  // the order and the command, each at its own cycle
  base = cyc + 30 + (offset < 0 ? -offset : 0);
  h = -1;
  fork
    begin
      while (cyc < base) @(posedge clk);
      msg = order(1, 5, side, 100_000_000, qty, settle);
      msg.gap[5] = idle;
      send(msg);
    end
    begin
      while (cyc < base + offset - 1) @(posedge clk);
      reg_write_strb(12'h300, (op << 17) | (target << 16) | 1, 4'hF, act, h);
      xw_busy_bound(h);
      wait_cmd_clear(12'h304, 0, s);
      xw_results(ra, rb, perr);
    end
  join
  wait_quiet();
  xw_raw_read(target, 1, fa, fb);
  m = xw_last_message();
  what = $sformatf(
      "op %0d target %0d handshake %0d after the first beat of an order of %0d on side %0d",
      op,
      target,
      h - m.b0,
      notional,
      side
  );

  // which order the design took, from the results and the word it left
  before_ok = ra === ra_before && rb === rb_before && fa === fa_before && fb === fb_before;
  after_ok = ra === ra_after && rb === rb_after && fa === fa_after && fb === fb_after;
  must_after = m.anchor <= h - XW_ANCHOR_BEFORE;
  if (perr) begin
    $error("%s: parity error on a good word", what);
    n_err++;
  end
  if (!before_ok && !after_ok) begin
    $error(
        "%s: RA %0d RB %0d word %0d %0d, expected before the order RA %0d RB %0d word %0d %0d or after it RA %0d RB %0d word %0d %0d",
        what, ra, rb, fa, fb, ra_before, rb_before, fa_before, fb_before, ra_after, rb_after,
        fa_after, fb_after);
    n_err++;
  end else if (must_after && !after_ok) begin
    $error("%s: applied before an order anchored %0d cycles before the handshake", what,
           h - m.anchor);
    n_err++;
  end else if (!must_after && !before_ok) begin
    $error("%s: applied after an order anchored %0d cycles before the handshake", what,
           h - m.anchor);
    n_err++;
  end
  if (!xw_choice.exists(h - m.b0)) xw_choice[h-m.b0] = 0;
  if (!after_ok) xw_choice[h-m.b0] |= XW_BEFORE;
  if (!before_ok) xw_choice[h-m.b0] |= XW_AFTER;

  // the model places the access by its own threshold; it must hold one of the two results,
  // and it is moved to the design's where the two differ
  while (!act.applied && rst_n) @(posedge clk);
  xw_model_word(target, 1, ma, mb);
  model_before = act.ra === ra_before && act.rb === rb_before && ma === fa_before &&
      mb === fb_before;
  model_after = act.ra === ra_after && act.rb === rb_after && ma === fa_after && mb === fb_after;
  if (!model_before && !model_after) begin
    $error("testbench: %s: model RA %0d RB %0d word %0d %0d matches neither order", what, act.ra,
           act.rb, ma, mb);
    n_err++;
  end
  if ((before_ok || after_ok) && (ma !== fa || mb !== fb))
    sptr_m_xacc(1, target, 1, fa, fb, 0, skip_a, skip_b, model_perr);

  // every word the order touched, against the model
  xacc_read(0, 1);
  xacc_read(1, 1);
endtask

// Sweep the handshake across the order's arrival at exposure, for every operation and target
task automatic t_xacc_offsets();
  int offsets[$];
  setup_basic();
  for (int k = -12; k <= 8; k += 4) offsets.push_back(k);
  for (int k = 12; k <= 56; k++) offsets.push_back(k);
  for (int k = 60; k <= 72; k += 4) offsets.push_back(k);
  // every operation and target against a gap-free order, then two against an order with 4
  // idle cycles before its sixth beat, whose anchor moves 4 cycles later
  for (int pass = 0; pass < 8; pass++) begin
    int op, target, idle, first_after, last_before, lo, hi;
    op = (pass < 6) ? pass / 2 : 2 * (pass - 6);
    target = (pass < 6) ? pass % 2 : pass - 6;
    idle = (pass < 6) ? 0 : 4;
    xw_choice.delete();
    foreach (offsets[i]) xw_one(op, target, offsets[i], (i + op) % 2, idle);

    // the crossing from before to after lies inside the sweep, and every handshake offset
    // from 6 before it to 6 after it was taken, so that the access met the order at every
    // arrival distance the slot rule allows in that range
    first_after = 1000;
    last_before = -1000;
    lo = 1000;
    hi = -1000;
    foreach (xw_choice[k]) begin
      if (k < lo) lo = k;
      if (k > hi) hi = k;
      if (xw_choice[k] == XW_AFTER && k < first_after) first_after = k;
      if (xw_choice[k] == XW_BEFORE && k > last_before) last_before = k;
    end
    $display(
        "op %0d target %0d idle %0d: handshakes from %0d to %0d after the first beat, last seen before the order at %0d, first seen after it at %0d",
        op, target, idle, lo, hi, last_before, first_after);
    if (first_after == 1000 || last_before == -1000 || last_before > first_after) begin
      $error("op %0d target %0d: no single crossing from before the order to after it", op, target);
      n_err++;
    end else
      for (int k = last_before - 6; k <= first_after + 6; k++)
      if (!xw_choice.exists(k)) begin
        $error("op %0d target %0d: no handshake at offset %0d", op, target, k);
        n_err++;
      end
  end
  check_exposure();
  check_counters();
endtask

// TWO ORDERS OF ONE ACCOUNT AT ITS LIMIT WITH AN ACCESS BETWEEN

// Buy limit of account 3 and its buy word set so that an order of fill cents meets the limit
task automatic xw_limit_setup(longint unsigned limit, longint unsigned start);
  bit [63:0] ra, rb;
  int perr;
  commit_acc(3, 1, 0, 64'd10_000_000_000, BIG, limit, BIG, 4, 1000);
  xacc(1, 0, 3, start, 0, ra, rb, perr);
endtask

task automatic t_xacc_limit_pair();
  longint unsigned limit, start;
  int unsigned s;
  bit [63:0] ra, rb;
  int perr;
  longint b0, h, hs;
  sptr_action act;
  sptr_in_rec m;
  bit rperr;
  setup_basic();
  commit_ins_plain(20, 2);
  s = settle_day(3);
  limit = 64'd5_000_000;
  start = 64'd1_000_000;

  // the first order takes the buy side exactly to its limit; after it, an adjust lowers the
  // word by the second order's notional, by one cent less, or past zero, or a read leaves it
  for (int c = 0; c < 4; c++) begin
    longint unsigned lower, second;
    second = 64'd250_000;
    lower  = (c == 0) ? second : (c == 1) ? second - 1 : limit + 1;
    xw_limit_setup(limit, start);
    send(order(3, 20, 0, 1_000_000, limit - start, s));
    wait_quiet();
    if (c < 3) xacc(2, 0, 3, -lower, 0, ra, rb, perr);
    else xacc_read(0, 3);
    send(order(3, 20, 0, 1_000_000, second, s));
    send(order(3, 20, 0, 1_000_000, 1, s));
    wait_quiet();
  end

  // the same on the issuer: instrument 20 takes issuer 2 exactly to its limit
  for (int c = 0; c < 2; c++) begin
    commit_iss(2, 1, limit);
    xacc(1, 1, 2, start, 0, ra, rb, perr);
    xw_limit_setup(BIG, 0);
    send(order(3, 20, 1, 1_000_000, limit - start, s));
    wait_quiet();
    if (c == 0) xacc(2, 1, 2, -64'd40, 0, ra, rb, perr);
    else xacc_read(1, 2);
    send(order(4, 20, 0, 1_000_000, 40, s));
    send(order(5, 20, 0, 1_000_000, 1, s));
    wait_quiet();
  end
  commit_iss(2, 1, 64'd1_000_000_000_000_000);

  // back-to-back orders with a read swept across them: it returns the word before the first
  // order or after it, and the second order fails either way
  for (int j = 24; j <= 48; j++) begin
    bit [63:0] rra, rrb;
    xw_limit_setup(limit, start);
    send(order(3, 20, 0, 1_000_000, limit - start, s));
    send(order(3, 20, 0, 1_000_000, 1, s));
    while (msg_started < msg_sent - 1) @(posedge clk);
    b0 = in_q[in_q.size()-1].b0;
    while (cyc < b0 + j - 1) @(posedge clk);
    reg_write_strb(12'h300, 3, 4'hF, act, h);
    wait_cmd_clear(12'h304, 0, hs);
    xw_results(rra, rrb, rperr);
    wait_quiet();
    m = null;
    foreach (hist_q[i]) if (hist_q[i].b0 == b0) m = hist_q[i];
    if (rra !== ((m.anchor > h - XW_ANCHOR_BEFORE) ? start : limit) || rrb !== 0 || rperr) begin
      $error(
          "read %0d cycles after the first of two orders at the limit: RA %0d RB %0d parity %0b, expected %0d and 0",
          h - b0, rra, rrb, rperr, (m.anchor > h - XW_ANCHOR_BEFORE) ? start : limit);
      n_err++;
    end
  end

  // an adjust swept across the first order lowers the word before or after it, so the first
  // order passes either way and the second, sent after busy clears, meets the lowered limit
  // exactly
  for (int j = 16; j <= 44; j += 2) begin
    bit [63:0] rra, rrb;
    longint unsigned lower;
    lower = 64'd300_000 + j;
    xw_limit_setup(limit, start);
    xacc_load(-lower, 0);
    send(order(3, 20, 0, 1_000_000, limit - start, s));
    while (msg_started < msg_sent) @(posedge clk);
    b0 = in_q[in_q.size()-1].b0;
    while (cyc < b0 + j - 1) @(posedge clk);
    reg_write_strb(12'h300, (2 << 17) | 3, 4'hF, act, h);
    wait_cmd_clear(12'h304, 0, hs);
    send(order(3, 20, 0, 1_000_000, lower, s));
    send(order(3, 20, 0, 1_000_000, 1, s));
    xw_results(rra, rrb, rperr);
    wait_quiet();
    m = null;
    foreach (hist_q[i]) if (hist_q[i].b0 == b0) m = hist_q[i];
    if (rra !== ((m.anchor > h - XW_ANCHOR_BEFORE) ? start - lower : limit - lower) ||
        rrb !== 0 || rperr) begin
      $error(
          "adjust %0d cycles after an order to the limit: RA %0d RB %0d parity %0b, expected %0d and 0",
          h - b0, rra, rrb, rperr,
          (m.anchor > h - XW_ANCHOR_BEFORE) ? start - lower : limit - lower);
      n_err++;
    end
  end
  touched_acct[3]   = 1;
  touched_issuer[2] = 1;
  check_exposure();
  check_counters();
endtask

task automatic run_expo(input string name, output bit found);
  found = 1;
  case (name)
    "xacc_offsets": t_xacc_offsets();
    "xacc_limit_pair": t_xacc_limit_pair();
    default: found = 0;
  endcase
endtask
