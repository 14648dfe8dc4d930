// Assertions on the register port and its command handshakes.
module sptr_csr_checker #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [47:0] csr_tick,
    input logic        csr_ins_req,
    input logic [15:0] csr_ins_index,
    input logic        tbl_ins_done,
    input logic        csr_acc_req,
    input logic [15:0] csr_acc_index,
    input logic        tbl_acc_done,
    input logic        csr_iss_req,
    input logic [15:0] csr_iss_index,
    input logic        tbl_iss_done,
    input logic        csr_xacc_req,
    input logic [ 1:0] csr_xacc_op,
    input logic        csr_xacc_target,
    input logic [11:0] csr_xacc_index,
    input logic [63:0] csr_xacc_a,
    input logic [63:0] csr_xacc_b,
    input logic        expo_xacc_done,
    input logic        parity_valid,
    input logic        parity_clear,
    input logic [ 3:0] parity_table,
    input logic [15:0] parity_index
);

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
      csr_xacc_req |-> csr_xacc_op != 2'd3 &&
          (csr_xacc_target ? (csr_xacc_index >> ISSUER_AW) == 0 :
                             (csr_xacc_index >> ACCT_AW) == 0));

  // PARITY STATUS
  a_parity_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_valid && !parity_clear |=> parity_valid && $stable(
      parity_table
  ) && $stable(
      parity_index
  ));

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

endmodule
