// Assertions bound into sptr_oe_rbuf.
module sptr_oe_rbuf_checker (
    input logic clk,
    input logic rst_n,

    input logic rbuf_wr_phase,
    input logic rbuf_wr_en,
    input logic rbuf_rd_en
);

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PHASES
  // Each side uses the RAM only in its own phase, so neither is ever refused.
  // The phase flop leaves reset one cycle after the first sampled cycle.
  logic run;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end
  a_phase_falls :
  assert property (run && rbuf_wr_phase |=> !rbuf_wr_phase);
  a_phase_rises :
  assert property (run && !rbuf_wr_phase |=> rbuf_wr_phase);
  a_write_in_phase :
  assert property (rbuf_wr_en |-> rbuf_wr_phase);
  a_read_in_phase :
  assert property (rbuf_rd_en |-> !rbuf_wr_phase);

endmodule
