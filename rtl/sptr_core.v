// Shared core of both builds: the eight units, the Gate-X units and the reset synchronizer.
module sptr_core #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter GATE_X    = 0,
    // The handle count and the report port serve the Gate-X units only.
    /* verilator lint_off UNUSEDPARAM */
    parameter HANDLE_AW = 14
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_ord_tvalid,
    output wire        s_ord_tready,
    input  wire [63:0] s_ord_tdata,
    input  wire [ 7:0] s_ord_tkeep,
    input  wire        s_ord_tlast,

    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        s_exe_tvalid,
    output wire        s_exe_tready,
    input  wire [63:0] s_exe_tdata,
    input  wire [ 7:0] s_exe_tkeep,
    input  wire        s_exe_tlast,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire        m_pass_tvalid,
    input  wire        m_pass_tready,
    output wire [63:0] m_pass_tdata,
    output wire [ 7:0] m_pass_tkeep,
    output wire        m_pass_tlast,

    output wire         m_rej_tvalid,
    input  wire         m_rej_tready,
    output wire [255:0] m_rej_tdata,
    output wire [ 31:0] m_rej_tkeep,
    output wire         m_rej_tlast,

    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready
);

  // The include files describe every format, and the core uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  wire core_rst_n;

  sptr_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // SWEEP
  wire tbl_sweep_done;
  wire expo_sweep_done;
  wire chk_sweep_done;
  wire oot_sweep_done;
  wire core_ready;

  assign core_ready = tbl_sweep_done & expo_sweep_done & chk_sweep_done & oot_sweep_done;

  // RX OUTPUTS
  wire [      SEQ_W-1:0] rx_seq_last;
  wire                   rx_lkp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   rx_job_announce;  // read in Gate-X only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ ID_FIELD_W-1:0] rx_lkp_acct;
  wire [ ID_FIELD_W-1:0] rx_lkp_instr;
  wire                   rx_job_valid;
  wire [ ID_FIELD_W-1:0] rx_job_acct;
  wire [ ID_FIELD_W-1:0] rx_job_instr;
  wire                   rx_job_side;
  wire [      QTY_W-1:0] rx_job_qty;
  wire [    PRICE_W-1:0] rx_job_price;
  wire [     DATE_W-1:0] rx_job_settle;
  wire                   rx_desc_valid;
  wire [            5:0] rx_desc_ring;
  wire [            3:0] rx_desc_beats;
  wire [            1:0] rx_desc_verdict;
  wire                   rx_desc_job;
  wire [  INGRESS_W-1:0] rx_desc_ingress;
  wire [      SEQ_W-1:0] rx_desc_seq;
  wire [     CLID_W-1:0] rx_desc_clid;
  wire                   rx_due;
  wire [     BEAT_W-1:0] rx_ring_rd_data;

  // TX OUTPUTS
  wire                   tx_desc_pop;
  wire                   tx_ring_rd_en;
  wire [            5:0] tx_ring_rd_addr;
  wire                   tx_ring_release;
  wire [            3:0] tx_ring_release_beats;
  wire                   tx_cnt_valid;
  wire [            4:0] tx_cnt_code;

  // TABLE OUTPUTS
  wire [      INS_W-1:0] tbl_ins_entry;
  wire                   tbl_ins_perr;
  wire [      ACC_W-1:0] tbl_acc_entry;
  wire                   tbl_acc_perr;
  wire [      ISS_W-1:0] tbl_iss_entry;
  wire                   tbl_iss_perr;
  wire                   tbl_ins_done;
  wire [      INS_W-1:0] tbl_ins_rdata;
  wire                   tbl_ins_rperr;
  wire                   tbl_acc_done;
  wire [      ACC_W-1:0] tbl_acc_rdata;
  wire                   tbl_acc_rperr;
  wire                   tbl_iss_done;
  wire [      ISS_W-1:0] tbl_iss_rdata;
  wire                   tbl_iss_rperr;
  wire                   tbl_perr_valid;
  wire [   TBL_ID_W-1:0] tbl_perr_table;
  wire [TBL_INDEX_W-1:0] tbl_perr_index;
  // The report lookup result is read in Gate-X only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      INS_W-1:0] tbl_x_ins_entry;
  wire                   tbl_x_ins_perr;
  /* verilator lint_on UNUSEDSIGNAL */

  // CSR OUTPUTS
  wire                   csr_kill_global;
  wire [     DATE_W-1:0] csr_busdate;
  wire [     TICK_W-1:0] csr_tick;
  wire                   csr_seq_wr;
  wire [      SEQ_W-1:0] csr_seq_wdata;
  wire                   csr_ins_req;
  wire                   csr_ins_rdbk;
  wire [TBL_INDEX_W-1:0] csr_ins_index;
  wire [      INS_W-1:0] csr_ins_wdata;
  wire                   csr_ins_inject;
  wire                   csr_acc_req;
  wire                   csr_acc_rdbk;
  wire [TBL_INDEX_W-1:0] csr_acc_index;
  wire [      ACC_W-1:0] csr_acc_wdata;
  wire                   csr_acc_inject;
  wire                   csr_iss_req;
  wire                   csr_iss_rdbk;
  wire [TBL_INDEX_W-1:0] csr_iss_index;
  wire [      ISS_W-1:0] csr_iss_wdata;
  wire                   csr_iss_inject;
  wire                   csr_xacc_req;
  wire [      XOP_W-1:0] csr_xacc_op;
  wire [     XTGT_W-1:0] csr_xacc_target;
  wire [   HANDLE_W-1:0] csr_xacc_index;
  wire [   AMOUNT_W-1:0] csr_xacc_a;
  wire [   AMOUNT_W-1:0] csr_xacc_b;
  wire                   csr_xacc_inject;
  wire                   csr_inject_bkt;
  // The open-order command and free-list injection are read by the Gate-X units only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   csr_oot_req;
  wire                   csr_oot_rdbk;
  wire [TBL_INDEX_W-1:0] csr_oot_index;
  wire [      OOT_W-1:0] csr_oot_wdata;
  wire                   csr_oot_inject;
  wire                   csr_inject_free;
  /* verilator lint_on UNUSEDSIGNAL */


  // DATE OUTPUTS
  wire                   date_valid;
  wire                   date_settle_ok;
  wire                   date_bus_ok;
  wire                   date_table_ok;
  wire                   date_before_dated;
  wire                   date_before_first;
  wire                   date_early;
  wire                   date_late;
  wire                   date_weekend;
  wire                   date_matured;
  wire [     DATE_W-1:0] date_start;
  wire [     DATE_W-1:0] date_settle;
  wire [   DAYNUM_W-1:0] date_act_days;
  wire [            8:0] date_period_days;

  // ACCRUAL OUTPUTS
  wire                   accr_valid;
  wire [   AMOUNT_W-1:0] accr_principal;
  wire [   AMOUNT_W-1:0] accr_accrued;
  wire [   AMOUNT_W-1:0] accr_notional;

  // EXPOSURE OUTPUTS
  wire                   expo_acct_ok;
  wire                   expo_iss_ok;
  wire                   expo_perr;
  wire                   expo_xacc_done;
  wire [   AMOUNT_W-1:0] expo_xacc_ra;
  wire [   AMOUNT_W-1:0] expo_xacc_rb;
  wire                   expo_xacc_perr;
  wire                   expo_perr_valid;
  wire [   TBL_ID_W-1:0] expo_perr_table;
  wire [TBL_INDEX_W-1:0] expo_perr_index;
  // The order take, commit and handle return are read by the open-order unit only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   expo_ord_take;
  wire                   expo_ord_commit;
  wire                   expo_rpt_free;
  wire [   HANDLE_W-1:0] expo_rpt_free_handle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   expo_rpt_cnt_valid;
  wire [     XOUT_W-1:0] expo_rpt_cnt_code;

  // CHECK OUTPUTS
  wire                   chk_inject_used;
  wire                   chk_other_ok;
  wire                   chk_price_ok;
  wire                   chk_dec_valid;
  wire                   chk_dec_pass;
  wire [            4:0] chk_dec_reason;
  wire [   AMOUNT_W-1:0] chk_dec_principal;
  wire [   AMOUNT_W-1:0] chk_dec_accrued;
  wire [   HANDLE_W-1:0] chk_dec_handle;
  wire                   chk_perr_valid;
  wire [   TBL_ID_W-1:0] chk_perr_table;
  wire [TBL_INDEX_W-1:0] chk_perr_index;

  // GATE-X UNIT OUTPUTS
  // The Gate build ties these off.
  localparam XCOUNT_W = 15;  // XSTATUS and XLOST fields
  wire                      oot_hdl_valid;
  wire                      oot_hdl_perr;
  wire [      HANDLE_W-1:0] oot_hdl_head;
  wire                      oot_xlkp_valid;
  wire [   OOT_INSTR_W-1:0] oot_xlkp_instr;
  wire                      sched_rpt_valid;
  wire [      HANDLE_W-1:0] sched_rpt_handle;
  wire [    OOT_ACCT_W-1:0] sched_rpt_acct;
  wire                      sched_rpt_side;
  wire [ISSUER_FIELD_W-1:0] sched_rpt_issuer;
  wire [        XOUT_W-1:0] sched_rpt_outcome;
  wire                      sched_rpt_close;
  wire                      sched_xacc_go;
  wire                      oot_cmd_done;
  wire [         OOT_W-1:0] oot_cmd_rdata;
  wire                      oot_cmd_rperr;
  wire                      oot_inject_free_used;
  wire                      oot_cnt_valid;
  wire [        XOUT_W-1:0] oot_cnt_code;
  wire [      XCOUNT_W-1:0] oot_free_count;
  wire [      XCOUNT_W-1:0] oot_lost_count;
  wire                      oot_overflow;
  wire                      oot_perr_valid;
  wire [      TBL_ID_W-1:0] oot_perr_table;
  wire [   TBL_INDEX_W-1:0] oot_perr_index;

  // JOB BUS
  // The Gate issues order jobs only. In Gate-X the scheduler merges report jobs into the
  // same bus, and every j0 consumer of the pricing pipeline takes it.
  wire                      job_valid;
  wire [    JOB_KIND_W-1:0] job_kind;
  wire [         QTY_W-1:0] job_qty;
  wire [       PRICE_W-1:0] job_price;
  wire [        DATE_W-1:0] job_settle;
  wire [         INS_W-1:0] job_ins_entry;
  wire                      job_ins_perr;

  // INSTRUMENT FIELDS
  wire [        DATE_W-1:0] ins_mat;
  wire [        DATE_W-1:0] ins_dated;
  wire [        DATE_W-1:0] ins_first;
  wire [        FREQ_W-1:0] ins_freq;
  wire                      ins_eom;
  wire [      COUPON_W-1:0] ins_coupon;
  wire [        CONV_W-1:0] ins_conv;
  wire [ISSUER_FIELD_W-1:0] ins_issuer;
  wire [      AMOUNT_W-1:0] acc_buy_limit;
  wire [      AMOUNT_W-1:0] acc_sell_limit;
  wire [      AMOUNT_W-1:0] iss_limit;

  assign ins_mat        = job_ins_entry[INS_MAT_LSB+:DATE_W];
  assign ins_dated      = job_ins_entry[INS_DATED_LSB+:DATE_W];
  assign ins_first      = job_ins_entry[INS_FIRST_LSB+:DATE_W];
  assign ins_freq       = job_ins_entry[INS_FREQ_LSB+:FREQ_W];
  assign ins_eom        = job_ins_entry[INS_EOM];
  assign ins_coupon     = job_ins_entry[INS_COUPON_LSB+:COUPON_W];
  assign ins_conv       = job_ins_entry[INS_CONV_LSB+:CONV_W];
  assign ins_issuer     = job_ins_entry[INS_ISSUER_LSB+:ISSUER_FIELD_W];
  assign acc_buy_limit  = tbl_acc_entry[ACC_BUYLIM_LSB+:AMOUNT_W];
  assign acc_sell_limit = tbl_acc_entry[ACC_SELLLIM_LSB+:AMOUNT_W];
  assign iss_limit      = tbl_iss_entry[ISS_LIMIT_LSB+:AMOUNT_W];

  // FRAME INPUT
  sptr_rx u_rx (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .s_ord_tvalid         (s_ord_tvalid),
      .s_ord_tready         (s_ord_tready),
      .s_ord_tdata          (s_ord_tdata),
      .s_ord_tkeep          (s_ord_tkeep),
      .s_ord_tlast          (s_ord_tlast),
      .core_ready           (core_ready),
      .csr_seq_wr           (csr_seq_wr),
      .csr_seq_wdata        (csr_seq_wdata),
      .rx_seq_last          (rx_seq_last),
      .rx_lkp_valid         (rx_lkp_valid),
      .rx_lkp_acct          (rx_lkp_acct),
      .rx_lkp_instr         (rx_lkp_instr),
      .rx_job_announce      (rx_job_announce),
      .rx_job_valid         (rx_job_valid),
      .rx_job_acct          (rx_job_acct),
      .rx_job_instr         (rx_job_instr),
      .rx_job_side          (rx_job_side),
      .rx_job_qty           (rx_job_qty),
      .rx_job_price         (rx_job_price),
      .rx_job_settle        (rx_job_settle),
      .rx_desc_valid        (rx_desc_valid),
      .rx_desc_ring         (rx_desc_ring),
      .rx_desc_beats        (rx_desc_beats),
      .rx_desc_verdict      (rx_desc_verdict),
      .rx_desc_job          (rx_desc_job),
      .rx_desc_ingress      (rx_desc_ingress),
      .rx_desc_seq          (rx_desc_seq),
      .rx_desc_clid         (rx_desc_clid),
      .tx_desc_pop          (tx_desc_pop),
      .rx_due               (rx_due),
      .tx_ring_rd_en        (tx_ring_rd_en),
      .tx_ring_rd_addr      (tx_ring_rd_addr),
      .rx_ring_rd_data      (rx_ring_rd_data),
      .tx_ring_release      (tx_ring_release),
      .tx_ring_release_beats(tx_ring_release_beats)
  );

  // TABLES
  sptr_tbl #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X)
  ) u_tbl (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .tbl_sweep_done (tbl_sweep_done),
      .rx_lkp_valid   (rx_lkp_valid),
      .rx_lkp_acct    (rx_lkp_acct),
      .rx_lkp_instr   (rx_lkp_instr),
      .tbl_ins_entry  (tbl_ins_entry),
      .tbl_ins_perr   (tbl_ins_perr),
      .tbl_acc_entry  (tbl_acc_entry),
      .tbl_acc_perr   (tbl_acc_perr),
      .tbl_iss_entry  (tbl_iss_entry),
      .tbl_iss_perr   (tbl_iss_perr),
      .oot_xlkp_valid (oot_xlkp_valid),
      .oot_xlkp_instr (oot_xlkp_instr),
      .tbl_x_ins_entry(tbl_x_ins_entry),
      .tbl_x_ins_perr (tbl_x_ins_perr),
      .csr_ins_req    (csr_ins_req),
      .csr_ins_rdbk   (csr_ins_rdbk),
      .csr_ins_index  (csr_ins_index),
      .csr_ins_wdata  (csr_ins_wdata),
      .csr_ins_inject (csr_ins_inject),
      .tbl_ins_done   (tbl_ins_done),
      .tbl_ins_rdata  (tbl_ins_rdata),
      .tbl_ins_rperr  (tbl_ins_rperr),
      .csr_acc_req    (csr_acc_req),
      .csr_acc_rdbk   (csr_acc_rdbk),
      .csr_acc_index  (csr_acc_index),
      .csr_acc_wdata  (csr_acc_wdata),
      .csr_acc_inject (csr_acc_inject),
      .tbl_acc_done   (tbl_acc_done),
      .tbl_acc_rdata  (tbl_acc_rdata),
      .tbl_acc_rperr  (tbl_acc_rperr),
      .csr_iss_req    (csr_iss_req),
      .csr_iss_rdbk   (csr_iss_rdbk),
      .csr_iss_index  (csr_iss_index),
      .csr_iss_wdata  (csr_iss_wdata),
      .csr_iss_inject (csr_iss_inject),
      .tbl_iss_done   (tbl_iss_done),
      .tbl_iss_rdata  (tbl_iss_rdata),
      .tbl_iss_rperr  (tbl_iss_rperr),
      .tbl_perr_valid (tbl_perr_valid),
      .tbl_perr_table (tbl_perr_table),
      .tbl_perr_index (tbl_perr_index)
  );

  // CALENDAR
  sptr_date u_date (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .rx_job_valid     (job_valid),
      .rx_job_settle    (job_settle),
      .csr_busdate      (csr_busdate),
      .ins_mat          (ins_mat),
      .ins_dated        (ins_dated),
      .ins_first        (ins_first),
      .ins_freq         (ins_freq),
      .ins_eom          (ins_eom),
      .date_valid       (date_valid),
      .date_settle_ok   (date_settle_ok),
      .date_bus_ok      (date_bus_ok),
      .date_table_ok    (date_table_ok),
      .date_before_dated(date_before_dated),
      .date_before_first(date_before_first),
      .date_early       (date_early),
      .date_late        (date_late),
      .date_weekend     (date_weekend),
      .date_matured     (date_matured),
      // The day number, weekday and coupon dates serve the unit testbench and the checker.
      /* verilator lint_off PINCONNECTEMPTY */
      .date_settle_dn   (),
      .date_settle_wd   (),
      .date_prev        (),
      .date_next        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .date_start       (date_start),
      .date_settle      (date_settle),
      .date_act_days    (date_act_days),
      .date_period_days (date_period_days)
  );

  // ACCRUAL
  sptr_accr u_accr (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .rx_job_valid    (job_valid),
      .rx_job_qty      (job_qty),
      .rx_job_price    (job_price),
      .ins_coupon      (ins_coupon),
      .ins_conv        (ins_conv),
      .ins_freq        (ins_freq),
      .date_valid      (date_valid),
      .date_start      (date_start),
      .date_settle     (date_settle),
      .date_act_days   (date_act_days),
      .date_period_days(date_period_days),
      .accr_valid      (accr_valid),
      .accr_principal  (accr_principal),
      .accr_accrued    (accr_accrued),
      .accr_notional   (accr_notional)
  );

  // EXPOSURE
  sptr_expo #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X),
      .HANDLE_AW(HANDLE_AW)
  ) u_expo (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .expo_sweep_done     (expo_sweep_done),
      .rx_job_valid        (rx_job_valid),
      .rx_job_acct         (rx_job_acct),
      .rx_job_instr        (rx_job_instr),
      .rx_job_side         (rx_job_side),
      .ins_issuer          (ins_issuer),
      .acc_buy_limit       (acc_buy_limit),
      .acc_sell_limit      (acc_sell_limit),
      .iss_limit           (iss_limit),
      .accr_valid          (accr_valid),
      .accr_notional       (accr_notional),
      .chk_other_ok        (chk_other_ok),
      .expo_acct_ok        (expo_acct_ok),
      .expo_iss_ok         (expo_iss_ok),
      .expo_perr           (expo_perr),
      .csr_xacc_req        (csr_xacc_req),
      .csr_xacc_op         (csr_xacc_op),
      .csr_xacc_target     (csr_xacc_target),
      .csr_xacc_index      (csr_xacc_index),
      .sched_rpt_valid     (sched_rpt_valid),
      .sched_rpt_handle    (sched_rpt_handle),
      .sched_rpt_acct      (sched_rpt_acct),
      .sched_rpt_side      (sched_rpt_side),
      .sched_rpt_issuer    (sched_rpt_issuer),
      .sched_rpt_outcome   (sched_rpt_outcome),
      .sched_rpt_close     (sched_rpt_close),
      .chk_price_ok        (chk_price_ok),
      .sched_xacc_go       (sched_xacc_go),
      .oot_hdl_valid       (oot_hdl_valid),
      .oot_hdl_perr        (oot_hdl_perr),
      .oot_hdl_head        (oot_hdl_head),
      .expo_ord_take       (expo_ord_take),
      .expo_ord_commit     (expo_ord_commit),
      .expo_rpt_cnt_valid  (expo_rpt_cnt_valid),
      .expo_rpt_cnt_code   (expo_rpt_cnt_code),
      .expo_rpt_free       (expo_rpt_free),
      .expo_rpt_free_handle(expo_rpt_free_handle),
      .csr_xacc_a          (csr_xacc_a),
      .csr_xacc_b          (csr_xacc_b),
      .csr_xacc_inject     (csr_xacc_inject),
      .expo_xacc_done      (expo_xacc_done),
      .expo_xacc_ra        (expo_xacc_ra),
      .expo_xacc_rb        (expo_xacc_rb),
      .expo_xacc_perr      (expo_xacc_perr),
      .expo_perr_valid     (expo_perr_valid),
      .expo_perr_table     (expo_perr_table),
      .expo_perr_index     (expo_perr_index)
  );

  // DECISION
  sptr_chk #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X)
  ) u_chk (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .chk_sweep_done   (chk_sweep_done),
      .rx_job_valid     (job_valid),
      .sched_job_kind   (job_kind),
      .rx_job_acct      (rx_job_acct),
      .rx_job_instr     (rx_job_instr),
      .rx_job_qty       (job_qty),
      .rx_job_price     (job_price),
      .tbl_ins_entry    (job_ins_entry),
      .tbl_ins_perr     (job_ins_perr),
      .tbl_acc_entry    (tbl_acc_entry),
      .tbl_acc_perr     (tbl_acc_perr),
      .tbl_iss_entry    (tbl_iss_entry),
      .tbl_iss_perr     (tbl_iss_perr),
      .csr_kill_global  (csr_kill_global),
      .csr_tick         (csr_tick),
      .csr_inject_bkt   (csr_inject_bkt),
      .chk_inject_used  (chk_inject_used),
      .date_valid       (date_valid),
      .date_settle_ok   (date_settle_ok),
      .date_bus_ok      (date_bus_ok),
      .date_table_ok    (date_table_ok),
      .date_before_dated(date_before_dated),
      .date_before_first(date_before_first),
      .date_early       (date_early),
      .date_late        (date_late),
      .date_weekend     (date_weekend),
      .date_matured     (date_matured),
      .accr_valid       (accr_valid),
      .accr_principal   (accr_principal),
      .accr_accrued     (accr_accrued),
      .accr_notional    (accr_notional),
      .chk_other_ok     (chk_other_ok),
      .chk_price_ok     (chk_price_ok),
      .expo_acct_ok     (expo_acct_ok),
      .expo_iss_ok      (expo_iss_ok),
      .expo_perr        (expo_perr),
      .oot_hdl_valid    (oot_hdl_valid),
      .oot_hdl_perr     (oot_hdl_perr),
      .oot_hdl_head     (oot_hdl_head),
      .chk_dec_valid    (chk_dec_valid),
      .chk_dec_pass     (chk_dec_pass),
      .chk_dec_reason   (chk_dec_reason),
      .chk_dec_principal(chk_dec_principal),
      .chk_dec_accrued  (chk_dec_accrued),
      .chk_dec_handle   (chk_dec_handle),
      .chk_perr_valid   (chk_perr_valid),
      .chk_perr_table   (chk_perr_table),
      .chk_perr_index   (chk_perr_index)
  );

  // FRAME OUTPUT
  sptr_tx #(
      .GATE_X(GATE_X)
  ) u_tx (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .m_pass_tvalid        (m_pass_tvalid),
      .m_pass_tready        (m_pass_tready),
      .m_pass_tdata         (m_pass_tdata),
      .m_pass_tkeep         (m_pass_tkeep),
      .m_pass_tlast         (m_pass_tlast),
      .m_rej_tvalid         (m_rej_tvalid),
      .m_rej_tready         (m_rej_tready),
      .m_rej_tdata          (m_rej_tdata),
      .m_rej_tkeep          (m_rej_tkeep),
      .m_rej_tlast          (m_rej_tlast),
      .rx_desc_valid        (rx_desc_valid),
      .rx_desc_ring         (rx_desc_ring),
      .rx_desc_beats        (rx_desc_beats),
      .rx_desc_verdict      (rx_desc_verdict),
      .rx_desc_job          (rx_desc_job),
      .rx_desc_ingress      (rx_desc_ingress),
      .rx_desc_seq          (rx_desc_seq),
      .rx_desc_clid         (rx_desc_clid),
      .tx_desc_pop          (tx_desc_pop),
      .rx_due               (rx_due),
      .tx_ring_rd_en        (tx_ring_rd_en),
      .tx_ring_rd_addr      (tx_ring_rd_addr),
      .rx_ring_rd_data      (rx_ring_rd_data),
      .tx_ring_release      (tx_ring_release),
      .tx_ring_release_beats(tx_ring_release_beats),
      .chk_dec_valid        (chk_dec_valid),
      .chk_dec_pass         (chk_dec_pass),
      .chk_dec_reason       (chk_dec_reason),
      .chk_dec_principal    (chk_dec_principal),
      .chk_dec_accrued      (chk_dec_accrued),
      .chk_dec_handle       (chk_dec_handle),
      .tx_cnt_valid         (tx_cnt_valid),
      .tx_cnt_code          (tx_cnt_code)
  );

  // REGISTERS
  sptr_csr #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X),
      .HANDLE_AW(HANDLE_AW)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .core_ready          (core_ready),
      .csr_kill_global     (csr_kill_global),
      .csr_busdate         (csr_busdate),
      .csr_tick            (csr_tick),
      .csr_seq_wr          (csr_seq_wr),
      .csr_seq_wdata       (csr_seq_wdata),
      .rx_seq_last         (rx_seq_last),
      .csr_ins_req         (csr_ins_req),
      .csr_ins_rdbk        (csr_ins_rdbk),
      .csr_ins_index       (csr_ins_index),
      .csr_ins_wdata       (csr_ins_wdata),
      .csr_ins_inject      (csr_ins_inject),
      .tbl_ins_done        (tbl_ins_done),
      .tbl_ins_rdata       (tbl_ins_rdata),
      .tbl_ins_rperr       (tbl_ins_rperr),
      .csr_acc_req         (csr_acc_req),
      .csr_acc_rdbk        (csr_acc_rdbk),
      .csr_acc_index       (csr_acc_index),
      .csr_acc_wdata       (csr_acc_wdata),
      .csr_acc_inject      (csr_acc_inject),
      .tbl_acc_done        (tbl_acc_done),
      .tbl_acc_rdata       (tbl_acc_rdata),
      .tbl_acc_rperr       (tbl_acc_rperr),
      .csr_iss_req         (csr_iss_req),
      .csr_iss_rdbk        (csr_iss_rdbk),
      .csr_iss_index       (csr_iss_index),
      .csr_iss_wdata       (csr_iss_wdata),
      .csr_iss_inject      (csr_iss_inject),
      .tbl_iss_done        (tbl_iss_done),
      .tbl_iss_rdata       (tbl_iss_rdata),
      .tbl_iss_rperr       (tbl_iss_rperr),
      .csr_oot_req         (csr_oot_req),
      .csr_oot_rdbk        (csr_oot_rdbk),
      .csr_oot_index       (csr_oot_index),
      .csr_oot_wdata       (csr_oot_wdata),
      .csr_oot_inject      (csr_oot_inject),
      .oot_cmd_done        (oot_cmd_done),
      .oot_cmd_rdata       (oot_cmd_rdata),
      .oot_cmd_rperr       (oot_cmd_rperr),
      .csr_xacc_req        (csr_xacc_req),
      .csr_xacc_op         (csr_xacc_op),
      .csr_xacc_target     (csr_xacc_target),
      .csr_xacc_index      (csr_xacc_index),
      .csr_xacc_a          (csr_xacc_a),
      .csr_xacc_b          (csr_xacc_b),
      .csr_xacc_inject     (csr_xacc_inject),
      .expo_xacc_done      (expo_xacc_done),
      .expo_xacc_ra        (expo_xacc_ra),
      .expo_xacc_rb        (expo_xacc_rb),
      .expo_xacc_perr      (expo_xacc_perr),
      .csr_inject_bkt      (csr_inject_bkt),
      .chk_inject_used     (chk_inject_used),
      .csr_inject_free     (csr_inject_free),
      .oot_inject_free_used(oot_inject_free_used),
      .tbl_perr_valid      (tbl_perr_valid),
      .tbl_perr_table      (tbl_perr_table),
      .tbl_perr_index      (tbl_perr_index),
      .expo_perr_valid     (expo_perr_valid),
      .expo_perr_table     (expo_perr_table),
      .expo_perr_index     (expo_perr_index),
      .chk_perr_valid      (chk_perr_valid),
      .chk_perr_table      (chk_perr_table),
      .chk_perr_index      (chk_perr_index),
      .oot_perr_valid      (oot_perr_valid),
      .oot_perr_table      (oot_perr_table),
      .oot_perr_index      (oot_perr_index),
      .oot_free_count      (oot_free_count),
      .oot_lost_count      (oot_lost_count),
      .oot_overflow        (oot_overflow),
      .tx_cnt_valid        (tx_cnt_valid),
      .tx_cnt_code         (tx_cnt_code),
      .oot_cnt_valid       (oot_cnt_valid),
      .oot_cnt_code        (oot_cnt_code),
      .expo_rpt_cnt_valid  (expo_rpt_cnt_valid),
      .expo_rpt_cnt_code   (expo_rpt_cnt_code)
  );

  // GATE-X UNITS
  generate
    if (GATE_X != 0) begin : g_gate_x
      wire                      xrx_rpt_valid;
      wire [         XRV_W-1:0] xrx_rpt_verdict;
      wire [    RPT_KIND_W-1:0] xrx_rpt_kind;
      wire [HANDLE_FIELD_W-1:0] xrx_rpt_handle;
      wire [         QTY_W-1:0] xrx_rpt_qty;
      wire [       PRICE_W-1:0] xrx_rpt_price;
      wire                      oot_rpt_valid;
      wire [      HANDLE_W-1:0] oot_rpt_handle;
      wire [    OOT_ACCT_W-1:0] oot_rpt_acct;
      wire                      oot_rpt_side;
      wire [ISSUER_FIELD_W-1:0] oot_rpt_issuer;
      wire [        XOUT_W-1:0] oot_rpt_outcome;
      wire                      oot_rpt_close;
      wire [         QTY_W-1:0] oot_rpt_qty_a;
      wire [       PRICE_W-1:0] oot_rpt_price_a;
      wire [         QTY_W-1:0] oot_rpt_qty_b;
      wire [       PRICE_W-1:0] oot_rpt_price_b;
      wire [        DATE_W-1:0] oot_rpt_settle;
      wire [         INS_W-1:0] oot_rpt_ins_entry;
      wire                      oot_rpt_ins_perr;


      // REPORT INPUT
      sptr_xrx u_xrx (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .s_exe_tvalid   (s_exe_tvalid),
          .s_exe_tready   (s_exe_tready),
          .s_exe_tdata    (s_exe_tdata),
          .s_exe_tkeep    (s_exe_tkeep),
          .s_exe_tlast    (s_exe_tlast),
          .core_ready     (core_ready),
          .xrx_rpt_valid  (xrx_rpt_valid),
          .xrx_rpt_verdict(xrx_rpt_verdict),
          .xrx_rpt_kind   (xrx_rpt_kind),
          .xrx_rpt_handle (xrx_rpt_handle),
          .xrx_rpt_qty    (xrx_rpt_qty),
          .xrx_rpt_price  (xrx_rpt_price)
      );

      // OPEN ORDERS AND FREE HANDLES
      sptr_oot #(
          .HANDLE_AW(HANDLE_AW)
      ) u_oot (
          .clk                 (clk),
          .rst_n               (core_rst_n),
          .oot_sweep_done      (oot_sweep_done),
          .xrx_rpt_valid       (xrx_rpt_valid),
          .xrx_rpt_verdict     (xrx_rpt_verdict),
          .xrx_rpt_kind        (xrx_rpt_kind),
          .xrx_rpt_handle      (xrx_rpt_handle),
          .xrx_rpt_qty         (xrx_rpt_qty),
          .xrx_rpt_price       (xrx_rpt_price),
          .rx_job_valid        (rx_job_valid),
          .rx_job_acct         (rx_job_acct),
          .rx_job_instr        (rx_job_instr),
          .rx_job_side         (rx_job_side),
          .rx_job_qty          (rx_job_qty),
          .rx_job_price        (rx_job_price),
          .rx_job_settle       (rx_job_settle),
          .ins_issuer          (ins_issuer),
          .expo_ord_take       (expo_ord_take),
          .expo_ord_commit     (expo_ord_commit),
          .oot_hdl_valid       (oot_hdl_valid),
          .oot_hdl_perr        (oot_hdl_perr),
          .oot_hdl_head        (oot_hdl_head),
          .oot_xlkp_valid      (oot_xlkp_valid),
          .oot_xlkp_instr      (oot_xlkp_instr),
          .tbl_x_ins_entry     (tbl_x_ins_entry),
          .tbl_x_ins_perr      (tbl_x_ins_perr),
          .oot_rpt_valid       (oot_rpt_valid),
          .oot_rpt_handle      (oot_rpt_handle),
          .oot_rpt_acct        (oot_rpt_acct),
          .oot_rpt_side        (oot_rpt_side),
          .oot_rpt_issuer      (oot_rpt_issuer),
          .oot_rpt_outcome     (oot_rpt_outcome),
          .oot_rpt_close       (oot_rpt_close),
          .oot_rpt_qty_a       (oot_rpt_qty_a),
          .oot_rpt_price_a     (oot_rpt_price_a),
          .oot_rpt_qty_b       (oot_rpt_qty_b),
          .oot_rpt_price_b     (oot_rpt_price_b),
          .oot_rpt_settle      (oot_rpt_settle),
          .oot_rpt_ins_entry   (oot_rpt_ins_entry),
          .oot_rpt_ins_perr    (oot_rpt_ins_perr),
          .expo_rpt_free       (expo_rpt_free),
          .expo_rpt_free_handle(expo_rpt_free_handle),
          .csr_oot_req         (csr_oot_req),
          .csr_oot_rdbk        (csr_oot_rdbk),
          .csr_oot_index       (csr_oot_index),
          .csr_oot_wdata       (csr_oot_wdata),
          .csr_oot_inject      (csr_oot_inject),
          .oot_cmd_done        (oot_cmd_done),
          .oot_cmd_rdata       (oot_cmd_rdata),
          .oot_cmd_rperr       (oot_cmd_rperr),
          .csr_inject_free     (csr_inject_free),
          .oot_inject_free_used(oot_inject_free_used),
          .oot_cnt_valid       (oot_cnt_valid),
          .oot_cnt_code        (oot_cnt_code),
          .oot_free_count      (oot_free_count),
          .oot_lost_count      (oot_lost_count),
          .oot_overflow        (oot_overflow),
          .oot_perr_valid      (oot_perr_valid),
          .oot_perr_table      (oot_perr_table),
          .oot_perr_index      (oot_perr_index)
      );

      // JOB SCHEDULER
      sptr_scheduler u_sched (
          .clk              (clk),
          .rst_n            (core_rst_n),
          .core_ready       (core_ready),
          .rx_job_announce  (rx_job_announce),
          .rx_job_valid     (rx_job_valid),
          .rx_job_qty       (rx_job_qty),
          .rx_job_price     (rx_job_price),
          .rx_job_settle    (rx_job_settle),
          .tbl_ins_entry    (tbl_ins_entry),
          .tbl_ins_perr     (tbl_ins_perr),
          .oot_rpt_valid    (oot_rpt_valid),
          .oot_rpt_handle   (oot_rpt_handle),
          .oot_rpt_acct     (oot_rpt_acct),
          .oot_rpt_side     (oot_rpt_side),
          .oot_rpt_issuer   (oot_rpt_issuer),
          .oot_rpt_outcome  (oot_rpt_outcome),
          .oot_rpt_close    (oot_rpt_close),
          .oot_rpt_qty_a    (oot_rpt_qty_a),
          .oot_rpt_price_a  (oot_rpt_price_a),
          .oot_rpt_qty_b    (oot_rpt_qty_b),
          .oot_rpt_price_b  (oot_rpt_price_b),
          .oot_rpt_settle   (oot_rpt_settle),
          .oot_rpt_ins_entry(oot_rpt_ins_entry),
          .oot_rpt_ins_perr (oot_rpt_ins_perr),
          .csr_xacc_req     (csr_xacc_req),
          .expo_xacc_done   (expo_xacc_done),
          .sched_job_valid  (job_valid),
          .sched_job_kind   (job_kind),
          .sched_job_qty    (job_qty),
          .sched_job_price  (job_price),
          .sched_job_settle (job_settle),
          .sched_ins_entry  (job_ins_entry),
          .sched_ins_perr   (job_ins_perr),
          .sched_rpt_valid  (sched_rpt_valid),
          .sched_rpt_handle (sched_rpt_handle),
          .sched_rpt_acct   (sched_rpt_acct),
          .sched_rpt_side   (sched_rpt_side),
          .sched_rpt_issuer (sched_rpt_issuer),
          .sched_rpt_outcome(sched_rpt_outcome),
          .sched_rpt_close  (sched_rpt_close),
          .sched_xacc_go    (sched_xacc_go),
          // The queue level is observed by the scheduler's checker.
          /* verilator lint_off PINCONNECTEMPTY */
          .sched_queue_level()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end else begin : g_gate
      assign s_exe_tready         = 1'b0;
      assign oot_sweep_done       = 1'b1;
      assign oot_hdl_valid        = 1'b1;
      assign oot_hdl_perr         = 1'b0;
      assign oot_hdl_head         = {HANDLE_W{1'b0}};
      assign oot_xlkp_valid       = 1'b0;
      assign oot_xlkp_instr       = {OOT_INSTR_W{1'b0}};
      assign sched_rpt_valid      = 1'b0;
      assign sched_rpt_handle     = {HANDLE_W{1'b0}};
      assign sched_rpt_acct       = {OOT_ACCT_W{1'b0}};
      assign sched_rpt_side       = 1'b0;
      assign sched_rpt_issuer     = {ISSUER_FIELD_W{1'b0}};
      assign sched_rpt_outcome    = {XOUT_W{1'b0}};
      assign sched_rpt_close      = 1'b0;
      assign sched_xacc_go        = 1'b0;
      assign oot_cmd_done         = 1'b0;
      assign oot_cmd_rdata        = {OOT_W{1'b0}};
      assign oot_cmd_rperr        = 1'b0;
      assign oot_inject_free_used = 1'b0;
      assign oot_cnt_valid        = 1'b0;
      assign oot_cnt_code         = {XOUT_W{1'b0}};
      assign oot_free_count       = {XCOUNT_W{1'b0}};
      assign oot_lost_count       = {XCOUNT_W{1'b0}};
      assign oot_overflow         = 1'b0;
      assign oot_perr_valid       = 1'b0;
      assign oot_perr_table       = {TBL_ID_W{1'b0}};
      assign oot_perr_index       = {TBL_INDEX_W{1'b0}};
      assign job_valid            = rx_job_valid;
      assign job_kind             = JOB_ORDER;
      assign job_qty              = rx_job_qty;
      assign job_price            = rx_job_price;
      assign job_settle           = rx_job_settle;
      assign job_ins_entry        = tbl_ins_entry;
      assign job_ins_perr         = tbl_ins_perr;
    end
  endgenerate

endmodule
