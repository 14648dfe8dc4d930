// Register map, byte addresses on the register port

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */
localparam AXIL_AW = 12;
localparam AXIL_DW = 32;
localparam [1:0] RESP_OKAY = 2'b00;
localparam [1:0] RESP_SLVERR = 2'b10;
localparam [1:0] RESP_DECERR = 2'b11;

// CONTROL AND STATUS
localparam [11:0] REG_ID = 12'h000;  // RO
localparam [11:0] REG_BUILD = 12'h004;  // RO
localparam [11:0] REG_CONTROL = 12'h008;  // RW, bit 0 global kill
localparam [11:0] REG_STATUS = 12'h00C;  // RO
localparam [11:0] REG_PARITY = 12'h010;  // RW1C bit 0
localparam [11:0] REG_INJECT = 12'h014;  // RW, self-clearing bits
localparam [11:0] REG_BUSDATE = 12'h018;  // RW, date word
localparam [11:0] REG_SEQ_LAST = 12'h01C;  // RW
localparam [11:0] REG_PRESCALE = 12'h020;  // RW
localparam [11:0] REG_TICK_LO = 12'h024;  // RO, latches TICK_HI
localparam [11:0] REG_TICK_HI = 12'h028;  // RO

localparam [31:0] ID_VALUE = 32'h5350_5452;

// STATUS BITS
localparam ST_READY = 0;
localparam ST_PARITY = 1;
localparam ST_INS_BUSY = 2;
localparam ST_ACC_BUSY = 3;
localparam ST_ISS_BUSY = 4;
localparam ST_XACC_BUSY = 5;

// TABLE STAGING, COMMANDS AND READ-BACK
localparam [11:0] REG_INS_STAGE = 12'h100;  // 7 words
localparam [11:0] REG_ACC_STAGE = 12'h140;  // 11 words
localparam [11:0] REG_ISS_STAGE = 12'h180;  // 3 words
localparam [11:0] REG_INS_CMD = 12'h1C0;
localparam [11:0] REG_ACC_CMD = 12'h1C4;
localparam [11:0] REG_ISS_CMD = 12'h1C8;
localparam [11:0] REG_INS_RDBK = 12'h200;  // 7 words
localparam [11:0] REG_ACC_RDBK = 12'h240;  // 11 words
localparam [11:0] REG_ISS_RDBK = 12'h280;  // 3 words
localparam CMD_INDEX_LSB = 0;  // 16 bits
localparam CMD_OP_BIT = 31;  // 0 commit, 1 read-back
localparam CMDST_BUSY = 0;  // command status on read
localparam CMDST_RPERR = 1;

// EXPOSURE ACCESS
localparam [11:0] REG_XACC_CMD = 12'h300;
localparam [11:0] REG_XACC_STATUS = 12'h304;
localparam [11:0] REG_XACC_A_LO = 12'h310;
localparam [11:0] REG_XACC_A_HI = 12'h314;
localparam [11:0] REG_XACC_B_LO = 12'h318;
localparam [11:0] REG_XACC_B_HI = 12'h31C;
localparam [11:0] REG_XACC_RA_LO = 12'h320;
localparam [11:0] REG_XACC_RA_HI = 12'h324;
localparam [11:0] REG_XACC_RB_LO = 12'h328;
localparam [11:0] REG_XACC_RB_HI = 12'h32C;
localparam XCMD_INDEX_LSB = 0;  // 12 bits
localparam XCMD_TARGET_BIT = 16;  // 0 account, 1 issuer
localparam XCMD_OP_LSB = 17;  // 2 bits

// COUNTERS, one per reason code, code 0 counts passes
localparam [11:0] REG_COUNT = 12'h400;
/* verilator lint_on UNUSEDPARAM */

/* verilator lint_off UNUSEDPARAM */
// GATE-X, unmapped in the Gate build
localparam [11:0] REG_XSTATUS = 12'h030;  // RO
localparam [11:0] REG_XLOST = 12'h034;  // RO, handles lost to parity
localparam [11:0] REG_OOT_STAGE = 12'h1A0;  // 6 words
localparam [11:0] REG_OOT_CMD = 12'h1CC;
localparam [11:0] REG_OOT_RDBK = 12'h2C0;  // 6 words
localparam [11:0] REG_XCOUNT = 12'h480;  // one counter per report outcome
localparam BUILD_HANDLE_AW_LSB = 8;  // 5 bits
localparam XST_FREE_LSB = 0;  // 15 bits, free-list count
localparam XST_OOT_BUSY = 16;
localparam XST_OVERFLOW = 17;  // sticky, a push found the list full
localparam XCMD_TARGET_HI_BIT = 19;  // target bit 1
localparam XCMD_HANDLE_W = 14;  // index width for the reservation target
/* verilator lint_on UNUSEDPARAM */
