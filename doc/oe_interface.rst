Order-entry engine interface specification
==========================================

The order-entry engine (``sptr_oe``) carries order messages from the strategy engines to up
to 16 venue TCP sessions over one 25GbE MAC, and the venues' byte streams back. Each message
is sent as one TCP segment. A message may be sent speculatively, before the decision to send
it is known: its frame starts at a fixed delay after the message's first beat, and if the
decision is negative or late the frame is ended with a bad FCS, so the venue never sees it and
its sequence space is never used. The engine shares no unit with the gate.

This note specifies what is seen at the ports and registers. The units and their timing are
in the engine's microarchitecture note.

All multi-byte fields of the frames are in network byte order. On every 64-bit stream, byte
``i`` of a beat is ``tdata[8i+7:8i]`` and the first byte on the wire is byte 0 of the first
beat. A message's byte 0 is likewise byte 0 of its first beat.

Ports
-----

There is one clock and one asynchronous active-low reset. Every stream port follows
AXI4-Stream, and the register port follows AXI4-Lite without ``awprot`` and ``arprot``.

============================ ===== ====== ==================================================
port                         dir   width  description
============================ ===== ====== ==================================================
``clk``                      in    1      clock, 480 MHz target
``rst_n``                    in    1      asynchronous reset, active low
``s_app_tvalid``             in    1      messages, 1 to 512 bytes each
``s_app_tready``             out   1
``s_app_tdata``              in    64
``s_app_tkeep``              in    8
``s_app_tlast``              in    1
``s_app_tuser``              in    32     message fields, read on the first beat only
``s_vrd_tvalid``             in    1      verdicts of speculative messages
``s_vrd_tready``             out   1
``s_vrd_tdata``              in    24
``m_sts_tvalid``             out   1      status records, one per message, one beat each
``m_sts_tready``             in    1
``m_sts_tdata``              out   64
``m_mac_tvalid``             out   1      frames to the MAC, without FCS
``m_mac_tready``             in    1
``m_mac_tdata``              out   64
``m_mac_tkeep``              out   8
``m_mac_tlast``              out   1
``m_mac_tuser``              out   1      on ``tlast``: end the frame with a bad FCS
``s_mac_tvalid``             in    1      frames from the MAC, without FCS, no backpressure
``s_mac_tdata``              in    64
``s_mac_tkeep``              in    8
``s_mac_tlast``              in    1
``s_mac_tuser``              in    1      on ``tlast``: FCS or PHY error
``m_rx_tvalid``              out   1      received payload, one packet per segment
``m_rx_tready``              in    1
``m_rx_tdata``               out   64
``m_rx_tkeep``               out   8
``m_rx_tlast``               out   1
``m_rx_tdest``               out   4      session
``m_rx_tuser``               out   1      on ``tlast``: the packet's data failed parity
``m_host_tvalid``            out   1      frames for software
``m_host_tready``            in    1
``m_host_tdata``             out   64
``m_host_tkeep``             out   8
``m_host_tlast``             out   1
``m_host_tuser``             out   1      on ``tlast``: the frame's data failed parity
``s_host_tvalid``            in    1      frames from software, without FCS
``s_host_tready``            out   1
``s_host_tdata``             in    64
``s_host_tkeep``             in    8
``s_host_tlast``             in    1
``s_axil_*``                 --    --     register port, 12-bit address, 32-bit data
``irq``                      out   1      level, an event is waiting and enabled
============================ ===== ====== ==================================================

``tkeep`` is all ones on every beat but the last of a packet, and on the last beat its ones
are contiguous from bit 0. The engine drives its outputs that way and expects its inputs
that way.

The top has these parameters. Tests and layout may use smaller values, and every rule below
holds for any size.

=================== ======= =================================================================
parameter           default meaning
=================== ======= =================================================================
``SESS_AW``         4       2\ :sup:`SESS_AW` sessions
``SBUF_AW``         8       send buffer words per session, 2\ :sup:`SBUF_AW` of 16 bytes
``DESC_AW``         6       descriptors per session
``RBUF_AW``         10      receive buffer words, shared, 2\ :sup:`RBUF_AW` of 16 bytes
``HOST_AW``         8       host FIFO words in each direction, 2\ :sup:`HOST_AW` of 16 bytes,
                            7 at least
``LQ_AW``           4       launch queue entries
``VRD_AW``          4       verdict FIFO entries
=================== ======= =================================================================

Message port
------------

A message is every beat up to and including the first beat with ``tlast``. Its fields are read
from ``s_app_tuser`` on its first beat.

====== ===== ================================================================================
bits   width field
====== ===== ================================================================================
15:0   16    tag, returned in the status record and compared with the verdict's tag
25:16  10    stated length in bytes, 1 to 512
26     1     speculative
27     1     reserved, ignored
31:28  4     session; only the low ``SESS_AW`` bits are used
====== ===== ================================================================================

The actual length is 8 times the number of beats before the last one plus the number of ones
in the last beat's ``tkeep``. A last beat whose ``tkeep`` is zero breaks the ``tkeep`` rule.

``s_app_tready`` is low during reset, in the first cycle after it, and while the launch queue
is full. It never falls
because a message is refused: a refused message is taken at one beat per cycle like any other.

Intake checks
~~~~~~~~~~~~~

At its first beat a message is checked in this order, and the first failure is its outcome:

#. STATE: the session is not in ESTABLISHED or CLOSE_WAIT, or its send enable bit is clear,
   or a close or abort of the session has been requested and not yet completed.
#. LENGTH: the stated length is 0 or above 512.
#. SPACE: the session's send buffer has fewer free words than ``ceil(length / 16)``, or its
   descriptor ring has no free descriptor.

At its last beat a message that passed these is refused with LENGTH when its actual length
differs from the stated length or its ``tkeep`` breaks the rule above. A message refused at
either point stores nothing, and the space it reserved is free again from the cycle after its
last beat. A refused message still takes its launch queue entry, so that its status record
keeps its place, and a refused speculative message still takes its verdict (see Verdicts).

An accepted message is stored in the session's send buffer from a word boundary, so it uses
``ceil(length / 16)`` words, and takes one descriptor. Both are freed when the message is
resolved without being sent, or when every byte of its segment has been acknowledged. Space
returns in message order within a session: a message's space is free at the latest
2\ :sup:`SESS_AW` + 8 cycles after it became freeable and the space of the session's message
before it was free, and never earlier than the cycle after it became freeable. A segment that
is acknowledged while it is being retransmitted, or just before (see Retransmission), becomes
freeable only once the retransmitted frame's last beat has been offered or the frame has been
withdrawn (see Close and reset), because its words are still being read.

Verdict port
------------

A verdict is one beat.

====== ===== ================================================================================
bits   width field
====== ===== ================================================================================
15:0   16    tag of the speculative message it decides
16     1     1 send, 0 drop
23:17  7     reserved, ignored
====== ===== ================================================================================

Verdicts
~~~~~~~~

The n-th verdict accepted after reset belongs to the n-th speculative message accepted after
reset, whatever the order in which they arrive and whatever happens to the message. Verdicts
are never dropped: one that arrives before its message waits in the verdict FIFO, and
``s_vrd_tready`` is low only while that FIFO is full, in reset and in the first cycle after it.

Every speculative message takes exactly one verdict when it is resolved. If its verdict is
already in the FIFO, it is taken then; otherwise the message owes a verdict, and the next
verdict accepted is discarded against it. Owed verdicts are counted, so several may be owed. A
verdict accepted in the very cycle in which a message resolves with the FIFO empty is that
message's, and is discarded at once; the message then owes nothing.

A verdict decides its message only when it is in time. Let ``T`` be the cycle in which the
last beat of the message's frame is first offered on ``m_mac`` (``m_mac_tvalid`` and
``m_mac_tlast`` high). The verdict is in time when it was accepted at or before cycle
``T − 2``. Then:

* a send verdict with the message's tag commits the frame;
* a drop verdict aborts it, outcome DROPPED;
* a verdict of either kind whose tag differs from the message's aborts it, outcome PAIRING,
  and raises the PAIRING event.

A drop verdict or a verdict with the wrong tag accepted at cycle ``v`` while its message waits
at the head stops any frame of that message from starting at ``v + 3`` or later.

A verdict accepted at ``T − 1`` or later is too late: the frame is aborted with outcome LATE,
and the verdict is taken against the message and discarded when it comes.

A speculative message whose verdict is in the FIFO while it waits at the head of the launch
queue is treated by that verdict. A drop verdict or a wrong tag resolves it without a frame
(DROPPED or PAIRING), ahead of the launch checks. A send verdict with the right tag lets it
leave like a plain message: with the verdict accepted at cycle ``v``, its first beat is
offered at the earlier of ``max(E + 4, v + 3)`` and ``max(E + 4, F + SPEC_DELAY)`` when the
MAC is idle and ready. The frame still commits or aborts by the rules above, and a verdict
accepted before its launch is always in time. A message is at the head of the launch queue
from its first beat when the queue holds nothing older.

Status port
-----------

Every message yields exactly one status record, in message order, whatever its outcome.

====== ===== ================================================================================
bits   width field
====== ===== ================================================================================
15:0   16    tag
19:16  4     session
23:20  4     outcome
24     1     speculative
31:25  7     zero
63:32  32    sequence number of the segment's first byte when SENT, otherwise zero
====== ===== ================================================================================

======= ========= ===============================================================================
code    outcome   meaning
======= ========= ===============================================================================
0       SENT      the frame was committed; the venue will receive the message
1       DROPPED   drop verdict
2       LATE      speculative frame aborted, no verdict in time
3       PAIRING   the verdict's tag differs from the message's
4       STATE     refused at intake, session not accepting data
5       LENGTH    refused, stated length out of range or actual length differs
6       SPACE     refused at intake, no buffer space or descriptor
7       WINDOW    refused at launch, the peer's window, the in-flight cap or the peer's MSS
8       PARITY    the send buffer failed parity when the frame was read; the frame was aborted
9       CLOSED    the session left ESTABLISHED and CLOSE_WAIT while the message was queued
======= ========= ===============================================================================

A record is written when its message resolves: at the last beat of its frame when it has one,
otherwise when it reaches the head of the launch queue and its fate is known. While
``m_sts_tready`` is low, records wait in a FIFO; when that FIFO cannot take the records of
the messages already launched, no further message is launched. Frames already started always
finish.

Transmit
--------

Launch order
~~~~~~~~~~~~

Frames leave one at a time, and the engine picks the next one in this order:

#. the message at the head of the launch queue, in message order across all sessions;
#. control frames of the sessions (ACK, SYN, FIN, RST, window probe), lowest session first;
#. retransmissions;
#. frames from ``s_host``.

Every waiting frame of a lower class counts the frames of higher classes handed to the framer
(see below) while it waits, a frame withdrawn later (see Close and reset) included. Its count
starts at one when a frame of a higher class handed over before the wait began was still
waiting for its first beat, and a frame handed over in the cycle a wait begins counts for it. A
frame whose count has reached 8 is due. A due frame goes before any further frame of a higher
class, the lowest class first when frames of several classes are due, and within a class due
frames go before the others. So a waiting frame sees at most 8 frames of higher classes leave
ahead of it, and a frame that is not due never goes ahead of a message that is free to leave.

A wait begins when session control raises the frame's request, or when its frame becomes
whole, as follows:

* an ACK owed at once: by ``t + 8`` of the segment that owes it (see Timers);
* a delayed ACK: at its deadline, ``ACK_DELAY`` cycles after it became owed;
* an ACK of either kind that a frame of the session carried (the frame took its ACK number
  after the ACK became owed) and that the frame then did not deliver because it ended
  unsent: in the cycle after that frame's ``T``;
* an ACK owed again because the pure ACK that answered took its ACK number before the ACK
  became owed: at the processing of that pure ACK's commit, by ``T + 8`` of it;
* a FIN: once the last message of the session in the launch queue has resolved, by 8 cycles
  after its status record;
* an RST or SYN owed by a command: by ``c + 8`` of the command; an RST owed by a segment or an
  expiry: with the session's move to CLOSED;
* a FIN sent again, a SYN sent again and a window probe: by 8 cycles after the expiry is
  taken, or after the walk that the expiry started ends when data is in flight;
* a retransmission: the retransmissions of a session wait together, from the expiry or third
  duplicate ACK that owes one while none is owed (by 8 cycles after the expiry is taken, or by
  ``t + 8`` of the segment that brings the third duplicate ACK), until the engine has handed
  over or read past the last segment it owes the session, or the session reaches CLOSED. A
  later expiry or fast retransmission of the same session meanwhile does not start a new wait;
* a host frame: from the cycle after its last beat is accepted on ``s_host``.

There are three exceptions to this order:

* A speculative message free to leave goes first even ahead of a due frame, whether it leaves
  at its launch cycle or earlier on its send verdict. A waiting frame that cannot end on the
  wire before the next such launch cycle (see the wire-time guard below) sees it leave too.
* A due frame that the wire-time guard keeps from being handed over holds back every other
  frame, messages included, until it can go. A due frame that fits the guard but cannot start
  yet (see Wire time and Transmit scheduling in the microarchitecture) does the same.
* The engine finds the segments to resend by reading a session's sent segments in order, one
  a cycle. Sessions with retransmissions owed take turns, one segment a turn, and sessions
  that are due go before the others. While a due session waits for its turn with no due turn
  under way, or a due turn has not yet decided the first segment it reads, the engine may hold
  back every frame but a due host frame, and never past the 8th cycle after the latest
  retransmission handed over or frame of a higher class that made a session due. A due turn
  that follows the one before it with no such hand-over in between holds nothing back, except
  that a hand-over in the cycle before a turn starts serves the turn after it too (the
  Retransmission walker section of the microarchitecture gives the exact rule). While a due
  turn reads past segments that need no resending, it holds nothing back.

While ``CONTROL`` bit 0 (transmit enable) is clear no frame starts; messages are still taken
and queued, and those that resolve without a frame still resolve. A message resolved without a
frame is not counted as a frame, and it holds the choice of the next frame for 2 cycles, so a
run of such messages at the head holds back every frame until it ends.

A plain message can launch from its complete cycle, ``E + 4`` where ``E`` is the cycle its last
beat was accepted. A speculative message can launch from the later of its complete cycle and
its launch cycle ``F + SPEC_DELAY``, where ``F`` is the cycle its first beat was accepted.
Before that the head is not free to leave, and another frame is handed to the framer only if
it would end on the wire by the later of the launch cycle and ``now + r + 4``, where ``r`` is
the number of beats of the head still to arrive. This is the wire-time guard. A frame's wire
time is ``ceil((max(B, 60) + 24) × MAC_RATE / 65536)`` cycles for a frame of ``B`` bytes,
which is 13 cycles for a pure ACK at the default rate.

The engine times the wire by MAC_RATE alone, never by ``m_mac_tready``, and adds each frame's
wire time when the frame is handed to the framer. It takes that time off again when the frame
is withdrawn before its first beat (see Close and reset). The MAC must take the first beat of a frame
no earlier than the wire time of the frame before, counted from the cycle it took that frame's
first beat, as a MAC running at MAC_RATE does. MAC_RATE must therefore not be set above the
MAC's time per byte. A MAC that takes frames sooner lets the count run ahead of the wire, and
the wire can then stay idle while frames are free to leave.

At launch a message is checked again, and the first failure resolves it without a frame:

#. CLOSED: the session is no longer in ESTABLISHED or CLOSE_WAIT.
#. WINDOW: ``snd_nxt + length > snd_una + snd_wnd``, or the bytes in flight
   (``snd_nxt − snd_una``) plus the length exceed the session's in-flight cap, or the length
   exceeds the peer's MSS. ``snd_nxt`` here includes the commit of every earlier message.

A message resolved without a frame is resolved at the earliest in the cycle after the message
before it resolved, with the session's state as it stands then. The commit of a message frame
is known at its ``T``, so a message of the same session as the message frame before it has its
first beat offered no earlier than that frame's ``T + 3``; the MAC's own end-of-frame time
(FCS, gap and preamble, 3.7 cycles at 25 Gb/s) covers it.

The launch order, the launch checks and the wire-time guard apply when a frame is handed to
the framer. That is 3 cycles before its first beat, or earlier while the frame before is on
the wire. A message is handed over early only when it is plain or its send verdict is known,
and a control, retransmission or host frame only if it ends on the wire within
``SPEC_DELAY + 1`` cycles of the hand-over. A message that arrives after the hand-over, or
becomes free to leave more than 3 cycles after it, waits behind the frame. A head that may not
leave yet (before its launch cycle, short of its payload, or before its session's ``T + 3``)
holds back no other class, except through the wire-time guard and, when it enters an empty
launch queue, in the cycle its first beat is accepted.

Targets, with the MAC idle and ready (the wire time of the frame before has passed) and
nothing ahead in the launch queue:

* a plain message's first frame beat is offered at exactly ``E + 4``, unless a due frame of
  another class goes first (see above);
* a speculative message's first frame beat is offered at exactly ``F + SPEC_DELAY`` when
  that is at or after ``E + 4``, whatever ACKs, retransmissions or host frames were queued
  around it;
* frames that are free to leave leave back to back: when the MAC can take the first beat of
  the next frame and that frame is free to leave, the beat is offered in that cycle, unless
  messages resolved without a frame held the choice, or a due frame held it as Launch order
  allows (a due retransmission turn, a due frame kept by the wire-time guard until it can
  go).

``m_mac_tvalid`` never falls inside a frame, except in reset.

Commit and abort
~~~~~~~~~~~~~~~~

A message frame commits at its last beat when it is plain, or when its verdict was in time,
sends, and carries the message's tag. Otherwise ``m_mac_tuser`` is high with ``m_mac_tlast``
and the MAC ends the frame with a bad FCS. Commit gives the segment the sequence numbers
``snd_nxt`` to ``snd_nxt + length − 1`` and advances ``snd_nxt`` by the length; abort leaves
``snd_nxt`` alone, so the next frame of the session reuses the same sequence number.

Frames
~~~~~~

Every frame is Ethernet II with IPv4 and TCP. The engine does not pad short frames and does
not send the FCS; the MAC does both.

================= ===============================================================================
field             value
================= ===============================================================================
destination MAC   session's remote MAC
source MAC        ``LOCAL_MAC``
EtherType         0x0800
version, IHL      0x45
DSCP, ECN         ``DSCP`` in bits 7:2, ECN zero
total length      20 + TCP header + payload
identification    a 16-bit counter, zero after reset, advanced by every frame the engine
                  builds, aborted frames included, but not by a frame withdrawn before its
                  first beat because its session entered or left CLOSED
flags, offset     0x4000 (DF)
TTL               ``TTL``
protocol          6
header checksum   computed
source IP         ``LOCAL_IP``
destination IP    session's remote IP
source port       session's local port
destination port  session's remote port
sequence number   ``snd_nxt`` (SYN: ISS; FIN: ``snd_nxt``; probe: ``snd_una − 1``)
ACK number        ``rcv_nxt``, zero on a SYN
data offset       5, or 6 on a SYN
flags             data: ACK PSH; pure ACK and probe: ACK; SYN: SYN; FIN: FIN ACK; RST: RST ACK
window            session's ``RCV_WND``
checksum          computed over the pseudo-header, header and payload
urgent pointer    zero
options           SYN only: MSS (kind 2, length 4) with ``LOCAL_MSS``
================= ===============================================================================

A retransmitted segment carries the bytes and sequence number it was first sent with, and the
current ACK number and window. Frames from ``s_host`` are sent as they are, and do not advance
the identification counter.

The ACK number of a frame is ``rcv_nxt`` as it stands when the frame's first beat is offered.
A segment whose last beat arrives on ``s_mac`` at cycle ``t`` and is accepted is counted in
``rcv_nxt`` from cycle ``t + 8``, and in no frame whose first beat is offered before
``t + 1``.

Receive
-------

``s_mac`` delivers a beat whenever it has one, up to one every cycle, and cannot be held
off. A frame whose first beat arrives while ``CONTROL`` bit 1 (receive enable) is clear is
ignored whole and not counted. A frame is checked in this order, and the first failure decides
its fate:

==== ================ ==================================================================== =========
#    check            failure                                                              fate
==== ================ ==================================================================== =========
1    MAC              ``s_mac_tuser`` set on the last beat                                 drop
2    EtherType        not 0x0800                                                           host
3    address          destination MAC neither ``LOCAL_MAC`` nor broadcast                  drop
4    IP header        version 4 with IHL 5, total length within the frame, not a fragment  drop
                      (MF clear and offset zero), destination ``LOCAL_IP``
5    IP checksum      wrong                                                                drop
6    protocol         not TCP                                                              host
7    TCP header       data offset 5 to 15 and within the total length                      drop
8    TCP checksum     wrong                                                                drop
9    session          no session with this remote IP, remote port and local port that is   host
                      not CLOSED
10   room             the segment has payload and the receive buffer has no room for the   drop
                      frame
==== ================ ==================================================================== =========

Drops are counted per cause (``DROP_MAC_ERROR`` to ``DROP_NO_ROOM`` in the register map). A
frame for the host that finds the receive-side host FIFO without room for the whole frame is
dropped and counted as ``DROP_HOST_FULL``. Bytes of the frame beyond the IP total length
(minimum-frame padding) are ignored. The MSS option is read on a SYN-ACK; other options are
skipped.

A frame that passes every check is a segment of its session and goes to session control,
which accepts it or drops it (``DROP_SEGMENT``) by the rules of Session control. The payload
of an accepted segment, less any bytes below ``rcv_nxt``, is delivered on ``m_rx`` as one
packet with the session in ``tdest``, realigned so that its first new byte is byte 0 of the
first beat. Packets leave in the order their segments arrived. While ``m_rx_tready`` is low the
receive buffer fills, and a segment that finds no room is dropped whole (``DROP_NO_ROOM``);
the peer retransmits it.

A segment with 2,048 or more bytes of payload is dropped for room whatever the buffer holds.
Room is counted in 16-byte words. A segment with payload takes
``ceil((14 + IP total length) / 16)`` words, counted from its frame's first byte, and one word
of the buffer is always kept empty, so at most 2\ :sup:`RBUF_AW` − 1 words hold segments. Words
are freed in the order the segments arrived: a delivered segment's words are free again no
later than the cycle after its packet's last beat is taken on ``m_rx``, and a segment that
session control drops is freed once every earlier segment is. A segment finds no room when its
words do not fit beside the words held while it arrives.

Session control
---------------

A session is opened by software and is always the active opener.

Open
~~~~

The open command, accepted only in CLOSED, sends a SYN with sequence number ``ISS`` and the
MSS option, and moves to SYN_SENT with ``snd_una = ISS``; ``snd_nxt`` becomes ``ISS + 1`` when
the SYN frame has been sent, and SND_NXT reads its old value until then. A SYN-ACK whose ACK
number is ``ISS + 1`` and equals ``snd_nxt`` moves the session to ESTABLISHED with
``rcv_nxt = seq + 1``, ``snd_una = ISS + 1``, the peer's window and MSS (536 when the option
is absent), sends an ACK at once and raises the OPENED event. A SYN-ACK judged before the SYN
has been sent (its ACK is judged at ``t + 4``, see Where requests meet) is dropped, unless
``snd_nxt`` still holds ``ISS + 1`` from before the open, in which case it opens the session
and a SYN not yet handed over is not sent. The SYN runs the retransmission timer from
``RTO_INIT``: each expiry sends the SYN again and doubles the timeout up to ``RTO_MAX``, and
the expiry that brings the count of expiries to ``RETRY_MAX`` sends nothing, returns the
session to CLOSED and raises OPEN_FAILED (a ``RETRY_MAX`` of 0 acts as 1). So ``RETRY_MAX``
SYNs are sent in all. A segment in SYN_SENT that is not such a SYN-ACK is dropped; an RST with
the ACK flag whose ACK number is ``ISS + 1`` and equals ``snd_nxt`` closes the session with
OPEN_FAILED.

Each open starts a new incarnation of the session. A message accepted before it and still
queued resolves with CLOSED at launch, never on the new connection. An RST still owed from
the previous incarnation is not sent after the open. Every other frame of the previous
incarnation that had not offered its first beat when the session reached CLOSED was withdrawn
then (see Close and reset), so no frame of it leaves after the open, and every frame carries
the ACK number of its own incarnation.

Data
~~~~

In ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2, a segment with payload is acceptable when its
first sequence number is at or below ``rcv_nxt`` and its end beyond it (sequence comparisons
are modulo 2\ :sup:`32`). A segment without payload is acceptable when its sequence number
equals ``rcv_nxt``; it delivers nothing. A segment without the ACK flag is never acceptable in
these states (RFC 9293). The ACK number and window of a segment are used only
when the segment is acceptable. A segment in SYN_SENT that is not the expected SYN-ACK, and
every other unacceptable segment, is dropped by session control and counted as
``DROP_SEGMENT``. Its new bytes are delivered and ``rcv_nxt`` advances past them. An ACK is then
owed: it rides on any frame of the session whose first beat is offered within ``ACK_DELAY``
cycles, and otherwise a pure ACK is launched when ``ACK_DELAY`` cycles have passed. A segment
that starts beyond ``rcv_nxt`` is dropped and answered at once with a duplicate ACK. A segment
that ends at or below ``rcv_nxt`` is dropped and ACKed at once.

An ACK is acceptable when ``snd_una < ACK ≤ snd_nxt``. It advances ``snd_una``, takes the
peer's window, takes an RTT sample (RFC 6298 with Karn's rule, between ``RTO_MIN`` and
``RTO_MAX`` ticks) and restarts the retransmission timer, or stops it when nothing is in
flight. An ACK equal to ``snd_una`` updates the window; with data in flight and no payload,
the third in a row resends the oldest unacknowledged segment. An ACK beyond ``snd_nxt`` is
dropped and answered at once with an ACK.

An ACK owed at once has its first beat offered at most 12 cycles after the last beat of the
segment that owes it, when the MAC is idle and ready, the launch queue is empty and no other
frame waits. This holds for the duplicate ACK, the answer to an ACK beyond ``snd_nxt``, the
ACK of an old segment or of a SYN-ACK, and the challenge ACK and the ACK of a FIN (see Close
and reset).

An ACK below ``snd_una`` is an old duplicate: its ACK number and window are ignored, and the
segment's payload is judged by the rules above. The window is taken from any acceptable
segment without RFC 9293's check of SND.WL1 and SND.WL2, so a reordered old ACK can reopen a
window that the peer has since closed; the venue then trims or drops what does not fit, and
the engine sends it again.

There is no congestion window, on purpose: the sessions run over dedicated cross-connects,
and the in-flight cap bounds each session instead. This departs from RFC 5681 and RFC 9293's
congestion control. For the same reason no timestamps are used: a segment that stays in the
network long enough for the 32-bit sequence space to wrap (about 1.4 s at 25 Gb/s) would be
taken as new, and the cross-connects hold no segment that long.

Retransmission
~~~~~~~~~~~~~~

One retransmission timer per session serves data, the FIN, the SYN and window probes. Its
timeout ``RTO`` starts at ``RTO_INIT`` with each open. The timer starts when a message frame
or the FIN commits while it is not running, restarts with ``RTO`` when an acceptable ACK
advances ``snd_una`` while data or the FIN remain in flight, and stops when everything sent
is acknowledged.

A retransmission is being sent from its hand-over to the framer (see Launch order), up to one
frame before its first beat, to its last beat. A segment acknowledged in that time is still
resent. At the hand-over an ACK counts only from 9 cycles after its last beat, so a segment
acknowledged just before it may be resent too.

Round-trip time is measured on one segment at a time, in ticks: the first message frame
that commits while none is being timed is timed until an acceptable ACK covers its last
byte. A measurement is dropped when the session retransmits anything (Karn's rule): when a
retransmitted segment's last beat is offered on ``m_mac``, or a FIN or SYN is sent again. An
expiry alone does not drop it, because its walk may find everything acknowledged before it
sends. An ACK that takes effect while a retransmission of the session is being sent gives no
sample either. A
sample ``R`` updates ``SRTT`` and ``RTTVAR`` as RFC 6298 section 2 says (the first sample sets
``SRTT = R``, ``RTTVAR = R/2``; later ones use alpha 1/8 and beta 1/4), and ``RTO`` becomes
``SRTT + max(1, 4 × RTTVAR)`` held between ``RTO_MIN`` and ``RTO_MAX``.

On an expiry with data or the FIN in flight the count of expiries goes up by one. The expiry
that brings it to ``RETRY_MAX`` sends RST, moves the session to CLOSED and raises
RETRY_RESET. Any other expiry doubles ``RTO`` (up to ``RTO_MAX``), restarts the timer, and
sends again every sent, unacknowledged segment of the session, in order, each with the bytes
and sequence number it was first sent with and the current ACK number and window, and then
the FIN when it was sent and is unacknowledged. The segments resent are those below
``snd_nxt`` as it stood at the expiry. Any segment of the session that passes every receive
check clears the count.

With data in flight, the third ACK in a row equal to ``snd_una`` without payload resends the
oldest segment unacknowledged at the retransmission's hand-over once, without touching the
timer or ``RTO``; the count of duplicates then starts again, and an ACK that advances
``snd_una`` clears it. Only a segment below ``snd_nxt`` as it stood at the third duplicate ACK
is resent this way, so when the peer has acknowledged all of them by the hand-over nothing is
resent. A duplicate is an acceptable segment without payload (a bare FIN included) whose ACK
is ``snd_una`` while data other than the FIN is in flight, in any state that takes ACKs; a
segment with payload and a dropped segment leave the count alone. When a fast retransmission
is owed while an expiry's walk waits, is parked or is under way, or an expiry comes while a
fast retransmission is owed, one walk serves both and the fast retransmission is no longer
owed. The walk goes on in order from where it stands (a walk that has not started yet, from
the oldest unacknowledged segment), resends the unacknowledged segments below the expiry's
``snd_nxt``, and resends at least one segment after the fast retransmission became owed: when
it would otherwise end with nothing more resent, it resends the next unacknowledged segment,
wherever it lies, or the oldest unacknowledged one when it has read past them all (nothing
when every segment has been acknowledged). An expiry with only the FIN in flight sends the FIN
again and nothing else. The SYN-ACK leaves ``RTO`` as the SYN's expiries doubled it, until the
first RTT sample.

When the peer's window is zero in ESTABLISHED or CLOSE_WAIT with nothing in flight, the
timer runs for window probes: each expiry sends a probe, a zero-length segment at
``snd_una − 1`` that the peer must answer, doubles ``RTO`` up to ``RTO_MAX`` and counts like
any expiry, so probes go on while the peer answers and only silence reaches ``RETRY_MAX``.
The probe timer stops when the window opens; a probe already owed is still sent. An answer
to a probe that leaves the window at zero clears the count but does not restart the timer.
Probes go on while a close waits for queued messages, and a probe owed when the FIN commits
is still sent.

Retransmitted data segments are counted per session (``CNT_SESSION`` + 4); SYNs, FINs and
probes sent again are not.

Close and reset
~~~~~~~~~~~~~~~

The close command in ESTABLISHED or CLOSE_WAIT stops the session taking messages at once
(STATE at intake) and sends FIN once every message of the session already in the launch
queue has resolved. The FIN carries sequence number ``snd_nxt`` and advances it by one; a FIN
sent again carries ``snd_nxt − 1``. From ESTABLISHED the session goes to FIN_WAIT_1, then
FIN_WAIT_2 on the ACK of the FIN, TIME_WAIT on the peer's FIN, and CLOSED after
``TIME_WAIT`` ticks with the CLOSED event. FIN_WAIT_2 has no time limit. A peer FIN in
ESTABLISHED moves to CLOSE_WAIT with PEER_FIN; the close command then sends FIN (LAST_ACK,
CLOSED with the CLOSED event on its ACK). A peer FIN in FIN_WAIT_1 moves to CLOSING, or
straight to TIME_WAIT when the same segment acknowledges our FIN; CLOSING moves to TIME_WAIT
on the ACK of our FIN. The close command in SYN_SENT moves to CLOSED with the CLOSED event and
sends nothing. In other states it is ignored.

A peer FIN is taken when the segment is acceptable and its payload, if any, ends at
``rcv_nxt`` once taken; it advances ``rcv_nxt`` by one and is ACKed at once. A FIN the session
has already taken (a retransmission of it) is ACKed again. In CLOSE_WAIT, LAST_ACK,
CLOSING and TIME_WAIT a segment with new payload is dropped and ACKed.

The abort command in any state but CLOSED moves the session to CLOSED at once with the
ABORTED event, and sends RST (sequence number ``snd_nxt``) unless the state was SYN_SENT. A
message of the session still queued at that point resolves with CLOSED, and so does one
queued when the session leaves ESTABLISHED and CLOSE_WAIT by any other path. A frame of the
session other than an RST that has been handed to the framer (see Launch order) and has not
offered its first beat when the session reaches CLOSED, by any path, is withdrawn unsent. A
message frame withdrawn so resolves with CLOSED, as a message still queued does. An RST is
withdrawn likewise when the session leaves CLOSED before its first beat. A frame that has
offered its first beat runs to its last beat. The status record of a withdrawn message follows
those of the messages handed over before it. A withdrawn retransmission is not counted in
``CNT_SESSION`` + 4 and drops no RTT measurement.

In a synchronized state an RST whose sequence number equals ``rcv_nxt`` closes the session
with PEER_RST and sends nothing. An RST elsewhere in the window (``rcv_nxt`` < seq <
``rcv_nxt + RCV_WND``), and any SYN, get a challenge ACK at once (RFC 5961). Other RSTs are
dropped. An RST in CLOSED is dropped.

A session that a parity error resets (see Parity) moves to CLOSED, sends RST unless it was in
SYN_SENT, and raises the PARITY event.

Once CLOSED, every resolved message of the session gives back its buffer space whether or not
it was acknowledged. A message accepted before an open gives back its space once it is
resolved, whenever that is, and is never resent on the new connection.

Timers
~~~~~~

A segment whose last beat arrives at ``t`` takes effect on the session's ``snd_una``, window,
peer MSS and state, as the launch and intake checks see them, from a cycle in ``t + 1`` to
``t + 8``. A command takes effect likewise from a cycle in ``c + 1`` to ``c + 8``, where ``c`` is
the cycle by which the register port has accepted both the address and the data of its write.

Timers count ticks of ``PRESCALE + 1`` cycles. Each session's timers are examined once every
2\ :sup:`SESS_AW` cycles, and an expiry is taken within 2\ :sup:`SESS_AW` + 8 cycles of the
tick at which it falls due; its frames, state change and event follow from 3 cycles after
that. A timer starts when the commit of the frame that starts it is processed, so the SYN's
timer starts when the SYN has been sent, not at the open command, and nothing times a SYN that
transmit enable holds back. Likewise the session shows FIN_WAIT_1 or LAST_ACK from a cycle
in ``T + 1`` to ``T + 8`` of its FIN frame, and ESTABLISHED or CLOSE_WAIT with intake closed
until then.

RTT samples are whole ticks, from the tick count when the timed frame's commit is processed
to the one when the covering ACK is, saturated at 65,535. ``SRTT`` and ``RTTVAR`` are kept in
whole ticks and every division rounds down: the first sample sets ``SRTT = R`` and
``RTTVAR = floor(R / 2)``; a later one sets ``RTTVAR = floor((3 × RTTVAR + |SRTT − R|) / 4)``
with the old ``SRTT``, then ``SRTT = floor((7 × SRTT + R) / 8)``. ``RTO`` is
``SRTT + max(1, 4 × RTTVAR)``, raised to ``RTO_MIN`` and then lowered to ``RTO_MAX``, so
``RTO_MAX`` wins when the two limits cross.

Drops by session control are counted as ``DROP_SEGMENT`` except an RST that closes the
session (PEER_RST, or OPEN_FAILED in SYN_SENT); a challenged RST or SYN and an RST outside
the window are counted. A parity reset of a session that is already CLOSED changes nothing
and raises no event. A retransmission aborted by a parity error is not counted in
``CNT_SESSION`` + 4.

Host frames
-----------

A received frame whose fate is host (see Receive) goes to ``m_host`` whole, every byte as it
arrived, padding included, in arrival order, and only once its last beat has arrived and its
checks are done. The receive-side host FIFO holds 2\ :sup:`HOST_AW` words of 16 bytes; a
frame takes ``ceil(bytes / 16)`` words, and one that finds no room for all of them beside the
frames held is dropped whole and counted as ``DROP_HOST_FULL``. ``CNT_HOST_RX`` counts frames
whose last beat ``m_host`` has taken.

A frame from ``s_host`` is 14 to 1,514 bytes, Ethernet without the FCS, and is sent exactly as
given, as the lowest launch class, once all of it is in the transmit-side host FIFO. The MAC
pads it. ``s_host_tready`` is low in reset, in the first cycle after it, and while the FIFO has
no word free. A frame longer than 1,514 bytes is taken to its end and dropped whole, and
``CNT_HOST_TX_DROP`` counts it. ``CNT_HOST_TX`` counts frames whose last beat the MAC has
taken.

Parity
------

Every word of the send buffer, the receive buffer, the descriptor RAM and both host FIFOs
carries parity, checked when it is read. A failure is recorded in PARITY and STATUS bit 2, and
has this outcome:

================================== ==========================================================
word that failed                   outcome
================================== ==========================================================
send buffer, read for a message    the frame is aborted (bad FCS), status PARITY, PARITY
                                   event for the session
send buffer, read for a            the frame is aborted (bad FCS) and the session is reset
retransmission
descriptor RAM                     the session is reset; the descriptor's buffer words stay
                                   taken until the engine is reset
receive buffer                     the packet is delivered with ``m_rx_tuser`` set on its last
                                   beat and the session is reset
receive-side host FIFO             the frame is delivered with ``m_host_tuser`` set on its last
                                   beat, PARITY event with session 0
transmit-side host FIFO            the frame is sent with a bad FCS, PARITY event with session 0
length word of a host FIFO         the frame and every whole frame held behind it are dropped
                                   uncounted, PARITY event with session 0; frames written later
                                   are unaffected
================================== ==========================================================

On the transmit side a frame is held, and dropped with the others, once its last beat was
accepted two cycles or more before the cycle its failing length word is read.

A session reset by parity is closed as the abort command closes it, with the PARITY event
instead of ABORTED. The delivery-command RAM of the receive path carries no parity.

Where requests meet
-------------------

======================================================= ============================================
meeting                                                 outcome
======================================================= ============================================
close or abort command while a message of the session   close: the message is launched or resolved
is queued                                               first, FIN follows. Abort: CLOSED
ACK arriving while the framer commits a frame of the    the ACK is judged against ``snd_nxt`` as it
same session                                            stands 4 cycles after the ACK's last beat
                                                        arrived (``t + 4``)
retransmission walk meeting a newly committed message   the walk sends the segments below the
and a reclaim                                           ``snd_nxt`` it read at expiry; a reclaimed
                                                        segment is not resent
verdict in the last cycles before the deadline          in time at ``T − 2`` or earlier, LATE from
                                                        ``T − 1``
peer RST while a frame of the session is on the wire    the frame finishes; its status stands
reset with a frame half sent                            ``m_mac_tvalid`` falls at once; the MAC
                                                        ends the frame as an underrun
======================================================= ============================================

Reset
-----

There is one reset domain. In reset no port accepts a transfer and every output ``tvalid`` is
low. Reset clears every session to CLOSED, empties every buffer, queue and FIFO, zeroes the
owed-verdict count and the counters, and returns every register to its reset value; nothing
survives it, not the configuration of the sessions nor a frame half received, which is lost
uncounted. The first cycle after reset accepts no transfer either. A frame half sent on
``m_mac`` stops with its ``tvalid`` low, and the MAC ends it as an underrun.

Registers
---------

The reset passes through a two-stage synchronizer, so the engine leaves reset two cycles after
``rst_n`` rises: with edge 1 the first clock edge that samples ``rst_n`` high, the engine is
in reset through edge 2, and the cycle that ends at edge 3 is the first cycle after reset. The
register port takes an access offered in the first cycle after reset no later than in the
third cycle after reset (edge 5). A read of an unmapped address
returns zero with OKAY, and a write to it or to a read-only register is ignored with OKAY. A
write changes only the bytes whose ``s_axil_wstrb`` bit is set. A read of COMMAND returns zero,
and a write to it takes effect only when the value written is 1, 2 or 3. Bytes whose strobe is
clear count as zero.

A counted event is in its counter from at most 8 cycles after it: a received frame's last
beat on ``s_mac``, a message's resolution (its status record may still wait for ``m_sts``), a
frame's last beat taken on ``m_mac`` or ``m_host``. A read returns the count as it stood in the
cycle after its address was taken.
MAC addresses are split with bytes 0 and 1 (first on the wire) in bits 15:0 of ``_HI``, byte
0 in bits 15:8, and bytes 2 to 5 in ``_LO``, byte 2 in bits 31:24. IP addresses have their
first octet in bits 31:24.

============ ================ ==== ===============================================================
address      name             type description
============ ================ ==== ===============================================================
0x000        ID               RO   0x53504F45
0x004        CONTROL          RW   bit 0 transmit enable, bit 1 receive enable, both clear after
                                   reset; bit 2 writes clear the sticky status bits and the
                                   PARITY record, and reads zero
0x008        STATUS           RO   bit 0 event waiting, bit 1 event lost, bit 2 parity error
0x00C        PARITY           RO   last parity error: RAM 3:0 (1 send buffer, 2 receive buffer,
                                   3 descriptors, 4 host FIFO), word address 31:8 (for the host
                                   FIFOs bit 31 set on the transmit side, and for a length word
                                   the address of its frame's first word); when RAMs fail in one
                                   cycle the lowest RAM code is kept
0x010        LOCAL_MAC_HI     RW   16 bits
0x014        LOCAL_MAC_LO     RW
0x018        LOCAL_IP         RW
0x01C        IP_CFG           RW   TTL 7:0 (64), DSCP 13:8 (0)
0x020        SPEC_DELAY       RW   8 bits, 32 after reset
0x024        ACK_DELAY        RW   16 bits, cycles, 480 after reset
0x028        PRESCALE         RW   16 bits, 479 after reset
0x02C        RTO_INIT         RW   16 bits, ticks, 1,000 after reset
0x030        RTO_MIN          RW   16 bits, ticks, 200 after reset
0x034        RTO_MAX          RW   16 bits, ticks, 60,000 after reset
0x038        RETRY_MAX        RW   4 bits, 8 after reset
0x03C        TIME_WAIT        RW   16 bits, ticks, 1,000 after reset
0x040        MAC_RATE         RW   16 bits, cycles per byte in units of 1/65,536, 10,066 after reset
0x044        LOCAL_MSS        RW   16 bits, 1,460 after reset
0x048        EVENT            RO   pops the event FIFO: bit 31 valid, session 11:8, code 3:0
0x04C        IRQ_ENABLE       RW   bit 0
0x100        CNT_OUTCOME      RO   10 counters, one per outcome, at 0x100 + 4 × code
0x140        CNT_DROP         RO   9 counters, one per drop cause, at 0x140 + 4 × cause
0x180        CNT_HOST_RX      RO   frames delivered on ``m_host``
0x184        CNT_HOST_TX      RO   frames sent from ``s_host``
0x188        CNT_PAIRING      RO   PAIRING outcomes; a wrong-tag verdict discarded against a
                                   message already resolved is not counted
0x18C        CNT_HOST_TX_DROP RO   frames from ``s_host`` longer than 1,514 bytes, dropped
0x200        CNT_SESSION      RO   per session at 0x200 + 16 × session: messages sent (+0),
                                   segments retransmitted (+4), segments received (+8), the
                                   last counting every frame that passed every receive check
                                   as a segment of the session
0x400        SESSION          --   per session block at 0x400 + 64 × session, below
============ ================ ==== ===============================================================

Registers of a session block, at offsets from its base. Configuration (offsets 0x00 to 0x1C)
is written while the session is CLOSED; a write in another state is ignored. Configuration is
zero after reset, except INFLIGHT.

====== ============== ==== =========================================================================
offset name           type description
====== ============== ==== =========================================================================
0x00   CFG            RW   bit 0 send enable
0x04   REMOTE_MAC_HI  RW   16 bits
0x08   REMOTE_MAC_LO  RW
0x0C   REMOTE_IP      RW
0x10   PORTS          RW   local port 31:16, remote port 15:0
0x14   ISS            RW   initial sequence number
0x18   RCV_WND        RW   16 bits, the window we advertise
0x1C   INFLIGHT       RW   16 bits, bytes in flight at most, 0xFFFF after reset
0x20   COMMAND        WO   1 open, 2 close, 3 abort; a command the state does not take is ignored
0x24   STATE          RO   state 3:0
0x28   SND_UNA        RO
0x2C   SND_NXT        RO   0 after reset
0x30   RCV_NXT        RO
0x34   WINDOW         RO   peer window 15:0, peer MSS 31:16
====== ============== ==== =========================================================================

=========== ====== ================================================================
state       code   meaning
=========== ====== ================================================================
CLOSED      0      no connection
SYN_SENT    1      SYN sent, waiting for the SYN-ACK
ESTABLISHED 2      data in both directions
FIN_WAIT_1  3      our FIN sent
FIN_WAIT_2  4      our FIN acknowledged
CLOSING     5      both FINs sent, ours not yet acknowledged
TIME_WAIT   6      waiting ``TIME_WAIT`` ticks
CLOSE_WAIT  7      peer's FIN received
LAST_ACK    8      our FIN sent after the peer's
=========== ====== ================================================================

Events go into a 16-entry FIFO as ``{session, code}``; an event that finds it full is lost and
sets STATUS bit 1. ``irq`` is high while the FIFO is not empty and ``IRQ_ENABLE`` bit 0 is set.

====== ============= =======================================================================
code   event         raised when
====== ============= =======================================================================
1      OPENED        the session reached ESTABLISHED
2      OPEN_FAILED   the SYN went unanswered ``RETRY_MAX`` times, or an RST answered it
3      PEER_FIN      a FIN moved the session to CLOSE_WAIT
4      CLOSED        an orderly close ended
5      PEER_RST      an RST at ``rcv_nxt`` closed the session
6      RETRY_RESET   ``RETRY_MAX`` expiries without an answer reset the session
7      PAIRING       a verdict's tag differed from its message's
8      PARITY        a RAM word failed parity (see PARITY)
9      ABORTED       software's abort closed the session
====== ============= =======================================================================
