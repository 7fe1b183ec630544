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

include $(sort $(wildcard mk/*.mk))
include tools/tools.mk

.PHONY: help lint lint-verilator lint-slang test formal mutants mutants-draw ci clean

help:
	@echo "make lint     Verilator -Wall and slang on every lint build"
	@echo "make test     unit and top-level tests: $(TEST_TARGETS)"
	@echo "make elab     synthesis lint of every elaboration build"
	@echo "make formal   formal proofs: $(FORMAL_TARGETS)"
	@echo "make model    Murphi ordering models (outside CI)"
	@echo "make mutants  run the planted faults of dv/mutants/table.tsv"
	@echo "make ci       lint, test and elab"

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for entry in $(LINT_BUILDS); do \
	  IFS=: read -r list top defines <<< "$$entry"; \
	  echo "lint: verilator $$list --top $$top $$defines"; \
	  $(VERILATOR) --lint-only -Wall -f $$list --top-module $$top $$defines; \
	done
	@echo "lint-verilator: clean"

lint-slang:
	@set -e; for entry in $(LINT_BUILDS); do \
	  IFS=: read -r list top defines <<< "$$entry"; \
	  echo "lint: slang $$list --top $$top $$defines"; \
	  names=$${defines#+define+}; $(SLANG) -q -f $$list --top $$top $${names:+-D$${names//+/ -D}}; \
	done
	@echo "lint-slang: clean"

test:
	@scripts/run_tests.sh $(BUILD)/results $(TEST_TARGETS)

formal:
	@scripts/run_tests.sh $(BUILD)/formal_results $(FORMAL_TARGETS)

# Planted faults: drawn once into the table, each run on a copy
mutants-draw:
	scripts/mutants.py draw

mutants:
	scripts/mutants.py run

ci: lint test elab

clean:
	rm -rf $(BUILD)
