# Beira-RUDP build and test entry points.

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
BUILD ?= build
JOBS ?= 2
FORMAL_JOBS ?= $(JOBS)
COVERAGE ?= 0

RTL_F := rtl/bru_top.f
UNIT_TESTS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))

.PHONY: all ci ci-lint ci-tests ci-mutants lint lint-verilator lint-slang lint-regs regs test elab coverage formal mutants model synth synth-units pnr gate clean test-figures $(addprefix test-,$(UNIT_TESTS) top top_small)

all: lint test elab mutants

# CI
# The checks of the README's test command for make -j. Lint and elaboration
# run beside the tests at a lower priority, as nothing waits for them, and the
# proofs at normal priority, as each has a time limit. Coverage reads the data
# of the tests, so it waits for them (.WAIT), and under make -k it still runs
# when a test fails. The mutants wait until every test run has started, when
# the unit testbenches are built and their objects are in the compiler cache,
# and run at a lower priority in the cores that the last tests leave free.
CI_START := $(shell date +%s)

ci: ci-lint formal ci-tests ci-mutants

ci-lint: lint elab
ci-lint: NICE = nice -n 10

ci-tests: test .WAIT coverage

ci-mutants:
	@for wait in $$(seq 720); do \
	  [ "$$(cat $(BUILD)/test_runs_started 2>/dev/null || echo 0)" -ge $(CI_START) ] && break; \
	  sleep 5; \
	done
	nice -n 10 scripts/run_mutants.sh

# LINT
# Both builds of bru_top are linted: the default one, and the reduced one of
# make gate and top_small (LINT_SIZE, which can name other sizes for a local
# run). A slang warning fails the step.
LINT_SIZE ?= NUM_DESTS=4 NUM_SLOTS=1024 FRAME_STATE_ENTRIES=1024 STAGING_PAGES=64

lint: lint-verilator lint-slang lint-regs

lint-verilator:
	$(NICE) $(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module bru_top
	$(NICE) $(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module bru_top \
	  $(addprefix -G,$(LINT_SIZE))

lint-slang:
	$(NICE) $(SLANG) -Irtl/include -f $(RTL_F) --top bru_top -Wextra -Werror
	$(NICE) $(SLANG) -Irtl/include -f $(RTL_F) --top bru_top -Wextra -Werror \
	  $(foreach parameter,$(LINT_SIZE),-G $(parameter))

# The register headers are generated from regs/bru_regs.txt and checked in.
lint-regs:
	python3 scripts/gen_regs.py --check

# REGISTER HEADERS
regs:
	python3 scripts/gen_regs.py

# UNIT AND TOP-LEVEL TESTS
# Each dv/unit/<name> holds tb_<name>.sv, a sources.f file list and an
# optional seeds file; dv/top/tests.txt lists the top-level tests and seeds,
# and dv/top/tests_small.txt those of the testbench built at the reduced size
# of make gate (top_small). COVERAGE=1 builds and runs them with coverage
# counters for `make coverage`.
test:
	COVERAGE=$(COVERAGE) scripts/run_tests.sh $(if $(wildcard dv/top/tests.txt),top) \
	  $(if $(wildcard dv/top/tests_small.txt),top_small) $(UNIT_TESTS)

$(addprefix test-,$(UNIT_TESTS) top top_small): test-%:
	COVERAGE=$(COVERAGE) scripts/run_tests.sh $*

# The further seeds of the retransmit target runs (dv/top/figures.txt), about
# two hours of CPU time, run outside CI.
test-figures:
	COVERAGE=$(COVERAGE) TOP_TESTS=dv/top/figures.txt scripts/run_tests.sh top

# ELABORATION
elab:
	$(NICE) scripts/elab.sh $(RTL_F) bru_top

# COVERAGE
# Lines and branches of rtl/ and the test plan's cover points, from the data of
# the last `make COVERAGE=1 test`.
coverage:
	scripts/coverage.sh

# FORMAL
# SymbiYosys proofs of formal/*.sby at small sizes, FORMAL_JOBS at a time.
formal:
	BUILD=$(BUILD) JOBS=$(FORMAL_JOBS) scripts/formal.sh

# MUTANTS
# Deliberate test bugs from dv/mutants/table.tsv, each on a copy of the tree.
mutants:
	scripts/run_mutants.sh

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model RUMUR=$(RUMUR)

# SYNTHESIS AND TIMING (ASAP7, outside CI; needs FLOW_HOME)
SYN_UNITS := bru_ingress bru_splicer bru_slot_alloc bru_mem_if bru_window bru_timer_wheel bru_rtt \
  bru_egress_sched bru_pkt_builder bru_rx_parser bru_ctrl bru_loss_monitor bru_arp

synth:
	BUILD=$(BUILD) syn/synth_top.sh

synth-units:
	status=0; for unit in $(SYN_UNITS); do BUILD=$(BUILD) syn/synth_unit.sh $$unit || status=1; done; exit $$status

# LAYOUT AND GATE-LEVEL CHECK (ASAP7, outside CI; needs FLOW_HOME)
# syn/pnr_plan.txt lists the units and their sizes. Each run is checked by
# syn/pnr_check.py, and every run is tried even when an earlier one fails.
pnr:
	status=0; while read -r unit params; do \
	  case "$$unit" in ''|'#'*) continue ;; esac; \
	  BUILD=$(BUILD) syn/pnr_unit.sh $$unit $$params < /dev/null || status=1; \
	done < syn/pnr_plan.txt; exit $$status

gate:
	BUILD=$(BUILD) JOBS=$(JOBS) syn/gate.sh

clean:
	rm -rf $(BUILD)
