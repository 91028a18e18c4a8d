# make -C dv/unit/decision [test|lint|elab], or make -f dv/unit/decision/Makefile from
# the repository root. Recipes run in the root, so paths below are relative to it.
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules --no-print-directory

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
include $(ROOT)/tools/tools.mk

UNIT_DIR  := dv/unit/decision
BUILD_DIR ?= build/decision
TB_LIST   := $(UNIT_DIR)/fme_decision_tb.f
TB_TOP    := fme_decision_tb
LINT_LIST := $(UNIT_DIR)/lint.f
LINT_TOPS := fme_temporal fme_decision fme_mode_decision
ELAB_LIST := $(UNIT_DIR)/elab.f

SEEDS         ?= 1 2 3 4 5 6
PICTURES      ?= 12

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all test test-compiled coverage lint elab clean

all: lint elab test test-compiled

# one simulation a seed, passing only on the testbench's own PASS line
test:
	@cd $(ROOT) && mkdir -p $(BUILD_DIR) && failed=0; \
	for seed in $(SEEDS); do \
	  log=$(BUILD_DIR)/seed_$$seed.log; \
	  if $(call SIM_RUN,$(TB_LIST),$(TB_TOP),$$seed,+pictures=$(PICTURES)) >$$log 2>&1 && \
	     grep -q '^PASS' $$log; then \
	    echo "decision seed $$seed: pass ($$(grep -m1 'CTUs,' $$log | sed 's/^testbench: //'))"; \
	  else \
	    echo "decision seed $$seed: FAIL, see $$log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# the same seeds on the compiled simulation
COMPILED_DIR := $(BUILD_DIR)/compiled
COMPILED_BIN := $(call SIM_VERILATE_BIN,$(TB_TOP),$(COMPILED_DIR))

test-compiled:
	@cd $(ROOT) && mkdir -p $(COMPILED_DIR)
	cd $(ROOT) && $(call SIM_VERILATE,$(TB_LIST),$(TB_TOP),$(COMPILED_DIR)) >$(COMPILED_DIR)/build.log 2>&1
	@cd $(ROOT) && failed=0; \
	for seed in $(SEEDS); do \
	  log=$(COMPILED_DIR)/seed_$$seed.log; \
	  if $(COMPILED_BIN) +verilator+seed+$$seed +pictures=$(PICTURES) >$$log 2>&1 && \
	     grep -q '^PASS' $$log; then \
	    echo "decision compiled seed $$seed: pass"; \
	  else \
	    echo "decision compiled seed $$seed: FAIL, see $$log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# Line coverage comes from Verilator itself, because the simulator's compiled build
# writes coverage files without counts.
COVERAGE_DIR := $(BUILD_DIR)/coverage

coverage:
	@cd $(ROOT) && mkdir -p $(COVERAGE_DIR)
	cd $(ROOT) && $(VERILATOR) $(SIM_VERILATE_FLAGS) --coverage-line --Mdir $(COVERAGE_DIR) -f $(TB_LIST) \
	  --top-module $(TB_TOP) >$(COVERAGE_DIR)/build.log 2>&1
	@cd $(ROOT) && for seed in $(SEEDS); do \
	  $(COVERAGE_DIR)/V$(TB_TOP) +verilator+seed+$$seed +pictures=$(PICTURES) \
	    +verilator+coverage+file+$(COVERAGE_DIR)/seed_$$seed.dat >$(COVERAGE_DIR)/seed_$$seed.log 2>&1; \
	  grep -q '^PASS' $(COVERAGE_DIR)/seed_$$seed.log; \
	done
	cd $(ROOT) && verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 \
	  $(SEEDS:%=$(COVERAGE_DIR)/seed_%.dat) | tee $(COVERAGE_DIR)/summary.txt

lint:
	@cd $(ROOT) && mkdir -p $(BUILD_DIR) && for top in $(LINT_TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall $(UNIT_DIR)/lint.vlt -f $(LINT_LIST) --top-module $$top \
	    2>&1 | tee $(BUILD_DIR)/lint-verilator-$$top.log; \
	  echo "lint: slang $$top"; \
	  $(SLANG) --quiet -f $(LINT_LIST) --top $$top 2>&1 | tee $(BUILD_DIR)/lint-slang-$$top.log; \
	done

# synthesis lint, chip rules and no latches
elab:
	@cd $(ROOT) && mkdir -p $(BUILD_DIR) && for top in $(LINT_TOPS); do \
	  echo "elab: $$top"; \
	  $(call SYN_LINT,$(ELAB_LIST),$$top) 2>&1 | tee $(BUILD_DIR)/elab-$$top.log; \
	done

$(BUILD_DIR):
	mkdir -p $@

clean:
	cd $(ROOT) && rm -rf $(BUILD_DIR)
