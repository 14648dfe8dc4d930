// Retransmission walker: offers a session's sent, unacknowledged segments again in ring order.
module sptr_oe_rtx #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input wire        ctl_rtx_valid,
    input wire [ 3:0] ctl_rtx_sess,
    input wire [31:0] ctl_rtx_limit,
    input wire        ctl_rtx_one,

    input wire [          (4<<SESS_AW)-1:0] ctl_state,
    input wire [         (32<<SESS_AW)-1:0] ctl_snd_una,
    input wire [((DESC_AW+1)<<SESS_AW)-1:0] frm_res_count,
    input wire [((DESC_AW+1)<<SESS_AW)-1:0] rcl_head,
    input wire [    (SBUF_AW<<SESS_AW)-1:0] rcl_whead,
    input wire [          (1<<SESS_AW)-1:0] rcl_drain,
    input wire [((DESC_AW+1)<<SESS_AW)-1:0] rcl_drain_end,

    output wire                       rtx_fate_rd,
    output wire [SESS_AW+DESC_AW-1:0] rtx_fate_addr,
    input  wire [               58:0] rtx_fate_data,
    input  wire                       rtx_fate_perr,

    output wire               rtx_valid,
    output wire [        3:0] rtx_sess,
    output reg  [        9:0] rtx_len,
    output reg  [DESC_AW-1:0] rtx_desc,
    output reg  [SBUF_AW-1:0] rtx_start,
    output reg  [       31:0] rtx_seq,
    output reg  [       15:0] rtx_sum,
    input  wire               rtx_take,

    input wire       frm_rtx_done,
    input wire [3:0] frm_rtx_done_sess,

    output wire [       (1<<SESS_AW)-1:0] rtx_hold,
    output reg                            rtx_more,       // a walk or a waiting request
    output wire [                    2:0] rtx_pin_valid,
    output wire [3*(SESS_AW+DESC_AW)-1:0] rtx_pin_addr,

    output reg                       rtx_perr_valid,
    output reg [                3:0] rtx_perr_sess,
    output reg [SESS_AW+DESC_AW-1:0] rtx_perr_addr
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam CNT_W = DESC_AW + 1;  // ring position with a lap bit
  localparam WORDS_W = SBUF_AW + OE_MSG_WORDS_W;  // word sums at any SBUF_AW
  localparam [SESS_AW-1:0] SESS_LAST = NS - 1;
  localparam [SESS_AW-1:0] SESS_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  `include "sptr_oe_sess_port.vh"

  // SESSION VIEWS
  wire [  CNT_W-1:0] res_arr      [0:NS-1];
  wire [  CNT_W-1:0] head_arr     [0:NS-1];
  wire [SBUF_AW-1:0] whead_arr    [0:NS-1];
  wire [  CNT_W-1:0] drain_end_arr[0:NS-1];
  wire [       31:0] una_arr      [0:NS-1];
  wire [     NS-1:0] closed;

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_view
      assign res_arr[sess_index] = frm_res_count[CNT_W*sess_index+:CNT_W];
      assign head_arr[sess_index] = rcl_head[CNT_W*sess_index+:CNT_W];
      assign whead_arr[sess_index] = rcl_whead[SBUF_AW*sess_index+:SBUF_AW];
      assign drain_end_arr[sess_index] = rcl_drain_end[CNT_W*sess_index+:CNT_W];
      assign una_arr[sess_index] = ctl_snd_una[32*sess_index+:32];
      assign closed[sess_index] = ctl_state[4*sess_index+:4] == OE_ST_CLOSED;
    end
  endgenerate

  // WALK STATE
  reg                walk_q;
  reg  [SESS_AW-1:0] walk_sess_q;
  reg  [       31:0] walk_limit_q;
  reg                walk_one_q;
  reg                load_q;  // pointers are taken from the reclaimer in this cycle
  reg  [  CNT_W-1:0] rd_ptr_q;
  reg  [SBUF_AW-1:0] word_ptr_q;
  reg  [       31:0] una_q;
  reg                offer_q;
  reg  [SESS_AW-1:0] offer_sess_q;
  reg  [SESS_AW-1:0] shown_sess_q;  // session of the offer as txsched saw it last cycle
  reg                shown_q;  // an offer was shown last cycle
  reg                withdrawn_q;  // and snd_una passed it then
  wire [SESS_AW-1:0] req_sess;
  wire               req_hit_walk;
  wire               walk_closed;

  assign req_sess = ctl_rtx_sess[SESS_AW-1:0];
  assign req_hit_walk = ctl_rtx_valid && walk_q && req_sess == walk_sess_q;
  assign walk_closed = walk_q && closed[walk_sess_q];

  // READ PIPELINE
  // Reads go out one per cycle. Stage D holds the fate word, stage C decides on it. A stop
  // at C discards the read in D and the one being issued, and the pointer is set back.
  reg              d_q;
  reg  [CNT_W-1:0] d_ptr_q;
  reg              c_q;
  reg  [CNT_W-1:0] c_ptr_q;
  reg              c_perr_q;
  reg              c_dead_q;
  reg              c_old_q;  // of an earlier incarnation
  reg              c_before_q;  // starts below the limit
  reg  [     31:0] c_end_q;
  reg  [     31:0] c_seq_q;
  reg  [      9:0] c_len_q;
  reg  [     15:0] c_sum_q;
  reg  [      5:0] c_words_q;
  wire             issue;
  wire             c_acked;
  wire             c_pass;
  wire             c_offer;
  wire             c_last;
  wire             c_bad;
  wire             c_stop;
  wire             flush;
  wire             walk_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     31:0] c_gap;  // only its sign is the comparison
  wire [     31:0] d_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  // A one-segment walk whose offer was withdrawn in the cycle txsched took it has sent its
  // segment, so it ends there rather than offer the next one too.
  wire             late_take;

  assign late_take = rtx_take && withdrawn_q && walk_q && walk_one_q;
  assign flush = req_hit_walk || walk_closed || late_take;

  // The segment is wholly acknowledged when snd_una is at or past its end, modulo 2^32.
  assign c_gap = una_q - c_end_q;
  assign c_acked = !c_gap[31];
  assign c_bad = c_q && c_perr_q;
  assign c_pass = c_q && !c_perr_q && (c_dead_q || c_old_q || c_acked);
  assign c_offer = c_q && !c_perr_q && !c_dead_q && !c_old_q && !c_acked && c_before_q;
  assign c_last = c_q && !c_perr_q && !c_dead_q && !c_old_q && !c_acked && !c_before_q;
  assign c_stop = c_bad || c_offer || c_last;

  assign issue = walk_q && !load_q && !offer_q && !c_stop && !flush &&
      rd_ptr_q != res_arr[walk_sess_q];
  assign rtx_fate_rd = issue;
  assign rtx_fate_addr = {walk_sess_q, rd_ptr_q[DESC_AW-1:0]};

  // The walk is over when every resolved descriptor has been decided and nothing is offered.
  assign walk_done = walk_q && !load_q && !offer_q && !d_q && !c_q && !issue &&
      rd_ptr_q == res_arr[walk_sess_q];

  // Fate word
  wire [31:0] fate_seq;
  wire [ 9:0] fate_len;
  wire        fate_sent;
  wire [15:0] fate_sum;

  assign fate_seq = rtx_fate_data[OE_FATE_SEQ_LSB+:32];
  assign fate_len = rtx_fate_data[OE_FATE_LEN_LSB+:OE_LEN_W];
  assign fate_sent = rtx_fate_data[OE_FATE_SENT_BIT];
  assign fate_sum = rtx_fate_data[OE_FATE_SUM_LSB+:OE_SUM_W];
  assign d_gap = fate_seq - walk_limit_q;

  // A descriptor taken before the last open is passed over whatever its fate says, because its
  // sequence numbers are not those of the connection. While the session drains, these are the
  // ones from its head up to the drain end, at most a ring ahead.
  wire [CNT_W-1:0] d_old_gap;
  wire             d_old;

  assign d_old_gap = drain_end_arr[walk_sess_q] - d_ptr_q;
  assign d_old = rcl_drain[walk_sess_q] && d_old_gap != {CNT_W{1'b0}} &&
      (!d_old_gap[CNT_W-1] || d_old_gap[CNT_W-2:0] == {(CNT_W - 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_q <= 1'b0;
      c_q <= 1'b0;
    end else begin
      d_q <= issue;
      c_q <= d_q && !c_stop && !flush;
    end
  end

  always @(posedge clk) begin
    d_ptr_q    <= rd_ptr_q;
    c_ptr_q    <= d_ptr_q;
    c_perr_q   <= rtx_fate_perr;
    c_dead_q   <= !fate_sent;
    c_old_q    <= d_old;
    c_before_q <= d_gap[31];
    c_end_q    <= fate_seq + {22'd0, fate_len};
    c_seq_q    <= fate_seq;
    c_len_q    <= fate_len;
    c_sum_q    <= fate_sum;
    c_words_q  <= fate_len[9:4] + {5'd0, fate_len[3:0] != 4'd0};
    una_q      <= una_arr[walk_sess_q];
  end

  // Word arithmetic
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS_W-1:0] c_words_wide;  // widened so that any SBUF_AW takes its low bits
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SBUF_AW-1:0] word_after;

  assign c_words_wide = {{SBUF_AW{1'b0}}, c_words_q};
  assign word_after   = word_ptr_q + c_words_wide[SBUF_AW-1:0];

  // REQUESTS
  // One request waits per session. A newer one replaces it, and one for the session being
  // walked restarts that walk from the reclaimer's head. After each offer taken the walk
  // steps aside: its place is kept and the session waits again behind the others, so that
  // every session with an expiry gets its first segment out in turn.
  reg     [     NS-1:0] pend_q;
  reg     [     NS-1:0] resume_q;
  reg     [  CNT_W-1:0] resume_ptr_q                                                      [0:NS-1];
  reg     [SBUF_AW-1:0] resume_word_q                                                     [0:NS-1];
  wire                  park;
  reg     [       31:0] pend_limit_q                                                      [0:NS-1];
  reg     [     NS-1:0] pend_one_q;
  reg     [SESS_AW-1:0] turn_q;  // the session after the last one started
  reg     [SESS_AW-1:0] scan_q;  // the next waiting session from turn_q on
  reg                   scan_hit;
  integer               step;
  wire                  start;
  wire                  start_req;  // the request arriving now is for the session started

  // A rotating priority pick, so a session that stepped aside comes after every other waiting
  // one.
  always @(*) begin
    scan_hit = 1'b0;
    scan_q   = turn_q;
    for (step = NS - 1; step >= 0; step = step - 1) begin
      if (pend_q[turn_q+step[SESS_AW-1:0]] && !closed[turn_q+step[SESS_AW-1:0]]) begin
        scan_hit = 1'b1;
        scan_q   = turn_q + step[SESS_AW-1:0];
      end
    end
  end

  assign start = !walk_q && scan_hit;
  assign start_req = ctl_rtx_valid && req_sess == scan_q;

  // A fast-retransmit request that meets a waiting, parked or running expiry walk of its
  // session keeps that walk's limit and only restarts it from the head, whose first segment is
  // the oldest unacknowledged one. Taking its flag would cut the expiry's walk short.
  wire start_keep;
  wire walk_keep;

  assign start_keep = ctl_rtx_one && !pend_one_q[scan_q];
  assign walk_keep = ctl_rtx_one && !walk_one_q;
  assign park = rtx_take && offer_q && !walk_one_q && !flush;

  // The reclaimer may pass a parked walk once its retransmissions have reached T. Everything it
  // freed was acknowledged, dead or of an earlier incarnation, so such a walk goes on from the
  // reclaimer's head instead, before the ring can wrap onto the slot it stopped at.
  wire [CNT_W-1:0] resume_gap;
  wire             resume_behind;

  assign resume_gap = resume_ptr_q[scan_q] - head_arr[scan_q];
  assign resume_behind = resume_gap[CNT_W-1] && resume_gap[CNT_W-2:0] != {(CNT_W - 1) {1'b0}};

  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_pend
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire req_here;
      wire keep_here;
      wire start_here;
      wire park_here;

      assign req_here   = ctl_rtx_valid && req_sess == SESS_ID && !req_hit_walk;
      assign keep_here  = ctl_rtx_one && pend_q[sess_index] && !pend_one_q[sess_index];
      assign start_here = start && scan_q == SESS_ID;
      assign park_here  = park && walk_sess_q == SESS_ID;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q[sess_index]     <= 1'b0;
          pend_one_q[sess_index] <= 1'b0;
          resume_q[sess_index]   <= 1'b0;
        end else begin
          if (closed[sess_index] || start_here) begin
            pend_q[sess_index]   <= 1'b0;
            resume_q[sess_index] <= 1'b0;
          end else if (req_here) begin
            pend_q[sess_index]   <= 1'b1;
            resume_q[sess_index] <= 1'b0;
          end else if (park_here) begin
            pend_q[sess_index]   <= 1'b1;
            resume_q[sess_index] <= 1'b1;
          end
          if (req_here && !keep_here) begin
            pend_one_q[sess_index] <= ctl_rtx_one;
          end else if (park_here) begin
            pend_one_q[sess_index] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (req_here && !keep_here) begin
          pend_limit_q[sess_index] <= ctl_rtx_limit;
        end else if (park_here) begin
          pend_limit_q[sess_index] <= walk_limit_q;
        end
        if (park_here) begin
          resume_ptr_q[sess_index]  <= rd_ptr_q;
          resume_word_q[sess_index] <= word_ptr_q;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= {SESS_AW{1'b0}};
    end else if (start) begin
      turn_q <= (scan_q == SESS_LAST) ? {SESS_AW{1'b0}} : scan_q + SESS_ONE;
    end
  end

  // WALK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b0;
      walk_sess_q  <= {SESS_AW{1'b0}};
      walk_limit_q <= 32'd0;
      walk_one_q   <= 1'b0;
      load_q       <= 1'b0;
      rd_ptr_q     <= {CNT_W{1'b0}};
      word_ptr_q   <= {SBUF_AW{1'b0}};
    end else if (start) begin
      walk_q       <= 1'b1;
      walk_sess_q  <= scan_q;
      walk_limit_q <= (start_req && !start_keep) ? ctl_rtx_limit : pend_limit_q[scan_q];
      walk_one_q   <= (start_req && !start_keep) ? ctl_rtx_one : pend_one_q[scan_q];
      load_q       <= start_req || !resume_q[scan_q] || resume_behind;
      rd_ptr_q     <= resume_ptr_q[scan_q];
      word_ptr_q   <= resume_word_q[scan_q];
    end else if (req_hit_walk) begin
      if (!walk_keep) begin
        walk_limit_q <= ctl_rtx_limit;
        walk_one_q   <= ctl_rtx_one;
      end
      load_q <= 1'b1;
    end else if (walk_closed || late_take || c_bad || c_last || walk_done || (rtx_take && offer_q)) begin
      walk_q <= 1'b0;
      load_q <= 1'b0;
    end else if (load_q) begin
      // The head and the word head change together, so the pair is consistent in any cycle.
      load_q     <= 1'b0;
      rd_ptr_q   <= head_arr[walk_sess_q];
      word_ptr_q <= whead_arr[walk_sess_q];
    end else if (c_offer) begin
      rd_ptr_q   <= c_ptr_q + CNT_ONE;
      word_ptr_q <= word_after;
    end else begin
      if (c_pass) begin
        word_ptr_q <= word_after;
      end
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + CNT_ONE;
      end
    end
  end

  // OFFER
  // The offer stays unchanged while it is shown. A take or a restart removes it for at least
  // a cycle, so txsched never sees two offers back to back. An offer that snd_una has passed
  // meanwhile is withdrawn the same way, and the walk goes on behind it.
  reg  [31:0] offer_end_q;
  wire        offer_acked;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] offer_gap;  // only its sign is the comparison
  /* verilator lint_on UNUSEDSIGNAL */

  assign offer_gap   = una_q - offer_end_q;
  assign offer_acked = offer_q && !offer_gap[31];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (flush || rtx_take || offer_acked) begin
      offer_q <= 1'b0;
    end else if (c_offer) begin
      offer_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (c_offer) begin
      offer_end_q <= c_end_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_sess_q <= {SESS_AW{1'b0}};
      offer_sess_q <= {SESS_AW{1'b0}};
      rtx_len      <= {OE_LEN_W{1'b0}};
      rtx_desc     <= {DESC_AW{1'b0}};
      rtx_start    <= {SBUF_AW{1'b0}};
      rtx_seq      <= 32'd0;
      rtx_sum      <= 16'd0;
    end else begin
      shown_sess_q <= offer_sess_q;
      if (c_offer) begin
        offer_sess_q <= walk_sess_q;
        rtx_len      <= c_len_q;
        rtx_desc     <= c_ptr_q[DESC_AW-1:0];
        rtx_start    <= word_ptr_q;
        rtx_seq      <= c_seq_q;
        rtx_sum      <= c_sum_q;
      end
    end
  end

  assign rtx_valid = offer_q && !closed[offer_sess_q];
  assign rtx_sess  = sess_port(offer_sess_q);

  // The scheduler keeps its starvation count for the class across the gaps between offers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_more <= 1'b0;
    end else begin
      rtx_more <= walk_q || (pend_q & ~closed) != {NS{1'b0}};
    end
  end

  // FRAMES BETWEEN GO AND T
  // The framer holds at most two frames, so two bits count a session's retransmissions.
  reg  [2*NS-1:0] flight_q;
  wire [  NS-1:0] flight_any;

  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_flight
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire up;
      wire down;

      assign up = rtx_take && shown_sess_q == SESS_ID;
      assign down = frm_rtx_done && frm_rtx_done_sess[SESS_AW-1:0] == SESS_ID;
      assign flight_any[sess_index] = flight_q[2*sess_index+:2] != 2'd0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flight_q[2*sess_index+:2] <= 2'd0;
        end else begin
          flight_q[2*sess_index+:2] <= flight_q[2*sess_index+:2] + {1'b0, up} - {1'b0, down};
        end
      end

      // A waiting request holds too, so that session control sees the hold from the cycle
      // after its request until the last retransmission of the walk has reached T.
      assign rtx_hold[sess_index] = pend_q[sess_index] || (walk_q && walk_sess_q == SESS_ID) ||
          flight_any[sess_index];
    end
  endgenerate

  // PINNED DESCRIPTORS
  // The reclaimer keeps the offered descriptor, the one shown in the cycle before, and those
  // whose retransmission is between go and T, so that no word the framer may still read goes
  // back to the intake. RTX frames reach T in go order and at most two are in the framer.
  localparam PIN_W = SESS_AW + DESC_AW;

  reg  [PIN_W-1:0] shown_pin_q;
  reg  [      1:0] pin_count_q;
  reg  [PIN_W-1:0] pin_old_q;
  reg  [PIN_W-1:0] pin_new_q;
  wire [PIN_W-1:0] offer_pin;
  wire             pin_push;
  wire             pin_pop;

  assign offer_pin = {offer_sess_q, rtx_desc};
  assign pin_push  = rtx_take;
  assign pin_pop   = frm_rtx_done && pin_count_q != 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q     <= 1'b0;
      withdrawn_q <= 1'b0;
      shown_pin_q <= {PIN_W{1'b0}};
      pin_count_q <= 2'd0;
      pin_old_q   <= {PIN_W{1'b0}};
      pin_new_q   <= {PIN_W{1'b0}};
    end else begin
      shown_q     <= offer_q;
      withdrawn_q <= offer_acked && !flush && !rtx_take;
      shown_pin_q <= offer_pin;
      pin_count_q <= pin_count_q + {1'b0, pin_push} - {1'b0, pin_pop};
      if (pin_pop) begin
        pin_old_q <= pin_new_q;
      end
      if (pin_push) begin
        if (pin_count_q == 2'd0 || (pin_count_q == 2'd1 && pin_pop)) begin
          pin_old_q <= shown_pin_q;
        end else begin
          pin_new_q <= shown_pin_q;
        end
      end
    end
  end

  assign rtx_pin_valid = {offer_q || shown_q, pin_count_q == 2'd2, pin_count_q != 2'd0};
  assign rtx_pin_addr  = {offer_q ? offer_pin : shown_pin_q, pin_new_q, pin_old_q};

  // PARITY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_perr_valid <= 1'b0;
    end else begin
      rtx_perr_valid <= c_bad && !flush;
    end
  end

  always @(posedge clk) begin
    rtx_perr_sess <= sess_port(walk_sess_q);
    rtx_perr_addr <= {walk_sess_q, c_ptr_q[DESC_AW-1:0]};
  end

endmodule
