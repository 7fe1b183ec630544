// Idle state after assorted workloads

#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "zf_top_idle.h"
#include "zf_top_rig.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

using workload::IntegerForm;
using workload::Kind;

constexpr uint64_t kStoreBase = uint64_t(1) << 20;

// Block data of the stores: pointer blocks, which compress, and random ones
workload::Block store_data(uint64_t block_addr, uint64_t version) {
  const Kind kind = (block_addr / kBlockBytes) % 2 ? Kind::Random : Kind::Pointer;
  return workload::make_block(kind, IntegerForm::SmallRange, workload::kIdleDataSeed, block_addr,
                              version);
}

void push_block_write(TopRig& rig, uint8_t id, uint64_t block_addr, uint64_t version) {
  const workload::Block data = store_data(block_addr, version);
  for (unsigned sector = 0; sector < 2; ++sector)
    rig.master().push(UpRequest::write_sector(id, block_addr + sector * kSectorBytes,
                                              data.data() + sector * kSectorBytes,
                                              ~uint64_t(0)));
}

// Writes blocks upstream and cleans and invalidates the slice, so that the
// later misses fill known data in both variants
bool store_blocks(TopRig& rig, uint64_t base, unsigned count) {
  for (unsigned i = 0; i < count; ++i)
    push_block_write(rig, uint8_t(i % kIdCount), base + kBlockBytes * i, 0);
  if (!rig.drain()) return false;
  if (!rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0) || !rig.settle(100000)) return false;
  std::printf("  %u blocks stored at cycle %llu\n", count,
              static_cast<unsigned long long>(rig.bench().cycle()));
  return true;
}

// Writes pointer blocks at address 0 and reads each once, so that the ticks
// of later misses move referenced blocks and offer them for recompression
bool warm_referenced(TopRig& rig, unsigned count) {
  for (unsigned i = 0; i < count; ++i) {
    const uint64_t block = kBlockBytes * i;
    const workload::Block data = workload::make_block(Kind::Pointer, IntegerForm::SmallRange,
                                                      workload::kIdleDataSeed, block, 0);
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.master().push(UpRequest::write_sector(uint8_t(i % kIdCount),
                                                block + sector * kSectorBytes,
                                                data.data() + sector * kSectorBytes, ~uint64_t(0)));
  }
  if (!rig.drain()) return false;
  for (unsigned i = 0; i < count; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), kBlockBytes * i + kSectorBytes));
  if (!rig.drain()) return false;
  std::printf("  %u referenced pointer blocks resident at cycle %llu\n", count,
              static_cast<unsigned long long>(rig.bench().cycle()));
  return true;
}

// Seed 1 takes the blocks in address order, other seeds in an order drawn
// from the seed when asked
void push_misses(TopRig& rig, uint64_t base, unsigned count, bool shuffle = true) {
  const std::vector<unsigned> order = block_order(shuffle ? rig.context.seed : 1, count);
  for (unsigned i = 0; i < count; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), base + kBlockBytes * order[i]));
}

// Read misses back to back, after referenced blocks or into an empty slice
void after_misses(TestContext& context, unsigned count, unsigned latency, bool warm) {
  TopRig rig(context, idle_options(latency, latency));
  if (!rig.start() || !store_blocks(rig, kStoreBase, count)) return;
  if (warm && !warm_referenced(rig, 64)) return;
  push_misses(rig, kStoreBase, count);
  if (!rig.drain()) return;
  const std::string workload = strf("%u read misses at DRAM latency %u%s", count, latency,
                                    warm ? "" : " into an empty slice");
  idle_window(rig, rig.bench().cycle(), workload.c_str());
  std::printf("  recompressions dropped %u\n", rig.counter(ZF_CNT_RECOMP_DROPPED));
  rig.finish();
}

// Full-sector write misses back to back, each allocating its block
void after_write_misses(TestContext& context) {
  TopRig rig(context, idle_options(20, 100));
  if (!rig.start() || !warm_referenced(rig, 64)) return;
  for (unsigned i = 0; i < 128; ++i) {
    const workload::Block data = store_data(kStoreBase + kBlockBytes * i, 1);
    rig.master().push(UpRequest::write_sector(uint8_t(i % kIdCount), kStoreBase + kBlockBytes * i,
                                              data.data(), ~uint64_t(0)));
  }
  if (!rig.drain()) return;
  idle_window(rig, rig.bench().cycle(), "128 full-sector write misses");
  rig.finish();
}

// Partial-strobe writes back to back into stored blocks that are not cached
void after_partial_writes(TestContext& context) {
  TopRig rig(context, idle_options(20, 100));
  if (!rig.start() || !store_blocks(rig, kStoreBase, 128) || !warm_referenced(rig, 64)) return;
  Random random(context.seed);
  for (unsigned i = 0; i < 128; ++i) {
    uint64_t strobe = random.next();
    if (strobe == ~uint64_t(0) || strobe == 0) strobe = 0x00FF00FF00FF00FFull;
    rig.master().push(write_strobed(uint8_t(i % kIdCount),
                                    kStoreBase + kBlockBytes * i + kSectorBytes * (i % 2),
                                    random_sector(random), strobe));
  }
  if (!rig.drain()) return;
  idle_window(rig, rig.bench().cycle(), "128 partial-strobe writes");
  rig.finish();
}

// Dirty blocks in every way of every set, then read misses that evict them,
// spread over the first sets given
void after_dirty_evictions(TestContext& context, unsigned latency_min, unsigned latency_max,
                           unsigned sets) {
  TopRig rig(context, idle_options(latency_min, latency_max));
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned dirty = kNumSets * 16;
  for (unsigned i = 0; i < dirty; ++i)
    rig.master().push(write_full(uint8_t(i % kIdCount), kBlockBytes * i, random_sector(random)));
  if (!rig.drain()) return;
  std::printf("  %u blocks made dirty\n", dirty);

  // Reference every fourth of them
  for (unsigned i = 0; i < dirty; i += 4)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), kBlockBytes * i));
  if (!rig.drain()) return;
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);

  // Misses in address order within the sets
  const unsigned misses = 2 * kNumSets;
  for (unsigned i = 0; i < misses; ++i) {
    const uint64_t block = i % sets + uint64_t(kNumSets) * (i / sets);
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), kStoreBase + kBlockBytes * block));
  }
  if (!rig.drain()) return;
  const uint64_t last_response = rig.bench().cycle();
  const unsigned outstanding = rig.dram().writes_outstanding();
  idle_window(rig, last_response, "write-backs of dirty victims");
  const uint32_t issued = rig.counter(ZF_CNT_WRITE_BACKS) - write_backs;
  std::printf("  write-backs during the reads %u\n", issued);
  context.require(outstanding > 0, "write-backs under way at the last R beat");
  rig.finish();
}

// Random reads and writes over 1 MiB with compressible and raw data
void after_random_mix(TestContext& context) {
  TopRig rig(context, idle_options(20, 120));
  if (!rig.start()) return;
  const workload::DataMap map(workload::kShareFootprint, workload::kShareDataSeed);
  workload::RequestStream stream(map, context.seed, false);
  unsigned writes = 0;
  for (unsigned i = 0; i < 4000; ++i) {
    const workload::Request request = stream.next();
    const uint8_t id = uint8_t(i % kIdCount);
    if (request.write) {
      rig.master().push(
          UpRequest::write_sector(id, request.addr, request.data.data(), request.strobes));
      ++writes;
    } else {
      rig.master().push(UpRequest::read(id, request.addr));
    }
  }
  if (!rig.drain(400000)) return;
  idle_window(rig, rig.bench().cycle(), "a random mix over 1 MiB");
  std::printf("  %u requests, %u of them writes; %u evictions, %u write-backs\n", 4000, writes,
              rig.counter(ZF_CNT_EVICTIONS), rig.counter(ZF_CNT_WRITE_BACKS));
  rig.finish();
}

// The last responses of a stream held back by the master
void after_held_responses(TestContext& context, bool writes) {
  TopRig rig(context, idle_options(40, 40));
  if (!rig.start() || (!writes && !store_blocks(rig, kStoreBase, 64)) ||
      !warm_referenced(rig, 64))
    return;
  Bench& bench = rig.bench();
  UpstreamMaster& master = rig.master();
  if (writes) {
    for (unsigned i = 0; i < 64; ++i) {
      const workload::Block data = store_data(kStoreBase + kBlockBytes * i, 1);
      master.push(UpRequest::write_sector(uint8_t(i), kStoreBase + kBlockBytes * i, data.data(),
                                          ~uint64_t(0)));
    }
  } else {
    push_misses(rig, kStoreBase, 64);
  }

  // Hold the last four responses for 300 cycles
  auto done = [&] { return writes ? master.writes_done() : master.reads_done(); };
  if (!bench.run_until([&] { return done() >= 60; }, 100000, "60 responses")) return;
  master.hold_responses(true);
  bench.run(300);
  const uint64_t held = done();
  master.hold_responses(false);
  if (!rig.drain()) return;
  std::printf("  responses held for 300 cycles after %llu of 64\n",
              static_cast<unsigned long long>(held));
  idle_window(rig, bench.cycle(), writes ? "64 writes with bready held low at the end"
                                         : "64 read misses with rready held low at the end");
  rig.finish();
}

// One request after a long quiet stretch
void after_single(TestContext& context, bool write) {
  TopRig rig(context, idle_options(60, 60));
  if (!rig.start() || !store_blocks(rig, kStoreBase, 2)) return;
  rig.bench().run(5000);
  if (write) {
    const workload::Block data = store_data(kStoreBase + kBlockBytes, 2);
    rig.run_one(UpRequest::write_sector(3, kStoreBase + kBlockBytes, data.data(), ~uint64_t(0)));
  } else {
    rig.run_one(UpRequest::read(3, kStoreBase));
  }
  idle_window(rig, rig.bench().cycle(), write ? "one write" : "one read miss");
  rig.finish();
}

// Maintenance right after writes: the idle count starts when MAINT_BUSY falls
void after_maintenance(TestContext& context, bool whole) {
  TopRig rig(context, idle_options(60, 120));
  if (!rig.start() || !warm_referenced(rig, 64)) return;
  const unsigned count = whole ? 256 : 64;
  for (unsigned i = 0; i < count; ++i) push_block_write(rig, uint8_t(i % kIdCount),
                                                        kStoreBase + kBlockBytes * i, 1);
  if (!rig.drain()) return;
  const uint64_t last_block = kStoreBase + kBlockBytes * (count - 1);
  if (!rig.maintain(whole ? ZF_MAINT_OP_CLEAN : ZF_MAINT_OP_CLEAN_INVALIDATE, whole, last_block))
    return;
  idle_window(rig, rig.bench().cycle(),
              whole ? "a whole-slice clean of 256 dirty blocks"
                    : "a by-address clean-invalidate after 64 writes");
  rig.finish();
}

// A by-address clean-invalidate started at the last R beat of a miss stream,
// with recompression still busy: the idle count starts when MAINT_BUSY falls
void after_maintenance_on_misses(TestContext& context) {
  TopRig rig(context, idle_options(20, 20));
  if (!rig.start() || !store_blocks(rig, kStoreBase, 64) || !warm_referenced(rig, 64)) return;
  push_misses(rig, kStoreBase, 64);
  if (!rig.drain()) return;
  const uint64_t last_response = rig.bench().cycle();
  if (!rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, false, kStoreBase)) return;
  std::printf("  MAINT_BUSY fell %llu cycles after the last R beat\n",
              static_cast<unsigned long long>(rig.bench().cycle() - last_response));
  idle_window(rig, rig.bench().cycle(), "a by-address clean-invalidate after 64 read misses");
  rig.finish();
}

// COMP_ENABLE cleared and set again in the first idle cycles after misses
void after_comp_toggle(TestContext& context) {
  TopRig rig(context, idle_options(20, 20));
  if (!rig.start() || !store_blocks(rig, kStoreBase, 128) || !warm_referenced(rig, 64)) return;
  push_misses(rig, kStoreBase, 128);
  if (!rig.drain()) return;
  const uint64_t last_response = rig.bench().cycle();
  context.require(rig.regs().set_enable(true, false), "COMP_ENABLE cleared");
  context.require(rig.regs().set_enable(true, true), "COMP_ENABLE set again");
  std::printf("  COMP_ENABLE cleared and set again by idle cycle %llu\n",
              static_cast<unsigned long long>(rig.bench().cycle() - last_response));
  idle_window(rig, last_response, "128 read misses and a COMP_ENABLE toggle");
  rig.finish();
}

// A miss stream that overflows the recompression queue
void after_recomp_full(TestContext& context) {
  TopRig rig(context, idle_options(20, 20));
  if (!rig.start() || !store_blocks(rig, kStoreBase, 256) || !warm_referenced(rig, 512)) return;
  const uint32_t dropped = rig.counter(ZF_CNT_RECOMP_DROPPED);
  push_misses(rig, kStoreBase, 256);
  if (!rig.drain()) return;
  const uint64_t last_response = rig.bench().cycle();
  idle_window(rig, last_response, "256 read misses with the recompression queue full");
  const uint32_t overflow = rig.counter(ZF_CNT_RECOMP_DROPPED) - dropped;
  std::printf("  recompressions dropped during the misses %u\n", overflow);
  context.require(overflow > 0, "the misses overflowed the recompression queue");
  rig.finish();
}

// Hits on the referenced blocks once recompression has packed some of them
void after_compressed_hits(TestContext& context, bool writes) {
  TopRig rig(context, idle_options(20, 20));
  if (!rig.start() || !store_blocks(rig, kStoreBase, 128) || !warm_referenced(rig, 64)) return;

  // Misses whose ticks offer the referenced blocks, then let the work finish.
  // Keep them in address order, because some shuffled orders on variant U
  // let no recompression commit.
  push_misses(rig, kStoreBase, 128, false);
  if (!rig.drain()) return;

  // Keep the port busy with hits on one missed block, because no recompression
  // starts once the port has been quiet for 16 cycles
  for (unsigned i = 0; i < 256; ++i) {
    if (!rig.run_one(UpRequest::read(0, kStoreBase))) return;
  }
  if (!rig.settle(100000)) return;
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  std::printf("  recompressions before the hits: %u started, %u committed, %u aborted, %u skipped, "
              "%u dropped\n",
              rig.counter(ZF_CNT_RECOMP_STARTED), committed, rig.counter(ZF_CNT_RECOMP_ABORTED),
              rig.counter(ZF_CNT_RECOMP_SKIPPED), rig.counter(ZF_CNT_RECOMP_DROPPED));
  context.require(committed > 0, "blocks recompressed before the hits");

  // Hits on every referenced block, back to back
  Random random(context.seed);
  for (unsigned i = 0; i < 64; ++i) {
    const uint64_t sector = kBlockBytes * i + kSectorBytes * (i % 2);
    if (writes)
      rig.master().push(write_strobed(uint8_t(i), sector, random_sector(random),
                                      0x0000FFFF0000FFFFull));
    else
      rig.master().push(UpRequest::read(uint8_t(i), sector));
  }
  if (!rig.drain()) return;
  idle_window(rig, rig.bench().cycle(),
              writes ? "64 partial writes after recompression" : "64 read hits after recompression");
  rig.finish();
}

}  // namespace

void register_idle_after_tests(TestRegistry& registry) {
  // A case that fails on only some of seeds 1 to 4 runs on one of those, so
  // that the suite's single run shows the failure
  auto misses = [&registry](unsigned count, unsigned latency, bool warm, uint64_t seed) {
    const char* base = warm ? "idle_after_misses_%u_lat%u" : "idle_after_cold_misses_%u_lat%u";
    registry.add(variant_name(strf(base, count, latency).c_str()),
                 [count, latency, warm](TestContext& context) {
                   after_misses(context, count, latency, warm);
                 },
                 seed);
  };
  misses(64, 20, true, 3);
  misses(128, 20, true, 1);
  misses(64, 300, true, 1);
  misses(128, 300, true, 1);
  misses(128, 20, false, 1);
  registry.add(variant_name("idle_after_write_misses"), after_write_misses);
  registry.add(variant_name("idle_after_partial_writes"), after_partial_writes);
  registry.add(variant_name("idle_after_dirty_evictions"),
               [](TestContext& context) { after_dirty_evictions(context, 150, 250, kNumSets); });
  registry.add(variant_name("idle_after_dirty_evictions_fast"),
               [](TestContext& context) { after_dirty_evictions(context, 20, 40, kNumSets); }, 4);
  registry.add(variant_name("idle_after_dirty_evictions_rated"),
               [](TestContext& context) { after_dirty_evictions(context, 60, 200, kNumSets); });
  // Misses into 8 sets keep the write-backs of their dirty victims close to
  // the last R beat at every latency
  registry.add(variant_name("idle_after_dirty_evictions_dense"),
               [](TestContext& context) { after_dirty_evictions(context, 150, 250, 8); });
  registry.add(variant_name("idle_after_dirty_evictions_dense_fast"),
               [](TestContext& context) { after_dirty_evictions(context, 20, 40, 8); });
  registry.add(variant_name("idle_after_dirty_evictions_dense_rated"),
               [](TestContext& context) { after_dirty_evictions(context, 60, 200, 8); });
  registry.add(variant_name("idle_after_random_mix"), after_random_mix, 4);
  registry.add(variant_name("idle_after_rready_held"),
               [](TestContext& context) { after_held_responses(context, false); }, 4);
  registry.add(variant_name("idle_after_bready_held"),
               [](TestContext& context) { after_held_responses(context, true); });
  registry.add(variant_name("idle_after_single_read"),
               [](TestContext& context) { after_single(context, false); });
  registry.add(variant_name("idle_after_single_write"),
               [](TestContext& context) { after_single(context, true); });
  registry.add(variant_name("idle_after_maint_whole"),
               [](TestContext& context) { after_maintenance(context, true); });
  registry.add(variant_name("idle_after_maint_block"),
               [](TestContext& context) { after_maintenance(context, false); });
  registry.add(variant_name("idle_after_maint_on_misses"), after_maintenance_on_misses);
  registry.add(variant_name("idle_after_comp_toggle"), after_comp_toggle);
  registry.add(variant_name("idle_after_recomp_full"), after_recomp_full);
  registry.add(variant_name("idle_after_read_hits"),
               [](TestContext& context) { after_compressed_hits(context, false); });
  registry.add(variant_name("idle_after_write_hits"),
               [](TestContext& context) { after_compressed_hits(context, true); });
}

}  // namespace zf::top
