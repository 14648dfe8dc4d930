module tb_sptr_oe_ctl #(
    parameter int SESS_AW = 2,
    parameter int DESC_AW = 3,
    parameter int RBUF_AW = 7
);
  `include "sptr_oe_defs.vh"

  localparam int NS = 1 << SESS_AW;
  localparam int DESCS = 1 << DESC_AW;
  localparam int ADDR_W = RBUF_AW + 4;
  localparam int CNT_W = DESC_AW + 1;
  localparam int SEG_GAP = 7;  // segment events of rx are at least this far apart
  localparam int FRAME_GAP = 7;  // the shortest frame has seven beats
  localparam int EVENT_GAP = 2;  // events of one session are driven at least this far apart
  localparam int QUIET = 10;  // idle cycles before the session view is compared
  localparam int ACK_SLACK = 8;  // cycles allowed after an ACK deadline for the request
  localparam int FREE_WAIT = NS + 20;  // cycles a freeable descriptor may wait for the reclaimer
  localparam int FLIGHT_MAX = 20000;
  localparam int PRINT_LIMIT = 30;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // DUT PORTS
  logic [               15:0] csr_ack_delay;
  logic [               15:0] csr_rto_init;
  logic [             NS-1:0] csr_send_en;
  logic [          32*NS-1:0] csr_iss;
  logic                       cmd_valid;
  logic [                3:0] cmd_sess;
  logic [                1:0] cmd_code;
  logic                       cmd_ready;
  logic                       seg_valid;
  logic [                3:0] seg_sess;
  logic [                7:0] seg_flags;
  logic [               31:0] seg_seq;
  logic [               31:0] seg_ack;
  logic [               15:0] seg_wnd;
  logic [               10:0] seg_len;
  logic [               15:0] seg_mss;
  logic                       seg_kept;
  logic [         ADDR_W-1:0] seg_data;
  logic [        RBUF_AW-1:0] seg_end;
  logic                       frm_sent;
  logic [                3:0] frm_sent_sess;
  logic [                1:0] frm_sent_cls;
  logic [                2:0] frm_sent_kind;
  logic [               31:0] frm_sent_ack;
  logic [          32*NS-1:0] frm_snd_nxt;
  logic [       CNT_W*NS-1:0] frm_res_count;
  logic                       rcl_fate_rd;
  logic [SESS_AW+DESC_AW-1:0] rcl_fate_addr;
  logic [               42:0] fate_rd_data;
  logic [           4*NS-1:0] ctl_state;
  logic [             NS-1:0] ctl_data_ok;
  logic [             NS-1:0] ctl_send_ok;
  logic [             NS-1:0] ctl_not_closed;
  logic [          32*NS-1:0] ctl_snd_una;
  logic [          16*NS-1:0] ctl_snd_wnd;
  logic [          16*NS-1:0] ctl_peer_mss;
  logic [          32*NS-1:0] ctl_rcv_nxt;
  logic [             NS-1:0] ctl_req_ack;
  logic [             NS-1:0] ctl_req_syn;
  logic [             NS-1:0] ctl_req_fin;
  logic [             NS-1:0] ctl_req_rst;
  logic [             NS-1:0] ctl_req_probe;
  logic [             NS-1:0] ctl_rtx_req;
  logic                       rcl_free;
  logic [                3:0] rcl_free_sess;
  logic [                5:0] rcl_free_words;
  logic                       dlv_valid;
  logic [                3:0] dlv_sess;
  logic [         ADDR_W-1:0] dlv_from;
  logic [               10:0] dlv_len;
  logic [        RBUF_AW-1:0] dlv_end;
  logic                       ctl_ev_valid;
  logic [                3:0] ctl_ev_sess;
  logic [                3:0] ctl_ev_code;
  logic                       ctl_cnt_drop_seg;

  sptr_oe_ctl #(
      .SESS_AW(SESS_AW),
      .RBUF_AW(RBUF_AW)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_ack_delay   (csr_ack_delay),
      .csr_prescale    (16'hFFFF),             // until the bench drives the timers
      .csr_rto_init    (csr_rto_init),
      .csr_rto_min     (16'd200),              // until the bench drives the timers
      .csr_rto_max     (16'd60000),            // until the bench drives the timers
      .csr_retry_max   (4'd8),                 // until the bench drives the timers
      .csr_time_wait   (16'd1000),             // until the bench drives the timers
      .csr_send_en     (csr_send_en),
      .csr_iss         (csr_iss),
      .csr_rcv_wnd     ({NS{16'd0}}),          // until the bench drives it
      .cmd_valid       (cmd_valid),
      .cmd_sess        (cmd_sess),
      .cmd_code        (cmd_code),
      .cmd_ready       (cmd_ready),
      .sess_rst        ({NS{1'b0}}),           // until the bench drives it
      .txin_busy       ({NS{1'b0}}),           // until the bench drives it
      .rtx_hold        ({NS{1'b0}}),           // until the bench drives it
      .seg_valid       (seg_valid),
      .seg_sess        (seg_sess),
      .seg_flags       (seg_flags),
      .seg_seq         (seg_seq),
      .seg_ack         (seg_ack),
      .seg_wnd         (seg_wnd),
      .seg_len         (seg_len),
      .seg_mss         (seg_mss),
      .seg_kept        (seg_kept),
      .seg_data        (seg_data),
      .seg_end         (seg_end),
      .frm_sent        (frm_sent),
      .frm_sent_sess   (frm_sent_sess),
      .frm_sent_cls    (frm_sent_cls),
      .frm_sent_kind   (frm_sent_kind),
      .frm_sent_ack    (frm_sent_ack),
      .frm_sent_end    (32'd0),                // until the bench drives it
      .frm_snd_nxt     (frm_snd_nxt),
      .ctl_state       (ctl_state),
      .ctl_data_ok     (ctl_data_ok),
      .ctl_send_ok     (ctl_send_ok),
      .ctl_not_closed  (ctl_not_closed),
      .ctl_snd_una     (ctl_snd_una),
      .ctl_snd_wnd     (ctl_snd_wnd),
      .ctl_peer_mss    (ctl_peer_mss),
      .ctl_rcv_nxt     (ctl_rcv_nxt),
      .ctl_req_ack     (ctl_req_ack),
      .ctl_req_syn     (ctl_req_syn),
      .ctl_req_fin     (ctl_req_fin),
      .ctl_req_rst     (ctl_req_rst),
      .ctl_req_probe   (ctl_req_probe),
      .ctl_epoch       (),
      .ctl_rtx_valid   (),
      .ctl_rtx_sess    (),
      .ctl_rtx_limit   (),
      .ctl_rtx_one     (),
      .dlv_valid       (dlv_valid),
      .dlv_sess        (dlv_sess),
      .dlv_from        (dlv_from),
      .dlv_len         (dlv_len),
      .dlv_end         (dlv_end),
      .ctl_ev_valid    (ctl_ev_valid),
      .ctl_ev_sess     (ctl_ev_sess),
      .ctl_ev_code     (ctl_ev_code),
      .ctl_cnt_drop_seg(ctl_cnt_drop_seg)
  );

  // The walker and the intake are not in this bench: nothing holds the reclaimer, and the
  // word heads are not checked.
  sptr_oe_ctl_rcl #(
      .SESS_AW(SESS_AW),
      .DESC_AW(DESC_AW)
  ) rcl (
      .clk            (clk),
      .rst_n          (rst_n),
      .frm_res_count  (frm_res_count),
      .ctl_snd_una    (ctl_snd_una),
      .ctl_state      (ctl_state),
      .rtx_hold       ('0),
      .txin_word_tail ('0),
      .txin_ring_empty('0),
      .rcl_fate_rd    (rcl_fate_rd),
      .rcl_fate_addr  (rcl_fate_addr),
      .fate_rd_data   ({16'd0, fate_rd_data}),
      .fate_rd_perr   (1'b0),
      .rcl_head       (),
      .rcl_whead      (),
      .rcl_free       (rcl_free),
      .rcl_free_sess  (rcl_free_sess),
      .rcl_free_words (rcl_free_words),
      .rcl_perr_valid (),
      .rcl_perr_sess  (),
      .rcl_perr_addr  ()
  );

  // BENCH STATE
  string              test_name;
  int                 run_events;
  int                 sess;  // the session under test
  int unsigned        cyc;
  int unsigned        last_event;
  int unsigned        last_segment;
  int unsigned        last_frame;
  int                 fail_total;
  int                 checks;
  int                 events_driven;
  int                 resets_done;
  bit                 monitor_on;

  // FRAMER AND FATE RAM
  // The bench stands in for the framer: it owns snd_nxt, the fate entries and the resolved
  // count, and answers the fate read one cycle after its enable.
  logic        [31:0] snd_nxt                         [      NS];
  int                 res_count                       [      NS];
  logic        [42:0] fate_mem                        [NS*DESCS];

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      frm_snd_nxt[32*s+:32] = snd_nxt[s];
      frm_res_count[CNT_W*s+:CNT_W] = CNT_W'(res_count[s]);
    end
  end

  always @(posedge clk) begin
    if (rcl_fate_rd) fate_rd_data <= fate_mem[rcl_fate_addr];
  end

  // SESSION MODEL
  // Written from the rules of session control: state, send and receive sequence variables, the
  // owed ACK and its deadline, and the descriptor ring of the session.
  logic   [ 3:0] m_state;
  logic   [31:0] m_una;
  logic   [15:0] m_wnd;
  logic   [31:0] m_rcv;
  logic   [15:0] m_mss;
  bit            m_owed;
  longint        m_ack_at;
  bit            m_syn;
  bit            bad_synack_done;
  bit            ack_mask;
  bit            ack_inflight;
  logic   [31:0] ack_launched;
  int            ack_stuck;
  bit            ack_after_commit;
  bit            d_sent           [DESCS];
  logic   [31:0] d_seq            [DESCS];
  int            d_len            [DESCS];
  int            m_res;
  int            m_head;
  int            exp_drops;
  int            got_drops;
  int            free_wait;

  typedef struct {
    bit                      discard;
    logic [ADDR_W-1:0] from;
    int                      len;
    logic [RBUF_AW-1:0]      last;
  } dlv_t;
  dlv_t dlv_exp[$];
  int   ev_exp [$];

  // COVER POINTS
  typedef enum int {
    C_OPEN,
    C_OPEN_IGNORED,
    C_SYN_SENT,
    C_OPENED,
    C_SYNACK_BAD,
    C_DATA_IN_ORDER,
    C_DATA_TRIMMED,
    C_DATA_BEYOND,
    C_DATA_OLD,
    C_ACK_ADVANCE,
    C_ACK_SAME,
    C_ACK_OLD,
    C_ACK_BEYOND,
    C_NO_ACK_FLAG,
    C_EMPTY_OFF,
    C_SYN_CHALLENGE,
    C_COMMIT,
    C_COMMIT_CLEARS,
    C_STALE_ACK,
    C_PURE_ACK,
    C_DEAD,
    C_FREE_DEAD,
    C_FREE_ACKED,
    C_ACK_AFTER_COMMIT,
    C_SPACING_1,
    C_SPACING_2,
    C_RESET,
    C_COUNT
  } cover_e;
  int cover_hits[C_COUNT];

  function automatic bit seq_lt(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return d[31];
  endfunction

  function automatic bit seq_le(logic [31:0] a, logic [31:0] b);
    return a == b || seq_lt(a, b);
  endfunction

  function automatic bit freeable(int index);
    int slot;
    slot = index % DESCS;
    return !d_sent[slot] || seq_le(d_seq[slot] + 32'(d_len[slot]), m_una);
  endfunction

  task automatic fail(string what);
    fail_total++;
    if (fail_total <= PRINT_LIMIT) $error("cycle %0d: %0s", cyc, what);
  endtask

  // OWED ACK
  task automatic owe_now();
    if (!m_owed || m_ack_at > cyc) m_ack_at = cyc;
    m_owed = 1'b1;
  endtask

  task automatic owe_later();
    if (!m_owed) begin
      m_owed   = 1'b1;
      m_ack_at = cyc + csr_ack_delay;
    end
  endtask

  task automatic model_reset();
    m_state = OE_ST_CLOSED;
    m_una = 32'd0;
    m_wnd = 16'd0;
    m_rcv = 32'd0;
    m_mss = 16'd0;
    m_owed = 1'b0;
    m_ack_at = 0;
    m_syn = 1'b0;
    m_res = 0;
    m_head = 0;
    dlv_exp.delete();
    ev_exp.delete();
    free_wait = 0;
    ack_mask = 1'b0;
    ack_inflight = 1'b0;
    ack_stuck = 0;
    ack_after_commit = 1'b0;
    for (int s = 0; s < NS; s++) begin
      snd_nxt[s]   = 32'd0;
      res_count[s] = 0;
    end
  endtask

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
  endtask

  task automatic step();
    @(negedge clk);
    cyc++;
  endtask

  task automatic wait_gap(int gap);
    while (cyc - last_event < gap) step();
  endtask

  task automatic mark_event();
    if (cyc - last_event == 1) cover_hits[C_SPACING_1]++;
    if (cyc - last_event == EVENT_GAP) cover_hits[C_SPACING_2]++;
    last_event = cyc;
    events_driven++;
  endtask

  task automatic drive_command(logic [1:0] code);
    cmd_valid = 1'b1;
    cmd_sess  = 4'(sess);
    cmd_code  = code;
    while (!cmd_ready) step();
    // taken at the coming rising edge
    mark_event();
    if (code == OE_CMD_OPEN && m_state == OE_ST_CLOSED) begin
      cover_hits[C_OPEN]++;
      m_state = OE_ST_SYN_SENT;
      m_una = csr_iss[32*sess+:32];
      m_wnd = 16'd0;
      m_rcv = 32'd0;
      m_mss = OE_DEFAULT_MSS;
      m_owed = 1'b0;
      m_syn = 1'b1;
      bad_synack_done = 1'b0;
    end else begin
      cover_hits[C_OPEN_IGNORED]++;
    end
    step();
    cmd_valid = 1'b0;
  endtask

  // A commit moves snd_nxt, which a segment reads a cycle after it arrives, so a commit follows
  // any other event by two cycles.
  task automatic wait_frame_slot(bit commit);
    while (cyc - last_frame < FRAME_GAP || (commit && cyc - last_event < EVENT_GAP)) step();
  endtask

  task automatic drive_frame(logic [1:0] cls, logic [2:0] kind, logic [31:0] ack);
    wait_frame_slot(cls == OE_CLS_MSG || kind == OE_CTL_SYN);
    frm_sent      = 1'b1;
    frm_sent_sess = 4'(sess);
    frm_sent_cls  = cls;
    frm_sent_kind = kind;
    frm_sent_ack  = ack;
    mark_event();
    last_frame = cyc;
    if (cls == OE_CLS_CTL && kind == OE_CTL_SYN) begin
      m_syn = 1'b0;
      snd_nxt[sess] = m_una + 32'd1;
      cover_hits[C_SYN_SENT]++;
    end else if (m_owed && ack == m_rcv) begin
      m_owed = 1'b0;
      if (cls == OE_CLS_MSG) cover_hits[C_COMMIT_CLEARS]++;
      else cover_hits[C_PURE_ACK]++;
    end else if (m_owed) begin
      cover_hits[C_STALE_ACK]++;
    end
    step();
    frm_sent = 1'b0;
  endtask

  task automatic drive_segment(logic [7:0] flags, logic [31:0] seq, logic [31:0] ack,
                               logic [15:0] wnd, int len, logic [15:0] mss);
    logic [ADDR_W-1:0] data;
    logic [RBUF_AW-1:0] last;
    bit drop;
    bit take;
    logic [31:0] trim;
    logic [31:0] seq_end;
    dlv_t d;

    // A segment right after a commit of its session would be taken first, so the two are kept
    // two cycles apart; every other pair may be one cycle apart.
    while (cyc - last_segment < SEG_GAP || (!ack_after_commit && cyc - last_frame < EVENT_GAP))
      step();
    data = ADDR_W'($urandom);
    last = RBUF_AW'($urandom);
    seg_valid = 1'b1;
    seg_sess = 4'(sess);
    seg_flags = flags;
    seg_seq = seq;
    seg_ack = ack;
    seg_wnd = wnd;
    seg_len = 11'(len);
    seg_mss = mss;
    seg_kept = len != 0;
    seg_data = data;
    seg_end = last;
    mark_event();
    last_segment = cyc;

    // rules
    drop = 1'b0;
    take = 1'b0;
    trim = 32'd0;
    seq_end = seq + 32'(len);
    if (m_state == OE_ST_SYN_SENT) begin
      if (flags[OE_TCP_SYN] && flags[OE_TCP_ACK] && !flags[OE_TCP_RST] && ack == m_una + 32'd1)
      begin
        m_state = OE_ST_ESTABLISHED;
        m_rcv   = seq + 32'd1;
        m_una   = ack;
        m_wnd   = wnd;
        m_mss   = (mss == 16'd0) ? OE_DEFAULT_MSS : mss;
        m_syn   = 1'b0;
        owe_now();
        ev_exp.push_back(OE_EV_OPENED);
        cover_hits[C_OPENED]++;
      end else begin
        drop = 1'b1;
        cover_hits[C_SYNACK_BAD]++;
      end
    end else if (m_state == OE_ST_CLOSED) begin
      drop = 1'b1;
    end else if (flags[OE_TCP_SYN]) begin
      drop = 1'b1;
      owe_now();
      cover_hits[C_SYN_CHALLENGE]++;
    end else if (len == 0 && seq != m_rcv) begin
      drop = 1'b1;
      owe_now();
      cover_hits[C_EMPTY_OFF]++;
    end else if (len != 0 && seq_lt(m_rcv, seq)) begin
      drop = 1'b1;
      owe_now();
      cover_hits[C_DATA_BEYOND]++;
    end else if (len != 0 && seq_le(seq_end, m_rcv)) begin
      drop = 1'b1;
      owe_now();
      cover_hits[C_DATA_OLD]++;
    end else if (!flags[OE_TCP_ACK]) begin
      drop = 1'b1;
      cover_hits[C_NO_ACK_FLAG]++;
    end else if (seq_lt(snd_nxt[sess], ack)) begin
      drop = 1'b1;
      owe_now();
      cover_hits[C_ACK_BEYOND]++;
    end else begin
      if (seq_lt(m_una, ack)) begin
        m_una = ack;
        m_wnd = wnd;
        cover_hits[C_ACK_ADVANCE]++;
      end else if (ack == m_una) begin
        m_wnd = wnd;
        cover_hits[C_ACK_SAME]++;
      end else begin
        cover_hits[C_ACK_OLD]++;
      end
      if (len != 0) begin
        take = 1'b1;
        trim = m_rcv - seq;
        if (trim != 0) cover_hits[C_DATA_TRIMMED]++;
        else cover_hits[C_DATA_IN_ORDER]++;
        m_rcv = seq_end;
        owe_later();
      end
    end
    if (drop) exp_drops++;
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

  // FRAMER ACTIONS
  task automatic resolve(bit sent, int len, logic [31:0] ack_carried);
    int slot;
    if (sent) wait_frame_slot(1'b1);
    slot = m_res % DESCS;
    d_sent[slot] = sent;
    d_len[slot] = len;
    d_seq[slot] = snd_nxt[sess];
    fate_mem[sess*DESCS+slot] = {sent, 10'(len), snd_nxt[sess]};
    if (sent) snd_nxt[sess] = snd_nxt[sess] + 32'(len);
    m_res++;
    res_count[sess] = m_res;
    if (sent) begin
      cover_hits[C_COMMIT]++;
      // the kind field means nothing on a message frame
      drive_frame(OE_CLS_MSG, 3'($urandom), ack_carried);
    end else begin
      cover_hits[C_DEAD]++;
      mark_event();
      step();
    end
  endtask

  // MONITORS
  always @(negedge clk) begin
    if (monitor_on && rst_n) begin
      if (dlv_valid) begin
        checks++;
        if (dlv_exp.size() == 0) fail("delivery command with none expected");
        else begin
          dlv_t d;
          d = dlv_exp.pop_front();
          if (dlv_sess != 4'(sess) || dlv_end != d.last || int'(dlv_len) != d.len ||
              (!d.discard && dlv_from != d.from))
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
      if (ctl_ev_valid) begin
        checks++;
        if (ev_exp.size() == 0) fail($sformatf("event %0d with none expected", ctl_ev_code));
        else begin
          int code;
          code = ev_exp.pop_front();
          if (ctl_ev_sess != 4'(sess) || int'(ctl_ev_code) != code)
            fail($sformatf(
                 "event sess %0d code %0d, expected code %0d", ctl_ev_sess, ctl_ev_code, code));
        end
      end
      if (ctl_cnt_drop_seg) got_drops++;
      if (rcl_free) begin
        checks++;
        if (int'(rcl_free_sess) != sess) fail($sformatf("free of session %0d", rcl_free_sess));
        else if (m_head == m_res) fail("free with no resolved descriptor");
        else if (!freeable(m_head)) fail($sformatf("descriptor %0d freed too early", m_head));
        else begin
          int slot;
          slot = m_head % DESCS;
          if (int'(rcl_free_words) != (d_len[slot] + 15) / 16)
            fail($sformatf(
                 "free of %0d words, expected %0d", rcl_free_words, (d_len[slot] + 15) / 16));
          if (d_sent[slot]) cover_hits[C_FREE_ACKED]++;
          else cover_hits[C_FREE_DEAD]++;
          m_head++;
          free_wait = 0;
        end
      end
      // A served request must drop before it can be served again.
      if (!ctl_req_ack[sess]) ack_mask = 1'b0;
      if (ctl_req_ack[sess] && ack_mask && !ack_inflight) begin
        ack_stuck++;
        if (ack_stuck == FREE_WAIT) fail("ACK request stays up after its frame was sent");
      end else begin
        ack_stuck = 0;
      end
      if (m_head != m_res && freeable(m_head)) begin
        free_wait++;
        if (free_wait == FREE_WAIT) fail($sformatf("descriptor %0d never freed", m_head));
      end else begin
        free_wait = 0;
      end
    end
  end

  // SESSION VIEW
  task automatic check_view();
    logic [3:0] state;
    bit open_data;
    checks++;
    state = ctl_state[4*sess+:4];
    open_data = m_state == OE_ST_ESTABLISHED || m_state == OE_ST_CLOSE_WAIT;
    if (state != m_state) fail($sformatf("state %0d, expected %0d", state, m_state));
    if (ctl_snd_una[32*sess+:32] != m_una)
      fail($sformatf("snd_una %0h, expected %0h", ctl_snd_una[32*sess+:32], m_una));
    if (ctl_rcv_nxt[32*sess+:32] != m_rcv)
      fail($sformatf("rcv_nxt %0h, expected %0h", ctl_rcv_nxt[32*sess+:32], m_rcv));
    if (m_state != OE_ST_CLOSED && m_state != OE_ST_SYN_SENT) begin
      if (ctl_snd_wnd[16*sess+:16] != m_wnd)
        fail($sformatf("snd_wnd %0d, expected %0d", ctl_snd_wnd[16*sess+:16], m_wnd));
      if (ctl_peer_mss[16*sess+:16] != m_mss)
        fail($sformatf("peer MSS %0d, expected %0d", ctl_peer_mss[16*sess+:16], m_mss));
    end
    if (ctl_send_ok[sess] != open_data) fail("send_ok differs");
    if (ctl_data_ok[sess] != (open_data && csr_send_en[sess])) fail("data_ok differs");
    if (ctl_not_closed[sess] != (m_state != OE_ST_CLOSED)) fail("not-closed differs");
    if (ctl_req_syn[sess] != (m_syn && m_state == OE_ST_SYN_SENT)) fail("SYN request differs");
    if (!m_owed && ctl_req_ack[sess]) fail("ACK requested with none owed");
    if (m_owed && cyc < m_ack_at && ctl_req_ack[sess]) fail("ACK requested before its deadline");
    if (m_owed && cyc >= m_ack_at + ACK_SLACK && !ctl_req_ack[sess])
      fail($sformatf("ACK owed since cycle %0d not requested", m_ack_at));
    for (int s = 0; s < NS; s++) begin
      if (s != sess && (ctl_state[4*s+:4] != OE_ST_CLOSED || ctl_req_ack[s] || ctl_req_syn[s]))
        fail($sformatf("idle session %0d moved", s));
    end
    if (ctl_req_fin != '0 || ctl_req_rst != '0 || ctl_req_probe != '0 || ctl_rtx_req != '0)
      fail("a request that this build never raises");
  endtask

  task automatic quiet_check();
    wait_gap(QUIET);
    check_view();
  endtask

  // STIMULUS
  task automatic configure();
    case (test_name)
      "delay": csr_ack_delay = 16'(2 + $urandom_range(0, 60));
      "short": csr_ack_delay = 16'($urandom_range(0, 1));
      default: csr_ack_delay = 16'($urandom_range(0, 12));
    endcase
    csr_rto_init = 16'd1000;
    for (int s = 0; s < NS; s++) csr_iss[32*s+:32] = $urandom;
    // near the wrap of the sequence space in some runs
    if ($urandom_range(0, 1)) csr_iss[32*sess+:32] = 32'hFFFF_FFFF - 32'($urandom_range(0, 3000));
    csr_send_en = NS'($urandom);
  endtask

  function automatic logic [31:0] pick_ack();
    logic [31:0] flight;
    int r;
    flight = snd_nxt[sess] - m_una;
    r = $urandom_range(0, 99);
    if (r < 40 && flight != 0) return m_una + 32'($urandom_range(1, int'(flight)));
    if (r < 80) return m_una;
    if (r < 90) return m_una - 32'($urandom_range(1, 5000));
    return snd_nxt[sess] + 32'($urandom_range(1, 5000));
  endfunction

  task automatic peer_segment();
    int r;
    int len;
    logic [31:0] seq;
    logic [7:0] flags;
    r = $urandom_range(0, 99);
    len = (r < 30) ? 0 : $urandom_range(1, 1460);
    flags = 8'h0;
    flags[OE_TCP_ACK] = 1'b1;
    flags[OE_TCP_PSH] = len != 0;
    r = $urandom_range(0, 99);
    if (len == 0) seq = (r < 90) ? m_rcv : m_rcv + 32'($urandom_range(1, 3000)) - 32'd1500;
    else if (r < 55) seq = m_rcv;
    else if (r < 70) seq = m_rcv - 32'($urandom_range(1, len - 1 > 0 ? len - 1 : 1));
    else if (r < 85) seq = m_rcv + 32'($urandom_range(1, 3000));
    else seq = m_rcv - 32'(len) - 32'($urandom_range(0, 3000));
    r = $urandom_range(0, 99);
    if (r < 3) flags[OE_TCP_ACK] = 1'b0;
    else if (r < 6) flags[OE_TCP_SYN] = 1'b1;
    drive_segment(flags, seq, pick_ack(), ($urandom_range(0, 9) == 0) ? 16'd0 : 16'($urandom), len,
                  16'd0);
  endtask

  task automatic one_event();
    int r;
    r = $urandom_range(0, 99);
    case (m_state)
      OE_ST_CLOSED: drive_command(OE_CMD_OPEN);
      OE_ST_SYN_SENT: begin
        if (m_syn) begin
          if (r < 70) drive_frame(OE_CLS_CTL, OE_CTL_SYN, 32'd0);
          else drive_command(OE_CMD_OPEN);
        end else if (r < 60) begin
          logic [ 7:0] flags;
          logic [31:0] ack;
          flags = 8'h0;
          flags[OE_TCP_SYN] = 1'b1;
          flags[OE_TCP_ACK] = 1'b1;
          ack = m_una + 32'd1;
          // every open sees one SYN-ACK that is not acceptable first
          if (!bad_synack_done) begin
            bad_synack_done = 1'b1;
            if (r < 30) ack = ack + 32'($urandom_range(1, 100));
            else flags[OE_TCP_SYN] = 1'b0;
          end
          drive_segment(flags, $urandom, ack, 16'($urandom), 0, ($urandom_range(0, 2
                        ) == 0) ? 16'd0 : 16'($urandom_range(64, 9000)));
        end else begin
          drive_command(OE_CMD_OPEN);
        end
      end
      default: begin
        if (r < 45) begin
          peer_segment();
        end else if (r < 65) begin
          int len;
          len = $urandom_range(1, OE_MSG_MAX);
          if (m_res - m_head < DESCS && int'(snd_nxt[sess] - m_una) + len < FLIGHT_MAX)
            resolve(1'b1, len, ($urandom_range(0, 4) == 0) ? m_rcv - 32'd1 : m_rcv);
          else drive_frame(OE_CLS_CTL, OE_CTL_ACK, m_rcv);
        end else if (r < 72) begin
          if (m_res - m_head < DESCS) resolve(1'b0, $urandom_range(1, OE_MSG_MAX), m_rcv);
        end else if (r < 90) begin
          // a scheduler serves a request once and the framer reports the ACK number it carried
          if (ack_inflight) begin
            ack_inflight = 1'b0;
            drive_frame(OE_CLS_CTL, OE_CTL_ACK, ack_launched);
          end else if (ctl_req_ack[sess] && !ack_mask) begin
            ack_mask = 1'b1;
            ack_inflight = 1'b1;
            ack_launched = ctl_rcv_nxt[32*sess+:32];
          end else if (r < 75) begin
            drive_frame(OE_CLS_CTL, OE_CTL_ACK, m_rcv);
          end
        end else if (r < 93) begin
          drive_command(OE_CMD_OPEN);
        end else if (r < 96 && m_res - m_head < DESCS) begin
          // The peer's pure ACK arrives one to four cycles after a commit of the session, the
          // case where a segment meets an event issued just before it. Its ACK number stays
          // within what was sent before the commit and its effect is independent of the order.
          logic [7:0] flags;
          logic [31:0] ack;
          int unsigned gap;
          while (cyc - last_segment < SEG_GAP + 4) step();
          ack = snd_nxt[sess];
          gap = $urandom_range(1, 4);
          resolve(1'b1, $urandom_range(1, OE_MSG_MAX), m_rcv);
          while (cyc - last_frame < gap) step();
          flags = 8'h0;
          flags[OE_TCP_ACK] = 1'b1;
          ack_after_commit = 1'b1;
          drive_segment(flags, m_rcv, ack, 16'($urandom), 0, 16'd0);
          ack_after_commit = 1'b0;
          cover_hits[C_ACK_AFTER_COMMIT]++;
        end else begin
          // the peer acknowledges everything sent
          logic [7:0] flags;
          flags = 8'h0;
          flags[OE_TCP_ACK] = 1'b1;
          drive_segment(flags, m_rcv, snd_nxt[sess], 16'hFFFF, 0, 16'd0);
        end
      end
    endcase
  endtask

  task automatic reset_dut(int cycles);
    // A segment still in the pipeline when reset falls takes its command, event and drop with it.
    if (exp_drops - got_drops > 1 || got_drops > exp_drops || dlv_exp.size() > 1 ||
        ev_exp.size() > 1)
      fail($sformatf(
           "before reset: %0d drops of %0d, %0d commands and %0d events missing",
           got_drops,
           exp_drops,
           dlv_exp.size(),
           ev_exp.size()
           ));
    exp_drops = 0;
    got_drops = 0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) step();
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic run();
    int next_reset;
    next_reset = (test_name == "reset") ? $urandom_range(50, 150) : -1;
    for (int n = 0; n < run_events; n++) begin
      if (n == next_reset) begin
        // reset in mid-traffic, then a command in the first cycle after it
        reset_dut($urandom_range(1, 4));
        resets_done++;
        cover_hits[C_RESET]++;
        check_view();
        next_reset   = n + $urandom_range(50, 150);
        last_event   = cyc - EVENT_GAP;
        last_segment = cyc - SEG_GAP;
        last_frame   = cyc - FRAME_GAP;
        drive_command(OE_CMD_OPEN);
        continue;
      end
      if ($urandom_range(0, 3) == 0) wait_gap(1);
      else wait_gap(EVENT_GAP + (($urandom_range(0, 2) == 0) ? $urandom_range(0, 4) : 0));
      one_event();
      if ($urandom_range(0, 5) == 0) quiet_check();
    end
  endtask

  task automatic drain();
    wait_gap(QUIET);
    repeat (FREE_WAIT * DESCS + 20) step();
    check_view();
    if (dlv_exp.size() != 0) fail($sformatf("%0d delivery commands missing", dlv_exp.size()));
    if (ev_exp.size() != 0) fail($sformatf("%0d events missing", ev_exp.size()));
    if (exp_drops != got_drops)
      fail($sformatf("%0d segment drops counted, expected %0d", got_drops, exp_drops));
    while (m_head != m_res && freeable(
        m_head
    )) begin
      fail($sformatf("descriptor %0d left unfreed", m_head));
      m_head++;
    end
  endtask

  initial begin
    fail_total = 0;
    checks = 0;
    events_driven = 0;
    resets_done = 0;
    monitor_on = 1'b0;
    cyc = 0;
    exp_drops = 0;
    got_drops = 0;
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    run_events = 2000;
    void'($value$plusargs("events=%d", run_events));
    sess = $urandom_range(0, NS - 1);
    configure();
    for (int i = 0; i < NS * DESCS; i++) fate_mem[i] = '0;
    $display("test %0s, %0d sessions, %0d descriptors, session %0d, ACK_DELAY %0d", test_name, NS,
             DESCS, sess, csr_ack_delay);

    // reset is asserted by an edge so that it acts whatever the start state
    #1 rst_n = 1'b1;
    #1 rst_n = 1'b0;
    monitor_on = 1'b1;
    reset_dut(4);
    last_event   = 0;
    last_segment = 0;
    last_frame   = 0;
    repeat (SEG_GAP) step();
    run();
    drain();

    $display("sptr_oe_ctl: %0d events driven, %0d checks, %0d drops, %0d resets", events_driven,
             checks, got_drops, resets_done);
    for (int c = 0; c < C_COUNT; c++) begin
      cover_e point;
      point = cover_e'(c);
      $display("  cover %0s: %0d", point.name(), cover_hits[c]);
      if (cover_hits[c] == 0 && (point != C_RESET || test_name == "reset") &&
          !(point == C_OPEN_IGNORED && run_events < 50)) begin
        $error("cover point never hit: %0s", point.name());
        fail_total++;
      end
    end
    if (fail_total == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", fail_total);
    $finish;
  end

  // Watchdog in cycles
  initial begin
    #10;
    repeat (run_events * 40 + 20_000) @(posedge clk);
    $error("watchdog: the bench did not finish in time");
    $display("TEST FAILED by the watchdog");
    $finish;
  end

endmodule
