.. =============================================================================
.. interface.rst
.. Ports, registers and behaviour of the read-retry sequencer
.. =============================================================================

=======================================================
Rayong-RRS read-retry sequencer interface specification
=======================================================

1. Design
=========

The read-retry sequencer (RRS) runs the reads of one SSD channel of up to
four dies. A request asks for one codeword of one page of one die, up to 640
beats of 8 bytes. The block reads it at the die's tracked read levels and
streams it to an LDPC decoder as 5-bit channel LLRs. When the decoder reports a
failure, the block reads the codeword again at the next step of a read-retry
table. Once the hard retries are spent it can make one soft attempt: seven
reads at levels shifted around the centre, combined per cell into a 3-bit
region and mapped through an LLR table in the format that Rayong-RLS produces.

The block keeps the channel busy across dies. While one die senses a page,
others transfer data or take commands, and the dies are polled for ready
instead of holding the channel on a ready/busy wait. Every vendor byte comes
from tables loaded through APB, in the formats of the RLS command tables
wherever they serve, so the block has one build.

The block runs on one clock, ``clk``, with one active-low asynchronous reset,
``rst_n``. The reference flow targets 64 MHz on IHP SG13G2.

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

The APB4 slave follows the AMBA APB protocol, version 2.0 (APB4), with 16-bit
byte addresses and 32-bit registers. Every access completes with no wait
state.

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

2.3 PHY command interface
-------------------------

The PHY command interface is the one of Rayong-RLS, unchanged: entries of
``{kind[2:0], target[1:0], arg[15:0]}`` on a valid/ready stream, strict
in-order execution by the PHY, at most one entry held by it, and a one-cycle
``phy_flush`` that withdraws a presented entry and ends the entry being
executed. The RLS interface specification, section 2.3, gives the entry kinds
and the handshake rules, and they hold here word for word, with two
differences. A DOUT entry carries the codeword's beat count (1 to 640) or 1
for a status poll. The block issues WAIT_RB only where a template holds one,
and the templates of its read flow need none.

============== ====== ===== ================================================
Port           Dir    Width Description
============== ====== ===== ================================================
phy_cmd_valid  out    1     Entry presented
phy_cmd_ready  in     1     PHY accepts the entry
phy_cmd_entry  out    21    Entry, ``{kind[2:0], target[1:0], arg[15:0]}``
phy_flush      out    1     Flush request
============== ====== ===== ================================================

``phy_flush`` is high while the block is in reset, in the first cycle after
the block leaves reset, and for one cycle after every PHY error and every abort
that finds STATUS.BUSY set (section 9). Each of these events has a flush cycle
of its own, and events in the same cycle share one. The flush cycle follows its
event by at most 8 cycles.

2.4 PHY read data
-----------------

The read-data stream is also the RLS's (RLS interface specification, section
2.4): one beat of 8 bytes per clock at most, cell ``i`` of a beat in bit ``i``
of ``phy_data``, and a burst of ``n`` beats carries ``phy_data_last`` on beat
``n`` and on no other.

=============== ====== ===== ===============================================
Port            Dir    Width Description
=============== ====== ===== ===============================================
phy_data_valid  in     1     Beat presented
phy_data_ready  out    1     High whenever the block is out of reset
phy_data        in     64    Beat
phy_data_last   in     1     Last beat of the DOUT burst
=============== ====== ===== ===============================================

The block never lowers ``phy_data_ready`` outside reset and takes every beat
of every kind of burst at one per cycle. A beat that arrives while no DOUT is
outstanding, or in the flush cycle, is stray: it is dropped and counted in
CNT_STRAY_BEATS.

2.5 Request stream
------------------

Requests arrive on a valid/ready stream. A request transfers on a rising edge
where ``req_valid`` and ``req_ready`` are both high. ``req_ready`` is high
when a context is free and the block is out of reset, except while
STATUS.ABORTING or STATUS.RESTORING is set. Each is set from the second cycle
after the CMD.ABORT or CMD.RESTORE write takes effect (sections 9.3 and 9.4).

========== ====== ===== ====================================================
Port       Dir    Width Description
========== ====== ===== ====================================================
req_valid  in     1     Request presented
req_ready  out    1     Request accepted
req_desc   in     77    Request descriptor (table below)
========== ====== ===== ====================================================

The descriptor fields are the following, from bit 0 upward.

======= ============ ======================================================
Bits    Field        Meaning
======= ============ ======================================================
7:0     tag          Host tag, returned in the completion
9:8     target       Die, 0 to CFG.DIE_LAST
33:10   row          Row address of the page
49:34   column       Column of the codeword's first byte
59:50   beats        Codeword length in beats, 1 to 640
63:60   page_type    Entry of the page-type table
67:64   group        Entry of the tracked-level and history tables
69:68   llr_table    LLR table of the soft attempt
75:70   hard_limit   Hard attempts before the soft attempt, 0 to 63
76      soft_enable  Make a soft attempt once the hard attempts fail
======= ============ ======================================================

2.6 Completion stream
---------------------

Every accepted request completes exactly once on a valid/ready stream. A
completion transfers where ``cmp_valid`` and ``cmp_ready`` are both high, and
the block holds ``cmp_valid`` and the entry stable until then. The order of
completions of different requests is free.

========== ====== ===== ====================================================
Port       Dir    Width Description
========== ====== ===== ====================================================
cmp_valid  out    1     Completion presented
cmp_ready  in     1     Host takes the completion
cmp_entry  out    40    Completion entry (table below)
========== ====== ===== ====================================================

The completion entry is given below.

======= ============ ======================================================
Bits    Field        Meaning
======= ============ ======================================================
7:0     tag          Tag of the request
11:8    status       Status (table below)
17:12   attempts     Hard attempts started (section 4.5)
22:18   step         Retry step of the last hard attempt started, or the
                     history step when none started
23      soft_started The soft attempt was started (section 4.5)
39:24   info         ``vrd_info`` of the last matched verdict, else zero
======= ============ ======================================================

The status codes are the following.

===== ================ ======================================================
Code  Name             Meaning
===== ================ ======================================================
0     OK               A verdict passed
1     INVALID          The descriptor failed its check (section 5.1)
2     UNCORRECTABLE    The last attempt failed
3     SOFT_RANGE       The soft attempt was due and a level's range is too
                       narrow for it
4     ABORTED          CMD.ABORT ended the request
5     PHY_TIMEOUT      The watchdog expired on a template or burst of the
                       request
6     PHY_LENGTH       A burst of the request broke the length rule
7     STATUS_FAIL      A poll of the request's read showed ready and fail
8     DIE_TIMEOUT      The die stayed busy for POLL_LIMIT polls
9     VERDICT_TIMEOUT  No verdict came within VERDICT_TIMEOUT cycles
===== ================ ======================================================

2.7 LLR stream
--------------

Codewords go to the decoder as deliveries on a valid-only stream with credit
flow control. The block sends at most one beat per cycle, and the consumer
must take every beat presented. The beats of one delivery go out in order and
deliveries never interleave.

============ ====== ===== ===================================================
Port         Dir    Width Description
============ ====== ===== ===================================================
llr_valid    out    1     Beat presented
llr_data     out    320   64 channel LLRs, the LLR of cell ``i`` in bits
                          ``5i+4:5i``, two's complement in -15 to +15
llr_last     out    1     Last beat of the delivery
llr_aborted  out    1     The delivery was cut, valid with ``llr_last``
llr_tag      out    4     Delivery tag, the same on every beat of a delivery
llr_credit   in     1     One codeword slot granted, per cycle high
llr_link_up  out    1     Low while the block is in reset
============ ====== ===== ===================================================

A positive LLR favours bit 0. A credit is a slot for one whole codeword. The
credit count is zero after reset. When ``llr_link_up`` rises, the consumer
grants one credit for each free slot, having dropped any partial delivery and
every verdict it owed. It grants at most 8 slots in all, and it is reset only
together with the block or while ``llr_link_up`` is low.

A delivery normally sends exactly the codeword's beats, the last with
``llr_last`` high and ``llr_aborted`` low. A delivery that ends early sends a
closing beat whose 64 LLRs are zero, with ``llr_last`` and ``llr_aborted``
high. For a length error (section 7.1) the closing beat takes the place of the
beat that broke the rule. For a flush it follows the last beat sent. A
delivery therefore never sends more beats than the codeword has. A delivery
whose first beat did not arrive before the flush cycle sends nothing.

2.8 Verdict stream
------------------

The decoder returns one verdict for every delivery that sent a beat, after the
delivery's last beat, and returns its credit at or after the verdict.

=========== ====== ===== ===================================================
Port        Dir    Width Description
=========== ====== ===== ===================================================
vrd_valid   in     1     Verdict presented
vrd_ready   out    1     High whenever the block is out of reset
vrd_tag     in     4     Tag of the delivery
vrd_pass    in     1     The codeword decoded
vrd_info    in     16    Decoder information, copied to the completion
=========== ====== ===== ===================================================

A verdict is matched when its tag is reserved by a delivery whose last beat
was sent and whose context still waits for it. A verdict whose tag is
reserved but whose context no longer waits (a timed-out or aborted request)
is late: it frees the tag and is dropped. A verdict whose tag is not reserved,
or whose delivery has not sent its last beat, is stray and dropped. Late and
stray verdicts are counted in CNT_STRAY_VERDICTS and set IRQ_STATUS.STRAY.

3. Reset
========

The block is in reset while ``rst_n`` is low, and it leaves reset at the
second rising edge of ``clk`` after ``rst_n`` rises. During reset
``apb_pready``, ``phy_cmd_valid``, ``phy_data_ready``, ``req_ready``,
``cmp_valid``, ``llr_valid``, ``llr_link_up``, ``vrd_ready`` and ``irq`` are
low, and ``phy_flush`` is high. ``phy_flush`` stays high in the first cycle
after the block leaves reset.

Reset returns every register, table, counter, context, credit, tag and level
cache to its reset value. Every table resets to zero. Every die's state is
unknown after reset, so the first request on a die polls it before its first
level change (section 6.3). The soft-buffer contents are not cleared, and
nothing the block computes depends on them.

The PHY, the dies and the decoder are not reset with the block. The decoder
follows the rule of section 2.7. The dies keep the offsets last written to
them, so software that needs them at zero runs CMD.RESTORE after a reset. The
first access or request in the cycle after reset ends is served normally.

4. Registers and tables
=======================

4.1 Summary
-----------

The table lists every register. Addresses not listed are unmapped. Reserved
bits read as zero and ignore writes.

========= ================== ====== =============================================
Address   Name               Access Description
========= ================== ====== =============================================
0x0000    ID                 RO     0x5259_5253
0x0004    VERSION            RO     0x0001_0000, major in [31:16], minor in
                                    [15:0]
0x0008    CMD                WO     Commands, reads as zero
0x000C    STATUS             RO     Sequencer status
0x0010    TAGS               RO     [15:0] delivery tags reserved
0x0014    IRQ_STATUS         W1C    Interrupt causes
0x0018    IRQ_MASK           RW     Interrupt enables, reset 0
0x001C    CFG                RW     Configuration, locked
0x0020    WATCHDOG           RW     [15:0] PHY watchdog in cycles, 0 disables
0x0024    POLL_DELAY         RW     [15:0] array read to first poll, cycles
0x0028    POLL_INTERVAL      RW     [15:0] status beat to next poll, cycles
0x002C    POLL_LIMIT         RW     [15:0] busy polls before DIE_TIMEOUT, 0
                                    disables
0x0030    VERDICT_TIMEOUT    RW     [23:0] delivery end to verdict, cycles, 0
                                    disables
0x0034    STATUS_BITS        RW     [7:0] ready mask, [15:8] fail mask, reset
                                    0x0000_0140
0x0038    HARD_LLR           RW     [3:0] magnitude of hard LLRs
0x0040    CNT_ACCEPTED       RO     Requests accepted
0x0044    CNT_COMPLETED      RO     Completions taken by the host
0x0048    CNT_ARRAY_READS    RO     Array reads issued
0x004C    CNT_POLLS          RO     Status polls issued
0x0050    CNT_RETRIES        RO     Hard attempts after the first
0x0054    CNT_SOFT           RO     Soft attempts started
0x0058    CNT_DELIVERIES     RO     Deliveries that sent a beat
0x005C    CNT_STRAY_VERDICTS RO     Late and stray verdicts
0x0060    CNT_STRAY_BEATS    RO     Stray beats dropped
0x0080    LLR_CFG            RW     Table t at 0x0080 + 4t: [7:0] soft step,
                                    [11:8] scale
0x0100    LLR_TABLE          RW     Table t region r at 0x0100 + 0x20 t + 4 r,
                                    signed 16 bits in [15:0]
0x0180    HISTORY            RW     Group g at 0x0180 + 4 g, step in [4:0]
0x01C0    PAGE_TYPE          RW     Page type p at 0x01C0 + 4 p, locked
0x0400    LEVEL              RW     Level table, as in the RLS, locked
0x0500    MODE               RW     Mode table, entry m at 0x0500 + 4 m, locked
0x0800    TEMPLATE           RW     Template table, as in the RLS, locked
0x1000    TRACKED            RW     Group g level l at 0x1000 + 0x40 g + 4 l,
                                    l from 0 to 14, signed 8 bits in [7:0]
0x2000    RETRY              RW     Step s level l at 0x2000 + 0x40 s + 4 l,
                                    s from 0 to 31, l from 0 to 14, signed 8
                                    bits in [7:0]
========= ================== ====== =============================================

An access gets PSLVERR, and has no effect, when its address is unmapped or
not word aligned, when a write has any PSTRB bit clear, when it writes a
read-only register, when it writes a locked register while the block is busy,
and when a CMD write does not set exactly one of bits 2:0 or sets a bit above
them, or sets RESTORE while the block is busy. The block is busy while
STATUS.BUSY is set, that is while a request is running, an abort is in
progress or a restore runs (section 4.3). Locked registers are CFG, PAGE_TYPE, LEVEL,
MODE and TEMPLATE, and they stay locked in the cycle after an accepted ABORT
or RESTORE. Unmapped and refused reads return zero. Every other register and
table may be written at any time.

An access is decoded in its SETUP cycle, and its PSLVERR and read data come
from the values held then. A write takes effect at the clock edge that ends
the access, which is the edge where the same-cycle rules of section 10 apply.
An access whose SETUP cycle falls in reset completes in the first cycle after
reset, with one wait state. The reserved upper bits of the signed fields of
LLR_TABLE, TRACKED and RETRY read as zero.

The register header ``sw/ryg_rrs_regs.h`` gives every address and field.

4.2 CMD
-------

A write to CMD with exactly one of the bits below set performs its command.

===== ================ =====================================================
Bit   Name             Action
===== ================ =====================================================
0     ABORT            Abort every request (section 9.3)
1     RESTORE          Return every die's levels to offset 0 (section 9.4)
2     CLEAR_COUNTERS   Set every counter to zero
===== ================ =====================================================

An ABORT that finds STATUS.BUSY clear sets IRQ_STATUS.ABORT_DONE and
otherwise ends only the requests that STATUS.BUSY does not show yet (section
9.3).

4.3 STATUS
----------

STATUS reports the state of the sequencer.

======= ================ ====================================================
Bits    Name             Meaning
======= ================ ====================================================
7:0     RUNNING          Contexts whose request is running
11:8    OWNED            Dies owned by a read
15:12   UNKNOWN          Dies whose state is unknown, one bit per die, dies
                         above CFG.DIE_LAST included
19:16   CREDITS          Credits in the block's count
21:20   BUFFERS          Soft buffers taken, one bit per soft buffer
24      ABORTING         An abort is in progress
25      RESTORING        A restore runs
26      RESTORE_FAILED   A die of the last restore reached POLL_LIMIT
31      BUSY             RUNNING is not zero, or ABORTING or RESTORING is set
======= ================ ====================================================

4.4 Interrupts
--------------

Each IRQ_STATUS bit is set by its event and cleared by writing one to it. A
write of one to a bit in the same cycle as its event leaves it set. ``irq`` is
high while ``IRQ_STATUS & IRQ_MASK`` is not zero.

===== ================ =====================================================
Bit   Name             Set when
===== ================ =====================================================
0     ABORT_DONE       An abort reaches idle
1     RESTORE_DONE     A restore ends
2     PHY_ERROR        A PHY timeout, length error or status fail ends a
                       request or a restore
3     DIE_TIMEOUT      A die reaches POLL_LIMIT
4     VERDICT_TIMEOUT  A request completes with VERDICT_TIMEOUT
5     STRAY            A late or stray verdict is dropped
6     STRAY_BEAT       A stray beat is dropped
===== ================ =====================================================

4.5 Counters
------------

The nine counters are 32 bits wide, wrap at 2^32, reset to zero and clear on
CMD.CLEAR_COUNTERS. A counter event in the cycle of the clear is lost.
CNT_COMPLETED counts completion handshakes and CNT_DELIVERIES counts
deliveries at their first beat. CNT_ARRAY_READS and CNT_POLLS count an array
read or a poll when its last entry is accepted.

An attempt starts when its first read is picked, and it is counted then, once,
also when a flush or an error cuts that read before its first entry is
accepted. A hard attempt counts in the completion's attempts, and in
CNT_RETRIES unless it is the request's first. The soft attempt sets
soft_started and counts in CNT_SOFT.

4.6 Configuration
-----------------

CFG holds the fields below and is locked while the block is busy.

======= ================ ====================================================
Bits    Name             Meaning
======= ================ ====================================================
1:0     DIE_LAST         Highest die of the channel
4       HISTORY          Write the passing hard step into the group's history
13:8    RETRY_STEPS      Steps of the retry table, 1 to 32, 0 when none is
                         programmed
19:16   RESTORE_MODES    Cell modes whose levels RESTORE returns to 0
30:24   POLL_START       First template entry of the status poll
======= ================ ====================================================

STATUS_BITS gives the status byte's masks. A poll shows ready when every bit
of the ready mask is set in its status byte, so a zero mask always shows
ready. It shows fail when any bit of the fail mask is set. The reset value
takes bit 6 as ready and bit 0 as fail.

HARD_LLR gives the magnitude ``m`` of hard deliveries: cell bit 0 becomes
``+m`` and bit 1 becomes ``-m``, with the value section 7.3 gives the
delivery.

4.7 Command tables
------------------

The level table, template table and offset encodings are those of the RLS
(RLS interface specification, section 4.7). Level ``l`` of a mode is level
table entry ``base + l``, with base 0 for SLC, 1 for MLC, 4 for TLC and 11 for
QLC, and a mode has 1, 3, 7 or 15 levels. The block uses each entry's
``change_start``, encoding fields, ``min_offset`` and ``max_offset``.
``read_start`` and ``polarity`` are stored and read back but not used.

The mode table has one word per cell mode.

===== =============== ======================================================
Bits  Field           Meaning
===== =============== ======================================================
6:0   read_start      First template entry of the array read
14:8  dout_start      First template entry of the data-out
===== =============== ======================================================

The template kinds are the RLS's, with the following meanings and one more.

===== ============ =========================================================
Code  Kind         Emitted PHY entry
===== ============ =========================================================
0     END          None, the template ends
1     CMD          CMD with byte arg[7:0]
2     ADDR         ADDR with byte arg[7:0]
3     ADDR_COL     ADDR with byte arg[0] of the request's column
4     ADDR_ROW     ADDR with byte arg[1:0] of the request's row (3 gives
                   zero)
5     DIN          DIN with byte arg[7:0]
6     DIN_OFFSET   DIN with the encoded offset of the template's named level
7     WAIT         WAIT of arg cycles
8     WAIT_RB      WAIT_RB
9     TIMING       TIMING with arg
10    DOUT         DOUT of the codeword's beats in a data-out template, of one
                   beat in a poll template; the template ends after it. In a
                   level-change or array-read template it is taken as END.
11    DIN_LEVEL    DIN with the encoded offset of level arg[3:0] of the mode
12-15 reserved     Taken as END
===== ============ =========================================================

A template runs from its first entry up to its END and wraps past entry 127.
A template without an END stops after 128 entries. A DIN_OFFSET or DIN_LEVEL
that names a level at or above the mode's level count emits a zero byte.
The named level of a level-change template is the lowest level of the mode
whose ``change_start`` points at the template, whether or not that level
needs the change. A level-change template must write
exactly the levels of the mode whose ``change_start`` points at it, each
through DIN_OFFSET or DIN_LEVEL. A vendor whose feature holds several levels
therefore points all of them at one template. The read flow polls instead of
waiting on ready/busy, so a level-change template must end with a WAIT that
covers the die's feature-set busy time, and every level's ``min_offset`` must
not exceed its ``max_offset``.

A page-type entry gives a mode in bits 1:0 and a level mask in bits 30:16,
bit ``16 + l`` for level ``l`` of the mode. Mask bits at or above the mode's
level count are ignored.

4.8 Level and LLR tables
------------------------

TRACKED holds 16 groups of 15 signed offsets, RETRY 32 steps of 15 signed
offsets, and HISTORY one step per group. Each LLR table holds one signed
16-bit value with 8 fraction bits per region, ``log2 P(below) / P(above)`` in
the RLS format, so an RLS table whose context A is the lower state loads
unchanged. LLR_CFG gives each table its soft step (in offset codes) and its
scale, a right shift of 0 to 15. These tables may be written at any time.

5. Requests
===========

5.1 Descriptor check
--------------------

A request is accepted into a free context whatever its fields. It completes at
once with INVALID, and runs nothing, when:

* target is above CFG.DIE_LAST;
* beats is 0 or above 640;
* the page type's mask has no level of its mode;
* RETRY_STEPS is 0 or above 32, and hard_limit is not 0;
* hard_limit is 0 and soft_enable is clear;
* soft_enable is set and the request's LLR table has soft step 0.

An INVALID completion carries attempts 0, the step ``h`` of section 5.2,
soft_started 0 and info 0.

5.2 Latched values
------------------

At acceptance the request latches its group's HISTORY step ``h`` (taken as 0
when it is not below RETRY_STEPS) and its LLR table's soft step ``s``. It also
latches whether its soft attempt would be out of range: when soft_enable is set and
some level ``l`` of its mask has ``max_l - min_l < 6 s``. Later writes to
HISTORY and LLR_CFG do not change a running request.

5.3 Attempts
------------

Attempt ``i`` of a request, from 0, is a hard read at retry step
``(h + i) mod RETRY_STEPS``, stepped with wrap. Each attempt reads the
codeword once and delivers it. A matched passing verdict completes the request
with OK, and, when CFG.HISTORY is set and the attempt was hard, writes its
step into the group's HISTORY entry. A failing verdict starts the next
attempt:

* attempt ``i + 1`` when ``i + 1 < hard_limit``;
* otherwise the soft attempt when soft_enable is set, or SOFT_RANGE when the request
  latched an out-of-range soft attempt;
* otherwise UNCORRECTABLE.

A SOFT_RANGE or UNCORRECTABLE completion after hard attempts carries
attempts equal to hard_limit, the step of the last hard attempt and the info
of the failing verdict. A soft pass completes OK with soft_started set and
writes no HISTORY.

A request with hard_limit 0 makes its soft attempt first, or completes with
SOFT_RANGE at once when it latched an out-of-range soft attempt. A soft
attempt is seven reads of the codeword at soft positions ``k`` in the
order 3, 2, 4, 1, 5, 0, 6, followed by one delivery of the combined LLRs. A
failing verdict of the soft attempt completes the request with UNCORRECTABLE.

5.4 Offsets
-----------

Every level of the request's mask is set before every read. A read takes
TRACKED and RETRY as they stand when it is picked, so a write to a group's or
step's entries changes the reads picked after it, and the soft reads of a
running soft attempt are distinct only if the entries are not written during
the attempt. The offset of
level ``l`` of a hard read at step ``j`` is
``clamp(tracked[g][l] + retry[j][l], min_l, max_l)``. For soft read ``k`` the
centre ``clamp(tracked[g][l] + retry[h][l], min_l + 3 s, max_l - 3 s)`` is
taken first, and the offset is ``centre + (k - 3) s``, so the seven offsets of
a level are distinct and within its range. The sums are exact, with no wrap.
Levels of the mode outside the mask that share a level-change template with a
masked level are written with their own offset by the same rule. Such a level
may be narrower than ``6 s``, and its soft offset is then
``clamp(tracked[g][l] + retry[h][l] + (k - 3) s, min_l, max_l)``.

6. Die scheduling
=================

6.1 Operations
--------------

The channel runs one operation at a time:

* a read: the level-change templates the read needs, then the array-read
  template of the mode, issued back to back;
* a poll: the poll template, whose DOUT of one beat returns the status byte;
* a data-out: the data-out template of the mode, whose DOUT returns the
  codeword.

6.2 Level cache
---------------

Each die has a level cache that records, for every level-table entry, the
offset last written and whether it is valid. A read issues the level-change
template of every masked level whose offset differs from the cache or whose
entry is not valid, each template once. When a template is issued, every
level of the mode that points at it takes its offset in the cache. An abort
that finds STATUS.BUSY set (section 9.3), a reset, a PHY error on the die, a
DIE_TIMEOUT of the die, and a flush that finds an operation of the die in
progress make every entry of the die's cache invalid. A table write leaves the
level caches as they are.

6.3 Die state and ownership
---------------------------

A die's state is unknown after reset, an abort that finds STATUS.BUSY set, a
PHY error on it, a DIE_TIMEOUT, and a flush that finds an operation of the die
in progress. A die of unknown state gets status polls only, the first at once
and later ones POLL_INTERVAL cycles after each status beat, until a poll shows
ready. A ready poll makes the state known, and its fail bits are ignored
unless the die has an owner. When POLL_LIMIT polls in a row show busy, every
request waiting to read the die completes with DIE_TIMEOUT and the die stays
unknown. An unknown die with no request waiting for it is not polled.

A die has one owner, the request whose read it runs, from the first entry of
the read to the last beat of its data-out. No other request changes a level,
starts an array read or transfers data on the die in that time. The first
poll of an owned die comes POLL_DELAY cycles after the read's last entry is
accepted, later ones POLL_INTERVAL cycles after each status beat. A poll that
shows ready and fail ends the owner with STATUS_FAIL, whether the die's state
was known or not, one that shows ready
makes its data-out due, and when POLL_LIMIT polls in a row show busy the owner
completes with DIE_TIMEOUT.

6.4 Candidates
--------------

A request waiting for its next read is a candidate of its die when the die is
known and free. On each die one candidate is taken: a request that holds a
soft buffer if there is one, otherwise the oldest waiting request in
acceptance order. A request due to start its soft attempt takes a soft buffer
when it is picked for its first soft read, and while no buffer is free it is
not a candidate and does not block younger requests of its die. A request
keeps its buffer until the last beat of the data-out of its soft read 6 has
arrived, and at most until the last beat of its soft delivery, or until it
ends.

6.5 Arbitration
---------------

Whenever the walker can take an operation, the scheduler picks one from three
classes in this order: data-outs that are due (a delivering one only with a
credit and a free tag, or with the credit and tag it already holds), polls
that are due, and reads of the candidate of each free known die. Within a
class, dies are taken round robin. Only the rules of sections 6.3 and 6.4 are
checked by the tests; the order within the arbitration is the design's.

6.6 Credits and tags
--------------------

A delivery is the data-out of a hard attempt or of soft read 6. Its request
takes one credit from the count and one free tag when its data-out is picked,
and keeps both if a flush cuts the data-out before its first beat, so the
data-out restarts with them. If the request ends before the first beat is
sent, the credit goes back to the count and the tag is freed. Once a beat has
been sent, the credit is the consumer's and comes back through
``llr_credit``, and the tag stays reserved until a verdict with that tag
arrives, even after the request has ended. The block has 16 tags, so a late
verdict is never matched to a later delivery.

When a delivery's last beat has been sent, its request waits for the verdict.
After VERDICT_TIMEOUT cycles without one it completes with VERDICT_TIMEOUT.

7. Data path
============

7.1 Bursts
----------

Bursts arrive in the order of their DOUT entries. A poll beat gives its
status byte (bits 7:0 of the beat). A hard delivery maps each cell to
``+HARD_LLR`` for bit 0 and ``-HARD_LLR`` for bit 1. Soft reads update the
request's soft buffer as below, and soft read 6 is combined and mapped on its
way to the LLR stream.

A burst whose last flag comes early, or whose last beat lacks it, ends its
request with PHY_LENGTH and a flush. In a delivery, the beat with the early
flag, or the last expected beat, is sent as the closing beat of section 2.7,
and the beats that follow are stray. A poll burst with a length error gives no
status.

7.2 Soft state
--------------

Each cell has a soft state of its centre bit ``c`` and a difference count
``d`` in -3 to +3, with the spare code of ``d`` marking the cell noisy. Soft
read 3 writes ``c`` as the cell's bit and ``d = 0``. In each later read, a
cell whose bit differs from ``c`` changes ``d`` by one: up for a read below
the centre (``k < 3``), and down for one above it. A cell that differs on
the side opposite to the sign of its ``d`` (a read below with ``d < 0``, or
above with ``d > 0``) becomes noisy and stays so. Read 6 applies the same
rule as it is combined.

7.3 Soft LLRs
-------------

For a cell of difference count ``d`` and LLR table ``T``, the value that the
centre bit is right is

* ``T[d]`` for ``d`` from 1 to 3;
* ``-T[7 + d]`` for ``d`` from -3 to -1;
* ``min(T[0], -T[7])`` for ``d = 0``;

where negation saturates, so -32,768 becomes +32,767. The value is shifted
right by the table's scale, rounded half away from zero, and clamped to
-15 to +15. The channel LLR is that result for ``c = 0``, its negation for
``c = 1``, and 0 for a noisy cell. The block scales the seven values of each
table in the two cycles after the table or its LLR_CFG is written. A delivery
uses the scaled values, and HARD_LLR, of the cycle after its DOUT is accepted,
or of the cycle it reaches the head of the DOUT queue when it waits behind
another burst.

8. Targets
==========

The top-level tests measure these limits on every run.

* ``phy_data_ready`` is never low outside reset, and every beat of every kind
  of burst is taken at one per cycle.
* From the last entry of a template, or the last beat of a DOUT, to the first
  entry of the next template that is issuable: at most 16 cycles.
* From a failing verdict to the first entry of the retry's read, with the
  channel and die free: at most 16 cycles.
* From CMD.ABORT to idle (no entry presented, no LLR beat, no DOUT
  outstanding): at most 32 cycles.
* The LLR stream is bit-exact to the reference model.

9. Errors, abort and restore
============================

9.1 PHY errors
--------------

When WATCHDOG is not zero, the walker counts the cycles in which an entry is
presented and not accepted, or a DOUT is outstanding with no beat arriving.
The count restarts on every accepted entry and every beat. WATCHDOG must
exceed the longest WAIT of the templates. When the count reaches WATCHDOG,
the request that owns the outstanding burst completes with PHY_TIMEOUT, or,
when no DOUT is outstanding, the request that owns the presented entry. A PHY timeout, a length error and a status fail
each flush the PHY, make the die unknown and set IRQ_STATUS.PHY_ERROR. An
error on a poll of a die that has no owner (a die of unknown state) ends
every request waiting to read that die with the error's status. A poll or
data-out template that reaches its END without a DOUT ends its request with
PHY_TIMEOUT at once, because no burst would ever come.

An operation is in progress from its pick until its last entry is accepted,
and a poll or data-out also until the last beat of its burst. A flush makes
the die of every operation in progress unknown, and each such operation is
cut. Other requests carry on, and a request whose operation was cut runs it
again once its die is known:

* a cut read, poll or data-out runs again from its first template;
* a cut data-out that sent no beat before the flush cycle keeps its credit and
  tag;
* a cut delivery that sent a beat has ended on the stream (section 9.2), so
  its rerun takes a new credit and tag, and the verdict of the cut delivery is
  late;
* a cut soft read whose burst had a beat arrive before the flush cycle
  restarts the soft attempt at read 3, keeping its buffer, because its soft
  state may hold part of the cut read, and one cut before its first beat runs
  its data-out again;
* a cut read gives up its ownership of the die, and the request becomes a
  candidate again.

An error ends the request it names and no other. When that request has
already completed (for example with DIE_TIMEOUT from a status beat that came
just before the watchdog expired), the error only flushes, and a later request
in the same context is not affected. The first event that ends a request sets
its status.

9.2 Cut deliveries
------------------

A delivery has sent a beat when its first beat arrived before the flush
cycle. Such a delivery, cut by a flush, ends on the stream with the closing
beat of section 2.7. The consumer returns one verdict and one credit for it,
as for any delivery, and its tag stays reserved until that verdict.

9.3 Abort
---------

CMD.ABORT flushes the PHY, ends any open delivery as in section 9.2, makes
every die unknown, frees the soft buffers, and completes every running
request with ABORTED. Credits held by requests whose delivery sent no beat
before the flush cycle go back to the count and their tags are freed.
``req_ready`` is low from the second cycle after the write takes effect until
the abort reaches idle, within 32 cycles, and then IRQ_STATUS.ABORT_DONE is
set.

STATUS.BUSY shows a request from the third cycle after the edge at which it
transfers. A request that transferred at the edge where the write takes effect
or at the edge before it, which STATUS.BUSY does not show yet, also completes
with ABORTED unless it failed its check. An abort that finds STATUS.BUSY clear
in the first cycle after the write takes effect ends only those requests and
otherwise acts as on an idle block. It does not flush, the dies keep their
state, ``req_ready`` stays high and IRQ_STATUS.ABORT_DONE is set. Requests
that have already ended keep their status.

9.4 Restore
-----------

CMD.RESTORE is accepted while STATUS.BUSY is clear. It holds ``req_ready``
low from the second cycle after the write takes effect, waits until every
request accepted before then has completed, and then takes the dies from 0 to
DIE_LAST in turn. A die of unknown state is polled until ready, and then
every level of the modes in CFG.RESTORE_MODES whose cache entry is not valid
or not zero is written with offset 0 through its level-change template. A die
that reaches POLL_LIMIT is skipped and sets STATUS.RESTORE_FAILED. A PHY error
skips the die too. When every die is done, RESTORING clears and
IRQ_STATUS.RESTORE_DONE is set. An abort stops a restore.

10. Meeting requests
====================

The table gives the outcome wherever two requests meet on one resource.

========================================= ===================================
Requests                                  Outcome
========================================= ===================================
Verdict and CMD.ABORT, or a verdict       The request completes ABORTED and
before the abort's flush                  writes no HISTORY, the verdict frees
                                          its tag, and the info field holds
                                          that verdict's info or the one
                                          before (order free)
Poll beat between CMD.ABORT and its       A ready status makes the die known
flush
Entry accepted between CMD.ABORT and its  It belongs to no request, and the
flush                                     die is unknown after the flush. The
                                          DOUT of a delivery picked before
                                          the abort is the exception. Its
                                          beats that arrive before the flush
                                          cycle are sent under the request's
                                          tag, and the delivery ends with its
                                          closing beat
Hardware HISTORY update and an APB write  The hardware update is kept
to the same entry
TRACKED, RETRY or HISTORY write and the   The read uses the old value
read that takes it
LLR table write within three cycles       The delivery uses the old or the
before a delivery's DOUT acceptance       new values (order free)
Credit return and a data-out pick         The pick sees the old count, the
                                          returned credit counts next cycle
Completion back-pressure and verdicts     Verdicts are always taken, and
                                          finished requests wait for the host
Verdict and VERDICT_TIMEOUT expiry        The verdict is matched
Late verdict and a new delivery that      Tags stay reserved until their
would take its tag                        verdict, so no tag is shared
Locked register write and a request       The write takes effect, and the
accepted in the same cycle                request may run with the old or
                                          the new values (order free), so
                                          software must not write a locked
                                          register while it presents
                                          requests
CMD.RESTORE and a request accepted in     The request is accepted and
the three cycles before, in the same      completes, then the restore runs.
cycle or in the cycle after               A RESTORE written once BUSY shows
                                          the request gets PSLVERR
IRQ_STATUS write-one and its event        The bit stays set
CMD.CLEAR_COUNTERS and a count event      The event is lost
First beat of a delivery arriving         The delivery has sent a beat, ends
before the flush of an abort              with its closing beat, and its tag
                                          waits for its verdict
CMD.ABORT and a request transfer in the   The request is accepted and
same cycle or the cycle after             completes with ABORTED, or with
                                          INVALID when it fails its check.
                                          After an abort that finds
                                          STATUS.BUSY clear, a request of the
                                          cycle after runs (section 9.3)
========================================= ===================================
