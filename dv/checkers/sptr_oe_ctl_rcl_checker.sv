// Assertions bound into sptr_oe_ctl_rcl.
module sptr_oe_ctl_rcl_checker #(
    parameter SESS_AW = 4,
    parameter DESC_AW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               rcl_fate_rd,
    input logic [SESS_AW-1:0] scan_q,
    input logic [  DESC_AW:0] scan_head,
    input logic [  DESC_AW:0] scan_res,
    input logic               rd_q,
    input logic [SESS_AW-1:0] rd_sess_q,
    input logic               cmp_q,
    input logic [SESS_AW-1:0] cmp_sess_q,
    input logic               cmp_free,
    input logic [  DESC_AW:0] free_head,
    input logic [  DESC_AW:0] free_res,
    input logic               rcl_free,
    input logic [        5:0] rcl_free_words,
    input logic               rcl_perr_valid,
    input logic               cmp_bad,

    input logic cmp_pinned,
    input logic cmp_act,

    input logic [          (1<<SESS_AW)-1:0] closed,
    input logic [          (1<<SESS_AW)-1:0] drain,
    input logic [          (1<<SESS_AW)-1:0] follow_q,
    input logic [((DESC_AW+1)<<SESS_AW)-1:0] head_q,
    input logic [((DESC_AW+1)<<SESS_AW)-1:0] drain_end_q,
    input logic [((DESC_AW+1)<<SESS_AW)-1:0] txin_desc_tail
);

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam DESCS = 1 << DESC_AW;

  wire [DESC_AW:0] scan_ahead = scan_res - scan_head;
  wire [DESC_AW:0] free_ahead = free_res - free_head;

  // RING
  a_resolved_within_ring :
  assert property (scan_ahead <= DESCS);
  a_read_only_resolved :
  assert property (rcl_fate_rd |-> scan_head != scan_res);
  a_free_only_resolved :
  assert property (cmp_free |-> free_ahead != 0 && free_ahead <= DESCS);
  a_no_second_read :
  assert property (rcl_fate_rd |-> !(rd_q && rd_sess_q == scan_q) &&
                   !(cmp_q && cmp_sess_q == scan_q));

  // FREE PULSES
  // A descriptor whose fate failed parity is freed without its words.
  a_free_words :
  assert property (rcl_free && !rcl_perr_valid |-> rcl_free_words >= 1 && rcl_free_words <= 32);
  a_perr_frees_descriptor :
  assert property (rcl_perr_valid |-> rcl_free && rcl_free_words == 0);
  a_bad_is_freed :
  assert property (cmp_bad |-> cmp_free);

  // EARLIER INCARNATION
  // After the open the descriptors still drained lie between the head and the drain end, within
  // one ring, and the drain end follows txin's tail by one step at most: back for a rollback of
  // a message begun before the abort, forward for the first reservation.
  for (genvar s = 0; s < (1 << SESS_AW); s++) begin : g_drain
    wire [DESC_AW:0] head = head_q[(DESC_AW+1)*s+:DESC_AW+1];
    wire [DESC_AW:0] drain_end = drain_end_q[(DESC_AW+1)*s+:DESC_AW+1];
    wire [DESC_AW:0] tail = txin_desc_tail[(DESC_AW+1)*s+:DESC_AW+1];
    wire [DESC_AW:0] drain_ahead = drain_end - head;
    wire [DESC_AW:0] tail_step = tail - drain_end;

    a_drain_within_ring :
    assert property (drain[s] && !closed[s] |-> drain_ahead <= DESCS);
    a_follow_one_step :
    assert property (follow_q[s] && !closed[s] |->
                     tail_step == 0 || tail_step == 1 || tail_step == {(DESC_AW + 1) {1'b1}});
  end

  // PINS
  // A descriptor the walker has pinned is neither freed nor reported.
  a_pinned_kept :
  assert property (cmp_pinned |-> !cmp_free && !cmp_bad);
  a_act_unpinned :
  assert property (cmp_act == (cmp_q && !cmp_pinned));

endmodule
