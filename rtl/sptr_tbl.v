// Configuration tables with parity, looked up by orders and written by software.
module sptr_tbl (
    clk,
    rst_n,
    tbl_sweep_done,
    rx_lkp_valid,
    rx_lkp_acct,
    rx_lkp_instr,
    tbl_ins_entry,
    tbl_ins_perr,
    tbl_acc_entry,
    tbl_acc_perr,
    tbl_iss_entry,
    tbl_iss_perr,
    oot_xlkp_valid,
    oot_xlkp_instr,
    tbl_x_ins_entry,
    tbl_x_ins_perr,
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
    tbl_perr_valid,
    tbl_perr_table,
    tbl_perr_index
);

  parameter INSTR_AW = 14;
  parameter ACCT_AW = 12;
  parameter ISSUER_AW = 10;
  parameter GATE_X = 0;

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SWEEP_AW = (INSTR_AW > ACCT_AW) ?
      ((INSTR_AW > ISSUER_AW) ? INSTR_AW : ISSUER_AW) :
      ((ACCT_AW > ISSUER_AW) ? ACCT_AW : ISSUER_AW);

  input wire clk;
  input wire rst_n;

  // SWEEP
  output reg tbl_sweep_done;

  // LOOKUP
  input wire rx_lkp_valid;
  input wire [ID_FIELD_W-1:0] rx_lkp_acct;
  input wire [ID_FIELD_W-1:0] rx_lkp_instr;
  output reg [INS_W-1:0] tbl_ins_entry;
  output reg tbl_ins_perr;
  output reg [ACC_W-1:0] tbl_acc_entry;
  output reg tbl_acc_perr;
  output reg [ISS_W-1:0] tbl_iss_entry;
  output reg tbl_iss_perr;

  // REPORT LOOKUP
  input wire oot_xlkp_valid;
  input wire [OOT_INSTR_W-1:0] oot_xlkp_instr;
  output wire [INS_W-1:0] tbl_x_ins_entry;
  output wire tbl_x_ins_perr;

  // SOFTWARE COMMANDS
  input wire csr_ins_req;
  input wire csr_ins_rdbk;
  input wire [TBL_INDEX_W-1:0] csr_ins_index;
  input wire [INS_W-1:0] csr_ins_wdata;
  input wire csr_ins_inject;
  output wire tbl_ins_done;
  output wire [INS_W-1:0] tbl_ins_rdata;
  output wire tbl_ins_rperr;
  input wire csr_acc_req;
  input wire csr_acc_rdbk;
  input wire [TBL_INDEX_W-1:0] csr_acc_index;
  input wire [ACC_W-1:0] csr_acc_wdata;
  input wire csr_acc_inject;
  output wire tbl_acc_done;
  output wire [ACC_W-1:0] tbl_acc_rdata;
  output wire tbl_acc_rperr;
  input wire csr_iss_req;
  input wire csr_iss_rdbk;
  input wire [TBL_INDEX_W-1:0] csr_iss_index;
  input wire [ISS_W-1:0] csr_iss_wdata;
  input wire csr_iss_inject;
  output wire tbl_iss_done;
  output wire [ISS_W-1:0] tbl_iss_rdata;
  output wire tbl_iss_rperr;

  // PARITY EVENTS
  output reg tbl_perr_valid;
  output reg [TBL_ID_W-1:0] tbl_perr_table;
  output reg [TBL_INDEX_W-1:0] tbl_perr_index;

  // SWEEP COUNTER
  reg                 sweep_active;
  reg  [SWEEP_AW-1:0] sweep_addr;
  wire                sweep_last;
  wire                ins_sweep_wr;
  wire                acc_sweep_wr;
  wire                iss_sweep_wr;

  assign sweep_last   = &sweep_addr;
  assign ins_sweep_wr = sweep_active & ((sweep_addr >> INSTR_AW) == 0);
  assign acc_sweep_wr = sweep_active & ((sweep_addr >> ACCT_AW) == 0);
  assign iss_sweep_wr = sweep_active & ((sweep_addr >> ISSUER_AW) == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active   <= 1'b1;
      sweep_addr     <= {SWEEP_AW{1'b0}};
      tbl_sweep_done <= 1'b0;
    end else if (sweep_active) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_last) begin
        sweep_active   <= 1'b0;
        tbl_sweep_done <= 1'b1;
      end
    end
  end

  // LOOKUP PIPELINE
  // Instrument and account are read one cycle after the lookup, the issuer two cycles
  // later at the index from the instrument word, and all three land together.
  reg                       lkp_valid_s1;
  reg  [    ID_FIELD_W-1:0] lkp_instr_s1;
  reg  [    ID_FIELD_W-1:0] lkp_acct_s1;
  reg                       lkp_ins_ok_s1;
  reg                       lkp_acc_ok_s1;
  reg  [    ID_FIELD_W-1:0] lkp_instr_s2;
  reg  [    ID_FIELD_W-1:0] lkp_acct_s2;
  reg                       lkp_ins_ok_s2;
  reg                       lkp_acc_ok_s2;
  reg  [    ID_FIELD_W-1:0] lkp_instr_s3;
  reg  [    ID_FIELD_W-1:0] lkp_acct_s3;
  reg                       lkp_ins_ok_s3;
  reg                       lkp_acc_ok_s3;
  reg  [         INS_W-1:0] ins_word_s4;
  reg                       ins_perr_s4;
  reg  [         ACC_W-1:0] acc_word_s4;
  reg                       acc_perr_s4;
  reg  [ISSUER_FIELD_W-1:0] iss_index_s4;
  reg                       iss_ok_s4;
  reg  [ISSUER_FIELD_W-1:0] iss_index_s5;
  reg                       iss_ok_s5;

  wire [         INS_W-1:0] ins_rd_data;
  wire                      ins_rd_perr;
  wire                      ins_rd_lkp;
  wire                      ins_rd_sw;
  wire [         ACC_W-1:0] acc_rd_data;
  wire                      acc_rd_perr;
  wire                      acc_rd_lkp;
  wire                      acc_rd_sw;
  wire [         ISS_W-1:0] iss_rd_data;
  wire                      iss_rd_perr;
  wire                      iss_rd_lkp;
  wire                      iss_rd_sw;
  wire [ISSUER_FIELD_W-1:0] iss_index_s3;
  wire                      iss_ok_s3;

  assign iss_index_s3 = ins_rd_data[INS_ISSUER_LSB+:ISSUER_FIELD_W];
  assign iss_ok_s3    = lkp_ins_ok_s3 & ((iss_index_s3 >> ISSUER_AW) == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_valid_s1  <= 1'b0;
      lkp_ins_ok_s1 <= 1'b0;
      lkp_acc_ok_s1 <= 1'b0;
      lkp_ins_ok_s2 <= 1'b0;
      lkp_acc_ok_s2 <= 1'b0;
      lkp_ins_ok_s3 <= 1'b0;
      lkp_acc_ok_s3 <= 1'b0;
      iss_ok_s4     <= 1'b0;
      iss_ok_s5     <= 1'b0;
      ins_perr_s4   <= 1'b0;
      acc_perr_s4   <= 1'b0;
    end else begin
      lkp_valid_s1  <= rx_lkp_valid;
      lkp_ins_ok_s1 <= (rx_lkp_instr >> INSTR_AW) == 0;
      lkp_acc_ok_s1 <= (rx_lkp_acct >> ACCT_AW) == 0;
      lkp_ins_ok_s2 <= lkp_ins_ok_s1;
      lkp_acc_ok_s2 <= lkp_acc_ok_s1;
      lkp_ins_ok_s3 <= lkp_ins_ok_s2;
      lkp_acc_ok_s3 <= lkp_acc_ok_s2;
      iss_ok_s4     <= iss_ok_s3;
      iss_ok_s5     <= iss_ok_s4;
      if (ins_rd_lkp) begin
        ins_perr_s4 <= ins_rd_perr & lkp_ins_ok_s3;
        acc_perr_s4 <= acc_rd_perr & lkp_acc_ok_s3;
      end
    end
  end

  always @(posedge clk) begin
    lkp_instr_s1 <= rx_lkp_instr;
    lkp_acct_s1  <= rx_lkp_acct;
    lkp_instr_s2 <= lkp_instr_s1;
    lkp_acct_s2  <= lkp_acct_s1;
    lkp_instr_s3 <= lkp_instr_s2;
    lkp_acct_s3  <= lkp_acct_s2;
    iss_index_s5 <= iss_index_s4;
    if (ins_rd_lkp) begin
      ins_word_s4  <= ins_rd_data;
      acc_word_s4  <= acc_rd_data;
      iss_index_s4 <= iss_index_s3;
    end
  end

  // LOOKUP RESULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_ins_entry <= {INS_W{1'b0}};
      tbl_ins_perr  <= 1'b0;
      tbl_acc_entry <= {ACC_W{1'b0}};
      tbl_acc_perr  <= 1'b0;
      tbl_iss_entry <= {ISS_W{1'b0}};
      tbl_iss_perr  <= 1'b0;
    end else if (iss_rd_lkp) begin
      tbl_ins_entry <= ins_word_s4;
      tbl_ins_perr  <= ins_perr_s4;
      tbl_acc_entry <= acc_word_s4;
      tbl_acc_perr  <= acc_perr_s4;
      tbl_iss_entry <= iss_rd_data;
      tbl_iss_perr  <= iss_rd_perr & iss_ok_s5;
    end
  end

  // REPORT LOOKUP RESULT
  // The range flag and index travel beside the bank's read, so the held result and its flag
  // always belong to one report.
  wire                   x_req;
  wire                   ins_xlkp_load;
  wire                   ins_xlkp_perr;
  reg                    x_req_in_range;
  reg  [OOT_INSTR_W-1:0] x_req_instr;
  reg                    x_in_range;
  reg  [OOT_INSTR_W-1:0] x_instr;
  reg                    x_shown;

  assign x_req = (GATE_X != 0) & oot_xlkp_valid;

  always @(posedge clk) begin
    if (x_req) begin
      x_req_in_range <= ({{(ID_FIELD_W - OOT_INSTR_W) {1'b0}}, oot_xlkp_instr} >> INSTR_AW) == 0;
      x_req_instr    <= oot_xlkp_instr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_in_range <= 1'b0;
      x_instr    <= {OOT_INSTR_W{1'b0}};
      x_shown    <= 1'b0;
    end else begin
      x_shown <= ins_xlkp_load;
      if (ins_xlkp_load) begin
        x_in_range <= x_req_in_range;
        x_instr    <= x_req_instr;
      end
    end
  end

  assign tbl_x_ins_perr = ins_xlkp_perr | ~x_in_range;

  // TABLE BANKS
  sptr_tbl_bank #(
      .AW(INSTR_AW),
      .W (INS_W)
  ) u_ins (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_wr  (ins_sweep_wr),
      .sweep_addr(sweep_addr[INSTR_AW-1:0]),
      .sw_enable (tbl_sweep_done),
      .lkp_rd    (lkp_valid_s1),
      .lkp_addr  (lkp_instr_s1[INSTR_AW-1:0]),
      .xlkp_req  (x_req),
      .xlkp_addr (oot_xlkp_instr[INSTR_AW-1:0]),
      .xlkp_load (ins_xlkp_load),
      .xlkp_data (tbl_x_ins_entry),
      .xlkp_perr (ins_xlkp_perr),
      .sw_req    (csr_ins_req),
      .sw_rdbk   (csr_ins_rdbk),
      .sw_addr   (csr_ins_index[INSTR_AW-1:0]),
      .sw_wdata  (csr_ins_wdata),
      .sw_inject (csr_ins_inject),
      .sw_done   (tbl_ins_done),
      .sw_rdata  (tbl_ins_rdata),
      .sw_rperr  (tbl_ins_rperr),
      .rd_data   (ins_rd_data),
      .rd_perr   (ins_rd_perr),
      .rd_lkp    (ins_rd_lkp),
      .rd_sw     (ins_rd_sw)
  );

  sptr_tbl_bank #(
      .AW(ACCT_AW),
      .W (ACC_W)
  ) u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_wr  (acc_sweep_wr),
      .sweep_addr(sweep_addr[ACCT_AW-1:0]),
      .sw_enable (tbl_sweep_done),
      .lkp_rd    (lkp_valid_s1),
      .lkp_addr  (lkp_acct_s1[ACCT_AW-1:0]),
      .xlkp_req  (1'b0),
      .xlkp_addr ({ACCT_AW{1'b0}}),
      // Report lookups read the instrument table only.
      /* verilator lint_off PINCONNECTEMPTY */
      .xlkp_load (),
      .xlkp_data (),
      .xlkp_perr (),
      /* verilator lint_on PINCONNECTEMPTY */
      .sw_req    (csr_acc_req),
      .sw_rdbk   (csr_acc_rdbk),
      .sw_addr   (csr_acc_index[ACCT_AW-1:0]),
      .sw_wdata  (csr_acc_wdata),
      .sw_inject (csr_acc_inject),
      .sw_done   (tbl_acc_done),
      .sw_rdata  (tbl_acc_rdata),
      .sw_rperr  (tbl_acc_rperr),
      .rd_data   (acc_rd_data),
      .rd_perr   (acc_rd_perr),
      .rd_lkp    (acc_rd_lkp),
      .rd_sw     (acc_rd_sw)
  );

  // The issuer is read three cycles after its lookup, so a command waits two cycles more to
  // keep every lookup made before the command's write handshake on the old entry.
  sptr_tbl_bank #(
      .AW      (ISSUER_AW),
      .W       (ISS_W),
      .SW_DELAY(2)
  ) u_iss (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_wr  (iss_sweep_wr),
      .sweep_addr(sweep_addr[ISSUER_AW-1:0]),
      .sw_enable (tbl_sweep_done),
      .lkp_rd    (ins_rd_lkp),
      .lkp_addr  (iss_index_s3[ISSUER_AW-1:0]),
      .xlkp_req  (1'b0),
      .xlkp_addr ({ISSUER_AW{1'b0}}),
      /* verilator lint_off PINCONNECTEMPTY */
      .xlkp_load (),
      .xlkp_data (),
      .xlkp_perr (),
      /* verilator lint_on PINCONNECTEMPTY */
      .sw_req    (csr_iss_req),
      .sw_rdbk   (csr_iss_rdbk),
      .sw_addr   (csr_iss_index[ISSUER_AW-1:0]),
      .sw_wdata  (csr_iss_wdata),
      .sw_inject (csr_iss_inject),
      .sw_done   (tbl_iss_done),
      .sw_rdata  (tbl_iss_rdata),
      .sw_rperr  (tbl_iss_rperr),
      .rd_data   (iss_rd_data),
      .rd_perr   (iss_rd_perr),
      .rd_lkp    (iss_rd_lkp),
      .rd_sw     (iss_rd_sw)
  );

  // PARITY EVENTS
  // Only the lowest table ID of one cycle is reported, as PARITY keeps only that one.
  wire ins_fail;
  wire acc_fail;
  wire iss_fail;
  wire x_fail;

  assign ins_fail = ins_rd_perr & ((ins_rd_lkp & lkp_ins_ok_s3) | ins_rd_sw);
  assign x_fail   = x_shown & ins_xlkp_perr & x_in_range;
  assign acc_fail = acc_rd_perr & ((acc_rd_lkp & lkp_acc_ok_s3) | acc_rd_sw);
  assign iss_fail = iss_rd_perr & ((iss_rd_lkp & iss_ok_s5) | iss_rd_sw);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_perr_valid <= 1'b0;
      tbl_perr_table <= {TBL_ID_W{1'b0}};
      tbl_perr_index <= {TBL_INDEX_W{1'b0}};
    end else begin
      tbl_perr_valid <= ins_fail | x_fail | acc_fail | iss_fail;
      if (ins_fail) begin
        tbl_perr_table <= TID_INSTR;
        tbl_perr_index <= ins_rd_lkp ? lkp_instr_s3 : csr_ins_index;
      end else if (x_fail) begin
        tbl_perr_table <= TID_INSTR;
        tbl_perr_index <= {{(TBL_INDEX_W - OOT_INSTR_W) {1'b0}}, x_instr};
      end else if (acc_fail) begin
        tbl_perr_table <= TID_ACCT;
        tbl_perr_index <= acc_rd_lkp ? lkp_acct_s3 : csr_acc_index;
      end else if (iss_fail) begin
        tbl_perr_table <= TID_ISSUER;
        tbl_perr_index <= iss_rd_lkp ? {{(TBL_INDEX_W - ISSUER_FIELD_W) {1'b0}}, iss_index_s5} :
            csr_iss_index;
      end
    end
  end

endmodule
