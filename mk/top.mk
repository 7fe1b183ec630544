# Top level: lint and elaboration builds, shared simulator build, smoke test

TOP_BUILD := $(BUILD)/top
TOP_LINT_C := dv/top/lint/zf_slice_c.f
TOP_LINT_U := dv/top/lint/zf_slice_u.f

# The slice has flat ports; the lint lists add the bound checkers and the macro models
LINT_BUILDS += \
  $(TOP_LINT_C):zf_slice: \
  $(TOP_LINT_C):zf_slice:+define+ZF_NUM_SETS=128 \
  $(TOP_LINT_U):zf_slice: \
  $(TOP_LINT_U):zf_slice:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/zf_slice_c.f:zf_slice rtl/zf_slice_u.f:zf_slice

# Test programs of the top-level suite, variants C and U at 128 sets
TOP_TESTS_BUILD := $(BUILD)/top_tests
TOP_TESTS_SETS := 128
TOP_TESTS_C_BIN := $(TOP_TESTS_BUILD)/c/zf_top_tests
TOP_TESTS_U_BIN := $(TOP_TESTS_BUILD)/u/zf_top_tests

# Test program sources: the top-level cases, the harness and the reference models
TOP_TESTS_DIR := dv/top/tests
TOP_TESTS_CPP := $(wildcard $(TOP_TESTS_DIR)/*.cpp)
TOP_TESTS_PROBE := $(wildcard $(TOP_TESTS_DIR)/*.sv)
TOP_TESTS_MODEL_CPP := $(wildcard dv/cpp/model/*.cpp) dv/cpp/workload/zf_workload.cpp
TOP_TESTS_SOURCES := $(TOP_TESTS_CPP) $(HARNESS_CPP) $(TOP_TESTS_MODEL_CPP)
TOP_TESTS_INCLUDES := $(HARNESS_INCLUDES) -I$(CURDIR)/$(TOP_TESTS_DIR) -I$(CURDIR)/dv/cpp/model \
  -I$(CURDIR)/dv/cpp/workload
TOP_TESTS_CHECKERS := $(if $(wildcard rtl/zf_slice_checkers.f),-f rtl/zf_slice_checkers.f)
TOP_TESTS_DEPS := $(TOP_TESTS_SOURCES) $(wildcard $(TOP_TESTS_DIR)/*.h) $(HARNESS_HDR) \
  $(TOP_TESTS_PROBE) $(wildcard dv/cpp/model/*.h dv/cpp/workload/*.h) dv/macros.f \
  $(wildcard dv/macros/*.sv) $(wildcard rtl/zf_slice_checkers.f) \
  $(shell cat rtl/zf_slice_checkers.f 2>/dev/null | grep -E '\.s?v$$')
TOP_RTL_C := rtl/zf_slice_c.f $(shell cat rtl/zf_slice_c.f 2>/dev/null | grep -E '\.s?v$$')

# Compile settings of every simulator build of the slice. The model is
# compiled at -O1, which costs less build time than the cases gain over -O0.
# Verilator groups its output into one file per job by default; smaller
# files spread better over the cores when several builds run at once.
TOP_OPT ?= -O1
# Code that runs once at start-up is compiled without optimization. The
# coverage build's set-up function alone is several megabytes, and at -O1 its
# compile ran for over 20 minutes on a loaded machine.
TOP_OPT_SLOW ?= -O0
TOP_OUTPUT_GROUPS ?= 0
TOP_VERILATOR_FLAGS := --cc --exe --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --output-groups $(TOP_OUTPUT_GROUPS)
TOP_CXXFLAGS := $(filter-out -O%,$(CXXFLAGS))
TOP_VERILATED_MAKE := OPT_FAST=$(TOP_OPT) OPT_SLOW=$(TOP_OPT_SLOW) OPT_GLOBAL=$(TOP_OPT)

# A build started by hand runs on every core; under a jobserver it shares
# the caller's slots
TOP_MAKE_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))

# Simulator build of the test program: file list, variant number, binary,
# sets, further options and sources. The generated makefile runs under this
# make, so that its compile jobs share the caller's job slots.
define TOP_VERILATE
	@mkdir -p $(dir $(3))
	@echo "verilating $(1) at $(4) sets into $(dir $(3))"
	@$(VERILATOR) $(TOP_VERILATOR_FLAGS) +define+ZF_NUM_SETS=$(4) \
	  -f $(1) $(TOP_TESTS_CHECKERS) -f dv/macros.f $(TOP_TESTS_PROBE) $(5) --top-module zf_slice \
	  -Mdir $(dir $(3)) -o $(notdir $(3)) \
	  -CFLAGS "$(TOP_CXXFLAGS) $(TOP_TESTS_INCLUDES) -DZF_NUM_SETS=$(4) -DZF_TOP_VARIANT=$(2)" \
	  $(addprefix $(CURDIR)/,$(TOP_TESTS_SOURCES)) > $(dir $(3))build.log 2>&1 \
	  || { tail -40 $(dir $(3))build.log; exit 1; }
	@echo "compiling $(3)"
	@$(MAKE) --no-print-directory -C $(dir $(3)) -f Vzf_slice.mk $(TOP_VERILATED_MAKE) \
	  >> $(dir $(3))build.log 2>&1 || { tail -40 $(dir $(3))build.log; exit 1; }
endef

# Smoke test: variant C at 128 sets, linked against the model of the
# variant C test program. The objects of the cases come along, because the
# bound probes call into them.
TOP_SMOKE_SEED ?= 1
TOP_SMOKE_CPP := dv/top/smoke/zf_smoke.cpp
TOP_SMOKE_CLASSES := $(filter-out zf_top_main,$(basename $(notdir $(TOP_TESTS_SOURCES))))
TOP_SMOKE_BIN := $(TOP_TESTS_BUILD)/c/zf_smoke

$(TOP_SMOKE_BIN): $(TOP_SMOKE_CPP) $(TOP_TESTS_C_BIN) scripts/verilated_program.mk
	@echo "linking $@"
	@$(MAKE) --no-print-directory -C $(dir $@) -f Vzf_slice.mk \
	  -f $(CURDIR)/scripts/verilated_program.mk $(TOP_VERILATED_MAKE) PROGRAM=$(notdir $@) \
	  PROGRAM_SOURCES="$(abspath $(TOP_SMOKE_CPP))" PROGRAM_CLASSES="$(TOP_SMOKE_CLASSES)" \
	  $(notdir $@) > $(dir $@)smoke_build.log 2>&1 || { tail -40 $(dir $@)smoke_build.log; exit 1; }

.PHONY: top-smoke-bin test-top-smoke
top-smoke-bin: $(TOP_SMOKE_BIN)

# A build failure or a run without its result line counts as one failed case.
# The lock keeps this target and the suite from building one folder at once.
test-top-smoke:
	@mkdir -p $(TOP_BUILD) $(TOP_TESTS_BUILD)
	@echo "top-smoke: building variant C at $(TOP_TESTS_SETS) sets"
	@if ! flock $(TOP_TESTS_BUILD)/c.lock $(MAKE) --no-print-directory $(TOP_MAKE_JOBS) top-smoke-bin; then \
	  echo "FAIL: top_smoke_build"; echo "top-smoke: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top-smoke: running with seed $(TOP_SMOKE_SEED)"
	@timeout -k 30 300 $(TOP_SMOKE_BIN) +seed=$(TOP_SMOKE_SEED) 2>&1 | tee $(TOP_BUILD)/smoke.log; \
	rc=$${PIPESTATUS[0]}; \
	if ! grep -qE '^top-smoke: [0-9]+ passed, [0-9]+ failed$$' $(TOP_BUILD)/smoke.log; then \
	  echo "FAIL: top_smoke_run (exit code $$rc)"; echo "top-smoke: 0 passed, 1 failed"; exit 1; \
	fi; \
	exit $$rc

TEST_TARGETS += test-top-smoke
