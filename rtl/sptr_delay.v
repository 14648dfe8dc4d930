// Data delay line without reset.
module sptr_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    // A delay of zero cycles leaves the clock unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] delay_in,
    output wire [WIDTH-1:0] delay_out
);

  generate
    if (DEPTH == 0) begin : g_wire
      assign delay_out = delay_in;
    end else begin : g_line
      reg [WIDTH-1:0] line[0:DEPTH-1];
      integer k;

      always @(posedge clk) begin
        line[0] <= delay_in;
        for (k = 1; k < DEPTH; k = k + 1) begin
          line[k] <= line[k-1];
        end
      end

      assign delay_out = line[DEPTH-1];
    end
  endgenerate

endmodule
