.. =============================================================================
.. microarchitecture.rst
.. Units and internal channels of the read-retry sequencer
.. =============================================================================

===========================================
Rayong-RRS microarchitecture
===========================================

1. Units
========

The top level, ``ryg_rrs_top``, only instantiates the units below and connects
them by name. Every unit runs on ``clk`` and the synchronized reset.

==================== =============================== ===========
Unit                 Modules                         Short name
==================== =============================== ===========
Registers and tables ``ryg_rrs_regs``                regs
Requests             ``ryg_rrs_intake``              intake
Context scheduler    ``ryg_rrs_sched`` and its parts sched
Level unit           ``ryg_rrs_levels``              levels
Command walker       ``ryg_rrs_cmd``,                cmd
                     ``ryg_offset_encode``
Read data path       ``ryg_rrs_data``                data
Soft buffers         ``ryg_rrs_soft_buf``            soft
Shared wrappers      ``ryg_ram_1p``, ``ryg_fifo``,   none
                     ``ryg_reset_sync``
==================== =============================== ===========

``ryg_offset_encode`` is the RLS sequencer's encoder, used unchanged. Types and
widths come from ``ryg_rrs_pkg``, which takes the shared PHY, level-table and
mode types from ``ryg_pkg``.

2. Naming and channels
======================

Signals between units are named ``source_destination_meaning`` with the short
names above, and a unit's ports carry the names of the top's wires. Inside a
unit, a flop output ends in ``_q`` and a signal of pipeline stage ``N`` in
``_sN``. A channel with ``*_valid`` and ``*_ready`` transfers on a rising edge
where both are high, and its valid and payload stay stable until then. A
``*_valid`` without a ready is a one-cycle pulse.

3. Internal channels
====================

3.1 Registers
-------------

The table gives the timing of each channel of the register unit.

============================= ==============================================
Signal                        Rule
============================= ==============================================
regs_cfg, regs_*_table,       Levels from flops, changed at the edge that
regs_page_types,              ends the APB write
regs_history, regs_llr_cfg
regs_llr_scaled               Flops, the scaled values of each table,
                              updated two cycles after the edge that ends a
                              write to the table or its LLR_CFG, through two
                              pipeline stages
levels_regs_group/step to     Registered read: the offsets of the group and
regs_levels_tracked/retry     step given in cycle ``t`` are valid in
                              ``t + 1``
cmd_regs_tpl_index to         Combinational read of the template flops
regs_cmd_tpl_entry
regs_sched_abort,             One-cycle pulses of the accepted CMD write
regs_sched_restore
sched_regs_history_write      Pulse, wins over an APB write to the entry
sched_regs_status, \*_events  Levels and one-cycle pulses from flops
============================= ==============================================

3.2 Intake and scheduler
------------------------

The intake owns the free list of the eight contexts and the completion
stream. Every accepted request takes a context. An invalid one is posted for
completion at once, and a valid one is started in the scheduler with
``intake_sched_start_valid``, a pulse carrying the context index and the
latched values of section 5.2 of the specification. The scheduler posts a
context's result with a pulse on its bit of ``sched_intake_done``, with
``sched_intake_result`` valid in that cycle, and forgets the context. The
intake frees the context when its completion transfers. ``sched_intake_hold``
is high while an abort or restore is in progress, and ``req_ready`` is low
then.

3.3 Scheduler, level unit and walker
------------------------------------

The scheduler has at most one operation in progress. It presents it on
``sched_levels_op`` (valid/ready) and waits for ``cmd_sched_op_done_valid``,
which the walker raises when the last entry of the operation's last job is
accepted by the PHY, or when it takes a job marked ``skip``. A poll and a
data-out are one job each. A read is one job per level-change template
needed and one array-read job, the last marked ``last``. A restore operation
covers one mode of one die and may need no template, in which case the level
unit sends one ``skip`` job.

The level unit asks the register unit for the group's tracked offsets and the
step's retry offsets, computes the 15 offsets of the mode, compares the masked
ones with the die's cache, and sends the jobs. It updates the cache as each
level-change job transfers to the walker. ``sched_levels_invalidate`` makes
every cache entry of the dies set invalid, and wins over an update in the same
cycle.

The scheduler registers each die's candidates one cycle before its pick, so
a pick works from the tables of the cycle before. It picks nothing in a cycle
that requests a flush, nor in the flush cycle, because the level unit drops
any operation it holds in the flush cycle.

Each class chooses its die by round robin in parallel, and the class order
then selects one of the three choices. The context table takes the pick as
one strobe per context. The tag table settles, releases and keeps only
reserved tags and a pick only takes a free one, so settling is decided
without the pick of the same cycle. These keep the pick to a few gates from
the candidate registers.

To flush, the scheduler pulses ``sched_cmd_flush`` together with the
invalidation of the affected dies. The walker drives ``phy_flush`` in the next
cycle and repeats it on ``cmd_data_flush``. From the request to the end of the
flush cycle the walker takes no job, and in the flush cycle it drops the job
it walks, the DOUT queue and its watchdog count, and the level unit drops its
operation.

3.4 Walker and data path
------------------------

The walker pushes a ``rrs_dout_t`` into a two-entry DOUT queue when a DOUT
entry transfers. ``cmd_data_dout_valid`` and ``cmd_data_dout`` show the head,
and the data path pops it with ``data_cmd_dout_pop`` in the cycle the burst's
last expected beat or its length error is seen. The walker's watchdog blames
the head of the queue when one is outstanding, otherwise the job of the
presented entry.

3.5 Data path reports
---------------------

Each report is a pulse from a flop, one cycle after the beat it reports.

============================= ==============================================
Signal                        Rule
============================= ==============================================
data_sched_poll               Status of a poll beat: ready and fail by
                              STATUS_BITS
data_sched_first_beat         First beat of a delivering burst, with its
                              context. Every beat that arrives before the
                              flush cycle is delivered, so the scheduler
                              knows from this pulse whether a cut delivery
                              sent a beat.
data_sched_burst_end          Last beat of any burst other than a poll, or
                              its length error
============================= ==============================================

``data_sched_burst_end`` ends a data-out for the die's ownership and the
flush rules. A delivery ends later, in the cycle its last or closing beat is
sent with ``llr_last``, which the scheduler reads from the LLR stream. In that
cycle the tag is marked ended and the verdict timer is loaded, so a verdict
before it is stray. A soft buffer is freed at ``data_sched_burst_end``.

3.6 Data path and soft buffers
------------------------------

The data path pulses ``data_soft_start`` for each soft burst, no later than
the cycle of the burst's first beat on ``data_soft_beat``, and passes every
beat of a soft burst on ``data_soft_beat`` the cycle after it arrives. The
soft buffer returns, for each beat of a ``SoftFinal`` burst, the 64 cell
states after combining, exactly ``SoftLatency`` cycles after the beat was
passed to it. The data path delays hard deliveries by the same number of
cycles, so that deliveries leave in order. A flush ends the soft buffer's
operation, and the states of the beats passed before the flush still come
out.

4. Soft buffer RAM
==================

Each buffer holds 320 words of two beats, 512 bits a word, in one
``ryg_ram_1p`` of 512 words. Each word is read once and written once per two
beats, and the macro outputs are registered before any logic, so a burst at
one beat per cycle never waits. A word is read in the cycle after its first
beat enters, and the four stages of ``SoftLatency`` (read, registered output,
combine, output) cover the macro's delay. Reads take the port first, and one
write slot holds a finished word until a cycle without a read.

The buffer has no forwarding from a pending write to a read. On one buffer an
operation must therefore start at least ``SoftLatency`` cycles after the last
beat of the one before, which the top always meets because an array read and a
poll separate two data-outs of one request. The checker asserts it.

From a beat on ``phy_data`` to its LLRs on ``llr_valid`` the data path takes
``SoftLatency + 2`` cycles for every kind of delivery, so deliveries leave in
the order of their bursts.
