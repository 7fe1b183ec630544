# Upstream port lint builds and unit testbench

UP_PORT_BUILD := $(BUILD)/up_port
UP_PORT_DIR := dv/unit/up_port
UP_PORT_LIST := $(UP_PORT_DIR)/zf_up_port_lint.f
UP_PORT_VARIANTS := c u
UP_PORT_BINS := $(foreach v,$(UP_PORT_VARIANTS),$(UP_PORT_BUILD)/obj_$(v)/zf_up_port_tb)
UP_PORT_CPP := $(UP_PORT_DIR)/up_port_tb.cpp
UP_PORT_SEED ?= 1
UP_PORT_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
UP_PORT_DEFINES_c := +define+ZF_VARIANT=0
UP_PORT_DEFINES_u := +define+ZF_VARIANT=1
UP_PORT_CFLAGS_c :=
UP_PORT_CFLAGS_u := -DZF_TB_VARIANT_U

# The unit has interface ports, so it is linted under a plain-port top
LINT_BUILDS += \
  $(UP_PORT_LIST):zf_up_port_lint_top: \
  $(UP_PORT_LIST):zf_up_port_lint_top:+define+ZF_NUM_SETS=128 \
  $(UP_PORT_LIST):zf_up_port_lint_top:+define+ZF_VARIANT=1

ELAB_BUILDS += rtl/up_port.f:zf_up_port

# The testbench runs at 128 sets to keep the build small, once per variant
$(UP_PORT_BUILD)/obj_%/zf_up_port_tb: $(UP_PORT_LIST) rtl/up_port.f $(UP_PORT_CPP) \
  $(shell cat $(UP_PORT_LIST) rtl/up_port.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(UP_PORT_BUILD)
	$(VERILATOR) --cc --exe --build --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
	  +define+ZF_NUM_SETS=128 $(UP_PORT_DEFINES_$*) -f $(UP_PORT_LIST) \
	  --top-module zf_up_port_lint_top \
	  -CFLAGS "$(CXXFLAGS) $(UP_PORT_CFLAGS_$*)" -Mdir $(UP_PORT_BUILD)/obj_$* -o zf_up_port_tb \
	  -MAKEFLAGS "$(UP_PORT_VERILATOR_MAKE)" \
	  $(addprefix $(CURDIR)/,$(UP_PORT_CPP)) > $(UP_PORT_BUILD)/build_$*.log 2>&1 \
	  || { tail -30 $(UP_PORT_BUILD)/build_$*.log; exit 1; }

.PHONY: up-port-tb-bin test-up_port
up-port-tb-bin: $(UP_PORT_BINS)

# A run that stops before its result line counts as one failure
test-up_port:
	@mkdir -p $(UP_PORT_BUILD)
	@echo "up_port: building the unit testbench, variants C and U"
	@if ! $(MAKE) --no-print-directory up-port-tb-bin; then \
	  echo "FAIL: up_port_build"; echo "up_port: 0 passed, 1 failed"; exit 1; \
	fi
	@passed=0; failed=0; status=0; \
	for variant in $(UP_PORT_VARIANTS); do \
	  log=$(UP_PORT_BUILD)/unit_$$variant.log; \
	  echo "up_port: running variant $$variant with seed $(UP_PORT_SEED)"; \
	  timeout 120 $(UP_PORT_BUILD)/obj_$$variant/zf_up_port_tb $(UP_PORT_SEED) > $$log 2>&1; \
	  rc=$$?; cat $$log; \
	  line=$$(grep -E '^up_port variant [CU]: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: up_port_run_$$variant (exit code $$rc)"; failed=$$((failed + 1)); status=1; \
	    continue; \
	  fi; \
	  passed=$$((passed + $$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed.*/\1/'))); \
	  failed=$$((failed + $$(echo "$$line" | sed -E 's/.* ([0-9]+) failed$$/\1/'))); \
	  if [ $$rc -ne 0 ]; then \
	    status=1; \
	    if ! grep -q '^FAIL: ' $$log; then \
	      echo "FAIL: up_port_run_$$variant (exit code $$rc)"; failed=$$((failed + 1)); \
	    fi; \
	  fi; \
	done; \
	echo "up_port: $$passed passed, $$failed failed"; \
	exit $$status

TEST_TARGETS += test-up_port
