# Line and branch coverage of the top-level suite, variants C and U

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_C_BIN := $(COVERAGE_BUILD)/c/zf_top_tests
COVERAGE_U_BIN := $(COVERAGE_BUILD)/u/zf_top_tests
COVERAGE_SOURCES := dv/coverage/zf_coverage_dump.sv $(CURDIR)/dv/coverage/zf_coverage_dump.cpp
COVERAGE_FLAGS := --coverage-line --coverage-user $(COVERAGE_SOURCES)
COVERAGE_DEPS := $(TOP_RTL_C) $(TOP_TESTS_DEPS) $(wildcard dv/coverage/*)
COVERAGE_TIMEOUT ?= 1200
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_TARGET ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

$(COVERAGE_C_BIN): $(COVERAGE_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_c.f,0,$@,$(TOP_TESTS_SETS),$(COVERAGE_FLAGS))

$(COVERAGE_U_BIN): rtl/zf_slice_u.f $(COVERAGE_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_u.f,1,$@,$(TOP_TESTS_SETS),$(COVERAGE_FLAGS))

.PHONY: coverage-bins coverage
coverage-bins: $(COVERAGE_C_BIN) $(COVERAGE_U_BIN)

# Every case of both variants writes the counts of each model it built. The
# counts are merged, the design's line and branch points annotated onto the
# sources and summed per unit, with the checkers' cover points listed apart.
# A failed build, a missing tool or a run without data fails the target.
coverage:
	@command -v $(VERILATOR_COVERAGE) > /dev/null \
	  || { echo "coverage: $(VERILATOR_COVERAGE) not found"; echo "coverage: 0 passed, 1 failed"; exit 1; }
	@mkdir -p $(COVERAGE_BUILD)
	@echo "coverage: building variants C and U at $(TOP_TESTS_SETS) sets with coverage"
	@$(MAKE) --no-print-directory $(TOP_MAKE_JOBS) coverage-bins > $(COVERAGE_BUILD)/build.log 2>&1 \
	  || { tail -60 $(COVERAGE_BUILD)/build.log; echo "FAIL: coverage_build"; \
	       echo "coverage: 0 passed, 1 failed"; exit 1; }
	@rm -rf $(COVERAGE_BUILD)/data $(COVERAGE_BUILD)/cases
	@mkdir -p $(COVERAGE_BUILD)/data
	@echo "coverage: running the top-level suite"
	@ZF_COVERAGE_DIR=$(abspath $(COVERAGE_BUILD))/data ZF_TOP_OUT=$(COVERAGE_BUILD) \
	  $(TOP_TESTS_RUN) $(COVERAGE_BUILD)/cases $(COVERAGE_JOBS) $(COVERAGE_TIMEOUT) $(TOP_TESTS_ORDER) \
	  top_c:$(COVERAGE_C_BIN) top_u:$(COVERAGE_U_BIN) -- $(TOP_TESTS_ARGS) \
	  > $(COVERAGE_BUILD)/run.log 2>&1; \
	grep -E '^(top_[cu]: [0-9]+ passed|cases: )' $(COVERAGE_BUILD)/run.log
	@echo "coverage: merging $$(ls $(COVERAGE_BUILD)/data | wc -l) data files"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/data/*.dat
	@scripts/coverage_report.py --filter $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/design.dat
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/design.info $(COVERAGE_BUILD)/design.dat
	@rm -rf $(COVERAGE_BUILD)/annotated
	@set -o pipefail; $(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 \
	  $(COVERAGE_BUILD)/design.dat | tail -n 2
	@scripts/coverage_report.py --info $(COVERAGE_BUILD)/design.info --data $(COVERAGE_BUILD)/merged.dat \
	  --cases $(COVERAGE_BUILD)/cases --target $(COVERAGE_TARGET) | tee $(COVERAGE_BUILD)/report.txt; \
	exit $${PIPESTATUS[0]}
