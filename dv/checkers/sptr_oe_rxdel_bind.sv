bind sptr_oe_rxdel sptr_oe_rxdel_checker #(
    .RBUF_AW(RBUF_AW)
) u_oe_rxdel_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dlv_valid    (dlv_valid),
    .dlv_sess     (dlv_sess),
    .dlv_len      (dlv_len),
    .dlv_end      (dlv_end),
    .rbuf_wr_phase(rbuf_wr_phase),
    .rbuf_rd_en   (rbuf_rd_en),
    .rbuf_head    (rbuf_head),
    .m_rx_tvalid  (m_rx_tvalid),
    .m_rx_tready  (m_rx_tready),
    .m_rx_tdata   (m_rx_tdata),
    .m_rx_tkeep   (m_rx_tkeep),
    .m_rx_tlast   (m_rx_tlast),
    .m_rx_tdest   (m_rx_tdest),
    .cmd_stored   (cmd_stored),
    .cmd_take     (cmd_take),
    .head_valid   (head_valid),
    .pq_count     (pq_count),
    .pq_push      (pq_push),
    .pq_pop       (pq_pop),
    .wf_count     (wf_count),
    .wf_push      (wf_push),
    .wf_pops      (wf_pops)
);
