SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

include ../../../tools/tools.mk

# every command runs from the repository root
ROOT  := ../../..
BUILD := build/job
LISTS := dv/unit/regs/regs.f
TOP   := tb_regs
DPI   := dv/unit/regs/regs_dpi.c -Iinclude
SEEDS ?= 1 2 3
# The epoch wrap takes 65,536 commits, about 4 million cycles, so the event simulator
# runs it with the first seed of each build only. The compiled run of make test leaves
# it out, because it takes minutes there against seconds in the event simulator, and
# make coverage runs it compiled (VERILATE_WRAP=+epoch_wrap runs it here too).
WRAP_SEEDS ?= $(firstword $(SEEDS))
VERILATE_WRAP ?=
SMALL := -GCONTEXTS=4 -GENGINES=1 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1080

.PHONY: test sim sim-small verilate

test: sim sim-small verilate

# A run passes only with exit 0 and the PASS line, so a run that stops early fails.
define run_checked
	if ! $(1) > $(2) 2>&1 || ! grep -q '^PASS$$' $(2); then \
	  tail -n 30 $(2); echo "FAIL: $(2)"; exit 1; \
	fi; echo "pass: $(2)"
endef

wrap_option = wrap=; for w in $(WRAP_SEEDS); do if [ $$w = $$seed ]; then wrap=+epoch_wrap; fi; done

sim:
	cd $(ROOT) && mkdir -p $(BUILD) && for seed in $(SEEDS); do \
	  $(wrap_option); \
	  $(call run_checked,$(call SIM_RUN,$(LISTS),$(TOP),$$seed,$(DPI) $$wrap),$(BUILD)/regs_large_$$seed.log); \
	done

sim-small:
	cd $(ROOT) && mkdir -p $(BUILD) && for seed in $(SEEDS); do \
	  $(wrap_option); \
	  $(call run_checked,$(call SIM_RUN,$(LISTS),$(TOP),$$seed,$(DPI) $(SMALL) $$wrap),$(BUILD)/regs_small_$$seed.log); \
	done

verilate:
	cd $(ROOT) && mkdir -p $(BUILD)/verilator && \
	  $(call SIM_VERILATE,$(LISTS),$(TOP),$(BUILD)/verilator,dv/unit/regs/regs_dpi.c -CFLAGS -I$(abspath $(ROOT)/include)) \
	  > $(BUILD)/verilate.log 2>&1 || { tail -n 30 $(BUILD)/verilate.log; exit 1; }
	cd $(ROOT) && $(call run_checked,$(call SIM_VERILATE_BIN,$(TOP),$(BUILD)/verilator) +verilator+seed+5 $(VERILATE_WRAP),$(BUILD)/regs_verilator.log)
