# Allocator lint builds and unit testbench

ALLOC_BUILD := $(BUILD)/alloc
ALLOC_TB_LIST := dv/unit/alloc/zf_alloc_tb.f
ALLOC_LINT_LIST := dv/unit/alloc/zf_alloc_lint.f
ALLOC_TB_BIN := $(ALLOC_BUILD)/obj/zf_alloc_tb
ALLOC_SEED ?= 1
ALLOC_JOBS ?= 4
ALLOC_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports and macro RAMs, so it is linted under a plain-port top
LINT_BUILDS += \
  $(ALLOC_LINT_LIST):zf_alloc_lint_top: \
  $(ALLOC_LINT_LIST):zf_alloc_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/alloc.f:zf_alloc

$(ALLOC_TB_BIN): $(ALLOC_TB_LIST) rtl/alloc.f \
  $(shell cat $(ALLOC_TB_LIST) rtl/alloc.f rtl/common.f rtl/common_checkers.f \
    dv/macros.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(ALLOC_BUILD)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(ALLOC_JOBS) -Wno-fatal -Wno-lint -Wno-style +define+ZF_NUM_SETS=128 \
	  -f $(ALLOC_TB_LIST) --top-module zf_alloc_tb \
	  -Mdir $(ALLOC_BUILD)/obj -o zf_alloc_tb \
	  -MAKEFLAGS "$(ALLOC_VERILATOR_MAKE)" > $(ALLOC_BUILD)/build.log 2>&1 \
	  || { tail -30 $(ALLOC_BUILD)/build.log; exit 1; }

.PHONY: alloc-tb-bin test-alloc
alloc-tb-bin: $(ALLOC_TB_BIN)

# A run that stops before its result line, or trips an assertion, counts as failed
test-alloc:
	@mkdir -p $(ALLOC_BUILD)
	@echo "alloc: building the unit testbench"
	@if ! $(MAKE) --no-print-directory alloc-tb-bin; then \
	  echo "FAIL: alloc_build"; echo "alloc: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "alloc: running with seed $(ALLOC_SEED)"
	@timeout 300 $(ALLOC_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(ALLOC_SEED) \
	  +seed=$(ALLOC_SEED) > $(ALLOC_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(ALLOC_BUILD)/unit.log; \
	if ! grep -qE '^alloc: [0-9]+ passed, [0-9]+ failed$$' $(ALLOC_BUILD)/unit.log; then \
	  echo "FAIL: alloc_run (exit code $$status)"; echo "alloc: 0 passed, 1 failed"; exit 1; \
	fi; \
	if grep -q "Assertion failed" $(ALLOC_BUILD)/unit.log; then \
	  echo "FAIL: alloc_assertions"; exit 1; \
	fi; \
	! grep -qE '^alloc: [0-9]+ passed, [1-9][0-9]* failed$$' $(ALLOC_BUILD)/unit.log

TEST_TARGETS += test-alloc
