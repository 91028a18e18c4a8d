# Run from the repository root: make -f dv/unit/analysis/Makefile [test|test-event|lint|elab]
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules --no-print-directory

include tools/tools.mk

UNIT_DIR     := dv/unit/analysis
BUILD_DIR    ?= build/analysis
RTL_LIST     := $(UNIT_DIR)/fme_analysis_rtl.f
CHECKER_LIST := $(UNIT_DIR)/fme_analysis_checkers.f
TB_LIST      := $(UNIT_DIR)/fme_analysis_tb.f
TB_TOP       := fme_analysis_tb
LINT_TOP     := fme_analysis
BIN          := $(call SIM_VERILATE_BIN,$(TB_TOP),$(BUILD_DIR)/sim)

SEEDS       ?= 1 2 3 4
EVENT_SEED  ?= 1

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all test test-event lint elab clean

all: lint elab test

$(BIN): $(shell cat $(RTL_LIST) $(CHECKER_LIST)) $(UNIT_DIR)/fme_analysis_tb.sv | $(BUILD_DIR)
	$(call SIM_VERILATE,$(RTL_LIST) $(TB_LIST),$(TB_TOP),$(BUILD_DIR)/sim) \
	  >$(BUILD_DIR)/sim-build.log 2>&1 || { tail -20 $(BUILD_DIR)/sim-build.log; exit 1; }

# one run a seed, passing only on the testbench's own PASS line
test: $(BIN)
	@failed=0; \
	for seed in $(SEEDS); do \
	  log=$(BUILD_DIR)/seed_$$seed.log; \
	  if $(BIN) +verilator+seed+$$seed +seed=$$seed >$$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "analysis seed $$seed: pass, $$(grep -m1 '^throughput' $$log)"; \
	  else \
	    echo "analysis seed $$seed: FAIL, see $$log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# the same testbench under the event simulator
test-event: | $(BUILD_DIR)
	@log=$(BUILD_DIR)/event_$(EVENT_SEED).log; \
	if $(call SIM_RUN,$(RTL_LIST) $(TB_LIST),$(TB_TOP),$(EVENT_SEED),+seed=$(EVENT_SEED)) \
	     >$$log 2>&1 && grep -q '^PASS' $$log; then \
	  echo "analysis event seed $(EVENT_SEED): pass"; \
	else \
	  echo "analysis event seed $(EVENT_SEED): FAIL, see $$log"; exit 1; \
	fi

lint: | $(BUILD_DIR)
	@echo "lint: verilator $(LINT_TOP)"
	@$(VERILATOR) --lint-only -Wall $(UNIT_DIR)/lint.vlt -f $(RTL_LIST) -f $(CHECKER_LIST) \
	  --top-module $(LINT_TOP) 2>&1 | tee $(BUILD_DIR)/lint-verilator.log
	@echo "lint: slang $(LINT_TOP)"
	@$(SLANG) --quiet -f $(RTL_LIST) -f $(CHECKER_LIST) --top $(LINT_TOP) 2>&1 \
	  | tee $(BUILD_DIR)/lint-slang.log

# synthesis lint, chip rules and no latches
elab: | $(BUILD_DIR)
	@echo "elab: $(LINT_TOP)"
	@$(call SYN_LINT,$(RTL_LIST),$(LINT_TOP)) 2>&1 | tee $(BUILD_DIR)/elab.log

$(BUILD_DIR):
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
