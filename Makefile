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

.PHONY: help lint elab test clean

help:
	@echo "make lint   Verilator -Wall and slang on each build"
	@echo "make elab   synthesis lint (chip rules, no latches) on each build"
	@echo "make test   the testbenches in dv/"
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
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(2) \
	  $(addprefix -f ,$(LINT_CHECKER_FILELISTS)) --top-module $(1) \
	  2>&1 | tee $(BUILD_DIR)/lint/verilator-$(1).log

lint-slang-$(1): | $(BUILD_DIR)/lint
	@echo "lint: slang $(1) ($(2))"
	$(SLANG) $(SLANG_LINT_FLAGS) -f $(2) \
	  $(addprefix -f ,$(LINT_CHECKER_FILELISTS)) --top $(1) \
	  2>&1 | tee $(BUILD_DIR)/lint/slang-$(1).log

elab-$(1): | $(BUILD_DIR)/elab
	@echo "elab: $(1) ($(2))"
	$$(call SYN_LINT,$(2),$(1)) 2>&1 | tee $(BUILD_DIR)/elab/$(1).log
endef

$(foreach index,$(build_indexes),$(eval $(call build_rules,$(word $(index),$(TOPS)),$(call filelist_of,$(index)))))

$(BUILD_DIR)/lint $(BUILD_DIR)/elab:
	mkdir -p $@

test:
	$(MAKE) -C dv test

clean:
	rm -rf $(BUILD_DIR)
