// Binds the exposure-stage cover points and the covers of its two write buffers.
bind sptr_expo sptr_cover_expo #(
    .ACCT_AW(ACCT_AW),
    .GATE_X (GATE_X)
) u_cover_expo (
    .clk            (clk),
    .rst_n          (rst_n),
    .expo_sweep_done(expo_sweep_done),
    .rx_job_valid   (rx_job_valid),
    .rx_job_acct    (rx_job_acct),
    .sched_rpt_valid(sched_rpt_valid),
    .sched_rpt_acct (sched_rpt_acct),
    .csr_xacc_req   (csr_xacc_req),
    .expo_xacc_done (expo_xacc_done)
);

bind sptr_expo sptr_cover_wbuf #(
    .DEPTH(EXPO_WBUF_DEPTH),
    .ROLE (0)
) u_cover_acct_wbuf (
    .clk  (clk),
    .rst_n(rst_n),
    .push (u_acct_wbuf.push),
    .pop  (u_acct_wbuf.pop)
);

bind sptr_expo sptr_cover_wbuf #(
    .DEPTH(EXPO_WBUF_DEPTH),
    .ROLE (1)
) u_cover_iss_wbuf (
    .clk  (clk),
    .rst_n(rst_n),
    .push (u_iss_wbuf.push),
    .pop  (u_iss_wbuf.pop)
);
