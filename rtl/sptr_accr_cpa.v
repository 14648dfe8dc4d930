// Carry-save to binary adder, one 32-bit piece a cycle with registered carries.
module sptr_accr_cpa #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] cpa_sum,
    input  wire [WIDTH-1:0] cpa_carry,
    output wire [WIDTH-1:0] cpa_total
);

  localparam PIECE_W = 32;
  localparam PIECES = (WIDTH + PIECE_W - 1) / PIECE_W;
  localparam PAD_W = PIECES * PIECE_W;

  wire [ PAD_W-1:0] sum_pad = {{(PAD_W - WIDTH) {1'b0}}, cpa_sum};
  wire [ PAD_W-1:0] carry_pad = {{(PAD_W - WIDTH) {1'b0}}, cpa_carry};
  // The last carry and the padding above WIDTH are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PIECES-1:0] piece_cout;
  wire [ PAD_W-1:0] total_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  generate
    for (p = 0; p < PIECES; p = p + 1) begin : g_piece
      wire [2*PIECE_W-1:0] operands;
      wire                 cin;
      reg  [  PIECE_W-1:0] result;
      reg                  cout;

      // OPERAND SKEW
      sptr_delay #(
          .WIDTH(2 * PIECE_W),
          .DEPTH(p)
      ) u_skew (
          .clk      (clk),
          .delay_in ({carry_pad[p*PIECE_W+:PIECE_W], sum_pad[p*PIECE_W+:PIECE_W]}),
          .delay_out(operands)
      );

      if (p == 0) begin : g_first
        assign cin = 1'b0;
      end else begin : g_next
        assign cin = piece_cout[p-1];
      end

      always @(posedge clk) begin
        {cout, result} <= {1'b0, operands[PIECE_W-1:0]} + {1'b0, operands[2*PIECE_W-1:PIECE_W]} +
            {{PIECE_W{1'b0}}, cin};
      end

      assign piece_cout[p] = cout;

      // RESULT DESKEW
      sptr_delay #(
          .WIDTH(PIECE_W),
          .DEPTH(PIECES - 1 - p)
      ) u_deskew (
          .clk      (clk),
          .delay_in (result),
          .delay_out(total_pad[p*PIECE_W+:PIECE_W])
      );
    end
  endgenerate

  assign cpa_total = total_pad[WIDTH-1:0];

endmodule
