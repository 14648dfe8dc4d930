// Exposure select stage: forward, add, limit test, release and access arithmetic, registered.
module sptr_expo_sel (
    input  wire         clk,
    input  wire         sel_access,
    input  wire [  1:0] sel_op,
    input  wire [  1:0] sel_target,
    input  wire         sel_report,
    input  wire         sel_side,
    input  wire         sel_bad,
    input  wire         sel_acct_fwd,
    input  wire         sel_iss_fwd,
    input  wire [127:0] sel_acct_last,
    input  wire [ 63:0] sel_iss_last,
    input  wire [127:0] sel_acct_stored,
    input  wire [ 63:0] sel_iss_stored,
    input  wire         sel_fnet_fwd,
    input  wire [ 63:0] sel_fnet_last,
    input  wire [ 63:0] sel_fnet_stored,
    input  wire [ 65:0] sel_fnet_delta,
    input  wire [ 63:0] sel_release,
    input  wire [ 63:0] sel_notional,
    input  wire [ 63:0] sel_acct_room,
    input  wire         sel_acct_under,
    input  wire [ 63:0] sel_iss_room,
    input  wire         sel_iss_under,
    input  wire [ 63:0] sel_a,
    input  wire [ 63:0] sel_b,
    output reg          sel_acct_ok,
    output reg          sel_iss_ok,
    output reg  [127:0] sel_acct_new,
    output reg  [ 63:0] sel_iss_new,
    output reg  [ 63:0] sel_fnet_new,
    output reg  [ 63:0] sel_ra,
    output reg  [ 63:0] sel_rb
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  // NEWEST WORDS
  // The previous arrival's commit, two cycles back, is newer than the buffer and the RAM.
  wire [ AEXPO_W-1:0] acct_word;
  wire [ IEXPO_W-1:0] iss_word;
  wire [  FNET_W-1:0] fnet_word;
  wire [AMOUNT_W-1:0] buy_old;
  wire [AMOUNT_W-1:0] sell_old;
  wire [AMOUNT_W-1:0] side_old;

  assign acct_word = sel_acct_fwd ? sel_acct_last : sel_acct_stored;
  assign iss_word  = sel_iss_fwd ? sel_iss_last : sel_iss_stored;
  assign fnet_word = sel_fnet_fwd ? sel_fnet_last : sel_fnet_stored;
  assign buy_old   = acct_word[AEXPO_BUY_LSB+:AMOUNT_W];
  assign sell_old  = acct_word[AEXPO_SELL_LSB+:AMOUNT_W];
  assign side_old  = sel_side ? sell_old : buy_old;

  // ORDER ADD AND LIMIT TEST
  // The forward mux, the add and the compare sit in this stage, which is the stated timing
  // exception of the exposure loop. Limit minus notional was formed a stage earlier.
  wire [AMOUNT_W-1:0] side_sum;
  wire [AMOUNT_W-1:0] iss_sum;
  wire                acct_fits;
  wire                iss_fits;

  assign side_sum  = side_old + sel_notional;
  assign iss_sum   = iss_word + sel_notional;
  assign acct_fits = !sel_acct_under && (side_old <= sel_acct_room);
  assign iss_fits  = !sel_iss_under && (iss_word <= sel_iss_room);

  // SATURATING ADJUST
  function [AMOUNT_W-1:0] sat_add;
    input [AMOUNT_W-1:0] base;
    input [AMOUNT_W-1:0] delta;
    reg [AMOUNT_W+1:0] wide;
    begin
      wide = {2'b00, base} + {{2{delta[AMOUNT_W-1]}}, delta};
      if (wide[AMOUNT_W+1]) begin
        sat_add = {AMOUNT_W{1'b0}};
      end else if (wide[AMOUNT_W]) begin
        sat_add = {AMOUNT_W{1'b1}};
      end else begin
        sat_add = wide[AMOUNT_W-1:0];
      end
    end
  endfunction

  // REPORT RELEASE AND FILLED NET
  // The release leaves the side and the issuer with saturation at zero, and the filled net
  // takes the signed delta formed a stage earlier, saturating at the signed limits.
  function [AMOUNT_W-1:0] sat_sub;
    input [AMOUNT_W-1:0] base;
    input [AMOUNT_W-1:0] amount;
    begin
      // A compare of its own instead of the borrow keeps this subtract apart from the order's
      // add, which synthesis would otherwise share behind a mux on the report flag.
      sat_sub = (amount > base) ? {AMOUNT_W{1'b0}} : base - amount;
    end
  endfunction

  function [FNET_W-1:0] sat_signed;
    input [FNET_W-1:0] base;
    input [FNET_W+1:0] delta;
    reg [FNET_W+1:0] wide;
    begin
      wide = {{2{base[FNET_W-1]}}, base} + delta;
      if (wide[FNET_W+1] && !(&wide[FNET_W:FNET_W-1])) begin
        sat_signed = {1'b1, {(FNET_W - 1) {1'b0}}};
      end else if (!wide[FNET_W+1] && (|wide[FNET_W:FNET_W-1])) begin
        sat_signed = {1'b0, {(FNET_W - 1) {1'b1}}};
      end else begin
        sat_signed = wide[FNET_W-1:0];
      end
    end
  endfunction

  wire [AMOUNT_W-1:0] side_rel;
  wire [AMOUNT_W-1:0] iss_rel;
  wire [  FNET_W-1:0] fnet_sum;

  assign side_rel = sat_sub(side_old, sel_release);
  assign iss_rel  = sat_sub(iss_word, sel_release);
  assign fnet_sum = sat_signed(fnet_word, sel_fnet_delta);

  wire [AMOUNT_W-1:0] buy_adj;
  wire [AMOUNT_W-1:0] sell_adj;
  wire [AMOUNT_W-1:0] iss_adj;

  assign buy_adj  = sat_add(buy_old, sel_a);
  assign sell_adj = sat_add(sell_old, sel_b);
  assign iss_adj  = sat_add(iss_word, sel_a);

  // ACCESS RESULTS
  // Target 2 is served by the reservation select, so only 0, 1 and 3 are told apart here.
  wire                target_acct;
  wire                target_fnet;
  wire [AMOUNT_W-1:0] stored_ra;
  wire [AMOUNT_W-1:0] stored_rb;
  wire [AMOUNT_W-1:0] adjusted_ra;
  wire [AMOUNT_W-1:0] adjusted_rb;

  assign target_acct = sel_target == XTGT_ACCT;
  assign target_fnet = sel_target == XTGT_FNET;
  assign stored_ra   = target_acct ? buy_old : (target_fnet ? fnet_word : iss_word);
  assign stored_rb   = target_acct ? sell_old : {AMOUNT_W{1'b0}};
  assign adjusted_ra = target_acct ? buy_adj : (target_fnet ? fnet_sum : iss_adj);
  assign adjusted_rb = target_acct ? sell_adj : {AMOUNT_W{1'b0}};

  // RESULTS
  always @(posedge clk) begin
    sel_acct_ok <= acct_fits;
    sel_iss_ok  <= iss_fits;
    if (sel_report) begin
      sel_acct_new <= sel_side ? {side_rel, buy_old} : {sell_old, side_rel};
      sel_iss_new  <= iss_rel;
      sel_fnet_new <= fnet_sum;
      sel_ra       <= {AMOUNT_W{1'b0}};
      sel_rb       <= {AMOUNT_W{1'b0}};
    end else if (!sel_access) begin
      sel_acct_new <= sel_side ? {side_sum, buy_old} : {sell_old, side_sum};
      sel_iss_new  <= iss_sum;
      sel_fnet_new <= fnet_word;
      sel_ra       <= {AMOUNT_W{1'b0}};
      sel_rb       <= {AMOUNT_W{1'b0}};
    end else if (sel_op == XOP_SET && !sel_bad) begin
      sel_acct_new <= {sel_b, sel_a};
      sel_iss_new  <= sel_a;
      sel_fnet_new <= sel_a;
      sel_ra       <= sel_a;
      sel_rb       <= target_acct ? sel_b : {AMOUNT_W{1'b0}};
    end else if (sel_op == XOP_SET) begin
      // A set repairs a corrupt word but returns what was stored.
      sel_acct_new <= {sel_b, sel_a};
      sel_iss_new  <= sel_a;
      sel_fnet_new <= sel_a;
      sel_ra       <= stored_ra;
      sel_rb       <= stored_rb;
    end else if (sel_op == XOP_ADJUST && !sel_bad) begin
      sel_acct_new <= {sell_adj, buy_adj};
      sel_iss_new  <= iss_adj;
      sel_fnet_new <= fnet_sum;
      sel_ra       <= adjusted_ra;
      sel_rb       <= adjusted_rb;
    end else begin
      sel_acct_new <= acct_word;
      sel_iss_new  <= iss_word;
      sel_fnet_new <= fnet_word;
      sel_ra       <= stored_ra;
      sel_rb       <= stored_rb;
    end
  end

endmodule
