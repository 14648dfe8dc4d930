// Parameterized face of a synthesized sptr_gate_x netlist, for the top-level testbench.
module sptr_gate_x #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter HANDLE_AW = 14
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_ord_tvalid,
    output wire        s_ord_tready,
    input  wire [63:0] s_ord_tdata,
    input  wire [ 7:0] s_ord_tkeep,
    input  wire        s_ord_tlast,

    input  wire        s_exe_tvalid,
    output wire        s_exe_tready,
    input  wire [63:0] s_exe_tdata,
    input  wire [ 7:0] s_exe_tkeep,
    input  wire        s_exe_tlast,

    output wire        m_pass_tvalid,
    input  wire        m_pass_tready,
    output wire [63:0] m_pass_tdata,
    output wire [ 7:0] m_pass_tkeep,
    output wire        m_pass_tlast,

    output wire         m_rej_tvalid,
    input  wire         m_rej_tready,
    output wire [255:0] m_rej_tdata,
    output wire [ 31:0] m_rej_tkeep,
    output wire         m_rej_tlast,

    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready
);

  // The netlist is built at fixed table sizes, and the testbench must run at the same ones.
  initial begin
    if (INSTR_AW != `NETLIST_INSTR_AW || ACCT_AW != `NETLIST_ACCT_AW ||
        ISSUER_AW != `NETLIST_ISSUER_AW || HANDLE_AW != `NETLIST_HANDLE_AW) begin
      $fatal(1, "table sizes %0d %0d %0d %0d differ from the netlist's %0d %0d %0d %0d", INSTR_AW,
             ACCT_AW, ISSUER_AW, HANDLE_AW, `NETLIST_INSTR_AW, `NETLIST_ACCT_AW,
             `NETLIST_ISSUER_AW, `NETLIST_HANDLE_AW);
    end
  end

  sptr_gate_x_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_ord_tvalid(s_ord_tvalid),
      .s_ord_tready(s_ord_tready),
      .s_ord_tdata(s_ord_tdata),
      .s_ord_tkeep(s_ord_tkeep),
      .s_ord_tlast(s_ord_tlast),
      .s_exe_tvalid(s_exe_tvalid),
      .s_exe_tready(s_exe_tready),
      .s_exe_tdata(s_exe_tdata),
      .s_exe_tkeep(s_exe_tkeep),
      .s_exe_tlast(s_exe_tlast),
      .m_pass_tvalid(m_pass_tvalid),
      .m_pass_tready(m_pass_tready),
      .m_pass_tdata(m_pass_tdata),
      .m_pass_tkeep(m_pass_tkeep),
      .m_pass_tlast(m_pass_tlast),
      .m_rej_tvalid(m_rej_tvalid),
      .m_rej_tready(m_rej_tready),
      .m_rej_tdata(m_rej_tdata),
      .m_rej_tkeep(m_rej_tkeep),
      .m_rej_tlast(m_rej_tlast),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready)
  );

endmodule
