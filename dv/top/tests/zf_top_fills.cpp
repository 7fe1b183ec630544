// Fill addresses against the transaction model

#include <cstdio>
#include <deque>
#include <unordered_map>
#include <vector>

#include "zf_slice_model.h"
#include "zf_top_miss_monitor.h"
#include "zf_top_rig.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

// Requests of the mixed workload compared after its write pass
constexpr uint64_t kCompared = 16384;
// Divergences printed in full
constexpr unsigned kShown = 12;

UpRequest request_of(const workload::Request& request, uint8_t id) {
  if (request.write) return UpRequest::write_sector(id, request.addr, request.data.data(), request.strobes);
  return UpRequest::read(id, request.addr);
}

// The DRAM traffic workload at 128 sets (variant C, COMP_ENABLE clear), one
// request at a time, with the model stepped behind each response. The block
// reads of each request at the pins are compared with the model's fills for
// the same request, and the first requests where they part are printed with
// the history of their block on both sides.
void fills_against_model(TestContext& context) {
  const uint64_t footprint = 8 * kArrayBytes;
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  options.smt_size = footprint;
  options.cycle_limit = 60000000;
  TopRig rig(context, options);
  rig.master().config().max_outstanding = 1;
  if (!rig.start(false)) return;
  workload::DataMap map(footprint, workload::kMixedDataSeed);

  model::Config config;
  config.num_sets = kNumSets;
  config.variant = model::Variant::C;
  config.comp_enable = false;
  config.store.covered_bytes = footprint;
  model::SliceModel model(config);
  std::vector<uint64_t> model_fills;
  model.meter().observer = [&](const model::DramAccess& access) {
    if (!access.write && access.kind == model::DramKind::Data) model_fills.push_back(access.block_addr);
  };

  // Block reads at the pins
  Bench& bench = rig.bench();
  std::vector<uint64_t> design_fills;
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.ar.fire())
      design_fills.push_back((bench.pins.down.ar.addr & kAddrMask) & ~uint64_t(kBlockBytes - 1));
  });
  bench.attach(watcher);

  // History of every block: request numbers of its fills and model evictions
  std::unordered_map<uint64_t, uint64_t> design_last_fill;
  std::unordered_map<uint64_t, uint64_t> model_last_fill;
  std::unordered_map<uint64_t, uint64_t> model_evicted;
  uint64_t design_total = 0;
  uint64_t model_total = 0;
  uint64_t design_only = 0;
  uint64_t model_only = 0;
  unsigned shown = 0;

  auto step = [&](const workload::Request& request, uint64_t number, bool compare) {
    design_fills.clear();
    model_fills.clear();
    rig.master().push(request_of(request, uint8_t(number % kIdCount)));
    if (!rig.drain(400000)) return false;
    const uint64_t block = request.addr & ~uint64_t(kBlockBytes - 1);
    const bool was_resident = model.find(block).has_value();
    const model::Result result =
        request.write ? model.write(request.addr, request.data, request.strobes) : model.read(request.addr);
    if (result.evicted) model_evicted[result.evicted_addr] = number;
    const bool design_fetched = !design_fills.empty();
    const bool model_fetched = !model_fills.empty();
    for (uint64_t addr : design_fills) design_last_fill[addr] = number;
    for (uint64_t addr : model_fills) model_last_fill[addr] = number;
    if (!compare) return true;
    design_total += design_fills.size();
    model_total += model_fills.size();
    if (design_fetched == model_fetched) return true;
    design_fetched ? ++design_only : ++model_only;
    if (shown++ < kShown) {
      auto last = [](const std::unordered_map<uint64_t, uint64_t>& history, uint64_t key) {
        const auto found = history.find(key);
        return found == history.end() ? -1ll : static_cast<long long>(found->second);
      };
      std::printf("  request %llu, %s 0x%llx: %s fetched the block; the model %s it before "
                  "(last model fill %lld, model eviction %lld, last design fill %lld)\n",
                  static_cast<unsigned long long>(number), request.write ? "write" : "read",
                  static_cast<unsigned long long>(request.addr), design_fetched ? "only the design" : "only the model",
                  was_resident ? "held" : "did not hold", last(model_last_fill, block),
                  last(model_evicted, block), last(design_last_fill, block));
    }
    return true;
  };

  // Write pass, then the compared requests of the stream
  workload::WritePass pass(map);
  uint64_t number = 0;
  std::printf("  write pass of %llu writes, then %llu requests compared\n",
              static_cast<unsigned long long>(pass.length()), static_cast<unsigned long long>(kCompared));
  while (!pass.done()) {
    if (!step(pass.next(), number++, true)) return;
    if (number % 8192 == 0) {
      std::printf("  write pass: %llu writes\n", static_cast<unsigned long long>(number));
      std::fflush(stdout);
    }
  }
  std::printf("  write pass: design fills %llu, model fills %llu, requests where only the design "
              "fetched %llu, only the model %llu\n",
              static_cast<unsigned long long>(design_total), static_cast<unsigned long long>(model_total),
              static_cast<unsigned long long>(design_only), static_cast<unsigned long long>(model_only));
  workload::RequestStream stream(map, workload::kMixedStreamSeed, false);
  for (uint64_t i = 0; i < kCompared; ++i) {
    if (!step(stream.next(), number++, true)) return;
    if ((i + 1) % 4096 == 0) {
      std::printf("  %llu requests: design fills %llu, model fills %llu, only the design %llu, only the "
                  "model %llu\n",
                  static_cast<unsigned long long>(i + 1), static_cast<unsigned long long>(design_total),
                  static_cast<unsigned long long>(model_total), static_cast<unsigned long long>(design_only),
                  static_cast<unsigned long long>(model_only));
      std::fflush(stdout);
    }
  }
  std::printf("  read hits %u of the design since reset, model %llu\n", rig.counter(ZF_CNT_READ_HITS),
              static_cast<unsigned long long>(model.counters().read_hits));
  context.require(design_total > 0 && model_total > 0, "both sides fetched blocks");
  context.require(design_only == 0 && model_only == 0,
                  strf("the design and the model fetch the same blocks (%llu and %llu requests differ)",
                       static_cast<unsigned long long>(design_only),
                       static_cast<unsigned long long>(model_only)));
  rig.finish();
}

// The same requests with up to 64 in flight on random IDs, as the DRAM
// traffic case issues them. The master keeps its AR and AW queues apart, so
// the slice takes writes up to a few thousand requests ahead of the reads
// pushed before them. The model therefore serves the requests in the order of
// their address handshakes, one at a time, and its fills in push order are
// printed beside. The fills of the window are compared in total, together
// with the ticks that the replacement engine accepts for the primary misses.
void fills_in_flight(TestContext& context) {
  const uint64_t footprint = 8 * kArrayBytes;
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  options.smt_size = footprint;
  options.cycle_limit = 60000000;
  TopRig rig(context, options);
  if (!rig.start(false)) return;
  workload::DataMap map(footprint, workload::kMixedDataSeed);

  model::Config config;
  config.num_sets = kNumSets;
  config.variant = model::Variant::C;
  config.comp_enable = false;
  config.store.covered_bytes = footprint;
  model::SliceModel model(config);
  model::SliceModel push_model(config);
  uint64_t model_fills = 0;
  uint64_t push_fills = 0;
  model.meter().observer = [&](const model::DramAccess& access) {
    if (!access.write && access.kind == model::DramKind::Data) ++model_fills;
  };
  push_model.meter().observer = [&](const model::DramAccess& access) {
    if (!access.write && access.kind == model::DramKind::Data) ++push_fills;
  };

  // Pushed requests wait per channel until the slice takes their address
  std::deque<workload::Request> pushed_reads;
  std::deque<workload::Request> pushed_writes;
  std::vector<workload::Request> accepted;
  uint64_t misplaced = 0;
  const uint64_t block_mask = ~uint64_t(kBlockBytes - 1);
  Bench& bench = rig.bench();
  uint64_t design_fills = 0;
  auto take = [&](std::deque<workload::Request>& queue, uint64_t addr) {
    if (queue.empty() || ((queue.front().addr ^ addr) & kAddrMask & block_mask) != 0) {
      ++misplaced;
      return;
    }
    accepted.push_back(queue.front());
    queue.pop_front();
  };
  Watcher watcher([&] {
    if (bench.in_reset()) return;
    const SlicePins& pins = bench.pins;
    if (pins.down.ar.fire()) ++design_fills;
    if (pins.up.ar.fire()) take(pushed_reads, pins.up.ar.addr);
    if (pins.up.aw.fire()) take(pushed_writes, pins.up.aw.addr);
  });
  bench.attach(watcher);
  MissMonitor monitor(bench);

  // Steps a model through one request
  auto apply = [](model::SliceModel& target, const workload::Request& request) {
    if (request.write)
      target.write(request.addr, request.data, request.strobes);
    else
      target.read(request.addr);
  };

  // Pushes requests in groups of 8,192 and steps the models through each
  Random ids(context.seed);
  auto run = [&](auto next, uint64_t count, bool random_ids, const char* what) {
    for (uint64_t i = 0; i < count && !bench.stopped(); ++i) {
      const workload::Request request = next();
      rig.master().push(request_of(request, random_ids ? uint8_t(ids.below(kIdCount)) : 0));
      (request.write ? pushed_writes : pushed_reads).push_back(request);
      apply(push_model, request);
      if ((i + 1) % 8192 == 0 || i + 1 == count) {
        if (!rig.drain(4000000)) return false;
        for (const workload::Request& taken : accepted) apply(model, taken);
        accepted.clear();
        std::printf("  %s: %llu of %llu requests; fills: design %llu, model %llu (push order %llu); ticks "
                    "%llu for %llu primary misses\n",
                    what, static_cast<unsigned long long>(i + 1), static_cast<unsigned long long>(count),
                    static_cast<unsigned long long>(design_fills), static_cast<unsigned long long>(model_fills),
                    static_cast<unsigned long long>(push_fills), static_cast<unsigned long long>(monitor.ticks),
                    static_cast<unsigned long long>(monitor.primary_misses()));
        std::fflush(stdout);
      }
    }
    return !bench.stopped();
  };
  workload::WritePass pass(map);
  if (!run([&] { return pass.next(); }, pass.length(), false, "write pass")) return;
  workload::RequestStream stream(map, workload::kMixedStreamSeed, false);
  design_fills = model_fills = push_fills = 0;
  monitor.clear();
  if (!run([&] { return stream.next(); }, kCompared, true, "requests")) return;
  rig.settle(400000);
  monitor.print("over the compared requests");
  const double ratio = model_fills ? double(design_fills) / double(model_fills) : 0.0;
  const double push_ratio = push_fills ? double(design_fills) / double(push_fills) : 0.0;
  std::printf("  design fills %llu, model fills in handshake order %llu (ratio %.4f), in push order %llu "
              "(ratio %.4f); ticks %llu for %llu primary misses\n",
              static_cast<unsigned long long>(design_fills), static_cast<unsigned long long>(model_fills), ratio,
              static_cast<unsigned long long>(push_fills), push_ratio,
              static_cast<unsigned long long>(monitor.ticks),
              static_cast<unsigned long long>(monitor.primary_misses()));
  context.require(misplaced == 0 && pushed_reads.empty() && pushed_writes.empty(),
                  strf("every address handshake takes the next pushed request of its channel (%llu do not, "
                       "%zu reads and %zu writes left)",
                       static_cast<unsigned long long>(misplaced), pushed_reads.size(), pushed_writes.size()));
  context.require(model_fills > 0 && design_fills > 0, "both sides fetched blocks");
  context.require(monitor.ticks == monitor.primary_misses(), "one tick per primary miss");
  context.require(design_fills == model_fills, "the design fetches as many blocks as the model");
  rig.finish();
}

}  // namespace

void register_fill_tests(TestRegistry& registry) {
  if (!kVariantU) {
    registry.add_long(variant_name("fills_against_model"), fills_against_model, 611);
    registry.add_long(variant_name("fills_in_flight"), fills_in_flight, 612);
  }
}

}  // namespace zf::top
