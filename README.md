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
make lint     # Verilator -Wall, slang and Verible on the design and checkers
make elab     # synthesis reads the design: no latch, loop, undriven or multiply driven net
make test     # unit tests, reference model checks, die model check, top-level tests
```

`.ci/run` installs the packages it needs and runs the three targets. The
commands of the team's synthesis and simulation tools are in `tools/`, whose
README gives their versions and which tool runs each step.

## Measured results

The figures below were measured by the make target named with each.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Last data beat to first command entry of the next level | at most 16 cycles | 1 cycle | `make test-top` |
| Input stall cycles at 8 bytes per clock, every cell in one bin | 0 | 0 | `make test-top` |
| Abort to engine idle | at most 32 cycles | 8 cycles | `make test-top` |
| LLR error against the NumPy log2 ratio, counts up to 2^32 | at most 1/16 | 0.0021 | `make test-llr` |
| log2 converter error, counts up to 2^40 | | 0.00008 | `make test-llr` |
| LLR pass of a 256-level job | | 1,034 cycles | `make test-llr` |
| DOUT hold cycles after a job's first read, classified multi-page job | 0 | 0 | `make test-top` |

## Known issues

The top-level tests that fail on the design as it stands are listed with
their reasons in `dv/top/known_issues.txt`.
