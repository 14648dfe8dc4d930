// Formal harness of the open-order unit and its free-handle list at four handles.
module sptr_oot_formal (
    input logic         clk,
    input logic         xrx_rpt_valid,
    input logic [  1:0] xrx_rpt_verdict,
    input logic [  1:0] xrx_rpt_kind,
    input logic [ 15:0] xrx_rpt_handle,
    input logic [ 39:0] xrx_rpt_qty,
    input logic [ 31:0] xrx_rpt_price,
    input logic         rx_job_valid,
    input logic [ 15:0] rx_job_acct,
    input logic [ 15:0] rx_job_instr,
    input logic         rx_job_side,
    input logic [ 39:0] rx_job_qty,
    input logic [ 31:0] rx_job_price,
    input logic [ 31:0] rx_job_settle,
    input logic [  9:0] ins_issuer,
    input logic         expo_ord_take,
    input logic [192:0] tbl_x_ins_entry,
    input logic         tbl_x_ins_perr,
    input logic         expo_rpt_free,
    input logic [ 13:0] expo_rpt_free_handle,
    input logic         csr_oot_req,
    input logic         csr_oot_rdbk,
    input logic [ 15:0] csr_oot_index,
    input logic [141:0] csr_oot_wdata,
    input logic         csr_oot_inject,
    input logic         csr_inject_free
);

  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"

  localparam HANDLE_AW = 2;
  localparam HANDLES = 1 << HANDLE_AW;
  localparam COUNT_W = HANDLE_AW + 1;
  localparam WORD_W = OOT_W + 1;  // entry and parity
  localparam JOB_GAP = ORDER_BEATS;  // order jobs come from 8-beat orders
  localparam [COUNT_W-1:0] ALL_HANDLES = HANDLES;

  // RESET
  // Reset is asserted in the first cycle only.
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNIT
  logic                  oot_sweep_done;
  logic                  expo_ord_commit;
  logic                  oot_hdl_valid;
  logic                  oot_hdl_perr;
  logic [          13:0] oot_hdl_head;
  logic                  oot_xlkp_valid;
  logic [          13:0] oot_xlkp_instr;
  logic                  oot_rpt_valid;
  logic [          13:0] oot_rpt_handle;
  logic [          11:0] oot_rpt_acct;
  logic                  oot_rpt_side;
  logic [           9:0] oot_rpt_issuer;
  logic [           3:0] oot_rpt_outcome;
  logic                  oot_rpt_close;
  logic [          39:0] oot_rpt_qty_a;
  logic [          31:0] oot_rpt_price_a;
  logic [          39:0] oot_rpt_qty_b;
  logic [          31:0] oot_rpt_price_b;
  logic [          31:0] oot_rpt_settle;
  logic [         192:0] oot_rpt_ins_entry;
  logic                  oot_rpt_ins_perr;
  logic                  oot_cmd_done;
  logic [         141:0] oot_cmd_rdata;
  logic                  oot_cmd_rperr;
  logic                  oot_inject_free_used;
  logic                  oot_cnt_valid;
  logic [           3:0] oot_cnt_code;
  logic [          14:0] oot_free_count;
  logic [          14:0] oot_lost_count;
  logic                  oot_overflow;
  logic                  oot_perr_valid;
  logic [           3:0] oot_perr_table;
  logic [          15:0] oot_perr_index;

  // An order that passes every check but the handle passes when the head is good.
  assign expo_ord_commit = expo_ord_take && oot_hdl_valid && !oot_hdl_perr;

  sptr_oot #(
      .HANDLE_AW(HANDLE_AW)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  // JOB AND REPORT TIMELINES
  // Bit k of job_at is jk of an order. A report that reads the table is followed by its
  // cycle after the anchor (stage k is a + k), with its handle, kind and the parity state of
  // the entry its select must see.
  localparam RS_FIRST = XRX_VERDICT_OFS + 1;
  localparam RS_LAST = XQ_OFS;

  logic [J_DECIDE+2:1] job_at;  // two stages past the decision, for the order entry register
  logic [2:1] commit_at;  // an order committed one or two cycles ago
  logic [3:0] since_job;  // cycles since the last order job, saturating
  logic [REPORT_BEATS-2:0] rpt_recent;  // a report of any verdict in each of the last cycles
  logic push_recent;
  logic rpt_ok;
  logic job_decide;
  logic [HANDLE_AW-1:0] head_key;
  logic [HANDLE_AW-1:0] push_key;
  logic [HANDLE_AW-1:0] rpt_key;
  logic [HANDLE_AW-1:0] cmd_key;
  logic [HANDLE_AW-1:0] rec_key;
  logic cmd_commit_done;

  logic [RS_LAST:RS_FIRST] rs_valid;
  logic [HANDLE_AW-1:0] rs_key[RS_FIRST:RS_LAST];
  logic [RPT_KIND_W-1:0] rs_kind[RS_FIRST:RS_LAST];
  logic [RS_LAST:OOT_SEL_OFS+1] rs_bad;
  logic [RS_LAST:OOT_SEL_OFS+1] rs_open;
  logic [RS_LAST:OOT_SEL_OFS+1] rs_loses;  // a closing kind here would lose a held handle
  logic [HANDLES-1:0] rpt_named;  // handles of the reports between a + 2 and a + 9

  assign rpt_ok = xrx_rpt_valid && xrx_rpt_verdict == XRV_OK && (xrx_rpt_handle >> HANDLE_AW) == 0;
  assign job_decide = job_at[J_DECIDE];
  assign head_key = oot_hdl_head[HANDLE_AW-1:0];
  assign push_key = expo_rpt_free_handle[HANDLE_AW-1:0];
  assign rpt_key = xrx_rpt_handle[HANDLE_AW-1:0];
  assign cmd_key = csr_oot_index[HANDLE_AW-1:0];
  assign rec_key = oot_rpt_handle[HANDLE_AW-1:0];
  assign cmd_commit_done = oot_cmd_done && !csr_oot_rdbk;

  // SHADOW TABLE
  // Every write is applied as the select of a later report must see it: an order entry at
  // its decision, a report write-back when it enters the write buffer, and a commit in the
  // cycle before its done pulse, which is when it enters the buffer. The view adds the commit
  // of the previous cycle, which the port shows only now.
  logic [WORD_W-1:0] shadow[HANDLES];
  logic [WORD_W-1:0] view[HANDLES];
  logic [WORD_W-1:0] commit_word;
  logic [WORD_W-1:0] order_word;
  logic [WORD_W-1:0] report_word;
  logic [HANDLES-1:0] view_open;
  logic [HANDLES-1:0] view_bad;

  assign commit_word = {(^csr_oot_wdata) ^ csr_oot_inject, csr_oot_wdata};
  assign order_word = {^u_dut.ord_entry, u_dut.ord_entry};
  assign report_word = {^u_dut.rpt_wr_entry, u_dut.rpt_wr_entry};

  always_comb begin
    for (int h = 0; h < HANDLES; h++) begin
      view[h] = (cmd_commit_done && cmd_key == h) ? commit_word : shadow[h];
      view_open[h] = view[h][OOT_OPEN];
      view_bad[h] = ^view[h];
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HANDLES; h++) begin
      if (!rst_n || !oot_sweep_done) begin
        shadow[h] <= '0;
      end else if (job_decide && expo_ord_commit && head_key == h) begin
        shadow[h] <= order_word;
      end else if (u_dut.rpt_push && u_dut.rpt_wr_key == h) begin
        shadow[h] <= report_word;
      end else begin
        shadow[h] <= view[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_at      <= '0;
      commit_at   <= '0;
      since_job   <= 4'd15;
      rpt_recent  <= '0;
      push_recent <= 1'b0;
      rs_valid    <= '0;
    end else begin
      job_at      <= {job_at[J_DECIDE+1:1], rx_job_valid};
      commit_at   <= {commit_at[1], job_decide && expo_ord_commit};
      since_job   <= rx_job_valid ? 4'd1 : (since_job == 4'd15 ? since_job : since_job + 4'd1);
      rpt_recent  <= {rpt_recent[REPORT_BEATS-3:0], xrx_rpt_valid};
      push_recent <= expo_rpt_free;
      rs_valid    <= {rs_valid[RS_LAST-1:RS_FIRST], rpt_ok};
    end
    rs_key[RS_FIRST]  <= rpt_key;
    rs_kind[RS_FIRST] <= xrx_rpt_kind;
    for (int k = RS_FIRST + 1; k <= RS_LAST; k++) begin
      rs_key[k]  <= rs_key[k-1];
      rs_kind[k] <= rs_kind[k-1];
    end
    rs_bad  <= {rs_bad[RS_LAST-1:OOT_SEL_OFS+1], view_bad[rs_key[OOT_SEL_OFS]]};
    rs_open <= {rs_open[RS_LAST-1:OOT_SEL_OFS+1], view_open[rs_key[OOT_SEL_OFS]]};
  end

  always_comb begin
    rpt_named = '0;
    if (rpt_ok) begin
      rpt_named[rpt_key] = 1'b1;
    end
    for (int k = RS_FIRST; k <= RS_LAST; k++) begin
      if (rs_valid[k]) begin
        rpt_named[rs_key[k]] = 1'b1;
      end
    end
  end

  // HANDLE OWNERSHIP MODEL
  // The free list in list order, with the parity state of each word. A handle taken by an
  // order is held until its report's push returns it, pending from its closing record to that
  // push. Touched marks a handle that a report has named since its order took it, so the
  // venue may have closed it. The two loss paths of the specification are counted here: a
  // corrupt word taken from the head, and a closing report whose select found the entry of a
  // held handle failing parity, which leaves that handle held for good (lost_entry).
  logic [HANDLE_AW-1:0] free_q[HANDLES];
  logic [HANDLES-1:0] free_bad;
  logic [COUNT_W-1:0] free_n;
  logic [HANDLES-1:0] held;
  logic [HANDLES-1:0] pending;
  logic [HANDLES-1:0] touched;
  logic [HANDLES-1:0] lost_entry;
  logic [COUNT_W-1:0] lost_free;
  logic [HANDLES-1:0] returned;  // pushed back at least once, for the covers

  logic pop;
  logic entry_loss;
  logic [HANDLES-1:0] in_list;
  logic [HANDLE_AW-1:0] free_q_next[HANDLES];
  logic [HANDLES-1:0] free_bad_next;
  logic [COUNT_W-1:0] free_n_popped;

  always_ff @(posedge clk) begin
    rs_loses <= {rs_loses[RS_LAST-1:OOT_SEL_OFS+1], view_bad[rs_key[OOT_SEL_OFS]] &&
        held[rs_key[OOT_SEL_OFS]] && !pending[rs_key[OOT_SEL_OFS]] &&
        !lost_entry[rs_key[OOT_SEL_OFS]]};
  end

  assign pop = expo_ord_take && oot_hdl_valid;
  // A closing record of the same handle can still come out between the select and the
  // classification, so the handle must also be held and not returning at the classification.
  assign entry_loss = rs_valid[OOT_CLASS_OFS] && rs_kind[OOT_CLASS_OFS] != RPT_PARTIAL &&
      rs_loses[OOT_CLASS_OFS] && held[rs_key[OOT_CLASS_OFS]] &&
      !pending[rs_key[OOT_CLASS_OFS]] && !lost_entry[rs_key[OOT_CLASS_OFS]];

  always_comb begin
    in_list = '0;
    for (int i = 0; i < HANDLES; i++) begin
      if (i < free_n) begin
        in_list[free_q[i]] = 1'b1;
      end
    end
    free_n_popped = free_n - COUNT_W'(pop);
    for (int i = 0; i < HANDLES; i++) begin
      free_q_next[i]   = pop ? free_q[(i+1)%HANDLES] : free_q[i];
      free_bad_next[i] = pop ? free_bad[(i+1)%HANDLES] : free_bad[i];
      if (expo_rpt_free && free_n_popped == i) begin
        free_q_next[i]   = push_key;
        free_bad_next[i] = csr_inject_free;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !oot_sweep_done) begin
      for (int i = 0; i < HANDLES; i++) begin
        free_q[i] <= HANDLE_AW'(i);
      end
      free_bad   <= '0;
      free_n     <= ALL_HANDLES;
      held       <= '0;
      pending    <= '0;
      touched    <= '0;
      lost_entry <= '0;
      lost_free  <= '0;
      returned   <= '0;
    end else begin
      for (int i = 0; i < HANDLES; i++) begin
        free_q[i] <= free_q_next[i];
      end
      free_bad  <= free_bad_next;
      free_n    <= free_n_popped + COUNT_W'(expo_rpt_free);
      lost_free <= lost_free + COUNT_W'(pop && oot_hdl_perr);
      for (int h = 0; h < HANDLES; h++) begin
        if (expo_rpt_free && push_key == h) begin
          held[h]     <= 1'b0;
          pending[h]  <= 1'b0;
          returned[h] <= 1'b1;
        end else if (expo_ord_commit && head_key == h) begin
          held[h] <= 1'b1;
        end
        if (oot_rpt_valid && oot_rpt_close && rec_key == h) begin
          pending[h] <= 1'b1;
        end
        if (entry_loss && rs_key[OOT_CLASS_OFS] == h) begin
          lost_entry[h] <= 1'b1;
        end
        if (rpt_named[h]) begin
          touched[h] <= 1'b1;
        end else if (expo_ord_commit && head_key == h) begin
          touched[h] <= 1'b0;
        end
      end
    end
  end

  // Read-back expectation: every write up to the cycle before done.
  logic [WORD_W-1:0] rdbk_expect;
  logic              rdbk_last_q;

  always_ff @(posedge clk) begin
    rdbk_expect <= view[cmd_key];
    rdbk_last_q <= u_dut.rdbk_a4;
  end

  // INPUT RULES
  // Reports come from the framer after the sweep, and a report that passes framing has four
  // beats, so it follows the previous report of any verdict by at least 4 cycles. Orders
  // start after the sweep, at least 8 cycles apart, and are decided at j32. Handles come back
  // only from closing records, at most one every 2 cycles (report arrivals are EXPO_GAP
  // apart). The register block holds an in-range command until done and drops it for at
  // least one cycle. A commit may open only a handle whose order is open and that no report
  // has named since the order took it, so it never races a closing report.
  logic       req_q;
  logic       done_q;
  logic       rdbk_q;
  logic [15:0] index_q;
  logic [141:0] wdata_q;
  logic        inject_q;

  always_ff @(posedge clk) begin
    req_q    <= rst_n && csr_oot_req;
    done_q   <= oot_cmd_done;
    rdbk_q   <= csr_oot_rdbk;
    index_q  <= csr_oot_index;
    wdata_q  <= csr_oot_wdata;
    inject_q <= csr_oot_inject;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!xrx_rpt_valid && !rx_job_valid && !expo_ord_take && !expo_rpt_free &&
              !csr_oot_req);
    end else begin
      assume (!xrx_rpt_valid || oot_sweep_done);
      assume (!(xrx_rpt_valid && xrx_rpt_verdict == XRV_OK) || rpt_recent == '0);
      assume (!rx_job_valid || (oot_sweep_done && since_job >= JOB_GAP));
      assume (!expo_ord_take || job_decide);
      assume (!expo_rpt_free || (pending[push_key] && (expo_rpt_free_handle >> HANDLE_AW) == 0 &&
                                 !push_recent));
      assume (!csr_oot_req || (csr_oot_index >> HANDLE_AW) == 0);
      if (req_q && !done_q) begin
        assume (csr_oot_req && csr_oot_rdbk == rdbk_q && csr_oot_index == index_q &&
                csr_oot_wdata == wdata_q && csr_oot_inject == inject_q);
      end
      if (done_q) begin
        assume (!csr_oot_req);
      end
      assume (!(csr_oot_req && !csr_oot_rdbk && csr_oot_wdata[OOT_OPEN]) ||
              (held[cmd_key] && !touched[cmd_key]));
    end
  end

`ifdef COVER
  // The cover task fixes the data fields, which only narrows the traces it can find.
  always_comb begin
    assume (xrx_rpt_qty == '0 && xrx_rpt_price == '0 && rx_job_acct == '0 && rx_job_instr == '0 &&
            rx_job_qty == '0 && rx_job_price == '0 && rx_job_settle == '0 && ins_issuer == '0 &&
            !rx_job_side && tbl_x_ins_entry == '0 && !tbl_x_ins_perr &&
            csr_oot_wdata[OOT_W-1:OOT_OPEN+1] == '0);
  end
`endif

  // UNIT STATE SEEN AS A LIST AND A TABLE
  // The list position k is prefetch entry k, then the word in flight from the RAM, then the
  // RAM words from the read pointer on. The newest entry of a handle is the waiting order
  // entry, else the newer buffered write, else the RAM word.
  logic [FREE_W:0] list_word[HANDLES];
  logic [FREE_W:0] model_word[HANDLES];
  logic [WORD_W-1:0] newest[HANDLES];
  logic [1:0] pf_level;
  logic rd_pend;
  logic [COUNT_W-1:0] ram_count;

  assign pf_level  = u_dut.u_free.pf_level;
  assign rd_pend   = u_dut.u_free.rd_pend;
  assign ram_count = u_dut.u_free.ram_count;

  always_comb begin
    for (int k = 0; k < HANDLES; k++) begin
      if (k < pf_level) begin
        list_word[k] = {u_dut.u_free.pf_perr[k], u_dut.u_free.pf_handle[k]};
      end else if (rd_pend && k == pf_level) begin
        list_word[k] = {^u_dut.u_free.ram_rdata, u_dut.u_free.ram_rdata[FREE_W-1:0]};
      end else begin
        list_word[k] = {^u_dut.u_free.u_ram.g_flops.mem[HANDLE_AW'(u_dut.u_free.head_ptr + k -
            pf_level - rd_pend)], u_dut.u_free.u_ram.g_flops.mem[HANDLE_AW'(
            u_dut.u_free.head_ptr + k - pf_level - rd_pend)][FREE_W-1:0]};
      end
      model_word[k] = {free_bad[k], FREE_W'(free_q[k])};
    end
    for (int h = 0; h < HANDLES; h++) begin
      newest[h] = u_dut.u_ram.g_flops.mem[h];
      if (u_dut.u_wbuf.level >= 1 && u_dut.u_wbuf.entry_key[0] == h) begin
        newest[h] = u_dut.u_wbuf.entry_data[0];
      end
      if (u_dut.u_wbuf.level >= 2 && u_dut.u_wbuf.entry_key[1] == h) begin
        newest[h] = u_dut.u_wbuf.entry_data[1];
      end
      if (u_dut.ord_valid && u_dut.ord_key == h) begin
        newest[h] = u_dut.ord_word;
      end
    end
  end

  function automatic int count_ones(input logic [HANDLES-1:0] bits);
    count_ones = 0;
    for (int h = 0; h < HANDLES; h++) begin
      count_ones = count_ones + int'(bits[h]);
    end
  endfunction

  logic list_matches;
  logic list_distinct;
  logic table_matches;
  logic list_closed;
  logic open_held;
  logic lost_dead;

  always_comb begin
    list_matches  = 1'b1;
    list_distinct = 1'b1;
    for (int i = 0; i < HANDLES; i++) begin
      if (i < free_n) begin
        list_matches = list_matches && list_word[i] == model_word[i];
        list_distinct = list_distinct && !held[free_q[i]];
        for (int j = i + 1; j < HANDLES; j++) begin
          if (j < free_n) begin
            list_distinct = list_distinct && free_q[i] != free_q[j];
          end
        end
      end
    end
    table_matches = 1'b1;
    list_closed   = 1'b1;
    open_held     = 1'b1;
    lost_dead     = 1'b1;
    for (int h = 0; h < HANDLES; h++) begin
      table_matches = table_matches && newest[h] == view[h];
      list_closed   = list_closed && !((in_list[h] || pending[h]) && view_open[h]);
      open_held     = open_held && (!view_open[h] || held[h]);
      lost_dead     = lost_dead && (!lost_entry[h] || view_bad[h] || !view_open[h]);
    end
  end

  // A report in flight holds its handle, the open and parity state its select saw, and from
  // then on a held handle that is not returning; a closing one has closed the entry once its
  // write-back (or the commit that replaced it) has been made.
  logic report_regs;

  always_comb begin
    report_regs = 1'b1;
    for (int k = RS_FIRST; k <= OOT_CLASS_OFS; k++) begin
      if (rs_valid[k]) begin
        report_regs = report_regs && u_dut.rpt_handle == HANDLE_W'(rs_key[k]) &&
            u_dut.rpt_kind == rs_kind[k] && touched[rs_key[k]];
      end
    end
    for (int k = OOT_SEL_OFS + 1; k <= OOT_CLASS_OFS; k++) begin
      if (rs_valid[k]) begin
        report_regs = report_regs && u_dut.entry_bad_a5 == rs_bad[k] &&
            u_dut.entry_a5[OOT_OPEN] == rs_open[k] &&
            (!rs_loses[k] || (rs_bad[k] && (view_bad[rs_key[k]] || !view_open[rs_key[k]]))) &&
            (!rs_open[k] || rs_bad[k] ||
             (held[rs_key[k]] && !pending[rs_key[k]] && !lost_entry[rs_key[k]])) &&
            (!u_dut.rpt_cancel || !rs_open[k] || rs_bad[k] || !view_open[rs_key[k]]);
      end
    end
    if (u_dut.rpt_wr_valid) begin
      report_regs = report_regs && rs_valid[OOT_WR_OFS] && u_dut.rec_stage[OOT_WR_OFS] &&
          u_dut.rpt_wr_entry[OOT_OPEN] == !oot_rpt_close;
    end
    for (int k = OOT_WR_OFS; k < XQ_OFS; k++) begin
      if (u_dut.rec_stage[k]) begin
        report_regs = report_regs && rs_valid[k] && u_dut.rec_handle == HANDLE_W'(rs_key[k]) &&
            held[rs_key[k]] && !pending[rs_key[k]] && !lost_entry[rs_key[k]] && touched[rs_key[k]] &&
            (!oot_rpt_close || (k == OOT_WR_OFS && u_dut.rpt_wr_valid) ||
             !view_open[rs_key[k]]);
      end
    end
    if (oot_rpt_valid) begin
      report_regs = report_regs && rs_valid[XQ_OFS] && rec_key == rs_key[XQ_OFS] &&
          (!oot_rpt_close || !view_open[rec_key]);
    end
  end

  // The timelines keep the input spacing: orders at least JOB_GAP apart with since_job
  // naming the newest, reports that read the table at least REPORT_BEATS apart.
  logic timelines_spaced;

  always_comb begin
    timelines_spaced = since_job != 4'd0;
    for (int i = 1; i <= J_DECIDE + 2; i++) begin
      for (int j = i + 1; j <= J_DECIDE + 2 && j < i + JOB_GAP; j++) begin
        timelines_spaced = timelines_spaced && !(job_at[i] && job_at[j]);
      end
    end
    for (int k = 1; k < 15; k++) begin
      if (since_job == k) begin
        timelines_spaced = timelines_spaced && job_at[k];
      end
      if (since_job > k) begin
        timelines_spaced = timelines_spaced && !job_at[k];
      end
    end
    for (int i = RS_FIRST; i <= RS_LAST; i++) begin
      for (int j = i + 1; j <= RS_LAST && j < i + REPORT_BEATS; j++) begin
        timelines_spaced = timelines_spaced && !(rs_valid[i] && rs_valid[j]);
      end
    end
    for (int k = RS_FIRST; k < RS_FIRST + REPORT_BEATS - 1; k++) begin
      if (rs_valid[k]) begin
        timelines_spaced = timelines_spaced && rpt_recent[k-RS_FIRST];
      end
    end
  end

  // During the sweep the unit is as reset left it, and the words below the sweep address
  // hold a closed entry and handle i.
  logic sweep_state;

  always_comb begin
    sweep_state = u_dut.u_free.head_ptr == '0 && u_dut.u_free.tail_ptr == '0 &&
        ram_count == '0 && u_dut.u_free.total == '0 && pf_level == '0 && !rd_pend &&
        u_dut.u_wbuf.level == '0 && !u_dut.ord_valid && u_dut.job_stage == '0 &&
        u_dut.rd_stage == '0 && u_dut.rec_stage == '0 && !oot_rpt_valid && !u_dut.rpt_wr_valid &&
        !u_dut.fwd_valid && !u_dut.cmd_issued && !u_dut.rdbk_a3 && !u_dut.rdbk_a4 &&
        !oot_cmd_done && job_at == '0 && commit_at == '0 && rs_valid == '0 && since_job == 4'd15;
    for (int h = 0; h < HANDLES; h++) begin
      if (h < u_dut.sweep_addr) begin
        sweep_state = sweep_state && u_dut.u_ram.g_flops.mem[h] == '0 &&
            u_dut.u_free.u_ram.g_flops.mem[h] == {^HANDLE_AW'(h), FREE_W'(h)};
      end
    end
  end

  // PROPERTIES
  always_comb begin
`ifndef COVER
    if (rst_n && !oot_sweep_done) begin
      ap_sweep : assert (sweep_state);
    end
`endif
    if (rst_n && oot_sweep_done) begin
`ifndef COVER
      // one open order per handle: an order takes only a handle that nobody holds, no free
      // or returning handle has an open entry, and every record names a held handle
      ap_take_free : assert (!expo_ord_commit || ((oot_hdl_head >> HANDLE_AW) == 0 &&
                                                  !held[head_key]));
      ap_list_closed : assert (list_closed);
      ap_record_held : assert (!oot_rpt_valid || ((oot_rpt_handle >> HANDLE_AW) == 0 &&
                                                  held[rec_key] && !pending[rec_key] &&
                                                  !lost_entry[rec_key]));

      // nothing lost or duplicated: the head is the model's head with its parity state, the
      // count is the model's, no push finds the list full, and free, open, returning and lost
      // handles add up to the handle count
      ap_head_order : assert (!oot_hdl_valid || (free_n != 0 &&
          oot_hdl_head == FREE_W'(free_q[0]) && oot_hdl_perr == free_bad[0]));
      ap_free_count : assert (oot_free_count == 15'(free_n));
      ap_push_room : assert (!expo_rpt_free || free_n < ALL_HANDLES);
      ap_conserved : assert (int'(oot_free_count) + count_ones(held & ~pending & ~lost_entry) +
          count_ones(pending) + int'(lost_free) + count_ones(lost_entry) == HANDLES);
      ap_list_distinct : assert (list_distinct);
      ap_list_words : assert (list_matches);

      // read-modify-write: a report's select sees every write made up to a + 3, and the
      // write-back goes to the report's own handle
      ap_rmw_newest : assert (!rs_valid[OOT_SEL_OFS] ||
          (u_dut.sel_word == view[rs_key[OOT_SEL_OFS]] &&
           u_dut.sel_bad == view_bad[rs_key[OOT_SEL_OFS]]));
      ap_write_key : assert (!u_dut.rpt_push ||
          (rs_valid[OOT_WR_OFS] && u_dut.rpt_wr_key == rs_key[OOT_WR_OFS]));
      ap_readback_newest : assert (!(oot_cmd_done && csr_oot_rdbk) ||
          (oot_cmd_rdata == rdbk_expect[OOT_W-1:0] && oot_cmd_rperr == ^rdbk_expect));

      // lemmas that make the proof inductive
      ap_table : assert (table_matches);
      ap_open_held : assert (open_held);
      ap_lost_dead : assert (lost_dead);
      ap_pending_held : assert ((pending & ~held) == '0 && (lost_entry & ~held) == '0 &&
          (pending & lost_entry) == '0 && (pending & ~touched) == '0 &&
          (lost_entry & ~touched) == '0);
      ap_model_count : assert (int'(free_n) + count_ones(held) + int'(lost_free) == HANDLES);
      ap_list_count : assert (free_n <= ALL_HANDLES && ram_count <= ALL_HANDLES &&
          u_dut.u_free.total == free_n &&
          u_dut.u_free.total == ram_count + COUNT_W'(rd_pend) + COUNT_W'(pf_level) &&
          pf_level + 2'(rd_pend) <= 2'(FREE_PREFETCH) &&
          u_dut.u_free.tail_ptr == HANDLE_AW'(u_dut.u_free.head_ptr + ram_count));
      ap_wbuf_level : assert (u_dut.u_wbuf.level < 2'(OOT_WBUF_DEPTH) ||
          (u_dut.u_wbuf.level == 2'(OOT_WBUF_DEPTH) &&
           (rs_valid[RS_FIRST] || rs_valid[RS_FIRST+1] || rs_valid[RS_FIRST+2])));
      ap_job_stage : assert (job_at[J_DECIDE:1] == u_dut.job_stage &&
          (!commit_at[1] || job_at[J_DECIDE+1]) && (!commit_at[2] || job_at[J_DECIDE+2]) &&
          (!u_dut.ord_valid || commit_at[1] || commit_at[2]));
      ap_spacing : assert (timelines_spaced);
      ap_report_stage : assert (u_dut.rd_stage == rs_valid[OOT_CLASS_OFS:RS_FIRST]);
      ap_report_regs : assert (report_regs);
      ap_command_regs : assert (u_dut.cmd_issued == (oot_cmd_done || u_dut.rdbk_a3 || u_dut.rdbk_a4) &&
          (!u_dut.cmd_issued || csr_oot_req) &&
          (!(u_dut.rdbk_a3 || u_dut.rdbk_a4) || csr_oot_rdbk) &&
          (!oot_cmd_done || csr_oot_rdbk == rdbk_last_q));
      ap_forward_reg : assert (!u_dut.fwd_valid || (newest[u_dut.fwd_key] == u_dut.fwd_word &&
                                                    u_dut.fwd_bad == ^u_dut.fwd_word));

`endif

      // reachability
      cp_pop : cover (expo_ord_commit);
      cp_push : cover (expo_rpt_free);
      cp_reuse : cover (expo_ord_commit && returned[head_key]);
      cp_empty : cover (expo_ord_take && !oot_hdl_valid);
      cp_lost_word : cover (pop && oot_hdl_perr);
      cp_forward : cover (rs_valid[OOT_SEL_OFS] && u_dut.sel_fwd && rs_valid[OOT_SEL_OFS+4]);
      cp_lost_entry : cover (oot_cnt_valid && oot_cnt_code == XOUT_ENTRY_PARITY &&
          rs_valid[OOT_WR_OFS] && rs_kind[OOT_WR_OFS] != RPT_PARTIAL && held[rs_key[OOT_WR_OFS]]);
      cp_commit_wins : cover (u_dut.commit_hit);
    end
  end

endmodule
