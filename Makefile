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

# The coverage build reuses the definitions of the top-level suite, and the
# CI steps take the target lists of all
include $(filter-out mk/coverage.mk mk/ci.mk,$(sort $(wildcard mk/*.mk)))
include $(wildcard mk/coverage.mk)
include tools/tools.mk
include mk/ci.mk

.PHONY: help lint lint-verilator lint-slang test formal mutants mutants-draw clean

help:
	@echo "make lint     Verilator -Wall and slang on every lint build"
	@echo "make test     unit and top-level tests: $(TEST_TARGETS)"
	@echo "make elab     synthesis lint of every elaboration build"
	@echo "make formal   formal proofs: $(FORMAL_TARGETS)"
	@echo "make synth    full-size synthesis and timing of both variants, with hold"
	@echo "make model    Murphi ordering models (outside CI)"
	@echo "make mutants  run the planted faults of dv/mutants/table.tsv"
	@echo "make coverage the top-level suite, then its line and branch coverage"
	@echo "make ci       lint, test with coverage, elab, formal and mutants, in parallel"

lint: lint-verilator lint-slang

lint-verilator lint-slang: lint-%:
	@VERILATOR="$(VERILATOR)" SLANG="$(SLANG)" scripts/lint.sh $* $(JOBS) $(BUILD)/lint/$* $(LINT_BUILDS)

test:
	@scripts/run_tests.sh $(BUILD)/results $(TEST_TARGETS)

formal:
	@scripts/run_tests.sh -s formal-codec $(BUILD)/formal_results $(FORMAL_TARGETS)

# Planted faults: drawn once into the table, each run on a copy
mutants-draw:
	scripts/mutants.py draw

mutants: test-mutants

clean:
	rm -rf $(BUILD)
