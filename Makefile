# Beira-RUDP build and test entry points.

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
BUILD ?= build
JOBS ?= 2

RTL_F := rtl/bru_top.f
UNIT_TESTS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))

.PHONY: all lint lint-verilator lint-slang test elab model clean $(addprefix test-,$(UNIT_TESTS))

all: lint test elab

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module bru_top

lint-slang:
	$(SLANG) -Irtl/include -f $(RTL_F) --top bru_top -Wextra

# UNIT AND TOP-LEVEL TESTS
# Each dv/unit/<name> holds tb_<name>.sv, a sources.f file list and an
# optional seeds file; dv/top/tests.txt lists the top-level tests and seeds.
test:
	scripts/run_tests.sh $(UNIT_TESTS) $(if $(wildcard dv/top/tests.txt),top)

test-%:
	scripts/run_tests.sh $*

# ELABORATION
elab:
	scripts/elab.sh $(RTL_F) bru_top

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model RUMUR=$(RUMUR)

clean:
	rm -rf $(BUILD)
