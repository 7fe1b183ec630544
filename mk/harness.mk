# Testbench harness and its self-test

HARNESS_BUILD := $(BUILD)/harness
HARNESS_DIR := dv/harness
# Sources and include flags for any Verilated top-level test that links the harness
HARNESS_CPP := $(wildcard $(HARNESS_DIR)/*.cpp) dv/cpp/codec/zf_codec.cpp
HARNESS_HDR := $(wildcard $(HARNESS_DIR)/*.h) dv/cpp/codec/zf_codec.h sw/zf_slice_regs.h
HARNESS_INCLUDES := -I$(CURDIR)/$(HARNESS_DIR) -I$(CURDIR)/dv/cpp/codec -I$(CURDIR)/sw

HARNESS_SELFTEST_DIR := $(HARNESS_DIR)/selftest
HARNESS_SELFTEST_CPP := $(wildcard $(HARNESS_SELFTEST_DIR)/*.cpp)
HARNESS_SELFTEST_SV := $(HARNESS_SELFTEST_DIR)/zf_selftest_port_wires.sv
HARNESS_BIN := $(HARNESS_BUILD)/obj/zf_harness_selftest
HARNESS_ARGS ?=

$(HARNESS_BIN): $(HARNESS_CPP) $(HARNESS_HDR) $(HARNESS_SELFTEST_CPP) $(HARNESS_SELFTEST_SV) \
  $(wildcard $(HARNESS_SELFTEST_DIR)/*.h)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) --cc --exe --build -j 0 -Wall --top-module zf_selftest_port_wires \
	  -Mdir $(HARNESS_BUILD)/obj -CFLAGS "$(CXXFLAGS) -Wall $(HARNESS_INCLUDES)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" \
	  $(HARNESS_SELFTEST_SV) $(addprefix $(CURDIR)/,$(HARNESS_CPP) $(HARNESS_SELFTEST_CPP)) \
	  -o zf_harness_selftest

.PHONY: harness-selftest-bin test-harness
harness-selftest-bin: $(HARNESS_BIN)

# A build failure or a run without its result line counts as a failed case
test-harness:
	@mkdir -p $(HARNESS_BUILD)
	@echo "harness: building the self-test"
	@if ! $(MAKE) --no-print-directory harness-selftest-bin > $(HARNESS_BUILD)/build.log 2>&1; then \
	  tail -30 $(HARNESS_BUILD)/build.log; \
	  echo "FAIL: harness_build"; echo "harness: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "harness: running the self-test"
	@timeout 300 $(HARNESS_BIN) $(HARNESS_ARGS) 2>&1 | tee $(HARNESS_BUILD)/selftest.log; \
	rc=$${PIPESTATUS[0]}; \
	if ! grep -qE '^harness: [0-9]+ passed, [0-9]+ failed$$' $(HARNESS_BUILD)/selftest.log; then \
	  echo "FAIL: harness_run (exit code $$rc)"; echo "harness: 0 passed, 1 failed"; exit 1; \
	fi; \
	exit $$rc

TEST_TARGETS += test-harness
