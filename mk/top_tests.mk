# Top-level test suite, variants C and U at 128 sets

TOP_TESTS_BUILD := $(BUILD)/top_tests
TOP_TESTS_DIR := dv/top/tests
TOP_TESTS_CPP := $(wildcard $(TOP_TESTS_DIR)/*.cpp)
TOP_TESTS_HDR := $(wildcard $(TOP_TESTS_DIR)/*.h)
TOP_TESTS_PROBE := $(wildcard $(TOP_TESTS_DIR)/*.sv)
TOP_TESTS_MODEL_CPP := $(wildcard dv/cpp/model/*.cpp) dv/cpp/workload/zf_workload.cpp
TOP_TESTS_SOURCES := $(TOP_TESTS_CPP) $(HARNESS_CPP) $(TOP_TESTS_MODEL_CPP)
TOP_TESTS_INCLUDES := $(HARNESS_INCLUDES) -I$(CURDIR)/$(TOP_TESTS_DIR) -I$(CURDIR)/dv/cpp/model \
  -I$(CURDIR)/dv/cpp/workload
TOP_TESTS_SETS := 128
TOP_TESTS_CHECKERS := $(if $(wildcard rtl/zf_slice_checkers.f),-f rtl/zf_slice_checkers.f)
TOP_TESTS_TIMEOUT ?= 600
TOP_TESTS_ARGS ?=
TOP_TESTS_C_BIN := $(TOP_TESTS_BUILD)/c/zf_top_tests
TOP_TESTS_U_BIN := $(TOP_TESTS_BUILD)/u/zf_top_tests
TOP_TESTS_DEPS := $(TOP_TESTS_SOURCES) $(TOP_TESTS_HDR) $(HARNESS_HDR) $(TOP_TESTS_PROBE) \
  $(wildcard dv/cpp/model/*.h dv/cpp/workload/*.h) dv/macros.f $(wildcard dv/macros/*.sv) \
  $(wildcard rtl/zf_slice_checkers.f) \
  $(shell cat rtl/zf_slice_checkers.f 2>/dev/null | grep -E '\.s?v$$')

# Verilator build of one variant: file list, variant number, output
define TOP_TESTS_VERILATE
	@mkdir -p $(dir $(3))
	$(VERILATOR) --cc --exe --build --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +define+ZF_NUM_SETS=$(TOP_TESTS_SETS) \
	  -f $(1) $(TOP_TESTS_CHECKERS) -f dv/macros.f $(TOP_TESTS_PROBE) --top-module zf_slice \
	  -Mdir $(dir $(3)) -o $(notdir $(3)) \
	  -CFLAGS "$(CXXFLAGS) $(TOP_TESTS_INCLUDES) -DZF_NUM_SETS=$(TOP_TESTS_SETS) -DZF_TOP_VARIANT=$(2)" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  $(addprefix $(CURDIR)/,$(TOP_TESTS_SOURCES)) > $(dir $(3))build.log 2>&1 \
	  || { tail -40 $(dir $(3))build.log; exit 1; }
endef

$(TOP_TESTS_C_BIN): rtl/zf_slice_c.f $(TOP_TESTS_DEPS) \
  $(shell cat rtl/zf_slice_c.f 2>/dev/null | grep -E '\.s?v$$')
	$(call TOP_TESTS_VERILATE,rtl/zf_slice_c.f,0,$@)

# The variant U list adds its define to the variant C list
$(TOP_TESTS_U_BIN): rtl/zf_slice_u.f rtl/zf_slice_c.f $(TOP_TESTS_DEPS) \
  $(shell cat rtl/zf_slice_c.f 2>/dev/null | grep -E '\.s?v$$')
	$(call TOP_TESTS_VERILATE,rtl/zf_slice_u.f,1,$@)

.PHONY: top-tests-c-bin top-tests-u-bin test-top
top-tests-c-bin: $(TOP_TESTS_C_BIN)
top-tests-u-bin: $(TOP_TESTS_U_BIN)

# Both builds run in parallel; variant C runs first because variant U reads
# its reference figure. A missing build, a crash or a run without its result
# line counts as one failed case.
test-top:
	@mkdir -p $(TOP_TESTS_BUILD)
	@if [ ! -f rtl/zf_slice_c.f ]; then \
	  echo "top: rtl/zf_slice_c.f does not exist"; \
	  echo "FAIL: top_build"; echo "top: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top: building variants C and U at $(TOP_TESTS_SETS) sets"
	@$(MAKE) --no-print-directory -j2 -k top-tests-c-bin top-tests-u-bin \
	  > $(TOP_TESTS_BUILD)/build.log 2>&1 || tail -60 $(TOP_TESTS_BUILD)/build.log
	@passed=0; failed=0; \
	for variant in c u; do \
	  bin=$(TOP_TESTS_BUILD)/$$variant/zf_top_tests; log=$(TOP_TESTS_BUILD)/run_$$variant.log; \
	  if ! $(MAKE) --no-print-directory -q top-tests-$$variant-bin 2>/dev/null; then \
	    echo "FAIL: top_build_$$variant"; failed=$$((failed + 1)); continue; \
	  fi; \
	  echo "top: running variant $$variant"; \
	  ZF_TOP_OUT=$(TOP_TESTS_BUILD) timeout $(TOP_TESTS_TIMEOUT) $$bin $(TOP_TESTS_ARGS) 2>&1 | tee $$log; \
	  line=$$(grep -E "^top_$$variant: [0-9]+ passed, [0-9]+ failed$$" $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: top_run_$$variant (no result line)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  set -- $${line//,/}; passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-top
