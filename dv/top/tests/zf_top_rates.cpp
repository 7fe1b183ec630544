// Ticks against primary misses, and the decompression share with cold misses

#include <cstdio>
#include <vector>

#include "zf_top_miss_monitor.h"
#include "zf_top_rig.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

// Tags 100 and up share no partial tag with tags 1 to 32
constexpr unsigned kChainSets = 32;
constexpr unsigned kResidentTags = 32;
constexpr unsigned kMissTagBase = 100;
constexpr unsigned kMissTags = 32;

UpRequest read_of(const workload::Request& request, uint8_t id) {
  return UpRequest::read(id, request.addr);
}

UpRequest request_of(const workload::Request& request, uint8_t id) {
  if (request.write) return UpRequest::write_sector(id, request.addr, request.data.data(), request.strobes);
  return read_of(request, id);
}

// Every probe source the check reads must be bound exactly once
bool single_probe(TestContext& context, ProbeSource source, const char* what) {
  const std::vector<std::string> names = MissMonitor::instances(source);
  for (const std::string& name : names) std::printf("  %s probe: %s\n", what, name.c_str());
  context.require(names.size() == 1, strf("one %s probe bound, %zu seen", what, names.size()));
  return names.size() == 1;
}

// A stream of distinct read misses into sets whose chains are full, with more
// requests in flight than MSHRs. Each primary miss must reach the
// replacement engine as exactly one tick, however often its lookup passes
// the tag pipeline for want of an MSHR.
void ticks_per_primary_miss(TestContext& context) {
  RigOptions options = RigOptions().steady().latency(150, 150).arrays(32).limits(6000000);
  TopRig rig(context, options);
  if (!rig.start()) return;
  if (!single_probe(context, ProbeSource::ReplOp, "replacement operation") ||
      !single_probe(context, ProbeSource::Open, "MSHR open") ||
      !single_probe(context, ProbeSource::OpenResp, "open answer"))
    return;

  // Variant U fills only blocks that were written
  std::vector<uint64_t> resident;
  std::vector<uint64_t> missing;
  for (unsigned t = 1; t <= kResidentTags; ++t)
    for (unsigned set = 0; set < kChainSets; ++set) resident.push_back(block_in_set(t, set));
  for (unsigned t = kMissTagBase; t < kMissTagBase + kMissTags; ++t)
    for (unsigned set = 0; set < kChainSets; ++set) missing.push_back(block_in_set(t, set));
  if (kVariantU) {
    Random random(context.seed);
    std::vector<uint64_t> stored = resident;
    stored.insert(stored.end(), missing.begin(), missing.end());
    if (!rig.store_raw_blocks(random, stored, 2000000)) return;
  }

  // Fill the chains: 16 ways and 8 full nodes in each set
  std::printf("  filling %u sets with %u blocks each\n", kChainSets, kResidentTags);
  for (size_t i = 0; i < resident.size(); ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), resident[i]));
  if (!rig.drain(2000000)) return;
  context.require(rig.settle(200000), "background work settles after the fill");

  // Distinct misses on 64 IDs, every one evicting from a full chain
  MissMonitor monitor(rig.bench());
  rig.regs().clear_counters();
  monitor.clear();
  std::printf("  %zu read misses into full chains, 64 IDs, DRAM latency 150 cycles\n", missing.size());
  for (size_t i = 0; i < missing.size(); ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), missing[i]));
  if (!rig.drain(2000000)) return;
  const bool settled = rig.settle(400000);
  monitor.print("in the miss stream");

  // Ticks against primary misses
  const uint64_t primary = monitor.primary_misses();
  const uint32_t read_misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t backlog = rig.counter(ZF_CNT_TICK_BACKLOG);
  const uint64_t refused = monitor.refused[kOpenMiss][kRetryNoMshr];
  std::printf("  primary misses %llu, READ_MISSES %u, ticks %llu, TICK_BACKLOG %u, miss opens "
              "refused for want of an MSHR %llu\n",
              static_cast<unsigned long long>(primary), read_misses,
              static_cast<unsigned long long>(monitor.ticks), backlog,
              static_cast<unsigned long long>(refused));
  print_figure(kVariantU ? "ticks_per_primary_miss_u" : "ticks_per_primary_miss_c",
               primary ? double(monitor.ticks) / double(primary) : 0.0, "1");
  context.require(settled, "background work settles after the stream");
  context.require(refused > 0, "opens were refused for want of an MSHR, so lookups passed again");
  context.require(monitor.accepted[kOpenMerge] == 0, "no request merged, so every miss is primary");
  context.require(primary == missing.size(),
                  strf("one primary miss per block, %llu for %zu blocks",
                       static_cast<unsigned long long>(primary), missing.size()));
  context.require(read_misses == primary, strf("READ_MISSES %u equals the primary misses", read_misses));
  context.require(monitor.answers_without_open == 0, "every open answer follows an open");
  context.require(monitor.ticks == primary,
                  strf("%llu ticks for %llu primary misses", static_cast<unsigned long long>(monitor.ticks),
                       static_cast<unsigned long long>(primary)));
  rig.finish();
}

// Compressed read hits over read hits on the working set of the
// decompression share, with skewed reuse and one read in eight to a cold
// region, so that misses tick the pools, blocks change pool and are
// recompressed, and hot blocks come back compressed. The workload is stated
// in the Target workloads document.
void decompression_share_skewed(TestContext& context) {
  RigOptions options;
  options.backpressure = false;
  options.cycle_limit = 60000000;
  options.smt_size = workload::kSkewColdBase + workload::kSkewColdBytes;
  TopRig rig(context, options);
  rig.master().config().max_outstanding = 1;
  if (!rig.start()) return;
  const uint64_t warmup = workload::kSkewWarmupRequests;
  const uint64_t measured = workload::kSkewMeasuredRequests;
  context.require(kArrayBytes / 2 == workload::kShareFootprint, "the working set is half the array");
  workload::DataMap map(workload::kShareFootprint, workload::kShareDataSeed);
  std::printf("  working set %llu KiB, cold region %llu KiB at 0x%llx, warm-up %llu, measured %llu "
              "reads\n",
              static_cast<unsigned long long>(workload::kShareFootprint >> 10),
              static_cast<unsigned long long>(workload::kSkewColdBytes >> 10),
              static_cast<unsigned long long>(workload::kSkewColdBase),
              static_cast<unsigned long long>(warmup), static_cast<unsigned long long>(measured));

  // Write pass and warm-up, one request at a time
  Bench& bench = rig.bench();
  uint64_t cold_reads = 0;
  auto run_requests = [&](auto next, uint64_t count, uint8_t id, const char* what) {
    const uint64_t start_cycle = bench.cycle();
    for (uint64_t i = 0; i < count && !bench.stopped(); ++i) {
      const workload::Request request = next();
      if (!request.write && workload::SkewedStream::cold(request.addr)) ++cold_reads;
      rig.master().push(request_of(request, id));
      if ((i + 1) % 4096 == 0 || i + 1 == count) {
        if (!rig.drain(4000000)) return false;
        std::printf("  %s: %llu of %llu requests, %llu cycles\n", what,
                    static_cast<unsigned long long>(i + 1), static_cast<unsigned long long>(count),
                    static_cast<unsigned long long>(bench.cycle() - start_cycle));
        std::fflush(stdout);
      }
    }
    return !bench.stopped();
  };
  workload::WritePass pass(map);
  if (!run_requests([&] { return pass.next(); }, pass.length(), 0, "write pass")) return;
  workload::SkewedStream stream(map, workload::kSkewStreamSeed);
  if (!run_requests([&] { return stream.next(); }, warmup, 1, "warm-up")) return;

  // Measured window from cleared counters, with the tick demotions counted
  rig.regs().clear_counters();
  cold_reads = 0;
  const std::array<uint64_t, 8> moves_before = pool_move_counts();
  if (!run_requests([&] { return stream.next(); }, measured, 2, "measured")) return;
  const std::array<uint64_t, 8> moves_after = pool_move_counts();
  const uint64_t demotions = moves_after[kPoolMoveTickDemote] - moves_before[kPoolMoveTickDemote];
  const double hits = rig.counter(ZF_CNT_READ_HITS);
  const double compressed = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  std::printf("  read hits %.0f, compressed read hits %.0f, read misses %u, cold reads %llu\n", hits,
              compressed, misses, static_cast<unsigned long long>(cold_reads));
  std::printf("  recompressions started %u, committed %u, aborted %u, skipped %u, dropped %u; "
              "store-backs %u, evictions %u, tick demotions %llu\n",
              rig.counter(ZF_CNT_RECOMP_STARTED), committed, rig.counter(ZF_CNT_RECOMP_ABORTED),
              rig.counter(ZF_CNT_RECOMP_SKIPPED), rig.counter(ZF_CNT_RECOMP_DROPPED),
              rig.counter(ZF_CNT_STORE_BACKS), rig.counter(ZF_CNT_EVICTIONS),
              static_cast<unsigned long long>(demotions));
  const double share = hits > 0 ? compressed / hits : 1.0;
  print_figure(kVariantU ? "decompression_share_skewed_u" : "decompression_share_skewed_c", share,
               "<= 0.05");
  context.require(hits + misses == double(measured), "every measured read counted once");
  context.require(misses > 0 && demotions > 0 && committed > 0,
                  "the window has misses, tick demotions and committed recompressions");
  context.require(hits > 0, "read hits counted");
  context.require(share <= 0.05, strf("decompression share %.4f above 0.05", share));
  rig.checkpoint(0, workload::kShareFootprint);
  rig.finish();
}

}  // namespace

void register_rate_tests(TestRegistry& registry) {
  registry.add(variant_name("ticks_per_primary_miss"), ticks_per_primary_miss, 709);
  if (kNumSets == 1024)
    registry.add_long(variant_name("decompression_share_skewed_full"), decompression_share_skewed, 606);
}

}  // namespace zf::top
