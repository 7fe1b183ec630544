// Rate streams of the review cases

#include "zf_top_streams.h"

#include <cstdio>

namespace zf::top {

namespace {

constexpr unsigned kChainedSets = 32;

}  // namespace

StreamRate measure_stream(TopRig& rig, const std::vector<UpRequest>& requests) {
  StreamRate rate;
  rig.downstream->clear();
  const uint64_t start = rig.bench().cycle();
  for (const UpRequest& request : requests) rig.master().push(request);
  if (!rig.drain(4000000)) return rate;
  rate.cycles = rig.bench().cycle() - start;
  const DownstreamMeter& down = *rig.downstream;
  rate.read_per_cycle = double(down.read_bytes) / double(rate.cycles);
  rate.fill_per_cycle = double(down.data_read_bytes) / double(rate.cycles);
  rate.write_per_cycle = double(down.write_bytes) / double(rate.cycles);
  std::printf("  %zu requests in %llu cycles: DRAM reads %.2f, writes %.2f bytes per cycle\n",
              requests.size(), static_cast<unsigned long long>(rate.cycles), rate.read_per_cycle,
              rate.write_per_cycle);
  if (kVariantU)
    std::printf("  reads by region: block data %.2f, SMT lines %.2f, stacks %.2f bytes per cycle\n",
                rate.fill_per_cycle, double(down.smt_read_bytes) / double(rate.cycles),
                double(down.stack_read_bytes) / double(rate.cycles));
  return rate;
}

RigOptions bandwidth_options() {
  return RigOptions().steady().latency(kDram100ns, kDram100ns).arrays(32).limits(6000000);
}

std::vector<UpRequest> chained_fill_stream() {
  std::vector<UpRequest> fill;
  for (unsigned t = 1; t <= 32; ++t)
    for (unsigned set = 0; set < kChainedSets; ++set)
      fill.push_back(UpRequest::read(uint8_t(set), block_in_set(t, set)));
  return fill;
}

std::vector<UpRequest> chained_miss_stream() {
  std::vector<UpRequest> misses;
  for (unsigned t = 100; t < 164; ++t)
    for (unsigned set = 0; set < kChainedSets; ++set)
      misses.push_back(UpRequest::read(uint8_t(set + 32 * (t % 2)), block_in_set(t, set)));
  return misses;
}

bool store_chained_blocks(TopRig& rig) {
  if (!kVariantU) return true;
  Random random(rig.context.seed);
  std::vector<uint64_t> blocks;
  for (unsigned t = 1; t <= 32; ++t)
    for (unsigned set = 0; set < kChainedSets; ++set) blocks.push_back(block_in_set(t, set));
  for (unsigned t = 100; t < 164; ++t)
    for (unsigned set = 0; set < kChainedSets; ++set) blocks.push_back(block_in_set(t, set));
  return rig.store_raw_blocks(random, blocks, 2000000);
}

std::vector<UpRequest> tick_miss_stream(uint64_t blocks) {
  std::vector<UpRequest> misses;
  for (uint64_t i = 0; i < blocks; ++i)
    misses.push_back(UpRequest::read(uint8_t(i % kIdCount), kBlockBytes * i));
  return misses;
}

bool store_tick_blocks(TopRig& rig, uint64_t blocks) {
  if (!kVariantU) return true;
  Random random(rig.context.seed);
  std::vector<uint64_t> stored;
  for (uint64_t i = 0; i < blocks; ++i) stored.push_back(kBlockBytes * i);
  return rig.store_raw_blocks(random, stored, 2000000);
}

}  // namespace zf::top
