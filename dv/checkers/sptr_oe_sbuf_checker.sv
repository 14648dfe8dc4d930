// Assertions bound into sptr_oe_sbuf.
module sptr_oe_sbuf_checker (
    input logic clk,
    input logic rst_n,

    input logic sbuf_wr_phase,
    input logic sbuf_txin_grant,
    input logic txin_sbuf_we,
    input logic frm_sbuf_re,
    input logic sbuf_rd_valid,
    input logic read_now,
    input logic write_now
);

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PHASES
  a_phase_toggles :
  assert property ($past(rst_n) |-> sbuf_wr_phase != $past(sbuf_wr_phase));
  a_read_in_read_phase :
  assert property (frm_sbuf_re |-> !sbuf_wr_phase);
  a_write_phase_granted :
  assert property (sbuf_wr_phase |-> sbuf_txin_grant);
  a_write_when_granted :
  assert property (write_now == (txin_sbuf_we && sbuf_txin_grant));
  a_one_access :
  assert property (!(read_now && write_now));

  // READ LATENCY
  a_read_two_cycles :
  assert property (read_now |-> ##2 sbuf_rd_valid);
  a_no_stray_data :
  assert property (sbuf_rd_valid |-> $past(read_now, 2));

endmodule
