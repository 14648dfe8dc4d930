// Binds the session control checkers into sptr_oe_ctl, its arbiter and its reclaimer.
bind sptr_oe_ctl sptr_oe_ctl_checker #(
    .SESS_AW(SESS_AW),
    .RBUF_AW(RBUF_AW),
    .REC_W  (REC_W)
) u_ctl_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .seg_valid     (seg_valid),
    .seg_sess      (seg_sess),
    .seg_len       (seg_len),
    .seg_kept      (seg_kept),
    .seg_end       (seg_end),
    .cmd_valid     (cmd_valid),
    .cmd_sess      (cmd_sess),
    .cmd_code      (cmd_code),
    .cmd_ready     (cmd_ready),
    .ctl_state     (ctl_state),
    .ctl_data_ok   (ctl_data_ok),
    .ctl_send_ok   (ctl_send_ok),
    .ctl_not_closed(ctl_not_closed),
    .ctl_snd_una   (ctl_snd_una),
    .frm_snd_nxt   (frm_snd_nxt),
    .ctl_req_ack   (ctl_req_ack),
    .ctl_req_syn   (ctl_req_syn),
    .dlv_valid     (dlv_valid),
    .dlv_sess      (dlv_sess),
    .dlv_len       (dlv_len),
    .dlv_end       (dlv_end),
    .ctl_ev_valid  (ctl_ev_valid),
    .ctl_ev_sess   (ctl_ev_sess),
    .ctl_ev_code   (ctl_ev_code),
    .arb_valid     (arb_valid),
    .arb_kind      (arb_kind),
    .arb_sess      (arb_sess),
    .p2_valid      (p2_valid),
    .p2_sess       (p2_sess),
    .p2_rec        (p2_rec),
    .p2_rec_now    (rec_arr[p2_sess]),
    .wr_valid      (wr_valid),
    .wr_sess       (wr_sess)
);

bind sptr_oe_ctl_arb sptr_oe_ctl_arb_checker u_ctl_arb_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .frm_sent    (frm_sent),
    .hold_q      (hold_q),
    .hold_go     (hold_go),
    .sq_valid    (sq_valid),
    .cmd_go      (cmd_go),
    .tmr_go      (tmr_go),
    .blocked_hold(blocked_hold),
    .blocked_cmd (blocked_cmd),
    .blocked_tmr (blocked_tmr)
);

bind sptr_oe_ctl_rcl sptr_oe_ctl_rcl_checker #(
    .SESS_AW(SESS_AW),
    .DESC_AW(DESC_AW)
) u_ctl_rcl_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rcl_fate_rd   (rcl_fate_rd),
    .scan_q        (scan_q),
    .scan_head     (scan_head),
    .scan_res      (scan_res),
    .rd_q          (rd_q),
    .rd_sess_q     (rd_sess_q),
    .cmp_q         (cmp_q),
    .cmp_sess_q    (cmp_sess_q),
    .cmp_free      (cmp_free),
    .free_head     (head_arr[cmp_sess_q]),
    .free_res      (res_arr[cmp_sess_q]),
    .rcl_free      (rcl_free),
    .rcl_free_words(rcl_free_words)
);
