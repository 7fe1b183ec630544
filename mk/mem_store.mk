# Memory-side store lint builds and unit testbench

MEM_STORE_BUILD := $(BUILD)/mem_store
MEM_STORE_DIR := dv/unit/mem_store
MEM_STORE_LIST := $(MEM_STORE_DIR)/zf_mem_store_lint.f
MEM_STORE_BIN := $(MEM_STORE_BUILD)/obj/zf_mem_store_tb
MEM_STORE_CPP := $(MEM_STORE_DIR)/mem_store_tb.cpp \
  dv/harness/zf_bench.cpp dv/harness/zf_dram.cpp dv/harness/zf_errors.cpp \
  dv/harness/zf_flat_memory.cpp dv/harness/zf_u_decoder.cpp dv/cpp/codec/zf_codec.cpp
MEM_STORE_PROBE := $(MEM_STORE_DIR)/zf_mem_store_gate_probe.sv
MEM_STORE_INCLUDES := -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/cpp/codec -I$(CURDIR)/sw
MEM_STORE_JOBS ?= 4
MEM_STORE_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports, so it is linted under a plain-port top. The
# lint list sets ZF_VARIANT=1.
LINT_BUILDS += \
  $(MEM_STORE_LIST):zf_mem_store_lint_top: \
  $(MEM_STORE_LIST):zf_mem_store_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/mem_store.f:zf_mem_store

$(MEM_STORE_BIN): $(MEM_STORE_LIST) rtl/mem_store.f $(MEM_STORE_CPP) $(MEM_STORE_PROBE) \
  $(shell cat $(MEM_STORE_LIST) rtl/mem_store.f 2>/dev/null | grep -E '\.s?v$$') \
  $(wildcard dv/harness/*.h)
	@mkdir -p $(MEM_STORE_BUILD)
	$(VERILATOR) --cc --exe --build --assert -j $(MEM_STORE_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -f $(MEM_STORE_LIST) $(MEM_STORE_PROBE) --top-module zf_mem_store_lint_top \
	  -CFLAGS "$(CXXFLAGS) $(MEM_STORE_INCLUDES)" \
	  -Mdir $(MEM_STORE_BUILD)/obj -o zf_mem_store_tb \
	  -MAKEFLAGS "$(MEM_STORE_VERILATOR_MAKE)" \
	  $(addprefix $(CURDIR)/,$(MEM_STORE_CPP)) > $(MEM_STORE_BUILD)/build.log 2>&1 \
	  || { tail -30 $(MEM_STORE_BUILD)/build.log; exit 1; }

.PHONY: mem-store-tb-bin test-mem_store
mem-store-tb-bin: $(MEM_STORE_BIN)

# The rate cases run in processes of their own, so that their figures do not
# depend on the cases before. A part that stops before its result line counts
# as one failure.
MEM_STORE_PARTS := hitrate writerate writemiss rate stream functional

test-mem_store:
	@mkdir -p $(MEM_STORE_BUILD)
	@echo "mem_store: building the unit testbench"
	@if ! $(MAKE) --no-print-directory mem-store-tb-bin; then \
	  echo "FAIL: mem_store_build"; echo "mem_store: 0 passed, 1 failed"; exit 1; \
	fi
	@passed=0; failed=0; \
	for part in $(MEM_STORE_PARTS); do \
	  echo "mem_store: running $$part"; \
	  log=$(MEM_STORE_BUILD)/unit_$$part.log; \
	  ZF_CASE=$$part timeout 300 $(MEM_STORE_BIN) > $$log 2>&1; \
	  status=$$?; grep -v '^mem_store: [0-9]* passed, [0-9]* failed$$' $$log; \
	  line=$$(grep -E '^mem_store: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: mem_store_$$part (exit code $$status)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  passed=$$((passed + $$(echo "$$line" | awk '{print $$2}'))); \
	  failed=$$((failed + $$(echo "$$line" | awk '{print $$4}'))); \
	  if [ $$status -ne 0 ] && [ "$$(echo "$$line" | awk '{print $$4}')" = 0 ]; then \
	    echo "FAIL: mem_store_$$part (exit code $$status)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "mem_store: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-mem_store
