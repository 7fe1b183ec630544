# Top-level suite at full size

TOP_FULL_BUILD := $(BUILD)/top_full
TOP_FULL_SETS := 1024
TOP_FULL_C_BIN := $(TOP_FULL_BUILD)/c/zf_top_tests
TOP_FULL_CASES ?= c_decompression_share_full
TOP_FULL_TIMEOUT ?= 1800

$(TOP_FULL_C_BIN): $(TOP_RTL_C) $(TOP_TESTS_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_c.f,0,$@,$(TOP_FULL_SETS))

.PHONY: top-full-c-bin test-top-full
top-full-c-bin: $(TOP_FULL_C_BIN)

# Variant C at 1,024 sets runs the measurements that need the whole array. A
# failed build or a run without its result line counts as one failed case.
test-top-full:
	@mkdir -p $(TOP_FULL_BUILD)
	@echo "top-full: building variant C at $(TOP_FULL_SETS) sets"
	@if ! $(MAKE) --no-print-directory $(TOP_MAKE_JOBS) top-full-c-bin > $(TOP_FULL_BUILD)/build.log 2>&1; then \
	  tail -40 $(TOP_FULL_BUILD)/build.log; \
	  echo "FAIL: top_full_build_c"; echo "top_full_c: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top-full: running $(TOP_FULL_CASES)"
	@ZF_TOP_OUT=$(TOP_FULL_BUILD) timeout -k 30 $(TOP_FULL_TIMEOUT) $(TOP_FULL_C_BIN) \
	  +test=$(TOP_FULL_CASES) 2>&1 | tee $(TOP_FULL_BUILD)/run_c.log; \
	rc=$${PIPESTATUS[0]}; \
	if ! grep -qE '^top_c: [0-9]+ passed, [0-9]+ failed$$' $(TOP_FULL_BUILD)/run_c.log; then \
	  echo "FAIL: top_full_run_c (exit code $$rc)"; echo "top_full_c: 0 passed, 1 failed"; exit 1; \
	fi; \
	exit $$rc

TEST_TARGETS += test-top-full
