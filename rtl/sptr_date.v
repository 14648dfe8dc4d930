// Calendar unit: date checks, day numbers, weekday and coupon period of one job a cycle.
module sptr_date (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rx_job_valid,
    input  wire [31:0] rx_job_settle,
    input  wire [31:0] csr_busdate,
    input  wire [31:0] ins_mat,
    input  wire [31:0] ins_dated,
    input  wire [31:0] ins_first,
    input  wire [ 1:0] ins_freq,
    input  wire        ins_eom,
    output wire        date_valid,
    output wire        date_settle_ok,
    output wire        date_bus_ok,
    output wire        date_table_ok,
    output wire        date_before_dated,
    output wire        date_before_first,
    output wire        date_early,
    output wire        date_late,
    output wire        date_weekend,
    output wire        date_matured,
    output wire [17:0] date_settle_dn,
    output wire [ 2:0] date_settle_wd,
    output wire [31:0] date_prev,
    output wire [31:0] date_next,
    output wire [31:0] date_start,
    output wire [31:0] date_settle,
    output wire [17:0] date_act_days,
    output wire [ 8:0] date_period_days
);

  // Shared localparam files, of which this unit uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CALENDAR CONSTANTS
  localparam [YEAR_W-1:0] YEAR_FIRST = 16'd1900;
  localparam [YEAR_W-1:0] YEAR_LAST = 16'd2299;
  localparam [DAYNUM_W-1:0] SERIAL_EPOCH = 18'd109514;  // serial day number of 1900-01-01
  localparam [DAYNUM_W-1:0] LATE_DAYS = 18'd30;
  localparam PIPE_DEPTH = 10;
  localparam YEAR_LOW_W = 10;  // year bits the day number needs
  localparam MONTH_IDX_W = 4;
  localparam MONTH_DAY_W = 5;
  localparam MONTH_POS_W = 6;  // signed month position around the settlement month
  localparam PERIOD_W = 9;
  localparam WEEK_SUM_W = 6;
  localparam ORDER_FLAGS_W = 5;  // validity and order flags carried from j2

  // Year shift of a candidate coupon month against the settlement year
  localparam SHIFT_W = 2;
  localparam [SHIFT_W-1:0] SHIFT_SAME = 2'd0;
  localparam [SHIFT_W-1:0] SHIFT_AHEAD = 2'd1;
  localparam [SHIFT_W-1:0] SHIFT_BACK = 2'd2;

  // DATE WORD FIELDS
  function [DATE_W-1:0] date_word;
    input [YEAR_W-1:0] year;
    input [MONTH_IDX_W-1:0] month;
    input [MONTH_DAY_W-1:0] day;
    begin
      date_word = {
        year, {(MONTH_W - MONTH_IDX_W) {1'b0}}, month, {(DAY_W - MONTH_DAY_W) {1'b0}}, day
      };
    end
  endfunction

  // LEAP YEARS AND MONTH LENGTHS
  // Exact from 1899 to 2301, the span of settlement years and their neighbours.
  function is_leap;
    input [YEAR_W-1:0] year;
    begin
      is_leap = (year[1:0] == 2'b00) && (year != 16'd1900) && (year != 16'd2100) &&
          (year != 16'd2200) && (year != 16'd2300);
    end
  endfunction

  function [MONTH_DAY_W-1:0] month_days;
    input [MONTH_IDX_W-1:0] month;
    input leap;
    begin
      case (month)
        4'd1, 4'd3, 4'd5, 4'd7, 4'd8, 4'd10, 4'd12: month_days = 5'd31;
        4'd4, 4'd6, 4'd9, 4'd11: month_days = 5'd30;
        4'd2: month_days = leap ? 5'd29 : 5'd28;
        default: month_days = 5'd0;
      endcase
    end
  endfunction

  function date_ok;
    input [DATE_W-1:0] word;
    reg [YEAR_W-1:0] year;
    reg [MONTH_W-1:0] month;
    reg [DAY_W-1:0] day;
    reg [MONTH_DAY_W-1:0] length;
    begin
      year = word[DATE_YEAR_LSB+:YEAR_W];
      month = word[DATE_MONTH_LSB+:MONTH_W];
      day = word[DATE_DAY_LSB+:DAY_W];
      length = month_days(month[MONTH_IDX_W-1:0], is_leap(year));
      date_ok = (year >= YEAR_FIRST) && (year <= YEAR_LAST) && (month >= 8'd1) &&
          (month <= 8'd12) && (day != 8'd0) && (day <= {3'b000, length});
    end
  endfunction

  // Month and year shift of a month position counted from January of the settlement year,
  // for positions -12 to 23. The month is formed from the low four bits modulo 16.
  function [SHIFT_W+MONTH_IDX_W-1:0] month_step;
    input [MONTH_POS_W-1:0] position;
    reg [MONTH_IDX_W-1:0] low;
    begin
      low = position[MONTH_IDX_W-1:0];
      if (position[MONTH_POS_W-1]) begin
        month_step = {SHIFT_BACK, low + 4'd13};
      end else if (position >= 6'd12) begin
        month_step = {SHIFT_AHEAD, low - 4'd11};
      end else begin
        month_step = {SHIFT_SAME, low + 4'd1};
      end
    end
  endfunction

  function [YEAR_W-1:0] pick_year;
    input [SHIFT_W-1:0] shift;
    input [YEAR_W-1:0] year_back;
    input [YEAR_W-1:0] year_same;
    input [YEAR_W-1:0] year_ahead;
    begin
      case (shift)
        SHIFT_BACK:  pick_year = year_back;
        SHIFT_AHEAD: pick_year = year_ahead;
        default:     pick_year = year_same;
      endcase
    end
  endfunction

  function pick_leap;
    input [SHIFT_W-1:0] shift;
    input leap_back;
    input leap_same;
    input leap_ahead;
    begin
      case (shift)
        SHIFT_BACK:  pick_leap = leap_back;
        SHIFT_AHEAD: pick_leap = leap_ahead;
        default:     pick_leap = leap_same;
      endcase
    end
  endfunction

  // Last day of the month under end-of-month, else the maturity day clamped to the month
  function [MONTH_DAY_W-1:0] coupon_day;
    input [MONTH_DAY_W-1:0] length;
    input [MONTH_DAY_W-1:0] mat_day;
    input eom;
    begin
      coupon_day = (eom || (mat_day > length)) ? length : mat_day;
    end
  endfunction

  // VALID PIPELINE
  reg [PIPE_DEPTH:1] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {PIPE_DEPTH{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[PIPE_DEPTH-1:1], rx_job_valid};
    end
  end

  // J1: INPUT CAPTURE
  reg [DATE_W-1:0] settle_j1;
  reg [DATE_W-1:0] bus_j1;
  reg [DATE_W-1:0] mat_j1;
  reg [DATE_W-1:0] dated_j1;
  reg [DATE_W-1:0] first_j1;
  reg [FREQ_W-1:0] freq_j1;
  reg              eom_j1;

  always @(posedge clk) begin
    settle_j1 <= rx_job_settle;
    bus_j1    <= csr_busdate;
    mat_j1    <= ins_mat;
    dated_j1  <= ins_dated;
    first_j1  <= ins_first;
    freq_j1   <= ins_freq;
    eom_j1    <= ins_eom;
  end

  // J2: VALIDITY, ORDER FLAGS, COUPON MONTH OFFSET
  // The coupon months lie a whole number of periods from the maturity month. As the period
  // divides 12, the offset of the first one at or after the settlement month is the month
  // difference modulo the period, and years do not matter.
  wire [YEAR_W-1:0] settle_year_j1 = settle_j1[DATE_YEAR_LSB+:YEAR_W];
  wire [MONTH_IDX_W-1:0] settle_month_j1 = settle_j1[DATE_MONTH_LSB+:MONTH_IDX_W];
  wire [MONTH_IDX_W-1:0] mat_month_j1 = mat_j1[DATE_MONTH_LSB+:MONTH_IDX_W];
  wire [MONTH_IDX_W:0] month_gap_j1 = {1'b0, mat_month_j1} - {1'b0, settle_month_j1};
  wire [   MONTH_IDX_W:0] gap_year_j1 = month_gap_j1[MONTH_IDX_W] ? month_gap_j1 + 5'd12 :
      month_gap_j1;
  reg [MONTH_IDX_W-1:0] offset_j1;
  reg [MONTH_IDX_W-1:0] period_j1;

  always @(*) begin
    case (freq_j1)
      FREQ_1: begin
        period_j1 = 4'd12;
        offset_j1 = gap_year_j1[MONTH_IDX_W-1:0];
      end
      FREQ_2: begin
        period_j1 = 4'd6;
        offset_j1 = (gap_year_j1 >= 5'd6) ? gap_year_j1[MONTH_IDX_W-1:0] - 4'd6 :
            gap_year_j1[MONTH_IDX_W-1:0];
      end
      FREQ_4: begin
        period_j1 = 4'd3;
        case (gap_year_j1)
          5'd1, 5'd4, 5'd7, 5'd10: offset_j1 = 4'd1;
          5'd2, 5'd5, 5'd8, 5'd11: offset_j1 = 4'd2;
          default:                 offset_j1 = 4'd0;
        endcase
      end
      default: begin
        period_j1 = 4'd1;
        offset_j1 = 4'd0;
      end
    endcase
  end

  reg                   settle_ok_j2;
  reg                   bus_ok_j2;
  reg                   table_ok_j2;
  reg                   before_dated_j2;
  reg                   before_first_j2;
  reg                   matured_j2;
  reg [MONTH_IDX_W-1:0] offset_j2;
  reg [MONTH_IDX_W-1:0] period_j2;
  reg [     YEAR_W-1:0] year_back_j2;
  reg [     YEAR_W-1:0] year_ahead_j2;
  reg [     DATE_W-1:0] settle_j2;
  reg [     DATE_W-1:0] dated_j2;
  reg [MONTH_DAY_W-1:0] mat_day_j2;
  reg                   eom_j2;

  always @(posedge clk) begin
    settle_ok_j2    <= date_ok(settle_j1);
    bus_ok_j2       <= date_ok(bus_j1);
    table_ok_j2     <= date_ok(mat_j1) && date_ok(dated_j1) && date_ok(first_j1);
    before_dated_j2 <= settle_j1 < dated_j1;
    before_first_j2 <= settle_j1 < first_j1;
    matured_j2      <= settle_j1 >= mat_j1;
    offset_j2       <= offset_j1;
    period_j2       <= period_j1;
    year_back_j2    <= settle_year_j1 - 16'd1;
    year_ahead_j2   <= settle_year_j1 + 16'd1;
    settle_j2       <= settle_j1;
    dated_j2        <= dated_j1;
    mat_day_j2      <= mat_j1[DATE_DAY_LSB+:MONTH_DAY_W];
    eom_j2          <= eom_j1;
  end

  // SETTLEMENT, BUSINESS AND DATED DAY NUMBERS (J1 TO J4)
  wire [DAYNUM_W-1:0] serial_settle_j4;
  wire [DAYNUM_W-1:0] serial_bus_j4;
  wire [DAYNUM_W-1:0] serial_dated_j4;

  sptr_date_daynum u_settle_daynum (
      .clk     (clk),
      .year_low(settle_j1[DATE_YEAR_LSB+:YEAR_LOW_W]),
      .month   (settle_j1[DATE_MONTH_LSB+:MONTH_IDX_W]),
      .day     (settle_j1[DATE_DAY_LSB+:MONTH_DAY_W]),
      .serial  (serial_settle_j4)
  );

  sptr_date_daynum u_bus_daynum (
      .clk     (clk),
      .year_low(bus_j1[DATE_YEAR_LSB+:YEAR_LOW_W]),
      .month   (bus_j1[DATE_MONTH_LSB+:MONTH_IDX_W]),
      .day     (bus_j1[DATE_DAY_LSB+:MONTH_DAY_W]),
      .serial  (serial_bus_j4)
  );

  sptr_date_daynum u_dated_daynum (
      .clk     (clk),
      .year_low(dated_j1[DATE_YEAR_LSB+:YEAR_LOW_W]),
      .month   (dated_j1[DATE_MONTH_LSB+:MONTH_IDX_W]),
      .day     (dated_j1[DATE_DAY_LSB+:MONTH_DAY_W]),
      .serial  (serial_dated_j4)
  );

  // J3: CANDIDATE COUPON MONTHS
  // Three candidates around the settlement month: the one before the first coupon month at or
  // after it, that month itself, and the settlement month plus one period, which is the next
  // date only when a coupon falls in the settlement month on or before its day.
  wire [MONTH_POS_W-1:0] month_zero_j2 = {2'b00, settle_j2[DATE_MONTH_LSB+:MONTH_IDX_W]} - 6'd1;
  wire [MONTH_POS_W-1:0] offset_wide_j2 = {2'b00, offset_j2};
  wire [MONTH_POS_W-1:0] period_wide_j2 = {2'b00, period_j2};

  reg  [    SHIFT_W-1:0] shift_prev_j3;
  reg  [    SHIFT_W-1:0] shift_cur_j3;
  reg  [    SHIFT_W-1:0] shift_next_j3;
  reg  [MONTH_IDX_W-1:0] month_prev_j3;
  reg  [MONTH_IDX_W-1:0] month_cur_j3;
  reg  [MONTH_IDX_W-1:0] month_next_j3;
  reg                    leap_back_j3;
  reg                    leap_same_j3;
  reg                    leap_ahead_j3;
  reg                    offset_zero_j3;
  reg  [     YEAR_W-1:0] year_back_j3;
  reg  [     YEAR_W-1:0] year_ahead_j3;
  reg  [     DATE_W-1:0] settle_j3;
  reg  [     DATE_W-1:0] dated_j3;
  reg  [MONTH_DAY_W-1:0] mat_day_j3;
  reg                    eom_j3;

  always @(posedge clk) begin
    {shift_prev_j3, month_prev_j3} <= month_step(month_zero_j2 + offset_wide_j2 - period_wide_j2);
    {shift_cur_j3, month_cur_j3}   <= month_step(month_zero_j2 + offset_wide_j2);
    {shift_next_j3, month_next_j3} <= month_step(month_zero_j2 + period_wide_j2);
    leap_back_j3                   <= is_leap(year_back_j2);
    leap_same_j3                   <= is_leap(settle_j2[DATE_YEAR_LSB+:YEAR_W]);
    leap_ahead_j3                  <= is_leap(year_ahead_j2);
    offset_zero_j3                 <= offset_j2 == 4'd0;
    year_back_j3                   <= year_back_j2;
    year_ahead_j3                  <= year_ahead_j2;
    settle_j3                      <= settle_j2;
    dated_j3                       <= dated_j2;
    mat_day_j3                     <= mat_day_j2;
    eom_j3                         <= eom_j2;
  end

  // J4: CANDIDATE YEARS AND MONTH LENGTHS
  wire [YEAR_W-1:0] settle_year_j3 = settle_j3[DATE_YEAR_LSB+:YEAR_W];
  wire leap_prev_j3 = pick_leap(shift_prev_j3, leap_back_j3, leap_same_j3, leap_ahead_j3);
  wire leap_cur_j3 = pick_leap(shift_cur_j3, leap_back_j3, leap_same_j3, leap_ahead_j3);
  wire leap_next_j3 = pick_leap(shift_next_j3, leap_back_j3, leap_same_j3, leap_ahead_j3);

  reg [YEAR_W-1:0] year_prev_j4;
  reg [YEAR_W-1:0] year_cur_j4;
  reg [YEAR_W-1:0] year_next_j4;
  reg [MONTH_IDX_W-1:0] month_prev_j4;
  reg [MONTH_IDX_W-1:0] month_cur_j4;
  reg [MONTH_IDX_W-1:0] month_next_j4;
  reg [MONTH_DAY_W-1:0] length_prev_j4;
  reg [MONTH_DAY_W-1:0] length_cur_j4;
  reg [MONTH_DAY_W-1:0] length_next_j4;
  reg offset_zero_j4;
  reg [DATE_W-1:0] settle_j4;
  reg [DATE_W-1:0] dated_j4;
  reg [MONTH_DAY_W-1:0] mat_day_j4;
  reg eom_j4;

  always @(posedge clk) begin
    year_prev_j4   <= pick_year(shift_prev_j3, year_back_j3, settle_year_j3, year_ahead_j3);
    year_cur_j4    <= pick_year(shift_cur_j3, year_back_j3, settle_year_j3, year_ahead_j3);
    year_next_j4   <= pick_year(shift_next_j3, year_back_j3, settle_year_j3, year_ahead_j3);
    month_prev_j4  <= month_prev_j3;
    month_cur_j4   <= month_cur_j3;
    month_next_j4  <= month_next_j3;
    length_prev_j4 <= month_days(month_prev_j3, leap_prev_j3);
    length_cur_j4  <= month_days(month_cur_j3, leap_cur_j3);
    length_next_j4 <= month_days(month_next_j3, leap_next_j3);
    offset_zero_j4 <= offset_zero_j3;
    settle_j4      <= settle_j3;
    dated_j4       <= dated_j3;
    mat_day_j4     <= mat_day_j3;
    eom_j4         <= eom_j3;
  end

  // J5: CANDIDATE DAYS, SETTLEMENT DAY NUMBER, BUSINESS DATE GAP
  wire [MONTH_DAY_W-1:0] day_prev_j4 = coupon_day(length_prev_j4, mat_day_j4, eom_j4);
  wire [MONTH_DAY_W-1:0] day_cur_j4 = coupon_day(length_cur_j4, mat_day_j4, eom_j4);
  wire [MONTH_DAY_W-1:0] day_next_j4 = coupon_day(length_next_j4, mat_day_j4, eom_j4);

  reg  [     DATE_W-1:0] cand_prev_j5;
  reg  [     DATE_W-1:0] cand_cur_j5;
  reg  [     DATE_W-1:0] cand_next_j5;
  reg                    on_coupon_month_j5;
  reg  [   DAYNUM_W-1:0] settle_dn_j5;
  reg  [     DAYNUM_W:0] bus_gap_j5;
  reg  [   DAYNUM_W-1:0] serial_settle_j5;
  reg  [   DAYNUM_W-1:0] serial_dated_j5;
  reg  [     DATE_W-1:0] settle_j5;
  reg  [     DATE_W-1:0] dated_j5;

  always @(posedge clk) begin
    cand_prev_j5 <= date_word(year_prev_j4, month_prev_j4, day_prev_j4);
    cand_cur_j5  <= date_word(year_cur_j4, month_cur_j4, day_cur_j4);
    cand_next_j5 <= date_word(year_next_j4, month_next_j4, day_next_j4);
  end

  always @(posedge clk) begin
    on_coupon_month_j5 <= offset_zero_j4 &&
        ({{(DAY_W - MONTH_DAY_W) {1'b0}}, day_cur_j4} <= settle_j4[DATE_DAY_LSB+:DAY_W]);
    settle_dn_j5 <= serial_settle_j4 - SERIAL_EPOCH;
    bus_gap_j5 <= {1'b0, serial_settle_j4} - {1'b0, serial_bus_j4};
    serial_settle_j5 <= serial_settle_j4;
    serial_dated_j5 <= serial_dated_j4;
    settle_j5 <= settle_j4;
    dated_j5 <= dated_j4;
  end

  // J6: PREVIOUS AND NEXT COUPON DATES, WINDOW FLAGS, WEEKDAY FOLD
  wire                  before_first_j6;

  // Eight is one modulo seven, so the sum of the octal digits keeps the weekday.
  reg  [    DATE_W-1:0] prev_j6;
  reg  [    DATE_W-1:0] next_j6;
  reg                   early_j6;
  reg                   late_j6;
  reg  [WEEK_SUM_W-1:0] week_sum_j6;
  reg  [  DAYNUM_W-1:0] settle_dn_j6;
  reg  [  DAYNUM_W-1:0] serial_settle_j6;
  reg  [  DAYNUM_W-1:0] serial_dated_j6;
  reg  [    DATE_W-1:0] dated_j6;

  always @(posedge clk) begin
    prev_j6 <= on_coupon_month_j5 ? cand_cur_j5 : cand_prev_j5;
    next_j6 <= on_coupon_month_j5 ? cand_next_j5 : cand_cur_j5;
    early_j6 <= bus_gap_j5[DAYNUM_W];
    late_j6 <= !bus_gap_j5[DAYNUM_W] && (bus_gap_j5[DAYNUM_W-1:0] > LATE_DAYS);
    week_sum_j6      <= {3'b000, settle_dn_j5[17:15]} + {3'b000, settle_dn_j5[14:12]}
                      + {3'b000, settle_dn_j5[11:9]} + {3'b000, settle_dn_j5[8:6]}
                      + {3'b000, settle_dn_j5[5:3]} + {3'b000, settle_dn_j5[2:0]};
    settle_dn_j6 <= settle_dn_j5;
    serial_settle_j6 <= serial_settle_j5;
    serial_dated_j6 <= serial_dated_j5;
    dated_j6 <= dated_j5;
  end

  // J7: WEEKDAY, ACCRUAL START
  wire [          3:0] week_fold_j6 = {1'b0, week_sum_j6[5:3]} + {1'b0, week_sum_j6[2:0]};
  wire [          3:0] week_rest_j6 = {3'b000, week_fold_j6[3]} + {1'b0, week_fold_j6[2:0]};

  reg  [WEEKDAY_W-1:0] weekday_j7;
  reg                  weekend_j7;
  reg  [   DATE_W-1:0] start_j7;

  // Remainders 5 and 6 are Saturday and Sunday
  always @(posedge clk) begin
    weekday_j7 <= (week_rest_j6 >= 4'd7) ? week_rest_j6[2:0] - 3'd7 : week_rest_j6[2:0];
    weekend_j7 <= (week_rest_j6 == 4'd5) || (week_rest_j6 == 4'd6);
    start_j7   <= before_first_j6 ? dated_j6 : prev_j6;
  end

  // PREVIOUS AND NEXT DAY NUMBERS (J6 TO J9)
  wire [DAYNUM_W-1:0] serial_prev_j9;
  // A coupon period is at most 366 days, so only the low bits of the next day number are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DAYNUM_W-1:0] serial_next_j9;
  /* verilator lint_on UNUSEDSIGNAL */

  sptr_date_daynum u_prev_daynum (
      .clk     (clk),
      .year_low(prev_j6[DATE_YEAR_LSB+:YEAR_LOW_W]),
      .month   (prev_j6[DATE_MONTH_LSB+:MONTH_IDX_W]),
      .day     (prev_j6[DATE_DAY_LSB+:MONTH_DAY_W]),
      .serial  (serial_prev_j9)
  );

  sptr_date_daynum u_next_daynum (
      .clk     (clk),
      .year_low(next_j6[DATE_YEAR_LSB+:YEAR_LOW_W]),
      .month   (next_j6[DATE_MONTH_LSB+:MONTH_IDX_W]),
      .day     (next_j6[DATE_DAY_LSB+:MONTH_DAY_W]),
      .serial  (serial_next_j9)
  );

  // J10: DAY SPANS AND OUTPUT REGISTERS
  wire [DAYNUM_W-1:0] serial_settle_j9;
  wire [DAYNUM_W-1:0] serial_dated_j9;
  wire                before_first_j9;

  reg  [DAYNUM_W-1:0] act_days_j10;
  reg  [PERIOD_W-1:0] period_days_j10;

  always @(posedge clk) begin
    act_days_j10    <= serial_settle_j9 - (before_first_j9 ? serial_dated_j9 : serial_prev_j9);
    period_days_j10 <= serial_next_j9[PERIOD_W-1:0] - serial_prev_j9[PERIOD_W-1:0];
  end

  // DELAY LINES
  wire                 before_first_j10;
  wire                 settle_ok_j10;
  wire                 bus_ok_j10;
  wire                 table_ok_j10;
  wire                 before_dated_j10;
  wire                 matured_j10;
  wire                 early_j10;
  wire                 late_j10;
  wire                 weekend_j10;
  wire [WEEKDAY_W-1:0] weekday_j10;
  wire [ DAYNUM_W-1:0] settle_dn_j10;
  wire [   DATE_W-1:0] settle_j10;
  wire [   DATE_W-1:0] prev_j10;
  wire [   DATE_W-1:0] next_j10;
  wire [   DATE_W-1:0] start_j10;

  sptr_delay #(
      .WIDTH(ORDER_FLAGS_W),
      .DEPTH(8)
  ) u_flags_delay (
      .clk(clk),
      .delay_in({settle_ok_j2, bus_ok_j2, table_ok_j2, before_dated_j2, matured_j2}),
      .delay_out({settle_ok_j10, bus_ok_j10, table_ok_j10, before_dated_j10, matured_j10})
  );

  sptr_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_first_delay (
      .clk(clk),
      .delay_in(before_first_j2),
      .delay_out(before_first_j6)
  );

  sptr_delay #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_first_late_delay (
      .clk(clk),
      .delay_in(before_first_j6),
      .delay_out(before_first_j9)
  );

  sptr_delay #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_first_out_delay (
      .clk(clk),
      .delay_in(before_first_j9),
      .delay_out(before_first_j10)
  );

  sptr_delay #(
      .WIDTH(2 * DAYNUM_W),
      .DEPTH(3)
  ) u_serial_delay (
      .clk(clk),
      .delay_in({serial_settle_j6, serial_dated_j6}),
      .delay_out({serial_settle_j9, serial_dated_j9})
  );

  sptr_delay #(
      .WIDTH(2),
      .DEPTH(4)
  ) u_window_delay (
      .clk(clk),
      .delay_in({early_j6, late_j6}),
      .delay_out({early_j10, late_j10})
  );

  sptr_delay #(
      .WIDTH(WEEKDAY_W + 1),
      .DEPTH(3)
  ) u_weekday_delay (
      .clk(clk),
      .delay_in({weekday_j7, weekend_j7}),
      .delay_out({weekday_j10, weekend_j10})
  );

  sptr_delay #(
      .WIDTH(DAYNUM_W),
      .DEPTH(4)
  ) u_settle_dn_delay (
      .clk(clk),
      .delay_in(settle_dn_j6),
      .delay_out(settle_dn_j10)
  );

  sptr_delay #(
      .WIDTH(DATE_W),
      .DEPTH(5)
  ) u_settle_delay (
      .clk(clk),
      .delay_in(settle_j5),
      .delay_out(settle_j10)
  );

  sptr_delay #(
      .WIDTH(2 * DATE_W),
      .DEPTH(4)
  ) u_coupon_delay (
      .clk(clk),
      .delay_in({prev_j6, next_j6}),
      .delay_out({prev_j10, next_j10})
  );

  sptr_delay #(
      .WIDTH(DATE_W),
      .DEPTH(3)
  ) u_start_delay (
      .clk(clk),
      .delay_in(start_j7),
      .delay_out(start_j10)
  );

  // OUTPUTS
  assign date_valid        = valid_pipe[PIPE_DEPTH];
  assign date_settle_ok    = settle_ok_j10;
  assign date_bus_ok       = bus_ok_j10;
  assign date_table_ok     = table_ok_j10;
  assign date_before_dated = before_dated_j10;
  assign date_before_first = before_first_j10;
  assign date_early        = early_j10;
  assign date_late         = late_j10;
  assign date_weekend      = weekend_j10;
  assign date_matured      = matured_j10;
  assign date_settle_dn    = settle_dn_j10;
  assign date_settle_wd    = weekday_j10;
  assign date_prev         = prev_j10;
  assign date_next         = next_j10;
  assign date_start        = start_j10;
  assign date_settle       = settle_j10;
  assign date_act_days     = act_days_j10;
  assign date_period_days  = period_days_j10;

endmodule
