# Line and branch coverage of the top-level suite, variants C and U

# The suite's own builds count lines, branches and the checkers' cover
# points, and every case of test-top writes its counts into COVERAGE_DATA
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(TOP_TESTS_BUILD)/coverage
COVERAGE_SOURCES := dv/coverage/zf_coverage_dump.sv $(CURDIR)/dv/coverage/zf_coverage_dump.cpp
COVERAGE_FLAGS := --coverage-line --coverage-user $(COVERAGE_SOURCES)
COVERAGE_TARGET ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# Cases that replay a recorded trace without building a model, and so write
# no counts. The DRAM traffic cases and the idle-state cases run on builds
# without coverage (see mk/top_tests.mk). Every other case must name its count file in its log.
COVERAGE_NO_MODEL := c_pool_lockstep_checker u_pool_lockstep_checker \
  c_pool_lockstep_checker_seeds u_pool_lockstep_checker_seeds

.PHONY: coverage coverage-report

# The suite's verdict is test-top's own; the report judges only the counts
coverage:
	@$(MAKE) --no-print-directory test-top TOP_TESTS_COVERAGE=1 || true
	@$(MAKE) --no-print-directory coverage-report

# The counts of the last test-top run are checked case by case, merged, the
# design's line and branch points annotated onto the sources and summed per
# unit, with the checkers' cover points listed apart. A missing tool, a case
# without its count file, an unreadable file or a failed merge fails the target.
coverage-report:
	@command -v $(VERILATOR_COVERAGE) > /dev/null \
	  || { echo "coverage: $(VERILATOR_COVERAGE) not found"; echo "FAIL: coverage_tool"; \
	       echo "coverage: 0 passed, 1 failed"; exit 1; }
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@echo "coverage: reading the counts of the cases in $(TOP_TESTS_BUILD)/cases"
	@scripts/coverage_report.py --check $(TOP_TESTS_BUILD)/cases $(COVERAGE_BUILD)/files.txt \
	  --no-model $(COVERAGE_NO_MODEL) --plain $(TOP_TESTS_PLAIN_CASES)
	@echo "coverage: merging $$(wc -l < $(COVERAGE_BUILD)/files.txt) count files"
	@xargs -a $(COVERAGE_BUILD)/files.txt $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat \
	  > $(COVERAGE_BUILD)/merge.log 2>&1 \
	  || { tail -20 $(COVERAGE_BUILD)/merge.log; echo "FAIL: coverage_merge"; \
	       echo "coverage: 0 passed, 1 failed"; exit 1; }
	@scripts/coverage_report.py --filter $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/design.dat \
	  || { echo "FAIL: coverage_design_points"; echo "coverage: 0 passed, 1 failed"; exit 1; }
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/design.info $(COVERAGE_BUILD)/design.dat \
	  || { echo "FAIL: coverage_info"; echo "coverage: 0 passed, 1 failed"; exit 1; }
	@set -o pipefail; $(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 \
	  $(COVERAGE_BUILD)/design.dat | tail -n 2 \
	  || { echo "FAIL: coverage_annotate"; echo "coverage: 0 passed, 1 failed"; exit 1; }
	@scripts/coverage_report.py --info $(COVERAGE_BUILD)/design.info --data $(COVERAGE_BUILD)/merged.dat \
	  --target $(COVERAGE_TARGET) | tee $(COVERAGE_BUILD)/report.txt; \
	exit $${PIPESTATUS[0]}
