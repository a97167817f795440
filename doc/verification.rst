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
with replay, and the ROB) also have a testbench of their own, written by an
engineer who has not read their RTL. At the top level a C++ harness plays the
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
``make test-<name>``.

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
                 policies, caps, resource reservation, repair priority
dsc_rat          The rename block against a serial-rename model: decode
                 groups, trace bundles across a line boundary, flushes,
                 one-cycle repair, six uops a cycle
dsc_free         Six pops and six pushes a cycle per class, the partition of
                 free, mapped and awaiting-release tags every cycle, flushes
dsc_ckpt         Capture, coverage, exits resolving out of order, freeing
                 exactly once, all 16 free when a thread drains, repair
dsc_disp         Steering, ROB rows, ready table with poison, dispatch
                 meeting a broadcast, LSQ credits
dsc_sched        Back-to-back ALU issue, mixed latencies on one port,
                 oldest-first select, squash by age, gated idle banks
dsc_replay       Poison bit allocation and clear, resolution filter, replay
                 counting and demotion
dsc_rob          Traps at every position of a commit group, release bypass,
                 serializing flush, partial flush at repair, walks, full ROB with
                 partial rows, alternation, rst_n in mid-traffic
dsc_pm           Reset value and access of every register, counters and the
                 high-word latch, caps below occupancy, presetn alone and
                 rst_n alone with an access in the first cycle after each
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

=================  =========================================================
Suite              What it checks
=================  =========================================================
qsort-sha-exact    qsort and sha against Spike with no mispredicts
qsort-sha          The customer's command line, both threads against Spike
trap-fencei        Traps with ecall and illegal instructions, a trap in the
                   middle of a straight run, fence.i with modified code
rvc-fp             Compressed code and FP kernels in several rounding modes
branchy            Data-dependent branches and indirect jumps, checkpoint
                   exhaustion
random-0 to -15    Random harness timing and stalls, wrong-path rates of 0,
                   0.02, 0.06 and 0.15, random initial state
reset-rst          rst_n alone in mid-traffic, an access in the first cycle
reset-preset       presetn alone in mid-traffic, an access in the first cycle
caps               A thread held at a small cap while the other runs
decode-only        The decode path alone
trace-off          Trace path disabled by register
slow-decode        Hits alternating with misses behind a slow decoder
rate-loopN         Rename rate and map reads on trace-resident loops
repair             Repair latency per event with the other thread running
=================  =========================================================

Besides the Spike comparison, the harness holds the transaction-level
reference model of the engine. It checks that each issued source tag names the
newest older producer of its register, that a destination tag is in its
thread's share and held by no other uop in flight, that the committed map never
maps one tag twice, and that each uop completes and retires once, in program
order, on the correct path only, with precise traps. The free lists are not
visible at the ports, so the partition of free, mapped and awaiting-release
tags is checked by the rename tests and the free-list checker instead.

=================
4 Review Cases
=================

Each case of ``doc/design_review.rst`` is covered as the following table
shows. A case marked planned has no test yet.

=====  =================================================  =================
Case   Test                                               State
=====  =================================================  =================
1      dsc_disp stale ready bit; sched_tb                 run
       dispatch_bcast; replay pipeline model
2      dsc_sched multiply killed at t+6; sched_tb         run
       cancel_reserved; replay pipeline model
3      Top-level load miss feeding a branch that          planned
       mispredicts out of its trace
4      dsc_sched and sched_tb pointer chasing; replay     run
       models
5      dsc_ckpt out-of-order exits, free count check      run
6      reset-rst and reset-preset suites                  run, failing
7      dsc_tc request ready with a thread at its cap      run
8      dsc_tc hit while a decode block is outstanding;    run
       slow-decode suite
9      dsc_rat line-boundary bundles; rate-loopN suites   run, all but loop5
                                                          passing
10     dsc_sched mixed latencies on one port              run
11     dsc_ckpt and dsc_rob repair and walk; repair       run, suite
       suite, simultaneous resolutions                    failing
12     dsc_rob full ROB with partial rows                 run
13     dsc_tc tag compare with context; top-level two     unit run,
       address spaces and sfence.vma                      top planned
14     dsc_tsel tight resources; caps suite               run, suite
                                                          failing
15     dsc_sched fill seven cycles after select;          run
       sched_tb late_wake_seven; port assertion; models
16     Port assertion of the four-cycle minimum; replay   run
       model variants
17     dsc_tfill block cut by a mispredict is dropped     run
=====  =================================================  =================

The counterexamples of the replay models are directed unit tests of
dsc_sched, dsc_replay and dsc_disp: a late wakeup seven cycles after select, a
multiply whose broadcast due in the cancel cycle is killed, a consumer reading
a stale ready bit, a load dropped in a missed load's shadow freeing its bit in
the cancel cycle, and pointer chasing with misses and conflicts. The branch
resolving in the cancel cycle is excluded by the port assertion of the
four-cycle minimum, and a top-level test of it is planned.

=================
5 Cover Points
=================

The following events must each be reached by the suites. They are written as
``cover property`` statements in the checkers.

- A bundle that spans a line boundary, with a second-line live-in read from a
  first-line live-out.
- A bundle ended early by the 12 live-in limit.
- Two checkpoints taken for one thread in one cycle.
- A repair at each exit 0 to 3, and a repair with no checkpoint free.
- A trap at each position 0 to 5 of a commit group.
- A dispatch in the cycle of a broadcast of one of its sources.
- A port whose reservation masks a candidate.
- A lookup meeting a fill write on one way, and an invalidate meeting a fill
  write.
- Both threads resolving in one cycle.
- A thread at its ROB cap and at its scheduler cap.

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
