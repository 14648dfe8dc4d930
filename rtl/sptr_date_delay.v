// Data delay line of the calendar pipeline, without reset.
module sptr_date_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  // STAGES
  reg [WIDTH-1:0] stage_q[0:DEPTH-1];

  always @(posedge clk) begin
    stage_q[0] <= din;
  end

  genvar stage;
  generate
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  endgenerate

  assign dout = stage_q[DEPTH-1];

endmodule
