// Design review cases at the ports

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <set>
#include <vector>

#include "zf_codec.h"
#include "zf_top_miss_monitor.h"
#include "zf_top_rig.h"
#include "zf_top_streams.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

// Memory bandwidth the MSHRs are sized for: 18.4 GB/s at 575 MHz
constexpr double kNeededBytesPerCycle = 32.0;

UpRequest write_block_half(uint8_t id, uint64_t addr, const codec::Block& block, unsigned sector) {
  return UpRequest::write_sector(id, addr + kSectorBytes * sector, &block[kSectorBytes * sector],
                                 ~uint64_t(0));
}

// Writes a block, references it and lets a miss tick it out of pool 0 into the
// recompression queue. The block must be the head of pool 0, so after other
// traffic the pools are emptied first.
bool compress_block(TopRig& rig, uint64_t block, uint64_t tick_block, bool empty_pools) {
  const auto sector = one_segment_sector();
  if (empty_pools) rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0);
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  rig.run_one(write_full(0, block, sector));
  rig.run_one(write_full(0, block + kSectorBytes, sector));
  rig.run_one(UpRequest::read(0, block + kSectorBytes));
  rig.run_one(UpRequest::read(0, tick_block));
  return rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 1, 20000);
}

// Range a checkpoint compares: the covered memory, or the low region in variant C
uint64_t compared_bytes(const TopRig& rig) { return kVariantU ? rig.layout.smt_size : 0x100000; }

// One sector write to every block of a range, which misses on each
std::vector<UpRequest> write_stream(Random& random, uint64_t base, uint64_t blocks) {
  std::vector<UpRequest> requests;
  for (uint64_t i = 0; i < blocks; ++i)
    requests.push_back(write_full(uint8_t(i % kIdCount), base + kBlockBytes * i,
                                  random_sector(random)));
  return requests;
}

// Row 1: two reads of a compressed block, a write and a read back to back
void storeback_duplicate(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(20, 20));
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t x = block_in_set(3, 9);
  if (!compress_block(rig, x, block_in_set(4, 10), false)) return;
  rig.regs().clear_counters();

  rig.master().push(UpRequest::read(1, x));
  rig.master().push(UpRequest::read(2, x + kSectorBytes));
  rig.master().push(write_full(3, x, random_sector(random)));
  rig.master().push(UpRequest::read(4, x));
  rig.drain();
  rig.settle();
  const uint32_t store_backs = rig.counter(ZF_CNT_STORE_BACKS);
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  std::printf("  compressed read hits %u, store-backs %u, leaked segments %u\n",
              rig.counter(ZF_CNT_COMPRESSED_READ_HITS), store_backs, leaked);
  context.require(store_backs == 1, strf("one store-back MSHR for the block, %u seen", store_backs));
  context.require(leaked == 0, "no segment leaked");
  rig.run_one(UpRequest::read(5, x + kSectorBytes));
  rig.checkpoint(0, compared_bytes(rig));
  rig.finish();
}

// Row 2: read, write, read on one block in a miss MSHR and in a growth MSHR
void mshr_target_order(TestContext& context) {
  TopRig rig(context, RigOptions().latency(100, 200));
  if (!rig.start()) return;
  Random random(context.seed);

  // Miss MSHRs: the older read sees the old bytes, the younger one the write
  for (unsigned i = 0; i < 24; ++i) {
    const uint64_t block = 0x40000 + kBlockBytes * i;
    const uint64_t sector = kSectorBytes * (i % 2);
    rig.master().push(UpRequest::read(uint8_t(3 * i), block + sector));
    rig.master().push(write_full(uint8_t(3 * i + 1), block + sector, random_sector(random)));
    rig.master().push(UpRequest::read(uint8_t(3 * i + 2), block + sector, kBurstWrap));
  }
  rig.drain();

  // Growth MSHR: write, read, write on a compressed block
  const uint64_t x = block_in_set(5, 17);
  if (!compress_block(rig, x, block_in_set(6, 18), true)) return;
  std::printf("  recompressions: %u started, %u committed, %u aborted, %u skipped\n",
              rig.counter(ZF_CNT_RECOMP_STARTED), rig.counter(ZF_CNT_RECOMP_COMMITTED),
              rig.counter(ZF_CNT_RECOMP_ABORTED), rig.counter(ZF_CNT_RECOMP_SKIPPED));
  const uint32_t growth = rig.counter(ZF_CNT_GROWTH_INSTALLS);

  // The write is accepted alone first. An AR and an AW of one cycle count as
  // read first, and a read would open a store-back in place of the growth.
  rig.master().push(write_full(1, x, random_sector(random)));
  rig.bench().run_until([&] { return rig.master().queued() == 0; }, 1000, "growth write accepted");
  rig.master().push(UpRequest::read(2, x));
  rig.master().push(write_full(3, x, random_sector(random)));
  rig.master().push(UpRequest::read(4, x + kSectorBytes));
  rig.master().push(UpRequest::read(5, x));
  rig.drain();
  std::printf("  growth installs %u\n", rig.counter(ZF_CNT_GROWTH_INSTALLS) - growth);
  context.require(rig.counter(ZF_CNT_GROWTH_INSTALLS) == growth + 1, "one growth install");
  rig.finish();
}

// Row 3: installs into a full set while reclaim picks global victims; the
// pools must still empty completely on a clean-invalidate
void pending_victim_set_local(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(32).limits(3000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned set = 33;

  // More raw blocks than the array holds, so reclaim runs
  rig.push_sector_writes(random, 0, 2 * kArrayBytes / kBlockBytes, 48);
  rig.drain(2000000);

  // Misses crowd one set while scattered misses keep reclaim busy
  for (unsigned round = 0; round < 8 && !rig.bench().stopped(); ++round) {
    for (unsigned i = 0; i < 64; ++i) {
      const uint8_t id = uint8_t(i);
      if (i % 2)
        rig.master().push(UpRequest::read(id, block_in_set(64 + 40 * round + i / 2, set)));
      else
        rig.master().push(
            UpRequest::read(id, 4 * kArrayBytes + kBlockBytes * random.below(kArrayBytes / 32)));
    }
    rig.drain();
  }
  std::printf("  evictions %u\n", rig.counter(ZF_CNT_EVICTIONS));

  // Every tag leaves its pool, and traffic runs again
  rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 2000000);
  for (unsigned pool = 0; pool < 4; ++pool) {
    const uint32_t occupancy = rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool)));
    context.require(occupancy == 0, strf("pool %u holds %u tags after clean-invalidate", pool,
                                         occupancy));
  }
  for (unsigned i = 0; i < 256; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % 64), block_in_set(64 + i % 320, set)));
  rig.finish();
}

// Row 4: a dirty block evicted from a full set is read again while its
// write-back is outstanding
void evict_then_read(TestContext& context) {
  TopRig rig(context, RigOptions().latency(150, 200).arrays(16).limits(1500000));
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned set = 12;

  // 32 dirty blocks fill the set
  for (unsigned t = 1; t <= 32; ++t) {
    rig.master().push(write_full(uint8_t(t), block_in_set(t, set), random_sector(random)));
    rig.master().push(write_full(uint8_t(t), block_in_set(t, set) + 64, random_sector(random)));
  }
  rig.drain();

  // Each miss evicts one of them; every sector is read right behind it
  for (unsigned k = 0; k < 16 && !rig.bench().stopped(); ++k) {
    rig.master().push(UpRequest::read(0, block_in_set(100 + k, set)));
    rig.bench().run(k);
    for (unsigned t = 1; t <= 32; ++t)
      rig.master().push(UpRequest::read(uint8_t(t), block_in_set(t, set) + 64 * (k % 2)));
    rig.drain();
  }
  std::printf("  evictions %u, write-backs %u\n", rig.counter(ZF_CNT_EVICTIONS),
              rig.counter(ZF_CNT_WRITE_BACKS));
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) > 0, "dirty blocks were written back");
  rig.finish();
}

// Rows 5 and 6: a stream of write misses that each evict a dirty block
void write_back_stream(TestContext& context, const char* figure) {
  TopRig rig(context, bandwidth_options());
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t blocks = 2 * kArrayBytes / kBlockBytes;

  // Fill the array with dirty raw blocks
  std::printf("  filling the array with %llu dirty blocks\n",
              static_cast<unsigned long long>(blocks));
  measure_stream(rig, write_stream(random, 0, blocks));

  // Measure on a second region of the same size
  MissMonitor monitor(rig.bench());
  const StreamRate rate = measure_stream(rig, write_stream(random, 2 * kArrayBytes, blocks));
  const double write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  std::printf("  write-backs %.0f\n", write_backs);
  monitor.print_port_d("in the measured stream");
  print_figure(figure, rate.write_per_cycle, ">= 32");
  context.require(rate.cycles > 0, "stream measured");
  context.require(rate.write_per_cycle >= kNeededBytesPerCycle,
                  strf("write-back bandwidth %.2f bytes per cycle below 32", rate.write_per_cycle));
  rig.finish();
}

void writeback_bandwidth(TestContext& context) {
  write_back_stream(context, kVariantU ? "write_back_bytes_per_cycle_u" : "write_back_bytes_per_cycle_c");
}

// Row 7: misses into sets whose chains are full, none with a partial-tag match
void chained_miss_bandwidth(TestContext& context) {
  TopRig rig(context, bandwidth_options());
  if (!rig.start()) return;

  // Variant U fills only blocks that were written
  if (!store_chained_blocks(rig)) return;

  // 32 blocks in each of the first sets: 16 ways and 8 full nodes
  measure_stream(rig, chained_fill_stream());

  // Tags 100 and up share no partial tag with tags 1 to 32
  const std::vector<UpRequest> misses = chained_miss_stream();
  MissMonitor monitor(rig.bench());
  const StreamRate rate = measure_stream(rig, misses);
  monitor.print("in the miss stream");
  print_figure(kVariantU ? "chained_miss_fill_bytes_per_cycle_u"
                         : "chained_miss_fill_bytes_per_cycle_c",
               rate.fill_per_cycle, ">= 32");
  context.require(rate.cycles > 0, "stream measured");
  context.require(rate.fill_per_cycle >= kNeededBytesPerCycle,
                  strf("fill bandwidth %.2f bytes per cycle below 32", rate.fill_per_cycle));
  rig.finish();
}

// Row 8: a read miss stream at the upstream rate, with the tick backlog drained after it
void tick_backlog(TestContext& context) {
  TopRig rig(context, bandwidth_options());
  if (!rig.start()) return;

  // Variant U fills only blocks that were written
  if (!store_tick_blocks(rig, kTickBacklogBlocks)) return;

  // Reads of sector 0 of consecutive blocks: every one a miss that ticks the pools
  const std::vector<UpRequest> misses = tick_miss_stream(kTickBacklogBlocks);
  rig.regs().clear_counters();
  MissMonitor monitor(rig.bench());
  const StreamRate rate = measure_stream(rig, misses);
  monitor.print("in the miss stream");
  const bool settled = rig.settle(200000);
  std::printf("  ticks that waited %u, read misses %u\n", rig.counter(ZF_CNT_TICK_BACKLOG),
              rig.counter(ZF_CNT_READ_MISSES));
  print_figure(kVariantU ? "miss_fill_bytes_per_cycle_u" : "miss_fill_bytes_per_cycle_c",
               rate.fill_per_cycle, ">= 32");
  context.require(settled, "background work settles after the stream");
  context.require(rate.fill_per_cycle >= kNeededBytesPerCycle,
                  strf("fill bandwidth %.2f bytes per cycle below 32", rate.fill_per_cycle));
  rig.finish();
}

// Row 9: growths of compressed blocks while reclaim must find victims
void victim_search_busy_pool(TestContext& context) {
  TopRig rig(context, RigOptions().latency(100, 200).arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned count = 32;
  const uint64_t base = 8 * kArrayBytes;

  // Compressible blocks, referenced, then ticked out of pool 0 by misses
  rig.push_compressible(base, count);
  rig.drain();
  for (unsigned i = 0; i < count; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), base + kBlockBytes * i + 64));
  rig.drain();
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);

  // Raw dirty blocks fill the rest of the array, so free segments run low
  rig.push_sector_writes(random, 0, kArrayBytes / kBlockBytes + 512, 48);
  rig.drain(2000000);
  rig.settle(100000);
  const uint32_t compressed = rig.counter(ZF_CNT_RECOMP_COMMITTED) - committed;
  std::printf("  recompressions committed during the fill %u\n", compressed);

  // Every compressed block grows at once while misses continue
  const uint32_t growth = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  for (unsigned i = 0; i < count; ++i) {
    rig.master().push(write_full(uint8_t(i), base + kBlockBytes * i, random_sector(random)));
    rig.master().push(UpRequest::read(uint8_t(32 + i), 2 * kArrayBytes + kBlockBytes * i));
  }
  rig.drain(400000);
  std::printf("  growth installs %u\n", rig.counter(ZF_CNT_GROWTH_INSTALLS) - growth);
  context.require(compressed > 0, "compressed blocks present before the growths");
  rig.finish();
}

// Row 14: one block written back at sizes 1, 2, 3 and 4 and shrunk again
void u_heap_growth(TestContext& context) {
  TopRig rig(context);
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t x = 0x12380;
  const unsigned sizes[] = {1, 2, 3, 4, 1, 0, 2};
  for (unsigned size : sizes) {
    const codec::Block block = block_of_size(random, size);
    rig.master().push(write_block_half(1, x, block, 0));
    rig.master().push(write_block_half(1, x, block, 1));
    rig.drain();
    rig.maintain(ZF_MAINT_OP_CLEAN, false, x);
    rig.checkpoint(x, kBlockBytes);
    const SmtEntry entry = rig.decoder->entry(x);
    std::printf("  size %u: entry size %u, capacity %u, run base %llu\n", size, entry.size,
                entry.capacity, static_cast<unsigned long long>(entry.run_base));
    context.require(entry.size == size, strf("SMT entry size %u for a block of size %u",
                                             entry.size, size));
  }
  rig.finish();
}

// Row 14: a heap too small for the write-backs, then a raised limit
void u_heap_exhausted(TestContext& context) {
  TopRig rig(context);
  const uint64_t full_limit = rig.layout.heap_limit;
  // HEAP_LIMIT has 4 KiB granularity, so one page (128 segments) is the
  // smallest heap above zero
  rig.layout.heap_limit = rig.layout.heap_base + 4096;
  if (!rig.start()) return;
  Random random(context.seed);

  // 64 random blocks need 256 segments against a heap of 128
  for (unsigned i = 0; i < 64; ++i) {
    rig.master().push(write_full(uint8_t(i), kBlockBytes * i, random_sector(random)));
    rig.master().push(write_full(uint8_t(i), kBlockBytes * i + 64, random_sector(random)));
  }
  rig.drain();
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN, true, 0, 0), "START accepted");
  const bool waiting = rig.regs().wait_status(ZF_STATUS_HEAP_WAIT_MASK, 100000, "STATUS.HEAP_WAIT");
  const uint32_t events = rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS);
  const uint32_t irq = rig.regs().irq_status();
  std::printf("  heap wait %d, exhaustion events %u, IRQ_STATUS 0x%x\n", waiting, events, irq);
  context.require(events > 0, "exhaustion counted");
  context.require(irq & ZF_IRQ_HEAP_EXHAUSTED_MASK, "IRQ_STATUS.HEAP_EXHAUSTED raised");
  ErrlogEntry entry;
  context.require(rig.regs().pop_errlog(&entry) && entry.kind == 7, "kind 7 logged");

  // Raise the limit: the clean finishes and memory decodes
  rig.regs().write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI, full_limit);
  context.require(rig.wait_maint_idle(400000), "the clean finishes after the raise");
  context.require(!(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_HEAP_WAIT_MASK),
                  "HEAP_WAIT clear after the raise");
  rig.compare_memory(0, 64 * kBlockBytes);
  rig.finish();
}

// Row 17: capacity-3 runs bump-allocated across a 4 KiB boundary
void u_run_4k_boundary(TestContext& context) {
  TopRig rig(context);
  if (!rig.start()) return;

  // Pointer structures compress to three segments
  unsigned placed = 0;
  for (uint64_t i = 0; placed < 64 && i < 1024; ++i) {
    const uint64_t addr = kBlockBytes * i;
    const workload::Block data = workload::make_block(
        workload::Kind::Pointer, workload::IntegerForm::SmallRange, 9, addr, 0);
    codec::Block block;
    std::memcpy(block.data(), data.data(), kBlockBytes);
    if (codec::compress(block).size != 3) continue;
    rig.master().push(write_block_half(uint8_t(placed), addr, block, 0));
    rig.master().push(write_block_half(uint8_t(placed), addr, block, 1));
    ++placed;
  }
  rig.drain();
  context.require(placed == 64, "64 blocks of size 3");
  rig.checkpoint(0, 1024 * kBlockBytes);

  // 42 runs fill segments 0 to 125, the next skips 126 and 127
  unsigned at_boundary = 0;
  unsigned in_remainder = 0;
  for (uint64_t i = 0; i < 1024; ++i) {
    const SmtEntry entry = rig.decoder->entry(kBlockBytes * i);
    if (!entry.capacity) continue;
    at_boundary += entry.run_base == 128;
    in_remainder += entry.run_base == 126 || entry.run_base == 127;
  }
  std::printf("  runs at segment 128: %u, runs at 126 or 127: %u\n", at_boundary, in_remainder);
  context.require(at_boundary == 1, "a run starts at the 4 KiB boundary");
  context.require(in_remainder == 0, "no run in the 2-segment remainder");
  rig.finish();
}

// Row 18: a whole-slice clean-invalidate right after a miss stream that leaves
// ticks and recompressions queued
void flush_background_pause(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(100, 100).limits(400000, 20000));
  if (!rig.start()) return;

  // Referenced compressible blocks, then misses that promote them
  rig.push_compressible(0, 64);
  rig.drain();
  for (unsigned i = 0; i < 64; ++i) rig.run_one(UpRequest::read(0, kBlockBytes * i + 64));
  for (unsigned i = 0; i < 64; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), 0x80000 + kBlockBytes * i));
  rig.drain();

  // No further request: the operation must finish on its own
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 200000),
                  "whole-slice clean-invalidate completes with no request after it");
  rig.compare_memory(0, compared_bytes(rig));
  rig.finish();
}

// Row 18: single misses with no request behind them while free segments are low
void reservation_wait_idle(TestContext& context) {
  TopRig rig(context, RigOptions().steady().arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);

  // Fill the array with dirty raw blocks
  rig.push_sector_writes(random, 0, kArrayBytes / kBlockBytes + 256, 48);
  rig.drain(2000000);

  // Each miss alone, after the slice has gone quiet
  for (unsigned i = 0; i < 16 && !rig.bench().stopped(); ++i) {
    rig.settle(100000);
    rig.run_one(UpRequest::read(uint8_t(i), 4 * kArrayBytes + kBlockBytes * 97 * i), 40000);
  }
  rig.finish();
}

// Row 20: clean, write and clean of one block, with DRAM completing out of order
void writeback_same_block_order(TestContext& context) {
  TopRig rig(context, RigOptions().latency(20, 400));
  if (!rig.start()) return;
  Random random(context.seed);
  for (unsigned i = 0; i < 32 && !rig.bench().stopped(); ++i) {
    const uint64_t block = 0x2000 + kBlockBytes * 5 * i;
    for (unsigned round = 0; round < 3; ++round) {
      rig.run_one(write_full(uint8_t(i), block + 64 * (round % 2), random_sector(random)));
      rig.maintain(ZF_MAINT_OP_CLEAN, false, block);
    }
  }
  rig.checkpoint(0, 0x2000 + kBlockBytes * 5 * 32);
  rig.finish();
}

// Row 21: SMT, heap and stacks placed near the top of the 48-bit space
void u_heap_high_run_base(TestContext& context) {
  RigOptions options;
  options.smt_size = 4 * kArrayBytes;
  TopRig rig(context, options);
  rig.layout.smt_base = uint64_t(0xFFF0) << 32;
  rig.layout.heap_base = uint64_t(0xFFF8) << 32;
  rig.layout.heap_limit = rig.layout.heap_base + 2 * options.smt_size;
  rig.layout.stack_base = uint64_t(0xFFFC) << 32;
  rig.dram().config().layout = rig.layout;
  rig.decoder = std::make_unique<UMemoryDecoder>(rig.dram().memory(), rig.layout, context.errors);
  rig.downstream->layout = &rig.layout;
  if (!rig.start()) return;
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = options.smt_size;
  TrafficGenerator generator(context.seed, traffic);
  for (unsigned i = 0; i < 4000; ++i) rig.master().push(generator.next());
  rig.checkpoint(0, options.smt_size);
  rig.finish();
}

// Row 22: set-local victims of one full set of dirty blocks, seen as write-backs
void set_local_victim_rotation(TestContext& context) {
  TopRig rig(context, RigOptions().steady());
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned set = 7;
  std::set<uint64_t> original;
  for (unsigned t = 1; t <= 32; ++t) {
    rig.run_one(write_full(0, block_in_set(t, set), random_sector(random)));
    original.insert(block_in_set(t, set));
  }

  // Downstream write addresses of the block write-backs
  std::vector<uint64_t> written_back;
  Bench& bench = rig.bench();
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.aw.fire())
      written_back.push_back(bench.pins.down.aw.addr & ~uint64_t(kBlockBytes - 1));
  });
  bench.attach(watcher);

  // 32 clean misses into the set, one at a time. The last write-back can
  // leave after the background work has paused, so the count waits for the
  // write-back counter.
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  for (unsigned t = 100; t < 132; ++t) rig.run_one(UpRequest::read(0, block_in_set(t, set)));
  rig.settle();
  rig.wait_counter(ZF_CNT_WRITE_BACKS, write_backs + 32, 20000);
  rig.bench().run_until([&] { return written_back.size() >= 32; }, 2000, "32 write-back AW handshakes");
  std::set<uint64_t> distinct(written_back.begin(), written_back.end());
  unsigned foreign = 0;
  for (uint64_t addr : written_back) foreign += original.count(addr) == 0;
  std::printf("  %zu write-backs, %zu distinct blocks, %u not of the dirty set\n",
              written_back.size(), distinct.size(), foreign);
  context.require(written_back.size() == 32 && distinct.size() == 32 && foreign == 0,
                  "32 misses evict each of the 32 dirty blocks once");
  rig.finish();
}

// Reset in mid-traffic, then new data written over the old runs and read back
void u_reset_write_read_back(TestContext& context) {
  TopRig rig(context, RigOptions().latency(20, 120).arrays(8).limits(3000000));
  if (!rig.start()) return;
  Bench& bench = rig.bench();
  Random random(context.seed);
  const uint64_t region = 2 * kArrayBytes;

  // Region A written, cleaned and decoded, so the heap holds its runs
  for (uint64_t i = 0; i < region / kSectorBytes; ++i)
    rig.master().push(write_full(uint8_t(i % 64), kSectorBytes * i, random_sector(random)));
  rig.checkpoint(0, region);

  // Reset under mixed traffic on region A
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = region;
  TrafficGenerator generator(context.seed, traffic);
  for (unsigned i = 0; i < 600; ++i) rig.master().push(generator.next());
  bench.run(random.range(300, 1500));
  std::printf("  reset at cycle %llu with %u requests held\n",
              static_cast<unsigned long long>(bench.cycle()), rig.env->scoreboard.held());
  bench.assert_reset();
  bench.run(8);
  rig.env->reset_expected();
  bench.release_reset();
  if (!rig.start()) return;

  // Region A reads zero after the enable
  for (unsigned i = 0; i < 256; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % 64), kBlockBytes * random.below(region / kBlockBytes)));
  rig.drain();

  // Region B and half of A written, which reuses the old heap, and read back
  for (uint64_t i = 0; i < region / kSectorBytes; ++i)
    rig.master().push(write_full(uint8_t(i % 64), region + kSectorBytes * i, random_sector(random)));
  for (uint64_t i = 0; i < region / kSectorBytes; i += 2)
    rig.master().push(write_full(uint8_t(i % 64), kSectorBytes * i, random_sector(random)));
  rig.drain(2000000);
  for (uint64_t i = 0; i < 2 * region / kSectorBytes; i += 3)
    rig.master().push(UpRequest::read(uint8_t(i % 64), kSectorBytes * i));
  rig.checkpoint(0, 2 * region);
  rig.finish();
}

}  // namespace

void register_review_tests(TestRegistry& registry) {
  registry.add(variant_name("storeback_duplicate"), storeback_duplicate, 701);
  registry.add(variant_name("mshr_target_order"), mshr_target_order, 702);
  registry.add(variant_name("pending_victim_set_local"), pending_victim_set_local, 703);
  registry.add(variant_name("evict_then_read"), evict_then_read, 704);
  if (kVariantU)
    registry.add("u_write_stream_bandwidth", writeback_bandwidth, 706);
  else
    registry.add("c_writeback_bandwidth", writeback_bandwidth, 705);
  registry.add(variant_name("chained_miss_bandwidth"), chained_miss_bandwidth, 707);
  registry.add(variant_name("tick_backlog"), tick_backlog, 708);
  registry.add(variant_name("victim_search_busy_pool"), victim_search_busy_pool, 709);
  registry.add(variant_name("flush_background_pause"), flush_background_pause, 718);
  registry.add(variant_name("reservation_wait_idle"), reservation_wait_idle, 719);
  registry.add(variant_name("writeback_same_block_order"), writeback_same_block_order, 720);
  if (!kVariantU) registry.add("c_set_local_victim_rotation", set_local_victim_rotation, 722);
  if (kVariantU) {
    registry.add("u_heap_growth", u_heap_growth, 714);
    registry.add("u_heap_exhausted", u_heap_exhausted, 715);
    registry.add("u_run_4k_boundary", u_run_4k_boundary, 717);
    registry.add("u_heap_high_run_base", u_heap_high_run_base, 721);
    registry.add("u_reset_write_read_back", u_reset_write_read_back, 713);
  }
}

}  // namespace zf::top
