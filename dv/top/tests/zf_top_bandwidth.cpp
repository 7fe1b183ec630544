// Miss bandwidth on streaming reads of distinct blocks

#include <cstdio>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr unsigned kBandwidthBlocks = 1024;
constexpr uint64_t kBandwidthBase = 0x100000;

// Reads sector 0 of distinct blocks on IDs 0 to 63 with a fixed DRAM latency
// and takes DRAM block data bytes per cycle over the middle half of the fill
// data. Metadata lines of variant U are not counted.
void miss_bandwidth(TestContext& context, unsigned dram_latency, bool target) {
  RigOptions options;
  options.backpressure = false;
  options.dram_min = options.dram_max = dram_latency;
  options.reorder = false;
  options.cycle_limit = kVariantU ? 1200000 : 200000;
  // The covered range of variant U is the SMT size, so it must reach past the blocks
  options.smt_size = uint64_t(1) << 21;
  TopRig rig(context, options);
  if (!rig.start()) return;
  // Variant U moves no data for a block that was never written
  if (kVariantU) {
    Random random(context.seed);
    std::vector<uint64_t> blocks;
    for (unsigned i = 0; i < kBandwidthBlocks; ++i) blocks.push_back(kBandwidthBase + kBlockBytes * i);
    if (!rig.store_raw_blocks(random, blocks, 400000)) return;
  }

  // Time stamps at a quarter and three quarters of the fill bytes
  const uint64_t total = uint64_t(kBandwidthBlocks) * kBlockBytes;
  uint64_t quarter_cycle = 0;
  uint64_t three_quarter_cycle = 0;
  rig.downstream->clear();
  Watcher watcher([&] {
    const uint64_t bytes = rig.downstream->data_read_bytes;
    if (!quarter_cycle && bytes >= total / 4) quarter_cycle = rig.bench().cycle();
    if (!three_quarter_cycle && bytes >= 3 * total / 4) three_quarter_cycle = rig.bench().cycle();
  });
  rig.bench().attach(watcher);

  // Stream the reads and wait for every answer
  std::printf("  %u reads of distinct blocks from 0x%llx, 64 IDs, DRAM latency %u cycles\n",
              kBandwidthBlocks, static_cast<unsigned long long>(kBandwidthBase), dram_latency);
  for (unsigned i = 0; i < kBandwidthBlocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), kBandwidthBase + kBlockBytes * i));
  rig.drain(150000);
  rig.finish();

  const uint64_t cycles = three_quarter_cycle > quarter_cycle ? three_quarter_cycle - quarter_cycle : 0;
  const double rate = cycles ? double(total / 2) / double(cycles) : 0.0;
  std::printf("  DRAM block data bytes %llu, middle half in %llu cycles, %u reads outstanding at most\n",
              static_cast<unsigned long long>(rig.downstream->data_read_bytes),
              static_cast<unsigned long long>(cycles), rig.downstream->max_reads_outstanding);
  context.require(cycles > 0, "the fill data was seen");
  context.require(rig.env->scoreboard.reads_checked() == kBandwidthBlocks, "every read checked");
  if (target) {
    print_figure("miss_bandwidth_58", rate, ">= 32 B/cycle");
    context.require(rate >= 32.0, "miss bandwidth at least 32 bytes per cycle");
  } else {
    print_figure("miss_bandwidth_200", rate, "reported");
  }
}

void miss_bandwidth_58(TestContext& context) { miss_bandwidth(context, 58, true); }
void miss_bandwidth_200(TestContext& context) { miss_bandwidth(context, 200, false); }

}  // namespace

void register_bandwidth_tests(TestRegistry& registry) {
  registry.add(variant_name("miss_bandwidth_58"), miss_bandwidth_58, 701);
  registry.add(variant_name("miss_bandwidth_200"), miss_bandwidth_200, 702);
}

}  // namespace zf::top
