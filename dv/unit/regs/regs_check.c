/* Register header check */

#include <stdio.h>

#include "zf_slice_regs.h"

/* Check at compile time where C99 allows it */
#define ZF_STATIC_CHECK(name, cond) typedef char zf_static_##name[(cond) ? 1 : -1]

ZF_STATIC_CHECK(window_is_4k, ZF_REG_WINDOW_BYTES == 0x1000u);
ZF_STATIC_CHECK(counters_after_registers, ZF_CNT_BASE > ZF_REG_ERRLOG_POP);
ZF_STATIC_CHECK(last_counter_in_window,
                ZF_CNT_BASE + 4u * (ZF_CNT_COUNT - 1u) < ZF_REG_WINDOW_BYTES);
ZF_STATIC_CHECK(last_counter_named,
                ZF_CNT_METADATA_CACHE_MISSES == ZF_CNT_BASE + 4u * (ZF_CNT_COUNT - 1u));

struct named_offset {
  const char *name;
  unsigned offset;
};

struct named_field {
  unsigned reg;
  const char *name;
  unsigned mask;
  unsigned shift;
};

#define OFFSET(x) {#x, x}
#define FIELD(reg, field) {reg, #field, field##_MASK, field##_SHIFT}

static const struct named_offset registers[] = {
    OFFSET(ZF_REG_ID),
    OFFSET(ZF_REG_CONFIG),
    OFFSET(ZF_REG_CTRL),
    OFFSET(ZF_REG_STATUS),
    OFFSET(ZF_REG_IRQ_STATUS),
    OFFSET(ZF_REG_IRQ_ENABLE),
    OFFSET(ZF_REG_MAINT_CTRL),
    OFFSET(ZF_REG_MAINT_ADDR_LO),
    OFFSET(ZF_REG_MAINT_ADDR_HI),
    OFFSET(ZF_REG_SMT_BASE_LO),
    OFFSET(ZF_REG_SMT_BASE_HI),
    OFFSET(ZF_REG_SMT_SIZE_LO),
    OFFSET(ZF_REG_SMT_SIZE_HI),
    OFFSET(ZF_REG_HEAP_BASE_LO),
    OFFSET(ZF_REG_HEAP_BASE_HI),
    OFFSET(ZF_REG_HEAP_LIMIT_LO),
    OFFSET(ZF_REG_HEAP_LIMIT_HI),
    OFFSET(ZF_REG_STACK_BASE_LO),
    OFFSET(ZF_REG_STACK_BASE_HI),
    OFFSET(ZF_REG_ERRLOG_STATUS),
    OFFSET(ZF_REG_ERRLOG_INFO),
    OFFSET(ZF_REG_ERRLOG_ADDR_LO),
    OFFSET(ZF_REG_ERRLOG_ADDR_HI),
    OFFSET(ZF_REG_ERRLOG_POP),
    OFFSET(ZF_CNT_READ_HITS),
    OFFSET(ZF_CNT_READ_MISSES),
    OFFSET(ZF_CNT_WRITE_HITS),
    OFFSET(ZF_CNT_WRITE_MISSES),
    OFFSET(ZF_CNT_COMPRESSED_READ_HITS),
    OFFSET(ZF_CNT_STORE_BACKS),
    OFFSET(ZF_CNT_GROWTH_INSTALLS),
    OFFSET(ZF_CNT_RECOMP_STARTED),
    OFFSET(ZF_CNT_RECOMP_COMMITTED),
    OFFSET(ZF_CNT_RECOMP_ABORTED),
    OFFSET(ZF_CNT_RECOMP_SKIPPED),
    OFFSET(ZF_CNT_RECOMP_DROPPED),
    OFFSET(ZF_CNT_EVICTIONS),
    OFFSET(ZF_CNT_WRITE_BACKS),
    OFFSET(ZF_CNT_TICK_BACKLOG),
    OFFSET(ZF_CNT_POOL0_OCCUPANCY),
    OFFSET(ZF_CNT_POOL1_OCCUPANCY),
    OFFSET(ZF_CNT_POOL2_OCCUPANCY),
    OFFSET(ZF_CNT_POOL3_OCCUPANCY),
    OFFSET(ZF_CNT_CORRECTED_ERRORS),
    OFFSET(ZF_CNT_UNCORRECTABLE_ERRORS),
    OFFSET(ZF_CNT_LEAKED_SEGMENTS),
    OFFSET(ZF_CNT_DROPPED_ORPHAN_TAGS),
    OFFSET(ZF_CNT_HEAP_EXHAUSTION_EVENTS),
    OFFSET(ZF_CNT_METADATA_CACHE_HITS),
    OFFSET(ZF_CNT_METADATA_CACHE_MISSES),
};

/* Counters in register order, first entry at ZF_CNT_BASE */
static const unsigned first_counter = 24u;

static const struct named_field fields[] = {
    FIELD(ZF_REG_CONFIG, ZF_CONFIG_VARIANT),
    FIELD(ZF_REG_CONFIG, ZF_CONFIG_SETS_LOG2),
    FIELD(ZF_REG_CONFIG, ZF_CONFIG_MSHRS),
    FIELD(ZF_REG_CONFIG, ZF_CONFIG_REQ_ENTRIES),
    FIELD(ZF_REG_CTRL, ZF_CTRL_ENABLE),
    FIELD(ZF_REG_CTRL, ZF_CTRL_COMP_ENABLE),
    FIELD(ZF_REG_CTRL, ZF_CTRL_COUNTER_CLEAR),
    FIELD(ZF_REG_STATUS, ZF_STATUS_INIT_DONE),
    FIELD(ZF_REG_STATUS, ZF_STATUS_READY),
    FIELD(ZF_REG_STATUS, ZF_STATUS_MAINT_BUSY),
    FIELD(ZF_REG_STATUS, ZF_STATUS_HEAP_WAIT),
    FIELD(ZF_REG_STATUS, ZF_STATUS_BACKGROUND_PAUSED),
    FIELD(ZF_REG_IRQ_STATUS, ZF_IRQ_UNCORRECTABLE),
    FIELD(ZF_REG_IRQ_STATUS, ZF_IRQ_DOWNSTREAM_ERROR),
    FIELD(ZF_REG_IRQ_STATUS, ZF_IRQ_HEAP_EXHAUSTED),
    FIELD(ZF_REG_IRQ_STATUS, ZF_IRQ_MAINT_DONE),
    FIELD(ZF_REG_IRQ_STATUS, ZF_IRQ_ERRLOG_OVERFLOW),
    FIELD(ZF_REG_MAINT_CTRL, ZF_MAINT_CTRL_OP),
    FIELD(ZF_REG_MAINT_CTRL, ZF_MAINT_CTRL_WHOLE),
    FIELD(ZF_REG_MAINT_CTRL, ZF_MAINT_CTRL_START),
    FIELD(ZF_REG_MAINT_ADDR_LO, ZF_MAINT_ADDR_LO),
    FIELD(ZF_REG_MAINT_ADDR_HI, ZF_MAINT_ADDR_HI),
    FIELD(ZF_REG_SMT_BASE_LO, ZF_LAYOUT_LO),
    FIELD(ZF_REG_SMT_SIZE_LO, ZF_SMT_SIZE_LO),
    FIELD(ZF_REG_SMT_BASE_HI, ZF_LAYOUT_HI),
    FIELD(ZF_REG_ERRLOG_STATUS, ZF_ERRLOG_STATUS_COUNT),
    FIELD(ZF_REG_ERRLOG_STATUS, ZF_ERRLOG_STATUS_OVERFLOW),
    FIELD(ZF_REG_ERRLOG_INFO, ZF_ERRLOG_INFO_KIND),
    FIELD(ZF_REG_ERRLOG_INFO, ZF_ERRLOG_INFO_SOURCE),
    FIELD(ZF_REG_ERRLOG_INFO, ZF_ERRLOG_INFO_DETAIL),
    FIELD(ZF_REG_ERRLOG_POP, ZF_ERRLOG_POP),
};

#define COUNT_OF(a) (sizeof(a) / sizeof((a)[0]))

static unsigned passed;
static unsigned failed;

/* Record one result */
static void check(int ok, const char *what, const char *name) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("  FAIL %s: %s\n", what, name);
  }
}

int main(void) {
  unsigned i;
  unsigned j;

  /* Check offsets */
  printf("regs: checking %u offsets\n", (unsigned)COUNT_OF(registers));
  for (i = 0; i < COUNT_OF(registers); i++) {
    const struct named_offset *reg = &registers[i];
    check(reg->offset % ZF_REG_BYTES == 0u, "offset not 4-byte aligned", reg->name);
    check(reg->offset < ZF_REG_WINDOW_BYTES, "offset outside 4 KiB window", reg->name);
    for (j = i + 1u; j < COUNT_OF(registers); j++) {
      if (registers[j].offset == reg->offset) {
        check(0, "offset shared with", registers[j].name);
      }
    }
  }

  /* Check counter layout */
  printf("regs: checking %u counters\n", ZF_CNT_COUNT);
  check(COUNT_OF(registers) - first_counter == ZF_CNT_COUNT, "counter count", "ZF_CNT_COUNT");
  for (i = first_counter; i < COUNT_OF(registers); i++) {
    unsigned expected = ZF_CNT_BASE + 4u * (i - first_counter);
    check(registers[i].offset == expected, "counter out of sequence", registers[i].name);
  }
  for (i = 0; i < 4u; i++) {
    check(ZF_CNT_POOL_OCCUPANCY(i) == registers[first_counter + 15u + i].offset,
          "pool occupancy macro", registers[first_counter + 15u + i].name);
  }

  /* Check field masks */
  printf("regs: checking %u fields\n", (unsigned)COUNT_OF(fields));
  for (i = 0; i < COUNT_OF(fields); i++) {
    const struct named_field *field = &fields[i];
    unsigned value = field->mask >> field->shift;
    check(field->shift < 32u, "shift out of range", field->name);
    check(field->mask != 0u && (value & 1u) != 0u, "mask does not start at shift", field->name);
    check((value & (value + 1u)) == 0u, "mask not contiguous", field->name);
    for (j = i + 1u; j < COUNT_OF(fields); j++) {
      if (fields[j].reg == field->reg && (fields[j].mask & field->mask) != 0u) {
        check(0, "field overlaps", fields[j].name);
      }
    }
  }

  /* Check fixed values */
  printf("regs: checking fixed values\n");
  check(ZF_IRQ_ALL_MASK == (ZF_IRQ_UNCORRECTABLE_MASK | ZF_IRQ_DOWNSTREAM_ERROR_MASK |
                            ZF_IRQ_HEAP_EXHAUSTED_MASK | ZF_IRQ_MAINT_DONE_MASK |
                            ZF_IRQ_ERRLOG_OVERFLOW_MASK),
        "interrupt mask", "ZF_IRQ_ALL_MASK");
  check((ZF_CTRL_RESET & ~(ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK)) == 0u &&
            (ZF_CTRL_RESET & ZF_CTRL_COMP_ENABLE_MASK) != 0u,
        "control reset value", "ZF_CTRL_RESET");
  check(ZF_MAINT_ADDR_LO_MASK == 0xFFFFFF80u, "block address field", "ZF_MAINT_ADDR_LO_MASK");
  check(ZF_ID_VALUE == (('Z' << 24) | ('F' << 16) | ('L' << 8) | 'C'), "identifier", "ZF_ID_VALUE");
  check(ZF_ERRLOG_DEPTH <= (ZF_ERRLOG_STATUS_COUNT_MASK >> ZF_ERRLOG_STATUS_COUNT_SHIFT),
        "error log count width", "ZF_ERRLOG_STATUS_COUNT_MASK");
  check((ZF_SMT_SIZE_MASK & ZF_SMT_CAPACITY_MASK) == 0u &&
            (ZF_SMT_CAPACITY_MASK & ZF_SMT_RUN_BASE_MASK) == 0u &&
            (ZF_SMT_RUN_BASE_MASK >> 48) == 0u,
        "SMT entry fields", "ZF_SMT_*");

  printf("regs: %u passed, %u failed\n", passed, failed);
  return failed == 0u ? 0 : 1;
}
