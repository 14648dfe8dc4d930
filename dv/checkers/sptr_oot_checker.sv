// Assertions bound into sptr_oot: forwarding, classification, commands and handle ownership.
module sptr_oot_checker #(
    parameter int HANDLE_AW = 14
) (
    input logic clk,
    input logic rst_n,
    input logic oot_sweep_done,

    input logic        xrx_rpt_valid,
    input logic [ 1:0] xrx_rpt_verdict,
    input logic [ 1:0] xrx_rpt_kind,
    input logic [15:0] xrx_rpt_handle,
    input logic [39:0] xrx_rpt_qty,
    input logic [31:0] xrx_rpt_price,

    input logic rx_job_valid,
    input logic expo_ord_take,
    input logic expo_ord_commit,
    input logic oot_hdl_valid,
    input logic oot_hdl_perr,
    input logic [13:0] oot_hdl_head,

    input logic oot_xlkp_valid,
    input logic [13:0] oot_xlkp_instr,
    input logic oot_rpt_valid,
    input logic [13:0] oot_rpt_handle,
    input logic [11:0] oot_rpt_acct,
    input logic oot_rpt_side,
    input logic [9:0] oot_rpt_issuer,
    input logic [3:0] oot_rpt_outcome,
    input logic oot_rpt_close,
    input logic [39:0] oot_rpt_qty_a,
    input logic [31:0] oot_rpt_price_a,
    input logic [39:0] oot_rpt_qty_b,
    input logic [31:0] oot_rpt_price_b,
    input logic [31:0] oot_rpt_settle,

    input logic expo_rpt_free,
    input logic [13:0] expo_rpt_free_handle,

    input logic csr_oot_req,
    input logic csr_oot_rdbk,
    input logic [15:0] csr_oot_index,
    input logic [141:0] csr_oot_wdata,
    input logic csr_oot_inject,
    input logic oot_cmd_done,
    input logic [141:0] oot_cmd_rdata,
    input logic oot_cmd_rperr,
    input logic csr_inject_free,
    input logic oot_inject_free_used,

    input logic oot_cnt_valid,
    input logic [3:0] oot_cnt_code,
    input logic [14:0] oot_free_count,
    input logic [14:0] oot_lost_count,
    input logic oot_overflow,
    input logic oot_perr_valid,
    input logic [3:0] oot_perr_table,
    input logic [15:0] oot_perr_index,

    // internal
    input logic                 rd_a3,
    input logic                 rd_a4,
    input logic [HANDLE_AW-1:0] rpt_key,
    input logic [        142:0] sel_word,
    input logic                 job_dec,
    input logic [        141:0] ord_entry,
    input logic                 ord_valid,
    input logic                 ord_push,
    input logic                 rpt_push,
    input logic [HANDLE_AW-1:0] rpt_wr_key,
    input logic [        141:0] rpt_wr_entry,
    input logic                 commit_go,
    input logic                 rdbk_go,
    input logic [HANDLE_AW-1:0] cmd_index,
    input logic                 wbuf_push,
    input logic                 wbuf_drain,
    input logic                 wbuf_head_valid
);

  // The include files describe every format, and this checker uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  localparam int DEPTH = 1 << HANDLE_AW;
  localparam int WORD_W = OOT_W + 1;
  localparam int CMD_WAIT_MAX = 9;  // request seen to done, after the sweep

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SWEEP ORDER
  a_no_report_in_sweep :
  assert property (xrx_rpt_valid |-> oot_sweep_done);
  a_no_command_in_sweep :
  assert property (commit_go || rdbk_go |-> oot_sweep_done);
  a_sweep_done_stays :
  assert property (oot_sweep_done |=> oot_sweep_done);

  // REPORT FLOW
  // Every report from the framer leaves as one count at a + 7 or one record at a + 9.
  logic rpt_ok_in;
  assign rpt_ok_in = xrx_rpt_valid && xrx_rpt_verdict == XRV_OK &&
      (xrx_rpt_handle >> HANDLE_AW) == 0;

  a_report_one_outcome :
  assert property (xrx_rpt_valid |-> (##5 oot_cnt_valid) or(##7 oot_rpt_valid));
  a_count_from_report :
  assert property (oot_cnt_valid |-> $past(xrx_rpt_valid, 5));
  a_record_from_report :
  assert property (oot_rpt_valid |-> $past(rpt_ok_in, 7) && !$past(oot_cnt_valid, 2));
  a_drop_framing :
  assert property (xrx_rpt_valid && xrx_rpt_verdict == XRV_FRAMING |->
      ##5 oot_cnt_valid && oot_cnt_code == XOUT_FRAMING);
  a_drop_crc :
  assert property (xrx_rpt_valid && xrx_rpt_verdict == XRV_CRC |->
      ##5 oot_cnt_valid && oot_cnt_code == XOUT_CRC);
  a_drop_range :
  assert property (xrx_rpt_valid && xrx_rpt_verdict == XRV_OK && !rpt_ok_in |->
      ##5 oot_cnt_valid && oot_cnt_code == XOUT_NOT_OPEN);
  a_read_stage :
  assert property (rd_a3 == $past(rpt_ok_in));
  a_lookup_before_record :
  assert property (oot_xlkp_valid |-> ##(XQ_OFS-XLKP_OFS) oot_rpt_valid);
  a_record_after_lookup :
  assert property (oot_rpt_valid |-> $past(oot_xlkp_valid, XQ_OFS - XLKP_OFS));
  a_record_spacing :
  assert property (oot_rpt_valid |=> !oot_rpt_valid [* REPORT_BEATS - 1]);

  // SHADOW TABLE
  // Every write is applied here at the cycle in which it takes effect for a later report: a
  // report write and a commit when they enter the write buffer, an order entry at its
  // decision. A report must select exactly the shadow word as it stood after a + 3.
  logic [WORD_W-1:0] shadow[int];

  function automatic logic [WORD_W-1:0] shadow_word(input int key);
    return shadow.exists(key) ? shadow[key] : '0;
  endfunction

  logic [WORD_W-1:0] exp_word_a4;
  logic [WORD_W-1:0] exp_rdbk;
  logic [1:0] cap_kind;
  logic [39:0] cap_qty;
  logic [31:0] cap_price;
  logic [HANDLE_AW-1:0] cap_key;

  logic rdbk_seen1;
  logic [DEPTH-1:0] shadow_open;  // open flag of every shadow word

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
      rdbk_seen1 <= 1'b0;
      shadow_open = '0;
    end else begin
      rdbk_seen1 <= rdbk_go;
      if (rpt_push) begin
        shadow[int'(rpt_wr_key)] = {^rpt_wr_entry, rpt_wr_entry};
        shadow_open[rpt_wr_key]  = rpt_wr_entry[OOT_OPEN];
      end
      if (commit_go) begin
        shadow[int'(cmd_index)] = {(^csr_oot_wdata) ^ csr_oot_inject, csr_oot_wdata};
        shadow_open[cmd_index]  = csr_oot_wdata[OOT_OPEN];
      end
      if (job_dec && expo_ord_commit) begin
        shadow[int'(oot_hdl_head[HANDLE_AW-1:0])] = {^ord_entry, ord_entry};
        shadow_open[oot_hdl_head[HANDLE_AW-1:0]]  = 1'b1;
      end
      if (rd_a3) begin
        exp_word_a4 <= shadow_word(int'(rpt_key));
      end
      // a read-back selects one cycle after its read, like a report at a + 3
      if (rdbk_seen1) begin
        exp_rdbk <= shadow_word(int'(cmd_index));
      end
      if (rpt_ok_in) begin
        cap_kind  <= xrx_rpt_kind;
        cap_qty   <= xrx_rpt_qty;
        cap_price <= xrx_rpt_price;
        cap_key   <= xrx_rpt_handle[HANDLE_AW-1:0];
      end
    end
  end

  a_rmw_newest :
  assert property (rd_a4 |-> sel_word == exp_word_a4);
  a_rmw_key :
  assert property (rd_a4 |-> rpt_key == cap_key);

  // REFERENCE CLASSIFICATION
  // From the shadow entry and the report as received, per the report table.
  logic         exp_bad;
  logic         exp_open;
  logic [ 39:0] exp_rem;
  logic         exp_applied;
  logic         exp_close;
  logic [  3:0] exp_outcome;
  logic [ 39:0] exp_left;
  logic [141:0] exp_entry;
  logic [141:0] exp_new_entry;

  always_comb begin
    exp_entry = exp_word_a4[141:0];
    exp_bad = ^exp_word_a4;
    exp_open = exp_entry[OOT_OPEN];
    exp_rem = exp_entry[OOT_REM_LSB+:40];
    exp_applied = exp_open && !exp_bad;
    exp_left = exp_rem - cap_qty;
    case (cap_kind)
      RPT_FILL: begin
        exp_close   = 1'b1;
        exp_outcome = (cap_qty > exp_rem) ? XOUT_OVERFILL : XOUT_FILL;
      end
      RPT_PARTIAL: begin
        exp_close   = cap_qty >= exp_rem;
        exp_outcome = (cap_qty > exp_rem) ? XOUT_OVERFILL : XOUT_PARTIAL;
      end
      RPT_CANCEL: begin
        exp_close   = 1'b1;
        exp_outcome = XOUT_CANCEL;
      end
      default: begin
        exp_close   = 1'b1;
        exp_outcome = XOUT_VENUE_REJECT;
      end
    endcase
    exp_new_entry = exp_entry;
    exp_new_entry[OOT_OPEN] = !exp_close;
    exp_new_entry[OOT_REM_LSB+:40] = exp_close ? 40'd0 : exp_left;
  end

  // Expected results held from a + 5 for the write at a + 7 and from a + 7 for the record.
  logic                 hold_applied;
  logic                 hold_bad;
  logic [          1:0] hold_kind;
  logic [        141:0] hold_new_entry;
  logic [        141:0] hold_entry;
  logic [          3:0] hold_outcome;
  logic                 hold_close;
  logic [         39:0] hold_qty_a;
  logic [         39:0] hold_qty_b;
  logic [         31:0] hold_price;
  logic [HANDLE_AW-1:0] hold_key;
  logic [        141:0] rec_entry;
  logic [          3:0] rec_outcome;
  logic                 rec_close;
  logic [         39:0] rec_qty_a;
  logic [         39:0] rec_qty_b;
  logic [         31:0] rec_price;
  logic [HANDLE_AW-1:0] rec_key;

  logic                 rd_a5_seen;
  logic                 rd_a6_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_a5_seen <= 1'b0;
      rd_a6_seen <= 1'b0;
    end else begin
      rd_a5_seen <= rd_a4;
      rd_a6_seen <= rd_a5_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_a4) begin
      hold_applied   <= exp_applied;
      hold_bad       <= exp_bad;
      hold_kind      <= cap_kind;
      hold_new_entry <= exp_new_entry;
      hold_entry     <= exp_entry;
      hold_outcome   <= exp_outcome;
      hold_close     <= exp_close;
      hold_qty_a     <= (cap_kind == RPT_CANCEL || cap_kind == RPT_VENUE_REJECT) ? 40'd0 : cap_qty;
      hold_qty_b     <= exp_close ? 40'd0 : exp_left;
      hold_price     <= cap_price;
      hold_key       <= cap_key;
    end
    if (rd_a6_seen) begin
      rec_entry   <= hold_entry;
      rec_outcome <= hold_outcome;
      rec_close   <= hold_close;
      rec_qty_a   <= hold_qty_a;
      rec_qty_b   <= hold_qty_b;
      rec_price   <= hold_price;
      rec_key     <= hold_key;
    end
  end

  a_lookup_applied :
  assert property (rd_a4 |=> oot_xlkp_valid == hold_applied &&
      (!hold_applied || oot_xlkp_instr == hold_entry[OOT_INSTR_LSB+:14]));
  // A commit of the same handle between the select and the write-back takes the place of
  // the report's write, so the committed entry stands.
  logic cancel_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_seen <= 1'b0;
    end else if (rd_a3) begin
      cancel_seen <= 1'b0;
    end else if (commit_go && (rd_a4 || rd_a5_seen || rd_a6_seen) && cap_key == cmd_index) begin
      cancel_seen <= 1'b1;
    end
  end
  a_write_applied :
  assert property (rd_a4 |-> ##(OOT_WR_OFS-OOT_SEL_OFS) rpt_push == (hold_applied && !cancel_seen));
  a_write_entry :
  assert property (rpt_push |-> rpt_wr_key == hold_key && rpt_wr_entry == hold_new_entry);
  a_drop_class :
  assert property (rd_a4 && !exp_applied |-> ##(OOT_WR_OFS - OOT_SEL_OFS)
      oot_cnt_valid && oot_cnt_code == (hold_bad ? XOUT_ENTRY_PARITY : XOUT_NOT_OPEN));
  a_entry_parity_event :
  assert property (rd_a4 && exp_bad |-> ##(OOT_WR_OFS - OOT_SEL_OFS)
      oot_perr_valid && oot_perr_table == TID_OOT && oot_perr_index == 16'(hold_key));
  a_record :
  assert property (oot_rpt_valid |->
      oot_rpt_handle == 14'(rec_key) && oot_rpt_outcome == rec_outcome &&
      oot_rpt_close == rec_close && oot_rpt_qty_a == rec_qty_a && oot_rpt_qty_b == rec_qty_b &&
      oot_rpt_price_a == rec_price && oot_rpt_acct == rec_entry[OOT_ACCT_LSB+:12] &&
      oot_rpt_side == rec_entry[OOT_SIDE] && oot_rpt_issuer == rec_entry[OOT_ISSUER_LSB+:10] &&
      oot_rpt_price_b == rec_entry[OOT_PRICE_LSB+:32] &&
      oot_rpt_settle == rec_entry[OOT_SETTLE_LSB+:32]);

  // WRITE BUFFER
  int wbuf_level;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_level <= 0;
    end else begin
      wbuf_level <= wbuf_level + int'(wbuf_push) - int'(wbuf_drain);
    end
  end
  a_wbuf_no_overflow :
  assert property (wbuf_level <= OOT_WBUF_DEPTH);
  a_wbuf_no_underflow :
  assert property (wbuf_drain |-> wbuf_level > 0);
  a_wbuf_head :
  assert property (wbuf_head_valid == (wbuf_level != 0));
  a_one_push :
  assert property ($onehot0({rpt_push, ord_push, commit_go}));
  a_order_waits_once :
  assert property (ord_valid && !ord_push |=> ord_push);

  // ORDER DECISION
  a_take_at_decision :
  assert property (expo_ord_take |-> job_dec);
  a_commit_takes_good_head :
  assert property (expo_ord_commit |-> expo_ord_take && oot_hdl_valid && !oot_hdl_perr);
  a_job_spacing :
  assert property (rx_job_valid |=> !rx_job_valid [* ORDER_BEATS - 1]);
  int ctx_level;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_level <= 0;
    end else begin
      ctx_level <= ctx_level + int'(rx_job_valid) - int'(job_dec);
    end
  end
  a_context_room :
  assert property (ctx_level >= 0 && ctx_level <= 4);

  // SOFTWARE COMMAND
  a_done_with_request :
  assert property (oot_cmd_done |-> csr_oot_req);
  a_done_pulse :
  assert property (oot_cmd_done |=> !oot_cmd_done);
  a_request_held :
  assert property (csr_oot_req && !oot_cmd_done |=> csr_oot_req);
  a_command_once :
  assert property (commit_go || rdbk_go |=> !(commit_go || rdbk_go) until_with oot_cmd_done);
  a_command_progress :
  assert property (csr_oot_req && oot_sweep_done && !oot_cmd_done |->
      ##[0:CMD_WAIT_MAX] oot_cmd_done);
  a_readback_data :
  assert property (rdbk_go |-> ##3 oot_cmd_done && oot_cmd_rdata == exp_rdbk[141:0] &&
      oot_cmd_rperr == ^exp_rdbk);

  // PARITY EVENTS
  a_perr_table :
  assert property (oot_perr_valid |-> oot_perr_table == TID_OOT || oot_perr_table == TID_FREE);
  a_perr_index :
  assert property (oot_perr_valid |-> (oot_perr_index >> HANDLE_AW) == 0);

  // HANDLE OWNERSHIP
  // The free list is modelled as a queue in list order, and every handle taken by an order
  // is held until a report returns it. A handle is in exactly one place: the list, held by
  // one open order or a report in flight, or lost to parity.
  int unsigned free_model[$];
  bit free_bad[$];  // injected parity of each queued handle, in list order
  logic [DEPTH-1:0] held;
  logic [DEPTH-1:0] listed;  // in the free list
  logic [DEPTH-1:0] returning;  // closing record seen, push not yet
  logic [DEPTH-1:0] closing;  // closed at classification, push not yet
  logic rec_held;
  logic front_bad;
  logic hold_held;  // the report's handle was held at its select
  int held_count;
  int lost_count;  // handles gone from circulation
  int xlost_count;  // what XLOST must show
  logic entry_lost;
  logic entry_lost_held;
  int free_size;
  int unsigned free_front;
  logic pop;
  logic push_ok;
  logic list_full;

  assign pop = expo_ord_take && oot_hdl_valid;
  // A closing-type report on a corrupt entry is counted in XLOST; it takes a handle out of
  // circulation only when, at the report's select, the handle was held and not already on
  // its way back after an earlier closing report, which is the case the count is meant for.
  // An order can take the handle in the same cycle, after the select.
  assign entry_lost = rd_a6_seen && hold_bad && hold_kind != RPT_PARTIAL;
  assign entry_lost_held = entry_lost && hold_held;
  assign list_full = free_size == DEPTH;
  assign push_ok = expo_rpt_free && !list_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_model.delete();
      free_bad.delete();
      listed      <= '0;
      returning   <= '0;
      closing     <= '0;
      rec_held    <= 1'b0;
      front_bad   <= 1'b0;
      hold_held   <= 1'b0;
      held        <= '0;
      held_count  <= 0;
      lost_count  <= 0;
      xlost_count <= 0;
      free_size   <= 0;
      free_front  <= 0;
    end else begin
      if ($rose(oot_sweep_done)) begin
        for (int h = 0; h < DEPTH; h++) begin
          free_model.push_back(h);
          free_bad.push_back(1'b0);
        end
        listed <= '1;
      end
      if (pop) begin
        listed[oot_hdl_head[HANDLE_AW-1:0]] <= 1'b0;
        void'(free_model.pop_front());
        void'(free_bad.pop_front());
      end
      if (rd_a4) begin
        hold_held <= held[cap_key] && !closing[cap_key];
      end
      if (rd_a6_seen) begin
        rec_held <= hold_held;
      end
      if (rd_a6_seen && hold_applied && hold_close) begin
        closing[hold_key] <= 1'b1;
      end
      if (oot_rpt_valid && oot_rpt_close) begin
        returning[oot_rpt_handle[HANDLE_AW-1:0]] <= 1'b1;
      end
      lost_count  <= lost_count + int'(pop && oot_hdl_perr) + int'(entry_lost_held);
      xlost_count <= xlost_count + int'(pop && oot_hdl_perr) + int'(entry_lost);
      if (entry_lost_held) begin
        held[hold_key] <= 1'b0;
      end
      if (expo_ord_commit) begin
        held[oot_hdl_head[HANDLE_AW-1:0]] <= 1'b1;
      end
      if (expo_rpt_free) begin
        returning[expo_rpt_free_handle[HANDLE_AW-1:0]] <= 1'b0;
        closing[expo_rpt_free_handle[HANDLE_AW-1:0]]   <= 1'b0;
      end
      if (push_ok) begin
        free_model.push_back(int'(expo_rpt_free_handle));
        free_bad.push_back(csr_inject_free);
        held[expo_rpt_free_handle[HANDLE_AW-1:0]]   <= 1'b0;
        listed[expo_rpt_free_handle[HANDLE_AW-1:0]] <= 1'b1;
      end
      held_count <= held_count + int'(expo_ord_commit) - int'(push_ok) - int'(entry_lost_held);
      free_size  <= free_model.size();
      free_front <= (free_model.size() != 0) ? free_model[0] : 0;
      front_bad  <= (free_bad.size() != 0) ? free_bad[0] : 1'b0;
    end
  end

  // No handle in the list, or on its way back to it, has an open entry; a record names only a
  // handle that was held and not already closed at the report's select; the list never holds
  // a handle twice; a popped head fails parity exactly when it was pushed with injection.
  a_list_closed :
  assert property (((listed | returning) & shadow_open) == '0);
  a_record_held :
  assert property (oot_rpt_valid |-> rec_held);
  a_list_distinct :
  assert property (push_ok |-> !listed[expo_rpt_free_handle[HANDLE_AW-1:0]]);
  a_head_parity :
  assert property (pop |-> oot_hdl_perr == front_bad);

  a_head_in_order :
  assert property (pop |-> free_size > 0 && int'(oot_hdl_head) == free_front);
  a_head_not_held :
  assert property (oot_hdl_valid && !oot_hdl_perr |-> !held[oot_hdl_head[HANDLE_AW-1:0]]);
  a_order_handle_free :
  assert property (expo_ord_commit |-> !held[oot_hdl_head[HANDLE_AW-1:0]]);
  a_free_of_held :
  assert property (expo_rpt_free |-> expo_rpt_free_handle < DEPTH &&
      held[expo_rpt_free_handle[HANDLE_AW-1:0]]);
  a_free_no_overflow :
  assert property (expo_rpt_free |-> !list_full);
  a_overflow_flag :
  assert property (expo_rpt_free && list_full |=> oot_overflow);
  a_free_count :
  assert property (oot_sweep_done && !$rose(oot_sweep_done) |-> int'(oot_free_count) == free_size);
  a_lost_count :
  assert property (int'(oot_lost_count) == xlost_count);
  a_handles_conserved :
  assert property (oot_sweep_done && !$rose(
      oot_sweep_done
  ) && !oot_overflow |-> int'(oot_free_count) + held_count + lost_count == DEPTH);
  // The prefetch refills long before the next order, and a handle returned to an empty list
  // is at the head exactly 3 cycles later, which the interface window rests on.
  a_prefetch_refill :
  assert property (pop && free_size > 1 |-> ##[1:4] oot_hdl_valid);
  a_empty_list_return :
  assert property (push_ok && free_size == 0 |-> !oot_hdl_valid ##1 !oot_hdl_valid [* 2] ##1
      oot_hdl_valid && oot_hdl_head == $past(
      expo_rpt_free_handle, 3
  ));
  a_head_perr_with_head :
  assert property (oot_hdl_perr |-> oot_hdl_valid);
  a_head_valid_only_free :
  assert property (oot_hdl_valid |-> free_size > 0);
  // A table-6 event of the same cycle takes the place of the free-list event.
  a_lost_event :
  assert property (pop && oot_hdl_perr |-> ##2 oot_perr_valid);
  a_inject_free :
  assert property (oot_inject_free_used |-> $past(csr_inject_free && push_ok));

endmodule
