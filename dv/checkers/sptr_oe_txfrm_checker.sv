// Assertions bound into sptr_oe_txfrm.
module sptr_oe_txfrm_checker #(
    parameter SESS_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       sched_go,
    input logic [1:0] sched_cls,
    input logic [2:0] sched_kind,
    input logic [3:0] sched_sess,
    input logic       sched_spec,

    input logic        frm_ready,
    input logic        csr_tx_en,
    input logic        m_mac_tvalid,
    input logic        m_mac_tready,
    input logic [63:0] m_mac_tdata,
    input logic [ 7:0] m_mac_tkeep,
    input logic        m_mac_tlast,
    input logic        m_mac_tuser,

    input logic        go_take,
    input logic        head_q,
    input logic        tail_q,
    input logic [ 1:0] slot_valid_q,
    input logic [ 1:0] slot_new,
    input logic        head_pay,
    input logic        head_host,
    input logic        started_q,
    input logic        htx_valid,
    input logic        htx_ready,
    input logic        htx_last,
    input logic        htx_perr,
    input logic [15:0] ip_id_q,
    input logic        out_host_q,
    input logic        frm_rtx_done,
    input logic        frm_cnt_host,
    input logic        chunk_beat,
    input logic        pay_valid,
    input logic        out_free,
    input logic        load,
    input logic        load_last,
    input logic        first_q,
    input logic [ 6:0] beat_q,

    input logic                    head_lost,
    input logic                    head_drop,
    input logic [            15:0] head_id,
    input logic [(1<<SESS_AW)-1:0] ctl_closed_next,

    input logic       frm_fate_valid,
    input logic       frm_fate_commit,
    input logic       frm_sent,
    input logic       vrd_take,
    input logic       frm_cnt_valid,
    input logic [3:0] frm_cnt_outcome,
    input logic [3:0] frm_cnt_sess,
    input logic       frm_ev_valid,
    input logic       frm_cnt_rtx,
    input logic       frm_rtx_perr,
    input logic [3:0] frm_rtx_done_sess
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // MAC STREAM
  a_mac_hold :
  assert property (m_mac_tvalid && !m_mac_tready |=> m_mac_tvalid && $stable(
      m_mac_tdata
  ) && $stable(
      m_mac_tkeep
  ) && $stable(
      m_mac_tlast
  ) && $stable(
      m_mac_tuser
  ));
  a_mac_no_gap :
  assert property (m_mac_tvalid && m_mac_tready && !m_mac_tlast |=> m_mac_tvalid);
  a_mac_keep_full :
  assert property (m_mac_tvalid && !m_mac_tlast |-> m_mac_tkeep == 8'hFF);
  a_mac_keep_contiguous :
  assert property (m_mac_tvalid && m_mac_tlast |-> m_mac_tkeep != 8'h00 &&
      ((m_mac_tkeep + 8'd1) & m_mac_tkeep) == 8'h00);
  a_mac_user_last :
  assert property (m_mac_tvalid && m_mac_tuser |-> m_mac_tlast);

  // INCARNATIONS
  // Each slot remembers its frame and whether the session has stood on the wrong side of CLOSED
  // in any cycle from the go to the one in which the first beat is offered: CLOSED for every
  // frame but an RST and a host frame, not CLOSED for an RST. The session as it stands in a
  // cycle is ctl_closed_next of the cycle before.
  localparam NS = 1 << SESS_AW;

  logic [NS-1:0] closed_now_q;
  logic [   1:0] slot_cls_q    [0:1];
  logic [   2:0] slot_kind_q   [0:1];
  logic [   3:0] slot_sess_q   [0:1];
  logic          slot_spec_q   [0:1];
  logic          slot_crossed_q[0:1];

  function automatic logic wrong_side(logic [1:0] cls, logic [2:0] kind, logic closed);
    if (cls == OE_CLS_HOST) return 1'b0;
    if (cls == OE_CLS_CTL) return closed != (kind == OE_CTL_RST);
    return closed;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_now_q      <= '1;
      slot_crossed_q[0] <= 1'b0;
      slot_crossed_q[1] <= 1'b0;
    end else begin
      closed_now_q <= ctl_closed_next;
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_new[slot]) begin
          slot_cls_q[slot] <= sched_cls;
          slot_kind_q[slot] <= sched_kind;
          slot_sess_q[slot] <= sched_sess;
          slot_spec_q[slot] <= sched_spec && sched_cls == OE_CLS_MSG;
          slot_crossed_q[slot] <= wrong_side(
              sched_cls, sched_kind, ctl_closed_next[sched_sess[SESS_AW-1:0]]
          ) || wrong_side(
              sched_cls, sched_kind, closed_now_q[sched_sess[SESS_AW-1:0]]
          );
        end else begin
          slot_crossed_q[slot] <= slot_crossed_q[slot] || wrong_side(
              slot_cls_q[slot], slot_kind_q[slot], ctl_closed_next[slot_sess_q[slot][SESS_AW-1:0]]);
        end
      end
    end
  end

  logic       head_first;
  logic [1:0] head_cls;
  logic       head_crossed;

  assign head_first = load && beat_q == 7'd0;
  assign head_cls = slot_cls_q[head_q];
  assign head_crossed = slot_crossed_q[head_q] || wrong_side(
      head_cls, slot_kind_q[head_q], ctl_closed_next[slot_sess_q[head_q][SESS_AW-1:0]]
  );

  // No first beat of a control frame whose session crossed since its go, and none of a message
  // or retransmission frame whose session was CLOSED in any cycle since its go.
  a_ctl_incarnation :
  assert property (head_first && head_cls == OE_CLS_CTL |-> !head_crossed);
  a_pay_incarnation :
  assert property (head_first && (head_cls == OE_CLS_MSG || head_cls == OE_CLS_RTX) |->
      !head_crossed);

  // A frame leaves its slot unsent only when its session crossed, before its first beat.
  a_drop_crossed :
  assert property (head_drop |-> head_crossed && !started_q && !load);
  a_drop_no_go :
  assert property (head_drop |-> !go_take && slot_valid_q == (2'b01 << head_q));

  // WITHDRAWN FRAMES
  // A withdrawn message resolves in the next cycle exactly as a message resolved CLOSED
  // without a frame: one record, CLOSED, of its session, its verdict taken once when
  // speculative, no commit, no event. A withdrawn retransmission is done in the next cycle and
  // counted nowhere.
  logic [3:0] drop_sess_q;
  logic       drop_msg_q;
  logic       drop_rtx_q;
  logic       drop_spec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_msg_q <= 1'b0;
      drop_rtx_q <= 1'b0;
    end else begin
      drop_msg_q <= head_drop && head_cls == OE_CLS_MSG;
      drop_rtx_q <= head_drop && head_cls == OE_CLS_RTX;
    end
    drop_sess_q <= slot_sess_q[head_q];
    drop_spec_q <= slot_spec_q[head_q];
  end

  a_withdrawn_msg_resolves :
  assert property (drop_msg_q |-> frm_fate_valid && !frm_fate_commit && !frm_sent &&
      frm_cnt_valid && frm_cnt_outcome == OE_OUT_CLOSED && frm_cnt_sess == drop_sess_q &&
      vrd_take == drop_spec_q && !frm_ev_valid);
  a_withdrawn_rtx_done :
  assert property (drop_rtx_q |-> frm_rtx_done && frm_rtx_done_sess == drop_sess_q &&
      !frm_cnt_rtx && !frm_rtx_perr);

  // Every message go meets exactly one resolution: one frm_fate_valid in the cycle after its
  // last beat is loaded or its frame is withdrawn, and none at any other time.
  logic msg_freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msg_freed_q <= 1'b0;
    else msg_freed_q <= (load_last || head_drop) && head_cls == OE_CLS_MSG;
  end

  a_msg_one_fate :
  assert property (frm_fate_valid == msg_freed_q);

  // IDENTIFICATION
  // Frames other than host frames take consecutive identifications on the wire, since a
  // withdrawn frame gives its identification back.
  logic [15:0] last_id_q;
  logic        last_id_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_id_valid_q <= 1'b0;
    end else if (head_first && !head_host) begin
      last_id_valid_q <= 1'b1;
      last_id_q       <= head_id;
    end
  end

  a_ip_id_consecutive :
  assert property (head_first && !head_host && last_id_valid_q |-> head_id == last_id_q + 16'd1);

  // SLOTS
  a_go_when_ready :
  assert property (sched_go |-> $past(frm_ready));
  a_go_slot_free :
  assert property (go_take |-> !slot_valid_q[tail_q]);
  a_not_ready_full :
  assert property (slot_valid_q == 2'b11 |-> !frm_ready);
  a_head_first :
  assert property (slot_valid_q != 2'b00 |-> slot_valid_q[head_q]);
  a_load_head :
  assert property (load |-> slot_valid_q[head_q]);

  // PAYLOAD
  a_no_underrun :
  assert property (slot_valid_q[head_q] && chunk_beat && out_free |-> pay_valid);
  a_chunk_of_payload :
  assert property (chunk_beat |-> head_pay && beat_q >= 7'd6);
  // No payload word outlives its frame, a withdrawn one included.
  a_idle_queue_empty :
  assert property (slot_valid_q == 2'b00 |-> !pay_valid);

  // HOST FRAMES
  // Once a host frame has started, hosttx has a beat whenever the MAC can take one.
  a_host_contiguous :
  assert property (slot_valid_q[head_q] && head_host && started_q && out_free |-> htx_valid);
  a_host_ready_taken :
  assert property (htx_ready |-> htx_valid && head_host && load);
  a_host_last_ends :
  assert property (htx_ready && htx_last |-> load_last);
  a_host_perr_flag :
  assert property (htx_ready && htx_last && htx_perr |=> m_mac_tuser && m_mac_tlast);
  a_host_last_marked :
  assert property (htx_ready && htx_last |=> m_mac_tvalid && m_mac_tlast && out_host_q);
  a_host_counted_once :
  assert property (frm_cnt_host |=> !frm_cnt_host);
  a_host_no_ip_id :
  assert property (sched_go && sched_cls == OE_CLS_HOST |=> $stable(ip_id_q));
  a_other_ip_id :
  assert property (sched_go && sched_cls != OE_CLS_HOST |=> ip_id_q == $past(ip_id_q) + 16'd1);

  // RETRANSMISSIONS
  // Every retransmission go is answered by exactly one done, in go order.
  logic [1:0] rtx_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rtx_open_q <= 2'd0;
    else
      rtx_open_q <= rtx_open_q + {1'b0, sched_go && sched_cls == OE_CLS_RTX} - {1'b0, frm_rtx_done};
  end

  a_rtx_done_after_go :
  assert property (frm_rtx_done |-> rtx_open_q != 2'd0);
  a_rtx_open_bounded :
  assert property (rtx_open_q <= 2'd2);

  logic [3:0] rtx_sess_q[0:1];

  always_ff @(posedge clk) begin
    if (frm_rtx_done) rtx_sess_q[0] <= rtx_sess_q[1];
    if (sched_go && sched_cls == OE_CLS_RTX) begin
      if (rtx_open_q == 2'd0 || (rtx_open_q == 2'd1 && frm_rtx_done)) rtx_sess_q[0] <= sched_sess;
      else rtx_sess_q[1] <= sched_sess;
    end
  end

  a_rtx_done_in_order :
  assert property (frm_rtx_done |-> frm_rtx_done_sess == rtx_sess_q[0]);

  // CONTROL FRAMES
  // A FIN is never launched while another FIN of its session waits in a slot, so the flag
  // read at the go tells the first FIN from one sent again.
  logic [1:0] fin_slot_q;
  logic [3:0] fin_sess_q [0:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_slot_q <= 2'b00;
    end else begin
      if (load_last) fin_slot_q[head_q] <= 1'b0;
      if (go_take) begin
        fin_slot_q[tail_q] <= sched_cls == OE_CLS_CTL && sched_kind == OE_CTL_FIN;
        fin_sess_q[tail_q] <= sched_sess;
      end
    end
  end

  a_fin_one_at_a_time :
  assert property (sched_go && sched_cls == OE_CLS_CTL && sched_kind == OE_CTL_FIN &&
      slot_valid_q[!tail_q] && fin_slot_q[!tail_q] |-> fin_sess_q[!tail_q] != sched_sess);

  // TIMING OF THE SUMS
  // The slot sums settle four cycles after capture and the TCP checksum five cycles after
  // the first beat.
  logic [3:0] age_q[0:1];
  logic [3:0] since_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q[0]      <= 4'd0;
      age_q[1]      <= 4'd0;
      since_first_q <= 4'd0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_new[slot]) age_q[slot] <= 4'd1;
        else if (age_q[slot] != 4'd15) age_q[slot] <= age_q[slot] + 4'd1;
      end
      if (first_q) since_first_q <= 4'd1;
      else if (since_first_q != 4'd15) since_first_q <= since_first_q + 4'd1;
    end
  end

  a_ip_sum_settled :
  assert property (load && beat_q == 7'd3 |-> age_q[head_q] >= 4'd4);
  a_tcp_sum_settled :
  assert property (load && beat_q == 7'd6 |-> since_first_q >= 4'd5 && age_q[head_q] >= 4'd6);
  a_seq_settled :
  assert property (first_q |-> age_q[head_q] >= 4'd2);

  // LATENCY AND BACK TO BACK
  a_idle_go_two_cycles :
  assert property (go_take && sched_cls != OE_CLS_HOST && slot_valid_q == 2'b00 &&
      !m_mac_tvalid ##1 csr_tx_en && !head_lost |->
      ##1 first_q && m_mac_tvalid);
  // A frame that its session overtook is withdrawn instead, and is not free to leave.
  a_back_to_back :
  assert property (m_mac_tvalid && m_mac_tready && m_mac_tlast && slot_valid_q[head_q] &&
      csr_tx_en && (!head_host || htx_valid) && !head_lost |=> m_mac_tvalid && first_q);
  a_no_start_disabled :
  assert property (load && beat_q == 7'd0 |-> csr_tx_en);
  a_first_is_beat_zero :
  assert property (load && beat_q == 7'd0 |=> first_q);
  a_last_frees :
  assert property (load_last |=> !slot_valid_q[$past(head_q)] || $past(slot_new[head_q]));

endmodule
