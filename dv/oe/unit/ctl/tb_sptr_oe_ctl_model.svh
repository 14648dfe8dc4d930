// SESSION MODEL
// Every session's variables as the rules of session control give them. Driven events are
// applied when they are driven, timer expiries when the ports first show them.
logic [3:0] m_state[NS];
logic [31:0] m_una[NS];
logic [15:0] m_wnd[NS];
logic [31:0] m_rcv[NS];
logic [15:0] m_mss[NS];
logic [31:0] m_iss[NS];
bit m_owed[NS];
longint m_ack_at[NS];
longint m_owe_cyc[NS];  // the last segment that owed an ACK was driven in this cycle
longint m_take_cyc[NS];  // the frame being committed took its ACK number in this cycle
bit m_ack_free[NS];  // closed: an ACK request is not judged
bit m_syn[NS];
bit m_fin[NS];
bit m_fin_again[NS];  // owed again by an expiry: held while the walk runs
bit m_rst[NS];
bit m_probe[NS];
bit m_probe_free[NS];  // a probe owed when the window opened may be dropped
bit m_close_pend[NS];
bit m_fin_sent[NS];
logic [31:0] m_fin_seq[NS];
int m_dup[NS];
bit m_dup_free[NS];  // a payload came between duplicates: no fast resend owed
int m_count[NS];
bit m_fast_pend[NS];
longint m_fast_by[NS];
bit m_rtx_pend[NS];
bit m_rtx_maybe[NS];  // only the FIN in flight: a walk may start or not
longint m_rtx_by[NS];
logic [31:0] m_rtx_limit[NS];
bit bad_synack_done[NS];

// RETRANSMISSION TIMER
// The timer is held as a window of cycles in which its expiry may be seen, and RTO as an
// interval of ticks, because the tick phase and the rounding of SRTT are left open.
bit t_run[NS];
bit t_wait[NS];  // TIME_WAIT rather than retransmission
longint t_base_lo[NS];
longint t_base_hi[NS];
bit t_late_told[NS];
real rto_lo[NS];
real rto_hi[NS];
bit has_sample[NS];
real srtt_lo[NS];
real srtt_hi[NS];
real var_lo[NS];
real var_hi[NS];
bit timing[NS];
int rtx_open[NS];  // retransmissions of the session between their go and T

// Message segments committed and not yet acknowledged, for the walker stand-in
typedef struct {
  logic [31:0] first;
  logic [31:0] after;
} segment_t;
segment_t sent_q[NS][$];
logic [31:0] time_end[NS];
longint time_at[NS];

// DRIVING AND OBSERVATION TIMES
longint last_ev[NS];
longint touch[NS];
longint last_expiry[NS];
int expiries[NS];
int ev_exp[NS][$];

// FRAMER STAND-IN
// The bench owns snd_nxt, which the framer would advance at commits.
logic [31:0] snd_nxt[NS];
bit req_mask[NS][5];
longint req_served[NS][5];

typedef struct {
  bit                      discard;
  logic [ADDR_W-1:0] from;
  int                      len;
  logic [RBUF_AW-1:0]      last;
} dlv_t;
dlv_t dlv_exp[$];
int drops_lo;
int drops_hi;
int got_drops;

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
  C_ACK_AFTER_COMMIT,
  C_SPACING_1,
  C_SPACING_2,
  C_RESET,
  // second step
  C_RST_CLOSE,
  C_RST_CHALLENGE,
  C_RST_OUTSIDE,
  C_RST_CLOSED,
  C_RST_SYN_SENT,
  C_RST_SYN_SENT_BAD,
  C_PEER_FIN,
  C_FIN_AGAIN,
  C_LATE_PAYLOAD,
  C_CLOSE_EST,
  C_CLOSE_BUSY,
  C_CLOSE_CW,
  C_CLOSE_SYN_SENT,
  C_CLOSE_IGNORED,
  C_FIN_SENT,
  C_FW2,
  C_CLOSING,
  C_TW_FROM_FW1,
  C_TW_FROM_FW2,
  C_TW_FROM_CLOSING,
  C_LAST_ACK_CLOSED,
  C_TW_EXPIRY,
  C_ABORT,
  C_ABORT_SYN_SENT,
  C_PARITY_RESET,
  C_RST_SENT,
  C_RST_CLEARED_BY_OPEN,
  C_RTO_EXPIRY,
  C_RTO_BACKOFF_MAX,
  C_RETRY_RESET,
  C_COUNT_CLEARED,
  C_RTT_SAMPLE,
  C_KARN_DROP,
  C_KARN_KEPT,
  C_FAST_RTX,
  C_SYN_EXPIRY,
  C_OPEN_FAILED,
  C_PROBE,
  C_PROBE_ANSWERED,
  C_PROBE_STOPPED,
  C_PROBE_RESET,
  C_FIN_EXPIRY,
  C_SHOWN_IN_TIME,
  C_FIN_RACE,
  C_RTX_SENT,
  C_SAMPLE_AFTER_EXPIRY,
  C_RTX_CLEARS,
  C_RTX_UNSENT_OWED,
  C_TAKE_AT_RISE,
  C_TAKE_UNDER_REQ,
  C_SYNACK_EARLY,
  C_RST_EARLY,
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

function automatic bit synced(logic [3:0] st);
  return st != OE_ST_CLOSED && st != OE_ST_SYN_SENT;
endfunction

function automatic bit open_data(logic [3:0] st);
  return st == OE_ST_ESTABLISHED || st == OE_ST_CLOSE_WAIT;
endfunction

function automatic int tick();
  return int'(csr_prescale) + 1;
endfunction

function automatic int retry_limit();
  return (csr_retry_max == 4'd0) ? 1 : int'(csr_retry_max);
endfunction

// data or the FIN in flight
function automatic bit in_flight(int s);
  return m_una[s] != snd_nxt[s];
endfunction

function automatic bit data_in_flight(int s);
  if (m_fin_sent[s] && seq_le(m_una[s], m_fin_seq[s])) return m_una[s] != m_fin_seq[s];
  return in_flight(s);
endfunction

function automatic bit fin_unacked(int s);
  return m_fin_sent[s] && seq_le(m_una[s], m_fin_seq[s]);
endfunction

task automatic fail(string what);
  fail_total++;
  if (fail_total <= PRINT_LIMIT) $error("cycle %0d: %0s", cyc, what);
endtask

task automatic hit(cover_e point);
  cover_hits[point]++;
endtask

// OWED ACK
task automatic owe_now(int s);
  m_owe_cyc[s] = cyc;
  if (!m_owed[s] || m_ack_at[s] > cyc) m_ack_at[s] = cyc;
  m_owed[s] = 1'b1;
endtask

task automatic owe_later(int s);
  m_owe_cyc[s] = cyc;
  if (!m_owed[s]) begin
    m_owed[s]   = 1'b1;
    m_ack_at[s] = cyc + csr_ack_delay;
  end
endtask

// TIMER WINDOW
function automatic longint expiry_lo(int s);
  int ticks;
  ticks = t_wait[s] ? int'(csr_time_wait) : int'($floor(rto_lo[s]));
  return t_base_lo[s] + longint'(ticks - 1) * tick();
endfunction

function automatic longint expiry_hi(int s);
  int ticks;
  ticks = t_wait[s] ? int'(csr_time_wait) : int'($ceil(rto_hi[s]));
  return t_base_hi[s] + longint'(ticks + 1) * tick() + NS + SLACK;
endfunction

task automatic timer_start(int s);
  t_run[s] = 1'b1;
  t_wait[s] = 1'b0;
  t_base_lo[s] = cyc;
  t_base_hi[s] = cyc + SLACK;
  t_late_told[s] = 1'b0;
endtask

// A commit starts the timer only when it is not running, a probe timer included.
task automatic timer_on_commit(int s);
  if (!t_run[s]) timer_start(s);
endtask

task automatic timer_stop(int s);
  t_run[s]  = 1'b0;
  t_wait[s] = 1'b0;
endtask

task automatic time_wait_start(int s);
  timer_start(s);
  t_wait[s] = 1'b1;
endtask

task automatic rto_clamp(int s);
  if (rto_lo[s] < real'(csr_rto_min)) rto_lo[s] = real'(csr_rto_min);
  if (rto_hi[s] < real'(csr_rto_min)) rto_hi[s] = real'(csr_rto_min);
  if (rto_lo[s] > real'(csr_rto_max)) rto_lo[s] = real'(csr_rto_max);
  if (rto_hi[s] > real'(csr_rto_max)) rto_hi[s] = real'(csr_rto_max);
endtask

// RFC 6298 on intervals, with the sample known to within the tick and the pipeline. The
// specification keeps SRTT and RTTVAR in whole ticks with every division rounded down, so
// the interval bounds are the integers those roundings can give.
task automatic rtt_sample(int s);
  longint delta;
  real r_lo, r_hi, d_lo, d_hi;
  delta = cyc - time_at[s];
  r_lo  = (delta > SLACK) ? real'((delta - SLACK) / tick()) : 0.0;
  r_hi  = real'((delta + SLACK) / tick() + 1);
  if (!has_sample[s]) begin
    srtt_lo[s] = r_lo;
    srtt_hi[s] = r_hi;
    var_lo[s]  = $floor(r_lo / 2.0);
    var_hi[s]  = $floor(r_hi / 2.0);
  end else begin
    d_lo = r_lo - srtt_hi[s];
    if (srtt_lo[s] - r_hi > d_lo) d_lo = srtt_lo[s] - r_hi;
    if (d_lo < 0.0) d_lo = 0.0;
    d_hi = srtt_hi[s] - r_lo;
    if (r_hi - srtt_lo[s] > d_hi) d_hi = r_hi - srtt_lo[s];
    var_lo[s]  = $floor((3.0 * var_lo[s] + d_lo) / 4.0);
    var_hi[s]  = $floor((3.0 * var_hi[s] + d_hi) / 4.0);
    srtt_lo[s] = $floor((7.0 * srtt_lo[s] + r_lo) / 8.0);
    srtt_hi[s] = $floor((7.0 * srtt_hi[s] + r_hi) / 8.0);
  end
  has_sample[s] = 1'b1;
  rto_lo[s] = srtt_lo[s] + ((4.0 * var_lo[s] > 1.0) ? 4.0 * var_lo[s] : 1.0);
  rto_hi[s] = srtt_hi[s] + ((4.0 * var_hi[s] > 1.0) ? 4.0 * var_hi[s] : 1.0);
  rto_clamp(s);
  timing[s] = 1'b0;
  hit(C_RTT_SAMPLE);
endtask

task automatic rto_double(int s);
  rto_lo[s] = rto_lo[s] * 2.0;
  rto_hi[s] = rto_hi[s] * 2.0;
  if (rto_lo[s] > real'(csr_rto_max)) rto_lo[s] = real'(csr_rto_max);
  if (rto_hi[s] > real'(csr_rto_max)) rto_hi[s] = real'(csr_rto_max);
  if (rto_hi[s] == real'(csr_rto_max)) hit(C_RTO_BACKOFF_MAX);
endtask

// The probe timer runs in ESTABLISHED and CLOSE_WAIT while the peer's window is zero and
// nothing is in flight. A segment that keeps it running does not restart it.
task automatic probe_check(int s);
  if (open_data(m_state[s]) && !in_flight(s) && m_wnd[s] == 16'd0) begin
    if (!t_run[s]) timer_start(s);
  end else if (t_run[s] && !t_wait[s] && !in_flight(s) && synced(m_state[s])) begin
    if (m_wnd[s] != 16'd0) hit(C_PROBE_STOPPED);
    timer_stop(s);
    if (m_probe[s]) begin
      m_probe[s] = 1'b0;
      m_probe_free[s] = 1'b1;
    end
  end
endtask

task automatic go_closed(int s);
  m_state[s] = OE_ST_CLOSED;
  m_syn[s] = 1'b0;
  m_fin[s] = 1'b0;
  m_fin_again[s] = 1'b0;
  m_probe[s] = 1'b0;
  m_probe_free[s] = 1'b0;
  m_close_pend[s] = 1'b0;
  m_owed[s] = 1'b0;
  m_ack_free[s] = 1'b1;
  m_fast_pend[s] = 1'b0;
  m_rtx_pend[s] = 1'b0;
  m_rtx_maybe[s] = 1'b0;
  timing[s] = 1'b0;
  sent_q[s].delete();
  timer_stop(s);
endtask

task automatic model_reset();
  for (int s = 0; s < NS; s++) begin
    go_closed(s);
    m_ack_free[s] = 1'b0;
    m_rst[s] = 1'b0;
    m_una[s] = 32'd0;
    m_wnd[s] = 16'd0;
    m_rcv[s] = 32'd0;
    m_mss[s] = 16'd0;
    m_iss[s] = 32'd0;
    m_ack_at[s] = 0;
    m_fin_sent[s] = 1'b0;
    m_dup[s] = 0;
    m_dup_free[s] = 1'b0;
    m_count[s] = 0;
    rto_lo[s] = real'(csr_rto_init);
    rto_hi[s] = real'(csr_rto_init);
    has_sample[s] = 1'b0;
    snd_nxt[s] = 32'd0;
    ev_exp[s].delete();
    expiries[s] = 0;
    last_expiry[s] = 0;
    for (int k = 0; k < 5; k++) req_mask[s][k] = 1'b0;
  end
  dlv_exp.delete();
endtask

// EXPIRY
// The ports show an expiry: check its window and apply it.
// An expiry that finds its request still raised shows nothing at the ports. It is applied when
// its window ends, and the timer it restarts may have started anywhere in that window.
function automatic bit expiry_hidden(int s);
  if (!t_run[s] || t_wait[s] || m_count[s] + 1 >= retry_limit()) return 1'b0;
  if (m_state[s] == OE_ST_SYN_SENT) return m_syn[s];
  if (!in_flight(s)) return m_probe[s] || m_probe_free[s];
  return !data_in_flight(s) && m_fin[s];
endfunction

// A reset that ends the retries may come after hidden expiries whose number the RTO interval
// leaves open; they are taken as passed.
task automatic catch_up_hidden(int s);
  while (expiry_hidden(s) && cyc >= expiry_lo(s)) apply_hidden_expiry(s);
endtask

task automatic apply_hidden_expiry(int s);
  longint window_lo;
  window_lo = expiry_lo(s);
  t_late_told[s] = 1'b1;
  apply_expiry(s, "nothing", 1'b1);
  t_base_lo[s]   = window_lo;
  m_rtx_maybe[s] = 1'b0;
endtask

task automatic apply_expiry(int s, string seen_on, bit hidden = 1'b0);
  if (!t_run[s]) begin
    fail($sformatf(
         "session %0d: expiry seen on %0s with no timer running (state %0d)", s, seen_on, m_state[s]
         ));
    return;
  end
  if (hidden);
  else if (cyc < expiry_lo(s))
    fail($sformatf(
         "session %0d: expiry seen on %0s at %0d, earliest %0d (RTO %0.0f..%0.0f ticks)",
         s,
         seen_on,
         cyc,
         expiry_lo(
             s
         ),
         rto_lo[s],
         rto_hi[s]
         ));
  else if (cyc > expiry_hi(s) && !t_late_told[s])
    fail($sformatf(
         "session %0d: expiry seen on %0s at %0d, latest %0d", s, seen_on, cyc, expiry_hi(s)));
  if (trace)
    $display(
        "%0d: expiry session %0d seen on %0s, window %0d to %0d, count %0d",
        cyc,
        s,
        seen_on,
        expiry_lo(
            s
        ),
        expiry_hi(
            s
        ),
        m_count[s] + 1
    );
  expiries[s]++;
  last_expiry[s] = cyc;
  touch[s] = cyc;
  if (t_wait[s]) begin
    hit(C_TW_EXPIRY);
    go_closed(s);
    ev_exp[s].push_back(OE_EV_CLOSED);
    return;
  end
  m_count[s]++;
  if (m_state[s] == OE_ST_SYN_SENT) begin
    hit(C_SYN_EXPIRY);
    if (m_count[s] >= retry_limit()) begin
      hit(C_OPEN_FAILED);
      go_closed(s);
      ev_exp[s].push_back(OE_EV_OPEN_FAILED);
    end else begin
      m_syn[s] = 1'b1;
      rto_double(s);
      timer_start(s);
    end
    return;
  end
  if (m_count[s] >= retry_limit()) begin
    if (!in_flight(s)) hit(C_PROBE_RESET);
    hit(C_RETRY_RESET);
    go_closed(s);
    m_rst[s] = 1'b1;
    ev_exp[s].push_back(OE_EV_RETRY_RESET);
    return;
  end
  rto_double(s);
  timer_start(s);
  if (in_flight(s)) begin
    hit(C_RTO_EXPIRY);
    m_rtx_limit[s] = snd_nxt[s];
    if (data_in_flight(s)) begin
      m_rtx_pend[s] = 1'b1;
      m_rtx_by[s]   = cyc + SLACK;
    end else begin
      m_rtx_maybe[s] = 1'b1;
      m_rtx_by[s] = cyc + SLACK;
      hit(C_FIN_EXPIRY);
    end
    if (fin_unacked(s)) begin
      m_fin[s] = 1'b1;
      m_fin_again[s] = data_in_flight(s);
    end
  end else begin
    hit(C_PROBE);
    m_probe[s] = 1'b1;
  end
endtask

// COMMANDS
task automatic model_command(int s, logic [1:0] code);
  touch[s] = cyc;
  case (code)
    OE_CMD_OPEN: begin
      if (m_state[s] == OE_ST_CLOSED) begin
        hit(C_OPEN);
        if (m_rst[s]) hit(C_RST_CLEARED_BY_OPEN);
        go_closed(s);
        m_ack_free[s] = 1'b0;
        m_state[s] = OE_ST_SYN_SENT;
        m_iss[s] = csr_iss[32*s+:32];
        m_una[s] = m_iss[s];
        m_wnd[s] = 16'd0;
        m_rcv[s] = 32'd0;
        m_mss[s] = OE_DEFAULT_MSS;
        m_syn[s] = 1'b1;
        m_rst[s] = 1'b0;
        m_fin_sent[s] = 1'b0;
        m_dup[s] = 0;
        m_dup_free[s] = 1'b0;
        m_count[s] = 0;
        rto_lo[s] = real'(csr_rto_init);
        rto_hi[s] = real'(csr_rto_init);
        has_sample[s] = 1'b0;
        bad_synack_done[s] = 1'b0;
      end else begin
        hit(C_OPEN_IGNORED);
      end
    end
    OE_CMD_CLOSE: begin
      if (m_state[s] == OE_ST_SYN_SENT) begin
        hit(C_CLOSE_SYN_SENT);
        go_closed(s);
        ev_exp[s].push_back(OE_EV_CLOSED);
      end else if (open_data(m_state[s]) && !m_close_pend[s]) begin
        if (m_state[s] == OE_ST_ESTABLISHED) hit(C_CLOSE_EST);
        else hit(C_CLOSE_CW);
        m_close_pend[s] = 1'b1;
        if (txin_busy[s]) hit(C_CLOSE_BUSY);
        else fin_owed(s);
      end else begin
        hit(C_CLOSE_IGNORED);
      end
    end
    OE_CMD_ABORT: begin
      if (m_state[s] != OE_ST_CLOSED) begin
        hit(C_ABORT);
        if (m_state[s] == OE_ST_SYN_SENT) hit(C_ABORT_SYN_SENT);
        else m_rst[s] = 1'b1;
        go_closed(s);
        ev_exp[s].push_back(OE_EV_ABORTED);
      end else begin
        hit(C_OPEN_IGNORED);
      end
    end
    default: ;
  endcase
endtask

// The close has been taken and the launch queue holds nothing of the session.
task automatic fin_owed(int s);
  m_fin[s] = 1'b1;
endtask

task automatic model_parity(int s);
  touch[s] = cyc;
  if (m_state[s] == OE_ST_CLOSED) return;
  hit(C_PARITY_RESET);
  if (m_state[s] != OE_ST_SYN_SENT) m_rst[s] = 1'b1;
  go_closed(s);
  ev_exp[s].push_back(OE_EV_PARITY);
endtask

// FRAMES
// A frame of the session committed with frm_sent; returns frm_sent_end.
task automatic model_frame(int s, logic [1:0] cls, logic [2:0] kind, int len, logic [31:0] ack,
                           output logic [31:0] end_seq);
  touch[s] = cyc;
  end_seq  = snd_nxt[s];
  if (cls == OE_CLS_MSG) begin
    hit(C_COMMIT);
    end_seq = snd_nxt[s] + 32'(len);
    if (!timing[s]) begin
      timing[s]   = 1'b1;
      time_end[s] = end_seq;
      time_at[s]  = cyc;
    end
    timer_on_commit(s);
    sent_q[s].push_back('{snd_nxt[s], end_seq});
    snd_nxt[s] = end_seq;
  end else begin
    case (kind)
      OE_CTL_SYN: begin
        hit(C_SYN_SENT);
        m_syn[s] = 1'b0;
        end_seq = m_iss[s] + 32'd1;
        snd_nxt[s] = end_seq;
        // the first SYN starts the timer, and expiries restart it
        if (!t_run[s]) timer_start(s);
      end
      OE_CTL_FIN: begin
        hit(C_FIN_SENT);
        m_fin[s] = 1'b0;
        m_fin_again[s] = 1'b0;
        // a FIN sent again is a retransmission for Karn's rule
        if (m_fin_sent[s] && timing[s]) begin
          hit(C_KARN_DROP);
          timing[s] = 1'b0;
        end
        if (!m_fin_sent[s]) begin
          timer_on_commit(s);
          m_fin_sent[s] = 1'b1;
          m_fin_seq[s] = snd_nxt[s];
          end_seq = snd_nxt[s] + 32'd1;
          snd_nxt[s] = end_seq;
          m_close_pend[s] = 1'b0;
          m_state[s] = (m_state[s] == OE_ST_CLOSE_WAIT) ? OE_ST_LAST_ACK : OE_ST_FIN_WAIT_1;
          // a probe still owed when the FIN leaves may be dropped or sent
          if (m_probe[s]) begin
            m_probe[s] = 1'b0;
            m_probe_free[s] = 1'b1;
          end
        end
      end
      OE_CTL_RST: begin
        hit(C_RST_SENT);
        m_rst[s] = 1'b0;
      end
      OE_CTL_PROBE: begin
        m_probe[s] = 1'b0;
        m_probe_free[s] = 1'b0;
      end
      default: ;
    endcase
  end
  if (kind != OE_CTL_SYN || cls == OE_CLS_MSG) begin
    // A frame carries an owed ACK only when it took its ACK number after the segment that
    // owed it was written.
    if (m_owed[s] && ack == m_rcv[s] && m_take_cyc[s] >= m_owe_cyc[s] + OWE_SHOWN) begin
      m_owed[s] = 1'b0;
      if (cls == OE_CLS_MSG) hit(C_COMMIT_CLEARS);
      else if (kind == OE_CTL_ACK) hit(C_PURE_ACK);
    end else if (m_owed[s]) begin
      hit(C_STALE_ACK);
    end
  end
endtask

// A retransmission that left sent carries rcv_nxt as it stood at its first beat.
task automatic model_rtx_sent(int s, logic [31:0] ack, longint taken_at);
  touch[s] = cyc;
  if (m_owed[s] && ack == m_rcv[s] && taken_at >= m_owe_cyc[s] + OWE_SHOWN) begin
    m_owed[s] = 1'b0;
    hit(C_RTX_CLEARS);
  end else if (m_owed[s]) begin
    hit(C_STALE_ACK);
  end
endtask

// SEGMENTS
// Applies one segment to the model; returns whether its payload is taken, the bytes trimmed
// and whether it counts as a drop.
task automatic model_segment(int s, logic [7:0] flags, logic [31:0] seq, logic [31:0] ack,
                             logic [15:0] wnd, int len, logic [15:0] mss, output bit take,
                             output logic [31:0] trim, output int drop);
  logic [31:0] seq_end;
  bit rst, syn, fin, ackf;
  logic [3:0] st;
  logic [3:0] st0;
  rst = flags[OE_TCP_RST];
  syn = flags[OE_TCP_SYN];
  fin = flags[OE_TCP_FIN];
  ackf = flags[OE_TCP_ACK];
  take = 1'b0;
  trim = 32'd0;
  drop = 0;
  seq_end = seq + 32'(len);
  st = m_state[s];
  st0 = st;
  touch[s] = cyc;
  if (m_count[s] != 0 && synced(st)) hit(C_COUNT_CLEARED);
  m_count[s] = 0;

  if (st == OE_ST_CLOSED) begin
    if (rst) hit(C_RST_CLOSED);
    drop = 1;
    return;
  end

  // An answer counts only once the SYN has been sent: until then snd_nxt is not ISS + 1.
  if (st == OE_ST_SYN_SENT) begin
    if (rst) begin
      if (ackf && ack == m_iss[s] + 32'd1 && ack == snd_nxt[s]) begin
        hit(C_RST_SYN_SENT);
        go_closed(s);
        ev_exp[s].push_back(OE_EV_OPEN_FAILED);
      end else begin
        hit(C_RST_SYN_SENT_BAD);
        if (ackf && ack == m_iss[s] + 32'd1) hit(C_RST_EARLY);
        drop = 1;
      end
    end else if (syn && ackf && ack == m_iss[s] + 32'd1 && ack == snd_nxt[s]) begin
      m_state[s] = OE_ST_ESTABLISHED;
      m_rcv[s]   = seq + 32'd1;
      m_una[s]   = ack;
      m_wnd[s]   = wnd;
      m_mss[s]   = (mss == 16'd0) ? OE_DEFAULT_MSS : mss;
      m_syn[s]   = 1'b0;
      owe_now(s);
      ev_exp[s].push_back(OE_EV_OPENED);
      hit(C_OPENED);
      // RTO keeps any backoff of the SYN or starts again from RTO_INIT
      if (rto_lo[s] > real'(csr_rto_init)) rto_lo[s] = real'(csr_rto_init);
      timer_stop(s);
      probe_check(s);
    end else begin
      drop = 1;
      hit(C_SYNACK_BAD);
      if (syn && ackf && ack == m_iss[s] + 32'd1) hit(C_SYNACK_EARLY);
    end
    return;
  end

  // synchronized states: RFC 5961 first
  if (rst) begin
    if (seq == m_rcv[s]) begin
      hit(C_RST_CLOSE);
      go_closed(s);
      ev_exp[s].push_back(OE_EV_PEER_RST);
    end else if (seq_lt(m_rcv[s], seq) && seq_lt(seq, m_rcv[s] + 32'(csr_rcv_wnd[16*s+:16]))) begin
      hit(C_RST_CHALLENGE);
      owe_now(s);
      drop = 1;
    end else begin
      hit(C_RST_OUTSIDE);
      drop = 1;
    end
    return;
  end
  if (syn) begin
    drop = 1;
    owe_now(s);
    hit(C_SYN_CHALLENGE);
    return;
  end
  if (len != 0 && !(st == OE_ST_ESTABLISHED || st == OE_ST_FIN_WAIT_1 ||
                    st == OE_ST_FIN_WAIT_2)) begin
    drop = 1;
    owe_now(s);
    hit(C_LATE_PAYLOAD);
    return;
  end
  if (len == 0 && seq != m_rcv[s]) begin
    drop = 1;
    owe_now(s);
    if (fin && seq == m_rcv[s] - 32'd1) hit(C_FIN_AGAIN);
    else hit(C_EMPTY_OFF);
    return;
  end
  if (len != 0 && seq_lt(m_rcv[s], seq)) begin
    drop = 1;
    owe_now(s);
    hit(C_DATA_BEYOND);
    return;
  end
  if (len != 0 && seq_le(seq_end, m_rcv[s])) begin
    drop = 1;
    owe_now(s);
    hit(C_DATA_OLD);
    return;
  end
  if (!ackf) begin
    drop = 1;
    hit(C_NO_ACK_FLAG);
    return;
  end
  if (seq_lt(snd_nxt[s], ack)) begin
    drop = 1;
    owe_now(s);
    hit(C_ACK_BEYOND);
    return;
  end

  // acceptable: the ACK field
  if (seq_lt(m_una[s], ack)) begin
    m_una[s] = ack;
    m_wnd[s] = wnd;
    m_dup[s] = 0;
    m_dup_free[s] = 1'b0;
    hit(C_ACK_ADVANCE);
    while (sent_q[s].size() != 0 && seq_le(sent_q[s][0].after, ack)) void'(sent_q[s].pop_front());
    // an ACK read while a retransmission of the session is leaving gives no sample
    if (timing[s] && seq_le(time_end[s], ack)) begin
      if (rtx_open[s] != 0) begin
        timing[s] = 1'b0;
        hit(C_KARN_DROP);
      end else begin
        rtt_sample(s);
      end
    end
    if (in_flight(s)) timer_start(s);
    else if (!t_wait[s]) timer_stop(s);
    if (m_fin_sent[s] && ack == m_fin_seq[s] + 32'd1) begin
      m_fin[s] = 1'b0;
      m_fin_again[s] = 1'b0;
      case (st)
        OE_ST_FIN_WAIT_1: begin
          m_state[s] = OE_ST_FIN_WAIT_2;
          hit(C_FW2);
        end
        OE_ST_CLOSING: begin
          m_state[s] = OE_ST_TIME_WAIT;
          time_wait_start(s);
          hit(C_TW_FROM_CLOSING);
        end
        OE_ST_LAST_ACK: begin
          go_closed(s);
          ev_exp[s].push_back(OE_EV_CLOSED);
          hit(C_LAST_ACK_CLOSED);
        end
        default: ;
      endcase
    end
  end else if (ack == m_una[s]) begin
    m_wnd[s] = wnd;
    hit(C_ACK_SAME);
    if (len == 0 && !fin && data_in_flight(s)) begin
      m_dup[s]++;
      if (m_dup[s] == 3) begin
        m_dup[s] = 0;
        if (!m_dup_free[s]) begin
          m_fast_pend[s] = 1'b1;
          m_fast_by[s]   = cyc + SLACK;
        end
      end
    end else if (data_in_flight(s)) begin
      // payload or a FIN between duplicates: whether the run goes on is left open
      m_dup_free[s] = 1'b1;
    end
  end else begin
    hit(C_ACK_OLD);
  end
  if (m_state[s] == OE_ST_CLOSED) return;

  // payload, then the FIN
  if (len != 0) begin
    take = 1'b1;
    trim = m_rcv[s] - seq;
    if (trim != 0) hit(C_DATA_TRIMMED);
    else hit(C_DATA_IN_ORDER);
    m_rcv[s] = seq_end;
    owe_later(s);
  end
  if (fin) begin
    m_rcv[s] = m_rcv[s] + 32'd1;
    owe_now(s);
    st = m_state[s];
    case (st)
      OE_ST_ESTABLISHED: begin
        m_state[s] = OE_ST_CLOSE_WAIT;
        ev_exp[s].push_back(OE_EV_PEER_FIN);
        hit(C_PEER_FIN);
      end
      OE_ST_FIN_WAIT_1: begin
        m_state[s] = OE_ST_CLOSING;
        hit(C_CLOSING);
      end
      OE_ST_FIN_WAIT_2: begin
        m_state[s] = OE_ST_TIME_WAIT;
        timer_stop(s);
        time_wait_start(s);
        if (st0 == OE_ST_FIN_WAIT_1) hit(C_TW_FROM_FW1);
        else hit(C_TW_FROM_FW2);
      end
      default: ;
    endcase
  end
  probe_check(s);
endtask
