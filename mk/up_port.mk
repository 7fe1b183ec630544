# Upstream port lint builds and unit testbench

UP_PORT_BUILD := $(BUILD)/up_port
UP_PORT_DIR := dv/unit/up_port
UP_PORT_LIST := $(UP_PORT_DIR)/zf_up_port_lint.f
UP_PORT_BIN := $(UP_PORT_BUILD)/obj/zf_up_port_tb
UP_PORT_CPP := $(UP_PORT_DIR)/up_port_tb.cpp
UP_PORT_SEED ?= 1
UP_PORT_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports, so it is linted under a plain-port top
LINT_BUILDS += \
  $(UP_PORT_LIST):zf_up_port_lint_top: \
  $(UP_PORT_LIST):zf_up_port_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/up_port.f:zf_up_port

# The testbench runs at 128 sets to keep the build small
$(UP_PORT_BIN): $(UP_PORT_LIST) rtl/up_port.f $(UP_PORT_CPP) \
  $(shell cat $(UP_PORT_LIST) rtl/up_port.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(UP_PORT_BUILD)
	$(VERILATOR) --cc --exe --build --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
	  +define+ZF_NUM_SETS=128 -f $(UP_PORT_LIST) --top-module zf_up_port_lint_top \
	  -CFLAGS "$(CXXFLAGS)" -Mdir $(UP_PORT_BUILD)/obj -o zf_up_port_tb \
	  -MAKEFLAGS "$(UP_PORT_VERILATOR_MAKE)" \
	  $(addprefix $(CURDIR)/,$(UP_PORT_CPP)) > $(UP_PORT_BUILD)/build.log 2>&1 \
	  || { tail -30 $(UP_PORT_BUILD)/build.log; exit 1; }

.PHONY: up-port-tb-bin test-up_port
up-port-tb-bin: $(UP_PORT_BIN)

# A run that stops before its result line counts as one failure
test-up_port:
	@mkdir -p $(UP_PORT_BUILD)
	@echo "up_port: building the unit testbench"
	@if ! $(MAKE) --no-print-directory up-port-tb-bin; then \
	  echo "FAIL: up_port_build"; echo "up_port: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "up_port: running with seed $(UP_PORT_SEED)"
	@timeout 120 $(UP_PORT_BIN) $(UP_PORT_SEED) > $(UP_PORT_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(UP_PORT_BUILD)/unit.log; \
	if ! grep -qE '^up_port: [0-9]+ passed, [0-9]+ failed$$' $(UP_PORT_BUILD)/unit.log; then \
	  echo "FAIL: up_port_run (exit code $$status)"; echo "up_port: 0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	exit $$status

TEST_TARGETS += test-up_port
