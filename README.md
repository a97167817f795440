# Dschubba-SMT

Dschubba-SMT is a two-thread SMT rename, schedule and replay engine for an
RV64GC server core. It sits between the core's decoder and its execution
clusters. Hot loops are renamed from a trace cache of pre-renamed bundles while
the decoder sleeps, and the map table is read only for live-ins and written
only for live-outs. The engine is written in SystemVerilog for one clock near
400 MHz on ASAP7. This is release 1.0.

## Block Diagram

```
 trace request                     decode groups (4 uops)
      |                                   |
 +----v-----+   +----------+        +-----v-----+
 |  dsc_tc  |-->| dsc_tsel |<-------+  decoder  |
 | F1  F2   |   |    Q     |        +-----------+
 +----^-----+   +----+-----+
      |              |  bundle (6 uops, one thread)
 +----+-----+   +----v----------------------------+
 | dsc_tfill|   | dsc_rat  dsc_free  dsc_ckpt     |
 +----^-----+   |          R1  R2  R3             |
      |         +----+----------------------------+
      |              |
      |         +----v-----+   +-----------+   +------------+
      +---------+ dsc_disp +-->| dsc_sched +-->| 9 issue    |--> execution
      capture   |    D     |   | dsc_replay|   | ports      |    clusters
                +----+-----+   |     S     |   +------------+
                     |         +-----^-----+
                +----v-----+         |  completion, resolution,
                | dsc_rob  |<--------+  load outcome, late wakeup
                |    C     |--> commit, trap, flush
                +----------+
                dsc_pm: APB registers, counters, power enables
```

## Features

The following table lists the engine's main figures.

| Feature                  | Value                                              |
|--------------------------|----------------------------------------------------|
| Threads                  | 2, with per-thread maps, free lists, checkpoints   |
| Trace cache              | 256 lines of 16 uops, 64 sets of 4 ways, 24 macros |
| Rename and dispatch      | 6 uops a cycle, R2 and R3 in one cycle, so dispatch follows R1 by two cycles, one stage fewer than the requirements' three rename stages and one dispatch stage |
| Decode path              | 4 uops a cycle                                     |
| Physical registers       | 256 integer, 192 FP                                |
| Checkpoints              | 16 per thread                                      |
| Reorder buffer           | 224 entries as 56 rows of 4, shared                |
| Scheduler                | 4 banks of 24 entries, 9 issue ports               |
| Load replay              | 16-bit poison vector, 3-cycle load shadow          |
| Registers                | 32-bit APB, per-thread caps and 64-bit counters    |

Two builds come from one set of sources: `smt2` is the full engine, and `lite`
omits the trace cache, the fill unit and their ports.

## Layout

| Folder     | Contents                                                    |
|------------|-------------------------------------------------------------|
| rtl/       | RTL, file lists `dsc_smt2.f`, `dsc_lite.f`, checkers `dsc_chk.f` |
| dv/        | Unit testbenches, C++ harness, test programs, models, mutants |
| doc/       | Specification, interface, design review, verification plan  |
| include/   | Register header `dsc_regs.h`                                |
| syn/       | Constraints and layout settings                             |
| tools/     | Synthesis, layout, simulation and equivalence commands      |

The tool flow and tool versions are described in `tools/README.rst`.

## Use

| Command                        | Does                                                   |
|--------------------------------|--------------------------------------------------------|
| `make lint VARIANT=smt2`       | Lint with Verilator `-Wall` and slang                  |
| `make elab VARIANT=smt2`       | Synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make test VARIANT=smt2`       | Unit tests, harness tests and the top-level suites, ending with `N passed, N failed` |
| `make test VARIANT=lite`       | The top-level suites of the lite build (the unit tests do not depend on the build) |
| `make model`                   | Murphi models of the replay protocol (outside CI)      |
| `make coverage`                | Line, branch and cover-point coverage of the instrumented test runs of both builds (`make test COVERAGE=1`; which suites run instrumented is given in `doc/verification.rst`, section 8) |
| `make formal`                  | Proofs of the invariants at the reduced configuration, each with its depth or induction |
| `make formal-planted`          | Deliberate test bugs applied to copies, each of which its proof must catch (outside CI) |
| `make formal-long`             | The register partition in the two cycles after the depth of `make formal`, which a walk read in two cycles needs (outside CI, does not end, see `dv/known_issues.txt`) |
| `make mutants`                 | Deliberate one-line faults applied to copies, each run against its test |
| `make synth`, `make pnr`       | Synthesis of the whole engine at full size in both builds, and layout unit by unit (outside CI, see `syn/timing.rst`) |
| `make pnr-signoff`             | The sign-off figures of the layouts in place, each corner timed with its own port clock latency |
| `make gate-test`, `make gate-reset` | The synthesized netlist of the whole engine in a top-level suite against Spike, and started from X with its control outputs checked after reset (outside CI, after `make synth`) |
| `.ci/run`                      | Installs what it uses, then lint, elab, the tests of both builds with coverage and the proofs, the coverage report and the mutants |

## Status and Results

Every unit is built, each with its checker module and its own testbench, and
the two builds lint, elaborate and run under the C++ harness, with every
committed register write checked against Spike. Mispredict recovery (one-cycle
repair, walk and partial flush), load misses with selective replay and the
caps run at the top level in both builds, and the customer's corner cases in
the builds that hold their units (the trace-cache cases in smt2 only). The
resolution lanes are registered at the engine's boundary, and a load's cancel
is matched against the scheduler a cycle before it acts. Line, branch and
cover-point coverage is collected from the test runs of both builds, and the
invariants are proved at a reduced size, the ROB's commit order by induction
and the register partition through a walk read in one cycle
(`doc/verification.rst`, sections 9 and 10). The synthesized netlist of the
whole engine passes a top-level suite against Spike and leaves reset with
every control output known. The
suites that still fail, every target not yet met and every weakness found are
listed in `dv/known_issues.txt`, which `doc/verification.rst` includes. The
state of each feature is given in section "Implementation Status" of
`doc/specification.rst`.

The following results were measured, each by the make target named.

| Result                                                 | Figure                                   | Measured by                        |
|--------------------------------------------------------|------------------------------------------|------------------------------------|
| Rename over both threads, trace-resident 9 to 24-uop loops | 6.00 uops a cycle on every loop (target 5.0) | `make top-rate-loop9` to `top-rate-loop24` |
| Rename over both threads, three branches a trace, indirect jump | 5.33 and 6.00 uops a cycle        | `make top-rate-branch3`, `top-rate-indirect` |
| Rename over both threads, 5-uop loop (one branch a cycle) | 4.998 uops a cycle (target 5.0, missed; one branch port bounds it at 5.0) | `make top-rate-loop5` |
| Map reads per trace-path uop, rate suites              | 0.27 to 0.44 on the loops, 0.63 with three branches a trace and with an indirect jump (target 0.7 at most) | `make top-rate-loop<N>`, `top-rate-branch3`, `top-rate-indirect` |
| Map reads per trace-path uop, divide-chain program     | 0.785 (target 0.7 at most, missed)       | `make top-comparators`             |
| Trace-cache hit fraction in the rate windows           | 1.000                                    | `make top-rate-loop<N>`            |
| Comparators enabled, scheduler half full (64 of 96)    | 11.1% smt2 (target under 40%)            | `make top-comparators`             |
| Repair latency, single trace-exit repairs with a checkpoint, suites that meet it | 2 cycles (target 2) in every repair checked at the ports: 1,454 of top-repair, 2,004 of top-repair-bound, 678 of top-repair-wrong-path, 939 of top-repair-wrong-path-tags, 245 of top-repair-bank-share, 1,858 of top-repair-pairs and 807 of top-qsort-sha | `make top-<suite>` (smt2) |
| Repair latency, single trace-exit repairs with a checkpoint, suites that miss it | missed in 13 of 1,319 (top-cancel-squash: 10 held by the wrong path on banks 0 and 1, 3 back-end stalls), 64 of 3,772 (top-recovery-walk: 5 held by the wrong path on ROB rows, 59 stalls on the ROB cap) and 173 of 12,484 (top-corner-simultaneous-walk: 12 held by the wrong path on ROB rows, 161 stalls on the ROB cap); held by the wrong path, besides stalls, also in top-corner-first-exit (216 of 1,945, 213 on the scheduler cap), top-recovery-long-2 (16 of 5,028), top-branchy (8 of 4,219), top-walk-older-mispredict (6 of 4,191), top-replay-random-4, top-replay-random-6 and top-replay-branch (2 each), top-recovery-random-3, top-recovery-random-5 and top-lsq-customer (1 each); each of these suites fails on the misses held by the wrong path and is listed in `dv/known_issues.txt` | `make top-<suite>` (smt2) |
| Other thread's rename rate during repairs              | 116.8% of its rate outside them (target 90%) | `make top-repair`              |
| Repair latency when both threads resolve in one cycle  | thread 0 in 2 cycles and thread 1 in 3 in all 88 and 89 checked pairs of top-repair-pairs (target 2, missed for thread 1; specified 3); top-corner-simultaneous-walk misses 2 of 452 first and 2 of 457 second threads, all stalls on the ROB cap | `make top-repair-pairs`, `make top-corner-simultaneous-walk` |
| Walk rate with the checkpoints exhausted               | 5.85 ROB entries and 5.80 uops a cycle over 15 walks, each in 2 + ceil(n/6) cycles (specified 6) | `make top-recovery-walk` |
| Thread 1's issue rate with thread 0 demoted, and without the throttle | 3.02 and 2.88 uops a cycle | `make top-replay-throttle`      |
| Line and branch coverage of the shipped RTL, both builds' instrumented test runs | 100.0% of lines and 98.7% of branches, every unit and the package at 95.4% or more, every cover point reached (target 90%) | `make coverage` |
| Time of `.ci/run` on a clean clone with an empty home, 8 cores | 2,311 s in a rehearsal of the present sources alone on the machine (aim 1,800 s, missed; 2,875 s beside a layout run, 2,044 s, 1,515 s and 1,387 s in rehearsals of earlier sources), 196 passed, none failed, the suites of `dv/known_issues.txt` run and counted apart | `.ci/run` |
| Replay models, pipeline and messages                   | 617,522 and 1,830,839 states, no error   | `make model`                       |
| Whole engine, synthesis before layout at 2.5 ns, resets timed | smt2 +82.8 ps, layout estimate +236 ps, 1,490,172 cells; lite +106.6 ps, +255 ps, 961,168 cells (target 0 ps or more, met) | `make synth` |
| Synthesis of the units at 2.5 ns, resets timed        | every unit and both grouping blocks meet it, the back-end block by the least (+79.8 ps) and dsc_tfill among the units (+113.9 ps); figures in `syn/timing.rst`, section 2 | `make synth SYNTH_TOP=<unit> NPROC=2` (dsc_rob with `VARIANT=lite`) |
| Synthesized netlist of the whole engine, full size     | top-qsort-sha passed on the netlist of the present sources, 189,862 commits against Spike in 54,084 cycles; every control output known from the first cycle after a one-edge reset from X, in both builds | `make gate-test`, `make gate-reset` |
| Layout of the units at both corners, 2.5 ns            | 12 of 12 layouts pass on the present sources, the eleven units of the smt2 build and the lite build's dsc_pm, routed with no fault, timed with each corner's own port clock latency, every data port with both delays, no unconstrained endpoint and no loaded net without parasitics, and proved equal to their RTL (dsc_rob, dsc_disp and dsc_sched at the reduced size of the proofs); least setup +144.6 ps at WC (dsc_pm), least hold +9.2 ps at BC (dsc_tsel); 97 minutes after a plain `make synth` | `make pnr`, `make pnr-<unit>`, `make pnr-signoff` |
| Full-size layout of the reduced units                  | dsc_rob routed and timed with its entry array kept apart, but its proof in two parts undecided; dsc_disp routed at 291,361 cells with no fault on the sources of commit 9937f17, -6.2 ps of setup at WC, proof undecided at the memory budget (-575.9 ps before the ready table read moved to R3); dsc_sched split at its banks on the sources before the reset left its select, routed and proved with four bank macros but -997.2 ps at WC through one bank's select and another's wakeup, the bank alone -94.7 ps; as kept modules stopped at the 7 GB limit in the timing repair after global routing, -1,092 ps on the flow's timer | `make pnr-<unit> DSC_SMALL_UNITS=...`, `make pnr-dsc_sched_bank`, `make synth SYNTH_TOP=<unit>` |

Release 1.0 holds every feature of the requirements, and its known issues hold
no data corruption, no hang and no missing feature. It is released with the
misses that `dv/known_issues.txt` lists with their figures after two attempts
at each: three units are laid out only at reduced sizes, and the rename rate
of a 5-uop loop, the map reads of a divide-chain program, the walk rate and the
repair latency of some repairs miss their targets.

The whole engine meets 2.5 ns in synthesis before layout in both builds, and so
does every unit alone (`syn/timing.rst`, section 2). The engine is laid out unit
by unit. The top level and the rename and back-end blocks only connect units,
so the eleven units hold all of its logic. dsc_rob, dsc_disp and dsc_sched are
laid out at the reduced sizes of the proofs,
because none of them passes at full size on the shared machine. Of the lite
build only the power monitor differs from the smt2 build's units, so `make
pnr` lays out that unit alone for it. At full size the proof of dsc_rob was
not decided, dsc_disp, routed on earlier sources, missed setup by 6.2 ps and
its proof was not decided, and dsc_sched, split at its banks on earlier
sources, missed setup by about 1 ns on the loop from one bank's select through
a wake bus into another bank's operands (see `syn/timing.rst`, section 4.2).
