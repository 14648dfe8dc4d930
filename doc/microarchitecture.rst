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

Jobs are at least 8 cycles apart because each comes from an 8-beat message. Without a write
buffer the exposure RAMs see a read at j29 and a write at j32, so two exposure arrivals must be
at least ``EXPO_GAP`` = 4 cycles apart. Orders meet this by their spacing. An exposure access
from the register port enters ``sptr_expo`` directly at its read stage in a cycle where no job
is within ``EXPO_GAP`` − 1 cycles of it, which ``sptr_expo`` sees from the job valid bits
already in its pipeline. At one order every 8 cycles such a cycle occurs between every two
orders, so an access waits at most about 12 cycles.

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
``csr_xacc_target``              in    1     0 account, 1 issuer
``csr_xacc_index``               in    12    always in range
``csr_xacc_a``, ``_b``           in    64
``csr_xacc_inject``              in    1     store inverted parity on a write
``expo_xacc_done``               out   1     one-cycle pulse
``expo_xacc_ra``, ``_rb``        out   64    valid with done
``expo_xacc_perr``               out   1     valid with done
``expo_perr_valid``              out   1     a read failed parity
``expo_perr_table``              out   4
``expo_perr_index``              out   16
================================ ===== ===== ==============================================

An order commits in j32 when ``chk_other_ok``, both limit flags and no parity error hold.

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

sptr_csr
~~~~~~~~

Parameters ``INSTR_AW``, ``ACCT_AW``, ``ISSUER_AW``. It holds the tick counter, the
registers, the command copies and the counters.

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
