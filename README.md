# Ortona-PTR

Ortona-PTR is an inline pre-trade risk gate for one 25 Gb/s order-entry path. It sits between the
strategy engines and the order-entry TCP engine, frames orders from 64 sessions, extracts their
fields through software-loaded templates, checks them against SRAM tables and the open-order book,
and releases or rejects every message at a fixed added latency of 32 cycles at 390.625 MHz
(81.92 ns). A rejected message is dropped and answered with a reject notice. Execution reports from
the exchange keep the book, the account exposure and the positions up to date.

```
                  +-----------+   beats   +-------------------+            +--------+
 order ingress -->|  framer   |---------->| hold line (32 cy) |----------->| egress |--> egress
 (64 sessions)    +-----------+           +-------------------+            +--------+
                        |                                                   ^  |
                        v                                                   |  +--> credit
                  +-----------+   +--------+   +--------+   +---------+     |
                  | extractor |-->| lookup |-->| checks |-->| verdict |-----+----> notices
                  +-----------+   +--------+   +--------+   +---------+     +----> audit
                        |             ^            ^             ^
 reference prices ------|-------------+          kill            |
                        v                                        |
                  +------------------------------------------+   |
                  | state core: sequencer, book, exposure,   |---+
                  | positions, scope lists (commit window)   |
                  +------------------------------------------+
                        ^
 report ingress --> framer --> report extractor
                        
 AXI4-Lite -------> control (registers, templates, banks, tables, parity, counters, kills)
```

## Features

Built and tested:

- Order ingress framing with per-message credit, the six-cycle message spacing, TKEEP, TUSER,
  gap and 192-byte checks, and a 32-cycle hold line.
- Template extraction of orders and reports (16 templates per direction, two banks, four
  layouts), field extraction by offset, width and endianness, and price scaling to signed 64-bit
  ticks through one pipelined saturating 64 x 32 multiplier.
- Instrument config, account config and reference prices in one-port SRAM behind a pipelined RAM
  wrapper (registered, replicated inputs per group of macro rows and a registered read), with the
  reference-price stream written in free cycles.
- Stateless order checks: session, account and instrument enables, field validity, restricted
  list, maximum quantity, maximum notional, price collar in basis points and short-sell locate.
- The state core, at the default sizes: a commit sequencer that serializes orders, reports and
  host state writes in a two-cycle commit window with forwarding; the open-order book (65,536
  slots, a two-choice index of 2 x 8,192 buckets of eight ways, a free list, pending replaces and
  ended orders); report application for every report kind; account exposure per side with the
  `EXPOSURE` check; the hashed position table with `POSITION_FULL` and `SHORT_SELL`; the
  per-session and per-account lists of live orders; and the book checks (`DUPLICATE`,
  `UNKNOWN_ORDER`, `REPLACE_PENDING`, `REPLACE_MISMATCH`, `BOOK_FULL`).
- Kill bits per session, per account and global through `KILL_CONTROL` with the four-cycle rule,
  `KILLED`, and kills raised by reports that meet a bad state entry.
- GCRA rate buckets per session (flops) and per account (SRAM) on the time input, the
  order-to-fill ratio window with fill credits, `SESSION_THROTTLE`, `ACCOUNT_THROTTLE` and `RATIO`,
  all in the commit window with forwarding, and the throttle tables 10 and 11, which the host reads
  and writes.
- Mass cancel: a request queue of 32 places that releases every pass request and kill set in write
  order by the drain rule, never later than 31 cycles after it is due, and an overflow set,
  released with its newest request, for the requests that find the queue full; one pending-pass
  bit per scope, with a second pass only for a request released after the scope's pass was taken;
  a walker that follows the session and account lists of live orders at one next-link read per
  visit, with the next session head prefetched, and counts a kill only once the write that set it
  is released, so a cancel never leaves ahead of its order; parity checks on every order-store
  entry and cancelled-slot mark the walker reads; a scan of the order store after a list parity
  error; a cancel builder that fills each layout's cancel image from its cancel template; cancel
  insertion at the egress with cancel k of a pass due at the pass start + 8k; audit records of
  generated cancels, `CANCELS_GENERATED`, the pass bits of `KILL_STATUS` and
  `IRQ_STATUS.PASS_DONE`. While cancels flow, the ingress leaves room for their audit records, so
  a pass keeps its rate at full load.
- Verdict merge of the stateless and state checks with a fixed reason priority and one selection
  of the logged parity event shared with the sequencer, release or drop at the hold-line output,
  an egress FIFO bypassed when empty, reject notices and audit records.
- AXI4-Lite registers, indirect table access to every table including the state tables, shadow
  banks with atomic commit and a shadow hold that covers reports started before the commit for as
  long as they run, parity on every table with injection, logging and fail-closed rejects,
  per-reason and report counters, and the reset init sweep.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file list `ptg_gate.f`, bound checkers in `chk/` (list `ptg_chk.f`), interfaces in `if/`, lint waivers in `lint/` |
| `dv/` | reference model in `model/`, top-level testbench in `tb/`, unit testbenches in `unit/`, SRAM macro models in `models/`, test, build and time lists in `tests/`, test inputs in `tests/cases/`, cover modules and coverage exclusions in `cover/`, formal harnesses in `formal/`, mutant table and equivalence proofs in `mutants/` |
| `doc/` | interface specification (`interface.rst`) with its generated hash rows (`hash_rows.inc`), state-core design (`state_core.rst`), design review (`design_review.rst`), test plan (`test_plan.rst`) and formal proofs (`formal.rst`) |
| `syn/` | ASAP7 flow configuration with its table of layout units, clock and port constraints, timing script, layout report script, hold-repair script, elaboration script |
| `sw/` | C register header |
| `scripts/` | test runner, coverage report, formal proof runner, mutation flow, per-unit area table, layout report check, netlist conversion of `make netlist-sim`, BOOK_FULL probability estimate, hash table generator, register header check |
| `.ci/` | CI entry script `run` |

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with ABC,
Yices and Bitwuzla, eqy, Python 3, ccache, the OpenROAD flow scripts for synthesis, timing and
layout, and Icarus Verilog for the netlist reset check. The test command is:

```
make ci
```

It runs four phases side by side under one jobserver of `JOBS` jobs (all cores by default), so the
jobs that one phase leaves idle go to the others:

| Phase | Content |
| --- | --- |
| static | `make lint` (Verilator `-Wall` and slang on the default build, the build with every optional feature left out and the synthesis view with the SRAM macro models, and Verible on every RTL and checker source), `make elab` (Yosys reads the whole design and fails on latches, combinational loops, undriven or multiply driven nets) and `make formal` (the SymbiYosys proofs of the hold line, FIFO, free list, sequencer and egress, one line per proof) |
| test | `make test`: the check of `sw/ptg_regs.h` against the register map and reason codes of the interface specification, then the unit and top-level tests of `dv/tests/list.txt` |
| mutants | `make mutants`: every must-kill and waived row of the mutant table, each applied to a copy and run against its test, then `make mutants-equiv` on the rows marked equivalent |
| coverage | `make coverage-report` on the data of the test phase, after it |

Every phase runs even when another fails, the wall and CPU time of each phase and the five longest
builds and runs of the test phase are printed, and the last line is the test summary `N passed, N
failed`. `BUILD_DIR` sets the folder for all build output (`build/` by default), and `make test-one
T=<test>` builds and runs one test of the list. `.ci/run` installs the Debian packages it needs,
checks that the EDA tools are on the path and runs `make ci`.

Every Verilator build compiles through ccache, whose cache is placed in the build folder, so a
clean run starts empty and writes nothing outside it. Every testbench is built with Verilator line,
branch and user coverage, and one build serves the tests and the coverage report. The unmutated
baseline of the mutation run is built the same way from its own copy of the sources and shares the
cache, so a mutant recompiles only the C++ files that its fault changes.
The test runner starts the builds and runs with the longest first. When the build folder holds no
times of its own, the CPU seconds in `dv/tests/times.txt` serve as weights, and
`scripts/run_tests.py --save-times` writes the times of `build/` into that table (`--build-dir`
names the `sim` folder of another build folder). Rows that the build folder has no time for are
kept, so a folder that ran only `make test-one` updates only the rows of its tests. The table sets
only the order of the work, in the test runner and in the mutation run, and no time-out depends
on it.

A run is stopped after `TEST_TIMEOUT` seconds of wall clock (600) and a build after
`BUILD_TIMEOUT` seconds (3600, about four times the CPU time of `gate_default`, the longest build,
in the CI run below). Either is killed with its whole process group and counts as failed, as does a
build or run ended by a signal, and every test of a failed build fails with the build's reason.

`make coverage` runs the tests and then `make coverage-report`, which reports line and branch
coverage per RTL unit and for the block and checks the cover points of the test plan. It fails
under 90% of lines or of branches for the block, when a cover point is never hit, or when an entry
of `dv/cover/exclusions.txt` matches no line of its file or more than one. `make mutants-equiv`
runs the equivalence proofs of the mutant rows marked equivalent, with eqy or, for a row that has
a SymbiYosys configuration (m021), with sby. `make mutants` runs them after the mutants, so they
are part of CI.

`make book-full` runs the BOOK_FULL measurement alone, and `make book-full-rate` estimates the
BOOK_FULL probability of the specification from the index's insertion rule in Python, outside CI.
The flow targets need `FLOW_HOME` set to the `flow` folder of the OpenROAD flow scripts. `make
synth` runs the ASAP7 flow through synthesis of the whole block, `make sta` times its netlist at the
slow corner with ideal clocks, and `make synth-units` synthesizes the design with its hierarchy kept
and prints cells, flops and macros per top-level unit. `make synth-unit UNIT=<unit>` synthesizes one
unit of `syn/config.mk` alone at the sizes given there (reduced where the unit lists top
parameters), its interface ports turned into plain ports, and prints its cells and flops, `make
sta-unit UNIT=<unit>` times that netlist as `make sta` does, and `make pnr UNIT=<unit>` lays the
unit out (see Layout per unit). None of these is part of CI. The flow writes under `FLOW_DIR`
(`BUILD_DIR/flow` by default) and refuses to run inside the repository, so `FLOW_DIR` or `BUILD_DIR`
must name a folder elsewhere.

`make netlist-test` checks the synthesized netlist of the whole block at the table sizes of the
`gate_reduced` test build, outside CI. It runs the synthesis with `PTG_SIZE=reduced` when that
netlist is missing or older than the RTL or `syn/config.mk`, and then the two checks below, each
of which ends in a PASS or FAIL line. The target fails when either check fails or a tool or file is
missing.

| Target | Check |
| --- | --- |
| `make netlist-sim` | Every standard cell of the netlist is written as an assignment of its Liberty function, as Yosys reads it from the libraries, and every flop as an always block. The output of a cell that only one other cell reads is written into that cell's expression, up to 48 nodes. The fakeram macros stay instances. Yosys first proves every cell type of the netlist, alone and in a chain that becomes nested expressions, equal to its own model of the cells. The top-level testbench is built with Verilator against the result and the macro models in `dv/models/`, with the sizes of the test's own build, which must equal those of the netlist. Verilator runs without its DFG passes, and the model is split into small functions and compiled without optimization after Verilator has ended, because one file of the unsplit model needs 5 to 6 GB of gcc even without optimization. It runs `gate_random_1` (`NETLIST_TEST` selects another test of the list) with its normal checks against the reference model. |
| `make netlist-reset` | Icarus runs the netlist with the ASAP7 RVT cell models and the same macro models, with every flop X at the start and every input idle. `rst_n` is low for one clock edge, because the specification sets no minimum length. Every ready and valid output and `irq` must be low in reset and known in each of the 2,368 cycles after it, which cover the init sweep. |

The bound checkers and cover modules are left out of the netlist build, because the modules they
bind into are flattened away. For the same reason the tests that reach into the RTL hierarchy (the
parity flips of the mass-cancel tests and the free-list fault of `gate_free_list_parity`) cannot
run on the netlist. Both checks run without delays, so they cover the logic that synthesis
produced and its reset from X, not its timing. The macro models start with random contents rather
than X, and the Verilator run has no X at all.

## Measured results

| Result | Target | Figure | Measured by |
| --- | --- | --- | --- |
| Added latency of released beats, 48-byte orders back to back on all 64 sessions, reports at full rate from the exchange model, egress never stalled, default table sizes | exactly 32 cycles | 32 cycles for all 7,680 beats of 1,280 orders | `make test` (`gate_latency`) |
| Ingress backpressure under the same load | none | 0 boundary cycles with `tvalid` high and `tready` low | `make test` (`gate_latency`) |
| Reports lost under the same load | none | 0 of 1,296, every counter equal to the model | `make test` (`gate_latency`) |
| Return to exact latency after an egress stall of 1, 7 or 40 cycles under full load | every later message at 32 | first exact message 65 to 69 cycles after the stall ends, every later one exact | `make test` (`gate_latency_recovery`) |
| BOOK_FULL rejects among 65,536 new orders with random keys, default sizes | none set, the probability is stated in the specification | 0 of 65,536, every verdict equal to the model | `make book-full` (`gate_book_full`) |
| Probability of a BOOK_FULL reject while an empty book takes 65,536 random keys, default sizes, the index's insertion rule alone | none set, the figure is stated in the specification (Open-order book) | below 3.0 x 10^-5 per fill (95% bound), no reject in 100,000 fills, the fullest bucket seven keys in 2,624 of them and six in the rest, 1,300 s on one core | `make book-full-rate` |
| Cancel interval of a mass-cancel pass at default sizes, 48-byte orders back to back on the other sessions (all rejected with `KILLED`), reports at full rate | one cancel every 8 cycles | 8.000 cycles mean, 8 minimum and maximum, over 1,024 intervals of a session pass and 2,345 of a global pass, every cancel at exactly the first cancel + 8k | `make test` (`gate_cancel_rate`) |
| Cancel interval of a global pass over 64 sessions of one live order each, and of an account pass over one order in each of the 64 sessions, default sizes | one cancel every 8 cycles | 8.000 cycles over 63 intervals in both, every cancel at exactly the first cancel + 8k | `make test` (`gate_cancel_rate`) |
| Cancel interval of session and account passes beside released 48-byte orders | one cancel every 8 cycles | 7.998 and 8.000 cycles mean over 1,499 and 1,532 intervals, no cancel later than 2 cycles after the first cancel + 8k | `make test` (`gate_cancel_rate`) |
| Cancel interval of the walker alone, the builder taking cancel k at the first + 8k and the order store free two cycles in six: 64 sessions of one order, one order in each session under one account, session, account and global passes over a full book of 4,096 orders, a global pass that meets a bad session head and goes on as a scan, and a global scan after a list parity error | one cancel every 8 cycles | 8.00 cycles mean and 8 longest in every shape, no cancel later than the first + 8k | `make test` (`cancel_gen_shapes`) |
| Worst setup slack after synthesis, default sizes, slow ASAP7 corner, ideal clocks, no wire delay or placement | 0 or more at 2,560 ps | +448.1 ps, 0 of 200,690 endpoints failing, no pin over the slew or capacitance limit, 1,096,484 cells, 148,093 flops and 1,008 macros. The worst path is the checks unit's negation of the notional limit, register to register (35 levels, 2,103.5 ps). Paths from `rst_n` are not timed, and one endpoint is unconstrained (the D input of the control unit's `init_pending` flop, whose only input is the reset). Synthesis took 8,164 s and timing 142 s wall on one shared core | `make synth`, `make sta` |
| Top-level test on the reduced-size netlist, against the reference model | passes | `gate_random_1` passed: 2,650 messages, every verdict, notice, audit record and egress beat equal to the model, on a netlist of 933,981 cells and 85 macros of the current RTL. Synthesis 3,211 s, Verilator and the compile of its model 1,591 s wall (2,687 CPU s on two shared cores), run 262 s | `make netlist-sim` |
| Control outputs of the reduced-size netlist after a reset of one edge from X, idle inputs, ASAP7 RVT cell models | low in reset, known after it | all 12 low in reset and known in each of the 2,368 cycles after it, `s_order_tready` first high 2,052 cycles after reset, on the same netlist as `gate_random_1` above. Icarus build and run 869 s wall on one shared core | `make netlist-reset` |
| Line coverage of the RTL units, whole block | 90% | 100.0%, 911 of 911 points (11 lines and the branches of 1 line left out with reasons), merged over the 154 passing tests of the list | `make ci` (coverage phase, `make coverage-report`) |
| Branch coverage of the RTL units, whole block | 90% | 99.9%, 1,335 of 1,336 points, same run | `make ci` (coverage phase) |
| Cover points of the test plan hit | all | 84 of 84, same run | `make ci` (coverage phase) |
| Formal proofs at small sizes (hold line, FIFO and sequencer unbounded; free list and egress bounded, depths in Formal Proofs, Proofs) | every proof passes | 9 of 9 pass, the longest (sequencer, pdr) in 79 s on two cores | `make formal` (static phase of `make ci`) |
| Planted RTL faults caught | all must-kill rows | The table holds 58 rows, 31 in control logic: 55 must-kill and 3 proved equivalent (m021, m025, m042), none waived. 55 of 55 must-kill rows were killed and 3 of 3 equivalent rows proved in the mutation phase of the two-core clean-clone `.ci/run` of CI time | `make mutants` (mutation phase of `make ci`, which also runs `make mutants-equiv`) |

The model and the RTL agree on every verdict, notice, counter and egress departure cycle in the
random multi-session tests (`gate_random_1` to `gate_random_3`, three layouts, random egress
ready). In the state-core random tests (`gate_state_random_1` to `gate_state_random_4`) the
exchange model answers every released message with acks, partial and full fills, unsolicited
cancels, rejects and replace replies after random delays, and after each run the account exposure,
the position table, every order-store slot, the book index and the scope lists read back through
AXI4-Lite equal the model entry by entry. The same run at default sizes
(`gate_state_random_default` and `gate_state_random_default_2`) reads back every entry that the
run wrote and 256 others per table drawn at random. The throttle tests (`gate_throttle_*`,
`gate_ratio_*`) compare every verdict, notice, audit record and counter with the model and read
back every entry of tables 10 and 11 after each run. The mass-cancel tests (`gate_cancel_*`) have
the exchange model confirm every generated cancel and then read the state back, and they check
that per session the egress equals the ingress minus rejects plus generated cancels.
`gate_cancel_kill_stream` predicts every pass of kill writes 2 to 10 cycles apart across scopes
from the release and choice rules, and `gate_cancel_release_race` checks case T3 of the Design
Review at the egress.

### CI time

`.ci/run` on a clean clone with an empty HOME, pinned to two cores (`taskset -c 0,1 bash .ci/run`),
took 86.8 minutes (5,208 s wall) and passed: 9 of 9 proofs, 55 of 55 must-kill mutants killed, 3 of
3 equivalence proofs, 154 tests passed and 0 failed (the known-issue test `cancel_gen_scan_scope`
failing as listed), and the coverage report passed. The other six cores of the machine ran a
full-size synthesis, layouts and Icarus at the same time, and memory ran out three times for the
other jobs during the run. CI aims at ten minutes, and a run may take at most 120 minutes (see Known
issues). The best figure so far is 69.4 minutes, on a quieter machine with 12 tests fewer. CPU
seconds are user time.

| Phase | Wall (s) | CPU (s) |
| --- | ---: | ---: |
| static (lint, elab, formal) | 452 | 361 |
| mutants | 3,007 | 2,016 |
| test | 5,204 | 5,732 |
| coverage | 4 | 4 |
| all, side by side on two cores | 5,208 | 8,114 |

| Longest builds | CPU (s) | Longest runs | CPU (s) |
| --- | ---: | --- | ---: |
| `gate_default` | 1,056 | `gate_live_count_wrap` | 146 |
| `gate_reduced` | 939 | `gate_book_full` | 138 |
| `gate_minimal` | 774 | `gate_cancel_rate` | 97 |
| `control_off` | 283 | `gate_ratio_saturation` | 91 |
| `book_default` | 103 | `gate_cancel_requests` | 89 |

The builds of `control` and of most unit testbenches are shared with the mutation baseline
through ccache, so they cost little in the test phase.

### Area per unit

Cells (macros included), flops and macros per top-level unit instance at default sizes, from a
synthesis run that keeps the hierarchy (`make synth-units`, 5,145 s wall on one shared core), so
no logic is optimized across unit boundaries. The framers, egress, notice and audit logic outside
their FIFOs is flattened into the top level by the flow. The figures are those of the current
RTL, with the RAM wrapper's enable reset.

| Unit instance | Cells | Flops | Macros |
| --- | ---: | ---: | ---: |
| `u_control` | 246,708 | 32,978 | 0 |
| `u_book` | 198,810 | 26,564 | 576 |
| `u_kill` | 166,334 | 19,856 | 0 |
| `g_mass_cancel.u_cancel_builder` | 81,313 | 9,190 | 0 |
| `u_position` | 80,417 | 11,692 | 40 |
| `u_report_extractor` | 67,709 | 4,061 | 0 |
| `u_order_extractor` | 67,520 | 4,050 | 0 |
| `u_throttle` | 59,627 | 9,466 | 10 |
| `u_scope_lists` | 43,014 | 5,602 | 130 |
| `g_mass_cancel.u_cancel_gen` | 31,399 | 5,439 | 8 |
| `u_checks` | 29,011 | 2,664 | 0 |
| `u_egress.u_fifo` | 27,940 | 5,075 | 0 |
| `u_audit.g_audit.u_fifo` | 24,321 | 4,621 | 0 |
| `u_exposure` | 23,220 | 3,247 | 12 |
| `u_lookup` | 13,822 | 2,904 | 232 |
| `u_hold_line` | 13,049 | 2,671 | 0 |
| `u_notice.u_fifo` | 6,921 | 1,274 | 0 |
| `(top level, flattened units)` | 4,311 | 629 | 0 |
| `u_verdict` | 2,474 | 692 | 0 |
| whole block | 1,187,920 | 152,675 | 1,008 |

The kill unit synthesized alone at default sizes, with its interface ports as plain ports, before
and after it was split into the kill state and the pass requests and its pass choice stopped
copying the pending bits. The slack is that of the unit's netlist at the slow corner with ideal
clocks, no wire delay, and the block's port budgets on every unit port.

| Kill unit alone | Cells | Flops | Endpoints | Worst setup slack | Failing endpoints |
| --- | ---: | ---: | ---: | ---: | ---: |
| before the split | 173,202 | 24,007 | 24,160 | +495.2 ps | 0 |
| after the split | 152,250 | 19,823 | 19,976 | +547.8 ps | 0 |

Both rows are measured by `make synth-unit` and `make sta-unit` for the kill unit, and neither has
a slew or capacitance violation. The runs named the unit by its module (`UNIT=ptg_kill`), before
the layout flow's unit table took over the names. `UNIT=kill` now builds the unit at the reduced
sizes of its layout, so no current target repeats these two default-size rows.

### Layout per unit

The block is too large for one layout run, so `make pnr UNIT=<unit>` lays out one top-level unit
alone with the stock OpenROAD flow on ASAP7. Every unit is laid out from the one `syn/config.mk`
and the one `syn/constraint.sdc`. The top of `syn/config.mk` lists the units with their top module,
any top parameters and, where it differs from 30%, the core utilization. The unit's interface
ports stay ports of the layout (slang `--allow-toplevel-iface-ports`) and get the block's port
budgets: inputs arrive 60 ps to 640 ps after the clock edge, and outputs are held 0 ps and must
arrive 640 ps before the next edge, at a 2,560 ps clock. The SDC has no timing exception. The kill
unit (152,250 cells alone at default sizes) and the lookup (232 macros at default sizes) are laid out at the
reduced sizes of the gate tests, which `syn/config.mk` gives as their top parameters. The units
past 40,000 cells at default sizes are described under Sizes of the large units.

At the end of the run `scripts/pnr_report.py` reads the final reports: worst setup and hold slack
at the slow (WC) and fast (BC) corners after extraction, unrouted nets and the detailed router's
violation count. It fails on a missing report, a figure it cannot parse, negative slack, an
unrouted net or a router violation.

| Unit | Sizes | Cells | Macros | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Unrouted nets | Router DRC | Wall time | Result |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `verdict` | default | 2,514 | 0 | 40.1% | +886.0 ps | +17.5 ps | +1,100.4 ps | +32.2 ps | 0 | 0 | 3,057 s | passed |
| `framer` | default, order side | 963 | 0 | 37.7% | +1,028.8 ps | +8.7 ps | +1,166.3 ps | +31.4 ps | 0 | 0 | 797 s | passed |
| `hold_line` | default | 13,401 | 0 | 31.4% | +1,348.1 ps | +36.4 ps | +1,676.5 ps | +29.4 ps | 0 | 0 | 9,901 s | passed |
| `sequencer` | default | 527 | 0 | 0.9% | +645.6 ps | +11.7 ps | +968.5 ps | +32.3 ps | 0 | 0 | 5,078 s | passed |
| `notice` | default | 6,694 | 0 | 32.0% | +857.9 ps | +19.8 ps | +1,203.9 ps | +26.0 ps | 0 | 0 | 2,742 s | passed |
| `lookup` | 256 accounts, 1,024 instruments | 8,274 | 14 | 15% | no setup violation at the clock tree step | | | | | | 1,330 s | detailed placement failed, see below |
| `checks` | default | 29,278 | 0 | 33% after global routing | +412.2 ps after global routing | 0 violations after global routing | | | | | | detailed routing stopped, see below |

Cells are counted after synthesis of the unit alone, and utilization is that of the final layout
(cells, hold buffers and macros over the core area). Wall times are taken on a shared 8-core
machine with one flow thread (`make pnr UNIT=<unit> JOBS=1`), and every row is measured by `make
pnr UNIT=<unit>`.

Hold repair of a unit laid out alone needs more buffers than the flow allows by default, because
every input arrives 60 ps after the clock port while the propagated clock reaches the flops about
290 ps later. The verdict unit stopped at the clock tree step with 729 hold buffers, the default
cap, and 360 endpoints still failing, so `syn/hold_repair.tcl` lifts the cap for the clock tree and
global routing steps. The constraints are unchanged.

The first run of the checks unit had not finished detailed routing after two hours. After global
routing its worst setup slack at WC was -3.7 ps, on the negation of the account's maximum notional
from the input `config_in.account` (640 ps input delay) through 28 OR-dominated gates and 16
buffers, fifteen of them hold buffers that cost 492 ps (see Known issues). The RTL now negates the
limit one stage later, from a register. In the second run the worst setup slack after global
routing was +412.2 ps with no hold violation, and detailed routing was stopped twice by the
machine running out of memory (about 9.5 GB for the router, beside a full-size synthesis, two CI
runs and another layout), in its second iteration with 3,324 violations left and falling. Both
runs are the two attempts, so the checks unit is listed with that figure in the known issues.

The kill unit at 256 accounts (29,306 cells then, 29,264 on the current RTL) reached +203.8 ps worst
setup slack at WC after global routing, with no hold violation, in its first run, whose detailed
routing was stopped so that CI runs had the machine. In its second and third runs the detailed
router was killed when the machine ran out of memory, at 8.3 GB and at 9.3 GB, beside a full-size
synthesis, other layouts and the tests. The third run reached +272.6 ps worst setup slack at WC
after global routing with 861 hold buffers and no hold violation, and its router had 5,002
violations left at 80% of its first pass when it was killed. The two runs that failed are the two
attempts, so the kill unit is listed in the known issues. The exposure unit (21,349 cells and 12
macros at default sizes) reached +0.35 ps worst setup slack at WC after global routing in its first
run, with 8,470 hold buffers and no hold violation, and its detailed router was stopped at 11.1 GB
in its first pass, when the machine had no memory left for a CI run. The egress unit (29,483 cells)
reached +370.4 ps worst setup slack at WC after global routing in its first run, with 893 hold
buffers and no hold violation, and its detailed router, at 9.2 GB, still had 4,285 violations in its
second pass when the run was stopped for want of time. The sequencer's first run stopped at pin
placement, because its 4,761 interface pins do not fit the die that its few cells need, so its core
utilization is set to 0.5%, and its second run passed.

The lookup's first run at 30% failed detailed placement after 10,034 hold buffers, so it is laid
out at 15%. In its second run the clock tree step found no setup violation and 1,768 endpoints with
hold violations, the worst -606.6 ps on the host write inputs. Hold repair inserted 17,083 buffers
and reached +0.02 ps, and then 55 of the 27,566 cells found no place within the detailed placer's
reach, so the run stopped there. Both runs are the two attempts, so the lookup is listed in the
known issues. The exposure, the walker (`cancel_gen`), the egress and the audit units are listed in
`syn/config.mk` and have not finished a layout. The scope lists, throttle, position, book,
extractor, cancel builder and control units are listed and have not been laid out.

### Sizes of the large units

Besides the kill unit, seven units are past 40,000 cells at default sizes (see Area per unit).
`syn/config.mk` lists each at the reduced sizes of the gate tests wherever its top module has the
parameter (256 accounts, 1,024 instruments, 1,024 orders, 64 position buckets and 128 book buckets).
These parameters set only table depths and index widths, so every table, pipeline stage and port
remains. Both extractors are one module, built on its order side.

| Unit | Top parameters | Cells | Flops | Macros | Wall time |
| --- | --- | ---: | ---: | ---: | ---: |
| `scope_lists` | 256 accounts, 1,024 orders | 35,454 | 4,550 | 17 | 207 s |
| `throttle` | 256 accounts | 58,600 | 9,206 | 1 | 488 s |
| `position` | 256 accounts, 1,024 instruments, 64 buckets | 76,883 | 10,212 | 8 | stopped at 2,400 s |
| `book` | 256 accounts, 1,024 instruments, 1,024 orders, 128 buckets | not measured | | | stopped at 2,400 s |

Every row is measured by `make synth-unit UNIT=<unit>`, one flow thread on one core of a shared
machine, stopped after 40 minutes. The position figures are read with `scripts/unit_area.py` from
the cell report that its run wrote before it was stopped while writing the netlist database. The
book run was stopped in technology mapping. The extractor, cancel builder and control have no
parameter that shrinks them, so they were not run, and their default-size figures in Area per unit
stand for them.

Only the scope lists come under 40,000 cells. In the other units package constants rather than
top parameters set most of the logic, and grouping units only adds cells:

- the throttle keeps its session TAT table of 64 sessions in flops, its order slots, its report
  queues of 64-bit times and its rate arithmetic,
- the position keeps its eight ways, each with six forwarding slots of a 161-bit entry,
- the extractor holds two window buffers, 16 templates matched side by side over the 64-byte window
  and the field shifters,
- the cancel builder places the eight fields of a cancel image over the 64-byte window and buffers
  four cancels of eight beats,
- the control holds the banked flop tables (order and report templates, session configs and cancel
  images), the 37 event counters and the staging words, 32,978 flops in all.

## Known issues

- After a list parity error, a session or account pass scans every order-store slot at one slot
  per free order-store cycle, and only one slot in 8 to 64 holds an order of its scope, so such a
  pass runs at 25 to 230 cycles per cancel over a full book instead of 8 (`cancel_gen_scan_scope`, a
  known-issue test of `make test`, Design Review case W4). A global scan keeps the rate. A fix needs
  a record of live slots per scope that does not depend on the lists.
- Each pass keeps one cancel every 8 cycles, but separate passes follow one another at the
  walker's turnaround: 32 account passes of one order each take 25.0 cycles per pass in
  `gate_cancel_rate` (`make test`). The specification sets no interval between passes.
- When 32 kill requests wait in the request queue, further requests join an overflow set that is
  released with the rule of its newest request, so those requests wait for later writes (Design
  Review case T16). With one write every second cycle this needs the drain to hold a request 67
  cycles or more after its write.
- A report that stops in mid-message holds the report-side shadow hold, and with it a banked table
  write, until its `tlast` arrives or reset, as the specification states under Shadow hold (Design
  Review case T8). While such a write waits, every other table command answers `SLVERR`, so software
  checks `STATUS.SHADOW_HOLD` before a banked write when it may need the state tables meanwhile.
- During a pass the ingress slows to what the egress and the audit stream leave (about one
  48-byte message in 13 cycles at full load), and a cancel image of 57 bytes or more holds
  released messages back until the pass ends, as the specification states.
- Timing of the whole block is measured after synthesis only, without placement, wire delay or a
  clock tree (`make synth`, `make sta`, about two and a half hours, see Measured results). Only
  the units in the layout table have been laid out, and the verdict, framer, hold line, sequencer
  and notice units have passed (see Layout per unit).
- Five units stay past 40,000 cells alone, because package constants rather than top parameters
  set most of their logic: the throttle (58,600 cells at 256 accounts), the position (76,883 cells
  at the reduced sizes), and at default sizes the extractor, cancel builder and control (67,520,
  81,313 and 246,708 cells in Area per unit). They are listed in the layout table, and no smaller
  build of them exists without a change to the RTL (see Sizes of the large units).
- The kill unit at 256 accounts has not finished a layout after two attempts, because the detailed
  router ran out of memory both times (at 8.3 GB and 9.3 GB on a shared 23 GB machine). Its best
  figure is +272.6 ps worst setup slack at WC after global routing, with no hold violation (`make
  pnr UNIT=kill`). The exposure unit's first run was stopped in detailed routing for the same
  reason, at +0.35 ps after global routing, and the egress unit's first run for want of time, at
  +370.4 ps.
- The checks unit has not finished a layout after two attempts. Its best figure is the second
  run's +412.2 ps worst setup slack at WC after global routing, with no hold violation, and its
  detailed routing was stopped twice when the machine ran out of memory (`make pnr UNIT=checks`).
- The lookup has not finished a layout after two attempts, at 30% and at 15% core utilization.
  Both stopped at the clock tree step when detailed placement found no place for some of the
  hold buffers. The best figure is the second run's: no setup violation, and hold repaired to
  +0.02 ps with 17,083 buffers, 55 of which could not be placed (`make pnr UNIT=lookup`). The
  hold buffers come from the unit's inputs, which arrive 60 ps after the clock port while the
  clock tree reaches the lookup's flops and macros about 600 ps later (see below).
- `make netlist-sim` and `make netlist-reset` were run one after the other on the same netlist
  and both passed, but not yet as one `make netlist-test`. Icarus needs about 8.5 GB for the build
  of the reset check, and its first two builds were stopped when the machine ran out of memory
  beside layouts and a CI run. The cell functions, alone and nested, are proven against the
  libraries, but the conversion of the whole netlist is checked only by the simulation itself.
- In the reset check from X (`make netlist-reset`) every one of the 85 macros sees unknown
  `ce_in`, `we_in` and `addr_in` at the reset edge itself, because the registered input stage of
  the RAM wrapper is unknown until that edge. From the first edge after reset on, no macro sees an
  unknown control. A real macro may write one unknown row at that edge, which the init sweep then
  overwrites, as it does every SRAM entry. Before that stage reset its enables, 65 of the 85 macros
  also saw unknown controls at the first edge after reset. Resets longer than one edge have not
  been run.
- A unit laid out alone takes its inputs from ports with the block's 60 ps minimum input delay,
  while the propagated clock reaches its flops about 290 ps after the clock port. The flow
  therefore puts hold buffers on almost every input (4,490 in the checks unit), which the unit
  would not need in the block, where these paths start at flops on the same clock tree. On the
  worst setup path of the checks unit they added 492 ps in its first run (`make pnr UNIT=checks`),
  and on small units the flow's default cap on hold buffers is lifted (see Layout per unit).
- The template and session read selects that the extractors drive into the table access are single
  wires with about 3,300 loads. Synthesis buffers them and they pass with 1.5 ns of slack (`make
  synth`, `make sta`), but placement may change that.
- `.ci/run` pinned to two cores takes 69.4 minutes and 8,273 CPU seconds at best, and 86.8 minutes
  and 8,114 CPU seconds on the current list of 155 tests on a loaded machine (see CI time), far past
  the ten minutes aimed at, though inside the 120 minutes a CI run may take. The 69.4 minutes are
  the best figure after two attempts. The code before ccache and the book testbench rework took 2
  hours 43 minutes on two cores and failed, with `book_full_size` past its time-out. The three
  top-level builds take about 2,800 CPU seconds, gcc on about 47 MB of C++ each, and the top-level
  runs most of the rest. C++ optimization below -O1 makes the runs several times slower, so it does
  not pay. A change of a testbench or model file recompiles almost all of a top-level build, so
  ccache helps only the unchanged builds. The unit testbenches of the units that are not among the
  hardest have not been folded into top-level tests, because their mutant rows would then need
  top-level builds and runs.
- A mutant or a test build that runs into its wall-clock limit is ended by killing every process
  of its builds and runs except make, which then exits by itself and gives its jobserver tokens
  back. The mutant is reported as a time-out. A make that has not exited 10 s later is killed
  with its process group, and the tokens it held are lost, so the rest of `make ci` then runs with
  fewer jobs.
- State read-back is compared with the model in full at reduced table sizes. At default sizes it
  covers the throttle tables, a sample of the book in the mass-cancel tests, the written entries
  and 256 random others per table in `gate_state_random_default`, and the pair and its account in
  `gate_live_count_wrap`, because a full read of 65,536 slots and 131,072 index ways takes far
  longer than CI allows.
- The set of orders a pass cancels is exact in the tests only because they keep in-scope orders
  quiet during a pass, since the visit cycle is not visible at the ports. How often the scan after
  a list parity error reads a bad word of the walker's record is not specified, so
  `gate_cancel_marks_parity` checks the count of its parity events as a range. The ingress hold
  while cancel records need audit room is counted but not predicted by the scoreboard.
- Parity errors in the book index, the order store, the free list and the walker's record cannot
  be injected at the ports (injection reaches host-writable tables only). The tests force them in
  the RAM models, or through a checker bound into the free list.
- Under the race rule the gate may apply a report or count it as unknown. `gate_race_unknown`
  accepts either outcome and checks the counters and the state read back against the outcome the
  gate chose.
- At default sizes `book_full_size` compares all 196,608 entries of tables 9 and 12 with its model
  directly in the RAM models of the testbench, after the init sweep and at the end. Through the
  host port it reads every entry the run wrote and 2,000 random entries of each table at those two
  points, because a host read of every entry would take most of the run. `book_1` and `book_2`
  read every entry through the host port at reduced sizes.
- The equivalence proofs of mutant rows m021, m025 and m042 run at small sizes (m025 with eight
  order slots, m042 with four accounts) or at the design's queue depth of four (m021), and each
  keeps its unit's inputs to the rules of the enclosing unit (see Mutants, Equivalence proofs).
  The bank bit that m042 changes is an interface field that the throttle's own account store never
  reads.
- The free-list and egress proofs are bounded (depths 40, 40 and 18 after reset), and no proof
  covers liveness, a second reset, parity errors or the egress drain strobes (see Formal Proofs,
  Limits).
- One branch of the cancel builder (the lead over its 8-cycle clock held at its floor) is not
  reached by any test, because the floor needs 2^30 cycles without a take, 2.75 s of operation and
  far longer than a test of the list can run (see Test Plan, Coverage holes). It is not excluded,
  and the block stays far above the 90% threshold.
- After a long egress stall the overdue cancels of a pass leave back to back at first and then at
  the pace of the five-beat audit records. The specification says only
  that overdue cancels leave back to back, so `gate_cancel_long_stall` checks that no cancel
  leaves early and none later than that pace, not the exact cycle of each.
- The specification does not say whether a banked write waiting for the shadow hold takes a
  `PARITY_INJECT` armed after its command was accepted, or only the next write to the table does.
  `gate_held_write_inject` arms one in each of two holds, accepts either outcome, and checks that
  exactly one write stores inverted parity. It reads which one from `ARM` once `TABLE_BUSY` has
  cleared and then gives that outcome to the model, which otherwise applies an injection to a held
  write only when it was armed before the command. In the runs so far the held write took the
  injection both times, so the branch in which the next write takes it has not run. No test arms
  an injection while a write is held by a report.
- A `COMMIT` written while a banked write is busy after its hold has ended may flip the bank before
  or after the write lands, as the specification allows. `gate_held_write_commit_race` writes such
  a `COMMIT` 25, 26, 29 and 40 cycles after the one that held the write, checks that the entry is
  in exactly one bank, and reads both banks to learn which before the model takes that outcome.
  The specification does not say whether a write that lands after the flip also waits for the hold
  of that `COMMIT`, so the test allows `TABLE_BUSY` until 64 cycles after the later hold. In the
  runs so far every write landed before the flip, so the other outcome has not run. In every
  other test the model takes one outcome itself, and those tests write `COMMIT` only with
  `TABLE_BUSY` clear or while the write is still held.
- The model's check of every `STATUS` read leaves `SHADOW_HOLD` out until 29 cycles after the last
  `COMMIT`. `gate_shadow_hold_status` reads the bit in every cycle from the `COMMIT` to 29 cycles
  after it, and around a second `COMMIT`, and `gate_held_write_hold_edge` in the last cycle of the
  hold (w + 24) and the first after it. These reads are made with no order or report in flight.
- No directed kill unit test releases the overflow set during an account search. Only the random
  request streams of `kill_1` and `kill_2` reach overflow releases.
