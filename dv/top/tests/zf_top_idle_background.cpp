// Idle state after background work

#include <cstdio>
#include <string>
#include <vector>

#include "zf_top_idle.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Compressible blocks at address 0, one in each set at 128 sets
constexpr uint64_t kPackBase = 0;
constexpr unsigned kPacked = 128;
constexpr uint64_t kTickBase = uint64_t(1) << 18;
constexpr unsigned kTicksPerRound = 8;
constexpr unsigned kPackRounds = 32;
constexpr unsigned kBusyHits = 32;
constexpr unsigned kOfferMisses = 64;
constexpr uint64_t kMissBase = uint64_t(1) << 20;
constexpr unsigned kLastPart = 16;
constexpr unsigned kLastMisses = 8;
constexpr unsigned kMixGroups = 32;

// Sets of the mix's dirty blocks and misses, with every tag of the chain used
constexpr unsigned kDirtySets = 8;
constexpr unsigned kDirtyTag = 32;
constexpr unsigned kTagsPerSet = 32;
constexpr unsigned kMissTag = kDirtyTag + kTagsPerSet;

struct Latency {
  unsigned min;
  unsigned max;
  const char* name;
};

constexpr Latency kLatencies[] = {{60, 200, "rated"}, {20, 40, "fast"}, {150, 250, "slow"}};

struct Tally {
  uint32_t compressed_hits = 0;
  uint32_t store_backs = 0;
  uint32_t growths = 0;
  uint32_t started = 0;
  uint32_t committed = 0;
  uint32_t aborted = 0;
  uint32_t skipped = 0;
  uint32_t dropped = 0;
  uint32_t evictions = 0;
  uint32_t write_backs = 0;
};

Tally tally(TopRig& rig) {
  Tally t;
  t.compressed_hits = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  t.store_backs = rig.counter(ZF_CNT_STORE_BACKS);
  t.growths = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  t.started = rig.counter(ZF_CNT_RECOMP_STARTED);
  t.committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  t.aborted = rig.counter(ZF_CNT_RECOMP_ABORTED);
  t.skipped = rig.counter(ZF_CNT_RECOMP_SKIPPED);
  t.dropped = rig.counter(ZF_CNT_RECOMP_DROPPED);
  t.evictions = rig.counter(ZF_CNT_EVICTIONS);
  t.write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  return t;
}

struct BackgroundRig : LoggedRig {
  BackgroundRig(TestContext& context, const Latency& latency)
      : LoggedRig(context, idle_options(latency.min, latency.max)) {}

  uint64_t answered() { return rig.master().reads_done() + rig.master().writes_done(); }

  // Runs until the master has taken the given number of answers
  bool reach(uint64_t answers) {
    return rig.bench().run_until([&] { return answered() >= answers; }, 400000,
                                 "answers before the last part");
  }
};

uint64_t packed_block(unsigned i) { return kPackBase + uint64_t(kBlockBytes) * i; }

// Writes the compressible blocks and reads each once, so that the ticks of
// later misses move them and offer them for recompression
bool reference_packed(TopRig& rig) {
  rig.push_compressible(kPackBase, kPacked);
  if (!rig.drain()) return false;
  for (unsigned i = 0; i < kPacked; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), packed_block(i) + kSectorBytes));
  if (!rig.drain()) return false;
  std::printf("  %u compressible blocks written and referenced by cycle %llu\n", kPacked,
              static_cast<unsigned long long>(rig.bench().cycle()));
  return true;
}

// Ticks the pools with rounds of misses until recompression has packed three
// in four of the referenced blocks. Hits on one block of random data follow
// every round, because no recompression starts once the port has been quiet
// for 16 cycles. A round offers about as many blocks as the queue holds.
bool pack_blocks(TopRig& rig, uint64_t& next_tick) {
  const uint64_t busy_block = next_tick;
  next_tick += kBlockBytes;
  Random random(rig.context.seed + 2000);
  rig.master().push(write_full(0, busy_block, random_sector(random)));
  rig.master().push(write_full(0, busy_block + kSectorBytes, random_sector(random)));
  if (!reference_packed(rig)) return false;
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  for (unsigned round = 0; round < kPackRounds; ++round) {
    for (unsigned i = 0; i < kTicksPerRound; ++i) {
      rig.master().push(UpRequest::read(uint8_t(i % kIdCount), next_tick));
      next_tick += kBlockBytes;
    }
    if (!rig.drain()) return false;
    for (unsigned i = 0; i < kBusyHits; ++i)
      if (!rig.run_one(UpRequest::read(0, busy_block))) return false;
    const uint32_t packed = rig.counter(ZF_CNT_RECOMP_COMMITTED) - committed;
    if (4 * packed >= 3 * kPacked || round + 1 == kPackRounds) {
      std::printf("  %u packing rounds of %u misses: %u recompressions committed\n", round + 1,
                  kTicksPerRound, packed);
      break;
    }
  }
  if (!rig.settle(100000)) return false;
  const Tally t = tally(rig);
  std::printf("  recompressions before the last workload: %u started, %u committed, %u aborted, "
              "%u skipped, %u dropped\n",
              t.started, t.committed, t.aborted, t.skipped, t.dropped);
  rig.context.require(t.committed > committed, "blocks recompressed before the last workload");
  return rig.ok();
}

// Random raw data in the blocks that the last misses read, cleaned to DRAM,
// so that every miss reads memory in both variants
bool store_miss_blocks(TopRig& rig, const std::vector<uint64_t>& blocks) {
  Random random(rig.context.seed + 1000);
  return rig.store_raw_blocks(random, blocks, 400000);
}

// Idle window after the last answer, then the downstream transfers around it
IdleOutcome idle_after(BackgroundRig& background, const char* workload) {
  TopRig& rig = background.rig;
  const uint64_t last_response = background.log.last_response() + 1;
  const IdleOutcome outcome = idle_window(rig, last_response, workload, true);
  std::printf("  pause from idle cycle %u, %llu macro enables in idle cycles 65 to 128\n",
              outcome.held_from, static_cast<unsigned long long>(outcome.macro_enables));
  report_downstream(rig.context, background.log, rig.bench().cycle(), last_response, "the last answer");
  return outcome;
}

void print_rise(const char* part, const Tally& from, const Tally& to) {
  std::printf("  %s: %u compressed read hits, %u store-backs, %u growth installs, %u "
              "recompressions started, %u committed, %u aborted, %u skipped, %u dropped, %u "
              "evictions, %u write-backs\n",
              part, to.compressed_hits - from.compressed_hits, to.store_backs - from.store_backs,
              to.growths - from.growths, to.started - from.started, to.committed - from.committed,
              to.aborted - from.aborted, to.skipped - from.skipped, to.dropped - from.dropped,
              to.evictions - from.evictions,
              to.write_backs - from.write_backs);
}

// Read hits or writes on every packed block, back to back, after recompression
void after_compressed(TestContext& context, const Latency& latency, bool writes) {
  BackgroundRig background(context, latency);
  TopRig& rig = background.rig;
  uint64_t next_tick = kTickBase;
  if (!rig.start() || !pack_blocks(rig, next_tick)) return;

  // Hits on every packed block in an order drawn from the seed
  Random random(context.seed);
  const Tally before = tally(rig);
  background.log.restart();
  const uint64_t first = background.answered();
  for (unsigned i : block_order(context.seed, kPacked)) {
    const uint64_t sector = packed_block(i) + kSectorBytes * (i % 2);
    if (writes)
      rig.master().push(write_strobed(uint8_t(i % kIdCount), sector, random_sector(random),
                                      0x00FF00FF00FF00FFull));
    else
      rig.master().push(UpRequest::read(uint8_t(i % kIdCount), sector));
  }
  // Note the counters of the check as the last part begins
  if (!background.reach(first + kPacked - kLastPart)) return;
  const uint32_t part_growths = writes ? rig.counter(ZF_CNT_GROWTH_INSTALLS) : 0;
  const uint32_t part_store_backs = writes ? 0 : rig.counter(ZF_CNT_STORE_BACKS);
  const uint32_t part_hits = writes ? 0 : rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  if (!rig.drain()) return;

  const std::string workload = strf("%u %s on recompressed blocks", kPacked,
                                    writes ? "partial writes" : "read hits");
  idle_after(background, workload.c_str());

  // Workload checks
  const Tally now = tally(rig);
  print_rise("all hits", before, now);
  if (writes) {
    const uint32_t growths = now.growths - part_growths;
    std::printf("  last %u writes: %u growth installs\n", kLastPart, growths);
    context.require(growths > 0,
                    strf("growth installs in the last %u writes (%u)", kLastPart, growths));
  } else {
    const uint32_t hits = now.compressed_hits - part_hits;
    const uint32_t store_backs = now.store_backs - part_store_backs;
    std::printf("  last %u reads: %u compressed read hits, %u store-backs\n", kLastPart, hits,
                store_backs);
    context.require(hits > 0, strf("compressed read hits in the last %u reads (%u)", kLastPart,
                                   hits));
    context.require(store_backs > 0,
                    strf("store-backs in the last %u reads (%u)", kLastPart, store_backs));
  }
  rig.finish();
}

// Misses whose ticks offer the referenced blocks for recompression, then a
// few raw hits, so that jobs start up to the last answer
void after_recomp_offers(TestContext& context, const Latency& latency, unsigned hits) {
  BackgroundRig background(context, latency);
  TopRig& rig = background.rig;
  std::vector<uint64_t> miss_blocks;
  for (unsigned i = 0; i < kOfferMisses; ++i)
    miss_blocks.push_back(kMissBase + uint64_t(kBlockBytes) * i);
  if (!rig.start() || !store_miss_blocks(rig, miss_blocks) || !reference_packed(rig)) return;
  const uint64_t hit_block = kMissBase;
  const Tally before = tally(rig);
  background.log.restart();

  // Tick misses, then raw hits as soon as the last miss is answered
  const uint64_t first = background.answered();
  for (unsigned i : block_order(context.seed, kOfferMisses))
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount),
                                      kMissBase + uint64_t(kBlockBytes) * i));
  if (!background.reach(first + kOfferMisses - kLastMisses)) return;
  const uint32_t part_started = rig.counter(ZF_CNT_RECOMP_STARTED);
  if (!background.reach(first + kOfferMisses)) return;
  for (unsigned i = 0; i < hits; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), hit_block + kSectorBytes * (i % 2)));
  if (!rig.drain()) return;

  // Read commits and aborts before starts, so that no job ends unseen
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  const uint32_t aborted = rig.counter(ZF_CNT_RECOMP_ABORTED);
  const uint32_t started = rig.counter(ZF_CNT_RECOMP_STARTED);
  const uint32_t in_flight = started - committed - aborted;
  std::printf("  recompressions at the last answer: %u started, %u committed, %u aborted, %u "
              "in flight\n",
              started - before.started, committed - before.committed, aborted - before.aborted,
              in_flight);

  idle_after(background, strf("%u tick misses and %u raw hits", kOfferMisses, hits).c_str());

  // Workload checks
  const Tally now = tally(rig);
  print_rise("misses and hits", before, now);
  std::printf("  last %u misses and the hits: %u recompressions started\n", kLastMisses,
              started - part_started);
  context.require(started > part_started,
                  strf("recompressions started during the last %u misses and the hits (%u)",
                       kLastMisses, started - part_started));
  context.require(in_flight > 0, "recompressions in flight at the last answer");
  rig.finish();
}

// Packed blocks, then dirty blocks in every tag of a few sets, then read
// misses into those sets, which evict dirty blocks, mixed with read hits and
// writes on packed blocks
void after_mix(TestContext& context, const Latency& latency) {
  BackgroundRig background(context, latency);
  TopRig& rig = background.rig;
  const unsigned misses = 2 * kMixGroups;
  auto dirty_set = [](unsigned k) { return kNumSets - 1 - 3 * k; };
  auto miss_block = [&](unsigned i) {
    return block_in_set(kMissTag + i / kDirtySets, dirty_set(i % kDirtySets));
  };
  std::vector<uint64_t> miss_blocks;
  for (unsigned i = 0; i < misses; ++i) miss_blocks.push_back(miss_block(i));
  uint64_t next_tick = kTickBase;
  if (!rig.start() || !store_miss_blocks(rig, miss_blocks) || !pack_blocks(rig, next_tick))
    return;

  // Random data in every tag of the dirty sets; the last writes already evict
  Random random(context.seed);
  for (unsigned tag = 0; tag < kTagsPerSet; ++tag)
    for (unsigned k = 0; k < kDirtySets; ++k)
      rig.master().push(write_full(uint8_t((tag * kDirtySets + k) % kIdCount),
                                   block_in_set(kDirtyTag + tag, dirty_set(k)),
                                   random_sector(random)));
  if (!rig.drain()) return;
  std::printf("  %u blocks in %u sets made dirty by cycle %llu\n", kTagsPerSet * kDirtySets,
              kDirtySets, static_cast<unsigned long long>(rig.bench().cycle()));

  // Groups of a miss, a read hit, a miss and a write on packed blocks, then
  // the last part: read hits and writes on packed blocks only
  const std::vector<unsigned> order = block_order(context.seed, kPacked);
  const Tally before = tally(rig);
  background.log.restart();
  const uint64_t first = background.answered();
  unsigned packed = 0;
  auto push_packed = [&](bool write) {
    const unsigned i = order[packed++];
    const uint64_t sector = packed_block(i) + kSectorBytes * (i % 2);
    if (write)
      rig.master().push(write_strobed(uint8_t(i % kIdCount), sector, random_sector(random),
                                      0x00FF00FF00FF00FFull));
    else
      rig.master().push(UpRequest::read(uint8_t(i % kIdCount), sector));
  };
  for (unsigned group = 0; group < kMixGroups; ++group) {
    rig.master().push(UpRequest::read(uint8_t((2 * group) % kIdCount), miss_block(2 * group)));
    push_packed(false);
    rig.master().push(UpRequest::read(uint8_t((2 * group + 1) % kIdCount),
                                      miss_block(2 * group + 1)));
    push_packed(true);
  }
  const unsigned mixed = 4 * kMixGroups;

  // The last part goes out once all but four of the mixed requests are answered
  if (!background.reach(first + mixed - 4)) return;
  const uint32_t part_store_backs = rig.counter(ZF_CNT_STORE_BACKS);
  const uint32_t part_growths = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  for (unsigned i = 0; i < kLastPart; ++i) push_packed(i % 2);
  if (!rig.drain()) return;
  unsigned outstanding = 0;
  const uint64_t last = background.log.last_response();
  for (const PortLog::Transfer& transfer : background.log.down)
    outstanding += transfer.write && transfer.region == Region::Block && transfer.cycle <= last &&
                   (!transfer.done || transfer.done > last);
  std::printf("  %u block writes outstanding downstream at the last answer\n", outstanding);

  idle_after(background, strf("%u misses evicting dirty blocks among hits and writes on "
                              "recompressed blocks",
                              misses)
                             .c_str());

  // Workload checks
  const Tally now = tally(rig);
  print_rise("whole mix", before, now);
  const uint32_t write_backs = now.write_backs - before.write_backs;
  const uint32_t store_backs = now.store_backs - part_store_backs;
  const uint32_t growths = now.growths - part_growths;
  std::printf("  last %u requests: %u store-backs, %u growth installs\n", kLastPart, store_backs,
              growths);
  context.require(4 * write_backs >= 3 * misses,
                  strf("three misses in four or more evicted a dirty block (%u write-backs)",
                       write_backs));
  context.require(store_backs > 0,
                  strf("store-backs in the last %u requests (%u)", kLastPart, store_backs));
  context.require(growths > 0,
                  strf("growth installs in the last %u requests (%u)", kLastPart, growths));
  rig.finish();
}

}  // namespace

void register_idle_background_tests(TestRegistry& registry) {
  for (const Latency& latency : kLatencies) {
    const Latency range = latency;
    registry.add(variant_name(strf("idle_background_store_backs_%s", range.name).c_str()),
                 [range](TestContext& context) { after_compressed(context, range, false); });
    registry.add(variant_name(strf("idle_background_growth_%s", range.name).c_str()),
                 [range](TestContext& context) { after_compressed(context, range, true); });
    registry.add(variant_name(strf("idle_background_recomp_%s", range.name).c_str()),
                 [range](TestContext& context) { after_recomp_offers(context, range, 4); });
    registry.add(variant_name(strf("idle_background_recomp_last_hit_%s", range.name).c_str()),
                 [range](TestContext& context) { after_recomp_offers(context, range, 1); });
    registry.add(variant_name(strf("idle_background_mix_%s", range.name).c_str()),
                 [range](TestContext& context) { after_mix(context, range); });
  }
}

}  // namespace zf::top
