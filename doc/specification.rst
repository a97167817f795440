..
   ===========================================================================
   specification.rst : engine behaviour, unit by unit
   ===========================================================================

#################################
Dschubba-SMT Engine Specification
#################################

========
1 Design
========

Dschubba-SMT renames, schedules and replays uops for a two-thread RV64GC server
core. It sits between the core's decoder and its execution clusters and runs on
one clock near 400 MHz (2.5 ns) on ASAP7. The two threads share one rename
pipeline, one scheduler and one reorder buffer (ROB), while maps, free lists and
checkpoints are kept per thread.

Uops reach rename by two paths. The trace path reads pre-renamed bundles from a
trace cache of 4,096 uops, so that a hot loop is renamed while the decoder is
switched off, with map reads only for live-ins and map writes only for
live-outs. The decode path takes up to four decoded uops a cycle from the
decoder when no trace is resident. Both paths feed one 6-wide rename pipeline of
three stages in two cycles, one dispatch stage, a 96-entry scheduler with nine
issue ports and a 224-entry ROB. A misprediction at a trace exit is repaired
from a checkpoint in one cycle, and a load that misses cancels only the uops
that depend on it.

Two builds come from one set of sources. smt2 is the full engine. lite omits the
trace cache (dsc_tc), the fill unit (dsc_tfill) and their ports, and renames
from the decode path alone. The build is chosen by the file list and the define
``DSC_LITE``.

The main parameters are given in the following table. Every figure is a
parameter of ``dsc_pkg``.

=========================================  =======================================
Parameter                                  Value
=========================================  =======================================
Threads                                    2
Renamed architectural registers            63 per thread (x1 to x31, f0 to f31)
Physical registers                         256 integer, 192 FP
Physical register share                    128 integer and 96 FP per thread
Physical tag                               class bit plus 8-bit index
PC width                                   39 bits (Sv39 virtual address)
Trace cache                                256 lines of 16 uops, 64 sets of 4 ways
Uop queue                                  2 entries per thread
Rename width                               6 uops of one thread a cycle
Decode path width                          4 uops of one thread a cycle
Checkpoints                                16 per thread
ROB                                        224 entries as 56 rows of 4, shared
Scheduler                                  4 banks of 24 entries, 9 issue ports
Commit width                               6 uops of one thread a cycle
Walk width                                 6 uops a cycle
Poison vector                              16 bits
Uop age                                    9 bits per thread, wrapping
LSQ credits                                24 load and 16 store per thread
=========================================  =======================================

The units are listed in the following table.

==========  ====================================================================
Unit        Function
==========  ====================================================================
dsc_tc      Trace cache, tags in flops and lines in SRAM macros
dsc_tfill   Capture of dispatched decode-path uops, trace build and install
dsc_tsel    Uop queues, thread select, bundle formation
dsc_rat     Speculative maps, source resolution
dsc_free    Free lists
dsc_ckpt    Checkpoints, one-cycle repair, walk
dsc_disp    Allocation of ROB rows, scheduler entries and LSQ credits
dsc_sched   Wakeup and select in four banks
dsc_replay  Poison bits, clear and cancel, replay throttle
dsc_rob     Completion, commit, architectural maps, traps and flushes
dsc_pm      Power enables, APB registers, event counters
==========  ====================================================================

==========
2 Pipeline
==========

Each stage belongs to one unit, as the following table shows. A trace request
taken in F1 in cycle c delivers its line in F2 in cycle c+1. The line goes into
the thread's uop queue, or straight into R1 in cycle c+2 when the queue is empty
and the thread wins select, so the first bundle of a hit is in R1 two cycles
after its request is taken. R2 and R3 share one cycle, so a bundle in R1 in
cycle r is dispatched in D in cycle r+2, trace lines and decode groups alike.

=====  =====================  =====================================================
Stage  Unit                   Work
=====  =====================  =====================================================
F1     dsc_tc                 Tag compare of the four ways of a set, hit-way enable
F2     dsc_tc                 Read of the hit way's six macros, line to the queue
Q      dsc_tsel               Uop queues, thread select, bundle formation
R1     dsc_rat, dsc_free,     Map reads and writes, tag allocation, checkpoint
       dsc_ckpt               capture
R2     dsc_rat                Intra-bundle and trace-local source resolution
R3     dsc_rat, dsc_disp,     Renamed bundle to dispatch, bank steering, entry
       dsc_sched              placement and ready table read
D      dsc_disp               ROB, scheduler and LSQ-credit allocation, busy
                              marking of new tags
S      dsc_sched, dsc_replay  Wakeup and select, issue, load shadow and cancel
C      dsc_rob                Completion, in-order commit, release of old tags
=====  =====================  =====================================================

dsc_tfill works from the dispatch and commit streams. dsc_ckpt also performs
repair and the walk. dsc_pm holds the registers, the counters and the power
enables.

A few outputs are formed combinationally in the cycle they belong to, with no
register in between. They are the issue ports, which show a uop in the cycle in
which it is selected, the LSQ allocation in D, the capture of dispatched uops
for trace build, and the filtered resolution lane that the front end reads in
the resolution cycle (section 6.4).

=================
3 Uops and Traces
=================

3.1 Uop Format
==============

The uop format is used by the decode port, the trace cache and the issue ports.
The decoder produces one uop per instruction. The fields of ``uop_t`` (102
bits) are given in the following table, most significant first. Their bit
positions are given in the Dschubba-SMT Interface Specification, section 2.2.

============  =====  ============================================================
Field         Width  Meaning
============  =====  ============================================================
pc            39     PC of the instruction
rvc           1      Compressed instruction (next PC is pc+2)
fu            4      Function class (``fu_e``)
op            8      Operation within the class
src[2:0]      3 x 7  Sources (valid, FP flag, register number)
dst           7      Destination (valid, FP flag, register number)
imm           21     Immediate (upper flag, 20-bit value)
pred_taken    1      Predicted direction of a conditional branch
============  =====  ============================================================

A register reference (``areg_ref_t``, 7 bits) holds a valid bit, an FP flag and
a 5-bit register number. x0 is never renamed, and a destination x0 allocates
nothing. How a source x0 reaches the issue ports is given in the Dschubba-SMT
Interface Specification, section 2.3. The immediate value is sign-extended from
20 bits and shifted left by 12 when the upper flag is set. On ``FuBr`` and
``FuJal`` the value counts halfwords, so that the target is the uop's PC plus
twice the value. This covers every branch and jal offset of RV64GC, up to
1 MiB each way. The engine interprets
``op`` only for ``FuSys``, whose operations are fence (0), fence.i (1),
sfence.vma (2), ecall (3), ebreak (4), mret (5), wfi (6) and sret (7). Other
operation codes are agreed between the decoder and the execution cluster and
pass through the engine unchanged.

The function classes are given in the following table.

========  =====  ================================================================
Class     Code   Uops
========  =====  ================================================================
FuAlu     0      Integer ALU
FuMul     1      Integer multiply
FuDiv     2      Integer divide and remainder (late result)
FuBr      3      Conditional branch
FuJal     4      Direct jump
FuJalr    5      Indirect jump
FuLoad    6      Load, integer or FP
FuStore   7      Store, integer or FP
FuFpu     8      FP arithmetic, conversion, moves between classes
FuFdiv    9      FP divide and square root (late result)
FuCsr     10     CSR access (serializing)
FuSys     11     System and fence operations (serializing)
FuAmo     12     AMO, LR, SC (serializing)
========  =====  ================================================================

Every uop also carries a fetch id (8 bits), through which the execution cluster
finds the predicted target of an indirect jump. A decode-path uop carries the
fetch id of its decode lane, and a uop renamed from a trace line carries the
fetch id of the trace request that delivered the line.

3.2 Trace Boundary Rule
=======================

A trace is a run of at most 16 uops of one thread along one path with at most
three conditional branches. The front end forms decode blocks by the same rule
that the fill unit uses to build traces, so both agree on where traces start.
A trace starts at every redirect target and after the previous trace's end. It
ends at the first of the following:

* after its 16th uop,
* after its third conditional branch,
* after an indirect jump,
* after a branch that mispredicted,
* where a fifth sequential segment would start (a taken branch or a direct
  jump starts a segment),
* before a serializing uop.

Serializing uops (``FuCsr``, ``FuSys``, ``FuAmo``) are never placed in a trace.
Because the thread is refetched from the next instruction after a serializing
uop commits, each serializing uop forms a decode block of its own.

The fill unit applies one further limit, which is not part of the rule for
decode blocks. A captured block in which a segment would span more than 63
bytes cannot be stored (section 3.3) and is dropped. The front end's decode
blocks need not observe this limit.

3.3 Trace Slot
==============

Each of the 16 slots of a trace line holds one uop in exactly 80 bits. Its
fields (``tslot_t``) are given in the following table.

=============  =======  =========================================================
Field          Bits     Meaning
=============  =======  =========================================================
segment        79:78    Sequential segment of the uop (0 to 3)
offset         77:72    Offset from the segment base in bytes
rvc            71       Compressed instruction
fu             70:67    Function class
op             66:59    Operation
src[2]         58:51    Third source (kind, value)
src[1]         50:43    Second source
src[0]         42:35    First source
dst            34:28    Destination; x0 is stored as no destination
last_writer    27:24    Bit k set when this slot is the last writer at exit k
first_uses     23:22    Number of sources flagged first-use live-in (0 to 3)
imm            21:1     Immediate
pred_taken     0        Stored direction of a conditional branch
=============  =======  =========================================================

The PC of a slot is ``seg_base[segment] + offset``, and the 6-bit offset is the
reason for the segment limit of section 3.2. Slots beyond the trace's count are
zero. Each source (``tsrc_t``, 8 bits) is a 2-bit kind above a 6-bit value,
coded as the following table shows.

============  ====  =============================================================
Kind          Code  Value
============  ====  =============================================================
SrcNone       0     No source; value is zero
SrcLiveIn     1     Live-in, value is the register (FP flag, number)
SrcLiveFirst  2     First use of a live-in in the trace, value is the register
SrcLocal      3     Trace-local producer, value[3:0] is its slot index
============  ====  =============================================================

A source is a live-in when no earlier slot of the trace writes its register.
The first use of a live-in, in slot order and within a slot in source order, is
flagged ``SrcLiveFirst``, and later uses are ``SrcLiveIn``. A source x0 is
stored as ``SrcNone``. A source written by an earlier slot is ``SrcLocal`` and
names the newest such slot.

Exits 0 to 2 are the trace's conditional branches in order and exit 3 is the
trace's end, so an indirect jump that ends a trace is exit 3. Bit k of
``last_writer`` is set when the slot's destination is the last write of its
architectural register at or before exit k. Bits of exits beyond the trace's
branch count are zero. The slots whose bit 3 is set are the trace's live-outs.

3.4 Trace Header and Tag
========================

A trace line is 1,536 bits (``tline_t``): the header in the top 256 bits and
slot i in bits 80i+79 to 80i. It is stored in six 64x256 macros per way, the
lowest 256 bits in the first macro and the header in the sixth. The header
fields (``thead_t``) are given in the following table.

==============  ========  =======================================================
Field           Bits      Meaning
==============  ========  =======================================================
count           255:251   Number of uops (1 to 16)
branches        250:249   Number of conditional branches (0 to 3)
exit_slot[2]    248:245   Slot of conditional branch 2
exit_slot[1]    244:241   Slot of conditional branch 1
exit_slot[0]    240:237   Slot of conditional branch 0
dirs            236:234   Stored directions, bit k for branch k
ends_indirect   233       The trace ends in an indirect jump
seg_base[3]     232:194   Base PC of segment 3
seg_base[2]     193:155   Base PC of segment 2
seg_base[1]     154:116   Base PC of segment 1
seg_base[0]     115:77    Base PC of segment 0 (the start PC)
next_pc         76:38     PC after the trace's last uop along its path
spare           37:0      Written as zero
==============  ========  =======================================================

Header fields that the trace does not use, such as the exit slots beyond its
branch count and the bases of absent segments, are zero. When the trace ends in
a taken conditional branch or a direct jump, ``next_pc`` is that uop's PC plus
twice its sign-extended immediate value.
Otherwise it is the last uop's PC plus 2 for a compressed instruction or 4,
also when the trace ends in an indirect jump.

The tag of each way (``ttag_t``, 61 bits) is held in flops, so that the hit way
is known before any macro is enabled. Its fields are given in the following
table. A start PC selects set ``pc[6:1]`` and is tagged with ``pc[38:7]``.

==========  =======  ============================================================
Field       Bits     Meaning
==========  =======  ============================================================
valid       60       Way holds a trace
thread      59       Thread that built the trace
pc_tag      58:27    Start PC bits 38 to 7
ctx         26:10    Address-space context (translation on, ASID)
branches    9:8      Number of conditional branches
dirs        7:5      Stored directions
count       4:0      Number of uops
==========  =======  ============================================================

3.5 Address-Space Context
=========================

Every trace request and every decode group carries an address-space context of
17 bits (``ctx_t``): a flag for translation on and a 16-bit ASID. The fill unit
keeps the context with each captured uop and stores it in the trace tag. A
lookup hits only when the whole context matches, so a trace is never used for
code of another address space. The front end presents the ASID as zero while
translation is off.

===========
4 Front End
===========

4.1 Trace Lookup
================

A trace request holds thread, start PC, context, the predicted directions of the
next three conditional branches (bit 0 first) and a fetch id. In F1 dsc_tc
compares the four tags of the set. A way hits when it is valid and its thread,
PC tag and context match, and when its stored directions equal the prediction
for the branches it holds. When several ways hit, the way with the largest count
wins, and among equal counts the lowest-numbered way. Only the hit way's six
macros are enabled for F2, and none on a miss.

In F2 the line is written into the thread's uop queue and the front end receives
the response: hit or miss and, for a hit, the number of uops, the branches
consumed, whether the trace ends in an indirect jump, and the next PC. For a
trace that ends in an indirect jump the next PC is sequential (section 3.4),
and the front end uses its own prediction for the jump's target.

The request port has a ready per thread, whose conditions are given in the
Dschubba-SMT Interface Specification, section 3.1. It holds back a thread's
request while the thread's queue lacks room or one of its decode blocks is
outstanding, so that a hit never overtakes a decode block of the same thread.
The lookup port takes one request a cycle.

On a miss the thread's decode enable is raised from the next cycle, and the
front end delivers the block through the decode port. The enable falls after
``RegDecodeHyst`` hits of that thread since its last miss. A value of zero stops
the enable from falling.

While the trace-path enable (``RegCtrl`` bit 0) is low, no request is taken,
no tag or macro is enabled, capture stops and both decode enables stay high.
A fill that is presented or has claimed its way when the enable falls is
dropped, and its way is freed, so it is neither written nor announced.

4.2 Decode Path
===============

A decode group holds one to four uops of one thread in lanes 0 upwards, with one
context. It holds at most one control transfer, and only as its last uop. The
front end marks the first and the last uop of each decode block. A block obeys
the trace boundary rule and can span several groups. While the trace path is
enabled, the front end presents a trace request at every block start and
delivers the block on the decode port only after that request's miss response.
With the trace path disabled, or in a front end that makes no trace request,
decode groups can be sent at any time.

4.3 Trace Build
===============

dsc_tfill captures each decode-path uop as its bundle is dispatched, with its
context, in a capture buffer of 48 uops per thread. A capture group is
registered and placed in the buffer in the next cycle, and it is taken only
when the buffer has room for six entries. A group that arrives in a cycle with
a flush or a mispredict resolution of its thread is dropped whole, and so is a
group whose youngest uop a flush or mispredict squashes in the cycle after its
arrival.
Retirement confirms captured uops in order, and a flush discards the squashed
ones. A flush wins over a retirement in the same cycle. When a group finds no
room, capture pauses until the next block start and the block being built is
dropped. After such a loss, capture resumes only at a block start with room for
six entries and a whole trace of 16 uops, so that a decode path that delivers
faster than the encoder drains loses whole blocks rather than cutting every
block it resumes at. This is a capacity limit, not a fault.

Only a block whose uops have all retired is installed. A block that holds a
mispredicted branch is dropped, even when the branch is its last uop, and so is
a block cut by a trap or a serializing flush. One encoder, shared by both
threads, encodes one uop a cycle. Trace-path uops are not captured, so a
resident trace is not rebuilt.

The victim way is a valid way that holds the same trace, else the lowest
invalid way of the set, else the set's tree pseudo-LRU way. A hit updates the
pseudo-LRU state from F2. A fill first looks at its set for one cycle, in which
the tag compares and the set's pseudo-LRU state are registered. It then claims
its way, which writes the tag and hides the way from lookups. The line is
written in the next cycle with no accepted lookup. After 4 cycles of waiting
the request port closes for one cycle and the line is written in that cycle,
so every install takes 3 to 7 cycles. A fill whose tag, uop count included,
equals that of a valid way is taken in the cycle after its look without a
claim, a write or a notice, and the resident trace stays visible. Such a fill
holds the same line, because the trace was built from the same code and any
change of code is ordered by a fence.i, which invalidates the trace cache.

Each install is announced on the fill port in the cycle after its line is
written (thread, start PC, context, branch count, directions, uop count, next
PC), so that the front end's trace predictor learns which traces exist. A
lookup taken from the cycle after the write can hit the new trace.

4.4 Invalidation
================

When a fence.i or an sfence.vma commits, dsc_tc clears every valid bit in one
cycle and drops a claimed fill, which then gives no install notice. No request
is taken in that cycle. dsc_tfill drops every captured and pending trace of
both threads. A lookup already in F2 completes, because its line was valid when
it was selected. The thread that executed the fence.i or sfence.vma is flushed
by serialization (section 8.4).

An install notice that falls in the invalidate cycle is still shown, because
its line was written in the cycle before, and the line is invalid from the next
cycle. The front end's trace predictor can therefore learn a trace that is
already gone, which costs only a miss.

===========================
5 Thread Select and Bundles
===========================

5.1 Bundle Formation
====================

Each entry of a thread's uop queue (``QueueLines`` entries) holds one trace
line or one decode group. A rename bundle holds at most six uops of
one thread, taken in program order either from the thread's queued trace lines
or from one decode group, never both. dsc_tsel takes trace uops across at most
one line boundary, so that a short line does not waste rename lanes. A bundle
therefore holds at most two trace starts. The bundle ends early rather than
hold more than 12 first-use live-ins, counted as the sum of the slots'
``first_uses``. On a lane from a trace line the block start and end marks equal
the trace start and end marks. A bundle's uops fill its lanes from lane 0
upwards without a gap.

5.2 Thread Select
=================

Each cycle dsc_tsel selects at most one thread whose queue holds a bundle and
whose thread enable is set. Under the default occupancy-count policy the
thread with fewer uops in the scheduler wins. ``RegCtrl`` bit 4 selects plain
round robin instead. Under either policy ties alternate. A repairing thread is
never selected in its resolution cycle and has priority in the two cycles that
follow (section 6.4).

A thread's bundle is selected only when the whole bundle is covered by each of
the following resources. The thread's bundle in R1 is counted against its free
tags, and its bundles from R1 to the cycle after D against the other
resources. Bundles squashed by a flush or by the rename hold are not counted
from the next cycle. The
bundles of a thread redirected in cycle 0 of a repair or walk are dropped from
the counts in that cycle, because all of them are younger than the branch, so
the wrong path of a repairing thread does not hold back its first correct-path
bundle in repair cycle 1.

* free tags of each class in the thread's own free lists,
* ROB rows within the thread's ROB cap and free in the shared pool, after the
  free slots of the thread's tail row,
* scheduler entries within the thread's scheduler cap and within the room of
  the bank that each uop is steered to, where an ALU uop can be steered to
  bank 0 or bank 1 (below),
* load and store credits of the thread.

An ALU uop in flight is counted against both bank 0 and bank 1, because either
can take it. Multiply and divide uops are fixed to bank 0, and control
transfers, CSR and ``FuSys`` uops to bank 1 (section 7.2). A uop fixed to bank
0 or bank 1 must fit that bank's room after these counts, and the uops of the
bundle for either bank, its ALU uops included, must fit the sum of the two
rooms after every uop in flight for them. An ALU uop of the bundle is therefore
checked against the sum alone, and a bundle with no uop fixed to bank 0 or bank
1 is not held back when the uops in flight, counted against both, exceed one of
the two rooms.

A repairing thread in its two priority cycles is the exception. When its
candidate from trace lines is not covered whole, it is cut to the longest
prefix that is covered, and the uops after the cut stay in the queue for the
next bundle. A prefix is a legal bundle under section 5.1, since a bundle can
always end early. The cut is needed because the thread's wrong-path uops in
the banks hold their entries until the squash of repair cycle 1, while the
correct-path uops of the first bundle reach the banks only after that squash.
A decode group is still taken whole.

The ROB rows after the branch's row return to the pool only in cycle 2 of a
repair (section 8.1), so in repair cycles 1 and 2 a repairing thread's ROB rows
are also judged by a bound of the rows that the squash leaves, when its
mispredict names a checkpoint. Thread select keeps a record for each exit of
each checkpoint of each thread. Whenever a bundle with a lane naming that exit
is in D, the record is set to the rows that the thread holds plus the rows that
the bundle's lanes up to the last one naming the exit take. Rows are taken in
program order and older rows leave only by commit, so from that cycle on the
record is never below the rows held up to and including the branch's row. In
cycle 0 the record of the resolving exit is read, and the smaller of the record
and the rows that the thread holds is registered as the bound. The pool of cycle
0 is registered beside it, with the thread's rows beyond the bound added back,
and those of the other thread's bound as well when it repairs in the same cycle,
and the rows of the other thread's bundle in D taken out. In cycle 1 the rows of
the other thread's bundle then in D are taken out of the registered pool as
well. In cycles 1 and 2 the ROB cap is met when either the rows held or the
bound, plus the rows of the thread's bundles in flight and of the bundle, stay
within it, and the pool is met when either the pool or the registered pool
covers those rows and the rows of the other thread's bundles in flight. Both
bounded judgements take the tail row as closed, as the partial flush leaves it.
The squashed rows are in the pool's registered count from cycle 3, and a
bundle picked in cycle 1 or 2 reaches D in cycle 4 or 5.

The thread's wrong-path entries leave the banks only with the squash of cycle
1, so its entries of banks 0 and 1 are judged in repair cycle 1 by a bound of
the same kind. Thread select keeps a record for each of these banks and each
checkpoint of each thread. Whenever a bundle with a lane naming the checkpoint
is in D, the record is set to the entries that the thread holds in the bank
plus the lanes of the bundle, up to the last one naming the checkpoint, that
dispatch places in that bank. In every later cycle the record is lowered to
the entries that the thread holds in the bank, when they are fewer. The
covered branches named so far and every older uop are in the banks from the
cycle after that bundle is in D, and an entry that has left a bank never
returns to it, so the record is never below the entries that they hold. In
cycle 0 the record of the resolving checkpoint is read, and the smaller of the
record and the entries held is the bound of each bank. The rooms that the bound
gives follow the rule of ``bank_free`` below, with the bound as own and the
other thread's entries, the lanes of its bundle in D included, as other, and
both rooms are registered in cycle 0. In cycle 1 bank 0, bank 1 and the two
together are checked against these rooms as well as against the rooms that
dispatch shows, and a check is met when either covers the bundle. The rooms of
the bound are used only when neither is negative. Every
uop in flight is counted against them as against the rooms that dispatch
shows.

The wrong path's tags return to the free lists only when the repair restores the
allocation heads in cycle 1, and a bundle picked in cycle 1 pops its tags in R1
in cycle 2, after the restore. In repair cycle 1 the thread's free tags of each
class are therefore also judged by the count after the restore. dsc_free forms
it from the tail of the list and the repair heads that dsc_ckpt registered in
cycle 0 (section 6.4). The tail only advances, so this count never exceeds the
free count of cycle 2, and the thread has no bundle in R1 in cycle 1, because it
is not picked in cycle 0. A class is met when either count covers the bundle.
From cycle 2 the free counts already follow the restore.

Banks 2 and 3 and the LSQ credits are judged by their counts alone. The LSQ
returns a squashed uop's credit with no bound on its delay (Dschubba-SMT
Interface Specification, section 3.8), so no credit held by the wrong path can
be counted before it is back.

An AMO, LR or SC is counted against one load credit, one store credit and one
bank-2 entry. The load credit is a conservative count, because dispatch takes
only a store credit for such a uop (section 7.1).

Each bank keeps ``BankShare`` = 6 entries per thread that the other thread
cannot take, so a thread holds at most 18 entries of a bank. The room of bank b
for thread t is ``bank_free[b][t] = BankEntries - own - max(other, BankShare)``,
where own counts the entries that thread t holds in the bank and other those of
the other thread, its in-flight uops from R1 to the cycle after D included.
Dispatch shows the room of each thread from the entries held, and thread select
adds the other thread's in-flight uops to other, so that they fill the part of
its share that it does not hold before they reduce thread t's room.
The room is never taken
below the part of thread t's own share that it does not hold (BankShare - own),
because the other thread cannot take that part. Dispatch therefore never stalls
on a resource, and one thread without resources never blocks the other. A cap
counts the thread's own held rows or entries, and a bundle is selected only when
that count plus the bundle stays at or below the cap. A cap write takes effect
from the next cycle. Because bundles are otherwise selected whole, a ROB cap
below 3 rows is taken as 3 and a scheduler cap below 6 entries as 6. A thread's
tail row is held until its last column is written, and a full bundle beside a
tail row with one free slot needs two more rows, so these floors let a drained
thread always take its next bundle (Dschubba-SMT Interface Specification,
section 4.2). The ROB is the one shared resource without a reserved share, so a
ROB cap above ``RobCapCeiling`` = 53 rows, the pool less ``RobCapFloor`` = 3, is
taken as 53. A thread at its ROB cap then leaves the other thread the rows of
its floor. The scheduler cap needs no ceiling, because the bank shares above
already keep 6 entries of every bank for the other thread.

A flush of a thread closes its tail row at the next clock edge (section 8.1),
while the bundle selected in the flush cycle reaches D after it. The free slots
of that tail row are therefore not counted for a thread whose flush is shown in
the select cycle, and the bundle is covered by new rows alone.

========
6 Rename
========

6.1 Maps and Source Resolution
==============================

Each thread has a speculative map in dsc_rat and an architectural map in
dsc_rob, each of 63 entries of 9-bit tags (x1 to x31 at indices 0 to 30, f0 to
f31 at 31 to 62). R1 reads the speculative map and writes the bundle's new
mappings at the end of R1, so the same thread's next bundle, one cycle behind,
reads the updated map without a bypass. The map has 12 read ports and 6 write
ports. The read ports are given to the enabled reads in lane order and, within
a lane, in source order. The map-read count (``CntMapReads``) counts the
enabled ports of trace-path bundles accepted in R1.

On the trace path R1 reads only sources flagged ``SrcLiveFirst`` and writes only
live-out slots. Other sources are resolved in R2 from a trace record holding
the trace's live-in tags and each slot's new tag. The record persists across the
trace's bundles. Each thread keeps two trace records, chosen by line parity,
because a bundle can hold the end of one line and the start of the next. In
such a bundle the second line's first-use live-ins are also compared with the
first line's live-outs in the same bundle, and the newest of those wins over
the map. The line parity of a thread toggles with each of its trace lines and
is reset only by rst_n.

On the decode path R1 reads every source and compares it with the older
destinations of its group, and R2 selects the newest producer's tag. The same
compare and select logic serves both paths. R3 presents the renamed bundle to
dispatch in its R3 cycle.

Each renamed uop also carries a previous tag. On the decode path it is the
speculative mapping that the destination replaces. On the trace path it is
zero, because reading it for every trace destination would cost one map read
per first write. Commit does not use it (section 8.2).

6.2 Free Lists
==============

dsc_free keeps a circular list of free tags per thread and class. Each thread
owns half of each class. Thread 0 owns integer tags 0 to 127 and FP tags 0 to
95. Thread 1 owns integer tags 128 to 255 and FP tags 96 to 191. R1 pops up to
six tags of each class, and never more than the list holds, because thread
select reserves them. Thread select may count a tag as free in cycle T only when
the list holds it in cycle T+1, where R1 pops it. The tags that a repair's
restore in cycle 1 returns are such tags for a bundle selected in cycle 1, so
each list also shows its free count from the tail and the repair heads
registered in cycle 0 (section 5.2). Commit pushes released tags at the tail, up
to six of each class a cycle, and a tag released in cycle c can be allocated
from cycle c+1. Every release lane matches one committed allocation of its
class, and the lanes in use need not be contiguous. Beside the allocation head
each list keeps a commit head, which advances as destination-writing uops
commit.

Moving the allocation head back frees every tag allocated after that point in
one cycle. This is safe because those tags sit just behind the head, and a push
cannot reach them before every older free slot is refilled, which cannot happen
while they are allocated.

The reset state of each thread is given in the following table (base 0 for
thread 0, base 128 integer and 96 FP for thread 1). The ready table resets with
every tag ready and zero poison.

========================  =========================================================
State                     Value after reset
========================  =========================================================
Map of x1 to x31          Integer tags base+0 to base+30
Map of f0 to f31          FP tags base+0 to base+31
Integer free list         97 tags, base+31 to base+127 in ascending order
FP free list              64 tags, base+32 to base+95 in ascending order
========================  =========================================================

6.3 Checkpoints
===============

dsc_ckpt holds 16 checkpoints per thread. In R1 a checkpoint is taken at every
trace start and at every decode-group conditional branch or indirect jump,
while one is free. A bundle that holds two trace starts takes two. When none is
free, rename goes on without one. The checkpoint reference (id and exit index)
travels with the control-transfer uop to its issue port and comes back on the
resolution lane. It is valid only on ``FuBr`` and ``FuJalr`` uops, and on the
trace path only on the trace's exits. Its exit index is the exit on the trace
path and 0 on the decode path.

A trace checkpoint holds the following:

* the speculative map as it stands before the trace's first write (for the
  second line of a bundle, after the first line's writes in that bundle),
* the allocation heads,
* the trace's slot record (destination class, architectural register and new
  tag per slot), filled in as its uops pass R1,
* the line's last-writer masks and exit positions.

A decode-group checkpoint holds the map after the group's writes and the heads.

The checkpoint is taken in R1, and its map, heads, slot record and exit
positions are written one cycle later, from registers that R1's flush and
repair kill has already reached. The map is merged in R2 from the map that R1
read and the bundle's new tags, because a merge in R1 does not fit in the
cycle behind the bundle's port delay. No resolution can name a bundle's
checkpoint before its uops have been dispatched, so no repair reads these
entries before they are written.

A trace checkpoint covers the trace's conditional branches and a trace-ending
indirect jump. A decode-group checkpoint covers the group's control transfer.
Each keeps a bit per covered branch that has not resolved. A correct resolution
clears that branch's bit. A repair at exit k clears the bits of the exits after
k and marks exit k resolved. A checkpoint is freed one cycle after its line or
decode group has passed R1 with no covered exit left unresolved, so the
checkpoint of a line that holds no covered branch is freed as soon as the line
has passed R1. A freed checkpoint can be taken again in the cycle after it is
freed. A repair frees the younger checkpoints of its thread, a walk frees
checkpoints at its end (section 6.5) and a full flush frees every one. Commit
never frees a checkpoint. A resolution acts only on a checkpoint held at the
start of cycle 1, the cycle after it is presented.

6.4 One-Cycle Repair
====================

A resolution of a thread presented in cycle 0 is accepted when its poison does
not meet the cancel mask of that cycle and no flush of the thread in that cycle
squashes its branch. It is therefore ignored when such a flush has
``flush_all`` set or an age at or older than the branch's own. dsc_replay
applies this filter and registers the accepted lane, with its checkpoint
reference, at the engine's boundary. The filtered lane of cycle 0 drives the
front end, whose actions are thread-wide and need no age compare. Every other
unit acts on the register in cycle 1. The ROB's squash needs an age compare
that does not fit behind the register, so the ROB orders its rows and entries
against the lane in cycle 0 and registers the result beside the boundary
register, with its own copy of the lane's valid and mispredict bits
(section 8.1). Its actions stay in cycle 1. In the same way dsc_ckpt reads the
named checkpoint's map, merged with its slots at the exit, and the exit's
heads by the lane of cycle 0 and registers them, and the repair of cycle 1
only chooses between them and a walk's start. The entry read is the same in
both cycles, because an exit's records and heads are written by the time its
uop leaves R3, and the lane of cycle 0 comes after the uop has issued. The
registered resolution marks its
branch resolved and mispredicted in the ROB in cycle 1, unless a full flush of
the thread in cycle 1 squashes it. An accepted mispredict is repaired from its
checkpoint when its checkpoint reference is valid and names a held checkpoint,
and by a walk otherwise (section 6.5). The resolution's ``target`` is the PC at
which the thread continues. Cycles are counted from the resolution, and b is
the branch's age. The steps of a repair are given in the following table.

=====  =========================================================================
Cycle  Action
=====  =========================================================================
0      Resolution accepted and registered. A trace request of the same thread
       in this cycle is taken as the first correct-path fetch. The thread's
       uop queue and its lookups in F1 and F2 are dropped, and thread select
       does not pick the thread.
1      dsc_ckpt writes the merged map and the allocation heads and frees the
       younger checkpoints. The ROB marks the branch resolved and shows
       ``flush_valid`` high, ``flush_all`` low, ``flush_age`` b+1 and
       ``flush_pc`` the target. The thread's uops after the branch are
       squashed in R1 to R3, in D with their LSQ allocation notices, in the
       banks, in the ROB and in the capture buffer. Completions and resolutions
       of squashed uops are ignored, and an exception recorded for a squashed
       uop is dropped. Thread select can pick the thread's first correct-path
       bundle, the line answering the request of cycle 0, which passes from F2
       straight to the bundle register.
2      The ROB returns the rows after the branch's row to the shared pool
       (section 8.1). R1 accepts the thread's next bundle.
=====  =========================================================================

Commit of the thread goes on in cycles 0 and 1. The mispredicted branch can
commit from cycle 2, ends its commit group and commits without a further flush
(section 8.2). A trap or a serializing commit of the thread chosen in cycle 0
gives a full flush in cycle 1, which wins over the partial flush and squashes
the registered resolution.

A wrong-path uop of the thread reaches the execution cluster only when it was
issued before cycle 1, as in cycle 0. The cluster drops it on the partial flush
of cycle 1 and gives it no report, as the Dschubba-SMT Interface Specification,
section 3.9, requires. A
wrong-path bundle renamed in R1 in cycle 0 pops tags and can take a checkpoint.
The repair returns those tags by restoring the heads and frees that checkpoint
as a younger one. A returned tag is allocated again in R1 in cycle 2 at the
earliest and marked busy in D in cycle 4, after which no broadcast of a
squashed uop can mark it ready.

A mispredict of an older branch of the thread accepted in cycle 1 starts a new
recovery, whose cycle 1 is cycle 2. An earlier, unresolved exit of the same
checkpoint counts as an older branch, so the older event always wins. A
resolution of a later exit or of a younger checkpoint in cycle 1 belongs to a
squashed uop and is ignored.

The merged map gives each architectural register the tag of the slot at or
before exit k whose ``last_writer`` bit k is set, or else the checkpoint's tag.
For a decode-group checkpoint the map is the checkpoint's map. The allocation
heads are set to the checkpoint's heads advanced by the tags of each class
allocated up to the exit. The other thread's maps, free-list share, checkpoints
and bundles in R1 to D are not touched.

The thread's correct-path trace request has the lookup port in cycle 0, as the
request ready rules of the Dschubba-SMT Interface Specification, section 3.1,
give it. When the request hits, the first correct-path bundle enters R1 in
cycle 2. Trace lines requested before cycle 0 and decode groups taken before
cycle 0 are discarded.

A bundle that a redirected thread has in D in cycle 0 is dispatched and takes
bank entries until the squash of cycle 1 frees them, and its wrong-path ROB rows
return to the pool in cycle 2. Its wrong-path tags return with the restore of
the heads in cycle 1. Thread select judges the thread's ROB rows, its entries of
banks 0 and 1 and its free tags in cycle 1 by the entries that survive the
squash, as section 5.2 gives, and its ROB rows in cycle 2 as well. When the
thread's room is then short of its whole first bundle, thread select cuts the
bundle to the prefix that fits, so the first correct-path bundle still enters R1
in cycle 2. Only when not even its first uop fits does thread select wait a
cycle, and the bundle then enters R1 in cycle 3 or later. This misses the repair
target of section 12, and the miss is listed in the known issues of the
Dschubba-SMT Verification Plan, section 7, with its figure.

When both threads resolve mispredicts in the same cycle, both are repaired in
cycle 1, because maps and heads are kept per thread. The lookup port and R1 take
one thread a cycle, and the tie always goes to thread 0. Its request has the
lookup port in cycle 0 and its bundle enters R1 in cycle 2. Thread 1 keeps its
request priority in cycle 1, through its own partial flush (Dschubba-SMT
Interface Specification, section 3.1), so its request is taken in cycle 1 and
the line that answers it passes from F2 to the bundle register in cycle 2, while
the thread still has select priority. Thread 1's bundle therefore enters R1 in
cycle 3. Thread 1 misses the repair target of section 12 in this case. The miss
is listed in the known issues of the Dschubba-SMT Verification Plan, section 7,
with the figure of the repair suite, which reports such events apart from single
repairs.

6.5 Walk
========

A mispredict whose checkpoint reference is invalid, or names a free checkpoint,
is repaired by a walk. The thread's rename is held from cycle 1, and the other
thread renames and commits as before. In cycle 1 the ROB shows the same partial
flush as for a repair, and the speculative map is loaded from the architectural
map and the allocation heads from the commit heads, both including the commit
group shown in cycle 1. Commit of the thread pauses from cycle 1 through the
last walk cycle, so no commit group of the thread is chosen in those cycles.

The walk covers the thread's n ROB entries from the oldest uncommitted one up
to and including the branch, six a cycle, writing each destination mapping and
advancing the allocation heads. n includes the dead columns of cut rows that
the head has not yet passed (section 8.1). The ROB takes its read pointer in
the start cycle and reads the first six entries in the cycle after it. The
steps of a walk that starts in cycle s are given in the following table. With
the walk port free, s is cycle 1.

========================  ==========================================================
Cycle                     Action
========================  ==========================================================
0                         Resolution accepted and registered
1                         Partial flush, map and heads loaded, rename and commit of
                          the thread held
s                         Walk starts, the ROB takes its read pointer
s+1                       The ROB reads the first entries
s+2 to s+1+ceil(n/6)      Map writes and head advances, six entries a cycle. The
                          last of these cycles is the last walk cycle.
s+ceil(n/6)+2             R1 accepts the thread's next bundle and commit resumes
========================  ==========================================================

One walk runs at a time. A waiting walk starts in the cycle after the running
walk's last cycle, and when walks of both threads wait, the threads take turns.
The cycle-1 load, flush and commit pause of a waiting walk happen as usual.

A resolution of an older branch of the thread, or a full flush of the thread,
cancels its waiting or running walk. After such a resolution, recovery restarts
from that branch, by a repair when its checkpoint is held and by a new walk
otherwise. The rename hold of the cancelled walk ends in cycle 1 of the repair,
or in the cycle of the full flush, because that cycle's flush already squashes
R1 to R3. Thread select can therefore pick the thread in cycle 1, as after any
other repair. The thread's commit stays paused in that cycle and resumes in the
next.

At the end of a walk, every checkpoint of the thread that no unresolved branch
older than the walked branch names is freed. Each ROB entry holds its uop's
checkpoint reference for this purpose.

6.6 Flushes
===========

A flush of a thread, full or partial, and the thread's rename hold both squash
the thread's bundles in R1 to R3. A squashed bundle in R1 pops no tag, takes no
checkpoint and writes no map entry.

A full flush loads the speculative map from the architectural map as presented
in the flush cycle, which includes that cycle's commits, and sets the
allocation heads to the commit heads after that cycle's commits. A partial
flush leaves the maps, the heads and the checkpoints unchanged, because the
repair or the walk restores them.

=========================
7 Dispatch and Scheduling
=========================

7.1 Dispatch
============

dsc_disp takes the bundle on the R3 output and dispatches all of it in the
following cycle (D). It allocates ROB entries, scheduler entries and LSQ
credits, assigns each uop its age, reads the ready bit and the ready poison of
every source, and announces each memory uop on the LSQ allocation port. A load
takes a load credit. A store takes a store credit, and so does an AMO, LR or
SC, which is announced as a store.

A source whose tag is on a wake bus in the dispatch cycle is written ready. The
bus poison reaches the new operand in the next cycle, as it reaches a waiting
operand woken by the same bus (section 7.4), and an entry selected in that
cycle issues with it. Any other source reads the ready table, with the cycle's
clear removed from its poison, and a source whose ready poison holds a bit of
the cycle's cancel is written not ready. Within a bundle a younger lane reads an
older lane's destination as not ready. At the clock edge that ends the D cycle,
dispatch marks the destination tag of every valid lane busy, which clears its
ready bit and its ready poison, so every later bundle reads those tags busy.

Every uop carries a 9-bit age that orders it against other uops of its thread,
so that each unit can squash the younger uops of one thread. Each dispatched
uop takes the next age of its thread, so ages are consecutive in program order.
A partial flush reloads the thread's age counter with the flush age, a full
flush leaves the counter as it is, and rst_n sets it to 0. The ages of a
thread's uops in flight therefore lie within 224 of each other, and the
wrapping age compares without ambiguity. A bundle in D whose thread is flushed
in the same cycle is dropped entirely.

The ready table is read in the bundle's R3 cycle, with the source tags that
rename presents for it there, and dispatch keeps for each source what the table
will hold in D. The read therefore takes the wake buses, the cancel and the
clear of the R3 cycle as the table does, and counts the destinations of the
bundle then in D as busy. In D only the buses of the R3 cycle, which the table
takes a cycle late, and the cancel and clear of D are applied, so every source
is written as if the table had been read in D. The bundle's thread and lanes
in D are taken from the R3 announcement, which is the same bundle.

7.2 Banks and Ports
===================

Each function class is steered to a fixed bank, and each bank serves fixed
ports, as the following table shows. Each bank takes up to six writes a cycle.

====  =============================  =============================================
Bank  Classes                        Ports
====  =============================  =============================================
0     FuAlu, FuMul, FuDiv            I0 (ALU, multiply), I1 (ALU, divide)
1     FuAlu, FuBr, FuJal, FuJalr,    I2 (ALU), I3 (ALU, control transfers, CSR,
      FuCsr, FuSys                   FuSys)
2     FuLoad, FuStore, FuAmo         LD0 (loads), LD1 (loads), ST (stores, AMO)
3     FuFpu, FuFdiv                  FP0 (FPU), FP1 (FPU, FP divide and square
                                     root)
====  =============================  =============================================

An ALU uop goes to bank 0 or bank 1. Bank 0 takes the fewest of the bundle's
ALU uops that leave bank 1 at most one entry ahead of bank 0, within each
bank's room for the thread (section 5.2). This comparison counts the total
occupancy of each bank, with the entries of both threads.

The steering is made in the bundle's R3 cycle from terms registered in the
cycle before. These terms count the registered occupancy of each bank in that
cycle, with the lanes of the bundle in D in that cycle and of the bundle in D in
the R3 cycle as held, so an entry that leaves in the cycle before R3 is counted
one cycle late. Rename decodes the steering class of each lane (ALU or its
fixed bank), the number of ALU lanes and of lanes fixed to banks 0 and 1, and
the rank of each ALU lane among them into the registers that hold the bundle
ahead of R3, so the split only selects among terms formed from registers. The
steering relies on the following rule of thread select, so that every bundle
fits and dispatch never stalls. A bundle selected in cycle T
reaches R3 in cycle T+2, and thread select checks it against each bank's
occupancy of cycle T with every bundle of either thread from R1 to the cycle
after D counted in flight (section 5.2). Thread select may count an entry as
free in cycle T only when the entry has left the bank's registered occupancy
by cycle T+1, as the entries squashed by a bank in cycle T or earlier have.
A repairing thread's
bundle selected in repair cycle 1 may therefore be checked against the entries
that survive the squash of that cycle. The registered occupancy of cycle T+1
then exceeds that of cycle T by at most the writes of bundles counted in
flight, and the held lanes are lanes of the same bundles, so each bank's room
for the thread covers the bundle's lanes fixed to that bank, and the two rooms
together cover all of its lanes of banks 0 and 1. In the same cycle each bank
places the lanes steered to it, in lane order, on its free entries in index
order. An entry counts as free when it is neither valid nor given to the bundle
in D, and it stays given until D writes it or drops the bundle. D then only
writes the entries given to it. A bundle dropped in D, by a flush or by the
rename hold, keeps its entries out of the next bundle's placement for that one
cycle, as thread select counts it (section 5.2). One integer divide is selected
a cycle, on I1 only, and one FP divide or square root, on FP1 only, because the
execution cluster has one divider of each kind. CSR and ``FuSys`` uops issue on
I3 with the ALU timing. An AMO, LR or SC issues on ST as a serializing uop. The
issue ports are numbered from I0 = 0 to FP1 = 8 in the order I0, I1, I2, I3,
LD0, LD1, ST, FP0, FP1.

Dispatch takes ROB rows from the pool's registered count. The rows that the
squash of repair cycle 1 frees are in that count from cycle 3, before a bundle
selected in repair cycle 1 or 2 reaches D in cycle 4 or 5, so such a bundle
may be checked against the rows that survive the squash.

7.3 Wakeup, Select and Result Reservation
=========================================

A uop selected in cycle t with fixed latency L broadcasts its destination tag
on its port's bus in cycle t+L-1, so that a dependent can be selected from
cycle t+L. The latencies and broadcast cycles are given in the following
table. The completion cycles on the port's own lane are given in the
Dschubba-SMT Interface Specification, section 3.5.

=================================  =====  =========================================
Uops                               L      Broadcast
=================================  =====  =========================================
ALU, control transfer, CSR,        1      t
``FuSys``, store
Multiply                           3      t+2
Load (speculative)                 3      t+2, outcome in t+5
FPU                                4      t+3
``FuDiv``, ``FuFdiv``, ``FuAmo``   late   Late-wakeup lane
=================================  =====  =========================================

Single-cycle uops therefore issue back to back. ``FuDiv``, ``FuFdiv`` and
``FuAmo`` use neither the bus nor the lane of their port. They complete on a
late or an LSQ lane. Because one port issues uops of different latencies, each
port keeps a reservation of its broadcast cycles eight cycles ahead, and select
masks a candidate whose result cycle is already taken. The reservation also
holds the cycle in which the uop completes on the port's own completion lane.
At most one broadcast is made per bus and one completion per lane in a cycle.

Each bank orders its entries with an age matrix written at dispatch, in which a
lower lane of a bundle is older than a higher one. Each port selects the oldest
ready entry it can take, over both threads, with the entries of a thread
demoted by dsc_replay placed after all others. The second port of a bank takes
the oldest request left after the first port. A uop squashed in a flush cycle
can still win select on its port in that cycle. The port then issues nothing,
and no reservation or poison bit is made for it. A single-cycle uop still
drives its port's bus in that cycle, which keeps the flush out of the wakeup.
Every reader of its tag is squashed in the same cycle, and the tag is marked
busy again when it is next allocated, so the broadcast has no effect. Every
broadcast that a squashed uop reserved in an earlier cycle is killed, the one
due in the flush cycle included, whichever cycle the flush arrives in. For the
same reason the banks' comparators take the broadcast due in the flush cycle
and the late wakeups of that cycle without the squash, and only the buses that
leave the scheduler are killed.

An operand comparator is enabled in a cycle in which its entry is valid, its
operand waits, and a bus of the operand's register class is driven. The
comparator count of a thread is the number of its waiting operands of each
class, summed over the banks, in every cycle in which a bus of that class is
driven. A bank with no valid entry and no write holds its flops behind a clock
gate.

7.4 Load Shadow and Poison
==========================

A load selected in cycle t broadcasts its tag speculatively in t+2, so its
dependents can be selected from t+3. Its outcome (hit, miss or conflict) is
presented on the load-response port in t+5, and the poison port carries the
resulting clear or cancel in t+6, which acts in t+6. Dependents selected in t+3
to t+5, and their own dependents in that window, form the load's shadow.

dsc_replay gives each load one bit of the 16-bit poison vector at select (cycle
t). LD0 draws from bits 0 to 7 and LD1 from bits 8 to 15, lowest free bit first.
The bit is freed at the end of t+6, once the load's outcome has acted, or in
the cycle in which the load itself is cancelled or squashed, and can be given
to another load from the next cycle. A conflicted load returns to waiting in
t+6 and can be selected again in that cycle with a new bit, while its old bit
is reusable from t+7. Each load port therefore holds at most
``LoadOutcomeLat`` + 2 = 7 of its 8 bits, so a load never waits for a bit.

A broadcast carries the union of its uop's source poisons, plus its own bit for
a load. Each scheduler operand keeps the poison of its producer. An operand
woken by a broadcast is ready for select in the next cycle, while the bus
poison enters the operand's poison register a cycle later and is read from a
copy of the bus poison until then. A clear or a cancel in that cycle acts on
the operand as if its poison were already stored, so no rule below changes. The
ready table
keeps, beside each tag's ready bit, the poison of the broadcast that set it, so
that a uop dispatched during a load's shadow inherits the load's poison. A uop
dispatched in the cycle of a broadcast of one of its sources takes the bus
poison in the same way as a waiting operand. An entry selected with nonzero
source poison stays allocated until that poison clears. A load's entry also stays allocated until its own bit clears. After a
miss it stays allocated to the end of the cycle in which the late wakeup of its
destination arrives, and a missed load without a destination leaves its entry
when its outcome acts.

7.5 Clear and Cancel
====================

Each cycle dsc_replay presents the bits resolved in the previous cycle on the
poison port, as a clear mask for hits and a cancel mask for misses and
conflicts. A bit appears in at most one mask, once per allocation. Both masks
act in the cycle in which they are presented.

On a clear the bit is removed from every scheduler entry, every ready-table
poison and every in-flight uop. The execution cluster removes it from its own
in-flight uops in the same cycle. The issue poison of a uop selected in that
cycle and the poison of a bus driven in that cycle exclude the cleared bits, so
that no uop carries a bit after the bit is freed.

On a cancel the following happens in the same cycle:

* the execution cluster drops every in-flight uop whose poison holds the bit,
  and never reports its completion, resolution, load outcome or late wakeup,
* a uop whose operand poison holds the bit is not selected,
* scheduler entries whose poison holds the bit return to waiting, and their
  poisoned operands become not ready,
* every tag whose ready poison holds the bit, the load's own destination
  included, is marked busy,
* a bus whose poison meets the cancel is not driven, which kills every
  broadcast of a cancelled uop, including one due in the cancel cycle itself (a
  multiply selected in t+4 broadcasts in t+6),
* the bit of every load cancelled by it is freed.

The broadcast and completion cycles reserved by a cancelled uop stay reserved
and are not given to another uop.

The banks take the cancel a cycle ahead, from the replay unit's mask of the
next cycle. In the cycle before the cancel acts, it is matched against the
poison that each operand will hold when it acts: the operand's own poison, the
bus poison that it caught in the previous cycle, the poison of a port bus that
wakes it in this cycle, and the poison that dispatch writes for a new source
from the ready table or a port bus. Every matched operand is written not ready
with no poison, and its entry returns to waiting in the cancel cycle. A
conflicted load whose own bit is cancelled is likewise found a cycle ahead. The
cancel mask therefore never reaches request or grant in its own cycle, and the
outcome is the one stated above.

The replay unit gives the cancel of the next cycle per load port, as the
one-hot bit of the load whose outcome arrives in that cycle, held in a
register of its outcome pipe, and a flag that the outcome cancels that load.
Each operand, entry and pending broadcast matches its poison against the bits
first, and the flag, which follows the load outcome input, only gates the
match.

Within one cycle the ready table applies the cancel first, then the clear, then
the cycle's broadcasts with their poison, then the late wakeups with zero
poison, and last the busy marking of the dispatched destinations. A broadcast
therefore wins over a cancel of the same tag, and busy marking wins over a
broadcast. The table stores the broadcasts and late wakeups of a cycle in the
next cycle, from registers of the buses, and a read in that cycle takes such a
tag from the registers, so every read sees the order above.

A missed load completes later from the LSQ, which wakes its destination through
the late-wakeup port. A conflicted load stays in its entry and reissues. The LSQ
gives a load that is cancelled or squashed no outcome and no completion, and
answers a reissued load with a hit or a miss after a bounded number of
conflicts.

A mispredicting resolution presented in cycle 0 squashes the younger uops in
cycle 1. A squashed uop reaches the execution cluster only when it was issued
before cycle 1, and the cluster drops it on the flush port. Outcomes of
squashed loads presented in cycle 0 still drive the masks
in cycle 1, which is harmless. Reports and late wakeups of squashed uops are
ignored in cycle 1, and the bits of squashed loads are freed in cycle 1. Every
other flush treats its own cycle as cycle 1.

7.6 Report Latencies
====================

The execution cluster reports a uop no earlier than the latencies in the
following table, counted from the uop's select in cycle u. A uop in the shadow
of a load selected in t has u of t+3 or later, and the load's cancel acts in
t+6.

================  =======  ==========================================================
Report            Minimum  Reason
================  =======  ==========================================================
Completion        u+3      The cancel reaches every shadow uop no later than its
                           completion, and a completion in the cancel cycle is
                           dropped.
Resolution        u+4      The front end follows every resolution it receives, so a
                           resolution must come after the outcomes in its poison.
Late wakeup       u+7      The ready table takes every late wakeup, so a late wakeup
                           must come after the outcomes in its poison, and a missed
                           load's fill after its own cancel.
================  =======  ==========================================================

The cluster presents each report with the uop's poison as it stood in the
previous cycle. The engine drops a completion whose poison meets the cancel mask
of its cycle, and drops a resolution likewise. A resolution or a late wakeup is
never dropped by the front end or the ready table, so neither may be presented
before the cycle after the last outcome in its poison acts. The minimums
``ResolveMinLat`` = 4 and ``LateWakeMinLat`` = 7 guarantee this, and a missed
load's fill comes no earlier than t+7.

A control transfer (``FuBr``, ``FuJal``, ``FuJalr``) completes on its lane like
any other uop, with the completion timing of the Dschubba-SMT Interface
Specification, section 3.5. A conditional branch or an indirect jump also
resolves on its thread's resolution lane, no earlier than u+4.

7.7 Reissue Bound and Replay Throttle
=====================================

A cancelled uop is selected again within the reissue bound of 23 cycles
(``ReissueBound``, one less than ``BankEntries``). The bound counts the cycles
from the cancel to the uop's next select in which the uop is a select
candidate and is not selected. A cycle is not counted while an operand of the
uop waits for its producer's broadcast, while its thread is demoted, while a
serializing uop is not yet its thread's oldest, or while the uop is a load and
neither load port offers a free poison bit. A cancel acting in a later cycle
starts the count again from that cycle. A conflicted load is a candidate
from its cancel cycle, so with no older competitor it is selected in that cycle.

The bound follows from the select order. In a cycle in which the uop is a
candidate and is not selected, an older entry of its bank is selected on one of
its ports, because a candidate always has a port whose result cycle is free
(only I0 mixes latencies, and its ALU uops can also take I1). Each of the other
23 entries is selected at most once between two cancels, and an entry written
later is younger than the uop. The replay throttle's demotion places a thread's
entries after all others, so its cycles are not counted. With 4 entries per
bank, the size of the proof in section 11.2, the bound is 3 cycles.

dsc_replay counts, per thread, the load outcomes that cancel (miss or conflict)
over consecutive windows of ``RegReplayWin`` cycles starting after reset. A
thread whose count in a window is strictly greater than ``RegReplayThr`` is
demoted for the whole next window. A window length of zero disables demotion. A
register write takes effect at the start of the next window.

===========================
8 Reorder Buffer and Commit
===========================

8.1 Rows and Caps
=================

The ROB holds 224 entries as 56 rows of 4. A ROB id is {row, column}, 6 bits
above 2. A thread fills its tail row first and then takes the lowest-numbered
free rows. A row returns to the shared pool in the cycle in which the commit of
its column 3 appears on the commit port, or when its uops are squashed. A flush,
full or partial, closes the thread's tail row, so its next uop starts a new row
at column 0. Each entry holds completion and exception state, PC, destination
class, architectural register and tag, previous tag, checkpoint reference, and
the flags for control, load, store and serializing uops.

A partial flush cuts the row that holds the mispredicted branch. The rows after
it return to the pool in cycle 2 of the repair or walk. The cut row becomes the
thread's tail row, closed as above, and its columns after the branch are dead.
In this build dispatch does not refill a cut row. When the head reaches the
dead columns, it passes them in one cycle without commit, and the row then
returns to the pool.

The rows after the branch are found in cycle 0 of the repair or walk. Each row
is compared with the branch's row by its distance from the owner's head in the
owner's row list, and the branch's own row marks its later columns. A row
appended in cycle 0 is younger than any resolving branch and is marked
without a compare. The order of the rows does not change between cycles 0 and
1, because commit cannot pass the unresolved branch and a row freed in cycle 0
reaches the pool in cycle 1 at the earliest. In cycle 1 the registered marks
are only combined with the registered mispredict and the full flush.

The ROB reports to dispatch the rows and the uops that each thread holds. The
uops that a partial flush squashes are counted from their ages, which are
consecutive in program order (section 7.1), so the count of held uops is up to
date in the cycle after the flush.

A partly committed head row and a partly filled tail row per thread strand at
most 12 entries. Each partial flush can strand up to 3 more entries in its cut
row until the head passes them, a limit of this build. The caps count whole
rows.

8.2 Commit and Release
======================

A thread is ready to commit when its oldest uop has completed and a walk does
not pause its commit (section 6.5). Each cycle one ready thread commits up to
six of its oldest completed uops. When both threads are ready, the thread that
did not commit or trap last goes first. A commit group ends before a uop that
is not complete or holds an exception, after a serializing uop and after a
mispredicted branch. A conditional
branch or an indirect jump is complete only when both its completion and its
resolution have arrived. A uop that completes on a late or LSQ lane and writes
a register is complete only when both its completion and its late wakeup have
arrived, in either order. Its tag therefore stays allocated until every unit
has taken the wakeup. The ROB matches a late wakeup to its entry by thread and
age.

A completion, a late wakeup or a resolution is visible to commit two cycles
after it is presented. A dispatched uop reaches the head of its thread two
cycles after its D cycle at the earliest. A commit group chosen in cycle c
appears on the commit and trap ports, on the release to the free lists and on
the event counters in cycle c+1, so a uop completed in cycle p appears on the
commit port in p+3 at the earliest, one whose late wakeup came in cycle w in
w+3, and a conditional branch or an indirect jump resolved in cycle r in r+3. A
trap or a serializing commit flushes its thread in that same cycle c+1. A mispredicted branch commits without a flush,
because its thread was flushed in cycle 1 of its repair or walk.

For each committed destination the architectural map's previous tag is released
to the thread's free list and the architectural map takes the new tag, on both
paths and whatever previous tag the uop carries. When two uops of one commit
group write the same register, the second releases the tag that the first
installed. The release has one slot per commit lane (lane i in slot i), and the
counts of the group's allocations per class advance the commit heads. The commit
port reports each committed uop to the execution cluster and the LSQ in program
order.

8.3 Traps
=========

An exception is recorded at completion and taken when its uop is the oldest of
its thread. This holds at any uop of a trace, because every trace uop has its
own ROB entry. The older uops commit in earlier cycles or in the trap cycle,
and the trapping uop does not commit. When older uops of the trapping uop's
commit group commit, the trap is taken in the same cycle or in the cycle after.
In the trap cycle the trap port reports thread, PC, cause and value, and the
thread is flushed from the trapping uop on in every unit, as a full flush
(section 6.6). The neighborhood vectors to its handler from the trap report.

8.4 Serializing Uops
====================

A serializing uop (``FuCsr``, ``FuSys``, ``FuAmo``) issues only when its age
equals the age of the oldest uncommitted uop of its thread, from the cycle
after the first cycle in which it is that uop. In the cycle it
commits, the thread's younger uops are flushed as for a trap, and the flush port
gives the next sequential PC as the refetch PC. For mret and sret the
neighborhood redirects to its own return address. A serializing uop that
completes with an exception traps instead. fence.i and sfence.vma also
invalidate the trace cache and drop every captured and pending trace (section
4.4) in the cycle they commit.

8.5 Flushes
===========

A flush squashes uops of one thread in every unit. A mispredict flushes the uops
younger than the branch in cycle 1 of its repair or walk. A trap flushes every
uop of the thread in the trap cycle, and a serializing uop flushes every younger
uop in the cycle it commits, with the next sequential PC as refetch PC. While
rst_n is low both threads are flushed in every cycle. The effects of a flush on
rename and on the bundle in D are given in sections 6.6 and 7.1.

A unit squashes a uop of the thread when ``flush_valid`` is high and either
``flush_all`` is set or the flush age is at or older than the uop's age. The
flush age reaches the units straight from a register in the ROB, which is
cleared in the cycle that the full flush is taken, so the full flush enters
each squash after the age compare. The units take it without the reset gate of
the flush port, because in reset they squash by ``flush_all`` alone.

The encoding of each cause on the flush port is given in the Dschubba-SMT
Interface Specification, section 3.9, with the rules for requests and reports
around a flush.

========
9 Resets
========

The engine has two synchronous active-low resets on the one clock: rst_n for
the engine and presetn for the APB registers and counters. No port accepts a
transfer while the logic behind it is in reset. Their effects are given in the
following table.

==========================  =====================================================
Situation                   Behaviour
==========================  =====================================================
rst_n low                   Every ready is low, every valid output is low and
                            both threads show flush_valid and flush_all. All work
                            of both threads ends, in mid-traffic as well. Inputs
                            other than APB are ignored. Registers keep their
                            values, counters hold, and the APB keeps working.
First cycle after rst_n     Engine state is at reset, with an empty trace cache,
                            empty queues and ROB, reset maps and free lists, full
                            credits and no poison bit in use. Request and decode
                            readies are high (request readies only with the
                            trace path enabled) and a transfer presented in this
                            cycle is taken. The neighborhood sends nothing for
                            work from before the reset and restarts its own
                            credits.
presetn low                 pready and prdata are zero and no APB transfer
                            completes. Registers and counters take their reset
                            values at every clock edge at which presetn is
                            sampled low, and the engine works with those values
                            from the cycle after the first such edge. An event
                            presented in the last cycle with presetn low is
                            counted. The engine is otherwise unaffected and its
                            traffic continues.
First cycle after presetn   pready is high. A transfer in its access phase in
                            this cycle completes against the reset values.
==========================  =====================================================

================
10 Power Enables
================

dsc_pm drives the decode enable per thread and the clock enables of the
trace-cache tag and fill logic. Each scheduler bank gates its own clock, and
dsc_tc enables only the hit way's macros. The decode enable is set to 1 by
rst_n and is always high in the lite build. Clock gates sit behind the
``dsc_clock_gate`` wrapper and RAMs behind the ``dsc_ram`` wrapper. Idle
storage and comparators hold still. An empty bank and the trace-cache tag state
receive no clock edge, an unused way's macros are not enabled, and the fill
logic with no work holds its state.

The trace-cache tag and fill clock enables are high in the conditions given in
the following table. Both are low in the lite build.

=============  ==================================================================
Enable         High
=============  ==================================================================
tc_clock_en    While rst_n is low, when ``treq_valid`` is high in this or the
               last cycle, on a fill claim or write and on an invalidate
fill_clock_en  While rst_n is low, on a capture, a commit, a flush, an invalidate
               or a fill write, and while the fill unit holds captured uops
=============  ==================================================================

=========================
11 Correctness Invariants
=========================

The design rests on three invariants. They are checked by assertions in the
bound checker modules and proved with 8 registers per class and 4 scheduler
entries.

1. Every physical register is exactly one of free, mapped or awaiting release.
2. Every uop completes once and retires once in program order per thread, and
   every cancelled uop reissues within the bound of section 7.7.
3. One thread's repair never touches the other thread's maps or free-list
   share.

Checkpoint restore plus re-application of the last-writer slots is also proved
equal to serial rename.

11.1 Rename Proofs
==================

The rename proofs run with 4 tags per thread and class, x1, x2 and f0 renamed
and two checkpoints per thread. Invariant 3 is proved by induction. Invariant 1
and the equality with serial rename are bounded proofs from reset, with the
depths in the following table, where cycle 0 is the reset cycle.

=========================  =====  ===================================================
Proof                      Depth  Longest window within the depth
=========================  =====  ===================================================
Restore and serial rename  8      A line of three slots sent one slot a cycle from
                                  cycle 1 leaves R3 in cycle 5, and the registered
                                  resolution of its last exit is restored in cycle 7
Invariant 1                11     A walk requested in cycle 7 reads its entries in
                                  cycle 8 and sends them in cycle 9, and its map
                                  writes are in the map and its checkpoints freed
                                  in cycle 10
=========================  =====  ===================================================

The resolution lane of these proofs is the one registered at the engine
boundary, which repairs in its own cycle. Its cycle-0 lane names only a branch
that left R3 at least a cycle before. A walk starts only when both checkpoints
of the thread are held, so its branch renames in cycle 3 at the earliest,
leaves R3 in cycle 5, and its registered resolution comes in cycle 7.
dsc_rename starts the walk in that cycle, and dsc_rob, which runs in the
proof at 4 rows of 4 entries, takes the start in the cycle of the walk's own
partial flush. It reads the entries in the next cycle, cycle 8, and sends
them in cycle 9. A cover of the proof wrapper at the same depth reaches the
first and the last map write of a walk in the map in cycle 10. A walk read in
two cycles needs more entries or the dead columns of a cut row, and a cover at
depth 14 reaches its last map write in the map in cycle 12 and no sooner, so
invariant 1 is proved through walks of one read-out cycle, and longer walks
are covered in simulation only.

11.2 Scheduling Proof
=====================

The proofs are built with the define ``DSC_SMALL``, which sets the scheduler,
poison and ROB sizes given in the following table. Every other size is the
full one.

===============  =========  ==========
Constant         Full size  DSC_SMALL
===============  =========  ==========
BankEntries      24         4
PoisonWidth      16         4
PoisonIdWidth    4          2
RobRows          56         4
RobRowWidth      6          2
===============  =========  ==========

The scheduler part of invariant 2 is proved on one ``dsc_sched_bank`` with the
port reservations of its three issue ports (``dsc_sched_port``). The bank
number is free and stays constant after reset. Wakeups, masks, demotion, load
bits, flushes, the head ages, the port buses' poison and the bus that a
dispatching source meets are free in every cycle. The previous cycle's bus
poison is the register of the free one. The places of a bundle in R3 and the
split that picks among them are free as well. Dispatch obeys four rules, which
the proof assumes:

* a bundle is of one thread,
* the places given in R3 fit in the entries that the counts report free, with
  the entries given to the bundle in D counted as taken,
* the bundle in D writes only lanes that were given a place in R3,
* a uop is written only to a bank with a port for its unit.

The proof shows the following for every entry:

* an entry is not selected twice without a cancel of it in between, where a
  conflicted load's own cancel counts in its own cycle,
* an entry is freed exactly once per write, is never written while it holds a
  uop, and the bank's counts equal the entries held,
* a cancelled uop is selected again within the reissue bound of section 7.7.

The bank proof is unbounded (property-directed reachability). It uses the order of
the age matrix, the payload fields fixed at write and the select budget of
section 7.7 as lemmas, each of which is proved with the rest. The proof
replaces the clock gate wrapper with a plain connection, because the enable
latch would need a model with both clock edges. A bank is gated only while it
holds no entry, has no entry given to the bundle in D and is offered no
bundle in R3. Each flop that can change in that state is
rewritten by the next entry write before it is read, so the bank behaves the
same.

The ROB part of invariant 2 is checked on ``dsc_rob`` with 4 rows of 4 entries.
Completions, late wakeups, poison masks and dispatch are free within the rules
of the Dschubba-SMT Interface Specification, and the resolution and walk lanes
are held idle, so every flush in this proof is a full one. The proof assumes the
following:

* a bundle has contiguous lanes and consecutive ages, fills its thread's tail
  row from its next column and then takes one or two rows that are not held,
  in that order,
* a thread holds no more rows than its ROB cap, which is never below 3 rows
  (section 5.2), so at the reduced pool of 4 rows a thread holds 3 at most,
* a thread does not dispatch in a cycle in which it is flushed,
* a completion names a held uop of its own thread that has not completed, and
  two lanes never name one uop,
* a late wakeup names a held register writer of its own thread, with its age,
  that has had no wakeup since its dispatch, and two lanes never name one uop.

The proof checks that every commit lane names a held uop of the committing
thread, that no held uop of that thread is older unless a lower lane commits
it, that the lanes are in age order, and that no uop commits in the cycle of a
partial flush that cuts it. A uop that a flush squashes is no longer held, so
it can never commit. The proof top adds invariants that tie the ROB's row
lists, row pool and commit stage to the uops in flight (Dschubba-SMT
Verification Plan, section 10.5). With them every property but the two of age
order is proved by induction: a commit lane names a held uop of the
committing thread, no uop commits in the cycle of a flush that cuts it, and
dispatch never writes over a held uop, also through the reuse of a row. The two
properties of age order (no held uop older than a lane, lanes in age order)
follow from the invariants on ages, which are proved by induction too, so
every property holds through the reuse of a row. The bounded proof that runs
without the invariants reaches a depth of 6 cycles, and a row's reuse needs 9:
after the reset in cycle 0 a bundle written in cycle 1 can complete, commit
and return its row, and a second bundle can take that row and commit from it
by cycle 8.

==========
12 Targets
==========

The engine is designed to the targets in the following table. Each is measured
by the harness from the event counters (Dschubba-SMT Interface Specification,
section 4.3).

======================  ==============  =================================================
Target                  Figure          Condition
======================  ==============  =================================================
Rename rate             5.0 or more     Uops renamed per cycle over both threads, on
                                        trace-resident loops with no mispredicts and no
                                        back-end stalls
Repair latency          2 or fewer      Cycles from the resolution of a trace-exit
                                        mispredict, with a checkpoint held, to the
                                        thread's first correct-path bundle in R1
Other thread's rate     90% or more     Rename rate the other thread keeps during those
                                        repairs
Map reads               0.7 or fewer    Map-table reads per renamed uop on the trace path
Comparators enabled     under 40%       Average fraction of wakeup comparators enabled
                                        per cycle, with the scheduler half full
======================  ==============  =================================================

========================
13 Replay Protocol Model
========================

The replay protocol is checked by two Murphi models, which ``make model`` builds
with rumur and runs outside CI. The message model holds the scheduler with
replay, the LSQ and the execution cluster, which exchange load issue, outcome
(hit, miss or conflict), clear and cancel, late wakeup, completion, resolution
and flush. A message that a unit does not expect in its state is an error. The
pipeline model follows, cycle by cycle, select, the speculative broadcast, the
load shadow, outcome, cancel, reissue, the ready-table poison, reserved
broadcasts, and the allocation and freeing of poison bits. The rules of sections
7.4 to 7.7 are the ones the models hold.

The models check the following properties:

* no uop consumes the value of a missed load,
* every uop completes once and retires once, in order,
* every poison bit is freed,
* every cancelled uop is reissued within the reissue bound,
* every uop makes progress within 15 cycles of the oldest uop's dispatch, in the
  models' configuration.

The size of each model and the states it explores are given in the following
table.

========  ====  ======  =========  =============================================
Model     Uops  Poison  States     Time base
========  ====  ======  =========  =============================================
Messages  4     2 bits  1,830,839  Message order stands for cycles
Pipeline  5     4 bits  617,522    One step per cycle
========  ====  ======  =========  =============================================

Each variant in the following table restores an earlier timing or removes one
fix of the Dschubba-SMT Design Review, and fails with the counterexample shown.
Each counterexample is also planned as a directed test of the engine.

=======================================  ======  ===========================================
Variant                                  Row     Counterexample
=======================================  ======  ===========================================
Late wakeup from select+3, a missed      15      A tag is ready without the poison of the
load's fill from t+6                             missed load (pipeline). The scheduler
                                                 receives a late wakeup it does not expect
                                                 (messages).
Resolution from select+3                 16      A resolution is computed from a missed
                                                 load's value (both).
No poison in the ready table             1       A tag is ready without poison (both).
Reserved broadcast not killed            2       A ready-table poison names a bit in use by
                                                 another load (pipeline).
Cancelled uop not dropped                3       An operand or an issued uop holds a freed
                                                 bit (pipeline). A resolution is computed
                                                 from a missed load's value (messages).
Bit of a cancelled load not freed        4       A bit in use belongs to no load in flight
                                                 (both).
=======================================  ======  ===========================================

The models leave out the following:

* the second thread, and with it demotion, the second bank, the entry limit and
  the bank share,
* every port other than LD0, LD1, I0 and the branch port,
* broadcast reservations on ports other than I0, completion-lane reservations
  and the capacity of the late lanes,
* more than 5 uops (pipeline) or 4 uops (messages), more than one conflict per
  load and more than one mispredict,
* fill delays other than 7 and 8 cycles,
* checkpoints, the walk, traps, resets and stores.

========================
14 Implementation Status
========================

Every feature is built in RTL. The following table gives the top-level suites
that run each feature in the engine's neighborhood against Spike, in both
builds unless marked smt2. The suites that still fail are listed in the known
issues of the Dschubba-SMT Verification Plan, section 7.

==============================================  ==========================  ==============================================
Feature                                         Units                       Top-level suites
==============================================  ==========================  ==============================================
Trace lookup and delivery                       dsc_tc                      qsort-sha-exact, rate-loopN, corner-asid
                                                                            (smt2)
Trace build and install                         dsc_tfill                   rate-loopN, corner-fencei-fill, trace-off
                                                                            (smt2)
Thread select and bundle formation              dsc_tsel                    rate-loopN (smt2), caps, caps-full,
                                                                            slow-decode (smt2)
Rename and free lists                           dsc_rat, dsc_free           every suite
Checkpoint capture                              dsc_ckpt                    qsort-sha, branchy, recovery-random-N
One-cycle repair                                dsc_rat, dsc_ckpt, dsc_rob  repair (smt2), corner-first-exit (smt2),
                                                                            recovery-random-N
Walk                                            dsc_rat, dsc_ckpt, dsc_rob  recovery-walk, corner-simultaneous-walk,
                                                                            walk-older-mispredict
Dispatch                                        dsc_disp                    every suite
Wakeup and select                               dsc_sched                   every suite, comparators
Speculative load wakeup and poison              dsc_sched, dsc_replay       replay-shadow, replay-chase
Load miss and conflict cancel, replay throttle  dsc_sched, dsc_replay       lsq-customer, replay-random-N,
                                                                            replay-throttle, replay-branch (smt2)
Commit, traps and serializing uops              dsc_rob                     trap-fencei, corner-trap-mid-trace (smt2)
Late results completed before their wakeup      dsc_rob                     late-wake
Power enables, registers and counters           dsc_pm                      reset-preset, comparators, rate-loopN (smt2),
                                                                            trace-off-idle (smt2)
Resets in mid-traffic                           dsc_top                     reset-rst, reset-rst-2, reset-preset
Registered resolution lanes                     dsc_replay, dsc_rob,        repair (smt2), repair-bound (smt2),
                                                dsc_ckpt, dsc_tsel          repair-pairs (smt2), cancel-squash
ROB row bound of a repair's cycles 1 and 2      dsc_tsel                    repair (smt2), repair-bound (smt2),
                                                                            recovery-walk, cancel-squash
Bank bound of a repair                          dsc_tsel                    repair-wrong-path (smt2), repair-bank-share
                                                                            (smt2)
Repair tags counted after the restore           dsc_tsel, dsc_free,         repair-wrong-path-tags (smt2), recovery-walk
                                                dsc_ckpt                    (smt2), corner-simultaneous-walk (smt2)
Cancel matched a cycle early, R3 placement      dsc_sched, dsc_disp         replay-random-N, cancel-squash, alu-chain
==============================================  ==========================  ==============================================
