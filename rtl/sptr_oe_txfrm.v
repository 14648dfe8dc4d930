// Transmit framer: builds each frame's headers, streams it to the MAC and decides its fate.
module sptr_oe_txfrm #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input wire               sched_go,
    input wire [        1:0] sched_cls,
    input wire [        3:0] sched_sess,
    input wire [        2:0] sched_kind,
    input wire               sched_spec,
    input wire [       15:0] sched_tag,
    input wire [        9:0] sched_len,
    input wire [DESC_AW-1:0] sched_desc,
    input wire [SBUF_AW-1:0] sched_start,
    input wire [       15:0] sched_sum,
    input wire [       31:0] sched_seq,
    input wire               sched_res,
    input wire [        3:0] sched_res_outcome,

    output wire                     frm_ready,
    output wire                     frm_msg_open,
    output wire                     frm_fate_valid,
    output wire                     frm_fate_commit,
    output wire                     frm_sts_room,
    output wire                     frm_queued,
    output wire [              1:0] frm_queued_cls,
    output wire                     frm_withdrawn,
    output wire [(32<<SESS_AW)-1:0] frm_snd_nxt,

    input  wire        vrd_valid,
    input  wire        vrd_send,
    input  wire [15:0] vrd_tag,
    output wire        vrd_take,

    input wire                     csr_tx_en,
    input wire [             47:0] csr_local_mac,
    input wire [             31:0] csr_local_ip,
    input wire [              7:0] csr_ttl,
    input wire [              5:0] csr_dscp,
    input wire [             15:0] csr_local_mss,
    input wire [(48<<SESS_AW)-1:0] csr_remote_mac,
    input wire [(32<<SESS_AW)-1:0] csr_remote_ip,
    input wire [(16<<SESS_AW)-1:0] csr_local_port,
    input wire [(16<<SESS_AW)-1:0] csr_remote_port,
    input wire [(32<<SESS_AW)-1:0] csr_iss,
    input wire [(16<<SESS_AW)-1:0] csr_rcv_wnd,

    input wire [(32<<SESS_AW)-1:0] ctl_rcv_nxt,
    input wire [(32<<SESS_AW)-1:0] ctl_snd_una,
    input wire [ (1<<SESS_AW)-1:0] ctl_closed_next,

    input  wire                       sbuf_wr_phase,
    output wire                       frm_sbuf_re,
    output wire [SESS_AW+SBUF_AW-1:0] frm_sbuf_addr,
    input  wire                       sbuf_rd_valid,
    input  wire [              127:0] sbuf_rd_data,
    input  wire [               15:0] sbuf_rd_perr,
    output wire                       frm_perr_valid,
    output wire [SESS_AW+SBUF_AW-1:0] frm_perr_addr,

    input  wire        htx_valid,
    input  wire [63:0] htx_data,
    input  wire [ 7:0] htx_keep,
    input  wire        htx_last,
    input  wire        htx_perr,
    output wire        htx_ready,

    output reg         m_mac_tvalid,
    input  wire        m_mac_tready,
    output reg  [63:0] m_mac_tdata,
    output reg  [ 7:0] m_mac_tkeep,
    output reg         m_mac_tlast,
    output reg         m_mac_tuser,

    output wire        m_sts_tvalid,
    input  wire        m_sts_tready,
    output wire [63:0] m_sts_tdata,

    output wire        frm_sent,
    output wire [ 3:0] frm_sent_sess,
    output wire [ 1:0] frm_sent_cls,
    output wire [ 2:0] frm_sent_kind,
    output wire [31:0] frm_sent_ack,
    output wire [31:0] frm_sent_end,
    output wire        frm_ack_take,
    output wire [ 3:0] frm_ack_sess,

    output wire [((DESC_AW+1)<<SESS_AW)-1:0] frm_res_count,

    input  wire                       rcl_fate_rd,
    input  wire [SESS_AW+DESC_AW-1:0] rcl_fate_addr,
    output wire [               58:0] fate_rd_data,
    output wire                       fate_rd_perr,
    input  wire                       rtx_fate_rd,
    input  wire [SESS_AW+DESC_AW-1:0] rtx_fate_addr,
    output wire [               58:0] rtx_fate_data,
    output wire                       rtx_fate_perr,

    output wire       frm_ev_valid,
    output wire [3:0] frm_ev_sess,
    output wire [3:0] frm_ev_code,

    output wire       frm_cnt_valid,
    output wire [3:0] frm_cnt_outcome,
    output wire [3:0] frm_cnt_sess,
    output wire       frm_cnt_pairing,
    output wire       frm_cnt_rtx,
    output wire [3:0] frm_cnt_rtx_sess,
    output wire       frm_cnt_host,

    output wire       frm_rtx_perr,
    output wire [3:0] frm_rtx_perr_sess,
    output wire       frm_rtx_done,
    output wire [3:0] frm_rtx_done_sess
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam BEAT_W = 7;  // beat index, up to 70 for a 512-byte message
  localparam WORDS_W = OE_MSG_WORDS_W;
  localparam [BEAT_W-1:0] PAY_BEAT = 7'd6;  // first beat with payload or the MSS option
  localparam [BEAT_W-1:0] BEAT_ONE = 7'd1;
  localparam [9:0] HDR_LAST = OE_HDR_BYTES - 1;
  localparam [9:0] SYN_HDR_LAST = OE_SYN_HDR_BYTES - 1;
  localparam [15:0] IP_HDR_BYTES = 16'd20;
  localparam [15:0] TCP_HDR_BYTES = 16'd20;
  localparam [15:0] TCP_SYN_HDR_BYTES = 16'd24;
  localparam [7:0] DATA_OFFSET = 8'h50;
  localparam [7:0] SYN_DATA_OFFSET = 8'h60;

  // TCP FLAGS OF EACH FRAME KIND
  localparam [7:0] FLAGS_DATA = (8'd1 << OE_TCP_ACK) | (8'd1 << OE_TCP_PSH);
  localparam [7:0] FLAGS_ACK = 8'd1 << OE_TCP_ACK;
  localparam [7:0] FLAGS_SYN = 8'd1 << OE_TCP_SYN;
  localparam [7:0] FLAGS_FIN = (8'd1 << OE_TCP_FIN) | (8'd1 << OE_TCP_ACK);
  localparam [7:0] FLAGS_RST = (8'd1 << OE_TCP_RST) | (8'd1 << OE_TCP_ACK);

  `include "sptr_oe_sess_port.vh"

  function [7:0] keep_of;
    input [2:0] bytes;
    begin
      keep_of = (bytes == 3'd0) ? 8'hFF : ~(8'hFF << bytes);
    end
  endfunction

  // SESSION VIEWS
  wire [  47:0] remote_mac_arr [0:NS-1];
  wire [  31:0] remote_ip_arr  [0:NS-1];
  wire [  15:0] local_port_arr [0:NS-1];
  wire [  15:0] remote_port_arr[0:NS-1];
  wire [  15:0] rcv_wnd_arr    [0:NS-1];
  wire [  31:0] iss_arr        [0:NS-1];
  wire [  31:0] snd_una_arr    [0:NS-1];
  wire [  31:0] rcv_nxt_arr    [0:NS-1];
  wire [  31:0] snd_nxt_arr    [0:NS-1];
  wire [NS-1:0] fin_sent;

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      assign remote_mac_arr[sess_index]  = csr_remote_mac[48*sess_index+:48];
      assign remote_ip_arr[sess_index]   = csr_remote_ip[32*sess_index+:32];
      assign local_port_arr[sess_index]  = csr_local_port[16*sess_index+:16];
      assign remote_port_arr[sess_index] = csr_remote_port[16*sess_index+:16];
      assign rcv_wnd_arr[sess_index]     = csr_rcv_wnd[16*sess_index+:16];
      assign iss_arr[sess_index]         = csr_iss[32*sess_index+:32];
      assign snd_una_arr[sess_index]     = ctl_snd_una[32*sess_index+:32];
      assign rcv_nxt_arr[sess_index]     = ctl_rcv_nxt[32*sess_index+:32];
      assign snd_nxt_arr[sess_index]     = frm_snd_nxt[32*sess_index+:32];
    end
  endgenerate

  // GO CAPTURE
  // Two frame slots, used in go order: the frame on the wire and the next one.
  wire               go_take;
  wire               go_msg;
  wire               go_ctl;
  wire               go_rtx;
  wire               go_host;
  wire               go_pay;
  wire               go_syn;
  wire               go_fin;
  wire               go_probe;
  wire               go_fin_again;
  wire               go_alt_seq;
  reg  [       31:0] go_seq_base;
  wire [SESS_AW-1:0] go_sess;
  wire [        9:0] go_paylen;
  wire [        9:0] go_hdr_last;
  wire [        9:0] go_last_byte;
  wire [        6:0] go_chunks;
  reg  [        7:0] go_flags;
  reg                head_q;
  reg                tail_q;
  reg  [        1:0] slot_valid_q;
  reg  [        1:0] slot_elig_q;
  reg  [        1:0] slot_ready_q;
  wire [        1:0] slot_new;
  wire [        1:0] slot_free;
  reg  [       15:0] ip_id_q;

  assign go_take = sched_go;
  assign go_msg = sched_cls == OE_CLS_MSG;
  assign go_ctl = sched_cls == OE_CLS_CTL;
  assign go_rtx = sched_cls == OE_CLS_RTX;
  assign go_host = sched_cls == OE_CLS_HOST;
  assign go_pay = go_msg || go_rtx;
  assign go_syn = go_ctl && sched_kind == OE_CTL_SYN;
  assign go_fin = go_ctl && sched_kind == OE_CTL_FIN;
  assign go_probe = go_ctl && sched_kind == OE_CTL_PROBE;
  assign go_sess = sched_sess[SESS_AW-1:0];
  assign go_fin_again = go_fin && fin_sent[go_sess];
  assign go_alt_seq = go_syn || go_probe || go_rtx || go_fin_again;
  assign go_paylen = go_pay ? sched_len : 10'd0;
  assign go_hdr_last = go_syn ? SYN_HDR_LAST : HDR_LAST;
  assign go_last_byte = go_paylen + go_hdr_last;
  assign go_chunks = go_paylen[9:3] + {6'd0, go_paylen[2:0] != 3'd0};
  assign slot_new = go_take ? (2'b01 << tail_q) : 2'b00;

  always @(*) begin
    if (go_pay) begin
      go_flags = FLAGS_DATA;
    end else begin
      case (sched_kind)
        OE_CTL_SYN: go_flags = FLAGS_SYN;
        OE_CTL_FIN: go_flags = FLAGS_FIN;
        OE_CTL_RST: go_flags = FLAGS_RST;
        default:    go_flags = FLAGS_ACK;
      endcase
    end
  end

  // Sequence numbers that are not the live snd_nxt are fixed at the go. A FIN sent again
  // takes snd_nxt here because nothing of its session commits once the first FIN has.
  always @(*) begin
    if (go_syn) begin
      go_seq_base = iss_arr[go_sess];
    end else if (go_rtx) begin
      go_seq_base = sched_seq;
    end else if (go_fin_again) begin
      go_seq_base = snd_nxt_arr[go_sess];
    end else begin
      go_seq_base = snd_una_arr[go_sess];
    end
  end

  // SLOT FIELDS
  // The global fields that enter a checksum are taken at the go too, so that a register
  // write while the frame is built cannot split a header from its checksum.
  reg [        1:0] s_cls      [0:1];
  reg [        2:0] s_kind     [0:1];
  reg [SESS_AW-1:0] s_sess     [0:1];
  reg               s_spec     [0:1];
  reg [       15:0] s_tag      [0:1];
  reg [        9:0] s_len      [0:1];
  reg [DESC_AW-1:0] s_desc     [0:1];
  reg [SBUF_AW-1:0] s_start    [0:1];
  reg [       15:0] s_sum      [0:1];
  reg               s_pay      [0:1];
  reg               s_host     [0:1];
  reg               s_syn      [0:1];
  reg               s_alt_seq  [0:1];
  reg               s_seq_dec  [0:1];
  reg               s_fin_first[0:1];
  reg [       47:0] s_rmac     [0:1];
  reg [       31:0] s_rip      [0:1];
  reg [       15:0] s_lport    [0:1];
  reg [       15:0] s_rport    [0:1];
  reg [       15:0] s_wnd      [0:1];
  reg [       31:0] s_seq_base [0:1];
  reg [       15:0] s_id       [0:1];
  reg [       31:0] s_lip      [0:1];
  reg [        7:0] s_ttl      [0:1];
  reg [        5:0] s_dscp     [0:1];
  reg [       15:0] s_mss      [0:1];
  reg [       15:0] s_tot_len  [0:1];
  reg [       15:0] s_tcp_len  [0:1];
  reg [       15:0] s_off_flags[0:1];
  reg [ BEAT_W-1:0] s_last_beat[0:1];
  reg [        7:0] s_last_keep[0:1];
  reg [ BEAT_W-1:0] s_chunk_end[0:1];
  reg [WORDS_W-1:0] s_words    [0:1];
  reg [        3:0] s_tail     [0:1];

  always @(posedge clk) begin
    if (go_take) begin
      s_cls[tail_q] <= sched_cls;
      s_kind[tail_q] <= sched_kind;
      s_sess[tail_q] <= go_sess;
      s_spec[tail_q] <= sched_spec && go_msg;
      s_tag[tail_q] <= sched_tag;
      s_len[tail_q] <= go_paylen;
      s_desc[tail_q] <= sched_desc;
      s_start[tail_q] <= sched_start;
      s_sum[tail_q] <= go_pay ? sched_sum : 16'd0;
      s_pay[tail_q] <= go_pay;
      s_host[tail_q] <= go_host;
      s_syn[tail_q] <= go_syn;
      s_alt_seq[tail_q] <= go_alt_seq;
      s_seq_dec[tail_q] <= go_probe || go_fin_again;
      s_fin_first[tail_q] <= go_fin && !fin_sent[go_sess];
      s_rmac[tail_q] <= remote_mac_arr[go_sess];
      s_rip[tail_q] <= remote_ip_arr[go_sess];
      s_lport[tail_q] <= local_port_arr[go_sess];
      s_rport[tail_q] <= remote_port_arr[go_sess];
      s_wnd[tail_q] <= rcv_wnd_arr[go_sess];
      s_seq_base[tail_q] <= go_seq_base;
      s_id[tail_q] <= ip_id_q;
      s_lip[tail_q] <= csr_local_ip;
      s_ttl[tail_q] <= csr_ttl;
      s_dscp[tail_q] <= csr_dscp;
      s_mss[tail_q] <= csr_local_mss;
      s_tot_len[tail_q]   <= IP_HDR_BYTES + (go_syn ? TCP_SYN_HDR_BYTES : TCP_HDR_BYTES) +
          {6'd0, go_paylen};
      s_tcp_len[tail_q] <= (go_syn ? TCP_SYN_HDR_BYTES : TCP_HDR_BYTES) + {6'd0, go_paylen};
      s_off_flags[tail_q] <= {go_syn ? SYN_DATA_OFFSET : DATA_OFFSET, go_flags};
      s_last_beat[tail_q] <= go_last_byte[9:3];
      s_last_keep[tail_q] <= keep_of(go_last_byte[2:0] + 3'd1);
      s_chunk_end[tail_q] <= go_chunks + PAY_BEAT - BEAT_ONE;
      s_words[tail_q] <= go_paylen[9:4] + {5'd0, go_paylen[3:0] != 4'd0};
      s_tail[tail_q] <= go_paylen[3:0];
    end
  end

  // HEADER SUMS OF EACH SLOT
  wire [16:0] slot_ip_fold [0:1];
  wire [19:0] slot_tcp_pre [0:1];
  wire [31:0] slot_seq_alt [0:1];
  wire [31:0] slot_syn_next[0:1];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_slot
      sptr_oe_txfrm_hdr u_hdr (
          .clk              (clk),
          .csr_dscp         (s_dscp[slot_index]),
          .csr_ttl          (s_ttl[slot_index]),
          .csr_local_ip     (s_lip[slot_index]),
          .csr_local_mss    (s_mss[slot_index]),
          .slot_syn         (s_syn[slot_index]),
          .slot_tot_len     (s_tot_len[slot_index]),
          .slot_tcp_len     (s_tcp_len[slot_index]),
          .slot_id          (s_id[slot_index]),
          .slot_remote_ip   (s_rip[slot_index]),
          .slot_local_port  (s_lport[slot_index]),
          .slot_remote_port (s_rport[slot_index]),
          .slot_offset_flags(s_off_flags[slot_index]),
          .slot_window      (s_wnd[slot_index]),
          .slot_sum         (s_sum[slot_index]),
          .slot_seq_base    (s_seq_base[slot_index]),
          .slot_seq_dec     (s_seq_dec[slot_index]),
          .hdr_ip_fold      (slot_ip_fold[slot_index]),
          .hdr_tcp_pre      (slot_tcp_pre[slot_index]),
          .hdr_seq_alt      (slot_seq_alt[slot_index]),
          .hdr_syn_next     (slot_syn_next[slot_index])
      );
    end
  endgenerate

  // PAYLOAD FETCH
  wire [          1:0] slot_pay_flat;
  wire [2*SESS_AW-1:0] slot_sess_flat;
  wire [2*SBUF_AW-1:0] slot_start_flat;
  wire [2*WORDS_W-1:0] slot_words_flat;
  wire [          7:0] slot_tail_flat;
  wire [          1:0] slot_perr;
  wire [          1:0] slot_pending;
  wire [          1:0] slot_drop;
  wire                 pay_valid;
  wire [        127:0] pay_word;
  wire                 pay_pop;
  wire                 pay_flush;

  assign slot_pay_flat   = {s_pay[1], s_pay[0]};
  assign slot_sess_flat  = {s_sess[1], s_sess[0]};
  assign slot_start_flat = {s_start[1], s_start[0]};
  assign slot_words_flat = {s_words[1], s_words[0]};
  assign slot_tail_flat  = {s_tail[1], s_tail[0]};

  sptr_oe_txfrm_pay #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW)
  ) u_pay (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_new      (slot_new),
      .slot_ready    (slot_ready_q),
      .slot_pay      (slot_pay_flat),
      .slot_sess     (slot_sess_flat),
      .slot_start    (slot_start_flat),
      .slot_words    (slot_words_flat),
      .slot_tail     (slot_tail_flat),
      .slot_drop     (slot_drop),
      .slot_perr     (slot_perr),
      .slot_pending  (slot_pending),
      .sbuf_wr_phase (sbuf_wr_phase),
      .frm_sbuf_re   (frm_sbuf_re),
      .frm_sbuf_addr (frm_sbuf_addr),
      .sbuf_rd_valid (sbuf_rd_valid),
      .sbuf_rd_data  (sbuf_rd_data),
      .sbuf_rd_perr  (sbuf_rd_perr),
      .pay_valid     (pay_valid),
      .pay_word      (pay_word),
      .pay_pop       (pay_pop),
      .pay_flush     (pay_flush),
      .frm_perr_valid(frm_perr_valid),
      .frm_perr_addr (frm_perr_addr)
  );

  // HEAD FRAME
  wire               head_valid;
  wire               head_pay;
  wire               head_host;
  wire               head_syn;
  wire [SESS_AW-1:0] head_sess;
  wire [ BEAT_W-1:0] head_chunk_end;

  assign head_valid     = slot_valid_q[head_q];
  assign head_pay       = s_pay[head_q];
  assign head_host      = s_host[head_q];
  assign head_syn       = s_syn[head_q];
  assign head_sess      = s_sess[head_q];
  assign head_chunk_end = s_chunk_end[head_q];

  // BEAT SEQUENCE
  // The output register takes a beat whenever it is empty or its beat leaves. Payload words
  // are fetched far enough ahead that a chunk beat always finds its word. A host frame waits
  // only for its first beat, and its beat count stays at one because it may run past 127.
  reg  [BEAT_W-1:0] beat_q;
  reg               started_q;
  reg               first_q;
  wire              out_free;
  wire              chunk_beat;
  wire              beat_ready;
  wire              load;
  wire              load_last;

  // FRAMES OVERTAKEN BY THEIR SESSION
  // A frame belongs to the incarnation it was chosen in: an RST to a CLOSED session, every
  // other frame but a host frame to one that is not. A frame whose session crosses that line
  // between its go and its first beat is withdrawn from its slot unsent, once the payload fetch
  // has passed the slot. The write landing in this cycle counts, because a first beat loaded now
  // takes its ACK number in the next cycle. closed_q adds the session as it stands in the go's
  // own cycle, which the scheduler's choice in the cycle before did not see.
  reg  [    NS-1:0] closed_q;
  reg  [       1:0] slot_lost_q;
  wire [       1:0] slot_lost_now;
  wire              go_lost_next;
  wire              go_lost_now;
  wire              go_lost;
  wire              head_lost;
  wire              head_drop;
  wire              head_withdraw;

  function wrong_side;
    input [1:0] cls;
    input [2:0] kind;
    input closed;
    begin
      if (cls == OE_CLS_CTL) begin
        wrong_side = closed != (kind == OE_CTL_RST);
      end else begin
        wrong_side = closed && cls != OE_CLS_HOST;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= {NS{1'b1}};
    end else begin
      closed_q <= ctl_closed_next;
    end
  end

  assign go_lost_next = wrong_side(sched_cls, sched_kind, ctl_closed_next[go_sess]);
  assign go_lost_now = wrong_side(sched_cls, sched_kind, closed_q[go_sess]);
  assign go_lost = go_lost_next || go_lost_now;

  // The flag stops with the first beat, so a set flag always means a frame that will not start.
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_lost
      localparam [0:0] SLOT_ID = slot_index;

      assign slot_lost_now[slot_index] = wrong_side(
          s_cls[slot_index], s_kind[slot_index], ctl_closed_next[s_sess[slot_index]]
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_lost_q[slot_index] <= 1'b0;
        end else if (slot_new[slot_index]) begin
          slot_lost_q[slot_index] <= go_lost;
        end else if (!started_q || head_q != SLOT_ID) begin
          slot_lost_q[slot_index] <= slot_lost_q[slot_index] || slot_lost_now[slot_index];
        end
      end
    end
  endgenerate

  assign head_lost = head_valid && !started_q && (slot_lost_q[head_q] || slot_lost_now[head_q]);
  assign head_drop = head_lost && !slot_pending[head_q];
  assign head_withdraw = head_drop && head_pay;
  assign slot_drop = slot_lost_q;
  assign pay_flush = head_drop;

  assign out_free = !m_mac_tvalid || m_mac_tready;
  assign chunk_beat = head_pay && beat_q >= PAY_BEAT && beat_q <= head_chunk_end;

  // With transmit disabled a frame that has not started waits in its slot.
  assign beat_ready = head_valid && (head_host ? htx_valid : (!chunk_beat || pay_valid)) &&
      (csr_tx_en || started_q) && !head_lost;

  assign load = out_free && beat_ready;
  assign load_last = load && (head_host ? htx_last : beat_q == s_last_beat[head_q]);
  assign htx_ready = load && head_host;
  assign pay_pop = load && chunk_beat && (beat_q[0] || beat_q == head_chunk_end);
  assign slot_free = (load_last || head_drop) ? (2'b01 << head_q) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= 1'b0;
      tail_q       <= 1'b0;
      slot_valid_q <= 2'b00;
      slot_elig_q  <= 2'b00;
      slot_ready_q <= 2'b00;
      beat_q       <= {BEAT_W{1'b0}};
      started_q    <= 1'b0;
      first_q      <= 1'b0;
      ip_id_q      <= 16'd0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~slot_free) | slot_new;
      // txin has every word of a message in the send buffer two cycles after its go.
      slot_elig_q  <= slot_new;
      slot_ready_q <= (slot_ready_q & ~slot_free) | slot_elig_q;
      first_q      <= load && beat_q == {BEAT_W{1'b0}};
      if (go_take) begin
        tail_q <= !tail_q;
      end
      // A dropped frame was the last go, so its identification is given back.
      ip_id_q <= ip_id_q + {15'd0, go_take && !go_host} - {15'd0, head_drop};
      if (head_drop) begin
        head_q <= !head_q;
      end
      if (load_last) begin
        head_q    <= !head_q;
        beat_q    <= {BEAT_W{1'b0}};
        started_q <= 1'b0;
      end else if (load) begin
        beat_q    <= head_host ? BEAT_ONE : beat_q + BEAT_ONE;
        started_q <= 1'b1;
      end
    end
  end

  // A go is taken while at most one frame is on the wire and none waits.
  assign frm_ready = csr_tx_en && ((slot_valid_q == 2'b00) || (slot_valid_q != 2'b11 && started_q));

  // At most one slot holds a frame whose first beat is not out: the head before it starts, or
  // the slot behind a started head.
  assign frm_queued = slot_valid_q[~head_q] || (slot_valid_q[head_q] && !started_q);
  assign frm_queued_cls = slot_valid_q[~head_q] ? s_cls[~head_q] : s_cls[head_q];
  assign frm_withdrawn = head_drop;

  assign frm_ack_take = first_q && !head_host;
  assign frm_ack_sess = sess_port(head_sess);

  // SEQUENCE AND ACK NUMBERS
  // Both are taken in the cycle the first beat is offered and summed into the TCP checksum
  // in time for beat 6.
  reg [31:0] seq_q;
  reg [31:0] ack_q;
  reg [16:0] ack_half_q;
  reg [16:0] seq_half_q;
  reg [17:0] seq_ack_q;
  reg [20:0] tcp_total_q;
  reg [16:0] tcp_fold_q;

  always @(posedge clk) begin
    if (first_q) begin
      seq_q <= s_alt_seq[head_q] ? slot_seq_alt[head_q] : snd_nxt_arr[head_sess];
      ack_q <= head_syn ? 32'd0 : rcv_nxt_arr[head_sess];
    end
    ack_half_q  <= {1'b0, ack_q[31:16]} + {1'b0, ack_q[15:0]};
    seq_half_q  <= {1'b0, seq_q[31:16]} + {1'b0, seq_q[15:0]};
    seq_ack_q   <= {1'b0, ack_half_q} + {1'b0, seq_half_q};
    tcp_total_q <= {1'b0, slot_tcp_pre[head_q]} + {3'd0, seq_ack_q};
    tcp_fold_q  <= {1'b0, tcp_total_q[15:0]} + {12'd0, tcp_total_q[20:16]};
  end


  // BEAT CONTENTS
  wire [63:0] chunk;
  reg  [47:0] carry_q;
  wire [63:0] beat_data;

  assign chunk = beat_q[0] ? pay_word[127:64] : pay_word[63:0];

  sptr_oe_txfrm_beat u_beat (
      .beat             (beat_q),
      .csr_local_mac    (csr_local_mac),
      .csr_local_ip     (s_lip[head_q]),
      .csr_ttl          (s_ttl[head_q]),
      .csr_dscp         (s_dscp[head_q]),
      .csr_local_mss    (s_mss[head_q]),
      .frame_pay        (head_pay),
      .frame_syn        (head_syn),
      .frame_remote_mac (s_rmac[head_q]),
      .frame_remote_ip  (s_rip[head_q]),
      .frame_tot_len    (s_tot_len[head_q]),
      .frame_ip_id      (s_id[head_q]),
      .frame_local_port (s_lport[head_q]),
      .frame_remote_port(s_rport[head_q]),
      .frame_off_flags  (s_off_flags[head_q]),
      .frame_window     (s_wnd[head_q]),
      .frame_ip_fold    (slot_ip_fold[head_q]),
      .frame_tcp_fold   (tcp_fold_q),
      .seq              (seq_q),
      .ack              (ack_q),
      .chunk_beat       (chunk_beat),
      .chunk_low        (chunk[15:0]),
      .carry            (carry_q),
      .beat_data        (beat_data)
  );

  always @(posedge clk) begin
    if (load && chunk_beat) begin
      carry_q <= chunk[63:16];
    end
  end

  // FATE
  // Registered in the cycle the last beat is loaded, from the verdict FIFO head as it stands
  // then, so a verdict accepted two cycles before the last beat is offered is in time.
  reg  [OE_OUT_W-1:0] fate_outcome;
  wire                fate_commit;
  wire                head_spec;
  wire [        15:0] head_tag;

  assign head_spec = s_spec[head_q];
  assign head_tag  = s_tag[head_q];

  always @(*) begin
    if (slot_perr[head_q]) begin
      fate_outcome = OE_OUT_PARITY;
    end else if (!head_spec) begin
      fate_outcome = OE_OUT_SENT;
    end else if (!vrd_valid) begin
      fate_outcome = OE_OUT_LATE;
    end else if (vrd_tag != head_tag) begin
      fate_outcome = OE_OUT_PAIRING;
    end else if (!vrd_send) begin
      fate_outcome = OE_OUT_DROPPED;
    end else begin
      fate_outcome = OE_OUT_SENT;
    end
  end

  assign fate_commit = fate_outcome == OE_OUT_SENT;

  // A withdrawn message resolves CLOSED, as one still queued at the close does.
  wire [OE_OUT_W-1:0] fin_outcome;

  assign fin_outcome = head_drop ? OE_OUT_CLOSED : fate_outcome;

  // MAC OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_mac_tvalid <= 1'b0;
    end else if (out_free) begin
      m_mac_tvalid <= load;
    end
  end

  // A host beat that failed parity marks its frame, which then ends with a bad FCS. A host
  // frame is counted when the MAC takes its last beat.
  reg  host_perr_q;
  reg  out_host_q;
  wire host_bad;

  assign host_bad = host_perr_q || htx_perr;
  assign frm_cnt_host = m_mac_tvalid && m_mac_tready && m_mac_tlast && out_host_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_perr_q <= 1'b0;
      out_host_q  <= 1'b0;
    end else if (load) begin
      out_host_q <= head_host;
      if (head_host) begin
        host_perr_q <= !load_last && host_bad;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      if (head_host) begin
        m_mac_tdata <= htx_data;
        m_mac_tkeep <= htx_keep;
        m_mac_tuser <= load_last && host_bad;
      end else begin
        m_mac_tdata <= beat_data;
        m_mac_tkeep <= load_last ? s_last_keep[head_q] : 8'hFF;
        m_mac_tuser <= load_last && head_pay && !fate_commit;
      end
      m_mac_tlast <= load_last;
    end
  end

  // RESOLVER
  sptr_oe_txfrm_res #(
      .SESS_AW(SESS_AW),
      .DESC_AW(DESC_AW)
  ) u_res (
      .clk              (clk),
      .rst_n            (rst_n),
      .fin_valid        (load_last || head_withdraw),
      .fin_cls          (s_cls[head_q]),
      .fin_kind         (s_kind[head_q]),
      .fin_sess         (head_sess),
      .fin_spec         (head_spec),
      .fin_tag          (head_tag),
      .fin_len          (s_len[head_q]),
      .fin_desc         (s_desc[head_q]),
      .fin_seq          (seq_q),
      .fin_ack          (ack_q),
      .fin_syn_next     (slot_syn_next[head_q]),
      .fin_sum          (s_sum[head_q]),
      .fin_first_fin    (s_fin_first[head_q]),
      .fin_commit       (fin_outcome == OE_OUT_SENT),
      .fin_outcome      (fin_outcome),
      .sched_go         (sched_go),
      .sched_cls        (sched_cls),
      .sched_sess       (sched_sess),
      .sched_spec       (sched_spec),
      .sched_tag        (sched_tag),
      .sched_len        (sched_len),
      .sched_desc       (sched_desc),
      .sched_sum        (sched_sum),
      .sched_res        (sched_res),
      .sched_res_outcome(sched_res_outcome),
      .frm_msg_open     (frm_msg_open),
      .frm_fate_valid   (frm_fate_valid),
      .frm_fate_commit  (frm_fate_commit),
      .frm_sts_room     (frm_sts_room),
      .frm_snd_nxt      (frm_snd_nxt),
      .vrd_take         (vrd_take),
      .m_sts_tvalid     (m_sts_tvalid),
      .m_sts_tready     (m_sts_tready),
      .m_sts_tdata      (m_sts_tdata),
      .frm_sent         (frm_sent),
      .frm_sent_sess    (frm_sent_sess),
      .frm_sent_cls     (frm_sent_cls),
      .frm_sent_kind    (frm_sent_kind),
      .frm_sent_ack     (frm_sent_ack),
      .frm_sent_end     (frm_sent_end),
      .frm_fin_sent     (fin_sent),
      .frm_res_count    (frm_res_count),
      .rcl_fate_rd      (rcl_fate_rd),
      .rcl_fate_addr    (rcl_fate_addr),
      .fate_rd_data     (fate_rd_data),
      .fate_rd_perr     (fate_rd_perr),
      .rtx_fate_rd      (rtx_fate_rd),
      .rtx_fate_addr    (rtx_fate_addr),
      .rtx_fate_data    (rtx_fate_data),
      .rtx_fate_perr    (rtx_fate_perr),
      .frm_ev_valid     (frm_ev_valid),
      .frm_ev_sess      (frm_ev_sess),
      .frm_ev_code      (frm_ev_code),
      .frm_cnt_valid    (frm_cnt_valid),
      .frm_cnt_outcome  (frm_cnt_outcome),
      .frm_cnt_sess     (frm_cnt_sess),
      .frm_cnt_pairing  (frm_cnt_pairing),
      .frm_cnt_rtx      (frm_cnt_rtx),
      .frm_cnt_rtx_sess (frm_cnt_rtx_sess),
      .frm_rtx_perr     (frm_rtx_perr),
      .frm_rtx_perr_sess(frm_rtx_perr_sess),
      .frm_rtx_done     (frm_rtx_done),
      .frm_rtx_done_sess(frm_rtx_done_sess)
  );

endmodule
