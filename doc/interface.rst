.. =============================================================================
.. interface.rst
.. Ports, registers, memory layout and behaviour of the block
.. =============================================================================

=========================================
Rayong-RLS interface specification
=========================================

1. Design
=========

Rayong-RLS sweeps one NAND read level of a page through up to 256 signed
offsets, bins every cell of the page by the level at which it first conducts,
and reduces the two adjacent-state histograms of a job to a valley read level
and a 3-bit LLR table. It sits between a digital NAND PHY, which it drives
with command entries and from which it takes 8 bytes of read data per clock,
and host memory, which it writes and reads over a 64-bit AXI4 master. Software
controls it through an APB4 register file.

Work arrives as job descriptors. A descriptor names a target, a cell mode,
one read level of that mode, a page range, a sweep order, the offsets to visit,
a repeat count and the results wanted. Every vendor-specific byte (command
opcodes, feature addresses, offset encodings, address cycles and waits) comes
from command tables that software loads, so the block has one build.

The block runs on one clock, ``clk``, with one active-low asynchronous reset,
``rst_n``. The reference flow closes it at 64 MHz on IHP SG13G2.

2. Ports
========

2.1 Clock and reset
-------------------

The block has one clock and one reset.

============ ====== ===== ==================================================
Port         Dir    Width Description
============ ====== ===== ==================================================
clk          in     1     Clock, rising edge
rst_n        in     1     Asynchronous reset, active low, released through a
                          two-flop synchronizer inside the block
============ ====== ===== ==================================================

2.2 APB4 slave
--------------

The APB4 slave follows the AMBA APB protocol, version 2.0 (APB4). Byte
addresses are 16 bits wide and every register is a 32-bit word.

============ ====== ===== ==================================================
Port         Dir    Width Description
============ ====== ===== ==================================================
apb_psel     in     1     Select
apb_penable  in     1     Access phase
apb_pwrite   in     1     Write when high
apb_paddr    in     16    Byte address, bits 1:0 must be zero
apb_pwdata   in     32    Write data
apb_pstrb    in     4     Write strobes, all four must be set on a write
apb_pprot    in     3     Ignored
apb_prdata   out    32    Read data
apb_pready   out    1     Transfer done
apb_pslverr  out    1     Error, valid with apb_pready
irq          out    1     Level interrupt, high while any unmasked
                          IRQ_STATUS bit is set
============ ====== ===== ==================================================

Register accesses complete with no wait state. Reads of histogram bins,
above-range counts and command tables insert wait states (section 4.1).

2.3 PHY command interface
-------------------------

The block issues command entries to the PHY on a valid/ready stream.

============== ====== ===== ================================================
Port           Dir    Width Description
============== ====== ===== ================================================
phy_cmd_valid  out    1     Entry presented
phy_cmd_ready  in     1     PHY accepts the entry
phy_cmd_entry  out    21    Entry, ``{kind[2:0], target[1:0], arg[15:0]}``
phy_flush      out    1     Flush request
============== ====== ===== ================================================

The entry layout is given below.

====== ======== ============================================================
Bits   Field    Description
====== ======== ============================================================
20:18  kind     Entry kind (table below)
17:16  target   Chip enable of the die
15:0   arg      Argument of the kind
====== ======== ============================================================

The entry kinds are the following.

===== ========= ============================================================
Code  Kind      Meaning of arg
===== ========= ============================================================
0     CMD       Command cycle, byte in arg[7:0], arg[15:8] zero
1     ADDR      Address cycle, byte in arg[7:0], arg[15:8] zero
2     DIN       Data-in cycle, byte in arg[7:0], arg[15:8] zero
3     DOUT      Data-out burst of arg[11:0] beats (1 to 2,560), arg[15:12]
                zero
4     WAIT      Wait arg cycles before the next entry starts
5     WAIT_RB   Wait until the target's ready/busy line shows ready, arg zero
6     TIMING    Set a PHY timing parameter, arg passed from the template
7     reserved  Never issued
===== ========= ============================================================

An entry transfers on a rising edge where ``phy_cmd_valid`` and
``phy_cmd_ready`` are both high. Once ``phy_cmd_valid`` is high, the block
holds it and the entry stable until the transfer, with two exceptions. While
the block is in reset, ``phy_cmd_valid`` is low. In a cycle where
``phy_flush`` is high, ``phy_cmd_valid`` is low, no entry transfers, and an
entry presented in an earlier cycle is withdrawn. The PHY must treat a flush as
cancelling whatever was presented to it.

The PHY executes entries strictly in order and accepts an entry only when it
can start it, so the transfer of an entry marks the end of the entry before
it. A DOUT ends when its last beat has been delivered, and WAIT_RB ends when
the target shows ready. The PHY therefore holds at most one entry, the one it
is executing.

``phy_flush`` is high while the block is in reset, in the first cycle after
the block leaves reset, and for one cycle after every stop (an abort, PHY
error, reference read error or restore timeout, section 11). The flush cycle
follows the stop by at most 8 cycles, and entries may still
transfer in between. On a flush the PHY ends the entry it is executing (a
WAIT, WAIT_RB or DOUT), and sends no beat of a flushed burst once it has
accepted a new entry. A die that is busy stays busy, and the next WAIT_RB
waits for it.

2.4 PHY read data
-----------------

Read data arrives on a second valid/ready stream, one beat of 8 bytes per
clock at most.

=============== ====== ===== ===============================================
Port            Dir    Width Description
=============== ====== ===== ===============================================
phy_data_valid  in     1     Beat presented
phy_data_ready  out    1     High whenever the block is out of reset
phy_data        in     64    Beat, byte k of the beat in bits 8k+7:8k
phy_data_last   in     1     Last beat of the DOUT burst
=============== ====== ===== ===============================================

Cell ``i`` of a beat is bit ``i`` of ``phy_data``, and cell ``64 b + i`` of
the page is cell ``i`` of beat ``b``. The block never lowers
``phy_data_ready`` outside reset, so a burst is never stalled. A beat that
arrives while no DOUT is outstanding is dropped and counted in CNT_STRAY.

The block presents a DOUT entry only when it can take the whole burst at one
beat per cycle (read credit, section 9.6). The PHY may insert idle cycles
between beats.

A burst of ``n`` beats must carry ``phy_data_last`` on beat ``n`` and on no
other beat. A last flag on an earlier beat, or a beat ``n`` without it, ends
the job with PHY_LENGTH. Beats that follow a length error are stray. A burst
that stops before beat ``n`` with no last flag stays outstanding, so the next
DOUT waits for read credit, and with WATCHDOG set the job ends with
PHY_TIMEOUT (section 8.3).

2.5 AXI4 master
---------------

The AXI4 master follows the AMBA AXI4 protocol. Only the signals listed are
present. Missing signals take their default values (AxLOCK normal, AxQOS 0,
AxREGION 0, no user signals).

============== ====== ===== ================================================
Port           Dir    Width Value or description
============== ====== ===== ================================================
axi_awid       out    4     0
axi_awaddr     out    48    Burst address, 8-byte aligned
axi_awlen      out    8     0 to 15
axi_awsize     out    3     3 (8 bytes)
axi_awburst    out    2     1 (INCR)
axi_awcache    out    4     4'b0011 (normal, non-cacheable, bufferable)
axi_awprot     out    3     0
axi_awvalid    out    1
axi_awready    in     1
axi_wdata      out    64
axi_wstrb      out    8     8'hFF
axi_wlast      out    1
axi_wvalid     out    1
axi_wready     in     1
axi_bid        in     4     Ignored
axi_bresp      in     2     OKAY or EXOKAY is success, SLVERR or DECERR an
                            error
axi_bvalid     in     1
axi_bready     out    1     High outside reset
axi_arid       out    4     0
axi_araddr     out    48    Burst address, 8-byte aligned
axi_arlen      out    8     0 to 15
axi_arsize     out    3     3 (8 bytes)
axi_arburst    out    2     1 (INCR)
axi_arcache    out    4     4'b0011
axi_arprot     out    3     0
axi_arvalid    out    1
axi_arready    in     1
axi_rid        in     4     Ignored
axi_rdata      in     64
axi_rresp      in     2     OKAY or EXOKAY is success, SLVERR or DECERR an
                            error
axi_rlast      in     1
axi_rvalid     in     1
axi_rready     out    1     High outside reset
============== ====== ===== ================================================

Every burst is INCR, 16 beats or fewer, and never crosses a 4 KB boundary.
The block presents AW only once every W beat of the burst is buffered inside
it, and W beats follow the order of their AW. W beats may be presented before
their AW. Up to 8 write bursts and 4 read bursts may be outstanding. Write
responses and read data may return with any latency and back-pressure.

Because AXI has no one-sided reset, ``rst_n`` is also the reset of this port,
and the interconnect behind it must be reset with the block.

3. Reset
========

The block is in reset while ``rst_n`` is low, and it leaves reset at the
second rising edge of ``clk`` after ``rst_n`` rises. During reset:

* ``apb_pready``, ``phy_cmd_valid``, ``phy_data_ready``, ``axi_awvalid``,
  ``axi_wvalid``, ``axi_bready``, ``axi_arvalid``, ``axi_rready`` and ``irq``
  are low, so no port accepts or offers a transfer;
* ``phy_flush`` is high, so the PHY discards any half-presented entry.

``phy_flush`` stays high in the first cycle after the block leaves reset.

Reset returns every register, queue, counter, command table, histogram set
state and pending restore to its reset value. RAM contents (histogram bins,
page state, window records and class maps) are not cleared, and nothing the
block computes depends on them. The bins of a set are undefined from reset
until the set is first acquired, so software must not rely on reading them
before. An APB access that starts during reset completes once
the reset has released, with ``apb_pready`` low until then, and the first
access after release is served normally.

The PHY is not reset with the block. A reset loses the pending restore of
section 8.5, so software must return every read level it had changed to
offset 0 before it starts new jobs on those dies.

4. Register map
===============

4.1 Summary
-----------

The table lists every register. Addresses not listed are unmapped. Reserved
bits of a register read as zero and ignore writes.

========= ============= ====== =====================================================
Address   Name          Access Description
========= ============= ====== =====================================================
0x0000    ID            RO     0x5259_4752
0x0004    VERSION       RO     0x0001_0001, release 1.1: major in [31:16], minor
                               in [15:0]
0x0008    CMD           WO     Commands, reads as zero
0x000C    STATUS        RO     Engine status
0x0010    IRQ_STATUS    W1C    Interrupt causes
0x0014    IRQ_MASK      RW     Interrupt enables, reset 0
0x0018    WATCHDOG      RW     PHY watchdog in cycles, 0 disables, reset 0
0x0020    COMP_LO       RO     Head completion entry, low word
0x0024    COMP_HI       RO     Head completion entry, high word
0x0030    CNT_PAGES     RO     Pages whose last read completed
0x0034    CNT_READS     RO     Reads whose last beat was counted
0x0038    CNT_STRAY     RO     Stray beats dropped
0x003C    CNT_DOUT_HOLD RO     Cycles a DOUT waited for read credit
0x0040    CNT_STALL     RO     Cycles with phy_data_valid high and phy_data_ready
                               low outside reset
0x0050    LLR_VALLEY    RO     [7:0] valley, [8] valid, of the latest LLR pass
                               (section 14.1)
0x0054    LLR_SOFT0     RO     Soft levels 0 to 3, one byte each, level 0 in [7:0]
                               (section 14.1)
0x0058    LLR_SOFT1     RO     Soft levels 4 to 6, level 4 in [7:0] (section 14.1)
0x005C    LLR_FLAGS     RO     [7:0] zero flags of the A sums, [15:8] of the B sums
0x0060    LLR_0..7      RO     LLR of region k at 0x0060 + 4k, signed 16 bits in
                               [15:0], [31:16] zero
0x0080    ABOVE         RO     Above-range count at 0x0080 + 8 set + 4 context
                               (context 0 is A, 1 is B), wait states
0x0100    DESC0..11     RW     Descriptor staging, word n at 0x0100 + 4n, reset 0
0x0400    LEVEL         RW     Level table, entry i at 0x0400 + 8i (word 0) and
                               0x0404 + 8i (word 1), i from 0 to 25, wait states
                               on read
0x0500    MODE          RW     Mode table, entry m at 0x0500 + 4m, m from 0 to 3,
                               wait states on read
0x0800    TEMPLATE      RW     Template table, entry t at 0x0800 + 4t, t from 0
                               to 127, wait states on read
0x1000    HIST          RO     Bin b of context c of set s at
                               0x1000 + 0x800 s + 0x400 c + 4b, wait states
========= ============= ====== =====================================================

An access gets PSLVERR, and has no effect, when its address is unmapped or
not word aligned, when a write has any PSTRB bit clear, when it writes a
read-only register, when it writes a command table while a job is active or
queued or a restore is pending, when a CMD write sets more than one bit, and
when CMD.PUSH meets a full queue. A read of CMD returns zero without an error.
Command tables may be read at any time. Unmapped and refused reads return
zero.

Ordinary registers complete with no wait state. Command table reads take two
wait states, and histogram and above-range reads one more than the histogram
RAM needs to serve them, at most 300 cycles. An access is decoded in its SETUP
cycle, and a write takes effect at the clock edge that ends the SETUP cycle,
which is the edge where the same-cycle rules of section 15 apply.

The register header ``sw/ryg_rls_regs.h`` gives every address and field.

4.2 CMD
-------

A write to CMD with exactly one of bits 7:0 set, and bits 31:8 clear,
performs that command. A write of zero, or of reserved bits alone, does
nothing. A write with more than one bit set, reserved bits included, is
refused with PSLVERR.

===== ================ =====================================================
Bit   Name             Action
===== ================ =====================================================
0     PUSH             Copy DESC0..11 into the descriptor queue
1     ABORT            Abort the running job and flush the queue (section 11)
2     POP              Remove the head completion entry, no effect when empty
3     RESUME           Clear HALTED and let the queue run again
4     CLEAR_COUNTERS   Set CNT_PAGES to CNT_STALL to zero
5     RELEASE_SET0     Move histogram set 0 from HELD to FREE
6     RELEASE_SET1     Move histogram set 1 from HELD to FREE
7     DISCARD_RESTORE  Drop the pending restore without running it, only
                       while no job is active
===== ================ =====================================================

A release of a set that is not HELD has no effect, and so has DISCARD_RESTORE
while a job is active.

4.3 STATUS
----------

STATUS reports the state of the engine and its queues.

======= ============ ========================================================
Bits    Name         Meaning
======= ============ ========================================================
0       ENGINE_BUSY  The sweep, sequencer, delta engine, set clear or LLR
                     unit is working
1       AXI_BUSY     A write or read burst is queued or outstanding
2       HALTED       A restore timed out, the queue is stopped
3       QUEUE_FULL   A push now would be refused
4       COMP_VALID   COMP_LO and COMP_HI hold an entry
5       JOB_ACTIVE   A job has been taken from the queue and its completion
                     is not yet posted
6       RESTORE_PEND A restore is pending (section 8.5)
11:8    DESC_COUNT   Descriptors waiting in the queue, 0 to 8
20:16   COMP_COUNT   Completion entries waiting to be popped, 0 to 16
25:24   SET0_STATE   0 FREE, 1 FILL, 2 DRAIN, 3 HELD
27:26   SET1_STATE   As SET0_STATE
======= ============ ========================================================

4.4 Interrupts
--------------

Each IRQ_STATUS bit is set by its event and cleared by writing one to it. A
write of one to a bit in the same cycle as its event leaves it set. ``irq`` is
high while ``IRQ_STATUS & IRQ_MASK`` is not zero.

===== ============ =========================================================
Bit   Name         Set when
===== ============ =========================================================
0     COMPLETION   A completion entry is posted
1     OVERFLOW     A push is refused because the queue is full
2     HALTED       The queue halts after a restore timeout
3     SATURATION   A histogram bin or above-range count saturates
4     STRAY        A stray beat is dropped
===== ============ =========================================================

4.5 Counters
------------

The five counters are 32 bits wide, wrap at 2^32, reset to zero and clear on
CMD.CLEAR_COUNTERS. A counter event in the cycle of the clear is lost.

A read completes when its last beat has passed the delta engine. Only a
completed read updates the histogram set and queues its read record, and each
completed read counts once in CNT_READS and in the reads_done of its job. A
page counts once in CNT_PAGES and in the pages_done of its job when its last
read completes. Between clears, CNT_READS therefore grows by the reads_done of
every job (job record beat 1) and CNT_PAGES by the pages_done of every
completion entry, aborted and failed jobs included. Nothing else moves these
two counters. An aborted job writes its job record only when the record's
burst had started before the abort (section 13.2), so its reads_done is not
always visible.

A stop (section 11) drops every read that has not completed. The flush cycle,
in which ``phy_flush`` is high after the stop, decides the outcome by the
number of cycles between the read's last beat and the flush cycle.

============================ ==============================================
Last beat of the read        Outcome
============================ ==============================================
13 or more cycles before     The read completes
5 to 12 cycles before        The read completes or is dropped
4 or fewer cycles before     The read is dropped
Not transferred              The read is dropped
============================ ==============================================

After an abort, the flush cycle is the third cycle after the SETUP cycle of
the CMD.ABORT write, unless a flush for an earlier stop is already due. A read
whose last beat transfers in the cycle before that SETUP cycle or later is
therefore never counted, and one whose last beat transfers 10 or more cycles
before it always is. After PHY_LENGTH, every read whose last beat transfers
before the beat that breaks the length rule completes, and no later read does.

A beat is stray, counts in CNT_STRAY and sets IRQ_STATUS.STRAY, when it
transfers while no DOUT is outstanding. A DOUT is outstanding from the cycle
after its transfer up to its ``page_beats``-th beat or its first beat with
``phy_data_last``, whichever comes first, and at the latest up to the cycle
before a flush cycle. A DOUT that transfers in the cycle before a flush cycle
is cancelled and is never outstanding. Beats of a flushed burst that transfer
before the flush cycle are dropped with their read and are not stray. Every
beat that transfers in the flush cycle or later, the PHY's trailing beats of
the flushed burst included, is stray until a new DOUT is outstanding.

4.6 Descriptor words
--------------------

The descriptor is staged in DESC0..11 and copied into the queue on
CMD.PUSH. The staging registers keep their values after a push.

===== ======= ================= ============================================
Word  Bits    Field             Range or meaning
===== ======= ================= ============================================
0     15:0    job_id            Returned in the completion entry
0     17:16   target            Chip enable 0 to 3
0     19:18   mode              0 SLC, 1 MLC, 2 TLC, 3 QLC
0     23:20   level             Read level of the mode, 0 to levels - 1
                                (1, 3, 7, 15 levels)
0     25:24   order             0 ascending, 1 descending, 2 bisecting
0     26      window            Record the 16,384-cell window of each page
0     27      read_records      Write a page record and per-read records
0     28      hist_dump         Write the histogram set at the job end
0     29      classify          Classify cells with the reference map
0     30      llr               Run the LLR and valley unit at the job end
0     31      hold              Leave the set HELD at the job end
1     23:0    row               Row address of the first page
1     31:24   start             Signed start offset, -128 to +127
2     15:0    column            Column address for ADDR_COL template bytes
2     31:16   pages             Page count, 1 to 65,535
3     23:0    row_stride        Row of page p is row + p row_stride, modulo
                                2^24
3     31:24   step              Offset step, 1 to 255
4     11:0    page_beats        Beats per page, 1 to 2,560
4     20:12   levels            Level count, 1 to 256
4     25:21   repeat            Reads per level, 1 to 16
4     27:26   valley_width      Moving-sum width 2 valley_width + 1
5     11:0    window_start      First beat of the window
5     19:12   soft_step         Soft-level spacing in codes, 0 to 255
6     17:0    bisect_target     Conducting cells to reach per read
7     31:0    result_base       Bits 31:0 of the result base, bits 2:0 zero
8     15:0    result_base       Bits 47:32 of the result base
9     31:0    ref_base          Bits 31:0 of the reference base, bits 2:0 zero
10    15:0    ref_base          Bits 47:32 of the reference base
11    31:0    ref_stride        Bytes between page maps, bits 2:0 zero
===== ======= ================= ============================================

4.7 Command tables
------------------

The level table has one entry for every level of every mode. The entry of
level ``l`` of a mode is at index ``base + l``, with base 0 for SLC, 1 for
MLC, 4 for TLC and 11 for QLC.

===== ======= =============== ==============================================
Word  Bits    Field           Meaning
===== ======= =============== ==============================================
0     6:0     change_start    First template entry of the level change
0     14:8    read_start      First template entry of the page read
0     17:16   encoding        0 two's complement, 1 sign-magnitude, 2 offset
                              binary
0     23:20   field_width     Offset field width, 1 to 8
0     26:24   bit_pos         Bit position of the field's least significant
                              bit, bit_pos + field_width at most 8
0     31      polarity        Data bit value of a non-conducting cell
1     7:0     const_bits      Constant bits of the offset byte
1     15:8    min_offset      Lowest offset the vendor accepts, signed
1     23:16   max_offset      Highest offset the vendor accepts, signed
===== ======= =============== ==============================================

The mode table has one word per cell mode.

===== =============== ======================================================
Bits  Field           Meaning
===== =============== ======================================================
6:0   start_start     First template entry of the job-start template
14:8  end_start       First template entry of the job-end template
===== =============== ======================================================

The template table has 128 entries of ``{kind[3:0], arg[11:0]}`` in bits 15:0.

===== ============ =========================================================
Code  Kind         Emitted PHY entry
===== ============ =========================================================
0     END          None, the template ends
1     CMD          CMD with byte arg[7:0]
2     ADDR         ADDR with byte arg[7:0]
3     ADDR_COL     ADDR with byte arg[0] of the column (0 bits 7:0, 1 bits
                   15:8)
4     ADDR_ROW     ADDR with byte arg[1:0] of the page's row (0 bits 7:0,
                   1 bits 15:8, 2 bits 23:16, 3 zero)
5     DIN          DIN with byte arg[7:0]
6     DIN_OFFSET   DIN with the encoded offset byte
7     WAIT         WAIT of arg cycles
8     WAIT_RB      WAIT_RB
9     TIMING       TIMING with arg
10    DOUT         DOUT of the descriptor's page_beats, held for read credit
11-15 reserved     Treated as END
===== ============ =========================================================

A template runs from its first entry up to its END. Templates that run past
entry 127 wrap to entry 0. Command tables may be written and read only while
no job is active or queued. Every table resets to zero, which makes every
template empty.

The encoded offset byte of offset ``o`` with field width ``w`` and bit
position ``p`` is ``(const_bits & ~mask) | ((field << p) & mask)``, where
``mask`` covers bits ``p`` to ``p + w - 1`` and ``field`` is:

* two's complement: the low ``w`` bits of ``o``;
* sign-magnitude: the sign of ``o`` in bit ``w - 1`` and the low ``w - 1``
  bits of ``|o|`` below it;
* offset binary: the low ``w`` bits of ``o + 2^(w-1)``.

5. Job flow
===========

5.1 Queue
---------

Software writes a descriptor into DESC0..11 and writes CMD.PUSH. The queue
holds up to 8 descriptors, and every accepted descriptor holds a reserved slot
in the 16-entry completion queue, so its completion always fits. A push is
refused with PSLVERR, and sets IRQ_STATUS.OVERFLOW, when 8 descriptors are
queued or when the active job, the queued descriptors, the FLUSHED entries not
yet posted and the unpopped completions together number 16.

Jobs run strictly in order, one at a time. The next descriptor is taken only
after the completion of the previous job has been posted. A descriptor that
fails the checks of section 5.3 completes as INVALID_DESCRIPTOR without any
PHY or AXI activity.

5.2 Completion entry
--------------------

Each job posts exactly one completion entry, in queue order. The head entry is
visible in COMP_LO and COMP_HI while STATUS.COMP_VALID is set, and CMD.POP
removes it.

====== ======= =============== =============================================
Word   Bits    Field           Meaning
====== ======= =============== =============================================
LO     15:0    job_id          From the descriptor
LO     19:16   status          Status code (table below)
LO     20      set_index       Histogram set of the job, zero when set_used
                               is clear
LO     21      set_used        The job acquired a set
LO     22      held            The set was left HELD
LO     23      saturated       A bin or above-range count of the set
                               saturated during the job
LO     31:24   valley          Valley (section 14.1), valid with
                               valley_valid
HI     7:0     bisect_level    Result of the last page of a bisecting job
HI     8       bisect_found    The last page's result reached the target
HI     9       valley_valid    The LLR unit ran to completion
HI     15:10   reserved        Zero
HI     31:16   pages_done      Pages whose last read completed
====== ======= =============== =============================================

Every job ends with one of the status codes below.

===== ==================== ================================================
Code  Name                 Meaning
===== ==================== ================================================
0     OK                   Every read, record and write completed
1     INVALID_DESCRIPTOR   Rejected by the checks of section 5.3
2     ABORTED              Running or not yet completed when ABORT was
                           written
3     FLUSHED              Queued when ABORT was written
4     PHY_TIMEOUT          The watchdog expired, on an entry or in a burst
5     PHY_LENGTH           A burst ended early or late
6     AXI_WRITE_ERROR      A write response carried SLVERR or DECERR
7     AXI_READ_ERROR       A reference map read carried SLVERR or DECERR
===== ==================== ================================================

When several errors occur in one job, the first of PHY_TIMEOUT, PHY_LENGTH
and AXI_READ_ERROR decides the status, and ends the sweep at once. An abort
turns the status of a job whose completion is not yet posted into ABORTED,
whatever it was. AXI_WRITE_ERROR replaces only OK, and does not stop the job:
every remaining write of the job is still issued. The completion entry holds
the final status. The job record holds the status known when the record was
formed, so it shows OK or the sweep's error even when a later write response,
its own included, fails. The response of an earlier write of the job can
arrive in the cycles in which the record is formed, and software cannot see
which came first, so the record can then show OK or AXI_WRITE_ERROR.

5.3 Descriptor checks
---------------------

A descriptor is rejected as INVALID_DESCRIPTOR when any of these holds:

* ``level`` is not below the level count of ``mode``;
* ``order`` is 3;
* ``pages``, ``page_beats``, ``levels``, ``repeat`` or ``step`` is zero, or
  ``page_beats`` exceeds 2,560, ``levels`` exceeds 256 or ``repeat``
  exceeds 16, in every order, bisecting included;
* a visited offset of a histogram order lies outside the level's
  ``min_offset`` to ``max_offset``, or outside -128 to +127 (the first and
  last levels are checked, with ``start + (levels - 1) step`` in ascending
  order and ``start - (levels - 1) step`` in descending order);
* the bisecting start offset lies outside ``min_offset`` to ``max_offset``;
* ``window`` is set and ``window_start + 256`` exceeds ``page_beats``;
* ``llr`` is set and ``classify`` is clear;
* the order is bisecting and any of ``window``, ``hist_dump``, ``classify``,
  ``llr`` or ``hold`` is set;
* ``result_base`` is not 8-byte aligned, or ``classify`` is set and
  ``ref_base`` or ``ref_stride`` is not 8-byte aligned.

5.4 Running a job
-----------------

A histogram job acquires a set (section 10), then runs for every page in turn:

1. the class map of the page is loaded when ``classify`` is set (section 12);
2. for every level in sweep order, the page is read ``repeat`` times.

The row of page ``p`` is ``row + p row_stride`` modulo 2^24. After the last
read of the job, the swept level is restored to offset 0, the set moves to
DRAIN once every histogram update has landed, the LLR unit runs when asked,
the histogram dump is written, the set becomes FREE or HELD, the job record is
written, and the completion is posted once every write of the job has its
response.

The set is acquired, and the class map of the first page fetched, while the
pending restore and the job-start template run. A job that finds no FREE set
runs them and the entries of its first read up to the DOUT, which waits for
read credit (section 9.6) until a set is acquired. A job that ends before it
acquired a set completes with set_used clear.

6. Command templates of a job
=============================

The sequencer emits PHY entries from templates. Every entry carries the job's
target. For a job it runs, in order:

1. the pending restore, when one is pending (section 8.5);
2. the job-start template of the job's mode;
3. for every read, the level-change template of the job's level when the read's
   offset differs from the previous read's offset, or when the read is the
   first of the job, with DIN_OFFSET giving the encoded offset of the read;
   then the page-read template, whose DOUT entry is presented only with read
   credit;
4. after the last read of a job that has not failed, the restore: the
   level-change template with offset 0, followed by the job-end template of
   the mode.

A DIN_OFFSET entry carries the encoded offset of the read in a level change
and in a page-read template, and an encoded offset 0 in every other template.
Both templates of a restore, its level change and its job-end template, use
the restored level's encoding, also when a job runs them as the pending
restore. The start template of a job uses that job's level encoding.

The sequencer may present the first entries of the next read while a DOUT
burst is still running, so the gap between the last beat of one read and the
first entry of the next level is set by the PHY. In bisecting order the next
offset follows the decision on the read's conducting count, a few cycles after
the last beat.

A PHY error (PHY_TIMEOUT or PHY_LENGTH), a reference read error and an abort
stop the sequencer and flush the PHY (section 11). The restore of step 4 is
then left pending.

Templates are programmed by these rules, which the block does not check. A
page-read template holds exactly one DOUT, and no other template holds one. A
walk that meets no END stops after 128 entries. The level table's
``min_offset`` and ``max_offset`` lie within the range that the entry's
encoding and field width can represent (a sign-magnitude field of 8 bits, for
example, cannot represent -128).

7. Sweep orders and binning
===========================

7.1 Levels
----------

Level ``i`` of a histogram job, for ``i`` from 0 to ``levels - 1``, has offset
``start + i step`` in ascending order and ``start - i step`` in descending
order. Each level is read ``repeat`` times in a row. Reads of a page are
numbered in time order from 0, and read ``n`` is repeat ``n mod repeat`` of
level ``n / repeat``.

A cell conducts in a read when its data bit differs from the level's
``polarity``. A cell conducts at a level when it conducts in at least one
repeat of the level.

7.2 Binning
-----------

Bin ``b`` of a context holds the cells binned at offset ``b - 128``. The
above-range count holds the cells that never conducted in the page's sweep.
Every cell of a page is binned exactly once per page, or counted above range.

================ ==========================================================
Order            Bin of a cell
================ ==========================================================
Ascending        The offset of the first level at which it conducts
Descending       Let ``i1`` be the first level at which it conducts and
                 ``i2`` the first later level at which it does not. The bin
                 is the offset of level ``i2 - 1``, or of the last level
                 when there is no ``i2``
Either           Above range when it conducts at no level
================ ==========================================================

Both orders give the same bin to every cell whose conducting levels form one
run of consecutive visited levels. A cell with two separate runs is binned at
the lowest offset of the run met first in sweep order. In descending order a
cell is binned when the last repeat of level ``i2`` ends, or at the last read
of the page.

Bisecting jobs bin nothing.

7.3 Per-read counts
-------------------

Every read produces the counts below over all cells of the page.

============= =============================================================
Count         Cells counted
============= =============================================================
conducting    Conducting in this read
flip_backs    On the first repeat of level ``i`` > 0, ascending: conducted
              in the previous read and not now; descending: did not
              conduct in the previous read and conducts now. Zero on other
              reads and in bisecting order
toggles       On repeat ``r`` > 0: conduction differs from repeat ``r - 1``
              of the same level
binned_x      Binned by this read at the rule's offset, of class x (A, B or
              other). Ascending: at this read's offset. Descending: on the
              last repeat of level ``i`` > 0, at level ``i - 1``'s offset
last_x        Descending, last read of the page: binned at the last level
              because they still conduct there. Zero otherwise
above_x       Last read of the page: cells that never conducted
============= =============================================================

Binned, last and above counts are zero in bisecting order. The counts of a
read update the histogram set: ``binned`` at the read's bin offset, ``last`` at
the last level's offset and ``above`` in the above-range counts. Flip-backs and
toggles never move a cell to another bin.

7.4 Window
----------

When ``window`` is set, each page keeps a 10-bit record for each of the 16,384
cells in beats ``window_start`` to ``window_start + 255``. Bits 7:0 hold the
lowest offset at which the cell conducted, bit 8 is set when it conducted at
any level, and bit 9 is set when it ever flipped back or toggled. A cell that
never conducted has bits 8:0 zero. The record of a cell is therefore its first
conducting read in level order, in both orders.

7.5 Bisecting order
-------------------

A bisecting job reads the start offset first. After all repeats of a level it
compares the conducting count summed over the repeats with ``bisect_target``
times ``repeat``. Below the target the next level is above the current one,
otherwise below. The first move is ``step``, each later move is half the
previous one rounded down, and the search stops after the read that follows a
move of one code, so a job reads at most 9 levels per page. A move is clamped
to the level's ``min_offset`` and ``max_offset``, and the clamped level is
read even when it equals the current one. The result of a page is the lowest
visited offset whose summed count reached the target, with bisect_found set,
or zero with bisect_found clear. Bisecting jobs acquire no histogram set.

8. Sequencer rules
==================

8.1 Level changes
-----------------

The level-change template is issued before the first read of every job,
because the die's offset is not known then, and before every read whose
offset differs from the previous read of the job.

8.2 Read credit and DOUT
------------------------

A DOUT entry is presented only while the block holds read credit for a whole
burst. Cycles in which the DOUT is ready to be presented but waits for credit
are counted in CNT_DOUT_HOLD.

8.3 Watchdog
------------

When WATCHDOG is not zero, the sequencer counts the cycles in which an entry
is presented and not accepted, or a DOUT burst is outstanding with no beat
arriving. The count restarts on every accepted entry, every beat and every
stop. When it reaches WATCHDOG the job ends with PHY_TIMEOUT. A WATCHDOG value
lowered below the running count expires at the next stalled cycle. While
WATCHDOG is zero the count stays at zero, so a value written later counts from
the next stalled cycle.

8.4 Target and address bytes
----------------------------

ADDR_ROW takes bytes of the current page's row and ADDR_COL bytes of the
descriptor's column. DOUT carries the descriptor's page_beats.

8.5 Pending restore
-------------------

The sequencer keeps one pending restore, ``{target, mode, level}``. It is set
when the first entry of a job's first level-change template is accepted, and
cleared when the last entry of a restore is accepted. A job that never issued
a level change leaves it untouched.

When a job starts and a restore is pending, the sequencer runs that restore
(the level-change template of the pending level with offset 0, then the
job-end template of the pending mode, on the pending target) before the job's
start template. The restore uses the command tables as they are when it runs,
so while a restore is pending the tables cannot be written (section 4.1).
STATUS.RESTORE_PEND shows a pending restore, and CMD.DISCARD_RESTORE drops it,
for example when its die no longer answers.

When the watchdog expires during a restore, either the pending restore of a
starting job or the job's own restore at its end, the job ends with
PHY_TIMEOUT, the PHY is flushed, the restore stays pending, and the queue
halts (STATUS.HALTED and IRQ_STATUS.HALTED). The histogram dump and the LLR
pass are then skipped and the job record is written. CMD.RESUME lets the next
job run, and that job starts with the restore again. An abort while the queue
is halted flushes the queued jobs and leaves HALTED set.

An abort or error that meets a restore stops it. The restore stays pending
unless its last entry had already been accepted. An entry that transfers in
the cycle of a stop counts as accepted.

9. Page delta engine
====================

9.1 Page state
--------------

The engine keeps state for every cell of the page. The first read of a page
ignores any stored state. Page state is not visible to software.

9.2 Stray beats
---------------

A beat arriving while no DOUT is outstanding is dropped, counted in
CNT_STRAY and sets IRQ_STATUS.STRAY.

9.3 Rate
--------

The engine takes one beat per cycle with any pattern of gaps, with every cell
in one bin, in every order and with the window anywhere in the page.

9.4 Per-read records
--------------------

With ``read_records`` set, every read writes one record (section 13.4).

9.5 Sums
--------

For every page, the bins and above-range count of context A grow by the number
of class A cells, those of context B by the number of class B cells, and cells
of class other are counted only in the per-read records.

9.6 Read credit
---------------

Credit for the next DOUT is granted only while no DOUT burst is outstanding
and no length error has been seen since the last stop, and when the page
state, the class map of the page (with ``classify``), a window record buffer
(with ``window``, on the first read of a page), the histogram set (except in
bisecting order) and a per-read record slot are all ready.

10. Histogram sets
==================

The block has two histogram sets. Each holds contexts A and B, of 256 bins and
one above-range count each, all 32 bits wide. Bins and above-range counts
saturate at 2^32 - 1. An update that would carry a count past 2^32 - 1 sets
the set's saturation flag, the completion's saturated bit and
IRQ_STATUS.SATURATION. A count that reaches exactly 2^32 - 1 sets nothing.

A set moves through these states:

============ ===============================================================
State        Meaning
============ ===============================================================
FREE         Not owned. Contents stay readable
FILL         Owned by the running histogram job, being cleared or updated
DRAIN        Read by the LLR unit and the histogram dump
HELD         Left by a job with ``hold`` until software releases it
============ ===============================================================

A histogram job acquires the least recently filled FREE set, set 0 first after
reset, and clears all its bins and above-range counts before the first DOUT of
the job. When neither set is FREE the job waits, engine busy, until software
releases one or aborts. At the job end the set moves to DRAIN once every
update of the job has landed, then to HELD when ``hold`` is set and to FREE
otherwise, before the completion is posted. An aborted job's set moves the
same way, and its contents are then undefined.

Software may read any bin or above-range count of either set at any time.
When a read meets an update of the same bin, it returns the value either
before or after that update, and the order is free. Reads never return a
value that was not the bin's value at some cycle of the read.

"Least recently filled" orders the sets by the time they were last acquired.
An acquire that an abort cancelled before it took a set changes nothing. A
software release in the cycle a set becomes HELD has no effect.

11. Abort, errors and reset
===========================

11.1 Abort
----------

A write of CMD.ABORT stops the running job and drops every queued job. Within
32 cycles of the write, STATUS.ENGINE_BUSY is clear: the sequencer has stopped
and flushed the PHY, the delta engine has dropped the partial read, and the
set clear, the LLR unit and the class-map fetch have stopped issuing work. The
writer starts no new burst, and bursts already started complete.

The running job completes as ABORTED once every write response of the job has
arrived, and every dropped job completes as FLUSHED, in queue order. Read beats
of the class-map fetch may still arrive after the ABORTED completion, and
STATUS.AXI_BUSY stays set until they and the last write response have arrived.
A job whose completion is posted in the cycle of the abort
write keeps its own status. Every job taken from the queue and not yet
completed is the running job. An abort with no job active and an empty queue
does nothing. Every other abort flushes the PHY once (section 2.3), also when
only the result writes of the running job are left, and a flush already due
for an earlier stop serves the abort as well. A flush is due when the abort's
write takes effect before its flush cycle has passed. An abort whose write
takes effect at the edge that ends the flush cycle, or later, while a job is
still active or queued, flushes once more. The read level is left at its last
offset, and the pending restore (section 8.5) puts it back before the next
job. The reads and pages that completed before the stop are counted, and the
completion's pages_done holds the pages among them (section 4.5).

11.2 PHY and reference read errors
----------------------------------

PHY_TIMEOUT, PHY_LENGTH and AXI_READ_ERROR flush the PHY and end the job at
once, and the restore is left pending. The reads completed before the error
keep their records and their histogram updates, and the pages completed before
it keep their page records and window dumps. The job record is written, the
histogram dump and LLR pass are skipped, and the queue goes on with the next
job, except after a restore timeout (section 8.5). Which reads completed
before the error follows from the flush cycle (section 4.5), and the job
record's reads_done and pages_done equal what the job added to CNT_READS and
CNT_PAGES.

The set of a failed job moves as at the end of any job (section 10), to HELD
with ``hold`` and to FREE otherwise, and its contents are the updates of the
reads completed before the error.

11.3 Reset
----------

Section 3 gives the reset behaviour.

12. Reference map
=================

With ``classify`` set, each page has a class map in host memory at
``ref_base + p ref_stride``, 2 bits per cell, ``page_beats * 16`` bytes long.
Cell ``c`` of the page is held in bits ``2 (c mod 32) + 1 : 2 (c mod 32)`` of
64-bit word ``c / 32``. Class 0 is A (the lower of the two adjacent states),
class 1 is B and classes 2 and 3 are other. Without ``classify`` every cell is
class A.

The map of page ``p + 1`` is fetched while page ``p`` is swept, into the
second of two buffers. An error response ends the job with AXI_READ_ERROR, and
read bursts already issued are drained. An error response on a beat that is
drained after the job has ended, by an error, an abort or its own end, is
ignored. It neither flushes the PHY nor changes any status.

13. Results in host memory
==========================

13.1 Layout
-----------

All results of a job are written at offsets from ``result_base``.

=============== =============== ============================================
Offset          Size            Contents
=============== =============== ============================================
0x0000          22 beats        Job record
0x0100          257 beats       Histogram dump, with ``hist_dump``
0x1000 + p B    B bytes         Block of page ``p``
=============== =============== ============================================

The page block size ``B`` is ``W + R``, where ``W`` is 20,480 with ``window``
and 0 without, and ``R`` is ``64 (1 + slots repeat)`` with ``read_records``
and 0 without. ``slots`` is ``levels`` in histogram orders and 9 in bisecting
order. A page block holds the window dump at offset 0, the page record at
offset ``W`` and read record ``n`` at offset ``W + 64 + 64 n``. Unused read
record slots of a bisecting page are not written.

13.2 Job record
---------------

The job record is written for every job that ran, that is every status other
than INVALID_DESCRIPTOR, FLUSHED and ABORTED. An abort that meets a record
whose burst has already started lets that burst complete (section 11.1), so the
record of an aborted job can reach memory, holding the status known when the
record was formed. Beats are 64-bit little-endian words.

====== ======== ============================================================
Beat   Bits     Field
====== ======== ============================================================
0      15:0     job_id
0      19:16    status
0      20       set_index
0      21       set_used
0      22       held
0      23       saturated
0      24       valley_valid
0      25       bisect_found, the last page's result reached the target
0      47:32    pages_done
1      31:0     reads done
1      39:32    bisect_level
2      7:0      valley (section 14.1)
2      63:8     soft levels 0 to 6 (section 14.1), level k in bits
                8k+15:8k+8
3      63:0     LLR 0 to 3, LLR k in bits 16k+15:16k
4      63:0     LLR 4 to 7
5      7:0      zero flags of the A sums, bit k for region k
5      15:8     zero flags of the B sums
6-13   39:0     A sum of region 0 to 7
14-21  39:0     B sum of region 0 to 7
====== ======== ============================================================

Bits not listed are zero. Beats 2 to 21 are zero when the LLR unit did not
run.

13.3 Histogram dump
-------------------

Beat ``b`` from 0 to 255 holds bin ``b`` of context A in bits 31:0 and of
context B in bits 63:32. Beat 256 holds the above-range counts the same way.

13.4 Page and read records
--------------------------

Each record is 8 beats. The page record is written after the last read of the
page.

====== ======== ============================================================
Beat   Bits     Page record field
====== ======== ============================================================
0      15:0     Page index
0      28:16    Reads of the page
0      55:32    Row address
1      7:0      bisect_level of the page
1      8        bisect_found of the page
2-7             Zero
====== ======== ============================================================

The read record of read ``n`` holds its counts.

====== ======== ============================================================
Beat   Bits     Read record field
====== ======== ============================================================
0      15:0     Page index
0      28:16    Read index ``n`` in the page
0      39:32    Offset of the read
0      43:40    Repeat index
1      31:0     conducting
1      63:32    flip_backs
2      31:0     toggles
3      31:0     binned_a
3      63:32    binned_b
4      31:0     last_a
4      63:32    last_b
5      31:0     above_a
5      63:32    above_b
6      31:0     binned_other
6      63:32    last_other
7      31:0     above_other
====== ======== ============================================================

13.5 Window dump
----------------

The window dump of a page is 2,560 beats. Beat ``10 w + k`` holds bits
``64 k + 63 : 64 k`` of the 640-bit window word ``w``, and the record of cell
``i`` of window beat ``w`` lies in bits ``10 i + 9 : 10 i`` of that word.

14. LLR and valley unit
=======================

14.1 Valley
-----------

With ``llr`` set, the unit runs once the set is in DRAIN. Let ``v_0 < v_1 <
... < v_(n-1)`` be the visited offsets in increasing order, and ``A_j`` and
``B_j`` the bins at ``v_j``. The unit finds the peak ``pA`` as the index of the
largest ``A_j`` and ``pB`` as the index of the largest ``B_j``, each with ties
going to the lowest index. The moving sum ``M_j`` is the sum of ``A_k + B_k``
for ``k`` from ``j - h`` to ``j + h``, ``h = valley_width``, with indices
outside 0 to ``n - 1`` contributing zero. The valley is ``v_j`` for the ``j``
with the smallest ``M_j`` among ``max(min(pA, pB), 1)`` to ``max(max(pA, pB),
1)``, with ties going to the lowest ``j``. With ``n = 1`` the valley is
``v_0``.

The valley and the soft levels of section 14.2 are offsets, and every register,
completion field and job record field that holds one gives it as an 8-bit
two's complement value.

14.2 Soft levels and regions
----------------------------

Soft level ``k`` from 0 to 6 is ``valley + (k - 3) soft_step``, clamped to
-128 to +127. A bin at offset ``b`` falls in region ``r``, the number of soft
levels strictly below ``b``, and the above-range counts fall in region 7.
Region sums of A and B are 40 bits wide and never wrap.

14.3 LLR values
---------------

The LLR of region ``r`` is ``log2(SA_r) - log2(SB_r)``, a signed 16-bit value
with 8 fraction bits. When ``SB_r`` is zero and ``SA_r`` is not, the B zero
flag is set and the LLR is +32,767. When ``SA_r`` is zero and ``SB_r`` is not,
the A zero flag is set and the LLR is -32,768. When both are zero, both flags
are set and the LLR is 0. Every other LLR lies within 1/16 of the
double-precision ``log2(SA_r / SB_r)``.

The unit computes log2 with the table-lookup conversion of Haselman, A
Comparison of Floating Point and Logarithmic Number Systems on FPGAs,
section 4.5. Its results go to the job record, to the LLR registers and, as
the valley, to the completion entry. The LLR registers hold the results of the
latest LLR pass until the next pass starts, and are zero after reset. The job
record is the copy kept for each job.

14.4 Log2 conversion
--------------------

A region sum ``x`` of up to 40 bits is written as ``2^k (1 + f)``, with ``k``
the position of its leading one and ``f`` the bits below it, of which the
leading 16 are kept. The integer part of the result is ``k``. The fraction is
``T[i] + D[i] t + C[i, j]``, where ``i`` is the leading 4 bits of ``f``, ``t``
the next 12 bits as a fraction of a segment, and ``j`` the leading 4 bits of
``t``. The result carries 16 fraction bits, and the LLR is the difference of
two results rounded to 8 fraction bits.

The tables are listed below.

============== ============ ==========================================================
Table          Size         Contents
============== ============ ==========================================================
Segment base   16 x 16 bits ``T[i] = log2(1 + i/16)``, rounded to 16 fraction bits
Segment step   16 x 13 bits ``D[i] = T[i+1] - T[i]``
Correction     256 x 6 bits Error of the interpolation at the centre of
                            sub-interval ``j`` of segment ``i``
============== ============ ==========================================================

The linear interpolation alone is off by at most ``h^2 / (8 ln 2)``, with
``h = 1/16``, which is 7.0e-4. The correction leaves the error of the curve
inside a sub-interval, at most ``h^2 / (64 ln 2)`` (8.8e-5). Dropping the
mantissa bits beyond 16 adds at most ``2^-16 / ln 2`` (2.2e-5), and each table
value is rounded to half of ``2^-16``. A log2 is therefore within 1.5e-4, an
LLR within 3.0e-4 before its rounding and within 2.3e-3 after it, well inside
the 1/16 that is required. The table-lookup scheme follows Haselman, A
Comparison of Floating Point and Logarithmic Number Systems on FPGAs,
section 4.5, where the fraction comes from a ROM indexed by the mantissa and a
second small ROM holds the correction of an approximation.

15. Meeting requests
====================

The table gives the outcome wherever two requests meet on one resource.

====================================== ====================================
Requests                               Outcome
====================================== ====================================
APB read of a bin and its update       Old or new value, order free
CMD.PUSH and a full queue              PSLVERR, OVERFLOW set, no effect
CMD.ABORT and a completion posted in   The completion keeps its status
the same cycle
CMD.POP and a completion posted in     Both take effect
the same cycle
IRQ_STATUS write-one and its event     The bit stays set
Command table write and an active or   PSLVERR, no effect
queued job
CMD.RELEASE_SETn and a set not HELD    No effect
CMD.CLEAR_COUNTERS and a count event   The event is lost
Two histogram jobs and one FREE set    The job waits until a set is FREE
A bisecting job and two HELD sets      The job runs, it needs no set
Abort or error and a restore in        The restore stops and stays pending,
progress                               unless its last entry was accepted
Abort in the cycle a job would leave   The job stays queued and is FLUSHED
the queue
CMD.PUSH while FLUSHED entries wait    Counted against the 16 slots
Command table write and a pending      PSLVERR, no effect
restore
Release and a set becoming HELD in     The release has no effect
the same cycle
CMD.RESUME and a restore timeout in    The queue halts
the same cycle
CMD.RELEASE_SETn and an error that     The job takes the set only if the
ends a job waiting for a set           release lands first, and its
                                       completion's set_used tells which
An error and the clear of the job's    The clear runs to its end before the
set                                    set moves to DRAIN
CMD.ABORT and the clear of the job's   The clear stops, and the set's
set                                    contents are undefined
====================================== ====================================
