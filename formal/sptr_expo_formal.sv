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
    input logic        csr_xacc_target,
    input logic [11:0] csr_xacc_index,
    input logic [63:0] csr_xacc_a,
    input logic [63:0] csr_xacc_b,
    input logic        csr_xacc_inject,
    input logic [ 1:0] watch_acct,
    input logic [ 1:0] watch_iss
);

  `include "sptr_stage.vh"

  localparam INSTR_AW = 2;
  localparam ACCT_AW = 2;
  localparam ISSUER_AW = 2;
  localparam JOB_GAP = 8;  // jobs come from 8-beat orders
  localparam XACC_BOUND = 6;  // request to done, with the sweep ended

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
  logic        accr_valid;

  sptr_expo #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .expo_sweep_done(expo_sweep_done),
      .rx_job_valid   (rx_job_valid),
      .rx_job_acct    (rx_job_acct),
      .rx_job_instr   (rx_job_instr),
      .rx_job_side    (rx_job_side),
      .ins_issuer     (ins_issuer),
      .acc_buy_limit  (acc_buy_limit),
      .acc_sell_limit (acc_sell_limit),
      .iss_limit      (iss_limit),
      .accr_valid     (accr_valid),
      .accr_notional  (accr_notional),
      .chk_other_ok   (chk_other_ok),
      .expo_acct_ok   (expo_acct_ok),
      .expo_iss_ok    (expo_iss_ok),
      .expo_perr      (expo_perr),
      .csr_xacc_req   (csr_xacc_req),
      .csr_xacc_op    (csr_xacc_op),
      .csr_xacc_target(csr_xacc_target),
      .csr_xacc_index (csr_xacc_index),
      .csr_xacc_a     (csr_xacc_a),
      .csr_xacc_b     (csr_xacc_b),
      .csr_xacc_inject(csr_xacc_inject),
      .expo_xacc_done (expo_xacc_done),
      .expo_xacc_ra   (expo_xacc_ra),
      .expo_xacc_rb   (expo_xacc_rb),
      .expo_xacc_perr (expo_xacc_perr),
      .expo_perr_valid(expo_perr_valid),
      .expo_perr_table(expo_perr_table),
      .expo_perr_index(expo_perr_index)
  );

  // JOB TIMELINE
  // The harness keeps its own stage valids, so accr_valid comes at j30 as in the core.
  logic [J_DECIDE:1] job_at;
  logic [       3:0] since_job;  // cycles since the last job, saturating

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_at    <= '0;
      since_job <= 4'd15;
    end else begin
      job_at    <= {job_at[J_DECIDE-1:1], rx_job_valid};
      since_job <= rx_job_valid ? 4'd1 : (since_job == 4'd15 ? since_job : since_job + 4'd1);
    end
  end

  assign accr_valid = job_at[J_ACCR_OUT];

  // INPUT RULES
  // Jobs start after the sweep and are at least 8 cycles apart. The register block holds a
  // legal request with its operands until done and drops it in the next cycle.
  logic req_q;
  logic done_q;
  logic [1:0] op_q;
  logic target_q;
  logic [11:0] index_q;
  logic [63:0] a_q;
  logic [63:0] b_q;
  logic inject_q;

  always_ff @(posedge clk) begin
    req_q    <= csr_xacc_req;
    done_q   <= expo_xacc_done;
    op_q     <= csr_xacc_op;
    target_q <= csr_xacc_target;
    index_q  <= csr_xacc_index;
    a_q      <= csr_xacc_a;
    b_q      <= csr_xacc_b;
    inject_q <= csr_xacc_inject;
  end

  // The watched words are any one account and any one issuer, the same in every cycle.
  logic [1:0] watch_acct_q;
  logic [1:0] watch_iss_q;

  always_ff @(posedge clk) begin
    watch_acct_q <= watch_acct;
    watch_iss_q  <= watch_iss;
  end

  always_comb begin
    if (rst_n) begin
      assume (watch_acct == watch_acct_q && watch_iss == watch_iss_q);
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!rx_job_valid && !csr_xacc_req);
    end else begin
      assume (!rx_job_valid || (expo_sweep_done && since_job >= JOB_GAP));
      assume (!csr_xacc_req || (csr_xacc_op != 2'd3 &&
          (csr_xacc_index >> (csr_xacc_target ? ISSUER_AW : ACCT_AW)) == 0));
      if (req_q && !done_q) begin
        assume (csr_xacc_req && csr_xacc_op == op_q && csr_xacc_target == target_q &&
                csr_xacc_index == index_q && csr_xacc_a == a_q && csr_xacc_b == b_q &&
                csr_xacc_inject == inject_q);
      end
      if (done_q) begin
        assume (!csr_xacc_req);
      end
    end
  end

  // EXPOSURE ARRIVALS
  logic arrival;
  logic [EXPO_GAP-2:0] arrival_recent;

  assign arrival = job_at[J_EXPO_RD] || u_dut.xacc_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_recent <= '0;
    end else begin
      arrival_recent <= (EXPO_GAP - 1)'({arrival_recent, arrival});
    end
  end

  // EXPOSURE ACCESS BOOKKEEPING
  logic done_seen;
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

  // WRITE BUFFER OCCUPANCY
  logic [1:0] acct_level;
  logic [1:0] iss_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acct_level <= 2'd0;
      iss_level  <= 2'd0;
    end else begin
      acct_level <= acct_level + 2'(u_dut.acct_wr) - 2'(u_dut.acct_drain);
      iss_level  <= iss_level + 2'(u_dut.iss_wr) - 2'(u_dut.iss_drain);
    end
  end

  // SHADOW OF THE WATCHED WORDS
  // Written by the sweep and by every commit or access write, with the parity state stored.
  logic [127:0] acct_shadow;
  logic         acct_shadow_bad;
  logic [ 63:0] iss_shadow;
  logic         iss_shadow_bad;

  always_ff @(posedge clk) begin
    if (rst_n && !expo_sweep_done && u_dut.acct_ram_en && u_dut.acct_ram_addr == watch_acct) begin
      acct_shadow     <= '0;
      acct_shadow_bad <= 1'b0;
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
  end

  logic acct_watched;
  logic iss_watched;

  assign acct_watched = u_dut.sel_valid && u_dut.acct_in_range_j31 &&
                        u_dut.acct_index_j31 == watch_acct;
  assign iss_watched = u_dut.sel_valid && u_dut.iss_in_range_j31 &&
                       u_dut.iss_index_j31 == watch_iss;

  // PROPERTIES
  // Task newest assumes the control properties, which task prove proves for every reachable
  // state, and proves the newest-value properties with the lemmas they need.
`ifdef NEWEST
`define CONTROL assume
`else
`define CONTROL assert
`endif

  always_comb begin
    if (rst_n) begin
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
      ap_write_source : `CONTROL (!(u_dut.acct_wr || u_dut.iss_wr) ||
          u_dut.job_commit || expo_xacc_done);
      ap_sweep_writes_only : `CONTROL (expo_sweep_done ||
          ((!u_dut.acct_ram_en || u_dut.acct_ram_we) && (!u_dut.iss_ram_en || u_dut.iss_ram_we)));

      // one done per request, within the bound
      ap_done_once : `CONTROL (!expo_xacc_done || (csr_xacc_req && !done_seen));
      ap_done_bound : `CONTROL (wait_count <= XACC_BOUND);

      // the harness timeline is the unit's own
      ap_stage_match : `CONTROL (job_at == u_dut.job_stage);

`ifdef NEWEST
      // a select uses the last value written for its key, with its parity state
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
`endif

      // reachability
      cp_commit : cover (u_dut.job_commit);
      cp_access_write : cover (u_dut.xacc_write);
      cp_access_before_job : cover (u_dut.xacc_go && job_at[J_EXPO_RD - EXPO_GAP]);
      cp_access_after_job : cover (u_dut.xacc_go && job_at[J_EXPO_RD + EXPO_GAP]);
      cp_acct_forward : cover (acct_watched && u_dut.sel_acct_fwd);
      cp_acct_buffer_hit : cover (u_dut.arrival30 && u_dut.acct_find_hit);
      cp_drain_waits : cover (u_dut.acct_head_valid && u_dut.acct_rd);
      cp_longest_wait : cover (wait_count == XACC_BOUND);
    end
  end

endmodule
