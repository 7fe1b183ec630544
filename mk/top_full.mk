# Top-level suite at full size

TOP_FULL_BUILD := $(BUILD)/top_full
TOP_FULL_SETS := 1024
TOP_FULL_DIR := dv/top/tests
TOP_FULL_SOURCES := $(wildcard $(TOP_FULL_DIR)/*.cpp) $(HARNESS_CPP) \
  $(wildcard dv/cpp/model/*.cpp) dv/cpp/workload/zf_workload.cpp
TOP_FULL_INCLUDES := $(HARNESS_INCLUDES) -I$(CURDIR)/$(TOP_FULL_DIR) -I$(CURDIR)/dv/cpp/model \
  -I$(CURDIR)/dv/cpp/workload
TOP_FULL_CHECKERS := $(if $(wildcard rtl/zf_slice_checkers.f),-f rtl/zf_slice_checkers.f)
TOP_FULL_C_BIN := $(TOP_FULL_BUILD)/c/zf_top_tests
TOP_FULL_CASES ?= c_decompression_share_full
TOP_FULL_TIMEOUT ?= 1800

$(TOP_FULL_C_BIN): rtl/zf_slice_c.f $(TOP_FULL_SOURCES) $(wildcard $(TOP_FULL_DIR)/*.h) \
  $(TOP_FULL_DIR)/zf_top_probe.sv $(HARNESS_HDR) $(wildcard dv/cpp/model/*.h dv/cpp/workload/*.h) \
  dv/macros.f $(wildcard dv/macros/*.sv) $(wildcard rtl/zf_slice_checkers.f) \
  $(shell cat rtl/zf_slice_c.f rtl/zf_slice_checkers.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(dir $@)
	$(VERILATOR) --cc --exe --build --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +define+ZF_NUM_SETS=$(TOP_FULL_SETS) \
	  -f rtl/zf_slice_c.f $(TOP_FULL_CHECKERS) -f dv/macros.f $(TOP_FULL_DIR)/zf_top_probe.sv \
	  --top-module zf_slice -Mdir $(dir $@) -o $(notdir $@) \
	  -CFLAGS "$(CXXFLAGS) $(TOP_FULL_INCLUDES) -DZF_NUM_SETS=$(TOP_FULL_SETS) -DZF_TOP_VARIANT=0" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  $(addprefix $(CURDIR)/,$(TOP_FULL_SOURCES)) > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; exit 1; }

.PHONY: top-full-c-bin test-top-full
top-full-c-bin: $(TOP_FULL_C_BIN)

# Variant C at 1,024 sets runs the measurements that need the whole array. A
# failed build or a run without its result line counts as one failed case.
test-top-full:
	@mkdir -p $(TOP_FULL_BUILD)
	@echo "top-full: building variant C at $(TOP_FULL_SETS) sets"
	@if ! $(MAKE) --no-print-directory top-full-c-bin > $(TOP_FULL_BUILD)/build.log 2>&1; then \
	  tail -40 $(TOP_FULL_BUILD)/build.log; \
	  echo "FAIL: top_full_build_c"; echo "top_full_c: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top-full: running $(TOP_FULL_CASES)"
	@ZF_TOP_OUT=$(TOP_FULL_BUILD) timeout $(TOP_FULL_TIMEOUT) $(TOP_FULL_C_BIN) \
	  +test=$(TOP_FULL_CASES) 2>&1 | tee $(TOP_FULL_BUILD)/run_c.log; \
	rc=$${PIPESTATUS[0]}; \
	if ! grep -qE '^top_c: [0-9]+ passed, [0-9]+ failed$$' $(TOP_FULL_BUILD)/run_c.log; then \
	  echo "FAIL: top_full_run_c (exit code $$rc)"; echo "top_full_c: 0 passed, 1 failed"; exit 1; \
	fi; \
	exit $$rc

TEST_TARGETS += test-top-full

# DRAM traffic of the mixed workload on the 128-set builds of the top-level
# suite. Variant C runs first and leaves the reference figure for variant U.
TOP_TRAFFIC_TIMEOUT ?= 1800

.PHONY: test-top-traffic
test-top-traffic:
	@mkdir -p $(TOP_TESTS_BUILD)
	@echo "top-traffic: building variants C and U at $(TOP_TESTS_SETS) sets"
	@$(MAKE) --no-print-directory top-tests-c-bin top-tests-u-bin \
	  > $(TOP_TESTS_BUILD)/traffic_build.log 2>&1 || tail -40 $(TOP_TESTS_BUILD)/traffic_build.log
	@passed=0; failed=0; \
	for variant in c u; do \
	  bin=$(TOP_TESTS_BUILD)/$$variant/zf_top_tests; log=$(TOP_TESTS_BUILD)/traffic_$$variant.log; \
	  if ! $(MAKE) --no-print-directory -q top-tests-$$variant-bin 2>/dev/null; then \
	    echo "FAIL: top_traffic_build_$$variant"; failed=$$((failed + 1)); continue; \
	  fi; \
	  echo "top-traffic: running $${variant}_dram_traffic"; \
	  ZF_TOP_OUT=$(TOP_TESTS_BUILD) timeout $(TOP_TRAFFIC_TIMEOUT) $$bin +test=$${variant}_dram_traffic \
	    2>&1 | tee $$log; \
	  line=$$(grep -E "^top_$$variant: [0-9]+ passed, [0-9]+ failed$$" $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: $${variant}_dram_traffic (no result line)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  set -- $${line//,/}; passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "top-traffic: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-top-traffic
