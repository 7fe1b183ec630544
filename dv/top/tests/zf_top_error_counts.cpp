// Uncorrectable error counts

#include <cstdio>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_damage.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

// A double error in segment pointer 2 of a dirty raw block, found by a read
// of the block. It is logged once as kind 3 and counted once as uncorrectable.
void pointer_error_counts(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 41;
  const unsigned index = 2;
  const uint64_t x = block_in_set(5, set);

  // Write X whole, so that it is raw and dirty
  rig.master().push(write_full(1, x, random_sector(random)));
  rig.master().push(write_full(1, x + kSectorBytes, random_sector(random)));
  rig.drain();
  rig.settle();

  // Find X's pointer word. X took way 0 of its empty set, so its tag ID is {0, set, 0}.
  const uint64_t tag_id = uint64_t(set) << 4;
  BackdoorRam* pointers = pointer_ram(context, backdoor, tag_id);
  if (pointers == nullptr) return;

  // Start from an empty log, no interrupt and cleared counters
  clear_reports(rig);
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  std::printf("  before: uncorrectable %u, leaked %u, IRQ_STATUS 0x%x\n", uncorrectable, leaked,
              rig.regs().irq_status());

  // Damage two bits of pointer 2
  damage_pointer(*pointers, tag_id, index);

  // Read X, which gets SLVERR, then let the drop finish
  bool failing = true;
  fail_block_while(rig, x, failing);
  rig.run_one(UpRequest::read(2, x));
  failing = false;
  rig.env->scoreboard.set_hook(nullptr);
  rig.drain();
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, leaked + 1, 20000);
  rig.settle();

  // Check the interrupt and both counts
  const uint32_t irq = rig.regs().irq_status();
  const uint32_t uncorrectable_after = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  const uint32_t leaked_after = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  std::printf("  after: uncorrectable %u, leaked %u, IRQ_STATUS 0x%x\n", uncorrectable_after,
              leaked_after, irq);
  context.require(irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  context.require(uncorrectable_after == uncorrectable + 1,
                  strf("UNCORRECTABLE_ERRORS +1 for one pointer error, +%u seen",
                       uncorrectable_after - uncorrectable));
  context.require(leaked_after == leaked + 1,
                  strf("LEAKED_SEGMENTS +1 for one pointer, +%u seen", leaked_after - leaked));

  // Check the one log entry
  ErrlogEntry entry;
  const bool logged = rig.regs().pop_errlog(&entry);
  std::printf("  logged: kind %u, source %u, address 0x%llx, detail %u\n", entry.kind, entry.source,
              static_cast<unsigned long long>(entry.addr), entry.detail);
  context.require(logged && entry.kind == ZF_ERR_POINTER && entry.source == ZF_SRC_TAG_PIPELINE &&
                      entry.addr == x && entry.detail == index,
                  strf("kind 3 logged by the tag pipeline with X and pointer index %u", index));
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "one log entry");

  // Read X again, which misses and reads its memory copy
  if (kVariantU) {
    const uint8_t zero[kBlockBytes] = {};
    rig.expected().write_bytes(x, zero, kBlockBytes);
  } else {
    rig.expect_dram_copy(x);
  }
  rig.run_one(UpRequest::read(3, x));
  rig.drain();
  rig.settle();
  context.require(rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS) == uncorrectable + 1,
                  "no further uncorrectable error counted");
  rig.finish();
}

}  // namespace

void register_error_count_tests(TestRegistry& registry) {
  // Fail rather than skip when the build has no scope table for the back door
  TestFunction pointer_case = pointer_error_counts;
  if (!ZF_TOP_BACKDOOR)
    pointer_case = [](TestContext& context) {
      context.errors.fail("top.backdoor", "this build has no scope table for the back door");
    };
  registry.add(variant_name("pointer_error_counts"), pointer_case, 911);
}

}  // namespace zf::top
