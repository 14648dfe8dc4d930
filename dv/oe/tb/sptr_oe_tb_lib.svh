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
  s_host_tdata   = '0;
  s_host_tkeep   = '0;
  s_host_tlast   = 1'b0;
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
      break;
    end
    @(posedge clk);
  end
  if (rst_n) @(posedge clk);
  s_axil_arvalid <= 0;
  s_axil_rready  <= 0;
  axil_busy = 0;
endtask

task automatic reg_wr(bit [11:0] addr, int unsigned data);
  bit [1:0] resp;
  longint h;
  axil_write(addr, data, resp, h);
  if (rst_n && resp !== 2'b00)
    tb_fail($sformatf("write of %h to %03h: response %b", data, addr, resp));
  if (addr == OE_REG_SPEC_DELAY) spec_delay = data & 8'hFF;
  if (addr == OE_REG_ACK_DELAY) ack_delay = data & 16'hFFFF;
  if (addr == OE_REG_MAC_RATE) tb_mac_rate = data & 16'hFFFF;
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

// Traffic stopped: records in, every byte acknowledged both ways, and both links quiet for
// longer than the ACK delay.
task automatic wait_quiet();
  int quiet;
  longint start;
  wait_records();
  quiet = 0;
  start = cyc;
  while (rst_n && quiet < ack_delay + 64) begin
    @(posedge clk);
    if (mtx_in_frame || m_mac_tvalid || rxd_n != 0 || m_rx_tvalid || !sessions_settled())
      quiet = 0;
    else quiet++;
    if (cyc - start > 200_000) begin
      tb_fail("traffic not settled 200,000 cycles after the last record");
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
    if (sess_known[s] != 1) continue;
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
  rx_room_check();
  if (rx_room_checked > 0)
    $display("receive room: %0d segments dropped for room, each checked against the words held",
             rx_room_checked);
  e = sptr_oe_final(cyc);
  model_errors_step();
  if (e != 0 && n_err == 0) tb_fail($sformatf("model: %0d errors at the end", e));
  finish_test();
endtask
