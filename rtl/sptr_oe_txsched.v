// Transmit scheduler: picks the next frame, holds speculative heads to their launch cycle.
module sptr_oe_txsched #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input  wire               lq_valid,
    input  wire [        3:0] lq_sess,
    input  wire               lq_spec,
    input  wire [       15:0] lq_tag,
    input  wire [        9:0] lq_len,
    input  wire [        3:0] lq_outcome,
    input  wire [DESC_AW-1:0] lq_desc,
    input  wire [SBUF_AW-1:0] lq_start,
    input  wire [       15:0] lq_sum,
    input  wire               lq_complete,
    input  wire [        6:0] lq_remain,
    input  wire               lq_due,
    input  wire [        7:0] lq_countdown,
    input  wire               lq_stale,
    output wire               lq_pop,
    input  wire               txin_first,

    input wire        vrd_valid,
    input wire        vrd_send,
    input wire [15:0] vrd_tag,
    input wire        vrd_in_valid,
    input wire        vrd_in_send,
    input wire [15:0] vrd_in_tag,

    input wire [ (1<<SESS_AW)-1:0] ctl_send_ok,
    input wire [(32<<SESS_AW)-1:0] ctl_snd_una,
    input wire [(16<<SESS_AW)-1:0] ctl_snd_wnd,
    input wire [(16<<SESS_AW)-1:0] ctl_peer_mss,
    input wire [(16<<SESS_AW)-1:0] csr_inflight,
    input wire [             15:0] csr_mac_rate,
    input wire [              7:0] csr_spec_delay,
    input wire                     csr_tx_en,

    input wire [(1<<SESS_AW)-1:0] ctl_req_ack,
    input wire [(1<<SESS_AW)-1:0] ctl_req_syn,
    input wire [(1<<SESS_AW)-1:0] ctl_req_fin,
    input wire [(1<<SESS_AW)-1:0] ctl_req_rst,
    input wire [(1<<SESS_AW)-1:0] ctl_req_probe,

    input  wire               rtx_valid,
    input  wire [        3:0] rtx_sess,
    input  wire [        9:0] rtx_len,
    input  wire [DESC_AW-1:0] rtx_desc,
    input  wire [SBUF_AW-1:0] rtx_start,
    input  wire [       31:0] rtx_seq,
    input  wire [       15:0] rtx_sum,
    input  wire               rtx_due,
    input  wire               rtx_due_wait,
    output wire               rtx_take,

    input wire        host_valid,
    input wire [10:0] host_bytes,
    input wire        host_due,
    input wire        host_due_wait,

    input wire                     frm_ready,
    input wire                     frm_queued,
    input wire [              1:0] frm_queued_cls,
    input wire                     frm_withdrawn,
    input wire                     frm_msg_open,
    input wire                     frm_fate_valid,
    input wire                     frm_fate_commit,
    input wire                     frm_sts_room,
    input wire [(32<<SESS_AW)-1:0] frm_snd_nxt,

    output reg                sched_go,
    output reg  [        1:0] sched_cls,
    output reg  [        3:0] sched_sess,
    output reg  [        2:0] sched_kind,
    output reg                sched_spec,
    output reg  [       15:0] sched_tag,
    output reg  [        9:0] sched_len,
    output reg  [DESC_AW-1:0] sched_desc,
    output reg  [SBUF_AW-1:0] sched_start,
    output reg  [       15:0] sched_sum,
    output reg  [       31:0] sched_seq,
    output reg                sched_res,
    output reg  [        3:0] sched_res_outcome,
    output wire               sched_ctl_sent,
    output reg  [       15:0] sched_cyc
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_regs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam WIRE_W = 12;  // cycles, a 1,542-byte frame at the slowest rate fits
  localparam BYTES_W = 12;
  localparam PROD_W = BYTES_W + 16;
  localparam ROOM_W = OE_ROOM_W;
  localparam [BYTES_W-1:0] CTL_WIRE_BYTES = OE_WIRE_MIN + OE_WIRE_EXTRA;
  localparam [BYTES_W-1:0] HDR_WIRE_BYTES = OE_HDR_BYTES + OE_WIRE_EXTRA;
  localparam [BYTES_W-1:0] MIN_BYTES = OE_WIRE_MIN;
  localparam [BYTES_W-1:0] EXTRA_BYTES = OE_WIRE_EXTRA;
  localparam [WIRE_W-1:0] GO_TO_BEAT = 12'd3;  // decision to first beat on an idle framer
  localparam [3:0] STARVE_LIMIT = OE_GUARD_FRAMES;
  localparam [3:0] STARVE_LAST = OE_GUARD_FRAMES - 1;
  localparam KINDS = 5;

  // RESET RELEASE AND CYCLE COUNT
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      sched_cyc <= 16'd0;
    end else begin
      ready_q   <= 1'b1;
      sched_cyc <= sched_cyc + 16'd1;
    end
  end

  // WIRE TIMES
  // The product is registered and the rounding is done where the time is used.
  function [WIRE_W-1:0] wire_of;
    input [PROD_W-1:0] product;
    begin
      wire_of = product[16+:WIRE_W] + {{(WIRE_W - 1) {1'b0}}, product[15:0] != 16'd0};
    end
  endfunction

  wire [BYTES_W-1:0] msg_bytes;
  wire [BYTES_W-1:0] rtx_bytes;
  wire [BYTES_W-1:0] host_wire_bytes;
  wire [ PROD_W-1:0] rate_wide;
  reg  [ PROD_W-1:0] msg_prod_q;
  reg  [ PROD_W-1:0] ctl_prod_q;
  reg  [ PROD_W-1:0] rtx_prod_q;
  reg  [ PROD_W-1:0] host_prod_q;
  wire [ WIRE_W-1:0] msg_wire;
  wire [ WIRE_W-1:0] ctl_wire;
  wire [ WIRE_W-1:0] rtx_wire;
  wire [ WIRE_W-1:0] host_wire;

  assign msg_bytes = ({2'b00, lq_len} + HDR_WIRE_BYTES < CTL_WIRE_BYTES) ? CTL_WIRE_BYTES :
      {2'b00, lq_len} + HDR_WIRE_BYTES;
  assign rtx_bytes = ({2'b00, rtx_len} + HDR_WIRE_BYTES < CTL_WIRE_BYTES) ? CTL_WIRE_BYTES :
      {2'b00, rtx_len} + HDR_WIRE_BYTES;
  assign host_wire_bytes = ({1'b0, host_bytes} < MIN_BYTES) ? CTL_WIRE_BYTES :
      {1'b0, host_bytes} + EXTRA_BYTES;

  assign rate_wide = {{BYTES_W{1'b0}}, csr_mac_rate};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_prod_q  <= {PROD_W{1'b0}};
      ctl_prod_q  <= {PROD_W{1'b0}};
      rtx_prod_q  <= {PROD_W{1'b0}};
      host_prod_q <= {PROD_W{1'b0}};
    end else begin
      msg_prod_q  <= {16'd0, msg_bytes} * rate_wide;
      ctl_prod_q  <= {16'd0, CTL_WIRE_BYTES} * rate_wide;
      rtx_prod_q  <= {16'd0, rtx_bytes} * rate_wide;
      host_prod_q <= {16'd0, host_wire_bytes} * rate_wide;
    end
  end

  // Sums of wire times carry one more bit, so that two long frames at a slow rate do not wrap.
  function [WIRE_W:0] wire_sum;
    input [WIRE_W-1:0] first;
    input [WIRE_W-1:0] second;
    begin
      wire_sum = {1'b0, first} + {1'b0, second};
    end
  endfunction

  assign msg_wire  = wire_of(msg_prod_q);
  assign ctl_wire  = wire_of(ctl_prod_q);
  assign rtx_wire  = wire_of(rtx_prod_q);
  assign host_wire = wire_of(host_prod_q);

  // MAC OCCUPANCY
  // Cycles until the MAC can take the first beat of another frame, counted from the frames
  // this unit started at the configured rate.
  reg  [WIRE_W-1:0] wire_left_q;
  reg  [WIRE_W-1:0] go_wire_q;  // wire time of a control, retransmission or host go
  reg  [WIRE_W-1:0] last_wire_q;  // wire time of the latest go of any class
  wire [WIRE_W-1:0] wire_start;
  wire [WIRE_W-1:0] go_wire;
  wire [WIRE_W-1:0] wire_back;

  assign go_wire = (sched_cls == OE_CLS_MSG) ? msg_wire : go_wire_q;
  assign wire_start = (wire_left_q > GO_TO_BEAT) ? wire_left_q : GO_TO_BEAT;

  // A frame withdrawn before its first beat never uses the wire, and it is always the latest
  // go, so its wire time comes off the count with this cycle's step.
  assign wire_back = (wire_left_q > last_wire_q) ? wire_left_q - last_wire_q - 12'd1 :
      {WIRE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_left_q <= {WIRE_W{1'b0}};
      last_wire_q <= {WIRE_W{1'b0}};
    end else if (sched_go) begin
      wire_left_q <= ((wire_left_q > GO_TO_BEAT - 12'd1) ? wire_left_q : GO_TO_BEAT - 12'd1) +
          go_wire - 12'd1;
      last_wire_q <= go_wire;
    end else if (frm_withdrawn) begin
      wire_left_q <= wire_back;
    end else if (wire_left_q != {WIRE_W{1'b0}}) begin
      wire_left_q <= wire_left_q - 12'd1;
    end
  end

  // OPEN MESSAGE FRAMES
  // At most two message frames are launched and unresolved: one on the wire, one waiting
  // in the framer. They resolve in launch order.
  reg  [         1:0] open_count;
  reg  [ SESS_AW-1:0] open_sess      [0:1];
  reg  [OE_LEN_W-1:0] open_len       [0:1];
  reg                 open_spec      [0:1];
  wire                msg_go;
  wire                open_pop;
  wire                open_push;
  wire [ SESS_AW-1:0] head_sess;
  wire                same_sess_open;
  wire                spec_open_none;
  wire                spec_open_two;
  wire                msg_open_any;

  assign msg_go = sched_go && sched_cls == OE_CLS_MSG;
  assign open_push = msg_go;
  assign open_pop = frm_fate_valid && open_count != 2'd0;
  assign head_sess = lq_sess[SESS_AW-1:0];
  assign same_sess_open = (open_count != 2'd0 && open_sess[0] == head_sess && !open_pop) ||
      (open_count == 2'd2 && open_sess[1] == head_sess);
  assign spec_open_none = (open_count == 2'd0 || !open_spec[0]) &&
      (open_count != 2'd2 || !open_spec[1]);
  assign spec_open_two = open_count == 2'd2 && open_spec[0] && open_spec[1];
  assign msg_open_any = open_count != 2'd0 || frm_msg_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count   <= 2'd0;
      open_sess[0] <= {SESS_AW{1'b0}};
      open_sess[1] <= {SESS_AW{1'b0}};
      open_len[0]  <= {OE_LEN_W{1'b0}};
      open_len[1]  <= {OE_LEN_W{1'b0}};
      open_spec[0] <= 1'b0;
      open_spec[1] <= 1'b0;
    end else begin
      open_count <= open_count + {1'b0, open_push} - {1'b0, open_pop};
      if (open_pop) begin
        open_sess[0] <= open_sess[1];
        open_len[0]  <= open_len[1];
        open_spec[0] <= open_spec[1];
      end
      if (open_push) begin
        if (open_count == 2'd0 || (open_count == 2'd1 && open_pop)) begin
          open_sess[0] <= sched_sess[SESS_AW-1:0];
          open_len[0]  <= sched_len;
          open_spec[0] <= sched_spec;
        end else begin
          open_sess[1] <= sched_sess[SESS_AW-1:0];
          open_len[1]  <= sched_len;
          open_spec[1] <= sched_spec;
        end
      end
    end
  end

  // COMMIT BIAS
  // snd_nxt of the framer shows a commit from T + 1 and the room flops from T + 2, so the
  // committed length is taken off the room by hand in cycles T and T + 1.
  reg                 bias_valid_q;
  reg  [ SESS_AW-1:0] bias_sess_q;
  reg  [OE_LEN_W-1:0] bias_len_q;
  wire                bias_now;
  wire [  ROOM_W-1:0] head_bias;

  assign bias_now = open_pop && frm_fate_commit;
  assign head_bias = (bias_now && open_sess[0] == head_sess) ? {1'b0, open_len[0]} :
      (bias_valid_q && bias_sess_q == head_sess) ? {1'b0, bias_len_q} : {ROOM_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bias_valid_q <= 1'b0;
      bias_sess_q  <= {SESS_AW{1'b0}};
      bias_len_q   <= {OE_LEN_W{1'b0}};
    end else begin
      bias_valid_q <= bias_now;
      bias_sess_q  <= open_sess[0];
      bias_len_q   <= open_len[0];
    end
  end

  // SESSION ROOM
  wire [(OE_ROOM_W<<SESS_AW)-1:0] room_wnd;
  wire [(OE_ROOM_W<<SESS_AW)-1:0] room_cap;
  wire [(OE_ROOM_W<<SESS_AW)-1:0] room_mss;

  sptr_oe_txsched_room #(
      .SESS_AW(SESS_AW)
  ) u_room (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_snd_una (ctl_snd_una),
      .ctl_snd_wnd (ctl_snd_wnd),
      .ctl_peer_mss(ctl_peer_mss),
      .csr_inflight(csr_inflight),
      .frm_snd_nxt (frm_snd_nxt),
      .room_wnd    (room_wnd),
      .room_cap    (room_cap),
      .room_mss    (room_mss)
  );

  // CONTROL REQUESTS
  // A request is masked from its launch until ctl drops it, so it is never served twice.
  wire    [KINDS*NS-1:0] ctl_req_all;
  reg     [KINDS*NS-1:0] ctl_mask_q;
  wire    [KINDS*NS-1:0] ctl_live;
  reg                    ctl_cand_q;
  reg                    ctl_cand_due_q;  // the candidate had a count of 8
  reg     [ SESS_AW-1:0] ctl_cand_sess_q;
  reg     [OE_CTL_W-1:0] ctl_cand_kind_q;
  reg                    ctl_pick;
  reg     [ SESS_AW-1:0] ctl_pick_sess;
  reg     [OE_CTL_W-1:0] ctl_pick_kind;
  reg                    ctl_due_pick;
  reg     [ SESS_AW-1:0] ctl_due_pick_sess;
  reg     [OE_CTL_W-1:0] ctl_due_pick_kind;
  integer                scan;
  integer                slot;

  // Kind order within a session: RST, SYN, FIN, ACK, probe.
  assign ctl_req_all = {ctl_req_probe, ctl_req_ack, ctl_req_fin, ctl_req_syn, ctl_req_rst};
  assign ctl_live = ctl_req_all & ~ctl_mask_q;

  function [OE_CTL_W-1:0] kind_of_slot;
    input integer slot_number;
    begin
      case (slot_number)
        0:       kind_of_slot = OE_CTL_RST;
        1:       kind_of_slot = OE_CTL_SYN;
        2:       kind_of_slot = OE_CTL_FIN;
        3:       kind_of_slot = OE_CTL_ACK;
        default: kind_of_slot = OE_CTL_PROBE;
      endcase
    end
  endfunction

  // STARVATION COUNTS OF CONTROL REQUESTS
  // Each request counts the message goes from the cycle it rises until its go, and a request
  // that falls and rises again starts afresh. It starts at one when a message frame is
  // handed over and not yet on the wire, since that frame leaves after the wait began.
  wire                ctl_start_one;
  reg  [KINDS*NS-1:0] ctl_wait_q;  // live in the cycle before
  wire [KINDS*NS-1:0] ctl_due_now;
  wire [KINDS*NS-1:0] ctl_due_next;  // due once this cycle's go is counted
  reg  [         3:0] ctl_count_q                                          [0:KINDS*NS-1];

  assign ctl_start_one = frm_queued && frm_queued_cls == OE_CLS_MSG;

  genvar req_index;
  generate
    for (req_index = 0; req_index < KINDS * NS; req_index = req_index + 1) begin : g_ctl_count
      wire [3:0] count_base;
      wire [3:0] count_next;

      assign count_base = ctl_wait_q[req_index] ? ctl_count_q[req_index] : {3'd0, ctl_start_one};
      assign count_next = (msg_go && count_base != STARVE_LIMIT) ? count_base + 4'd1 : count_base;
      assign ctl_due_now[req_index] = ctl_live[req_index] && ctl_count_q[req_index] == STARVE_LIMIT;
      assign ctl_due_next[req_index] = ctl_live[req_index] &&
          (ctl_count_q[req_index] == STARVE_LIMIT ||
           (msg_go && ctl_count_q[req_index] == STARVE_LAST));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctl_wait_q[req_index]  <= 1'b0;
          ctl_count_q[req_index] <= 4'd0;
        end else begin
          ctl_wait_q[req_index]  <= ctl_live[req_index];
          ctl_count_q[req_index] <= ctl_live[req_index] ? count_next : 4'd0;
        end
      end
    end
  endgenerate

  // Lowest session first, then the kind order, among the due requests if there are any. The
  // scans run from the far end, so the last hit is the wanted one. The due scan counts the
  // go of this cycle, so the candidate seen at the next decision already has it.
  always @(*) begin
    ctl_pick          = 1'b0;
    ctl_pick_sess     = {SESS_AW{1'b0}};
    ctl_pick_kind     = OE_CTL_ACK;
    ctl_due_pick      = 1'b0;
    ctl_due_pick_sess = {SESS_AW{1'b0}};
    ctl_due_pick_kind = OE_CTL_ACK;
    for (scan = NS - 1; scan >= 0; scan = scan - 1) begin
      for (slot = KINDS - 1; slot >= 0; slot = slot - 1) begin
        if (ctl_live[slot*NS+scan]) begin
          ctl_pick      = 1'b1;
          ctl_pick_sess = scan[SESS_AW-1:0];
          ctl_pick_kind = kind_of_slot(slot);
        end
        if (ctl_due_next[slot*NS+scan]) begin
          ctl_due_pick      = 1'b1;
          ctl_due_pick_sess = scan[SESS_AW-1:0];
          ctl_due_pick_kind = kind_of_slot(slot);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_cand_q      <= 1'b0;
      ctl_cand_due_q  <= 1'b0;
      ctl_cand_sess_q <= {SESS_AW{1'b0}};
      ctl_cand_kind_q <= OE_CTL_ACK;
    end else begin
      ctl_cand_q      <= ctl_pick;
      ctl_cand_due_q  <= ctl_due_pick;
      ctl_cand_sess_q <= ctl_due_pick ? ctl_due_pick_sess : ctl_pick_sess;
      ctl_cand_kind_q <= ctl_due_pick ? ctl_due_pick_kind : ctl_pick_kind;
    end
  end

  // The registered pick is checked against the live request, which ctl may have dropped.
  wire [   KINDS-1:0] ctl_cand_slot;
  wire [KINDS*NS-1:0] ctl_cand_onehot;
  wire [      NS-1:0] sess_onehot;
  wire                ctl_ready;
  wire                rtx_ready;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < KINDS; slot_index = slot_index + 1) begin : g_slot
      wire [NS-1:0] live_slot;

      assign live_slot = ctl_live[slot_index*NS+:NS];
      assign ctl_cand_slot[slot_index] = live_slot[ctl_cand_sess_q] && kind_of_slot(
          slot_index
      ) == ctl_cand_kind_q;
      assign ctl_cand_onehot[slot_index*NS+:NS] = ctl_cand_slot[slot_index] ? sess_onehot :
          {NS{1'b0}};
    end
  endgenerate

  assign sess_onehot = {{(NS - 1) {1'b0}}, 1'b1} << ctl_cand_sess_q;
  assign ctl_ready   = ctl_cand_q && (ctl_cand_slot != {KINDS{1'b0}});

  // RETRANSMISSION AND HOST OFFERS
  // Their wire times come from a registered product, so an offer is ready from its second
  // cycle. The walker and the host FIFO drop their offer for a cycle after each go.
  reg  rtx_seen_q;
  reg  host_seen_q;
  wire host_ready;

  assign rtx_ready  = rtx_valid && rtx_seen_q;
  assign host_ready = host_valid && host_seen_q;

  // HEAD OF THE LAUNCH QUEUE
  wire                busy;
  wire                vrd_known;
  wire                tag_match;
  wire                known_send;
  wire                known_drop;
  wire                known_pairing;
  wire                head_intake_refused;
  wire                head_waits_launch;
  wire [  ROOM_W-1:0] len_room;
  wire [  ROOM_W-1:0] len_plain;
  wire                head_fits;
  wire                head_send_ok;
  wire                head_ready;
  reg                 head_res;
  reg  [OE_OUT_W-1:0] head_res_outcome;
  reg                 head_go;
  reg                 head_mac_wait;
  wire                head_blind;
  wire                mac_soon;
  wire                head_frame_ahead;

  assign busy = !ready_q || sched_go || sched_res;

  // The head's verdict is the FIFO head only while no speculative frame is open, otherwise
  // the one behind the open frames' verdicts. A verdict accepted in this cycle counts
  // already, so that a head released or stopped by it has its first beat from three cycles
  // after the verdict. Behind two open speculative frames none is shown, and the framer
  // takes no go then anyway.
  wire        view_valid;
  wire        view_send;
  wire [15:0] view_tag;
  wire        view_fifo_head;

  assign view_fifo_head = spec_open_none && vrd_valid;
  assign view_valid = view_fifo_head || (vrd_in_valid && !spec_open_two);
  assign view_send = view_fifo_head ? vrd_send : vrd_in_send;
  assign view_tag = view_fifo_head ? vrd_tag : vrd_in_tag;
  assign vrd_known = view_valid;

  assign tag_match = view_tag == lq_tag;
  assign known_send = lq_spec && vrd_known && view_send && tag_match;
  assign known_drop = lq_spec && vrd_known && !view_send && tag_match;
  assign known_pairing = lq_spec && vrd_known && !tag_match;
  assign head_intake_refused = lq_outcome != OE_OUT_SENT;
  assign head_waits_launch = lq_spec && !known_send && !lq_due && (lq_countdown != 8'd1);
  assign len_plain = {1'b0, lq_len};
  assign len_room = len_plain + head_bias;
  assign head_fits = (len_room <= room_wnd[ROOM_W*head_sess+:ROOM_W]) &&
      (len_room <= room_cap[ROOM_W*head_sess+:ROOM_W]) &&
      (len_plain <= room_mss[ROOM_W*head_sess+:ROOM_W]);
  // A stale head was queued before its session last went CLOSED.
  assign head_send_ok = ctl_send_ok[head_sess] && !lq_stale;
  assign head_ready = lq_valid && lq_complete && !busy;

  // A speculative head without its verdict is handed to the framer only when its first beat
  // follows three cycles later. Waiting in the framer's second slot, it could not be stopped
  // by a drop verdict that comes meanwhile.
  assign head_blind = lq_spec && !known_send;
  assign mac_soon = wire_left_q <= GO_TO_BEAT;

  // Resolutions without a frame wait for every open message frame, so that status records
  // and verdict takes stay in message order.
  always @(*) begin
    head_res         = 1'b0;
    head_res_outcome = OE_OUT_SENT;
    head_go          = 1'b0;
    head_mac_wait    = 1'b0;
    if (head_ready && frm_sts_room) begin
      if (head_intake_refused) begin
        head_res         = !msg_open_any;
        head_res_outcome = lq_outcome;
      end else if (known_drop) begin
        head_res         = !msg_open_any;
        head_res_outcome = OE_OUT_DROPPED;
      end else if (known_pairing) begin
        head_res         = !msg_open_any;
        head_res_outcome = OE_OUT_PAIRING;
      end else if (!head_waits_launch && !same_sess_open) begin
        if (!head_send_ok) begin
          head_res         = !msg_open_any;
          head_res_outcome = OE_OUT_CLOSED;
        end else if (!head_fits) begin
          head_res         = !msg_open_any;
          head_res_outcome = OE_OUT_WINDOW;
        end else begin
          head_mac_wait = head_blind && !mac_soon;
          head_go = frm_ready && csr_tx_en && !(lq_spec && spec_open_two) && !head_mac_wait;
        end
      end
    end
  end

  // WIRE-TIME GUARD
  // While the head waits for its launch cycle or its payload, another frame starts only if
  // the MAC is free again by the head's earliest first beat: the later of its launch cycle
  // and its payload at one beat per cycle. A head held by status backpressure has no such
  // cycle, and a head free to leave simply goes first.
  wire [WIRE_W-1:0] launch_rel;
  wire [WIRE_W-1:0] complete_rel;
  wire [WIRE_W-1:0] target_rel;
  wire              head_free;
  wire              guard_on;
  wire              ctl_fits;
  wire              rtx_fits;
  wire              host_fits;

  assign head_frame_ahead = lq_valid && !head_intake_refused && !known_drop && !known_pairing;
  assign launch_rel = (lq_spec && !known_send) ? {4'd0, lq_countdown} + 12'd2 : {WIRE_W{1'b0}};
  assign complete_rel = lq_complete ? GO_TO_BEAT : {5'd0, lq_remain} + GO_TO_BEAT;
  assign target_rel = (launch_rel > complete_rel) ? launch_rel : complete_rel;
  assign head_free = lq_complete && !head_waits_launch;
  assign guard_on = head_frame_ahead && frm_sts_room && !head_free;
  assign ctl_fits = !guard_on || (wire_sum(wire_start, ctl_wire) <= {1'b0, target_rel});
  assign rtx_fits = !guard_on || (wire_sum(wire_start, rtx_wire) <= {1'b0, target_rel});
  assign host_fits = !guard_on || (wire_sum(wire_start, host_wire) <= {1'b0, target_rel});

  // QUEUEING BEHIND THE WIRE
  // A frame handed over while the MAC is still busy waits in the framer and starts only when
  // the wire frees, after messages that arrive meanwhile. It may do so only if it ends on the
  // wire by the launch cycle of a speculative message whose first beat comes next cycle.
  // Otherwise it goes when the MAC is free for its first beat three cycles on.
  wire [WIRE_W-1:0] queue_limit;
  wire              ctl_soon;
  wire              rtx_soon;
  wire              host_soon;

  assign queue_limit = {4'd0, csr_spec_delay} + 12'd1;
  assign ctl_soon = mac_soon || (wire_sum(wire_left_q, ctl_wire) <= {1'b0, queue_limit});
  assign rtx_soon = mac_soon || (wire_sum(wire_left_q, rtx_wire) <= {1'b0, queue_limit});
  assign host_soon = mac_soon || (wire_sum(wire_left_q, host_wire) <= {1'b0, queue_limit});

  // CLASS READINESS
  wire ctl_ok;
  wire rtx_ok;
  wire host_ok;

  // With transmit disabled no frame starts, and queued messages still resolve. A message
  // whose first beat enters an empty queue is the head already, before its entry shows, so
  // other classes wait that one cycle rather than pass a guard they cannot see.
  wire others_ok;

  assign others_ok = !busy && frm_ready && csr_tx_en && (lq_valid || !txin_first) && !head_mac_wait;
  assign ctl_ok = others_ok && ctl_ready && ctl_fits && ctl_soon;
  assign rtx_ok = others_ok && rtx_ready && rtx_fits && rtx_soon;
  assign host_ok = others_ok && host_ready && host_fits && host_soon;

  // DUE FRAMES
  // A due frame goes before every frame of a higher class and holds back every other go
  // until it can start, because messages handed over back to back would otherwise keep the
  // wire busy for good. That includes a due frame too long for the head's guard, which then
  // waits for the head. The lowest due class goes first, since its frame is not of a higher
  // class for the others. A due frame whose offer is on its way holds the choice for the few
  // cycles it takes to show, and only then.
  wire ctl_starved;
  wire rtx_starved;
  wire host_starved;
  wire ctl_due_pend;
  wire rtx_due_pend;
  wire host_due_pend;

  assign ctl_starved   = ctl_ready && ctl_cand_due_q;
  assign rtx_starved   = rtx_ready && rtx_due;
  assign host_starved  = host_ready && host_due;

  // A due request whose candidate was dropped by ctl waits one cycle for the next pick.
  assign ctl_due_pend  = (ctl_due_now != {KINDS * NS{1'b0}}) && !(ctl_ready && ctl_cand_due_q);
  assign rtx_due_pend  = rtx_due_wait || (rtx_valid && rtx_due && !rtx_seen_q);
  assign host_due_pend = host_due_wait || (host_valid && host_due && !host_seen_q);

  // CHOICE
  localparam [2:0] PICK_NONE = 3'd0;
  localparam [2:0] PICK_RES = 3'd1;
  localparam [2:0] PICK_MSG = 3'd2;
  localparam [2:0] PICK_CTL = 3'd3;
  localparam [2:0] PICK_RTX = 3'd4;
  localparam [2:0] PICK_HOST = 3'd5;

  reg [2:0] pick;

  // A speculative head free to leave goes before any due frame, because its launch cycle is
  // exact and a due frame that fitted its guard has had its turn while it waited.
  always @(*) begin
    if (head_res) begin
      pick = PICK_RES;
    end else if (head_go && lq_spec) begin
      pick = PICK_MSG;
    end else if (host_starved) begin
      pick = host_ok ? PICK_HOST : PICK_NONE;
    end else if (host_due_pend) begin
      pick = PICK_NONE;
    end else if (rtx_starved) begin
      pick = rtx_ok ? PICK_RTX : PICK_NONE;
    end else if (rtx_due_pend) begin
      pick = PICK_NONE;
    end else if (ctl_starved) begin
      pick = ctl_ok ? PICK_CTL : PICK_NONE;
    end else if (ctl_due_pend) begin
      pick = PICK_NONE;
    end else if (head_go) begin
      pick = PICK_MSG;
    end else if (ctl_ok) begin
      pick = PICK_CTL;
    end else if (rtx_ok) begin
      pick = PICK_RTX;
    end else if (host_ok) begin
      pick = PICK_HOST;
    end else begin
      pick = PICK_NONE;
    end
  end

  // OUTPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SESS_AW+3:0] ctl_sess_wide;  // zero-extends a session to the 4-bit field
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctl_sess_wide = {4'd0, ctl_cand_sess_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_go          <= 1'b0;
      sched_res         <= 1'b0;
      sched_cls         <= OE_CLS_MSG;
      sched_sess        <= 4'd0;
      sched_kind        <= OE_CTL_ACK;
      sched_spec        <= 1'b0;
      sched_tag         <= 16'd0;
      sched_len         <= {OE_LEN_W{1'b0}};
      sched_desc        <= {DESC_AW{1'b0}};
      sched_start       <= {SBUF_AW{1'b0}};
      sched_sum         <= 16'd0;
      sched_seq         <= 32'd0;
      sched_res_outcome <= OE_OUT_SENT;
      go_wire_q         <= {WIRE_W{1'b0}};
    end else begin
      sched_go <= pick == PICK_MSG || pick == PICK_CTL || pick == PICK_RTX || pick == PICK_HOST;
      sched_res <= pick == PICK_RES;
      sched_res_outcome <= head_res_outcome;
      if (pick == PICK_RES || pick == PICK_MSG) begin
        sched_cls   <= OE_CLS_MSG;
        sched_sess  <= lq_sess;
        sched_kind  <= OE_CTL_ACK;
        sched_spec  <= lq_spec;
        sched_tag   <= lq_tag;
        sched_len   <= lq_len;
        sched_desc  <= lq_desc;
        sched_start <= lq_start;
        sched_sum   <= lq_sum;
        sched_seq   <= 32'd0;
      end else if (pick == PICK_CTL) begin
        sched_cls  <= OE_CLS_CTL;
        sched_sess <= ctl_sess_wide[3:0];
        sched_kind <= ctl_cand_kind_q;
        sched_spec <= 1'b0;
        sched_len  <= {OE_LEN_W{1'b0}};
        go_wire_q  <= ctl_wire;
      end else if (pick == PICK_RTX) begin
        sched_cls   <= OE_CLS_RTX;
        sched_sess  <= rtx_sess;
        sched_kind  <= OE_CTL_ACK;
        sched_spec  <= 1'b0;
        sched_len   <= rtx_len;
        sched_desc  <= rtx_desc;
        sched_start <= rtx_start;
        sched_sum   <= rtx_sum;
        sched_seq   <= rtx_seq;
        go_wire_q   <= rtx_wire;
      end else if (pick == PICK_HOST) begin
        sched_cls  <= OE_CLS_HOST;
        sched_sess <= 4'd0;
        sched_kind <= OE_CTL_ACK;
        sched_spec <= 1'b0;
        sched_len  <= {OE_LEN_W{1'b0}};
        go_wire_q  <= host_wire;
      end
    end
  end

  assign lq_pop = sched_res || msg_go;
  assign sched_ctl_sent = sched_go && sched_cls == OE_CLS_CTL;
  assign rtx_take = sched_go && sched_cls == OE_CLS_RTX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_seen_q  <= 1'b0;
      host_seen_q <= 1'b0;
    end else begin
      rtx_seen_q  <= rtx_valid && !rtx_take;
      host_seen_q <= host_valid && !(sched_go && sched_cls == OE_CLS_HOST);
    end
  end

  // A mask bit is set on the edge that raises the go, so the next pick already skips it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_mask_q <= {KINDS * NS{1'b0}};
    end else begin
      ctl_mask_q <= (ctl_mask_q & ctl_req_all) |
          ((pick == PICK_CTL) ? ctl_cand_onehot : {KINDS * NS{1'b0}});
    end
  end

endmodule
