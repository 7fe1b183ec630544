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

# Every case runs in a process of its own, both variants at once. The variant
# U cases that read the variant C reference figure wait for variant C. A
# missing build or a case that stops before its result line counts as failed.
TOP_TESTS_JOBS ?= $(JOBS)
TOP_TESTS_AFTER_C := u_dram_traffic
TOP_TESTS_RUN := scripts/run_cases.sh

test-top:
	@mkdir -p $(TOP_TESTS_BUILD)
	@if [ ! -f rtl/zf_slice_c.f ]; then \
	  echo "top: rtl/zf_slice_c.f does not exist"; \
	  echo "FAIL: top_build"; echo "top: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top: building variants C and U at $(TOP_TESTS_SETS) sets"
	@$(MAKE) --no-print-directory -j2 -k top-tests-c-bin top-tests-u-bin \
	  > $(TOP_TESTS_BUILD)/build.log 2>&1 || tail -60 $(TOP_TESTS_BUILD)/build.log
	@built=""; failed=0; \
	for variant in c u; do \
	  if $(MAKE) --no-print-directory -q top-tests-$$variant-bin 2>/dev/null; then \
	    built="$$built$$variant"; \
	  else \
	    echo "FAIL: top_build_$$variant"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	half=$$(( ($(TOP_TESTS_JOBS) + 1) / 2 )); logs=$(TOP_TESTS_BUILD)/cases; \
	export ZF_TOP_OUT=$(TOP_TESTS_BUILD); \
	echo "top: running the cases of variants $$built"; \
	case $$built in *c*) $(TOP_TESTS_RUN) $(TOP_TESTS_C_BIN) top_c $$logs/c $$half $(TOP_TESTS_TIMEOUT) \
	  $(TOP_TESTS_ARGS) > $(TOP_TESTS_BUILD)/run_c.log 2>&1 & ;; esac; \
	case $$built in *u*) $(TOP_TESTS_RUN) $(TOP_TESTS_U_BIN) top_u $$logs/u $$half $(TOP_TESTS_TIMEOUT) \
	  $(addprefix -x ,$(TOP_TESTS_AFTER_C)) $(TOP_TESTS_ARGS) > $(TOP_TESTS_BUILD)/run_u.log 2>&1 & ;; esac; \
	wait; \
	case $$built in *u*) $(TOP_TESTS_RUN) $(TOP_TESTS_U_BIN) top_u $$logs/u_after $$half $(TOP_TESTS_TIMEOUT) \
	  $(addprefix -o ,$(TOP_TESTS_AFTER_C)) $(TOP_TESTS_ARGS) > $(TOP_TESTS_BUILD)/run_u_after.log 2>&1 ;; esac; \
	passed=0; \
	for part in c u u_after; do \
	  log=$(TOP_TESTS_BUILD)/run_$$part.log; \
	  case $$built in *$${part:0:1}*) ;; *) continue ;; esac; \
	  cat $$log; \
	  line=$$(grep -E "^top_[cu]: [0-9]+ passed, [0-9]+ failed$$" $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: top_run_$$part (no result line)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  set -- $${line//,/}; passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-top
