# Soissons-PTR

Soissons-PTR is an inline pre-trade risk gate for cash bond orders. Every 64-byte order on a
64-bit AXI4-Stream is priced at full notional (principal plus accrued interest under five
day-count conventions), checked against instrument, account and issuer tables and limits, and
passed or rejected at one fixed latency of 48 cycles. The Gate-X build adds an input stream of
execution reports, stamps a handle into every passed order and keeps an open-order table, so
that fills and cancels release reserved notional and book filled notional per account. This
repository holds both builds in Verilog-2005, their SystemVerilog testbenches and C reference
model, and the build scripts.

This is release 1.0. Both builds have every feature of the requirements. Every target below
has its measured figure and the make target that measured it, and every one is met except the
Gate-X exposure cover task, which has not finished. The known issues at the end hold limits of
verification and stated behaviour under parity errors, and no failing test.

```
 s_ord 64b ─► sptr_rx ── descriptor queue, hold ring ───────────────────► sptr_tx ─► m_pass 64b
                │  └─ lookup ─► sptr_tbl ─ entries ─┐                        ▲    └─► m_rej 256b
                └─ job ─────────────────────────────┴► sptr_date ─► sptr_accr ─► sptr_expo ◄─► sptr_chk
 s_axil ──────► sptr_csr ── commits, read-back, exposure access, kill, business date, counters
 s_exe 64b ───► sptr_xrx ─► sptr_oot ─► sptr_scheduler ─► report jobs A and B in the same pipeline (Gate-X)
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

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, `sptr_gate.f` lists the Gate build and `sptr_gate_x.f` the Gate-X build |
| `rtl/include/` | localparam include files: formats, reason codes, stage map, register map |
| `dv/model/` | C reference model and its self-checks |
| `dv/tb/` | top-level testbench of both builds and their tests |
| `dv/unit/` | unit testbenches of `sptr_date`, `sptr_accr`, `sptr_expo` and the report front end (`sptr_xrx`, `sptr_oot`) |
| `dv/gate/` | netlist shells and the reset-from-unknown check of the gate-level runs |
| `dv/checkers/` | bound SystemVerilog checkers, one per unit |
| `dv/coverage/` | the cover module of the test plan and the coverage exclusions |
| `dv/mutants/` | the table of deliberate test bugs and the fate of each |
| `formal/` | proofs at small sizes (see `formal/README.rst`) |
| `sw/` | the C register header |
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
| `make lint` | Verilator `-Wall` and slang `-Weverything` on both builds, waivers in the Makefile and at the lines they cover, each with its reason |
| `make elab` | the elaboration check of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the ROM against its generator, the C register header against the register map and the field constants of both builds, the model's self-checks against zlib and the Python calendar, every run of `dv/tb/tests.list` (Gate), `dv/tb/tests_gatex.list` (Gate-X) and the four unit lists in parallel from a random start state with assertions on, and a few top-level runs from unknown values (`dv/tb/tests_x.list`); each runner ends with a line such as `test: 120 passed, 0 failed, 0 known failures` |
| `make coverage` | the same runs under Verilator with line and branch coverage and the test plan's cover points |
| `make formal` | the SymbiYosys proofs of `formal/`; two slow cover tasks run outside CI with `make formal-slow` |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |

`make synth` synthesizes both builds at full size, `make synth-expo-sel` the exposure select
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

| figure | target | measured | make target |
|---|---|---|---|
| latency of every message, gap-free input, ports ready | 48 cycles, spread 0 | 48 cycles for all 15,000 records, spread 0 | `make test` (test `latency`) |
| `s_ord_tready` at line rate | never falls | never fell over 10,000 gap-free messages (30 % malformed) with 300 table commits, then 5,000 runts and orders | `make test` (test `latency`) |
| Gate-X report rate beside line-rate orders | one report every 4 cycles, neither stream stalled | 10,791 reports and 5,400 orders in 43,158 cycles (first beats 4.00 and 7.99 cycles apart), then 1,791 mostly one-beat reports; `s_ord_tready` and `s_exe_tready` never low, every order latency 48 | `make test` (test `x_rate`) |
| top-level and unit runs | all pass | 109 runs pass (49 Gate, 32 Gate-X, 28 in the four unit testbenches), and 7 Gate runs from unknown values | `make test` |
| reference model self-checks | no mismatch | 1,230,790 checks, 0 mismatches | `make test` |
| line and branch coverage of the RTL of both builds | 90 % | lines 2,381 of 2,381, branches 1,164 of 1,164, with 5 exclusions; 118 cover points of the test plan, every one hit | `make coverage` |
| formal proofs | all pass | 15 runs pass, 2 of them bounded (depths 55 and 60), the others complete | `make formal` |
| slow formal covers | reached | `sptr_oot.cover` passed with every cover reached (about 28 minutes on a loaded machine); `sptr_expo.xcover` has not finished | `make formal-slow` |
| mutants | every one killed or resolved | 45 rows: 36 killed by their tests, 5 killed by other tests, 4 proved equivalent (m31 and m32 in the Gate build only), none waived | `make mutants` |
| clock, Gate build at full size | 480 MHz (2,083 ps) | met with 24 ps to spare; 88,133 cells, 25,416 of them registers, plus RAM macros | `make synth` |
| clock, Gate-X build at full size | 480 MHz (2,083 ps) | met with 12 ps to spare; 113,277 cells, 32,434 of them registers, plus RAM macros | `make synth` |
| clock, exposure select stage alone (forward, write-buffer and report release mux) | 480 MHz | met with 11 ps to spare, 4,376 cells | `make synth-expo-sel` |
| clock, Gate-X reservation select alone | 480 MHz | met with 6 ps to spare, 1,459 cells | `make synth-expo-rsv` |
| layout, worst setup slack, WC and BC | none negative at 2,083 ps | Gate +180.4 and +1,050.9 ps; Gate-X +194.2 and +1,076.9 ps | `make pnr` |
| layout, worst hold slack, WC and BC | none negative | Gate +34.1 and +7.0 ps; Gate-X +37.7 and +7.4 ps | `make pnr` |
| layout, routing | every net routed, no router DRC violation | both builds 0 unrouted nets and 0 violations | `make pnr` |
| layout, size | none set | Gate 98,481 cells of 14,509.8 µm² and 33 RAM macros, die 38,196.0 µm²; Gate-X 128,822 cells of 18,879.7 µm² and 52 RAM macros, die 59,952.0 µm² | `make pnr` |
| routed netlists against the RTL | proved equal | both equivalent, with registers compared free, no check of pulses on clocks and clears, and an x of the RTL matching any value | `make pnr` |
| synthesized netlists, top-level test and reset from unknown values | pass, every control output known | Gate `smoke` and Gate-X `x_smoke` pass, both reset checks pass | `make pnr` |

The layout rows were measured on the RTL before the last fixes of `sptr_chk`, `sptr_core` and
`sptr_oot_free` (an empty free list showing a corrupt head), at the table sizes given above.

## Known issues

None of these is a failing test. Each is a limit of what was run or proved, or a behaviour
the specification states.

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
  (55 and 60 cycles); `sptr_date`, `sptr_accr`, `sptr_chk` and `sptr_scheduler` have no proof;
  the scheduler's wait bounds rest on a search of its booking rule kept outside the
  repository and on the checker's assertions in simulation; the Gate-X exposure proofs cut the
  signals each property does not depend on; the open-order proof allows a commit to open only
  a handle no report has named since its order took it, so a repair commit after an
  entry-parity drop is not proved; `sptr_oot.cover` runs outside CI (`make formal-slow`) and
  `sptr_expo.xcover` has not finished, so the Gate-X report covers are shown reachable by
  simulation only.
- The scheduler's branch for an access that has waited 8 cycles is not reached by legal
  traffic and no test takes it.
- Mutants m31 and m32 are proved equivalent in the Gate build only. In Gate-X the miter, which
  leaves the scheduler's access booking free of the held request, finds a trace in which a
  booking without a request turns a read into a write, so they are not proved there. The
  proofs of m12, m31, m32 and m36 are not part of `make mutants`, which reads the recorded
  fates.
- Gate-X tests that are narrower than the specification: open-order entry parity is injected
  by the unit testbench of the report front end, not at the top level; `x_no_handle` runs
  outside the window in which either outcome is allowed (`x_handle_window` sweeps it);
  `x_starve` and `x_oot_starve` use keys that no traffic changes; `x_rsv_access` and
  `x_report_race` sweep one side of their windows; the random venue traffic keeps limits far
  above the orders, so no limit decision depends on a release.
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
- The testbench instantiates both tops under its `GATE_X` generate; the simulator accepts the
  top that is missing from the unused branch, but a simulator that resolves both branches
  needs the other top too.
- `rtl/sptr_oot.v` has 709 lines with its declarations, above the 600 lines of logic at which a
  module is split.
