// Assertions on the calendar unit, bound to every instance of sptr_date.
module sptr_date_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_job_valid,
    input logic [31:0] rx_job_settle,
    input logic [31:0] csr_busdate,
    input logic [31:0] ins_mat,
    input logic [31:0] ins_dated,
    input logic [31:0] ins_first,
    input logic [ 1:0] ins_freq,
    input logic        ins_eom,
    input logic        date_valid,
    input logic        date_settle_ok,
    input logic        date_bus_ok,
    input logic        date_table_ok,
    input logic        date_before_dated,
    input logic        date_before_first,
    input logic        date_early,
    input logic        date_late,
    input logic        date_weekend,
    input logic        date_matured,
    input logic [17:0] date_settle_dn,
    input logic [ 2:0] date_settle_wd,
    input logic [31:0] date_prev,
    input logic [31:0] date_next,
    input logic [31:0] date_start,
    input logic [31:0] date_settle,
    input logic [17:0] date_act_days,
    input logic [ 8:0] date_period_days
);

  // Shared localparam files, of which this checker uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_stage.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [DAYNUM_W-1:0] LAST_DAYNUM = 18'd146096;  // 2299-12-31
  localparam logic [8:0] PERIOD_MIN = 9'd28;
  localparam logic [8:0] PERIOD_MAX = 9'd366;
  localparam logic [7:0] MONTH_END_MIN = 8'd28;

  // SHORTEST AND LONGEST PERIOD BY FREQUENCY CODE
  function automatic logic period_fits(input logic [1:0] freq, input logic [8:0] days);
    case (freq)
      2'd0: return days >= 9'd365 && days <= 9'd366;
      2'd1: return days >= 9'd181 && days <= 9'd184;
      2'd2: return days >= 9'd89 && days <= 9'd92;
      default: return days >= 9'd28 && days <= 9'd31;
    endcase
  endfunction

  // JOB HISTORY
  logic [J_DATE_OUT-1:0] job_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_history <= '0;
    end else begin
      job_history <= {job_history[J_DATE_OUT-2:0], rx_job_valid};
    end
  end

  wire dates_ok = date_valid && date_settle_ok && date_table_ok;

  // LATENCY AND KNOWN VALUES
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(date_valid));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid == job_history[J_DATE_OUT-1]);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid |-> !$isunknown(
      {
        date_settle_ok,
        date_bus_ok,
        date_table_ok,
        date_before_dated,
        date_before_first,
        date_early,
        date_late,
        date_weekend,
        date_matured,
        date_settle_dn,
        date_settle_wd,
        date_prev,
        date_next,
        date_start,
        date_settle,
        date_act_days,
        date_period_days
      }
  ));

  a_settle_passed :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid |-> date_settle == $past(
      rx_job_settle, J_DATE_OUT
  ));

  // WEEKDAY AND WINDOW
  a_weekday_range :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid |-> date_settle_wd < 3'd7);

  a_weekend :
  assert property (@(posedge clk) disable iff (!rst_n)
      date_valid |-> date_weekend == (date_settle_wd >= 3'd5));

  a_window_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid |-> !(date_early && date_late));

  a_daynum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      date_valid && date_settle_ok |-> date_settle_dn <= LAST_DAYNUM);

  a_weekday_of_daynum :
  assert property (@(posedge clk) disable iff (!rst_n)
      date_valid && date_settle_ok |-> 32'(date_settle_wd) == 32'(date_settle_dn) % 7);

  a_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      date_valid && date_settle_ok && date_bus_ok |->
      date_early == (date_settle < $past(
      csr_busdate, J_DATE_OUT
  )));

  // ORDER AGAINST THE INSTRUMENT DATES
  a_matured :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok |-> date_matured == (date_settle >= $past(
      ins_mat, J_DATE_OUT
  )));

  a_before_dated :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok |-> date_before_dated == (date_settle < $past(
      ins_dated, J_DATE_OUT
  )));

  a_before_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok |-> date_before_first == (date_settle < $past(
      ins_first, J_DATE_OUT
  )));

  // COUPON PERIOD
  // Date words order as dates whenever their fields are in range, derived dates included.
  a_coupon_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok |-> date_prev <= date_settle && date_settle < date_next);

  a_period_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok |-> date_period_days >= PERIOD_MIN && date_period_days <= PERIOD_MAX);

  a_period_frequency :
  assert property (@(posedge clk) disable iff (!rst_n) dates_ok |-> period_fits(
      $past(ins_freq, J_DATE_OUT), date_period_days
  ));

  a_month_end_days :
  assert property (@(posedge clk) disable iff (!rst_n) dates_ok && $past(
      ins_eom, J_DATE_OUT
  ) |-> date_prev[7:0] >= MONTH_END_MIN && date_next[7:0] >= MONTH_END_MIN);

  a_clamped_days :
  assert property (@(posedge clk) disable iff (!rst_n) dates_ok && !$past(
      ins_eom, J_DATE_OUT
  ) |-> date_prev[7:0] <= $past(
      ins_mat[7:0], J_DATE_OUT
  ) && date_next[7:0] <= $past(
      ins_mat[7:0], J_DATE_OUT
  ));

  a_start_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok |-> date_start == (date_before_first ? $past(
      ins_dated, J_DATE_OUT
  ) : date_prev));

  a_accrual_in_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      dates_ok && !date_before_first |-> 9'(date_act_days) < date_period_days &&
      date_act_days < 18'(date_period_days));

endmodule
