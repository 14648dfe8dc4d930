// Message intake: checks, send buffer writes, payload sum, launch queue and verdict FIFO.
module sptr_oe_txin #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6,
    parameter LQ_AW   = 4,
    parameter VRD_AW  = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_app_tvalid,
    output wire        s_app_tready,
    input  wire [63:0] s_app_tdata,
    input  wire [ 7:0] s_app_tkeep,
    input  wire        s_app_tlast,
    input  wire [31:0] s_app_tuser,

    input  wire        s_vrd_tvalid,
    output wire        s_vrd_tready,
    input  wire [23:0] s_vrd_tdata,

    input wire [7:0] csr_spec_delay,

    input wire [(1<<SESS_AW)-1:0] ctl_data_ok,
    input wire [(1<<SESS_AW)-1:0] ctl_not_closed,

    input wire       rcl_free,
    input wire [3:0] rcl_free_sess,
    input wire [5:0] rcl_free_words,

    output wire               lq_valid,
    output wire [        3:0] lq_sess,
    output wire               lq_spec,
    output wire [       15:0] lq_tag,
    output wire [        9:0] lq_len,
    output wire [        3:0] lq_outcome,
    output wire [DESC_AW-1:0] lq_desc,
    output wire [SBUF_AW-1:0] lq_start,
    output wire [       15:0] lq_sum,
    output wire               lq_complete,
    output wire [        6:0] lq_remain,
    output wire               lq_due,
    output wire [        7:0] lq_countdown,
    output wire               lq_stale,
    input  wire               lq_pop,
    output wire               txin_first,

    output wire [          (1<<SESS_AW)-1:0] txin_busy,
    output wire [    (SBUF_AW<<SESS_AW)-1:0] txin_word_tail,
    output wire [((DESC_AW+1)<<SESS_AW)-1:0] txin_desc_tail,
    output wire [          (1<<SESS_AW)-1:0] txin_ring_empty,

    output wire        vrd_valid,
    output wire        vrd_send,
    output wire [15:0] vrd_tag,
    output wire        vrd_in_valid,
    output wire        vrd_in_send,
    output wire [15:0] vrd_in_tag,
    input  wire        vrd_take,

    input  wire                       sbuf_txin_grant,
    output wire                       txin_sbuf_we,
    output wire [SESS_AW+SBUF_AW-1:0] txin_sbuf_addr,
    output wire [              127:0] txin_sbuf_wdata
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_regs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam LQ_DEPTH = 1 << LQ_AW;
  localparam VRD_DEPTH = 1 << VRD_AW;
  localparam SBUF_WORDS = 1 << SBUF_AW;
  localparam DESC_COUNT = 1 << DESC_AW;
  localparam FREE_W = SBUF_AW + 1;
  localparam DFREE_W = DESC_AW + 1;
  localparam DPOS_W = DESC_AW + 1;  // ring position with a lap bit
  localparam ADDR_W = SESS_AW + SBUF_AW;
  localparam PEND_AW = (LQ_AW < 2) ? 2 : LQ_AW;
  localparam PEND_DEPTH = 1 << PEND_AW;
  localparam TICKET_W = PEND_AW + 2;
  localparam OWED_W = 16;
  localparam BEATS_W = 8;
  localparam REMAIN_W = 7;
  localparam [TICKET_W-1:0] SETTLE_WORDS = 2;  // words a complete head may still owe the RAM
  localparam [7:0] SPEC_LEAD = 8'd3;  // first shown at F + 1, zero at F + SPEC_DELAY - 2
  localparam [OE_LEN_W-1:0] LEN_MAX = OE_MSG_MAX;
  localparam NEED_W = 7;
  localparam WIDE_W = FREE_W + NEED_W;  // counts and word amounts side by side, any SBUF_AW
  localparam [FREE_W-1:0] FREE_INIT = SBUF_WORDS;
  localparam [DFREE_W-1:0] DFREE_INIT = DESC_COUNT;
  localparam [LQ_AW:0] LQ_FULL = LQ_DEPTH;
  localparam [VRD_AW:0] VRD_FULL = VRD_DEPTH;

  // RESET RELEASE
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ONES' COMPLEMENT ARITHMETIC
  // A carry out of bit 15 re-enters at bit 0 because 2^16 is 1 modulo 65,535.
  function [31:0] csa_wrap;
    input [15:0] a;
    input [15:0] b;
    input [15:0] c;
    reg [15:0] sum_bits;
    reg [15:0] carry_bits;
    begin
      sum_bits   = a ^ b ^ c;
      carry_bits = (a & b) | (a & c) | (b & c);
      csa_wrap   = {sum_bits, carry_bits[14:0], carry_bits[15]};
    end
  endfunction

  function [15:0] add_wrap;
    input [15:0] a;
    input [15:0] b;
    reg [16:0] plain;
    reg [15:0] plus_one;
    begin
      plain    = {1'b0, a} + {1'b0, b};
      plus_one = a + b + 16'd1;
      add_wrap = plain[16] ? plus_one : plain[15:0];
    end
  endfunction

  // LAUNCH QUEUE POINTERS
  reg     [   LQ_AW-1:0] lq_wr_ptr;
  reg     [   LQ_AW-1:0] lq_rd_ptr;
  reg     [     LQ_AW:0] lq_count;

  // BEAT
  wire                   app_beat;
  reg                    in_msg_q;
  wire                   first;
  wire                   last;
  wire    [OE_TAG_W-1:0] u_tag;
  wire    [OE_LEN_W-1:0] u_len;
  wire                   u_spec;
  wire    [ SESS_AW-1:0] u_sess;
  reg     [        63:0] beat_masked;
  integer                lane;

  assign app_beat = s_app_tvalid && s_app_tready;
  assign first    = !in_msg_q;
  assign last     = s_app_tlast;
  assign u_tag    = s_app_tuser[OE_AU_TAG_LSB+:OE_TAG_W];
  assign u_len    = s_app_tuser[OE_AU_LEN_LSB+:OE_LEN_W];
  assign u_spec   = s_app_tuser[OE_AU_SPEC_BIT];
  assign u_sess   = s_app_tuser[OE_AU_SESS_LSB+:SESS_AW];

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      beat_masked[8*lane+:8] = s_app_tkeep[lane] ? s_app_tdata[8*lane+:8] : 8'd0;
    end
  end

  // SESSION SPACE
  reg  [  FREE_W-1:0] free_words    [0:NS-1];
  reg  [ DFREE_W-1:0] free_descs    [0:NS-1];
  reg  [ SBUF_AW-1:0] word_tail     [0:NS-1];
  reg  [  DPOS_W-1:0] desc_tail     [0:NS-1];

  // FIRST-BEAT CHECKS
  // The rounding sums keep only their quotient bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        10:0] len_round;
  wire [        10:0] beats_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         6:0] need;
  wire [  WIDE_W-1:0] need_wide;
  wire [  WIDE_W-1:0] free_wide;
  wire                state_ok;
  wire                len_ok;
  wire                space_ok;
  reg  [OE_OUT_W-1:0] first_outcome;
  wire                first_accept;

  assign len_round = {1'b0, u_len} + 11'd15;
  assign need = len_round[10:4];
  assign state_ok = ctl_data_ok[u_sess];
  assign len_ok = (u_len != {OE_LEN_W{1'b0}}) && (u_len <= LEN_MAX);
  assign need_wide = {{FREE_W{1'b0}}, need};
  assign free_wide = {{NEED_W{1'b0}}, free_words[u_sess]};
  assign space_ok = (free_wide >= need_wide) && (free_descs[u_sess] != {DFREE_W{1'b0}});

  always @(*) begin
    if (!state_ok) begin
      first_outcome = OE_OUT_STATE;
    end else if (!len_ok) begin
      first_outcome = OE_OUT_LENGTH;
    end else if (!space_ok) begin
      first_outcome = OE_OUT_SPACE;
    end else begin
      first_outcome = OE_OUT_SENT;
    end
  end

  assign first_accept = first_outcome == OE_OUT_SENT;

  // LENGTH TRACKING
  reg  [BEATS_W-1:0] beats_left_q;  // beats still due by the stated length, this one included
  reg  [        7:0] keep_last_q;
  reg                keep_break_q;
  wire [BEATS_W-1:0] beats_now;
  wire [        7:0] keep_last_now;
  wire               keep_break_now;
  wire               len_bad;
  wire [BEATS_W-1:0] beats_after;

  assign beats_round = {1'b0, u_len} + 11'd7;
  assign beats_now = first ? beats_round[10:3] : beats_left_q;
  assign keep_last_now = !first ? keep_last_q :
      (u_len[2:0] == 3'd0) ? 8'hFF : ((8'd1 << u_len[2:0]) - 8'd1);
  assign keep_break_now = !first && keep_break_q;
  assign len_bad = keep_break_now || (beats_now != {{(BEATS_W - 1) {1'b0}}, 1'b1}) ||
      (s_app_tkeep != keep_last_now);
  assign beats_after = (beats_now == {BEATS_W{1'b0}}) ? {BEATS_W{1'b0}} :
      beats_now - {{(BEATS_W - 1) {1'b0}}, 1'b1};

  // MESSAGE STATE
  reg  [ SESS_AW-1:0] cur_sess_q;
  reg                 cur_ok_q;
  reg  [         6:0] cur_need_q;
  reg  [ SBUF_AW-1:0] cur_start_q;
  reg  [  DPOS_W-1:0] cur_desc_q;
  reg  [   LQ_AW-1:0] cur_index_q;
  reg  [OE_SUM_W-1:0] sum_q;
  reg                 half_q;
  reg  [        63:0] low_q;
  reg  [ SBUF_AW-1:0] word_addr_q;
  reg  [         6:0] words_left_q;
  wire                cur_ok_now;
  wire [ SESS_AW-1:0] sess_now;
  wire                half_now;
  wire [ SBUF_AW-1:0] word_addr_now;
  wire [         6:0] words_left_now;
  wire                reserve;
  wire                rollback;
  wire                final_ok;

  assign cur_ok_now = first ? first_accept : cur_ok_q;
  assign sess_now = first ? u_sess : cur_sess_q;
  assign half_now = !first && half_q;
  assign word_addr_now = first ? word_tail[u_sess] : word_addr_q;
  assign words_left_now = first ? need : words_left_q;
  assign final_ok = cur_ok_now && !len_bad;
  assign reserve = app_beat && first && first_accept && !(last && len_bad);
  assign rollback = app_beat && !first && last && cur_ok_q && len_bad;

  // PAYLOAD SUM
  // Byte 0 of the message is the high byte of its first 16-bit word.
  wire [OE_SUM_W-1:0] sum_in;
  wire [        31:0] sum_level1;
  wire [        31:0] sum_level2;
  wire [        31:0] sum_level3;
  wire [OE_SUM_W-1:0] sum_next;
  wire [OE_SUM_W-1:0] word_be0;
  wire [OE_SUM_W-1:0] word_be1;
  wire [OE_SUM_W-1:0] word_be2;
  wire [OE_SUM_W-1:0] word_be3;

  assign word_be0 = {beat_masked[7:0], beat_masked[15:8]};
  assign word_be1 = {beat_masked[23:16], beat_masked[31:24]};
  assign word_be2 = {beat_masked[39:32], beat_masked[47:40]};
  assign word_be3 = {beat_masked[55:48], beat_masked[63:56]};
  assign sum_in = first ? {OE_SUM_W{1'b0}} : sum_q;
  assign sum_level1 = csa_wrap(sum_in, word_be0, word_be1);
  assign sum_level2 = csa_wrap(sum_level1[31:16], sum_level1[15:0], word_be2);
  assign sum_level3 = csa_wrap(sum_level2[31:16], sum_level2[15:0], word_be3);
  assign sum_next = add_wrap(sum_level3[31:16], sum_level3[15:0]);

  // WORD ASSEMBLY
  wire              word_done;
  wire [     127:0] word_data;
  wire [ADDR_W-1:0] word_full_addr;

  assign word_done = app_beat && cur_ok_now && (half_now || last) && (words_left_now != 7'd0) &&
      !(first && last && len_bad);
  assign word_data = half_now ? {beat_masked, low_q} : {64'd0, beat_masked};
  assign word_full_addr = {sess_now, word_addr_now};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_msg_q     <= 1'b0;
      cur_sess_q   <= {SESS_AW{1'b0}};
      cur_ok_q     <= 1'b0;
      cur_need_q   <= 7'd0;
      cur_start_q  <= {SBUF_AW{1'b0}};
      cur_desc_q   <= {DPOS_W{1'b0}};
      cur_index_q  <= {LQ_AW{1'b0}};
      sum_q        <= {OE_SUM_W{1'b0}};
      half_q       <= 1'b0;
      word_addr_q  <= {SBUF_AW{1'b0}};
      words_left_q <= 7'd0;
      beats_left_q <= {BEATS_W{1'b0}};
      keep_last_q  <= 8'd0;
      keep_break_q <= 1'b0;
    end else if (app_beat) begin
      in_msg_q <= !last;
      sum_q <= sum_next;
      half_q <= !half_now;
      beats_left_q <= beats_after;
      keep_last_q <= keep_last_now;
      keep_break_q <= keep_break_now || (s_app_tkeep != 8'hFF) ||
          (beats_now <= {{(BEATS_W - 1) {1'b0}}, 1'b1});
      if (first) begin
        cur_sess_q  <= u_sess;
        cur_ok_q    <= first_accept;
        cur_need_q  <= need;
        cur_start_q <= word_tail[u_sess];
        cur_desc_q  <= desc_tail[u_sess];
        cur_index_q <= lq_wr_ptr;
      end
      if (word_done) begin
        word_addr_q  <= word_addr_now + {{(SBUF_AW - 1) {1'b0}}, 1'b1};
        words_left_q <= words_left_now - 7'd1;
      end else begin
        word_addr_q  <= word_addr_now;
        words_left_q <= words_left_now;
      end
    end
  end

  always @(posedge clk) begin
    if (app_beat && !half_now) begin
      low_q <= beat_masked;
    end
  end

  // SESSION COUNTS
  // A reservation, a rollback and a reclaimer free can meet on one session in one cycle.
  wire [WIDE_W-1:0] rcl_wide;
  wire [WIDE_W-1:0] cur_need_wide;

  assign rcl_wide = {{(WIDE_W - 6) {1'b0}}, rcl_free_words};
  assign cur_need_wide = {{FREE_W{1'b0}}, cur_need_q};

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire              free_hit;
      wire              rollback_hit;
      wire              reserve_hit;
      // A free count never passes its ring size, so the widening bits stay zero.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_W-1:0] words_next;
      /* verilator lint_on UNUSEDSIGNAL */

      assign free_hit = rcl_free && (rcl_free_sess[SESS_AW-1:0] == SESS_ID);
      assign rollback_hit = rollback && (cur_sess_q == SESS_ID);
      assign reserve_hit = reserve && (u_sess == SESS_ID);
      assign words_next = {{NEED_W{1'b0}}, free_words[sess_index]} +
          (free_hit ? rcl_wide : {WIDE_W{1'b0}}) +
          (rollback_hit ? cur_need_wide : {WIDE_W{1'b0}}) -
          (reserve_hit ? need_wide : {WIDE_W{1'b0}});

      assign txin_word_tail[SBUF_AW*sess_index+:SBUF_AW] = word_tail[sess_index];
      assign txin_desc_tail[DPOS_W*sess_index+:DPOS_W] = desc_tail[sess_index];
      assign txin_ring_empty[sess_index] = free_descs[sess_index] == DFREE_INIT;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          free_words[sess_index] <= FREE_INIT;
          free_descs[sess_index] <= DFREE_INIT;
          word_tail[sess_index]  <= {SBUF_AW{1'b0}};
          desc_tail[sess_index]  <= {DPOS_W{1'b0}};
        end else begin
          free_words[sess_index] <= words_next[FREE_W-1:0];
          free_descs[sess_index] <= free_descs[sess_index] +
              {{(DFREE_W - 1) {1'b0}}, free_hit} + {{(DFREE_W - 1) {1'b0}}, rollback_hit} -
              {{(DFREE_W - 1) {1'b0}}, reserve_hit};
          if (reserve_hit) begin
            word_tail[sess_index] <= word_tail[sess_index] + need_wide[SBUF_AW-1:0];
            desc_tail[sess_index] <= desc_tail[sess_index] + {{(DPOS_W - 1) {1'b0}}, 1'b1};
          end else if (rollback_hit) begin
            word_tail[sess_index] <= cur_start_q;
            desc_tail[sess_index] <= cur_desc_q;
          end
        end
      end
    end
  endgenerate

  // PENDING WORDS
  // A run of one-beat messages makes a word every cycle, faster than the RAM phases free for
  // the intake, so words queue here. A head shows complete only when its last word is at
  // most two writes away, which puts every word of it in the RAM by its go plus two.
  reg  [       127:0] pend_data       [0:PEND_DEPTH-1];
  reg  [  ADDR_W-1:0] pend_addr       [0:PEND_DEPTH-1];
  reg  [ PEND_AW-1:0] pend_wr_ptr;
  reg  [ PEND_AW-1:0] pend_rd_ptr;
  reg  [   PEND_AW:0] pend_count;
  reg  [TICKET_W-1:0] push_total;
  reg  [TICKET_W-1:0] write_total;
  wire                pend_pop;
  wire [   PEND_AW:0] pend_count_next;
  wire [TICKET_W-1:0] push_total_next;

  assign txin_sbuf_we = pend_count != {(PEND_AW + 1) {1'b0}};
  assign txin_sbuf_addr = pend_addr[pend_rd_ptr];
  assign txin_sbuf_wdata = pend_data[pend_rd_ptr];
  assign pend_pop = txin_sbuf_we && sbuf_txin_grant;
  assign pend_count_next = pend_count + {{PEND_AW{1'b0}}, word_done} - {{PEND_AW{1'b0}}, pend_pop};
  assign push_total_next = push_total + {{(TICKET_W - 1) {1'b0}}, word_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr_ptr <= {PEND_AW{1'b0}};
      pend_rd_ptr <= {PEND_AW{1'b0}};
      pend_count  <= {(PEND_AW + 1) {1'b0}};
      push_total  <= {TICKET_W{1'b0}};
      write_total <= {TICKET_W{1'b0}};
    end else begin
      pend_count <= pend_count_next;
      push_total <= push_total_next;
      if (word_done) begin
        pend_wr_ptr <= pend_wr_ptr + {{(PEND_AW - 1) {1'b0}}, 1'b1};
      end
      if (pend_pop) begin
        pend_rd_ptr <= pend_rd_ptr + {{(PEND_AW - 1) {1'b0}}, 1'b1};
        write_total <= write_total + {{(TICKET_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (word_done) begin
      pend_data[pend_wr_ptr] <= word_data;
      pend_addr[pend_wr_ptr] <= word_full_addr;
    end
  end

  // LAUNCH QUEUE
  reg  [ SESS_AW-1:0] e_sess         [0:LQ_DEPTH-1];
  reg                 e_spec         [0:LQ_DEPTH-1];
  reg  [OE_TAG_W-1:0] e_tag          [0:LQ_DEPTH-1];
  reg  [OE_LEN_W-1:0] e_len          [0:LQ_DEPTH-1];
  reg  [OE_OUT_W-1:0] e_outcome      [0:LQ_DEPTH-1];
  reg  [ DESC_AW-1:0] e_desc         [0:LQ_DEPTH-1];
  reg  [ SBUF_AW-1:0] e_start        [0:LQ_DEPTH-1];
  reg  [OE_SUM_W-1:0] e_sum          [0:LQ_DEPTH-1];
  reg                 e_complete     [0:LQ_DEPTH-1];
  reg                 e_settled      [0:LQ_DEPTH-1];
  reg  [TICKET_W-1:0] e_ticket       [0:LQ_DEPTH-1];
  reg  [REMAIN_W-1:0] e_remain       [0:LQ_DEPTH-1];
  reg  [         7:0] e_countdown    [0:LQ_DEPTH-1];
  reg                 e_stale        [0:LQ_DEPTH-1];
  wire                lq_push;
  wire                lq_full;
  wire [   LQ_AW-1:0] entry_now;
  wire [REMAIN_W-1:0] remain_after;
  wire [         7:0] countdown_load;
  wire                settle_now;
  wire [TICKET_W-1:0] unwritten_now;

  assign lq_push = app_beat && first;
  assign lq_full = lq_count == LQ_FULL;
  assign entry_now = first ? lq_wr_ptr : cur_index_q;
  assign remain_after = (beats_after > {{(BEATS_W - REMAIN_W) {1'b0}}, {REMAIN_W{1'b1}}}) ?
      {REMAIN_W{1'b1}} : beats_after[REMAIN_W-1:0];
  assign countdown_load = (csr_spec_delay > SPEC_LEAD) ? csr_spec_delay - SPEC_LEAD : 8'd0;
  assign unwritten_now = push_total_next - write_total - {{(TICKET_W - 1) {1'b0}}, pend_pop};
  assign settle_now = !final_ok || (unwritten_now <= SETTLE_WORDS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_wr_ptr <= {LQ_AW{1'b0}};
      lq_rd_ptr <= {LQ_AW{1'b0}};
      lq_count  <= {(LQ_AW + 1) {1'b0}};
    end else begin
      lq_count <= lq_count + {{LQ_AW{1'b0}}, lq_push} - {{LQ_AW{1'b0}}, lq_pop};
      if (lq_push) begin
        lq_wr_ptr <= lq_wr_ptr + {{(LQ_AW - 1) {1'b0}}, 1'b1};
      end
      if (lq_pop) begin
        lq_rd_ptr <= lq_rd_ptr + {{(LQ_AW - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Entries per session, for the close path: FIN waits until none is left.
  reg [LQ_AW:0] sess_entries_q[0:NS-1];

  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_busy
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire push_hit;
      wire pop_hit;

      assign push_hit = lq_push && u_sess == SESS_ID;
      assign pop_hit = lq_pop && e_sess[lq_rd_ptr] == SESS_ID;
      assign txin_busy[sess_index] = sess_entries_q[sess_index] != {(LQ_AW + 1) {1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sess_entries_q[sess_index] <= {(LQ_AW + 1) {1'b0}};
        end else begin
          sess_entries_q[sess_index] <= sess_entries_q[sess_index] +
              {{LQ_AW{1'b0}}, push_hit} - {{LQ_AW{1'b0}}, pop_hit};
        end
      end
    end
  endgenerate

  // Entry control fields
  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < LQ_DEPTH; entry_index = entry_index + 1) begin : g_entry
      localparam [LQ_AW-1:0] ENTRY_ID = entry_index;
      wire [TICKET_W-1:0] unwritten;
      wire [   LQ_AW-1:0] depth;  // places behind the head
      wire                queued;

      assign unwritten = e_ticket[entry_index] - write_total;
      assign depth = ENTRY_ID - lq_rd_ptr;
      assign queued = {1'b0, depth} < lq_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          e_complete[entry_index]  <= 1'b0;
          e_settled[entry_index]   <= 1'b0;
          e_ticket[entry_index]    <= {TICKET_W{1'b0}};
          e_remain[entry_index]    <= {REMAIN_W{1'b0}};
          e_countdown[entry_index] <= 8'd0;
          e_outcome[entry_index]   <= OE_OUT_SENT;
          e_stale[entry_index]     <= 1'b0;
        end else begin
          if (lq_push && lq_wr_ptr == ENTRY_ID) begin
            e_countdown[entry_index] <= countdown_load;
          end else if (e_countdown[entry_index] != 8'd0) begin
            e_countdown[entry_index] <= e_countdown[entry_index] - 8'd1;
          end

          // An entry whose session shows CLOSED while it waits is of an earlier incarnation.
          // Every open follows at least one cycle in CLOSED, so no number of opens hides it.
          if (lq_push && lq_wr_ptr == ENTRY_ID) begin
            e_stale[entry_index] <= 1'b0;
          end else if (queued && !ctl_not_closed[e_sess[entry_index]]) begin
            e_stale[entry_index] <= 1'b1;
          end

          if (app_beat && entry_now == ENTRY_ID) begin
            e_remain[entry_index]   <= last ? {REMAIN_W{1'b0}} : remain_after;
            e_complete[entry_index] <= last;
            e_settled[entry_index]  <= last && settle_now;
            e_ticket[entry_index]   <= push_total_next;
            if (first) begin
              e_outcome[entry_index] <= (last && first_accept && len_bad) ? OE_OUT_LENGTH :
                  first_outcome;
            end else if (last && cur_ok_q && len_bad) begin
              e_outcome[entry_index] <= OE_OUT_LENGTH;
            end
          end else if (e_complete[entry_index] && !e_settled[entry_index] &&
                       unwritten <= SETTLE_WORDS) begin
            e_settled[entry_index] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // Entry data fields
  always @(posedge clk) begin
    if (lq_push) begin
      e_sess[lq_wr_ptr]  <= u_sess;
      e_spec[lq_wr_ptr]  <= u_spec;
      e_tag[lq_wr_ptr]   <= u_tag;
      e_len[lq_wr_ptr]   <= u_len;
      e_desc[lq_wr_ptr]  <= desc_tail[u_sess][DESC_AW-1:0];
      e_start[lq_wr_ptr] <= word_tail[u_sess];
    end
    if (app_beat && last) begin
      e_sum[entry_now] <= sum_next;
    end
  end

  // Head
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OE_SESS_W+SESS_AW-1:0] sess_wide;  // zero-extends the session to the field width
  /* verilator lint_on UNUSEDSIGNAL */

  assign sess_wide    = {{OE_SESS_W{1'b0}}, e_sess[lq_rd_ptr]};
  assign lq_valid     = lq_count != {(LQ_AW + 1) {1'b0}};
  assign lq_sess      = sess_wide[OE_SESS_W-1:0];
  assign lq_spec      = e_spec[lq_rd_ptr];
  assign lq_tag       = e_tag[lq_rd_ptr];
  assign lq_len       = e_len[lq_rd_ptr];
  assign lq_outcome   = e_outcome[lq_rd_ptr];
  assign lq_desc      = e_desc[lq_rd_ptr];
  assign lq_start     = e_start[lq_rd_ptr];
  assign lq_sum       = e_sum[lq_rd_ptr];
  assign lq_complete  = e_complete[lq_rd_ptr] && e_settled[lq_rd_ptr];
  assign lq_remain    = e_remain[lq_rd_ptr];
  assign lq_countdown = e_countdown[lq_rd_ptr];
  assign lq_due       = e_countdown[lq_rd_ptr] == 8'd0;
  assign lq_stale     = e_stale[lq_rd_ptr];

  assign s_app_tready = ready_q && !lq_full;

  // A first beat into an empty queue: the message is the head from this cycle.
  assign txin_first   = lq_push && (lq_count == {(LQ_AW + 1) {1'b0}});

  // VERDICT FIFO
  reg  [OE_TAG_W-1:0] vf_tag         [0:VRD_DEPTH-1];
  reg                 vf_send        [0:VRD_DEPTH-1];
  reg  [  VRD_AW-1:0] vf_wr_ptr;
  reg  [  VRD_AW-1:0] vf_rd_ptr;
  reg  [  VRD_AW-1:0] vf_rd_next;
  reg  [    VRD_AW:0] vf_count;
  reg  [  OWED_W-1:0] owed_q;
  wire                vrd_arrive;
  wire                take_unmatched;
  wire                vrd_discard;
  wire                vf_push;
  wire                vf_pop;

  assign vrd_arrive = s_vrd_tvalid && s_vrd_tready;
  assign take_unmatched = vrd_take && !vrd_valid;
  assign vrd_discard = vrd_arrive && ((owed_q != {OWED_W{1'b0}}) || take_unmatched);
  assign vf_push = vrd_arrive && !vrd_discard;
  assign vf_pop = vrd_take && vrd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_wr_ptr  <= {VRD_AW{1'b0}};
      vf_rd_ptr  <= {VRD_AW{1'b0}};
      vf_rd_next <= {{(VRD_AW - 1) {1'b0}}, 1'b1};
      vf_count   <= {(VRD_AW + 1) {1'b0}};
      owed_q     <= {OWED_W{1'b0}};
    end else begin
      vf_count <= vf_count + {{VRD_AW{1'b0}}, vf_push} - {{VRD_AW{1'b0}}, vf_pop};
      owed_q   <= owed_q + {{(OWED_W - 1) {1'b0}}, take_unmatched} -
          {{(OWED_W - 1) {1'b0}}, vrd_discard};
      if (vf_push) begin
        vf_wr_ptr <= vf_wr_ptr + {{(VRD_AW - 1) {1'b0}}, 1'b1};
      end
      if (vf_pop) begin
        vf_rd_ptr  <= vf_rd_next;
        vf_rd_next <= vf_rd_next + {{(VRD_AW - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (vf_push) begin
      vf_tag[vf_wr_ptr]  <= s_vrd_tdata[OE_VRD_TAG_LSB+:OE_TAG_W];
      vf_send[vf_wr_ptr] <= s_vrd_tdata[OE_VRD_SEND_BIT];
    end
  end

  assign vrd_valid    = vf_count != {(VRD_AW + 1) {1'b0}};
  assign vrd_send     = vf_send[vf_rd_ptr];
  assign vrd_tag      = vf_tag[vf_rd_ptr];
  assign s_vrd_tready = ready_q && (vf_count != VRD_FULL);

  // VERDICT BEHIND THE OPEN FRAMES
  // Speculative frames already launched take their verdicts first, so the head's own verdict
  // sits behind theirs. With none launched this is a verdict accepted into the empty FIFO in
  // this cycle, with one launched the entry behind the FIFO head or a verdict accepted into
  // that place. Behind two open frames the head cannot launch, and nothing is shown.
  reg  [1:0] spec_ahead_q;  // launched speculative messages, verdicts not yet taken
  wire       spec_launch;
  wire       vf_empty;
  wire       vf_single;
  wire       vf_behind;

  assign spec_launch = lq_pop && lq_spec;
  assign vf_empty = vf_count == {(VRD_AW + 1) {1'b0}};
  assign vf_single = vf_count == {{VRD_AW{1'b0}}, 1'b1};
  assign vf_behind = !vf_empty && !vf_single;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_ahead_q <= 2'd0;
    end else begin
      spec_ahead_q <= spec_ahead_q + {1'b0, spec_launch} - {1'b0, vrd_take};
    end
  end

  assign vrd_in_valid = (spec_ahead_q == 2'd0) ? (vf_push && vf_empty) :
      (spec_ahead_q == 2'd1) ? (vf_behind || (vf_push && vf_single)) : 1'b0;
  assign vrd_in_send = vf_behind ? vf_send[vf_rd_next] : s_vrd_tdata[OE_VRD_SEND_BIT];
  assign vrd_in_tag = vf_behind ? vf_tag[vf_rd_next] : s_vrd_tdata[OE_VRD_TAG_LSB+:OE_TAG_W];

endmodule
