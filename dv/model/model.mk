# =============================================================================
# model.mk : Murphi models of selective load replay
# =============================================================================

MODEL_SRC     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD   ?= build/model
MODEL_CC      ?= cc
MODEL_CFLAGS  ?= -std=gnu11 -O2 -mcx16
MODEL_TIMEOUT ?= 600
RUMUR         ?= rumur
RUMUR_FLAGS   := --deadlock-detection stuck --pack-state off

MODELS := dsc_replay_msgs dsc_replay_pipe

# Variants that must fail, as model:constant:value:expected error. Each runs
# single-threaded, so that the shortest counterexample is the one reported.
MODEL_VARIANTS := \
  dsc_replay_pipe:OldLateWake:1:ready.tag.without.poison \
  dsc_replay_pipe:OldResolve:1:resolution.computed.from.a.missed.load \
  dsc_replay_pipe:FixReadyPoison:0:ready.tag.without.poison \
  dsc_replay_pipe:FixKillReserved:0:poison.in.the.ready.table.names.a.busy.bit \
  dsc_replay_pipe:FixDropCancelled:0:poison.of.an.operand.or.an.issued.uop \
  dsc_replay_pipe:FixFreeBit:0:a.busy.bit.belongs.to.a.load.in.flight \
  dsc_replay_msgs:OldLateWake:1:late.wakeup.the.scheduler.does.not.expect \
  dsc_replay_msgs:OldResolve:1:resolution.computed.from.a.missed.load \
  dsc_replay_msgs:FixReadyPoison:0:ready.tag.without.poison \
  dsc_replay_msgs:FixDropCancelled:0:resolution.computed.from.a.missed.load \
  dsc_replay_msgs:FixFreeBit:0:a.pending.bit.belongs.to.an.issued.load

# Build one verifier: $(1) is the path without .m, $(2) extra rumur options
model_build = $(RUMUR) $(RUMUR_FLAGS) $(2) --quiet $(1).m -o $(1).c && \
  $(MODEL_CC) $(MODEL_CFLAGS) -o $(1) $(1).c -lpthread

.PHONY: model model-check model-variants

model: model-check model-variants

model-check:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@set -e; for m in $(MODELS); do \
	  cp $(MODEL_SRC)/$$m.m $(MODEL_BUILD)/$$m.m; \
	  $(call model_build,$(MODEL_BUILD)/$$m,); \
	  start=$$(date +%s); rc=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$m > $(MODEL_BUILD)/$$m.log 2>&1 || rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(grep -Eo '[0-9]+ states' $(MODEL_BUILD)/$$m.log | tail -1); \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$$m.log; then \
	    echo "model: $$m FAILED (exit $$rc), see $(MODEL_BUILD)/$$m.log"; exit 1; \
	  fi; \
	  if grep -q 'not hit' $(MODEL_BUILD)/$$m.log; then \
	    grep 'not hit' $(MODEL_BUILD)/$$m.log; echo "model: $$m has an unreached cover"; exit 1; \
	  fi; \
	  echo "model: $$m passed, $$states in $$secs s"; \
	done

model-variants:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@set -e; for v in $(MODEL_VARIANTS); do \
	  m=$${v%%:*}; r=$${v#*:}; c=$${r%%:*}; r=$${r#*:}; val=$${r%%:*}; pat=$${r#*:}; \
	  out=$(MODEL_BUILD)/$$m-$$c; \
	  sed "s/^\(  $$c *: *\)[01];/\1$$val;/" $(MODEL_SRC)/$$m.m > $$out.m; \
	  grep -Eq "^  $$c +: $$val;" $$out.m || { echo "model: switch $$c missing in $$m"; exit 1; }; \
	  $(call model_build,$$out,--threads 1); \
	  rc=0; timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] || [ $$rc -eq 124 ] || ! grep -q "$$pat" $$out.log; then \
	    echo "model: variant $$m $$c=$$val did not fail as expected, see $$out.log"; exit 1; \
	  fi; \
	  echo "model: variant $$m $$c=$$val fails as expected"; \
	done
