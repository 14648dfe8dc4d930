module sptr_tb #(
    parameter INSTR_AW  = 8,
    parameter ACCT_AW   = 6,
    parameter ISSUER_AW = 4,
    parameter GATE_X    = 0,
    parameter HANDLE_AW = 4
);

  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_regs.vh"
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  `include "sptr_model_dpi.svh"

  // PORTS

  logic         clk;
  logic         rst_n;
  logic         s_ord_tvalid;
  logic         s_ord_tready;
  logic [63:0]  s_ord_tdata;
  logic [7:0]   s_ord_tkeep;
  logic         s_ord_tlast;
  logic         m_pass_tvalid;
  logic         m_pass_tready;
  logic [63:0]  m_pass_tdata;
  logic [7:0]   m_pass_tkeep;
  logic         m_pass_tlast;
  logic         m_rej_tvalid;
  logic         m_rej_tready;
  logic [255:0] m_rej_tdata;
  logic [31:0]  m_rej_tkeep;
  logic         m_rej_tlast;
  logic [11:0]  s_axil_awaddr;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [31:0]  s_axil_wdata;
  logic [3:0]   s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [11:0]  s_axil_araddr;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic         s_exe_tvalid;
  logic         s_exe_tready;
  logic [63:0]  s_exe_tdata;
  logic [7:0]   s_exe_tkeep;
  logic         s_exe_tlast;

  // The build parameter picks the top; the Gate has no report port, so its ready reads low.
  if (GATE_X) begin : g_dut
    sptr_gate_x #(
        .INSTR_AW (INSTR_AW),
        .ACCT_AW  (ACCT_AW),
        .ISSUER_AW(ISSUER_AW),
        .HANDLE_AW(HANDLE_AW)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_ord_tvalid  (s_ord_tvalid),
        .s_ord_tready  (s_ord_tready),
        .s_ord_tdata   (s_ord_tdata),
        .s_ord_tkeep   (s_ord_tkeep),
        .s_ord_tlast   (s_ord_tlast),
        .s_exe_tvalid  (s_exe_tvalid),
        .s_exe_tready  (s_exe_tready),
        .s_exe_tdata   (s_exe_tdata),
        .s_exe_tkeep   (s_exe_tkeep),
        .s_exe_tlast   (s_exe_tlast),
        .m_pass_tvalid (m_pass_tvalid),
        .m_pass_tready (m_pass_tready),
        .m_pass_tdata  (m_pass_tdata),
        .m_pass_tkeep  (m_pass_tkeep),
        .m_pass_tlast  (m_pass_tlast),
        .m_rej_tvalid  (m_rej_tvalid),
        .m_rej_tready  (m_rej_tready),
        .m_rej_tdata   (m_rej_tdata),
        .m_rej_tkeep   (m_rej_tkeep),
        .m_rej_tlast   (m_rej_tlast),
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
        .s_axil_rready (s_axil_rready)
    );
  end else begin : g_dut
    assign s_exe_tready = 1'b0;

    sptr_gate #(
        .INSTR_AW (INSTR_AW),
        .ACCT_AW  (ACCT_AW),
        .ISSUER_AW(ISSUER_AW)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_ord_tvalid  (s_ord_tvalid),
        .s_ord_tready  (s_ord_tready),
        .s_ord_tdata   (s_ord_tdata),
        .s_ord_tkeep   (s_ord_tkeep),
        .s_ord_tlast   (s_ord_tlast),
        .m_pass_tvalid (m_pass_tvalid),
        .m_pass_tready (m_pass_tready),
        .m_pass_tdata  (m_pass_tdata),
        .m_pass_tkeep  (m_pass_tkeep),
        .m_pass_tlast  (m_pass_tlast),
        .m_rej_tvalid  (m_rej_tvalid),
        .m_rej_tready  (m_rej_tready),
        .m_rej_tdata   (m_rej_tdata),
        .m_rej_tkeep   (m_rej_tkeep),
        .m_rej_tlast   (m_rej_tlast),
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
        .s_axil_rready (s_axil_rready)
    );
  end

  // CLOCK

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Path of the DUT instance for tests that reach inside it
  `define SPTR_DUT g_dut.dut

  `include "sptr_tb_env.svh"
  `include "sptr_tb_lib.svh"
  `include "sptr_tb_venue.svh"
  `include "sptr_tests_basic.svh"
  `include "sptr_tests_flow.svh"
  `include "sptr_tests_limits.svh"
  `include "sptr_tests_pricing.svh"
  `include "sptr_tests_mutants.svh"
  `include "sptr_tests_races.svh"
  `include "sptr_tests_expo.svh"
  `include "sptr_tests_corners.svh"
  `include "sptr_tests_gatex.svh"
  `include "sptr_tests_gatex_cases.svh"
  `include "sptr_tests_gatex_release.svh"
  `include "sptr_tests_cover.svh"

  // INPUT READY UNDER LINE RATE

  a_tready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_tready_high && sweep_seen |-> s_ord_tready)
  else begin
    $error("s_ord_tready fell at cycle %0d", cyc);
    n_err++;
  end

  a_exe_tready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      GATE_X && sweep_seen |-> s_exe_tready)
  else begin
    $error("s_exe_tready low after the sweep at cycle %0d", cyc);
    n_err++;
  end

  // TEST DISPATCH

  string test_name;
  bit    found;

  initial begin : main
    n_err          = 0;
    cyc            = 0;
    rst_n          = 1'b1;
    in_reset       = 1'b1;
    m_pass_tready  = 1'b0;
    m_rej_tready   = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    bp_mode_pass   = 0;
    bp_mode_rej    = 0;
    bp_pct_pass    = 0;
    bp_pct_rej     = 0;
    expect_lat48   = 0;
    expect_tready_high = 0;
    axil_busy      = 0;
    axil_slow      = 0;
    axil_w_late    = 0;
    drv_busy       = 0;
    drv_pending    = 0;
    last_progress  = 0;
    lat_min        = 0;
    lat_max        = 0;
    n_out          = 0;
    n_pass_out     = 0;
    n_rej_out      = 0;
    wd_limit       = sweep_cycles() + 4000;
    flush_tb_state();

    // reset is asserted by an edge so that it acts whatever the start state
    #2;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    $display("test %s, table sizes %0d %0d %0d", test_name, 1 << INSTR_AW, 1 << ACCT_AW,
             1 << ISSUER_AW);
    if (GATE_X) $display("Gate-X build, %0d handles", 1 << HANDLE_AW);
    repeat (3) @(posedge clk);
    #7;
    rst_n = 1'b1;
    after_reset();
    found = 0;
    if (!found) run_basic(test_name, found);
    if (!found) run_flow(test_name, found);
    if (!found) run_limits(test_name, found);
    if (!found) run_pricing(test_name, found);
    if (!found) run_mutants(test_name, found);
    if (!found) run_races(test_name, found);
    if (!found) run_expo(test_name, found);
    if (!found) run_corners(test_name, found);
    if (!found) run_gatex(test_name, found);
    if (!found) run_gatex_cases(test_name, found);
    if (!found) run_gatex_release(test_name, found);
    if (!found) run_cover(test_name, found);
    if (!found) begin
      $error("unknown test %s", test_name);
      n_err++;
    end
    end_test();
  end

endmodule
