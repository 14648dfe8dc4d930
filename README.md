# Soissons-PTR

Soissons-PTR is an inline pre-trade risk gate for cash bond orders. Every 64-byte order on a
64-bit AXI4-Stream is priced at full notional (principal plus accrued interest under five
day-count conventions), checked against instrument, account and issuer tables and limits, and
passed or rejected at one fixed latency of 48 cycles. This repository holds the Gate build in
Verilog-2005, its SystemVerilog testbenches and C reference model, and the build scripts.

```
 s_ord 64b ─► sptr_rx ── descriptor queue, hold ring ───────────────────► sptr_tx ─► m_pass 64b
                │  └─ lookup ─► sptr_tbl ─ entries ─┐                        ▲    └─► m_rej 256b
                └─ job ─────────────────────────────┴► sptr_date ─► sptr_accr ─► sptr_expo ◄─► sptr_chk
 s_axil ──────► sptr_csr ── commits, read-back, exposure access, kill, business date, counters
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
  exposure per account side and per issuer; a token bucket per account.
- 32-bit AXI4-Lite registers with a C header (`sw/sptr_regs.h`).

The specification is in `doc/interface.rst`, the stage map and unit interfaces in
`doc/microarchitecture.rst`, the accrual datapath in `doc/accrual.rst`, the review of the
plan in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, `sptr_gate.f` lists the Gate build |
| `rtl/include/` | localparam include files: formats, reason codes, stage map, register map |
| `dv/model/` | C reference model and its self-checks |
| `dv/tb/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches of `sptr_date`, `sptr_accr` and `sptr_expo` |
| `dv/checkers/` | bound SystemVerilog checkers, one per unit |
| `dv/coverage/` | the cover module of the test plan and the coverage exclusions |
| `dv/mutants/` | the table of deliberate test bugs and the fate of each |
| `formal/` | proofs at small sizes (see `formal/README.rst`) |
| `sw/` | the C register header |
| `scripts/` | test, coverage and mutant runners, the mutant draw and the ROM generator |
| `syn/` | constraints and models of the RAM macros |
| `tools/` | commands and versions of the team's tools (see `tools/README.rst`) |

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs these targets, each of which can also be run alone:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on the Gate build, waivers in the Makefile and at the lines they cover, each with its reason |
| `make elab` | the elaboration check: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the ROM against its generator, the C register header against the register map, the model's self-checks against zlib and the Python calendar, every run of `dv/tb/tests.list` and the unit lists in parallel from a random start state with assertions on, and a few top-level runs from unknown values (`dv/tb/tests_x.list`) |
| `make coverage` | the same runs under Verilator with line and branch coverage and the test plan's cover points |
| `make formal` | the SymbiYosys proofs of `formal/` |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |

`make synth` synthesizes the full-size Gate build and `make synth-expo-sel` the exposure
select stage alone, both at the slow corner with `syn/sptr.sdc`. The team's tools and their
versions are listed in `tools/README.rst`. `.ci/run` installs what the build takes from the
distribution and expects the simulator, synthesis, Verilator, slang and SymbiYosys on the path.

`make pnr` runs outside CI. For every build in `PNR_BUILDS` (now `sptr_gate`) it synthesizes
at the top parameters of `syn/pnr/<build>/config.mk`, places and routes in the stock
OpenROAD-flow-scripts for ASAP7 with `syn/pnr/<build>.sdc`, timed at the slow (WC) and fast
(BC) corners, proves the routed netlist equal to the RTL at the same parameters, and runs the
synthesized netlist through the top-level test `smoke` and a reset from unknown values
(`dv/gate/sptr_gate_xcheck.sv`, which fails unless every `tvalid`, `tready` and register-port
ready and valid is known in and after reset). `scripts/pnr_report.py` prints the figures and
fails on a miss, a missing report or a line it cannot read.

The Gate build is laid out with every table at 64 entries (`INSTR_AW`, `ACCT_AW` and
`ISSUER_AW` all 6). At full size the tables take 84 RAM macros whose area is many times that of
the logic. 64 entries is the smallest size at which every table is still built from RAM
macros (the 65-bit words then need 4,160 bits, just over the 4,096 bits below which the RAM
wrapper builds flops), so the tables take 33 macros. The logic does not shrink with the
tables, and the layout still holds about 98,000 cells. The full size is synthesized and timed
by `make synth` only.

## Results

Measured on the RTL of this commit unless a row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| latency of every message, gap-free input, ports ready | 48 cycles, spread 0 | 48 cycles for all 15,000 records, spread 0 | `make test` (test `latency`) |
| `s_ord_tready` at line rate | never falls | never fell over 10,000 gap-free messages (30 % malformed) with 300 table commits, then 5,000 runts and orders | `make test` (test `latency`) |
| reference model self-checks | no mismatch | 844,037 checks, 0 mismatches | `make test` |
| line and branch coverage of the RTL | 90 % | lines 1,572 of 1,572, branches 699 of 699, with 4 exclusions | `make coverage` |
| formal proofs | all pass | 11 runs pass, 2 of them bounded (depths 55 and 60) | `make formal` |
| mutants | every one killed or resolved | 27 killed by their tests, 2 killed by new tests, 1 proved equivalent | `make mutants` |
| clock, full Gate build at full size, slow corner | 480 MHz (2,083 ps) | met with 25 ps to spare; 89,555 cells, 25,399 of them registers, plus RAM macros | `make synth` |
| margin of the same build | none set | met at 1,700 ps (588 MHz) before the write buffer was added, not run since; the 25 ps above is what remains after the synthesis tool trades slack for area | `CLOCK_PERIOD_PS=1700 make synth` |
| clock, exposure select stage alone, with the forward and write-buffer mux | 480 MHz | met with 3 ps to spare | `make synth-expo-sel` |
| Gate layout at 64-entry tables, worst setup slack | none negative at 2,083 ps, slow and fast corner | WC +200.7 ps, BC +1,101.9 ps | `make pnr` |
| same, worst hold slack | none negative | WC +33.4 ps, BC +6.9 ps | `make pnr` |
| same, routing | every net routed, no router DRC violation | 0 unrouted nets, 0 violations | `make pnr` |
| same, size | none set | 97,567 cells of 14,358.8 µm², 33 RAM macros of 3,107.3 µm², die 37,772.7 µm² | `make pnr` |
| routed netlist against the RTL | proved equal | equivalent, with registers compared free, no check of pulses on clocks and clears, and an x of the RTL matching any value | `make pnr` |
| synthesized netlist, test `smoke` and reset from unknown values | pass, every control output known | both pass | `make pnr` |
| Gate-X report rate | one report every 4 cycles | not built | none |

## Known issues

- Gate-X (execution reports, the open-order table, handle stamping) is not built. Its settled
  rules are in the specification and its review cases (R1, R6, S1, S4) are planned in the test
  plan only.
- The layout is of 64-entry tables. The full-size build is synthesized and timed, not laid
  out. The layout's hold uncertainty is 20 ps against 50 ps for setup (reason in the layout
  SDC); with 50 ps the fast corner missed hold by 14.1 ps.
- The equivalence check of the routed netlist does not look for glitches on clocks and
  clears, because the reset synchronizer's last register has no one-to-one partner when
  registers are compared free. It also lets two x constants of the reference (the defaults of
  `aw_full` and `ar_pending` in sptr_csr, never selected) match any value.
- The gate-level runs cover the test `smoke` and the reset; every other test runs on the RTL
  only.
- Several stages hold more than the stage rule's one 32-bit add: the limit − notional
  subtracts and the 64-bit notional compare at j30, the 48-bit collar compare, the 48-bit tick
  increment and the CRC compare feeding the job enables in rx. Synthesis meets the
  clock with them, but they are the first places to look when layout misses it.
- `rx_job_announce` is a combinational output; it has no load in the Gate build.
- The formal proofs of end-to-end order and offer at the due cycle are bounded (55 and 60
  cycles); `sptr_date`, `sptr_accr` and `sptr_chk` have no proof, and reset in mid-traffic is
  simulated, not proved.
- Not tested: counter wrap, TICK_HI above 2^32 ticks, unaligned register addresses, parity
  injection under traffic, and a write of zero over a pending bucket injection (the model has
  no call to withdraw one).
- When two tables fail parity in one cycle, PARITY records the lowest table ID and the other
  event is not kept, as specified.
- The register port has one outstanding write, so a command stalled behind a busy table holds
  every register write until that table's command is written, which after reset lasts until
  the sweep ends. Reads are not held.
- The equivalence proof of mutant m12 (`dv/mutants/m12.eqy`) takes about five minutes and is
  not part of `make mutants`, which reads its recorded fate.
