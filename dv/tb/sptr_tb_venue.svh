// REPORTS AT THE INPUT

class sptr_rpt_rec;
  int        id;
  longint    b0;
  longint    b1;
  longint    anchor;
  int        nbeats;
  bit        anchored;
  bit [63:0] data[4];
  bit [7:0]  keep[4];
  bit        last[4];
  int        outcome;    // -1 until the model has counted it
  int        handle;     // handle field, bits 15:0
  int        acct;       // of the entry it applied to, as classified
  int        side;
  int        issuer;
endclass

// An order as the venue knows it, from the pass that carried its handle
class sptr_live_order;
  int              handle;
  int              acct;
  int              instr;
  int              side;
  longint unsigned qty;
  longint unsigned remaining;
  int unsigned     price;
  int unsigned     settle;
  longint          passed;
endclass

// Report timing against the order sequence of the model (see Where requests meet in the
// specification): a report is classified after every order anchored 32 or more cycles before
// it, and its exposure stage lands after orders anchored up to 11 cycles after it.
localparam RPT_CLASSIFY_LAG = 2;
localparam RPT_APPLY_LAG = 46;
localparam RPT_XACC_BEFORE = 2;  // accesses see every report anchored this far before them
localparam RPT_INJ_FREE_LEAD = 42;  // the handle push of a report follows its anchor by this much

sptr_rpt_rec    rpt_cur;
sptr_rpt_rec    rpt_in_q[$];       // seen at the input, not classified yet
sptr_rpt_rec    rpt_wait_q[$];     // classified, waiting for their exposure stage
sptr_rpt_rec    rpt_hist[$];       // the last reports seen, newest last
longint         closing_anchors[$];  // anchors of the last reports that returned a handle
int             n_flips;
longint         inj_free_thr[$];   // free-list injections waiting for their report
int             n_rpt_in;
longint         rpt_first_b0;
longint         rpt_last_b0;
int             n_rpt_applied;
int             rpt_tally[11];     // outcomes counted by the model since the last reset
int             rpt_sent;
bit             exe_in_msg;
int             n_exe_tready_low;
bit             touched_handle[int];

// orders inside a report's release window, see release_window_note
class sptr_release_alt;
  sptr_exp_rec e;
  sptr_in_rec  m;
  int unsigned mask;
endclass

bit              release_window_on;
sptr_release_alt release_alts[$];
int              n_window_orders;  // orders whose reason depends on the window
int              n_window_taken;   // records that showed another reason than the model's first

// venue state
sptr_live_order live[int];         // open at the venue, by handle
int             closed_recent[$];  // handles the venue closed, newest last
bit             orders_hold;       // the Gate-X feeder waits while set
int             lock_handle[int];  // reports keep away from a reservation under access
int             venue_closes;
int             venue_deferred;    // closing reports put off while the free list ran low
int             venue_reuse_seen;  // passes on a handle the venue still held (see venue_on_pass)

// FIELD HELPERS

function automatic int handle_count();
  return 1 << HANDLE_AW;
endfunction

// CRC-32 of IEEE 802.3 over the first n bytes of a list of beats
function automatic bit [31:0] crc32_beats(bit [63:0] beats[8], int n);
  /* verilator no_inline_task */
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < n; i++) begin
    crc = crc ^ {24'h0, beats[i/8][8*(i%8)+:8]};
    for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  return ~crc;
endfunction

function automatic void fix_report_crc(sptr_msg m);
  /* verilator no_inline_task */
  bit [63:0] b[8];
  if (m.data.size() < 4) return;
  for (int i = 0; i < 8; i++) b[i] = (i < 4) ? m.data[i] : 64'h0;
  m.data[3][63:32] = crc32_beats(b, 28);
endfunction

// A report of one of the four types (0x11 to 0x14), with a good CRC
function automatic sptr_msg mk_report(int rtype, int handle, int unsigned price,
                                      longint unsigned qty);
  sptr_msg m;
  bit [63:0] b[4];
  m = new();
  b[0] = {price, handle[15:0], 8'd32, rtype[7:0]};
  b[1] = {24'($urandom), qty[39:0]};
  b[2] = {32'($urandom), 32'($urandom)};
  b[3] = {32'h0, 32'($urandom)};
  for (int i = 0; i < 4; i++) m.add_beat(b[i], 8'hFF, i == 3, 0);
  fix_report_crc(m);
  return m;
endfunction

// A report that the gate drops at its input: framing or CRC
function automatic sptr_msg bad_report(int handle);
  sptr_msg m;
  m = mk_report(8'h11 + $urandom % 4, handle, 100_000_000, 1 + $urandom % 1000);
  case ($urandom % 7)
    0: begin
      m = new();
      for (int i = 0; i < 1 + $urandom % 3; i++)
        m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, 0, 0);
      m.last[m.last.size()-1] = 1;
    end
    1: begin
      m.last[3] = 0;
      for (int i = 0; i < 1 + $urandom % 3; i++)
        m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, 0, 0);
      m.last[m.last.size()-1] = 1;
    end
    2: m.keep[$urandom%4] = 8'($urandom) & 8'h7F;
    3: begin
      m.data[0][7:0] = ($urandom % 2) ? 8'h10 : 8'h15 + $urandom % 200;
      fix_report_crc(m);
    end
    4: begin
      m.data[0][15:8] = 8'd33 + $urandom % 200;
      fix_report_crc(m);
    end
    default: begin
      // indices first: Verilator evaluates them twice in a compound assignment
      int beat, bit_index;
      beat = $urandom % 4;
      bit_index = $urandom % 64;
      m.data[beat][bit_index] ^= 1;
    end
  endcase
  return m;
endfunction

// A malformed report of n beats, tlast on the last
function automatic sptr_msg bad_report_beats(int n);
  sptr_msg m;
  m = new();
  for (int i = 0; i < n; i++) m.add_beat({32'($urandom), 32'($urandom)}, 8'hFF, i == n - 1, 0);
  return m;
endfunction

// REPORT DRIVER

sptr_msg exe_q[$];
int      exe_pending;
bit      exe_busy;

task automatic send_report(sptr_msg m);
  exe_q.push_back(m);
  exe_pending++;
  rpt_sent++;
endtask

initial begin : exe_driver
  sptr_msg m;
  exe_pending = 0;
  exe_busy    = 0;

  // Only nonblocking assignments drive the port, so that Verilator keeps tvalid and tdata
  // in step for the monitor at the same edge.
  s_exe_tvalid <= 0;
  s_exe_tdata  <= 0;
  s_exe_tkeep  <= 0;
  s_exe_tlast  <= 0;
  forever begin
    @(posedge clk);
    if (exe_q.size() == 0 || !rst_n) begin
      exe_busy = 0;
      if (!rst_n) begin
        exe_pending = exe_pending - exe_q.size();
        exe_q.delete();
      end
      s_exe_tvalid <= 0;
      continue;
    end
    exe_busy = 1;
    while (exe_q.size() > 0 && rst_n) begin
      m = exe_q.pop_front();
      for (int i = 0; i < m.data.size() && rst_n; i++) begin
        if (m.gap[i] > 0) begin
          s_exe_tvalid <= 0;
          repeat (m.gap[i]) @(posedge clk);
        end
        s_exe_tvalid <= 1;
        s_exe_tdata  <= m.data[i];
        s_exe_tkeep  <= m.keep[i];
        s_exe_tlast  <= m.last[i];
        do @(posedge clk); while (!(s_exe_tvalid && s_exe_tready) && rst_n);
      end
      exe_pending--;
    end
    s_exe_tvalid <= 0;
    exe_busy = (exe_q.size() > 0);
  end
end

task automatic wait_reports();
  while (exe_pending > 0 || exe_busy) @(posedge clk);
endtask

// REPORT MONITOR

task automatic venue_input_step();
  if (!GATE_X) return;
  if (!sweep_seen && s_exe_tready === 1'b1) begin
    $error("s_exe_tready high at cycle %0d before the sweep has ended", cyc);
    n_err++;
  end
  if (sweep_seen && s_exe_tready !== 1'b1) n_exe_tready_low++;
  if (s_exe_tvalid && s_exe_tready) begin
    last_progress = cyc;
    if (rpt_cur == null) begin
      rpt_cur = new();
      rpt_cur.id = n_rpt_in;
      rpt_cur.b0 = cyc;
      rpt_cur.outcome = -1;
      rpt_hist.push_back(rpt_cur);
      if (rpt_hist.size() > 512) void'(rpt_hist.pop_front());
      if (n_rpt_in == 0) rpt_first_b0 = cyc;
      rpt_last_b0 = cyc;
      n_rpt_in++;
      rpt_in_q.push_back(rpt_cur);
    end
    if (rpt_cur.nbeats < 4) begin
      rpt_cur.data[rpt_cur.nbeats] = s_exe_tdata;
      rpt_cur.keep[rpt_cur.nbeats] = s_exe_tkeep;
      rpt_cur.last[rpt_cur.nbeats] = s_exe_tlast;
      if ($isunknown({s_exe_tdata, s_exe_tkeep, s_exe_tlast})) begin
        $error("testbench drove an unknown report beat");
        n_err++;
      end
    end
    if (rpt_cur.nbeats == 1) rpt_cur.b1 = cyc;
    rpt_cur.nbeats++;
    if (rpt_cur.nbeats == 4 || (s_exe_tlast && rpt_cur.nbeats < 4)) begin
      rpt_cur.anchor = cyc;
      rpt_cur.anchored = 1;
      if (rpt_cur.nbeats == 1) rpt_cur.b1 = cyc;
    end
    exe_in_msg = !s_exe_tlast;
    if (s_exe_tlast) rpt_cur = null;
  end
endtask

// REPORTS IN THE MODEL

// An instrument commit that a report must see is applied ahead of the orders still waiting
// for the old entry when none of them uses that instrument; otherwise the order of the two
// cannot be kept in the model and the stimulus is wrong.
task automatic commits_for_report(sptr_rpt_rec r);
  int i;
  i = 0;
  while (i < act_q.size()) begin
    if (act_q[i].kind == ACT_COMMIT && act_q[i].table_id == 0 && act_q[i].thr <= r.b1) begin
      foreach (in_q[k]) begin
        if (in_q[k].b1 < act_q[i].thr && msg_instr(in_q[k]) == act_q[i].index) begin
          $error("testbench stimulus: report %0d and order %0d meet on instrument %0d across a commit",
                 r.id, in_q[k].id, act_q[i].index);
          n_err++;
        end
      end
      apply_action(act_q[i]);
      act_q.delete(i);
    end else i++;
  end
endtask

task automatic classify_report(sptr_rpt_rec r);
  int n, outcome;
  n = (r.nbeats < 4) ? r.nbeats : 4;
  commits_for_report(r);
  for (int i = 0; i < n; i++) sptr_m_rpt_beat(r.data[i], r.keep[i], r.last[i]);
  if (r.nbeats > 4) sptr_m_rpt_beat(0, 8'hFF, 1);
  r.handle = r.data[0][31:16];
  outcome = sptr_m_rpt_classify();
  if (outcome < -1) begin
    $error("testbench: model report queue full at report %0d", r.id);
    n_err++;
  end else if (outcome == -1) begin
    int unsigned w0, w1;
    int perr;
    sptr_m_readback(6, r.handle, 0, w0, perr);
    sptr_m_readback(6, r.handle, 1, w1, perr);
    r.side = w0[1];
    r.issuer = w0[25:16];
    r.acct = w1[11:0];
    rpt_wait_q.push_back(r);
  end else begin
    r.outcome = outcome;
    rpt_tally[outcome]++;
  end
endtask

task automatic apply_report(sptr_rpt_rec r);
  int outcome, free_before;
  bit [63:0] acct_before, issuer_before;
  acct_before = sptr_m_acct_open(r.acct, r.side);
  issuer_before = sptr_m_issuer_open(r.issuer);
  free_before = sptr_m_free_count();
  while (inj_free_thr.size() > 0 && inj_free_thr[0] <= r.anchor) begin
    sptr_m_inject_free();
    void'(inj_free_thr.pop_front());
  end
  outcome = sptr_m_rpt_apply();
  if (outcome < 0) begin
    $error("testbench: report %0d had no exposure stage in the model", r.id);
    n_err++;
    return;
  end
  r.outcome = outcome;
  rpt_tally[outcome]++;
  n_rpt_applied++;
  if (sptr_m_free_count() > free_before) begin
    closing_anchors.push_back(r.anchor);
    if (closing_anchors.size() > 32) void'(closing_anchors.pop_front());
  end
  touched_handle[r.handle] = 1;
  check_report_sums(r, acct_before, issuer_before);
endtask

// A report never takes the account or issuer of its order above its limit. A limit lowered
// by a commit below the open notional is not a report's doing, so only a rise is flagged.
task automatic check_report_sums(sptr_rpt_rec r, bit [63:0] acct_before,
                                 bit [63:0] issuer_before);
  int acct, iss, side;
  bit [63:0] lim, open;
  side = r.side;
  acct = r.acct;
  iss  = r.issuer;
  touched_acct[acct] = 1;
  touched_issuer[iss] = 1;
  if (acct >= (1 << ACCT_AW) || iss >= (1 << ISSUER_AW)) return;
  lim  = rdbk_word2(1, acct, side ? 7 : 5);
  open = sptr_m_acct_open(acct, side);
  if (open > lim && open > acct_before) begin
    $error("report %0d leaves account %0d side %0d at %0d above limit %0d", r.id, acct, side,
           open, lim);
    n_err++;
  end
  lim  = rdbk_word2(2, iss, 1);
  open = sptr_m_issuer_open(iss);
  if (open > lim && open > issuer_before) begin
    $error("report %0d leaves issuer %0d at %0d above limit %0d", r.id, iss, open, lim);
    n_err++;
  end
endtask

// Every waiting report anchored at or before the cycle given reaches its exposure stage now
task automatic flush_reports(longint upto);
  while (rpt_wait_q.size() > 0 && rpt_wait_q[0].anchor <= upto)
    apply_report(rpt_wait_q.pop_front());
endtask

// Start of a sequencer step: exposure stages due now, ahead of the orders of this cycle
task automatic venue_seq_early();
  if (!GATE_X) return;
  flush_reports(cyc - RPT_APPLY_LAG);
  release_window_step();
  if (inj_free_thr.size() > 0 && rpt_cur == null && rpt_in_q.size() == 0 &&
      rpt_wait_q.size() == 0) begin
    foreach (inj_free_thr[i]) sptr_m_inject_free();
    inj_free_thr.delete();
  end
endtask

// End of a sequencer step: classification after the orders of this cycle
task automatic venue_seq_late();
  if (!GATE_X) return;
  while (rpt_in_q.size() > 0 && rpt_in_q[0].anchored &&
         rpt_in_q[0].anchor + RPT_CLASSIFY_LAG <= cyc) begin
    if (rpt_in_q[0].anchor + RPT_CLASSIFY_LAG < cyc) begin
      $error("testbench: report %0d reached the model late", rpt_in_q[0].id);
      n_err++;
    end
    classify_report(rpt_in_q.pop_front());
  end
endtask

function automatic bit venue_idle();
  return !GATE_X || (exe_q.size() == 0 && !exe_busy && rpt_cur == null &&
                     rpt_in_q.size() == 0 && rpt_wait_q.size() == 0);
endfunction

function automatic string venue_state();
  if (!GATE_X) return "";
  return $sformatf(", report driver %0d with %0d queued, report at the port %0d, reports to classify %0d, to apply %0d",
                   exe_busy, exe_q.size(), rpt_cur != null, rpt_in_q.size(), rpt_wait_q.size());
endfunction

task automatic venue_flush();
  rpt_cur = null;
  rpt_in_q.delete();
  rpt_wait_q.delete();
  rpt_hist.delete();
  closing_anchors.delete();
  n_flips = 0;
  inj_free_thr.delete();
  exe_in_msg = 0;
  n_rpt_in = 0;
  n_rpt_applied = 0;
  rpt_sent = 0;
  rpt_first_b0 = 0;
  rpt_last_b0 = 0;
  n_exe_tready_low = 0;
  venue_closes = 0;
  venue_deferred = 0;
  venue_reuse_seen = 0;
  for (int i = 0; i < 11; i++) rpt_tally[i] = 0;
  touched_handle.delete();
  release_alts.delete();
  n_window_orders = 0;
  n_window_taken = 0;
  live.delete();
  closed_recent.delete();
  lock_handle.delete();
  orders_hold = 0;
endtask

// CLOSING REPORT AND ORDER ON AN EMPTY LIST

// An order anchored 11 to 14 cycles after a closing report may take the returned handle or
// be rejected NO_HANDLE (Where requests meet). The model takes one side and the record may
// show the other, so such an order is marked; a pass counts only when the list was empty.
function automatic bit handle_window(sptr_in_rec m, sptr_exp_rec e);
  release_window_note(m, e);
  if (!(e.is_pass || e.reason == RSN_NO_HANDLE)) return 0;
  if (e.is_pass && sptr_m_free_count() != 0) return 0;
  foreach (closing_anchors[i])
    if (closing_anchors[i] >= m.anchor - 14 && closing_anchors[i] <= m.anchor - 11) return 1;
  foreach (rpt_wait_q[i])
    if (rpt_wait_q[i].anchor >= m.anchor - 14 && rpt_wait_q[i].anchor <= m.anchor - 11) return 1;
  return 0;
endfunction

// The record came out on the other side: the model follows it
task automatic flip_record(sptr_exp_rec e);
  int reason;
  e.flip_ok = 0;
  reason = sptr_m_order_flip(e.id);
  if (reason < 0) begin
    $error("message %0d left as %s, and the model cannot take that side of the handle window",
           e.id, e.is_pass ? "a reject" : "a pass");
    n_err++;
    return;
  end
  n_flips++;
  e.is_pass = (reason == RSN_PASS);
  e.reason = reason;
  if (e.is_pass) for (int i = 0; i < 8; i++) e.beats[i] = sptr_m_pass_beat(i);
  else e.rec[255:248] = reason;
endtask

// REPORT RELEASE AND ORDER

// An order anchored 7 to 11 cycles after a report may see the report's release or not (Where
// requests meet). The model decides it without the release. When seeing the releases of the
// first reports in that window gives another reason, the record may carry it, and the model
// then decides the order again with that reason. Only tests that set release_window_on use
// this, because x_expo_meet allows the other reason on its own.
function automatic void release_window_note(sptr_in_rec m, sptr_exp_rec e);
  sptr_release_alt alt;
  int n;
  int unsigned mask;
  if (!release_window_on || e.is_pass) return;

  // reports anchored 12 or more cycles before the order reached the model ahead of it
  if (rpt_wait_q.size() > 0 && rpt_wait_q[0].anchor < m.anchor - 11) begin
    $error("testbench: report %0d anchored %0d cycles before order %0d still waits", rpt_wait_q[0].id,
           m.anchor - rpt_wait_q[0].anchor, m.id);
    n_err++;
  end
  n = 0;
  while (n < rpt_wait_q.size() && rpt_wait_q[n].anchor <= m.anchor - 7) n++;
  if (n == 0) return;
  mask = sptr_m_order_window(n);
  if (mask == 0) return;
  alt = new();
  alt.e = e;
  alt.m = m;
  alt.mask = mask;
  release_alts.push_back(alt);
  n_window_orders++;
endfunction

// Runs ahead of the output monitor in the cycle a record is first offered
task automatic release_window_step();
  sptr_release_alt alt;
  sptr_exp_rec e;
  int seen, reason;
  while (release_alts.size() > 0) begin
    alt = release_alts[0];
    e = alt.e;
    if (exp_q.size() > 0 && exp_q[0] != e && exp_q[0].id < e.id) return;
    if (exp_q.size() == 0 || exp_q[0] != e) begin
      void'(release_alts.pop_front());
      continue;
    end
    if (out_active || !(m_pass_tvalid || m_rej_tvalid)) return;
    void'(release_alts.pop_front());
    seen = m_pass_tvalid ? RSN_PASS : m_rej_tdata[255:248];
    if (e.flip_ok || seen == e.reason || !alt.mask[seen]) return;
    reason = sptr_m_order_window_take(e.id, seen);
    if (reason != seen) begin
      $error("message %0d left with reason %0d, and the model cannot take that side of the release window",
             e.id, seen);
      n_err++;
      return;
    end
    n_window_taken++;
    e.reason = reason;
    alt.m.reason = reason;
    if (reason == RSN_PASS) begin
      e.is_pass = 1;
      for (int i = 0; i < 8; i++) e.beats[i] = sptr_m_pass_beat(i);
      check_pass_limits(alt.m);
    end else e.rec[255:248] = reason;
    return;
  end
endtask

// VENUE

// A pass as the venue sees it: the handle in bytes 40-41, the CRC over the new bytes
task automatic venue_on_pass(bit [63:0] beats[8]);
  sptr_live_order o;
  bit [31:0] crc;
  if (!GATE_X) return;
  crc = crc32_beats(beats, 60);
  if (beats[7][63:32] !== crc) begin
    $error("pass at cycle %0d carries CRC %h, its bytes give %h", cyc, beats[7][63:32], crc);
    n_err++;
  end
  if (beats[5][15:14] !== 2'b00 || beats[5][13:0] >= handle_count()) begin
    $error("pass at cycle %0d carries handle field %h", cyc, beats[5][15:0]);
    n_err++;
  end
  o = new();
  o.handle = beats[5][13:0];
  o.acct = beats[0][31:16];
  o.instr = beats[1][15:0];
  o.side = beats[1][16];
  o.price = beats[1][63:32];
  o.qty = beats[2][39:0];
  o.remaining = o.qty;
  o.settle = beats[3][31:0];
  o.passed = cyc;

  // A report for a handle the venue took as closed can find it open again for the order that
  // took it meanwhile, and close it; the handle can then come back while the venue still
  // holds it. The model decides such reports, so the venue only forgets the old order.
  if (live.exists(o.handle)) venue_reuse_seen++;
  live[o.handle] = o;
endtask

function automatic int orders_in_flight();
  return in_q.size() + drv_q.size() + (drv_busy ? 1 : 0);
endfunction

// A closing report returns its handle, and an order meeting that return while the list is
// empty may take it or not (Where requests meet). Closing is held back while the orders in
// flight could empty the list.
function automatic bit venue_close_ok();
  return sptr_m_free_count() > orders_in_flight() + 6;
endfunction

function automatic bit held_by_lock(int key, ref int locks[int]);
  return locks.exists(key) && locks[key] != 0;
endfunction

// A live order whose instrument, account and issuer no update holds locked
function automatic int pick_live();
  int keys[$];
  foreach (live[h])
    if (!held_by_lock(live[h].instr, lock_instr) && !held_by_lock(live[h].acct, lock_acct) &&
        !held_by_lock(ins_issuer_of(live[h].instr), lock_issuer) && !held_by_lock(h, lock_handle))
      keys.push_back(h);
  if (keys.size() == 0) return -1;
  return keys[$urandom%keys.size()];
endfunction

function automatic int unsigned exec_price(sptr_live_order o);
  return o.price - o.price / 100 + $urandom % (o.price / 50 + 1);
endfunction

function automatic void venue_close(int h);
  live.delete(h);
  closed_recent.push_back(h);
  if (closed_recent.size() > 64) void'(closed_recent.pop_front());
  venue_closes++;
endfunction

// One report for a live order: fill, partial fill, cancel, venue reject or overfill
function automatic sptr_msg live_report(int h, bit may_close);
  sptr_live_order o;
  int k;
  longint unsigned q;
  o = live[h];
  k = $urandom % 100;
  if (!may_close && o.remaining > 1) k = 30 + $urandom % 30;
  if (!may_close && o.remaining <= 1) return null;
  if (k < 25) begin
    venue_close(h);
    return mk_report(8'h11, h, exec_price(o), o.remaining);
  end
  if (k < 60 && o.remaining > 1) begin
    q = 1 + {$urandom, $urandom} % (o.remaining - 1);
    o.remaining -= q;
    return mk_report(8'h12, h, exec_price(o), q);
  end
  if (k < 66) begin
    venue_close(h);
    return mk_report(8'h12, h, exec_price(o), o.remaining);
  end
  if (k < 72) begin
    q = o.remaining + 1 + $urandom % 1000;
    venue_close(h);
    return mk_report(($urandom % 2) ? 8'h11 : 8'h12, h, exec_price(o), q);
  end
  if (k < 88) begin
    venue_close(h);
    return mk_report(8'h13, h, 0, $urandom % 100);
  end
  venue_close(h);
  return mk_report(8'h14, h, 0, 0);
endfunction

// A report on no live order: a closed handle, one never opened, or a field out of range
// A report on a closed handle can close a new order that took the handle, so while the free
// list runs low only fields out of range are sent.
function automatic sptr_msg stray_report();
  int h, k;
  k = venue_close_ok() ? $urandom % 11 : 8;

  // the handle of the last order the model passed, whose pass may not have left yet
  if (k == 10 && sptr_m_last_handle() >= 0)
    return mk_report(8'h11 + $urandom % 4, sptr_m_last_handle(), 100_000_000, 1 + $urandom % 1000);
  if (k < 5 && closed_recent.size() > 0) h = closed_recent[$urandom%closed_recent.size()];
  else if (k < 8) h = $urandom % handle_count();
  else h = ($urandom % 2) ? handle_count() + $urandom % 16 : 16'hC000 | ($urandom % handle_count());
  if (h >= 65536) h = 16'hFFFF;
  if (h < handle_count() && live.exists(h)) h = handle_count() + $urandom % 16;
  if (h >= 65536) h = 16'hFFFF;
  return mk_report(8'h11 + $urandom % 4, h, 100_000_000, 1 + $urandom % 100_000);
endfunction

// The next report of the venue, mostly on live orders, with bad_pct malformed ones and
// stray_pct on handles that are not open. Null when nothing can be sent just now.
function automatic sptr_msg venue_next(int bad_pct, int stray_pct);
  int h;
  sptr_msg m;
  if (($urandom % 100) < bad_pct) return bad_report(($urandom % 2) ? pick_live() : $urandom);
  h = pick_live();
  if (h < 0 || ($urandom % 100) < stray_pct) return stray_report();

  // a small pool of open orders is kept alive with partial fills
  m = live_report(h, venue_close_ok() && (live.size() > 8 || $urandom % 4 == 0));
  if (m == null) begin
    venue_deferred++;
    return stray_report();
  end
  return m;
endfunction

// Close open orders while no order is in flight, so that the free list fills up again. Orders
// under an update's lock wait for a later round.
task automatic venue_make_room(int n);
  int keys[$];
  orders_hold = 1;
  while (orders_in_flight() > 0 && rst_n) @(posedge clk);
  foreach (live[h])
    if (!held_by_lock(live[h].instr, lock_instr) && !held_by_lock(live[h].acct, lock_acct) &&
        !held_by_lock(ins_issuer_of(live[h].instr), lock_issuer) && !held_by_lock(h, lock_handle))
      keys.push_back(h);
  keys.shuffle();
  for (int i = 0; i < keys.size() && i < n; i++) send_report(live_report_closing(keys[i]));
  wait_reports();
  while (!venue_idle() && rst_n) @(posedge clk);
  orders_hold = 0;
  if (keys.size() == 0) wait_cycles(20);
endtask

function automatic sptr_msg live_report_closing(int h);
  sptr_live_order o;
  o = live[h];
  venue_close(h);
  case ($urandom % 3)
    0: return mk_report(8'h11, h, exec_price(o), o.remaining);
    1: return mk_report(8'h13, h, 0, 0);
    default: return mk_report(8'h14, h, 0, 0);
  endcase
endfunction

// DIRECTED TEST HELPERS

// The report record of input number id, null when it is no longer kept
function automatic sptr_rpt_rec report_by_id(int id);
  foreach (rpt_hist[i]) if (rpt_hist[i].id == id) return rpt_hist[i];
  return null;
endfunction

// Outcome the model gave report id, -1 while it has not been counted
function automatic int report_outcome(int id);
  sptr_rpt_rec r;
  r = report_by_id(id);
  return (r == null) ? -1 : r.outcome;
endfunction

// Wait for the clock edge of cycle c. A report or order sent right after it, with its driver
// idle and the port ready, has had its first beat accepted at c + 2 in every run seen; tests
// that sweep an offset read b0 and anchor from the records rather than rely on it.
task automatic wait_until(longint c);
  while (cyc < c && rst_n) @(posedge clk);
endtask

function automatic void w_oot(output int unsigned w[11], input bit open_flag, bit side,
                              int acct, int instr, int issuer, longint unsigned remaining,
                              int unsigned price, int unsigned settle);
  /* verilator no_inline_task */
  for (int i = 0; i < 11; i++) w[i] = 0;
  w[0] = open_flag | (side << 1) | ((issuer & 32'h3FF) << 16);
  w[1] = (acct & 32'hFFF) | ((instr & 32'h3FFF) << 16);
  w[2] = remaining[31:0];
  w[3] = remaining[39:32];
  w[4] = price;
  w[5] = settle;
endfunction

// Open-order commit of the six staging words, waiting for the command to complete
task automatic commit_oot(int handle, int unsigned w[11]);
  sptr_action act;
  longint h, s;
  for (int i = 0; i < 6; i++) reg_wr(12'h1A0 + 4 * i, w[i]);
  reg_write_strb(12'h1CC, handle, 4'hF, act, h);
  wait_cmd_clear(12'h1CC, 0, s);
endtask

// Exposure access while orders and reports run. A set or adjust only raises a word, because a
// word below the reservations it holds makes a later release saturate, and then the order of a
// report and an order inside their window would decide the result.
task automatic x_xacc_in_traffic(int op, int target, int idx);
  int n_orders, n_reports, perr;
  bit [63:0] a, b, ra, rb;
  longint unsigned value;
  if (target == 0 || target == 3) lock_acct[idx] = lock_acct.exists(idx) ? lock_acct[idx] + 1 : 1;
  if (target == 1) lock_issuer[idx] = lock_issuer.exists(idx) ? lock_issuer[idx] + 1 : 1;
  if (target == 2) lock_handle[idx] = lock_handle.exists(idx) ? lock_handle[idx] + 1 : 1;
  n_orders = msg_sent;
  n_reports = rpt_sent;
  while ((msg_started < n_orders || n_rpt_in < n_reports) && rst_n) @(posedge clk);
  wait_cycles(RPT_APPLY_LAG + 48);

  a = 64'($urandom % 1_000_000) * 1000;
  b = 64'($urandom % 1_000_000) * 1000;
  if (op == 1) begin
    case (target)
      0: begin
        a += sptr_m_acct_open(idx, 0);
        b += sptr_m_acct_open(idx, 1);
      end
      1: a += sptr_m_issuer_open(idx);
      default: begin
        sptr_m_fnet(idx, value, perr);
        a = value + a;
      end
    endcase
  end
  xacc(op, target, idx, a, b, ra, rb, perr);
  @(posedge clk);
  if (target == 0 || target == 3) lock_acct[idx]--;
  if (target == 1) lock_issuer[idx]--;
  if (target == 2) lock_handle[idx]--;
endtask

task automatic x_accesses_during_traffic(int spacing);
  int keys[$];
  int target, idx;
  while (traffic_on && rst_n) begin
    wait_cycles(spacing / 2 + $urandom % spacing);
    if (!traffic_on) break;
    target = $urandom % 4;
    keys.delete();
    if (target == 0 || target == 3) foreach (tb_acc[k]) keys.push_back(k);
    if (target == 1) foreach (tb_iss[k]) keys.push_back(k);
    if (target == 2) foreach (live[k]) keys.push_back(k);
    if (keys.size() == 0) continue;
    idx = keys[$urandom%keys.size()];

    // a raised reservation would release more than its order booked, so it is only read
    x_xacc_in_traffic((target == 2) ? 0 : $urandom % 3, target, idx);
  end
endtask

// CHECKS

// Reservations of every handle used and the filled net of every account touched, read
// through the exposure access and compared with the model
task automatic check_reservations();
  int keys[$];
  bit [63:0] ra, rb;
  int perr;
  wait_quiet();
  foreach (touched_handle[h]) keys.push_back(h);
  foreach (live[h]) keys.push_back(h);
  foreach (keys[i]) if (keys[i] < handle_count()) xacc(0, 2, keys[i], 0, 0, ra, rb, perr);
  keys.delete();
  foreach (touched_acct[a]) keys.push_back(a);
  foreach (keys[i]) if (keys[i] < (1 << ACCT_AW)) xacc(0, 3, keys[i], 0, 0, ra, rb, perr);
endtask

// Report counters, the free-list count and the lost handles against the model
task automatic check_reports();
  int unsigned d;
  wait_quiet();
  wait_cycles(8);
  for (int k = 0; k < 11; k++)
    reg_check(12'h480 + 4 * k, 32'hFFFF_FFFF, sptr_m_xcount(k), $sformatf("report counter %0d", k));
  for (int k = 0; k < 11; k++) begin
    if (rpt_tally[k] != sptr_m_xcount(k)) begin
      $error("testbench: report outcome %0d tallied %0d, model %0d", k, rpt_tally[k],
             sptr_m_xcount(k));
      n_err++;
    end
  end
  reg_check(12'h030, 32'h0003_7FFF, (sptr_m_free_overflow() << 17) | sptr_m_free_count(),
            "XSTATUS free count and overflow");
  reg_check(12'h034, 32'h0000_7FFF, sptr_m_lost(), "XLOST");
  reg_check(12'h004, 32'h0000_1F01, (HANDLE_AW << 8) | 1, "BUILD");
endtask

// Every open-order entry the venue still holds, read back and compared with the model
task automatic check_open_orders();
  foreach (live[h]) check_readback(6, h);
endtask

task automatic venue_report();
  string line;
  if (!GATE_X) return;
  $display("reports in %0d, applied %0d, venue closes %0d, closes deferred %0d, handles reused while held %0d, orders taken on the other side of the handle window %0d",
           n_rpt_in, n_rpt_applied, venue_closes, venue_deferred, venue_reuse_seen, n_flips);
  line = "reports by outcome since the last reset:";
  for (int k = 0; k < 11; k++)
    if (rpt_tally[k] != 0) line = {line, $sformatf(" %0d:%0d", k, rpt_tally[k])};
  $display("%s", line);
endtask
