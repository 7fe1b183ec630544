# Top level: lint and elaboration builds, smoke test

TOP_BUILD := $(BUILD)/top
TOP_LINT_C := dv/top/lint/zf_slice_c.f
TOP_LINT_U := dv/top/lint/zf_slice_u.f
TOP_SMOKE_DIR := dv/top/smoke
TOP_SMOKE_SETS := 128
TOP_SMOKE_BIN := $(TOP_BUILD)/smoke/zf_smoke
TOP_SMOKE_CPP := $(TOP_SMOKE_DIR)/zf_smoke.cpp $(HARNESS_CPP)
TOP_SMOKE_SEED ?= 1

# The slice has flat ports; the lint lists add the bound checkers and the macro models
LINT_BUILDS += \
  $(TOP_LINT_C):zf_slice: \
  $(TOP_LINT_C):zf_slice:+define+ZF_NUM_SETS=128 \
  $(TOP_LINT_U):zf_slice: \
  $(TOP_LINT_U):zf_slice:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/zf_slice_c.f:zf_slice rtl/zf_slice_u.f:zf_slice

# Variant C at 128 sets with every checker bound
$(TOP_SMOKE_BIN): $(TOP_SMOKE_CPP) $(HARNESS_HDR) rtl/zf_slice_c.f rtl/zf_slice_checkers.f \
  dv/macros.f $(shell cat rtl/zf_slice_c.f rtl/zf_slice_checkers.f dv/macros.f 2>/dev/null \
    | grep -E '\.s?v$$')
	@mkdir -p $(TOP_BUILD)/smoke
	$(VERILATOR) --cc --exe --build --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +define+ZF_NUM_SETS=$(TOP_SMOKE_SETS) \
	  -f rtl/zf_slice_c.f -f rtl/zf_slice_checkers.f -f dv/macros.f --top-module zf_slice \
	  -Mdir $(TOP_BUILD)/smoke -o zf_smoke \
	  -CFLAGS "$(CXXFLAGS) $(HARNESS_INCLUDES) -DZF_NUM_SETS=$(TOP_SMOKE_SETS)" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  $(addprefix $(CURDIR)/,$(TOP_SMOKE_CPP)) > $(TOP_BUILD)/smoke_build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/smoke_build.log; exit 1; }

.PHONY: top-smoke-bin test-top-smoke
top-smoke-bin: $(TOP_SMOKE_BIN)

# A build failure or a run without its result line counts as one failed case
test-top-smoke:
	@mkdir -p $(TOP_BUILD)
	@echo "top-smoke: building variant C at $(TOP_SMOKE_SETS) sets"
	@if ! $(MAKE) --no-print-directory top-smoke-bin; then \
	  echo "FAIL: top_smoke_build"; echo "top-smoke: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top-smoke: running with seed $(TOP_SMOKE_SEED)"
	@timeout 300 $(TOP_SMOKE_BIN) +seed=$(TOP_SMOKE_SEED) 2>&1 | tee $(TOP_BUILD)/smoke.log; \
	rc=$${PIPESTATUS[0]}; \
	if ! grep -qE '^top-smoke: [0-9]+ passed, [0-9]+ failed$$' $(TOP_BUILD)/smoke.log; then \
	  echo "FAIL: top_smoke_run (exit code $$rc)"; echo "top-smoke: 0 passed, 1 failed"; exit 1; \
	fi; \
	exit $$rc

TEST_TARGETS += test-top-smoke
