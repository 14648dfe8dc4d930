// Assertions bound into sptr_oe_rtx.
module sptr_oe_rtx_checker #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                     ctl_rtx_valid,
    input logic [              3:0] ctl_rtx_sess,
    input logic                     ctl_rtx_one,
    input logic [ (1<<SESS_AW)-1:0] closed,
    input logic [(32<<SESS_AW)-1:0] ctl_snd_una,
    input logic [ (1<<SESS_AW)-1:0] rtx_hold,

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
    input logic               rtx_due,
    input logic               rtx_due_wait,

    input logic       sched_go,
    input logic [1:0] sched_cls,
    input logic       sched_spec,
    input logic       frm_queued,
    input logic [1:0] frm_queued_cls,

    input logic                    walk_q,
    input logic [     SESS_AW-1:0] walk_sess_q,
    input logic [            31:0] walk_limit_q,
    input logic                    walk_one_q,
    input logic [(1<<SESS_AW)-1:0] pend_one_q,
    input logic                    load_q,
    input logic                    offer_q,
    input logic                    offer_past_q,
    input logic [       DESC_AW:0] rd_ptr_q,
    input logic [       DESC_AW:0] head_now,
    input logic [       DESC_AW:0] res_now,
    input logic                    walk_pend,
    input logic                    first_q,
    input logic                    c_q,
    input logic                    c_perr_q,
    input logic                    c_dead_q,
    input logic                    c_old_q,
    input logic                    c_acked,
    input logic                    yield_q,
    input logic [(1<<SESS_AW)-1:0] pend_q,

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
  // Only segments that start below the limit of the walk are offered, but for the resend that
  // a fast retransmission met with an expiry owes (see below).
  logic [  31:0] limit_gap;
  logic [NS-1:0] kept_q;
  assign limit_gap = rtx_seq - walk_limit_q;
  a_offer_below_limit :
  assert property (offer_q && walk_q && !load_q |-> limit_gap[31] || kept_q[walk_sess_q]);

  // ACKNOWLEDGED OFFERS
  // An ACK takes effect on snd_una by 8 cycles after its last beat, and the go comes a cycle
  // after the decision. So no go may carry a segment that snd_una of its session covered in
  // the cycle of the decision, and the walker's flag compares the offer with snd_una of its
  // own cycle.
  logic [31:0] offer_end;
  logic [31:0] offer_una;
  logic [31:0] una_gap;
  assign offer_end = rtx_seq + 32'(rtx_len);
  assign offer_una = ctl_snd_una[32*rtx_sess[SESS_AW-1:0]+:32];
  assign una_gap   = offer_una - offer_end;
  a_take_not_acked :
  assert property (rtx_take |-> $past(una_gap[31]));
  a_offer_past_exact :
  assert property (offer_q |-> offer_past_q == !una_gap[31]);
  a_no_take_after_ack :
  assert property (offer_q && offer_past_q |=> !rtx_take);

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

  // STARVATION COUNTS
  // Kept apart from the walker's own count. count_q counts every message and control go since
  // the session began to wait. Once it has reached 8, only an exempt go may come: a
  // speculative message, or a go picked while no hold may run for a due session, either
  // because a due walk passes over segments after the first read of its turn or because that
  // turn's hold has run out or was never armed.
  logic higher_go;
  logic queued_higher;
  logic bound_go;
  logic [NS-1:0] owed;
  logic [NS-1:0] begin_wait;
  logic [NS-1:0] due_chk;
  logic [NS-1:0] due_rise;
  logic walk_due;
  logic pend_due;
  logic pend_due_any;
  logic due_waits;
  logic due_waits_any;
  logic hold_may;
  logic pass_window;
  logic free_window;
  logic free_window_q;
  logic [4:0] count_q[NS];

  assign higher_go = sched_go && (sched_cls == OE_CLS_MSG || sched_cls == OE_CLS_CTL);
  assign queued_higher = frm_queued &&
      (frm_queued_cls == OE_CLS_MSG || frm_queued_cls == OE_CLS_CTL);
  assign bound_go = higher_go && !(sched_cls == OE_CLS_MSG && sched_spec) && !free_window_q;
  assign walk_due = walk_q && due_chk[walk_sess_q];
  assign pend_due = (pend_q & due_chk & ~closed) != '0;
  assign pend_due_any = (pend_q & due_chk) != '0;
  assign pass_window = walk_due && !first_q && !rtx_valid;
  assign free_window = pass_window || (due_waits && !hold_may);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_window_q <= 1'b0;
    else free_window_q <= free_window;
  end

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index++) begin : g_starve
      assign owed[sess_index] = (pend_q[sess_index] || walk_q && walk_sess_q == sess_index) &&
          !closed[sess_index];
      assign begin_wait[sess_index] = !owed[sess_index] && ctl_rtx_valid &&
          ctl_rtx_sess[SESS_AW-1:0] == sess_index && !closed[sess_index];
      assign due_chk[sess_index] = count_q[sess_index] >= 5'(OE_GUARD_FRAMES);
      assign due_rise[sess_index] = owed[sess_index] && higher_go &&
          count_q[sess_index] == 5'(OE_GUARD_FRAMES - 1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[sess_index] <= '0;
        end else if (begin_wait[sess_index]) begin
          count_q[sess_index] <= 5'(queued_higher) + 5'(higher_go);
        end else if (!owed[sess_index]) begin
          count_q[sess_index] <= '0;
        end else if (higher_go && count_q[sess_index] != 5'd31) begin
          count_q[sess_index] <= count_q[sess_index] + 5'd1;
        end
      end

      // No go but an exempt one once the count has reached 8.
      a_starve_bound :
      assert property (bound_go && owed[sess_index] |-> count_q[sess_index] < 5'(OE_GUARD_FRAMES));
    end
  endgenerate

  // The offer's due flag counts every go up to the cycle before.
  a_due_offer :
  assert property (rtx_valid |-> rtx_due == due_chk[rtx_sess[SESS_AW-1:0]]);
  a_due_only_offer :
  assert property (rtx_due |-> rtx_valid);

  // HOLD OF A DUE TURN
  // The go of a hand-over arms a hold: an RTX take, or a higher go that brings an owed session
  // to 8. The next turn to start claims it, and a go in the start cycle arms both that turn and
  // the one after. A go that brings the walked session to 8 arms the walk on and the next turn.
  // The hold may run up to the 8th cycle after the hand-over, a cycle before the go: for a due
  // walk until its first read is decided, and for a due session that waits with no due walk on.
  localparam int unsigned HOLD_MAX = 8;  // cycles after the hand-over
  localparam int unsigned GO_DELAY = 1;  // from the hand-over to its go
  longint unsigned cycle_q;
  longint unsigned spare_cyc_q;  // go of the hand-over no turn has claimed
  longint unsigned turn_cyc_q;  // go of the hand-over the walk on claimed
  longint unsigned turn_cyc_now;
  logic            walk_was_q;
  logic            arm_was_q;
  logic            spare_q;
  logic            spare_now;
  logic            turn_q;
  logic            turn_now;
  logic            started;
  logic            arm_chk;
  logic            walk_hold_may;
  logic            pend_hold_may;

  assign started = walk_q && !walk_was_q;
  assign arm_chk = rtx_take || due_rise != '0;
  assign turn_now = started ? spare_q : turn_q;
  assign turn_cyc_now = started ? spare_cyc_q : turn_cyc_q;
  assign spare_now = spare_q && !(started && !arm_was_q);
  assign walk_hold_may = turn_now && (cycle_q - turn_cyc_now + GO_DELAY <= HOLD_MAX);
  assign pend_hold_may = spare_now && (cycle_q - spare_cyc_q + GO_DELAY <= HOLD_MAX);

  assign due_waits = (walk_due && first_q) || (pend_due && !walk_due);
  assign due_waits_any = (walk_due && first_q) || (pend_due_any && !walk_due);
  assign hold_may = walk_due ? first_q && walk_hold_may : pend_hold_may;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      walk_was_q  <= 1'b0;
      arm_was_q   <= 1'b0;
      spare_q     <= 1'b0;
      spare_cyc_q <= '0;
      turn_q      <= 1'b0;
      turn_cyc_q  <= '0;
    end else begin
      cycle_q    <= cycle_q + 1;
      walk_was_q <= walk_q;
      arm_was_q  <= arm_chk;
      if (arm_chk) begin
        spare_q     <= 1'b1;
        spare_cyc_q <= cycle_q;
      end else begin
        spare_q <= spare_now;
      end
      if (walk_q && due_rise[walk_sess_q]) begin
        turn_q     <= 1'b1;
        turn_cyc_q <= cycle_q;
      end else begin
        turn_q     <= turn_now;
        turn_cyc_q <= turn_cyc_now;
      end
    end
  end

  // rtx_due_wait is exactly the hold: up while a due session waits and its hold may run.
  a_due_shown :
  assert property (due_waits && hold_may |-> rtx_due_wait);
  a_due_wait_cause :
  assert property (rtx_due_wait |-> due_waits_any && hold_may);
  a_due_wait_no_offer :
  assert property (rtx_due_wait |-> !rtx_valid);

  // Two bounds that need none of the model above: rtx_due_wait is low from the 9th cycle after
  // the hand-over of the last RTX take or higher go, and a turn that started with no hand-over
  // since the turn before holds nothing until one comes. since_q counts from the go.
  logic [4:0] since_q;
  logic       handover;
  logic       handover_q;
  logic       handover_seen_q;
  logic       handover_seen_now;
  logic       turn_handover_q;
  logic       turn_handover_now;

  assign handover = rtx_take || higher_go;
  assign handover_seen_now = started ? handover_q : handover_seen_q;
  assign turn_handover_now = started ? handover_seen_q : turn_handover_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q         <= 5'd31;
      handover_q      <= 1'b0;
      handover_seen_q <= 1'b0;
      turn_handover_q <= 1'b0;
    end else begin
      since_q         <= handover ? 5'd1 : since_q + 5'(since_q != 5'd31);
      handover_q      <= handover;
      handover_seen_q <= handover_seen_now || handover;
      turn_handover_q <= turn_handover_now;
    end
  end

  a_due_wait_bounded :
  assert property (rtx_due_wait |-> since_q + 5'(GO_DELAY) <= 5'(HOLD_MAX));
  a_due_wait_after_handover :
  assert property (rtx_due_wait |-> handover_seen_now || (walk_q && turn_handover_now));

  // YIELD
  // No offer of a session that is not due is shown or taken while a due session waits.
  a_not_due_hidden :
  assert property (pend_due && walk_q && !walk_due |-> !rtx_valid);
  a_take_not_due :
  assert property (rtx_take && !$past(rtx_due) |-> !$past(pend_due || walk_due && first_q));

  // A turn's first read is open from the start of the walk until a read of it reaches stage C
  // without a restart. A fast request kept by an expiry's walk does not restart it.
  logic turn_open_q;
  logic req_hit_walk;
  logic keep_hit;
  logic restart;

  assign req_hit_walk = ctl_rtx_valid && walk_q && ctl_rtx_sess[SESS_AW-1:0] == walk_sess_q;
  assign keep_hit = req_hit_walk && ctl_rtx_one && !walk_one_q;
  assign restart = req_hit_walk && !keep_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_open_q <= 1'b0;
    else if (!walk_q) turn_open_q <= 1'b1;
    else if (c_q && !restart) turn_open_q <= 1'b0;
  end

  a_first_read :
  assert property (walk_q |-> first_q == turn_open_q);

  // KEPT FAST RETRANSMISSIONS
  // A fast request that meets an expiry's request or walk of its session, or an expiry that
  // meets a fast request or a fast walk not taken in that cycle, owes a resend wherever the
  // segment starts. kept_q holds that debt until a later take of the walk's offer. A take in
  // the cycle after an expiry restarted a fast walk carries the offer decided before the
  // restart, and it pays the debt too. Meanwhile the first live segment that stage C decides
  // must be offered, unless a restart, a close or a yield comes first. The debt may lapse
  // without a take only when the session closes, a parity error abandons the walk, or the
  // walk has read from the reclaimer's head since the debt up to the last resolved descriptor
  // and found nothing live.
  logic c_live;
  logic [31:0] shown_seq_q;
  logic [31:0] shown_end_q;
  logic [NS-1:0] series_q;  // a take was seen since the walk last started from its head
  logic [31:0] series_end_q[NS];  // end of the latest take
  logic restart_was_q;
  logic wrap_seen;  // the walk reloads from the head with no start or restart

  assign c_live = c_q && !c_perr_q && !c_dead_q && !c_old_q && !c_acked;
  assign wrap_seen = walk_q && walk_was_q && load_q && !restart_was_q;

  always_ff @(posedge clk) begin
    shown_seq_q <= rtx_seq;
    shown_end_q <= offer_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_was_q <= 1'b0;
    else restart_was_q <= restart;
  end

  generate
    for (sess_index = 0; sess_index < NS; sess_index++) begin : g_kept
      logic req_here;
      logic taken;
      logic walk_taken;
      logic expiry_on;
      logic fast_on;
      logic kept_req;
      logic join_req;
      logic join_was_q;
      logic fresh_req;
      logic fresh_was_q;
      logic walk_here;
      logic from_head_q;  // read on from the reclaimer's head since the debt
      logic read_all_q;  // and reached the last resolved descriptor
      logic [31:0] back_gap;
      assign req_here = ctl_rtx_valid && ctl_rtx_sess[SESS_AW-1:0] == sess_index &&
          !closed[sess_index];
      assign taken = rtx_take && shown_sess_q == sess_index;
      assign walk_taken = taken && offer_q;
      assign expiry_on = pend_q[sess_index] && !pend_one_q[sess_index] ||
          walk_q && walk_sess_q == sess_index && !walk_one_q;
      assign fast_on = pend_q[sess_index] && pend_one_q[sess_index] ||
          walk_q && walk_sess_q == sess_index && walk_one_q && !walk_taken;
      assign kept_req = req_here && (ctl_rtx_one ? expiry_on : fast_on);
      assign join_req = req_here && !ctl_rtx_one && walk_q && walk_sess_q == sess_index &&
          walk_one_q && !walk_taken;
      assign fresh_req = req_here && !(ctl_rtx_one && expiry_on);
      assign walk_here = walk_q && walk_sess_q == sess_index;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kept_q[sess_index] <= 1'b0;
          join_was_q <= 1'b0;
        end else begin
          join_was_q <= join_req;
          if (kept_req) kept_q[sess_index] <= 1'b1;
          else if (!owed[sess_index] || walk_taken || taken && join_was_q)
            kept_q[sess_index] <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          from_head_q <= 1'b0;
          read_all_q  <= 1'b0;
        end else if (walk_here && load_q && (kept_q[sess_index] || kept_req)) begin
          from_head_q <= 1'b1;
          read_all_q  <= 1'b0;
        end else if (kept_req || !owed[sess_index]) begin
          from_head_q <= 1'b0;
          read_all_q  <= 1'b0;
        end else if (from_head_q && walk_here && !load_q && rd_ptr_q == res_now) begin
          read_all_q <= 1'b1;
        end
      end

      a_kept_not_lost :
      assert property (kept_q[sess_index] && !owed[sess_index] && !closed[sess_index] &&
          !rtx_perr_valid |-> read_all_q);

      // A request that is not kept starts the walk again from its head, and so does a walk
      // owed again after it ended or one that goes back to pay the debt. A kept request goes
      // on from where the walk stands, so no take of the series goes back to a segment taken
      // before. A take in the cycle after a restart was decided before it, so it belongs to
      // the walk that was restarted.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          series_q[sess_index] <= 1'b0;
          fresh_was_q <= 1'b0;
        end else begin
          fresh_was_q <= fresh_req;
          if (fresh_req || !owed[sess_index] || wrap_seen && walk_sess_q == sess_index)
            series_q[sess_index] <= 1'b0;
          else if (taken && !fresh_was_q) series_q[sess_index] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (taken && !fresh_was_q) series_end_q[sess_index] <= shown_end_q;
      end

      assign back_gap = shown_seq_q - series_end_q[sess_index];
      a_place_forward :
      assert property (taken && series_q[sess_index] && !fresh_was_q |-> !back_gap[31]);
    end
  endgenerate

  a_kept_offers_oldest :
  assert property (walk_q && kept_q[walk_sess_q] && c_live && !restart &&
      !closed[walk_sess_q] && !yield_q |=> offer_q);
  a_kept_no_reload :
  assert property (keep_hit |=> !load_q);
  // A walk goes back to the head on its own only to pay the debt, once it has read past every
  // resolved descriptor.
  a_wrap_owed :
  assert property (wrap_seen |-> kept_q[walk_sess_q] && $past(
      rd_ptr_q == res_now && !offer_q && !c_q && !walk_one_q
  ));

  // FRAMES BETWEEN GO AND T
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
