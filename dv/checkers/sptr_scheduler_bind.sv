// Binds the scheduler checker into every sptr_scheduler.
bind sptr_scheduler sptr_scheduler_checker u_scheduler_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .core_ready       (core_ready),
    .rx_job_announce  (rx_job_announce),
    .rx_job_valid     (rx_job_valid),
    .oot_rpt_valid    (oot_rpt_valid),
    .oot_rpt_handle   (oot_rpt_handle),
    .csr_xacc_req     (csr_xacc_req),
    .expo_xacc_done   (expo_xacc_done),
    .sched_job_valid  (sched_job_valid),
    .sched_job_kind   (sched_job_kind),
    .sched_rpt_valid  (sched_rpt_valid),
    .sched_rpt_handle (sched_rpt_handle),
    .sched_xacc_go    (sched_xacc_go),
    .sched_queue_level(sched_queue_level),
    .book_rpt         (book_rpt),
    .book_xacc        (book_xacc),
    .xacc_waiting     (xacc_waiting),
    .queue_push       (queue_push),
    .queue_pop        (queue_pop)
);
