# Slice invariant proofs at 8 sets

FORMAL_BUILD := $(BUILD)/formal
# Proof name, sby file under dv/formal and task (none for a file without tasks)
SLICE_PROOF_LIST := \
  alloc_stack32:alloc/stack:rows32 \
  alloc_stack16:alloc/stack:rows16 \
  alloc_stack_covers:alloc/stack:covers16 \
  alloc_nodes:alloc/nodes: \
  alloc_own:alloc/own:proof \
  alloc_own_covers:alloc/own:covers \
  tag_write_chain:tag_pipe/write_step:chain \
  tag_write_one_tag_install:tag_pipe/write_step:one_tag_install \
  tag_write_one_tag_other:tag_pipe/write_step:one_tag_other \
  tag_write_node_moves:tag_pipe/write_step:node_moves \
  tag_write_nodes_kept:tag_pipe/write_step:nodes_kept \
  tag_write_miss_walked:tag_pipe/write_step:miss_walked \
  tag_write_miss_not_walked:tag_pipe/write_step:miss_not_walked \
  tag_write_covers:tag_pipe/write_step:covers
SLICE_PROOF_NAMES := $(foreach entry,$(SLICE_PROOF_LIST),$(word 1,$(subst :, ,$(entry))))
SLICE_PROOFS := $(addprefix slice-proof-,$(SLICE_PROOF_NAMES))
# Wall-clock limit of one proof, on top of the limit in its sby file
SLICE_PROOF_LIMIT ?= 3600
# Proofs run at once; an induction runs two solver processes, a bounded
# proof or cover one
SLICE_PROOF_JOBS ?= 2

.PHONY: formal-slice $(SLICE_PROOFS)

formal-slice:
	@$(MAKE) --no-print-directory -j$(SLICE_PROOF_JOBS) $(SLICE_PROOFS)
	@echo "formal-slice: $(words $(SLICE_PROOFS)) proofs passed"

# Every proof must end in PASS; FAIL, ERROR, UNKNOWN and TIMEOUT fail the target
$(SLICE_PROOFS): slice-proof-%:
	@entry="$(filter $*:%,$(SLICE_PROOF_LIST))"; \
	IFS=: read -r name file task <<< "$$entry"; \
	mkdir -p $(FORMAL_BUILD); log=$(FORMAL_BUILD)/$$name.log; \
	echo "formal: proof $$name started"; \
	timeout $(SLICE_PROOF_LIMIT) nice -n 10 sby -f -d $(FORMAL_BUILD)/$$name dv/formal/$$file.sby $$task > $$log 2>&1; \
	rc=$$?; grep -E "summary: (Elapsed clock|engine|failed|counterexample)|DONE" $$log | sed 's/^SBY [0-9:]* //'; \
	if [ $$rc -ne 0 ] || ! grep -q "DONE (PASS" $$log; then \
	  echo "formal: proof $$name did not pass (exit code $$rc)"; exit 1; fi

FORMAL_TARGETS += formal-slice
