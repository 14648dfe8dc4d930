// Session control: every session's TCP variables in flops behind a two-stage event pipeline.
module sptr_oe_ctl #(
    parameter SESS_AW = 4,
    parameter RBUF_AW = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [             15:0] csr_ack_delay,
    input wire [             15:0] csr_rto_init,
    input wire [ (1<<SESS_AW)-1:0] csr_send_en,
    input wire [(32<<SESS_AW)-1:0] csr_iss,

    input  wire       cmd_valid,
    input  wire [3:0] cmd_sess,
    input  wire [1:0] cmd_code,
    output wire       cmd_ready,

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
    input wire [(32<<SESS_AW)-1:0] frm_snd_nxt,

    output wire [ (4<<SESS_AW)-1:0] ctl_state,
    output wire [ (1<<SESS_AW)-1:0] ctl_data_ok,
    output wire [ (1<<SESS_AW)-1:0] ctl_send_ok,
    output wire [ (1<<SESS_AW)-1:0] ctl_not_closed,
    output wire [(32<<SESS_AW)-1:0] ctl_snd_una,
    output wire [(16<<SESS_AW)-1:0] ctl_snd_wnd,
    output wire [(16<<SESS_AW)-1:0] ctl_peer_mss,
    output wire [(32<<SESS_AW)-1:0] ctl_rcv_nxt,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_ack,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_syn,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_fin,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_rst,
    output wire [ (1<<SESS_AW)-1:0] ctl_req_probe,
    output wire [ (1<<SESS_AW)-1:0] ctl_rtx_req,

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

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam DUP_W = 2;
  localparam TICK_W = 16;  // timer values in prescaler ticks
  localparam BACKOFF_W = 4;
  localparam RETRY_W = 4;
  localparam [DUP_W-1:0] DUP_MAX = 3;
  localparam [DUP_W-1:0] DUP_ONE = 1;
  localparam [15:0] ACK_DELAY_MIN = 16'd2;  // the first cycle a new deadline can be compared
  localparam [OE_STAMP_W-1:0] STAMP_ONE = 1;
  localparam ADDR_W = RBUF_AW + 4;

  // SESSION RECORD
  localparam ST_LSB = 0;
  localparam UNA_LSB = ST_LSB + OE_ST_W;
  localparam WND_LSB = UNA_LSB + OE_SEQ_W;
  localparam RCV_LSB = WND_LSB + OE_WND_W;
  localparam MSS_LSB = RCV_LSB + OE_SEQ_W;
  localparam DUP_LSB = MSS_LSB + 16;
  localparam OWED_BIT = DUP_LSB + DUP_W;
  localparam DEADLINE_LSB = OWED_BIT + 1;
  localparam SYN_BIT = DEADLINE_LSB + OE_STAMP_W;
  localparam SRTT_LSB = SYN_BIT + 1;
  localparam RTTVAR_LSB = SRTT_LSB + TICK_W;
  localparam RTO_LSB = RTTVAR_LSB + TICK_W;
  localparam TIMER_LSB = RTO_LSB + TICK_W;
  localparam ARMED_BIT = TIMER_LSB + TICK_W;
  localparam BACKOFF_LSB = ARMED_BIT + 1;
  localparam RETRY_LSB = BACKOFF_LSB + BACKOFF_W;
  localparam REC_W = RETRY_LSB + RETRY_W;
  localparam [REC_W-1:0] REC_RESET = {REC_W{1'b0}};

  function [3:0] sess_port;
    input [SESS_AW-1:0] sess;
    begin
      sess_port = 4'd0;
      sess_port[SESS_AW-1:0] = sess;
    end
  endfunction

  function [ADDR_W-1:0] trim_addr;
    input [10:0] trim;
    integer bit_index;
    begin
      trim_addr = {ADDR_W{1'b0}};
      for (bit_index = 0; bit_index < 11 && bit_index < ADDR_W; bit_index = bit_index + 1) begin
        trim_addr[bit_index] = trim[bit_index];
      end
    end
  endfunction

  // CYCLE STAMPS
  // A deadline written by stage 2 is first compared two cycles later, so the shortest delay is
  // two cycles and an ACK due at once uses exactly that.
  reg  [OE_STAMP_W-1:0] cyc_q;
  reg  [OE_STAMP_W-1:0] soon_q;
  reg  [OE_STAMP_W-1:0] later_q;
  wire [          15:0] ack_delay;

  assign ack_delay = (csr_ack_delay < ACK_DELAY_MIN) ? ACK_DELAY_MIN : csr_ack_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_q   <= {OE_STAMP_W{1'b0}};
      soon_q  <= {OE_STAMP_W{1'b0}};
      later_q <= {OE_STAMP_W{1'b0}};
    end else begin
      cyc_q   <= cyc_q + STAMP_ONE;
      soon_q  <= cyc_q + 16'd3;
      later_q <= cyc_q + ack_delay + 16'd1;
    end
  end

  // ARBITER
  // No timer is armed yet, so the scan offers no expiry.
  wire               tmr_valid;
  wire [SESS_AW-1:0] tmr_sess;
  wire               arb_valid;
  wire [        2:0] arb_kind;
  wire [SESS_AW-1:0] arb_sess;
  wire               arb_syn;
  wire               arb_rst;
  wire               arb_ackf;
  wire [       31:0] arb_seq;
  wire [       31:0] arb_seq_end;
  wire [       31:0] arb_seq_next;
  wire [       31:0] arb_ack;
  wire [       15:0] arb_wnd;
  wire [       10:0] arb_len;
  wire [       15:0] arb_mss;
  wire               arb_kept;
  wire [RBUF_AW+3:0] arb_data;
  wire [RBUF_AW-1:0] arb_end;
  wire [        1:0] arb_cls;
  wire [        2:0] arb_ctl_kind;
  wire [        1:0] arb_code;
  reg                p2_valid;
  reg  [SESS_AW-1:0] p2_sess;

  assign tmr_valid = 1'b0;
  assign tmr_sess  = {SESS_AW{1'b0}};

  sptr_oe_ctl_arb #(
      .SESS_AW(SESS_AW),
      .RBUF_AW(RBUF_AW)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .frm_sent     (frm_sent),
      .frm_sent_sess(frm_sent_sess),
      .frm_sent_cls (frm_sent_cls),
      .frm_sent_kind(frm_sent_kind),
      .frm_sent_ack (frm_sent_ack),
      .cmd_valid    (cmd_valid),
      .cmd_sess     (cmd_sess),
      .cmd_code     (cmd_code),
      .cmd_ready    (cmd_ready),
      .tmr_valid    (tmr_valid),
      .tmr_sess     (tmr_sess),
      /* verilator lint_off PINCONNECTEMPTY */
      .tmr_ready    (),               // no timer scan takes it yet
      /* verilator lint_on PINCONNECTEMPTY */
      .busy_valid   (p2_valid),
      .busy_sess    (p2_sess),
      .arb_valid    (arb_valid),
      .arb_kind     (arb_kind),
      .arb_sess     (arb_sess),
      .arb_syn      (arb_syn),
      .arb_rst      (arb_rst),
      .arb_ackf     (arb_ackf),
      .arb_seq      (arb_seq),
      .arb_seq_end  (arb_seq_end),
      .arb_seq_next (arb_seq_next),
      .arb_ack      (arb_ack),
      .arb_wnd      (arb_wnd),
      .arb_len      (arb_len),
      .arb_mss      (arb_mss),
      .arb_kept     (arb_kept),
      .arb_data     (arb_data),
      .arb_end      (arb_end),
      .arb_cls      (arb_cls),
      .arb_ctl_kind (arb_ctl_kind),
      .arb_code     (arb_code)
  );

  // SESSION FLOPS
  wire [  REC_W-1:0] rec_arr      [0:NS-1];
  wire [       31:0] snd_nxt_arr  [0:NS-1];
  wire [       31:0] iss_arr      [0:NS-1];
  reg  [     NS-1:0] due_q;
  reg                wr_valid;
  reg  [SESS_AW-1:0] wr_sess;
  reg  [  REC_W-1:0] wr_rec;
  reg                wr_due_clear;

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
  reg  [       31:0] p2_seq;
  reg  [       31:0] p2_seq_end;
  reg  [       31:0] p2_seq_next;
  reg  [       31:0] p2_ack;
  reg  [       15:0] p2_wnd;
  reg  [       10:0] p2_len;
  reg  [       15:0] p2_mss;
  reg                p2_kept;
  reg  [RBUF_AW+3:0] p2_data;
  reg  [RBUF_AW-1:0] p2_end;
  reg  [        1:0] p2_cls;
  reg  [        2:0] p2_ctl_kind;
  reg  [        1:0] p2_code;

  assign fwd_hit  = wr_valid && wr_sess == arb_sess;
  assign rec_read = fwd_hit ? wr_rec : rec_arr[arb_sess];
  assign due_read = !(fwd_hit && wr_due_clear) && due_q[arb_sess];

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
    p2_seq      <= arb_seq;
    p2_seq_end  <= arb_seq_end;
    p2_seq_next <= arb_seq_next;
    p2_ack      <= arb_ack;
    p2_wnd      <= arb_wnd;
    p2_len      <= arb_len;
    p2_mss      <= arb_mss;
    p2_kept     <= arb_kept;
    p2_data     <= arb_data;
    p2_end      <= arb_end;
    p2_cls      <= arb_cls;
    p2_ctl_kind <= arb_ctl_kind;
    p2_code     <= arb_code;
  end

  // STAGE 2: RULES
  wire [OE_ST_W-1:0] old_state;
  wire [       31:0] old_una;
  wire [       31:0] old_rcv;
  wire [  DUP_W-1:0] old_dup;
  wire               old_owed;
  wire [       31:0] ack_gap;
  wire [       31:0] end_gap;
  // Only the sign of these differences is a comparison result, and the low bits of rcv_gap
  // are the trim.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] nxt_gap;
  wire [       31:0] rcv_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               ack_advances;
  wire               ack_same;
  wire               ack_beyond;
  wire               in_flight;
  wire               starts_beyond;
  wire               ends_beyond;
  wire               synced;
  wire               data_state;
  wire               carried_current;
  wire               has_payload;
  wire               in_window;
  reg  [  REC_W-1:0] new_rec;
  reg                new_due_clear;
  reg                ack_soon;
  reg                ack_later;
  reg                seg_drop;
  reg                seg_take;
  reg                ev_opened;

  assign old_state = p2_rec[ST_LSB+:OE_ST_W];
  assign old_una = p2_rec[UNA_LSB+:32];
  assign old_rcv = p2_rec[RCV_LSB+:32];
  assign old_dup = p2_rec[DUP_LSB+:DUP_W];
  assign old_owed = p2_rec[OWED_BIT];

  // Sequence comparisons are signs of differences, modulo 2^32, one carry chain each and all
  // side by side.
  assign ack_gap = p2_ack - old_una;
  assign nxt_gap = p2_snd_nxt - p2_ack;
  assign rcv_gap = old_rcv - p2_seq;
  assign end_gap = p2_seq_end - old_rcv;

  assign ack_same = ack_gap == 32'd0;
  assign ack_advances = !ack_gap[31] && !ack_same;
  assign ack_beyond = nxt_gap[31];
  assign in_flight = p2_snd_nxt != old_una;
  assign starts_beyond = rcv_gap[31];
  assign ends_beyond = !end_gap[31] && end_gap != 32'd0;
  assign carried_current = p2_ack == old_rcv;

  // A segment with payload must cover rcv_nxt, one without must sit exactly on it.
  assign has_payload = p2_len != 11'd0;
  assign in_window = has_payload ? !starts_beyond && ends_beyond : p2_seq == old_rcv;

  assign synced = old_state != OE_ST_CLOSED && old_state != OE_ST_SYN_SENT;
  assign data_state = old_state == OE_ST_ESTABLISHED || old_state == OE_ST_FIN_WAIT_1 ||
      old_state == OE_ST_FIN_WAIT_2;

  always @(*) begin
    new_rec       = p2_rec;
    new_due_clear = 1'b0;
    ack_soon      = 1'b0;
    ack_later     = 1'b0;
    seg_drop      = 1'b0;
    seg_take      = 1'b0;
    ev_opened     = 1'b0;

    case (p2_kind)
      OE_EK_SEGMENT: begin
        if (old_state == OE_ST_SYN_SENT) begin
          if (p2_syn && p2_ackf && !p2_rst && ack_gap == 32'd1) begin
            new_rec[ST_LSB+:OE_ST_W] = OE_ST_ESTABLISHED;
            new_rec[RCV_LSB+:32]     = p2_seq_next;
            new_rec[UNA_LSB+:32]     = p2_ack;
            new_rec[WND_LSB+:16]     = p2_wnd;
            new_rec[MSS_LSB+:16]     = (p2_mss == 16'd0) ? OE_DEFAULT_MSS[15:0] : p2_mss;
            new_rec[DUP_LSB+:DUP_W]  = {DUP_W{1'b0}};
            new_rec[SYN_BIT]         = 1'b0;
            ack_soon                 = 1'b1;
            ev_opened                = 1'b1;
          end else begin
            seg_drop = 1'b1;
          end
        end else if (!synced || p2_rst || (has_payload && !data_state)) begin
          seg_drop = 1'b1;
        end else if (p2_syn || !in_window) begin
          seg_drop = 1'b1;
          ack_soon = 1'b1;
        end else if (!p2_ackf) begin
          seg_drop = 1'b1;
        end else if (ack_beyond) begin
          seg_drop = 1'b1;
          ack_soon = 1'b1;
        end else begin
          // ACK
          if (ack_advances) begin
            new_rec[UNA_LSB+:32]    = p2_ack;
            new_rec[WND_LSB+:16]    = p2_wnd;
            new_rec[DUP_LSB+:DUP_W] = {DUP_W{1'b0}};
          end else if (ack_same) begin
            new_rec[WND_LSB+:16] = p2_wnd;
            if (!has_payload && in_flight && old_dup != DUP_MAX) begin
              new_rec[DUP_LSB+:DUP_W] = old_dup + DUP_ONE;
            end
          end

          // DATA
          if (has_payload) begin
            new_rec[RCV_LSB+:32] = p2_seq_end;
            seg_take             = 1'b1;
            ack_later            = 1'b1;
          end
        end
      end

      OE_EK_SENT: begin
        if (p2_cls == OE_CLS_CTL && p2_ctl_kind == OE_CTL_SYN) begin
          new_rec[SYN_BIT] = 1'b0;
        end else if (old_owed && carried_current) begin
          new_rec[OWED_BIT] = 1'b0;
          new_due_clear     = 1'b1;
        end else if (old_owed && p2_due) begin
          // The ACK that went out was already stale, so the request drops for a cycle and is
          // raised again, which lets the scheduler serve it anew.
          new_rec[DEADLINE_LSB+:OE_STAMP_W] = soon_q;
          new_due_clear                     = 1'b1;
        end
      end

      OE_EK_COMMAND: begin
        if (p2_code == OE_CMD_OPEN && old_state == OE_ST_CLOSED) begin
          new_rec                  = REC_RESET;
          new_rec[ST_LSB+:OE_ST_W] = OE_ST_SYN_SENT;
          new_rec[UNA_LSB+:32]     = p2_iss;
          new_rec[MSS_LSB+:16]     = OE_DEFAULT_MSS[15:0];
          new_rec[SYN_BIT]         = 1'b1;
          new_rec[RTO_LSB+:TICK_W] = csr_rto_init;
          new_due_clear            = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // OWED ACK
    // A delayed ACK keeps the deadline of the oldest unacknowledged segment. One due at once
    // leaves a request that is already up alone.
    if (ack_soon && !(old_owed && p2_due)) begin
      new_rec[OWED_BIT]                 = 1'b1;
      new_rec[DEADLINE_LSB+:OE_STAMP_W] = soon_q;
      new_due_clear                     = 1'b1;
    end else if (ack_later && !old_owed) begin
      new_rec[OWED_BIT]                 = 1'b1;
      new_rec[DEADLINE_LSB+:OE_STAMP_W] = later_q;
      new_due_clear                     = 1'b1;
    end
  end

  // STAGE 2: REGISTERS
  reg               wr_ev;
  reg               wr_drop;
  reg               wr_dlv;
  reg               wr_take;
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
    wr_sess      <= p2_sess;
    wr_rec       <= new_rec;
    wr_due_clear <= new_due_clear;
    wr_ev        <= ev_opened;
    wr_drop      <= seg_drop;
    wr_dlv       <= p2_kind == OE_EK_SEGMENT && p2_kept;
    wr_take      <= seg_take;
    wr_trim      <= rcv_gap[10:0];
    wr_new_len   <= end_gap[10:0];
    wr_data      <= p2_data;
    wr_end       <= p2_end;
  end

  // WRITE
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      reg  [REC_W-1:0] rec_q;
      wire             wr_hit;
      wire             deadline_hit;

      assign wr_hit = wr_valid && wr_sess == SESS_ID;
      assign deadline_hit = rec_q[OWED_BIT] && rec_q[DEADLINE_LSB+:OE_STAMP_W] == cyc_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_q <= REC_RESET;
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

      assign rec_arr[sess_index] = rec_q;
      assign snd_nxt_arr[sess_index] = frm_snd_nxt[32*sess_index+:32];
      assign iss_arr[sess_index] = csr_iss[32*sess_index+:32];

      // SESSION VIEW
      wire [OE_ST_W-1:0] state;
      wire               open_for_data;

      assign state = rec_q[ST_LSB+:OE_ST_W];
      assign open_for_data = state == OE_ST_ESTABLISHED || state == OE_ST_CLOSE_WAIT;

      assign ctl_state[4*sess_index+:4] = state;
      assign ctl_send_ok[sess_index] = open_for_data;
      assign ctl_data_ok[sess_index] = open_for_data && csr_send_en[sess_index];
      assign ctl_not_closed[sess_index] = state != OE_ST_CLOSED;
      assign ctl_snd_una[32*sess_index+:32] = rec_q[UNA_LSB+:32];
      assign ctl_snd_wnd[16*sess_index+:16] = rec_q[WND_LSB+:16];
      assign ctl_peer_mss[16*sess_index+:16] = rec_q[MSS_LSB+:16];
      assign ctl_rcv_nxt[32*sess_index+:32] = rec_q[RCV_LSB+:32];
      assign ctl_req_ack[sess_index] = rec_q[OWED_BIT] && due_q[sess_index];
      assign ctl_req_syn[sess_index] = rec_q[SYN_BIT] && state == OE_ST_SYN_SENT;
    end
  endgenerate

  // Close, reset, probes and retransmission requests are not raised yet.
  assign ctl_req_fin   = {NS{1'b0}};
  assign ctl_req_rst   = {NS{1'b0}};
  assign ctl_req_probe = {NS{1'b0}};
  assign ctl_rtx_req   = {NS{1'b0}};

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
    ctl_ev_code <= OE_EV_OPENED;
  end

endmodule
