// Reset of a gate netlist started from unknown values, with idle ports.
module sptr_gate_x_xcheck #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter HANDLE_AW = 14
);

  localparam RESET_CYCLES = 4;
  localparam SETTLE_CYCLES = 2;  // reset synchronizer and the register behind it
  localparam TABLE_AW = (INSTR_AW > ACCT_AW) ?
      ((INSTR_AW > ISSUER_AW) ? INSTR_AW : ISSUER_AW) : ((ACCT_AW > ISSUER_AW) ? ACCT_AW : ISSUER_AW);
  localparam MAX_AW = (TABLE_AW > HANDLE_AW) ? TABLE_AW : HANDLE_AW;
  localparam RUN_CYCLES = (1 << MAX_AW) + 200;  // past the table sweep

  // PORTS
  logic         clk;
  logic         rst_n;
  logic         s_ord_tready;
  logic         s_exe_tready;
  logic         m_pass_tvalid;
  logic [ 63:0] m_pass_tdata;
  logic [  7:0] m_pass_tkeep;
  logic         m_pass_tlast;
  logic         m_rej_tvalid;
  logic [255:0] m_rej_tdata;
  logic [ 31:0] m_rej_tkeep;
  logic         m_rej_tlast;
  logic         s_axil_awready;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;

  // Inputs stay idle and known; the outputs are left to the netlist.
  sptr_gate_x #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .HANDLE_AW(HANDLE_AW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ord_tvalid  (1'b0),
      .s_ord_tready  (s_ord_tready),
      .s_ord_tdata   (64'd0),
      .s_ord_tkeep   (8'd0),
      .s_ord_tlast   (1'b0),
      .s_exe_tvalid  (1'b0),
      .s_exe_tready  (s_exe_tready),
      .s_exe_tdata   (64'd0),
      .s_exe_tkeep   (8'd0),
      .s_exe_tlast   (1'b0),
      .m_pass_tvalid (m_pass_tvalid),
      .m_pass_tready (1'b1),
      .m_pass_tdata  (m_pass_tdata),
      .m_pass_tkeep  (m_pass_tkeep),
      .m_pass_tlast  (m_pass_tlast),
      .m_rej_tvalid  (m_rej_tvalid),
      .m_rej_tready  (1'b1),
      .m_rej_tdata   (m_rej_tdata),
      .m_rej_tkeep   (m_rej_tkeep),
      .m_rej_tlast   (m_rej_tlast),
      .s_axil_awaddr (12'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (12'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CONTROL OUTPUTS
  logic [8:0] control;

  assign control = {
    s_ord_tready,
    s_exe_tready,
    m_pass_tvalid,
    m_rej_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  // PHASES
  // The reset is asserted by an edge after time zero so that it acts whatever the start state.
  logic in_reset;  // reset asserted and settled
  logic released;  // reset released
  int   known_cycles;
  int   error_count;

  a_known_in_reset :
  assert property (@(posedge clk) in_reset |-> !$isunknown(control))
  else begin
    $error("control outputs %b unknown in reset", control);
    error_count++;
  end

  // No port may accept or offer a transfer while the logic behind it is in reset.
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> control == 9'd0)
  else begin
    $error("control outputs %b asserted in reset", control);
    error_count++;
  end

  a_known_after_reset :
  assert property (@(posedge clk) released |-> !$isunknown(control))
  else begin
    $error("control outputs %b unknown after reset", control);
    error_count++;
  end

  always @(posedge clk) begin
    if ((in_reset || released) && !$isunknown(control)) begin
      known_cycles++;
    end
  end

  // RUN
  initial begin
    in_reset     = 1'b0;
    released     = 1'b0;
    known_cycles = 0;
    error_count  = 0;
    rst_n        = 1'b1;
    #2;
    rst_n = 1'b0;
    repeat (SETTLE_CYCLES) @(posedge clk);
    #1;
    in_reset = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    in_reset = 1'b0;
    rst_n    = 1'b1;
    released = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    #1;

    // The order and report ports open once the tables are swept, which shows the reset
    // really ended.
    if (s_ord_tready !== 1'b1) begin
      $error("s_ord_tready is %b %0d cycles after reset", s_ord_tready, RUN_CYCLES);
      error_count++;
    end
    if (s_exe_tready !== 1'b1) begin
      $error("s_exe_tready is %b %0d cycles after reset", s_exe_tready, RUN_CYCLES);
      error_count++;
    end
    if (known_cycles != RESET_CYCLES + RUN_CYCLES) begin
      $error("control outputs known in %0d of %0d checked cycles", known_cycles,
             RESET_CYCLES + RUN_CYCLES);
      error_count++;
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
