// Assertions bound into sptr_oe_txfrm.
module sptr_oe_txfrm_checker (
    input logic clk,
    input logic rst_n,

    input logic       sched_go,
    input logic [1:0] sched_cls,
    input logic [2:0] sched_kind,
    input logic [3:0] sched_sess,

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

    input logic head_ctl,
    input logic head_rst,
    input logic head_closed,
    input logic head_lost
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
  // A control frame starts only while its session is where its kind belongs, an RST in CLOSED
  // and every other kind outside it, as the session stands when the frame takes its ACK number.
  a_ctl_incarnation :
  assert property (load && beat_q == 7'd0 && head_ctl |-> head_closed == head_rst);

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
  // A control frame that its session overtook is dropped instead, and is not free to leave.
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
