// Session control: the age of each frame's ACK number and the holds of the ACK requests.
module sptr_oe_ctl_ack #(
    parameter SESS_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input wire       sched_go,
    input wire [1:0] sched_cls,
    input wire [2:0] sched_kind,
    input wire [3:0] sched_sess,

    input wire       frm_ack_take,    // a frame takes its ACK number at its first beat
    input wire [3:0] frm_ack_sess,
    input wire       frm_sent,        // a commit, retransmissions included
    input wire [3:0] frm_sent_sess,
    input wire [1:0] frm_sent_cls,
    input wire [2:0] frm_sent_kind,
    input wire       frm_fate_valid,  // a message frame reached T, sent or not
    input wire       frm_rtx_done,    // a retransmission reached T, sent or not

    input wire               owe_valid,    // the write landing now owes an ACK
    input wire [SESS_AW-1:0] owe_sess,
    input wire               commit_issue, // the held commit issues into stage 1

    input wire [(1<<SESS_AW)-1:0] sess_closed,

    output wire                    commit_fresh,  // the commit issuing took its ACK number late
    output wire [(1<<SESS_AW)-1:0] ack_held
);

  `include "sptr_oe_defs.vh"

  localparam NS = 1 << SESS_AW;

  wire [SESS_AW-1:0] go_sess;
  wire [SESS_AW-1:0] take_sess;
  wire [SESS_AW-1:0] sent_sess;
  wire               go_pure;
  wire               sent_pure;
  wire               frame_end;

  assign go_sess   = sched_sess[SESS_AW-1:0];
  assign take_sess = frm_ack_sess[SESS_AW-1:0];
  assign sent_sess = frm_sent_sess[SESS_AW-1:0];
  assign go_pure   = sched_go && sched_cls == OE_CLS_CTL && sched_kind == OE_CTL_ACK;
  assign sent_pure = frm_sent_cls == OE_CLS_CTL && frm_sent_kind == OE_CTL_ACK;
  assign frame_end = frm_sent || frm_fate_valid || frm_rtx_done;

  // FRAME ON THE WIRE
  // Frames take their ACK numbers one at a time, and each started frame reaches T before the
  // next one takes, so one entry follows the frame between its first beat and T. It is fresh
  // while no write of its session has owed an ACK since the take, including a write landing in
  // the cycle of the take, which the frame did not see. A withdrawn frame reaches T without a
  // take and finds the entry empty.
  //
  // A fresh frame holds the request whether it was up or down at the take, and from the take
  // cycle itself. txsched can pick a control frame behind a started head in that cycle, so the
  // request must already be down there to keep a pure ACK from following the frame.
  reg                wire_on_q;
  reg  [SESS_AW-1:0] wire_sess_q;
  reg                wire_fresh_q;
  wire               take_owed;

  assign take_owed = owe_valid && owe_sess == take_sess;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_on_q    <= 1'b0;
      wire_sess_q  <= {SESS_AW{1'b0}};
      wire_fresh_q <= 1'b0;
    end else if (frm_ack_take) begin
      wire_on_q    <= 1'b1;
      wire_sess_q  <= take_sess;
      wire_fresh_q <= !take_owed;
    end else begin
      if (frame_end) begin
        wire_on_q <= 1'b0;
      end
      if (owe_valid && owe_sess == wire_sess_q) begin
        wire_fresh_q <= 1'b0;
      end
    end
  end

  // COMMIT ON ITS WAY
  // The commit waits in the arbiter's holding register, then passes stage 1, stage 2 and the
  // write register, which lands at the end of its cycle. The freshness keeps following the
  // writes until the commit issues; stage 1 reads a write landing in the issue cycle.
  reg                hold_on_q;
  reg  [SESS_AW-1:0] hold_sess_q;
  reg                hold_fresh_q;
  reg                hold_pure_q;
  reg                p2_on_q;
  reg  [SESS_AW-1:0] p2_sess_q;
  reg                p2_fresh_q;
  reg                p2_pure_q;
  reg                wr_on_q;
  reg  [SESS_AW-1:0] wr_sess_q;
  reg                wr_fresh_q;
  reg                wr_pure_q;
  wire               hold_owed;
  wire               sent_owed;

  assign hold_owed = owe_valid && owe_sess == hold_sess_q;
  assign sent_owed = owe_valid && owe_sess == sent_sess;
  assign commit_fresh = hold_fresh_q && !hold_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_on_q    <= 1'b0;
      hold_sess_q  <= {SESS_AW{1'b0}};
      hold_fresh_q <= 1'b0;
      hold_pure_q  <= 1'b0;
      p2_on_q      <= 1'b0;
      p2_sess_q    <= {SESS_AW{1'b0}};
      p2_fresh_q   <= 1'b0;
      p2_pure_q    <= 1'b0;
      wr_on_q      <= 1'b0;
      wr_sess_q    <= {SESS_AW{1'b0}};
      wr_fresh_q   <= 1'b0;
      wr_pure_q    <= 1'b0;
    end else begin
      if (frm_sent) begin
        hold_on_q    <= 1'b1;
        hold_sess_q  <= sent_sess;
        hold_fresh_q <= wire_fresh_q && wire_sess_q == sent_sess && !sent_owed;
        hold_pure_q  <= sent_pure;
      end else begin
        if (commit_issue) begin
          hold_on_q <= 1'b0;
        end
        if (hold_owed) begin
          hold_fresh_q <= 1'b0;
        end
      end

      p2_on_q <= commit_issue;
      p2_sess_q <= hold_sess_q;
      p2_fresh_q <= commit_fresh;
      p2_pure_q <= hold_pure_q;
      wr_on_q <= p2_on_q;
      wr_sess_q <= p2_sess_q;
      wr_fresh_q <= p2_fresh_q;
      wr_pure_q <= p2_pure_q;
    end
  end

  // PURE ACKS
  // A pure ACK takes the ACK number at its first beat, so from its go it answers every ACK
  // owed before that beat, and its request stays held until its commit lands. A stale one
  // then leaves the ACK owed and the request rises again. A pure ACK withdrawn unsent has no
  // commit, and its session is CLOSED.
  reg [NS-1:0] pure_q;

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire take_held;
      wire wire_held;
      wire commit_held;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pure_q[sess_index] <= 1'b0;
        end else if (sess_closed[sess_index]) begin
          pure_q[sess_index] <= 1'b0;
        end else if (go_pure && go_sess == SESS_ID) begin
          pure_q[sess_index] <= 1'b1;
        end else if (wr_on_q && wr_pure_q && wr_sess_q == SESS_ID) begin
          pure_q[sess_index] <= 1'b0;
        end
      end

      // A fresh frame carries every ACK owed, so a deadline passed meanwhile raises nothing
      // until the frame is known to have left unsent. A message frame or a retransmission that
      // ends without a commit ends the hold at its T.
      assign take_held = frm_ack_take && take_sess == SESS_ID &&
          !(owe_valid && owe_sess == SESS_ID);
      assign wire_held = take_held || (wire_on_q && wire_fresh_q && wire_sess_q == SESS_ID);
      assign commit_held = (hold_on_q && hold_fresh_q && hold_sess_q == SESS_ID) ||
          (p2_on_q && p2_fresh_q && p2_sess_q == SESS_ID) ||
          (wr_on_q && wr_fresh_q && wr_sess_q == SESS_ID);

      assign ack_held[sess_index] = pure_q[sess_index] || wire_held || commit_held;
    end
  endgenerate

endmodule
