// Binds the Gate-X cover points and the covers of the Gate-X write buffers.
bind sptr_oot sptr_cover_oot #(
    .HANDLE_AW(HANDLE_AW)
) u_cover_oot (
    .clk            (clk),
    .rst_n          (rst_n),
    .oot_sweep_done (oot_sweep_done),
    .xrx_rpt_valid  (xrx_rpt_valid),
    .xrx_rpt_verdict(xrx_rpt_verdict),
    .xrx_rpt_kind   (xrx_rpt_kind),
    .xrx_rpt_handle (xrx_rpt_handle),
    .expo_ord_take  (expo_ord_take),
    .expo_ord_commit(expo_ord_commit),
    .oot_hdl_valid  (oot_hdl_valid),
    .oot_hdl_perr   (oot_hdl_perr),
    .oot_hdl_head   (oot_hdl_head),
    .oot_cnt_valid  (oot_cnt_valid),
    .oot_cnt_code   (oot_cnt_code),
    .oot_free_count (oot_free_count)
);

bind sptr_scheduler sptr_cover_sched u_cover_sched (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_ready     (core_ready),
    .oot_rpt_valid  (oot_rpt_valid),
    .csr_xacc_req   (csr_xacc_req),
    .sched_job_valid(sched_job_valid),
    .sched_job_kind (sched_job_kind),
    .sched_xacc_go  (sched_xacc_go)
);

bind sptr_expo_report sptr_cover_wbuf #(
    .DEPTH(RSV_WBUF_DEPTH),
    .ROLE (2)
) u_cover_rsv_wbuf (
    .clk  (clk),
    .rst_n(rst_n),
    .push (u_rsv_wbuf.push),
    .pop  (u_rsv_wbuf.pop)
);

bind sptr_expo sptr_cover_wbuf #(
    .DEPTH(FNET_WBUF_DEPTH),
    .ROLE (3)
) u_cover_fnet_wbuf (
    .clk  (clk),
    .rst_n(rst_n),
    .push (g_gate_x.u_fnet_wbuf.push),
    .pop  (g_gate_x.u_fnet_wbuf.pop)
);

bind sptr_oot sptr_cover_wbuf #(
    .DEPTH(OOT_WBUF_DEPTH),
    .ROLE (4)
) u_cover_oot_wbuf (
    .clk  (clk),
    .rst_n(rst_n),
    .push (u_wbuf.push),
    .pop  (u_wbuf.pop)
);
