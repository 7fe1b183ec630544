// Rate streams of the review cases

#ifndef ZF_TOP_STREAMS_H
#define ZF_TOP_STREAMS_H

#include <cstdint>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

// 100 ns at 575 MHz
constexpr unsigned kDram100ns = 58;

struct StreamRate {
  uint64_t cycles = 0;
  double read_per_cycle = 0;
  // Block data of fills, without the SMT lines and stack beats of variant U
  double fill_per_cycle = 0;
  double write_per_cycle = 0;
};

// Pushes a request stream and measures downstream bytes per cycle until it drains
StreamRate measure_stream(TopRig& rig, const std::vector<UpRequest>& requests);

// Steady ports, DRAM at 100 ns, 32 arrays covered
RigOptions bandwidth_options();

// Misses into sets whose chains are full. The fill stream puts 32 blocks in
// each of the first 32 sets (16 ways and 8 full nodes), and the miss stream
// then reads tags that share no partial tag with them.
std::vector<UpRequest> chained_fill_stream();
std::vector<UpRequest> chained_miss_stream();
// Writes the blocks of both streams first in variant U, so that every fill moves data
bool store_chained_blocks(TopRig& rig);

// Read misses to sector 0 of consecutive blocks, each ticking the pools
constexpr uint64_t kTickBacklogBlocks = 4 * kArrayBytes / kBlockBytes;
std::vector<UpRequest> tick_miss_stream(uint64_t blocks);
// Writes blocks 0 to blocks - 1 first in variant U
bool store_tick_blocks(TopRig& rig, uint64_t blocks);

}  // namespace zf::top

#endif
