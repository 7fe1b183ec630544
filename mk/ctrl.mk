# Control unit

CTRL_BUILD := $(BUILD)/ctrl
CTRL_TB_LIST := dv/unit/ctrl/zf_ctrl_tb.f
CTRL_TEST_SETS := 128
CTRL_VARIANTS := c:0 u:1
CTRL_LINT_CONFIGS := 1024:0 1024:1 128:0 128:1
CTRL_SEED ?= 1
CTRL_JOBS ?= 4
CTRL_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports, so the testbench stands in as the lint top
LINT_BUILDS += \
	$(CTRL_TB_LIST):zf_ctrl_tb: \
	$(CTRL_TB_LIST):zf_ctrl_tb:+define+ZF_VARIANT=1 \
	$(CTRL_TB_LIST):zf_ctrl_tb:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/ctrl.f:zf_ctrl

TEST_TARGETS += test-ctrl

# Build both variants side by side, run each, add up their counts
.PHONY: test-ctrl
test-ctrl:
	@mkdir -p $(CTRL_BUILD); \
	echo "ctrl: building the testbench, variants C and U at $(CTRL_TEST_SETS) sets"; \
	for config in $(CTRL_VARIANTS); do \
		name=$${config%%:*}; variant=$${config#*:}; \
		( $(VERILATOR) --binary --timing --assert -j $(CTRL_JOBS) -Wno-fatal \
			+define+ZF_NUM_SETS=$(CTRL_TEST_SETS) +define+ZF_VARIANT=$$variant \
			-f $(CTRL_TB_LIST) --top-module zf_ctrl_tb \
			-Mdir $(CTRL_BUILD)/obj_$$name -o zf_ctrl_tb \
			-MAKEFLAGS "$(CTRL_VERILATOR_MAKE)" > $(CTRL_BUILD)/build_$$name.log 2>&1; \
		  echo $$? > $(CTRL_BUILD)/build_$$name.rc ) & \
	done; \
	wait; \
	passed=0; failed=0; \
	for config in $(CTRL_VARIANTS); do \
		name=$${config%%:*}; log=$(CTRL_BUILD)/run_$$name.log; \
		if [ "$$(cat $(CTRL_BUILD)/build_$$name.rc)" != 0 ]; then \
			failed=$$((failed + 1)); echo "FAIL: $${name}_build (see $(CTRL_BUILD)/build_$$name.log)"; \
			continue; \
		fi; \
		echo "ctrl: running variant $$name"; \
		timeout 120 $(CTRL_BUILD)/obj_$$name/zf_ctrl_tb +verilator+seed+$(CTRL_SEED) > $$log 2>&1; \
		status=$$?; \
		grep -E "^(FAIL: |ctrl: .*: )" $$log; \
		line=$$(grep -E "^ctrl variant [CU]: [0-9]+ passed, [0-9]+ failed$$" $$log | tail -1); \
		if [ -n "$$line" ]; then \
			echo "$$line"; \
			passed=$$((passed + $$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed.*/\1/'))); \
			failed=$$((failed + $$(echo "$$line" | sed -E 's/.* ([0-9]+) failed$$/\1/'))); \
		fi; \
		if grep -q "Assertion failed" $$log || [ -z "$$line" ] \
			|| { [ $$status -ne 0 ] && ! grep -q "^FAIL: " $$log; }; then \
			failed=$$((failed + 1)); echo "FAIL: $${name}_run (see $$log)"; \
			grep -m 3 "Assertion failed" $$log; \
		fi; \
	done; \
	echo "ctrl: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Verilator -Wall and slang on every size and variant
.PHONY: lint-ctrl
lint-ctrl:
	@passed=0; failed=0; \
	for config in $(CTRL_LINT_CONFIGS); do \
		sets=$${config%%:*}; variant=$${config#*:}; \
		defines="+define+ZF_NUM_SETS=$$sets +define+ZF_VARIANT=$$variant"; \
		echo "ctrl lint: $$sets sets, variant $$variant"; \
		if $(VERILATOR) --lint-only --quiet -Wall $$defines \
			-f $(CTRL_TB_LIST) --top-module zf_ctrl_tb \
			&& $(SLANG) --quiet -DZF_NUM_SETS=$$sets -DZF_VARIANT=$$variant \
			-f $(CTRL_TB_LIST) --top zf_ctrl_tb \
			&& $(SLANG) --quiet --allow-toplevel-iface-ports -DZF_NUM_SETS=$$sets \
			-DZF_VARIANT=$$variant -f rtl/ctrl.f --top zf_ctrl; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); echo "FAIL: ctrl_lint_$${sets}_$$variant"; \
		fi; \
	done; \
	echo "ctrl lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
