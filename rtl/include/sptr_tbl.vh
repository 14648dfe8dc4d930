// Table entry and state word formats

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */
// TABLE IDENTIFIERS (parity status, parity injection)
localparam TBL_ID_W = 4;
localparam [3:0] TID_INSTR = 4'd0;
localparam [3:0] TID_ACCT = 4'd1;
localparam [3:0] TID_ISSUER = 4'd2;
localparam [3:0] TID_AEXPO = 4'd3;
localparam [3:0] TID_IEXPO = 4'd4;
localparam [3:0] TID_BUCKET = 4'd5;
localparam TBL_INDEX_W = 16;

// CONVENTIONS
localparam CONV_W = 3;
localparam [2:0] CONV_30_360 = 3'd0;
localparam [2:0] CONV_30E_360 = 3'd1;
localparam [2:0] CONV_ACT_360 = 3'd2;
localparam [2:0] CONV_ACT_365 = 3'd3;
localparam [2:0] CONV_ACT_ACT = 3'd4;

// FREQUENCY CODES: 1, 2, 4, 12 payments a year
localparam FREQ_W = 2;
localparam [1:0] FREQ_1 = 2'd0;
localparam [1:0] FREQ_2 = 2'd1;
localparam [1:0] FREQ_4 = 2'd2;
localparam [1:0] FREQ_12 = 2'd3;

// INSTRUMENT ENTRY
localparam INS_EN = 0;
localparam INS_CONV_LSB = 1;  // 3 bits
localparam INS_FREQ_LSB = 4;  // 2 bits
localparam INS_EOM = 6;
localparam INS_ISSUER_LSB = 7;  // 10 bits
localparam INS_COUPON_LSB = 17;  // 32 bits
localparam INS_MAT_LSB = 49;  // date word
localparam INS_DATED_LSB = 81;  // date word
localparam INS_FIRST_LSB = 113;  // date word
localparam INS_REFPX_LSB = 145;  // 32 bits
localparam INS_COLLAR_LSB = 177;  // 16 bits, basis points
localparam INS_W = 193;
localparam ISSUER_FIELD_W = 10;
localparam COLLAR_W = 16;

// ACCOUNT ENTRY
localparam ACC_EN = 0;
localparam ACC_KILL = 1;
localparam ACC_MAXFACE_LSB = 2;  // 40 bits
localparam ACC_MAXNOT_LSB = 42;  // 64 bits
localparam ACC_BUYLIM_LSB = 106;  // 64 bits
localparam ACC_SELLLIM_LSB = 170;  // 64 bits
localparam ACC_RATE_LSB = 234;  // 16 bits, tokens a tick
localparam ACC_BURST_LSB = 250;  // 16 bits, tokens
localparam ACC_W = 266;
localparam TOKEN_W = 16;

// ISSUER ENTRY
localparam ISS_EN = 0;
localparam ISS_LIMIT_LSB = 1;  // 64 bits
localparam ISS_W = 65;

// STAGING WORDS PER TABLE
localparam INS_WORDS = 7;
localparam ACC_WORDS = 11;
localparam ISS_WORDS = 3;

// EXPOSURE AND BUCKET WORDS
localparam AEXPO_BUY_LSB = 0;  // 64 bits
localparam AEXPO_SELL_LSB = 64;  // 64 bits
localparam AEXPO_W = 128;
localparam IEXPO_W = 64;
localparam TICK_W = 48;
localparam BKT_LEVEL_LSB = 0;  // 16 bits
localparam BKT_TICK_LSB = 16;  // 48 bits
localparam BKT_W = 64;
localparam ELAPSED_MAX = 16'hFFFF;

// EXPOSURE ACCESS
localparam XOP_W = 2;
localparam [1:0] XOP_READ = 2'd0;
localparam [1:0] XOP_SET = 2'd1;
localparam [1:0] XOP_ADJUST = 2'd2;
/* verilator lint_on UNUSEDPARAM */

/* verilator lint_off UNUSEDPARAM */
// GATE-X TABLE IDENTIFIERS
localparam [3:0] TID_OOT = 4'd6;  // open-order entry
localparam [3:0] TID_RSV = 4'd7;  // reservation
localparam [3:0] TID_FNET = 4'd8;  // filled net notional
localparam [3:0] TID_FREE = 4'd9;  // free-handle word
localparam TID_COUNT_X = 10;

// OPEN-ORDER ENTRY
localparam OOT_OPEN = 0;
localparam OOT_SIDE = 1;  // 1 for sell
localparam OOT_ACCT_LSB = 2;  // 12 bits
localparam OOT_INSTR_LSB = 14;  // 14 bits
localparam OOT_ISSUER_LSB = 28;  // 10 bits
localparam OOT_REM_LSB = 38;  // 40 bits, remaining quantity
localparam OOT_PRICE_LSB = 78;  // 32 bits, order price
localparam OOT_SETTLE_LSB = 110;  // date word
localparam OOT_W = 142;
localparam OOT_ACCT_W = 12;
localparam OOT_INSTR_W = 14;
localparam OOT_WORDS = 6;

// RESERVATION, FILLED NET AND FREE-HANDLE WORDS
localparam RSV_W = 64;
localparam FNET_W = 64;  // signed, buy positive
localparam FREE_W = 14;

// EXPOSURE ACCESS TARGETS
localparam XTGT_W = 2;
localparam [1:0] XTGT_ACCT = 2'd0;
localparam [1:0] XTGT_ISSUER = 2'd1;
localparam [1:0] XTGT_RSV = 2'd2;
localparam [1:0] XTGT_FNET = 2'd3;
/* verilator lint_on UNUSEDPARAM */
