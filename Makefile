SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

include tools/tools.mk

BUILD_DIR ?= build

# shipped builds, one top a file list
# With a single file list, every top is taken from that one list.
FILELISTS ?= rtl/fme_large.f rtl/fme_small.f
TOPS      ?= fme_top_large fme_top_small

# checkers and binds are linted with each build but never elaborated for synthesis
LINT_CHECKER_FILELISTS ?= rtl/checkers/fme_checkers.f

# Models of the RAM macros are read by lint, elaboration and simulation. Synthesis
# takes the macros' Liberty cells instead. Elaboration reads the models too, so that
# the wrappers' pins are checked against a module of the macro's own ports.
MACRO_FILELISTS ?= rtl/fme_macros.f

VERILATOR ?= verilator
SLANG     ?= slang

# Every waiver lives in the RTL next to its reason, so no -Wno option is added here.
VERILATOR_LINT_FLAGS ?= --lint-only -Wall
SLANG_LINT_FLAGS     ?= --quiet

build_count := $(words $(TOPS))
ifeq ($(build_count),0)
  $(error TOPS is empty)
endif
ifneq ($(words $(FILELISTS)),1)
  ifneq ($(words $(FILELISTS)),$(build_count))
    $(error FILELISTS needs one list, or one list for each of TOPS)
  endif
endif

filelist_of = $(if $(word 2,$(FILELISTS)),$(word $(1),$(FILELISTS)),$(FILELISTS))
build_indexes := $(shell seq 1 $(build_count))

.PHONY: help lint elab test clean synth

help:
	@echo "make lint   Verilator -Wall and slang on each build"
	@echo "make elab   synthesis lint (chip rules, no latches) on each build, failing on a warning not waived"
	@echo "make test   the testbenches in dv/"
	@echo "make formal   SymbiYosys proofs in formal/"
	@echo "make coverage line and branch coverage of rtl/"
	@echo "make mutants the mutants of the table against their tests"
	@echo "make synth  synthesis and timing of each build with the RAM macros"
	@echo "make clean  removes $(BUILD_DIR)/"
	@echo "Builds: FILELISTS='$(FILELISTS)' TOPS='$(TOPS)'"

# per-build rules
# $(1) top, $(2) file list
define build_rules
.PHONY: lint-verilator-$(1) lint-slang-$(1) elab-$(1)
lint: lint-verilator-$(1) lint-slang-$(1)
elab: elab-$(1)

lint-verilator-$(1): | $(BUILD_DIR)/lint
	@echo "lint: verilator $(1) ($(2))"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(2) $(addprefix -f ,$(MACRO_FILELISTS)) \
	  $(addprefix -f ,$(LINT_CHECKER_FILELISTS)) --top-module $(1) \
	  2>&1 | tee $(BUILD_DIR)/lint/verilator-$(1).log

lint-slang-$(1): | $(BUILD_DIR)/lint
	@echo "lint: slang $(1) ($(2))"
	$(SLANG) $(SLANG_LINT_FLAGS) -f $(2) $(addprefix -f ,$(MACRO_FILELISTS)) \
	  $(addprefix -f ,$(LINT_CHECKER_FILELISTS)) --top $(1) \
	  2>&1 | tee $(BUILD_DIR)/lint/slang-$(1).log

elab-$(1): | $(BUILD_DIR)/elab
	@echo "elab: $(1) ($(2))"
	$$(call SYN_LINT_CHECKED,$(2) $(MACRO_FILELISTS),$(1),$(BUILD_DIR)/elab/$(1).log)
endef

$(foreach index,$(build_indexes),$(eval $(call build_rules,$(word $(index),$(TOPS)),$(call filelist_of,$(index)))))

$(BUILD_DIR)/lint $(BUILD_DIR)/elab:
	mkdir -p $@

test:
	$(MAKE) -C dv test

clean:
	rm -rf $(BUILD_DIR)

# synthesis of one unit, then its worst paths in the static timer
# The timer reads the netlist because the synthesis timer refuses netlists that
# hold black boxes.
# make synth-unit TOP=fme_job UNIT_FILES='rtl/fme_pkg.sv rtl/job/fme_job_pkg.sv rtl/common/*.sv rtl/job/*.sv'
# Checkers never go into UNIT_FILES. UNIT_BLACKBOXES keeps modules such as the RAM
# wrappers as empty instances, and UNIT_MEM_MAX_BITS raises the size of the largest
# array that is built from registers.
ASAP7_LIB_DIR     ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS          = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                       AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                       OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                       SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_DONT_USE      = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC           ?= syn/fme.sdc
TOP               ?=
UNIT_FILES        ?=
UNIT_BLACKBOXES   ?=
UNIT_MEM_MAX_BITS ?=
STA               ?= sta

unit_dir   = $(BUILD_DIR)/syn/$(TOP)
first_only = $(if $(1),$(firstword $(1)) $(call first_only,$(filter-out $(firstword $(1)),$(1))))
unit_files = $(call first_only,$(wildcard $(UNIT_FILES)))

.PHONY: synth-unit

# RAM wrappers that are not black boxes map onto the macros, whose Liberty cells go last
synth-unit: SYN_LIBS += $(SYN_MACRO_LIBS)
synth-unit:
	@test -n "$(TOP)" -a -n "$(unit_files)" || { echo "synth-unit needs TOP and UNIT_FILES"; exit 1; }
	mkdir -p $(unit_dir)
	printf '%s\n' $(unit_files) > $(unit_dir)/files.f
	$(call SYN,$(unit_dir)/files.f,$(TOP),$(SYN_SDC),$(unit_dir)/$(TOP).v,$(unit_dir)/stages, \
	  $(call SYN_BLACKBOX,$(UNIT_BLACKBOXES)) $(call SYN_MEM_LIMIT,$(UNIT_MEM_MAX_BITS)) \
	  $(call SYN_STAT,$(unit_dir)/cells.txt)) \
	  > $(unit_dir)/synth.log 2>&1 || { tail -n 20 $(unit_dir)/synth.log; exit 1; }
	UNIT_LIBS='$(SYN_LIBS)' UNIT_NETLIST=$(unit_dir)/$(TOP).v UNIT_TOP=$(TOP) UNIT_SDC=$(SYN_SDC) \
	  $(STA) -no_init -exit syn/unit_path.tcl > $(unit_dir)/path.log 2>&1
	@echo "$(TOP):"
	@$(call SYN_SUMMARY,$(unit_dir)/synth.log)
	@grep -E '^(Startpoint|Endpoint)|slack|^worst|^input to output|^No paths' $(unit_dir)/path.log

# formal proofs, one line a proof
# Every task of every .sby in formal/ runs. Only PASS counts, so a failed, undecided or
# timed-out proof fails the target. TMPDIR is kept short because abc hangs on a long one.
SBY           ?= sby
FORMAL_JOBS   ?= $(wildcard formal/*.sby)
FORMAL_LIMIT  ?= 600
# Proofs that are undecided in the time allowed, or that do not run, are run with a short
# limit and listed without failing.
FORMAL_KNOWN  ?=
FORMAL_KNOWN_LIMIT ?= 60
# proofs run side by side, one a core, the longest first
FORMAL_PARALLEL ?= 3
FORMAL_FIRST  ?= fme_record_writer_acks_bounded fme_job_context_epochs fme_record_writer_acks \
  fme_window_full_ring_runs fme_record_writer_notify

.PHONY: formal coverage

formal: | $(BUILD_DIR)/formal
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no .sby files in formal/"; exit 1; }
	PARALLEL=$(FORMAL_PARALLEL) LIMIT=$(FORMAL_LIMIT) KNOWN="$(FORMAL_KNOWN)" KNOWN_LIMIT=$(FORMAL_KNOWN_LIMIT) \
	  FIRST="$(FORMAL_FIRST)" SBY=$(SBY) formal/run_proofs.sh $(BUILD_DIR)/formal $(FORMAL_JOBS)

# line and branch coverage of rtl/ from Verilator's counters, and the cover points of
# the test plan at both builds
# Lines or branches under 90%, a listed cover point that no run hit and that the plan
# does not name as a known gap, and a step that does not build, run or pass all fail
# the target.
# Builds and runs go side by side in COVERAGE_JOBS slots. A build takes COVERAGE_THREADS
# of them, and no more than COVERAGE_BUILDS build at once, because each needs a few GB.
COVERAGE_JOBS    ?= $(or $(JOBS),$(shell nproc))
COVERAGE_THREADS ?= 2
COVERAGE_BUILDS  ?= 3

coverage:
	COVERAGE_JOBS=$(COVERAGE_JOBS) COVERAGE_THREADS=$(COVERAGE_THREADS) COVERAGE_BUILDS=$(COVERAGE_BUILDS) \
	  dv/scripts/coverage.sh $(BUILD_DIR)/coverage

$(BUILD_DIR)/formal:
	mkdir -p $@

# mutants of dv/mutants/mutants.tsv, deliberate test bugs, each run on its own copy of the tree
MUTANT_JOBS ?= 3
# survivors listed as known issues, each with its reason in the README
MUTANT_KNOWN ?=
.PHONY: mutants
mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	@ids=$$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/mutants.tsv); \
	for job in $$(seq 1 $(MUTANT_JOBS)); do \
	  part=$$(echo $$ids | tr ' ' '\n' | awk -v jobs=$(MUTANT_JOBS) -v job=$$job 'NR % jobs == job % jobs'); \
	  MUTANT_KNOWN="$(MUTANT_KNOWN)" MUTANT_BUILD=$(BUILD_DIR)/mutants/job$$job bash dv/mutants/run.sh $$part \
	    > $(BUILD_DIR)/mutants/job$$job.log 2>&1 & \
	done; wait; \
	grep -h '^mutant [0-9]' $(BUILD_DIR)/mutants/job*.log | sort -k2 -n; \
	passed=$$(cat $(BUILD_DIR)/mutants/job*.log | awk '/ passed, / { p += $$1 } END { print p + 0 }'); \
	failed=$$(cat $(BUILD_DIR)/mutants/job*.log | awk '/ passed, / { f += $$3 } END { print f + 0 }'); \
	echo "$$passed passed, $$failed failed"; \
	test "$$failed" -eq 0

# synthesis of both shipped builds at full size, RAM macros as Liberty cells, timed at
# the slow corner against the top-level constraints
SYN_TOP_SDC      ?= syn/fme_top.sdc
SYN_MACRO_LIBS   ?= $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib)) \
                    $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeregfile_*.lib))
SYN_MEM_MAX_BITS ?= 4096

# the netlist's timing with the buffer trees of layout built, one worst path a unit and a
# macro kind
ASAP7_DIR       ?= $(FLOW_HOME)/platforms/asap7
SYN_TIME_LEFS   ?= $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                   $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                   $(sort $(wildcard $(ASAP7_DIR)/lef/fakeram7_*.lef)) \
                   $(sort $(wildcard $(ASAP7_DIR)/lef/fakeregfile_*.lef))
SYN_TIME_UNITS  ?= u_reset_sync u_regfile u_job u_axi_manager u_source_fetch u_window u_analysis \
                   u_motion u_mode_decision/u_temporal u_mode_decision/u_decision \
                   u_record_writer

define synth_rules
.PHONY: synth-$(1)
synth: synth-$(1)

synth-$(1):
	@test -n "$$(SYN_MACRO_LIBS)" || { echo "synth: no macro Liberty files in $(ASAP7_LIB_DIR)"; exit 1; }
	mkdir -p $(BUILD_DIR)/syn/$(1)
	$$(call SYN_TOP,$(2),$(1),$$(SYN_TOP_SDC),$(BUILD_DIR)/syn/$(1),$$(SYN_MEM_MAX_BITS), \
	  $$(SYN_LIBS) $$(SYN_MACRO_LIBS)) > $(BUILD_DIR)/syn/$(1)/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD_DIR)/syn/$(1)/synth.log; exit 1; }
	NETLIST_LIBS='$$(SYN_LIBS) $$(SYN_MACRO_LIBS)' NETLIST_LEFS='$$(SYN_TIME_LEFS)' \
	  NETLIST_FILE=$(BUILD_DIR)/syn/$(1)/$(1).v NETLIST_TOP=$(1) NETLIST_SDC=$$(SYN_TOP_SDC) \
	  NETLIST_RC=$$(ASAP7_DIR)/setRC.tcl NETLIST_DONT_USE='$$(SYN_DONT_USE)' \
	  NETLIST_UNITS='$$(addprefix u_top/,$$(SYN_TIME_UNITS))' \
	  $$(call NETLIST_TIME,syn/netlist_timing.tcl) > $(BUILD_DIR)/syn/$(1)/timing.log 2>&1 \
	  || { tail -n 20 $(BUILD_DIR)/syn/$(1)/timing.log; exit 1; }
	python3 syn/synth_report.py $(BUILD_DIR)/syn/$(1)/synth.log $(BUILD_DIR)/syn/$(1)/timing.log \
	  $(1) | tee $(BUILD_DIR)/syn/$(1)/summary.txt
endef

$(foreach index,$(build_indexes),$(eval $(call synth_rules,$(word $(index),$(TOPS)),$(call filelist_of,$(index)))))

# layout, block by block, from one config and one SDC
# Each block is synthesized alone, placed and routed by the flow, timed at the slow
# and fast corners from its extracted parasitics, checked by syn/layout/check_layout.py
# and proved equal to its RTL. PNR_PARAMS_<block> gives the parameters (NAME=value) of
# a block that is laid out at a reduced size, and PNR_FLOW_<block> settings of the flow
# such as a lower utilization for a block whose pins set its size.
# PNR_BLOCKS holds the units that the top instantiates, all but the two flops of its
# reset synchronizer, with the window cache as its control and its ring unit. The units
# inside the analysis unit and the motion search are laid out alone by make pnr
# PNR_BLOCKS="$(PNR_INNER_BLOCKS)".
PNR_BLOCKS     ?= fme_regfile fme_axi_manager fme_record_writer fme_analysis fme_mode_decision fme_job \
                  fme_source_fetch fme_window_control fme_window_ring fme_motion
PNR_INNER_BLOCKS = fme_spatial fme_direction fme_motion_sad_engine fme_motion_mv_line fme_motion_partition \
                   fme_motion_coarse fme_motion_refine
PNR_FILELIST   ?= rtl/fme_large.f
PNR_DIR        ?= $(BUILD_DIR)/pnr
LAYOUT_CONFIG  ?= syn/layout/config.mk
LAYOUT_SDC     ?= syn/layout/fme_layout.sdc
LAYOUT_FAST_LIBS = $(subst _SS_,_FF_,$(SYN_LIBS))
# Inputs of the register file, the AXI manager and the record writer that come
# straight from the block's pins take the top-level SDC's minimum delay.
PNR_FLOW_fme_regfile ?= LAYOUT_CHIP_INPUTS="s_axil_*"
PNR_FLOW_fme_axi_manager ?= LAYOUT_CHIP_INPUTS="m_axi_*"
PNR_FLOW_fme_record_writer ?= LAYOUT_CHIP_INPUTS=notify_ready
# The temporal classifier is laid out with the decision unit as fme_mode_decision, the
# module the top instantiates. Alone the classifier had 5,593 pins for 30,092 cells,
# about a quarter more pins for each micron of its edge than the decision unit, and the
# router left shorts among them in all four attempts. In the joint block the result bus
# between the two (774 pins on each side) is internal and the slot table (2,220 pins)
# enters once, which leaves 7,399 pins. The block is past the 40,000-cell guide, as the
# direction analyzer is, because neither unit has a parameter that shrinks it.
# The decision unit alone left spacing faults on M4 in the channel between its macros,
# where the power straps run, at the common utilization, so the macros take a 5 um halo
# in a core sized for 38%. At those settings the pin placer took nearly every M5 track
# of the bottom edge of the joint block, and the router left shorts at the pins of the
# macros near that edge, so the pins take the coarse search's second pair of layers.
# The faults that remained sat at the pins of the fakeregfile_128x64 macros, whose M4
# supply rails start 24 nm past the pin ends, and rows cut back to the 5 um halo made
# them worse. The register-file wrapper no longer takes that cell.
PNR_FLOW_fme_mode_decision ?= CORE_UTILIZATION=38 MACRO_PLACE_HALO="5 5" IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
# The window cache is laid out as the two units that fme_window connects, its control
# and its ring unit, because the whole cache spread 366 macros over a 1.4 mm die. Both
# take the large build's sizes, and the one ring unit stands for the two copies.
# Macros make up 97% of the ring unit's area (160 fakeram7_2048x39 and 80
# fakeram7_256x32), so its core is sized for 40% and its macros take the decision
# unit's 5 um halo, which leaves the macro placer room and every macro a routing
# channel for its pins.
PNR_PARAMS_fme_window_ring ?= MAX_WIDTH=3840
PNR_FLOW_fme_window_ring ?= CORE_UTILIZATION=40 MACRO_PLACE_HALO="5 5"
# The control has 11,211 pins for 103,666 cells, most of them buses to the ring units
# and the motion search, so its pins take the motion search's two pairs of layers in a
# core sized for 40%. Its six fakeregfile_64x64 of the write buffers take the same halo
# as the ring unit's macros.
PNR_PARAMS_fme_window_control ?= MAX_WIDTH=3840 MAX_HEIGHT=2160
PNR_FLOW_fme_window_control ?= IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" CORE_UTILIZATION=40 \
                               MACRO_PLACE_HALO="5 5"
# The source fetch holds each buffer entry in RAMs of its own, 64 rows deep, on 60
# fakeregfile_64x64 in all. With one RAM for all three entries it took 48
# fakeregfile_128x64, whose M4 power rails start 24 nm past the ends of the pins where
# wide metal needs 72 nm. Even with a wider halo and a larger core the router left
# thousands of spacing faults at those pins. The rails of fakeregfile_64x64 start 72 nm
# past the pins. The halo and core of those attempts stay.
PNR_FLOW_fme_source_fetch ?= MACRO_PLACE_HALO="6 3" CORE_UTILIZATION=30
# The job unit is laid out at the small build's sizes, 4 contexts and pictures up to
# 1920x1080, because with 8 contexts it is far past the block limit. Contexts are copies
# of one module, so the reduced unit holds every kind of logic of the full one.
PNR_PARAMS_fme_job ?= CONTEXTS=4 MAX_WIDTH=1920 MAX_HEIGHT=1080
# The motion search's units are laid out alone at the large build's parameters, because
# with one engine the coarse search builds a different pick and the refinement a
# different patch. The SAD engine stands for its four copies, and the partition unit is
# laid out alone as well as inside the refinement. The sequencer, result handoff and
# engine input select of the motion search are laid out only in the whole block below.
PNR_PARAMS_fme_motion_coarse ?= ENGINES=4
PNR_PARAMS_fme_motion_refine ?= ENGINES=4
PNR_PARAMS_fme_motion_mv_line ?= MAX_WIDTH=3840
# The coarse search drives the reference tiles of all four engines, 15,984 pins in all,
# which need about twice the perimeter of a core at the common utilization. Its pins
# therefore take a second pair of layers in a larger core. Since the decimated read
# hold, a core sized for 25% left three router violations beside its pins, and one
# sized for 22% left one once the hold repair padded its inputs less, so it is sized
# for 20%.
PNR_FLOW_fme_motion_coarse ?= IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" CORE_UTILIZATION=20
# The refinement drives the reference and source tiles of all four engines, 29,670
# pins, and loads its patch and source banks straight from its row ports, so it takes
# the coarse search's pin layers. With each corner's ports timed against its own tree it
# needs no second hold repair (HOLD_BUFFER_PERCENT). The flow's repair after the tree
# stops at its buffer limit, and the repair after global routing clears the rest.
PNR_FLOW_fme_motion_refine ?= IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" CORE_UTILIZATION=40
# The motion search is laid out whole, with its units' wide buses as internal nets. It
# takes the refinement's core utilization, because the refinement holds most of its
# cells, and the units' pin layers for its own 11,887 pins. It keeps the second hold
# repair, with which its present RTL was laid out. With each corner's ports timed
# against its own tree, a run without it passed on the RTL before the first coarse
# search moved beside the neighbour snapshot (155,003 hold buffers against 156,715), so
# the repair is likely no longer needed. The run took about an hour on four threads,
# with one process at 9.4 GB.
PNR_PARAMS_fme_motion ?= ENGINES=4 MAX_WIDTH=3840 MAX_HEIGHT=2160
PNR_FLOW_fme_motion ?= IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" CORE_UTILIZATION=40 \
                       HOLD_BUFFER_PERCENT=60
PNR_BLOCK      ?=
pnr_work        = $(PNR_DIR)/$(PNR_BLOCK)
pnr_results     = $(pnr_work)/results/asap7/$(PNR_BLOCK)/base

.PHONY: pnr pnr-block

# RAM wrappers map onto the macros, whose Liberty cells go last
pnr-block: SYN_LIBS += $(SYN_MACRO_LIBS)

pnr:
	@mkdir -p $(PNR_DIR)
	@passed=0; failed=0; \
	for block in $(PNR_BLOCKS); do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory pnr-block PNR_BLOCK=$$block > $(PNR_DIR)/$$block.log 2>&1; then \
	    passed=$$((passed + 1)); verdict=PASS; \
	  else \
	    failed=$$((failed + 1)); verdict="FAIL (log $(PNR_DIR)/$$block.log)"; \
	  fi; \
	  grep -E '^fme_[a-z_]+: cells' $(PNR_DIR)/$$block.log || true; \
	  echo "pnr: $$block $$verdict $$((SECONDS - start)) s"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

pnr-block:
	@test -n "$(PNR_BLOCK)" || { echo "pnr-block needs PNR_BLOCK"; exit 1; }
	rm -rf $(pnr_work)
	mkdir -p $(pnr_work)/eq/in
	$(call SYN,$(PNR_FILELIST),$(PNR_BLOCK),$(SYN_SDC),$(pnr_work)/synth.v,$(pnr_work)/eq/in/stages, \
	  $(call SYN_PARAMS,$(PNR_PARAMS_$(PNR_BLOCK))) $(call SYN_MEM_LIMIT,$(SYN_MEM_MAX_BITS)) \
	  $(call SYN_STAT,$(pnr_work)/cells.txt)) > $(pnr_work)/synth.log 2>&1
	$(call PNR,$(LAYOUT_CONFIG),$(pnr_work)/synth.v,$(LAYOUT_SDC),finish) \
	  DESIGN_NAME=$(PNR_BLOCK) WORK_HOME=$(abspath $(pnr_work)) $(PNR_FLOW_$(PNR_BLOCK)) \
	  LAYOUT_MACROS="$$(grep -oE '\b(fakeram|fakeregfile)[0-9a-z_]+' $(pnr_work)/synth.v | sort -u | tr '\n' ' ')" \
	  > $(pnr_work)/flow.log 2>&1
	LAYOUT_WC_LIBS='$(SYN_LIBS)' LAYOUT_BC_LIBS='$(LAYOUT_FAST_LIBS)' LAYOUT_DESIGN=$(PNR_BLOCK) \
	  LAYOUT_NETLIST=$(pnr_results)/6_final.v LAYOUT_SDC=$(pnr_results)/6_final.sdc \
	  LAYOUT_SPEF=$(pnr_results)/6_final.spef \
	  $(STA) -no_init -exit syn/layout/corner_slack.tcl > $(pnr_work)/timing.log 2>&1
	python3 syn/layout/check_layout.py $(pnr_work) $(PNR_BLOCK) $(pnr_work)/timing.log
	$(call EQ_REF,$(PNR_FILELIST),$(PNR_BLOCK),$(pnr_work)/eq/in/ref.v,$(call SYN_PARAMS,$(PNR_PARAMS_$(PNR_BLOCK)))) \
	  > $(pnr_work)/eq/ref.log 2>&1
	cp $(pnr_results)/6_final.v $(pnr_work)/eq/in/net.v
	$(call EQ_JOB,$(PNR_BLOCK),in/ref.v,in/net.v,in/stages,$(PNR_EQ_X_$(PNR_BLOCK))) > $(pnr_work)/eq/job.yaml
	cd $(pnr_work)/eq && $(call EQ,job.yaml) > eq.log 2>&1 || { tail -n 5 eq.log; exit 1; }
	@echo "$(PNR_BLOCK): routed netlist equal to its RTL"

# gate-level run of the large build's synthesized netlist (make synth) against the
# reference model, started from unknown register values, with the kit's cell models
GATE_TOP       ?= fme_top_large
GATE_NETLIST   ?= $(BUILD_DIR)/syn/$(GATE_TOP)/$(GATE_TOP).v
GATE_CASE      ?= quick_testsrc
GATE_DIR       ?= $(BUILD_DIR)/gate
GATE_CELL_DIR  ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     ?= AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SIMPLE_RVT_TT_201020 \
                  SEQ_RVT_TT_220101
GATE_LIMIT     ?= 3600

.PHONY: gate

gate:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@rm -f $(GATE_DIR)/results.txt
	@{ printf '%s\n' $(foreach cells,$(GATE_CELLS),$(GATE_CELL_DIR)/asap7sc7p5t_$(cells).v) \
	    $(GATE_CELL_DIR)/empty.v $(GATE_NETLIST) rtl/fme_pkg.sv; \
	  cat rtl/fme_macros.f dv/tb/tb.f; } > $(GATE_DIR)/gate.f
	@dv/scripts/run_step.sh $(GATE_DIR)/results.txt generate-$(GATE_CASE) $(GATE_DIR)/generate.log plain \
	  $(GATE_LIMIT) python3 dv/model/gen_case.py dv/tests/cases/$(GATE_CASE).json --out $(GATE_DIR)/$(GATE_CASE)
	@dv/scripts/run_step.sh $(GATE_DIR)/results.txt gate-$(GATE_TOP)-$(GATE_CASE) $(GATE_DIR)/sim.log tb \
	  $(GATE_LIMIT) $(call SIM_RUN,$(GATE_DIR)/gate.f,tb_fme,$(SIM_SEED),$(SIM_NETLIST_FLAGS) +define+FME_NETLIST \
	  +case=$(GATE_DIR)/$(GATE_CASE) +seed=$(SIM_SEED))
	@dv/scripts/summary.sh $(GATE_DIR)/results.txt
