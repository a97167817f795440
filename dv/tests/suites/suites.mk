# =============================================================================
# suites.mk : top-level suites of the engine in its neighborhood
# =============================================================================

TOP_RUN_DIR      := build/test/top_$(VARIANT)
TOP_RUN          := ./$(TOP_BIN) --spike-binary $(SPIKE) --quiet --max-cycles 1000000
TOP_RANDOM_INIT  := +verilator+rand+reset+2

# $(call top_suite,NAME,ARGUMENTS,SEED), whose arguments and seed are kept for
# the gate-level run
define top_suite
.PHONY: top-$(1)
top-$(1): top-locked-build
	@mkdir -p $(TOP_RUN_DIR)
	@$(TOP_RUN) $(2) $(TOP_RANDOM_INIT) +verilator+seed+$(3) $(call coverage_file,top/$(1)) \
	  > $(TOP_RUN_DIR)/$(1).log 2>&1; \
	  status=$$$$?; grep -E '^(ERROR|FAIL)' $(TOP_RUN_DIR)/$(1).log | head -20; \
	  tail -n 1 $(TOP_RUN_DIR)/$(1).log; exit $$$$status
TOP_SUITES += top-$(1)
TOP_SUITE_ARGS.$(1) := $(2)
TOP_SUITE_SEED.$(1) := $(3)
endef

P := prog
TOP_SUITES :=

# the longest suites, longest first
TOP_LONG_SUITES := top-corner-simultaneous-walk top-branchy top-recovery-walk top-recovery-long-2 \
                   top-recovery-long-1 top-replay-throttle top-caps top-replay-chase top-recovery-random-9 \
                   top-replay-branch top-cancel-squash top-replay-shadow

# -----------------------------------------------------------------------------
# Both builds
# -----------------------------------------------------------------------------

# directed programs, one per thread, against the simulator without load misses,
# which the lsq and replay suites add
$(eval $(call top_suite,qsort-sha-exact,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --spike --seed 7 --mispredict 0,7))
$(eval $(call top_suite,qsort-sha,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --spike --seed 7 --mispredict 0.06,7))
$(eval $(call top_suite,trap-fencei,--t0 $(P)/trap.elf --t1 $(P)/fencei.elf --spike --seed 3 --mispredict 0.02,3))
$(eval $(call top_suite,rvc-fp,--t0 $(P)/rvc.elf --t1 $(P)/fp.elf --spike --seed 4,4))
$(eval $(call top_suite,branchy,--t0 $(P)/branchy-700.elf --t1 $(P)/loop9.elf --spike --seed 5 --branchy --expect-walks --mispredict 0.15,5))

# fixed seeds: random timing, wrong-path rates, random initial state
$(eval $(call top_suite,random-0,--t0 $(P)/sha.elf --t1 $(P)/qsort.elf --spike --seed 11 --mispredict 0 --stall 0.15,11))
$(eval $(call top_suite,random-2,--t0 $(P)/qsort.elf --t1 $(P)/branchy-1000.elf --spike --seed 12 --mispredict 0.02 --stall 0.25 \
  --expect-event mispredict-beside-notice,12))
$(eval $(call top_suite,random-6,--t0 $(P)/fp.elf --t1 $(P)/sha.elf --spike --seed 13 --mispredict 0.06 --stall 0.3,13))
$(eval $(call top_suite,random-15,--t0 $(P)/trap.elf --t1 $(P)/rvc.elf --spike --seed 14 --mispredict 0.15 --stall 0.2,14))
# a trap at the last position of a commit group
$(eval $(call top_suite,random-trap,--t0 $(P)/trap.elf --t1 $(P)/rvc.elf --spike --seed 115 --mispredict 0.15 --stall 0.2,115))

# each reset alone in mid-traffic, then an access in its first cycle
$(eval $(call top_suite,reset-rst,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --spike --seed 21 --mispredict 0.06 --reset-at 4000,21))
# commits and a trace request in the last cycle before rst_n, whose count
# falls in the reset and is held (at this seed's timing)
$(eval $(call top_suite,reset-rst-2,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --spike --seed 4 --mispredict 0.06 --reset-at 4000,4))
$(eval $(call top_suite,reset-preset,--t0 $(P)/sha.elf --t1 $(P)/qsort.elf --spike --seed 22 --mispredict 0.06 --preset-at 4000,22))

# a thread held at a small cap must not stop the other (second review case 2)
$(eval $(call top_suite,caps,--t0 $(P)/sha.elf --t1 $(P)/qsort.elf --spike --seed 23 --rob-cap0 2 --sched-cap0 6,23))

# thread 0 at the register maximum of both caps, a divide chain at its ROB head
# while its rows fill, must not stop thread 1
$(eval $(call top_suite,caps-full,--t0 $(P)/robfill.elf --t1 $(P)/qsort.elf --spike --seed 24 --divide-latency 100 \
  --rob-cap0 63 --sched-cap0 127 --measure-from 2000 --measure-cycles 8000 --expect-rows0 29 --expect-commits1 1,24))

# comparators enabled with the scheduler at least half full: divide chains
# behind a 24-cycle divider hold their dependents waiting, while independent
# uops keep the buses driven
$(eval $(call top_suite,comparators,--t0 $(P)/chains.elf --t1 $(P)/chains.elf --spike --seed 45 --mispredict 0 \
  --divide-latency 24 --measure-from 2000 --measure-cycles 6000 --expect-occupancy 48 --expect-comparators 40,45))

# full flushes by traps and serializing commits, each with four or more uops
# of its thread waiting in every bank: both threads loaded, then thread 0
# alone, and the same with the threads swapped so that thread 1 runs alone
FULL_FLUSH := --spike --mispredict 0 --divide-latency 30 --expect-corner full-flush-loaded \
              --expect-corner full-flush-both --expect-corner full-flush-alone
$(eval $(call top_suite,full-flush,--t0 $(P)/flushfill.elf --t1 $(P)/flushfill-short.elf --seed 71 $(FULL_FLUSH),71))
$(eval $(call top_suite,full-flush-swap,--t0 $(P)/flushfill-short.elf --t1 $(P)/flushfill.elf --seed 72 $(FULL_FLUSH),72))

# -----------------------------------------------------------------------------
# Full build only
# -----------------------------------------------------------------------------

ifeq ($(VARIANT),smt2)
$(eval $(call top_suite,decode-only,--t0 $(P)/qsort.elf --t1 $(P)/rvc.elf --spike --seed 31 --decode-only,31))
$(eval $(call top_suite,trace-off,--t0 $(P)/sha.elf --t1 $(P)/loop13.elf --spike --seed 32 --trace-off,32))

# the trace path turned off while both threads hit on resident loops and both
# decode enables are low, then on again after 16 cycles, four times
$(eval $(call top_suite,trace-off-idle,--t0 $(P)/loop9.elf --t1 $(P)/loop9.elf --spike --seed 91 --mispredict 0 --trace-off-idle 4,91))

# hits alternating with misses behind a slow decoder (review finding 8)
$(eval $(call top_suite,slow-decode,--t0 $(P)/branchy-1000.elf --t1 $(P)/qsort.elf --spike --seed 33 --decode-delay 9 --mispredict 0.02 \
  --expect-event mispredict-beside-notice,33))

# rename rate and map reads on trace-resident loops, both threads (review finding 9)
# The window lies inside the loop under test, after its traces are resident,
# and no decode group may be taken in it. loop5 holds one branch in five uops
# and I3 takes one control transfer a cycle, so 5.0 is the most it can reach.
TOP_MEASURE := --seed 41 --mispredict 0 --measure-from 2500 --measure-cycles 2000 \
               --expect-rename-rate 5.0 --expect-map-reads 0.7 --expect-no-decode
$(foreach body,5 9 13 16 24,$(eval $(call top_suite,rate-loop$(body),--t0 $(P)/loop$(body).elf --t1 $(P)/loop$(body).elf $(TOP_MEASURE),41)))

# loop shapes: three conditional branches in every 16-uop trace, and a trace
# that ends in an indirect jump taken through a table
$(eval $(call top_suite,rate-branch3,--t0 $(P)/branch3.elf --t1 $(P)/branch3.elf --spike $(TOP_MEASURE),41))
$(eval $(call top_suite,rate-indirect,--t0 $(P)/indirect.elf --t1 $(P)/indirect.elf --spike $(TOP_MEASURE),41))
endif

# -----------------------------------------------------------------------------
# Mispredict recovery
# -----------------------------------------------------------------------------

# the customer's command line with load misses off, kept beside lsq-customer
# which runs it with them on
$(eval $(call top_suite,customer,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --seed 7 --mispredict 0.06 --l1miss 0 --spike,7))

# fixed seeds with stalls, wrong-path rates from 0.02 to 0.25, every program
$(eval $(call top_suite,recovery-random-1,--t0 $(P)/qsort.elf --t1 $(P)/loop5.elf --spike --seed 101 --mispredict 0.02 --stall 0.1,101))
$(eval $(call top_suite,recovery-random-2,--t0 $(P)/sha.elf --t1 $(P)/loop9.elf --spike --seed 102 --mispredict 0.04 --stall 0.2,102))
$(eval $(call top_suite,recovery-random-3,--t0 $(P)/fp.elf --t1 $(P)/loop13.elf --spike --seed 103 --mispredict 0.06 --stall 0.15,103))
$(eval $(call top_suite,recovery-random-4,--t0 $(P)/branchy-1000.elf --t1 $(P)/loop24.elf --spike --seed 104 --mispredict 0.08 --stall 0.25 \
  --expect-event mispredict-beside-notice,104))
$(eval $(call top_suite,recovery-random-5,--t0 $(P)/trap.elf --t1 $(P)/firstexit.elf --spike --seed 105 --mispredict 0.10 --stall 0.1,105))
$(eval $(call top_suite,recovery-random-6,--t0 $(P)/fencei.elf --t1 $(P)/trapmid.elf --spike --seed 106 --mispredict 0.12 --stall 0.2,106))
$(eval $(call top_suite,recovery-random-7,--t0 $(P)/rvc.elf --t1 $(P)/asid.elf --spike --seed 107 --mispredict 0.15 --stall 0.3,107))
$(eval $(call top_suite,recovery-random-8,--t0 $(P)/fencefill.elf --t1 $(P)/loop16.elf --spike --seed 108 --mispredict 0.20 --stall 0.15,108))
$(eval $(call top_suite,recovery-random-9,--t0 $(P)/longmix-3.elf --t1 $(P)/repairloop-3000.elf --spike --seed 109 --mispredict 0.25 --stall 0.2 \
  --expect-event mispredict-beside-notice,109))

# long runs of over 200,000 cycles, both threads busy throughout; the second
# in the full build only
$(eval $(call top_suite,recovery-long-1,--t0 $(P)/longmix.elf --t1 $(P)/longmix.elf --spike --seed 111 --mispredict 0.06 --stall 0.1,111))
ifeq ($(VARIANT),smt2)
$(eval $(call top_suite,recovery-long-2,--t0 $(P)/longmix-1.elf --t1 $(P)/repairloop-3000.elf --spike --seed 112 --mispredict 0.15 --stall 0.2 --branchy --expect-walks,112))
endif

# checkpoints exhausted: walks counted and sampled
$(eval $(call top_suite,recovery-walk,--t0 $(P)/branchy-700.elf --t1 $(P)/loop9.elf --spike --seed 51 --branchy --expect-walks --mispredict 0.15 --repair-probe,51))

# both threads mispredicting in one cycle, one of them mid-walk, aimed by an
# older mispredict of the walking thread that waits for one of the other
$(eval $(call top_suite,corner-simultaneous-walk,--t0 $(P)/branchy-1000.elf --t1 $(P)/branchy-1000.elf --spike --seed 63 --branchy --expect-walks --mispredict 0.2 --pair-resolutions --older-mid-walk --expect-corner simultaneous-walk,63))

# an older mispredict of the walking thread presented in the walk's middle,
# counted by its partial flush
$(eval $(call top_suite,walk-older-mispredict,--t0 $(P)/branchy-700.elf --t1 $(P)/loop9.elf --spike --seed 66 --branchy --expect-walks --mispredict 0.15 \
  --older-mid-walk --expect-corner older-mid-walk,66))
TOP_LONG_SUITES += top-walk-older-mispredict

ifeq ($(VARIANT),smt2)
# repair latency and the other thread's rate, both threads on one-trace loops
$(eval $(call top_suite,repair,--t0 $(P)/repairloop.elf --t1 $(P)/repairloop.elf --spike --seed 42 --mispredict 0.06 --repair-probe --expect-repair-latency 2 --min-repair-samples 100 --expect-other-rate 0.9 --expect-event repair-bound,42))

# an exit at a trace's first branch while its later bundles wait behind a
# small scheduler cap
$(eval $(call top_suite,corner-first-exit,--t0 $(P)/firstexit.elf --t1 $(P)/loop9.elf --spike --seed 61 --mispredict 0.2 --sched-cap0 8 --expect-corner first-exit,61))

# load faults in mid-trace after later trace uops completed
$(eval $(call top_suite,corner-trap-mid-trace,--t0 $(P)/trapmid.elf --t1 $(P)/loop9.elf --spike --seed 63 --mispredict 0 --expect-corner trap-mid-trace,63))

# fence.i meeting an F2 read and an install notice
$(eval $(call top_suite,corner-fencei-fill,--t0 $(P)/fencefill.elf --t1 $(P)/loop24.elf --spike --seed 64 --mispredict 0 --expect-corner fencei-read-fill,64))

# two address spaces at the same PCs with sfence.vma between, paired resolutions
$(eval $(call top_suite,corner-asid,--t0 $(P)/asid.elf --t1 $(P)/asid.elf --spike --seed 65 --mispredict 0.06 --asid-switch --pair-resolutions --expect-corner asid-same-pc --expect-corner simultaneous,65))
endif

# -----------------------------------------------------------------------------
# Far control transfers, both builds
# -----------------------------------------------------------------------------

# a call, a jump ahead and a jump back of 960 KiB every pass
$(eval $(call top_suite,far-jump,--t0 $(P)/farjump.elf --t1 $(P)/sha.elf --spike --seed 51,51))

# -----------------------------------------------------------------------------
# Load misses, bank conflicts and selective replay
# -----------------------------------------------------------------------------

# the customer's command line, and the same without wrong paths
$(eval $(call top_suite,lsq-customer,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --seed 7 --mispredict 0.06 --l1miss 0.10 --spike,7))
$(eval $(call top_suite,lsq-exact,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --seed 7 --mispredict 0 --l1miss 0.10 --spike,7))

# fixed seeds mixing miss, conflict and wrong-path rates
$(eval $(call top_suite,replay-random-1,--t0 $(P)/qsort.elf --t1 $(P)/sha.elf --spike --seed 51 --mispredict 0 --l1miss 0.05,51))
$(eval $(call top_suite,replay-random-2,--t0 $(P)/sha.elf --t1 $(P)/fp.elf --spike --seed 52 --mispredict 0 --l1miss 0.15 --bank-conflict 0.05 --stall 0.1,52))
$(eval $(call top_suite,replay-random-3,--t0 $(P)/branchy-1000.elf --t1 $(P)/qsort.elf --spike --seed 53 --mispredict 0 --l1miss 0.3 --bank-conflict 0.1 \
  --expect-event notice-before-cancel,53))
$(eval $(call top_suite,replay-random-4,--t0 $(P)/rvc.elf --t1 $(P)/qsort.elf --spike --seed 54 --mispredict 0.02 --l1miss 0.2,54))
$(eval $(call top_suite,replay-random-5,--t0 $(P)/sha.elf --t1 $(P)/branchy-1000.elf --spike --seed 55 --mispredict 0.06 --l1miss 0.1 --bank-conflict 0.05 \
  --stall 0.2 --expect-event notice-before-cancel,55))
$(eval $(call top_suite,replay-random-6,--t0 $(P)/qsort.elf --t1 $(P)/fp.elf --spike --seed 56 --mispredict 0.15 --l1miss 0.25 --bank-conflict 0.08,56))

# divides, FP divides and square roots, missed loads, AMO, LR and SC completed
# before their late wakeups in half the cases, each such wakeup held 20 to 400
# cycles past its completion, while their destinations are written again soon
$(eval $(call top_suite,late-wake,--t0 $(P)/latemix.elf --t1 $(P)/chains.elf --spike --seed 81 --mispredict 0.04 --l1miss 0.2 \
  --complete-before-wake 0.5,81))

# pointer chasing in both threads, every step a load on the previous one
$(eval $(call top_suite,replay-chase,--t0 $(P)/chase-16.elf --t1 $(P)/chase-16.elf --spike --seed 57 --mispredict 0 --l1miss 0.1 --min-cycles 100000,57))

# consumers dispatched in a load's shadow, results reserved past its cancel
$(eval $(call top_suite,replay-shadow,--t0 $(P)/shadow-150.elf --spike --seed 58 --mispredict 0 --l1miss 0.3 --expect-shadow-dispatch --expect-shadow-broadcast,58))

# Thread 0 misses and thread 1 does not, once with a low replay threshold and
# once with demotion off. Thread 1's issue rate is printed for both runs.
TOP_THROTTLE := --t0 $(P)/chase-8.elf --t1 $(P)/sha.elf --spike --seed 60 --mispredict 0 --l1miss0 0.3 --l1miss1 0 \
                --bank-conflict 0 --replay-threshold 8
.PHONY: top-replay-throttle
top-replay-throttle: top-locked-build
	@mkdir -p $(TOP_RUN_DIR)
	@status=0; \
	  $(TOP_RUN) $(TOP_THROTTLE) --replay-window 256 --expect-demotion $(TOP_RANDOM_INIT) +verilator+seed+60 \
	    $(call coverage_file,top/replay-throttle-on) > $(TOP_RUN_DIR)/replay-throttle-on.log 2>&1 || status=1; \
	  $(TOP_RUN) $(TOP_THROTTLE) --replay-window 0 $(TOP_RANDOM_INIT) +verilator+seed+60 \
	    $(call coverage_file,top/replay-throttle-off) > $(TOP_RUN_DIR)/replay-throttle-off.log 2>&1 || status=1; \
	  for run in on off; do \
	    log=$(TOP_RUN_DIR)/replay-throttle-$$run.log; grep -E '^(ERROR|FAIL)' $$log | head -10; \
	    awk -v run=$$run '/replays \(CntReplays\)/ { replays = $$3 } /demotion cycles/ { demoted = $$4 } \
	      /active issue rate/ { rate = $$5 } \
	      END { printf "throttle %-3s thread 0 replays %s, demotion cycles %s; thread 1 issues %s uops a cycle\n", \
	            run, replays, demoted, rate }' $$log; \
	  done; \
	  tail -n 1 $(TOP_RUN_DIR)/replay-throttle-on.log; exit $$status
TOP_SUITES += top-replay-throttle

ifeq ($(VARIANT),smt2)
# a missed load's replay chain holding a trace branch that then mispredicts
$(eval $(call top_suite,replay-branch,--t0 $(P)/chase-8.elf --t1 $(P)/chase-8.elf --spike --seed 61 --mispredict 0.05 --l1miss 0.2 --expect-replay-branch,61))
endif

# -----------------------------------------------------------------------------
# Checks at the ports: repair bound, back-to-back ALU issue, and the squash and
# cancel of the registered resolution
# -----------------------------------------------------------------------------

ifeq ($(VARIANT),smt2)
# every single trace-exit repair with a correct-path hit held to the 2-cycle
# bound, both threads on one-trace loops
$(eval $(call top_suite,repair-bound,--t0 $(P)/repairloop.elf --t1 $(P)/repairloop.elf --spike --seed 47 --mispredict 0.06 \
  --expect-event repair-bound --fail-on-event repair-bound-missed --fail-on-event repair-miss-wrong-path,47))

# a branch behind a divide chain whose wrong path fills the thread's part of
# banks 0 and 1 with ALU uops that cannot issue, repaired with its bundle in R1
# by cycle 2, on both threads, because the occupancy policy holds back a
# thread that fills the banks beside a faster one, and picked in cycle 1 by
# the bank bound of the repair
$(eval $(call top_suite,repair-wrong-path,--t0 $(P)/wrongfill.elf --t1 $(P)/wrongfill.elf --spike --seed 48 --mispredict 0.1 \
  --divide-latency 30 --expect-event repair-banks-full --expect-event repair-bound --expect-event repair-bank-bound \
  --fail-on-event repair-bound-missed --fail-on-event repair-miss-wrong-path,48))

# thread 0 alone on a branch behind a divide, whose wrong path waits for a
# later divide, so that at a wrong turn the thread's part of banks 0 and 1 is
# full of wrong-path ALU uops by the entries held, while the entries that
# survive the squash leave room; each such repair has its bundle in R1 by
# cycle 2
$(eval $(call top_suite,repair-bank-share,--t0 $(P)/bankfill.elf --spike --seed 50 --mispredict 0.1 --divide-latency 30 \
  --rob-cap0 53 --sched-cap0 127 --expect-event repair-share-full --expect-event repair-bound --expect-event repair-bank-bound \
  --fail-on-event repair-bound-missed,50))

# thread 0 alone on a branch behind a divide chain, whose arms are a load and
# eleven independent writers, so that at a wrong turn the wrong path holds the
# thread's free integer tags while its older uops hold at most one and no load
# credit; the first correct-path load is announced on the LSQ port in cycle 4
$(eval $(call top_suite,repair-wrong-path-tags,--t0 $(P)/tagfill.elf --spike --seed 49 --mispredict 0.3 --divide-latency 24 \
  --rob-cap0 53 --expect-corner wrong-path-tags --expect-event repair-bound --fail-on-event repair-bound-missed,49))

# mispredicts of both threads in one cycle on one-trace loops, timed apart,
# with the lookup order of each pair checked
$(eval $(call top_suite,repair-pairs,--t0 $(P)/repairloop.elf --t1 $(P)/repairloop.elf --spike --seed 43 --mispredict 0.06 \
  --pair-resolutions --expect-event pair-request-order --expect-event repair-latency-pair-thread-1 --expect-event repair-bound-first-of-two \
  --expect-event repair-bound-second-of-two --fail-on-event repair-bound-first-missed \
  --fail-on-event repair-bound-second-missed,43))
endif

# a dependent ALU chain issued one uop a cycle
$(eval $(call top_suite,alu-chain,--t0 $(P)/aluchain.elf --t1 $(P)/aluchain.elf --spike --seed 44 --mispredict 0 \
  --expect-event alu-back-to-back,44))

# consumers announced in the cycle before their load's cancel, and mispredicts
# beside a D-stage bundle with LSQ notices
$(eval $(call top_suite,cancel-squash,--t0 $(P)/shadow-150.elf --t1 $(P)/qsort.elf --spike --seed 46 --mispredict 0.1 \
  --l1miss 0.3 --expect-event dispatch-before-cancel --expect-event mispredict-beside-notice,46))

# -----------------------------------------------------------------------------
# Findings of the seed and rate sweep
# -----------------------------------------------------------------------------

ifeq ($(VARIANT),smt2)
# a mispredict without a checkpoint, older than the walked branch, accepted in
# the walk's last cycle, whose own walk pauses commit from the next cycle
# (cycle 287,361 of about 420,000)
$(eval $(call top_suite,sweep-walk-release,--t0 $(P)/chase-8.elf --t1 $(P)/loop24.elf --spike --seed 45682 --mispredict 0.12 \
  --l1miss 0.1 --stall 0.3 --branchy --decode-only,45682))
TOP_LONG_SUITES := top-sweep-walk-release $(TOP_LONG_SUITES)
endif

# -----------------------------------------------------------------------------
# Registration
# -----------------------------------------------------------------------------

# Suites that run on the plain model in an instrumented test run. In the lite
# build these are all but the reset suites, whose cover points must be reached
# in both builds. In the smt2 build they are the long suites but branchy, as
# no line, branch or cover point was reached by them alone once branchy, the
# shortest to reach c_walk_start, stays instrumented, sweep-walk-release,
# the only suite to reach c_walk_restart, and walk-older-mispredict, the
# shorter of the two that cancel walks in their middle.
ifeq ($(VARIANT),lite)
  PLAIN_SUITES := $(filter-out top-reset-rst top-reset-rst-2 top-reset-preset,$(TOP_SUITES))
else
  PLAIN_SUITES := $(filter-out top-branchy top-sweep-walk-release top-walk-older-mispredict,$(TOP_LONG_SUITES))
endif

# The harness checks itself against an in-order stand-in engine in any case.
# The top-level suites need the design, so without dsc_top they fail as one.
.PHONY: harness-ports harness-neighborhood top-level-missing
harness-ports: top-locked-build
	$(HARNESS_BUILD)/test_ports

harness-neighborhood: top-locked-build $(HARNESS_BUILD)/test_neighborhood
	$(HARNESS_BUILD)/test_neighborhood $(SPIKE) $(HARNESS_PROGS) > $(HARNESS_BUILD)/test_neighborhood.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL) case' $(HARNESS_BUILD)/test_neighborhood.log; \
	  tail -n 1 $(HARNESS_BUILD)/test_neighborhood.log; exit $$status

top-level-missing:
	@echo "dsc_top is not in $(TOP_FLIST), so the top-level suites cannot run"; exit 1

TOP_TESTS += harness-ports harness-neighborhood
BUILD_FREE_TESTS += harness-ports harness-neighborhood
ifneq ($(TOP_HAS_RTL),)
  TOP_TESTS += $(TOP_SUITES)
else
  TOP_TESTS += top-level-missing
endif
