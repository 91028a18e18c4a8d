# Unit testbench of the motion search, run from any folder:
#   make -C dv/unit/motion test       both builds in the compiled simulator
#   make -C dv/unit/motion event      both builds in the event simulator

ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk

BUILD_DIR := build/motion
FILE_LISTS := dv/unit/motion/tb_fme_motion.f
TOP := tb_fme_motion
ENGINE_BUILDS := 4 1

# The model loops are kept rolled, because unrolling them inside the testbench tasks
# makes a C++ file too large to compile.
VERILATE_OPTIONS = -GENGINES=$(1) --output-split 20000 --unroll-count 4

.PHONY: test event lint $(addprefix test-,$(ENGINE_BUILDS)) $(addprefix event-,$(ENGINE_BUILDS))

test: $(addprefix test-,$(ENGINE_BUILDS))

event: $(addprefix event-,$(ENGINE_BUILDS))

$(addprefix test-,$(ENGINE_BUILDS)): test-%:
	cd $(ROOT) && mkdir -p $(BUILD_DIR) && \
	$(call SIM_VERILATE,$(FILE_LISTS),$(TOP),$(BUILD_DIR)/engines$*,$(call VERILATE_OPTIONS,$*))
	cd $(ROOT) && $(call SIM_VERILATE_BIN,$(TOP),$(BUILD_DIR)/engines$*) | tee $(BUILD_DIR)/engines$*.log
	grep -q '^PASS' $(ROOT)/$(BUILD_DIR)/engines$*.log

$(addprefix event-,$(ENGINE_BUILDS)): event-%:
	cd $(ROOT) && mkdir -p $(BUILD_DIR) && \
	$(call SIM_RUN,$(FILE_LISTS),$(TOP),$(SIM_SEED),-GENGINES=$*) | tee $(BUILD_DIR)/event$*.log
	grep -q '^PASS' $(ROOT)/$(BUILD_DIR)/event$*.log

lint:
	cd $(ROOT) && for engines in $(ENGINE_BUILDS); do \
	  verilator --lint-only -Wall -GENGINES=$$engines rtl/motion/fme_motion_lint.vlt \
	    rtl/fme_pkg.sv -f rtl/fme_common.f -f rtl/motion/fme_motion.f --top-module fme_motion || exit 1; \
	  slang -G ENGINES=$$engines rtl/fme_pkg.sv -f rtl/fme_common.f -f rtl/motion/fme_motion.f \
	    rtl/checkers/fme_ram_sp_checker.sv rtl/checkers/fme_ram_1r1w_checker.sv \
	    rtl/checkers/fme_motion_checker.sv rtl/checkers/fme_motion_coarse_checker.sv \
	    rtl/checkers/fme_motion_binds.sv --top fme_motion || exit 1; \
	done
