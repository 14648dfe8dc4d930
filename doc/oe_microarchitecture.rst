Order-entry engine microarchitecture
====================================

The engine is a set of one-clock pipelines sized for back-to-back minimum frames in both
directions. ``sptr_oe`` is the top. It holds the reset synchronizer, the send buffer
(``sptr_oe_sbuf``), the descriptor fate RAM and the receive buffer, and wires the units
below. Every RAM is one-port or one-read-one-write behind the project's wrappers
(``sptr_ram_sp``, ``sptr_ram_2p``), with one parity bit per data byte.

::

   s_app ─► txin ─► send buffer (sbuf) ─────────────► txfrm ─► m_mac
   s_vrd ─►  │ launch queue, verdict FIFO ─► txsched ─┘  │ └─► m_sts
             │          ▲ free                ▲ requests  │ fate, commits
   s_mac ─► rx ─► receive buffer ─► rxdel ─► m_rx         ▼
             └─ segment events ─► ctl (session state, reclaimer) ◄── csr ◄─ s_axil
                                   └─ events, read-back ─► csr ─► irq

===================== ==========================================================================
unit                  job
===================== ==========================================================================
``sptr_oe_txin``      message intake and checks, payload sum, send buffer writes, launch queue,
                      verdict FIFO and owed count, buffer and descriptor free counts
``sptr_oe_sbuf``      send buffer RAM, write phase for txin and read phase for txfrm, parity
``sptr_oe_txsched``   frame choice, launch cycle, wire-time guard, launch checks, no-frame
                      resolutions
``sptr_oe_txfrm``     header build and checksums, payload shift, commit and abort, ``snd_nxt``,
                      descriptor fate, status FIFO, verdict take, IP ID
``sptr_oe_rx``        frame parser and checks, session match, receive buffer writes with
                      rollback, segment events
``sptr_oe_rxdel``     receive buffer reads, realignment, ``m_rx``, receive buffer head
``sptr_oe_ctl``       event pipeline over the session state, control-frame requests, delayed
                      ACK, reclaimer
``sptr_oe_csr``       AXI4-Lite registers, session configuration, commands, event FIFO,
                      counters
===================== ==========================================================================

Cycle numbering
---------------

``cyc`` is a free-running 16-bit cycle counter in ``sptr_oe_txsched``, zero after reset, used
only for differences within a frame's life. Times below are cycles relative to port events:
``F`` and ``E`` are the cycles of a message's first and last accepted beats, ``T`` the cycle in
which its frame's last beat is first offered, ``t`` the cycle in which a received frame's last
beat arrives.

======== ======================== =====================================================
cycle    unit                     event
======== ======================== =====================================================
F        txin                     first beat: checks, reservation, launch queue push
E        txin                     last beat: length check, sum closes
E+1      txin                     head entry shows ``complete`` with sum and outcome
E+2      txsched                  ``sched_go`` registered (plain head, engine idle)
E+4      txfrm                    first frame beat offered (``sched_go`` + 2)
T−1      txfrm                    fate registered from the verdict FIFO head
T        txfrm                    last beat offered with the fate; status record,
                                  descriptor fate write, verdict take, ``snd_nxt``
T+1      txsched                  launch checks of the next message of the session
t        rx                       last beat of a received frame
t+3      rx                       segment event to ctl, or rollback
≤ t+6    ctl                      ``rcv_nxt`` written
======== ======================== =====================================================

A speculative head launches with ``sched_go`` at ``F + SPEC_DELAY − 2``, so its first beat is
offered at ``F + SPEC_DELAY``. Each launch queue entry keeps a countdown loaded with
``SPEC_DELAY`` at its first beat, so a head that waited long never wraps a stamp.

Buffers and RAMs
----------------

==================== ===================================== ============ ========================
RAM                  words                                 kind         users
==================== ===================================== ============ ========================
send buffer          2\ :sup:`SESS_AW + SBUF_AW` × 144     one port     txin writes in even
                                                                        cycles, txfrm reads in
                                                                        odd cycles
descriptor fate      2\ :sup:`SESS_AW + DESC_AW` × 43      1R1W         txfrm writes, ctl reads
receive buffer       2\ :sup:`RBUF_AW` × 144               one port     rx writes in even cycles,
                                                                        rxdel reads in odd ones
==================== ===================================== ============ ========================

A send buffer word holds message bytes ``16k`` to ``16k + 15`` of one message, byte ``i`` in
bits ``8i+7:8i``, with 16 parity bits above. The phase is a flop in ``sptr_oe_sbuf`` that
toggles every cycle; txin collects two beats and writes in the next write phase, and the last
word of a message is written by ``E + 2``. The framer reads one word per read phase, so both
sides move one beat per cycle.

The session's send buffer is a ring of 2\ :sup:`SBUF_AW` words. txin owns its tail and a count
of free words, and the descriptor tail and free count; the reclaimer in ctl owns the heads and
returns space to txin by a free pulse. A message refused at its last beat rolls the tail back.

The fate entry of descriptor ``d`` of session ``s`` is ``{sent, length[9:0], seq[31:0]}``,
written once when the message resolves (``sent`` clear for every outcome but SENT).
Descriptors of a session resolve in order, so the resolved count per session (txfrm) tells the
reclaimer where to stop.

The receive buffer is one ring shared by all sessions. rx writes every frame from beat 0 as it
arrives, and at the end either keeps it (a session segment with payload that passed every
check) or rolls the write pointer back to the frame's start. Kept frames are therefore in
arrival order, and ctl answers each with one delivery command in the same order.

Unit interfaces
---------------

Buses that carry one value per session are flattened, session ``s`` in bits ``[s*W +: W]``.
``NS`` is 2\ :sup:`SESS_AW`. Every valid below is a one-cycle pulse unless it has a ready.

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
``lq_outcome``         4        SENT while accepted, else the intake refusal
``lq_desc``            DESC_AW  descriptor index (accepted messages)
``lq_start``           SBUF_AW  first word in the session's ring
``lq_sum``             16       ones' complement sum of the payload (valid when complete)
``lq_complete``        1        from ``E + 1``: last beat in, sum and outcome final
``lq_remain``          7        beats still to arrive, by the stated length
``lq_due``             1        the countdown reached zero (``cyc ≥ F + SPEC_DELAY − 2``)
``lq_countdown``       8        cycles until ``lq_due``
``lq_pop``             1        from txsched: the head left (launched or resolved)
====================== ======== ==============================================================

txin to txsched and txfrm: verdicts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``vrd_valid``, ``vrd_send`` and ``vrd_tag`` show the verdict FIFO head. ``vrd_take`` (from
txfrm, one per resolved speculative message) pops the head when ``vrd_valid`` is set and
otherwise adds one to the owed count. An arriving verdict is discarded while the owed count is
nonzero and decrements it; otherwise it is pushed. A verdict accepted at cycle ``c`` is shown
at ``c + 1``.

ctl to txin, txsched and txfrm: session view
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ============ ==========================================================
signal                 width        meaning
====================== ============ ==========================================================
``ctl_data_ok``        NS           ESTABLISHED or CLOSE_WAIT, send enable set, no close or
                                    abort pending (intake check)
``ctl_send_ok``        NS           ESTABLISHED or CLOSE_WAIT (launch check)
``ctl_snd_una``        NS × 32
``ctl_snd_wnd``        NS × 16
``ctl_peer_mss``       NS × 16
``ctl_rcv_nxt``        NS × 32      ACK number for frames
``ctl_req_ack``        NS           a pure ACK is due now
``ctl_req_syn``        NS           SYN is due
``ctl_req_fin``        NS           FIN is due
``ctl_req_rst``        NS           RST is due
``ctl_req_probe``      NS           window probe is due
``ctl_rtx_req``        NS           retransmission walk of the session is due
``rcl_free``           1            reclaimer freed one descriptor
``rcl_free_sess``      4
``rcl_free_words``     6            its words, 0 to 32
====================== ============ ==========================================================

txsched to txfrm: frames and no-frame resolutions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sched_go`` starts a frame; its first beat is offered two cycles later when the framer is
idle, and in the cycle after the previous frame's last beat is taken when the framer is busy.
The framer accepts a go while ``frm_ready`` is high, which is while at most one frame is on
the wire and none waits.

====================== ======== ==============================================================
signal                 width    meaning
====================== ======== ==============================================================
``sched_go``           1        start a frame
``sched_cls``          2        MSG, CTL, RTX, HOST
``sched_sess``         4
``sched_kind``         3        control frame kind
``sched_spec``         1        message frame decided by a verdict at its last beat
``sched_tag``          16
``sched_len``          10
``sched_desc``         DESC_AW
``sched_start``        SBUF_AW
``sched_sum``          16
``sched_res``          1        resolve the head message without a frame
``sched_res_outcome``  4
``frm_ready``          1        the framer takes a go
``frm_msg_open``       1        a message frame is launched and not yet resolved
``frm_fate_valid``     1        in cycle ``T``: the open message frame resolved
``frm_fate_commit``    1        its fate
``frm_sts_room``       1        the status FIFO has room for every record now owed
``frm_snd_nxt``        NS × 32  ``snd_nxt`` per session
``sched_ctl_sent``     1        a control frame was launched (to ctl, with sess and kind)
====================== ======== ==============================================================

A plain message always has ``sched_spec`` clear. A speculative message whose verdict is in
the FIFO at launch is launched with ``sched_spec`` set like any other: the verdict is still at
the FIFO head at ``T − 1`` because verdicts are taken only at resolutions, which are serial.

txfrm to ctl: commits
~~~~~~~~~~~~~~~~~~~~~

``frm_sent`` pulses at ``T`` of every committed message frame and at the last beat of every
control frame, with ``frm_sent_sess``, ``frm_sent_kind`` (data or control kind) and
``frm_sent_ack``, the ACK number the frame carried. ctl clears an owed ACK when the carried
ACK number equals ``rcv_nxt``.

txfrm also writes the fate RAM and counts resolutions per session (``frm_res_count``,
``NS × DESC_AW``, the next descriptor to resolve).

rx to ctl: segment events
~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ======== ==============================================================
signal                 width    meaning
====================== ======== ==============================================================
``seg_valid``          1        one checked segment of a session, at ``t + 3``
``seg_sess``           4
``seg_flags``          8        TCP flags byte
``seg_seq``            32
``seg_ack``            32
``seg_wnd``            16
``seg_len``            11       payload bytes
``seg_mss``            16       MSS option of a SYN, zero when absent
``seg_kept``           1        the frame is kept in the receive buffer (payload nonzero)
``seg_data``           RBUF_AW+4  buffer address of payload byte 0 (word, byte)
``seg_end``            RBUF_AW  the word after the frame, where the ring's next frame starts
====================== ======== ==============================================================

ctl takes a segment event in the cycle it arrives; segment events are at least 7 cycles
apart, because a segment frame has at least 7 beats.

ctl to rxdel: delivery commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One command per kept frame, in ring order, through a FIFO in rxdel as deep as the most frames
the ring can hold (2\ :sup:`RBUF_AW` / 4): ``dlv_valid``, ``dlv_sess``, ``dlv_from``
(RBUF_AW+4, first new byte), ``dlv_len`` (11, zero to discard) and ``dlv_end`` (RBUF_AW).
rxdel sends ``dlv_len`` bytes from ``dlv_from`` on ``m_rx`` and then moves the ring head to
``dlv_end``. ``rbuf_head`` goes back to rx for the room check.

csr
~~~

csr holds the global registers and every session's configuration in flops and drives them
flat to the units. A command (``cmd_valid``, ``cmd_sess``, ``cmd_code``) waits in csr until
ctl takes it (``cmd_ready``). Events (``ev_valid``, ``ev_sess``, ``ev_code``) come from ctl and
txfrm, each source through a one-entry holding register, into the 16-entry event FIFO. Counter
pulses come from txfrm (outcome), rx (drop cause, segments per session) and ctl.

Session control pipeline
------------------------

ctl holds every session's variables in flops. Events from four sources (segments, commits,
commands and the timer scan) are arbitrated into one pipeline of two stages: stage 1 reads
the session's variables (with a forward of the result that stage 2 writes in the same cycle)
and stage 2 computes and writes them. Segments have priority, then commits, then commands,
then timer expiries. A commit, command or timer event of session ``s`` is not issued in the
cycle after another event of ``s``; each waits meanwhile in a one-entry holding register of
its source. Segment events are never held off, also in the cycle after another event of their
session: stage 1 then reads the session through the forward of stage 2's result. Their own
spacing of 7 cycles leaves room for the other sources.

The reclaimer is outside that pipeline. It scans sessions in turn, reads the fate of the
session's head descriptor when the head is below ``frm_res_count``, and frees it when it is
dead or ``seq + length ≤ snd_una``; it writes only the descriptor and buffer heads, and
returns the freed words to txin.

Delayed ACK: an accepted segment with payload sets the session's owed flag and an ACK
deadline ``cyc + ACK_DELAY``; ``ctl_req_ack`` rises at the deadline, or at once for a
duplicate or challenge ACK. The flag clears on a ``frm_sent`` that carried the current
``rcv_nxt``.
