# Run from the repository root: make -f dv/unit/analysis/Makefile [test|test-event|lint|elab|mutants]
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
MUTANTS      := $(UNIT_DIR)/mutants.tsv
BIN          := $(call SIM_VERILATE_BIN,$(TB_TOP),$(BUILD_DIR)/sim)

SEEDS       ?= 1 2 3 4
EVENT_SEED  ?= 1
MUTANT_SEED ?= 1

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all test test-event lint elab mutants clean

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

# Every row of the table is a deliberate test bug, applied to a copy of one file.
# A mutant counts as killed only when the run fails; a build error is not a kill.
mutants: | $(BUILD_DIR)
	@survived=0; broken=0; \
	while IFS=$$'\t' read -r id file original replacement; do \
	  case "$$id" in ''|'#'*) continue ;; esac; \
	  dir=$(BUILD_DIR)/mutants/$$id; rm -rf $$dir; mkdir -p $$dir; \
	  cp $$file $$dir/; \
	  python3 -c 'import sys; p, a, b = sys.argv[1:]; s = open(p).read(); \
	    sys.exit(2) if s.count(a) != 1 else open(p, "w").write(s.replace(a, b))' \
	    $$dir/$$(basename $$file) "$$original" "$$replacement" || { echo "mutant $$id: text not found"; broken=1; continue; }; \
	  sed "s|^$$file\$$|$$dir/$$(basename $$file)|" $(RTL_LIST) >$$dir/rtl.f; \
	  if ! $(call SIM_VERILATE,$$dir/rtl.f $(TB_LIST),$(TB_TOP),$$dir/obj) >$$dir/build.log 2>&1; then \
	    echo "mutant $$id: build failed, no verdict"; broken=1; continue; \
	  fi; \
	  if $(call SIM_VERILATE_BIN,$(TB_TOP),$$dir/obj) +verilator+seed+$(MUTANT_SEED) >$$dir/sim.log 2>&1 && \
	     grep -q '^PASS' $$dir/sim.log; then \
	    echo "mutant $$id: SURVIVED"; survived=1; \
	  elif grep -q -e '^FAIL' -e 'Assertion failed' -e 'watchdog' $$dir/sim.log; then \
	    echo "mutant $$id: killed"; \
	  else \
	    echo "mutant $$id: no verdict, see $$dir/sim.log"; broken=1; \
	  fi; \
	done <$(MUTANTS); \
	exit $$((survived | broken))

$(BUILD_DIR):
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
