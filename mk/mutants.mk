# Planted faults of dv/mutants/table.tsv, each on its own copy of the tree

# Half the cores: each fault's testbench build runs its own parallel compile
MUTANTS_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
MUTANTS_TIMEOUT ?= 1200

.PHONY: test-mutants
test-mutants:
	@scripts/mutants.py run --jobs $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT)
