# Tag pipeline lint builds and unit testbench

TAG_PIPE_BUILD := $(BUILD)/tag_pipe
TAG_PIPE_TB_LIST := dv/unit/tag_pipe/zf_tag_pipe_tb.f
TAG_PIPE_LINT_LIST := dv/unit/tag_pipe/zf_tag_pipe_lint.f
TAG_PIPE_TB_BIN := $(TAG_PIPE_BUILD)/obj/zf_tag_pipe_tb
TAG_PIPE_SEED ?= 1
TAG_PIPE_JOBS ?= 4
TAG_PIPE_VERILATOR_MAKE := CXX=$(CXX) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# The unit has interface ports, so it is linted under a plain-port top
LINT_BUILDS += \
  $(TAG_PIPE_LINT_LIST):zf_tag_pipe_lint_top: \
  $(TAG_PIPE_LINT_LIST):zf_tag_pipe_lint_top:+define+ZF_NUM_SETS=128

ELAB_BUILDS += rtl/tag_pipe.f:zf_tag_pipe

# The testbench runs at 128 sets to keep the build small
$(TAG_PIPE_TB_BIN): $(TAG_PIPE_TB_LIST) rtl/tag_pipe.f \
  $(shell cat $(TAG_PIPE_TB_LIST) rtl/tag_pipe.f rtl/common.f 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(TAG_PIPE_BUILD)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(TAG_PIPE_JOBS) -Wno-fatal -Wno-lint -Wno-style +define+ZF_NUM_SETS=128 \
	  -f $(TAG_PIPE_TB_LIST) --top-module zf_tag_pipe_tb \
	  -Mdir $(TAG_PIPE_BUILD)/obj -o zf_tag_pipe_tb \
	  -MAKEFLAGS "$(TAG_PIPE_VERILATOR_MAKE)" > $(TAG_PIPE_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TAG_PIPE_BUILD)/build.log; exit 1; }

.PHONY: tag-pipe-tb-bin test-tag_pipe
tag-pipe-tb-bin: $(TAG_PIPE_TB_BIN)

# A run that stops before its result line counts as one failure
test-tag_pipe:
	@mkdir -p $(TAG_PIPE_BUILD)
	@echo "tag_pipe: building the unit testbench"
	@if ! $(MAKE) --no-print-directory tag-pipe-tb-bin; then \
	  echo "FAIL: tag_pipe_build"; echo "tag_pipe: 0 passed, 1 failed"; exit 1; \
	fi
	@echo "tag_pipe: running with seed $(TAG_PIPE_SEED)"
	@timeout 120 $(TAG_PIPE_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TAG_PIPE_SEED) \
	  > $(TAG_PIPE_BUILD)/unit.log 2>&1; \
	status=$$?; cat $(TAG_PIPE_BUILD)/unit.log; \
	if ! grep -qE '^tag_pipe: [0-9]+ passed, [0-9]+ failed$$' $(TAG_PIPE_BUILD)/unit.log; then \
	  echo "FAIL: tag_pipe_run (exit code $$status)"; echo "tag_pipe: 0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	exit $$status

TEST_TARGETS += test-tag_pipe
