// Binds the session control checkers into sptr_oe_ctl, its arbiter, its timers and the reclaimer.
bind sptr_oe_ctl sptr_oe_ctl_checker #(
    .SESS_AW(SESS_AW),
    .RBUF_AW(RBUF_AW),
    .REC_W  (REC_W)
) u_ctl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .seg_valid        (seg_valid),
    .seg_sess         (seg_sess),
    .seg_len          (seg_len),
    .seg_kept         (seg_kept),
    .seg_end          (seg_end),
    .cmd_valid        (cmd_valid),
    .cmd_sess         (cmd_sess),
    .cmd_code         (cmd_code),
    .cmd_ready        (cmd_ready),
    .ctl_state        (ctl_state),
    .ctl_data_ok      (ctl_data_ok),
    .ctl_send_ok      (ctl_send_ok),
    .ctl_not_closed   (ctl_not_closed),
    .ctl_snd_una      (ctl_snd_una),
    .frm_snd_nxt      (frm_snd_nxt),
    .ctl_req_ack      (ctl_req_ack),
    .ctl_req_syn      (ctl_req_syn),
    .ctl_req_fin      (ctl_req_fin),
    .ctl_req_rst      (ctl_req_rst),
    .ctl_req_probe    (ctl_req_probe),
    .ctl_epoch        (ctl_epoch),
    .ctl_rtx_valid    (ctl_rtx_valid),
    .ctl_rtx_sess     (ctl_rtx_sess),
    .rtx_take         (rtx_take),
    .rtx_sess         (rtx_sess),
    .frm_rtx_done     (frm_rtx_done),
    .frm_rtx_done_sess(frm_rtx_done_sess),
    .dlv_valid        (dlv_valid),
    .dlv_sess         (dlv_sess),
    .dlv_len          (dlv_len),
    .dlv_end          (dlv_end),
    .ctl_ev_valid     (ctl_ev_valid),
    .ctl_ev_sess      (ctl_ev_sess),
    .ctl_ev_code      (ctl_ev_code),
    .arb_valid        (arb_valid),
    .arb_kind         (arb_kind),
    .arb_sess         (arb_sess),
    .p2_valid         (p2_valid),
    .p2_sess          (p2_sess),
    .p2_rec           (p2_rec),
    .p2_rec_now       (rec_arr[p2_sess]),
    .wr_valid         (wr_valid),
    .wr_sess          (wr_sess)
);

bind sptr_oe_ctl_arb sptr_oe_ctl_arb_checker #(
    .SESS_AW(SESS_AW)
) u_ctl_arb_checker (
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
    .prst_go     (prst_go),
    .blocked_tmr (blocked_tmr),
    .blocked_prst(blocked_prst),
    .tmr_valid   (tmr_valid),
    .tmr_sess    (tmr_sess),
    .tmr_gen     (tmr_gen),
    .tmr_ready   (tmr_ready)
);

bind sptr_oe_ctl_tmr sptr_oe_ctl_tmr_checker #(
    .SESS_AW(SESS_AW)
) u_ctl_tmr_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .csr_rto_min(csr_rto_min),
    .csr_rto_max(csr_rto_max),
    .tmr_tick   (tmr_tick),
    .tc_valid   (tc_valid),
    .tc_sess    (tc_sess),
    .tc_sample  (tc_sample),
    .tmr_valid  (tmr_valid),
    .tmr_sess   (tmr_sess),
    .tmr_gen    (tmr_gen),
    .tmr_ready  (tmr_ready),
    .offer_gone (offer_gone),
    .taken_q    (taken_q),
    .gen_now    (gen_arr[tmr_sess]),
    .rto_hit    (s4_valid),
    .rto_op     (s4_op),
    .rto_sample (s4_sample),
    .rto_read   (rto_read),
    .rto_new    (rto_new)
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
    .rcl_free_words(rcl_free_words),
    .rcl_perr_valid(rcl_perr_valid),
    .cmp_bad       (cmp_bad),
    .cmp_pinned    (cmp_pinned),
    .cmp_act       (cmp_act)
);
