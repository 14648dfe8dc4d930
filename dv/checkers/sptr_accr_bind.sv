// Binds the pricing checker into every sptr_accr.
bind sptr_accr sptr_accr_checker u_accr_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_job_valid    (rx_job_valid),
    .rx_job_qty      (rx_job_qty),
    .rx_job_price    (rx_job_price),
    .ins_coupon      (ins_coupon),
    .ins_conv        (ins_conv),
    .ins_freq        (ins_freq),
    .date_valid      (date_valid),
    .date_start      (date_start),
    .date_settle     (date_settle),
    .date_act_days   (date_act_days),
    .date_period_days(date_period_days),
    .accr_valid      (accr_valid),
    .accr_principal  (accr_principal),
    .accr_accrued    (accr_accrued),
    .accr_notional   (accr_notional)
);
