MODEL_SOURCES ?= dv/protocol
MODEL_BUILD   ?= build/model
RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  ?= -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_SECONDS ?= 300
MODEL_STATES  ?= 1500000
MODEL_MEMORY  ?= 8388608

# CONFIGURATIONS
# Each run is a copy of a model with some constants changed. Together the
# message runs cover every feature, one run alone would not finish in time.
MODEL_MSG_RUNS  := msg_requests msg_trackers msg_errors msg_clean msg_flush msg_ecc msg_prefetch \
                   msg_bypass msg_atomic msg_atomic_full
MODEL_PIPE_RUNS := pipe_fill pipe_victims pipe_ecc pipe_prefetch pipe_bypass

MODEL_SET_msg_requests := EarlyFree=false FillErrors=false MaintByAddress=false MaintWalk=false \
                          EccErrors=false Prefetch=false WritebackErrors=false Bypass=false \
                          Atomics=false
MODEL_SET_msg_trackers := CompCount=1 FullWrites=false SameCyclePairs=false FillErrors=false \
                          NotPlaced=false FastPath=false MaintByAddress=false MaintWalk=false \
                          EccErrors=false Prefetch=false WritebackErrors=false Bypass=false \
                          Atomics=false
MODEL_SET_msg_errors   := EarlyFree=false NotPlaced=false SameCyclePairs=false \
                          MaintByAddress=false MaintWalk=false EccErrors=false Prefetch=false \
                          WritebackErrors=false Bypass=false Atomics=false
MODEL_SET_msg_clean    := EarlyFree=false TrackerCount=1 RequestCount=1 FullWrites=false \
                          SameCyclePairs=false FillErrors=false NotPlaced=false FastPath=false \
                          AddressClean=false MaintWalk=false WritesInMaint=false EccErrors=false \
                          Prefetch=false WritebackErrors=false Atomics=false
MODEL_SET_msg_flush    := EarlyFree=false RequestCount=1 FullWrites=false SameCyclePairs=false \
                          FillErrors=false NotPlaced=false FastPath=false MaintByAddress=false \
                          WritesInMaint=false EccErrors=false Prefetch=false \
                          WritebackErrors=false Atomics=false
MODEL_SET_msg_ecc      := EarlyFree=false TrackerCount=1 RequestCount=1 EccQueueDepth=2 \
                          FullWrites=false SameCyclePairs=false NotPlaced=false FastPath=false \
                          MaintByAddress=false MaintWalk=false Prefetch=false \
                          WritebackErrors=false Bypass=false Atomics=false
MODEL_SET_msg_prefetch := TrackerCount=1 RequestCount=1 InFlightLimit=1 SameCyclePairs=false \
                          NotPlaced=false MaintByAddress=false MaintWalk=false EccErrors=false \
                          WritebackErrors=false Bypass=false Atomics=false
MODEL_SET_msg_bypass   := RequestCount=1 InFlightLimit=1 TrackerCount=1 SameCyclePairs=false \
                          FullWrites=false FillErrors=false NotPlaced=false MaintByAddress=false \
                          MaintWalk=false EccErrors=false Prefetch=false Atomics=false
MODEL_SET_msg_atomic   := CompCount=1 EarlyFree=false FullWrites=false NotPlaced=false \
                          FastPath=false MaintByAddress=false MaintWalk=false EccErrors=false \
                          Prefetch=false WritebackErrors=false Bypass=false
MODEL_SET_msg_atomic_full := CompCount=1 TrackerCount=1 EarlyFree=false SameCyclePairs=false \
                             NotPlaced=false FastPath=false MaintByAddress=false MaintWalk=false \
                             EccErrors=false Prefetch=false WritebackErrors=false Bypass=false
MODEL_SET_pipe_fill    := CompCount=1 VictimDelay=false TrackerDelay=false EccErrors=false \
                          Prefetch=false Bypass=false
MODEL_SET_pipe_victims := TrackerCount=1 CompCount=1 FastPath=false RequestCount=1 \
                          InFlightLimit=1 EccErrors=false Prefetch=false Bypass=false
MODEL_SET_pipe_ecc     := WbufCount=1 VictimDelay=false TrackerDelay=false FastPath=false \
                          RequestCount=1 InFlightLimit=1 EccQueueDepth=2 Prefetch=false \
                          Bypass=false
MODEL_SET_pipe_prefetch := VictimDelay=false TrackerDelay=false EccErrors=false RequestCount=1 \
                           InFlightLimit=1 Bypass=false
MODEL_SET_pipe_bypass  := VictimDelay=false TrackerDelay=false EccErrors=false Prefetch=false \
                          RequestCount=1 InFlightLimit=1

# Rule switches, as configuration-Switch. Each run must end in a
# counterexample, which shows the model can see the fault the rule prevents.
MODEL_MSG_SWITCHES := msg_requests-NoMshrFirst msg_requests-NoClosingWait \
                      msg_trackers-NoSingleUnissued msg_requests-NoIngressOrder \
                      msg_errors-NoForcedIssue msg_clean-NoMaintHold msg_flush-NoWalkDrain \
                      msg_requests-NoFastPathCheck msg_requests-NoDropOlder \
                      msg_requests-NoForwardWait msg_flush-OwnWritebacksOnly \
                      msg_clean-NoMaintMshrHold msg_ecc-NoEccCleanCheck msg_ecc-NoEccIngressStop \
                      msg_trackers-NoTrackerWait msg_prefetch-NoPrefetchJoinClear \
                      msg_prefetch-NoPrefetchDrop msg_bypass-NoBypassSourceCheck \
                      msg_bypass-NoBypassCleanCheck msg_atomic-NoAtomicWalkAck \
                      msg_atomic-NoHandoffHold
MODEL_PIPE_SWITCHES := pipe_fill-NoMshrFirst pipe_fill-NoClosingWait pipe_fill-NoFastPathCheck \
                       pipe_fill-NoClosingDelay pipe_fill-NoInterlock pipe_fill-NoForwarding \
                       pipe_victims-NoDropOlder pipe_victims-NoForwardWait \
                       pipe_ecc-NoEccBusyCheck pipe_ecc-NoEccCleanCheck pipe_ecc-NoEccInstallWait \
                       pipe_prefetch-NoPrefetchJoinClear pipe_prefetch-NoPrefetchHitHold \
                       pipe_prefetch-NoPrefetchDrop pipe_bypass-NoBypassBitCheck

MODEL_RUNS := $(MODEL_MSG_RUNS) $(MODEL_PIPE_RUNS)
MODEL_PASS := $(addprefix $(MODEL_BUILD)/,$(addsuffix .pass,$(MODEL_RUNS)))
MODEL_CEX  := $(addprefix $(MODEL_BUILD)/,$(addsuffix .cex,$(MODEL_MSG_SWITCHES) $(MODEL_PIPE_SWITCHES)))

.PHONY: model model-switches model-always model-rumur

model: $(MODEL_PASS)
	@cat $(MODEL_PASS)

model-switches: $(MODEL_CEX)
	@cat $(MODEL_CEX)

model-always:

# rumur comes from the distribution
model-rumur:
	@command -v $(RUMUR) > /dev/null || { apt-get update && apt-get install -y rumur; }
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found"; exit 1; }

# SOURCES
# Overrides are written into a copy, and each one must have matched. The copy
# is only replaced when it changes, so the verifier is rebuilt only then.
model_words = $(subst =, ,$(1))
define model_configure
	@mkdir -p $(@D)
	@sed -e '' $(foreach kv,$(2),-e 's/^  $(word 1,$(call model_words,$(kv))):[^;]*;/  $(word 1,$(call model_words,$(kv))): $(word 2,$(call model_words,$(kv)));/') $(1) > $@.tmp
	@for kv in $(2); do \
	  grep -q "^  $${kv%%=*}: $${kv#*=};" $@.tmp || { echo "$@: no constant $${kv%%=*}"; rm -f $@.tmp; exit 1; }; \
	done
	@if cmp -s $@.tmp $@; then rm -f $@.tmp; else mv $@.tmp $@; fi
endef

model_base   = $(word 1,$(subst -, ,$(1)))
model_switch = $(word 2,$(subst -, ,$(1)))

$(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_MSG_RUNS))): $(MODEL_BUILD)/%.m: $(MODEL_SOURCES)/cf_msg.m model-always
	$(call model_configure,$<,$(MODEL_SET_$*))

$(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_PIPE_RUNS))): $(MODEL_BUILD)/%.m: $(MODEL_SOURCES)/cf_pipe.m model-always
	$(call model_configure,$<,$(MODEL_SET_$*))

$(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_MSG_SWITCHES))): $(MODEL_BUILD)/%.m: $(MODEL_SOURCES)/cf_msg.m model-always
	$(call model_configure,$<,$(MODEL_SET_$(call model_base,$*)) $(call model_switch,$*)=true)

$(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_PIPE_SWITCHES))): $(MODEL_BUILD)/%.m: $(MODEL_SOURCES)/cf_pipe.m model-always
	$(call model_configure,$<,$(MODEL_SET_$(call model_base,$*)) $(call model_switch,$*)=true)

# VERIFIERS
$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m | model-rumur
	@$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection stuttering --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

.PRECIOUS: $(MODEL_BUILD)/%.c $(MODEL_BUILD)/%.bin

# RUNS
# A run passes only if it completes inside both bounds and reports no error.
# A lock keeps one run at a time under make -j, so each has its cores, and the
# time bound starts once the lock is held.
model_run = ( ulimit -v $(MODEL_MEMORY); exec flock $(MODEL_BUILD)/.run.lock \
              timeout $(MODEL_SECONDS) $(abspath $(1)) ) > $(2) 2>&1
model_states = sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $(1)
model_seconds = sed -n 's/^[[:space:]]*[0-9][0-9]* states, .* in \([0-9][0-9]*\)s\.$$/\1/p' $(1)

$(MODEL_BUILD)/%.pass: $(MODEL_BUILD)/%.bin model-always
	@rm -f $@
	@echo "model $*"
	@$(call model_run,$<,$(MODEL_BUILD)/$*.log); status=$$?; \
	if [ $$status -eq 124 ]; then echo "$*: not complete after $(MODEL_SECONDS) s"; exit 1; fi; \
	if [ $$status -ne 0 ]; then \
	  grep -m1 -A2 "error trace for" $(MODEL_BUILD)/$*.log; \
	  echo "$*: checker exit status $$status, see $(MODEL_BUILD)/$*.log"; exit 1; \
	fi; \
	grep -q "No error found" $(MODEL_BUILD)/$*.log || { echo "$*: no result line"; exit 1; }; \
	states=$$($(call model_states,$(MODEL_BUILD)/$*.log)); \
	[ -n "$$states" ] || { echo "$*: no state count"; exit 1; }; \
	[ $$states -le $(MODEL_STATES) ] || { echo "$*: $$states states, bound $(MODEL_STATES)"; exit 1; }; \
	seconds=$$($(call model_seconds,$(MODEL_BUILD)/$*.log)); \
	echo "$*: $$states states, $$seconds s" > $@

$(MODEL_BUILD)/%.cex: $(MODEL_BUILD)/%.bin model-always
	@rm -f $@
	@echo "model $*"
	@$(call model_run,$<,$(MODEL_BUILD)/$*.log); status=$$?; \
	if [ $$status -eq 124 ]; then echo "$*: no counterexample after $(MODEL_SECONDS) s"; exit 1; fi; \
	failure=$$(grep -m1 -A2 "error trace for" $(MODEL_BUILD)/$*.log | sed -n '3s/^[[:space:]]*//p'); \
	if [ $$status -eq 0 ] || [ -z "$$failure" ]; then echo "$*: no counterexample"; exit 1; fi; \
	states=$$($(call model_states,$(MODEL_BUILD)/$*.log)); \
	echo "$*: $$failure, $$states states" > $@
