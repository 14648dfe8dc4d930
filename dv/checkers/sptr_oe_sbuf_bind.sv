// Binds the send buffer checker into every sptr_oe_sbuf.
bind sptr_oe_sbuf sptr_oe_sbuf_checker u_sbuf_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .sbuf_wr_phase  (sbuf_wr_phase),
    .sbuf_txin_grant(sbuf_txin_grant),
    .txin_sbuf_we   (txin_sbuf_we),
    .frm_sbuf_re    (frm_sbuf_re),
    .sbuf_rd_valid  (sbuf_rd_valid),
    .read_now       (read_now),
    .write_now      (write_now)
);
