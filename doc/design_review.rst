Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and were given
only the customer's requirements and the plan. They worked concrete cases through it step by
step and recomputed its budgets, and reported only faults they could show with a failing case.
A second review of the plan later added cases S1 to S4. The Gate-X plan and the exposure
write buffer were reviewed the same way before their RTL was written, by a reviewer given only
the requirements and those parts of the specification, and added cases X1 to X7. Every fault
below was fixed in the plan or the specification before the affected RTL was written. The last
column names the test or run that shows the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - Gate-X: an order carrying a nonzero handle field is stamped with another handle and its
       CRC is patched with the map of the new handle alone, so the venue drops it while its
       exposure and handle stay booked.
     - high
     - The CRC is patched with the map of the input field XOR the stamped field, the input
       field read from the hold ring.
     - Gate-X test ``x_stamp`` (random nonzero input handle fields); the Gate-X scoreboard
       recomputes the CRC of every pass, and the tx checker asserts it.
   * - R2
     - An exposure access or a report reaching the exposure stage in the cycle an order of the
       same account commits selects the stale value and overwrites the order's addition.
     - high
     - Exposure arrivals are kept at least ``EXPO_GAP`` cycles apart whatever their kind; an
       access enters at the exposure read stage only in a free cycle.
     - Test ``xacc_mixed`` (reads, sets and adjusts next to orders of the same account
       and issuer, running sums compared); the exposure checker asserts the spacing of
       arrivals.
   * - R3
     - A job announced only one cycle ahead lets a report scheduled two cycles before an order
       reach the exposure stage first and be overwritten.
     - high
     - The order job issues at anchor + 3 and is announced at anchor + 1; the decision is still
       final by cycle 44 (stage map in the microarchitecture note).
     - Test ``latency_gaps`` (idle cycles before the last beat); the rx checker asserts
       every job issues two cycles after its announcement.
   * - R4
     - The exposure loop needs four stages under the stage rule, and the reservation adds two
       more carry chains.
     - medium
     - One 64-bit add and one 64-bit compare side by side in the select stage, with limit −
       notional formed a stage earlier; the select stage is its own module so that it can be
       synthesized alone.
     - ``make synth-expo-sel``: the select stage alone meets 2,083 ps at the slow corner with
       8 ps to spare by the synthesis estimate (2,994 cells); ``make synth`` meets the clock
       for the whole design.
   * - R5
     - With the reject port held off and one-beat runts in every cycle, pushes lag acceptance
       and 65 descriptors enter a 64-entry queue, or the ring overflows into a held pass.
     - high
     - Ring beats and a descriptor are reserved by credit at a message's first beat, and
       ``s_ord_tready`` is a register driven by the credits.
     - Tests ``flow_runt`` and ``flow_pass`` (each port held off until tready falls, then
       released); ring and queue overflow assertions in the rx checker.
   * - R6
     - Gate-X: a cancel closes a handle and its reservation word then fails parity, so the
       exposure stays booked and the handle is lost.
     - medium
     - When the reservation word is good, the reservation is updated and the release is applied
       to every exposure word with good parity, skipping only a corrupt word, which software
       then sets. A corrupt reservation word releases nothing and is rewritten as the priced
       remaining (0 when closing). The open-order update stands and a closing report frees the
       handle.
     - Gate-X tests ``x_expo_parity`` (parity injection on each exposure word with a cancel
       and a partial fill in flight) and ``x_parity_changed``.
   * - R7
     - One flipped bit in a bucket word rejects every order of the account with PARITY until a
       reset; the same holds for open-order and free-handle words.
     - medium
     - A corrupt bucket word is rewritten as an empty bucket at the current tick; table,
       exposure and (Gate-X) open-order words are repaired by software; a corrupt free-handle
       word is a listed limitation of Gate-X.
     - Test ``parity``: a corrupt bucket rejects with PARITY, is rewritten as empty and refills.
   * - R8
     - A 32-bit tick wraps in 71.6 minutes at 1 µs, so an idle account computes almost no
       refill; the refill chain is longer than 8 cycles.
     - high
     - 48-bit tick counter, elapsed ticks saturated at 65,535 before the multiply, and the
       bucket read placed late enough that the previous order's write has landed.
     - Tests ``bucket`` (empty, refill, burst cap) and ``bucket_idle`` (an account idle
       for exactly 65,536 ticks).
   * - R9
     - A reject for an impossible date, an undefined convention, a CRC error or a parity error
       carries whatever the datapath computed, which a model cannot match.
     - medium
     - Principal and accrued are zero for every reason from FRAMING to UNSUPPORTED.
     - Every test: the scoreboard compares every record field; ``limit_reasons`` reaches
       each reason.
   * - R10
     - The accrued chain does not fit the budget under the stage rule, and N from a far dated
       date needs 18 bits.
     - medium
     - N × reciprocal formed early, carry-save hand-off, the +1 folded into the notional add.
       The 2,047-day cap of the plan was dropped again after S2.
     - Test ``latency`` (48 cycles, spread 0), the accrual unit testbench at the
       documented error bound, test ``pricing_long_first``, and ``make synth``.
   * - R11
     - Beats 0 to 6 arrive in cycles 0 to 6 and beat 7 in cycle 60; no design can answer in
       cycle 48.
     - low
     - The due cycle counts idle cycles inside the stored beats; the target is measured on
       gap-free input.
     - Tests ``latency`` (gap-free target) and ``latency_gaps`` (the due-cycle rule with
       idle cycles).
   * - S1
     - Gate-X: after a reset alone the free list hands out handle 0 again while the venue may
       still fill the order that held it before the reset; the fill books to the new owner and
       releases its reservation.
     - high
     - The specification keeps the global kill engaged after reset until software confirms that
       every earlier order is closed at the venue and its reports have drained.
     - Gate-X test ``x_reset_old`` (old reports after a reset with live orders change nothing
       and are counted as NOT_OPEN).
   * - S2
     - A 30/360 bond paying at maturity (dated 2020-01-15, maturity and first coupon
       2030-01-15) settled on 2026-01-15 accrues over N = 2,160 and was rejected as UNSUPPORTED
       by the 2,047-day cap, although only ACT/ACT ICMA may be rejected there.
     - high
     - N is carried in 18 bits, which covers the whole date range, and the span rejection is
       gone; the numerator grows to 90 bits.
     - Test ``pricing_long_first``: the bond of the case is priced exactly (N = 2,160).
   * - S3
     - A commit left pending during the sweep, or behind lookups, takes whatever the staging
       registers hold when it is finally written, mixing two entries.
     - high
     - A commit command copies the index and the whole staged entry when accepted, and a
       further command to that table stalls until the copy is written. Exposure-access
       operands are copied the same way.
     - Test ``commit_race`` (four commits to one table back to back, the staging
       registers rewritten while each is pending) and ``reset_first`` (a commit issued
       during the sweep).
   * - S4
     - Gate-X: a closing report whose instrument read fails parity is dropped, so its
       reservation and handle are stranded.
     - medium
     - The report still reaches the exposure stage with its pricing marked invalid; a closing
       report releases the whole reservation and frees the handle, a partial fill keeps it.
     - Gate-X test ``x_ins_parity`` (instrument parity on a closing fill and on a partial
       fill).
   * - X1
     - Gate-X: with valid reports every 4 cycles, each blocking the open-order port from its
       select to its write-back, an open-order commit never finds its window, so OOT_CMD stays
       busy and holds the register write channel, a kill write behind it included.
     - high
     - A commit takes the port in any cycle without another write; the write-back of a report
       on the same handle whose select came before the commit is dropped, and a later report
       sees the commit through the newest-entry select. Read-back uses a free read slot. The
       busy bound is stated.
     - Gate-X test ``x_oot_starve`` (commits and read-backs against reports at full rate);
       the oot checker asserts the command's bound.
   * - X2
     - Gate-X: a reservation access arriving two cycles after an order on the same handle
       searches the write buffer in the cycle the order's reservation enters it and misses
       it, so an adjust overwrites the order's notional.
     - medium
     - The order's reservation write also loads the reservation forward register.
     - Gate-X test ``x_rsv_access``; the exposure checker asserts that every select uses the
       newest value of its key.
   * - X3
     - Gate-X: parity errors break "a closed order releases exactly what it reserved". A
       corrupt reservation word on a closing report leaks its notional, an entry parity error
       on a closing report loses the handle uncounted, and a partial fill with invalid
       pricing would rewrite a corrupt reservation with good parity.
     - medium
     - Stated as the specification's parity rules: the notional of a corrupt reservation stays
       booked and software removes it by an exposure-access adjust, taking the handle from
       PARITY; a handle lost to entry parity is counted in XLOST; a partial fill with invalid
       pricing leaves a corrupt reservation word as stored.
     - Gate-X tests ``x_expo_parity``, ``x_parity_changed`` and ``x_lost_head``.
   * - X4
     - Gate-X: a report issues two jobs one cycle apart, so five jobs can fall in eight cycles,
       while per-job contexts were sized for jobs eight cycles apart.
     - medium
     - Every shared unit accepts a job every cycle; the microarchitecture gives each context's
       depth, and the checkers assert that no live context is overwritten.
     - Gate-X test ``x_rate`` (one report every 4 cycles beside one order every 8, over
       10,000 reports) with the checkers bound.
   * - X5
     - Gate-X: the scheduler's worked example was wrong, and the branch for an access that has
       waited 8 cycles looked unreachable.
     - low
     - The example is corrected and the wait bounds of reports and accesses are stated and
       asserted. An access books only when no report waits, and the branch for an access that
       has waited 8 cycles is removed: a proof of the scheduler under the specified traffic
       shows that a report waits at most 4 cycles and an access at most 7.
     - Formal proof ``sptr_scheduler.prove`` in ``make formal``; Gate-X tests ``x_starve``,
       ``x_arrivals`` and ``x_rate`` reach the longest waits; the scheduler checker asserts the
       wait bounds.
   * - X6
     - Gate-X: the reservation forward was stated for a previous arrival two cycles earlier
       only, but an access commits three cycles after its arrival, so a report three cycles
       after an access on the same handle needs it too.
     - low
     - The forward condition is stated generally and holds at gaps of 2 and 3 cycles.
     - Gate-X test ``x_rsv_report_meet``, which sweeps a reservation set across a partial fill
       on its handle; the exposure checker's newest-value assertion.
   * - X7
     - Gate-X: the 64-bit subtract of the reservation select was declared a second timing
       exception without a measurement.
     - low
     - Measured: the reservation select alone meets 2,083 ps at the slow corner with 6 ps to
       spare, and the full Gate-X build meets it too, so the exception stands with its figure.
     - ``make synth-expo-rsv``.


Order-entry engine
------------------

The plan of the order-entry engine was reviewed once, before any design work, by a reviewer
given only the requirements and that plan, who covered ordinary operation, limits and errors,
and the budgets. The plan and the engine's specification carry each fix. Rows found later by
the protocol models are added below the review's own.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - The status port is held off, the launch queue fills and ``s_app_tready`` falls while
       the verdict source runs on. A verdict that arrives before its message finds no
       speculative message waiting and is dropped, so the message takes the next verdict
       (send) and an order that the gate rejected reaches the venue. A LATE message whose
       verdict arrives after it resolves shifts the pairing the same way.
     - high
     - Verdicts pair with speculative messages strictly by count and are never dropped.
       Early verdicts wait in a FIFO with ``tready``; a message resolved without its verdict
       owes one and discards the next arrival; the verdict carries the message's tag and a
       mismatch fails closed (PAIRING).
     - Tests ``e1_sts_held``, ``e1_late_after``, ``e1_refused_spec`` and
       ``e1_tag_mismatch``; the status scoreboard checks every commit against its own
       verdict.
   * - E2
     - A session is idle and 64 speculative orders all get verdict drop. Their descriptors
       are dead, nothing is sent and no ACK comes, so a rule that frees only what lies wholly
       below ``snd_una`` never frees them and every later order is refused for space. One
       dead descriptor at the head blocks in-order reclaim the same way.
     - high
     - The reclaimer walks each ring in order and frees dead descriptors (dropped, LATE,
       refused at launch) as well as sent ones wholly below ``snd_una``. Only a refusal at
       intake rolls the tail back.
     - Tests ``e2_dead_run`` (a long run of dropped and LATE messages on one session, then
       plain messages that must be accepted) and ``e2_drop_random``.
   * - E3
     - A pure ACK due 8 cycles before a speculative launch passes a guard that counts 8 beats
       at one per cycle, but at 25 Gb/s with preamble, gap and FCS it holds the MAC about 13
       cycles, so the speculative frame leaves 5 cycles late.
     - medium
     - The guard counts wire time (bytes, at least 60, plus 24 bytes of overhead, at the
       ``MAC_RATE`` register's rate), not beats.
     - Test ``spec_launch``: the speculative first beat exactly ``SPEC_DELAY`` after the first
       message beat with ACKs queued around its launch cycle.
   * - E4
     - A 512-byte speculative message arrives over 64 cycles with ``SPEC_DELAY`` 31, or its
       source stalls mid-message. Past its launch cycle no frame can end before it, so ACKs
       and frames of every other session wait until its payload completes.
     - medium
     - The guard takes the later of the launch cycle and the payload's earliest completion
       at one beat per cycle, so a head short of its payload never blocks the other classes.
     - Test ``e4_stall``: a speculative message stalled mid-payload while other sessions owe
       ACKs, which must leave.
   * - E5
     - The venue advertises a zero window for 0.5 s with everything acknowledged. Probes at
       1, 3, 7 ms and so on are each answered without advancing ``snd_una``, yet count toward
       ``RETRY_MAX`` = 8, and the engine resets a healthy session after 191 ms.
     - medium
     - Probes are zero-length segments at ``snd_una`` − 1 that back off to ``RTO_MAX`` and
       continue while answered; any segment from the peer clears the unanswered-expiry
       count, so only silence counts toward ``RETRY_MAX``.
     - Test ``e5_probe`` of the session-control unit testbench: a zero window held for about
       ten ``RTO_MAX`` periods with every probe answered, through which the session must stay
       up, then a silent peer, which must reset it after ``RETRY_MAX`` expiries; at the
       top, ``e5_zero_window`` (seeds 304 at 4 sessions and 314 at 16) with the venue
       answering probes for ten ``RTO_MAX`` periods, then silent.
   * - M1
     - Found by the pipeline model: the verdict FIFO is empty and a speculative message
       resolves in the very cycle its verdict is accepted. The verdict is both owed and
       pushed, so every later speculative message takes the previous message's verdict.
     - high
     - A verdict accepted as its message resolves with the FIFO empty is discarded against
       that message, which then owes nothing (stated under Verdicts).
     - Test ``p1_verdict_at_resolve`` (the verdict swept around the resolving cycle, at two
       FIFO sizes).
   * - M2
     - Found by the pipeline model: a commit event of a session issued at ``T + 1`` holds off
       that session's segment event (an ACK) at ``T + 2`` under the two-cycle spacing rule,
       and a segment event has nowhere to wait.
     - medium
     - Segment events are never held off; the segment passes one fixed register stage, so the
       arbiter keeps the next cycle free of other events of its session.
     - Test ``p2_ack_after_commit`` (ACKs 1 to 4 cycles after a commit) and the session
       control unit testbench.
   * - M3
     - Found by the pipeline model: once every descriptor of a ring is resolved, a resolved
       count as wide as the ring index wraps onto the reclaimer's head, the reclaimer stops
       and every later message is refused for space.
     - high
     - The resolved count and the head carry one extra bit.
     - Test ``p3_reclaim_full_ring`` at 2 to 64 descriptors.

Per-frame starvation counts and withdrawn frames
------------------------------------------------

The change to a starvation count per waiting frame, and the withdrawal of every frame whose
session reaches CLOSED before its first beat, were reviewed the same way before their RTL was
written, by a reviewer given the requirements, the fault report and the plan. The
specification carries each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - Two sessions become due on the same message go. The first one's walk passes over
       about 40 acknowledged descriptors, one a cycle, while the second waits for its turn
       and holds every go, so a free message waits with the MAC idle.
     - medium
     - A due turn holds only from the hand-over that starts it until its first read is
       decided, never past 8 cycles from that hand-over, and turns that follow without a
       hand-over hold nothing.
     - Test ``starve_no_hold``; the walker checker's ``a_due_wait_bounded`` and
       ``a_due_wait_after_handover``, the scheduler checker's ``a_rtx_due_wait_bounded``.
   * - L2
     - A walk that is not due still shows its offer in the cycle after the go that makes
       another session due, so a ninth message can be handed over; a take in the cycle the
       offer is withdrawn would resend the segment twice.
     - medium
     - The yield is decided from the count that includes the go of its own cycle, and the
       offer of a walk about to yield is hidden from that cycle on, so no take can meet it.
     - The walker checker's ``a_not_due_hidden`` and ``a_take_not_due``; test
       ``starve_joiners``.
   * - L3
     - A later expiry restarts a due walk from its head: a count per segment cannot be kept
       by a walk that resends in order, and a count kept per session makes the re-owed first
       segment due at once.
     - medium
     - The retransmissions of a session wait together, from the request that owes the first
       of them until none is owed (Launch order).
     - Test ``starve_joiners`` (resends).
   * - L4
     - A pure ACK whose ACK number goes stale while it waits is answered again from its
       commit, and the answer can see 9 message frames counted from the segment that owed it.
     - medium
     - The wait of an ACK owed again begins at the processing of the stale pure ACK's commit,
       by its ``T + 8`` (Launch order).
     - Test ``starve_joiners`` seed 346.
   * - L5
     - A host length word fails parity while a frame whose last beat was accepted in the
       cycle before is not yet visible to the reader; a clamp that counted that frame would
       give it the counts of the dropped frames.
     - low
     - The drop takes the frames whose last beat was accepted two cycles or more before it
       (Parity); the frame accepted later is added after the clamp, so the clamp is exact.
     - The host FIFO checker's ``a_seen_exact`` and ``a_waiting_exact``; no test flips a
       length word.
   * - L6
     - The planned checks could not fail on a ninth frame (counts saturate at 8), fired on a
       speculative head that the rule allows, and the testbench still allowed 9 frames.
     - low
     - The checkers keep counts of their own that run past 8 and exempt the speculative
       head; ``starve_joiners`` counts to 8.
     - Tests ``starve_joiners``, ``starve_no_hold``; the scheduler, walker and host FIFO
       checkers.
   * - L7
     - A due host frame too long for the wire-time guard while a plain head is still
       arriving: either the head misses ``E + 4`` or the host frame sees a ninth frame.
     - medium
     - A due frame kept back by the guard holds every other go, a free speculative head
       excepted, and the ``E + 4`` target gives way to a due frame of another class.
     - The scheduler checker's ``a_host_due_first`` and ``a_rtx_due_first``, the walker
       checker's ``a_starve_bound`` (``stress_random`` seed 203).
   * - L8
     - A withdrawn retransmission has no ``T``; without its ``frm_rtx_done`` the walker's
       hold stays up, the reclaimer never drains the session, and after the reopen every
       message is refused with SPACE.
     - high
     - Every RTX go gives exactly one ``frm_rtx_done``, a withdrawn one in the cycle after
       its withdrawal, without the retransmission counter; its segment becomes freeable.
     - Test ``incarnation_on_wire`` (the resend variant); the framer checker's
       ``a_withdrawn_rtx_done`` and ``a_rtx_done_in_order``.

Walker and session-control readings
-----------------------------------

Readings of the walker, the scheduler and session control against the specification, by
reviewers who had no part in the code, found the faults below in the RTL as built, not in a
plan. Each was mended in the RTL, and the specification states the rule where it was silent.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - W1
     - An expiry's walk waits for its turn or is parked; the venue acknowledges everything
       below its limit, new data is sent and lost, and three duplicate ACKs owe a fast
       retransmission. The walk keeps the expiry's limit, ends with nothing resent, and only
       the next expiry recovers.
     - high
     - A fast retransmission met with an expiry's walk owes one more resend, the next
       unacknowledged segment wherever it lies when nothing below the limit is left.
     - Test ``fast_after_expiry``; the walker checker's ``a_kept_offers_oldest``.
   * - W2
     - A fast retransmission owed while an expiry's walk is under way restarts the walk from
       the oldest segment, so segments already resent by that walk go out twice.
     - medium
     - The walk keeps its place and limit and owes one more resend.
     - Test ``fast_meets_walk`` (rounds under way), ``rtx_ack_race`` seed 355; the walker
       checker's ``a_place_forward``.
   * - W3
     - An expiry that comes while a fast retransmission is owed takes over its walk without
       the debt, and with everything below the expiry's limit acknowledged resends nothing.
     - medium
     - The expiry's walk keeps the fast retransmission's debt.
     - Test ``fast_meets_walk`` (expiry rounds).
   * - W4
     - The hold of a due retransmission turn runs through the 8th cycle after the go, one
       cycle past the 8th after the hand-over that the specification counts from.
     - low
     - The walker counts 7 cycles from the go.
     - The walker checker's ``a_due_wait_bounded`` and the scheduler checker's
       ``a_rtx_due_wait_bounded``, which fail on the earlier walker in ``seq_wrap`` seed 316
       and ``stress_random`` seeds 229 and 504.
   * - W5
     - A SYN-ACK for ``ISS + 1`` that arrives while transmit enable holds the SYN opens the
       session with the ``snd_nxt`` of the previous incarnation, so its messages carry stale
       sequence numbers; an RST with ACK closes it the same way.
     - high
     - In SYN_SENT the ACK number must also equal ``snd_nxt``.
     - Test ``synack_early`` at the top and in the session-control unit testbench; the
       session-control checker's ``a_opened_at_snd_nxt``.
   * - W6
     - The mend of W2 loses the owed resend when the third duplicate ACK comes as the walk takes
       its last segment, or while it is parked after it (always so with a FIN in flight): the
       walk has read past every segment and ends, though the first resend was lost again.
     - medium
     - A walk that owes the resend and has read past every segment goes on once from the
       reclaimer's head and resends the oldest unacknowledged segment.
     - The walker checker's ``a_kept_not_lost`` and ``a_wrap_owed``, which fail on the walker
       before the mend in a unit bench kept outside the repository; test ``fast_meets_walk``
       (rounds at the last resend and before the FIN) places the case only within the 8 cycles
       an ACK takes to count.
   * - W7
     - An expiry in the cycle the scheduler decides a fast walk's offer records the debt as
       unpaid, and the walk resends a segment beyond the expiry's limit.
     - low
     - The go in the cycle after an expiry joins a fast walk pays the debt.
     - The walker checker's ``a_offer_below_limit``, which fails on the walker before the mend
       in a unit bench kept outside the repository; no engine test places the case.
