-- SIZES
const
  SEQ_MOD: 8;
  HALF: 4;
  MAX_LEN: 2;
  BUF_WORDS: 3;
  DESCS: 2;
  VENUE_BUF: 2;            -- venue receive buffer, so its window is 0 to 2
  ENGINE_WIN: 1;           -- window the engine advertises for venue data
  E2V_CAP: 2;              -- packets in flight to the venue
  V2E_CAP: 1;              -- packets in flight to the engine
  NET_CAP: 2;              -- the larger of the two
  ID_MOD: DESCS + E2V_CAP * MAX_LEN + VENUE_BUF;   -- enough for every id still in the model
  DUP_ACKS: 3;
  VID_MOD: ENGINE_WIN + V2E_CAP;

type
  seq_t: 0..SEQ_MOD-1;
  len_t: 0..MAX_LEN;
  msg_len_t: 1..MAX_LEN;
  off_t: 0..MAX_LEN-1;
  id_t: 0..ID_MOD-1;
  vid_t: 0..VID_MOD-1;
  desc_t: 0..DESCS-1;
  desc_count_t: 0..DESCS;
  slot_t: 0..BUF_WORDS-1;
  used_t: 0..BUF_WORDS;
  wnd_t: 0..VENUE_BUF;
  net_t: 0..NET_CAP-1;
  net_count_t: 0..NET_CAP;

  byte_t: record
    id: id_t;
    off: off_t;
  end;

  desc_state_t: enum { D_FREE, D_QUEUED, D_WIRE, D_SENT, D_DEAD };

  desc_r: record
    st: desc_state_t;
    len: msg_len_t;
    seq: seq_t;
    id: id_t;
  end;

  -- engine to venue: data, pure ACK or window probe
  e2v_r: record
    seq: seq_t;
    len: len_t;
    data: array [off_t] of byte_t;
    ack: seq_t;
  end;

  -- venue to engine: one unit of report data or a pure ACK
  v2e_r: record
    seq: seq_t;
    len: 0..1;
    id: vid_t;
    ack: seq_t;
    wnd: wnd_t;
  end;

  expect_r: record
    id: id_t;
    len: msg_len_t;
  end;

var
  -- ENGINE TRANSMIT
  desc: array [desc_t] of desc_r;
  desc_count: desc_count_t;
  desc_launched: desc_count_t;   -- ring entries past the launch queue
  buf_used: used_t;
  snd_una: seq_t;
  snd_nxt: seq_t;
  snd_wnd: wnd_t;
  dup_acks: 0..DUP_ACKS;
  wire_busy: boolean;
  wire_spec: boolean;             -- the frame waits for its verdict
  wire_desc: desc_t;
  wire_ack: seq_t;

  -- ENGINE RECEIVE
  rcv_nxt: seq_t;
  ack_owed: boolean;

  -- VENUE
  v_rcv_nxt: seq_t;
  v_ooo: array [0..VENUE_BUF-1] of byte_t;
  v_unread: wnd_t;
  v_una: seq_t;
  v_nxt: seq_t;
  v_ids: array [0..ENGINE_WIN-1] of vid_t;   -- ids of the venue's unacknowledged units

  -- NETWORK
  e2v: array [net_t] of e2v_r;
  e2v_count: net_count_t;
  v2e: array [net_t] of v2e_r;
  v2e_count: net_count_t;

  -- COMMITTED BUT NOT YET IN ORDER AT THE VENUE
  expect: array [desc_t] of expect_r;
  expect_count: desc_count_t;
  expect_off: off_t;

-- SEQUENCE ARITHMETIC
function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function seq_add(a: seq_t; n: 0..SEQ_MOD): seq_t;
begin
  return (a + n) % SEQ_MOD;
end;

-- The ring is kept as a queue with its head at index 0.
function ring(off: 0..2*DESCS): desc_t;
begin
  return off;
end;

function venue_wnd(): wnd_t;
begin
  return VENUE_BUF - v_unread;
end;


-- A model-only stand-in for the maximum segment lifetime: a new sequence range is used only
-- when nothing still in the network could be read as lying inside it.
function engine_fresh(new_end: seq_t): boolean;
begin
  for i: net_t do
    if i < e2v_count & dist(e2v[i].seq, new_end) >= HALF then
      return false;
    end;
    if i < v2e_count & dist(v2e[i].ack, new_end) >= HALF then
      return false;
    end;
  end;
  return true;
end;

function venue_fresh(new_end: seq_t): boolean;
begin
  for i: net_t do
    if i < v2e_count & v2e[i].len = 1 & dist(v2e[i].seq, new_end) >= HALF then
      return false;
    end;
    if i < e2v_count & dist(e2v[i].ack, new_end) >= HALF then
      return false;
    end;
  end;
  return true;
end;

-- NETWORK
procedure send_e2v(seq: seq_t; len: len_t; id: id_t; ack: seq_t);
var p: e2v_r;
begin
  undefine p;
  p.seq := seq;
  p.len := len;
  p.ack := ack;
  for j: off_t do
    if j < len then
      p.data[j].id := id;
      p.data[j].off := j;
    end;
  end;
  -- a full link loses the packet
  if e2v_count < E2V_CAP then
    e2v[e2v_count] := p;
    e2v_count := e2v_count + 1;
  end;
end;

procedure send_v2e(seq: seq_t; len: 0..1; id: vid_t; ack: seq_t);
var p: v2e_r;
begin
  undefine p;
  p.len := len;
  -- the engine reads no sequence number from a pure ACK
  if len = 1 then
    p.seq := seq;
    p.id := id;
  end;
  p.ack := ack;
  p.wnd := venue_wnd();
  if v2e_count < V2E_CAP then
    v2e[v2e_count] := p;
    v2e_count := v2e_count + 1;
  end;
end;

procedure pop_e2v(i: net_t);
begin
  for j: net_t do
    if j >= i & j + 1 < e2v_count then
      e2v[j] := e2v[j + 1];
    end;
  end;
  e2v_count := e2v_count - 1;
  undefine e2v[e2v_count];
end;

procedure pop_v2e(i: net_t);
begin
  for j: net_t do
    if j >= i & j + 1 < v2e_count then
      v2e[j] := v2e[j + 1];
    end;
  end;
  v2e_count := v2e_count - 1;
  undefine v2e[v2e_count];
end;

-- ENGINE TRANSMIT HELPERS
procedure resend(d: desc_t);
begin
  send_e2v(desc[d].seq, desc[d].len, desc[d].id, rcv_nxt);
end;

function unacked(d: desc_t): boolean;
begin
  return desc[d].st = D_SENT & dist(seq_add(desc[d].seq, desc[d].len), snd_una) >= HALF;
end;

-- the oldest unacknowledged segment
procedure fast_retransmit();
var done: boolean;
begin
  done := false;
  for k: desc_t do
    if !done & k < desc_launched then
      if unacked(ring(k)) then
        resend(ring(k));
        done := true;
      end;
    end;
  end;
end;

-- VENUE RECEIVE
procedure venue_take(b: byte_t);
begin
  if expect_count = 0 then
    error "venue took a byte that was never committed";
  end;
  if b.id != expect[0].id | b.off != expect_off then
    error "venue took a byte out of order or from an aborted frame";
  end;
  if expect_off + 1 = expect[0].len then
    for k: desc_t do
      if k + 1 < expect_count then
        expect[k] := expect[k + 1];
      end;
    end;
    expect_count := expect_count - 1;
    undefine expect[expect_count];
    expect_off := 0;
  else
    expect_off := expect_off + 1;
  end;
end;

procedure venue_receive(p: e2v_r);
var r: seq_t;
begin
  -- ACK for the venue's own data
  if dist(v_una, p.ack) <= dist(v_una, v_nxt) then
    while v_una != p.ack do
      for k: 0..ENGINE_WIN-1 do
        if k + 1 < ENGINE_WIN then
          v_ids[k] := v_ids[k + 1];
        end;
      end;
      undefine v_ids[ENGINE_WIN - 1];
      v_una := seq_add(v_una, 1);
    end;
  elsif dist(p.ack, v_una) >= HALF then
    error "engine acknowledged venue data never sent";
  end;

  -- segment text, byte by byte into the out-of-order queue
  for j: off_t do
    if j < p.len then
      r := dist(v_rcv_nxt, seq_add(p.seq, j));
      if r < venue_wnd() then
        if !isundefined(v_ooo[r].id) & (v_ooo[r].id != p.data[j].id | v_ooo[r].off != p.data[j].off) then
          error "two different bytes at one sequence number";
        end;
        v_ooo[r] := p.data[j];
      elsif r < HALF & r >= VENUE_BUF then
        error "segment beyond anything the engine could have sent";
      end;
    end;
  end;

  -- in-order bytes to the venue application
  while !isundefined(v_ooo[0].id) do
    venue_take(v_ooo[0]);
    for k: 0..VENUE_BUF-1 do
      if k + 1 < VENUE_BUF then
        v_ooo[k] := v_ooo[k + 1];
      end;
    end;
    undefine v_ooo[VENUE_BUF - 1];
    v_rcv_nxt := seq_add(v_rcv_nxt, 1);
    v_unread := v_unread + 1;
  end;

  -- text, or a zero-length segment the venue cannot accept, is acknowledged at once
  if p.len > 0 | !(dist(v_rcv_nxt, p.seq) < venue_wnd() | (venue_wnd() = 0 & p.seq = v_rcv_nxt)) then
    send_v2e(v_nxt, 0, 0, v_rcv_nxt);
  end;
end;

-- ENGINE RECEIVE
procedure engine_receive(p: v2e_r);
var out: seq_t;
var d: seq_t;
begin
  -- ACK
  out := dist(snd_una, snd_nxt);
  d := dist(snd_una, p.ack);
  if d <= out then
    snd_wnd := p.wnd;
    if d > 0 then
      snd_una := p.ack;
      dup_acks := 0;
    elsif p.len = 0 & out > 0 then
      if dup_acks + 1 = DUP_ACKS then
        dup_acks := 0;
        fast_retransmit();
      else
        dup_acks := dup_acks + 1;
      end;
    end;
  elsif dist(p.ack, snd_una) >= HALF then
    error "venue acknowledged data never sent";
  end;

  -- report data
  if p.len = 1 then
    d := dist(rcv_nxt, p.seq);
    if d = 0 then
      if dist(v_una, rcv_nxt) >= dist(v_una, v_nxt) then
        error "m_rx carries a byte the venue never sent";
      end;
      if p.id != v_ids[dist(v_una, rcv_nxt)] then
        error "m_rx carries a stale byte";
      end;
      rcv_nxt := seq_add(rcv_nxt, 1);
      ack_owed := true;
    elsif d < ENGINE_WIN then
      -- beyond rcv_nxt: dropped, duplicate ACK
      ack_owed := true;
    elsif d >= HALF then
      -- old duplicate: dropped, ACK
      ack_owed := true;
    else
      error "venue data outside any window";
    end;
  end;
end;

-- APPLICATION
-- A new message takes the lowest id found nowhere in the model. This keeps the state space
-- small and makes any stale byte in the network differ from every live one.
function id_used(id: id_t): boolean;
begin
  for k: desc_t do
    if !isundefined(desc[k].id) & desc[k].id = id then
      return true;
    end;
  end;
  for i: net_t do
    if i < e2v_count then
      for j: off_t do
        if j < e2v[i].len & e2v[i].data[j].id = id then
          return true;
        end;
      end;
    end;
  end;
  for k: 0..VENUE_BUF-1 do
    if !isundefined(v_ooo[k].id) & v_ooo[k].id = id then
      return true;
    end;
  end;
  for k: desc_t do
    if k < expect_count & expect[k].id = id then
      return true;
    end;
  end;
  return false;
end;

function fresh_id(): id_t;
begin
  for id: id_t do
    if !id_used(id) then
      return id;
    end;
  end;
  error "no free message id";
  return 0;
end;

ruleset len: msg_len_t do
  rule "intake"
    desc_count < DESCS & buf_used + len <= BUF_WORDS
  ==>
  var d: desc_t;
  begin
    d := ring(desc_count);
    desc[d].st := D_QUEUED;
    desc[d].len := len;
    desc[d].id := fresh_id();
    desc_count := desc_count + 1;
    buf_used := buf_used + len;
  end;
end;

-- LAUNCH
-- Whether a message is speculative and when its verdict arrives matter only at launch and at
-- the last beat, so both are chosen there: a drop verdict already known resolves the head
-- without a frame, a send verdict already known makes a plain frame, and an open verdict
-- is settled at the last beat.
procedure kill(d: desc_t);
begin
  desc[d].st := D_DEAD;
  undefine desc[d].id;
end;

function head_desc(): desc_t;
begin
  return ring(desc_launched);
end;

function head_fits(): boolean;
begin
  return dist(snd_una, snd_nxt) + desc[head_desc()].len <= snd_wnd;
end;

rule "launch: drop verdict already known"
  !wire_busy & desc_launched < desc_count
==>
begin
  kill(head_desc());
  desc_launched := desc_launched + 1;
end;

rule "launch: refused by the peer window"
  !wire_busy & desc_launched < desc_count & !head_fits()
==>
begin
  kill(head_desc());
  desc_launched := desc_launched + 1;
end;

ruleset spec: boolean do
  rule "launch"
    !wire_busy & desc_launched < desc_count & head_fits()
    & engine_fresh(seq_add(snd_nxt, desc[head_desc()].len))
  ==>
  begin
    wire_busy := true;
    wire_spec := spec;
    wire_desc := head_desc();
    wire_ack := rcv_nxt;
    desc[wire_desc].st := D_WIRE;
    desc_launched := desc_launched + 1;
  end;
end;

-- LAST BEAT
ruleset commit: boolean do
  rule "last beat"
    wire_busy & (commit | wire_spec)
  ==>
  begin
    if commit then
      desc[wire_desc].st := D_SENT;
      desc[wire_desc].seq := snd_nxt;
      send_e2v(snd_nxt, desc[wire_desc].len, desc[wire_desc].id, wire_ack);
      assert expect_count < DESCS "more committed messages outstanding than descriptors";
      expect[expect_count].id := desc[wire_desc].id;
      expect[expect_count].len := desc[wire_desc].len;
      expect_count := expect_count + 1;
      snd_nxt := seq_add(snd_nxt, desc[wire_desc].len);
      if wire_ack = rcv_nxt then
        ack_owed := false;
      end;
    else
      -- drop verdict, late verdict or wrong tag: bad FCS, the venue never sees the frame
      kill(wire_desc);
    end;
    wire_busy := false;
    undefine wire_spec;
    undefine wire_desc;
    undefine wire_ack;
  end;
end;

-- CONTROL FRAMES
rule "pure ACK"
  !wire_busy & ack_owed
==>
begin
  send_e2v(snd_nxt, 0, 0, rcv_nxt);
  ack_owed := false;
end;

-- The walk and the fast retransmission are taken whole here: the pipeline model covers their
-- cycles against commits, ACKs and the reclaimer.
rule "timer expiry: retransmission walk"
  !wire_busy & snd_una != snd_nxt
==>
begin
  for k: desc_t do
    if k < desc_launched then
      if unacked(ring(k)) then
        resend(ring(k));
      end;
    end;
  end;
end;

rule "timer expiry: window probe"
  !wire_busy & snd_una = snd_nxt & snd_wnd = 0
==>
begin
  send_e2v(seq_add(snd_una, SEQ_MOD - 1), 0, 0, rcv_nxt);
  ack_owed := false;
end;

-- RECLAIM
function head_reclaimable(): boolean;
begin
  if desc_launched = 0 then
    return false;
  end;
  if desc[0].st = D_DEAD then
    return true;
  end;
  return desc[0].st = D_SENT & !unacked(0);
end;

rule "reclaim"
  head_reclaimable()
==>
begin
  buf_used := buf_used - desc[0].len;
  for k: desc_t do
    if k + 1 < DESCS then
      desc[k] := desc[k + 1];
    end;
  end;
  undefine desc[DESCS - 1];
  desc[DESCS - 1].st := D_FREE;
  if wire_busy then
    wire_desc := wire_desc - 1;
  end;
  desc_count := desc_count - 1;
  desc_launched := desc_launched - 1;
end;

-- VENUE
function fresh_vid(): vid_t;
var used: boolean;
begin
  for id: vid_t do
    used := false;
    for k: 0..ENGINE_WIN-1 do
      if !isundefined(v_ids[k]) & v_ids[k] = id then
        used := true;
      end;
    end;
    for i: net_t do
      if i < v2e_count & !isundefined(v2e[i].id) & v2e[i].id = id then
        used := true;
      end;
    end;
    if !used then
      return id;
    end;
  end;
  error "no free venue id";
  return 0;
end;

rule "venue sends a report"
  dist(v_una, v_nxt) < ENGINE_WIN & venue_fresh(seq_add(v_nxt, 1))
==>
begin
  v_ids[dist(v_una, v_nxt)] := fresh_vid();
  send_v2e(v_nxt, 1, v_ids[dist(v_una, v_nxt)], v_rcv_nxt);
  v_nxt := seq_add(v_nxt, 1);
end;

rule "venue retransmits"
  v_una != v_nxt
==>
begin
  send_v2e(v_una, 1, v_ids[0], v_rcv_nxt);
end;

rule "venue application reads"
  v_unread > 0
==>
begin
  v_unread := v_unread - 1;
  -- window update only when the window reopens from zero
  if v_unread + 1 = VENUE_BUF then
    send_v2e(v_nxt, 0, 0, v_rcv_nxt);
  end;
end;

-- ROTATION
-- Sequence numbers of each direction are kept relative to their sender's una. Every
-- comparison is modular, so this only merges states that differ by a rotation, and numbers
-- behind una still wrap to the top of the space. Wholly old segments and old ACK numbers are
-- then set to one value below the receiver's edge, which the receiver treats exactly as it
-- treats any old value.
function behind(x: seq_t; edge: seq_t): boolean;
begin
  return dist(x, edge) > 0 & dist(x, edge) < HALF;
end;

function rot(x: seq_t; base: seq_t): seq_t;
begin
  return (x + SEQ_MOD - base) % SEQ_MOD;
end;

procedure normalize();
var e: seq_t;
var v: seq_t;
begin
  e := snd_una;
  v := v_una;

  snd_una := rot(snd_una, e);
  snd_nxt := rot(snd_nxt, e);
  v_rcv_nxt := rot(v_rcv_nxt, e);
  for k: desc_t do
    if !isundefined(desc[k].seq) then
      desc[k].seq := rot(desc[k].seq, e);
    end;
  end;

  v_una := rot(v_una, v);
  v_nxt := rot(v_nxt, v);
  rcv_nxt := rot(rcv_nxt, v);
  if !isundefined(wire_ack) then
    wire_ack := rot(wire_ack, v);
  end;

  for i: net_t do
    if i < e2v_count then
      e2v[i].seq := rot(e2v[i].seq, e);
      e2v[i].ack := rot(e2v[i].ack, v);
      if behind(e2v[i].ack, v_una) then
        e2v[i].ack := SEQ_MOD - 1;
      end;
      if (e2v[i].len > 0 & !behind(v_rcv_nxt, seq_add(e2v[i].seq, e2v[i].len)))
         | (e2v[i].len = 0 & behind(e2v[i].seq, v_rcv_nxt)) then
        e2v[i].seq := seq_add(v_rcv_nxt, SEQ_MOD - 1);
        e2v[i].len := 0;
        undefine e2v[i].data;
      end;
    end;
    if i < v2e_count then
      v2e[i].ack := rot(v2e[i].ack, e);
      if behind(v2e[i].ack, snd_una) then
        v2e[i].ack := SEQ_MOD - 1;
        undefine v2e[i].wnd;
      end;
      if v2e[i].len = 1 then
        v2e[i].seq := rot(v2e[i].seq, v);
        if behind(v2e[i].seq, rcv_nxt) then
          v2e[i].seq := seq_add(rcv_nxt, SEQ_MOD - 1);
          undefine v2e[i].id;
        end;
      end;
    end;
  end;
end;

-- NETWORK
rule "deliver to venue"
  e2v_count > 0
==>
var p: e2v_r;
begin
  p := e2v[0];
  pop_e2v(0);
  venue_receive(p);
  normalize();
end;

rule "deliver to engine"
  v2e_count > 0
==>
var p: v2e_r;
begin
  p := v2e[0];
  pop_v2e(0);
  engine_receive(p);
  normalize();
end;

ruleset i: net_t do
  rule "lose to venue"
    i < e2v_count
  ==>
  begin
    pop_e2v(i);
  end;

  rule "lose to engine"
    i < v2e_count
  ==>
  begin
    pop_v2e(i);
  end;

  rule "duplicate to venue"
    i < e2v_count & e2v_count < E2V_CAP
  ==>
  begin
    e2v[e2v_count] := e2v[i];
    e2v_count := e2v_count + 1;
  end;

  rule "duplicate to engine"
    i < v2e_count & v2e_count < V2E_CAP
  ==>
  begin
    v2e[v2e_count] := v2e[i];
    v2e_count := v2e_count + 1;
  end;

  rule "reorder to venue"
    i + 1 < e2v_count
  ==>
  var p: e2v_r;
  begin
    p := e2v[i];
    e2v[i] := e2v[i + 1];
    e2v[i + 1] := p;
  end;

  rule "reorder to engine"
    i + 1 < v2e_count
  ==>
  var p: v2e_r;
  begin
    p := v2e[i];
    v2e[i] := v2e[i + 1];
    v2e[i + 1] := p;
  end;
end;

-- START
startstate
begin
  undefine desc;
  for d: desc_t do
    desc[d].st := D_FREE;
  end;
  desc_count := 0;
  desc_launched := 0;
  buf_used := 0;
  snd_una := 0;
  snd_nxt := 0;
  snd_wnd := VENUE_BUF;
  dup_acks := 0;
  wire_busy := false;
  undefine wire_spec;
  undefine wire_desc;
  undefine wire_ack;
  rcv_nxt := 0;
  ack_owed := false;
  v_rcv_nxt := 0;
  undefine v_ooo;
  v_unread := 0;
  v_una := 0;
  v_nxt := 0;
  undefine v_ids;
  undefine e2v;
  e2v_count := 0;
  undefine v2e;
  v2e_count := 0;
  undefine expect;
  expect_count := 0;
  expect_off := 0;
end;

-- OWNERSHIP
function ring_words(): 0..DESCS*MAX_LEN;
var words: 0..DESCS*MAX_LEN;
begin
  words := 0;
  for k: desc_t do
    if k < desc_count then
      words := words + desc[ring(k)].len;
    end;
  end;
  return words;
end;

function ring_consistent(): boolean;
begin
  for k: desc_t do
    if k < desc_count then
      if desc[ring(k)].st = D_FREE then
        return false;
      end;
      if (k < desc_launched) = (desc[ring(k)].st = D_QUEUED) then
        return false;
      end;
    elsif desc[ring(k)].st != D_FREE then
      return false;
    end;
  end;
  return true;
end;

-- Sent frames tile the sequence space from the oldest live one up to snd_nxt.
function sequence_consistent(): boolean;
var next: seq_t;
var seen: boolean;
begin
  seen := false;
  for k: desc_t do
    if k < desc_launched then
      if desc[ring(k)].st = D_SENT then
        if seen & desc[ring(k)].seq != next then
          return false;
        end;
        seen := true;
        next := seq_add(desc[ring(k)].seq, desc[ring(k)].len);
      end;
    end;
  end;
  return !seen | next = snd_nxt;
end;

invariant "buffer words held exactly by live descriptors"
  buf_used = ring_words();

invariant "descriptor ring in order, queued ones behind the launch point"
  ring_consistent();

invariant "sent frames tile the sequence space"
  sequence_consistent();

invariant "flight within the venue buffer"
  dist(snd_una, snd_nxt) <= VENUE_BUF;

invariant "at most one frame on the wire"
  wire_busy = (desc_launched > 0 & desc[ring(desc_launched - 1)].st = D_WIRE);

-- PROGRESS
liveness "everything delivered, acknowledged and reclaimed"
  desc_count = 0 & buf_used = 0 & expect_count = 0 & snd_una = snd_nxt
  & v_una = v_nxt & rcv_nxt = v_nxt & e2v_count = 0 & v2e_count = 0;
