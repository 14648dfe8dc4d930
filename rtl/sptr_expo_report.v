// Report context and reservation words of the Gate-X exposure unit.
module sptr_expo_report #(
    parameter HANDLE_AW = 14
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 sweep_write,
    input  wire [HANDLE_AW-1:0] sweep_addr,
    input  wire                 sched_rpt_valid,
    // Handle bits at and above HANDLE_AW are zero, because every handle indexes the table.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         13:0] sched_rpt_handle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         11:0] sched_rpt_acct,
    input  wire                 sched_rpt_side,
    input  wire [          9:0] sched_rpt_issuer,
    input  wire [          3:0] sched_rpt_outcome,
    input  wire                 sched_rpt_close,
    input  wire [         63:0] accr_notional,
    input  wire                 chk_price_ok,
    input  wire                 ord_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         13:0] ord_handle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         63:0] ord_notional,
    input  wire                 xacc_go,
    input  wire [HANDLE_AW-1:0] xacc_index,
    input  wire [          1:0] xacc_op,
    input  wire [         63:0] xacc_a,
    input  wire                 xacc_inject,
    output wire                 rpt_arrive,
    output wire [         11:0] rpt_acct,
    output wire                 rpt_side,
    output wire [          9:0] rpt_issuer,
    output wire [         63:0] rpt_release,
    output wire                 rpt_price_ok,
    output wire                 rpt_close,
    output wire [          3:0] rpt_outcome,
    output reg  [         13:0] rpt_handle,
    output wire                 rsv_perr,
    output reg  [         13:0] rsv_perr_index,
    output wire [         63:0] rsv_xacc_ra,
    output wire                 rsv_xacc_perr
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RSV_DEPTH = 1 << HANDLE_AW;
  localparam RWORD_W = RSV_W + 1;  // parity on top
  localparam CTX_DEPTH = 16;
  localparam CTX_AW = 4;
  localparam CTX_W = HANDLE_AW + OOT_ACCT_W + 1 + ISSUER_FIELD_W + XOUT_W + 1;

  // REPORT TIMELINE
  // Bit k is set at rk of a report, counted from job A. Job B brings the context at r1.
  reg [R_ARRIVE:2] rpt_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_stage <= {(R_ARRIVE - 1) {1'b0}};
    end else begin
      rpt_stage <= {rpt_stage[R_ARRIVE-1:2], sched_rpt_valid};
    end
  end

  // REPORT CONTEXT
  // One entry a report from job B to its arrival. Arrivals are at least EXPO_GAP apart, so at
  // most 15 are live over those 29 cycles, and the checker asserts that no live entry is
  // overwritten.
  reg  [    CTX_W-1:0] ctx_mem      [0:CTX_DEPTH-1];
  reg  [   CTX_AW-1:0] ctx_wr_ptr;
  reg  [   CTX_AW-1:0] ctx_rd_ptr;
  reg  [     CTX_AW:0] ctx_level;
  wire [    CTX_W-1:0] ctx_head;
  wire [HANDLE_AW-1:0] head_handle;
  wire [   XOUT_W-1:0] head_outcome;
  wire                 head_close;
  wire                 ctx_pop;

  always @(posedge clk) begin
    if (sched_rpt_valid) begin
      ctx_mem[ctx_wr_ptr] <= {
        sched_rpt_handle[HANDLE_AW-1:0],
        sched_rpt_acct,
        sched_rpt_side,
        sched_rpt_issuer,
        sched_rpt_outcome,
        sched_rpt_close
      };
    end
  end

  assign ctx_pop = rpt_stage[R_ARRIVE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_ptr <= {CTX_AW{1'b0}};
      ctx_rd_ptr <= {CTX_AW{1'b0}};
      ctx_level  <= {(CTX_AW + 1) {1'b0}};
    end else begin
      if (sched_rpt_valid) begin
        ctx_wr_ptr <= ctx_wr_ptr + 1'b1;
      end
      if (ctx_pop) begin
        ctx_rd_ptr <= ctx_rd_ptr + 1'b1;
      end
      ctx_level <= ctx_level + {{CTX_AW{1'b0}}, sched_rpt_valid} - {{CTX_AW{1'b0}}, ctx_pop};
    end
  end

  assign ctx_head = ctx_mem[ctx_rd_ptr];
  assign {head_handle, rpt_acct, rpt_side, rpt_issuer, head_outcome, head_close} = ctx_head;
  assign rpt_arrive = rpt_stage[R_ARRIVE];

  // RESERVATION PIPELINE
  // Read, search, select and commit in four cycles: a report reads at r29 and an access to
  // target 2 at its arrival. An access can read one cycle before a report, never in the same
  // cycle.
  wire                 rd_valid;
  wire [HANDLE_AW-1:0] rd_key;
  reg                  look_valid;
  reg                  look_access;
  reg  [HANDLE_AW-1:0] look_key;
  reg                  look_close;
  reg  [   XOUT_W-1:0] look_outcome;
  reg                  pick_valid;
  reg                  pick_access;
  reg  [HANDLE_AW-1:0] pick_key;
  reg                  pick_close;
  reg  [   XOUT_W-1:0] pick_outcome;
  reg                  pick_fwd;
  reg  [    RSV_W-1:0] pick_stored;
  reg                  pick_bad;
  wire                 pick_write;
  reg                  post_valid;
  reg                  post_access;
  reg                  post_write;
  reg  [HANDLE_AW-1:0] post_key;
  reg                  post_bad;
  reg                  post_flip;
  reg                  post_close;
  reg  [   XOUT_W-1:0] post_outcome;
  reg                  post_price_ok;

  assign rd_valid = rpt_stage[R_RSV_RD] || xacc_go;
  assign rd_key   = xacc_go ? xacc_index : head_handle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      pick_valid <= 1'b0;
      post_valid <= 1'b0;
      post_write <= 1'b0;
    end else begin
      look_valid <= rd_valid;
      pick_valid <= look_valid;
      post_valid <= pick_valid;
      post_write <= pick_valid && pick_write;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      look_access  <= xacc_go;
      look_key     <= rd_key;
      look_close   <= head_close && !xacc_go;
      look_outcome <= head_outcome;
    end
    if (look_valid) begin
      pick_access  <= look_access;
      pick_key     <= look_key;
      pick_close   <= look_close;
      pick_outcome <= look_outcome;
    end
    if (pick_valid) begin
      post_access   <= pick_access;
      post_key      <= pick_key;
      post_bad      <= pick_bad;
      post_flip     <= pick_access && xacc_inject;
      post_close    <= pick_close;
      post_outcome  <= pick_outcome;
      post_price_ok <= chk_price_ok;
    end
  end

  // A report rewrites its word unless the word is corrupt and the report has no B, that is a
  // partial fill without valid pricing.
  assign pick_write = pick_access ?
      (xacc_op == XOP_SET || (xacc_op == XOP_ADJUST && !pick_bad)) :
      (!pick_bad || pick_close || chk_price_ok);

  // WRITE BUFFER
  wire                 buf_push;
  wire [HANDLE_AW-1:0] buf_push_key;
  wire [  RWORD_W-1:0] buf_push_word;
  wire                 buf_drain;
  wire                 buf_head_valid;
  wire [HANDLE_AW-1:0] buf_head_key;
  wire [  RWORD_W-1:0] buf_head_word;
  wire                 buf_find_hit;
  wire [  RWORD_W-1:0] buf_find_word;
  wire [    RSV_W-1:0] last_word;

  // An order writes in its decision cycle and a select one cycle after it, and the two never
  // fall in one cycle.
  assign buf_push = post_write || ord_write;
  assign buf_push_key = post_write ? post_key : ord_handle[HANDLE_AW-1:0];
  assign buf_push_word = post_write ? {(^last_word) ^ post_flip, last_word} :
      {^ord_notional, ord_notional};
  assign buf_drain = buf_head_valid && !rd_valid;

  sptr_expo_wbuf #(
      .KEY_W (HANDLE_AW),
      .DATA_W(RWORD_W),
      .DEPTH (RSV_WBUF_DEPTH)
  ) u_rsv_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (buf_push),
      .push_key  (buf_push_key),
      .push_data (buf_push_word),
      .pop       (buf_drain),
      .head_valid(buf_head_valid),
      .head_key  (buf_head_key),
      .head_data (buf_head_word),
      .find_key  (look_key),
      .find_hit  (buf_find_hit),
      .find_data (buf_find_word)
  );

  // RAM PORT
  // The sweep, then a read, then the buffer head.
  wire                 ram_en;
  wire                 ram_we;
  wire [HANDLE_AW-1:0] ram_addr;
  wire [  RWORD_W-1:0] ram_wdata;
  wire [  RWORD_W-1:0] ram_rdata;

  assign ram_en = sweep_write || rd_valid || buf_drain;
  assign ram_we = sweep_write || buf_drain;
  assign ram_addr = sweep_write ? sweep_addr : (rd_valid ? rd_key : buf_head_key);
  assign ram_wdata = sweep_write ? {RWORD_W{1'b0}} : buf_head_word;

  sptr_ram_sp #(
      .DEPTH(RSV_DEPTH),
      .WIDTH(RWORD_W)
  ) u_rsv_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // FORWARD REGISTER
  // Every write of a reservation, from a select or from an order, loads the forward register,
  // so for its own handle it always holds the newest value. The search stage decides whether
  // the select takes it, including a load in the search cycle itself. An order and a select
  // load in one cycle only when no search needs the order's value, so the select wins.
  reg                  last_valid;
  reg  [HANDLE_AW-1:0] last_key;
  reg                  last_flip;
  wire                 load_pick;
  wire                 load_order;
  wire                 fwd_next;
  wire                 flip_next;
  wire [  RWORD_W-1:0] look_stored;

  assign load_pick = pick_valid && pick_write;
  assign load_order = ord_write && !load_pick;
  assign fwd_next = load_pick ? (pick_key == look_key) :
      (load_order ? (ord_handle[HANDLE_AW-1:0] == look_key) : (last_valid && last_key == look_key));
  assign flip_next = load_pick ? (pick_access && xacc_inject) : (!load_order && last_flip);
  assign look_stored = buf_find_hit ? buf_find_word : ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_key   <= {HANDLE_AW{1'b0}};
      last_flip  <= 1'b0;
    end else if (load_pick) begin
      last_valid <= 1'b1;
      last_key   <= pick_key;
      last_flip  <= pick_access && xacc_inject;
    end else if (load_order) begin
      last_valid <= 1'b1;
      last_key   <= ord_handle[HANDLE_AW-1:0];
      last_flip  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (look_valid) begin
      pick_fwd    <= fwd_next;
      pick_stored <= look_stored[RSV_W-1:0];
      pick_bad    <= fwd_next ? flip_next : (^look_stored);
    end
  end

  // SELECT
  sptr_expo_rsv u_rsv (
      .clk           (clk),
      .rsv_select    (pick_valid),
      .rsv_access    (pick_access),
      .rsv_op        (xacc_op),
      .rsv_close     (pick_close),
      .rsv_price_ok  (chk_price_ok),
      .rsv_bad       (pick_bad),
      .rsv_write     (pick_write),
      .rsv_fwd       (pick_fwd),
      .rsv_stored    (pick_stored),
      .rsv_amount_b  (accr_notional),
      .rsv_a         (xacc_a),
      .rsv_order_load(load_order),
      .rsv_order_word(ord_notional),
      .rsv_last      (last_word),
      .rsv_release   (rpt_release),
      .rsv_ra        (rsv_xacc_ra)
  );

  // RESULTS
  // A report's fields reach the exposure select with its release at r32. A reservation word
  // that fails parity is reported at the exposure select of its arrival, for a report and an
  // access alike.
  assign rpt_price_ok = post_price_ok;
  assign rpt_close = post_close;
  assign rpt_outcome = post_outcome;
  assign rsv_perr = (post_valid && !post_access && post_bad) ||
                    (pick_valid && pick_access && pick_bad);

  always @(*) begin
    rpt_handle                    = {HANDLE_W{1'b0}};
    rpt_handle[HANDLE_AW-1:0]     = post_key;
    rsv_perr_index                = {HANDLE_W{1'b0}};
    rsv_perr_index[HANDLE_AW-1:0] = (pick_valid && pick_access) ? pick_key : post_key;
  end
  assign rsv_xacc_perr = post_bad;

endmodule
