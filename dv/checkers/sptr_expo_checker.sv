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
    input logic        iss_wr,

    // write buffers and select
    input logic                 acct_drain,
    input logic                 iss_drain,
    input logic                 acct_head_valid,
    input logic                 iss_head_valid,
    input logic                 acct_find_hit,
    input logic                 iss_find_hit,
    input logic [  ACCT_AW-1:0] acct_ram_addr,
    input logic [ISSUER_AW-1:0] iss_ram_addr,
    input logic                 arrival30,
    input logic                 sel_valid,
    input logic                 sel_acct_fwd,
    input logic                 sel_iss_fwd,
    input logic [        127:0] fwd_acct_word,
    input logic [         63:0] fwd_iss_word,
    input logic [        127:0] sel_acct_word,
    input logic [         63:0] sel_iss_word,
    input logic                 sel_acct_bad,
    input logic                 sel_iss_bad,
    input logic [         63:0] sel_notional,
    input logic [  ACCT_AW-1:0] acct_index_j31,
    input logic                 acct_in_range_j31,
    input logic                 side_j31,
    input logic [ISSUER_AW-1:0] iss_index_j31,
    input logic                 iss_in_range_j31,
    input logic [  ACCT_AW-1:0] acct_index_j32,
    input logic                 acct_in_range_j32,
    input logic [ISSUER_AW-1:0] iss_index_j32,
    input logic                 iss_in_range_j32,
    input logic [        127:0] dec_acct_new,
    input logic [         63:0] dec_iss_new,
    input logic                 wr_flip,
    input logic [         63:0] expo_xacc_ra,
    input logic [         63:0] expo_xacc_rb
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CTX_DEPTH = 4;
  localparam int XACC_WAIT_MAX = 8;  // free read slot within 3 cycles, then three stages
  localparam int XACC_BOUND = 6;  // request to done, with the sweep ended
  localparam int ACCT_DEPTH = 1 << ACCT_AW;
  localparam int ISS_DEPTH = 1 << ISSUER_AW;

  // EXPOSURE ARRIVALS
  // An arrival is a job at its read stage or an exposure access entering there.
  logic                arrival;
  logic [EXPO_GAP-2:0] arrival_recent;

  assign arrival = job_stage[J_EXPO_RD] || xacc_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_recent <= '0;
    end else begin
      arrival_recent <= (EXPO_GAP - 1)'({arrival_recent, arrival});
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
  assert property (@(posedge clk) disable iff (!rst_n) !(acct_rd && acct_drain));
  a_iss_port_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(iss_rd && iss_drain));

  // WRITE BUFFERS
  // The occupancy is counted here from the commits and drains, apart from the buffer's own.
  int acct_level;
  int iss_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_level <= 0;
      iss_level  <= 0;
    end else begin
      acct_level <= acct_level + int'(acct_wr) - int'(acct_drain);
      iss_level  <= iss_level + int'(iss_wr) - int'(iss_drain);
    end
  end

  a_acct_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acct_level + int'(acct_wr) - int'(acct_drain) <= EXPO_WBUF_DEPTH);
  a_iss_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   iss_level + int'(iss_wr) - int'(iss_drain) <= EXPO_WBUF_DEPTH);
  a_acct_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) acct_head_valid == (acct_level != 0));
  a_iss_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) iss_head_valid == (iss_level != 0));

  // The sizing rests on reads and commits never coming in two cycles running.
  a_acct_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) acct_rd |=> !acct_rd);
  a_iss_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) iss_rd |=> !iss_rd);
  a_acct_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) acct_wr |=> !acct_wr);
  a_iss_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) iss_wr |=> !iss_wr);
  a_acct_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n) acct_head_valid |-> ##[0:1] acct_drain);
  a_iss_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n) iss_head_valid |-> ##[0:1] iss_drain);

  // NEWEST VALUE
  // A shadow copy of every exposure word, written by the sweep and by every commit or access
  // write, with the parity state each write stored.
  logic [127:0] acct_shadow    [ACCT_DEPTH];
  logic         acct_shadow_bad[ACCT_DEPTH];
  logic [ 63:0] iss_shadow     [ ISS_DEPTH];
  logic         iss_shadow_bad [ ISS_DEPTH];

  always_ff @(posedge clk) begin
    if (rst_n && !expo_sweep_done && acct_ram_en) begin
      acct_shadow[acct_ram_addr]     <= '0;
      acct_shadow_bad[acct_ram_addr] <= 1'b0;
    end
    if (rst_n && !expo_sweep_done && iss_ram_en) begin
      iss_shadow[iss_ram_addr]     <= '0;
      iss_shadow_bad[iss_ram_addr] <= 1'b0;
    end
    if (rst_n && acct_wr) begin
      acct_shadow[acct_index_j32]     <= dec_acct_new;
      acct_shadow_bad[acct_index_j32] <= wr_flip;
    end
    if (rst_n && iss_wr) begin
      iss_shadow[iss_index_j32]     <= dec_iss_new;
      iss_shadow_bad[iss_index_j32] <= wr_flip;
    end
  end

  logic [127:0] acct_used;
  logic [ 63:0] iss_used;

  assign acct_used = sel_acct_fwd ? fwd_acct_word : sel_acct_word;
  assign iss_used  = sel_iss_fwd ? fwd_iss_word : sel_iss_word;

  a_acct_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid && acct_in_range_j31 |-> acct_used == acct_shadow[acct_index_j31] &&
                                                     sel_acct_bad == acct_shadow_bad[acct_index_j31]);
  a_iss_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid && iss_in_range_j31 |-> iss_used == iss_shadow[iss_index_j31] &&
                                                    sel_iss_bad == iss_shadow_bad[iss_index_j31]);
  a_no_bad_out_of_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid |-> (acct_in_range_j31 || !sel_acct_bad) &&
                                 (iss_in_range_j31 || !sel_iss_bad));

  // The same through the select datapath: an order adds its notional to the newest words, and
  // an access read returns them.
  logic side_j32;

  always_ff @(posedge clk) begin
    if (sel_valid) begin
      side_j32 <= side_j31;
    end
  end

  a_order_adds_acct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_stage[J_DECIDE] && acct_in_range_j32 |->
                   (side_j32 ? dec_acct_new == {acct_shadow[acct_index_j32][127:64] + sel_notional,
                                                acct_shadow[acct_index_j32][63:0]}
                             : dec_acct_new == {acct_shadow[acct_index_j32][127:64],
                                                acct_shadow[acct_index_j32][63:0] + sel_notional}));
  a_order_adds_iss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_stage[J_DECIDE] && iss_in_range_j32 |->
                   dec_iss_new == iss_shadow[iss_index_j32] + sel_notional);
  a_xacc_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_xacc_done && csr_xacc_op == XOP_READ |->
                   (csr_xacc_target ? expo_xacc_ra == iss_shadow[iss_index_j32] && expo_xacc_rb == '0
                                    : expo_xacc_ra == acct_shadow[acct_index_j32][63:0] &&
                                      expo_xacc_rb == acct_shadow[acct_index_j32][127:64]));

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

  // The formal bound: done within XACC_BOUND cycles of a pending request once the sweep has
  // ended.
  a_xacc_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_xacc_req && expo_sweep_done && !xacc_done_seen |-> ##[0:XACC_BOUND]
                   expo_xacc_done);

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
  c_xacc_before_job :
  cover property (@(posedge clk) disable iff (!rst_n) xacc_go && job_stage[J_EXPO_RD-EXPO_GAP]);
  c_xacc_after_job :
  cover property (@(posedge clk) disable iff (!rst_n) xacc_go && job_stage[J_EXPO_RD+EXPO_GAP]);
  c_acct_forward :
  cover property (@(posedge clk) disable iff (!rst_n) sel_valid && sel_acct_fwd);
  c_iss_forward :
  cover property (@(posedge clk) disable iff (!rst_n) sel_valid && sel_iss_fwd);
  c_acct_buffer_hit :
  cover property (@(posedge clk) disable iff (!rst_n) arrival30 && acct_find_hit);
  c_iss_buffer_hit :
  cover property (@(posedge clk) disable iff (!rst_n) arrival30 && iss_find_hit);
  c_acct_drain_waits :
  cover property (@(posedge clk) disable iff (!rst_n) acct_head_valid && acct_rd);
  c_two_perr_events :
  cover property (@(posedge clk) disable iff (!rst_n) expo_perr_valid [* 2]);

endmodule
