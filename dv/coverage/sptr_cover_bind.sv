// Binds the test plan cover points to the gate's ports.
bind sptr_gate sptr_cover #(
    .INSTR_AW(INSTR_AW),
    .ACCT_AW (ACCT_AW)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_ord_tvalid  (s_ord_tvalid),
    .s_ord_tready  (s_ord_tready),
    .s_ord_tdata   (s_ord_tdata),
    .s_ord_tkeep   (s_ord_tkeep),
    .s_ord_tlast   (s_ord_tlast),
    .m_pass_tvalid (m_pass_tvalid),
    .m_pass_tready (m_pass_tready),
    .m_pass_tlast  (m_pass_tlast),
    .m_rej_tvalid  (m_rej_tvalid),
    .m_rej_tready  (m_rej_tready),
    .m_rej_tdata   (m_rej_tdata),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);
