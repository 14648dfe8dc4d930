// CONFIGURATION
task automatic configure();
  case (test_name)
    "delay": csr_ack_delay = 16'(2 + $urandom_range(0, 60));
    "short": csr_ack_delay = 16'($urandom_range(0, 1));
    default: csr_ack_delay = 16'($urandom_range(0, 12));
  endcase
  // timers far beyond the run unless a test sets them
  csr_prescale  = 16'd479;
  csr_rto_init  = 16'd1000;
  csr_rto_min   = 16'd200;
  csr_rto_max   = 16'd60000;
  csr_retry_max = 4'd8;
  csr_time_wait = 16'd1000;
  for (int s = 0; s < NS; s++) begin
    csr_iss[32*s+:32] = $urandom;
    csr_rcv_wnd[16*s+:16] = 16'($urandom_range(1000, 65535));
  end
  // near the wrap of the sequence space in some runs
  if ($urandom_range(0, 1)) csr_iss[31:0] = 32'hFFFF_FFFF - 32'($urandom_range(0, 3000));
  csr_send_en = NS'($urandom);
  txin_busy   = '0;
endtask

task automatic set_timers(int prescale, int rto_init, int rto_min, int rto_max, int retry_max,
                          int time_wait);
  csr_prescale  = 16'(prescale);
  csr_rto_init  = 16'(rto_init);
  csr_rto_min   = 16'(rto_min);
  csr_rto_max   = 16'(rto_max);
  csr_retry_max = 4'(retry_max);
  csr_time_wait = 16'(time_wait);
endtask

// COMMON STEPS
task automatic commit(int s, int len);
  drive_frame(s, OE_CLS_MSG, 3'd0, len, m_rcv[s]);
endtask

// Scenarios share sessions when there are few, so each starts from CLOSED.
task automatic make_closed(int s);
  if (m_state[s] == OE_ST_CLOSED) return;
  drive_command(s, OE_CMD_ABORT);
  if (m_rst[s]) serve(s, OE_CTL_RST);
  settle(s);
endtask

task automatic open_session(int s, logic [15:0] wnd);
  make_closed(s);
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  peer_synack(s, wnd, 16'd1460);
  serve(s, OE_CTL_ACK);
endtask

// Brings an open session to a state of the close paths, with the TIME_WAIT timer running
// when that is the state.
task automatic reach_state(int s, logic [3:0] target);
  if (target == OE_ST_SYN_SENT) begin
    make_closed(s);
    drive_command(s, OE_CMD_OPEN);
    serve(s, OE_CTL_SYN);
    return;
  end
  open_session(s, 16'd20000);
  case (target)
    OE_ST_CLOSE_WAIT, OE_ST_LAST_ACK: begin
      peer_fin(s, m_una[s], 0);
      serve(s, OE_CTL_ACK);
      if (target == OE_ST_LAST_ACK) begin
        drive_command(s, OE_CMD_CLOSE);
        serve(s, OE_CTL_FIN);
      end
    end
    OE_ST_FIN_WAIT_1, OE_ST_FIN_WAIT_2, OE_ST_CLOSING, OE_ST_TIME_WAIT: begin
      drive_command(s, OE_CMD_CLOSE);
      serve(s, OE_CTL_FIN);
      if (target == OE_ST_FIN_WAIT_2 || target == OE_ST_TIME_WAIT)
        peer_ack(s, snd_nxt[s], 16'd20000);
      if (target == OE_ST_CLOSING || target == OE_ST_TIME_WAIT) begin
        peer_fin(s, m_una[s], 0);
        serve(s, OE_CTL_ACK);
      end
    end
    default: ;
  endcase
endtask

task automatic expect_state(int s, logic [3:0] st);
  settle(s);
  if (m_state[s] != st)
    fail($sformatf(
         "session %0d: the model reached state %0d, the test wanted %0d", s, m_state[s], st));
endtask

// FIRST-STEP RANDOM TRAFFIC
// Open, data in and out, ACKs, delayed and immediate ACKs and the SYN challenge on every
// session, with the timers far beyond the run.
function automatic logic [31:0] pick_ack(int s);
  logic [31:0] flight;
  int r;
  flight = snd_nxt[s] - m_una[s];
  r = $urandom_range(0, 99);
  if (r < 40 && flight != 0) return m_una[s] + 32'($urandom_range(1, int'(flight)));
  if (r < 80) return m_una[s];
  if (r < 90) return m_una[s] - 32'($urandom_range(1, 5000));
  return snd_nxt[s] + 32'($urandom_range(1, 5000));
endfunction

task automatic peer_segment(int s, bit allow_odd);
  int r;
  int len;
  logic [31:0] seq;
  logic [7:0] flags;
  r = $urandom_range(0, 99);
  len = (r < 30) ? 0 : $urandom_range(1, 1460);
  flags = tcp_flags(1, len != 0, 0, 0, 0);
  r = $urandom_range(0, 99);
  if (len == 0) seq = (r < 90) ? m_rcv[s] : m_rcv[s] + 32'($urandom_range(1, 3000)) - 32'd1500;
  else if (r < 55) seq = m_rcv[s];
  else if (r < 70) seq = m_rcv[s] - 32'($urandom_range(1, len - 1 > 0 ? len - 1 : 1));
  else if (r < 85) seq = m_rcv[s] + 32'($urandom_range(1, 3000));
  else seq = m_rcv[s] - 32'(len) - 32'($urandom_range(0, 3000));
  r = $urandom_range(0, 99);
  if (allow_odd && r < 3) flags[OE_TCP_ACK] = 1'b0;
  else if (allow_odd && r < 6) flags[OE_TCP_SYN] = 1'b1;
  drive_segment(s, flags, seq, pick_ack(s), ($urandom_range(0, 9) == 0) ? 16'd0 : 16'($urandom),
                len, 16'd0);
endtask

bit ack_inflight[NS];
logic [31:0] ack_launched[NS];

task automatic basic_event(int s);
  int r;
  r = $urandom_range(0, 99);
  case (m_state[s])
    OE_ST_CLOSED: drive_command(s, OE_CMD_OPEN);
    OE_ST_SYN_SENT: begin
      if (m_syn[s]) begin
        if (r < 70 && dut_req(s, OE_CTL_SYN) && !req_mask[s][OE_CTL_SYN]) serve_now(s, OE_CTL_SYN);
        else if (r >= 70) drive_command(s, OE_CMD_OPEN);
      end else if (r < 60) begin
        logic [ 7:0] flags;
        logic [31:0] ack;
        flags = tcp_flags(1, 0, 0, 1, 0);
        ack   = m_una[s] + 32'd1;
        // every open sees one SYN-ACK that is not acceptable first
        if (!bad_synack_done[s]) begin
          bad_synack_done[s] = 1'b1;
          if (r < 30) ack = ack + 32'($urandom_range(1, 100));
          else flags[OE_TCP_SYN] = 1'b0;
        end
        drive_segment(s, flags, $urandom, ack, 16'($urandom), 0, ($urandom_range(0, 2
                      ) == 0) ? 16'd0 : 16'($urandom_range(64, 9000)));
      end else begin
        drive_command(s, OE_CMD_OPEN);
      end
    end
    default: begin
      if (r < 45) begin
        peer_segment(s, 1'b1);
      end else if (r < 65) begin
        int len;
        len = $urandom_range(1, OE_MSG_MAX);
        if (int'(snd_nxt[s] - m_una[s]) + len < FLIGHT_MAX)
          drive_frame(s, OE_CLS_MSG, 3'd0, len, ($urandom_range(0, 4
                      ) == 0) ? m_rcv[s] - 32'd1 : m_rcv[s]);
        else drive_frame(s, OE_CLS_CTL, OE_CTL_ACK, 0, m_rcv[s]);
      end else if (r < 90) begin
        // the frame of a served request carries rcv_nxt as it stood at its launch
        if (ack_inflight[s]) begin
          ack_inflight[s] = 1'b0;
          drive_frame(s, OE_CLS_CTL, OE_CTL_ACK, 0, ack_launched[s]);
          req_served[s][OE_CTL_ACK] = last_frame;
        end else if (ctl_req_ack[s] && !req_mask[s][OE_CTL_ACK]) begin
          // launched now, committed at a later event of the session
          req_mask[s][OE_CTL_ACK] = 1'b1;
          req_served[s][OE_CTL_ACK] = cyc + 64'd1_000_000;
          drive_go(s, OE_CLS_CTL, OE_CTL_ACK);
          ack_inflight[s] = 1'b1;
          ack_launched[s] = ctl_rcv_nxt[32*s+:32];
        end else if (r < 75) begin
          drive_frame(s, OE_CLS_CTL, OE_CTL_ACK, 0, m_rcv[s]);
        end
      end else if (r < 93) begin
        drive_command(s, OE_CMD_OPEN);
      end else if (r < 96) begin
        // The peer's pure ACK arrives one to four cycles after a commit of the session, the
        // case where a segment meets an event issued just before it. Its ACK number stays
        // within what was sent before the commit and its effect is independent of the order.
        logic [31:0] ack;
        int unsigned gap;
        while (cyc - last_segment < SEG_GAP + 4) step();
        ack = snd_nxt[s];
        gap = $urandom_range(1, 4);
        commit(s, $urandom_range(1, OE_MSG_MAX));
        while (cyc - last_frame < gap) step();
        ack_after_commit = 1'b1;
        drive_segment(s, tcp_flags(1, 0, 0, 0, 0), m_rcv[s], ack, 16'($urandom), 0, 16'd0);
        ack_after_commit = 1'b0;
        hit(C_ACK_AFTER_COMMIT);
      end else begin
        // the peer acknowledges everything sent
        peer_ack(s, snd_nxt[s], 16'hFFFF);
      end
    end
  endcase
endtask

// SECOND-STEP RANDOM TRAFFIC
// Every session runs through open, data, close, abort, parity resets, RSTs and expiries with
// short timers. A session whose expiry is near is left alone until it is seen, so that the
// order of an expiry and a driven event of the session is always known.
function automatic bit can_touch(int s);
  if (t_run[s] && cyc + 3 * SLACK >= expiry_lo(s)) return 1'b0;
  if (m_rtx_pend[s] || m_fast_pend[s]) return 1'b0;
  return 1'b1;
endfunction

function automatic int window_room(int s);
  int room;
  room = int'(m_una[s] + 32'(m_wnd[s]) - snd_nxt[s]);
  if (room < 0) room = 0;
  if (room > int'(m_mss[s])) room = int'(m_mss[s]);
  if (room > OE_MSG_MAX) room = OE_MSG_MAX;
  return room;
endfunction

task automatic serve_some(int s, output bit done);
  done = 1'b0;
  for (int k = OE_CTL_ACK; k <= OE_CTL_PROBE; k++) begin
    bit want;
    case (k)
      OE_CTL_SYN: want = m_syn[s];
      OE_CTL_FIN: want = m_fin[s];
      OE_CTL_RST: want = m_rst[s];
      OE_CTL_PROBE: want = m_probe[s] || m_probe_free[s];
      default: want = m_owed[s] && cyc >= m_ack_at[s];
    endcase
    if (want && dut_req(s, k) && !req_mask[s][k] && $urandom_range(0, 2) != 0) begin
      serve_now(s, k);
      done = 1'b1;
      return;
    end
  end
endtask

task automatic proto_event(int s);
  int r;
  bit done;
  logic [3:0] st;
  serve_some(s, done);
  if (done) return;
  r  = $urandom_range(0, 199);
  st = m_state[s];
  if (st != OE_ST_CLOSED && r < 3) begin
    drive_command(s, OE_CMD_ABORT);
    return;
  end
  if (st != OE_ST_CLOSED && r < 6) begin
    drive_parity(s);
    return;
  end
  case (st)
    OE_ST_CLOSED: begin
      if (r < 150) drive_command(s, OE_CMD_OPEN);
      else if (r < 165) drive_command(s, ($urandom_range(0, 1) != 0) ? OE_CMD_CLOSE : OE_CMD_ABORT);
    end
    OE_ST_SYN_SENT: begin
      if (m_syn[s]) return;
      if (r < 110)
        peer_synack(s, ($urandom_range(0, 7) == 0) ? 16'd0 : 16'($urandom_range(600, 65535)),
                    16'($urandom_range(0, 1460)));
      else if (r < 125)
        drive_segment(s, tcp_flags(1, 0, 0, 1, 0), $urandom, m_una[s] + 32'd7, 16'd100, 0, 16'd0);
      else if (r < 135) peer_rst(s, $urandom, 1'b1, m_iss[s] + 32'd1);
      else if (r < 145) peer_rst(s, $urandom, $urandom_range(0, 1), m_iss[s] + 32'd2);
      else if (r < 155) drive_command(s, OE_CMD_CLOSE);
    end
    OE_ST_ESTABLISHED: begin
      if (m_close_pend[s]) begin
        if (txin_busy[s] && r < 80 && window_room(s) > 0)
          commit(s, $urandom_range(1, window_room(s)));
        else if (txin_busy[s]) set_busy(s, 1'b0);
        else if (r < 60) peer_segment(s, 1'b0);
        return;
      end
      if (r < 60) peer_segment(s, 1'b1);
      else if (r < 100 && window_room(s) > 0) commit(s, $urandom_range(1, window_room(s)));
      else if (r < 115) peer_ack(s, snd_nxt[s], ($urandom_range(0, 5) == 0) ? 16'd0 : 16'd30000);
      else if (r < 123) peer_fin(s, pick_ack(s), ($urandom_range(0, 1) != 0) ? 0 : 20);
      else if (r < 126) peer_rst(s, m_rcv[s], 1'b1, m_una[s]);
      else if (r < 131)
        peer_rst(s, m_rcv[s] + 32'($urandom_range(1, int'(csr_rcv_wnd[16*s+:16]) + 100)), 1'b1,
                 m_una[s]);
      else if (r < 135) peer_rst(s, m_rcv[s] - 32'($urandom_range(1, 5000)), 1'b1, m_una[s]);
      else if (r < 150) begin
        if ($urandom_range(0, 1) != 0) set_busy(s, 1'b1);
        drive_command(s, OE_CMD_CLOSE);
      end else if (r < 160) set_busy(s, !txin_busy[s]);
    end
    OE_ST_FIN_WAIT_1, OE_ST_FIN_WAIT_2: begin
      if (r < 50) peer_segment(s, 1'b0);
      else if (r < 90) peer_ack(s, snd_nxt[s], 16'd30000);
      else if (r < 115) peer_fin(s, ($urandom_range(0, 1) != 0) ? snd_nxt[s] : m_una[s], 0);
      else if (r < 120) drive_command(s, OE_CMD_CLOSE);
    end
    OE_ST_CLOSING, OE_ST_LAST_ACK: begin
      if (r < 60) peer_ack(s, snd_nxt[s], 16'd30000);
      else if (r < 80) peer_ack(s, m_una[s], 16'd30000);
      else if (r < 90)
        drive_segment(s, tcp_flags(1, 1, 0, 0, 0), m_rcv[s], m_una[s], 16'd30000, 30, 16'd0);
    end
    OE_ST_CLOSE_WAIT: begin
      if (m_close_pend[s]) begin
        if (txin_busy[s]) set_busy(s, 1'b0);
        return;
      end
      if (r < 40 && window_room(s) > 0) commit(s, $urandom_range(1, window_room(s)));
      else if (r < 80) peer_ack(s, pick_ack(s), 16'd30000);
      else if (r < 90)
        drive_segment(s, tcp_flags(1, 1, 0, 0, 0), m_rcv[s], m_una[s], 16'd30000, 30, 16'd0);
      else if (r < 100)
        drive_segment(s, tcp_flags(1, 0, 1, 0, 0), m_rcv[s] - 32'd1, m_una[s], 16'd30000, 0, 16'd0);
      else if (r < 115) begin
        if ($urandom_range(0, 1) != 0) set_busy(s, 1'b1);
        drive_command(s, OE_CMD_CLOSE);
      end
    end
    default: ;
  endcase
endtask

// RANDOM RUNS
task automatic reset_dut(int cycles);
  // A segment still in the pipeline when reset falls takes its command, event and drop with it.
  int missing;
  missing = 0;
  // events of a session touched in the last cycles may still be in the pipeline
  for (int s = 0; s < NS; s++) if (cyc - touch[s] > SLACK) missing += ev_exp[s].size();
  if (got_drops > drops_hi || got_drops + 1 < drops_lo || dlv_exp.size() > 1 || missing > 0)
    fail($sformatf(
         "before reset: %0d drops of %0d to %0d, %0d commands and %0d events missing",
         got_drops,
         drops_lo,
         drops_hi,
         dlv_exp.size(),
         missing
         ));
  drops_lo  = 0;
  drops_hi  = 0;
  got_drops = 0;
  drop_due.delete();
  rst_n = 1'b0;
  idle_inputs();
  txin_busy = '0;
  wait_cycles(cycles);
  model_reset();
  for (int s = 0; s < NS; s++) begin
    ack_inflight[s] = 1'b0;
    pure_out[s] = 1'b0;
    rtx_open[s] = 0;
    walk_left[s].delete();
    leaving[s].delete();
    rtx_next_fate[s] = RTX_SENT;
  end
  rtx_order.delete();
  rtx_fates.delete();
  rtx_offered = 1'b0;
  rst_n = 1'b1;
endtask

task automatic run_random(bit proto);
  int next_reset;
  next_reset = (test_name == "reset" || test_name == "proto_reset") ? $urandom_range(50, 150) : -1;
  for (int n = 0; n < run_events; n++) begin
    int s;
    int tries;
    if (n == next_reset) begin
      // reset in mid-traffic, then a command in the first cycle after it
      reset_dut($urandom_range(1, 4));
      resets_done++;
      hit(C_RESET);
      for (int k = 0; k < NS; k++) check_view(k);
      next_reset   = n + $urandom_range(50, 150);
      last_event   = cyc - EVENT_GAP;
      last_segment = cyc - SEG_GAP;
      last_frame   = cyc - FRAME_GAP;
      for (int k = 0; k < NS; k++) last_ev[k] = cyc - EVENT_GAP;
      drive_command($urandom_range(0, sessions_used - 1), OE_CMD_OPEN);
      continue;
    end
    if ($urandom_range(0, 3) == 0) step();
    s = $urandom_range(0, sessions_used - 1);
    tries = 0;
    while (proto && !can_touch(
        s
    ) && tries < 4 * NS) begin
      s = (s + 1) % sessions_used;
      tries++;
      if (tries % sessions_used == 0) step();
    end
    if (proto && !can_touch(s)) continue;
    if (proto) proto_event(s);
    else basic_event(s);
    if ($urandom_range(0, 5) == 0) check_settled();
  end
endtask

// CLOSE PATHS
task automatic test_close();
  int s;
  set_timers(1, 400, 200, 2000, 8, 30);
  csr_ack_delay = 16'd20;

  // active close through FIN_WAIT_2, held by a busy launch queue
  s = 0;
  open_session(s, 16'd8000);
  commit(s, 100);
  set_busy(s, 1'b1);
  drive_command(s, OE_CMD_CLOSE);
  expect_state(s, OE_ST_ESTABLISHED);
  commit(s, 60);
  settle(s);
  set_busy(s, 1'b0);
  settle(s);
  serve(s, OE_CTL_FIN);
  expect_state(s, OE_ST_FIN_WAIT_1);
  peer_ack(s, snd_nxt[s] - 32'd1, 16'd8000);
  expect_state(s, OE_ST_FIN_WAIT_1);
  drive_command(s, OE_CMD_CLOSE);
  peer_ack(s, snd_nxt[s], 16'd8000);
  expect_state(s, OE_ST_FIN_WAIT_2);
  peer_data(s, 200, 16'd8000);
  drive_command(s, OE_CMD_CLOSE);
  settle(s);
  peer_fin(s, m_una[s], 0);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_TIME_WAIT);
  drive_command(s, OE_CMD_CLOSE);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);

  // a FIN that acknowledges ours: FIN_WAIT_1 straight to TIME_WAIT
  s = 1 % NS;
  open_session(s, 16'd8000);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  peer_fin(s, snd_nxt[s], 0);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_TIME_WAIT);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);

  // simultaneous close through CLOSING
  s = 2 % NS;
  open_session(s, 16'd8000);
  commit(s, 50);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  peer_fin(s, m_una[s], 0);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_CLOSING);
  drive_command(s, OE_CMD_CLOSE);
  peer_ack(s, snd_nxt[s] - 32'd1, 16'd8000);
  expect_state(s, OE_ST_CLOSING);
  peer_ack(s, snd_nxt[s], 16'd8000);
  expect_state(s, OE_ST_TIME_WAIT);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);

  // passive close: CLOSE_WAIT, the FIN again, late payload, then LAST_ACK
  s = 3 % NS;
  open_session(s, 16'd8000);
  peer_data(s, 100, 16'd8000);
  peer_fin(s, m_una[s], 30);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_CLOSE_WAIT);
  drive_segment(s, tcp_flags(1, 0, 1, 0, 0), m_rcv[s] - 32'd1, m_una[s], 16'd8000, 0, 16'd0);
  serve(s, OE_CTL_ACK);
  drive_segment(s, tcp_flags(1, 1, 0, 0, 0), m_rcv[s], m_una[s], 16'd8000, 40, 16'd0);
  serve(s, OE_CTL_ACK);
  commit(s, 80);
  settle(s);
  set_busy(s, 1'b1);
  drive_command(s, OE_CMD_CLOSE);
  expect_state(s, OE_ST_CLOSE_WAIT);
  set_busy(s, 1'b0);
  settle(s);
  serve(s, OE_CTL_FIN);
  expect_state(s, OE_ST_LAST_ACK);
  peer_ack(s, snd_nxt[s] - 32'd1, 16'd8000);
  expect_state(s, OE_ST_LAST_ACK);
  peer_ack(s, snd_nxt[s], 16'd8000);
  expect_state(s, OE_ST_CLOSED);

  // close in SYN_SENT sends nothing, close in CLOSED is ignored
  s = 0;
  drive_command(s, OE_CMD_OPEN);
  settle(s);
  drive_command(s, OE_CMD_CLOSE);
  expect_state(s, OE_ST_CLOSED);
  drive_command(s, OE_CMD_CLOSE);
  expect_state(s, OE_ST_CLOSED);
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  drive_command(s, OE_CMD_CLOSE);
  expect_state(s, OE_ST_CLOSED);
endtask

// ABORT AND PARITY RESETS
task automatic test_abort();
  logic [3:0] states[8];
  int s;
  set_timers(1, 400, 200, 2000, 8, 400);
  states = '{
      OE_ST_ESTABLISHED,
      OE_ST_SYN_SENT,
      OE_ST_CLOSE_WAIT,
      OE_ST_FIN_WAIT_1,
      OE_ST_FIN_WAIT_2,
      OE_ST_CLOSING,
      OE_ST_TIME_WAIT,
      OE_ST_LAST_ACK
  };

  // abort from every state
  for (int k = 0; k < 8; k++) begin
    s = k % NS;
    reach_state(s, states[k]);
    expect_state(s, states[k]);
    drive_command(s, OE_CMD_ABORT);
    expect_state(s, OE_ST_CLOSED);
    if (states[k] != OE_ST_SYN_SENT) serve(s, OE_CTL_RST);
    settle(s);
  end
  drive_command(0, OE_CMD_ABORT);
  expect_state(0, OE_ST_CLOSED);

  // a parity reset of a CLOSED session changes nothing and raises no event
  drive_parity(0);
  expect_state(0, OE_ST_CLOSED);

  // abort with a close waiting for the launch queue
  s = 1 % NS;
  open_session(s, 16'd8000);
  commit(s, 64);
  set_busy(s, 1'b1);
  drive_command(s, OE_CMD_CLOSE);
  settle(s);
  drive_command(s, OE_CMD_ABORT);
  set_busy(s, 1'b0);
  expect_state(s, OE_ST_CLOSED);
  serve(s, OE_CTL_RST);

  // an open clears an RST still owed
  s = 2 % NS;
  open_session(s, 16'd8000);
  drive_command(s, OE_CMD_ABORT);
  settle(s);
  drive_command(s, OE_CMD_OPEN);
  settle(s);
  serve(s, OE_CTL_SYN);
  drive_command(s, OE_CMD_ABORT);
  settle(s);

  // parity resets from several states
  for (int k = 0; k < 4; k++) begin
    logic [3:0] target;
    target = (k == 0) ? OE_ST_ESTABLISHED : (k == 1) ? OE_ST_SYN_SENT :
        (k == 2) ? OE_ST_FIN_WAIT_2 : OE_ST_CLOSE_WAIT;
    s = k % NS;
    reach_state(s, target);
    settle(s);
    drive_parity(s);
    expect_state(s, OE_ST_CLOSED);
    if (target != OE_ST_SYN_SENT) serve(s, OE_CTL_RST);
    settle(s);
  end

  // parity resets of two sessions in one cycle, beside a segment of a third
  if (NS >= 2) begin
    open_session(0, 16'd8000);
    open_session(1, 16'd8000);
    if (NS >= 4) open_session(2, 16'd8000);
    wait_cycles(SETTLE);
    if (NS >= 4) peer_data(2, 50, 16'd8000);
    sess_rst[0] = 1'b1;
    sess_rst[1] = 1'b1;
    model_parity(0);
    model_parity(1);
    last_ev[0] = cyc + SLACK;
    last_ev[1] = cyc + SLACK;
    step();
    sess_rst = '0;
    settle(0);
    settle(1);
    serve(0, OE_CTL_RST);
    serve(1, OE_CTL_RST);
    if (NS >= 4) settle(2);
  end
endtask

// RFC 5961
task automatic test_rst5961();
  int s;
  logic [31:0] iss;
  set_timers(1, 400, 200, 2000, 8, 400);
  s = 0;
  csr_rcv_wnd[16*s+:16] = 16'd1000;
  open_session(s, 16'd8000);
  peer_data(s, 100, 16'd8000);
  serve(s, OE_CTL_ACK);
  settle(s);

  // inside the window: challenge ACK at once
  peer_rst(s, m_rcv[s] + 32'd1, 1'b1, m_una[s]);
  serve(s, OE_CTL_ACK);
  peer_rst(s, m_rcv[s] + 32'd999, 1'b0, 32'd0);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_ESTABLISHED);

  // outside it: dropped
  peer_rst(s, m_rcv[s] + 32'd1000, 1'b1, m_una[s]);
  peer_rst(s, m_rcv[s] - 32'd1, 1'b1, m_una[s]);
  peer_rst(s, m_rcv[s] + 32'h8000_0000, 1'b1, m_una[s]);
  expect_state(s, OE_ST_ESTABLISHED);

  // any SYN: challenge ACK
  drive_segment(s, tcp_flags(1, 0, 0, 1, 0), m_rcv[s], m_una[s], 16'd8000, 0, 16'd0);
  serve(s, OE_CTL_ACK);
  drive_segment(s, tcp_flags(0, 0, 0, 1, 0), $urandom, 32'd0, 16'd8000, 0, 16'd0);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_ESTABLISHED);

  // exactly at rcv_nxt: closed with PEER_RST and nothing sent
  peer_rst(s, m_rcv[s], 1'b0, 32'd0);
  expect_state(s, OE_ST_CLOSED);

  // in SYN_SENT only an RST with the ACK of the SYN counts
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  iss = m_iss[s];
  peer_rst(s, $urandom, 1'b0, iss + 32'd1);
  peer_rst(s, $urandom, 1'b1, iss + 32'd2);
  peer_rst(s, $urandom, 1'b1, iss);
  expect_state(s, OE_ST_SYN_SENT);
  peer_rst(s, $urandom, 1'b1, iss + 32'd1);
  expect_state(s, OE_ST_CLOSED);

  // an RST in CLOSED is dropped
  peer_rst(s, $urandom, 1'b1, $urandom);
  expect_state(s, OE_ST_CLOSED);

  // across the wrap of rcv_nxt, and in the other synchronized states
  s = 1 % NS;
  csr_rcv_wnd[16*s+:16] = 16'd4000;
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  drive_segment(s, tcp_flags(1, 0, 0, 1, 0), 32'hFFFF_FF00, m_una[s] + 32'd1, 16'd8000, 0,
                16'd1460);
  serve(s, OE_CTL_ACK);
  peer_rst(s, 32'd100, 1'b1, m_una[s]);
  serve(s, OE_CTL_ACK);
  peer_rst(s, m_rcv[s] + 32'd4000, 1'b1, m_una[s]);
  expect_state(s, OE_ST_ESTABLISHED);
  peer_fin(s, m_una[s], 0);
  serve(s, OE_CTL_ACK);
  peer_rst(s, m_rcv[s] + 32'd5, 1'b1, m_una[s]);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_CLOSE_WAIT);
  peer_rst(s, m_rcv[s], 1'b1, m_una[s]);
  expect_state(s, OE_ST_CLOSED);

  s = 2 % NS;
  reach_state(s, OE_ST_FIN_WAIT_2);
  peer_rst(s, m_rcv[s] + 32'd1, 1'b1, m_una[s]);
  serve(s, OE_CTL_ACK);
  peer_rst(s, m_rcv[s], 1'b1, m_una[s]);
  expect_state(s, OE_ST_CLOSED);
  s = 3 % NS;
  reach_state(s, OE_ST_TIME_WAIT);
  peer_rst(s, m_rcv[s], 1'b1, m_una[s]);
  expect_state(s, OE_ST_CLOSED);
  for (int k = 0; k < 3; k++) begin
    logic [3:0] target;
    target = (k == 0) ? OE_ST_FIN_WAIT_1 : (k == 1) ? OE_ST_CLOSING : OE_ST_LAST_ACK;
    s = k % NS;
    reach_state(s, target);
    expect_state(s, target);
    peer_rst(s, m_rcv[s] + 32'd2, 1'b1, m_una[s]);
    serve(s, OE_CTL_ACK);
    peer_rst(s, m_rcv[s], 1'b1, m_una[s]);
    expect_state(s, OE_ST_CLOSED);
  end
endtask

// RETRANSMISSION TIMEOUT AND BACKOFF
task automatic test_rto();
  int s;
  set_timers(3, 20, 5, 70, 5, 1000);
  csr_ack_delay = 16'd10;
  s = 0;
  open_session(s, 16'd30000);
  commit(s, 100);
  commit(s, 200);
  wait_expiry(s);
  commit(s, 50);
  repeat (3) wait_expiry(s);

  // a segment from the peer clears the count of expiries
  peer_ack(s, m_una[s], 16'd30000);
  repeat (4) wait_expiry(s);
  expect_state(s, OE_ST_ESTABLISHED);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);
  serve(s, OE_CTL_RST);

  // an ACK that advances restarts the timer, one that covers everything stops it
  open_session(s, 16'd30000);
  commit(s, 100);
  wait_cycles(20);
  commit(s, 100);
  peer_ack(s, snd_nxt[s] - 32'd100, 16'd30000);
  settle(s, 40);
  peer_ack(s, snd_nxt[s], 16'd30000);
  wait_no_expiry(s, 2 * int'(csr_rto_max));
  settle(s);

  // the FIN alone in flight is sent again
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  serve(s, OE_CTL_FIN);
  peer_ack(s, snd_nxt[s], 16'd30000);
  expect_state(s, OE_ST_FIN_WAIT_2);
  drive_command(s, OE_CMD_ABORT);
  serve(s, OE_CTL_RST);

  // data and the FIN in flight: the walk and the FIN again
  s = 1 % NS;
  open_session(s, 16'd30000);
  commit(s, 300);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  serve(s, OE_CTL_FIN);
  peer_ack(s, snd_nxt[s] - 32'd1, 16'd30000);
  wait_expiry(s);
  serve(s, OE_CTL_FIN);
  peer_ack(s, snd_nxt[s], 16'd30000);
  expect_state(s, OE_ST_FIN_WAIT_2);

  // the FIN alone in flight in LAST_ACK, then silence to the reset
  s = 3 % NS;
  csr_retry_max = 4'd3;
  reach_state(s, OE_ST_LAST_ACK);
  wait_expiry(s);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);
  serve(s, OE_CTL_RST);

  // data in flight in CLOSE_WAIT, then silence to the reset
  s = 2 % NS;
  csr_retry_max = 4'd2;
  reach_state(s, OE_ST_CLOSE_WAIT);
  commit(s, 40);
  wait_expiry(s);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);
  serve(s, OE_CTL_RST);
endtask

// RTT SAMPLES AND KARN'S RULE
// RTO_MIN is set above the first sample's RTO, so that the sample shows as an expiry at
// RTO_MIN instead of RTO_INIT.
task automatic test_rtt_karn();
  int s;
  set_timers(3, 100, 30, 300, 8, 1000);
  s = 0;
  open_session(s, 16'd30000);

  // a sample: the next expiry comes after RTO_MIN, not RTO_INIT
  commit(s, 60);
  wait_cycles(12);
  commit(s, 60);
  while (cyc < time_at[s] + 24) step();
  peer_ack(s, time_end[s], 16'd30000);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd30000);
  settle(s);

  // Karn: the ACK of a resent segment gives no sample, and the backoff stays
  commit(s, 60);
  wait_expiry(s);
  commit(s, 60);
  wait_cycles(int'(rto_lo[s]) * tick() - 3 * SLACK - 60);
  peer_ack(s, snd_nxt[s] - 32'd60, 16'd30000);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd30000);
  settle(s);

  // samples inside the limits, each seen through the expiry after it
  csr_rto_min = 16'd2;
  for (int k = 0; k < 4; k++) begin
    int delay;
    delay = (k == 0) ? 100 : (k == 1) ? 40 : (k == 2) ? 200 : 60;
    commit(s, 60);
    wait_cycles(8);
    commit(s, 60);
    while (cyc < time_at[s] + delay) step();
    peer_ack(s, time_end[s], 16'd30000);
    wait_expiry(s);
    peer_ack(s, snd_nxt[s], 16'd30000);
    settle(s);
  end

  // an expiry whose walk has not sent anything yet leaves the measurement: the ACK of the timed
  // segment before the walk's first take gives a sample, and RTO leaves its backoff for it
  s = 1 % NS;
  set_timers(3, 100, 30, 250, 8, 1000);
  open_session(s, 16'd30000);
  walk_delay = 80;
  commit(s, 60);
  wait_expiry(s);
  commit(s, 60);
  wait_cycles(20);
  peer_ack(s, snd_nxt[s] - 32'd60, 16'd30000);
  walk_delay = 0;
  hit(C_SAMPLE_AFTER_EXPIRY);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd30000);
  settle(s);
endtask

// KARN'S RULE AND THE FATE OF A RETRANSMISSION
// Only a retransmission offered on the wire drops the measurement. One withdrawn before its
// first beat reaches T all the same, and the ACK of the timed segment after that T gives a
// sample, which the expiry after it shows. One sent with a bad word drops it like one sent.
task automatic rtx_fate_round(int s, rtx_fate_e fate);
  int waited;
  rtx_next_fate[s] = fate;
  commit(s, 60);
  wait_expiry(s);
  waited = 0;
  while ((walk_left[s].size() != 0 || rtx_open[s] != 0) && waited < 400) begin
    step();
    waited++;
  end
  if (waited >= 400) fail($sformatf("session %0d: the retransmission never reached T", s));
  commit(s, 60);
  wait_cycles(20);
  peer_ack(s, snd_nxt[s] - 32'd60, 16'd30000);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd30000);
  settle(s);
endtask

task automatic test_karn_offered();
  int s;
  s = 0;
  set_timers(3, 100, 30, 250, 8, 1000);
  open_session(s, 16'd30000);
  rtx_fate_round(s, RTX_WITHDRAWN);
  rtx_fate_round(s, RTX_PARITY);
  rtx_fate_round(s, RTX_WITHDRAWN);
  rtx_fate_round(s, RTX_SENT);
endtask

// CROSSED RTO LIMITS
// With RTO_MIN above RTO_MAX a sample is raised to RTO_MIN and then lowered, so RTO_MAX
// times the expiry after the sample and every expiry after it.
task automatic test_rto_crossed();
  int s;
  set_timers(3, 40, 300, 100, 8, 1000);
  s = 0;
  open_session(s, 16'd30000);

  commit(s, 60);
  wait_cycles(12);
  commit(s, 60);
  while (cyc < time_at[s] + 24) step();
  peer_ack(s, time_end[s], 16'd30000);
  wait_expiry(s);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd30000);
  settle(s);
endtask

// FAST RETRANSMIT
task automatic test_fast_rtx();
  int s;
  s = 0;
  open_session(s, 16'd60000);
  commit(s, 100);
  commit(s, 100);
  commit(s, 100);
  repeat (2) peer_ack(s, m_una[s], 16'd60000);
  settle(s);
  peer_ack(s, m_una[s] + 32'd100, 16'd60000);
  repeat (3) peer_ack(s, m_una[s], 16'd60000);
  settle(s);
  repeat (3) peer_ack(s, m_una[s], 16'd60000);
  settle(s);
  repeat (2) peer_ack(s, m_una[s], 16'd60000);
  peer_ack(s, m_una[s] + 32'd100, 16'd60000);
  repeat (2) peer_ack(s, m_una[s], 16'd60000);
  settle(s);
  peer_ack(s, snd_nxt[s], 16'd60000);
  repeat (4) peer_ack(s, m_una[s], 16'd60000);
  settle(s);

  // another session meanwhile
  if (NS >= 2) begin
    open_session(1, 16'd60000);
    commit(1, 300);
    commit(0, 50);
    repeat (3) begin
      peer_ack(1, m_una[1], 16'd60000);
      peer_ack(0, m_una[0], 16'd60000);
    end
    settle(0);
    settle(1);
  end
endtask

// SYN RETRIES
task automatic test_syn_retry();
  int s;
  set_timers(3, 15, 5, 100, 4, 1000);
  s = 0;
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  repeat (3) begin
    wait_expiry(s);
    serve(s, OE_CTL_SYN);
  end
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);

  // RETRY_MAX of 0 acts as 1
  csr_retry_max = 4'd0;
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);

  // answered after a retry, then data on the backed-off timer
  csr_retry_max = 4'd3;
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  wait_expiry(s);
  serve(s, OE_CTL_SYN);
  peer_synack(s, 16'd20000, 16'd1000);
  serve(s, OE_CTL_ACK);
  expect_state(s, OE_ST_ESTABLISHED);
  commit(s, 100);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);
endtask

// ANSWERS BEFORE THE SYN HAS LEFT
// The SYN request is left up, as transmit enable would hold it, so the framer's snd_nxt keeps
// its value from before the open. A SYN-ACK or an RST with the ACK of ISS + 1 must then be
// dropped and counted, leaving the session in SYN_SENT with its SYN still requested.
task automatic early_answer(int s, bit rst, logic [31:0] ack);
  int drops;
  drops = got_drops;
  if (rst) peer_rst(s, $urandom, 1'b1, ack);
  else drive_segment(s, tcp_flags(1, 0, 0, 1, 0), $urandom, ack, 16'd20000, 0, 16'd1460);
  settle(s);
  checks++;
  if (ctl_state[4*s+:4] != OE_ST_SYN_SENT || ctl_snd_una[32*s+:32] != m_iss[s] ||
      ctl_req_syn[s] !== 1'b1)
    fail($sformatf(
         "session %0d: %0s with ACK %0h before the SYN left: state %0d, snd_una %0h, SYN request %b",
         s,
         rst ? "RST" : "SYN-ACK",
         ack,
         ctl_state[4*s+:4],
         ctl_snd_una[32*s+:32],
         ctl_req_syn[s]
         ));
  if (got_drops != drops + 1)
    fail($sformatf(
         "session %0d: %0s before the SYN left not counted as a drop", s, rst ? "RST" : "SYN-ACK"));
endtask

// Opens the session with an ISS whose ISS + 1 differs from the snd_nxt left from before.
task automatic open_with_iss(int s, logic [31:0] iss);
  if (iss + 32'd1 == snd_nxt[s]) iss = iss + 32'd1000;
  csr_iss[32*s+:32] = iss;
  drive_command(s, OE_CMD_OPEN);
  settle(s);
endtask

task automatic expect_opened_at(int s, logic [31:0] iss, int drops);
  settle(s);
  checks++;
  if (ctl_state[4*s+:4] != OE_ST_ESTABLISHED || ctl_snd_una[32*s+:32] != iss + 32'd1 ||
      ctl_req_syn[s] !== 1'b0 || ev_exp[s].size() != 0 || got_drops != drops)
    fail($sformatf(
         "session %0d: SYN-ACK after the SYN left: state %0d, snd_una %0h (ISS %0h), %0d events and %0d drops outstanding",
         s,
         ctl_state[4*s+:4],
         ctl_snd_una[32*s+:32],
         iss,
         ev_exp[s].size(),
         got_drops - drops
         ));
endtask

task automatic test_synack_early();
  int s;
  int drops;
  logic [31:0] iss;
  set_timers(1, 400, 200, 2000, 8, 400);

  // A first incarnation leaves snd_nxt beyond its own ISS + 1, and the second opens at the
  // top of the sequence space so that ISS + 1 wraps to zero.
  s = 0;
  open_session(s, 16'd20000);
  commit(s, 300);
  peer_ack(s, snd_nxt[s], 16'd20000);
  make_closed(s);
  open_with_iss(s, 32'hFFFF_FFFF);
  iss = m_iss[s];
  early_answer(s, 1'b0, iss + 32'd1);
  early_answer(s, 1'b1, iss + 32'd1);
  // the ACK equals the snd_nxt from before, but not ISS + 1
  early_answer(s, 1'b0, snd_nxt[s]);

  // handed to the framer, not yet at T
  req_mask[s][OE_CTL_SYN]   = 1'b1;
  req_served[s][OE_CTL_SYN] = cyc + 64'd1_000_000;
  drive_go(s, OE_CLS_CTL, OE_CTL_SYN);
  step();
  early_answer(s, 1'b0, iss + 32'd1);
  drive_frame(s, OE_CLS_CTL, OE_CTL_SYN, 0, ctl_rcv_nxt[32*s+:32]);
  req_served[s][OE_CTL_SYN] = last_frame;

  // the same SYN-ACK after the SYN's T opens the session and owes its ACK at once
  drops = got_drops;
  peer_synack(s, 16'd20000, 16'd1460);
  expect_opened_at(s, iss, drops);
  serve(s, OE_CTL_ACK);
  commit(s, 100);
  peer_ack(s, snd_nxt[s], 16'd20000);
  expect_state(s, OE_ST_ESTABLISHED);

  // A session never opened since reset still holds the reset value of snd_nxt. After the
  // early answers, the SYN's timer runs from its T and the RST with ACK closes the session.
  s = NS - 1;
  make_closed(s);
  open_with_iss(s, csr_iss[32*s+:32]);
  iss = m_iss[s];
  early_answer(s, 1'b1, iss + 32'd1);
  early_answer(s, 1'b0, iss + 32'd1);
  serve(s, OE_CTL_SYN);
  wait_expiry(s);
  serve(s, OE_CTL_SYN);
  drops = got_drops;
  peer_rst(s, $urandom, 1'b1, iss + 32'd1);
  expect_state(s, OE_ST_CLOSED);
  checks++;
  if (ctl_state[4*s+:4] != OE_ST_CLOSED || ev_exp[s].size() != 0 || got_drops != drops)
    fail($sformatf("session %0d: RST with ACK after the SYN left did not close it uncounted", s));
endtask

// E5: ZERO WINDOW
task automatic test_e5_probe();
  int s;
  set_timers(3, 12, 4, 40, 3, 1000);
  s = 0;
  open_session(s, 16'd2000);
  commit(s, 100);
  peer_ack(s, snd_nxt[s], 16'd0);

  // answered probes for many RTO_MAX periods: the session stays up
  repeat (14) begin
    wait_expiry(s);
    serve(s, OE_CTL_PROBE);
    peer_ack(s, m_una[s], 16'd0);
    hit(C_PROBE_ANSWERED);
  end
  expect_state(s, OE_ST_ESTABLISHED);

  // a silent peer: reset after RETRY_MAX expiries
  wait_expiry(s);
  serve(s, OE_CTL_PROBE);
  wait_expiry(s);
  serve(s, OE_CTL_PROBE);
  wait_expiry(s);
  expect_state(s, OE_ST_CLOSED);
  serve(s, OE_CTL_RST);

  // the window opens: no probe after that
  s = 1 % NS;
  open_session(s, 16'd2000);
  commit(s, 100);
  peer_ack(s, snd_nxt[s], 16'd0);
  wait_expiry(s);
  serve(s, OE_CTL_PROBE);
  peer_ack(s, m_una[s], 16'd1000);
  wait_no_expiry(s, 3 * int'(csr_rto_max));
  expect_state(s, OE_ST_ESTABLISHED);

  // zero window from the SYN-ACK on
  s = 2 % NS;
  drive_command(s, OE_CMD_OPEN);
  serve(s, OE_CTL_SYN);
  peer_synack(s, 16'd0, 16'd1460);
  serve(s, OE_CTL_ACK);
  wait_expiry(s);
  serve(s, OE_CTL_PROBE);
  peer_ack(s, m_una[s], 16'd500);
  wait_no_expiry(s, 3 * int'(csr_rto_max));
  expect_state(s, OE_ST_ESTABLISHED);
endtask

// FIN RACES
// The FIN owed again by an expiry must not outlive the ACK of the FIN, and a FIN commit must be
// taken before a segment of its session two cycles later.
task automatic test_fin_race();
  int s;
  set_timers(1, 30, 10, 200, 8, 1000);
  csr_ack_delay = 16'd20;

  // the ACK of the FIN before the FIN is sent again, from FIN_WAIT_1 and LAST_ACK
  s = 0;
  open_session(s, 16'd20000);
  commit(s, 100);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd20000);
  expect_state(s, OE_ST_FIN_WAIT_2);
  s = 1 % NS;
  reach_state(s, OE_ST_CLOSE_WAIT);
  commit(s, 50);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  peer_ack(s, snd_nxt[s], 16'd20000);
  expect_state(s, OE_ST_CLOSED);

  // the first FIN commits just after an expiry and its ACK follows two cycles later
  for (int k = 0; k < 2; k++) begin
    s = (2 + k) % NS;
    if (k == 0) open_session(s, 16'd20000);
    else reach_state(s, OE_ST_CLOSE_WAIT);
    commit(s, 80);
    drive_command(s, OE_CMD_CLOSE);
    while (!dut_req(s, OE_CTL_FIN)) step();
    // launched now, committed after the expiry
    req_mask[s][OE_CTL_FIN] = 1'b1;
    req_served[s][OE_CTL_FIN] = cyc + 64'd1_000_000;
    walk_delay = 60;
    wait_expiry(s);
    drive_frame(s, OE_CLS_CTL, OE_CTL_FIN, 0, m_rcv[s]);
    req_served[s][OE_CTL_FIN] = last_frame;
    hit(C_FIN_RACE);
    peer_ack(s, snd_nxt[s], 16'd20000);
    walk_delay = 0;
    expect_state(s, (k == 0) ? OE_ST_FIN_WAIT_2 : OE_ST_CLOSED);
    if (k == 0) begin
      drive_command(s, OE_CMD_ABORT);
      serve(s, OE_CTL_RST);
    end
  end

  // a fast retransmit during the walk of an expiry: the FIN waits for the end of the walk
  s = 0;
  open_session(s, 16'd20000);
  commit(s, 100);
  commit(s, 100);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  repeat (2) peer_ack(s, m_una[s], 16'd20000);
  hold_extra = 40;
  wait_expiry(s);
  peer_ack(s, m_una[s], 16'd20000);
  hold_extra = 0;
  settle(s);
  serve(s, OE_CTL_FIN);
  peer_ack(s, snd_nxt[s], 16'd20000);
  expect_state(s, OE_ST_FIN_WAIT_2);
endtask

// ONE PURE ACK PER OWED ANSWER
// The scheduler stand-in gives a pure ACK its go whenever the session's ACK request is up and
// not masked, as txsched does, and counts the goes; a paused stand-in lets the test give the
// go itself. The frames' takes and commits are driven apart, in wire order, so that a take can
// come before the segment that owes the ACK.
//
// A piped stand-in keeps txsched's timing behind a frame that waits in the framer: no go until
// that frame takes its ACK number, then a go in cycle c only when the request was live in
// cycles c - 2 and c - 1 (txsched's candidate and pick). A live request is up at the clock edge
// and not masked, and the mask runs from the cycle of the go until the request is seen down.
bit          watch_on;
bit          watch_pause;
bit          watch_piped;
longint      watch_ready_at;  // the cycle the frame ahead takes its ACK number
int          watch_sess;
int          ack_goes;
longint      ack_go_at;
longint      ack_rises[$];
bit          watch_prev;
bit [NS-1:0] req_ack_edge;  // ctl_req_ack at the last clock edge
bit          piped_mask;
bit          piped_live;  // live in the cycle before
bit          piped_live_before;  // live two cycles before

always @(posedge clk) req_ack_edge <= ctl_req_ack;

task automatic go_now(int s);
  drive_go(s, OE_CLS_CTL, OE_CTL_ACK);
  req_mask[s][OE_CTL_ACK] = 1'b1;
  req_served[s][OE_CTL_ACK] = cyc + 64'd1_000_000;
  ack_goes++;
  ack_go_at = cyc;
  if (trace) $display("%0d: pure ACK go %0d of session %0d", cyc, ack_goes, s);
endtask

task automatic watch_acks();
  forever begin
    step();
    if (!watch_on) continue;
    if (!watch_prev && dut_req(watch_sess, OE_CTL_ACK)) ack_rises.push_back(cyc);
    watch_prev = dut_req(watch_sess, OE_CTL_ACK);
    if (watch_piped) begin
      piped_live_before = piped_live;
      piped_live = req_ack_edge[watch_sess] && !piped_mask;
      piped_mask = piped_mask && req_ack_edge[watch_sess];
      if (watch_ready_at >= 0 && cyc > watch_ready_at && piped_live && piped_live_before) begin
        go_now(watch_sess);
        piped_mask = 1'b1;
      end
    end else if (!watch_pause && dut_req(watch_sess, OE_CTL_ACK) &&
                 !req_mask[watch_sess][OE_CTL_ACK]) begin
      go_now(watch_sess);
    end
  end
endtask

task automatic watch_start(int s);
  watch_sess  = s;
  watch_prev  = dut_req(s, OE_CTL_ACK);
  watch_pause = 1'b0;
  watch_piped = 1'b0;
  watch_ready_at = -1;
  piped_mask = 1'b0;
  piped_live = 1'b0;
  piped_live_before = 1'b0;
  ack_goes    = 0;
  ack_rises.delete();
  watch_on = 1'b1;
endtask

task automatic wait_goes(int goes);
  int waited;
  waited = 0;
  while (ack_goes < goes && waited < 100) begin
    step();
    waited++;
  end
  if (ack_goes < goes) fail($sformatf("session %0d: pure ACK %0d never requested", watch_sess, goes));
endtask

// The first beat of a frame takes its ACK number.
task automatic take_ack_number(int s, output longint at);
  frm_ack_take = 1'b1;
  frm_ack_sess = 4'(s);
  at           = cyc;
  step();
  frm_ack_take = 1'b0;
endtask

task automatic commit_taken(int s, logic [1:0] cls, logic [2:0] kind, int len, logic [31:0] ack,
                            longint taken_at);
  logic [31:0] end_seq;
  while (frame_held(s)) step();
  m_take_cyc[s] = taken_at;
  model_frame(s, cls, kind, len, ack, end_seq);
  if (trace)
    $display("%0d: commit class %0d kind %0d session %0d taken at %0d", cyc, cls, kind, s,
             taken_at);
  if (cls == OE_CLS_CTL && kind == OE_CTL_ACK) pure_out[s] = 1'b0;
  frm_sent      = 1'b1;
  frm_sent_sess = 4'(s);
  frm_sent_cls  = cls;
  frm_sent_kind = kind;
  frm_sent_ack  = ack;
  frm_sent_end  = end_seq;
  mark_event(s, COMMAND_SHOWN);
  last_frame = cyc;
  step();
  frm_sent = 1'b0;
endtask

// A message frame that reaches T unsent (late, dropped or a bad word) has no commit.
task automatic abort_taken(int s);
  if (trace) $display("%0d: message frame of session %0d ends unsent", cyc, s);
  frm_fate_valid = 1'b1;
  touch[s]       = cyc;
  last_frame     = cyc;
  step();
endtask

task automatic watch_check(string part, int goes);
  wait_cycles(STUCK + 20);
  checks++;
  if (ack_goes != goes)
    fail($sformatf("%0s: %0d pure ACK goes, expected %0d", part, ack_goes, goes));
  if (m_owed[watch_sess]) fail($sformatf("%0s: the model still owes an ACK", part));
endtask

// No rise of the ACK request from cycle from to cycle upto.
task automatic no_rise(string part, longint from, longint upto);
  checks++;
  foreach (ack_rises[i])
    if (ack_rises[i] > from && ack_rises[i] <= upto)
      fail($sformatf("%0s: the ACK request rose at cycle %0d, between %0d and %0d", part,
                     ack_rises[i], from, upto));
endtask

task automatic test_ack_once();
  int s;
  int len;
  longint msg_take;
  longint ack_take;
  longint first_go;
  longint owe_at;
  longint commit_at;
  logic [31:0] carried;
  csr_ack_delay = 16'd10;
  s = 0;
  open_session(s, 16'd20000);
  settle(s);
  fork
    watch_acks();
  join_none

  // A message frame takes its ACK number, then an ACK beyond snd_nxt owes an answer at once.
  // The pure ACK goes behind the message, whose stale commit is processed after the pure ACK
  // took its number. The pure ACK alone answers.
  watch_start(s);
  len = 262;
  take_ack_number(s, msg_take);
  wait_cycles(2);
  peer_ack(s, snd_nxt[s] + 32'(len), 16'd20000);
  wait_goes(1);
  first_go = ack_go_at;
  carried  = ctl_rcv_nxt[32*s+:32];
  commit_taken(s, OE_CLS_MSG, 3'd0, len, m_rcv[s], msg_take);
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, carried, ack_take);
  no_rise("stale message ahead of the pure ACK", first_go, last_frame + COMMAND_SHOWN);
  watch_check("stale message ahead of the pure ACK", 1);
  settle(s);

  // An ACK owed at once after a pure ACK took its number needs a second pure ACK. Its request
  // rises when the stale commit of the first is processed, not before.
  watch_start(s);
  peer_ack(s, snd_nxt[s] + 32'd1000, 16'd20000);
  wait_goes(1);
  first_go = ack_go_at;
  while (cyc < last_segment + OWE_SHOWN) step();
  take_ack_number(s, ack_take);
  carried = ctl_rcv_nxt[32*s+:32];
  peer_ack(s, snd_nxt[s] + 32'd1000, 16'd20000);
  owe_at = last_segment;
  while (cyc < owe_at + OWE_SHOWN + ACK_SLACK) step();
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, carried, ack_take);
  commit_at = last_frame;
  no_rise("pure ACK stale for a later ACK", first_go, commit_at);
  wait_goes(2);
  if (ack_go_at > commit_at + COMMAND_SHOWN + 1)
    fail($sformatf("the second pure ACK went at %0d, the stale commit was at %0d", ack_go_at,
                   commit_at));
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  watch_check("pure ACK stale for a later ACK", 2);
  settle(s);

  // A delayed ACK reaches its deadline while a segment that owes one at once is read in
  // stage 1. The request that rose must stay up for the pure ACK handed over.
  watch_start(s);
  peer_data(s, 100, 16'd20000);
  owe_at = last_segment;
  while (cyc < owe_at + csr_ack_delay + 1) step();
  peer_ack(s, snd_nxt[s] + 32'd1000, 16'd20000);
  if (last_segment != owe_at + csr_ack_delay + 1)
    fail($sformatf("the second segment was driven at %0d, not at %0d", last_segment,
                   owe_at + csr_ack_delay + 1));
  owe_at = last_segment;
  wait_goes(1);
  while (cyc < owe_at + OWE_SHOWN) step();
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  watch_check("deadline met in stage 1 of an ACK owed at once", 1);
  watch_on = 1'b0;
  settle(s);
endtask

// ACK REQUEST HELD BY A FRAME THAT CARRIES THE ACK
task automatic test_ack_held();
  int s;
  longint msg_take;
  longint ack_take;
  longint first_go;
  longint owe_at;
  longint abort_at;
  csr_ack_delay = 16'd10;
  s = NS - 1;
  open_session(s, 16'd20000);
  settle(s);
  fork
    watch_acks();
  join_none

  // A pure ACK handed over behind a message frame that took its number after the ACK became
  // owed. The message answers the first ACK before the pure ACK's first beat, and a second ACK
  // owed at once meanwhile is answered by the pure ACK, which takes the newer number.
  watch_start(s);
  watch_pause = 1'b1;
  peer_ack(s, snd_nxt[s] + 32'd1000, 16'd20000);
  while (!dut_req(s, OE_CTL_ACK) && cyc < last_segment + 20) step();
  take_ack_number(s, msg_take);
  go_now(s);
  first_go = ack_go_at;
  watch_pause = 1'b0;
  commit_taken(s, OE_CLS_MSG, 3'd0, 100, m_rcv[s], msg_take);
  wait_cycles(COMMAND_SHOWN);
  peer_ack(s, snd_nxt[s] + 32'd1000, 16'd20000);
  owe_at = last_segment;
  while (cyc < owe_at + OWE_SHOWN + ACK_SLACK) step();
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  no_rise("new ACK before the first beat of a pure ACK", first_go, last_frame + COMMAND_SHOWN);
  watch_check("new ACK before the first beat of a pure ACK", 1);
  settle(s);

  // A delayed ACK reaches its deadline while a message frame that took its number after the
  // ACK became owed is on the wire. The frame carries the ACK.
  watch_start(s);
  peer_data(s, 100, 16'd20000);
  owe_at = last_segment;
  while (cyc < owe_at + OWE_SHOWN) step();
  take_ack_number(s, msg_take);
  while (cyc < owe_at + csr_ack_delay + ACK_SLACK) step();
  commit_taken(s, OE_CLS_MSG, 3'd0, 100, m_rcv[s], msg_take);
  no_rise("delayed ACK carried by a frame on the wire", owe_at, last_frame + COMMAND_SHOWN);
  watch_check("delayed ACK carried by a frame on the wire", 0);
  settle(s);

  // The same frame ends unsent. The request rises at once, not before.
  watch_start(s);
  peer_data(s, 100, 16'd20000);
  owe_at = last_segment;
  while (cyc < owe_at + OWE_SHOWN) step();
  take_ack_number(s, msg_take);
  while (cyc < owe_at + csr_ack_delay + ACK_SLACK) step();
  abort_at = cyc;
  abort_taken(s);
  no_rise("delayed ACK behind a frame that ends unsent", owe_at, abort_at);
  wait_goes(1);
  if (ack_go_at < abort_at || ack_go_at > abort_at + 2)
    fail($sformatf("the pure ACK went at %0d, the frame on the wire ended unsent at %0d",
                   ack_go_at, abort_at));
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  watch_check("delayed ACK behind a frame that ends unsent", 1);
  settle(s);

  // An ACK owed at once, with a message frame taking its number between the write that owes
  // it and its deadline. The frame carries the ACK.
  watch_start(s);
  peer_ack(s, snd_nxt[s] + 32'd1000, 16'd20000);
  owe_at = last_segment;
  while (cyc < owe_at + OWE_SHOWN) step();
  take_ack_number(s, msg_take);
  wait_cycles(ACK_SLACK);
  commit_taken(s, OE_CLS_MSG, 3'd0, 100, m_rcv[s], msg_take);
  no_rise("ACK owed at once carried by a frame on the wire", owe_at, last_frame + COMMAND_SHOWN);
  watch_check("ACK owed at once carried by a frame on the wire", 0);
  watch_on = 1'b0;
  settle(s);
endtask

// EVERY KIND OF FRAME ANSWERS AN OWED ACK
// A frame of each kind takes its ACK number after the segment that owes an ACK and leaves
// sent, so no pure ACK may follow it. Either a delayed ACK reaches its deadline while the frame
// is on the wire, the request being down at the first beat, or an ACK owed at once has its
// request up at the first beat and the stand-in keeps its go back until the commit has landed.
// An RST leaves in CLOSED, where nothing is owed. A retransmission that ends with a bad word
// answers nothing.
typedef enum int {
  K_MSG,
  K_RTX,
  K_FIN,
  K_FIN_AGAIN,
  K_PROBE,
  K_RST
} carrier_e;

function automatic logic [2:0] carrier_kind(carrier_e k);
  case (k)
    K_FIN, K_FIN_AGAIN: return OE_CTL_FIN;
    K_PROBE: return OE_CTL_PROBE;
    K_RST: return OE_CTL_RST;
    default: return 3'd0;
  endcase
endfunction

// The go of a frame of the kind. A control frame waits for its request, as txsched does.
task automatic carrier_go(int s, carrier_e k);
  int waited;
  logic [2:0] kind;
  kind = carrier_kind(k);
  case (k)
    K_MSG: drive_go(s, OE_CLS_MSG, 3'd0);
    K_RTX: begin
      drive_go(s, OE_CLS_RTX, 3'd0);
      rtx_take = 1'b1;
      rtx_sess = 4'(s);
      rtx_open[s]++;
    end
    default: begin
      waited = 0;
      while (!(dut_req(s, kind) && !req_mask[s][kind]) && waited < 100) begin
        step();
        waited++;
      end
      if (waited >= 100) fail($sformatf("session %0d: %0s request never raised", s, k.name()));
      req_mask[s][kind]   = 1'b1;
      req_served[s][kind] = cyc + 64'd1_000_000;
      drive_go(s, OE_CLS_CTL, kind);
    end
  endcase
  step();
endtask

task automatic carrier_end(int s, carrier_e k, logic [31:0] ack, longint taken_at,
                           rtx_fate_e fate = RTX_SENT);
  case (k)
    K_MSG: commit_taken(s, OE_CLS_MSG, 3'd0, 100, ack, taken_at);
    K_RTX: begin
      while (frame_held(s)) step();
      rtx_at_t(s, fate, ack, taken_at);
      step();
    end
    default: begin
      commit_taken(s, OE_CLS_CTL, carrier_kind(k), 0, ack, taken_at);
      req_served[s][carrier_kind(k)] = last_frame;
    end
  endcase
endtask

// A pure ACK handed over where none was expected is still sent, so that its hold ends and the
// next part starts clean.
task automatic send_stray_ack(int s);
  longint ack_take;
  if (!pure_out[s]) return;
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  wait_cycles(COMMAND_SHOWN);
endtask

task automatic answer_part(int s, carrier_e k, bit at_once);
  string part;
  longint owe_at;
  longint taken_at;
  longint end_at;
  logic [31:0] ack;
  part = $sformatf("%0s with %0s", k.name(), at_once ? "an ACK owed at once" : "a delayed ACK");
  watch_start(s);
  watch_pause = at_once;
  if (at_once) peer_ack(s, snd_nxt[s] + 32'd1000, m_wnd[s]);
  else peer_data(s, 100, m_wnd[s]);
  owe_at = last_segment;
  if (k == K_RST) drive_command(s, OE_CMD_ABORT);
  carrier_go(s, k);
  if (at_once) begin
    while (!dut_req(s, OE_CTL_ACK) && cyc < owe_at + OWE_SHOWN + ACK_SLACK) step();
    if (!dut_req(s, OE_CTL_ACK)) fail($sformatf("%0s: the ACK request never rose", part));
  end
  while (cyc < owe_at + OWE_SHOWN) step();
  if (!at_once && k != K_RST && cyc + 2 >= owe_at + csr_ack_delay)
    fail($sformatf("%0s: the first beat at %0d is not before the deadline", part, cyc));
  ack = ctl_rcv_nxt[32*s+:32];
  take_ack_number(s, taken_at);
  if (at_once) wait_cycles(2);
  else while (cyc < owe_at + csr_ack_delay + ACK_SLACK) step();
  carrier_end(s, k, ack, taken_at);
  end_at = last_frame;
  while (cyc < end_at + COMMAND_SHOWN) step();
  watch_pause = 1'b0;
  no_rise(part, at_once ? taken_at : owe_at, end_at + COMMAND_SHOWN);
  watch_check(part, 0);
  watch_on = 1'b0;
  send_stray_ack(s);
endtask

// The retransmission ends with a bad word: the request rises at its T, not before.
task automatic unsent_part(int s);
  string part;
  longint owe_at;
  longint taken_at;
  longint end_at;
  longint ack_take;
  part = "RTX with a bad word";
  watch_start(s);
  peer_data(s, 100, m_wnd[s]);
  owe_at = last_segment;
  carrier_go(s, K_RTX);
  while (cyc < owe_at + OWE_SHOWN) step();
  take_ack_number(s, taken_at);
  while (cyc < owe_at + csr_ack_delay + ACK_SLACK) step();
  end_at = cyc;
  carrier_end(s, K_RTX, ctl_rcv_nxt[32*s+:32], taken_at, RTX_PARITY);
  no_rise(part, owe_at, end_at);
  wait_goes(1);
  if (ack_go_at < end_at || ack_go_at > end_at + 2)
    fail($sformatf("the pure ACK went at %0d, the retransmission ended unsent at %0d", ack_go_at,
                   end_at));
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  watch_check(part, 1);
  watch_on = 1'b0;
endtask

// A pure ACK that takes its number after the segment answers alone.
task automatic pure_part(int s);
  longint owe_at;
  longint ack_take;
  watch_start(s);
  peer_ack(s, snd_nxt[s] + 32'd1000, m_wnd[s]);
  owe_at = last_segment;
  wait_goes(1);
  while (cyc < owe_at + OWE_SHOWN) step();
  take_ack_number(s, ack_take);
  commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
  no_rise("pure ACK", ack_go_at, last_frame + COMMAND_SHOWN);
  watch_check("pure ACK", 1);
  watch_on = 1'b0;
endtask

task automatic test_ack_answered();
  int s;
  csr_ack_delay = 16'd30;
  s = 0;
  open_session(s, 16'd20000);
  settle(s);
  fork
    watch_acks();
  join_none

  // messages and retransmissions, with data in flight for the latter
  answer_part(s, K_MSG, 1'b0);
  answer_part(s, K_MSG, 1'b1);
  answer_part(s, K_RTX, 1'b0);
  answer_part(s, K_RTX, 1'b1);
  unsent_part(s);
  pure_part(s);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);

  // the first FIN, then the RST of an abort
  drive_command(s, OE_CMD_CLOSE);
  answer_part(s, K_FIN, 1'b0);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);
  expect_state(s, OE_ST_FIN_WAIT_2);
  answer_part(s, K_RST, 1'b0);
  settle(s);

  // Window probes and the FIN sent again need expiries, so RTO_INIT is 400 cycles from here.
  set_timers(3, 100, 100, 250, 8, 1000);
  open_session(s, 16'd0);
  wait_expiry(s);
  answer_part(s, K_PROBE, 1'b0);
  wait_expiry(s);
  answer_part(s, K_PROBE, 1'b1);
  peer_ack(s, m_una[s], 16'd20000);
  settle(s);

  make_closed(s);
  open_session(s, 16'd20000);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  answer_part(s, K_FIN_AGAIN, 1'b0);
  wait_expiry(s);
  answer_part(s, K_FIN_AGAIN, 1'b1);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);
  expect_state(s, OE_ST_FIN_WAIT_2);
endtask

// A FRAME TAKES ITS ACK NUMBER WHILE THE REQUEST IS UP
// The frame is handed over before the ACK request rises and waits in the framer, so the piped
// stand-in gives no go until its first beat. It then takes its ACK number either in the cycle a
// delayed ACK's request rises or some cycles after the request of an ACK owed at once rose. The
// frame answers the ACK, so the request must be down from the take and no pure ACK may follow.
// A frame that ends unsent lets the request rise in the cycle after its T, and the pure ACK
// then has its go two cycles later.
task automatic carried_part(int s, carrier_e k, bit at_once, bit unsent = 1'b0);
  string part;
  longint owe_at;
  longint taken_at;
  longint end_at;
  longint ack_take;
  logic [31:0] ack;
  part = $sformatf("%0s%0s with %0s", k.name(), unsent ? " ending unsent" : "",
                   at_once ? "an ACK owed at once" : "a delayed ACK at its deadline");
  watch_start(s);
  watch_piped = 1'b1;
  if (at_once) peer_ack(s, snd_nxt[s] + 32'd1000, m_wnd[s]);
  else peer_data(s, 100, m_wnd[s]);
  owe_at = last_segment;
  carrier_go(s, k);
  while (!dut_req(s, OE_CTL_ACK) &&
         cyc < owe_at + (at_once ? OWE_SHOWN : csr_ack_delay) + ACK_SLACK)
    step();
  if (!dut_req(s, OE_CTL_ACK)) begin
    fail($sformatf("%0s: the ACK request never rose", part));
    return;
  end
  if (at_once) begin
    wait_cycles(3);
    while (cyc < owe_at + OWE_SHOWN) step();
    hit(C_TAKE_UNDER_REQ);
  end else begin
    hit(C_TAKE_AT_RISE);
  end
  if (!dut_req(s, OE_CTL_ACK)) fail($sformatf("%0s: the request fell before the take", part));
  ack = ctl_rcv_nxt[32*s+:32];
  watch_ready_at = cyc;
  take_ack_number(s, taken_at);
  wait_cycles(4);
  if (unsent) begin
    if (k == K_MSG) begin
      while (frame_held(s)) step();
      abort_taken(s);
    end else begin
      carrier_end(s, k, ack, taken_at, RTX_PARITY);
    end
    end_at = last_frame;
    no_rise(part, taken_at, end_at);
    wait_goes(1);
    if (ack_go_at != end_at + 3)
      fail($sformatf("%0s: the pure ACK went at %0d, expected %0d after the T at %0d", part,
                     ack_go_at, end_at + 3, end_at));
    take_ack_number(s, ack_take);
    commit_taken(s, OE_CLS_CTL, OE_CTL_ACK, 0, ctl_rcv_nxt[32*s+:32], ack_take);
    watch_check(part, 1);
  end else begin
    carrier_end(s, k, ack, taken_at);
    end_at = last_frame;
    while (cyc < end_at + COMMAND_SHOWN) step();
    no_rise(part, taken_at, end_at + COMMAND_SHOWN);
    watch_check(part, 0);
  end
  watch_on = 1'b0;
  send_stray_ack(s);
endtask

task automatic test_ack_carried_up();
  int s;
  csr_ack_delay = 16'd30;
  s = NS - 1;
  open_session(s, 16'd20000);
  settle(s);
  fork
    watch_acks();
  join_none

  // messages and retransmissions, sent and unsent
  carried_part(s, K_MSG, 1'b0);
  carried_part(s, K_MSG, 1'b1);
  carried_part(s, K_RTX, 1'b0);
  carried_part(s, K_RTX, 1'b1);
  carried_part(s, K_MSG, 1'b1, 1'b1);
  carried_part(s, K_RTX, 1'b1, 1'b1);
  carried_part(s, K_RTX, 1'b0, 1'b1);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);

  // the first FIN
  drive_command(s, OE_CMD_CLOSE);
  carried_part(s, K_FIN, 1'b1);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);
  expect_state(s, OE_ST_FIN_WAIT_2);

  // window probes and the FIN sent again, after expiries
  set_timers(3, 100, 100, 250, 8, 1000);
  open_session(s, 16'd0);
  wait_expiry(s);
  carried_part(s, K_PROBE, 1'b0);
  wait_expiry(s);
  carried_part(s, K_PROBE, 1'b1);
  peer_ack(s, m_una[s], 16'd20000);
  settle(s);

  make_closed(s);
  open_session(s, 16'd20000);
  drive_command(s, OE_CMD_CLOSE);
  serve(s, OE_CTL_FIN);
  wait_expiry(s);
  carried_part(s, K_FIN_AGAIN, 1'b0);
  wait_expiry(s);
  carried_part(s, K_FIN_AGAIN, 1'b1);
  peer_ack(s, snd_nxt[s], 16'd20000);
  settle(s);
  expect_state(s, OE_ST_FIN_WAIT_2);
endtask

// END OF RUN
task automatic drain();
  int missing;
  wait_cycles(SETTLE + 2 * SLACK);
  for (int s = 0; s < NS; s++) if (settled(s)) check_view(s);
  if (dlv_exp.size() != 0) fail($sformatf("%0d delivery commands missing", dlv_exp.size()));
  missing = 0;
  for (int s = 0; s < NS; s++) begin
    if (ev_exp[s].size() != 0)
      fail($sformatf("session %0d: %0d events missing, first %0d", s, ev_exp[s].size(), ev_exp[s][0]
           ));
  end
  if (got_drops < drops_lo || got_drops > drops_hi)
    fail($sformatf("%0d segment drops counted, expected %0d to %0d", got_drops, drops_lo, drops_hi
         ));
endtask

// Cover points that a test fails without.
function automatic bit required(cover_e point);
  case (test_name)
    "mixed", "delay", "short", "reset":
    return point <= C_SPACING_2 || point == C_RESET && test_name == "reset";
    "close":
    return point inside {C_CLOSE_EST, C_CLOSE_BUSY, C_CLOSE_CW, C_CLOSE_SYN_SENT, C_CLOSE_IGNORED,
                         C_FIN_SENT, C_FW2, C_CLOSING, C_TW_FROM_FW1, C_TW_FROM_FW2,
                         C_TW_FROM_CLOSING, C_LAST_ACK_CLOSED, C_TW_EXPIRY, C_PEER_FIN,
                         C_FIN_AGAIN, C_LATE_PAYLOAD};
    "abort":
    return point inside {C_ABORT, C_ABORT_SYN_SENT, C_PARITY_RESET, C_RST_SENT,
                                  C_RST_CLEARED_BY_OPEN};
    "rst5961":
    return point inside {C_RST_CLOSE, C_RST_CHALLENGE, C_RST_OUTSIDE, C_RST_CLOSED, C_RST_SYN_SENT,
                         C_RST_SYN_SENT_BAD, C_SYN_CHALLENGE};
    "rto":
    return point inside {C_RTO_EXPIRY, C_RTO_BACKOFF_MAX, C_RETRY_RESET, C_COUNT_CLEARED,
                         C_FIN_EXPIRY};
    "rtt_karn":
    return point inside {C_RTT_SAMPLE, C_KARN_DROP, C_RTO_EXPIRY, C_RTX_SENT, C_SAMPLE_AFTER_EXPIRY};
    "rto_crossed": return point inside {C_RTT_SAMPLE, C_RTO_EXPIRY, C_RTO_BACKOFF_MAX};
    "fin_race": return point inside {C_FIN_RACE, C_FW2, C_LAST_ACK_CLOSED};
    "ack_once": return point inside {C_ACK_BEYOND, C_STALE_ACK, C_PURE_ACK};
    "karn_offered":
    return point inside {C_RTT_SAMPLE, C_KARN_DROP, C_KARN_KEPT, C_RTO_EXPIRY, C_RTX_SENT};
    "ack_held": return point inside {C_ACK_BEYOND, C_PURE_ACK, C_COMMIT_CLEARS, C_DATA_IN_ORDER};
    "ack_answered":
    return point inside {C_COMMIT_CLEARS, C_RTX_CLEARS, C_RTX_UNSENT_OWED, C_PURE_ACK, C_FIN_SENT,
                         C_FIN_EXPIRY, C_PROBE, C_RST_SENT};
    "ack_carried_up":
    return point inside {C_TAKE_AT_RISE, C_TAKE_UNDER_REQ, C_COMMIT_CLEARS, C_RTX_CLEARS,
                         C_RTX_UNSENT_OWED, C_PURE_ACK, C_FIN_SENT, C_FIN_EXPIRY, C_PROBE};
    "fast_rtx": return point inside {C_FAST_RTX};
    "syn_retry": return point inside {C_SYN_EXPIRY, C_OPEN_FAILED};
    "synack_early":
    return point inside {C_SYNACK_EARLY, C_RST_EARLY, C_OPENED, C_RST_SYN_SENT, C_SYN_EXPIRY};
    "e5_probe":
    return point inside {C_PROBE, C_PROBE_ANSWERED, C_PROBE_STOPPED, C_PROBE_RESET, C_RTO_BACKOFF_MAX};
    "proto":
    return point inside {C_OPENED, C_PEER_FIN, C_FIN_SENT, C_RST_CLOSE, C_RST_CHALLENGE, C_ABORT,
                         C_PARITY_RESET, C_RTO_EXPIRY, C_TW_EXPIRY, C_CLOSE_BUSY,
                         C_SYN_CHALLENGE, C_DATA_IN_ORDER};
    // resets cut most timers short
    "proto_reset":
    return point inside {C_RESET, C_OPENED, C_PEER_FIN, C_FIN_SENT, C_ABORT, C_PARITY_RESET,
                         C_RST_CLOSE, C_DATA_IN_ORDER};
    default: return 1'b0;
  endcase
endfunction

initial begin
  bit directed;
  fail_total = 0;
  checks = 0;
  events_driven = 0;
  resets_done = 0;
  monitor_on = 1'b0;
  drops_lo = 0;
  drops_hi = 0;
  got_drops = 0;
  ack_after_commit = 1'b0;
  idle_inputs();
  if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
  trace = $test$plusargs("trace");
  run_events = 2000;
  void'($value$plusargs("events=%d", run_events));
  configure();
  sessions_used = NS;
  if (test_name == "proto" || test_name == "proto_reset") begin
    set_timers($urandom_range(0, 3), $urandom_range(20, 60), $urandom_range(4, 10), $urandom_range(
               80, 200), $urandom_range(2, 6), $urandom_range(10, 40));
    csr_ack_delay = 16'($urandom_range(2, 20));
  end
  $display("test %0s, %0d sessions, ACK_DELAY %0d, PRESCALE %0d, RTO %0d/%0d/%0d, RETRY_MAX %0d",
           test_name, NS, csr_ack_delay, csr_prescale, csr_rto_init, csr_rto_min, csr_rto_max,
           csr_retry_max);

  // reset is asserted by an edge so that it acts whatever the start state
  #1 rst_n = 1'b1;
  #1 rst_n = 1'b0;
  monitor_on = 1'b1;
  reset_dut(4);
  last_event   = 0;
  last_segment = 0;
  last_frame   = 0;
  wait_cycles(SEG_GAP);

  directed = 1'b1;
  case (test_name)
    "close": test_close();
    "abort": test_abort();
    "rst5961": test_rst5961();
    "rto": test_rto();
    "rtt_karn": test_rtt_karn();
    "rto_crossed": test_rto_crossed();
    "fast_rtx": test_fast_rtx();
    "syn_retry": test_syn_retry();
    "synack_early": test_synack_early();
    "e5_probe": test_e5_probe();
    "fin_race": test_fin_race();
    "ack_once": test_ack_once();
    "ack_held": test_ack_held();
    "ack_answered": test_ack_answered();
    "ack_carried_up": test_ack_carried_up();
    "karn_offered": test_karn_offered();
    "proto", "proto_reset": begin
      directed = 1'b0;
      guard_expiry = 1'b1;
      run_random(1'b1);
    end
    default: begin
      directed = 1'b0;
      run_random(1'b0);
    end
  endcase
  drain();

  $display("sptr_oe_ctl: %0d events driven, %0d checks, %0d drops, %0d resets", events_driven,
           checks, got_drops, resets_done);
  for (int c = 0; c < C_COUNT; c++) begin
    cover_e point;
    point = cover_e'(c);
    $display("  cover %0s: %0d", point.name(), cover_hits[c]);
    if (cover_hits[c] == 0 && required(point)) begin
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
  repeat (run_events * 60 + 200_000) @(posedge clk);
  $error("watchdog: the bench did not finish in time");
  $display("TEST FAILED by the watchdog");
  $finish;
end
