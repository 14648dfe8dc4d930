// Assertions bound into sptr_oe_txsched.
module sptr_oe_txsched_checker #(
    parameter SESS_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       lq_valid,
    input logic       lq_complete,
    input logic [3:0] lq_outcome,
    input logic       lq_pop,
    input logic       frm_ready,
    input logic       frm_fate_valid,
    input logic       frm_msg_open,
    input logic       frm_sts_room,

    input logic [(1<<SESS_AW)-1:0] ctl_req_ack,
    input logic [(1<<SESS_AW)-1:0] ctl_req_syn,
    input logic [(1<<SESS_AW)-1:0] ctl_req_fin,
    input logic [(1<<SESS_AW)-1:0] ctl_req_rst,
    input logic [(1<<SESS_AW)-1:0] ctl_req_probe,

    input logic        sched_go,
    input logic [ 1:0] sched_cls,
    input logic [ 3:0] sched_sess,
    input logic [ 2:0] sched_kind,
    input logic        sched_res,
    input logic [ 3:0] sched_res_outcome,
    input logic        sched_ctl_sent,
    input logic [15:0] sched_cyc,

    input logic [1:0] open_count,
    input logic       open_push,
    input logic       open_pop,

    input logic        sched_spec,
    input logic        known_send,
    input logic        known_drop,
    input logic        known_pairing,
    input logic [11:0] wire_left_q,
    input logic [11:0] wire_start,
    input logic [11:0] go_wire,
    input logic        guard_on,
    input logic [11:0] target_rel,
    input logic [ 7:0] csr_spec_delay,

    input logic        lq_stale,
    input logic        rtx_valid,
    input logic        rtx_seen_q,
    input logic [ 3:0] rtx_sess,
    input logic [ 9:0] rtx_len,
    input logic [31:0] rtx_seq,
    input logic        rtx_take,
    input logic        host_valid,
    input logic        host_seen_q,
    input logic [ 9:0] sched_len,
    input logic [31:0] sched_seq,
    input logic        rtx_due,
    input logic        rtx_due_wait,
    input logic        host_due,
    input logic        host_due_wait,
    input logic        frm_queued,
    input logic [ 1:0] frm_queued_cls,
    input logic        frm_withdrawn,
    input logic        head_go,
    input logic        ctl_due_pend,

    input logic [ (1<<SESS_AW)-1:0] ctl_send_ok,
    input logic [(32<<SESS_AW)-1:0] ctl_snd_una,
    input logic [(32<<SESS_AW)-1:0] frm_snd_nxt
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // GO AND RESOLUTION
  a_go_or_res :
  assert property (!(sched_go && sched_res));
  a_no_back_to_back :
  assert property (sched_go || sched_res |=> !sched_go && !sched_res);
  a_go_framer_ready :
  assert property (sched_go |-> $past(frm_ready));
  a_launch_room :
  assert property (sched_go && sched_cls == OE_CLS_MSG || sched_res |-> $past(frm_sts_room));
  a_pop_head :
  assert property (lq_pop |-> lq_valid && lq_complete);
  a_pop_with_message :
  assert property (lq_pop == (sched_res || sched_go && sched_cls == OE_CLS_MSG));
  a_res_in_order :
  assert property (sched_res |-> open_count == 0 && !$past(frm_msg_open));
  a_res_outcome :
  assert property (sched_res |-> sched_res_outcome != OE_OUT_SENT &&
      sched_res_outcome != OE_OUT_LATE && sched_res_outcome != OE_OUT_PARITY);
  a_msg_go_accepted :
  assert property (sched_go && sched_cls == OE_CLS_MSG |-> $past(lq_outcome) == OE_OUT_SENT);

  // OPEN MESSAGE FRAMES
  a_open_no_overflow :
  assert property (open_push |-> open_count < 2 || open_pop);
  a_fate_has_frame :
  assert property (frm_fate_valid |-> open_count != 0);

  // SPECULATIVE HEAD
  // A drop or a wrong tag known at the head stops the go, and a head without its verdict is
  // handed over only when its first beat follows at once.
  a_no_go_on_known_drop :
  assert property (sched_go && sched_cls == OE_CLS_MSG && sched_spec |-> !$past(
      known_drop
  ) && !$past(
      known_pairing
  ));
  a_blind_go_mac_free :
  assert property (sched_go && sched_cls == OE_CLS_MSG && sched_spec && !$past(
      known_send
  ) |-> $past(
      wire_left_q
  ) <= 12'd3);

  // OTHER CLASSES
  // A control, retransmission or host frame starts three cycles after its decision, or it
  // ends on the wire by the launch cycle of a speculative message arriving next cycle. Behind
  // a waiting head it ends on the wire by the head's earliest first beat.
  logic [12:0] left_q, start_q, target_q, limit_q;
  logic guard_q;
  always_ff @(posedge clk) begin
    left_q   <= {1'b0, wire_left_q};
    start_q  <= {1'b0, wire_start};
    target_q <= {1'b0, target_rel};
    limit_q  <= {5'd0, csr_spec_delay} + 13'd1;
    guard_q  <= guard_on;
  end
  a_other_go_mac_free :
  assert property (sched_go && sched_cls != OE_CLS_MSG |->
      left_q <= 13'd3 || left_q + {1'b0, go_wire} <= limit_q);
  a_other_go_guard :
  assert property (sched_go && sched_cls != OE_CLS_MSG && guard_q |->
      start_q + {1'b0, go_wire} <= target_q);

  // WITHDRAWN FRAMES
  // A frame withdrawn before its first beat gives its wire time back: the count then stands
  // where it would without that go. Only the latest go can be withdrawn, and no go is decided
  // while it waits in the framer.
  logic [11:0] left_without_q;  // the count as it would stand without the latest go
  logic        withdrawable_q;  // the latest go has been neither withdrawn nor followed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_without_q <= 12'd0;
      withdrawable_q <= 1'b0;
    end else begin
      if (sched_go) left_without_q <= (wire_left_q != 12'd0) ? wire_left_q - 12'd1 : 12'd0;
      else left_without_q <= (left_without_q != 12'd0) ? left_without_q - 12'd1 : 12'd0;
      if (sched_go) withdrawable_q <= 1'b1;
      else if (frm_withdrawn) withdrawable_q <= 1'b0;
    end
  end
  a_withdrawn_latest_go :
  assert property (frm_withdrawn |-> withdrawable_q && !sched_go);
  a_withdrawn_wire_back :
  assert property (frm_withdrawn |=> wire_left_q == left_without_q);

  // CONTROL FRAMES
  localparam NS = 1 << SESS_AW;
  logic [NS-1:0] ack_q, syn_q, fin_q, rst_q, probe_q;
  always_ff @(posedge clk) begin
    ack_q   <= ctl_req_ack;
    syn_q   <= ctl_req_syn;
    fin_q   <= ctl_req_fin;
    rst_q   <= ctl_req_rst;
    probe_q <= ctl_req_probe;
  end
  logic [NS-1:0] kind_req_q;
  assign kind_req_q = sched_kind == OE_CTL_RST ? rst_q : sched_kind == OE_CTL_SYN ? syn_q :
      sched_kind == OE_CTL_FIN ? fin_q : sched_kind == OE_CTL_ACK ? ack_q : probe_q;
  a_ctl_sent_is_go :
  assert property (sched_ctl_sent == (sched_go && sched_cls == OE_CLS_CTL));
  a_ctl_requested :
  assert property (sched_ctl_sent |-> kind_req_q[sched_sess[SESS_AW-1:0]]);

  // A control request is served once: after its go there is no second go for it until ctl
  // has dropped the request for at least a cycle.
  logic [NS-1:0] served_q[5];
  logic [NS-1:0] req_now [5];
  assign req_now[OE_CTL_ACK]   = ctl_req_ack;
  assign req_now[OE_CTL_SYN]   = ctl_req_syn;
  assign req_now[OE_CTL_FIN]   = ctl_req_fin;
  assign req_now[OE_CTL_RST]   = ctl_req_rst;
  assign req_now[OE_CTL_PROBE] = ctl_req_probe;
  always_ff @(posedge clk or negedge rst_n) begin
    for (int kind = 0; kind < 5; kind++) begin
      if (!rst_n) begin
        served_q[kind] <= '0;
      end else begin
        served_q[kind] <= (served_q[kind] |
            ((sched_ctl_sent && sched_kind == kind) ? NS'(1) << sched_sess[SESS_AW-1:0] : '0)) &
            req_now[kind];
      end
    end
  end
  a_ctl_served_once :
  assert property (sched_ctl_sent |-> !served_q[sched_kind][sched_sess[SESS_AW-1:0]]);

  // RETRANSMISSION AND HOST GOES
  // A go of either class takes an offer shown for two cycles at least, so that its wire time
  // is formed from the offer itself, and a retransmission go carries the offer's fields.
  a_rtx_take_is_go :
  assert property (rtx_take == (sched_go && sched_cls == OE_CLS_RTX));
  a_rtx_go_offered :
  assert property (rtx_take |-> $past(rtx_valid) && $past(rtx_seen_q));
  a_rtx_go_fields :
  assert property (rtx_take |-> sched_sess == $past(
      rtx_sess
  ) && sched_len == $past(
      rtx_len
  ) && sched_seq == $past(
      rtx_seq
  ));
  a_host_go_offered :
  assert property (sched_go && sched_cls == OE_CLS_HOST |-> $past(
      host_valid
  ) && $past(
      host_seen_q
  ));

  // OFFERS WITH DUE FLAGS
  // A due flag comes only with its offer, and a due wait only while no offer is shown. The
  // walker holds no decision past the 8th cycle after the hand-over of the last RTX, MSG or
  // CTL go, and the host FIFO offers the frame behind a HOST go two cycles after the go.
  localparam int DUE_WAIT_MAX = 8;  // cycles after the hand-over
  logic go_host;
  logic handover_go;
  logic [3:0] handover_age_q;  // cycles since the decision of the last such go, saturated
  logic [3:0] handover_age;
  assign go_host = sched_go && sched_cls == OE_CLS_HOST;
  assign handover_go = sched_go && sched_cls != OE_CLS_HOST;
  assign handover_age = handover_go ? 4'd1 : handover_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) handover_age_q <= 4'd15;
    else handover_age_q <= handover_age + 4'(handover_age != 4'd15);
  end

  a_rtx_due_offered :
  assert property (rtx_due |-> rtx_valid);
  a_host_due_offered :
  assert property (host_due |-> host_valid);
  a_rtx_due_wait_no_offer :
  assert property (rtx_due_wait |-> !rtx_valid);
  a_host_due_wait_no_offer :
  assert property (host_due_wait |-> !host_valid);
  a_rtx_due_wait_bounded :
  assert property (rtx_due_wait |-> handover_age <= 4'(DUE_WAIT_MAX));
  a_host_due_wait_after_go :
  assert property (host_due_wait |-> $past(go_host));
  a_host_due_wait_offer :
  assert property (host_due_wait |=> host_valid && host_due);

  // DUE FRAMES FIRST
  // A due frame lets no frame of a higher class go before it, except a speculative head free
  // to leave, and the lowest due class goes first.
  logic spec_go;
  logic rtx_higher_go;
  logic host_higher_go;
  assign spec_go = sched_go && sched_cls == OE_CLS_MSG && sched_spec;
  assign rtx_higher_go = sched_go && (sched_cls == OE_CLS_MSG || sched_cls == OE_CLS_CTL) &&
      !spec_go;
  assign host_higher_go = sched_go && sched_cls != OE_CLS_HOST && !spec_go;

  a_host_due_first :
  assert property (host_higher_go |-> !$past(host_due_wait) && !$past(host_due));
  a_rtx_due_first :
  assert property (rtx_higher_go |-> !$past(rtx_due_wait) && !$past(rtx_due));

  // CONTROL REQUESTS, ONE COUNT EACH
  // A request waits from the cycle it rises to its go and counts the message goes in that
  // time. It starts at one when a message frame was handed over and had not offered its first
  // beat as the wait began. While any waiting request has reached 8, no message other than a
  // speculative head goes, and a control go serves a request that has reached 8.
  localparam int GUARD = 8;
  int waited[5][NS];
  bit waiting_q[5][NS];
  bit waiting_now[5][NS];
  bit msg_go;
  bit start_one;
  bit any_due;
  bit served_due;

  assign msg_go = sched_go && sched_cls == OE_CLS_MSG;
  assign start_one = frm_queued && frm_queued_cls == OE_CLS_MSG;

  always_comb begin
    for (int kind = 0; kind < 5; kind++) begin
      for (int sess = 0; sess < NS; sess++) begin
        waiting_now[kind][sess] = req_now[kind][sess] && !served_q[kind][sess] &&
            !(sched_ctl_sent && sched_kind == kind && sched_sess == 4'(sess));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    for (int kind = 0; kind < 5; kind++) begin
      for (int sess = 0; sess < NS; sess++) begin
        if (!rst_n) begin
          waited[kind][sess]    <= 0;
          waiting_q[kind][sess] <= 1'b0;
        end else begin
          waiting_q[kind][sess] <= waiting_now[kind][sess];
          if (!waiting_now[kind][sess]) waited[kind][sess] <= 0;
          else
            waited[kind][sess] <= (waiting_q[kind][sess] ? waited[kind][sess] : int'(start_one)) +
                int'(msg_go);
        end
      end
    end
  end

  always_comb begin
    any_due = 1'b0;
    for (int kind = 0; kind < 5; kind++)
    for (int sess = 0; sess < NS; sess++)
    if (waiting_q[kind][sess] && req_now[kind][sess] && waited[kind][sess] >= GUARD) any_due = 1'b1;
  end

  // The count the served request had when its go was decided, which no go has changed since.
  int served_count;
  assign served_count = waited[sched_kind][sched_sess[SESS_AW-1:0]];

  a_ctl_guard :
  assert property (msg_go && !sched_spec |-> !$past(any_due));
  a_ctl_due_served :
  assert property (sched_ctl_sent && $past(any_due) |-> served_count >= GUARD);
  // A due candidate dropped by ctl costs one decision, and the next candidate is due and live.
  a_ctl_due_pend_short :
  assert property (ctl_due_pend && !sched_go && !sched_res |=> !ctl_due_pend);

  // NOTHING ELSE HOLDS
  // A head free to leave is handed over or resolved unless a due frame holds the choice.
  a_free_head_leaves :
  assert property (head_go |=> sched_go || sched_res || $past(
      any_due || rtx_due || rtx_due_wait || host_due || host_due_wait
  ));
  // A frame that is not due never goes ahead of a message that is free to leave.
  a_not_due_after_free_head :
  assert property (sched_go && sched_cls != OE_CLS_MSG && $past(
      head_go
  ) |-> (sched_cls == OE_CLS_CTL && $past(
      any_due
  )) || (sched_cls == OE_CLS_RTX && $past(
      rtx_due
  )) || (sched_cls == OE_CLS_HOST && $past(
      host_due
  )));

  // INCARNATIONS
  // A stale head never leaves as a frame. Accepted at intake, and with no drop or wrong tag
  // known, it resolves CLOSED.
  a_msg_go_fresh :
  assert property (sched_go && sched_cls == OE_CLS_MSG |-> !$past(lq_stale));
  a_stale_closed :
  assert property (sched_res && $past(
      lq_stale && lq_outcome == OE_OUT_SENT && !known_drop && !known_pairing
  ) |-> sched_res_outcome == OE_OUT_CLOSED);

  // BYTES IN FLIGHT
  // While a session may send, snd_nxt is never behind snd_una and at most a full 16-bit window
  // and the FIN ahead of it. A session opens only at snd_nxt, and the launch checks keep it.
  localparam logic [31:0] FLIGHT_MAX = 32'd65536;

  for (genvar sess = 0; sess < NS; sess++) begin : g_flight
    logic [31:0] flight;

    assign flight = frm_snd_nxt[32*sess+:32] - ctl_snd_una[32*sess+:32];

    a_flight_bound :
    assert property (ctl_send_ok[sess] |-> flight <= FLIGHT_MAX);
  end

  // CYCLE COUNT
  a_cycle_count :
  assert property ($past(rst_n) |-> sched_cyc == $past(sched_cyc) + 16'd1);

endmodule
