// Read hit latency by codec size

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>

#include "zf_slice_model.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr unsigned kSizes = 5;
constexpr unsigned kBlocksPerCase = 3;
constexpr unsigned kBatchBlocks = 4;
constexpr uint64_t kRawLimit = 12;
constexpr uint64_t kCompressedExtra = 6;
constexpr unsigned kFirstSet = 8;
constexpr unsigned kTickSet = 1;
constexpr uint64_t kTickTag = 3;

std::array<uint8_t, kSectorBytes> sector_of(const codec::Block& block, unsigned sector) {
  std::array<uint8_t, kSectorBytes> data;
  std::memcpy(data.data(), block.data() + kSectorBytes * sector, kSectorBytes);
  return data;
}

// Raw and compressed hits of every codec size in primary ways, sectors 0 and 1. Each block is
// written and cleaned out, installed by a read miss, read again for its reference bit and the
// raw figure, ticked into pool 1 by a miss to another set and recompressed there, then read
// alone for the compressed figure. Both blocks are invalidated after the round, so the pools
// hold nothing else.
void hit_latency_by_size(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 60).limits(4000000, 20000));
  rig.master().config().max_outstanding = 1;
  model::Config model_config;
  model_config.num_sets = kNumSets;
  model::SliceModel model(model_config);
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t tick_block = block_in_set(kTickTag, kTickSet);

  auto measure = [&](uint64_t addr, model::Result* result) -> uint64_t {
    const size_t before = rig.latency->latencies.size();
    rig.run_one(UpRequest::read(0, addr));
    const model::Result predicted = model.read(addr);
    if (result) *result = predicted;
    return rig.latency->latencies.size() > before ? rig.latency->latencies.back() : ~uint64_t(0);
  };
  auto clean_out = [&](uint64_t block) {
    rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, false, block);
    model.maintain(model::MaintOp::CleanInvalidate, block);
  };

  auto write_block = [&](uint64_t block, const codec::Block& data) {
    for (unsigned half = 0; half < 2; ++half) {
      const std::array<uint8_t, kSectorBytes> bytes = sector_of(data, half);
      rig.run_one(write_full(0, block + kSectorBytes * half, bytes));
      model::Sector copy;
      std::memcpy(copy.data(), bytes.data(), kSectorBytes);
      model.write(block + kSectorBytes * half, copy, ~uint64_t(0));
    }
    clean_out(block);
  };

  std::array<uint64_t, kSizes> worst_raw{};
  std::array<uint64_t, kSizes> worst_compressed{};
  std::array<uint64_t, kSizes> worst_extra{};
  unsigned round = 0;
  for (unsigned size = 0; size < kSizes; ++size) {
    for (unsigned sector = 0; sector < 2; ++sector) {
      for (unsigned n = 0; n < kBlocksPerCase && rig.ok(); ++n, ++round) {
        const uint64_t block = block_in_set(1 + random.below(8), (kFirstSet + round) % kNumSets);
        const uint64_t addr = block + kSectorBytes * sector;

        // Write the block and clean it out, so the miss below fills it
        write_block(block, block_of_size(random, size));

        // Install by a miss, then a raw hit on the sector, which sets the reference bit
        model::Result result;
        measure(block + kSectorBytes * (1 - sector), &result);
        context.require(result.outcome == model::Outcome::Miss, "model: the first read misses");
        rig.settle();
        const uint64_t raw = measure(addr, &result);
        context.require(result.outcome == model::Outcome::RawHit && result.links == 0,
                        "model: the second read is a raw primary hit");

        // Tick the block into pool 1 and wait for its recompression
        const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
        measure(tick_block, nullptr);
        if (size < kSizes - 1) rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 1, 20000);
        model.recompress();
        rig.settle();

        // The measured read
        const uint32_t compressed_hits = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
        const uint64_t latency = measure(addr, &result);
        const bool compressed = size < kSizes - 1;
        const uint32_t counted = rig.counter(ZF_CNT_COMPRESSED_READ_HITS) - compressed_hits;
        std::printf("  size %u, sector %u, block 0x%llx: raw hit %llu, %s hit %llu\n", size, sector,
                    static_cast<unsigned long long>(block), static_cast<unsigned long long>(raw),
                    compressed ? "compressed" : "raw", static_cast<unsigned long long>(latency));
        if (compressed) {
          context.require(result.outcome == model::Outcome::CompressedHit &&
                              result.size_at_lookup == size && result.links == 0,
                          strf("model: block 0x%llx is a primary compressed hit of size %u",
                               static_cast<unsigned long long>(block), size));
        } else {
          context.require(result.outcome == model::Outcome::RawHit && result.links == 0,
                          "model: an incompressible block stays a raw primary hit");
        }
        context.require(counted == (compressed ? 1u : 0u),
                        strf("the slice counts %u compressed read hits for a block of size %u",
                             counted, size));
        context.require(raw <= kRawLimit, strf("raw hit of block 0x%llx takes %llu cycles, above %llu",
                                               static_cast<unsigned long long>(block),
                                               static_cast<unsigned long long>(raw),
                                               static_cast<unsigned long long>(kRawLimit)));
        const uint64_t limit = compressed ? raw + kCompressedExtra : kRawLimit;
        context.require(latency <= limit,
                        strf("size %u, sector %u: hit of block 0x%llx takes %llu cycles, above %llu",
                             size, sector, static_cast<unsigned long long>(block),
                             static_cast<unsigned long long>(latency),
                             static_cast<unsigned long long>(limit)));
        worst_raw[size] = std::max(worst_raw[size], raw);
        worst_compressed[size] = std::max(worst_compressed[size], latency);
        if (latency != ~uint64_t(0)) worst_extra[size] = std::max(worst_extra[size], latency - raw);

        // Empty the pools for the next round
        rig.settle();
        clean_out(block);
        clean_out(tick_block);
      }
    }
  }

  // Blocks of one size made compressed together and read back to back, each alone but without
  // waiting for the store-back of the one before
  for (unsigned size = 0; size + 1 < kSizes && rig.ok(); ++size) {
    std::array<uint64_t, kBatchBlocks> blocks{};
    std::array<uint64_t, kBatchBlocks> ticks{};
    std::array<uint64_t, kBatchBlocks> raw{};
    for (unsigned i = 0; i < kBatchBlocks; ++i, ++round) {
      blocks[i] = block_in_set(1 + random.below(8), (kFirstSet + round) % kNumSets);
      ticks[i] = block_in_set(kTickTag + i, kTickSet);
      write_block(blocks[i], block_of_size(random, size));
    }
    model::Result result;
    for (unsigned i = 0; i < kBatchBlocks; ++i) measure(blocks[i], &result);
    for (unsigned i = 0; i < kBatchBlocks; ++i) {
      rig.settle();
      raw[i] = measure(blocks[i] + kSectorBytes * (i % 2), &result);
      context.require(result.outcome == model::Outcome::RawHit && result.links == 0,
                      "model: the second read is a raw primary hit");
    }
    const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
    for (unsigned i = 0; i < kBatchBlocks; ++i) measure(ticks[i], nullptr);
    rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + kBatchBlocks, 20000);
    model.recompress();
    rig.settle();
    for (unsigned i = 0; i < kBatchBlocks; ++i) {
      const uint64_t latency = measure(blocks[i] + kSectorBytes * (i % 2), &result);
      std::printf("  size %u, sector %u, block 0x%llx, back to back: raw hit %llu, compressed hit %llu\n",
                  size, i % 2, static_cast<unsigned long long>(blocks[i]),
                  static_cast<unsigned long long>(raw[i]), static_cast<unsigned long long>(latency));
      context.require(result.outcome == model::Outcome::CompressedHit &&
                          result.size_at_lookup == size && result.links == 0,
                      strf("model: block 0x%llx is a primary compressed hit of size %u",
                           static_cast<unsigned long long>(blocks[i]), size));
      context.require(latency <= raw[i] + kCompressedExtra,
                      strf("size %u back to back: hit of block 0x%llx takes %llu cycles, above %llu",
                           size, static_cast<unsigned long long>(blocks[i]),
                           static_cast<unsigned long long>(latency),
                           static_cast<unsigned long long>(raw[i] + kCompressedExtra)));
      worst_compressed[size] = std::max(worst_compressed[size], latency);
      if (latency != ~uint64_t(0)) worst_extra[size] = std::max(worst_extra[size], latency - raw[i]);
    }

    // Empty the pools for the next size
    rig.settle();
    for (unsigned i = 0; i < kBatchBlocks; ++i) {
      clean_out(blocks[i]);
      clean_out(ticks[i]);
    }
  }

  // Worst figures by size
  for (unsigned size = 0; size < kSizes; ++size) {
    const std::string name = strf("hit_latency_size_%u", size);
    const std::string target =
        size < kSizes - 1 ? strf("<= raw + %llu", static_cast<unsigned long long>(kCompressedExtra))
                          : strf("<= %llu", static_cast<unsigned long long>(kRawLimit));
    print_figure(name.c_str(), double(worst_compressed[size]), target.c_str());
    if (size < kSizes - 1) {
      const std::string extra = strf("hit_latency_size_%u_over_raw", size);
      print_figure(extra.c_str(), double(worst_extra[size]),
                   strf("<= %llu", static_cast<unsigned long long>(kCompressedExtra)).c_str());
    }
  }
  const uint64_t raw_worst = *std::max_element(worst_raw.begin(), worst_raw.end());
  print_figure("hit_latency_raw", double(raw_worst), "<= 12");
  rig.finish();
}

}  // namespace

void register_hit_latency_tests(TestRegistry& registry) {
  registry.add(variant_name("hit_latency_by_size"), hit_latency_by_size, 631);
}

}  // namespace zf::top
