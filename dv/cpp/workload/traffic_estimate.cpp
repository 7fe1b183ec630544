// Expected DRAM traffic and decompression share

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <string>
#include <vector>

#include "zf_codec.h"
#include "zf_slice_model.h"
#include "zf_workload.h"

using namespace zf::model;
namespace wl = zf::workload;

namespace {

struct KindStats {
  uint64_t reads = 0;
  std::array<uint64_t, kDramKinds> read_bytes{};
  std::array<uint64_t, kDramKinds> write_bytes{};
};

struct RunStats {
  std::string name;
  Counters counters;
  Traffic traffic;
  std::array<KindStats, wl::kKinds> kinds{};
  uint64_t reads = 0;
  uint64_t writes = 0;
  // Read hits whose block missed within the last kMergeWindow requests
  uint64_t hits_near_miss = 0;
  uint64_t mismatches = 0;
  uint64_t model_errors = 0;
  bool invariants = true;
  double seconds = 0;

  double per_read(uint64_t bytes) const { return reads ? double(bytes) / double(reads) : 0.0; }
  double read_bytes_per_read() const { return per_read(traffic.total_read()); }
};

// Requests the top-level case keeps in flight. A read that follows a miss of
// its block this closely can find the miss still open there, merge into its
// MSHR and be counted as a miss, while it hits here.
constexpr uint64_t kMergeWindow = 64;

RunStats run_workload(const std::string& name, const Config& config, const wl::DataMap& map,
                      uint64_t stream_seed, uint64_t warmup, uint64_t measured, bool reads_only) {
  auto start = std::chrono::steady_clock::now();
  std::printf("traffic: running %s\n", name.c_str());
  std::fflush(stdout);

  RunStats stats;
  stats.name = name;
  SliceModel model(config);
  std::vector<Block> reference(map.footprint() / kBlockBytes);
  std::vector<uint64_t> last_miss(reference.size(), ~uint64_t(0));
  uint64_t serial = 0;

  auto apply = [&](const wl::Request& request, bool measure) {
    const uint64_t block = request.addr / kBlockBytes;
    Block& expected = reference[block];
    unsigned half = unsigned(request.addr & 64);
    const uint64_t misses_before = model.counters().read_misses + model.counters().write_misses;
    const uint64_t hits_before = model.counters().read_hits;
    auto note_miss = [&] {
      if (model.counters().read_misses + model.counters().write_misses != misses_before)
        last_miss[block] = serial;
      ++serial;
    };
    if (request.write) {
      model.write(request.addr, request.data, request.strobes);
      note_miss();
      std::copy(request.data.begin(), request.data.end(), expected.begin() + half);
      if (measure) ++stats.writes;
      return;
    }
    const bool near_miss = last_miss[block] != ~uint64_t(0) && serial - last_miss[block] <= kMergeWindow;
    Result result = model.read(request.addr);
    if (measure && near_miss && model.counters().read_hits != hits_before) ++stats.hits_near_miss;
    note_miss();
    if (result.error || !std::equal(result.data.begin(), result.data.end(), expected.begin() + half)) {
      ++stats.mismatches;
    }
    if (measure) {
      ++stats.reads;
      ++stats.kinds[unsigned(map.kind_of(request.addr))].reads;
    }
  };

  // Run the write pass, then the warm-up requests of the stream
  wl::WritePass pass(map);
  while (!pass.done()) apply(pass.next(), false);
  wl::RequestStream stream(map, stream_seed, reads_only);
  for (uint64_t n = 0; n < warmup; ++n) apply(stream.next(), false);

  // Measure with the counters cleared and every DRAM byte given its kind
  model.clear_counters();
  model.meter().observer = [&](const DramAccess& access) {
    KindStats& kind = stats.kinds[unsigned(map.kind_of(access.block_addr))];
    auto& side = access.write ? kind.write_bytes : kind.read_bytes;
    side[unsigned(access.kind)] += access.bytes;
  };
  for (uint64_t n = 0; n < measured; ++n) apply(stream.next(), true);
  model.meter().observer = nullptr;

  stats.counters = model.counters();
  stats.traffic = model.traffic();
  stats.model_errors = model.model_errors();
  std::string why;
  stats.invariants = model.check(&why);
  if (!stats.invariants) std::printf("traffic: invariant broken in %s: %s\n", name.c_str(), why.c_str());
  stats.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  return stats;
}

Config make_config(Variant variant, bool comp_enable, uint64_t footprint, unsigned sets = 1024) {
  Config config;
  config.num_sets = sets;
  config.variant = variant;
  config.comp_enable = comp_enable;
  config.store.covered_bytes = footprint;
  return config;
}

void print_histogram(const wl::DataMap& map) {
  std::printf("\nBlock sizes of the initial image (codec size, blocks)\n");
  std::printf("%-20s %8s %8s %8s %8s %8s %8s %9s\n", "kind", "blocks", "size 0", "size 1", "size 2",
              "size 3", "size 4", "segments");
  std::array<std::array<uint64_t, 5>, wl::kKinds> counts{};
  for (uint64_t addr = 0; addr < map.footprint(); addr += kBlockBytes) {
    unsigned size = zf::codec::compress(map.block(addr, 0)).size;
    ++counts[unsigned(map.kind_of(addr))][size];
  }
  std::array<uint64_t, 5> total{};
  for (unsigned k = 0; k < wl::kKinds; ++k) {
    uint64_t blocks = 0;
    uint64_t segments = 0;
    for (unsigned s = 0; s < 5; ++s) {
      blocks += counts[k][s];
      segments += s * counts[k][s];
      total[s] += counts[k][s];
    }
    std::printf("%-20s %8llu %8llu %8llu %8llu %8llu %8llu %9.2f\n", wl::kind_name(wl::Kind(k)),
                (unsigned long long)blocks, (unsigned long long)counts[k][0],
                (unsigned long long)counts[k][1], (unsigned long long)counts[k][2],
                (unsigned long long)counts[k][3], (unsigned long long)counts[k][4],
                double(segments) / double(blocks));
  }
  uint64_t blocks = 0;
  uint64_t segments = 0;
  for (unsigned s = 0; s < 5; ++s) {
    blocks += total[s];
    segments += s * total[s];
  }
  std::printf("%-20s %8llu %8llu %8llu %8llu %8llu %8llu %9.2f\n", "all", (unsigned long long)blocks,
              (unsigned long long)total[0], (unsigned long long)total[1], (unsigned long long)total[2],
              (unsigned long long)total[3], (unsigned long long)total[4], double(segments) / double(blocks));
}

void print_runs(const std::vector<RunStats>& runs) {
  std::printf("\nMixed workload, measured part (bytes per upstream read)\n");
  std::printf("%-28s %9s %8s %8s %8s %8s %8s %8s %9s\n", "build", "reads", "hit", "data", "SMT", "stack",
              "read", "write", "time s");
  for (const RunStats& run : runs) {
    const Counters& c = run.counters;
    double hits = double(c.read_hits) / double(c.read_hits + c.read_misses);
    std::printf("%-28s %9llu %8.4f %8.2f %8.2f %8.2f %8.2f %8.2f %9.1f\n", run.name.c_str(),
                (unsigned long long)run.reads, hits, run.per_read(run.traffic.read_bytes[0]),
                run.per_read(run.traffic.read_bytes[1]), run.per_read(run.traffic.read_bytes[2]),
                run.read_bytes_per_read(), run.per_read(run.traffic.total_write()), run.seconds);
  }
}

void print_merges(const std::vector<RunStats>& runs) {
  std::printf("\nRead hits within %llu requests of a miss of their block. With that many\n"
              "requests in flight, as in the top-level case, such a read can find the fill\n"
              "still open and merge into it, which counts as a miss\n",
              (unsigned long long)kMergeWindow);
  std::printf("%-28s %9s %8s %12s %15s\n", "build", "reads", "hit", "near a miss", "hit if merged");
  for (const RunStats& run : runs) {
    const Counters& c = run.counters;
    const double reads = double(c.read_hits + c.read_misses);
    std::printf("%-28s %9llu %8.4f %12llu %15.4f\n", run.name.c_str(), (unsigned long long)run.reads,
                double(c.read_hits) / reads, (unsigned long long)run.hits_near_miss,
                double(c.read_hits - run.hits_near_miss) / reads);
  }
}

void print_kinds(const RunStats& compressed, const RunStats& reference) {
  std::printf("\nBy data kind (bytes per upstream read of that kind)\n");
  std::printf("%-20s %9s %10s %9s %9s %9s %9s %7s\n", "kind", "reads", "C off", "U data", "U SMT", "U stack",
              "U read", "ratio");
  for (unsigned k = 0; k < wl::kKinds; ++k) {
    const KindStats& u = compressed.kinds[k];
    const KindStats& c = reference.kinds[k];
    double reads = double(u.reads);
    double c_total = double(c.read_bytes[0] + c.read_bytes[1] + c.read_bytes[2]) / double(c.reads);
    double u_total = double(u.read_bytes[0] + u.read_bytes[1] + u.read_bytes[2]) / reads;
    std::printf("%-20s %9llu %10.2f %9.2f %9.2f %9.2f %9.2f %7.3f\n", wl::kind_name(wl::Kind(k)),
                (unsigned long long)u.reads, c_total, double(u.read_bytes[0]) / reads,
                double(u.read_bytes[1]) / reads, double(u.read_bytes[2]) / reads, u_total, u_total / c_total);
  }
}

void print_counters(const RunStats& run) {
  const Counters& c = run.counters;
  std::printf("\nCounters of %s\n", run.name.c_str());
  std::printf("  read hits %llu, read misses %llu, write hits %llu, write misses %llu\n",
              (unsigned long long)c.read_hits, (unsigned long long)c.read_misses,
              (unsigned long long)c.write_hits, (unsigned long long)c.write_misses);
  std::printf("  compressed read hits %llu, store-backs %llu, growth installs %llu\n",
              (unsigned long long)c.compressed_read_hits, (unsigned long long)c.store_backs,
              (unsigned long long)c.growth_installs);
  std::printf("  recompressions offered %llu, started %llu, committed %llu, aborted %llu, skipped %llu, "
              "dropped %llu\n",
              (unsigned long long)c.recomp_offered, (unsigned long long)c.recomp_started,
              (unsigned long long)c.recomp_committed, (unsigned long long)c.recomp_aborted,
              (unsigned long long)c.recomp_skipped, (unsigned long long)c.recomp_dropped);
  std::printf("  evictions %llu, write-backs %llu, metadata hits %llu, metadata misses %llu\n",
              (unsigned long long)c.evictions, (unsigned long long)c.write_backs,
              (unsigned long long)c.metadata_hits, (unsigned long long)c.metadata_misses);
}

// Skewed decompression-share workload: the write pass of the working set, then
// reads of the skewed stream, whose cold region reads as zero
struct SkewStats {
  Counters counters;
  uint64_t demotions = 0;
  uint64_t mismatches = 0;
  uint64_t cold_reads = 0;
};

SkewStats run_skewed(Variant variant, const wl::DataMap& map) {
  SkewStats stats;
  SliceModel model(make_config(variant, true, wl::kSkewColdBase + wl::kSkewColdBytes));
  std::vector<Block> reference(map.footprint() / kBlockBytes);

  // Write pass, then the warm-up of the stream
  wl::WritePass pass(map);
  while (!pass.done()) {
    const wl::Request request = pass.next();
    model.write(request.addr, request.data, request.strobes);
    Block& expected = reference[request.addr / kBlockBytes];
    std::copy(request.data.begin(), request.data.end(), expected.begin() + (request.addr & 64));
  }
  wl::SkewedStream stream(map, wl::kSkewStreamSeed);
  auto read = [&](const wl::Request& request) {
    Result result = model.read(request.addr);
    Sector expected{};
    if (!wl::SkewedStream::cold(request.addr)) {
      const Block& block = reference[request.addr / kBlockBytes];
      std::copy(block.begin() + (request.addr & 64), block.begin() + (request.addr & 64) + 64,
                expected.begin());
    } else {
      ++stats.cold_reads;
    }
    if (result.error || result.data != expected) ++stats.mismatches;
  };
  for (uint64_t n = 0; n < wl::kSkewWarmupRequests; ++n) read(stream.next());

  // Measure from cleared counters, with the tick demotions counted
  model.clear_counters();
  stats.cold_reads = 0;
  model.set_move_observer([&](const Move& move) { stats.demotions += move.kind == MoveKind::TickDemote; });
  for (uint64_t n = 0; n < wl::kSkewMeasuredRequests; ++n) read(stream.next());
  model.set_move_observer(nullptr);
  stats.counters = model.counters();
  return stats;
}

bool healthy(const RunStats& run) {
  bool ok = run.mismatches == 0 && run.model_errors == 0 && run.invariants;
  if (!ok) {
    std::printf("traffic: %s failed its checks: %llu read mismatches, %llu image errors\n", run.name.c_str(),
                (unsigned long long)run.mismatches, (unsigned long long)run.model_errors);
  }
  return ok;
}

}  // namespace

bool skewed_share(const wl::DataMap& share_map);

// Fills of the mixed workload at 128 sets in variant C without compression,
// over the write pass and the given number of requests, when every primary
// miss ticks the pools 1 + extra times on average
uint64_t fills_with_ticks(double extra, uint64_t requests, unsigned low_watermark = kDefaultLowWatermark,
                          uint64_t merge_window = 0) {
  const uint64_t footprint = wl::kMixedFootprint / 8;
  wl::DataMap map(footprint, wl::kMixedDataSeed);
  Config config = make_config(Variant::C, false, footprint, 128);
  config.low_watermark = low_watermark;
  SliceModel model(config);
  double owed = 0;
  std::vector<uint64_t> last_miss(footprint / kBlockBytes, ~uint64_t(0));
  uint64_t serial = 0;
  auto apply = [&](const wl::Request& request) {
    const uint64_t block = request.addr / kBlockBytes;
    const uint64_t number = serial++;
    // A read this close behind a miss of its block would merge into the
    // open MSHR in the design, which sets no reference bit
    if (!request.write && last_miss[block] != ~uint64_t(0) && number - last_miss[block] <= merge_window)
      return;
    const uint64_t misses = model.counters().read_misses + model.counters().write_misses;
    if (request.write)
      model.write(request.addr, request.data, request.strobes);
    else
      model.read(request.addr);
    if (model.counters().read_misses + model.counters().write_misses == misses) return;
    last_miss[block] = number;
    for (owed += extra; owed >= 1.0; owed -= 1.0) model.extra_tick();
  };
  wl::WritePass pass(map);
  while (!pass.done()) apply(pass.next());
  const uint64_t before = model.traffic().fills;
  wl::RequestStream stream(map, wl::kMixedStreamSeed, false);
  for (uint64_t n = 0; n < requests; ++n) apply(stream.next());
  return model.traffic().fills - before;
}

int main(int argc, char** argv) {
  bool ok = true;
  if (argc > 1 && std::string(argv[1]) == "ticks") {
    const uint64_t requests = argc > 2 ? std::stoull(argv[2]) : 16384;
    const uint64_t base = fills_with_ticks(0.0, requests);
    std::printf("traffic: mixed workload at 128 sets, variant C without compression, write pass and %llu "
                "requests\n",
                (unsigned long long)requests);
    for (double extra : {0.0, 0.4, 0.8, 1.2}) {
      const uint64_t fills = extra == 0.0 ? base : fills_with_ticks(extra, requests);
      std::printf("ticks per primary miss %.1f: %llu fills after the write pass (%.4f of one tick per miss)\n",
                  1.0 + extra, (unsigned long long)fills, double(fills) / double(base));
    }
    for (uint64_t window : {8u, 16u, 32u, 64u}) {
      const uint64_t fills = fills_with_ticks(0.0, requests, kDefaultLowWatermark, window);
      std::printf("reads within %llu requests of their block's miss skipped: %llu fills (%.4f)\n",
                  (unsigned long long)window, (unsigned long long)fills, double(fills) / double(base));
    }
    for (unsigned watermark : {256u, 384u, 512u}) {
      const uint64_t fills = fills_with_ticks(0.0, requests, watermark);
      std::printf("low watermark %u segments: %llu fills after the write pass (%.4f)\n", watermark,
                  (unsigned long long)fills, double(fills) / double(base));
    }
    return 0;
  }
  if (argc > 1 && std::string(argv[1]) == "skew") {
    wl::DataMap share_map(wl::kShareFootprint, wl::kShareDataSeed);
    ok = skewed_share(share_map);
    std::printf("traffic: %s\n", ok ? "model checks clean" : "model checks failed");
    return ok ? 0 : 1;
  }

  // A set count below 1,024 scales the footprint and the windows with the
  // array, as the top-level traffic case does, and runs only the ratio's builds
  const unsigned sets = argc > 1 ? unsigned(std::stoul(argv[1])) : 1024;
  if (sets == 0 || sets > 1024 || 1024 % sets) {
    std::printf("traffic: set count %u is not a power of two up to 1024\n", sets);
    return 1;
  }
  const uint64_t scale = 1024 / sets;
  const uint64_t footprint = wl::kMixedFootprint / scale;
  const uint64_t warmup = wl::kMixedWarmupRequests / scale;
  const uint64_t measured = wl::kMixedMeasuredRequests / scale;

  // Estimate DRAM traffic on the mixed workload
  wl::DataMap mixed(footprint, wl::kMixedDataSeed);
  std::printf("traffic: mixed workload, %llu KiB at %u sets, data seed %llu, stream seed %llu, "
              "warm-up %llu, measured %llu requests\n",
              (unsigned long long)(footprint >> 10), sets, (unsigned long long)wl::kMixedDataSeed,
              (unsigned long long)wl::kMixedStreamSeed, (unsigned long long)warmup,
              (unsigned long long)measured);
  print_histogram(mixed);
  std::vector<RunStats> runs;
  const std::array<std::pair<Variant, bool>, 4> builds{
      {{Variant::U, true}, {Variant::C, false}, {Variant::U, false}, {Variant::C, true}}};
  for (auto [variant, comp] : builds) {
    if (scale > 1 && runs.size() == 2) break;
    std::string name = std::string("variant ") + (variant == Variant::U ? "U" : "C") + ", compression " +
                       (comp ? "on" : "off");
    runs.push_back(run_workload(name, make_config(variant, comp, footprint, sets), mixed,
                                wl::kMixedStreamSeed, warmup, measured, false));
    ok = healthy(runs.back()) && ok;
  }
  print_runs(runs);
  print_merges(runs);
  print_kinds(runs[0], runs[1]);
  print_counters(runs[0]);
  print_counters(runs[1]);

  const RunStats& u = runs[0];
  const RunStats& c = runs[1];
  double ratio = u.read_bytes_per_read() / c.read_bytes_per_read();
  std::printf("\nDRAM read bytes per upstream read: variant U %.2f (data %.2f, SMT %.2f, stack %.2f), "
              "variant C without compression %.2f\n",
              u.read_bytes_per_read(), u.per_read(u.traffic.read_bytes[0]), u.per_read(u.traffic.read_bytes[1]),
              u.per_read(u.traffic.read_bytes[2]), c.read_bytes_per_read());
  std::printf("traffic ratio: %.3f (target at most 0.700, %s)\n", ratio, ratio <= 0.7 ? "met" : "not met");
  std::printf("traffic ratio of block data alone, without SMT and stack bytes: %.3f\n",
              u.per_read(u.traffic.read_bytes[0]) / c.read_bytes_per_read());
  if (scale > 1) {
    std::printf("traffic: %s\n", ok ? "model checks clean" : "model checks failed");
    return ok ? 0 : 1;
  }

  // Measure the decompression share with the 1 MiB working set
  wl::DataMap share_map(wl::kShareFootprint, wl::kShareDataSeed);
  std::printf("\ntraffic: decompression-share workload, 1 MiB, data seed %llu, stream seed %llu\n",
              (unsigned long long)wl::kShareDataSeed, (unsigned long long)wl::kShareStreamSeed);
  for (Variant variant : {Variant::C, Variant::U}) {
    std::string name = std::string("share, variant ") + (variant == Variant::U ? "U" : "C");
    RunStats share = run_workload(name, make_config(variant, true, wl::kShareFootprint), share_map,
                                  wl::kShareStreamSeed, wl::kShareWarmupRequests, wl::kShareMeasuredRequests,
                                  true);
    ok = healthy(share) && ok;
    const Counters& counters = share.counters;
    double fraction = double(counters.compressed_read_hits) / double(counters.read_hits);
    std::printf("decompression share (%s): %.4f (%llu compressed of %llu read hits, %llu misses; "
                "target at most 0.05, %s)\n",
                name.c_str(), fraction, (unsigned long long)counters.compressed_read_hits,
                (unsigned long long)counters.read_hits, (unsigned long long)counters.read_misses,
                fraction <= 0.05 ? "met" : "not met");
  }

  ok = skewed_share(share_map) && ok;
  std::printf("traffic: %s\n", ok ? "model checks clean" : "model checks failed");
  return ok ? 0 : 1;
}

// Runs only the skewed workload when named on the command line
bool skewed_share(const wl::DataMap& share_map) {
  bool ok = true;

  // Skewed reuse with cold misses on the same working set
  std::printf("\ntraffic: skewed decompression-share workload, 1 MiB and 8 MiB cold, stream seed %llu\n",
              (unsigned long long)wl::kSkewStreamSeed);
  for (Variant variant : {Variant::C, Variant::U}) {
    const char* name = variant == Variant::U ? "U" : "C";
    SkewStats skew = run_skewed(variant, share_map);
    const Counters& counters = skew.counters;
    const double fraction =
        counters.read_hits ? double(counters.compressed_read_hits) / double(counters.read_hits) : 1.0;
    std::printf("skewed share, variant %s: %.4f (%llu compressed of %llu read hits, %llu misses, %llu cold "
                "reads, %llu tick demotions, %llu recompressions committed, %llu store-backs, %llu "
                "evictions)\n",
                name, fraction, (unsigned long long)counters.compressed_read_hits,
                (unsigned long long)counters.read_hits, (unsigned long long)counters.read_misses,
                (unsigned long long)skew.cold_reads, (unsigned long long)skew.demotions,
                (unsigned long long)counters.recomp_committed, (unsigned long long)counters.store_backs,
                (unsigned long long)counters.evictions);
    if (skew.mismatches) {
      std::printf("traffic: skewed share, variant %s: %llu read mismatches\n", name,
                  (unsigned long long)skew.mismatches);
      ok = false;
    }
  }
  return ok;
}
