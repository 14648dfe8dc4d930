// Session control stage 2: the TCP rules applied to one event and the session record it read.
module sptr_oe_ctl_rule #(
    parameter REC_W = 190
) (
    input wire [      2:0] p2_kind,
    input wire [REC_W-1:0] p2_rec,
    input wire             p2_due,
    input wire [     31:0] p2_snd_nxt,
    input wire [     31:0] p2_iss,
    input wire             p2_syn,
    input wire             p2_rst,
    input wire             p2_ackf,
    input wire             p2_fin,
    input wire [     31:0] p2_seq,
    input wire [     31:0] p2_seq_end,
    input wire [     31:0] p2_seq_next,
    input wire [     31:0] p2_seq_fin,
    input wire [     31:0] p2_seq_wnd,
    input wire [     31:0] p2_ack,
    input wire [     15:0] p2_wnd,
    input wire [     10:0] p2_len,
    input wire [     15:0] p2_mss,
    input wire [      1:0] p2_cls,
    input wire [      2:0] p2_ctl_kind,
    input wire [     31:0] p2_sent_end,
    input wire [      3:0] p2_gen,
    input wire [      1:0] p2_code,
    input wire             p2_karn,      // a retransmission left since the measurement started
    input wire             p2_rtx_busy,  // a retransmission is between its go and T
    input wire             p2_fresh,     // the frame took its ACK number after every ACK owed

    input wire [15:0] soon_stamp,
    input wire [15:0] later_stamp,
    input wire [16:0] tick,
    input wire [ 3:0] retry_max,    // 1 to 15

    output reg  [REC_W-1:0] new_rec,
    output reg              new_due_clear,
    output reg              seg_drop,
    output reg              seg_take,
    output wire             ack_owed,
    output reg              ev_valid,
    output reg  [      3:0] ev_code,
    output reg              rtx_valid,
    output reg              rtx_one,
    output reg              fin_after_walk,  // the FIN is owed again behind a walk
    output reg              rtt_start,
    output reg  [      2:0] tmr_op,
    output reg              tmr_sample,
    output wire [     10:0] trim,
    output wire [     10:0] new_len
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_ctl_rec.vh"

  localparam [CR_DUP_W-1:0] DUP_ONE = 1;
  localparam [CR_DUP_W-1:0] DUP_FAST = 2;  // the third duplicate finds two counted
  localparam [CR_GEN_W-1:0] GEN_ONE = 1;

  // OLD FIELDS
  wire [   OE_ST_W-1:0] old_state;
  wire [          31:0] old_una;
  wire [          15:0] old_wnd;
  wire [          31:0] old_rcv;
  wire [  CR_DUP_W-1:0] old_dup;
  wire                  old_owed;
  wire [CR_RETRY_W-1:0] old_retry;
  wire                  old_armed;
  wire [  CR_GEN_W-1:0] old_gen;
  wire                  old_rtt_on;
  wire [          31:0] old_rtt_end;
  wire                  old_close;
  wire                  old_fin_sent;

  assign old_state = p2_rec[CR_ST_LSB+:OE_ST_W];
  assign old_una = p2_rec[CR_UNA_LSB+:32];
  assign old_wnd = p2_rec[CR_WND_LSB+:16];
  assign old_rcv = p2_rec[CR_RCV_LSB+:32];
  assign old_dup = p2_rec[CR_DUP_LSB+:CR_DUP_W];
  assign old_owed = p2_rec[CR_OWED_BIT];
  assign old_retry = p2_rec[CR_RETRY_LSB+:CR_RETRY_W];
  assign old_armed = p2_rec[CR_ARMED_BIT];
  assign old_gen = p2_rec[CR_GEN_LSB+:CR_GEN_W];
  assign old_rtt_on = p2_rec[CR_RTT_ON_BIT];
  assign old_rtt_end = p2_rec[CR_RTT_END_LSB+:32];
  assign old_close = p2_rec[CR_CLOSE_BIT];
  assign old_fin_sent = p2_rec[CR_FIN_SENT_BIT];

  // SEQUENCE COMPARISONS
  // Each is the sign or the zero of one difference modulo 2^32, all side by side. Only the
  // sign of most differences is used, and the low bits of rcv_gap and end_gap are the trim
  // and the new length.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ack_gap;
  wire [31:0] nxt_gap;
  wire [31:0] rcv_gap;
  wire [31:0] end_gap;
  wire [31:0] rst_gap;
  wire [31:0] cover_gap;
  wire [31:0] flight;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        ack_advances;
  wire        ack_same;
  wire        ack_beyond;
  wire        ack_at_nxt;
  wire        in_flight;
  wire        data_in_flight;
  wire        starts_beyond;
  wire        ends_beyond;
  wire        seq_at_rcv;
  wire        rst_in_window;
  wire        rtt_covered;
  wire        carried_current;
  wire        has_payload;
  wire        in_window;

  assign ack_gap = p2_ack - old_una;
  assign nxt_gap = p2_snd_nxt - p2_ack;
  assign rcv_gap = old_rcv - p2_seq;
  assign end_gap = p2_seq_end - old_rcv;
  assign rst_gap = p2_seq_wnd - old_rcv;
  assign cover_gap = p2_ack - old_rtt_end;
  assign flight = p2_snd_nxt - old_una;

  assign ack_same = p2_ack == old_una;
  assign ack_advances = !ack_gap[31] && !ack_same;
  assign ack_beyond = nxt_gap[31];
  assign ack_at_nxt = p2_ack == p2_snd_nxt;
  assign in_flight = p2_snd_nxt != old_una;
  // The FIN is always the last sequence number sent, so one unacknowledged number after the
  // FIN went out is the FIN alone.
  assign data_in_flight = in_flight && !(old_fin_sent && flight == 32'd1);
  assign starts_beyond = rcv_gap[31];
  assign ends_beyond = !end_gap[31] && end_gap != 32'd0;
  assign seq_at_rcv = p2_seq == old_rcv;
  assign rst_in_window = starts_beyond && rst_gap[31];
  assign rtt_covered = !cover_gap[31];
  assign carried_current = p2_ack == old_rcv;

  // A segment with payload must cover rcv_nxt, one without must sit exactly on it.
  assign has_payload = p2_len != 11'd0;
  assign in_window = has_payload ? !starts_beyond && ends_beyond : seq_at_rcv;

  assign trim = rcv_gap[10:0];
  assign new_len = end_gap[10:0];

  // STATE CLASSES
  wire synced;
  wire data_state;
  wire open_state;
  wire retry_out;
  wire timer_live;
  wire [CR_RETRY_W:0] retry_next;

  assign synced = old_state != OE_ST_CLOSED && old_state != OE_ST_SYN_SENT;
  assign data_state = old_state == OE_ST_ESTABLISHED || old_state == OE_ST_FIN_WAIT_1 ||
      old_state == OE_ST_FIN_WAIT_2;
  assign open_state = old_state == OE_ST_ESTABLISHED || old_state == OE_ST_CLOSE_WAIT;
  assign retry_next = {1'b0, old_retry} + 5'd1;
  assign retry_out = retry_next >= {1'b0, retry_max};
  assign timer_live = old_armed && p2_gen == old_gen;

  // RULES
  reg        ack_soon;
  reg        ack_later;
  reg        go_closed;
  reg        rst_owed;
  reg        fin_in;
  reg        fin_acked;
  reg        flight_after;
  reg [15:0] wnd_after;
  reg        probe_cond;
  reg        open_after;

  always @(*) begin
    new_rec        = p2_rec;
    new_due_clear  = 1'b0;
    ack_soon       = 1'b0;
    ack_later      = 1'b0;
    seg_drop       = 1'b0;
    seg_take       = 1'b0;
    ev_valid       = 1'b0;
    ev_code        = OE_EV_OPENED;
    rtx_valid      = 1'b0;
    rtx_one        = 1'b0;
    fin_after_walk = 1'b0;
    rtt_start      = 1'b0;
    tmr_op         = CR_TOP_NONE;
    tmr_sample     = 1'b0;
    go_closed      = 1'b0;
    rst_owed       = 1'b0;
    fin_in         = 1'b0;
    fin_acked      = 1'b0;
    flight_after   = in_flight;
    wnd_after      = old_wnd;
    probe_cond     = 1'b0;
    open_after     = open_state;

    case (p2_kind)
      OE_EK_SEGMENT: begin
        // Any segment of the session answers the timer.
        new_rec[CR_RETRY_LSB+:CR_RETRY_W] = {CR_RETRY_W{1'b0}};

        if (old_state == OE_ST_CLOSED) begin
          seg_drop = 1'b1;
        end else if (old_state == OE_ST_SYN_SENT) begin
          // The framer's snd_nxt keeps the previous incarnation's value until the SYN's T, so an
          // answer judged before then fails ack_at_nxt and is dropped.
          if (p2_syn && p2_ackf && !p2_rst && ack_gap == 32'd1 && ack_at_nxt) begin
            new_rec[CR_ST_LSB+:OE_ST_W]   = OE_ST_ESTABLISHED;
            new_rec[CR_RCV_LSB+:32]       = p2_seq_next;
            new_rec[CR_UNA_LSB+:32]       = p2_ack;
            new_rec[CR_WND_LSB+:16]       = p2_wnd;
            new_rec[CR_MSS_LSB+:16]       = (p2_mss == 16'd0) ? OE_DEFAULT_MSS[15:0] : p2_mss;
            new_rec[CR_DUP_LSB+:CR_DUP_W] = {CR_DUP_W{1'b0}};
            new_rec[CR_SYN_BIT]           = 1'b0;
            ack_soon                      = 1'b1;
            ev_valid                      = 1'b1;
            ev_code                       = OE_EV_OPENED;
            // A zero window with nothing in flight runs the probe timer from here.
            tmr_op                        = (p2_wnd == 16'd0) ? CR_TOP_START : CR_TOP_STOP;
          end else if (p2_rst && p2_ackf && ack_gap == 32'd1 && ack_at_nxt) begin
            go_closed = 1'b1;
            ev_valid  = 1'b1;
            ev_code   = OE_EV_OPEN_FAILED;
          end else begin
            seg_drop = 1'b1;
          end
        end else if (p2_rst) begin
          // RFC 5961: only an RST exactly at rcv_nxt resets, one elsewhere in the window is
          // challenged.
          if (seq_at_rcv) begin
            go_closed = 1'b1;
            ev_valid  = 1'b1;
            ev_code   = OE_EV_PEER_RST;
          end else begin
            seg_drop = 1'b1;
            ack_soon = rst_in_window;
          end
        end else if (p2_syn || !in_window || (has_payload && !data_state)) begin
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
            new_rec[CR_UNA_LSB+:32]       = p2_ack;
            new_rec[CR_WND_LSB+:16]       = p2_wnd;
            new_rec[CR_DUP_LSB+:CR_DUP_W] = {CR_DUP_W{1'b0}};
            wnd_after                     = p2_wnd;
            flight_after                  = !ack_at_nxt;
            if (old_rtt_on && rtt_covered) begin
              new_rec[CR_RTT_ON_BIT] = 1'b0;
              tmr_sample             = !p2_karn && !p2_rtx_busy;
            end
          end else if (ack_same) begin
            new_rec[CR_WND_LSB+:16] = p2_wnd;
            wnd_after               = p2_wnd;
            if (!has_payload && data_in_flight) begin
              if (old_dup == DUP_FAST) begin
                new_rec[CR_DUP_LSB+:CR_DUP_W] = {CR_DUP_W{1'b0}};
                rtx_valid                     = 1'b1;
                rtx_one                       = 1'b1;
              end else begin
                new_rec[CR_DUP_LSB+:CR_DUP_W] = old_dup + DUP_ONE;
              end
            end
          end

          // DATA AND FIN
          fin_in    = p2_fin && data_state;
          fin_acked = old_fin_sent && ack_at_nxt;
          if (has_payload) begin
            new_rec[CR_RCV_LSB+:32] = p2_seq_end;
            seg_take                = 1'b1;
            ack_later               = 1'b1;
          end
          if (fin_in) begin
            new_rec[CR_RCV_LSB+:32] = p2_seq_fin;
            ack_soon                = 1'b1;
          end
          if (fin_acked) begin
            new_rec[CR_FIN_AGAIN_BIT] = 1'b0;
          end

          // TIMER
          open_after = open_state || (fin_in && old_state == OE_ST_ESTABLISHED);
          probe_cond = open_after && wnd_after == 16'd0 && !flight_after;
          if (ack_advances) begin
            tmr_op = (flight_after || probe_cond) ? CR_TOP_START : CR_TOP_STOP;
          end else if (probe_cond && !old_armed) begin
            tmr_op = CR_TOP_START;
          end else if (open_after && !flight_after && !probe_cond && old_armed) begin
            tmr_op = CR_TOP_STOP;
          end

          // CLOSE PATH
          case (old_state)
            OE_ST_ESTABLISHED: begin
              if (fin_in) begin
                new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_CLOSE_WAIT;
                ev_valid                    = 1'b1;
                ev_code                     = OE_EV_PEER_FIN;
              end
            end
            OE_ST_FIN_WAIT_1: begin
              if (fin_in && fin_acked) begin
                new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_TIME_WAIT;
                tmr_op                      = CR_TOP_WAIT;
              end else if (fin_in) begin
                new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_CLOSING;
              end else if (fin_acked) begin
                new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_FIN_WAIT_2;
              end
            end
            OE_ST_FIN_WAIT_2: begin
              if (fin_in) begin
                new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_TIME_WAIT;
                tmr_op                      = CR_TOP_WAIT;
              end
            end
            OE_ST_CLOSING: begin
              if (fin_acked) begin
                new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_TIME_WAIT;
                tmr_op                      = CR_TOP_WAIT;
              end
            end
            OE_ST_LAST_ACK: begin
              if (fin_acked) begin
                go_closed = 1'b1;
                ev_valid  = 1'b1;
                ev_code   = OE_EV_CLOSED;
              end
            end
            default: begin
            end
          endcase
        end
      end

      OE_EK_SENT: begin
        if (p2_cls == OE_CLS_MSG) begin
          if (synced && !old_armed) begin
            tmr_op = CR_TOP_START;
          end
          // Karn: a measurement that a retransmission has overtaken is dropped, so this frame
          // is timed in its place.
          if (synced && (!old_rtt_on || p2_karn)) begin
            rtt_start                            = 1'b1;
            new_rec[CR_RTT_ON_BIT]               = 1'b1;
            new_rec[CR_RTT_STAMP_LSB+:CR_TICK_W] = tick;
            new_rec[CR_RTT_END_LSB+:32]          = p2_sent_end;
          end
        end else if (p2_cls == OE_CLS_CTL) begin
          case (p2_ctl_kind)
            OE_CTL_SYN: begin
              new_rec[CR_SYN_BIT] = 1'b0;
              if (old_state == OE_ST_SYN_SENT && !old_armed) begin
                tmr_op = CR_TOP_START;
              end
            end
            OE_CTL_FIN: begin
              new_rec[CR_CLOSE_BIT]     = 1'b0;
              new_rec[CR_FIN_AGAIN_BIT] = 1'b0;
              // A FIN sent again is a retransmission, so Karn's rule drops the measurement.
              if (old_fin_sent) begin
                new_rec[CR_RTT_ON_BIT] = 1'b0;
              end
              if (synced && !old_fin_sent) begin
                new_rec[CR_FIN_SENT_BIT] = 1'b1;
                if (old_state == OE_ST_ESTABLISHED) begin
                  new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_FIN_WAIT_1;
                end else if (old_state == OE_ST_CLOSE_WAIT) begin
                  new_rec[CR_ST_LSB+:OE_ST_W] = OE_ST_LAST_ACK;
                end
              end
              if (synced && !old_armed) begin
                tmr_op = CR_TOP_START;
              end
            end
            OE_CTL_RST: begin
              new_rec[CR_RST_BIT] = 1'b0;
            end
            OE_CTL_PROBE: begin
              new_rec[CR_PROBE_BIT] = 1'b0;
            end
            default: begin
            end
          endcase
        end

        // Every frame but the SYN carries rcv_nxt, a retransmission included. A frame whose ACK
        // number was taken before the latest ACK became owed answers nothing, even with the same
        // rcv_nxt.
        if (!(p2_cls == OE_CLS_CTL && p2_ctl_kind == OE_CTL_SYN) && old_owed && carried_current &&
            p2_fresh) begin
          new_rec[CR_OWED_BIT] = 1'b0;
          new_due_clear        = 1'b1;
        end
      end

      OE_EK_COMMAND: begin
        case (p2_code)
          OE_CMD_OPEN: begin
            if (old_state == OE_ST_CLOSED) begin
              new_rec                       = {REC_W{1'b0}};
              new_rec[CR_ST_LSB+:OE_ST_W]   = OE_ST_SYN_SENT;
              new_rec[CR_UNA_LSB+:32]       = p2_iss;
              new_rec[CR_MSS_LSB+:16]       = OE_DEFAULT_MSS[15:0];
              new_rec[CR_SYN_BIT]           = 1'b1;
              new_rec[CR_GEN_LSB+:CR_GEN_W] = old_gen;
              new_due_clear                 = 1'b1;
              tmr_op                        = CR_TOP_INIT;
            end
          end
          OE_CMD_CLOSE: begin
            if (open_state && !old_close) begin
              new_rec[CR_CLOSE_BIT] = 1'b1;
            end else if (old_state == OE_ST_SYN_SENT) begin
              go_closed = 1'b1;
              ev_valid  = 1'b1;
              ev_code   = OE_EV_CLOSED;
            end
          end
          default: begin
            // Abort and parity reset
            if (old_state != OE_ST_CLOSED) begin
              go_closed = 1'b1;
              rst_owed  = old_state != OE_ST_SYN_SENT;
              ev_valid  = 1'b1;
              ev_code   = (p2_code == CR_CMD_PARITY) ? OE_EV_PARITY : OE_EV_ABORTED;
            end
          end
        endcase
      end

      OE_EK_TIMER: begin
        if (timer_live) begin
          if (old_state == OE_ST_TIME_WAIT) begin
            go_closed = 1'b1;
            ev_valid  = 1'b1;
            ev_code   = OE_EV_CLOSED;
          end else if (old_state == OE_ST_SYN_SENT) begin
            if (retry_out) begin
              go_closed = 1'b1;
              ev_valid  = 1'b1;
              ev_code   = OE_EV_OPEN_FAILED;
            end else begin
              new_rec[CR_RETRY_LSB+:CR_RETRY_W] = retry_next[CR_RETRY_W-1:0];
              new_rec[CR_SYN_BIT]               = 1'b1;
              tmr_op                            = CR_TOP_BACKOFF;
            end
          end else if (synced && (in_flight || (open_state && old_wnd == 16'd0))) begin
            if (retry_out) begin
              go_closed = 1'b1;
              rst_owed  = 1'b1;
              ev_valid  = 1'b1;
              ev_code   = OE_EV_RETRY_RESET;
            end else begin
              new_rec[CR_RETRY_LSB+:CR_RETRY_W] = retry_next[CR_RETRY_W-1:0];
              tmr_op                            = CR_TOP_BACKOFF;
              if (in_flight) begin
                rtx_valid = data_in_flight;
                if (old_fin_sent) begin
                  new_rec[CR_FIN_AGAIN_BIT] = 1'b1;
                  fin_after_walk            = data_in_flight;
                end
              end else begin
                new_rec[CR_PROBE_BIT] = 1'b1;
              end
            end
          end else begin
            tmr_op = CR_TOP_STOP;
          end
        end
      end

      default: begin
      end
    endcase

    // OWED ACK
    // A delayed ACK keeps the deadline of the oldest unacknowledged segment. One due at once
    // leaves a request that is already up alone and otherwise brings the deadline forward.
    // Neither clears the due flag, because a deadline met after stage 1 read the flag has
    // already raised the request, and a fall would unmask a pure ACK handed over meanwhile.
    if (ack_soon && !(old_owed && p2_due)) begin
      new_rec[CR_OWED_BIT]                 = 1'b1;
      new_rec[CR_DEADLINE_LSB+:OE_STAMP_W] = soon_stamp;
    end else if (ack_later && !old_owed) begin
      new_rec[CR_OWED_BIT]                 = 1'b1;
      new_rec[CR_DEADLINE_LSB+:OE_STAMP_W] = later_stamp;
    end

    // CLOSED
    // Every path to CLOSED drops what the session owed and stops its timer; only an RST may
    // stay owed.
    if (go_closed) begin
      new_rec[CR_ST_LSB+:OE_ST_W]   = OE_ST_CLOSED;
      new_rec[CR_OWED_BIT]          = 1'b0;
      new_rec[CR_SYN_BIT]           = 1'b0;
      new_rec[CR_CLOSE_BIT]         = 1'b0;
      new_rec[CR_FIN_AGAIN_BIT]     = 1'b0;
      new_rec[CR_PROBE_BIT]         = 1'b0;
      new_rec[CR_RTT_ON_BIT]        = 1'b0;
      new_rec[CR_DUP_LSB+:CR_DUP_W] = {CR_DUP_W{1'b0}};
      new_due_clear                 = 1'b1;
      rtx_valid                     = 1'b0;
      fin_after_walk                = 1'b0;
      tmr_op                        = CR_TOP_STOP;
    end
    if (rst_owed) begin
      new_rec[CR_RST_BIT] = 1'b1;
    end

    // TIMER STATE
    if (tmr_op != CR_TOP_NONE) begin
      new_rec[CR_ARMED_BIT] = tmr_op == CR_TOP_START || tmr_op == CR_TOP_BACKOFF ||
          tmr_op == CR_TOP_WAIT;
      new_rec[CR_GEN_LSB+:CR_GEN_W] = old_gen + GEN_ONE;
    end
  end

  assign ack_owed = ack_soon || ack_later;

endmodule
