// START OF A RUN

task automatic tb_init();
  n_err          = 0;
  cyc            <= 0;
  rst_n          = 1'b1;
  in_reset       = 1'b0;
  n_resets       = 0;
  s_app_tvalid   <= 1'b0;
  s_app_tdata    <= '0;
  s_app_tkeep    <= '0;
  s_app_tlast    <= 1'b0;
  s_app_tuser    <= '0;
  s_vrd_tvalid   <= 1'b0;
  s_vrd_tdata    <= '0;
  s_mac_tvalid   <= 1'b0;
  s_mac_tdata    <= '0;
  s_mac_tkeep    <= '0;
  s_mac_tlast    <= 1'b0;
  s_mac_tuser    <= 1'b0;
  s_host_tvalid  <= 1'b0;
  s_host_tdata   <= '0;
  s_host_tkeep   <= '0;
  s_host_tlast   <= 1'b0;
  m_sts_tready   <= 1'b0;
  m_mac_tready   <= 1'b0;
  m_rx_tready    <= 1'b0;
  m_host_tready  <= 1'b0;
  s_axil_awaddr  = '0;
  s_axil_awvalid = 1'b0;
  s_axil_wdata   = '0;
  s_axil_wstrb   = '0;
  s_axil_wvalid  = 1'b0;
  s_axil_bready  = 1'b0;
  s_axil_araddr  = '0;
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b0;
  axil_busy      = 0;
  sts_mode       = BP_READY;
  rx_mode        = BP_READY;
  sts_pct        = 0;
  rx_pct         = 0;
  mac_pace_off   = 0;
  mac_last_hold  = 0;
  host_mode      = BP_READY;
  host_pct       = 0;
  hrx_parity_ok  = 0;
  host_drop_ok   = 0;
  host_tx_bad_ok = 0;
  rx_parity_ok   = 0;
  rxd_enable     = 1;
  rxd_gap_pct    = 0;
  rxd_run_max    = 0;
  b2b_check      = 0;
  b2b_gaps       = 0;
  b2b_samples    = 0;
  lat_plain_n    = 0;
  lat_spec_n     = 0;
  n_records      = 0;
  n_host_frames  = 0;
  mtx_frames     = 0;
  mtx_aborted    = 0;
  mtx_busy_cycles = 0;
  rxd_frames     = 0;
  rxd_data_frames = 0;
  rxd_error_frames = 0;
  rxd_corrupt_frames = 0;
  sts_wait       = 0;
  rx_room_checked = 0;
  space_check    = 1;
  rx_wait        = 0;
  model_errors_seen = 0;
  last_progress  = 0;
  wd_limit       = 20000;
  if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 100;
  max_cycles     = 3_000_000;
  local_mac      = 48'h02_50_54_52_00_01;
  local_ip       = 32'h0A00_0001;
  foreach (outcome_count[i]) outcome_count[i] = 0;
  foreach (mtx_class_count[i]) mtx_class_count[i] = 0;
  for (int s = 0; s < 16; s++) begin
    rx_packets[s] = 0;
    rx_session_frames[s] = 0;
    sess_lport[s] = 40000 + s;
    sess_rport[s] = 9100 + s;
    sess_rip[s]   = 32'h0A00_0100 + s + 1;
    sess_rmac[s]  = 48'h02_56_45_4E_00_00 + s;
    venue_mss[s]  = 1460;
    venue_window[s] = 65535;
    sess_inflight[s] = 16'hFFFF;
    ack_frames[s] = 0;
  end
  flush_tb_state();
endtask

// REGISTER PORT

task automatic axil_lock();
  while (axil_busy) @(posedge clk);
  axil_busy = 1;
endtask

task automatic axil_write(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp,
                          output longint hcyc);
  bit aw_done, w_done;
  axil_lock();
  s_axil_awaddr  <= addr;
  s_axil_awvalid <= 1;
  s_axil_wdata   <= data;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1;
  s_axil_bready  <= 1;
  aw_done = 0;
  w_done  = 0;
  hcyc    = -1;
  resp    = 2'b11;
  while (!(aw_done && w_done) && rst_n) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      s_axil_wvalid <= 0;
    end
  end
  hcyc = cyc;
  while (rst_n) begin
    if (s_axil_bvalid && s_axil_bready) begin
      resp = s_axil_bresp;
      break;
    end
    @(posedge clk);
  end
  if (rst_n) @(posedge clk);
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  s_axil_bready  <= 0;
  axil_busy = 0;
endtask

task automatic axil_read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                         output longint arcyc);
  axil_lock();
  s_axil_araddr  <= addr;
  s_axil_arvalid <= 1;
  s_axil_rready  <= 1;
  arcyc = -1;
  data  = 0;
  resp  = 2'b11;
  while (rst_n) begin
    @(posedge clk);
    if (s_axil_arvalid && s_axil_arready) begin
      arcyc = cyc;
      s_axil_arvalid <= 0;
      break;
    end
  end
  while (rst_n) begin
    if (s_axil_rvalid && s_axil_rready && cyc > arcyc) begin
      data = s_axil_rdata;
      resp = s_axil_rresp;
      reg_read_model(addr, data);
      break;
    end
    @(posedge clk);
  end
  if (rst_n) @(posedge clk);
  s_axil_arvalid <= 0;
  s_axil_rready  <= 0;
  axil_busy = 0;
endtask

// Every register read goes to the model, which knows the values the specification allows at
// that cycle; EVENT reads are checked as events.
task automatic reg_read_model(bit [11:0] addr, bit [31:0] data);
  int unsigned expected;
  int ok;
  if (addr == OE_REG_EVENT) begin
    if (data[OE_EVW_VALID]) cover_hit($sformatf("cp_event_%s", event_name(data[OE_EVW_CODE_LSB+:4])));
    ok = sptr_oe_event(data, cyc, expected);
    if (!ok)
      tb_fail($sformatf("EVENT reads %h at cycle %0d, the model expects %h", data, cyc, expected));
  end else begin
    ok = sptr_oe_reg_read(addr, data, cyc, expected);
    if (!ok)
      tb_fail($sformatf("register %03h reads %h at cycle %0d, the model expects %h", addr, data,
                        cyc, expected));
  end
endtask

task automatic reg_wr(bit [11:0] addr, int unsigned data);
  bit [1:0] resp;
  longint h;
  axil_write(addr, data, resp, h);
  if ($test$plusargs("trace")) $display("trace: write %h to %03h taken at %0d", data, addr, h);
  if (rst_n && resp !== 2'b00)
    tb_fail($sformatf("write of %h to %03h: response %b", data, addr, resp));
  if (addr == OE_REG_SPEC_DELAY) spec_delay = data & 8'hFF;
  if (addr == OE_REG_ACK_DELAY) ack_delay = data & 16'hFFFF;
  if (addr == OE_REG_MAC_RATE) tb_mac_rate = data & 16'hFFFF;
  if (addr == OE_REG_CONTROL) tx_enabled = data[OE_CTRL_TX_EN];
endtask

task automatic reg_rd(bit [11:0] addr, output int unsigned data);
  bit [1:0] resp;
  bit [31:0] d;
  longint c;
  axil_read(addr, d, resp, c);
  data = d;
  if (rst_n && resp !== 2'b00) tb_fail($sformatf("read of %03h: response %b", addr, resp));
endtask

task automatic reg_check(bit [11:0] addr, int unsigned mask, int unsigned expected, string what);
  int unsigned d;
  reg_rd(addr, d);
  if ((d & mask) !== (expected & mask))
    tb_fail($sformatf("%s: register %03h reads %h, expected %h under mask %h", what, addr, d,
                      expected, mask));
endtask

function automatic bit [11:0] sreg(int s, bit [5:0] offset);
  return OE_REG_SESSION + 64 * s + offset;
endfunction

// SESSIONS

task automatic config_global();
  reg_wr(OE_REG_LOCAL_MAC_HI, local_mac[47:32]);
  reg_wr(OE_REG_LOCAL_MAC_LO, local_mac[31:0]);
  reg_wr(OE_REG_LOCAL_IP, local_ip);
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
  reg_wr(OE_REG_IRQ_ENABLE, 1);
endtask

task automatic config_session(int s, int unsigned iss, int rcv_wnd, int inflight);
  sess_iss[s] = iss;
  sess_rcv_wnd[s] = rcv_wnd;
  reg_wr(sreg(s, OE_SR_REMOTE_MAC_HI), sess_rmac[s][47:32]);
  reg_wr(sreg(s, OE_SR_REMOTE_MAC_LO), sess_rmac[s][31:0]);
  reg_wr(sreg(s, OE_SR_REMOTE_IP), sess_rip[s]);
  reg_wr(sreg(s, OE_SR_PORTS), {sess_lport[s][15:0], sess_rport[s][15:0]});
  reg_wr(sreg(s, OE_SR_ISS), iss);
  reg_wr(sreg(s, OE_SR_RCV_WND), rcv_wnd);
  reg_wr(sreg(s, OE_SR_INFLIGHT), inflight);
  reg_wr(sreg(s, OE_SR_CFG), 1 << OE_SR_CFG_SEND_EN);
endtask

// Open every session below count: the venue listens, the engine opens, and each session
// must reach ESTABLISHED with its OPENED event.
task automatic open_sessions(int count, int rcv_wnd = 65535);
  int unsigned d;
  int opened[16];
  int n_open, tries;
  config_global();
  for (int s = 0; s < count; s++) begin
    int unsigned iss, viss;
    iss  = $urandom;
    viss = $urandom;
    if (s == 1) iss = 32'hFFFF_FF00;  // the sequence space wraps early on this session
    if (s == 2) viss = 32'hFFFF_FFF0;
    config_session(s, iss, rcv_wnd, sess_inflight[s]);
    sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], viss, venue_mss[s],
                     venue_window[s]);
    opened[s] = 0;
  end
  for (int s = 0; s < count; s++) begin
    sess_known[s] = 0;
    reg_wr(sreg(s, OE_SR_COMMAND), OE_CMD_OPEN);
  end

  // events and states
  n_open = 0;
  tries = 0;
  while (n_open < count && tries < 2000 && rst_n) begin
    reg_rd(OE_REG_EVENT, d);
    tries++;
    if (!d[OE_EVW_VALID]) begin
      repeat (16) @(posedge clk);
      continue;
    end
    if (d[3:0] != OE_EV_OPENED || d[11:8] >= count)
      tb_fail($sformatf("open: event %h, expected OPENED", d));
    else if (opened[d[11:8]]) tb_fail($sformatf("open: second OPENED event of session %0d", d[11:8]));
    else begin
      opened[d[11:8]] = 1;
      cover_hit("c_session_opened");
      n_open++;
    end
  end
  if (n_open < count) tb_fail($sformatf("open: %0d of %0d sessions raised OPENED", n_open, count));
  for (int s = 0; s < count; s++) begin
    reg_check(sreg(s, OE_SR_STATE), 32'hF, OE_ST_ESTABLISHED, $sformatf("session %0d state", s));
    reg_check(sreg(s, OE_SR_SND_NXT), 32'hFFFF_FFFF, sess_iss[s] + 1,
              $sformatf("session %0d SND_NXT", s));
    reg_check(sreg(s, OE_SR_SND_UNA), 32'hFFFF_FFFF, sess_iss[s] + 1,
              $sformatf("session %0d SND_UNA", s));
    if (rx_base_known[s])
      reg_check(sreg(s, OE_SR_RCV_NXT), 32'hFFFF_FFFF, venue_iss[s] + 1,
                $sformatf("session %0d RCV_NXT", s));
    else tb_fail($sformatf("session %0d: no SYN-ACK seen on s_mac", s));
    reg_check(sreg(s, OE_SR_WINDOW), 32'hFFFF_FFFF, {venue_mss[s][15:0], venue_window[s][15:0]},
              $sformatf("session %0d WINDOW", s));
    if (sptr_oe_m_state(s) != OE_ST_ESTABLISHED)
      tb_fail($sformatf("session %0d: model state %0d", s, sptr_oe_m_state(s)));
    sent_seq_next[s] = sess_iss[s] + 1;
    frame_seq_next[s] = sess_iss[s] + 1;
    sess_known[s] = 1;
  end
endtask

// MESSAGES

int msg_ids;

function automatic oe_msg new_msg(int s, bit spec, int length);
  oe_msg m;
  m = new();
  m.id = msg_ids++;
  m.session = s;
  m.spec = spec;
  m.stated = length;
  m.tag = $urandom & 16'hFFFF;
  for (int i = 0; i < length; i++) m.payload.push_back($urandom);
  return m;
endfunction

// Beats from the payload; gap_pct spreads idle cycles, stall puts a long one before a beat.
function automatic void build_beats(oe_msg m, int gap_pct = 0, int stall_beat = -1,
                                    int stall_len = 0);
  int n;
  n = (m.payload.size() + 7) / 8;
  if (n == 0) n = 1;
  m.beat_data.delete();
  m.beat_keep.delete();
  m.beat_last.delete();
  m.beat_gap.delete();
  for (int b = 0; b < n; b++) begin
    bit [63:0] d;
    bit [7:0] k;
    int g;
    d = 0;
    k = 0;
    for (int i = 0; i < 8; i++)
      if (8 * b + i < m.payload.size()) begin
        d[8*i+:8] = m.payload[8*b+i];
        k[i] = 1;
      end
    g = 0;
    if (gap_pct > 0 && ($urandom % 100) < gap_pct) g = 1 + $urandom % 4;
    if (b == stall_beat) g = stall_len;
    m.beat_data.push_back(d);
    m.beat_keep.push_back(k);
    m.beat_last.push_back(b == n - 1);
    m.beat_gap.push_back(g);
  end
endfunction

task automatic send(oe_msg m);
  msgs.push_back(m);
endtask

// A verdict of a speculative message, queued in message order
task automatic give_verdict(oe_msg m, bit send_it, int mode, int param, bit wrong_tag = 0);
  oe_vrd v;
  v = new();
  v.msg = m;
  v.data = 0;
  v.data[15:0] = wrong_tag ? m.tag[15:0] ^ 16'h5A5A : m.tag[15:0];
  v.data[OE_VRD_SEND_BIT] = send_it;
  v.data[23:17] = $urandom;
  v.mode = mode;
  v.param = param;
  v.queued = cyc;
  vrd_q.push_back(v);
endtask

// Plain or speculative message of random length with its verdict
task automatic send_msg(int s, bit spec, int length, int gap_pct = 0, bit send_it = 1,
                        int vmode = VM_FIXED, int vparam = 48, bit wrong_tag = 0);
  oe_msg m;
  m = new_msg(s, spec, length);
  build_beats(m, gap_pct);
  send(m);
  if (spec) give_verdict(m, send_it, vmode, vparam, wrong_tag);
endtask

function automatic int rand_length();
  case ($urandom % 8)
    0: return 1 + $urandom % 16;
    1: return 500 + $urandom % 13;
    default: return 1 + $urandom % 512;
  endcase
endfunction

// WAITING

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Every message driven and resolved, every verdict taken
task automatic wait_records();
  while (rst_n && (drv_idx < msgs.size() || sts_idx < msgs.size() || vrd_q.size() > 0 ||
         app_cur != null))
    @(posedge clk);
endtask

// Settled from the ports and the venue: every SENT byte received and acknowledged by the
// venue, every venue byte acknowledged by the engine.
function automatic bit sessions_settled();
  for (int s = 0; s < SESSIONS; s++) begin
    if (sess_known[s] != 1) continue;
    if (sptr_oe_v_rx_length(s) != sent_bytes(s) || venue_ack[s] != sent_seq_next[s]) return 0;
    if (sptr_oe_v_tx_acked(s) != sptr_oe_v_tx_length(s)) return 0;
  end
  return 1;
endfunction

function automatic int sent_bytes(int s);
  int n;
  n = 0;
  for (int i = 0; i < sent_list[s].size(); i++) n += sent_list[s][i].payload.size();
  return n;
endfunction

// Bytes acknowledged and delivered so far in both directions, to tell slow recovery from none
function automatic longint stream_progress();
  longint total;
  total = 0;
  for (int s = 0; s < SESSIONS; s++)
    total += longint'(sptr_oe_v_tx_acked(s)) + sptr_oe_v_rx_length(s) + rx_delivered[s];
  return total;
endfunction

// Traffic stopped: records in, every byte acknowledged both ways, and both links quiet for
// longer than the ACK delay. It fails once 200,000 cycles pass without a byte acknowledged or
// delivered either way, or 2,000,000 in all, because a venue that loses a segment may take
// many of its own timeouts to fill the hole.
task automatic wait_quiet();
  int quiet;
  longint start, moved, progress;
  wait_records();
  quiet = 0;
  start = cyc;
  moved = cyc;
  progress = stream_progress();
  while (rst_n && quiet < ack_delay + 64) begin
    @(posedge clk);
    if (mtx_in_frame || m_mac_tvalid || rxd_n != 0 || m_rx_tvalid || !sessions_settled())
      quiet = 0;
    else quiet++;
    if ((cyc & 255) == 0 && stream_progress() != progress) begin
      progress = stream_progress();
      moved = cyc;
    end
    if (cyc - moved > 200_000 || cyc - start > 2_000_000) begin
      tb_fail($sformatf("traffic not settled %0d cycles after the last record, %0d after the last byte acknowledged or delivered",
                        cyc - start, cyc - moved));
      for (int s = 0; s < SESSIONS; s++)
        if (sess_known[s] == 1)
          $display("session %0d: SENT %0d bytes, venue received %0d, venue sent %0d, acknowledged %0d",
                   s, sent_bytes(s), sptr_oe_v_rx_length(s), sptr_oe_v_tx_length(s),
                   sptr_oe_v_tx_acked(s));
      return;
    end
  end
endtask

// RESET IN TRAFFIC

// rst_n falls between edges and rises between edges; the register port is given a write and a
// read in the first cycle after it.
task automatic pulse_reset(int cycles, output longint first_cyc);
  #2;
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #3;
  rst_n = 1'b1;
  first_cyc = cyc + 1;
endtask

// END OF A TEST

task automatic venue_compare();
  for (int s = 0; s < SESSIONS; s++) begin
    int offset, vlen;
    if (sess_known[s] != 1 && sess_known[s] != 3) continue;
    vlen = sptr_oe_v_rx_length(s);
    offset = 0;
    for (int i = 0; i < sent_list[s].size(); i++) begin
      oe_msg m;
      m = sent_list[s][i];
      foreach (m.payload[b]) begin
        if (offset >= vlen) break;
        if (sptr_oe_v_rx_byte(s, offset) != m.payload[b]) begin
          tb_fail($sformatf("venue: session %0d byte %0d is %h, message %0d byte %0d is %h", s,
                            offset, sptr_oe_v_rx_byte(s, offset), m.id, b, m.payload[b]));
          return;
        end
        offset++;
      end
      if (!m.framed) tb_fail($sformatf("message %0d SENT with no frame seen", m.id));
    end
    if (sess_known[s] == 3) continue;
    if (offset != vlen)
      tb_fail($sformatf("venue: session %0d received %0d bytes, its SENT messages hold %0d", s,
                        vlen, offset));
    if (rx_delivered[s] != sptr_oe_v_tx_length(s))
      tb_fail($sformatf("m_rx: session %0d delivered %0d bytes, the venue sent %0d", s,
                        rx_delivered[s], sptr_oe_v_tx_length(s)));
  end
endtask

task automatic report_targets();
  if (lat_plain_n > 0)
    $display("target plain latency: %0d messages, first frame beat %0d to %0d cycles after the last beat, spread %0d (exactly %0d required): %s",
             lat_plain_n, lat_plain_min, lat_plain_max, lat_plain_max - lat_plain_min,
             OE_PLAIN_LAT, (lat_plain_min == OE_PLAIN_LAT && lat_plain_max == OE_PLAIN_LAT) ? "met" : "MISSED");
  if (lat_spec_n > 0)
    $display("target speculative launch: %0d messages, first frame beat %0d to %0d cycles after the first beat, spread %0d (SPEC_DELAY %0d required): %s",
             lat_spec_n, lat_spec_min, lat_spec_max, lat_spec_max - lat_spec_min, spec_delay,
             (lat_spec_min == spec_delay && lat_spec_max == spec_delay) ? "met" : "MISSED");
  if (b2b_check)
    $display("target back to back: %0d frame boundaries, %0d where the MAC waited on the engine: %s",
             b2b_samples, b2b_gaps, (b2b_gaps == 0 && b2b_samples > 0) ? "met" : "MISSED");
endtask

task automatic final_report();
  string line;
  line = "records:";
  for (int o = 0; o < OE_OUT_COUNT; o++)
    if (outcome_count[o] != 0) line = {line, $sformatf(" %s %0d", outcome_name(o), outcome_count[o])};
  $display("%s", line);
  $display("frames to the MAC %0d (message %0d, control %0d, retransmission %0d, other %0d, aborted %0d), wire busy %0d of %0d cycles",
           mtx_frames, mtx_class_count[TX_MESSAGE], mtx_class_count[TX_CONTROL],
           mtx_class_count[TX_RETRANSMIT], mtx_class_count[TX_OTHER], mtx_aborted,
           mtx_busy_cycles, cyc);
  $display("frames from the MAC %0d (with payload %0d, longest back-to-back run %0d), host frames out %0d",
           rxd_frames, rxd_data_frames, rxd_run_max, n_host_frames);
  report_targets();
  foreach (cover_hits[name]) $display("cover %s: %0d", name, cover_hits[name]);
endtask

// Summary line and exit, also from the watchdog
task automatic finish_test();
  final_report();
  if (n_err == 0)
    $display("TEST PASSED %s: %0d messages, %0d records, %0d frames out, %0d frames in, 0 errors",
             test_name, msg_ids, n_records, mtx_frames, rxd_frames);
  else
    $display("TEST FAILED %s: %0d messages, %0d records, %0d frames out, %0d frames in, %0d errors",
             test_name, msg_ids, n_records, mtx_frames, rxd_frames, n_err);
  $finish;
endtask

task automatic end_test();
  int e;
  wait_quiet();
  if (sts_idx != msgs.size())
    tb_fail($sformatf("%0d messages without a status record at the end", msgs.size() - sts_idx));
  venue_compare();
  space_later_step(1);
  rx_room_check();
  if (rx_room_checked > 0)
    $display("receive room: %0d segments dropped for room, each checked against the words held",
             rx_room_checked);
  e = sptr_oe_final(cyc);
  model_errors_step();
  if (e != 0 && n_err == 0) tb_fail($sformatf("model: %0d errors at the end", e));
  finish_test();
endtask

// SESSION COMMANDS

task automatic cmd(int s, int command);
  reg_wr(sreg(s, OE_SR_COMMAND), command);
endtask

// The session stops taking messages at once, so the intake checks of the records no longer
// assume it open.
task automatic cmd_close(int s);
  sess_known[s] = 0;
  cmd(s, OE_CMD_CLOSE);
endtask

task automatic cmd_abort(int s);
  sess_known[s] = 0;
  cmd(s, OE_CMD_ABORT);
endtask

task automatic cmd_open(int s);
  sess_known[s] = 0;
  cmd(s, OE_CMD_OPEN);
endtask

// Open one closed session with the given initial sequence numbers of both sides, and wait for
// its OPENED event. A new incarnation starts the venue's stream and the testbench's record of
// the session afresh.
task automatic open_one(int s, int unsigned iss, int unsigned viss, int rcv_wnd = 65535);
  config_session(s, iss, rcv_wnd, sess_inflight[s]);
  sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], viss, venue_mss[s],
                   venue_window[s]);
  sent_list[s].delete();
  rx_base_known[s] = 0;
  rx_delivered[s] = 0;
  ev_expect(s, OE_EV_OPENED);
  sess_epoch[s] = cyc;
  cmd_open(s);
  ev_wait(s, OE_EV_OPENED, 20000, $sformatf("open of session %0d", s));
  state_check(s, OE_ST_ESTABLISHED, "after OPENED");
  reg_check(sreg(s, OE_SR_SND_UNA), 32'hFFFF_FFFF, iss + 1, $sformatf("session %0d SND_UNA", s));
  reg_check(sreg(s, OE_SR_SND_NXT), 32'hFFFF_FFFF, iss + 1, $sformatf("session %0d SND_NXT", s));
  if (rx_base_known[s])
    reg_check(sreg(s, OE_SR_RCV_NXT), 32'hFFFF_FFFF, viss + 1,
              $sformatf("session %0d RCV_NXT", s));
  sent_seq_next[s] = iss + 1;
  frame_seq_next[s] = iss + 1;
  sess_known[s] = 1;
endtask

// EVENTS

function automatic string event_name(int code);
  case (code)
    OE_EV_OPENED: return "OPENED";
    OE_EV_OPEN_FAILED: return "OPEN_FAILED";
    OE_EV_PEER_FIN: return "PEER_FIN";
    OE_EV_CLOSED: return "CLOSED";
    OE_EV_PEER_RST: return "PEER_RST";
    OE_EV_RETRY_RESET: return "RETRY_RESET";
    OE_EV_PAIRING: return "PAIRING";
    OE_EV_PARITY: return "PARITY";
    OE_EV_ABORTED: return "ABORTED";
    default: return $sformatf("code %0d", code);
  endcase
endfunction

task automatic ev_expect(int s, int code);
  ev_exp_session.push_back(s);
  ev_exp_code.push_back(code);
endtask

// One read of EVENT. A valid event must be the next one expected of its session.
task automatic ev_pop(output bit valid, output int s, output int code, input string what);
  int unsigned d;
  reg_rd(OE_REG_EVENT, d);
  valid = d[OE_EVW_VALID];
  s = d[OE_EVW_SESS_LSB+:4];
  code = d[OE_EVW_CODE_LSB+:4];
  if (!valid) begin
    if (d != 0) tb_fail($sformatf("%s: EVENT reads %h without its valid bit", what, d));
    return;
  end
  ev_popped++;
  if ($test$plusargs("trace"))
    $display("trace: event session %0d %s at %0d", s, event_name(code), cyc);
  if (d[30:12] != 0 || d[7:4] != 0) tb_fail($sformatf("%s: EVENT %h has reserved bits set", what, d));
  foreach (ev_exp_session[i]) begin
    if (ev_exp_session[i] != s) continue;
    if (ev_exp_code[i] != code) break;
    ev_exp_session.delete(i);
    ev_exp_code.delete(i);
    return;
  end
  tb_fail($sformatf("%s: event %s of session %0d at cycle %0d was not expected", what,
                    event_name(code), s, cyc));
endtask

// Read events deadline the given one has come or the time is up
task automatic ev_wait(int s, int code, int limit, string what);
  longint deadline;
  bit valid, seen;
  int es, ec;
  deadline = cyc + limit;
  seen = 0;
  while (rst_n && !seen && cyc < deadline) begin
    ev_pop(valid, es, ec, what);
    if (valid && es == s && ec == code) seen = 1;
    else if (!valid) repeat (8) @(posedge clk);
  end
  if (!seen)
    tb_fail($sformatf("%s: no %s event of session %0d within %0d cycles", what, event_name(code), s,
                      limit));
endtask

// Empty the event FIFO; every expected event must have come, and irq must fall.
task automatic ev_drain(string what);
  bit valid;
  int es, ec;
  valid = 1;
  while (rst_n && valid) ev_pop(valid, es, ec, what);
  foreach (ev_exp_session[i])
    tb_fail($sformatf("%s: expected event %s of session %0d never came", what,
                      event_name(ev_exp_code[i]), ev_exp_session[i]));
  ev_exp_session.delete();
  ev_exp_code.delete();
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) begin
    int unsigned d;
    reg_rd(OE_REG_STATUS, d);
    if (d[OE_STAT_EVENT] == 0) tb_fail($sformatf("%s: irq high with the event FIFO empty", what));
  end
endtask

// STATE AND SEQUENCE READ-BACK

function automatic string state_name(int st);
  case (st)
    OE_ST_CLOSED: return "CLOSED";
    OE_ST_SYN_SENT: return "SYN_SENT";
    OE_ST_ESTABLISHED: return "ESTABLISHED";
    OE_ST_FIN_WAIT_1: return "FIN_WAIT_1";
    OE_ST_FIN_WAIT_2: return "FIN_WAIT_2";
    OE_ST_CLOSING: return "CLOSING";
    OE_ST_TIME_WAIT: return "TIME_WAIT";
    OE_ST_CLOSE_WAIT: return "CLOSE_WAIT";
    OE_ST_LAST_ACK: return "LAST_ACK";
    default: return $sformatf("state %0d", st);
  endcase
endfunction

task automatic state_read(int s, output int st);
  int unsigned d;
  reg_rd(sreg(s, OE_SR_STATE), d);
  st = d[3:0];
  if (d[31:4] != 0) tb_fail($sformatf("session %0d: STATE %h has bits above 3:0", s, d));
endtask

// STATE against the expected value; the model judges the read as every read
task automatic state_check(int s, int expected, string what);
  int st;
  state_read(s, st);
  if (st != expected)
    tb_fail($sformatf("%s: session %0d is %s, expected %s at cycle %0d", what, s, state_name(st),
                      state_name(expected), cyc));
endtask

// Wait deadline STATE reads the given state, reading it every 32 cycles
task automatic state_wait(int s, int expected, int limit, string what);
  longint deadline;
  int st;
  deadline = cyc + limit;
  state_read(s, st);
  while (rst_n && st != expected && cyc < deadline) begin
    repeat (32) @(posedge clk);
    state_read(s, st);
  end
  if (st != expected)
    tb_fail($sformatf("%s: session %0d still %s after %0d cycles, expected %s", what, s,
                      state_name(st), limit, state_name(expected)));
endtask

// SND_UNA, SND_NXT and RCV_NXT against the model, with traffic stopped
task automatic seq_check(int s, string what);
  reg_check(sreg(s, OE_SR_SND_UNA), 32'hFFFF_FFFF, sptr_oe_m_snd_una(s),
            $sformatf("%s: session %0d SND_UNA against the model", what, s));
  reg_check(sreg(s, OE_SR_SND_NXT), 32'hFFFF_FFFF, sptr_oe_m_snd_nxt(s),
            $sformatf("%s: session %0d SND_NXT against the model", what, s));
  reg_check(sreg(s, OE_SR_RCV_NXT), 32'hFFFF_FFFF, sptr_oe_m_rcv_nxt(s),
            $sformatf("%s: session %0d RCV_NXT against the model", what, s));
endtask

// COUNTERS

// Every counter of the map against the records, frames and host traffic seen at the ports and
// the model's receive drops. Traffic must be stopped.
int ev_lost_known;  // events a test made the full event FIFO lose

task automatic counters_check(string what);
  int unsigned d, least, most;
  int sent[16];
  for (int o = 0; o < OE_OUT_COUNT; o++)
    reg_check(OE_REG_CNT_OUTCOME + 4 * o, 32'hFFFF_FFFF, outcome_count[o],
              $sformatf("%s: CNT_OUTCOME %s", what, outcome_name(o)));
  reg_check(OE_REG_CNT_PAIRING, 32'hFFFF_FFFF, outcome_count[OE_OUT_PAIRING],
            $sformatf("%s: CNT_PAIRING", what));
  for (int c = 0; c < OE_DROP_COUNT; c++) begin
    sptr_oe_m_drops(c, least, most);
    reg_rd(OE_REG_CNT_DROP + 4 * c, d);
    if (d < least || d > most)
      tb_fail($sformatf("%s: CNT_DROP cause %0d reads %0d, the model allows %0d to %0d", what, c,
                        d, least, most));
  end
  reg_check(OE_REG_CNT_HOST_RX, 32'hFFFF_FFFF, host_rx_frames, $sformatf("%s: CNT_HOST_RX", what));
  reg_check(OE_REG_CNT_HOST_TX, 32'hFFFF_FFFF, host_tx_frames, $sformatf("%s: CNT_HOST_TX", what));
  reg_check(OE_REG_CNT_HOST_TX + 8, 32'hFFFF_FFFF, shost_long,
            $sformatf("%s: CNT_HOST_TX_DROP", what));
  if (sptr_oe_m_events_left() != ev_lost_known)
    tb_fail($sformatf("%s: the model still expects %0d events, %0d were lost to a full FIFO", what,
                      sptr_oe_m_events_left(), ev_lost_known));
  for (int s = 0; s < SESSIONS; s++) sent[s] = 0;
  foreach (msgs[i]) if (msgs[i].has_rec && msgs[i].outcome == OE_OUT_SENT) sent[msgs[i].session]++;
  for (int s = 0; s < SESSIONS; s++) begin
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_SENT, 32'hFFFF_FFFF, sent[s],
              $sformatf("%s: session %0d messages sent", what, s));
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_RTX, 32'hFFFF_FFFF,
              sptr_oe_m_retransmits(s), $sformatf("%s: session %0d segments retransmitted", what, s));
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_RCVD, 32'hFFFF_FFFF,
              rx_session_frames[s], $sformatf("%s: session %0d segments received", what, s));
  end
endtask

// FRAMES OF THE HOST PATH

function automatic oe_frame frame_of(int length, bit [47:0] dst, bit [47:0] src,
                                     bit [15:0] ethertype);
  oe_frame f;
  f = new();
  for (int i = 0; i < 6; i++) f.bytes.push_back(dst[47-8*i-:8]);
  for (int i = 0; i < 6; i++) f.bytes.push_back(src[47-8*i-:8]);
  f.bytes.push_back(ethertype[15:8]);
  f.bytes.push_back(ethertype[7:0]);
  while (f.bytes.size() < length) f.bytes.push_back($urandom);
  return f;
endfunction

function automatic void put16(oe_frame f, int at, int value);
  f.bytes[at] = value[15:8];
  f.bytes[at+1] = value[7:0];
endfunction

function automatic void put32(oe_frame f, int at, int unsigned value);
  for (int i = 0; i < 4; i++) f.bytes[at+i] = value[31-8*i-:8];
endfunction

function automatic bit [15:0] bytes_sum(oe_frame f, int start, int length, bit [31:0] sum);
  for (int i = 0; i < length; i += 2)
    sum += {f.bytes[start+i], (i + 1 < length) ? f.bytes[start+i+1] : 8'h00};
  while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
  return sum[15:0];
endfunction

// An IPv4 frame to our address, valid up to its protocol, with a TCP header and checksum when
// the protocol is TCP; padding bytes may follow the IP total length.
function automatic oe_frame ip_frame(int protocol, int payload, int pad, int unsigned src_ip,
                                     int sport, int dport);
  oe_frame f;
  int total, l4;
  l4 = (protocol == OE_IP_PROTO_TCP) ? 20 : 8;
  total = 20 + l4 + payload;
  f = frame_of(14 + total + pad, local_mac, 48'h02_48_4F_53_54_01, OE_ETYPE_IPV4);
  f.bytes[14] = OE_IP_VER_IHL;
  f.bytes[15] = 0;
  put16(f, 16, total);
  put16(f, 18, $urandom);
  put16(f, 20, OE_IP_FLAGS_DF);
  f.bytes[22] = 64;
  f.bytes[23] = protocol;
  put16(f, 24, 0);
  put32(f, 26, src_ip);
  put32(f, 30, local_ip);
  put16(f, 24, ~bytes_sum(f, 14, 20, 0));
  put16(f, 34, sport);
  put16(f, 36, dport);
  if (protocol == OE_IP_PROTO_TCP) begin
    bit [31:0] pseudo;
    f.bytes[46] = 8'h50;
    f.bytes[47] = 1 << OE_TCP_ACK;
    put16(f, 50, 0);
    put16(f, 52, 0);
    pseudo = src_ip[31:16] + src_ip[15:0] + local_ip[31:16] + local_ip[15:0] + OE_IP_PROTO_TCP +
             (total - 20);
    put16(f, 50, ~bytes_sum(f, 34, total - 20, pseudo));
  end else begin
    put16(f, 38, 8 + payload);
    put16(f, 40, 0);
  end
  return f;
endfunction

// A received frame whose fate is host: 0 an ARP-like frame to broadcast, 1 UDP to our
// address, 2 TCP to a port of no session
function automatic oe_frame host_rx_frame(int kind, int length);
  oe_frame f;
  if (length < 60) length = 60;
  case (kind)
    0: f = frame_of(length, 48'hFFFF_FFFF_FFFF, 48'h02_48_4F_53_54_02, 16'h0806);
    1: f = ip_frame(17, length - 42, 0, 32'h0A00_0200, 5000, 6000);
    default: f = ip_frame(OE_IP_PROTO_TCP, (length > 54) ? length - 54 : 0, 0, 32'h0A00_0201,
                          7000, 39999);
  endcase
  f.to_host = 1;
  f.kind = kind;
  return f;
endfunction

// A frame on s_mac. A frame for the host is made by the model from its kind and length and
// driven ahead of the venues' frames, so that the model checks it on m_host; the testbench
// compares it too. Any other frame is driven as built, unknown to the model.
task automatic inject_rx(oe_frame f);
  if (f.kind >= 0) begin
    sptr_oe_v_host_frame(f.kind, f.bytes.size(), cyc);
    return;
  end
  f.id = rxi_frames + rxi_q.size();
  rxi_q.push_back(f);
endtask

// A frame for s_host, 14 bytes or more, of an EtherType that no session uses
function automatic oe_frame host_tx_frame(int length);
  oe_frame f;
  if (length < 14) length = 14;
  f = frame_of(length, 48'h02_48_4F_53_54_10, local_mac, 16'h88B5);
  return f;
endfunction

task automatic shost_send(oe_frame f, int gap = 0);
  f.gap = gap;
  shost_q.push_back(f);
endtask

// Host traffic settled: every frame driven, every frame for the host taken
task automatic wait_host_quiet(int limit = 100000);
  longint deadline;
  repeat (8) @(posedge clk);
  deadline = cyc + limit;
  while (rst_n && cyc < deadline && (shost_cur != null || shost_q.size() > 0 || rxi_q.size() > 0 ||
         rxi_cur != null || (shost_exp.size() > 0 && tx_enabled) ||
         (host_exp.size() > 0 && !host_drop_ok) || m_host_tvalid))
    @(posedge clk);
  if (cyc >= deadline)
    tb_fail($sformatf("host traffic not settled: %0d s_host frames unsent, %0d frames for the host not seen",
                      shost_exp.size(), host_exp.size()));
endtask

// PARITY INJECTION

// RAMs by the PARITY register's codes, the host FIFOs apart; the descriptor RAM is held
// twice, once for the reclaimer and once for the retransmission walker.
localparam PAR_SBUF = 1;
localparam PAR_RBUF = 2;
localparam PAR_DESC = 3;      // both copies
localparam PAR_HRX = 4;       // receive-side host FIFO, by word
localparam PAR_HTX = 5;       // transmit-side host FIFO, by word
localparam PAR_DESC_RCL = 6;  // the reclaimer's copy alone
localparam PAR_DESC_RTX = 7;  // the walker's copy alone
localparam PAR_HTX_LEN = 8;   // transmit-side host FIFO lengths, by a frame's first word

// Flip one stored bit of a RAM word, data or parity. The send buffer is addressed
// {session, word}, the descriptor RAMs {session, descriptor} and the receive buffer by word.
task automatic par_flip(int ram, int address, int bit_index);
  case (ram)
    PAR_SBUF: dut.u_sbuf.u_ram.mem[address][bit_index] = ~dut.u_sbuf.u_ram.mem[address][bit_index];
    PAR_RBUF: dut.u_rbuf.u_ram.mem[address][bit_index] = ~dut.u_rbuf.u_ram.mem[address][bit_index];
    PAR_HRX:
    dut.u_hostrx.u_ram.mem[address][bit_index] = ~dut.u_hostrx.u_ram.mem[address][bit_index];
    PAR_HTX:
    dut.u_hosttx.u_ram.mem[address][bit_index] = ~dut.u_hosttx.u_ram.mem[address][bit_index];
    PAR_HTX_LEN:
    dut.u_hosttx.u_len_ram.mem[address][bit_index] =
        ~dut.u_hosttx.u_len_ram.mem[address][bit_index];
    PAR_DESC: begin
      par_flip(PAR_DESC_RCL, address, bit_index);
      par_flip(PAR_DESC_RTX, address, bit_index);
    end
    PAR_DESC_RCL:
    dut.u_txfrm.u_res.u_fate_rcl.mem[address][bit_index] =
        ~dut.u_txfrm.u_res.u_fate_rcl.mem[address][bit_index];
    PAR_DESC_RTX:
    dut.u_txfrm.u_res.u_fate_rtx.mem[address][bit_index] =
        ~dut.u_txfrm.u_res.u_fate_rtx.mem[address][bit_index];
    default: tb_fail($sformatf("parity injection: no RAM %0d", ram));
  endcase
  cover_hit($sformatf("c_parity_flip_ram_%0d", ram));
endtask

// Stored bits of a RAM word, parity included, so a test can find the word that holds known data
function automatic bit [143:0] par_peek(int ram, int address);
  case (ram)
    PAR_SBUF: return dut.u_sbuf.u_ram.mem[address];
    PAR_RBUF: return dut.u_rbuf.u_ram.mem[address];
    PAR_HRX: return dut.u_hostrx.u_ram.mem[address];
    PAR_HTX: return dut.u_hosttx.u_ram.mem[address];
    PAR_HTX_LEN: return dut.u_hosttx.u_len_ram.mem[address];
    PAR_DESC, PAR_DESC_RCL: return dut.u_txfrm.u_res.u_fate_rcl.mem[address];
    PAR_DESC_RTX: return dut.u_txfrm.u_res.u_fate_rtx.mem[address];
    default: return 0;
  endcase
endfunction

// A session that the engine reset in mid-test (parity, RETRY_RESET, PEER_RST, abort): its
// records are no longer judged as open, and at the end the venue's stream must be a prefix of
// its SENT messages.
task automatic sess_reset_seen(int s);
  sess_known[s] = 3;
endtask

// REGISTER WRITE WITH ITS DATA HELD BACK

task automatic axil_write_split(input bit [11:0] addr, input bit [31:0] data, input int gap);
  bit aw_done, w_done;
  axil_lock();
  s_axil_awaddr  <= addr;
  s_axil_awvalid <= 1;
  s_axil_bready  <= 1;
  aw_done = 0;
  w_done  = 0;
  while (!aw_done && rst_n) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      s_axil_awvalid <= 0;
    end
  end
  repeat (gap) if (rst_n) @(posedge clk);
  s_axil_wdata  <= data;
  s_axil_wstrb  <= 4'hF;
  s_axil_wvalid <= rst_n;
  while (!w_done && rst_n) begin
    @(posedge clk);
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      s_axil_wvalid <= 0;
    end
  end
  while (rst_n && !(s_axil_bvalid && s_axil_bready)) @(posedge clk);
  if (rst_n) @(posedge clk);
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  s_axil_bready  <= 0;
  axil_busy = 0;
endtask
