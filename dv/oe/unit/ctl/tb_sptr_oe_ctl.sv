module tb_sptr_oe_ctl #(
    parameter int SESS_AW = 2,
    parameter int DESC_AW = 3,
    parameter int RBUF_AW = 7
);
  `include "sptr_oe_defs.vh"

  localparam int NS = 1 << SESS_AW;
  localparam int DESCS = 1 << DESC_AW;  // messages in flight per session at most
  localparam int ADDR_W = RBUF_AW + 4;
  localparam int SEG_GAP = 7;  // segment events of rx are at least this far apart
  localparam int FRAME_GAP = 7;  // the shortest frame has seven beats
  localparam int EVENT_GAP = 2;  // events of one session are driven at least this far apart
  localparam int QUIET = 10;  // idle cycles of a session before its view is compared
  localparam int SETTLE = QUIET + NS;  // a level input such as txin_busy is seen by then
  localparam int ACK_SLACK = 8;  // cycles allowed after an ACK deadline for the request
  localparam int SLACK = 10;  // pipeline cycles on either side of a timer window
  localparam int OWE_SHOWN = 4;  // a segment driven now owes its ACK to frames taken from here
  localparam int STUCK = 12;  // a served request falls within this many cycles
  localparam int FLIGHT_MAX = 20000;
  localparam int PRINT_LIMIT = 30;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cyc;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT PORTS
  logic [       15:0] csr_ack_delay;
  logic [       15:0] csr_rto_init;
  logic [       15:0] csr_prescale;
  logic [       15:0] csr_rto_min;
  logic [       15:0] csr_rto_max;
  logic [        3:0] csr_retry_max;
  logic [       15:0] csr_time_wait;
  logic [     NS-1:0] csr_send_en;
  logic [  32*NS-1:0] csr_iss;
  logic [  16*NS-1:0] csr_rcv_wnd;
  logic               cmd_valid;
  logic [        3:0] cmd_sess;
  logic [        1:0] cmd_code;
  logic               cmd_ready;
  logic               seg_valid;
  logic [        3:0] seg_sess;
  logic [        7:0] seg_flags;
  logic [       31:0] seg_seq;
  logic [       31:0] seg_ack;
  logic [       15:0] seg_wnd;
  logic [       10:0] seg_len;
  logic [       15:0] seg_mss;
  logic               seg_kept;
  logic [ ADDR_W-1:0] seg_data;
  logic [RBUF_AW-1:0] seg_end;
  logic               frm_sent;
  logic [        3:0] frm_sent_sess;
  logic [        1:0] frm_sent_cls;
  logic [        2:0] frm_sent_kind;
  logic [       31:0] frm_sent_ack;
  logic [       31:0] frm_sent_end;
  logic [  32*NS-1:0] frm_snd_nxt;
  logic               frm_ack_take;
  logic [        3:0] frm_ack_sess;
  logic [     NS-1:0] txin_busy;
  logic [     NS-1:0] sess_rst;
  logic [     NS-1:0] rtx_hold;
  logic               rtx_take;
  logic [        3:0] rtx_sess;
  logic               frm_rtx_done;
  logic [        3:0] frm_rtx_done_sess;
  logic               frm_cnt_rtx;
  logic [        3:0] frm_cnt_rtx_sess;
  logic               frm_rtx_perr;
  logic [        3:0] frm_rtx_perr_sess;
  logic               frm_fate_valid;
  logic               sched_go;
  logic [        1:0] sched_cls;
  logic [        2:0] sched_kind;
  logic [        3:0] sched_sess;
  logic [   4*NS-1:0] ctl_state;
  logic [     NS-1:0] ctl_data_ok;
  logic [     NS-1:0] ctl_send_ok;
  logic [     NS-1:0] ctl_not_closed;
  logic [     NS-1:0] ctl_closed_next;
  logic [  32*NS-1:0] ctl_snd_una;
  logic [  16*NS-1:0] ctl_snd_wnd;
  logic [  16*NS-1:0] ctl_peer_mss;
  logic [  32*NS-1:0] ctl_rcv_nxt;
  logic [     NS-1:0] ctl_req_ack;
  logic [     NS-1:0] ctl_req_syn;
  logic [     NS-1:0] ctl_req_fin;
  logic [     NS-1:0] ctl_req_rst;
  logic [     NS-1:0] ctl_req_probe;
  logic [     NS-1:0] ctl_rtx_req;  // first-step port, gone with the walker
  logic               ctl_rtx_valid;
  logic [        3:0] ctl_rtx_sess;
  logic [       31:0] ctl_rtx_limit;
  logic               ctl_rtx_one;
  logic               dlv_valid;
  logic [        3:0] dlv_sess;
  logic [ ADDR_W-1:0] dlv_from;
  logic [       10:0] dlv_len;
  logic [RBUF_AW-1:0] dlv_end;
  logic               ctl_ev_valid;
  logic [        3:0] ctl_ev_sess;
  logic [        3:0] ctl_ev_code;
  logic               ctl_cnt_drop_seg;

  sptr_oe_ctl #(
      .SESS_AW(SESS_AW),
      .RBUF_AW(RBUF_AW)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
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

  // BENCH STATE
  string test_name;
  int    run_events;
  int    fail_total;
  int    checks;
  int    events_driven;
  int    resets_done;
  bit    monitor_on;
  longint last_event;
  longint last_segment;
  longint last_frame;
  bit    ack_after_commit;
  int    sessions_used;  // the random tests drive sessions 0 to this less one
  bit    trace;

  `include "tb_sptr_oe_ctl_model.svh"

  always_comb begin
    for (int s = 0; s < NS; s++) frm_snd_nxt[32*s+:32] = snd_nxt[s];
  end

  // DRIVERS
  // Inputs change at the falling edge, so every pulse covers exactly one rising edge.
  task automatic idle_inputs();
    cmd_valid = 1'b0;
    cmd_sess = 4'd0;
    cmd_code = 2'd0;
    seg_valid = 1'b0;
    seg_sess = 4'd0;
    seg_flags = 8'd0;
    seg_seq = 32'd0;
    seg_ack = 32'd0;
    seg_wnd = 16'd0;
    seg_len = 11'd0;
    seg_mss = 16'd0;
    seg_kept = 1'b0;
    seg_data = '0;
    seg_end = '0;
    frm_sent = 1'b0;
    frm_sent_sess = 4'd0;
    frm_sent_cls = 2'd0;
    frm_sent_kind = 3'd0;
    frm_sent_ack = 32'd0;
    frm_sent_end = 32'd0;
    frm_ack_take = 1'b0;
    frm_ack_sess = 4'd0;
    sess_rst = '0;
    rtx_hold = '0;
    rtx_take = 1'b0;
    rtx_sess = 4'd0;
    frm_rtx_done = 1'b0;
    frm_rtx_done_sess = 4'd0;
    frm_cnt_rtx = 1'b0;
    frm_cnt_rtx_sess = 4'd0;
    frm_rtx_perr = 1'b0;
    frm_rtx_perr_sess = 4'd0;
    frm_fate_valid = 1'b0;
    sched_go = 1'b0;
    sched_cls = 2'd0;
    sched_kind = 3'd0;
    sched_sess = 4'd0;
  endtask

  // The monitor looks at each falling edge before the drivers act on it.
  longint monitor_stamp;

  task automatic step();
    @(negedge clk);
    wait (monitor_stamp == cyc);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) step();
  endtask

  // In the random runs an event is never driven into the window of an expiry of its session,
  // so that their order is known.
  bit guard_expiry;

  function automatic bit expiry_near(int s);
    return guard_expiry && t_run[s] && !t_late_told[s] && cyc + 2 * SLACK >= expiry_lo(s);
  endfunction

  function automatic bit frame_held(int s);
    if (cyc - last_frame < FRAME_GAP || cyc - last_ev[s] < EVENT_GAP) return 1'b1;
    return walk_due(s) || expiry_near(s);
  endfunction

  function automatic bit segment_held(int s);
    if (cyc - last_segment < SEG_GAP) return 1'b1;
    if (!ack_after_commit && cyc - last_ev[s] < EVENT_GAP) return 1'b1;
    return walk_due(s) || expiry_near(s);
  endfunction

  task automatic wait_clear(int s);
    while (expiry_near(s)) step();
  endtask

  task automatic wait_session(int s);
    while (cyc - last_ev[s] < EVENT_GAP) step();
    wait_clear(s);
  endtask

  // The view must show a driven event within its bound: a command taken at c by c + 8, a
  // segment by c + 5 (t + 8 at the ports, with seg_valid at t + 3), a commit by c + 8.
  localparam int COMMAND_SHOWN = 8;
  localparam int SEGMENT_SHOWN = 5;
  longint view_due[NS];
  longint drop_due[ $];

  task automatic mark_event(int s, int shown = 0);
    if (cyc - last_event == 1) hit(C_SPACING_1);
    if (cyc - last_ev[s] == EVENT_GAP) hit(C_SPACING_2);
    last_event  = cyc;
    last_ev[s]  = cyc;
    view_due[s] = (shown > 0) ? cyc + shown : 0;
    events_driven++;
  endtask

  // A command waits until the arbiter takes it, sampled at the rising edge.
  task automatic drive_command(int s, logic [1:0] code);
    wait_session(s);
    cmd_valid = 1'b1;
    cmd_sess  = 4'(s);
    cmd_code  = code;
    forever begin
      @(posedge clk);
      if (cmd_ready === 1'b1) break;
    end
    step();
    cmd_valid = 1'b0;
    mark_event(s, COMMAND_SHOWN - 1);
    if (trace) $display("%0d: command %0d session %0d", cyc, code, s);
    model_command(s, code);
  endtask

  task automatic drive_parity(int s);
    wait_session(s);
    sess_rst[s] = 1'b1;
    if (trace) $display("%0d: parity reset session %0d", cyc, s);
    model_parity(s);
    mark_event(s);
    // the pending reset issues when the arbiter lets it, so the session stays quiet meanwhile
    last_ev[s] = cyc + SLACK;
    step();
    sess_rst[s] = 1'b0;
  endtask

  task automatic set_busy(int s, bit busy);
    if (txin_busy[s] == busy) return;
    txin_busy[s] = busy;
    touch[s] = cyc;
    if (!busy && m_close_pend[s] && !m_fin[s] && !m_fin_sent[s]) fin_owed(s);
  endtask

  // The scheduler's go of a control frame, one cycle long. A pure ACK handed over holds the
  // session's ACK request until its commit, so the view does not ask for the request meanwhile.
  bit pure_out[NS];

  task automatic drive_go(int s, logic [1:0] cls, logic [2:0] kind);
    // one go a cycle
    while (sched_go) step();
    sched_go   = 1'b1;
    sched_cls  = cls;
    sched_kind = kind;
    sched_sess = 4'(s);
    if (cls == OE_CLS_CTL && kind == OE_CTL_ACK) pure_out[s] = 1'b1;
    if (trace) $display("%0d: go class %0d kind %0d session %0d", cyc, cls, kind, s);
  endtask

  // A commit moves snd_nxt, which a segment samples a cycle after it arrives, so a commit
  // follows any event of its session by two cycles.
  task automatic drive_frame(int s, logic [1:0] cls, logic [2:0] kind, int len, logic [31:0] ack);
    logic [31:0] end_seq;
    while (frame_held(s)) step();
    // The frame takes its ACK number in the cycle before its commit, the latest it can.
    frm_ack_take  = 1'b1;
    frm_ack_sess  = 4'(s);
    m_take_cyc[s] = cyc;
    step();
    frm_ack_take = 1'b0;
    // an expiry seen meanwhile may have closed the session or taken the window
    if (guard_expiry && cls == OE_CLS_MSG && (!open_data(
            m_state[s]
        ) || int'(m_una[s] + 32'(m_wnd[s]) - snd_nxt[s]) < len))
      return;
    if (cls == OE_CLS_CTL && kind == OE_CTL_ACK) begin
      // a pure ACK handed over is withdrawn only when its session has closed
      if (guard_expiry && ctl_not_closed[s] !== 1'b1) begin
        pure_out[s] = 1'b0;
        return;
      end
      pure_out[s] = 1'b0;
    end else if (guard_expiry && cls == OE_CLS_CTL && !dut_req(s, kind)) begin
      return;
    end
    model_frame(s, cls, kind, len, ack, end_seq);
    if (trace)
      $display(
          "%0d: frame class %0d kind %0d session %0d len %0d ack %0h end %0h snd_nxt %0h",
          cyc,
          cls,
          kind,
          s,
          len,
          ack,
          end_seq,
          snd_nxt[s]
      );
    frm_sent      = 1'b1;
    frm_sent_sess = 4'(s);
    frm_sent_cls  = cls;
    frm_sent_kind = (cls == OE_CLS_MSG) ? 3'($urandom) : kind;
    frm_sent_ack  = ack;
    frm_sent_end  = end_seq;
    mark_event(s, COMMAND_SHOWN);
    last_frame = cyc;
    step();
    frm_sent = 1'b0;
  endtask

  task automatic drive_segment(int s, logic [7:0] flags, logic [31:0] seq, logic [31:0] ack,
                               logic [15:0] wnd, int len, logic [15:0] mss);
    logic [ADDR_W-1:0] data;
    logic [RBUF_AW-1:0] last;
    bit take;
    logic [31:0] trim;
    int drop;
    dlv_t d;

    // A segment right after a commit of its session would be taken first, so the two are kept
    // two cycles apart unless that meeting is the case under test.
    while (segment_held(s)) step();
    data = ADDR_W'($urandom);
    last = RBUF_AW'($urandom);
    seg_valid = 1'b1;
    seg_sess = 4'(s);
    seg_flags = flags;
    seg_seq = seq;
    seg_ack = ack;
    seg_wnd = wnd;
    seg_len = 11'(len);
    seg_mss = mss;
    seg_kept = len != 0;
    seg_data = data;
    seg_end = last;
    mark_event(s, SEGMENT_SHOWN);
    last_segment = cyc;
    if (trace)
      $display(
          "%0d: segment session %0d flags %02h seq %0h ack %0h wnd %0d len %0d",
          cyc,
          s,
          flags,
          seq,
          ack,
          wnd,
          len
      );
    model_segment(s, flags, seq, ack, wnd, len, mss, take, trim, drop);
    if (drop != 0) begin
      drops_lo++;
      drops_hi++;
      drop_due.push_back(cyc + SEGMENT_SHOWN);
    end
    if (len != 0) begin
      d.discard = !take;
      d.from = data + ADDR_W'(trim);
      d.len = take ? len - int'(trim) : 0;
      d.last = last;
      dlv_exp.push_back(d);
    end
    step();
    seg_valid = 1'b0;
  endtask

  // PEER SEGMENTS
  function automatic logic [7:0] tcp_flags(bit ack, bit psh, bit fin, bit syn, bit rst);
    logic [7:0] f;
    f = 8'h0;
    f[OE_TCP_ACK] = ack;
    f[OE_TCP_PSH] = psh;
    f[OE_TCP_FIN] = fin;
    f[OE_TCP_SYN] = syn;
    f[OE_TCP_RST] = rst;
    return f;
  endfunction

  task automatic peer_ack(int s, logic [31:0] ack, logic [15:0] wnd);
    drive_segment(s, tcp_flags(1, 0, 0, 0, 0), m_rcv[s], ack, wnd, 0, 16'd0);
  endtask

  task automatic peer_data(int s, int len, logic [15:0] wnd);
    drive_segment(s, tcp_flags(1, 1, 0, 0, 0), m_rcv[s], m_una[s], wnd, len, 16'd0);
  endtask

  task automatic peer_fin(int s, logic [31:0] ack, int len);
    drive_segment(s, tcp_flags(1, len != 0, 1, 0, 0), m_rcv[s], ack, m_wnd[s], len, 16'd0);
  endtask

  task automatic peer_rst(int s, logic [31:0] seq, bit ackf, logic [31:0] ack);
    drive_segment(s, tcp_flags(ackf, 0, 0, 0, 1), seq, ack, 16'd0, 0, 16'd0);
  endtask

  task automatic peer_synack(int s, logic [15:0] wnd, logic [15:0] mss);
    drive_segment(s, tcp_flags(1, 0, 0, 1, 0), $urandom, m_una[s] + 32'd1, wnd, 0, mss);
  endtask

  // REQUESTS
  function automatic bit dut_req(int s, int kind);
    case (kind)
      OE_CTL_ACK: return ctl_req_ack[s] === 1'b1;
      OE_CTL_SYN: return ctl_req_syn[s] === 1'b1;
      OE_CTL_FIN: return ctl_req_fin[s] === 1'b1;
      OE_CTL_RST: return ctl_req_rst[s] === 1'b1;
      default: return ctl_req_probe[s] === 1'b1;
    endcase
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      OE_CTL_ACK: return "ACK";
      OE_CTL_SYN: return "SYN";
      OE_CTL_FIN: return "FIN";
      OE_CTL_RST: return "RST";
      default: return "probe";
    endcase
  endfunction

  // The scheduler's part: a raised request is served once by a control frame that carries the
  // current rcv_nxt, and masked until it falls.
  task automatic serve_now(int s, int kind);
    req_mask[s][kind]   = 1'b1;
    req_served[s][kind] = cyc + 64'd1_000_000;
    drive_go(s, OE_CLS_CTL, 3'(kind));
    drive_frame(s, OE_CLS_CTL, 3'(kind), 0, ctl_rcv_nxt[32*s+:32]);
    req_served[s][kind] = last_frame;
  endtask

  task automatic serve(int s, int kind, int limit = 400);
    int waited;
    waited = 0;
    while (!(dut_req(
        s, kind
    ) && !req_mask[s][kind]) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("session %0d: %0s request never raised", s, kind_name(kind)));
      return;
    end
    serve_now(s, kind);
  endtask

  // MONITORS
  bit     [NS-1:0] prev_syn;
  longint          hold_until                                [NS];
  int              hold_extra;  // cycles added to every walk
  longint          hold_fell                                 [NS];
  bit     [NS-1:0] prev_fin;
  bit     [NS-1:0] prev_rst;
  bit     [NS-1:0] prev_probe;
  longint          req_high_since                            [NS] [5];

  // WALKER AND FRAMER STAND-IN
  // A walk request lists the session's sent segments still unacknowledged (the oldest only
  // for a fast retransmit, else those starting below the limit) and replaces a waiting list.
  // Each is taken with rtx_take and reaches T with frm_rtx_done some cycles later, one pulse
  // of each kind per cycle. No take or T of a session falls within WALK_APART cycles of a
  // driven event of the session, so the order of the two is known.
  localparam int WALK_APART = 6;
  int walk_delay;  // cycles a walk waits before its first take
  segment_t walk_left[NS][$];
  longint walk_next[NS];
  longint leaving[NS][$];
  longint walk_last[NS];  // the session's last take or T

  task automatic walk_request(int s, bit one, logic [31:0] limit);
    walk_left[s].delete();
    foreach (sent_q[s][i]) begin
      if (seq_lt(
              m_una[s], sent_q[s][i].after
          ) && seq_lt(
              sent_q[s][i].first, limit
          ) && (!one || walk_left[s].size() == 0))
        walk_left[s].push_back(sent_q[s][i]);
    end
    if (walk_next[s] < cyc + 2) walk_next[s] = cyc + 2 + walk_delay + $urandom_range(0, NS);
    if (!rtx_hold[s] || hold_until[s] < cyc + 2)
      hold_until[s] = cyc + 1 + hold_extra + $urandom_range(1, 3);
    rtx_hold[s] = 1'b1;
  endtask

  function automatic bit walk_clear(int s);
    return cyc - last_ev[s] >= WALK_APART;
  endfunction

  // a driven event of the session waits for a take or T due within WALK_APART cycles
  function automatic bit walk_due(int s);
    if (cyc - walk_last[s] < WALK_APART) return 1'b1;
    if (walk_left[s].size() != 0 && walk_next[s] <= cyc + WALK_APART) return 1'b1;
    if (leaving[s].size() != 0 && leaving[s][0] <= cyc + WALK_APART) return 1'b1;
    return 1'b0;
  endfunction

  // The framer has two slots, so at most two retransmissions are between take and T, and
  // they reach T in take order. A retransmission reaches T sent unless the test sets the fate
  // of the next one of its session: sent with a bad word (PARITY), or withdrawn unsent. One that
  // is offered takes its ACK number in the cycle before its T, and like every frame it keeps
  // FRAME_GAP cycles from the frame before, so that its T meets no other commit.
  typedef enum int {
    RTX_SENT,
    RTX_PARITY,
    RTX_WITHDRAWN
  } rtx_fate_e;
  int rtx_order[$];
  rtx_fate_e rtx_fates[$];
  rtx_fate_e rtx_next_fate[NS];
  bit rtx_offered;  // the head retransmission took its ACK number last cycle
  logic [31:0] rtx_ack;
  longint rtx_taken_at;

  function automatic bit wire_free();
    return cyc - last_frame >= FRAME_GAP && frm_ack_take !== 1'b1 && frm_sent !== 1'b1;
  endfunction

  // The first beat of a retransmission takes the ACK number, as a frame of the framer does.
  task automatic rtx_first_beat(int s);
    frm_ack_take = 1'b1;
    frm_ack_sess = 4'(s);
    rtx_ack      = ctl_rcv_nxt[32*s+:32];
    rtx_taken_at = cyc;
    last_frame   = cyc;
    walk_last[s] = cyc;
  endtask

  // T of a retransmission. One that leaves sent shows its ACK number on frm_sent_ack and answers
  // an owed ACK like any commit.
  task automatic rtx_at_t(int s, rtx_fate_e fate, logic [31:0] ack, longint taken_at);
    frm_rtx_done = 1'b1;
    frm_rtx_done_sess = 4'(s);
    frm_cnt_rtx = fate == RTX_SENT;
    frm_cnt_rtx_sess = 4'(s);
    frm_rtx_perr = fate == RTX_PARITY;
    frm_rtx_perr_sess = 4'(s);
    if (fate != RTX_SENT && m_owed[s]) hit(C_RTX_UNSENT_OWED);
    if (fate == RTX_SENT) begin
      frm_sent_sess = 4'(s);
      frm_sent_cls  = OE_CLS_RTX;
      frm_sent_ack  = ack;
      model_rtx_sent(s, ack, taken_at);
    end
    rtx_open[s]--;
    walk_last[s] = cyc;
    last_frame = cyc;
    touch[s] = cyc;
    // Karn's rule: only a retransmission that was offered drops the measurement
    if (fate == RTX_WITHDRAWN) begin
      if (timing[s]) hit(C_KARN_KEPT);
    end else begin
      if (timing[s]) hit(C_KARN_DROP);
      timing[s] = 1'b0;
    end
    if (trace)
      $display(
          "%0d: retransmission of session %0d at T, fate %0s, ACK number %0h",
          cyc,
          s,
          fate.name(),
          ack
      );
  endtask

  task automatic walk_step();
    if (rtx_order.size() != 0) begin
      int s;
      s = rtx_order[0];
      if (rtx_offered) begin
        rtx_offered  = 1'b0;
        frm_ack_take = 1'b0;
        void'(rtx_order.pop_front());
        void'(leaving[s].pop_front());
        rtx_at_t(s, rtx_fates.pop_front(), rtx_ack, rtx_taken_at);
      end else if (cyc >= leaving[s][0] && walk_clear(s) && wire_free()) begin
        if (rtx_fates[0] == RTX_WITHDRAWN) begin
          void'(rtx_order.pop_front());
          void'(leaving[s].pop_front());
          rtx_at_t(s, rtx_fates.pop_front(), 32'd0, cyc);
        end else begin
          rtx_first_beat(s);
          rtx_offered = 1'b1;
        end
      end
    end
    for (int s = 0; s < NS; s++) begin
      if (m_state[s] == OE_ST_CLOSED) walk_left[s].delete();
      while (walk_left[s].size() != 0 && seq_le(
          walk_left[s][0].after, m_una[s]
      ))
      void'(walk_left[s].pop_front());
      if (!rtx_take && rtx_order.size() < 2 && walk_left[s].size() != 0 && cyc >= walk_next[s] &&
          walk_clear(
              s
          )) begin
        if (trace)
          $display(
              "%0d: retransmission of session %0d from %0h taken", cyc, s, walk_left[s][0].first
          );
        void'(walk_left[s].pop_front());
        rtx_take = 1'b1;
        rtx_sess = 4'(s);
        rtx_open[s]++;
        walk_last[s] = cyc;
        leaving[s].push_back(cyc + 8 + $urandom_range(0, 10));
        rtx_order.push_back(s);
        rtx_fates.push_back(rtx_next_fate[s]);
        rtx_next_fate[s] = RTX_SENT;
        walk_next[s] = cyc + 3 + $urandom_range(0, 5);
        hit(C_RTX_SENT);
      end
    end
  endtask

  function automatic bit expiry_event(int code);
    return code == OE_EV_RETRY_RESET || code == OE_EV_OPEN_FAILED || code == OE_EV_CLOSED;
  endfunction

  always @(negedge clk) begin
    rtx_take = 1'b0;
    frm_rtx_done = 1'b0;
    frm_cnt_rtx = 1'b0;
    frm_rtx_perr = 1'b0;
    frm_fate_valid = 1'b0;
    sched_go = 1'b0;
    if (monitor_on && rst_n) walk_step();
    if (monitor_on && rst_n) begin
      if (dlv_valid === 1'b1) begin
        checks++;
        if (dlv_exp.size() == 0) fail("delivery command with none expected");
        else begin
          dlv_t d;
          d = dlv_exp.pop_front();
          if (dlv_end != d.last || int'(dlv_len) != d.len || (!d.discard && dlv_from != d.from))
            fail($sformatf(
                 "delivery command sess %0d from %0h len %0d end %0h, expected from %0h len %0d end %0h",
                 dlv_sess,
                 dlv_from,
                 dlv_len,
                 dlv_end,
                 d.from,
                 d.len,
                 d.last
                 ));
        end
      end

      // retransmission walks
      if (ctl_rtx_valid === 1'b1) begin
        int s;
        s = int'(ctl_rtx_sess) % NS;
        checks++;
        walk_request(s, ctl_rtx_one, ctl_rtx_limit);
        if (ctl_rtx_one) begin
          if (m_fast_pend[s]) begin
            m_fast_pend[s] = 1'b0;
            hit(C_FAST_RTX);
          end else if (!m_dup_free[s]) begin
            fail($sformatf("session %0d: fast retransmit with no third duplicate ACK", s));
          end
        end else begin
          if (!m_rtx_pend[s] && !m_rtx_maybe[s]) apply_expiry(s, "ctl_rtx_valid");
          if (m_rtx_pend[s] || m_rtx_maybe[s]) begin
            if (ctl_rtx_limit != m_rtx_limit[s])
              fail($sformatf(
                   "session %0d: walk limit %0h, expected snd_nxt %0h",
                   s,
                   ctl_rtx_limit,
                   m_rtx_limit[s]
                   ));
            m_rtx_pend[s]  = 1'b0;
            m_rtx_maybe[s] = 1'b0;
          end else if (t_run[s]) begin
            fail($sformatf("session %0d: walk with nothing in flight", s));
          end
        end
      end

      // events
      if (ctl_ev_valid === 1'b1) begin
        int s;
        int code;
        s = int'(ctl_ev_sess) % NS;
        code = int'(ctl_ev_code);
        checks++;
        if (trace) $display("%0d: event %0d session %0d", cyc, code, s);
        if ((ev_exp[s].size() == 0 || ev_exp[s][0] != code) && expiry_event(code) && t_run[s]) begin
          catch_up_hidden(s);
          apply_expiry(s, "an event");
        end
        if (ev_exp[s].size() != 0 && ev_exp[s][0] == code) void'(ev_exp[s].pop_front());
        else if (ev_exp[s].size() == 0)
          fail($sformatf("session %0d: event %0d with none expected", s, code));
        else fail($sformatf("session %0d: event %0d, expected %0d", s, code, ev_exp[s][0]));
      end

      for (int s = 0; s < NS; s++) begin
        // an expiry shown by a request that rises with no driven cause
        if (ctl_req_syn[s] === 1'b1 && !prev_syn[s] && !m_syn[s] &&
            m_state[s] == OE_ST_SYN_SENT && t_run[s])
          apply_expiry(s, "the SYN request");
        if (ctl_req_probe[s] === 1'b1 && !prev_probe[s] && !m_probe[s] && t_run[s] && !in_flight(
                s
            )) begin
          if (!open_data(ctl_state[4*s+:4]))
            fail($sformatf("session %0d: probe requested in state %0d", s, ctl_state[4*s+:4]));
          apply_expiry(s, "the probe request");
        end
        if (ctl_req_fin[s] === 1'b1 && !prev_fin[s] && !m_fin[s] && t_run[s] && fin_unacked(s))
          apply_expiry(s, "the FIN request");
        if (ctl_req_rst[s] === 1'b1 && !prev_rst[s] && !m_rst[s] && t_run[s] && !t_wait[s] &&
            m_state[s] != OE_ST_SYN_SENT) begin
          catch_up_hidden(s);
          apply_expiry(s, "the RST request");
        end
        if (m_probe_free[s] && ctl_req_probe[s] !== 1'b1) m_probe_free[s] = 1'b0;
        if (rtx_hold[s] && cyc >= hold_until[s] && walk_left[s].size() == 0 &&
            leaving[s].size() == 0) begin
          rtx_hold[s] = 1'b0;
          // the FIN owed again is simply owed once the walk after its expiry is over
          m_fin_again[s] = 1'b0;
          hold_fell[s] = cyc;
        end
        if (ctl_req_fin[s] === 1'b1 && !prev_fin[s] && m_fin_again[s] && rtx_hold[s])
          fail($sformatf("session %0d: FIN requested again while the walk holds it", s));
        prev_syn[s]   = ctl_req_syn[s] === 1'b1;
        prev_probe[s] = ctl_req_probe[s] === 1'b1;
        prev_fin[s]   = ctl_req_fin[s] === 1'b1;
        prev_rst[s]   = ctl_req_rst[s] === 1'b1;

        if (view_due[s] != 0 && cyc == view_due[s] && !(t_run[s] && cyc + SLACK >= expiry_lo(s)))
          check_bounded(s);
        if (m_rtx_pend[s] && cyc > m_rtx_by[s]) begin
          fail($sformatf("session %0d: no retransmission walk after the expiry", s));
          m_rtx_pend[s] = 1'b0;
        end
        if (m_rtx_maybe[s] && cyc > m_rtx_by[s]) m_rtx_maybe[s] = 1'b0;
        if (m_fast_pend[s] && cyc > m_fast_by[s]) begin
          fail($sformatf("session %0d: no fast retransmit after the third duplicate ACK", s));
          m_fast_pend[s] = 1'b0;
        end
        if (t_run[s] && !t_late_told[s] && cyc > expiry_hi(s) && expiry_hidden(s)) begin
          apply_hidden_expiry(s);
        end else if (t_run[s] && !t_late_told[s] && cyc > expiry_hi(s)) begin
          fail($sformatf(
               "session %0d: no expiry seen by cycle %0d (state %0d, %0s, RTO %0.0f..%0.0f, started %0d)",
               s,
               expiry_hi(
                   s
               ),
               m_state[s],
               t_wait[s] ? "TIME_WAIT" : "retransmission",
               rto_lo[s],
               rto_hi[s],
               t_base_lo[s]
               ));
          t_late_told[s] = 1'b1;
        end

        // a served request must fall before it is served again
        for (int k = 0; k < 5; k++) begin
          if (!dut_req(s, k)) begin
            req_mask[s][k] = 1'b0;
            req_high_since[s][k] = cyc;
          end else if (req_mask[s][k] && cyc - req_served[s][k] == STUCK + 3) begin
            fail($sformatf(
                 "session %0d: %0s request stays up after its frame was sent", s, kind_name(k)));
          end
        end
      end

      // every drop pulses once, with its segment's view
      if (ctl_cnt_drop_seg === 1'b1) begin
        got_drops++;
        if (drop_due.size() == 0) fail("segment drop counted with none expected");
        else void'(drop_due.pop_front());
      end
      if (drop_due.size() != 0 && cyc > drop_due[0]) begin
        fail($sformatf("segment dropped by cycle %0d not counted", drop_due[0] - SEGMENT_SHOWN));
        void'(drop_due.pop_front());
      end
    end
    monitor_stamp = cyc;
  end

  // SESSION VIEW
  function automatic bit settled(int s);
    if (cyc - touch[s] < SETTLE || cyc - last_ev[s] < SETTLE) return 1'b0;
    if (t_run[s] && cyc + SLACK >= expiry_lo(s)) return 1'b0;
    if (m_rtx_pend[s] || m_fast_pend[s]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_bounded(int s);
    logic [3:0] state;
    checks++;
    state = ctl_state[4*s+:4];
    if (state != m_state[s] || ctl_snd_una[32*s+:32] != m_una[s] ||
        (m_state[s] != OE_ST_CLOSED && ctl_rcv_nxt[32*s+:32] != m_rcv[s]) ||
        (synced(
            m_state[s]
        ) && ctl_snd_wnd[16*s+:16] != m_wnd[s]) || ctl_data_ok[s] !== (open_data(
            m_state[s]
        ) && !m_close_pend[s] && csr_send_en[s]))
      fail($sformatf(
           "session %0d: the view does not show the last event by its bound (state %0d, expected %0d)",
           s,
           state,
           m_state[s]
           ));
    else hit(C_SHOWN_IN_TIME);
  endtask

  task automatic check_view(int s);
    logic [3:0] state;
    checks++;
    state = ctl_state[4*s+:4];
    if (state != m_state[s])
      fail($sformatf("session %0d: state %0d, expected %0d", s, state, m_state[s]));
    if (ctl_snd_una[32*s+:32] != m_una[s])
      fail($sformatf("session %0d: snd_una %0h, expected %0h", s, ctl_snd_una[32*s+:32], m_una[s]));
    if (m_state[s] != OE_ST_CLOSED && ctl_rcv_nxt[32*s+:32] != m_rcv[s])
      fail($sformatf("session %0d: rcv_nxt %0h, expected %0h", s, ctl_rcv_nxt[32*s+:32], m_rcv[s]));
    if (synced(m_state[s])) begin
      if (ctl_snd_wnd[16*s+:16] != m_wnd[s])
        fail($sformatf("session %0d: snd_wnd %0d, expected %0d", s, ctl_snd_wnd[16*s+:16], m_wnd[s]
             ));
      if (ctl_peer_mss[16*s+:16] != m_mss[s])
        fail($sformatf(
             "session %0d: peer MSS %0d, expected %0d", s, ctl_peer_mss[16*s+:16], m_mss[s]));
    end
    if (ctl_send_ok[s] !== open_data(state)) fail($sformatf("session %0d: send_ok differs", s));
    if (ctl_data_ok[s] !== (open_data(m_state[s]) && !m_close_pend[s] && csr_send_en[s]))
      fail($sformatf(
           "session %0d: data_ok %b, expected %b",
           s,
           ctl_data_ok[s],
           open_data(
               m_state[s]
           ) && !m_close_pend[s] && csr_send_en[s]
           ));
    if (ctl_not_closed[s] !== (state != OE_ST_CLOSED))
      fail($sformatf("session %0d: not-closed differs", s));
    if ((ctl_req_syn[s] === 1'b1) != m_syn[s])
      fail($sformatf("session %0d: SYN request %b, expected %b", s, ctl_req_syn[s], m_syn[s]));
    // the FIN sent again follows the fall of rtx_hold within a few cycles
    if ((ctl_req_fin[s] === 1'b1) != (m_fin[s] && !(m_fin_again[s] && rtx_hold[s])) &&
        !(m_fin[s] && cyc - hold_fell[s] < SLACK))
      fail($sformatf(
           "session %0d: FIN request %b, expected %b",
           s,
           ctl_req_fin[s],
           m_fin[s] && !(m_fin_again[s] && rtx_hold[s])
           ));
    if ((ctl_req_rst[s] === 1'b1) != m_rst[s])
      fail($sformatf("session %0d: RST request %b, expected %b", s, ctl_req_rst[s], m_rst[s]));
    if ((ctl_req_probe[s] === 1'b1) != m_probe[s] && !m_probe_free[s])
      fail($sformatf("session %0d: probe request %b, expected %b", s, ctl_req_probe[s], m_probe[s]
           ));
    if (!m_ack_free[s]) begin
      if (!m_owed[s] && ctl_req_ack[s] === 1'b1 && !req_mask[s][OE_CTL_ACK])
        fail($sformatf("session %0d: ACK requested with none owed", s));
      if (m_owed[s] && cyc < m_ack_at[s] && ctl_req_ack[s] === 1'b1 && !req_mask[s][OE_CTL_ACK])
        fail($sformatf("session %0d: ACK requested before its deadline", s));
      if (m_owed[s] && cyc >= m_ack_at[s] + ACK_SLACK && ctl_req_ack[s] !== 1'b1 && !pure_out[s])
        fail($sformatf("session %0d: ACK owed since cycle %0d not requested", s, m_ack_at[s]));
    end
  endtask

  task automatic settle(int s, int limit = 2000);
    int waited;
    waited = 0;
    while (!settled(
        s
    ) && waited < limit) begin
      step();
      waited++;
    end
    check_view(s);
  endtask

  task automatic check_settled();
    for (int s = 0; s < NS; s++) if (settled(s)) check_view(s);
  endtask

  // Waits for the next expiry of the session, which the monitor checks and applies.
  task automatic wait_expiry(int s);
    int seen;
    longint limit;
    seen  = expiries[s];
    limit = t_run[s] ? expiry_hi(s) + 4 * SLACK : cyc + 4 * SLACK;
    while (expiries[s] == seen && cyc < limit) step();
    if (expiries[s] == seen && !t_late_told[s])
      fail($sformatf("session %0d: expiry awaited in vain", s));
  endtask

  // Waits so long that an expiry would have been seen, with none running in the model.
  task automatic wait_no_expiry(int s, int ticks);
    int seen;
    seen = expiries[s];
    wait_cycles(ticks * tick() + NS + 2 * SLACK);
    if (expiries[s] != seen) fail($sformatf("session %0d: expiry with no timer running", s));
  endtask

  `include "tb_sptr_oe_ctl_tests.svh"

endmodule
