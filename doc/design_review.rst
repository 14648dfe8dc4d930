Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and were given
only the customer's requirements and the plan. They worked concrete cases through it step by
step and recomputed its budgets, and reported only faults they could show with a failing case.
A second review of the plan later added cases S1 to S4. Every fault below was fixed in the plan
or the specification before the affected RTL was written. The last column names the test or
run that shows the fix; Gate-X rows wait for that build.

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
     - Gate-X, not built yet: a top-level test with random nonzero handle fields whose
       scoreboard recomputes the CRC of every pass.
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
     - A report whose exposure or reservation words fail parity applies to none of them, its
       open-order update stands, its reservation is cleared and a closing report frees the
       handle.
     - Gate-X, not built yet: parity injection on each exposure RAM with a cancel and a partial
       fill in flight.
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
     - Gate-X, not built yet: old reports arriving after a reset must change nothing.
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
     - Gate-X, not built yet: parity injection on the instrument read of a closing report.
