// Reclaim around a miss into a full set

#include <algorithm>
#include <cstdio>
#include <vector>

#include "zf_slice_model.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr uint8_t kMetaIdBit = 0x20;
// Blocks per set in the filler sets, below the 16 primary ways
constexpr unsigned kFillerWays = 15;
// Victims a reclaim round may take beyond the one the model takes, with up
// to 8 pending at once
constexpr int64_t kMaxLead = 7;

// One request at a time, each followed by the background pause, with the
// transaction model stepped behind it. The model reclaims exactly to the
// watermark after each request. The design asks for victims while its free
// segments are below the watermark, with up to 8 victims pending, so after
// every request its EVICTIONS counter may run ahead of the model's by up to
// 7 and never behind it. The array is filled to the watermark with one full
// set of 32 blocks, a miss goes into that set, and further misses follow.
// After the first round of several victims, the block at the head of the
// model's pool 0, which that round took in the design, is read again, and
// the fills of both sides for it are printed.
void fills_full_set(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 200).limits(40000000, 20000));
  if (!rig.start(false)) return;

  model::Config config;
  config.num_sets = kNumSets;
  config.variant = model::Variant::C;
  config.comp_enable = false;
  model::SliceModel model(config);
  uint64_t model_fills = 0;
  model.meter().observer = [&](const model::DramAccess& access) {
    if (!access.write && access.kind == model::DramKind::Data) ++model_fills;
  };

  // Block reads at the pins
  Bench& bench = rig.bench();
  uint64_t design_fills = 0;
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.ar.fire() && !(bench.pins.down.ar.id & kMetaIdBit)) ++design_fills;
  });
  bench.attach(watcher);

  // Issue one read, settle and compare the eviction counts
  uint64_t number = 0;
  unsigned outside = 0;
  int64_t lead = 0;
  int64_t lead_max = 0;
  unsigned rounds = 0;
  auto step = [&](uint64_t addr, const char* what, bool shown = false) {
    const uint64_t fills_before = design_fills;
    const uint64_t model_before = model_fills;
    if (!rig.run_one(UpRequest::read(uint8_t(number % 32), addr), 40000)) return false;
    if (!rig.settle(40000)) return false;
    model.read(addr);
    const int64_t now = int64_t(rig.counter(ZF_CNT_EVICTIONS)) - int64_t(model.counters().evictions);
    if (now > lead) ++rounds;
    const bool inside = now >= 0 && now <= kMaxLead;
    if (!inside) ++outside;
    if (!inside || now != lead || shown || context.verbose)
      std::printf("  request %llu (%s), read 0x%llx: EVICTIONS ahead of the model by %lld; fills design %llu, "
                  "model %llu\n",
                  static_cast<unsigned long long>(number), what, static_cast<unsigned long long>(addr),
                  static_cast<long long>(now), static_cast<unsigned long long>(design_fills - fills_before),
                  static_cast<unsigned long long>(model_fills - model_before));
    lead = now;
    lead_max = std::max(lead_max, now);
    ++number;
    return rig.ok();
  };

  // Fill every other set to 15 blocks, set 0 to 32, then every other set
  // once more, which brings the free segments down to the watermark
  for (unsigned tag = 0; tag < kFillerWays; ++tag)
    for (unsigned set = 1; set < kNumSets; ++set)
      if (!step(block_in_set(tag, set), "filler")) return;
  for (unsigned tag = 0; tag < 32; ++tag)
    if (!step(block_in_set(tag, 0), "full set")) return;
  bool reread = false;
  for (unsigned set = 1; set < kNumSets; ++set) {
    if (!step(block_in_set(kFillerWays, set), "to the watermark")) return;

    // Read the model's next victim once the design is ahead
    if (!reread && lead > 0) {
      const std::vector<uint32_t> heads = model.pool_contents(0);
      if (heads.empty()) continue;
      const uint64_t victim = model.entry(heads.front()).block_addr;
      if (!step(victim, "the model's next victim", true)) return;
      reread = true;
    }
  }
  std::printf("  %llu requests filled the array: %u evictions, model %llu, model free segments %u\n",
              static_cast<unsigned long long>(number), rig.counter(ZF_CNT_EVICTIONS),
              static_cast<unsigned long long>(model.counters().evictions), model.free_segments());
  context.require(reread, "the design ran ahead of the model and a victim was read again");

  // A miss into the full set, then misses into other sets
  if (!step(block_in_set(32, 0), "miss into the full set")) return;
  for (unsigned set = 1; set < 34; ++set)
    if (!step(block_in_set(kFillerWays + 1, set), "misses after")) return;
  std::printf("  %llu requests: design fills %llu, model fills %llu, evictions design %u, model %llu; %u rounds "
              "ahead of the model, at most %lld victims\n",
              static_cast<unsigned long long>(number), static_cast<unsigned long long>(design_fills),
              static_cast<unsigned long long>(model_fills), rig.counter(ZF_CNT_EVICTIONS),
              static_cast<unsigned long long>(model.counters().evictions), rounds, static_cast<long long>(lead_max));
  context.require(outside == 0, strf("after every request the design's evictions are 0 to %lld ahead of the "
                                     "model's (%u requests outside)",
                                     static_cast<long long>(kMaxLead), outside));
  rig.finish();
}

}  // namespace

void register_reclaim_tests(TestRegistry& registry) {
  registry.add(variant_name("fills_full_set"), fills_full_set, 613);
}

}  // namespace zf::top
