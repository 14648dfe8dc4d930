// RESET IN MID-TRAFFIC

localparam RC_MAC_TX = 0;  // a frame half sent on m_mac
localparam RC_MAC_RX = 1;  // a frame half received on s_mac
localparam RC_APP = 2;  // a message half taken on s_app
localparam RC_REG_WRITE = 3;  // a write whose address was taken, its data not yet
localparam RC_REG_READ = 4;  // a read taken, its data not yet taken
localparam RC_STS = 5;  // records owed with m_sts held off
localparam RC_RX = 6;  // a packet half given on m_rx
localparam RC_SHOST = 7;  // a frame half taken on s_host
localparam RC_MHOST = 8;  // a frame half given on m_host
localparam RC_COUNT = 9;

function automatic string reset_case_name(int c);
  case (c)
    RC_MAC_TX: return "frame half sent on m_mac";
    RC_MAC_RX: return "frame half received on s_mac";
    RC_APP: return "message half taken on s_app";
    RC_REG_WRITE: return "register write with its data held back";
    RC_REG_READ: return "register read with its data not taken";
    RC_STS: return "records owed with m_sts held off";
    RC_RX: return "packet half given on m_rx";
    RC_SHOST: return "frame half taken on s_host";
    RC_MHOST: return "frame half given on m_host";
    default: return "unknown";
  endcase
endfunction

int reset_case_hits[RC_COUNT];

// Traffic on every port until the case's condition holds at a clock edge, or give up.
task automatic reset_case_setup(int c, output bit reached);
  longint start;
  reached = 0;
  start = cyc;
  case (c)
    RC_MAC_TX: begin
      for (int i = 0; i < 8; i++) send_msg($urandom % SESSIONS, 0, 300 + $urandom % 200);
      while (rst_n && cyc - start < 4000) begin
        @(posedge clk);
        if (mtx_in_frame && mtx_beat >= 4 && !m_mac_tlast) begin
          reached = 1;
          break;
        end
      end
    end
    RC_MAC_RX: begin
      for (int s = 0; s < SESSIONS; s++) sptr_oe_v_send(s, 1000 + $urandom % 400, cyc);
      while (rst_n && cyc - start < 4000) begin
        @(posedge clk);
        if (rxd_n > 0 && rxd_idx >= 6 && rxd_idx < rxd_n - 4) begin
          reached = 1;
          break;
        end
      end
    end
    RC_APP: begin
      oe_msg m;
      m = new_msg($urandom % SESSIONS, 1, 512);
      build_beats(m, 30);
      send(m);
      give_verdict(m, 1, VM_FIXED, 48);
      while (rst_n && cyc - start < 4000) begin
        @(posedge clk);
        if (app_acc_beat >= 8) begin
          reached = 1;
          break;
        end
      end
    end
    RC_REG_WRITE: begin
      // The address of a write to SPEC_DELAY is taken and its data held back; the write
      // must not land.
      axil_lock();
      s_axil_awaddr  <= OE_REG_SPEC_DELAY;
      s_axil_awvalid <= 1;
      s_axil_wdata   <= 77;
      s_axil_wvalid  <= 0;
      s_axil_bready  <= 1;
      while (rst_n && cyc - start < 200) begin
        @(posedge clk);
        if (s_axil_awvalid && s_axil_awready) begin
          s_axil_awvalid <= 0;
          reached = 1;
          break;
        end
      end
      repeat (3) @(posedge clk);
      axil_busy = 0;
    end
    RC_REG_READ: begin
      axil_lock();
      s_axil_araddr  <= OE_REG_ID;
      s_axil_arvalid <= 1;
      s_axil_rready  <= 0;
      while (rst_n && cyc - start < 200) begin
        @(posedge clk);
        if (s_axil_arvalid && s_axil_arready) begin
          s_axil_arvalid <= 0;
          reached = 1;
          break;
        end
      end
      repeat (3) @(posedge clk);
      axil_busy = 0;
    end
    RC_STS: begin
      sts_mode = BP_HOLD;
      for (int i = 0; i < 12; i++) send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 0, 1, VM_NOW, 0);
      while (rst_n && cyc - start < 4000) begin
        @(posedge clk);
        if (m_sts_tvalid && acc_idx - sts_idx >= 4) begin
          reached = 1;
          break;
        end
      end
    end
    RC_RX: begin
      rx_mode = BP_RANDOM;
      rx_pct  = 70;
      for (int s = 0; s < SESSIONS; s++) sptr_oe_v_send(s, 800 + $urandom % 600, cyc);
      while (rst_n && cyc - start < 6000) begin
        @(posedge clk);
        if (rx_packet_open && m_rx_tvalid) begin
          reached = 1;
          break;
        end
      end
    end
    RC_SHOST: begin
      for (int i = 0; i < 4; i++) shost_send(host_tx_frame(600 + $urandom % 900), $urandom % 4);
      while (rst_n && cyc - start < 4000) begin
        @(posedge clk);
        if (shost_acc.size() >= 40 && s_host_tvalid) begin
          reached = 1;
          break;
        end
      end
    end
    RC_MHOST: begin
      host_mode = BP_RANDOM;
      host_pct  = 60;
      for (int i = 0; i < 4; i++) inject_rx(host_rx_frame($urandom % 3, 400 + $urandom % 1100));
      while (rst_n && cyc - start < 6000) begin
        @(posedge clk);
        if (hrx_bytes.size() >= 24 && m_host_tvalid) begin
          reached = 1;
          break;
        end
      end
    end
    default: ;
  endcase
  if (reached) reset_case_hits[c]++;
endtask

// Ports from the first edge that samples rst_n high (e1). The synchronizer holds the engine in
// reset through e2, so e3 is the first cycle after reset: nothing may be taken up to e3, the
// stream inputs must be ready at e4 with their queues empty, and a register read and write
// offered at e3 must both be taken by e5.
task automatic first_cycle_probe(int c);
  longint e1, ar_cyc, aw_cyc, w_cyc, r_cyc, b_cyc;
  oe_msg m;
  bit [31:0] rdata;
  bit [1:0] rresp, bresp;
  bit early;

  // A speculative message and its verdict, an s_host frame and a frame for the host on s_mac,
  // all waiting from the first edge. Receive is disabled after reset, so the s_mac frame must
  // be ignored whole; the s_host frame leaves once transmit is enabled.
  m = new_msg(0, 1, 24);
  build_beats(m);
  send(m);
  give_verdict(m, 1, VM_NOW, 0);
  shost_send(host_tx_frame(60 + $urandom % 200));
  begin
    oe_frame f;
    f = host_rx_frame($urandom % 3, 60 + $urandom % 200);
    f.to_host = 0;
    inject_rx(f);
  end
  early = reset_case_hits[c] % 2;
  @(posedge clk);
  e1 = cyc;
  ar_cyc = -1;
  aw_cyc = -1;
  w_cyc = -1;
  r_cyc = -1;
  b_cyc = -1;
  axil_lock();
  while (cyc < e1 + 12) begin
    if (cyc <= e1 + 2) begin
      if (s_app_tready !== 1'b0 || s_vrd_tready !== 1'b0 || s_host_tready !== 1'b0)
        tb_fail($sformatf("reset (%s): ready at e1 + %0d (cycle %0d), in reset or the first cycle after it: s_app %b s_vrd %b s_host %b",
                          reset_case_name(c), cyc - e1, cyc, s_app_tready, s_vrd_tready,
                          s_host_tready));
      if (s_axil_awvalid && s_axil_awready || s_axil_wvalid && s_axil_wready ||
          s_axil_arvalid && s_axil_arready)
        tb_fail($sformatf("reset (%s): register access taken at e1 + %0d (cycle %0d), in reset or the first cycle after it: aw %b w %b ar %b",
                          reset_case_name(c), cyc - e1, cyc, s_axil_awvalid && s_axil_awready,
                          s_axil_wvalid && s_axil_wready, s_axil_arvalid && s_axil_arready));
      if (m_sts_tvalid !== 1'b0 || m_mac_tvalid !== 1'b0 || m_rx_tvalid !== 1'b0 ||
          m_host_tvalid !== 1'b0 || s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
        tb_fail($sformatf("reset (%s): an output is valid at e1 + %0d", reset_case_name(c),
                          cyc - e1));
    end
    if (cyc == e1 + 3) begin
      if (s_app_tready !== 1'b1)
        tb_fail($sformatf("reset (%s): s_app_tready low in the second cycle after reset",
                          reset_case_name(c)));
      if (s_vrd_tready !== 1'b1)
        tb_fail($sformatf("reset (%s): s_vrd_tready low in the second cycle after reset",
                          reset_case_name(c)));
      if (s_host_tready !== 1'b1)
        tb_fail($sformatf("reset (%s): s_host_tready low in the second cycle after reset",
                          reset_case_name(c)));
    end
    if (s_axil_arvalid && s_axil_arready && ar_cyc < 0) begin
      ar_cyc = cyc;
      s_axil_arvalid <= 0;
    end
    if (s_axil_awvalid && s_axil_awready && aw_cyc < 0) begin
      aw_cyc = cyc;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready && w_cyc < 0) begin
      w_cyc = cyc;
      s_axil_wvalid <= 0;
    end
    if (s_axil_rvalid && s_axil_rready && r_cyc < 0) begin
      r_cyc = cyc;
      rdata = s_axil_rdata;
      rresp = s_axil_rresp;
      s_axil_rready <= 0;
    end
    if (s_axil_bvalid && s_axil_bready && b_cyc < 0) begin
      b_cyc = cyc;
      bresp = s_axil_bresp;
      s_axil_bready <= 0;
    end

    // A read of ID and a write of SPEC_DELAY, offered from the first cycle after reset, or in
    // every other reset from e1, as soon as rst_n is seen high.
    if (cyc == e1 + 1 && !early || cyc == e1 && early) begin
      s_axil_araddr  <= OE_REG_ID;
      s_axil_arvalid <= 1;
      s_axil_rready  <= 1;
      s_axil_awaddr  <= OE_REG_SPEC_DELAY;
      s_axil_awvalid <= 1;
      s_axil_wdata   <= 45;
      s_axil_wstrb   <= 4'hF;
      s_axil_wvalid  <= 1;
      s_axil_bready  <= 1;
    end
    @(posedge clk);
  end
  while ((r_cyc < 0 || b_cyc < 0) && cyc < e1 + 200) begin
    if (s_axil_arvalid && s_axil_arready && ar_cyc < 0) begin
      ar_cyc = cyc;
      s_axil_arvalid <= 0;
    end
    if (s_axil_awvalid && s_axil_awready && aw_cyc < 0) begin
      aw_cyc = cyc;
      s_axil_awvalid <= 0;
    end
    if (s_axil_wvalid && s_axil_wready && w_cyc < 0) begin
      w_cyc = cyc;
      s_axil_wvalid <= 0;
    end
    if (s_axil_rvalid && s_axil_rready && r_cyc < 0) begin
      r_cyc = cyc;
      rdata = s_axil_rdata;
      rresp = s_axil_rresp;
      s_axil_rready <= 0;
    end
    if (s_axil_bvalid && s_axil_bready && b_cyc < 0) begin
      b_cyc = cyc;
      bresp = s_axil_bresp;
      s_axil_bready <= 0;
    end
    @(posedge clk);
  end
  s_axil_arvalid <= 0;
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  s_axil_rready  <= 0;
  s_axil_bready  <= 0;
  @(posedge clk);
  axil_busy = 0;
  $display("reset (%s): e1 at cycle %0d, register access offered from e1 + %0d; from e1, s_app taken at +%0d, s_vrd at +%0d, read address at +%0d, write address at +%0d, write data at +%0d",
           reset_case_name(c), e1, early ? 0 : 1, m.f_acc - e1, vrd_acc_cyc.size() > 0 ? vrd_acc_cyc[0] - e1 : -1,
           ar_cyc - e1, aw_cyc - e1, w_cyc - e1);
  if (m.f_acc < 0 || m.f_acc > e1 + 3)
    tb_fail($sformatf("reset (%s): message offered from e1 + 1 taken at e1 + %0d",
                      reset_case_name(c), m.f_acc - e1));
  if (vrd_acc_cyc.size() == 0 || vrd_acc_cyc[0] > e1 + 3)
    tb_fail($sformatf("reset (%s): verdict offered from e1 + 1 not taken by e1 + 3",
                      reset_case_name(c)));
  if (ar_cyc < 0 || ar_cyc > e1 + 4 || aw_cyc < 0 || aw_cyc > e1 + 4 || w_cyc < 0 ||
      w_cyc > e1 + 4)
    tb_fail($sformatf("reset (%s): register accesses offered by e1 + 2 taken at read +%0d, write address +%0d, write data +%0d (by +4 required)",
                      reset_case_name(c), ar_cyc - e1, aw_cyc - e1, w_cyc - e1));
  else cover_hit("c_register_first_cycle_both");
  if (r_cyc < 0 || rdata !== OE_ID_VALUE || rresp !== 2'b00)
    tb_fail($sformatf("reset (%s): first read of ID returned %h response %b", reset_case_name(c),
                      rdata, rresp));
  if (b_cyc < 0 || bresp !== 2'b00)
    tb_fail($sformatf("reset (%s): first write got no OKAY response", reset_case_name(c)));
  spec_delay = 45;
endtask

// After a reset every session is CLOSED, the configuration and counters are back at their
// reset values, and the register write cut by the reset did not land.
task automatic after_reset_checks(int c);
  int unsigned d;
  reg_check(OE_REG_SPEC_DELAY, 32'hFF, 45, $sformatf("reset (%s): SPEC_DELAY written in the first cycle", reset_case_name(c)));
  reg_check(OE_REG_CONTROL, 32'h3, 0, $sformatf("reset (%s): CONTROL", reset_case_name(c)));
  reg_check(OE_REG_STATUS, 32'h7, 0, $sformatf("reset (%s): STATUS", reset_case_name(c)));
  reg_check(OE_REG_EVENT, 32'h8000_0000, 0, $sformatf("reset (%s): EVENT", reset_case_name(c)));
  for (int s = 0; s < SESSIONS; s++) begin
    reg_check(sreg(s, OE_SR_STATE), 32'hF, OE_ST_CLOSED, $sformatf("reset (%s): session %0d state", reset_case_name(c), s));
    reg_check(sreg(s, OE_SR_REMOTE_IP), 32'hFFFF_FFFF, 0, $sformatf("reset (%s): session %0d REMOTE_IP", reset_case_name(c), s));
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_RCVD, 32'hFFFF_FFFF, 0,
              $sformatf("reset (%s): session %0d segments received", reset_case_name(c), s));
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_SENT, 32'hFFFF_FFFF, 0,
              $sformatf("reset (%s): session %0d messages sent", reset_case_name(c), s));
  end

  // the first message was refused with STATE, everything else is at zero
  for (int o = 0; o < OE_OUT_COUNT; o++)
    reg_check(OE_REG_CNT_OUTCOME + 4 * o, 32'hFFFF_FFFF, o == OE_OUT_STATE ? 1 : 0,
              $sformatf("reset (%s): CNT_OUTCOME %s", reset_case_name(c), outcome_name(o)));
  for (int o = 0; o < OE_DROP_COUNT; o++)
    reg_check(OE_REG_CNT_DROP + 4 * o, 32'hFFFF_FFFF, 0,
              $sformatf("reset (%s): CNT_DROP %0d", reset_case_name(c), o));
  for (int a = OE_REG_CNT_HOST_RX; a <= OE_REG_CNT_PAIRING + 4; a += 4)
    reg_check(a, 32'hFFFF_FFFF, 0, $sformatf("reset (%s): counter %03h", reset_case_name(c), a));
  if (msgs.size() == 0 || !msgs[0].has_rec || msgs[0].outcome != OE_OUT_STATE)
    tb_fail($sformatf("reset (%s): the message offered at the end of reset was not refused with STATE",
                      reset_case_name(c)));
endtask

task automatic t_reset_ports();
  int order[$];
  int rounds;
  longint first;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
  open_sessions(SESSIONS);
  for (int r = 0; r < rounds; r++) for (int c = 0; c < RC_COUNT; c++) order.push_back(c);
  order.shuffle();
  foreach (order[i]) begin
    int c;
    bit reached;
    c = order[i];

    // ordinary traffic under way, then the case's own
    for (int k = 0; k < 40; k++) send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, ($urandom % 4) != 0, VM_FIXED, 20 + $urandom % 60);
    venue_reports(8, 1460);
    wait_cycles(200 + $urandom % 800);
    reset_case_setup(c, reached);
    if (!reached) tb_fail($sformatf("reset: the case '%s' was never reached", reset_case_name(c)));
    $display("reset at cycle %0d: %s (messages %0d, records %0d, frame on m_mac %0d, s_mac beat %0d of %0d)",
             cyc, reset_case_name(c), msgs.size(), sts_idx, mtx_in_frame, rxd_idx, rxd_n);
    pulse_reset(2 + $urandom % 6, first);
    sts_mode  = BP_READY;
    rx_mode   = BP_READY;
    host_mode = BP_READY;
    first_cycle_probe(c);
    wait_records();
    after_reset_checks(c);
    open_sessions(SESSIONS);
  end
  for (int c = 0; c < RC_COUNT; c++) $display("reset case '%s': %0d resets", reset_case_name(c), reset_case_hits[c]);

  // ordinary traffic against the model after the last reset
  for (int i = 0; i < 300; i++) begin
    send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, ($urandom % 5) != 0, VM_FIXED, 10 + $urandom % 80);
    if (i % 3 == 0) venue_reports(1, 1460);
    while (msgs.size() - sts_idx > 40) @(posedge clk);
  end
endtask

// EVENTS DURING LONG RUNS

int ev_seen[16][16];  // popped events by session and code
int ev_words;

// Pop the event FIFO until it reads empty; the register port's reads take every EVENT word to
// the model.
task automatic drain_events();
  int unsigned d;
  for (int i = 0; i < 32; i++) begin
    reg_rd(OE_REG_EVENT, d);
    if (!d[OE_EVW_VALID]) break;
    ev_words++;
    ev_seen[d[OE_EVW_SESS_LSB+:4]][d[OE_EVW_CODE_LSB+:4]]++;
  end
endtask

// Every counter register against the model's range
task automatic model_counters_check(string what);
  int unsigned d, least, most;
  int addresses[$];
  for (int o = 0; o < OE_OUT_COUNT; o++) addresses.push_back(OE_REG_CNT_OUTCOME + 4 * o);
  for (int c = 0; c < OE_DROP_COUNT; c++) addresses.push_back(OE_REG_CNT_DROP + 4 * c);
  for (int a = OE_REG_CNT_HOST_RX; a <= OE_REG_CNT_PAIRING + 4; a += 4) addresses.push_back(a);
  for (int s = 0; s < SESSIONS; s++)
    for (int k = 0; k < 3; k++) addresses.push_back(OE_REG_CNT_SESSION + 16 * s + 4 * k);
  foreach (addresses[i]) begin
    sptr_oe_m_counter(addresses[i], least, most);
    reg_rd(addresses[i], d);
    if (d < least || d > most)
      tb_fail($sformatf("%s: counter %03h reads %0d, the model allows %0d to %0d", what,
                        addresses[i], d, least, most));
  end
endtask

// Every PAIRING record raised one PAIRING event of its session, and no other event came,
// because the venues of a long run never close, reset or go silent.
task automatic check_run_events();
  int pairing[16];
  drain_events();
  for (int s = 0; s < 16; s++) pairing[s] = 0;
  foreach (msgs[i]) if (msgs[i].has_rec && msgs[i].outcome == OE_OUT_PAIRING) pairing[msgs[i].session]++;
  for (int s = 0; s < 16; s++)
    for (int code = 0; code < 16; code++) begin
      int expected;
      expected = (code == OE_EV_PAIRING) ? pairing[s] : 0;
      if (ev_seen[s][code] != expected)
        tb_fail($sformatf("events: session %0d code %0d popped %0d times, expected %0d", s, code,
                          ev_seen[s][code], expected));
    end
  reg_check(OE_REG_STATUS, 32'h6, 0, "STATUS after the run: no event lost, no parity error");
endtask

// Counters that the ports show exactly: outcomes, pairing, messages sent per session
task automatic check_port_counters();
  int sent[16];
  for (int o = 0; o < OE_OUT_COUNT; o++)
    reg_check(OE_REG_CNT_OUTCOME + 4 * o, 32'hFFFF_FFFF, outcome_count[o],
              $sformatf("CNT_OUTCOME %s", outcome_name(o)));
  reg_check(OE_REG_CNT_PAIRING, 32'hFFFF_FFFF, outcome_count[OE_OUT_PAIRING], "CNT_PAIRING");
  for (int s = 0; s < SESSIONS; s++) sent[s] = 0;
  foreach (msgs[i]) if (msgs[i].has_rec && msgs[i].outcome == OE_OUT_SENT) sent[msgs[i].session]++;
  for (int s = 0; s < SESSIONS; s++)
    reg_check(OE_REG_CNT_SESSION + 16 * s + OE_CNT_SESS_SENT, 32'hFFFF_FFFF, sent[s],
              $sformatf("session %0d messages sent", s));
endtask

// LONG RANDOM RUN

// A speculative message's verdict: at once, at the gate's 48 cycles, at random, around the
// deadline, or after the message's record; some drops and a few wrong tags.
task automatic stress_verdict(oe_msg m);
  int mode, param;
  case ($urandom % 8)
    0: begin
      mode = VM_NOW;
      param = 0;
    end
    1, 2: begin
      mode = VM_FIXED;
      param = 48;
    end
    3, 4: begin
      mode = VM_FIXED;
      param = $urandom % 120;
    end
    5: begin
      mode = VM_DEADLINE;
      param = -5 + $urandom % 8;
    end
    6: begin
      mode = VM_AFTER;
      param = $urandom % 30;
    end
    default: begin
      mode = VM_FIXED;
      param = $urandom % 24;
    end
  endcase
  give_verdict(m, ($urandom % 5) != 0, mode, param, ($urandom % 40) == 0);
endtask

// Venue behaviour of one session: ACK delay, segment sizes, window changes
task automatic stress_venue(int s);
  sptr_oe_v_set_ack_delay(s, ($urandom % 3 == 0) ? 0 : $urandom % 1500);
  // Short segments now and then; a venue cut to a few bytes a segment would take longer than
  // the run to send its backlog.
  sptr_oe_v_set_segment_max(s, ($urandom % 4 == 0) ? 16 + $urandom % 100 : 100 + $urandom % 1361);
  sptr_oe_v_set_rto(s, 3000 + $urandom % 3000, 30000);
endtask

// Loss, duplication, reordering and corruption both ways, and MAC errors towards the engine,
// all at once on every session
// (+impair_kinds takes a mask of kind + 5 x to_engine, to narrow a failure down)
task automatic stress_impair(int percent);
  int mask;
  if (!$value$plusargs("impair_kinds=%d", mask)) mask = 'h3FF;
  for (int s = 0; s < SESSIONS; s++)
    for (int to_engine = 0; to_engine < 2; to_engine++)
      for (int kind = 0; kind < 5; kind++)
        if ((kind < 4 || to_engine) && mask[kind+5*to_engine])
          sptr_oe_v_set_impair(s, to_engine, kind, (percent > 0) ? 1 + $urandom % percent : 0);
endtask

int zero_until[16];

task automatic t_stress_random();
  int n, mac_errors, zero_windows, holds, impair;
  if (!$value$plusargs("messages=%d", n)) n = 4000;
  if (!$value$plusargs("impair=%d", impair)) impair = 3;
  space_check = 0;  // receive drops hide which venue ACKs the engine took
  open_sessions(SESSIONS);

  // Ticks of 16 cycles keep the retransmission timeout near the venues' ACK delays. Without
  // impairments the timers stay at their reset values, which no run reaches.
  if (impair > 0) begin
    reg_wr(OE_REG_PRESCALE, 15);
    reg_wr(OE_REG_RTO_INIT, 200);
    reg_wr(OE_REG_RTO_MIN, 60);
    reg_wr(OE_REG_RTO_MAX, 3000);
    stress_impair(impair);
  end
  ev_words = 0;
  foreach (ev_seen[s, code]) ev_seen[s][code] = 0;
  for (int s = 0; s < SESSIONS; s++) begin
    stress_venue(s);
    zero_until[s] = -1;
  end
  sts_mode = BP_RANDOM;
  sts_pct  = 20;
  rx_mode  = BP_RANDOM;
  rx_pct   = 25;
  mac_errors = 0;
  zero_windows = 0;
  holds = 0;
  for (int i = 0; i < n; i++) begin
    oe_msg m;
    int s;
    s = $urandom % SESSIONS;
    m = new_msg(s, $urandom % 2, rand_length());
    if ($urandom % 60 == 0) m.stated = ($urandom % 2) ? 0 : m.stated + 1;
    build_beats(m, 10, ($urandom % 50 == 0) ? 1 + $urandom % 8 : -1, 50 + $urandom % 300);
    send(m);
    if (m.spec) stress_verdict(m);

    // the venues' reports and their settings
    if ($urandom % 3 == 0) venue_reports(1, 1460);
    if ($urandom % 200 == 0) stress_venue($urandom % SESSIONS);
    if ($urandom % 40 == 0) begin
      sptr_oe_v_rx_error_next($urandom % SESSIONS);
      mac_errors++;
    end

    // a zero window for a while, then open again
    if ($urandom % 150 == 0) begin
      int z;
      z = $urandom % SESSIONS;
      if (zero_until[z] < 0) begin
        sptr_oe_v_set_rcv_window(z, 0, cyc);
        zero_until[z] = cyc + 500 + $urandom % 3000;
        zero_windows++;
      end
    end
    for (int z = 0; z < SESSIONS; z++)
      if (zero_until[z] >= 0 && cyc >= zero_until[z]) begin
        sptr_oe_v_set_rcv_window(z, venue_window[z], cyc);
        zero_until[z] = -1;
      end

    // status and payload held off now and then
    if ($urandom % 400 == 0) begin
      sts_mode = BP_HOLD;
      rx_mode  = BP_HOLD;
      wait_cycles(100 + $urandom % 400);
      sts_mode = BP_RANDOM;
      rx_mode  = BP_RANDOM;
      holds++;
    end
    if (i % 500 == 499) drain_events();
    while (msgs.size() - sts_idx > 48) @(posedge clk);
  end
  for (int z = 0; z < SESSIONS; z++)
    if (zero_until[z] >= 0) sptr_oe_v_set_rcv_window(z, venue_window[z], cyc);
  wait_records();

  // Impairments end with the messages, so that the streams settle.
  stress_impair(0);
  sts_mode = BP_READY;
  rx_mode  = BP_READY;
  wait_quiet();
  $display("long run: %0d messages, impairments up to %0d%%, %0d MAC errors driven, %0d zero windows, %0d hold-offs, %0d events popped",
           n, impair, rxd_error_frames, zero_windows, holds, ev_words);
  for (int s = 0; s < SESSIONS; s++) begin
    int least, most;
    sptr_oe_m_rto(s, least, most);
    $display("session %0d: %0d segments retransmitted (model), venue retransmitted %0d, RTO %0d to %0d ticks",
             s, sptr_oe_m_retransmits(s), sptr_oe_v_count(s, VC_RETRANSMITS), least, most);
  end
  check_run_events();
  check_port_counters();
  model_counters_check("long run");
  reg_check(OE_REG_CNT_DROP + 4 * OE_DROP_MAC_ERROR, 32'hFFFF_FFFF, rxd_error_frames, "CNT_DROP MAC_ERROR");
  for (int s = 0; s < SESSIONS; s++) begin
    state_check(s, OE_ST_ESTABLISHED, "long run");
    seq_check(s, "long run");
  end
endtask

// HOST FRAMES UNDER LOAD

bit bg_run;  // background processes of a test run while it is set

int guard_worst;  // most higher-class frames seen to start while an s_host frame waited
int guard_samples;

// Each s_host frame waits from 8 cycles after its last beat was taken, or from the end of the
// host frame before it; from then on at most 8 frames of higher classes may start before it.
task automatic host_guard_monitor();
  longint whole_q[$];
  longint higher_start[$];
  longint prev_host_end;
  int taken, long_seen, frames, counts[8];
  taken = shost_taken;
  long_seen = shost_long;
  frames = mtx_frames;
  foreach (counts[i]) counts[i] = mtx_class_count[i];
  prev_host_end = -1;
  while (bg_run && rst_n) begin
    @(posedge clk);
    if (shost_taken != taken) begin
      if (shost_long == long_seen) whole_q.push_back(cyc);
      taken = shost_taken;
      long_seen = shost_long;
    end
    if (mtx_frames != frames) begin
      frames = mtx_frames;
      if (mtx_class_count[TX_OTHER] != counts[TX_OTHER]) begin
        longint since;
        int higher;
        if (whole_q.size() == 0) tb_fail("host guard: an s_host frame left before it was taken whole");
        else begin
          since = whole_q.pop_front() + 8;
          if (prev_host_end > since) since = prev_host_end;
          higher = 0;
          foreach (higher_start[i]) if (higher_start[i] > since && higher_start[i] < mtx_first_offer) higher++;
          guard_samples++;
          if ($test$plusargs("trace"))
            $display("trace: s_host frame offered %0d, waiting from %0d, %0d higher-class frames started meanwhile",
                     mtx_first_offer, since, higher);
          if (higher > guard_worst) guard_worst = higher;
          if (higher > OE_GUARD_FRAMES)
            tb_fail($sformatf("host guard: s_host frame offered at cycle %0d after %0d frames of higher classes started while it waited from cycle %0d",
                              mtx_first_offer, higher, since));
        end
        prev_host_end = cyc;
        higher_start.delete();
      end else higher_start.push_back(mtx_first_offer);
      foreach (counts[i]) counts[i] = mtx_class_count[i];
    end
  end
endtask

// Frames for the host are made and queued by the model, so a test waits for them by count:
// delivered on m_host or skipped where drops are allowed.
// Frames for the host are made and queued by the model, so a test waits for them by count:
// each is delivered on m_host or counted as dropped for room.
task automatic wait_host_frames(int count, string what);
  longint deadline;
  int unsigned dropped;
  deadline = cyc + 200000;
  dropped = 0;
  while (rst_n && cyc < deadline && host_rx_frames + dropped < count) begin
    repeat (64) @(posedge clk);
    reg_rd(OE_REG_CNT_DROP + 4 * OE_DROP_HOST_FULL, dropped);
  end
  wait_host_quiet();
  if (host_rx_frames + dropped != count)
    tb_fail($sformatf("%s: %0d frames for the host delivered on m_host and %0d dropped for room, %0d sent",
                      what, host_rx_frames, dropped, count));
endtask

task automatic t_host_load();
  int unsigned d;
  int flood, rx_frames, long_frames, injected;
  open_sessions(SESSIONS);
  guard_worst = 0;
  guard_samples = 0;

  // receive side, m_host ready: back-to-back minimum frames for the host between venue frames,
  // none of them may be lost
  host_mode = BP_READY;
  host_drop_ok = 0;
  injected = 0;
  for (int i = 0; i < 300; i++) begin
    inject_rx(host_rx_frame($urandom % 3, (i % 4 == 0) ? 60 + $urandom % 1455 : 60));
    injected++;
    if (i % 10 == 0) venue_reports(1, 600);
    if (i % 5 == 0) send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 0, 1, VM_FIXED, 48);
  end
  wait_host_frames(injected, "host receive, m_host ready");
  rx_frames = host_rx_frames;
  $display("host receive, m_host ready: %0d frames delivered, %0d flagged, %0d missing", rx_frames,
           host_rx_flagged, host_rx_missing);
  if (host_rx_missing != 0) tb_fail("host receive: frames lost with m_host ready");

  // receive side, m_host held off and random: the FIFO fills and frames are dropped whole
  host_drop_ok = 1;
  for (int round = 0; round < 3; round++) begin
    host_mode = BP_HOLD;
    for (int i = 0; i < 80; i++) begin
      inject_rx(host_rx_frame($urandom % 3, 60 + $urandom % 1455));
      injected++;
      if (i % 8 == 0) venue_reports(1, 1460);
    end
    wait_cycles(8000);
    host_mode = BP_RANDOM;
    host_pct = 40;
    wait_host_frames(injected, "host receive, m_host held");
  end
  host_mode = BP_READY;
  reg_rd(OE_REG_CNT_DROP + 4 * OE_DROP_HOST_FULL, d);
  $display("host receive, m_host held: %0d frames sent, %0d delivered, DROP_HOST_FULL %0d",
           injected, host_rx_frames, d);
  if (d + host_rx_frames != injected)
    tb_fail($sformatf("host receive: DROP_HOST_FULL %0d and %0d frames delivered, %0d sent", d,
                      host_rx_frames, injected));
  if (d == 0) tb_fail("host receive: no frame was dropped for room");

  // The frames dropped for room stay in the testbench's list of frames for the host, so drops
  // stay allowed from here on; no further frame for the host is sent.

  // transmit side: frames of 14 to 1,514 bytes and over-long ones from s_host while plain
  // 512-byte messages keep the MAC busy, so host frames get out only by the guard
  bg_run = 1;
  fork
    host_guard_monitor();
  join_none
  long_frames = 0;
  flood = 0;
  for (int i = 0; i < 120; i++) begin
    int length;
    length = (i % 10 == 3) ? 1515 + $urandom % 600 : 14 + $urandom % 1501;
    if (length > 1514) long_frames++;
    shost_send(host_tx_frame(length), $urandom % 3 == 0 ? $urandom % 40 : 0);
    for (int k = 0; k < 4; k++) begin
      send_msg($urandom % SESSIONS, 0, 512, 0);
      flood++;
    end
    if (i % 6 == 0) venue_reports(2, 400);
    while (msgs.size() - sts_idx > 40) @(posedge clk);
  end
  wait_records();
  wait_host_quiet();
  bg_run = 0;
  wait_cycles(2);
  $display("host transmit: %0d frames sent, %0d over 1,514 bytes taken and dropped, %0d messages beside them; guard %0d samples, at most %0d higher-class frames while one waited",
           host_tx_frames, shost_long, flood, guard_samples, guard_worst);
  if (shost_long != long_frames)
    tb_fail($sformatf("host transmit: %0d over-long frames taken, %0d sent", shost_long, long_frames));
  if (guard_samples == 0) tb_fail("host transmit: no s_host frame left");
  if (guard_worst < OE_GUARD_FRAMES)
    $display("host transmit: the guard was never reached (at most %0d frames ahead)", guard_worst);
  wait_quiet();
  counters_check("host");
endtask

// PARITY INJECTION UNDER TRAFFIC

bit bg_done;

// Messages and reports on every session but one until bg_run falls
task automatic bg_traffic(int skip);
  bg_done = 0;
  while (bg_run && rst_n) begin
    int s;
    s = $urandom % SESSIONS;
    if (s != skip && sess_known[s] == 1) begin
      send_msg(s, $urandom % 2, rand_length(), 10, ($urandom % 5) != 0, VM_FIXED, 10 + $urandom % 60);
      if ($urandom % 2 == 0) sptr_oe_v_send(s, 1 + $urandom % 600, cyc);
    end
    wait_cycles(20 + $urandom % 60);
    while (msgs.size() - sts_idx > 24 && bg_run) @(posedge clk);
  end
  bg_done = 1;
endtask

task automatic bg_stop();
  bg_run = 0;
  while (!bg_done) @(posedge clk);
endtask

// The message's index in the order the engine took messages since reset, as the model counts
function automatic int msg_index(oe_msg m);
  foreach (msgs[i]) if (msgs[i] == m) return i;
  return -1;
endfunction

// The send buffer word that holds the first 16 bytes of a message, found by its contents
function automatic int sbuf_find(oe_msg m);
  for (int w = 0; w < (1 << SBUF_AW); w++) begin
    bit [143:0] word;
    bit same;
    word = par_peek(PAR_SBUF, (m.session << SBUF_AW) | w);
    same = 1;
    for (int b = 0; b < 16 && b < m.payload.size(); b++)
      if (word[8*b+:8] !== m.payload[b]) same = 0;
    if (same) return (m.session << SBUF_AW) | w;
  end
  return -1;
endfunction

// The descriptor of a SENT message, found by its sequence number, length and sent bit
function automatic int desc_find(oe_msg m);
  for (int d = 0; d < (1 << DESC_AW); d++) begin
    bit [143:0] word;
    word = par_peek(PAR_DESC_RCL, (m.session << DESC_AW) | d);
    if (word[31:0] == m.rec_seq && word[41:32] == m.payload.size() && word[42])
      return (m.session << DESC_AW) | d;
  end
  return -1;
endfunction

// PARITY holds the RAM code and word address of the failure and STATUS bit 2 is set; CONTROL
// bit 2 then clears both.
task automatic parity_record_check(int ram, int address, string what);
  int unsigned d;
  reg_rd(OE_REG_PARITY, d);
  if (d[3:0] != ram || d[31:8] != address)
    tb_fail($sformatf("%s: PARITY reads %h, expected RAM %0d address %h", what, d, ram, address));
  reg_check(OE_REG_STATUS, 1 << OE_STAT_PARITY, 1 << OE_STAT_PARITY, $sformatf("%s: STATUS bit 2", what));
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN) | (1 << OE_CTRL_PAR_CLEAR));
  reg_check(OE_REG_PARITY, 32'hFFFF_FFFF, 0, $sformatf("%s: PARITY after the clear", what));
  reg_check(OE_REG_STATUS, 1 << OE_STAT_PARITY, 0, $sformatf("%s: STATUS bit 2 after the clear", what));
  reg_check(OE_REG_CONTROL, 32'h7, 3, $sformatf("%s: CONTROL after the clear", what));
endtask

// A session that parity reset: CLOSED with its PARITY event and an RST at snd_nxt, then opened
// again. The RST is waited for before the open, because an open drops an RST still owed.
int par_mark;  // frames logged before the flip

task automatic parity_session_reset(int s, string what);
  oe_seg g;
  int index;
  ev_wait(s, OE_EV_PARITY, 40000, what);
  state_wait(s, OE_ST_CLOSED, 4000, what);
  sess_reset_seen(s);
  tx_wait(s, F_RST, par_mark, 4000, {what, ", RST of the reset session"}, g, index);
  if (g != null && g.seq != frame_seq_next[s])
    tb_fail($sformatf("%s: RST at %h, snd_nxt %h", what, g.seq, frame_seq_next[s]));
  sptr_oe_v_set_ack_delay(s, 0);
  open_one(s, $urandom, $urandom);
endtask

// A speculative message waits for its launch cycle (SPEC_DELAY 250), with a send verdict due
// 200 cycles after its first beat; its first word fails parity once it is stored.
task automatic parity_sbuf_new(int s);
  oe_msg m, next;
  int address;
  string what;
  what = "parity, send buffer for a new message";
  m = new_msg(s, 1, 17 + $urandom % 480);
  build_beats(m);
  send(m);
  give_verdict(m, 1, VM_FIXED, 200);
  while (rst_n && m.e_acc < 0) @(posedge clk);
  wait_cycles(12);
  address = sbuf_find(m);
  if (address < 0) begin
    tb_fail($sformatf("%s: message %0d not found in the send buffer", what, m.id));
    return;
  end
  if (m.f_acc + 200 <= cyc) tb_fail($sformatf("%s: message %0d found too late", what, m.id));
  par_flip(PAR_SBUF, address, 128);
  sptr_oe_parity(PAR_SBUF, s, msg_index(m), cyc);
  m.parity_bad = 1;
  ev_expect(s, OE_EV_PARITY);
  wait_record(m);
  if (m.outcome != OE_OUT_PARITY || !m.framed || !m.frame_bad)
    tb_fail($sformatf("%s: message %0d %s, framed %0d, bad FCS %0d; expected PARITY with an aborted frame",
                      what, m.id, outcome_name(m.outcome), m.framed, m.frame_bad));
  parity_record_check(PAR_SBUF, address, what);
  ev_wait(s, OE_EV_PARITY, 4000, what);
  state_check(s, OE_ST_ESTABLISHED, what);

  // the session goes on at the same sequence number
  next = new_msg(s, 0, 1 + $urandom % 512);
  build_beats(next);
  send(next);
  check_outcome(next, OE_OUT_SENT, {what, ", the next message"});
endtask

// A SENT message that the venue does not acknowledge: its first word fails parity before the
// retransmission timer expires, so the retransmission is aborted and the session reset.
task automatic parity_sbuf_rtx(int s);
  oe_msg m;
  int address;
  string what;
  what = "parity, send buffer for a retransmission";
  sptr_oe_v_set_ack_delay(s, 1_000_000);
  wait_cycles(2000);
  m = new_msg(s, 0, 17 + $urandom % 480);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, what);
  address = sbuf_find(m);
  if (address < 0) begin
    tb_fail($sformatf("%s: message %0d not found in the send buffer", what, m.id));
    return;
  end
  par_mark = tx_segs.size();
  par_flip(PAR_SBUF, address, 128);
  sptr_oe_parity(PAR_SBUF, s, msg_index(m), cyc);
  ev_expect(s, OE_EV_PARITY);
  parity_session_reset(s, what);
  parity_record_check(PAR_SBUF, address, what);
endtask

// A SENT message whose descriptor fails parity in both copies (or, with +desc_copy=rcl, in
// the copy the reclaimer reads) while the venue holds its ACK. The session is reset, and the
// descriptor's words stay taken until the engine is reset: with the venue holding its ACKs,
// the reopened session then takes 512-byte messages only until the buffer less those words
// is full.
task automatic parity_desc(int s);
  oe_msg m;
  int address, lost, taken, fit, copy_ram;
  string what, copy;
  what = "parity, descriptor";
  copy_ram = PAR_DESC;
  if ($value$plusargs("desc_copy=%s", copy) && copy == "rcl") begin
    copy_ram = PAR_DESC_RCL;
    what = "parity, descriptor, reclaimer's copy";
  end

  // The reopened session starts with an RTO far beyond the refill below, because a
  // retransmission would make the venue acknowledge at once and free words.
  reg_wr(OE_REG_RTO_INIT, 4000);
  sptr_oe_v_set_ack_delay(s, 1_000_000);
  wait_cycles(2000);
  m = new_msg(s, 0, 400 + $urandom % 113);
  build_beats(m);
  send(m);
  check_outcome(m, OE_OUT_SENT, what);
  wait_cycles(4);
  address = desc_find(m);
  if (address < 0) begin
    tb_fail($sformatf("%s: message %0d not found in the descriptor RAM", what, m.id));
    return;
  end
  par_mark = tx_segs.size();
  par_flip(copy_ram, address, 0);
  sptr_oe_parity(PAR_DESC, s, msg_index(m), cyc);
  ev_expect(s, OE_EV_PARITY);
  parity_session_reset(s, what);
  parity_record_check(PAR_DESC, address, what);

  // the reopened session's buffer less the lost words
  lost = (m.payload.size() + 15) / 16;
  fit = ((1 << SBUF_AW) - lost) / 32;
  if (fit > (1 << DESC_AW) - 1) fit = (1 << DESC_AW) - 1;
  wait_cycles(3000);
  sptr_oe_v_set_ack_delay(s, 1_000_000);
  taken = 0;
  begin
    oe_msg refill[$];
    for (int i = 0; i <= fit; i++) begin
      oe_msg k;
      k = new_msg(s, 0, 512);
      build_beats(k);
      send(k);
      refill.push_back(k);
    end
    foreach (refill[i]) begin
      wait_record(refill[i]);
      if (refill[i].outcome == OE_OUT_SENT) taken++;
      else if (refill[i].outcome != OE_OUT_SPACE)
        tb_fail($sformatf("%s: message %0d after the reset is %s", what, refill[i].id,
                          outcome_name(refill[i].outcome)));
    end
  end
  $display("%s: %0d words lost, %0d messages of 512 bytes taken after the reset, %0d expected",
           what, lost, taken, fit);
  if (taken != fit)
    tb_fail($sformatf("%s: %0d messages of 512 bytes taken with %0d words lost, expected %0d",
                      what, taken, lost, fit));
  sptr_oe_v_set_ack_delay(s, 0);
  reg_wr(OE_REG_RTO_INIT, 150);
endtask

// A venue segment held in the receive buffer with m_rx held off: a word of its payload fails
// parity, so the packet ends with m_rx_tuser and the session is reset.
task automatic parity_rbuf(int s);
  bit [7:0] frame[$];
  int address, count, flagged;
  longint deadline;
  string what;
  what = "parity, receive buffer";

  // The model expects the flag on the session's next packet, so the venue's earlier bytes are
  // delivered first and its next segment is made long enough to be the one captured.
  deadline = cyc + 5000;
  while (rst_n && cyc < deadline && rx_delivered[s] < sptr_oe_v_tx_length(s)) @(posedge clk);
  rx_mode = BP_HOLD;
  wait_cycles(200);
  count = rx_session_frames[s];
  sptr_oe_v_set_segment_min(s, 64);
  sptr_oe_v_send(s, 64 + $urandom % 400, cyc);
  frame.delete();
  while (rst_n && frame.size() < 64) begin
    @(posedge clk);
    if (rx_session_frames[s] != count) begin
      count = rx_session_frames[s];
      if (rxd_bytes.size() >= 64 && {rxd_bytes[36], rxd_bytes[37]} == sess_lport[s]) frame = rxd_bytes;
    end
  end
  sptr_oe_v_set_segment_min(s, 0);
  wait_cycles(16);
  address = -1;
  if (frame.size() < 64 || {frame[36], frame[37]} != sess_lport[s])
    tb_fail($sformatf("%s: the venue's segment was not captured", what));
  else
    for (int w = 0; w < (1 << RBUF_AW) && address < 0; w++) begin
      bit [143:0] word;
      bit same;
      word = par_peek(PAR_RBUF, w);
      same = 1;
      for (int b = 0; b < 16; b++) if (word[8*b+:8] !== frame[48+b]) same = 0;
      if (same) address = w;
    end
  if (address < 0) begin
    tb_fail($sformatf("%s: segment not found in the receive buffer", what));
    rx_mode = BP_READY;
    return;
  end

  // The parity bit of the first byte of the frame's last word, which is payload and too far
  // into the packet to have been read ahead of m_rx.
  address = last_word(address + (1 << RBUF_AW) - 3, frame.size(), 1 << RBUF_AW);
  wait_cycles(600);
  par_mark = tx_segs.size();
  par_flip(PAR_RBUF, address, 128);
  sptr_oe_parity(PAR_RBUF, s, 0, cyc);
  rx_parity_ok = 1;
  flagged = rx_parity_packets;
  ev_expect(s, OE_EV_PARITY);
  rx_mode = BP_READY;

  // Segments the session took before the reset are still delivered, so the session is opened
  // again only once the venue's bytes are through or a while has passed.
  deadline = cyc + 5000;
  while (rst_n && cyc < deadline && rx_delivered[s] < sptr_oe_v_tx_length(s)) @(posedge clk);
  parity_session_reset(s, what);
  if (rx_parity_packets != flagged + 1)
    tb_fail($sformatf("%s: %0d packets ended with m_rx_tuser, expected 1", what,
                      rx_parity_packets - flagged));
  parity_record_check(PAR_RBUF, address, what);
  rx_parity_ok = 0;
endtask

// The host FIFO word that holds byte 0 of a frame, found by bytes 16 to 47 in the two words
// after it (the first 16 bytes of two frames can be equal)
function automatic int host_find(int ram, bit [7:0] bytes[$]);
  int depth;
  depth = 1 << HOST_AW;
  for (int w = 0; w < depth; w++) begin
    bit [143:0] first, second;
    bit same;
    first = par_peek(ram, (w + 1) % depth);
    second = par_peek(ram, (w + 2) % depth);
    same = 1;
    for (int b = 0; b < 16; b++) begin
      if (first[8*b+:8] !== bytes[16+b]) same = 0;
      if (second[8*b+:8] !== bytes[32+b]) same = 0;
    end
    if (same) return w;
  end
  return -1;
endfunction

// The last word of a frame in a FIFO or ring of the given depth, from the word of its byte 0
function automatic int last_word(int first, int length, int depth);
  return (first + (length + 15) / 16 - 1) % depth;
endfunction

// A frame for the host waits in the receive-side FIFO with m_host held off; its last word
// fails parity, so it is delivered with m_host_tuser and a PARITY event of session 0. The last
// word is chosen because the FIFO may have read its first words ahead.
task automatic parity_host_rx();
  bit [7:0] bytes[$];
  int first, address, flagged, waiting;
  longint deadline;
  string what;
  what = "parity, receive-side host FIFO";
  host_mode = BP_HOLD;
  wait_cycles(100);
  waiting = host_exp.size();
  inject_rx(host_rx_frame($urandom % 3, 100 + $urandom % 400));
  deadline = cyc + 20000;
  while (rst_n && host_exp.size() == waiting && cyc < deadline) @(posedge clk);
  if (host_exp.size() == waiting) begin
    tb_fail($sformatf("%s: the frame for the host was never driven", what));
    host_mode = BP_READY;
    return;
  end
  bytes = host_exp[$].bytes;
  wait_cycles(16);
  first = host_find(PAR_HRX, bytes);
  if (first < 0) begin
    tb_fail($sformatf("%s: frame not found in the FIFO", what));
    host_mode = BP_READY;
    return;
  end
  address = last_word(first, bytes.size(), 1 << HOST_AW);
  par_flip(PAR_HRX, address, 128);
  sptr_oe_parity(PAR_HRX, 0, 0, cyc);
  hrx_parity_ok = 1;
  flagged = host_rx_flagged;
  ev_expect(0, OE_EV_PARITY);
  host_mode = BP_READY;
  wait_host_quiet();
  if (host_rx_flagged != flagged + 1)
    tb_fail($sformatf("%s: %0d frames ended with m_host_tuser, expected 1", what,
                      host_rx_flagged - flagged));
  ev_wait(0, OE_EV_PARITY, 4000, what);
  parity_record_check(4, address, what);
  hrx_parity_ok = 0;
endtask

// An s_host frame waits in the transmit-side FIFO with transmit disabled; its last word fails
// parity, so it is sent with a bad FCS and a PARITY event of session 0.
task automatic parity_host_tx();
  oe_frame f;
  int first, address, bad, taken;
  string what;
  what = "parity, transmit-side host FIFO";
  reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_RX_EN);
  wait_mac_idle();
  taken = shost_taken;
  f = host_tx_frame(100 + $urandom % 400);
  shost_send(f);
  while (rst_n && shost_taken == taken) @(posedge clk);
  wait_cycles(16);
  first = host_find(PAR_HTX, f.bytes);
  if (first < 0) begin
    tb_fail($sformatf("%s: frame not found in the FIFO", what));
    reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
    return;
  end
  address = last_word(first, f.bytes.size(), 1 << HOST_AW);
  par_flip(PAR_HTX, address, 128);
  sptr_oe_parity(PAR_HTX, 0, 0, cyc);
  host_tx_bad_ok = 1;
  bad = host_tx_bad;
  ev_expect(0, OE_EV_PARITY);
  reg_wr(OE_REG_CONTROL, (1 << OE_CTRL_TX_EN) | (1 << OE_CTRL_RX_EN));
  wait_host_quiet();
  if (host_tx_bad != bad + 1)
    tb_fail($sformatf("%s: %0d s_host frames sent with a bad FCS, expected 1", what,
                      host_tx_bad - bad));
  ev_wait(0, OE_EV_PARITY, 4000, what);
  parity_record_check(4, (1 << 23) | address, what);
  host_tx_bad_ok = 0;
endtask

task automatic t_parity();
  string which;
  int s;
  if (!$value$plusargs("case=%s", which)) which = "sbuf_new";
  space_check = 0;  // parity losses and resets are beyond the space bookkeeping
  open_sessions(SESSIONS);
  reg_wr(OE_REG_PRESCALE, 15);
  reg_wr(OE_REG_RTO_INIT, 150);
  reg_wr(OE_REG_RTO_MIN, 100);
  reg_wr(OE_REG_RTO_MAX, 4000);

  // The message of the send-buffer case waits 250 cycles for its launch. SPEC_DELAY is
  // written before any traffic, so that no message is in flight when it changes.
  if (which == "sbuf_new") reg_wr(OE_REG_SPEC_DELAY, 250);
  bg_run = 1;
  for (int round = 0; round < 3; round++) begin
    // a session of its own each round, because a descriptor's lost words stay lost
    s = 1 + round;

    // The length word case makes its own stream of plain messages, because a speculative
    // message may go ahead of a due frame.
    if (which == "host_tx_len") bg_done = 1;
    else
      fork
        bg_traffic(s);
      join_none
    wait_cycles(500);
    case (which)
      "sbuf_new": parity_sbuf_new(s);
      "sbuf_rtx": parity_sbuf_rtx(s);
      "desc": parity_desc(s);
      "rbuf": parity_rbuf(s);
      "host_rx": parity_host_rx();
      "host_tx": parity_host_tx();
      "host_tx_len": parity_host_tx_len(round);
      default: tb_fail($sformatf("parity: no case %s", which));
    endcase
    bg_stop();
    bg_run = 1;
  end
  bg_run = 0;
  wait_quiet();
  ev_drain("parity");
  counters_check("parity");
endtask

// REGISTER MAP

localparam RK_NONE = 0;
localparam RK_RO = 1;
localparam RK_RW = 2;
localparam RK_WO = 3;

// What an address is at this size, by the register map
function automatic int reg_kind(int a);
  int s, offset;
  if (a <= OE_REG_IRQ_ENABLE) begin
    if (a == OE_REG_ID || a == OE_REG_STATUS || a == OE_REG_PARITY || a == OE_REG_EVENT)
      return RK_RO;
    return RK_RW;
  end
  if (a >= OE_REG_CNT_OUTCOME && a < OE_REG_CNT_OUTCOME + 4 * OE_OUT_COUNT) return RK_RO;
  if (a >= OE_REG_CNT_DROP && a < OE_REG_CNT_DROP + 4 * OE_DROP_COUNT) return RK_RO;
  if (a >= OE_REG_CNT_HOST_RX && a <= OE_REG_CNT_HOST_TX_DROP) return RK_RO;
  if (a >= OE_REG_CNT_SESSION && a < 'h400) begin
    s = (a - OE_REG_CNT_SESSION) / 16;
    offset = (a - OE_REG_CNT_SESSION) % 16;
    return (s < SESSIONS && offset <= OE_CNT_SESS_RCVD) ? RK_RO : RK_NONE;
  end
  if (a >= 'h400) begin
    s = (a - 'h400) / 64;
    offset = (a - 'h400) % 64;
    if (s >= SESSIONS || offset > OE_SR_WINDOW) return RK_NONE;
    if (offset == OE_SR_COMMAND) return RK_WO;
    return (offset < OE_SR_COMMAND) ? RK_RW : RK_RO;
  end
  return RK_NONE;
endfunction

// The bits a read-write register keeps
function automatic int unsigned reg_width_mask(int a);
  if (a >= 'h400) begin
    case ((a - 'h400) % 64)
      OE_SR_CFG: return 32'h1;
      OE_SR_REMOTE_MAC_HI, OE_SR_RCV_WND, OE_SR_INFLIGHT: return 32'hFFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  end
  case (a)
    OE_REG_CONTROL: return 32'h3;
    OE_REG_IP_CFG: return 32'h3FFF;
    OE_REG_SPEC_DELAY: return 32'hFF;
    OE_REG_RETRY_MAX: return 32'hF;
    OE_REG_IRQ_ENABLE: return 32'h1;
    OE_REG_LOCAL_MAC_LO, OE_REG_LOCAL_IP: return 32'hFFFF_FFFF;
    default: return 32'hFFFF;
  endcase
endfunction

// The value a read-write register takes in reset
function automatic int unsigned reg_reset_value(int a);
  if (a >= 'h400) return ((a - 'h400) % 64 == OE_SR_INFLIGHT) ? 32'hFFFF : 0;
  case (a)
    OE_REG_IP_CFG: return OE_RST_TTL;
    OE_REG_SPEC_DELAY: return OE_RST_SPEC_DELAY;
    OE_REG_ACK_DELAY: return OE_RST_ACK_DELAY;
    OE_REG_PRESCALE: return OE_RST_PRESCALE;
    OE_REG_RTO_INIT: return OE_RST_RTO_INIT;
    OE_REG_RTO_MIN: return OE_RST_RTO_MIN;
    OE_REG_RTO_MAX: return OE_RST_RTO_MAX;
    OE_REG_RETRY_MAX: return OE_RST_RETRY_MAX;
    OE_REG_TIME_WAIT: return OE_RST_TIME_WAIT;
    OE_REG_MAC_RATE: return OE_RST_MAC_RATE;
    OE_REG_LOCAL_MSS: return OE_RST_LOCAL_MSS;
    default: return 0;
  endcase
endfunction

// Every address read after reset, then every address that is not mapped or is read-only
// written with ones, and every read-write register with two patterns and its reset value
// again. Unmapped addresses read zero, the rest as the model has them (reset values, ID,
// zero counters, CLOSED sessions); a read-write register keeps the bits of its width. Then
// the sessions open and carry traffic as usual.
task automatic t_reg_map();
  int unsigned d;
  int unmapped, read_only, read_write;
  unmapped = 0;
  read_only = 0;
  read_write = 0;
  for (int a = 0; a < 'h1000; a += 4) begin
    reg_rd(a, d);
    if (reg_kind(a) == RK_NONE && d != 0)
      tb_fail($sformatf("register map: unmapped %03h reads %h after reset", a, d));
    if (a == OE_REG_ID && d != OE_ID_VALUE) tb_fail($sformatf("register map: ID reads %h", d));
  end
  for (int a = 0; a < 'h1000; a += 4) begin
    int k;
    k = reg_kind(a);
    if (k == RK_NONE || k == RK_RO) begin
      reg_wr(a, 32'hFFFF_FFFF);
      if (k == RK_NONE) unmapped++;
      else read_only++;
    end
  end
  for (int a = 0; a < 'h1000; a += 4) begin
    int k;
    k = reg_kind(a);
    reg_rd(a, d);
    if (k == RK_NONE && d != 0)
      tb_fail($sformatf("register map: unmapped %03h reads %h after a write of ones", a, d));
    if (k == RK_RO && a != OE_REG_ID && a != OE_REG_EVENT && a != OE_REG_STATUS && d != 0 &&
        !(a >= 'h400 && (a - 'h400) % 64 >= OE_SR_SND_UNA))
      tb_fail($sformatf("register map: read-only %03h reads %h after a write of ones", a, d));
    if (a == OE_REG_ID && d != OE_ID_VALUE)
      tb_fail($sformatf("register map: ID reads %h after a write of ones", d));
  end
  for (int a = 0; a < 'h1000; a += 4) begin
    int unsigned patterns[2] = '{32'hFFFF_FFFF, 32'h5A5A_A5A5};
    if (reg_kind(a) != RK_RW) continue;
    read_write++;
    foreach (patterns[i]) begin
      reg_wr(a, patterns[i]);
      reg_rd(a, d);
      if ((d & reg_width_mask(a)) != (patterns[i] & reg_width_mask(a)))
        tb_fail($sformatf("register map: %03h reads %h after a write of %h", a, d, patterns[i]));
    end
    reg_wr(a, reg_reset_value(a));
    reg_check(a, 32'hFFFF_FFFF, reg_reset_value(a), $sformatf("register map: %03h back at its reset value", a));
  end
  $display("register map: %0d unmapped and %0d read-only addresses written, %0d read-write registers",
           unmapped, read_only, read_write);
  reg_wr(OE_REG_CONTROL, 1 << OE_CTRL_PAR_CLEAR);
  open_sessions(SESSIONS);
  for (int i = 0; i < 200; i++) begin
    send_msg($urandom % SESSIONS, $urandom % 2, rand_length(), 10, ($urandom % 4) != 0, VM_FIXED, 10 + $urandom % 60);
    if (i % 4 == 0) venue_reports(1, 1460);
  end
  wait_records();
  wait_quiet();
  ev_drain("register map");
  counters_check("register map");
endtask

task automatic run_stress(input string name, output bit found);
  found = 1;
  case (name)
    "reset_ports": t_reset_ports();
    "stress_random": t_stress_random();
    "host_load": t_host_load();
    "parity": t_parity();
    "reg_map": t_reg_map();
    default: found = 0;
  endcase
endtask
