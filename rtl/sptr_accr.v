// Principal, accrued interest and notional of one job a cycle, exact to the cent.
module sptr_accr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rx_job_valid,
    input  wire [39:0] rx_job_qty,
    input  wire [31:0] rx_job_price,
    input  wire [31:0] ins_coupon,
    input  wire [ 2:0] ins_conv,
    input  wire [ 1:0] ins_freq,
    input  wire        date_valid,
    input  wire [31:0] date_start,
    input  wire [31:0] date_settle,
    input  wire [17:0] date_act_days,
    input  wire [ 8:0] date_period_days,
    output wire        accr_valid,
    output wire [63:0] accr_principal,
    output wire [63:0] accr_accrued,
    output wire [63:0] accr_notional
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam PROD_W = QTY_W + PRICE_W;  // qty x price and qty x coupon
  localparam SCALE_SHIFT = 6;  // 10^6 = 2^6 x 15625
  localparam SCALE = 15625;
  localparam DAYS_W = DAYNUM_W;  // N
  localparam BASIS_W = 9;  // D
  localparam PERIOD_W = 9;  // days from the previous to the next coupon date
  localparam BASIS_FULL_W = 13;  // f x period before the range check
  localparam NUMER_W = PROD_W + DAYS_W;  // qty x coupon x N
  localparam DIVIDEND_W = NUMER_W - SCALE_SHIFT;
  localparam RECIP_W = 64;
  localparam RECIP_SHIFT = 86;
  localparam DIVISOR_W = 23;  // 15625 x D
  localparam ACCR_CUT = 4;  // partial-product diagonals below 2^64 are left out
  localparam ACCR_LOW = 16 * ACCR_CUT;
  localparam ACCR_W = DIVIDEND_W + RECIP_W - ACCR_LOW;
  localparam ACCR_Q_W = DIVIDEND_W + RECIP_W - RECIP_SHIFT;
  localparam ACCR_TEST_W = DIVISOR_W + 1;
  localparam PRIN_DIVIDEND_W = PROD_W - SCALE_SHIFT;
  localparam PRIN_RECIP_W = 55;
  localparam PRIN_SHIFT = 68;
  localparam [PRIN_RECIP_W-1:0] PRIN_RECIP = 55'd18889465931478580;  // floor(2^68 / 15625)
  localparam PRIN_CUT = 3;
  localparam PRIN_LOW = 16 * PRIN_CUT;
  localparam PRIN_W = PRIN_DIVIDEND_W + PRIN_RECIP_W - PRIN_LOW;
  localparam PRIN_Q_W = PRIN_DIVIDEND_W + PRIN_RECIP_W - PRIN_SHIFT;
  localparam PRIN_DIV_W = 14;
  localparam PRIN_TEST_W = 17;
  localparam HALF_W = AMOUNT_W / 2;

  // DAY COUNT CONSTANTS
  localparam [DAY_W-1:0] DAY_30 = 8'd30;
  localparam [DAY_W-1:0] DAY_31 = 8'd31;
  localparam [BASIS_FULL_W-1:0] BASIS_360 = 13'd360;
  localparam [BASIS_FULL_W-1:0] BASIS_365 = 13'd365;
  localparam [BASIS_FULL_W-1:0] BASIS_MIN = 13'd336;  // first word of the reciprocal table
  localparam [BASIS_FULL_W-1:0] BASIS_MAX = 13'd372;  // last word of the reciprocal table

  // STAGES
  // Each name is the job stage in which a registered result is first seen.
  localparam MUL_LAT = 2;
  localparam CPA_LAT = 3;  // every resolved width here is 65 to 96 bits
  localparam FIX_LAT = 3;
  localparam PROD_LAT = 1 + MUL_LAT + CPA_LAT;  // j6
  localparam PRIN_LAT = PROD_LAT + MUL_LAT + CPA_LAT + FIX_LAT + 1;  // j15
  localparam ROM_LAT = J_DATE_OUT + 3;  // j13
  localparam DAYS_LAT = J_DATE_OUT + 4;  // j14
  localparam NUMER_LAT = DAYS_LAT + MUL_LAT + CPA_LAT;  // j19
  localparam QUOT_LAT = NUMER_LAT + MUL_LAT + CPA_LAT;  // j24
  localparam FIXED_LAT = QUOT_LAT + FIX_LAT;  // j27, three stages ahead of J_ACCR_OUT

  // VALID PIPELINE
  reg [J_ACCR_OUT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {J_ACCR_OUT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[J_ACCR_OUT-2:0], rx_job_valid};
    end
  end

  assign accr_valid = valid_pipe[J_ACCR_OUT-1];

  // JOB CAPTURE
  reg [   QTY_W-1:0] qty_j1;
  reg [ PRICE_W-1:0] price_j1;
  reg [COUPON_W-1:0] coupon_j1;
  reg [  CONV_W-1:0] conv_j1;
  reg [  FREQ_W-1:0] freq_j1;

  // Operands are held between jobs to save switching in the multipliers.
  always @(posedge clk) begin
    if (rx_job_valid) begin
      qty_j1    <= rx_job_qty;
      price_j1  <= rx_job_price;
      coupon_j1 <= ins_coupon;
      conv_j1   <= ins_conv;
      freq_j1   <= ins_freq;
    end
  end

  // QTY X PRICE AND QTY X COUPON
  wire [PROD_W-1:0] gross_sum_j3;
  wire [PROD_W-1:0] gross_carry_j3;
  wire [PROD_W-1:0] face_sum_j3;
  wire [PROD_W-1:0] face_carry_j3;
  // Bits 5:0 lie below the factor 2^6 of the divisor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] gross_j6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PROD_W-1:0] face_j6;

  sptr_accr_mul #(
      .A_W(QTY_W),
      .B_W(PRICE_W),
      .CUT(0)
  ) u_gross_mul (
      .clk      (clk),
      .mul_a    (qty_j1),
      .mul_b    (price_j1),
      .mul_sum  (gross_sum_j3),
      .mul_carry(gross_carry_j3)
  );

  sptr_accr_cpa #(
      .WIDTH(PROD_W)
  ) u_gross_cpa (
      .clk      (clk),
      .cpa_sum  (gross_sum_j3),
      .cpa_carry(gross_carry_j3),
      .cpa_total(gross_j6)
  );

  sptr_accr_mul #(
      .A_W(QTY_W),
      .B_W(COUPON_W),
      .CUT(0)
  ) u_face_mul (
      .clk      (clk),
      .mul_a    (qty_j1),
      .mul_b    (coupon_j1),
      .mul_sum  (face_sum_j3),
      .mul_carry(face_carry_j3)
  );

  sptr_accr_cpa #(
      .WIDTH(PROD_W)
  ) u_face_cpa (
      .clk      (clk),
      .cpa_sum  (face_sum_j3),
      .cpa_carry(face_carry_j3),
      .cpa_total(face_j6)
  );

  // PRINCIPAL ESTIMATE
  // The low six bits of qty x price are dropped before the division by 15625, which leaves
  // the quotient by 10^6 unchanged.
  wire [PRIN_DIVIDEND_W-1:0] prin_dividend_j6 = gross_j6[PROD_W-1:SCALE_SHIFT];
  // Columns below the kept diagonals are zero, and bits under PRIN_SHIFT are the fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRIN_DIVIDEND_W+PRIN_RECIP_W-1:0] prin_sum_j8;
  wire [PRIN_DIVIDEND_W+PRIN_RECIP_W-1:0] prin_carry_j8;
  wire [PRIN_W-1:0] prin_total_j11;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRIN_TEST_W-1:0] prin_num_j11;

  sptr_accr_mul #(
      .A_W(PRIN_DIVIDEND_W),
      .B_W(PRIN_RECIP_W),
      .CUT(PRIN_CUT)
  ) u_prin_mul (
      .clk      (clk),
      .mul_a    (prin_dividend_j6),
      .mul_b    (PRIN_RECIP),
      .mul_sum  (prin_sum_j8),
      .mul_carry(prin_carry_j8)
  );

  sptr_accr_cpa #(
      .WIDTH(PRIN_W)
  ) u_prin_cpa (
      .clk      (clk),
      .cpa_sum  (prin_sum_j8[PRIN_DIVIDEND_W+PRIN_RECIP_W-1:PRIN_LOW]),
      .cpa_carry(prin_carry_j8[PRIN_DIVIDEND_W+PRIN_RECIP_W-1:PRIN_LOW]),
      .cpa_total(prin_total_j11)
  );

  sptr_delay #(
      .WIDTH(PRIN_TEST_W),
      .DEPTH(MUL_LAT + CPA_LAT)
  ) u_prin_num_delay (
      .clk      (clk),
      .delay_in (prin_dividend_j6[PRIN_TEST_W-1:0]),
      .delay_out(prin_num_j11)
  );

  // PRINCIPAL CORRECTION
  wire [PRIN_Q_W-1:0] prin_quot_j14;
  wire [PRIN_Q_W-1:0] prin_inc_j14;
  wire                prin_low_j14;
  reg  [PRIN_Q_W-1:0] principal_j15;
  wire [PRIN_Q_W-1:0] principal_j27;

  sptr_accr_fix #(
      .QUOT_W(PRIN_Q_W),
      .TEST_W(PRIN_TEST_W),
      .DIV_W (PRIN_DIV_W)
  ) u_prin_fix (
      .clk         (clk),
      .fix_quot    (prin_total_j11[PRIN_W-1:PRIN_SHIFT-PRIN_LOW]),
      .fix_num     (prin_num_j11),
      .fix_divisor (SCALE[PRIN_DIV_W-1:0]),
      .fix_quot_out(prin_quot_j14),
      .fix_quot_inc(prin_inc_j14),
      .fix_low     (prin_low_j14)
  );

  always @(posedge clk) begin
    principal_j15 <= prin_low_j14 ? prin_inc_j14 : prin_quot_j14;
  end

  sptr_delay #(
      .WIDTH(PRIN_Q_W),
      .DEPTH(FIXED_LAT - PRIN_LAT)
  ) u_principal_delay (
      .clk      (clk),
      .delay_in (principal_j15),
      .delay_out(principal_j27)
  );

  // DATE CAPTURE
  wire [CONV_W-1:0] conv_j10;
  wire [FREQ_W-1:0] freq_j10;
  reg [CONV_W-1:0] conv_j11;
  reg [FREQ_W-1:0] freq_j11;
  reg [YEAR_W-1:0] start_year_j11;
  reg [MONTH_W-1:0] start_month_j11;
  reg [DAY_W-1:0] start_day_j11;
  reg [YEAR_W-1:0] settle_year_j11;
  reg [MONTH_W-1:0] settle_month_j11;
  reg [DAY_W-1:0] settle_day_j11;
  reg [DAYS_W-1:0] act_days_j11;
  reg [PERIOD_W-1:0] period_days_j11;

  sptr_delay #(
      .WIDTH(CONV_W + FREQ_W),
      .DEPTH(J_DATE_OUT - 1)
  ) u_code_delay (
      .clk      (clk),
      .delay_in ({conv_j1, freq_j1}),
      .delay_out({conv_j10, freq_j10})
  );

  always @(posedge clk) begin
    if (date_valid) begin
      conv_j11         <= conv_j10;
      freq_j11         <= freq_j10;
      start_year_j11   <= date_start[DATE_YEAR_LSB+:YEAR_W];
      start_month_j11  <= date_start[DATE_MONTH_LSB+:MONTH_W];
      start_day_j11    <= date_start[DATE_DAY_LSB+:DAY_W];
      settle_year_j11  <= date_settle[DATE_YEAR_LSB+:YEAR_W];
      settle_month_j11 <= date_settle[DATE_MONTH_LSB+:MONTH_W];
      settle_day_j11   <= date_settle[DATE_DAY_LSB+:DAY_W];
      act_days_j11     <= date_act_days;
      period_days_j11  <= date_period_days;
    end
  end

  // 30/360 DAY DIFFERENCES AND DAY BASIS
  // Differences are kept modulo 2^18, the width of N, because N itself is never negative.
  wire bond_basis_j11 = (conv_j11 == CONV_30_360);
  wire day1_cut_j11 = (start_day_j11 == DAY_31);
  wire [DAY_W-1:0] day1_j11 = day1_cut_j11 ? DAY_30 : start_day_j11;
  wire day2_cut_j11 = (settle_day_j11 == DAY_31) && (!bond_basis_j11 || (day1_j11 == DAY_30));
  wire [DAY_W-1:0] day2_j11 = day2_cut_j11 ? DAY_30 : settle_day_j11;
  wire [BASIS_FULL_W-1:0] period_x12_j11 = {1'b0, period_days_j11, 3'b000} +
      {2'b00, period_days_j11, 2'b00};
  reg [BASIS_FULL_W-1:0] basis_full_j11;
  // Only the bits that reach 360 y + 30 m modulo 2^18 are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DAYS_W-1:0] diff_years_j12;
  reg [DAYS_W-1:0] diff_months_j12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DAYS_W-1:0] diff_days_j12;
  reg [BASIS_FULL_W-1:0] basis_full_j12;
  reg actual_j12;
  reg [DAYS_W-1:0] act_days_j12;

  always @* begin
    case (freq_j11)
      FREQ_1:  basis_full_j11 = {4'd0, period_days_j11};
      FREQ_2:  basis_full_j11 = {3'd0, period_days_j11, 1'b0};
      FREQ_4:  basis_full_j11 = {2'd0, period_days_j11, 2'b00};
      default: basis_full_j11 = period_x12_j11;
    endcase
    if (conv_j11 == CONV_ACT_365) begin
      basis_full_j11 = BASIS_365;
    end else if (conv_j11 != CONV_ACT_ACT) begin
      basis_full_j11 = BASIS_360;
    end
  end

  always @(posedge clk) begin
    diff_years_j12  <= {{(DAYS_W - YEAR_W) {1'b0}}, settle_year_j11} -
        {{(DAYS_W - YEAR_W) {1'b0}}, start_year_j11};
    diff_months_j12 <= {{(DAYS_W - MONTH_W) {1'b0}}, settle_month_j11} -
        {{(DAYS_W - MONTH_W) {1'b0}}, start_month_j11};
    diff_days_j12 <= {{(DAYS_W - DAY_W) {1'b0}}, day2_j11} - {{(DAYS_W - DAY_W) {1'b0}}, day1_j11};
    basis_full_j12 <= basis_full_j11;
    actual_j12 <= (conv_j11 != CONV_30_360) && (conv_j11 != CONV_30E_360);
    act_days_j12 <= act_days_j11;
  end

  // 30/360 DAY COUNT, CARRY-SAVE
  // 360 y + 30 m + d as the rows y<<8, y<<6, y<<5, y<<3, m<<5, -(m<<1) and d. The +1 of
  // the negated row sits in the empty low bit of the first row.
  wire [DAYS_W-1:0] count_row_0 = {diff_years_j12[DAYS_W-9:0], 8'd1};
  wire [DAYS_W-1:0] count_row_1 = {diff_years_j12[DAYS_W-7:0], 6'd0};
  wire [DAYS_W-1:0] count_row_2 = {diff_years_j12[DAYS_W-6:0], 5'd0};
  wire [DAYS_W-1:0] count_row_3 = {diff_years_j12[DAYS_W-4:0], 3'd0};
  wire [DAYS_W-1:0] count_row_4 = {diff_months_j12[DAYS_W-6:0], 5'd0};
  wire [DAYS_W-1:0] count_row_5 = ~{diff_months_j12[DAYS_W-2:0], 1'b0};
  wire [DAYS_W-1:0] count_row_6 = diff_days_j12;
  wire [DAYS_W-1:0] count_sum_a = count_row_0 ^ count_row_1 ^ count_row_2;
  wire [DAYS_W-1:0] count_carry_a = {
    ((count_row_0 & count_row_1) | (count_row_0 & count_row_2) | (count_row_1 & count_row_2)) << 1
  };
  wire [DAYS_W-1:0] count_sum_b = count_row_3 ^ count_row_4 ^ count_row_5;
  wire [DAYS_W-1:0] count_carry_b = {
    ((count_row_3 & count_row_4) | (count_row_3 & count_row_5) | (count_row_4 & count_row_5)) << 1
  };
  wire [DAYS_W-1:0] count_sum_c = count_sum_a ^ count_carry_a ^ count_sum_b;
  wire [DAYS_W-1:0] count_carry_c = {
    ((count_sum_a & count_carry_a) | (count_sum_a & count_sum_b) | (count_carry_a & count_sum_b))
        << 1
  };
  wire [DAYS_W-1:0] count_sum_d = count_carry_b ^ count_row_6 ^ count_sum_c;
  wire [DAYS_W-1:0] count_carry_d = {
    ((count_carry_b & count_row_6) | (count_carry_b & count_sum_c) | (count_row_6 & count_sum_c))
        << 1
  };
  wire [DAYS_W-1:0] count_sum_e = count_sum_d ^ count_carry_d ^ count_carry_c;
  wire [DAYS_W-1:0] count_carry_e = {
    ((count_sum_d & count_carry_d) | (count_sum_d & count_carry_c) | (count_carry_d & count_carry_c))
        << 1
  };
  reg [DAYS_W-1:0] count_sum_j13;
  reg [DAYS_W-1:0] count_carry_j13;
  reg actual_j13;
  reg [DAYS_W-1:0] act_days_j13;

  always @(posedge clk) begin
    count_sum_j13   <= count_sum_e;
    count_carry_j13 <= count_carry_e;
    actual_j13      <= actual_j12;
    act_days_j13    <= act_days_j12;
  end

  // RECIPROCAL
  // A basis outside 336 to 372 can come only from a rejected order and reads the 360 word.
  wire basis_in_range_j12 = (basis_full_j12 >= BASIS_MIN) && (basis_full_j12 <= BASIS_MAX);
  wire [BASIS_W-1:0] basis_j12 = basis_in_range_j12 ? basis_full_j12[BASIS_W-1:0] :
      BASIS_360[BASIS_W-1:0];
  wire [RECIP_W-1:0] recip_j12;
  wire [DIVISOR_W-1:0] divisor_j12;
  reg [RECIP_W-1:0] recip_j13;
  reg [DIVISOR_W-1:0] divisor_j13;

  sptr_accr_recip_rom u_recip_rom (
      .rom_basis  (basis_j12),
      .rom_recip  (recip_j12),
      .rom_divisor(divisor_j12)
  );

  always @(posedge clk) begin
    recip_j13   <= recip_j12;
    divisor_j13 <= divisor_j12;
  end

  // DAY COUNT
  reg [DAYS_W-1:0] days_j14;

  always @(posedge clk) begin
    days_j14 <= actual_j13 ? act_days_j13 : count_sum_j13 + count_carry_j13;
  end

  // QTY X COUPON X N
  wire [ PROD_W-1:0] face_j14;
  wire [NUMER_W-1:0] numer_sum_j16;
  wire [NUMER_W-1:0] numer_carry_j16;
  // Bits 5:0 lie below the factor 2^6 of the divisor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUMER_W-1:0] numer_j19;
  /* verilator lint_on UNUSEDSIGNAL */

  sptr_delay #(
      .WIDTH(PROD_W),
      .DEPTH(DAYS_LAT - PROD_LAT)
  ) u_face_delay (
      .clk      (clk),
      .delay_in (face_j6),
      .delay_out(face_j14)
  );

  sptr_accr_mul #(
      .A_W(PROD_W),
      .B_W(DAYS_W),
      .CUT(0)
  ) u_numer_mul (
      .clk      (clk),
      .mul_a    (face_j14),
      .mul_b    (days_j14),
      .mul_sum  (numer_sum_j16),
      .mul_carry(numer_carry_j16)
  );

  sptr_accr_cpa #(
      .WIDTH(NUMER_W)
  ) u_numer_cpa (
      .clk      (clk),
      .cpa_sum  (numer_sum_j16),
      .cpa_carry(numer_carry_j16),
      .cpa_total(numer_j19)
  );

  // ACCRUED ESTIMATE
  wire [        DIVIDEND_W-1:0] dividend_j19 = numer_j19[NUMER_W-1:SCALE_SHIFT];
  wire [           RECIP_W-1:0] recip_j19;
  // Columns below the kept diagonals are zero, and bits under RECIP_SHIFT are the fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIVIDEND_W+RECIP_W-1:0] accr_sum_j21;
  wire [DIVIDEND_W+RECIP_W-1:0] accr_carry_j21;
  wire [            ACCR_W-1:0] accr_total_j24;
  /* verilator lint_on UNUSEDSIGNAL */

  sptr_delay #(
      .WIDTH(RECIP_W),
      .DEPTH(NUMER_LAT - ROM_LAT)
  ) u_recip_delay (
      .clk      (clk),
      .delay_in (recip_j13),
      .delay_out(recip_j19)
  );

  sptr_accr_mul #(
      .A_W(DIVIDEND_W),
      .B_W(RECIP_W),
      .CUT(ACCR_CUT)
  ) u_accr_mul (
      .clk      (clk),
      .mul_a    (dividend_j19),
      .mul_b    (recip_j19),
      .mul_sum  (accr_sum_j21),
      .mul_carry(accr_carry_j21)
  );

  sptr_accr_cpa #(
      .WIDTH(ACCR_W)
  ) u_accr_cpa (
      .clk      (clk),
      .cpa_sum  (accr_sum_j21[DIVIDEND_W+RECIP_W-1:ACCR_LOW]),
      .cpa_carry(accr_carry_j21[DIVIDEND_W+RECIP_W-1:ACCR_LOW]),
      .cpa_total(accr_total_j24)
  );

  // ACCRUED CORRECTION
  wire [ACCR_TEST_W-1:0] accr_num_j24;
  wire [  DIVISOR_W-1:0] divisor_j24;
  wire [   ACCR_Q_W-1:0] accr_quot_j27;
  wire [   ACCR_Q_W-1:0] accr_inc_j27;
  wire                   accr_low_j27;

  sptr_delay #(
      .WIDTH(ACCR_TEST_W),
      .DEPTH(QUOT_LAT - NUMER_LAT)
  ) u_accr_num_delay (
      .clk      (clk),
      .delay_in (dividend_j19[ACCR_TEST_W-1:0]),
      .delay_out(accr_num_j24)
  );

  sptr_delay #(
      .WIDTH(DIVISOR_W),
      .DEPTH(QUOT_LAT - ROM_LAT)
  ) u_divisor_delay (
      .clk      (clk),
      .delay_in (divisor_j13),
      .delay_out(divisor_j24)
  );

  sptr_accr_fix #(
      .QUOT_W(ACCR_Q_W),
      .TEST_W(ACCR_TEST_W),
      .DIV_W (DIVISOR_W)
  ) u_accr_fix (
      .clk         (clk),
      .fix_quot    (accr_total_j24[ACCR_W-1:RECIP_SHIFT-ACCR_LOW]),
      .fix_num     (accr_num_j24),
      .fix_divisor (divisor_j24),
      .fix_quot_out(accr_quot_j27),
      .fix_quot_inc(accr_inc_j27),
      .fix_low     (accr_low_j27)
  );

  // NOTIONAL
  // The correction of the accrued estimate enters the low half as its carry-in.
  wire [AMOUNT_W-1:0] principal_ext_j27 = {{(AMOUNT_W - PRIN_Q_W) {1'b0}}, principal_j27};
  wire [AMOUNT_W-1:0] accr_quot_ext_j27 = {{(AMOUNT_W - ACCR_Q_W) {1'b0}}, accr_quot_j27};
  wire [AMOUNT_W-1:0] accr_inc_ext_j27 = {{(AMOUNT_W - ACCR_Q_W) {1'b0}}, accr_inc_j27};
  reg  [AMOUNT_W-1:0] principal_j28;
  reg  [AMOUNT_W-1:0] accrued_j28;
  reg  [  HALF_W-1:0] notional_lo_j28;
  reg                 notional_carry_j28;
  reg  [  HALF_W-1:0] notional_hi_addend_j28;
  reg  [AMOUNT_W-1:0] principal_j29;
  reg  [AMOUNT_W-1:0] accrued_j29;
  reg  [AMOUNT_W-1:0] notional_j29;
  reg  [AMOUNT_W-1:0] principal_j30;
  reg  [AMOUNT_W-1:0] accrued_j30;
  reg  [AMOUNT_W-1:0] notional_j30;

  always @(posedge clk) begin
    principal_j28 <= principal_ext_j27;
    accrued_j28 <= accr_low_j27 ? accr_inc_ext_j27 : accr_quot_ext_j27;
    {notional_carry_j28, notional_lo_j28} <= {1'b0, principal_ext_j27[HALF_W-1:0]} +
        {1'b0, accr_quot_ext_j27[HALF_W-1:0]} + {{HALF_W{1'b0}}, accr_low_j27};
    notional_hi_addend_j28 <= accr_quot_ext_j27[AMOUNT_W-1:HALF_W];
  end

  always @(posedge clk) begin
    principal_j29 <= principal_j28;
    accrued_j29 <= accrued_j28;
    notional_j29 <= {
      principal_j28[AMOUNT_W-1:HALF_W] + notional_hi_addend_j28 +
          {{(HALF_W - 1) {1'b0}}, notional_carry_j28},
      notional_lo_j28
    };
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    principal_j30 <= principal_j29;
    accrued_j30   <= accrued_j29;
    notional_j30  <= notional_j29;
  end

  assign accr_principal = principal_j30;
  assign accr_accrued   = accrued_j30;
  assign accr_notional  = notional_j30;

endmodule
