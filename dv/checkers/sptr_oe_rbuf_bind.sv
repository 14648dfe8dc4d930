bind sptr_oe_rbuf sptr_oe_rbuf_checker u_oe_rbuf_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rbuf_wr_phase(rbuf_wr_phase),
    .rbuf_wr_en   (rbuf_wr_en),
    .rbuf_rd_en   (rbuf_rd_en)
);
