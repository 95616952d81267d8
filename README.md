# Rayong-RLS

Rayong-RLS is a NAND read-level sweep and threshold-voltage histogram engine
for one 8-bit ONFI channel. It steps one read level of a page through up to 256
signed offsets, bins every cell of a page of up to 2,560 beats (16 KB plus
spare) by the level at which it first conducts, and turns the two
adjacent-state histograms of a job into a valley read level and a 3-bit LLR
table. Results go to host memory over a 64-bit AXI4 master, and software
drives the block through an APB4 register file. The block runs on one clock,
64 MHz on IHP SG13G2.

The repository also holds a second block, usable without the first: the
read-retry sequencer (RRS), which reads codewords for an LDPC decoder with
read-retry and soft reads. It shares `rtl/common`, the PHY interface and the
C++ harness, and has its own section at the end of this file.

## Block diagram

```
              APB4                                   AXI4 (64-bit)
               |                                      ^        |
      +--------v--------+                             |        v
      | ryg_apb_regs    |<--- counters, status   +----+--------------+  +---------------+
      | ryg_job_queue   |                        | ryg_result_writer |  | ryg_ref_fetch |
      +--------+--------+                        +----^------^---^---+  +-------+-------+
               | descriptors                          |      |   |              | class maps
      +--------v--------+   read requests   +---------+--+   |   |      +-------v-------+
      | ryg_sweep_ctrl  |------------------>| ryg_cmd_seq |   |   |      |               |
      +---+-----+-------+                   +------+------+   |   |      |               |
          |     | LLR start                        | PHY      |   |      |               |
          |  +--v-------------+              entries | + flush|   |      |               |
          |  | ryg_llr_valley |                      v        |   |      |               |
          |  | ryg_log2       |                    PHY        |   |      |               |
          |  +--^-------------+                      |        |   |      |               |
          |     | bins                          8 bytes/clock |   |      |               |
      +---v-----+------+     bin updates   +---------v--------+---+--+   |               |
      | ryg_hist_ram   |<------------------| ryg_delta_engine        |<--+               |
      | 2 sets x 2 ctx |                   | page state, window      |<------------------+
      +----------------+                   +-------------------------+
```

## Features

- Ascending, descending and bisecting sweeps of 1 to 256 signed offsets, with
  1 to 16 repeated reads per level, chosen per job in one build.
- SLC, MLC, TLC and QLC read levels, with every vendor byte (commands, feature
  addresses, offset encodings, waits) in command tables loaded through APB.
- One beat per clock from the PHY with no input stall, whatever the bin
  contents.
- Per-read counts (conducting, binned per class, flip-backs, toggles), a
  16,384-cell window record per page, and per-page class maps of two bits per
  cell fetched from host memory.
- Two ping-pong histogram sets of two contexts of 256 saturating 32-bit bins,
  readable by the host at any time.
- Valley search between the peaks of the two states, soft levels, 40-bit region
  sums and a 3-bit LLR table using a table-lookup log2.
- An 8-entry job queue with a reserved completion slot per job, abort, PHY
  watchdog, pending level restore and error statuses.

This is release 1.1 (the VERSION register reads 0x0001_0001).

The specification is `doc/interface.rst`, the unit structure
`doc/microarchitecture.rst`, and the review of the plan
`doc/design_review.rst`. Software sees the block through `sw/ryg_rls_regs.h`.

## Building and testing

```
make lint             # Verilator -Wall, slang and Verible on the design and checkers
make elab             # synthesis reads the design: no latch, loop, undriven or multiply driven net
make test             # unit tests, reference model checks, die model check, top-level tests
make formal           # SymbiYosys proofs (dv/formal/README.rst)
make formal-sim       # the proofs' properties as concurrent assertions, under Verilator
make formal-sim-team  # the same runs under the team simulator
make coverage         # line, branch and cover point coverage of every top-level and unit run
make test-top-sim-ci  # the top-level subset of every test group under the team simulator
make mutants          # the 30 deliberate test bugs of dv/mutants/mutants.tsv
make test-top-sim     # the whole top-level list under the team simulator
make synth            # full-size synthesis with the SRAM macros, timed at 64 MHz
make pnr              # layout of every unit at both corners (syn/README.rst)
make equiv            # each routed unit netlist against its RTL (equivalence)
make test-gate        # top-level tests on the synthesized netlist
make test-reset-x     # the synthesized netlist from unknown state through reset
```

`.ci/run` installs the packages it needs and runs the targets of the first
group, from `lint` to `mutants`, for both blocks. On a clean clone with an
empty HOME it took 1,880 s (about 31 minutes) on a machine with 8 cores:
363 s for `make test`, 214 s for `make formal`, 412 s for `make coverage`,
210 s for `make test-top-sim-ci` and 628 s for the 60 rows of `make mutants`.
The top-level list of `dv/tests/top_tests.txt` runs under Verilator in
`make test` and again, instrumented, in `make coverage`. Under the team
simulator, continuous integration runs the subset `dv/tests/top_tests_sim.txt`,
which holds runs of every test group, and `make test-top-sim` runs the whole
list outside it (125 of 125 runs pass, in about 46 minutes on four jobs). The
targets of the second group need the PDK and run outside continuous
integration. The commands of the team's synthesis, layout, simulation and
equivalence tools are in `tools/`, whose README gives their versions and which
tool runs each step.

The top-level tests drive the block from a C++ harness with a die model
(seeded Gaussian mixtures per state, read noise and retention shift), a PHY
model and an AXI memory model, and check every completion, record, histogram
and window dump against a transaction-level reference model that is itself
checked against NumPy (`make check-model`). Besides the directed tests, four
random job streams run 20 to 100 jobs a seed over every mode, order, vendor
profile, flag and page length, with random back-pressure, aborts, resets, PHY
timeouts and length errors, and SLVERR and DECERR on AXI writes and class-map
reads. They compare bins read by the host during sweeps and judge the
counters after every abort and error (`doc/test_plan.rst`, section 2.1).

## Measured results

The figures below were measured by the make target named with each. Top-level
figures are the worst over the 125 runs of `dv/tests/top_tests.txt`.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Last data beat to first command entry of the next level, every order and page length, bisecting included | at most 16 cycles | 9 cycles (29,443 level changes) | `make test-top` |
| Input stall cycles at 8 bytes per clock, every cell in one bin included | 0 | 0 | `make test-top` |
| Abort to engine idle, at every abort point and at random points | at most 32 cycles | 12 cycles | `make test-top` |
| LLR error against the NumPy log2 ratio, counts up to 2^32 | at most 1/16 | 0.0020 | `make test-llr` |
| log2 converter error, counts up to 2^40 | | 0.00008 | `make test-llr` |
| DOUT hold cycles after a job's first read, classified multi-page job | 0 | 0 | `make test-top` |
| Setup slack at 64 MHz, worst unit, slow corner (1.08 V, 125 C) | 0 or more | +0.141 ns | `make pnr` |
| Hold slack, worst unit, slow corner | 0 or more | +0.226 ns | `make pnr` |
| Setup slack at 64 MHz, worst unit, fast corner (1.32 V, -40 C) | 0 or more | +1.547 ns | `make pnr` |
| Hold slack, worst unit, fast corner | 0 or more | +0.110 ns | `make pnr` |
| Unrouted nets and router DRC violations, every unit | 0 | 0 and 0 | `make pnr` |
| Cells of the full-size block, SRAM macros, macro area | | 139,531, 50, 7.05 mm² | `make synth` |
| Setup slack of the full-size block by the layout estimate, slow corner | | +1.30 ns | `make synth` |
| Line and branch coverage of the RTL | 90% | 99.4% and 99.7% | `make coverage` |
| Cover points of the test plan hit | all | 111 of 111 | `make coverage` |
| Mutant rows killed, proved equivalent or waived | every row, at most 2 waived | 30 of 30 (23 killed, 5 equivalent, 2 waived) | `make mutants` |

## Layout

The full-size block is 139,531 cells, so `make pnr` lays it out unit by unit,
with the stock OpenROAD-flow-scripts on IHP SG13G2, from one configuration
(`syn/layout/config.mk`) and one set of constraints (`syn/layout/ryg_rls.sdc`)
at 64 MHz, with separate minimum and maximum delays on every port. The units
are the registers, the job queue, the sequencer, the sweep controller, the
histogram RAM, the reference fetch, the LLR unit and the result writer, the
eight parts of the delta engine, and the whole delta engine once more on one
die with its 32 SRAM macros. Every unit is laid out at its full size. At
every boundary between two units, the output delay of the driving unit and
the input delay of the receiving unit add up to one period, and the block's
own ports keep the budgets of its synthesis constraints. All 17 pass at the
slow and fast corners with every net routed and no router DRC violation, and
`make equiv` proves each routed netlist equal to its RTL. `syn/README.rst`,
section 5, gives the budgets and the figures of every unit.

## Known issues

Each line gives an open issue and its reason.

- The full-size top is not laid out in one piece. The wires between the units
  at the top and the reset synchronizer of `ryg_rls_top` lie in no unit run,
  and the port delays of a unit run count from the ideal clock edge, so a
  boundary is timed exactly only between units whose clock trees are equally
  deep. The PDK's own DRC and LVS decks are not run.
- The block uses 50 SRAM macros and 7.05 mm² of macro area, against about 24
  macros and 4.4 mm² in the original budget, because the page state holds three
  bits and the class map two bits per cell.
- The whole-block setup slack of `make synth` by the layout estimate has
  ranged from +0.55 to +1.40 ns over builds whose changes lay off the worst
  path, because synthesis trades spare time for area. Every unit meets 64 MHz
  in layout, the whole delta engine with the least to spare (+0.14 ns on the
  path from `rst_n` through the reset of `phy_data_ready`, `make pnr`).
- Back-to-back reads of odd-length pages, and pages under 16 beats, delay the
  next DOUT by a few cycles. The PHY is never stalled.
- The block does not check the template programming rules of the
  specification (one DOUT per page-read template, encodable offset limits).
- Some proofs are bounded: the delta engine's FIFO room and level (15 cycles
  from reset) and the writer's WLAST count (18 cycles). The abort proof covers
  the sweep controller with the delta engine, sequencer and histogram update
  path assumed quiet within 23 cycles (`dv/formal/README.rst`).
- Verilator 5.052 does not fail a concurrent assertion whose antecedent holds a
  `##1` and whose consequent is an `||` of terms. Such checker properties are
  checked only in the team simulator's runs.
- The same-cycle meetings of a host release with a set becoming HELD, and of
  RESUME with a halt, are checked in the unit testbenches only.
- The random streams bound a bin read in a filling set from above only,
  because the specification gives no time by which a completed read's update
  is visible.
- When an entry transfers between a stop and its flush, the random streams do
  not judge the pending restore until the next level change.
- A burst that the PHY ends short without a last flag holds the next DOUT, so
  the job ends with PHY_TIMEOUT, or waits for an abort while WATCHDOG is 0.
- The gate-level runs use zero delay, and the SRAM models give read data at
  the clock edge rather than 5 to 9 ns after it.

# Read-retry sequencer (RRS)

The repository holds a second block, usable without the RLS: a soft-read and
read-retry sequencer for one SSD channel of up to four dies. A request asks for
one codeword of up to 640 beats of one page. The RRS reads it at the die's
tracked read levels and streams it to an LDPC decoder as 5-bit channel LLRs
under credit flow control. On a failing verdict it reads again at the next step
of a retry table, and once the hard attempts are spent it makes one soft
attempt of seven reads around the centre, combined per cell and mapped through
an LLR table in the format the RLS produces. Dies are polled for ready rather
than waited on, so one die senses while others take commands or transfer data.
It has the RLS's PHY interface and command-table formats, and runs on one
clock at 64 MHz on IHP SG13G2.

## RRS block diagram

```
      APB4              requests   completions        verdicts    credits
        |                   |          ^                  |          |
 +------v-------+    +------v----------+---+              |          |
 | ryg_rrs_regs |--->| ryg_rrs_intake      |              |          |
 | tables, cfg  |    | check, contexts     |              |          |
 +--+-----+-----+    +------+----------^---+              |          |
    |     |                 | start    | results          |          |
    |     |          +------v----------+------------------v----------v--+
    |     |          | ryg_rrs_sched: 8 contexts, attempt policy, dies,   |
    |     |          | polls, arbitration, credits, tags, buffers, abort |
    |     |          +------+------------------------^---------------------+
    |     | offsets         | operations             | polls, burst ends
 +--v-----v-----+    +------v-------+         +------+--------+   LLRs
 | ryg_rrs_     |--->| ryg_rrs_cmd  |  DOUT   | ryg_rrs_data  |-------> decoder
 | levels       |    | walker,      |-------->| hard, soft,   |
 | level cache  |    | watchdog     | kinds   | status, length|<---+
 +--------------+    +------+-------+         +--+-------^----+    |
                            | PHY entries        |       |         | 8 bytes/clock
                            v + flush       +----v-------+----+    |
                           PHY              | ryg_rrs_soft_buf|   PHY
                                            | 2 x 640 beats   |
                                            +-----------------+
```

## RRS features

- Eight request contexts over four dies, with a die owned from the first
  entry of its read to the last beat of its data-out, dies of unknown state
  polled until ready, and round-robin arbitration over data-outs, polls and
  read starts.
- Hard attempts at retry steps from a history entry latched per request, with
  wrap of a table of up to 32 steps, then an optional soft attempt of seven
  reads, with SOFT_RANGE when a level is too narrow for it.
- Effective offsets of tracked level plus retry step plus soft shift,
  clamped to each level's limits, and a per-die level cache so a read issues
  only the level changes it needs, each template once, including vendor
  features that hold several levels.
- Two soft buffers of 640 beats x 64 cells x 4 bits on single-port SRAM
  macros, updated at one beat per cycle, noisy cells given LLR 0.
- A delivery life with credits taken at the data-out, tags reserved until
  their verdict, aborted deliveries closed on the stream, and late or stray
  verdicts dropped and counted.
- PHY watchdog, length and status errors, die and verdict timeouts, abort
  and restore.

The specification is `doc/rrs/interface.rst`, the units and their channels
`doc/rrs/microarchitecture.rst`, the review `doc/design_review.rst` (section
3), and the protocol models `dv/rrs/murphi/README.rst`. Software sees the block
through `sw/ryg_rrs_regs.h`.

## Building and testing the RRS

The RRS is covered by the same make targets as the RLS, and has a few of its
own.

```
make lint             # includes lint-rrs: Verilator -Wall and slang on the RRS and its checkers
make elab             # synthesis reads both tops: no latch, loop, undriven or multiply driven net
make test             # includes the RRS unit tests, model checks and top-level tests below
make test-rrs-unit    # unit tests of the seven RRS units
make test-rrs-model   # reference model self-test against hand-computed cases
make check-rrs-model  # reference model against NumPy on seeded vectors
make test-rrs-top     # top-level runs of dv/tests/rrs_top_tests.txt
make model            # Murphi models of the protocol and the pick pipeline (dv/rrs/murphi)
make synth-rrs        # full-size synthesis of the RRS with its SRAM macros; fails on a negative slack at 64 MHz
```

The top-level testbench drives `ryg_rrs_top` from the shared C++ harness: four
dies with their own cell populations, status reads, column data-out, busy
times and vendor features that hold several levels, a decoder stand-in that
grants credits and returns verdicts by a hard-decision error threshold or a
script, and a checker of die ownership on the PHY entries. A transaction-level
reference model, itself checked against NumPy, predicts every request's
reads, applied offsets, LLR beats and completion, and every run measures the
targets below. `make model` runs outside continuous integration and needs the
Debian package rumur.

## RRS measured results

The figures below were measured by the make target named with each.
Top-level figures are the worst over the runs of `dv/tests/rrs_top_tests.txt`.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Cycles with `phy_data_ready` low, or a beat stalled, outside reset | 0 | 0 | `make test-rrs-top` |
| Template end or DOUT last beat to the next issuable template | at most 16 cycles | 12 cycles (7,375 gaps measured) | `make test-rrs-top` |
| Failing verdict to the retry's first entry, channel and die free | at most 16 cycles | 11 cycles (132 retries measured) | `make test-rrs-top` |
| Abort to idle | at most 32 cycles | 9 cycles (110 aborts measured) | `make test-rrs-top` |
| LLR stream against the reference model | bit-exact | bit-exact on every delivery of 103 passing runs | `make test-rrs-top` |
| Cells of the full-size block, SRAM macros, macro area | | 118,650, 16, 2.40 mm² | `make synth-rrs` |
| Setup slack at 64 MHz by the layout estimate, slow corner | 0 or more | +0.14 ns | `make synth-rrs` |
| Setup slack at 64 MHz with ideal clocks and fan-out wires, slow corner | 0 or more | +0.27 ns, no failing end | `make synth-rrs` |
| Protocol model, 2 dies, 3 contexts, 1 buffer, 1 slot | no error, drains | 3,310,492 states, no error | `make model` |
| Pick pipeline model | no error, drains | 114,431 states, no error | `make model` |
| Mutant rows M34 to M65 (M59 and M64 left the table) killed or proved equivalent | every row, at most 2 waived | 30 of 30 (27 killed, 3 proved equivalent, none waived) | `make mutants` |

## RRS known issues

Each line gives an open issue and its reason.

- The RRS is not laid out (`make pnr` covers the RLS only), and its line and
  branch coverage, formal proofs and team-simulator runs are not set up.
- Two top-level tests of the specification review fail as known issues: the
  die model gives data after a status read only behind a full column
  data-out, so another die's flush always comes before a delivery's first
  beat, and a delivery or soft read cut after a beat cannot be made. The
  protocol model covers those rules.
- The scoreboard does not model a soft attempt restarted after a cut.
- The Murphi protocol model is cut down to fit five minutes: three soft reads
  instead of seven, one offset value, and no INVALID, SOFT_RANGE, RESTORE,
  reset, history or LLR values (`dv/rrs/murphi/README.rst`). It ran in 238 s
  on a loaded machine.
- The block does not check the template programming rules of the
  specification (a WAIT that covers tFEAT, WATCHDOG above the longest WAIT,
  min not above max).
- The register tables sit in flops, about 11,000 of the block's 19,846
  flip-flops.
