// Reservation select stage: newest reservation, release and access arithmetic, registered.
module sptr_expo_rsv (
    input  wire        clk,
    input  wire        rsv_select,
    input  wire        rsv_access,
    input  wire [ 1:0] rsv_op,
    input  wire        rsv_close,
    input  wire        rsv_price_ok,
    input  wire        rsv_bad,
    input  wire        rsv_write,
    input  wire        rsv_fwd,
    input  wire [63:0] rsv_stored,
    input  wire [63:0] rsv_amount_b,
    input  wire [63:0] rsv_a,
    input  wire        rsv_order_load,
    input  wire [63:0] rsv_order_word,
    output reg  [63:0] rsv_last,
    output reg  [63:0] rsv_release,
    output reg  [63:0] rsv_ra
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  // NEWEST RESERVATION
  // The forward register holds the last value written to any handle, so it is newer than the
  // buffer and the RAM whenever its handle matches.
  wire [RSV_W-1:0] word;

  assign word = rsv_fwd ? rsv_last : rsv_stored;

  // RELEASE
  // The 64-bit subtract and the muxes on its borrow sit in this stage, the second stated
  // timing exception of the exposure unit. A closing report takes B as 0, and a partial fill
  // without valid pricing keeps the word and releases nothing.
  wire [RSV_W-1:0] remaining;
  wire [  RSV_W:0] diff;
  wire             keep;
  wire             shrink;

  assign remaining = rsv_close ? {RSV_W{1'b0}} : rsv_amount_b;
  assign diff = {1'b0, word} - {1'b0, remaining};
  assign keep = !rsv_close && !rsv_price_ok;
  assign shrink = !rsv_access && !keep && !rsv_bad && !diff[RSV_W];

  // SATURATING ADJUST
  function [RSV_W-1:0] sat_add;
    input [RSV_W-1:0] base;
    input [RSV_W-1:0] delta;
    reg [RSV_W+1:0] wide;
    begin
      wide = {2'b00, base} + {{2{delta[RSV_W-1]}}, delta};
      if (wide[RSV_W+1]) begin
        sat_add = {RSV_W{1'b0}};
      end else if (wide[RSV_W]) begin
        sat_add = {RSV_W{1'b1}};
      end else begin
        sat_add = wide[RSV_W-1:0];
      end
    end
  endfunction

  wire [RSV_W-1:0] adjusted;
  reg  [RSV_W-1:0] next_word;
  reg  [RSV_W-1:0] next_ra;

  assign adjusted = sat_add(word, rsv_a);

  always @(*) begin
    if (!rsv_access) begin
      next_word = (keep || (!rsv_bad && diff[RSV_W])) ? word : remaining;
      next_ra   = {RSV_W{1'b0}};
    end else if (rsv_op == XOP_SET) begin
      // A set repairs a corrupt word but returns what was stored.
      next_word = rsv_a;
      next_ra   = rsv_bad ? word : rsv_a;
    end else if (rsv_op == XOP_ADJUST && !rsv_bad) begin
      next_word = adjusted;
      next_ra   = adjusted;
    end else begin
      next_word = word;
      next_ra   = word;
    end
  end

  // RESULTS
  always @(posedge clk) begin
    rsv_release <= shrink ? diff[RSV_W-1:0] : {RSV_W{1'b0}};
    rsv_ra      <= next_ra;
    if (rsv_select && rsv_write) begin
      rsv_last <= next_word;
    end else if (rsv_order_load) begin
      rsv_last <= rsv_order_word;
    end
  end

endmodule
