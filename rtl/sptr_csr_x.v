// Gate-X registers of the register unit, which read as zero in the Gate build.
module sptr_csr_x (
    clk,
    rst_n,
    wr_fire,
    wr_word,
    wr_data,
    wr_mask,
    rd_word,
    rd_data,
    oot_stage,
    oot_rdbk_words,
    oot_rperr,
    csr_oot_req,
    oot_free_count,
    oot_lost_count,
    oot_overflow,
    oot_cnt_valid,
    oot_cnt_code,
    expo_rpt_cnt_valid,
    expo_rpt_cnt_code
);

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
  localparam XCOUNT_W = 15;  // XSTATUS and XLOST fields
  localparam BUILD_GATE_X_BIT = 0;
  localparam BUILD_HANDLE_AW_W = 5;
  localparam CMDST_W = 2;

  localparam [WORD_AW-1:0] A_BUILD = REG_BUILD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XSTATUS = REG_XSTATUS[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XLOST = REG_XLOST[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_STAGE = REG_OOT_STAGE[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_CMD = REG_OOT_CMD[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_RDBK = REG_OOT_RDBK[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_XCOUNT = REG_XCOUNT[AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OOT_STAGE_END = A_OOT_STAGE + OOT_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_OOT_RDBK_END = A_OOT_RDBK + OOT_WORDS[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_XCOUNT_END = A_XCOUNT + XOUT_COUNT[WORD_AW-1:0];

  // STAGING BITS KEPT, word 0 in the low 32 bits
  localparam [OOT_WORDS*AXIL_DW-1:0] OOT_KEEP = {
    {2{32'hFFFF_FFFF}}, 32'h0000_00FF, 32'hFFFF_FFFF, 32'h3FFF_0FFF, 32'h03FF_0003
  };

  input wire clk;
  input wire rst_n;

  // WRITE DATA PHASE
  input wire wr_fire;
  input wire [WORD_AW-1:0] wr_word;
  input wire [AXIL_DW-1:0] wr_data;
  input wire [AXIL_DW-1:0] wr_mask;

  // READ MULTIPLEXER
  input wire [WORD_AW-1:0] rd_word;
  output wire [AXIL_DW-1:0] rd_data;

  // OPEN-ORDER COMMAND
  output reg [OOT_WORDS*AXIL_DW-1:0] oot_stage;
  input wire [OOT_WORDS*AXIL_DW-1:0] oot_rdbk_words;
  input wire oot_rperr;
  input wire csr_oot_req;

  // FREE-HANDLE LIST
  input wire [XCOUNT_W-1:0] oot_free_count;
  input wire [XCOUNT_W-1:0] oot_lost_count;
  input wire oot_overflow;

  // REPORT COUNTER EVENTS
  input wire oot_cnt_valid;
  input wire [XOUT_W-1:0] oot_cnt_code;
  input wire expo_rpt_cnt_valid;
  input wire [XOUT_W-1:0] expo_rpt_cnt_code;

  // STAGING REGISTERS
  integer stage_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oot_stage <= {(OOT_WORDS * AXIL_DW) {1'b0}};
    end else if (GATE_X != 0 && wr_fire) begin
      for (stage_word = 0; stage_word < OOT_WORDS; stage_word = stage_word + 1) begin
        if (wr_word == A_OOT_STAGE + stage_word[WORD_AW-1:0]) begin
          oot_stage[stage_word*AXIL_DW+:AXIL_DW] <=
              ((oot_stage[stage_word*AXIL_DW+:AXIL_DW] & ~wr_mask) | (wr_data & wr_mask)) &
              OOT_KEEP[stage_word*AXIL_DW+:AXIL_DW];
        end
      end
    end
  end

  // REPORT COUNTERS
  // The two sources never name one counter in the same cycle, and both are added if they do.
  reg     [XOUT_COUNT*AXIL_DW-1:0] xcounters;
  wire    [      XOUT_COUNT*2-1:0] xcount_steps;
  integer                          count_code;

  genvar step_code;
  generate
    for (step_code = 0; step_code < XOUT_COUNT; step_code = step_code + 1) begin : g_step
      assign xcount_steps[step_code*2+:2] =
          {1'b0, oot_cnt_valid && oot_cnt_code == step_code} +
          {1'b0, expo_rpt_cnt_valid && expo_rpt_cnt_code == step_code};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcounters <= {(XOUT_COUNT * AXIL_DW) {1'b0}};
    end else if (GATE_X != 0) begin
      for (count_code = 0; count_code < XOUT_COUNT; count_code = count_code + 1) begin
        xcounters[count_code*AXIL_DW+:AXIL_DW] <= xcounters[count_code*AXIL_DW+:AXIL_DW] +
            {{(AXIL_DW - 2) {1'b0}}, xcount_steps[count_code*2+:2]};
      end
    end
  end

  // READ DATA
  wire [ 8*AXIL_DW-1:0] oot_stage_view;
  wire [ 8*AXIL_DW-1:0] oot_rdbk_view;
  wire [16*AXIL_DW-1:0] xcounters_view;
  reg  [   AXIL_DW-1:0] read_mux;

  assign oot_stage_view = {{((8 - OOT_WORDS) * AXIL_DW) {1'b0}}, oot_stage};
  assign oot_rdbk_view  = {{((8 - OOT_WORDS) * AXIL_DW) {1'b0}}, oot_rdbk_words};
  assign xcounters_view = {{((16 - XOUT_COUNT) * AXIL_DW) {1'b0}}, xcounters};

  always @(*) begin
    read_mux = {AXIL_DW{1'b0}};
    case (rd_word)
      A_BUILD: begin
        read_mux[BUILD_GATE_X_BIT] = 1'b1;
        read_mux[BUILD_HANDLE_AW_LSB+:BUILD_HANDLE_AW_W] = HANDLE_AW[BUILD_HANDLE_AW_W-1:0];
      end
      A_XSTATUS: begin
        read_mux[XST_FREE_LSB+:XCOUNT_W] = oot_free_count;
        read_mux[XST_OOT_BUSY]           = csr_oot_req;
        read_mux[XST_OVERFLOW]           = oot_overflow;
      end
      A_XLOST:   read_mux[XCOUNT_W-1:0] = oot_lost_count;
      A_OOT_CMD: read_mux[CMDST_W-1:0] = {oot_rperr, csr_oot_req};
      default: begin
        if (rd_word >= A_OOT_STAGE && rd_word < A_OOT_STAGE_END) begin
          read_mux = oot_stage_view[{rd_word[2:0], 5'd0}+:AXIL_DW];
        end
        if (rd_word >= A_OOT_RDBK && rd_word < A_OOT_RDBK_END) begin
          read_mux = oot_rdbk_view[{rd_word[2:0], 5'd0}+:AXIL_DW];
        end
        if (rd_word >= A_XCOUNT && rd_word < A_XCOUNT_END) begin
          read_mux = xcounters_view[{rd_word[3:0], 5'd0}+:AXIL_DW];
        end
      end
    endcase
  end

  assign rd_data = (GATE_X != 0) ? read_mux : {AXIL_DW{1'b0}};

endmodule
