# Protocol models: generate each verifier with rumur, compile it, run it.

RUMUR ?= rumur
CC ?= cc
BUILD ?= ../build/model
THREADS ?= 2

RUMUR_FLAGS := --threads $(THREADS) --deadlock-detection off --pack-state off \
	--set-capacity 268435456
CFLAGS := -O2 -mcx16

MODELS := bru_messages bru_pipeline

# A configuration sets constants of a model and must pass like the model.
#   name:model:NAME=value+NAME=value
CONFIGS := \
	bru_messages_nocopy:bru_messages:FAILOVERS=0+GIVE_UPS=2 \
	bru_messages_sessions:bru_messages:SESSION_STARTS=2+FAILOVERS=0+GIVE_UPS=2 \
	bru_messages_session_failover:bru_messages:SESSION_STARTS=1+EPOCH_VALUES=3+FRAMES=2+GIVE_UPS=2

# Each variant turns fixes of a model or configuration off and must fail with
# the text given.
#   base:NAME=value+NAME=value:expected
VARIANTS := \
	bru_pipeline:GROUP_FORWARD=false:no.due.bit.is.lost \
	bru_pipeline:HISTORY_FORWARD=false:range.covers.a.free.entry \
	bru_pipeline:CANCEL_HELD_EXPIRY=false:free.slot.has.no.timer \
	bru_messages:SELECTIVE_RELEASE=true:liveness.property \
	bru_messages:NEW_FRAME_REFERENCE=false:timer.armed.on.a.freed.slot \
	bru_messages:SWITCH_WITH_EPOCH=false:server.delivers.a.frame.twice \
	bru_messages:REPORT_ONCE=false:one.dead.server.fails.over.twice \
	bru_messages_sessions:DRAIN_FOR_SLOTS=false+DISCARD_WHEN_DRAINING=false:server.takes.a.frame.of.an.ended.session \
	bru_messages_sessions:DRAIN_FOR_SLOTS=false:server.takes.a.frame.of.an.ended.session \
	bru_messages_session_failover:EPOCH_OUTSIDE_SESSION=false:of.an.ended.session \
	bru_messages_session_failover:REF_UNTIL_REPORT_TAKEN=false:a.frame.with.a.good.copy.is.never.marked \
	bru_messages_nocopy:REF_UNTIL_REPORT_TAKEN=false:a.frame.with.a.good.copy.is.never.marked

empty :=
space := $(empty) $(empty)
field = $(word $(2),$(subst :, ,$(1)))
settings = $(subst +, ,$(1))
setting_names = $(subst $(space),_,$(foreach s,$(call settings,$(1)),$(word 1,$(subst =, ,$(s)))))
variant_name = $(call field,$(1),1)_$(call setting_names,$(call field,$(1),2))

CONFIG_NAMES := $(foreach c,$(CONFIGS),$(call field,$(c),1))
VARIANT_NAMES := $(foreach v,$(VARIANTS),$(call variant_name,$(v)))

.PHONY: all check verifiers clean
.SUFFIXES:
.SECONDARY:

all: check

verifiers: $(addprefix $(BUILD)/,$(MODELS) $(CONFIG_NAMES) $(VARIANT_NAMES))

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --quiet --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --quiet --output $@ $<

# DERIVED SOURCES
# Each setting replaces the value of a constant or switch declared on its own
# line, and the grep fails the build when a name is not found.
define derive
	sed -E $(foreach s,$(call settings,$(2)),-e 's/^(  $(word 1,$(subst =, ,$(s))) : )[^;]+;/\1$(word 2,$(subst =, ,$(s)));/') $(1) > $(3)
	$(foreach s,$(call settings,$(2)),grep -q '^  $(word 1,$(subst =, ,$(s))) : $(word 2,$(subst =, ,$(s)));' $(3) &&) true
endef

define config_rule
$(BUILD)/$(1).m: $(2).m | $(BUILD)
	$$(call derive,$$<,$(3),$$@)
endef
$(foreach c,$(CONFIGS),$(eval $(call config_rule,$(call field,$(c),1),$(call field,$(c),2),$(call field,$(c),3))))

source_of = $(if $(filter $(1),$(MODELS)),$(1).m,$(BUILD)/$(1).m)

define variant_rule
$(BUILD)/$(1).m: $(2) | $(BUILD)
	$$(call derive,$$<,$(3),$$@)
endef
$(foreach v,$(VARIANTS),$(eval $(call variant_rule,$(call variant_name,$(v)),$(call source_of,$(call field,$(v),1)),$(call field,$(v),2))))

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# RUNS
# A model or configuration passes when its verifier reports no error. A
# variant passes when its verifier fails with the expected error.
check: verifiers
	@failed=0; \
	for model in $(MODELS) $(CONFIG_NAMES); do \
	  start=$$(date +%s); \
	  $(BUILD)/$$model > $(BUILD)/$$model.log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -Eo '[0-9]+ states' $(BUILD)/$$model.log | tail -1); \
	  if [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD)/$$model.log; then \
	    echo "PASS $$model ($$states, $$seconds s)"; \
	  else \
	    reason=$$(awk '/error trace for the error/ {getline; getline; print; exit} /violated|not hit/ {print; exit}' $(BUILD)/$$model.log | sed 's/^[[:space:]]*//'); \
	    echo "FAIL $$model ($${reason:-no verdict}, see $(BUILD)/$$model.log)"; \
	    failed=1; \
	  fi; \
	done; \
	for variant in $(VARIANTS); do \
	  base=$$(echo $$variant | cut -d: -f1); \
	  settings=$$(echo $$variant | cut -d: -f2); \
	  expected=$$(echo $$variant | cut -d: -f3 | tr . ' '); \
	  name=$${base}_$$(echo $$settings | tr + '\n' | cut -d= -f1 | paste -sd_); \
	  start=$$(date +%s); \
	  $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "$$expected" $(BUILD)/$$name.log; then \
	    echo "EXPECTED FAIL $$base with $$settings ($$expected, $$seconds s)"; \
	  else \
	    echo "FAIL $$base with $$settings did not fail with '$$expected' (see $(BUILD)/$$name.log)"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

clean:
	rm -rf $(BUILD)
