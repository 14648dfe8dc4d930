// Assertions bound into sptr_oe_rtx.
module sptr_oe_rtx_checker #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                    ctl_rtx_valid,
    input logic [(1<<SESS_AW)-1:0] closed,
    input logic [(1<<SESS_AW)-1:0] rtx_hold,

    input logic                       rtx_fate_rd,
    input logic [SESS_AW+DESC_AW-1:0] rtx_fate_addr,

    input logic               rtx_valid,
    input logic [        3:0] rtx_sess,
    input logic [        9:0] rtx_len,
    input logic [DESC_AW-1:0] rtx_desc,
    input logic [SBUF_AW-1:0] rtx_start,
    input logic [       31:0] rtx_seq,
    input logic [       15:0] rtx_sum,
    input logic               rtx_take,
    input logic               rtx_perr_valid,

    input logic               walk_q,
    input logic [SESS_AW-1:0] walk_sess_q,
    input logic [       31:0] walk_limit_q,
    input logic               walk_one_q,
    input logic               load_q,
    input logic               offer_q,
    input logic [  DESC_AW:0] rd_ptr_q,
    input logic [  DESC_AW:0] head_now,
    input logic [  DESC_AW:0] res_now,
    input logic               walk_pend,

    input logic [ 2*(1<<SESS_AW)-1:0] flight_q,
    input logic                       frm_rtx_done,
    input logic [                3:0] frm_rtx_done_sess,
    input logic [        SESS_AW-1:0] shown_sess_q,
    input logic [                1:0] pin_count_q,
    input logic [SESS_AW+DESC_AW-1:0] pin_old_q,
    input logic                       pin_push,
    input logic                       pin_pop
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam NS = 1 << SESS_AW;
  localparam DESCS = 1 << DESC_AW;

  // OFFER HANDSHAKE
  // An offer keeps its fields while it is shown, leaves with its take, and a new one always
  // follows a cycle without an offer.
  a_offer_stable :
  assert property (rtx_valid && $past(
      rtx_valid
  ) |-> $stable(
      {rtx_sess, rtx_len, rtx_desc, rtx_start, rtx_seq, rtx_sum}
  ));
  a_take_offered :
  assert property (rtx_take |-> $past(rtx_valid));
  a_take_removes :
  assert property (rtx_take |=> !rtx_valid);
  a_offer_open_session :
  assert property (rtx_valid |-> !closed[rtx_sess[SESS_AW-1:0]]);
  a_offer_length :
  assert property (rtx_valid |-> rtx_len >= 10'd1 && rtx_len <= 10'd512);
  // Only segments that start below the limit of the walk are offered.
  logic [31:0] limit_gap;
  assign limit_gap = rtx_seq - walk_limit_q;
  a_offer_below_limit :
  assert property (offer_q && walk_q && !load_q |-> limit_gap[31]);

  // WALK
  // The reclaimer is held for the whole walk, the walk reads only resolved descriptors of its
  // own ring, and at most one request waits per session.
  logic [DESC_AW:0] read_ahead;
  logic [DESC_AW:0] res_ahead;
  assign read_ahead = rd_ptr_q - head_now;
  assign res_ahead  = res_now - head_now;
  a_walk_holds :
  assert property (walk_q |-> rtx_hold[walk_sess_q]);
  a_read_in_walk :
  assert property (rtx_fate_rd |-> walk_q && !load_q && !offer_q &&
      rtx_fate_addr[SESS_AW+DESC_AW-1:DESC_AW] == walk_sess_q);
  // The reclaimer may free the descriptor the walk reads next, never more than a couple ahead
  // of an active walk, and the slot is not reused so soon.
  logic [DESC_AW:0] behind_by;
  assign behind_by = head_now - rd_ptr_q;
  a_read_resolved :
  assert property (rtx_fate_rd |-> read_ahead < res_ahead && res_ahead <= DESCS || behind_by <= 2);
  a_walk_not_pending :
  assert property (walk_q |-> !walk_pend);
  a_one_offer :
  assert property (rtx_take && offer_q && walk_one_q && !ctl_rtx_valid |=> !walk_q);
  a_perr_ends_walk :
  assert property (rtx_perr_valid |-> !walk_q);

  // FRAMES BETWEEN GO AND T
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index++) begin : g_flight
      logic up;
      logic down;
      logic [1:0] count;
      assign up = rtx_take && shown_sess_q == sess_index;
      assign down = frm_rtx_done && frm_rtx_done_sess[SESS_AW-1:0] == sess_index;
      assign count = flight_q[2*sess_index+:2];
      a_flight_no_overflow :
      assert property (up && !down |-> count < 2'd2);
      a_flight_no_underflow :
      assert property (down && !up |-> count != 2'd0);
      a_flight_holds :
      assert property (count != 2'd0 |-> rtx_hold[sess_index]);
    end
  endgenerate

  // PINS
  // Retransmissions reach T in go order, so the oldest pin is the frame that ends.
  a_pin_no_overflow :
  assert property (pin_push && !pin_pop |-> pin_count_q < 2'd2);
  a_pin_done_has_pin :
  assert property (frm_rtx_done |-> pin_count_q != 2'd0);
  a_pin_done_in_order :
  assert property (frm_rtx_done |->
      pin_old_q[SESS_AW+DESC_AW-1:DESC_AW] == frm_rtx_done_sess[SESS_AW-1:0]);

endmodule
