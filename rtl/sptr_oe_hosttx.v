// Transmit-side host FIFO: whole frames from s_host, launched by the scheduler and streamed to the framer.
module sptr_oe_hosttx #(
    parameter HOST_AW = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_host_tvalid,
    output wire        s_host_tready,
    input  wire [63:0] s_host_tdata,
    input  wire [ 7:0] s_host_tkeep,
    input  wire        s_host_tlast,

    output reg         host_valid,
    output reg  [10:0] host_bytes,
    output reg         host_due,
    output reg         host_due_wait,
    input  wire        sched_go,
    input  wire [ 1:0] sched_cls,
    input  wire        frm_queued,
    input  wire [ 1:0] frm_queued_cls,

    output wire        htx_valid,
    output wire [63:0] htx_data,
    output wire [ 7:0] htx_keep,
    output wire        htx_last,
    output wire        htx_perr,
    input  wire        htx_ready,

    output reg htx_cnt_drop,

    output reg               htx_perr_valid,
    output reg [HOST_AW-1:0] htx_perr_addr,
    output reg               htx_ev_valid
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam PTR_W = HOST_AW + 1;  // word pointers with a lap bit
  localparam BYTES_W = 11;  // bytes of a frame less one
  localparam LEN_W = BYTES_W + 1;  // length word with its parity
  localparam RAM_W = OE_WORD_W + OE_WORD_PAR_W;
  localparam [PTR_W-1:0] CAPACITY = 1 << HOST_AW;
  localparam BEAT_W = 8;
  localparam [BEAT_W-1:0] BEAT_LIMIT = 8'd189;  // beat index that can still hold byte 1,514
  localparam [BYTES_W-1:0] BYTES_M1_MAX = 11'd1513;
  localparam Q_AW = 2;
  localparam [Q_AW:0] Q_DEPTH = 1 << Q_AW;

  // RESET
  reg up;  // low in the first cycle after reset

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up <= 1'b0;
    end else begin
      up <= 1'b1;
    end
  end

  // POINTERS
  reg  [PTR_W-1:0] base;  // first word of the frame coming in
  reg  [PTR_W-1:0] in_ptr;  // word of the next beat
  reg  [PTR_W-1:0] tail;  // end of the whole frames, one cycle behind base
  reg  [PTR_W-1:0] head;  // first word not yet streamed
  wire [PTR_W-1:0] in_used;

  assign in_used = in_ptr - head;

  // INTAKE
  // A beat that starts a word needs a free word; the upper half of a word is already taken.
  // A frame past 1,514 bytes gives its words back at once and takes the rest without storing.
  reg                   in_hi;
  reg                   in_over;
  reg     [ BEAT_W-1:0] in_beat;  // beat index in the frame, saturating
  reg     [       63:0] in_lo;
  reg     [        2:0] keep_top;
  wire                  take;
  wire                  over_now;
  wire                  drop_beat;
  wire                  keep_zero;
  wire                  frame_empty;
  wire    [  PTR_W-1:0] base_next;
  wire    [BYTES_W-1:0] bytes_m1;
  integer               keep_lane;

  assign s_host_tready = up & (in_hi | (in_used < CAPACITY));
  assign take = s_host_tvalid & s_host_tready;
  assign over_now = (in_beat == BEAT_LIMIT && s_host_tkeep[2]) || in_beat > BEAT_LIMIT;
  assign drop_beat = in_over | over_now;

  always @(*) begin
    keep_top = 3'd0;
    for (keep_lane = 1; keep_lane < 8; keep_lane = keep_lane + 1) begin
      if (s_host_tkeep[keep_lane]) begin
        keep_top = keep_lane[2:0];
      end
    end
  end

  // A last beat whose tkeep is zero adds no byte, and a frame of no bytes is not kept.
  assign keep_zero = s_host_tkeep == 8'd0;
  assign bytes_m1 = keep_zero ? {in_beat[BYTES_W-4:0], 3'b000} - 1'b1 :
      {in_beat[BYTES_W-4:0], keep_top};
  assign frame_empty = keep_zero & (in_beat == {BEAT_W{1'b0}});
  assign base_next = in_ptr + {{(PTR_W - 1) {1'b0}}, in_hi | ~keep_zero};

  // WRITE STAGE
  reg                 wr_en;
  reg [  HOST_AW-1:0] wr_ptr;
  reg [OE_WORD_W-1:0] wr_data;
  reg                 commit;
  reg [  HOST_AW-1:0] commit_base;
  reg [    PTR_W-1:0] commit_tail;
  reg [  BYTES_W-1:0] commit_bytes_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base         <= {PTR_W{1'b0}};
      in_ptr       <= {PTR_W{1'b0}};
      tail         <= {PTR_W{1'b0}};
      in_hi        <= 1'b0;
      in_over      <= 1'b0;
      in_beat      <= {BEAT_W{1'b0}};
      wr_en        <= 1'b0;
      commit       <= 1'b0;
      htx_cnt_drop <= 1'b0;
    end else begin
      wr_en        <= take & ~drop_beat & (in_hi | s_host_tlast);
      commit       <= take & s_host_tlast & ~drop_beat & ~frame_empty;
      htx_cnt_drop <= take & s_host_tlast & drop_beat;
      if (commit) begin
        tail <= commit_tail;
      end
      if (take) begin
        if (s_host_tlast) begin
          in_hi   <= 1'b0;
          in_over <= 1'b0;
          in_beat <= {BEAT_W{1'b0}};
          if (!drop_beat) begin
            base   <= base_next;
            in_ptr <= base_next;
          end else begin
            in_ptr <= base;
          end
        end else begin
          if (in_beat != {BEAT_W{1'b1}}) begin
            in_beat <= in_beat + 1'b1;
          end
          if (drop_beat) begin
            in_over <= 1'b1;
            in_hi   <= 1'b0;
            in_ptr  <= base;
          end else begin
            in_hi <= ~in_hi;
            if (in_hi) begin
              in_ptr <= in_ptr + 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take && !in_hi) begin
      in_lo <= s_host_tdata;
    end
    if (take) begin
      wr_ptr          <= in_ptr[HOST_AW-1:0];
      wr_data         <= in_hi ? {s_host_tdata, in_lo} : {64'd0, s_host_tdata};
      commit_base     <= base[HOST_AW-1:0];
      commit_tail     <= base_next;
      commit_bytes_m1 <= bytes_m1;
    end
  end

  // RAMS
  wire [OE_WORD_PAR_W-1:0] wr_par;
  reg  [        PTR_W-1:0] rd_ptr;
  reg  [        PTR_W-1:0] len_ptr;
  wire                     rd_issue;
  wire                     len_issue;
  wire [        RAM_W-1:0] ram_rdata;
  wire [        LEN_W-1:0] len_rdata;

  genvar lane;
  generate
    for (lane = 0; lane < OE_WORD_BYTES; lane = lane + 1) begin : g_wr_par
      assign wr_par[lane] = ^wr_data[8*lane+:8];
    end
  endgenerate

  sptr_ram_2p #(
      .DEPTH(1 << HOST_AW),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr),
      .wr_data({wr_par, wr_data}),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr[HOST_AW-1:0]),
      .rd_data(ram_rdata)
  );

  sptr_ram_2p #(
      .DEPTH(1 << HOST_AW),
      .WIDTH(LEN_W)
  ) u_len_ram (
      .clk    (clk),
      .wr_en  (commit),
      .wr_addr(commit_base),
      .wr_data({^commit_bytes_m1, commit_bytes_m1}),
      .rd_en  (len_issue),
      .rd_addr(len_ptr[HOST_AW-1:0]),
      .rd_data(len_rdata)
  );

  // LENGTH READER
  // Lengths are read ahead of the words, one frame at a time, so that the next frame is
  // offered while the one before it still streams. A length that fails parity or runs past
  // the tail cannot be followed, so that frame and every whole frame behind it are dropped.
  localparam L_AW = 2;
  localparam [L_AW:0] L_DEPTH = 1 << L_AW;

  reg                len_wait;  // a length read in flight
  reg  [     L_AW:0] l_count;
  wire               l_push;
  wire               l_pop;
  wire [BYTES_W-1:0] len_bytes_m1;
  wire [  PTR_W-1:0] len_words;
  wire [  PTR_W-1:0] len_avail;
  wire               len_bad;
  wire               len_good;
  wire               len_drop;
  reg                offer_next_valid;  // a second whole frame waits behind host_valid
  reg  [       10:0] offer_next_bytes;
  wire [        1:0] offers;

  assign len_bytes_m1 = len_rdata[BYTES_W-1:0];
  assign len_words = {{(PTR_W - BYTES_W + 4) {1'b0}}, len_bytes_m1[BYTES_W-1:4]} + 1'b1;
  assign len_avail = tail - len_ptr;
  assign len_bad = (^len_rdata) | (len_bytes_m1 > BYTES_M1_MAX) | (len_words > len_avail);
  assign len_good = len_wait & ~len_bad;
  assign len_drop = len_wait & len_bad;
  assign offers = {1'b0, host_valid} + {1'b0, offer_next_valid} + {1'b0, len_wait};
  assign len_issue = ~len_wait & (len_ptr != tail) & (offers < 2'd2) &
      (({1'b0, l_count} + {{(L_AW + 1) {1'b0}}, len_wait}) < {1'b0, L_DEPTH});
  assign l_push = len_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_ptr  <= {PTR_W{1'b0}};
      len_wait <= 1'b0;
    end else begin
      len_wait <= len_issue;
      if (len_good) begin
        len_ptr <= len_ptr + len_words;
      end else if (len_drop) begin
        len_ptr <= tail;
      end
    end
  end

  // OFFER
  // host_valid falls for the cycle after a HOST go, and the frame behind it is offered from
  // the cycle after that.
  wire go_host;

  assign go_host = sched_go & (sched_cls == OE_CLS_HOST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid       <= 1'b0;
      host_bytes       <= 11'd0;
      offer_next_valid <= 1'b0;
      offer_next_bytes <= 11'd0;
    end else begin
      if (host_valid) begin
        if (go_host) begin
          host_valid <= 1'b0;
        end
        if (len_good) begin
          offer_next_valid <= 1'b1;
          offer_next_bytes <= len_bytes_m1 + 1'b1;
        end
      end else if (offer_next_valid) begin
        host_valid       <= 1'b1;
        host_bytes       <= offer_next_bytes;
        offer_next_valid <= len_good;
        if (len_good) begin
          offer_next_bytes <= len_bytes_m1 + 1'b1;
        end
      end else if (len_good) begin
        host_valid <= 1'b1;
        host_bytes <= len_bytes_m1 + 1'b1;
      end
    end
  end

  // STARVATION COUNTS
  // Frames leave in order, so a frame's count is the number of higher goes since it began
  // to wait. For each of the last eight such goes, newest first, an entry holds how many of
  // the frames still waiting had begun to wait before it. The head's count is the number of
  // nonzero entries, so the head is due once the oldest entry is nonzero. A HOST go takes the
  // head off every entry that holds it, and a dropped run leaves only the offered frames.
  localparam GUARD = OE_GUARD_FRAMES;

  reg  [PTR_W-1:0] waiting;  // frames whose last beat is in and that have no go yet
  reg  [PTR_W-1:0] seen_before                                                      [0:GUARD-1];
  wire [PTR_W-1:0] waiting_kept;
  wire [PTR_W-1:0] waiting_next;
  wire [PTR_W-1:0] seen_kept                                                        [0:GUARD-1];
  reg  [PTR_W-1:0] seen_next                                                        [0:GUARD-1];
  wire [PTR_W-1:0] offered_kept;
  wire             higher_go;
  wire             start_one;
  wire             host_valid_next;

  assign higher_go = sched_go & (sched_cls != OE_CLS_HOST);
  assign start_one = frm_queued & (frm_queued_cls != OE_CLS_HOST);
  assign offered_kept = {{(PTR_W - 1) {1'b0}}, host_valid & ~go_host} +
      {{(PTR_W - 1) {1'b0}}, offer_next_valid};
  assign waiting_kept = len_drop ? offered_kept : waiting - {{(PTR_W - 1) {1'b0}}, go_host};
  assign waiting_next = waiting_kept + {{(PTR_W - 1) {1'b0}}, commit};

  genvar go_index;
  generate
    for (go_index = 0; go_index < GUARD; go_index = go_index + 1) begin : g_seen
      wire [PTR_W-1:0] after_go;

      assign after_go = seen_before[go_index] -
          {{(PTR_W - 1) {1'b0}}, go_host & (seen_before[go_index] != {PTR_W{1'b0}})};
      assign seen_kept[go_index] = (len_drop && after_go > offered_kept) ? offered_kept : after_go;
    end
  endgenerate

  // A frame that begins to wait in the cycle of a higher go counts it, and one that begins
  // while a higher frame is handed over and not yet on the wire counts that go.
  integer shift;

  always @(*) begin
    for (shift = 0; shift < GUARD; shift = shift + 1) begin
      seen_next[shift] = seen_kept[shift];
    end
    if (higher_go) begin
      seen_next[0] = waiting_next;
      for (shift = 1; shift < GUARD; shift = shift + 1) begin
        seen_next[shift] = seen_kept[shift-1];
      end
    end else if (commit && start_one) begin
      seen_next[0] = seen_kept[0] + 1'b1;
    end
  end

  assign host_valid_next = host_valid ? ~go_host : (offer_next_valid | len_good);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting       <= {PTR_W{1'b0}};
      host_due      <= 1'b0;
      host_due_wait <= 1'b0;
      for (shift = 0; shift < GUARD; shift = shift + 1) begin
        seen_before[shift] <= {PTR_W{1'b0}};
      end
    end else begin
      waiting       <= waiting_next;
      host_due      <= host_valid_next & (seen_next[GUARD-1] != {PTR_W{1'b0}});
      host_due_wait <= ~host_valid_next & (seen_next[GUARD-1] != {PTR_W{1'b0}});
      for (shift = 0; shift < GUARD; shift = shift + 1) begin
        seen_before[shift] <= seen_next[shift];
      end
    end
  end

  // FRAME QUEUE
  // One entry per frame whose length is read and whose words are not: its bytes, or for a
  // dropped run of frames the word where the run ends.
  reg  [BYTES_W-1:0] l_bytes_m1      [0:L_DEPTH-1];
  reg  [  PTR_W-1:0] l_end           [0:L_DEPTH-1];
  reg  [L_DEPTH-1:0] l_skip;
  reg  [   L_AW-1:0] l_wr_ptr;
  reg  [   L_AW-1:0] l_rd_ptr;
  wire               l_any;
  wire               l_head_skip;
  wire [BYTES_W-1:0] l_head_bytes_m1;
  wire [  PTR_W-1:0] l_head_words_m1;

  assign l_any = l_count != {(L_AW + 1) {1'b0}};
  assign l_head_skip = l_skip[l_rd_ptr];
  assign l_head_bytes_m1 = l_bytes_m1[l_rd_ptr];
  assign l_head_words_m1 = {{(PTR_W - BYTES_W + 4) {1'b0}}, l_head_bytes_m1[BYTES_W-1:4]};

  always @(posedge clk) begin
    if (l_push) begin
      l_bytes_m1[l_wr_ptr] <= len_bytes_m1;
      l_end[l_wr_ptr]      <= tail;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_skip   <= {L_DEPTH{1'b0}};
      l_wr_ptr <= {L_AW{1'b0}};
      l_rd_ptr <= {L_AW{1'b0}};
      l_count  <= {(L_AW + 1) {1'b0}};
    end else begin
      if (l_push) begin
        l_skip[l_wr_ptr] <= len_bad;
        l_wr_ptr         <= l_wr_ptr + 1'b1;
      end
      if (l_pop) begin
        l_rd_ptr <= l_rd_ptr + 1'b1;
      end
      l_count <= l_count + {{L_AW{1'b0}}, l_push} - {{L_AW{1'b0}}, l_pop};
    end
  end

  // WORD READER
  // The reader runs ahead into at most one frame that is not launched, so that its first
  // words wait in the queue at its go. A dropped run passes the queue as one marker.
  reg  [  PTR_W-1:0] rd_left;  // words of the frame still to read
  reg                pend_valid;  // a word read last cycle
  reg                pend_skip;  // ... or a dropped run
  reg                pend_last;  // ... the last word of its frame
  reg  [HOST_AW-1:0] pend_addr;
  reg  [  PTR_W-1:0] pend_end;
  reg                frame_hi;  // the frame's last word has an upper beat
  reg  [        2:0] frame_keep_top;
  reg  [        2:0] lead;  // frames the reader started less frames launched, two's complement
  reg  [        1:0] launched;  // launched frames whose last beat has not left
  reg  [     Q_AW:0] q_count;
  wire               more;
  wire               q_room;
  wire               lead_ok;
  wire               issue_next;
  wire               issue_first;
  wire               issue_skip;
  wire               frame_out;

  assign more = rd_left != {PTR_W{1'b0}};
  assign q_room = ({1'b0, q_count} + {{(Q_AW + 1) {1'b0}}, pend_valid}) < {1'b0, Q_DEPTH};
  assign lead_ok = lead[2] | (lead == 3'd0);
  assign issue_next = more & q_room;
  assign issue_first = ~more & l_any & ~l_head_skip & lead_ok & q_room;
  assign issue_skip = ~more & l_any & l_head_skip & q_room;
  assign rd_issue = issue_next | issue_first;
  assign l_pop = issue_first | issue_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr     <= {PTR_W{1'b0}};
      rd_left    <= {PTR_W{1'b0}};
      pend_valid <= 1'b0;
      pend_skip  <= 1'b0;
      pend_last  <= 1'b0;
      lead       <= 3'd0;
      launched   <= 2'd0;
    end else begin
      if (issue_skip) begin
        rd_ptr <= l_end[l_rd_ptr];
      end else if (rd_issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (issue_first) begin
        rd_left <= l_head_words_m1;
      end else if (issue_next) begin
        rd_left <= rd_left - 1'b1;
      end
      pend_valid <= rd_issue | issue_skip;
      pend_skip <= issue_skip;
      pend_last  <= issue_first ? (l_head_words_m1 == {PTR_W{1'b0}}) :
          (rd_left == {{(PTR_W - 1) {1'b0}}, 1'b1});
      lead <= lead + {2'b00, issue_first} - {2'b00, go_host};
      launched <= launched + {1'b0, go_host} - {1'b0, frame_out};
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      pend_addr <= rd_ptr[HOST_AW-1:0];
    end
    if (issue_skip) begin
      pend_end <= l_end[l_rd_ptr];
    end
    if (issue_first) begin
      frame_hi       <= l_head_bytes_m1[3];
      frame_keep_top <= l_head_bytes_m1[2:0];
    end
  end

  // RETURNED WORD
  wire                     ret_hi;
  wire [OE_WORD_PAR_W-1:0] ret_perr;
  wire                     ret_bad;

  assign ret_hi = ~pend_last | frame_hi;

  generate
    for (lane = 0; lane < OE_WORD_BYTES; lane = lane + 1) begin : g_rd_par
      assign ret_perr[lane] = ^{ram_rdata[8*lane+:8], ram_rdata[OE_WORD_W+lane]};
    end
  endgenerate

  assign ret_bad = pend_valid & ~pend_skip &
      ((ret_perr[7:0] != 8'd0) | (ret_hi & (ret_perr[15:8] != 8'd0)));

  // PARITY REPORT
  // A length and a word failing in one cycle report the length, whose loss is the larger.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      htx_perr_valid <= 1'b0;
      htx_perr_addr  <= {HOST_AW{1'b0}};
    end else begin
      htx_perr_valid <= ret_bad | len_drop;
      if (len_drop) begin
        htx_perr_addr <= len_ptr[HOST_AW-1:0];
      end else if (ret_bad) begin
        htx_perr_addr <= pend_addr;
      end
    end
  end

  // WORD QUEUE
  reg  [OE_WORD_W-1:0] q_data    [0:Q_DEPTH-1];
  reg  [    PTR_W-1:0] q_end     [0:Q_DEPTH-1];
  reg  [  Q_DEPTH-1:0] q_skip;
  reg  [  Q_DEPTH-1:0] q_bad;
  reg  [  Q_DEPTH-1:0] q_last;
  reg  [  Q_DEPTH-1:0] q_hi;
  reg  [          2:0] q_keep_top[0:Q_DEPTH-1];
  reg  [     Q_AW-1:0] q_wr_ptr;
  reg  [     Q_AW-1:0] q_rd_ptr;
  wire                 q_any;
  wire                 q_push;
  wire                 q_pop;

  assign q_push = pend_valid;
  assign q_any  = q_count != {(Q_AW + 1) {1'b0}};

  always @(posedge clk) begin
    if (q_push) begin
      q_data[q_wr_ptr]     <= ram_rdata[OE_WORD_W-1:0];
      q_end[q_wr_ptr]      <= pend_end;
      q_keep_top[q_wr_ptr] <= frame_keep_top;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_skip   <= {Q_DEPTH{1'b0}};
      q_bad    <= {Q_DEPTH{1'b0}};
      q_last   <= {Q_DEPTH{1'b0}};
      q_hi     <= {Q_DEPTH{1'b0}};
      q_wr_ptr <= {Q_AW{1'b0}};
      q_rd_ptr <= {Q_AW{1'b0}};
      q_count  <= {(Q_AW + 1) {1'b0}};
    end else begin
      if (q_push) begin
        q_skip[q_wr_ptr] <= pend_skip;
        q_bad[q_wr_ptr]  <= ret_bad;
        q_last[q_wr_ptr] <= pend_last;
        q_hi[q_wr_ptr]   <= ret_hi;
        q_wr_ptr         <= q_wr_ptr + 1'b1;
      end
      if (q_pop) begin
        q_rd_ptr <= q_rd_ptr + 1'b1;
      end
      q_count <= q_count + {{Q_AW{1'b0}}, q_push} - {{Q_AW{1'b0}}, q_pop};
    end
  end

  // STREAM
  // Only launched frames stream. A dropped run's marker leaves the queue at once and frees
  // its words.
  reg  out_half;  // the next beat is the upper half of the head word
  reg  out_bad;  // a word of the frame streaming failed parity
  reg  ev_owed;  // a dropped run's event waits for a free cycle
  wire out_end;
  wire out_take;
  wire out_skip;
  wire frame_event;

  assign out_skip = q_any & q_skip[q_rd_ptr];
  assign htx_valid = q_any & ~q_skip[q_rd_ptr] & (launched != 2'd0);
  assign out_end = out_half | ~q_hi[q_rd_ptr];
  assign htx_last = out_end & q_last[q_rd_ptr];
  assign htx_data = out_half ? q_data[q_rd_ptr][127:64] : q_data[q_rd_ptr][63:0];
  assign htx_perr = q_bad[q_rd_ptr];
  assign out_take = htx_valid & htx_ready;
  assign q_pop = (out_take & out_end) | out_skip;
  assign frame_out = out_take & htx_last;
  assign frame_event = frame_out & (out_bad | htx_perr);

  assign htx_keep = htx_last ? 8'hFF >> (3'd7 - q_keep_top[q_rd_ptr]) : 8'hFF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_half     <= 1'b0;
      out_bad      <= 1'b0;
      ev_owed      <= 1'b0;
      head         <= {PTR_W{1'b0}};
      htx_ev_valid <= 1'b0;
    end else begin
      if (out_take) begin
        out_half <= ~out_end;
        out_bad  <= ~htx_last & (out_bad | htx_perr);
      end
      if (out_skip) begin
        head <= q_end[q_rd_ptr];
      end else if (q_pop) begin
        head <= head + 1'b1;
      end
      htx_ev_valid <= frame_event | ev_owed | len_drop;
      ev_owed      <= frame_event & (ev_owed | len_drop);
    end
  end

endmodule
