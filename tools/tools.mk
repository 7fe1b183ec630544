# Team tool commands for the make targets

GATESYN ?= gatesyn
POPPY ?= poppy

# Macro models are trusted declarations for the synthesis lint
ELAB_OURS := $(foreach file,$(wildcard dv/macros/*.sv),--ours $(file))

.PHONY: elab

# Synthesis lint: no latch, loop, undriven or multiply driven net
elab:
	@command -v $(GATESYN) >/dev/null || { echo "elab: $(GATESYN) not found"; exit 1; }
	@set -e; for entry in $(ELAB_BUILDS); do \
	  IFS=: read -r list top <<< "$$entry"; \
	  echo "elab: $$list --top $$top"; \
	  blackbox=""; cat $$list $$(sed -n 's/^-f *//p' $$list) | grep -q zf_clock_gate_cell.sv \
	    && blackbox="--blackbox zf_clock_gate_cell"; \
	  $(GATESYN) lint --top $$top --rules chip --no-latches $$blackbox $(ELAB_OURS) -f $$list; \
	done
	@echo "elab: clean"

# Four-state simulation of the SystemVerilog unit testbenches: file list, top
# and one extra define or plusarg. The C++ harness testbenches run under
# Verilator only.
SIM_BUILD := $(BUILD)/sim
SIM_DEFINES := +define+ZF_NUM_SETS=128
SIM_TESTBENCHES := \
  dv/unit/secded/zf_secded_tb.f:zf_secded_tb: \
  dv/unit/ram/zf_ram_tb.f:zf_ram_tb: \
  dv/unit/clock_gate/zf_clock_gate_tb.f:zf_clock_gate_tb: \
  dv/unit/ctrl/zf_ctrl_tb.f:zf_ctrl_tb: \
  dv/unit/ctrl/zf_ctrl_tb.f:zf_ctrl_tb:+define+ZF_VARIANT=1 \
  dv/unit/data_array/zf_data_array_tb.f:zf_data_array_tb: \
  dv/unit/alloc/zf_alloc_tb.f:zf_alloc_tb: \
  dv/unit/recomp/zf_recomp_tb.f:zf_recomp_tb: \
  dv/unit/miss/zf_miss_tb.f:zf_miss_tb: \
  dv/unit/miss/zf_miss_tb.f:zf_miss_tb:+define+ZF_VARIANT=1

TEST_TARGETS += test-sim

.PHONY: test-sim

# Run each testbench under Poppy and add up its result line
test-sim:
	@command -v $(POPPY) >/dev/null || { echo "FAIL: sim_tool_missing"; echo "sim: 0 passed, 1 failed"; exit 1; }
	@mkdir -p $(SIM_BUILD); passed=0; failed=0; \
	for entry in $(SIM_TESTBENCHES); do \
	  IFS=: read -r list top extra <<< "$$entry"; \
	  log=$(SIM_BUILD)/$$top$${extra:+_u}.log; \
	  echo "sim: $$top"; \
	  $(POPPY) sim -f $$list $(SIM_DEFINES) --top $$top --seed 1 --cache $(SIM_BUILD)/cache $$extra > $$log 2>&1; \
	  rc=$$?; \
	  line=$$(grep -oE '[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	  sed -n 's/^FAIL: *\([^ :]*\).*/FAIL: sim_\1/p' $$log; \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: sim_$$top (no result line, exit code $$rc)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  read -r p _ f _ <<< "$${line//,/}"; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	  if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then \
	    grep -m 3 -E 'ERROR|Error' $$log; \
	    echo "FAIL: sim_$$top (exit code $$rc)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "sim: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Full-size synthesis of both variants at the slow corner, timed at the
# period of the slice's constraints
SYNTH_BUILD := $(BUILD)/synth
SYNTH_VARIANTS ?= c u
SYNTH_THREADS ?= 4
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_SDC := syn/zf_slice.sdc
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib)
ASAP7_MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))

.PHONY: synth

# Macro libraries go last, because the first library sets the time unit
synth:
	@command -v $(GATESYN) >/dev/null || { echo "synth: $(GATESYN) not found"; exit 1; }
	@[ -n "$(ASAP7_MACRO_LIBS)" ] || { echo "synth: no macro libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@set -e -o pipefail; for variant in $(SYNTH_VARIANTS); do \
	  out=$(SYNTH_BUILD)/$$variant; mkdir -p $$out; \
	  echo "synth: variant $$variant into $$out"; \
	  $(GATESYN) tools/synth.tcl zf_slice rtl/zf_slice_$$variant.f $(SYNTH_SDC) $$out $(SYNTH_THREADS) $(SYNTH_MEMORY_MAX_BITS) \
	    $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS) 2>&1 | tee $$out/synth.log; \
	done
	@echo "synth: reports in $(SYNTH_BUILD)"
	@$(MAKE) --no-print-directory synth-hold HOLD_VARIANTS="$(SYNTH_VARIANTS)"

# Top-level C++ harness of variant C built by the simulator's Verilator
# front end, with a few basic cases. The cases and their seeds are those of
# the Verilator build; the build folder is the simulator's own.
TOP_SIM_BUILD := $(BUILD)/top_sim
TOP_SIM_C_BIN := $(TOP_SIM_BUILD)/c/zf_top_tests
TOP_SIM_CASES ?= c_enable_and_reset_values c_read_after_write_same_cycle c_sixty_four_in_flight \
  c_unsupported_bursts c_per_id_order c_strobe_patterns c_reset_mid_traffic
TOP_SIM_JOBS ?= 2

# The simulator's model has no symbol table. The harness sees that
# verilated_syms.h is missing and builds the error-injection cases as cases
# that fail at once, so the sources are those of the Verilator build.
$(TOP_SIM_C_BIN): VERILATOR = $(POPPY) verilate
$(TOP_SIM_C_BIN): rtl/zf_slice_c.f $(TOP_TESTS_DEPS) \
  $(shell cat rtl/zf_slice_c.f 2>/dev/null | grep -E '\.s?v$$')
	$(call TOP_TESTS_VERILATE,rtl/zf_slice_c.f,0,$@)

.PHONY: top-sim-c-bin test-top-sim
top-sim-c-bin: $(TOP_SIM_C_BIN)

# A build failure or a case without its result line counts as failed
test-top-sim:
	@command -v $(POPPY) >/dev/null || { echo "FAIL: top_sim_tool_missing"; echo "top_sim: 0 passed, 1 failed"; exit 1; }
	@mkdir -p $(TOP_SIM_BUILD)
	@echo "top_sim: building variant C at $(TOP_TESTS_SETS) sets under the simulator"
	@if ! $(MAKE) --no-print-directory top-sim-c-bin > $(TOP_SIM_BUILD)/build.log 2>&1; then \
	  tail -30 $(TOP_SIM_BUILD)/build.log; \
	  echo "FAIL: top_sim_build"; echo "top_sim: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "top_sim: running $(words $(TOP_SIM_CASES)) cases"
	@$(TOP_TESTS_RUN) $(TOP_SIM_C_BIN) top_c $(TOP_SIM_BUILD)/cases $(TOP_SIM_JOBS) $(TOP_TESTS_TIMEOUT) \
	  $(addprefix -o ,$(TOP_SIM_CASES)) > $(TOP_SIM_BUILD)/run.log 2>&1; \
	rc=$$?; cat $(TOP_SIM_BUILD)/run.log; \
	line=$$(grep -E '^top_c: [0-9]+ passed, [0-9]+ failed$$' $(TOP_SIM_BUILD)/run.log | tail -n 1); \
	if [ -z "$$line" ]; then echo "FAIL: top_sim_run (no result line)"; echo "top_sim: 0 passed, 1 failed"; exit 1; fi; \
	set -- $${line//,/}; echo "top_sim: $$2 passed, $$4 failed"; exit $$rc

TEST_TARGETS += test-top-sim
