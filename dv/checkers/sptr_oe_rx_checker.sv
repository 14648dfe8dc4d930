// Assertions bound into sptr_oe_rx.
module sptr_oe_rx_checker #(
    parameter RBUF_AW = 10
) (
    input logic clk,
    input logic rst_n,

    input logic       s_mac_tvalid,
    input logic [7:0] s_mac_tkeep,
    input logic       s_mac_tlast,
    input logic       mac_valid,  // a beat of a frame that receive enable lets in

    input logic               seg_valid,
    input logic [        3:0] seg_sess,
    input logic [        7:0] seg_flags,
    input logic [       10:0] seg_len,
    input logic [       15:0] seg_mss,
    input logic               seg_kept,
    input logic [RBUF_AW-1:0] seg_end,

    input logic       rx_cnt_drop,
    input logic [3:0] rx_cnt_drop_cause,
    input logic       rx_cnt_seg,
    input logic [3:0] rx_cnt_seg_sess,
    input logic       rx_host_valid,
    input logic       rx_host_end,
    input logic       rx_host_commit,

    input logic               rbuf_wr_phase,
    input logic [RBUF_AW-1:0] rbuf_head,
    input logic               rbuf_wr_en,
    input logic [RBUF_AW-1:0] rbuf_wr_addr,

    input logic               word_push,
    input logic               wq_pop,
    input logic [        1:0] wq_count,
    input logic [RBUF_AW-1:0] wr_base
);

  `include "sptr_oe_defs.vh"

  localparam int RING_WORDS = 1 << RBUF_AW;

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT STREAM
  // The MAC's own rules, checked so that a broken environment is reported here.
  a_in_keep_full :
  assert property (s_mac_tvalid && !s_mac_tlast |-> s_mac_tkeep == 8'hFF);
  a_in_keep_last :
  assert property (s_mac_tvalid && s_mac_tlast |->
      s_mac_tkeep != 8'h00 && ((s_mac_tkeep + 8'd1) & s_mac_tkeep) == 8'h00);

  // FATE
  // Every frame let in has exactly one fate, three cycles after its last beat.
  a_fate_time :
  assert property (mac_valid && s_mac_tlast |-> ##3 rx_host_end);
  a_fate_only_after_last :
  assert property (rx_host_end |-> $past(mac_valid && s_mac_tlast, 3));
  a_fate_one :
  assert property (rx_host_end |-> $onehot({seg_valid, rx_cnt_drop, rx_host_commit}));
  a_fate_none_between :
  assert property (!rx_host_end |-> !seg_valid && !rx_cnt_drop && !rx_host_commit);
  a_drop_cause :
  assert property (rx_cnt_drop |-> rx_cnt_drop_cause <= OE_DROP_NO_ROOM);
  a_host_beats :
  assert property (rx_host_valid == $past(mac_valid && rst_n));

  // SEGMENT EVENTS
  a_seg_spacing :
  assert property (seg_valid |=> !seg_valid [* 6]);
  a_rcvd_pulse :
  assert property (rx_cnt_seg == seg_valid);
  a_rcvd_sess :
  assert property (seg_valid |-> rx_cnt_seg_sess == seg_sess);
  a_seg_kept :
  assert property (seg_valid |-> seg_kept == (seg_len != 11'd0));
  a_seg_mss_syn :
  assert property (seg_valid && !seg_flags[OE_TCP_SYN] |-> seg_mss == 16'd0);
  // A kept frame never fills the ring to the head, which would read as empty.
  a_seg_room :
  assert property (seg_valid && seg_kept |-> seg_end != rbuf_head);
  a_base_moves_on_keep :
  assert property (wr_base != $past(wr_base) |-> seg_valid && seg_kept && seg_end == wr_base);

  // WRITE QUEUE
  a_wq_no_overflow :
  assert property (word_push |-> wq_count < 2'd2 || wq_pop);
  a_wq_range :
  assert property (wq_count <= 2'd2);
  a_wq_pop :
  assert property (wq_pop |-> wq_count != 2'd0);
  a_wr_phase :
  assert property (rbuf_wr_en |-> rbuf_wr_phase);

  // RING WRITES
  // A write lands in the free part of the ring. The last words of a kept frame may be written
  // up to one cycle after its fate moves wr_base, so the bound uses wr_base of two cycles ago.
  logic [RBUF_AW-1:0] base_once;
  logic [RBUF_AW-1:0] base_late;
  logic [RBUF_AW-1:0] wr_offset;
  logic [RBUF_AW-1:0] used_words;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_once <= '0;
      base_late <= '0;
    end else begin
      base_once <= wr_base;
      base_late <= base_once;
    end
  end
  assign wr_offset  = rbuf_wr_addr - rbuf_head;
  assign used_words = base_late - rbuf_head;
  a_wr_free_space :
  assert property (rbuf_wr_en |-> wr_offset >= used_words && wr_offset != RBUF_AW'(RING_WORDS - 1));

endmodule
