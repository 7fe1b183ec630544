# Continuous integration: every check is a make rule of its own

CI_DIR := $(BUILD)/ci

# Wall-clock limits in seconds: the whole run, a step without a limit of its
# own, and the longer steps. A suite build took 340 s on three slots and over
# 1,500 s on a machine loaded four times over, so the builds have 2,400 s.
# The full-size step builds both variants at 1,024 sets and then runs three
# share cases, the skewed ones 7 to 8 minutes on an unloaded machine and over
# 20 on a loaded one; it took 1,568 s in a clean-clone run, so it has an hour.
CI_LIMIT ?= 4800
CI_STEP_LIMIT ?= 900
CI_LIMITS := top-tests-c-bin:2400 top-tests-u-bin:2400 top-tests-plain-c-bin:2400 \
  top-tests-plain-u-bin:2400 test-top:3300 test-top-full:3600 \
  test-mutants:2400 test-top-sim:1500 lint-verilator:1200 formal-slice:3000 formal-codec:1800
ci_limit = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(CI_LIMITS))),$(CI_STEP_LIMIT))

# The lint runs start their builds on their own, outside the jobserver, so
# in CI each runs one build at a time in its one slot. The proofs that take
# twenty minutes or more run in make formal-slice and make formal-codec only.
CI_ARGS := lint-verilator:JOBS=1 lint-slang:JOBS=1 formal-slice:SLICE_PROOF_SET=ci \
  formal-codec:CODEC_SBY_JOBS=size
ci_args = $(patsubst $(1):%,%,$(filter $(1):%,$(CI_ARGS)))

# Every elaboration build and simulator testbench is a step of its own
ELAB_PARTS := $(addprefix elab-part-,$(shell seq $(words $(ELAB_BUILDS))))
SIM_PARTS := $(addprefix sim-part-,$(shell seq $(words $(SIM_TESTBENCHES))))

.PHONY: $(ELAB_PARTS) $(SIM_PARTS)
$(ELAB_PARTS): elab-part-%:
	@$(MAKE) --no-print-directory elab ELAB_BUILDS="$(word $*,$(ELAB_BUILDS))"

$(SIM_PARTS): sim-part-%:
	@$(MAKE) --no-print-directory test-sim SIM_TESTBENCHES="$(word $*,$(SIM_TESTBENCHES))" \
	  SIM_BUILD=$(BUILD)/sim/part_$*

# Builds shared by several checks, then the checks, longest chains first.
# Make starts the steps in this order as job slots come free.
CI_BUILDS := top-tests-plain-u-bin top-tests-u-bin top-tests-c-bin top-tests-plain-c-bin
CI_FIRST := test-top coverage-report formal-slice test-top-smoke test-top-full test-mutants \
  test-top-sim lint-verilator
CI_TARGETS := $(CI_FIRST) $(filter-out $(CI_FIRST) test-sim,$(TEST_TARGETS)) \
  $(filter-out $(CI_FIRST),$(FORMAL_TARGETS)) lint-slang $(ELAB_PARTS) $(SIM_PARTS)
# Targets without a result line, counted by their exit code
CI_STATUS_ONLY := $(ELAB_PARTS) formal-codec
CI_STEPS := $(addprefix ci-step-,$(CI_BUILDS) $(CI_TARGETS))

.PHONY: ci ci-run $(CI_STEPS)

# The suite and the smoke test run on the shared builds. The suite needs all
# four, the builds with coverage and those of the two traffic cases. The other
# builds of the slice wait for these, which head the longest chain. The
# planted faults wait for the unit tests, so that the copies find the
# unchanged files of each testbench in the compiler cache.
ci-step-test-top: $(filter $(addprefix ci-step-,$(CI_BUILDS)),$(CI_STEPS))
ci-step-test-top-smoke: $(filter ci-step-top-tests-c-bin,$(CI_STEPS))
ci-step-coverage-report: $(filter ci-step-test-top,$(CI_STEPS))
ci-step-test-top-full ci-step-test-top-sim: | $(filter $(addprefix ci-step-,$(CI_BUILDS)),$(CI_STEPS))
ci-step-test-mutants: | $(filter $(addprefix ci-step-,$(filter-out test-top%,$(TEST_TARGETS))),$(CI_STEPS))

# A step runs one make target under its limit into its log and always
# succeeds; the report afterwards counts it
$(CI_STEPS): ci-step-%:
	@scripts/run_step.sh $(CI_DIR) $* $(call ci_limit,$*) $(MAKE) --no-print-directory $* $(call ci_args,$*)

ci-run: $(CI_STEPS)

# Run every step within one make jobserver of JOBS slots and the run limit,
# then print the logs in the order above and add up the results
ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@echo "ci: $(words $(CI_STEPS)) steps on $(JOBS) job slots, run limit $(CI_LIMIT) s"
	@scripts/run_step.sh -o $(CI_DIR) ci-run $(CI_LIMIT) $(MAKE) --no-print-directory -j$(JOBS) ci-run
	@read -r rc _ _ how _ < $(CI_DIR)/ci-run.status; \
	if [ "$$how" != done ] || [ "$$rc" != 0 ]; then \
	  echo "ci: the run ended by $$how with exit code $$rc, at a limit of $(CI_LIMIT) s"; \
	  for step in $(CI_BUILDS) $(CI_TARGETS); do \
	    how=""; [ -f $(CI_DIR)/$$step.status ] && read -r _ _ _ how _ < $(CI_DIR)/$$step.status; \
	    if [ -f $(CI_DIR)/$$step.started ] && [ "$$how" != done ] && [ "$$how" != timeout ]; then \
	      echo "ci: still running at the stop: $$step"; \
	    fi; \
	  done; \
	fi
	@scripts/run_tests.sh -r $(addprefix -b ,$(CI_BUILDS)) $(addprefix -s ,$(CI_STATUS_ONLY)) \
	  $(CI_DIR) $(CI_TARGETS)
