// Stage map of the message and job timeline

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */
// MESSAGE TIMELINE, cycles after the anchor
localparam LATENCY = 48;  // first output beat after the first input beat
localparam DUE_BASE = 49;  // due = anchor + DUE_BASE - min(beats, 8)
localparam ANNOUNCE_OFS = 1;  // job announced at anchor + 1
localparam JOB_OFS = 3;  // job issued at anchor + 3, stage j0
localparam LKP_LAT = 6;  // table entries held from lookup + LKP_LAT
localparam LKP_OFS = 2;  // lookup issued two cycles after beat 1 is accepted

// JOB STAGES, cycles after job issue
localparam J_DATE_OUT = 10;  // date results valid
localparam J_ACCR_OUT = 30;  // principal, accrued, notional valid
localparam J_EXPO_RD = 29;  // exposure RAM read issued
localparam J_EXPO_SEL = 31;  // exposure select, add and limit test
localparam J_DECIDE = 32;  // decision formed, exposure and bucket commit
localparam J_DEC_OUT = 33;  // decision valid at tx
localparam EXPO_GAP = 4;  // least spacing of two exposure arrivals without a write buffer

// RING AND QUEUES
localparam RING_DEPTH = 64;
localparam RING_AW = 6;
localparam DESC_DEPTH = 64;
localparam DESC_AW = 6;
localparam DEC_DEPTH = 8;
localparam TX_LEAD = 4;  // rx due pulse leads the due cycle by this many cycles
/* verilator lint_on UNUSEDPARAM */
