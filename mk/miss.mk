# Miss engine lint builds and unit testbench

MISS_BUILD := $(BUILD)/miss
MISS_LINT_LIST := dv/unit/miss/zf_miss_lint.f
MISS_TB_LIST := dv/unit/miss/zf_miss_tb.f
MISS_TB_BIN := $(MISS_BUILD)/obj/zf_miss_tb
MISS_SEED ?= 1
MISS_JOBS ?= 4
MISS_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports, so it is linted under a plain-port top in both variants
LINT_BUILDS += \
  $(MISS_LINT_LIST):zf_miss_lint_top: \
  $(MISS_LINT_LIST):zf_miss_lint_top:+define+ZF_NUM_SETS=128 \
  $(MISS_LINT_LIST):zf_miss_lint_top:+define+ZF_VARIANT=1 \
  $(MISS_LINT_LIST):zf_miss_lint_top:+define+ZF_VARIANT=1+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/miss.f:zf_miss rtl/miss.f:zf_miss_down_c

# The testbench runs variant C at 128 sets to keep the build small
$(MISS_TB_BIN): $(MISS_TB_LIST) rtl/miss.f \
  dv/unit/miss/zf_miss_tb_cases.svh \
  $(shell cat $(MISS_TB_LIST) $(MISS_LINT_LIST) rtl/miss.f rtl/common.f dv/macros.f 2>/dev/null \
    | grep -E '\.s?v$$')
	@mkdir -p $(MISS_BUILD)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(MISS_JOBS) -Wno-fatal -Wno-lint -Wno-style +define+ZF_NUM_SETS=128 \
	  -f $(MISS_TB_LIST) --top-module zf_miss_tb \
	  -Mdir $(MISS_BUILD)/obj -o zf_miss_tb \
	  -MAKEFLAGS "$(MISS_VERILATOR_MAKE)" > $(MISS_BUILD)/build.log 2>&1 \
	  || { tail -30 $(MISS_BUILD)/build.log; exit 1; }

.PHONY: miss-tb-bin test-miss
miss-tb-bin: $(MISS_TB_BIN)

# A run that stops before its result line counts as one failure
test-miss:
	@mkdir -p $(MISS_BUILD)
	@echo "miss: building the unit testbench"
	@if ! $(MAKE) --no-print-directory miss-tb-bin; then \
	  echo "FAIL: miss_build"; echo "miss: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "miss: running with seed $(MISS_SEED)"
	@timeout 120 $(MISS_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(MISS_SEED) \
	  > $(MISS_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(MISS_BUILD)/unit.log; \
	if ! grep -qE '^miss: [0-9]+ passed, [0-9]+ failed$$' $(MISS_BUILD)/unit.log; then \
	  echo "FAIL: miss_run (exit code $$status)"; echo "miss: 0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	if grep -qE '^miss: [0-9]+ passed, 0 failed$$' $(MISS_BUILD)/unit.log; then exit $$status; fi; \
	exit 1

TEST_TARGETS += test-miss
