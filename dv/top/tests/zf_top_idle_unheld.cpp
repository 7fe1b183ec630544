// Last answers of read misses into empty sets

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "zf_top_idle.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr uint64_t kMissTag = 5;
constexpr unsigned kLoneSet = 9;
constexpr unsigned kFirstBurstSet = 16;
constexpr unsigned kReferenceSet = 60;
constexpr unsigned kKeptSet = 110;
constexpr unsigned kKeptLatency = 400;
constexpr unsigned kQuietCycles = 500;
constexpr unsigned kBurstMisses = 8;
constexpr long kSlack = 1;

// First R beat of every upstream burst, by ID
class FirstBeats : public Agent {
 public:
  explicit FirstBeats(Bench& bench) : bench_(bench) {}

  std::array<std::vector<uint64_t>, kIdCount> cycles{};

  void observe() override {
    if (bench_.in_reset()) return;
    const AxiRead& r = bench_.pins.up.r;
    if (!r.fire()) return;
    if (!in_burst_) cycles[r.id & (kIdCount - 1)].push_back(bench_.cycle());
    in_burst_ = !r.last;
  }
  void on_reset() override { in_burst_ = false; }

 private:
  Bench& bench_;
  bool in_burst_ = false;
};

struct Answer {
  uint8_t id = 0;
  uint64_t block = 0;
  uint64_t fill = 0;
  uint64_t first_beat = 0;

  long latency() const { return long(first_beat) - long(fill); }
};

struct UnheldRig : LoggedRig {
  FirstBeats beats;

  UnheldRig(TestContext& context, unsigned latency)
      : LoggedRig(context, idle_options(latency, latency)), beats(rig.bench()) {
    rig.bench().attach(beats);
  }
};

// Start of the block's data in DRAM: the block itself in variant C, its run
// in the heap in variant U
uint64_t data_address(TopRig& rig, uint64_t block) {
  if (!kVariantU) return block;
  const SmtEntry entry = rig.decoder->entry(block);
  if (!entry.capacity) return ~uint64_t(0);
  return rig.layout.heap_base + uint64_t(kBeatBytes) * entry.run_base;
}

// Ties an answer to the last beat of its fill and to its first R beat, both
// from cycle since on. A missing fill or beat fails the case.
bool find_answer(UnheldRig& unheld, Answer& answer, uint64_t since) {
  TopRig& rig = unheld.rig;
  const uint64_t start = data_address(rig, answer.block);
  for (const PortLog::Transfer& transfer : unheld.log.down) {
    if (transfer.write || transfer.region != Region::Block || transfer.cycle < since) continue;
    if (transfer.addr < start || transfer.addr >= start + kBlockBytes || !transfer.done) continue;
    answer.fill = transfer.done;
    break;
  }
  for (uint64_t cycle : unheld.beats.cycles[answer.id]) {
    if (cycle < since) continue;
    answer.first_beat = cycle;
    break;
  }
  rig.context.require(answer.fill != 0,
                      strf("fill of block 0x%llx seen downstream",
                           static_cast<unsigned long long>(answer.block)));
  rig.context.require(answer.first_beat != 0,
                      strf("first R beat of ID %u seen", unsigned(answer.id)));
  return answer.fill && answer.first_beat;
}

void print_answer(const char* label, const Answer& answer) {
  std::printf("  %s: block 0x%llx on ID %u, fill ends at cycle %llu, first R beat at cycle %llu, "
              "%ld cycles\n",
              label, static_cast<unsigned long long>(answer.block), unsigned(answer.id),
              static_cast<unsigned long long>(answer.fill),
              static_cast<unsigned long long>(answer.first_beat), answer.latency());
}

// Writes the blocks of the case and cleans them out, so that each read later
// misses into an empty set and fills stored data in both variants
bool store(UnheldRig& unheld, const std::vector<uint64_t>& blocks) {
  TopRig& rig = unheld.rig;
  Random random(rig.context.seed);
  if (!rig.start() || !rig.store_raw_blocks(random, blocks, 400000)) return false;
  rig.bench().run(kQuietCycles);
  return rig.ok();
}

// Fill-to-R figure of an answer that leaves another read open. The kept read
// goes first, and its DRAM reads take 400 cycles until its block data read
// is accepted, so that it is still open when the measured answer leaves.
bool open_reference(UnheldRig& unheld, Answer& reference) {
  TopRig& rig = unheld.rig;
  Bench& bench = rig.bench();
  DramConfig& dram = rig.dram().config();
  const unsigned latency = dram.latency_min;
  const uint64_t since = bench.cycle();
  const size_t seen = unheld.log.down.size();

  // Keep one read open
  Answer kept;
  kept.id = 1;
  kept.block = block_in_set(kMissTag, kKeptSet);
  dram.latency_min = dram.latency_max = kKeptLatency;
  rig.master().push(UpRequest::read(kept.id, kept.block));
  const bool accepted = bench.run_until(
      [&] {
        for (size_t i = seen; i < unheld.log.down.size(); ++i) {
          const PortLog::Transfer& transfer = unheld.log.down[i];
          if (!transfer.write && transfer.region == Region::Block) return true;
        }
        return false;
      },
      5000, "block data read of the kept miss");
  dram.latency_min = dram.latency_max = latency;
  if (!accepted) return false;

  // Measure a miss behind it
  reference.id = 2;
  reference.block = block_in_set(kMissTag, kReferenceSet);
  rig.master().push(UpRequest::read(reference.id, reference.block));
  if (!rig.drain()) return false;
  if (!find_answer(unheld, reference, since) || !find_answer(unheld, kept, since)) return false;
  print_answer("answer with a read left open", reference);
  print_answer("kept read", kept);
  rig.context.require(kept.first_beat > reference.first_beat,
                      "the kept read still open at the measured answer");
  return rig.ok();
}

struct MissCounts {
  uint32_t misses = 0;
  uint32_t evictions = 0;
};

MissCounts miss_counts(TopRig& rig) {
  return {rig.counter(ZF_CNT_READ_MISSES), rig.counter(ZF_CNT_EVICTIONS)};
}

// Reads the counts again once the case is over: every measured read missed
// and none evicted a block
void check_counts(TopRig& rig, const MissCounts& before, unsigned misses) {
  const MissCounts after = miss_counts(rig);
  std::printf("  read misses %u, evictions %u\n", after.misses - before.misses,
              after.evictions - before.evictions);
  rig.context.require(after.misses - before.misses == misses,
                      strf("every measured read missed (%u of %u)", after.misses - before.misses,
                           misses));
  rig.context.require(after.evictions == before.evictions, "no block evicted");
}

// Idle rule from the last R beat
void check_idle(UnheldRig& unheld, const char* workload) {
  TopRig& rig = unheld.rig;
  const uint64_t last_r = unheld.log.last_r;
  idle_window(rig, last_r, workload);
  report_downstream(rig.context, unheld.log, rig.bench().cycle(), last_r, "the last R beat");
}

// One read miss after a quiet stretch, against the figure with a read left open
void lone_miss_unheld(TestContext& context) {
  UnheldRig unheld(context, 60);
  TopRig& rig = unheld.rig;
  Answer lone;
  lone.id = 3;
  lone.block = block_in_set(kMissTag, kLoneSet);
  const std::vector<uint64_t> blocks = {lone.block, block_in_set(kMissTag, kReferenceSet),
                                        block_in_set(kMissTag, kKeptSet)};
  if (!store(unheld, blocks)) return;

  Answer reference;
  if (!open_reference(unheld, reference)) return;
  const MissCounts before = miss_counts(rig);
  rig.bench().run(kQuietCycles);

  // Issue the lone miss
  const uint64_t since = rig.bench().cycle();
  unheld.log.restart();
  if (!rig.run_one(UpRequest::read(lone.id, lone.block)) || !find_answer(unheld, lone, since))
    return;
  print_answer("lone answer", lone);
  const long held = lone.latency() - reference.latency();
  std::printf("  lone answer %ld cycles after the figure with a read left open\n", held);
  context.require(held <= kSlack && held >= -kSlack,
                  strf("lone answer not held behind its install (%ld cycles from fill to R "
                       "against %ld)",
                       lone.latency(), reference.latency()));

  check_idle(unheld, "a lone read miss into an empty set");
  check_counts(rig, before, 1);
  rig.finish();
}

// Read misses back to back into empty sets at the DRAM rate
void short_burst_unheld(TestContext& context) {
  UnheldRig unheld(context, 58);
  TopRig& rig = unheld.rig;
  std::vector<Answer> burst(kBurstMisses);
  std::vector<uint64_t> blocks = {block_in_set(kMissTag, kReferenceSet),
                                  block_in_set(kMissTag, kKeptSet)};
  for (unsigned i = 0; i < kBurstMisses; ++i) {
    burst[i].id = uint8_t(8 + i);
    burst[i].block = block_in_set(kMissTag, kFirstBurstSet + i);
    blocks.push_back(burst[i].block);
  }
  if (!store(unheld, blocks)) return;

  Answer reference;
  if (!open_reference(unheld, reference)) return;
  const MissCounts before = miss_counts(rig);
  rig.bench().run(kQuietCycles);

  // Issue the burst
  const uint64_t since = rig.bench().cycle();
  unheld.log.restart();
  for (const Answer& answer : burst) rig.master().push(UpRequest::read(answer.id, answer.block));
  if (!rig.drain()) return;
  for (Answer& answer : burst) {
    if (!find_answer(unheld, answer, since)) return;
  }

  // Compare the last answer with the others
  std::sort(burst.begin(), burst.end(),
            [](const Answer& a, const Answer& b) { return a.first_beat < b.first_beat; });
  long others = 0;
  for (unsigned i = 0; i < kBurstMisses; ++i) {
    print_answer(strf("answer %u", i + 1).c_str(), burst[i]);
    if (i + 1 < kBurstMisses) others = std::max(others, burst[i].latency());
  }
  const Answer& last = burst.back();
  std::printf("  fill to first R beat: last answer %ld, others up to %ld, with a read left "
              "open %ld cycles\n",
              last.latency(), others, reference.latency());
  context.require(last.latency() <= others + kSlack,
                  strf("last answer not held behind the installs (%ld cycles from fill to R "
                       "against up to %ld for the others)",
                       last.latency(), others));

  check_idle(unheld, strf("%u read misses into empty sets", kBurstMisses).c_str());
  check_counts(rig, before, kBurstMisses);
  rig.finish();
}

}  // namespace

// Variant U holds the last answer until every install is answered, so the
// cases run in variant C only
void register_idle_unheld_tests(TestRegistry& registry) {
  if (kVariantU) return;
  registry.add(variant_name("lone_miss_unheld"), lone_miss_unheld, 1);
  registry.add(variant_name("short_burst_unheld"), short_burst_unheld, 1);
}

}  // namespace zf::top
