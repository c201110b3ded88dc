BUILDS := small large
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

include tools/flow.mk

.PHONY: all check lint elab budget-check test test-suite test-verilator throughput accuracy coverage formal mutants mutants-prove synth synth-equalizer pnr gl search search-ci budget time-rule stage-swap $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) clean

all: check

# .ci/run starts every target of check at once. The runs of test share one
# pool of slots, and the mutants and proofs run beside it. The mutant rows take
# the results of test as their baselines, unit benches included, and do not
# wait for them.
# Coverage runs the
# suite again under Verilator at two to three times the processor time, which
# would take check past the CI's time limit, so it runs outside check
check: test mutants formal lint elab budget-check
check: MUTANT_JOBS = $(shell echo $$((($(JOBS) * 3 + 7) / 8)))
check: MUTANT_SUITE = SUITE_DIR=$(abspath $(BUILD_DIR))
# the proofs' time limits are wall-clock, so in check the simulations yield the
# cores to them on a machine with fewer cores than jobs
check: SIM_PRIORITY = nice -n 10

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/mqr_rx_$*.f -F dv/macros/macros.f --top-module mqr_rx_$*
	slang --quiet -F rtl/mqr_rx_$*.f -F dv/macros/macros.f --top mqr_rx_$*

# the port budgets of the unit-by-unit layout: the two delays of every net
# between units add up to at least one period
budget-check:
	python3 syn/pnr_budget_check.py

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(ELAB) --top mqr_rx_$* -F rtl/mqr_rx_$*.f

# runs wait for a free slot of the pool, the longest first, and a Verilator run
# counts as four times its cycles
POOL_SLOTS ?= $(JOBS)
POOL = POOL_DIR=$(abspath $(BUILD_DIR))/pool POOL_SLOTS=$(POOL_SLOTS)
POOL_RUN = $(POOL) POOL_COMMAND="$(SIM_RUN)" SIM_RUN=$(CURDIR)/dv/job_pool.sh

test: test-suite search-ci

test-suite:
	BUILD_DIR=$(abspath $(BUILD_DIR)) JOBS=64 $(POOL_RUN) $(SIM_PRIORITY) dv/run_tests.sh

SEARCH_JOBS ?= 8

search:
	BUILD_DIR=$(abspath $(BUILD_DIR))/search JOBS=$(SEARCH_JOBS) SIM_RUN="$(SIM_RUN)" dv/search/run_search.sh

search-ci:
	BUILD_DIR=$(abspath $(BUILD_DIR))/search_ci SEEDS="1 2 3" CASES="cfo_high cfo_low restart no_cell tdd_cp_ext" JOBS=7 \
	    $(POOL_RUN) $(SIM_PRIORITY) dv/search/run_search.sh

# the full sustained-throughput run, 20 subframes on both carriers; make test
# runs its short form
throughput:
	BUILD_DIR=$(abspath $(BUILD_DIR))/throughput TESTS=large_throughput dv/run_tests.sh

# SINR of the equalized points against the NumPy model, every mode at two input levels
accuracy:
	BUILD_DIR=$(abspath $(BUILD_DIR)) dv/numpy/run_accuracy.sh

# sign errors of the multipath and stall tests with the design's values put
# into the NumPy model stage by stage
stage-swap:
	BUILD_DIR=$(abspath $(BUILD_DIR)) dv/numpy/run_stage_swap.sh

# every test of the suite by default
VERILATOR_TESTS ?=

test-verilator:
	VERILATOR_DIR=$(abspath $(BUILD_DIR))/verilator_models BUILD_DIR=$(abspath $(BUILD_DIR))/verilator \
	    SIM_TB=$(CURDIR)/dv/verilator.sh SIM_RUN=$(CURDIR)/dv/verilator.sh JOBS=3 TESTS="$(VERILATOR_TESTS)" dv/run_tests.sh
	$(if $(VERILATOR_TESTS),,VERILATOR_DIR=$(abspath $(BUILD_DIR))/verilator_models TRIAL_TIMEOUT=86400 \
	    $(MAKE) search-ci SIM_RUN=$(CURDIR)/dv/verilator.sh BUILD_DIR=$(abspath $(BUILD_DIR))/verilator)

# COVERAGE_TESTS names a part of the suite, whose units are read from a run
# that fails for the units it leaves out
COVERAGE_TESTS ?=

coverage:
	BUILD_DIR=$(abspath $(BUILD_DIR)) JOBS=64 $(POOL) POOL_COMMAND=$(CURDIR)/dv/verilator.sh POOL_WEIGHT=4 \
	    COVERAGE_SIM=$(CURDIR)/dv/job_pool.sh COVERAGE_TESTS="$(COVERAGE_TESTS)" dv/coverage.sh

# each proof fails on a counterexample, an error or its time limit
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(BUILD_DIR)/formal
	cd dv/formal && TMPDIR=/tmp sby -f -d $(abspath $(BUILD_DIR))/formal/$* $*.sby >$(abspath $(BUILD_DIR))/formal/$*.log; \
	    status=$$?; grep -E "summary: (engine|failed)|DONE" $(abspath $(BUILD_DIR))/formal/$*.log; exit $$status

MUTANT_JOBS ?= $(JOBS)

mutants:
	BUILD_DIR=$(abspath $(BUILD_DIR)) JOBS=$(MUTANT_JOBS) SIM_RUN="$(SIM_RUN)" $(MUTANT_SUITE) $(SIM_PRIORITY) dv/mutants/run.sh

mutants-prove:
	BUILD_DIR=$(abspath $(BUILD_DIR)) dv/mutants/prove.sh

synth:
	$(SYNTH) mqr_rx_large $(BUILD_DIR)/synth/mqr_rx_large $(JOBS) rtl/mqr_rx_large.f

# the equalizer alone, with the large build's parameters (its defaults)
synth-equalizer:
	$(SYNTH) mqr_equalizer $(BUILD_DIR)/synth/mqr_equalizer $(JOBS) rtl/mqr_rx_large.f

pnr:
	$(PNR) $(abspath $(BUILD_DIR))/pnr

# tests of one subframe each (name, seed, cycle budget), side by side, each
# run on the RTL and on the netlist from X, whose LLR beats must be equal
GL_TESTS ?= short_sfbc:12:500000 short_mmse:12:500000

gl:
	$(GL_SYNTH) $(BUILD_DIR)/gl/synth $(JOBS) rtl/mqr_rx_small.f
	$(GL_SIM) $(BUILD_DIR)/gl/synth/mqr_rx_small.v $(BUILD_DIR)/gl reset
	pids=""; for test in $(GL_TESTS); do \
	    dv/gl/gl_test.sh $(BUILD_DIR)/gl/synth/mqr_rx_small.v $(BUILD_DIR)/gl/$${test%%:*} $$(echo $$test | tr : ' ') & \
	    pids="$$pids $$!"; \
	done; status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status

BUDGET_CASES ?= sfbc
BUDGET_CFO ?= 0
BUDGET_WORD_ERROR ?= 0
BUDGET_RUN = budget_$(BUDGET_CASES)_$(BUDGET_CFO)_$(BUDGET_WORD_ERROR)

budget:
	mkdir -p $(BUILD_DIR)/budget
	gcc -std=c99 -O2 -Wall -Idv/model -Idv/tx -o $(BUILD_DIR)/budget/mqr_budget dv/model/mqr_budget.c \
	    $(filter-out %selftest.c,$(wildcard dv/model/mqr_model_*.c)) dv/tx/mqr_tx.c dv/tx/mqr_tx_phy.c -lm
	$(BUILD_DIR)/budget/mqr_budget $(BUDGET_CASES) $(BUDGET_CFO) $(BUDGET_WORD_ERROR) \
	    >$(BUILD_DIR)/budget/$(BUDGET_RUN).txt; status=$$?; cat $(BUILD_DIR)/budget/$(BUDGET_RUN).txt; exit $$status

# channel estimate error after the last CRS symbol, hold against extrapolation
time-rule:
	mkdir -p $(BUILD_DIR)/time_rule
	gcc -std=c99 -O2 -Wall -Idv/model -Idv/tx -o $(BUILD_DIR)/time_rule/mqr_time_rule dv/model/mqr_time_rule.c \
	    $(filter-out %selftest.c,$(wildcard dv/model/mqr_model_*.c)) dv/tx/mqr_tx.c dv/tx/mqr_tx_phy.c -lm
	$(BUILD_DIR)/time_rule/mqr_time_rule >$(BUILD_DIR)/time_rule/time_rule.txt; \
	    status=$$?; cat $(BUILD_DIR)/time_rule/time_rule.txt; exit $$status

clean:
	rm -rf $(BUILD_DIR)
