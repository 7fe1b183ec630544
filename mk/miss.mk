# Miss engine lint builds and unit testbench

MISS_BUILD := $(BUILD)/miss
MISS_LINT_LIST := dv/unit/miss/zf_miss_lint.f
MISS_TB_LIST := dv/unit/miss/zf_miss_tb.f
MISS_TB_BIN := $(MISS_BUILD)/obj/zf_miss_tb
MISS_SEED ?= 1
MISS_JOBS ?= 4
MISS_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
MISS_ARGS ?=

# The unit has interface ports, so it is linted under a plain-port top in both variants
LINT_BUILDS += \
  $(MISS_LINT_LIST):zf_miss_lint_top: \
  $(MISS_LINT_LIST):zf_miss_lint_top:+define+ZF_NUM_SETS=128 \
  $(MISS_LINT_LIST):zf_miss_lint_top:+define+ZF_VARIANT=1 \
  $(MISS_LINT_LIST):zf_miss_lint_top:+define+ZF_VARIANT=1+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/miss.f:zf_miss rtl/miss.f:zf_miss_down_c

# The testbench runs both variants at 128 sets to keep the builds small
MISS_TB_SOURCES := $(MISS_TB_LIST) rtl/miss.f dv/unit/miss/zf_miss_tb_cases.svh \
  $(shell cat $(MISS_TB_LIST) $(MISS_LINT_LIST) rtl/miss.f rtl/common.f dv/macros.f 2>/dev/null \
    | grep -E '\.s?v$$')
MISS_TB_BIN_U := $(MISS_BUILD)/obj_u/zf_miss_tb

define miss_tb_build
	@mkdir -p $(dir $(1))
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(MISS_JOBS) -Wno-fatal -Wno-lint -Wno-style +define+ZF_NUM_SETS=128 $(2) \
	  -f $(MISS_TB_LIST) --top-module zf_miss_tb \
	  -Mdir $(dir $(1)) -o zf_miss_tb \
	  -MAKEFLAGS "$(MISS_VERILATOR_MAKE)" > $(dir $(1))build.log 2>&1 \
	  || { tail -30 $(dir $(1))build.log; exit 1; }
endef

$(MISS_TB_BIN): $(MISS_TB_SOURCES)
	$(call miss_tb_build,$@,)

$(MISS_TB_BIN_U): $(MISS_TB_SOURCES)
	$(call miss_tb_build,$@,+define+ZF_VARIANT=1)

.PHONY: miss-tb-bin test-miss
miss-tb-bin: $(MISS_TB_BIN) $(MISS_TB_BIN_U)

# Run each variant and add up its result line. A run that stops before its
# result line counts as one failure.
test-miss:
	@mkdir -p $(MISS_BUILD)
	@echo "miss: building the unit testbench for variants C and U"
	@if ! $(MAKE) --no-print-directory -j 2 miss-tb-bin; then \
	  echo "FAIL: miss_build"; echo "miss: 0 passed, 1 failed"; exit 1; \
	fi
	@passed=0; failed=0; \
	for variant in c u; do \
	  if [ $$variant = c ]; then bin=$(MISS_TB_BIN); else bin=$(MISS_TB_BIN_U); fi; \
	  log=$(MISS_BUILD)/unit_$$variant.log; \
	  echo "miss: running variant $$variant with seed $(MISS_SEED)"; \
	  timeout 300 $$bin +verilator+rand+reset+2 +verilator+seed+$(MISS_SEED) $(MISS_ARGS) > $$log 2>&1; \
	  status=$$?; cat $$log; \
	  line=$$(grep -E '^miss: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL: miss_run_$$variant (exit code $$status)"; failed=$$((failed + 1)); continue; \
	  fi; \
	  read -r _ p _ f _ <<< "$${line//,/}"; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	  if [ $$status -ne 0 ] && [ $$f -eq 0 ]; then \
	    echo "FAIL: miss_run_$$variant (exit code $$status)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "miss: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-miss

# Profile of MSHR lifetimes and write-back slot use. The unit testbench prints
# it at the end of a run with MISS_ARGS=+miss_profile. The top-level build
# below binds the same probes into the slice and prints them at the end of
# every case: build/miss_profile/c/zf_top_tests +test=NAME
MISS_PROFILE_SOURCES := dv/unit/miss/zf_miss_mshr_profile.sv dv/unit/miss/zf_miss_wb_profile.sv \
  dv/unit/miss/zf_miss_profile_binds.sv
MISS_PROFILE_BUILD := $(BUILD)/miss_profile
# The top-level variables are read later, so the sources are listed here
MISS_PROFILE_DEPS := rtl/zf_slice_c.f rtl/zf_slice_u.f $(wildcard rtl/*/*.sv) \
  $(wildcard dv/top/tests/* dv/harness/*.cpp dv/harness/*.h dv/cpp/model/*) $(MISS_PROFILE_SOURCES)

$(MISS_PROFILE_BUILD)/c/zf_top_tests: $(MISS_PROFILE_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_c.f,0,$@,$(TOP_TESTS_SETS),+define+ZF_MISS_PROFILE $(MISS_PROFILE_SOURCES))

$(MISS_PROFILE_BUILD)/u/zf_top_tests: $(MISS_PROFILE_DEPS)
	$(call TOP_VERILATE,rtl/zf_slice_u.f,1,$@,$(TOP_TESTS_SETS),+define+ZF_MISS_PROFILE $(MISS_PROFILE_SOURCES))

.PHONY: miss-profile-c-bin miss-profile-u-bin
miss-profile-c-bin: $(MISS_PROFILE_BUILD)/c/zf_top_tests
miss-profile-u-bin: $(MISS_PROFILE_BUILD)/u/zf_top_tests
