Order-entry engine microarchitecture
====================================

The engine is a set of one-clock pipelines sized for back-to-back minimum frames in both
directions. ``sptr_oe`` is the top. It holds the two-stage reset synchronizer
(``sptr_rst_sync``), the merge of the parity reports with the session resets they cause and
the count of the host FIFOs' events, and wires the units below. The send buffer and the
receive buffer are modules of their own, placed between their writer and their reader. The
descriptor fate RAM sits inside the framer. Every RAM is behind the project's wrappers
(``sptr_ram_sp``, ``sptr_ram_2p``), whose read data is registered.

::

   s_app ─► txin ─► sbuf ─────────────────────────────► txfrm ─► m_mac
   s_vrd ─►  │ launch queue, verdict FIFO ─► txsched ─┘ ▲ │ └─► m_sts
             │       ▲ free        rtx, rcl ─┘ ▲ requests │ │ commits, fate RAM reads
   s_host ─► hosttx ─┼──────────────────────────┼─────────┘ ▼
   s_mac ─► rx ─► rbuf ─► rxdel ─► m_rx         │
             ├─ host beats ─► hostrx ─► m_host  │
             └─ segment events ─► ctl (session state, timers) ◄── commands ── csr ◄─► s_axil
                                   └─ delivery commands to rxdel, events, read-back ─► csr ─► irq

======================== =================== =================================================
module                   instantiated in     job
======================== =================== =================================================
``sptr_oe_txin``         ``sptr_oe``         message intake and checks, payload sum,
                                             pending-word queue, launch queue, verdict FIFO
                                             with the owed count, verdict view behind open
                                             frames, buffer and descriptor free counts, queued
                                             messages per session
``sptr_oe_sbuf``         ``sptr_oe``         send buffer RAM, byte parity, write and read
                                             phases
``sptr_oe_txsched``      ``sptr_oe``         frame choice, launch cycle, wire-time count,
                                             launch checks, no-frame resolutions
``sptr_oe_txsched_room`` ``sptr_oe_txsched`` window, in-flight cap and MSS room per session
``sptr_oe_txfrm``        ``sptr_oe``         two frame slots, beat sequence, fate, IP
                                             identification, host frame stream
``sptr_oe_txfrm_hdr``    ``sptr_oe_txfrm``   IP header sum and TCP sum short of the sequence
                                             and ACK numbers, one instance per slot
``sptr_oe_txfrm_beat``   ``sptr_oe_txfrm``   header bytes of a beat, payload shifted by the
                                             54-byte header
``sptr_oe_txfrm_pay``    ``sptr_oe_txfrm``   send buffer reads into a four-word queue, parity
                                             check
``sptr_oe_txfrm_res``    ``sptr_oe_txfrm``   status FIFO, both copies of the descriptor fate
                                             RAM, ``snd_nxt`` and the FIN flags, resolution
                                             counts, verdict take, events and counter pulses
``sptr_oe_rx``           ``sptr_oe``         frame parser and checks, session match, receive
                                             buffer writes, segment events
``sptr_oe_rx_opt``       ``sptr_oe_rx``      MSS option walker
``sptr_oe_rbuf``         ``sptr_oe``         receive buffer RAM, byte parity, write and read
                                             phases
``sptr_oe_rxdel``        ``sptr_oe``         delivery command FIFO, receive buffer reads,
                                             realignment, ``m_rx``, ring head
``sptr_oe_hostrx``       ``sptr_oe``         receive-side host FIFO, frame lengths, parity,
                                             ``m_host``
``sptr_oe_hosttx``       ``sptr_oe``         transmit-side host FIFO from ``s_host``, frame
                                             lengths, parity, offer and stream of host frames
``sptr_oe_ctl``          ``sptr_oe``         session variables in flops, event pipeline, ACK,
                                             control-frame and retransmission requests,
                                             delivery commands, events
``sptr_oe_ctl_arb``      ``sptr_oe_ctl``     segment stage, commit holding register, event
                                             arbiter
``sptr_oe_ctl_rule``     ``sptr_oe_ctl``     stage-2 rules
``sptr_oe_ctl_tmr``      ``sptr_oe_ctl``     tick prescaler, RTT estimate, RTO, deadlines,
                                             expiry scan
``sptr_oe_ctl_ack``      ``sptr_oe_ctl``     age of the ACK number of the frame on the wire
                                             and of the commit on its way, holds of the ACK
                                             requests
``sptr_oe_ctl_rcl``      ``sptr_oe``         descriptor reclaimer, head and word head per
                                             session
``sptr_oe_rtx``          ``sptr_oe``         retransmission walker, one waiting request per
                                             session, reclaimer hold
``sptr_oe_csr``          ``sptr_oe``         AXI4-Lite registers, session configuration,
                                             commands, event FIFO, parity record
``sptr_oe_csr_cnt``      ``sptr_oe_csr``     counter bank
======================== =================== =================================================

Every unit runs on the synchronized reset. txin and txsched also keep a flop that rises one
cycle after reset ends, so ``s_app_tready`` and ``s_vrd_tready`` are low and txsched decides
nothing in the first cycle after reset.

Cycle timeline
--------------

Times are cycles relative to port events. ``F`` and ``E`` are the cycles of a message's first
and last accepted beats, ``T`` the cycle in which its frame's last beat is first offered on
``m_mac``, and ``t`` the cycle in which a received frame's last beat arrives on ``s_mac``.

======== ========= ======================================================================
cycle    unit      event
======== ========= ======================================================================
F        txin      intake checks, reservation, launch queue push, countdown loaded with
                   ``SPEC_DELAY − 3`` (zero when SPEC_DELAY is 3 or less)
E        txin      length check, the sum closes, a refused message rolls back
E+1      txin      the head shows ``lq_complete``
E+1      txsched   decision for a plain head on an idle engine
E+2      txsched   ``sched_go``
E+4      txfrm     first frame beat offered, two cycles after ``sched_go``
T−1      txfrm     last beat loaded into the output register, fate formed from the
                   verdict FIFO head
T        txfrm     status record, fate RAM write, ``vrd_take``, ``frm_sent``, resolution
                   count, ``frm_fate_valid``
T        txsched   decision for the next message of the same session
T+1      txfrm     ``frm_snd_nxt`` shows the commit
T+3      txfrm     earliest first beat of that next message
t+2      rx        fate of the frame
t+3      rx        segment event and counter pulses
t+4      ctl       the segment issues into stage 1, ``frm_snd_nxt`` is sampled
t+5      ctl       stage 2
t+6      ctl       write register
t+7      ctl       session view shows the segment, ``dlv_*``, events and the drop count
                   pulse
======== ========= ======================================================================

A speculative head without a known send verdict gets its ``sched_go`` at
``F + SPEC_DELAY − 2``, so its first beat is offered at ``F + SPEC_DELAY``. The countdown of a
launch queue entry is first shown at ``F + 1`` and reaches zero at ``F + SPEC_DELAY − 2``, and
no time stamp is stored. A send verdict with the right tag accepted at ``v`` lets
txsched decide in ``v`` itself, which gives a first beat at ``v + 3`` when nothing else holds
the head.

Buffers and RAMs
----------------

================= =============================== ============ ================= =========================
RAM               words × bits                    wrapper      instantiated in   ports
================= =============================== ============ ================= =========================
send buffer       2\ :sup:`SESS_AW+SBUF_AW` × 144 sptr_ram_sp  sptr_oe_sbuf      txin writes, txfrm reads
descriptor fates  2\ :sup:`SESS_AW+DESC_AW` × 60  sptr_ram_2p  sptr_oe_txfrm_res txfrm writes, reclaimer
                  (two copies)                                                   and walker read
receive buffer    2\ :sup:`RBUF_AW` × 144         sptr_ram_sp  sptr_oe_rbuf      rx writes, rxdel reads
delivery commands 2\ :sup:`RBUF_AW−2` ×           sptr_ram_2p  sptr_oe_rxdel     ctl writes, rxdel reads
                  (2 × RBUF_AW + 19)
host words        2\ :sup:`HOST_AW` × 144         sptr_ram_2p  sptr_oe_hostrx,   the FIFO's writer and
                  (one per direction)                          sptr_oe_hosttx    reader
host lengths      2\ :sup:`HOST_AW` × (HOST_AW+5) sptr_ram_2p  sptr_oe_hostrx    written once a frame is
(receive)                                                                        whole, read with its first
                                                                                 word
host lengths      2\ :sup:`HOST_AW` × 12          sptr_ram_2p  sptr_oe_hosttx    written once a frame is
(transmit)                                                                       whole, read ahead of its
                                                                                 words
================= =============================== ============ ================= =========================

The send, receive and host buffer words hold 128 data bits and one parity bit per byte above
them. A fate word and a host length word carry one parity bit each. The command RAM carries
none.

Send buffer
~~~~~~~~~~~

A word holds message bytes ``16k`` to ``16k + 15`` of one message, byte ``i`` in bits
``8i+7:8i``. Each session has a ring of 2\ :sup:`SBUF_AW` words. txin owns the word and
descriptor tails and their free counts, and the reclaimer in ctl owns the heads and returns
space by ``rcl_free``. A reservation, a rollback and a free can meet on one session in one
cycle, and the counts take all three. A message refused at its last beat moves the tails back
to where it started.

The phase is a flop in ``sptr_oe_sbuf``. ``sbuf_wr_phase`` is high in the first cycle after
reset and toggles every cycle. The framer reads only in read phases. txin writes whenever
``sbuf_txin_grant`` is high, which is every write phase and every read phase the framer
leaves unused. A read issued in cycle ``c`` returns in ``c + 2`` with ``sbuf_rd_valid``,
after the RAM's registered output and a registered parity check.

txin collects two beats into a word and pushes it into a pending-word queue of
2\ :sup:`max(LQ_AW, 2)` words, which drains at the grant. We need it because a run of one-beat
messages makes a word every cycle, faster than the write phases alone take them. A head shows
``lq_complete`` only when its last word is at most two writes from the RAM, which puts every
word of it in the RAM by its ``sched_go`` + 2. For a 64-byte message that is from ``E + 1``,
as in the timeline.

Descriptor fates
~~~~~~~~~~~~~~~~

The fate RAM is inside the framer's resolver, and the top instantiates no other. It is kept
twice (``u_fate_rcl`` read by the reclaimer, ``u_fate_rtx`` read by the walker), and both
copies are written in the same cycle from the same data. The entry of descriptor ``d`` of
session ``s`` is at ``{s, d}``.

========= ====== ================================================================
bits      field  meaning
========= ====== ================================================================
31:0      seq    sequence number of the segment's first byte, SENT only
41:32     length message length
42        sent   the message was committed
58:43     sum    ones' complement payload sum, ``sched_sum`` of its go
59        parity even parity over bits 58:0
========= ====== ================================================================

An entry is written once, when the message resolves at its ``T`` or with ``sched_res``.
``sent`` and ``seq`` are set only for SENT, and messages refused at intake (STATE, LENGTH,
SPACE) have no descriptor and write nothing. Each reader gets bits 58:0 and a parity flag
the cycle after its read, the flag formed from the wrapper's registered read data. The
walker takes a retransmission's sequence number, length and sum from the entry, so a
retransmitted frame needs no pass over its payload. Descriptors of a session resolve in
order, and ``frm_res_count`` counts them modulo 2\ :sup:`DESC_AW+1`. The extra lap bit
tells a ring whose descriptors are all resolved and unreclaimed from one with none resolved.

Receive buffer
~~~~~~~~~~~~~~

``sptr_oe_rbuf`` is placed by the top between rx and rxdel. It owns the phase flop
(``rbuf_wr_phase``, high in the first cycle after reset) and the parity. rx writes in write
phases from a two-word write queue, and rxdel reads in the others. Read data and one parity
flag per byte lane come the cycle after ``rbuf_rd_en``.

The ring is shared by all sessions. rx writes every frame from its base word as it arrives.
Words 0 to 2 of each frame (bytes 0 to 47, headers only) keep their place in the ring but are
never written. That leaves three idle write phases per frame, so back-to-back frames of an odd
beat count cannot outrun one write per two cycles. rxdel never reads below ``seg_data``, so
those words are never read either. A kept frame (a segment with payload that passed every
check) moves the base on by ``ceil((14 + IP total length) / 16)`` words. Any other frame leaves
the base alone, and the next frame overwrites it. The last word of a kept frame is written by
``t + 4``.

One word is always kept empty. Room is judged word by word as the frame arrives, against
``rbuf_head`` as it stands then. A segment with payload that finds a word without room is
dropped with NO_ROOM, and so is every payload of 2,048 bytes or more, which ``seg_len`` cannot
carry. A segment without payload is never dropped for room.

Queues in flops
~~~~~~~~~~~~~~~

=================== ============================= ============
queue               entries                       unit
=================== ============================= ============
launch queue        2\ :sup:`LQ_AW`               txin
verdict FIFO        2\ :sup:`VRD_AW`              txin
pending words       2\ :sup:`max(LQ_AW, 2)` words txin
payload words       4 words                       txfrm_pay
status records      4                             txfrm_res
write queue         2 words                       rx
packet queue        4 packets                     rxdel
delivery words      4 words                       rxdel
host words read     4 words                       hostrx, hosttx
host frame lengths  4 frames                      hosttx
events              16                            csr
=================== ============================= ============

Host FIFOs
~~~~~~~~~~

Each direction has a FIFO of 2\ :sup:`HOST_AW` words with a lap bit on its pointers. A frame
is stored from a word boundary, two beats to a word, and takes ``ceil(bytes / 16)`` words. A
second RAM, indexed by the frame's first word, holds its bytes less one and a parity bit. It
is written once the frame is whole, so the reader knows from it how many words follow and what
the last beat's ``tkeep`` is. A word is free again when its last beat leaves the FIFO. The
reader keeps a queue of four words, reads one word per cycle while the queue and the reads in
flight leave room, and moves on to the next whole frame without a gap. Parity is checked on
the beats that leave (the upper half of a frame's last word is not checked when the frame ends
in its lower half). Each failed word is reported with its address, the frame is flagged on its
last beat, and one event pulse follows when that beat is taken.

A length word that fails parity, or whose frame would run past the tail, cannot be followed,
because every later frame is found from it. The FIFO then drops that frame and every whole
frame behind it:

* the reader moves to the tail as it stands in that cycle, and a marker in the word queue frees
  the dropped words once the words ahead of it have left;
* the length word's address is reported with RAM code 4 (bit 23 set on the transmit side) and
  one PARITY event with session 0 follows, after any event of a flagged frame in the same
  cycle;
* the dropped frames are counted nowhere (not in ``CNT_HOST_RX``, ``CNT_HOST_TX``,
  ``DROP_HOST_FULL`` or ``CNT_HOST_TX_DROP``), and frames written after the drop are
  unaffected.

On the transmit side the length word comes back one cycle after its read, and the drop takes
the frames behind the tail in that cycle. These are the frames whose last beat was taken two
cycles or more before. A frame whose last beat was taken in the cycle before the drop is not
behind the tail yet, so it is kept and offered after the frames that were offered already.

hostrx delays rx's beats by two cycles, so that a frame's last beat meets ``rx_host_end``. A
frame is written at the tail as it arrives, word by word while each word fits beside the words
held, and is kept only when ``rx_host_commit`` comes and every word fitted. A frame that did
not fit pulses ``hrx_cnt_full``. The next frame starts at the tail as this decision leaves it,
so a dropped frame is simply overwritten. The reader follows the tail and reads a frame's
length together with its first word. ``m_host`` is a registered output that takes a beat
whenever it is empty or its beat leaves. Back-to-back frames therefore leave at one beat per
cycle while ``m_host_tready`` is high.

hosttx takes a beat of ``s_host`` when it fills the upper half of an open word, or when a word
is free. A frame past 1,514 bytes (beat 189 with more than two bytes, or any later beat) gives
its words back at once, takes the rest of its beats without storing them, and pulses
``htx_cnt_drop`` at its last beat. A whole frame is visible to the readers two cycles after
its last beat is taken.

hosttx reads lengths ahead of the words, one read in flight, so that the next frame is offered
while the one before it streams. A length goes into a queue of four frames for the word reader
and into one of two offer registers: ``host_valid`` with ``host_bytes``, and the frame behind
it. ``host_valid`` falls in the cycle after the HOST go and rises again in the next cycle with
the frame behind it. On an
empty FIFO a frame is offered four cycles after its last beat is taken. The word reader runs
ahead into at most one frame that has not been launched, so the first words of a frame are
queued by its go. ``htx_valid`` is high while a launched frame has a word in the queue, and
because the reader refills a word per cycle, a launched frame has a beat in every cycle from
its first to its last.

hosttx also keeps the starvation count of every frame that waits (see Transmit scheduling).
A frame waits from the cycle after its last beat is taken until its go, and a frame dropped
as too long or in a dropped run never waits. Frames leave in order, so a frame's count is
the number of gos of other classes since it began to wait, and we need no counter per frame.
For each of the last 8 such gos a register holds how many of the frames still waiting had
begun to wait before that go:

* on a go of another class the registers shift by one, and the newest takes the number of
  frames waiting in that cycle;
* on a HOST go every nonzero register loses the frame that left;
* on a dropped run every register is clamped to the frames still offered. The frames waiting
  in that cycle are the offered ones (at most one once the go is counted, and the oldest)
  followed by the dropped ones, so the clamp leaves each register exact. A frame whose last
  beat was taken in the cycle before begins to wait in the drop's cycle and is added after
  the clamp;
* a frame that begins to wait while ``frm_queued`` shows a frame of another class adds one to
  the newest register, because that frame's go is the newest.

The frame at the head is due when the oldest register is nonzero. ``host_due`` and
``host_due_wait`` are registered from the next values of the registers and of ``host_valid``,
so each counts the go of the cycle before.

Transmit scheduling
-------------------

txsched decides in one cycle and registers ``sched_go`` or ``sched_res``. It decides nothing
in a cycle in which either is high, so it gives at most one go or resolution every two
cycles. The choice, in order:

#. a resolution of the head without a frame;
#. a due host, retransmission or control frame, the lowest class first;
#. the head message;
#. a control frame, then a retransmission, then a host frame.

Every frame of a lower class counts the frames of higher classes given their go while it
waits, up to 8, and a frame whose count is 8 is due. A count starts at one when the framer
holds a frame of a higher class that has not offered its first beat as the wait begins
(``frm_queued`` and ``frm_queued_cls``), because that frame leaves after the wait began. Each
count sits with the unit that holds the frame:

* control: txsched keeps a 4-bit count per request bit, five kinds for each session. A request
  waits from the cycle it rises until its go and counts message gos. Its count clears while
  the request is low or masked, so a request that falls and rises again starts afresh.
* retransmission: the walker counts per session and shows ``rtx_due`` with its offer (see
  Retransmission walker).
* host: hosttx counts per frame (see Host FIFOs) and shows ``host_due`` with its offer.

Because txsched decides nothing in the cycle of its go, each due flag it reads already counts
the go of the cycle before, so no ninth frame of a higher class can slip in.

Control requests are scanned lowest session first, and RST, SYN, FIN, ACK and probe within a
session, and the first due request is taken before the first live one. The pick is registered
for one cycle and checked again against the live request. A request is masked from its go
until ctl drops it, so it is never served twice. The due mask of the scan counts the go of its
own cycle, so the candidate registered in the cycle of a go is already the right one for the
decision after it.

A due frame holds back every other go until it can start. Messages handed over back to back
would otherwise keep the wire busy for good, and a long retransmission or host frame would
never leave. This holds too for a due frame too long to queue behind the wire (see the second
rule of Wire time), which waits until ``wire_left`` is 3 or less, and for one that does not
fit the head's guard, which waits for the head. Among due frames the lowest class goes first.
Its frame is not of a higher class for the others, so each of them still sees at most 8
frames of higher classes before it. A speculative head free to leave still goes before any due
frame, because its launch cycle is exact.

A due frame without an offer ready holds the choice only for the short time its offer takes
to show:

* ``host_due_wait``, in the cycle after a HOST go when the frame behind it is due;
* ``rtx_due_wait``, while a due session waits for its turn with no due walk on, or the first
  read of its turn is not yet decided, at most through the 7th cycle after the RTX take or
  MSG or CTL go that armed the hold, which is the 8th cycle after its hand-over;
* the first cycle of a due ``rtx_valid`` or ``host_valid`` offer, before its wire time is
  formed;
* one decision after ctl drops the due control candidate, until the scan registers the next
  due request.

A class with no due frame holds nothing back.

Retransmissions come from the walker as one offer at a time (``rtx_valid`` and its fields),
and host frames from hosttx (``host_valid``, ``host_bytes``). Their wire time is formed from a
registered product, so txsched takes an offer only from its second cycle, and both sources
drop their offer for at least the cycle after its go. ``rtx_take`` is the go of class RTX
itself. That go carries the offer's session, length, descriptor, first word and sum on the
``sched_*`` fields and its sequence number on ``sched_seq``, which is zero for the other
classes.

The head is resolved without a frame with its intake outcome when it was refused, with
DROPPED or PAIRING when its verdict is known and drops or carries another tag, and otherwise,
once it is free to leave and no message frame of its session is open, with CLOSED when
``ctl_send_ok`` is low or the head is stale (``lq_stale``, its session was CLOSED while it
waited), or with WINDOW when it does not fit. Every such resolution waits until no
message frame is open, so that status records and verdict takes stay in message order. A
resolution and a go both need ``frm_sts_room``. The fit uses three room registers per session,
one cycle behind the session variables and clamped to 1,024 bytes: the peer's window and the
in-flight cap (each ``snd_una`` plus the limit less ``frm_snd_nxt``), and the peer MSS. In
cycles ``T`` and ``T + 1`` of a committed frame of the head's session the committed length is
added to the head's length, because the room registers show the new ``snd_nxt`` only from
``T + 2``.

The window and cap rooms are sums modulo 2\ :sup:`32`, and a sum with bit 31 set gives no
room. We split each sum at bit 16 so that no carry runs through the whole word. The low
halves are added with 2\ :sup:`16`, which makes their carry out 0, 1 or 2. The upper half,
``snd_una − frm_snd_nxt − 1`` plus that carry, is formed beside the low add for each of the
three carries, and the carry picks one. This gives the room of the 32-bit sum in every state.

While a session may send, ``frm_snd_nxt − snd_una`` lies between 0 and 65,536, because the
launch checks hold it to the 16-bit window and in-flight cap and the FIN adds one. The
scheduler checker asserts this bound. It holds from the session's open on, because a
SYN-ACK counts only when its ACK number equals ``frm_snd_nxt``. The rooms do not rely on the
bound. In
SYN_SENT before the SYN's ``T``, ``snd_una`` is already the ISS while ``frm_snd_nxt`` still
holds its value from before the open.

Wire time
~~~~~~~~~

A frame of ``B`` bytes takes ``ceil((max(B, 60) + 24) × MAC_RATE / 65536)`` cycles on the wire,
with ``B`` the header of 54 bytes plus the length for a message or retransmission, 60 for a
control frame and ``host_bytes`` for a host frame. The product is registered and the rounding
is done where the time is used. ``wire_left`` counts the cycles until the MAC can take the first
beat of another frame. It is loaded at each go with ``max(wire_left, 2)`` plus the frame's wire
time less one, and counts down. A frame that the framer withdraws before its first beat
(``frm_withdrawn``) never uses the wire. It is always the latest go, so txsched keeps the wire
time of every go and takes it off again in the cycle of the withdrawal, which leaves the count
where it would stand without that go. The count is exact while the MAC keeps to MAC_RATE.

Three rules use it:

* While the head waits for its launch cycle or its payload, another frame gets its go only if
  ``max(wire_left, 3)`` plus its wire time is at most the head's earliest first beat, the
  later of its launch cycle (countdown + 2, for a speculative head without a known send
  verdict) and its payload at one beat per cycle (``lq_remain`` + 3, or 3 once complete). The
  rule is off when the head will have no frame and while the status FIFO has no room.
* A control, retransmission or host frame given its go while the MAC is busy waits in the
  framer's second slot and starts when the wire frees, after messages that arrive meanwhile.
  It may queue only if ``wire_left`` plus its wire time is at most ``SPEC_DELAY + 1``, which is
  the launch cycle of a speculative message whose first beat is accepted in the next cycle.
  Otherwise its go waits until ``wire_left`` is 3 or less.
* A speculative head without a known send verdict gets its go only when ``wire_left`` is 3 or
  less, so that its first beat, three cycles on, finds the MAC free. The other classes wait
  with it. Waiting in the second slot, it could not be stopped by a drop verdict that arrives
  meanwhile.

The other classes also wait in the cycle in which ``txin_first`` is high. That message is
the head already, but its entry shows only in the next cycle.

Verdict view
~~~~~~~~~~~~

The verdict of the head is the FIFO head only while no speculative frame is open. Otherwise it
sits behind the verdicts of the open frames, and txin shows it on ``vrd_in_*``. txin counts
the speculative messages that have left the launch queue and whose verdict has not been taken
(``lq_pop`` of a speculative head adds one, ``vrd_take`` takes one). With none, ``vrd_in_*``
is a verdict accepted into the empty FIFO in this cycle. With one, it is the FIFO entry behind
the head, or a verdict accepted into that place in this cycle. With two, ``vrd_in_valid`` is
low, and a speculative head gets no go. txsched counts a verdict accepted in this cycle as
known, so a drop or wrong tag accepted at ``v`` holds back every go of the head from
``v + 1``.

Framer
------

The framer has two slots, used in go order: the frame on the wire and the next one. A go of
any class takes a slot, and ``ip_id`` advances with every go but a host frame's. At the go
the slot takes the session's fields and the global fields that enter a checksum (local IP,
TTL, DSCP and local MSS), so a register write while a frame is built cannot split a header
from its checksum. ``LOCAL_MAC`` is read as each beat is built. The header sums of a slot
settle three cycles after the go.

The sequence and ACK numbers of a frame come from these sources:

============ =================================== ===============================================
frame        sequence number                     taken
============ =================================== ===============================================
message      ``frm_snd_nxt``                     in the cycle the first beat is offered
ACK, RST     ``frm_snd_nxt``                     in the cycle the first beat is offered
first FIN    ``frm_snd_nxt``                     in the cycle the first beat is offered
FIN again    ``frm_snd_nxt − 1``                 at the go
SYN          ISS                                 at the go
probe        ``ctl_snd_una − 1``                 at the go
RTX          ``sched_seq``                       at the go
============ =================================== ===============================================

The ACK number is ``ctl_rcv_nxt`` in the cycle the first beat is offered (zero on a SYN), and
both numbers are in the TCP sum by beat 6, where the checksum is sent. A value fixed at the
go is formed in the slot's header unit as a base less zero or one, in the two cycles before
the first beat can be offered. A FIN is a first FIN when its session has had no FIN at ``T``
since its last SYN at ``T``. The resolver keeps that flag per session and the go reads it. A
FIN sent again may take ``frm_snd_nxt`` at its go because nothing of its session commits once
the first FIN has, and ctl raises the FIN request again only after the first FIN's
``frm_sent``.

In the cycle the first beat is offered the framer also pulses ``frm_ack_take`` with the session,
for every frame but a host frame, so that ctl knows which owed ACKs the frame can carry.

Message and retransmission frames carry payload. Payload byte 0 is at frame byte 54 (beat 6,
lane 6), and each payload beat joins six carried bytes to two new ones. Payload words are
read from ``sched_go + 2`` on, in go order, only in read phases and only while the four-word
queue has room for the read and every read in flight. The read address is registered in the
write phase before. A word that fails parity in a byte of the segment marks its slot, and
bytes past the segment's end are not checked. A retransmission is built like a message from
``sched_start``, ``sched_len`` and ``sched_sum``, with the flags ACK and PSH.

A frame is sent only in the incarnation it was chosen for: an RST while its session is
CLOSED, every other frame but a host frame while it is not. A slot remembers whether its
session has stood on the other side of that line in any cycle from its go to the load of its
first beat. At the go the flag is formed from ``ctl_closed_next`` (CLOSED as the session flops
will hold it in the next cycle) and from a registered copy of it, which is the session in the
go's own cycle that txsched's choice in the cycle before did not see. In every later cycle
``ctl_closed_next`` can set it, so a write landing in the cycle of the first beat's load
counts, and the flag stops changing once the first beat is loaded.

A frame found so before its first beat is loaded is withdrawn unsent:

* No beat of it is loaded and it takes no ACK number.
* The payload fetch passes a flagged slot at its next read phase without further reads, and
  the reads in flight land within two cycles. The slot is freed once the fetch has passed it,
  at most four cycles after the frame is found at the head.
* A go needs the head started, so no frame is behind a withdrawn one. Every word in the
  payload queue is then its own and the queue is emptied as the slot is freed, and the frame
  gives back its IP identification.
* ``frm_withdrawn`` pulses with the drop, and txsched takes the withdrawn frame's wire time
  off its count, so it delays no later frame.

The cycle after the slot is freed stands for the withdrawn frame's ``T`` in the resolver and
on every unit port. A withdrawal and a last beat are never loaded in one cycle, so the two
``T`` never meet.

A host frame takes a slot but has no header and reads no payload. It streams the ``htx_*``
beats into the output register unchanged. Its first beat waits for ``htx_valid``, and from
then on hosttx has a beat in every cycle in which the output register is free, so
``m_mac_tvalid`` does not fall inside the frame. ``htx_ready`` is high when a beat is loaded.
The beat count of a host frame stays at one, since a frame of 1,514 bytes has 190 beats.

The output register takes a beat whenever it is empty or its beat leaves. While ``csr_tx_en``
is low a frame whose first beat has not been offered waits in its slot, and a frame already
started finishes. In ``T − 1``, as the last beat is loaded, the fate is formed from the
verdict FIFO head as it stands then. The first rule that applies decides:

#. PARITY when a payload word of the message failed parity;
#. SENT for a plain message;
#. LATE when the FIFO is empty;
#. PAIRING when the tag differs;
#. DROPPED for a drop verdict;
#. SENT otherwise.

A retransmission is never speculative, so only the first two rules reach it. ``m_mac_tuser``
is set with the last beat of a message or retransmission frame that does not commit, and of
a host frame in which any beat had ``htx_perr``.

The resolver registers the fate and acts on it in ``T``, or in the cycle of ``sched_res`` for
a message without a frame. A withdrawn message or retransmission takes the fate CLOSED, and
a withdrawn control frame does not reach the resolver.

* A message writes the status record, the fate RAM (messages with a descriptor) and the
  resolution count, takes the verdict of a speculative message, and pulses ``frm_cnt_*`` and,
  for PAIRING and PARITY, ``frm_ev_*``. A message frame also raises ``frm_fate_valid``, with
  ``frm_fate_commit`` for a commit.
* A committed message and every control frame sent pulse ``frm_sent`` with ``frm_sent_end``.
  ``frm_snd_nxt`` takes ``seq + length`` at the end of ``T`` of a commit, ``seq + 1`` at the
  end of ``T`` of a first FIN and ``ISS + 1`` at the end of ``T`` of a SYN.
* A retransmission pulses ``frm_rtx_done``, and with it ``frm_cnt_rtx`` when it was sent
  whole, or ``frm_rtx_perr`` when it read a word that failed parity. It writes no status
  record or fate and leaves ``snd_nxt`` alone.

A withdrawn message therefore resolves as ``sched_res`` resolves a message with CLOSED, with
its record, verdict take, counter pulse, fate and resolution count, and no commit or event.
No other record is written in its ``T``, because the message frame is open until then and
txsched resolves nothing while one is open.

``frm_cnt_host`` pulses in the cycle in which the MAC takes the last beat of a host frame, so
CNT_HOST_TX never counts a frame whose end the MAC has not taken.

Session control
---------------

ctl holds every session's TCP variables in flops and changes them through one
read-modify-write pipeline. The stage-2 rules are the combinational module
``sptr_oe_ctl_rule``, the timer unit ``sptr_oe_ctl_tmr`` keeps the RTT estimate, RTO and
the deadlines, and ``sptr_oe_ctl_ack`` follows the frames that answer owed ACKs. The field
positions are in ``sptr_oe_ctl_rec.vh``.

================= ===== ===============================================================
session field     bits  meaning
================= ===== ===============================================================
state             4     state code
``snd_una``       32
window            16    the peer's window
``rcv_nxt``       32
peer MSS          16
duplicates        2     duplicate ACKs counted towards a fast retransmit
owed ACK          1     with a 16-bit cycle stamp, the deadline
SYN request       1
retries           4     unanswered expiries
timer running     1
timer generation  4     advanced by every timer command of the session
timing            1     an RTT measurement is on
timing start      17    tick stamp of the timed frame's commit
timing end        32    ``frm_sent_end`` of the timed frame
Karn              1     a retransmission of the session was offered on the wire since
                        the measurement began (a flop beside the record)
RTX open          2     retransmissions between their go and ``T`` (beside the record)
close pending     1     close taken, the FIN waits for the launch queue
FIN sent          1     the first FIN since the open has been committed
FIN again         1     the FIN is owed again after an expiry
RST owed          1
probe owed        1
================= ===== ===============================================================

================= ===== ===============================================================
timer unit field  bits  meaning
================= ===== ===============================================================
SRTT              16    whole ticks
RTTVAR            16    whole ticks
seeded            1     a sample has been taken since the open
RTO               16    ticks, doubled by each expiry up to RTO_MAX
deadline          17    tick stamp at which the timer expires
running           1     copy of the session's flag, written with the deadline
generation        4     the session's generation when the deadline was written
================= ===== ===============================================================

Pipeline
~~~~~~~~

Events pass a segment stage, stage 1 (issue and read), stage 2 (rules) and a write register
whose result lands in the session flops at the end of its cycle. Every segment is registered
in the segment stage and always issues in the next cycle. Otherwise a held commit issues, then
a timer expiry, then a parity reset, then a command. An event of a session is not issued while
the session has an event in stage 2, nor in a cycle in which a segment of the session enters
the segment stage. So the event issued just before a segment is never of its session, and
stage 1 reads an event issued two cycles earlier from the write register. Segments are never
held off or reordered, and they arrive at least 7 cycles apart because a segment frame has at
least 7 beats.

A commit is the ``frm_sent`` of a message or control frame, or the ``frm_cnt_rtx`` of a
retransmission that left sent, whose ACK number ``frm_sent_ack`` shows in that cycle too. A
retransmission that read a bad word or was withdrawn has no commit. Commits wait in a one-entry
holding register with ``frm_sent_end``. A commit that comes one cycle before a segment of its
session is processed after that segment, which changes nothing because the frame carried the
older ``rcv_nxt`` and took it before the segment owed anything. Commands wait in csr, and
``cmd_ready`` is the arbiter's grant. A command taken in cycle ``c`` shows from ``c + 3``. A
``sess_rst`` pulse sets a pending flag of its session, and the lowest pending session issues as
a command with the internal code 0. The ACK field of a segment is judged against
``frm_snd_nxt`` as sampled in stage 1 at ``t + 4``.

``sptr_oe_ctl_ack`` follows the age of each frame's ACK number. Frames take their ACK numbers
one at a time, so one flag is set at ``frm_ack_take`` for the frame on the wire and cleared by
any write of its session that owes an ACK (a segment whose rules owe one at once or delayed),
including a write landing in the cycle of the take itself. At the commit the flag moves to a
copy beside the holding register, which is cleared the same way until its commit issues, and a
write landing in the issue cycle counts too, because stage 1 reads it. Stage 2 gets the flag as
``p2_fresh``.

The segment stage forms ``seq + len``, ``seq + 1``, ``seq + len + 1`` and registers the
session's RCV_WND, and stage 1 forms ``seq − RCV_WND``. Stage 2 then compares side by side,
each comparison one 32-bit difference: the ACK against ``snd_una``, ``snd_nxt`` and the end of
the timed frame, the sequence number and the segment's end against ``rcv_nxt``, and
``seq − RCV_WND − rcv_nxt`` for the RST window. None of the timer arithmetic is in stage 2.

Stage 2 rules
~~~~~~~~~~~~~

Segments. Any segment clears the retry count.

* In CLOSED the segment is dropped.
* In SYN_SENT, a segment with SYN and ACK, without RST, whose ACK number is ``snd_una + 1``
  and equals ``snd_nxt`` (``ack_at_nxt``) moves the session to ESTABLISHED with
  ``rcv_nxt = seq + 1`` and ``snd_una`` at the ACK number, takes the window and the MSS (536
  when absent), owes an ACK at once, raises OPENED and stops the timer, or runs it for probes
  when the window is zero. An RST with ACK whose ACK number passes the same two tests moves to
  CLOSED with OPEN_FAILED. Every other segment is dropped, and leaves the SYN request and the
  timer alone. ``frm_snd_nxt`` keeps its value from before the open until the SYN's ``T``, so
  the second test drops an answer that arrives before the SYN has left, for example while
  transmit enable holds it back. The session therefore always opens with ``snd_una`` equal to
  the ``snd_nxt`` that stage 1 read. When the old value happens to be ``ISS + 1`` already, such
  an answer is taken.
* In the other states an RST at ``rcv_nxt`` moves to CLOSED with PEER_RST. Any other RST is
  dropped, and it owes an ACK at once when ``rcv_nxt < seq < rcv_nxt + RCV_WND``.
* A SYN, a segment outside the window, and payload in CLOSE_WAIT, CLOSING, LAST_ACK or
  TIME_WAIT are dropped and owe an ACK at once. A segment with payload must cover
  ``rcv_nxt``, and one without must sit exactly on it. A repeated FIN falls outside the window
  and is ACKed this way.
* A segment without the ACK flag is dropped, and one whose ACK number is beyond ``snd_nxt`` is
  dropped and owes an ACK at once.
* Otherwise an ACK number past ``snd_una`` advances it, takes the window, clears the duplicate
  count and ends the RTT measurement when it covers the timed frame, with a sample unless the
  Karn flag is set or a retransmission of the session is between its go and ``T``. An ACK
  equal to ``snd_una`` takes the window and, without payload and with data in flight, counts a
  duplicate. The third duplicate requests a retransmission of the oldest segment
  (``ctl_rtx_one``) and starts the count again.
* Payload moves ``rcv_nxt`` to the segment's end and owes a delayed ACK. A FIN in
  ESTABLISHED, FIN_WAIT_1 or FIN_WAIT_2 moves ``rcv_nxt`` one further and owes an ACK at once.
* Our FIN is acknowledged by an acceptable ACK equal to ``snd_nxt`` once the FIN has been
  sent, because the FIN is always the last sequence number. ESTABLISHED goes to CLOSE_WAIT on a
  FIN (PEER_FIN), FIN_WAIT_1 to TIME_WAIT on a FIN that acknowledges ours, to CLOSING on a FIN
  alone and to FIN_WAIT_2 on the ACK alone, FIN_WAIT_2 to TIME_WAIT on a FIN, CLOSING to
  TIME_WAIT on the ACK, and LAST_ACK to CLOSED on the ACK (CLOSED).
* Timer: an advancing ACK restarts the timer while anything remains in flight, or while the
  window is zero in ESTABLISHED or CLOSE_WAIT, and stops it otherwise. A zero window with
  nothing in flight starts a stopped timer, and an open window stops the probe timer. A probe
  already owed stays owed until it is sent. The ACK of our FIN clears a FIN owed again.
  Entering TIME_WAIT runs the timer for TIME_WAIT ticks.

Commits.

* A message frame starts a stopped timer and, when no measurement is on or the Karn flag is
  set, starts one with the current tick and ``frm_sent_end`` and clears the flag.
* A SYN clears the SYN request and starts a stopped timer. The first FIN after the open sets
  FIN sent and moves ESTABLISHED to FIN_WAIT_1 or CLOSE_WAIT to LAST_ACK, and every FIN clears
  the close and FIN-again flags and starts a stopped timer. A FIN sent again drops the
  measurement. An RST clears the RST request, a probe the probe request.
* A retransmission changes nothing but the owed ACK.
* Every commit but the SYN, a retransmission's included, clears an owed ACK when the frame
  carried the current ``rcv_nxt`` and took it after the last segment that owed an ACK was
  written (``p2_fresh``). A frame already on the wire when an ACK became owed at once carries
  the same ``rcv_nxt`` but does not answer the segment, so it leaves the ACK owed. A frame that
  ends unsent has no commit and answers nothing.

Commands.

* Open, in CLOSED, clears the session but its timer generation, moves it to SYN_SENT with
  ``snd_una = ISS``, raises the SYN request and loads RTO_INIT. An RST still owed is dropped
  with the rest.
* Close in ESTABLISHED or CLOSE_WAIT sets close pending, which takes ``ctl_data_ok`` low. In
  SYN_SENT it moves to CLOSED with CLOSED. Elsewhere it is ignored.
* Abort and a parity reset, in any state but CLOSED, move to CLOSED with ABORTED or PARITY and
  owe an RST unless the state was SYN_SENT.

Expiries. A timer event counts only when the session's timer runs and its generation equals
the offer's.

* In TIME_WAIT the session moves to CLOSED with CLOSED.
* In SYN_SENT the retry count goes up. At RETRY_MAX (0 acts as 1) the session moves to CLOSED
  with OPEN_FAILED. Otherwise the SYN request is raised again and RTO doubles.
* With data or the FIN in flight, or with a zero window in ESTABLISHED or CLOSE_WAIT, the retry
  count goes up. At RETRY_MAX the session moves to CLOSED with RETRY_RESET and owes an RST.
  Otherwise RTO doubles and the timer restarts. With data in flight ctl requests a walk
  (``ctl_rtx_limit`` is ``frm_snd_nxt`` of stage 1), and with the FIN sent it owes the FIN
  again. With nothing in flight it owes a probe.
* Any other expiry stops the timer.

Every path to CLOSED clears the owed ACK, the SYN, FIN, close and probe requests, the
measurement and the duplicate count, and stops the timer. Only an RST can stay owed in CLOSED,
until its commit or the next open.

Karn's rule is applied to the frames that are actually sent again, not to the expiry or the
third duplicate that asks for them, because a walk can wait thousands of cycles for the wire
and may find everything acknowledged by then. A retransmission that read a bad word and ended
with a bad FCS has no commit, so the ``T`` of every one that was offered (``frm_cnt_rtx`` or
``frm_rtx_perr``) sets the session's Karn flag directly, and the next message commit that
starts a measurement clears it in stage 2. A retransmission withdrawn before its first beat
never left and sets nothing. A retransmission reaching ``T`` in the cycle of that stage 2 left
after the commit, and the flag stays set for it. A commit reaches stage 2 at most 6 cycles
after its ``T``, and the next frame reaches ``T`` 7 cycles after it at the earliest, so a flag
set before stage 2 always belongs to an earlier frame. Two bits per session also count the
retransmissions between their go (``rtx_take`` with ``rtx_sess``) and ``T`` (``frm_rtx_done``,
withdrawn ones included), and an ACK read in stage 1 while one is open gives no sample, because
that frame is already leaving.

Deadlines of owed ACKs are 16-bit cycle stamps compared for equality. A delayed ACK gets a
deadline ``ACK_DELAY`` cycles (2 at least) after its stage 2, and a later segment leaves a
deadline that is already set alone. An ACK owed at once gets a deadline two cycles after stage
2, unless its request is already up. A passed deadline sets a due flag, and ``ctl_req_ack``
rises in the cycle after the deadline, so at ``t + 8`` for an ACK owed at once, unless a hold
keeps it down (see Requests). A new deadline never clears the due flag, because a deadline met
after stage 1 read the flag has already raised the request. The flag is cleared only with the
owed ACK.

Every kept frame gets one delivery command in segment order, with ``dlv_len`` zero when its
bytes are not taken. ``dlv_from`` is ``seg_data`` plus the bytes already below ``rcv_nxt``.

Requests
~~~~~~~~

txsched masks a request from its go until it falls, so every rise of ``ctl_req_ack`` is
served by a new pure ACK. The request is the owed ACK with its deadline passed, unless
``sptr_oe_ctl_ack`` holds it for a frame that answers it. There are two holds:

* A pure ACK of the session, from its go (``sched_go`` of class CTL, kind ACK) until its
  commit lands. It takes its ACK number at its first beat, so it answers every ACK owed before
  that beat, even one owed after a frame ahead of it answered the first. The request falls in
  the cycle after the go, which also clears txsched's mask. If an ACK became owed after the
  take, the commit is stale and leaves the ACK owed, and the request rises as the commit lands,
  by ``T + 8``. A pure ACK withdrawn unsent has no commit, and its hold ends when its session
  shows CLOSED.
* A message, control or retransmission frame of the session whose ACK number is fresh (as
  ``p2_fresh`` above), from its first beat until its commit lands, whether the request was up
  or down at that beat. The frame carries every ACK owed, so a deadline that passes meanwhile
  raises nothing and the commit clears the ACK. A write that owes a newer ACK ends the hold. A
  frame that reaches ``T`` unsent ends it at ``T``, and the request then rises in the next
  cycle if the deadline has passed. That is a message frame with ``frm_fate_valid`` and no
  ``frm_sent`` (LATE, DROPPED or PARITY) or a retransmission with ``frm_rtx_done`` and no
  ``frm_cnt_rtx`` (a bad word).

The frame hold starts in the cycle of ``frm_ack_take`` itself. It is formed combinationally
from the take and the write register for that cycle, and from the registered entry after it.
The framer accepts a second go from the cycle its head offers the first beat, and txsched
picks in that cycle from the live request, so a request still up there would give a pure ACK
its go in the next cycle, behind a frame that already answers the ACK. A request that was up at
the take falls in that cycle. If the frame then ends unsent, the request rises again after its
``T`` and its starvation count starts afresh, which is where the wait begins in the interface
specification (Launch order).

The first beat and ``T`` of one frame come before the first beat of the next, so one entry
follows the frame on the wire, and its commit is followed through the holding register, stage 2
and the write register. The pure-ACK hold is a flag per session, set by the go and cleared when
a pure-ACK commit of the session lands. A second pure ACK of the session cannot go while the
first holds the request.

``ctl_req_rst`` and ``ctl_req_probe`` are their flags. ``ctl_req_fin`` is up while close is
pending and ``txin_busy`` of the session is low, and while the FIN is owed again and no walk
holds it back. We need that second condition because the FIN must leave after the segments the
walk resends, and control frames go ahead of retransmissions: after an expiry that requests a
walk, the FIN waits up to three cycles for ``rtx_hold`` of the session to rise and then for it
to fall. ``ctl_rtx_valid``, ``ctl_rtx_sess``, ``ctl_rtx_limit`` and ``ctl_rtx_one`` are
registered from the write register and pulse together with the session view's change.

Timers
~~~~~~

A prescaler counts to PRESCALE and advances a 17-bit tick count, so a tick is PRESCALE + 1
cycles. Timer values are kept as tick stamps: a running timer has a deadline up to 65,535 ticks
ahead, and the sign of ``tick − deadline`` modulo 2\ :sup:`17` tells whether it has passed.

The write register sends a timer command for each event whose rules chose one: start (from
now with RTO), stop, back off (double RTO, then start), wait (from now with TIME_WAIT) or init
(RTO_INIT, no estimate, stopped), with an RTT sample flag, the start stamp, the tick of stage 2
and the new generation. The timer unit takes one command per cycle through six stages:

#. the sample ``R``, the tick of stage 2 less the start stamp, saturated at 65,535, with SRTT
   and RTTVAR read;
#. ``|SRTT − R|``, 7 SRTT and 3 RTTVAR;
#. the new SRTT and RTTVAR, written back;
#. ``SRTT + max(1, 4 RTTVAR)``;
#. RTO, read and written in this stage alone: RTO_INIT for init, the double held at RTO_MAX for
   a back-off, or after a sample the raw value raised to RTO_MIN and then lowered to RTO_MAX;
#. the deadline, the tick of stage 2 plus RTO (TIME_WAIT for wait), written with the running
   flag and the generation.

The first sample sets SRTT = R and RTTVAR = R/2. Later ones set
``RTTVAR = (3 RTTVAR + |SRTT − R|) / 4`` and then ``SRTT = (7 SRTT + R) / 8``, each rounded
down in whole ticks. SRTT and RTTVAR are
read two stages before they are written, which is safe because samples come only with segments
and segments are at least 7 cycles apart. RTO needs no such spacing because one stage reads
and writes it.

The scan reads and compares one session's running flag and deadline per cycle and never
waits. A passed deadline sets a flag of the session, and the flags feed a one-entry offer on
``tmr_valid``, lowest session first, with the session's generation. A rewrite of a session's
deadline clears its flag and withdraws its offer, and no offer of that session is loaded in
the cycle of the rewrite, since it would carry the old generation. Once an offer is taken, its
session is not flagged again until its deadline is rewritten. A live offer causes that
rewrite within seven cycles, and a stale one can only have been taken while a newer command
of the session was on its way to the deadline. Without that, the passed deadline would be
offered a second time, and the stale event would hold back the session's commits. A deadline
written late can still make the scan offer an expiry that is already stale, so stage 2 drops
an offer whose generation differs from the session's. Generations wrap after 16 commands of
one session, at least 30 cycles, far longer than the six stages plus an offer's wait.

An expiry is taken within 2\ :sup:`SESS_AW` + 1 cycles of the tick at which it falls due plus
the offer's wait, and shows three cycles later. The offer waits only behind segments, commits
and events of its own session, so one expiry alone waits at most 4 cycles. Many sessions
falling due at one tick under full segment and commit traffic can wait longer, because each
busy cycle of the arbiter delays the queue of flags by one. A held commit waits at most 4
cycles: behind an event of its session issued in the commit's own cycle, then a segment of the
session with its blocked cycle on either side.

Reclaimer and retransmission walker
-----------------------------------

Both sit in the top and read their own copy of the fate RAM.

Reclaimer
~~~~~~~~~

The reclaimer visits one session per cycle. It reads the fate of the session's head
descriptor when the head differs from ``frm_res_count`` and that head is not already on its
way through the read. The segment's end is formed in the next cycle and compared with
``snd_una`` in the one after. The descriptor is freed when it is dead, when the end is at or
below ``snd_una`` (modulo 2\ :sup:`32`), or when its session drains, and ``rcl_free`` pulses a
cycle later with the session and ``ceil(length / 16)`` words. Descriptors are freed one at a
time, within 2\ :sup:`SESS_AW` + 3 cycles of becoming freeable in ctl's view.

The walker pins up to three descriptors (``rtx_pin_valid``, ``rtx_pin_addr``): the one it
offers, the one it offered in the cycle before, and those whose retransmission is between its
go and its ``T``. A pinned head is not freed and is read again on a later visit, so no word goes
back to txin while the framer may still read it. A pinned descriptor is normally unacknowledged
and would stay anyway. Only when the peer acknowledges a segment while its retransmission is
on the wire does the pin delay the free, by at most that frame's time, which can pass the
specification's reclaim bound of 2\ :sup:`SESS_AW` + 8 cycles.

A session drains while ``ctl_state`` shows it CLOSED: every resolved descriptor is freed,
acknowledged or not. Every descriptor taken before the session left CLOSED belongs to the
earlier incarnation, so the drain goes on after the open up to the drain end
(``rcl_drain_end``), whenever those descriptors resolve. A frame still on the wire at the open
resolves SENT with a sequence number of the old connection and is freed all the same, without
a look at the new ``snd_una``. The drain end follows ``txin_desc_tail`` while the session is
CLOSED and after the open until the tail first steps forward, which is the first message of
the new connection. We keep following it after the open because a message whose first beat
came before the abort can be refused at its last beat after the open, which moves the tail
back. ``rcl_drain`` is the registered drain flag, high from the first cycle in CLOSED until
the head reaches the drain end.

Beside each head (``rcl_head``) the reclaimer keeps the first word of that descriptor
(``rcl_whead``), advanced by the words of every descriptor freed. A fate word that fails
parity is reported on ``rcl_perr_*`` with its ``{session, descriptor}`` address, and its
descriptor is freed with ``rcl_free_words`` zero, so its words stay taken until reset. Its
length cannot be trusted, so the word head is repaired from txin instead: whenever
``txin_ring_empty`` shows that the session holds no descriptor, the word head takes txin's word
tail (``txin_word_tail``). Without a fault this changes nothing.

Retransmission walker
~~~~~~~~~~~~~~~~~~~~~

``sptr_oe_rtx`` takes ctl's requests (``ctl_rtx_valid`` with the session, the limit and the
one-segment flag). One request waits per session. A newer one replaces its limit and flag, and
one for the session being walked restarts that walk from the reclaimer's head, except where an
expiry and a fast retransmission meet:

* A fast request (one-segment flag set) that meets an expiry's request or walk of its session,
  waiting, parked or under way, is kept. The walk keeps its place and its limit and goes on from
  where it stands, so no segment is resent twice for one expiry and the expiry's walk is not cut
  short.
* An expiry that meets a waiting fast request, or a fast walk whose offer is not taken in that
  cycle, takes the expiry's limit and flag and restarts from the head. A fast walk resends
  nothing before its take, so this only reads again segments that need no resending. The one
  exception is an offer that txsched decided in the cycle of the expiry. Its go comes in the
  next cycle and resends the segment, and that take pays the debt (``join_q``), so the walk
  then resends only what the expiry owes.

In both cases the walk owes one more resend (``walk_oldest_q``, kept with a parked or waiting
request in ``pend_oldest_q``). While it is owed, the walk offers the first unacknowledged
segment it finds even when that starts at or beyond the limit. This happens when the peer
acknowledged everything below the limit while the walk waited, or the walk had already passed
the limit, and newer data has been sent since. The debt ends with the next take of the
session's offer. A take in the cycle of the kept request was decided before it and does not
end the debt. After the debt the segments offered are again those below the limit, and an
offer that ends at or beyond the limit ends the walk at its take. A kept request that comes in
the cycle in which the walk would end parks the walk at its place instead, so that the resend
it owes is decided when the walk resumes. This covers a take of an offer that reaches the
limit, a segment in stage C at or beyond the limit, and a walk with nothing left to read.

A walk that still owes the resend when it has read past every resolved descriptor goes on
once from the reclaimer's head as a one-segment walk (``walk_one_q`` is set, the limit is
kept). It offers the first unacknowledged segment it finds, which is the oldest one, and ends
at its take. When everything has been acknowledged it reads to the end again and ends with
nothing resent. From then on it is a fast walk, so a fast request restarts it from the head
and an expiry joins it, and the debt stands in both cases.

Whenever no walk is on, a rotating priority pick starts a waiting session that is not CLOSED,
counting from the session after the last one started. It takes the first due session (see
below) if there is one, and otherwise the first waiting one. One walk reads at a time, and
after each offer taken it steps aside: its read and word pointers are kept, and the session
waits again behind the others. So every session with an expiry gets its first segment out in
turn, rather than after every other session's whole walk.

Each session has a starvation count of 4 bits. A session is owed a retransmission while its
request waits, its walk is parked or on, and it is not CLOSED. A request that finds the
session not owed starts the count at one when ``frm_queued`` shows a message or control frame
handed over and not started, and at zero otherwise. While the session is owed, every
``sched_go`` of class MSG or CTL adds one, up to 8, and the count clears in the first cycle in
which it is not owed. A take does not clear it, because the rest of the walk has waited as
long. A go in the request's own cycle is counted as well. A session is due at 8. The
registered count already holds the go of the cycle before, which is what txsched needs,
because it decides nothing in the cycle of a go.

A walk of a session that is not due steps aside as soon as a due session waits. It parks as
after a take, but its kept place is the oldest segment not yet decided: the offered one, the
one in stage C unless that one is passed over, the one in stage D, or the read pointer. That
segment is read again when the walk resumes. A restart or an end in the same cycle goes
first, and a walk that is restarted steps aside in the next cycle. A kept request restarts
nothing, so the walk steps aside in that cycle and its parked request takes the debt. We hide
the offer of such a walk from ``rtx_valid`` from the first cycle the yield is pending, so that
txsched cannot take an offer as it is withdrawn. The flag behind this (``yield_q``) is
registered from the next state, so it is up in the first cycle a session is due. Because a
session only becomes due through a go, and txsched decides nothing in that cycle, no take of
a walk that is not due can meet its yield.

``rtx_due`` is high with ``rtx_valid`` when the offer's session is due. ``rtx_due_wait`` is
the hold of a due turn. It is registered from the next state, is never high while an offer is
shown, and is high in a cycle exactly when one of these holds:

* the walk on is due, it has not decided the first read of its turn, and ``turn_left_q`` is
  not zero;
* a due session waits, the walk on (if any) is not due, and ``arm_left_q`` is not zero.

Two 4-bit down counters keep the time of the hold. A hand-over arms it through its go, which
txsched registers in the cycle after its decision. The arming gos are every RTX take and every
go of class MSG or CTL that brings an owed session's count to 8, whichever session that is. In
the cycle after such a go ``arm_left_q`` is 7, and it counts down to zero, so the hold can last
through the 7th cycle after the go, the 8th after its hand-over. A start claims that time:
``turn_left_q`` takes what is left of ``arm_left_q`` and counts on down, and ``arm_left_q`` is
cleared. The next turn to start after an arming go therefore has its time, and later turns have
none until another go arms. Two cases give one go's time to two turns:

* A go that arms in the cycle of a start sets both ``turn_left_q``, for the turn that starts,
  and ``arm_left_q``, for the next turn, to the full 7.
* A go that brings the walked session itself to 8 sets ``turn_left_q`` to 7 for the walk on.
  It sets ``arm_left_q`` to 7 as well, as every arming go does, so the next due turn to start
  still has the time.

Any other arming go while a walk is on, such as the take of its own offer or a go that makes
another session due, sets only ``arm_left_q``. So ``rtx_due_wait`` is low from the 8th cycle
after the last arming go, the 9th after its hand-over, whatever the walk does, and:

* a turn that starts after an arming go holds the other classes until its first read is
  decided, with the times in the table below;
* a turn that follows the one before with no arming go between them, because that turn's
  first read ended or parked its walk or it had nothing to read, finds the time claimed and
  holds nothing;
* requests that restart the walk before its first read is decided (an expiry, or a fast
  request for a walk that serves only a fast retransmission) each add up to 4 cycles and
  cannot stretch the hold past the 8th cycle after the hand-over, and the walk then goes on
  without one. A kept fast request restarts nothing. When it parks a walk that would have
  ended, the session's next turn has time only from an arming go since the turn before.

Once a due walk has decided its first read and passes over acknowledged segments, neither
flag is up, so that walk holds nothing back, and another due session waits behind it without
a hold until the walk offers, parks or ends.

The times from the cycle a session becomes due are:

=============================================================== =====
step                                                            cycle
=============================================================== =====
txsched decides that go (the hand-over)                         −2
a go of class MSG or CTL brings the count to 8                  −1
``yield_q`` and ``rtx_due_wait`` are high, the walk steps aside 0
the due session starts                                          1
its pointers are loaded (a resumed walk skips this)             2
its first read is issued                                        3
the fate word is in stage D                                     4
the first read is decided                                       5
=============================================================== =====

So the first read of a due turn is decided 6 cycles after the go that made the session due,
or 5 cycles after the take that freed the walker, which is 7 or 6 cycles after the hand-over
and inside the hold. Its offer shows in the cycle after.
The time can run out before the decision after restarts, or when a turn starts late in its
time, for example when it claims a go that made its session due while another due walk read
on and that walk ended a few cycles later.

A new walk loads its read pointer from ``rcl_head`` and its word pointer from ``rcl_whead`` in
the cycle after it starts. The two change together, so the pair is consistent in any cycle. A
walk that resumes takes its kept pointers, unless the reclaimer's head has passed them
meanwhile. Everything the reclaimer freed was acknowledged, dead or of an earlier incarnation,
so the walk then loads from the head instead, before the ring can wrap onto the slot where it
stopped. The walk reads one descriptor per cycle while the pointer is short of
``frm_res_count``. The fate word comes back
in the next cycle, where the segment's end and the comparison of its sequence number with the
limit are formed, and is decided in the cycle after that against ``snd_una`` as the session
shows it in that cycle. A descriptor is of an earlier incarnation while ``rcl_drain`` is high
and it lies below ``rcl_drain_end`` by 1 to 2\ :sup:`DESC_AW`, which is formed with the fate
word:

=================================================== ==============================================
fate                                                action
=================================================== ==============================================
parity failed                                       ``rtx_perr_*`` pulses, the walk is abandoned
dead, of an earlier incarnation, or its end at or   passed over, word pointer advanced
below ``snd_una``
sent and starting below the limit                   offered, word pointer advanced
sent, starting at or beyond the limit, while the    offered, word pointer advanced
walk owes a resend
sent, starting at or beyond the limit, not so owed  the walk ends, or parks on a kept request in
                                                    that cycle
=================================================== ==============================================

An offer or an end discards the read behind it, and the read pointer goes back to the
descriptor after the offered one. At ``rtx_take`` the walk steps aside as above, or ends when
the request had the one-segment flag or the segment taken ends at or beyond the limit, since
every later segment starts beyond it. A kept request in the cycle of that take parks the walk
instead. It also ends when the pointer reaches
``frm_res_count`` with no read in flight, unless it owes a resend (see above), and is
abandoned when the session becomes CLOSED.
The limit is ``snd_nxt`` from ctl, which counts a FIN in flight. With the FIN in flight the
last data segment ends a byte short of the limit, so the walk parks after its take and needs
one more turn, which resends nothing and ends. That turn waits and starts like any other, and
when its session is due it holds the other classes as a due turn does.
Passing over costs one cycle per descriptor, and an offer shows three cycles after its read.

The walker's view of ``snd_una`` is registered one cycle ahead. ctl's write register lands in
the session flops at the end of its cycle, and ctl passes it on as ``ctl_una_wr_valid``,
``ctl_una_wr_sess`` and ``ctl_una_wr``. When it writes the walked session, ``una_q`` is
registered from ``ctl_una_wr``, and otherwise from ``ctl_snd_una``, so from the cycle after a
walk starts it equals ``ctl_snd_una`` of the walked session. ``offer_past_q`` is registered the
same way from the offer's end (stage C's end in a cycle without an offer, since an offer can
only load from there) and is high while ``snd_una`` is at or past that end. ``rtx_valid`` is low in every such cycle, and the
offer is withdrawn in the next one while the walk goes on behind it. txsched decides a go one
cycle before it, and an ACK whose last beat is at ``t`` shows on ``snd_una`` by ``t + 8``. So a
go from ``t + 9`` on never carries a segment that the ACK covered, which is the hand-over rule
of the specification's Retransmission section. A go before that may still carry it. No take can
follow a withdrawal, so the pins of the offered descriptor and of the one shown in the cycle
before are enough. We take ctl's write register rather than compare ``ctl_snd_una`` in the
cycle of the decision, because that compare would put a 16:1 multiplexer and a 32-bit
subtraction in front of txsched's pick.

``rtx_hold`` goes to ctl, which raises a FIN owed again only once it falls. It is high for a
session while its request waits or its walk is parked, while it is walked, and while one of its
retransmissions is between its go and its ``T``. Two bits per session count the last:
``rtx_take`` adds one and ``frm_rtx_done`` takes one. So ctl sees the hold from the cycle
after its request until the last segment the walk resent has reached ``T``.

Registers
---------

The write channel takes the address first and the data only when the write can be done at
once, so a command that finds the previous one still waiting for ctl is held off at its data
phase. No address is taken while a response waits, which keeps one write outstanding. A
session configuration write lands only while ``ctl_state`` shows the session CLOSED in the
write cycle. A read registers the address, and the data is selected and registered in the
next cycle. A read of EVENT pops the event FIFO.

A flop that rises one cycle after reset ends holds ``awready``, ``wready`` and ``arready``
low in the first cycle after reset.

The three event sources (ctl, txfrm and the top) each pass a one-cycle register, and the FIFO
takes all three in one cycle, in that order. An event that finds the FIFO full is lost and
sets the lost bit, and a pop in the same cycle does not make room for it. The top's source
carries the PARITY events of the host FIFOs with session 0. Both FIFOs can end a flagged frame
in one cycle, so the top keeps a count of up to three such events and passes one per cycle.

The parity record keeps the latest error, and an error in the cycle of a clear wins. Writing
CONTROL bit 2 clears the lost bit and the parity record. Among the reports of one cycle the
top keeps the lowest RAM code: 1 send buffer (``frm_perr_*``), 2 receive buffer
(``rxdel_par_*``), 3 descriptors (``rcl_perr_*``, then ``rtx_perr_*``), 4 host FIFOs
(``hrx_perr_*``, then ``htx_perr_*`` with address bit 23 set, which the register shows as bit
31). The top also forms ``sess_rst``, one bit per session, from ``frm_rtx_perr``,
``rxdel_par_valid``, ``rcl_perr_valid`` and ``rtx_perr_valid`` with their sessions.

Counter pulses are decoded into one hit per counter and registered, so a pulse in cycle ``c``
is in the count from ``c + 2``. Every counter has its own incrementer because up to nine
sources can pulse in one cycle.

Unit interfaces
---------------

Buses that carry one value per session are flattened, session ``s`` in bits ``[s*W +: W]``,
and ``NS`` is 2\ :sup:`SESS_AW`. A session field on a port is 4 bits wide, of which the low
``SESS_AW`` are used. Every valid is a one-cycle pulse unless it has a ready.

csr configuration outputs
~~~~~~~~~~~~~~~~~~~~~~~~~

Every output is a flop with the register map's reset value.

==================== ======== ================================== ====================
signal               width    register                           used by
==================== ======== ================================== ====================
``csr_tx_en``        1        CONTROL bit 0                      txsched, txfrm
``csr_rx_en``        1        CONTROL bit 1                      rx
``csr_local_mac``    48       LOCAL_MAC, byte 0 in bits 47:40    txfrm, rx
``csr_local_ip``     32       LOCAL_IP, first octet in 31:24     txfrm, rx
``csr_ttl``          8        IP_CFG 7:0                         txfrm
``csr_dscp``         6        IP_CFG 13:8                        txfrm
``csr_spec_delay``   8        SPEC_DELAY                         txin, txsched
``csr_ack_delay``    16       ACK_DELAY                          ctl
``csr_rto_init``     16       RTO_INIT                           ctl
``csr_mac_rate``     16       MAC_RATE                           txsched
``csr_local_mss``    16       LOCAL_MSS                          txfrm
``csr_prescale``     16       PRESCALE                           ctl
``csr_rto_min``      16       RTO_MIN                            ctl
``csr_rto_max``      16       RTO_MAX                            ctl
``csr_time_wait``    16       TIME_WAIT                          ctl
``csr_retry_max``    4        RETRY_MAX                          ctl
``csr_send_en``      NS       CFG bit 0                          ctl
``csr_remote_mac``   NS × 48  REMOTE_MAC, byte 0 in bits 47:40   txfrm
``csr_remote_ip``    NS × 32  REMOTE_IP                          txfrm, rx
``csr_local_port``   NS × 16  PORTS 31:16                        txfrm, rx
``csr_remote_port``  NS × 16  PORTS 15:0                         txfrm, rx
``csr_iss``          NS × 32  ISS                                txfrm, ctl
``csr_rcv_wnd``      NS × 16  RCV_WND                            txfrm
``csr_inflight``     NS × 16  INFLIGHT                           txsched
==================== ======== ================================== ====================

csr commands, read-back, events, parity and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================== ======== ======== ==================================================
signal                   width    from     meaning
======================== ======== ======== ==================================================
``cmd_valid``            1        csr      a command waits, held until ``cmd_ready``
``cmd_sess``             4        csr
``cmd_code``             2        csr      1 open, 2 close, 3 abort (csr takes no other code)
``cmd_ready``            1        ctl      the command is taken in this cycle
``ctl_state``            NS × 4   ctl      state codes, for STATE and the CLOSED-only rule
``ctl_snd_una``          NS × 32  ctl      SND_UNA read-back
``frm_snd_nxt``          NS × 32  txfrm    SND_NXT read-back
``ctl_rcv_nxt``          NS × 32  ctl      RCV_NXT read-back
``ctl_snd_wnd``          NS × 16  ctl      WINDOW 15:0
``ctl_peer_mss``         NS × 16  ctl      WINDOW 31:16
``ctl_ev_valid``         1        ctl      an event of ctl, at most one per cycle
``ctl_ev_sess``          4        ctl
``ctl_ev_code``          4        ctl
``frm_ev_valid``         1        txfrm    PAIRING at the resolution of a PAIRING message,
                                           PARITY at ``T`` of a message aborted with PARITY
``frm_ev_sess``          4        txfrm
``frm_ev_code``          4        txfrm
``perr_valid``           1        top      a RAM word failed parity
``perr_ram``             4        top      1 send buffer, 2 receive buffer, 3 descriptors,
                                           4 host FIFOs
``perr_addr``            24       top      word address, zero-extended, bit 23 set for the
                                           transmit-side host FIFO
``top_ev_valid``         1        top      a PARITY event of a host FIFO
``top_ev_sess``          4        top      zero
``top_ev_code``          4        top      PARITY
``frm_cnt_valid``        1        txfrm    one pulse per status record, in the cycle it is
                                           written
``frm_cnt_outcome``      4        txfrm    its outcome (SENT pulses also count per session)
``frm_cnt_sess``         4        txfrm
``frm_cnt_pairing``      1        txfrm    a verdict tag mismatch
``frm_cnt_rtx``          1        txfrm    at ``T`` of a retransmission that was not aborted
``frm_cnt_rtx_sess``     4        txfrm
``frm_cnt_host``         1        txfrm    the MAC takes the last beat of a host frame
``rx_cnt_drop``          1        rx       a dropped frame, at ``t + 3``
``rx_cnt_drop_cause``    4        rx       its cause, MAC_ERROR (0) to NO_ROOM (6)
``rx_cnt_seg``           1        rx       a frame passed every receive check, at ``t + 3``
``rx_cnt_seg_sess``      4        rx
``rx_cnt_host``          1        hostrx   ``hrx_cnt_frame``: ``m_host`` took a last beat
``hrx_cnt_full``         1        hostrx   a host frame dropped for room (HOST_FULL, 7)
``htx_cnt_drop``         1        hosttx   a frame from ``s_host`` over 1,514 bytes dropped
``ctl_cnt_drop_seg``     1        ctl      a segment dropped by session control (SEGMENT, 8)
======================== ======== ======== ==================================================

txin to txsched: launch queue head
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ======== ==============================================================
signal                 width    meaning
====================== ======== ==============================================================
``lq_valid``           1        the head entry exists
``lq_sess``            4        session
``lq_spec``            1        speculative
``lq_tag``             16       tag
``lq_len``             10       stated length
``lq_outcome``         4        SENT while accepted, else STATE, LENGTH or SPACE
``lq_desc``            DESC_AW  descriptor (accepted messages)
``lq_start``           SBUF_AW  first word in the session's ring
``lq_sum``             16       ones' complement sum of the payload
``lq_complete``        1        last beat in, sum and outcome final, and the last word at most
                                two writes from the RAM (from ``E + 1`` at the earliest, also
                                for a message refused at its first beat)
``lq_remain``          7        beats still to arrive by the stated length, saturating at 127
``lq_due``             1        the countdown is zero (from ``F + SPEC_DELAY − 2``)
``lq_countdown``       8        cycles until ``lq_due``
``lq_stale``           1        the session has shown CLOSED since the message's first beat
``lq_pop``             1        from txsched, the head left (``sched_res`` or a message go)
``txin_first``         1        a first beat accepted into an empty launch queue
====================== ======== ==============================================================

txin also drives ``txin_busy`` (NS, to ctl), high while the launch queue holds an entry of the
session from its first beat to its pop, whatever its outcome, and ``txin_ring_empty`` (NS),
``txin_word_tail`` (NS × SBUF_AW) and ``txin_desc_tail`` (NS × (DESC_AW + 1), the next
descriptor to be taken, with a lap bit) for the reclaimer.

Each launch queue entry has a stale flag, a flop cleared at the entry's first beat and set in
any later cycle in which the entry is queued and ``ctl_not_closed`` of its session is low.
txsched reads the head's flag as it reads the other entry fields. An open is taken only in
CLOSED, and the session flops hold CLOSED for at least one cycle before the open's write, so
a message accepted before any number of opens is stale by the time it can launch. This holds
too for a message whose first beat came before the abort and whose last beat comes after the
opens. A stale message that holds a descriptor took it before a cycle in CLOSED, so the
descriptor lies below the reclaimer's drain end and is freed when the message resolves.

Verdicts
~~~~~~~~

====================== ======== ============ ====================================================
signal                 width    from → to    meaning
====================== ======== ============ ====================================================
``vrd_valid``          1        txin →       the verdict FIFO is not empty
                                txsched,
                                txfrm
``vrd_send``           1        txin         send bit of the FIFO head
``vrd_tag``            16       txin         tag of the FIFO head
``vrd_in_valid``       1        txin →       the head's verdict behind the verdicts of the
                                txsched      open speculative frames (see Verdict view)
``vrd_in_send``        1        txin         its send bit
``vrd_in_tag``         16       txin         its tag
``vrd_take``           1        txfrm → txin one per resolved speculative message
====================== ======== ============ ====================================================

``vrd_take`` pops the FIFO head when ``vrd_valid`` is high and otherwise adds one to the owed
count. An arriving verdict is discarded while the owed count is nonzero, or when it meets a
take with the FIFO empty, and is pushed otherwise. A verdict accepted at ``c`` is the head at
``c + 1``.

Send buffer ports
~~~~~~~~~~~~~~~~~

===================== ======================= ============= ============================================
signal                width                   from → to     meaning
===================== ======================= ============= ============================================
``sbuf_wr_phase``     1                       sbuf → txfrm  1 in the write phase, 0 in the read phase
``sbuf_txin_grant``   1                       sbuf → txin   txin may write now (write phase, or read
                                                            phase with ``frm_sbuf_re`` low)
``txin_sbuf_we``      1                       txin → sbuf   a pending word waits, taken at the grant
``txin_sbuf_addr``    SESS_AW + SBUF_AW       txin → sbuf   ``{session, word}``
``txin_sbuf_wdata``   128                     txin → sbuf
``frm_sbuf_re``       1                       txfrm → sbuf  read, only in a read phase
``frm_sbuf_addr``     SESS_AW + SBUF_AW       txfrm → sbuf  ``{session, word}``, a flop
``sbuf_rd_valid``     1                       sbuf → txfrm  data of the read two cycles before
``sbuf_rd_data``      128                     sbuf → txfrm
``sbuf_rd_perr``      16                      sbuf → txfrm  bit ``i`` set when byte ``i`` failed parity
===================== ======================= ============= ============================================

ctl session view
~~~~~~~~~~~~~~~~

Every output but ``ctl_closed_next`` and ``ctl_una_wr_*`` comes straight from the session
flops and shows a segment from ``t + 7``.

====================== ============ ================ =============================================
signal                 width        to               meaning
====================== ============ ================ =============================================
``ctl_data_ok``        NS           txin             ESTABLISHED or CLOSE_WAIT, with send enable
                                                     and no close pending
``ctl_send_ok``        NS           txsched          ESTABLISHED or CLOSE_WAIT
``ctl_not_closed``     NS           rx, txin         not CLOSED (the session match takes only
                                                     these, and an entry of the launch queue
                                                     goes stale on a low)
``ctl_closed_next``    NS           txfrm            CLOSED once the write landing in this
                                                     cycle is in, for the control frames
``ctl_state``          NS × 4       csr              state code
``ctl_snd_una``        NS × 32      txsched, txfrm,
                                    csr, reclaimer
``ctl_una_wr_valid``   1            walker           ctl's write lands in the session flops in
                                                     this cycle
``ctl_una_wr_sess``    4            walker           its session
``ctl_una_wr``         32           walker           the written record's ``snd_una``
``ctl_snd_wnd``        NS × 16      txsched, csr     the peer's window
``ctl_peer_mss``       NS × 16      txsched, csr
``ctl_rcv_nxt``        NS × 32      txfrm, csr       ACK number for frames
``ctl_req_ack``        NS           txsched          an ACK is owed, its deadline has passed,
                                                     and no frame that answers it holds it
``ctl_req_syn``        NS           txsched          SYN request raised and the session in
                                                     SYN_SENT
``ctl_req_fin``        NS           txsched          FIN owed (see Requests)
``ctl_req_rst``        NS           txsched          RST owed, in CLOSED only
``ctl_req_probe``      NS           txsched          window probe owed
====================== ============ ================ =============================================

ctl takes ``txin_busy`` (NS, from txin) for the FIN, ``rtx_hold`` (NS, from the walker) for a
FIN owed again, ``sess_rst`` (NS, from the top) and ``csr_rcv_wnd``. It sends
``ctl_rtx_valid``, ``ctl_rtx_sess``, ``ctl_rtx_limit`` and ``ctl_rtx_one`` to the walker.

Reclaimer and walker ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ====================== ============== ==============================================
signal                width                  from → to      meaning
===================== ====================== ============== ==============================================
``rcl_fate_rd``       1                      rcl → txfrm    read of the reclaimer's fate copy
``rcl_fate_addr``     SESS_AW + DESC_AW      rcl → txfrm    ``{session, descriptor}``
``fate_rd_data``      59                     txfrm → rcl    fate word without parity, the cycle after the
                                                            read
``fate_rd_perr``      1                      txfrm → rcl    its parity failed
``rtx_fate_rd``       1                      rtx → txfrm    read of the walker's fate copy
``rtx_fate_addr``     SESS_AW + DESC_AW      rtx → txfrm
``rtx_fate_data``     59                     txfrm → rtx    the cycle after the read
``rtx_fate_perr``     1                      txfrm → rtx
``frm_res_count``     NS × (DESC_AW + 1)     txfrm → both   resolutions per session with a lap bit
``ctl_state``         NS × 4                 ctl → both     CLOSED drains the ring and stops walks
``ctl_snd_una``       NS × 32                ctl → both
``rcl_head``          NS × (DESC_AW + 1)     rcl → rtx      oldest unfreed descriptor, with a lap bit
``rcl_whead``         NS × SBUF_AW           rcl → rtx      its first send buffer word
``rcl_drain``         NS                     rcl → rtx      descriptors of an earlier incarnation may
                                                            be held
``rcl_drain_end``     NS × (DESC_AW + 1)     rcl → rtx      the descriptor after the last of them
``txin_desc_tail``    NS × (DESC_AW + 1)     txin → rcl     the next descriptor to be taken
``rtx_hold``          NS                     rtx → ctl      request waiting, walk on or parked, or a
                                                            retransmission between go and ``T``
``rtx_due``           1                      rtx → txsched  with ``rtx_valid``: the offer's session has
                                                            a starvation count of 8, counting every
                                                            go of class MSG or CTL up to the cycle
                                                            before
``rtx_due_wait``      1                      rtx → txsched  registered: a session with a count of 8
                                                            waits for its turn with no due walk
                                                            on, or its turn has
                                                            started and its first read is not yet
                                                            decided, and the go that armed the
                                                            hold is at most 7 cycles old (its
                                                            hand-over at most 8); low while an
                                                            offer is shown
``rtx_pin_valid``     3                      rtx → rcl      the descriptors the reclaimer must keep
``rtx_pin_addr``      3 × (SESS_AW +         rtx → rcl      their ``{session, descriptor}`` addresses
                      DESC_AW)
``rcl_free``          1                      rcl → txin     one descriptor freed
``rcl_free_sess``     4                      rcl → txin
``rcl_free_words``    6                      rcl → txin     its words, 1 to 32, or 0 after a parity error
``rcl_perr_valid``    1                      rcl → top      a fate word failed parity, with
                                                            ``rcl_perr_sess`` (4) and ``rcl_perr_addr``
                                                            (SESS_AW + DESC_AW)
``rtx_perr_valid``    1                      rtx → top      likewise for the walker's copy, with
                                                            ``rtx_perr_sess`` and ``rtx_perr_addr``
``ctl_rtx_valid``     1                      ctl → rtx      a retransmission request
``ctl_rtx_sess``      4                      ctl → rtx
``ctl_rtx_limit``     32                     ctl → rtx      only segments starting below it are resent
``ctl_rtx_one``       1                      ctl → rtx      the oldest unacknowledged segment only
``rtx_valid``         1                      rtx → txsched  an offer, fields steady while it is high
``rtx_sess``          4                      rtx → txsched
``rtx_len``           10                     rtx → txsched
``rtx_desc``          DESC_AW                rtx → txsched
``rtx_start``         SBUF_AW                rtx → txsched  first word in the session's ring
``rtx_seq``           32                     rtx → txsched
``rtx_sum``           16                     rtx → txsched  payload sum
``rtx_take``          1                      txsched → rtx  the RTX go, in the cycle of ``sched_go``
``sched_go``          1                      txsched → rtx  every go, with ``sched_cls`` (2), for the
                                                            starvation counts
``frm_queued``        1                      txfrm → rtx    a frame handed over has not offered its
                                                            first beat, with ``frm_queued_cls`` (2)
``frm_rtx_done``      1                      txfrm → rtx    at ``T`` of every retransmission, with
                                                            ``frm_rtx_done_sess`` (4)
===================== ====================== ============== ==============================================

txsched to txfrm: frames and resolutions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ======== ============= ====================================================
signal                 width    direction     meaning
====================== ======== ============= ====================================================
``sched_go``           1        to txfrm      start a frame
``sched_cls``          2        to txfrm      MSG, CTL, RTX, HOST
``sched_sess``         4        to txfrm      zero for HOST
``sched_kind``         3        to txfrm      control kind (ACK, SYN, FIN, RST, PROBE), CTL only
``sched_spec``         1        to txfrm      speculative message
``sched_tag``          16       to txfrm
``sched_len``          10       to txfrm      message length, ``rtx_len`` for RTX
``sched_desc``         DESC_AW  to txfrm
``sched_start``        SBUF_AW  to txfrm
``sched_sum``          16       to txfrm      payload sum, ``rtx_sum`` for RTX
``sched_seq``          32       to txfrm      sequence number of an RTX
``sched_res``          1        to txfrm      resolve the head message without a frame
``sched_res_outcome``  4        to txfrm
``frm_ready``          1        from txfrm    ``csr_tx_en`` and either no slot held or one held
                                              whose first beat has been offered
``frm_msg_open``       1        from txfrm    a message go has not yet reached its ``T``
``frm_fate_valid``     1        from txfrm    in ``T`` of a message frame
``frm_fate_commit``    1        from txfrm    its fate
``frm_sts_room``       1        from txfrm    status FIFO count plus open message frames is
                                              below 4
``frm_queued``         1        from txfrm    a frame handed over has not offered its first
                                              beat (at most one such frame is held)
``frm_queued_cls``     2        from txfrm    its class
``frm_withdrawn``      1        from txfrm    the head frame, not started, is withdrawn in this
                                              cycle; it is always the latest go
``frm_snd_nxt``        NS × 32  from txfrm    ``snd_nxt`` per session, from ``T + 1``
====================== ======== ============= ====================================================

txsched has two more outputs that the top leaves open, ``sched_ctl_sent`` (a go of class CTL)
and ``sched_cyc`` (a free-running 16-bit cycle count). It takes the walker's offer (see
Reclaimer and walker ports) and hosttx's ``host_valid`` (1) and ``host_bytes`` (11), and
``lq_stale`` for the CLOSED check. hosttx also gives ``host_due`` (1, with ``host_valid``: the
offered frame has a starvation count of 8, counting every go up to the cycle before) and
``host_due_wait`` (1, registered: the frame behind a HOST go has a count of 8 and is not yet
offered), and takes ``frm_queued`` and ``frm_queued_cls`` for its counts.

txfrm and txsched to ctl: commits and goes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ======== ======== =====================================================
signal                 width    from     meaning
====================== ======== ======== =====================================================
``frm_sent``           1        txfrm    in ``T`` of every committed message frame and of every
                                         control frame, SYN included, never of a
                                         retransmission or host frame
``frm_sent_sess``      4        txfrm
``frm_sent_cls``       2        txfrm    MSG or CTL
``frm_sent_kind``      3        txfrm    control kind, for CTL only
``frm_sent_ack``       32       txfrm    the ACK number the frame carried, in ``T`` of every
                                         frame, retransmissions included
``frm_sent_end``       32       txfrm    the sequence number after the frame: ``seq + length``
                                         of a message, ``seq + 1`` of a first FIN, ``ISS + 1``
                                         of a SYN, otherwise the session's ``frm_snd_nxt``
``frm_ack_take``       1        txfrm    in the cycle the first beat of any frame but a host
                                         frame is offered, when the frame takes
                                         ``ctl_rcv_nxt``
``frm_ack_sess``       4        txfrm    its session
``frm_fate_valid``     1        txfrm    in ``T`` of a message frame, sent or not
``frm_cnt_rtx``        1        txfrm    in ``T`` of a retransmission sent whole, with
                                         ``frm_cnt_rtx_sess`` (4)
``frm_rtx_perr``       1        txfrm    in ``T`` of a retransmission that read a bad word,
                                         with ``frm_rtx_perr_sess`` (4)
``frm_rtx_done``       1        txfrm    at ``T`` of every retransmission, withdrawn ones
                                         included, with ``frm_rtx_done_sess`` (4)
``sched_go``           1        txsched  every go
``sched_cls``          2        txsched  its class
``sched_kind``         3        txsched  its control kind
``sched_sess``         4        txsched  its session
====================== ======== ======== =====================================================

ctl takes ``frm_sent`` and ``frm_cnt_rtx`` alike as commits. They never come in one cycle and
are at least 7 cycles apart, because each is the ``T`` of a frame of at least 7 beats. ctl
also takes ``rtx_take`` and ``rtx_sess`` from txsched for the retransmissions between their go
and ``T``.

txfrm to the top: parity
~~~~~~~~~~~~~~~~~~~~~~~~

``frm_perr_valid`` (1) and ``frm_perr_addr`` (``SESS_AW + SBUF_AW``) report a send buffer word
read for a message or a retransmission that failed parity in a byte of the segment, with its
``{session, word}`` address, two cycles after the read. The top merges them into ``perr_*``
with RAM code 1. ``frm_rtx_perr`` (1) and ``frm_rtx_perr_sess`` (4) pulse once at ``T`` of a
retransmission that read such a word, and the top turns them into a session reset.

rx to ctl: segment events
~~~~~~~~~~~~~~~~~~~~~~~~~

All at ``t + 3``, with ``seg_valid``.

====================== ============= ==============================================================
signal                 width         meaning
====================== ============= ==============================================================
``seg_valid``          1             a frame passed every receive check
``seg_sess``           4             the lowest session that matched
``seg_flags``          8             TCP flags byte
``seg_seq``            32
``seg_ack``            32
``seg_wnd``            16
``seg_len``            11            payload bytes
``seg_mss``            16            MSS option of a SYN, zero when absent or not reached
``seg_kept``           1             the frame is kept in the receive buffer (payload nonzero)
``seg_data``           RBUF_AW + 4   buffer address of payload byte 0 (word, byte)
``seg_end``            RBUF_AW       the word after the frame
====================== ============= ==============================================================

The MSS walker in ``sptr_oe_rx_opt`` takes one option per cycle, after up to three NOPs, from
the cycle after beat 6. An MSS it has not reached when the fate is taken counts as absent. MSS
first, after NOP NOP, or after timestamps and SACK-permitted as Linux sends them, is found.

rx to the host FIFO
~~~~~~~~~~~~~~~~~~~

rx offers every frame's beats on ``rx_host_valid``, ``rx_host_data`` (64), ``rx_host_keep`` (8)
and ``rx_host_last`` one cycle after ``s_mac``, without a ready. ``rx_host_end`` pulses at
``t + 3`` with ``rx_host_commit`` set when the frame goes to the host. hostrx takes them.

Receive buffer ports
~~~~~~~~~~~~~~~~~~~~

====================== ========= ===================== ===================================================
signal                 width     from → to             meaning
====================== ========= ===================== ===================================================
``rbuf_wr_phase``      1         rbuf → rx, rxdel      1 in rx's write cycles, 0 in rxdel's read cycles
``rbuf_wr_en``         1         rx → rbuf             one word write, only while ``rbuf_wr_phase``
``rbuf_wr_addr``       RBUF_AW   rx → rbuf
``rbuf_wr_data``       128       rx → rbuf
``rbuf_rd_en``         1         rxdel → rbuf          one word read, only while ``rbuf_wr_phase`` is low
``rbuf_rd_addr``       RBUF_AW   rxdel → rbuf
``rbuf_rd_data``       128       rbuf → rxdel          the cycle after ``rbuf_rd_en``
``rbuf_rd_par_err``    16        rbuf → rxdel          per byte lane, with ``rbuf_rd_data``
``rbuf_head``          RBUF_AW   rxdel → rx            first word still held
====================== ========= ===================== ===================================================

ctl to rxdel: delivery commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ============= ==============================================================
signal                 width         meaning
====================== ============= ==============================================================
``dlv_valid``          1             one command per kept frame, in ring order, at ``t + 7``
``dlv_sess``           4
``dlv_from``           RBUF_AW + 4   first new byte
``dlv_len``            11            bytes to send, zero to discard
``dlv_end``            RBUF_AW       the word after the frame
====================== ============= ==============================================================

rxdel keeps the commands in its command RAM. A command accepted at ``c`` can start reads at
``c + 4``. rxdel reads in read phases while its four-word FIFO has room, and moves
``rbuf_head`` to ``dlv_end`` when it has read the last word of a packet, not when it has sent
it. A zero-length command frees its frame when it reaches the head of the command FIFO. A
packet of two words or more starts on ``m_rx`` once two words are in, and beat ``n`` of a
packet starting at byte ``b`` of its first word takes bytes ``b + 8n`` onwards.

rxdel to the top: parity
~~~~~~~~~~~~~~~~~~~~~~~~

``rxdel_par_valid`` (1), ``rxdel_par_addr`` (RBUF_AW) and ``rxdel_par_sess`` (4) report a
beat loaded for ``m_rx`` that took a byte that failed parity, with the word's address and the
packet's session. The top merges them into ``perr_*`` with RAM code 2 and into ``sess_rst``.
``m_rx_tuser`` is set on the last beat of a packet that had such a beat.

Rules between units
-------------------

These are the rules each unit relies on from another.

txsched relies on txfrm:

* ``frm_fate_valid`` and ``frm_fate_commit`` are high in ``T`` itself, and ``frm_snd_nxt``
  shows the commit from ``T + 1``. Were it later, the committed length would be counted twice
  and a message could be refused with WINDOW wrongly.
* ``frm_ready`` and ``frm_sts_room`` count a go from the cycle after it.
* ``vrd_take`` comes in ``T`` for a message frame, withdrawn or not, and in the cycle of
  ``sched_res`` for a message without a frame.
* At most two message frames are open, and they resolve in launch order. txsched keeps its
  own list of them and ORs ``frm_msg_open`` in.
* ``sched_go`` in cycle ``G`` gives a first beat at ``G + 2`` when no frame is held, and in
  the cycle after the previous frame's last beat is taken otherwise. A host frame's first
  beat also waits for ``htx_valid``.

txfrm relies on txsched and txin:

* ``sched_res`` comes only while no message frame is open, so a resolution and a frame's
  ``T`` never write a status record in the same cycle.
* Every word of a message is in the send buffer by its ``sched_go`` + 2.
* A FIN go never finds a FIN of its session in the other slot, so the first-FIN flag read at
  the go is final.

txfrm relies on hosttx: after the first beat of a host frame is taken, ``htx_valid`` is high
in every cycle until the last beat is taken.

txfrm relies on ctl, txsched and the walker for the incarnation of a frame: a control request
is up only in a state that its kind belongs to, an RST in CLOSED and every other kind outside
it, a message goes only in ESTABLISHED or CLOSE_WAIT, and an offer of the walker shows only
while its session is not CLOSED, each as the session flops stand in the cycle before the go.
So a frame that finds its session on the other side from its go on was overtaken by a close
or an open.

txsched relies on the walker and hosttx: an offer keeps its fields while it is shown, and is
withdrawn for at least the cycle after its go. ``rtx_due`` and ``host_due`` count the go given
in the cycle before, so the decision after a go sees it. ``rtx_due_wait`` and
``host_due_wait`` rise in the cycle after the go that leaves a due frame without an offer, and
each stays high for a bounded time: the walker drops ``rtx_due_wait`` by the 8th cycle after
the last RTX take or go of class MSG or CTL, which is the 9th after its hand-over, and hosttx
offers the frame behind a HOST go two cycles after the go.

The walker relies on txfrm for exactly one ``frm_rtx_done`` per go of class RTX, at its ``T``,
aborted and withdrawn frames included, in go order, because it holds the reclaimer off the
session until then. It relies on the reclaimer to keep every pinned descriptor.

The reclaimer relies on txin: while the session's free descriptor count is full, its word
tail is the first word of the next descriptor.

txin relies on txsched and txfrm for the verdict view: ``lq_pop`` of a speculative head
counts a launched frame, and its ``vrd_take`` comes as stated above.

txin relies on ctl for the stale flag: after the first beat of a message it accepted, a
session shows a later open only once ``ctl_not_closed`` has been low for at least one cycle,
because an open is taken only in CLOSED and the session flops hold each write for a cycle.

ctl relies on txfrm and rx:

* ``frm_sent`` comes for every committed message frame and every control frame sent, SYN
  included, and ``frm_cnt_rtx`` for every retransmission sent whole. No two of these pulses
  are less than 7 cycles apart, because ctl's holding register has one entry, and
  ``frm_sent_ack`` holds a retransmission's ACK number in the cycle of its ``frm_cnt_rtx``.
* ``frm_ack_take`` of a frame comes after the ``frm_sent`` of the frame before it and before
  its own, because frames take their ACK numbers in wire order.
* Segment events are at least 7 cycles apart.

txsched relies on ctl:

* The session view shows a segment's ``snd_una``, window, MSS and state by ``t + 7``.
* A control request stays up until ctl has processed the ``frm_sent`` of the frame that serves
  it (three cycles after the pulse), and a request that must be served again falls for at
  least one cycle first. txsched masks a request from its go until it falls.

rxdel relies on ctl for one delivery command per kept frame, in ring order. The command
RAM holds 2\ :sup:`RBUF_AW−2` commands and never overflows, because a kept frame takes at least
four words of the ring.

ctl, txfrm and the host FIFOs may pulse their events in the same cycle and in every cycle, and
csr takes all three.
