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
    input logic       frm_cnt_rtx,
    input logic [3:0] frm_cnt_rtx_sess,
    input logic       frm_rtx_perr,
    input logic [3:0] frm_rtx_perr_sess,
    input logic       frm_fate_valid,

    input logic       sched_go,
    input logic [1:0] sched_cls,
    input logic [2:0] sched_kind,
    input logic [3:0] sched_sess,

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
    input logic       wr_due_clear,
    input logic       wr_owed,
    input logic [2:0] p2_kind,
    input logic [1:0] p2_cls,
    input logic [2:0] p2_ctl_kind,
    input logic       p2_owed,
    input logic       new_owed,
    input logic       frm_ack_take,
    input logic [3:0] frm_ack_sess,
    input logic       frm_sent,
    input logic [3:0] frm_sent_sess,
    input logic [1:0] frm_sent_cls,
    input logic [2:0] frm_sent_kind,

    input logic [             31:0] frm_sent_ack,
    input logic [(32<<SESS_AW)-1:0] ctl_rcv_nxt,

    input logic [(1<<SESS_AW)-1:0] karn_q
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam NS = 1 << SESS_AW;
  localparam SEG_GAP = 7;  // segment events are at least this many cycles apart
  localparam DLV_LAT = 4;  // segment event to its delivery command
  localparam FRAME_GAP = 7;  // the shortest frame has seven beats
  localparam LAND = 8;  // T to the first cycle that shows its commit, the hold's wait included

  // INPUT RULES
  a_seg_spacing :
  assert property (seg_valid |=> !seg_valid [* SEG_GAP - 1]);
  a_cmd_held :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_sess) && $stable(cmd_code));
  a_cmd_ready_valid :
  assert property (cmd_ready |-> cmd_valid);

  // Commits, those of retransmissions included, come at the T of frames, one frame apart.
  wire commit = frm_sent || frm_cnt_rtx;
  wire [SESS_AW-1:0] commit_sess = frm_cnt_rtx ? frm_cnt_rtx_sess[SESS_AW-1:0] :
      frm_sent_sess[SESS_AW-1:0];

  a_commit_spacing :
  assert property (commit |=> !commit [* FRAME_GAP - 1]);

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
      if (commit) sent_take <= take_cycle[commit_sess];
    end
  end

  a_ack_cleared_by_carrier :
  assert property (p2_valid && p2_kind == OE_EK_SENT && p2_owed && !new_owed |->
                   sent_take > owe_cycle[p2_sess]);

  // ANSWERED ACKS
  // A frame of any kind but the SYN that took its ACK number after the last write of its session
  // that owed an ACK, and left sent with the current rcv_nxt, answers every ACK owed. Once its
  // commit has landed the request stays down until a write owes a new ACK.
  longint answer_at[NS];
  wire    answers = commit && frm_sent_ack == ctl_rcv_nxt[32*commit_sess+:32] &&
      !(frm_sent && frm_sent_cls == OE_CLS_CTL && frm_sent_kind == OE_CTL_SYN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (answer_at[i]) answer_at[i] <= -1;
    end else begin
      foreach (answer_at[i]) begin
        if (wr_valid && wr_owe && wr_sess == SESS_AW'(i)) answer_at[i] <= -1;
        else if (answers && commit_sess == SESS_AW'(i) && take_cycle[i] > owe_cycle[i])
          answer_at[i] <= cycle;
      end
    end
  end

  // ACK REQUEST HOLDS
  // txsched masks a request from its go until it falls and serves it again once it rises, so a
  // rise is a new pure ACK. The request of a session does not rise while a pure ACK of it is
  // between its go and the landing of its commit, because that frame answers every ACK owed
  // before its first beat, and a stale one is followed by the rise at its commit. Nor is it up
  // while a frame of the session that took its ACK number after every owing write is on the
  // wire or has its commit on the way, from the cycle of the take, because that frame carries
  // the ACK whether the request was up or down at the take. txsched can pick a pure ACK behind
  // that frame in the take cycle. A message frame or a retransmission that ends unsent ends the
  // second hold.
  bit     [NS-1:0] req_ack_q;
  logic            p2_pure_ack;
  logic            p2_commit;
  bit              wr_pure_q;
  bit              wr_commit_q;
  bit     [NS-1:0] pure_out;
  bit              wire_on;
  int              wire_sess;
  longint          wire_take;
  bit              pend_on;
  bit              pend_arm;
  int              pend_sess;

  assign p2_commit = p2_kind == OE_EK_SENT;
  assign p2_pure_ack = p2_commit && p2_cls == OE_CLS_CTL && p2_ctl_kind == OE_CTL_ACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ack_q   <= '0;
      wr_pure_q   <= 1'b0;
      wr_commit_q <= 1'b0;
      pure_out    <= '0;
      wire_on     <= 1'b0;
      wire_sess   <= 0;
      wire_take   <= -1;
      pend_on     <= 1'b0;
      pend_arm    <= 1'b0;
      pend_sess   <= 0;
    end else begin
      req_ack_q   <= ctl_req_ack;
      wr_pure_q   <= p2_valid && p2_pure_ack;
      wr_commit_q <= p2_valid && p2_commit;
      foreach (pure_out[i]) begin
        if (ctl_state[4*i+:4] == OE_ST_CLOSED) pure_out[i] <= 1'b0;
        else if (sched_go && sched_cls == OE_CLS_CTL && sched_kind == OE_CTL_ACK &&
                 sched_sess == 4'(i))
          pure_out[i] <= 1'b1;
        else if (wr_valid && wr_pure_q && wr_sess == SESS_AW'(i)) pure_out[i] <= 1'b0;
      end
      if (frm_ack_take) begin
        wire_on   <= 1'b1;
        wire_sess <= int'(frm_ack_sess[SESS_AW-1:0]);
        wire_take <= cycle;
      end else if (frm_sent || frm_fate_valid || frm_rtx_done) begin
        wire_on <= 1'b0;
      end
      if (commit) begin
        pend_on   <= 1'b1;
        pend_arm  <= wire_on && wire_sess == int'(commit_sess);
        pend_sess <= int'(commit_sess);
      end else if (wr_valid && wr_commit_q) begin
        pend_on <= 1'b0;
      end
    end
  end

  // The due flag is cleared only with the owed ACK.
  a_ack_due_with_owed :
  assert property (wr_valid && wr_due_clear |-> !wr_owed);

  // KARN'S RULE
  // Only a retransmission that was offered on the wire, sent or with a bad word, sets the flag.
  // A withdrawn one reaches T too but never left.
  genvar karn_index;
  generate
    for (karn_index = 0; karn_index < NS; karn_index = karn_index + 1) begin : g_karn
      a_karn_by_offered :
      assert property ($rose(karn_q[karn_index]) |-> $past(
          (frm_cnt_rtx && frm_cnt_rtx_sess == 4'(karn_index)) ||
          (frm_rtx_perr && frm_rtx_perr_sess == 4'(karn_index))
      ));
    end
  endgenerate

  // SESSION VIEW
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      wire [ 3:0] state = ctl_state[4*sess_index+:4];
      wire [31:0] snd_nxt = frm_snd_nxt[32*sess_index+:32];
      wire [31:0] snd_una = ctl_snd_una[32*sess_index+:32];
      wire [31:0] flight = snd_nxt - snd_una;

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
      // A SYN-ACK opens the session only at ISS + 1 and at the snd_nxt that stage 1 read for it,
      // three cycles before the view shows ESTABLISHED. Before the SYN's T that snd_nxt is the
      // previous incarnation's.
      a_opened_at_snd_nxt :
      assert property ($past(state) == OE_ST_SYN_SENT && state == OE_ST_ESTABLISHED |->
                       snd_una == $past(snd_una) + 32'd1 && snd_una == $past(snd_nxt, 3));
      // Holds with any venue, one that acknowledges a SYN before it was sent included: the
      // session opens with snd_una at snd_nxt, an ACK beyond snd_nxt is dropped, and snd_nxt
      // only moves forward while the session is synchronized.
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

      wire ack_rise = !req_ack_q[sess_index] && ctl_req_ack[sess_index];
      wire take_fresh = frm_ack_take && frm_ack_sess[SESS_AW-1:0] == SESS_AW'(sess_index) &&
          !(wr_valid && wr_owe && wr_sess == SESS_AW'(sess_index));
      wire carried = (wire_on && wire_sess == sess_index && wire_take > owe_cycle[sess_index]) ||
          (pend_on && pend_arm && pend_sess == sess_index && sent_take > owe_cycle[sess_index]);

      a_ack_no_rise_behind_pure_ack :
      assert property (ack_rise |-> !pure_out[sess_index]);
      a_ack_no_rise_under_carrier :
      assert property (ack_rise |-> !carried);
      a_ack_down_under_carrier :
      assert property (take_fresh || carried |-> !ctl_req_ack[sess_index]);
      a_ack_answered :
      assert property (ctl_req_ack[sess_index] |->
                       answer_at[sess_index] < 0 || cycle < answer_at[sess_index] + LAND);
    end
  endgenerate

endmodule
