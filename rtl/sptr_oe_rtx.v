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
    input wire                              ctl_una_wr_valid,
    input wire [                       3:0] ctl_una_wr_sess,
    input wire [                      31:0] ctl_una_wr,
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

    input wire       sched_go,
    input wire [1:0] sched_cls,
    input wire       frm_queued,
    input wire [1:0] frm_queued_cls,
    input wire       frm_rtx_done,
    input wire [3:0] frm_rtx_done_sess,

    output wire [       (1<<SESS_AW)-1:0] rtx_hold,
    output wire                           rtx_due,
    output reg                            rtx_due_wait,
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
  reg                walk_oldest_q;  // owes one resend, whatever the limit
  reg                load_q;  // pointers are taken from the reclaimer in this cycle
  reg                first_q;  // the first read of this turn is not yet decided
  reg  [  CNT_W-1:0] rd_ptr_q;
  reg  [SBUF_AW-1:0] word_ptr_q;
  reg  [       31:0] una_q;
  reg                offer_q;
  reg  [SESS_AW-1:0] offer_sess_q;
  reg  [  CNT_W-1:0] offer_ptr_q;
  reg  [SESS_AW-1:0] shown_sess_q;  // session of the offer as txsched saw it last cycle
  reg                shown_q;  // an offer was shown last cycle
  reg                yield_q;  // a due session waits behind a walk that is not due
  reg                offer_last_q;  // the offer ends at or beyond the limit
  wire [SESS_AW-1:0] req_sess;
  wire               req_hit_walk;
  wire               walk_keep;
  wire               keep_hit;
  wire               restart;
  wire               walk_closed;

  // A fast-retransmit request that meets an expiry's walk keeps its place and limit, and only
  // owes one more resend. Any other request for the walked session restarts the walk.
  assign req_sess = ctl_rtx_sess[SESS_AW-1:0];
  assign req_hit_walk = ctl_rtx_valid && walk_q && req_sess == walk_sess_q;
  assign walk_keep = ctl_rtx_one && !walk_one_q;
  assign keep_hit = req_hit_walk && walk_keep;
  assign restart = req_hit_walk && !walk_keep;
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
  wire             wrap;
  wire             walk_end;
  wire             take_end;
  wire             yield;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     31:0] c_gap;  // only its sign is the comparison
  wire [     31:0] d_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush = restart || walk_closed;

  // The segment is wholly acknowledged when snd_una is at or past its end, modulo 2^32.
  assign c_gap = una_q - c_end_q;
  assign c_acked = !c_gap[31];
  assign c_bad = c_q && c_perr_q;
  assign c_pass = c_q && !c_perr_q && (c_dead_q || c_old_q || c_acked);
  assign c_offer = c_q && !c_perr_q && !c_dead_q && !c_old_q && !c_acked &&
      (c_before_q || walk_oldest_q);
  assign c_last = c_q && !c_perr_q && !c_dead_q && !c_old_q && !c_acked && !c_before_q &&
      !walk_oldest_q;
  assign c_stop = c_bad || c_offer || c_last;

  assign issue = walk_q && !load_q && !offer_q && !c_stop && !flush && !yield &&
      rd_ptr_q != res_arr[walk_sess_q];
  assign rtx_fate_rd = issue;
  assign rtx_fate_addr = {walk_sess_q, rd_ptr_q[DESC_AW-1:0]};

  // The walk is over when every resolved descriptor has been decided and nothing is offered.
  assign walk_done = walk_q && !load_q && !offer_q && !d_q && !c_q &&
      rd_ptr_q == res_arr[walk_sess_q];

  // Yield
  // A walk that is not due steps aside for a due session as it does after a take, unless it
  // restarts or ends in this cycle. Its place is the oldest segment not yet decided, so the
  // offer it withdraws or the read it drops is read again when it resumes.
  wire               take_park;
  wire               end_park;
  wire               park;
  wire [  CNT_W-1:0] yield_ptr;
  wire [SBUF_AW-1:0] yield_word;

  // A walk that owes a resend and has read past every segment goes on once from the
  // reclaimer's head as a one-segment walk, so the oldest unacknowledged segment is resent.
  assign wrap = walk_done && walk_oldest_q && !walk_one_q;

  assign take_end = rtx_take && offer_q;
  assign walk_end = walk_closed || c_bad || c_last || (walk_done && !wrap) || take_end;
  assign yield = yield_q && walk_q && !restart && !walk_end;
  assign take_park = take_end && !walk_one_q && (!offer_last_q || keep_hit) && !flush;

  // A kept request in the cycle a walk would end parks it at its place instead, because the
  // resend it owes has not been decided yet.
  assign end_park = keep_hit && !walk_closed && (c_last || (walk_done && !wrap));
  assign park = take_park || yield || end_park;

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
      c_q <= d_q && !c_stop && !flush && !yield;
    end
  end

  // SND_UNA
  // Session control's write register is taken a cycle ahead of the session flops, so una_q and
  // the offer's flag below hold snd_una as the session shows it in their own cycle. An ACK then
  // stops a hand-over decided in the cycle it takes effect.
  wire [31:0] una_next;

  assign una_next = (ctl_una_wr_valid && ctl_una_wr_sess[SESS_AW-1:0] == walk_sess_q) ?
      ctl_una_wr : una_arr[walk_sess_q];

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
    una_q      <= una_next;
  end

  // Word arithmetic
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS_W-1:0] c_words_wide;  // widened so that any SBUF_AW takes its low bits
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SBUF_AW-1:0] word_after;

  assign c_words_wide = {{SBUF_AW{1'b0}}, c_words_q};
  assign word_after = word_ptr_q + c_words_wide[SBUF_AW-1:0];

  assign yield_ptr = offer_q ? offer_ptr_q : c_pass ? c_ptr_q + CNT_ONE : c_q ? c_ptr_q :
      d_q ? d_ptr_q : rd_ptr_q;
  assign yield_word = offer_q ? rtx_start : c_pass ? word_after : word_ptr_q;

  // REQUESTS
  // One request waits per session, and a newer one replaces it unless it is kept (below).
  // After each offer taken the walk steps aside: its place is kept and the session waits again
  // behind the others, so that every session with an expiry gets its first segment out in turn.
  reg     [     NS-1:0] pend_q;
  wire    [     NS-1:0] pend_next;
  reg     [     NS-1:0] resume_q;
  reg     [  CNT_W-1:0] resume_ptr_q                                                      [0:NS-1];
  reg     [SBUF_AW-1:0] resume_word_q                                                     [0:NS-1];
  reg     [       31:0] pend_limit_q                                                      [0:NS-1];
  reg     [     NS-1:0] pend_one_q;
  reg     [     NS-1:0] pend_oldest_q;
  reg     [SESS_AW-1:0] turn_q;  // the session after the last one started
  reg     [SESS_AW-1:0] scan_q;  // the next waiting session from turn_q on
  wire                  scan_hit;
  wire    [     NS-1:0] due;
  wire    [     NS-1:0] live;
  wire    [     NS-1:0] live_due;
  wire    [     NS-1:0] scan_mask;
  wire    [     NS-1:0] turn_mask;  // sessions from turn_q up
  wire    [     NS-1:0] scan_upper;
  wire    [     NS-1:0] scan_from;
  reg     [     NS-1:0] scan_below;  // a candidate lies below this session
  wire    [     NS-1:0] scan_pick;  // one-hot
  integer               step;
  wire                  start;
  wire                  start_req;  // the request arriving now is for the session started

  // A rotating priority pick over the due sessions if there are any, else over all waiting
  // ones, so a session that stepped aside comes after every other waiting one of its kind. The
  // pick is one-hot, because the hold and the yield are decided from it in the same cycle.
  assign live = pend_q & ~closed;
  assign live_due = live & due;
  assign scan_mask = (live_due != {NS{1'b0}}) ? live_due : live;
  assign turn_mask = {NS{1'b1}} << turn_q;
  assign scan_upper = scan_mask & turn_mask;
  assign scan_from = (scan_upper != {NS{1'b0}}) ? scan_upper : scan_mask;
  assign scan_pick = scan_from & ~scan_below;
  assign scan_hit = scan_mask != {NS{1'b0}};

  always @(*) begin
    scan_below[0] = 1'b0;
    for (step = 1; step < NS; step = step + 1) begin
      scan_below[step] = scan_below[step-1] || scan_from[step-1];
    end
  end

  always @(*) begin
    scan_q = {SESS_AW{1'b0}};
    for (step = 0; step < NS; step = step + 1) begin
      if (scan_pick[step]) begin
        scan_q = scan_q | step[SESS_AW-1:0];
      end
    end
  end

  assign start = !walk_q && scan_hit;
  assign start_req = ctl_rtx_valid && scan_pick[req_sess];

  // A fast request and an expiry's request or walk of one session, met in either order, make
  // one walk that owes a resend beyond the limit until its next take, so that a walk left with
  // nothing below the limit still resends the next unacknowledged segment.
  wire pick_one;
  wire pick_oldest;
  wire pick_resume;
  wire start_keep;
  wire start_join;
  wire walk_join;
  wire join_take;
  wire walk_oldest_next;
  reg  join_q;  // an expiry restarted a fast walk in the cycle before

  assign pick_one = (pend_one_q & scan_pick) != {NS{1'b0}};
  assign pick_oldest = (pend_oldest_q & scan_pick) != {NS{1'b0}};
  assign pick_resume = (resume_q & scan_pick) != {NS{1'b0}};
  assign start_keep = ctl_rtx_one && !pick_one;
  assign start_join = !ctl_rtx_one && pick_one;
  assign walk_join = !ctl_rtx_one && walk_one_q && !take_end;

  // A go in the cycle after an expiry restarted a fast walk carries the offer that txsched
  // decided before the restart. That segment was resent after the fast request, so it pays
  // the debt even though the walk has withdrawn the offer.
  assign join_take = join_q && rtx_take;
  assign walk_oldest_next = (req_hit_walk && (walk_keep || walk_join)) ||
      (walk_oldest_q && !take_end && !join_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_q <= 1'b0;
    end else begin
      join_q <= restart && walk_join;
    end
  end

  // Picked session's state
  reg [  CNT_W-1:0] pick_resume_ptr;
  reg [SBUF_AW-1:0] pick_resume_word;
  reg [       31:0] pick_limit;
  reg [  CNT_W-1:0] pick_head;

  always @(*) begin
    pick_resume_ptr = {CNT_W{1'b0}};
    pick_resume_word = {SBUF_AW{1'b0}};
    pick_limit = 32'd0;
    pick_head = {CNT_W{1'b0}};
    for (step = 0; step < NS; step = step + 1) begin
      pick_resume_ptr = pick_resume_ptr | (resume_ptr_q[step] & {CNT_W{scan_pick[step]}});
      pick_resume_word = pick_resume_word | (resume_word_q[step] & {SBUF_AW{scan_pick[step]}});
      pick_limit = pick_limit | (pend_limit_q[step] & {32{scan_pick[step]}});
      pick_head = pick_head | (head_arr[step] & {CNT_W{scan_pick[step]}});
    end
  end

  // The reclaimer may pass a parked walk once its retransmissions have reached T. Everything it
  // freed was acknowledged, dead or of an earlier incarnation, so such a walk goes on from the
  // reclaimer's head instead, before the ring can wrap onto the slot it stopped at.
  wire [CNT_W-1:0] resume_gap;
  wire             resume_behind;

  assign resume_gap = pick_resume_ptr - pick_head;
  assign resume_behind = resume_gap[CNT_W-1] && resume_gap[CNT_W-2:0] != {(CNT_W - 1) {1'b0}};

  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_pend
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire req_here;
      wire keep_here;
      wire join_here;
      wire start_here;
      wire park_here;

      assign req_here = ctl_rtx_valid && req_sess == SESS_ID && !req_hit_walk;
      assign keep_here = ctl_rtx_one && pend_q[sess_index] && !pend_one_q[sess_index];
      assign join_here = !ctl_rtx_one && pend_q[sess_index] && pend_one_q[sess_index];
      assign start_here = start && scan_pick[sess_index];
      assign park_here = park && walk_sess_q == SESS_ID;
      assign pend_next[sess_index] = (closed[sess_index] || start_here) ? 1'b0 :
          (req_here || park_here) ? 1'b1 : pend_q[sess_index];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q[sess_index]        <= 1'b0;
          pend_one_q[sess_index]    <= 1'b0;
          pend_oldest_q[sess_index] <= 1'b0;
          resume_q[sess_index]      <= 1'b0;
        end else begin
          pend_q[sess_index] <= pend_next[sess_index];
          if (closed[sess_index] || start_here || (req_here && !keep_here)) begin
            resume_q[sess_index] <= 1'b0;
          end else if (park_here) begin
            resume_q[sess_index] <= !load_q;
          end
          if (req_here && !keep_here) begin
            pend_one_q[sess_index] <= ctl_rtx_one;
          end else if (park_here) begin
            pend_one_q[sess_index] <= walk_one_q;
          end
          if (closed[sess_index] || start_here) begin
            pend_oldest_q[sess_index] <= 1'b0;
          end else if (req_here && (keep_here || join_here)) begin
            pend_oldest_q[sess_index] <= 1'b1;
          end else if (park_here) begin
            pend_oldest_q[sess_index] <= walk_oldest_next;
          end
        end
      end

      always @(posedge clk) begin
        if (req_here && !keep_here) begin
          pend_limit_q[sess_index] <= ctl_rtx_limit;
        end else if (park_here) begin
          pend_limit_q[sess_index] <= walk_limit_q;
        end
        if (take_park && walk_sess_q == SESS_ID) begin
          resume_ptr_q[sess_index]  <= rd_ptr_q;
          resume_word_q[sess_index] <= word_ptr_q;
        end else if (park_here) begin
          resume_ptr_q[sess_index]  <= yield_ptr;
          resume_word_q[sess_index] <= yield_word;
        end
      end
    end
  endgenerate

  // STARVATION COUNTS
  // A session counts the message and control gos while it is owed a retransmission: from its
  // request while the request waits, the walk is parked or walked, and the session is open.
  // The count starts at one when such a frame was handed over and had not started. The
  // registered count already holds the go of the cycle before, which txsched relies on.
  localparam [3:0] GUARD = OE_GUARD_FRAMES;

  wire          higher_go;
  wire          queued_higher;
  wire [NS-1:0] owed;
  wire [NS-1:0] due_next;
  reg  [   3:0] starve_q      [0:NS-1];

  assign higher_go = sched_go && (sched_cls == OE_CLS_MSG || sched_cls == OE_CLS_CTL);
  assign queued_higher = frm_queued &&
      (frm_queued_cls == OE_CLS_MSG || frm_queued_cls == OE_CLS_CTL);

  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_starve
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire       begin_here;
      wire [3:0] starve_next;

      assign owed[sess_index] = (pend_q[sess_index] || (walk_q && walk_sess_q == SESS_ID)) &&
          !closed[sess_index];
      assign begin_here = ctl_rtx_valid && req_sess == SESS_ID && !closed[sess_index];
      assign starve_next = owed[sess_index] ?
          ((starve_q[sess_index] == GUARD) ? GUARD : starve_q[sess_index] + {3'd0, higher_go}) :
          begin_here ? {3'd0, queued_higher} + {3'd0, higher_go} : 4'd0;
      assign due[sess_index] = starve_q[sess_index] == GUARD;
      assign due_next[sess_index] = starve_next == GUARD;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          starve_q[sess_index] <= 4'd0;
        end else begin
          starve_q[sess_index] <= starve_next;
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
      walk_limit_q <= (start_req && !start_keep) ? ctl_rtx_limit : pick_limit;
      walk_one_q   <= (start_req && !start_keep) ? ctl_rtx_one : pick_one;
      load_q       <= (start_req && !start_keep) || !pick_resume || resume_behind;
      rd_ptr_q     <= pick_resume_ptr;
      word_ptr_q   <= pick_resume_word;
    end else if (restart) begin
      walk_limit_q <= ctl_rtx_limit;
      walk_one_q   <= ctl_rtx_one;
      load_q       <= 1'b1;
    end else if (walk_end || yield) begin
      walk_q <= 1'b0;
      load_q <= 1'b0;
    end else if (wrap) begin
      walk_one_q <= 1'b1;
      load_q     <= 1'b1;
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

  // A turn starts at each start, and its first read is decided by the first segment stage C
  // keeps. A restart before that leaves the turn undecided.
  wire walk_next;
  wire first_next;

  assign walk_next  = start || (walk_q && (restart || !(walk_end || yield)));
  assign first_next = start || (walk_next && first_q && !(c_q && !flush && !yield));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q       <= 1'b0;
      walk_oldest_q <= 1'b0;
    end else begin
      first_q <= first_next;
      walk_oldest_q <= start ?
          pick_oldest || (start_req && (start_keep || start_join)) :
          walk_next && walk_oldest_next;
    end
  end

  // OFFER
  // The offer stays unchanged while it is shown. A take or a restart removes it for at least
  // a cycle, so txsched never sees two offers back to back. An offer that snd_una has passed
  // is hidden in that same cycle and withdrawn in the next, and the walk goes on behind it.
  // No take can follow the withdrawal, so its descriptor needs no pin beyond shown_q.
  reg  [31:0] offer_end_q;
  reg         offer_past_q;  // snd_una is at or past the offer's end in this cycle
  wire        offer_acked;
  wire        offer_load;
  wire        offer_next;
  wire [31:0] end_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] past_gap;  // only its sign is the comparison
  /* verilator lint_on UNUSEDSIGNAL */

  assign offer_acked = offer_q && offer_past_q;
  assign offer_load  = c_offer && !flush && !yield;
  assign offer_next  = (flush || rtx_take || offer_acked || yield) ? 1'b0 : offer_q || c_offer;

  // The flag is registered from next cycle's snd_una. Stage C holds nothing while an offer is
  // shown, so a cycle without one takes stage C's end, whether or not it is loaded, and the
  // decision of stage C stays out of the compare.
  assign end_next    = offer_q ? offer_end_q : c_end_q;
  assign past_gap    = una_next - end_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q      <= 1'b0;
      offer_past_q <= 1'b0;
    end else begin
      offer_q      <= offer_next;
      offer_past_q <= !past_gap[31];
    end
  end

  // Later segments start at or beyond the end of this one, so a walk whose offer reaches the
  // limit ends at its take instead of parking for a turn that would only read past it. The
  // limit counts a FIN in flight, so with one the last data segment falls a byte short and the
  // walk still parks for that empty turn.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] last_gap;  // only its sign is the comparison
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_gap = c_end_q - walk_limit_q;

  always @(posedge clk) begin
    offer_end_q <= end_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_sess_q <= {SESS_AW{1'b0}};
      offer_sess_q <= {SESS_AW{1'b0}};
      offer_ptr_q  <= {CNT_W{1'b0}};
      offer_last_q <= 1'b0;
      rtx_len      <= {OE_LEN_W{1'b0}};
      rtx_desc     <= {DESC_AW{1'b0}};
      rtx_start    <= {SBUF_AW{1'b0}};
      rtx_seq      <= 32'd0;
      rtx_sum      <= 16'd0;
    end else begin
      shown_sess_q <= offer_sess_q;
      if (offer_load) begin
        offer_sess_q <= walk_sess_q;
        offer_ptr_q  <= c_ptr_q;
        offer_last_q <= !last_gap[31];
        rtx_len      <= c_len_q;
        rtx_desc     <= c_ptr_q[DESC_AW-1:0];
        rtx_start    <= word_ptr_q;
        rtx_seq      <= c_seq_q;
        rtx_sum      <= c_sum_q;
      end
    end
  end

  // An offer of a walk that is about to step aside is hidden from its first cycle, so that
  // txsched cannot take it as it is withdrawn.
  assign rtx_valid = offer_q && !offer_past_q && !closed[offer_sess_q] && !yield_q;
  assign rtx_sess  = sess_port(offer_sess_q);
  assign rtx_due   = rtx_valid && due[offer_sess_q];

  // HOLD BUDGET
  // An RTX take, or a message or control go that makes a session due, arms the hold for the
  // next turn to start, and one that makes the walked session due renews the walk's own too.
  // The go comes a cycle after its hand-over, so 7 cycles end the hold with the 8th after it.
  localparam [3:0] HOLD_CYCLES = 4'd7;

  reg  [   3:0] arm_left_q;  // cycles left of a hand-over that no turn has claimed
  reg  [   3:0] turn_left_q;  // cycles left of the hand-over the walk claimed
  wire [NS-1:0] due_rise;
  wire          arm;
  wire          claim_go;
  wire [   3:0] arm_left_less;
  wire [   3:0] turn_left_less;
  wire [   3:0] arm_left_next;
  wire [   3:0] turn_left_next;

  assign due_rise = due_next & ~due;
  assign arm = rtx_take || due_rise != {NS{1'b0}};
  assign claim_go = start || (walk_q && due_rise[walk_sess_q]);
  assign arm_left_less = (arm_left_q == 4'd0) ? 4'd0 : arm_left_q - 4'd1;
  assign turn_left_less = (turn_left_q == 4'd0) ? 4'd0 : turn_left_q - 4'd1;
  assign arm_left_next = arm ? HOLD_CYCLES : start ? 4'd0 : arm_left_less;
  assign turn_left_next = (arm && claim_go) ? HOLD_CYCLES : start ? arm_left_less : turn_left_less;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_left_q  <= 4'd0;
      turn_left_q <= 4'd0;
    end else begin
      arm_left_q  <= arm_left_next;
      turn_left_q <= turn_left_next;
    end
  end

  // DUE WAIT
  // Both flags are registered from the next state, so they hold in the first cycle in which a
  // session is due: a higher go makes it due, and txsched decides nothing in the cycle of a go.
  // rtx_due_wait needs no offer term, because a walk that is not due hides its offer and a due
  // walk offers only once its first read is decided.
  wire walk_due_next;
  wire pend_due_next;
  wire yield_next;

  assign walk_due_next = start ? (scan_pick & due_next) != {NS{1'b0}} :
      walk_next && due_next[walk_sess_q];
  assign pend_due_next = (pend_next & due_next) != {NS{1'b0}};
  assign yield_next = walk_next && !walk_due_next && pend_due_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_q      <= 1'b0;
      rtx_due_wait <= 1'b0;
    end else begin
      yield_q <= yield_next;
      rtx_due_wait <= (walk_due_next && first_next && turn_left_next != 4'd0) ||
          (pend_due_next && !walk_due_next && arm_left_next != 4'd0);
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
      shown_pin_q <= {PIN_W{1'b0}};
      pin_count_q <= 2'd0;
      pin_old_q   <= {PIN_W{1'b0}};
      pin_new_q   <= {PIN_W{1'b0}};
    end else begin
      shown_q     <= offer_q;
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
