.. =============================================================================
.. design_review.rst
.. Faults found in the plan and the tests that cover them
.. =============================================================================

=============================
Rayong-RLS design review
=============================

1. Result
=========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it, recomputed
its budgets, and reported only faults they could show with a failing case. A
second reading of the plan against the requirements added rows 13 to 17. The
table below gives each case, its severity, the change made, and the test or
run that covers it.

The reviewers found the budgets sound. The gap from the last beat of a read to
the next level's first entry comes to about 10 to 11 cycles, the page-state
RAM keeps one beat per cycle with one read and one write per two-beat word,
the log2 scheme is well inside 1/16 with 16 ROM entries, 40-bit region sums
cannot wrap, and every SRAM output is registered.

2. Findings
===========

The findings and their coverage are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A two-page ascending job with the window on. A cell binned and flipped
       on page 1 never conducts on page 2, so page 2's dump still shows page
       1's record, or X after power-up.
     - high
     - The first read of every page writes every window record whole, with a
       defined code for cells that do not conduct.
     - not yet covered
   * - 2
     - Descending +10, +9, +8, +7 with a cell reading N, C, N, N lands above
       range, while ascending bins it at +9.
     - high
     - Descending bins a cell at the previous level at the first level where
       it stops conducting after having conducted. The window record is the
       lowest conducting level in both orders.
     - not yet covered
   * - 3
     - Job 2 starts at job 1's last code after job 1 restored offset 0. No
       level change is issued, so job 2's first level is read at offset 0.
     - medium
     - The level change is always issued before the first read of a job.
     - not yet covered
   * - 4
     - A one-level job with dump and LLR moves its set to DRAIN before the
       read-modify-write lands, so the dump reads zeros.
     - medium
     - FILL to DRAIN only when the update path is idle, asserted in the
       sweep controller's checker.
     - not yet covered
   * - 5
     - A bisecting job acquires and clears a set that the host still reads,
       or waits for ever while both sets are HELD.
     - medium
     - Bisecting jobs neither acquire nor fill a set. Acquisition takes the
       least recently filled FREE set.
     - not yet covered
   * - 6
     - Both contexts in one single-port 512 x 32 bank cannot stream at one bin
       per cycle for the LLR pass.
     - low
     - Each set is one 256 x 64 bank with A and B in one word.
     - not yet covered
   * - 7
     - One level per page with the window on. A single window RAM must finish
       its 2,560-beat dump before the next page's DOUT, so DOUT is held by at
       least 840 cycles a page.
     - high
     - Two window record buffers.
     - not yet covered
   * - 8
     - Classification on, one level per page. A single class RAM must reload
       between pages, so DOUT is held by at least 840 cycles a page.
     - high
     - Two class map buffers, the next page's map loading during the sweep.
     - not yet covered
   * - 9
     - Abort with 8 jobs queued and 8 unread completions. ABORTED and 8
       FLUSHED do not fit, and orphan R beats of a cut-off fetch fill the next
       job's map.
     - medium
     - A completion slot is reserved per accepted descriptor, completions are
       posted in queue order, and the fetch drains issued bursts under AXI
       busy.
     - not yet covered
   * - 10
     - A job aborted at -5, or ended by a PHY or AXI read error, leaves the
       die at -5, and a later job on that level reads shifted data with
       status OK.
     - medium
     - A non-OK exit leaves a pending restore that runs before the next job.
       After a reset, software restores the offsets.
     - not yet covered
   * - 11
     - Block reset during an AXI burst or a fetch. The slave was not reset,
       so the next job's W beats finish the old burst.
     - high
     - ``rst_n`` also resets the AXI port and the interconnect is reset with
       it. The PHY is not, and the block flushes it while in reset.
     - not yet covered
   * - 12
     - Descending +10, 0, -10. At the last read, cells that stop conducting
       and cells still conducting need two bins, but one count per class was
       kept.
     - medium
     - Both groups are counted at the last read and the histogram takes two
       updates.
     - not yet covered
   * - 13
     - A classified sweep over all codes with empty bins below the lower
       state. The moving sum is zero at the lowest levels, so the valley is
       reported at -127 and every LLR is 0.
     - high
     - The valley is searched only between the peaks of A and B. LLR requests
       without classification are rejected.
     - not yet covered
   * - 14
     - A TLC page read with R2, R4 and R6 while R4 is swept. Cells of states
       S6 and S7 conduct at the first read, and a one-bit class map must put
       them in A or B, so the LLR of the lowest region is wrong by more than
       6.
     - high
     - Two class bits per cell with a code for cells outside both states,
       counted apart from contexts A and B.
     - not yet covered
   * - 15
     - Job A is aborted at +40 on target 0 and job B, for target 1, is
       flushed. B's pending restore replaces A's, so target 0 keeps +40.
     - high
     - The pending restore is set by a job's first level change and cleared
       only by a completed restore. Jobs that never changed a level leave it
       alone.
     - not yet covered
   * - 16
     - An abort during tR while DOUT is presented and not accepted. The
       flush ends WAIT_RB and the PHY then starts a burst from a busy die.
     - medium
     - A flush cancels the presented entry, and ``phy_cmd_valid`` is low in
       the flush cycle.
     - not yet covered
   * - 17
     - Descending, step 1, repeat 2. A cell conducts in both reads at 11,
       only in the second read at 10 and never at 9, and is binned at 11
       instead of 10.
     - medium
     - Descending decides after the last repeat of a level whether any repeat
       conducted, with three state bits per cell.
     - not yet covered
