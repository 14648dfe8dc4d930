// Session control: every session's TCP variables in flops behind a two-stage event pipeline.
module sptr_oe_ctl #(
    parameter SESS_AW = 4,
    parameter RBUF_AW = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [             15:0] csr_ack_delay,
    input wire [             15:0] csr_prescale,
    input wire [             15:0] csr_rto_init,
    input wire [             15:0] csr_rto_min,
    input wire [             15:0] csr_rto_max,
    input wire [              3:0] csr_retry_max,
    input wire [             15:0] csr_time_wait,
    input wire [ (1<<SESS_AW)-1:0] csr_send_en,
    input wire [(32<<SESS_AW)-1:0] csr_iss,
    input wire [(16<<SESS_AW)-1:0] csr_rcv_wnd,

    input  wire       cmd_valid,
    input  wire [3:0] cmd_sess,
    input  wire [1:0] cmd_code,
    output wire       cmd_ready,

    input wire [(1<<SESS_AW)-1:0] sess_rst,
    input wire [(1<<SESS_AW)-1:0] txin_busy,
    input wire [(1<<SESS_AW)-1:0] rtx_hold,

    input wire               seg_valid,
    input wire [        3:0] seg_sess,
    input wire [        7:0] seg_flags,
    input wire [       31:0] seg_seq,
    input wire [       31:0] seg_ack,
    input wire [       15:0] seg_wnd,
    input wire [       10:0] seg_len,
    input wire [       15:0] seg_mss,
    input wire               seg_kept,
    input wire [RBUF_AW+3:0] seg_data,
    input wire [RBUF_AW-1:0] seg_end,

    input wire                     frm_sent,
    input wire [              3:0] frm_sent_sess,
    input wire [              1:0] frm_sent_cls,
    input wire [              2:0] frm_sent_kind,
    input wire [             31:0] frm_sent_ack,
    input wire [             31:0] frm_sent_end,
    input wire [(32<<SESS_AW)-1:0] frm_snd_nxt,
    input wire                     frm_ack_take,
    input wire [              3:0] frm_ack_sess,
    input wire                     frm_fate_valid,
    input wire                     frm_rtx_done,
    input wire [              3:0] frm_rtx_done_sess,
    input wire                     frm_cnt_rtx,
    input wire [              3:0] frm_cnt_rtx_sess,
    input wire                     frm_rtx_perr,
    input wire [              3:0] frm_rtx_perr_sess,
    input wire                     rtx_take,
    input wire [              3:0] rtx_sess,

    input wire       sched_go,
    input wire [1:0] sched_cls,
    input wire [2:0] sched_kind,
    input wire [3:0] sched_sess,

    output wire [ (4<<SESS_AW)-1:0] ctl_state,
    output wire [ (1<<SESS_AW)-1:0] ctl_data_ok,
    output wire [ (1<<SESS_AW)-1:0] ctl_send_ok,
    output wire [ (1<<SESS_AW)-1:0] ctl_not_closed,
    output wire [ (1<<SESS_AW)-1:0] ctl_closed_next,   // CLOSED once this cycle's write lands
    output wire [(32<<SESS_AW)-1:0] ctl_snd_una,
    output wire                     ctl_una_wr_valid,
    output wire [              3:0] ctl_una_wr_sess,
    output wire [             31:0] ctl_una_wr,
    output wire [(16<<SESS_AW)-1:0] ctl_snd_wnd,
    output wire [(16<<SESS_AW)-1:0] ctl_peer_mss,
    output wire [(32<<SESS_AW)-1:0] ctl_rcv_nxt,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_ack,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_syn,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_fin,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_rst,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_probe,

    output reg        ctl_rtx_valid,
    output reg [ 3:0] ctl_rtx_sess,
    output reg [31:0] ctl_rtx_limit,
    output reg        ctl_rtx_one,

    output reg               dlv_valid,
    output reg [        3:0] dlv_sess,
    output reg [RBUF_AW+3:0] dlv_from,
    output reg [       10:0] dlv_len,
    output reg [RBUF_AW-1:0] dlv_end,

    output reg       ctl_ev_valid,
    output reg [3:0] ctl_ev_sess,
    output reg [3:0] ctl_ev_code,
    output reg       ctl_cnt_drop_seg
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_ctl_rec.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam REC_W = CR_REC_W;
  localparam [15:0] ACK_DELAY_MIN = 16'd2;  // the first cycle a new deadline can be compared
  localparam [OE_STAMP_W-1:0] STAMP_ONE = 1;
  localparam ADDR_W = RBUF_AW + 4;
  localparam WALK_WAIT = 3;  // cycles a FIN owed behind a walk waits for rtx_hold to rise

  `include "sptr_oe_sess_port.vh"

  function [ADDR_W-1:0] trim_addr;
    input [10:0] bytes;
    integer bit_index;
    begin
      trim_addr = {ADDR_W{1'b0}};
      for (bit_index = 0; bit_index < 11 && bit_index < ADDR_W; bit_index = bit_index + 1) begin
        trim_addr[bit_index] = bytes[bit_index];
      end
    end
  endfunction

  // CYCLE STAMPS
  // A deadline written by stage 2 is first compared two cycles later, so the shortest delay is
  // two cycles and an ACK due at once uses exactly that.
  reg  [OE_STAMP_W-1:0] cyc_q;
  reg  [OE_STAMP_W-1:0] soon_q;
  reg  [OE_STAMP_W-1:0] later_q;
  reg  [           3:0] retry_max_q;
  wire [          15:0] ack_delay;

  assign ack_delay = (csr_ack_delay < ACK_DELAY_MIN) ? ACK_DELAY_MIN : csr_ack_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_q       <= {OE_STAMP_W{1'b0}};
      soon_q      <= {OE_STAMP_W{1'b0}};
      later_q     <= {OE_STAMP_W{1'b0}};
      retry_max_q <= 4'd1;
    end else begin
      cyc_q       <= cyc_q + STAMP_ONE;
      soon_q      <= cyc_q + 16'd3;
      later_q     <= cyc_q + ack_delay + 16'd1;
      retry_max_q <= (csr_retry_max == 4'd0) ? 4'd1 : csr_retry_max;
    end
  end

  // TIMERS
  wire               tmr_valid;
  wire [SESS_AW-1:0] tmr_sess;
  wire [        3:0] tmr_gen;
  wire               tmr_ready;
  wire [       16:0] tmr_tick;
  reg                wr_valid;
  reg  [SESS_AW-1:0] wr_sess;
  reg  [        2:0] wr_tmr_op;
  reg                wr_tmr_sample;
  reg  [       16:0] wr_tmr_stamp;
  reg  [       16:0] wr_tmr_tick;
  reg  [  REC_W-1:0] wr_rec;

  sptr_oe_ctl_tmr #(
      .SESS_AW(SESS_AW)
  ) u_tmr (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_prescale (csr_prescale),
      .csr_rto_init (csr_rto_init),
      .csr_rto_min  (csr_rto_min),
      .csr_rto_max  (csr_rto_max),
      .csr_time_wait(csr_time_wait),
      .tmr_tick     (tmr_tick),
      .tc_valid     (wr_valid && wr_tmr_op != CR_TOP_NONE),
      .tc_sess      (wr_sess),
      .tc_op        (wr_tmr_op),
      .tc_sample    (wr_tmr_sample),
      .tc_stamp     (wr_tmr_stamp),
      .tc_tick      (wr_tmr_tick),
      .tc_gen       (wr_rec[CR_GEN_LSB+:CR_GEN_W]),
      .tmr_valid    (tmr_valid),
      .tmr_sess     (tmr_sess),
      .tmr_gen      (tmr_gen),
      .tmr_ready    (tmr_ready)
  );

  // PARITY RESETS
  // A reset waits in a flag per session and issues like a command, lowest session first.
  reg     [     NS-1:0] prst_q;
  reg                   prst_valid;
  reg     [SESS_AW-1:0] prst_sess;
  wire                  prst_ready;
  integer               pick_index;

  always @(*) begin
    prst_valid = 1'b0;
    prst_sess  = {SESS_AW{1'b0}};
    for (pick_index = NS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (prst_q[pick_index]) begin
        prst_valid = 1'b1;
        prst_sess  = pick_index[SESS_AW-1:0];
      end
    end
  end

  // COMMITS
  // A retransmission that leaves sent commits like any other frame, so that the ACK number it
  // carried can answer an owed ACK. Its T never meets another frame's, and frm_sent_ack holds its
  // ACK number there too.
  wire       commit_valid;
  wire [3:0] commit_sess;
  wire [1:0] commit_cls;

  assign commit_valid = frm_sent || frm_cnt_rtx;
  assign commit_sess  = frm_cnt_rtx ? frm_cnt_rtx_sess : frm_sent_sess;
  assign commit_cls   = frm_cnt_rtx ? OE_CLS_RTX : frm_sent_cls;

  // ARBITER
  wire               arb_valid;
  wire [        2:0] arb_kind;
  wire [SESS_AW-1:0] arb_sess;
  wire               arb_syn;
  wire               arb_rst;
  wire               arb_ackf;
  wire               arb_fin;
  wire [       31:0] arb_seq;
  wire [       31:0] arb_seq_end;
  wire [       31:0] arb_seq_next;
  wire [       31:0] arb_seq_fin;
  wire [       31:0] arb_seq_wnd;
  wire [       31:0] arb_ack;
  wire [       15:0] arb_wnd;
  wire [       10:0] arb_len;
  wire [       15:0] arb_mss;
  wire               arb_kept;
  wire [RBUF_AW+3:0] arb_data;
  wire [RBUF_AW-1:0] arb_end;
  wire [        1:0] arb_cls;
  wire [        2:0] arb_ctl_kind;
  wire [       31:0] arb_sent_end;
  wire [        3:0] arb_gen;
  wire [        1:0] arb_code;
  reg                wr_owe;
  reg                p2_valid;
  reg  [SESS_AW-1:0] p2_sess;

  sptr_oe_ctl_arb #(
      .SESS_AW(SESS_AW),
      .RBUF_AW(RBUF_AW)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_rcv_wnd  (csr_rcv_wnd),
      .seg_valid    (seg_valid),
      .seg_sess     (seg_sess),
      .seg_flags    (seg_flags),
      .seg_seq      (seg_seq),
      .seg_ack      (seg_ack),
      .seg_wnd      (seg_wnd),
      .seg_len      (seg_len),
      .seg_mss      (seg_mss),
      .seg_kept     (seg_kept),
      .seg_data     (seg_data),
      .seg_end      (seg_end),
      .frm_sent     (commit_valid),
      .frm_sent_sess(commit_sess),
      .frm_sent_cls (commit_cls),
      .frm_sent_kind(frm_sent_kind),
      .frm_sent_ack (frm_sent_ack),
      .frm_sent_end (frm_sent_end),
      .cmd_valid    (cmd_valid),
      .cmd_sess     (cmd_sess),
      .cmd_code     (cmd_code),
      .cmd_ready    (cmd_ready),
      .tmr_valid    (tmr_valid),
      .tmr_sess     (tmr_sess),
      .tmr_gen      (tmr_gen),
      .tmr_ready    (tmr_ready),
      .prst_valid   (prst_valid),
      .prst_sess    (prst_sess),
      .prst_ready   (prst_ready),
      .busy_valid   (p2_valid),
      .busy_sess    (p2_sess),
      .arb_valid    (arb_valid),
      .arb_kind     (arb_kind),
      .arb_sess     (arb_sess),
      .arb_syn      (arb_syn),
      .arb_rst      (arb_rst),
      .arb_ackf     (arb_ackf),
      .arb_fin      (arb_fin),
      .arb_seq      (arb_seq),
      .arb_seq_end  (arb_seq_end),
      .arb_seq_next (arb_seq_next),
      .arb_seq_fin  (arb_seq_fin),
      .arb_seq_wnd  (arb_seq_wnd),
      .arb_ack      (arb_ack),
      .arb_wnd      (arb_wnd),
      .arb_len      (arb_len),
      .arb_mss      (arb_mss),
      .arb_kept     (arb_kept),
      .arb_data     (arb_data),
      .arb_end      (arb_end),
      .arb_cls      (arb_cls),
      .arb_ctl_kind (arb_ctl_kind),
      .arb_sent_end (arb_sent_end),
      .arb_gen      (arb_gen),
      .arb_code     (arb_code)
  );

  // SESSION FLOPS
  wire [REC_W-1:0] rec_arr          [0:NS-1];
  wire [     31:0] snd_nxt_arr      [0:NS-1];
  wire [     31:0] iss_arr          [0:NS-1];
  reg  [   NS-1:0] due_q;
  reg  [   NS-1:0] karn_q;
  wire [   NS-1:0] rtx_busy;
  reg              wr_due_clear;

  // ACK NUMBER AGE AND REQUEST HOLDS
  wire             ack_commit_fresh;
  wire [   NS-1:0] ack_held;

  sptr_oe_ctl_ack #(
      .SESS_AW(SESS_AW)
  ) u_ack (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_go      (sched_go),
      .sched_cls     (sched_cls),
      .sched_kind    (sched_kind),
      .sched_sess    (sched_sess),
      .frm_ack_take  (frm_ack_take),
      .frm_ack_sess  (frm_ack_sess),
      .frm_sent      (commit_valid),
      .frm_sent_sess (commit_sess),
      .frm_sent_cls  (commit_cls),
      .frm_sent_kind (frm_sent_kind),
      .frm_fate_valid(frm_fate_valid),
      .frm_rtx_done  (frm_rtx_done),
      .owe_valid     (wr_valid && wr_owe),
      .owe_sess      (wr_sess),
      .commit_issue  (arb_valid && arb_kind == OE_EK_SENT),
      .sess_closed   (~ctl_not_closed),
      .commit_fresh  (ack_commit_fresh),
      .ack_held      (ack_held)
  );

  // STAGE 1: READ
  // The write stage lands in the session flops at the end of this cycle, so a session written
  // two events back is taken from the write register.
  wire               fwd_hit;
  wire [  REC_W-1:0] rec_read;
  wire               due_read;
  reg  [        2:0] p2_kind;
  reg  [  REC_W-1:0] p2_rec;
  reg                p2_due;
  reg  [       31:0] p2_snd_nxt;
  reg  [       31:0] p2_iss;
  reg                p2_syn;
  reg                p2_rst;
  reg                p2_ackf;
  reg                p2_fin;
  reg  [       31:0] p2_seq;
  reg  [       31:0] p2_seq_end;
  reg  [       31:0] p2_seq_next;
  reg  [       31:0] p2_seq_fin;
  reg  [       31:0] p2_seq_wnd;
  reg  [       31:0] p2_ack;
  reg  [       15:0] p2_wnd;
  reg  [       10:0] p2_len;
  reg  [       15:0] p2_mss;
  reg                p2_kept;
  reg  [RBUF_AW+3:0] p2_data;
  reg  [RBUF_AW-1:0] p2_end;
  reg  [        1:0] p2_cls;
  reg  [        2:0] p2_ctl_kind;
  reg  [       31:0] p2_sent_end;
  reg  [        3:0] p2_gen;
  reg  [        1:0] p2_code;
  reg                p2_karn;
  reg                p2_rtx_busy;
  reg                p2_fresh;
  wire               karn_now;

  assign fwd_hit = wr_valid && wr_sess == arb_sess;
  assign rec_read = fwd_hit ? wr_rec : rec_arr[arb_sess];
  assign due_read = !(fwd_hit && wr_due_clear) && due_q[arb_sess];
  assign karn_now = (frm_cnt_rtx && frm_cnt_rtx_sess[SESS_AW-1:0] == arb_sess) ||
      (frm_rtx_perr && frm_rtx_perr_sess[SESS_AW-1:0] == arb_sess);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= arb_valid;
    end
  end

  always @(posedge clk) begin
    p2_sess     <= arb_sess;
    p2_kind     <= arb_kind;
    p2_rec      <= rec_read;
    p2_due      <= due_read;
    p2_snd_nxt  <= snd_nxt_arr[arb_sess];
    p2_iss      <= iss_arr[cmd_sess[SESS_AW-1:0]];
    p2_syn      <= arb_syn;
    p2_rst      <= arb_rst;
    p2_ackf     <= arb_ackf;
    p2_fin      <= arb_fin;
    p2_seq      <= arb_seq;
    p2_seq_end  <= arb_seq_end;
    p2_seq_next <= arb_seq_next;
    p2_seq_fin  <= arb_seq_fin;
    p2_seq_wnd  <= arb_seq_wnd;
    p2_ack      <= arb_ack;
    p2_wnd      <= arb_wnd;
    p2_len      <= arb_len;
    p2_mss      <= arb_mss;
    p2_kept     <= arb_kept;
    p2_data     <= arb_data;
    p2_end      <= arb_end;
    p2_cls      <= arb_cls;
    p2_ctl_kind <= arb_ctl_kind;
    p2_sent_end <= arb_sent_end;
    p2_gen      <= arb_gen;
    p2_code     <= arb_code;
    p2_karn     <= karn_q[arb_sess] || karn_now;
    p2_rtx_busy <= rtx_busy[arb_sess] || (rtx_take && rtx_sess[SESS_AW-1:0] == arb_sess);
    p2_fresh    <= ack_commit_fresh;
  end

  // STAGE 2: RULES
  wire [REC_W-1:0] new_rec;
  wire             new_due_clear;
  wire             seg_drop;
  wire             seg_take;
  wire             ack_owed;
  wire             ev_valid;
  wire [      3:0] ev_code;
  wire             rtx_valid;
  wire             rtx_one;
  wire             fin_after_walk;
  wire             rtt_start;
  wire [      2:0] tmr_op;
  wire             tmr_sample;
  wire [     10:0] trim;
  wire [     10:0] new_len;

  sptr_oe_ctl_rule #(
      .REC_W(REC_W)
  ) u_rule (
      .p2_kind       (p2_kind),
      .p2_rec        (p2_rec),
      .p2_due        (p2_due),
      .p2_snd_nxt    (p2_snd_nxt),
      .p2_iss        (p2_iss),
      .p2_syn        (p2_syn),
      .p2_rst        (p2_rst),
      .p2_ackf       (p2_ackf),
      .p2_fin        (p2_fin),
      .p2_seq        (p2_seq),
      .p2_seq_end    (p2_seq_end),
      .p2_seq_next   (p2_seq_next),
      .p2_seq_fin    (p2_seq_fin),
      .p2_seq_wnd    (p2_seq_wnd),
      .p2_ack        (p2_ack),
      .p2_wnd        (p2_wnd),
      .p2_len        (p2_len),
      .p2_mss        (p2_mss),
      .p2_cls        (p2_cls),
      .p2_ctl_kind   (p2_ctl_kind),
      .p2_sent_end   (p2_sent_end),
      .p2_gen        (p2_gen),
      .p2_code       (p2_code),
      .p2_karn       (p2_karn),
      .p2_rtx_busy   (p2_rtx_busy),
      .p2_fresh      (p2_fresh),
      .soon_stamp    (soon_q),
      .later_stamp   (later_q),
      .tick          (tmr_tick),
      .retry_max     (retry_max_q),
      .new_rec       (new_rec),
      .new_due_clear (new_due_clear),
      .seg_drop      (seg_drop),
      .seg_take      (seg_take),
      .ack_owed      (ack_owed),
      .ev_valid      (ev_valid),
      .ev_code       (ev_code),
      .rtx_valid     (rtx_valid),
      .rtx_one       (rtx_one),
      .fin_after_walk(fin_after_walk),
      .rtt_start     (rtt_start),
      .tmr_op        (tmr_op),
      .tmr_sample    (tmr_sample),
      .trim          (trim),
      .new_len       (new_len)
  );

  // STAGE 2: REGISTERS
  reg               wr_ev;
  reg [        3:0] wr_ev_code;
  reg               wr_drop;
  reg               wr_dlv;
  reg               wr_take;
  reg               wr_rtx;
  reg               wr_rtx_one;
  reg [       31:0] wr_rtx_limit;
  reg               wr_walk;
  reg [       10:0] wr_trim;
  reg [       10:0] wr_new_len;
  reg [RBUF_AW+3:0] wr_data;
  reg [RBUF_AW-1:0] wr_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= p2_valid;
    end
  end

  always @(posedge clk) begin
    wr_sess       <= p2_sess;
    wr_rec        <= new_rec;
    wr_due_clear  <= new_due_clear;
    wr_ev         <= ev_valid;
    wr_ev_code    <= ev_code;
    wr_drop       <= seg_drop;
    wr_dlv        <= p2_kind == OE_EK_SEGMENT && p2_kept;
    wr_take       <= seg_take;
    wr_owe        <= ack_owed;
    wr_rtx        <= rtx_valid;
    wr_rtx_one    <= rtx_one;
    wr_rtx_limit  <= p2_snd_nxt;
    wr_walk       <= fin_after_walk;
    wr_tmr_op     <= tmr_op;
    wr_tmr_sample <= tmr_sample;
    wr_tmr_stamp  <= p2_rec[CR_RTT_STAMP_LSB+:CR_TICK_W];
    wr_tmr_tick   <= tmr_tick;
    wr_trim       <= trim;
    wr_new_len    <= new_len;
    wr_data       <= p2_data;
    wr_end        <= p2_end;
  end

  // WRITE
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      reg  [REC_W-1:0] rec_q;
      reg  [      1:0] walk_wait_q;  // cycles left for rtx_hold to rise
      reg              walk_on_q;
      wire             wr_hit;
      wire             deadline_hit;

      assign wr_hit = wr_valid && wr_sess == SESS_ID;
      assign deadline_hit = rec_q[CR_OWED_BIT] && rec_q[CR_DEADLINE_LSB+:OE_STAMP_W] == cyc_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_q <= {REC_W{1'b0}};
        end else if (wr_hit) begin
          rec_q <= wr_rec;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          due_q[sess_index] <= 1'b0;
        end else if (wr_hit && wr_due_clear) begin
          due_q[sess_index] <= 1'b0;
        end else if (deadline_hit) begin
          due_q[sess_index] <= 1'b1;
        end
      end

      // KARN'S RULE
      // A retransmission with a bad word has no commit, so the T of every one that was offered
      // sets a flag that the next timed commit clears in stage 2. A frame reaching T in that same
      // cycle left after the commit, and the flag stays set for it. A withdrawn one sets
      // nothing, although it still ends the count below.
      wire rtx_left_hit;

      assign rtx_left_hit = (frm_cnt_rtx && frm_cnt_rtx_sess[SESS_AW-1:0] == SESS_ID) ||
          (frm_rtx_perr && frm_rtx_perr_sess[SESS_AW-1:0] == SESS_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          karn_q[sess_index] <= 1'b0;
        end else if (rtx_left_hit) begin
          karn_q[sess_index] <= 1'b1;
        end else if (p2_valid && p2_sess == SESS_ID && rtt_start) begin
          karn_q[sess_index] <= 1'b0;
        end
      end

      // Retransmissions between their go and T. An ACK taken while one is on its way gives no
      // sample, since the frame has left or is about to.
      reg  [1:0] rtx_open_q;
      wire       rtx_go_hit;
      wire       rtx_done_hit;

      assign rtx_go_hit = rtx_take && rtx_sess[SESS_AW-1:0] == SESS_ID;
      assign rtx_done_hit = frm_rtx_done && frm_rtx_done_sess[SESS_AW-1:0] == SESS_ID;
      assign rtx_busy[sess_index] = rtx_open_q != 2'd0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rtx_open_q <= 2'd0;
        end else if (rtx_go_hit && !rtx_done_hit) begin
          rtx_open_q <= rtx_open_q + 2'd1;
        end else if (rtx_done_hit && !rtx_go_hit) begin
          rtx_open_q <= rtx_open_q - 2'd1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prst_q[sess_index] <= 1'b0;
        end else if (sess_rst[sess_index]) begin
          prst_q[sess_index] <= 1'b1;
        end else if (prst_ready && prst_sess == SESS_ID) begin
          prst_q[sess_index] <= 1'b0;
        end
      end

      // FIN AFTER THE WALK
      // The walker raises rtx_hold within two cycles of ctl_rtx_valid and keeps it up until
      // its last retransmission has left, so the FIN owed again waits for that fall.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          walk_wait_q <= 2'd0;
          walk_on_q   <= 1'b0;
        end else if (wr_hit && wr_walk) begin
          walk_wait_q <= WALK_WAIT[1:0];
          walk_on_q   <= 1'b0;
        end else if (walk_wait_q != 2'd0 && rtx_hold[sess_index]) begin
          walk_wait_q <= 2'd0;
          walk_on_q   <= 1'b1;
        end else begin
          walk_wait_q <= (walk_wait_q == 2'd0) ? 2'd0 : walk_wait_q - 2'd1;
          walk_on_q   <= walk_on_q && rtx_hold[sess_index];
        end
      end

      assign rec_arr[sess_index] = rec_q;
      assign snd_nxt_arr[sess_index] = frm_snd_nxt[32*sess_index+:32];
      assign iss_arr[sess_index] = csr_iss[32*sess_index+:32];

      // SESSION VIEW
      wire [OE_ST_W-1:0] state;
      wire               open_for_data;
      wire               fin_first;
      wire               fin_again;

      assign state = rec_q[CR_ST_LSB+:OE_ST_W];
      assign open_for_data = state == OE_ST_ESTABLISHED || state == OE_ST_CLOSE_WAIT;
      assign fin_first = rec_q[CR_CLOSE_BIT] && !txin_busy[sess_index];
      assign fin_again = rec_q[CR_FIN_AGAIN_BIT] && walk_wait_q == 2'd0 && !walk_on_q;

      assign ctl_state[4*sess_index+:4] = state;
      assign ctl_send_ok[sess_index] = open_for_data;
      assign ctl_data_ok[sess_index] = open_for_data && csr_send_en[sess_index] &&
          !rec_q[CR_CLOSE_BIT];
      assign ctl_not_closed[sess_index] = state != OE_ST_CLOSED;
      assign ctl_closed_next[sess_index] = wr_hit ? wr_rec[CR_ST_LSB+:OE_ST_W] == OE_ST_CLOSED :
          state == OE_ST_CLOSED;
      assign ctl_snd_una[32*sess_index+:32] = rec_q[CR_UNA_LSB+:32];
      assign ctl_snd_wnd[16*sess_index+:16] = rec_q[CR_WND_LSB+:16];
      assign ctl_peer_mss[16*sess_index+:16] = rec_q[CR_MSS_LSB+:16];
      assign ctl_rcv_nxt[32*sess_index+:32] = rec_q[CR_RCV_LSB+:32];
      assign ctl_req_ack[sess_index] = rec_q[CR_OWED_BIT] && due_q[sess_index] &&
          !ack_held[sess_index];
      assign ctl_req_syn[sess_index] = rec_q[CR_SYN_BIT] && state == OE_ST_SYN_SENT;
      assign ctl_req_fin[sess_index] = fin_first || fin_again;
      assign ctl_req_rst[sess_index] = rec_q[CR_RST_BIT];
      assign ctl_req_probe[sess_index] = rec_q[CR_PROBE_BIT];
    end
  endgenerate

  // SND_UNA WRITE
  // The write register lands in the session flops at the end of this cycle. It carries the
  // whole record, so its snd_una is the next value whether or not this write moves it.
  assign ctl_una_wr_valid = wr_valid;
  assign ctl_una_wr_sess  = sess_port(wr_sess);
  assign ctl_una_wr       = wr_rec[CR_UNA_LSB+:32];

  // DELIVERY COMMANDS
  // Every kept frame gets one command in segment order, a discard when its bytes are not taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_valid <= 1'b0;
    end else begin
      dlv_valid <= wr_valid && wr_dlv;
    end
  end

  always @(posedge clk) begin
    dlv_sess <= sess_port(wr_sess);
    dlv_from <= wr_data + trim_addr(wr_trim);
    dlv_len  <= wr_take ? wr_new_len : 11'd0;
    dlv_end  <= wr_end;
  end

  // RETRANSMISSION REQUESTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rtx_valid <= 1'b0;
    end else begin
      ctl_rtx_valid <= wr_valid && wr_rtx;
    end
  end

  always @(posedge clk) begin
    ctl_rtx_sess  <= sess_port(wr_sess);
    ctl_rtx_limit <= wr_rtx_limit;
    ctl_rtx_one   <= wr_rtx_one;
  end

  // EVENTS AND COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ev_valid     <= 1'b0;
      ctl_cnt_drop_seg <= 1'b0;
    end else begin
      ctl_ev_valid     <= wr_valid && wr_ev;
      ctl_cnt_drop_seg <= wr_valid && wr_drop;
    end
  end

  always @(posedge clk) begin
    ctl_ev_sess <= sess_port(wr_sess);
    ctl_ev_code <= wr_ev_code;
  end

endmodule
