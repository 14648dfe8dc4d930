// Formal harness of the register block driving the tables at reduced sizes.
module sptr_csr_tbl_formal (
    input logic        clk,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_rready,
    input logic [31:0] rx_seq_last,
    input logic        rx_lkp_valid,
    input logic [15:0] rx_lkp_acct,
    input logic [15:0] rx_lkp_instr,
    input logic        expo_xacc_done,
    input logic [63:0] expo_xacc_ra,
    input logic [63:0] expo_xacc_rb,
    input logic        expo_xacc_perr,
    input logic        chk_inject_used,
    input logic        expo_perr_valid,
    input logic [ 3:0] expo_perr_table,
    input logic [15:0] expo_perr_index,
    input logic        chk_perr_valid,
    input logic [ 3:0] chk_perr_table,
    input logic [15:0] chk_perr_index,
    input logic        tx_cnt_valid,
    input logic [ 4:0] tx_cnt_code
);

  `include "sptr_tbl.vh"

  localparam INSTR_AW = 2;
  localparam ACCT_AW = 3;
  localparam ISSUER_AW = 2;
  localparam COMMIT_BOUND = 4;  // request to done, sweep ended, lookups at most every other cycle
  localparam ISS_BOUND = 6;  // the issuer request waits two cycles more

  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNITS
  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_arready;
  logic [           31:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   csr_kill_global;
  logic [           31:0] csr_busdate;
  logic [           47:0] csr_tick;
  logic                   csr_seq_wr;
  logic [           31:0] csr_seq_wdata;
  logic                   tbl_sweep_done;
  logic [      INS_W-1:0] tbl_ins_entry;
  logic                   tbl_ins_perr;
  logic [      ACC_W-1:0] tbl_acc_entry;
  logic                   tbl_acc_perr;
  logic [      ISS_W-1:0] tbl_iss_entry;
  logic                   tbl_iss_perr;
  logic                   csr_ins_req;
  logic                   csr_ins_rdbk;
  logic [           15:0] csr_ins_index;
  logic [      INS_W-1:0] csr_ins_wdata;
  logic                   csr_ins_inject;
  logic                   tbl_ins_done;
  logic [      INS_W-1:0] tbl_ins_rdata;
  logic                   tbl_ins_rperr;
  logic                   csr_acc_req;
  logic                   csr_acc_rdbk;
  logic [           15:0] csr_acc_index;
  logic [      ACC_W-1:0] csr_acc_wdata;
  logic                   csr_acc_inject;
  logic                   tbl_acc_done;
  logic [      ACC_W-1:0] tbl_acc_rdata;
  logic                   tbl_acc_rperr;
  logic                   csr_iss_req;
  logic                   csr_iss_rdbk;
  logic [           15:0] csr_iss_index;
  logic [      ISS_W-1:0] csr_iss_wdata;
  logic                   csr_iss_inject;
  logic                   tbl_iss_done;
  logic [      ISS_W-1:0] tbl_iss_rdata;
  logic                   tbl_iss_rperr;
  logic                   csr_xacc_req;
  logic [            1:0] csr_xacc_op;
  logic [            1:0] csr_xacc_target;
  logic [           13:0] csr_xacc_index;
  logic [           63:0] csr_xacc_a;
  logic [           63:0] csr_xacc_b;
  logic                   csr_xacc_inject;
  logic                   csr_inject_bkt;
  logic                   tbl_perr_valid;
  logic [   TBL_ID_W-1:0] tbl_perr_table;
  logic [TBL_INDEX_W-1:0] tbl_perr_index;

  sptr_csr #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .core_ready     (tbl_sweep_done),
      .csr_kill_global(csr_kill_global),
      .csr_busdate    (csr_busdate),
      .csr_tick       (csr_tick),
      .csr_seq_wr     (csr_seq_wr),
      .csr_seq_wdata  (csr_seq_wdata),
      .rx_seq_last    (rx_seq_last),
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
      .csr_xacc_req   (csr_xacc_req),
      .csr_xacc_op    (csr_xacc_op),
      .csr_xacc_target(csr_xacc_target),
      .csr_xacc_index (csr_xacc_index),
      .csr_xacc_a     (csr_xacc_a),
      .csr_xacc_b     (csr_xacc_b),
      .csr_xacc_inject(csr_xacc_inject),
      .expo_xacc_done (expo_xacc_done),
      .expo_xacc_ra   (expo_xacc_ra),
      .expo_xacc_rb   (expo_xacc_rb),
      .expo_xacc_perr (expo_xacc_perr),
      .csr_inject_bkt (csr_inject_bkt),
      .chk_inject_used(chk_inject_used),
      .tbl_perr_valid (tbl_perr_valid),
      .tbl_perr_table (tbl_perr_table),
      .tbl_perr_index (tbl_perr_index),
      .expo_perr_valid(expo_perr_valid),
      .expo_perr_table(expo_perr_table),
      .expo_perr_index(expo_perr_index),
      .chk_perr_valid (chk_perr_valid),
      .chk_perr_table (chk_perr_table),
      .chk_perr_index (chk_perr_index),
      .tx_cnt_valid   (tx_cnt_valid),
      .tx_cnt_code    (tx_cnt_code),
      .csr_oot_req         (),
      .csr_oot_rdbk        (),
      .csr_oot_index       (),
      .csr_oot_wdata       (),
      .csr_oot_inject      (),
      .oot_cmd_done        (1'b0),
      .oot_cmd_rdata       ('0),
      .oot_cmd_rperr       (1'b0),
      .csr_inject_free     (),
      .oot_inject_free_used(1'b0),
      .oot_perr_valid      (1'b0),
      .oot_perr_table      (4'd0),
      .oot_perr_index      (16'd0),
      .oot_free_count      (15'd0),
      .oot_lost_count      (15'd0),
      .oot_overflow        (1'b0),
      .oot_cnt_valid       (1'b0),
      .oot_cnt_code        (4'd0),
      .expo_rpt_cnt_valid  (1'b0),
      .expo_rpt_cnt_code   (4'd0)
  );

  sptr_tbl #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW)
  ) u_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_sweep_done(tbl_sweep_done),
      .rx_lkp_valid  (rx_lkp_valid),
      .rx_lkp_acct   (rx_lkp_acct),
      .rx_lkp_instr  (rx_lkp_instr),
      .tbl_ins_entry (tbl_ins_entry),
      .tbl_ins_perr  (tbl_ins_perr),
      .tbl_acc_entry (tbl_acc_entry),
      .tbl_acc_perr  (tbl_acc_perr),
      .tbl_iss_entry (tbl_iss_entry),
      .tbl_iss_perr  (tbl_iss_perr),
      .csr_ins_req   (csr_ins_req),
      .csr_ins_rdbk  (csr_ins_rdbk),
      .csr_ins_index (csr_ins_index),
      .csr_ins_wdata (csr_ins_wdata),
      .csr_ins_inject(csr_ins_inject),
      .tbl_ins_done  (tbl_ins_done),
      .tbl_ins_rdata (tbl_ins_rdata),
      .tbl_ins_rperr (tbl_ins_rperr),
      .csr_acc_req   (csr_acc_req),
      .csr_acc_rdbk  (csr_acc_rdbk),
      .csr_acc_index (csr_acc_index),
      .csr_acc_wdata (csr_acc_wdata),
      .csr_acc_inject(csr_acc_inject),
      .tbl_acc_done  (tbl_acc_done),
      .tbl_acc_rdata (tbl_acc_rdata),
      .tbl_acc_rperr (tbl_acc_rperr),
      .csr_iss_req   (csr_iss_req),
      .csr_iss_rdbk  (csr_iss_rdbk),
      .csr_iss_index (csr_iss_index),
      .csr_iss_wdata (csr_iss_wdata),
      .csr_iss_inject(csr_iss_inject),
      .tbl_iss_done  (tbl_iss_done),
      .tbl_iss_rdata (tbl_iss_rdata),
      .tbl_iss_rperr (tbl_iss_rperr),
      .tbl_perr_valid(tbl_perr_valid),
      .tbl_perr_table(tbl_perr_table),
      .tbl_perr_index(tbl_perr_index)
  );

  // INPUT RULES
  // Lookups come from the second beat of a message, so never in two cycles running, and
  // only after the sweep. The exposure unit answers a held request once.
  logic lkp_q;
  logic xacc_done_q;

  always_ff @(posedge clk) begin
    lkp_q       <= rx_lkp_valid;
    xacc_done_q <= expo_xacc_done;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!rx_lkp_valid);
    end else begin
      assume (!rx_lkp_valid || (!lkp_q && tbl_sweep_done));
      assume (!expo_xacc_done || (csr_xacc_req && !xacc_done_q));
    end
  end

  // COMMAND WATCHES
  sptr_cmd_watch #(
      .W    (INS_W),
      .BOUND(COMMIT_BOUND)
  ) u_ins_watch (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(tbl_sweep_done),
      .req       (csr_ins_req),
      .rdbk      (csr_ins_rdbk),
      .index     (csr_ins_index),
      .wdata     (csr_ins_wdata),
      .inject    (csr_ins_inject),
      .done      (tbl_ins_done)
  );

  sptr_cmd_watch #(
      .W    (ACC_W),
      .BOUND(COMMIT_BOUND)
  ) u_acc_watch (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(tbl_sweep_done),
      .req       (csr_acc_req),
      .rdbk      (csr_acc_rdbk),
      .index     (csr_acc_index),
      .wdata     (csr_acc_wdata),
      .inject    (csr_acc_inject),
      .done      (tbl_acc_done)
  );

  sptr_cmd_watch #(
      .W    (ISS_W),
      .BOUND(ISS_BOUND)
  ) u_iss_watch (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(tbl_sweep_done),
      .req       (csr_iss_req),
      .rdbk      (csr_iss_rdbk),
      .index     (csr_iss_index),
      .wdata     (csr_iss_wdata),
      .inject    (csr_iss_inject),
      .done      (tbl_iss_done)
  );

  // Exposure access: only the holding rules, as the answer is assumed here.
  logic                   xacc_req_q;
  logic [1:0]             xacc_op_q;
  logic [1:0]             xacc_target_q;
  logic [13:0]            xacc_index_q;
  logic [63:0]            xacc_a_q;
  logic [63:0]            xacc_b_q;
  logic                   xacc_inject_q;

  always_ff @(posedge clk) begin
    xacc_req_q    <= csr_xacc_req;
    xacc_op_q     <= csr_xacc_op;
    xacc_target_q <= csr_xacc_target;
    xacc_index_q  <= csr_xacc_index;
    xacc_a_q      <= csr_xacc_a;
    xacc_b_q      <= csr_xacc_b;
    xacc_inject_q <= csr_xacc_inject;
  end

  // PROPERTIES
  function automatic logic one_or_none(input logic [2:0] users);
    one_or_none = (users & (users - 3'd1)) == 3'd0;
  endfunction

  logic rst_q = 1'b0;
  always_ff @(posedge clk) rst_q <= rst_n;

  always_comb begin
    if (rst_n && rst_q) begin
      ap_xacc_held : assert (!(xacc_req_q && !xacc_done_q) ||
          (csr_xacc_req && csr_xacc_op == xacc_op_q && csr_xacc_target == xacc_target_q &&
           csr_xacc_index == xacc_index_q && csr_xacc_a == xacc_a_q && csr_xacc_b == xacc_b_q &&
           csr_xacc_inject == xacc_inject_q));
      ap_xacc_drops : assert (!xacc_done_q || !csr_xacc_req);
    end
    if (rst_n) begin
      ap_xacc_legal : assert (!csr_xacc_req || (csr_xacc_op != 2'd3 &&
          (csr_xacc_index >> (csr_xacc_target ? ISSUER_AW : ACCT_AW)) == 0));
      ap_ins_in_range : assert (!csr_ins_req || (csr_ins_index >> INSTR_AW) == 0);
      ap_acc_in_range : assert (!csr_acc_req || (csr_acc_index >> ACCT_AW) == 0);
      ap_iss_in_range : assert (!csr_iss_req || (csr_iss_index >> ISSUER_AW) == 0);

      // one user of each table RAM port a cycle
      ap_ins_port : assert (one_or_none({u_tbl.u_ins.lkp_rd, u_tbl.u_ins.sweep_wr, u_tbl.u_ins.sw_go}));
      ap_acc_port : assert (one_or_none({u_tbl.u_acc.lkp_rd, u_tbl.u_acc.sweep_wr, u_tbl.u_acc.sw_go}));
      ap_iss_port : assert (one_or_none({u_tbl.u_iss.lkp_rd, u_tbl.u_iss.sweep_wr, u_tbl.u_iss.sw_go}));

      // reachability
      cp_ins_commit : cover (tbl_ins_done && !csr_ins_rdbk);
      cp_acc_read_back : cover (tbl_acc_done && csr_acc_rdbk);
      cp_iss_longest_wait : cover (u_iss_watch.wait_count == ISS_BOUND);
      cp_commit_beside_lookup : cover (u_tbl.u_ins.sw_go && rx_lkp_valid);
    end
  end

endmodule

// Holding, one-done and progress rules of one table command interface.
module sptr_cmd_watch #(
    parameter W     = 65,
    parameter BOUND = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         sweep_done,
    input logic         req,
    input logic         rdbk,
    input logic [ 15:0] index,
    input logic [W-1:0] wdata,
    input logic         inject,
    input logic         done
);

  logic         req_q;
  logic         done_q;
  logic         rdbk_q;
  logic [ 15:0] index_q;
  logic [W-1:0] wdata_q;
  logic         inject_q;
  logic         done_seen;
  logic [  3:0] wait_count;
  logic         rst_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q    <= rst_n;
    req_q    <= req;
    done_q   <= done;
    rdbk_q   <= rdbk;
    index_q  <= index;
    wdata_q  <= wdata;
    inject_q <= inject;
    if (!rst_n || !req) begin
      done_seen  <= 1'b0;
      wait_count <= 4'd0;
    end else begin
      if (done) begin
        done_seen <= 1'b1;
      end
      if (sweep_done && !done_seen && !done && wait_count != 4'd15) begin
        wait_count <= wait_count + 4'd1;
      end
    end
  end

  always_comb begin
    if (rst_n && rst_q) begin
      // the request and its staging copy are held until done
      ap_req_held : assert (!(req_q && !done_q) ||
          (req && rdbk == rdbk_q && index == index_q && wdata == wdata_q && inject == inject_q));
      // and dropped in the cycle after it
      ap_req_drops : assert (!done_q || !req);
    end
    if (rst_n) begin
      ap_no_done_in_sweep : assert (sweep_done || !done);
      ap_done_once : assert (!done || (req && !done_seen));
      ap_done_bound : assert (wait_count <= BOUND);
    end
  end

endmodule
