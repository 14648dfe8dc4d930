// Order message, reject record and common field formats

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */
// STREAM WIDTHS
localparam BEAT_W = 64;
localparam KEEP_W = 8;
localparam REC_W = 256;
localparam REC_KEEP_W = 32;
localparam ORDER_BEATS = 8;
localparam BEAT_IDX_W = 3;

// ORDER HEADER VALUES
localparam [7:0] MSG_TYPE_ORDER = 8'h01;
localparam [7:0] MSG_LEN_ORDER = 8'd64;
localparam [7:0] SIDE_BUY = 8'd0;
localparam [7:0] SIDE_SELL = 8'd1;

// BEAT 0
localparam B0_TYPE_LSB = 0;  // 8 bits
localparam B0_LEN_LSB = 8;  // 8 bits
localparam B0_ACCT_LSB = 16;  // 16 bits
localparam B0_SEQ_LSB = 32;  // 32 bits

// BEAT 1
localparam B1_INSTR_LSB = 0;  // 16 bits
localparam B1_SIDE_LSB = 16;  // 8 bits
localparam B1_PRICE_LSB = 32;  // 32 bits

// BEAT 2
localparam B2_QTY_LSB = 0;  // 40 bits

// BEAT 3
localparam B3_SETTLE_LSB = 0;  // date word

// BEAT 4 TO 7
localparam B4_CLID_LSB = 0;  // 64 bits
localparam B5_HANDLE_LSB = 0;  // 16 bits
localparam B7_CRC_LSB = 32;  // 32 bits, CRC-32 of bytes 0 to 59

// FIELD WIDTHS
localparam ID_FIELD_W = 16;
localparam SEQ_W = 32;
localparam QTY_W = 40;
localparam PRICE_W = 32;
localparam COUPON_W = 32;
localparam CLID_W = 64;
localparam AMOUNT_W = 64;
localparam CRC_W = 32;
localparam INGRESS_W = 16;

// DATE WORD: year in [31:16], month in [15:8], day in [7:0]
localparam DATE_W = 32;
localparam DATE_YEAR_LSB = 16;
localparam DATE_MONTH_LSB = 8;
localparam DATE_DAY_LSB = 0;
localparam YEAR_W = 16;
localparam MONTH_W = 8;
localparam DAY_W = 8;
localparam DAYNUM_W = 18;  // days since 1900-01-01
localparam WEEKDAY_W = 3;  // 0 Monday to 6 Sunday

// REJECT RECORD
localparam REC_CLID_LSB = 0;  // bytes 0 to 7
localparam REC_PRIN_LSB = 64;  // bytes 8 to 15
localparam REC_ACCR_LSB = 128;  // bytes 16 to 23
localparam REC_SEQ_LSB = 192;  // bytes 24 to 27
localparam REC_INGR_LSB = 224;  // bytes 28 to 29
localparam REC_BEATS_LSB = 240;  // byte 30
localparam REC_REASON_LSB = 248;  // byte 31
/* verilator lint_on UNUSEDPARAM */

/* verilator lint_off UNUSEDPARAM */
// GATE-X EXECUTION REPORT
localparam REPORT_BEATS = 4;
localparam [7:0] MSG_LEN_REPORT = 8'd32;
localparam [7:0] RPT_TYPE_FILL = 8'h11;
localparam [7:0] RPT_TYPE_PARTIAL = 8'h12;
localparam [7:0] RPT_TYPE_CANCEL = 8'h13;
localparam [7:0] RPT_TYPE_VENUE_REJECT = 8'h14;
localparam XB0_TYPE_LSB = 0;  // 8 bits
localparam XB0_LEN_LSB = 8;  // 8 bits
localparam XB0_HANDLE_LSB = 16;  // 16 bits
localparam XB0_PRICE_LSB = 32;  // 32 bits, execution price
localparam XB1_QTY_LSB = 0;  // 40 bits, execution quantity
localparam XB3_CRC_LSB = 32;  // 32 bits, CRC-32 of bytes 0 to 27

// REPORT KIND, the type byte minus 0x11
localparam RPT_KIND_W = 2;
localparam [1:0] RPT_FILL = 2'd0;
localparam [1:0] RPT_PARTIAL = 2'd1;
localparam [1:0] RPT_CANCEL = 2'd2;
localparam [1:0] RPT_VENUE_REJECT = 2'd3;

// HANDLE
localparam HANDLE_W = 14;  // stamped into bits 13:0 of the order's handle field
localparam HANDLE_FIELD_W = 16;
localparam HANDLE_BEAT = 5;  // order beat holding the handle field, bits 15:0
localparam CRC_BEAT = 7;  // order beat holding the CRC, bits 63:32
/* verilator lint_on UNUSEDPARAM */
