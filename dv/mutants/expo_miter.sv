// Miter of the exposure unit and a mutated copy at reduced table sizes.
module sptr_expo_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_job_valid,
    input logic [15:0] rx_job_acct,
    input logic [15:0] rx_job_instr,
    input logic        rx_job_side,
    input logic [ 9:0] ins_issuer,
    input logic [63:0] acc_buy_limit,
    input logic [63:0] acc_sell_limit,
    input logic [63:0] iss_limit,
    input logic        accr_valid,
    input logic [63:0] accr_notional,
    input logic        chk_other_ok,
    input logic        csr_xacc_req,
    input logic [ 1:0] csr_xacc_op,
    input logic [ 1:0] csr_xacc_target,
    input logic [13:0] csr_xacc_index,
    input logic [63:0] csr_xacc_a,
    input logic [63:0] csr_xacc_b,
    input logic        csr_xacc_inject
`ifdef GATEX
    ,
    input logic        sched_rpt_valid,
    input logic [13:0] sched_rpt_handle,
    input logic [11:0] sched_rpt_acct,
    input logic        sched_rpt_side,
    input logic [ 9:0] sched_rpt_issuer,
    input logic [ 3:0] sched_rpt_outcome,
    input logic        sched_rpt_close,
    input logic        chk_price_ok,
    input logic [13:0] oot_hdl_head,
    input logic        sched_xacc_go,
    input logic        oot_hdl_valid,
    input logic        oot_hdl_perr
`endif
);

  `include "sptr_stage.vh"

  localparam INSTR_AW = 3;
  localparam ACCT_AW = 2;
  localparam ISSUER_AW = 2;
  localparam ACCT_DEPTH = 1 << ACCT_AW;
  localparam ISS_DEPTH = 1 << ISSUER_AW;
  localparam HANDLE_AW = 2;
`ifdef GATEX
  // GATE-X BUILD
  // Every Gate-X input is free, beyond what the port tables state.
  localparam GATE_X = 1;
`else
  // GATE BUILD
  // The Gate-X inputs are tied off as sptr_core ties them in the Gate build.
  localparam GATE_X = 0;

  logic        sched_rpt_valid;
  logic [13:0] sched_rpt_handle;
  logic [11:0] sched_rpt_acct;
  logic        sched_rpt_side;
  logic [ 9:0] sched_rpt_issuer;
  logic [ 3:0] sched_rpt_outcome;
  logic        sched_rpt_close;
  logic        chk_price_ok;
  logic [13:0] oot_hdl_head;
  logic        sched_xacc_go;
  logic        oot_hdl_valid;
  logic        oot_hdl_perr;

  assign sched_rpt_valid   = 1'b0;
  assign sched_rpt_handle  = 14'd0;
  assign sched_rpt_acct    = 12'd0;
  assign sched_rpt_side    = 1'b0;
  assign sched_rpt_issuer  = 10'd0;
  assign sched_rpt_outcome = 4'd0;
  assign sched_rpt_close   = 1'b0;
  assign chk_price_ok      = 1'b0;
  assign oot_hdl_head      = 14'd0;
  assign sched_xacc_go     = 1'b0;
  assign oot_hdl_valid     = 1'b1;
  assign oot_hdl_perr      = 1'b0;
`endif

  // BOTH UNITS
  // The two copies share every input. Reset is free, so it may also come under traffic.
  logic        gold_sweep_done;
  logic        gold_acct_ok;
  logic        gold_iss_ok;
  logic        gold_perr;
  logic        gold_xacc_done;
  logic [63:0] gold_xacc_ra;
  logic [63:0] gold_xacc_rb;
  logic        gold_xacc_perr;
  logic        gold_perr_valid;
  logic [ 3:0] gold_perr_table;
  logic [15:0] gold_perr_index;
  logic        gold_ord_take;
  logic        gold_ord_commit;
  logic        gold_rpt_cnt_valid;
  logic [ 3:0] gold_rpt_cnt_code;
  logic        gold_rpt_free;
  logic [13:0] gold_rpt_free_handle;
  logic        gate_sweep_done;
  logic        gate_acct_ok;
  logic        gate_iss_ok;
  logic        gate_perr;
  logic        gate_xacc_done;
  logic [63:0] gate_xacc_ra;
  logic [63:0] gate_xacc_rb;
  logic        gate_xacc_perr;
  logic        gate_perr_valid;
  logic [ 3:0] gate_perr_table;
  logic [15:0] gate_perr_index;
  logic        gate_ord_take;
  logic        gate_ord_commit;
  logic        gate_rpt_cnt_valid;
  logic [ 3:0] gate_rpt_cnt_code;
  logic        gate_rpt_free;
  logic [13:0] gate_rpt_free_handle;

  sptr_expo #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X),
      .HANDLE_AW(HANDLE_AW)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .expo_sweep_done(gold_sweep_done),
      .rx_job_valid   (rx_job_valid),
      .rx_job_acct    (rx_job_acct),
      .rx_job_instr   (rx_job_instr),
      .rx_job_side    (rx_job_side),
      .ins_issuer     (ins_issuer),
      .acc_buy_limit  (acc_buy_limit),
      .acc_sell_limit (acc_sell_limit),
      .iss_limit      (iss_limit),
      .accr_valid     (accr_valid),
      .accr_notional  (accr_notional),
      .chk_other_ok   (chk_other_ok),
      .expo_acct_ok   (gold_acct_ok),
      .expo_iss_ok    (gold_iss_ok),
      .expo_perr      (gold_perr),
      .csr_xacc_req   (csr_xacc_req),
      .csr_xacc_op    (csr_xacc_op),
      .csr_xacc_target(csr_xacc_target),
      .csr_xacc_index (csr_xacc_index),
      .sched_rpt_valid (sched_rpt_valid),
      .sched_rpt_handle(sched_rpt_handle),
      .sched_rpt_acct  (sched_rpt_acct),
      .sched_rpt_side  (sched_rpt_side),
      .sched_rpt_issuer(sched_rpt_issuer),
      .sched_rpt_outcome(sched_rpt_outcome),
      .sched_rpt_close (sched_rpt_close),
      .chk_price_ok    (chk_price_ok),
      .oot_hdl_head    (oot_hdl_head),
      .sched_xacc_go   (sched_xacc_go),
      .oot_hdl_valid   (oot_hdl_valid),
      .oot_hdl_perr    (oot_hdl_perr),
      .expo_ord_take   (gold_ord_take),
      .expo_ord_commit (gold_ord_commit),
      .expo_rpt_cnt_valid(gold_rpt_cnt_valid),
      .expo_rpt_cnt_code(gold_rpt_cnt_code),
      .expo_rpt_free   (gold_rpt_free),
      .expo_rpt_free_handle(gold_rpt_free_handle),
      .csr_xacc_a     (csr_xacc_a),
      .csr_xacc_b     (csr_xacc_b),
      .csr_xacc_inject(csr_xacc_inject),
      .expo_xacc_done (gold_xacc_done),
      .expo_xacc_ra   (gold_xacc_ra),
      .expo_xacc_rb   (gold_xacc_rb),
      .expo_xacc_perr (gold_xacc_perr),
      .expo_perr_valid(gold_perr_valid),
      .expo_perr_table(gold_perr_table),
      .expo_perr_index(gold_perr_index)
  );

  sptr_expo_mutant #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW),
      .GATE_X   (GATE_X),
      .HANDLE_AW(HANDLE_AW)
  ) u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .expo_sweep_done(gate_sweep_done),
      .rx_job_valid   (rx_job_valid),
      .rx_job_acct    (rx_job_acct),
      .rx_job_instr   (rx_job_instr),
      .rx_job_side    (rx_job_side),
      .ins_issuer     (ins_issuer),
      .acc_buy_limit  (acc_buy_limit),
      .acc_sell_limit (acc_sell_limit),
      .iss_limit      (iss_limit),
      .accr_valid     (accr_valid),
      .accr_notional  (accr_notional),
      .chk_other_ok   (chk_other_ok),
      .expo_acct_ok   (gate_acct_ok),
      .expo_iss_ok    (gate_iss_ok),
      .expo_perr      (gate_perr),
      .csr_xacc_req   (csr_xacc_req),
      .csr_xacc_op    (csr_xacc_op),
      .csr_xacc_target(csr_xacc_target),
      .csr_xacc_index (csr_xacc_index),
      .sched_rpt_valid (sched_rpt_valid),
      .sched_rpt_handle(sched_rpt_handle),
      .sched_rpt_acct  (sched_rpt_acct),
      .sched_rpt_side  (sched_rpt_side),
      .sched_rpt_issuer(sched_rpt_issuer),
      .sched_rpt_outcome(sched_rpt_outcome),
      .sched_rpt_close (sched_rpt_close),
      .chk_price_ok    (chk_price_ok),
      .oot_hdl_head    (oot_hdl_head),
      .sched_xacc_go   (sched_xacc_go),
      .oot_hdl_valid   (oot_hdl_valid),
      .oot_hdl_perr    (oot_hdl_perr),
      .expo_ord_take   (gate_ord_take),
      .expo_ord_commit (gate_ord_commit),
      .expo_rpt_cnt_valid(gate_rpt_cnt_valid),
      .expo_rpt_cnt_code(gate_rpt_cnt_code),
      .expo_rpt_free   (gate_rpt_free),
      .expo_rpt_free_handle(gate_rpt_free_handle),
      .csr_xacc_a     (csr_xacc_a),
      .csr_xacc_b     (csr_xacc_b),
      .csr_xacc_inject(csr_xacc_inject),
      .expo_xacc_done (gate_xacc_done),
      .expo_xacc_ra   (gate_xacc_ra),
      .expo_xacc_rb   (gate_xacc_rb),
      .expo_xacc_perr (gate_xacc_perr),
      .expo_perr_valid(gate_perr_valid),
      .expo_perr_table(gate_perr_table),
      .expo_perr_index(gate_perr_index)
  );

  // FIRST CYCLE
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  logic rst_q;

  always_ff @(posedge clk) rst_q <= rst_n;

  // REQUEST HOLD RULE
  // The register block holds a request and its operation from acceptance until done. The
  // register block proof asserts the same rule, and it is assumed here only with HOLD_RULE,
  // which also starts both copies in reset because the rule says nothing of a state before.
  logic       req_q;
  logic       done_q;
  logic [1:0] op_q;

  always_ff @(posedge clk) begin
    req_q  <= csr_xacc_req;
    done_q <= gold_xacc_done;
    op_q   <= csr_xacc_op;
  end

`ifdef HOLD_RULE
  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
    if (!first && rst_n && req_q && !done_q) begin
      assume (csr_xacc_req && csr_xacc_op == op_q);
    end
  end
`endif

  // LEGAL BOOKINGS
  // In Gate-X an access enters on sched_xacc_go. The scheduler books an access only while
  // csr_xacc_req is high and none of its own is in flight, and the go follows the booking
  // by BOOK_ARRIVE_OFS cycles, all inside the request, because done comes 3 cycles after the
  // go. The register block drops the request in the cycle after done. The scheduler also
  // keeps every arrival at the exposure stage EXPO_GAP cycles from any other, which the
  // scheduler proof asserts (ap_one_arrival, ap_arrivals_apart). These rules are assumed
  // with the hold rule, and the lemma ap_open ties the harness flag to the unit's busy bit.
`ifdef GATEX
`ifdef HOLD_RULE
  logic access_open;
  logic arrival_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_open <= 1'b0;
    end else if (sched_xacc_go) begin
      access_open <= 1'b1;
    end else if (gold_xacc_done) begin
      access_open <= 1'b0;
    end
    arrival_q <= u_gold.arrival30;
  end

  always_comb begin
    if (!first && rst_n) begin
      assume (!sched_xacc_go || (csr_xacc_req && !access_open));
      assume (!done_q || !csr_xacc_req);
      assume (32'(u_gold.job_stage[J_EXPO_RD+1]) + 32'(u_gold.xacc_stage30) +
              32'(u_gold.rpt_j30) <= 1);
      assume (!(u_gold.arrival30 && arrival_q && rst_q));
    end
  end
`endif
`endif

  // MATCHED STATE
  // Every register of the two copies, pairwise. An account or issuer new word may differ
  // only in the named cases, and never where it is written or forwarded.
  logic same_ctx;
  logic same_ram;
  logic same_wbuf;
  logic same_stage;
  logic same_select;
  logic same_events;
  logic same_acct_new;
  logic same_iss_new;
  logic same_acct_fwd;
  logic same_iss_fwd;
  logic same_outputs;
  logic same_gate_x;

  always_comb begin
    same_ctx = u_gold.ctx_wr_ptr == u_gate.ctx_wr_ptr && u_gold.ctx_rd_ptr == u_gate.ctx_rd_ptr;
    for (int slot = 0; slot < 4; slot++) begin
      same_ctx = same_ctx && u_gold.ctx_mem[slot] == u_gate.ctx_mem[slot];
    end

    same_ram = u_gold.u_acct_ram.g_flops.rdata_q == u_gate.u_acct_ram.g_flops.rdata_q &&
               u_gold.u_iss_ram.g_flops.rdata_q == u_gate.u_iss_ram.g_flops.rdata_q;
    for (int word = 0; word < ACCT_DEPTH; word++) begin
      same_ram = same_ram &&
          u_gold.u_acct_ram.g_flops.mem[word] == u_gate.u_acct_ram.g_flops.mem[word];
    end
    for (int word = 0; word < ISS_DEPTH; word++) begin
      same_ram = same_ram &&
          u_gold.u_iss_ram.g_flops.mem[word] == u_gate.u_iss_ram.g_flops.mem[word];
    end

    same_wbuf = u_gold.u_acct_wbuf.level == u_gate.u_acct_wbuf.level &&
                u_gold.u_acct_wbuf.entry_key[0] == u_gate.u_acct_wbuf.entry_key[0] &&
                u_gold.u_acct_wbuf.entry_data[0] == u_gate.u_acct_wbuf.entry_data[0] &&
                u_gold.u_iss_wbuf.level == u_gate.u_iss_wbuf.level &&
                u_gold.u_iss_wbuf.entry_key[0] == u_gate.u_iss_wbuf.entry_key[0] &&
                u_gold.u_iss_wbuf.entry_data[0] == u_gate.u_iss_wbuf.entry_data[0];

    same_stage = u_gold.job_stage == u_gate.job_stage &&
                 u_gold.xacc_busy == u_gate.xacc_busy &&
                 u_gold.xacc_stage30 == u_gate.xacc_stage30 &&
                 u_gold.xacc_stage31 == u_gate.xacc_stage31 &&
                 u_gold.xacc_stage32 == u_gate.xacc_stage32 &&
                 u_gold.xacc_done_q == u_gate.xacc_done_q &&
                 u_gold.sweep_addr == u_gate.sweep_addr &&
                 u_gold.expo_sweep_done == u_gate.expo_sweep_done &&
                 u_gold.acct_index_j30 == u_gate.acct_index_j30 &&
                 u_gold.acct_in_range_j30 == u_gate.acct_in_range_j30 &&
                 u_gold.side_j30 == u_gate.side_j30 &&
                 u_gold.iss_index_j30 == u_gate.iss_index_j30 &&
                 u_gold.iss_in_range_j30 == u_gate.iss_in_range_j30 &&
                 u_gold.acct_limit_j30 == u_gate.acct_limit_j30 &&
                 u_gold.iss_limit_j30 == u_gate.iss_limit_j30 &&
                 u_gold.acct_index_j31 == u_gate.acct_index_j31 &&
                 u_gold.acct_in_range_j31 == u_gate.acct_in_range_j31 &&
                 u_gold.side_j31 == u_gate.side_j31 &&
                 u_gold.iss_index_j31 == u_gate.iss_index_j31 &&
                 u_gold.iss_in_range_j31 == u_gate.iss_in_range_j31 &&
                 u_gold.acct_index_j32 == u_gate.acct_index_j32 &&
                 u_gold.acct_in_range_j32 == u_gate.acct_in_range_j32 &&
                 u_gold.iss_index_j32 == u_gate.iss_index_j32 &&
                 u_gold.iss_in_range_j32 == u_gate.iss_in_range_j32 &&
                 u_gold.fnet_in_range_j30 == u_gate.fnet_in_range_j30 &&
                 u_gold.fnet_in_range_j31 == u_gate.fnet_in_range_j31 &&
                 u_gold.fnet_in_range_j32 == u_gate.fnet_in_range_j32 &&
                 u_gold.rpt_j30 == u_gate.rpt_j30 &&
                 u_gold.rpt_j31 == u_gate.rpt_j31 &&
                 u_gold.rpt_j32 == u_gate.rpt_j32;

    same_select = u_gold.sel_valid == u_gate.sel_valid &&
                  u_gold.sel_acct_fwd == u_gate.sel_acct_fwd &&
                  u_gold.sel_iss_fwd == u_gate.sel_iss_fwd &&
                  u_gold.sel_acct_word == u_gate.sel_acct_word &&
                  u_gold.sel_iss_word == u_gate.sel_iss_word &&
                  u_gold.sel_acct_bad == u_gate.sel_acct_bad &&
                  u_gold.sel_iss_bad == u_gate.sel_iss_bad &&
                  u_gold.sel_notional == u_gate.sel_notional &&
                  u_gold.sel_acct_room == u_gate.sel_acct_room &&
                  u_gold.sel_acct_under == u_gate.sel_acct_under &&
                  u_gold.sel_iss_room == u_gate.sel_iss_room &&
                  u_gold.sel_iss_under == u_gate.sel_iss_under &&
                  u_gold.u_sel.sel_acct_ok == u_gate.u_sel.sel_acct_ok &&
                  u_gold.u_sel.sel_iss_ok == u_gate.u_sel.sel_iss_ok &&
                  u_gold.u_sel.sel_ra == u_gate.u_sel.sel_ra &&
                  u_gold.u_sel.sel_rb == u_gate.u_sel.sel_rb &&
                  u_gold.sel_fnet_fwd == u_gate.sel_fnet_fwd &&
                  u_gold.sel_fnet_word == u_gate.sel_fnet_word &&
                  u_gold.sel_fnet_bad == u_gate.sel_fnet_bad &&
                  u_gold.sel_fnet_delta == u_gate.sel_fnet_delta &&
                  u_gold.rpt_amount_a == u_gate.rpt_amount_a &&
                  u_gold.fwd_fnet_word == u_gate.fwd_fnet_word &&
                  u_gold.u_sel.sel_fnet_new == u_gate.u_sel.sel_fnet_new &&
                  u_gold.dec_perr == u_gate.dec_perr &&
                  u_gold.dec_acct_bad == u_gate.dec_acct_bad &&
                  u_gold.dec_iss_bad == u_gate.dec_iss_bad &&
                  u_gold.dec_fnet_bad == u_gate.dec_fnet_bad &&
                  u_gold.dec_price_ok == u_gate.dec_price_ok &&
                  u_gold.dec_close == u_gate.dec_close &&
                  u_gold.dec_handle == u_gate.dec_handle;

    same_events = u_gold.expo_perr_valid == u_gate.expo_perr_valid &&
                  u_gold.expo_perr_table == u_gate.expo_perr_table &&
                  u_gold.expo_perr_index == u_gate.expo_perr_index &&
                  u_gold.perr_pending == u_gate.perr_pending &&
                  u_gold.pend_acct_index == u_gate.pend_acct_index &&
                  u_gold.pend_iss_index == u_gate.pend_iss_index &&
                  u_gold.pend_rsv_index == u_gate.pend_rsv_index &&
                  u_gold.pend_fnet_index == u_gate.pend_fnet_index &&
                  u_gold.expo_rpt_cnt_valid == u_gate.expo_rpt_cnt_valid &&
                  u_gold.expo_rpt_cnt_code == u_gate.expo_rpt_cnt_code &&
                  u_gold.expo_rpt_free == u_gate.expo_rpt_free &&
                  u_gold.expo_rpt_free_handle == u_gate.expo_rpt_free_handle;

    // The filled net and the report unit exist only in Gate-X.
    same_gate_x = 1'b1;
`ifdef GATEX
    same_gate_x =
        u_gold.g_gate_x.u_fnet_wbuf.level == u_gate.g_gate_x.u_fnet_wbuf.level &&
        u_gold.g_gate_x.u_fnet_wbuf.entry_key[0] == u_gate.g_gate_x.u_fnet_wbuf.entry_key[0] &&
        u_gold.g_gate_x.u_fnet_wbuf.entry_data[0] == u_gate.g_gate_x.u_fnet_wbuf.entry_data[0] &&
        u_gold.g_gate_x.u_fnet_ram.g_flops.rdata_q == u_gate.g_gate_x.u_fnet_ram.g_flops.rdata_q;
    for (int word = 0; word < ACCT_DEPTH; word++) begin
      same_gate_x = same_gate_x && u_gold.g_gate_x.u_fnet_ram.g_flops.mem[word] ==
                                   u_gate.g_gate_x.u_fnet_ram.g_flops.mem[word];
    end
    for (int word = 0; word < (1 << HANDLE_AW); word++) begin
      same_gate_x = same_gate_x &&
          u_gold.g_gate_x.u_report.u_rsv_ram.g_flops.mem[word] ==
          u_gate.g_gate_x.u_report.u_rsv_ram.g_flops.mem[word];
    end
    for (int slot = 0; slot < 16; slot++) begin
      same_gate_x = same_gate_x &&
          u_gold.g_gate_x.u_report.ctx_mem[slot] == u_gate.g_gate_x.u_report.ctx_mem[slot];
    end
    for (int slot = 0; slot < 2; slot++) begin
      same_gate_x = same_gate_x &&
          u_gold.g_gate_x.u_report.u_rsv_wbuf.entry_key[slot] ==
          u_gate.g_gate_x.u_report.u_rsv_wbuf.entry_key[slot] &&
          u_gold.g_gate_x.u_report.u_rsv_wbuf.entry_data[slot] ==
          u_gate.g_gate_x.u_report.u_rsv_wbuf.entry_data[slot];
    end
    same_gate_x = same_gate_x &&
        u_gold.g_gate_x.u_report.u_rsv_ram.g_flops.rdata_q ==
        u_gate.g_gate_x.u_report.u_rsv_ram.g_flops.rdata_q &&
        u_gold.g_gate_x.u_report.u_rsv_wbuf.level == u_gate.g_gate_x.u_report.u_rsv_wbuf.level &&
        u_gold.g_gate_x.u_report.rpt_stage == u_gate.g_gate_x.u_report.rpt_stage &&
        u_gold.g_gate_x.u_report.ctx_wr_ptr == u_gate.g_gate_x.u_report.ctx_wr_ptr &&
        u_gold.g_gate_x.u_report.ctx_rd_ptr == u_gate.g_gate_x.u_report.ctx_rd_ptr &&
        u_gold.g_gate_x.u_report.ctx_level == u_gate.g_gate_x.u_report.ctx_level &&
        u_gold.g_gate_x.u_report.look_valid == u_gate.g_gate_x.u_report.look_valid &&
        u_gold.g_gate_x.u_report.look_access == u_gate.g_gate_x.u_report.look_access &&
        u_gold.g_gate_x.u_report.look_key == u_gate.g_gate_x.u_report.look_key &&
        u_gold.g_gate_x.u_report.look_close == u_gate.g_gate_x.u_report.look_close &&
        u_gold.g_gate_x.u_report.look_outcome == u_gate.g_gate_x.u_report.look_outcome &&
        u_gold.g_gate_x.u_report.pick_valid == u_gate.g_gate_x.u_report.pick_valid &&
        u_gold.g_gate_x.u_report.pick_access == u_gate.g_gate_x.u_report.pick_access &&
        u_gold.g_gate_x.u_report.pick_key == u_gate.g_gate_x.u_report.pick_key &&
        u_gold.g_gate_x.u_report.pick_close == u_gate.g_gate_x.u_report.pick_close &&
        u_gold.g_gate_x.u_report.pick_outcome == u_gate.g_gate_x.u_report.pick_outcome &&
        u_gold.g_gate_x.u_report.pick_fwd == u_gate.g_gate_x.u_report.pick_fwd &&
        u_gold.g_gate_x.u_report.pick_stored == u_gate.g_gate_x.u_report.pick_stored &&
        u_gold.g_gate_x.u_report.pick_bad == u_gate.g_gate_x.u_report.pick_bad &&
        u_gold.g_gate_x.u_report.post_valid == u_gate.g_gate_x.u_report.post_valid &&
        u_gold.g_gate_x.u_report.post_access == u_gate.g_gate_x.u_report.post_access &&
        u_gold.g_gate_x.u_report.post_write == u_gate.g_gate_x.u_report.post_write &&
        u_gold.g_gate_x.u_report.post_key == u_gate.g_gate_x.u_report.post_key &&
        u_gold.g_gate_x.u_report.post_bad == u_gate.g_gate_x.u_report.post_bad &&
        u_gold.g_gate_x.u_report.post_flip == u_gate.g_gate_x.u_report.post_flip &&
        u_gold.g_gate_x.u_report.post_close == u_gate.g_gate_x.u_report.post_close &&
        u_gold.g_gate_x.u_report.post_outcome == u_gate.g_gate_x.u_report.post_outcome &&
        u_gold.g_gate_x.u_report.post_price_ok == u_gate.g_gate_x.u_report.post_price_ok &&
        u_gold.g_gate_x.u_report.last_valid == u_gate.g_gate_x.u_report.last_valid &&
        u_gold.g_gate_x.u_report.last_key == u_gate.g_gate_x.u_report.last_key &&
        u_gold.g_gate_x.u_report.last_flip == u_gate.g_gate_x.u_report.last_flip &&
        u_gold.g_gate_x.u_report.rpt_handle == u_gate.g_gate_x.u_report.rpt_handle &&
        u_gold.g_gate_x.u_report.rsv_perr_index == u_gate.g_gate_x.u_report.rsv_perr_index &&
        u_gold.g_gate_x.u_report.u_rsv.rsv_last == u_gate.g_gate_x.u_report.u_rsv.rsv_last &&
        u_gold.g_gate_x.u_report.u_rsv.rsv_release ==
        u_gate.g_gate_x.u_report.u_rsv.rsv_release &&
        u_gold.g_gate_x.u_report.u_rsv.rsv_ra == u_gate.g_gate_x.u_report.u_rsv.rsv_ra;
`endif

    // A new word may differ at commit only when nothing writes it, and in the next cycle
    // only when the select does not forward it. Reset clears the stage bits but not the
    // words, so a difference may outlive them by a cycle.
    same_acct_new = u_gold.u_sel.sel_acct_new == u_gate.u_sel.sel_acct_new;
    same_iss_new  = u_gold.u_sel.sel_iss_new == u_gate.u_sel.sel_iss_new;
    same_acct_fwd = u_gold.fwd_acct_word == u_gate.fwd_acct_word;
    same_iss_fwd  = u_gold.fwd_iss_word == u_gate.fwd_iss_word;
`ifdef FREE_ACCT_NEW
    same_acct_new = same_acct_new || (!u_gold.acct_wr && (u_gold.xacc_stage32 || !rst_n));
    same_acct_fwd = same_acct_fwd ||
        (!u_gold.sel_acct_fwd && (u_gold.xacc_done_q || !rst_n || !rst_q));
`endif
`ifdef FREE_ISS_NEW
    same_iss_new = same_iss_new || (!u_gold.iss_wr && (u_gold.xacc_stage32 || !rst_n));
    same_iss_fwd = same_iss_fwd ||
        (!u_gold.sel_iss_fwd && (u_gold.xacc_done_q || !rst_n || !rst_q));
`endif

    same_outputs = gold_sweep_done == gate_sweep_done && gold_acct_ok == gate_acct_ok &&
                   gold_iss_ok == gate_iss_ok && gold_perr == gate_perr &&
                   gold_xacc_done == gate_xacc_done && gold_xacc_ra == gate_xacc_ra &&
                   gold_xacc_rb == gate_xacc_rb && gold_xacc_perr == gate_xacc_perr &&
                   gold_perr_valid == gate_perr_valid && gold_perr_table == gate_perr_table &&
                   gold_perr_index == gate_perr_index && gold_ord_take == gate_ord_take &&
                   gold_ord_commit == gate_ord_commit &&
                   gold_rpt_cnt_valid == gate_rpt_cnt_valid &&
                   gold_rpt_cnt_code == gate_rpt_cnt_code && gold_rpt_free == gate_rpt_free &&
                   gold_rpt_free_handle == gate_rpt_free_handle;
  end

  // PROPERTIES
  // Both copies power up in one state, the new words included. From then on every output is
  // compared, with the matched state as the lemmas that close the induction.
  always_comb begin
    if (first) begin
      assume (same_ctx && same_ram && same_wbuf && same_stage && same_select && same_events &&
              same_gate_x &&
              u_gold.u_sel.sel_acct_new == u_gate.u_sel.sel_acct_new &&
              u_gold.u_sel.sel_iss_new == u_gate.u_sel.sel_iss_new &&
              u_gold.fwd_acct_word == u_gate.fwd_acct_word &&
              u_gold.fwd_iss_word == u_gate.fwd_iss_word);
    end else begin
      ap_outputs : assert (same_outputs);
      ap_ctx : assert (same_ctx);
      ap_ram : assert (same_ram);
      ap_wbuf : assert (same_wbuf);
      ap_stage : assert (same_stage);
      ap_select : assert (same_select);
      ap_events : assert (same_events);
      ap_gate_x : assert (same_gate_x);
      ap_acct_new : assert (same_acct_new);
      ap_iss_new : assert (same_iss_new);
      ap_acct_fwd : assert (same_acct_fwd);
      ap_iss_fwd : assert (same_iss_fwd);
    end
  end

  // ACCESS LEMMAS
  // An access is in flight from acceptance to done with its request held, so a state that
  // breaks this cannot be reached. Needed only with the hold rule, and in Gate-X only with
  // the legal bookings above.
`ifdef HOLD_RULE
  logic [3:0] access_stages;

  assign access_stages = {
    u_gold.xacc_stage30, u_gold.xacc_stage31, u_gold.xacc_stage32, u_gold.xacc_done_q
  };

  always_comb begin
    if (!first && rst_n) begin
      ap_one_stage : assert ((access_stages & (access_stages - 4'd1)) == 4'd0);
      ap_busy : assert (u_gold.xacc_busy ==
                        (u_gold.xacc_stage30 || u_gold.xacc_stage31 || u_gold.xacc_stage32));
      ap_held : assert (!u_gold.xacc_busy || (req_q && !done_q));
`ifdef GATEX
      ap_open : assert (access_open == u_gold.xacc_busy);
`endif

      // the rule leaves room for access writes and for accesses that write nothing
      cp_set_write : cover (u_gold.xacc_write && u_gold.acct_wr && csr_xacc_op == 2'd1);
      cp_read_done : cover (u_gold.xacc_stage32 && csr_xacc_op == 2'd0 &&
                         csr_xacc_target == 2'd0);
    end
  end
`endif

endmodule
