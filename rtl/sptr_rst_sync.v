// Reset synchronizer: asynchronous assertion, deassertion on the clock.
module sptr_rst_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // The last stage drives the design's asynchronous reset and is also shifted as data.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[STAGES-1];

endmodule
