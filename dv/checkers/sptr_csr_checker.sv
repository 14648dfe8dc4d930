// Assertions on the register port and its command handshakes.
module sptr_csr_checker #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter GATE_X    = 0,
    parameter HANDLE_AW = 14
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic         aw_full,
    input logic [  9:0] aw_word,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic [ 47:0] csr_tick,
    input logic         csr_ins_req,
    input logic [ 15:0] csr_ins_index,
    input logic         tbl_ins_done,
    input logic         csr_acc_req,
    input logic [ 15:0] csr_acc_index,
    input logic         tbl_acc_done,
    input logic         csr_iss_req,
    input logic [ 15:0] csr_iss_index,
    input logic         tbl_iss_done,
    input logic         csr_oot_req,
    input logic         csr_oot_rdbk,
    input logic [ 15:0] csr_oot_index,
    input logic [141:0] csr_oot_wdata,
    input logic         csr_oot_inject,
    input logic         oot_cmd_done,
    input logic         csr_xacc_req,
    input logic [  1:0] csr_xacc_op,
    input logic [  1:0] csr_xacc_target,
    input logic [ 13:0] csr_xacc_index,
    input logic [ 63:0] csr_xacc_a,
    input logic [ 63:0] csr_xacc_b,
    input logic         expo_xacc_done,
    input logic         tbl_perr_valid,
    input logic [  3:0] tbl_perr_table,
    input logic         expo_perr_valid,
    input logic [  3:0] expo_perr_table,
    input logic         chk_perr_valid,
    input logic [  3:0] chk_perr_table,
    input logic         oot_perr_valid,
    input logic [  3:0] oot_perr_table,
    input logic         oot_cnt_valid,
    input logic [  3:0] oot_cnt_code,
    input logic         expo_rpt_cnt_valid,
    input logic [  3:0] expo_rpt_cnt_code,
    input logic [  9:0] inject,
    input logic         parity_valid,
    input logic         parity_clear,
    input logic [  3:0] parity_table,
    input logic [ 15:0] parity_index
);

  `include "sptr_regs.vh"

  localparam logic [9:0] A_INS_CMD = REG_INS_CMD[11:2];
  localparam logic [9:0] A_ACC_CMD = REG_ACC_CMD[11:2];
  localparam logic [9:0] A_ISS_CMD = REG_ISS_CMD[11:2];
  localparam logic [9:0] A_OOT_CMD = REG_OOT_CMD[11:2];
  localparam logic [9:0] A_XACC_CMD = REG_XACC_CMD[11:2];

  // RESET
  // Ports are checked while reset is asserted too, so this carries no disable. It starts at the
  // second edge in reset, because from a random start state the internal reset may have no
  // falling edge and the flops clear only at the first clock edge.
  a_not_ready_in_reset :
  assert property (@(posedge clk)
      !rst_n |=> !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
          !s_axil_bvalid && !s_axil_rvalid);

  // WRITE RESPONSES
  // A response needs an address and a data handshake that have not been answered yet.
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + (s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + (s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + (s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + (s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + (s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_count > b_count && w_count > b_count);

  a_one_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - b_count <= 1 && w_count - b_count <= 1);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count > r_count);

  a_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp != 2'b01);

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b11);

  // TABLE REQUESTS
  a_ins_req_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ins_req && !tbl_ins_done |=> csr_ins_req && $stable(
      csr_ins_index
  ));
  a_acc_req_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_acc_req && !tbl_acc_done |=> csr_acc_req && $stable(
      csr_acc_index
  ));
  a_iss_req_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_iss_req && !tbl_iss_done |=> csr_iss_req && $stable(
      csr_iss_index
  ));

  a_ins_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ins_done |=> !csr_ins_req);
  a_acc_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_acc_done |=> !csr_acc_req);
  a_iss_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_iss_done |=> !csr_iss_req);

  a_ins_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ins_req |-> (csr_ins_index >> INSTR_AW) == 0);
  a_acc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_acc_req |-> (csr_acc_index >> ACCT_AW) == 0);
  a_iss_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_iss_req |-> (csr_iss_index >> ISSUER_AW) == 0);

  // COMMAND STALLS
  // The data phase of a command to a busy unit is held off until the pending command is done.
  a_ins_cmd_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_full && aw_word == A_INS_CMD && csr_ins_req |-> !s_axil_wready);
  a_acc_cmd_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_full && aw_word == A_ACC_CMD && csr_acc_req |-> !s_axil_wready);
  a_iss_cmd_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_full && aw_word == A_ISS_CMD && csr_iss_req |-> !s_axil_wready);
  a_oot_cmd_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_full && aw_word == A_OOT_CMD && csr_oot_req |-> !s_axil_wready);
  a_xacc_cmd_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_full && aw_word == A_XACC_CMD && csr_xacc_req |-> !s_axil_wready);

  // OPEN-ORDER COMMAND
  // A command in range is taken at its data handshake and copied whole; one out of range
  // completes at once.
  logic oot_cmd_fire;

  assign oot_cmd_fire = s_axil_wvalid && s_axil_wready && aw_word == A_OOT_CMD &&
      s_axil_wstrb == 4'hF;

  a_oot_gate_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) GATE_X == 0 |-> !csr_oot_req);

  a_oot_req_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      GATE_X != 0 && oot_cmd_fire && (s_axil_wdata[15:0] >> HANDLE_AW) == 0 |=>
          csr_oot_req && csr_oot_index == $past(
      s_axil_wdata[15:0]
  ) && csr_oot_rdbk == $past(
      s_axil_wdata[31]
  ));

  a_oot_out_of_range_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      oot_cmd_fire && (s_axil_wdata[15:0] >> HANDLE_AW) != 0 |=> !csr_oot_req);

  a_oot_req_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_oot_req && !oot_cmd_done |=> csr_oot_req && $stable(
      csr_oot_index
  ) && $stable(
      csr_oot_rdbk
  ) && $stable(
      csr_oot_wdata
  ) && $stable(
      csr_oot_inject
  ));

  a_oot_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n) oot_cmd_done |=> !csr_oot_req);

  a_oot_done_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) oot_cmd_done |-> csr_oot_req);

  a_oot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_oot_req |-> (csr_oot_index >> HANDLE_AW) == 0);

  a_oot_inject_commit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_oot_req && csr_oot_rdbk |-> !csr_oot_inject);

  // EXPOSURE ACCESS
  a_xacc_req_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_xacc_req && !expo_xacc_done |=> csr_xacc_req && $stable(
      csr_xacc_op
  ) && $stable(
      csr_xacc_target
  ) && $stable(
      csr_xacc_index
  ) && $stable(
      csr_xacc_a
  ) && $stable(
      csr_xacc_b
  ));

  a_xacc_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n) expo_xacc_done |=> !csr_xacc_req);

  a_xacc_done_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) expo_xacc_done |-> csr_xacc_req);

  a_xacc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_xacc_req |-> csr_xacc_op != 2'd3 && (csr_xacc_index >> xacc_index_w(
      csr_xacc_target
  )) == 0);

  a_xacc_gate_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      GATE_X == 0 && csr_xacc_req |-> csr_xacc_target[1] == 1'b0);

  function automatic int xacc_index_w(logic [1:0] target);
    case (target)
      2'd1: return ISSUER_AW;
      2'd2: return HANDLE_AW;
      default: return ACCT_AW;
    endcase
  endfunction

  // PARITY INJECTION
  a_inject_gate_bits :
  assert property (@(posedge clk) disable iff (!rst_n) GATE_X == 0 |-> inject[9:6] == 4'd0);

  // PARITY STATUS
  // Several events in one cycle leave the lowest table ID.
  logic [4:0] lowest_event;  // 16 when there is none

  always_comb begin
    lowest_event = 5'd16;
    if (tbl_perr_valid && tbl_perr_table < lowest_event) lowest_event = tbl_perr_table;
    if (expo_perr_valid && expo_perr_table < lowest_event) lowest_event = expo_perr_table;
    if (chk_perr_valid && chk_perr_table < lowest_event) lowest_event = chk_perr_table;
    if (GATE_X != 0 && oot_perr_valid && oot_perr_table < lowest_event) begin
      lowest_event = oot_perr_table;
    end
  end

  a_parity_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      lowest_event != 5'd16 && (!parity_valid || parity_clear) |=> parity_valid &&
          parity_table == $past(
      lowest_event
  ));

  a_parity_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_valid && !parity_clear |=> parity_valid && $stable(
      parity_table
  ) && $stable(
      parity_index
  ));

  // REPORT COUNTERS
  a_xcount_sources_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      GATE_X != 0 && oot_cnt_valid && expo_rpt_cnt_valid |-> oot_cnt_code != expo_rpt_cnt_code);

  // TICK
  a_tick_steps :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (csr_tick == $past(
      csr_tick
  ) || csr_tick == $past(
      csr_tick
  ) + 48'd1));

  // COVERAGE
  c_write_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready && csr_ins_req);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_awvalid && aw_count == b_count);
  c_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  c_oot_write_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready && aw_word == A_OOT_CMD && csr_oot_req);

endmodule
