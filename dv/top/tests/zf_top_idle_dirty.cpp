// Idle state after misses that evict dirty blocks

#include <cstdio>
#include <string>
#include <vector>

#include "zf_top_idle.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr unsigned kStreamSets = 24;
constexpr unsigned kTagsPerSet = 32;
constexpr unsigned kStreamReads = kStreamSets * kTagsPerSet;
constexpr unsigned kReadsInFlight = 8;
constexpr unsigned kLoneMisses = 8;
constexpr unsigned kBatches = 4;
constexpr unsigned kBatchMisses = 12;
constexpr unsigned kQuietCycles = 500;

struct DirtyRig : LoggedRig {
  DirtyRig(TestContext& context, unsigned latency_min, unsigned latency_max)
      : LoggedRig(context, idle_options(latency_min, latency_max)) {}
};

// Sets of the stream: set 3 and every 32nd set of 1,024 after it, scaled to
// the build
std::vector<unsigned> stream_sets() {
  std::vector<unsigned> sets;
  for (unsigned k = 0; k < kStreamSets; ++k) sets.push_back(3 + k * (kNumSets / 32));
  return sets;
}

// Block of the stream's read i, round-robin over the sets
uint64_t stream_block(const std::vector<unsigned>& sets, unsigned i) {
  return block_in_set(kDirtyPerSet + i / kStreamSets, sets[i % kStreamSets]);
}

// Reads sector 0 of every block given, at most 8 outstanding
bool read_stream(DirtyRig& dirty, const std::vector<uint64_t>& blocks) {
  TopRig& rig = dirty.rig;
  dirty.log.restart();
  rig.master().config().max_outstanding = kReadsInFlight;
  for (size_t i = 0; i < blocks.size(); ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), blocks[i]));
  const bool done = rig.drain(2000ull * blocks.size() + 200000);
  rig.master().config().max_outstanding = 0;
  return done;
}

struct Counts {
  uint32_t misses = 0;
  uint32_t evictions = 0;
  uint32_t write_backs = 0;
};

Counts counts(TopRig& rig) {
  return {rig.counter(ZF_CNT_READ_MISSES), rig.counter(ZF_CNT_EVICTIONS),
          rig.counter(ZF_CNT_WRITE_BACKS)};
}

// The stream of read misses after the dirty fill, then the idle window. The
// workload must have evicted a dirty block for at least three misses in four
// and left write-backs under way at the last R beat. Some victims are clean,
// because a later miss into a set can evict a block that an earlier miss of
// the stream brought in, so a write-back for every miss cannot be asked for.
void after_dirty_stream(DirtyRig& dirty, const std::vector<uint64_t>& blocks,
                        const char* workload) {
  TopRig& rig = dirty.rig;
  TestContext& context = rig.context;
  const Counts before = counts(rig);
  if (!read_stream(dirty, blocks)) return;
  const PortLog& log = dirty.log;
  unsigned outstanding = 0;
  for (const PortLog::Transfer& transfer : log.down) {
    const bool open = !transfer.done || transfer.done > log.last_r;
    outstanding += transfer.write && transfer.region == Region::Block &&
                   transfer.cycle <= log.last_r && open;
  }
  std::printf("  %zu reads from cycle %llu, last R beat at cycle %llu, %u block writes "
              "outstanding\n",
              blocks.size(), static_cast<unsigned long long>(log.first_ar),
              static_cast<unsigned long long>(log.last_r), outstanding);
  const IdleOutcome outcome = idle_window(rig, log.last_r + 1, workload, true);
  std::printf("  pause from idle cycle %u, %llu macro enables in idle cycles 65 to 128\n",
              outcome.held_from, static_cast<unsigned long long>(outcome.macro_enables));
  report_downstream(context, log, rig.bench().cycle(), log.last_r, "the last R beat");

  // Workload checks
  const Counts now = counts(rig);
  const uint32_t misses = now.misses - before.misses;
  const uint32_t evictions = now.evictions - before.evictions;
  const uint32_t write_backs = now.write_backs - before.write_backs;
  std::printf("  %u read misses, %u evictions, %u of them dirty\n", misses, evictions,
              write_backs);
  context.require(misses == blocks.size(), strf("every read missed (%u)", misses));
  context.require(4 * write_backs >= 3 * misses,
                  strf("three misses in four or more evicted a dirty block (%u write-backs)",
                       write_backs));
  context.require(outstanding > 0, "write-backs under way at the last R beat");
  rig.finish();
}

// Case-1 pattern: 32 new tags in each of 24 sets after the mixed dirty fill
void dirty_sets(TestContext& context, unsigned latency_min, unsigned latency_max) {
  DirtyRig dirty(context, latency_min, latency_max);
  if (!dirty.rig.start() || !write_dirty(dirty.rig, true)) return;
  const std::vector<unsigned> sets = stream_sets();
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < kStreamReads; ++i) blocks.push_back(stream_block(sets, i));
  after_dirty_stream(dirty, blocks, strf("%u misses into %u sets", kStreamReads, kStreamSets).c_str());
}

// The full-size array only: at 128 sets the stream sets and the fill differ
void dirty_sets_full(TestContext& context) {
  if (kNumSets != 1024) {
    context.errors.fail("test.set_count",
                        strf("runs only at 1,024 sets (make top-full-c-bin), this build has %u",
                             kNumSets));
    return;
  }
  dirty_sets(context, 60, 200);
}

// Random data, then 768 consecutive new blocks over every set
void dirty_consecutive(TestContext& context) {
  DirtyRig dirty(context, 150, 250);
  if (!dirty.rig.start() || !write_dirty(dirty.rig, false)) return;
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < kStreamReads; ++i)
    blocks.push_back(uint64_t(kBlockBytes) * (kDirtyPerSet * kNumSets + i));
  after_dirty_stream(dirty, blocks, "768 misses on consecutive new blocks");
}

// Costs of the idle rule: a lone miss with a dirty victim after a quiet
// stretch, a read that comes right behind a batch of such misses, and the
// rate of the case-1 stream. The blocks read are stored first, so that every
// read returns data written in both variants.
void idle_dirty_costs(TestContext& context) {
  DirtyRig dirty(context, 60, 200);
  TopRig& rig = dirty.rig;
  if (!rig.start()) return;
  const std::vector<unsigned> sets = stream_sets();
  std::vector<uint64_t> stream;
  for (unsigned i = 0; i < kStreamReads; ++i) stream.push_back(stream_block(sets, i));
  std::vector<uint64_t> lone;
  for (unsigned k = 0; k < kLoneMisses; ++k)
    lone.push_back(block_in_set(kDirtyPerSet + kTagsPerSet + k, sets[k]));
  std::vector<std::vector<uint64_t>> batches(kBatches);
  for (unsigned b = 0; b < kBatches; ++b)
    for (unsigned k = 0; k <= kBatchMisses; ++k)
      batches[b].push_back(block_in_set(kDirtyPerSet + kTagsPerSet + kLoneMisses + b,
                                        sets[k < kBatchMisses ? k : kBatchMisses + b]));
  std::vector<uint64_t> stored = stream;
  stored.insert(stored.end(), lone.begin(), lone.end());
  for (const std::vector<uint64_t>& batch : batches)
    stored.insert(stored.end(), batch.begin(), batch.end());
  Random random(context.seed);
  if (!rig.store_raw_blocks(random, stored, 400000) || !write_dirty(rig, true)) return;

  // Lone misses
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  uint64_t total = 0;
  uint64_t overhead = 0;
  for (unsigned k = 0; k < kLoneMisses && rig.ok(); ++k) {
    rig.bench().run(kQuietCycles);
    dirty.log.restart();
    if (!rig.run_one(UpRequest::read(uint8_t(k), lone[k]))) return;
    const uint64_t latency = dirty.log.last_r - dirty.log.first_ar;
    total += latency;
    uint64_t fill = 0;
    for (const PortLog::Transfer& transfer : dirty.log.down)
      if (!transfer.write && transfer.region == Region::Block && transfer.done)
        fill = transfer.done - transfer.cycle;
    overhead += latency - fill;
    std::printf("  lone miss %u at 0x%llx: %llu cycles AR to last R beat, block read %llu cycles "
                "downstream\n",
                k, static_cast<unsigned long long>(lone[k]),
                static_cast<unsigned long long>(latency), static_cast<unsigned long long>(fill));
  }
  const uint32_t lone_write_backs = rig.counter(ZF_CNT_WRITE_BACKS) - write_backs;
  std::printf("figure: lone dirty-victim miss latency after %u quiet cycles = %.1f cycles mean, "
              "%.1f of them beyond the block read (%u misses, %u write-backs)\n",
              kQuietCycles, double(total) / kLoneMisses, double(overhead) / kLoneMisses,
              kLoneMisses, lone_write_backs);

  // Batches of misses with a read right behind them. The last answer of
  // each batch is the one that may be held for the work its evictions left.
  const uint32_t batch_write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  uint64_t batch_total = 0;
  for (unsigned b = 0; b < kBatches && rig.ok(); ++b) {
    rig.bench().run(kQuietCycles);
    dirty.log.restart();
    for (unsigned k = 0; k <= kBatchMisses; ++k)
      rig.master().push(UpRequest::read(uint8_t(k), batches[b][k]));
    if (!rig.drain(100000)) return;
    const uint64_t latency = dirty.log.last_r - dirty.log.last_ar;
    batch_total += latency;
    std::printf("  batch %u: %u misses and one more read, %llu cycles from the last AR to the last "
                "R beat\n",
                b, kBatchMisses, static_cast<unsigned long long>(latency));
  }
  std::printf("figure: read behind %u dirty-victim misses after %u quiet cycles = %.1f cycles mean "
              "from its AR to the batch's last R beat (%u batches, %u write-backs)\n",
              kBatchMisses, kQuietCycles, double(batch_total) / kBatches, kBatches,
              rig.counter(ZF_CNT_WRITE_BACKS) - batch_write_backs);

  // Stream rate
  if (!read_stream(dirty, stream)) return;
  const uint64_t span = dirty.log.last_r - dirty.log.first_ar + 1;
  std::printf("figure: dirty-eviction stream rate = %.3f bytes per cycle (%llu bytes in %llu "
              "cycles)\n",
              double(dirty.log.read_bytes) / double(span),
              static_cast<unsigned long long>(dirty.log.read_bytes),
              static_cast<unsigned long long>(span));
  rig.finish();
}

}  // namespace

void register_idle_dirty_tests(TestRegistry& registry) {
  if (!kVariantU) registry.add_long(variant_name("idle_after_dirty_sets_full"), dirty_sets_full);
  registry.add(variant_name("idle_after_dirty_sets_rated"),
               [](TestContext& context) { dirty_sets(context, 60, 200); });
  if (!kVariantU)
    registry.add(variant_name("idle_after_dirty_sets_fast"),
                 [](TestContext& context) { dirty_sets(context, 20, 40); });
  if (kVariantU) {
    registry.add(variant_name("idle_after_dirty_consecutive"), dirty_consecutive);
    // Seed 74 leaves an SMT line write open at the last R beat, answered at
    // DRAM latencies near 250 cycles
    registry.add(variant_name("idle_after_dirty_consecutive_line_write"), dirty_consecutive, 74);
  }
  registry.add(variant_name("idle_dirty_costs"), idle_dirty_costs);
}

}  // namespace zf::top
