// Downstream response order and the drain after reset

#include <cstdio>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr unsigned kCoveredBlocks = (1u << 20) / kBlockBytes;

// Blocks of one round, spread over the covered megabyte
std::vector<uint64_t> spread_blocks(unsigned round, unsigned count) {
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < count; ++i)
    blocks.push_back(kBlockBytes * (uint64_t(round * count + i) * 37 % kCoveredBlocks));
  return blocks;
}

// Writes both sectors of every block with an image of 1 to 4 segments in
// turn, then cleans and invalidates the whole slice, so that every block is
// stored and the next read of it fills from DRAM
bool store_mixed_blocks(TopRig& rig, Random& random, const std::vector<uint64_t>& blocks) {
  for (size_t i = 0; i < blocks.size(); ++i) {
    const codec::Block block = block_of_size(random, unsigned(1 + i % 4));
    const uint8_t id = uint8_t(i % 32);
    rig.master().push(UpRequest::write_sector(id, blocks[i], &block[0], ~uint64_t(0)));
    rig.master().push(
        UpRequest::write_sector(id, blocks[i] + kSectorBytes, &block[kSectorBytes], ~uint64_t(0)));
  }
  if (!rig.drain(800000)) return false;
  if (!rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 2000000)) return false;
  std::printf("  %zu blocks of 1 to 4 segments stored at cycle %llu\n", blocks.size(),
              static_cast<unsigned long long>(rig.bench().cycle()));
  return rig.settle(100000);
}

// Fills whose R beats the memory interleaves across IDs, beat by beat, must
// each be assembled from the beats of their own ID. One sector of each of 48
// stored blocks is read at once, at a DRAM latency of 60 and then of 1.
void down_interleave(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 60).limits(8000000, 40000));
  if (!rig.start()) return;
  Random random(context.seed);
  DramConfig& dram = rig.dram().config();
  constexpr unsigned kBlocks = 48;

  unsigned round = 0;
  for (unsigned latency : {60u, 1u}) {
    const std::vector<uint64_t> blocks = spread_blocks(round++, kBlocks);
    if (!store_mixed_blocks(rig, random, blocks)) return;

    // Read one sector of each, every read on its own ID
    dram.latency_min = dram.latency_max = latency;
    dram.interleave = true;
    const uint64_t interleaved_before = rig.dram().interleaved_beats();
    for (unsigned i = 0; i < kBlocks; ++i)
      rig.master().push(UpRequest::read(uint8_t(i), blocks[i] + kSectorBytes * random.below(2)));
    if (!rig.drain(200000)) return;
    dram.interleave = false;

    const uint64_t interleaved = rig.dram().interleaved_beats() - interleaved_before;
    std::printf("  latency %u: %llu R beats followed a beat of another unfinished burst\n", latency,
                static_cast<unsigned long long>(interleaved));
    context.require(interleaved >= 8, "the memory interleaves the fills' R beats across IDs");
  }
  rig.finish();
}

// A reset while block reads are outstanding in a memory that is not reset.
// The memory answers the old reads after the reset, inside the drain window,
// and the slice must take and drop every old beat and then serve normally.
void down_reset_drain(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 60).limits(8000000, 40000));
  rig.dram().config().survive_reset = true;
  if (!rig.start()) return;
  Bench& bench = rig.bench();
  Random random(context.seed);
  DramModel& dram = rig.dram();
  constexpr unsigned kBlocks = 32;

  const std::vector<uint64_t> blocks = spread_blocks(0, kBlocks);
  if (!store_mixed_blocks(rig, random, blocks)) return;

  // Reads until 4 to 19 block reads are outstanding and no write is
  for (unsigned i = 0; i < kBlocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), blocks[i] + kSectorBytes * random.below(2)));
  const unsigned wanted = 4 + unsigned(random.below(16));
  if (!bench.run_until(
          [&] { return dram.block_reads_outstanding() >= wanted && dram.writes_outstanding() == 0; },
          20000, "block reads outstanding with no write"))
    return;
  const unsigned old_reads = dram.block_reads_outstanding();
  std::printf("  reset at cycle %llu with %u block reads outstanding\n",
              static_cast<unsigned long long>(bench.cycle()), old_reads);

  // Reset for 4 cycles, then the enable sequence without a second reset
  bench.assert_reset();
  bench.run(4);
  rig.env->reset_expected();
  bench.release_reset();
  if (!rig.enable()) return;
  if (!bench.run_until([&] { return bench.cycles_out_of_reset() >= 256; }, 1000,
                       "256 cycles after the reset"))
    return;

  std::printf("  %llu old R beats taken after the reset, %u old transactions left\n",
              static_cast<unsigned long long>(dram.stale_beats()), dram.stale_outstanding());
  context.require(dram.stale_beats() > 0, "the memory answers old reads after the reset");
  context.require(dram.stale_outstanding() == 0, "every old response is taken");

  // Normal service afterwards: new data written, cleaned and read back
  const std::vector<uint64_t> fresh = spread_blocks(1, kBlocks);
  if (!store_mixed_blocks(rig, random, fresh)) return;
  for (unsigned i = 0; i < kBlocks; ++i) {
    rig.master().push(UpRequest::read(uint8_t(i), fresh[i]));
    rig.master().push(UpRequest::read(uint8_t(i), fresh[i] + kSectorBytes));
  }
  rig.checkpoint(0, uint64_t(1) << 20);
  rig.finish();
}

}  // namespace

void register_down_order_tests(TestRegistry& registry) {
  registry.add(variant_name("down_interleave"), down_interleave, 901);
  registry.add(variant_name("down_reset_drain"), down_reset_drain, 902);
}

}  // namespace zf::top
