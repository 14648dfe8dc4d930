// Assertions bound into sptr_oe_ctl.
module sptr_oe_ctl_checker #(
    parameter SESS_AW = 4,
    parameter RBUF_AW = 10,
    parameter REC_W   = 193
) (
    input logic clk,
    input logic rst_n,

    input logic               seg_valid,
    input logic [        3:0] seg_sess,
    input logic [       10:0] seg_len,
    input logic               seg_kept,
    input logic [RBUF_AW-1:0] seg_end,

    input logic       cmd_valid,
    input logic [3:0] cmd_sess,
    input logic [1:0] cmd_code,
    input logic       cmd_ready,

    input logic [ (4<<SESS_AW)-1:0] ctl_state,
    input logic [ (1<<SESS_AW)-1:0] ctl_data_ok,
    input logic [ (1<<SESS_AW)-1:0] ctl_send_ok,
    input logic [ (1<<SESS_AW)-1:0] ctl_not_closed,
    input logic [(32<<SESS_AW)-1:0] ctl_snd_una,
    input logic [(32<<SESS_AW)-1:0] frm_snd_nxt,
    input logic [ (1<<SESS_AW)-1:0] ctl_req_ack,
    input logic [ (1<<SESS_AW)-1:0] ctl_req_syn,
    input logic [ (1<<SESS_AW)-1:0] ctl_req_fin,
    input logic [ (1<<SESS_AW)-1:0] ctl_req_rst,
    input logic [ (1<<SESS_AW)-1:0] ctl_req_probe,

    input logic       ctl_rtx_valid,
    input logic [3:0] ctl_rtx_sess,

    input logic       rtx_take,
    input logic [3:0] rtx_sess,
    input logic       frm_rtx_done,
    input logic [3:0] frm_rtx_done_sess,

    input logic               dlv_valid,
    input logic [        3:0] dlv_sess,
    input logic [       10:0] dlv_len,
    input logic [RBUF_AW-1:0] dlv_end,

    input logic       ctl_ev_valid,
    input logic [3:0] ctl_ev_sess,
    input logic [3:0] ctl_ev_code,

    input logic               arb_valid,
    input logic [        2:0] arb_kind,
    input logic [SESS_AW-1:0] arb_sess,
    input logic               p2_valid,
    input logic [SESS_AW-1:0] p2_sess,
    input logic [  REC_W-1:0] p2_rec,
    input logic [  REC_W-1:0] p2_rec_now,
    input logic               wr_valid,
    input logic [SESS_AW-1:0] wr_sess,

    input logic       wr_owe,
    input logic [2:0] p2_kind,
    input logic       p2_owed,
    input logic       new_owed,
    input logic       frm_ack_take,
    input logic [3:0] frm_ack_sess,
    input logic       frm_sent,
    input logic [3:0] frm_sent_sess
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam NS = 1 << SESS_AW;
  localparam SEG_GAP = 7;  // segment events are at least this many cycles apart
  localparam DLV_LAT = 4;  // segment event to its delivery command

  // INPUT RULES
  a_seg_spacing :
  assert property (seg_valid |=> !seg_valid [* SEG_GAP - 1]);
  a_cmd_held :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_sess) && $stable(cmd_code));
  a_cmd_ready_valid :
  assert property (cmd_ready |-> cmd_valid);

  // EVENT PIPELINE
  a_session_spacing :
  assert property (arb_valid && p2_valid |-> arb_sess != p2_sess);
  a_segment_never_held :
  assert property (seg_valid |=> arb_valid && arb_kind == OE_EK_SEGMENT && arb_sess == $past(
      seg_sess[SESS_AW-1:0]
  ));
  a_one_write_per_event :
  assert property (p2_valid |=> wr_valid && wr_sess == $past(p2_sess));
  // The value read in stage 1 is what the session holds once every earlier event is written.
  a_forward :
  assert property (p2_valid |-> p2_rec == p2_rec_now);

  // DELIVERY COMMANDS
  a_dlv_per_kept :
  assert property (seg_valid && seg_kept |-> ##DLV_LAT dlv_valid && dlv_sess == $past(
      seg_sess, DLV_LAT
  ) && dlv_end == $past(
      seg_end, DLV_LAT
  ));
  a_dlv_only_kept :
  assert property (dlv_valid |-> $past(seg_valid && seg_kept, DLV_LAT));
  a_dlv_within_segment :
  assert property (dlv_valid |-> dlv_len <= $past(seg_len, DLV_LAT));

  // EVENTS
  // The event and the state it reports show in the same cycle.
  wire [3:0] ev_state = ctl_state[4*ctl_ev_sess[SESS_AW-1:0]+:4];

  a_event_code :
  assert property (ctl_ev_valid |-> ctl_ev_code inside {OE_EV_OPENED, OE_EV_OPEN_FAILED,
                   OE_EV_PEER_FIN, OE_EV_CLOSED, OE_EV_PEER_RST, OE_EV_RETRY_RESET,
                   OE_EV_PARITY, OE_EV_ABORTED});
  a_event_opened :
  assert property (ctl_ev_valid && ctl_ev_code == OE_EV_OPENED |-> ev_state == OE_ST_ESTABLISHED);
  a_event_peer_fin :
  assert property (ctl_ev_valid && ctl_ev_code == OE_EV_PEER_FIN |-> ev_state == OE_ST_CLOSE_WAIT);
  a_event_closing :
  assert property (ctl_ev_valid && !(ctl_ev_code inside {OE_EV_OPENED, OE_EV_PEER_FIN}) |->
                   ev_state == OE_ST_CLOSED);
  a_rtx_synced :
  assert property (ctl_rtx_valid |-> !(ctl_state[4*ctl_rtx_sess[SESS_AW-1:0]+:4] inside
                   {OE_ST_CLOSED, OE_ST_SYN_SENT}));

  // RETRANSMISSIONS BETWEEN GO AND T
  // Every RTX go reaches T exactly once, and at most three are open per session, the width of
  // session control's count.
  int rtx_open[1<<SESS_AW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (rtx_open[i]) rtx_open[i] <= 0;
    end else begin
      foreach (rtx_open[i]) begin
        rtx_open[i] <= rtx_open[i] + int'(rtx_take && rtx_sess == 4'(i)) -
            int'(frm_rtx_done && frm_rtx_done_sess == 4'(i));
      end
    end
  end

  a_rtx_done_opened :
  assert property (frm_rtx_done |-> rtx_open[frm_rtx_done_sess[SESS_AW-1:0]] > 0 ||
                   (rtx_take && rtx_sess == frm_rtx_done_sess));
  a_rtx_open_bound :
  assert property (rtx_take |-> rtx_open[rtx_sess[SESS_AW-1:0]] < 3);

  // OWED ACKS
  // A commit clears an owed ACK only when its frame took its ACK number after the last write
  // of the session that owed one. A take in cycle q reads what the writes up to q - 1 left.
  longint cycle;
  longint owe_cycle [NS];
  longint take_cycle[NS];
  longint sent_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      foreach (owe_cycle[i]) owe_cycle[i] <= -1;
      foreach (take_cycle[i]) take_cycle[i] <= -1;
      sent_take <= -1;
    end else begin
      cycle <= cycle + 1;
      if (wr_valid && wr_owe) owe_cycle[wr_sess] <= cycle;
      if (frm_ack_take) take_cycle[frm_ack_sess[SESS_AW-1:0]] <= cycle;
      if (frm_sent) sent_take <= take_cycle[frm_sent_sess[SESS_AW-1:0]];
    end
  end

  a_ack_cleared_by_carrier :
  assert property (p2_valid && p2_kind == OE_EK_SENT && p2_owed && !new_owed |->
                   sent_take > owe_cycle[p2_sess]);

  // SESSION VIEW
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      wire [ 3:0] state = ctl_state[4*sess_index+:4];
      wire [31:0] flight = frm_snd_nxt[32*sess_index+:32] - ctl_snd_una[32*sess_index+:32];

      a_state_legal :
      assert property (state <= OE_ST_LAST_ACK);
      a_data_ok_send_ok :
      assert property (ctl_data_ok[sess_index] |-> ctl_send_ok[sess_index]);
      a_not_closed :
      assert property (ctl_not_closed[sess_index] == (state != OE_ST_CLOSED));
      a_ack_synced :
      assert property (ctl_req_ack[sess_index] |-> state != OE_ST_CLOSED && state != OE_ST_SYN_SENT);
      a_syn_sent_state :
      assert property (ctl_req_syn[sess_index] |-> state == OE_ST_SYN_SENT);
      a_una_not_past_nxt :
      assert property (state == OE_ST_ESTABLISHED |-> !flight[31]);
      a_rst_closed :
      assert property (ctl_req_rst[sess_index] |-> state == OE_ST_CLOSED);
      // A probe owed when the FIN leaves stays owed until it is sent.
      a_probe_synced :
      assert property (ctl_req_probe[sess_index] |->
                       !(state inside {OE_ST_CLOSED, OE_ST_SYN_SENT}));
      a_fin_state :
      assert property (ctl_req_fin[sess_index] |-> state inside {OE_ST_ESTABLISHED,
                       OE_ST_CLOSE_WAIT, OE_ST_FIN_WAIT_1, OE_ST_CLOSING, OE_ST_LAST_ACK});
      a_fin_not_data :
      assert property (ctl_req_fin[sess_index] |-> !ctl_data_ok[sess_index]);
    end
  endgenerate

endmodule
