// Assertions on the exposure unit, bound to every instance of sptr_expo.
module sptr_expo_checker #(
    parameter int ACCT_AW   = 12,
    parameter int ISSUER_AW = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic        expo_sweep_done,
    input logic        rx_job_valid,
    input logic        accr_valid,
    input logic        chk_other_ok,
    input logic        expo_acct_ok,
    input logic        expo_iss_ok,
    input logic        expo_perr,
    input logic        csr_xacc_req,
    input logic [ 1:0] csr_xacc_op,
    input logic        csr_xacc_target,
    input logic [11:0] csr_xacc_index,
    input logic [63:0] csr_xacc_a,
    input logic [63:0] csr_xacc_b,
    input logic        csr_xacc_inject,
    input logic        expo_xacc_done,
    input logic        expo_perr_valid,
    input logic [ 3:0] expo_perr_table,
    input logic [15:0] expo_perr_index,
    input logic [32:1] job_stage,
    input logic        xacc_go,
    input logic        job_commit,
    input logic        acct_ram_en,
    input logic        acct_ram_we,
    input logic        iss_ram_en,
    input logic        iss_ram_we,
    input logic        acct_rd,
    input logic        iss_rd,
    input logic        acct_wr,
    input logic        iss_wr
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CTX_DEPTH = 4;
  localparam int XACC_WAIT_MAX = 16;  // free read slot within 8 cycles, then three stages

  // EXPOSURE ARRIVALS
  // An arrival is a job at its read stage or an exposure access entering there.
  logic                arrival;
  logic [EXPO_GAP-2:0] arrival_recent;

  assign arrival = job_stage[J_EXPO_RD] || xacc_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_recent <= '0;
    end else begin
      arrival_recent <= {arrival_recent[EXPO_GAP-3:0], arrival};
    end
  end

  a_arrival_gap :
  assert property (@(posedge clk) disable iff (!rst_n) arrival |=> !arrival [* (EXPO_GAP - 1)]);

  // The same rule as one clocked expression, the form the formal run takes.
  a_arrival_gap_flat :
  assert property (@(posedge clk) disable iff (!rst_n) !(arrival && (|arrival_recent)));

  // JOB SPACING AND LATENCY
  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_valid |=> !rx_job_valid [* 7]);

  a_accr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accr_valid == job_stage[J_ACCR_OUT]);

  a_other_ok_stage :
  assert property (@(posedge clk) disable iff (!rst_n) chk_other_ok |-> job_stage[J_DECIDE]);

  a_context_depth :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      job_stage[J_EXPO_RD:1]
  ) <= CTX_DEPTH);

  a_no_jobs_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_valid |-> expo_sweep_done);

  // COMMIT ONLY ON PASS
  a_commit_on_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_commit |-> job_stage[J_DECIDE] && chk_other_ok && expo_acct_ok &&
                                  expo_iss_ok && !expo_perr);

  a_commit_pass_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_stage[J_DECIDE] && !(chk_other_ok && expo_acct_ok && expo_iss_ok &&
                                            !expo_perr) |-> !acct_wr && !iss_wr);

  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (acct_wr || iss_wr) |-> job_commit || expo_xacc_done);

  a_sweep_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !expo_sweep_done |-> (!acct_ram_en || acct_ram_we) &&
                                        (!iss_ram_en || iss_ram_we));

  // one use of each exposure RAM port a cycle
  a_acct_port_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(acct_rd && acct_wr));
  a_iss_port_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(iss_rd && iss_wr));

  a_sweep_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) expo_sweep_done |=> expo_sweep_done);

  // EXPOSURE ACCESS
  logic xacc_done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xacc_done_seen <= 1'b0;
    end else if (!csr_xacc_req) begin
      xacc_done_seen <= 1'b0;
    end else if (expo_xacc_done) begin
      xacc_done_seen <= 1'b1;
    end
  end

  a_xacc_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_xacc_done |-> csr_xacc_req && !xacc_done_seen);

  a_xacc_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) xacc_go |-> ##3 expo_xacc_done);

  a_xacc_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) expo_xacc_done |-> $past(xacc_go, 3));

  a_xacc_progress :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      csr_xacc_req
  ) && expo_sweep_done |-> ##[0:XACC_WAIT_MAX] expo_xacc_done);

  // The formal bound: done within 10 cycles of a pending request once the sweep has ended.
  a_xacc_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_xacc_req && expo_sweep_done && !xacc_done_seen |-> ##[0:10] expo_xacc_done);

  a_xacc_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_xacc_req && !expo_xacc_done && !xacc_done_seen
                   |=> csr_xacc_req && $stable(
      csr_xacc_op
  ) && $stable(
      csr_xacc_target
  ) && $stable(
      csr_xacc_index
  ) && $stable(
      csr_xacc_a
  ) && $stable(
      csr_xacc_b
  ) && $stable(
      csr_xacc_inject
  ));

  // PARITY EVENTS
  a_perr_table :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_perr_valid |-> (expo_perr_table == TID_AEXPO &&
                                        (expo_perr_index >> ACCT_AW) == 0) ||
                                       (expo_perr_table == TID_IEXPO &&
                                        (expo_perr_index >> ISSUER_AW) == 0));

  // COVER
  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) job_commit);
  c_xacc_beside_job :
  cover property (@(posedge clk) disable iff (!rst_n) xacc_go && job_stage[J_EXPO_RD-EXPO_GAP]);
  c_two_perr_events :
  cover property (@(posedge clk) disable iff (!rst_n) expo_perr_valid [* 2]);

endmodule
