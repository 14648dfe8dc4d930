// Gate-X job scheduler: merges report jobs and exposure accesses between the order jobs.
module sptr_scheduler (
    clk,
    rst_n,
    core_ready,
    rx_job_announce,
    rx_job_valid,
    rx_job_qty,
    rx_job_price,
    rx_job_settle,
    tbl_ins_entry,
    tbl_ins_perr,
    oot_rpt_valid,
    oot_rpt_handle,
    oot_rpt_acct,
    oot_rpt_side,
    oot_rpt_issuer,
    oot_rpt_outcome,
    oot_rpt_close,
    oot_rpt_qty_a,
    oot_rpt_price_a,
    oot_rpt_qty_b,
    oot_rpt_price_b,
    oot_rpt_settle,
    oot_rpt_ins_entry,
    oot_rpt_ins_perr,
    csr_xacc_req,
    expo_xacc_done,
    sched_job_valid,
    sched_job_kind,
    sched_job_qty,
    sched_job_price,
    sched_job_settle,
    sched_ins_entry,
    sched_ins_perr,
    sched_rpt_valid,
    sched_rpt_handle,
    sched_rpt_acct,
    sched_rpt_side,
    sched_rpt_issuer,
    sched_rpt_outcome,
    sched_rpt_close,
    sched_xacc_go,
    sched_queue_level
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam XQ_AW = 2;
  localparam LEVEL_W = XQ_AW + 1;
  localparam [LEVEL_W-1:0] XQ_FULL = XQ_DEPTH;
  localparam TIMER_W = 5;
  localparam [TIMER_W-1:0] TIMER_START = BOOK_ARRIVE_OFS;

  // REPORT RECORD
  localparam REC_INS_LSB = 0;
  localparam REC_PERR_BIT = REC_INS_LSB + INS_W;
  localparam REC_SETTLE_LSB = REC_PERR_BIT + 1;
  localparam REC_PRICE_B_LSB = REC_SETTLE_LSB + DATE_W;
  localparam REC_QTY_B_LSB = REC_PRICE_B_LSB + PRICE_W;
  localparam REC_PRICE_A_LSB = REC_QTY_B_LSB + QTY_W;
  localparam REC_QTY_A_LSB = REC_PRICE_A_LSB + PRICE_W;
  localparam REC_CLOSE_BIT = REC_QTY_A_LSB + QTY_W;
  localparam REC_OUTCOME_LSB = REC_CLOSE_BIT + 1;
  localparam REC_ISSUER_LSB = REC_OUTCOME_LSB + XOUT_W;
  localparam REC_SIDE_BIT = REC_ISSUER_LSB + ISSUER_FIELD_W;
  localparam REC_ACCT_LSB = REC_SIDE_BIT + 1;
  localparam REC_HANDLE_LSB = REC_ACCT_LSB + OOT_ACCT_W;
  localparam RPT_REC_W = REC_HANDLE_LSB + HANDLE_W;

  input wire clk;
  input wire rst_n;
  input wire core_ready;

  // ORDER JOBS
  input wire rx_job_announce;
  input wire rx_job_valid;
  input wire [QTY_W-1:0] rx_job_qty;
  input wire [PRICE_W-1:0] rx_job_price;
  input wire [DATE_W-1:0] rx_job_settle;
  input wire [INS_W-1:0] tbl_ins_entry;
  input wire tbl_ins_perr;

  // REPORT RECORDS
  input wire oot_rpt_valid;
  input wire [HANDLE_W-1:0] oot_rpt_handle;
  input wire [OOT_ACCT_W-1:0] oot_rpt_acct;
  input wire oot_rpt_side;
  input wire [ISSUER_FIELD_W-1:0] oot_rpt_issuer;
  input wire [XOUT_W-1:0] oot_rpt_outcome;
  input wire oot_rpt_close;
  input wire [QTY_W-1:0] oot_rpt_qty_a;
  input wire [PRICE_W-1:0] oot_rpt_price_a;
  input wire [QTY_W-1:0] oot_rpt_qty_b;
  input wire [PRICE_W-1:0] oot_rpt_price_b;
  input wire [DATE_W-1:0] oot_rpt_settle;
  input wire [INS_W-1:0] oot_rpt_ins_entry;
  input wire oot_rpt_ins_perr;

  // EXPOSURE ACCESS
  input wire csr_xacc_req;
  input wire expo_xacc_done;

  // JOB BUS
  output wire sched_job_valid;
  output wire [JOB_KIND_W-1:0] sched_job_kind;
  output wire [QTY_W-1:0] sched_job_qty;
  output wire [PRICE_W-1:0] sched_job_price;
  output wire [DATE_W-1:0] sched_job_settle;
  output wire [INS_W-1:0] sched_ins_entry;
  output wire sched_ins_perr;

  // REPORT CONTEXT AT JOB B
  output wire sched_rpt_valid;
  output wire [HANDLE_W-1:0] sched_rpt_handle;
  output wire [OOT_ACCT_W-1:0] sched_rpt_acct;
  output wire sched_rpt_side;
  output wire [ISSUER_FIELD_W-1:0] sched_rpt_issuer;
  output wire [XOUT_W-1:0] sched_rpt_outcome;
  output wire sched_rpt_close;

  output wire sched_xacc_go;
  output wire [LEVEL_W-1:0] sched_queue_level;

  // REPORT QUEUE
  // A record can be booked in the cycle it arrives, from the oot outputs, and it is written
  // into the queue in that cycle all the same, because job B reads it from the queue head.
  reg  [RPT_REC_W-1:0] queue_mem     [0:XQ_DEPTH-1];
  reg  [    XQ_AW-1:0] queue_wr_ptr;
  reg  [    XQ_AW-1:0] queue_rd_ptr;
  reg  [  LEVEL_W-1:0] queue_count;
  wire [RPT_REC_W-1:0] arrive_record;
  wire [RPT_REC_W-1:0] head_record;
  wire                 queue_push;
  wire                 queue_pop;
  wire                 head_valid;

  assign arrive_record = {
    oot_rpt_handle,
    oot_rpt_acct,
    oot_rpt_side,
    oot_rpt_issuer,
    oot_rpt_outcome,
    oot_rpt_close,
    oot_rpt_qty_a,
    oot_rpt_price_a,
    oot_rpt_qty_b,
    oot_rpt_price_b,
    oot_rpt_settle,
    oot_rpt_ins_perr,
    oot_rpt_ins_entry
  };

  assign head_valid = (queue_count != {LEVEL_W{1'b0}}) | oot_rpt_valid;
  assign head_record = (queue_count != {LEVEL_W{1'b0}}) ? queue_mem[queue_rd_ptr] : arrive_record;
  assign queue_push = oot_rpt_valid & ((queue_count != XQ_FULL) | queue_pop);

  always @(posedge clk) begin
    if (queue_push) begin
      queue_mem[queue_wr_ptr] <= arrive_record;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr <= {XQ_AW{1'b0}};
      queue_rd_ptr <= {XQ_AW{1'b0}};
      queue_count  <= {LEVEL_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      queue_count <= queue_count + {{(LEVEL_W - 1) {1'b0}}, queue_push} -
          {{(LEVEL_W - 1) {1'b0}}, queue_pop};
    end
  end

  assign sched_queue_level = queue_count;

  // ARRIVAL SLOT
  // A candidate booked now arrives 30 cycles later. The only arrivals within one cycle of
  // that are the bookings of the last cycle and the orders announced in this cycle and the
  // two before, so a few flags stand in for the whole calendar. The same flags cover the
  // issue slots of a report, because those orders and job B issue in this cycle or the next.
  reg  announce_last;
  reg  announce_prev;
  reg  booked_last;
  wire arrival_free;

  assign arrival_free = ~rx_job_announce & ~announce_last & ~announce_prev & ~booked_last;

  // WAITING ACCESS
  reg                xacc_booked;
  reg  [TIMER_W-1:0] xacc_timer;
  wire               xacc_waiting;

  assign xacc_waiting = core_ready & csr_xacc_req & ~xacc_booked;

  // CANDIDATES
  // The report at the head books first, and an access only when no report waits. An order
  // never books here, because its announcement alone keeps its slot free. At the specified
  // rates an access still books within XACC_BOOK_MAX cycles.
  wire book_xacc;
  wire book_rpt;

  assign book_xacc = arrival_free & xacc_waiting & ~head_valid;
  assign book_rpt  = arrival_free & head_valid;

  reg rpt_b_valid;

  assign queue_pop = rpt_b_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announce_last <= 1'b0;
      announce_prev <= 1'b0;
      booked_last   <= 1'b0;
      rpt_b_valid   <= 1'b0;
      xacc_booked   <= 1'b0;
      xacc_timer    <= {TIMER_W{1'b0}};
    end else begin
      announce_last <= rx_job_announce;
      announce_prev <= announce_last;
      booked_last   <= book_xacc | book_rpt;
      rpt_b_valid   <= book_rpt;
      if (book_xacc) begin
        xacc_booked <= 1'b1;
      end else if (expo_xacc_done) begin
        xacc_booked <= 1'b0;
      end
      if (book_xacc) begin
        xacc_timer <= TIMER_START;
      end else if (xacc_timer != {TIMER_W{1'b0}}) begin
        xacc_timer <= xacc_timer - 1'b1;
      end
    end
  end

  // The timer is loaded in the cycle after the booking, so it reads 1 at booking + 30.
  assign sched_xacc_go = xacc_timer == {{(TIMER_W - 1) {1'b0}}, 1'b1};

  // JOB BUS
  // The kind and the fields are selected by registered flags only. The valid bit alone
  // depends on this cycle's announcement.
  assign sched_job_valid = rx_job_valid | book_rpt | rpt_b_valid;
  assign sched_job_kind = rx_job_valid ? JOB_ORDER : (rpt_b_valid ? JOB_RPT_B : JOB_RPT_A);

  assign sched_job_qty = rx_job_valid ? rx_job_qty :
      (rpt_b_valid ? head_record[REC_QTY_B_LSB+:QTY_W] : head_record[REC_QTY_A_LSB+:QTY_W]);
  assign sched_job_price = rx_job_valid ? rx_job_price : (rpt_b_valid ?
      head_record[REC_PRICE_B_LSB+:PRICE_W] : head_record[REC_PRICE_A_LSB+:PRICE_W]);
  assign sched_job_settle = rx_job_valid ? rx_job_settle : head_record[REC_SETTLE_LSB+:DATE_W];
  assign sched_ins_entry = rx_job_valid ? tbl_ins_entry : head_record[REC_INS_LSB+:INS_W];
  assign sched_ins_perr = rx_job_valid ? tbl_ins_perr : head_record[REC_PERR_BIT];

  // REPORT CONTEXT
  assign sched_rpt_valid = rpt_b_valid;
  assign sched_rpt_handle = head_record[REC_HANDLE_LSB+:HANDLE_W];
  assign sched_rpt_acct = head_record[REC_ACCT_LSB+:OOT_ACCT_W];
  assign sched_rpt_side = head_record[REC_SIDE_BIT];
  assign sched_rpt_issuer = head_record[REC_ISSUER_LSB+:ISSUER_FIELD_W];
  assign sched_rpt_outcome = head_record[REC_OUTCOME_LSB+:XOUT_W];
  assign sched_rpt_close = head_record[REC_CLOSE_BIT];

endmodule
