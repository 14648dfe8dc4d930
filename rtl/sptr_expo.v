// Account and issuer exposure with read-modify-write at the exposure stage.
module sptr_expo #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10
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
    input  wire        csr_xacc_target,
    input  wire [11:0] csr_xacc_index,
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
  /* verilator lint_on UNUSEDPARAM */

  localparam ACCT_DEPTH = 1 << ACCT_AW;
  localparam ISS_DEPTH = 1 << ISSUER_AW;
  localparam SWEEP_AW = (ACCT_AW > ISSUER_AW) ? ACCT_AW : ISSUER_AW;
  localparam AWORD_W = AEXPO_W + 1;  // parity on top
  localparam IWORD_W = IEXPO_W + 1;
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
  wire xacc_go;

  assign job_near = |job_stage[NEAR_HI:NEAR_LO];
  assign xacc_go  = expo_sweep_done & csr_xacc_req & !xacc_busy & !xacc_done_q & !job_near;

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

  wire arrival30;
  wire arrival31;

  assign arrival30 = job_stage[J_EXPO_RD+1] || xacc_stage30;
  assign arrival31 = job_stage[J_EXPO_SEL] || xacc_stage31;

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

  always @(posedge clk) begin
    if (job_rd) begin
      acct_index_j30    <= rd_acct_index;
      acct_in_range_j30 <= rd_acct_in_range;
      side_j30          <= rd_side;
      iss_index_j30     <= rd_iss_index;
      iss_in_range_j30  <= rd_iss_in_range;
      acct_limit_j30    <= rd_acct_limit;
      iss_limit_j30     <= rd_iss_limit;
    end else if (xacc_go) begin
      acct_index_j30    <= csr_xacc_index[ACCT_AW-1:0];
      acct_in_range_j30 <= !csr_xacc_target;
      side_j30          <= 1'b0;
      iss_index_j30     <= csr_xacc_index[ISSUER_AW-1:0];
      iss_in_range_j30  <= csr_xacc_target;
    end
    if (arrival30) begin
      acct_index_j31    <= acct_index_j30;
      acct_in_range_j31 <= acct_in_range_j30;
      side_j31          <= side_j30;
      iss_index_j31     <= iss_index_j30;
      iss_in_range_j31  <= iss_in_range_j30;
    end
    if (arrival31) begin
      acct_index_j32    <= acct_index_j31;
      acct_in_range_j32 <= acct_in_range_j31;
      iss_index_j32     <= iss_index_j31;
      iss_in_range_j32  <= iss_in_range_j31;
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

  assign acct_rd = (job_rd && rd_acct_in_range) || (xacc_go && !csr_xacc_target);
  assign iss_rd = (job_rd && rd_iss_in_range) || (xacc_go && csr_xacc_target);
  assign acct_rd_index = job_rd ? rd_acct_index : csr_xacc_index[ACCT_AW-1:0];
  assign iss_rd_index = job_rd ? rd_iss_index : csr_xacc_index[ISSUER_AW-1:0];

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
  wire [ AWORD_W-1:0] acct_stored;
  wire [ IWORD_W-1:0] iss_stored;
  wire                wr_flip;
  reg                 sel_valid;
  reg                 sel_acct_fwd;
  reg                 sel_iss_fwd;
  reg  [ AEXPO_W-1:0] sel_acct_word;
  reg  [ IEXPO_W-1:0] sel_iss_word;
  reg                 sel_acct_bad;
  reg                 sel_iss_bad;
  reg  [AMOUNT_W-1:0] sel_notional;
  reg  [AMOUNT_W-1:0] sel_acct_room;
  reg                 sel_acct_under;
  reg  [AMOUNT_W-1:0] sel_iss_room;
  reg                 sel_iss_under;

  assign acct_fwd_next = acct_wr && acct_in_range_j30 && (acct_index_j32 == acct_index_j30);
  assign iss_fwd_next = iss_wr && iss_in_range_j30 && (iss_index_j32 == iss_index_j30);
  assign acct_stored = acct_find_hit ? acct_find_word : acct_ram_rdata;
  assign iss_stored = iss_find_hit ? iss_find_word : iss_ram_rdata;

  always @(posedge clk) begin
    if (arrival30) begin
      sel_acct_word <= acct_stored[AEXPO_W-1:0];
      sel_iss_word  <= iss_stored[IEXPO_W-1:0];
      sel_acct_bad  <= acct_fwd_next ? wr_flip : (acct_in_range_j30 && (^acct_stored));
      sel_iss_bad   <= iss_fwd_next ? wr_flip : (iss_in_range_j30 && (^iss_stored));
    end
    if (accr_valid) begin
      sel_notional                    <= accr_notional;
      {sel_acct_under, sel_acct_room} <= {1'b0, acct_limit_j30} - {1'b0, accr_notional};
      {sel_iss_under, sel_iss_room}   <= {1'b0, iss_limit_j30} - {1'b0, accr_notional};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid    <= 1'b0;
      sel_acct_fwd <= 1'b0;
      sel_iss_fwd  <= 1'b0;
    end else begin
      sel_valid    <= arrival30;
      sel_acct_fwd <= arrival30 && acct_fwd_next;
      sel_iss_fwd  <= arrival30 && iss_fwd_next;
    end
  end

  // SELECT, j31
  // The forward words are the select results of two cycles back, whether committed or not.
  wire                dec_acct_ok;
  wire                dec_iss_ok;
  wire [ AEXPO_W-1:0] dec_acct_new;
  wire [ IEXPO_W-1:0] dec_iss_new;
  wire [AMOUNT_W-1:0] dec_ra;
  wire [AMOUNT_W-1:0] dec_rb;
  reg  [ AEXPO_W-1:0] fwd_acct_word;
  reg  [ IEXPO_W-1:0] fwd_iss_word;

  always @(posedge clk) begin
    fwd_acct_word <= dec_acct_new;
    fwd_iss_word  <= dec_iss_new;
  end

  sptr_expo_sel u_sel (
      .clk            (clk),
      .sel_access     (xacc_stage31),
      .sel_op         (csr_xacc_op),
      .sel_target     (csr_xacc_target),
      .sel_side       (side_j31),
      .sel_bad        (sel_acct_bad || sel_iss_bad),
      .sel_acct_fwd   (sel_acct_fwd),
      .sel_iss_fwd    (sel_iss_fwd),
      .sel_acct_last  (fwd_acct_word),
      .sel_iss_last   (fwd_iss_word),
      .sel_acct_stored(sel_acct_word),
      .sel_iss_stored (sel_iss_word),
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
      .sel_ra         (dec_ra),
      .sel_rb         (dec_rb)
  );

  reg dec_perr;

  always @(posedge clk) begin
    if (sel_valid) begin
      dec_perr <= sel_acct_bad || sel_iss_bad;
    end
  end

  // COMMIT, j32
  // A set or adjust with its injection bit stores inverted parity.
  wire job_commit;
  wire xacc_write;

  assign job_commit = job_dec && chk_other_ok && dec_acct_ok && dec_iss_ok && !dec_perr &&
                      acct_in_range_j32 && iss_in_range_j32;
  assign xacc_write = xacc_stage32 &&
                      (csr_xacc_op == XOP_SET || (csr_xacc_op == XOP_ADJUST && !dec_perr));
  assign acct_wr = job_commit || (xacc_write && !csr_xacc_target);
  assign iss_wr = job_commit || (xacc_write && csr_xacc_target);
  assign wr_flip = xacc_write && csr_xacc_inject;
  assign acct_wr_word = {(^dec_acct_new) ^ wr_flip, dec_acct_new};
  assign iss_wr_word = {(^dec_iss_new) ^ wr_flip, dec_iss_new};

  assign expo_acct_ok = dec_acct_ok;
  assign expo_iss_ok = dec_iss_ok;
  assign expo_perr = dec_perr;
  assign expo_xacc_done = xacc_stage32;
  assign expo_xacc_ra = dec_ra;
  assign expo_xacc_rb = dec_rb;
  assign expo_xacc_perr = dec_perr;

  // PARITY EVENTS
  // One event a cycle, the account word first and the issuer word a cycle later.
  reg                 perr_iss_pending;
  reg [ISSUER_AW-1:0] perr_iss_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expo_perr_valid  <= 1'b0;
      expo_perr_table  <= TID_AEXPO;
      expo_perr_index  <= {TBL_INDEX_W{1'b0}};
      perr_iss_pending <= 1'b0;
      perr_iss_index   <= {ISSUER_AW{1'b0}};
    end else if (sel_valid && sel_acct_bad) begin
      expo_perr_valid  <= 1'b1;
      expo_perr_table  <= TID_AEXPO;
      expo_perr_index  <= {{(TBL_INDEX_W - ACCT_AW) {1'b0}}, acct_index_j31};
      perr_iss_pending <= sel_iss_bad;
      perr_iss_index   <= iss_index_j31;
    end else if (sel_valid && sel_iss_bad) begin
      expo_perr_valid  <= 1'b1;
      expo_perr_table  <= TID_IEXPO;
      expo_perr_index  <= {{(TBL_INDEX_W - ISSUER_AW) {1'b0}}, iss_index_j31};
      perr_iss_pending <= 1'b0;
    end else if (perr_iss_pending) begin
      expo_perr_valid  <= 1'b1;
      expo_perr_table  <= TID_IEXPO;
      expo_perr_index  <= {{(TBL_INDEX_W - ISSUER_AW) {1'b0}}, perr_iss_index};
      perr_iss_pending <= 1'b0;
    end else begin
      expo_perr_valid <= 1'b0;
    end
  end

endmodule
