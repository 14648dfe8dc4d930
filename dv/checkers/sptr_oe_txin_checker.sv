// Assertions bound into sptr_oe_txin.
module sptr_oe_txin_checker #(
    parameter SESS_AW = 4,
    parameter LQ_AW   = 4,
    parameter VRD_AW  = 4,
    parameter PEND_AW = (LQ_AW < 2) ? 2 : LQ_AW,
    parameter NS_W    = 16
) (
    input logic clk,
    input logic rst_n,

    input logic s_app_tvalid,
    input logic s_app_tready,
    input logic s_app_tlast,
    input logic s_vrd_tvalid,
    input logic s_vrd_tready,

    input logic       lq_valid,
    input logic       lq_complete,
    input logic [6:0] lq_remain,
    input logic       lq_pop,
    input logic       vrd_valid,
    input logic       vrd_take,

    input logic txin_sbuf_we,
    input logic sbuf_txin_grant,

    input logic             ready_q,
    input logic [  LQ_AW:0] lq_count,
    input logic             lq_push,
    input logic [ VRD_AW:0] vf_count,
    input logic             vf_push,
    input logic             vf_pop,
    input logic             vrd_discard,
    input logic [     15:0] owed_q,
    input logic [PEND_AW:0] pend_count,
    input logic             word_done,
    input logic             pend_pop,
    input logic             reserve,
    input logic             rollback,
    input logic             in_msg_q,
    input logic [      1:0] spec_ahead_q,
    input logic             spec_launch,

    input logic [     3:0] lq_sess,
    input logic [NS_W-1:0] txin_busy,

    input logic               lq_stale,
    input logic [        3:0] lq_outcome,
    input logic               txin_first,
    input logic [  LQ_AW-1:0] lq_wr_ptr,
    input logic [  LQ_AW-1:0] lq_rd_ptr,
    input logic [SESS_AW-1:0] u_sess,
    input logic [   NS_W-1:0] ctl_not_closed
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam LQ_DEPTH = 1 << LQ_AW;
  localparam VRD_DEPTH = 1 << VRD_AW;
  localparam PEND_DEPTH = 1 << PEND_AW;

  // A message in flight on s_app must be the newest entry, so the queue needs two entries to
  // hold one that can launch while the next arrives.
  initial begin
    assert (LQ_AW >= 1)
    else $error("the launch queue needs at least two entries");
  end

  // PORT READY RULES
  a_app_ready_rule :
  assert property (s_app_tready == (ready_q && lq_count != LQ_DEPTH));
  a_vrd_ready_rule :
  assert property (s_vrd_tready == (ready_q && vf_count != VRD_DEPTH));
  a_ready_after_reset :
  assert property ($rose(rst_n) |-> !s_app_tready && !s_vrd_tready);

  // LAUNCH QUEUE
  a_lq_no_overflow :
  assert property (lq_push |-> lq_count < LQ_DEPTH || lq_pop);
  a_lq_no_underflow :
  assert property (lq_pop |-> lq_count != 0);
  a_pop_complete :
  assert property (lq_pop |-> lq_valid && lq_complete);
  a_lq_valid :
  assert property (lq_valid == (lq_count != 0));
  a_complete_nothing_left :
  assert property (lq_valid && lq_complete |-> lq_remain == 0);
  // While a message is arriving it is the newest entry, so the queue is never empty then.
  a_message_has_entry :
  assert property (in_msg_q |-> lq_count != 0);

  // VERDICT FIFO AND OWED COUNT
  a_vf_no_overflow :
  assert property (vf_push |-> vf_count < VRD_DEPTH || vf_pop);
  a_vf_no_underflow :
  assert property (vf_pop |-> vf_count != 0);
  a_owed_means_empty :
  assert property (owed_q != 0 |-> vf_count == 0);
  a_owed_no_wrap :
  assert property (owed_q != 16'hFFFF);
  a_discard_owed :
  assert property (vrd_discard |-> owed_q != 0 || (vrd_take && !vrd_valid));
  a_take_counts :
  assert property (vrd_take && !vrd_valid && !vrd_discard |=> owed_q == $past(owed_q) + 1);

  // SPECULATIVE FRAMES AHEAD OF THE HEAD
  // The framer holds at most two frames, and every take belongs to a launched message or to
  // one resolved in the same cycle.
  a_spec_ahead_no_overflow :
  assert property (spec_launch && !vrd_take |-> spec_ahead_q < 2);
  a_spec_ahead_no_underflow :
  assert property (vrd_take |-> spec_ahead_q != 0 || spec_launch);

  // PENDING WORDS
  a_pend_no_overflow :
  assert property (word_done |-> pend_count < PEND_DEPTH || pend_pop);
  a_pend_no_underflow :
  assert property (pend_pop |-> pend_count != 0);
  a_write_only_granted :
  assert property (pend_pop == (txin_sbuf_we && sbuf_txin_grant));

  // MESSAGE FRAMING
  a_last_closes :
  assert property (s_app_tvalid && s_app_tready && s_app_tlast |=> !in_msg_q);
  a_beat_opens :
  assert property (s_app_tvalid && s_app_tready && !s_app_tlast |=> in_msg_q);
  a_verdict_kept :
  assert property (vf_push == (s_vrd_tvalid && s_vrd_tready && !vrd_discard));

  // SESSIONS WITH QUEUED MESSAGES
  a_busy_head :
  assert property (lq_valid |-> txin_busy[lq_sess]);
  a_busy_none :
  assert property (lq_count == 0 |-> txin_busy == '0);
  a_busy_bound :
  assert property ($countones(txin_busy) <= lq_count);

  // SESSION SPACE
  a_reserve_or_rollback :
  assert property (!(reserve && rollback));

  // INCARNATIONS
  // Opens are counted per session as rises out of CLOSED, and each entry keeps the count of
  // its first beat. An accepted head that is not stale has seen no open since then.
  int unsigned            opens_q      [    NS_W];
  int unsigned            entry_opens_q[LQ_DEPTH];
  logic        [NS_W-1:0] not_closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_closed_q <= '0;
      foreach (opens_q[i]) opens_q[i] <= 0;
    end else begin
      not_closed_q <= ctl_not_closed;
      foreach (opens_q[i]) if (ctl_not_closed[i] && !not_closed_q[i]) opens_q[i] <= opens_q[i] + 1;
      if (lq_push) entry_opens_q[lq_wr_ptr] <= opens_q[u_sess];
    end
  end

  a_fresh_same_incarnation :
  assert property (lq_valid && lq_outcome == OE_OUT_SENT && !lq_stale |->
                   entry_opens_q[lq_rd_ptr] == opens_q[lq_sess[SESS_AW-1:0]]);
  a_first_not_stale :
  assert property (txin_first |=> !lq_stale);

endmodule
