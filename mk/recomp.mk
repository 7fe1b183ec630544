# Recompression controller lint builds and unit testbench

RECOMP_BUILD := $(BUILD)/recomp
RECOMP_TB_LIST := dv/unit/recomp/zf_recomp_tb.f
RECOMP_LINT_LIST := dv/unit/recomp/zf_recomp_lint.f
RECOMP_TB_BIN := $(RECOMP_BUILD)/obj/zf_recomp_tb
RECOMP_SEED ?= 1
RECOMP_JOBS ?= 2
RECOMP_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports, so it is linted under a plain-port top
LINT_BUILDS += \
  $(RECOMP_LINT_LIST):zf_recomp_lint_top: \
  $(RECOMP_LINT_LIST):zf_recomp_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/recomp.f:zf_recomp

# The testbench runs at 128 sets to keep the build small
$(RECOMP_TB_BIN): $(RECOMP_TB_LIST) rtl/recomp.f \
  $(shell cat $(RECOMP_TB_LIST) rtl/recomp.f rtl/codec.f rtl/codec_checkers.f 2>/dev/null \
    | grep -E '\.s?v$$')
	@mkdir -p $(RECOMP_BUILD)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(RECOMP_JOBS) -Wno-fatal -Wno-lint -Wno-style +define+ZF_NUM_SETS=128 \
	  -f $(RECOMP_TB_LIST) --top-module zf_recomp_tb \
	  -Mdir $(RECOMP_BUILD)/obj -o zf_recomp_tb \
	  -MAKEFLAGS "$(RECOMP_VERILATOR_MAKE)" > $(RECOMP_BUILD)/build.log 2>&1 \
	  || { tail -30 $(RECOMP_BUILD)/build.log; exit 1; }

.PHONY: recomp-tb-bin test-recomp
recomp-tb-bin: $(RECOMP_TB_BIN)

# A run that stops before its result line counts as one failure
test-recomp:
	@mkdir -p $(RECOMP_BUILD)
	@echo "recomp: building the unit testbench"
	@if ! $(MAKE) --no-print-directory recomp-tb-bin; then \
	  echo "FAIL: recomp_build"; echo "recomp: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "recomp: running with seed $(RECOMP_SEED)"
	@timeout 120 $(RECOMP_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(RECOMP_SEED) \
	  > $(RECOMP_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(RECOMP_BUILD)/unit.log; \
	if ! grep -qE '^recomp: [0-9]+ passed, [0-9]+ failed$$' $(RECOMP_BUILD)/unit.log; then \
	  echo "FAIL: recomp_run (exit code $$status)"; echo "recomp: 0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	exit $$status

TEST_TARGETS += test-recomp
