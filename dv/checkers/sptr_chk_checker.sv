// Assertions on the decision unit, bound to every instance of sptr_chk.
module sptr_chk_checker #(
    parameter int ACCT_AW = 12,
    parameter int GATE_X  = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        chk_sweep_done,
    input logic        rx_job_valid,
    input logic [ 1:0] sched_job_kind,
    input logic        csr_kill_global,
    input logic        csr_inject_bkt,
    input logic        chk_inject_used,
    input logic        date_valid,
    input logic        accr_valid,
    input logic        chk_other_ok,
    input logic        expo_acct_ok,
    input logic        expo_iss_ok,
    input logic        expo_perr,
    input logic        oot_hdl_valid,
    input logic        oot_hdl_perr,
    input logic [13:0] oot_hdl_head,
    input logic        chk_dec_valid,
    input logic        chk_dec_pass,
    input logic [ 4:0] chk_dec_reason,
    input logic [63:0] chk_dec_principal,
    input logic [63:0] chk_dec_accrued,
    input logic [13:0] chk_dec_handle,
    input logic        chk_perr_valid,
    input logic [ 3:0] chk_perr_table,
    input logic [15:0] chk_perr_index,
    input logic        bkt_wr,
    input logic [15:0] bkt_wr_level,
    input logic [15:0] r32_level,
    input logic [15:0] bkt_burst,
    input logic        dec_pass
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_stage.vh"
  `include "sptr_reason.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  // JOB HISTORY
  // Bit k is set when an order job issued k cycles ago, likewise for the kill sampled with
  // it. In Gate-X the job bus also carries report jobs, which are priced and never decided.
  logic               order_job;
  logic [J_DEC_OUT:1] job_history;
  logic [J_DEC_OUT:1] kill_history;
  logic [J_DEC_OUT:1] any_history;

  assign order_job = rx_job_valid && (GATE_X == 0 || sched_job_kind == JOB_ORDER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_history  <= '0;
      kill_history <= '0;
      any_history  <= '0;
    end else begin
      job_history  <= {job_history[J_DEC_OUT-1:1], order_job};
      kill_history <= {kill_history[J_DEC_OUT-1:1], order_job && csr_kill_global};
      any_history  <= {any_history[J_DEC_OUT-1:1], rx_job_valid};
    end
  end

  // The order contexts (job context, early results, j1 to j6 registers) hold one order for
  // up to 8 cycles, which orders always allow. Report jobs never enter them.
  a_orders_apart :
  assert property (@(posedge clk) disable iff (!rst_n) order_job |=> !order_job [* 7]);

  // Decisions leave at a fixed latency, so one per order job and in job order.
  a_decision_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_valid == job_history[J_DEC_OUT]);

  a_date_latency :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid == any_history[J_DATE_OUT]);

  a_accr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accr_valid == any_history[J_ACCR_OUT]);

  a_other_ok_stage :
  assert property (@(posedge clk) disable iff (!rst_n) chk_other_ok |-> job_history[J_DECIDE]);

  a_no_jobs_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_valid |-> chk_sweep_done);

  // DECISION CONTENTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_valid |-> !$isunknown(
      {chk_dec_pass, chk_dec_reason}
  ));

  a_pass_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid |-> chk_dec_pass == (chk_dec_reason == RSN_PASS));

  a_reason_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid |-> chk_dec_reason == RSN_PASS ||
                                     (chk_dec_reason >= RSN_KILL_GLOBAL &&
                                      chk_dec_reason <= RSN_ISSUER_LIMIT) ||
                                     (GATE_X != 0 && chk_dec_reason == RSN_NO_HANDLE));

  a_early_amounts_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid && chk_dec_reason >= RSN_FRAMING &&
                   chk_dec_reason <= RSN_UNSUPPORTED
                   |-> chk_dec_principal == 0 && chk_dec_accrued == 0);

  // The kill is sampled at j0 and outranks every other check.
  a_kill_sampled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid |-> (chk_dec_reason == RSN_KILL_GLOBAL) ==
                                     kill_history[J_DEC_OUT]);

  // PASS MATCHES THE EXPOSURE COMMIT
  // In Gate-X a pass also takes the handle at the head of a non-empty free list.
  logic handle_ok;

  assign handle_ok = GATE_X == 0 || (oot_hdl_valid && !oot_hdl_perr);

  a_pass_is_commit :
  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_valid |-> chk_dec_pass == $past(
      chk_other_ok && expo_acct_ok && expo_iss_ok && !expo_perr && handle_ok
  ));

  a_no_handle_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid && chk_dec_reason == RSN_NO_HANDLE |-> $past(
      chk_other_ok && expo_acct_ok && expo_iss_ok && !expo_perr && !oot_hdl_valid
  ));

  a_handle_parity_reason :
  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_valid && GATE_X != 0 && $past(
      chk_other_ok && expo_acct_ok && expo_iss_ok && !expo_perr && oot_hdl_valid && oot_hdl_perr
  ) |-> chk_dec_reason == RSN_PARITY);

  a_pass_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid && chk_dec_pass && GATE_X != 0 |-> chk_dec_handle == $past(
      oot_hdl_head
  ));

  a_limit_reasons :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_dec_valid && (chk_dec_reason == RSN_ACCOUNT_LIMIT ||
                                     chk_dec_reason == RSN_ISSUER_LIMIT)
                   |-> $past(
      chk_other_ok && !expo_perr
  ));

  // BUCKET
  a_token_on_pass_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bkt_wr && !dec_pass |-> bkt_wr_level == r32_level);

  a_token_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bkt_wr && dec_pass |-> r32_level != 0 &&
                                          bkt_wr_level == r32_level - 1);

  a_level_capped :
  assert property (@(posedge clk) disable iff (!rst_n) bkt_wr |-> r32_level <= bkt_burst);

  a_inject_used :
  assert property (@(posedge clk) disable iff (!rst_n) chk_inject_used |-> $past(
      csr_inject_bkt && bkt_wr
  ));

  a_perr_event :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_perr_valid |-> chk_perr_table == TID_BUCKET &&
                                      (chk_perr_index >> ACCT_AW) == 0);

  a_sweep_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) chk_sweep_done |=> chk_sweep_done);

  // COVER
  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n) chk_dec_valid && chk_dec_pass);
  c_rate :
  cover property (@(posedge clk) disable iff (!rst_n) chk_dec_valid && chk_dec_reason == RSN_RATE);
  c_issuer_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  chk_dec_valid && chk_dec_reason == RSN_ISSUER_LIMIT);
  c_bucket_perr :
  cover property (@(posedge clk) disable iff (!rst_n) chk_perr_valid);
  c_no_handle :
  cover property (@(posedge clk) disable iff (!rst_n)
                  GATE_X != 0 && chk_dec_valid && chk_dec_reason == RSN_NO_HANDLE);

endmodule
