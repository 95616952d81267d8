.. =============================================================================
.. test_plan.rst
.. Features, tests and cover points of the block
.. =============================================================================

=========================
Rayong-RLS test plan
=========================

1. Verification
===============

The block is verified by self-checking simulation at two levels. The
top-level tests drive the Verilated ``ryg_rls_top`` from a C++ harness with
die, PHY and AXI memory models, and a scoreboard compares every completion,
job record, histogram, window dump and per-read record with the transaction
level reference model. The unit testbenches drive one unit each, in
SystemVerilog, against their own models. Every run has the bound assertion
checkers on.

A feature counts as verified when a listed test passes and the listed cover
points were hit. Cover points are ``cover property`` statements in checkers
bound to the unit whose ports or state they watch (``rtl/chk/cover.f``), so a
hit may come from a top-level test or from a unit testbench. ``make coverage``
runs every top-level test and unit testbench with line, branch and cover point
counting, and fails when a cover point of this plan was not hit.

2. Test levels
==============

The table lists the make targets that run the tests named in this plan. The
top-level tests are the runs of ``dv/tests/top_tests.txt``, each with a fixed
seed, and are named below by their test name.

=================== ======================================================
Target              Bench and scope
=================== ======================================================
``test-top``        Whole block, C++ harness, reference model scoreboard
``test-regs``       Registers and job queue, random and directed accesses
``test-seq``        Command sequencer, template walks, encodings, watchdog
``test-sweep``      Sweep controller, orders, bisecting, aborts, errors
``test-delta``      Page delta engine, binning rules, window, class maps
``test-hist``       Histogram sets, clear, saturation, readback
``test-llr``        Log2 converter and LLR unit against NumPy vectors
``test-fetch``      Reference map fetch, bursts, errors, reset
``test-writer``     Result writer, AXI bursts, responses, abort, reset
=================== ======================================================

2.1 Random job streams
----------------------

The tests ``random_stream``, ``random_stream_abort`` and
``random_stream_reset`` each run 20 to 40 jobs from a fixed seed and check
every job against the reference model. Jobs come in segments of one vendor
profile and cell mode. They draw every level and order, sweeps that end on a
level's limit or pass it by up to one step, starts at -128 and +127, the full
range one code apart, 1 to 16 repeats, 1 to 4 pages, page lengths of 1 to
2,560 beats and every descriptor flag, and about one job in twelve fails a
descriptor check. Each segment draws PHY command back-pressure, DOUT latency,
beat gaps and stray beats, and AXI ready probabilities and latencies.
Completions are popped late, some segments fill all 16 completion slots, and
held sets are read back and released at random times.

The abort and reset streams abort or reset at random points. Each time they
check the 32-cycle abort bound, the flush, the completion order, the pending
restore, the reset values and an access in the first cycle after the event.
In every top-level run, every level change of every sweep order, bisecting
included, must take at most 16 cycles from the last beat to the first entry of
the next level, not counting cycles in which an idle PHY refused the presented
entry, and ``phy_data_ready`` must never be low outside reset.

The test ``random_stream_errors`` runs 60 to 100 jobs with aborts and draws
an error into about six valid jobs in ten, and ``random_stream_reset`` draws
errors into about one in seven. Each segment sets WATCHDOG to 300 to 1,000
cycles. A PHY error is placed on a burst drawn among the reads still queued,
so that it falls on a random job, page and read. It is one of these:

* a burst that stops after a random part of its beats;
* entries refused from a random entry after a DOUT, so that the watchdog
  expires on an entry, or in the restore at the end of the job when that DOUT
  was its last read;
* entries refused from a random entry of the pending restore ahead of a job;
* a last flag on a random earlier beat, or a last beat without it.

Other jobs get SLVERR or DECERR on the write response of a random beat of the
job record, histogram dump, page or read records or window dump, or, when they
classify, on a random beat of a class map. About one error in seven comes with
a write error in the same job.

The error streams let both sets be HELD. A histogram job that will wait for a
set gets, in half of its error draws, a stop that ends the wait: a timeout in
the pending restore, a timeout on one of its own entries before the first
DOUT, or an error on its first page's class map. Such a job completes with no
set, and a release that meets its stop is judged by the completion's
set_used.

The ending of every job is worked out from the PHY and AXI logs. The first
stopping error decides the status, a write error replaces only OK, and the
reference model gives the completion, records and histogram of the reads
completed before the stop (the flush-cycle rule of the interface
specification, section 4.5). For every stopping error the stream checks one
flush cycle within 8 cycles of the event, RESTORE_PEND against the accepted
entries, and that the next job to start runs the pending restore to offset 0
on the pending target and level ahead of its start template. After a restore
timeout it checks STATUS.HALTED, RESTORE_PEND and IRQ_STATUS.HALTED, that no
entry is issued while the queue is halted, and then either CMD.RESUME or an
abort that flushes the queued jobs and leaves the queue halted.

Every stream also reads bins and above-range counts of both sets at random
points while jobs run, and judges every read once the jobs around it have
completed. Each read lies between two STATUS reads, whose completion counts
name the one job that can change a set during the read. A read of a set that
stays in DRAIN, HELD or FREE is compared exactly with the contents that the
model gives for the last job that filled the set. A read of a set in FILL, or
of one that entered or left FILL around it, must not exceed the updates of the
job's reads whose last beat had arrived by the end of the read. Before the
job's first DOUT it may also return the value of the previous fill, and after
it, reads of one bin within one fill never go down. The interface
specification gives no time by which a completed read's update is visible, so
no lower bound is applied. A read is not judged when a completion was posted
around it, or when the set's contents are undefined after a reset or an
aborted fill, and each stream prints its counts per rule and per reason.

At every quiet point, after every abort included, the streams compare the
counters since the last clear. CNT_PAGES must equal the sum of pages_done of
the completions, and CNT_STRAY the beats that the PHY model sent outside a
burst, past a burst's page_beats or in a flush cycle, which also decide
IRQ_STATUS.STRAY. CNT_READS takes the reads of jobs that ran to the end from
the model and those of failed jobs from their job records. For an aborted job
the flush cycle gives an interval by the rule of section 4.5, narrowed by the
pages_done of its completion, and a PHY_LENGTH job keeps the reads before the
beat that broke the length rule. The pages_done of every stopped job is
checked against the same rule.

The streams leave some checks out. When an entry transfers between a stop and
its flush, the pending restore is not judged until the next level change, and
bins read in a filling set are bounded from above only.

3. Features
===========

3.1 Job flow, queue and registers
---------------------------------

The features of the interface specification, sections 4 and 5, are covered
as follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Register map, access errors, CMD       register_errors, test-regs       ``c_table_write_refused``
decode, reads of CMD
Queue of 8 descriptors, OVERFLOW       register_errors, abort_full,     ``c_push_refused_queue``
                                       test-regs
Completion slots reserved per          completion_slots, test-regs      ``c_push_refused_slots``,
descriptor                                                              ``c_queue_full_by_slots``
Completion entry, every status code    invalid_descriptors,             ``c_status_ok``,
                                       phy_timeout, phy_length_early,   ``c_status_invalid``,
                                       phy_length_late,                 ``c_status_aborted``,
                                       axi_write_error, axi_read_error, ``c_status_flushed``,
                                       abort_full, test-regs            ``c_status_phy_timeout``,
                                                                        ``c_status_phy_length``,
                                                                        ``c_status_axi_write_error``,
                                                                        ``c_status_axi_read_error``
Descriptor checks                      invalid_descriptors,             ``c_status_invalid``
                                       offset_limits, test-sweep
Interrupts and counters                stray_and_irq, register_errors,  ``c_irq_clear_meets_event``,
                                       counters_abort,                  ``c_clear_meets_count``
                                       counters_abort_random,
                                       counters_errors, counters_stray,
                                       random streams, test-regs
Halt and resume after a restore        restore_timeout, test-regs       ``c_push_while_halted``,
timeout                                                                 ``c_resume_halted``
====================================== ================================ ====================================

3.2 Sweep orders and binning
----------------------------

The features of the interface specification, section 7, are covered as
follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Ascending, descending and bisecting    slc_sweep_*, orders_agree,       ``c_order_ascending``,
orders                                 bisect_queued, test-sweep        ``c_order_descending``,
                                                                        ``c_order_bisecting``
SLC, MLC, TLC and QLC levels, jobs of  modes_vendors,                   ``c_mode_slc``, ``c_mode_mlc``,
several modes and vendors in one queue modes_vendors_back_to_back,      ``c_mode_tlc``, ``c_mode_qlc``
                                       classify_*
1 to 256 levels, 1 to 16 repeats       one_read, slc_sweep_l256_*,      ``c_levels_one``,
                                       test-sweep                       ``c_levels_256``,
                                                                        ``c_repeat_16``,
                                                                        ``c_repeat_read``
Level change only when the offset      slc_sweep_l1_r3_p3_b2560,        ``c_level_kept``,
changes, and before the first read     back_to_back, test-seq           ``c_job_start_same_offset``
of every job
Row of page p modulo 2^24              slc_sweep_*                      ``c_row_wrap``
Binning of both orders, above-range    orders_agree, erased_*,          ``c_above_range``,
counts                                 non_monotonic_*, test-delta      ``c_descending_last_split``
Per-read counts, flip-backs and        non_monotonic_*, window_pages,   ``c_flip_back``, ``c_toggle``
toggles                                test-delta
Bisecting search and result            bisect_queued,                   ``c_bisect_found``,
                                       modes_vendors_back_to_back,      ``c_bisect_not_found``
                                       test-sweep
====================================== ================================ ====================================

3.3 Sequencer and command tables
--------------------------------

The features of the interface specification, sections 2.3, 4.7, 6 and 8,
are covered as follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Offset encodings of the vendor         modes_vendors, offset_limits,    ``c_encoding_twos``,
profiles                               test-seq                         ``c_encoding_sign_magnitude``,
                                                                        ``c_encoding_offset_binary``
Templates, entry kinds, wrap past      modes_vendors, test-seq          ``c_level_kept``
entry 127
DOUT held for read credit              classify_dout_hold, slc_sweep_*, ``c_dout_hold``
                                       test-seq, test-delta
Watchdog on an entry and in a burst,   phy_timeout, restore_timeout,    ``c_timeout_entry``,
WATCHDOG - 1 and WATCHDOG stalled      phy_timeout_in_burst,            ``c_timeout_burst``
cycles before a first beat, between    watchdog_first_beat, test-seq
beats and on a refused entry
Pending restore, run at the next job   phy_timeout, abort_full,         ``c_restore_at_start``,
start, DISCARD_RESTORE                 discard_restore, test-seq        ``c_discard_restore``
Offset bytes of a pending restore and  restore_start_template,          ``c_restore_at_start``
of the next job's start template in    restore_start_template_pairs,
other encodings                        test-seq
Restore timeout                        restore_timeout, test-seq        ``c_restore_timeout``
Flush withdraws a presented entry      abort_full, phy_length_*,        ``c_flush_withdraws_entry``
                                       test-seq
====================================== ================================ ====================================

3.4 Page delta engine and class maps
------------------------------------

The features of the interface specification, sections 2.4, 9 and 12, are
covered as follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
One beat per cycle, gaps between       slc_sweep_l64_r2_p2_gaps,        ``c_beat_gap``
beats                                  test-delta
Pages of 1 to 2,560 beats              one_read, slc_sweep_*,           ``c_page_beats_max``,
                                       test-delta                       ``c_page_beats_short``
Window anywhere in the page, every     window_pages, non_monotonic_*,   ``c_window_page_start``,
page of the job                        invalid_descriptors,             ``c_window_page_end``,
                                       test-delta                       ``c_window_next_page``
Class maps of two bits, classes A, B   classify_*, axi_read_error,      ``c_class_b``,
and other, map of the next page        test-delta, test-fetch           ``c_class_other``,
loaded during the sweep                                                 ``c_classify_next_page``
Stray beats                            stray_and_irq, phy_length_*,     ``c_stray_beat``
                                       test-delta
Burst length errors                    phy_length_early,                ``c_length_early``,
                                       phy_length_late, test-delta      ``c_length_late``
====================================== ================================ ====================================

3.5 Histogram sets
------------------

The features of the interface specification, section 10, are covered as
follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Least recently filled FREE set, wait   set_wait, bisect_queued,         ``c_hist_acquire_wait``,
while none is FREE                     test-hist                        ``c_cmpl_set1``
HOLD and software release              bisect_queued, set_wait,         ``c_cmpl_held``,
                                       register_errors, test-hist       ``c_hist_release_held``,
                                                                        ``c_hist_release_not_held``
Saturation at 2^32 - 1, flag only on   test-hist                        ``c_hist_saturate``,
a carry                                                                 ``c_hist_exact_max``,
                                                                        ``c_cmpl_saturated``
Host readback of either set at any     readback_during_sweep,           ``c_hist_read_fill``,
time                                   test-hist                        ``c_hist_read_meets_update``
Stop during the clear and the acquire, abort_set_clear, test-hist,      ``c_hist_clear_stop``,
an error leaving the clear to finish   random_stream_errors             ``c_hist_acquire_cancel``,
                                                                        ``c_hist_clear_error_stop``,
                                                                        ``c_hist_clear_abort``
====================================== ================================ ====================================

3.6 LLR and valley unit
-----------------------

The features of the interface specification, section 14, are covered as
follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Valley between the peaks, moving sum   classify_*, test-llr             ``c_valley_width_0``,
widths 1 to 7                                                           ``c_valley_width_1``,
                                                                        ``c_valley_width_2``,
                                                                        ``c_valley_width_3``,
                                                                        ``c_llr_one_level``
Soft levels clamped to the code range  test-llr                         ``c_llr_soft_clamp``
Zero flags and saturated LLR values    classify_*, test-llr             ``c_llr_zero_a``,
                                                                        ``c_llr_zero_b``,
                                                                        ``c_llr_zero_both``
Log2 within 1/16 for counts up to      test-llr                         ``c_llr_zero_a``
2^32
Stop during the LLR pass               abort_llr_pass, test-llr         ``c_llr_stop``
====================================== ================================ ====================================

3.7 AXI master
--------------

The features of the interface specification, sections 2.5 and 13, are
covered as follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Write bursts under back-pressure       slc_sweep_*, classify_*,         ``c_aw_stall``, ``c_w_stall``
                                       test-writer
Slaves that hold AWREADY until WVALID  axi_aw_waits_for_w,              ``c_aw_stall``, ``c_w_stall``
or WLAST, or WREADY until AWVALID      axi_w_waits_for_aw, test-writer
8 write bursts outstanding             writes_outstanding               ``c_writes_outstanding_max``
Read bursts of the class maps, up to 4 classify_*, test-fetch           ``c_ar_stall``,
outstanding                                                             ``c_reads_outstanding_max``
Write and read error responses         axi_write_error, axi_read_error, ``c_write_error_response``,
                                       test-writer, test-fetch          ``c_read_error``
Result layout, job and page records,   every top-level test,            ``c_window_next_page``
window dumps, histogram dump           test-writer
====================================== ================================ ====================================

3.8 Abort, errors and reset
---------------------------

The features of the interface specification, sections 3 and 11, are covered
as follows.

====================================== ================================ ====================================
Feature                                Tests                            Cover points
====================================== ================================ ====================================
Abort of a running job in a burst,     abort_full, register_errors,     ``c_abort_in_dout``,
with queued jobs, and while idle       test-regs, test-sweep            ``c_abort_queued``,
                                                                        ``c_abort_idle``
Abort with writes outstanding, in the  abort_axi_write, abort_llr_pass, ``c_abort_writes_outstanding``,
LLR pass and in a map fetch            abort_map_fetch,                 ``c_llr_stop``,
                                       abort_full_map_fetch,            ``c_fetch_stop``
                                       test-writer, test-fetch
Abort during a level change and during abort_level_change, test-seq,    ``c_stop_in_restore``,
a restore                              test-sweep                       ``c_restore_at_start``
Aborts back to back, in the flush      abort_pair_back_to_back,         ``c_abort_in_dout``
cycle of an error, and while the       abort_pair_late,
aborted job's completion is pending    abort_in_error_flush, test-sweep
Reset alone in a burst, with writes    reset_in_dout, reset_in_axi,     ``c_reset_in_dout``,
and reads outstanding                  test-writer, test-fetch          ``c_reset_writes_outstanding``,
                                                                        ``c_reset_reads_outstanding``
APB access during reset and in the     reset_apb_wait, reset_in_dout,   ``c_apb_in_reset``,
first cycle after it                   reset_in_axi, test-regs          ``c_apb_first_cycle``
Errors at random points of a job       random_stream_errors,            ``c_status_phy_timeout``,
stream, meeting aborts and resets      random_stream_reset              ``c_status_phy_length``,
                                                                        ``c_status_axi_read_error``
Two errors in one job, an error on the map_error_before_phy_error,      ``c_status_axi_write_error``,
job record's own write, a map error    phy_error_before_map_error,      ``c_resume_halted``
while the next map loads, errors that  write_error_then_phy_error,
meet an abort, a restore, a halt, held record_write_error,
sets or a WATCHDOG write               page_write_error_llr,
                                       map_decode_error_held,
                                       abort_meets_phy_error,
                                       abort_meets_map_error,
                                       own_restore_timeout_halt,
                                       map_error_in_restore,
                                       error_while_sets_held,
                                       watchdog_lowered, watchdog_zero,
                                       stray_after_error_flush
====================================== ================================ ====================================

4. Corner cases of the requirements
===================================

The corner cases named in the requirements are covered as follows.

====================================== ================================ ====================================
Corner case                            Tests                            Cover points
====================================== ================================ ====================================
Erased block, every cell in one bin    erased_ascending,                ``c_all_cells_one_bin``
at full rate                           erased_descending, test-delta
Non-monotonic cells                    non_monotonic_ascending,         ``c_flip_back``, ``c_toggle``
                                       non_monotonic_descending,
                                       test-delta
Offsets at the signed limits           offset_limits, one_read          ``c_offset_min``, ``c_offset_max``
Abort and reset during a page transfer abort_full, reset_in_dout        ``c_abort_in_dout``,
                                                                        ``c_reset_in_dout``
Host readback during a sweep           readback_during_sweep            ``c_hist_read_fill``
====================================== ================================ ====================================

5. Design review findings
=========================

Each finding of the design review is covered as follows. The numbers are
those of the review.

===== ============================================ ================================ ====================================
#     Case                                         Tests                            Cover points
===== ============================================ ================================ ====================================
1     Window record of a later page                window_pages, test-delta         ``c_window_next_page``
2     Descending binning of a cell that stops      non_monotonic_descending,        ``c_order_descending``
      conducting                                   orders_agree, test-delta
3     Level change before the first read of a job  back_to_back, test-seq           ``c_job_start_same_offset``
4     One-level job with dump and LLR              one_read, test-sweep, test-llr   ``c_levels_one``, ``c_llr_one_level``
5     Bisecting jobs take no set, least recently   bisect_queued, set_wait,         ``c_bisect_both_held``,
      filled set first                             test-hist                        ``c_cmpl_set1``
6     LLR stream reads A and B in one word         classify_*, test-hist            ``c_valley_width_1``
7     Two window record buffers                    window_pages, classify_dout_hold ``c_window_next_page``
8     Two class map buffers                        classify_dout_hold,              ``c_classify_next_page``
                                                   classify_mlc_fine
9     Abort with 8 queued jobs and unread          abort_full, completion_slots,    ``c_status_flushed``,
      completions, fetch drains its bursts         abort_full_map_fetch, test-regs, ``c_queue_full_by_slots``,
                                                   test-fetch                       ``c_fetch_stop``
10    Pending restore after a non-OK exit          phy_timeout, abort_full,         ``c_restore_at_start``
                                                   abort_level_change, test-seq
11    Reset during an AXI burst or a fetch         reset_in_axi, test-writer,       ``c_reset_writes_outstanding``,
                                                   test-fetch                       ``c_reset_reads_outstanding``
12    Descending last read needs two bins          non_monotonic_descending,        ``c_descending_last_split``
                                                   test-delta
13    Valley between the peaks, LLR without        classify_*, invalid_descriptors, ``c_llr_zero_a``,
      classify rejected                            test-llr                         ``c_status_invalid``
14    Cells outside both states                    classify_tlc, test-delta         ``c_class_other``
15    Pending restore kept by jobs without a       restore_timeout,                 ``c_restore_at_start``,
      level change                                 abort_level_change, test-seq     ``c_stop_in_restore``
16    Abort during tR with DOUT presented          abort_full, test-seq             ``c_flush_withdraws_entry``
17    Descending with repeats, any repeat          non_monotonic_descending,        ``c_repeat_read``
      conducting counts                            test-delta
===== ============================================ ================================ ====================================

6. Requests that meet
=====================

Each outcome of the interface specification, section 15, is covered as
follows.

========================================== ================================ ====================================
Requests                                   Tests                            Cover points
========================================== ================================ ====================================
APB read of a bin and its update           readback_during_sweep, test-hist ``c_hist_read_meets_update``
CMD.PUSH and a full queue                  register_errors, test-regs       ``c_push_refused_queue``
CMD.ABORT and a completion in the cycle    test-regs                        ``c_queue_abort_meets_cmpl``
CMD.POP and a completion in the cycle      test-regs                        ``c_queue_pop_meets_post``
IRQ_STATUS write-one and its event         test-regs                        ``c_irq_clear_meets_event``
Command table write and a job              register_errors, test-regs       ``c_table_write_refused``
CMD.RELEASE_SETn and a set not HELD        register_errors, test-hist       ``c_hist_release_not_held``
CMD.CLEAR_COUNTERS and a count event       test-regs                        ``c_clear_meets_count``
Two histogram jobs and one FREE set        set_wait, test-hist              ``c_hist_acquire_wait``
A bisecting job and two HELD sets          bisect_queued                    ``c_bisect_both_held``
Abort or error and a restore in progress   test-seq                         ``c_stop_in_restore``
Abort in the cycle a job would leave the   test-regs                        ``c_queue_abort_meets_take``
queue
CMD.PUSH while FLUSHED entries wait        test-regs                        ``c_queue_push_flush_pending``
Command table write and a pending restore  restore_timeout                  ``c_table_write_refused``
Release and a set becoming HELD            test-hist                        ``c_hist_release_meets_hold``
CMD.RESUME and a restore timeout           test-regs                        ``c_queue_resume_meets_halt``
Abort while the queue is halted            test-regs                        ``c_queue_abort_halted``
========================================== ================================ ====================================

A same-cycle meeting is reached by sweeping one request over a window of
cycles around the other, and the outcome is checked at every offset. In
``test-hist`` the software release of the owned set is driven from two cycles
before to two cycles after the writer release that makes it HELD. Only a
release after that cycle frees the set. In ``test-regs`` the halt is pulsed
from two cycles before to two cycles after the cycle in which the RESUME
pulse reaches the queue. A halt in that cycle or later leaves the queue
halted, and the job waits for the next RESUME. The top-level test
``writes_outstanding`` runs one job for every write response latency from 64
to 79 cycles and one at 300 cycles. This moves the first response across the
16 cycles of the eighth burst, and the test checks that no more than 8 bursts
are outstanding, that 8 are reached, that every result word is written, and
that no completion is posted while a response is due.

The tests ``axi_aw_waits_for_w`` and ``axi_w_waits_for_aw`` run random jobs
with results against an AXI slave that grants AWREADY only after WVALID or
WLAST of the burst, or WREADY only after AWVALID, and fail when a write
channel shows a valid with no transfer for 20,000 cycles. The abort pairs
write a second CMD.ABORT two to seven cycles after the first, or one cycle
before and in the flush cycle of a watchdog expiry or a length error, and
check every flush cycle in the PHY log and every completion. The tests
``restore_start_template`` and ``restore_start_template_pairs`` abort a job
after its first level change and compare every entry of the pending restore
and of the next job's templates with the specification, over 20 ordered
pairings of five offset fields whose zero bytes differ.
``watchdog_first_beat`` delays a first beat, leaves a gap between beats or
refuses an entry for exactly WATCHDOG - 1 and WATCHDOG stalled cycles, at
four values of WATCHDOG from 40 to 90.

7. Targets
==========

The targets of the requirements are measured by the tests below.

========================================== ================================ ====================================
Target                                     Tests                            Cover points
========================================== ================================ ====================================
Last data beat to the next level's first   every top-level test, every      ``c_level_kept``
entry, at most 16 cycles                   order, bisect_queued
No input stall at 8 bytes per cycle        every top-level test, erased_*,  ``c_all_cells_one_bin``
                                           test-delta
Abort to idle within 32 cycles             abort_full, abort_*, test-sweep  ``c_abort_in_dout``
LLR within 1/16 of the double-precision    test-llr, classify_*             ``c_llr_zero_both``
log2 ratio
========================================== ================================ ====================================

8. Cover points
===============

The cover points are listed below by the unit whose checker holds them. A
point is hit when its condition holds at a rising clock edge.

========================================= ========= =================================================
Cover point                               Unit      Condition
========================================= ========= =================================================
``c_abort_in_dout``                       top       ABORT while a DOUT burst is outstanding
``c_bisect_both_held``                    top       A bisecting read while both sets are HELD
``c_push_refused_queue``                  regs      A push refused with 8 descriptors queued
``c_push_refused_slots``                  regs      A push refused with fewer than 8 queued
``c_table_write_refused``                 regs      A command table write answered with PSLVERR
``c_irq_clear_meets_event``               regs      A write-one clear in the cycle of its event
``c_clear_meets_count``                   regs      CLEAR_COUNTERS in the cycle of a count event
``c_apb_in_reset``                        regs      An access started while the block is in reset
``c_apb_first_cycle``                     regs      An access whose SETUP is the first cycle out
                                                    of reset
``c_status_ok``                           queue     A completion popped with status OK
``c_status_invalid``                      queue     ... with INVALID_DESCRIPTOR
``c_status_aborted``                      queue     ... with ABORTED
``c_status_flushed``                      queue     ... with FLUSHED
``c_status_phy_timeout``                  queue     ... with PHY_TIMEOUT
``c_status_phy_length``                   queue     ... with PHY_LENGTH
``c_status_axi_write_error``              queue     ... with AXI_WRITE_ERROR
``c_status_axi_read_error``               queue     ... with AXI_READ_ERROR
``c_cmpl_set1``                           queue     A completion of a job that used set 1
``c_cmpl_held``                           queue     A completion with held set
``c_cmpl_saturated``                      queue     A completion with saturated set
``c_abort_idle``                          queue     ABORT with no job active and none queued
``c_abort_queued``                        queue     ABORT with descriptors queued
``c_push_while_halted``                   queue     A push while the queue is halted
``c_resume_halted``                       queue     RESUME while the queue is halted
``c_queue_pop_meets_post``                queue     POP in the cycle a completion is posted
``c_queue_abort_meets_cmpl``              queue     ABORT in the cycle the running job completes
``c_queue_abort_meets_take``              queue     ABORT in the cycle a job would be taken
``c_queue_abort_halted``                  queue     ABORT while the queue is halted
``c_queue_push_flush_pending``            queue     A push while FLUSHED entries wait
``c_queue_resume_meets_halt``             queue     RESUME in the cycle of a restore timeout
``c_queue_full_by_slots``                 queue     Queue full with fewer than 8 descriptors
``c_order_ascending``                     sweep     A read of an ascending job
``c_order_descending``                    sweep     A read of a descending job
``c_order_bisecting``                     sweep     A read of a bisecting job
``c_mode_slc``                            sweep     A read in SLC mode
``c_mode_mlc``                            sweep     A read in MLC mode
``c_mode_tlc``                            sweep     A read in TLC mode
``c_mode_qlc``                            sweep     A read in QLC mode
``c_encoding_twos``                       sweep     A level change in two's complement
``c_encoding_sign_magnitude``             sweep     A level change in sign-magnitude
``c_encoding_offset_binary``              sweep     A level change in offset binary
``c_offset_min``                          sweep     A read at offset -128
``c_offset_max``                          sweep     A read at offset +127
``c_levels_one``                          sweep     A histogram job of one level
``c_levels_256``                          sweep     A job of 256 levels
``c_repeat_16``                           sweep     A job of 16 repeats
``c_repeat_read``                         sweep     A read of repeat 1 or later
``c_level_kept``                          sweep     A read without a level change
``c_job_start_same_offset``               sweep     A job's first read at the previous read's offset
``c_row_wrap``                            sweep     A page row that wraps modulo 2^24
``c_bisect_found``                        sweep     A bisecting job ending with bisect_found set
``c_bisect_not_found``                    sweep     A bisecting job ending with bisect_found clear
``c_timeout_entry``                       seq       A watchdog timeout on a presented entry
``c_timeout_burst``                       seq       A watchdog timeout in a DOUT burst
``c_restore_timeout``                     seq       A watchdog timeout in a restore
``c_restore_at_start``                    seq       A job start with a restore pending
``c_discard_restore``                     seq       DISCARD_RESTORE with a restore pending
``c_flush_withdraws_entry``               seq       A flush while an entry waits for the PHY
``c_stop_in_restore``                     seq       A stop while a restore is being issued
``c_dout_hold``                           seq       A DOUT waiting for read credit
``c_page_beats_max``                      delta     A DOUT of 2,560 beats
``c_page_beats_short``                    delta     A DOUT of 256 beats or fewer
``c_window_page_start``                   delta     A window starting at beat 0
``c_window_page_end``                     delta     A window ending at the last beat
``c_window_next_page``                    delta     The first read of a later page with the window
``c_classify_next_page``                  delta     The first read of a later page with class maps
``c_flip_back``                           delta     A read record with flip-backs
``c_toggle``                              delta     A read record with toggles
``c_class_b``                             delta     A read record with cells binned in class B
``c_class_other``                         delta     A read record with cells binned in class other
``c_above_range``                         delta     A read record with above-range cells
``c_descending_last_split``               delta     A descending last read binning both groups
``c_all_cells_one_bin``                   delta     An update that puts every cell of the page in
                                                    one bin
``c_beat_gap``                            delta     An idle cycle between beats of a burst
``c_stray_beat``                          delta     A stray beat
``c_length_early``                        delta     A last flag before the last beat
``c_length_late``                         delta     A last beat without its flag
``c_reset_in_dout``                       delta     Reset while a burst is outstanding
``c_hist_saturate``                       hist      An update that saturates a count
``c_hist_exact_max``                      hist      An update that reaches 2^32 - 1 exactly
``c_hist_acquire_wait``                   hist      An acquire waiting for a FREE set
``c_hist_acquire_cancel``                 hist      A stop while an acquire waits
``c_hist_clear_stop``                     hist      A stop during the set clear
``c_hist_clear_error_stop``               hist      An error stop during the set clear
``c_hist_clear_abort``                    hist      An abort during the set clear
``c_hist_release_held``                   hist      A release of a HELD set
``c_hist_release_not_held``               hist      A release of a set that is not HELD
``c_hist_release_meets_hold``             hist      A release in the cycle the set becomes HELD
``c_hist_read_fill``                      hist      A register read of a set in FILL
``c_hist_read_meets_update``              hist      A register read of a bin under update
``c_valley_width_0``                      llr       An LLR pass with valley_width 0
``c_valley_width_1``                      llr       ... with valley_width 1
``c_valley_width_2``                      llr       ... with valley_width 2
``c_valley_width_3``                      llr       ... with valley_width 3
``c_llr_one_level``                       llr       An LLR pass over one level
``c_llr_zero_a``                          llr       A region with only the A sum zero
``c_llr_zero_b``                          llr       A region with only the B sum zero
``c_llr_zero_both``                       llr       A region with both sums zero
``c_llr_soft_clamp``                      llr       A soft level clamped to -128 or +127
``c_llr_stop``                            llr       A stop during the LLR pass
``c_ar_stall``                            fetch     AR waiting for ARREADY
``c_reads_outstanding_max``               fetch     4 read bursts outstanding
``c_read_error``                          fetch     A read error response
``c_fetch_stop``                          fetch     A stop while the fetch is busy
``c_reset_reads_outstanding``             fetch     Reset with read bursts outstanding
``c_aw_stall``                            writer    AW waiting for AWREADY
``c_w_stall``                             writer    W waiting for WREADY
``c_writes_outstanding_max``              writer    8 write bursts outstanding
``c_write_error_response``                writer    A write error response
``c_abort_writes_outstanding``            writer    ABORT of a job with writes outstanding
``c_reset_writes_outstanding``            writer    Reset with write bursts outstanding or a W
                                                    burst in progress
========================================= ========= =================================================

9. Coverage
===========

``make coverage`` runs every top-level test and unit testbench with line,
branch and cover point counting. It fails when line or branch coverage of
the RTL, checkers excluded, is below the 90% that is required, when an
exclusion no longer matches its line, or when a cover point of section 8 was
not hit. Each exclusion gives its reason.

The figures below were measured by ``make coverage``. The coverage notes,
Rayong-RLS coverage, section 3, give them for each unit, and section 5 of
those notes lists the points that are still uncovered.

============================== ============ ====================
Measure                        Target       Measured
============================== ============ ====================
Lines of the RTL               90%          99.2% (882/889)
Branches of the RTL            90%          99.7% (864/867)
Cover points of section 8      All          109 of 109
============================== ============ ====================
