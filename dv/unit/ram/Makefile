# Unit testbench of the RAM wrappers, in flops and on the macro models.
# Run from the repository root: make -f dv/unit/ram/Makefile test
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules

include tools/tools.mk

RAM_BUILD ?= build/ram
RAM_SEEDS ?= 1 2 3

.PHONY: test

test:
	mkdir -p $(RAM_BUILD)
	for seed in $(RAM_SEEDS); do \
	  $(call SIM_RUN,dv/unit/ram/ram.f,tb_fme_ram,$$seed,) > $(RAM_BUILD)/tb_fme_ram-$$seed.log 2>&1 \
	    || { tail -20 $(RAM_BUILD)/tb_fme_ram-$$seed.log; exit 1; }; \
	  grep -q '^tb_fme_ram: PASS' $(RAM_BUILD)/tb_fme_ram-$$seed.log || { tail -20 $(RAM_BUILD)/tb_fme_ram-$$seed.log; exit 1; }; \
	  tail -2 $(RAM_BUILD)/tb_fme_ram-$$seed.log; \
	done
