// Assertions bound into sptr_oe_ctl_tmr.
module sptr_oe_ctl_tmr_checker #(
    parameter SESS_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] csr_rto_min,
    input logic [15:0] csr_rto_max,
    input logic [16:0] tmr_tick,

    input logic               tc_valid,
    input logic [SESS_AW-1:0] tc_sess,
    input logic               tc_sample,

    input logic                    tmr_valid,
    input logic [     SESS_AW-1:0] tmr_sess,
    input logic [             3:0] tmr_gen,
    input logic                    tmr_ready,
    input logic                    offer_gone,
    input logic [(1<<SESS_AW)-1:0] taken_q,
    input logic [             3:0] gen_now,

    input logic        rto_hit,
    input logic [ 2:0] rto_op,
    input logic        rto_sample,
    input logic [15:0] rto_read,
    input logic [15:0] rto_new
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_ctl_rec.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // TICKS
  a_tick_step :
  assert property (tmr_tick == $past(tmr_tick) || tmr_tick == $past(tmr_tick) + 17'd1);

  // SAMPLES
  // SRTT and RTTVAR are read two stages before they are written, so two samples of one
  // session must be three cycles apart.
  a_sample_spacing :
  assert property (tc_valid && tc_sample |=> !(tc_valid && tc_sample && tc_sess == $past(
      tc_sess
  )) ##1
                   !(tc_valid && tc_sample && tc_sess == $past(
      tc_sess, 2
  )));

  // OFFER
  // An offer stays until it is taken, or until its session's deadline is rewritten.
  a_offer_held :
  assert property (tmr_valid && !tmr_ready && !offer_gone |=> tmr_valid && $stable(
      tmr_sess
  ) && $stable(
      tmr_gen
  ));
  a_offer_once :
  assert property (tmr_ready |-> !taken_q[tmr_sess]);
  // A taken offer blocks its session until the next deadline write, so it must never carry a
  // generation that a write has already replaced.
  a_offer_current :
  assert property (tmr_valid |-> tmr_gen == gen_now);

  // RTO
  a_rto_sampled_range :
  assert property (rto_hit && rto_sample && !(rto_op inside {CR_TOP_INIT, CR_TOP_BACKOFF}) &&
                   csr_rto_min <= csr_rto_max |-> rto_new >= csr_rto_min && rto_new <= csr_rto_max);
  a_rto_sampled_crossed :
  assert property (rto_hit && rto_sample && !(rto_op inside {CR_TOP_INIT, CR_TOP_BACKOFF}) &&
                   csr_rto_min > csr_rto_max |-> rto_new == csr_rto_max);
  a_rto_doubled :
  assert property (rto_hit && rto_op == CR_TOP_BACKOFF |->
                   rto_new == (({1'b0, rto_read} << 1) > {1'b0, csr_rto_max} ? csr_rto_max :
                   rto_read << 1));
  a_rto_kept :
  assert property (rto_hit && !rto_sample && !(rto_op inside {CR_TOP_INIT, CR_TOP_BACKOFF}) |->
                   rto_new == rto_read);

endmodule
