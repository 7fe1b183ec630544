# Interfaces and their checkers

INTF_BUILD := $(BUILD)/intf
INTF_JOBS ?= 4
INTF_TB_LIST := dv/unit/intf/zf_intf_tb.f
INTF_CONFIGS := 1024:0 1024:1 128:0 128:1
INTF_RUNS := \
	none:zf_intf_tb:"intf tb: PASS" \
	drop:u_lookup_checker.u_lookup:"valid dropped before ready" \
	change:u_lookup_checker.u_lookup:"payload changed while valid waited" \
	fence:u_fence_checker:"read done on port 0"
INTF_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

LINT_BUILDS += \
	$(INTF_TB_LIST):zf_intf_tb: \
	$(INTF_TB_LIST):zf_intf_tb:+define+ZF_VARIANT=1 \
	$(INTF_TB_LIST):zf_intf_tb:+define+ZF_NUM_SETS=128

# The legal run must pass and each fault run must stop on its own assertion
.PHONY: test-intf
test-intf:
	@mkdir -p $(INTF_BUILD); \
	passed=0; failed=0; \
	echo "intf: building testbench"; \
	if $(VERILATOR) --binary --assert -j $(INTF_JOBS) \
		-f $(INTF_TB_LIST) --top-module zf_intf_tb \
		-Mdir $(INTF_BUILD)/obj -o zf_intf_tb \
		-MAKEFLAGS "$(INTF_VERILATOR_MAKE)" > $(INTF_BUILD)/build.log 2>&1; then \
		for run in $(INTF_RUNS); do \
			fault=$${run%%:*}; expect=$${run##*:}; scope=$${run#*:}; scope=$${scope%%:*}; \
			log=$(INTF_BUILD)/$$fault.log; \
			echo "intf: run with fault $$fault"; \
			$(INTF_BUILD)/obj/zf_intf_tb +verilator+seed+1 +fault=$$fault > $$log 2>&1; \
			status=$$?; \
			if [ $$fault = none ]; then \
				grep -q "$$expect" $$log && ! grep -q "Assertion failed" $$log \
					&& [ $$status -eq 0 ]; \
			else \
				grep -F "$$scope" $$log | grep -q -F "$$expect" && [ $$status -ne 0 ]; \
			fi; \
			if [ $$? -eq 0 ]; then \
				passed=$$((passed + 1)); echo "PASS: intf_$$fault"; \
			else \
				failed=$$((failed + 1)); echo "FAIL: intf_$$fault (see $$log)"; \
			fi; \
		done; \
	else \
		failed=$(words $(INTF_RUNS)); \
		echo "FAIL: intf_build (see $(INTF_BUILD)/build.log)"; \
	fi; \
	echo "intf: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-intf

# Verilator -Wall and slang on every size and variant, with the testbench as top
.PHONY: lint-intf
lint-intf:
	@passed=0; failed=0; \
	for config in $(INTF_CONFIGS); do \
		sets=$${config%%:*}; variant=$${config#*:}; \
		defines="+define+ZF_NUM_SETS=$$sets +define+ZF_VARIANT=$$variant"; \
		echo "intf lint: $$sets sets, variant $$variant"; \
		if $(VERILATOR) --lint-only --quiet -Wall $$defines \
			-f $(INTF_TB_LIST) --top-module zf_intf_tb \
			&& $(SLANG) --quiet $$defines -f $(INTF_TB_LIST) --top zf_intf_tb; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); echo "FAIL: intf_lint_$${sets}_$$variant"; \
		fi; \
	done; \
	echo "intf lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
