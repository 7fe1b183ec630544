// Ordering cases found by the ordering models, driven at the ports

#include <cstdio>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Reads streamed over three arrays' worth of blocks keep reclaim picking global victims
TrafficGenerator pressure_traffic(uint64_t seed) {
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 3 * kArrayBytes;
  traffic.write_share = 0.3;
  traffic.unsupported_share = 0.0;
  traffic.ids = 32;
  return TrafficGenerator(seed, traffic);
}

// Write merged after the MSHR started writing its block into the data array
void mshr_merge_after_port_b_write(TestContext& context) {
  RigOptions options;
  options.backpressure = false;
  options.dram_min = options.dram_max = 20;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);

  // Second write swept across the fill return and the install
  for (unsigned delay = 0; delay < 64 && !rig.bench().stopped(); delay += 2) {
    const uint64_t block = 0x80000 + kBlockBytes * 5 * delay;
    rig.master().push(write_full(0, block, random_sector(random)));
    rig.bench().run_until([&] { return rig.master().queued() == 0; }, 1000,
                          "first write accepted");
    rig.bench().run(delay);
    rig.master().push(write_full(0, block, random_sector(random)));
    rig.drain();
    rig.run_one(UpRequest::read(0, block));
  }
  rig.finish();
}

// Two misses in consecutive cycles with one MSHR free
void mshr_taken_twice(TestContext& context) {
  RigOptions options;
  options.dram_min = options.dram_max = 400;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);
  auto filled = [](unsigned round, unsigned i) {
    return 0x40000 * (round + 1) + kBlockBytes * 3 * i;
  };
  auto written = [](unsigned round) { return 0xE0000 + kBlockBytes * (2 * round + 1); };
  auto missed = [](unsigned round) { return 0xF0000 + kBlockBytes * (2 * round + 7); };

  // Variant U fills only blocks that were written
  if (kVariantU) {
    std::vector<uint64_t> blocks;
    for (unsigned round = 0; round < 3; ++round) {
      for (unsigned i = 0; i < 31; ++i) blocks.push_back(filled(round, i));
      blocks.push_back(written(round));
      blocks.push_back(missed(round));
    }
    if (!rig.store_raw_blocks(random, blocks, 200000)) return;
  }

  for (unsigned round = 0; round < 3 && !rig.bench().stopped(); ++round) {
    // 31 fills held by the slow memory
    for (unsigned i = 0; i < 31; ++i) rig.master().push(UpRequest::read(uint8_t(i), filled(round, i)));
    rig.bench().run_until([&] { return rig.downstream->reads_outstanding >= 31; }, 5000,
                          "31 fills outstanding");

    // A write and a read miss back to back
    const uint64_t a = written(round);
    const uint64_t c = missed(round);
    rig.master().push(write_full(40, a, random_sector(random)));
    rig.bench().run(round);
    rig.master().push(UpRequest::read(41, c));
    rig.drain();
    rig.run_one(UpRequest::read(42, a));
  }
  std::printf("  at most %u block reads outstanding downstream\n",
              rig.downstream->max_reads_outstanding);
  context.require(rig.downstream->max_reads_outstanding <= 32, "at most 32 fills outstanding");
  rig.finish();
}

// Two write-backs of one block: the second waits for the first response
void store_write_back_order(TestContext& context) {
  RigOptions options;
  options.cycle_limit = 600000;
  options.smt_size = 16 * kArrayBytes;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned set = 9;

  for (unsigned round = 0; round < 3 && !rig.bench().stopped(); ++round) {
    const uint64_t a = block_in_set(1 + round, set);
    rig.run_one(UpRequest::read(0, a));
    rig.run_one(write_full(0, a, random_sector(random)));

    // First write-back slow, by a clean that stays busy
    rig.dram().config().latency_min = rig.dram().config().latency_max = 300;
    rig.regs().maintain(ZF_MAINT_OP_CLEAN, false, a, 0);
    rig.run_one(write_full(0, a + 64, random_sector(random)));

    // Second write-back fast, by set-local evictions of the crowded set
    rig.dram().config().latency_min = rig.dram().config().latency_max = 5;
    for (unsigned t = 0; t < 40; ++t)
      rig.master().push(UpRequest::read(uint8_t(1 + t % 60), block_in_set(10 + 40 * round + t, set)));
    rig.drain();
    const uint64_t start = rig.bench().cycle();
    while (!rig.bench().stopped() && rig.bench().cycle() - start < 20000 &&
           (rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK)) {
    }
    rig.dram().config().latency_min = 10;
    rig.dram().config().latency_max = 60;
    rig.run_one(UpRequest::read(0, a));
    rig.run_one(UpRequest::read(0, a + 64));
    std::printf("  round %u: evictions %u, write-backs %u\n", round,
                rig.counter(ZF_CNT_EVICTIONS), rig.counter(ZF_CNT_WRITE_BACKS));
  }
  rig.maintain(ZF_MAINT_OP_CLEAN, true, 0);
  rig.compare_memory(0, kVariantU ? rig.layout.smt_size : 0x100000);
  rig.finish();
}

// Installs in a set at its chain limit while reclaim picks global victims
void victim_picked_before_install_write(TestContext& context) {
  RigOptions options;
  options.cycle_limit = 800000;
  options.smt_size = 16 * kArrayBytes;
  TopRig rig(context, options);
  if (!rig.start()) return;
  TrafficGenerator pressure = pressure_traffic(context.seed);

  // Reclaim active: more blocks than the array holds raw
  for (unsigned i = 0; i < 2500; ++i) rig.master().push(pressure.next());
  rig.drain(400000);

  for (unsigned round = 0; round < 4 && !rig.bench().stopped(); ++round) {
    const unsigned set = 3 + 17 * round;
    for (unsigned t = 0; t < 32; ++t)
      rig.master().push(UpRequest::read(uint8_t(32 + t), block_in_set(0x40 + t, set)));
    rig.drain();

    // Further misses to the full set among the pressure traffic
    for (unsigned t = 0; t < 24; ++t) {
      rig.master().push(UpRequest::read(uint8_t(32 + t), block_in_set(0x80 + t + 32 * round, set)));
      for (unsigned i = 0; i < 8; ++i) rig.master().push(pressure.next());
    }
    rig.drain();
    for (unsigned t = 0; t < 24; ++t)
      rig.master().push(UpRequest::read(uint8_t(t), block_in_set(0x80 + t + 32 * round, set) + 64));
    rig.drain();
  }
  std::printf("  evictions %u, orphan tags %u\n", rig.counter(ZF_CNT_EVICTIONS),
              rig.counter(ZF_CNT_DROPPED_ORPHAN_TAGS));
  rig.finish();
}

// A chain walk for a partial-tag alias while the chained block is a global victim
void walker_replay_issue_stall(TestContext& context) {
  RigOptions options;
  options.cycle_limit = 800000;
  options.smt_size = 32 * kArrayBytes;
  TopRig rig(context, options);
  if (!rig.start()) return;
  TrafficGenerator pressure = pressure_traffic(context.seed);
  for (unsigned i = 0; i < 2500; ++i) rig.master().push(pressure.next());
  rig.drain(400000);

  // Tag b below 256 and tag 0x100 | (b ^ 1) share the partial tag b
  for (unsigned round = 0; round < 6 && !rig.bench().stopped(); ++round) {
    const unsigned set = 11 + 13 * round;
    for (unsigned t = 0; t < 16; ++t)
      rig.run_one(UpRequest::read(uint8_t(t), block_in_set(0x40 + t, set)));
    const uint64_t b = block_in_set(0x60 + round, set);
    const uint64_t a = block_in_set(0x100 | ((0x60 + round) ^ 1), set);
    rig.run_one(UpRequest::read(50, b));
    for (unsigned i = 0; i < 16; ++i) rig.master().push(pressure.next());
    rig.bench().run(round * 3);
    rig.master().push(UpRequest::read(51, a));
    for (unsigned i = 0; i < 16; ++i) rig.master().push(pressure.next());
    rig.drain();
    rig.master().push(UpRequest::read(52, b + 64));
    rig.master().push(UpRequest::read(53, a + 64));
    rig.drain();
  }
  rig.finish();
}

// A miss whose write stage meets the write response of its block's write-back
void writeback_response_before_write_stage(TestContext& context) {
  RigOptions options;
  options.backpressure = false;
  options.dram_min = options.dram_max = 30;
  options.cycle_limit = 600000;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);

  for (unsigned delay = 0; delay < 80 && !rig.bench().stopped(); delay += 2) {
    const uint64_t b = 0x40000 + kBlockBytes * 7 * delay;
    rig.run_one(write_full(0, b, random_sector(random)));
    rig.regs().maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, false, b, 0);
    rig.bench().run(delay);
    rig.run_one(UpRequest::read(1, b));
    const uint64_t start = rig.bench().cycle();
    while (!rig.bench().stopped() && rig.bench().cycle() - start < 20000 &&
           (rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK)) {
    }
  }
  rig.finish();
}

}  // namespace

void register_ordering_tests(TestRegistry& registry) {
  registry.add(variant_name("mshr_merge_after_port_b_write"), mshr_merge_after_port_b_write, 401);
  registry.add(variant_name("mshr_taken_twice"), mshr_taken_twice, 402);
  registry.add(variant_name("store_write_back_order"), store_write_back_order, 403);
  registry.add(variant_name("victim_picked_before_install_write"),
               victim_picked_before_install_write, 404);
  registry.add(variant_name("walker_replay_issue_stall"), walker_replay_issue_stall, 405);
  registry.add(variant_name("writeback_response_before_write_stage"),
               writeback_response_before_write_stage, 406);
}

}  // namespace zf::top
