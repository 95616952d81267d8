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
a review of the specification after those changes added rows 18 to 26. Rows
27 to 33 were found later, by the random streams with PHY and AXI errors, by
directed tests of errors that meet other requests, and by a study of the delta
engine's read credit. Rows 34 to 38 were found in the released design, by
cases worked at its ports and at the unit boundaries of its layout. The table
below gives each case, its severity, the
change made, and the test or run that covers it.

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
   * - 27
     - A chain of DOUTs, each accepted while the PHY had left the previous burst short, with class maps on. The words prefetched for the missing pairs hold up the next read, and the 8-entry beat FIFO overflows. No credit lag limit alone prevents it, and at a limit of 0 the FIFO still reaches 7 entries.
     - high
     - Read credit waits until the last burst has ended and, after a length error, until the stop. The FIFO then holds at most CreditLagMax + 2 beats, and any lag limit up to 5 leaves room. The limit stays at 2.
     - ``test-delta`` (``tb_delta_credit``: cut chain, early ends, long and short pages), the delta engine checker (``a_credit_no_burst``, ``a_beat_fifo_level``) and the delta beat proof (``p_credit_idle``, ``p_credit_error``).
   * - 28
     - A job stopped by a PHY or map read error before its set's clear had finished leaves bins of an earlier job in the set, because every stop cancelled the clear.
     - medium
     - Only an abort cancels the clear. After an error the clear runs to its end before the set is drained.
     - Top-level ``random_stream_errors`` seeds 26 and 123, ``test-hist``, and the histogram proof (``p_clear_runs``).
   * - 29
     - A stall counted while WATCHDOG was 0 makes a later non-zero WATCHDOG expire at once.
     - low
     - The count stays at zero while WATCHDOG is 0.
     - Top-level ``watchdog_zero``, ``test-seq``.
   * - 30
     - CNT_READS, CNT_PAGES, CNT_STRAY and a job's own reads_done and pages_done had no stated value when a read meets an abort or an error flush, so software could not reconcile them.
     - medium
     - The interface specification, section 4.5, decides each read by the cycles from its last beat to the flush cycle, and the counters grow with the jobs' own counts.
     - Top-level ``counters_abort``, ``counters_abort_random``, ``counters_errors``, ``counters_stray``, and the counter checks of every random stream.
   * - 31
     - The set of a failed job, and a job that fails while it waits for a set, had no stated outcome.
     - low
     - The set moves as at any job end and holds the completed reads. A job that ends before it acquired a set completes with set_used clear.
     - Top-level ``map_decode_error_held`` and ``error_while_sets_held``.
   * - 32
     - A map read error on a beat drained after the job has ended, and a write response that meets the forming of the job record, had no stated outcome.
     - low
     - The late read error is ignored. The record may show OK or AXI_WRITE_ERROR, and the completion holds the final status.
     - Top-level ``phy_error_before_map_error`` and ``page_write_error_llr``.
   * - 33
     - The behavioural array of the single-port RAM wrapper, with a depth of 1,280 entries, can be read past its end, which gives X in simulation and any value in a netlist.
     - low
     - The array spans every address, and an address past the depth writes nothing and reads zero. A bound checker asserts that every access stays below the depth.
     - ``a_addr_in_range`` of ``ryg_ram_1p_chk`` in every top-level run of both blocks, and ``make elab``, which no longer warns.
   * - 34
     - Any job that writes results, with an AXI slave that holds AWREADY low until it has seen WVALID of the burst, which AXI4 allows. The writer presents W beats only against accepted AW bursts, so AWVALID stays high, WVALID never rises and the block hangs.
     - high
     - A burst's W beats leave the buffer from the cycle after its AW is loaded, in AW order, without waiting for AWREADY.
     - Top-level ``axi_aw_waits_for_w`` and ``axi_w_waits_for_aw``, ``test-writer`` (slaves that wait for WVALID, WLAST or AWVALID), the writer checker (``a_credit_owed``) and the result writer proof.
   * - 35
     - A job aborted after its first level change leaves a restore pending. The next job's level uses another offset encoding, and its start template's DIN_OFFSET carries offset 0 in the restored level's encoding.
     - medium
     - The start template takes its offset byte from the job's own level, and the restore's templates from the restored level.
     - Top-level ``restore_start_template`` and ``restore_start_template_pairs``, ``test-seq`` (restore between offset binary and two's complement levels).
   * - 36
     - A DOUT whose first beat comes WATCHDOG - 1 stalled cycles after its transfer ends the job with PHY_TIMEOUT, because the cycle of each beat was counted as stalled.
     - medium
     - The watchdog counts exactly the stalled cycles of the interface specification, section 8.3, and drops an expiry in a cycle that had a beat.
     - Top-level ``watchdog_first_beat``, ``test-seq`` (first beat, beat gaps and refused entries of WATCHDOG - 1 and WATCHDOG cycles), the sequencer checker (``a_watchdog_count``).
   * - 37
     - CMD.ABORT written back to back, or in the flush cycle of a PHY or map read error, flushes the PHY twice. A later abort that rightly flushes again while the job's completion is pending fails the top checker.
     - medium
     - An abort that arrives in a flush cycle is served by that flush. The top checker allows a further flush only for an abort that finds a job active or queued after the earlier flush.
     - Top-level ``abort_pair_back_to_back``, ``abort_pair_late``, ``abort_in_error_flush``, ``test-sweep``, the sweep controller checker (``a_flush_request_spacing``) and the top checker.
   * - 38
     - A path from a flop in one unit through its output port into another unit passes both unit layouts with 30% of the period reserved at each port, about 20 ns in all against 15.6 ns.
     - medium
     - The output and input delays of every boundary between units add up to one period, each share set by the logic on the driving side (``syn/README.rst``, section 5.2).
     - ``make pnr`` of all 17 units at both corners.

3. Read-retry sequencer
=======================

3.1 Result
----------

The plan of the read-retry sequencer was reviewed before its design work by a
reviewer who had only the requirements, the plan and the RLS's PHY and
command-table sections. The reviewer found sound a 4-bit soft state per cell,
regions that match the RLS's for monotonic cells, and a centre-bit LLR that
needs neither polarity nor the page's level count. The soft buffer keeps one
beat per cycle with two-beat words, the verdict-to-retry path takes about 10
cycles with the tables in flops, abort reaches idle within 32 cycles, and
credits taken at the data-out let four dies sense with two consumer slots.

3.2 Findings
------------

The findings and their coverage are listed below. The tests are top-level runs
of ``make test-rrs-top`` unless a unit test is named.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Abort 200 cycles after die 0's array read. The next request on die 0
       writes its level changes and array read to a die still sensing, which
       ignores them, and its data-out returns the aborted request's row. The
       same after a DIE_TIMEOUT, a PHY error, a flush that cut a template, and
       a reset. RESTORE skipped invalid cache entries.
     - high
     - A die of unknown state gets status polls only until ready, then a full
       level write. RESTORE polls first and writes every level that is invalid
       or not zero.
     - ``r1_unknown_die_after_abort``, ``r1_unknown_die_after_reset``,
       ``s5_unknown_die_poll_error``, ``restore_after_abort``,
       ``reset_mid_delivery``.
   * - R2
     - Two level-change templates per read. A younger request writes level 1,
       then an older one's failing verdict arrives and it takes the die, writes
       both levels and reads. The younger one then skips level 1 and reads at
       the other's offset.
     - high
     - A die is owned from the first entry of a read to the last beat of its
       data-out, and the cache is compared when the owner is picked.
     - ``r2_two_contexts_one_die`` with the applied offsets of every read
       checked, and the ownership checker of the testbench on every run.
   * - R3
     - One soft buffer. A younger request holds it between soft reads while an
       older one needs a buffer, is the oldest waiting request, cannot start,
       and the holder is never picked again. Two dies deadlock the same way on
       two buffers.
     - high
     - A request waiting for a buffer is not a candidate, a buffer holder goes
       first on its die, and a buffer is taken when the first soft read is
       picked.
     - ``r3_soft_buffer_deadlock``, ``soft_buffers_taken``, the protocol model
       of ``make model``.
   * - R4
     - A data-out cut by a flush before its DOUT took a second credit on
       restart, an abort in that window leaked a credit, a reset of the block
       alone left the consumer with a half-filled slot, and a late verdict
       completed the next request in the same context.
     - high
     - One delivery life: credit and tag taken at the data-out and kept across
       restarts, the credit returned when no beat was sent, a closing aborted
       beat otherwise, tags reserved until their verdict, credits only from
       grants, and ``llr_link_up`` low in reset.
     - ``r4_credit_tag_life``, ``verdict_timeout`` (with its late verdict),
       ``reset_mid_delivery``, ``s3_abort_window_credit``.
   * - R5
     - Soft reads at the clamps (min -64, max +63, centre +60, step 6). Reads
       4 to 6 all clamp to +63, so cells of regions 4 to 6 look like region 7
       and get the strongest LLR.
     - medium
     - The soft centre is clamped so the seven offsets are distinct and inside
       the range, SOFT_RANGE ends a request whose range is too narrow, and a
       cell that differs on both sides is noisy and gets LLR 0.
     - ``r5_soft_clamps_noisy``, ``soft_range_narrow_level``,
       ``offsets_at_clamps``, ``test-rrs-levels``, ``test-rrs-soft``.
   * - R6
     - Two requests of one group on two dies. One passes at step 1 and writes
       the history while the other runs, so the other skips step 1.
     - low
     - The history step is latched when a request is accepted.
     - ``r6_history_latched``, ``test-rrs-intake``.
   * - R7
     - An LLR table entry of -32,768 negated in 16 bits stays -32,768 and
       flips sign.
     - low
     - Negation saturates.
     - ``r7_llr_saturation``, ``test-rrs-regs``.

3.3 Review of the specification
-------------------------------

The specification departs from the plan in a few places: one channel
operation is in progress at a time, a read's level changes and array read go
out back to back, restore runs per die and mode, and a flush makes the die of
a cut operation unknown. It was reviewed in the same way by a reviewer with
only the requirements, the plan and the specification, and the protocol models
of ``make model`` were run against it. The findings below changed the
specification. The reviewer recomputed the budgets and found them sound: about
9 cycles from a DOUT's last beat to the next template, about 9 from a failing
verdict to the retry, 16 at most from an abort to idle with the flush at its
8-cycle limit, and the soft buffer's port fully used at one read and one
write per two-beat word.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A healthy delivery of die 0 is cut after its first beat by the flush
       of die 1's status fail, and reruns under its old credit and tag while
       the consumer still holds them, so the count exceeds the slots.
     - high
     - A cut delivery that sent a beat ends on the stream, and its rerun
       takes a new credit and tag. The cut delivery's verdict is late.
     - Protocol model (``CUT_DELIVERY_RENEWS``). ``s1_cut_delivery_new_life``
       fails as a known issue, because the die model cannot be cut after a
       beat.
   * - S2
     - A soft update read cut after some beats reruns, and its beats update
       the soft state twice.
     - high
     - A soft read cut after a beat restarts the soft attempt at read 3.
     - Protocol model (``CUT_SOFT_RESTARTS``), ``s2_cut_soft_read_restarts``
       (known issue, as S1).
   * - S3
     - The credit of a delivery whose first beats arrive between CMD.ABORT
       and its flush goes back to the count while its beats still go out.
     - high
     - A beat sent is judged at the flush cycle, and such a delivery keeps
       its tag and its credit stays with the consumer.
     - ``s3_abort_window_credit`` (two seeds), ``random_stream_abort``.
   * - S4
     - A poll's DOUT is flushed before its status beat, the die stays known
       and owned, and no timer runs, so the request hangs.
     - high
     - A poll or data-out is in progress until its burst ends, and a flush
       makes its die unknown.
     - ``s4_flushed_poll``.
   * - S5
     - A poll of a die of unknown state has an error, nobody owns the die,
       and the poll repeats forever.
     - high
     - Such an error ends every request waiting for the die.
     - ``s5_unknown_die_poll_error``, ``random_stream_errors``.
   * - S6
     - Two levels share a template with DIN_OFFSET. A read that changes only
       the higher level names it, and DIN_OFFSET writes its offset into the
       lower level's byte.
     - high
     - The named level is the lowest level pointing at the template.
     - ``s6_named_level_shared_template``, ``test-rrs-levels``.
   * - S7
     - An unprogrammed poll or data-out template has no DOUT, so no burst
       comes and the channel stops.
     - high
     - Such a template ends its request with PHY_TIMEOUT at once.
     - ``s7_template_without_dout``, ``test-rrs-cmd``.
   * - S8
     - An owned die becomes unknown and its next poll shows ready and fail.
       The rules for owned and unknown dies disagree.
     - medium
     - A ready-and-fail poll of an owned die ends the owner with STATUS_FAIL.
     - ``s8_ready_fail_unknown_owned``.
   * - S9
     - A delivery with a length error could send one beat more than the
       codeword, overrunning the consumer's slot.
     - medium
     - The closing beat takes the place of the beat that broke the rule.
     - ``s9_length_error_closing_beat``, ``phy_length_early``,
       ``phy_length_late``.
   * - S10
     - Tables written during a soft attempt can make two soft reads equal.
     - medium
     - A read takes the tables as they are when it is picked, and the
       specification says so.
     - ``random_stream_table_writes``.
   * - S11
     - An LLR table write just before a delivery's DOUT has no defined
       outcome.
     - medium
     - The scaled values follow a write within two cycles, and a write
       within three cycles of the DOUT may or may not reach it.
     - ``test-rrs-regs``, ``random_stream_table_writes``.
   * - S12
     - hard_limit 0 with soft enabled still made a hard read first.
     - medium
     - The soft attempt comes first, or SOFT_RANGE at once.
     - ``s12_hard_limit_zero_soft``.
   * - S13
     - CMD.ABORT in the cycle a request transfers had no outcome.
     - medium
     - The request is accepted and completes ABORTED.
     - ``s13_abort_meets_request``.
   * - S14
     - A level-change template ending in a WAIT longer than WATCHDOG ends a
       healthy request with PHY_TIMEOUT.
     - low
     - WATCHDOG must exceed the longest WAIT, a programming rule.
     - Not covered by a test, because the block does not check it.
   * - M1
     - A PHY error reaches the scheduler after its request has completed with
       DIE_TIMEOUT and a new request took the context, which is then ended.
     - high
     - An error ends only the request it names. The first event that ends a
       request sets its status.
     - Protocol model, ``m3_error_after_completion`` (the meeting of the
       error with the completion; the exact order of the model's trace did
       not occur in the runs).
   * - M2
     - A pick in the cycle that requests a flush, or in the flush cycle,
       issues an operation that the level unit drops, and the scheduler waits
       forever.
     - high
     - No pick in a flush-request or flush cycle.
     - Pipeline model (``FLUSH_STALLS_PICK``), ``m4_abort_meets_pick``,
       ``random_stream_abort``.

3.4 Faults found in the design
------------------------------

The faults below were found in the built design, by cases worked at its
ports. Both changed the RTL only.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A passing verdict VERDICT_TIMEOUT - 2 cycles after ``llr_last`` completes the request with VERDICT_TIMEOUT, and a verdict one cycle before ``llr_last`` is matched rather than stray, because the delivery was taken to end at the last PHY beat.
     - high
     - A delivery ends in the cycle its last or closing LLR beat is sent. Its tag is marked ended and the verdict timer loaded then.
     - ``delivery_end_verdict_window``, ``delivery_end_verdict_window_soft``, ``delivery_end_early_verdict``, ``verdict_timeout``, ``test-rrs-sched``, the scheduler checker (``a_match_after_last``).
   * - D2
     - After CMD.RESTORE has written every level of a die of unknown state at offset 0, the die's first read at offset 0 writes its levels again.
     - low
     - The level cache alone decides a read's level changes. A die made known by a poll has an invalid cache.
     - ``restore_levels_after_reset``, ``restore_levels_after_abort``, ``test-rrs-sched``, ``test-rrs-levels``.
