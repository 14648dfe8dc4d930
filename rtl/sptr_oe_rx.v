// Receive frame parser with header and checksum checks, session match and receive buffer writes.
module sptr_oe_rx #(
    parameter SESS_AW = 4,
    parameter RBUF_AW = 10
) (
    input wire clk,
    input wire rst_n,

    input wire        s_mac_tvalid,
    input wire [63:0] s_mac_tdata,
    input wire [ 7:0] s_mac_tkeep,
    input wire        s_mac_tlast,
    input wire        s_mac_tuser,

    input wire                     csr_rx_en,
    input wire [             47:0] csr_local_mac,
    input wire [             31:0] csr_local_ip,
    input wire [(32<<SESS_AW)-1:0] csr_remote_ip,
    input wire [(16<<SESS_AW)-1:0] csr_local_port,
    input wire [(16<<SESS_AW)-1:0] csr_remote_port,
    input wire [ (1<<SESS_AW)-1:0] ctl_not_closed,

    output reg               seg_valid,
    output reg [        3:0] seg_sess,
    output reg [        7:0] seg_flags,
    output reg [       31:0] seg_seq,
    output reg [       31:0] seg_ack,
    output reg [       15:0] seg_wnd,
    output reg [       10:0] seg_len,
    output reg [       15:0] seg_mss,
    output reg               seg_kept,
    output reg [RBUF_AW+3:0] seg_data,
    output reg [RBUF_AW-1:0] seg_end,

    output reg       rx_cnt_drop,
    output reg [3:0] rx_cnt_drop_cause,
    output reg       rx_cnt_seg,
    output reg [3:0] rx_cnt_seg_sess,

    output wire        rx_host_valid,
    output wire [63:0] rx_host_data,
    output wire [ 7:0] rx_host_keep,
    output wire        rx_host_last,
    output reg         rx_host_end,
    output reg         rx_host_commit,

    input  wire               rbuf_wr_phase,
    input  wire [RBUF_AW-1:0] rbuf_head,
    output wire               rbuf_wr_en,
    output wire [RBUF_AW-1:0] rbuf_wr_addr,
    output wire [      127:0] rbuf_wr_data
);

  `include "sptr_oe_defs.vh"

  // DERIVED SIZES
  localparam NS = 1 << SESS_AW;
  localparam BEAT_W = 14;  // beat index in a frame, saturating
  localparam WIDX_W = BEAT_W - 1;
  localparam HDR_BEATS = 12;  // beats 0 to 11 hold every field and option
  localparam [BEAT_W-1:0] BEAT_MAX = {BEAT_W{1'b1}};
  localparam [WIDX_W-1:0] FIRST_WORD = 3;  // first word that can hold payload
  localparam SUM_W = 18;  // four 16-bit words
  localparam ACC_W = 20;
  localparam [15:0] TCP_PAY_LIMIT = 16'd2048;  // seg_len is 11 bits

  // IP header bytes, and the frame byte where the TCP header starts.
  localparam [15:0] IP_HDR_BYTES = 16'd20;
  localparam [6:0] TCP_START = 7'd34;

  // Ones' complement sums are kept unfolded. A total passes when it is a nonzero multiple of
  // 0xFFFF, which in the accumulator's range is one of five values.
  localparam [ACC_W-1:0] SUM_OK_1 = 20'h0FFFF;
  localparam [ACC_W-1:0] SUM_OK_2 = 20'h1FFFE;
  localparam [ACC_W-1:0] SUM_OK_3 = 20'h2FFFD;
  localparam [ACC_W-1:0] SUM_OK_4 = 20'h3FFFC;
  localparam [ACC_W-1:0] SUM_OK_5 = 20'h4FFFB;

  // PORT STAGE
  reg  [   BEAT_W-1:0] port_count;  // index of the next beat in its frame
  wire [HDR_BEATS-1:0] port_hdr;
  reg                  in_valid_r;
  reg  [         63:0] in_data_r;
  reg  [          7:0] in_keep_r;
  reg                  in_last_r;
  reg                  in_user_r;
  reg  [   BEAT_W-1:0] in_beat_r;
  reg  [HDR_BEATS-1:0] in_hdr_r;  // one-hot header beat

  genvar beat_index;
  generate
    for (beat_index = 0; beat_index < HDR_BEATS; beat_index = beat_index + 1) begin : g_hdr
      assign port_hdr[beat_index] = port_count == beat_index;
    end
  endgenerate

  // RECEIVE ENABLE
  // A frame whose first beat finds receive disabled is ignored whole; its beats are still
  // counted so that the next frame's start is found.
  reg  ign_frame;
  wire mac_first;
  wire mac_valid;

  assign mac_first = port_count == {BEAT_W{1'b0}};
  assign mac_valid = s_mac_tvalid & (mac_first ? csr_rx_en : ~ign_frame);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ign_frame <= 1'b0;
    end else if (s_mac_tvalid && mac_first) begin
      ign_frame <= ~csr_rx_en;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count <= {BEAT_W{1'b0}};
      in_valid_r <= 1'b0;
      in_last_r  <= 1'b0;
      in_user_r  <= 1'b0;
      in_beat_r  <= {BEAT_W{1'b0}};
      in_hdr_r   <= {HDR_BEATS{1'b0}};
    end else begin
      in_valid_r <= mac_valid;
      if (s_mac_tvalid) begin
        in_last_r <= s_mac_tlast;
        in_user_r <= s_mac_tuser;
        in_beat_r <= port_count;
        in_hdr_r  <= port_hdr;
        if (s_mac_tlast) begin
          port_count <= {BEAT_W{1'b0}};
        end else if (port_count != BEAT_MAX) begin
          port_count <= port_count + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_mac_tvalid) begin
      in_data_r <= s_mac_tdata;
      in_keep_r <= s_mac_tkeep;
    end
  end

  // BEAT DECODE
  wire [HDR_BEATS-1:0] beat_at;
  wire                 beat_tcp;  // beat 3 or later
  wire [         15:0] in_half0;  // network-order 16-bit words of the beat
  wire [         15:0] in_half1;
  wire [         15:0] in_half2;
  wire [         15:0] in_half3;

  assign beat_at  = in_valid_r ? in_hdr_r : {HDR_BEATS{1'b0}};
  assign beat_tcp = in_valid_r & (in_beat_r > 2);
  assign in_half0 = {in_data_r[7:0], in_data_r[15:8]};
  assign in_half1 = {in_data_r[23:16], in_data_r[31:24]};
  assign in_half2 = {in_data_r[39:32], in_data_r[47:40]};
  assign in_half3 = {in_data_r[55:48], in_data_r[63:56]};

  // IP END TRACKING
  // ip_rem holds the bytes from the start of the current beat to the end of the IP datagram,
  // loaded at beat 2 for beat 3.
  reg  [15:0] ip_rem;
  wire [15:0] tot_len_in;
  wire [ 7:0] rem_mask;
  wire        ip_in_frame;

  assign tot_len_in = in_half0;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_rem_mask
      assign rem_mask[lane] = (ip_rem[15:3] != 13'd0) | (ip_rem[2:0] > lane);
    end
  endgenerate

  assign ip_in_frame = beat_tcp & (ip_rem <= 16'd8) & ((rem_mask & ~in_keep_r) == 8'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_rem <= 16'd0;
    end else if (beat_at[2]) begin
      ip_rem <= (tot_len_in > 16'd10) ? tot_len_in - 16'd10 : 16'd0;
    end else if (beat_tcp) begin
      ip_rem <= (ip_rem > 16'd8) ? ip_rem - 16'd8 : 16'd0;
    end
  end

  // FIELD CAPTURE
  reg  [  15:0] tcp_len;  // total length less the IP header
  reg  [  15:0] pseudo_len;  // TCP length plus the protocol number
  reg  [WIDX_W-1:0] words_ip;  // words from the frame start to the IP end
  reg  [  15:0] fld_seq_hi;
  reg  [  31:0] fld_seq;
  reg  [  31:0] fld_ack;
  reg  [   7:0] fld_flags;
  reg  [  15:0] fld_wnd;
  reg  [  15:0] pay_len;
  reg  [   6:0] pay_off;  // frame byte of payload byte 0
  wire [   7:0] doff_bytes;  // data offset in bytes

  assign doff_bytes = {2'b00, in_data_r[55:52], 2'b00};

  always @(posedge clk) begin
    if (beat_at[2]) begin
      tcp_len    <= tot_len_in - IP_HDR_BYTES;
      pseudo_len <= tot_len_in - IP_HDR_BYTES + {8'd0, OE_IP_PROTO_TCP};
      words_ip   <= {1'b0, tot_len_in[15:4]} + ((tot_len_in[3:0] > 4'd2) ? 13'd2 : 13'd1);
    end
    if (beat_at[4]) begin
      fld_seq_hi <= in_half3;
    end
    if (beat_at[5]) begin
      fld_seq   <= {fld_seq_hi, in_half0};
      fld_ack   <= {in_half1, in_half2};
      fld_flags <= in_data_r[63:56];
      pay_len   <= tcp_len - {8'd0, doff_bytes};
      pay_off   <= TCP_START + doff_bytes[6:0];
    end
    if (beat_at[6]) begin
      fld_wnd <= in_half0;
    end
  end

  // CHECK FLAGS
  // Each flag is cleared at beat 0 and set by the beat that carries its field, so a frame that
  // ends early fails every check whose field it lacks.
  reg           addr_ok;
  reg           etype_ok;
  reg           verihl_ok;
  reg           tot_ok;
  reg           frag_ok;
  reg           proto_tcp;
  reg           dip_hi_ok;
  reg           dip_lo_ok;
  reg  [NS-1:0] ip_hit;
  reg  [NS-1:0] port_hit;
  reg           tcp_hdr_ok;
  reg           pay_big;
  reg           no_room;
  wire [  47:0] dst_mac;
  wire [NS-1:0] ip_hit_in;
  wire [NS-1:0] port_hit_in;
  wire          tcp_hdr_in;

  assign dst_mac = {in_half0, in_half1, in_half2};
  assign tcp_hdr_in = (in_data_r[55:52] >= 4'd5) & ({8'd0, doff_bytes} <= tcp_len);

  genvar sess;
  generate
    for (sess = 0; sess < NS; sess = sess + 1) begin : g_match
      assign ip_hit_in[sess] = {in_half1, in_half2} == csr_remote_ip[32*sess+:32];
      assign port_hit_in[sess] = (in_half2 == csr_local_port[16*sess+:16]) &
          (in_half1 == csr_remote_port[16*sess+:16]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_ok    <= 1'b0;
      etype_ok   <= 1'b0;
      verihl_ok  <= 1'b0;
      tot_ok     <= 1'b0;
      frag_ok    <= 1'b0;
      proto_tcp  <= 1'b0;
      dip_hi_ok  <= 1'b0;
      dip_lo_ok  <= 1'b0;
      ip_hit     <= {NS{1'b0}};
      port_hit   <= {NS{1'b0}};
      tcp_hdr_ok <= 1'b0;
      pay_big    <= 1'b0;
    end else if (beat_at[0]) begin
      addr_ok    <= (dst_mac == csr_local_mac) | (dst_mac == {48{1'b1}});
      etype_ok   <= 1'b0;
      verihl_ok  <= 1'b0;
      tot_ok     <= 1'b0;
      frag_ok    <= 1'b0;
      proto_tcp  <= 1'b0;
      dip_hi_ok  <= 1'b0;
      dip_lo_ok  <= 1'b0;
      ip_hit     <= {NS{1'b0}};
      port_hit   <= {NS{1'b0}};
      tcp_hdr_ok <= 1'b0;
      pay_big    <= 1'b0;
    end else begin
      if (beat_at[1]) begin
        etype_ok  <= (in_half2 == OE_ETYPE_IPV4) & in_keep_r[5];
        verihl_ok <= in_data_r[55:48] == OE_IP_VER_IHL;
      end
      if (beat_at[2]) begin
        tot_ok    <= tot_len_in >= IP_HDR_BYTES;
        frag_ok   <= (in_half2 & 16'h3FFF) == 16'd0;
        proto_tcp <= in_data_r[63:56] == OE_IP_PROTO_TCP;
      end
      if (beat_at[3]) begin
        dip_hi_ok <= in_half3 == csr_local_ip[31:16];
        ip_hit    <= ip_hit_in;
      end
      if (beat_at[4]) begin
        dip_lo_ok <= in_half0 == csr_local_ip[15:0];
        port_hit  <= port_hit_in;
      end
      if (beat_at[5]) begin
        tcp_hdr_ok <= tcp_hdr_in;
        pay_big    <= (tcp_len - {8'd0, doff_bytes}) >= TCP_PAY_LIMIT;
      end
    end
  end

  // BEAT SUMS
  wire [15:0] ip_word0;
  wire [15:0] ip_word1;
  wire [15:0] ip_word2;
  wire [15:0] ip_word3;
  wire [15:0] tcp_word0;
  wire [15:0] tcp_word1;
  wire [15:0] tcp_word2;
  wire [15:0] tcp_word3;
  wire [15:0] tcp_mask0;
  wire [15:0] tcp_mask1;
  wire [15:0] tcp_mask2;
  wire [15:0] tcp_mask3;
  wire        ip_full;

  assign ip_full   = beat_at[2] | beat_at[3];
  assign ip_word0  = (ip_full | beat_at[4]) ? in_half0 : 16'd0;
  assign ip_word1  = ip_full ? in_half1 : 16'd0;
  assign ip_word2  = ip_full ? in_half2 : 16'd0;
  assign ip_word3  = (ip_full | beat_at[1]) ? in_half3 : 16'd0;

  // The TCP sum covers the IP addresses and every byte up to the IP end. The word at byte 24
  // (the IP checksum) is replaced by the rest of the pseudo-header.
  assign tcp_mask0 = {{8{rem_mask[0]}}, {8{rem_mask[1]}}};
  assign tcp_mask1 = {{8{rem_mask[2]}}, {8{rem_mask[3]}}};
  assign tcp_mask2 = {{8{rem_mask[4]}}, {8{rem_mask[5]}}};
  assign tcp_mask3 = {{8{rem_mask[6]}}, {8{rem_mask[7]}}};
  assign tcp_word0 = beat_at[3] ? pseudo_len : beat_tcp ? (in_half0 & tcp_mask0) : 16'd0;
  assign tcp_word1 = beat_tcp ? (in_half1 & tcp_mask1) : 16'd0;
  assign tcp_word2 = beat_tcp ? (in_half2 & tcp_mask2) : 16'd0;
  assign tcp_word3 = beat_tcp ? (in_half3 & tcp_mask3) : 16'd0;

  reg             sum_valid_r;
  reg             sum_last_r;
  reg             sum_user_r;
  reg             sum_in_frame_r;
  reg [SUM_W-1:0] ip_bsum_r;
  reg [SUM_W-1:0] tcp_bsum_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_r    <= 1'b0;
      sum_last_r     <= 1'b0;
      sum_user_r     <= 1'b0;
      sum_in_frame_r <= 1'b0;
      ip_bsum_r      <= {SUM_W{1'b0}};
      tcp_bsum_r     <= {SUM_W{1'b0}};
    end else begin
      sum_valid_r <= in_valid_r;
      if (in_valid_r) begin
        sum_last_r <= in_last_r;
        sum_user_r <= in_user_r;
        sum_in_frame_r <= ip_in_frame;
        ip_bsum_r <= {2'b00, ip_word0} + {2'b00, ip_word1} + {2'b00, ip_word2} + {2'b00, ip_word3};
        tcp_bsum_r <= {2'b00, tcp_word0} + {2'b00, tcp_word1} + {2'b00, tcp_word2} +
            {2'b00, tcp_word3};
      end
    end
  end

  // CHECKSUM ACCUMULATION
  reg  [ACC_W-1:0] ip_acc;
  reg  [ACC_W-1:0] tcp_acc;
  wire [ACC_W-1:0] ip_total;
  wire [ACC_W-1:0] tcp_total;
  wire             ip_sum_ok;
  wire             tcp_sum_ok;
  wire             fate_now;

  assign ip_total = {4'd0, ip_acc[15:0]} + {16'd0, ip_acc[19:16]} + {2'b00, ip_bsum_r};
  assign tcp_total = {4'd0, tcp_acc[15:0]} + {16'd0, tcp_acc[19:16]} + {2'b00, tcp_bsum_r};
  assign ip_sum_ok = (ip_total == SUM_OK_1) | (ip_total == SUM_OK_2) |
      (ip_total == SUM_OK_3) | (ip_total == SUM_OK_4) | (ip_total == SUM_OK_5);
  assign tcp_sum_ok = (tcp_total == SUM_OK_1) | (tcp_total == SUM_OK_2) |
      (tcp_total == SUM_OK_3) | (tcp_total == SUM_OK_4) | (tcp_total == SUM_OK_5);
  assign fate_now = sum_valid_r & sum_last_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_acc  <= {ACC_W{1'b0}};
      tcp_acc <= {ACC_W{1'b0}};
    end else if (fate_now) begin
      ip_acc  <= {ACC_W{1'b0}};
      tcp_acc <= {ACC_W{1'b0}};
    end else if (sum_valid_r) begin
      ip_acc  <= ip_total;
      tcp_acc <= tcp_total;
    end
  end

  // MSS OPTION
  wire        opt_mss_found;
  wire [15:0] opt_mss;
  wire [ 5:0] opt_len_in;

  assign opt_len_in = tcp_hdr_in ? doff_bytes[5:0] - 6'd20 : 6'd0;

  sptr_oe_rx_opt u_opt (
      .clk            (clk),
      .rst_n          (rst_n),
      .opt_data       (in_data_r),
      .opt_frame_start(beat_at[0]),
      .opt_len_load   (beat_at[5]),
      .opt_len_in     (opt_len_in),
      .opt_beat       (beat_at[11:6]),
      .opt_mss_found  (opt_mss_found),
      .opt_mss        (opt_mss)
  );

  // RING ROOM
  // Words 0 to 2 hold only headers and are never read, so they are not written. That leaves
  // the write phase idle three times per frame, and odd-length frames back to back never
  // outrun it.
  reg  [RBUF_AW-1:0] wr_base;  // first word of the current frame
  reg  [RBUF_AW-1:0] ring_free;  // words free from wr_base, one kept empty
  reg  [       63:0] lo_beat;
  wire [ WIDX_W-1:0] word_index;
  wire               word_done;
  wire               word_in_ip;
  wire               word_room;
  wire               word_push;
  wire               word_refused;

  assign word_index = in_beat_r[BEAT_W-1:1];
  assign word_done = in_valid_r & (in_beat_r[0] | in_last_r);
  assign word_in_ip = (word_index >= FIRST_WORD) & (word_index < words_ip);
  assign word_room = word_index < {{(WIDX_W - RBUF_AW) {1'b0}}, ring_free};
  assign word_push = word_done & word_in_ip & word_room & ~no_room;
  assign word_refused = word_done & word_in_ip & ~word_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_free <= {RBUF_AW{1'b1}};
      no_room   <= 1'b0;
    end else begin
      ring_free <= rbuf_head - wr_base - 1'b1;
      if (beat_at[0]) begin
        no_room <= 1'b0;
      end else if (word_refused) begin
        no_room <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid_r && !in_beat_r[0]) begin
      lo_beat <= in_data_r;
    end
  end

  // WRITE QUEUE
  // Two words cover a partial last word behind a full one, both waiting for a write phase.
  localparam WQ_DEPTH = 2;
  reg  [RBUF_AW-1:0] wq_addr   [0:WQ_DEPTH-1];
  reg  [      127:0] wq_data   [0:WQ_DEPTH-1];
  reg                wq_wr_ptr;
  reg                wq_rd_ptr;
  reg  [        1:0] wq_count;
  wire               wq_pop;
  wire [      127:0] word_data;

  assign word_data = in_beat_r[0] ? {in_data_r, lo_beat} : {64'd0, in_data_r};
  assign wq_pop = rbuf_wr_phase & (wq_count != 2'd0);
  assign rbuf_wr_en = wq_pop;
  assign rbuf_wr_addr = wq_addr[wq_rd_ptr];
  assign rbuf_wr_data = wq_data[wq_rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wr_ptr <= 1'b0;
      wq_rd_ptr <= 1'b0;
      wq_count  <= 2'd0;
    end else begin
      if (word_push) begin
        wq_wr_ptr <= ~wq_wr_ptr;
      end
      if (wq_pop) begin
        wq_rd_ptr <= ~wq_rd_ptr;
      end
      wq_count <= wq_count + {1'b0, word_push} - {1'b0, wq_pop};
    end
  end

  always @(posedge clk) begin
    if (word_push) begin
      wq_addr[wq_wr_ptr] <= wr_base + word_index[RBUF_AW-1:0];
      wq_data[wq_wr_ptr] <= word_data;
    end
  end

  // FATE
  // First failing check decides
  wire             ip_hdr_ok;
  wire    [NS-1:0] sess_hits;
  wire             sess_any;
  reg     [   3:0] sess_first;
  reg              fate_seg;
  reg              fate_host;
  reg              fate_drop;
  reg     [   3:0] fate_cause;
  wire             fate_keep;
  integer          hit_index;

  assign ip_hdr_ok = verihl_ok & tot_ok & frag_ok & dip_hi_ok & dip_lo_ok & sum_in_frame_r;
  assign sess_hits = ip_hit & port_hit & ctl_not_closed;
  assign sess_any  = |sess_hits;

  always @(*) begin
    sess_first = 4'd0;
    for (hit_index = NS - 1; hit_index >= 0; hit_index = hit_index - 1) begin
      if (sess_hits[hit_index]) begin
        sess_first = hit_index[3:0];
      end
    end
  end

  always @(*) begin
    fate_seg   = 1'b0;
    fate_host  = 1'b0;
    fate_drop  = 1'b0;
    fate_cause = OE_DROP_MAC_ERROR;
    if (sum_user_r) begin
      fate_drop = 1'b1;
    end else if (!etype_ok) begin
      fate_host = 1'b1;
    end else if (!addr_ok) begin
      fate_drop  = 1'b1;
      fate_cause = OE_DROP_ADDRESS;
    end else if (!ip_hdr_ok) begin
      fate_drop  = 1'b1;
      fate_cause = OE_DROP_IP_HEADER;
    end else if (!ip_sum_ok) begin
      fate_drop  = 1'b1;
      fate_cause = OE_DROP_IP_CHECKSUM;
    end else if (!proto_tcp) begin
      fate_host = 1'b1;
    end else if (!tcp_hdr_ok) begin
      fate_drop  = 1'b1;
      fate_cause = OE_DROP_TCP_HEADER;
    end else if (!tcp_sum_ok) begin
      fate_drop  = 1'b1;
      fate_cause = OE_DROP_TCP_CHECKSUM;
    end else if (!sess_any) begin
      fate_host = 1'b1;
    end else if ((no_room && pay_len != 16'd0) || pay_big) begin
      fate_drop  = 1'b1;
      fate_cause = OE_DROP_NO_ROOM;
    end else begin
      fate_seg = 1'b1;
    end
  end

  assign fate_keep = fate_now & fate_seg & (pay_len != 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_base           <= {RBUF_AW{1'b0}};
      seg_valid         <= 1'b0;
      rx_cnt_drop       <= 1'b0;
      rx_cnt_drop_cause <= OE_DROP_MAC_ERROR;
      rx_cnt_seg        <= 1'b0;
      rx_cnt_seg_sess   <= 4'd0;
      rx_host_end       <= 1'b0;
      rx_host_commit    <= 1'b0;
    end else begin
      if (fate_keep) begin
        wr_base <= wr_base + words_ip[RBUF_AW-1:0];
      end
      seg_valid      <= fate_now & fate_seg;
      rx_cnt_drop    <= fate_now & fate_drop;
      rx_cnt_seg     <= fate_now & fate_seg;
      rx_host_end    <= fate_now;
      rx_host_commit <= fate_now & fate_host;
      if (fate_now) begin
        rx_cnt_drop_cause <= fate_cause;
        rx_cnt_seg_sess   <= sess_first;
      end
    end
  end

  // SEGMENT EVENT
  always @(posedge clk) begin
    if (fate_now) begin
      seg_sess  <= sess_first;
      seg_flags <= fld_flags;
      seg_seq   <= fld_seq;
      seg_ack   <= fld_ack;
      seg_wnd   <= fld_wnd;
      seg_len   <= pay_len[10:0];
      seg_kept  <= pay_len != 16'd0;
      seg_data  <= {wr_base, 4'b0000} + {{(RBUF_AW - 3) {1'b0}}, pay_off};
      seg_end   <= wr_base + words_ip[RBUF_AW-1:0];
      seg_mss   <= (fld_flags[OE_TCP_SYN] && opt_mss_found) ? opt_mss : 16'd0;
    end
  end

  // HOST STREAM
  // Every frame is offered beat by beat. Two cycles after its last beat, rx_host_end with
  // rx_host_commit tells the host FIFO to keep or drop it.
  assign rx_host_valid = in_valid_r;
  assign rx_host_data  = in_data_r;
  assign rx_host_keep  = in_keep_r;
  assign rx_host_last  = in_last_r;

endmodule
