# Run from the repository root: make -f dv/unit/window/Makefile [test|test-compiled|coverage|lint|elab]
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules --no-print-directory

include tools/tools.mk

UNIT_DIR  := dv/unit/window
BUILD_DIR ?= build/window
TB_LIST   := $(UNIT_DIR)/tb_fme_window.f
TB_TOP    := tb_fme_window
LINT_LIST := $(UNIT_DIR)/lint.f
ELAB_LIST := $(UNIT_DIR)/elab.f

VERILATOR ?= verilator
SLANG     ?= slang

# runs: name, seed, then plusargs and parameters
# mixed: eight pictures of five sizes, back to back, with a dependency, an abort and a
# picture without references. wide: two 640x328 pictures at the motion search's pace.
# held: read requests refused for a long spell while the head leaves a cut-short picture.
# widest: pictures as wide as the build allows, one of them with a part-filled last column.
# dependency_errors: late write acknowledgements and read errors together.
# full_busy: a full-resolution read every cycle on the same six banks, which the window
# must hold now and then for its fills. dec_busy: the same with a decimated read every
# cycle on the same seven banks. zero_limit: pictures cut to no CTU before the head reaches
# them, two back to back, between pictures that use their own fields. seq_wrap: ten pictures
# cut to no CTU at dispatch between pictures that read other planes, so the head passes more
# than half the sequence range beyond the last landed picture. placement: 28 pictures, most
# of one CTU row and varied widths, so the ring bases wrap many times, with pictures of two
# and three rows and one taller than the full-resolution ring.
RUNS := \
  mixed_small:1:+ctu_cycles=200 \
  mixed_random_latency:2:+ctu_cycles=300+latency_min=20+latency_max=400+ready_percent=40 \
  mixed_errors:3:+ctu_cycles=300+err_percent=20 \
  mixed_dependency:4:+ctu_cycles=200+ack_delay=5000 \
  mixed_large:5:+ctu_cycles=200-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  wide_steady:6:+ctu_cycles=2400+scenario=wide+steady_limit=2 \
  wide_steady_large:7:+ctu_cycles=2400+scenario=wide+steady_limit=2-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  held_request:8:+ctu_cycles=300+scenario=held+hold_cycles=3000 \
  held_request_large:9:+ctu_cycles=300+scenario=held+hold_cycles=3000-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  widest:10:+ctu_cycles=300+scenario=widest \
  widest_large:11:+ctu_cycles=300+scenario=widest-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  dependency_errors:1:+ctu_cycles=200+ack_delay=5000+err_percent=10 \
  full_busy:12:+ctu_cycles=1000+full_busy \
  full_busy_large:13:+ctu_cycles=1000+full_busy-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  dec_busy:14:+ctu_cycles=1500+dec_busy \
  dec_busy_large:15:+ctu_cycles=1500+dec_busy-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  zero_limit:16:+ctu_cycles=200+scenario=zero_limit \
  zero_limit_fast:17:+ctu_cycles=20+scenario=zero_limit \
  seq_wrap:18:+ctu_cycles=200+scenario=seq_wrap \
  seq_wrap_large:19:+ctu_cycles=200+scenario=seq_wrap-GMAX_WIDTH=3840-GMAX_HEIGHT=2160 \
  placement:20:+ctu_cycles=150+scenario=placement \
  placement_large:21:+ctu_cycles=150+scenario=placement-GMAX_WIDTH=3840-GMAX_HEIGHT=2160

run_name = $(word 1,$(subst :, ,$(1)))
run_seed = $(word 2,$(subst :, ,$(1)))
run_args = $(subst +, +,$(subst -G, -G,$(word 3,$(subst :, ,$(1)))))
# plusargs only, for the compiled simulation whose parameters are fixed at build time
run_plus = $(filter +%,$(call run_args,$(1)))
run_params = $(filter -G%,$(call run_args,$(1)))

.PHONY: all test test-compiled coverage lint elab clean

all: lint elab test test-compiled

# one simulation a run, passing only on the testbench's own PASS line
test: | $(BUILD_DIR)
	@failed=0; \
	$(foreach run,$(RUNS), \
	  log=$(BUILD_DIR)/$(call run_name,$(run)).log; \
	  if $(call SIM_RUN,$(TB_LIST),$(TB_TOP),$(call run_seed,$(run)),$(call run_args,$(run))) \
	       >$$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "window $(call run_name,$(run)): pass"; \
	  else \
	    echo "window $(call run_name,$(run)): FAIL, see $$log"; failed=1; \
	  fi;) \
	exit $$failed

# the same runs on the compiled simulation, one build for each maximum size
COMPILED_DIR := $(BUILD_DIR)/compiled

test-compiled: | $(BUILD_DIR)
	@failed=0; \
	$(foreach run,$(RUNS), \
	  dir=$(COMPILED_DIR)/$(if $(call run_params,$(run)),large,small); \
	  if [ ! -x $$dir/V$(TB_TOP) ]; then \
	    mkdir -p $$dir; \
	    $(call SIM_VERILATE,$(TB_LIST),$(TB_TOP),$$dir,$(call run_params,$(run))) \
	      >$$dir/build.log 2>&1 || { echo "window compiled build: FAIL, see $$dir/build.log"; exit 1; }; \
	  fi; \
	  log=$(COMPILED_DIR)/$(call run_name,$(run)).log; \
	  if $$dir/V$(TB_TOP) +verilator+seed+$(call run_seed,$(run)) $(call run_plus,$(run)) \
	       >$$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "window compiled $(call run_name,$(run)): pass"; \
	  else \
	    echo "window compiled $(call run_name,$(run)): FAIL, see $$log"; failed=1; \
	  fi;) \
	exit $$failed

# Line coverage comes from Verilator itself, because the simulator's compiled build
# writes coverage files without counts.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_RUNS := $(filter-out %GMAX_HEIGHT=2160,$(RUNS))

coverage: | $(BUILD_DIR)
	@mkdir -p $(COVERAGE_DIR)
	$(VERILATOR) $(SIM_VERILATE_FLAGS) --coverage-line --Mdir $(COVERAGE_DIR) -f $(TB_LIST) \
	  --top-module $(TB_TOP) >$(COVERAGE_DIR)/build.log 2>&1
	@$(foreach run,$(COVERAGE_RUNS), \
	  $(COVERAGE_DIR)/V$(TB_TOP) +verilator+seed+$(call run_seed,$(run)) $(call run_plus,$(run)) \
	    +verilator+coverage+file+$(COVERAGE_DIR)/$(call run_name,$(run)).dat \
	    >$(COVERAGE_DIR)/$(call run_name,$(run)).log 2>&1; \
	  grep -q '^PASS' $(COVERAGE_DIR)/$(call run_name,$(run)).log;)
	verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 \
	  $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DIR)/$(call run_name,$(run)).dat) \
	  | tee $(COVERAGE_DIR)/summary.txt

# both builds, with the checkers
lint: | $(BUILD_DIR)
	@for size in 3840:2160 1920:1080; do \
	  params="-GMAX_WIDTH=$${size%%:*} -GMAX_HEIGHT=$${size##*:}"; \
	  echo "lint: verilator fme_window $$params"; \
	  $(VERILATOR) --lint-only -Wall $(UNIT_DIR)/lint.vlt -f $(LINT_LIST) --top-module fme_window \
	    $$params 2>&1 | tee $(BUILD_DIR)/lint-verilator-$${size%%:*}.log; \
	done
	@echo "lint: slang fme_window"
	@$(SLANG) --quiet -f $(LINT_LIST) --top fme_window 2>&1 | tee $(BUILD_DIR)/lint-slang.log

# synthesis lint, chip rules and no latches
elab: | $(BUILD_DIR)
	@echo "elab: fme_window"
	@$(call SYN_LINT,$(ELAB_LIST),fme_window) 2>&1 | tee $(BUILD_DIR)/elab.log

$(BUILD_DIR):
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
