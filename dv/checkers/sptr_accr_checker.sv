// Assertions on the pricing unit, bound to every instance of sptr_accr.
module sptr_accr_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_job_valid,
    input logic [39:0] rx_job_qty,
    input logic [31:0] rx_job_price,
    input logic [31:0] ins_coupon,
    input logic [ 2:0] ins_conv,
    input logic [ 1:0] ins_freq,
    input logic        date_valid,
    input logic [31:0] date_start,
    input logic [31:0] date_settle,
    input logic [17:0] date_act_days,
    input logic [ 8:0] date_period_days,
    input logic        accr_valid,
    input logic [63:0] accr_principal,
    input logic [63:0] accr_accrued,
    input logic [63:0] accr_notional
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [127:0] MILLION = 128'd1000000;
  localparam logic [AMOUNT_W-1:0] PRINCIPAL_MAX = 64'd4722366481765838;  // qty and price at maximum
  localparam logic [AMOUNT_W-1:0] ACCRUED_MAX = 64'h3321_5FCB_E51D_65A1;  // N = 2^18 - 1, D = 336

  // JOB HISTORY
  logic [J_ACCR_OUT-1:0] job_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_history <= '0;
    end else begin
      job_history <= {job_history[J_ACCR_OUT-2:0], rx_job_valid};
    end
  end

  // LATENCY AND KNOWN VALUES
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(accr_valid));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accr_valid == job_history[J_ACCR_OUT-1]);

  a_date_valid_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid == job_history[J_DATE_OUT-1]);

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_valid |-> !$isunknown(
      {rx_job_qty, rx_job_price, ins_coupon, ins_conv, ins_freq}
  ));

  a_dates_known :
  assert property (@(posedge clk) disable iff (!rst_n) date_valid |-> !$isunknown(
      {date_start, date_settle, date_act_days, date_period_days}
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) accr_valid |-> !$isunknown(
      {accr_principal, accr_accrued, accr_notional}
  ));

  // AMOUNTS
  a_notional_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    accr_valid |-> accr_notional == accr_principal + accr_accrued);

  a_principal_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    accr_valid |-> accr_principal <= PRINCIPAL_MAX);

  // EXACT AMOUNTS
  // The checker keeps each job's operands and recomputes both amounts from the formulas of
  // the Pricing section with 128-bit arithmetic.
  logic [127:0] principal_ref[J_ACCR_OUT];
  logic [ 39:0] qty_held     [J_ACCR_OUT];
  logic [ 31:0] coupon_held  [J_ACCR_OUT];
  logic [  2:0] conv_held    [J_ACCR_OUT];
  logic [  1:0] freq_held    [J_ACCR_OUT];
  logic [127:0] accrued_ref  [J_ACCR_OUT];
  logic         accrued_known[J_ACCR_OUT];

  function automatic int day_count(input logic [2:0] conv, input logic [31:0] start,
                                   input logic [31:0] settle, input logic [17:0] act_days);
    int y1, m1, d1, y2, m2, d2;
    y1 = int'(start[31:16]);
    m1 = int'(start[15:8]);
    d1 = int'(start[7:0]);
    y2 = int'(settle[31:16]);
    m2 = int'(settle[15:8]);
    d2 = int'(settle[7:0]);
    if (conv > CONV_30E_360) begin
      return int'(act_days);
    end
    if (d1 == 31) begin
      d1 = 30;
    end
    if (d2 == 31 && (conv == CONV_30E_360 || d1 == 30)) begin
      d2 = 30;
    end
    return 360 * (y2 - y1) + 30 * (m2 - m1) + (d2 - d1);
  endfunction

  function automatic logic [127:0] day_basis(input logic [2:0] conv, input logic [1:0] freq,
                                             input logic [8:0] period);
    case (conv)
      CONV_ACT_365: return 128'd365;
      CONV_ACT_ACT: begin
        case (freq)
          FREQ_1:  return 128'(period);
          FREQ_2:  return 128'(period) * 2;
          FREQ_4:  return 128'(period) * 4;
          default: return 128'(period) * 12;
        endcase
      end
      default: return 128'd360;
    endcase
  endfunction

  // Operands of the job whose dates are at the inputs, which stage J_DATE_OUT - 1 holds
  int           days_now;
  logic [127:0] basis_now;

  assign days_now  = day_count(conv_held[J_DATE_OUT-1], date_start, date_settle, date_act_days);
  assign basis_now = day_basis(conv_held[J_DATE_OUT-1], freq_held[J_DATE_OUT-1], date_period_days);

  always_ff @(posedge clk) begin
    principal_ref[0] <= (128'(rx_job_qty) * 128'(rx_job_price)) / MILLION;
    qty_held[0]      <= rx_job_qty;
    coupon_held[0]   <= ins_coupon;
    conv_held[0]     <= ins_conv;
    freq_held[0]     <= ins_freq;
    for (int k = 1; k < J_ACCR_OUT; k++) begin
      principal_ref[k] <= principal_ref[k-1];
      qty_held[k]      <= qty_held[k-1];
      coupon_held[k]   <= coupon_held[k-1];
      conv_held[k]     <= conv_held[k-1];
      freq_held[k]     <= freq_held[k-1];
      accrued_ref[k]   <= accrued_ref[k-1];
      accrued_known[k] <= accrued_known[k-1];
    end
    accrued_ref[J_DATE_OUT]   <= (128'(qty_held[J_DATE_OUT-1]) *
        128'(coupon_held[J_DATE_OUT-1]) * 128'(days_now)) / (basis_now * MILLION);
    accrued_known[J_DATE_OUT] <= conv_held[J_DATE_OUT-1] <= CONV_ACT_ACT && days_now >= 0 &&
        days_now < (1 << DAYNUM_W) && basis_now >= 336 && basis_now <= 372;
  end

  a_principal_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    accr_valid |-> 128'(accr_principal) == principal_ref[J_ACCR_OUT-1]);

  a_accrued_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    accr_valid && accrued_known[J_ACCR_OUT-1] |-> 128'(accr_accrued) == accrued_ref[J_ACCR_OUT-1]);

  a_accrued_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    accr_valid && accrued_known[J_ACCR_OUT-1] |-> accr_accrued <= ACCRUED_MAX);

  // COVERAGE
  c_job_out :
  cover property (@(posedge clk) disable iff (!rst_n) accr_valid);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) accr_valid ##1 accr_valid);

endmodule
