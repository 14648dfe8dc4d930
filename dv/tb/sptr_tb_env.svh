// MESSAGES AND RECORDS

class sptr_msg;
  bit [63:0] data[$];
  bit [7:0]  keep[$];
  bit        last[$];
  int        gap[$];  // idle cycles before the beat

  function void add_beat(bit [63:0] d, bit [7:0] k, bit l, int g);
    data.push_back(d);
    keep.push_back(k);
    last.push_back(l);
    gap.push_back(g);
  endfunction
endclass

// One message seen at the input, in input order
class sptr_in_rec;
  int          id;
  longint      b0;
  longint      b1;
  longint      anchor;
  int          nbeats;
  bit          done;
  bit          anchored;
  bit [63:0]   data[8];
  bit [7:0]    keep[8];
  bit          last[8];
  longint      tick;
  bit          ticked;    // tick taken at the job cycle
  int          reason;
endclass

// One expected output record
class sptr_exp_rec;
  int          id;
  bit          is_pass;
  bit [255:0]  rec;
  bit [63:0]   beats[8];
  longint      b0;
  longint      due;
  int          reason;
  int          acct;
  int          side;
  int          stored;
  bit          has_alt;    // either of two records is correct
  bit [255:0]  rec_alt;
  bit          flip_ok;    // Gate-X: a pass or NO_HANDLE either way, see handle_window
endclass

// A register effect waiting for its place in the message order
class sptr_action;
  int          kind;
  int          key;      // 0 first beat, 1 second beat, 2 anchor
  longint      thr;      // applies before the first message whose key cycle is at or above
  longint      hcyc;
  int          table_id;
  int          index;
  int unsigned words[11];
  int          nwords;
  int          op;
  int          target;
  bit [63:0]   a;
  bit [63:0]   b;
  int          bad;
  int unsigned value;
  bit          applied;
  bit [63:0]   ra;
  bit [63:0]   rb;
  int          perr;
  bit [3:0]    strb;
  int unsigned base;     // SEQ_LAST: value kept in the unstrobed bytes
  sptr_action  owner;    // SEQ_LAST base: the write that takes it
endclass

localparam ACT_KILL = 0;
localparam ACT_BUSDATE = 1;
localparam ACT_SEQ = 2;
localparam ACT_COMMIT = 3;
localparam ACT_XACC = 4;
localparam ACT_INJ_BKT = 5;
localparam ACT_OOT_COMMIT = 6;
localparam ACT_INJ_BKT_WITHDRAW = 7;
localparam ACT_SEQ_BASE = 8;

localparam KEY_B0 = 0;
localparam KEY_B1 = 1;
localparam KEY_ANCHOR = 2;

// A message goes to the model in the cycle before its bucket write (j32), so that an INJECT
// write that the bucket write takes is already known. Its tick is taken at the job cycle.
localparam MODEL_LAG = JOB_OFS + J_DECIDE - 1;

// TESTBENCH STATE

int          n_err;
longint      cyc;
int          msg_started;       // messages whose first beat was accepted since reset
int          msg_b1_seen;       // messages whose second beat (or end) was seen
int          msg_sent;          // messages handed to the driver
sptr_in_rec  in_q[$];           // seen at the input, not yet given to the model
sptr_in_rec  cur_in;
sptr_exp_rec exp_q[$];
sptr_action  act_q[$];

// output side
longint      prev_done;         // cycle of the last handshake of the previous record
bit          out_active;        // head record has started
int          missed_id;         // record already reported as not offered
int          out_beat;
bit [63:0]   pass_seen[8];
bit          pass_hold;         // pass tvalid seen and not yet accepted
bit [63:0]   pass_hold_data;
bit          rej_hold;
bit [255:0]  rej_hold_data;
int          bp_mode_pass;      // 0 ready, 1 random, 2 held off
int          bp_mode_rej;
int          bp_pct_pass;
int          bp_pct_rej;

// statistics
longint      lat_min;
longint      lat_max;
int          n_out;
int          n_pass_out;
int          n_rej_out;
int          tally[32];
bit          expect_lat48;
int          n_alt_seen;
bit [255:0]  last_rec;
bit          expect_tready_high;
int          n_in_msgs;

// tick mirror
bit          tick_cal;
bit          tick_cal_req;
longint      tick_cal_value;
longint      tick_cal_cyc;
longint      m_tick;
longint      tick_hist[longint];
longint      m_pcnt;
int unsigned prescale_now;
int unsigned prescale_next;
longint      prescale_eff;
bit          prescale_pend;

// reset and sweep
longint      rst_rise_cyc;
bit          sweep_seen;
longint      sweep_cyc;
bit          in_reset;
bit          in_msg;            // first beat accepted, tlast not yet
bit          in_reset_first_read;

// register shadows (mirrored from writes, never read from the design)
int unsigned sh_control;
int unsigned sh_busdate;
int unsigned sh_prescale;
int unsigned sh_inject;
int unsigned sh_stage[3][11];
int unsigned sh_xacc_a_lo;
int unsigned sh_xacc_a_hi;
int unsigned sh_xacc_b_lo;
int unsigned sh_xacc_b_hi;
int unsigned sh_oot_stage[6];

// committed entries as applied to the model, for stimulus choice only
int unsigned tb_ins[int][7];
int unsigned tb_acc[int][11];
int unsigned tb_iss[int][3];

// locks keep random orders away from entries whose update is in its free window
int          lock_acct[int];
int          lock_instr[int];
int          lock_issuer[int];

// touched by passes, for the exposure comparison
bit          touched_acct[int];
bit          touched_issuer[int];

// watchdog
longint      last_progress;
int          wd_limit;
bit          axil_busy;
bit          axil_slow;         // hold bready and rready off for a few cycles
bit          axil_w_late;       // address and data in separate cycles, junk while not valid
bit          drv_busy;
int          drv_pending;

// hold ring and descriptor use as seen from the ports
int          ring_used;         // stored beats of messages not yet completely sent
int          desc_used;         // messages not yet completely sent
bit [3:0]    full_hist;         // ring or queue full in the last cycles
int          n_tready_low;
longint      last_end_cyc;
longint      last_full_cyc;

// register write monitor
bit          wmon_aw;
bit          wmon_w;
bit [11:0]   wmon_addr;
bit [31:0]   wmon_data;
bit [3:0]    wmon_strb;
sptr_action  wmon_act;
longint      wmon_h;
bit          wmon_done;

// free-window bookkeeping of commits and accesses
sptr_in_rec  hist_q[$];

// FIELD HELPERS

function automatic int sweep_cycles();
  int m;
  m = INSTR_AW;
  if (ACCT_AW > m) m = ACCT_AW;
  if (ISSUER_AW > m) m = ISSUER_AW;
  if (GATE_X && HANDLE_AW > m) m = HANDLE_AW;
  return 1 << m;
endfunction

function automatic int msg_acct(sptr_in_rec m);
  /* verilator no_inline_task */
  return m.data[0][31:16];
endfunction

function automatic int msg_instr(sptr_in_rec m);
  /* verilator no_inline_task */
  return m.data[1][15:0];
endfunction

function automatic int ins_issuer_of(int instr);
  if (tb_ins.exists(instr)) return (tb_ins[instr][0] >> 16) & 32'h3FF;
  return 0;
endfunction

// CRC-32 OF IEEE 802.3 OVER BYTES 0 TO 59

function automatic bit [31:0] crc32_order(bit [63:0] beats[8]);
  /* verilator no_inline_task */
  bit [31:0] crc;
  bit [7:0] by;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < 60; i++) begin
    by = beats[i / 8][8*(i%8)+:8];
    crc = crc ^ {24'h0, by};
    for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  return ~crc;
endfunction

// MODEL SEQUENCER

function automatic longint head_key(int key);
  sptr_in_rec h;
  if (in_q.size() == 0) return cyc + 1;
  h = in_q[0];
  case (key)
    KEY_B0: return h.b0;
    KEY_B1: begin
      if (h.nbeats >= 2) return h.b1;
      if (h.done) return h.b0 + 1;
      return cyc + 1;
    end
    default: begin
      if (h.anchored) return h.anchor;
      return cyc + 1;
    end
  endcase
endfunction

task automatic apply_action(sptr_action a);
  longint unsigned ra, rb;
  int perr;
  case (a.kind)
    ACT_KILL: sptr_m_set_kill(a.value & 1);
    ACT_BUSDATE: sptr_m_set_busdate(a.value);
    ACT_SEQ_BASE: a.owner.base = sptr_m_get_seq_last();
    ACT_SEQ: sptr_m_set_seq_last(merge_strb(a.base, a.value, a.strb));
    ACT_INJ_BKT: sptr_m_inject_bucket();
    ACT_INJ_BKT_WITHDRAW: sptr_m_inject_bucket_withdraw();
    ACT_COMMIT: begin
      for (int w = 0; w < a.nwords; w++) sptr_m_stage_word(a.table_id, w, a.words[w]);
      sptr_m_commit(a.table_id, a.index, a.bad);
      for (int w = 0; w < a.nwords; w++) begin
        if (a.table_id == 0) tb_ins[a.index][w] = a.words[w];
        if (a.table_id == 1) tb_acc[a.index][w] = a.words[w];
        if (a.table_id == 2) tb_iss[a.index][w] = a.words[w];
      end
    end
    ACT_OOT_COMMIT: begin
      for (int w = 0; w < 6; w++) sptr_m_stage_word(6, w, a.words[w]);
      sptr_m_commit(6, a.index, a.bad);
    end
    ACT_XACC: begin
      if (GATE_X) flush_reports(a.hcyc - RPT_XACC_BEFORE);
      sptr_m_xacc(a.op, a.target, a.index, a.a, a.b, a.bad, ra, rb, perr);
      a.ra = ra;
      a.rb = rb;
      a.perr = perr;
    end
    default: ;
  endcase
  a.applied = 1;
endtask

task automatic apply_ready_actions();
  int i;
  i = 0;
  while (i < act_q.size()) begin
    if (head_key(act_q[i].key) >= act_q[i].thr) begin
      apply_action(act_q[i]);
      act_q.delete(i);
    end else i++;
  end
endtask

function automatic bit [63:0] rdbk_word2(int table_id, int index, int w);
  /* verilator no_inline_task */
  int unsigned lo, hi;
  int perr;
  sptr_m_readback(table_id, index, w, lo, perr);
  sptr_m_readback(table_id, index, w + 1, hi, perr);
  return {hi, lo};
endfunction

// Check the running sums of a pass against the limits held in the model
task automatic check_pass_limits(sptr_in_rec m);
  int acct, instr, iss, side, perr;
  int unsigned w0;
  bit [63:0] lim, open;
  acct  = msg_acct(m);
  instr = msg_instr(m);
  side  = m.data[1][16];
  sptr_m_readback(0, instr, 0, w0, perr);
  iss = (w0 >> 16) & 32'h3FF;
  touched_acct[acct] = 1;
  touched_issuer[iss] = 1;
  lim  = rdbk_word2(1, acct, side ? 7 : 5);
  open = sptr_m_acct_open(acct, side);
  if (open > lim) begin
    $error("pass of message %0d leaves account %0d side %0d at %0d above limit %0d", m.id, acct,
           side, open, lim);
    n_err++;
  end
  lim  = rdbk_word2(2, iss, 1);
  open = sptr_m_issuer_open(iss);
  if (open > lim) begin
    $error("pass of message %0d leaves issuer %0d at %0d above limit %0d", m.id, iss, open, lim);
    n_err++;
  end
endtask

task automatic model_message(sptr_in_rec m);
  int is_pass, n;
  longint unsigned r0, r1, r2, r3;
  sptr_exp_rec e;
  n = (m.nbeats < 8) ? m.nbeats : 8;
  for (int i = 0; i < n; i++) sptr_m_msg_beat(m.data[i], m.keep[i], m.last[i]);
  sptr_m_msg_end(m.tick, is_pass, r0, r1, r2, r3);
  e = new();
  e.id = m.id;
  e.is_pass = (is_pass != 0);
  e.rec = {r3, r2, r1, r0};
  for (int i = 0; i < 8; i++) e.beats[i] = m.data[i];

  // Gate-X stamps the handle and a new CRC; the model gives the pass as sent
  if (GATE_X && e.is_pass) for (int i = 0; i < 8; i++) e.beats[i] = sptr_m_pass_beat(i);
  e.b0 = m.b0;
  e.due = m.anchor + 49 - n;
  e.reason = e.is_pass ? 0 : e.rec[255:248];
  m.reason = e.reason;
  if (GATE_X) e.flip_ok = handle_window(m, e);
  e.acct = msg_acct(m);
  e.side = m.data[1][16];
  e.stored = n;
  exp_q.push_back(e);
  last_rec = e.rec;
  if (e.is_pass) check_pass_limits(m);
  hist_q.push_back(m);
  if (hist_q.size() > 512) void'(hist_q.pop_front());
endtask

task automatic sequencer_step();
  venue_seq_early();
  apply_ready_actions();
  foreach (in_q[i]) begin
    if (in_q[i].anchored && !in_q[i].ticked && in_q[i].anchor + JOB_OFS <= cyc) begin
      if (in_q[i].anchor + JOB_OFS < cyc) begin
        $error("testbench: message %0d job cycle missed", in_q[i].id);
        n_err++;
      end
      if (!tick_cal) begin
        $error("testbench: message %0d before tick calibration", in_q[i].id);
        n_err++;
      end
      in_q[i].tick = m_tick;
      in_q[i].ticked = 1;
    end
  end
  while (in_q.size() > 0 && in_q[0].anchored && in_q[0].anchor + MODEL_LAG <= cyc) begin
    sptr_in_rec m;
    if (in_q[0].anchor + MODEL_LAG < cyc) begin
      $error("testbench: message %0d reached the model late", in_q[0].id);
      n_err++;
    end
    m = in_q.pop_front();
    model_message(m);
    apply_ready_actions();
  end
  venue_seq_late();
endtask

// INPUT MONITOR

task automatic input_step();
  if (s_ord_tvalid && s_ord_tready) begin
    last_progress = cyc;
    if (cur_in == null) begin
      cur_in = new();
      cur_in.id = n_in_msgs;
      n_in_msgs++;
      cur_in.b0 = cyc;
      cur_in.reason = -1;
      cur_in.nbeats = 0;
      in_q.push_back(cur_in);
      msg_started++;
      desc_used++;
      ring_used += 8;
    end
    if (cur_in.nbeats < 8) begin
      cur_in.data[cur_in.nbeats] = s_ord_tdata;
      cur_in.keep[cur_in.nbeats] = s_ord_tkeep;
      cur_in.last[cur_in.nbeats] = s_ord_tlast;
      if ($isunknown({s_ord_tdata, s_ord_tkeep, s_ord_tlast})) begin
        $error("testbench drove an unknown beat");
        n_err++;
      end
    end
    if (cur_in.nbeats == 1) begin
      cur_in.b1 = cyc;
      msg_b1_seen++;
    end
    cur_in.nbeats++;
    if (cur_in.nbeats == 8 || (s_ord_tlast && cur_in.nbeats < 8)) begin
      cur_in.anchor = cyc;
      cur_in.anchored = 1;
    end
    if (s_ord_tlast) begin
      if (cur_in.nbeats == 1) msg_b1_seen++;
      cur_in.done = 1;
      if (cur_in.nbeats < 8) ring_used -= 8 - cur_in.nbeats;
      cur_in = null;
      last_end_cyc = cyc;
      in_msg = 0;
    end else in_msg = 1;
  end else if (in_msg && !s_ord_tready) begin
    $error("s_ord_tready low inside a message at cycle %0d", cyc);
    n_err++;
  end
endtask

// INPUT FLOW CONTROL

task automatic release_slots(sptr_exp_rec e);
  ring_used -= e.stored;
  desc_used--;
endtask

// Between messages tready may fall only when fewer than 8 ring beats or no descriptor entry
// are free. A message holds 8 beats from its first beat and returns the unused ones at its end.
// The returns and the registered tready lag the ports by a few cycles.
task automatic flow_step();
  bit full;
  full = (64 - ring_used < 8) || (desc_used >= 64);
  if (full) last_full_cyc = cyc;
  full_hist = {full_hist[2:0], full};
  if (sweep_seen && !in_msg && !s_ord_tready) begin
    n_tready_low++;
    if (full_hist == 0) begin
      $error("s_ord_tready low at cycle %0d with %0d ring beats and %0d descriptors in use, %0d cycles after the ring or queue was last full, %0d after the last message ended",
             cyc, ring_used, desc_used, cyc - last_full_cyc, cyc - last_end_cyc);
      n_err++;
    end
  end
endtask

// OUTPUT MONITOR

task automatic out_fail(string what);
  $error("output at cycle %0d: %s", cyc, what);
  n_err++;
endtask

task automatic output_step();
  sptr_exp_rec e;
  longint offer;
  bit pv, rv, ph, rh;
  pv = m_pass_tvalid;
  rv = m_rej_tvalid;
  ph = pv && m_pass_tready;
  rh = rv && m_rej_tready;

  // handshake rules
  if (pass_hold && (!pv || m_pass_tdata !== pass_hold_data)) out_fail("pass beat withdrawn or changed");
  if (rej_hold && (!rv || m_rej_tdata !== rej_hold_data)) out_fail("reject record withdrawn or changed");
  pass_hold = pv && !m_pass_tready;
  pass_hold_data = m_pass_tdata;
  rej_hold = rv && !m_rej_tready;
  rej_hold_data = m_rej_tdata;
  if (pv && rv) out_fail("both ports valid");
  if (!pv && !rv && !out_active) begin
    if (exp_q.size() > 0) begin
      e = exp_q[0];
      offer = (e.due > prev_done + 1) ? e.due : prev_done + 1;
      if (cyc >= offer && missed_id != e.id) begin
        out_fail($sformatf("message %0d not offered in cycle %0d (due %0d)", e.id, offer, e.due));
        missed_id = e.id;
      end
    end
    return;
  end
  if (!pv && !rv && out_active) begin
    out_fail("pass record interrupted before its last beat");
    return;
  end
  if (exp_q.size() == 0) begin
    out_fail("record with no message expected");
    return;
  end
  e = exp_q[0];
  if (e.flip_ok && !out_active && (e.is_pass ? rv : pv)) flip_record(e);
  if (!out_active) begin
    offer = (e.due > prev_done + 1) ? e.due : prev_done + 1;
    if (cyc < offer)
      out_fail($sformatf("message %0d offered at %0d before cycle %0d (due %0d)", e.id, cyc,
                         offer, e.due));
  end
  if (e.is_pass && rv) begin
    out_fail($sformatf("message %0d expected to pass, reject seen with reason %0d: %h", e.id,
                       m_rej_tdata[255:248], m_rej_tdata));
    if (rh) begin
      void'(exp_q.pop_front());
      prev_done = cyc;
    end
    return;
  end
  if (!e.is_pass && pv) begin
    out_fail($sformatf("message %0d expected reject reason %0d, pass seen", e.id, e.reason));
    if (ph && m_pass_tlast) begin
      void'(exp_q.pop_front());
      prev_done = cyc;
      out_active = 0;
    end else if (ph) out_active = 1;
    return;
  end

  // pass beats
  if (pv) begin
    if (m_pass_tkeep !== 8'hFF) out_fail("pass tkeep not all ones");
    if ($isunknown(m_pass_tdata)) out_fail("pass data unknown");
    if (!ph) return;
    last_progress = cyc;
    if (!out_active) begin
      record_latency(e);
      out_active = 1;
      out_beat = 0;
    end
    if (m_pass_tdata !== e.beats[out_beat])
      out_fail($sformatf("message %0d pass beat %0d is %h, %s %h", e.id, out_beat,
                         m_pass_tdata, GATE_X ? "model" : "input", e.beats[out_beat]));
    if (out_beat < 8) pass_seen[out_beat] = m_pass_tdata;
    if (m_pass_tlast !== (out_beat == 7))
      out_fail($sformatf("message %0d pass tlast %b on beat %0d", e.id, m_pass_tlast, out_beat));
    out_beat++;
    if (out_beat == 8 || m_pass_tlast) begin
      void'(exp_q.pop_front());
      prev_done = cyc;
      out_active = 0;
      release_slots(e);
      n_pass_out++;
      tally[0]++;
      venue_on_pass(pass_seen);
    end
    return;
  end

  // reject record
  if (m_rej_tkeep !== 32'hFFFF_FFFF) out_fail("reject tkeep not all ones");
  if (m_rej_tlast !== 1'b1) out_fail("reject tlast clear");
  if (!rh) return;
  last_progress = cyc;
  record_latency(e);
  if (e.has_alt) n_alt_seen += (m_rej_tdata === e.rec_alt && e.rec_alt !== e.rec);
  if (m_rej_tdata !== e.rec && !(e.has_alt && m_rej_tdata === e.rec_alt)) begin
    out_fail($sformatf("message %0d reject record mismatch", e.id));
    $display("  expected %h", e.rec);
    $display("  seen     %h", m_rej_tdata);
    $display("  fields expected: clid %h prin %0d accr %0d seq %0d ingress %0d beats %0d reason %0d",
             e.rec[63:0], e.rec[127:64], e.rec[191:128], e.rec[223:192], e.rec[239:224],
             e.rec[247:240], e.rec[255:248]);
    $display("  fields seen:     clid %h prin %0d accr %0d seq %0d ingress %0d beats %0d reason %0d",
             m_rej_tdata[63:0], m_rej_tdata[127:64], m_rej_tdata[191:128],
             m_rej_tdata[223:192], m_rej_tdata[239:224], m_rej_tdata[247:240],
             m_rej_tdata[255:248]);
  end
  void'(exp_q.pop_front());
  prev_done = cyc;
  release_slots(e);
  n_rej_out++;
  tally[e.reason]++;
endtask

task automatic record_latency(sptr_exp_rec e);
  longint lat;
  lat = cyc - e.b0;
  if (n_out == 0 || lat < lat_min) lat_min = lat;
  if (n_out == 0 || lat > lat_max) lat_max = lat;
  n_out++;
  if (expect_lat48 && lat != 48) begin
    out_fail($sformatf("message %0d latency %0d, expected 48", e.id, lat));
  end
endtask

// BACKPRESSURE

function automatic bit bp_ready(int mode, int pct);
  /* verilator no_inline_task */
  case (mode)
    0: return 1;
    1: return ($urandom % 100) >= pct;
    default: return 0;
  endcase
endfunction

// TICK MIRROR

task automatic tick_step();
  if (prescale_pend && cyc >= prescale_eff) begin
    prescale_now  = prescale_next;
    prescale_pend = 0;
  end
  if (tick_cal_req) begin
    m_tick = tick_cal_value + (cyc - tick_cal_cyc);
    m_pcnt = 0;
    tick_cal = 1;
    tick_cal_req = 0;
  end
endtask

task automatic tick_advance();
  if (m_pcnt >= prescale_now) begin
    m_pcnt = 0;
    m_tick++;
  end else m_pcnt++;
endtask

// REGISTER WRITE MONITOR

// Mirrors every write in its handshake cycle, so that effects due in the next cycle are in place
task automatic write_monitor_step();
  sptr_action a;
  if (s_axil_awvalid && s_axil_awready) begin
    wmon_aw   = 1;
    wmon_addr = s_axil_awaddr;
  end
  if (s_axil_wvalid && s_axil_wready) begin
    wmon_w    = 1;
    wmon_data = s_axil_wdata;
    wmon_strb = s_axil_wstrb;
  end
  if (wmon_aw && wmon_w) begin
    wmon_aw = 0;
    wmon_w  = 0;
    mirror_write(wmon_addr, wmon_data, wmon_strb, cyc, a);
    wmon_act  = a;
    wmon_h    = cyc;
    wmon_done = 1;
    if (prescale_pend && cyc >= prescale_eff) begin
      prescale_now  = prescale_next;
      prescale_pend = 0;
    end
  end
endtask

// PER-CYCLE PROCESS

always @(posedge clk) cyc <= cyc + 1;

always @(posedge clk) begin
  if (!rst_n) begin
    // From a random start state the first edge under reset still shows the start values
    // behind the reset synchronizer, so the check starts at the second edge.
    if (cyc > 0 && (s_ord_tready !== 1'b0 || s_exe_tready !== 1'b0 || m_pass_tvalid !== 1'b0 ||
        m_rej_tvalid !== 1'b0 ||
        s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
        s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)) begin
      $error("a port is ready or valid in reset at cycle %0d: ord %b exe %b pass %b rej %b aw %b w %b ar %b b %b r %b",
             cyc, s_ord_tready, s_exe_tready, m_pass_tvalid, m_rej_tvalid, s_axil_awready, s_axil_wready,
             s_axil_arready, s_axil_bvalid, s_axil_rvalid);
      n_err++;
    end
    in_reset = 1;
    in_reset_first_read = 1;
    wmon_aw = 0;
    wmon_w = 0;
    last_progress = cyc;
    m_pass_tready <= bp_ready(bp_mode_pass, bp_pct_pass);
    m_rej_tready  <= bp_ready(bp_mode_rej, bp_pct_rej);
  end else begin
    if (in_reset) begin
      in_reset = 0;
      rst_rise_cyc = cyc;
    end

    // sweep
    if (!sweep_seen && s_ord_tready === 1'b1) begin
      sweep_seen = 1;
      sweep_cyc  = cyc;
      if (cyc - rst_rise_cyc < sweep_cycles()) begin
        $error("s_ord_tready rose %0d cycles after reset, before the sweep can have ended",
               cyc - rst_rise_cyc);
        n_err++;
      end
      if (cyc - rst_rise_cyc > sweep_cycles() + 64) begin
        $error("s_ord_tready rose %0d cycles after reset, sweep of %0d entries", cyc -
                                                                                rst_rise_cyc,
               sweep_cycles());
        n_err++;
      end
    end
    if (!sweep_seen && (m_pass_tvalid || m_rej_tvalid)) begin
      $error("output valid during the sweep");
      n_err++;
    end

    tick_step();
    if (tick_cal) begin
      tick_hist[cyc] = m_tick;
      if (tick_hist.exists(cyc - 4096)) tick_hist.delete(cyc - 4096);
    end
    input_step();
    venue_input_step();
    write_monitor_step();
    sequencer_step();
    output_step();
    flow_step();
    tick_advance();

    // watchdog
    if (s_axil_awvalid && s_axil_awready || s_axil_arvalid && s_axil_arready ||
        s_axil_bvalid && s_axil_bready || s_axil_rvalid && s_axil_rready)
      last_progress = cyc;
    if (exp_q.size() == 0 && in_q.size() == 0 && !drv_busy && !axil_busy && venue_idle())
      last_progress = cyc;
    if (cyc - last_progress > wd_limit) begin
      $error("watchdog: no progress for %0d cycles at cycle %0d (expected %0d, input %0d, actions %0d, order driver %0d, register port %0d%s)",
             wd_limit, cyc, exp_q.size(), in_q.size(), act_q.size(), drv_busy, axil_busy,
             venue_state());
      n_err++;
      final_report();
      $finish;
    end

    // Register traffic counts as progress above, so a record stuck at the output is caught
    // on its own, and a flood of errors ends the run.
    if (exp_q.size() > 0 && !out_active && cyc - exp_q[0].due > wd_limit &&
        cyc - prev_done > wd_limit) begin
      $error("watchdog: message %0d not sent %0d cycles after its due cycle", exp_q[0].id,
             cyc - exp_q[0].due);
      n_err++;
      final_report();
      $finish;
    end
    if (n_err > 200) begin
      $error("stopping after %0d errors", n_err);
      final_report();
      $finish;
    end

    m_pass_tready <= bp_ready(bp_mode_pass, bp_pct_pass);
    m_rej_tready  <= bp_ready(bp_mode_rej, bp_pct_rej);
  end
end

// INPUT DRIVER

sptr_msg drv_q[$];
bit      drv_keep_in_reset;  // present the head message through reset instead of dropping it

task automatic send(sptr_msg m);
  drv_q.push_back(m);
  drv_pending++;
  msg_sent++;
endtask

initial begin : driver
  sptr_msg m;
  int i;
  s_ord_tvalid = 0;
  s_ord_tdata  = 0;
  s_ord_tkeep  = 0;
  s_ord_tlast  = 0;
  forever begin
    @(posedge clk);

    // The first beat waits on the port with tvalid high until the gate takes it after the
    // sweep, and the loop below goes on holding it once reset ends.
    if (!rst_n && drv_keep_in_reset && drv_q.size() > 0) begin
      drv_busy = 1;
      s_ord_tvalid <= 1;
      s_ord_tdata  <= drv_q[0].data[0];
      s_ord_tkeep  <= drv_q[0].keep[0];
      s_ord_tlast  <= drv_q[0].last[0];
      continue;
    end
    if (drv_q.size() == 0 || !rst_n) begin
      drv_busy = 0;
      if (!rst_n) begin
        drv_pending = drv_pending - drv_q.size();
        drv_q.delete();
      end
      s_ord_tvalid <= 0;
      continue;
    end
    drv_busy = 1;
    while (drv_q.size() > 0 && rst_n) begin
      m = drv_q.pop_front();
      for (i = 0; i < m.data.size() && rst_n; i++) begin
        if (m.gap[i] > 0) begin
          s_ord_tvalid <= 0;
          repeat (m.gap[i]) @(posedge clk);
        end
        s_ord_tvalid <= 1;
        s_ord_tdata  <= m.data[i];
        s_ord_tkeep  <= m.keep[i];
        s_ord_tlast  <= m.last[i];
        do @(posedge clk); while (!(s_ord_tvalid && s_ord_tready) && rst_n);
      end
      drv_pending--;
    end
    s_ord_tvalid <= 0;
    drv_busy = (drv_q.size() > 0);
  end
end

task automatic wait_driver();
  while (drv_pending > 0 || drv_busy) @(posedge clk);
endtask

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Wait until every message sent has left and every register effect reached the model
task automatic wait_quiet();
  wait_driver();
  wait_reports();
  while (in_q.size() > 0 || exp_q.size() > 0 || act_q.size() > 0 || out_active || !venue_idle())
    @(posedge clk);
  @(posedge clk);
endtask

// REGISTER PORT

// Address bits 1:0 are ignored, so these take the word that contains the address

function automatic bit addr_mapped(int unsigned a);
  /* verilator no_inline_task */
  a = a & ~32'h3;
  if (a <= 12'h028) return 1;
  if (a >= 12'h100 && a <= 12'h118) return 1;
  if (a >= 12'h140 && a <= 12'h168) return 1;
  if (a >= 12'h180 && a <= 12'h188) return 1;
  if (a >= 12'h1C0 && a <= 12'h1C8) return 1;
  if (a >= 12'h200 && a <= 12'h218) return 1;
  if (a >= 12'h240 && a <= 12'h268) return 1;
  if (a >= 12'h280 && a <= 12'h288) return 1;
  if (a == 12'h300 || a == 12'h304) return 1;
  if (a >= 12'h310 && a <= 12'h32C) return 1;
  if (a >= 12'h400 && a <= 12'h44C) return 1;
  if (GATE_X) begin
    if (a == 12'h030 || a == 12'h034 || a == 12'h1CC) return 1;
    if (a >= 12'h1A0 && a <= 12'h1B4) return 1;
    if (a >= 12'h2C0 && a <= 12'h2D4) return 1;
    if (a >= 12'h480 && a <= 12'h4A8) return 1;
  end
  return 0;
endfunction

function automatic bit addr_ro(int unsigned a);
  /* verilator no_inline_task */
  a = a & ~32'h3;
  if (a == 12'h000 || a == 12'h004 || a == 12'h00C || a == 12'h024 || a == 12'h028) return 1;
  if (a == 12'h030 || a == 12'h034) return 1;
  if (a >= 12'h200 && a <= 12'h288) return 1;
  if (a >= 12'h2C0 && a <= 12'h2D4) return 1;
  if (a == 12'h304) return 1;
  if (a >= 12'h320 && a <= 12'h32C) return 1;
  if (a >= 12'h400) return 1;
  return 0;
endfunction

function automatic bit addr_cmd(int unsigned a);
  a = a & ~32'h3;
  return a == 12'h1C0 || a == 12'h1C4 || a == 12'h1C8 || a == 12'h300 || (GATE_X && a == 12'h1CC);
endfunction

function automatic bit [1:0] exp_wresp(int unsigned a, bit [3:0] strb);
  /* verilator no_inline_task */
  if (!addr_mapped(a)) return 2'b11;
  if (addr_ro(a)) return 2'b10;
  if (addr_cmd(a) && strb != 4'hF) return 2'b10;
  return 2'b00;
endfunction

task automatic axil_lock();
  while (axil_busy) @(posedge clk);
  axil_busy = 1;
endtask

// With axil_w_late one channel is raised 0 to 3 cycles after the other, mostly the data
// channel, and AWADDR, WDATA and WSTRB carry fresh random values in every cycle that their
// valid is low.
task automatic axil_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                          output bit [1:0] resp, output longint hcyc);
  bit aw_done, w_done;
  int aw_lag, w_lag;
  axil_lock();
  wmon_done = 0;
  aw_lag = 0;
  w_lag  = 0;
  if (axil_w_late) begin
    if ($urandom % 4 != 0) w_lag = $urandom % 4;
    else aw_lag = $urandom % 4;
  end
  s_axil_awaddr  <= (aw_lag == 0) ? addr : 12'($urandom);
  s_axil_awvalid <= (aw_lag == 0);
  s_axil_wdata   <= (w_lag == 0) ? data : $urandom;
  s_axil_wstrb   <= (w_lag == 0) ? strb : 4'($urandom);
  s_axil_wvalid  <= (w_lag == 0);
  s_axil_bready  <= 1;
  aw_done = 0;
  w_done  = 0;
  hcyc    = -1;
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
    if (axil_w_late) begin
      if (aw_lag > 0) aw_lag--;
      if (w_lag > 0) w_lag--;
      if (aw_done || aw_lag > 0) s_axil_awaddr <= 12'($urandom);
      else if (!s_axil_awvalid) begin
        s_axil_awaddr  <= addr;
        s_axil_awvalid <= 1;
      end
      if (w_done || w_lag > 0) begin
        s_axil_wdata <= $urandom;
        s_axil_wstrb <= 4'($urandom);
      end else if (!s_axil_wvalid) begin
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        s_axil_wvalid <= 1;
      end
    end
  end
  hcyc = cyc;
  resp = 2'b11;
  if (axil_slow) begin
    s_axil_bready <= 0;
    repeat ($urandom % 4) @(posedge clk);
    s_axil_bready <= 1;
  end
  while (rst_n) begin
    if (s_axil_bvalid && s_axil_bready) begin
      resp = s_axil_bresp;
    end
    @(posedge clk);
    if (s_axil_bvalid && s_axil_bready) begin
      resp = s_axil_bresp;
      break;
    end
  end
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
  if (axil_slow) begin
    s_axil_rready <= 0;
    repeat ($urandom % 4) @(posedge clk);
    s_axil_rready <= 1;
  end
  while (rst_n) begin
    @(posedge clk);
    if (s_axil_rvalid && s_axil_rready) begin
      data = s_axil_rdata;
      resp = s_axil_rresp;
      break;
    end
  end
  s_axil_arvalid <= 0;
  s_axil_rready  <= 0;
  axil_busy = 0;
endtask

// Drop an access cut by reset or by a killed thread
task automatic axil_abort();
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  s_axil_bready  <= 0;
  s_axil_arvalid <= 0;
  s_axil_rready  <= 0;
  axil_busy = 0;
endtask

function automatic int unsigned merge_strb(int unsigned old, int unsigned d, bit [3:0] strb);
  /* verilator no_inline_task */
  int unsigned r;
  r = old;
  for (int i = 0; i < 4; i++) if (strb[i]) r[8*i+:8] = d[8*i+:8];
  return r;
endfunction

task automatic push_action(sptr_action a);
  act_q.push_back(a);
endtask

// Mirror a register write into the shadows and the model at the point where it takes effect
task automatic mirror_write(bit [11:0] addr, int unsigned data, bit [3:0] strb, longint h,
                            output sptr_action act);
  sptr_action a, base;
  act = null;
  addr[1:0] = 2'b00;
  if (!addr_mapped(addr) || addr_ro(addr)) return;
  if (addr_cmd(addr) && strb != 4'hF) return;
  case (addr)
    12'h008: begin
      sh_control = merge_strb(sh_control, data, strb);
      a = new();
      a.kind = ACT_KILL;
      a.key = KEY_ANCHOR;
      a.thr = h - 2;
      a.value = sh_control;
      push_action(a);
    end
    12'h018: begin
      sh_busdate = merge_strb(sh_busdate, data, strb);
      a = new();
      a.kind = ACT_BUSDATE;
      a.key = KEY_ANCHOR;
      a.thr = h - 2;
      a.value = sh_busdate;
      push_action(a);
    end
    12'h01C: begin
      // Unstrobed bytes keep SEQ_LAST as the messages anchored 2 or more cycles before the
      // handshake left it, so the base is taken from the model at that point of the order.
      // Messages anchored in between are ordered before the write.
      a = new();
      a.kind = ACT_SEQ;
      a.key = KEY_ANCHOR;
      a.thr = h + 2;
      a.value = data;
      a.strb = strb;
      base = new();
      base.kind = ACT_SEQ_BASE;
      base.key = KEY_ANCHOR;
      base.thr = h - 1;
      base.owner = a;

      // An earlier write still pending goes first, or the base would miss it
      foreach (act_q[i])
        if (act_q[i].kind == ACT_SEQ && act_q[i].thr > base.thr) base.thr = act_q[i].thr;
      push_action(base);
      push_action(a);
    end
    12'h020: begin
      sh_prescale   = merge_strb(sh_prescale, data, strb);
      prescale_next = sh_prescale;
      prescale_eff  = h + 1;
      prescale_pend = 1;
    end
    12'h014: begin
      sh_inject = merge_strb(sh_inject, data, strb) & (GATE_X ? 32'h3FF : 32'h3F);
      if (sh_inject[9]) begin
        sh_inject[9] = 0;
        inj_free_thr.push_back(h - RPT_INJ_FREE_LEAD);
      end
      if (sh_inject[5]) begin
        sh_inject[5] = 0;
        a = new();
        a.kind = ACT_INJ_BKT;
        a.key = KEY_ANCHOR;
        a.thr = h + 1 - JOB_OFS - J_DECIDE;
        push_action(a);
      end else if (strb[0]) begin
        // a pending bucket injection is withdrawn, and a bucket write in this cycle still
        // takes it
        a = new();
        a.kind = ACT_INJ_BKT_WITHDRAW;
        a.key = KEY_ANCHOR;
        a.thr = h + 1 - JOB_OFS - J_DECIDE;
        push_action(a);
      end
    end
    12'h1C0, 12'h1C4, 12'h1C8: begin
      int t;
      t = (addr - 12'h1C0) / 4;
      if (data[31] == 0) begin
        a = new();
        a.kind = ACT_COMMIT;
        a.key = KEY_B1;
        a.thr = h - LKP_OFS;
        a.hcyc = h;
        a.table_id = t;
        a.index = data[15:0];
        a.nwords = (t == 0) ? 7 : (t == 1) ? 11 : 3;
        for (int w = 0; w < a.nwords; w++) a.words[w] = sh_stage[t][w];
        a.bad = sh_inject[t];
        sh_inject[t] = 0;
        push_action(a);
      end
    end
    12'h1CC: begin
      // after the entry write of every order anchored 34 or more cycles before the handshake
      if (data[31] == 0) begin
        a = new();
        a.kind = ACT_OOT_COMMIT;
        a.key = KEY_ANCHOR;
        a.thr = h - 33;
        a.hcyc = h;
        a.index = data[15:0];
        for (int w = 0; w < 6; w++) a.words[w] = sh_oot_stage[w];
        a.bad = sh_inject[6];
        sh_inject[6] = 0;
        push_action(a);
      end
    end
    12'h300: begin
      a = new();
      // after every order anchored 30 or more cycles before the handshake, and before
      // every later one
      a.kind = ACT_XACC;
      a.key = KEY_ANCHOR;
      a.thr = h - 29;
      a.hcyc = h;
      a.index = data[11:0];
      a.target = data[16];
      a.op = data[18:17];
      a.a = {sh_xacc_a_hi, sh_xacc_a_lo};
      a.b = {sh_xacc_b_hi, sh_xacc_b_lo};
      a.bad = 0;

      // Gate-X: after every order anchored 2 or more cycles before, with two more targets
      if (GATE_X) begin
        a.thr = h - 1;
        a.target = {data[19], data[16]};
        if (a.target == 2) a.index = data[13:0];
      end
      if (a.op == 1 || a.op == 2) begin
        a.bad = sh_inject[(a.target < 2) ? 3 + a.target : 5 + a.target];
        sh_inject[(a.target < 2) ? 3 + a.target : 5 + a.target] = 0;
      end
      push_action(a);
    end
    12'h310: sh_xacc_a_lo = merge_strb(sh_xacc_a_lo, data, strb);
    12'h314: sh_xacc_a_hi = merge_strb(sh_xacc_a_hi, data, strb);
    12'h318: sh_xacc_b_lo = merge_strb(sh_xacc_b_lo, data, strb);
    12'h31C: sh_xacc_b_hi = merge_strb(sh_xacc_b_hi, data, strb);
    default: begin
      if (addr >= 12'h100 && addr <= 12'h118)
        sh_stage[0][(addr-12'h100)/4] = merge_strb(sh_stage[0][(addr-12'h100)/4], data, strb);
      if (addr >= 12'h140 && addr <= 12'h168)
        sh_stage[1][(addr-12'h140)/4] = merge_strb(sh_stage[1][(addr-12'h140)/4], data, strb);
      if (addr >= 12'h180 && addr <= 12'h188)
        sh_stage[2][(addr-12'h180)/4] = merge_strb(sh_stage[2][(addr-12'h180)/4], data, strb);
      if (addr >= 12'h1A0 && addr <= 12'h1B4)
        sh_oot_stage[(addr-12'h1A0)/4] = merge_strb(sh_oot_stage[(addr-12'h1A0)/4], data, strb);
    end
  endcase
  act = a;
endtask

// Register write with its response checked and its effect mirrored
task automatic reg_write_strb(bit [11:0] addr, int unsigned data, bit [3:0] strb,
                              output sptr_action act, output longint h);
  bit [1:0] resp;
  axil_write(addr, data, strb, resp, h);
  act = null;
  if (!rst_n) return;
  if (resp !== exp_wresp(addr, strb)) begin
    $error("write of %h to %03h strobes %b: response %b, expected %b", data, addr, strb, resp,
           exp_wresp(addr, strb));
    n_err++;
  end
  if (!wmon_done || wmon_h != h) begin
    $error("testbench: write to %03h not seen by the monitor", addr);
    n_err++;
  end
  act = wmon_act;
endtask

task automatic reg_wr(bit [11:0] addr, int unsigned data);
  sptr_action act;
  longint h;
  reg_write_strb(addr, data, 4'hF, act, h);
endtask

task automatic reg_rd(bit [11:0] addr, output int unsigned data);
  bit [1:0] resp;
  bit [31:0] d;
  longint c;
  axil_read(addr, d, resp, c);
  data = d;
  if (!rst_n) return;
  if (resp !== (addr_mapped(addr) ? 2'b00 : 2'b11)) begin
    $error("read of %03h: response %b", addr, resp);
    n_err++;
  end
endtask

task automatic reg_check(bit [11:0] addr, int unsigned mask, int unsigned expect_value,
                         string what);
  int unsigned d;
  reg_rd(addr, d);
  if ((d & mask) !== (expect_value & mask)) begin
    $error("%s: register %03h reads %h, expected %h under mask %h", what, addr, d, expect_value,
           mask);
    n_err++;
  end
endtask

// Wait for a register bit to clear, within a bound
task automatic poll_clear(bit [11:0] addr, int bitpos, int limit, string what);
  int unsigned d;
  for (int i = 0; i < limit; i++) begin
    reg_rd(addr, d);
    if (!d[bitpos] || !rst_n) return;
  end
  $error("%s: bit %0d of %03h still set after %0d reads", what, bitpos, addr, limit);
  n_err++;
endtask

// TICK CALIBRATION

// A TICK_LO read is taken to return the counter of its address handshake cycle. The bucket
// test's orders across tick edges check the mirror's phase independently of reads.
task automatic tick_calibrate();
  bit [31:0] d;
  bit [1:0] resp;
  longint c;
  axil_read(12'h024, d, resp, c);
  if (in_reset_first_read) begin
    in_reset_first_read = 0;
    $display("first register read after reset accepted %0d cycles after rst_n rose",
             c - rst_rise_cyc);
    if (c - rst_rise_cyc > 8) begin
      $error("register port took %0d cycles after reset to accept a read", c - rst_rise_cyc);
      n_err++;
    end
  end
  tick_cal_value = d;
  tick_cal_cyc   = c;
  tick_cal_req   = 1;
  @(posedge clk);
  while (tick_cal_req) @(posedge clk);
endtask

// Read the tick counter and compare it with the mirror
task automatic tick_check();
  bit [31:0] lo, hi;
  bit [1:0] resp;
  longint c, c2, want;
  axil_read(12'h024, lo, resp, c);
  axil_read(12'h028, hi, resp, c2);
  want = tick_at(c);
  if ({hi[15:0], lo} !== want[47:0]) begin
    $error("tick read %0d at cycle %0d, mirror %0d", {hi[15:0], lo}, c, want);
    n_err++;
  end
endtask

// Mirror value at a recent cycle
function automatic longint tick_at(longint c);
  if (tick_hist.exists(c)) return tick_hist[c];
  return -1;
endfunction

