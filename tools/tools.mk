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

# Memory-side store alone under its plain-port top, for the unit's timing.
# The list leaves out the store's checkers and binds, as the slice lists do;
# the top instantiates the interface checkers, which hold only assertions.
SYNTH_STORE_BUILD := $(SYNTH_BUILD)/mem_store
SYNTH_STORE_CHECKERS := rtl/intf/zf_handshake_checker.sv rtl/intf/zf_xfer_if_checker.sv \
  rtl/intf/zf_ctrl_if_checker.sv rtl/intf/zf_maint_if_checker.sv

.PHONY: synth-mem_store

synth-mem_store:
	@command -v $(GATESYN) >/dev/null || { echo "synth: $(GATESYN) not found"; exit 1; }
	@mkdir -p $(SYNTH_STORE_BUILD)
	@{ echo '+define+ZF_VARIANT=1'; grep -v -e _checker -e _binds rtl/mem_store.f; \
	  for file in $(SYNTH_STORE_CHECKERS) dv/unit/mem_store/zf_mem_store_lint_top.sv; do echo $$file; done; \
	} > $(SYNTH_STORE_BUILD)/files.f
	@echo "synth: memory-side store into $(SYNTH_STORE_BUILD)"
	@set -o pipefail; $(GATESYN) tools/synth.tcl zf_mem_store_lint_top $(SYNTH_STORE_BUILD)/files.f $(SYNTH_SDC) \
	  $(SYNTH_STORE_BUILD) $(SYNTH_THREADS) $(SYNTH_MEMORY_MAX_BITS) $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS) \
	  > $(SYNTH_STORE_BUILD)/synth.log 2>&1 || { tail -20 $(SYNTH_STORE_BUILD)/synth.log; exit 1; }
	@grep -E 'FLOW-040' $(SYNTH_STORE_BUILD)/synth.log || { echo "synth: no timing estimate in the log"; exit 1; }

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

# Layout of the 128-set build: synthesis with the stages for the
# equivalence check, the stock OpenROAD flow run by the router, and the
# sign-off figures of both corners
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow
PNR_BUILD := $(BUILD)/pnr
PNR_VARIANTS ?= c u
PNR_SETS ?= 128
PNR_THREADS ?= 2
PNR_CORES ?= 4
PNR_CONFIG := syn/pnr/config.mk
pnr_dir = $(PNR_BUILD)/$(1)
pnr_flow_dir = $(PNR_BUILD)/$(1)/flow
pnr_results = $(PNR_BUILD)/$(1)/flow/results/asap7/zf_slice_$(1)/base
pnr_reports = $(PNR_BUILD)/$(1)/flow/reports/asap7/zf_slice_$(1)/base
pnr_logs = $(PNR_BUILD)/$(1)/flow/logs/asap7/zf_slice_$(1)/base

.PHONY: pnr pnr-whole

# The slice at 128 sets is far past the 40,000 cells up to which a block is
# laid out whole, so each variant is laid out block by block: synthesis with
# the units kept, the block plan, then every block of the plan. Any failed
# step or block fails the target.
pnr:
	@passed=0; failed=0; \
	for variant in $(PNR_VARIANTS); do \
	  if $(MAKE) --no-print-directory pnr-units-synth-$$variant pnr-plan-$$variant pnr-blocks-$$variant; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL: pnr_$$variant"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "pnr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The whole slice in one layout, from the flat netlist
pnr-whole:
	@passed=0; failed=0; \
	for variant in $(PNR_VARIANTS); do \
	  if $(MAKE) --no-print-directory pnr-synth-$$variant pnr-flow-$$variant pnr-report-$$variant; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL: pnr_whole_$$variant"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "pnr_whole: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

pnr-synth-%:
	@command -v $(GATESYN) >/dev/null || { echo "pnr: $(GATESYN) not found"; exit 1; }
	@rm -rf $(call pnr_dir,$*)/synth; mkdir -p $(call pnr_dir,$*)/synth
	@printf '+define+ZF_NUM_SETS=$(PNR_SETS)\n-f rtl/zf_slice_$*.f\n' > $(call pnr_dir,$*)/files.f
	@echo "pnr: synthesizing variant $* at $(PNR_SETS) sets into $(call pnr_dir,$*)/synth"
	@start=$$(date +%s); \
	SYNTH_STAGES_DIR=$(call pnr_dir,$*)/synth/stages \
	  $(GATESYN) tools/synth.tcl zf_slice $(call pnr_dir,$*)/files.f $(SYNTH_SDC) $(call pnr_dir,$*)/synth \
	  $(PNR_THREADS) $(SYNTH_MEMORY_MAX_BITS) $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS) \
	  > $(call pnr_dir,$*)/synth/synth.log 2>&1 || { tail -20 $(call pnr_dir,$*)/synth/synth.log; exit 1; }; \
	echo "pnr: synthesis took $$(( $$(date +%s) - start )) s"; \
	sed -n 's/^\(cells\|registers\|area\|worst slack\) /pnr: synthesized \1 /p' $(call pnr_dir,$*)/synth/zf_slice.results.rpt

# The flow starts from a clean folder, so no stage of an older run is reused
pnr-flow-%:
	@command -v $(LAYPNR) >/dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	@[ -f $(call pnr_dir,$*)/synth/zf_slice.v ] || { echo "pnr: no netlist, run make pnr-synth-$* first"; exit 1; }
	@rm -rf $(call pnr_flow_dir,$*); mkdir -p $(call pnr_flow_dir,$*)
	@echo "pnr: laying out variant $* in $(call pnr_flow_dir,$*), log in flow.log"
	@start=$$(date +%s); \
	cd $(call pnr_flow_dir,$*) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	  make -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  ZF_VARIANT=$* SYNTH_NETLIST_FILES=$(abspath $(call pnr_dir,$*)/synth/zf_slice.v) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1; \
	rc=$$?; echo "pnr: flow took $$(( $$(date +%s) - start )) s, exit code $$rc"; \
	[ $$rc -eq 0 ] || { tail -20 flow.log; exit 1; }

pnr-report-%:
	@scripts/pnr_report.py pnr_$* $(call pnr_reports,$*) $(call pnr_logs,$*)

# Block by block. pnr-units-synth-<variant> synthesizes the slice once with
# every module of PNR_UNITS and PNR_SUBUNITS kept in place as a module of its
# own, with the ports of its text; an interface port becomes one port per
# signal, named \lookup.req_valid and so on. pnr-plan-<variant> splits the
# slice into blocks: a kept module of up to PNR_LIMIT cells is one block,
# and a larger one is split into its kept children and its glue, the module
# without them, whose ports include the children's pins. A block with the
# same netlist as one already planned is laid out once. pnr-blocks-<variant>
# lays out every planned block alone with the same configuration and
# constraints, PNR_JOBS at a time, and reads its figures.
PNR_UNITS ?= zf_ctrl zf_recomp zf_alloc zf_repl zf_miss zf_slice_down zf_data_array zf_tag_pipe \
  zf_up_port
PNR_SUBUNITS ?= zf_up_port_table zf_up_port_wdata zf_up_port_rdata \
  zf_tag_pipe_issue zf_tag_pipe_set_ram zf_tag_pipe_ptr_ram zf_tag_pipe_walker zf_tag_pipe_search \
  zf_tag_pipe_write zf_tag_pipe_queues zf_tag_pipe_data zf_tag_pipe_fifo zf_tag_pipe_link_ram \
  zf_alloc_resv zf_alloc_fence zf_alloc_segs zf_alloc_nodes zf_alloc_stack zf_alloc_errlog \
  zf_miss_cam zf_miss_mshr zf_miss_walk zf_miss_finish zf_miss_install zf_miss_fill zf_miss_wb \
  zf_miss_wb_codec \
  zf_data_array_lane zf_data_array_bank \
  zf_repl_seq zf_repl_search zf_repl_pending zf_repl_lists zf_repl_tags
PNR_SUBUNITS_c ?= zf_miss_down_c
PNR_SUBUNITS_u ?= zf_mem_store zf_mem_store_axi zf_mem_store_clear zf_mem_store_events \
  zf_mem_store_heapq zf_mem_store_mdcache zf_mem_store_pipe zf_mem_store_runs zf_mem_store_slots
PNR_LIMIT ?= 40000
PNR_WHOLE ?= zf_data_array zf_tag_pipe zf_miss zf_up_port
PNR_JOBS ?= 2
pnr_unit_dir = $(PNR_BUILD)/$(1)/units
pnr_block_dir = $(PNR_BUILD)/$(1)/units/blocks

pnr-units-synth-%:
	@command -v $(GATESYN) >/dev/null || { echo "pnr: $(GATESYN) not found"; exit 1; }
	@rm -rf $(call pnr_unit_dir,$*)/synth; mkdir -p $(call pnr_unit_dir,$*)/synth
	@printf '+define+ZF_NUM_SETS=$(PNR_SETS)\n-f rtl/zf_slice_$*.f\n' > $(call pnr_unit_dir,$*)/files.f
	@echo "pnr: synthesizing variant $* at $(PNR_SETS) sets with the units kept"
	@start=$$(date +%s); \
	SYNTH_STAGES_DIR=$(call pnr_unit_dir,$*)/synth/stages SYNTH_KEEP_MODULES="$(PNR_UNITS) $(PNR_SUBUNITS) $(PNR_SUBUNITS_$*)" \
	  $(GATESYN) tools/synth.tcl zf_slice $(call pnr_unit_dir,$*)/files.f $(SYNTH_SDC) $(call pnr_unit_dir,$*)/synth \
	  $(PNR_THREADS) $(SYNTH_MEMORY_MAX_BITS) $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS) \
	  > $(call pnr_unit_dir,$*)/synth/synth.log 2>&1 || { tail -20 $(call pnr_unit_dir,$*)/synth/synth.log; exit 1; }; \
	echo "pnr: synthesis took $$(( $$(date +%s) - start )) s"; \
	sed -n 's/^\(cells\|registers\|area\|worst slack\) /pnr: synthesized \1 /p' $(call pnr_unit_dir,$*)/synth/zf_slice.results.rpt

pnr-plan-%:
	@[ -f $(call pnr_unit_dir,$*)/synth/zf_slice.v ] || { echo "pnr: no netlist, run make pnr-units-synth-$* first"; exit 1; }
	@rm -rf $(call pnr_block_dir,$*); mkdir -p $(call pnr_block_dir,$*)
	@scripts/pnr_blocks.py $(call pnr_unit_dir,$*)/synth/zf_slice.v zf_slice $(call pnr_block_dir,$*) \
	  --limit $(PNR_LIMIT) $(addprefix --lib ,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)) --whole $(PNR_WHOLE) \
	  | tee $(call pnr_block_dir,$*)/plan.log; exit $${PIPESTATUS[0]}

# Lay out the blocks of the plan, largest first and PNR_JOBS at a time
# (PNR_BLOCKS names a subset). A copy passes with the layout of the block
# that it copies.
pnr-blocks-%:
	@plan=$(call pnr_block_dir,$*)/plan.tsv; \
	[ -f $$plan ] || { echo "pnr: no block plan, run make pnr-plan-$* first"; exit 1; }; \
	blocks=$$(awk -F'\t' 'NR > 1 && ($$2 == "whole" || $$2 == "glue") { print $$4, $$1 }' $$plan | sort -nr | cut -d' ' -f2); \
	[ -z "$(PNR_BLOCKS)" ] || blocks="$(PNR_BLOCKS)"; \
	echo "pnr: laying out $$(echo $$blocks | wc -w) blocks of variant $*, $(PNR_JOBS) at a time"; \
	printf '%s\n' $$blocks | xargs -P $(PNR_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory pnr-block-$* PNR_BLOCK={} > $(call pnr_block_dir,$*)/{}.log 2>&1; \
	   echo "pnr: {} exit code $$?"; grep -E "^pnr_$*_{}: (PASS|FAIL)" $(call pnr_block_dir,$*)/{}.log'; \
	passed=0; failed=0; \
	while IFS='	' read -r block kind module cells macros pins area side same instances; do \
	  [ "$$block" = block ] && continue; \
	  [ -z "$(PNR_BLOCKS)" ] || case " $(PNR_BLOCKS) " in *" $$block "*) ;; *) continue;; esac; \
	  case $$kind in \
	    whole|glue) log=$(call pnr_block_dir,$*)/$$block.log ;; \
	    copy) log=$(call pnr_block_dir,$*)/$$same.log ;; \
	    *) log= ;; \
	  esac; \
	  if [ -n "$$log" ] && grep -qE "^pnr_$*_[A-Za-z0-9_]+: PASS$$" $$log 2>/dev/null; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL: pnr_$*_$$block ($$kind)"; failed=$$((failed + 1)); \
	  fi; \
	done < $$plan; \
	echo "pnr_blocks_$*: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# One block of the plan: its flow in a clean folder, then its figures. The
# databases of the stages before the last are deleted afterwards, because
# every block keeps several gigabytes of them, unless PNR_KEEP_STAGES is set.
pnr-block-%:
	@[ -n "$(PNR_BLOCK)" ] || { echo "pnr: name the block with PNR_BLOCK"; exit 1; }
	@command -v $(LAYPNR) >/dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	@dir=$(call pnr_block_dir,$*); \
	row=$$(awk -F'\t' -v block=$(PNR_BLOCK) '$$1 == block && ($$2 == "whole" || $$2 == "glue")' $$dir/plan.tsv); \
	[ -n "$$row" ] || { echo "pnr: $(PNR_BLOCK) is no block to lay out in $$dir/plan.tsv"; exit 1; }; \
	side=$$(echo "$$row" | cut -f8); [ "$$side" != "-" ] || side=; \
	rm -rf $$dir/$(PNR_BLOCK); mkdir -p $$dir/$(PNR_BLOCK); \
	echo "pnr: laying out $(PNR_BLOCK) of variant $* in $$dir/$(PNR_BLOCK)$${side:+, die $$side um}"; \
	start=$$(date +%s); \
	( cd $$dir/$(PNR_BLOCK) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	  make -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  ZF_VARIANT=$* ZF_TOP=$(PNR_BLOCK) ZF_DIE_SIDE=$$side \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_block_dir,$*))/netlists/$(PNR_BLOCK).v \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1 ); \
	rc=$$?; echo "pnr: $(PNR_BLOCK) flow took $$(( $$(date +%s) - start )) s, exit code $$rc"; \
	[ $$rc -eq 0 ] || tail -20 $$dir/$(PNR_BLOCK)/flow.log; \
	scripts/pnr_report.py pnr_$*_$(PNR_BLOCK) $$dir/$(PNR_BLOCK)/reports/asap7/$(PNR_BLOCK)_$*/base \
	  $$dir/$(PNR_BLOCK)/logs/asap7/$(PNR_BLOCK)_$*/base; report=$$?; \
	[ -n "$(PNR_KEEP_STAGES)" ] || find $$dir/$(PNR_BLOCK)/results \( -name '[1-5]_*.odb' -o -name 6_1_fill.odb \
	  -o -name route.guide \) -delete; \
	[ $$report -eq 0 ] && [ $$rc -eq 0 ]

# Equivalence of the whole routed netlist (EQUIV_NETLIST=routed) or the
# synthesized one (synth, units) with the RTL. The checker takes no input in
# its working folder and no path through a link, so it runs in the variant's
# folder with every input in a folder below. Only exit code 0 passes.
EQUIV_NETLIST ?= routed
EQUIV_WALL ?= 3600
eqcheck_netlist = $(if $(filter synth,$(EQUIV_NETLIST)),synth/zf_slice.v,$(if $(filter units,$(EQUIV_NETLIST)),units/synth/zf_slice.v,flow/results/asap7/zf_slice_$(1)/base/6_final.v))
eqcheck_stages = $(if $(filter units,$(EQUIV_NETLIST)),units/synth/stages,synth/stages)
eqcheck_libs = [$$(printf "'%s', " $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS) | sed 's/, $$//')]

# Unit by unit: each unit kept in the 128-set netlist of pnr-units-synth
# against its own module of the RTL, then the top as glue with every unit as
# a black box on both sides. Each proof has its own wall budget, so that a
# unit without an answer fails under its own name. The job names the
# synchronous reset, so that both sides start from the state it sets.
EQUIV_UNIT_WALL ?= 1200
EQUIV_RESET_CYCLES ?= 2
EQUIV_MODULES ?= $(PNR_UNITS) zf_slice

.PHONY: equiv

equiv:
	@passed=0; failed=0; \
	for variant in $(PNR_VARIANTS); do \
	  if $(MAKE) --no-print-directory equiv-units-$$variant; then passed=$$((passed + 1)); \
	  else echo "FAIL: equiv_$$variant"; failed=$$((failed + 1)); fi; \
	done; \
	echo "equiv: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

equiv-units-%:
	@passed=0; failed=0; \
	for module in $(EQUIV_MODULES); do \
	  if $(MAKE) --no-print-directory equiv-module-$* EQUIV_MODULE=$$module; then passed=$$((passed + 1)); \
	  else echo "FAIL: equiv_$*_$$module"; failed=$$((failed + 1)); fi; \
	done; \
	echo "equiv_units_$*: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

equiv-module-%:
	@command -v $(EQCHECK) >/dev/null || { echo "eqcheck: $(EQCHECK) not found"; exit 1; }
	@[ -n "$(EQUIV_MODULE)" ] || { echo "eqcheck: name the module with EQUIV_MODULE"; exit 1; }
	@[ -f $(call pnr_unit_dir,$*)/synth/zf_slice.v ] || { echo "eqcheck: no netlist, run make pnr-units-synth-$* first"; exit 1; }
	@dir=$$(realpath $(call pnr_unit_dir,$*)); \
	work=eqcheck_rtl_$(EQUIV_MODULE); \
	rm -rf $$dir/$$work; mkdir -p $$dir/$$work; \
	printf '+define+ZF_NUM_SETS=$(PNR_SETS)\n-f rtl/zf_slice_$*.f\n' > $$dir/$$work/files.f; \
	boxes=""; netlist=synth/zf_slice.v; \
	if [ "$(EQUIV_MODULE)" = zf_slice ]; then \
	  boxes="$(addprefix --blackbox ,$(PNR_UNITS))"; netlist=$$work/glue.v; \
	  awk -v units=" $(PNR_UNITS) " '/^module /{ name = $$2; sub(/\(.*/, "", name); skip = index(units, " " name " ") > 0 } \
	    !skip { print } /^endmodule/{ skip = 0 }' $$dir/synth/zf_slice.v > $$dir/$$netlist; \
	fi; \
	echo "eqcheck: reference of $(EQUIV_MODULE), variant $* at $(PNR_SETS) sets"; \
	$(GATESYN) ref --top $(EQUIV_MODULE) $$boxes $(addprefix --lib ,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)) \
	  -f $$dir/$$work/files.f -o $$dir/$$work/ref.v --findings $$dir/$$work/ref.findings \
	  > $$dir/$$work/ref.log 2>&1 || { tail -20 $$dir/$$work/ref.log; exit 1; }; \
	golden_x=free; \
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $$dir/$$work/ref.findings; then \
	  golden_x=dont_care; \
	  echo "eqcheck: the reference holds unknown values, so they may take any value:"; \
	  grep -E '^(x|undriven|full_case|parallel_case) ' $$dir/$$work/ref.findings | head -10; \
	fi; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['$$work/ref.v', '$$work/ref.v.boxes']"; \
	  echo "  - ['$$netlist', '$$work/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQUIV_MODULE)'"; \
	  echo "verilog_design2_top: '$(EQUIV_MODULE)'"; \
	  echo "liberty_files: $(eqcheck_libs)"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: $(EQUIV_RESET_CYCLES)"; \
	  echo "hints: ['synth/stages']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_UNIT_WALL)"; \
	  echo "report_json: $$work/report.json"; \
	} > $$dir/$$work/job.yaml; \
	echo "eqcheck: $(EQUIV_MODULE) of variant $* against the RTL, log in $$dir/$$work/eqcheck.log"; \
	start=$$(date +%s); \
	cd $$dir && timeout -k 30 $$(( $(EQUIV_UNIT_WALL) + 600 )) $(EQCHECK) --config $$work/job.yaml > $$work/eqcheck.log 2>&1; \
	rc=$$?; tail -3 $$work/eqcheck.log; \
	echo "eqcheck: $(EQUIV_MODULE) of variant $* exit code $$rc after $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ]

# The whole netlist in one proof, which gave no answer within an hour at 128
# sets
equiv-flat-%:
	@command -v $(EQCHECK) >/dev/null || { echo "eqcheck: $(EQCHECK) not found"; exit 1; }
	@dir=$$(realpath $(call pnr_dir,$*)); \
	netlist=$(call eqcheck_netlist,$*); \
	[ -f $$dir/$$netlist ] || { echo "eqcheck: $$dir/$$netlist missing"; exit 1; }; \
	[ -d $$dir/$(eqcheck_stages) ] || { echo "eqcheck: $$dir/$(eqcheck_stages) missing"; exit 1; }; \
	rm -rf $$dir/eqcheck; mkdir -p $$dir/eqcheck; \
	printf '+define+ZF_NUM_SETS=$(PNR_SETS)\n-f rtl/zf_slice_$*.f\n' > $$dir/eqcheck/files.f; \
	echo "eqcheck: reference of variant $* at $(PNR_SETS) sets"; \
	$(GATESYN) ref --top zf_slice $(addprefix --lib ,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)) \
	  -f $$dir/eqcheck/files.f -o $$dir/eqcheck/ref.v --findings $$dir/eqcheck/ref.findings \
	  > $$dir/eqcheck/ref.log 2>&1 || { tail -20 $$dir/eqcheck/ref.log; exit 1; }; \
	golden_x=free; \
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $$dir/eqcheck/ref.findings; then \
	  golden_x=dont_care; \
	  echo "eqcheck: the reference holds unknown values, so they may take any value:"; \
	  grep -E '^(x|undriven|full_case|parallel_case) ' $$dir/eqcheck/ref.findings | head -10; \
	fi; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['eqcheck/ref.v', 'eqcheck/ref.v.boxes']"; \
	  echo "  - ['$$netlist', 'eqcheck/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'zf_slice'"; \
	  echo "verilog_design2_top: 'zf_slice'"; \
	  echo "liberty_files: $(eqcheck_libs)"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['$(eqcheck_stages)']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "report_json: eqcheck/report.json"; \
	} > $$dir/eqcheck/job.yaml; \
	echo "eqcheck: $$netlist of variant $* against the RTL, log in $$dir/eqcheck/eqcheck.log"; \
	start=$$(date +%s); \
	cd $$dir && $(EQCHECK) --config eqcheck/job.yaml > eqcheck/eqcheck.log 2>&1; \
	rc=$$?; tail -5 eqcheck/eqcheck.log; \
	echo "eqcheck: variant $* exit code $$rc after $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ]

# Gate-level checks of the 128-set netlist of make pnr-synth-<variant>.
# gate-reset: the netlist with the kit's cell models, started from unknown
# state in four states, must bring every control output out of reset known.
# gate-random: the netlist with cell models written from the Liberty files
# runs one random case of the top-level harness.
GATE_BUILD := $(BUILD)/gate
GATE_SEED ?= 1
GATE_TIMEOUT ?= 3600
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gate_netlist = $(PNR_BUILD)/$(1)/synth/zf_slice.v
GATE_CPP := dv/gate/zf_gate.cpp $(HARNESS_CPP) $(TOP_TESTS_MODEL_CPP)
GATE_INCLUDES := $(HARNESS_INCLUDES) -I$(CURDIR)/dv/cpp/model -I$(CURDIR)/dv/cpp/workload

.PHONY: gate

gate:
	@passed=0; failed=0; \
	for check in $(addprefix gate-reset-,$(PNR_VARIANTS)) $(addprefix gate-random-,$(PNR_VARIANTS)); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); \
	  else echo "FAIL: $$check"; failed=$$((failed + 1)); fi; \
	done; \
	echo "gate: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

gate-reset-%:
	@command -v $(POPPY) >/dev/null || { echo "gate: $(POPPY) not found"; exit 1; }
	@[ -f $(call gate_netlist,$*) ] || { echo "gate: no netlist, run make pnr-synth-$* first"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	@echo "gate-reset: variant $* netlist from unknown state, log in $(GATE_BUILD)/$*/reset.log"
	@timeout -k 30 $(GATE_TIMEOUT) $(POPPY) sim -nospecify $(ASAP7_CELL_MODELS) -f dv/macros.f \
	  $(call gate_netlist,$*) dv/gate/zf_gate_reset_tb.sv --top zf_gate_reset_tb --seed $(GATE_SEED) \
	  --cache $(GATE_BUILD)/cache > $(GATE_BUILD)/$*/reset.log 2>&1; \
	rc=$$?; grep -E '^gate_reset:|rror' $(GATE_BUILD)/$*/reset.log | head -40; \
	grep -qE '^gate_reset: 1 passed, 0 failed$$' $(GATE_BUILD)/$*/reset.log && [ $$rc -eq 0 ] \
	  || { echo "gate-reset: variant $* failed, exit code $$rc"; exit 1; }

gate-random-%:
	@command -v $(POPPY) >/dev/null || { echo "gate: $(POPPY) not found"; exit 1; }
	@[ -f $(call gate_netlist,$*) ] || { echo "gate: no netlist, run make pnr-synth-$* first"; exit 1; }
	@rm -rf $(GATE_BUILD)/$*/random; mkdir -p $(GATE_BUILD)/$*/random
	@echo "gate-random: writing cell models"
	@$(GATESYN) models $(addprefix --lib ,$(ASAP7_CELL_LIBS)) -o $(GATE_BUILD)/$*/random/cells.v \
	  > $(GATE_BUILD)/$*/random/models.log 2>&1 || { tail -20 $(GATE_BUILD)/$*/random/models.log; exit 1; }
	@echo "gate-random: building variant $*, log in $(GATE_BUILD)/$*/random/build.log"
	@$(POPPY) verilate --cc --exe --build -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique \
	  $(GATE_BUILD)/$*/random/cells.v -f dv/macros.f $(call gate_netlist,$*) --top-module zf_slice \
	  -Mdir $(GATE_BUILD)/$*/random -o zf_gate \
	  -CFLAGS "$(TOP_CXXFLAGS) $(GATE_INCLUDES) -DZF_NUM_SETS=$(PNR_SETS) -DZF_GATE_VARIANT=$(if $(filter u,$*),1,0)" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(addprefix $(CURDIR)/,$(GATE_CPP)) > $(GATE_BUILD)/$*/random/build.log 2>&1 \
	  || { tail -30 $(GATE_BUILD)/$*/random/build.log; exit 1; }
	@echo "gate-random: running seed $(GATE_SEED)"
	@timeout -k 30 $(GATE_TIMEOUT) $(GATE_BUILD)/$*/random/zf_gate +seed=$(GATE_SEED) 2>&1 \
	  | tee $(GATE_BUILD)/$*/random/run.log; \
	rc=$${PIPESTATUS[0]}; \
	grep -qE '^gate: 1 passed, 0 failed$$' $(GATE_BUILD)/$*/random/run.log && [ $$rc -eq 0 ] \
	  || { echo "gate-random: variant $* failed, exit code $$rc"; exit 1; }

# Equivalence of a unit's routed netlist with the unit in the synthesized
# netlist that it was laid out from. Together with eqcheck of that whole
# netlist against the RTL (EQUIV_NETLIST=units) this ties the routed unit
# to the RTL.
equiv-unit-%:
	@command -v $(EQCHECK) >/dev/null || { echo "eqcheck: $(EQCHECK) not found"; exit 1; }
	@[ -n "$(PNR_UNIT)" ] || { echo "eqcheck: name the unit with PNR_UNIT"; exit 1; }
	@dir=$$(realpath $(call pnr_unit_dir,$*)); \
	routed=blocks/$(PNR_UNIT)/results/asap7/$(PNR_UNIT)_$*/base/6_final.v; \
	[ -f $$dir/$$routed ] || { echo "eqcheck: $$dir/$$routed missing"; exit 1; }; \
	rm -rf $$dir/eqcheck_$(PNR_UNIT); mkdir -p $$dir/eqcheck_$(PNR_UNIT); \
	{ \
	  echo "input_paths: ['blocks/netlists/$(PNR_UNIT).v', '$$routed']"; \
	  echo "verilog_design1_top: '$(PNR_UNIT)'"; \
	  echo "verilog_design2_top: '$(PNR_UNIT)'"; \
	  echo "liberty_files: [$$(printf "'%s', " $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS) | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "clock: ['clk']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "report_json: eqcheck_$(PNR_UNIT)/report.json"; \
	} > $$dir/eqcheck_$(PNR_UNIT)/job.yaml; \
	echo "eqcheck: routed $(PNR_UNIT) of variant $* against its synthesized netlist"; \
	start=$$(date +%s); \
	cd $$dir && $(EQCHECK) --config eqcheck_$(PNR_UNIT)/job.yaml > eqcheck_$(PNR_UNIT)/eqcheck.log 2>&1; \
	rc=$$?; tail -5 eqcheck_$(PNR_UNIT)/eqcheck.log; \
	echo "eqcheck: $(PNR_UNIT) of variant $* exit code $$rc after $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ]
