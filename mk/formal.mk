# Slice invariant proofs at the proof size and 8 sets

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
  tag_write_segments:tag_pipe/write_step:segments \
  tag_write_covers:tag_pipe/write_step:covers \
  miss_unique:miss/unique:prove \
  miss_unique_covers:miss/unique:covers \
  repl_member:repl/member:proof \
  repl_member_covers:repl/member:covers \
  up_port_order:up_port/order:proof \
  up_port_order_covers:up_port/order:covers
SLICE_PROOF_NAMES := $(foreach entry,$(SLICE_PROOF_LIST),$(word 1,$(subst :, ,$(entry))))
# Proofs that take 20 minutes or more, and the cover runs of the miss,
# replacement and upstream proofs (8 to 25 minutes each, most of it spent
# writing traces). make formal-slice runs them, and CI leaves them out for
# its time (SLICE_PROOF_SET=ci).
SLICE_PROOF_LONG := alloc_own miss_unique_covers repl_member_covers up_port_order_covers
ifeq ($(SLICE_PROOF_SET),ci)
SLICE_PROOF_NAMES := $(filter-out $(SLICE_PROOF_LONG),$(SLICE_PROOF_NAMES))
endif
SLICE_PROOFS := $(addprefix slice-proof-,$(SLICE_PROOF_NAMES))
# Wall-clock limit of one proof, on top of the limit in its sby file
SLICE_PROOF_LIMIT ?= 3600
# Proofs run at once when started by hand; an induction runs two solver
# processes, a bounded proof or cover one. Under a jobserver (in CI) the
# proofs take the caller's slots.
SLICE_PROOF_JOBS ?= 2
SLICE_PROOF_MAKE_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(SLICE_PROOF_JOBS))

.PHONY: formal-slice $(SLICE_PROOFS)

# Every proof runs, and each one that did not end in PASS fails under its
# own name with the way it ended, so that the test run can list a known one
formal-slice:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(SLICE_PROOF_NAMES)))
	@$(MAKE) --no-print-directory -k $(SLICE_PROOF_MAKE_JOBS) $(SLICE_PROOFS); \
	passed=0; failed=0; \
	for name in $(SLICE_PROOF_NAMES); do \
	  result=$$(cat $(FORMAL_BUILD)/$$name.result 2> /dev/null); \
	  if [ "$$result" = pass ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL: $$name ($${result:-no result})"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal-slice: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# A proof passes only when SymbiYosys ends in PASS. FAIL, ERROR, UNKNOWN, its
# own time-out and the wall-clock limit fail the proof.
$(SLICE_PROOFS): slice-proof-%:
	@entry="$(filter $*:%,$(SLICE_PROOF_LIST))"; \
	IFS=: read -r name file task <<< "$$entry"; \
	mkdir -p $(FORMAL_BUILD); log=$(FORMAL_BUILD)/$$name.log; result=$(FORMAL_BUILD)/$$name.result; \
	rm -f $$result; \
	echo "formal: proof $$name started"; \
	start=$$(date +%s); \
	timeout -k 30 $(SLICE_PROOF_LIMIT) nice -n 10 sby -f -d $(FORMAL_BUILD)/$$name dv/formal/$$file.sby $$task \
	  > $$log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	grep -E "summary: (Elapsed clock|engine|failed|counterexample)|DONE" $$log | sed 's/^SBY [0-9:]* //'; \
	how=$$(grep -oE "DONE \((PASS|FAIL|UNKNOWN|TIMEOUT|ERROR)" $$log | tail -n 1 | cut -d'(' -f2); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	  echo "undecided at the limit of $(SLICE_PROOF_LIMIT) s" > $$result; \
	elif [ $$rc -eq 0 ] && [ "$$how" = PASS ]; then \
	  echo pass > $$result; \
	elif [ "$$how" = TIMEOUT ]; then \
	  echo "undecided at the time-out of its sby file, after $$seconds s" > $$result; \
	else \
	  echo "ended in $${how:-no verdict} with exit code $$rc after $$seconds s" > $$result; \
	fi; \
	echo "formal: proof $$name: $$(cat $$result) ($$seconds s)"; \
	[ "$$(cat $$result)" = pass ]

FORMAL_TARGETS += formal-slice
