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
localparam EXPO_GAP = 2;  // least spacing of two exposure arrivals
localparam EXPO_WBUF_DEPTH = 1;  // exposure write buffer entries, see the exposure unit notes

// RING AND QUEUES
localparam RING_DEPTH = 64;
localparam RING_AW = 6;
localparam DESC_DEPTH = 64;
localparam DESC_AW = 6;
localparam DEC_DEPTH = 8;
localparam TX_LEAD = 4;  // rx due pulse leads the due cycle by this many cycles
/* verilator lint_on UNUSEDPARAM */

/* verilator lint_off UNUSEDPARAM */
// GATE-X REPORT FRONT END, cycles after the report's anchor
localparam XRX_VERDICT_OFS = 2;  // xrx verdict registered, report handed to oot
localparam OOT_RD_OFS = 2;  // open-order RAM read issued
localparam OOT_SEL_OFS = 4;  // newest entry selected
localparam OOT_SUB_OFS = 5;  // remaining quantity, low 32 bits
localparam OOT_CLASS_OFS = 6;  // high bits, classification
localparam OOT_WR_OFS = 7;  // entry written back, drop counted
localparam XLKP_OFS = 5;  // instrument lookup requested
localparam XLKP_LAT_MAX = 3;  // instrument entry held at sptr_tbl by request + 3
localparam XQ_OFS = 9;  // report eligible in the report queue

// GATE-X REPORT JOB STAGES, cycles after job A issues
localparam R_JOB_B = 1;  // job B issues
localparam R_RSV_RD = 29;  // reservation RAM read
localparam R_ARRIVE = 30;  // exposure arrival, B's j29
localparam R_RSV_SEL = 31;  // reservation select, release formed
localparam R_SEL = 32;  // exposure select, B's j31
localparam R_COMMIT = 33;  // exposure commit, outcome counted
localparam R_FREE = 34;  // handle pushed to the free list

// GATE-X SCHEDULER
localparam JOB_KIND_W = 2;
localparam [1:0] JOB_ORDER = 2'd0;
localparam [1:0] JOB_RPT_A = 2'd1;
localparam [1:0] JOB_RPT_B = 2'd2;
localparam BOOK_ARRIVE_OFS = 30;  // a report or access booked in cycle x arrives at x + 30
localparam ANNOUNCE_ARRIVE_OFS = 31;  // an order announced in cycle x arrives at x + 31
localparam XQ_DEPTH = 4;
localparam XQ_WAIT_MAX = 4;  // cycles a report can wait at the queue head
localparam XACC_BOOK_MAX = 7;  // cycles an access can wait to book

// GATE-X WRITE BUFFERS
localparam OOT_WBUF_DEPTH = 2;
localparam RSV_WBUF_DEPTH = 2;
localparam FNET_WBUF_DEPTH = 1;
localparam FREE_PREFETCH = 2;
/* verilator lint_on UNUSEDPARAM */
