-- SIZES
const
  SEQ_MOD: 8;              -- sequence numbers count words here
  HALF: 4;
  MAX_LEN: 2;              -- words per message
  BUF_WORDS: 3;
  DESCS: 2;
  LQ_DEPTH: 1;
  VRD_DEPTH: 1;
  OWED_MAX: 1;
  WND: 3;                  -- peer window, constant
  SEG_GAP: 3;              -- segment events are at least this many cycles apart
  ID_MOD: DESCS + 2;
  GHOST_MOD: 3;            -- speculative message and verdict counts

type
  seq_t: 0..SEQ_MOD-1;
  len_t: 1..MAX_LEN;
  off_t: 0..MAX_LEN-1;
  word_t: 0..BUF_WORDS-1;
  free_words_t: 0..BUF_WORDS;
  desc_t: 0..DESCS-1;
  free_descs_t: 0..DESCS;
  lq_t: 0..LQ_DEPTH-1;
  lq_count_t: 0..LQ_DEPTH;
  id_t: 0..ID_MOD-1;
  ghost_t: 0..GHOST_MOD-1;

  data_r: record
    id: id_t;
    off: off_t;
  end;

  lq_r: record
    accepted: boolean;
    spec: boolean;
    len: len_t;
    desc: desc_t;
    start: word_t;
    complete: boolean;     -- lq_complete, from E + 1
    id: id_t;
    spec_index: ghost_t;   -- which speculative message it is, for the pairing check
  end;

  fate_r: record
    sent: boolean;
    len: len_t;
    seq: seq_t;
  end;

  owner_t: enum { O_FREE, O_INTAKE, O_QUEUED, O_RESOLVED };

  event_t: enum { EV_SEG, EV_COMMIT, EV_EXPIRY };

  stage_r: record
    kind: event_t;
    ack: seq_t;            -- segment ACK number
    snd_una: seq_t;        -- values read in stage 1
    snd_nxt: seq_t;
  end;

  frame_kind_t: enum { F_MSG, F_RTX };

var
  phase: boolean;          -- true in write cycles of the send buffer

  -- SEND BUFFER AND DESCRIPTORS
  buf: array [word_t] of data_r;
  fate: array [desc_t] of fate_r;
  owner: array [desc_t] of owner_t;
  desc_words: array [desc_t] of free_words_t;

  -- TXIN
  in_active: boolean;
  in_accepted: boolean;
  in_spec: boolean;
  in_len: len_t;
  in_got: 0..MAX_LEN;
  word_wait: boolean;      -- the beats of the next word are still to come
  in_desc: desc_t;
  in_start: word_t;
  in_id: id_t;
  collect_valid: boolean;
  collect_addr: word_t;
  collect_data: data_r;
  buf_tail: word_t;
  desc_tail: desc_t;
  free_words: free_words_t;
  free_descs: free_descs_t;
  lq: array [lq_t] of lq_r;
  lq_count: lq_count_t;
  complete_next: boolean;  -- the newest entry shows complete in the next cycle

  -- VERDICTS
  vrd: array [0..VRD_DEPTH-1] of ghost_t;    -- held verdicts, by the index of their message
  vrd_send: array [0..VRD_DEPTH-1] of boolean;
  vrd_count: 0..VRD_DEPTH;
  owed: array [0..OWED_MAX-1] of ghost_t;    -- messages owed a verdict
  owed_count: 0..OWED_MAX;
  spec_seen: ghost_t;
  vrd_seen: ghost_t;
  vrd_due: -VRD_DEPTH..OWED_MAX;   -- speculative messages taken less verdicts sent, bounded by the source

  -- TXSCHED AND TXFRM
  frm_busy: boolean;
  frm_kind: frame_kind_t;
  frm_left: 0..2*MAX_LEN+2;  -- cycles to the last beat
  frm_len: len_t;
  frm_start: word_t;
  frm_seq: seq_t;
  frm_desc: desc_t;
  frm_id: id_t;
  frm_spec: boolean;
  frm_spec_index: ghost_t;
  frm_read: 0..MAX_LEN;
  frm_data: array [off_t] of data_r;
  frm_fate_send: boolean;    -- registered at T - 1
  snd_nxt: seq_t;
  res_ptr: desc_t;           -- frm_res_count: the next descriptor to resolve

  -- CTL
  snd_una: seq_t;
  timer_armed: boolean;
  seg_gap: 0..SEG_GAP-1;
  commit_pending: boolean;
  expiry_pending: boolean;
  issued_last: boolean;      -- an event of the session was issued in the previous cycle
  st1_valid: boolean;
  st1: stage_r;
  st2_valid: boolean;
  st2: stage_r;

  -- RECLAIMER
  rcl_head: desc_t;
  rcl_buf_head: word_t;
  rcl_live: free_descs_t;    -- descriptors from the head to the tail
  rcl_ready: free_descs_t;   -- resolved descriptors from the head, frm_res_count less the head
  rcl_rd_valid: boolean;     -- fate read issued last cycle
  rcl_rd: fate_r;
  free_pulse: boolean;
  free_pulse_words: free_words_t;

  -- RETRANSMISSION WALK
  walk_req: boolean;
  walk_req_end: seq_t;
  walking: boolean;
  walk_end: seq_t;
  walk_off: free_descs_t;    -- from the reclaimer head
  walk_start: word_t;
  walk_rd_valid: boolean;
  walk_rd: fate_r;

  -- VENUE
  v_rcv: seq_t;
  v_acked: seq_t;          -- the venue's last ACK number
  expect: array [desc_t] of data_r;   -- committed messages not yet in order at the venue (id, len - 1)
  expect_count: free_descs_t;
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

function rot(x: seq_t; base: seq_t): seq_t;
begin
  return (x + SEQ_MOD - base) % SEQ_MOD;
end;

function word_add(a: word_t; n: 0..2*BUF_WORDS): word_t;
begin
  return (a + n) % BUF_WORDS;
end;

function desc_add(a: desc_t; n: 0..2*DESCS): desc_t;
begin
  return (a + n) % DESCS;
end;

-- acknowledged up to snd_una
function acked(seq: seq_t; len: len_t; una: seq_t): boolean;
begin
  return dist(seq_add(seq, len), una) < HALF;
end;

-- IDS
-- A new message takes the lowest id found nowhere in the model.
function id_used(id: id_t): boolean;
begin
  for w: word_t do
    if !isundefined(buf[w].id) & buf[w].id = id then
      return true;
    end;
  end;
  for k: lq_t do
    if k < lq_count & !isundefined(lq[k].id) & lq[k].id = id then
      return true;
    end;
  end;
  if in_active & !isundefined(in_id) & in_id = id then
    return true;
  end;
  if frm_busy & !isundefined(frm_id) & frm_id = id then
    return true;
  end;
  for j: off_t do
    if frm_busy & !isundefined(frm_data[j].id) & frm_data[j].id = id then
      return true;
    end;
  end;
  if collect_valid & collect_data.id = id then
    return true;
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

-- VENUE
procedure venue_take(d: data_r);
begin
  if expect_count = 0 then
    error "venue took a word that was never committed";
  end;
  if d.id != expect[0].id | d.off != expect_off then
    error "venue took a word out of order, twice or from an aborted frame";
  end;
  if expect_off = expect[0].off then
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

-- A frame reaches the venue whole or not at all. The venue keeps no out-of-order words here.
procedure venue_frame(seq: seq_t; len: len_t);
begin
  for k: off_t do
    if k < len & seq_add(seq, k) = v_rcv then
      if isundefined(frm_data[k].id) then
        error "venue took a word read from free buffer space";
      end;
      venue_take(frm_data[k]);
      v_rcv := seq_add(v_rcv, 1);
    end;
  end;
end;

-- VERDICT PAIRING
procedure owed_push(index: ghost_t);
begin
  assert owed_count < OWED_MAX "owed verdict count overflow";
  owed[owed_count] := index;
  owed_count := owed_count + 1;
end;

-- The n-th verdict must be the one the n-th speculative message takes.
procedure pairing_check(verdict: ghost_t; message: ghost_t);
begin
  if verdict != message then
    error "a verdict was paired with another speculative message";
  end;
end;

-- RESOLUTION
procedure resolve_desc(d: desc_t; sent: boolean; len: len_t; seq: seq_t);
begin
  fate[d].sent := sent;
  fate[d].len := len;
  if sent then
    fate[d].seq := seq;
  else
    undefine fate[d].seq;
  end;
  owner[d] := O_RESOLVED;
  res_ptr := desc_add(res_ptr, 1);
  rcl_ready := rcl_ready + 1;
end;

procedure lq_pop();
begin
  for k: lq_t do
    if k + 1 < lq_count then
      lq[k] := lq[k + 1];
    end;
  end;
  lq_count := lq_count - 1;
  undefine lq[lq_count];
end;

-- ROTATION
-- Sequence numbers are kept relative to snd_una. Every comparison is modular, so this only
-- merges states that differ by a rotation.
procedure normalize();
var e: seq_t;
begin
  e := snd_una;
  snd_una := 0;
  snd_nxt := rot(snd_nxt, e);
  v_rcv := rot(v_rcv, e);
  v_acked := rot(v_acked, e);
  if frm_busy & !isundefined(frm_seq) then
    frm_seq := rot(frm_seq, e);
  end;
  for d: desc_t do
    if !isundefined(fate[d].seq) then
      fate[d].seq := rot(fate[d].seq, e);
    end;
  end;
  if st1_valid then
    st1.snd_una := rot(st1.snd_una, e);
    st1.snd_nxt := rot(st1.snd_nxt, e);
    if !isundefined(st1.ack) then
      st1.ack := rot(st1.ack, e);
    end;
  end;
  if st2_valid then
    st2.snd_una := rot(st2.snd_una, e);
    st2.snd_nxt := rot(st2.snd_nxt, e);
    if !isundefined(st2.ack) then
      st2.ack := rot(st2.ack, e);
    end;
  end;
  if walking then
    walk_end := rot(walk_end, e);
  end;
  if rcl_rd_valid & !isundefined(rcl_rd.seq) then
    rcl_rd.seq := rot(rcl_rd.seq, e);
  end;
  if walk_rd_valid & !isundefined(walk_rd.seq) then
    walk_rd.seq := rot(walk_rd.seq, e);
  end;
  if walk_req then
    walk_req_end := rot(walk_req_end, e);
  end;
end;

-- The pairing indices only matter relative to the next verdict to arrive.
function grot(x: ghost_t; base: ghost_t): ghost_t;
begin
  return (x + GHOST_MOD - base) % GHOST_MOD;
end;

procedure normalize_ghost();
var g: ghost_t;
begin
  g := vrd_seen;
  vrd_seen := 0;
  spec_seen := grot(spec_seen, g);
  for k: 0..VRD_DEPTH-1 do
    if k < vrd_count then
      vrd[k] := grot(vrd[k], g);
    end;
  end;
  for k: 0..OWED_MAX-1 do
    if k < owed_count then
      owed[k] := grot(owed[k], g);
    end;
  end;
  for k: lq_t do
    if k < lq_count & !isundefined(lq[k].spec_index) then
      lq[k].spec_index := grot(lq[k].spec_index, g);
    end;
  end;
  if frm_busy & !isundefined(frm_spec_index) then
    frm_spec_index := grot(frm_spec_index, g);
  end;
end;

-- Buffer words and descriptors are numbered from the reclaimer's heads. Ring arithmetic is
-- modular, so the wrap of every pointer is still exercised.
function wrot(x: word_t; base: word_t): word_t;
begin
  return (x + BUF_WORDS - base) % BUF_WORDS;
end;

function drot(x: desc_t; base: desc_t): desc_t;
begin
  return (x + DESCS - base) % DESCS;
end;

procedure normalize_rings();
var wb: word_t;
var db: desc_t;
var b: array [word_t] of data_r;
var f: array [desc_t] of fate_r;
var o: array [desc_t] of owner_t;
var n: array [desc_t] of free_words_t;
begin
  wb := rcl_buf_head;
  db := rcl_head;
  if wb != 0 then
    b := buf;
    for w: word_t do
      buf[w] := b[word_add(w, wb)];
    end;
    buf_tail := wrot(buf_tail, wb);
    if collect_valid then
      collect_addr := wrot(collect_addr, wb);
    end;
    if in_active & !isundefined(in_start) then
      in_start := wrot(in_start, wb);
    end;
    for k: lq_t do
      if k < lq_count & !isundefined(lq[k].start) then
        lq[k].start := wrot(lq[k].start, wb);
      end;
    end;
    if frm_busy then
      frm_start := wrot(frm_start, wb);
    end;
    if walking & !isundefined(walk_start) then
      walk_start := wrot(walk_start, wb);
    end;
    rcl_buf_head := 0;
  end;
  if db != 0 then
    f := fate;
    o := owner;
    n := desc_words;
    for d: desc_t do
      fate[d] := f[desc_add(d, db)];
      owner[d] := o[desc_add(d, db)];
      if isundefined(n[desc_add(d, db)]) then
        undefine desc_words[d];
      else
        desc_words[d] := n[desc_add(d, db)];
      end;
    end;
    desc_tail := drot(desc_tail, db);
    res_ptr := drot(res_ptr, db);
    if in_active & !isundefined(in_desc) then
      in_desc := drot(in_desc, db);
    end;
    for k: lq_t do
      if k < lq_count & !isundefined(lq[k].desc) then
        lq[k].desc := drot(lq[k].desc, db);
      end;
    end;
    if frm_busy & !isundefined(frm_desc) then
      frm_desc := drot(frm_desc, db);
    end;
    rcl_head := 0;
  end;
end;

-- RESOLVED DESCRIPTORS
-- The reclaimer and the walk read fates only of descriptors from the head up to
-- frm_res_count. The count has one bit more than a descriptor index, so a ring whose every
-- descriptor is resolved is not taken for an empty one.
function resolved_ahead(): free_descs_t;
begin
  return rcl_ready;
end;

-- APPLICATION ACTIONS
const
  A_IDLE: 0;
  A_NEXT: 1;        -- next word, the last one with the stated length
  A_NEXT_BAD: 2;    -- last word, actual length differs
  A_FIRST: 3;       -- 3 to 6: first word, length and speculative flag below
  A_FIRST_BAD: 7;   -- 7 and 8: a one-word message whose length is wrong
  A_LAST: 8;

function app_len(a: 0..A_LAST): len_t;
begin
  if a >= A_FIRST_BAD then
    return 1;
  end;
  return (a - A_FIRST) / 2 + 1;
end;

function app_spec(a: 0..A_LAST): boolean;
begin
  if a >= A_FIRST_BAD then
    return a = A_FIRST_BAD + 1;
  end;
  return (a - A_FIRST) % 2 = 1;
end;

function head_waits_for_launch(): boolean;
begin
  return !frm_busy & lq_count > 0 & lq[0].complete & lq[0].accepted & lq[0].spec;
end;

-- ONE CLOCK CYCLE
ruleset app: 0..A_LAST; vin: 0..2; seg: boolean; expire: boolean; due: boolean; lose: boolean do
rule "cycle"
  -- message port, tready low while the launch queue is full
  (app = A_IDLE
   | ((app = A_NEXT | app = A_NEXT_BAD) & in_active & !word_wait
      & (app = A_NEXT | in_got + 1 = in_len))
   | (app >= A_FIRST & !in_active & !word_wait & lq_count < LQ_DEPTH
      & (!app_spec(app) | vrd_due < OWED_MAX)))
  -- verdict port, tready low while the FIFO is full
  & (vin = 0 | (vrd_count < VRD_DEPTH & vrd_due > -VRD_DEPTH))
  & (!seg | (seg_gap = 0 & v_rcv != v_acked))
  & (!expire | (timer_armed & !expiry_pending & !walk_req & !walking))
  & (due = head_waits_for_launch())   -- a speculative head launches once complete
  & (!lose | (frm_busy & frm_left = 0 & (frm_kind = F_RTX | !frm_spec | frm_fate_send)))
==>
var una0: seq_t;
var nxt0: seq_t;
var res0: desc_t;
var ready0: free_descs_t;
var vcount0: 0..VRD_DEPTH;
var owed0: 0..OWED_MAX;
var busy0: boolean;
var take: boolean;
var take_index: ghost_t;
var commit: boolean;
var port_used: boolean;
var sched_done: boolean;
var new_una: seq_t;
var st2_wrote: boolean;
var next_st1_valid: boolean;
var next_st1: stage_r;
var pulse_next: boolean;
var pulse_words: free_words_t;
var d: desc_t;
var len: len_t;
var vin_index: ghost_t;
var vin_taken: boolean;
var v_rcv0: seq_t;
begin
  v_rcv0 := v_rcv;
  vin_taken := false;
  una0 := snd_una;
  nxt0 := snd_nxt;
  res0 := res_ptr;
  ready0 := rcl_ready;
  vcount0 := vrd_count;
  owed0 := owed_count;
  busy0 := frm_busy;
  take := false;
  undefine take_index;
  port_used := false;
  sched_done := false;
  pulse_next := false;
  undefine pulse_words;

  -- FRAMER
  if busy0 then
    if !phase & frm_read < frm_len then
      frm_data[frm_read] := buf[word_add(frm_start, frm_read)];
      if frm_kind = F_MSG then
        if isundefined(buf[word_add(frm_start, frm_read)].id)
           | buf[word_add(frm_start, frm_read)].id != frm_id
           | buf[word_add(frm_start, frm_read)].off != frm_read then
          error "the framer read a word its message had not written or does not own";
        end;
      end;
      frm_read := frm_read + 1;
    end;

    if frm_left = 1 & frm_kind = F_MSG & frm_spec then
      frm_fate_send := vcount0 > 0 & vrd_send[0];
    end;

    if frm_left = 0 then
      assert frm_read = frm_len "the framer reached the last beat short of words";
      if frm_kind = F_MSG then
        commit := !frm_spec | frm_fate_send;
        assert frm_seq = nxt0 "frame sequence number is not snd_nxt at its commit";
        resolve_desc(frm_desc, commit, frm_len, nxt0);
        if commit then
          snd_nxt := seq_add(nxt0, frm_len);
          assert expect_count < DESCS "more committed messages outstanding than descriptors";
          expect[expect_count].id := frm_id;
          expect[expect_count].off := frm_len - 1;
          expect_count := expect_count + 1;
          if commit_pending then
            error "a commit event found the previous one still waiting";
          end;
          commit_pending := true;
          if !lose then
            venue_frame(frm_seq, frm_len);
          end;
        end;
        if frm_spec then
          take := true;
          take_index := frm_spec_index;
        end;
      else
        if !lose then
          venue_frame(frm_seq, frm_len);
        end;
      end;
      frm_busy := false;
      undefine frm_kind;
      undefine frm_left;
      undefine frm_len;
      undefine frm_start;
      undefine frm_seq;
      undefine frm_desc;
      undefine frm_id;
      undefine frm_spec;
      undefine frm_spec_index;
      undefine frm_read;
      undefine frm_data;
      undefine frm_fate_send;
    else
      frm_left := frm_left - 1;
    end;
  end;

  -- SCHEDULER: head of the launch queue first
  if !busy0 & lq_count > 0 & lq[0].complete then
    if !lq[0].accepted then
      if lq[0].spec then
        take := true;
        take_index := lq[0].spec_index;
      end;
      lq_pop();
      sched_done := true;
    elsif !lq[0].spec | due then
      if dist(una0, nxt0) + lq[0].len > WND then
        resolve_desc(lq[0].desc, false, lq[0].len, 0);
        if lq[0].spec then
          take := true;
          take_index := lq[0].spec_index;
        end;
      else
        frm_busy := true;
        frm_kind := F_MSG;
        frm_left := 2 * lq[0].len + 2;
        frm_len := lq[0].len;
        frm_start := lq[0].start;
        frm_seq := nxt0;
        frm_desc := lq[0].desc;
        frm_id := lq[0].id;
        frm_spec := lq[0].spec;
        frm_read := 0;
        owner[lq[0].desc] := O_QUEUED;
        if lq[0].spec then
          frm_spec_index := lq[0].spec_index;
        end;
      end;
      lq_pop();
      sched_done := true;
    end;
  end;

  -- SCHEDULER: retransmission walk
  if !busy0 & !sched_done & walking & walk_rd_valid then
    d := desc_add(rcl_head, walk_off);
    if walk_rd.sent & !acked(walk_rd.seq, walk_rd.len, una0)
       & dist(walk_rd.seq, walk_end) > 0 & dist(walk_rd.seq, walk_end) < HALF then
      if owner[d] = O_FREE then
        error "the walk resent a reclaimed segment";
      end;
      frm_busy := true;
      frm_kind := F_RTX;
      frm_left := 2 * walk_rd.len + 2;
      frm_len := walk_rd.len;
      frm_start := walk_start;
      frm_seq := walk_rd.seq;
      frm_read := 0;
    end;
    walk_off := walk_off + 1;
    walk_start := word_add(walk_start, walk_rd.len);
    walk_rd_valid := false;
    undefine walk_rd;
  end;

  -- VERDICT FIFO AND OWED COUNT
  -- A verdict that arrives in the cycle a take finds the FIFO empty is the one owed: it is
  -- discarded against that take, and the owed count does not change.
  if take & vcount0 = 0 & owed0 = 0 & vin != 0 then
    vin_index := vrd_seen;
    vrd_seen := (vrd_seen + 1) % GHOST_MOD;
    vrd_due := vrd_due - 1;
    pairing_check(vin_index, take_index);
    take := false;
    vin_taken := true;
  end;
  if take then
    if vcount0 > 0 then
      pairing_check(vrd[0], take_index);
      for k: 0..VRD_DEPTH-1 do
        if k + 1 < vrd_count then
          vrd[k] := vrd[k + 1];
          vrd_send[k] := vrd_send[k + 1];
        end;
      end;
      vrd_count := vrd_count - 1;
      undefine vrd[vrd_count];
      undefine vrd_send[vrd_count];
    else
      owed_push(take_index);
    end;
  end;
  if vin != 0 & !vin_taken then
    vin_index := vrd_seen;
    vrd_seen := (vrd_seen + 1) % GHOST_MOD;
    vrd_due := vrd_due - 1;
    if owed0 > 0 then
      pairing_check(vin_index, owed[0]);
      for k: 0..OWED_MAX-1 do
        if k + 1 < owed_count then
          owed[k] := owed[k + 1];
        end;
      end;
      owed_count := owed_count - 1;
      undefine owed[owed_count];
    else
      assert vrd_count < VRD_DEPTH "verdict FIFO overflow";
      vrd[vrd_count] := vin_index;
      vrd_send[vrd_count] := vin = 1;
      vrd_count := vrd_count + 1;
    end;
  end;

  -- RETRANSMISSION WALK: start and fate reads
  if walk_req & !walking then
    walking := true;
    walk_end := walk_req_end;
    walk_off := 0;
    walk_start := rcl_buf_head;
    walk_req := false;
    undefine walk_req_end;
  end;
  if walking & !walk_rd_valid then
    if walk_off < ready0 then
      walk_rd := fate[desc_add(rcl_head, walk_off)];
      walk_rd_valid := true;
      port_used := true;
    elsif !frm_busy | frm_kind = F_MSG then
      walking := false;
      undefine walk_end;
      undefine walk_off;
      undefine walk_start;
    end;
  end;

  -- RECLAIMER
  if rcl_rd_valid then
    if !rcl_rd.sent | acked(rcl_rd.seq, rcl_rd.len, una0) then
      len := rcl_rd.len;
      for j: off_t do
        if j < len then
          undefine buf[word_add(rcl_buf_head, j)];
        end;
      end;
      owner[rcl_head] := O_FREE;
      undefine fate[rcl_head];
      undefine desc_words[rcl_head];
      rcl_head := desc_add(rcl_head, 1);
      rcl_buf_head := word_add(rcl_buf_head, len);
      rcl_live := rcl_live - 1;
      rcl_ready := rcl_ready - 1;
      pulse_next := true;
      pulse_words := len;
      if walking then
        if walk_off > 0 then
          walk_off := walk_off - 1;
        else
          walk_start := rcl_buf_head;
          walk_rd_valid := false;
          undefine walk_rd;
        end;
      end;
    end;
    rcl_rd_valid := false;
    undefine rcl_rd;
  elsif !port_used & ready0 > 0 then
    rcl_rd := fate[rcl_head];
    rcl_rd_valid := true;
  end;

  -- SESSION CONTROL: stage 2 computes and writes
  new_una := una0;
  st2_wrote := false;
  if st2_valid then
    switch st2.kind
    case EV_SEG:
      if dist(st2.snd_una, st2.ack) > 0 & dist(st2.snd_una, st2.ack) <= dist(st2.snd_una, st2.snd_nxt) then
        new_una := st2.ack;
        st2_wrote := true;
        timer_armed := st2.ack != st2.snd_nxt;
      elsif st2.ack != st2.snd_una then
        error "an ACK beyond snd_nxt reached session control";
      end;
    case EV_COMMIT:
      timer_armed := true;
    case EV_EXPIRY:
      assert !walk_req "a walk request found the previous one waiting";
      walk_req := true;
      walk_req_end := st2.snd_nxt;
    end;
  end;

  -- SESSION CONTROL: issue into stage 1, reading with the forward from stage 2
  next_st1_valid := false;
  undefine next_st1;
  -- Segment events issue in the cycle they arrive and read through the forward; the other
  -- sources keep two cycles between events of the session.
  if seg | commit_pending | expiry_pending then
    if issued_last & !seg then
      -- commits and expiries wait in their holding registers
    else
      next_st1_valid := true;
      if seg then
        -- the venue cannot acknowledge a frame whose last beat is in this cycle
        next_st1.kind := EV_SEG;
        next_st1.ack := v_rcv0;
        v_acked := v_rcv0;
      elsif commit_pending then
        next_st1.kind := EV_COMMIT;
        commit_pending := false;
      else
        next_st1.kind := EV_EXPIRY;
        expiry_pending := false;
      end;
      next_st1.snd_una := new_una;
      next_st1.snd_nxt := nxt0;
    end;
  end;
  if expire then
    expiry_pending := true;
  end;
  st2_valid := st1_valid;
  st2 := st1;
  st1_valid := next_st1_valid;
  st1 := next_st1;
  issued_last := next_st1_valid;
  snd_una := new_una;

  if seg then
    seg_gap := SEG_GAP - 1;
  elsif seg_gap > 0 then
    seg_gap := seg_gap - 1;
  end;

  -- INTAKE
  if phase & collect_valid then
    buf[collect_addr] := collect_data;
    collect_valid := false;
    undefine collect_addr;
    undefine collect_data;
  end;

  if complete_next then
    lq[lq_count - 1].complete := true;
    complete_next := false;
  end;

  if app >= A_FIRST then
    in_active := true;
    in_len := app_len(app);
    in_spec := app_spec(app);
    in_got := 0;
    in_id := fresh_id();
    lq[lq_count].spec := in_spec;
    lq[lq_count].len := in_len;
    lq[lq_count].id := in_id;
    if in_spec then
      lq[lq_count].spec_index := spec_seen;
      spec_seen := (spec_seen + 1) % GHOST_MOD;
      vrd_due := vrd_due + 1;
    end;
    if free_words >= in_len & free_descs > 0 then
      in_accepted := true;
      in_desc := desc_tail;
      in_start := buf_tail;
      owner[desc_tail] := O_INTAKE;
      desc_words[desc_tail] := in_len;
      desc_tail := desc_add(desc_tail, 1);
      buf_tail := word_add(buf_tail, in_len);
      free_words := free_words - in_len;
      free_descs := free_descs - 1;
      rcl_live := rcl_live + 1;
      lq[lq_count].accepted := true;
      lq[lq_count].desc := in_desc;
      lq[lq_count].start := in_start;
      lq[lq_count].complete := false;
    else
      -- refused for space: known at once, stores nothing
      in_accepted := false;
      lq[lq_count].accepted := false;
      lq[lq_count].complete := true;
    end;
    lq_count := lq_count + 1;
  end;

  if app != A_IDLE then
    if in_accepted then
      assert !collect_valid "collect register overrun";
      collect_valid := true;
      collect_addr := word_add(in_start, in_got);
      collect_data.id := in_id;
      collect_data.off := in_got;
    end;
    in_got := in_got + 1;
    word_wait := true;
    if in_got = in_len then
      if in_accepted & (app = A_NEXT_BAD | app >= A_FIRST_BAD) then
        -- refused at the last beat: the tail rolls back and the space is free next cycle
        collect_valid := false;
        undefine collect_addr;
        undefine collect_data;
        for j: off_t do
          if j < in_len then
            undefine buf[word_add(in_start, j)];
          end;
        end;
        owner[in_desc] := O_FREE;
        undefine desc_words[in_desc];
        desc_tail := in_desc;
        buf_tail := in_start;
        free_words := free_words + in_len;
        free_descs := free_descs + 1;
        rcl_live := rcl_live - 1;
        for k: lq_t do
          if k < lq_count & !isundefined(lq[k].id) & lq[k].id = in_id then
            lq[k].accepted := false;
            undefine lq[k].desc;
            undefine lq[k].start;
            lq[k].complete := true;
          end;
        end;
      elsif in_accepted then
        complete_next := true;
      end;
      in_active := false;
      undefine in_accepted;
      undefine in_spec;
      undefine in_len;
      undefine in_got;
      undefine in_desc;
      undefine in_start;
      undefine in_id;
    end;
  else
    word_wait := false;
  end;

  -- free pulse from the reclaimer, counted from the next cycle
  if free_pulse then
    free_words := free_words + free_pulse_words;
    free_descs := free_descs + 1;
  end;
  free_pulse := pulse_next;
  if pulse_next then
    free_pulse_words := pulse_words;
  else
    undefine free_pulse_words;
  end;

  phase := !phase;
  if snd_una != 0 then
    normalize();
  end;
  normalize_ghost();
  normalize_rings();
end;
end;

-- START
startstate
begin
  phase := true;
  undefine buf;
  undefine fate;
  for d: desc_t do
    owner[d] := O_FREE;
  end;
  undefine desc_words;
  in_active := false;
  undefine in_accepted;
  undefine in_spec;
  undefine in_len;
  undefine in_got;
  word_wait := false;
  undefine in_desc;
  undefine in_start;
  undefine in_id;
  collect_valid := false;
  undefine collect_addr;
  undefine collect_data;
  buf_tail := 0;
  desc_tail := 0;
  free_words := BUF_WORDS;
  free_descs := DESCS;
  undefine lq;
  lq_count := 0;
  complete_next := false;
  undefine vrd;
  undefine vrd_send;
  vrd_count := 0;
  undefine owed;
  owed_count := 0;
  spec_seen := 0;
  vrd_seen := 0;
  vrd_due := 0;
  frm_busy := false;
  undefine frm_kind;
  undefine frm_left;
  undefine frm_len;
  undefine frm_start;
  undefine frm_seq;
  undefine frm_desc;
  undefine frm_id;
  undefine frm_spec;
  undefine frm_spec_index;
  undefine frm_read;
  undefine frm_data;
  undefine frm_fate_send;
  snd_nxt := 0;
  res_ptr := 0;
  snd_una := 0;
  timer_armed := false;
  seg_gap := 0;
  commit_pending := false;
  expiry_pending := false;
  issued_last := false;
  st1_valid := false;
  undefine st1;
  st2_valid := false;
  undefine st2;
  rcl_head := 0;
  rcl_buf_head := 0;
  rcl_live := 0;
  rcl_ready := 0;
  rcl_rd_valid := false;
  undefine rcl_rd;
  free_pulse := false;
  undefine free_pulse_words;
  walk_req := false;
  undefine walk_req_end;
  walking := false;
  undefine walk_end;
  undefine walk_off;
  undefine walk_start;
  walk_rd_valid := false;
  undefine walk_rd;
  v_rcv := 0;
  v_acked := 0;
  undefine expect;
  expect_count := 0;
  expect_off := 0;
end;

-- OWNERSHIP
-- Every descriptor and every buffer word is free, in intake, queued or resolved, and the
-- free counts with a pending free pulse account for exactly the free ones.
function owned_words(): 0..DESCS*MAX_LEN;
var words: 0..DESCS*MAX_LEN;
begin
  words := 0;
  for d: desc_t do
    if owner[d] != O_FREE then
      words := words + desc_words[d];
    end;
  end;
  return words;
end;

function owned_descs(): free_descs_t;
var n: free_descs_t;
begin
  n := 0;
  for d: desc_t do
    if owner[d] != O_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function pulse_words_now(): free_words_t;
begin
  if free_pulse then
    return free_pulse_words;
  end;
  return 0;
end;

invariant "every buffer word is free or held by exactly one live descriptor"
  free_words + pulse_words_now() + owned_words() = BUF_WORDS;

invariant "every descriptor is free or held exactly once"
  free_descs + (free_pulse ? 1 : 0) + owned_descs() = DESCS & rcl_live = owned_descs();

invariant "resolved descriptors run from the reclaimer head to frm_res_count"
  desc_add(rcl_head, rcl_ready) = res_ptr & rcl_ready <= rcl_live;

invariant "live descriptors run from the reclaimer head to the tail"
  desc_add(rcl_head, rcl_live) = desc_tail
  & word_add(rcl_buf_head, owned_words()) = buf_tail;
