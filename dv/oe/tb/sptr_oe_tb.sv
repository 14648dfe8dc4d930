module sptr_oe_tb #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6,
    parameter RBUF_AW = 10,
    parameter HOST_AW = 8,
    parameter LQ_AW   = 4,
    parameter VRD_AW  = 4
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_regs.vh"
  `include "sptr_oe_model_dpi.svh"

  localparam SESSIONS = 1 << SESS_AW;

  string test_name;
  bit    found;

  // PORTS

  logic        clk;
  logic        rst_n;
  logic        s_app_tvalid;
  logic        s_app_tready;
  logic [63:0] s_app_tdata;
  logic [7:0]  s_app_tkeep;
  logic        s_app_tlast;
  logic [31:0] s_app_tuser;
  logic        s_vrd_tvalid;
  logic        s_vrd_tready;
  logic [23:0] s_vrd_tdata;
  logic        m_sts_tvalid;
  logic        m_sts_tready;
  logic [63:0] m_sts_tdata;
  logic        m_mac_tvalid;
  logic        m_mac_tready;
  logic [63:0] m_mac_tdata;
  logic [7:0]  m_mac_tkeep;
  logic        m_mac_tlast;
  logic        m_mac_tuser;
  logic        s_mac_tvalid;
  logic [63:0] s_mac_tdata;
  logic [7:0]  s_mac_tkeep;
  logic        s_mac_tlast;
  logic        s_mac_tuser;
  logic        m_rx_tvalid;
  logic        m_rx_tready;
  logic [63:0] m_rx_tdata;
  logic [7:0]  m_rx_tkeep;
  logic        m_rx_tlast;
  logic [3:0]  m_rx_tdest;
  logic        m_rx_tuser;
  logic        m_host_tvalid;
  logic        m_host_tready;
  logic [63:0] m_host_tdata;
  logic [7:0]  m_host_tkeep;
  logic        m_host_tlast;
  logic        m_host_tuser;
  logic        s_host_tvalid;
  logic        s_host_tready;
  logic [63:0] s_host_tdata;
  logic [7:0]  s_host_tkeep;
  logic        s_host_tlast;
  logic [11:0] s_axil_awaddr;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0]  s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic        irq;

  sptr_oe #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW),
      .DESC_AW(DESC_AW),
      .RBUF_AW(RBUF_AW),
      .HOST_AW(HOST_AW),
      .LQ_AW  (LQ_AW),
      .VRD_AW (VRD_AW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_app_tvalid  (s_app_tvalid),
      .s_app_tready  (s_app_tready),
      .s_app_tdata   (s_app_tdata),
      .s_app_tkeep   (s_app_tkeep),
      .s_app_tlast   (s_app_tlast),
      .s_app_tuser   (s_app_tuser),
      .s_vrd_tvalid  (s_vrd_tvalid),
      .s_vrd_tready  (s_vrd_tready),
      .s_vrd_tdata   (s_vrd_tdata),
      .m_sts_tvalid  (m_sts_tvalid),
      .m_sts_tready  (m_sts_tready),
      .m_sts_tdata   (m_sts_tdata),
      .m_mac_tvalid  (m_mac_tvalid),
      .m_mac_tready  (m_mac_tready),
      .m_mac_tdata   (m_mac_tdata),
      .m_mac_tkeep   (m_mac_tkeep),
      .m_mac_tlast   (m_mac_tlast),
      .m_mac_tuser   (m_mac_tuser),
      .s_mac_tvalid  (s_mac_tvalid),
      .s_mac_tdata   (s_mac_tdata),
      .s_mac_tkeep   (s_mac_tkeep),
      .s_mac_tlast   (s_mac_tlast),
      .s_mac_tuser   (s_mac_tuser),
      .m_rx_tvalid   (m_rx_tvalid),
      .m_rx_tready   (m_rx_tready),
      .m_rx_tdata    (m_rx_tdata),
      .m_rx_tkeep    (m_rx_tkeep),
      .m_rx_tlast    (m_rx_tlast),
      .m_rx_tdest    (m_rx_tdest),
      .m_rx_tuser    (m_rx_tuser),
      .m_host_tvalid (m_host_tvalid),
      .m_host_tready (m_host_tready),
      .m_host_tdata  (m_host_tdata),
      .m_host_tkeep  (m_host_tkeep),
      .m_host_tlast  (m_host_tlast),
      .m_host_tuser  (m_host_tuser),
      .s_host_tvalid (s_host_tvalid),
      .s_host_tready (s_host_tready),
      .s_host_tdata  (s_host_tdata),
      .s_host_tkeep  (s_host_tkeep),
      .s_host_tlast  (s_host_tlast),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  // CLOCK

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "sptr_oe_tb_env.svh"
  `include "sptr_oe_tb_lib.svh"
  `include "sptr_oe_tests_basic.svh"
  `include "sptr_oe_tests_verdict.svh"
  `include "sptr_oe_tests_targets.svh"
  `include "sptr_oe_tests_models.svh"
  `include "sptr_oe_tests_session.svh"
  `include "sptr_oe_tests_stress.svh"
  `include "sptr_oe_tests_launch.svh"
  `include "sptr_oe_tests_incarnation.svh"
  `include "sptr_oe_tests_rtx.svh"

  // TEST DISPATCH

  initial begin : main
    tb_init();

    // reset is asserted by an edge so that it acts whatever the start state
    #2;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "open_all";
    tb_seed = $urandom;
    $display("test %s, %0d sessions, send buffer %0d words, %0d descriptors", test_name,
             SESSIONS, 1 << SBUF_AW, 1 << DESC_AW);
    repeat (3) @(posedge clk);
    #7;
    rst_n = 1'b1;
    found = 0;
    if (!found) run_basic(test_name, found);
    if (!found) run_verdict(test_name, found);
    if (!found) run_targets(test_name, found);
    if (!found) run_models(test_name, found);
    if (!found) run_session(test_name, found);
    if (!found) run_stress(test_name, found);
    if (!found) run_launch(test_name, found);
    if (!found) run_incarnation(test_name, found);
    if (!found) run_rtx(test_name, found);
    if (!found) begin
      $error("unknown test %s", test_name);
      n_err++;
    end
    end_test();
  end

endmodule
