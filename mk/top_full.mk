# Top-level suite at full size

TOP_FULL_BUILD := $(BUILD)/top_full
TOP_FULL_SETS := 1024
TOP_FULL_C_BIN := $(TOP_FULL_BUILD)/c/zf_top_tests
TOP_FULL_U_BIN := $(TOP_FULL_BUILD)/u/zf_top_tests
TOP_FULL_CASES_C ?= c_decompression_share_full,c_decompression_share_skewed_full,c_idle_after_dirty_sets_full
TOP_FULL_CASES_U ?= u_decompression_share_skewed_full
TOP_FULL_TIMEOUT ?= 3600

$(TOP_FULL_C_BIN): $(TOP_RTL_C) $(TOP_TESTS_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_c.f,0,$@,$(TOP_FULL_SETS))

$(TOP_FULL_U_BIN): rtl/zf_slice_u.f $(TOP_RTL_C) $(TOP_TESTS_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_u.f,1,$@,$(TOP_FULL_SETS))

.PHONY: top-full-c-bin top-full-u-bin test-top-full
top-full-c-bin: $(TOP_FULL_C_BIN)
top-full-u-bin: $(TOP_FULL_U_BIN)

# Both variants at 1,024 sets run the measurements that need the whole
# array, one process per variant, side by side. A failed build or a run
# without its result line counts as one failed case.
test-top-full:
	@mkdir -p $(TOP_FULL_BUILD)
	@echo "top-full: building variants C and U at $(TOP_FULL_SETS) sets"
	@failed=0; \
	for variant in c u; do \
	  if ! $(MAKE) --no-print-directory $(TOP_MAKE_JOBS) top-full-$$variant-bin \
	    > $(TOP_FULL_BUILD)/build_$$variant.log 2>&1; then \
	    tail -40 $(TOP_FULL_BUILD)/build_$$variant.log; \
	    echo "FAIL: top_full_build_$$variant"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "top_full: 0 passed, $$failed failed"; exit 1; }
	@echo "top-full: running $(TOP_FULL_CASES_C) and $(TOP_FULL_CASES_U)"
	@ZF_TOP_OUT=$(TOP_FULL_BUILD) timeout -k 30 $(TOP_FULL_TIMEOUT) $(TOP_FULL_C_BIN) \
	  +test=$(TOP_FULL_CASES_C) > $(TOP_FULL_BUILD)/run_c.log 2>&1 & \
	ZF_TOP_OUT=$(TOP_FULL_BUILD) timeout -k 30 $(TOP_FULL_TIMEOUT) $(TOP_FULL_U_BIN) \
	  +test=$(TOP_FULL_CASES_U) > $(TOP_FULL_BUILD)/run_u.log 2>&1 & \
	wait; \
	passed=0; failed=0; \
	for variant in c u; do \
	  cat $(TOP_FULL_BUILD)/run_$$variant.log; \
	  line=$$(grep -E "^top_$$variant: [0-9]+ passed, [0-9]+ failed$$" $(TOP_FULL_BUILD)/run_$$variant.log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: top_full_run_$$variant (no result line)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  set -- $${line//,/}; passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	echo "top_full: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-top-full
