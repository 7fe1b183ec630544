# SECDED, RAM wrapper and clock gate tests

PRIM_BUILD := $(BUILD)/primitives
PRIM_TESTS := secded ram clock_gate
PRIM_SOURCES := rtl/common.f rtl/common_checkers.f dv/macros.f $(wildcard rtl/pkg/*.sv) \
  $(wildcard rtl/common/*.sv) $(wildcard dv/macros/*.sv)
PRIM_VFLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -j $(JOBS) -MAKEFLAGS "CXX=$(CXX) OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
PRIM_RUN_FLAGS := +verilator+seed+1 +verilator+rand+reset+2

LINT_BUILDS += \
  dv/unit/ram/zf_ram_shapes.f:zf_ram_shapes: \
  dv/unit/ram/zf_ram_shapes.f:zf_ram_shapes:+define+ZF_NUM_SETS=128

# Build one testbench: $(1) test name, $(2) top module
define PRIM_TB_RULE
$(PRIM_BUILD)/$(1)/V$(2): dv/unit/$(1)/$(2).f $(wildcard dv/unit/$(1)/*.sv) $(PRIM_SOURCES)
	@mkdir -p $(PRIM_BUILD)/$(1)
	@rm -f $$@
	@echo "primitives: building $(2)"
	@$(VERILATOR) $(PRIM_VFLAGS) -f dv/unit/$(1)/$(2).f --top-module $(2) \
	  -Mdir $(PRIM_BUILD)/$(1) > $(PRIM_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -30 $(PRIM_BUILD)/$(1)/build.log; exit 1; }
endef

$(eval $(call PRIM_TB_RULE,secded,zf_secded_tb))
$(eval $(call PRIM_TB_RULE,ram,zf_ram_tb))
$(eval $(call PRIM_TB_RULE,clock_gate,zf_clock_gate_tb))

PRIM_BINS := $(PRIM_BUILD)/secded/Vzf_secded_tb $(PRIM_BUILD)/ram/Vzf_ram_tb \
  $(PRIM_BUILD)/clock_gate/Vzf_clock_gate_tb

.PHONY: primitives-bins test-primitives

primitives-bins: $(PRIM_BINS)

# Run every testbench and add up its counts; one that cannot build or run counts as failed
test-primitives:
	@mkdir -p $(PRIM_BUILD)
	@$(MAKE) --no-print-directory -k -j 3 primitives-bins; \
	passed=0; failed=0; \
	for test in $(PRIM_TESTS); do \
	  bin=$(PRIM_BUILD)/$$test/Vzf_$${test}_tb; log=$(PRIM_BUILD)/$$test/run.log; \
	  if [ ! -x $$bin ]; then \
	    echo "FAIL: primitives_$$test (build failed, see $(PRIM_BUILD)/$$test/build.log)"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  echo "primitives: running $$test"; \
	  timeout 120 $$bin $(PRIM_RUN_FLAGS) > $$log 2>&1; status=$$?; \
	  grep -vE '^- |passed, [0-9]+ failed$$' $$log; \
	  line=$$(grep -E "^primitives $$test: [0-9]+ passed, [0-9]+ failed$$" $$log | tail -1); \
	  if [ -n "$$line" ] && [ $$status -eq 0 ]; then \
	    echo "$$line"; \
	    set -- $$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\1 \2/'); \
	    passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
	  else \
	    echo "FAIL: primitives_$$test (exit code $$status, see $$log)"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "primitives: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

TEST_TARGETS += test-primitives
