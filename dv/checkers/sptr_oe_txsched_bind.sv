// Binds the scheduler checker into every sptr_oe_txsched.
bind sptr_oe_txsched sptr_oe_txsched_checker #(
    .SESS_AW(SESS_AW)
) u_txsched_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .lq_valid         (lq_valid),
    .lq_complete      (lq_complete),
    .lq_outcome       (lq_outcome),
    .lq_pop           (lq_pop),
    .frm_ready        (frm_ready),
    .frm_fate_valid   (frm_fate_valid),
    .frm_msg_open     (frm_msg_open),
    .frm_sts_room     (frm_sts_room),
    .ctl_req_ack      (ctl_req_ack),
    .ctl_req_syn      (ctl_req_syn),
    .ctl_req_fin      (ctl_req_fin),
    .ctl_req_rst      (ctl_req_rst),
    .ctl_req_probe    (ctl_req_probe),
    .sched_go         (sched_go),
    .sched_cls        (sched_cls),
    .sched_sess       (sched_sess),
    .sched_kind       (sched_kind),
    .sched_res        (sched_res),
    .sched_res_outcome(sched_res_outcome),
    .sched_ctl_sent   (sched_ctl_sent),
    .sched_cyc        (sched_cyc),
    .open_count       (open_count),
    .open_push        (open_push),
    .open_pop         (open_pop)
);
