# Zofingen-LLC build

SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
CXX ?= g++
CXXFLAGS ?= -O2 -std=c++17
JOBS ?= $(shell nproc)

TEST_TARGETS :=
FORMAL_TARGETS :=

# Lint builds: file list, top module and defines (+define+NAME=VALUE+NAME=VALUE)
LINT_BUILDS := \
  rtl/common.f:zf_ram_sp: \
  rtl/common.f:zf_ram_1r1w: \
  rtl/common.f:zf_secded_dec: \
  rtl/codec.f:zf_compressor: \
  rtl/codec.f:zf_decompressor: \
  rtl/codec.f:zf_compressor:+define+ZF_NUM_SETS=128 \
  rtl/codec.f:zf_decompressor:+define+ZF_NUM_SETS=128

# Elaboration builds for the synthesis lint: file list and top module
ELAB_BUILDS := \
  rtl/codec.f:zf_compressor \
  rtl/codec.f:zf_decompressor

# Compiler cache for the simulator builds, kept in the build folder. The
# planted-fault copies of the tree share it, so their unchanged files are
# compiled once.
CCACHE ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# The coverage build reuses the definitions of the top-level suite
include $(filter-out mk/coverage.mk,$(sort $(wildcard mk/*.mk)))
include $(wildcard mk/coverage.mk)
include tools/tools.mk

.PHONY: help lint lint-verilator lint-slang test formal mutants mutants-draw ci ci-run clean

help:
	@echo "make lint     Verilator -Wall and slang on every lint build"
	@echo "make test     unit and top-level tests: $(TEST_TARGETS)"
	@echo "make elab     synthesis lint of every elaboration build"
	@echo "make formal   formal proofs: $(FORMAL_TARGETS)"
	@echo "make synth    full-size synthesis and timing of both variants"
	@echo "make model    Murphi ordering models (outside CI)"
	@echo "make mutants  run the planted faults of dv/mutants/table.tsv"
	@echo "make ci       lint, test, elab and mutants, in parallel"

lint: lint-verilator lint-slang

lint-verilator lint-slang: lint-%:
	@VERILATOR="$(VERILATOR)" SLANG="$(SLANG)" scripts/lint.sh $* $(JOBS) $(BUILD)/lint/$* $(LINT_BUILDS)

test:
	@scripts/run_tests.sh $(BUILD)/results $(TEST_TARGETS)

formal:
	@scripts/run_tests.sh $(BUILD)/formal_results $(FORMAL_TARGETS)

# Planted faults: drawn once into the table, each run on a copy
mutants-draw:
	scripts/mutants.py draw

mutants: test-mutants

# CI parts: every elaboration build and simulator testbench is its own make call
ELAB_PARTS := $(addprefix elab-part-,$(shell seq $(words $(ELAB_BUILDS))))
SIM_PARTS := $(addprefix sim-part-,$(shell seq $(words $(SIM_TESTBENCHES))))

.PHONY: $(ELAB_PARTS) $(SIM_PARTS)
$(ELAB_PARTS): elab-part-%:
	@$(MAKE) --no-print-directory elab ELAB_BUILDS="$(word $*,$(ELAB_BUILDS))"

$(SIM_PARTS): sim-part-%:
	@$(MAKE) --no-print-directory test-sim SIM_TESTBENCHES="$(word $*,$(SIM_TESTBENCHES))" \
	  SIM_BUILD=$(BUILD)/sim/part_$*

# Longest first; the logs are printed in this order. The smoke test links
# against the suite's variant C build and goes last, so that it seldom holds
# a job slot while it waits for that build.
CI_FIRST := test-top test-mutants test-top-full test-top-sim lint-verilator
CI_LAST := test-top-smoke
CI_TARGETS := $(CI_FIRST) $(filter-out $(CI_FIRST) $(CI_LAST) test-sim,$(TEST_TARGETS)) \
  lint-slang $(ELAB_PARTS) $(SIM_PARTS) $(CI_LAST)

# Every target and every compile job inside it share one make jobserver of
# JOBS slots
ci:
	@$(MAKE) --no-print-directory -j$(JOBS) ci-run

ci-run:
	+@scripts/run_tests.sh -j $(JOBS) $(addprefix -s ,$(ELAB_PARTS)) $(BUILD)/ci $(CI_TARGETS)

clean:
	rm -rf $(BUILD)
