// Binds the report framer checker into every sptr_xrx.
bind sptr_xrx sptr_xrx_checker u_xrx_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_exe_tvalid   (s_exe_tvalid),
    .s_exe_tready   (s_exe_tready),
    .s_exe_tdata    (s_exe_tdata),
    .s_exe_tkeep    (s_exe_tkeep),
    .s_exe_tlast    (s_exe_tlast),
    .core_ready     (core_ready),
    .xrx_rpt_valid  (xrx_rpt_valid),
    .xrx_rpt_verdict(xrx_rpt_verdict),
    .xrx_rpt_kind   (xrx_rpt_kind),
    .xrx_rpt_handle (xrx_rpt_handle),
    .xrx_rpt_qty    (xrx_rpt_qty),
    .xrx_rpt_price  (xrx_rpt_price)
);
