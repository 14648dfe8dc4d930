// Account and issuer exposure with read-modify-write at the exposure stage.
module sptr_expo #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter GATE_X    = 0,
    parameter HANDLE_AW = 14
) (
    input  wire        clk,
    input  wire        rst_n,
    output reg         expo_sweep_done,
    input  wire        rx_job_valid,
    input  wire [15:0] rx_job_acct,
    input  wire [15:0] rx_job_instr,
    input  wire        rx_job_side,
    input  wire [ 9:0] ins_issuer,
    input  wire [63:0] acc_buy_limit,
    input  wire [63:0] acc_sell_limit,
    input  wire [63:0] iss_limit,
    input  wire        accr_valid,
    input  wire [63:0] accr_notional,
    input  wire        chk_other_ok,
    output wire        expo_acct_ok,
    output wire        expo_iss_ok,
    output wire        expo_perr,
    input  wire        csr_xacc_req,
    input  wire [ 1:0] csr_xacc_op,
    input  wire [ 1:0] csr_xacc_target,
    // Bits 13:12 and the report context are read in Gate-X only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0] csr_xacc_index,
    input  wire        sched_rpt_valid,
    input  wire [13:0] sched_rpt_handle,
    input  wire [11:0] sched_rpt_acct,
    input  wire        sched_rpt_side,
    input  wire [ 9:0] sched_rpt_issuer,
    input  wire [ 3:0] sched_rpt_outcome,
    input  wire        sched_rpt_close,
    input  wire        chk_price_ok,
    input  wire [13:0] oot_hdl_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        sched_xacc_go,
    input  wire        oot_hdl_valid,
    input  wire        oot_hdl_perr,
    output wire        expo_ord_take,
    output wire        expo_ord_commit,
    output reg         expo_rpt_cnt_valid,
    output reg  [ 3:0] expo_rpt_cnt_code,
    output reg         expo_rpt_free,
    output reg  [13:0] expo_rpt_free_handle,
    input  wire [63:0] csr_xacc_a,
    input  wire [63:0] csr_xacc_b,
    input  wire        csr_xacc_inject,
    output wire        expo_xacc_done,
    output wire [63:0] expo_xacc_ra,
    output wire [63:0] expo_xacc_rb,
    output wire        expo_xacc_perr,
    output reg         expo_perr_valid,
    output reg  [ 3:0] expo_perr_table,
    output reg  [15:0] expo_perr_index
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACCT_DEPTH = 1 << ACCT_AW;
  localparam ISS_DEPTH = 1 << ISSUER_AW;
  localparam TABLE_AW = (ACCT_AW > ISSUER_AW) ? ACCT_AW : ISSUER_AW;
  localparam SWEEP_AW = (GATE_X != 0 && HANDLE_AW > TABLE_AW) ? HANDLE_AW : TABLE_AW;
  localparam AWORD_W = AEXPO_W + 1;  // parity on top
  localparam IWORD_W = IEXPO_W + 1;
  localparam FWORD_W = FNET_W + 1;
  localparam DELTA_W = FNET_W + 2;  // signed filled-net delta
  localparam CTX_DEPTH = 4;
  localparam CTX_AW = 2;
  localparam CTX_W = ACCT_AW + ISSUER_AW + 3 + 2 * AMOUNT_W;
  localparam NEAR_LO = J_EXPO_RD - (EXPO_GAP - 1);
  localparam NEAR_HI = J_EXPO_RD + (EXPO_GAP - 1);

  // JOB STAGE VALIDS
  // A shift register of job valid bits, index = stage.
  reg [J_DECIDE:1] job_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stage <= {J_DECIDE{1'b0}};
    end else begin
      job_stage <= {job_stage[J_DECIDE-1:1], rx_job_valid};
    end
  end

  wire job_rd;
  wire job_dec;

  assign job_rd  = job_stage[J_EXPO_RD];
  assign job_dec = job_stage[J_DECIDE];

  // JOB CONTEXT
  // Fields are kept from j0 to the read stage. Jobs are at least 8 cycles apart, so at most
  // four are between issue and read.
  reg  [ CTX_W-1:0] ctx_mem           [0:CTX_DEPTH-1];
  reg  [CTX_AW-1:0] ctx_wr_ptr;
  reg  [CTX_AW-1:0] ctx_rd_ptr;
  wire [ CTX_W-1:0] ctx_wr_data;
  wire [ CTX_W-1:0] ctx_rd_data;
  wire              job_acct_in_range;
  wire              job_iss_in_range;

  assign job_acct_in_range = (rx_job_acct >> ACCT_AW) == {ID_FIELD_W{1'b0}};
  // The issuer index is only the order's own when the instrument field is in range.
  assign job_iss_in_range = ((rx_job_instr >> INSTR_AW) == {ID_FIELD_W{1'b0}}) &&
                            (({1'b0, ins_issuer} >> ISSUER_AW) == {(ISSUER_FIELD_W + 1) {1'b0}});
  assign ctx_wr_data = {
    rx_job_acct[ACCT_AW-1:0],
    job_acct_in_range,
    rx_job_side,
    ins_issuer[ISSUER_AW-1:0],
    job_iss_in_range,
    rx_job_side ? acc_sell_limit : acc_buy_limit,
    iss_limit
  };
  assign ctx_rd_data = ctx_mem[ctx_rd_ptr];

  always @(posedge clk) begin
    if (rx_job_valid) begin
      ctx_mem[ctx_wr_ptr] <= ctx_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_ptr <= {CTX_AW{1'b0}};
      ctx_rd_ptr <= {CTX_AW{1'b0}};
    end else begin
      if (rx_job_valid) begin
        ctx_wr_ptr <= ctx_wr_ptr + 1'b1;
      end
      if (job_rd) begin
        ctx_rd_ptr <= ctx_rd_ptr + 1'b1;
      end
    end
  end

  wire [  ACCT_AW-1:0] rd_acct_index;
  wire                 rd_acct_in_range;
  wire                 rd_side;
  wire [ISSUER_AW-1:0] rd_iss_index;
  wire                 rd_iss_in_range;
  wire [ AMOUNT_W-1:0] rd_acct_limit;
  wire [ AMOUNT_W-1:0] rd_iss_limit;

  assign {rd_acct_index, rd_acct_in_range, rd_side, rd_iss_index, rd_iss_in_range,
          rd_acct_limit, rd_iss_limit} = ctx_rd_data;

  // ACCESS INSERTION
  // An access enters at the read stage in a cycle at least EXPO_GAP from every job arrival.
  // Jobs reach j28 long after their issue, so their valid bits from j28 to j30 are enough.
  reg  xacc_busy;
  reg  xacc_stage30;
  reg  xacc_stage31;
  reg  xacc_stage32;
  reg  xacc_done_q;
  wire job_near;
  wire xacc_slot;
  wire xacc_go;

  // In Gate-X the scheduler books the arrival, because reports at full rate leave no free
  // cycle to look for.
  assign job_near  = |job_stage[NEAR_HI:NEAR_LO];
  assign xacc_slot = expo_sweep_done & csr_xacc_req & !xacc_busy & !xacc_done_q & !job_near;
  assign xacc_go   = (GATE_X != 0) ? sched_xacc_go : xacc_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xacc_busy    <= 1'b0;
      xacc_stage30 <= 1'b0;
      xacc_stage31 <= 1'b0;
      xacc_stage32 <= 1'b0;
      xacc_done_q  <= 1'b0;
    end else begin
      xacc_stage30 <= xacc_go;
      xacc_stage31 <= xacc_stage30;
      xacc_stage32 <= xacc_stage31;
      xacc_done_q  <= xacc_stage32;
      if (xacc_go) begin
        xacc_busy <= 1'b1;
      end else if (xacc_stage32) begin
        xacc_busy <= 1'b0;
      end
    end
  end

  // REPORT ARRIVALS
  // A report arrives at r30 (job B's j29) and then moves through the same stages as an order.
  wire                      rpt_arrive;
  wire [    OOT_ACCT_W-1:0] rpt_acct;
  wire                      rpt_side;
  wire [ISSUER_FIELD_W-1:0] rpt_issuer;
  wire                      rpt_acct_in_range;
  wire                      rpt_iss_in_range;
  reg                       rpt_j30;
  reg                       rpt_j31;
  reg                       rpt_j32;

  assign rpt_acct_in_range = ({1'b0, rpt_acct} >> ACCT_AW) == {(OOT_ACCT_W + 1) {1'b0}};
  assign rpt_iss_in_range  = ({1'b0, rpt_issuer} >> ISSUER_AW) == {(ISSUER_FIELD_W + 1) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_j30 <= 1'b0;
      rpt_j31 <= 1'b0;
      rpt_j32 <= 1'b0;
    end else begin
      rpt_j30 <= rpt_arrive;
      rpt_j31 <= rpt_j30;
      rpt_j32 <= rpt_j31;
    end
  end

  wire arrival30;
  wire arrival31;

  assign arrival30 = job_stage[J_EXPO_RD+1] || xacc_stage30 || rpt_j30;
  assign arrival31 = job_stage[J_EXPO_SEL] || xacc_stage31 || rpt_j31;

  // ARRIVAL CONTEXT
  // One register set a stage from j30 to j32, because the next arrival reads while this one
  // selects.
  reg [  ACCT_AW-1:0] acct_index_j30;
  reg                 acct_in_range_j30;
  reg                 side_j30;
  reg [ISSUER_AW-1:0] iss_index_j30;
  reg                 iss_in_range_j30;
  reg [ AMOUNT_W-1:0] acct_limit_j30;
  reg [ AMOUNT_W-1:0] iss_limit_j30;
  reg [  ACCT_AW-1:0] acct_index_j31;
  reg                 acct_in_range_j31;
  reg                 side_j31;
  reg [ISSUER_AW-1:0] iss_index_j31;
  reg                 iss_in_range_j31;
  reg [  ACCT_AW-1:0] acct_index_j32;
  reg                 acct_in_range_j32;
  reg [ISSUER_AW-1:0] iss_index_j32;
  reg                 iss_in_range_j32;
  reg                 fnet_in_range_j30;  // the filled net is keyed by the account index
  reg                 fnet_in_range_j31;
  reg                 fnet_in_range_j32;

  always @(posedge clk) begin
    if (job_rd) begin
      acct_index_j30    <= rd_acct_index;
      acct_in_range_j30 <= rd_acct_in_range;
      side_j30          <= rd_side;
      iss_index_j30     <= rd_iss_index;
      iss_in_range_j30  <= rd_iss_in_range;
      acct_limit_j30    <= rd_acct_limit;
      iss_limit_j30     <= rd_iss_limit;
      fnet_in_range_j30 <= 1'b0;
    end else if (xacc_go) begin
      acct_index_j30    <= csr_xacc_index[ACCT_AW-1:0];
      acct_in_range_j30 <= csr_xacc_target == XTGT_ACCT;
      side_j30          <= 1'b0;
      iss_index_j30     <= csr_xacc_index[ISSUER_AW-1:0];
      iss_in_range_j30  <= csr_xacc_target == XTGT_ISSUER;
      fnet_in_range_j30 <= (GATE_X != 0) && csr_xacc_target == XTGT_FNET;
    end else if (rpt_arrive) begin
      acct_index_j30    <= rpt_acct[ACCT_AW-1:0];
      acct_in_range_j30 <= rpt_acct_in_range;
      side_j30          <= rpt_side;
      iss_index_j30     <= rpt_issuer[ISSUER_AW-1:0];
      iss_in_range_j30  <= rpt_iss_in_range;
      fnet_in_range_j30 <= rpt_acct_in_range;
    end
    if (arrival30) begin
      acct_index_j31    <= acct_index_j30;
      acct_in_range_j31 <= acct_in_range_j30;
      side_j31          <= side_j30;
      iss_index_j31     <= iss_index_j30;
      iss_in_range_j31  <= iss_in_range_j30;
      fnet_in_range_j31 <= fnet_in_range_j30;
    end
    if (arrival31) begin
      acct_index_j32    <= acct_index_j31;
      acct_in_range_j32 <= acct_in_range_j31;
      iss_index_j32     <= iss_index_j31;
      iss_in_range_j32  <= iss_in_range_j31;
      fnet_in_range_j32 <= fnet_in_range_j31;
    end
  end

  // SWEEP
  reg  [SWEEP_AW-1:0] sweep_addr;
  wire                sweep_active;

  assign sweep_active = !expo_sweep_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr      <= {SWEEP_AW{1'b0}};
      expo_sweep_done <= 1'b0;
    end else if (sweep_active) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) begin
        expo_sweep_done <= 1'b1;
      end
    end
  end

  wire sweep_acct;
  wire sweep_iss;

  assign sweep_acct = sweep_active && (({1'b0, sweep_addr} >> ACCT_AW) == {(SWEEP_AW + 1) {1'b0}});
  assign sweep_iss = sweep_active && (({1'b0, sweep_addr} >> ISSUER_AW) == {(SWEEP_AW + 1) {1'b0}});

  // WRITE BUFFERS
  // Every commit enters its buffer and reaches the RAM in a later cycle without a read.
  wire                 acct_wr;
  wire                 iss_wr;
  wire [  AWORD_W-1:0] acct_wr_word;
  wire [  IWORD_W-1:0] iss_wr_word;
  wire                 acct_rd;
  wire                 iss_rd;
  wire                 acct_drain;
  wire                 iss_drain;
  wire                 acct_head_valid;
  wire [  ACCT_AW-1:0] acct_head_key;
  wire [  AWORD_W-1:0] acct_head_word;
  wire                 acct_find_hit;
  wire [  AWORD_W-1:0] acct_find_word;
  wire                 iss_head_valid;
  wire [ISSUER_AW-1:0] iss_head_key;
  wire [  IWORD_W-1:0] iss_head_word;
  wire                 iss_find_hit;
  wire [  IWORD_W-1:0] iss_find_word;

  assign acct_drain = acct_head_valid && !acct_rd;
  assign iss_drain  = iss_head_valid && !iss_rd;

  sptr_expo_wbuf #(
      .KEY_W (ACCT_AW),
      .DATA_W(AWORD_W),
      .DEPTH (EXPO_WBUF_DEPTH)
  ) u_acct_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (acct_wr),
      .push_key  (acct_index_j32),
      .push_data (acct_wr_word),
      .pop       (acct_drain),
      .head_valid(acct_head_valid),
      .head_key  (acct_head_key),
      .head_data (acct_head_word),
      .find_key  (acct_index_j30),
      .find_hit  (acct_find_hit),
      .find_data (acct_find_word)
  );

  sptr_expo_wbuf #(
      .KEY_W (ISSUER_AW),
      .DATA_W(IWORD_W),
      .DEPTH (EXPO_WBUF_DEPTH)
  ) u_iss_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (iss_wr),
      .push_key  (iss_index_j32),
      .push_data (iss_wr_word),
      .pop       (iss_drain),
      .head_valid(iss_head_valid),
      .head_key  (iss_head_key),
      .head_data (iss_head_word),
      .find_key  (iss_index_j30),
      .find_hit  (iss_find_hit),
      .find_data (iss_find_word)
  );

  // RAM PORTS
  // The sweep, then the read of an arrival, then the buffer head. Reads never come in two
  // cycles running, so the head waits at most one cycle.
  wire                 acct_ram_en;
  wire                 acct_ram_we;
  wire [  ACCT_AW-1:0] acct_ram_addr;
  wire [  AWORD_W-1:0] acct_ram_wdata;
  wire [  AWORD_W-1:0] acct_ram_rdata;
  wire                 iss_ram_en;
  wire                 iss_ram_we;
  wire [ISSUER_AW-1:0] iss_ram_addr;
  wire [  IWORD_W-1:0] iss_ram_wdata;
  wire [  IWORD_W-1:0] iss_ram_rdata;
  wire [  ACCT_AW-1:0] acct_rd_index;
  wire [ISSUER_AW-1:0] iss_rd_index;

  assign acct_rd = (job_rd && rd_acct_in_range) || (xacc_go && csr_xacc_target == XTGT_ACCT) ||
                   (rpt_arrive && rpt_acct_in_range);
  assign iss_rd = (job_rd && rd_iss_in_range) || (xacc_go && csr_xacc_target == XTGT_ISSUER) ||
                  (rpt_arrive && rpt_iss_in_range);
  assign acct_rd_index = job_rd ? rd_acct_index :
                         (rpt_arrive ? rpt_acct[ACCT_AW-1:0] : csr_xacc_index[ACCT_AW-1:0]);
  assign iss_rd_index = job_rd ? rd_iss_index :
                        (rpt_arrive ? rpt_issuer[ISSUER_AW-1:0] : csr_xacc_index[ISSUER_AW-1:0]);

  assign acct_ram_en = sweep_acct || acct_rd || acct_drain;
  assign acct_ram_we = sweep_acct || acct_drain;
  assign acct_ram_addr  = sweep_active ? sweep_addr[ACCT_AW-1:0] :
                          acct_rd ? acct_rd_index : acct_head_key;
  assign acct_ram_wdata = sweep_active ? {AWORD_W{1'b0}} : acct_head_word;

  assign iss_ram_en = sweep_iss || iss_rd || iss_drain;
  assign iss_ram_we = sweep_iss || iss_drain;
  assign iss_ram_addr  = sweep_active ? sweep_addr[ISSUER_AW-1:0] :
                         iss_rd ? iss_rd_index : iss_head_key;
  assign iss_ram_wdata = sweep_active ? {IWORD_W{1'b0}} : iss_head_word;

  sptr_ram_sp #(
      .DEPTH(ACCT_DEPTH),
      .WIDTH(AWORD_W)
  ) u_acct_ram (
      .clk  (clk),
      .en   (acct_ram_en),
      .we   (acct_ram_we),
      .addr (acct_ram_addr),
      .wdata(acct_ram_wdata),
      .rdata(acct_ram_rdata)
  );

  sptr_ram_sp #(
      .DEPTH(ISS_DEPTH),
      .WIDTH(IWORD_W)
  ) u_iss_ram (
      .clk  (clk),
      .en   (iss_ram_en),
      .we   (iss_ram_we),
      .addr (iss_ram_addr),
      .wdata(iss_ram_wdata),
      .rdata(iss_ram_rdata)
  );

  // STORED WORD AND ROOM, j30
  // The buffer holds every commit that was not in the RAM at this arrival's read, except the
  // one of the previous arrival, which lands in this cycle and is forwarded instead. Only the
  // word that is used is checked for parity.
  wire                acct_fwd_next;
  wire                iss_fwd_next;
  wire                fnet_fwd_next;
  wire [ AWORD_W-1:0] acct_stored;
  wire [ IWORD_W-1:0] iss_stored;
  wire [ FWORD_W-1:0] fnet_stored;
  wire                fnet_wr;
  wire                fnet_find_hit;
  wire [ FWORD_W-1:0] fnet_find_word;
  wire [ FWORD_W-1:0] fnet_ram_rdata;
  wire                wr_flip;
  wire                order_accr;
  reg                 sel_valid;
  reg                 sel_acct_fwd;
  reg                 sel_iss_fwd;
  reg                 sel_fnet_fwd;
  reg  [ AEXPO_W-1:0] sel_acct_word;
  reg  [ IEXPO_W-1:0] sel_iss_word;
  reg  [  FNET_W-1:0] sel_fnet_word;
  reg                 sel_acct_bad;
  reg                 sel_iss_bad;
  reg                 sel_fnet_bad;
  reg  [AMOUNT_W-1:0] sel_notional;
  reg  [AMOUNT_W-1:0] sel_acct_room;
  reg                 sel_acct_under;
  reg  [AMOUNT_W-1:0] sel_iss_room;
  reg                 sel_iss_under;
  reg  [AMOUNT_W-1:0] rpt_amount_a;
  reg  [ DELTA_W-1:0] sel_fnet_delta;

  assign acct_fwd_next = acct_wr && acct_in_range_j30 && (acct_index_j32 == acct_index_j30);
  assign iss_fwd_next = iss_wr && iss_in_range_j30 && (iss_index_j32 == iss_index_j30);
  assign fnet_fwd_next = fnet_wr && fnet_in_range_j30 && (acct_index_j32 == acct_index_j30);
  assign acct_stored = acct_find_hit ? acct_find_word : acct_ram_rdata;
  assign iss_stored = iss_find_hit ? iss_find_word : iss_ram_rdata;
  assign fnet_stored = fnet_find_hit ? fnet_find_word : fnet_ram_rdata;

  // In Gate-X the pricing pipeline also returns report notionals, so only an order's own j30
  // loads the room.
  assign order_accr = accr_valid && ((GATE_X == 0) || job_stage[J_ACCR_OUT]);

  always @(posedge clk) begin
    if (arrival30) begin
      sel_acct_word <= acct_stored[AEXPO_W-1:0];
      sel_iss_word  <= iss_stored[IEXPO_W-1:0];
      sel_fnet_word <= fnet_stored[FNET_W-1:0];
      sel_acct_bad  <= acct_fwd_next ? wr_flip : (acct_in_range_j30 && (^acct_stored));
      sel_iss_bad   <= iss_fwd_next ? wr_flip : (iss_in_range_j30 && (^iss_stored));
      sel_fnet_bad  <= fnet_fwd_next ? wr_flip : (fnet_in_range_j30 && (^fnet_stored));
    end
    if (order_accr) begin
      sel_notional                    <= accr_notional;
      {sel_acct_under, sel_acct_room} <= {1'b0, acct_limit_j30} - {1'b0, accr_notional};
      {sel_iss_under, sel_iss_room}   <= {1'b0, iss_limit_j30} - {1'b0, accr_notional};
    end
  end

  // FILLED NET DELTA
  // Job A's notional leaves the pricing pipeline at r30 and is signed here, a stage before
  // the select, with buy positive. An access adjust takes operand A as it is.
  always @(posedge clk) begin
    if (rpt_arrive) begin
      rpt_amount_a <= accr_notional;
    end
    if (arrival30) begin
      if (rpt_j30) begin
        sel_fnet_delta <= side_j30 ? -{2'b00, rpt_amount_a} : {2'b00, rpt_amount_a};
      end else begin
        sel_fnet_delta <= {{2{csr_xacc_a[AMOUNT_W-1]}}, csr_xacc_a};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid    <= 1'b0;
      sel_acct_fwd <= 1'b0;
      sel_iss_fwd  <= 1'b0;
      sel_fnet_fwd <= 1'b0;
    end else begin
      sel_valid    <= arrival30;
      sel_acct_fwd <= arrival30 && acct_fwd_next;
      sel_iss_fwd  <= arrival30 && iss_fwd_next;
      sel_fnet_fwd <= arrival30 && fnet_fwd_next;
    end
  end

  // SELECT, j31
  // The forward words are the select results of two cycles back, whether committed or not.
  wire                dec_acct_ok;
  wire                dec_iss_ok;
  wire [ AEXPO_W-1:0] dec_acct_new;
  wire [ IEXPO_W-1:0] dec_iss_new;
  wire [  FNET_W-1:0] dec_fnet_new;
  wire [AMOUNT_W-1:0] dec_ra;
  wire [AMOUNT_W-1:0] dec_rb;
  wire [AMOUNT_W-1:0] rpt_release;
  reg  [ AEXPO_W-1:0] fwd_acct_word;
  reg  [ IEXPO_W-1:0] fwd_iss_word;
  reg  [  FNET_W-1:0] fwd_fnet_word;

  always @(posedge clk) begin
    fwd_acct_word <= dec_acct_new;
    fwd_iss_word  <= dec_iss_new;
    fwd_fnet_word <= dec_fnet_new;
  end

  sptr_expo_sel u_sel (
      .clk            (clk),
      .sel_access     (xacc_stage31),
      .sel_op         (csr_xacc_op),
      .sel_target     (csr_xacc_target),
      .sel_report     (rpt_j31),
      .sel_side       (side_j31),
      .sel_bad        (sel_acct_bad || sel_iss_bad || sel_fnet_bad),
      .sel_acct_fwd   (sel_acct_fwd),
      .sel_iss_fwd    (sel_iss_fwd),
      .sel_acct_last  (fwd_acct_word),
      .sel_iss_last   (fwd_iss_word),
      .sel_acct_stored(sel_acct_word),
      .sel_iss_stored (sel_iss_word),
      .sel_fnet_fwd   (sel_fnet_fwd),
      .sel_fnet_last  (fwd_fnet_word),
      .sel_fnet_stored(sel_fnet_word),
      .sel_fnet_delta (sel_fnet_delta),
      .sel_release    (rpt_release),
      .sel_notional   (sel_notional),
      .sel_acct_room  (sel_acct_room),
      .sel_acct_under (sel_acct_under),
      .sel_iss_room   (sel_iss_room),
      .sel_iss_under  (sel_iss_under),
      .sel_a          (csr_xacc_a),
      .sel_b          (csr_xacc_b),
      .sel_acct_ok    (dec_acct_ok),
      .sel_iss_ok     (dec_iss_ok),
      .sel_acct_new   (dec_acct_new),
      .sel_iss_new    (dec_iss_new),
      .sel_fnet_new   (dec_fnet_new),
      .sel_ra         (dec_ra),
      .sel_rb         (dec_rb)
  );

  // REPORT FIELDS AT THE SELECT
  wire                rpt_price_ok;
  wire                rpt_close;
  wire [  XOUT_W-1:0] rpt_outcome;
  wire [HANDLE_W-1:0] rpt_handle;
  wire                rsv_perr;
  wire [HANDLE_W-1:0] rsv_perr_index;
  wire [AMOUNT_W-1:0] rsv_xacc_ra;
  wire                rsv_xacc_perr;
  reg                 dec_perr;
  reg                 dec_acct_bad;
  reg                 dec_iss_bad;
  reg                 dec_fnet_bad;
  reg                 dec_price_ok;
  reg                 dec_close;
  reg  [HANDLE_W-1:0] dec_handle;

  always @(posedge clk) begin
    if (sel_valid) begin
      dec_perr     <= sel_acct_bad || sel_iss_bad || sel_fnet_bad;
      dec_acct_bad <= sel_acct_bad;
      dec_iss_bad  <= sel_iss_bad;
      dec_fnet_bad <= sel_fnet_bad;
      dec_price_ok <= rpt_price_ok;
      dec_close    <= rpt_close;
      dec_handle   <= rpt_handle;
    end
  end

  // COMMIT, j32
  // A set or adjust with its injection bit stores inverted parity. A report commits each word
  // that is in range and good, and the filled net only with valid pricing.
  wire job_take;
  wire job_commit;
  wire xacc_write;

  assign job_take = job_dec && chk_other_ok && dec_acct_ok && dec_iss_ok && !dec_perr &&
                    acct_in_range_j32 && iss_in_range_j32;
  assign job_commit = job_take && ((GATE_X == 0) || (oot_hdl_valid && !oot_hdl_perr));
  assign xacc_write = xacc_stage32 &&
                      (csr_xacc_op == XOP_SET || (csr_xacc_op == XOP_ADJUST && !dec_perr));
  assign acct_wr = job_commit || (xacc_write && csr_xacc_target == XTGT_ACCT) ||
                   (rpt_j32 && acct_in_range_j32 && !dec_acct_bad);
  assign iss_wr = job_commit || (xacc_write && csr_xacc_target == XTGT_ISSUER) ||
                  (rpt_j32 && iss_in_range_j32 && !dec_iss_bad);
  assign fnet_wr = (GATE_X != 0) && ((xacc_write && csr_xacc_target == XTGT_FNET) ||
                                     (rpt_j32 && fnet_in_range_j32 && !dec_fnet_bad &&
                                      dec_price_ok));
  assign wr_flip = xacc_write && csr_xacc_inject;
  assign acct_wr_word = {(^dec_acct_new) ^ wr_flip, dec_acct_new};
  assign iss_wr_word = {(^dec_iss_new) ^ wr_flip, dec_iss_new};

  assign expo_acct_ok = dec_acct_ok;
  assign expo_iss_ok = dec_iss_ok;
  assign expo_perr = dec_perr;
  assign expo_ord_take = job_take;
  assign expo_ord_commit = job_commit;
  assign expo_xacc_done = xacc_stage32;
  assign expo_xacc_ra = ((GATE_X != 0) && csr_xacc_target == XTGT_RSV) ? rsv_xacc_ra : dec_ra;
  assign expo_xacc_rb = dec_rb;
  assign expo_xacc_perr = dec_perr ||
                          ((GATE_X != 0) && csr_xacc_target == XTGT_RSV && rsv_xacc_perr);

  // REPORT OUTCOME AND FREE HANDLE
  // Counted at r33 and the handle of a closing report pushed at r34.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expo_rpt_cnt_valid   <= 1'b0;
      expo_rpt_cnt_code    <= XOUT_FILL;
      expo_rpt_free        <= 1'b0;
      expo_rpt_free_handle <= {HANDLE_W{1'b0}};
    end else begin
      expo_rpt_cnt_valid <= rpt_j31;
      if (rpt_j31) begin
        if (rsv_perr || sel_acct_bad || sel_iss_bad || sel_fnet_bad) begin
          expo_rpt_cnt_code <= XOUT_EXPO_PARITY;
        end else if (!rpt_price_ok) begin
          expo_rpt_cnt_code <= XOUT_UNPRICED;
        end else begin
          expo_rpt_cnt_code <= rpt_outcome;
        end
      end
      expo_rpt_free <= rpt_j32 && dec_close;
      if (rpt_j32) begin
        expo_rpt_free_handle <= dec_handle;
      end
    end
  end

  // PARITY EVENTS
  // One event a cycle, lowest table first: account, issuer, reservation, filled net. A word
  // that fails while an event of its own table still waits replaces that event, which PARITY
  // would not have kept anyway.
  localparam PEND_ACCT = 0;
  localparam PEND_ISS = 1;
  localparam PEND_RSV = 2;
  localparam PEND_FNET = 3;

  reg  [          3:0] perr_pending;
  reg  [  ACCT_AW-1:0] pend_acct_index;
  reg  [ISSUER_AW-1:0] pend_iss_index;
  reg  [ HANDLE_W-1:0] pend_rsv_index;
  reg  [  ACCT_AW-1:0] pend_fnet_index;
  wire [          3:0] perr_new;
  wire [          3:0] perr_all;
  wire [  ACCT_AW-1:0] event_acct_index;
  wire [ISSUER_AW-1:0] event_iss_index;
  wire [ HANDLE_W-1:0] event_rsv_index;
  wire [  ACCT_AW-1:0] event_fnet_index;

  assign perr_new = {
    sel_valid && sel_fnet_bad, rsv_perr, sel_valid && sel_iss_bad, sel_valid && sel_acct_bad
  };
  assign perr_all = perr_pending | perr_new;
  assign event_acct_index = perr_new[PEND_ACCT] ? acct_index_j31 : pend_acct_index;
  assign event_iss_index = perr_new[PEND_ISS] ? iss_index_j31 : pend_iss_index;
  assign event_rsv_index = perr_new[PEND_RSV] ? rsv_perr_index : pend_rsv_index;
  assign event_fnet_index = perr_new[PEND_FNET] ? acct_index_j31 : pend_fnet_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expo_perr_valid <= 1'b0;
      expo_perr_table <= TID_AEXPO;
      expo_perr_index <= {TBL_INDEX_W{1'b0}};
      perr_pending    <= 4'b0000;
      pend_acct_index <= {ACCT_AW{1'b0}};
      pend_iss_index  <= {ISSUER_AW{1'b0}};
      pend_rsv_index  <= {HANDLE_W{1'b0}};
      pend_fnet_index <= {ACCT_AW{1'b0}};
    end else begin
      expo_perr_valid <= |perr_all;
      pend_acct_index <= event_acct_index;
      pend_iss_index  <= event_iss_index;
      pend_rsv_index  <= event_rsv_index;
      pend_fnet_index <= event_fnet_index;
      if (perr_all[PEND_ACCT]) begin
        expo_perr_table <= TID_AEXPO;
        expo_perr_index <= {{(TBL_INDEX_W - ACCT_AW) {1'b0}}, event_acct_index};
        perr_pending    <= perr_all & 4'b1110;
      end else if (perr_all[PEND_ISS]) begin
        expo_perr_table <= TID_IEXPO;
        expo_perr_index <= {{(TBL_INDEX_W - ISSUER_AW) {1'b0}}, event_iss_index};
        perr_pending    <= perr_all & 4'b1100;
      end else if (perr_all[PEND_RSV]) begin
        expo_perr_table <= TID_RSV;
        expo_perr_index <= {{(TBL_INDEX_W - HANDLE_W) {1'b0}}, event_rsv_index};
        perr_pending    <= perr_all & 4'b1000;
      end else if (perr_all[PEND_FNET]) begin
        expo_perr_table <= TID_FNET;
        expo_perr_index <= {{(TBL_INDEX_W - ACCT_AW) {1'b0}}, event_fnet_index};
        perr_pending    <= 4'b0000;
      end
    end
  end

  // GATE-X WORDS
  // The filled net per account, and the report context with the reservation words.
  // The buffer state is read by the checker in both builds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fnet_drain;
  wire fnet_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (GATE_X != 0) begin : g_gate_x
      wire               fnet_rd;
      wire [ACCT_AW-1:0] fnet_rd_index;
      wire [FWORD_W-1:0] fnet_wr_word;
      wire [ACCT_AW-1:0] fnet_head_key;
      wire [FWORD_W-1:0] fnet_head_word;
      wire               fnet_ram_en;
      wire               fnet_ram_we;
      wire [ACCT_AW-1:0] fnet_ram_addr;
      wire [FWORD_W-1:0] fnet_ram_wdata;
      wire               sweep_rsv;

      // FILLED NET
      // Read at the arrival and committed at j32 like the account words, so the account
      // buffer's depth holds here too.
      assign fnet_rd = (xacc_go && csr_xacc_target == XTGT_FNET) ||
                       (rpt_arrive && rpt_acct_in_range);
      assign fnet_rd_index = rpt_arrive ? rpt_acct[ACCT_AW-1:0] : csr_xacc_index[ACCT_AW-1:0];
      assign fnet_wr_word = {(^dec_fnet_new) ^ wr_flip, dec_fnet_new};
      assign fnet_drain = fnet_head_valid && !fnet_rd;

      sptr_expo_wbuf #(
          .KEY_W (ACCT_AW),
          .DATA_W(FWORD_W),
          .DEPTH (FNET_WBUF_DEPTH)
      ) u_fnet_wbuf (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (fnet_wr),
          .push_key  (acct_index_j32),
          .push_data (fnet_wr_word),
          .pop       (fnet_drain),
          .head_valid(fnet_head_valid),
          .head_key  (fnet_head_key),
          .head_data (fnet_head_word),
          .find_key  (acct_index_j30),
          .find_hit  (fnet_find_hit),
          .find_data (fnet_find_word)
      );

      assign fnet_ram_en = sweep_acct || fnet_rd || fnet_drain;
      assign fnet_ram_we = sweep_acct || fnet_drain;
      assign fnet_ram_addr  = sweep_active ? sweep_addr[ACCT_AW-1:0] :
                              (fnet_rd ? fnet_rd_index : fnet_head_key);
      assign fnet_ram_wdata = sweep_active ? {FWORD_W{1'b0}} : fnet_head_word;

      sptr_ram_sp #(
          .DEPTH(ACCT_DEPTH),
          .WIDTH(FWORD_W)
      ) u_fnet_ram (
          .clk  (clk),
          .en   (fnet_ram_en),
          .we   (fnet_ram_we),
          .addr (fnet_ram_addr),
          .wdata(fnet_ram_wdata),
          .rdata(fnet_ram_rdata)
      );

      // REPORTS AND RESERVATIONS
      assign sweep_rsv = sweep_active &&
          (({1'b0, sweep_addr} >> HANDLE_AW) == {(SWEEP_AW + 1) {1'b0}});

      sptr_expo_report #(
          .HANDLE_AW(HANDLE_AW)
      ) u_report (
          .clk              (clk),
          .rst_n            (rst_n),
          .sweep_write      (sweep_rsv),
          .sweep_addr       (sweep_addr[HANDLE_AW-1:0]),
          .sched_rpt_valid  (sched_rpt_valid),
          .sched_rpt_handle (sched_rpt_handle),
          .sched_rpt_acct   (sched_rpt_acct),
          .sched_rpt_side   (sched_rpt_side),
          .sched_rpt_issuer (sched_rpt_issuer),
          .sched_rpt_outcome(sched_rpt_outcome),
          .sched_rpt_close  (sched_rpt_close),
          .accr_notional    (accr_notional),
          .chk_price_ok     (chk_price_ok),
          .ord_write        (job_commit),
          .ord_handle       (oot_hdl_head),
          .ord_notional     (sel_notional),
          .xacc_go          (xacc_go && csr_xacc_target == XTGT_RSV),
          .xacc_index       (csr_xacc_index[HANDLE_AW-1:0]),
          .xacc_op          (csr_xacc_op),
          .xacc_a           (csr_xacc_a),
          .xacc_inject      (csr_xacc_inject),
          .rpt_arrive       (rpt_arrive),
          .rpt_acct         (rpt_acct),
          .rpt_side         (rpt_side),
          .rpt_issuer       (rpt_issuer),
          .rpt_release      (rpt_release),
          .rpt_price_ok     (rpt_price_ok),
          .rpt_close        (rpt_close),
          .rpt_outcome      (rpt_outcome),
          .rpt_handle       (rpt_handle),
          .rsv_perr         (rsv_perr),
          .rsv_perr_index   (rsv_perr_index),
          .rsv_xacc_ra      (rsv_xacc_ra),
          .rsv_xacc_perr    (rsv_xacc_perr)
      );
    end else begin : g_gate
      assign fnet_drain      = 1'b0;
      assign fnet_head_valid = 1'b0;
      assign fnet_find_hit   = 1'b0;
      assign fnet_find_word  = {FWORD_W{1'b0}};
      assign fnet_ram_rdata  = {FWORD_W{1'b0}};
      assign rpt_arrive      = 1'b0;
      assign rpt_acct        = {OOT_ACCT_W{1'b0}};
      assign rpt_side        = 1'b0;
      assign rpt_issuer      = {ISSUER_FIELD_W{1'b0}};
      assign rpt_release     = {AMOUNT_W{1'b0}};
      assign rpt_price_ok    = 1'b0;
      assign rpt_close       = 1'b0;
      assign rpt_outcome     = {XOUT_W{1'b0}};
      assign rpt_handle      = {HANDLE_W{1'b0}};
      assign rsv_perr        = 1'b0;
      assign rsv_perr_index  = {HANDLE_W{1'b0}};
      assign rsv_xacc_ra     = {AMOUNT_W{1'b0}};
      assign rsv_xacc_perr   = 1'b0;
    end
  endgenerate

endmodule
