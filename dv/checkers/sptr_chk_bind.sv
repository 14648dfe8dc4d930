// Binds the decision checker into every sptr_chk.
bind sptr_chk sptr_chk_checker #(
    .ACCT_AW(ACCT_AW)
) u_chk_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .chk_sweep_done   (chk_sweep_done),
    .rx_job_valid     (rx_job_valid),
    .csr_kill_global  (csr_kill_global),
    .csr_inject_bkt   (csr_inject_bkt),
    .chk_inject_used  (chk_inject_used),
    .date_valid       (date_valid),
    .accr_valid       (accr_valid),
    .chk_other_ok     (chk_other_ok),
    .expo_acct_ok     (expo_acct_ok),
    .expo_iss_ok      (expo_iss_ok),
    .expo_perr        (expo_perr),
    .chk_dec_valid    (chk_dec_valid),
    .chk_dec_pass     (chk_dec_pass),
    .chk_dec_reason   (chk_dec_reason),
    .chk_dec_principal(chk_dec_principal),
    .chk_dec_accrued  (chk_dec_accrued),
    .chk_perr_valid   (chk_perr_valid),
    .chk_perr_table   (chk_perr_table),
    .chk_perr_index   (chk_perr_index),
    .bkt_wr           (bkt_wr),
    .bkt_wr_level     (bkt_wr_word[BKT_LEVEL_LSB+:TOKEN_W]),
    .r32_level        (r32_level),
    .bkt_burst        (bkt_burst),
    .dec_pass         (dec_pass)
);
