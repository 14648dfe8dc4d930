// Assertions on the exposure unit, bound to every instance of sptr_expo.
module sptr_expo_checker #(
    parameter int ACCT_AW   = 12,
    parameter int ISSUER_AW = 10,
    parameter int GATE_X    = 0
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
    input logic [ 1:0] csr_xacc_target,
    input logic [13:0] csr_xacc_index,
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
    input logic [         63:0] expo_xacc_rb,

    // Gate-X
    input logic        expo_ord_take,
    input logic        expo_ord_commit,
    input logic        oot_hdl_valid,
    input logic        oot_hdl_perr,
    input logic        rpt_arrive,
    input logic        rpt_j31,
    input logic        rpt_j32,
    input logic [63:0] rpt_release,
    input logic        fnet_wr,
    input logic        fnet_drain,
    input logic        fnet_head_valid,
    input logic        fnet_in_range_j31,
    input logic        sel_fnet_fwd,
    input logic [63:0] fwd_fnet_word,
    input logic [63:0] sel_fnet_word,
    input logic        sel_fnet_bad,
    input logic [63:0] dec_fnet_new,
    input logic        expo_rpt_cnt_valid,
    input logic [ 3:0] expo_rpt_cnt_code,
    input logic        expo_rpt_free
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CTX_DEPTH = 4;
  localparam int XACC_WAIT_MAX = GATE_X != 0 ? 42 : 8;  // request to done, busy bound
  localparam int XACC_BOUND = GATE_X != 0 ? 42 : 6;  // pending request to done
  localparam int ACCT_DEPTH = 1 << ACCT_AW;
  localparam int ISS_DEPTH = 1 << ISSUER_AW;

  // EXPOSURE ARRIVALS
  // An arrival is an order at its read stage, an exposure access entering there, or a report
  // at r30.
  logic                arrival;
  logic [EXPO_GAP-2:0] arrival_recent;

  assign arrival = job_stage[J_EXPO_RD] || xacc_go || rpt_arrive;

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

  a_arrival_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({job_stage[J_EXPO_RD], xacc_go, rpt_arrive}));

  // JOB SPACING AND LATENCY
  // Order jobs stay 8 cycles apart in both builds. In Gate-X the pricing pipeline also returns
  // the two jobs of every report, so only an order's j30 is tied to accr_valid.
  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_valid |=> !rx_job_valid [* 7]);

  a_accr_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   GATE_X != 0 ? (!job_stage[J_ACCR_OUT] || accr_valid)
                               : (accr_valid == job_stage[J_ACCR_OUT]));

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
                   (acct_wr || iss_wr || fnet_wr) |-> job_commit || expo_xacc_done || rpt_j32);

  a_fnet_not_by_orders :
  assert property (@(posedge clk) disable iff (!rst_n) fnet_wr |-> !job_stage[J_DECIDE]);

  // An order commits with a handle only in Gate-X, where the handle must be valid and good.
  a_order_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_ord_commit |-> expo_ord_take &&
                                       (GATE_X == 0 || (oot_hdl_valid && !oot_hdl_perr)));
  a_order_commit :
  assert property (@(posedge clk) disable iff (!rst_n) job_commit == expo_ord_commit);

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
  int fnet_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_level <= 0;
      iss_level  <= 0;
      fnet_level <= 0;
    end else begin
      acct_level <= acct_level + int'(acct_wr) - int'(acct_drain);
      iss_level  <= iss_level + int'(iss_wr) - int'(iss_drain);
      fnet_level <= fnet_level + int'(fnet_wr) - int'(fnet_drain);
    end
  end

  a_acct_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acct_level + int'(acct_wr) - int'(acct_drain) <= EXPO_WBUF_DEPTH);
  a_iss_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   iss_level + int'(iss_wr) - int'(iss_drain) <= EXPO_WBUF_DEPTH);
  a_fnet_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fnet_level + int'(fnet_wr) - int'(fnet_drain) <= FNET_WBUF_DEPTH);
  a_acct_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) acct_head_valid == (acct_level != 0));
  a_iss_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) iss_head_valid == (iss_level != 0));
  a_fnet_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) fnet_head_valid == (fnet_level != 0));

  // The sizing rests on reads and commits never coming in two cycles running.
  a_acct_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) acct_rd |=> !acct_rd);
  a_iss_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) iss_rd |=> !iss_rd);
  a_acct_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) acct_wr |=> !acct_wr);
  a_iss_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) iss_wr |=> !iss_wr);
  a_fnet_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fnet_wr |=> !fnet_wr);
  a_acct_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n) acct_head_valid |-> ##[0:1] acct_drain);
  a_iss_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n) iss_head_valid |-> ##[0:1] iss_drain);
  a_fnet_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n) fnet_head_valid |-> ##[0:1] fnet_drain);

  // NEWEST VALUE
  // A shadow copy of every exposure and filled-net word, written by the sweep and by every
  // commit or access write, with the parity state each write stored.
  logic [127:0] acct_shadow     [ACCT_DEPTH];
  logic         acct_shadow_bad [ACCT_DEPTH];
  logic [ 63:0] iss_shadow      [ ISS_DEPTH];
  logic         iss_shadow_bad  [ ISS_DEPTH];
  logic [ 63:0] fnet_shadow     [ACCT_DEPTH];
  logic         fnet_shadow_bad [ACCT_DEPTH];

  always_ff @(posedge clk) begin
    if (rst_n && !expo_sweep_done && acct_ram_en) begin
      acct_shadow[acct_ram_addr]     <= '0;
      acct_shadow_bad[acct_ram_addr] <= 1'b0;
      fnet_shadow[acct_ram_addr]     <= '0;
      fnet_shadow_bad[acct_ram_addr] <= 1'b0;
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
    if (rst_n && fnet_wr) begin
      fnet_shadow[acct_index_j32]     <= dec_fnet_new;
      fnet_shadow_bad[acct_index_j32] <= wr_flip;
    end
  end

  logic [127:0] acct_used;
  logic [ 63:0] iss_used;
  logic [ 63:0] fnet_used;

  assign acct_used = sel_acct_fwd ? fwd_acct_word : sel_acct_word;
  assign iss_used  = sel_iss_fwd ? fwd_iss_word : sel_iss_word;
  assign fnet_used = sel_fnet_fwd ? fwd_fnet_word : sel_fnet_word;

  a_acct_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid && acct_in_range_j31 |-> acct_used == acct_shadow[acct_index_j31] &&
                                                     sel_acct_bad == acct_shadow_bad[acct_index_j31]);
  a_iss_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid && iss_in_range_j31 |-> iss_used == iss_shadow[iss_index_j31] &&
                                                    sel_iss_bad == iss_shadow_bad[iss_index_j31]);
  a_fnet_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid && fnet_in_range_j31 |-> fnet_used == fnet_shadow[acct_index_j31] &&
                                                     sel_fnet_bad == fnet_shadow_bad[acct_index_j31]);
  a_no_bad_out_of_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid |-> (acct_in_range_j31 || !sel_acct_bad) &&
                                 (iss_in_range_j31 || !sel_iss_bad) &&
                                 (fnet_in_range_j31 || !sel_fnet_bad));

  // The same through the select datapath: an order adds its notional to the newest words, a
  // report subtracts its release with saturation at zero, and an access read returns them.
  logic        side_j32;
  logic [63:0] release_j32;

  always_ff @(posedge clk) begin
    if (sel_valid) begin
      side_j32    <= side_j31;
      release_j32 <= rpt_release;
    end
  end

  function automatic logic [63:0] less_release(logic [63:0] value, logic [63:0] amount);
    return amount > value ? 64'd0 : value - amount;
  endfunction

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
  a_report_releases_acct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rpt_j32 && acct_in_range_j32 |->
                   (side_j32 ? dec_acct_new == {less_release(acct_shadow[acct_index_j32][127:64],
                                                             release_j32),
                                                acct_shadow[acct_index_j32][63:0]}
                             : dec_acct_new == {acct_shadow[acct_index_j32][127:64],
                                                less_release(acct_shadow[acct_index_j32][63:0],
                                                             release_j32)}));
  a_report_releases_iss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rpt_j32 && iss_in_range_j32 |->
                   dec_iss_new == less_release(iss_shadow[iss_index_j32], release_j32));
  a_xacc_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_xacc_done && csr_xacc_op == XOP_READ && csr_xacc_target != XTGT_RSV |->
                   (csr_xacc_target == XTGT_ISSUER ?
                        expo_xacc_ra == iss_shadow[iss_index_j32] && expo_xacc_rb == '0 :
                    csr_xacc_target == XTGT_FNET ?
                        expo_xacc_ra == fnet_shadow[acct_index_j32] && expo_xacc_rb == '0 :
                        expo_xacc_ra == acct_shadow[acct_index_j32][63:0] &&
                        expo_xacc_rb == acct_shadow[acct_index_j32][127:64]));

  a_sweep_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) expo_sweep_done |=> expo_sweep_done);

  // REPORTS
  a_report_count :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_j31 |=> expo_rpt_cnt_valid);
  a_report_count_source :
  assert property (@(posedge clk) disable iff (!rst_n) expo_rpt_cnt_valid |-> $past(rpt_j31));
  a_report_count_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_rpt_cnt_valid |-> expo_rpt_cnt_code <= XOUT_OVERFILL ||
                                          expo_rpt_cnt_code == XOUT_UNPRICED ||
                                          expo_rpt_cnt_code == XOUT_EXPO_PARITY);
  a_report_free_source :
  assert property (@(posedge clk) disable iff (!rst_n) expo_rpt_free |-> $past(rpt_j32));
  a_no_report_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) GATE_X == 0 |-> !rpt_arrive && !fnet_wr);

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

  a_xacc_go_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
                   xacc_go |-> csr_xacc_req && expo_sweep_done && !xacc_done_seen);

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

  a_xacc_target_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_xacc_req |-> GATE_X != 0 || !csr_xacc_target[1]);

  // PARITY EVENTS
  a_perr_table :
  assert property (@(posedge clk) disable iff (!rst_n)
                   expo_perr_valid |-> (expo_perr_table == TID_AEXPO &&
                                        (expo_perr_index >> ACCT_AW) == 0) ||
                                       (expo_perr_table == TID_IEXPO &&
                                        (expo_perr_index >> ISSUER_AW) == 0) ||
                                       (GATE_X != 0 && expo_perr_table == TID_RSV) ||
                                       (GATE_X != 0 && expo_perr_table == TID_FNET &&
                                        (expo_perr_index >> ACCT_AW) == 0));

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

// Assertions on the report context and reservation words, bound to every sptr_expo_report.
module sptr_expo_report_checker #(
    parameter int HANDLE_AW = 14
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 sweep_write,
    input logic [HANDLE_AW-1:0] sweep_addr,
    input logic                 sched_rpt_valid,
    input logic [         13:0] sched_rpt_handle,
    input logic [          4:0] ctx_level,
    input logic                 ctx_pop,
    input logic                 rd_valid,
    input logic                 rpt_read,
    input logic                 xacc_go,
    input logic                 ord_write,
    input logic [         13:0] ord_handle,
    input logic                 pick_valid,
    input logic                 pick_access,
    input logic [HANDLE_AW-1:0] pick_key,
    input logic                 pick_close,
    input logic                 pick_bad,
    input logic                 pick_write,
    input logic                 chk_price_ok,
    input logic [         63:0] accr_notional,
    input logic                 pick_fwd,
    input logic [         63:0] pick_stored,
    input logic                 post_valid,
    input logic                 post_access,
    input logic                 post_close,
    input logic                 post_write,
    input logic                 buf_push,
    input logic [HANDLE_AW-1:0] buf_push_key,
    input logic [         64:0] buf_push_word,
    input logic                 buf_drain,
    input logic                 buf_head_valid,
    input logic [         63:0] last_word,
    input logic [         63:0] rpt_release
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CTX_DEPTH = 16;
  localparam int RSV_DEPTH = 1 << HANDLE_AW;

  // REPORT CONTEXT
  // A report's context is pushed at job B and popped at its arrival, 29 cycles later, so a
  // push into a full context would overwrite a live entry.
  a_context_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_rpt_valid |-> ctx_level < CTX_DEPTH || ctx_pop);
  a_context_pop :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pop |-> ctx_level != 0);
  a_context_age :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_rpt_valid |-> ##(R_ARRIVE - 1) ctx_pop);
  a_handle_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_rpt_valid |-> (sched_rpt_handle >> HANDLE_AW) == 0);

  // PORTS AND BUFFER
  // One read a cycle, one write into the buffer a cycle, and the buffer never overflows.
  int level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= 0;
    end else begin
      level <= level + int'(buf_push) - int'(buf_drain);
    end
  end

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(post_write && ord_write));
  // An order takes a free handle, so no report is selecting that handle's reservation when the
  // order writes it. A software commit that opens a free handle breaks this.
  a_order_handle_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(ord_write && pick_valid && !pick_access &&
                     pick_key == ord_handle[HANDLE_AW-1:0]));
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(xacc_go && rpt_read));
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   level + int'(buf_push) - int'(buf_drain) <= RSV_WBUF_DEPTH);
  a_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) buf_head_valid == (level != 0));
  a_no_drain_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && buf_drain));
  a_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n) buf_head_valid |-> ##[0:2] buf_drain);

  // NEWEST VALUE
  // A shadow of every reservation, written by the sweep and by every commit into the buffer.
  logic [63:0] word;

  assign word = pick_fwd ? last_word : pick_stored;

  logic [63:0] shadow     [RSV_DEPTH];
  logic        shadow_bad [RSV_DEPTH];

  always_ff @(posedge clk) begin
    if (rst_n && sweep_write) begin
      shadow[sweep_addr]     <= '0;
      shadow_bad[sweep_addr] <= 1'b0;
    end
    if (rst_n && buf_push) begin
      shadow[buf_push_key]     <= buf_push_word[63:0];
      shadow_bad[buf_push_key] <= ^buf_push_word;
    end
  end

  // A select's result enters the buffer one cycle after the select but is in the forward
  // register from that cycle on, so a select in the push cycle must already see it. An order's
  // write loads the register in its push cycle and is not visible to a select of that cycle.
  logic        push_seen;
  logic [63:0] newest_word;
  logic        newest_bad;

  assign push_seen   = post_write && buf_push_key == pick_key;
  assign newest_word = push_seen ? buf_push_word[63:0] : shadow[pick_key];
  assign newest_bad  = push_seen ? ^buf_push_word : shadow_bad[pick_key];

  a_rsv_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid |-> word == newest_word && pick_bad == newest_bad);

  // RELEASE
  // With a good word the release is R - B when that is not negative, B being 0 for a closing
  // report, and nothing for a partial fill without valid pricing or with a corrupt word.
  logic [63:0] release_expected;

  always_ff @(posedge clk) begin
    if (pick_valid && !pick_access) begin
      if (pick_bad || (!pick_close && !chk_price_ok)) begin
        release_expected <= '0;
      end else if (pick_close) begin
        release_expected <= word;
      end else begin
        release_expected <= word >= accr_notional ? word - accr_notional : 64'd0;
      end
    end
  end

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_valid && !post_access |-> rpt_release == release_expected);

  // A closing report always rewrites its reservation, as zero with good parity.
  a_closed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_valid && !post_access && post_close |-> post_write && last_word == '0 &&
                                                                 !(^buf_push_word));
  a_closed_zero_after :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_valid && !post_access && post_close |=> shadow[$past(
      buf_push_key
  )] == '0);

  // COVER
  c_forward_access_report :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pick_valid && !pick_access && $past(pick_valid && pick_access && pick_write));
  c_order_then_access :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_access && $past(
      ord_write, 2
  ));
  c_two_buffered :
  cover property (@(posedge clk) disable iff (!rst_n) level == RSV_WBUF_DEPTH);

endmodule
