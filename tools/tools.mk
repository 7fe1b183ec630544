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
	  blackbox=""; grep -q zf_clock_gate.sv $$list && blackbox="--blackbox zf_clock_gate"; \
	  $(GATESYN) lint --top $$top --rules chip --no-latches $$blackbox $(ELAB_OURS) -f $$list; \
	done
	@echo "elab: clean"
