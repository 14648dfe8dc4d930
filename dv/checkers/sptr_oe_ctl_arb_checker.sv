// Assertions bound into sptr_oe_ctl_arb.
module sptr_oe_ctl_arb_checker #(
    parameter SESS_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic               frm_sent,
    input logic               hold_q,
    input logic               hold_go,
    input logic               sq_valid,
    input logic               cmd_go,
    input logic               tmr_go,
    input logic               prst_go,
    input logic               blocked_hold,
    input logic               blocked_cmd,
    input logic               blocked_tmr,
    input logic               blocked_prst,
    input logic               tmr_valid,
    input logic [SESS_AW-1:0] tmr_sess,
    input logic [        3:0] tmr_gen,
    input logic               tmr_ready
);

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // An event of the session issued in the commit's own cycle, then a segment with its blocked
  // cycle on either side.
  localparam HOLD_WAIT_MAX = 4;
  localparam TMR_WAIT_MAX = 8;  // behind a segment, a commit and their blocked cycles

  // COMMIT HOLD
  a_hold_no_overflow :
  assert property (frm_sent |-> !hold_q || hold_go);
  a_hold_no_underflow :
  assert property (hold_go |-> hold_q);
  a_hold_bounded :
  assert property (hold_q |-> ##[0:HOLD_WAIT_MAX] hold_go);

  // ISSUE
  a_one_issue :
  assert property ($onehot0({sq_valid, hold_go, cmd_go, tmr_go, prst_go}));
  a_blocked_waits :
  assert property (!(hold_go && blocked_hold) && !(cmd_go && blocked_cmd) &&
                   !(tmr_go && blocked_tmr) && !(prst_go && blocked_prst));

  // TIMER OFFER
  // The timer withdraws an offer whose deadline is rewritten, and may show another session's
  // in the next cycle. So the wait is counted per offer, known by its session and generation,
  // and an offer must be taken or withdrawn by TMR_WAIT_MAX cycles after it was first shown.
  logic               tmr_wait_on_q;  // an offer was shown and not taken last cycle
  logic [SESS_AW-1:0] tmr_sess_q;
  logic [        3:0] tmr_gen_q;
  logic [        4:0] tmr_wait_q;  // cycles that offer has been shown
  logic               tmr_same;

  assign tmr_same = tmr_wait_on_q && tmr_valid && tmr_sess == tmr_sess_q && tmr_gen == tmr_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_wait_on_q <= 1'b0;
      tmr_wait_q    <= 5'd0;
    end else begin
      tmr_wait_on_q <= tmr_valid && !tmr_ready;
      tmr_wait_q    <= tmr_same ? tmr_wait_q + 5'd1 : 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    tmr_sess_q <= tmr_sess;
    tmr_gen_q  <= tmr_gen;
  end

  a_tmr_ready_valid :
  assert property (tmr_ready |-> tmr_valid);
  a_tmr_bounded :
  assert property (tmr_same |-> tmr_wait_q <= 5'(TMR_WAIT_MAX));

endmodule
