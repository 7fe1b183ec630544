# Register header check

REGS_BUILD := $(BUILD)/regs
REGS_CFLAGS := -O2 -Wall -Wextra -Werror -std=c99 -pedantic

TEST_TARGETS += test-regs

.PHONY: test-regs
test-regs: $(REGS_BUILD)/regs_check
	$(REGS_BUILD)/regs_check

$(REGS_BUILD)/regs_check: dv/unit/regs/regs_check.c sw/zf_slice_regs.h
	@mkdir -p $(REGS_BUILD)
	$(CC) $(REGS_CFLAGS) -Isw -o $@ dv/unit/regs/regs_check.c
