// MESSAGES AND VERDICTS

class oe_msg;
  int        id;
  int        session;
  bit        spec;
  int        stated;              // length in tuser
  int        tag;
  bit [7:0]  payload[$];          // bytes actually driven
  bit [63:0] beat_data[$];
  bit [7:0]  beat_keep[$];
  bit        beat_last[$];
  int        beat_gap[$];         // idle cycles before the beat
  bit        bad_keep;            // a tkeep that breaks the port rule
  bit        measure_plain;       // latency sample of the plain target
  bit        measure_spec;        // latency sample of the speculative target
  bit        parity_bad;          // a word of it was corrupted in the send buffer

  longint    f_offer;
  longint    f_acc;
  longint    e_acc;
  int        spec_index;
  bit        complete;

  bit        framed;
  longint    frame_start;         // first frame beat offered
  longint    frame_take;          // first frame beat taken
  longint    frame_t;             // last frame beat first offered
  bit        frame_bad;
  int unsigned frame_seq;
  longint    acked_cyc;           // venue segment whose ACK first covers the committed frame
  longint    rtx_t;               // last beat of its latest resend, first offered
  int        exp_outcome;         // from the frame and its verdict, -1 when unknown

  bit        has_rec;
  int        outcome;
  longint    rec_cyc;
  int unsigned rec_seq;

  function new();
    f_offer     = -1;
    f_acc       = -1;
    e_acc       = -1;
    spec_index  = -1;
    frame_start = -1;
    frame_take  = -1;
    frame_t     = -1;
    exp_outcome = -1;
    rec_cyc     = -1;
    acked_cyc   = -1;
    rtx_t       = -1;
  endfunction

  function bit length_bad();
    return stated == 0 || stated > OE_MSG_MAX || stated != payload.size() || bad_keep;
  endfunction
endclass

localparam VM_FIXED = 0;     // param cycles after the first beat is offered
localparam VM_NOW = 1;       // param cycles after the verdict is queued
localparam VM_DEADLINE = 2;  // param cycles from T, predicted when the frame starts
localparam VM_AFTER = 3;     // param cycles after the message's status record

class oe_vrd;
  oe_msg     msg;
  bit [23:0] data;
  int        mode;
  int        param;
  longint    queued;
  longint    ready;
  longint    t_pred;

  function new();
    ready  = -1;
    t_pred = -1;
  endfunction
endclass

// A frame of bytes for s_mac, s_host or the host comparison
class oe_frame;
  int       id;
  bit [7:0] bytes[$];
  bit       error;                // s_mac: MAC error flag on the last beat
  bit       to_host;              // s_mac: its fate is host, so it must come out on m_host
  bit       bad_fcs;              // s_host: sent with a bad FCS (parity)
  int       kind;                 // s_mac: the model's kind of frame for the host, -1 for none
  int       gap;                  // idle cycles before its first beat
  longint   first_cyc;
  longint   last_cyc;

  function new();
    first_cyc = -1;
    last_cyc  = -1;
    kind      = -1;
  endfunction
endclass

// A session frame seen on m_mac or s_mac, for the tests of session control
class oe_seg;
  int          session;
  int          cls;               // model's class, m_mac only
  bit [7:0]    flags;
  int unsigned seq;
  int unsigned ack;
  int          window;
  int          length;            // payload bytes
  int          ip_id;             // IP identification
  longint      offered;           // m_mac: first beat offered; s_mac: first beat
  longint      last;              // m_mac: T; s_mac: last beat
  bit          bad;               // m_mac: bad FCS; s_mac: MAC error flag
endclass

// frame classes returned by the model
localparam TX_MESSAGE = 1;
localparam TX_CONTROL = 2;
localparam TX_RETRANSMIT = 3;
localparam TX_OTHER = 4;

// venue counters
localparam VC_RETRANSMITS = 5;

localparam BP_READY = 0;
localparam BP_RANDOM = 1;
localparam BP_HOLD = 2;

// TESTBENCH STATE

int          n_err;
longint      cyc;
int          tb_seed;
bit          in_reset;
int          n_resets;

oe_msg       msgs[$];           // every message handed to the driver since reset
int          drv_idx;           // next message to drive
int          acc_idx;           // message whose beats are being accepted
int          sts_idx;           // message of the next status record
int          spec_count;        // speculative messages accepted since reset
oe_msg       frame_pending[$];  // accepted messages that may still get a frame

oe_vrd       vrd_q[$];
longint      vrd_acc_cyc[$];    // accepted verdicts since reset, in order
bit [23:0]   vrd_acc_data[$];

// values of the driven ports for the next cycle, assigned by the per-cycle process
bit          nx_app_valid;
bit [63:0]   nx_app_data;
bit [7:0]    nx_app_keep;
bit          nx_app_last;
bit [31:0]   nx_app_user;
bit          nx_vrd_valid;
bit [23:0]   nx_vrd_data;
bit          nx_mac_valid;
bit [63:0]   nx_mac_data;
bit [7:0]    nx_mac_keep;
bit          nx_mac_last;
bit          nx_mac_user;

// app driver
oe_msg       app_cur;
int          app_beat;
int          app_gap;
int          app_acc_beat;

// sinks
int          sts_mode;
int          sts_pct;
int          rx_mode;
int          rx_pct;
bit          mac_pace_off;      // every beat taken at once, for the first frames of a test only
int          mac_last_hold;     // cycles the last beat of an IPv4 frame is held past its pace

// MAC transmit side
int unsigned tb_mac_rate;
bit          mtx_in_frame;
bit          mtx_holding;
longint      mtx_offer_cur;
longint      mtx_first_offer;
longint      mtx_first_take;
int          mtx_beat;
longint      mtx_wire_free;
bit [7:0]    mtx_bytes[$];
longint      mtx_last_end;      // cycle the last beat of the previous frame was taken
longint      mtx_done_first;    // first beat offered of the last frame whose last beat was taken
int          mtx_frames;
int          mtx_class_count[8];
longint      mtx_busy_cycles;
int          mtx_aborted;

// MAC receive side
bit          rxd_enable;
int          rxd_gap_pct;
int          rxd_n;
int          rxd_idx;
bit [7:0]    rxd_bytes[$];
bit          rxd_error;
int          rxd_frames;
int          rxd_data_frames;
int          rxd_error_frames;
int          rxd_corrupt_frames;  // session frames with a wrong checksum
longint      rxd_run;           // frames in the current back-to-back run
longint      rxd_run_max;
longint      rxd_last_cyc;      // cycle of the previous frame's last beat

// stream rule checks, previous cycle
bit          pv_valid[8];
bit          pv_ready[8];
bit [127:0]  pv_data[8];

// sessions
bit [47:0]   local_mac;
int unsigned local_ip;
int unsigned sess_iss[16];
int unsigned venue_iss[16];
int          sess_lport[16];
int          sess_rport[16];
int unsigned sess_rip[16];
bit [47:0]   sess_rmac[16];
int          sess_known[16];    // 1 open and enabled, 2 closed, 0 changing, 3 reset in the test
longint      sess_epoch[16];    // cycle of the open command of the session's incarnation
int unsigned sent_seq_next[16];
int unsigned frame_seq_next[16];  // snd_nxt as the committed message frames give it
int          sess_rcv_wnd[16];
int          venue_mss[16];
int          venue_window[16];
int          sess_inflight[16];
int          spec_delay;
int          ack_delay;
oe_msg       sent_list[16][$];
int          venue_renew_session;  // the venue of this session listens afresh at its next SYN
int unsigned venue_renew_iss;

// receive data seen on s_mac, by session and sequence number
bit [7:0]    rx_seen[longint];
bit          rx_base_known[16];
int          arr_session[$];    // segments with payload in arrival order
int unsigned arr_seq[$];
int          arr_length[$];
bit          arr_ignored[$];
longint      arr_first;         // arrival index of arr_*[0]
int          all_session[$];    // every segment with payload since reset, for the room check
int unsigned all_seq[$];
int          all_length[$];
bit          all_ignored[$];
int          all_words[$];
longint      all_start[$];      // cycle of its first beat
longint      all_end[$];        // cycle its packet's last beat was taken, -1 when not delivered
int unsigned rx_base[16];
int unsigned venue_ack[16];    // last ACK number the venue sent
oe_msg       unacked[$];        // committed message frames not yet covered by a venue ACK
bit          space_check;       // no receive drop in the test, so every venue ACK is taken
oe_msg       space_later[$];    // SPACE refusals judged once no resend can still hold a segment
longint      space_later_ack[$];  // the latest ACK such a resend would have to follow
longint      rxd_first_cyc;
int          rx_room_checked;
longint      arr_delivered;     // arrival index of the last packet delivered
bit          rx_packet_open;
bit          rx_ignore_expected;  // receive disabled, every arriving frame must be ignored
longint      rx_packet_arrival;
int unsigned rx_next[16];
longint      rx_delivered[16];
int          rx_packets[16];
int          rx_session_frames[16];  // venue frames without the MAC error flag

// host path and frames the testbench puts on s_mac itself
int          host_mode;         // m_host backpressure
int          host_pct;
bit [7:0]    hrx_bytes[$];      // bytes of the m_host frame being taken
bit          hrx_parity_ok;     // m_host_tuser may be set (parity injected)
bit          host_drop_ok;      // an expected m_host frame may be dropped for room
oe_frame     host_exp[$];       // frames whose fate is host, in arrival order
int          host_rx_frames;    // last beats taken on m_host
int          host_rx_flagged;   // of them with m_host_tuser
int          host_rx_missing;   // expected frames skipped, dropped for room
oe_frame     rxi_q[$];          // frames to inject on s_mac between venue frames
oe_frame     rxi_cur;
int          rxi_frames;
oe_frame     shost_q[$];        // frames to drive on s_host
oe_frame     shost_cur;
int          shost_beat;
int          shost_gap;
int          shost_acc_bytes;
bit [7:0]    shost_acc[$];      // bytes of the s_host frame being taken
oe_frame     shost_exp[$];      // s_host frames taken whole and within 1,514 bytes
int          shost_taken;
int          shost_long;        // frames over 1,514 bytes taken, to be dropped
int          host_tx_frames;    // s_host frames whose last beat the MAC took
int          host_tx_bad;       // of them ended with a bad FCS
bit          host_tx_bad_ok;    // a bad FCS on an s_host frame is allowed (parity)
bit          nx_shost_valid;
bit [63:0]   nx_shost_data;
bit [7:0]    nx_shost_keep;
bit          nx_shost_last;
bit          tx_enabled;        // CONTROL bit 0 as last written

// parity outcomes allowed by a test that injects faults
bit          rx_parity_ok;      // m_rx packets may end with m_rx_tuser
string       rx_packet_errors[$];  // byte mismatches of the packet being taken
int          rx_parity_packets;

// session frames both ways, in order
oe_seg       tx_segs[$];
oe_seg       rx_segs[$];

// expected events, by session in the order they must come; sessions interleave freely
int          ev_exp_session[$];
int          ev_exp_code[$];
int          ev_popped;

// statistics
int          n_records;
int          outcome_count[16];
int          n_host_frames;
int          model_errors_seen;
longint      vrd_dead_offsets[int];  // verdict offset from T, by offset: count in time
longint      vrd_dead_late[int];

// target samples
longint      lat_plain_min, lat_plain_max;
int          lat_plain_n;
longint      lat_spec_min, lat_spec_max;
int          lat_spec_n;
bit          b2b_check;
int          last_frame_session;  // session of the last message frame, for its T + 3
longint      last_frame_t;
int          b2b_gaps;
int          b2b_samples;
int          ack_frames[16];    // pure ACK frames per session

// register write monitor
bit          wmon_aw;
bit          wmon_w;
bit [11:0]   wmon_addr;
bit [31:0]   wmon_data;
bit          axil_busy;

// watchdog
longint      last_progress;
int          wd_limit;
int          max_errors;
longint      max_cycles;

// COVER POINTS

int          cover_hits[string];
int          sts_wait;          // cycles m_sts has waited for tready
int          rx_wait;

function automatic void cover_hit(string name);
  if (!cover_hits.exists(name)) cover_hits[name] = 0;
  cover_hits[name]++;
endfunction

// FIELD HELPERS

function automatic bit [31:0] app_tuser(oe_msg m);
  bit [31:0] u;
  u = 0;
  u[OE_AU_TAG_LSB+:16] = m.tag[15:0];
  u[OE_AU_LEN_LSB+:10] = m.stated[9:0];
  u[OE_AU_SPEC_BIT] = m.spec;
  u[OE_AU_SESS_LSB+:4] = m.session[3:0];
  return u;
endfunction

function automatic int sess_mask(int s);
  return s & (SESSIONS - 1);
endfunction

function automatic bit keep_ok(bit [7:0] k, bit last);
  if (!last) return k == 8'hFF;
  for (int i = 0; i < 8; i++) if (k == (8'hFF >> i)) return 1;
  return 0;
endfunction

function automatic int keep_ones(bit [7:0] k);
  int n;
  n = 0;
  for (int i = 0; i < 8; i++) n += k[i];
  return n;
endfunction

// Wire time of a frame of B bytes, in cycles
function automatic longint wire_cycles(int bytes);
  longint b;
  b = (bytes < OE_WIRE_MIN) ? OE_WIRE_MIN : bytes;
  return ((b + OE_WIRE_EXTRA) * tb_mac_rate + 65535) / 65536;
endfunction

// Earliest cycle, after the first beat, at which the MAC takes beat i of a frame
function automatic longint beat_pace(int i);
  return (longint'(i) * 8 * tb_mac_rate) / 65536;
endfunction

function automatic string outcome_name(int o);
  case (o)
    0: return "SENT";
    1: return "DROPPED";
    2: return "LATE";
    3: return "PAIRING";
    4: return "STATE";
    5: return "LENGTH";
    6: return "SPACE";
    7: return "WINDOW";
    8: return "PARITY";
    9: return "CLOSED";
    default: return $sformatf("code %0d", o);
  endcase
endfunction

function automatic int session_of_ports(int lport, int rport);
  for (int s = 0; s < SESSIONS; s++) if (sess_lport[s] == lport && sess_rport[s] == rport) return s;
  return -1;
endfunction

task automatic tb_fail(string what);
  $error("%s", what);
  n_err++;
endtask

// Model errors are printed once each as the count grows.
task automatic model_errors_step();
  int n;
  n = sptr_oe_errors();
  while (model_errors_seen < n) begin
    if (model_errors_seen < 64) tb_fail($sformatf("model: %s", sptr_oe_error(model_errors_seen)));
    else tb_fail("model: further error");
    model_errors_seen++;
  end
endtask

// STREAM RULES

// Port indices of the rule checks
localparam P_APP = 0;
localparam P_VRD = 1;
localparam P_STS = 2;
localparam P_MAC = 3;
localparam P_RX = 4;
localparam P_HOST = 5;
localparam P_SHOST = 6;

task automatic stream_rule(int p, string name, bit valid, bit ready, bit [127:0] data);
  if (pv_valid[p] && !pv_ready[p]) begin
    if (!valid) tb_fail($sformatf("%s: tvalid fell before tready at cycle %0d", name, cyc));
    else if (data !== pv_data[p])
      tb_fail($sformatf("%s: data changed while waiting for tready at cycle %0d", name, cyc));
  end
  pv_valid[p] = valid;
  pv_ready[p] = ready;
  pv_data[p]  = data;
endtask

// APPLICATION PORT

task automatic mon_app();
  oe_msg m;
  if (acc_idx < msgs.size() && s_app_tvalid && app_acc_beat == 0 && msgs[acc_idx].f_offer < 0)
    msgs[acc_idx].f_offer = cyc;
  if (!(s_app_tvalid && s_app_tready)) return;
  last_progress = cyc;
  if (acc_idx >= msgs.size()) begin
    tb_fail($sformatf("s_app: beat accepted with no message at cycle %0d", cyc));
    return;
  end
  m = msgs[acc_idx];
  sptr_oe_app_beat(s_app_tdata, s_app_tkeep, s_app_tlast, s_app_tuser, cyc);
  if (app_acc_beat == 0) begin
    m.f_acc = cyc;
    if (m.spec) m.spec_index = spec_count++;
    frame_pending.push_back(m);
  end
  app_acc_beat++;
  if (s_app_tlast) begin
    m.e_acc = cyc;
    m.complete = 1;
    acc_idx++;
    app_acc_beat = 0;
  end
endtask

// Beats for the next cycle; a beat stays on the port until it is taken.
task automatic drive_app();
  nx_app_valid = s_app_tvalid;
  nx_app_data  = s_app_tdata;
  nx_app_keep  = s_app_tkeep;
  nx_app_last  = s_app_tlast;
  nx_app_user  = s_app_tuser;
  if (s_app_tvalid && !s_app_tready) return;
  if (app_cur != null && s_app_tvalid && s_app_tready) begin
    app_beat++;
    if (app_beat >= app_cur.beat_data.size()) app_cur = null;
    else app_gap = app_cur.beat_gap[app_beat];
  end
  if (app_cur == null && drv_idx < msgs.size()) begin
    app_cur  = msgs[drv_idx++];
    app_beat = 0;
    app_gap  = app_cur.beat_gap[0];
  end
  if (app_cur == null || app_gap > 0) begin
    if (app_gap > 0) app_gap--;
    nx_app_valid = 1'b0;
    return;
  end
  nx_app_valid = 1'b1;
  nx_app_data  = app_cur.beat_data[app_beat];
  nx_app_keep  = app_cur.beat_keep[app_beat];
  nx_app_last  = app_cur.beat_last[app_beat];
  nx_app_user  = app_tuser(app_cur);
endtask

// VERDICT PORT

function automatic bit vrd_in_time(oe_msg m, longint t);
  if (m.spec_index < 0 || m.spec_index >= vrd_acc_cyc.size()) return 0;
  return vrd_acc_cyc[m.spec_index] <= t - OE_VRD_LEAD;
endfunction

task automatic mon_vrd();
  if (!(s_vrd_tvalid && s_vrd_tready)) return;
  last_progress = cyc;
  sptr_oe_vrd(s_vrd_tdata, cyc);
  vrd_acc_cyc.push_back(cyc);
  vrd_acc_data.push_back(s_vrd_tdata);
  if (vrd_q.size() == 0 || vrd_q[0].data !== s_vrd_tdata)
    tb_fail($sformatf("s_vrd: accepted verdict %h is not the head of the source", s_vrd_tdata));
  else void'(vrd_q.pop_front());
endtask

task automatic vrd_schedule(oe_vrd v);
  if (v.ready >= 0) return;
  case (v.mode)
    VM_FIXED: if (v.msg.f_offer >= 0) v.ready = v.msg.f_offer + v.param;
    VM_NOW: v.ready = v.queued + v.param;
    VM_DEADLINE: if (v.t_pred >= 0) v.ready = v.t_pred + v.param;
    VM_AFTER: if (v.msg.has_rec) v.ready = v.msg.rec_cyc + v.param;
    default: ;
  endcase

  // A message resolved without a frame still takes its verdict.
  if (v.ready < 0 && v.msg.has_rec && v.mode != VM_AFTER) v.ready = cyc;
endtask

task automatic drive_vrd();
  nx_vrd_valid = s_vrd_tvalid;
  nx_vrd_data  = s_vrd_tdata;
  if (s_vrd_tvalid && !s_vrd_tready) return;
  nx_vrd_valid = 1'b0;
  if (vrd_q.size() == 0) return;
  vrd_schedule(vrd_q[0]);
  if (vrd_q[0].ready >= 0 && vrd_q[0].ready <= cyc + 1) begin
    nx_vrd_valid = 1'b1;
    nx_vrd_data  = vrd_q[0].data;
  end
endtask

// STATUS PORT

task automatic check_record(oe_msg m, bit [63:0] r);
  int out;
  out = r[OE_STS_OUT_LSB+:4];
  if (r[15:0] !== m.tag[15:0] || r[19:16] !== m.session[3:0] || r[24] !== m.spec ||
      r[31:25] !== 0)
    tb_fail($sformatf("status of message %0d: record %h, expected tag %h session %0d spec %0d",
                      m.id, r, m.tag[15:0], m.session, m.spec));
  if (out != OE_OUT_SENT && r[63:32] !== 0)
    tb_fail($sformatf("status of message %0d: %s with sequence %h", m.id, outcome_name(out),
                      r[63:32]));

  // intake outcomes that the testbench knows from the stimulus
  if (sess_known[m.session] == 2 && out != OE_OUT_STATE)
    tb_fail($sformatf("message %0d on closed session %0d: %s, expected STATE", m.id, m.session,
                      outcome_name(out)));
  if (sess_known[m.session] == 1 && m.length_bad() && out != OE_OUT_LENGTH &&
      !(out == OE_OUT_SPACE && m.stated >= 1 && m.stated <= OE_MSG_MAX))
    tb_fail($sformatf("message %0d stated %0d, actual %0d bytes: %s, expected LENGTH", m.id,
                      m.stated, m.payload.size(), outcome_name(out)));

  // the verdict behind every speculative outcome
  if (m.spec && (out == OE_OUT_SENT || out == OE_OUT_DROPPED || out == OE_OUT_PAIRING)) begin
    if (m.spec_index >= vrd_acc_cyc.size())
      tb_fail($sformatf("message %0d: %s before its verdict was accepted", m.id,
                        outcome_name(out)));
    else begin
      bit [23:0] v;
      bit tag_ok;
      v = vrd_acc_data[m.spec_index];
      tag_ok = v[15:0] == m.tag[15:0];
      if (out == OE_OUT_SENT && !(tag_ok && v[OE_VRD_SEND_BIT]))
        tb_fail($sformatf("message %0d SENT with verdict %h (tag %h)", m.id, v, m.tag[15:0]));
      if (out == OE_OUT_DROPPED && !(tag_ok && !v[OE_VRD_SEND_BIT]))
        tb_fail($sformatf("message %0d DROPPED with verdict %h (tag %h)", m.id, v, m.tag[15:0]));
      if (out == OE_OUT_PAIRING && tag_ok)
        tb_fail($sformatf("message %0d PAIRING with verdict %h (tag %h)", m.id, v, m.tag[15:0]));
    end
  end
  if (!m.spec && (out == OE_OUT_DROPPED || out == OE_OUT_LATE || out == OE_OUT_PAIRING))
    tb_fail($sformatf("plain message %0d: %s", m.id, outcome_name(out)));

  // sequence numbers of a session follow each other; a message of an earlier incarnation
  // only has to match its own frame
  if (out == OE_OUT_SENT && m.f_acc < sess_epoch[m.session]) begin
    if (m.framed && r[63:32] !== m.frame_seq)
      tb_fail($sformatf("message %0d of an earlier incarnation SENT at %h, its frame at %h", m.id,
                        r[63:32], m.frame_seq));
  end else if (out == OE_OUT_SENT) begin
    if (r[63:32] !== sent_seq_next[m.session])
      tb_fail($sformatf("message %0d SENT at sequence %h, expected %h", m.id, r[63:32],
                        sent_seq_next[m.session]));
    sent_seq_next[m.session] = r[63:32] + m.payload.size();
    if (m.framed && r[63:32] !== m.frame_seq)
      tb_fail($sformatf("message %0d: SENT at %h, its frame at %h", m.id, r[63:32], m.frame_seq));
    sent_list[m.session].push_back(m);
  end
  if (m.exp_outcome >= 0 && m.exp_outcome != out)
    tb_fail($sformatf("message %0d: record %s, its frame and verdict give %s", m.id,
                      outcome_name(out), outcome_name(m.exp_outcome)));
endtask

// Intake space from the ports. A message's words and descriptor are free no earlier than the
// cycle after it became freeable (its frame's T when aborted, the venue ACK that covers it when
// SENT, its first beat at best otherwise) and no later than 2^SESS_AW + 8 cycles after that
// and after the message before it (its record bounds a resolution without a frame). A SENT
// segment that the venue acknowledged before the last beat of a resend of it becomes freeable
// only at that last beat, because its words are still being read.

// A resend of a segment acknowledged at ack is handed over by ack + 8 and is the next frame to
// start after its hand-over, so once a frame that started after ack + 11 has ended, or the MAC
// has been idle well past both, every such resend has been seen.
function automatic bit resend_settled(longint ack);
  if (mtx_done_first > ack + 11) return 1;
  return tx_enabled && !mtx_in_frame && !mtx_holding && !m_mac_tvalid &&
         cyc > ack + 11 + 64 && cyc > mtx_wire_free + 64;
endfunction

task automatic check_space(oe_msg m, bit recheck = 0);
  longint low, high, high_seen, freeable_low, freeable_high, freeable_seen, open_ack;
  int words_certain, words_possible, words_seen, desc_certain, desc_possible, desc_seen, needed;
  bit refused_certain, room_possible, room_seen;
  if (m.stated < 1 || m.stated > OE_MSG_MAX || sess_known[m.session] != 1) return;
  if (m.outcome == OE_OUT_STATE || m.outcome == OE_OUT_LENGTH) return;
  low = 0;
  high = 0;
  high_seen = 0;
  open_ack = -1;
  words_certain = 0;
  words_possible = 0;
  words_seen = 0;
  desc_certain = 0;
  desc_possible = 0;
  desc_seen = 0;
  for (int i = 0; i < msgs.size() && msgs[i] != m; i++) begin
    oe_msg k;
    k = msgs[i];
    if (k.session != m.session || !k.has_rec) continue;

    if (k.outcome == OE_OUT_STATE || k.outcome == OE_OUT_LENGTH || k.outcome == OE_OUT_SPACE)
      continue;

    // A message of an earlier incarnation is freeable once it is resolved and the session
    // was closed, which the open of the present one follows.
    if (k.f_acc < sess_epoch[m.session]) begin
      freeable_low  = k.f_acc;
      freeable_high = k.framed ? k.frame_t : k.rec_cyc;
      if (freeable_high < sess_epoch[m.session] + 8) freeable_high = sess_epoch[m.session] + 8;
    end else if (k.outcome == OE_OUT_SENT) begin
      freeable_low  = (k.acked_cyc >= 0) ? k.acked_cyc + 1 : longint'(1) << 60;
      freeable_high = (k.acked_cyc >= 0) ? k.acked_cyc + 8 : longint'(1) << 60;
      if (k.acked_cyc >= 0 && k.rtx_t >= k.acked_cyc) begin
        if (freeable_low < k.rtx_t) freeable_low = k.rtx_t;
        if (freeable_high < k.rtx_t + 1) freeable_high = k.rtx_t + 1;
      end
    end else if (k.framed) begin
      freeable_low  = k.frame_t;
      freeable_high = k.rec_cyc;
    end else begin
      freeable_low  = k.f_acc;
      freeable_high = k.rec_cyc;
    end

    // the same, with a resend not seen yet taken to hold the segment still
    freeable_seen = freeable_high;
    if (k.f_acc >= sess_epoch[m.session] && k.outcome == OE_OUT_SENT && k.acked_cyc >= 0 &&
        k.rtx_t < k.acked_cyc && !resend_settled(k.acked_cyc)) begin
      freeable_high = longint'(1) << 60;
      if (k.acked_cyc > open_ack) open_ack = k.acked_cyc;
    end

    low  = (freeable_low + 1 > low) ? freeable_low + 1 : low;
    high = ((freeable_high > high) ? freeable_high : high) + (1 << SESS_AW) + 8;
    high_seen = ((freeable_seen > high_seen) ? freeable_seen : high_seen) + (1 << SESS_AW) + 8;
    if (low > m.f_acc) begin
      words_certain += (k.payload.size() + 15) / 16;
      desc_certain++;
    end
    if (high > m.f_acc) begin
      words_possible += (k.payload.size() + 15) / 16;
      desc_possible++;
    end
    if (high_seen > m.f_acc) begin
      words_seen += (k.payload.size() + 15) / 16;
      desc_seen++;
    end
  end
  needed = (m.stated + 15) / 16;
  refused_certain = words_certain + needed > (1 << SBUF_AW) || desc_certain >= (1 << DESC_AW);
  room_possible = words_possible + needed <= (1 << SBUF_AW) && desc_possible < (1 << DESC_AW);
  room_seen = words_seen + needed <= (1 << SBUF_AW) && desc_seen < (1 << DESC_AW);
  if (!recheck) begin
    if (refused_certain) cover_hit("c_space_refusal_certain");
    if (room_possible) cover_hit("c_space_room_certain");
    if (refused_certain && m.outcome != OE_OUT_SPACE)
      tb_fail($sformatf("message %0d on session %0d: %s with at least %0d words and %0d descriptors held, %0d words needed",
                        m.id, m.session, outcome_name(m.outcome), words_certain, desc_certain, needed));
  end
  if (m.outcome != OE_OUT_SPACE) return;
  if (room_possible)
    tb_fail($sformatf("message %0d on session %0d: SPACE with at most %0d words and %0d descriptors held, %0d words needed",
                      m.id, m.session, words_possible, desc_possible, needed));
  else if (room_seen) begin
    // judged again once the resends that may still come are known
    if (!recheck) cover_hit("c_space_judged_after_resends");
    space_later.push_back(m);
    space_later_ack.push_back(open_ack);
  end
endtask

// SPACE refusals waiting for resends, judged again once every resend that could hold a
// segment before them has been seen; at the end of a test nothing may be left waiting.
task automatic space_later_step(bit final_call = 0);
  int i;
  i = 0;
  while (i < space_later.size()) begin
    oe_msg m;
    if (!resend_settled(space_later_ack[i])) begin
      if (final_call) begin
        tb_fail($sformatf("message %0d on session %0d: SPACE left unjudged at the end, a resend may still hold a segment acknowledged at %0d",
                          space_later[i].id, space_later[i].session, space_later_ack[i]));
        space_later.delete(i);
        space_later_ack.delete(i);
      end else i++;
      continue;
    end
    m = space_later[i];
    space_later.delete(i);
    space_later_ack.delete(i);
    check_space(m, 1);
  end
endtask

task automatic mon_sts();
  oe_msg m;
  bit [63:0] expected;
  int ok;
  if (!(m_sts_tvalid && m_sts_tready)) return;
  last_progress = cyc;
  n_records++;
  if (sts_idx >= acc_idx + (app_acc_beat > 0 ? 1 : 0)) begin
    tb_fail($sformatf("m_sts: record %h with no message waiting at cycle %0d", m_sts_tdata, cyc));
    return;
  end
  m = msgs[sts_idx++];
  m.has_rec = 1;
  m.rec_cyc = cyc;
  m.outcome = m_sts_tdata[OE_STS_OUT_LSB+:4];
  m.rec_seq = m_sts_tdata[63:32];
  outcome_count[m.outcome]++;
  cover_hit($sformatf("cp_outcome_%s", outcome_name(m.outcome)));
  if (m.spec && !m.framed && (m.outcome == OE_OUT_DROPPED || m.outcome == OE_OUT_PAIRING))
    cover_hit("c_spec_resolved_without_frame");
  if (m.spec && m.spec_index < vrd_acc_cyc.size() && vrd_acc_cyc[m.spec_index] < m.f_acc)
    cover_hit("c_verdict_before_message");
  if (m.spec && m.spec_index >= vrd_acc_cyc.size()) cover_hit("c_verdict_owed");
  if (m.outcome == OE_OUT_SENT) begin
    int unsigned end_seq;
    end_seq = m_sts_tdata[63:32] + m.payload.size();
    if (end_seq < m_sts_tdata[63:32]) cover_hit("c_sent_across_sequence_wrap");
    if (m.payload.size() == 1 || m.payload.size() == 8 || m.payload.size() == 9 ||
        m.payload.size() == 512)
      cover_hit($sformatf("cp_sent_length_%0d", m.payload.size()));
  end
  check_record(m, m_sts_tdata);
  if (space_check) check_space(m);
  if ($test$plusargs("trace"))
    $display("trace: message %0d session %0d spec %0d length %0d first %0d last %0d verdict %0d%s frame %0d T %0d record %0d %s",
             m.id, m.session, m.spec, m.stated, m.f_acc, m.e_acc,
             (m.spec && m.spec_index < vrd_acc_cyc.size()) ? vrd_acc_cyc[m.spec_index] : -1,
             (m.spec && m.spec_index < vrd_acc_cyc.size()) ?
                 $sformatf(" (%0s)", vrd_acc_data[m.spec_index][OE_VRD_SEND_BIT] ? "send" : "drop") : "",
             m.frame_start, m.frame_t, cyc, outcome_name(m.outcome));
  ok = sptr_oe_sts(m_sts_tdata, cyc, expected);
  if (ok == 0)
    tb_fail($sformatf("m_sts: message %0d record %h (%s), model %h (%s) at cycle %0d", m.id,
                      m_sts_tdata, outcome_name(m.outcome), expected,
                      outcome_name(expected[OE_STS_OUT_LSB+:4]), cyc));
endtask

// MAC TRANSMIT SIDE

// The frame that carries a message is found by its session and payload, among accepted
// messages in message order.
function automatic oe_msg match_frame(int s, int offset, int length);
  foreach (frame_pending[i]) begin
    oe_msg m;
    bit same;
    m = frame_pending[i];
    if (m.session != s || m.payload.size() != length) continue;
    same = 1;
    for (int b = 0; b < length && same; b++) if (m.payload[b] !== mtx_bytes[offset+b]) same = 0;
    if (same) begin
      frame_pending.delete(i);
      return m;
    end
  end
  return null;
endfunction

task automatic prune_frame_pending();
  int i;
  i = 0;
  while (i < frame_pending.size()) begin
    if (frame_pending[i].has_rec && cyc - frame_pending[i].rec_cyc > 64) frame_pending.delete(i);
    else i++;
  end
endtask

// Ones' complement sum of big-endian 16-bit words of the frame's bytes
function automatic bit [31:0] frame_sum(int start, int length, bit [31:0] sum);
  for (int i = 0; i < length; i += 2)
    sum += {mtx_bytes[start+i], (i + 1 < length) ? mtx_bytes[start+i+1] : 8'h00};
  while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
  return sum;
endfunction

// Header fields and checksums of a session frame, from the configuration written
task automatic check_headers(int s, int total);
  bit [47:0] dst_mac, src_mac;
  bit [31:0] src_ip, dst_ip, pseudo;
  string what;
  what = $sformatf("m_mac: frame of session %0d ending at cycle %0d", s, cyc);
  for (int i = 0; i < 6; i++) begin
    dst_mac = {dst_mac[39:0], mtx_bytes[i]};
    src_mac = {src_mac[39:0], mtx_bytes[6+i]};
  end
  src_ip = {mtx_bytes[26], mtx_bytes[27], mtx_bytes[28], mtx_bytes[29]};
  dst_ip = {mtx_bytes[30], mtx_bytes[31], mtx_bytes[32], mtx_bytes[33]};
  if (mtx_bytes.size() != 14 + total)
    tb_fail($sformatf("%s: %0d bytes, IP total length %0d", what, mtx_bytes.size(), total));
  if (dst_mac != sess_rmac[s] || src_mac != local_mac || src_ip != local_ip ||
      dst_ip != sess_rip[s])
    tb_fail($sformatf("%s: addresses %h %h %h %h", what, dst_mac, src_mac, src_ip, dst_ip));
  if ({mtx_bytes[12], mtx_bytes[13]} != OE_ETYPE_IPV4 || mtx_bytes[14] != OE_IP_VER_IHL ||
      {mtx_bytes[20], mtx_bytes[21]} != OE_IP_FLAGS_DF || mtx_bytes[22] != OE_RST_TTL ||
      mtx_bytes[23] != OE_IP_PROTO_TCP || mtx_bytes[15] != 0)
    tb_fail($sformatf("%s: fixed Ethernet or IP field wrong", what));
  if (frame_sum(14, 20, 0) != 16'hFFFF) tb_fail($sformatf("%s: IP header checksum", what));
  pseudo = src_ip[31:16] + src_ip[15:0] + dst_ip[31:16] + dst_ip[15:0] + OE_IP_PROTO_TCP +
           (total - 20);
  if (total >= 40 && frame_sum(34, total - 20, pseudo) != 16'hFFFF)
    tb_fail($sformatf("%s: TCP checksum", what));
  if ({mtx_bytes[48], mtx_bytes[49]} != sess_rcv_wnd[s])
    tb_fail($sformatf("%s: window %0d, RCV_WND %0d", what, {mtx_bytes[48], mtx_bytes[49]},
                      sess_rcv_wnd[s]));
endtask

// A data frame that is no new message frame repeats a committed segment of the session; the
// cycle of its last beat is kept with the segment's message for the space check.
task automatic note_resend(int s, int unsigned seq, int length);
  for (int i = msgs.size() - 1; i >= 0; i--) begin
    oe_msg k;
    k = msgs[i];
    if (k.session != s || !k.framed || k.frame_bad || k.f_acc < sess_epoch[s]) continue;
    if (k.frame_seq != seq || k.payload.size() != length) continue;
    if (mtx_offer_cur > k.rtx_t) k.rtx_t = mtx_offer_cur;
    return;
  end
endtask

task automatic frame_done(int cls, bit bad);
  int total, doff, plen, poff, s, lport, rport;
  bit [7:0] flags;
  oe_msg m;
  mtx_frames++;
  mtx_class_count[cls]++;
  if (bad) mtx_aborted++;
  if (mtx_bytes.size() < 54) begin
    tb_fail($sformatf("m_mac: frame of %0d bytes at cycle %0d", mtx_bytes.size(), cyc));
    return;
  end
  total = {mtx_bytes[16], mtx_bytes[17]};
  lport = {mtx_bytes[34], mtx_bytes[35]};
  rport = {mtx_bytes[36], mtx_bytes[37]};
  doff  = mtx_bytes[46][7:4];
  flags = mtx_bytes[47];
  poff  = 14 + 20 + 4 * doff;
  plen  = total - 20 - 4 * doff;
  s     = session_of_ports(lport, rport);
  if ($test$plusargs("trace"))
    $display("trace: frame session %0d class %0d payload %0d flags %h seq %h ack %h offered %0d taken %0d T %0d bad %0d",
             s, cls, plen, flags, {mtx_bytes[38], mtx_bytes[39], mtx_bytes[40], mtx_bytes[41]},
             {mtx_bytes[42], mtx_bytes[43], mtx_bytes[44], mtx_bytes[45]}, mtx_first_offer,
             mtx_first_take, mtx_offer_cur, bad);
  if (s < 0) tb_fail($sformatf("m_mac: frame with ports %0d %0d of no session", lport, rport));
  else begin
    oe_seg g;
    check_headers(s, total);
    g = new();
    g.session = s;
    g.cls     = cls;
    g.flags   = flags;
    g.seq     = {mtx_bytes[38], mtx_bytes[39], mtx_bytes[40], mtx_bytes[41]};
    g.ack     = {mtx_bytes[42], mtx_bytes[43], mtx_bytes[44], mtx_bytes[45]};
    g.window  = {mtx_bytes[48], mtx_bytes[49]};
    g.length  = plen;
    g.ip_id   = {mtx_bytes[18], mtx_bytes[19]};
    g.offered = mtx_first_offer;
    g.last    = mtx_offer_cur;
    g.bad     = bad;
    tx_segs.push_back(g);
  end
  if (plen == 0 && flags == (1 << OE_TCP_ACK) && s >= 0) begin
    ack_frames[s]++;
    if (app_cur != null && app_cur.spec && app_acc_beat > 0) cover_hit("c_ack_during_speculative_intake");
    foreach (frame_pending[i])
      if (frame_pending[i].spec && !frame_pending[i].has_rec && frame_pending[i].complete) begin
        cover_hit("c_ack_while_speculative_head_waits");
        break;
      end
  end
  if (plen <= 0 || flags[OE_TCP_SYN] || flags[OE_TCP_FIN] || flags[OE_TCP_RST]) return;
  if (poff + plen > mtx_bytes.size()) return;
  m = match_frame(s, poff, plen);
  if (m == null) begin
    if (cls == TX_MESSAGE)
      tb_fail($sformatf("m_mac: message frame of session %0d at cycle %0d matches no message",
                        s, cyc));
    else note_resend(s, {mtx_bytes[38], mtx_bytes[39], mtx_bytes[40], mtx_bytes[41]}, plen);
    return;
  end
  if (flags != ((1 << OE_TCP_ACK) | (1 << OE_TCP_PSH)))
    tb_fail($sformatf("m_mac: message %0d sent with flags %h", m.id, flags));

  // an aborted frame leaves snd_nxt alone, so the next frame of the session reuses it
  begin
    int unsigned seq;
    seq = {mtx_bytes[38], mtx_bytes[39], mtx_bytes[40], mtx_bytes[41]};
    if (seq != frame_seq_next[s])
      tb_fail($sformatf("m_mac: message %0d frame at sequence %h, expected %h", m.id, seq,
                        frame_seq_next[s]));
    if (!bad) begin
      frame_seq_next[s] = seq + plen;
      unacked.push_back(m);
    end
    m.frame_seq = seq;
  end
  if (m.has_rec && m.outcome == OE_OUT_SENT && m.rec_seq != m.frame_seq)
    tb_fail($sformatf("message %0d: SENT at %h, its frame at %h", m.id, m.rec_seq, m.frame_seq));
  m.framed      = 1;
  last_frame_session = m.session;
  last_frame_t  = mtx_offer_cur;
  m.frame_start = mtx_first_offer;
  m.frame_take  = mtx_first_take;
  m.frame_t     = mtx_offer_cur;
  m.frame_bad   = bad;
  if (m.parity_bad) m.exp_outcome = OE_OUT_PARITY;
  else if (!m.spec) m.exp_outcome = OE_OUT_SENT;
  else if (!vrd_in_time(m, m.frame_t)) m.exp_outcome = OE_OUT_LATE;
  else if (vrd_acc_data[m.spec_index][15:0] != m.tag[15:0]) m.exp_outcome = OE_OUT_PAIRING;
  else if (vrd_acc_data[m.spec_index][OE_VRD_SEND_BIT]) m.exp_outcome = OE_OUT_SENT;
  else m.exp_outcome = OE_OUT_DROPPED;
  if (bad != (m.exp_outcome != OE_OUT_SENT))
    tb_fail($sformatf("m_mac: frame of message %0d ends with bad FCS %0d, its verdict gives %s",
                      m.id, bad, outcome_name(m.exp_outcome)));
  if (m.has_rec && m.outcome != m.exp_outcome)
    tb_fail($sformatf("message %0d: record %s, its frame and verdict give %s", m.id,
                      outcome_name(m.outcome), outcome_name(m.exp_outcome)));

  // verdict offsets from T, for the sweep report
  if (m.spec && m.spec_index < vrd_acc_cyc.size()) begin
    int off;
    off = vrd_acc_cyc[m.spec_index] - m.frame_t;
    if (off >= -3 && off <= -1) cover_hit($sformatf("cp_verdict_at_T%0d", off));
    if (off >= -8 && off <= 8) begin
      if (m.exp_outcome == OE_OUT_LATE) begin
        if (!vrd_dead_late.exists(off)) vrd_dead_late[off] = 0;
        vrd_dead_late[off]++;
      end else begin
        if (!vrd_dead_offsets.exists(off)) vrd_dead_offsets[off] = 0;
        vrd_dead_offsets[off]++;
      end
    end
  end

  // target samples
  if (m.measure_plain && !m.spec) begin
    longint l;
    l = m.frame_start - m.e_acc;
    if (lat_plain_n == 0 || l < lat_plain_min) lat_plain_min = l;
    if (lat_plain_n == 0 || l > lat_plain_max) lat_plain_max = l;
    lat_plain_n++;
    if (l != OE_PLAIN_LAT)
      tb_fail($sformatf("plain latency: message %0d first frame beat %0d cycles after its last beat",
                        m.id, l));
  end
  if (m.measure_spec && m.spec) begin
    longint l;
    l = m.frame_start - m.f_acc;
    if (lat_spec_n == 0 || l < lat_spec_min) lat_spec_min = l;
    if (lat_spec_n == 0 || l > lat_spec_max) lat_spec_max = l;
    lat_spec_n++;
    if (l != spec_delay)
      tb_fail($sformatf("speculative launch: message %0d first frame beat %0d cycles after its first beat, SPEC_DELAY %0d",
                        m.id, l, spec_delay));
  end
endtask

// T of a deadline verdict, predicted from the frame's first beat and the MAC's pacing
task automatic predict_deadline();
  int total, lport, rport, s, beats, plen;
  oe_vrd v;
  if (vrd_q.size() == 0 || vrd_q[0].mode != VM_DEADLINE || vrd_q[0].t_pred >= 0) return;
  v = vrd_q[0];
  total = {mtx_bytes[16], mtx_bytes[17]};
  lport = {mtx_bytes[34], mtx_bytes[35]};
  rport = {mtx_bytes[36], mtx_bytes[37]};
  s = session_of_ports(lport, rport);
  plen = total - 40;
  if (s != v.msg.session || plen != v.msg.payload.size() || v.msg.framed || v.msg.f_acc < 0)
    return;
  beats = (14 + total + 7) / 8;
  v.t_pred = mtx_first_take + beat_pace(beats - 2) + 1;
  if (mac_pace_off) v.t_pred = mtx_first_take + beats - 1;
endtask

task automatic mon_mac_tx();
  int cls;
  if (m_mac_tvalid && !mtx_holding) begin
    mtx_holding   = 1;
    mtx_offer_cur = cyc;
    if (!mtx_in_frame) mtx_first_offer = cyc;
  end
  if (mtx_in_frame && !m_mac_tvalid)
    tb_fail($sformatf("m_mac: tvalid low inside a frame at cycle %0d", cyc));
  if (m_mac_tvalid && !keep_ok(m_mac_tkeep, m_mac_tlast))
    tb_fail($sformatf("m_mac: tkeep %b with tlast %b at cycle %0d", m_mac_tkeep, m_mac_tlast, cyc));
  if (mtx_in_frame || (m_mac_tvalid && m_mac_tready)) mtx_busy_cycles++;
  if (!(m_mac_tvalid && m_mac_tready)) return;
  last_progress = cyc;
  mtx_holding = 0;
  if (!mtx_in_frame) begin
    mtx_in_frame   = 1;
    mtx_first_take = cyc;
    mtx_beat       = 0;
    mtx_bytes.delete();
    if (b2b_check && mtx_last_end >= 0 && mtx_first_offer > mtx_last_end + 1 && b2b_free_at(mtx_last_end + 1)) begin
      b2b_gaps++;
      tb_fail($sformatf("back to back: frame offered at cycle %0d, a message was free to leave at %0d",
                        mtx_first_offer, mtx_last_end + 1));
    end
  end
  for (int i = 0; i < 8; i++) if (m_mac_tkeep[i]) mtx_bytes.push_back(m_mac_tdata[8*i+:8]);
  if (m_mac_tlast) venue_renew();
  cls = sptr_oe_mac_tx_beat(m_mac_tdata, m_mac_tkeep, m_mac_tlast, m_mac_tlast && m_mac_tuser,
                            mtx_offer_cur, cyc);
  if (mtx_beat == 4) predict_deadline();
  mtx_beat++;
  if (m_mac_tlast) begin
    mtx_in_frame = 0;
    mtx_wire_free = mtx_first_take + wire_cycles(mtx_bytes.size());
    if (b2b_check && mtx_last_end >= 0) b2b_samples++;
    mtx_last_end = cyc;
    mtx_done_first = mtx_first_offer;
    if (cls < 0 || cls > 7) cls = 0;
    if (host_tx_match()) begin
      void'(shost_exp.pop_front());
      mtx_frames++;
      mtx_class_count[cls]++;
      host_tx_frames++;
      if (m_mac_tuser) begin
        host_tx_bad++;
        mtx_aborted++;
        if (!host_tx_bad_ok)
          tb_fail($sformatf("m_mac: s_host frame ends with a bad FCS at cycle %0d", cyc));
      end
      if (cls != TX_OTHER)
        tb_fail($sformatf("m_mac: s_host frame at cycle %0d taken by the model as class %0d", cyc,
                          cls));
    end else frame_done(cls, m_mac_tuser);
  end
endtask

// A session opened again while its old frames may still be on the wire: the venue of the old
// connection stays silent until the new SYN, and listens afresh from that SYN on.
task automatic venue_renew();
  int s;
  if (venue_renew_session < 0 || mtx_bytes.size() < 48) return;
  s = session_of_ports({mtx_bytes[34], mtx_bytes[35]}, {mtx_bytes[36], mtx_bytes[37]});
  if (s != venue_renew_session || mtx_bytes[47] != (1 << OE_TCP_SYN)) return;
  sptr_oe_v_config(s, sess_rmac[s], sess_rip[s], sess_rport[s], venue_renew_iss, venue_mss[s],
                   venue_window[s]);
  venue_renew_session = -1;
endtask

// Is a plain message at the head of the launch order free to leave at cycle c?
function automatic bit b2b_free_at(longint c);
  foreach (frame_pending[i]) begin
    oe_msg m;
    m = frame_pending[i];
    if (m.has_rec) continue;
    if (m.spec || !m.complete) return 0;

    // the next message of a session waits for the commit of the one before, at its T + 3
    if (m.session == last_frame_session && c < last_frame_t + 3) return 0;
    return m.e_acc + OE_PLAIN_LAT <= c;
  end
  return 0;
endfunction

// Ready of the next cycle: the wire must be free for a first beat, and inside a frame the
// beats follow the byte credit.
function automatic bit mac_ready_next();
  longint next, hold;
  next = cyc + 1;
  if (mac_pace_off) return 1;
  if (!mtx_in_frame) return next >= mtx_wire_free;
  hold = 0;
  if (mac_last_hold > 0 && mtx_bytes.size() >= 18 && {mtx_bytes[12], mtx_bytes[13]} == 16'h0800 &&
      mtx_beat == (14 + {mtx_bytes[16], mtx_bytes[17]} + 7) / 8 - 1)
    hold = mac_last_hold;
  return next >= mtx_first_take + beat_pace(mtx_beat) + hold;
endfunction

// MAC RECEIVE SIDE

// A venue-side frame whose fate is host by the receive checks, as far as the testbench can
// tell from the frame alone: not IPv4, IPv4 to our address that is not TCP, or TCP to ports of
// no session. The model checks every m_host frame in any case.
task automatic rx_host_candidate();
  bit host;
  int lport, rport;
  oe_frame f;
  if (rxd_error || rxd_bytes.size() < 14) return;
  host = 0;
  if ({rxd_bytes[12], rxd_bytes[13]} != OE_ETYPE_IPV4) host = 1;
  else if (rxd_bytes.size() >= 38 && rxd_bytes[14] == OE_IP_VER_IHL &&
           {rxd_bytes[30], rxd_bytes[31], rxd_bytes[32], rxd_bytes[33]} == local_ip) begin
    if (rxd_bytes[23] != OE_IP_PROTO_TCP) host = 1;
    else begin
      rport = {rxd_bytes[34], rxd_bytes[35]};
      lport = {rxd_bytes[36], rxd_bytes[37]};
      host = session_of_ports(lport, rport) < 0;
    end
  end
  if (!host) return;
  f = new();
  f.bytes = rxd_bytes;
  f.to_host = 1;
  f.first_cyc = rxd_first_cyc;
  f.last_cyc = rxd_last_cyc;
  host_exp.push_back(f);
endtask

// IP header and TCP checksums of the venue-side frame
function automatic bit rx_sums_ok(int total);
  bit [31:0] sum, pseudo;
  if (total < 40 || 14 + total > rxd_bytes.size()) return 0;
  sum = 0;
  for (int i = 14; i < 34; i += 2) sum += {rxd_bytes[i], rxd_bytes[i+1]};
  while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
  if (sum[15:0] != 16'hFFFF) return 0;
  pseudo = {rxd_bytes[26], rxd_bytes[27]} + {rxd_bytes[28], rxd_bytes[29]} +
           {rxd_bytes[30], rxd_bytes[31]} + {rxd_bytes[32], rxd_bytes[33]} + OE_IP_PROTO_TCP +
           (total - 20);
  sum = pseudo;
  for (int i = 0; i < total - 20; i += 2)
    sum += {rxd_bytes[34+i], (i + 1 < total - 20) ? rxd_bytes[34+i+1] : 8'h00};
  while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
  return sum[15:0] == 16'hFFFF;
endfunction

function automatic bit ack_beyond_sent(int s, int unsigned ack);
  int unsigned ahead;
  ahead = ack - frame_seq_next[s] - 1;
  return ahead != 0 && !ahead[31];
endfunction

task automatic rx_frame_done();
  int total, doff, plen, poff, s, lport, rport;
  int unsigned seq;
  bit [7:0] flags;
  rxd_frames++;
  rx_host_candidate();
  if (rxd_bytes.size() < 54 || rxd_error) return;
  total = {rxd_bytes[16], rxd_bytes[17]};
  rport = {rxd_bytes[34], rxd_bytes[35]};
  lport = {rxd_bytes[36], rxd_bytes[37]};
  seq   = {rxd_bytes[38], rxd_bytes[39], rxd_bytes[40], rxd_bytes[41]};
  doff  = rxd_bytes[46][7:4];
  flags = rxd_bytes[47];
  poff  = 14 + 20 + 4 * doff;
  plen  = total - 20 - 4 * doff;
  s     = session_of_ports(lport, rport);
  if (s < 0) return;

  // A frame that the network corrupted fails the receive checks and is no segment.
  if (!rx_sums_ok(total)) begin
    rxd_corrupt_frames++;
    return;
  end
  rx_session_frames[s]++;
  begin
    oe_seg g;
    g = new();
    g.session = s;
    g.flags   = flags;
    g.seq     = seq;
    g.ack     = {rxd_bytes[42], rxd_bytes[43], rxd_bytes[44], rxd_bytes[45]};
    g.window  = {rxd_bytes[48], rxd_bytes[49]};
    g.length  = plen;
    g.offered = rxd_first_cyc;
    g.last    = rxd_last_cyc;
    rx_segs.push_back(g);
  end
  // An ACK beyond everything committed (the FIN included) is dropped by the engine, so it
  // neither settles the session nor frees a message's space. The SYN-ACK is taken as it is,
  // because the record of what was committed starts only once the session is open.
  if (flags[OE_TCP_ACK] && (flags[OE_TCP_SYN] ||
      !ack_beyond_sent(s, {rxd_bytes[42], rxd_bytes[43], rxd_bytes[44], rxd_bytes[45]}))) begin
    venue_ack[s] = {rxd_bytes[42], rxd_bytes[43], rxd_bytes[44], rxd_bytes[45]};
    for (int i = 0; i < unacked.size(); i++) begin
      int unsigned beyond;
      if (unacked[i].session != s) continue;
      beyond = venue_ack[s] - (unacked[i].frame_seq + unacked[i].payload.size());
      if (!beyond[31]) begin
        unacked[i].acked_cyc = rxd_last_cyc;
        unacked.delete(i);
        i--;
      end
    end
  end
  if ($test$plusargs("trace") && flags[OE_TCP_ACK])
    $display("trace: venue ack session %0d seq %h length %0d ack %h window %0d at %0d", s, seq,
             plen, {rxd_bytes[42], rxd_bytes[43], rxd_bytes[44], rxd_bytes[45]},
             {rxd_bytes[48], rxd_bytes[49]}, rxd_last_cyc);
  // A SYN in a synchronized state is only challenged, so only a SYN-ACK starts the stream.
  if (flags[OE_TCP_SYN] && !flags[OE_TCP_ACK]) return;
  if (flags[OE_TCP_SYN]) begin
    rx_base_known[s] = 1;
    rx_next[s] = seq + 1;
    rx_base[s] = seq + 1;
    venue_iss[s] = seq;
    return;
  end
  if (plen <= 0 || poff + plen > rxd_bytes.size()) return;
  rxd_data_frames++;
  if ($test$plusargs("trace"))
    $display("trace: arrival session %0d seq %h length %0d frame %0d bytes at %0d", s, seq, plen,
             rxd_bytes.size(), rxd_last_cyc);
  // A segment that must be ignored is never a candidate for a packet, so a packet of it fails
  // the order check below.
  arr_session.push_back(s);
  arr_seq.push_back(seq);
  arr_length.push_back(plen);
  arr_ignored.push_back(rx_ignore_expected);
  all_session.push_back(s);
  all_ignored.push_back(rx_ignore_expected);
  all_seq.push_back(seq);
  all_length.push_back(plen);
  all_words.push_back((14 + total + 15) / 16);
  all_start.push_back(rxd_first_cyc);
  all_end.push_back(-1);
  for (int b = 0; b < plen; b++) begin
    longint key;
    int unsigned at, diff;
    at = seq + b;
    diff = at - rx_next[s];
    if (rx_base_known[s] && diff[31]) continue;
    key = (longint'(s) << 32) | longint'(at);
    if (rx_seen.exists(key) && rx_seen[key] !== rxd_bytes[poff+b])
      tb_fail($sformatf("venue: session %0d sent two values at sequence %h", s, seq + b));
    rx_seen[key] = rxd_bytes[poff+b];
  end
endtask

task automatic drive_mac_rx();
  longint next;
  int keep, last, error;
  bit [63:0] d;
  next = cyc + 1;
  if (rxd_idx >= rxd_n) begin
    rxd_n = 0;
    rxd_idx = 0;
    rxi_cur = null;
    if (rxi_q.size() > 0 && ($urandom % 100) >= rxd_gap_pct) begin
      rxi_cur = rxi_q.pop_front();
      rxd_n = (rxi_cur.bytes.size() + 7) / 8;
    end else if (rxd_enable && ($urandom % 100) >= rxd_gap_pct)
      rxd_n = sptr_oe_mac_rx_poll(next);
    if (rxd_n > 0) begin
      rxd_first_cyc = next;
      rxd_bytes.delete();
      rxd_error = 0;
      if (rxd_last_cyc == cyc) rxd_run++;
      else rxd_run = 1;
      if (rxd_run > rxd_run_max) rxd_run_max = rxd_run;
    end
  end
  nx_mac_valid = 1'b0;
  nx_mac_last  = 1'b0;
  nx_mac_user  = 1'b0;
  nx_mac_data  = s_mac_tdata;
  nx_mac_keep  = s_mac_tkeep;
  if (rxd_idx >= rxd_n) return;
  if (rxi_cur != null) begin
    d = 0;
    keep = 0;
    for (int i = 0; i < 8; i++)
      if (8 * rxd_idx + i < rxi_cur.bytes.size()) begin
        d[8*i+:8] = rxi_cur.bytes[8*rxd_idx+i];
        keep[i] = 1;
      end
    last = rxd_idx == rxd_n - 1;
    error = last && rxi_cur.error;
    if (rxd_idx == 0) rxi_cur.first_cyc = next;
  end else d = sptr_oe_mac_rx_beat(rxd_idx, next, keep, last, error);
  nx_mac_valid = 1'b1;
  nx_mac_data  = d;
  nx_mac_keep  = keep[7:0];
  nx_mac_last  = last != 0;
  nx_mac_user  = (last != 0) && (error != 0);
  last_progress = cyc;
  for (int i = 0; i < 8; i++) if (keep[i]) rxd_bytes.push_back(d[8*i+:8]);
  rxd_idx++;
  if (last != 0) begin
    if (rxd_idx != rxd_n)
      tb_fail($sformatf("model: frame of %0d beats ended at beat %0d", rxd_n, rxd_idx));
    rxd_error = error != 0;
    if (rxd_error) rxd_error_frames++;
    rxd_n = rxd_idx;
    rxd_last_cyc = next;
    if (rxi_cur != null) begin
      rxi_cur.last_cyc = next;
      rxi_frames++;
      if (rxi_cur.to_host) host_exp.push_back(rxi_cur);
      rxi_cur = null;
    end else rx_frame_done();
  end else if (rxd_idx >= rxd_n) tb_fail("model: frame without its last beat");
endtask

// RECEIVED PAYLOAD

// Packets leave in the order their segments arrived: the segment that holds a packet's first
// byte must have arrived after the segment of the packet before, whatever was dropped between.
task automatic rx_packet_order(int s);
  longint found;
  found = -1;
  for (int i = 0; i < arr_session.size(); i++) begin
    int unsigned offset;
    if (arr_first + i <= arr_delivered || arr_session[i] != s || arr_ignored[i]) continue;
    offset = rx_next[s] - arr_seq[i];
    if (offset < arr_length[i]) begin
      found = arr_first + i;
      break;
    end
  end
  if (found < 0) begin
    tb_fail($sformatf("m_rx: packet of session %0d at sequence %h at cycle %0d has no segment that arrived after the previous packet's",
                      s, rx_next[s], cyc));
    return;
  end
  arr_delivered = found;
  rx_packet_arrival = found;
  while (arr_session.size() > 0 && arr_first <= arr_delivered) begin
    void'(arr_session.pop_front());
    void'(arr_seq.pop_front());
    void'(arr_length.pop_front());
    void'(arr_ignored.pop_front());
    arr_first++;
  end
endtask

// A segment that session control would accept and that the engine dropped must have lacked
// room: its words beside the words that may still have been held when its first beat came.
// A delivered segment's words may be held until the cycle after its packet's last beat, and a
// segment dropped by session control until every earlier one is free.
task automatic rx_room_check();
  int unsigned next[16];
  longint held_until[$];
  longint free_all;
  int capacity;
  capacity = (1 << RBUF_AW) - 1;
  for (int s = 0; s < 16; s++) next[s] = rx_base[s];
  free_all = -1;
  for (int i = 0; i < all_session.size(); i++) begin
    int s, held;
    int unsigned offset;
    bit acceptable;
    s = all_session[i];
    offset = next[s] - all_seq[i];
    acceptable = offset < all_length[i];
    if (all_end[i] >= 0) begin
      next[s] = all_seq[i] + all_length[i];
      held_until.push_back(all_end[i] + 1);
      if (all_end[i] + 1 > free_all) free_all = all_end[i] + 1;
      continue;
    end
    if (!acceptable) begin
      held_until.push_back(free_all);
      continue;
    end
    if (all_ignored[i]) begin
      held_until.push_back(-1);
      continue;
    end
    held = 0;
    for (int j = 0; j < i; j++) if (held_until[j] > all_start[i]) held += all_words[j];
    held_until.push_back(-1);
    rx_room_checked++;
    if (held + all_words[i] <= capacity)
      tb_fail($sformatf("receive: session %0d segment at %h (%0d words) arriving at cycle %0d dropped with at most %0d of %0d words held",
                        s, all_seq[i], all_words[i], all_start[i], held, capacity));
  end
endtask

task automatic mon_rx();
  int s;
  if (m_rx_tvalid && !keep_ok(m_rx_tkeep, m_rx_tlast))
    tb_fail($sformatf("m_rx: tkeep %b with tlast %b at cycle %0d", m_rx_tkeep, m_rx_tlast, cyc));
  if (!(m_rx_tvalid && m_rx_tready)) return;
  last_progress = cyc;
  sptr_oe_rx_beat(m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tdest, m_rx_tuser, cyc);
  s = m_rx_tdest;
  if (m_rx_tlast && m_rx_tuser && !rx_parity_ok)
    tb_fail($sformatf("m_rx: parity flag at cycle %0d", cyc));
  if (s >= SESSIONS || !rx_base_known[s]) begin
    tb_fail($sformatf("m_rx: payload for session %0d before its SYN-ACK at cycle %0d", s, cyc));
    return;
  end
  if (!rx_packet_open) begin
    rx_packet_order(s);
    if ($test$plusargs("trace"))
      $display("trace: packet session %0d seq %h at %0d", s, rx_next[s], cyc);
  end
  if (m_rx_tlast && rx_packet_arrival >= 0 && rx_packet_arrival < all_end.size())
    all_end[rx_packet_arrival] = cyc;
  if (m_rx_tlast && $test$plusargs("trace"))
    $display("trace: packet end session %0d at %0d", s, cyc);
  rx_packet_open = !m_rx_tlast;
  for (int i = 0; i < 8; i++) begin
    longint key;
    if (!m_rx_tkeep[i]) continue;
    key = (longint'(s) << 32) | longint'(rx_next[s]);
    if (!rx_seen.exists(key))
      rx_packet_errors.push_back($sformatf("m_rx: session %0d byte at sequence %h was never sent by the venue",
                                           s, rx_next[s]));
    else if (rx_seen[key] !== m_rx_tdata[8*i+:8])
      rx_packet_errors.push_back($sformatf("m_rx: session %0d byte at sequence %h is %h, the venue sent %h",
                                           s, rx_next[s], m_rx_tdata[8*i+:8], rx_seen[key]));
    if (rx_seen.exists(key)) rx_seen.delete(key);
    rx_next[s]++;
    if (rx_next[s] == 0) cover_hit("c_rx_across_sequence_wrap");
    rx_delivered[s]++;
  end
  // A packet flagged with a parity failure may carry wrong bytes, and its session is reset.
  if (m_rx_tlast && m_rx_tuser && rx_parity_ok) begin
    rx_parity_packets++;
    sess_reset_seen(s);
    rx_packet_errors.delete();
  end
  if (m_rx_tlast || !rx_parity_ok) begin
    foreach (rx_packet_errors[i]) tb_fail(rx_packet_errors[i]);
    rx_packet_errors.delete();
  end
  if (m_rx_tlast) rx_packets[s]++;
endtask

// HOST PORTS

// Every m_host frame must be the oldest frame still expected whose fate was host, byte for
// byte and padding included; frames ahead of it may be missing only where drops are allowed.
task automatic mon_host();
  int k;
  if (m_host_tvalid && !keep_ok(m_host_tkeep, m_host_tlast))
    tb_fail($sformatf("m_host: tkeep %b with tlast %b at cycle %0d", m_host_tkeep, m_host_tlast,
                      cyc));
  if (!(m_host_tvalid && m_host_tready)) return;
  last_progress = cyc;
  sptr_oe_host_rx_beat(m_host_tdata, m_host_tkeep, m_host_tlast, m_host_tuser === 1'b1, cyc);
  for (int i = 0; i < 8; i++) if (m_host_tkeep[i]) hrx_bytes.push_back(m_host_tdata[8*i+:8]);
  if (!m_host_tlast) return;
  n_host_frames++;
  host_rx_frames++;
  if (m_host_tuser === 1'b1) begin
    host_rx_flagged++;
    if (!hrx_parity_ok) tb_fail($sformatf("m_host: parity flag at cycle %0d", cyc));
  end
  k = -1;
  foreach (host_exp[i]) begin
    bit same;
    same = host_exp[i].bytes.size() == hrx_bytes.size();
    for (int b = 0; b < hrx_bytes.size() && same; b++) same = host_exp[i].bytes[b] == hrx_bytes[b];
    if (same) begin
      k = i;
      break;
    end
    if (!host_drop_ok) break;
  end
  if (k < 0)
    tb_fail($sformatf("m_host: frame of %0d bytes at cycle %0d is not the next frame for the host (%0d waiting)",
                      hrx_bytes.size(), cyc, host_exp.size()));
  else begin
    host_rx_missing += k;
    for (int i = 0; i <= k; i++) void'(host_exp.pop_front());
  end
  hrx_bytes.delete();
endtask

task automatic mon_shost();
  if (!(s_host_tvalid && s_host_tready)) return;
  last_progress = cyc;
  sptr_oe_host_tx_beat(s_host_tdata, s_host_tkeep, s_host_tlast, cyc);
  for (int i = 0; i < 8; i++) if (s_host_tkeep[i]) shost_acc.push_back(s_host_tdata[8*i+:8]);
  if (!s_host_tlast) return;
  shost_taken++;
  if (shost_acc.size() > 1514) shost_long++;
  else begin
    oe_frame f;
    f = new();
    f.bytes = shost_acc;
    f.last_cyc = cyc;
    shost_exp.push_back(f);
  end
  shost_acc.delete();
endtask

task automatic drive_shost();
  nx_shost_valid = s_host_tvalid;
  nx_shost_data  = s_host_tdata;
  nx_shost_keep  = s_host_tkeep;
  nx_shost_last  = s_host_tlast;
  if (s_host_tvalid && !s_host_tready) return;
  if (shost_cur != null && s_host_tvalid && s_host_tready) begin
    shost_beat++;
    if (8 * shost_beat >= shost_cur.bytes.size()) shost_cur = null;
  end
  if (shost_cur == null && shost_q.size() > 0) begin
    shost_cur  = shost_q.pop_front();
    shost_beat = 0;
    shost_gap  = shost_cur.gap;
  end
  if (shost_cur == null || shost_gap > 0) begin
    if (shost_gap > 0) shost_gap--;
    nx_shost_valid = 1'b0;
    return;
  end
  nx_shost_valid = 1'b1;
  nx_shost_data  = 0;
  nx_shost_keep  = 0;
  for (int i = 0; i < 8; i++)
    if (8 * shost_beat + i < shost_cur.bytes.size()) begin
      nx_shost_data[8*i+:8] = shost_cur.bytes[8*shost_beat+i];
      nx_shost_keep[i] = 1'b1;
    end
  nx_shost_last = 8 * (shost_beat + 1) >= shost_cur.bytes.size();
endtask

// An m_mac frame that is the oldest s_host frame not yet sent, byte for byte, is that frame.
// s_host frames leave in the order they were taken, so only the oldest can match.
function automatic bit host_tx_match();
  if (shost_exp.size() == 0 || shost_exp[0].bytes.size() != mtx_bytes.size()) return 0;
  foreach (mtx_bytes[i]) if (mtx_bytes[i] !== shost_exp[0].bytes[i]) return 0;
  return 1;
endfunction

// REGISTER WRITE MONITOR

task automatic mon_axil();
  if (s_axil_awvalid && s_axil_awready) begin
    wmon_aw   = 1;
    wmon_addr = s_axil_awaddr;
    last_progress = cyc;
  end
  if (s_axil_wvalid && s_axil_wready) begin
    wmon_w    = 1;
    wmon_data = s_axil_wdata;
    last_progress = cyc;
  end
  if (wmon_aw && wmon_w) begin
    sptr_oe_reg_write(wmon_addr, wmon_data, cyc);
    wmon_aw = 0;
    wmon_w  = 0;
  end
  if (s_axil_bvalid && s_axil_bready || s_axil_rvalid && s_axil_rready) last_progress = cyc;
endtask

// SINKS

function automatic bit bp_ready(int mode, int pct);
  if (mode == BP_HOLD) return 0;
  if (mode == BP_RANDOM) return ($urandom % 100) >= pct;
  return 1;
endfunction

// RESET OF THE TESTBENCH STATE

task automatic flush_tb_state();
  msgs.delete();
  frame_pending.delete();
  vrd_q.delete();
  vrd_acc_cyc.delete();
  vrd_acc_data.delete();
  rx_seen.delete();
  drv_idx = 0;
  acc_idx = 0;
  sts_idx = 0;
  spec_count = 0;
  app_cur = null;
  app_beat = 0;
  app_gap = 0;
  app_acc_beat = 0;
  mtx_in_frame = 0;
  mtx_holding = 0;
  mtx_wire_free = 0;
  mtx_last_end = -1;
  mtx_done_first = -1;
  space_later.delete();
  space_later_ack.delete();
  last_frame_session = -1;
  last_frame_t = -1;
  rxd_n = 0;
  rxd_idx = 0;
  rxd_last_cyc = -1;
  rxd_run = 0;
  arr_session.delete();
  arr_seq.delete();
  arr_length.delete();
  arr_ignored.delete();
  arr_first = 0;
  arr_delivered = -1;
  rx_packet_arrival = -1;
  rx_ignore_expected = 0;
  unacked.delete();
  all_session.delete();
  all_seq.delete();
  all_length.delete();
  all_ignored.delete();
  all_words.delete();
  all_start.delete();
  all_end.delete();
  rx_packet_open = 0;
  hrx_bytes.delete();
  host_exp.delete();
  rxi_q.delete();
  rxi_cur = null;
  shost_q.delete();
  shost_cur = null;
  shost_beat = 0;
  shost_gap = 0;
  shost_acc.delete();
  shost_exp.delete();
  tx_enabled = 0;
  venue_renew_session = -1;
  ev_exp_session.delete();
  ev_exp_code.delete();
  tx_segs.delete();
  rx_segs.delete();
  rx_packet_errors.delete();
  rx_parity_packets = 0;
  host_rx_frames = 0;
  host_rx_flagged = 0;
  host_rx_missing = 0;
  rxi_frames = 0;
  shost_taken = 0;
  shost_long = 0;
  host_tx_frames = 0;
  host_tx_bad = 0;
  wmon_aw = 0;
  wmon_w = 0;
  for (int p = 0; p < 8; p++) begin
    pv_valid[p] = 0;
    pv_ready[p] = 0;
  end
  for (int s = 0; s < 16; s++) begin
    sess_known[s] = 2;
    sess_epoch[s] = 0;
    rx_base_known[s] = 0;
    rx_delivered[s] = 0;
    sent_list[s].delete();
  end
  tb_mac_rate = OE_RST_MAC_RATE;
  spec_delay = OE_RST_SPEC_DELAY;
  ack_delay = OE_RST_ACK_DELAY;
endtask

// PER-CYCLE PROCESS

always @(posedge clk) cyc <= cyc + 1;

always @(posedge clk) begin
  if (!rst_n) begin
    if (!in_reset) begin
      in_reset = 1;
      n_resets++;
      if (n_resets > 1) begin
        if (app_acc_beat > 0) cover_hit("c_reset_mid_message");
        if (mtx_in_frame) cover_hit("c_reset_mid_frame");
        if (sts_idx < acc_idx) cover_hit("c_reset_records_owed");

        // a frame half sent stops at once
        if (m_mac_tvalid !== 1'b0)
          tb_fail($sformatf("m_mac_tvalid high at the first edge of reset, cycle %0d", cyc));
      end
      // The model's error list starts again at its reset, so the errors before it are
      // printed first.
      model_errors_step();
      flush_tb_state();
      sptr_oe_reset(SESS_AW, SBUF_AW, DESC_AW, tb_seed + n_resets);
      model_errors_seen = 0;
      sptr_oe_set_rx_buffer(RBUF_AW);
      sptr_oe_set_host_fifo(HOST_AW);
      if ($test$plusargs("verbose")) sptr_oe_set_verbose(1);
    end else if (s_app_tready !== 1'b0 || s_vrd_tready !== 1'b0 || m_sts_tvalid !== 1'b0 ||
                 m_mac_tvalid !== 1'b0 || m_rx_tvalid !== 1'b0 || m_host_tvalid !== 1'b0 ||
                 s_host_tready !== 1'b0 || s_axil_awready !== 1'b0 ||
                 s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
                 s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
      tb_fail($sformatf("a port is ready or valid in reset at cycle %0d", cyc));
    s_app_tvalid <= 1'b0;
    s_vrd_tvalid <= 1'b0;
    s_mac_tvalid <= 1'b0;
    s_host_tvalid <= 1'b0;
    last_progress = cyc;
  end else begin
    in_reset = 0;

    // rules of every stream port
    stream_rule(P_APP, "s_app", s_app_tvalid, s_app_tready,
                {s_app_tuser, s_app_tlast, s_app_tkeep, s_app_tdata});
    stream_rule(P_VRD, "s_vrd", s_vrd_tvalid, s_vrd_tready, {104'h0, s_vrd_tdata});
    stream_rule(P_STS, "m_sts", m_sts_tvalid, m_sts_tready, {64'h0, m_sts_tdata});
    stream_rule(P_MAC, "m_mac", m_mac_tvalid, m_mac_tready,
                {m_mac_tuser, m_mac_tlast, m_mac_tkeep, m_mac_tdata});
    stream_rule(P_RX, "m_rx", m_rx_tvalid, m_rx_tready,
                {m_rx_tuser, m_rx_tdest, m_rx_tlast, m_rx_tkeep, m_rx_tdata});
    stream_rule(P_HOST, "m_host", m_host_tvalid, m_host_tready,
                {m_host_tuser, m_host_tlast, m_host_tkeep, m_host_tdata});

    // port covers
    if (s_app_tvalid && !s_app_tready) cover_hit("c_app_tready_low");
    if (s_vrd_tvalid && !s_vrd_tready) cover_hit("c_vrd_tready_low");
    sts_wait = (m_sts_tvalid && !m_sts_tready) ? sts_wait + 1 : 0;
    rx_wait = (m_rx_tvalid && !m_rx_tready) ? rx_wait + 1 : 0;
    if (sts_wait == 16) cover_hit("c_sts_held_16");
    if (rx_wait == 16) cover_hit("c_rx_held_16");
    if (mtx_in_frame && m_mac_tvalid && !m_mac_tready) cover_hit("c_mac_paced_inside_frame");
    if (m_mac_tvalid && !mtx_in_frame && !mtx_holding && mtx_last_end == cyc - 1)
      cover_hit("c_frame_back_to_back");
    if (s_mac_tvalid && s_mac_tlast && s_mac_tuser) cover_hit("c_mac_error_frame");

    // monitors, in the order the model expects
    mon_axil();
    mon_app();
    mon_vrd();
    mon_mac_tx();
    mon_sts();
    space_later_step();
    mon_rx();
    mon_host();
    mon_shost();
    model_errors_step();
    if (cyc % 256 == 0) prune_frame_pending();

    // watchdog
    if (drv_idx >= msgs.size() && sts_idx >= msgs.size() && vrd_q.size() == 0 && !axil_busy &&
        !mtx_in_frame && rxd_n == 0 && shost_cur == null && shost_q.size() == 0 &&
        (host_exp.size() == 0 || host_drop_ok) && (shost_exp.size() == 0 || !tx_enabled))
      last_progress = cyc;
    if (cyc - last_progress > wd_limit) begin
      tb_fail($sformatf("watchdog: no progress for %0d cycles at cycle %0d (messages %0d, driven %0d, records %0d, verdicts waiting %0d)",
                        wd_limit, cyc, msgs.size(), drv_idx, sts_idx, vrd_q.size()));
      finish_test();
    end
    if (cyc > max_cycles) begin
      tb_fail($sformatf("watchdog: test still running at cycle %0d", cyc));
      finish_test();
    end
    if (n_err > max_errors) begin
      tb_fail($sformatf("stopping after %0d errors", n_err));
      finish_test();
    end

    // drivers and sinks for the next cycle
    drive_app();
    drive_vrd();
    drive_mac_rx();
    drive_shost();
    s_host_tvalid <= nx_shost_valid;
    s_host_tdata  <= nx_shost_data;
    s_host_tkeep  <= nx_shost_keep;
    s_host_tlast  <= nx_shost_last;
    s_app_tvalid  <= nx_app_valid;
    s_app_tdata   <= nx_app_data;
    s_app_tkeep   <= nx_app_keep;
    s_app_tlast   <= nx_app_last;
    s_app_tuser   <= nx_app_user;
    s_vrd_tvalid  <= nx_vrd_valid;
    s_vrd_tdata   <= nx_vrd_data;
    s_mac_tvalid  <= nx_mac_valid;
    s_mac_tdata   <= nx_mac_data;
    s_mac_tkeep   <= nx_mac_keep;
    s_mac_tlast   <= nx_mac_last;
    s_mac_tuser   <= nx_mac_user;
    m_sts_tready  <= bp_ready(sts_mode, sts_pct);
    m_rx_tready   <= bp_ready(rx_mode, rx_pct);
    m_mac_tready  <= mac_ready_next();
    m_host_tready <= bp_ready(host_mode, host_pct);
  end
end
