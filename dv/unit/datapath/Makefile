# Unit testbenches of the AXI manager, source fetch and record writer.
# Run from the repository root: make -f dv/unit/datapath/Makefile test
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules

include tools/tools.mk

DATAPATH_DIR   := dv/unit/datapath
DATAPATH_BUILD ?= build/datapath
DATAPATH_FILES := $(DATAPATH_DIR)/datapath.f
DATAPATH_TESTS := tb_fme_axi_manager tb_fme_source_fetch tb_fme_record_writer
DATAPATH_SEEDS ?= 1 2 3
# plusargs of every run, for example the memory's +write_latency=200
DATAPATH_ARGS  ?=

VERILATOR ?= verilator
SLANG     ?= slang

# RTL of the three units, package first, for lint
DATAPATH_RTL := rtl/fme_pkg.sv rtl/common/fme_fifo.sv rtl/common/fme_skid.sv rtl/common/fme_ram_1r1w.sv -f rtl/fme_macros.f \
                rtl/axi/fme_axi_manager.sv rtl/source/fme_decimator.sv rtl/source/fme_source_fetch.sv \
                rtl/writer/fme_record_writer.sv
DATAPATH_CHECKERS := rtl/checkers/fme_axi_manager_checker.sv rtl/checkers/fme_source_fetch_checker.sv \
                     rtl/checkers/fme_record_writer_checker.sv rtl/checkers/fme_record_writer_twin.sv
DATAPATH_TOPS := fme_axi_manager fme_source_fetch fme_record_writer

.PHONY: test lint $(addprefix test-,$(DATAPATH_TESTS)) $(addprefix lint-,$(DATAPATH_TOPS))

test: $(addprefix test-,$(DATAPATH_TESTS))

# every seed of a test runs in turn, and any failing seed fails the target
$(addprefix test-,$(DATAPATH_TESTS)): test-%: | $(DATAPATH_BUILD)
	for seed in $(DATAPATH_SEEDS); do \
	  echo "sim: $* seed $$seed"; \
	  $(call SIM_RUN,$(DATAPATH_FILES),$*,$$seed,$(DATAPATH_DIR)/$*.sv $(DATAPATH_ARGS)) \
	    > $(DATAPATH_BUILD)/$*-$$seed.log 2>&1 || { tail -20 $(DATAPATH_BUILD)/$*-$$seed.log; exit 1; }; \
	  grep -q "^$*: PASS" $(DATAPATH_BUILD)/$*-$$seed.log || { tail -20 $(DATAPATH_BUILD)/$*-$$seed.log; exit 1; }; \
	  tail -2 $(DATAPATH_BUILD)/$*-$$seed.log; \
	done

# The unit tops leave most package constants unused, which the full build does not.
# Those UNUSEDPARAM warnings of the package are the only ones set aside here.
lint: $(addprefix lint-,$(DATAPATH_TOPS))

$(addprefix lint-,$(DATAPATH_TOPS)): lint-%: | $(DATAPATH_BUILD)
	status=0; $(VERILATOR) --lint-only -Wall $(DATAPATH_RTL) $(DATAPATH_CHECKERS) rtl/checkers/fme_datapath_binds.sv \
	  --top-module $* > $(DATAPATH_BUILD)/verilator-$*.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] && ! grep -q '^%Error: Exiting due to [0-9]* warning' $(DATAPATH_BUILD)/verilator-$*.log; then \
	  cat $(DATAPATH_BUILD)/verilator-$*.log; exit 1; fi
	grep '^%' $(DATAPATH_BUILD)/verilator-$*.log | grep -v '^%Error: Exiting due to' \
	  | grep -v "^%Warning-UNUSEDPARAM: rtl/fme_pkg.sv" > $(DATAPATH_BUILD)/verilator-$*.findings || true
	if [ -s $(DATAPATH_BUILD)/verilator-$*.findings ]; then cat $(DATAPATH_BUILD)/verilator-$*.findings; exit 1; fi
	$(SLANG) --quiet $(DATAPATH_RTL) $(DATAPATH_CHECKERS) rtl/checkers/fme_datapath_binds.sv --top $* \
	  2>&1 | tee $(DATAPATH_BUILD)/slang-$*.log
	echo "lint: $* clean"

$(DATAPATH_BUILD):
	mkdir -p $@
