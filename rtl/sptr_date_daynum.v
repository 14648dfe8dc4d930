// Serial day number of a calendar date in three stages, 1600-03-01 being day 1.
module sptr_date_daynum (
    input  wire        clk,
    input  wire [ 9:0] year_low,  // year bits 9:0
    input  wire [ 3:0] month,
    input  wire [ 4:0] day,
    output reg  [17:0] serial     // three cycles after the date
);

  // Shared localparam files, of which this unit uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The March-based year counts from 1600 and is exact for 1899 to 2300, so every derived
  // coupon date fits. Day numbers stay positive and fit 18 bits over that span.
  localparam SHIFTED_YEAR_W = 10;
  localparam MONTH_OFS_W = 9;
  localparam CENTURY_W = 3;
  localparam MONTH_DAY_W = 5;
  localparam [SHIFTED_YEAR_W-1:0] YEAR_BIAS = 10'd448;  // -1600 modulo 1024

  // STAGE A: SHIFTED YEAR AND DAY OF YEAR
  reg  [SHIFTED_YEAR_W-1:0] shifted_year_a;
  reg  [   MONTH_OFS_W-1:0] year_day_a;
  reg  [   MONTH_OFS_W-1:0] month_offset;
  wire                      early_month = (month == 4'd1) || (month == 4'd2);

  always @(*) begin
    case (month)
      4'd3:    month_offset = 9'd0;
      4'd4:    month_offset = 9'd31;
      4'd5:    month_offset = 9'd61;
      4'd6:    month_offset = 9'd92;
      4'd7:    month_offset = 9'd122;
      4'd8:    month_offset = 9'd153;
      4'd9:    month_offset = 9'd184;
      4'd10:   month_offset = 9'd214;
      4'd11:   month_offset = 9'd245;
      4'd12:   month_offset = 9'd275;
      4'd1:    month_offset = 9'd306;
      4'd2:    month_offset = 9'd337;
      default: month_offset = 9'd0;
    endcase
  end

  always @(posedge clk) begin
    shifted_year_a <= year_low + YEAR_BIAS - {{(SHIFTED_YEAR_W - 1) {1'b0}}, early_month};
    year_day_a     <= month_offset + {{(MONTH_OFS_W - MONTH_DAY_W) {1'b0}}, day};
  end

  // STAGE B: YEAR PRODUCTS AND CENTURY CORRECTION
  // The correction is floor(y/100) - floor(y/400) for the shifted year y.
  reg  [ DAYNUM_W-1:0] year_high_b;
  reg  [ DAYNUM_W-1:0] year_low_b;
  reg  [ DAYNUM_W-1:0] day_term_b;
  reg  [CENTURY_W-1:0] century_fix;
  wire [ DAYNUM_W-1:0] year_wide = {{(DAYNUM_W - SHIFTED_YEAR_W) {1'b0}}, shifted_year_a};

  always @(*) begin
    if (shifted_year_a < 10'd300) begin
      century_fix = 3'd2;
    end else if (shifted_year_a < 10'd500) begin
      century_fix = 3'd3;
    end else if (shifted_year_a < 10'd600) begin
      century_fix = 3'd4;
    end else if (shifted_year_a < 10'd700) begin
      century_fix = 3'd5;
    end else begin
      century_fix = 3'd6;
    end
  end

  always @(posedge clk) begin
    year_high_b <= (year_wide << 8) + (year_wide << 6) + (year_wide << 5);
    year_low_b <= (year_wide << 3) + (year_wide << 2) + year_wide + (year_wide >> 2);
    day_term_b  <= {{(DAYNUM_W - MONTH_OFS_W) {1'b0}}, year_day_a}
                 - {{(DAYNUM_W - CENTURY_W) {1'b0}}, century_fix};
  end

  // STAGE C: SUM
  always @(posedge clk) begin
    serial <= year_high_b + year_low_b + day_term_b;
  end

endmodule
