..
   ===========================================================================
   design_review.rst : faults found in the architecture and their fixes
   ===========================================================================

##########################
Dschubba-SMT Design Review
##########################

The architecture was checked before design by working concrete cases through
it: requests that meet on the same state, full queues, and errors and resets in
mid-operation. Each fault that could be shown with a failing case is listed in
the following table with its severity, the fix that the design now carries or
the reason for none, and the test or run that covers it. Rows 1 to 12 come from
the check of the first architecture, rows 13 to 17 from the check of its
amended form, rows 18 to 22 from the check of the registered resolution
and the shorter select loop, row 23 from the repair bound checked at the
ports, row 24 from a reading of the repair and walk RTL, and rows 25 to 28
from faults found at the ports and in synthesis. Cycle numbers
are counted from the select of the load or uop concerned (t), or from the
resolution (cycle 0).

====  ============================================  ========  ============================================  ============================================
No.   Failing case                                  Severity  Fix or reason for none                        Covered by
====  ============================================  ========  ============================================  ============================================
1     A consumer dispatched after its load's        High      The ready table keeps the poison of the       Both replay protocol models (Dschubba-SMT
      speculative broadcast reads a plain ready               setting broadcast beside each ready bit, and  Engine Specification, section 13) fail
      bit, carries no poison and escapes the                  dispatch copies it, also when dispatch meets  without the fix. Top-level replay-shadow
      load's cancel. The missed load's own tag                the broadcast. A cancel marks busy every tag  suite, which counts memory uops dispatched
      also stays ready.                                       whose ready poison holds the bit, the load's  in a missed load's shadow at the LSQ
                                                              own destination included.                     allocation port. Unit tests dsc_disp stale
                                                                                                            ready bit and sched_tb dispatch_bcast.
2     A multiply selected at t+5 in a load's        High      A cancel also kills every broadcast reserved  The replay pipeline model fails without the
      shadow has its broadcast reserved for t+7,              by a cancelled uop, including one due in the  fix. Top-level replay-shadow suite, which
      after the cancel in t+6, and wakes its                  cancel cycle.                                 counts multiply and FPU results reserved
      consumers although it was dropped.                                                                    past the cancel and killed by it. Unit tests
                                                                                                            dsc_sched multiply killed at t+6 and
                                                                                                            sched_tb cancel_reserved.
3     A branch in a load's shadow resolves on       High      A resolution carries the branch's poison and  Both replay protocol models fail without the
      stale data. The engine repairs to a wrong               is dropped when it meets a cancel, and it     fix. Top-level replay-branch suite (smt2),
      path, or frees a checkpoint that a later                comes no earlier than four cycles after       which counts replayed trace branches that
      true mispredict needs.                                  select.                                       mispredict, with the Spike comparison.
4     A load selected in another load's shadow is   High      The bit of a load that is cancelled or        Both replay protocol models fail without the
      dropped by the cancel and never gets an                 squashed is freed in that cycle, and the LSQ  fix. Top-level replay-chase suite, pointer
      outcome, so its poison bit is never freed.              gives such a load no outcome and no           chasing with misses over more than 100,000
      Pointer chasing leaks bits until no load can            completion.                                   cycles, and the harness check that no load
      issue.                                                                                                is given a bit still held. Unit tests
                                                                                                            dsc_sched and sched_tb pointer chasing.
5     A checkpoint is freed twice, by a correct     High      A checkpoint covers its conditional branches  Checkpoint unit test (dv/unit/dsc_ckpt):
      resolution of the trace's indirect jump and             and a trace-ending indirect jump, a repair    exits resolving out of order, repairs, walks
      again when its last uop commits. After a                at exit k drops the later exits, and the      and restarted recoveries of both threads
      repair at an interior exit another                      checkpoint is freed exactly once. A walk      against a reference model, with an assertion
      checkpoint is never freed.                              frees at its end the checkpoints that no      that all 16 checkpoints of a thread are free
                                                              older unresolved branch names. Commit never   when it drains. Planned: formal proof of no
                                                              frees one.                                    double free.
6     rst_n alone in mid-traffic resets the         High      While rst_n is low the flush outputs end all  Top-level reset-rst and reset-preset suites
      engine's credits to full while the LSQ still            work of both threads. The neighborhood sends  (rst_n alone and presetn alone in
      returns old credits, and outstanding misses             nothing for earlier work and restarts its     mid-traffic, an access in the first cycle after
      complete later with ROB ids and tags that               credits.                                      each); dsc_pm and dsc_rob unit tests.
      now name new uops.
7     With no ready on the trace-request port, a    High      A ready per thread, high only while the       dsc_tc unit test of a thread held at its
      thread held at its ROB cap fills its queue,             queue can take a full line beyond the lines   cap; top-level caps suite.
      and a hit then brings 16 uops that have no              in F1 and F2.
      room after a hit response.
8     Block B misses and is decoded some cycles     High      A thread's trace request is not taken while   dsc_tc unit test of a hit while a decode
      later. Block C hits meanwhile and is queued             one of its decode blocks is outstanding.      block is outstanding; top-level slow-decode
      ahead of B, so C is renamed before B.                   Decode lanes mark block start and end.        suite.
9     Bundles confined to one line rename lines of  High      Bundles span at most one line boundary, with  dsc_rat and dsc_tsel unit tests of bundles
      9 or 13 uops at 4.5 or 4.33 uops a cycle,               two trace records per thread by line parity,  across a line boundary; top-level rate-loopN
      under the 5.0 target.                                   the second line's live-ins compared with the  suites.
                                                              first line's live-outs, and up to two
                                                              checkpoints per thread a cycle.
10    On I0 a multiply selected in cycle 10 and an  High      Each port reserves its result cycles at       dsc_sched unit test mixing latencies on one
      ALU uop selected in cycle 12 both produce a             select and masks candidates that would        port, with the assertion of one broadcast
      result in cycle 12 on one bus and one lane.             collide. Divides and FP divides use the       per bus; sched_tb mixed_latency.
      The lost tag leaves a dependent waiting                 late-wakeup port and the late lanes.
      forever.
11    The repairing thread's correct-path request   High      The repairing thread has priority on the      Checkpoint unit test (dv/unit/dsc_ckpt):
      loses the lookup port to the other thread,              lookup port in cycle 0 and in R1 in cycle 2.  repairs and walks of both threads, including
      so its bundle reaches R1 in cycle 3. When               When both threads resolve in one cycle, both  walks that wait for the walk port. ROB unit
      both threads resolve in one cycle, one of               are repaired in cycle 1 and thread 0 goes     test (dv/unit/dsc_rob): partial flush at
      them is always served in cycle 3.                       first, because R1 takes one thread a cycle.   resolution, an older resolution in the flush
                                                              Thread 1's bundle enters R1 in cycle 3, a     cycle, and walks with the other thread
                                                              limit of the specification, and the harness   running. Top-level repair suite: repair
                                                              reports these events apart.                   latency per event, apart for single repairs,
                                                                                                            walks and resolutions of both threads, and
                                                                                                            the other thread's rate during repairs.
                                                                                                            Top-level
                                                                                                            corner-simultaneous-walk suite: resolutions
                                                                                                            of both threads in one cycle, one thread
                                                                                                            mid-walk.
12    With ROB rows of 8 freed only at their last   Medium    56 rows of 4, so head and tail rows strand    ROB unit test (dv/unit/dsc_rob): full ROB
      commit, two threads with head rows of 7                 at most 12 entries, plus up to 3 in the cut   with partial rows, and random traffic with
      committed uops behind a miss and tail rows              row of each partial flush until the head      walks, caps and cut rows.
      of 1 strand 28 of 224 entries.                          passes them. The caps count whole rows.
13    A trace built in one address space hits a     High      Requests, decode groups, captured uops and    dsc_tc unit test of the tag compare with the
      lookup from another address space at the                trace tags carry the address-space context,   context, and the dsc_tfill drop on a context
      same virtual PC, and the engine renames the             and a hit needs the whole context to match.   change. Top-level corner-asid suite: two
      other program's code.                                   sfence.vma invalidates the trace cache as     contexts at the same PCs with sfence.vma
                                                              fence.i does.                                 between them.
14    A thread without free registers holds its     High      A bundle is selected only when free tags,     dsc_tsel unit test of the reservation with
      bundle in the shared rename pipeline, and               ROB rows, bank entries and LSQ credits cover  tight resources; top-level caps suite.
      the other thread cannot rename behind it.               all of it, counting the bundles in R1 to D,
                                                              and each bank keeps 6 entries per thread.
                                                              Dispatch never stalls.
15    The LSQ's late wakeup for a missed load       High      A late wakeup comes no earlier than seven     Both replay protocol models fail with late
      arrives in the cycle of that load's cancel.             cycles after its uop's select, and this is    wakeups from select+3. Planned: scheduler
      The cancel marks the tag busy again, the                asserted at the port.                         unit test with late wakeups exactly seven
      wakeup is lost and the dependents wait                                                                cycles after select, and the port assertion.
      forever.
16    A branch in a load's shadow resolves          High      A resolution comes no earlier than four       Both replay protocol models fail with
      mispredicted in the cycle of the cancel. The            cycles after select, so the cancel always     resolutions from select+3. The port
      engine drops the resolution, but the front              comes first and the cluster never presents    assertion, and the top-level replay-branch
      end has already redirected, so the two                  one for a cancelled uop. The drop stays as a  suite (smt2) with resolutions at the minimum
      follow different paths.                                 defence and the minimum is asserted.          latency, which stops on the repair fault
                                                                                                            listed in the known issues.
17    A block cut by a mispredict on its first,     Medium    A block cut by a mispredicted branch is       dsc_tfill unit test of a block cut by a
      cold run is installed as a short trace.                 dropped. Only blocks whose uops all retired   mispredict.
      Trace-path uops are never captured, so the              are installed.
      full trace never replaces it and the rename
      rate stays low.
18    A load's cancel is matched a cycle early, in  High      In t+5 the cancel of t+6 is also matched      dsc_sched unit test, case cancel_next: a
      t+5, against the entries alone. A consumer              against the poison that dispatch writes for   missed load's chain broadcasts in t+5 as one
      written in t+5 ready with the load's poison,            each source, from the ready table or a port   consumer waits for it, one is written from
      or an operand woken in t+5 by a broadcast               bus of that cycle, and against the poison of  the table and one meets the bus, each
      that carries it, is selected in t+6 and                 each port bus that wakes an operand. Every    counted. Top-level assertion that no uop
      issues with a value that the dropped                    matched operand is written not ready.         issues with a poison bit cancelled in its
      producer never wrote.                                                                                 cycle, in every suite. Top-level
                                                                                                            cancel-squash suite, which counts memory
                                                                                                            consumers announced in t+5 and ALU
                                                                                                            broadcasts in t+5 carrying the cancelled
                                                                                                            bit, and the replay suites, against Spike.
19    With the queue drop moved to cycle 1, the     High      The filtered lane of cycle 0 gives the        Top-level repair suite (smt2), every sampled
      correct-path request of cycle 0 meets a full            resolving thread its request ready and        single trace-exit repair with a held
      queue and is refused, or its line queues                lookup priority, drops its uop queue and its  checkpoint at 2 cycles. Top-level
      behind the wrong path and enters R1 in cycle            lookups in F1 and F2, and drops its bundles   repair-bound assertion in every smt2 suite,
      3. A squash in cycle 1 could also drop the              in R1 to D from the select counts. The line   and the repair and repair-bound suites,
      line after its hit was reported. The first              answering the cycle-0 request passes from F2  which count the checked repairs; the
      uop of that line could also find no bank                to the bundle register in cycle 1 and enters  repair-bound suite fails on a miss. Unit
      room in cycle 1, because the other thread's             R1 in cycle 2. Thread select counts the       tests dsc_tc redirect priority and dsc_tsel
      ALU uops in R1 to D were counted against                other thread's uops in flight against its     repairs past dead bundles, picks that need
      each integer bank in full.                              unused bank share first, keeps the thread's   the bank share rules and picks past an
                                                              own unused share as its room, and holds a     overdrawn integer bank, each counted.
                                                              bundle on an integer bank only for a uop
                                                              fixed to that bank.
20    R3 steers a bundle by registered occupancy    High      R3 places each lane among the entries that    dsc_sched unit test, case near_full: bundles
      while the bundle in D writes the same free              are neither valid nor given to the bundle in  of both threads fill bank 3 back to back,
      entries, so the second bundle overwrites the            D, and counts the bundle in D in the bank     one of them held in D, with both events
      first and its thread hangs.                             occupancy. Its entries stay given until D     counted. The bank assertion that every write
                                                              writes them or drops the bundle. The rooms    in D finds its entry. dsc_disp unit test,
                                                              of banks 0 and 1 are registered a cycle       which steers random bundles of both threads
                                                              ahead, and thread select counts every uop     by the registered rooms and fails when no
                                                              fixed to one of them against that bank, CSR   ALU split was set by a bank's room. The
                                                              and FuSys uops included, so the bundle fits   dispatch assertion that every bundle in R3
                                                              the rooms.                                    fits the rooms, in every suite, among them
                                                                                                            the lite replay-shadow suite, which failed
                                                                                                            it while a fence was counted as an ALU uop.
21    The squash list of cycle 1 left out the       Medium    Both are squashed or killed in cycle 1 by     Top-level assertion that no LSQ notice of a
      bundle in D with its LSQ allocation notices,            the partial flush, which the ROB shows in     thread appears in its flush cycle, in every
      and the kill of reserved broadcasts did not             cycle 1 from the registered resolution. A     suite. Top-level cancel-squash suite, which
      name one reserved by the grant of cycle 1.              wrong-path uop issued in cycle 0 is           counts mispredicts beside a D-stage bundle
                                                              dropped by the execution cluster on the       with LSQ notices, and lsq-customer,
                                                              flush port.                                   replay-branch (smt2) and recovery-random-4,
                                                                                                            against Spike.
22    Both threads resolving in one cycle put the   Medium    Thread 1 keeps its request priority in        Top-level repair-pairs suite (smt2), which
      second thread's bundle in R1 after cycle 2,             cycle 1, through its own partial flush, so    times the repair of each thread of a pair at
      above the two-cycle repair target. Its                  its line reaches the bundle register in       the ports, and the repair suite, which
      request ready was low in cycle 0 and in its             cycle 2 and R1 in cycle 3, the earliest that  reports repairs of both threads in one cycle
      flush cycle 1, and thread 0's next request              one lookup port and one R1 thread a cycle     apart from single ones. Unit test dsc_tc
      took the port in cycle 2, so the bundle                 allow. Cycle 2 would need a second lookup     late repair request, with a full flush in
      entered R1 in cycle 5.                                  port and an R1 split between threads, so      the cycle of the kept priority. Top-level
                                                              cycle 3 stays a missed target for that case,  a_repair_bound_second, which the
                                                              listed in the known issues with its figure.   repair-pairs suite fails on.
23    A single repair's own wrong-path uops hold    High      Thread select judges a repairing thread's     Top-level repair-wrong-path suite (smt2), a
      its bank entries until the squash of cycle              ROB rows in repair cycles 1 and 2 by a        branch behind a divide chain whose wrong
      1, its ROB rows until they return in cycle 2            record, per checkpoint exit, of the rows      path fills banks 0 and 1, which counts such
      and its tags until the heads are restored in            held up to the branch, and its entries of     repairs and the picks that the bank bound
      cycle 1, so thread select finds no room for             banks 0 and 1 in cycle 1 by a record, per     let through, and fails on a miss held by the
      the first correct-path uop in cycle 1 and               checkpoint, of the entries held up to its     wrong path. Top-level a_bank_left, in every
      the bundle enters R1 in cycle 3 or later.               last named branch, lowered to every later     suite, that no squash leaves more entries
                                                              count, each read and registered in cycle 0.   than the bound. The repair-bound suite fails
                                                              Its free tags in cycle 1 are also counted     on any miss, and the repair suites count
                                                              from the repair heads registered in cycle 0   each miss by cause. dsc_tsel unit tests
                                                              (specification, section 5.2). Banks 2 and 3   case_repair_rows, case_repair_banks and
                                                              and the credits are judged by their counts    case_repair_tags against the testbench's
                                                              alone, so the misses that they and back-end   model of the bounds, and dsc_free's check of
                                                              stalls cause stay in the known issues by      its counts after a restore. Assertion
                                                              cause.                                        a_repair_free_held of dsc_free_chk.
                                                                                                            Top-level repair-bank-share suite (smt2),
                                                                                                            whose wrong path waits behind a divide and
                                                                                                            closes banks 0 and 1, checked for cycle 2.
24    A repair of an older branch that ends its     Medium    dsc_ckpt masks its rename hold output by the  Unit test dsc_ckpt, whose phase of walks cut
      thread's waiting or running walk kept the               thread's repair start or full flush, whose    by repairs counts repairs that end a waiting
      rename hold through its cycle 1, because the            flush squashes R1 to R3 in that cycle. The    and a running walk, checks the hold low in
      hold followed the walk state, which the                 commit pause, the walk port and the unit's    their cycle and fails when either kind never
      repair clears only at the next edge. Thread             own R1 gate still follow the walk state.      occurred. It failed on the earlier RTL.
      select could not pick the thread in cycle 1,                                                          Assertion a_rename_hold of dsc_ckpt_chk.
      so its bundle entered R1 in cycle 3.
25    A divide, missed load or AMO that completed   High      The ROB counts a register writer that         Top-level late-wake suite (both builds),
      on its late or LSQ lane before its late                 completes on a late or LSQ lane as completed  whose cluster completes half of the late
      wakeup could commit, and its tag be released            only when its late wakeup has also arrived,   uops 20 to 400 cycles before their wakeups
      and allocated again, before the wakeup came.            in either order, matched by thread and age.   and whose reference fails a source selected
      The wakeup then made the new writer's tag               Its tag stays allocated until every unit has  while its committed producer's wakeup is
      ready, and a dependent issued ahead of its              taken the wakeup (specification, section      due. Unit test dsc_rob with wakeups in
      producer with a stale value.                            8.2).                                         either order. Assertion a_late_woken of
                                                                                                            dsc_rob_chk. Both failed on the earlier RTL.
26    A write that disables the trace path left     Low       dec_enable is formed from the register and    Top-level trace-off-idle suite (smt2), which
      dec_enable low for one cycle, because the               the registered trace enable, so both enables  turns the trace path off while both enables
      output was a register raised from the                   are high from the cycle after the write.      are low and counts such writes. Unit test
      registered trace enable at the next edge.                                                             dsc_pm trace_off_wake. Assertion
                                                                                                            a_trace_off_wakes of dsc_pm_chk. Both failed
                                                                                                            on the earlier RTL.
27    The resets were left untimed in synthesis,    Medium    No timing exception is left on the resets.    make synth SYNTH_TOP=<unit> for every unit
      while rst_n gated the select's candidates,              Logic whose state is already reset no longer  with the resets timed (syn/timing.rst,
      the wake buses, stage fires and the flush               takes rst_n, and only the outputs that must   section 2). Top-level reset suites of both
      outputs, and presetn the APB outputs. The               be low in reset are gated next to their       builds and the unit tests of every changed
      scheduler alone missed 2.5 ns by 238 ps on a            register or port.                             unit.
      path from rst_n to an issue output.
28    A single repair whose wrong path holds the    High      Each free list also shows the count of tags   Top-level repair-wrong-path-tags suite
      thread's free integer tags found no tag for             free after the repair heads are restored,     (smt2), whose wrong path holds every free
      its first correct-path uop in cycle 1,                  and thread select accepts either count in     integer tag behind a divide chain and which
      because the tags return only when the free-             repair cycle 1 (row 23).                      fails on a repair whose first load is
      list heads are restored, and its bundle                                                               dispatched after cycle 4. Assertion
      entered R1 in cycle 3.                                                                                a_repair_free_held of dsc_free_chk. The
                                                                                                            suite failed on the earlier RTL.
====  ============================================  ========  ============================================  ============================================
