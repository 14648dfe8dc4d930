// Register port of the gate with its register file, tick, parity status and counters.
module sptr_csr (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    core_ready,
    csr_kill_global,
    csr_busdate,
    csr_tick,
    csr_seq_wr,
    csr_seq_wdata,
    rx_seq_last,
    csr_ins_req,
    csr_ins_rdbk,
    csr_ins_index,
    csr_ins_wdata,
    csr_ins_inject,
    tbl_ins_done,
    tbl_ins_rdata,
    tbl_ins_rperr,
    csr_acc_req,
    csr_acc_rdbk,
    csr_acc_index,
    csr_acc_wdata,
    csr_acc_inject,
    tbl_acc_done,
    tbl_acc_rdata,
    tbl_acc_rperr,
    csr_iss_req,
    csr_iss_rdbk,
    csr_iss_index,
    csr_iss_wdata,
    csr_iss_inject,
    tbl_iss_done,
    tbl_iss_rdata,
    tbl_iss_rperr,
    csr_oot_req,
    csr_oot_rdbk,
    csr_oot_index,
    csr_oot_wdata,
    csr_oot_inject,
    oot_cmd_done,
    oot_cmd_rdata,
    oot_cmd_rperr,
    csr_xacc_req,
    csr_xacc_op,
    csr_xacc_target,
    csr_xacc_index,
    csr_xacc_a,
    csr_xacc_b,
    csr_xacc_inject,
    expo_xacc_done,
    expo_xacc_ra,
    expo_xacc_rb,
    expo_xacc_perr,
    csr_inject_bkt,
    chk_inject_used,
    csr_inject_free,
    oot_inject_free_used,
    tbl_perr_valid,
    tbl_perr_table,
    tbl_perr_index,
    expo_perr_valid,
    expo_perr_table,
    expo_perr_index,
    chk_perr_valid,
    chk_perr_table,
    chk_perr_index,
    oot_perr_valid,
    oot_perr_table,
    oot_perr_index,
    oot_free_count,
    oot_lost_count,
    oot_overflow,
    tx_cnt_valid,
    tx_cnt_code,
    oot_cnt_valid,
    oot_cnt_code,
    expo_rpt_cnt_valid,
    expo_rpt_cnt_code
);

  parameter INSTR_AW = 14;
  parameter ACCT_AW = 12;
  parameter ISSUER_AW = 10;
  parameter GATE_X = 0;
  parameter HANDLE_AW = 14;

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_regs.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_AW = AXIL_AW - 2;
  localparam XACC_INDEX_W = 12;  // account and issuer targets
  localparam INJECT_W = TID_COUNT_X;
  localparam XCOUNT_W = 15;  // XSTATUS and XLOST fields
  localparam PRESCALE_W = 32;
  localparam TICK_HI_W = TICK_W - AXIL_DW;
  localparam RESP_W = 2;
  localparam CONTROL_KILL_BIT = 0;
  localparam PARITY_VALID_BIT = 0;
  localparam PARITY_TABLE_LSB = 4;
  localparam PARITY_INDEX_LSB = 16;
  localparam [3:0] INJ_INSTR = TID_INSTR;
  localparam [3:0] INJ_ACCT = TID_ACCT;
  localparam [3:0] INJ_ISSUER = TID_ISSUER;
  localparam [3:0] INJ_AEXPO = TID_AEXPO;
  localparam [3:0] INJ_IEXPO = TID_IEXPO;
  localparam [3:0] INJ_BUCKET = TID_BUCKET;
  localparam [3:0] INJ_OOT = TID_OOT;
  localparam [3:0] INJ_RSV = TID_RSV;
  localparam [3:0] INJ_FNET = TID_FNET;
  localparam [3:0] INJ_FREE = TID_FREE;
  localparam [INJECT_W-1:0] INJECT_KEEP = (GATE_X != 0) ? 10'h3FF : 10'h03F;  // Gate: tables 0 to 5

  // WORD ADDRESSES
  localparam [WORD_AW-1:0] A_ID = REG_ID[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_BUILD = REG_BUILD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_CONTROL = REG_CONTROL[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_STATUS = REG_STATUS[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_PARITY = REG_PARITY[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_INJECT = REG_INJECT[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_BUSDATE = REG_BUSDATE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_SEQ_LAST = REG_SEQ_LAST[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_PRESCALE = REG_PRESCALE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_TICK_LO = REG_TICK_LO[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_TICK_HI = REG_TICK_HI[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_INS_STAGE = REG_INS_STAGE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ACC_STAGE = REG_ACC_STAGE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ISS_STAGE = REG_ISS_STAGE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_INS_CMD = REG_INS_CMD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ACC_CMD = REG_ACC_CMD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ISS_CMD = REG_ISS_CMD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_INS_RDBK = REG_INS_RDBK[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ACC_RDBK = REG_ACC_RDBK[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ISS_RDBK = REG_ISS_RDBK[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_CMD = REG_XACC_CMD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_STATUS = REG_XACC_STATUS[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_A_LO = REG_XACC_A_LO[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_A_HI = REG_XACC_A_HI[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_B_LO = REG_XACC_B_LO[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_B_HI = REG_XACC_B_HI[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_RA_LO = REG_XACC_RA_LO[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_RA_HI = REG_XACC_RA_HI[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_RB_LO = REG_XACC_RB_LO[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XACC_RB_HI = REG_XACC_RB_HI[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_COUNT = REG_COUNT[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XSTATUS = REG_XSTATUS[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XLOST = REG_XLOST[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_STAGE = REG_OOT_STAGE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_CMD = REG_OOT_CMD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_RDBK = REG_OOT_RDBK[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XCOUNT = REG_XCOUNT[AXIL_AW-1:2];

  // WORD RANGE ENDS, exclusive
  localparam [WORD_AW-1:0] A_INS_STAGE_END = A_INS_STAGE + INS_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_ACC_STAGE_END = A_ACC_STAGE + ACC_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_ISS_STAGE_END = A_ISS_STAGE + ISS_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_INS_RDBK_END = A_INS_RDBK + INS_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_ACC_RDBK_END = A_ACC_RDBK + ACC_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_ISS_RDBK_END = A_ISS_RDBK + ISS_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_COUNT_END = A_COUNT + RSN_COUNT[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_OOT_STAGE_END = A_OOT_STAGE + OOT_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_OOT_RDBK_END = A_OOT_RDBK + OOT_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_XCOUNT_END = A_XCOUNT + XOUT_COUNT[WORD_AW-1:0];
  // ADDRESS CLASSES
  localparam CLS_W = 2;
  localparam [CLS_W-1:0] CLS_NONE = 2'd0;
  localparam [CLS_W-1:0] CLS_RW = 2'd1;
  localparam [CLS_W-1:0] CLS_RO = 2'd2;
  localparam [CLS_W-1:0] CLS_CMD = 2'd3;

  // STAGING BITS KEPT, word 0 in the low 32 bits
  localparam [INS_WORDS*AXIL_DW-1:0] INS_KEEP = {32'h0000_FFFF, {5{32'hFFFF_FFFF}}, 32'h03FF_007F};
  localparam [ACC_WORDS*AXIL_DW-1:0] ACC_KEEP = {
    32'h0000_FFFF, 32'h0000_FFFF, {6{32'hFFFF_FFFF}}, 32'h0000_00FF, 32'hFFFF_FFFF, 32'h0000_0003
  };
  localparam [ISS_WORDS*AXIL_DW-1:0] ISS_KEEP = {{2{32'hFFFF_FFFF}}, 32'h0000_0001};

  input wire clk;
  input wire rst_n;

  // REGISTER PORT
  // Registers are whole words, so the byte offset in an address is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_AW-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_DW-1:0] s_axil_wdata;
  input wire [AXIL_DW/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [RESP_W-1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [AXIL_AW-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [AXIL_DW-1:0] s_axil_rdata;
  output reg [RESP_W-1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;

  // CONTROL
  input wire core_ready;
  output reg csr_kill_global;
  output reg [DATE_W-1:0] csr_busdate;
  output reg [TICK_W-1:0] csr_tick;
  output reg csr_seq_wr;
  output reg [SEQ_W-1:0] csr_seq_wdata;
  input wire [SEQ_W-1:0] rx_seq_last;

  // TABLE COMMANDS
  output wire csr_ins_req;
  output wire csr_ins_rdbk;
  output wire [TBL_INDEX_W-1:0] csr_ins_index;
  output wire [INS_W-1:0] csr_ins_wdata;
  output wire csr_ins_inject;
  input wire tbl_ins_done;
  input wire [INS_W-1:0] tbl_ins_rdata;
  input wire tbl_ins_rperr;
  output wire csr_acc_req;
  output wire csr_acc_rdbk;
  output wire [TBL_INDEX_W-1:0] csr_acc_index;
  output wire [ACC_W-1:0] csr_acc_wdata;
  output wire csr_acc_inject;
  input wire tbl_acc_done;
  input wire [ACC_W-1:0] tbl_acc_rdata;
  input wire tbl_acc_rperr;
  output wire csr_iss_req;
  output wire csr_iss_rdbk;
  output wire [TBL_INDEX_W-1:0] csr_iss_index;
  output wire [ISS_W-1:0] csr_iss_wdata;
  output wire csr_iss_inject;
  input wire tbl_iss_done;
  input wire [ISS_W-1:0] tbl_iss_rdata;
  input wire tbl_iss_rperr;

  // OPEN-ORDER COMMAND
  output wire csr_oot_req;
  output wire csr_oot_rdbk;
  output wire [TBL_INDEX_W-1:0] csr_oot_index;
  output wire [OOT_W-1:0] csr_oot_wdata;
  output wire csr_oot_inject;
  input wire oot_cmd_done;
  input wire [OOT_W-1:0] oot_cmd_rdata;
  input wire oot_cmd_rperr;

  // EXPOSURE ACCESS
  output wire csr_xacc_req;
  output wire [XOP_W-1:0] csr_xacc_op;
  output wire [XTGT_W-1:0] csr_xacc_target;
  output wire [HANDLE_W-1:0] csr_xacc_index;
  output wire [AMOUNT_W-1:0] csr_xacc_a;
  output wire [AMOUNT_W-1:0] csr_xacc_b;
  output wire csr_xacc_inject;
  input wire expo_xacc_done;
  input wire [AMOUNT_W-1:0] expo_xacc_ra;
  input wire [AMOUNT_W-1:0] expo_xacc_rb;
  input wire expo_xacc_perr;

  // BUCKET AND FREE-LIST INJECTION
  output wire csr_inject_bkt;
  input wire chk_inject_used;
  output wire csr_inject_free;
  input wire oot_inject_free_used;

  // PARITY EVENTS
  input wire tbl_perr_valid;
  input wire [TBL_ID_W-1:0] tbl_perr_table;
  input wire [TBL_INDEX_W-1:0] tbl_perr_index;
  input wire expo_perr_valid;
  input wire [TBL_ID_W-1:0] expo_perr_table;
  input wire [TBL_INDEX_W-1:0] expo_perr_index;
  input wire chk_perr_valid;
  input wire [TBL_ID_W-1:0] chk_perr_table;
  input wire [TBL_INDEX_W-1:0] chk_perr_index;
  input wire oot_perr_valid;
  input wire [TBL_ID_W-1:0] oot_perr_table;
  input wire [TBL_INDEX_W-1:0] oot_perr_index;

  // FREE-HANDLE LIST
  input wire [XCOUNT_W-1:0] oot_free_count;
  input wire [XCOUNT_W-1:0] oot_lost_count;
  input wire oot_overflow;

  // COUNTER EVENTS
  input wire tx_cnt_valid;
  input wire [REASON_W-1:0] tx_cnt_code;
  input wire oot_cnt_valid;
  input wire [XOUT_W-1:0] oot_cnt_code;
  input wire expo_rpt_cnt_valid;
  input wire [XOUT_W-1:0] expo_rpt_cnt_code;

  function [CLS_W-1:0] addr_class;
    input [WORD_AW-1:0] word;
    begin
      addr_class = CLS_NONE;
      if (word == A_CONTROL || word == A_PARITY || word == A_INJECT || word == A_BUSDATE ||
          word == A_SEQ_LAST || word == A_PRESCALE) begin
        addr_class = CLS_RW;
      end
      if (word == A_ID || word == A_BUILD || word == A_STATUS || word == A_TICK_LO ||
          word == A_TICK_HI || word == A_XACC_STATUS) begin
        addr_class = CLS_RO;
      end
      if ((word >= A_INS_STAGE && word < A_INS_STAGE_END) ||
          (word >= A_ACC_STAGE && word < A_ACC_STAGE_END) ||
          (word >= A_ISS_STAGE && word < A_ISS_STAGE_END) ||
          (word >= A_XACC_A_LO && word <= A_XACC_B_HI)) begin
        addr_class = CLS_RW;
      end
      if ((word >= A_INS_RDBK && word < A_INS_RDBK_END) ||
          (word >= A_ACC_RDBK && word < A_ACC_RDBK_END) ||
          (word >= A_ISS_RDBK && word < A_ISS_RDBK_END) ||
          (word >= A_XACC_RA_LO && word <= A_XACC_RB_HI) ||
          (word >= A_COUNT && word < A_COUNT_END)) begin
        addr_class = CLS_RO;
      end
      if (word == A_INS_CMD || word == A_ACC_CMD || word == A_ISS_CMD || word == A_XACC_CMD) begin
        addr_class = CLS_CMD;
      end
      if (GATE_X != 0) begin
        if (word == A_XSTATUS || word == A_XLOST ||
            (word >= A_OOT_RDBK && word < A_OOT_RDBK_END) ||
            (word >= A_XCOUNT && word < A_XCOUNT_END)) begin
          addr_class = CLS_RO;
        end
        if (word >= A_OOT_STAGE && word < A_OOT_STAGE_END) begin
          addr_class = CLS_RW;
        end
        if (word == A_OOT_CMD) begin
          addr_class = CLS_CMD;
        end
      end
    end
  endfunction

  // WRITE CHANNEL
  // The address is taken first and the data only when the write can be done at once, so a
  // command to a busy table is held off at its data phase.
  reg                aw_full;
  reg  [WORD_AW-1:0] aw_word;
  wire               aw_fire;
  wire               wr_fire;
  wire               wr_stall;
  wire [  CLS_W-1:0] aw_class;
  wire               wr_full_strobe;
  wire [AXIL_DW-1:0] wr_mask;

  assign s_axil_awready = rst_n & ~aw_full & ~s_axil_bvalid;
  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign s_axil_wready = rst_n & aw_full & ~s_axil_bvalid & ~wr_stall;
  assign wr_fire = s_axil_wvalid & s_axil_wready;
  assign aw_class = addr_class(aw_word);
  assign wr_full_strobe = &s_axil_wstrb;
  assign wr_mask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };
  assign wr_stall = (aw_word == A_INS_CMD && csr_ins_req) ||
                    (aw_word == A_ACC_CMD && csr_acc_req) ||
                    (aw_word == A_ISS_CMD && csr_iss_req) ||
                    (aw_word == A_OOT_CMD && csr_oot_req) ||
                    (aw_word == A_XACC_CMD && csr_xacc_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full       <= 1'b0;
      aw_word       <= {WORD_AW{1'b0}};
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_full <= 1'b1;
        aw_word <= s_axil_awaddr[AXIL_AW-1:2];
      end else if (wr_fire) begin
        aw_full <= 1'b0;
      end
      if (wr_fire) begin
        s_axil_bvalid <= 1'b1;
        case (aw_class)
          CLS_RW:  s_axil_bresp <= RESP_OKAY;
          CLS_RO:  s_axil_bresp <= RESP_SLVERR;
          CLS_CMD: s_axil_bresp <= wr_full_strobe ? RESP_OKAY : RESP_SLVERR;
          default: s_axil_bresp <= RESP_DECERR;
        endcase
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // WRITE STROBES
  wire wr_control;
  wire wr_parity;
  wire wr_inject;
  wire wr_busdate;
  wire wr_seq_last;
  wire wr_prescale;
  wire cmd_ins;
  wire cmd_acc;
  wire cmd_iss;
  wire cmd_oot;
  wire cmd_xacc;

  assign wr_control = wr_fire && aw_word == A_CONTROL;
  assign wr_parity = wr_fire && aw_word == A_PARITY;
  assign wr_inject = wr_fire && aw_word == A_INJECT;
  assign wr_busdate = wr_fire && aw_word == A_BUSDATE;
  assign wr_seq_last = wr_fire && aw_word == A_SEQ_LAST;
  assign wr_prescale = wr_fire && aw_word == A_PRESCALE;
  assign cmd_ins = wr_fire && wr_full_strobe && aw_word == A_INS_CMD;
  assign cmd_acc = wr_fire && wr_full_strobe && aw_word == A_ACC_CMD;
  assign cmd_iss = wr_fire && wr_full_strobe && aw_word == A_ISS_CMD;
  assign cmd_oot = GATE_X != 0 && wr_fire && wr_full_strobe && aw_word == A_OOT_CMD;
  assign cmd_xacc = wr_fire && wr_full_strobe && aw_word == A_XACC_CMD;

  // CONTROL REGISTERS
  reg [PRESCALE_W-1:0] prescale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_kill_global <= 1'b1;
      csr_busdate     <= {DATE_W{1'b0}};
      prescale        <= {PRESCALE_W{1'b0}};
      csr_seq_wr      <= 1'b0;
      csr_seq_wdata   <= {SEQ_W{1'b0}};
    end else begin
      if (wr_control && s_axil_wstrb[0]) begin
        csr_kill_global <= s_axil_wdata[CONTROL_KILL_BIT];
      end
      if (wr_busdate) begin
        csr_busdate <= (csr_busdate & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
      if (wr_prescale) begin
        prescale <= (prescale & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
      csr_seq_wr <= wr_seq_last;
      if (wr_seq_last) begin
        csr_seq_wdata <= (rx_seq_last & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
    end
  end

  // TICK COUNTER
  reg [PRESCALE_W-1:0] prescale_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_count <= {PRESCALE_W{1'b0}};
      csr_tick       <= {TICK_W{1'b0}};
    end else if (prescale_count >= prescale) begin
      prescale_count <= {PRESCALE_W{1'b0}};
      csr_tick       <= csr_tick + 1'b1;
    end else begin
      prescale_count <= prescale_count + 1'b1;
    end
  end

  // PARITY STATUS
  // The exposure unit owns tables 7 and 8 in Gate-X as well as 3 and 4, so the lowest ID of a
  // cycle is found by comparing the events. The table unit's IDs are always the lowest.
  reg                    parity_valid;
  reg  [   TBL_ID_W-1:0] parity_table;
  reg  [TBL_INDEX_W-1:0] parity_index;
  wire                   parity_clear;
  wire                   oot_perr_event;
  wire                   chk_below;  // check event below the open-order event
  wire                   low_valid;
  wire [   TBL_ID_W-1:0] low_table;
  wire [TBL_INDEX_W-1:0] low_index;
  wire                   expo_below;
  wire                   parity_event;
  wire [   TBL_ID_W-1:0] parity_event_table;
  wire [TBL_INDEX_W-1:0] parity_event_index;

  assign parity_clear = wr_parity & s_axil_wstrb[0] & s_axil_wdata[0];
  assign oot_perr_event = GATE_X != 0 && oot_perr_valid;
  assign chk_below = chk_perr_valid && (!oot_perr_event || chk_perr_table < oot_perr_table);
  assign low_valid = chk_perr_valid | oot_perr_event;
  assign low_table = chk_below ? chk_perr_table : oot_perr_table;
  assign low_index = chk_below ? chk_perr_index : oot_perr_index;
  assign expo_below = expo_perr_valid && (!low_valid || expo_perr_table < low_table);
  assign parity_event = tbl_perr_valid | expo_perr_valid | low_valid;
  assign parity_event_table = tbl_perr_valid ? tbl_perr_table :
                              (expo_below ? expo_perr_table : low_table);
  assign parity_event_index = tbl_perr_valid ? tbl_perr_index :
                              (expo_below ? expo_perr_index : low_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_valid <= 1'b0;
      parity_table <= {TBL_ID_W{1'b0}};
      parity_index <= {TBL_INDEX_W{1'b0}};
    end else if (parity_event && (!parity_valid || parity_clear)) begin
      parity_valid <= 1'b1;
      parity_table <= parity_event_table;
      parity_index <= parity_event_index;
    end else if (parity_clear) begin
      parity_valid <= 1'b0;
      parity_table <= {TBL_ID_W{1'b0}};
      parity_index <= {TBL_INDEX_W{1'b0}};
    end
  end

  // PARITY INJECTION
  reg  [INJECT_W-1:0] inject;
  reg  [INJECT_W-1:0] inject_next;
  reg                 inject_fresh;  // INJECT byte 0 written in the previous cycle
  reg                 inject_fresh_high;  // INJECT byte 1 written in the previous cycle
  wire [INJECT_W-1:0] inject_write_mask;
  wire                ins_in_range;
  wire                acc_in_range;
  wire                iss_in_range;
  wire                oot_in_range;
  reg                 xacc_in_range;
  reg                 xacc_inject_bit;
  wire [  XTGT_W-1:0] xacc_target;
  wire [HANDLE_W-1:0] xacc_index;
  wire                xacc_op_ok;
  wire                xacc_writes;
  wire                ins_go;
  wire                acc_go;
  wire                iss_go;
  wire                oot_go;
  wire                xacc_go;

  assign ins_in_range = (s_axil_wdata[TBL_INDEX_W-1:0] >> INSTR_AW) == 0;
  assign acc_in_range = (s_axil_wdata[TBL_INDEX_W-1:0] >> ACCT_AW) == 0;
  assign iss_in_range = (s_axil_wdata[TBL_INDEX_W-1:0] >> ISSUER_AW) == 0;
  assign oot_in_range = (s_axil_wdata[TBL_INDEX_W-1:0] >> HANDLE_AW) == 0;

  // Target bit 1 exists in Gate-X only. Index bits 13:12 belong to the reservation target and
  // are cleared for the others.
  assign xacc_target = {
    GATE_X != 0 && s_axil_wdata[XCMD_TARGET_HI_BIT], s_axil_wdata[XCMD_TARGET_BIT]
  };
  assign xacc_index = (xacc_target == XTGT_RSV) ? s_axil_wdata[HANDLE_W-1:0] :
      {{(HANDLE_W - XACC_INDEX_W) {1'b0}}, s_axil_wdata[XACC_INDEX_W-1:0]};

  always @(*) begin
    case (xacc_target)
      XTGT_ISSUER: begin
        xacc_in_range   = (xacc_index >> ISSUER_AW) == 0;
        xacc_inject_bit = inject[INJ_IEXPO];
      end
      XTGT_RSV: begin
        xacc_in_range   = (xacc_index >> HANDLE_AW) == 0;
        xacc_inject_bit = inject[INJ_RSV];
      end
      XTGT_FNET: begin
        xacc_in_range   = (xacc_index >> ACCT_AW) == 0;
        xacc_inject_bit = inject[INJ_FNET];
      end
      default: begin
        xacc_in_range   = (xacc_index >> ACCT_AW) == 0;
        xacc_inject_bit = inject[INJ_AEXPO];
      end
    endcase
  end

  assign xacc_op_ok = s_axil_wdata[XCMD_OP_LSB+:XOP_W] == XOP_READ ||
                      s_axil_wdata[XCMD_OP_LSB+:XOP_W] == XOP_SET ||
                      s_axil_wdata[XCMD_OP_LSB+:XOP_W] == XOP_ADJUST;
  assign xacc_writes = s_axil_wdata[XCMD_OP_LSB+:XOP_W] == XOP_SET ||
                       s_axil_wdata[XCMD_OP_LSB+:XOP_W] == XOP_ADJUST;
  assign ins_go = cmd_ins & ins_in_range;
  assign acc_go = cmd_acc & acc_in_range;
  assign iss_go = cmd_iss & iss_in_range;
  assign oot_go = cmd_oot & oot_in_range;
  assign xacc_go = cmd_xacc & xacc_in_range & xacc_op_ok;
  assign csr_inject_bkt = inject[INJ_BUCKET];
  assign csr_inject_free = inject[INJ_FREE];
  assign inject_write_mask = wr_mask[INJECT_W-1:0] & INJECT_KEEP;

  // A commit or a set or adjust takes its bit when accepted, even if it then writes nothing.
  always @(*) begin
    inject_next = inject;
    // The bucket write and the free-list push are reported a cycle late, so neither may clear
    // a bit that software wrote in the cycle of that write.
    if (chk_inject_used && !inject_fresh) begin
      inject_next[INJ_BUCKET] = 1'b0;
    end
    if (GATE_X != 0 && oot_inject_free_used && !inject_fresh_high) begin
      inject_next[INJ_FREE] = 1'b0;
    end
    if (cmd_ins && !s_axil_wdata[CMD_OP_BIT]) begin
      inject_next[INJ_INSTR] = 1'b0;
    end
    if (cmd_acc && !s_axil_wdata[CMD_OP_BIT]) begin
      inject_next[INJ_ACCT] = 1'b0;
    end
    if (cmd_iss && !s_axil_wdata[CMD_OP_BIT]) begin
      inject_next[INJ_ISSUER] = 1'b0;
    end
    if (cmd_oot && !s_axil_wdata[CMD_OP_BIT]) begin
      inject_next[INJ_OOT] = 1'b0;
    end
    if (cmd_xacc && xacc_writes) begin
      case (xacc_target)
        XTGT_ISSUER: inject_next[INJ_IEXPO] = 1'b0;
        XTGT_RSV:    inject_next[INJ_RSV] = 1'b0;
        XTGT_FNET:   inject_next[INJ_FNET] = 1'b0;
        default:     inject_next[INJ_AEXPO] = 1'b0;
      endcase
    end
    if (wr_inject) begin
      inject_next = (inject_next & ~inject_write_mask) |
                    (s_axil_wdata[INJECT_W-1:0] & inject_write_mask);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject            <= {INJECT_W{1'b0}};
      inject_fresh      <= 1'b0;
      inject_fresh_high <= 1'b0;
    end else begin
      inject            <= inject_next;
      inject_fresh      <= wr_inject & s_axil_wstrb[0];
      inject_fresh_high <= wr_inject & s_axil_wstrb[1];
    end
  end

  // STAGING REGISTERS
  reg     [INS_WORDS*AXIL_DW-1:0] ins_stage;
  reg     [ACC_WORDS*AXIL_DW-1:0] acc_stage;
  reg     [ISS_WORDS*AXIL_DW-1:0] iss_stage;
  integer                         stage_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_stage <= {(INS_WORDS * AXIL_DW) {1'b0}};
      acc_stage <= {(ACC_WORDS * AXIL_DW) {1'b0}};
      iss_stage <= {(ISS_WORDS * AXIL_DW) {1'b0}};
    end else if (wr_fire) begin
      for (stage_word = 0; stage_word < INS_WORDS; stage_word = stage_word + 1) begin
        if (aw_word == A_INS_STAGE + stage_word[WORD_AW-1:0]) begin
          ins_stage[stage_word*AXIL_DW+:AXIL_DW] <=
              ((ins_stage[stage_word*AXIL_DW+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask)) &
              INS_KEEP[stage_word*AXIL_DW+:AXIL_DW];
        end
      end
      for (stage_word = 0; stage_word < ACC_WORDS; stage_word = stage_word + 1) begin
        if (aw_word == A_ACC_STAGE + stage_word[WORD_AW-1:0]) begin
          acc_stage[stage_word*AXIL_DW+:AXIL_DW] <=
              ((acc_stage[stage_word*AXIL_DW+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask)) &
              ACC_KEEP[stage_word*AXIL_DW+:AXIL_DW];
        end
      end
      for (stage_word = 0; stage_word < ISS_WORDS; stage_word = stage_word + 1) begin
        if (aw_word == A_ISS_STAGE + stage_word[WORD_AW-1:0]) begin
          iss_stage[stage_word*AXIL_DW+:AXIL_DW] <=
              ((iss_stage[stage_word*AXIL_DW+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask)) &
              ISS_KEEP[stage_word*AXIL_DW+:AXIL_DW];
        end
      end
    end
  end

  // EXPOSURE OPERANDS
  reg [AMOUNT_W-1:0] xacc_a;
  reg [AMOUNT_W-1:0] xacc_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xacc_a <= {AMOUNT_W{1'b0}};
      xacc_b <= {AMOUNT_W{1'b0}};
    end else if (wr_fire) begin
      if (aw_word == A_XACC_A_LO) begin
        xacc_a[0+:AXIL_DW] <= (xacc_a[0+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
      if (aw_word == A_XACC_A_HI) begin
        xacc_a[AXIL_DW+:AXIL_DW] <=
            (xacc_a[AXIL_DW+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
      if (aw_word == A_XACC_B_LO) begin
        xacc_b[0+:AXIL_DW] <= (xacc_b[0+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
      if (aw_word == A_XACC_B_HI) begin
        xacc_b[AXIL_DW+:AXIL_DW] <=
            (xacc_b[AXIL_DW+:AXIL_DW] & ~wr_mask) | (s_axil_wdata & wr_mask);
      end
    end
  end

  // COMMAND COPIES
  wire [INS_WORDS*AXIL_DW-1:0] ins_rdbk_words;
  wire [ACC_WORDS*AXIL_DW-1:0] acc_rdbk_words;
  wire [ISS_WORDS*AXIL_DW-1:0] iss_rdbk_words;
  wire                         ins_rperr;
  wire                         acc_rperr;
  wire                         iss_rperr;
  wire [OOT_WORDS*AXIL_DW-1:0] oot_stage;
  wire [OOT_WORDS*AXIL_DW-1:0] oot_rdbk_words;
  wire                         oot_rperr;
  wire [         AMOUNT_W-1:0] xacc_ra;
  wire [         AMOUNT_W-1:0] xacc_rb;
  wire                         xacc_perr;

  sptr_csr_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_wdata(s_axil_wdata),
      .ins_go(ins_go),
      .acc_go(acc_go),
      .iss_go(iss_go),
      .xacc_go(xacc_go),
      .oot_go(oot_go),
      .xacc_target(xacc_target),
      .xacc_index(xacc_index),
      .ins_inject(inject[INJ_INSTR] & ~s_axil_wdata[CMD_OP_BIT]),
      .acc_inject(inject[INJ_ACCT] & ~s_axil_wdata[CMD_OP_BIT]),
      .iss_inject(inject[INJ_ISSUER] & ~s_axil_wdata[CMD_OP_BIT]),
      .xacc_inject(xacc_writes & xacc_inject_bit),
      .oot_inject(inject[INJ_OOT] & ~s_axil_wdata[CMD_OP_BIT]),
      .ins_stage(ins_stage),
      .acc_stage(acc_stage),
      .iss_stage(iss_stage),
      .oot_stage(oot_stage),
      .xacc_a(xacc_a),
      .xacc_b(xacc_b),
      .csr_ins_req(csr_ins_req),
      .csr_ins_rdbk(csr_ins_rdbk),
      .csr_ins_index(csr_ins_index),
      .csr_ins_wdata(csr_ins_wdata),
      .csr_ins_inject(csr_ins_inject),
      .tbl_ins_done(tbl_ins_done),
      .tbl_ins_rdata(tbl_ins_rdata),
      .tbl_ins_rperr(tbl_ins_rperr),
      .csr_acc_req(csr_acc_req),
      .csr_acc_rdbk(csr_acc_rdbk),
      .csr_acc_index(csr_acc_index),
      .csr_acc_wdata(csr_acc_wdata),
      .csr_acc_inject(csr_acc_inject),
      .tbl_acc_done(tbl_acc_done),
      .tbl_acc_rdata(tbl_acc_rdata),
      .tbl_acc_rperr(tbl_acc_rperr),
      .csr_iss_req(csr_iss_req),
      .csr_iss_rdbk(csr_iss_rdbk),
      .csr_iss_index(csr_iss_index),
      .csr_iss_wdata(csr_iss_wdata),
      .csr_iss_inject(csr_iss_inject),
      .tbl_iss_done(tbl_iss_done),
      .tbl_iss_rdata(tbl_iss_rdata),
      .tbl_iss_rperr(tbl_iss_rperr),
      .csr_oot_req(csr_oot_req),
      .csr_oot_rdbk(csr_oot_rdbk),
      .csr_oot_index(csr_oot_index),
      .csr_oot_wdata(csr_oot_wdata),
      .csr_oot_inject(csr_oot_inject),
      .oot_cmd_done(oot_cmd_done),
      .oot_cmd_rdata(oot_cmd_rdata),
      .oot_cmd_rperr(oot_cmd_rperr),
      .csr_xacc_req(csr_xacc_req),
      .csr_xacc_op(csr_xacc_op),
      .csr_xacc_target(csr_xacc_target),
      .csr_xacc_index(csr_xacc_index),
      .csr_xacc_a(csr_xacc_a),
      .csr_xacc_b(csr_xacc_b),
      .csr_xacc_inject(csr_xacc_inject),
      .expo_xacc_done(expo_xacc_done),
      .expo_xacc_ra(expo_xacc_ra),
      .expo_xacc_rb(expo_xacc_rb),
      .expo_xacc_perr(expo_xacc_perr),
      .ins_rdbk_words(ins_rdbk_words),
      .ins_rperr(ins_rperr),
      .acc_rdbk_words(acc_rdbk_words),
      .acc_rperr(acc_rperr),
      .iss_rdbk_words(iss_rdbk_words),
      .iss_rperr(iss_rperr),
      .oot_rdbk_words(oot_rdbk_words),
      .oot_rperr(oot_rperr),
      .xacc_ra(xacc_ra),
      .xacc_rb(xacc_rb),
      .xacc_perr(xacc_perr)
  );

  // COUNTERS
  reg     [RSN_COUNT*AXIL_DW-1:0] counters;
  integer                         count_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= {(RSN_COUNT * AXIL_DW) {1'b0}};
    end else if (tx_cnt_valid) begin
      for (count_code = 0; count_code < RSN_COUNT; count_code = count_code + 1) begin
        if (tx_cnt_code == count_code[REASON_W-1:0]) begin
          counters[count_code*AXIL_DW+:AXIL_DW] <= counters[count_code*AXIL_DW+:AXIL_DW] + 1'b1;
        end
      end
    end
  end

  // READ CHANNEL
  // The address is registered before the read multiplexer, so data follow two cycles after
  // the address handshake. The tick is taken in the handshake cycle itself.
  reg                   ar_pending;
  reg  [   WORD_AW-1:0] ar_word;
  reg  [ TICK_HI_W-1:0] tick_hi_latch;
  reg  [    TICK_W-1:0] tick_snap;  // tick in the address handshake cycle
  reg  [   AXIL_DW-1:0] read_data;
  wire                  ar_fire;
  wire [     CLS_W-1:0] ar_class;

  wire [ 8*AXIL_DW-1:0] ins_stage_view;
  wire [16*AXIL_DW-1:0] acc_stage_view;
  wire [ 4*AXIL_DW-1:0] iss_stage_view;
  wire [ 8*AXIL_DW-1:0] ins_rdbk_view;
  wire [16*AXIL_DW-1:0] acc_rdbk_view;
  wire [ 4*AXIL_DW-1:0] iss_rdbk_view;
  wire [32*AXIL_DW-1:0] counters_view;

  assign s_axil_arready = rst_n & ~ar_pending & ~s_axil_rvalid;
  assign ar_fire = s_axil_arvalid & s_axil_arready;
  assign ar_class = addr_class(ar_word);

  // Word selects index views padded to a power of two, so no select passes the end.
  assign ins_stage_view = {{((8 - INS_WORDS) * AXIL_DW) {1'b0}}, ins_stage};
  assign acc_stage_view = {{((16 - ACC_WORDS) * AXIL_DW) {1'b0}}, acc_stage};
  assign iss_stage_view = {{((4 - ISS_WORDS) * AXIL_DW) {1'b0}}, iss_stage};
  assign ins_rdbk_view = {{((8 - INS_WORDS) * AXIL_DW) {1'b0}}, ins_rdbk_words};
  assign acc_rdbk_view = {{((16 - ACC_WORDS) * AXIL_DW) {1'b0}}, acc_rdbk_words};
  assign iss_rdbk_view = {{((4 - ISS_WORDS) * AXIL_DW) {1'b0}}, iss_rdbk_words};
  assign counters_view = {{((32 - RSN_COUNT) * AXIL_DW) {1'b0}}, counters};

  // GATE-X REGISTERS
  wire [AXIL_DW-1:0] x_read_data;

  sptr_csr_x #(
      .GATE_X   (GATE_X),
      .HANDLE_AW(HANDLE_AW)
  ) u_x (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_fire           (wr_fire),
      .wr_word           (aw_word),
      .wr_data           (s_axil_wdata),
      .wr_mask           (wr_mask),
      .rd_word           (ar_word),
      .rd_data           (x_read_data),
      .oot_stage         (oot_stage),
      .oot_rdbk_words    (oot_rdbk_words),
      .oot_rperr         (oot_rperr),
      .csr_oot_req       (csr_oot_req),
      .oot_free_count    (oot_free_count),
      .oot_lost_count    (oot_lost_count),
      .oot_overflow      (oot_overflow),
      .oot_cnt_valid     (oot_cnt_valid),
      .oot_cnt_code      (oot_cnt_code),
      .expo_rpt_cnt_valid(expo_rpt_cnt_valid),
      .expo_rpt_cnt_code (expo_rpt_cnt_code)
  );

  always @(*) begin
    read_data = {AXIL_DW{1'b0}};
    case (ar_word)
      A_ID:          read_data = ID_VALUE;
      A_CONTROL:     read_data[CONTROL_KILL_BIT] = csr_kill_global;
      A_STATUS: begin
        read_data[ST_READY]     = core_ready;
        read_data[ST_PARITY]    = parity_valid;
        read_data[ST_INS_BUSY]  = csr_ins_req;
        read_data[ST_ACC_BUSY]  = csr_acc_req;
        read_data[ST_ISS_BUSY]  = csr_iss_req;
        read_data[ST_XACC_BUSY] = csr_xacc_req;
      end
      A_PARITY: begin
        read_data[PARITY_VALID_BIT]              = parity_valid;
        read_data[PARITY_TABLE_LSB+:TBL_ID_W]    = parity_table;
        read_data[PARITY_INDEX_LSB+:TBL_INDEX_W] = parity_index;
      end
      A_INJECT:      read_data[INJECT_W-1:0] = inject;
      A_BUSDATE:     read_data = csr_busdate;
      A_SEQ_LAST:    read_data = rx_seq_last;
      A_PRESCALE:    read_data = prescale;
      A_TICK_LO:     read_data = tick_snap[AXIL_DW-1:0];
      A_TICK_HI:     read_data[TICK_HI_W-1:0] = tick_hi_latch;
      A_INS_CMD:     read_data[1:0] = {ins_rperr, csr_ins_req};
      A_ACC_CMD:     read_data[1:0] = {acc_rperr, csr_acc_req};
      A_ISS_CMD:     read_data[1:0] = {iss_rperr, csr_iss_req};
      A_XACC_CMD:    read_data[1:0] = {xacc_perr, csr_xacc_req};
      A_XACC_STATUS: read_data[1:0] = {xacc_perr, csr_xacc_req};
      A_XACC_A_LO:   read_data = xacc_a[0+:AXIL_DW];
      A_XACC_A_HI:   read_data = xacc_a[AXIL_DW+:AXIL_DW];
      A_XACC_B_LO:   read_data = xacc_b[0+:AXIL_DW];
      A_XACC_B_HI:   read_data = xacc_b[AXIL_DW+:AXIL_DW];
      A_XACC_RA_LO:  read_data = xacc_ra[0+:AXIL_DW];
      A_XACC_RA_HI:  read_data = xacc_ra[AXIL_DW+:AXIL_DW];
      A_XACC_RB_LO:  read_data = xacc_rb[0+:AXIL_DW];
      A_XACC_RB_HI:  read_data = xacc_rb[AXIL_DW+:AXIL_DW];
      default: begin
        read_data = x_read_data;
        if (ar_word >= A_INS_STAGE && ar_word < A_INS_STAGE_END) begin
          read_data = ins_stage_view[{ar_word[2:0], 5'd0}+:AXIL_DW];
        end
        if (ar_word >= A_ACC_STAGE && ar_word < A_ACC_STAGE_END) begin
          read_data = acc_stage_view[{ar_word[3:0], 5'd0}+:AXIL_DW];
        end
        if (ar_word >= A_ISS_STAGE && ar_word < A_ISS_STAGE_END) begin
          read_data = iss_stage_view[{ar_word[1:0], 5'd0}+:AXIL_DW];
        end
        if (ar_word >= A_INS_RDBK && ar_word < A_INS_RDBK_END) begin
          read_data = ins_rdbk_view[{ar_word[2:0], 5'd0}+:AXIL_DW];
        end
        if (ar_word >= A_ACC_RDBK && ar_word < A_ACC_RDBK_END) begin
          read_data = acc_rdbk_view[{ar_word[3:0], 5'd0}+:AXIL_DW];
        end
        if (ar_word >= A_ISS_RDBK && ar_word < A_ISS_RDBK_END) begin
          read_data = iss_rdbk_view[{ar_word[1:0], 5'd0}+:AXIL_DW];
        end
        if (ar_word >= A_COUNT && ar_word < A_COUNT_END) begin
          read_data = counters_view[{ar_word[4:0], 5'd0}+:AXIL_DW];
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending    <= 1'b0;
      ar_word       <= {WORD_AW{1'b0}};
      tick_hi_latch <= {TICK_HI_W{1'b0}};
      tick_snap     <= {TICK_W{1'b0}};
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= {AXIL_DW{1'b0}};
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      if (ar_fire) begin
        ar_pending <= 1'b1;
        ar_word    <= s_axil_araddr[AXIL_AW-1:2];
        tick_snap  <= csr_tick;
      end else if (ar_pending) begin
        ar_pending    <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= read_data;
        s_axil_rresp  <= (ar_class == CLS_NONE) ? RESP_DECERR : RESP_OKAY;
        if (ar_word == A_TICK_LO) begin
          tick_hi_latch <= tick_snap[TICK_W-1:AXIL_DW];
        end
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
