..
   ===========================================================================
   interface.rst : ports, port types, transfer rules, registers
   ===========================================================================

####################################
Dschubba-SMT Interface Specification
####################################

=======
1 Ports
=======

dsc_top has flat ports on one clock. The smt2 build has every port below. The
lite build has no trace request, trace response or fill ports and is otherwise
identical. Struct types are those of ``dsc_pkg`` (section 2). A port that is an
array of a struct holds element 0 in its least significant bits, so lane i of
``iss`` is ``iss[196*i+195 : 196*i]``. In the timing column, t is the select
cycle of the uop concerned.

1.1 Clock and Resets
====================

The clock and reset ports are given in the following table. Both resets are
synchronous and active low.

===========  =====  ===  =========================================================
Port         Width  Dir  Meaning
===========  =====  ===  =========================================================
clk          1      in   Engine and APB clock, 400 MHz
rst_n        1      in   Engine reset
presetn      1      in   Reset of the APB registers and counters
===========  =====  ===  =========================================================

1.2 APB
=======

The APB slave ports are given in the following table. The slave has no wait
states and no byte strobes.

===========  =====  ===  =========================================================
Port         Width  Dir  Meaning
===========  =====  ===  =========================================================
psel         1      in   Slave selected
penable      1      in   Access phase
pwrite       1      in   Write when high, read when low
paddr        12     in   Byte address
pwdata       32     in   Write data
prdata       32     out  Read data, valid in the access phase
pready       1      out  High while presetn is high, low while it is low
pslverr      1      out  Address outside the register map, in the access phase
===========  =====  ===  =========================================================

1.3 Trace Request and Response
==============================

The trace request and response ports (smt2 only) are given in the following
table. A request is taken in F1 and answered in F2, one cycle later.

==============  =====  ===  ===========  =============================================
Port            Width  Dir  Timing       Meaning
==============  =====  ===  ===========  =============================================
treq_valid      1      in   F1           Request presented
treq_thread     1      in   F1           Thread of the request
treq_pc         39     in   F1           Start PC
treq_dirs       3      in   F1           Predicted directions of the next three
                                         conditional branches, bit 0 first
treq_fetch_id   8      in   F1           Fetch id of the fetch block
treq_ctx        17     in   F1           Address-space context (``ctx_t``)
treq_ready      2      out  F1           Per thread, a request of that thread is
                                         taken
tresp_valid     1      out  F2           Response to the request taken last cycle
tresp_thread    1      out  F2           Thread of the request
tresp_hit       1      out  F2           A trace hit, its line goes to the uop queue
tresp_count     5      out  F2           Number of uops in the hit trace, valid with
                                         ``tresp_hit``
tresp_branches  2      out  F2           Conditional branches consumed by the hit
tresp_indirect  1      out  F2           The hit trace ends in an indirect jump
tresp_next_pc   39     out  F2           PC after the hit trace
tresp_fetch_id  8      out  F2           Fetch id of the request
==============  =====  ===  ===========  =============================================

1.4 Fill
========

The install notice ports (smt2 only) are given in the following table. All are
valid in the cycle after the line is written.

==============  =====  ===  =============================================================
Port            Width  Dir  Meaning
==============  =====  ===  =============================================================
fill_valid      1      out  A trace was installed last cycle
fill_thread     1      out  Thread of the trace
fill_pc         39     out  Start PC
fill_ctx        17     out  Address-space context
fill_branches   2      out  Number of conditional branches
fill_dirs       3      out  Stored directions, bit 0 first
fill_count      5      out  Number of uops (1 to 16)
fill_next_pc    39     out  PC after the trace
==============  =====  ===  =============================================================

1.5 Decode
==========

The decode ports are given in the following table.

================  =====  ===  ==============  ====================================
Port              Width  Dir  Timing          Meaning
================  =====  ===  ==============  ====================================
dec_valid         4      in   taken cycle     Valid lanes, from lane 0 upwards
dec_thread        1      in   taken cycle     Thread of the group
dec_ctx           17     in   taken cycle     Address-space context of the group
dec_uop           408    in   taken cycle     Four uops (``uop_t``)
dec_fetch_id      32     in   taken cycle     Fetch id per lane
dec_block_start   4      in   taken cycle     Lane holds the first uop of a block
dec_block_end     4      in   taken cycle     Lane holds the last uop of a block
dec_ready         2      out  taken cycle     Per thread, a group of that thread
                                              is taken
dec_enable        2      out  any             Per thread, the decoder is needed
================  =====  ===  ==============  ====================================

1.6 Issue
=========

The issue ports are given in the following table. Port i is I0, I1, I2, I3,
LD0, LD1, ST, FP0 and FP1 for i from 0 to 8.

===========  =====  ===  ======  =================================================
Port         Width  Dir  Timing  Meaning
===========  =====  ===  ======  =================================================
iss_valid    9      out  t       A uop is issued on the port
iss          1764   out  t       Payload per port (``issue_t``)
===========  =====  ===  ======  =================================================

1.7 Poison
==========

The poison ports are given in the following table. For a load selected in t
they carry its bit in t+6.

==============  =====  ===  ======  ==============================================
Port            Width  Dir  Timing  Meaning
==============  =====  ===  ======  ==============================================
poison_clear    16     out  t+6     Bits of loads that hit, cleared this cycle
poison_cancel   16     out  t+6     Bits of loads that missed or conflicted,
                                    cancelled this cycle
==============  =====  ===  ======  ==============================================

1.8 Late Wakeup
===============

The late wakeup ports are given in the following table.

===========  =====  ===  ============  ===========================================
Port         Width  Dir  Timing        Meaning
===========  =====  ===  ============  ===========================================
late_valid   2      in   t+7 or later  Lane holds a wakeup
late         38     in   t+7 or later  Thread, tag and age per lane
                                       (``late_wake_t``)
===========  =====  ===  ============  ===========================================

1.9 Completion
==============

The completion ports are given in the following table. Lanes 0 to 8 serve the
issue ports in port order, lanes 9 and 10 are the late lanes and lanes 11 and 12
the LSQ lanes.

===========  =====  ===  ============  ===========================================
Port         Width  Dir  Timing        Meaning
===========  =====  ===  ============  ===========================================
comp_valid   13     in   t+3 or later  Lane holds a completion
comp         1248   in   t+3 or later  Completion per lane (``complete_t``)
===========  =====  ===  ============  ===========================================

1.10 Resolution
===============

The resolution ports are given in the following table. Lane k belongs to
thread k.

===========  =====  ===  ============  ===========================================
Port         Width  Dir  Timing        Meaning
===========  =====  ===  ============  ===========================================
res_valid    2      in   t+4 or later  Lane holds a resolution
res          162    in   t+4 or later  Resolution per thread (``resolve_t``)
===========  =====  ===  ============  ===========================================

1.11 Load Response
==================

The load response ports are given in the following table. Lane k answers the
load issued on LDk.

==============  =====  ===  ======  ==============================================
Port            Width  Dir  Timing  Meaning
==============  =====  ===  ======  ==============================================
ld_resp_valid   2      in   t+5     Lane holds an outcome
ld_resp         4      in   t+5     Outcome per lane (``load_outcome_e``)
==============  =====  ===  ======  ==============================================

1.12 LSQ
========

The LSQ ports are given in the following table.

=========================  =====  ===  ========  =================================
Port                       Width  Dir  Timing    Meaning
=========================  =====  ===  ========  =================================
lsq_alloc_valid            6      out  D         Lane i announces bundle lane
                                                 i's memory uop
lsq_alloc                  114    out  D         Thread, ROB id, age and store
                                                 flag per lane (``lsq_alloc_t``)
lsq_load_credit_return     4      in   any       Per thread, load credits
                                                 returned this cycle (0 to 2)
lsq_store_credit_return    2      in   any       Per thread, one store credit
                                                 returned this cycle
=========================  =====  ===  ========  =================================

1.13 Commit, Trap and Flush
===========================

The commit, trap and flush ports are given in the following table.

==============  =====  ===  ===============================================================
Port            Width  Dir  Meaning
==============  =====  ===  ===============================================================
commit_valid    6      out  Committed lanes, from lane 0 upwards, in program order
commit_thread   1      out  Thread of the commit group
commit          390    out  Committed uop per lane (``commit_t``)
trap_valid      1      out  A trap is taken this cycle
trap            110    out  Trap report (``trap_t``)
flush_valid     2      out  Per thread, a flush this cycle
flush_all       2      out  Per thread, every uop of the thread is squashed
flush_age       18     out  Per thread, uops of this age or younger are squashed
flush_pc        78     out  Per thread, refetch PC
==============  =====  ===  ===============================================================

============
2 Port Types
============

The scalar types at the ports are given in the following table.

============  =====  =============================================================
Type          Width  Meaning
============  =====  =============================================================
thread_t      1      Thread number
pc_t          39     Virtual PC
fetch_id_t    8      Front-end fetch-block id
age_t         9      Per-thread age, wrapping, compared by ``age_younger``
poison_t      16     One bit per load with an outcome pending
poison_id_t   4      Index of a poison bit
rob_id_t      8      ROB row (6 bits) above column (2 bits)
ckpt_id_t     4      Checkpoint of the uop's thread
cause_t       6      Exception cause (RISC-V mcause code)
============  =====  =============================================================

Age a is younger than age b of the same thread when ``(a - b) mod 512`` is
nonzero and below 256.

The packed structs used at the ports are given below, one table per type, most
significant field first.

2.1 Register References and Context
===================================

The architectural register (``areg_t``, 6 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
fp       5      FP register file
num      4:0    Register number
=======  =====  ==================================================================

The register reference (``areg_ref_t``, 7 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
valid    6      Operand present
areg     5:0    Register (``areg_t``)
=======  =====  ==================================================================

The physical tag (``ptag_t``, 9 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
fp       8      FP class
idx      7:0    Index, 0 to 255 integer or 0 to 191 FP
=======  =====  ==================================================================

The tag reference (``ptag_ref_t``, 10 bits) has the following fields. A source
without a tag (absent, or x0) reads as zero.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
valid    9      Tag present
tag      8:0    Tag (``ptag_t``)
=======  =====  ==================================================================

The address-space context (``ctx_t``, 17 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
virt     16     Address translation on
asid     15:0   ASID, zero while translation is off
=======  =====  ==================================================================

The immediate (``uimm_t``, 21 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
upper    20     Shift the value left by 12
value    19:0   Value, sign-extended
=======  =====  ==================================================================

On ``FuBr`` and ``FuJal`` the value counts halfwords and ``upper`` is zero, so
the target is the PC plus twice the value. The value of every other class is
not scaled.

The checkpoint reference (``ckpt_ref_t``, 7 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
valid    6      A checkpoint covers the uop, only on ``FuBr`` and ``FuJalr``
id       5:2    Checkpoint id
exit     1:0    Trace exit (0 to 2 branch, 3 ending indirect jump), 0 on the
                decode path
=======  =====  ==================================================================

2.2 Uop
=======

The uop (``uop_t``, 102 bits) has the following fields.

============  =======  ==========================================================
Field         Bits     Meaning
============  =======  ==========================================================
pc            101:63   PC of the instruction
rvc           62       Compressed instruction
fu            61:58    Function class (``fu_e``)
op            57:50    Operation within the class
src[2]        49:43    Third source (``areg_ref_t``)
src[1]        42:36    Second source
src[0]        35:29    First source
dst           28:22    Destination (``areg_ref_t``)
imm           21:1     Immediate (``uimm_t``)
pred_taken    0        Predicted direction of a conditional branch
============  =======  ==========================================================

2.3 Issue Payload
=================

The issue payload (``issue_t``, 196 bits) has the following fields.

===============  =======  =======================================================
Field            Bits     Meaning
===============  =======  =======================================================
thread           195      Thread
rob_id           194:187  ROB id
age              186:178  Age
uop              177:76   Uop (``uop_t``)
fetch_id         75:68    Fetch id
src_tag[2]       67:58    Third source tag (``ptag_ref_t``)
src_tag[1]       57:48    Second source tag
src_tag[0]       47:38    First source tag
dst_tag          37:28    Destination tag (``ptag_ref_t``)
ckpt             27:21    Checkpoint reference, echoed on the resolution
poison           20:5     Union of the source poisons at select
load_bit_valid   4        The uop is a load and holds a poison bit
load_bit         3:0      The load's own poison bit
===============  =======  =======================================================

On the trace path, ``uop.src`` of a source resolved from a trace-local producer
(``SrcLocal``) holds the producer's destination register, and a source x0
arrives as not valid. On the decode path a source x0 can arrive valid with
register 0, and its tag is then not valid. The cluster reads as zero every
source that is not valid.

2.4 Completion
==============

The completion (``complete_t``, 96 bits) has the following fields.

===========  =======  ===========================================================
Field        Bits     Meaning
===========  =======  ===========================================================
thread       95       Thread
rob_id       94:87    ROB id
poison       86:71    The uop's poison as it stood in the previous cycle
exception    70       The uop raised an exception
cause        69:64    Exception cause
tval         63:0     Exception value
===========  =======  ===========================================================

2.5 Resolution
==============

The resolution (``resolve_t``, 81 bits) has the following fields. The thread is
given by the lane.

============  =====  ============================================================
Field         Bits   Meaning
============  =====  ============================================================
rob_id        80:73  ROB id of the control transfer
age           72:64  Age of the control transfer
poison        63:48  Its poison as it stood in the previous cycle
ckpt          47:41  Checkpoint reference from the issue payload
mispredict    40     Prediction was wrong (direction or target)
taken         39     Resolved direction
target        38:0   PC at which the thread continues after the transfer
============  =====  ============================================================

2.6 Late Wakeup, LSQ Allocation, Commit and Trap
================================================

The late wakeup (``late_wake_t``, 19 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
thread   18     Thread
tag      17:9   Destination tag made ready
age      8:0    Age of the producing uop
=======  =====  ==================================================================

The LSQ allocation (``lsq_alloc_t``, 19 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
thread   18     Thread
rob_id   17:10  ROB id
age      9:1    Age
store    0      Store credit used (store, AMO, LR, SC), else load credit
=======  =====  ==================================================================

The commit lane (``commit_t``, 65 bits) has the following fields.

=======  =====  ==================================================================
Field    Bits   Meaning
=======  =====  ==================================================================
rob_id   64:57  ROB id
pc       56:18  PC
dst      17:11  Destination (``areg_ref_t``), valid only when a tag was allocated
tag      10:2   Tag now mapped to the destination
store    1      ``FuStore`` or ``FuAmo`` (store, AMO, LR, SC)
load     0      ``FuLoad``
=======  =====  ==================================================================

The trap report (``trap_t``, 110 bits) has the following fields.

=======  ======  =================================================================
Field    Bits    Meaning
=======  ======  =================================================================
thread   109     Thread
pc       108:70  PC of the trapping uop
cause    69:64   Exception cause from its completion
tval     63:0    Exception value from its completion
=======  ======  =================================================================

2.7 Enumerations
================

The function class (``fu_e``, 4 bits) is coded as FuAlu 0, FuMul 1, FuDiv 2,
FuBr 3, FuJal 4, FuJalr 5, FuLoad 6, FuStore 7, FuFpu 8, FuFdiv 9, FuCsr 10,
FuSys 11 and FuAmo 12. Codes 13 to 15 are not used. The load outcome
(``load_outcome_e``, 2 bits) is coded as LoadHit 0, LoadMiss 1 and
LoadConflict 2. Code 3 is not used.

================
3 Transfer Rules
================

The rules below bind the engine and the neighborhood. A port accepts no
transfer while rst_n is low, and every input other than APB is then ignored.
No ready output of the engine depends combinationally on the valid of its own
port, so the neighborhood can derive a valid from the ready of the same cycle.

3.1 Trace Request and Response
==============================

A request is taken in a cycle in which rst_n, ``treq_valid`` and
``treq_ready[treq_thread]`` are high. ``treq_ready[k]`` is high when thread k's
queue has room for more lines than thread k has hits in F2, no decode block of
thread k is outstanding and no miss of thread k is in F2. In a cycle in which a
mispredict resolution of thread k is presented on its lane and accepted
(section 3.6), ``treq_ready[k]`` is high whatever the queue room, the
outstanding block and a miss of thread k in F2 show, because that miss belongs
to the squashed path. The other thread's ready is then low. When accepted
mispredict resolutions of both threads are presented in one cycle,
``treq_ready[0]`` is high and ``treq_ready[1]`` is low.

A thread whose accepted mispredict resolution had no request of its own taken
in its cycle, such as thread 1 of a pair, keeps that priority in the next
cycle. ``treq_ready[k]`` is then high whatever the queue room and the
outstanding block show, also while thread k's flush output shows the partial
flush of that resolution, and the other thread's ready is low. A mispredict
resolution accepted in that cycle takes the port first, and of two threads
with the kept priority thread 0 has it.

Apart from the cycle of the kept priority, ``treq_ready[k]`` is low, whatever
else holds, in the following cycles:

* a cycle in which thread k's flush output shows a flush, full or partial,
* an invalidate cycle,
* a fill bubble, the one cycle in which a waiting fill closes the request port
  (Dschubba-SMT Engine Specification, section 4.3), except for the request of
  a thread whose mispredict resolution is accepted in that cycle,
* every cycle in which the trace path is disabled.

A full flush of thread k, an invalidate, a fill bubble and a disabled trace
path also close the port in the cycle of the kept priority.

A request that is not taken has no effect, and the front end holds it until it
is taken unless a flush or a resolution of its thread redirects the front end.

Every request taken in cycle c is answered in cycle c+1 with ``tresp_valid``. A
hit puts the line into the thread's queue in the same cycle. On a miss the other
response fields are zero and the block becomes outstanding. ``treq_ready`` of
the thread is low in the cycle in which the miss response is shown and stays low
until the decode lane carrying the block's ``dec_block_end`` is taken. It can
rise in the next cycle. A flush of the thread, full or partial, ends the
outstanding block, except that a miss shown in the cycle of a partial flush,
which answers the request taken in the resolution cycle, stays outstanding.

3.2 Fill
========

``fill_valid`` is high for one cycle per installed trace, in the cycle after
its line is written, and a lookup taken in that cycle can hit the trace. A
fill dropped by an invalidate or by a disabled trace path gives no notice, and
its line is not written. A notice that falls in an invalidate cycle is still
shown, because its line was written, and the trace is invalid from the next
cycle. The front end needs no response.

3.3 Decode
==========

A group is taken in a cycle in which rst_n, ``dec_valid[0]`` and
``dec_ready[dec_thread]`` are high. The neighborhood must present the
following:

* valid lanes contiguous from lane 0, all of one thread and one context,
* at most one control transfer, and only in the last valid lane,
* ``dec_block_start`` on the first uop of each block and ``dec_block_end`` on
  its last, with blocks formed by the trace boundary rule (Dschubba-SMT Engine
  Specification, section 3.2), which leaves out the fill unit's segment limit,
* while the trace path is enabled (``RegCtrl`` bit 0 high), a block of a thread
  only after that thread's miss response for it,
* each serializing uop as a block of its own.

With the trace path disabled, or in a front end that makes no trace request,
groups can be sent at any time.

``dec_ready[k]`` is high when thread k's uop queue has a free entry beyond the
line that arrives from F2 in that cycle. It is low in a cycle in which thread k
shows a flush or a mispredict resolution of thread k is presented.

``dec_enable[k]`` is a power hint. It rises in the cycle after a miss response
of thread k. Its count holds the thread's hit responses since its last miss
response, saturates at 255, is cleared while the trace path is disabled and is
kept across flushes. ``RegDecodeHyst`` is compared with the count at each hit
response, and the enable falls in the cycle after the first hit response that
brings the count to that value or above. A value of zero stops the enable from
falling, and an enable that is already low then rises at the next miss
response. rst_n sets the enable to 1, and it is always high in the lite build.
A group is taken whenever its ready is high, whatever the enable shows.

3.4 Issue, Poison and Execution
===============================

A uop is presented on its issue port in its select cycle t, and the execution
cluster must take every uop issued, with no back-pressure. The uops of each
port are given in the following table.

=====  ==========================================================================
Port   Uops
=====  ==========================================================================
I0     ALU, multiply
I1     ALU, divide
I2     ALU
I3     ALU, branches, jumps, CSR and system uops (latency 1)
LD0    Loads
LD1    Loads
ST     Stores, AMO, LR, SC
FP0    FP arithmetic, conversion, moves
FP1    FP arithmetic, conversion, moves, FP divide and square root
=====  ==========================================================================

The cluster must do the following with the poison port:

* remove the bits of ``poison_clear`` from the poison of its in-flight uops in
  the cycle they are presented,
* drop every in-flight uop whose poison meets ``poison_cancel`` in the cycle it
  is presented, and give it no completion, resolution, load outcome or late
  wakeup from the next cycle on.

A load's own bit (``load_bit``) is not part of its poison, so a load is never
dropped by its own cancel. The engine presents each bit in at most one mask,
once per allocation, in cycle t+6 of the load that holds it.

3.5 Completion
==============

The cluster must report every issued uop that is neither dropped nor squashed
exactly once on the completion port, no earlier than t+3. A fixed-latency uop
of port p completes on lane p in the cycle given in the following table, which
the engine keeps free of other reports on that lane.

=====================================================  ==========
Uops                                                   Completion
=====================================================  ==========
ALU, branch, jump, CSR, system, multiply, store        t+3
FP arithmetic                                          t+4
Load that hits                                         t+6
=====================================================  ==========

A divide or an FP divide or square root completes on a late lane (9 or 10). A
load that missed, and an AMO, LR or SC, completes on an LSQ lane (11 or 12). A
load that conflicted completes after its reissue. The late and LSQ lanes have
no back-pressure, and the cluster queues its own reports.

Two lanes must never carry the same ROB id in one cycle, and a uop must never
complete twice. A completion whose poison meets ``poison_cancel`` in the same
cycle is dropped, and the uop is reissued.

3.6 Resolution
==============

The cluster must present exactly one resolution for every conditional branch and
indirect jump that is neither dropped nor squashed, on its thread's lane, no
earlier than t+4. A direct jump has no resolution. ``ckpt`` must echo the issue
payload. ``target`` is the PC at which the thread continues after the transfer,
whichever the direction. A resolution is accepted when its poison does not meet
``poison_cancel`` and no flush of its thread in the same cycle squashes its uop.
The engine registers an accepted resolution at its boundary. The front end
redirects the thread in the resolution's own cycle and may present the
correct-path trace request in that cycle. In the next cycle the branch is
marked resolved, and an accepted mispredict shows its partial flush (section
3.9) and starts a repair, or a walk when ``ckpt.valid`` is low or names a
checkpoint that is no longer held (Dschubba-SMT Engine Specification, sections
6.4 and 6.5). A full flush of the thread in that cycle squashes the resolution.

3.7 Load Response and Late Wakeup
=================================

For every load issued on LDk in cycle t that is not dropped or squashed by cycle
t+5, the LSQ must present ``ld_resp_valid[k]`` with its outcome in exactly cycle
t+5. A load dropped or squashed before then gets no outcome and no completion.
The LSQ must answer a reissued load with a hit or a miss after a bounded number
of conflicts, because the reissue bound of the Dschubba-SMT Engine
Specification, section 7.7, relies on it.

A late wakeup names a destination tag that becomes ready. A dependent can be
selected from the next cycle. It must come no earlier than t+7 after its uop's
select. The cluster gives one late wakeup for each divide, FP divide or square
root, missed load, AMO, LR and SC that writes a register, and none for a
conflicted load before its reissue. A uop's late wakeup and its completion
(section 3.5) may come in either order. Two lanes must never name the same tag
in one cycle.

3.8 LSQ Allocation and Credits
==============================

Each dispatched load, store, AMO, LR or SC is announced in its dispatch cycle on
the ``lsq_alloc`` lane of the same number as its bundle lane, so the lanes in
use need not be contiguous. Lanes of other uops are idle. Each announced uop
takes one credit of its thread (store credit when ``store`` is set, else load
credit). Each thread starts with 24 load and 16 store credits. The LSQ returns a
credit for every entry it frees, whether its uop committed or was squashed, with
at most two load credits and one store credit per thread a cycle. A credit
returned in cycle c can be used from cycle c+1. The LSQ must never return more
credits than the thread has out. After rst_n the engine holds full credits and
the LSQ returns none for entries allocated before the reset.

3.9 Commit, Trap and Flush
==========================

A commit group holds one to six uops of ``commit_thread`` in program order from
lane 0. The LSQ releases committed stores on it. A commit group ends before an
uncompleted or excepting uop, after a serializing uop and after a mispredicted
branch, which commits without a flush. A conditional branch or an indirect jump
counts as completed only when its resolution has also arrived, and commits no
earlier than three cycles after its resolution. Likewise a uop that completes
on a late or LSQ lane and writes a register counts as completed only when its
late wakeup has also arrived, and commits no earlier than three cycles after
the wakeup. At most one trap is reported per cycle, in the cycle in which the
thread is flushed (``flush_all`` high). Older uops of that thread commit in
earlier cycles or in the trap cycle.

Flushes are signalled as the following table shows, with b the mispredicted
branch's age. After a flush in cycle f the neighborhood must send no
completion, resolution, load outcome, late wakeup or LSQ report for a squashed
uop from cycle f+1, and a report for one in cycle f is ignored. A squashed uop
is issued only before cycle f, as in the resolution cycle of a repair or walk,
and the execution cluster must drop it on the flush port like any other
squashed uop in flight.

============================  =========  =====  ===========  ==================
Cause                         Cycle      All    Age          Refetch PC
============================  =========  =====  ===========  ==================
Mispredict, repair or walk    res. + 1   0      b+1 mod 512  Resolution target
Trap                          trap       1      zero         zero
Serializing commit            commit     1      zero         Next sequential PC
rst_n low                     every      1      zero         zero
============================  =========  =====  ===========  ==================

A full flush and a partial flush of one thread never show together. When a
trap or a serializing commit falls in cycle 1 of a repair or walk, the full
flush is shown. In every flush of cycle f the thread's request and decode
readies are low in cycle f. A full flush discards the requests and groups of
the thread taken before cycle f, and a repair or walk those taken before its
resolution cycle.

3.10 APB
========

A transfer has a setup phase (``psel`` high, ``penable`` low) and an access
phase (``psel`` and ``penable`` high). While presetn is high ``pready`` is high
and every transfer completes in its access phase. A write takes effect at the
end of the access phase and is seen by reads and by the engine from the next
cycle. Read data is valid in the access phase and shows the register in that
cycle. ``pslverr`` is high in the access phase of a transfer to an address
outside the register map (section 4.1), including an address with
``paddr[1:0]`` nonzero. Such a write has no effect and such a read returns zero.
While presetn is low ``pready``, ``prdata`` and ``pslverr`` are low and a
transfer in its access phase waits.

===========
4 Registers
===========

4.1 Register Map
================

The registers are given in the following table. Every register is 32 bits.
Bits not listed read as zero and ignore writes. A write to a read-only register
or counter word has no effect and no error.

========  ===============  ======  ===========  ===================================
Offset    Name             Access  Reset        Meaning
========  ===============  ======  ===========  ===================================
0x000     RegId            RO      0x44534331   Identification ("DSC1")
0x004     RegConfig        RO      build        Build configuration
0x010     RegCtrl          RW      0x00000007   Enables and policy
0x014     RegCountCtrl     RW      0x00000000   Counter clear and freeze
0x020     RegRobCap0       RW      28           ROB cap of thread 0 in rows
0x024     RegRobCap1       RW      28           ROB cap of thread 1 in rows
0x028     RegSchedCap0     RW      48           Scheduler cap of thread 0 in entries
0x02C     RegSchedCap1     RW      48           Scheduler cap of thread 1 in entries
0x030     RegReplayThr     RW      16           Replay throttle threshold
0x034     RegReplayWin     RW      1024         Replay throttle window in cycles
0x038     RegDecodeHyst    RW      4            Hits before the decode enable falls
0x100     Counters 0       RO      0            Thread 0 counters, 0x100 to 0x17F
0x200     Counters 1       RO      0            Thread 1 counters, 0x200 to 0x27F
========  ===============  ======  ===========  ===================================

Every other offset is outside the map.

4.2 Register Fields
===================

The fields of the control and configuration registers are given in the
following table.

==============  =====  ============  ======  =====  ===================================
Register        Bits   Field         Access  Reset  Meaning
==============  =====  ============  ======  =====  ===================================
RegConfig       0      TRACE         RO      build  1 in smt2, 0 in lite
RegCtrl         0      TRACE_EN      RW      1      Trace path enabled (reads 0 in lite,
                                                    writes ignored)
RegCtrl         1      THREAD0_EN    RW      1      Thread 0 selected for rename
RegCtrl         2      THREAD1_EN    RW      1      Thread 1 selected for rename
RegCtrl         4      POLICY_RR     RW      0      Round robin, else occupancy count
RegCountCtrl    0      CLEAR         W1      0      Writing 1 clears every counter,
                                                    reads 0
RegCountCtrl    1      FREEZE        RW      0      Counting stopped
RegRobCap0/1    5:0    CAP           RW      28     Rows a thread may hold, taken as 3
                                                    when below 3 and as 53 when
                                                    above 53
RegSchedCap0/1  6:0    CAP           RW      48     Scheduler entries a thread may hold,
                                                    taken as 6 when below 6
RegReplayThr    15:0   THRESHOLD     RW      16     Cancelling outcomes per window
                                                    above which the thread is demoted
RegReplayWin    15:0   WINDOW        RW      1024   Window length, 0 disables demotion
RegDecodeHyst   7:0    HITS          RW      4      Hits since the last miss at which
                                                    the decode enable falls, 0 stops
                                                    it from falling (section 3.3)
==============  =====  ============  ======  =====  ===================================

A disabled thread is not selected for rename. Its uops already past thread
select complete and commit. A cap takes effect from the cycle after its write,
and a cap below the thread's occupancy flushes nothing. A cap reads back as
written. Thread select takes only whole bundles, and a bundle of six uops
beside a tail row with one free slot needs two more rows. A ROB cap below 3
rows therefore has the effect of 3, and a scheduler cap below 6 entries that
of 6, so that a drained thread is always selected again. A ROB cap above 53
rows has the effect of 53, the pool of 56 rows less that floor of 3, so that a
thread at its cap always leaves the other thread the rows of its floor. A
thread cannot hold more than 18 entries of a bank, so a scheduler cap above 72
has the effect of 72, and the other thread keeps its 6 entries of every bank at
any scheduler cap.

4.3 Event Counters
==================

Each thread has 16 counters of 64 bits. Counter k of thread t has its low word
at ``0x100 + 0x100*t + 8*k`` and its high word at the low word's offset plus 4.
Counters 14 and 15 count events of the whole engine in thread 0's block, and
thread 1's copies read zero.
A counter wraps at 2^64. Reading a low word returns bits 31:0 and latches bits
63:32 of the same value in one latch shared by all counters. Reading any high
word returns that latch, so software reads a low word and then the high word of
the same counter. The latch resets to zero on presetn.

Counters count while rst_n is high and ``FREEZE`` is low, and hold while rst_n
is low. An event is counted one cycle after it is presented, so a read returns
it from the second cycle after the event. It is counted under the ``FREEZE``
value of the cycle after it, so the events of the cycle of a write's access
phase follow the written value. The counters take their reset values at every
clock edge with presetn low, and an event presented in the last cycle with
presetn low is counted. An event presented in the last cycle
before rst_n falls is still counted. A trace request is counted at its lookup,
one cycle after it is taken, so a request taken in that last cycle is squashed
by the reset and is not counted. ``CntComparators`` and
``CntBankGated`` lag one cycle more, because the scheduler reports them one
cycle late. ``CLEAR`` sets every counter of both threads to zero and wins over
a count in the same cycle. The counters are given in the following table.

==  ====================  =======  =======  ============================================
k   Name                  Thr. 0   Thr. 1   Counts, per cycle for its thread
==  ====================  =======  =======  ============================================
0   CntCycles             0x100    0x200    1 while the thread is enabled
1   CntRenamed            0x108    0x208    Uops entering R1
2   CntTraceRenamed       0x110    0x210    Trace-path uops entering R1
3   CntLookups            0x118    0x218    Trace requests taken
4   CntHits               0x120    0x220    Trace hits
5   CntMapReads           0x128    0x228    Enabled map read ports of trace-path
                                            bundles accepted in R1
6   CntComparators        0x130    0x230    Enabled wakeup operand comparators of the
                                            thread's entries, of 288 in all
7   CntReplays            0x138    0x238    Load outcomes that cancel (miss, conflict)
8   CntRepairs            0x140    0x240    One-cycle repairs started
9   CntRepairCycles       0x148    0x248    1 per cycle from a repair's resolution up
                                            to the cycle before its first bundle enters
                                            R1, or until a newer repair of the thread.
                                            The resolution cycle and repair cycle 1
                                            are added together two cycles after the
                                            resolution, so the resolution cycle lags
                                            one cycle more
10  CntWalks              0x150    0x250    Walks, each counted in its cycle 1
11  CntWalkCycles         0x158    0x258    1 per cycle from a walk's cycle 1 to its
                                            last walk cycle, waiting for the walk
                                            port included
12  CntDecodeActive       0x160    0x260    1 while the thread's decode enable is high
13  CntCommits            0x168    0x268    Uops committed
14  CntBankGated          0x170    0x270    Scheduler banks with their clock enable low,
                                            0 to 4, engine-wide
15  CntTcEnables          0x178    0x278    Trace-cache ways with their line macros
                                            enabled, 0 to 4, engine-wide (always 0 in
                                            lite)
==  ====================  =======  =======  ============================================

A repair whose first correct-path bundle enters R1 in cycle 2 adds 2 to
``CntRepairCycles``. The harness derives the measured targets from these
counters: rename rate from ``CntRenamed`` and ``CntCycles``, map reads per
trace uop from ``CntMapReads`` and ``CntTraceRenamed``, the comparator fraction
from ``CntComparators`` over 288 per cycle, and the mean repair latency from
``CntRepairCycles`` and ``CntRepairs``.

===============
5 Meeting Rules
===============

Where two requests meet on one address or resource in one cycle, the outcome is
given in the following table. A pair marked illegal must never be presented by
the neighborhood, and a checker at the port asserts it.

=============================================  ========================================================
Meeting                                        Outcome
=============================================  ========================================================
Lookup and fill write                          The lookup proceeds and the write waits. After 4 waiting
                                               cycles the request port closes for one cycle and the
                                               line is written.
Invalidate and claimed fill                    The fill and every pending trace are dropped, and no
                                               install notice is given.
Invalidate and lookup in F2                    The lookup completes and delivers its line.
Invalidate and trace request                   Not taken, because every request ready is low.
Invalidate and install notice                  The notice is shown, and the trace is invalid from the
                                               next cycle.
Install of a trace already resident            With the same uop count the install is dropped without a
                                               notice and the resident trace stays visible. With
                                               another count it replaces the way that holds the trace.
Install and disabled trace path                The install is dropped without a write or a notice, and
                                               a way it has claimed is freed.
Trace request and flush of its thread          Not taken, because the request ready of that thread is
                                               low.
Trace request and mispredict of its thread     Taken as the first correct-path fetch, whatever the
                                               queue, an outstanding block or a miss of the thread in
                                               F2 shows. The other thread's request is not taken.
Decode group and flush of its thread           Not taken, because the decode ready of that thread is
                                               low. The front end drops the group.
Decode group and mispredict of its thread      Not taken, because the decode ready of that thread is
                                               low.
Capture and flush or mispredict of its thread  The capture group is dropped whole.
Retirement and flush of a captured uop         The flush wins.
Resolutions of both threads                    Both are repaired in cycle 1, independently. Thread 0's
                                               request is taken in cycle 0 and its bundle enters R1 in
                                               cycle 2. Thread 1's bundle enters R1 in cycle 3, which
                                               misses the repair target for thread 1.
Resolution in cycle 1 of a repair or walk      A mispredict of an older branch, an earlier exit of the
                                               same checkpoint included, starts a new recovery whose
                                               cycle 1 is cycle 2. A resolution of a later exit or a
                                               younger checkpoint is ignored.
Resolution during a walk of the same thread    An older branch cancels the waiting or running walk, and
                                               recovery restarts from that branch by a repair or a new
                                               walk. A squashed uop is ignored.
Full flush during a walk                       The waiting or running walk is cancelled.
Walks of both threads                          One walk runs at a time. The waiting walk starts in the
                                               cycle after the running walk's last cycle, and the
                                               threads take turns when both wait.
Resolution of one thread, walk of the other    Repaired as usual, and the walk goes on. A walk of the
                                               resolving thread waits for the walk port.
Resolution and flush of the same thread        Ignored when the flush has ``flush_all`` set or an age
                                               at or older than the branch's. Otherwise accepted, and
                                               its recovery follows from the next cycle.
Partial flush and full flush of one thread     The full flush is shown and wins over the partial flush.
Commit and repair of one thread                Commit goes on in cycles 0 and 1. The group ends after
                                               the mispredicted branch, which commits without a flush.
Commit and walk of one thread                  Commit of the thread pauses from cycle 1 through the
                                               last walk cycle.
Resolution and trap of one thread              The trap wins, because the branch is the trapping uop or
                                               younger.
Trap and serializing flush                     Cannot meet. Commit serves one thread a cycle, a commit
                                               group ends at a serializing uop, and a serializing uop
                                               with an exception traps instead.
Commit and trap of one thread                  Both happen. Older uops commit and the trapping uop does
                                               not.
Cancel and squash of one uop                   The squash wins. The entry is freed without reissue and
                                               a load's bit is freed.
Cancel and completion of one uop               The completion is dropped and the uop reissues.
Cancel and resolution of one uop               The resolution is dropped.
Cancel and load outcome of one load            Cannot meet, because a producer's cancel always acts
                                               before the outcome cycle.
Cancel and late wakeup of one tag              Cannot meet, by the 7-cycle minimum. Asserted at the
                                               port.
Clear and cancel of one bit                    Cannot meet, because a bit resolves once per allocation.
Clear and completion of one uop                The completion is taken with the bit removed.
Completion and squash of one uop               The completion is ignored in the flush cycle, and an
                                               exception recorded for the uop is dropped.
Report for a squashed uop                      An outcome, completion, resolution or wakeup is ignored
                                               in the flush cycle. None may come from the next cycle.
Two completion lanes for one ROB id            Illegal.
Two late lanes for one tag                     Illegal.
Broadcast and cancel of its poison             The bus is not driven.
Broadcast and cancel of a tag's ready poison   The tag is ready with the broadcast's poison.
Busy marking and broadcast of one tag          The tag is marked busy.
Dispatch write and broadcast of a source       The entry is written ready with the broadcast's poison.
Dispatch and cancel of a source's poison       The entry is written not ready.
Dispatch and clear of a source's poison        The entry is written with the bit removed.
Dispatch and late wakeup of a source           The entry is written ready.
Release and allocation on one free list        Both happen, and a released tag is allocatable from the
                                               next cycle.
Checkpoint free and checkpoint capture         The freed checkpoint can be taken from the next cycle.
LSQ allocation and credit return               Both happen, and a returned credit is usable from the
                                               next cycle.
Credit return and rst_n                        Ignored while rst_n is low. The LSQ returns none for
                                               earlier entries after the reset.
Cap write below occupancy                      No flush. The thread is not selected until its next
                                               bundle fits under the cap.
Cap write and thread select                    The select uses the old cap, and the new cap applies
                                               from the next cycle.
APB write and increment of one counter         The write has no effect and the increment happens.
Counter clear and increment                    The clear wins. The counter reads zero afterwards, and
                                               the event presented in the cycle before the clear is
                                               not counted.
Read of a low word while it increments         The read returns the value before the increment, and the
                                               latch takes the high word of that value.
presetn and an APB access in one cycle         The access waits (pready low) and completes in the first
                                               cycle after presetn, against the reset values.
rst_n asserted                                 No port accepts a transfer and both threads show a full
                                               flush. The neighborhood sends nothing for earlier work
                                               and restarts its credits. Registers and counters keep
                                               their values.
presetn asserted                               APB idle. Registers and counters return to their reset
                                               values, and the engine uses them from the next cycle.
rst_n and presetn together                     Both resets act as above.
=============================================  ========================================================
