// Target workload generators

#ifndef ZF_WORKLOAD_H
#define ZF_WORKLOAD_H

#include <array>
#include <cstdint>
#include <vector>

namespace zf::workload {

using Block = std::array<uint8_t, 128>;
using Sector = std::array<uint8_t, 64>;

constexpr uint64_t kPageBytes = 4096;
constexpr uint64_t kRunBytes = 1024;
constexpr unsigned kRunRequests = 16;
constexpr unsigned kWriteOneIn = 4;
constexpr uint64_t kFullStrobes = ~uint64_t(0);

// Seeds and lengths of the stated workloads
constexpr uint64_t kMixedFootprint = uint64_t(16) << 20;
constexpr uint64_t kMixedDataSeed = 1;
constexpr uint64_t kMixedStreamSeed = 2;
constexpr uint64_t kMixedWarmupRequests = uint64_t(1) << 18;
constexpr uint64_t kMixedMeasuredRequests = uint64_t(1) << 20;
constexpr uint64_t kShareFootprint = uint64_t(1) << 20;
constexpr uint64_t kShareDataSeed = 3;
constexpr uint64_t kShareStreamSeed = 4;
constexpr uint64_t kShareWarmupRequests = uint64_t(1) << 17;
constexpr uint64_t kShareMeasuredRequests = uint64_t(1) << 18;
// Decompression share with skewed reuse and cold misses
constexpr uint64_t kSkewCoreBytes = uint64_t(128) << 10;
constexpr uint64_t kSkewColdBase = uint64_t(8) << 20;
constexpr uint64_t kSkewColdBytes = uint64_t(8) << 20;
constexpr uint64_t kSkewStreamSeed = 9;
constexpr unsigned kSkewColdOneIn = 8;
constexpr unsigned kSkewCoreOutOf4 = 3;
constexpr uint64_t kSkewWarmupRequests = uint64_t(1) << 15;
constexpr uint64_t kSkewMeasuredRequests = uint64_t(1) << 15;

// Directed workloads
constexpr uint64_t kLatencyDataSeed = 5;
constexpr unsigned kLatencyChainSet = 5;
constexpr unsigned kLatencyCompressedSet = 6;
constexpr unsigned kLatencyTickSet = 7;
constexpr unsigned kLatencyCompressedTag = 40;
constexpr unsigned kLatencyTickTag = 41;
constexpr uint32_t kLatencyCompressedWord = 0x12345678;
constexpr uint64_t kIdleDataSeed = 6;
constexpr unsigned kIdleBlocks = 64;
constexpr uint64_t kIdleMissBase = uint64_t(1) << 20;

inline uint64_t latency_addr(unsigned tag, unsigned set, unsigned num_sets) {
  return (uint64_t(tag) * num_sets + set) * 128;
}

// xoshiro256** seeded through splitmix64
class Random {
 public:
  explicit Random(uint64_t seed);
  uint64_t next();
  // Take next() mod bound, whose bias is below 2^-36 for every bound used here
  uint64_t below(uint64_t bound) { return next() % bound; }
  double unit() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  uint64_t state_[4];
};

uint64_t mix(uint64_t a, uint64_t b);

enum class Kind : unsigned { Zero, Integer, Pointer, Float, Random };
constexpr unsigned kKinds = 5;
const char* kind_name(Kind kind);

// Integer page forms, a third of the integer pages each
enum class IntegerForm : unsigned { SmallRange, Ascending, Wide };

// One block of a kind. The float field and the ascending indices take their
// row and element numbers from the address.
Block make_block(Kind kind, IntegerForm form, uint64_t seed, uint64_t block_addr,
                 uint64_t version);

// Data kind of every 4 KiB page and the contents of every block
class DataMap {
 public:
  DataMap(uint64_t footprint_bytes, uint64_t seed);

  uint64_t footprint() const { return footprint_; }
  Kind kind_of(uint64_t addr) const { return page_kind_[addr / kPageBytes]; }
  IntegerForm form_of(uint64_t addr) const { return page_form_[addr / kPageBytes]; }
  unsigned pages_of(Kind kind) const;

  // Contents of a block at a version, where version 0 is the initial image
  Block block(uint64_t block_addr, uint64_t version) const;

 private:
  uint64_t footprint_;
  uint64_t seed_;
  std::vector<Kind> page_kind_;
  std::vector<IntegerForm> page_form_;
};

struct Request {
  bool write = false;
  uint64_t addr = 0;
  Sector data{};
  uint64_t strobes = 0;
};

// Initial write pass: every block in ascending order, two full-sector writes each
class WritePass {
 public:
  explicit WritePass(const DataMap& map) : map_(map) {}
  bool done() const { return next_sector_ * 64 >= map_.footprint(); }
  Request next();
  uint64_t length() const { return map_.footprint() / 64; }

 private:
  const DataMap& map_;
  uint64_t next_sector_ = 0;
};

// Runs of 16 requests: a 1 KiB sequential stream or 16 scattered sectors
class RequestStream {
 public:
  RequestStream(const DataMap& map, uint64_t seed, bool reads_only);
  Request next();

 private:
  const DataMap& map_;
  Random random_;
  bool reads_only_;
  bool streaming_ = false;
  unsigned remaining_ = 0;
  uint64_t run_base_ = 0;
  unsigned run_position_ = 0;
  uint64_t version_ = 0;
};

// Reads of single sectors: one in 8 to a cold region that is never written,
// the others to the working set, three in four of those to its first 128 KiB
class SkewedStream {
 public:
  SkewedStream(const DataMap& map, uint64_t seed) : map_(map), random_(seed) {}
  Request next();
  static bool cold(uint64_t addr) { return addr >= kSkewColdBase; }

 private:
  const DataMap& map_;
  Random random_;
};

}  // namespace zf::workload

#endif
