// Session control: session record fields, timer commands and internal codes

// Needs sptr_oe_defs.vh first. Every ctl module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// SIZES
localparam CR_DUP_W = 2;
localparam CR_RETRY_W = 4;
localparam CR_GEN_W = 4;  // timer generation, tells a stale expiry from a live one
localparam CR_TICK_W = 17;  // tick stamps, one bit beyond the 16-bit timer registers
localparam CR_TIME_W = 16;  // RTO, SRTT, RTTVAR and TIME_WAIT in ticks

// SESSION RECORD
localparam CR_ST_LSB = 0;
localparam CR_UNA_LSB = CR_ST_LSB + OE_ST_W;
localparam CR_WND_LSB = CR_UNA_LSB + OE_SEQ_W;
localparam CR_RCV_LSB = CR_WND_LSB + OE_WND_W;
localparam CR_MSS_LSB = CR_RCV_LSB + OE_SEQ_W;
localparam CR_DUP_LSB = CR_MSS_LSB + 16;
localparam CR_OWED_BIT = CR_DUP_LSB + CR_DUP_W;
localparam CR_DEADLINE_LSB = CR_OWED_BIT + 1;
localparam CR_SYN_BIT = CR_DEADLINE_LSB + OE_STAMP_W;
localparam CR_RETRY_LSB = CR_SYN_BIT + 1;
localparam CR_ARMED_BIT = CR_RETRY_LSB + CR_RETRY_W;
localparam CR_GEN_LSB = CR_ARMED_BIT + 1;
localparam CR_RTT_ON_BIT = CR_GEN_LSB + CR_GEN_W;
localparam CR_RTT_STAMP_LSB = CR_RTT_ON_BIT + 1;
localparam CR_RTT_END_LSB = CR_RTT_STAMP_LSB + CR_TICK_W;
localparam CR_CLOSE_BIT = CR_RTT_END_LSB + OE_SEQ_W;  // close taken, FIN waits for the queue
localparam CR_FIN_SENT_BIT = CR_CLOSE_BIT + 1;
localparam CR_FIN_AGAIN_BIT = CR_FIN_SENT_BIT + 1;
localparam CR_RST_BIT = CR_FIN_AGAIN_BIT + 1;
localparam CR_PROBE_BIT = CR_RST_BIT + 1;
localparam CR_REC_W = CR_PROBE_BIT + 1;

// TIMER COMMANDS, ctl to ctl_tmr
localparam CR_TOP_W = 3;
localparam [2:0] CR_TOP_NONE = 3'd0;
localparam [2:0] CR_TOP_START = 3'd1;  // run from now with RTO
localparam [2:0] CR_TOP_STOP = 3'd2;
localparam [2:0] CR_TOP_BACKOFF = 3'd3;  // double RTO, then run from now
localparam [2:0] CR_TOP_WAIT = 3'd4;  // run from now with TIME_WAIT
localparam [2:0] CR_TOP_INIT = 3'd5;  // RTO_INIT, no RTT estimate, stopped

// COMMAND CODE OF A PARITY RESET
// csr never sends code 0, so the pipeline uses it for a reset requested by sess_rst.
localparam [1:0] CR_CMD_PARITY = 2'd0;
/* verilator lint_on UNUSEDPARAM */
