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
- Mass cancel: one pending-pass bit per scope, a walker that follows the session and account lists
  of live orders (with a scan of the order store after a list parity error), a cancel builder that
  fills each layout's cancel image from its cancel template, cancel insertion at the egress with
  cancel k of a pass due at the pass start + 8k, audit records of generated cancels,
  `CANCELS_GENERATED`, the pass bits of `KILL_STATUS` and `IRQ_STATUS.PASS_DONE`. While cancels
  flow, the ingress leaves room for their audit records, so a pass keeps its rate at full load.
- Verdict merge of the stateless and state checks with a fixed reason priority, release or drop
  at the hold-line output, an egress FIFO bypassed when empty, reject notices and audit records.
- AXI4-Lite registers, indirect table access to every table including the state tables, shadow
  banks with atomic commit and a shadow hold that covers reports started before the commit, parity on every table with injection, logging and fail-closed
  rejects, per-reason and report counters, and the reset init sweep.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file list `ptg_gate.f`, bound checkers in `chk/` (list `ptg_chk.f`), interfaces in `if/`, lint waivers in `lint/` |
| `dv/` | reference model, top-level testbench, unit testbenches, test list, test inputs in `tests/cases/`, cover modules and coverage exclusions in `cover/` |
| `doc/` | interface specification (`interface.rst`), state-core design (`state_core.rst`), design review and test plan (`test_plan.rst`) |
| `syn/` | ASAP7 synthesis and layout configuration, timing script, elaboration script |
| `sw/` | C register header |
| `scripts/` | test runner, coverage report, mutation flow, hash table generator, register header check |

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, and the OpenROAD flow
scripts for synthesis and layout. The test command is:

```
make ci
```

It first runs `make lint` (Verilator `-Wall`, slang and Verible on the default build and the build
with every optional feature left out), `make elab` (Yosys reads the whole design and fails on
latches, combinational loops, undriven or multiply driven nets) and `make formal` side by side, then
the mutation run of the landed units (`make mutants`), then `make test` (unit and top-level tests)
and the coverage report of those tests. Every step runs even when an earlier one fails, the wall
and CPU time of each step is printed, and the last line is the test summary `N passed, N failed`.
`JOBS` sets the number of parallel jobs (all cores by default).

Every testbench is built with Verilator line, branch and user coverage, and one build serves both
the tests and the coverage report. The test runner starts the builds and runs with the longest
path first, taken from the times of the last run in the build folder, and shares the cores between
builds and runs through a make jobserver. `make coverage` runs the tests and reports line and
branch coverage per RTL unit and for the block, and checks the cover points of the test plan. It
fails under 90% of lines or of branches for the block, or when a cover point is never hit.
`make coverage-report` reports on the data of the last `make test`.

`make book-full` runs the BOOK_FULL measurement alone. `make synth` and `make pnr` run the ASAP7
flow, and `make sta` times the netlist of `make synth` at the slow corner with ideal clocks. None
of the three is part of CI.

## Measured results

| Result | Target | Figure | Measured by |
| --- | --- | --- | --- |
| Added latency of released beats, 48-byte orders back to back on all 64 sessions, reports at full rate from the exchange model, egress never stalled, default table sizes | exactly 32 cycles | 32 cycles for all 7,680 beats of 1,280 orders | `make test` (`gate_latency`) |
| Ingress backpressure under the same load | none | 0 boundary cycles with `tvalid` high and `tready` low | `make test` (`gate_latency`) |
| Reports lost under the same load | none | 0 of 1,296, every counter equal to the model | `make test` (`gate_latency`) |
| Return to exact latency after an egress stall of 1, 7 or 40 cycles under full load | every later message at 32 | first exact message 65 to 69 cycles after the stall ends, every later one exact | `make test` (`gate_latency_recovery`) |
| BOOK_FULL rejects among 65,536 new orders with random keys, default sizes | | 0 of 65,536, every verdict equal to the model | `make book-full` (`gate_book_full`) |
| Cancel interval of a mass-cancel pass at default sizes, 48-byte orders back to back on the other sessions (all rejected with `KILLED`), reports at full rate | one cancel every 8 cycles | 8.000 cycles mean, 8 minimum and maximum, over 1,024 intervals of a session pass and 2,345 of a global pass, every cancel at exactly the first cancel + 8k | `make test` (`gate_cancel_rate`) |
| Cancel interval of session and account passes beside released 48-byte orders | one cancel every 8 cycles | 7.998 and 8.000 cycles mean over 1,499 and 1,532 intervals, no cancel later than 2 cycles after the first cancel + 8k | `make test` (`gate_cancel_rate`) |
| Worst setup slack after synthesis, default sizes, slow ASAP7 corner, ideal clocks, no wire delay or placement | 0 or more at 2,560 ps | +439.9 ps, 0 of 197,078 endpoints failing, 0 slew or capacitance violations (1,037,205 cells, 1,008 macros) | `make synth`, `make sta` |
| Line coverage of the RTL units, whole block, over the CI list | 90% | 99.8%, 894 of 896 points (14 excluded with reasons) | `make coverage` |
| Branch coverage of the RTL units, whole block, over the CI list | 90% | 99.9%, 1,303 of 1,304 points | `make coverage` |
| Cover points of the test plan hit | all | 74 of 84, the other 10 listed as holes in the test plan | `make coverage` |
| Planted RTL faults caught | all drawn rows | 28 of 28 must-kill rows: 17 in the stateless units, 6 in exposure, position and scope lists, 4 in the book, 1 in the kill unit; 2 book rows waived | `make mutants` |

The model and the RTL agree on every verdict, notice, counter and egress departure cycle in the
random multi-session tests (`gate_random_1` to `gate_random_3`, both layouts, random egress
ready). In the state-core random tests (`gate_state_random_1` to `gate_state_random_3`) the
exchange model answers every released message with acks, partial and full fills, unsolicited
cancels, rejects and replace replies after random delays, and after each run the account exposure,
the position table, every order-store slot, the book index and the scope lists read back through
AXI4-Lite equal the model entry by entry. The throttle tests (`gate_throttle_*`, `gate_ratio_*`)
compare every verdict, notice, audit record and counter with the model and read back every entry of
tables 10 and 11 after each run. The mass-cancel tests (`gate_cancel_*`) have the exchange model
confirm every generated cancel and then read the state back, and they check that per session the
egress equals the ingress minus rejects plus generated cancels.

## Known issues

- A pass can cancel an order that has not yet left the egress when, during the pass, one kill is
  cleared and another scope is killed without a mass cancel (review case T3 in the design review).
  The exchange then rejects that cancel and the order stays live.
- A report that stops in mid-message and never ends holds the report-side shadow hold, and with it
  `TABLE_BUSY` of a banked write, until its `tlast` arrives (review case T8). A limit on report
  gaps would end it.
- The walker does not check the parity of the order-store entries it reads. A parity error in the
  walker's own record of cancelled slots reads as "none cancelled", so a scan after a list parity
  error can cancel such an order twice in one pass, and the error is not logged.
- A global pass over sessions that each hold one live order takes about 10 cycles per visit (a head
  read and a next read), so over 64 such sessions it falls about 128 cycles behind its 8-cycle
  clock. Pass requests of nearby writes are released together, so a request can wait for later
  writes, and a scope can get one redundant pass.
- During a pass the ingress slows to what the egress and the audit stream leave (about one
  48-byte message in 13 cycles at full load), and a cancel image of 57 bytes or more holds
  released messages back until the pass ends, as the specification states.
- Timing is measured after synthesis only, without placement, wire delay or a clock tree (`make
  sta`). Layout (`make pnr`) and formal proofs have not been run.
- CI runs well past its ten-minute aim. The steps were timed one by one on this 8-core machine
  while other jobs kept its load at about 20, each with its own job count, so the figures are
  upper bounds. The static checks (lint and elab, without `make formal`) took 253 s with 3 jobs
  and 139 s of CPU. `make mutants` took 56 minutes with 2 jobs and 5,030 s of CPU. The test
  builds took about 4,760 s of CPU, of which the three top-level testbenches take about 700 s
  each. The test runs took 2,020 to 2,170 s of CPU, and 678 s with 3 jobs once the runner had the
  times of an earlier run to start the longest first (1,011 s in the run before, without them). The longest single path is
  the default-size book build (450 s) and its test `book_full_size` (495 s). On 2 cores the whole
  of CI would need at least 12,000 s of CPU, so about 100 minutes.
- Coverage instrumentation adds about 16% to the CPU time of a unit testbench build and nothing
  measurable to its runs. A top-level test with the cover modules takes about 50% more CPU than
  the plain build (10.5 s against 6.8 s for `gate_random_1`, 3.5 s against 2.4 s for
  `gate_commit`, both builds run side by side).
- `make coverage` fails on the cover points and the few line and branch points that the tests do
  not reach. The test plan lists them with the stimulus each one needs.
- The template and session read selects that the extractors drive into the table access are single
  wires with about 3,300 loads. Synthesis buffers them and they pass with 1.5 ns of slack, but
  placement may change that.
- State read-back is compared with the model at reduced table sizes, and at default sizes for the
  throttle tables and a sample of the book in the mass-cancel tests. The other default-size tests
  compare verdicts and counters.
- The set of orders a pass cancels is exact in the tests only because they keep in-scope orders
  quiet during a pass, since the visit cycle is not visible at the ports. The tests do not cover a
  parity error in a cancel image, cancel template or session entry during a build, a `COMMIT`
  during a pass, cancel images of 57 bytes or more, or layout 2 and 3 sessions. Each mass-cancel
  and throttle test runs one seed. The ingress hold while cancel records need audit room is counted
  but not predicted by the scoreboard, and `STATUS.SHADOW_HOLD` is checked with a few cycles of
  tolerance around a held report's ready cycle.
- Parity errors in the book index, the order store and the free list cannot be injected at the
  ports (injection reaches host-writable tables only). The book unit test forces them in the RAM
  models, and the mass-cancel test flips a scope-list link in its RAM model. A bad free-list entry
  is covered only by a directed test that is not in the suite.
- The live-count wrap with 65,536 orders on one pair is not tested, and the branch of the race
  rule in which the gate may count a report as unknown is not exercised at the top level.
- The write queues of the book index, the order store and the free list repeat one structure that a
  shared module could serve. `ptg_control.sv` and `ptg_scope_lists.sv` are above the usual split
  size of about 600 lines of logic.
- Each 65,536 x 17-bit scope-list link table fills only half of the width of its 2,048 x 39 macros.
- `book_full_size`, the book unit test at default sizes, runs with the status `known-issue`. Its
  last complete run failed one of the testbench's own stimulus bins (no host read met a bad index
  way in the short run), and the directed read that fixes it has not been run at default sizes.
  The book testbench builds without C++ optimization, because one of its trigger functions is a
  single 15 MB unit that gcc took more than half an hour to optimize.
- Two of the six mutant rows drawn in the book units survived their test and are waived with their
  reasons in the mutant table (the fault loads a queue position that is never read, and an early
  sweep flag that the prefetch count masks). No equivalence proof was run for them.
