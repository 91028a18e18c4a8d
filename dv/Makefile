SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules --no-print-directory

include ../tools/tools.mk

# Recipes run from the repository root, because file lists name paths from there.
ROOT := $(abspath ..)

BUILD_DIR ?= build
TESTS_DIR := $(BUILD_DIR)/tests
SIM_DIR   := $(BUILD_DIR)/sim
RESULTS   := $(TESTS_DIR)/results.txt
STEP       = dv/scripts/run_step.sh $(RESULTS)

# cases in dv/tests/cases, a short list for CI and for test-full every case but the measurement
# ones and the full-HD pan, which runs past the step limit (make test CASES=pan_hd runs it alone)
ALL_CASES         := $(sort $(basename $(notdir $(wildcard tests/cases/*.json))))
LONG_CASES        ?= pan_hd
CASES             ?= quick_testsrc pan_testsrc edge_partial no_refs malformed_skip address_4g geometry_change \
                     multi_context retune_queued read_error_dependent abort_queued doorbell_timing \
                     tall_1080 ref1_only unused_ref1 diagonal_ties crafted_colmv many_pictures \
                     coarse_range_y36 coarse_bottom_row coarse_narrow_x dependency_chain \
                     descriptor_read_error window_read_errors write_error_last write_error_middle commit_rejected \
                     stale_epoch register_port all_contexts_busy write_error_read_error write_error_abort \
                     write_error_dependency write_first_read_error write_first_abort read_error_second_last \
                     abort_all_started window_step0_narrow window_zero_limit window_seq_wrap \
                     window_ring_share window_ring_cut coarse_partial_noise coarse_activity_gate \
                     coarse_tiny_ctus read_error_first_ctu window_rows3_mixed window_tall_short \
                     window_rows23_range
# cases that use more contexts than the small build has, left out there
LARGE_CASES       ?= window_rows23_range
FULL_CASES        ?= $(filter-out $(PERF_CASE) $(LONG_CASES) $(PERF_MEASURED) $(TIMING_ALL),$(ALL_CASES))
EVENT_CASES       ?= quick_testsrc
IRQ_CASE          ?= quick_testsrc
STALL_CASE        ?= quick_testsrc
NOTIFY_STALL      ?= 1000
RANDOM_STATE_CASE ?= quick_testsrc
RESET_CASE        ?= pan_testsrc
RESET_AT          ?= 3000
RESET_CYCLES      ?= 25
RESET_ERROR_CASE  ?= read_error_first_ctu
RESET_ERROR_AT    ?= 1000
ERROR_DATA_CASE   ?= read_error_dependent
ERROR_DATA_UNDEFINED ?= 0:1:5
PERF_CASE         ?= pan_edges
PERF_LATENCY      ?= 200
PERF_BUILDS       ?= large small
PERF_MIN_SHARE    ?= 98
SEED              ?= 1
STEP_LIMIT        ?= 900
PERF_LIMIT        ?= 3600
RELEASE_LIMIT     ?= 10800
KNOWN_ISSUES      ?=

BUILDS         ?= large small
RTL_LIST_large ?= rtl/fme_large.f
RTL_LIST_small ?= rtl/fme_small.f
TOP_large      := fme_top_large
TOP_small      := fme_top_small
DEFINES_large  :=
DEFINES_small  := +define+FME_SMALL
CHECKER_LISTS  ?= rtl/checkers/fme_checkers.f
MACRO_LISTS    ?= rtl/fme_macros.f
TB_LIST        ?= dv/tb/tb.f
TB_TOP         := tb_fme

# sustained cycles per CTU allowed by the requirements
PERF_CYCLES_large ?= 2500
PERF_CYCLES_small ?= 10000

# measurement cases short enough for make test, and the release measurements of make perf
PERF_QUICK_large   ?= narrow_column switch_2160_1080 wide_pan window_step0_wide wide_sustained \
                      window_alternating $(TRUTH_QUICK) truth_edge_512x192_26_n42_seed1
PERF_QUICK_small   ?= narrow_column $(TRUTH_QUICK) truth_edge_384x128_46_n54_seed1
# two truth clips, one noise and one smooth still, that make test runs as well
TRUTH_QUICK ?= truth_noise_30_2_seed1 truth_smooth_n120_n52_seed1
# true displacement on noise and smooth stills at displacements off the 4-sample grid and near
# the range limits, two stills each
TRUTH_CLIPS ?= truth_noise_30_2_seed1 truth_noise_30_2_seed2 truth_noise_n61_n7_seed1 \
               truth_noise_n61_n7_seed2 truth_noise_13_45_seed1 truth_noise_13_45_seed2 \
               truth_noise_n120_n52_seed1 truth_noise_n120_n52_seed2 truth_noise_125_n61_seed1 \
               truth_noise_125_n61_seed2 truth_noise_512x256_30_2_seed1 truth_smooth_30_2_seed1 \
               truth_smooth_30_2_seed2 truth_smooth_n61_n7_seed1 truth_smooth_n61_n7_seed2 \
               truth_smooth_13_45_seed1 truth_smooth_13_45_seed2 truth_smooth_n120_n52_seed1 \
               truth_smooth_n120_n52_seed2 truth_smooth_125_n61_seed1 truth_smooth_125_n61_seed2 \
               truth_smooth_512x256_30_2_seed1
# true windows across the top or left picture edge on hashed noise stills, two stills each, at the
# picture size of one build
TRUTH_EDGE_large ?= truth_edge_512x192_26_n42_seed1 truth_edge_512x192_26_n42_seed2 \
                    truth_edge_512x192_46_n54_seed1 truth_edge_512x192_46_n54_seed2 \
                    truth_edge_512x192_n87_n10_seed1 truth_edge_512x192_n87_n10_seed2
TRUTH_EDGE_small ?= truth_edge_384x128_26_n42_seed1 truth_edge_384x128_26_n42_seed2 \
                    truth_edge_384x128_46_n54_seed1 truth_edge_384x128_46_n54_seed2 \
                    truth_edge_384x128_n87_n10_seed1 truth_edge_384x128_n87_n10_seed2
PERF_RELEASE_large ?= perf_2160p perf_contexts_large perf_contexts_large_1920 perf_contexts_narrow \
                      perf_contexts_rows2 perf_contexts_rows3 truth_horizontal truth_vertical truth_noise \
                      truth_testsrc $(TRUTH_CLIPS) $(TRUTH_EDGE_large)
PERF_RELEASE_small ?= perf_1080p perf_contexts_small $(TRUTH_CLIPS) $(TRUTH_EDGE_small)

PERF_MEASURED       = $(sort $(foreach build,large small,$(PERF_QUICK_$(build)) $(PERF_RELEASE_$(build))))

# run options of the measurement cases, expanded with build set
PERF_HELD    = +max_cycles_per_ctu=$(PERF_CYCLES_$(build))
PERF_TRUTH   = +require_true_displacement +min_true_displacement=$(PERF_MIN_SHARE)
PERF_ARGS_narrow_column       = +sustained_after=2
PERF_ARGS_perf_2160p          = +sustained_after=2 $(PERF_HELD) $(PERF_TRUTH)
PERF_ARGS_perf_1080p          = +sustained_after=2 $(PERF_HELD)
PERF_ARGS_perf_contexts_large = +sustained_after=1 $(PERF_HELD)
PERF_ARGS_perf_contexts_small = +sustained_after=1 $(PERF_HELD)
PERF_ARGS_perf_contexts_large_1920 = $(PERF_HELD)
PERF_ARGS_perf_contexts_narrow = +sustained_after=1 $(PERF_HELD)
PERF_ARGS_perf_contexts_rows2 = $(PERF_ARGS_perf_contexts_narrow)
PERF_ARGS_perf_contexts_rows3 = $(PERF_ARGS_perf_contexts_narrow)
PERF_ARGS_truth_horizontal    = $(PERF_TRUTH)
PERF_ARGS_truth_vertical      = $(PERF_TRUTH)
PERF_ARGS_truth_noise         = $(PERF_TRUTH)
PERF_ARGS_truth_testsrc       = $(PERF_TRUTH)
PERF_ARGS_wide_sustained      = +sustained_after=2 $(PERF_HELD)
PERF_ARGS_window_alternating  = +sustained_after=1 $(PERF_HELD)
TRUTH_ALL = $(TRUTH_CLIPS) $(TRUTH_EDGE_large) $(TRUTH_EDGE_small)
$(foreach clip,$(TRUTH_ALL),$(eval PERF_ARGS_$(clip) = $$(PERF_TRUTH)))

# failing measurements kept in, each also a known issue in the README
PERF_KNOWN ?= perf-large-truth_edge_512x192_46_n54_seed2 perf-small-truth_edge_384x128_26_n42_seed1 \
              perf-small-truth_edge_384x128_26_n42_seed2 perf-small-truth_edge_384x128_46_n54_seed2

# Reconfiguration cost and requests that meet in one cycle. Each retune case runs after its
# reference, the same case without the retune, with the memory and notify port held to fixed
# timing, so the two runs differ only by the retune. Reads and write responses both take the
# fixed 40 cycles, from the AR handshake and from the last W handshake, with no gaps.
TIMING_PAIRS ?= retune_range retune_geometry
TIMING_PAIR_BUILDS ?= $(BUILDS)
TIMING_CASES ?= same_cycle_registers commit_at_dispatch commit_at_retire doorbell_in_abort commit_back_to_back
TIMING_FIXED ?= +latency=40 +notify_ready=100 +ar_ready=100 +aw_ready=100 +w_ready=100 +r_gap=0 +r_switch=0 +b_gap=0
TIMING_COVERS_same_cycle_registers ?= cov_w1c_with_event,cov_pop_at_post,cov_partial_strobe
TIMING_COVERS_commit_at_dispatch   ?= cov_commit_at_dispatch_check,cov_table_write_at_dispatch_read
TIMING_COVERS_commit_at_retire     ?= cov_commit_at_last_ctu_retire
TIMING_COVERS_doorbell_in_abort    ?= cov_doorbell_during_abort
# the steered writes need the descriptor read to land after the host has sent its address
CASE_ARGS_commit_at_dispatch ?= +latency=40
CASE_ARGS_doorbell_in_abort  ?= +latency=200
TIMING_ALL = $(TIMING_CASES) $(TIMING_PAIRS) $(addsuffix _ref,$(TIMING_PAIRS))

# run options of single cases
CASE_ARGS_abort_queued ?= +latency=200
CASE_ARGS_window_ring_share ?= +latency_max=150
CASE_ARGS_window_seq_wrap ?= +latency=2 +notify_ready=100 +ar_ready=100 +aw_ready=100 +w_ready=100 +r_gap=0 \
                             +r_switch=0 +b_gap=0

UNIT_DIRS ?= $(patsubst %/Makefile,%,$(wildcard unit/*/Makefile))

sim_lists = $(RTL_LIST_$(1)) $(MACRO_LISTS) $(CHECKER_LISTS) $(TB_LIST)
sim_bin   = $(call SIM_VERILATE_BIN,$(TB_TOP),$(SIM_DIR)/$(1))

# Every build keeps its registers unset at power-up, so the random start state
# is chosen at run time and the same executable serves every run.
VERILATE_EXTRA ?= --x-initial unique

# Independent steps run in parallel, one job a core. Each step writes its own log and
# result line, and output is kept together by step.
JOBS ?= $(shell nproc)
PARALLEL = $(MAKE) -j$(JOBS) --output-sync=target

# seeded random cases, four a build in test and as many as SEEDS names in random
# Seeds 1 to 4 draw no write error, so test adds one seed a build that draws one.
RANDOM_SEEDS ?= 1 2 3 4
SEEDS        ?= $(RANDOM_SEEDS)
RANDOM_WRITE_ERROR_large ?= 22
RANDOM_WRITE_ERROR_small ?= 26
RANDOM_STEPS  = $(foreach build,$(BUILDS),$(foreach seed,$(SEEDS) $(RANDOM_EXTRA_$(build)),$(build)-random-$(seed)))

.PHONY: mutant-top model test test-steps test-full perf perf-build perf-steps perf-quick perf-release random \
        random-steps timing timing-steps generate verilate sims unit summary clean-results

test:
	@$(MAKE) clean-results
	@$(PARALLEL) test-steps SEEDS="$(RANDOM_SEEDS)" TIMING_PAIR_BUILDS=large \
	  RANDOM_EXTRA_large="$(RANDOM_WRITE_ERROR_large)" RANDOM_EXTRA_small="$(RANDOM_WRITE_ERROR_small)"
	@$(MAKE) summary


test-full:
	@$(MAKE) test CASES="$(FULL_CASES)"

perf:
	@$(MAKE) clean-results
	@$(PARALLEL) perf-steps perf-quick perf-release
	@$(MAKE) summary

# the retunes at the small build take about five minutes, so test runs them at the large build only
timing:
	@$(MAKE) clean-results
	@$(PARALLEL) timing-steps
	@$(MAKE) summary

random:
	@$(MAKE) clean-results
	@$(PARALLEL) random-steps
	@$(MAKE) summary

perf-build: $(addprefix verilate-,$(PERF_BUILDS))

# the measurements, also part of test
perf-steps: $(addprefix perf-,$(PERF_BUILDS))

$(addprefix perf-,$(PERF_BUILDS)): perf-%: verilate-% generate-$(PERF_CASE)
	@cd $(ROOT) && MEASURE_TARGET="make -C dv perf, $* build" \
	  $(STEP) perf-$*-$(PERF_CASE) $(TESTS_DIR)/$(PERF_CASE)/perf-$*.log tb $(PERF_LIMIT) \
	    $(call sim_bin,$*) +case=$(TESTS_DIR)/$(PERF_CASE) +seed=$(SEED) +latency=$(PERF_LATENCY) \
	    +require_true_displacement +min_true_displacement=$(PERF_MIN_SHARE) \
	    +max_cycles_per_ctu=$(PERF_CYCLES_$*)

# the top-level test of the mutant rows whose test is top, one build
MUTANT_CASES ?= quick_testsrc edge_partial multi_context abort_queued many_pictures read_error_first_ctu
mutant-top: clean-results
	@cd $(ROOT) && $(foreach case,$(MUTANT_CASES),$(call gen_step,$(case));) true
	@cd $(ROOT) && $(call verilate_step,large)
	@cd $(ROOT) && $(foreach case,$(MUTANT_CASES), \
	  $(STEP) large-$(case) $(TESTS_DIR)/$(case)/large.log tb $(STEP_LIMIT) \
	    $(call sim_bin,large) +case=$(TESTS_DIR)/$(case) +seed=$(SEED) $(CASE_ARGS_$(case));) true
	@cd $(ROOT) && dv/scripts/summary.sh $(RESULTS)

clean-results:
	@cd $(ROOT) && mkdir -p $(TESTS_DIR) && rm -f $(RESULTS)

# case generation, failing clearly while the generator is absent
define gen_step
if [ -f dv/model/gen_case.py ]; then \
  $(STEP) generate-$(1) $(TESTS_DIR)/$(1)/generate.log plain $(STEP_LIMIT) \
    python3 dv/model/gen_case.py dv/tests/cases/$(1).json --out $(TESTS_DIR)/$(1); \
else \
  echo "FAIL generate-$(1) (dv/model/gen_case.py is missing, so no case can be generated)" | tee -a $(RESULTS); \
fi
endef

define verilate_step
$(STEP) verilate-$(1) $(SIM_DIR)/$(1)/verilate.log plain $(STEP_LIMIT) \
  $(call SIM_VERILATE,$(call sim_lists,$(1)),$(TB_TOP),$(SIM_DIR)/$(1),$(VERILATE_EXTRA) $(DEFINES_$(1)))
endef

# one target a step, so that make runs them side by side
GENERATED = $(sort $(CASES) $(EVENT_CASES) $(IRQ_CASE) $(STALL_CASE) $(RANDOM_STATE_CASE) $(RESET_CASE) \
                   $(RESET_ERROR_CASE) $(ERROR_DATA_CASE))

generate: $(addprefix generate-,$(GENERATED))

$(addprefix generate-,$(sort $(GENERATED) $(PERF_CASE) $(PERF_MEASURED) $(TIMING_ALL))):
	@cd $(ROOT) && $(call gen_step,$(patsubst generate-%,%,$@))

verilate: $(addprefix verilate-,$(BUILDS))

$(addprefix verilate-,$(sort $(BUILDS) $(PERF_BUILDS))):
	@cd $(ROOT) && $(call verilate_step,$(patsubst verilate-%,%,$@))

# a case on a build, "<build>-<case>"
CASES_OF_small = $(filter-out $(LARGE_CASES),$(CASES))
CASES_OF_large = $(CASES)
CASE_STEPS = $(foreach build,$(BUILDS),$(addprefix $(build)-,$(CASES_OF_$(build))))

sims: $(CASE_STEPS) small-$(IRQ_CASE)-irq large-$(IRQ_CASE)-irq $(addsuffix -$(STALL_CASE)-stall,large small) \
      large-$(RESET_CASE)-reset large-$(RESET_ERROR_CASE)-reset large-$(ERROR_DATA_CASE)-error-data \
      large-$(RANDOM_STATE_CASE)-random-state $(addprefix event-large-,$(EVENT_CASES)) \
      event-small-$(RANDOM_STATE_CASE)-random-state

step_build = $(firstword $(subst -, ,$(1)))
step_case  = $(patsubst $(call step_build,$(1))-%,%,$(1))

.SECONDEXPANSION:
$(CASE_STEPS): verilate-$$(call step_build,$$@) generate-$$(call step_case,$$@)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(call step_case,$@)/$(call step_build,$@).log tb $(STEP_LIMIT) \
	  $(call sim_bin,$(call step_build,$@)) +case=$(TESTS_DIR)/$(call step_case,$@) +seed=$(SEED) \
	  $(CASE_ARGS_$(call step_case,$@))

$(addsuffix -$(IRQ_CASE)-irq,large small): %-$(IRQ_CASE)-irq: verilate-% generate-$(IRQ_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(IRQ_CASE)/$*-irq.log tb $(STEP_LIMIT) \
	  $(call sim_bin,$*) +case=$(TESTS_DIR)/$(IRQ_CASE) +seed=$(SEED) +irq +notify_ready=30

# every notify beat held for NOTIFY_STALL cycles, so write responses of later CTUs arrive behind it
$(addsuffix -$(STALL_CASE)-stall,large small): %-$(STALL_CASE)-stall: verilate-% generate-$(STALL_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(STALL_CASE)/$*-stall.log tb $(STEP_LIMIT) \
	  $(call sim_bin,$*) +case=$(TESTS_DIR)/$(STALL_CASE) +seed=$(SEED) +notify_stall=$(NOTIFY_STALL)

large-$(RESET_CASE)-reset: verilate-large generate-$(RESET_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(RESET_CASE)/large-reset.log tb $(STEP_LIMIT) \
	  $(call sim_bin,large) +case=$(TESTS_DIR)/$(RESET_CASE) +seed=$(SEED) \
	  +reset_at=$(RESET_AT) +reset_cycles=$(RESET_CYCLES)

# The reset comes once the first pass has used its failed burst and before any completion,
# so the error that the rerun script arms again falls on the first source job after reset.
large-$(RESET_ERROR_CASE)-reset: verilate-large generate-$(RESET_ERROR_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(RESET_ERROR_CASE)/large-reset.log tb $(STEP_LIMIT) \
	  $(call sim_bin,large) +case=$(TESTS_DIR)/$(RESET_ERROR_CASE) +seed=$(SEED) \
	  +reset_at=$(RESET_ERROR_AT) +reset_cycles=$(RESET_CYCLES)

large-$(ERROR_DATA_CASE)-error-data: verilate-large generate-$(ERROR_DATA_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(ERROR_DATA_CASE)/large-error-data.log tb \
	  $(STEP_LIMIT) $(call sim_bin,large) +case=$(TESTS_DIR)/$(ERROR_DATA_CASE) +seed=$(SEED) +error_junk \
	  +undefined_from=$(ERROR_DATA_UNDEFINED)

large-$(RANDOM_STATE_CASE)-random-state: verilate-large generate-$(RANDOM_STATE_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(RANDOM_STATE_CASE)/large-random-state.log tb $(STEP_LIMIT) \
	  $(call sim_bin,large) +case=$(TESTS_DIR)/$(RANDOM_STATE_CASE) +seed=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(addprefix event-large-,$(EVENT_CASES)): event-large-%: generate-%
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$*/event-large.log tb $(STEP_LIMIT) \
	  $(call SIM_RUN,$(call sim_lists,large),$(TB_TOP),$(SEED),+case=$(TESTS_DIR)/$* +seed=$(SEED))

event-small-$(RANDOM_STATE_CASE)-random-state: generate-$(RANDOM_STATE_CASE)
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$(RANDOM_STATE_CASE)/event-small-random-state.log tb $(STEP_LIMIT) \
	  $(call SIM_RUN,$(call sim_lists,small),$(TB_TOP),$(SEED), \
	    $(call SIM_RANDOM_STATE,$(SEED),$(TOP_small)) $(DEFINES_small) +case=$(TESTS_DIR)/$(RANDOM_STATE_CASE) +seed=$(SEED))

# measurement cases, "perf-<build>-<case>", short ones in test and the release ones in perf
PERF_QUICK_STEPS   = $(foreach build,$(PERF_BUILDS),$(addprefix perf-$(build)-,$(PERF_QUICK_$(build))))
PERF_RELEASE_STEPS = $(foreach build,$(PERF_BUILDS),$(addprefix perf-$(build)-,$(PERF_RELEASE_$(build))))
PERF_STEPS         = $(sort $(PERF_QUICK_STEPS) $(PERF_RELEASE_STEPS))

perf-quick: $(PERF_QUICK_STEPS)

perf-release: $(PERF_RELEASE_STEPS)

$(PERF_STEPS): perf-%: verilate-$$(call step_build,$$*) generate-$$(call step_case,$$*)
	@cd $(ROOT) && $(foreach build,$(call step_build,$*),$(foreach case,$(call step_case,$*), \
	  MEASURE_TARGET="$(if $(filter $(case),$(PERF_RELEASE_$(build))),make -C dv perf,make test), $(build) build" \
	  $(STEP) $@ $(TESTS_DIR)/$(case)/perf-$(build).log tb \
	    $(if $(filter $(case),$(PERF_RELEASE_$(build))),$(RELEASE_LIMIT),$(PERF_LIMIT)) \
	    $(call sim_bin,$(build)) +case=$(TESTS_DIR)/$(case) +seed=$(SEED) +latency=$(PERF_LATENCY) \
	    $(PERF_ARGS_$(case))))

# reconfiguration and same-cycle cases, each with the cover points it must hit, and each retune
# after its reference run. commit_back_to_back gives the register access time of another
# context behind a rejected COMMIT.
TIMING_STEPS      = $(foreach build,$(BUILDS),$(addprefix $(build)-,$(TIMING_CASES)))
TIMING_PAIR_STEPS = $(foreach build,$(TIMING_PAIR_BUILDS),$(addprefix $(build)-,$(TIMING_PAIRS)))

timing-steps: $(TIMING_STEPS) $(TIMING_PAIR_STEPS)

$(TIMING_STEPS): verilate-$$(call step_build,$$@) generate-$$(call step_case,$$@)
	@cd $(ROOT) && MEASURE_TARGET="make -C dv timing, $(call step_build,$@) build" \
	  $(STEP) $@ $(TESTS_DIR)/$(call step_case,$@)/$(call step_build,$@).log tb $(STEP_LIMIT) \
	    $(call sim_bin,$(call step_build,$@)) +case=$(TESTS_DIR)/$(call step_case,$@) +seed=$(SEED) \
	    $(CASE_ARGS_$(call step_case,$@)) +require_cover=$(TIMING_COVERS_$(call step_case,$@))

$(TIMING_PAIR_STEPS): verilate-$$(call step_build,$$@) generate-$$(call step_case,$$@) \
                      generate-$$(call step_case,$$@)_ref
	@cd $(ROOT) && $(foreach build,$(call step_build,$@),$(foreach pair,$(call step_case,$@), \
	  $(STEP) $@_ref $(TESTS_DIR)/$(pair)_ref/$(build).log tb $(STEP_LIMIT) \
	    $(call sim_bin,$(build)) +case=$(TESTS_DIR)/$(pair)_ref +seed=$(SEED) $(TIMING_FIXED) \
	    +timing_out=$(TESTS_DIR)/$(pair)_ref/starts-$(build).txt && \
	  MEASURE_TARGET="make -C dv timing, $(build) build" \
	  $(STEP) $@ $(TESTS_DIR)/$(pair)/$(build).log tb $(STEP_LIMIT) \
	    $(call sim_bin,$(build)) +case=$(TESTS_DIR)/$(pair) +seed=$(SEED) $(TIMING_FIXED) \
	    +timing_ref=$(TESTS_DIR)/$(pair)_ref/starts-$(build).txt))

# random cases: the generator draws the case and its run options from the seed and the build
random-steps: $(RANDOM_STEPS)

$(RANDOM_STEPS): verilate-$$(call step_build,$$@) generate-$$(@)

$(addprefix generate-,$(RANDOM_STEPS)): generate-%:
	@cd $(ROOT) && rm -rf $(TESTS_DIR)/$* && $(STEP) $@ $(TESTS_DIR)/$*/generate.log plain $(STEP_LIMIT) \
	  python3 dv/model/gen_random.py $(lastword $(subst -, ,$*)) --build $(call step_build,$*) --out $(TESTS_DIR)/$*

$(RANDOM_STEPS):
	@cd $(ROOT) && dir=$(TESTS_DIR)/$@ && if [ -f $$dir/args.txt ]; then \
	  $(STEP) $@ $$dir/$(call step_build,$@).log tb $(STEP_LIMIT) $(call sim_bin,$(call step_build,$@)) \
	    +case=$$dir +seed=$(lastword $(subst -, ,$@)) $$(cat $$dir/args.txt); \
	else echo "FAIL $@ (no case was generated, log $$dir/generate.log)" >> $(RESULTS); fi

unit: $(addprefix unit-,$(notdir $(UNIT_DIRS)))

$(addprefix unit-,$(notdir $(UNIT_DIRS))): unit-%:
	@cd $(ROOT) && $(STEP) $@ $(TESTS_DIR)/$@.log plain $(STEP_LIMIT) dv/scripts/run_unit.sh dv/unit/$*

# the reference model's own unit test
model:
	@cd $(ROOT) && $(STEP) model $(TESTS_DIR)/model.log tb $(STEP_LIMIT) python3 dv/model/test_model.py

summary:
	@cd $(ROOT) && dv/scripts/summary.sh $(RESULTS) $(KNOWN_ISSUES) $(PERF_KNOWN)

# the slowest steps start first, so the run does not end on one of them
SLOW_STEPS ?= perf-large perf-small small-pan_testsrc large-$(RESET_CASE)-reset small-crafted_colmv \
              small-tall_1080 large-tall_1080 small-abort_queued unit-window unit-analysis unit-regs \
              small-window_step0_narrow small-window_ring_share small-window_ring_cut
STEP_NAMES  = $(CASE_STEPS) $(addprefix perf-,$(PERF_BUILDS)) $(addprefix unit-,$(notdir $(UNIT_DIRS))) \
              large-$(RESET_CASE)-reset

test-steps: verilate $(filter $(STEP_NAMES),$(SLOW_STEPS)) perf-steps perf-quick unit model sims \
            timing-steps random-steps
