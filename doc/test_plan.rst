Test plan
=========

We verify the gate at two levels. The top-level testbench drives the whole gate through its
three ports and compares every output record with the reference model. Two unit benches check
the calendar unit and the accrual unit alone, because their input space is too large to reach
through orders. Every test runs in the simulator with the bound checkers' assertions on, and
again under Verilator for coverage (``make coverage``).

Checks common to every top-level test
--------------------------------------

The testbench scoreboard applies these checks to every message of every test, so the tables
below list only what a test adds:

* one record per input message, in input order, on exactly one port
* every pass byte-identical to its input message, and every reject field equal to the model's
  (client order ID, principal, accrued, sequence number, ingress count, stored beats, reason)
* the first output beat in the exact due cycle, or as soon as backpressure allows
* after each pass, the model's open notional of the order's account side and issuer within
  their limits
* a cycle watchdog, and the assertions of the bound checkers

Register writes are mirrored into the model where the specification says they take effect.
Many tests end by reading the per-reason counters and comparing them with the records seen
(``check_counters``), and by reading every exposure word and comparing it with the model's
running sums (``check_exposure``).

Top-level tests
---------------

The design review column names the rows of the design review table whose fix the test shows,
as that table lists them. Row R9 is also checked by the scoreboard in every test, row R4 is
shown by synthesis rather than by a test, and rows R1, R6, S1 and S4 are shown by the Gate-X
cases below.

.. list-table::
   :header-rows: 1
   :widths: 18 52 12

   * - test
     - scenario
     - design review
   * - smoke
     - Two passes, a zero-quantity reject and a runt against the basic tables.
     -
   * - registers
     - ID and reset values, unmapped and read-only accesses, byte strobes, command writes with
       partial strobes, the tick and prescaler, read-back of entries before and after a
       commit, an out-of-range commit.
     -
   * - framing
     - Runts of 1 to 7 beats, ``tlast`` missing on the eighth beat with a long tail,
       ``tkeep`` cleared on each beat, bad type, length and side, FRAMING taking precedence
       over a bad CRC.
     -
   * - crc_seq
     - CRC errors in the CRC field and the payload, repeated, backward and forward sequence
       numbers, sequence state advanced by a rejected order, ``SEQ_LAST`` written near the
       32-bit wrap.
     -
   * - seq_traffic
     - ``SEQ_LAST`` moved up and down by software beside back-to-back orders and runts.
     -
   * - trunc_next
     - A truncated message followed in the very next cycle by a valid order, for every
       length, and long messages without ``tlast``.
     -
   * - commit_race
     - A commit of each table between two orders that read the same entry, and commands to one
       table back to back (the second stalls until the first is written).
     - S3
   * - commit_window
     - An order that reads an instrument in the free window of its commit must carry the
       amounts of the whole old or the whole new entry.
     -
   * - parity
     - Parity injected into each of the six tables in turn, read by an order or an exposure
       access, then repaired. Also two bad tables in one order, and INJECT taken by an out-of-range
       commit.
     - R7
   * - reset_mid
     - Reset in mid-traffic with the pass port free, held off and in mid-message, and in the
       middle of register accesses.
     -
   * - reset_first
     - Reset with an order waiting, a commit issued during the sweep, a second reset during the
       sweep.
     - S3
   * - flow_runt
     - One-beat runts in every cycle with the reject port held off, until ``s_ord_tready``
       falls and recovers.
     - R5
   * - flow_pass
     - The pass port held off until ``s_ord_tready`` falls, then pulsed.
     - R5
   * - flow_random_bp
     - Random backpressure on both output ports over mixed traffic.
     -
   * - latency
     - Line-rate orders, runts in every cycle and commits in traffic. The latency spread must
       be zero and ``s_ord_tready`` must never fall.
     - R10, R11
   * - latency_gaps
     - Idle cycles inside messages move the due cycle.
     - R3, R11
   * - limit_exact
     - Two back-to-back orders of one account where the first takes the open notional exactly
       to its limit, on both sides and under each convention, and limits at the top of the
       64-bit range.
     -
   * - issuer_limit
     - The issuer limit across accounts, released by software.
     -
   * - limit_reasons
     - Every reason code from KILL_GLOBAL to ISSUER_LIMIT, each at and beyond its bound.
     - R9
   * - limit_commit
     - An account limit commit landing between two orders of the same account.
     -
   * - xacc_mixed
     - Exposure reads, sets and saturating adjusts, issued next to orders of the same account
       and issuer at every cycle offset after the order's decision.
     - R2
   * - bucket
     - Token buckets drained, refilled over ticks, capped by the burst, across tick edges, and
       with rates whose refill needs more than 16 bits.
     - R8
   * - bucket_idle
     - An account idle for exactly 65,536 ticks (the elapsed count saturates) and a corrupt
       bucket repaired as empty.
     - R8
   * - kill
     - Global and account kill switches and business date changes in mid-traffic.
     -
   * - random (two seeds)
     - Random tables, traffic, commits, exposure accesses, kill toggling and backpressure.
     -
   * - ingress_wrap
     - More than 65,536 messages, so the ingress count wraps.
     -
   * - full_sizes
     - The full table sizes (16,384, 4,096, 1,024), with the top entry of each table.
     -
   * - pricing_conv
     - Every convention, frequency and end-of-month flag with wide amounts, back to back.
     -
   * - pricing_feb29
     - 29 February 2000 (valid) and 2100 (invalid) as settlement and table dates.
     -
   * - pricing_on_coupon
     - Settlement on a coupon date and on the days either side.
     -
   * - pricing_eom
     - End-of-month bonds against clamped ones, settled around every month end.
     -
   * - pricing_before_first
     - Settlement before the first coupon date under every convention.
     -
   * - pricing_long_first
     - First periods far above 2,047 days, including 30/360 over exactly 2,160 days, and spans
       of the whole date range.
     - R10, S2
   * - pricing_30e
     - 30/360 bond basis against 30E/360 on the same dates.
     -
   * - pricing_random
     - Random instruments and settlements over the whole date range.
     -
   * - mut_launch
     - Output queues without register traffic, so a record never offered ends at the watchdog.
     -
   * - mut_status_busy
     - STATUS busy bits and command busy bits read while commands wait for the sweep.
     -
   * - mut_inject_rw
     - INJECT written and read back bit by bit.
     -
   * - inject_race
     - An INJECT write whose handshake falls in the cycle of an order's bucket write, and the
       same write swept across 39 cycles around it; the model decides which order takes the
       bit.
     -
   * - commit_sweep
     - Entries of all three tables committed during the sweep, the staging registers then
       rewritten with other entries whose commands stall; read-back and orders show each
       index holding its own whole entry.
     - S3
   * - counter_wrap
     - Counters preloaded just under 2\ :sup:`32` (the register is forced, because that many
       records cannot be simulated), then passes, one-beat runts in every cycle and mixed
       traffic take them across the wrap. A counter of the Gate-X reason keeps its value, and
       reset clears wrapped counters.
     -
   * - tick_wrap
     - The tick preloaded under the carry into bit 32 and under the 48-bit wrap. TICK_HI keeps
       what the last TICK_LO read latched, and read pairs straddle the carry. Buckets refill
       across it: a one-token bucket under a stream of orders, an account idle across the
       carry, and, with the tick held by the largest PRESCALE, elapsed counts of exactly
       2\ :sup:`32` and 2\ :sup:`16` ticks and a tick below the bucket's last one.
     -
   * - reg_unaligned
     - Reads and writes at offsets 1 to 3 of read-write, read-only, command and unmapped words,
       with byte strobes. TICK_LO latching, a commit with injected parity, read-back, PARITY
       clear and an exposure access all go through unaligned addresses.
     -
   * - axil_w_late
     - The register master raises WVALID 1 to 3 cycles after AWVALID in about 9 writes of 16,
       AWVALID 1 to 3 cycles after WVALID in about 3 of 16 and both together in the rest, and
       drives random WDATA, WSTRB and AWADDR while their valid is low. The read-write sweep of
       ``registers`` runs first. ``SEQ_LAST`` is then written with each of the 16 strobe
       patterns at a quiet point, read back against the model and followed by orders that
       repeat its value, take the next number, jump ahead and step back.

       A ``SEQ_LAST`` write with byte 0 unstrobed is then placed through the plain master
       with its handshake from 3 cycles before to 3 cycles after the anchor of a passing order
       whose byte 0 differs from the old value. After each, ``SEQ_LAST`` is read against the
       model, and an order numbered between the two values that byte 0 can keep passes or is
       rejected SEQUENCE as the model says. The model's value is also compared with the rule
       of the specification for each offset, so moving the cut-off by one cycle either way
       fails.

       Last, ``SEQ_LAST`` (with partial strobes), BUSDATE, PRESCALE and CONTROL are written
       among back-to-back orders, and the test ends with these registers, the tick, the
       counters and the exposure compared with the model. It also runs in the Gate-X build.
     -
   * - parity_traffic
     - INJECT of every table written while orders run at line rate: two commands of one table
       with INJECT written between them, exposure sets beside a commit, a bucket write in
       mid-traffic, and a bucket injected twice so that its empty rewrite takes the second bit.
       Records, PARITY, read-back and each repair are checked against the model, with latency
       48 and ``s_ord_tready`` high throughout.
     -
   * - inject_withdraw
     - INJECT bit 5 cleared by a write before a bucket write takes it, with and without byte 0
       strobed, moved to another table, and swept across the cycle of an order's bucket write.
     -
   * - reset_ports
     - Reset while orders run at line rate, a read waits with its data held, an exposure set
       waits with its response held and a second write waits to be accepted. As reset ends an
       order, a TICK_LO read and a SEQ_LAST write are offered together. The lost set must not
       apply after the sweep.
     -

Unit benches
------------

The calendar bench (``tb_sptr_date``) runs every settlement date from 1900 to 2299, invalid
dates, the settlement window, maturity, coupon dates around every period end, resets in
traffic and random jobs, and compares every output with the model. The accrual bench
(``tb_sptr_accr``) runs random jobs, inputs at their maxima, long spans, every day basis,
30/360 corners, remainders next to the rounding boundary and the reciprocal error bound.
Both benches print their own cover counts in the log. The coverage target does not read those
counts.

Cover points
------------

The cover points sit in coverage-only modules. The one bound to the gate watches only the
gate's ports, so its points describe what a test did at the ports rather than inside a unit.
The points of the exposure stage and of the Gate-X units watch the ports of those units, which
the unit tables of the microarchitecture note list, and each write buffer has a cover that
counts its occupancy from its own push and pop ports. The Gate-X points are bound in the
Gate-X build only. ``make coverage`` reads the hit counts from the Verilator coverage data,
summed over builds and instances, and fails if any point is never hit.

To tie an output record to its input, the module bound to the gate keeps the account, instrument, settlement
date and framing faults of each message, indexed by the ingress count that the reject record
carries (a pass takes the index after the previous record). It also keeps the convention,
frequency and end-of-month flag of each committed instrument, taken when the commit's write
completes. An order that races a commit may therefore be counted under the other entry.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - cover point
     - hit when
     - tests that hit it
   * - ``cp_reason`` (19 bins)
     - a record of each reason code from 0 (pass) to ISSUER_LIMIT leaves (NO_HANDLE exists
       only in Gate-X)
     - limit_reasons, parity, random
   * - ``cp_framing`` (6 bins)
     - a FRAMING reject whose message has exactly one fault: short, ``tlast`` missing on the
       eighth beat, ``tkeep``, type, length or side
     - framing, trunc_next
   * - ``c_trunc_then_pass``
     - an order that starts in the cycle after a runt's last beat passes
     - trunc_next, framing
   * - ``c_pass_held``, ``c_rej_held``
     - a port holds ``tvalid`` for 16 cycles without ``tready``
     - flow_pass, flow_runt, flow_random_bp
   * - ``c_tready_fell``, ``c_tready_recovered``
     - ``s_ord_tready`` falls after the sweep, and rises again
     - flow_runt, flow_pass, reset_mid
   * - ``c_commit_between_instrument``, ``_account``, ``_issuer``
     - a commit of that table completes between two orders of the same instrument (account
       for the account table)
     - commit_race, limit_commit, limit_reasons
   * - ``cp_table`` (6 bins)
     - a PARITY register read shows a valid error in each table
     - parity
   * - ``c_reset_mid_message``, ``c_reset_in_flight``, ``c_reset_mid_pass``
     - reset falls in the middle of an input message, with records still owed, and in the
       middle of a pass
     - reset_mid
   * - ``c_reset_in_sweep``
     - reset falls again before the sweep has ended
     - reset_first
   * - ``c_order_first_cycle``, ``c_register_first_cycle``
     - an order or a register access is offered at the first clock edge after reset ends
     - reset_first (register port only, see below)
   * - ``c_bucket_empty``, ``c_bucket_refill``
     - a RATE reject, and a later pass of the same account
     - bucket, limit_reasons
   * - ``c_bucket_saturated``
     - an order's bucket refill sees more than 65,535 ticks since that account's previous
       refill (the tick is mirrored from ``PRESCALE``)
     - bucket_idle
   * - ``cp_convention`` (5 bins), ``c_convention_undefined``
     - a priced record (a pass or a reason from SETTLE_WINDOW on) of each convention, and an
       UNSUPPORTED reject of an undefined one
     - pricing_conv, limit_reasons
   * - ``x_frequency_eom`` (8 bins)
     - a priced record of each frequency with and without the end-of-month flag
     - pricing_conv, pricing_eom
   * - ``c_feb29_2000_priced``, ``c_feb29_2100_rejected``
     - settlement on 29 February 2000 is priced, and on 29 February 2100 is rejected as
       DATE_QTY
     - pricing_feb29
   * - ``c_account_wbuf_full``, ``c_issuer_wbuf_full``
     - the account or issuer write buffer holds its depth of 1 entry, in either build
     - every test with a passing order
   * - ``c_account_wbuf_wait``, ``c_issuer_wbuf_wait``
     - the oldest entry of that buffer stays for a cycle because its RAM is read
     - xacc_offsets, random, x_starve, x_rate
   * - ``c_access_wait_max``
     - Gate build: an exposure access arrives 3 cycles after its request rises, so
       ``expo_xacc_done`` comes at the bound of 6 cycles
     - xacc_offsets, xacc_limit_pair, random
   * - ``c_filled_net_wbuf_full``, ``c_reservation_wbuf_full``, ``c_open_order_wbuf_full``
     - Gate-X: the filled-net buffer holds its 1 entry, the reservation and open-order
       buffers their 2 entries
     - x_arrivals, x_starve, x_rate, x_venue
   * - ``c_filled_net_wbuf_wait``, ``c_reservation_wbuf_wait``, ``c_open_order_wbuf_wait``
     - Gate-X: the oldest entry of that buffer stays for a cycle because its RAM is read
     - x_arrivals, x_starve, x_rate, x_venue
   * - ``x_report_state`` (16 bins)
     - Gate-X: a report of each type with verdict OK finds its handle open, closed or free
       after an earlier order, never opened since the sweep, or out of range. A report is
       classed when its drop would be counted (a + 7), and one not dropped then is open.
     - x_smoke, x_closed_handle, x_never_opened, x_rejected_handle, x_venue
   * - ``cp_order_then_report``, ``cp_report_then_order`` (4 bins each)
     - Gate-X: an order and a report of one account reach the exposure stage 2, 3, 4, or 5 to
       16 cycles apart, in each order (the order's j0 against job B's j0)
     - x_expo_meet, x_starve, x_rate, x_venue
   * - ``c_free_empty``, ``c_free_full_again``, ``c_order_no_handle``
     - Gate-X: the free list is empty, is full again after an order took a handle, and an
       order at its decision finds it empty
     - x_no_handle, x_handle_reuse, x_expo_meet, x_venue
   * - ``c_report_wait_max``, ``c_access_wait_max_x``
     - Gate-X: a report waits ``XQ_WAIT_MAX`` = 4 cycles at the queue head, and an access
       books 7 cycles after its request rose, the longest waits of the booking rule in legal
       traffic
     - x_arrivals, x_starve

Gate-X cases
------------

The Gate-X tests run in the suite ``gatex`` of ``make test`` (``dv/tb/tests_gatex.list``), with
the report table, the parity rules and the meeting windows of the specification as their
expected results.
Besides the common checks, the scoreboard compares every handle stamped into a pass and the
CRC of every pass with the model, and the tests end by reading the reservations, the filled
net of every account and the report counters (``check_reports``).

An order passes only because of a release when it passes its limit compares and would fail
them if the releases made to its account side and to its issuer since the previous limit
compare on each word were added back. The model keeps that sum for every account side and
issuer, clears it at every limit compare and at every exposure set or adjust of the word, and
counts such passes (``sptr_m_release_passes``).

An order anchored 7 to 11 cycles after a report may see the report's release or not. The
model decides it without the release first. In ``x_release``, when seeing the releases of the
first of those reports would give another reason, the scoreboard accepts that record too, and
when it leaves the model decides the order again with that reason. ``x_expo_meet`` allows its
other reason on its own.

.. list-table::
   :header-rows: 1
   :widths: 18 52 12

   * - test
     - scenario
     - design review
   * - x_stamp
     - Orders with random nonzero handle fields, including 0xFFFF; the model recomputes the
       CRC of every stamped pass from its bytes.
     - R1
   * - x_smoke
     - Four passes take handles 0 to 3, then one report of each type, a report on a closed
       handle, one out of range, a bad CRC and an overfill; the next order takes handle 4.
     -
   * - x_venue
     - The venue model answers every pass by its stamped handle with random fills, partial
       fills, cancels, venue rejects and overfills, plus malformed reports and reports on
       closed, never opened and out-of-range handles, with idle cycles, random backpressure,
       commits and exposure accesses; run at 8, 32 and 16,384 handles.
     -
   * - x_closed_handle
     - A fill, a partial fill and a cancel for a handle whose order is already fully filled,
       and for one closed by a cancel. They are counted as NOT_OPEN and change nothing.
     -
   * - x_rejected_handle
     - A fill naming the handle field of an order that was rejected (for a limit and for
       NO_HANDLE), while that handle is free.
     -
   * - x_never_opened
     - Reports for handles never opened since the sweep, and handle fields at and above
       2\ :sup:`HANDLE_AW`.
     -
   * - x_overfill
     - A fill and a partial fill above the remaining quantity, after partial fills; the
       reported fill is booked, the whole reservation released and the handle returned.
     -
   * - x_no_handle
     - ``HANDLE_AW`` = 3: eight passes empty the free list, the next order that passes every
       other check is rejected with NO_HANDLE and takes no token. A closing report and an
       order 8 to 10 and 15 to 17 cycles apart, on both sides of the window of the
       specification, give NO_HANDLE and the returned handle. Offsets inside the window are
       not run, because the scoreboard cannot take either a pass or a reject for one record.
     -
   * - x_handle_reuse
     - Handles closed and taken again many times at a small ``HANDLE_AW``, in the first-in,
       first-out order of the list, half of the rounds with random backpressure on both
       output ports. A report on the old order after reuse applies to the new one, as
       specified.
     -
   * - x_expo_meet
     - A report and an order of one account, and of one issuer, with their exposure arrivals
       two cycles apart and swept across the window on both sides; the order is at its limit,
       so the release decides its outcome.
     -
   * - x_limit_commit
     - An account limit commit and an instrument commit landing between an order and its
       partial fill and closing fill; the closing fill still releases exactly the order's
       notional.
     -
   * - x_report_race
     - Two reports of one handle 4 cycles apart (partial then fill, fill then fill), a fill
       swept from 26 to 38 cycles after the anchor of the order that takes its handle (at 32
       with a partial fill on another handle 4 cycles before it), and an open-order commit 6
       to 16 cycles after the anchor of a partial fill on the same handle. Then a commit of
       the entry as it stands, its handshake swept from 8 cycles before to 16 cycles after a
       partial fill's anchor, and once before the report's first beat with busy seen clear.
       The read-back must show the report applied to the committed entry (allowed up to 5
       cycles after the anchor) or the committed entry as written (allowed unless the
       report's first beat follows busy seen clear), and both must be seen. In the runs so far
       the gate changes side between 2 and 3 cycles.
     -
   * - x_reset_old
     - A reset alone with live orders at the venue; their reports arrive after the sweep
       while the kill is engaged and are counted as NOT_OPEN; after the kill is released new
       orders start again at handle 0.
     - S1
   * - x_ins_parity
     - Instrument parity injected under a closing fill, a cancel and a partial fill: the
       closing reports release the whole reservation and return the handle, the partial fill
       keeps its reservation, and each is counted as UNPRICED.
     - S4
   * - x_expo_parity
     - Parity injected into the account word under a closing fill: the issuer is released
       correctly, the account word is left as stored and set by software. Then the same for
       the issuer word, the filled net and the reservation word (rewritten as B, nothing
       released), with a cancel and a partial fill in flight.
     - R6
   * - x_parity_changed
     - A partial fill with its instrument word corrupt, followed 4 cycles later by a fill on
       the same handle, and a partial fill with its account word corrupt whose entry an
       open-order commit rewrites before its exposure stage; each report's exposure effect
       follows its own classification.
     -
   * - x_entry_parity
     - Random orders and venue reports run while the entry of a live handle is read back
       through OOT_CMD and committed again with INJECT bit 6. A partial fill on it is dropped
       as ENTRY_PARITY, and a fill or cancel is dropped and also counted in XLOST. PARITY
       shows table 6 and the handle, and the read-back shows the parity bit and sets PARITY
       again. The repair is a read-back and a commit. After an open repair the next partial
       fill applies. After a dropped closing report the entry is committed closed, and the
       reservation left booked is taken off the account side and the issuer by adjusts and
       set to zero. At least four open and two closed repairs must run. The open-order table exists
       only in Gate-X, so the Gate list has no such test. The unit testbench of the report
       front end (``dv/unit/oot``) also injects entry parity, and ``x_lost_head`` covers the
       free-handle word.
     -
   * - x_starve
     - Reports at one every 4 cycles and orders at one every 8 in the phase that leaves no
       free exposure arrival, with exposure accesses requested back to back on the accounts,
       issuers, filled nets and live reservations that the orders and reports write. A word
       is kept from new orders and reports for 48 cycles before its command, so that none
       lands where it may fall either side of the access, and the traffic writes it again once
       busy is clear. At least a quarter of the commands must find their word changed since
       the previous command on it. Every access result matches the model, every access
       completes within the bound of the specification and neither input ready falls.
     -
   * - x_oot_starve
     - Open-order commits and read-backs back to back while reports run at one every 4
       cycles and orders at one every 8, the report stream started at four phases of the
       order stream. Half of the commands are on live orders, whose entry is committed again
       with a larger remaining quantity, and half on free handles 16 to 31 places from the
       head of the list, which orders take soon after. The live handle is kept from reports
       for 48 cycles before its command. At least a quarter of the commands must be on an
       entry that orders and reports wrote before or after. Every command's busy bit clears
       within the bound of the specification, read-backs match the model and neither input
       ready falls.
     -
   * - x_rsv_access
     - A reservation read and adjust on the handle at the head of the list, the write
       handshake swept from 7 cycles before to 12 cycles after the anchor of the order that
       takes that handle, and once with the order's first beat after busy is seen clear.
       From 2 cycles after the anchor the access sees the order's reservation. With the access
       first, the read returns the old reservation and the adjust is overwritten by the
       order's commit. In between either result is accepted and the model follows it. Both
       sides must be seen. In the runs so far the gate puts the order first from the anchor
       on. The closing
       fill releases what the reservation then holds.
     -
   * - x_rsv_report_meet
     - A reservation set on the handle of an open order, the write handshake swept from 10
       cycles before to 16 cycles after the anchor of a partial fill on that handle, and once
       with the fill's first beat after busy is seen clear. The set value lies between B and
       the reservation, equals B or is one below B, and the fill is a tenth or nine tenths of
       the order. From 13 cycles after the anchor the report applies first, and after busy is
       seen clear the set does. In between either result is accepted and the model follows
       it. Both sides must be seen. The reservation, the account side, the issuer, the filled
       net and the entry are compared with the model, and the cancel releases what the
       reservation then holds.
     - X6
   * - x_reset_ports
     - Reset while orders and reports run at full rate and an exposure set waits with its
       response held. As reset ends an order, a report, a TICK_LO read and a SEQ_LAST write
       are offered together. The order and the report are taken in the cycle the sweep ends,
       the report counts as NOT_OPEN and the lost set does not apply.
     -
   * - x_release (three seeds)
     - Random venue traffic on four accounts and four issuers whose limits sit within a few
       order notionals, the account sides in the first and third rounds and the issuers in the
       second and third. Most decisions then depend on earlier fills, partial fills, cancels
       and venue rejects. Every 80 to 240 cycles a report on a live order and a new order of
       its account, side and instrument are sent with the order anchored 2 to 16 cycles after
       the report. Every decision is checked, and after each round every exposure word,
       reservation and filled net. The test fails when fewer than 5 % of the orders pass only
       because of a release, and unless an order job and a report job of one account side,
       and of one issuer, reach the exposure unit 2 cycles apart in each order (counted at its
       ports). Run at 32, 64 and 16,384 handles. Both output ports stay ready, because the
       model can decide an order again only before the next order reaches its limit compares.
     -
   * - x_rate
     - One report every 4 cycles beside one order every 8 with both ports ready for more than
       10,000 reports, then one-beat reports in every cycle; latency 48 for every record and
       neither ``tready`` falls.
     - X4
   * - x_lost_head
     - A handle returned with a corrupt word; the order that meets it is rejected PARITY and
       XLOST counts it, and the next one on the empty list is rejected NO_HANDLE.
     - X3
   * - x_lost_position (two seeds)
     - Handles returned with corrupt words at list positions 1, 2, 4 and on up to half the
       list, at the highest position and, after the list has wrapped, at positions 3 and half
       the list plus 2, so every index bit is seen set and clear. Orders take the clean words
       ahead of each, and the one that meets it is rejected PARITY. PARITY must show table 9
       and that position, and XLOST, XSTATUS and the reject counts are checked before PARITY is
       cleared. The next order takes a clean word returned behind the corrupt one, or is
       rejected NO_HANDLE on the empty list. Run at 16 and 32 handles. At 4 handles or fewer
       half the list plus 2 lies outside it, and the test fails.
     -
   * - x_handle_window
     - A closing report and an order on an empty list, the order's anchor swept from 8 to 17
       cycles after the report's, across the window in which either outcome is allowed.
     -
   * - x_arrivals
     - A partial fill, an order, a second partial fill and an exposure read swept over their
       relative offsets, so that a report waits 4 cycles in the report queue, an access waits 7
       cycles for its booking, an order, a report and a reservation access reach the exposure
       stage 2 cycles apart, and an order entry meets a report write-back and a report read of
       the open-order table. Every access result is compared with the model.
     - X5
   * - x_oot_stage
     - Every OOT_STAGE word written with three patterns and read back under the field mask of
       the staging word table, then committed as a closed entry to a free handle and read back
       from the table against the model; a fill on that handle is NOT_OPEN.
     -
   * - x_rsv_repair
     - A reservation corrupted by injection, read, then set: the access returns the stored
       word with the parity bit, PARITY records table 7 and the handle, and the closing fill
       releases the value set.
     -

Coverage
--------

``make coverage`` builds the top-level testbench of both builds (once per set of top
parameters in their test lists) and the four unit benches under Verilator with line and branch
coverage, runs every line of their test lists with its seed and a random start state, and
merges the results. It measures the RTL of both builds together. It reports lines and branches
per RTL file and in total, and fails below 90% of either, on any
failed run, or on a cover point never hit. Branches are the arms of ``if``, ``case`` and
``?:``. Exclusions are listed with a reason each in ``dv/coverage/exclusions.txt``. The
script fails if an exclusion matches nothing.

Code that the simulation build does not compile has no coverage points and is outside the
measure. This is the ``SYNTHESIS`` branch of the RAM wrappers, which picks and tiles the
macros. The wrappers' power-up initial blocks are compiled and run, so they need no
exclusion.
