# Replacement engine lint builds and unit test

REPL_BUILD := $(BUILD)/repl
REPL_LINT_LIST := dv/unit/repl/zf_repl_lint.f
REPL_TB_BIN := $(REPL_BUILD)/obj/Vzf_repl_lint_top
REPL_JOBS ?= 2
REPL_MODEL := dv/cpp/model/zf_pools.cpp
REPL_MODEL_HDR := dv/cpp/model/zf_pools.h dv/cpp/model/zf_model_types.h

# The unit has interface ports and macro RAMs, so it is linted under a plain-port top
LINT_BUILDS += \
  $(REPL_LINT_LIST):zf_repl_lint_top: \
  $(REPL_LINT_LIST):zf_repl_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/repl.f:zf_repl

# The C++ driver reads the engine's flops, so the build keeps every signal visible
$(REPL_TB_BIN): dv/unit/repl/repl_tb.cpp $(REPL_MODEL) $(REPL_MODEL_HDR) $(REPL_LINT_LIST) \
  rtl/repl.f $(shell cat $(REPL_LINT_LIST) rtl/repl.f rtl/common.f dv/macros.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(REPL_BUILD)
	$(VERILATOR) --cc --exe --build -j $(REPL_JOBS) --assert --public-flat-rw --x-initial unique -Wno-fatal -Wno-lint \
	  -Wno-style +define+ZF_NUM_SETS=128 -f $(REPL_LINT_LIST) --top-module zf_repl_lint_top \
	  -Mdir $(REPL_BUILD)/obj -o Vzf_repl_lint_top \
	  -CFLAGS "$(CXXFLAGS) -I$(CURDIR)/dv/cpp/model" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1" \
	  dv/unit/repl/repl_tb.cpp $(CURDIR)/$(REPL_MODEL) > $(REPL_BUILD)/build.log 2>&1 \
	  || { tail -30 $(REPL_BUILD)/build.log; exit 1; }

.PHONY: repl-tb-bin test-repl
repl-tb-bin: $(REPL_TB_BIN)

# A run that stops before its result line counts as one failure
test-repl:
	@mkdir -p $(REPL_BUILD)
	@echo "repl: building the unit test"
	@if ! $(MAKE) --no-print-directory repl-tb-bin; then \
	  echo "FAIL: repl_build"; echo "repl: 0 passed, 1 failed"; exit 1; \
	fi
	@timeout 300 $(REPL_TB_BIN) +verilator+rand+reset+2 +verilator+seed+5 > $(REPL_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(REPL_BUILD)/unit.log; \
	if ! grep -qE '^repl: [0-9]+ passed, [0-9]+ failed$$' $(REPL_BUILD)/unit.log; then \
	  echo "FAIL: repl_run (exit code $$status)"; echo "repl: 0 passed, 1 failed"; exit 1; \
	fi; \
	exit $$status

TEST_TARGETS += test-repl
