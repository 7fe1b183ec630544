// Upstream traffic generator

#ifndef ZF_TRAFFIC_H
#define ZF_TRAFFIC_H

#include <cstdint>

#include "zf_random.h"
#include "zf_up_master.h"

namespace zf::harness {

struct TrafficConfig {
  uint64_t base = 0;
  uint64_t bytes = 64 * 1024;
  double write_share = 0.5;
  double wrap_share = 0.25;
  double unsupported_share = 0.02;
  double partial_strobe_share = 0.3;
  double no_strobe_share = 0.01;
  double lock_share = 0.02;
  unsigned ids = kIdCount;
  // Draw from this many blocks only, to make requests meet; 0 for the whole region
  unsigned hot_blocks = 0;
};

class TrafficGenerator {
 public:
  static constexpr unsigned kUnsupportedForms = 8;

  TrafficGenerator(uint64_t seed, const TrafficConfig& config);

  UpRequest next();
  // One unsupported form by number, inside the block at block_addr
  static UpRequest unsupported(unsigned form, bool write, uint8_t id, uint64_t block_addr);

 private:
  uint64_t pick_block();

  Random random_;
  TrafficConfig config_;
};

}  // namespace zf::harness

#endif
