// Upstream counters on the growth path

#include <cstdio>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

struct WriteCounts {
  uint32_t hits;
  uint32_t misses;
  uint32_t growths;
};

WriteCounts write_counts(TopRig& rig) {
  return {rig.counter(ZF_CNT_WRITE_HITS), rig.counter(ZF_CNT_WRITE_MISSES),
          rig.counter(ZF_CNT_GROWTH_INSTALLS)};
}

// Writes that grow compressed blocks are write hits, counted once each. X
// takes one write that opens its growth MSHR. Y takes two writes back to
// back, so the second merges into the growth MSHR or hits the raw block.
void growth_counts(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(16).limits(1500000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t x = block_in_set(3, 9);
  const uint64_t y = block_in_set(5, 9);
  unsigned writes = 0;

  // Make X and Y compressible, dirty and referenced
  rig.regs().clear_counters();
  const auto sector = one_segment_sector();
  for (uint64_t block : {x, y}) {
    rig.run_one(write_full(0, block, sector));
    rig.run_one(write_full(0, block + kSectorBytes, sector));
    writes += 2;
  }
  rig.run_one(UpRequest::read(1, x + kSectorBytes));
  rig.run_one(UpRequest::read(1, y + kSectorBytes));

  // Misses tick X and Y out of pool 0, and both are recompressed
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  for (unsigned miss = 0; miss < 4 && rig.counter(ZF_CNT_RECOMP_COMMITTED) < committed + 2; ++miss) {
    rig.run_one(UpRequest::read(2, block_in_set(4 + miss, 10)));
    rig.settle(20000);
  }
  if (!rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 2, 20000)) return;
  rig.settle();
  std::printf("  X and Y recompressed, %u writes so far\n", writes);

  // One full-sector write of X opens a growth
  const WriteCounts before_x = write_counts(rig);
  rig.run_one(write_full(3, x, random_sector(random)));
  ++writes;
  rig.drain();
  rig.settle();
  const WriteCounts after_x = write_counts(rig);
  std::printf("  write of X: write hits +%u, write misses +%u, growth installs +%u\n",
              after_x.hits - before_x.hits, after_x.misses - before_x.misses,
              after_x.growths - before_x.growths);
  context.require(after_x.growths == before_x.growths + 1, "one growth install of X");
  context.require(after_x.hits == before_x.hits + 1 && after_x.misses == before_x.misses,
                  "the write that grows X counted once, as a hit");

  // Two writes of Y back to back
  rig.master().push(write_full(4, y, random_sector(random)));
  rig.master().push(write_full(5, y + kSectorBytes, random_sector(random)));
  writes += 2;
  rig.drain();
  rig.settle();
  const WriteCounts after_y = write_counts(rig);
  std::printf("  writes of Y: write hits +%u, write misses +%u, growth installs +%u\n",
              after_y.hits - after_x.hits, after_y.misses - after_x.misses,
              after_y.growths - after_x.growths);
  context.require(after_y.growths == after_x.growths + 1, "one growth install of Y");
  context.require(after_y.hits == after_x.hits + 2 && after_y.misses == after_x.misses,
                  "both writes of Y counted once, as hits");

  // Every write accepted since the clear counted once
  std::printf("  %u writes accepted: write hits %u, write misses %u\n", writes, after_y.hits,
              after_y.misses);
  context.require(after_y.hits + after_y.misses == writes,
                  "write hits and write misses add up to the writes accepted");
  rig.finish();
}

// A write to a compressed block whose segment pointer is damaged is dropped
// at the pointer stage with SLVERR. It found the block resident, so it is
// counted once, as a hit, and no growth is installed.
void growth_pointer_error_counts(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(16).limits(1500000, 20000));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 9;
  const uint64_t x = block_in_set(3, set);

  // Make X compressed, as in growth_counts
  rig.regs().clear_counters();
  const auto sector = one_segment_sector();
  rig.run_one(write_full(0, x, sector));
  rig.run_one(write_full(0, x + kSectorBytes, sector));
  rig.run_one(UpRequest::read(1, x + kSectorBytes));
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  for (unsigned miss = 0; miss < 4 && rig.counter(ZF_CNT_RECOMP_COMMITTED) < committed + 1; ++miss) {
    rig.run_one(UpRequest::read(2, block_in_set(4 + miss, 10)));
    rig.settle(20000);
  }
  if (!rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 1, 20000)) return;
  rig.settle();

  // Find X's pointer word. X took way 0 of its empty set, so its tag ID is {0, set, 0}.
  constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
  constexpr unsigned kPointerBits = kSetBits + 6;
  const unsigned code_bits = kPointerBits + secded_check_bits(kPointerBits);
  const uint64_t tag_id = uint64_t(set) << 4;
  std::vector<BackdoorRam*> found;
  for (BackdoorRam* ram : backdoor.find({})) {
    // Macro tiles can pad the word by a few bits above the four pointers
    if (ram->depth() != 32 * uint64_t(kNumSets) || ram->width() < 4 * code_bits ||
        ram->width() >= 4 * code_bits + 8)
      continue;
    bool coded = true;
    for (unsigned k = 0; k < 4; ++k) {
      const uint64_t data = ram->field(tag_id, k * code_bits, kPointerBits);
      const uint64_t check = ram->field(tag_id, k * code_bits + kPointerBits, code_bits - kPointerBits);
      coded = coded && check == secded_check(data, kPointerBits);
    }
    if (coded) found.push_back(ram);
  }
  context.require(found.size() == 1, strf("the pointer RAM word of X found once (%zu)", found.size()));
  if (found.size() != 1) return;

  // Damage pointer 0, the one segment of X
  found.front()->flip(tag_id, 0);
  found.front()->flip(tag_id, 2);

  // The write gets SLVERR and X is dropped
  const WriteCounts before = write_counts(rig);
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  bool failing = true;
  fail_block_while(rig, x, failing);
  rig.run_one(write_full(3, x, random_sector(random)));
  failing = false;
  rig.env->scoreboard.set_hook(nullptr);
  rig.drain();
  rig.settle();
  const WriteCounts after = write_counts(rig);
  std::printf("  write of X with a damaged pointer: write hits +%u, write misses +%u, "
              "growth installs +%u\n",
              after.hits - before.hits, after.misses - before.misses, after.growths - before.growths);
  const uint32_t uncorrectable_after = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  std::printf("  uncorrectable errors +%u, IRQ_STATUS 0x%x\n", uncorrectable_after - uncorrectable,
              rig.regs().irq_status());
  context.require(uncorrectable_after == uncorrectable + 1, "the pointer error counted once as uncorrectable");
  context.require(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  context.require(after.growths == before.growths, "no growth install of X");
  context.require(after.hits == before.hits + 1 && after.misses == before.misses,
                  "the dropped write counted once, as a hit");
  std::printf("  3 writes accepted: write hits %u, write misses %u\n", after.hits, after.misses);
  context.require(after.hits + after.misses == 3,
                  "write hits and write misses add up to the writes accepted");

  // X's writes are lost, and it reads its memory copy
  if (kVariantU) {
    const uint8_t zero[kBlockBytes] = {};
    rig.expected().write_bytes(x, zero, kBlockBytes);
  } else {
    rig.expect_dram_copy(x);
  }
  rig.run_one(UpRequest::read(4, x));
  rig.finish();
}

}  // namespace

void register_count_tests(TestRegistry& registry) {
  registry.add(variant_name("growth_counts"), growth_counts, 901);
  registry.add(variant_name("growth_pointer_error_counts"), growth_pointer_error_counts, 902);
}

}  // namespace zf::top
