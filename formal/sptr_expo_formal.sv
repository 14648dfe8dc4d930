// Formal harness of the exposure unit at reduced table sizes.
module sptr_expo_formal (
    input logic        clk,
    input logic        rx_job_valid,
    input logic [15:0] rx_job_acct,
    input logic [15:0] rx_job_instr,
    input logic        rx_job_side,
    input logic [ 9:0] ins_issuer,
    input logic [63:0] acc_buy_limit,
    input logic [63:0] acc_sell_limit,
    input logic [63:0] iss_limit,
    input logic [63:0] accr_notional,
    input logic        chk_other_ok,
    input logic        csr_xacc_req,
    input logic [ 1:0] csr_xacc_op,
    input logic [ 1:0] csr_xacc_target,
    input logic [13:0] csr_xacc_index,
    input logic [63:0] csr_xacc_a,
    input logic [63:0] csr_xacc_b,
    input logic        csr_xacc_inject,
    input logic        sched_rpt_valid,
    input logic [13:0] sched_rpt_handle,
    input logic [11:0] sched_rpt_acct,
    input logic        sched_rpt_side,
    input logic [ 9:0] sched_rpt_issuer,
    input logic [ 3:0] sched_rpt_outcome,
    input logic        sched_rpt_close,
    input logic        chk_price_ok,
    input logic        sched_xacc_go,
    input logic        oot_hdl_valid,
    input logic        oot_hdl_perr,
    input logic [13:0] oot_hdl_head,
    input logic [ 1:0] watch_acct,
    input logic [ 1:0] watch_iss,
    input logic [ 1:0] watch_handle
);

  `include "sptr_stage.vh"

  // Gate-X adds reports, the reservations and the filled net; the Gate build ties them off.
`ifdef GATEX
  localparam GATE_X = 1;
`else
  localparam GATE_X = 0;
`endif
`ifdef COVERX
  localparam INSTR_AW = 1;
  localparam ACCT_AW = 1;
  localparam ISSUER_AW = 1;
  localparam HANDLE_AW = 1;
`else
  localparam INSTR_AW = 2;
  localparam ACCT_AW = 2;
  localparam ISSUER_AW = 2;
  localparam HANDLE_AW = 2;
`endif
  localparam JOB_GAP = 8;  // order jobs come from 8-beat orders
  localparam XACC_BOUND = 6;  // request to done in the Gate build, with the sweep ended

  // RESET
  // Reset is asserted in the first cycle only.
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNIT
  logic        expo_sweep_done;
  logic        expo_acct_ok;
  logic        expo_iss_ok;
  logic        expo_perr;
  logic        expo_xacc_done;
  logic [63:0] expo_xacc_ra;
  logic [63:0] expo_xacc_rb;
  logic        expo_xacc_perr;
  logic        expo_perr_valid;
  logic [ 3:0] expo_perr_table;
  logic [15:0] expo_perr_index;
  logic        expo_ord_take;
  logic        expo_ord_commit;
  logic        expo_rpt_cnt_valid;
  logic [ 3:0] expo_rpt_cnt_code;
  logic        expo_rpt_free;
  logic [13:0] expo_rpt_free_handle;
  logic        accr_valid;

  // UNIT DATA
  // The Gate-X covers tie the amounts, limits and injections to constants at the unit's ports.
  // That only removes behaviours, so a cover that is reached is reachable with free data too,
  // and synthesis folds the constants into the 64-bit arithmetic before the solver sees it.
  logic [63:0] unit_notional;
  logic [63:0] unit_buy_limit;
  logic [63:0] unit_sell_limit;
  logic [63:0] unit_iss_limit;
  logic [63:0] unit_xacc_a;
  logic [63:0] unit_xacc_b;
  logic        unit_xacc_inject;
  logic        unit_hdl_perr;

`ifdef COVERX
  assign unit_notional    = 64'd100;
  assign unit_buy_limit   = 64'd1000;
  assign unit_sell_limit  = 64'd1000;
  assign unit_iss_limit   = 64'd1000;
  assign unit_xacc_a      = 64'd7;
  assign unit_xacc_b      = 64'd0;
  assign unit_xacc_inject = 1'b0;
  assign unit_hdl_perr    = 1'b0;
`else
  assign unit_notional    = accr_notional;
  assign unit_buy_limit   = acc_buy_limit;
  assign unit_sell_limit  = acc_sell_limit;
  assign unit_iss_limit   = iss_limit;
  assign unit_xacc_a      = csr_xacc_a;
  assign unit_xacc_b      = csr_xacc_b;
  assign unit_xacc_inject = csr_xacc_inject;
  assign unit_hdl_perr    = oot_hdl_perr;
`endif

  sptr_expo #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X),
      .HANDLE_AW(HANDLE_AW)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .expo_sweep_done     (expo_sweep_done),
      .rx_job_valid        (rx_job_valid),
      .rx_job_acct         (rx_job_acct),
      .rx_job_instr        (rx_job_instr),
      .rx_job_side         (rx_job_side),
      .ins_issuer          (ins_issuer),
      .acc_buy_limit       (unit_buy_limit),
      .acc_sell_limit      (unit_sell_limit),
      .iss_limit           (unit_iss_limit),
      .accr_valid          (accr_valid),
      .accr_notional       (unit_notional),
      .chk_other_ok        (chk_other_ok),
      .expo_acct_ok        (expo_acct_ok),
      .expo_iss_ok         (expo_iss_ok),
      .expo_perr           (expo_perr),
      .csr_xacc_req        (csr_xacc_req),
      .csr_xacc_op         (csr_xacc_op),
      .csr_xacc_target     (csr_xacc_target),
      .csr_xacc_index      (csr_xacc_index),
      .sched_rpt_valid     (sched_rpt_valid),
      .sched_rpt_handle    (sched_rpt_handle),
      .sched_rpt_acct      (sched_rpt_acct),
      .sched_rpt_side      (sched_rpt_side),
      .sched_rpt_issuer    (sched_rpt_issuer),
      .sched_rpt_outcome   (sched_rpt_outcome),
      .sched_rpt_close     (sched_rpt_close),
      .chk_price_ok        (chk_price_ok),
      .oot_hdl_head        (oot_hdl_head),
      .sched_xacc_go       (sched_xacc_go),
      .oot_hdl_valid       (oot_hdl_valid),
      .oot_hdl_perr        (unit_hdl_perr),
      .expo_ord_take       (expo_ord_take),
      .expo_ord_commit     (expo_ord_commit),
      .expo_rpt_cnt_valid  (expo_rpt_cnt_valid),
      .expo_rpt_cnt_code   (expo_rpt_cnt_code),
      .expo_rpt_free       (expo_rpt_free),
      .expo_rpt_free_handle(expo_rpt_free_handle),
      .csr_xacc_a          (unit_xacc_a),
      .csr_xacc_b          (unit_xacc_b),
      .csr_xacc_inject     (unit_xacc_inject),
      .expo_xacc_done      (expo_xacc_done),
      .expo_xacc_ra        (expo_xacc_ra),
      .expo_xacc_rb        (expo_xacc_rb),
      .expo_xacc_perr      (expo_xacc_perr),
      .expo_perr_valid     (expo_perr_valid),
      .expo_perr_table     (expo_perr_table),
      .expo_perr_index     (expo_perr_index)
  );

  // JOB AND REPORT TIMELINES
  // The harness keeps its own stage valids, so accr_valid comes at j30 of an order and at r30
  // and r31 of a report (jobs A and B), as in the core. Bit k of rpt_at is rk, r1 being the
  // cycle of sched_rpt_valid.
  logic [J_DECIDE:1] job_at;
  logic [  R_FREE:2] rpt_at;
  logic [       3:0] since_job;  // cycles since the last order job, saturating

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_at    <= '0;
      rpt_at    <= '0;
      since_job <= 4'd15;
    end else begin
      job_at    <= {job_at[J_DECIDE-1:1], rx_job_valid};
      rpt_at    <= {rpt_at[R_FREE-1:2], sched_rpt_valid};
      since_job <= rx_job_valid ? 4'd1 : (since_job == 4'd15 ? since_job : since_job + 4'd1);
    end
  end

  assign accr_valid = job_at[J_ACCR_OUT] || rpt_at[R_ARRIVE] || rpt_at[R_RSV_SEL];

  // An order issued k cycles ago is at job_at[k], a report at rpt_at[k + 1].
  logic [J_DECIDE-1:1] issued;

  assign issued = job_at[J_DECIDE-1:1] | rpt_at[J_DECIDE:2];

  // EXPOSURE ACCESS BOOKKEEPING
  logic       done_seen;
  logic [4:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n || !csr_xacc_req) begin
      done_seen  <= 1'b0;
      wait_count <= 5'd0;
    end else begin
      if (expo_xacc_done) begin
        done_seen <= 1'b1;
      end
      if (expo_sweep_done && !done_seen && !expo_xacc_done && wait_count != 5'd31) begin
        wait_count <= wait_count + 5'd1;
      end
    end
  end

  // INPUT RULES
  // Orders start after the sweep and are at least 8 cycles apart. The register block holds a
  // legal request with its operands until done and drops it in the next cycle.
  logic        req_q;
  logic        done_q;
  logic [ 1:0] op_q;
  logic [ 1:0] target_q;
  logic [13:0] index_q;
  logic [63:0] a_q;
  logic [63:0] b_q;
  logic        inject_q;
  logic        issue_q;
  logic        xacc_booked;  // Gate-X: the access has arrived and is not done yet

  always_ff @(posedge clk) begin
    req_q    <= csr_xacc_req;
    done_q   <= expo_xacc_done;
    op_q     <= csr_xacc_op;
    target_q <= csr_xacc_target;
    index_q  <= csr_xacc_index;
    a_q      <= csr_xacc_a;
    b_q      <= csr_xacc_b;
    inject_q <= csr_xacc_inject;
    issue_q  <= rst_n && (rx_job_valid || sched_rpt_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || expo_xacc_done) begin
      xacc_booked <= 1'b0;
    end else if (sched_xacc_go) begin
      xacc_booked <= 1'b1;
    end
  end

  // The watched words are any one account, issuer and handle, the same in every cycle.
  logic [1:0] watch_acct_q;
  logic [1:0] watch_iss_q;
  logic [1:0] watch_handle_q;

  always_ff @(posedge clk) begin
    watch_acct_q   <= watch_acct;
    watch_iss_q    <= watch_iss;
    watch_handle_q <= watch_handle;
  end

  always_comb begin
    if (rst_n) begin
      assume (watch_acct == watch_acct_q && watch_iss == watch_iss_q &&
              watch_handle == watch_handle_q);
    end
  end

  // The target's index range: accounts for targets 0 and 3, issuers for 1, handles for 2.
  logic [4:0] target_aw;

  assign target_aw = (csr_xacc_target == 2'd1) ? 5'(ISSUER_AW) :
      ((csr_xacc_target == 2'd2) ? 5'(HANDLE_AW) : 5'(ACCT_AW));

  always_comb begin
    if (!rst_n) begin
      assume (!rx_job_valid && !csr_xacc_req && !sched_rpt_valid && !sched_xacc_go);
    end else begin
      assume (!rx_job_valid || (expo_sweep_done && since_job >= JOB_GAP));
      assume (!csr_xacc_req || (csr_xacc_op != 2'd3 && (csr_xacc_index >> target_aw) == 0 &&
                                (GATE_X != 0 || !csr_xacc_target[1])));
      if (req_q && !done_q) begin
        assume (csr_xacc_req && csr_xacc_op == op_q && csr_xacc_target == target_q &&
                csr_xacc_index == index_q && csr_xacc_a == a_q && csr_xacc_b == b_q &&
                csr_xacc_inject == inject_q);
      end
      if (done_q) begin
        assume (!csr_xacc_req);
      end
      // Order and report jobs reach the exposure stage 29 cycles after their issue, so the
      // spacing of arrivals is a spacing of issues here. An access arrives when the scheduler
      // says, for a held request, once, and never within a cycle of a job's arrival.
      if (GATE_X == 0) begin
        assume (!sched_rpt_valid && !sched_xacc_go);
      end else begin
        assume (!(rx_job_valid && sched_rpt_valid));
        assume (!(issue_q && (rx_job_valid || sched_rpt_valid)));
        assume (!sched_rpt_valid || expo_sweep_done);
        assume ((sched_rpt_handle >> HANDLE_AW) == 0 && (oot_hdl_head >> HANDLE_AW) == 0);
        assume (!sched_xacc_go || (csr_xacc_req && !done_q && !xacc_booked && !done_seen &&
                                   expo_sweep_done &&
                                   !job_at[J_EXPO_RD-1] && !job_at[J_EXPO_RD] &&
                                   !job_at[J_EXPO_RD+1] && !rpt_at[R_RSV_RD] &&
                                   !rpt_at[R_ARRIVE] && !rpt_at[R_ARRIVE+1]));
      end
    end
  end

  // An order takes a handle that was free, so no report of that handle can be selecting its
  // reservation in the order's commit cycle (the open-order rules of the specification).
`ifdef GATEX
  always_comb begin
    if (rst_n) begin
      assume (!(u_dut.job_commit && u_dut.g_gate_x.u_report.pick_valid &&
                !u_dut.g_gate_x.u_report.pick_access &&
                u_dut.g_gate_x.u_report.pick_key == oot_hdl_head[HANDLE_AW-1:0]));
    end
  end
`endif

  // EXPOSURE ARRIVALS
  logic                arrival;
  logic [EXPO_GAP-2:0] arrival_recent;

  assign arrival = job_at[J_EXPO_RD] || u_dut.xacc_go || rpt_at[R_ARRIVE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_recent <= '0;
    end else begin
      arrival_recent <= (EXPO_GAP - 1)'({arrival_recent, arrival});
    end
  end

  // WRITE BUFFER OCCUPANCY
  logic [1:0] acct_level;
  logic [1:0] iss_level;
  logic [1:0] fnet_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acct_level <= 2'd0;
      iss_level  <= 2'd0;
      fnet_level <= 2'd0;
    end else begin
      acct_level <= acct_level + 2'(u_dut.acct_wr) - 2'(u_dut.acct_drain);
      iss_level  <= iss_level + 2'(u_dut.iss_wr) - 2'(u_dut.iss_drain);
      fnet_level <= fnet_level + 2'(u_dut.fnet_wr) - 2'(u_dut.fnet_drain);
    end
  end

  // SHADOW OF THE WATCHED WORDS
  // Written by the sweep and by every commit or access write, with the parity state stored.
  logic [127:0] acct_shadow;
  logic         acct_shadow_bad;
  logic [ 63:0] iss_shadow;
  logic         iss_shadow_bad;
  logic [ 63:0] fnet_shadow;
  logic         fnet_shadow_bad;

  always_ff @(posedge clk) begin
    if (rst_n && !expo_sweep_done && u_dut.acct_ram_en && u_dut.acct_ram_addr == watch_acct) begin
      acct_shadow     <= '0;
      acct_shadow_bad <= 1'b0;
      fnet_shadow     <= '0;
      fnet_shadow_bad <= 1'b0;
    end
    if (rst_n && !expo_sweep_done && u_dut.iss_ram_en && u_dut.iss_ram_addr == watch_iss) begin
      iss_shadow     <= '0;
      iss_shadow_bad <= 1'b0;
    end
    if (rst_n && u_dut.acct_wr && u_dut.acct_index_j32 == watch_acct) begin
      acct_shadow     <= u_dut.dec_acct_new;
      acct_shadow_bad <= u_dut.wr_flip;
    end
    if (rst_n && u_dut.iss_wr && u_dut.iss_index_j32 == watch_iss) begin
      iss_shadow     <= u_dut.dec_iss_new;
      iss_shadow_bad <= u_dut.wr_flip;
    end
    if (rst_n && u_dut.fnet_wr && u_dut.acct_index_j32 == watch_acct) begin
      fnet_shadow     <= u_dut.dec_fnet_new;
      fnet_shadow_bad <= u_dut.wr_flip;
    end
  end

  logic acct_watched;
  logic iss_watched;
  logic fnet_watched;

  assign acct_watched = u_dut.sel_valid && u_dut.acct_in_range_j31 &&
                        u_dut.acct_index_j31 == watch_acct;
  assign iss_watched = u_dut.sel_valid && u_dut.iss_in_range_j31 &&
                       u_dut.iss_index_j31 == watch_iss;
  assign fnet_watched = u_dut.sel_valid && u_dut.fnet_in_range_j31 &&
                        u_dut.acct_index_j31 == watch_acct;

  // Which kind of arrival a select serves, for the covers.
  logic              sel_of_order;
  logic              sel_of_report;

  assign sel_of_order  = job_at[J_EXPO_SEL];
  assign sel_of_report = rpt_at[R_SEL];

  // Which kind of arrival made the account commit of the last cycle.
  logic order_commit_q;
  logic report_commit_q;

  always_ff @(posedge clk) begin
    order_commit_q  <= rst_n && u_dut.job_commit;
    report_commit_q <= rst_n && u_dut.rpt_j32 && u_dut.acct_wr;
  end

`ifdef GATEX
  // RESERVATIONS
  // The shadow of the watched handle is written by the sweep and by every commit into the
  // reservation buffer. A select sees the commit of its own cycle, which is the access one
  // read ahead of it.
  logic [63:0] rsv_shadow;
  logic        rsv_shadow_bad;
  logic [ 1:0] rsv_level;
  logic [63:0] rsv_used;
  logic [64:0] rsv_due;
  logic        rsv_watched;

  always_ff @(posedge clk) begin
    if (rst_n && u_dut.g_gate_x.u_report.sweep_write &&
        u_dut.g_gate_x.u_report.sweep_addr == watch_handle) begin
      rsv_shadow     <= '0;
      rsv_shadow_bad <= 1'b0;
    end
    if (rst_n && u_dut.g_gate_x.u_report.buf_push &&
        u_dut.g_gate_x.u_report.buf_push_key == watch_handle) begin
      rsv_shadow     <= u_dut.g_gate_x.u_report.buf_push_word[63:0];
      rsv_shadow_bad <= ^u_dut.g_gate_x.u_report.buf_push_word;
    end
    if (!rst_n) begin
      rsv_level <= 2'd0;
    end else begin
      rsv_level <= rsv_level + 2'(u_dut.g_gate_x.u_report.buf_push) -
          2'(u_dut.g_gate_x.u_report.buf_drain);
    end
  end

  assign rsv_used = u_dut.g_gate_x.u_report.u_rsv.word;
  assign rsv_due = (u_dut.g_gate_x.u_report.buf_push &&
                    u_dut.g_gate_x.u_report.buf_push_key == watch_handle) ?
      {^u_dut.g_gate_x.u_report.buf_push_word, u_dut.g_gate_x.u_report.buf_push_word[63:0]} :
      {rsv_shadow_bad, rsv_shadow};
  assign rsv_watched = u_dut.g_gate_x.u_report.pick_valid &&
                       u_dut.g_gate_x.u_report.pick_key == watch_handle;
`endif

  // PROPERTIES
  // The newest tasks assume the control properties, which the prove tasks prove for every
  // reachable state, and prove the newest-value properties with the lemmas they need.
`ifdef NEWEST
`define CONTROL assume
`else
`define CONTROL assert
`endif

  always_comb begin
    if (rst_n) begin
      // The cover task leaves out the properties, which the prove tasks hold, so that the
      // shadows and levels they read are not built.
`ifndef COVERX
      // no two arrivals closer than EXPO_GAP
      ap_arrival_gap : `CONTROL (!(arrival && (|arrival_recent)));

      // a read and a buffer drain never meet on one RAM port
      ap_acct_port : `CONTROL (!(u_dut.acct_rd && u_dut.acct_drain));
      ap_iss_port : `CONTROL (!(u_dut.iss_rd && u_dut.iss_drain));

      // the write buffers never overflow
      ap_acct_wbuf_room : `CONTROL (acct_level + 2'(u_dut.acct_wr) - 2'(u_dut.acct_drain) <=
          2'(EXPO_WBUF_DEPTH));
      ap_iss_wbuf_room : `CONTROL (iss_level + 2'(u_dut.iss_wr) - 2'(u_dut.iss_drain) <=
          2'(EXPO_WBUF_DEPTH));
      ap_acct_wbuf_level : `CONTROL (u_dut.acct_head_valid == (acct_level != 2'd0));
      ap_iss_wbuf_level : `CONTROL (u_dut.iss_head_valid == (iss_level != 2'd0));

      // commit only on pass
      ap_commit_on_pass : `CONTROL (!u_dut.job_commit ||
          (job_at[J_DECIDE] && chk_other_ok && expo_acct_ok && expo_iss_ok && !expo_perr));
      ap_no_write_on_fail : `CONTROL (!(job_at[J_DECIDE] &&
          !(chk_other_ok && expo_acct_ok && expo_iss_ok && !expo_perr)) ||
          (!u_dut.acct_wr && !u_dut.iss_wr));
      ap_write_source : `CONTROL (!(u_dut.acct_wr || u_dut.iss_wr || u_dut.fnet_wr) ||
          u_dut.job_commit || expo_xacc_done || u_dut.rpt_j32);
      ap_sweep_writes_only : `CONTROL (expo_sweep_done ||
          ((!u_dut.acct_ram_en || u_dut.acct_ram_we) && (!u_dut.iss_ram_en || u_dut.iss_ram_we)));

      // one done per request, within the bound of the Gate build
      ap_done_once : `CONTROL (!expo_xacc_done || (csr_xacc_req && !done_seen));
`ifndef GATEX
      ap_done_bound : `CONTROL (wait_count <= XACC_BOUND);
`endif

      // the harness timelines are the unit's own
      ap_stage_match : `CONTROL (job_at == u_dut.job_stage);
`ifdef GATEX
      ap_report_match : `CONTROL (u_dut.g_gate_x.u_report.rpt_stage == rpt_at[R_ARRIVE:2] &&
          u_dut.rpt_j30 == rpt_at[R_RSV_SEL] && u_dut.rpt_j31 == rpt_at[R_SEL] &&
          u_dut.rpt_j32 == rpt_at[R_COMMIT]);
`else
      ap_report_match : `CONTROL (!u_dut.rpt_arrive && !u_dut.rpt_j31);
`endif

`ifdef GATEX
      // Gate-X: the filled-net and reservation buffers, their ports and the report context
      ap_fnet_port : `CONTROL (!(u_dut.g_gate_x.fnet_rd && u_dut.fnet_drain));
      ap_fnet_wbuf_room : `CONTROL (fnet_level + 2'(u_dut.fnet_wr) - 2'(u_dut.fnet_drain) <=
          2'(FNET_WBUF_DEPTH));
      ap_fnet_wbuf_level : `CONTROL (u_dut.fnet_head_valid == (fnet_level != 2'd0));
      ap_rsv_one_push : `CONTROL (!(u_dut.g_gate_x.u_report.post_write &&
          u_dut.g_gate_x.u_report.ord_write));
      ap_rsv_port : `CONTROL (!(u_dut.g_gate_x.u_report.rd_valid &&
          u_dut.g_gate_x.u_report.buf_drain));
      ap_rsv_wbuf_room : `CONTROL (rsv_level + 2'(u_dut.g_gate_x.u_report.buf_push) -
          2'(u_dut.g_gate_x.u_report.buf_drain) <= 2'(RSV_WBUF_DEPTH));
      ap_rsv_wbuf_level : `CONTROL (u_dut.g_gate_x.u_report.buf_head_valid == (rsv_level != 2'd0) &&
          u_dut.g_gate_x.u_report.u_rsv_wbuf.level == rsv_level);
      // lemma: an access in flight is the one the harness booked, for a held request
      ap_access_match : `CONTROL (xacc_booked == (u_dut.xacc_stage30 || u_dut.xacc_stage31 ||
          u_dut.xacc_stage32) && !(u_dut.xacc_stage30 && u_dut.xacc_stage31) &&
          !(u_dut.xacc_stage30 && u_dut.xacc_stage32) &&
          !(u_dut.xacc_stage31 && u_dut.xacc_stage32) &&
          (!xacc_booked || (csr_xacc_req && !done_seen)));
      // lemma: order and report issues, as seen in the harness timelines, keep their spacing
      ap_issue_spacing : `CONTROL (!(|(issued[J_DECIDE-1:2] & issued[J_DECIDE-2:1])) &&
          !(|(job_at[J_DECIDE-1:1] & rpt_at[J_DECIDE:2])));
      ap_context_room : `CONTROL (!sched_rpt_valid || u_dut.g_gate_x.u_report.ctx_level < 5'd16 ||
          u_dut.g_gate_x.u_report.ctx_pop);
      // the context queue holds one entry for each report between r2 and r30, which are
      // never in adjacent stages
      ap_context_level : `CONTROL (u_dut.g_gate_x.u_report.ctx_level ==
          5'($countones(u_dut.g_gate_x.u_report.rpt_stage)));
      ap_report_spacing : `CONTROL (!(|(u_dut.g_gate_x.u_report.rpt_stage[R_ARRIVE:3] &
          u_dut.g_gate_x.u_report.rpt_stage[R_ARRIVE-1:2])));
      ap_order_commit : `CONTROL (!expo_ord_commit || (expo_ord_take && oot_hdl_valid &&
          !oot_hdl_perr));
`endif

`ifdef NEWEST
`ifndef RSV
      // a select uses the last value written for its key, with its parity state; for an
      // order and a report of one account this is their arrival order
      ap_acct_newest : assert (!acct_watched ||
          (u_dut.u_sel.acct_word == acct_shadow && u_dut.sel_acct_bad == acct_shadow_bad));
      ap_iss_newest : assert (!iss_watched ||
          (u_dut.u_sel.iss_word == iss_shadow && u_dut.sel_iss_bad == iss_shadow_bad));

      // lemmas: the buffer, or else the RAM, holds the last value written
      ap_acct_buffer_holds : assert (!(u_dut.acct_head_valid && u_dut.acct_head_key == watch_acct)
          || u_dut.acct_head_word == {(^acct_shadow) ^ acct_shadow_bad, acct_shadow});
      ap_iss_buffer_holds : assert (!(u_dut.iss_head_valid && u_dut.iss_head_key == watch_iss)
          || u_dut.iss_head_word == {(^iss_shadow) ^ iss_shadow_bad, iss_shadow});
      ap_acct_ram_holds : assert (!expo_sweep_done ||
          (u_dut.acct_head_valid && u_dut.acct_head_key == watch_acct) ||
          u_dut.u_acct_ram.g_flops.mem[watch_acct] == {(^acct_shadow) ^ acct_shadow_bad, acct_shadow});
      ap_iss_ram_holds : assert (!expo_sweep_done ||
          (u_dut.iss_head_valid && u_dut.iss_head_key == watch_iss) ||
          u_dut.u_iss_ram.g_flops.mem[watch_iss] == {(^iss_shadow) ^ iss_shadow_bad, iss_shadow});
`ifdef GATEX
      ap_fnet_newest : assert (!fnet_watched ||
          (u_dut.u_sel.fnet_word == fnet_shadow && u_dut.sel_fnet_bad == fnet_shadow_bad));

      ap_fnet_buffer_holds : assert (!(u_dut.fnet_head_valid &&
          u_dut.g_gate_x.fnet_head_key == watch_acct) ||
          u_dut.g_gate_x.fnet_head_word == {(^fnet_shadow) ^ fnet_shadow_bad, fnet_shadow});
      ap_fnet_ram_holds : assert (!expo_sweep_done ||
          (u_dut.fnet_head_valid && u_dut.g_gate_x.fnet_head_key == watch_acct) ||
          u_dut.g_gate_x.u_fnet_ram.g_flops.mem[watch_acct] ==
          {(^fnet_shadow) ^ fnet_shadow_bad, fnet_shadow});
`endif
`else
      ap_rsv_newest : assert (!rsv_watched ||
          ({u_dut.g_gate_x.u_report.pick_bad, rsv_used} == rsv_due));
      // the newest buffered entry of the watched handle, else the RAM, holds the reservation,
      // and so does the forward register while it names that handle, bar the commit of its
      // own cycle
      ap_rsv_tail_holds : assert (!(u_dut.g_gate_x.u_report.u_rsv_wbuf.level == 2'd2 &&
          u_dut.g_gate_x.u_report.u_rsv_wbuf.entry_key[1] == watch_handle) ||
          u_dut.g_gate_x.u_report.u_rsv_wbuf.entry_data[1] == {rsv_shadow_bad ^ (^rsv_shadow),
                                                                rsv_shadow});
      ap_rsv_head_holds : assert (!(u_dut.g_gate_x.u_report.buf_head_valid &&
          u_dut.g_gate_x.u_report.buf_head_key == watch_handle &&
          !(u_dut.g_gate_x.u_report.u_rsv_wbuf.level == 2'd2 &&
            u_dut.g_gate_x.u_report.u_rsv_wbuf.entry_key[1] == watch_handle)) ||
          u_dut.g_gate_x.u_report.buf_head_word == {rsv_shadow_bad ^ (^rsv_shadow), rsv_shadow});
      ap_rsv_ram_holds : assert (!expo_sweep_done ||
          (u_dut.g_gate_x.u_report.buf_head_valid &&
           u_dut.g_gate_x.u_report.buf_head_key == watch_handle) ||
          (u_dut.g_gate_x.u_report.u_rsv_wbuf.level == 2'd2 &&
           u_dut.g_gate_x.u_report.u_rsv_wbuf.entry_key[1] == watch_handle) ||
          u_dut.g_gate_x.u_report.u_rsv_ram.g_flops.mem[watch_handle] ==
          {rsv_shadow_bad ^ (^rsv_shadow), rsv_shadow});
      ap_rsv_last_holds : assert (!(u_dut.g_gate_x.u_report.last_valid &&
          u_dut.g_gate_x.u_report.last_key == watch_handle) ||
          (u_dut.g_gate_x.u_report.post_write && u_dut.g_gate_x.u_report.post_key == watch_handle) ||
          (u_dut.g_gate_x.u_report.last_word == rsv_shadow &&
           u_dut.g_gate_x.u_report.last_flip == rsv_shadow_bad));
`endif
`endif
`endif

      // reachability
      cp_commit : cover (u_dut.job_commit);
      cp_access_write : cover (u_dut.xacc_write);
      cp_access_before_job : cover (u_dut.xacc_go && job_at[J_EXPO_RD - EXPO_GAP]);
      cp_access_after_job : cover (u_dut.xacc_go && job_at[J_EXPO_RD + EXPO_GAP]);
      cp_acct_forward : cover (acct_watched && u_dut.sel_acct_fwd);
      cp_acct_buffer_hit : cover (u_dut.arrival30 && u_dut.acct_find_hit);
      cp_drain_waits : cover (u_dut.acct_head_valid && u_dut.acct_rd);
`ifndef GATEX
      cp_longest_wait : cover (wait_count == XACC_BOUND);
`endif
`ifdef GATEX
      // a report selects an account word that an order committed two cycles before
      cp_order_then_report : cover (acct_watched && sel_of_report && u_dut.sel_acct_fwd &&
          order_commit_q);
      cp_report_then_order : cover (acct_watched && sel_of_order && u_dut.sel_acct_fwd &&
          report_commit_q);
      cp_rsv_forward : cover (rsv_watched && u_dut.g_gate_x.u_report.pick_fwd);
      cp_rsv_release : cover (u_dut.rpt_j31 && u_dut.rpt_release != 64'd0);
`endif
    end
  end

endmodule
