// Open-order table with report classification, order entry writes and the free-handle list.
module sptr_oot (
    clk,
    rst_n,
    oot_sweep_done,
    xrx_rpt_valid,
    xrx_rpt_verdict,
    xrx_rpt_kind,
    xrx_rpt_handle,
    xrx_rpt_qty,
    xrx_rpt_price,
    rx_job_valid,
    rx_job_acct,
    rx_job_instr,
    rx_job_side,
    rx_job_qty,
    rx_job_price,
    rx_job_settle,
    ins_issuer,
    expo_ord_take,
    expo_ord_commit,
    oot_hdl_valid,
    oot_hdl_perr,
    oot_hdl_head,
    oot_xlkp_valid,
    oot_xlkp_instr,
    tbl_x_ins_entry,
    tbl_x_ins_perr,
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
    expo_rpt_free,
    expo_rpt_free_handle,
    csr_oot_req,
    csr_oot_rdbk,
    csr_oot_index,
    csr_oot_wdata,
    csr_oot_inject,
    oot_cmd_done,
    oot_cmd_rdata,
    oot_cmd_rperr,
    csr_inject_free,
    oot_inject_free_used,
    oot_cnt_valid,
    oot_cnt_code,
    oot_free_count,
    oot_lost_count,
    oot_overflow,
    oot_perr_valid,
    oot_perr_table,
    oot_perr_index
);

  parameter HANDLE_AW = 14;

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << HANDLE_AW;
  localparam WORD_W = OOT_W + 1;  // parity on top
  localparam COUNT_W = 15;  // XSTATUS and XLOST fields
  localparam CTX_DEPTH = 4;
  localparam CTX_AW = 2;
  localparam CTX_W = OOT_W - 1;  // every entry field but the open flag
  localparam QTY_LO_W = 32;
  localparam QTY_HI_W = QTY_W - QTY_LO_W;

  input wire clk;
  input wire rst_n;
  output reg oot_sweep_done;

  // REPORTS FROM XRX, a + 2
  input wire xrx_rpt_valid;
  input wire [XRV_W-1:0] xrx_rpt_verdict;
  input wire [RPT_KIND_W-1:0] xrx_rpt_kind;
  input wire [HANDLE_FIELD_W-1:0] xrx_rpt_handle;
  input wire [QTY_W-1:0] xrx_rpt_qty;
  input wire [PRICE_W-1:0] xrx_rpt_price;

  // ORDER JOBS, j0
  input wire rx_job_valid;
  // Only the bits that fit the entry are kept; a passing order has its fields in range.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ID_FIELD_W-1:0] rx_job_acct;
  input wire [ID_FIELD_W-1:0] rx_job_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rx_job_side;
  input wire [QTY_W-1:0] rx_job_qty;
  input wire [PRICE_W-1:0] rx_job_price;
  input wire [DATE_W-1:0] rx_job_settle;
  input wire [ISSUER_FIELD_W-1:0] ins_issuer;

  // ORDER DECISION, j32
  input wire expo_ord_take;
  input wire expo_ord_commit;
  output wire oot_hdl_valid;
  output wire oot_hdl_perr;
  output wire [HANDLE_W-1:0] oot_hdl_head;

  // REPORT INSTRUMENT LOOKUP
  output reg oot_xlkp_valid;
  output reg [OOT_INSTR_W-1:0] oot_xlkp_instr;
  input wire [INS_W-1:0] tbl_x_ins_entry;
  input wire tbl_x_ins_perr;

  // REPORT RECORD, a + 9
  output reg oot_rpt_valid;
  output wire [HANDLE_W-1:0] oot_rpt_handle;
  output wire [OOT_ACCT_W-1:0] oot_rpt_acct;
  output wire oot_rpt_side;
  output wire [ISSUER_FIELD_W-1:0] oot_rpt_issuer;
  output reg [XOUT_W-1:0] oot_rpt_outcome;
  output reg oot_rpt_close;
  output reg [QTY_W-1:0] oot_rpt_qty_a;
  output wire [PRICE_W-1:0] oot_rpt_price_a;
  output reg [QTY_W-1:0] oot_rpt_qty_b;
  output wire [PRICE_W-1:0] oot_rpt_price_b;
  output wire [DATE_W-1:0] oot_rpt_settle;
  output wire [INS_W-1:0] oot_rpt_ins_entry;
  output wire oot_rpt_ins_perr;

  // RETURNED HANDLES, r34
  input wire expo_rpt_free;
  input wire [HANDLE_W-1:0] expo_rpt_free_handle;

  // SOFTWARE COMMAND
  input wire csr_oot_req;
  input wire csr_oot_rdbk;
  input wire [TBL_INDEX_W-1:0] csr_oot_index;
  input wire [OOT_W-1:0] csr_oot_wdata;
  input wire csr_oot_inject;
  output reg oot_cmd_done;
  output reg [OOT_W-1:0] oot_cmd_rdata;
  output reg oot_cmd_rperr;
  input wire csr_inject_free;
  output wire oot_inject_free_used;

  // COUNTERS, STATUS AND PARITY EVENTS
  output reg oot_cnt_valid;
  output reg [XOUT_W-1:0] oot_cnt_code;
  output wire [COUNT_W-1:0] oot_free_count;
  output wire [COUNT_W-1:0] oot_lost_count;
  output wire oot_overflow;
  output reg oot_perr_valid;
  output reg [TBL_ID_W-1:0] oot_perr_table;
  output reg [TBL_INDEX_W-1:0] oot_perr_index;

  // SWEEP
  // One counter writes every entry closed and zero and every free-list word.
  reg  [HANDLE_AW-1:0] sweep_addr;
  wire                 sweep_active;
  wire                 sweep_last;

  assign sweep_active = ~oot_sweep_done;
  assign sweep_last   = &sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr     <= {HANDLE_AW{1'b0}};
      oot_sweep_done <= 1'b0;
    end else if (sweep_active) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_last) begin
        oot_sweep_done <= 1'b1;
      end
    end
  end

  // REPORT INTAKE, a + 2
  // Reports of any verdict can come in every cycle, so the drop path is a shift register.
  // Reports that read the table come at least 4 cycles apart and share one register set.
  wire                  rpt_in_range;
  wire                  rpt_rd;
  wire                  rpt_drop;
  wire [    XOUT_W-1:0] rpt_drop_code;
  reg  [  HANDLE_W-1:0] rpt_handle;  // in range, so the bits above HANDLE_AW are zero
  reg  [RPT_KIND_W-1:0] rpt_kind;
  reg  [     QTY_W-1:0] rpt_qty;
  reg  [   PRICE_W-1:0] rpt_price;
  wire [ HANDLE_AW-1:0] rpt_key;

  assign rpt_key = rpt_handle[HANDLE_AW-1:0];

  assign rpt_in_range = (xrx_rpt_handle >> HANDLE_AW) == {HANDLE_FIELD_W{1'b0}};
  assign rpt_rd = xrx_rpt_valid & (xrx_rpt_verdict == XRV_OK) & rpt_in_range;
  assign rpt_drop = xrx_rpt_valid & ~rpt_rd;
  assign rpt_drop_code = (xrx_rpt_verdict == XRV_FRAMING) ? XOUT_FRAMING :
      (xrx_rpt_verdict == XRV_CRC) ? XOUT_CRC : XOUT_NOT_OPEN;

  always @(posedge clk) begin
    if (rpt_rd) begin
      rpt_handle <= xrx_rpt_handle[HANDLE_W-1:0];
      rpt_kind   <= xrx_rpt_kind;
      rpt_qty    <= xrx_rpt_qty;
      rpt_price  <= xrx_rpt_price;
    end
  end

  reg [OOT_CLASS_OFS:XRX_VERDICT_OFS+1] rd_stage;  // a table read in flight, by cycle
  reg [OOT_CLASS_OFS:XRX_VERDICT_OFS+1] drop_stage;  // an early drop, by cycle
  reg [XOUT_W-1:0] drop_code[XRX_VERDICT_OFS+1:OOT_CLASS_OFS];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stage   <= {(OOT_CLASS_OFS - XRX_VERDICT_OFS) {1'b0}};
      drop_stage <= {(OOT_CLASS_OFS - XRX_VERDICT_OFS) {1'b0}};
    end else begin
      rd_stage   <= {rd_stage[OOT_CLASS_OFS-1:XRX_VERDICT_OFS+1], rpt_rd};
      drop_stage <= {drop_stage[OOT_CLASS_OFS-1:XRX_VERDICT_OFS+1], rpt_drop};
    end
  end

  always @(posedge clk) begin
    drop_code[XRX_VERDICT_OFS+1] <= rpt_drop_code;
    for (stage = XRX_VERDICT_OFS + 2; stage <= OOT_CLASS_OFS; stage = stage + 1) begin
      drop_code[stage] <= drop_code[stage-1];
    end
  end

  wire rd_a3;
  wire rd_a4;
  wire rd_a5;
  wire rd_a6;

  assign rd_a3 = rd_stage[OOT_RD_OFS+1];
  assign rd_a4 = rd_stage[OOT_SEL_OFS];
  assign rd_a5 = rd_stage[OOT_SUB_OFS];
  assign rd_a6 = rd_stage[OOT_CLASS_OFS];

  // ORDER CONTEXT
  // Order fields wait from j0 to the decision. Jobs are at least 8 cycles apart, so at most
  // four are in between, and the slot written at j0 of a fifth is read in that same cycle.
  reg  [J_DECIDE:1] job_stage;
  reg  [ CTX_W-1:0] ctx_mem     [0:CTX_DEPTH-1];
  reg  [CTX_AW-1:0] ctx_wr_ptr;
  reg  [CTX_AW-1:0] ctx_rd_ptr;
  wire [ CTX_W-1:0] ctx_wr_data;
  wire              job_dec;

  assign job_dec = job_stage[J_DECIDE];
  assign ctx_wr_data = {
    rx_job_settle,
    rx_job_price,
    rx_job_qty,
    ins_issuer,
    rx_job_instr[OOT_INSTR_W-1:0],
    rx_job_acct[OOT_ACCT_W-1:0],
    rx_job_side
  };

  always @(posedge clk) begin
    if (rx_job_valid) begin
      ctx_mem[ctx_wr_ptr] <= ctx_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stage  <= {J_DECIDE{1'b0}};
      ctx_wr_ptr <= {CTX_AW{1'b0}};
      ctx_rd_ptr <= {CTX_AW{1'b0}};
    end else begin
      job_stage <= {job_stage[J_DECIDE-1:1], rx_job_valid};
      if (rx_job_valid) begin
        ctx_wr_ptr <= ctx_wr_ptr + 1'b1;
      end
      if (job_dec) begin
        ctx_rd_ptr <= ctx_rd_ptr + 1'b1;
      end
    end
  end

  // ORDER ENTRY WRITE
  // The entry is registered at the decision and enters the write buffer in the next cycle
  // without a report write. The select searches this register, so a report sees the entry
  // from the decision on.
  wire [    OOT_W-1:0] ord_entry;
  reg                  ord_valid;
  reg  [HANDLE_AW-1:0] ord_key;
  reg  [   WORD_W-1:0] ord_word;
  wire                 ord_push;
  wire                 rpt_push;

  assign ord_entry = {ctx_mem[ctx_rd_ptr], 1'b1};
  assign ord_push  = ord_valid & ~rpt_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid <= 1'b0;
    end else if (job_dec && expo_ord_commit) begin
      ord_valid <= 1'b1;
    end else if (ord_push) begin
      ord_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_dec && expo_ord_commit) begin
      ord_key  <= oot_hdl_head[HANDLE_AW-1:0];
      ord_word <= {^ord_entry, ord_entry};
    end
  end

  // SOFTWARE COMMAND
  // A commit enters the write buffer in a cycle with no other write, no order at its
  // decision and room in the buffer. A report of the same handle between its select and its
  // write-back then drops its write, so the commit stands. A read-back takes a RAM slot with
  // no report read and an empty buffer, and goes through the newest-entry select like a
  // report, two cycles behind its read.
  reg                  cmd_issued;
  reg                  rdbk_a3;
  reg                  rdbk_a4;
  reg                  rpt_cancel;  // the report in its select window lost its write
  wire [HANDLE_AW-1:0] cmd_index;
  wire                 cmd_ready;
  wire                 commit_go;
  wire                 commit_hit;
  wire                 rdbk_go;
  wire                 wbuf_head_valid;
  wire                 wbuf_drain;

  assign cmd_index = csr_oot_index[HANDLE_AW-1:0];
  assign cmd_ready = csr_oot_req & ~cmd_issued & oot_sweep_done;
  assign commit_go = cmd_ready & ~csr_oot_rdbk & ~rpt_push & ~ord_valid & ~job_dec &
      (~wbuf_head_valid | wbuf_drain);
  assign commit_hit = commit_go & (rd_a4 | rd_a5 | rd_a6) & (rpt_key == cmd_index);
  assign rdbk_go = cmd_ready & csr_oot_rdbk & ~wbuf_head_valid & ~rpt_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_issued <= 1'b0;
      rdbk_a3    <= 1'b0;
      rdbk_a4    <= 1'b0;
      rpt_cancel <= 1'b0;
    end else begin
      if (commit_go || rdbk_go) begin
        cmd_issued <= 1'b1;
      end else if (oot_cmd_done) begin
        cmd_issued <= 1'b0;
      end
      rdbk_a3 <= rdbk_go;
      rdbk_a4 <= rdbk_a3;
      if (rd_a3) begin
        rpt_cancel <= 1'b0;
      end else if (commit_hit) begin
        rpt_cancel <= 1'b1;
      end
    end
  end

  // WRITE BUFFER
  // Report writes, order entries and commits, one a cycle, drained in cycles without a read.
  reg                  rpt_wr_valid;  // a + 7
  reg  [HANDLE_AW-1:0] rpt_wr_key;
  reg  [    OOT_W-1:0] rpt_wr_entry;
  wire                 wbuf_push;
  wire [HANDLE_AW-1:0] wbuf_push_key;
  wire [   WORD_W-1:0] wbuf_push_word;
  wire                 wbuf_push_flip;
  wire [HANDLE_AW-1:0] wbuf_find_key;
  wire [HANDLE_AW-1:0] wbuf_head_key;
  wire [   WORD_W-1:0] wbuf_head_word;
  wire                 wbuf_find_hit;
  wire [   WORD_W-1:0] wbuf_find_word;

  assign rpt_push = rpt_wr_valid;
  assign wbuf_push = rpt_push | ord_push | commit_go;
  assign wbuf_push_key = rpt_push ? rpt_wr_key : (ord_push ? ord_key : cmd_index);
  assign wbuf_push_flip = commit_go & csr_oot_inject;
  assign wbuf_push_word = rpt_push ? {^rpt_wr_entry, rpt_wr_entry} :
      ord_push ? ord_word : {(^csr_oot_wdata) ^ csr_oot_inject, csr_oot_wdata};
  assign wbuf_drain = wbuf_head_valid & ~rpt_rd & ~rdbk_go;
  assign wbuf_find_key = rdbk_a3 ? cmd_index : rpt_key;

  sptr_expo_wbuf #(
      .KEY_W (HANDLE_AW),
      .DATA_W(WORD_W),
      .DEPTH (OOT_WBUF_DEPTH)
  ) u_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wbuf_push),
      .push_key  (wbuf_push_key),
      .push_data (wbuf_push_word),
      .pop       (wbuf_drain),
      .head_valid(wbuf_head_valid),
      .head_key  (wbuf_head_key),
      .head_data (wbuf_head_word),
      .find_key  (wbuf_find_key),
      .find_hit  (wbuf_find_hit),
      .find_data (wbuf_find_word)
  );

  // TABLE RAM
  // The sweep, then the report read, then a read-back, then the oldest buffered write.
  wire                 ram_en;
  wire                 ram_we;
  wire [HANDLE_AW-1:0] ram_addr;
  wire [   WORD_W-1:0] ram_wdata;
  wire [   WORD_W-1:0] ram_rdata;

  assign ram_en = sweep_active | rpt_rd | rdbk_go | wbuf_drain;
  assign ram_we = sweep_active | wbuf_drain;
  assign ram_addr = sweep_active ? sweep_addr :
      rpt_rd ? xrx_rpt_handle[HANDLE_AW-1:0] : (rdbk_go ? cmd_index : wbuf_head_key);
  assign ram_wdata = sweep_active ? {WORD_W{1'b0}} : wbuf_head_word;

  sptr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // STORED WORD, a + 3
  // The buffer holds every write not in the RAM at the read except the one entering in this
  // cycle, which is kept in the forward register for the select.
  wire [   WORD_W-1:0] stored_word;
  reg  [   WORD_W-1:0] stored_word_a4;
  reg                  stored_bad_a4;
  reg                  fwd_valid;
  reg  [HANDLE_AW-1:0] fwd_key;
  reg  [   WORD_W-1:0] fwd_word;
  reg                  fwd_bad;

  assign stored_word = wbuf_find_hit ? wbuf_find_word : ram_rdata;

  always @(posedge clk) begin
    if (rd_a3 || rdbk_a3) begin
      stored_word_a4 <= stored_word;
      stored_bad_a4  <= ^stored_word;
    end
    fwd_key  <= wbuf_push_key;
    fwd_word <= wbuf_push_word;
    fwd_bad  <= wbuf_push_flip;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
    end else begin
      fwd_valid <= wbuf_push;
    end
  end

  // NEWEST ENTRY, a + 4
  // A write made in a + 3 and a waiting order entry never name the same handle, because an
  // order writes only a free handle, a report writes only an open one, and a commit never
  // enters while an order entry waits or is decided.
  wire [HANDLE_AW-1:0] sel_key;
  wire                 sel_fwd;
  wire                 sel_ord;
  wire [   WORD_W-1:0] sel_word;
  wire                 sel_bad;
  reg  [    OOT_W-1:0] entry_a5;
  reg                  entry_bad_a5;

  assign sel_key  = rdbk_a4 ? cmd_index : rpt_key;
  assign sel_fwd  = fwd_valid & (fwd_key == sel_key);
  assign sel_ord  = ord_valid & (ord_key == sel_key);
  assign sel_word = sel_fwd ? fwd_word : (sel_ord ? ord_word : stored_word_a4);
  assign sel_bad  = sel_fwd ? fwd_bad : (sel_ord ? 1'b0 : stored_bad_a4);

  always @(posedge clk) begin
    if (rd_a4) begin
      entry_a5     <= sel_word[OOT_W-1:0];
      entry_bad_a5 <= sel_bad;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oot_xlkp_valid <= 1'b0;
      oot_xlkp_instr <= {OOT_INSTR_W{1'b0}};
    end else begin
      oot_xlkp_valid <= rd_a4 & sel_word[OOT_OPEN] & ~sel_bad;
      if (rd_a4) begin
        oot_xlkp_instr <= sel_word[OOT_INSTR_LSB+:OOT_INSTR_W];
      end
    end
  end

  // REMAINING QUANTITY, LOW PART, a + 5
  wire [   QTY_W-1:0] entry_rem;
  reg  [QTY_LO_W-1:0] left_lo_a6;
  reg                 borrow_lo_a6;
  reg                 left_lo_zero_a6;

  assign entry_rem = entry_a5[OOT_REM_LSB+:QTY_W];

  always @(posedge clk) begin
    if (rd_a5) begin
      {borrow_lo_a6, left_lo_a6} <= {1'b0, entry_rem[QTY_LO_W-1:0]} - {1'b0, rpt_qty[QTY_LO_W-1:0]};
      left_lo_zero_a6 <= entry_rem[QTY_LO_W-1:0] == rpt_qty[QTY_LO_W-1:0];
    end
  end

  // CLASSIFICATION, a + 6
  wire [QTY_HI_W-1:0] left_hi;
  wire                over;  // Q > M
  wire                exact;  // Q = M
  wire                open_good;
  wire                kind_partial;
  wire                kind_exit;  // cancel or venue reject
  wire                closes;
  wire [   QTY_W-1:0] left;
  wire [  XOUT_W-1:0] outcome;
  wire [   OOT_W-1:0] new_entry;

  assign {over, left_hi} = {1'b0, entry_rem[QTY_W-1:QTY_LO_W]} -
      {1'b0, rpt_qty[QTY_W-1:QTY_LO_W]} - {{QTY_HI_W{1'b0}}, borrow_lo_a6};
  assign exact = left_lo_zero_a6 & (entry_rem[QTY_W-1:QTY_LO_W] == rpt_qty[QTY_W-1:QTY_LO_W]);
  assign left = {left_hi, left_lo_a6};
  assign open_good = entry_a5[OOT_OPEN] & ~entry_bad_a5;
  assign kind_partial = rpt_kind == RPT_PARTIAL;
  assign kind_exit = (rpt_kind == RPT_CANCEL) | (rpt_kind == RPT_VENUE_REJECT);
  assign closes = ~kind_partial | over | exact;
  assign outcome = kind_exit ? ((rpt_kind == RPT_CANCEL) ? XOUT_CANCEL : XOUT_VENUE_REJECT) :
      over ? XOUT_OVERFILL : (kind_partial ? XOUT_PARTIAL : XOUT_FILL);

  // A closed entry keeps every field but the open flag and the remaining quantity.
  assign new_entry = {
    entry_a5[OOT_W-1:OOT_REM_LSB+QTY_W],
    closes ? {QTY_W{1'b0}} : left,
    entry_a5[OOT_REM_LSB-1:OOT_OPEN+1],
    ~closes
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_wr_valid <= 1'b0;
    end else begin
      rpt_wr_valid <= rd_a6 & open_good & ~rpt_cancel & ~commit_hit;
    end
  end

  always @(posedge clk) begin
    if (rd_a6) begin
      rpt_wr_key   <= rpt_key;
      rpt_wr_entry <= new_entry;
    end
  end

  // DROPPED REPORTS, counted at a + 7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oot_cnt_valid <= 1'b0;
      oot_cnt_code  <= XOUT_NOT_OPEN;
    end else begin
      oot_cnt_valid <= drop_stage[OOT_CLASS_OFS] | (rd_a6 & ~open_good);
      if (drop_stage[OOT_CLASS_OFS]) begin
        oot_cnt_code <= drop_code[OOT_CLASS_OFS];
      end else if (rd_a6) begin
        oot_cnt_code <= entry_bad_a5 ? XOUT_ENTRY_PARITY : XOUT_NOT_OPEN;
      end
    end
  end

  // REPORT RECORD
  // Built at a + 6 and offered at a + 9, when the instrument entry is held at the table.
  reg [XQ_OFS-1:OOT_WR_OFS] rec_stage;
  reg [HANDLE_W-1:0] rec_handle;
  reg [OOT_W-1:0] rec_entry;
  reg [PRICE_W-1:0] rec_price;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_stage     <= {(XQ_OFS - OOT_WR_OFS) {1'b0}};
      oot_rpt_valid <= 1'b0;
    end else begin
      rec_stage     <= {rec_stage[XQ_OFS-2:OOT_WR_OFS], rd_a6 & open_good};
      oot_rpt_valid <= rec_stage[XQ_OFS-1];
    end
  end

  always @(posedge clk) begin
    if (rd_a6) begin
      rec_handle      <= rpt_handle;
      rec_entry       <= entry_a5;
      rec_price       <= rpt_price;
      oot_rpt_outcome <= outcome;
      oot_rpt_close   <= closes;
      oot_rpt_qty_a   <= kind_exit ? {QTY_W{1'b0}} : rpt_qty;
      oot_rpt_qty_b   <= closes ? {QTY_W{1'b0}} : left;
    end
  end

  assign oot_rpt_handle    = rec_handle;
  assign oot_rpt_acct      = rec_entry[OOT_ACCT_LSB+:OOT_ACCT_W];
  assign oot_rpt_side      = rec_entry[OOT_SIDE];
  assign oot_rpt_issuer    = rec_entry[OOT_ISSUER_LSB+:ISSUER_FIELD_W];
  assign oot_rpt_price_a   = rec_price;
  assign oot_rpt_price_b   = rec_entry[OOT_PRICE_LSB+:PRICE_W];
  assign oot_rpt_settle    = rec_entry[OOT_SETTLE_LSB+:DATE_W];
  assign oot_rpt_ins_entry = tbl_x_ins_entry;
  assign oot_rpt_ins_perr  = tbl_x_ins_perr;

  // COMMAND RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oot_cmd_done  <= 1'b0;
      oot_cmd_rdata <= {OOT_W{1'b0}};
      oot_cmd_rperr <= 1'b0;
    end else begin
      oot_cmd_done <= commit_go | rdbk_a4;
      if (rdbk_a4) begin
        oot_cmd_rdata <= sel_word[OOT_W-1:0];
        oot_cmd_rperr <= sel_bad;
      end
    end
  end

  // FREE-HANDLE LIST
  // A report of a closing type that finds its entry failing parity leaves its handle out of
  // the list until reset, so the handle is counted as lost with the corrupt free-list words.
  wire [  HANDLE_AW:0] free_count;
  wire                 entry_lost;
  wire [   FREE_W-1:0] free_head;
  wire                 free_perr_valid;
  wire [HANDLE_AW-1:0] free_perr_index;

  sptr_oot_free #(
      .HANDLE_AW(HANDLE_AW)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_wr   (sweep_active),
      .sweep_addr (sweep_addr),
      .sweep_last (sweep_last),
      .push       (expo_rpt_free),
      .push_handle(expo_rpt_free_handle),
      .inject     (csr_inject_free),
      .inject_used(oot_inject_free_used),
      .take       (expo_ord_take),
      .entry_lost (entry_lost),
      .head_valid (oot_hdl_valid),
      .head_perr  (oot_hdl_perr),
      .head_handle(free_head),
      .free_count (free_count),
      .lost_count (oot_lost_count),
      .overflow   (oot_overflow),
      .perr_valid (free_perr_valid),
      .perr_index (free_perr_index)
  );

  assign oot_hdl_head = free_head;
  assign entry_lost   = rd_a6 & entry_bad_a5 & (rpt_kind != RPT_PARTIAL);

  generate
    if (COUNT_W > HANDLE_AW + 1) begin : g_count_pad
      assign oot_free_count = {{(COUNT_W - HANDLE_AW - 1) {1'b0}}, free_count};
    end else begin : g_count_full
      assign oot_free_count = free_count;
    end
  endgenerate

  // PARITY EVENTS
  // One event a cycle, the open-order table first. Another event of the same cycle is not
  // kept, because PARITY holds only the first one and the lowest table ID wins a tie.
  wire entry_fail;
  wire rdbk_fail;

  assign entry_fail = rd_a6 & entry_bad_a5;
  assign rdbk_fail  = rdbk_a4 & sel_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oot_perr_valid <= 1'b0;
      oot_perr_table <= TID_OOT;
      oot_perr_index <= {TBL_INDEX_W{1'b0}};
    end else begin
      oot_perr_valid <= entry_fail | rdbk_fail | free_perr_valid;
      if (entry_fail) begin
        oot_perr_table <= TID_OOT;
        oot_perr_index <= {{(TBL_INDEX_W - HANDLE_W) {1'b0}}, rpt_handle};
      end else if (rdbk_fail) begin
        oot_perr_table <= TID_OOT;
        oot_perr_index <= csr_oot_index;
      end else if (free_perr_valid) begin
        oot_perr_table <= TID_FREE;
        oot_perr_index <= {{(TBL_INDEX_W - HANDLE_AW) {1'b0}}, free_perr_index};
      end
    end
  end

endmodule
