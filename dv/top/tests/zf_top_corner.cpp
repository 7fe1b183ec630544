// Corner cases of the requirements

#include <cstdio>
#include <cstring>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

// A set at its chain limit crowded with busy blocks while installs need a victim
void chain_limit_no_free_tag(TestContext& context) {
  TopRig rig(context, RigOptions().latency(100, 200).arrays(16).limits(600000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned set = 21;

  // 32 blocks fill the set: 16 ways and 8 nodes of two slots
  for (unsigned t = 0; t < 32; ++t)
    rig.master().push(UpRequest::read(uint8_t(t), block_in_set(1 + t, set)));
  rig.drain();

  // Hits and writes on the resident blocks keep them busy while new blocks miss
  for (unsigned round = 0; round < 6 && !rig.bench().stopped(); ++round) {
    for (unsigned i = 0; i < 64; ++i) {
      const uint8_t id = uint8_t(i);
      if (i % 4 == 3) {
        rig.master().push(UpRequest::read(id, block_in_set(40 + 20 * round + i / 4, set)));
      } else {
        const uint64_t block = block_in_set(1 + random.below(32), set) + kSectorBytes * (i % 2);
        if (random.chance(0.4))
          rig.master().push(write_full(id, block, random_sector(random)));
        else
          rig.master().push(UpRequest::read(id, block));
      }
    }
    rig.drain();
  }
  std::printf("  evictions %u\n", rig.counter(ZF_CNT_EVICTIONS));
  context.require(rig.counter(ZF_CNT_EVICTIONS) > 0, "set-local victims were taken");
  rig.finish();
}

// A write grows a one-segment block to four while misses hold the free segments
void growth_empty_pool(TestContext& context) {
  TopRig rig(context, RigOptions().latency(100, 200).arrays(16).limits(1500000));
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t x = 0x3F0000;
  uint64_t next_block = 0;
  auto stream_writes = [&](unsigned count) {
    rig.push_sector_writes(random, next_block, count, 48);
    next_block += uint64_t(count) * kBlockBytes;
  };

  // Fill the array with dirty raw blocks so reclaim runs
  stream_writes(unsigned(kArrayBytes / kBlockBytes) + 256);
  rig.drain(600000);

  // X enters pool 0 referenced and is recompressed when it reaches the head
  const auto sector = one_segment_sector();
  rig.run_one(write_full(50, x, sector));
  rig.run_one(write_full(50, x + 64, sector));
  rig.run_one(UpRequest::read(50, x + 64));
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  for (unsigned round = 0; round < 40 && !rig.bench().stopped(); ++round) {
    stream_writes(128);
    rig.drain(200000);
    if (rig.counter(ZF_CNT_RECOMP_COMMITTED) > committed) break;
  }
  context.require(rig.counter(ZF_CNT_RECOMP_COMMITTED) > committed, "X recompressed");

  // Grow X among a burst of misses that take every free segment
  const uint32_t growth = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  stream_writes(96);
  rig.bench().run(300);
  auto data = random_sector(random);
  rig.master().push(write_full(51, x, data));
  stream_writes(64);
  rig.drain(200000);
  rig.master().push(UpRequest::read(52, x));
  rig.master().push(UpRequest::read(53, x + 64, kBurstWrap));
  rig.drain();
  std::printf("  growth installs %u, recompressions committed %u\n",
              rig.counter(ZF_CNT_GROWTH_INSTALLS) - growth,
              rig.counter(ZF_CNT_RECOMP_COMMITTED));
  context.require(rig.counter(ZF_CNT_GROWTH_INSTALLS) == growth + 1, "one growth install of X");
  rig.finish();
}

// Reads of a block at every point of its recompression
void hit_during_recomp(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(20, 20).limits(800000));
  if (!rig.start()) return;
  const auto sector = one_segment_sector();

  for (unsigned delay = 0; delay < 48 && !rig.bench().stopped(); delay += 2) {
    // Empty pools, then X referenced at the head of pool 0
    rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0);
    const uint64_t x = 0x10000 + kBlockBytes * 3 * delay;
    rig.run_one(write_full(0, x, sector));
    rig.run_one(write_full(0, x + 64, sector));
    rig.run_one(UpRequest::read(0, x + 64));

    // A miss ticks X into pool 1 and the read follows at a swept delay
    rig.master().push(UpRequest::read(1, 0x90000 + kBlockBytes * delay));
    rig.bench().run_until([&] { return rig.master().queued() == 0; }, 1000, "miss accepted");
    rig.bench().run(delay);
    rig.master().push(UpRequest::read(2, x + 64 * (delay % 2)));
    rig.drain();
  }
  rig.settle();
  const uint32_t started = rig.counter(ZF_CNT_RECOMP_STARTED);
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  const uint32_t aborted = rig.counter(ZF_CNT_RECOMP_ABORTED);
  std::printf("  recompressions: %u started, %u committed, %u aborted; compressed hits %u\n",
              started, committed, aborted, rig.counter(ZF_CNT_COMPRESSED_READ_HITS));
  context.require(started == committed + aborted, "RECOMP_STARTED = COMMITTED + ABORTED");
  context.require(started > 0, "recompressions started");
  rig.finish();
}

// Whole-slice clean-invalidate while the MSHRs and the recompression queue are full
void flush_full_queues(TestContext& context) {
  TopRig rig(context, RigOptions().latency(200, 200).limits(800000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();

  // Variant U fills only blocks that were written: the misses, the writes and
  // the reads after START
  if (kVariantU) {
    std::vector<uint64_t> blocks;
    for (unsigned i = 0; i < 64; ++i) blocks.push_back(0x80000 + kBlockBytes * i);
    for (unsigned i = 0; i < 16; ++i) blocks.push_back(0x90000 + kBlockBytes * i);
    for (unsigned i = 0; i < 8; ++i) blocks.push_back(0xA0000 + kBlockBytes * i);
    if (!rig.store_raw_blocks(random, blocks, 200000)) return;
  }

  // 64 compressible blocks in memory, then resident and referenced
  rig.push_compressible(0, 64);
  rig.drain();
  rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0);
  for (unsigned i = 0; i < 64; ++i) rig.run_one(UpRequest::read(0, kBlockBytes * i));
  for (unsigned i = 0; i < 64; ++i) rig.run_one(UpRequest::read(0, kBlockBytes * i + 64));
  rig.regs().clear_counters();

  // 64 misses promote the referenced blocks; writes wait behind them
  for (unsigned i = 0; i < 64; ++i) {
    const uint64_t block = 0x80000 + kBlockBytes * i;
    if (i % 4 == 3)
      rig.master().push(write_full(uint8_t(i), block, random_sector(random)));
    else
      rig.master().push(UpRequest::read(uint8_t(i), block));
  }
  bench.run_until([&] { return rig.downstream->reads_outstanding >= 32; }, 5000,
                  "32 fills outstanding");
  for (unsigned i = 0; i < 16; ++i)
    rig.master().push(write_full(uint8_t(i), 0x90000 + kBlockBytes * i, random_sector(random)));

  // Every write in the request table before START, so memory must hold it afterwards
  bench.run_until([&] { return rig.master().queued() == 0; }, 5000, "every request accepted");

  // START: reads queued behind it are not accepted until the operation ends.
  // Acceptance may reopen as soon as MAINT_BUSY falls, and a STATUS read may
  // sample it in any cycle from its setup phase on, so an accept counts
  // against the slice only before the setup of the last read that returned
  // MAINT_BUSY set.
  const ApbPins& apb = bench.pins.apb;
  bool flushing = false;
  uint64_t status_setup_cycle = 0;
  uint64_t last_busy_cycle = 0;
  std::vector<uint64_t> accept_cycles;
  Watcher watcher([&] {
    if (!flushing || bench.in_reset()) return;
    if (bench.pins.up.ar.fire() || bench.pins.up.aw.fire()) accept_cycles.push_back(bench.cycle());
    const bool status_read = apb.psel && !apb.pwrite && apb.paddr == ZF_REG_STATUS;
    if (status_read && !apb.penable) status_setup_cycle = bench.cycle();
    if (status_read && apb.penable && apb.pready && (apb.prdata & ZF_STATUS_MAINT_BUSY_MASK))
      last_busy_cycle = status_setup_cycle;
  });
  bench.attach(watcher);
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 0), "START accepted");
  flushing = true;
  for (unsigned i = 0; i < 8; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), 0xA0000 + kBlockBytes * i));
  rig.wait_maint_idle(200000);
  flushing = false;
  unsigned accepted_during = 0;
  for (uint64_t cycle : accept_cycles) accepted_during += cycle < last_busy_cycle;
  std::printf("  last STATUS read with MAINT_BUSY set began at cycle %llu; requests accepted "
              "before it %u, after it %zu; recompressions dropped %u\n",
              static_cast<unsigned long long>(last_busy_cycle), accepted_during,
              accept_cycles.size() - accepted_during, rig.counter(ZF_CNT_RECOMP_DROPPED));
  context.require(last_busy_cycle > 0, "MAINT_BUSY seen set after START");
  context.require(accepted_during == 0, "no request accepted while the whole-slice operation runs");
  context.require(rig.counter(ZF_CNT_RECOMP_DROPPED) > 0, "the recompression queue filled");
  rig.drain();

  // Memory holds every block, and the slice serves them again
  rig.compare_memory(0, kVariantU ? rig.layout.smt_size : 0x100000);
  for (unsigned i = 0; i < 64; ++i) {
    rig.master().push(UpRequest::read(uint8_t(i), kBlockBytes * i));
    rig.master().push(UpRequest::read(uint8_t(i), 0x80000 + kBlockBytes * i + 64));
  }
  rig.finish();
}

}  // namespace

void register_corner_tests(TestRegistry& registry) {
  registry.add(variant_name("chain_limit_no_free_tag"), chain_limit_no_free_tag, 501);
  registry.add(variant_name("growth_empty_pool"), growth_empty_pool, 502);
  registry.add(variant_name("hit_during_recomp"), hit_during_recomp, 503);
  registry.add(variant_name("flush_full_queues"), flush_full_queues, 504);
}

}  // namespace zf::top
