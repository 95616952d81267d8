.. =============================================================================
.. microarchitecture.rst
.. Units, internal channels and RAMs of the block
.. =============================================================================

=====================================
Rayong-RLS microarchitecture
=====================================

1. Units
========

The top level, ``ryg_rls_top``, only instantiates the units below and connects
them by name. Every unit runs on ``clk`` and the synchronized reset.

=================== ========================================= ===========
Unit                Modules                                   Short name
=================== ========================================= ===========
Registers           ``ryg_apb_regs``                          regs
Job queue           ``ryg_job_queue``                         queue
Sweep controller    ``ryg_sweep_ctrl`` and its parts          sweep
Command sequencer   ``ryg_cmd_seq``, ``ryg_feature_table``,   seq
                    ``ryg_offset_encode``
Page delta engine   ``ryg_delta_engine`` and its parts,       dlt
                    ``ryg_popcount64``, ``ryg_delta_pkg``
Histogram RAM       ``ryg_hist_ram``                          hist
LLR and valley      ``ryg_llr_valley``, ``ryg_log2``          llr
Reference fetch     ``ryg_ref_fetch``                         fetch
Result writer       ``ryg_result_writer`` and its parts       wr
Shared wrappers     ``ryg_ram_1p``, ``ryg_sram_macro``,       none
                    ``ryg_fifo``, ``ryg_reset_sync``
=================== ========================================= ===========

2. Naming
=========

Signals between units are named ``source_destination_meaning`` with the short
names above, and the ports of a unit carry the same names as the wires of the
top. Inside a unit, a flop output ends in ``_q``, its next value in ``_d``,
and a signal of pipeline stage ``N`` in ``_sN``. Types and widths come from
``ryg_pkg``.

3. Channel rules
================

A channel named ``*_valid`` with ``*_ready`` transfers on a rising edge where
both are high, and its valid and payload stay stable until the transfer. A
signal without a ready is a one-cycle pulse, or a level where the table says
so. Every output of a unit to another unit is driven from a flop unless the
table marks it combinational.

4. Internal channels
====================

4.1 Registers and queue
-----------------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
regs_queue_push, _desc        Pulse with the decoded descriptor. Sent only while
                              queue_regs_full is low
regs_queue_pop                Pulse, ignored when no completion is held
regs_queue_resume             Pulse, clears the halt
regs_engine_abort             Pulse to the queue, the sweep controller and the writer
queue_regs_full               Level, a push now would be refused (8 queued, or active
                              + queued + pending FLUSHED + held completions = 16)
queue_regs_cmpl_valid, _cmpl  Level and head entry of the completion FIFO
queue_regs_desc_count         Queued descriptors, not counting the active job
queue_regs_cmpl_count         Completions held
queue_regs_halted             Level
queue_regs_cmpl_posted        Pulse per completion written into the FIFO
queue_regs_job_active         Level, a job was taken and its completion not yet
                              posted. queue_wr_job_active is the same level
============================= ========================================================

On ``regs_engine_abort`` the queue removes every queued descriptor. It posts
one FLUSHED completion per removed descriptor, one per cycle in queue order,
after the active job's completion has been posted, or at once when no job is
active. While FLUSHED entries are pending it offers no job.

4.2 Queue and sweep controller
------------------------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
queue_sweep_job_valid, _job   Head descriptor. Offered only when no job is active,
                              the queue is not halted, no FLUSHED entries are
                              pending and regs_engine_abort is low. Valid may fall
                              without a transfer only in an abort cycle. The
                              transfer makes the job active
sweep_queue_job_ready         The sweep controller is idle
sweep_queue_halt              Pulse, a restore timed out, halt the queue
wr_queue_cmpl_valid, _cmpl    Pulse with the completion of the active job. Always
                              accepted, the slot is reserved. Ends the active job
============================= ========================================================

Every job taken, invalid ones included, produces exactly one job-end message
to the writer, and the writer posts exactly one completion for it. The job end
reports set index 0 when no set was used.

In the cycle ``sweep_unit_stop`` is high the sweep controller withdraws
``sweep_seq_req_valid`` and ``sweep_fetch_req_valid`` without a transfer, and
the sequencer and the fetch accept nothing.

4.3 Sweep controller and sequencer
----------------------------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
sweep_seq_req_valid, _req     One request: SeqOpStart, SeqOpRead or SeqOpEnd
seq_sweep_req_ready           The sequencer has finished every entry of the previous
                              request (all accepted by the PHY)
seq_sweep_idle                Level, no request in progress and nothing presented
seq_sweep_timeout             Pulse, the watchdog expired during a job's own entries
                              or burst
seq_sweep_restore_timeout     Pulse, the watchdog expired during a restore (the
                              pending restore of SeqOpStart or the restore of
                              SeqOpEnd)
sweep_seq_level_select        Level table index, 0 to 25
seq_sweep_level_entry         Combinational, the level table entry selected
sweep_unit_stop               Pulse from the sweep controller on abort and on every
                              PHY or AXI read error. It reaches the sequencer, the
                              delta engine, the histogram RAM, the LLR unit and
                              the fetch
============================= ========================================================

SeqOpStart runs the pending restore, if any, and then the mode's start
template. SeqOpRead runs the level-change template of ``level_entry`` with the
encoded ``level`` when ``change_level`` is set, then the page-read template of
``level_entry``, whose DOUT is presented only with ``dlt_seq_credit``.
SeqOpEnd runs the restore of the job's level (level change with offset 0, then
the mode's end template) and clears the pending restore. The sequencer sets the
pending restore when the first entry of a job's first level change is
accepted.

On ``sweep_unit_stop`` the sequencer drops the request in progress, lowers
``phy_cmd_valid``, raises ``phy_flush`` for one cycle and is idle from the
next cycle. It does not flush on its own timeout. The sweep controller answers
every timeout and length error with ``sweep_unit_stop``.

4.4 Sequencer and delta engine
------------------------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
seq_dlt_ctx                   Context of the read request in progress, stable from
                              the cycle after the request is accepted to the DOUT
                              transfer
dlt_seq_credit                Flop. High when the engine can take a whole burst for
                              the context on seq_dlt_ctx one cycle earlier. Falls in
                              the cycle after seq_dlt_dout_start
seq_dlt_dout_start            Combinational, high in the cycle the DOUT entry
                              transfers to the PHY. The first beat can arrive in the
                              next cycle
dlt_seq_burst_busy            Level, a DOUT transferred and its last expected beat
                              not yet taken
dlt_seq_beat                  Flop. Pulse in the cycle after each beat taken for the
                              outstanding burst
============================= ========================================================

The watchdog counts a cycle of an outstanding burst as stalled when it
happens, and takes the count back when ``dlt_seq_beat`` shows a beat in that
cycle one cycle later. An expiry in a cycle that had a beat is dropped the
same way, so ``seq_sweep_timeout`` is a flop gated by ``dlt_seq_beat``, and
the count is exactly the stalled cycles of the interface specification,
section 8.3.

The sequencer presents a DOUT no earlier than two cycles after it accepted
the read request, so the credit always belongs to the current context.

Besides the readiness rules of the interface specification, section 9.6, the
engine grants credit only when no burst is outstanding (``dlt_seq_burst_busy``
low one cycle earlier), when no length error has been seen since the last stop,
and when at most CreditLagMax beats wait in its beat FIFO. The beat FIFO is
sized by the figures below.

============== ===== ===========================================================
Constant       Value Meaning
============== ===== ===========================================================
BeatFifoDepth  8     Entries of the beat FIFO
CreditLagMax   2     Beats that may wait in the FIFO when credit is granted
BeatLevelMax   4     Highest FIFO level, CreditLagMax + 2
============== ===== ===========================================================

A burst that ends short, cut by the next DOUT or closed by an early last flag,
leaves the page-state and class words prefetched for its missing pairs ahead
of the next read's words. The cell stage drops them one per cycle, so the next
read's first beat would wait up to five cycles while its beats keep arriving.
In random runs of the beat path proof wrapper, a chain of cut bursts
overflowed the FIFO with the lag limit at 2 and filled seven of its eight
entries with the limit at 0, so a lag limit alone leaves no margin. The two
rules above keep such words away from a new read. A DOUT is granted only after
every beat of the last burst has arrived, so no DOUT cuts a burst, and after a
length error no burst starts before the stop, which drops the job's later
reads anyway (interface specification, section 4.5).

Otherwise the page-state word of the next read's pair 0 is read ahead, and
only its first class word holds up the first beat. That word is requested in
the DOUT cycle and returns four cycles later, two cycles after the first beat
can reach the head of the FIFO. The level therefore never exceeds BeatLevelMax.
Any lag limit up to BeatFifoDepth - 3 would leave an entry free for every
arriving beat, because the FIFO refuses a push while full even in a cycle with
a pop. The limit is kept at 2 to leave half the FIFO spare.

A PHY that ends a burst short, with no last flag, leaves the burst
outstanding. The next DOUT then waits for credit until the sequencer's
watchdog ends the job with PHY_TIMEOUT.

4.5 Delta engine outputs
------------------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
dlt_sweep_read_done           Pulse once the read's counts are final and its
                              histogram updates and record are queued in the engine
dlt_sweep_conducting          Conducting count of that read, with the pulse
dlt_sweep_length_error        Pulse instead of read_done when the burst ended early
                              or late. The read is dropped
dlt_sweep_idle                Level, no burst, no beat in the pipeline, no queued
                              update or record, and no window dump request that the
                              writer has not accepted
dlt_hist_update_valid, _upd   Histogram update, at most three per read
dlt_wr_record_valid, _record  Read record with its context, when ctx.records is set
dlt_wr_window_valid           Dump request for a window buffer, with
                              dlt_wr_window_buffer and dlt_wr_window_addr (the
                              page block address), after the page's last read
wr_dlt_window_done            Pulse, the writer has read the oldest requested buffer
wr_dlt_window_read_*          Read of word addr of a buffer, data on
                              dlt_wr_window_read_data exactly two cycles later
dlt_fetch_class_read_*        Read of pair addr of a class buffer, data on
                              fetch_dlt_class_read_data exactly two cycles later
fetch_dlt_map_ready[b]        Level, class buffer b holds a complete map
dlt_fetch_map_release         Pulse with the buffer, after the last read of a page
                              that used it
============================= ========================================================

On ``sweep_unit_stop`` the engine drops the read in progress (no done, no
update, no record of it) and treats later beats as stray until the next
``seq_dlt_dout_start``. Updates and records of completed reads stay queued.

4.6 Histogram RAM
-----------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
sweep_hist_acquire, _hold     Pulse. Take the least recently filled FREE set, waiting
                              while none is FREE, and clear it
hist_sweep_set_ready          Level, a set is FILL and cleared. Same as
                              hist_dlt_set_ready
hist_sweep_set_index          The set in FILL or DRAIN
hist_sweep_set_owned          Level, a set is in FILL or DRAIN
sweep_hist_drain              Pulse, FILL to DRAIN. Sent only with
                              hist_sweep_update_idle and dlt_sweep_idle
hist_sweep_update_idle        Level, no update accepted and not yet written, and no
                              clear running
hist_sweep_saturated          Level, the FILL or DRAIN set saturated in this job
wr_hist_release               Pulse, the set in FILL or DRAIN becomes HELD (hold) or
                              FREE. No effect without one
\*_hist_read_valid, _bin      Read of bin 0 to 255, or 256 for the above-range
                              counts, of the DRAIN set. Data returns in order with
                              hist_*_read_data_valid and cannot be stalled. The
                              requester keeps at most 4 reads outstanding
regs_hist_read_*              APB read of one count of either set. Data returns with
                              hist_regs_read_data_valid
regs_engine_abort             Pulse from the registers. Ends a running clear in the
                              next cycle
============================= ========================================================

On ``sweep_unit_stop`` a waiting acquire is cancelled. A running clear is
ended only by ``regs_engine_abort``, in the abort cycle or the one after it,
and leaves the set in FILL. After a stop for a PHY or AXI read error the clear
runs to its end. The sweep controller drains the set only once it is cleared,
because ``hist_sweep_update_idle`` stays low while the clear runs.

4.7 LLR unit, fetch and writer
------------------------------

============================= ========================================================
Signal                        Rule
============================= ========================================================
sweep_llr_start, _req         Pulse with the set and the visited levels
llr_sweep_done                Pulse, the results are on llr_wr_result and
                              llr_regs_result with valid set
sweep_fetch_req_valid, _req   Load the map at addr into buffer. Ready only while
                              that buffer is free
fetch_sweep_error             Pulse, an error response. The fetch drains the
                              bursts already issued
sweep_wr_page_valid, _page    Page record, with read_records, after the page's last
                              read
sweep_wr_job_valid, _job      Job end, one per job taken
============================= ========================================================

The writer writes the page and read records and window dumps as they arrive.
For a job end it writes the histogram dump (with ``hist_dump`` and status OK),
then pulses ``wr_hist_release``, writes the job record (unless the status is
INVALID_DESCRIPTOR or ABORTED), waits for every outstanding response of the
job and posts the completion, turning OK into AXI_WRITE_ERROR when a response
failed. The W beats of a burst leave the buffer from the cycle after its AW is
loaded, without waiting for AWREADY, and in AW order. On ``regs_engine_abort`` with ``queue_wr_job_active`` high, it drops
every record and write not yet started until the completion of that job is
posted, and that completion is ABORTED.

5. RAMs
=======

Every RAM is a ``ryg_ram_1p`` with a registered read output inside the unit
that owns it. Arrays over 4,096 bits map to IHP SG13G2 SRAM macros in
synthesis.

=============== ================ ==================== =======================
RAM             Owner            Size                 Word
=============== ================ ==================== =======================
Page state      delta engine     1,280 x 384          Two beats, 3 bits a
                                                      cell
Window record   delta engine     2 x 256 x 640        One beat, 10 bits a
                                                      cell, bit masked
Class map       fetch            2 x 1,280 x 256      Two beats, 2 bits a
                                                      cell, 64-bit lane
                                                      masked writes
Histogram       histogram RAM    2 x 256 x 64         Bin of A and B
=============== ================ ==================== =======================
