// Order checks, token buckets, kill switches, decision and reason code.
module sptr_chk #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter GATE_X    = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    output reg          chk_sweep_done,
    input  wire         rx_job_valid,
    input  wire [  1:0] sched_job_kind,
    input  wire [ 15:0] rx_job_acct,
    input  wire [ 15:0] rx_job_instr,
    input  wire [ 39:0] rx_job_qty,
    input  wire [ 31:0] rx_job_price,
    input  wire [192:0] tbl_ins_entry,
    input  wire         tbl_ins_perr,
    input  wire [265:0] tbl_acc_entry,
    input  wire         tbl_acc_perr,
    input  wire [ 64:0] tbl_iss_entry,
    input  wire         tbl_iss_perr,
    input  wire         csr_kill_global,
    input  wire [ 47:0] csr_tick,
    input  wire         csr_inject_bkt,
    output reg          chk_inject_used,
    input  wire         date_valid,
    input  wire         date_settle_ok,
    input  wire         date_bus_ok,
    input  wire         date_table_ok,
    input  wire         date_before_dated,
    input  wire         date_before_first,
    input  wire         date_early,
    input  wire         date_late,
    input  wire         date_weekend,
    input  wire         date_matured,
    input  wire         accr_valid,
    input  wire [ 63:0] accr_principal,
    input  wire [ 63:0] accr_accrued,
    input  wire [ 63:0] accr_notional,
    output reg          chk_other_ok,
    output wire         chk_price_ok,
    input  wire         expo_acct_ok,
    input  wire         expo_iss_ok,
    input  wire         expo_perr,
    input  wire         oot_hdl_valid,
    input  wire         oot_hdl_perr,
    input  wire [ 13:0] oot_hdl_head,
    output reg          chk_dec_valid,
    output reg          chk_dec_pass,
    output reg  [  4:0] chk_dec_reason,
    output reg  [ 63:0] chk_dec_principal,
    output reg  [ 63:0] chk_dec_accrued,
    output reg  [ 13:0] chk_dec_handle,
    output reg          chk_perr_valid,
    output reg  [  3:0] chk_perr_table,
    output reg  [ 15:0] chk_perr_index
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BKT_DEPTH = 1 << ACCT_AW;
  localparam BWORD_W = BKT_W + 1;  // parity on top
  localparam J_BKT_RD = 25;  // bucket read
  localparam J_BKT_WORD = J_BKT_RD + 2;  // read word registered
  localparam CTX_DEPTH = 4;
  localparam CTX_AW = 2;
  localparam CTX_W = ACCT_AW + 1 + TICK_W + 2 * TOKEN_W + AMOUNT_W;
  localparam EARLY_W = 2 + REASON_W;
  localparam LEVEL_SUM_W = 2 * TOKEN_W + 1;  // level plus refill
  localparam SCALE_W = 14;
  localparam [SCALE_W-1:0] COLLAR_SCALE = 14'd10000;  // basis points in one
  localparam HALF_W = PRICE_W / 2;
  localparam BAND_W = PRICE_W + COLLAR_W;
  localparam BAND_PART_W = HALF_W + COLLAR_W;
  localparam DIST_PART_W = HALF_W + SCALE_W;

  // JOB STAGE VALIDS
  // Only order jobs enter the checks. Report jobs of Gate-X share the job bus and are
  // priced, but take no bucket and make no decision.
  reg  [J_DEC_OUT-1:1] job_stage;
  wire                 order_valid;

  assign order_valid = rx_job_valid & ((GATE_X == 0) | (sched_job_kind == JOB_ORDER));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stage <= {(J_DEC_OUT - 1) {1'b0}};
    end else begin
      job_stage <= {job_stage[J_DEC_OUT-2:1], order_valid};
    end
  end

  // J0 SAMPLE
  reg [    ID_FIELD_W-1:0] s1_acct;
  reg [    ID_FIELD_W-1:0] s1_instr;
  reg [         QTY_W-1:0] s1_qty;
  reg [       PRICE_W-1:0] s1_price;
  reg                      s1_ins_en;
  reg [        CONV_W-1:0] s1_conv;
  reg [ISSUER_FIELD_W-1:0] s1_issuer;
  reg [       PRICE_W-1:0] s1_refpx;
  reg [      COLLAR_W-1:0] s1_collar;
  reg                      s1_acc_en;
  reg                      s1_acc_kill;
  reg [         QTY_W-1:0] s1_maxface;
  reg                      s1_iss_en;
  reg                      s1_ins_perr;
  reg                      s1_acc_perr;
  reg                      s1_iss_perr;
  reg                      s1_kill;

  always @(posedge clk) begin
    if (order_valid) begin
      s1_acct     <= rx_job_acct;
      s1_instr    <= rx_job_instr;
      s1_qty      <= rx_job_qty;
      s1_price    <= rx_job_price;
      s1_ins_en   <= tbl_ins_entry[INS_EN];
      s1_conv     <= tbl_ins_entry[INS_CONV_LSB+:CONV_W];
      s1_issuer   <= tbl_ins_entry[INS_ISSUER_LSB+:ISSUER_FIELD_W];
      s1_refpx    <= tbl_ins_entry[INS_REFPX_LSB+:PRICE_W];
      s1_collar   <= tbl_ins_entry[INS_COLLAR_LSB+:COLLAR_W];
      s1_acc_en   <= tbl_acc_entry[ACC_EN];
      s1_acc_kill <= tbl_acc_entry[ACC_KILL];
      s1_maxface  <= tbl_acc_entry[ACC_MAXFACE_LSB+:QTY_W];
      s1_iss_en   <= tbl_iss_entry[ISS_EN];
      s1_ins_perr <= tbl_ins_perr;
      s1_acc_perr <= tbl_acc_perr;
      s1_iss_perr <= tbl_iss_perr;
      s1_kill     <= csr_kill_global;
    end
  end

  // ENTRY CHECKS, j1
  wire acct_in_range;
  wire instr_in_range;
  wire issuer_in_range;

  assign acct_in_range   = (s1_acct >> ACCT_AW) == {ID_FIELD_W{1'b0}};
  assign instr_in_range  = (s1_instr >> INSTR_AW) == {ID_FIELD_W{1'b0}};
  assign issuer_in_range = ({1'b0, s1_issuer} >> ISSUER_AW) == {(ISSUER_FIELD_W + 1) {1'b0}};

  reg                s2_kill;
  reg                s2_parity;
  reg                s2_unknown;
  reg                s2_acc_kill;
  reg                s2_qty_zero;
  reg                s2_max_face;
  reg                s2_conv_bad;
  reg                s2_conv_icma;
  reg [   PRICE_W:0] s2_price_diff;
  reg [ PRICE_W-1:0] s2_refpx;
  reg [COLLAR_W-1:0] s2_collar;

  always @(posedge clk) begin
    if (job_stage[1]) begin
      s2_kill <= s1_kill;
      s2_parity     <= (s1_acc_perr && acct_in_range) || (s1_ins_perr && instr_in_range) ||
                       (s1_iss_perr && instr_in_range && issuer_in_range);
      s2_unknown    <= !acct_in_range || !instr_in_range || !issuer_in_range ||
                       !s1_acc_en || !s1_ins_en || !s1_iss_en;
      s2_acc_kill <= s1_acc_kill;
      s2_qty_zero <= s1_qty == {QTY_W{1'b0}};
      s2_max_face <= s1_qty > s1_maxface;
      s2_conv_bad <= s1_conv > CONV_ACT_ACT;
      s2_conv_icma <= s1_conv == CONV_ACT_ACT;
      s2_price_diff <= {1'b0, s1_price} - {1'b0, s1_refpx};
      s2_refpx <= s1_refpx;
      s2_collar <= s1_collar;
    end
  end

  // PRICE COLLAR, j2 to j5
  // |P - ref| * 10,000 against collar * ref, with half-width partial products a stage.
  reg [PRICE_W-1:0] s3_price_dist;
  reg [BAND_PART_W-1:0] s3_band_lo;
  reg [BAND_PART_W-1:0] s3_band_hi;

  always @(posedge clk) begin
    if (job_stage[2]) begin
      s3_price_dist <= s2_price_diff[PRICE_W] ? (~s2_price_diff[PRICE_W-1:0] + 1'b1) :
                                                s2_price_diff[PRICE_W-1:0];
      s3_band_lo <= s2_refpx[HALF_W-1:0] * s2_collar;
      s3_band_hi <= s2_refpx[PRICE_W-1:HALF_W] * s2_collar;
    end
  end

  reg [DIST_PART_W-1:0] s4_dist_lo;
  reg [DIST_PART_W-1:0] s4_dist_hi;
  reg [     BAND_W-1:0] s4_band;

  always @(posedge clk) begin
    if (job_stage[3]) begin
      s4_dist_lo <= s3_price_dist[HALF_W-1:0] * COLLAR_SCALE;
      s4_dist_hi <= s3_price_dist[PRICE_W-1:HALF_W] * COLLAR_SCALE;
      s4_band    <= {s3_band_hi, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, s3_band_lo};
    end
  end

  reg [BAND_W-1:0] s5_dist;
  reg [BAND_W-1:0] s5_band;

  always @(posedge clk) begin
    if (job_stage[4]) begin
      s5_dist <= {{(BAND_W - DIST_PART_W - HALF_W) {1'b0}}, s4_dist_hi, {HALF_W{1'b0}}} +
                 {{(BAND_W - DIST_PART_W) {1'b0}}, s4_dist_lo};
      s5_band <= s4_band;
    end
  end

  reg s6_kill;
  reg s6_parity;
  reg s6_unknown;
  reg s6_acc_kill;
  reg s6_qty_zero;
  reg s6_max_face;
  reg s6_conv_bad;
  reg s6_conv_icma;
  reg s6_collar;

  always @(posedge clk) begin
    if (job_stage[5]) begin
      s6_kill      <= s2_kill;
      s6_parity    <= s2_parity;
      s6_unknown   <= s2_unknown;
      s6_acc_kill  <= s2_acc_kill;
      s6_qty_zero  <= s2_qty_zero;
      s6_max_face  <= s2_max_face;
      s6_conv_bad  <= s2_conv_bad;
      s6_conv_icma <= s2_conv_icma;
      s6_collar    <= s5_dist > s5_band;
    end
  end

  // DATE CHECKS, j10
  // First failing reason from UNKNOWN to PRICE_COLLAR, zero when all pass.
  reg [REASON_W-1:0] early_reason;

  always @(*) begin
    if (s6_unknown) begin
      early_reason = RSN_UNKNOWN;
    end else if (s6_acc_kill) begin
      early_reason = RSN_KILL_ACCOUNT;
    end else if (!date_settle_ok || !date_bus_ok || !date_table_ok || date_before_dated ||
                 s6_qty_zero) begin
      early_reason = RSN_DATE_QTY;
    end else if (s6_conv_bad || (s6_conv_icma && date_before_first)) begin
      early_reason = RSN_UNSUPPORTED;
    end else if (date_early || date_late) begin
      early_reason = RSN_SETTLE_WINDOW;
    end else if (date_weekend) begin
      early_reason = RSN_SETTLE_WEEKEND;
    end else if (date_matured) begin
      early_reason = RSN_SETTLE_MATURITY;
    end else if (s6_max_face) begin
      early_reason = RSN_MAX_FACE;
    end else if (s6_collar) begin
      early_reason = RSN_PRICE_COLLAR;
    end else begin
      early_reason = RSN_PASS;
    end
  end

  // EARLY RESULT QUEUE, j10 to j31
  reg  [EARLY_W-1:0] early_mem    [0:CTX_DEPTH-1];
  reg  [ CTX_AW-1:0] early_wr_ptr;
  reg  [ CTX_AW-1:0] early_rd_ptr;
  wire               early_rd;

  assign early_rd = job_stage[J_EXPO_SEL];

  always @(posedge clk) begin
    if (date_valid && job_stage[J_DATE_OUT]) begin
      early_mem[early_wr_ptr] <= {s6_kill, s6_parity, early_reason};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_wr_ptr <= {CTX_AW{1'b0}};
      early_rd_ptr <= {CTX_AW{1'b0}};
    end else begin
      if (date_valid && job_stage[J_DATE_OUT]) begin
        early_wr_ptr <= early_wr_ptr + 1'b1;
      end
      if (early_rd) begin
        early_rd_ptr <= early_rd_ptr + 1'b1;
      end
    end
  end

  // JOB CONTEXT, j0 to the bucket read
  reg  [ CTX_W-1:0] ctx_mem    [0:CTX_DEPTH-1];
  reg  [CTX_AW-1:0] ctx_wr_ptr;
  reg  [CTX_AW-1:0] ctx_rd_ptr;
  wire              ctx_rd;

  assign ctx_rd = job_stage[J_BKT_RD];

  always @(posedge clk) begin
    if (order_valid) begin
      ctx_mem[ctx_wr_ptr] <= {
        rx_job_acct[ACCT_AW-1:0],
        (rx_job_acct >> ACCT_AW) == {ID_FIELD_W{1'b0}},
        csr_tick,
        tbl_acc_entry[ACC_RATE_LSB+:TOKEN_W],
        tbl_acc_entry[ACC_BURST_LSB+:TOKEN_W],
        tbl_acc_entry[ACC_MAXNOT_LSB+:AMOUNT_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_ptr <= {CTX_AW{1'b0}};
      ctx_rd_ptr <= {CTX_AW{1'b0}};
    end else begin
      if (order_valid) begin
        ctx_wr_ptr <= ctx_wr_ptr + 1'b1;
      end
      if (ctx_rd) begin
        ctx_rd_ptr <= ctx_rd_ptr + 1'b1;
      end
    end
  end

  wire [ ACCT_AW-1:0] ctx_acct;
  wire                ctx_acct_in_range;
  wire [  TICK_W-1:0] ctx_tick;
  wire [ TOKEN_W-1:0] ctx_rate;
  wire [ TOKEN_W-1:0] ctx_burst;
  wire [AMOUNT_W-1:0] ctx_max_notional;

  assign {ctx_acct, ctx_acct_in_range, ctx_tick, ctx_rate, ctx_burst, ctx_max_notional} =
      ctx_mem[ctx_rd_ptr];

  // BUCKET READ, j25
  // The previous job of an account wrote its bucket at its j32, at least 8 cycles earlier,
  // which is at or before this job's j24. The read at j25 therefore sees that write and no
  // forwarding is needed.
  reg [ ACCT_AW-1:0] bkt_acct;
  reg                bkt_in_range;
  reg [  TICK_W-1:0] bkt_tick;
  reg [ TOKEN_W-1:0] bkt_rate;
  reg [ TOKEN_W-1:0] bkt_burst;
  reg [AMOUNT_W-1:0] bkt_max_notional;

  always @(posedge clk) begin
    if (ctx_rd) begin
      bkt_acct         <= ctx_acct;
      bkt_in_range     <= ctx_acct_in_range;
      bkt_tick         <= ctx_tick;
      bkt_rate         <= ctx_rate;
      bkt_burst        <= ctx_burst;
      bkt_max_notional <= ctx_max_notional;
    end
  end

  // SWEEP
  reg [ACCT_AW-1:0] sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr     <= {ACCT_AW{1'b0}};
      chk_sweep_done <= 1'b0;
    end else if (!chk_sweep_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) begin
        chk_sweep_done <= 1'b1;
      end
    end
  end

  // BUCKET RAM
  wire               bkt_rd;
  wire               bkt_wr;
  wire [  BKT_W-1:0] bkt_wr_word;
  wire               bkt_flip;
  wire               ram_en;
  wire               ram_we;
  wire [ACCT_AW-1:0] ram_addr;
  wire [BWORD_W-1:0] ram_wdata;
  wire [BWORD_W-1:0] ram_rdata;

  assign bkt_rd    = ctx_rd && ctx_acct_in_range;
  assign ram_en    = !chk_sweep_done || bkt_rd || bkt_wr;
  assign ram_we    = !chk_sweep_done || bkt_wr;
  assign ram_addr  = !chk_sweep_done ? sweep_addr : bkt_wr ? bkt_acct : ctx_acct;
  assign ram_wdata = !chk_sweep_done ? {BWORD_W{1'b0}} : {(^bkt_wr_word) ^ bkt_flip, bkt_wr_word};

  sptr_ram_sp #(
      .DEPTH(BKT_DEPTH),
      .WIDTH(BWORD_W)
  ) u_bkt_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ WORD, j26
  // The RAM output is registered before the tick subtract, which keeps the macro's access
  // time out of the 49-bit subtract.
  reg [BWORD_W-1:0] bkt_word;

  always @(posedge clk) begin
    if (job_stage[J_BKT_RD+1]) begin
      bkt_word <= ram_rdata;
    end
  end

  // REFILL, j27 to j31
  reg               r28_bad;
  reg [ TICK_W-1:0] r28_elapsed;
  reg               r28_behind;
  reg [TOKEN_W-1:0] r28_level;

  always @(posedge clk) begin
    if (job_stage[J_BKT_WORD]) begin
      r28_bad <= bkt_in_range && (^bkt_word);
      {r28_behind, r28_elapsed} <= {1'b0, bkt_tick} - {1'b0, bkt_word[BKT_TICK_LSB+:TICK_W]};
      r28_level <= bkt_word[BKT_LEVEL_LSB+:TOKEN_W];
    end
  end

  reg [TOKEN_W-1:0] r29_elapsed;

  always @(posedge clk) begin
    if (job_stage[J_BKT_WORD+1]) begin
      if (r28_behind) begin
        r29_elapsed <= {TOKEN_W{1'b0}};
      end else if (|r28_elapsed[TICK_W-1:TOKEN_W]) begin
        r29_elapsed <= ELAPSED_MAX;
      end else begin
        r29_elapsed <= r28_elapsed[TOKEN_W-1:0];
      end
    end
  end

  reg [2*TOKEN_W-1:0] r30_refill;

  always @(posedge clk) begin
    if (job_stage[J_BKT_WORD+2]) begin
      r30_refill <= r29_elapsed * bkt_rate;
    end
  end

  reg [LEVEL_SUM_W-1:0] r31_level_sum;

  always @(posedge clk) begin
    if (job_stage[J_BKT_WORD+3]) begin
      r31_level_sum <= {{(TOKEN_W + 1) {1'b0}}, r28_level} + {1'b0, r30_refill};
    end
  end

  // AMOUNTS, j30
  reg [AMOUNT_W-1:0] amt_principal;
  reg [AMOUNT_W-1:0] amt_accrued;
  reg                r31_max_notional;

  always @(posedge clk) begin
    if (accr_valid && job_stage[J_ACCR_OUT]) begin
      amt_principal    <= accr_principal;
      amt_accrued      <= accr_accrued;
      r31_max_notional <= accr_notional > bkt_max_notional;
    end
  end

  // PRE-DECISION, j31
  wire                early_kill;
  wire                early_parity;
  wire [REASON_W-1:0] early_first;
  wire                rate_empty;
  wire                parity_pre;
  reg  [REASON_W-1:0] reason_pre;

  assign {early_kill, early_parity, early_first} = early_mem[early_rd_ptr];
  assign rate_empty = (bkt_burst == {TOKEN_W{1'b0}}) || (r31_level_sum == {LEVEL_SUM_W{1'b0}});
  assign parity_pre = early_parity || r28_bad;

  always @(*) begin
    if (early_kill) begin
      reason_pre = RSN_KILL_GLOBAL;
    end else if (parity_pre) begin
      reason_pre = RSN_PARITY;
    end else if (early_first != RSN_PASS) begin
      reason_pre = early_first;
    end else if (r31_max_notional) begin
      reason_pre = RSN_MAX_NOTIONAL;
    end else if (rate_empty) begin
      reason_pre = RSN_RATE;
    end else begin
      reason_pre = RSN_PASS;
    end
  end

  reg [REASON_W-1:0] r32_reason;
  reg [ TOKEN_W-1:0] r32_level;

  always @(posedge clk) begin
    if (early_rd) begin
      r32_reason <= reason_pre;
      if (r28_bad) begin
        r32_level <= {TOKEN_W{1'b0}};
      end else if (r31_level_sum > {{(TOKEN_W + 1) {1'b0}}, bkt_burst}) begin
        r32_level <= bkt_burst;
      end else begin
        r32_level <= r31_level_sum[TOKEN_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_other_ok <= 1'b0;
    end else begin
      chk_other_ok <= early_rd && (reason_pre == RSN_PASS);
    end
  end

  // DECISION, j32
  // In Gate-X an order that passes every other check also needs the handle at the head of
  // the free list. The head's parity flag counts only while the list holds a handle.
  wire                job_dec;
  wire                handle_perr;
  wire                handle_none;
  reg  [REASON_W-1:0] reason_final;

  assign job_dec     = job_stage[J_DECIDE];
  assign handle_perr = (GATE_X != 0) & oot_hdl_valid & oot_hdl_perr;
  assign handle_none = (GATE_X != 0) & ~oot_hdl_valid;

  always @(*) begin
    if (r32_reason == RSN_KILL_GLOBAL) begin
      reason_final = RSN_KILL_GLOBAL;
    end else if (r32_reason == RSN_PARITY || expo_perr) begin
      reason_final = RSN_PARITY;
    end else if (r32_reason != RSN_PASS) begin
      reason_final = r32_reason;
    end else if (!expo_acct_ok) begin
      reason_final = RSN_ACCOUNT_LIMIT;
    end else if (!expo_iss_ok) begin
      reason_final = RSN_ISSUER_LIMIT;
    end else if (handle_perr) begin
      reason_final = RSN_PARITY;
    end else if (handle_none) begin
      reason_final = RSN_NO_HANDLE;
    end else begin
      reason_final = RSN_PASS;
    end
  end

  // BUCKET WRITE, j32
  // Every in-range job writes back. A pass takes one token, a corrupt word becomes an empty
  // bucket at the job's tick.
  wire dec_pass;

  assign dec_pass    = reason_final == RSN_PASS;
  assign bkt_wr      = job_dec && bkt_in_range;
  assign bkt_flip    = csr_inject_bkt;
  assign bkt_wr_word = {bkt_tick, dec_pass ? r32_level - 1'b1 : r32_level};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_inject_used <= 1'b0;
    end else begin
      chk_inject_used <= bkt_wr && csr_inject_bkt;
    end
  end

  // BUCKET PARITY EVENT, j28
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_perr_valid <= 1'b0;
      chk_perr_table <= TID_BUCKET;
      chk_perr_index <= {TBL_INDEX_W{1'b0}};
    end else begin
      chk_perr_valid <= job_stage[J_BKT_WORD] && bkt_in_range && (^bkt_word);
      chk_perr_table <= TID_BUCKET;
      chk_perr_index <= {{(TBL_INDEX_W - ACCT_AW) {1'b0}}, bkt_acct};
    end
  end

  // DECISION OUTPUT, j33
  wire amounts_zero;

  assign amounts_zero = (reason_final != RSN_PASS) && (reason_final <= RSN_UNSUPPORTED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_dec_valid <= 1'b0;
    end else begin
      chk_dec_valid <= job_dec;
    end
  end

  always @(posedge clk) begin
    if (job_dec) begin
      chk_dec_pass      <= dec_pass;
      chk_dec_reason    <= reason_final;
      chk_dec_principal <= amounts_zero ? {AMOUNT_W{1'b0}} : amt_principal;
      chk_dec_accrued   <= amounts_zero ? {AMOUNT_W{1'b0}} : amt_accrued;
      chk_dec_handle    <= oot_hdl_head;
    end
  end

  // REPORT PRICING FLAG, j0 to j30
  // Every job carries a flag that its pricing is defined. Only Gate-X report jobs use it, and
  // enable flags, kills, the business date and limits take no part.
  wire [1:0] price_j0;
  wire [1:0] price_j10;
  wire       price_ok_j10;

  assign price_j0 = {
    tbl_ins_perr || (tbl_ins_entry[INS_CONV_LSB+:CONV_W] > CONV_ACT_ACT),
    tbl_ins_entry[INS_CONV_LSB+:CONV_W] == CONV_ACT_ACT
  };

  sptr_delay #(
      .WIDTH(2),
      .DEPTH(J_DATE_OUT)
  ) u_price_early (
      .clk      (clk),
      .delay_in (price_j0),
      .delay_out(price_j10)
  );

  assign price_ok_j10 = !price_j10[1] && date_settle_ok && date_table_ok && !date_before_dated &&
      !(price_j10[0] && date_before_first);

  sptr_delay #(
      .WIDTH(1),
      .DEPTH(J_ACCR_OUT - J_DATE_OUT)
  ) u_price_late (
      .clk      (clk),
      .delay_in (price_ok_j10),
      .delay_out(chk_price_ok)
  );

endmodule
