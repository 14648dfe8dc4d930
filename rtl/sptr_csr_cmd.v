// Command copies of the register unit for the tables, the open orders and the exposure access.
module sptr_csr_cmd (
    clk,
    rst_n,
    cmd_wdata,
    ins_go,
    acc_go,
    iss_go,
    xacc_go,
    oot_go,
    xacc_target,
    xacc_index,
    ins_inject,
    acc_inject,
    iss_inject,
    xacc_inject,
    oot_inject,
    ins_stage,
    acc_stage,
    iss_stage,
    oot_stage,
    xacc_a,
    xacc_b,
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
    ins_rdbk_words,
    ins_rperr,
    acc_rdbk_words,
    acc_rperr,
    iss_rdbk_words,
    iss_rperr,
    oot_rdbk_words,
    oot_rperr,
    xacc_ra,
    xacc_rb,
    xacc_perr
);

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_regs.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // ACCEPTED COMMANDS
  // Only the operation, target and index fields of a command word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_DW-1:0] cmd_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ins_go;
  input wire acc_go;
  input wire iss_go;
  input wire xacc_go;
  input wire oot_go;
  input wire [XTGT_W-1:0] xacc_target;
  input wire [HANDLE_W-1:0] xacc_index;
  input wire ins_inject;
  input wire acc_inject;
  input wire iss_inject;
  input wire xacc_inject;
  input wire oot_inject;

  // STAGED WORDS AND OPERANDS
  // Staging bits outside the entry are held at zero, so the packers leave them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [INS_WORDS*AXIL_DW-1:0] ins_stage;
  input wire [ACC_WORDS*AXIL_DW-1:0] acc_stage;
  input wire [ISS_WORDS*AXIL_DW-1:0] iss_stage;
  input wire [OOT_WORDS*AXIL_DW-1:0] oot_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMOUNT_W-1:0] xacc_a;
  input wire [AMOUNT_W-1:0] xacc_b;

  // TABLE COMMANDS
  output reg csr_ins_req;
  output reg csr_ins_rdbk;
  output reg [TBL_INDEX_W-1:0] csr_ins_index;
  output reg [INS_W-1:0] csr_ins_wdata;
  output reg csr_ins_inject;
  input wire tbl_ins_done;
  input wire [INS_W-1:0] tbl_ins_rdata;
  input wire tbl_ins_rperr;
  output reg csr_acc_req;
  output reg csr_acc_rdbk;
  output reg [TBL_INDEX_W-1:0] csr_acc_index;
  output reg [ACC_W-1:0] csr_acc_wdata;
  output reg csr_acc_inject;
  input wire tbl_acc_done;
  input wire [ACC_W-1:0] tbl_acc_rdata;
  input wire tbl_acc_rperr;
  output reg csr_iss_req;
  output reg csr_iss_rdbk;
  output reg [TBL_INDEX_W-1:0] csr_iss_index;
  output reg [ISS_W-1:0] csr_iss_wdata;
  output reg csr_iss_inject;
  input wire tbl_iss_done;
  input wire [ISS_W-1:0] tbl_iss_rdata;
  input wire tbl_iss_rperr;

  // OPEN-ORDER COMMAND
  output reg csr_oot_req;
  output reg csr_oot_rdbk;
  output reg [TBL_INDEX_W-1:0] csr_oot_index;
  output reg [OOT_W-1:0] csr_oot_wdata;
  output reg csr_oot_inject;
  input wire oot_cmd_done;
  input wire [OOT_W-1:0] oot_cmd_rdata;
  input wire oot_cmd_rperr;

  // EXPOSURE ACCESS
  output reg csr_xacc_req;
  output reg [XOP_W-1:0] csr_xacc_op;
  output reg [XTGT_W-1:0] csr_xacc_target;
  output reg [HANDLE_W-1:0] csr_xacc_index;
  output reg [AMOUNT_W-1:0] csr_xacc_a;
  output reg [AMOUNT_W-1:0] csr_xacc_b;
  output reg csr_xacc_inject;
  input wire expo_xacc_done;
  input wire [AMOUNT_W-1:0] expo_xacc_ra;
  input wire [AMOUNT_W-1:0] expo_xacc_rb;
  input wire expo_xacc_perr;

  // RESULTS
  output wire [INS_WORDS*AXIL_DW-1:0] ins_rdbk_words;
  output reg ins_rperr;
  output wire [ACC_WORDS*AXIL_DW-1:0] acc_rdbk_words;
  output reg acc_rperr;
  output wire [ISS_WORDS*AXIL_DW-1:0] iss_rdbk_words;
  output reg iss_rperr;
  output wire [OOT_WORDS*AXIL_DW-1:0] oot_rdbk_words;
  output reg oot_rperr;
  output reg [AMOUNT_W-1:0] xacc_ra;
  output reg [AMOUNT_W-1:0] xacc_rb;
  output reg xacc_perr;

  // STAGING WORD LAYOUT, bit offsets into the staged words
  localparam STG_EN = 0;
  localparam STG_INS_CONV_LSB = 1;
  localparam STG_INS_FREQ_LSB = 4;
  localparam STG_INS_EOM = 6;
  localparam STG_INS_ISSUER_LSB = 16;
  localparam STG_INS_COUPON_LSB = 1 * AXIL_DW;
  localparam STG_INS_MAT_LSB = 2 * AXIL_DW;
  localparam STG_INS_DATED_LSB = 3 * AXIL_DW;
  localparam STG_INS_FIRST_LSB = 4 * AXIL_DW;
  localparam STG_INS_REFPX_LSB = 5 * AXIL_DW;
  localparam STG_INS_COLLAR_LSB = 6 * AXIL_DW;
  localparam STG_ACC_KILL = 1;
  localparam STG_ACC_MAXFACE_LSB = 1 * AXIL_DW;
  localparam STG_ACC_MAXNOT_LSB = 3 * AXIL_DW;
  localparam STG_ACC_BUYLIM_LSB = 5 * AXIL_DW;
  localparam STG_ACC_SELLLIM_LSB = 7 * AXIL_DW;
  localparam STG_ACC_RATE_LSB = 9 * AXIL_DW;
  localparam STG_ACC_BURST_LSB = 10 * AXIL_DW;
  localparam STG_ISS_LIMIT_LSB = 1 * AXIL_DW;
  localparam STG_OOT_SIDE = 1;
  localparam STG_OOT_ISSUER_LSB = 16;
  localparam STG_OOT_ACCT_LSB = 1 * AXIL_DW;
  localparam STG_OOT_INSTR_LSB = 1 * AXIL_DW + 16;
  localparam STG_OOT_REM_LSB = 2 * AXIL_DW;
  localparam STG_OOT_PRICE_LSB = 4 * AXIL_DW;
  localparam STG_OOT_SETTLE_LSB = 5 * AXIL_DW;

  // ENTRY FORMATS
  /* verilator lint_off UNUSEDSIGNAL */
  function [INS_W-1:0] ins_pack;
    input [INS_WORDS*AXIL_DW-1:0] stage;
    begin
      ins_pack                                 = {INS_W{1'b0}};
      ins_pack[INS_EN]                         = stage[STG_EN];
      ins_pack[INS_CONV_LSB+:CONV_W]           = stage[STG_INS_CONV_LSB+:CONV_W];
      ins_pack[INS_FREQ_LSB+:FREQ_W]           = stage[STG_INS_FREQ_LSB+:FREQ_W];
      ins_pack[INS_EOM]                        = stage[STG_INS_EOM];
      ins_pack[INS_ISSUER_LSB+:ISSUER_FIELD_W] = stage[STG_INS_ISSUER_LSB+:ISSUER_FIELD_W];
      ins_pack[INS_COUPON_LSB+:COUPON_W]       = stage[STG_INS_COUPON_LSB+:COUPON_W];
      ins_pack[INS_MAT_LSB+:DATE_W]            = stage[STG_INS_MAT_LSB+:DATE_W];
      ins_pack[INS_DATED_LSB+:DATE_W]          = stage[STG_INS_DATED_LSB+:DATE_W];
      ins_pack[INS_FIRST_LSB+:DATE_W]          = stage[STG_INS_FIRST_LSB+:DATE_W];
      ins_pack[INS_REFPX_LSB+:PRICE_W]         = stage[STG_INS_REFPX_LSB+:PRICE_W];
      ins_pack[INS_COLLAR_LSB+:COLLAR_W]       = stage[STG_INS_COLLAR_LSB+:COLLAR_W];
    end
  endfunction

  function [INS_WORDS*AXIL_DW-1:0] ins_unpack;
    input [INS_W-1:0] entry;
    begin
      ins_unpack                                     = {(INS_WORDS * AXIL_DW) {1'b0}};
      ins_unpack[STG_EN]                             = entry[INS_EN];
      ins_unpack[STG_INS_CONV_LSB+:CONV_W]           = entry[INS_CONV_LSB+:CONV_W];
      ins_unpack[STG_INS_FREQ_LSB+:FREQ_W]           = entry[INS_FREQ_LSB+:FREQ_W];
      ins_unpack[STG_INS_EOM]                        = entry[INS_EOM];
      ins_unpack[STG_INS_ISSUER_LSB+:ISSUER_FIELD_W] = entry[INS_ISSUER_LSB+:ISSUER_FIELD_W];
      ins_unpack[STG_INS_COUPON_LSB+:COUPON_W]       = entry[INS_COUPON_LSB+:COUPON_W];
      ins_unpack[STG_INS_MAT_LSB+:DATE_W]            = entry[INS_MAT_LSB+:DATE_W];
      ins_unpack[STG_INS_DATED_LSB+:DATE_W]          = entry[INS_DATED_LSB+:DATE_W];
      ins_unpack[STG_INS_FIRST_LSB+:DATE_W]          = entry[INS_FIRST_LSB+:DATE_W];
      ins_unpack[STG_INS_REFPX_LSB+:PRICE_W]         = entry[INS_REFPX_LSB+:PRICE_W];
      ins_unpack[STG_INS_COLLAR_LSB+:COLLAR_W]       = entry[INS_COLLAR_LSB+:COLLAR_W];
    end
  endfunction

  function [ACC_W-1:0] acc_pack;
    input [ACC_WORDS*AXIL_DW-1:0] stage;
    begin
      acc_pack                            = {ACC_W{1'b0}};
      acc_pack[ACC_EN]                    = stage[STG_EN];
      acc_pack[ACC_KILL]                  = stage[STG_ACC_KILL];
      acc_pack[ACC_MAXFACE_LSB+:QTY_W]    = stage[STG_ACC_MAXFACE_LSB+:QTY_W];
      acc_pack[ACC_MAXNOT_LSB+:AMOUNT_W]  = stage[STG_ACC_MAXNOT_LSB+:AMOUNT_W];
      acc_pack[ACC_BUYLIM_LSB+:AMOUNT_W]  = stage[STG_ACC_BUYLIM_LSB+:AMOUNT_W];
      acc_pack[ACC_SELLLIM_LSB+:AMOUNT_W] = stage[STG_ACC_SELLLIM_LSB+:AMOUNT_W];
      acc_pack[ACC_RATE_LSB+:TOKEN_W]     = stage[STG_ACC_RATE_LSB+:TOKEN_W];
      acc_pack[ACC_BURST_LSB+:TOKEN_W]    = stage[STG_ACC_BURST_LSB+:TOKEN_W];
    end
  endfunction

  function [ACC_WORDS*AXIL_DW-1:0] acc_unpack;
    input [ACC_W-1:0] entry;
    begin
      acc_unpack                                = {(ACC_WORDS * AXIL_DW) {1'b0}};
      acc_unpack[STG_EN]                        = entry[ACC_EN];
      acc_unpack[STG_ACC_KILL]                  = entry[ACC_KILL];
      acc_unpack[STG_ACC_MAXFACE_LSB+:QTY_W]    = entry[ACC_MAXFACE_LSB+:QTY_W];
      acc_unpack[STG_ACC_MAXNOT_LSB+:AMOUNT_W]  = entry[ACC_MAXNOT_LSB+:AMOUNT_W];
      acc_unpack[STG_ACC_BUYLIM_LSB+:AMOUNT_W]  = entry[ACC_BUYLIM_LSB+:AMOUNT_W];
      acc_unpack[STG_ACC_SELLLIM_LSB+:AMOUNT_W] = entry[ACC_SELLLIM_LSB+:AMOUNT_W];
      acc_unpack[STG_ACC_RATE_LSB+:TOKEN_W]     = entry[ACC_RATE_LSB+:TOKEN_W];
      acc_unpack[STG_ACC_BURST_LSB+:TOKEN_W]    = entry[ACC_BURST_LSB+:TOKEN_W];
    end
  endfunction

  function [ISS_W-1:0] iss_pack;
    input [ISS_WORDS*AXIL_DW-1:0] stage;
    begin
      iss_pack                          = {ISS_W{1'b0}};
      iss_pack[ISS_EN]                  = stage[STG_EN];
      iss_pack[ISS_LIMIT_LSB+:AMOUNT_W] = stage[STG_ISS_LIMIT_LSB+:AMOUNT_W];
    end
  endfunction

  function [ISS_WORDS*AXIL_DW-1:0] iss_unpack;
    input [ISS_W-1:0] entry;
    begin
      iss_unpack                              = {(ISS_WORDS * AXIL_DW) {1'b0}};
      iss_unpack[STG_EN]                      = entry[ISS_EN];
      iss_unpack[STG_ISS_LIMIT_LSB+:AMOUNT_W] = entry[ISS_LIMIT_LSB+:AMOUNT_W];
    end
  endfunction

  function [OOT_W-1:0] oot_pack;
    input [OOT_WORDS*AXIL_DW-1:0] stage;
    begin
      oot_pack                                 = {OOT_W{1'b0}};
      oot_pack[OOT_OPEN]                       = stage[STG_EN];
      oot_pack[OOT_SIDE]                       = stage[STG_OOT_SIDE];
      oot_pack[OOT_ACCT_LSB+:OOT_ACCT_W]       = stage[STG_OOT_ACCT_LSB+:OOT_ACCT_W];
      oot_pack[OOT_INSTR_LSB+:OOT_INSTR_W]     = stage[STG_OOT_INSTR_LSB+:OOT_INSTR_W];
      oot_pack[OOT_ISSUER_LSB+:ISSUER_FIELD_W] = stage[STG_OOT_ISSUER_LSB+:ISSUER_FIELD_W];
      oot_pack[OOT_REM_LSB+:QTY_W]             = stage[STG_OOT_REM_LSB+:QTY_W];
      oot_pack[OOT_PRICE_LSB+:PRICE_W]         = stage[STG_OOT_PRICE_LSB+:PRICE_W];
      oot_pack[OOT_SETTLE_LSB+:DATE_W]         = stage[STG_OOT_SETTLE_LSB+:DATE_W];
    end
  endfunction

  function [OOT_WORDS*AXIL_DW-1:0] oot_unpack;
    input [OOT_W-1:0] entry;
    begin
      oot_unpack                                     = {(OOT_WORDS * AXIL_DW) {1'b0}};
      oot_unpack[STG_EN]                             = entry[OOT_OPEN];
      oot_unpack[STG_OOT_SIDE]                       = entry[OOT_SIDE];
      oot_unpack[STG_OOT_ACCT_LSB+:OOT_ACCT_W]       = entry[OOT_ACCT_LSB+:OOT_ACCT_W];
      oot_unpack[STG_OOT_INSTR_LSB+:OOT_INSTR_W]     = entry[OOT_INSTR_LSB+:OOT_INSTR_W];
      oot_unpack[STG_OOT_ISSUER_LSB+:ISSUER_FIELD_W] = entry[OOT_ISSUER_LSB+:ISSUER_FIELD_W];
      oot_unpack[STG_OOT_REM_LSB+:QTY_W]             = entry[OOT_REM_LSB+:QTY_W];
      oot_unpack[STG_OOT_PRICE_LSB+:PRICE_W]         = entry[OOT_PRICE_LSB+:PRICE_W];
      oot_unpack[STG_OOT_SETTLE_LSB+:DATE_W]         = entry[OOT_SETTLE_LSB+:DATE_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TABLE COMMANDS
  reg [INS_W-1:0] ins_rdbk_entry;
  reg [ACC_W-1:0] acc_rdbk_entry;
  reg [ISS_W-1:0] iss_rdbk_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ins_req    <= 1'b0;
      csr_ins_rdbk   <= 1'b0;
      csr_ins_index  <= {TBL_INDEX_W{1'b0}};
      csr_ins_wdata  <= {INS_W{1'b0}};
      csr_ins_inject <= 1'b0;
      ins_rdbk_entry <= {INS_W{1'b0}};
      ins_rperr      <= 1'b0;
    end else begin
      if (ins_go) begin
        csr_ins_req    <= 1'b1;
        csr_ins_rdbk   <= cmd_wdata[CMD_OP_BIT];
        csr_ins_index  <= cmd_wdata[CMD_INDEX_LSB+:TBL_INDEX_W];
        csr_ins_wdata  <= ins_pack(ins_stage);
        csr_ins_inject <= ins_inject;
      end else if (tbl_ins_done) begin
        csr_ins_req <= 1'b0;
      end
      if (tbl_ins_done && csr_ins_rdbk) begin
        ins_rdbk_entry <= tbl_ins_rdata;
        ins_rperr      <= tbl_ins_rperr;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_acc_req    <= 1'b0;
      csr_acc_rdbk   <= 1'b0;
      csr_acc_index  <= {TBL_INDEX_W{1'b0}};
      csr_acc_wdata  <= {ACC_W{1'b0}};
      csr_acc_inject <= 1'b0;
      acc_rdbk_entry <= {ACC_W{1'b0}};
      acc_rperr      <= 1'b0;
    end else begin
      if (acc_go) begin
        csr_acc_req    <= 1'b1;
        csr_acc_rdbk   <= cmd_wdata[CMD_OP_BIT];
        csr_acc_index  <= cmd_wdata[CMD_INDEX_LSB+:TBL_INDEX_W];
        csr_acc_wdata  <= acc_pack(acc_stage);
        csr_acc_inject <= acc_inject;
      end else if (tbl_acc_done) begin
        csr_acc_req <= 1'b0;
      end
      if (tbl_acc_done && csr_acc_rdbk) begin
        acc_rdbk_entry <= tbl_acc_rdata;
        acc_rperr      <= tbl_acc_rperr;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_iss_req    <= 1'b0;
      csr_iss_rdbk   <= 1'b0;
      csr_iss_index  <= {TBL_INDEX_W{1'b0}};
      csr_iss_wdata  <= {ISS_W{1'b0}};
      csr_iss_inject <= 1'b0;
      iss_rdbk_entry <= {ISS_W{1'b0}};
      iss_rperr      <= 1'b0;
    end else begin
      if (iss_go) begin
        csr_iss_req    <= 1'b1;
        csr_iss_rdbk   <= cmd_wdata[CMD_OP_BIT];
        csr_iss_index  <= cmd_wdata[CMD_INDEX_LSB+:TBL_INDEX_W];
        csr_iss_wdata  <= iss_pack(iss_stage);
        csr_iss_inject <= iss_inject;
      end else if (tbl_iss_done) begin
        csr_iss_req <= 1'b0;
      end
      if (tbl_iss_done && csr_iss_rdbk) begin
        iss_rdbk_entry <= tbl_iss_rdata;
        iss_rperr      <= tbl_iss_rperr;
      end
    end
  end

  assign ins_rdbk_words = ins_unpack(ins_rdbk_entry);
  assign acc_rdbk_words = acc_unpack(acc_rdbk_entry);
  assign iss_rdbk_words = iss_unpack(iss_rdbk_entry);

  // OPEN-ORDER COMMAND
  reg [OOT_W-1:0] oot_rdbk_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_oot_req    <= 1'b0;
      csr_oot_rdbk   <= 1'b0;
      csr_oot_index  <= {TBL_INDEX_W{1'b0}};
      csr_oot_wdata  <= {OOT_W{1'b0}};
      csr_oot_inject <= 1'b0;
      oot_rdbk_entry <= {OOT_W{1'b0}};
      oot_rperr      <= 1'b0;
    end else begin
      if (oot_go) begin
        csr_oot_req    <= 1'b1;
        csr_oot_rdbk   <= cmd_wdata[CMD_OP_BIT];
        csr_oot_index  <= cmd_wdata[CMD_INDEX_LSB+:TBL_INDEX_W];
        csr_oot_wdata  <= oot_pack(oot_stage);
        csr_oot_inject <= oot_inject;
      end else if (oot_cmd_done) begin
        csr_oot_req <= 1'b0;
      end
      if (oot_cmd_done && csr_oot_rdbk) begin
        oot_rdbk_entry <= oot_cmd_rdata;
        oot_rperr      <= oot_cmd_rperr;
      end
    end
  end

  assign oot_rdbk_words = oot_unpack(oot_rdbk_entry);

  // EXPOSURE ACCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_xacc_req    <= 1'b0;
      csr_xacc_op     <= XOP_READ;
      csr_xacc_target <= XTGT_ACCT;
      csr_xacc_index  <= {HANDLE_W{1'b0}};
      csr_xacc_a      <= {AMOUNT_W{1'b0}};
      csr_xacc_b      <= {AMOUNT_W{1'b0}};
      csr_xacc_inject <= 1'b0;
      xacc_ra         <= {AMOUNT_W{1'b0}};
      xacc_rb         <= {AMOUNT_W{1'b0}};
      xacc_perr       <= 1'b0;
    end else begin
      if (xacc_go) begin
        csr_xacc_req    <= 1'b1;
        csr_xacc_op     <= cmd_wdata[XCMD_OP_LSB+:XOP_W];
        csr_xacc_target <= xacc_target;
        csr_xacc_index  <= xacc_index;
        csr_xacc_a      <= xacc_a;
        csr_xacc_b      <= xacc_b;
        csr_xacc_inject <= xacc_inject;
      end else if (expo_xacc_done) begin
        csr_xacc_req <= 1'b0;
        xacc_ra      <= expo_xacc_ra;
        xacc_rb      <= expo_xacc_rb;
        xacc_perr    <= expo_xacc_perr;
      end
    end
  end

endmodule
