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
second reading of the plan against the requirements added rows 13 to 17, and
a review of the specification after those changes added rows 18 to 26. The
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
     - Top-level ``window_pages`` (records checked one by one on every page), delta engine unit test ``test-delta`` (multi-page windows).
   * - 2
     - Descending +10, +9, +8, +7 with a cell reading N, C, N, N lands above
       range, while ascending bins it at +9.
     - high
     - Descending bins a cell at the previous level at the first level where
       it stops conducting after having conducted. The window record is the
       lowest conducting level in both orders.
     - Top-level ``non_monotonic_descending``, ``non_monotonic_ascending`` and ``orders_agree``, ``test-delta`` non-monotonic cases.
   * - 3
     - Job 2 starts at job 1's last code after job 1 restored offset 0. No
       level change is issued, so job 2's first level is read at offset 0.
     - medium
     - The level change is always issued before the first read of a job.
     - Top-level ``back_to_back`` (applied offset checked on every read).
   * - 4
     - A one-level job with dump and LLR moves its set to DRAIN before the
       read-modify-write lands, so the dump reads zeros.
     - medium
     - FILL to DRAIN only when the update path is idle, asserted in the
       sweep controller's checker.
     - Top-level ``one_read``, and the sweep controller checker, which asserts that a set is drained only with the update path idle.
   * - 5
     - A bisecting job acquires and clears a set that the host still reads,
       or waits for ever while both sets are HELD.
     - medium
     - Bisecting jobs neither acquire nor fill a set. Acquisition takes the
       least recently filled FREE set.
     - Top-level ``bisect_queued`` and ``set_wait``.
   * - 6
     - Both contexts in one single-port 512 x 32 bank cannot stream at one bin
       per cycle for the LLR pass.
     - low
     - Each set is one 256 x 64 bank with A and B in one word.
     - ``test-llr``, which measures 1,042 cycles for the LLR pass of a 256-level job.
   * - 7
     - One level per page with the window on. A single window RAM must finish
       its 2,560-beat dump before the next page's DOUT, so DOUT is held by at
       least 840 cycles a page.
     - high
     - Two window record buffers.
     - Top-level ``window_pages``, and ``classify_dout_hold``, which measures the DOUT hold cycles with a responsive slave.
   * - 8
     - Classification on, one level per page. A single class RAM must reload
       between pages, so DOUT is held by at least 840 cycles a page.
     - high
     - Two class map buffers, the next page's map loading during the sweep.
     - Top-level ``classify_dout_hold`` (no DOUT hold after a job's first read).
   * - 9
     - Abort with 8 jobs queued and 8 unread completions. ABORTED and 8
       FLUSHED do not fit, and orphan R beats of a cut-off fetch fill the next
       job's map.
     - medium
     - A completion slot is reserved per accepted descriptor, completions are
       posted in queue order, and the fetch drains issued bursts under AXI
       busy.
     - Top-level ``abort_full`` and ``completion_slots``, ``random_stream_abort`` (aborts at random points with the completion FIFO full), ``test-regs`` abort cases, ``test-fetch`` stop in mid-fetch, and the job queue proof of ``make formal``.
   * - 10
     - A job aborted at -5, or ended by a PHY or AXI read error, leaves the
       die at -5, and a later job on that level reads shifted data with
       status OK.
     - medium
     - A non-OK exit leaves a pending restore that runs before the next job.
       After a reset, software restores the offsets.
     - Top-level ``phy_timeout``, ``axi_read_error`` and ``restore_timeout`` (applied offsets checked on every read).
   * - 11
     - Block reset during an AXI burst or a fetch. The slave was not reset,
       so the next job's W beats finish the old burst.
     - high
     - ``rst_n`` also resets the AXI port and the interconnect is reset with
       it. The PHY is not, and the block flushes it while in reset.
     - Top-level ``reset_in_dout``, ``reset_in_axi``, ``reset_apb_wait`` and ``random_stream_reset`` (resets at random points, each followed by an access in the first cycle after it).
   * - 12
     - Descending +10, 0, -10. At the last read, cells that stop conducting
       and cells still conducting need two bins, but one count per class was
       kept.
     - medium
     - Both groups are counted at the last read and the histogram takes two
       updates.
     - Top-level ``erased_descending``, ``test-delta`` erased and last-level cases.
   * - 13
     - A classified sweep over all codes with empty bins below the lower
       state. The moving sum is zero at the lowest levels, so the valley is
       reported at -127 and every LLR is 0.
     - high
     - The valley is searched only between the peaks of A and B. LLR requests
       without classification are rejected.
     - ``test-model`` and ``test-llr`` (the case with empty bins below the lower state), top-level classified tests.
   * - 14
     - A TLC page read with R2, R4 and R6 while R4 is swept. Cells of states
       S6 and S7 conduct at the first read, and a one-bit class map must put
       them in A or B, so the LLR of the lowest region is wrong by more than
       6.
     - high
     - Two class bits per cell with a code for cells outside both states,
       counted apart from contexts A and B.
     - Top-level ``classify_tlc``, whose class maps mark cells of other states as class 2 and 3.
   * - 15
     - Job A is aborted at +40 on target 0 and job B, for target 1, is
       flushed. B's pending restore replaces A's, so target 0 keeps +40.
     - high
     - The pending restore is set by a job's first level change and cleared
       only by a completed restore. Jobs that never changed a level leave it
       alone.
     - ``test-seq`` pending-restore cases.
   * - 16
     - An abort during tR while DOUT is presented and not accepted. The
       flush ends WAIT_RB and the PHY then starts a burst from a busy die.
     - medium
     - A flush cancels the presented entry, and ``phy_cmd_valid`` is low in
       the flush cycle.
     - ``test-seq`` stop during WAIT_RB with a DOUT presented.
   * - 17
     - Descending, step 1, repeat 2. A cell conducts in both reads at 11,
       only in the second read at 10 and never at 9, and is binned at 11
       instead of 10.
     - medium
     - Descending decides after the last repeat of a level whether any repeat
       conducted, with three state bits per cell.
     - ``test-delta`` and ``test-model`` descending repeat case.
   * - 18
     - An abort removes 7 queued jobs while 8 completions are unread. Their FLUSHED entries wait for the active job, the full check counts nothing for them, and 7 more pushes are accepted, so a later completion has no slot.
     - high
     - Pending FLUSHED entries count against the 16 slots.
     - ``test-regs`` reservation and random queue cases.
   * - 19
     - An abort in the cycle a job leaves the queue. The job is both flushed and run, or completes after its successors' FLUSHED entries.
     - high
     - No job leaves the queue in an abort cycle, so it is FLUSHED.
     - ``test-regs`` abort in the cycle of an offer.
   * - 20
     - After an abort, software loads another vendor's tables, and the pending restore sends the wrong sequence to the old die. A dead die's restore halts every later job.
     - high
     - Tables are locked while a restore is pending, STATUS shows it, and a command discards it.
     - Top-level ``restore_timeout`` and ``discard_restore``, ``test-regs`` and ``test-seq`` discard cases.
   * - 21
     - The job end reaches the writer before the last page's window dump request, so the completion is posted before the dump is written.
     - high
     - The delta engine is not idle while a dump request waits for the writer, and the sweep controller waits for idle.
     - Top-level ``window_pages``, ``test-writer``.
   * - 22
     - Entries transfer between an abort or error and the flush, and the delay was not stated.
     - medium
     - The flush follows within 8 cycles, and an entry transferred in a stop cycle counts.
     - Top-level ``phy_length_early``, ``phy_length_late`` and ``abort_full`` measure the delay.
   * - 23
     - Status precedence between errors, aborts and write errors was open, and the job record could disagree with the completion.
     - medium
     - The first sweep error decides, an abort overrides, a write error replaces only OK, and the record holds the status known when formed.
     - ``test-sweep`` error cases, top-level ``axi_write_error``.
   * - 24
     - A reference read error, and a timeout in a job's own end restore, had no stated outcome.
     - medium
     - Both end the job like a PHY error, and a restore timeout halts the queue.
     - Top-level ``axi_read_error`` and ``restore_timeout``.
   * - 25
     - A page-read template without exactly one DOUT, or a template without END, hangs or bins cells twice.
     - medium
     - Stated as programming rules, and a walk ends after 128 entries.
     - ``test-seq`` wrap and walk-length cases.
   * - 26
     - An offset that the level's encoding cannot represent (-128 in an 8-bit sign-magnitude field) passes the descriptor checks and is read at another offset.
     - medium
     - Stated as a programming rule for the level table's limits.
     - Not covered by a test, because the block does not check it.
