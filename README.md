# Rayong-RLS

Rayong-RLS is a NAND read-level sweep and threshold-voltage histogram engine
for one 8-bit ONFI channel. It steps one read level of a page through up to 256
signed offsets, bins every cell of a page of up to 2,560 beats (16 KB plus
spare) by the level at which it first conducts, and turns the two
adjacent-state histograms of a job into a valley read level and a 3-bit LLR
table. Results go to host memory over a 64-bit AXI4 master, and software
drives the block through an APB4 register file. The block runs on one clock,
64 MHz on IHP SG13G2.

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

This is release 1.0 (the VERSION register reads 0x0001_0000).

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
group, from `lint` to `mutants`, in about 8 minutes on an eight-core machine.
The top-level list of `dv/tests/top_tests.txt` runs under Verilator in
`make test` and again, instrumented, in `make coverage`. Under the team
simulator, continuous integration runs the subset `dv/tests/top_tests_sim.txt`,
which holds runs of every test group, and `make test-top-sim` runs the whole
list outside it (73 of 73 runs pass, in about 19 minutes on two jobs). The
targets of the second group need the PDK and run outside continuous
integration. The commands of the team's synthesis, layout, simulation and
equivalence tools are in `tools/`, whose README gives their versions and which
tool runs each step.

The top-level tests drive the block from a C++ harness with a die model
(seeded Gaussian mixtures per state, read noise and retention shift), a PHY
model and an AXI memory model, and check every completion, record, histogram
and window dump against a transaction-level reference model that is itself
checked against NumPy (`make check-model`). Besides the directed tests, three
random job streams run 20 to 40 jobs a seed over every mode, order, vendor
profile, flag and page length, with random back-pressure, host readback,
aborts and resets (`doc/test_plan.rst`, section 2.1).

## Measured results

The figures below were measured by the make target named with each. Top-level
figures are the worst over the 73 runs of `dv/tests/top_tests.txt`.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Last data beat to first command entry of the next level, every order and page length | at most 16 cycles | 2 cycles (5,702 level changes in the streams) | `make test-top` |
| Input stall cycles at 8 bytes per clock, every cell in one bin included | 0 | 0 | `make test-top` |
| Abort to engine idle, at every abort point and at random points | at most 32 cycles | 12 cycles | `make test-top` |
| LLR error against the NumPy log2 ratio, counts up to 2^32 | at most 1/16 | 0.0020 | `make test-llr` |
| log2 converter error, counts up to 2^40 | | 0.00008 | `make test-llr` |
| DOUT hold cycles after a job's first read, classified multi-page job | 0 | 0 | `make test-top` |
| Setup slack at 64 MHz, worst unit, slow corner (1.08 V, 125 C) | 0 or more | +1.671 ns | `make pnr` |
| Hold slack, worst unit, slow corner | 0 or more | +0.344 ns | `make pnr` |
| Setup slack at 64 MHz, worst unit, fast corner (1.32 V, -40 C) | 0 or more | +4.340 ns | `make pnr` |
| Hold slack, worst unit, fast corner | 0 or more | +0.165 ns | `make pnr` |
| Unrouted nets and router DRC violations, every unit | 0 | 0 and 0 | `make pnr` |
| Cells of the full-size block, SRAM macros, macro area | | 138,608, 50, 7.05 mm² | `make synth` |
| Setup slack of the full-size block by the layout estimate, slow corner | | +1.40 ns | `make synth` |
| Line and branch coverage of the RTL | 90% | 99.2% and 99.7% | `make coverage` |
| Cover points of the test plan hit | all | 109 of 109 | `make coverage` |
| Mutant rows killed, proved equivalent or waived | every row, at most 2 waived | 30 of 30 (23 killed, 5 equivalent, 2 waived) | `make mutants` |

## Layout

The full-size block is 138,608 cells, so `make pnr` lays it out unit by unit,
with the stock OpenROAD-flow-scripts on IHP SG13G2, from one configuration
(`syn/layout/config.mk`) and one set of constraints (`syn/layout/ryg_rls.sdc`)
at 64 MHz, with separate minimum and maximum delays on every port. The units
are the registers, the job queue, the sequencer, the sweep controller, the
histogram RAM, the reference fetch, the LLR unit and the result writer, the
eight parts of the delta engine, and the whole delta engine once more on one
die with its 32 SRAM macros. Every unit is laid out at its full size. All 17
pass at the slow and fast corners with every net routed and no router DRC
violation, and `make equiv` proves each routed netlist equal to its RTL.
`syn/README.rst`, section 5, gives the figures of every unit.

## Known issues

Each line gives an open issue and its reason.

- The full-size top is not laid out in one piece, so the wiring between the
  units and the reset synchronizer of `ryg_rls_top` are timed only through the
  port budgets of each unit. The PDK's own DRC and LVS decks are not run.
- The block uses 50 SRAM macros and 7.05 mm² of macro area, against about 24
  macros and 4.4 mm² in the original budget, because the page state holds three
  bits and the class map two bits per cell.
- With ideal clocks and unbuffered fan-out, the sweep controller's reference
  address plus its stride meets 64 MHz in synthesis by 0.07 ns only, and it
  has missed by up to 0.53 ns in builds that differed only elsewhere. The
  sweep controller meets timing in layout with 4.08 ns to spare.
- Back-to-back reads of odd-length pages, and pages under 16 beats, delay the
  next DOUT by a few cycles. The PHY is never stalled.
- The block does not check the template programming rules of the
  specification (one DOUT per page-read template, encodable offset limits).
- Some proofs are bounded: the delta engine's FIFO room (15 cycles from reset)
  and the writer's WLAST count (18 cycles). The abort proof covers the sweep
  controller with the delta engine, sequencer and histogram update path
  assumed quiet within 23 cycles (`dv/formal/README.rst`).
- Relaxing the delta engine's credit lag limit from 2 to 7 queued beats was
  caught neither by its proof nor by simulation, so the margin of that limit is
  not known.
- Verilator 5.052 does not fail a concurrent assertion whose antecedent holds a
  `##1` and whose consequent is an `||` of terms. Such checker properties are
  checked only in the team simulator's runs.
- The same-cycle meetings of a host release with a set becoming HELD, and of
  RESUME with a halt, are checked in the unit testbenches only.
- The random streams do not compare bins read during a sweep, do not judge
  counters in segments with an abort, and draw no PHY or AXI errors, which the
  directed tests cover.
- The gate-level runs use zero delay, and the SRAM models give read data at
  the clock edge rather than 5 to 9 ns after it.
