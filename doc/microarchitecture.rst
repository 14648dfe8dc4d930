Soissons-PTR microarchitecture
==============================

The gate is a fixed-latency pipeline of one-clock stages. A message enters ``sptr_rx``, which
stores its first 8 beats in the hold ring and queues one descriptor for ``sptr_tx``. An order
that passes framing, CRC and sequence checks issues one job into the shared pipeline
(``sptr_date``, ``sptr_accr``, ``sptr_expo``, ``sptr_chk``), whose decision joins the
descriptor in ``sptr_tx``. ``sptr_tbl`` holds the configuration tables and ``sptr_csr`` the
registers. ``sptr_gate`` is a thin top over ``sptr_core``, which instantiates the eight units
and a reset synchronizer.

::

   s_ord ─► sptr_rx ── descriptor queue, hold ring ──────────────────► sptr_tx ─► m_pass
              │  └─ lookup ─► sptr_tbl ─ entries ─┐                      ▲    └─► m_rej
              └─ job j0 ──────────────────────────┴► sptr_date ─► sptr_accr ─► sptr_expo ◄─► sptr_chk
   s_axil ──► sptr_csr ── commits, read-back, exposure access, kill, business date, tick, counters

Stage map
---------

Cycles of a contiguous 8-beat order, counted from its first beat at the port. Stage jN is N
cycles after the job issue. The names are the localparams of the stage include file.

====== ====== ========================================================================
cycle  stage  event
====== ====== ========================================================================
0-7           beats accepted at the port; the input register shows beat k at cycle k+1
3             table lookup (``rx_lkp_valid``), two cycles after beat 1 is accepted
≤ 9           table entries held at the ``sptr_tbl`` outputs (lookup + ``LKP_LAT``)
8             job announced (anchor + 1)
9             rx verdict registered, descriptor pushed
10     j0     job issued (anchor + 3); consumers sample the job fields, the table
              entries, the business date, the kill and the tick
20     j10    ``sptr_date`` outputs valid
39     j29    exposure RAM read issued
40     j30    ``sptr_accr`` outputs valid; limit − notional formed
41     j31    exposure select: newest value, old + notional, limit test
42     j32    decision formed; exposure and bucket commit on pass
43     j33    decision valid at ``sptr_tx``
44            rx due pulse (due − ``TX_LEAD``)
48            first output beat
====== ====== ========================================================================

Jobs are at least 8 cycles apart because each comes from an 8-beat message. An exposure
arrival is a job at j29 or an exposure access entering the read stage, and two arrivals must be
at least ``EXPO_GAP`` = 2 cycles apart, because the result of one select reaches the next
through a single forward register. The exposure RAMs see a read at j29 and the commit at j32,
and a write buffer in ``sptr_expo`` covers the commits that have not reached the RAM. Orders
meet the spacing by theirs. An access enters in a cycle in which no job is at j28, j29 or j30,
which ``sptr_expo`` sees from the job valid bits in its own pipeline. A job blocks at most 3
cycles running, so an access waits at most 3 cycles for its slot.

Table entries stay at the ``sptr_tbl`` outputs from lookup + ``LKP_LAT`` until the next
lookup's results replace them. A job issues at least 7 cycles after its lookup, and the next
message's lookup comes at least one cycle after the job issue, so the entries at j0 are always
the order's own.

Unit interfaces
---------------

All units take ``clk`` and the synchronized active-low reset ``rst_n``. Signals that cross
units carry the producing unit's prefix. A signal marked with a stage is valid in that stage
of the job whose valid bit is beside it, and a unit keeps what it needs from earlier stages in
its own pipeline or in a small context buffer indexed by a job tag.

sptr_rx
~~~~~~~

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``s_ord_*``                      port        order stream
``core_ready``                   in    1     every sweep has ended
``csr_seq_wr``                   in    1     SEQ_LAST write strobe
``csr_seq_wdata``                in    32
``rx_seq_last``                  out   32    last accepted sequence number
``rx_lkp_valid``                 out   1     table lookup
``rx_lkp_acct``                  out   16    account field
``rx_lkp_instr``                 out   16    instrument field
``rx_job_announce``              out   1     anchor + 1 of a job that will issue
``rx_job_valid``                 out   1     j0
``rx_job_acct``                  out   16    j0 account field
``rx_job_instr``                 out   16    j0 instrument field
``rx_job_side``                  out   1     j0, 1 for sell
``rx_job_qty``                   out   40    j0
``rx_job_price``                 out   32    j0
``rx_job_settle``                out   32    j0 settlement date word
``rx_desc_valid``                out   1     descriptor queue not empty
``rx_desc_ring``                 out   6     ring position of beat 0
``rx_desc_beats``                out   4     stored beats, 1 to 8
``rx_desc_verdict``              out   2     ``RXV_*``
``rx_desc_job``                  out   1     the message issued a job
``rx_desc_ingress``              out   16    ingress count
``rx_desc_seq``                  out   32    sequence number
``rx_desc_clid``                 out   64    client order ID, zero below 5 beats
``tx_desc_pop``                  in    1     head descriptor consumed
``rx_due``                       out   1     one pulse a message, at due − ``TX_LEAD``
``tx_ring_rd_en``                in    1
``tx_ring_rd_addr``              in    6
``rx_ring_rd_data``              out   64    one cycle after the read
``tx_ring_release``              in    1     a message's output is complete
``tx_ring_release_beats``        in    4     its stored beats, returned to the ring
================================ ===== ===== ==============================================

sptr_tbl
~~~~~~~~

Parameters ``INSTR_AW``, ``ACCT_AW``, ``ISSUER_AW``. For each table t in ``ins``, ``acc``
and ``iss`` with entry width W (``INS_W``, ``ACC_W``, ``ISS_W``):

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``tbl_sweep_done``               out   1     the tables' sweep has ended
``rx_lkp_*``                     in          lookup from rx
``tbl_ins_entry``                out   W     held lookup result
``tbl_ins_perr``                 out   1     its parity failed and the field is in range
``tbl_acc_entry``, ``_perr``     out   W, 1
``tbl_iss_entry``, ``_perr``     out   W, 1  issuer from the instrument entry
``csr_t_req``                    in    1     held until done
``csr_t_rdbk``                   in    1     1 read-back, 0 commit
``csr_t_index``                  in    16    always in range
``csr_t_wdata``                  in    W     copied entry
``csr_t_inject``                 in    1     store inverted parity
``tbl_t_done``                   out   1     one-cycle pulse
``tbl_t_rdata``                  out   W     read-back data, valid with done
``tbl_t_rperr``                  out   1     read-back parity error, valid with done
``tbl_perr_valid``               out   1     a read failed parity
``tbl_perr_table``               out   4     ``TID_*``
``tbl_perr_index``               out   16
================================ ===== ===== ==============================================

sptr_date
~~~~~~~~~

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``rx_job_valid``, ``_settle``    in          j0
``csr_busdate``                  in    32    sampled at j0
``ins_mat``, ``ins_dated``,      in    32    j0 instrument dates
``ins_first``
``ins_freq``                     in    2     j0
``ins_eom``                      in    1     j0
``date_valid``                   out   1     j10
``date_settle_ok``               out   1     settlement date valid
``date_bus_ok``                  out   1     business date valid
``date_table_ok``                out   1     maturity, dated and first coupon dates valid
``date_before_dated``            out   1     settlement before the dated date
``date_before_first``            out   1     settlement before the first coupon date
``date_early``                   out   1     settlement before the business date
``date_late``                    out   1     settlement after business date + 30
``date_weekend``                 out   1     settlement on Saturday or Sunday
``date_matured``                 out   1     settlement not before maturity
``date_settle_dn``               out   18    day number, 1900-01-01 is 0
``date_settle_wd``               out   3     weekday, 0 Monday
``date_prev``, ``date_next``     out   32    previous and next coupon date words
``date_start``                   out   32    accrual start date word
``date_settle``                  out   32    settlement date word
``date_act_days``                out   18    day number of settlement − accrual start
``date_period_days``             out   9     next − previous coupon date in days
================================ ===== ===== ==============================================

The flags and numbers depend only on the inputs of their own job. When an input date is
invalid the other outputs are don't-care, because the order is rejected with DATE_QTY.

sptr_accr
~~~~~~~~~

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``rx_job_valid``, ``_qty``,      in          j0
``_price``
``ins_coupon``                   in    32    j0
``ins_conv``                     in    3     j0
``ins_freq``                     in    2     j0
``date_valid``, ``date_start``,  in          j10
``date_settle``,
``date_act_days``,
``date_period_days``
``accr_valid``                   out   1     j30
``accr_principal``               out   64    j30
``accr_accrued``                 out   64    j30, any value for codes 5 to 7
``accr_notional``                out   64    j30, principal + accrued
================================ ===== ===== ==============================================

The datapath, its widths, its stage map and the error bound that makes one correction enough
are described in the pricing datapath note.

sptr_expo
~~~~~~~~~

Parameters ``INSTR_AW``, ``ACCT_AW``, ``ISSUER_AW``.

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``expo_sweep_done``              out   1
``rx_job_valid``, ``_acct``,     in          j0
``_instr``, ``_side``
``ins_issuer``                   in    10    j0
``acc_buy_limit``,               in    64    j0
``acc_sell_limit``
``iss_limit``                    in    64    j0
``accr_valid``, ``_notional``    in          j30
``chk_other_ok``                 in    1     j32, every check but the limits passed
``expo_acct_ok``                 out   1     j32, side limit holds
``expo_iss_ok``                  out   1     j32, issuer limit holds
``expo_perr``                    out   1     j32, an in-range exposure word failed parity
``csr_xacc_req``                 in    1     held until done
``csr_xacc_op``                  in    2     ``XOP_*``
``csr_xacc_target``              in    2     ``XTGT_*``, 0 account, 1 issuer
``csr_xacc_index``               in    14    always in range, bits 13:12 zero
``csr_xacc_a``, ``_b``           in    64
``csr_xacc_inject``              in    1     store inverted parity on a write
``expo_xacc_done``               out   1     pulse, exactly 3 cycles after arrival
``expo_xacc_ra``, ``_rb``        out   64    valid with done
``expo_xacc_perr``               out   1     valid with done
``expo_perr_valid``              out   1     a read failed parity
``expo_perr_table``              out   4
``expo_perr_index``              out   16
================================ ===== ===== ==============================================

An order commits in j32 when ``chk_other_ok``, both limit flags and no parity error hold.
``expo_acct_ok`` and ``expo_iss_ok`` are don't-care when ``expo_perr`` is set or when the
order's account, instrument or issuer index is out of range. Every exposure word that fails
parity when the select uses it gives one event on ``expo_perr_valid``, in the arrival's j32,
for an order and an access alike. When both words of an order fail, the account word is
reported in j32 and the issuer word in j33.

An exposure access arrives, that is, enters the read stage as its own j29, in the first cycle
in which ``csr_xacc_req`` is high, ``expo_sweep_done`` is high (its first cycle included), no
access arrived in the 4 cycles before and no job is at j28, j29 or j30. Nothing else is looked
at (``rx_job_announce`` is not needed, because a job is in the pipeline long before j28). The
access reads in that cycle, selects two cycles later and writes in the cycle of
``expo_xacc_done``. A job blocks at most 3 cycles running, so once the sweep has ended
``expo_xacc_done`` comes at most 6 cycles after ``csr_xacc_req`` rises. Arrivals are at least
2 cycles apart, and they take effect in arrival order. A job whose j29 comes before the arrival
of an access is applied before the access, and every later job after it. Each sees the result
of the one before it, even when they are only 2 cycles apart.

Write buffer
^^^^^^^^^^^^

Each exposure RAM, account words and issuer words, has a write buffer (``sptr_expo_wbuf``)
with parameters for the key width, the data width and the depth. An entry holds the index and
the whole RAM word with its parity bit, so an injected parity error travels with the word.
Every commit enters its buffer at j32. The oldest entry is written to the RAM in the next cycle
in which that RAM has no read, and it leaves the buffer at the end of that cycle. The sweep
ends before the first arrival, so it never meets a buffered write.

The select takes the newest value of each word it uses, in this order:

* the commit of the previous arrival, when that arrival was exactly 2 cycles earlier and wrote
  the same word. It is the select result of two cycles back, held in a forward register, so
  the loop from commit to select holds one register and no RAM.
* the newest buffer entry with the same index, found at j30 by comparing every entry at once.
* the RAM word read at j29.

The search at j30 sees every commit that was not in the RAM at the read, except the forwarded
one. A commit written to the RAM in a cycle w after the read leaves the buffer at the end of
w, and the search comes one cycle after the read, so no later than w. The one commit that the
search cannot see is the one made in its own cycle, which is the previous arrival's.

The word used is checked against the parity stored with it. A word from the forward register
or the buffer has good parity unless an access set or adjust took its injection bit, so it
fails exactly when the RAM word would have. A corrupt RAM word counts only when the select
uses it, so a set that repairs a word also covers an arrival whose read came before the set
reached the RAM.

The depth is ``EXPO_WBUF_DEPTH`` = 1, and the buffer cannot overflow. Reads come only from
arrivals and commits only at their j32, so neither comes in two cycles running. Suppose an
entry is held at the start of a cycle t in which a commit comes. The entry cannot come from a
commit in t − 1, so it was already held at the start of t − 1 and was not written then, which
needs a read in t − 1. Then t has no read, the entry is written in t and the new commit takes
its place. An entry therefore waits at most one cycle for the RAM. The checker asserts the
occupancy, counted from commits and drains, and the two spacing facts it rests on.

The buffer knows nothing of exposure, so another one-port RAM that is read before its commit
can reuse it with its own widths and a depth found from the same count of reads and commits.

sptr_chk
~~~~~~~~

Parameters ``INSTR_AW``, ``ACCT_AW``, ``ISSUER_AW``.

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``chk_sweep_done``               out   1     bucket sweep ended
``rx_job_*``                     in          j0 fields
``tbl_*_entry``, ``tbl_*_perr``  in          j0 entries and parity flags
``csr_kill_global``              in    1     sampled at j0
``csr_tick``                     in    48    sampled at j0
``csr_inject_bkt``               in    1     store inverted parity on the next bucket write
``chk_inject_used``              out   1     pulse, that write happened
``date_*``                       in          j10
``accr_*``                       in          j30
``chk_other_ok``                 out   1     j32
``expo_acct_ok``, ``_iss_ok``,   in    1     j32
``expo_perr``
``chk_dec_valid``                out   1     j33
``chk_dec_pass``                 out   1
``chk_dec_reason``               out   5
``chk_dec_principal``            out   64    zero for reasons up to UNSUPPORTED
``chk_dec_accrued``              out   64    zero for reasons up to UNSUPPORTED
``chk_perr_valid``               out   1     a bucket read failed parity
``chk_perr_table``               out   4
``chk_perr_index``               out   16
================================ ===== ===== ==============================================

sptr_tx
~~~~~~~

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``m_pass_*``, ``m_rej_*``        port
``rx_desc_*``, ``tx_desc_pop``               descriptor queue head
``rx_due``                       in    1
``tx_ring_rd_*``,                            hold ring read
``rx_ring_rd_data``
``tx_ring_release*``             out         ring beats returned
``chk_dec_*``                    in          j33 decisions, in job order
``tx_cnt_valid``                 out   1     a record was completely accepted
``tx_cnt_code``                  out   5     its reason, 0 for a pass
================================ ===== ===== ==============================================

``tx_ring_release`` comes in the cycle of a record's last handshake, so rx counts the returned
beats at once, and ``tx_cnt_valid`` follows one cycle later.

The head descriptor is copied into a register in ``sptr_tx`` before the join reads it.
``tx_desc_pop`` is asserted when the register is empty or joins in that cycle, and the join
depends only on that register and the decision and launch queue counts. The descriptor RAM's
read data therefore ends in a register, and never reaches the RAM's read enable in the same
cycle. The register refills in the cycle of each join, so joins still run at one a cycle. With
the queue empty a descriptor is in the register 5 cycles after its anchor and the earliest due
cycle is anchor + 41, so the extra cycle never delays a record.

sptr_csr
~~~~~~~~

Parameters ``INSTR_AW``, ``ACCT_AW``, ``ISSUER_AW``. It holds the tick counter, the
registers, the command copies (in ``sptr_csr_cmd``) and the counters. The Gate-X registers and
report counters are in ``sptr_csr_x``, which reads as zero in the Gate build.

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``s_axil_*``                     port
``core_ready``                   in    1
``csr_kill_global``              out   1
``csr_busdate``                  out   32
``csr_tick``                     out   48
``csr_seq_wr``, ``_wdata``       out         to rx
``rx_seq_last``                  in    32
``csr_t_*``, ``tbl_t_*``                     table commands, t in ins, acc, iss
``csr_xacc_*``, ``expo_xacc_*``              exposure access
``csr_inject_bkt``,                          bucket parity injection
``chk_inject_used``
``tbl_perr_*``, ``expo_perr_*``,             parity events, at most one a unit a cycle
``chk_perr_*``
``tx_cnt_valid``, ``_code``      in          counter events
================================ ===== ===== ==============================================

RAM wrappers
------------

``sptr_ram_sp`` has one port (``en``, ``we``, ``addr``, ``wdata``, ``rdata``) and
``sptr_ram_2p`` one write and one read port. Both have parameters ``DEPTH`` and ``WIDTH`` and
return read data in the cycle after the read. Arrays of 4,096 bits or fewer are flops. Larger
arrays are tiled from the PDK's RAM macros in synthesis (``SYNTHESIS`` defined) and are a
behavioral array with random contents at power-up in simulation. A read and a write of one
port never happen in the same cycle.

Gate-X
------

``sptr_gate_x`` is a thin top over the same ``sptr_core`` with the build parameter
``GATE_X`` = 1 and the handle table size ``HANDLE_AW``. The core then instantiates three more
units: ``sptr_xrx`` frames reports, ``sptr_oot`` holds the open-order table and the free-handle
list, and ``sptr_scheduler`` merges report jobs into the shared pipeline. ``sptr_tbl``,
``sptr_expo``, ``sptr_chk``, ``sptr_tx`` and ``sptr_csr`` take ``GATE_X`` and gain the ports
listed below, which are tied off in the Gate build. In Gate-X the job inputs of ``sptr_date``,
``sptr_accr`` and ``sptr_chk`` come from the scheduler's job bus instead of ``rx_job_*``, and
every j0 consumer of the instrument entry takes ``sched_ins_entry``, which carries the order's
own entry for an order job.

::

   s_exe ─► sptr_xrx ─► sptr_oot ── instrument lookup ─► sptr_tbl
                          │   ▲                              │
                          │   └── handle free, order take ───┼────────── sptr_expo
                          └─ report queue ─► sptr_scheduler ◄┘ entry
   rx job, announce ──────────────────────► sptr_scheduler ─ job bus ─► sptr_date ─► sptr_accr ─► sptr_expo ◄─► sptr_chk ─ decision, handle ─► sptr_tx

Report stage map
~~~~~~~~~~~~~~~~

Cycles are counted from the report's anchor a. The report joins the queue at a fixed cycle
and waits there w cycles, 0 ≤ w ≤ ``XQ_WAIT_MAX`` = 4. From then on stage rN is N cycles after
job A issues. The names are the localparams of the stage include file.

========== ================= ===================================================================
cycle      stage             event
========== ================= ===================================================================
a − 3 to a                   beats accepted at the port
a + 2      XRX_VERDICT_OFS   verdict registered, ``xrx_rpt_valid``; the open-order read is
                             issued for a report with verdict OK (``OOT_RD_OFS``)
a + 3                        RAM word registered with its parity; write buffer searched
a + 4      OOT_SEL_OFS       newest entry: a write made in a + 3, a waiting order entry, the
                             buffer hit, or the RAM word
a + 5      OOT_SUB_OFS       M − Q, low 32 bits and borrow; instrument lookup requested
                             (``XLKP_OFS``)
a + 6      OOT_CLASS_OFS     M − Q, high 8 bits; classification, new entry, report record
a + 7      OOT_WR_OFS        new entry into the open-order write buffer; a dropped report is
                             counted
≤ a + 8                      instrument entry held at ``sptr_tbl`` (request + ``XLKP_LAT_MAX``)
a + 9      XQ_OFS            report record and instrument entry at the report queue
a + 9 + w  r0                job A issues
           r1 (R_JOB_B)      job B issues
           r29 (R_RSV_RD)    reservation RAM read
           r30 (R_ARRIVE)    exposure arrival (B's j29): account, issuer and filled-net reads;
                             A's notional registered
           r31 (R_RSV_SEL)   reservation select: newest R, d = R − B, new reservation and
                             release registered
           r32 (R_SEL)       exposure select (B's j31): side − release, issuer − release, filled
                             net ± A, each saturating; reservation commit
           r33 (R_COMMIT)    account, issuer and filled-net commits; outcome counted
           r34 (R_FREE)      handle pushed to the free list when the report closed the order
========== ================= ===================================================================

The select at a + 4 sees every open-order write made at or before a + 3. The write of the
report before it, which is at least 4 cycles earlier, lands exactly at a + 3, so the select
takes it from a forward register and the buffer search covers the rest. This is the
read-modify-write forwarding from one report to the next on the same handle.

The report record holds the handle, account, side, issuer, the table outcome, the closing
flag, Q and the execution price for job A (Q is 0 for a cancel or a venue reject), the
remaining quantity after the report (0 when it closes) and the order price for job B, the
settlement date, and the instrument entry with its parity flag. A report dropped at
classification (NOT_OPEN, ENTRY_PARITY) or at the input (FRAMING, CRC) makes no record.

The instrument lookup shares the table port of the instrument bank. Reads are granted in this
order: order lookups, report lookups, then commits and read-back of software. Order lookups
never come in two cycles running, so a report lookup waits at most one cycle and its entry is
held by a + 8. It goes to its own output register (``tbl_x_ins_entry``), loaded straight from
the RAM, so it never disturbs the entries that an order samples at j0. The result is held until
the next report lookup loads. A word with bad parity at an instrument in range raises a parity
event (table 0, the instrument as index) in the cycle after the result is shown, and an order
lookup's instrument event of the same cycle wins. A software command can now wait behind an
order lookup and a report lookup, so an instrument read-back completes within 6 cycles of its
request once the sweep has ended (4 in the Gate).

Job A's notional leaves ``sptr_accr`` at r30 and B's at r31. The pricing flag
``chk_price_ok`` of job B, valid at its j30, tells ``sptr_expo`` whether the pricing is
invalid. The two jobs carry the same instrument and settlement date, so one flag covers both.

Reservation and release
^^^^^^^^^^^^^^^^^^^^^^^

The reservation loop runs one stage before the exposure select, on its own forward register.
A reservation is read, searched in the buffer one cycle later, selected one cycle after that
and committed into the buffer in the next cycle. A report reads at r29 and selects at r31, an
access to target 2 reads at its arrival and selects 2 cycles later, like the other words.

At the select the newest reservation is taken from the forward register, the reservation
write buffer, or the RAM word. The forward register is loaded by every reservation write: a
report's or an access's select result, and an order's notional in its commit cycle. It
therefore always holds the newest value of its own handle, and the select takes it whenever
its handle matches. The decision is made in the search cycle, including a load in that cycle,
so the select sees a registered mux control. In general a select must take a write that was
not yet in the buffer at its search, that is, one committed in the search cycle or in the
select cycle itself. These are the cases:

* an order 2 cycles before an access to target 2 on its handle (committed in the access's
  search cycle);
* an access 2 cycles before a report (committed in the report's select cycle), or 3 cycles
  before (committed in its search cycle);
* a report 2 cycles before a report (committed in the later one's search cycle).

A report after an order never uses the order's handle within these gaps, because the handle
was free at the order's decision. An order and a select load the forward register in one
cycle only when a report arrives 2 cycles after the order, and then no search needs the
order's value, so the select wins.

With d = R − B, the stage writes B as the new reservation and d as the release when d ≥ 0,
and otherwise keeps R and releases 0. A closing report uses B = 0 whatever its pricing, and a
partial fill with invalid pricing keeps R and releases nothing. The release is registered, and
at r32 the exposure select subtracts it from the side's open notional and from the issuer's
open notional with saturation at zero. The reservation commit enters the write buffer at r32
and the exposure commits at r33.

When the reservation word fails parity, the release is forced to 0 and B is written as the new
reservation with good parity, 0 for a closing report. A partial fill with invalid pricing has
no B and leaves the corrupt word as stored. When the account word or the issuer word fails
parity, that word's commit is suppressed and the other still commits. The filled-net commit
is suppressed when its word fails or the pricing is invalid.

An order writes its handle's reservation, equal to its notional, at its commit (j32), with no
read. No report can be selecting that handle then: the handle was free at the order's
decision, so every report that was classified open on it has already passed its exposure
stage and returned it. The checker asserts this.

Job scheduler
~~~~~~~~~~~~~

The scheduler is its own module, ``sptr_scheduler``, instantiated by ``sptr_core`` in Gate-X
only. It books at most one exposure arrival a cycle besides orders. An arrival is the cycle in which a job or access enters the exposure
read stage. In every cycle:

1. An order announced in this cycle books the arrival 31 cycles later
   (``ANNOUNCE_ARRIVE_OFS``). Nothing else is ever booked within one cycle of that arrival or
   in its issue slot, so an order always has its slot.
2. One candidate books the arrival 30 cycles later (``BOOK_ARRIVE_OFS``) if the calendar has
   no arrival within one cycle of it, including the order just booked. The report at the head
   of the queue goes first, and an exposure access books only when no report is waiting. An
   access books only once every sweep has ended.
3. A report also needs the issue slots of this cycle and the next: no order issues in either
   (both were announced one or two cycles ago) and no report B issues in this one.

A report booked in cycle x issues job A at x and job B at x + 1, and arrives at x + 30, one
cycle after an order issued at x would. An access booked at x arrives at x + 30 through
``sched_xacc_go``. Arrivals are therefore at least ``EXPO_GAP`` = 2 cycles apart, as the
exposure unit requires, and their order is the order of their effects.

No calendar is stored. The only arrivals within one cycle of x + 30 are those booked in
x − 1 (a report or access) and the orders announced in x − 2, x − 1 and x, so a candidate
books when none of these four happened. The same four cover the issue slots of rule 3. An
access waiting for its arrival is a 5-bit count-down, since only one access is in flight.

An order issued at o arrives at o + 29. A report booked at x collides with it when x is o − 2
(arrivals one cycle apart), o − 1 (job B in the order's slot) or o (job A in the order's slot).
With orders issuing at 0 mod 8 (announced at 6) and reports ready at cycles 0 and 4 of every
8, the report ready at 0 books at 1. Cycle 3 is free and no report waits, so an access books
there, and the report ready at 4 books at 5. Arrivals fall at 5 (order), 7, 1 (access) and 3
mod 8, every gap exactly 2, and each report waits 1 cycle. Without the access the second report
books at 4. In any 8 cycles the load is then one order (1 slot, 1 arrival), two reports
(4 slots, 2 arrivals) and at most one access (1 arrival): 5 of 8 slots and 4 arrivals at the
least spacing of 2. An access stays in flight for 33 cycles after booking, so accesses take
far fewer arrivals than this.

The wait bounds are proved on the RTL by ``make formal`` (task ``sptr_scheduler prove``,
described in Formal proofs, section sptr_scheduler) for every traffic the specification
allows: orders announced 8 or more
cycles apart, records from ``sptr_oot`` 4 or more apart, and an access requested at any time,
held until done and booked once per request. A report waits at most ``XQ_WAIT_MAX`` = 4
cycles from its record to its booking, and an access at most ``XACC_BOOK_MAX`` = 7 cycles from
the first cycle it waits (request high, sweep ended, none in flight) to its booking. Both
bounds are tight, since the proof fails at 3 and 6. An access therefore never needs to go
ahead of a report, and the scheduler has no priority rule for old accesses. Traces for
directed tests, by cycle:

* report wait 4: an access is requested at 0 and books at 0, a report is ready at 1 and an
  order is announced at 2, so the report books at 5;
* access wait 7: a report is ready and an access is requested at 0, the report books at 0, an
  order is announced at 2 and the next report, ready at 5, books at 5, so the access books at 7.

The scheduler's checker asserts the wait bound ``XQ_WAIT_MAX``, that the queue never
overflows, that an access books within ``XACC_BOOK_MAX`` cycles, that no two arrivals are closer
than ``EXPO_GAP`` and that every order job issues in its own slot. The report queue, in
``sptr_scheduler`` between ``sptr_oot`` and the booking logic, has ``XQ_DEPTH`` = 4 entries of
flops, twice the depth seen, because ``s_exe_tready`` can never hold a report back. A record
can book in the cycle it arrives, straight from the ``sptr_oot`` outputs. It is written into
the queue all the same, and job B reads it from the queue head, which is popped at job B.

The job bus is a mux at j0 of registered sources: ``rx_job_*`` and ``tbl_ins_entry`` for an
order job, the queue head for a report job. ``sched_job_kind`` tells every unit what the job
is. Report jobs take no bucket and make no decision, so ``sptr_tx`` still sees one decision per
order job in job order. The kind and the fields are selected by registered flags. Only
``sched_job_valid`` depends on ``rx_job_announce`` of the same cycle, which ``sptr_rx`` forms
from its verdict.

Jobs on the bus can be one cycle apart (job A and job B), so every shared unit takes a job in
every cycle. ``sptr_date`` and ``sptr_accr`` are pipelines whose stage registers are each read
in the next cycle. ``sptr_chk`` writes its order contexts (the j0 sample, the check registers
of j1 to j6, the 4-entry job context read at the bucket and the 4-entry early-result queue) for
order jobs only, which stay 8 cycles apart, and carries the pricing flag of every job in two
delay lines. The context that ``sptr_expo`` keeps for a report, from r1 to r34, is described
with that unit.

In Gate-X an exposure access enters ``sptr_expo`` when ``sched_xacc_go`` pulses instead of in
the free cycle that the Gate build looks for, because reports at full rate leave no free cycle.

Open-order table
~~~~~~~~~~~~~~~~

The table is one ``sptr_ram_sp`` of 2\ :sup:`HANDLE_AW` words of ``OOT_W`` + 1 = 143 bits
(entry and parity). Its port is granted in this order:

* the sweep, which owns the port until it ends and writes every entry closed and zero;
* the report read at a + 2;
* a read-back of software, only when the write buffer is empty;
* the oldest write of the write buffer.

A read-back goes through the newest-entry select like a report, with its RAM read in the place
of a + 2, so it returns the entry with every write made up to the cycle after its read. It
does not wait for reports in flight, because at one report every 4 cycles some report is
always between its read and its write-back. A report whose select came earlier writes after
the read-back, which returns the entry as it was before that report. The data and
``oot_cmd_done`` come 3 cycles after the read.

Every write goes through a write buffer (``sptr_expo_wbuf`` with ``KEY_W`` = ``HANDLE_AW``,
``DATA_W`` = 143, depth ``OOT_WBUF_DEPTH`` = 2):

* a report's new entry at a + 7;
* an order's entry at its decision (j32, on ``expo_ord_commit``), built from the order's j0
  fields, which ``sptr_oot`` keeps in a 4-entry context like the one in ``sptr_expo``. The
  entry is registered at the decision and enters the buffer in the next cycle in which no
  report writes, which is at most 2 cycles after the decision. The select also searches this
  order entry register, so a report sees the entry from j33 on. An order entry and a report
  write never name the same handle, because an order writes only a handle that was free;
* a software commit, in a cycle in which no other write enters, the order entry register is
  empty, no order is at its decision and the buffer is empty or drains. A report of the same
  handle between its select (a + 4) and its write-back (a + 7) then drops its write-back, so
  the commit stands. The report keeps its count and its record, so its exposure effects stand
  as it was classified. A report whose select comes later sees the commit through the
  forwarding. An order decided in the commit's cycle or earlier writes before the commit.
  ``oot_cmd_done`` comes in the next cycle.

In any 8 cycles there are at most 2 report reads and 3 writes besides rare commits, and the
buffer drains in every cycle without a read, so it never holds more than 2 entries. A commit
adds to the buffer only when it is empty or drains in that cycle, and a read-back takes a
slot only from an empty buffer, so neither raises that bound.

A command waits for at most 6 cycles in any traffic. Reads and report write-backs each come
at least 4 cycles apart, and an order blocks its decision cycle and at most 2 cycles of its
entry write, once in 8 cycles. The longest run of blocked cycles for a commit is a read, a
report write-back, an order decision, its entry write, a read and a report write-back; for a
read-back it is shorter. With ``csr_oot_req`` seen the cycle after the write handshake,
``oot_cmd_done`` comes at most 10 cycles after the handshake and busy clears one cycle later,
inside the 12 cycles of the interface specification. The checker asserts 9 cycles from the
request to ``oot_cmd_done``, and the unit bench measured at most 6 for either kind of command
at full report rate.

Free-handle list
^^^^^^^^^^^^^^^^

The list is a FIFO in one ``sptr_ram_sp`` of 2\ :sup:`HANDLE_AW` words of 15 bits (handle
and parity), with head and tail pointers, a count of ``HANDLE_AW`` + 1 bits and a prefetch of
``FREE_PREFETCH`` = 2 entries in flops, each with its parity result. The sweep writes word i
with handle i and leaves the list full with head and tail at 0.

* Push, at r34 (``expo_rpt_free``): the handle is written at the tail. A push owns the port
  in its cycle. A push into a full list writes nothing and does not take the free-list
  injection bit.
* Prefetch read: in a cycle without a push, when the RAM part is not empty and the prefetch
  has room counting a read in flight. The data enters the prefetch a cycle later.
* Pop, at j32 on ``expo_ord_take``: the head leaves the prefetch, whether the order commits
  with it or it failed parity and is discarded (``XLOST`` counts it).

Every pushed handle goes through the RAM, so its parity result is formed when the prefetch
reads it, and a handle pushed with inverted parity fails at its pop like any corrupt word.

``oot_hdl_valid``, ``oot_hdl_perr`` and ``oot_hdl_head`` come from the registers of the
prefetch head, so the decision at j32 only ANDs them in. The head keeps its last values when
the list empties, so ``oot_hdl_perr`` is gated by ``oot_hdl_valid`` and an empty list never
shows a corrupt head. Pushes come at most every 2 cycles,
because report arrivals are 2 apart, and pops at most every 8, so the prefetch is refilled
within 3 cycles of a pop, long before the next order's j31. A handle pushed at cycle F is
valid at the head from F + 3 when the list was empty (written at F, read at F + 1, in the
prefetch at F + 3). With F = a + 43 + w, an order takes it when its anchor is at least
a + 11 + w, which keeps the window of the interface specification.

The list can neither overflow nor lose a handle except by parity. Every handle is always in
exactly one place: the RAM part, the prefetch, an open entry, a report between classification
and its push, or lost. A pop and its entry write happen in the same cycle. A push comes only
from a report that found its entry open and closed it, and every later report on that handle
sees it closed through the forwarding, so each pop is matched by at most one push and the
count never exceeds 2\ :sup:`HANDLE_AW`. A report of a closing type that finds its entry
failing parity leaves its handle held for good, and ``XLOST`` counts it at a + 7 with the
corrupt list words. The one exception is a software commit that opens a free handle, or that
races a closing report of its handle, against which the specification warns. A push into a
full list is then discarded and sets XSTATUS bit 17, and the checker asserts that it does not
happen in any test that follows the rule.

Reservations and filled net
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sptr_expo`` holds two more RAMs in Gate-X, each one ``sptr_ram_sp`` with parity and its own
``sptr_expo_wbuf``:

* the reservations, 2\ :sup:`HANDLE_AW` words of 65 bits, keyed by handle, write buffer depth
  ``RSV_WBUF_DEPTH`` = 2. Reads come from reports at r29 (arrival − 1) and from accesses to
  target 2 at their arrival. Commits come from reports at r32 (arrival + 2), from orders at
  j32 and from accesses at arrival + 3, so no two fall in one cycle. An access and a report 2
  cycles later read in consecutive cycles and commit in consecutive cycles, so an entry can
  wait 2 cycles for the port. An exhaustive count over every arrival sequence of up to 9
  arrivals (gaps 2 to 4, orders 8 or more apart, one access) gave at most 2 entries, and the
  checker asserts that the buffer never overflows;
* the filled net, 2\ :sup:`ACCT_AW` words of 65 bits, keyed by account, write buffer depth
  ``FNET_WBUF_DEPTH`` = 1. Reads come from reports and accesses to target 3 at their arrival
  and commits at arrival + 3, like the account words, so the depth-1 argument of the write
  buffer holds for it too.

The reservation words and the report context are in ``sptr_expo_report``, with the select
stage in ``sptr_expo_rsv``. The filled net is read, searched and forwarded beside the account
words, and the exposure select (``sptr_expo_sel``) forms all three new words of a report: the
side less the release, the issuer less the release, both saturating at zero, and the filled
net plus the signed A, saturating at −2\ :sup:`63` and 2\ :sup:`63` − 1. A is registered at
r30 and signed at r31, buy positive, so the select adds one prepared operand. For an access
to target 3 the operand is A of the command.

A report's context (handle, account, side, issuer, outcome and closing flag) arrives once, with
job B at r1, and is written into a queue of 16 entries in flops. The handle is read at r29 and
the rest at r30, when the entry leaves. Reports arrive at least ``EXPO_GAP`` = 2 cycles apart,
so at most 15 entries are live over those 29 cycles at any report rate, and the checker asserts
that no push finds the queue full. From r30 on, the report moves through the same one-deep
stage registers as an order or an access, which arrivals 2 apart never overwrite. The order
context of the Gate build is written for order jobs only, which stay 8 cycles apart.

A report is counted at r33 as EXPO_PARITY when any of its four words fails, else UNPRICED
when its pricing is invalid, else with the outcome of its record. A closing report pushes its
handle at r34. The unit raises at most one parity event a cycle, lowest table first (account,
issuer, reservation, filled net), each word's event waiting in a register of its table. A word
that fails while an event of its own table still waits replaces that event, which PARITY, as
it keeps only the first event, would not have recorded.

The filled net has its own RAM, not a third field of the account word, so that a parity error
in one leaves the other usable and each is repaired by its own access set. The Gate build's
account word stays at 128 bits. The sweep of ``sptr_expo`` runs over
2\ :sup:`max(ACCT_AW, ISSUER_AW, HANDLE_AW)` addresses in Gate-X.

Handle stamping
~~~~~~~~~~~~~~~

The decision carries the handle (``chk_dec_handle``) into the decision queue of ``sptr_tx``,
and the launch queue carries it beside the record to the output. For a pass, when beat 5 is
taken from the ring data into the pass output register, bits 15:0 are replaced by the handle
with bits 15:14 zero, and Δ = old field XOR new field is formed from the beat as read from the
ring. The patch P = L(Δ) is the XOR of column k of L for every set bit k of Δ, a 16-input XOR
tree of 32 bits, and is registered. When beat 7 is taken, its bits 63:32 become CRC XOR P.
Beat 5 is taken at least two cycles before beat 7, and P is held until the next pass takes its
beat 5, so it stays with the message under backpressure. The Gate build has no stamp and sends
the beats as read. The tx checker asserts that every pass leaves with the CRC-32 of its own
bytes 0 to 59.

Column k of L is crc32(e\ :sub:`k`) XOR crc32(z), where z is 60 zero bytes and e\ :sub:`k` is
z with bit k of the 16-bit field at bytes 40 and 41 set. The CRC is affine in the message, so
this holds for any message of 60 bytes. The columns are derived in the RTL by a constant
function that runs the CRC over zeros at elaboration, so there is no generated table. Values
for checking, from zlib: column 0 is 0x65673B46, column 1 0xCACE768C, column 8 0xD7E28058,
column 15 0x9A11D850, and L(0x1234) is 0xD3212D8C.

Stage budget
~~~~~~~~~~~~

No stage of the order path moves, so the order latency stays at 48 cycles. The handle check
joins the decision at j32 as three registered signals, the handle rides in the decision to
tx, and the stamp and patch fit into the cycles in which tx already reads the hold ring.

A report's effects end at r34, at most a + 47 cycles, and nothing waits on them at a fixed
time. Against the stage rule:

* ``sptr_xrx`` computes the CRC 64 bits a cycle like ``sptr_rx``.
* ``sptr_oot`` selects the newest entry in a stage with no add, splits M − Q into a 32-bit and
  an 8-bit stage, and classifies with compares of a few bits.
* The reservation select at r31 holds the newest-value mux, a 64-bit subtract and the muxes on
  its sign. It is a second stated exception of the same shape as the exposure select, and is
  its own module (``sptr_expo_rsv``) so that it is synthesized and timed alone
  (``make synth-expo-rsv``). Issuing job B before job A would bring B one cycle earlier and let
  the subtract be split into two 32-bit stages. We kept the job order because the stage alone
  meets 2,083 ps with a wide margin: it also meets at 1,400 ps at the slow corner
  (``CLOCK_PERIOD_PS=1400 make synth-expo-rsv``).
* The exposure select at r32 holds three saturating 64-bit adds side by side (side, issuer,
  filled net) after the newest-value mux. That is the stated exception, widened by the
  parallel adds, and ``make synth-expo-sel`` must time it with them.
* ``sptr_scheduler`` compares a few booking flags and muxes the job bus at j0. Its valid bit
  adds two gates to ``rx_job_announce``, which ends at the rx verdict and the CRC compare, and
  fans out to the job enables of every unit. It is the first path to look at when layout
  misses the clock.
* The CRC patch is a 16-input XOR tree and one 32-bit XOR.

Gate-X unit interfaces
~~~~~~~~~~~~~~~~~~~~~~

sptr_gate_x
^^^^^^^^^^^

Parameters ``INSTR_AW`` (14), ``ACCT_AW`` (12), ``ISSUER_AW`` (10) and ``HANDLE_AW`` (14).
Ports are those of ``sptr_gate`` and ``s_exe_tvalid``, ``s_exe_tready``, ``s_exe_tdata`` (64),
``s_exe_tkeep`` (8) and ``s_exe_tlast``. It instantiates ``sptr_core`` with ``GATE_X`` = 1.

sptr_core
^^^^^^^^^

Parameters ``GATE_X`` (0) and ``HANDLE_AW`` (14) are added, and the ``s_exe_*`` ports.
``sptr_gate`` ties ``s_exe_tvalid`` low, and with ``GATE_X`` = 0 ``s_exe_tready`` is low and
the Gate-X units are not instantiated. ``core_ready`` also waits for ``oot_sweep_done``.

sptr_xrx
^^^^^^^^

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``s_exe_*``                      port        report stream
``core_ready``                   in    1     every sweep has ended
``xrx_rpt_valid``                out   1     a + 2, one pulse per report of any verdict
``xrx_rpt_verdict``              out   2     ``XRV_*``
``xrx_rpt_kind``                 out   2     ``RPT_*``, valid with verdict OK
``xrx_rpt_handle``               out   16    handle field
``xrx_rpt_qty``                  out   40    execution quantity
``xrx_rpt_price``                out   32    execution price
================================ ===== ===== ==============================================

sptr_oot
^^^^^^^^

Parameter ``HANDLE_AW``. The other table sizes do not reach the unit.

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``oot_sweep_done``               out   1     table and free-list sweep ended
``xrx_rpt_*``                    in          a + 2
``rx_job_valid``, ``_acct``,     in          j0 order fields, kept for the entry write
``_instr``, ``_side``, ``_qty``,
``_price``, ``_settle``
``ins_issuer``                   in    10    j0, from the order's instrument entry
``expo_ord_take``                in    1     j32, the order passes every check but the
                                             handle
``expo_ord_commit``              in    1     j32, the order passes
``oot_hdl_valid``                out   1     j32, registered, the list is not empty
``oot_hdl_perr``                 out   1     j32, the head failed parity
``oot_hdl_head``                 out   14    j32
``oot_xlkp_valid``               out   1     a + 5, report instrument lookup
``oot_xlkp_instr``               out   14
``tbl_x_ins_entry``              in    W     held by a + 8
``tbl_x_ins_perr``               in    1     parity failed or instrument out of range
``oot_rpt_valid``                out   1     a + 9, push into the report queue
``oot_rpt_handle``               out   14
``oot_rpt_acct``                 out   12
``oot_rpt_side``                 out   1
``oot_rpt_issuer``               out   10
``oot_rpt_outcome``              out   4     ``XOUT_*`` of the report table
``oot_rpt_close``                out   1     the report closes the order
``oot_rpt_qty_a``,               out   40,   job A, Q (0 for cancel and venue reject) and
``oot_rpt_price_a``                    32    execution price
``oot_rpt_qty_b``,               out   40,   job B, remaining after the report and order
``oot_rpt_price_b``                    32    price
``oot_rpt_settle``               out   32
``oot_rpt_ins_entry``,           out   W, 1  instrument entry as looked up
``oot_rpt_ins_perr``
``expo_rpt_free``                in    1     r34, push a handle
``expo_rpt_free_handle``         in    14
``csr_oot_req``, ``_rdbk``,      in          open-order command, as the table commands
``_index``, ``_wdata``,
``_inject``
``oot_cmd_done``                 out   1
``oot_cmd_rdata``                out   142   read-back entry
``oot_cmd_rperr``                out   1
``csr_inject_free``              in    1     store inverted parity on the next push
``oot_inject_free_used``         out   1     pulse, that push happened
``oot_cnt_valid``, ``_code``     out   1, 4  a dropped report and its outcome
``oot_free_count``               out   15    XSTATUS
``oot_lost_count``               out   15    XLOST
``oot_overflow``                 out   1     sticky, a push found the list full
``oot_perr_valid``, ``_table``,  out         parity events, tables 6 and 9
``_index``
================================ ===== ===== ==============================================

The record fields are registers, except ``oot_rpt_ins_entry`` and ``oot_rpt_ins_perr``, which
pass ``tbl_x_ins_entry`` and ``tbl_x_ins_perr`` through and are the report's own at a + 9.
A pop of the free list is ``expo_ord_take`` while ``oot_hdl_valid`` is set, so an order that
finds the list empty takes nothing. ``expo_ord_commit`` must imply that pop with a good head.

A commit raises ``oot_cmd_done`` in the cycle after its entry enters the write buffer, and a
read-back two cycles after its RAM read, with ``oot_cmd_rdata`` and ``oot_cmd_rperr``. A
dropped report is counted at a + 7. The unit gives at most one parity event a cycle, in this
order: an entry that fails at a report's select (table 6, at a + 7), a read-back (table 6,
with its done pulse), and a free-list head taken by an order (table 9, two cycles after the
pop). An event of the same cycle that loses is not kept,
because PARITY holds only the first event and the lowest table ID wins within a cycle.

sptr_scheduler
^^^^^^^^^^^^^^

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
``core_ready``                   in    1     every sweep has ended, accesses wait for it
``rx_job_announce``              in    1     order issue two cycles later
``rx_job_valid``, ``_qty``,      in          j0 order fields
``_price``, ``_settle``
``tbl_ins_entry``,               in          j0 order instrument entry
``tbl_ins_perr``
``oot_rpt_*``                    in          report records
``csr_xacc_req``                 in    1     held until done
``expo_xacc_done``               in    1
``sched_job_valid``              out   1     j0 of every job
``sched_job_kind``               out   2     ``JOB_*``
``sched_job_qty``                out   40    j0
``sched_job_price``              out   32    j0
``sched_job_settle``             out   32    j0
``sched_ins_entry``              out   W     j0
``sched_ins_perr``               out   1     j0
``sched_rpt_valid``              out   1     j0 of job B, report context
``sched_rpt_handle``,            out         handle, account, side, issuer, outcome and
``_acct``, ``_side``,                        closing flag
``_issuer``, ``_outcome``,
``_close``
``sched_xacc_go``                out   1     an access arrives at the exposure read stage
``sched_queue_level``            out   3     for the checker
================================ ===== ===== ==============================================

The job bus fields are valid only with ``sched_job_valid`` and the report context only with
``sched_rpt_valid``, because the queue head moves on in the next cycle.

Added ports of the shared units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each unit below takes ``GATE_X``, and ``sptr_expo`` and ``sptr_csr`` also take ``HANDLE_AW``.

================================ ===== ===== ==============================================
signal                           dir   width meaning
================================ ===== ===== ==============================================
**sptr_tbl**
``oot_xlkp_valid``,              in    1, 14 report instrument lookup
``oot_xlkp_instr``
``tbl_x_ins_entry``              out   W     held from request + ``XLKP_LAT_MAX``
``tbl_x_ins_perr``               out   1     parity failed or instrument out of range
**sptr_expo**
``rx_job_valid``                 in    1     j0 of an order job only, as in the Gate
``sched_rpt_*``                  in          j0 of job B, the report's only job signal
``chk_price_ok``                 in    1     j30 of job B
``oot_hdl_valid``, ``_perr``,    in          j32
``_head``
``sched_xacc_go``                in    1     access arrival
``csr_xacc_target``              in    2     widened, ``XTGT_*``
``csr_xacc_index``               in    14    widened
``expo_ord_take``                out   1     j32
``expo_ord_commit``              out   1     j32
``expo_rpt_cnt_valid``,          out   1, 4  r33, an applied report and its outcome
``expo_rpt_cnt_code``
``expo_rpt_free``                out   1     r34
``expo_rpt_free_handle``         out   14
``expo_perr_*``                              also tables 7 and 8
**sptr_chk**
``sched_job_kind``               in    2     j0
``chk_price_ok``                 out   1     j30, the job's pricing is valid
``oot_hdl_valid``, ``_perr``,    in          j32
``_head``
``chk_dec_handle``               out   14    j33, with the decision
**sptr_tx**
``chk_dec_handle``               in    14    with the decision
**sptr_csr**
``csr_oot_*``, ``oot_cmd_*``                 open-order command, in ``sptr_csr_cmd``
``csr_inject_free``,                         free-list parity injection
``oot_inject_free_used``
``oot_free_count``,                          XSTATUS and XLOST
``oot_lost_count``,
``oot_overflow``
``oot_cnt_*``,                                report counter events, never the same
``expo_rpt_cnt_*``                           counter in one cycle
``oot_perr_*``                               parity events
``csr_xacc_target``              out   2
``csr_xacc_index``               out   14
================================ ===== ===== ==============================================

``csr_xacc_inject`` takes INJECT bit 3, 4, 7 or 8 according to the target. ``chk`` passes a
report job on without a bucket update or a decision. ``chk_dec_pass`` and the bucket take also
require ``oot_hdl_valid`` and not ``oot_hdl_perr``, and the reason of an order that passes
everything else is PARITY when the head failed and NO_HANDLE when the list is empty.
``oot_hdl_perr`` counts only while ``oot_hdl_valid`` is set, because an empty list has no head.
``chk_price_ok`` is clear when ``sched_ins_perr`` is set (instrument parity or an instrument at
or above the table size), when the settlement, maturity, dated or first coupon date is invalid,
when settlement is before the dated date, for a convention code above 4, and for ACT/ACT ICMA
with settlement before the first coupon date. Zero quantity and the business date take no part,
because every closing report prices a zero quantity in one of its jobs.
