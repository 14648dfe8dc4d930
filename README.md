# Soissons-PTR

Soissons-PTR is an inline pre-trade risk gate for cash bond orders. Every 64-byte order on a
64-bit AXI4-Stream is priced at full notional (principal plus accrued interest under five
day-count conventions), checked against instrument, account and issuer tables and limits, and
passed or rejected at one fixed latency of 48 cycles. The Gate-X build adds an input stream of
execution reports, stamps a handle into every passed order and keeps an open-order table, so
that fills and cancels release reserved notional and book filled notional per account. This
repository holds both builds in Verilog-2005, their SystemVerilog testbenches and C reference
model, and the build scripts.

The repository also holds the desk's first companion block, the order-entry TCP engine
`sptr_oe`, which is usable alone. It carries order messages from the strategy engines to up to
16 venue TCP sessions over one 25GbE MAC, and the venues' byte streams back. A message may be
sent speculatively, before the decision to send it is known, and a frame whose decision is
negative or late is ended with a bad FCS. The engine has every feature of its plan: the main
path end to end, loss recovery, teardown, the host path and parity on every RAM.

Both gate builds are at release 1.0 and have every feature of the requirements. Every target
below has its measured figure and the make target that measured it, and every one is met. The
known issues at the end hold limits of verification and behaviour that the specification
states; no test in the lists fails.

```
 s_ord 64b ─► sptr_rx ── descriptor queue, hold ring ───────────────────► sptr_tx ─► m_pass 64b
                │  └─ lookup ─► sptr_tbl ─ entries ─┐                        ▲    └─► m_rej 256b
                └─ job ─────────────────────────────┴► sptr_date ─► sptr_accr ─► sptr_expo ◄─► sptr_chk
 s_axil ──────► sptr_csr ── commits, read-back, exposure access, kill, business date, counters
 s_exe 64b ───► sptr_xrx ─► sptr_oot ─► sptr_scheduler ─► report jobs A and B in the same pipeline (Gate-X)
```

The order-entry engine:

```
 s_app 64b ─► txin ─► send buffer (sbuf) ─────────────► txfrm ─► m_mac 64b (to the MAC)
 s_vrd ─────►  │ launch queue, verdict FIFO ─► txsched ─┘▲ │ └─► m_sts (status records)
               │   ▲ free    rtx walker, reclaimer ─┘ ▲  │ │ fate, commits
 s_host 64b ─► hosttx ──────────────────────────────────┘  ▼
 s_mac 64b ─► rx ─► receive buffer (rbuf) ─► rxdel ─► m_rx 64b (payload per session)
               ├─ host frames ─► hostrx ─► m_host 64b
               └─ segment events ─► ctl (session state, timers) ◄── csr ◄─ s_axil
```

## Features

- One order every 8 cycles, or a one-beat message every cycle, taken indefinitely; the first
  output beat of every message leaves exactly 48 cycles after its first input beat.
- Framing, CRC-32, sequence, date, table, kill, collar, face, notional, rate and exposure
  checks, with one reason code each in a fixed priority.
- Exact principal and accrued: 30/360 bond basis, 30E/360, ACT/360, ACT/365 Fixed and ACT/ACT
  ICMA, with coupon dates derived from maturity, frequency and the end-of-month flag. Division
  by a reciprocal ROM, one multiply and one correction.
- Instrument (16,384), account (4,096) and issuer (1,024) tables with parity and staged commit;
  exposure per account side and per issuer, read and written through searchable write
  buffers so that exposure arrivals may be two cycles apart; a token bucket per account.
- Gate-X (`sptr_gate_x`): one 32-byte execution report every 4 cycles beside one order every 8,
  stalling neither stream; a 14-bit handle stamped into every pass with the CRC patched by its
  linear map; a 16,384-entry open-order table and free-handle list; per-handle reservations
  released by fills, partial fills, cancels and venue rejects, signed filled net per account,
  and a counter per report outcome.
- 32-bit AXI4-Lite registers with a C header (`sw/sptr_regs.h`) covering both builds.

The specification is in `doc/interface.rst`, the stage map and unit interfaces in
`doc/microarchitecture.rst`, the accrual datapath in `doc/accrual.rst`, the review of the
plan in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`.

### Order-entry engine

- Message intake on `s_app` (1 to 512 bytes, session, speculative flag and tag in `tuser`)
  with the session, length and space checks, the payload sum, word-aligned writes into a 4 KB
  send buffer and 64 descriptors per session, and a launch queue that keeps every message's
  status record in order.
- Verdicts on `s_vrd` paired with speculative messages strictly by count, early verdicts
  waiting in a FIFO, owed verdicts discarded on arrival, the tag check failing closed, and
  the deadline two cycles before a frame's last beat.
- The launch order of the plan (messages, control frames, retransmissions, host frames) with
  the starvation guard; speculative launch at exactly `SPEC_DELAY` after the first message
  beat; a wire-time guard from `MAC_RATE` so that no other frame delays a speculative launch;
  launch checks of state, incarnation (a queued message goes stale when its session is seen
  CLOSED), window, in-flight cap and peer MSS.
- The framer: Ethernet, IPv4 and TCP headers with both checksums, cut-through header beats,
  the 6-byte payload shift, the next frame prepared while one streams, commit or abort at the
  last beat, `snd_nxt`, the descriptor fate and one status record per message on `m_sts`;
  SYN, ACK, FIN, RST, window probe, retransmission and host frames.
- The receive parser at one beat per cycle with every check of the specification, the
  16-session match, a 16 KB receive buffer with write-pointer rollback, and in-order payload
  on `m_rx`, realigned and trimmed, with the parity flag on `m_rx_tuser`.
- Session control: open with SYN retries, data in and out, ACK processing with the window,
  delayed, piggybacked and immediate ACKs, the retransmission timer per RFC 6298 with Karn's
  rule and backoff, fast retransmission on the third duplicate ACK, zero-window probes that
  go on while answered, `RETRY_MAX`, RST and SYN handling per RFC 5961, every close path
  (FIN_WAIT_1, FIN_WAIT_2, CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK), abort, and a timer scan
  of one session per cycle; a two-stage event pipeline with forwarding.
- The reclaimer of dead and acknowledged descriptors and the retransmission walker, which
  resends a session's unacknowledged segments in order from a second copy of the descriptor
  RAM.
- The host path: frames for software to `m_host` through a 4 KB receive-side FIFO (dropped
  whole and counted when full), and `s_host` frames buffered whole in a 4 KB FIFO and sent as
  the lowest class.
- Parity on the send buffer, the receive buffer, the descriptor RAM and both host FIFOs, with
  the outcomes of the specification (a new message aborted with PARITY, a session reset on a
  retransmission, descriptor or receive-buffer error, the flags on `m_rx` and `m_host`) and a
  sticky record of the RAM and word.
- AXI4-Lite registers with the global and per-session configuration, commands (open, close,
  abort), read-back, the event FIFO and `irq`, and counters per outcome, drop cause, host
  direction and session; a C header (`sw/sptr_oe_regs.h`) checked against the register map.

Its specification is in `doc/oe_interface.rst`, its units and their interfaces in
`doc/oe_microarchitecture.rst`, its test plan in `doc/oe_test_plan.rst`, and the review of
its plan in the order-entry section of `doc/design_review.rst`. The protocol models of
`formal/murphi/` (a message model and a cycle model of the transmit pipeline, run by
`make model`) were checked before the framer and session control were written; their three
counterexamples are review rows M1 to M3, each with its test.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, `sptr_gate.f` lists the Gate build, `sptr_gate_x.f` the Gate-X build and `sptr_oe.f` the order-entry engine |
| `rtl/include/` | localparam include files: formats, reason codes, stage map, register map |
| `dv/model/` | C reference model and its self-checks |
| `dv/tb/` | top-level testbench of both builds and their tests |
| `dv/unit/` | unit testbenches of `sptr_date`, `sptr_accr`, `sptr_expo` and the report front end (`sptr_xrx`, `sptr_oot`) |
| `dv/oe/` | the order-entry engine's C reference model and venue model (`model/`), top-level testbench (`tb/`) and the session-control unit testbench (`unit/ctl/`) |
| `dv/gate/` | netlist shells and the reset-from-unknown check of the gate-level runs |
| `dv/checkers/` | bound SystemVerilog checkers, one per unit |
| `dv/coverage/` | the cover module of the test plan and the coverage exclusions |
| `dv/mutants/` | the table of deliberate test bugs and the fate of each |
| `formal/` | proofs at small sizes (see `formal/README.rst`), and the engine's protocol models in `formal/murphi/` |
| `sw/` | the C register headers of the gate and the engine |
| `scripts/` | test, coverage and mutant runners, the mutant draw and the ROM generator |
| `syn/` | constraints, models of the RAM macros, and the layout configuration (`syn/pnr/`) |
| `tools/` | commands and versions of the team's tools (see `tools/README.rst`) |

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs these targets, each of which can also be run alone:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on both gate builds and the order-entry engine, waivers in the Makefile and at the lines they cover, each with its reason |
| `make elab` | the elaboration check of the three tops: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the ROM against its generator, the C register headers against the register maps and the field constants, the gate model's self-checks against zlib and the Python calendar, the engine model's self-checks against an independent Python codec and engine, every run of `dv/tb/tests.list` (Gate), `dv/tb/tests_gatex.list` (Gate-X), `dv/oe/tb/tests.list` (order-entry engine) and the five unit lists in parallel from a random start state with assertions on, and a few top-level runs from unknown values (`dv/tb/tests_x.list`); each runner ends with a line such as `test: 120 passed, 0 failed, 0 known failures` |
| `make coverage` | the gate's runs under Verilator with line and branch coverage of the gate's RTL and the test plan's cover points; the engine is not measured |
| `make formal` | the SymbiYosys proofs of `formal/`; two slow cover tasks run outside CI with `make formal-slow` |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL, the engine's rows included |

`.ci/run` ends with one line that adds up every runner's summary, such as
`1234 passed, 0 failed`, and fails when a runner did not report, when anything failed or
when nothing passed.

`make model` runs the engine's two Murphi models with `rumur` from the distribution, outside
CI (about 2.5 minutes; see `formal/murphi/README.rst`).

`make synth` synthesizes both builds and the order-entry engine at full size, `make synth-expo-sel` the exposure select
stage alone and `make synth-expo-rsv` the Gate-X reservation select alone, all at the slow
corner. The team's tools and their
versions are listed in `tools/README.rst`. `.ci/run` installs what the build takes from the
distribution and expects the simulator, synthesis, Verilator, slang and SymbiYosys on the path.

`make pnr` runs outside CI. For every build in `PNR_BUILDS` (`sptr_gate` and `sptr_gate_x`) it synthesizes
at the top parameters of `syn/pnr/<build>/config.mk`, places and routes in the stock
OpenROAD-flow-scripts for ASAP7 with `syn/pnr/<build>.sdc`, timed at the slow (WC) and fast
(BC) corners, proves the routed netlist equal to the RTL at the same parameters, and runs the
synthesized netlist through the top-level tests of `dv/gate/<build>_tests.list` (`smoke` for the
Gate, `x_smoke` for Gate-X) and a reset from unknown values (`dv/gate/<build>_xcheck.sv`, which
fails unless every `tvalid`, `tready` and register-port ready and valid is known in and after
reset). `scripts/pnr_report.py` prints the figures and
fails on a miss, a missing report or a line it cannot read.

The Gate build is laid out with every table at 64 entries (`INSTR_AW`, `ACCT_AW` and
`ISSUER_AW` all 6). At full size the tables take 84 RAM macros whose area is many times that of
the logic. 64 entries is the smallest size at which every table is still built from RAM
macros (the 65-bit words then need 4,160 bits, just over the 4,096 bits below which the RAM
wrapper builds flops), so the tables take 33 macros. The logic does not shrink with the
tables, and the layout still holds about 98,000 cells. Gate-X is laid out with the same tables
and 512 handles (`HANDLE_AW` 9), the smallest count at which its narrowest handle table, the
15-bit free-handle list, leaves flops for RAM macros (52 macros in all, about 129,000 cells).
The full sizes are synthesized and timed by `make synth` only.

## Results

Measured on the RTL of this commit unless a row says otherwise. Timing before layout is the
synthesis tool's estimate at the slow corner.

### Gate builds

| figure | target | measured | make target |
|---|---|---|---|
| latency of every message, gap-free input, ports ready | 48 cycles, spread 0 | 48 cycles for all 15,000 records, spread 0 | `make test` (test `latency`) |
| `s_ord_tready` at line rate | never falls | never fell over 10,000 gap-free messages (30 % malformed) with 300 table commits, then 5,000 runts and orders | `make test` (test `latency`) |
| Gate-X report rate beside line-rate orders | one report every 4 cycles, neither stream stalled | 10,791 reports and 5,400 orders in 43,158 cycles (first beats 4.00 and 7.99 cycles apart), then 1,791 mostly one-beat reports; `s_ord_tready` and `s_exe_tready` never low, every order latency 48 | `make test` (test `x_rate`) |
| decisions that depend on releases | checked against the model, well above zero | 1,417, 1,289 and 1,325 orders (31.3, 28.4 and 29.1 %) pass only because of a release in the three `x_release` runs, every decision and running sum as the model's; the test fails below 5 % | `make test` (test `x_release`) |
| top-level and unit runs of the gate | all pass | 119 runs pass (51 Gate, 40 Gate-X, 28 in the four unit testbenches), and 7 Gate runs from unknown values | `make test` |
| reference model self-checks | no mismatch | 1,230,804 checks, 0 mismatches | `make test` |
| line and branch coverage of the RTL of both builds | 90 % | lines 2,379 of 2,379, branches 1,162 of 1,162, with 5 exclusions; 118 cover points of the test plan, every one hit | `make coverage` |
| formal proofs | all pass | 18 runs pass, 2 of them bounded (depths 55 and 60), the others complete or covers reached | `make formal` |
| slow formal cover | reached | `sptr_oot.cover` passed with every cover reached (about 28 minutes on a loaded machine) | `make formal-slow` |
| mutants of the gate | every one killed or resolved | 47 rows: 38 killed by their tests, 5 killed by other tests, 4 proved equivalent (m31 and m32 in both builds), none waived | `make mutants` |
| clock, Gate build at full size | 480 MHz (2,083 ps) | met with 19 ps to spare; 87,834 cells, 25,416 of them registers, plus RAM macros | `make synth` |
| clock, Gate-X build at full size | 480 MHz (2,083 ps) | met with 1 ps to spare; 113,449 cells, 32,430 of them registers, plus RAM macros | `make synth` |
| clock, exposure select stage alone (forward, write-buffer and report release mux) | 480 MHz | met with 11 ps to spare, 4,376 cells (measured before the scheduler's last change, which does not touch this stage) | `make synth-expo-sel` |
| clock, Gate-X reservation select alone | 480 MHz | met with 6 ps to spare, 1,459 cells (likewise) | `make synth-expo-rsv` |
| layout, worst setup slack, WC and BC | none negative at 2,083 ps | Gate +191.5 and +985.4 ps; Gate-X +239.4 and +1,049.0 ps | `make pnr` |
| layout, worst hold slack, WC and BC | none negative | Gate +37.3 and +7.6 ps; Gate-X +38.7 and +7.3 ps | `make pnr` |
| layout, routing | every net routed, no router DRC violation | both builds 0 unrouted nets and 0 violations | `make pnr` |
| layout, size | none set | Gate 99,002 cells of 14,635.0 µm² and 33 RAM macros of 3,107.3 µm², die 38,182.3 µm²; Gate-X 131,096 cells of 18,991.9 µm² and 52 RAM macros of 9,056.9 µm², die 60,383.2 µm² | `make pnr` |
| routed netlists against the RTL | proved equal | both equivalent, with registers compared free, no check of pulses on clocks and clears, and an x of the RTL matching any value | `make pnr` |
| synthesized netlists, top-level test and reset from unknown values | pass, every control output known | Gate `smoke` and Gate-X `x_smoke` pass, both reset checks pass | `make pnr` |

The layout rows were measured on this commit's gate RTL (the last change to it is the
scheduler's), at the table sizes given above.

### Order-entry engine

| figure | target | measured | make target |
|---|---|---|---|
| transmit latency, plain 64-byte message, MAC idle and ready | first MAC beat at most 4 cycles after the last message beat, spread 0 | exactly 4 cycles for 200 messages, spread 0 | `make test` (test `latency_plain`) |
| speculative launch | first MAC beat exactly `SPEC_DELAY` after the first message beat, spread 0, with other frames queued around it | exact with spread 0 for 200 messages at each of `SPEC_DELAY` 24, 40 and 100, beside 2,483, 2,141 and 2,062 control frames | `make test` (test `spec_launch`) |
| frames free to leave | back to back, the MAC never waiting on the engine | 0 waits at 1,000 frame boundaries (`b2b`) and at 4,452 (`rx_throughput`) | `make test` (tests `b2b`, `rx_throughput`) |
| receive throughput | back-to-back minimum frames at one beat per cycle, no drop for at least 10,000 frames, transmit at the MAC's full rate | 18,362 frames back to back, every one delivered on `m_rx`, no retransmission, the transmit wire busy 69,624 of the 79,116 cycles | `make test` (test `rx_throughput`) |
| correctness | the venue receives exactly the SENT messages of each session, in order, once; `m_rx` carries exactly the venue's bytes | checked in every run of the engine's list, with every status record, event, register read and counter against the model, every header and checksum, and `m_mac_tvalid` never falling inside a frame: all 123 runs pass, among them ten long runs of 4,000 messages on all sessions under loss, duplication, reordering, corruption, MAC errors, delayed ACKs and zero windows at once; the 49 runs of the session-control unit testbench pass | `make test` |
| ACK owed at once, wire idle | first beat at most 12 cycles after the owing segment's last beat | 12 cycles for every kind (ACK of a SYN-ACK, of an ACK beyond `snd_nxt`, duplicate ACK, old segment, challenge ACKs for an RST and a SYN, ACK of a FIN and of that FIN again) in 256 and 512 rounds, and for the venue's FIN in `close_ours` | `make test` (tests `ack_at_once`, `close_ours`) |
| zero window with answered probes (review row E5) | the session stays up while probes are answered; only silence resets it | 11 answered probes over 10,086 cycles with `RETRY_MAX` 4, then 3 unanswered and the RST | `make test` (test `e5_zero_window`) |
| engine model self-checks | no mismatch | 74,448 checks against an independent Python codec and engine, 0 mismatches; 28 planted engine bugs reported | `make test` |
| protocol models | no error | message model 1,267,580 states (31 s) with the progress check; pipeline model 3,963,429 states (96 s), invariants only; both of the first step's protocol (retransmission and close are not modelled) | `make model` |
| mutants of the engine | every one killed or resolved | 54 rows: 46 killed by their own tests, 7 by other tests, 1 waived with its reason | `make mutants` |
| clock, engine at full size | 480 MHz (2,083 ps) | met with 21 ps to spare; 134,043 cells, 33,614 of them registers, plus RAM macros; the same RTL also meets 1,500 ps with 10 ps to spare (`CLOCK_PERIOD_PS=1500`) | `make synth` |

### CI

| figure | target | measured | make target |
|---|---|---|---|
| `make ci` on 8 cores | within 40 minutes | 30 min 16 s, passed, measured on 6 of the 8 cores (`taskset -c 2-7`) while the 2-core run held the other two, at commit 0927ece | `.ci/run` |
| `make ci` pinned to 2 cores | within two hours | 57 min 36 s, passed, at commit 0927ece | `.ci/run` under `taskset -c 0,1` |

## Known issues

Each is a limit of what was run or proved, or a behaviour the specification states. No test
in the lists fails.

- The layouts are of reduced tables (64 entries, 512 handles); the full sizes are synthesized
  and timed only. The layout's hold uncertainty is 20 ps against 50 ps for setup (reason in the
  layout SDC); with 50 ps the Gate's fast corner missed hold by 14.1 ps, and the fast-corner
  hold margin is about 7 ps in both builds.
- The equivalence checks of the routed netlists do not look for glitches on clocks and clears,
  because the reset synchronizer's last register has no one-to-one partner when registers are
  compared free. They let x constants of the reference match any value: two in sptr_csr
  (`aw_full`, `ar_pending`) and, in Gate-X, two in sptr_expo_report (`last_key`,
  `last_flip`), read from the reference to be never selected but not proved apart.
- The gate-level runs cover `smoke`, `x_smoke` and the reset; every other test runs on the RTL
  only.
- Several stages hold more than the stage rule's one 32-bit add: the limit − notional
  subtracts and the 64-bit notional compare at j30, the 48-bit collar compare, the 48-bit tick
  increment, the CRC compare feeding the job enables in rx, and in Gate-X the report release
  and filled-net adds beside the exposure select and the 64-bit reservation subtract at r31
  (a stated exception, timed alone by `make synth-expo-rsv`). Synthesis and layout meet the
  clock with them.
- `rx_job_announce` is combinational. In Gate-X it drives the scheduler's job valid, and both
  the full-size synthesis and the layout meet the clock with that path.
- Formal gaps: the frame-path proofs of order and of the offer at the due cycle are bounded
  (55 and 60 cycles); `sptr_date`, `sptr_accr` and `sptr_chk` have no proof; the Gate-X
  exposure proofs and the exposure cover task cut the signals each property or cover does not
  depend on, and the reservation-forward cover uses two accesses 5 cycles apart, which the
  scheduler never books; the scheduler proof ties the record fields to zero, so the handle
  carried by a report's job B is checked in simulation only; the open-order proof allows a
  commit to open only a handle no report has named since its order took it, so a repair commit
  after an entry-parity drop is not proved; `sptr_oot.cover` runs outside CI
  (`make formal-slow`).
- The proofs of m12, m31, m32 and m36 are not part of `make mutants`, which reads the recorded
  fates.
- Gate-X tests that are narrower than the specification: `x_no_handle` runs outside the window
  in which either outcome is allowed (`x_handle_window` sweeps it); `x_release` keeps both
  output ports ready, because the model can decide an order again only before the next order
  reaches its limit checks; `x_starve` and `x_oot_starve` keep each command's word free of new
  orders and reports for 48 cycles before it, so their results stay exact (the windows
  themselves are swept by `x_rsv_access`, `x_report_race` and `x_rsv_report_meet`).
- The Gate test `reset_mid`, run by hand on Gate-X with 16 handles, waits for a pass that never
  comes (the handles run out without a venue) and is stopped only by the runner's wall clock.
  It is not in any test list.
- Specified behaviour under parity errors: a corrupt free-handle word, or a closing report
  dropped for entry parity, loses its handle until the next reset (XLOST counts them, and can
  count a handle twice); the notional of a corrupt reservation word stays booked until
  software adjusts the account and issuer; when two tables fail in one cycle PARITY records the
  lowest table ID, and a word of sptr_expo that fails again while its earlier event waits loses
  the earlier event.
- The register port has one outstanding write, so a command stalled behind a busy table or
  open-order command holds every register write until that command is written, which after
  reset lasts until the sweep ends. Reads are not held.
- The testbench's register master waits for each write response, so two SEQ_LAST write
  handshakes are always 3 or more cycles apart. Its mirror orders a write's base after an
  earlier SEQ_LAST write still pending, but no test brings two writes that close.
- The testbench instantiates both tops under its `GATE_X` generate; the simulator accepts the
  top that is missing from the unused branch, but a simulator that resolves both branches
  needs the other top too.
- `rtl/sptr_oot.v` has 709 lines with its declarations, above the 600 lines of logic at which a
  module is split. In the engine, `rtl/sptr_oe_txsched.v` and `rtl/sptr_oe_txfrm.v` hold 621
  and 675 lines that are neither blank nor comments, ports included (766 and 790 lines in all),
  and `rtl/sptr_oe_ctl.v`, `rtl/sptr_oe_rtx.v` and `rtl/sptr_oe_hosttx.v` are between 620 and
  740 lines with their declarations.
- A SEQ_LAST write with some strobes clear keeps in its unstrobed bytes the value of the
  handshake cycle, so the sequence number of a message anchored from one cycle before to one
  cycle after the handshake is lost, and a later message that repeats it can pass. This is the
  specified behaviour (Control timing); it matters only to software that writes SEQ_LAST in
  part while orders flow.
- The bounds that the interface specification gives for table command busy (8 cycles), ring
  space, counter reads and the XSTATUS and XLOST updates were derived from the RTL and
  measured by a run outside the repository; no test in the lists checks them.

### Order-entry engine

- The engine is not in `make coverage`, has no SymbiYosys proof, and is not laid out by
  `make pnr`; it is synthesized at full size only. Session control has its unit testbench in
  `dv/oe/unit/ctl/`; the walker, reclaimer, host FIFOs and framer were exercised alone only by
  benches kept outside the repository.
- The protocol models of `formal/murphi/` cover the first step's protocol (messages, verdicts,
  the transmit pipeline). Retransmission, close and the host path were not model-checked
  before their RTL was written; they are checked by the tests only.
- Timing: the full engine meets 2,083 ps, and also 1,500 ps, at the slow corner by the
  synthesis estimate; session control synthesized alone has its latest path in stage 2
  (`p2_snd_nxt` to the write register). The fast corner and hold are not timed.
- Behaviour the specification states: a descriptor word that fails parity keeps its buffer
  words taken until the engine is reset; the delivery-command RAM of the receive path has no
  parity; a host FIFO length word that fails parity drops its frame and every whole frame
  behind it uncounted. A bare FIN whose ACK equals `snd_una` counts as a duplicate ACK, which
  RFC 5681 does not count. There is no congestion window (the in-flight cap bounds a session).
  A SYN-ACK that arrives before the SYN has been sent opens the session when `snd_nxt` still
  holds `ISS + 1` from before the open (the same ISS reused after an incarnation that sent
  only its SYN, or ISS 0xFFFFFFFF right after reset), and the SYN is then not sent; no test
  places that case.
- Weaknesses found by reasoning and not shown by a test: after a descriptor parity error the
  reclaimer corrects its word head only once the session holds no descriptor, so a reopen that
  sends and retransmits before then could resend from the wrong words; a double-bit error in a
  host FIFO length word that still points inside the held words is not detected, and when a
  length word and a data word fail in the same cycle on the transmit side only the length word
  is recorded; an RTT measurement longer than 131,071 ticks would wrap its tick stamp; with
  many sessions falling due on one tick under full segment and commit traffic, an expiry can
  be taken a few cycles later than the 2^SESS_AW + 5 cycles measured alone (a session flagged
  while another session's offer waits may wait up to 8 cycles more), and no run shows that it
  stays within the specification's 2^SESS_AW + 8; if the peer acknowledges a segment in the
  cycle its retransmission is launched, its space returns up to one frame time after the bound
  of Intake checks. A withdrawn message or retransmission frame whose words failed parity
  before the withdrawal leaves its record in PARITY and STATUS, while the message resolves
  CLOSED with no PARITY outcome, event or session reset. `parity` with `+case=host_tx_len`
  flips single-bit errors in transmit-side host FIFO length words under load and judges every
  host frame's count at the ports, but no run takes an `s_host` frame in the cycles around the
  drop, and no receive-side length word is flipped. The walker's yield and due wait see a
  session's CLOSED one cycle late, which can add one cycle to a hold. The framer's copy of the
  sessions' CLOSED state in a go's own cycle matters only to a session closed and reopened
  within two cycles, which no run produced. In the walker, a kept fast retransmission's debt
  is abandoned with the walk when stage C fails parity; a take in the cycle a kept request
  comes does not end the debt, so one segment more than the least may be resent; with a FIN in
  flight the walk's limit is one past the last data byte, so the walk takes one more, empty
  turn after its last data segment, and a due empty turn can hold the other classes for its 8
  cycles; and a walk that owes the debt and finds nothing live on its pass from the head goes
  back to the head once more before it ends, which costs cycles and resends nothing.
- Launch order as specified, which can hold frames back for long: a head short of its payload
  with only a few beats left lets no other frame go while the strategy engine stalls (the
  wire-time guard), so an ACK or RST owed meanwhile waits, and an open cannot complete its
  handshake until the message is whole; a run of messages resolved without a frame holds every
  frame back until it ends; a due frame that the wire-time guard keeps back holds every other
  frame until it can go, so a stalled head with a due frame waiting holds the wire; a due
  retransmission turn holds other frames up to 8 cycles while its first segment is read, even
  when that segment needs no resending; a speculative message free to leave goes ahead of a
  due frame, so a waiting frame too long to end before the next speculative launch waits as
  long as such launches keep coming. The wire is timed by `MAC_RATE` rounded up per frame: a
  MAC that takes frames sooner than that (fractional byte credit, or a rate above `MAC_RATE`)
  lets the count run ahead of the wire and leaves the wire idle, and a 12-bit count can wrap
  if the MAC breaks the limit for long.
- The speculative-launch target is measured at `SPEC_DELAY` 24, 40 and 100. Below a
  `SPEC_DELAY` of about 15 a pure ACK handed to the framer one to three cycles before a
  message's first beat can still delay that message's launch. A MAC that holds
  `m_mac_tready` low longer than `MAC_RATE` pacing can leave a speculative frame waiting in the
  framer's second slot, where a drop verdict that arrives meanwhile no longer stops it; the
  frame is still aborted at its last beat, so no wrong message reaches the venue.
- The receive parser reads the MSS option of a SYN-ACK one option per cycle after at most
  three NOPs; an MSS it has not reached by the frame's fate cycle counts as absent (peer MSS
  536). After a reset that cuts a received frame, the parser takes the frame's remaining beats
  as a new frame, which its checks then drop or hand to the host path.
- Verification limits: the reference model keeps RTO as a range, so an RTO wrong by less than
  the range is not found, and it accepts either Karn reading next to a retransmission and
  either SPACE outcome where room or an ACK is in doubt; a missing fast retransmission is
  found only on a quiet wire; STATUS and PARITY reads are not predicted by the model (the
  parity tests check them), and event order across sessions is not checked; the model holds
  the engine to the latest cycle at which receive-buffer room is freed but not to the
  earliest; it does not check the order of control frames or ACK-delay timing. Findings P4 and
  P8 of the protocol models (an ACK beyond `snd_nxt` arriving as a frame commits, and a
  replayed older ACK) have no directed test. An ACK owed at once is held to the
  specification's 12 cycles only on an idle wire (`ack_at_once`, `close_ours`), which the
  design meets with no margin; `rst_rfc5961` and `ack_owed_on_wire` accept 64 cycles beside
  other traffic; the RST after an abort or a parity reset is required within the tests' own
  2,000 or 4,000 cycles. The starvation bounds are asserted per control request, per
  retransmission session and per host frame in the scheduler, walker and host FIFO checkers,
  whose counts restate the rule they check; at the ports `starve_classes` allows a ninth
  frame, and `starve_joiners` and `starve_no_hold` take each wait's start as the window the
  specification gives, so a frame that leaves one frame early inside that window is not found.
  A waiting retransmission also counts the frames handed over while a due walk reads past
  segments that need no resending or after a due turn's hold has run out. The ports show
  neither, so no test counts them and only the walker checker does (`a_due_offer`,
  `a_starve_bound`). A probe kept outside the repository found only the impaired
  `stress_random` runs reaching the case, and by reasoning `a_starve_bound` catches nothing
  that `a_due_offer`, `a_due_shown` and the scheduler checker's `a_rtx_due_first` miss
  together. The rule that a segment acknowledged 9 or more cycles before its resend's
  hand-over is not resent is checked at the ports only where `rtx_ack_race` pins the
  hand-over, and elsewhere by the walker checker against `snd_una` as session control shows
  it. The model judges an ACK against `snd_nxt` when it arrives rather than when it takes
  effect, so `ack_once` stops its ACK at the frame's end 8 cycles before `T`; it reads any ACK
  that advances `snd_una` as cancelling a fast retransmission not yet handed over, where the
  specification cancels it only once every segment below the third duplicate ACK's `snd_nxt`
  is acknowledged, so a missing resend after a partial ACK is not reported; and after an
  expiry that came just before an ACK it allows the RTO both with and without the doubling.
  The timer checker bounds the wait of each expiry offer; an offer withdrawn and replaced by
  another is bounded only by the tests' port checks. The reopen tests keep the earlier
  incarnation's venue silent, and the model checks an old frame only against the state at its
  launch. Partial byte strobes on the register port are not tested. No run flips a parity bit
  in the walker's copy of the descriptor RAM alone. Where a dropped segment and its
  retransmission could both explain an `m_rx` packet the testbench credits the dropped copy.
  The writer of the C model also wrote the Python engine it is checked against, so only the
  codec's reference is independent. A kept fast retransmission's resend owed at the walk's end
  (the walk going on from the reclaimer's head) and an expiry that joins a fast walk in the
  cycle of its decision are placed only by a unit bench of the walker kept outside the
  repository; in the engine's runs the walker checker's `a_kept_not_lost`, `a_wrap_owed` and
  `a_offer_below_limit` watch for them, and no count shows whether a run reaches either. The
  model takes a message resolved without a frame whose record still waits as possibly free, so
  an intake that should have been refused for its space is reported only when the sent
  segments alone overflow the buffer, and it keeps the record of an expiry that may have come
  before an ACK through later ACKs until `m_mac` is idle, so under continuous traffic a resend
  with the timer stopped can pass as that expiry's walk.
- The protocol models are cut down to finish in minutes: one session, the pipeline model with
  a launch queue and a verdict FIFO of one entry, and no progress (deadlock) check in the
  pipeline model, whose check did not finish; `formal/murphi/README.rst` lists what each
  leaves out.
- Mutant m74 of the engine is waived: its stuck value lands only in a half word of the
  receive-side host FIFO that is never offered (reason in `dv/mutants/README.rst`).
- The AXI4-Lite assertions of the engine's register checker repeat those of the gate's, the
  engine's testbench top repeats the gate's port scaffolding, and the two host FIFOs repeat
  each other's read queue and their checkers' frame bookkeeping; they were left as two copies.
