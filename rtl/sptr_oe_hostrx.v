// Receive-side host FIFO: frames the parser hands to software, out on m_host.
module sptr_oe_hostrx #(
    parameter HOST_AW = 8
) (
    input wire clk,
    input wire rst_n,

    input wire        rx_host_valid,
    input wire [63:0] rx_host_data,
    input wire [ 7:0] rx_host_keep,
    input wire        rx_host_last,
    input wire        rx_host_end,
    input wire        rx_host_commit,

    output reg         m_host_tvalid,
    input  wire        m_host_tready,
    output reg  [63:0] m_host_tdata,
    output reg  [ 7:0] m_host_tkeep,
    output reg         m_host_tlast,
    output reg         m_host_tuser,

    output reg hrx_cnt_frame,
    output reg hrx_cnt_full,

    output reg               hrx_perr_valid,
    output reg [HOST_AW-1:0] hrx_perr_addr,
    output reg               hrx_ev_valid
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam PTR_W = HOST_AW + 1;  // word pointers with a lap bit
  localparam BYTES_W = HOST_AW + 4;  // bytes of a frame less one
  localparam LEN_W = BYTES_W + 1;  // length word with its parity
  localparam RAM_W = OE_WORD_W + OE_WORD_PAR_W;
  localparam [PTR_W-1:0] CAPACITY = 1 << HOST_AW;
  localparam [PTR_W-1:0] IDX_MAX = {PTR_W{1'b1}};
  localparam Q_AW = 2;
  localparam [Q_AW:0] Q_DEPTH = 1 << Q_AW;

  // ALIGNMENT
  // Beats are delayed two cycles, so that a frame's last beat meets its rx_host_end. The next
  // frame then starts from the tail as the decision leaves it.
  reg        dly_valid_1;
  reg        dly_last_1;
  reg [63:0] dly_data_1;
  reg [ 7:0] dly_keep_1;
  reg        in_valid;
  reg        in_last;
  reg [63:0] in_data;
  reg [ 7:0] in_keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_valid_1 <= 1'b0;
      dly_last_1  <= 1'b0;
      in_valid    <= 1'b0;
      in_last     <= 1'b0;
    end else begin
      dly_valid_1 <= rx_host_valid;
      dly_last_1  <= rx_host_valid & rx_host_last;
      in_valid    <= dly_valid_1;
      in_last     <= dly_last_1;
    end
  end

  always @(posedge clk) begin
    dly_data_1 <= rx_host_data;
    dly_keep_1 <= rx_host_keep;
    in_data    <= dly_data_1;
    in_keep    <= dly_keep_1;
  end

  // POINTERS
  reg  [PTR_W-1:0] tail;  // end of the frames kept
  reg  [PTR_W-1:0] head;  // first word not yet out on m_host
  wire [PTR_W-1:0] used;
  wire [PTR_W-1:0] free;

  assign used = tail - head;
  assign free = CAPACITY - used;

  // WRITE SIDE
  reg  [        PTR_W-1:0] in_idx;  // word of the beat in its frame, saturating
  reg                      in_hi;  // the beat is the upper half of its word
  reg                      in_full;  // a word of the frame found no room
  reg  [             63:0] in_lo;
  wire                     word_done;
  wire                     word_room;
  wire                     word_write;
  wire                     full_now;
  wire [      HOST_AW-1:0] word_ptr;
  wire [    OE_WORD_W-1:0] word_data;
  wire [OE_WORD_PAR_W-1:0] word_par;

  assign word_done  = in_valid & (in_hi | in_last);
  assign word_room  = in_idx < free;
  assign word_write = word_done & word_room & ~in_full;
  assign full_now   = in_full | (word_done & ~word_room);
  assign word_ptr   = tail[HOST_AW-1:0] + in_idx[HOST_AW-1:0];
  assign word_data  = in_hi ? {in_data, in_lo} : {64'd0, in_data};

  genvar lane;
  generate
    for (lane = 0; lane < OE_WORD_BYTES; lane = lane + 1) begin : g_wr_par
      assign word_par[lane] = ^word_data[8*lane+:8];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_idx  <= {PTR_W{1'b0}};
      in_hi   <= 1'b0;
      in_full <= 1'b0;
    end else if (in_valid) begin
      if (in_last) begin
        in_idx  <= {PTR_W{1'b0}};
        in_hi   <= 1'b0;
        in_full <= 1'b0;
      end else begin
        in_hi   <= ~in_hi;
        in_full <= full_now;
        if (in_hi && in_idx != IDX_MAX) begin
          in_idx <= in_idx + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid && !in_hi) begin
      in_lo <= in_data;
    end
  end

  // FRAME LENGTH
  // The length word holds the frame's bytes less one. A last beat whose tkeep is zero adds no
  // byte, and a frame of no bytes is never kept.
  reg     [        2:0] keep_top;
  wire                  keep_zero;
  wire    [BYTES_W-1:0] bytes_base;
  wire    [BYTES_W-1:0] bytes_m1;
  wire    [  PTR_W-1:0] frame_words;
  wire                  frame_empty;
  wire                  frame_keep;
  integer               keep_lane;

  always @(*) begin
    keep_top = 3'd0;
    for (keep_lane = 1; keep_lane < 8; keep_lane = keep_lane + 1) begin
      if (in_keep[keep_lane]) begin
        keep_top = keep_lane[2:0];
      end
    end
  end

  assign keep_zero = in_keep == 8'd0;
  assign bytes_base = {in_idx[HOST_AW-1:0], in_hi, 3'b000};
  assign bytes_m1 = keep_zero ? bytes_base - 1'b1 : {in_idx[HOST_AW-1:0], in_hi, keep_top};
  assign frame_empty = keep_zero & ~in_hi & (in_idx == {PTR_W{1'b0}});
  assign frame_words = {1'b0, bytes_m1[BYTES_W-1:4]} + 1'b1;
  assign frame_keep = in_valid & in_last & rx_host_end & rx_host_commit & ~full_now & ~frame_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail         <= {PTR_W{1'b0}};
      hrx_cnt_full <= 1'b0;
    end else begin
      if (frame_keep) begin
        tail <= tail + frame_words;
      end
      hrx_cnt_full <= in_valid & in_last & rx_host_end & rx_host_commit & full_now;
    end
  end

  // RAMS
  reg  [PTR_W-1:0] rd_ptr;
  wire             rd_issue;
  wire [RAM_W-1:0] ram_rdata;
  wire [LEN_W-1:0] len_rdata;

  sptr_ram_2p #(
      .DEPTH(1 << HOST_AW),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (word_write),
      .wr_addr(word_ptr),
      .wr_data({word_par, word_data}),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr[HOST_AW-1:0]),
      .rd_data(ram_rdata)
  );

  sptr_ram_2p #(
      .DEPTH(1 << HOST_AW),
      .WIDTH(LEN_W)
  ) u_len_ram (
      .clk    (clk),
      .wr_en  (frame_keep),
      .wr_addr(tail[HOST_AW-1:0]),
      .wr_data({^bytes_m1, bytes_m1}),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr[HOST_AW-1:0]),
      .rd_data(len_rdata)
  );

  // READ SIDE
  // The length of a frame comes back with its first word, so the reader knows in that cycle
  // whether to go on with the frame or start the next. A length that fails parity or runs
  // past the tail cannot be followed, so that frame and every frame kept behind it are dropped.
  reg  [  PTR_W-1:0] rd_left;  // words of the frame not yet read
  reg                pend_valid;  // a word read last cycle
  reg                pend_first;  // ... the first of its frame
  reg                pend_last;  // ... the last of its frame, not being the first
  reg  [  PTR_W-1:0] pend_ptr;
  wire [HOST_AW-1:0] pend_addr;
  reg                frame_hi;  // the frame's last word has an upper beat
  reg  [        2:0] frame_keep_top;
  reg  [     Q_AW:0] q_count;
  wire [BYTES_W-1:0] ret_bytes_m1;
  wire               ret_len_perr;
  wire [  PTR_W-1:0] ret_words_m1;
  wire [  PTR_W-1:0] ret_avail;
  wire               len_drop;
  wire [  PTR_W-1:0] cur_left;
  wire               more;
  wire               q_room;
  wire               issue_next;
  wire               issue_first;

  assign ret_bytes_m1 = len_rdata[BYTES_W-1:0];
  assign ret_len_perr = ^len_rdata;
  assign ret_words_m1 = {1'b0, ret_bytes_m1[BYTES_W-1:4]};
  assign ret_avail = tail - pend_ptr;
  assign len_drop = pend_first & (ret_len_perr | (ret_words_m1 >= ret_avail));
  assign pend_addr = pend_ptr[HOST_AW-1:0];
  assign cur_left = (pend_first & ~len_drop) ? ret_words_m1 : rd_left;
  assign more = cur_left != {PTR_W{1'b0}};
  assign q_room = ({1'b0, q_count} + {{(Q_AW + 1) {1'b0}}, pend_valid}) < {1'b0, Q_DEPTH};
  assign issue_next = more & q_room;
  assign issue_first = ~more & ~len_drop & (rd_ptr != tail) & q_room;
  assign rd_issue = issue_next | issue_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr     <= {PTR_W{1'b0}};
      rd_left    <= {PTR_W{1'b0}};
      pend_valid <= 1'b0;
      pend_first <= 1'b0;
      pend_last  <= 1'b0;
    end else begin
      if (len_drop) begin
        rd_ptr <= tail;
      end else if (rd_issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      rd_left    <= cur_left - {{(PTR_W - 1) {1'b0}}, issue_next};
      pend_valid <= rd_issue;
      pend_first <= issue_first;
      pend_last  <= issue_next & (cur_left == {{(PTR_W - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      pend_ptr <= rd_ptr;
    end
    if (pend_first) begin
      frame_hi       <= ret_bytes_m1[3];
      frame_keep_top <= ret_bytes_m1[2:0];
    end
  end

  // RETURNED WORD
  // Parity is checked over the beats that leave.
  wire                     ret_last;
  wire                     ret_hi;
  wire [              2:0] ret_keep_top;
  wire [OE_WORD_PAR_W-1:0] ret_perr;
  wire                     ret_bad;

  assign ret_last = pend_first ? (ret_words_m1 == {PTR_W{1'b0}}) : pend_last;
  assign ret_hi = ~ret_last | (pend_first ? ret_bytes_m1[3] : frame_hi);
  assign ret_keep_top = pend_first ? ret_bytes_m1[2:0] : frame_keep_top;

  generate
    for (lane = 0; lane < OE_WORD_BYTES; lane = lane + 1) begin : g_rd_par
      assign ret_perr[lane] = ^{ram_rdata[8*lane+:8], ram_rdata[OE_WORD_W+lane]};
    end
  endgenerate

  assign ret_bad = pend_valid & ~len_drop &
      ((ret_perr[7:0] != 8'd0) | (ret_hi & (ret_perr[15:8] != 8'd0)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrx_perr_valid <= 1'b0;
      hrx_perr_addr  <= {HOST_AW{1'b0}};
    end else begin
      hrx_perr_valid <= ret_bad | len_drop;
      if (ret_bad | len_drop) begin
        hrx_perr_addr <= pend_addr;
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
  wire                 q_push;
  wire                 q_pop;

  assign q_push = pend_valid;

  always @(posedge clk) begin
    if (q_push) begin
      q_data[q_wr_ptr]     <= ram_rdata[OE_WORD_W-1:0];
      q_end[q_wr_ptr]      <= tail;
      q_keep_top[q_wr_ptr] <= ret_keep_top;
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
        q_skip[q_wr_ptr] <= len_drop;
        q_bad[q_wr_ptr]  <= ret_bad;
        q_last[q_wr_ptr] <= ret_last;
        q_hi[q_wr_ptr]   <= ret_hi;
        q_wr_ptr         <= q_wr_ptr + 1'b1;
      end
      if (q_pop) begin
        q_rd_ptr <= q_rd_ptr + 1'b1;
      end
      q_count <= q_count + {{Q_AW{1'b0}}, q_push} - {{Q_AW{1'b0}}, q_pop};
    end
  end

  // OUTPUT
  // A dropped run leaves the queue as one marker that frees its words once the word before it
  // has left m_host.
  reg         out_half;  // the next beat is the upper half of the head word
  reg         out_bad;  // a word of the frame on m_host failed parity
  reg         out_word_end;  // the beat on m_host ends its word
  reg  [ 1:0] ev_owed;  // events of dropped runs waiting for a free cycle
  wire [ 1:0] ev_waiting;
  wire        frame_event;
  wire        q_any;
  wire        out_skip;
  wire        out_load;
  wire        out_end;
  wire        out_frame_end;
  wire [ 7:0] out_keep;
  wire [63:0] out_data;
  wire        host_take;

  assign q_any = q_count != {(Q_AW + 1) {1'b0}};
  assign out_skip = q_any & q_skip[q_rd_ptr] & (~m_host_tvalid | ~out_word_end | m_host_tready);
  assign out_load = q_any & ~q_skip[q_rd_ptr] & (~m_host_tvalid | m_host_tready);
  assign out_end = out_half | ~q_hi[q_rd_ptr];
  assign out_frame_end = out_end & q_last[q_rd_ptr];
  assign q_pop = (out_load & out_end) | out_skip;
  assign out_data = out_half ? q_data[q_rd_ptr][127:64] : q_data[q_rd_ptr][63:0];
  assign host_take = m_host_tvalid & m_host_tready;
  assign frame_event = host_take & m_host_tlast & m_host_tuser;
  assign ev_waiting = ev_owed + {1'b0, len_drop};

  assign out_keep = out_frame_end ? 8'hFF >> (3'd7 - q_keep_top[q_rd_ptr]) : 8'hFF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_host_tvalid <= 1'b0;
      m_host_tlast  <= 1'b0;
      m_host_tuser  <= 1'b0;
      out_half      <= 1'b0;
      out_bad       <= 1'b0;
      out_word_end  <= 1'b0;
      ev_owed       <= 2'd0;
      head          <= {PTR_W{1'b0}};
      hrx_cnt_frame <= 1'b0;
      hrx_ev_valid  <= 1'b0;
    end else begin
      if (out_load) begin
        m_host_tvalid <= 1'b1;
        m_host_tlast  <= out_frame_end;
        m_host_tuser  <= out_frame_end & (out_bad | q_bad[q_rd_ptr]);
        out_half      <= ~out_end;
        out_bad       <= ~out_frame_end & (out_bad | q_bad[q_rd_ptr]);
        out_word_end  <= out_end;
      end else if (m_host_tready) begin
        m_host_tvalid <= 1'b0;
      end
      if (out_skip) begin
        head <= q_end[q_rd_ptr];
      end else if (host_take && out_word_end) begin
        head <= head + 1'b1;
      end
      hrx_cnt_frame <= host_take & m_host_tlast;
      hrx_ev_valid  <= frame_event | (ev_waiting != 2'd0);
      ev_owed       <= ev_waiting - {1'b0, ~frame_event & (ev_waiting != 2'd0)};
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_host_tdata <= out_data;
      m_host_tkeep <= out_keep;
    end
  end

endmodule
