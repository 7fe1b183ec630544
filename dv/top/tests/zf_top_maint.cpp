// Maintenance: whole slice and by address

#include <cstdio>
#include <cstring>
#include <functional>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

using BlockBytes = std::array<uint8_t, kBlockBytes>;

BlockBytes expected_block(TopRig& rig, uint64_t block) {
  BlockBytes bytes;
  rig.expected().read_bytes(block, bytes.data(), kBlockBytes);
  return bytes;
}

bool maint_done_raised(TopRig& rig) {
  const bool raised = rig.regs().irq_status() & ZF_IRQ_MAINT_DONE_MASK;
  rig.regs().clear_irq(ZF_IRQ_MAINT_DONE_MASK);
  return raised;
}

// Whole-slice clean, then memory compared with the scoreboard; then
// clean-invalidate and invalidate
void whole_clean_compare(TestContext& context) {
  RigOptions options;
  options.cycle_limit = 800000;
  TopRig rig(context, options);
  if (!rig.start()) return;
  const uint64_t footprint = 2 * kArrayBytes;
  const uint64_t covered = kVariantU ? rig.layout.smt_size : footprint;
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = footprint;
  traffic.write_share = 0.6;
  TrafficGenerator generator(context.seed, traffic);
  Random random(context.seed);

  // Clean: every dirty block reaches memory
  for (unsigned i = 0; i < 3000; ++i) rig.master().push(generator.next());
  rig.drain(400000);
  rig.maintain(ZF_MAINT_OP_CLEAN, true, 0);
  context.require(maint_done_raised(rig), "MAINT_DONE after the whole clean");
  context.require(rig.compare_memory(0, covered) == 0, "memory equals the scoreboard after clean");

  // Clean-invalidate: memory again, and the next reads all miss
  for (unsigned i = 0; i < 1500; ++i) rig.master().push(generator.next());
  rig.drain(400000);
  rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0);
  context.require(maint_done_raised(rig), "MAINT_DONE after the whole clean-invalidate");
  context.require(rig.compare_memory(0, covered) == 0,
                  "memory equals the scoreboard after clean-invalidate");
  for (unsigned pool = 0; pool < 4; ++pool)
    context.require(rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool))) == 0,
                    strf("pool %u empty after clean-invalidate", pool));
  rig.regs().clear_counters();
  for (unsigned i = 0; i < 32; ++i) rig.run_one(UpRequest::read(uint8_t(i), kBlockBytes * 37 * i));
  context.require(rig.counter(ZF_CNT_READ_HITS) == 0 && rig.counter(ZF_CNT_READ_MISSES) == 32,
                  "reads after clean-invalidate all miss");

  // Invalidate: writes to resident blocks are lost and memory is read again
  std::vector<std::pair<uint64_t, BlockBytes>> saved;
  for (unsigned i = 0; i < 32; ++i) {
    const uint64_t block = kBlockBytes * 37 * i;
    saved.emplace_back(block, expected_block(rig, block));
    rig.master().push(write_full(uint8_t(i), block + kSectorBytes * (i % 2), random_sector(random)));
  }
  rig.drain();
  rig.maintain(ZF_MAINT_OP_INVALIDATE, true, 0);
  for (const auto& [block, bytes] : saved) rig.expected().write_bytes(block, bytes.data(), kBlockBytes);
  for (unsigned i = 0; i < 32; ++i)
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.master().push(UpRequest::read(uint8_t(i), kBlockBytes * 37 * i + kSectorBytes * sector));
  rig.drain();

  // A final clean leaves memory equal to the scoreboard
  for (unsigned i = 0; i < 1000; ++i) rig.master().push(generator.next());
  rig.drain(400000);
  rig.maintain(ZF_MAINT_OP_CLEAN, true, 0);
  context.require(rig.compare_memory(0, covered) == 0, "memory equals the scoreboard at the end");
  rig.finish();
}

enum class BlockState { kDirty, kClean, kAbsent, kOpenReadMiss, kOpenWriteMiss };

const char* state_name(BlockState state) {
  switch (state) {
    case BlockState::kDirty:
      return "dirty";
    case BlockState::kClean:
      return "clean";
    case BlockState::kAbsent:
      return "absent";
    case BlockState::kOpenReadMiss:
      return "open read miss";
    default:
      return "open write miss";
  }
}

// Clean, invalidate and clean-invalidate by address while other traffic runs
void maint_by_address(TestContext& context) {
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  options.cycle_limit = 800000;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);

  // Background traffic on a region that fits the array, so nothing is evicted
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = kArrayBytes / 4;
  traffic.ids = 32;
  TrafficGenerator generator(context.seed, traffic);
  const uint64_t directed = kArrayBytes / 2;
  unsigned index = 0;
  uint64_t target = ~uint64_t(0);
  bool target_accepted = false;
  Watcher watcher([&] {
    const AxiPins& up = rig.bench().pins.up;
    if ((up.ar.fire() && up.ar.addr == target) || (up.aw.fire() && up.aw.addr == target))
      target_accepted = true;
  });
  rig.bench().attach(watcher);

  for (unsigned op : {ZF_MAINT_OP_CLEAN, ZF_MAINT_OP_INVALIDATE, ZF_MAINT_OP_CLEAN_INVALIDATE}) {
    for (BlockState state : {BlockState::kDirty, BlockState::kClean, BlockState::kAbsent,
                             BlockState::kOpenReadMiss, BlockState::kOpenWriteMiss}) {
      if (rig.bench().stopped()) break;
      const uint64_t block = directed + kBlockBytes * 3 * index++;
      const uint8_t id = uint8_t(32 + index % 32);

      // Block state, with its memory copy before any write
      const BlockBytes memory_copy = expected_block(rig, block);
      if (state == BlockState::kDirty || state == BlockState::kClean)
        rig.run_one(UpRequest::read(id, block));
      if (state == BlockState::kDirty) rig.run_one(write_full(id, block + 64, random_sector(random)));
      const BlockBytes written = expected_block(rig, block);
      BlockBytes performed = written;
      target = state == BlockState::kOpenReadMiss ? block + 64 : block;
      target_accepted = false;
      if (state == BlockState::kOpenReadMiss) {
        rig.master().push(UpRequest::read(id, target));
      } else if (state == BlockState::kOpenWriteMiss) {
        const auto data = random_sector(random);
        std::memcpy(performed.data(), data.data(), kSectorBytes);
        rig.master().push(write_full(id, target, data));
      }
      for (unsigned i = 0; i < 300; ++i) rig.master().push(generator.next());
      if (state == BlockState::kOpenReadMiss || state == BlockState::kOpenWriteMiss)
        rig.bench().run_until([&] { return target_accepted; }, 20000, "directed request accepted");

      // Start among the traffic; a second START while busy is refused
      rig.bench().run(50);
      context.require(rig.regs().maintain(op, false, block, 0), "START accepted");
      if (state == BlockState::kDirty && op != ZF_MAINT_OP_INVALIDATE) {
        context.require(!rig.regs().write(ZF_REG_MAINT_CTRL, ZF_MAINT_CTRL_START_MASK | op),
                        "START while busy refused");
        context.require(!rig.regs().write(ZF_REG_MAINT_ADDR_LO, 0),
                        "MAINT_ADDR write while busy refused");
      }
      const uint64_t start = rig.bench().cycle();
      while (!rig.bench().stopped() && rig.bench().cycle() - start < 50000 &&
             (rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK)) {
      }
      const bool busy = rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK;
      context.require(!busy, strf("op %u on a %s block completes", op, state_name(state)));
      context.require(maint_done_raised(rig), "MAINT_DONE raised");

      // Memory after a clean form; the lost write after an invalidate
      const bool open = state == BlockState::kOpenReadMiss || state == BlockState::kOpenWriteMiss;
      if (op != ZF_MAINT_OP_INVALIDATE && !kVariantU) {
        uint64_t first = 0;
        const uint64_t differ =
            rig.dram().memory().compare_known(rig.expected(), block, kBlockBytes, &first);
        context.require(differ == 0, strf("op %u on a %s block: memory holds the block (%llu "
                                          "bytes differ)",
                                          op, state_name(state),
                                          static_cast<unsigned long long>(differ)));
      }
      if (op == ZF_MAINT_OP_INVALIDATE) {
        const bool lost = state == BlockState::kDirty || state == BlockState::kOpenWriteMiss;
        const BlockBytes& now = lost ? memory_copy : (open ? performed : written);
        rig.expected().write_bytes(block, now.data(), kBlockBytes);
      }

      // Read the block back among the traffic
      rig.master().push(UpRequest::read(id, block));
      rig.master().push(UpRequest::read(id, block + 64, kBurstWrap));
      rig.drain();
      std::printf("  op %u on a %s block done\n", op, state_name(state));
    }
  }
  rig.maintain(ZF_MAINT_OP_CLEAN, true, 0);
  rig.compare_memory(0, kVariantU ? rig.layout.smt_size : kArrayBytes);
  rig.finish();
}

}  // namespace

void register_maint_tests(TestRegistry& registry) {
  registry.add(variant_name("whole_clean_compare"), whole_clean_compare, 301);
  registry.add(variant_name("maint_by_address"), maint_by_address, 302);
}

}  // namespace zf::top
