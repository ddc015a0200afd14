# Protocol models: generate each verifier with rumur, compile it, run it.

RUMUR ?= rumur
CC ?= cc
BUILD ?= ../build/model
THREADS ?= 2

RUMUR_FLAGS := --threads $(THREADS) --deadlock-detection off --pack-state off \
	--set-capacity 268435456
CFLAGS := -O2 -mcx16

MODELS := bru_messages bru_pipeline

# Each variant turns one fix off and must fail with the text given.
VARIANTS := \
	bru_pipeline:GROUP_FORWARD:false:no.due.bit.is.lost \
	bru_pipeline:HISTORY_FORWARD:false:range.covers.a.free.entry \
	bru_pipeline:CANCEL_HELD_EXPIRY:false:free.slot.has.no.timer \
	bru_messages:SELECTIVE_RELEASE:true:liveness.property \
	bru_messages:NEW_FRAME_REFERENCE:false:timer.armed.on.a.freed.slot \
	bru_messages:SWITCH_WITH_EPOCH:false:server.delivers.a.frame.twice \
	bru_messages:REPORT_ONCE:false:one.dead.server.fails.over.twice

VARIANT_NAMES := $(foreach v,$(VARIANTS),$(word 1,$(subst :, ,$(v)))_$(word 2,$(subst :, ,$(v))))

.PHONY: all check verifiers clean
.SUFFIXES:
.SECONDARY:

all: check

verifiers: $(addprefix $(BUILD)/,$(MODELS) $(VARIANT_NAMES))

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --quiet --output $@ $<

# VARIANT SOURCES
define variant_rule
$(BUILD)/$(1)_$(2).m: $(1).m | $(BUILD)
	sed -E 's/^(  $(2) : )(true|false);/\1$(3);/' $$< > $$@
	grep -q '^  $(2) : $(3);' $$@
$(BUILD)/$(1)_$(2).c: $(BUILD)/$(1)_$(2).m
	$(RUMUR) $(RUMUR_FLAGS) --quiet --output $$@ $$<
endef
$(foreach v,$(VARIANTS),$(eval $(call variant_rule,$(word 1,$(subst :, ,$(v))),$(word 2,$(subst :, ,$(v))),$(word 3,$(subst :, ,$(v))))))

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# RUNS
# A model passes when its verifier reports no error. A variant passes when
# its verifier fails with the expected error.
check: verifiers
	@failed=0; \
	for model in $(MODELS); do \
	  start=$$(date +%s); \
	  $(BUILD)/$$model > $(BUILD)/$$model.log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -Eo '[0-9]+ states' $(BUILD)/$$model.log | tail -1); \
	  if [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD)/$$model.log; then \
	    echo "PASS $$model ($$states, $$seconds s)"; \
	  else \
	    reason=$$(awk '/error trace for the error/ {getline; getline; print; exit} /violated/ {print; exit}' $(BUILD)/$$model.log | sed 's/^[[:space:]]*//'); \
	    echo "FAIL $$model ($${reason:-no verdict}, see $(BUILD)/$$model.log)"; \
	    failed=1; \
	  fi; \
	done; \
	for variant in $(VARIANTS); do \
	  model=$$(echo $$variant | cut -d: -f1); \
	  switch=$$(echo $$variant | cut -d: -f2); \
	  value=$$(echo $$variant | cut -d: -f3); \
	  expected=$$(echo $$variant | cut -d: -f4 | tr . ' '); \
	  name=$${model}_$$switch; \
	  start=$$(date +%s); \
	  $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "$$expected" $(BUILD)/$$name.log; then \
	    echo "EXPECTED FAIL $$model with $$switch=$$value ($$expected, $$seconds s)"; \
	  else \
	    echo "FAIL $$model with $$switch=$$value did not fail with '$$expected' (see $(BUILD)/$$name.log)"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

clean:
	rm -rf $(BUILD)
