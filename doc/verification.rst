..
   ===========================================================================
   verification.rst : test plan, cover points and known issues
   ===========================================================================

###############################
Dschubba-SMT Verification Plan
###############################

============
1 Approach
============

The engine is checked at three levels. Each unit has a self-checking
testbench whose expected values come from a reference model written from the
specification. The hardest blocks (rename with its checkpoints, the scheduler
with replay, and the ROB) also have a testbench of their own, written from
the specification without the RTL. At the top level a C++ harness plays the
neighborhood under Verilator, computes real values from the tags the engine
names, and compares every committed register write with Spike.

Every property is written once, as a concurrent assertion in a checker module
bound to its unit. Each checker is a monitor whose error state must never be
reached in simulation, in the manner of "Modelisation and Validation of a Chip
Embedded Architecture for Secure Applications", section III "Verification using
monitors". Liveness is bounded to a stated cycle window. Checkers are listed in
``rtl/dsc_chk.f`` and are compiled into every test.

Tests start from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``), run on fixed seeds, and apply backpressure,
flushes and resets in mid-traffic. A test prints ``PASS`` or ``FAIL`` and
returns its status. ``make test`` ends with one line ``N passed, N failed``.

The load replay protocol is also model-checked by two Murphi models
(``make model``, outside CI). Their scope and results are given in section
"Replay Protocol Model" of the specification.

=============
2 Unit Tests
=============

The unit tests are listed in the following table. Each is run by
``make test-<name>``. No unit testbench depends on the build, so ``make test``
runs them with ``VARIANT=smt2`` only. ``make sva``, outside CI, runs every
unit testbench in the simulator as well, on seeds 1 and 2, tb_rob with its
random_predicted case and tb_sched with its random case, so that every bound
checker also runs there.

===============  ===========================================================
Test             What it checks
===============  ===========================================================
dsc_tc           Tag compare with thread, PC, context and directions, longest
                 hit, hit-way macro enables, request ready with a thread at
                 its cap, no hit taken while a decode block is outstanding,
                 fill write meeting a lookup, pseudo-LRU with invalid ways
                 first, invalidate meeting a fill and a read
dsc_tfill        Capture, confirmation by retirement and trimming by flushes,
                 the trace boundary rule, slot and header encoding against a
                 reference encoder, the drop rules
dsc_tsel         Bundles across one line boundary, the 12 live-in limit,
                 policies, caps, resource reservation, repair priority, a
                 repairing thread's bundle cut to the bank room, ROB rows of
                 a bundle picked in its thread's partial-flush cycle, picks
                 that only the ROB row bound (repair cycles 1 and 2), the
                 bank bound or the tag counts after the restore of a repair
                 let through
dsc_rat          The rename block against a serial-rename model: decode
                 groups, trace bundles across a line boundary, flushes,
                 one-cycle repair, six uops a cycle
dsc_free         Six pops and six pushes a cycle per class, the partition of
                 free, mapped and awaiting-release tags every cycle, flushes,
                 the free counts after a repair's restore
dsc_ckpt         Capture, coverage, exits resolving out of order from the
                 third cycle after R1, freeing exactly once, all 16 free
                 when a thread drains, repair, the repair heads registered
                 for the free lists, repairs that end a waiting or running
                 walk with the rename hold low in their cycle 1 (at least 3
                 of each a seed)
dsc_disp         Steering, ROB rows, ready table with poison, a source
                 meeting a broadcast left open for its bank, LSQ credits,
                 reads of a tag that the bundle before marked busy and of
                 a tag woken the cycle before (counted, the run fails
                 without one)
dsc_sched        Back-to-back ALU issue, mixed latencies on one port,
                 oldest-first select, squash by age, gated idle banks, a
                 cancelled uop reissued behind older uops within the
                 reissue bound, a written source meeting a bus
dsc_replay       Poison bit allocation and clear, resolution filter, replay
                 counting and demotion, loads squashed in the cycle of their
                 outcome (counted, the run fails without one)
dsc_rob          Traps at every position of a commit group, release bypass,
                 serializing flush, partial flush at repair, walks, full ROB with
                 partial rows, alternation, rst_n in mid-traffic, late
                 wakeups before and after their uop's completion, one 300
                 cycles after it
dsc_pm           Reset value and access of every register, counters and the
                 high-word latch, engine-wide counters in thread 0's block,
                 caps below occupancy, presetn alone and rst_n alone with an
                 access in the first cycle after each, both decode enables
                 high from the cycle after a write that turns the trace path
                 off (trace_off_wake)
rename_tb        Rename, free lists and checkpoints through the rename block
                 against an independent serial-rename model
sched_tb         Scheduler with replay against an independent cycle model
rob_tb           ROB against an independent in-order commit model
===============  ===========================================================

==================
3 Top-Level Tests
==================

The top-level suites run ``obj_<variant>/Vdsc_top`` with the programs of
``dv/tests/cases/``. They are listed in ``dv/tests/suites/suites.mk`` and are
described in the following table.

========================  =========================================================
Suite                     What it checks
========================  =========================================================
qsort-sha-exact           qsort and sha against Spike with no mispredicts
qsort-sha                 The customer's command line, both threads against Spike
trap-fencei               Traps with ecall and illegal instructions, a trap in the
                          middle of a straight run, fence.i with modified code
full-flush                Full flushes by traps and serializing commits, each
                          with four or more uops of the thread waiting in every
                          bank, both threads loaded and then thread 0 alone
full-flush-swap           The same with thread 1 running alone at the end
rvc-fp                    Compressed code and FP kernels in several rounding modes
branchy                   Data-dependent branches and indirect jumps, checkpoint
                          exhaustion
random-0 to -15           Random harness timing and stalls, wrong-path rates of 0,
                          0.02, 0.06 and 0.15, random initial state
random-trap               The trap and compressed-code programs of random-15 on
                          a seed whose traps reach the last position of a commit
                          group
reset-rst                 rst_n alone in mid-traffic, an access in the first cycle
reset-rst-2               The same on a seed with commits and a trace request in
                          the last cycle before rst_n
reset-preset              presetn alone in mid-traffic, an access in the first cycle
caps                      A thread held at a small cap while the other runs
caps-full                 Thread 0 at the register maximum of both caps, a
                          divide chain holding its rows up to the ROB cap
                          ceiling, while thread 1 commits
decode-only               The decode path alone
trace-off                 Trace path disabled by register
trace-off-idle            The trace path turned off four times while both threads
                          hit on resident loops with both decode enables low,
                          both enables high from the cycle after each write
                          (smt2 only)
slow-decode               Hits alternating with misses behind a slow decoder
rate-loopN                Rename rate and map reads on trace-resident loops, no
                          decode group taken in the window
repair                    Repair latency per event with the other thread running,
                          at most 2 cycles over at least 100 sampled trace-exit
                          repairs, at least 90% of the other thread's rate, and
                          at least one repair checked by the top-level repair
                          bound assertion
repair-bound              Every single trace-exit repair whose correct-path
                          request hit held to the 2-cycle bound at the ports,
                          both threads on one-trace loops, failing on any miss
                          and on any miss caused by the wrong path (smt2 only)
repair-pairs              Mispredicts of both threads in one cycle on one-trace
                          loops, each thread's repair latency timed at the ports,
                          the lookup port given to thread 0, the thread served
                          first held to the 2-cycle bound and the thread served
                          second to R1 by cycle 3 (smt2 only)
repair-wrong-path         A branch behind a chain of divides, whose wrong path
                          fills the thread's room in banks 0 and 1 with ALU uops
                          that cannot issue, each such repair counted, failing
                          on any repair-bound miss and on a miss held by the
                          wrong path (smt2 only)
repair-wrong-path-tags    Thread 0 alone on a branch behind a divide chain, whose
                          wrong path holds every free integer tag, failing when
                          the first correct-path load of such a repair is
                          dispatched after cycle 4 and on any repair-bound miss
                          (smt2 only)
repair-bank-share         Thread 0 alone on a branch behind a divide, whose wrong
                          path waits behind a later divide and closes banks 0
                          and 1 by the entries held while the entries that
                          survive the squash leave room, failing on any
                          repair-bound miss (smt2 only)
alu-chain                 A chain of dependent one-cycle ALU uops, with pairs
                          issued in consecutive cycles counted
cancel-squash             Memory uops announced in the cycle before their load's
                          cancel, and mispredicts beside a D-stage bundle with
                          LSQ notices, against Spike
customer                  The customer's command line with load misses off
recovery-random-1 to -9   Random harness timing with stalls, wrong-path rates
                          from 0.02 to 0.25, every test program, random initial
                          state
recovery-long-1, -2       Long programs on both threads (longmix runs about
                          350,000 instructions, one round of it about 40,000),
                          for more than 200,000 cycles
recovery-walk             Checkpoint exhaustion with resolutions held, walks
                          counted (none fails) and sampled, the walk rate and
                          each sample's walk cycles against the specification
corner-first-exit         An exit at a trace's first branch while later uops of
                          the trace are not yet dispatched
corner-simultaneous-walk  Mispredicts of both threads in one cycle, one of them
                          mid-walk, aimed by an older mispredict of the walking
                          thread that waits for one of the other thread
walk-older-mispredict     A mispredict of an older branch presented in the middle
                          of its thread's walk, which restarts recovery from that
                          branch, counted at its partial flush
corner-trap-mid-trace     A load fault in mid-trace after later trace uops have
                          completed
corner-fencei-fill        fence.i committing while a hit is in F2 and a retired
                          block's fill holds its claimed way, at 32 distances
corner-asid               Two address-space contexts at the same PCs with
                          sfence.vma between them, resolutions of both threads
                          in one cycle
comparators               Comparators enabled under 40% with at least 48 scheduler
                          entries held on average, divide chains behind a 24-cycle
                          divider in both threads
rate-branch3              As rate-loopN, three conditional branches in each trace
rate-indirect             As rate-loopN, each trace ending in an indirect jump
far-jump                  A call, a jump ahead and a jump back of 960 KiB
lsq-customer              The customer's command line, load misses at 0.10
lsq-exact                 The same without wrong paths
replay-random-1 to -6     Six fixed seeds with load misses from 0.05 to 0.3, bank
                          conflicts and wrong-path rates of 0 to 0.15
replay-chase              Pointer chasing in both threads with misses, over at
                          least 100,000 cycles
replay-shadow             Memory uops dispatched in a missed load's shadow, and
                          multiply and FPU results reserved past its cancel
replay-throttle           One thread missing and one not, with a low replay
                          threshold and with demotion off
late-wake                 Divides, FP divides and square roots, missed loads,
                          AMO, LR and SC writing a register, about half of them
                          completed 20 to 400 cycles before their late wakeups
                          (``--complete-before-wake 0.5``), their destinations
                          soon written again. The reference fails a source
                          selected while the late wakeup of its committed
                          producer is still due
replay-branch             A replayed trace branch that mispredicts, resolved at
                          the minimum latency (smt2 only)
sweep-walk-release        A seed of the seed and rate sweep on the decode path with
                          resolutions held, in which a mispredict older than the
                          walked branch and without a checkpoint is accepted in
                          the walk's last cycle, counted by c_walk_restart
                          (smt2 only)
========================  =========================================================

Beyond the fixed seeds, a sweep ran the uninstrumented models 156 times with
``--spike`` (92 runs of smt2 and 64 of lite, 11.8 million cycles in all), each
on two test programs drawn at random, with a random seed and random initial
state, wrong-path rates of 0.02 to 0.2 and load-miss rates of 0 to 0.3. Some
runs added harness stalls (66), ``--branchy`` (18), ``--pair-resolutions``
(18), ``--decode-only`` (15, smt2) or bank conflicts (11). All but one passed.
In that one the walk-release property of dsc_ckpt_chk failed where an older
resolution without a checkpoint, accepted in a walk's last cycle, started a
new walk that kept commit paused, as the Engine Specification, section 6.5,
requires. Every committed write matched Spike, so the property was corrected
to allow the new walk, and the seed is kept as sweep-walk-release. The sweep's
script is not kept, and make test runs only that seed.

A later soak ran the uninstrumented models of both builds 48 times on seeds
2001 to 2048, which no suite uses, 27 runs of smt2 and 21 of lite. Each model
was built by ``make top-locked-build`` and run with the suites' command line
(``--spike``, ``--max-cycles 1000000``, ``+verilator+rand+reset+2`` and the
seed given both to ``--seed`` and to ``+verilator+seed``), two runs at a time
at nice 5. The runs are given in the following table, where the options are
the harness options without their dashes.

=====  =====  ============  ============  ==============================================
Seed   Build  Thread 0      Thread 1      Options
=====  =====  ============  ============  ==============================================
2001   smt2   qsort         sha           mispredict 0.06, l1miss 0.1, stall 0.2
2002   smt2   sha           qsort         mispredict 0.1, branchy, expect-walks
2003   smt2   branchy-1000  qsort         mispredict 0.15, branchy, pair-resolutions
2004   smt2   trap          fencei        mispredict 0.1, stall 0.25, l1miss 0.05
2005   smt2   qsort         trap          mispredict 0.2, l1miss 0.2, bank-conflict 0.05
2006   smt2   fencei        sha           mispredict 0.06, pair-resolutions, stall 0.1
2007   smt2   longmix-1     branchy-700   mispredict 0.12, branchy, l1miss 0.1
2008   smt2   fp            qsort         mispredict 0.08, l1miss 0.15, stall 0.3
2009   smt2   chase-8       sha           mispredict 0.05, l1miss 0.25
2010   smt2   trapmid       fencefill     mispredict 0.1, stall 0.2
2011   smt2   rvc           qsort         mispredict 0.25, pair-resolutions
2012   smt2   sha           branchy-700   branchy, mispredict 0.2, stall 0.15,
                                          pair-resolutions
2013   smt2   qsort         sha           mispredict 0.06, l1miss 0.1, decode-only
2014   smt2   asid          trap          mispredict 0.1, asid-switch, pair-resolutions
2015   smt2   longmix-3     qsort         mispredict 0.04, l1miss 0.05, stall 0.1
2016   smt2   fencei        branchy-1000  mispredict 0.15, branchy, l1miss 0.1,
                                          stall 0.2
2017   smt2   qsort         sha           mispredict 0.06, l1miss 0.3, bank-conflict 0.1,
                                          pair-resolutions
2018   smt2   trap          sha           mispredict 0.02, stall 0.3, l1miss 0.1
2019   lite   qsort         sha           mispredict 0.06, l1miss 0.1
2020   lite   sha           qsort         mispredict 0.12, branchy, stall 0.2
2021   lite   trap          fencei        mispredict 0.15, l1miss 0.1, stall 0.2
2022   lite   branchy-1000  sha           mispredict 0.2, branchy, pair-resolutions
2023   lite   fp            trap          mispredict 0.08, l1miss 0.2,
                                          bank-conflict 0.05
2024   lite   fencei        qsort         mispredict 0.1, pair-resolutions, stall 0.15
2025   lite   chase-8       fencei        mispredict 0.06, l1miss 0.3
2026   lite   longmix-1     trap          mispredict 0.15, stall 0.25
2027   lite   qsort         branchy-700   branchy, mispredict 0.15, l1miss 0.1
2028   lite   trapmid       rvc           mispredict 0.2, l1miss 0.05, pair-resolutions
2029   lite   sha           qsort         mispredict 0.25, stall 0.3
2030   lite   fencefill     qsort         mispredict 0.1, l1miss 0.15, branchy
2031   smt2   longmix-3     branchy-1000  mispredict 0.1, l1miss 0.1, stall 0.2,
                                          pair-resolutions
2032   smt2   branchy-1000  branchy-1000  mispredict 0.2, branchy, pair-resolutions,
                                          l1miss 0.05, stall 0.1
2033   smt2   qsort         fencei        mispredict 0.15, l1miss 0.2,
                                          bank-conflict 0.08, stall 0.25, branchy
2034   lite   longmix-3     qsort         mispredict 0.1, l1miss 0.1, stall 0.2,
                                          pair-resolutions
2035   lite   branchy-1000  branchy-1000  mispredict 0.2, branchy, pair-resolutions,
                                          l1miss 0.05
2036   lite   trap          chase-16      mispredict 0.1, l1miss 0.25, bank-conflict 0.1,
                                          stall 0.3
2037   smt2   branchy-1000  sha           mispredict 0.15, branchy, older-mid-walk,
                                          l1miss 0.1, stall 0.2
2038   smt2   qsort         branchy-700   mispredict 0.2, branchy, older-mid-walk,
                                          pair-resolutions
2039   smt2   longmix-1     fencei        mispredict 0.12, branchy, older-mid-walk,
                                          decode-only, stall 0.3
2040   smt2   trap          branchy-700   mispredict 0.25, branchy, older-mid-walk,
                                          l1miss 0.2, bank-conflict 0.05
2041   smt2   chase-8       branchy-700   mispredict 0.1, branchy, older-mid-walk,
                                          l1miss 0.15, divide-latency 30
2042   smt2   fp            qsort         mispredict 0.1, branchy, older-mid-walk,
                                          sched-cap0 8, rob-cap0 4
2043   lite   branchy-1000  sha           mispredict 0.15, branchy, older-mid-walk,
                                          l1miss 0.1, stall 0.2
2044   lite   qsort         branchy-700   mispredict 0.2, branchy, older-mid-walk,
                                          pair-resolutions
2045   lite   longmix-1     fencei        mispredict 0.12, branchy, older-mid-walk,
                                          stall 0.3
2046   lite   trap          branchy-700   mispredict 0.25, branchy, older-mid-walk,
                                          l1miss 0.2, bank-conflict 0.05
2047   lite   chase-8       branchy-700   mispredict 0.1, branchy, older-mid-walk,
                                          l1miss 0.15, divide-latency 30
2048   lite   fp            qsort         mispredict 0.1, branchy, older-mid-walk,
                                          sched-cap0 8, rob-cap0 4
=====  =====  ============  ============  ==============================================

Every run passed, with every committed write matching Spike and no assertion
failing, over 10,956,131 cycles in all, so no seed was added as a suite and
no case was written. The 15 runs with ``--pair-resolutions`` were run first on
the harness whose paired resolutions depended on the heap layout, described
below, and again after its fix, and passed both times. The runs with
``--older-mid-walk`` presented 1,447 older mispredicts in walk middles, 366 of
them without a checkpoint reference, far more than the suites do, 359 of
these in the runs of seeds 2039, 2044, 2045, 2047 and 2048. These counts were
taken before the harness left out a younger branch's ignored mispredict as the
start of a walk (below), so a few of the events may lie outside a walk.

Every run ends with one block of figures. The counters are read over APB, over
the measurement window where one is set (``--measure-from``,
``--measure-cycles``), and the targets follow the specification's formulas.
The decode enable fraction and the decode groups taken are counted at the
ports over the same window. Scheduler occupancy is not a port, so the harness
counts a uop as held from the first proof of its dispatch to its first issue.
Dispatch is in program order, so an LSQ allocation or an issue proves every
older uop of the thread dispatched. The count is a lower bound, because the
last bundles are seen late and entries held for poison after select are not
counted.

Without a measurement window or presetn, CntCommits, CntLookups and CntHits
must equal the commits, requests taken and hit responses seen at the ports.
A trace request taken in the last cycle before rst_n falls is squashed before
its lookup and is not counted (Dschubba-SMT Interface Specification, section
4.3), so the harness leaves such requests out of CntLookups and prints them.

Besides the Spike comparison, the harness holds the transaction-level
reference model of the engine. It checks that each issued source tag names the
newest older producer of its register, that a destination tag is in its
thread's share and held by no other uop in flight, that the committed map never
maps one tag twice, and that each uop completes and retires once, in program
order, on the correct path only, with precise traps. The free lists are not
visible at the ports, so the partition of free, mapped and awaiting-release
tags is checked by the rename tests and the free-list checker instead.

The harness's LSQ model answers every load in t+5 with a hit, a miss at the
``--l1miss`` rate or a bank conflict at the ``--bank-conflict`` rate, and a
reissued load conflicts at most twice. A missed load's tag is woken 7 to 60
cycles after select with its value from memory, while its speculative
broadcast carries a wrong value, so a consumer that escapes the cancel
diverges from Spike. The model checks the clear and cancel masks against the
outcomes of the previous cycle, and each poison bit against its load port and
its load's shadow. It measures the reissue delay of every cancelled uop from
the cycle in which its operands are ready again, or from the end of a demotion
window, and fails a run whose delay exceeds the bound of the specification.
The replay events are printed per thread beside ``CntReplays``.

With ``--complete-before-wake P`` the cluster completes a late uop (a divide,
an FP divide or square root, a missed load, an AMO, an LR, or an SC that writes
a register) before its late wakeup with probability P, and holds the wakeup 20
to 400 cycles past the completion. The reference model fails a source selected
while the late wakeup of its committed producer is still due. The run prints
the results completed early and the wakeups that came after their uop's commit
or after the tag's next writer issued.

With ``--trace-off-idle N`` the harness writes the trace path off N times, each
once both decode enables are low, and on again 16 cycles later. A run fails
unless both enables are high and neither trace request is ready from the cycle
after each write until the path is on again, and fails when no write found
both enables low.

Repair latency is read from the event counters. With ``--repair-probe`` the
harness holds a sampled mispredict resolution until its thread's repair and
walk counters have been read, presents it in the setup cycle of a read of the
other thread's ``CntRenamed``, reads that counter three more times, and reads
the repair and walk counters again 64 cycles after the resolution. An event
with exactly one repair or walk between the reads goes into one of four
histograms: single trace-exit repairs with a held checkpoint whose correct-path
request hit in cycle 1 (the condition of the 2-cycle target), other single
repairs, walks, and repairs of resolutions of both threads in one cycle. The
latency of a walk is taken as its walk cycles plus one. The other thread's
rate in a window from the resolution to the cycle before the bundle, rounded up
to the two-cycle grid of the reads, is compared with its rate outside the
windows while both threads run.

Checkpoint exhaustion is driven by ``--branchy``. Every conditional branch
resolves 20 to 150 cycles after its earliest cycle, and one thread at a time
has all its resolutions held. The hold ends when a mispredict of a branch
renamed without a checkpoint is due, which is then presented, or after 1,500
cycles. The thread's other resolutions wait until the walk is over, so that no
older branch cancels it, and the other thread's resolutions are not held. The
threads take turns, with 200 cycles between holds.

A walk of n entries counts at least 2 + ceil(n/6) walk cycles, because cycle 1
and the cycle after the start carry no map write. For every sampled walk the
harness takes n as the thread's uops from the oldest uncommitted one up to the
branch, which leaves out dead columns, and a sample with fewer walk cycles
than this bound fails the run. The walk rate is the sum of n over the samples
divided by their walk cycles less two per walk, and is printed beside the
specification's 6 uops a cycle. ``make top-recovery-walk`` measured 5.76 uops
a cycle over 22 sampled walks (5.77 over 36 in the lite build), each at exactly
the bound, which the known issues list against the target.

A walk that an older mispredict of its thread cancels in cycle 1 counts one
walk cycle. Without held resolutions, resolutions fall due out of age order,
so many walks end this way. Before the hold was added,
top-corner-simultaneous-walk counted 96 walks in 96 walk cycles for this
reason. The harness prints the mispredicts presented without a checkpoint and
the older ones presented in cycle 1 of a walk.

With ``--older-mid-walk`` the harness cancels walks in their middle. For each
walk that it started without a checkpoint, leaving out a mispredict of a
younger branch in cycle 1 of a recovery, which the engine ignores, it takes
the walk's last cycle as 2 + ceil(n/6) cycles after the resolution, with n the
thread's uops up to the branch, and draws a cycle from the first map-write
cycle (cycle 3) up to the cycle before that last one. The walk's own n adds
the dead columns and a waiting walk starts later, so the real last cycle is
never earlier. From the drawn cycle on, it presents the resolution of one
older branch of the thread that mispredicts, is still unresolved and was
selected at least four cycles before, whether or not it is due. Restarts with
and without a checkpoint reference take turns where both are held back. A walk
is skipped when the other thread's walk started no later and its estimated end
lies within 8 cycles of this walk's resolution, because the walk could then be
waiting, and when its thread has committed since cycle 2, because the walk
could then be over. An event counts for the ``older-mid-walk`` corner only
when the partial flush of the older branch follows in the next cycle. The
Spike comparison and the reference model check the restarted recovery. The
walk's progress is not a port, so the middle is judged by the harness's
estimate alone, and whether the named checkpoint is still held, which decides
between a repair and a new walk, is not seen either.

With ``--pair-resolutions`` a mispredict waits up to 40 cycles for a
mispredict of the other thread, so that both are presented in one cycle. With
``--older-mid-walk`` as well, the other thread's mispredicts are held while a
walk's middle runs, and the older mispredict, once its cycle is drawn, waits
for one of them up to the cycle before the estimated last walk cycle, where it
is presented alone. This is how corner-simultaneous-walk reaches its corner.
The cycle at which a mispredict began to wait is kept with its resolution. It
was once kept in a table keyed by the resolution's address, whose entries
stayed when their resolutions were squashed, so a later resolution at the same
address could begin with an old wait. Runs with paired resolutions then
depended on the heap layout. The smt2 model of that harness, run with the
arguments of soak seed 2011 above, took 76,013 cycles with the allocator's
thread cache on and 76,876 cycles with it off (``GLIBC_TUNABLES`` set to
``glibc.malloc.tcache_count=0``), and the unaimed corner of
corner-simultaneous-walk came and went with changes that did not touch the
pairing. With the hold kept per resolution both runs take 76,876 cycles, and
seeds 63, 64 and 65 of corner-simultaneous-walk without ``--older-mid-walk``
reach the corner 0 times each (smt2).

The corner-case suites name their events with ``--expect-corner``. Each event
is counted as the following table shows, and a suite fails when its count is
zero.

========================  =====================================================
Event                     Counted when
========================  =====================================================
first-exit                A trace-path mispredict at exit 0 is presented while
                          a later memory uop of the same trace has no LSQ
                          allocation yet
simultaneous              Both resolution lanes present a mispredict
simultaneous-walk         Both lanes present a mispredict while one thread is
                          in a walk the harness started without a checkpoint
older-mid-walk            An older mispredict of a thread presented in the
                          middle of its walk under ``--older-mid-walk``,
                          followed by its partial flush
trap-mid-trace            A trap is reported at a trace uop whose older uop of
                          the same trace has committed and whose younger uop of
                          the same trace has completed
fencei-read-fill          A fence.i or sfence.vma commits in a cycle with a hit
                          response in F2 while a retired decode block without
                          an install notice has claimed its way, judged from
                          the block's fastest install in the run
asid-same-pc              A hit at a PC whose trace was also installed under
                          the thread's other context
full-flush-loaded         A full flush of a thread while the ports prove at
                          least four of its uops waiting in each bank, counted
                          by the classes fixed to that bank (ALU uops apart).
                          Each thread must reach it by a trap and by a
                          serializing commit
full-flush-both           As full-flush-loaded, while the other thread also
                          holds four uops in each bank. Each thread must reach
                          it
full-flush-alone          As full-flush-loaded, after the other thread has
                          finished
wrong-path-tags           A single repair that hits in cycle 1, whose first
                          correct-path uop is a load, while the thread's wrong
                          path holds its free integer tags
========================  =====================================================

The full-flush suites run ``flushfill.S`` on both threads. Each step of its
loop puts one flush cause behind a divide at the commit head: ecall, an
illegal instruction, a load fault, a CSR write or an atomic. A two-divide chain
after it starts from that divide's result, and uops of every bank wait on the
chain, so the flush finds them in the banks. One thread runs 40 passes and the
other 16, so both threads are loaded at first and the longer one runs alone at
the end. The shorter run adds three multiplies to each step, so that the
threads' steps drift apart and each thread's flushes meet the other thread at
every point of its step. full-flush-swap gives the longer program to thread 1.
The reference model squashes every uop of the flushed thread, so a uop that
stays in a bank and later issues fails the run, as does a wrong committed value
against Spike.
The harness drives no interrupt, and fence.i is left out because fetch waits
at it until its flush, so no younger uop is in flight there. The harness
prints the full flushes of each thread by cause, those with every bank held,
and the mean uops in flight and waiting by bank at them.

With ``--asid-switch`` the harness gives each thread the context ASID 1 with
translation on, and switches between ASID 1 and 2 at each committed
sfence.vma. The reference model has no address translation, so both contexts
map the same code. Every install notice must carry the thread's context and
every hit needs a notice in the request's context.

A fill line is written only in a cycle without an accepted lookup, and no
lookup is accepted in an invalidate cycle, so a fill waiting for its write
meets the F2 read of that cycle. The dropped fill gives no notice, so the
harness keeps every non-serializing decode block whose last uop retired in the
last 64 cycles and has no notice yet, with its age at the invalidate. The
fastest install of the same block in the run, from the retirement of its last
uop to its notice, places its claim 2 cycles before that notice, and the claim
is held for at most 5 cycles. A waiting block whose age lies in that span had
claimed its way. This assumes that the fill unit reaches a block's look
equally fast on every pass, which holds while no other block waits before it,
and the harness prints the meetings by cycles past the claim. fencefill.S
steps the distance from a routine's retirement to its fence.i through 32
values, so that the invalidate meets the install at each stage. The harness
also checks that every install notice after an invalidate belongs to a block
whose first uop retired after it.

The checker ``dsc_top_chk`` is bound to dsc_top in both builds. It sees the
top's ports and, inside thread select, the valid and thread of the bundle
passed to R1, which holds that bundle in the cycle in which the signal shows
it, the checks on the first uop of each thread's queued line and the bank
bounds of a repair. Its assertions are given in the following table. The
repair bounds need the trace ports, so they run in the smt2 build only. A
failed assertion is an error, which the harness counts and which fails the
run at its end.

A checked repair is judged in its select cycle, which is cycle 1 for a single
repair and for the thread served first of a pair, and cycle 2 for the thread
served second. A repair whose first uop fits in the select cycle must have its
bundle in R1 by the cycle after. A first uop that is short in the select cycle
meets a back-end stall only when the thread's older uops alone leave it no
room, which is counted by its cause and does not fail the run. For ROB rows
the checker judges this from its own record of the uops dispatched, committed
and flushed: the rows that hold the thread's uncommitted uops up to and
including the branch, with one new row for the first uop, above the thread's
ROB cap (rob-cap). For the other checks a stall is a check that stays short in
the select cycle and in the two cycles after, once the squash and the return
of the squashed rows are over. Every other miss was held back by the thread's
wrong path and fails a_repair_room.

==========================  ========================================================
Assertion                   Rule
==========================  ========================================================
a_repair_bound              A mispredict accepted in cycle 0 with a valid checkpoint
                            reference, whose thread's trace request is taken in
                            cycle 0 and hits in cycle 1, has its thread's bundle in
                            R1 in cycle 1 or 2, unless in cycle 1 its line is
                            queued, its rename is not held and its first uop does
                            not fit. The event is not checked when the other thread's
                            mispredict is accepted in the same cycle, or when cycle
                            1 shows a full flush of the thread or a further
                            mispredict on its lane.
a_repair_bound_first        The same rule for the thread whose request is taken when
                            both threads' mispredicts are accepted in one cycle
a_repair_bound_second       Of such a pair, the thread whose request is taken in
                            cycle 1 and hits in cycle 2 has its bundle in R1 in
                            cycle 2 or 3, with the same exception in cycle 2
a_repair_room               A checked repair that misses its bound with its first
                            uop short in the select cycle finds it short in the two
                            cycles after as well
a_bank_left                 The entries of banks 0 and 1 that a repair's squash
                            leaves, counted from cycle 2, stay within the bound that
                            thread select registered for them
a_pair_request_order        When both threads' mispredicts are accepted in one
                            cycle, ``treq_ready[1]`` is low in that cycle
a_no_notice_in_flush        No LSQ allocation lane carries a thread in a cycle in
                            which that thread's flush is shown
a_no_select_under_cancel    No uop issues with a poison that meets the cancel mask
                            of its cycle
==========================  ========================================================

A mispredict is taken as accepted when its poison does not meet the cycle's
cancel mask and its thread shows no flush in that cycle. A resolution that a
flush does not squash is also accepted by the specification, so this leaves a
few events unchecked and never checks one that is exempt.

The checker reports each event below to the harness with a value, which is a
latency in cycles, a port or a lane. The harness prints every event with its
count by value. ``--expect-event NAME`` fails a run in which the event never
occurred, and ``--fail-on-event NAME`` one in which it occurred.

=============================  ===============================================
Event                          Counted when
=============================  ===============================================
repair-bound                   A repair is checked by a_repair_bound (value:
                               thread)
repair-bound-missed            Such a repair has no bundle in R1 by cycle 2,
                               whatever the cause (value: thread)
repair-bound-first-of-two      A repair is checked by a_repair_bound_first
repair-bound-first-missed      The same for the thread served first
repair-bound-second-of-two     The repair of the thread served second in a
                               pair, whose request is taken in cycle 1 and
                               hits in cycle 2, is checked by
                               a_repair_bound_second, which holds its bundle
                               to R1 by cycle 3 (value: thread)
repair-bound-second-missed     Its bundle is not in R1 by cycle 3, whatever the
                               cause (value: thread)
repair-banks-full              A repair checked by a_repair_bound whose thread
                               holds more than its share (BankShare) of bank 0
                               and of bank 1 in cycle 1 (value: thread)
repair-bank-bound              A repairing thread picked in repair cycle 1
                               while its bound of bank 0 or bank 1 is below the
                               entries that it holds, in either build (value:
                               mask of those banks)
repair-miss-bank-bound         A miss of a single repair whose bound of bank 0
                               or bank 1 was below the entries held in cycle 1,
                               counted beside its cause (value: the same mask)
repair-miss-walk-hold          A miss of a single repair whose thread had its
                               rename held for a walk in cycle 1 (value:
                               thread)
repair-miss-no-line            A miss whose thread had no uop queued in
                               cycle 1 (value: thread)
repair-miss-other-thread       A miss whose thread was eligible in cycle 1 and
                               lost the select to the other thread (value:
                               thread)
repair-miss-wrong-path         A miss whose first uop was not covered in cycle 1
                               but is covered in cycle 2 or 3, after the squash
                               and the return of the squashed rows (value: the
                               mask of the checks short in cycle 1, below)
repair-miss-stall              A miss whose first uop is not covered in cycles 1
                               to 3, a back-end stall (value: the same mask)
repair-miss-other              Any other miss (value: 1 when the other thread's
                               rename was held)
pair-first-miss-CAUSE,         The causes above for the threads served first and
pair-second-miss-CAUSE         second of a pair, judged in their select cycles
repair-banks-held              A repair checked by a_repair_bound (value: 32
                               times its entries of bank 0 in cycle 1 plus
                               those of bank 1)
repair-bank-closed             Such a repair, picked in cycle 1 by the bank
                               bound, whose thread has no room left in bank 0
                               or bank 1 by the entries held while the entries
                               that survive the squash leave room (value: mask
                               of those banks)
repair-share-full              The same with both banks 0 and 1 closed (value:
                               thread)
pair-request-order             A cycle with both threads' mispredicts
                               accepted is checked by a_pair_request_order
                               (value: the thread whose request is taken, 2
                               for none)
repair-latency-single          A repair of a single accepted mispredict with a
                               valid checkpoint reference, whose thread's first
                               request after the resolution hit, has its first
                               bundle in R1 (value: cycles from the resolution)
repair-latency-pair-thread-k   The same for thread k when both threads'
                               mispredicts are accepted in one cycle
alu-back-to-back               An ALU uop on I0 to I3 names as a source the
                               destination of an ALU uop of its thread selected
                               in the cycle before (value: port)
dispatch-before-cancel         A memory uop announced on the LSQ port in the
                               cycle before the cancel of a load later issues
                               with that load's destination as a source (value:
                               port)
notice-before-cancel           An LSQ notice of a load's thread is shown in the
                               cycle before that load's cancel (value: lane)
wakeup-before-cancel           An ALU uop selected in the cycle before a cancel
                               carries the cancelled bit in its poison, so its
                               broadcast wakes consumers with that bit (value:
                               port)
mispredict-beside-notice       An accepted mispredict is presented while an LSQ
                               notice of its thread is shown (value: thread)
=============================  ===============================================

The mask of a miss's cause has one bit per check of thread select on the first
uop: bit 0 integer tags, 1 FP tags, 2 bank 0, 3 bank 1, 4 banks 0 and 1
together, 5 bank 2, 6 bank 3, 7 load credits, 8 store credits, 9 ROB rows and
10 the scheduler cap. The cause of a miss is read from thread select's own
checks in cycles 1 to 3, so the split between the wrong path and a back-end
stall rests on those checks, while the miss itself is seen at the ports.
Every miss counts under exactly one cause. a_bank_left runs in every suite of
both builds. The dispatch checker's a_bank_fits,
a_rows_fit, a_credits_fit and a_store_credits_fit hold in every suite that a
bundle in D fits the thread's room in each bank, the free ROB rows and its LSQ
credits, so no bank, row pool or credit count is overfilled and dispatch never
stalls.

Dispatch of a uop that is not a memory uop is not visible at the ports, so
dispatch-before-cancel counts memory uops only, and the consumer is known only
when it issues. A consumer woken in the cycle before the cancel cannot be
told apart at the ports from one woken later by the reissued producer, so
wakeup-before-cancel counts the poisoned broadcasts rather than their
consumers. The D-stage bundle of cycle 1 of a repair is dropped by the flush,
so mispredict-beside-notice counts the bundle of cycle 0, and a_no_notice_in_flush
checks that the bundle of cycle 1 gives no notice.

The events of the suites that name them were counted as the following table
shows, one run each of ``make top-<suite>``, where a pick by the bank bound is
a count of repair-bank-bound and a miss held by the wrong path fails
a_repair_room. The smt2 rows of the repair suites, qsort-sha, recovery-walk,
corner-simultaneous-walk and cancel-squash were run on the present sources.
The full-flush, full-flush-swap, alu-chain and walk-older-mispredict rows and
every lite row were not run again on them. The failing runs are listed in the
known issues.

========================  =====  ========================================================
Suite                     Build  Events
========================  =====  ========================================================
repair                    smt2   1,454 repairs checked, none missed the bound, 1,082
                                 picks by the bank bound, 279 pairs with the lookup
                                 port given to thread 0
repair-bound              smt2   2,004 repairs checked, none missed the bound, 1,236
                                 picks by the bank bound
repair-wrong-path         smt2   678 repairs checked, none missed the bound, 22 with
                                 the thread above its share of banks 0 and 1, 649
                                 picks by the bank bound
repair-wrong-path-tags    smt2   939 repairs checked, none missed the bound, 141 with
                                 the wrong path holding the free integer tags, each
                                 of whose first loads was dispatched in cycle 4, 894
                                 picks by the bank bound
repair-bank-share         smt2   245 repairs checked, none missed the bound, 6 with
                                 banks 0 and 1 closed by the wrong path and 35 more
                                 with bank 1 closed, 116 with the thread above its
                                 share of both, 263 picks by the bank bound
repair-pairs              smt2   97 pairs, the lookup port given to thread 0 in all,
                                 thread 1's bundle in R1 in cycle 3 in all 93 timed,
                                 88 first and 89 second threads checked, none
                                 missed, 1,858 single repairs checked, none missed
qsort-sha                 smt2   807 repairs checked, none missed the bound, 638
                                 picks by the bank bound
recovery-walk             smt2   3,772 repairs checked, 64 missed the bound (59
                                 stalls on the ROB cap, 5 held by the wrong path on
                                 ROB rows), none of
                                 1 first and 29 second threads of a pair missed, 48
                                 pairs with the lookup port given to thread 0
corner-simultaneous-walk  smt2   12,484 repairs checked, 173 missed the bound (161
                                 stalls on the ROB cap, 12 held by the wrong path on
                                 ROB rows), 2 of 452 first and 2 of 457 second threads
                                 of a pair missed, all stalls on the ROB cap, 781 pairs with the lookup port
                                 given to thread 0, 84 pairs with a thread mid-walk,
                                 all of them an older mispredict of a walk's middle
                                 beside one of the other thread (seed 63)
corner-simultaneous-walk  lite   107 pairs with a thread mid-walk, all of them an older
                                 mispredict of a walk's middle beside one of the other
                                 thread
full-flush                smt2   683 full flushes of thread 0 (120 by a trap), 417
                                 with every bank held, 111 of these with thread 1's
                                 banks held too and 252 after thread 1 finished. 275
                                 of thread 1 (48 by a trap), 150 with every bank held,
                                 99 with thread 0's held too
full-flush                lite   683 of thread 0 (120 by a trap), 357 with every bank
                                 held, 69 with thread 1's held too, 251 after thread 1
                                 finished. 275 of thread 1 (48), 96 with every bank
                                 held, 53 with thread 0's held too
full-flush-swap           smt2   683 of thread 1 (120 by a trap), 413 with every bank
                                 held, 113 with thread 0's held too, 252 after thread 0
                                 finished. 275 of thread 0 (48), 154 with every bank
                                 held, 98 with thread 1's held too
full-flush-swap           lite   683 of thread 1 (120 by a trap), 355 with every bank
                                 held, 62 with thread 0's held too, 250 after thread 0
                                 finished. 275 of thread 0 (48), 96 with every bank
                                 held, 53 with thread 1's held too
alu-chain                 smt2   43,428 back-to-back ALU pairs
alu-chain                 lite   41,504 back-to-back ALU pairs
cancel-squash             smt2   1,319 repairs checked, 13 missed the bound (3
                                 back-end stalls, 10 held by the wrong path), 1,135
                                 picks by the bank bound. Before the
                                 registered resolution, 185 consumers announced before
                                 the cancel, 501 poisoned wakeups and no mispredict
                                 beside an LSQ notice (failed)
cancel-squash             lite   Passes with the registered resolution. Before it, 106
                                 consumers announced before the cancel, 462 poisoned
                                 wakeups and no mispredict beside an LSQ notice (failed)
walk-older-mispredict     smt2   10 walk middles, 10 older mispredicts presented, each
                                 followed by its partial flush, all with a checkpoint
                                 reference, 3 to 12 cycles after the walked branch
walk-older-mispredict     lite   28 walk middles, 25 older mispredicts presented, each
                                 followed by its partial flush, all with a checkpoint
                                 reference, 3 to 19 cycles after the walked branch. The
                                 other 3 middles passed with no older mispredict to
                                 present
========================  =====  ========================================================

=================
4 Review Cases
=================

Each case of ``doc/design_review.rst`` is covered as the following table
shows. A case marked planned has no test yet.

=====  =================================================  =================
Case   Test                                               State
=====  =================================================  =================
1      dsc_disp stale ready bit; sched_tb                 run
       dispatch_bcast; replay pipeline model;
       replay-shadow suite
2      dsc_sched multiply killed at t+6; sched_tb         run
       cancel_reserved; replay pipeline model;
       replay-shadow suite
3      replay-branch suite                                run
4      dsc_sched and sched_tb pointer chasing; replay     run
       models; replay-chase suite
5      dsc_ckpt out-of-order exits, free count check      run
6      reset-rst and reset-preset suites                  run
7      dsc_tc request ready with a thread at its cap      run
8      dsc_tc hit while a decode block is outstanding;    run
       slow-decode suite
9      dsc_rat line-boundary bundles; rate-loopN suites   run, all but loop5
                                                          passing
10     dsc_sched mixed latencies on one port              run
11     dsc_ckpt and dsc_rob repair and walk; repair       run
       suite; corner-simultaneous-walk
12     dsc_rob full ROB with partial rows                 run
13     dsc_tc tag compare with context; corner-asid       run
       suite, two contexts and sfence.vma
14     dsc_tsel tight resources, minimum and maximum      run
       caps; caps and caps-full suites
15     dsc_sched fill seven cycles after select;          run
       sched_tb late_wake_seven; port assertion; models
16     Port assertion of the four-cycle minimum; replay   run
       model variants
17     dsc_tfill block cut by a mispredict is dropped     run
18     a_no_select_under_cancel in every top-level        run
       suite; cancel-squash suite
19     a_repair_bound in every smt2 suite; repair,        run
       repair-bound and repair-pairs suites; dsc_tsel
       bank share rules
20     dsc_sched unit test near_full, back-to-back        run
       bundles into one nearly full bank
21     a_no_notice_in_flush in every top-level suite;     run
       cancel-squash suite
22     repair-pairs suite, repair latency of the second   run
       thread of a pair, a_repair_bound_second; dsc_tc
       late repair request
23     repair-wrong-path suite; a_bank_left in every      run
       suite; repair-bound suite; miss causes counted in
       the repair suites; dsc_tsel case_repair_rows,
       case_repair_banks and case_repair_tags; dsc_free
       counts after a restore; a_repair_free_held;
       a_repair_room; repair-bank-share suite
24     dsc_ckpt repairs that end a waiting or running     run
       walk; a_rename_hold
25     late-wake suite in both builds; dsc_rob late       run
       wakeups in either order; a_late_woken
26     trace-off-idle suite; dsc_pm trace_off_wake;       run
       a_trace_off_wakes
27     Synthesis of every unit with the resets timed;     run
       reset suites of both builds;
       a_poison_quiet_in_reset
28     repair-wrong-path-tags suite; dsc_tsel             run
       case_repair_tags; dsc_free counts after a
       restore; dsc_ckpt repair heads;
       a_repair_free_held; a_repair_r1_empty
=====  =================================================  =================

The counterexamples of the replay models are directed unit tests of
dsc_sched, dsc_replay and dsc_disp: a late wakeup seven cycles after select, a
multiply whose broadcast due in the cancel cycle is killed, a consumer reading
a stale ready bit, a load dropped in a missed load's shadow freeing its bit in
the cancel cycle, and pointer chasing with misses and conflicts. The branch
resolving in the cancel cycle is excluded by the port assertion of the
four-cycle minimum, and the replay-branch suite runs it at the top level.

=================
5 Cover Points
=================

Each event of the following table must be reached by the tests. Names that
begin with ``c_`` are ``cover property`` statements, and names that begin with
``cp_`` are coverpoints of a covergroup, of which every bin must be reached. A
name stands for every cover property and coverpoint that begins with it. The
cover modules (``*_cover.sv``) are bound to their units beside the checkers,
listed in ``rtl/dsc_chk.f`` and compiled into the unit testbenches of their
units. ``make coverage`` reads this table, prints the count of each point in
the unit testbenches and in each build's suites, and fails on a point that is
missing or at zero. A point counted in ``both`` must be reached by the suites
of each build, and one counted in ``any`` by any test.

============================  ======  ===================================================
Cover point                   Runs    Event
============================  ======  ===================================================
c_line_bypass                 any     A trace bundle across a line boundary whose
                                      second-line live-in is read from a first-line
                                      live-out
c_live_in_limit               any     A trace bundle ended early by the 12 live-in limit
c_two_starts                  any     Two checkpoints taken for one thread in one cycle
cp_repair_exit                any     A mispredict with a checkpoint at each exit 0 to 3
c_exhausted                   any     A bundle renamed with no checkpoint free
c_walk_start                  any     A walk started by a mispredict without a checkpoint
c_walk_end                    any     A walk that ends
c_walk_restart                any     A walk that ends in the cycle in which an older
                                      resolution of its thread starts a new walk
cp_trap_position              any     A trap at each position 0 to 5 of a commit group
c_dispatch_meets_broadcast    any     A dispatch in the cycle of a broadcast of one of its
                                      sources
c_reservation_masks           any     A candidate masked by its port's reservation
c_fill_meets_lookup           any     A fill waiting for its line write while a lookup is
                                      taken
c_fill_meets_invalidate       any     A waiting fill met by a fence.i invalidate
c_repair_due_taken            any     A trace request taken in the cycle after its
                                      thread's resolution, beside its partial flush
c_resolve_both                any     Resolutions of both threads in one cycle
c_resolve_trap                any     A resolution in the cycle of a trap of its thread
c_resolve_walk                any     A mispredict during a walk of its thread
c_resolve_squash              any     A resolution in a flush cycle of its thread
c_resolve_cancel              any     A resolution whose poison meets the cancel mask,
                                      which only the replay testbench presents
c_release_meets_alloc         any     A release and an allocation on one free list, for
                                      each class
c_rob_cap_reached             any     A thread at its ROB cap
c_sched_cap_reached           any     A thread at its scheduler cap
c_rob_cap_below               any     A ROB cap written below the thread's occupancy, which
                                      the thread-select testbench presents
c_sched_cap_below             any     A scheduler cap written below the thread's occupancy
c_rst_in_traffic              both    rst_n asserted with ROB rows held
c_rst_first_access            both    An APB access in the first cycle after rst_n
c_preset_in_traffic           both    presetn alone asserted with ROB rows held
c_preset_first_access         both    An APB access in the first cycle after presetn
cp_issue                      any     An issue on every port of each latency class that
                                      its bank steers to it
c_load_shadow                 any     A dependent issued in each shadow cycle (t+3, t+4,
                                      t+5) of a load whose outcome is a hit, a miss or a
                                      conflict
c_demotion                    any     A thread demoted by the replay throttle
cp_reg_read                   any     A read of every control register
cp_reg_write                  any     A write of every writable control register
cp_counter_read               any     A read of both words of every counter of both
                                      thread blocks
============================  ======  ===================================================

=================
6 Mutants
=================

Thirty one-line faults are drawn with ``shuf`` across the units, half in
control logic, by ``dv/mutants/draw.sh``. They are deliberate test bugs,
applied only to copies under ``build/mutants/``, and are listed in
``dv/mutants/table.tsv`` with the test that must catch each. ``make mutants``
runs them, and CI runs them too. A survivor gets a new test or a proof of
equivalence, and at most two are waived, each with its reason in
``dv/mutants/waived.tsv``. One row is waived there, the reset value of a
capture-buffer flag that nothing reads before the entry is written.

=================
7 Known Issues
=================

The known issues are kept in one list, ``dv/known_issues.txt``. A test named
there runs in ``make test`` but does not fail it. The list also holds every
missed target and every feature not yet built.

.. include:: ../dv/known_issues.txt
   :literal:

=========================
8 Continuous Integration
=========================

``.ci/run`` installs what the tests use and then runs the make targets of
section 8.1 on a clean clone. A step counts the ``PASS`` and ``FAIL`` lines it
prints, or the closing count of ``make test``, and a step that exits with an
error but counts no failure adds one. The proofs start first, two at a time
and at the default priority, and every other step runs at nice 19, so that
each proof holds a core of its own while the tests take the others (section
8.2). The tests of both builds run in the background while lint and elab run
in front, the mutants start once lint and elab have ended, and the coverage
report runs last on the data of both test steps.

Within ``make test`` each top-level model is built once, and its suites then
start longest first. With ``COVERAGE=1`` the suites of ``PLAIN_SUITES`` run
on the plain model and write no coverage data. These are every lite suite but
the three reset suites, whose cover points must be reached in both builds, and
the long smt2 suites that reach no line, branch or cover point alone. A suite
that becomes the only one to reach a point shows as a miss in ``make
coverage`` and goes back to the instrumented model. The unit testbenches run
``UNIT_JOBS`` (4) at a time beside the suites, and each mutant builds a copy
of its own unit testbench. The test steps of ``.ci/run`` compile without
ccache and the mutants with it (section 8.2). The long suites run shortened
builds of their programs (``branchy-700.elf`` is ``branchy.c`` with 700
steps), and each still ends with both programs checked against Spike and its
events counted. A test fails as timed out after ``TEST_TIMEOUT`` (3,600 s),
and a top-level run fails at 1,000,000 cycles.

8.1 Step Times
--------------

The aim is half an hour (1,800 s) for ``.ci/run`` on a clean clone with an
empty home folder and 8 cores. A rehearsal of the present sources, alone on
the machine, passed in 2,311 s with 196 passes and no failure, the suites of
``dv/known_issues.txt`` run and counted apart, and missed the aim (ci-time in
``dv/known_issues.txt``). Its steps are given in the following table. The CPU
time of a step counts every process that it waited for, and the steps in the
background overlap.

=========  =====================================  ========  =======  =================================
Step       Make target                            Time (s)  CPU (s)  Note
=========  =====================================  ========  =======  =================================
install    -                                            18       17  Packages and the simulator's venv
lint-smt2  ``make lint VARIANT=smt2``                   44       45  In front
elab-smt2  ``make elab VARIANT=smt2``                    8        8
lint-lite  ``make lint VARIANT=lite``                   58       42
elab-lite  ``make elab VARIANT=lite``                   21        9
test-smt2  ``make test VARIANT=smt2 COVERAGE=1``     2,291    8,255  86 passed, 14 known issues
test-lite  ``make test VARIANT=lite COVERAGE=1``     1,951    4,379  37 passed
formal     ``make formal``                           1,375    2,256  13 proofs, two at a time
mutants    ``make mutants``                            595    1,624  29 killed, 1 waived
coverage   ``make coverage``                             3        3  Every cover point reached
Whole run  ``.ci/run``                               2,311
=========  =====================================  ========  =======  =================================

A second rehearsal of the same sources, beside a layout run at a load
average of about 20, passed in 2,875 s with the same counts. The coverage
figures of section 9.1 are those of both rehearsals. The rehearsal of the
sources before the rename and back-end blocks' logic moved into their units
passed in 2,044 s with 198 passes, two of them the coverage verdicts of those
two blocks, which now hold no counted line or branch.

The smt2 tests are its longest step. Earlier rehearsals of earlier sources
passed in 1,276 s to 1,976 s, and CPU figures taken on the shared machine vary
by up to 1.7 times with its load, so the time of one run does not bound the
next.

8.2 Priority, Proof Engines and ccache
--------------------------------------

The settings that shorten the run are given here and in section 8.3. Each
was measured on its own on the shared machine when it was made.

The proofs start first at the default priority, and every other step runs at
nice 19. The kernel's scheduler weighs a process at nice 19 at 15 against
1,024 at nice 0, so a proof keeps a core to itself while it runs, and its wall
time comes close to its CPU time. The other steps share the remaining cores as
before and lose no work. ``FORMAL_JOBS`` stays at 2, because once rob_ages was
shortened (below) rename_partition runs in one slot and the nine other proofs,
about 300 CPU seconds in all, end in the other long before it.

rob_ages and rob_group_ages now run smtbmc with ``--syn``, which maps the
model to gates in Yosys before it is written out for Bitwuzla. The tasks,
properties, assumptions and induction depth are unchanged. Neither task had a
planted bug of its own then (each has one now, section 10.5), and the planted bugs of the bounded
tasks of the same job file keep their engine and were caught again by ``make
build/formal/planted/<id>.result`` (rob-commit-order and rob-row-release). The
engines and settings tried on the two longest proofs are given in the
following table. Each ran through ``dv/formal/prove.sh`` on a copy of the job
file with the one change, at nice 5 on the shared machine at load averages of
11 to 35, and the kept ones also in ``make formal``.

================  ===========================  =========  ==========================================
Proof             Engine or setting            CPU (s)    Result
================  ===========================  =========  ==========================================
rob_ages          smtbmc bitwuzla                    865  Before, in the earlier rehearsal (8.1)
rob_ages          smtbmc --syn bitwuzla          133, 79  Passed, kept (the second in ``make formal``)
rob_ages          smtbmc boolector                     -  No verdict after 13 minutes, stopped
rob_ages          abc pdr                              -  Frame 1 open after 11 minutes, stopped
rob_ages          ``opt_dff -sat`` in the              -  Solver at the same CPU time as beside the
                  script                                  unchanged job after 10 minutes (205 s),
                                                          stopped
rob_group_ages    smtbmc --syn bitwuzla           56, 41  Passed, kept, against 78 before
rename_partition  smtbmc bitwuzla                    866  Passed, unchanged job beside the next one
rename_partition  smtbmc --syn bitwuzla              819  Passed, not kept, within the spread of
                                                          loaded runs
rename_partition  abc bmc3                             -  162 s in step 8 alone, stopped
================  ===========================  =========  ==========================================

Yices and Boolector on rename_partition, and Yices on rob_ages, were already
known to be slower (sections 10.4 and 10.5) and were stopped within two
minutes. With Bitwuzla rename_partition reaches step 8 in under 100 s of wall
time at the same load, and its steps 9 and 10 take nearly all of its time.

The test steps compile without ccache, because the cache of a clean clone
starts empty, and a miss costs more than a plain compile. The dsc_rat
testbench, built as ``make build-dsc_rat COVERAGE=1`` builds it in eight output
groups, took 123.7 and 104.1 CPU seconds with an empty cache and 114.5 and
99.3 without ccache, in two pairs of builds run side by side at loads of 16
to 19, or 5% to 8% more. The four models share almost no object, because
their compile flags differ (``VM_COVERAGE``, ``DSC_LITE``), and the unit
testbenches share only Verilator's own library, about 13 CPU seconds a build.
Without ccache the model compiles, about 2,000 CPU seconds, should take about
130 fewer. The mutants keep ccache, because their 30 builds of 11 testbenches
share that library.

When these settings were made, the ten proofs of the time took 868 CPU
seconds in ``make formal``, against 2,161 before, and the next rehearsal of
``.ci/run`` took 1,276 s with the proofs ending after 540 s. The proofs have
grown since (section 10.4).

8.3 Testbench Build Options
---------------------------

Ten unit testbenches are built with loops rolled (``--unroll-count 1
--unroll-stmts 1``). Six of them were timed before and after the change,
without ccache on two compile jobs, by ``make build-<name> COVERAGE=1`` and
then ``make -o build-<name> test-<name> COVERAGE=1``, on the shared machine at
loads of 15 to 29. Every seed printed the same counts, and its coverage data
held the same points with the same ones reached. The results are given in the
following table.

==============  =======  =======  =======  =======  =======
Test            Build    Seeds    Build    Seeds    Saved
                before   before   after    after
                (CPU s)  (CPU s)  (CPU s)  (CPU s)  (CPU s)
==============  =======  =======  =======  =======  =======
test-rename_tb    282.6     40.0    200.7     38.8     83.2
test-dsc_rat      228.7     28.8    137.8     31.5     88.2
test-dsc_ckpt     108.8      7.3     78.7      5.0     32.4
test-dsc_free      76.3      5.2     63.1      5.0     13.5
test-dsc_tfill     56.2      4.2     45.9      4.6      9.9
test-dsc_tsel      62.8      6.2     45.1     15.6      8.2
Total             815.4     91.7    571.3    100.4    235.3
==============  =======  =======  =======  =======  =======

The 14 mutants of dsc_rat, dsc_ckpt, dsc_free, dsc_tfill and dsc_tsel build
the same testbenches without coverage. Mutants 7 and 8 (dsc_rat), run one
after the other by ``dv/mutants/run.sh`` on a table of their own with an empty
ccache, took 157 and 161 CPU seconds before, by GNU time around
``run.sh``, and 117 and 86 after, as ``run.sh`` now prints them for the build
and test of each, at loads of 20 to 29 before and 14 to 40 after. The other
mutants were not timed again. Rolled loops were also tried where they did not pay.
The dsc_tc testbench took 48.5 CPU seconds before and 51.8 after, and the
dsc_rob testbench 94.7 before and 101.6 after, because its seeds ran 1.8 times
as long. The smt2 plain model (``make obj_smt2/Vdsc_top``, two jobs, eight
groups, no ccache) took 472 CPU seconds, of which 77 were verilation, and 258
with loops rolled, but qsort-sha with its suite's arguments then ran 58.6 CPU
seconds against 34.7, so the top-level models keep their loops unrolled.
Building the mutants of one testbench one after the other, so that each build
could take the objects of the one before from ccache, found 4% of the
compiles of the dsc_rat mutants and 34% of the dsc_tc ones in the cache, and
was not kept.

The instrumented lite model is built with loops rolled as well, because it
runs the three reset suites alone. Built side by side with the unchanged
model, without ccache on one compile job at nice 5 and loads of 12 to 14, it
took 168 CPU seconds against 342, and the three suites then took 172 against
120 (56 to 58 each against 38 to 41). Their logs were the same, and their
coverage data held the same points, every one of them reached or missed as
before and every cover point and covergroup bin with the same count. The
line and branch counts differ, because a rolled loop is evaluated a
different number of times.

=============
9 Coverage
=============

``make coverage`` reports line and branch coverage of the shipped RTL, merged
over the unit testbenches and the instrumented top-level suites of both builds
(section 8), and counts
the cover points of section 5. It reads the data that the last
``make test COVERAGE=1`` of each build left under ``build/coverage/<variant>``,
and runs that test first for a build that has none. The checkers, the cover
modules and the testbenches are not counted.

A line is a source line of a statement in a procedural block or function, and
it is covered when any test executes it. Continuous assignments carry no line
point, so units made of them alone (dsc_top, dsc_rename, dsc_backend) have no
figures. A branch is an arm of an ``if``, ``case`` or conditional operator.
Each unit must reach 90% of its lines and 90% of its branches, and so must the
total. The report prints a ``PASS`` or ``FAIL`` line for each unit and the
total, and writes the annotated sources and a list of every missed line and
branch (``misses.txt``) under ``build/coverage/report``. A unit listed in
``dv/known_issues.txt`` as ``coverage-<unit>`` is reported as known and does
not fail the target.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line: the source
file, a text that the excluded lines hold, and the reason. Every line of the
file that holds the text is left out. An exclusion without a reason, or one
that no longer matches a line, fails the report. A reachable line that no
test reaches gets a test, not an exclusion. The only exclusions are the
bodies of functions that take generate parameters alone, which the simulator
folds to constants, so that none of their points is ever counted.

9.1 Measured Figures
--------------------

The figures below were measured by ``make coverage`` in the rehearsal of
``.ci/run`` of section 8.1, on the data that it collects: every unit testbench
and the instrumented smt2 suites of ``make test VARIANT=smt2 COVERAGE=1``, and
the three lite reset suites of ``make top-<suite> VARIANT=lite COVERAGE=1``
(section 8). The report passed, and the following table gives its figures.

===========  ============  =====  ============  ========
Unit         Lines         (%)    Branches      (%)
===========  ============  =====  ============  ========
dsc_ckpt       202 of 202  100.0    122 of 122     100.0
dsc_disp       352 of 352  100.0      92 of 92     100.0
dsc_free         44 of 44  100.0      24 of 24     100.0
dsc_pm         106 of 106  100.0      58 of 58     100.0
dsc_rat        119 of 119  100.0      96 of 97      99.0
dsc_replay       81 of 81  100.0      37 of 38      97.4
dsc_rob        441 of 441  100.0    153 of 153     100.0
dsc_sched      383 of 383  100.0    112 of 113      99.1
dsc_tc           66 of 66  100.0      60 of 62      96.8
dsc_tfill      180 of 180  100.0    124 of 130      95.4
dsc_tsel       347 of 347  100.0    120 of 121      99.2
lib                3 of 3  100.0        6 of 6     100.0
pkg              74 of 75   98.7      21 of 22      95.5
total        2398 of 2399  100.0  1025 of 1038      98.7
===========  ============  =====  ============  ========

Every unit is above 90%, and the nearest to the line is dsc_tfill at 95.4% of
branches. Fifteen lines are excluded by nine rules of
``dv/coverage/exclusions.txt``. Every cover point of section 5 was reached,
the reset points in both builds. The misses of every unit are listed in
``build/coverage/report/misses.txt``.

Note that c_live_in_limit, c_resolve_cancel and the two cap points below
occupancy are reached by unit testbenches alone, because the harness never
presents these meetings at the ports.


=================
10 Formal Proofs
=================

The invariants of the Dschubba-SMT Engine Specification, section 11, are proved by
SymbiYosys on the real units: dsc_rat, dsc_free and dsc_ckpt inside
dsc_rename, dsc_rename together with dsc_rob, one dsc_sched_bank with its
ports, and dsc_rob alone. The units are elaborated with
``DSC_SMALL``. Its rename sizes are given in the following table, and its
scheduler and ROB sizes in the specification, section 11.2. Every other
constant keeps its full value.

===================  ==========  ======================================
Constant             Reduced     Full
===================  ==========  ======================================
NumIntPregs          8           256
NumFpPregs           8           192
PregIndexWidth       3           8
NumIntArchRegs       2 (x1, x2)  31
NumFpArchRegs        1 (f0)      32
ArchIndexWidth       2           6
CkptsPerThread       2           16
CkptIdWidth          1           4
===================  ==========  ======================================

Each property is written once in a checker bound to its unit
(``dsc_rat_formal_chk``, ``dsc_free_formal_chk``, ``dsc_ckpt_formal_chk``,
``dsc_sched_formal_chk`` and ``dsc_rob_formal_chk``). In simulation it is a
concurrent assertion, which runs in the unit testbenches and in every build
that holds the unit. Under ``DSC_FORMAL`` or ``FORMAL`` the checker gives the
proof the same property as a clocked immediate assertion. The partition of
invariant 1 spans the rename block and the ROB, so it is an assertion of the
proof wrapper (``dv/formal/dsc_rename_fv.sv``), and in simulation the
harness's reference model checks the same partition. The rename proofs read
their units through the build's file list (``rtl/dsc_smt2.f``).

10.1 Proofs
-----------

``make formal`` runs the proofs listed in ``dv/formal/formal.mk``, two at a
time. Each proof is one task of a job file, run by ``dv/formal/prove.sh``,
which prints the verdict with ``induction``, the depth of a bounded proof or
the depth of a cover, and the CPU time of the run. Anything but a pass fails
the target, including a time-out (``FORMAL_TIMEOUT``), an error or an undecided
proof. Yosys can crash with a segmentation fault in ``opt_dff -sat`` while it
builds the model of the rename proofs, in about one run in five of rename_walk
on the same sources. A run whose model build dies this way reaches no solver,
so ``prove.sh`` prints a ``NOTE`` line and runs it once more, and a second
crash fails. ``make formal-long`` runs rename_deep, which is too long for CI
(section 10.6), in the same way. The proofs are given in the following table.

====================  ======================================================  ===========
Proof                 Property                                                Engine
====================  ======================================================  ===========
rename_isolation      A thread's speculative map, checkpoints and free-list   smtbmc
                      share keep their values while the thread has no         yices
                      bundle, resolution, flush or walk of its own (for the
                      checkpoints, in that cycle and the two before), and
                      its restore and walk outputs follow its own traffic
rename_serial         At repair cycle 1 the restored map and heads equal the  smtbmc
                      checkpoint's map and heads with the line renamed one    bitwuzla
                      uop at a time up to the exit
rename_partition      Every tag of each share is held exactly once, between   smtbmc
                      the commit head and the tail of its free list or in     bitwuzla
                      the architectural map, and no speculative mapping
                      names a free tag
rename_threads        The same with traffic on both threads                   smtbmc
                                                                              bitwuzla
rename_threads_cover  Cover of the rename_threads wrapper at the same depth:  smtbmc
                      thread 1 commits, and takes a partial flush, after      bitwuzla
                      thread 0 has committed
rename_walk           Cover of the rename_partition wrapper at the same       smtbmc
                      depth: a walk's first and last map writes reach the     bitwuzla
                      map
rename_walk_long      Cover of the same wrapper at depth 13: the last map     smtbmc
                      write of a walk read in two cycles reaches the map      bitwuzla
rename_deep           rename_partition's assertions in steps 11 and 12, with  smtbmc
                      those of steps 0 to 10 assumed                          bitwuzla
sched_bank            Issue once per cancel, free once per write, counts      abc pdr
                      equal to the entries held, reissue within the bound
rob                   Commit of held uops only, oldest first and in age       smtbmc
                      order, never of a cut uop, and no dispatch over a held  bitwuzla
                      uop
rob_reuse             The same but for the two of age order, with the         smtbmc
                      invariants of section 10.5 but for those on ages        bitwuzla
====================  ======================================================  ===========

10.2 Neighborhood
-----------------

The neighborhood is left free but for the port rules of the Dschubba-SMT
Interface Specification, which each proof top states as assumptions. In
rename_isolation every input of dsc_rename is free. In the other rename proofs
but rename_threads only thread 0 carries traffic, because rename_isolation
shows that the threads do not reach each other's state in dsc_rename. Their
rules are these:

* a bundle holds one or two lanes, its pop counts match its destinations, and
  every register is one of x0, x1, x2 or f0,
* a trace line of one to three slots is chosen when it starts, its last-writer
  bits are computed by the wrapper from the whole line, and it is delivered in
  order until it ends or a repair or flush of the thread cuts it,
* a decode group ends at its only control transfer,
* a resolution names a branch that had left R3 before the cycle of its lane
  of cycle 0, is still in flight and is unresolved, with the age and
  checkpoint reference it left R3 with,
* the resolution lane is the one registered at the engine boundary, and the
  lane of cycle 0 is given with it.

rename_serial has no commits and no walks, and every resolution names a branch
that holds a checkpoint. Its flushes are free within two more rules: an
accepted mispredict comes with its partial flush in the same cycle, and every
other flush squashes the whole thread.

In rename_partition, rename_threads and the walk covers dsc_rename runs with
dsc_rob at the reduced size of 4 rows of 4 entries. dsc_rob makes every flush
and drives the walk read-out, the released tags, the commit heads and the
architectural maps from its own state. The wrapper drives the ports of dsc_rob
that come from outside the two units, with these rules:

* dispatch writes each bundle that leaves R3 outside its thread's flush cycle,
  into the thread's tail row and then into a row that is neither held nor
  being released, with consecutive ages that a partial flush hands out again,
* each thread holds at most 3 of the 4 rows, as its ROB cap allows,
* a completion on any of the 13 lanes names a held uop of its thread that has
  not completed since its write, with or without an exception, and two lanes
  never name one uop,
* a late wakeup names a held register writer of its thread that has had none
  since its write, with the age and tag it was dispatched with, before or after
  its completion, and two lanes never name one uop,
* the poison of each completion is free, and so are both poison masks, but no
  bit is cleared and cancelled in one cycle, so a completion that meets the
  cancel mask is dropped and can come again,
* a resolution of cycle 0 names a held branch of its lane's thread that has
  had none since its write, with the age and checkpoint reference it was
  dispatched with, and the branch is still held when the registered lane acts.

A uop is held from its dispatch until it leaves on a commit lane or a flush of
its thread squashes it. The wrapper keeps this state, with each uop's thread,
age, checkpoint reference and branch bit, from the dispatch, commit and flush
ports alone, and reads none of dsc_rob's entries. The masks are not tied to
loads, because no scheduler runs in the proof, which widens the neighborhood.
In rename_partition only thread 0 carries traffic. rename_threads drops that
rule, so both threads dispatch, complete and resolve and share the row pool,
each with its own trace line, but it runs to depth 9 only (known issue
formal-partition-rob).

10.3 Planted Bugs
-----------------

Each proof is shown to fail on a deliberate test bug of its own, listed in
``dv/formal/planted.tsv``. ``make formal-planted`` applies each bug to a copy
of the sources under ``build/formal/planted/<id>/``, never to the design, runs
the job task named in its row there and passes only when the run ends in a
failed assertion. The bugs of sched_bank and of the four induction tasks of
the ROB run in a bounded task of the same properties and assumptions, because
a failed induction step alone is no counterexample, and the bug of
rename_isolation fails in its base case.
rename_threads takes the bug of rename_isolation as its own, in a second row
of the table.
rename_partition has a second bug, ckpt-walk-head, in the head restore of a
walk. At depth 11 it is caught in step 10 by the assertion that no speculative
mapping names a free tag, the cycle in which a walk's map writes are first in
the map, which shows that the depth reaches them. The bugs are given in the
following table.

===================  ================  ============  ===================================
Id                   Proof             Unit          Bug
===================  ================  ============  ===================================
free-release-thread  rename_isolation  dsc_free      A release of one thread is pushed
                                                     onto the free lists of both
free-release-both    rename_threads    dsc_free      The same bug
ckpt-repair-heads    rename_serial     dsc_ckpt      The heads formed for an exit also
                                                     count the slots after it in the
                                                     same bundle
free-flush-head      rename_partition  dsc_free      A full flush sets the allocation
                                                     head to the commit head before this
                                                     cycle's commits
ckpt-walk-head       rename_partition  dsc_ckpt      The allocation head of a walk stays
                                                     at the commit head while the walk
                                                     writes integer registers
sched-issue-once     sched_bank        dsc_sched     A selected entry stays a candidate
sched-reissue        sched_bank        dsc_sched     Younger entries count as ahead in
                                                     select
sched-free-once      sched_bank        dsc_sched     An empty entry counts as leaving
rob-commit-order     rob               dsc_rob       A commit group runs on past an
                                                     uncompleted uop
rob-row-release      rob_reuse         dsc_rob       A row returns to the pool when its
                                                     column 2 commits
rob-write-lanes      rob_ages          dsc_rob       Dispatch writes every lane of a
                                                     bundle, valid or not
rob-group-lanes      rob_group_ages    dsc_rob       The commit stage takes the ids of
                                                     each pair of lanes crossed
rob-commit-thread    rob_order         dsc_rob       The commit port names the ids of
                                                     thread 0's group for either thread
===================  ================  ============  ===================================

10.4 Results
------------

The results are given in the following table. Each row was measured by
``make formal FORMAL_JOBS=1``, which ran the proofs one at a time at nice 5 on
a machine shared with other builds at a load average of 13 to 21, and each
proof alone is made by ``make build/formal/<proof>.result``. The time is the
CPU time of the run as ``prove.sh`` prints it.

====================  ==============================  ===========  ========  ===============
Proof                 Size                            Bound        CPU (s)   Planted bug
====================  ==============================  ===========  ========  ===============
rename_isolation      8 tags a class, 2 threads,      induction          14  caught
                      3 registers, 2 checkpoints
rename_serial         The same, traffic on thread 0   depth 8            39  caught
rename_partition      The same with dsc_rob at 4      depth 11          840  2 caught
                      rows of 4 entries
rename_threads        The same, traffic on both       depth 9           114  caught
                      threads
rename_threads_cover  The same                        cover 9            51  none (cover)
rename_walk           The same, traffic on thread 0   cover 11           59  none (cover)
rename_walk_long      The same                        cover 13           76  none (cover)
sched_bank            One bank of 4 entries, its 3    induction          80  3 caught
                      ports, 4 poison bits
rob                   dsc_rob with 4 rows of 4        depth 6            10  caught
                      entries, resolution and walk
                      lanes idle
rob_reuse             The same                        induction          10  caught
====================  ==============================  ===========  ========  ===============

The 13 proofs of ``make formal``, those of section 10.5 included, took
1,479 s of CPU and 1,780 s of wall time one at a time, of which
rename_partition took 840 s and the twelve others 639 s. Two at a time, as CI
runs them, ``make formal`` took 967 s of wall time and 1,536 s of CPU at a load
average of 8 to 14, and rename_partition (934 s) set its length. Before the neighborhood was widened
and rename_threads and the long walk cover were added, the ten proofs took
868 s of CPU and 1,169 s of wall time two at a time, and rename_partition
alone ran for all of that wall time. An earlier run, before rob_ages was mapped to gates
(section 10.5), took 2,634 s of CPU and 2,425 s of wall time at a load
average of 14 to 70, with rename_partition at 994 s of CPU. rename_partition
took 1,365 s in the last rehearsal of ``.ci/run`` alone on the machine and
1,560 s beside a layout run, so its CPU time varied from 562 to 994 s between
runs at different loads on the earlier neighborhood, and from 788 to 1,560 s on
the present one, whose rename block now also holds the steering announcement
in dsc_rat. The planted bugs of rename_partition
and rename_threads were run one at a time by
``make build/formal/planted/<id>.result``: free-flush-head was caught in step 8
in 138 s of CPU and ckpt-walk-head in step 10 in 433 s, and free-release-both
in step 8 in 168 s, on the neighborhood of section 10.2. The bug of rename_serial was caught again on the same wrapper,
the five bugs of the ROB by their own targets on the present sources, in 14 to
27 s of CPU each, and the bug of rename_isolation on the sources before the
wider neighborhood, which it does not use. The three of sched_bank were caught by
``make formal-planted FORMAL_JOBS=1`` in an earlier round and were not run
again. rename_partition took 1,836 s of wall time in the earlier run and
rob_ages 1,850 s, so ``FORMAL_TIMEOUT`` was raised from 1,800 s to 3,000 s, which lets
a run on a loaded machine end with a verdict. rename_walk reached its covers
after 47 s and spent the rest of its 320 s writing their traces, so it now
writes none (``vcd off``). The time on 2 idle cores was not measured.

Before dsc_rob joined it, rename_partition drove the ROB's ports from a
four-entry buffer in the wrapper, which sent a walk's entries in the cycle
after the start, one cycle sooner than dsc_rob. That proof passed at depth 10
in 252 s of CPU, and there ckpt-walk-head was caught in step 9 in 194 s of
CPU at a load average of 5 to 15. With dsc_rob the proof took 153 s of CPU at
depth 10, where no walk reaches the map, and 1,027 s at depth 11 at a load
average of about 20. At depth 11 step 8 had not ended after 4 minutes with
Yices or 3 minutes with Boolector, against 21 s with Bitwuzla, so both runs
were stopped.

rename_walk is a cover of the rename_partition wrapper at the same depth. It
passes only when a walk's first map write and its last map write each reach
the map within the depth, so a change that moves the walk later fails
``make formal`` rather than leaving the walk outside the proof. Both are
reached in cycle 10: the branch without a checkpoint renames in cycle 3 while
both checkpoints of the thread are held and leaves R3 in cycle 5, its
registered resolution in cycle 7 starts the walk, dsc_rob reads the entries in
cycle 8 and sends them in cycle 9, and the map holds them in cycle 10. A cover
at depth 13 found both writes in cycle 10 and none sooner. A walk read in two
cycles needs more entries before its branch or the dead columns of a cut row.
rename_walk_long covers its last map write at depth 13, and a cover at depth
14 reached it in cycle 12 and none sooner, so that walk lies outside the depth
of rename_partition (section 10.6 and known issue rename_partition-walk).

The ROB's induction of the age order, rob_ages, rob_group_ages and rob_order,
runs in ``make formal`` beside the other proofs (section 10.5).

10.5 Scheduler and ROB Proofs
-----------------------------

The scheduler and ROB proofs run at the reduced configuration of the
specification, section 11.2. Their proof tops are ``dv/formal/dsc_formal_sched.sv``
and ``dv/formal/dsc_formal_rob.sv``. Under ``FORMAL`` each implication of
``dsc_sched_formal_chk`` and ``dsc_rob_formal_chk`` is written out as the single
Boolean expression that the proof reads, and the bank's dispatch rules become
assumptions. In the unit testbenches those rules are checked as assertions.
The ROB's port rules are assumptions of its proof top alone.

The bank's dispatch rules follow the placement in R3. The places of a bundle
are free inputs of the proof top, and the fit rule counts the entries given to
the bundle in D as taken. The fit rule is assumed only in a cycle that places
a bundle, because an assumption on the counts alone would hide a count fault
(the planted bug sched-free-once was not caught while it held in every
cycle).

For an induction the ROB proof top also asserts invariants that tie dsc_rob's
state to the checker's uops in flight, written from the specification,
sections 8 and 11.2:

* each thread's row list runs from its head for its row count, every row in it
  is allocated, owned by the thread and records its own list slot, the
  list's tail is its head plus its count, and the three head rows registered
  for the commit window are the list's rows from its head,
* a row is taken for dispatch exactly while it is allocated or being released,
  never both, and an allocated row lies in its owner's list,
* the tail row is the last row of the list, filled up to its next column, and
  an empty list has its head at column 0,
* an entry of a listed row is valid exactly when it is written, and a held uop
  is exactly an entry written at or after the head or a lane of the commit
  stage, with its thread and an age that counts up from the head in list order,
* the commit stage holds a run of the oldest uops of its thread, in rows being
  released or before the head of the head row.

The invariants are compiled for the induction tasks alone (the define
``DSC_ROB_INDUCTION``). In rob_reuse they are proved by induction, one step
deep, together with every property of ``dsc_rob_formal_chk`` but the two of age
order (a_commit_oldest and a_commit_order), which the job file removes from
that task by name with the invariants on ages. rob_reuse therefore covers a
row's reuse without bound: a commit names a held uop, no uop commits when a
flush cuts it, and dispatch never writes over a held uop. Its planted bug
rob-row-release runs as a bounded proof of the same properties at 6 steps and
is caught in step 5.

The induction of the two properties of age order is split into the three tasks
of the following table, which ``make formal`` runs with the others, the
longest first. Each assumes the invariants that rob_reuse proves on the same
proof top, which is sound because that proof uses none of the invariants on
ages or the properties of age order. The invariant on the entries' ages is
proved with the invariant on the group's ages assumed in every cycle, and the
group's ages with the entries' ages assumed in the cycle before only (the
define ``DSC_ROB_AGES``). Both therefore hold by induction over cycles: the
group's ages of a cycle follow from both invariants in the cycle before, and
the entries' ages then follow as well. rob_ages and rob_group_ages hand the
model to Bitwuzla after Yosys has mapped it to gates (smtbmc ``--syn``), and
rob_order hands it over as words. The CPU times were measured by ``make
formal`` (section 10.4). With the earlier list slots of 6 bits the three took
362, 97 and 23 s by their own targets. Once the slots became 2 bits at this
size rob_ages took 1,004 s in ``make formal`` with the model as words, and a
run with Yices had not ended after 5 minutes. The other engines tried on it
are given in section 8.2.

==============  ===========================================  =========  ========
Task            Asserted, with the invariants assumed        Bound      CPU (s)
==============  ===========================================  =========  ========
rob_ages        Entries' ages, with the group's ages         induction       134
rob_group_ages  Group's ages, with the entries' ages in the  induction        33
                cycle before
rob_order       a_commit_oldest and a_commit_order, with     induction        17
                every invariant
==============  ===========================================  =========  ========

So the age order holds without bound, through a row's reuse, which needs 9
steps (specification, section 11.2). A failed induction step is no
counterexample, so the planted bug of each of the three tasks runs in a
bounded task at 9 steps with the same assertions and assumptions
(ages_planted, group_ages_planted and order_planted). rob-write-lanes is
caught in step 2 by a_ages, rob-group-lanes in step 5 by a_group_ages and
rob-commit-thread in step 6 by a_commit_oldest. Without the bugs the same
tasks passed to those steps (depths 3, 6 and 7) in 15, 26 and 49 s of CPU, run
by SymbiYosys on a copy of the job file, so each counterexample comes from its
bug and not from the assumptions. The planted bug rob-commit-order of rob
shows that the two properties of age order fail on a commit-order fault
without the invariants. It runs at 9 steps, where the counterexample is found
in step 6, one step beyond the depth of rob. With both invariants on ages
asserted in one task, its induction step had not ended after 16 minutes with
Bitwuzla or 10 minutes with Yices, and abc pdr had not converged after 10
minutes.

The bounded task rob runs without the invariants, so it checks the five
properties of ``dsc_rob_formal_chk`` apart from the induction. It stays at 6
steps, short of a row's reuse, because no engine ended its step 6. The runs at
9 steps with the present list slots of 2 bits are given in the following
table. Each ran SymbiYosys on a copy of the job file with the one change, at
nice 5 on the shared machine at load averages of 4 to 17, and was stopped. The
CPU time is the solver's at the stop. Steps 0 to 5 took 6 s of wall time with
Bitwuzla and the model as words, 12 s mapped to gates, 61 s with Boolector and
94 s with Yices, and abc bmc3 passed frame 5 in 2 s.

=============================  =========  ========================================
Engine or setting              CPU (s)    Result
=============================  =========  ========================================
smtbmc bitwuzla                      562  Step 6 open after 10 minutes
smtbmc --syn bitwuzla              1,100  Step 6 open after 20 minutes
smtbmc boolector                     363  Step 6 open after 10 minutes
smtbmc yices                         365  Step 6 open after 10 minutes
abc bmc3                             525  Frame 6 open after 10 minutes
abc pdr                              561  2 of 31 assertions proved, frame 5 open
                                          after 11 minutes
smtbmc --syn bitwuzla, with          496  Step 6 open after 10 minutes
the invariants of rob_reuse
assumed
=============================  =========  ========================================

With the earlier list slots of 6 bits, step 6 had not ended after 10 minutes
with Bitwuzla either, whether the task asserted every property or the two of
age order alone, assumed the invariants that rob_reuse proves, or was first
reduced by Yosys's register optimizations. Every property of rob is proved
without bound all the same, three by rob_reuse and the two of age order by
rob_order with the tasks above, so the bounded task is kept as a cheap check
that rests on none of the invariants.

The checkers run under the simulator in every unit testbench (``make sva``)
as well as under Verilator in the unit tests of section 2. A function called
by a concurrent assertion takes every value it reads as an argument, or the
value is computed in a signal instead. Only the arguments of such a function
are sampled, so the simulator reads its other variables after the clock edge's
updates, while Verilator reads them before.

10.6 Rename Neighborhood and Depth
----------------------------------

The neighborhood of rename_partition was widened one rule at a time toward
the port rules of section 10.2. Each step ran alone through
``dv/formal/prove.sh`` on a copy of the job file, at nice 5 and at most two
proofs at a time, at a load average of 6 to 16. The CPU time of each step at
depth 11 is given in the following table.

=======================================  ========  ====================================
Neighborhood at depth 11                 CPU (s)   Result
=======================================  ========  ====================================
Completions on lanes 0 and 1, poison          531  Passed (the earlier neighborhood)
masks clear, held state, ages and
checkpoints read from dsc_rob's entries
Poison masks and completion poison free       529  Passed
Completions on all 13 lanes                   673  Passed
Held state, ages and checkpoints from         788  Passed, kept in ``make formal``
the ports                                          (923 s in its own target at a
                                                   load average of 15 to 21)
Traffic on both threads                         -  Step 9 took 9 minutes and step 10
                                                   had not ended after 9 more, stopped
=======================================  ========  ====================================

With both threads, steps 0 to 8 took under 2 minutes, so rename_threads runs
that neighborhood to depth 9, which reaches repairs and commits of both
threads but no walk. Its cover, rename_threads_cover, reaches a partial flush
of thread 1 after thread 0 has committed, and a commit of thread 1 after one
of thread 0, within the same depth.

The last map write of a walk read in two cycles is in the map in cycle 12, so
invariant 1 reaches it only at depth 13. rename_partition at depth 13, on the
earlier neighborhood, ended steps 0 to 10 in 11 minutes of wall time, and step
11 was still open 24 minutes later, after 1,793 s of solver CPU, so the run
was stopped. The second attempt is rename_deep (``make formal-long``, outside
CI). It runs the widened wrapper to depth 13 but checks only steps 11 and 12
(``skip 11``), and assumes the assertions of steps 0 to 10, which
rename_partition proves on the same wrapper and sources. Its check that the
assumptions of step 11 can hold had not ended after 21 minutes of wall time
and 1,093 s of solver CPU, at a load average of 16 to 18, so it was stopped
and ``make formal-long`` fails (known issue rename_partition-walk).

The rename block has no induction invariants. An induction of invariant 1
would have to tie each free list to the destination and previous tags of the
ROB's held uops in age order, the checkpoints' maps and heads to the uops
older than their branches, and a running walk to the entries still to be
read, and these invariants have not been written.

======================
11 Gate-Level Runs
======================

The synthesized netlist of the whole engine, at full size, is checked by two
targets outside CI. Both take the netlist that ``make synth`` writes and fail
if it is missing or older than the RTL. Their figures and run times are given
in ``syn/timing.rst``, section 4.5.

``make gate-test`` builds the C++ harness on the netlist with the platform's
cell models and a model of the RAM macro, and runs the top-level suite
``GATE_SUITE`` (top-qsort-sha by default) with its own arguments and seed.
Every committed register write is checked against Spike, and the target fails
on any mismatch. The netlist carries no bound checker, so no assertion is
checked and a suite that expects a checker event cannot be chosen.
top-qsort-sha passes on the netlist of the present sources in 54,084 cycles,
and top-trap-fencei passed on the netlist of earlier sources.

``make gate-reset`` starts the netlist from X in the simulator, with the cell
models less their timing. ``dv/gate/tb_gate_reset.sv`` ties every other input
low, holds both resets for one clock edge (``GATE_RESET_CYCLES``), releases
them and fails if a control output is unknown in any of the 64 cycles that
follow. The control outputs are the valids, readies and enables, the flushes,
the poison masks, pready and pslverr. Payloads are counted but not checked.
The check passes with one reset cycle on the netlists of both builds, and
passed with 5 on a netlist of earlier sources. Released before the first
edge (``GATE_RESET_CYCLES=0``), it failed, which shows that an unknown output
is caught.

No routed netlist has been simulated, because the engine is laid out unit by
unit and no routed netlist of the whole engine exists.
