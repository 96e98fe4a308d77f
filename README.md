# Ortona-PTR

Ortona-PTR is an inline pre-trade risk gate for one 25 Gb/s order-entry path. It sits between the
strategy engines and the order-entry TCP engine, frames orders from 64 sessions, extracts their
fields through software-loaded templates, checks them against SRAM tables and releases or rejects
every message at a fixed added latency of 32 cycles at 390.625 MHz (81.92 ns). A rejected message
is dropped and answered with a reject notice.

```
                  +-----------+   beats   +-------------------+            +--------+
 order ingress -->|  framer   |---------->| hold line (32 cy) |----------->| egress |--> egress
 (64 sessions)    +-----------+           +-------------------+            +--------+
                        |                                                   ^  |
                        v                                                   |  +--> credit
                  +-----------+   +--------+   +--------+   +---------+     |
                  | extractor |-->| lookup |-->| checks |-->| verdict |-----+----> notices
                  +-----------+   +--------+   +--------+   +---------+     +----> audit
                        ^             ^
 reference prices ------|-------------+
                        |
 report ingress --> framer --> report extractor --> report counters
                        |
 AXI4-Lite -------> control (registers, templates, banks, tables, parity, counters)
```

## Features

Built and tested:

- Order ingress framing with per-message credit, the six-cycle message spacing, TKEEP, TUSER,
  gap and 192-byte checks, and a 32-cycle hold line.
- Template extraction of orders and reports (16 templates per direction, two banks, four
  layouts), field extraction by offset, width and endianness, and price scaling to signed 64-bit
  ticks through one pipelined saturating 64 x 32 multiplier.
- Instrument config, account config and reference prices in one-port SRAM behind a RAM wrapper,
  with the reference-price stream written in free cycles.
- Stateless order checks: session, account and instrument enables, field validity, restricted
  list, maximum quantity, maximum notional, price collar in basis points and short-sell locate.
- Verdict merge with a fixed reason priority, release or drop at the hold-line output, an egress
  FIFO bypassed when empty, reject notices and audit records.
- AXI4-Lite registers, indirect table access, shadow banks with atomic commit, parity on every
  table with injection, logging and fail-closed rejects, per-reason counters, report counters and
  the reset init sweep.

The state units (open-order book, exposure, positions, throttles, kill and mass cancel) are
specified but not built yet. See the known issues below.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file list `ptg_gate.f`, bound checkers in `chk/` (list `ptg_chk.f`), interfaces in `if/`, lint waivers in `lint/` |
| `dv/` | reference model, top-level testbench, unit testbenches, test list, test inputs in `tests/cases/` |
| `doc/` | interface specification (`interface.rst`) and design review |
| `syn/` | ASAP7 synthesis and layout configuration, elaboration script |
| `sw/` | C register header |
| `scripts/` | test runner, mutation flow, hash table generator, register header check |

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, and the OpenROAD flow
scripts for synthesis and layout. The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall`, slang and Verible on the default build and the build with
every optional feature left out), `make elab` (Yosys reads the whole design and fails on latches,
combinational loops, undriven or multiply driven nets), the mutation run of the landed units
(`make mutants`) and `make test` (unit and top-level tests, ending with a line
`N passed, N failed`). `make synth` and `make pnr` run the ASAP7 flow and are not part of CI.

## Measured results

| Result | Target | Figure | Measured by |
| --- | --- | --- | --- |
| Added latency of released beats, 48-byte orders back to back on all 64 sessions, reports at full rate, egress never stalled, default table sizes | exactly 32 cycles | 32 cycles for all 7,680 beats of 1,280 orders | `make test` (`gate_latency`) |
| Ingress backpressure under the same load | none | 0 boundary cycles with `tvalid` high and `tready` low | `make test` (`gate_latency`) |
| Reports lost under the same load | none | 0 of 1,235 (counters equal the model) | `make test` (`gate_latency`) |
| Return to exact latency after an egress stall of 1, 7 or 40 cycles under full load | every later message at 32 | first exact message 65 to 69 cycles after the stall ends, every later one exact | `make test` (`gate_latency_recovery`) |
| Planted RTL faults caught | all drawn rows | 19 of 19 rows of the stateless units | `make mutants` |
| Synthesis at full table sizes | | 536,048 cells including 232 `fakeram7_2048x39` macros, 841,667 um2 of which the macros take 778,000 um2 | `make synth` |

The model and the RTL agree on every verdict, notice, counter and egress departure cycle in the
random multi-session tests (`gate_random_1` to `gate_random_3`, both layouts, random egress
ready). Timing and layout figures are not measured yet, because no placement has been run.

## Known issues

- Open-order book, exposure, positions, report application and the state checks (codes 16 to 23)
  are not built. Reports are framed, extracted and counted only, and `REPORTS_UNKNOWN` reads 0.
- Throttles and the ratio window (codes 24 to 26) are not built, so `RATIO_EN` removes nothing yet.
- Kill, mass cancel and the cancel generator are not built. The kill registers answer `SLVERR`
  (the specification makes `KILL_CONTROL` write-only with `OKAY` reads), code 6 never occurs,
  `CANCELS_GENERATED` reads 0, `MASS_CANCEL_EN` removes nothing yet, and audit records of
  generated cancels do not exist. The design-review cases that need these units have no test.
- The shadow hold after a commit covers order-side messages only. A long or gapped report can
  read its template after the hold, which the specification leaves to software.
- The BOOK_FULL probability with 65,536 random keys is not measured, because the book is not
  built.
- Coverage, formal proofs and layout (`make pnr`) have not been run, and `make synth` is not part
  of CI. The targets on kill timing, mass-cancel rate and the commit of state tables are unmet
  until the state units exist. The table-commit target is measured for the config tables only
  (`gate_commit`).
- Timing is not closed, because no placed and buffered timing run exists. Review estimates still
  flag the fan-out of the counter clear and of the template bank and slot selects, and the write
  enables of the tiled SRAM macros (128 macros on one enable for the instrument config).
- The extractor uses 128 independent 64:1 byte multiplexers (type fields and data fields), which a
  word-aligned read and shift could cut by a factor of three to four.
- CI runs longer than its ten-minute aim, because each top-level testbench build takes three to
  six minutes of C++ compilation and every mutant is a separate build.
