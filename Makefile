BUILDS := small large
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

include tools/flow.mk

.PHONY: all check lint elab test test-verilator mutants mutants-prove synth search search-ci $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) clean

all: check

check: lint elab test mutants

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/mqr_rx_$*.f -F dv/macros/macros.f --top-module mqr_rx_$*
	slang --quiet -F rtl/mqr_rx_$*.f -F dv/macros/macros.f --top mqr_rx_$*

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(ELAB) --top mqr_rx_$* -F rtl/mqr_rx_$*.f

test:
	BUILD_DIR=$(abspath $(BUILD_DIR)) JOBS=$(JOBS) SIM_RUN="$(SIM_RUN)" dv/run_tests.sh
	$(MAKE) search-ci

SEARCH_JOBS ?= 8

search:
	BUILD_DIR=$(abspath $(BUILD_DIR))/search JOBS=$(SEARCH_JOBS) SIM_RUN="$(SIM_RUN)" dv/search/run_search.sh

search-ci:
	BUILD_DIR=$(abspath $(BUILD_DIR))/search_ci SEEDS="1 2 3" CASES="cfo_high cfo_low restart" JOBS=6 SIM_RUN="$(SIM_RUN)" dv/search/run_search.sh

VERILATOR_TESTS ?= basic_single basic_sfbc large_basic

test-verilator:
	BUILD_DIR=$(abspath $(BUILD_DIR))/verilator SIM_TB=$(CURDIR)/dv/verilator.sh JOBS=2 TESTS="$(VERILATOR_TESTS)" dv/run_tests.sh

mutants:
	BUILD_DIR=$(abspath $(BUILD_DIR)) JOBS=4 SIM_RUN="$(SIM_RUN)" dv/mutants/run.sh

mutants-prove:
	BUILD_DIR=$(abspath $(BUILD_DIR)) dv/mutants/prove.sh

synth:
	$(SYNTH) mqr_rx_large $(BUILD_DIR)/synth/mqr_rx_large $(JOBS) rtl/mqr_rx_large.f

clean:
	rm -rf $(BUILD_DIR)
