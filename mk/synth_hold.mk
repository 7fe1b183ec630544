# Hold timing of the synthesized netlists at the fast corner

STA ?= sta
HOLD_VARIANTS ?= $(SYNTH_VARIANTS)
ASAP7_FAST_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz \
  OA_RVT_FF_nldm_211120.lib.gz SIMPLE_RVT_FF_nldm_211120.lib.gz \
  SEQ_RVT_FF_nldm_220123.lib)

.PHONY: synth-hold

# The clock is ideal before layout, so the figure holds for the data paths
# only. A missing netlist or a run without its result line fails.
synth-hold:
	@command -v $(STA) >/dev/null || { echo "synth-hold: $(STA) not found"; exit 1; }
	@set -o pipefail; status=0; for variant in $(HOLD_VARIANTS); do \
	  out=$(SYNTH_BUILD)/$$variant; \
	  if [ ! -f $$out/zf_slice.v ]; then echo "synth-hold: no netlist in $$out"; status=1; continue; fi; \
	  echo "synth-hold: variant $$variant at the fast corner"; \
	  HOLD_LIBERTY="$(ASAP7_FAST_CELL_LIBS) $(ASAP7_MACRO_LIBS)" HOLD_NETLIST=$$out/zf_slice.v \
	  HOLD_TOP=zf_slice HOLD_SDC=$(SYNTH_SDC) \
	  $(STA) -no_splash -exit syn/zf_hold.tcl 2>&1 | grep -v '^Warning 1212' > $$out/zf_slice.hold.rpt || status=1; \
	  results=$$(grep -E '^hold: (worst slack|total negative slack) ' $$out/zf_slice.hold.rpt); \
	  if [ $$(grep -c . <<< "$$results") -ne 2 ]; then \
	    echo "synth-hold: no result in $$out/zf_slice.hold.rpt"; status=1; \
	  else \
	    sed "s/^hold:/synth-hold: $$variant/" <<< "$$results"; \
	  fi; \
	done; exit $$status
