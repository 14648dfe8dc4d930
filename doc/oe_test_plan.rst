Order-entry engine test plan
============================

We verify the order-entry engine (``sptr_oe``) at the top level, through its ports only. The
testbench (``dv/oe/tb``) drives messages, verdicts, register accesses and the venues' frames,
takes frames, status records and received payload, and compares everything with the C
reference model of ``dv/oe/model`` over DPI. The model and the tests are written from the
engine's interface specification. The model also plays the venues, one RFC 9293 peer per
session, and decodes every frame with its own header and checksum code. Every test runs in
the simulator with the bound checkers of ``dv/checkers/checkers_oe.f`` and with assertions on.

The suite is the ``oe`` suite of ``make test-sim`` (``dv/oe/tb/tests.list``). One test runs
with ``make test-sim ONLY=oe:NAME``.

Testbench
---------

============== ===================================================================================
part           behaviour
============== ===================================================================================
message source one message per ``s_app`` packet, session, speculative flag, stated length and tag
               in ``tuser``, lengths 1 to 512, idle cycles between and inside messages, long
               stalls before a chosen beat, lengths and ``tkeep`` that break the port rules
verdict source one verdict per speculative message, in message order, at a fixed latency from the
               message's first beat (offered, so verdicts run ahead when ``s_app`` is held
               off), at once, at an offset from the frame's ``T``, or after the message's
               status record; a wrong tag on demand
status sink    ``m_sts`` ready, random or held off
MAC            takes a frame's first beat only when the previous frame's wire time
               ``ceil((max(B, 60) + 24) × MAC_RATE / 65536)`` has passed since it took that
               frame's first beat, and beat ``i`` of a frame no earlier than
               ``floor(i × 8 × MAC_RATE / 65536)`` cycles after the first; passes every beat to
               the model, which discards aborted frames and hands the others to the venue
receive side   the venue's frames on ``s_mac`` back to back at one beat per cycle, with gaps, or
               held back until a chosen cycle, with the MAC error flag on demand; the venue's
               impairments per session and direction (loss, duplication, reordering,
               corruption, MAC errors, a one-shot loss of the next frames, silence, unanswered
               probes, an RST or SYN on demand, one stray segment that session control must
               drop and answer at once); frames for the host made by the model and driven
               ahead of the venues' frames
``m_rx`` sink  ready, random or held off
``m_host``     ready, random or held off
``s_host``     frames of any length with idle cycles before them, every beat to the model
register port  AXI4-Lite reads and writes; every accepted write and every read goes to the
               model, and a read of ``EVENT`` is judged as an event
parity         one stored bit flipped in a word of the send buffer, the receive buffer, the
               descriptor RAM (either copy or both), a host FIFO or the transmit-side host
               FIFO's lengths, through the RAM wrappers' arrays
============== ===================================================================================

Checks common to every test
---------------------------

The scoreboards apply these checks in every test, so the test table lists only what a test
adds:

* every status record equal to the model's, in message order, with its tag, session and
  speculative flag, and a sequence number only when SENT
* a SENT record's sequence number continues its session's previous SENT message exactly
* every speculative outcome consistent with its own verdict, the n-th accepted verdict: SENT
  only with a send verdict of the right tag, DROPPED only with a drop verdict of the right
  tag, PAIRING only with a wrong tag
* every message frame found by its session and payload, and its fate recomputed from its
  verdict's acceptance cycle against ``T − 2``: the bad-FCS flag and the record must agree
* STATE for every message on a session known to be closed, LENGTH for every stated or actual
  length or ``tkeep`` that breaks the rules on a session known to be open
* SPACE exactly when the ports show it: a message's words and descriptor are taken as free
  no earlier than the cycle after it became freeable (its frame's ``T`` when aborted, the
  venue segment whose ACK covers it when SENT, its first beat otherwise) and no later than
  2\ :sup:`SESS_AW` + 8 cycles after that and after the message before it, with its status
  record bounding a resolution without a frame. A SENT segment whose ACK came before the
  last beat of a resend of it is freeable only from that last beat. A message of an earlier
  incarnation is freeable once it is resolved and the session has been closed, even when its
  frame ends after the open. A message refused with SPACE while every
  earlier one could be free, or accepted while they could not, fails. A refusal that fails
  only if no resend of a segment is still to come is judged again once the frame after the
  latest hand-over such a resend could have has ended, and one still open at the end fails. Tests with receive
  drops (backpressure, rx_overflow, rx_mac_error, enables) skip this check, because a dropped
  segment's ACK is not taken.
* every frame's headers and checksums, checked by the model's decoder and again by the
  testbench (addresses, fixed fields, TTL, window, both checksums, no padding)
* every message frame at its session's ``snd_nxt`` as the committed frames before it give
  it, so an aborted frame's sequence number is reused, and a SENT record at its frame's
  sequence number
* at the end, each venue's received stream equal to the concatenation of its session's SENT
  messages, in order, once
* ``m_rx`` byte for byte against the venue's bytes at their sequence numbers, in order, once,
  and at the end every byte the venue sent delivered
* ``m_rx`` packets in the arrival order of their segments across sessions: the segment that
  holds a packet's first byte arrived after the segment of the packet before
* every segment that session control would accept and that is never delivered must have
  lacked room: its words beside every word that could still be held when its first beat came
  (a delivered segment's words until the cycle after its packet's last beat, a segment dropped
  by session control until every earlier one is free) exceed 2\ :sup:`RBUF_AW` − 1. The
  other direction, a segment taken without room, is not checked.
* AXI4-Stream rules on every port (``tvalid`` held until ``tready``, data stable), ``tkeep``
  rules on ``m_mac`` and ``m_rx``, ``m_mac_tvalid`` never low inside a frame
* in reset, no port ready or valid, and ``m_mac_tvalid`` low from the first edge of a reset
  that cuts a frame
* every register read inside the values the model allows at its cycle, every ``EVENT`` read
  against the model's events
* every ``m_host`` frame byte for byte against the oldest frame whose fate was host, and every
  ``s_host`` frame of up to 1,514 bytes on ``m_mac`` byte for byte, in order, with a good FCS
* venue frames with a wrong checksum are no segments: they are kept out of the received
  stream and the segments-received count
* a cycle watchdog (20,000 cycles without progress) and a cycle limit in every test; the
  wait for traffic to settle at the end fails after 200,000 cycles without a byte
  acknowledged or delivered either way, or 2,000,000 in all

Each test prints its target figures where it measures them, the cover points it hit, and one
summary line (``TEST PASSED`` or ``TEST FAILED``). Any mismatch is an ``$error``.

Tests
-----

The review column names the rows of the design review table whose failing case the test
builds.

.. list-table::
   :header-rows: 1
   :widths: 18 62 10

   * - test
     - scenario and what it adds
     - review
   * - open_all
     - Reset values of the main registers and of a session's configuration, then all 16
       sessions opened (SYN, SYN-ACK, ACK),
       each with its OPENED event, ESTABLISHED, ``SND_NXT``, ``SND_UNA``, ``RCV_NXT`` and
       ``WINDOW`` as the handshake gives them, an empty event FIFO and ``irq`` low after, and a
       plain and a speculative message on every session.
     -
   * - plain_spec_random
     - Plain and speculative messages on all sessions at random, random lengths and idle
       cycles, verdicts at once, at 48 cycles or at random latencies, some drops, venue
       reports. Also run at 4 sessions with 4-entry launch queue and verdict FIFO, 1 KB send buffers and 8 descriptors.
     -
   * - lengths
     - Lengths 1, 2, 7 to 9, 15 to 17, 63 to 65, 255 to 257 and 504 to 512, plain and
       speculative, all SENT; then stated lengths of 0, above 512, longer and shorter than the
       data, ``tkeep`` broken on a middle or last beat and a last beat without a byte, each
       refused with LENGTH and
       followed by a good message.
     -
   * - window
     - A peer MSS of 100 bytes, an in-flight cap of 300 bytes and a peer window of 400 bytes,
       each with messages on both sides of the limit (WINDOW), then random traffic around them.
     -
   * - reports
     - Venue reports of random sizes on all sessions between orders, with changing venue ACK
       delays.
     -
   * - backpressure
     - Random backpressure on ``m_sts`` and ``m_rx`` and 400-cycle hold-offs of both, with
       orders and reports.
     -
   * - rx_overflow
     - ``m_rx`` held off for 3,000 cycles at a time while the venues send reports, so the
       receive buffer fills and segments are dropped for room and retransmitted. Fails unless
       ``DROP_NO_ROOM`` counts a drop.
     -
   * - rx_mac_error
     - Venue frames ending with the MAC error flag, dropped by the engine and retransmitted
       by the venue.
     -
   * - counters
     - Mixed traffic with SENT, DROPPED, LATE, PAIRING, STATE and LENGTH outcomes and venue
       reports, then every outcome counter, the pairing counter, each session's messages
       sent and segments received, and the MAC-error and no-room drop counters read against
       what the ports showed. The other drop counters are printed.
     -
   * - enables
     - Transmit disabled: messages are still taken, no frame starts (ACKs owed meanwhile
       included), and the held messages are SENT once it is enabled again. Receive disabled:
       venue segments arriving then must never be delivered (the venues retransmit them
       after the window).
     -
   * - reset_mid
     - Three resets in traffic (mid-message, mid-frame, records owed), a register read
       offered in the first cycle after each that must be taken by the third, a write and
       read-back, all sessions CLOSED, then reopened.
     -
   * - deadline_sweep
     - One speculative message at a time, its verdict placed from ``T − 6`` to ``T + 2``;
       verdicts up to ``T − 2`` decide, from ``T − 1`` the message is LATE. Fails unless
       verdicts land at ``T − 3``, ``T − 2`` and ``T − 1``. Also run at 4 sessions.
     -
   * - verdict48
     - Verdicts 48 cycles after the message's first beat, as the gate answers, with
       ``SPEC_DELAY`` 48: no message may be LATE.
     -
   * - e1_sts_held
     - ``m_sts`` held off while verdicts run ahead of their messages, the launch queue fills
       and ``s_app_tready`` falls; then released. Fails unless verdicts were accepted before
       their messages. Also run with a 4-entry launch queue and verdict FIFO.
     - E1
   * - e1_late_after
     - Verdicts that arrive after their message has resolved LATE, mixed with verdicts in
       time; the model must owe none at the end.
     - E1
   * - e1_refused_spec
     - Speculative messages refused with STATE (a closed session), LENGTH and SPACE (a venue
       that acknowledges late), each taking its verdict. Fails unless all three occur.
     - E1
   * - e1_tag_mismatch
     - Verdicts with a wrong tag, in time and already waiting: PAIRING records and one
       PAIRING event each (up to the FIFO's 16).
     - E1
   * - e2_dead_run
     - 300 dropped and LATE messages on one session, several times its descriptors and
       buffer, then 100 plain messages that must all be SENT.
     - E2
   * - e2_drop_random
     - 1,500 messages on all sessions with a high drop and LATE rate, then a plain message
       per session that must be SENT.
     - E2
   * - latency_plain
     - Plain 64-byte messages with the MAC idle and ready and nothing queued ahead, with and
       without idle cycles inside the message.
     -
   * - spec_launch
     - Speculative messages short enough to be complete by their launch cycle, while the
       other sessions receive venue data and owe ACKs with ``ACK_DELAY`` 16 to 31, so control
       frames wait around every launch cycle. The verdict comes after the launch cycle. Run
       at ``SPEC_DELAY`` 40, 24 and 100.
     - E3
   * - e4_stall
     - A 512-byte speculative message stalled for 3,000 cycles after 10 beats while every
       other session owes an ACK: each must send its pure ACK during the stall. Then 512-byte
       speculative messages at full rate with ``SPEC_DELAY`` 31 while ACKs are owed.
     - E4
   * - b2b
     - 1,000 plain messages queued faster than the MAC takes them.
     -
   * - rx_throughput
     - 6-byte venue segments on all sessions driven back to back while plain messages keep
       the transmit side busy.
     -
   * - p1_verdict_at_resolve
     - The pipeline model's counterexample of a verdict accepted in the cycle its message
       takes one with the FIFO empty. Speculative message A (tag 0001, stated 16 bytes, one
       beat of 8) is refused with LENGTH, and its send verdict is accepted from 3 cycles
       before to 3 cycles after A's record is offered on ``m_sts``. Speculative message B
       (tag 0002, 16 bytes) follows with its send verdict before its launch cycle, once A's
       record and verdict are in, and again in a second sweep right behind A. Every case must
       give A LENGTH, B SENT at its sequence number and ``CNT_PAIRING`` 0. The sweep is
       repeated with A as a 64-byte speculative frame and its verdict from ``T − 3`` to
       ``T + 3`` (A SENT up to ``T − 2``, LATE from ``T − 1``). A reset precedes every case.
       Fails unless the verdict landed at every offset of every sweep. Also run with a
       4-entry launch queue and verdict FIFO.
     - M1
   * - p2_ack_after_commit
     - The pipeline model's counterexample of a segment event meeting the commit of a frame
       of its session. Plain 16-byte messages of session 0 are queued back to back in bursts
       of 2, 4 and 8. ``s_mac`` is held idle except for one poll of the venue per message
       frame from the second on, so that a pure ACK's last beat arrives 0 to 10 cycles after
       that frame's ``T``. After every burst ``SND_UNA`` must equal the last ACK's number,
       and after the run every message is SENT once, ``SND_UNA`` equals the end of the SENT
       bytes, no frame is retransmitted (``m_mac``, the session's counter and the venue's
       duplicate bytes) and the session's sent counter matches. Fails unless ACKs landed at
       every offset. Also run at 4 sessions.
     - M2
   * - p3_reclaim_full_ring
     - The pipeline model's counterexample of a descriptor ring whose every descriptor is
       resolved and none returned. A venue that acknowledges after 2,000 cycles gets a ring's
       worth of plain 16-byte messages, all SENT and committed before its one ACK, then a
       single message and the ring again, each SENT. Then a ring of speculative messages with
       drop verdicts ahead of them (all DROPPED), and a ring whose oldest message is SENT and
       waits for its ACK while the rest are dropped, so in-order return holds the whole ring
       resolved at once. After each, a plain message and a full ring must be SENT once the
       venue has acknowledged everything and the longest return time has passed. Fails
       unless the ACK came after the last commit of each sent ring, and after the last record
       of the ring whose oldest message was SENT. Run with 2, 4, 8 and 64 descriptors.
     - M3
   * - p5_verdict_before_message
     - A verdict accepted before its speculative message's first beat, with the MAC idle and
       nothing queued ahead, for lengths 1 to 512 with and without idle cycles inside the
       message. A send verdict must give SENT with the first frame beat offered at exactly
       ``E + 4``, and a drop verdict DROPPED with no frame. Fails unless both kinds ran ahead
       of their messages.
     -
   * - reset_ports
     - Eighteen resets in traffic, two of each kind in random order: a frame half sent on
       ``m_mac`` (``tvalid`` low from the first edge of reset), a frame half received on
       ``s_mac``, a message half taken on ``s_app``, a register write whose address was taken
       and its data not, a read whose data was not taken, records owed with ``m_sts`` held
       off, and a packet half given on ``m_rx``. After each, a message and a verdict wait
       from the first edge that samples ``rst_n`` high, and a read and a write from that edge
       or the next: none may be taken before the third edge (the first cycle after reset,
       behind the two-stage synchronizer), ``s_app``, ``s_vrd`` and ``s_host`` must be ready
       at the fourth, and both register accesses must be taken by the fifth. Then every
       session CLOSED, ``CONTROL``, ``STATUS``, ``EVENT``, a session's configuration and every
       counter at reset values (the message refused with STATE counted once), all sessions
       reopened, and random traffic against the model reset with the engine. Two further
       kinds of reset cut a frame half taken on ``s_host`` and one half given on ``m_host``,
       and after every reset an ``s_host`` frame and a frame for the host on ``s_mac`` wait
       from the first edge (receive is disabled, so the latter must be ignored).
     -
   * - stress_random
     - 4,000 messages on all sessions: plain and speculative, verdicts at once, at 48 cycles,
       at random, from ``T − 5`` to ``T + 2`` or after the record, a fifth of them drop and
       one in 40 with a wrong tag, stated lengths of 0 or one byte long, long stalls inside
       messages. The venues send reports, change their ACK delay, segment size and
       retransmission timeout, close their window to zero for 500 to 3,500 cycles, and end
       frames with the MAC error flag. Every session's network loses, duplicates, reorders
       and corrupts frames in both directions and flags MAC errors, each at 1 to 3 %, with
       ticks of 16 cycles and ``RTO_MIN`` 60 so that the engine retransmits. ``m_sts`` and
       ``m_rx`` are randomly ready with hold-offs of up to 500 cycles. At the end every popped
       event is a PAIRING event of a PAIRING record's session and matches the model, STATUS
       shows no lost event and no parity error, the outcome, pairing, sent and MAC-error
       counters equal what the ports showed, every counter is inside the model's range, and
       every session is ESTABLISHED with ``SND_UNA``, ``SND_NXT`` and ``RCV_NXT`` equal to the
       model's. Run at full size, at 4 sessions with 64-word buffers and 8 descriptors, with
       4-entry launch queue and verdict FIFO, at 8 sessions, once with impairments up to
       5 %, and once at full size without impairments (timers at their reset values).
     -
   * - host_load
     - Receive side: 300 frames for the host (non-IPv4, UDP, TCP to no session; a quarter of
       random length, the rest 60 bytes back to back) between venue frames and messages with
       ``m_host`` ready, none of which may be lost; then three rounds of 80 frames of random
       length with ``m_host`` held off and then randomly ready, where ``DROP_HOST_FULL`` must
       equal the frames missing on ``m_host`` and be above zero. Transmit side: 120 ``s_host``
       frames of 14 to 1,514 bytes and one in ten over 1,514 bytes, beside four 512-byte
       plain messages each, which keep the MAC busy. Every frame up to 1,514 bytes leaves byte
       for byte and the longer ones never do; from 8 cycles after its last beat was taken (or
       from the end of the host frame before it) at most 8 frames of higher classes may start
       before it. Every counter at the end.
     -
   * - parity
     - One kind of parity error per run (``+case``), three times on sessions 1 to 3 or
       session 0, while the other sessions carry messages and reports. The word is found in
       the RAM by its contents and one stored bit is flipped: a data bit of a descriptor,
       otherwise the parity bit of a byte that the read must take. ``sbuf_new``: the first
       word of a speculative message that waits for its launch cycle (``SPEC_DELAY`` 250)
       with a send verdict; the frame must end with a bad FCS, the record be PARITY, the
       PARITY event of its session come, the session stay ESTABLISHED and the next message be
       SENT at the same sequence number. ``sbuf_rtx``: the first word of a SENT message the
       venue does not acknowledge, ``desc``: its descriptor in both copies (with
       ``+desc_copy=rcl``, seed 220, in the reclaimer's copy alone); the session must
       be reset (PARITY event, CLOSED, RST|ACK at ``snd_nxt`` within 4,000 cycles, waited for
       before the session is opened again because an open drops an RST still owed), and after
       ``desc`` the reopened session, with the venue holding its ACKs, must take 512-byte
       messages sent back to back only until the buffer less the lost words is full (its
       ``RTO_INIT`` is 4,000 ticks, so no retransmission makes the venue acknowledge
       meanwhile). ``rbuf``: the last word of a venue segment held with ``m_rx`` off, the
       session's earlier bytes delivered first and the segment at least 64 bytes, so that it
       is the session's next packet; the packet must end with ``m_rx_tuser`` and the session
       be reset as above. ``host_rx``: the last word of a frame held with ``m_host`` off,
       delivered with ``m_host_tuser``; ``host_tx``: the last word of an ``s_host`` frame
       held with transmit disabled, sent with a bad FCS; both with the PARITY event of
       session 0. ``host_tx_len`` (seeds 221 and 222) drops a run of ``s_host`` frames under
       load. Instead of the usual traffic, plain 200-byte messages of sessions 0 and 1 keep
       the launch queue full and segments beyond ``rcv_nxt`` to sessions 2 and 3 draw
       duplicate ACKs. Eight ``s_host`` frames are taken, the last five once three more frames
       of higher classes have started, and one bit of the length word of the frame four behind
       the oldest unsent one is flipped (bit 0, the parity bit and bit 5 in the three rounds).
       That frame and the three behind it must never reach the MAC. The frames ahead of it
       must leave whole and in order, and so must four frames taken once PARITY shows the
       drop. ``CNT_HOST_TX`` counts only the frames that left and ``CNT_HOST_TX_DROP`` none.
       Every host frame that leaves may see at most 8 frames of higher classes offered after
       the cycle following its last beat on ``s_host``, and must have seen 8 from that cycle
       on when it goes while a message is free to leave. The duplicate ACKs are judged as in
       starve_joiners. A round fails unless the frame just ahead of the dropped ones had seen
       1 to 7 frames of higher classes at the flip and when PARITY showed the drop, and left
       after that. Every case then reads PARITY (RAM code and word address, bit 31 for the
       transmit-side FIFO) and STATUS bit 2, clears them with CONTROL bit 2 and reads both
       again. Right after each flip the model is told which RAM, session and message (by its
       index since reset) the error hits, or for a length word the ``s_host`` frame, so it
       predicts the outcome by the Parity table and every port keeps its usual checks. The
       descriptor case also runs at 4 sessions with 64-word buffers.
     -
   * - reg_map
     - Every address of the 4 KB register space read after reset, then every unmapped and
       read-only address written with ones and read again: unmapped ones read zero, ``ID``
       its value, the counters, ``STATUS``, ``PARITY`` and ``STATE`` zero. Every read-write
       register written with all ones and with 5A5AA5A5 keeps the bits of its width, and
       reads its reset value again once written back. Every read is also judged by the
       model. The sessions then open and carry 200 messages and reports. Run at 16 sessions
       and at 4, where the blocks of sessions 4 to 15 are unmapped.
     -
   * - rto_backoff
     - Ticks of 10 cycles. A segment lost three times is resent with its bytes and sequence
       number after ``RTO_INIT`` (40 ticks), twice that, and ``RTO_MAX`` (120 ticks). Venue
       ACKs 600 cycles late then give RTT samples, the model's RTO rises above twice
       ``RTO_INIT``, and the next lost segment is resent after that RTO. An ACK slower than
       the RTO causes a spurious resend, whose ACK gives no sample (Karn's rule): the model's
       RTO must be the doubled one, and the next loss is resent after it. Each interval from
       commit or expiry to the resend's first beat must lie between a tick before the
       timeout and 2 ticks + 2\ :sup:`SESS_AW` + 160 cycles after it.
     -
   * - rto_limits
     - Ticks of 10 cycles. One RTT sample sets RTO, then a segment lost three times must be
       resent after RTO and then after the doubled RTO each time, capped at ``RTO_MAX``,
       with the tolerance of rto_backoff. With ``RTO_MIN`` 300 above ``RTO_MAX`` 100 and a
       sample of 2 or 3 ticks, every resend comes after 100 ticks. With ``RTO_MAX`` 1,000
       the same short sample is raised to ``RTO_MIN`` 60, and a sample of about 30 ticks
       (the venue acknowledging 300 cycles late) gives an RTO that the model places strictly
       between ``RTO_MIN`` 20 and ``RTO_MAX``. That sample under ``RTO_MAX`` 50 is lowered
       to 50. Each session takes one case.
     -
   * - rtx_acked
     - Ticks of 10 cycles, ``RTO_INIT`` 40 ticks. Each expiry must resend only what is
       unacknowledged, starting with the lost segment and never a frame below it: a segment
       lost after an acknowledged one with nothing else in flight; two segments in flight
       with the second lost after the first reached the venue; the same after three laps of
       the descriptor ring, with a third segment behind the lost one that must be resent
       too; and a loss after a dropped speculative message between two acknowledged ones.
       Run at 4 and at 16 sessions.
     -
   * - fast_retransmit
     - The first of six back-to-back segments is lost with ``RTO_INIT`` at 400 ticks. The
       venue's duplicate ACKs (3 at least) bring exactly one resend of the lost segment
       within half the RTO of its commit, no other resend follows, and the model's RTO is
       left alone.
     -
   * - retry_reset
     - A silent venue: with ``RETRY_MAX`` 4, three resends at 40, 80 and 120 ticks, then RST
       at ``snd_nxt`` at the fourth expiry, CLOSED and RETRY_RESET, and a message after it
       refused with STATE. With ``RETRY_MAX`` 0 and 1 the first expiry resets.
     -
   * - e5_zero_window
     - The venue's window (1,000 bytes) is filled and closes with everything acknowledged.
       A message is refused with WINDOW. Probes at ``snd_una − 1`` are answered for ten
       ``RTO_MAX`` periods (100 ticks): at least ``RETRY_MAX`` + 4 probes, none more than
       ``RTO_MAX`` after the one before, the session still ESTABLISHED and no event. On a
       second session the window opens after three probes: its probes stop and a message is
       SENT. Then the venue falls silent: ``RETRY_MAX`` − 1 or ``RETRY_MAX`` unanswered
       probes, RST, CLOSED and RETRY_RESET. Run at 4 and at 16 sessions.
     - E5
   * - rst_rfc5961
     - A SYN in ESTABLISHED and an RST inside the window each get a challenge ACK at
       ``rcv_nxt`` within 64 cycles (``ACK_DELAY`` is 2,000), counted by the venue, and the
       session stays ESTABLISHED. RSTs beyond the window (with and without the ACK flag) and
       below ``rcv_nxt`` get nothing for 600 cycles. An RST at ``rcv_nxt`` closes another
       session with PEER_RST and nothing sent; its next message is refused with STATE, and
       a later RST in CLOSED gets nothing. The other sessions carry on with traffic. Run at 4
       and at 16 sessions.
     -
   * - close_ours
     - Close after three messages: FIN at the end of the data, FIN_WAIT_1 while the venue's
       ACK of the FIN is lost, the FIN again at the same sequence number on expiry,
       FIN_WAIT_2 with ``SND_NXT`` and ``SND_UNA`` one past the data, a message refused with
       STATE, FIN_WAIT_2 still after 1,000 cycles. The venue's FIN, on an idle wire, must be
       ACKed 1 to 12 cycles after its last beat, then TIME_WAIT, and CLOSED with the CLOSED
       event after ``TIME_WAIT`` ticks. Then the session opens again with new sequence numbers
       and carries traffic both ways.
     -
   * - close_peer_first
     - The venue closes first and our ACK of its FIN is lost: CLOSE_WAIT with PEER_FIN,
       ``RCV_NXT`` one past the FIN, the venue's FIN sent again is ACKed again (two ACKs of
       the FIN in all). Messages are SENT in CLOSE_WAIT. Our close: FIN at the end of the
       data, LAST_ACK while its ACK is lost, CLOSED with the CLOSED event once the FIN sent
       again is acknowledged, and no frame after.
     -
   * - close_simultaneous
     - Our FIN is lost and the venue's FIN, which cannot acknowledge it, arrives in
       FIN_WAIT_1: CLOSING; our FIN is sent again at the same sequence number after
       ``RTO_INIT``, and its ACK leads through TIME_WAIT to CLOSED. On a second session a lost
       FIN alone is sent again after ``RTO_INIT``, FIN_WAIT_1 lasting until its ACK.
     -
   * - close_queued
     - Seven messages (every third speculative) queued faster than the MAC takes them, the
       venue acknowledging 300 cycles late, and a close once the last is taken: every
       message taken before the close is SENT, later ones are refused with STATE, the FIN
       carries the sequence number after the last SENT byte and starts after every message
       frame, no message frame follows it, and FIN_WAIT_2 is reached.
     -
   * - abort_queued
     - The same queue, then an abort: RST at ``snd_nxt``, ABORTED, CLOSED at once, the
       messages still queued CLOSED (fails unless one is), none SENT after a CLOSED one or
       framed after the RST, later messages refused with STATE and no frame for 1,000
       cycles. A new incarnation then fills the whole send buffer and descriptor ring with
       messages that must all be SENT, so the old incarnation's space came back.
     -
   * - syn_retries
     - A silent venue: ``RETRY_MAX`` (4) SYNs at ``ISS``, at intervals of 40, 80 and 120
       ticks, SYN_SENT after the first, then OPEN_FAILED, CLOSED and ``SND_UNA`` at ``ISS``.
       A close in SYN_SENT ends the open with the CLOSED event and no further SYN. Both
       sessions then open once the venue answers.
     -
   * - open_refused
     - The venue answers a SYN with RST|ACK whose ACK number is ``ISS`` + 1: CLOSED with
       OPEN_FAILED, one SYN and no RST sent, nothing more for three ``RTO_INIT`` periods, and
       the session opens normally afterwards. On two more sessions the RST has a wrong ACK
       number or no ACK flag: it is dropped, the session stays in SYN_SENT, and the SYN sent
       again at ``ISS`` after ``RTO_INIT`` opens it. The drop counters are judged by the
       model. Run at 4 and at 16 sessions.
     -
   * - synack_early
     - Answers that arrive before the SYN has left. Transmit enable is cleared, the session is
       opened, and a SYN-ACK (in other rounds an RST with ACK) whose ACK number is ``ISS`` + 1
       arrives, then one whose ACK number is the old ``snd_nxt``. Each must be dropped:
       ``DROP_SEGMENT`` up by one, no event, SYN_SENT, ``SND_NXT`` at its old value and
       ``SND_UNA`` at ``ISS``. Once transmit is enabled, one SYN leaves at ``ISS``, the venue's
       SYN-ACK opens the session with OPENED, ``SND_NXT`` and ``SND_UNA`` are ``ISS`` + 1, and
       three messages are SENT from ``ISS`` + 1 on. In a control round the session opens with
       transmit enabled and the venue's SYN-ACK starts at most 4 cycles after the SYN's last
       beat, and it must open the session with no drop. Three sessions take each kind once
       fresh after reset, once reopened after an abort with the same ``ISS`` and once with a
       new one. The ``ISS`` is moved on when it would make ``ISS`` + 1 equal the old
       ``snd_nxt``. Each round prints what it read. Fails unless every kind ran on a fresh and
       on a reopened session. Run at 4 sessions with small buffers and at full size.
     -
   * - event_overflow
     - Twenty PAIRING events raised with nobody reading ``EVENT``: ``STATUS`` shows an event
       waiting and one lost, ``irq`` follows ``IRQ_ENABLE`` both ways, the first 16 events
       are read in order with their sessions and the 17th read is empty, ``irq`` falls,
       the lost bit stays until ``CONTROL`` bit 2 clears it, and a later event is kept and
       read. The model must still expect exactly the 4 lost events at the end.
     -
   * - reopen_incarnation
     - ``m_sts`` held off until launches stop, two messages of session 0 (one speculative)
       queued, the session aborted and opened again. Released, the two resolve CLOSED and
       never reach the new connection; messages taken after the open are SENT on it.
     -
   * - reopen_on_wire
     - The session is aborted while a 512-byte message frame of it is on the wire, or a few
       cycles before a speculative one starts (``SPEC_DELAY`` 100, a send verdict 8 cycles
       before ``T``), and opened again at an ``ISS`` 2\ :sup:`30` behind the old segment,
       with the open written from 40 cycles before the old frame's ``T`` to 30 after it. The
       old venue is silent, so neither that frame nor the RST reaches it. The new connection
       then sends two send buffers' worth of 512-byte messages and two more, each written
       2\ :sup:`SESS_AW` + 24 cycles after the venue's ACK of the one before, and every one
       must be SENT, with no data frame outside the new connection's sequence numbers.
       Fails unless plain frames resolved both before and after the open took effect and a
       speculative frame that started after the abort resolved after the open. The sweep
       stops at the first failing case. Run at 4 and at 16 sessions.
     -
   * - reopen_after_close
     - Each orderly close ends in CLOSED and the session opens again: one session after
       CLOSE_WAIT and LAST_ACK, one after FIN_WAIT_2 and TIME_WAIT, one after CLOSING with
       its FIN lost. An open command during TIME_WAIT must be ignored (no SYN, still
       TIME_WAIT). Each new incarnation sends one SYN at its new ``ISS`` and SENT its first
       message at ``ISS`` + 1; with the venue holding its ACKs it takes a whole descriptor
       ring of messages (every second one speculative), all SENT, and the message after
       them is refused with SPACE, so the old incarnation gave back all its space. Run at 4
       and at 16 sessions.
     -
   * - reopen_twice_queued
     - ``m_sts`` held off until launches stop, messages of session 0 queued (plain, and
       speculative with a send verdict in the FIFO), then the session aborted and opened again
       2, 3, 4 and 17 times, each open completing its handshake, with a message taken in each
       of the first three incarnations between. In other rounds a 250-byte message, plain or
       speculative, stalls between its beats from before the first abort until 0 or 9 cycles
       after the last open is taken (its last beat) or until OPENED (its second half), and the
       round fails unless its first beat came before the abort and its last after the open.
       Released, every message taken before the last open must resolve CLOSED with no data
       frame of its length on the wire, and the messages taken after it must be SENT. Two whole
       descriptor rings that fill the send buffer then follow with the venue holding its ACKs,
       and all must be SENT. A last sweep releases ``m_sts`` from 0 to 24 cycles after the last
       open is taken, and fails unless the old messages resolved both before the SYN-ACK
       arrived and after it took effect. Run at 4 and at 16 sessions.
     -
   * - ignored_commands
     - Commands the state does not take and configuration written outside CLOSED: an open
       in ESTABLISHED, FIN_WAIT_2 and CLOSE_WAIT, a second close in FIN_WAIT_2, an abort
       and a close in CLOSED, and every configuration register of the first three sessions
       written with other values (send enable cleared, addresses, ports, ``ISS``, a window
       of 100 and an in-flight cap of 10). No frame of the session for 300 cycles, the
       state unchanged, every configuration register read back as written at the open, no
       event, and a 200- or 300-byte message still SENT with the old headers. A write in
       CLOSED is taken.
     -
   * - rst_timing
     - The venue's RST at ``rcv_nxt`` arrives while a 512-byte message frame of the session
       is on the wire: the frame ends with a good FCS, its record is SENT, and PEER_RST
       follows. Another session is aborted with transmit disabled, so its RST is owed, and
       opened again before transmit returns: no RST is ever sent, one SYN is, the session
       opens and carries traffic.
     -
   * - rst_across_open
     - A session with data both ways, so that its ``rcv_nxt`` is not zero, is aborted while
       500-byte message frames of two other sessions hold the wire back to back, so its RST
       waits behind them. It is opened again with the write swept from 60 cycles before the
       last of those frames' ``T`` to 30 cycles after it. No RST of the session may be offered
       more than 8 cycles after the open's write, and one offered earlier must carry the
       earlier incarnation's ``snd_nxt`` and ``rcv_nxt``. Fails unless the open was written
       both while the RST waited and after it had left. The sweep stops at the first failing
       case.
     -
   * - seq_wrap
     - Every session opened with both initial sequence numbers within 2,100 of 2\ :sup:`32`,
       traffic both ways with a lost frame to the venue and one to the engine on every
       session, so resends, duplicate ACKs and ACK numbers cross the wrap; then a close on
       each with its FIN after the wrap. Fails unless SENT data and received data both crossed
       2\ :sup:`32`. Run at 4 and at 16 sessions.
     -
   * - ack_owed_on_wire
     - Each round sends a 200-byte message and one stray venue segment whose last beat is
       swept a cycle at a time from 10 cycles before the message frame's first beat to 10
       cycles after its ``T``. Session 0 (in ESTABLISHED, after 300 bytes of venue data)
       takes an ACK 65,536 beyond what the venue received, a segment starting 1,000 bytes
       beyond ``rcv_nxt``, an RST 100 inside the window and the venue's last 16 bytes again.
       Session 1 (in CLOSE_WAIT) takes the venue's FIN again. At every offset a frame of the
       session with the ACK flag and ``rcv_nxt`` must be offered after the segment's last beat
       and within 64 cycles of the later of that beat and the frame's ``T``. A message frame
       that starts after the segment counts, because an owed ACK may ride on it. The venue
       acknowledges 100 cycles late, so its ACKs stay clear of the sweep. Fails unless every
       offset from 5 cycles before the first beat to 5 after ``T`` was reached.
     -
   * - starve_classes
     - Default buffers at 4 sessions. Six rounds of 24 plain 300-byte messages alternating
       between sessions 2 and 3, so message frames leave back to back and none waits for its
       own session's commit. Sessions 0 and 1 each take a segment beyond ``rcv_nxt``, 1 to 16
       cycles apart and 7 to 62 cycles after the second message frame ended. Each duplicate
       ACK may see at most 8 message frames offered between 8 cycles after its segment's last
       beat (the latest cycle at which the segment takes effect) and its own first beat, and
       one more that may already have been handed to the framer when it became owed. Then
       transmit is disabled while sessions 0 and 1 each hold a segment whose ACK the venue lost
       past the expiry of ``RTO_INIT`` (100 ticks), sessions 2 and 3 each take a segment beyond
       ``rcv_nxt``, two ``s_host`` frames are taken whole and 24 messages for sessions 0 and 1
       queue. The duplicate ACKs are owed on sessions that send nothing else, because a resend
       that takes its ACK number after an ACK became owed carries it. The venue holds its
       ACKs on sessions 0 and 1 for 1,000 cycles, so the resends still have their segments to
       send. From the write that enables transmit, every control, retransmission and host
       frame may see at most 8 frames of higher classes before it (and one handed over
       before), and two of each class must leave. The log shows the classes in the order they
       left.
     -
   * - expiry_meets_ack
     - Ticks of 10 cycles, with ``RTO_INIT``, ``RTO_MIN`` and ``RTO_MAX`` all 30 ticks. Four
       sessions run rounds at once. In each round a 100-byte message starts the timer, a
       60-byte message behind it is lost, and the venue's ACK of the first (with 16 bytes of
       venue data right behind it) lands at an offset from 50 cycles before to 40 after the
       nominal due cycle, the first message's ``T`` + 300. Every session sweeps every offset
       from its own start (4 times 91 rounds), and the offsets that no round reached from 40
       before to 30 after are run again on session 0. Frames to the venue stay lost until the
       restarted timer may fire. The commit is taken to start the timer from ``T + 1`` to
       ``T + 8`` and the ACK to restart it from its last beat ``t + 1`` to ``t + 8``. Every
       resend must fall in the window of the first timer or of the restarted one: from a tick
       and 8 cycles before the timeout, to 35 cycles after the latest cycle at which the
       expiry is taken (2\ :sup:`SESS_AW` + 8 cycles after the latest due tick), extended
       by the frame on the wire, at most 9 frames of higher classes and other sessions'
       retransmissions, each followed by 32 cycles. No resend of the first timer is allowed
       when the ACK took effect before that timer could fall due, at least one is required
       when its expiry was surely taken before the ACK arrived, and the restarted timer must
       resend the lost message. The bound checkers' assertions run as in every test.
     -
   * - ack_at_once
     - Every kind of ACK owed at once, each made owed in turn on an idle wire with the launch
       queue empty and nothing else owed: the ACK of the SYN-ACK at the open, the answer to an
       ACK 1,000 beyond ``snd_nxt``, the duplicate ACK of a segment 1,000 bytes beyond
       ``rcv_nxt``, the ACK of the venue's last 16 bytes sent again, the challenge ACKs of an
       RST 100 inside the window and of a SYN, and the ACK of the venue's FIN and of that FIN
       sent again. Four sessions take the rounds (0, 5, 10 and 15 at 16 sessions), and each
       incarnation of a session ends with an abort. The venue's frames are held back on
       ``s_mac`` until a chosen cycle, so that the segment's last beat falls on every cycle
       modulo the larger of 8 and the number of sessions. Every kind but the SYN-ACK and the
       first FIN is owed once more with its last beat 0 to 7 cycles (15 at 16 sessions) after
       the wire time of a 200-byte ``s_host`` frame has passed. The only session frame in the
       64 cycles after the segment must be a pure ACK at ``snd_nxt`` with the expected ACK
       number and ``RCV_WND``, first offered 1 to 12 cycles after the segment's last beat. The
       log gives the delays measured for each kind. Fails unless every kind reached every
       cycle of the sweep and every lead. Run at 4 and at 16 sessions.
     -
   * - incarnation_on_wire
     - Session 0 (A, with venue data so that its ``rcv_nxt`` is not zero) has a frame waiting
       behind the 500-byte message frame of session 1 (B): a 26-byte plain message, a
       speculative one with its send verdict accepted before the close, one whose verdict
       comes after its record, or the resend of a lost segment owed by the venue's third
       duplicate ACK. A reaches CLOSED by an abort written, or by the venue's RST at
       ``rcv_nxt`` arriving, from 70 cycles (20 for the resend and the late verdict) before
       the cycle after B's last beat is taken to 3 cycles (6) after it, and is either opened
       again as soon as it is CLOSED or left CLOSED. Every frame of A's earlier incarnation
       must carry its ``rcv_nxt`` and start no later than 8 cycles after the close, and every
       later frame of A must be the new SYN (ACK number zero) or lie in the new sequence
       space. A message without a frame must resolve CLOSED, one with a frame SENT (LATE when
       its verdict comes after). Left CLOSED after an abort, A sends exactly one RST, at
       ``snd_nxt`` with the earlier ``rcv_nxt``. After an open no RST of the earlier
       incarnation may start more than 8 cycles after the write, and after a peer RST none at
       all. The identification of every frame follows the one before by one. The model must
       owe no verdict, and the next incarnation must take a whole descriptor ring that fills
       the send buffer, every second message speculative, all SENT. Fails unless every
       variant on every path both lost its frame and started it (right behind B, except the
       message without its verdict), and unless an open was written before A's frame could
       start. The sweep stops at the first failing case (``+inc_all`` runs on). Run at 4
       sessions with small buffers and at full size.
     -
   * - ack_once
     - Session 0 (in ESTABLISHED) takes an ACK 1,000 beyond ``snd_nxt``, an ACK at the end of
       the 200-byte message frame on the wire (the venue has not yet received the frame), a
       segment 1,000 bytes beyond ``rcv_nxt``, an RST 100 inside the window and its last 16
       bytes again, and session 1 (in CLOSE_WAIT) the venue's FIN again, each with its last
       beat swept a cycle at a time from 10 cycles before the message frame's first beat to
       10 after its ``T`` (8 before ``T`` for the ACK at the frame's end), once with a MAC
       that keeps to ``MAC_RATE`` and once with one that is always ready. At most one pure
       ACK of the session may follow the segment within 200 cycles of the later of its last
       beat and the end of the message frame's wire time, with ``rcv_nxt`` and the
       ``snd_nxt`` of its place on the wire. When the message frame started before the
       segment's last beat, exactly one must come, offered at most 12 cycles after that later
       cycle. The ACK at the frame's end owes an answer when the model counts it dropped. Fails
       unless each sweep answered both behind the message frame (offered by ``T + 3``) and
       after its commit, and reached every offset. Run at 4 sessions with small buffers and
       at full size.
     -
   * - starve_joiners
     - Timers in one-cycle ticks with ``RTO_INIT``, ``RTO_MIN`` and ``RTO_MAX`` all 1,000.
       Plain 200-byte messages of sessions 0 and 1 in turn keep the launch queue full
       throughout, and three sources of waiting frames follow one another. First, the other
       sessions in turn each take a segment beyond ``rcv_nxt`` every 12 cycles for 2,400
       cycles. A segment whose last beat comes at ``t`` is owed from ``t + 1`` to ``t + 8``,
       and each duplicate ACK is matched to the segments that only it can answer. A segment
       that came after the session's previous pure ACK took its ACK number is owed again, and
       its wait is taken to begin from ``T + 1`` to ``T + 8`` of that pure ACK, or of the
       segment when that is later. The log gives how many duplicate ACKs were owed again.
       Second,
       each of those sessions runs four rounds in which the venue loses a 100-byte message
       and the expiry resends it. The resend's wait starts from ``T + RTO`` to
       ``T + RTO + 17`` plus 2\ :sup:`SESS_AW` cycles. Third, four ``s_host`` frames arrive at once
       and one more every 60 cycles for 2,400 cycles, each waiting from the cycle after its
       last beat. Every such frame may see at most 8 frames of higher classes offered after
       the latest cycle its wait can have begun. One that leaves while the head message was
       free to leave by the first beat of the frame before it must have seen 8 counted from
       the earliest such cycle. While the head is free every frame is offered once the MAC
       can take it (8 cycles later in the retransmission part, for a due walk's first read).
       Between two message frames at most one control frame or resend per session may leave.
       The log gives the most frames seen, the fewest seen by a frame that went ahead of a
       free message, and the longest hold of the message stream. Run at 8 and 16 sessions.
     -
   * - starve_no_hold
     - Timers in one-cycle ticks with ``RTO_INIT``, ``RTO_MIN`` and ``RTO_MAX`` all 60.
       Plain messages of sessions 0, 1 and 2 arrive for 20,000 cycles with at most 2 idle
       cycles before each. A third of them go to session 2, which the venue acknowledges at
       once. Sessions 0 and 1 mix one-beat messages with 280-byte ones, and their venues
       acknowledge after a delay drawn from 60 to 200 cycles every 100 cycles. Their expiry
       walks therefore now resend and now find everything acknowledged. While the head
       message is free to leave, every frame must be offered at most 8 cycles after the MAC
       can take its first beat. A message refused with SPACE, which the model and the space
       check judge, is passed over, and it may hold the next first beat until 5 cycles after
       its record (2 cycles of choice and 3 to the first beat). Any outcome other than SENT
       and SPACE fails. The log gives the held frames by cycles held, the resends, the walks
       that the ports show found everything acknowledged, and the SPACE refusals. Fails
       unless there is at least one resend and one such walk. Run at 4 and 16 sessions.
     -
   * - withdraw_wire
     - Session 1 (A) has a plain 512-byte message queued behind the 512-byte message frame of
       session 0 (B). Behind A wait a 24-byte speculative message of session 3 whose send
       verdict is accepted at once, a duplicate ACK owed by session 2 to a segment beyond
       ``rcv_nxt`` that arrives while B is on the wire, and a 120-byte ``s_host`` frame taken
       whole while B is on the wire. A is aborted, with the write swept a cycle at a time from
       8 cycles before A's last beat is accepted to 14 cycles before B's wire time ends, so that
       A is at first still queued and later waits in the framer. The four waiting frames must
       be the next four on ``m_mac``, A's RST before session 2's ACK and the host frame last.
       The first must be offered by the cycle B's wire time ends, and each of the others by
       the cycle the MAC can take it after the frame before. A must resolve CLOSED without a
       frame, B and the speculative message SENT, the RST must carry A's ``snd_nxt`` and
       ``rcv_nxt``, and every session frame must take the identification after the one before
       it. A is opened again after each round. The log gives the orders seen and the longest
       delay. Fails unless some abort came after A was free to leave. Run at 4 sessions with
       small buffers and at full size.
     -
   * - ack_once_more
     - Two parts on session 0. First, ``ACK_DELAY`` is 40 and one byte of venue data owes a
       delayed ACK. A 512-byte message frame of the session (wire time 91 cycles) starts 2 to
       52 cycles after the byte's last beat ``t``, every offset from 8 to 41 reached. A plain
       frame offered from ``t + 8`` to ``t + 41`` must carry the new ``rcv_nxt``, and no pure
       ACK may follow it, although the deadline passes while the frame is on the wire. A
       speculative frame whose verdict comes after its record (LATE, aborted) is swept every 3
       offsets and may be followed by at most one pure ACK. Every pure ACK carries
       ``rcv_nxt``. Second, ``ACK_DELAY`` is 30 and the MAC holds the last beat of every frame
       3 to 6 cycles past its pace. A 200-byte message frame of the session is on the wire,
       alone or followed by a 60-byte frame of session 1. A first segment arrives during the
       frame and a second near the ``T`` of the frame right ahead of the pure ACK, each an
       ACK 1,000 beyond ``snd_nxt``, a segment 1,000 bytes beyond ``rcv_nxt`` or one in-order
       byte. When the first pure ACK is offered after ``t2 + 8`` of the second segment it must
       be the only one, when it is offered by ``t2`` exactly two must come, and in between one
       or two. Each carries the ``snd_nxt`` of its place and ``rcv_nxt``, less an in-order byte
       not yet counted. Status records wait while a frame is on ``m_mac`` in this part. The
       log gives, per hold, the rounds that owed exactly one pure ACK and those with it right
       behind the held frame. Fails unless each hold had such a round. Run at 4 sessions with
       small buffers and at full size.
     -
   * - rtx_ack_race
     - Timers in one-cycle ticks, ``RTO`` 1,200. Session 0 sends a message that the venue
       holds unacknowledged and fillers behind it that are lost, so that the expiry walks with
       the send buffer full but for 512 bytes. The venue's ACK of the message alone is placed a
       cycle at a time around the walk's hand-over, on an idle wire, behind a message frame of
       session 1 or 2 planned 40 cycles after the due cycle, and behind a run of messages
       refused with STATE that holds the choice. A fourth kind makes the venue hold a message
       back, so that three window updates are duplicate ACKs while a 512-byte message frame of
       the session is on the wire (``SPEC_DELAY`` 8), and its ACK follows that frame while a
       run of 0 to 14 refused messages holds the fast retransmission's hand-over. A resend of
       the acknowledged segment fails when the ACK's last beat came 9 or more cycles before the
       earliest cycle its hand-over can have had: the first beat less 3 when the first beat
       came 3 or more cycles after the MAC could take it and after the frame before ended,
       otherwise the first beat of the frame before. The walk's first resend must be the
       message whenever it was offered by the ACK's last beat. Where nothing was resent, a
       512-byte message offered 8 + 2\ :sup:`SESS_AW` + 8 cycles after the ACK must not be
       refused with SPACE. The log gives, per kind, the ACK offsets from the pinned hand-over
       and from the run's last record. Fails unless the idle and held rounds had ACKs surely
       counted, the held and fast runs reached every offset from their run's end, the fast
       rounds had both outcomes and a space probe was judged. Run at 4 sessions with small
       buffers and at full size.
     -
   * - rtx_carries_ack
     - Timers in one-cycle ticks, ``RTO`` 300, ``ACK_DELAY`` 150. A lost 100-byte message of
       session 0 is resent by its expiry, and a venue segment that owes an ACK lands from 40
       cycles before to 12 after the resend's first beat: one byte of data (a delayed ACK) or
       16 bytes beyond ``rcv_nxt`` (a duplicate ACK at once). A resend that took its ACK number
       after the ACK became owed (it carries the new byte, or for the ACK at once it is offered
       more than 8 cycles after the segment's last beat) answers it, so no pure ACK of the
       session may follow the resend. A resend that took its number before (without the byte,
       or offered by the segment's last beat) does not, and exactly one pure ACK must follow
       the segment. Never more than one pure ACK, each with ``rcv_nxt``. Fails unless each kind
       had rounds of both sorts. Run at 4 sessions with small buffers and at full size.
     -
   * - fast_after_expiry
     - Timers in one-cycle ticks, ``RTO`` 2,400. Session 0 has three 100-byte segments in
       flight, which its venue holds unacknowledged. The walkers (session 1, or sessions 1, 4
       and 5 at 16 sessions) lose 12 or 6 segments of 300 bytes each, so that their expiry
       walks have every segment to resend, and speculative messages of sessions 2 and 3 after
       their expiries make those walks due. A 60-byte segment of session 0, committed after
       session 0's latest expiry and so above its walk's limit, is lost. Once the venue has
       acknowledged everything below it, three window updates of the venue are duplicate ACKs,
       the last with its last beat at ``t3``. Three kinds of round:

       * waiting: session 0 expires while the walkers' due walks take the turns, its segments
         sent behind 4 to 9 walker segments (6 to 13 at 16 sessions) so that the expiry falls
         along those walks, the duplicate ACKs 0 or 24 cycles late. The ports show the walk
         waiting when nothing of session 0 was handed over by ``t3 + 8``, session 0 can have
         counted fewer than 8 frames of higher classes by then, and a walker was surely due from
         session 0's earliest expiry with its walk still owed after ``t3 + 8``;
       * parked: session 0's walk is due with the walkers' and resends its oldest segment, which
         the venue answers with an ACK of everything. The new segment and a 512-byte
         speculative message of session 2 are queued from that resend's first beats, and the
         duplicate ACKs come 0 to 64 cycles late. The ports show the walk parked when nothing
         else of session 0 was handed over by ``t3 + 8``, a walker was surely due at the
         resend's hand-over with its walk still owed, and the next resend of another session,
         a frame too long to be handed over early, was handed over after ``t3 + 8``;
       * control: the venue acknowledges session 0's segments at once, so no walk is owed.

       In every round the new segment must be resent once, with its sequence number and bytes,
       its first beat after ``t3`` and by the bound. From ``t3 + 8``, the latest cycle at which
       the third duplicate ACK takes effect, the resend may wait for the frame on the wire, for
       8 frames of higher classes and one handed over before, and for the retransmissions of
       other sessions, each followed by 32 cycles (the allowance of expiry_meets_ack). In a
       parked round whose retransmissions are surely due at ``t3 + 8``, at most 1 + 2 × the
       walkers' resends handed over after ``t3 + 8`` may go ahead of it: the turn under way,
       then two turns of each walker, because the walk's own turn may end without a resend. A
       copy is counted up to the earliest cycle at which session 0's timer could expire again.
       The log gives every round and, per kind, the rounds shown in their case and the resend's
       delay from ``t3``. Fails unless every kind of round reached its case. Run at 4 sessions
       and at full size.
     -
   * - fast_meets_walk
     - Timers in one-cycle ticks, ``RTO`` 2,400, on the walkers and fillers of
       fast_after_expiry. ``t3`` is the last beat of the third duplicate ACK, each a window
       update of the venue. Four kinds of round:

       * under way: session 0 sends five 300-byte segments, and they and every resend are
         lost, so its expiry walks all five. The duplicate ACKs start 0, 20 or 40 cycles after
         the first beat of the walk's resend of segment 0, 1, 2 or 3. A 300-byte resend (wire
         time 58 cycles) cannot end on the wire within ``SPEC_DELAY`` + 1 cycles of an early
         hand-over, so it is handed over 3 cycles before its first beat. The ports show the
         walk under way when it hands its last segment over after ``t3 + 8``, and then
         segments 0 to 4 must be resent once each, in order, and nothing more;
       * after the walk: the same, the duplicate ACKs 80 to 160 cycles after the first beat of
         the last resend. The ports show the walk ended when that resend was handed over by
         ``t3``, and exactly one more resend, of segment 0, must follow ``t3``. Rounds whose
         last hand-over falls from ``t3 + 1`` to ``t3 + 8`` may show either;
       * expiry: session 0's three 100-byte segments are kept from its venue and sent behind
         4 to 9 walker segments (6 to 13 at 16 sessions), so its expiry falls along the walkers'
         due walks, and ``t3`` comes 40 or 200 cycles before its earliest expiry. At its latest
         expiry the venue reads the segments and acknowledges them (last beat ``t_a``), and a
         lost 60-byte speculative segment of session 0 follows at once. The ports show the
         walk waiting when session 0 resent nothing by the later of ``t_a + 9`` and the new
         segment's ``T + 8``, could have counted fewer than 8 frames of higher classes from
         ``t3 + 1`` to then, and a walker was surely due from ``t3 + 1`` with its walk owed
         past then. The walk then finds every segment below the expiry's ``snd_nxt``
         acknowledged and must resend the new segment once and nothing else, counted up to
         the earliest cycle at which the new segment's own timer could expire;
       * no fast: the expiry rounds without the duplicate ACKs. Shown waiting in the same way
         from the earliest expiry, the walk must resend nothing, and the new segment, above the
         expiry's ``snd_nxt``, must not be resent before its own timer could expire;
       * last resend: walk rounds whose duplicate ACKs start 30 to 80 cycles (every other cycle)
         after the first beat of the resend of segment 3, and walk rounds of three 100-byte
         segments whose duplicate ACKs start 0 to 50 cycles (every cycle) after the resend of
         segment 1. The ports show the case when the last resend was handed over by ``t3``
         (3 cycles before its first beat at the latest) and ``t3`` came before its last beat.
         Exactly one more resend, of segment 0, must follow ``t3``;
       * before the FIN: the same two sweeps, with session 0 closed once its segments are
         SENT, so that its FIN is lost with them and the walk resends it after the last
         segment. The ports show the case when the last segment was handed over by ``t3`` and
         the FIN's resend from ``t3 + 9`` at the earliest. Exactly one more resend, of segment
         0, must follow ``t3``, and the FIN must be resent after the last segment. Each round
         waits for FIN_WAIT_2, aborts the session and opens it again. These rounds run last.

       In every round each segment is resent at most once and in order, and none whose ACK
       counted at its hand-over (from 9 cycles after the ACK's last beat). The first resend
       after ``t3`` must have its first beat by the bound of fast_after_expiry, counted from
       ``t3 + 8`` or, for the new segment, from the later of ``t_a + 9`` and its ``T + 8``: the
       frame on the wire, 8 frames of higher classes and one handed over before, and the
       retransmissions of other sessions, each followed by 32 cycles. An expiry round not shown
       waiting may have had its walk end before the new segment was committed, so its resend
       is judged only when there is one. The log gives every round and, per kind, the rounds
       shown in their case and the resend's delay from ``t3``. Fails unless every kind of
       round reached its case. Run at 4 sessions and at full size.
     -

Session control unit testbench
------------------------------

Session control (``sptr_oe_ctl``) has a testbench of its own in ``dv/oe/unit/ctl``, because
its rules and timers are hard to reach from the top. It is the ``oe_ctl`` suite of
``make test-sim`` (``dv/oe/unit/ctl/tests.list``, selected with ``ONLY=oe_ctl:NAME``). The
bench stands in for rx, txin, the scheduler, the walker, the framer and csr. It drives
segment events, commits (``frm_sent`` with ``frm_sent_ack`` and ``frm_sent_end``, and
``frm_snd_nxt`` as the commits give it), the first beat of every frame (``frm_ack_take``),
commands, parity resets (``sess_rst``), ``txin_busy`` and the timer registers. It serves each
raised control request once with a go (``sched_go``) and a control frame that carries the
current ``rcv_nxt``, and a frame takes its ACK number in the cycle before its commit unless a
test sets the two apart. For each walk request it resends the session's unacknowledged
segments below the limit (the oldest only for a fast retransmit), each taken with ``rtx_take``
and reaching its ``T`` with ``frm_rtx_done`` 8 to 18 cycles later, or later while another
frame holds the wire, at most two at a time and in take order, with ``rtx_hold`` up until the
last ``T``. A retransmission leaves sent (``frm_cnt_rtx``) unless a test sets its fate to a
bad word (``frm_rtx_perr``) or withdrawn. One that is offered takes the current ``rcv_nxt`` in
the cycle before its ``T`` and shows it on ``frm_sent_ack`` at ``T``. No take or ``T`` of a
session falls within 6 cycles of a driven event of the session. Events of one session are
driven at least two cycles apart and events of different sessions in consecutive cycles.
Segments are at least seven cycles apart, and so are frames, retransmissions included.

A model in the bench, written from the Session control section, holds for every session the
state, ``snd_una``, the peer window and MSS, ``rcv_nxt``, the owed ACK with its deadline, the
SYN, FIN, RST and probe requests, the count of unanswered expiries, the duplicate
ACK count and the retransmission timer. The timer is kept as a window of cycles and ``RTO``
as an interval of ticks, because the tick phase and the pipeline delays are not seen at the
ports: a sample is taken as the ticks between the commit and the covering ACK, give or take
10 cycles, and RFC 6298 with the specification's whole-tick rounding is applied to the bounds
of the interval. An expiry is taken from the first port that shows it (``ctl_rtx_valid``, an event,
or a SYN, FIN, probe or RST request that rises with no driven cause). One that nothing can
show, because its request is still raised, is applied when its window ends.

Checks in every run:

* the session view of every quiet session (no event for 10 + 2\ :sup:`SESS_AW` cycles and no
  expiry due): state, ``snd_una``, ``rcv_nxt``, window, MSS, ``ctl_send_ok``,
  ``ctl_data_ok``, ``ctl_not_closed`` and the SYN, FIN, RST and probe requests
* an owed ACK requested no earlier than its deadline and within 8 cycles after it, unless a
  pure ACK handed over holds it
* an owed ACK cleared by the commit of every frame but the SYN, a retransmission's included,
  that carried the current ``rcv_nxt`` and took it at least 4 cycles after the segment that
  owed the ACK
* a served request low again within 15 cycles of its commit
* every event, in order per session, and no other
* every delivery command with its session's bytes, in segment order
* one drop-count pulse for each segment the rules drop, within 5 cycles of its event
* the state, ``snd_una``, ``rcv_nxt``, window and ``ctl_data_ok`` showing the
  session's last event by its bound: 8 cycles after a command is taken or a commit, 5 after a
  segment event (``t + 8`` with the event at ``t + 3``)
* every expiry inside its window: no earlier than ``RTO − 1`` ticks after the event that
  started the timer and no later than ``RTO + 1`` ticks plus 2\ :sup:`SESS_AW` + 10 cycles
  after it, and none while no timer runs
* a retransmission walk after every expiry with data in flight, its limit equal to
  ``snd_nxt`` at the expiry; a fast retransmit (``ctl_rtx_one``) after the third duplicate
  ACK and at no other time
* a probe request only in ESTABLISHED or CLOSE_WAIT
* a FIN owed again by an expiry not requested while the walk after the expiry holds
  ``rtx_hold`` high
* Karn's rule at the ``T`` of a retransmission and at a FIN sent again, not at the expiry,
  and no sample from an ACK read while a retransmission of the session is between take and
  ``T``, each seen through the timing of the next expiry
* the bound checkers of ctl and its arbiter and timer scan, among them that the ACK request
  stays down from 8 cycles after the ``T`` of a frame that answers it (sent, with the current
  ``rcv_nxt``, taken after the last write that owed an ACK) until a write owes a new one

.. list-table::
   :header-rows: 1
   :widths: 16 74 10

   * - test
     - scenario and what it adds
     - review
   * - mixed, delay, short, reset
     - The first-step runs: open, SYN-ACKs good and bad, data in order, overlapping, beyond
       and old, ACKs of every kind, SYN challenges, commits with current and stale ACK
       numbers, an ACK one to four cycles after a commit of its session, on every session at
       once, with timers far beyond the run. ``delay`` uses ``ACK_DELAY`` 2 to 62, ``short``
       0 and 1, ``reset`` resets every 50 to 150 events and opens in the first cycle after.
       Changed for the second step: all sessions instead of one, and the reclaimer checks are
       gone because the reclaimer left session control.
     -
   * - close
     - Active close held by ``txin_busy`` (FIN only once it falls, a message committed
       meanwhile), FIN_WAIT_1, FIN_WAIT_2 with data in, TIME_WAIT and its expiry; FIN_WAIT_1
       straight to TIME_WAIT on a FIN that acknowledges ours; simultaneous close through
       CLOSING; passive close through CLOSE_WAIT with the peer's FIN again and late payload,
       then LAST_ACK to CLOSED; close in SYN_SENT; ignored closes in CLOSED, FIN_WAIT_1,
       FIN_WAIT_2, CLOSING and TIME_WAIT.
     -
   * - abort
     - Abort from all eight states (RST owed except from SYN_SENT), with a close waiting for
       the launch queue, in CLOSED (ignored); an open that clears an RST still owed; parity
       resets from ESTABLISHED, SYN_SENT, FIN_WAIT_2 and CLOSE_WAIT, of a CLOSED session (no
       effect, no event), and of two sessions in one cycle beside a segment of a third.
     -
   * - rst5961
     - RSTs at ``rcv_nxt`` (PEER_RST, nothing sent), inside the window (challenge ACK),
       at ``rcv_nxt + RCV_WND``, below ``rcv_nxt`` and half the space away (dropped), SYNs
       (challenge ACK), RSTs in SYN_SENT with and without the ACK of the SYN, in CLOSED,
       across the wrap of ``rcv_nxt``, and in CLOSE_WAIT, FIN_WAIT_1, FIN_WAIT_2, CLOSING,
       TIME_WAIT and LAST_ACK.
     -
   * - rto
     - Expiries with data in flight backing off to ``RTO_MAX``, a commit between two of
       them (the next walk's limit), a segment that clears the count, then ``RETRY_MAX``
       expiries to the reset; an ACK that restarts the timer and one that stops it; the FIN
       alone in flight sent again; data and the FIN; the FIN alone in LAST_ACK and data in
       CLOSE_WAIT, each left to the reset.
     -
   * - rtt_karn
     - A sample that brings ``RTO`` down to ``RTO_MIN``, seen as an expiry long before
       ``RTO_INIT``; Karn's rule: the ACK of a resent segment leaves the doubled ``RTO``,
       which the next expiry shows (a sample there would give about 1.5 times as long, and
       a backoff cleared by the ACK a quarter as long); four samples inside the limits, each seen
       through the expiry after it; an ACK of the timed segment after an expiry whose walk has
       not yet sent anything, which must give a sample (``RTO_MAX`` instead of the doubled
       ``RTO``).
     -
   * - fast_rtx
     - Two duplicates (nothing), an advance that clears the count, three (one fast
       retransmit), three more (another), duplicates with nothing in flight (none), and two
       sessions interleaved.
     -
   * - syn_retry
     - SYN expiries with backoff to OPEN_FAILED after ``RETRY_MAX`` SYNs, ``RETRY_MAX`` 0
       acting as 1, and a SYN-ACK after a retry followed by data on the timer.
     -
   * - e5_probe
     - A zero window with everything acknowledged and every probe answered for 14 probes,
       about ten ``RTO_MAX`` periods: the session must stay up. Then a silent peer: reset
       after ``RETRY_MAX`` expiries. Then a window that opens (no probe after it), and a zero
       window from the SYN-ACK on.
     - E5
   * - fin_race
     - The ACK of the FIN arriving after an expiry has owed the FIN again, before it is sent
       (FIN_WAIT_1 to FIN_WAIT_2, LAST_ACK to CLOSED): the FIN request must fall. The first
       FIN committed in the cycle after an expiry shows, and its ACK two cycles later: the
       view must show FIN_WAIT_2 or CLOSED within the segment's bound. A third duplicate ACK
       during the walk of an expiry: the FIN sent again must wait for the end of the walk.
     -
   * - rto_crossed
     - ``RTO_MIN`` above ``RTO_MAX``: after a sample the next two expiries are timed by
       ``RTO_MAX``.
     -
   * - karn_offered
     - Four rounds of a timed segment that an expiry resends, the retransmission withdrawn,
       sent with a bad word, withdrawn and sent, then a second segment and the ACK of the
       first. After a withdrawn retransmission that ACK gives a sample, which the next expiry
       shows, and after one that was offered it gives none.
     -
   * - ack_once
     - One pure ACK per owed answer, with a stand-in that hands a pure ACK over whenever the
       request is up and not masked. A message frame that took its ACK number before an ACK
       owed at once, its stale commit processed after the pure ACK took its number: one pure
       ACK, and no rise of the request between its go and its commit. An ACK owed at once
       after a pure ACK took its number: the request must not rise before that stale commit
       and must rise by 9 cycles after it, for a second pure ACK. A delayed ACK whose deadline
       is met while a segment that owes an ACK at once is in stage 1: one pure ACK.
     -
   * - ack_held
     - The holds of the ACK request. A pure ACK handed over behind a message frame that
       answers the ACK, with a second ACK owed at once before the pure ACK's first beat: one
       pure ACK. A delayed ACK whose deadline passes under a fresh message frame that
       commits: no pure ACK and no rise. The same frame ending unsent: the request rises at
       its ``T`` and not before, and one pure ACK goes. An ACK owed at once carried by a
       message frame that took its number before the deadline: no pure ACK.
     -
   * - ack_answered
     - Every kind of frame answers an owed ACK: a message, a retransmission, the first FIN, a
       FIN sent again, a window probe and a pure ACK, each taking its ACK number after the
       segment that owes the ACK and leaving sent, and an RST after an abort. Each but the
       first FIN, the pure ACK and the RST is run twice: with a delayed ACK whose deadline
       passes while the frame is on the wire (no rise of the request), and with an ACK owed
       at once whose request is up at the frame's first beat while the stand-in holds its go
       back until 8 cycles after ``T``. No pure ACK may follow in either case. A
       retransmission with a bad word answers nothing: the request rises at its ``T`` and not
       before. Fails against a session control whose retransmissions clear no owed ACK, and
       its at-once parts also trip ``a_ack_down_under_carrier`` against a session control
       whose frame hold needs the request down at the take.
     -
   * - ack_carried_up
     - A frame of each kind (a message, a retransmission, the first FIN, a window probe, a FIN
       sent again) is handed over before the ACK request rises and takes its ACK number in
       the cycle a delayed ACK's request rises, or after the request of an ACK owed at once
       has been up for some cycles. A stand-in keeps txsched's timing behind that frame. No
       pure ACK may follow a frame that leaves sent. After a message or retransmission that
       ends unsent, the pure ACK goes exactly 3 cycles after its ``T``. Fails against a
       session control whose frame hold needs the request down at the take.
     -
   * - proto
     - Random runs of every event on every session with short timers (``PRESCALE`` 0 to 3,
       ``RTO_INIT`` 20 to 60 ticks, ``RETRY_MAX`` 2 to 6, ``TIME_WAIT`` 10 to 40): opens,
       SYN-ACKs, RSTs at, in and outside the window, SYNs, data, FINs, closes with and without
       a busy launch queue, aborts, parity resets, commits within the peer's window, and
       every request served at random, at 2, 4, 8 and 16 sessions, so that expiries of every
       kind happen. An event is never driven within 20 cycles before an expiry window of its
       session, so that their order is known. Fails unless opens, peer FINs, FINs, PEER_RST,
       challenges, aborts, parity resets, data expiries, TIME_WAIT expiries and busy closes
       all occur.
     -

Not covered by the unit testbench:

* The exact ``RTO``: the bench allows the interval above, which the unknown tick phase of a
  sample widens, so an error of a tick or two is not caught.
* Commands are timed from ``cmd_ready``, so their bound is looser than the specification's,
  which counts from the register port. The lower bound (nothing shown before ``c + 1``) is
  not checked.
* ``ctl_rtx_limit`` of a fast retransmit. The walker and the framer are stand-ins that
  resend what the model lists, so the real walk is not checked here.
* An expiry that nothing can show (its request still raised) is taken as passed when its
  window ends, and a retry reset after such expiries takes them all as passed, so their
  timing is not checked.
* The random runs never drive an event of a session within 20 cycles before its expiry
  window or within 6 cycles of a take or ``T`` of its retransmissions, so those meetings are
  left to the directed tests (``fin_race``) and the top-level tests.
* Readings the bench leaves open accept either outcome: whether a payload or a FIN breaks a
  run of duplicate ACKs, whether a probe owed when the window opens or when the first FIN
  commits is still sent, the ``RTO`` after SYN retries, and a walk on an expiry with only the
  FIN in flight.
* The reclaimer, which has left session control, is not instantiated.
* The stand-in framer offers every frame's first beat in the cycle before its ``T`` unless a
  test sets them apart, so frames of realistic length on the wire are met only by the directed
  ACK tests. A pure ACK handed over behind a frame that answers the ACK, after the frame's
  first beat and before its commit lands, is still sent and is not checked.

Targets
-------

The figures are the specification's. A test fails when its target is missed.

================================ ============================================== =================
target                           measured as                                    test
================================ ============================================== =================
plain latency                    first frame beat offered minus the cycle of     latency_plain
                                 the message's last beat, exactly 4, spread 0
speculative launch               first frame beat offered minus the cycle of     spec_launch
                                 the message's first beat, exactly
                                 ``SPEC_DELAY``, spread 0
back to back                     no frame offered later than the cycle after     b2b,
                                 the previous last beat was taken while a        rx_throughput
                                 plain message was free to leave
receive throughput               at least 10,000 frames back to back at one      rx_throughput
                                 beat per cycle, every segment delivered on
                                 ``m_rx``, no venue retransmission
================================ ============================================== =================

The back-to-back check knows only message frames, and takes a message of the same session as
the message frame before it as free from that frame's ``T + 3``. It is stricter than the
specification's target, which wants the first beat only once the MAC can take it. The engine
meets it because a message free to leave is handed to the framer while the frame before is on
the wire. A control frame's due cycle cannot be seen from the ports, so a gap before a control
frame is not caught.

Cover points
------------

The testbench counts its cover points at the ports and prints them at the end of each log.
No make target reads them yet, so a point that no test hits is seen only in the logs.

.. list-table::
   :header-rows: 1
   :widths: 32 48 20

   * - cover point
     - hit when
     - tests that hit it
   * - ``cp_outcome_*`` (10 bins)
     - a status record of each outcome
     - all; CLOSED by abort_queued, reopen_incarnation, reopen_twice_queued and
       incarnation_on_wire
   * - ``cp_verdict_at_T-3``, ``-2``, ``-1``
     - a speculative frame's verdict accepted that many cycles before ``T``
     - deadline_sweep
   * - ``c_verdict_before_message``
     - a verdict accepted before its message's first beat
     - e1_sts_held and most tests with speculative traffic
   * - ``c_verdict_owed``
     - a speculative message resolved before its verdict was accepted
     - e1_late_after, e1_refused_spec, e2_dead_run, e2_drop_random, deadline_sweep,
       plain_spec_random
   * - ``c_spec_resolved_without_frame``
     - a DROPPED or PAIRING message without a frame
     - e1_tag_mismatch, e2_dead_run, e1_sts_held, verdict48 and others
   * - ``c_app_tready_low``, ``c_vrd_tready_low``
     - ``s_app`` or ``s_vrd`` offered while not ready
     - ``s_app``: e1_sts_held, b2b, rx_throughput and others; ``s_vrd``: e1_sts_held,
       e2_dead_run, plain_spec_random, lengths, window
   * - ``c_sts_held_16``, ``c_rx_held_16``
     - ``m_sts`` or ``m_rx`` valid for 16 cycles without ``tready``
     - ``m_sts``: e1_sts_held, backpressure; ``m_rx``: backpressure
   * - ``c_mac_paced_inside_frame``
     - the MAC holds a beat inside a frame for its byte credit
     - all
   * - ``c_frame_back_to_back``
     - a first beat offered in the cycle after the previous last beat was taken
     - all
   * - ``c_ack_during_speculative_intake``, ``c_ack_while_speculative_head_waits``
     - a pure ACK frame ends while a speculative message is still arriving, or while a
       complete one waits for its launch cycle
     - e4_stall, spec_launch (both), reports, backpressure, plain_spec_random (both)
   * - ``c_sent_across_sequence_wrap``, ``c_rx_across_sequence_wrap``
     - a SENT segment or received bytes cross 2\ :sup:`32` (sessions 1 and 2 start near it)
     - every test with traffic on those sessions
   * - ``cp_sent_length_1``, ``_8``, ``_9``, ``_512``
     - a SENT message of that length
     - lengths and the random tests
   * - ``c_space_refusal_certain``, ``c_space_room_certain``
     - the space check finds a message that must be refused, or one that must be accepted
     - e1_refused_spec, window, plain_spec_random, e2_dead_run and most others
   * - ``c_space_judged_after_resends``
     - a SPACE refusal waits for the resends that may still hold a segment before it
     - not reached by any listed test
   * - ``c_mac_error_frame``
     - a venue frame with the MAC error flag
     - rx_mac_error
   * - ``c_reset_mid_message``, ``c_reset_mid_frame``, ``c_reset_records_owed``
     - reset falls inside a message, inside a frame, or with records owed
     - reset_mid, reset_ports
   * - ``c_register_first_cycle``
     - a register read offered in the first cycle after reset and taken by the third
     - reset_mid
   * - ``c_register_first_cycle_both``
     - a register read and write offered together from the first cycle after reset, both
       taken by the third
     - reset_ports
   * - ``c_session_opened``
     - an OPENED event read
     - all
   * - ``c_receive_run_target``
     - a back-to-back run of 10,000 frames
     - rx_throughput
   * - ``cp_event_*`` (9 bins)
     - an ``EVENT`` read of each code
     - OPENED, CLOSED, PEER_FIN, PEER_RST, RETRY_RESET, OPEN_FAILED, ABORTED by the session
       tests; PAIRING by e1_tag_mismatch
   * - ``c_parity_flip_ram_*``
     - a stored bit flipped in a RAM
     - the parity tests
   * - ``c_fast_walk_waiting``, ``c_fast_walk_parked``, ``c_fast_walk_control``
     - a fast retransmission owed while the ports show the session's walk waiting or parked, or
       while no walk is owed
     - fast_after_expiry
   * - ``c_fast_joined_under_way``, ``c_fast_joined_after_walk``, ``c_fast_joined_expiry``,
       ``c_fast_joined_no_fast``, ``c_fast_joined_last_resend``, ``c_fast_joined_before_fin``
     - a third duplicate ACK while the ports show the walk with segments left or ended, an
       expiry while the fast retransmission waits, the same expiry with none owed, and a third
       duplicate ACK during the walk's last resend or before the resend of its FIN
     - fast_meets_walk

Not covered
-----------

* The session tests measure timeouts between the commit or the previous expiry and a
  frame's first beat, with a tick of slack before and 2 ticks + 2\ :sup:`SESS_AW` + 160
  cycles after. RTT samples and Karn's rule are judged through the model's RTO range, since
  the ports show no RTO.
* The state in the cycles right after our FIN is not checked, because the specification
  shows FIN_WAIT_1 or LAST_ACK from the commit of the FIN without a cycle bound after its
  last beat. The tests read those states only while the ACK of the FIN is lost.
* The RST that an abort or a parity reset sends is required within 2,000 or 4,000 cycles, a
  bound of the tests' own, since the specification gives none.
* An ACK owed at once is held to the specification's 12 cycles by ack_at_once, for every
  kind, and by close_ours, for the ACK of the venue's FIN. ack_at_once places the segment's
  last beat only once the wire time of the frame before has passed, because the rule gives
  no bound while the MAC is not ready. The ACK of the SYN-ACK and of the first FIN are placed
  only on a wire that has been idle for several cycles, and at 16 sessions only four of the
  sessions take the rounds. rst_rfc5961 still accepts the challenge ACK within 64 cycles,
  and prints the delay it measures. close_peer_first only counts the ACK of a FIN sent
  again, 200 cycles after that FIN. ack_owed_on_wire takes each kind as answered within 64
  cycles of the later of the segment's last beat and the ``T`` of the session's frame on the
  wire, and does not require a pure ACK when a message frame of the session starts after the
  segment.
* starve_classes counts the frames ahead of a duplicate ACK from 8 cycles after its segment's
  last beat, so a message frame that starts in those 8 cycles, after the ACK was owed, is
  not counted, and it allows a ninth frame, because the ports do not show whether the first
  frame after the wait began was handed to the framer before it. The lower side of the rule
  is not checked: a lower class that leaves before 8 frames of higher classes have left is
  not reported.
* starve_joiners sees when a frame began to wait only within bounds: a duplicate ACK from 1 to
  8 cycles after its segment's last beat (or after the ``T`` of the pure ACK before it, when
  it is owed again), a resend over the expiry's window. No speculative message, walk over
  acknowledged segments or due frame kept by the wire-time guard occurs in it, so the
  exceptions of Launch order are not exercised. It counts from the latest cycle for the upper
  bound and from the earliest for the lower one, so a frame that went ahead of a free message
  having seen 8 frames from the earliest cycle but fewer from its true start is not caught.
  The lower check takes the first beat of the frame before as the earliest hand-over. Each
  walk resends one segment, so a later segment of a walk with several, which waits from the
  same expiry, is not measured.
* withdraw_wire sweeps the abort only up to 14 cycles before the frame on the wire ends,
  because the session may reach CLOSED up to 8 cycles after the write and the next frame is
  handed to the framer 3 cycles before its first beat. It cannot see whether A's frame was
  handed to the framer, so an abort that meets a queued message counts as a round too.
* ack_once_more takes an aborted frame as carrying no ACK, so at most one pure ACK may follow
  it and none is required. The specification says that an owed ACK rides on any frame
  offered within ``ACK_DELAY`` and is silent on aborted frames. The held part holds ``m_sts``
  while a frame is on ``m_mac``, because the model must see a frame before the record that
  its ``T`` writes. The pure ACK's first beat cannot be placed, so rounds whose first pure ACK
  falls from ``t2 + 1`` to ``t2 + 8`` accept one or two.
* starve_no_hold cannot see when a due walk's turn starts, so it allows 8 cycles to every
  frame held while a message was free, not only to those held by a due walk's first read.
  It finds walks that found everything acknowledged only where the ports prove one, so the
  count it prints is a lower bound. The specification gives no delay from a resolution
  without a frame to its status record, so the test takes the record cycle as the latest
  resolution, which may allow such a message one cycle more of hold than it has.
* No test counts the frames handed to the framer while a due walk reads past segments that
  need no resending, or after a due turn's hold has run out, although they count for every
  retransmission that waits. The ports show neither when a walk reads past a segment nor when
  a frame is handed over while the frame before it is on the wire. starve_classes and
  starve_joiners have no such walk, and starve_no_hold has them but judges only the holds.
  Only the bound checkers see this count: the walker checker holds the offer's due flag to a
  count of every go of class MSG or CTL, and the scheduler checker holds the goes to that
  flag. No cover point records such a frame, so which runs reach one is not measured.
* expiry_meets_ack accepts either order when the ACK's last beat lands from 29 cycles before
  to 19 after the nominal due cycle, where the ports cannot tell whether the expiry was taken
  first. Its upper bound on a resend allows 32 cycles from each frame ahead to the next, a
  figure of the test's own.
* Frames that a test builds itself with ``inject_rx`` and that are not for the host are
  unknown to the model.
* Byte strobes on register writes are not exercised: every write has all four strobes set, and
  no test writes part of a register or of COMMAND.
* The host guard check of host_load counts frames of higher classes from 8 cycles after the
  ``s_host`` frame's last beat was taken, because the ports do not show when the frame is
  whole in the FIFO.
* The length word case of parity places the failing frame by the read-ahead of the host
  FIFO that the microarchitecture gives, because the ports do not show when a length word
  is read. A flip of a word already read would show as no PARITY record, and the test fails.
  For the same reason no frame is taken on ``s_host`` from the flip until PARITY shows the
  drop, so a frame whose last beat comes in the cycles just before the read is never
  placed. It takes PARITY's word address for a length word to be the frame's first word,
  which only the microarchitecture states. Only single-bit errors are made, and no length
  word of the receive-side FIFO is flipped.
* The descriptor parity case can only see a read of the corrupted word; whether the
  reclaimer or the retransmission walker made it is not visible at the ports. Seed 220 flips
  the reclaimer's copy alone; no run flips the walker's copy alone.
* A packet on ``m_rx`` is credited to the earliest segment that holds its first byte and
  arrived after the previous packet's segment. When a dropped segment and its retransmission
  both qualify, the packet is credited to the dropped copy, so the receive room check can miss
  a wrong drop in that case.
* p1_verdict_at_resolve places A's verdict around the cycle A's record is offered on
  ``m_sts``, because the cycle in which A resolves cannot be seen at the ports. A record that
  trailed its resolution by more than 3 cycles would leave that cycle outside the sweep.
* p2_ack_after_commit sees each venue ACK taken only when it is the last of its burst (the
  bursts of 2). Inside the bursts of 4 and 8 an ACK lost in the engine would be covered by the
  next one, and only the final ``SND_UNA`` and the retransmission checks would see it.
* p3_reclaim_full_ring cannot show that a ring of dead messages was ever held whole, because
  the specification lets a dead descriptor return from the cycle after it resolved. The ring
  whose oldest message waits for its ACK is the case the ports can prove.
* The protocol models' reading of an ACK that covers a frame still being committed (last beat
  from ``T − 3`` to ``T``) and of an old duplicate ACK that reopens a closed window has no
  test. Both need a frame that a correct venue never sends (an ACK of a frame still on the
  wire, or a replayed older ACK). The venue's stray segments include an ACK beyond
  ``snd_nxt``, but ack_owed_on_wire places it 65,536 beyond, where the frame's commit does
  not change the outcome. ack_once sends the ACK at the end of the frame on the wire only
  while its last beat comes 8 or more cycles before ``T``, because the model judges an ACK
  against ``snd_nxt`` as it stands when the segment arrives, not at ``t + 4``.
* ack_once bounds the pure ACK from the later of the segment's last beat and the end of the
  message frame's wire time, a reading of the ACK-at-once bound, which the specification
  gives only for an idle MAC. When the message frame starts after the segment it may carry
  the answer, and then no pure ACK is required.
* rtx_ack_race takes the frame before a resend as on the wire from its first beat offered,
  so a hand-over one cycle after that beat cannot be told from one in the same cycle. A
  resend handed over at ``t + 9`` while the frame before had offered its first beat at
  ``t + 8`` is therefore not reported. The busy rounds place the frame ahead by the plain
  latency rule, and at 4 sessions the walk went ahead of it in every round, so only the
  full-size run has busy rounds with the ACK surely counted. The space probe is sent only
  where nothing was resent by its cycle, because a resend allowed by the rule keeps the
  space until its last beat and the common space check and the model do not follow that.
  The other direction of the rule (a segment acknowledged after the hand-over must be resent)
  is checked only for the walk's first resend offered before the ACK's last beat.
* rtx_carries_ack judges the ACK at once only by when the resend's first beat was offered,
  because its ACK number does not change. A pure ACK that leaves ahead of the resend, as the
  launch order allows, is not counted against it.
* incarnation_on_wire takes a frame of the earlier incarnation as started in time when its
  first beat is offered at most 8 cycles after the abort's write or the RST's last beat,
  because the ports do not show the cycle in which the session reached CLOSED. The retry
  reset and the parity reset, the other paths to CLOSED, are not swept.
* synack_early holds the SYN only through transmit enable, long before it could leave. An
  answer whose last beat comes while the SYN is on the wire or in the 4 cycles before its
  last beat, where the specification judges it at ``t + 4``, is not swept, and neither is a
  SYN held back by the launch order. No round has an old ``snd_nxt`` equal to ``ISS`` + 1,
  because the rule of Open then takes the answer although it came before the SYN.
* fast_after_expiry shows a walk waiting or parked through the turn rule of Launch order, read
  as follows: a turn ends with the hand-over of its segment or with the end of the session's
  walk, no session that is not due gets a turn while a due session has retransmissions owed,
  and due sessions take their turns in rotation. The ports show neither turns nor the reads of
  the walk, so in an engine that read past acknowledged segments outside its turns a round
  counted as waiting or parked could have had its walk end before the third duplicate ACK. Its
  bound lets any number of other sessions' retransmissions go ahead of a resend that is not
  due, and the 32 cycles after each frame are the test's own figure. Only a third duplicate ACK
  that arrives while the walk waits or is parked is swept. An expiry that comes between the
  duplicate ACKs, or while the fast retransmission is on the wire, is not, and neither is a
  walk that still has an unacknowledged segment below its limit when the duplicate ACKs
  arrive.
* fast_meets_walk reads the ports by the same turn rule as fast_after_expiry, so in an engine
  that read past acknowledged segments outside its turns an expiry round counted as waiting
  could have had its walk end before the new segment was committed. The walk rounds lose
  every segment, so no walk has acknowledged segments in its middle. Without a FIN the ports
  cannot tell a third duplicate ACK during the last resend's offer from one while the walk is
  parked after it, because both leave the walk with nothing more to resend, so the last
  resend rounds judge them as one case. A third duplicate ACK whose last beat comes in the 8
  cycles before the hand-over of the walk's last segment may take effect before or after that
  hand-over, so either outcome is allowed there, and a walker that fails only when the two
  meet in one cycle is not found by these rounds. In the expiry rounds the ports do not show when the walk read each old segment, so
  whether one still unacknowledged at its read was resent is judged only by the walk rounds.
  A third duplicate ACK during the expiry's window itself, from its earliest to its latest
  cycle, is not swept. The 32 cycles after each frame in the bound are the test's own figure.
