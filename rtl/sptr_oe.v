// Order-entry TCP engine with speculative transmit: messages to venue sessions over one MAC.
module sptr_oe #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6,
    parameter RBUF_AW = 10,
    parameter HOST_AW = 8,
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

    output wire        m_sts_tvalid,
    input  wire        m_sts_tready,
    output wire [63:0] m_sts_tdata,

    output wire        m_mac_tvalid,
    input  wire        m_mac_tready,
    output wire [63:0] m_mac_tdata,
    output wire [ 7:0] m_mac_tkeep,
    output wire        m_mac_tlast,
    output wire        m_mac_tuser,

    input wire        s_mac_tvalid,
    input wire [63:0] s_mac_tdata,
    input wire [ 7:0] s_mac_tkeep,
    input wire        s_mac_tlast,
    input wire        s_mac_tuser,

    output wire        m_rx_tvalid,
    input  wire        m_rx_tready,
    output wire [63:0] m_rx_tdata,
    output wire [ 7:0] m_rx_tkeep,
    output wire        m_rx_tlast,
    output wire [ 3:0] m_rx_tdest,
    output wire        m_rx_tuser,

    output wire        m_host_tvalid,
    input  wire        m_host_tready,
    output wire [63:0] m_host_tdata,
    output wire [ 7:0] m_host_tkeep,
    output wire        m_host_tlast,
    output wire        m_host_tuser,

    input  wire        s_host_tvalid,
    output wire        s_host_tready,
    input  wire [63:0] s_host_tdata,
    input  wire [ 7:0] s_host_tkeep,
    input  wire        s_host_tlast,

    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq
);

  `include "sptr_oe_defs.vh"

  localparam NS = 1 << SESS_AW;
  localparam RTX_PIN_W = 3 * (SESS_AW + DESC_AW);  // three pinned descriptors

  // RESET
  wire rst_n_sync;

  sptr_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // REGISTERS
  wire                       csr_tx_en;
  wire                       csr_rx_en;
  wire [               47:0] csr_local_mac;
  wire [               31:0] csr_local_ip;
  wire [                7:0] csr_ttl;
  wire [                5:0] csr_dscp;
  wire [                7:0] csr_spec_delay;
  wire [               15:0] csr_ack_delay;
  wire [               15:0] csr_rto_init;
  wire [               15:0] csr_prescale;
  wire [               15:0] csr_rto_min;
  wire [               15:0] csr_rto_max;
  wire [                3:0] csr_retry_max;
  wire [               15:0] csr_time_wait;
  wire [               15:0] csr_mac_rate;
  wire [               15:0] csr_local_mss;
  wire [             NS-1:0] csr_send_en;
  wire [          NS*48-1:0] csr_remote_mac;
  wire [          NS*32-1:0] csr_remote_ip;
  wire [          NS*16-1:0] csr_local_port;
  wire [          NS*16-1:0] csr_remote_port;
  wire [          NS*32-1:0] csr_iss;
  wire [          NS*16-1:0] csr_rcv_wnd;
  wire [          NS*16-1:0] csr_inflight;
  wire                       cmd_valid;
  wire [                3:0] cmd_sess;
  wire [                1:0] cmd_code;
  wire                       cmd_ready;

  // SESSION VIEW
  wire [           NS*4-1:0] ctl_state;
  wire [             NS-1:0] ctl_data_ok;
  wire [             NS-1:0] ctl_send_ok;
  wire [             NS-1:0] ctl_not_closed;
  wire [             NS-1:0] ctl_closed_next;
  wire [          NS*32-1:0] ctl_snd_una;
  wire                       ctl_una_wr_valid;
  wire [                3:0] ctl_una_wr_sess;
  wire [               31:0] ctl_una_wr;
  wire [          NS*16-1:0] ctl_snd_wnd;
  wire [          NS*16-1:0] ctl_peer_mss;
  wire [          NS*32-1:0] ctl_rcv_nxt;
  wire [             NS-1:0] ctl_req_ack;
  wire [             NS-1:0] ctl_req_syn;
  wire [             NS-1:0] ctl_req_fin;
  wire [             NS-1:0] ctl_req_rst;
  wire [             NS-1:0] ctl_req_probe;
  wire                       ctl_rtx_valid;
  wire [                3:0] ctl_rtx_sess;
  wire [               31:0] ctl_rtx_limit;
  wire                       ctl_rtx_one;
  wire                       ctl_ev_valid;
  wire [                3:0] ctl_ev_sess;
  wire [                3:0] ctl_ev_code;
  wire                       ctl_cnt_drop_seg;

  // RECLAIMER
  wire                       rcl_free;
  wire [                3:0] rcl_free_sess;
  wire [                5:0] rcl_free_words;
  wire                       rcl_fate_rd;
  wire [SESS_AW+DESC_AW-1:0] rcl_fate_addr;
  wire [               58:0] fate_rd_data;
  wire                       fate_rd_perr;
  wire [ (DESC_AW+1)*NS-1:0] rcl_head;
  wire [     SBUF_AW*NS-1:0] rcl_whead;
  wire [             NS-1:0] rcl_drain;
  wire [ (DESC_AW+1)*NS-1:0] rcl_drain_end;
  wire [             NS-1:0] rtx_hold;
  wire [                2:0] rtx_pin_valid;
  wire [      RTX_PIN_W-1:0] rtx_pin_addr;

  // RETRANSMISSION WALKER
  wire                       rtx_fate_rd;
  wire [SESS_AW+DESC_AW-1:0] rtx_fate_addr;
  wire [               58:0] rtx_fate_data;
  wire                       rtx_fate_perr;
  wire                       rtx_valid;
  wire [                3:0] rtx_sess;
  wire [                9:0] rtx_len;
  wire [        DESC_AW-1:0] rtx_desc;
  wire [        SBUF_AW-1:0] rtx_start;
  wire [               31:0] rtx_seq;
  wire [               15:0] rtx_sum;
  wire                       rtx_due;
  wire                       rtx_due_wait;
  wire                       rtx_take;
  // Parity reports of the fate reads, for the parity merge and the session resets.
  wire                       rcl_perr_valid;
  wire [                3:0] rcl_perr_sess;
  wire [SESS_AW+DESC_AW-1:0] rcl_perr_addr;
  wire                       rtx_perr_valid;
  wire [                3:0] rtx_perr_sess;
  wire [SESS_AW+DESC_AW-1:0] rtx_perr_addr;

  // LAUNCH QUEUE AND VERDICTS
  wire                       lq_valid;
  wire [                3:0] lq_sess;
  wire                       lq_spec;
  wire [               15:0] lq_tag;
  wire [                9:0] lq_len;
  wire [                3:0] lq_outcome;
  wire [        DESC_AW-1:0] lq_desc;
  wire [        SBUF_AW-1:0] lq_start;
  wire [               15:0] lq_sum;
  wire                       lq_complete;
  wire [                6:0] lq_remain;
  wire                       lq_due;
  wire [                7:0] lq_countdown;
  wire                       lq_stale;
  wire [     SBUF_AW*NS-1:0] txin_word_tail;
  wire [ (DESC_AW+1)*NS-1:0] txin_desc_tail;
  wire [             NS-1:0] txin_ring_empty;
  wire [             NS-1:0] txin_busy;
  wire                       lq_pop;
  wire                       txin_first;
  wire                       vrd_valid;
  wire                       vrd_send;
  wire [               15:0] vrd_tag;
  wire                       vrd_in_valid;
  wire                       vrd_in_send;
  wire [               15:0] vrd_in_tag;
  wire                       vrd_take;

  // SEND BUFFER
  wire                       sbuf_wr_phase;
  wire                       sbuf_txin_grant;
  wire                       txin_sbuf_we;
  wire [SESS_AW+SBUF_AW-1:0] txin_sbuf_addr;
  wire [              127:0] txin_sbuf_wdata;
  wire                       frm_sbuf_re;
  wire [SESS_AW+SBUF_AW-1:0] frm_sbuf_addr;
  wire                       sbuf_rd_valid;
  wire [              127:0] sbuf_rd_data;
  wire [               15:0] sbuf_rd_perr;

  // SCHEDULER AND FRAMER
  wire                       sched_go;
  wire [                1:0] sched_cls;
  wire [                3:0] sched_sess;
  wire [                2:0] sched_kind;
  wire                       sched_spec;
  wire [               15:0] sched_tag;
  wire [                9:0] sched_len;
  wire [        DESC_AW-1:0] sched_desc;
  wire [        SBUF_AW-1:0] sched_start;
  wire [               15:0] sched_sum;
  wire [               31:0] sched_seq;
  wire                       sched_res;
  wire [                3:0] sched_res_outcome;
  wire                       frm_ready;
  wire                       frm_msg_open;
  wire                       frm_fate_valid;
  wire                       frm_fate_commit;
  wire                       frm_sts_room;
  wire                       frm_queued;
  wire [                1:0] frm_queued_cls;
  wire                       frm_withdrawn;
  wire [          NS*32-1:0] frm_snd_nxt;
  wire                       frm_sent;
  wire [                3:0] frm_sent_sess;
  wire [                1:0] frm_sent_cls;
  wire [                2:0] frm_sent_kind;
  wire [               31:0] frm_sent_ack;
  wire [ (DESC_AW+1)*NS-1:0] frm_res_count;
  wire                       frm_perr_valid;
  wire [SESS_AW+SBUF_AW-1:0] frm_perr_addr;
  wire                       frm_ev_valid;
  wire [                3:0] frm_ev_sess;
  wire [                3:0] frm_ev_code;
  wire                       frm_cnt_valid;
  wire [                3:0] frm_cnt_outcome;
  wire [                3:0] frm_cnt_sess;
  wire                       frm_cnt_pairing;
  wire [               31:0] frm_sent_end;
  wire                       frm_ack_take;
  wire [                3:0] frm_ack_sess;
  wire                       frm_cnt_rtx;
  wire [                3:0] frm_cnt_rtx_sess;
  wire                       frm_cnt_host;
  wire                       frm_rtx_perr;
  wire [                3:0] frm_rtx_perr_sess;
  wire                       htx_ready;
  wire                       frm_rtx_done;
  wire [                3:0] frm_rtx_done_sess;

  // RECEIVE
  wire                       seg_valid;
  wire [                3:0] seg_sess;
  wire [                7:0] seg_flags;
  wire [               31:0] seg_seq;
  wire [               31:0] seg_ack;
  wire [               15:0] seg_wnd;
  wire [               10:0] seg_len;
  wire [               15:0] seg_mss;
  wire                       seg_kept;
  wire [        RBUF_AW+3:0] seg_data;
  wire [        RBUF_AW-1:0] seg_end;
  wire                       rx_cnt_drop;
  wire [                3:0] rx_cnt_drop_cause;
  wire                       rx_cnt_seg;
  wire [                3:0] rx_cnt_seg_sess;
  wire                       rbuf_wr_phase;
  wire                       rbuf_wr_en;
  wire [        RBUF_AW-1:0] rbuf_wr_addr;
  wire [              127:0] rbuf_wr_data;
  wire                       rbuf_rd_en;
  wire [        RBUF_AW-1:0] rbuf_rd_addr;
  wire [              127:0] rbuf_rd_data;
  wire [               15:0] rbuf_rd_par_err;
  wire [        RBUF_AW-1:0] rbuf_head;
  wire                       dlv_valid;
  wire [                3:0] dlv_sess;
  wire [        RBUF_AW+3:0] dlv_from;
  wire [               10:0] dlv_len;
  wire [        RBUF_AW-1:0] dlv_end;
  wire                       rxdel_par_valid;
  wire [        RBUF_AW-1:0] rxdel_par_addr;
  wire [                3:0] rxdel_par_sess;

  // HOST PATH
  wire                       rx_host_valid;
  wire [               63:0] rx_host_data;
  wire [                7:0] rx_host_keep;
  wire                       rx_host_last;
  wire                       rx_host_end;
  wire                       rx_host_commit;
  wire                       hrx_cnt_frame;
  wire                       hrx_cnt_full;
  wire                       hrx_perr_valid;
  wire [        HOST_AW-1:0] hrx_perr_addr;
  wire                       hrx_ev_valid;
  wire                       host_valid;
  wire [               10:0] host_bytes;
  wire                       host_due;
  wire                       host_due_wait;
  wire                       htx_valid;
  wire [               63:0] htx_data;
  wire [                7:0] htx_keep;
  wire                       htx_last;
  wire                       htx_perr;
  wire                       htx_cnt_drop;
  wire                       htx_perr_valid;
  wire [        HOST_AW-1:0] htx_perr_addr;
  wire                       htx_ev_valid;

  // PARITY RECORD
  // The lowest RAM code of a cycle is recorded. The transmit-side host FIFO sets address bit 23.
  localparam [3:0] PRAM_SEND_BUF = 4'd1;
  localparam [3:0] PRAM_RECV_BUF = 4'd2;
  localparam [3:0] PRAM_DESC = 4'd3;
  localparam [3:0] PRAM_HOST_FIFO = 4'd4;

  wire        perr_valid;
  wire [ 3:0] perr_ram;
  wire [23:0] perr_addr;

  assign perr_valid = frm_perr_valid | rxdel_par_valid | rcl_perr_valid | rtx_perr_valid |
      hrx_perr_valid | htx_perr_valid;
  assign perr_ram = frm_perr_valid ? PRAM_SEND_BUF : rxdel_par_valid ? PRAM_RECV_BUF :
      (rcl_perr_valid || rtx_perr_valid) ? PRAM_DESC : PRAM_HOST_FIFO;
  assign perr_addr =
      frm_perr_valid ? {{(24 - SESS_AW - SBUF_AW) {1'b0}}, frm_perr_addr} :
      rxdel_par_valid ? {{(24 - RBUF_AW) {1'b0}}, rxdel_par_addr} :
      rcl_perr_valid ? {{(24 - SESS_AW - DESC_AW) {1'b0}}, rcl_perr_addr} :
      rtx_perr_valid ? {{(24 - SESS_AW - DESC_AW) {1'b0}}, rtx_perr_addr} :
      hrx_perr_valid ? {{(24 - HOST_AW) {1'b0}}, hrx_perr_addr} :
      {1'b1, {(23 - HOST_AW) {1'b0}}, htx_perr_addr};

  // SESSION RESETS BY PARITY
  wire [NS-1:0] sess_rst;

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess_rst
      assign sess_rst[sess_index] =
          (frm_rtx_perr && frm_rtx_perr_sess[SESS_AW-1:0] == sess_index) ||
          (rxdel_par_valid && rxdel_par_sess[SESS_AW-1:0] == sess_index) ||
          (rcl_perr_valid && rcl_perr_sess[SESS_AW-1:0] == sess_index) ||
          (rtx_perr_valid && rtx_perr_sess[SESS_AW-1:0] == sess_index);
    end
  endgenerate

  // HOST EVENTS
  // Both FIFOs can end a frame that failed parity in one cycle, and csr takes one event of
  // this source per cycle, so a second one waits in a small count.
  localparam [3:0] HOST_EV_SESS = 4'd0;
  reg  [1:0] host_ev_owed;
  wire [1:0] host_ev_new;
  wire [2:0] host_ev_sum;
  wire       top_ev_valid;

  assign host_ev_new  = {1'b0, hrx_ev_valid} + {1'b0, htx_ev_valid};
  assign top_ev_valid = (host_ev_owed != 2'd0) | (host_ev_new != 2'd0);
  assign host_ev_sum  = {1'b0, host_ev_owed} + {1'b0, host_ev_new} - {2'b00, top_ev_valid};

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      host_ev_owed <= 2'd0;
    end else begin
      host_ev_owed <= host_ev_sum[2] ? 2'd3 : host_ev_sum[1:0];
    end
  end

  sptr_oe_hostrx #(
      .HOST_AW(HOST_AW)
  ) u_hostrx (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .rx_host_valid (rx_host_valid),
      .rx_host_data  (rx_host_data),
      .rx_host_keep  (rx_host_keep),
      .rx_host_last  (rx_host_last),
      .rx_host_end   (rx_host_end),
      .rx_host_commit(rx_host_commit),
      .m_host_tvalid (m_host_tvalid),
      .m_host_tready (m_host_tready),
      .m_host_tdata  (m_host_tdata),
      .m_host_tkeep  (m_host_tkeep),
      .m_host_tlast  (m_host_tlast),
      .m_host_tuser  (m_host_tuser),
      .hrx_cnt_frame (hrx_cnt_frame),
      .hrx_cnt_full  (hrx_cnt_full),
      .hrx_perr_valid(hrx_perr_valid),
      .hrx_perr_addr (hrx_perr_addr),
      .hrx_ev_valid  (hrx_ev_valid)
  );

  sptr_oe_hosttx #(
      .HOST_AW(HOST_AW)
  ) u_hosttx (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .s_host_tvalid (s_host_tvalid),
      .s_host_tready (s_host_tready),
      .s_host_tdata  (s_host_tdata),
      .s_host_tkeep  (s_host_tkeep),
      .s_host_tlast  (s_host_tlast),
      .host_valid    (host_valid),
      .host_bytes    (host_bytes),
      .host_due      (host_due),
      .host_due_wait (host_due_wait),
      .sched_go      (sched_go),
      .sched_cls     (sched_cls),
      .frm_queued    (frm_queued),
      .frm_queued_cls(frm_queued_cls),
      .htx_valid     (htx_valid),
      .htx_data      (htx_data),
      .htx_keep      (htx_keep),
      .htx_last      (htx_last),
      .htx_perr      (htx_perr),
      .htx_ready     (htx_ready),
      .htx_cnt_drop  (htx_cnt_drop),
      .htx_perr_valid(htx_perr_valid),
      .htx_perr_addr (htx_perr_addr),
      .htx_ev_valid  (htx_ev_valid)
  );

  // UNITS
  sptr_oe_csr #(
      .SESS_AW(SESS_AW)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq),
      .csr_tx_en        (csr_tx_en),
      .csr_rx_en        (csr_rx_en),
      .csr_local_mac    (csr_local_mac),
      .csr_local_ip     (csr_local_ip),
      .csr_ttl          (csr_ttl),
      .csr_dscp         (csr_dscp),
      .csr_spec_delay   (csr_spec_delay),
      .csr_ack_delay    (csr_ack_delay),
      .csr_prescale     (csr_prescale),
      .csr_rto_min      (csr_rto_min),
      .csr_rto_max      (csr_rto_max),
      .csr_retry_max    (csr_retry_max),
      .csr_time_wait    (csr_time_wait),
      .csr_rto_init     (csr_rto_init),
      .csr_mac_rate     (csr_mac_rate),
      .csr_local_mss    (csr_local_mss),
      .csr_send_en      (csr_send_en),
      .csr_remote_mac   (csr_remote_mac),
      .csr_remote_ip    (csr_remote_ip),
      .csr_local_port   (csr_local_port),
      .csr_remote_port  (csr_remote_port),
      .csr_iss          (csr_iss),
      .csr_rcv_wnd      (csr_rcv_wnd),
      .csr_inflight     (csr_inflight),
      .cmd_valid        (cmd_valid),
      .cmd_sess         (cmd_sess),
      .cmd_code         (cmd_code),
      .cmd_ready        (cmd_ready),
      .ctl_state        (ctl_state),
      .ctl_snd_una      (ctl_snd_una),
      .frm_snd_nxt      (frm_snd_nxt),
      .ctl_rcv_nxt      (ctl_rcv_nxt),
      .ctl_snd_wnd      (ctl_snd_wnd),
      .ctl_peer_mss     (ctl_peer_mss),
      .ctl_ev_valid     (ctl_ev_valid),
      .ctl_ev_sess      (ctl_ev_sess),
      .ctl_ev_code      (ctl_ev_code),
      .frm_ev_valid     (frm_ev_valid),
      .frm_ev_sess      (frm_ev_sess),
      .frm_ev_code      (frm_ev_code),
      .top_ev_valid     (top_ev_valid),
      .top_ev_sess      (HOST_EV_SESS),
      .top_ev_code      (OE_EV_PARITY),
      .perr_valid       (perr_valid),
      .perr_ram         (perr_ram),
      .perr_addr        (perr_addr),
      .frm_cnt_valid    (frm_cnt_valid),
      .frm_cnt_outcome  (frm_cnt_outcome),
      .frm_cnt_sess     (frm_cnt_sess),
      .frm_cnt_rtx      (frm_cnt_rtx),
      .frm_cnt_rtx_sess (frm_cnt_rtx_sess),
      .frm_cnt_host     (frm_cnt_host),
      .frm_cnt_pairing  (frm_cnt_pairing),
      .rx_cnt_drop      (rx_cnt_drop),
      .rx_cnt_drop_cause(rx_cnt_drop_cause),
      .rx_cnt_seg       (rx_cnt_seg),
      .rx_cnt_seg_sess  (rx_cnt_seg_sess),
      .rx_cnt_host      (hrx_cnt_frame),
      .ctl_cnt_drop_seg (ctl_cnt_drop_seg),
      .hrx_cnt_full     (hrx_cnt_full),
      .htx_cnt_drop     (htx_cnt_drop)
  );

  sptr_oe_txin #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW),
      .DESC_AW(DESC_AW),
      .LQ_AW  (LQ_AW),
      .VRD_AW (VRD_AW)
  ) u_txin (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_app_tvalid   (s_app_tvalid),
      .s_app_tready   (s_app_tready),
      .s_app_tdata    (s_app_tdata),
      .s_app_tkeep    (s_app_tkeep),
      .s_app_tlast    (s_app_tlast),
      .s_app_tuser    (s_app_tuser),
      .s_vrd_tvalid   (s_vrd_tvalid),
      .s_vrd_tready   (s_vrd_tready),
      .s_vrd_tdata    (s_vrd_tdata),
      .csr_spec_delay (csr_spec_delay),
      .ctl_data_ok    (ctl_data_ok),
      .ctl_not_closed (ctl_not_closed),
      .rcl_free       (rcl_free),
      .rcl_free_sess  (rcl_free_sess),
      .rcl_free_words (rcl_free_words),
      .lq_valid       (lq_valid),
      .lq_sess        (lq_sess),
      .lq_spec        (lq_spec),
      .lq_tag         (lq_tag),
      .lq_len         (lq_len),
      .lq_outcome     (lq_outcome),
      .lq_desc        (lq_desc),
      .lq_start       (lq_start),
      .lq_sum         (lq_sum),
      .lq_complete    (lq_complete),
      .lq_remain      (lq_remain),
      .lq_due         (lq_due),
      .lq_countdown   (lq_countdown),
      .lq_stale       (lq_stale),
      .lq_pop         (lq_pop),
      .txin_first     (txin_first),
      .txin_busy      (txin_busy),
      .txin_word_tail (txin_word_tail),
      .txin_desc_tail (txin_desc_tail),
      .txin_ring_empty(txin_ring_empty),
      .vrd_valid      (vrd_valid),
      .vrd_send       (vrd_send),
      .vrd_tag        (vrd_tag),
      .vrd_in_valid   (vrd_in_valid),
      .vrd_in_send    (vrd_in_send),
      .vrd_in_tag     (vrd_in_tag),
      .vrd_take       (vrd_take),
      .sbuf_txin_grant(sbuf_txin_grant),
      .txin_sbuf_we   (txin_sbuf_we),
      .txin_sbuf_addr (txin_sbuf_addr),
      .txin_sbuf_wdata(txin_sbuf_wdata)
  );

  sptr_oe_sbuf #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW)
  ) u_sbuf (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .sbuf_wr_phase  (sbuf_wr_phase),
      .sbuf_txin_grant(sbuf_txin_grant),
      .txin_sbuf_we   (txin_sbuf_we),
      .txin_sbuf_addr (txin_sbuf_addr),
      .txin_sbuf_wdata(txin_sbuf_wdata),
      .frm_sbuf_re    (frm_sbuf_re),
      .frm_sbuf_addr  (frm_sbuf_addr),
      .sbuf_rd_valid  (sbuf_rd_valid),
      .sbuf_rd_data   (sbuf_rd_data),
      .sbuf_rd_perr   (sbuf_rd_perr)
  );

  sptr_oe_txsched #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW),
      .DESC_AW(DESC_AW)
  ) u_txsched (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .lq_valid         (lq_valid),
      .lq_sess          (lq_sess),
      .lq_spec          (lq_spec),
      .lq_tag           (lq_tag),
      .lq_len           (lq_len),
      .lq_outcome       (lq_outcome),
      .lq_desc          (lq_desc),
      .lq_start         (lq_start),
      .lq_sum           (lq_sum),
      .lq_complete      (lq_complete),
      .lq_remain        (lq_remain),
      .lq_due           (lq_due),
      .lq_countdown     (lq_countdown),
      .lq_stale         (lq_stale),
      .lq_pop           (lq_pop),
      .txin_first       (txin_first),
      .vrd_valid        (vrd_valid),
      .vrd_send         (vrd_send),
      .vrd_tag          (vrd_tag),
      .vrd_in_valid     (vrd_in_valid),
      .vrd_in_send      (vrd_in_send),
      .vrd_in_tag       (vrd_in_tag),
      .ctl_send_ok      (ctl_send_ok),
      .ctl_snd_una      (ctl_snd_una),
      .ctl_snd_wnd      (ctl_snd_wnd),
      .ctl_peer_mss     (ctl_peer_mss),
      .csr_inflight     (csr_inflight),
      .csr_mac_rate     (csr_mac_rate),
      .csr_spec_delay   (csr_spec_delay),
      .csr_tx_en        (csr_tx_en),
      .ctl_req_ack      (ctl_req_ack),
      .ctl_req_syn      (ctl_req_syn),
      .ctl_req_fin      (ctl_req_fin),
      .ctl_req_rst      (ctl_req_rst),
      .ctl_req_probe    (ctl_req_probe),
      .rtx_valid        (rtx_valid),
      .rtx_sess         (rtx_sess),
      .rtx_len          (rtx_len),
      .rtx_desc         (rtx_desc),
      .rtx_start        (rtx_start),
      .rtx_seq          (rtx_seq),
      .rtx_sum          (rtx_sum),
      .rtx_due          (rtx_due),
      .rtx_due_wait     (rtx_due_wait),
      .rtx_take         (rtx_take),
      .host_valid       (host_valid),
      .host_bytes       (host_bytes),
      .host_due         (host_due),
      .host_due_wait    (host_due_wait),
      .frm_ready        (frm_ready),
      .frm_queued       (frm_queued),
      .frm_queued_cls   (frm_queued_cls),
      .frm_withdrawn    (frm_withdrawn),
      .frm_msg_open     (frm_msg_open),
      .frm_fate_valid   (frm_fate_valid),
      .frm_fate_commit  (frm_fate_commit),
      .frm_sts_room     (frm_sts_room),
      .frm_snd_nxt      (frm_snd_nxt),
      .sched_go         (sched_go),
      .sched_cls        (sched_cls),
      .sched_sess       (sched_sess),
      .sched_kind       (sched_kind),
      .sched_spec       (sched_spec),
      .sched_tag        (sched_tag),
      .sched_len        (sched_len),
      .sched_desc       (sched_desc),
      .sched_start      (sched_start),
      .sched_sum        (sched_sum),
      .sched_seq        (sched_seq),
      .sched_res        (sched_res),
      .sched_res_outcome(sched_res_outcome),
      /* verilator lint_off PINCONNECTEMPTY */
      .sched_ctl_sent   (),
      .sched_cyc        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  sptr_oe_txfrm #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW),
      .DESC_AW(DESC_AW)
  ) u_txfrm (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .sched_go         (sched_go),
      .sched_cls        (sched_cls),
      .sched_sess       (sched_sess),
      .sched_kind       (sched_kind),
      .sched_spec       (sched_spec),
      .sched_tag        (sched_tag),
      .sched_len        (sched_len),
      .sched_desc       (sched_desc),
      .sched_start      (sched_start),
      .sched_sum        (sched_sum),
      .sched_seq        (sched_seq),
      .sched_res        (sched_res),
      .sched_res_outcome(sched_res_outcome),
      .frm_ready        (frm_ready),
      .frm_msg_open     (frm_msg_open),
      .frm_fate_valid   (frm_fate_valid),
      .frm_fate_commit  (frm_fate_commit),
      .frm_sts_room     (frm_sts_room),
      .frm_queued       (frm_queued),
      .frm_queued_cls   (frm_queued_cls),
      .frm_withdrawn    (frm_withdrawn),
      .frm_snd_nxt      (frm_snd_nxt),
      .vrd_valid        (vrd_valid),
      .vrd_send         (vrd_send),
      .vrd_tag          (vrd_tag),
      .vrd_take         (vrd_take),
      .csr_tx_en        (csr_tx_en),
      .csr_local_mac    (csr_local_mac),
      .csr_local_ip     (csr_local_ip),
      .csr_ttl          (csr_ttl),
      .csr_dscp         (csr_dscp),
      .csr_local_mss    (csr_local_mss),
      .csr_remote_mac   (csr_remote_mac),
      .csr_remote_ip    (csr_remote_ip),
      .csr_local_port   (csr_local_port),
      .csr_remote_port  (csr_remote_port),
      .csr_iss          (csr_iss),
      .csr_rcv_wnd      (csr_rcv_wnd),
      .ctl_rcv_nxt      (ctl_rcv_nxt),
      .ctl_snd_una      (ctl_snd_una),
      .ctl_closed_next  (ctl_closed_next),
      .sbuf_wr_phase    (sbuf_wr_phase),
      .frm_sbuf_re      (frm_sbuf_re),
      .frm_sbuf_addr    (frm_sbuf_addr),
      .sbuf_rd_valid    (sbuf_rd_valid),
      .sbuf_rd_data     (sbuf_rd_data),
      .sbuf_rd_perr     (sbuf_rd_perr),
      .frm_perr_valid   (frm_perr_valid),
      .frm_perr_addr    (frm_perr_addr),
      .htx_valid        (htx_valid),
      .htx_data         (htx_data),
      .htx_keep         (htx_keep),
      .htx_last         (htx_last),
      .htx_perr         (htx_perr),
      .htx_ready        (htx_ready),
      .m_mac_tvalid     (m_mac_tvalid),
      .m_mac_tready     (m_mac_tready),
      .m_mac_tdata      (m_mac_tdata),
      .m_mac_tkeep      (m_mac_tkeep),
      .m_mac_tlast      (m_mac_tlast),
      .m_mac_tuser      (m_mac_tuser),
      .m_sts_tvalid     (m_sts_tvalid),
      .m_sts_tready     (m_sts_tready),
      .m_sts_tdata      (m_sts_tdata),
      .frm_sent         (frm_sent),
      .frm_sent_sess    (frm_sent_sess),
      .frm_sent_cls     (frm_sent_cls),
      .frm_sent_kind    (frm_sent_kind),
      .frm_sent_ack     (frm_sent_ack),
      .frm_sent_end     (frm_sent_end),
      .frm_ack_take     (frm_ack_take),
      .frm_ack_sess     (frm_ack_sess),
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
      .frm_cnt_host     (frm_cnt_host),
      .frm_rtx_perr     (frm_rtx_perr),
      .frm_rtx_perr_sess(frm_rtx_perr_sess),
      .frm_rtx_done     (frm_rtx_done),
      .frm_rtx_done_sess(frm_rtx_done_sess)
  );

  sptr_oe_rx #(
      .SESS_AW(SESS_AW),
      .RBUF_AW(RBUF_AW)
  ) u_rx (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .s_mac_tvalid     (s_mac_tvalid),
      .s_mac_tdata      (s_mac_tdata),
      .s_mac_tkeep      (s_mac_tkeep),
      .s_mac_tlast      (s_mac_tlast),
      .s_mac_tuser      (s_mac_tuser),
      .csr_rx_en        (csr_rx_en),
      .csr_local_mac    (csr_local_mac),
      .csr_local_ip     (csr_local_ip),
      .csr_remote_ip    (csr_remote_ip),
      .csr_local_port   (csr_local_port),
      .csr_remote_port  (csr_remote_port),
      .ctl_not_closed   (ctl_not_closed),
      .seg_valid        (seg_valid),
      .seg_sess         (seg_sess),
      .seg_flags        (seg_flags),
      .seg_seq          (seg_seq),
      .seg_ack          (seg_ack),
      .seg_wnd          (seg_wnd),
      .seg_len          (seg_len),
      .seg_mss          (seg_mss),
      .seg_kept         (seg_kept),
      .seg_data         (seg_data),
      .seg_end          (seg_end),
      .rx_cnt_drop      (rx_cnt_drop),
      .rx_cnt_drop_cause(rx_cnt_drop_cause),
      .rx_cnt_seg       (rx_cnt_seg),
      .rx_cnt_seg_sess  (rx_cnt_seg_sess),
      .rx_host_valid    (rx_host_valid),
      .rx_host_data     (rx_host_data),
      .rx_host_keep     (rx_host_keep),
      .rx_host_last     (rx_host_last),
      .rx_host_end      (rx_host_end),
      .rx_host_commit   (rx_host_commit),
      .rbuf_wr_phase    (rbuf_wr_phase),
      .rbuf_head        (rbuf_head),
      .rbuf_wr_en       (rbuf_wr_en),
      .rbuf_wr_addr     (rbuf_wr_addr),
      .rbuf_wr_data     (rbuf_wr_data)
  );

  sptr_oe_rbuf #(
      .RBUF_AW(RBUF_AW)
  ) u_rbuf (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .rbuf_wr_phase  (rbuf_wr_phase),
      .rbuf_wr_en     (rbuf_wr_en),
      .rbuf_wr_addr   (rbuf_wr_addr),
      .rbuf_wr_data   (rbuf_wr_data),
      .rbuf_rd_en     (rbuf_rd_en),
      .rbuf_rd_addr   (rbuf_rd_addr),
      .rbuf_rd_data   (rbuf_rd_data),
      .rbuf_rd_par_err(rbuf_rd_par_err)
  );

  sptr_oe_rxdel #(
      .RBUF_AW(RBUF_AW)
  ) u_rxdel (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .dlv_valid      (dlv_valid),
      .dlv_sess       (dlv_sess),
      .dlv_from       (dlv_from),
      .dlv_len        (dlv_len),
      .dlv_end        (dlv_end),
      .rbuf_wr_phase  (rbuf_wr_phase),
      .rbuf_rd_en     (rbuf_rd_en),
      .rbuf_rd_addr   (rbuf_rd_addr),
      .rbuf_rd_data   (rbuf_rd_data),
      .rbuf_rd_par_err(rbuf_rd_par_err),
      .rbuf_head      (rbuf_head),
      .m_rx_tvalid    (m_rx_tvalid),
      .m_rx_tready    (m_rx_tready),
      .m_rx_tdata     (m_rx_tdata),
      .m_rx_tkeep     (m_rx_tkeep),
      .m_rx_tlast     (m_rx_tlast),
      .m_rx_tdest     (m_rx_tdest),
      .m_rx_tuser     (m_rx_tuser),
      .rxdel_par_valid(rxdel_par_valid),
      .rxdel_par_addr (rxdel_par_addr),
      .rxdel_par_sess (rxdel_par_sess)
  );

  sptr_oe_ctl #(
      .SESS_AW(SESS_AW),
      .RBUF_AW(RBUF_AW)
  ) u_ctl (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .csr_ack_delay    (csr_ack_delay),
      .csr_prescale     (csr_prescale),
      .csr_rto_init     (csr_rto_init),
      .csr_rto_min      (csr_rto_min),
      .csr_rto_max      (csr_rto_max),
      .csr_retry_max    (csr_retry_max),
      .csr_time_wait    (csr_time_wait),
      .csr_send_en      (csr_send_en),
      .csr_iss          (csr_iss),
      .csr_rcv_wnd      (csr_rcv_wnd),
      .cmd_valid        (cmd_valid),
      .cmd_sess         (cmd_sess),
      .cmd_code         (cmd_code),
      .cmd_ready        (cmd_ready),
      .sess_rst         (sess_rst),
      .txin_busy        (txin_busy),
      .rtx_hold         (rtx_hold),
      .seg_valid        (seg_valid),
      .seg_sess         (seg_sess),
      .seg_flags        (seg_flags),
      .seg_seq          (seg_seq),
      .seg_ack          (seg_ack),
      .seg_wnd          (seg_wnd),
      .seg_len          (seg_len),
      .seg_mss          (seg_mss),
      .seg_kept         (seg_kept),
      .seg_data         (seg_data),
      .seg_end          (seg_end),
      .frm_sent         (frm_sent),
      .frm_sent_sess    (frm_sent_sess),
      .frm_sent_cls     (frm_sent_cls),
      .frm_sent_kind    (frm_sent_kind),
      .frm_sent_ack     (frm_sent_ack),
      .frm_sent_end     (frm_sent_end),
      .frm_snd_nxt      (frm_snd_nxt),
      .frm_ack_take     (frm_ack_take),
      .frm_ack_sess     (frm_ack_sess),
      .frm_fate_valid   (frm_fate_valid),
      .frm_rtx_done     (frm_rtx_done),
      .frm_rtx_done_sess(frm_rtx_done_sess),
      .frm_cnt_rtx      (frm_cnt_rtx),
      .frm_cnt_rtx_sess (frm_cnt_rtx_sess),
      .frm_rtx_perr     (frm_rtx_perr),
      .frm_rtx_perr_sess(frm_rtx_perr_sess),
      .rtx_take         (rtx_take),
      .rtx_sess         (rtx_sess),
      .sched_go         (sched_go),
      .sched_cls        (sched_cls),
      .sched_kind       (sched_kind),
      .sched_sess       (sched_sess),
      .ctl_state        (ctl_state),
      .ctl_data_ok      (ctl_data_ok),
      .ctl_send_ok      (ctl_send_ok),
      .ctl_not_closed   (ctl_not_closed),
      .ctl_closed_next  (ctl_closed_next),
      .ctl_snd_una      (ctl_snd_una),
      .ctl_una_wr_valid (ctl_una_wr_valid),
      .ctl_una_wr_sess  (ctl_una_wr_sess),
      .ctl_una_wr       (ctl_una_wr),
      .ctl_snd_wnd      (ctl_snd_wnd),
      .ctl_peer_mss     (ctl_peer_mss),
      .ctl_rcv_nxt      (ctl_rcv_nxt),
      .ctl_req_ack      (ctl_req_ack),
      .ctl_req_syn      (ctl_req_syn),
      .ctl_req_fin      (ctl_req_fin),
      .ctl_req_rst      (ctl_req_rst),
      .ctl_req_probe    (ctl_req_probe),
      .ctl_rtx_valid    (ctl_rtx_valid),
      .ctl_rtx_sess     (ctl_rtx_sess),
      .ctl_rtx_limit    (ctl_rtx_limit),
      .ctl_rtx_one      (ctl_rtx_one),
      .dlv_valid        (dlv_valid),
      .dlv_sess         (dlv_sess),
      .dlv_from         (dlv_from),
      .dlv_len          (dlv_len),
      .dlv_end          (dlv_end),
      .ctl_ev_valid     (ctl_ev_valid),
      .ctl_ev_sess      (ctl_ev_sess),
      .ctl_ev_code      (ctl_ev_code),
      .ctl_cnt_drop_seg (ctl_cnt_drop_seg)
  );

  sptr_oe_ctl_rcl #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW),
      .DESC_AW(DESC_AW)
  ) u_rcl (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .frm_res_count  (frm_res_count),
      .ctl_snd_una    (ctl_snd_una),
      .ctl_state      (ctl_state),
      .rtx_pin_valid  (rtx_pin_valid),
      .rtx_pin_addr   (rtx_pin_addr),
      .txin_word_tail (txin_word_tail),
      .txin_desc_tail (txin_desc_tail),
      .txin_ring_empty(txin_ring_empty),
      .rcl_fate_rd    (rcl_fate_rd),
      .rcl_fate_addr  (rcl_fate_addr),
      .fate_rd_data   (fate_rd_data),
      .fate_rd_perr   (fate_rd_perr),
      .rcl_head       (rcl_head),
      .rcl_whead      (rcl_whead),
      .rcl_drain      (rcl_drain),
      .rcl_drain_end  (rcl_drain_end),
      .rcl_free       (rcl_free),
      .rcl_free_sess  (rcl_free_sess),
      .rcl_free_words (rcl_free_words),
      .rcl_perr_valid (rcl_perr_valid),
      .rcl_perr_sess  (rcl_perr_sess),
      .rcl_perr_addr  (rcl_perr_addr)
  );

  sptr_oe_rtx #(
      .SESS_AW(SESS_AW),
      .SBUF_AW(SBUF_AW),
      .DESC_AW(DESC_AW)
  ) u_rtx (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ctl_rtx_valid    (ctl_rtx_valid),
      .ctl_rtx_sess     (ctl_rtx_sess),
      .ctl_rtx_limit    (ctl_rtx_limit),
      .ctl_rtx_one      (ctl_rtx_one),
      .ctl_state        (ctl_state),
      .ctl_snd_una      (ctl_snd_una),
      .ctl_una_wr_valid (ctl_una_wr_valid),
      .ctl_una_wr_sess  (ctl_una_wr_sess),
      .ctl_una_wr       (ctl_una_wr),
      .frm_res_count    (frm_res_count),
      .rcl_head         (rcl_head),
      .rcl_whead        (rcl_whead),
      .rcl_drain        (rcl_drain),
      .rcl_drain_end    (rcl_drain_end),
      .rtx_fate_rd      (rtx_fate_rd),
      .rtx_fate_addr    (rtx_fate_addr),
      .rtx_fate_data    (rtx_fate_data),
      .rtx_fate_perr    (rtx_fate_perr),
      .rtx_valid        (rtx_valid),
      .rtx_sess         (rtx_sess),
      .rtx_len          (rtx_len),
      .rtx_desc         (rtx_desc),
      .rtx_start        (rtx_start),
      .rtx_seq          (rtx_seq),
      .rtx_sum          (rtx_sum),
      .rtx_due          (rtx_due),
      .rtx_due_wait     (rtx_due_wait),
      .rtx_take         (rtx_take),
      .sched_go         (sched_go),
      .sched_cls        (sched_cls),
      .frm_queued       (frm_queued),
      .frm_queued_cls   (frm_queued_cls),
      .frm_rtx_done     (frm_rtx_done),
      .frm_rtx_done_sess(frm_rtx_done_sess),
      .rtx_hold         (rtx_hold),
      .rtx_pin_valid    (rtx_pin_valid),
      .rtx_pin_addr     (rtx_pin_addr),
      .rtx_perr_valid   (rtx_perr_valid),
      .rtx_perr_sess    (rtx_perr_sess),
      .rtx_perr_addr    (rtx_perr_addr)
  );
endmodule
