# Top-level test suite, variants C and U at 128 sets

TOP_TESTS_TIMEOUT ?= 600
TOP_TESTS_ARGS ?=

# The suite's builds count line and branch coverage (see mk/coverage.mk), so
# that one run of the suite gives the test results and the coverage. With
# TOP_TESTS_COVERAGE=0 they are built without it.
TOP_TESTS_COVERAGE ?= 1
TOP_TESTS_EXTRA = $(if $(filter 1,$(TOP_TESTS_COVERAGE)),$(COVERAGE_FLAGS))
TOP_TESTS_SMOKE_EXTRA = $(if $(filter 1,$(TOP_TESTS_COVERAGE)),zf_coverage_dump)
TOP_SMOKE_CLASSES += $(TOP_TESTS_SMOKE_EXTRA)

# A binary built with the other setting is rebuilt. Each build notes its
# setting beside it, and a differing note makes the binary out of date.
TOP_TESTS_SETTING = $(dir $(1))coverage_setting
top_tests_stale = $(if $(filter $(TOP_TESTS_COVERAGE),$(shell cat $(call TOP_TESTS_SETTING,$(1)) 2>/dev/null)),,top-tests-setting-changed)
.PHONY: top-tests-setting-changed

$(TOP_TESTS_C_BIN): $(TOP_RTL_C) $(TOP_TESTS_DEPS) $(wildcard dv/coverage/*) \
  $(call top_tests_stale,$(TOP_TESTS_C_BIN))
	@rm -f $(call TOP_TESTS_SETTING,$@)
	$(call TOP_VERILATE,rtl/zf_slice_c.f,0,$@,$(TOP_TESTS_SETS),$(TOP_TESTS_EXTRA))
	@echo $(TOP_TESTS_COVERAGE) > $(call TOP_TESTS_SETTING,$@)

# The variant U list adds its define to the variant C list
$(TOP_TESTS_U_BIN): rtl/zf_slice_u.f $(TOP_RTL_C) $(TOP_TESTS_DEPS) $(wildcard dv/coverage/*) \
  $(call top_tests_stale,$(TOP_TESTS_U_BIN))
	@rm -f $(call TOP_TESTS_SETTING,$@)
	$(call TOP_VERILATE,rtl/zf_slice_u.f,1,$@,$(TOP_TESTS_SETS),$(TOP_TESTS_EXTRA))
	@echo $(TOP_TESTS_COVERAGE) > $(call TOP_TESTS_SETTING,$@)

# The two DRAM traffic cases run on builds without coverage. Counting
# doubled their CPU time, and u_dram_traffic passed its limit of 1,500 s on a
# loaded machine. c_idle_power and both pause_resume_ticks and idle_installs
# cases run there as well, because they compare the whole state of the model
# between idle cycles, and the coverage counters are part of that state. The
# idle_after cases of both variants do the same. Both minimum_reset_power_ups
# cases run there too, because every one of their power-ups would write a
# coverage file of its own. With coverage off every case runs on the
# coverage-free builds above and these are not built.
TOP_TESTS_IDLE_AFTER := misses_64_lat20 misses_128_lat20 misses_64_lat300 misses_128_lat300 \
  cold_misses_128_lat20 write_misses partial_writes dirty_evictions dirty_evictions_fast \
  dirty_evictions_rated dirty_evictions_dense dirty_evictions_dense_fast \
  dirty_evictions_dense_rated random_mix rready_held bready_held single_read single_write maint_whole \
  maint_block maint_on_misses comp_toggle recomp_full read_hits write_hits
TOP_TESTS_PLAIN_CASES := c_dram_traffic u_dram_traffic c_idle_power c_pause_resume_ticks \
  u_pause_resume_ticks c_idle_installs u_idle_installs c_idle_installs_near \
  u_idle_installs_near c_idle_installs_far u_idle_installs_far \
  $(foreach variant,c u,$(addprefix $(variant)_idle_after_,$(TOP_TESTS_IDLE_AFTER))) \
  c_idle_after_dirty_sets_rated u_idle_after_dirty_sets_rated c_idle_after_dirty_sets_fast \
  u_idle_after_dirty_consecutive u_idle_after_dirty_consecutive_line_write \
  $(foreach variant,c u,$(foreach workload,store_backs growth recomp recomp_last_hit mix, \
    $(foreach range,rated fast slow,$(variant)_idle_background_$(workload)_$(range)))) \
  $(foreach variant,c u,$(foreach workload,full partial mix clean clean_invalidate, \
    $(foreach range,rated slow,$(variant)_idle_writes_$(workload)_$(range)))) \
  u_idle_writes_compressed_rated u_idle_writes_compressed_slow \
  c_lone_miss_unheld c_short_burst_unheld \
  $(foreach variant,c u,$(variant)_idle_after_chained_misses $(variant)_idle_after_tick_backlog) \
  c_minimum_reset_power_ups u_minimum_reset_power_ups
comma := ,
TOP_TESTS_PLAIN_BUILD := $(BUILD)/top_tests_plain
TOP_TESTS_PLAIN_C_BIN := $(TOP_TESTS_PLAIN_BUILD)/c/zf_top_tests
TOP_TESTS_PLAIN_U_BIN := $(TOP_TESTS_PLAIN_BUILD)/u/zf_top_tests
TOP_TESTS_PLAIN_VARIANTS := $(if $(filter 1,$(TOP_TESTS_COVERAGE)),plain-c plain-u)

$(TOP_TESTS_PLAIN_C_BIN): $(TOP_RTL_C) $(TOP_TESTS_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_c.f,0,$@,$(TOP_TESTS_SETS))

$(TOP_TESTS_PLAIN_U_BIN): rtl/zf_slice_u.f $(TOP_RTL_C) $(TOP_TESTS_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_u.f,1,$@,$(TOP_TESTS_SETS))

# Verilator build of one variant in a single call, for front ends that take
# Verilator's options and build on their own: file list, variant number, output
define TOP_TESTS_VERILATE
	@mkdir -p $(dir $(3))
	$(VERILATOR) --cc --exe --build --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +define+ZF_NUM_SETS=$(TOP_TESTS_SETS) \
	  -f $(1) $(TOP_TESTS_CHECKERS) -f dv/macros.f $(TOP_TESTS_PROBE) --top-module zf_slice \
	  -Mdir $(dir $(3)) -o $(notdir $(3)) \
	  -CFLAGS "$(TOP_CXXFLAGS) $(TOP_TESTS_INCLUDES) -DZF_NUM_SETS=$(TOP_TESTS_SETS) -DZF_TOP_VARIANT=$(2)" \
	  -MAKEFLAGS "$(TOP_VERILATED_MAKE)" \
	  $(addprefix $(CURDIR)/,$(TOP_TESTS_SOURCES)) > $(dir $(3))build.log 2>&1 \
	  || { tail -40 $(dir $(3))build.log; exit 1; }
endef

.PHONY: top-tests-c-bin top-tests-u-bin top-tests-plain-c-bin top-tests-plain-u-bin test-top
top-tests-c-bin: $(TOP_TESTS_C_BIN)
top-tests-u-bin: $(TOP_TESTS_U_BIN)
top-tests-plain-c-bin: $(TOP_TESTS_PLAIN_C_BIN)
top-tests-plain-u-bin: $(TOP_TESTS_PLAIN_U_BIN)

# Every case runs in a process of its own, the cases of both variants in one
# pool, the slowest first by their times on the last clean clone.
# u_dram_traffic compares its figure with the one that c_dram_traffic writes.
# The two start together, and only the comparison at the end of
# u_dram_traffic waits for the file, which the run deletes first so that no
# figure of an earlier run is read. A missing build or a case that stops
# before its result line counts as failed.
TOP_TESTS_JOBS ?= $(JOBS)
TOP_TESTS_FIRST ?= c_dram_traffic u_dram_traffic u_whole_clean_compare u_tick_backlog u_store_line_after_data \
  u_heap_high_run_base u_pool_lockstep u_reset_write_read_back u_pending_victim_set_local \
  u_maint_by_address c_pool_lockstep c_decompression_share u_write_stream_bandwidth \
  u_growth_empty_pool u_miss_bandwidth_200 u_random_large_footprint u_victim_search_busy_pool
# The two traffic cases run the mixed workload at its stated length, which
# takes past the common limit on a loaded machine, so they have their own
TOP_TESTS_LIMITS ?= c_dram_traffic:1500 u_dram_traffic:1500
# The fill comparison with one request at a time and its pool lockstep run
# for 4 to 35 minutes each, depending on the load, so test-top leaves them to
# test-top-long
TOP_TESTS_LONG := c_fills_against_model c_fills_pool_lockstep
TOP_TESTS_LONG_TIMEOUT ?= 5400
# The full-size run takes the case that fails at any other set count
TOP_TESTS_FULL_ONLY := c_idle_after_dirty_sets_full
TOP_TESTS_SKIP ?= $(TOP_TESTS_LONG) $(TOP_TESTS_FULL_ONLY)
TOP_TESTS_ORDER := $(addprefix -f ,$(TOP_TESTS_FIRST)) \
  $(addprefix -l ,$(TOP_TESTS_LIMITS)) $(addprefix -x ,$(TOP_TESTS_SKIP))
TOP_TESTS_RUN := scripts/run_cases.sh

# Build one variant under the lock that the smoke test takes as well
top-tests-build-%:
	@flock $(TOP_TESTS_BUILD)/$*.lock $(MAKE) --no-print-directory $(TOP_MAKE_JOBS) top-tests-$*-bin

test-top:
	@mkdir -p $(TOP_TESTS_BUILD)
	@if [ ! -f rtl/zf_slice_c.f ]; then \
	  echo "top: rtl/zf_slice_c.f does not exist"; \
	  echo "FAIL: top_build"; echo "top: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top: building variants C and U at $(TOP_TESTS_SETS) sets$(if $(TOP_TESTS_PLAIN_VARIANTS),$(comma) with and without coverage)"
	@$(MAKE) --no-print-directory -k $(TOP_MAKE_JOBS) \
	  $(addprefix top-tests-build-,c u $(TOP_TESTS_PLAIN_VARIANTS)) > $(TOP_TESTS_BUILD)/build.log 2>&1 \
	  || tail -60 $(TOP_TESTS_BUILD)/build.log
	@areas=""; plain=""; failed=0; \
	for variant in c u; do \
	  if $(MAKE) --no-print-directory -q top-tests-$$variant-bin 2>/dev/null; then \
	    areas="$$areas top_$$variant:$(TOP_TESTS_BUILD)/$$variant/zf_top_tests"; \
	  else \
	    echo "FAIL: top_build_$$variant"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	for variant in $(TOP_TESTS_PLAIN_VARIANTS); do \
	  if $(MAKE) --no-print-directory -q top-tests-$$variant-bin 2>/dev/null; then \
	    for name in $(TOP_TESTS_PLAIN_CASES); do \
	      [[ $$name == $${variant#plain-}_* ]] && plain="$$plain -b $$name:$(TOP_TESTS_PLAIN_BUILD)/$${variant#plain-}/zf_top_tests"; \
	    done; \
	  else \
	    echo "FAIL: top_build_$$variant"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "top: running the cases of$${areas:- no variant}"; \
	rm -rf $(TOP_TESTS_BUILD)/cases $(COVERAGE_DATA) $(TOP_TESTS_BUILD)/dram_reference_c.txt*; \
	mkdir -p $(COVERAGE_DATA); \
	if [ -n "$$areas" ]; then \
	  ZF_TOP_OUT=$(TOP_TESTS_BUILD) $(if $(filter 1,$(TOP_TESTS_COVERAGE)),ZF_COVERAGE_DIR=$(abspath $(COVERAGE_DATA))) \
	  $(TOP_TESTS_RUN) $(TOP_TESTS_BUILD)/cases $(TOP_TESTS_JOBS) \
	    $(TOP_TESTS_TIMEOUT) $(TOP_TESTS_ORDER) $$plain $$areas -- $(TOP_TESTS_ARGS) \
	    2>&1 | tee $(TOP_TESTS_BUILD)/run.log; \
	fi; \
	passed=0; \
	for area in $$areas; do \
	  area=$${area%%:*}; \
	  line=$$(grep -E "^$$area: [0-9]+ passed, [0-9]+ failed$$" $(TOP_TESTS_BUILD)/run.log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: $${area}_run (no result line)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  set -- $${line//,/}; passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-top

# The long cases run on the variant C build without coverage, both at once.
# test-top-long counts them as test does, with the known failures apart.
.PHONY: test-top-long top-tests-long-run
test-top-long:
	@scripts/run_tests.sh $(BUILD)/long_results top-tests-long-run

top-tests-long-run:
	@mkdir -p $(TOP_TESTS_BUILD)
	@echo "top: building variant C at $(TOP_TESTS_SETS) sets without coverage for the long cases"
	@flock $(TOP_TESTS_BUILD)/plain-c.lock $(MAKE) --no-print-directory $(TOP_MAKE_JOBS) \
	  top-tests-plain-c-bin > $(TOP_TESTS_BUILD)/long_build.log 2>&1 \
	  || { tail -60 $(TOP_TESTS_BUILD)/long_build.log; echo "FAIL: top_long_build"; \
	       echo "top_c: 0 passed, 1 failed"; exit 1; }
	@rm -rf $(TOP_TESTS_BUILD)/long_cases
	@echo "top: running $(TOP_TESTS_LONG)"
	@ZF_TOP_OUT=$(TOP_TESTS_BUILD) $(TOP_TESTS_RUN) $(TOP_TESTS_BUILD)/long_cases $(TOP_TESTS_JOBS) \
	  $(TOP_TESTS_LONG_TIMEOUT) $(addprefix -o ,$(TOP_TESTS_LONG)) \
	  top_c:$(TOP_TESTS_PLAIN_C_BIN) -- $(TOP_TESTS_ARGS)
