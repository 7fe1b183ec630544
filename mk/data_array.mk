# Data-array unit testbench and lint builds

DATA_ARRAY_BUILD := $(BUILD)/data_array
DATA_ARRAY_TB_LIST := dv/unit/data_array/zf_data_array_tb.f
DATA_ARRAY_LINT_LIST := dv/unit/data_array/zf_data_array_lint.f
DATA_ARRAY_TB_BIN := $(DATA_ARRAY_BUILD)/obj/zf_data_array_tb
DATA_ARRAY_SEED ?= 1
DATA_ARRAY_JOBS ?= 4
DATA_ARRAY_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports and macro RAMs, so it is linted under a plain-port top
LINT_BUILDS += \
  $(DATA_ARRAY_LINT_LIST):zf_data_array_lint_top: \
  $(DATA_ARRAY_LINT_LIST):zf_data_array_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/data_array.f:zf_data_array

# The testbench runs at 128 sets to keep the model and the build small
$(DATA_ARRAY_TB_BIN): $(DATA_ARRAY_TB_LIST) rtl/data_array.f \
  $(shell cat $(DATA_ARRAY_TB_LIST) rtl/data_array.f rtl/common.f rtl/common_checkers.f \
    dv/macros.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(DATA_ARRAY_BUILD)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(DATA_ARRAY_JOBS) -Wno-fatal -Wno-lint -Wno-style +define+ZF_NUM_SETS=128 \
	  -f $(DATA_ARRAY_TB_LIST) --top-module zf_data_array_tb \
	  -Mdir $(DATA_ARRAY_BUILD)/obj -o zf_data_array_tb \
	  -MAKEFLAGS "$(DATA_ARRAY_VERILATOR_MAKE)" > $(DATA_ARRAY_BUILD)/build.log 2>&1 \
	  || { tail -30 $(DATA_ARRAY_BUILD)/build.log; exit 1; }

.PHONY: data-array-tb-bin test-data_array
data-array-tb-bin: $(DATA_ARRAY_TB_BIN)

# A run that stops before its result line counts as one failure
test-data_array:
	@mkdir -p $(DATA_ARRAY_BUILD)
	@echo "data_array: building the unit testbench"
	@if ! $(MAKE) --no-print-directory data-array-tb-bin; then \
	  echo "FAIL: data_array_build"; echo "data_array: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "data_array: running with seed $(DATA_ARRAY_SEED)"
	@timeout 300 $(DATA_ARRAY_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(DATA_ARRAY_SEED) \
	  +seed=$(DATA_ARRAY_SEED) > $(DATA_ARRAY_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(DATA_ARRAY_BUILD)/unit.log; \
	if ! grep -qE '^data_array: [0-9]+ passed, [0-9]+ failed$$' $(DATA_ARRAY_BUILD)/unit.log; then \
	  echo "FAIL: data_array_run (exit code $$status)"; echo "data_array: 0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	exit $$status

TEST_TARGETS += test-data_array
