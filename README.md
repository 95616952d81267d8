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

The specification is `doc/interface.rst`, the unit structure
`doc/microarchitecture.rst`, and the review of the plan
`doc/design_review.rst`. Software sees the block through `sw/ryg_rls_regs.h`.

## Building and testing

```
make lint        # Verilator -Wall, slang and Verible on the design and checkers
make elab        # synthesis reads the design: no latch, loop, undriven or multiply driven net
make test        # unit tests, reference model checks, die model check, top-level tests
make formal      # SymbiYosys proofs of the FIFO, job queue, histogram sets and registers
make formal-sim  # the same properties as concurrent assertions in simulation
make mutants     # the mutant rows of the units listed in dv/mutants/mutants.mk
make coverage    # line, branch and cover point coverage (outside continuous integration)
make synth       # full-size synthesis with the SRAM macros, timed at 64 MHz
```

`.ci/run` installs the packages it needs and runs lint, elab, test, formal,
formal-sim and mutants. The commands of the team's synthesis and simulation
tools are in `tools/`, whose README gives their versions and which tool runs
each step.

## Measured results

The figures below were measured by the make target named with each.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Last data beat to first command entry of the next level | at most 16 cycles | 1 cycle | `make test-top` |
| Input stall cycles at 8 bytes per clock, every cell in one bin | 0 | 0 | `make test-top` |
| Abort to engine idle, at a DOUT, level change, set clear, LLR pass, map fetch and AXI burst | at most 32 cycles | 6 to 12 cycles | `make test-top` |
| LLR error against the NumPy log2 ratio, counts up to 2^32 | at most 1/16 | 0.0021 | `make test-llr` |
| log2 converter error, counts up to 2^40 | | 0.00008 | `make test-llr` |
| DOUT hold cycles after a job's first read, classified multi-page job | 0 | 0 | `make test-top` |
| Setup slack at 64 MHz, slow corner, layout estimate | 0 or more | +0.40 ns | `make synth` |
| Cells, SRAM macros, macro area | | 139,390, 50, 7.05 mm² | `make synth` |
| Line and branch coverage of the RTL | 90% | 98.6% and 99.6% | `make coverage` |

## Known issues

Each line gives an open issue and its reason.

- Seven mutant rows survive (M07, M08, M09 in the sweep controller, M15 in the
  delta engine, M23 in the LLR unit, M26 and M27 in the writer), so the rows of
  those units are not yet run in continuous integration (`dv/mutants/README.rst`).
- `make coverage` fails because three cover points of the test plan are not
  hit (eight write bursts outstanding, a release meeting a set becoming HELD,
  RESUME meeting a halt), and it is not yet part of continuous integration
  (`dv/coverage/README.rst`).
- With ideal clocks and unbuffered fan-out, four paths miss 64 MHz (fetch load
  address, LLR region sums, writer record address, LLR window difference), and
  the layout estimate meets it. `make pnr` is not built yet (`syn/README.rst`).
- The block uses 50 SRAM macros and 7.05 mm² of macro area, against about 24
  macros and 4.4 mm² in the original budget, because the page state holds three
  bits and the class map two bits per cell.
- Back-to-back reads of odd-length pages, and pages under 16 beats, delay the
  next DOUT by a few cycles. The PHY is never stalled.
- The top-level tests run under Verilator in continuous integration. The team
  simulator's build of the same harness (`make test-top-sim`) has not been run.
- The block does not check the template programming rules of the
  specification (one DOUT per page-read template, encodable offset limits).
