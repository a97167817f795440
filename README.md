# Dschubba-SMT

Dschubba-SMT is a two-thread SMT rename, schedule and replay engine for an
RV64GC server core. It sits between the core's decoder and its execution
clusters. Hot loops are renamed from a trace cache of pre-renamed bundles while
the decoder sleeps, and the map table is read only for live-ins and written
only for live-outs. The engine is written in SystemVerilog for one clock near
400 MHz on ASAP7.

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
| Rename                   | 6 uops a cycle, stages R1 to R3                    |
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
| `make test VARIANT=smt2`       | Unit and top-level tests that exist, ending with `N passed, N failed` |
| `make model`                   | Murphi models of the replay protocol (outside CI)      |
| `make mutants`                 | Deliberate one-line faults applied to copies, each run against its test |
| `.ci/run`                      | Installs what it uses, then lint, elab and test of both builds |

## Status and Results

Every unit is built, each with its checker module and its own testbench, and
the two builds lint and elaborate as a whole. The top level runs under the C++
harness, where several suites still fail; they are listed in the known issues
of `doc/verification.rst`, with every target not yet met. The state of each
feature is given in section "Implementation Status" of `doc/specification.rst`.

The following results were measured, each by the make target named.

| Result                                             | Figure                          | Measured by                      |
|----------------------------------------------------|---------------------------------|----------------------------------|
| Rename of one thread, rename block alone           | 6.00 uops a cycle               | `make test-dsc_rat`              |
| Bundles of one thread from 16-uop and 9-uop lines  | 5.90 to 5.98 uops a cycle       | `make test-dsc_tsel`             |
| Rename over both threads, trace-resident 9-uop loop | 5.78 uops a cycle (target 5.0)  | `make top-rate-loop9`            |
| Rename over both threads, trace-resident 5-uop loop | 5.00 uops a cycle (target 5.0)  | `make top-rate-loop5`            |
| Map reads per trace-path uop, 9-uop loop           | 0.43 (target 0.7 at most)       | `make top-rate-loop9`            |
| qsort and sha against Spike, no mispredicts        | every commit matches            | `make top-qsort-sha-exact`       |
| Replay models, pipeline and messages               | 617,522 and 1,830,839 states, no error | `make model`              |
| Synthesis estimates of the units at 2.5 ns         | `syn/timing.rst`                | `make synth SYNTH_TOP=<unit>`    |
| Layout of dsc_pm at both corners                   | routed, no DRC error, setup +438 ps, hold +1 ps | `make pnr PNR_TOP=dsc_pm` |

The rename rate of the 13, 16 and 24-uop loops (4.53 to 4.96 uops a cycle),
the repair latency and the comparator fraction with the scheduler half full
are not yet met or not yet measured, and runs with mispredicts still fail (see
the known issues). Timing at 2.5 ns is not yet closed before
layout in several units, and the whole engine has not been placed and routed.
