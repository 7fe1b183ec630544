// Transaction model sizes and records

#ifndef ZF_MODEL_TYPES_H
#define ZF_MODEL_TYPES_H

#include <array>
#include <cstdint>
#include <functional>

namespace zf::model {

// Slice geometry
constexpr unsigned kAddrBits = 48;
constexpr uint64_t kAddrMask = (uint64_t(1) << kAddrBits) - 1;
constexpr unsigned kBlockBytes = 128;
constexpr unsigned kSectorBytes = 64;
constexpr unsigned kSegBytes = 32;
constexpr unsigned kWays = 16;
constexpr unsigned kMaxNodes = 8;
constexpr unsigned kSlotsPerNode = 2;
constexpr unsigned kSetEntries = kWays + kMaxNodes * kSlotsPerNode;
constexpr unsigned kSegsPerSet = 64;
constexpr unsigned kDataBanks = 16;
constexpr unsigned kLinkBanks = 4;
constexpr unsigned kPools = 4;
constexpr unsigned kRawSize = 4;
constexpr unsigned kRecompQueueDepth = 16;
constexpr unsigned kMaxPromotions = 8;
constexpr unsigned kMaxRotations = 97;
constexpr unsigned kDefaultLowWatermark = 128;

using Block = std::array<uint8_t, kBlockBytes>;
using Sector = std::array<uint8_t, kSectorBytes>;
using Segment = std::array<uint8_t, kSegBytes>;

enum class Variant { C, U };

// Variant U DRAM regions, byte addresses. covered_bytes is SMT_SIZE, so the
// SMT takes covered_bytes / 16 and the stack region covered_bytes / 4.
struct StoreConfig {
  uint64_t smt_base = 0;
  uint64_t covered_bytes = uint64_t(1) << 32;
  uint64_t stack_base = uint64_t(256) << 20;
  uint64_t heap_base = uint64_t(2) << 30;
  uint64_t heap_limit = uint64_t(10) << 30;
};

struct Config {
  unsigned num_sets = 1024;
  Variant variant = Variant::C;
  bool comp_enable = true;
  unsigned low_watermark = kDefaultLowWatermark;
  // A test may shrink the segment pool, and 0 gives num_sets x 64
  unsigned num_segments = 0;
  // Global victim searches are left to the caller, and the model searches on
  // its own only when an install is short of segments
  bool external_reclaim = false;
  StoreConfig store;
};

// Counters in the order of the register map
struct Counters {
  uint64_t read_hits = 0;
  uint64_t read_misses = 0;
  uint64_t write_hits = 0;
  uint64_t write_misses = 0;
  uint64_t compressed_read_hits = 0;
  uint64_t store_backs = 0;
  uint64_t growth_installs = 0;
  uint64_t recomp_started = 0;
  uint64_t recomp_committed = 0;
  uint64_t recomp_aborted = 0;
  uint64_t recomp_skipped = 0;
  uint64_t recomp_dropped = 0;
  uint64_t evictions = 0;
  uint64_t write_backs = 0;
  uint64_t tick_backlog = 0;
  uint64_t leaked_segments = 0;
  uint64_t dropped_orphan_tags = 0;
  uint64_t heap_exhaustion_events = 0;
  uint64_t metadata_hits = 0;
  uint64_t metadata_misses = 0;

  // Model only: blocks offered to the recompression queue, highest occupancy
  uint64_t recomp_offered = 0;
  uint64_t recomp_queue_peak = 0;
};

// DRAM traffic
enum class DramKind : unsigned { Data = 0, Smt = 1, Stack = 2 };
constexpr unsigned kDramKinds = 3;

struct Traffic {
  std::array<uint64_t, kDramKinds> read_bytes{};
  std::array<uint64_t, kDramKinds> write_bytes{};
  uint64_t fills = 0;
  uint64_t write_backs = 0;

  uint64_t total_read() const { return read_bytes[0] + read_bytes[1] + read_bytes[2]; }
  uint64_t total_write() const { return write_bytes[0] + write_bytes[1] + write_bytes[2]; }
};

// One DRAM transfer, reported to an observer. block_addr is the upstream
// block the transfer serves (the first block of the line for an SMT line).
struct DramAccess {
  bool write;
  DramKind kind;
  uint64_t block_addr;
  unsigned bytes;
};

class TrafficMeter {
 public:
  void count(bool write, DramKind kind, uint64_t block_addr, unsigned bytes) {
    if (bytes == 0) return;
    auto& side = write ? totals.write_bytes : totals.read_bytes;
    side[unsigned(kind)] += bytes;
    if (observer) observer(DramAccess{write, kind, block_addr, bytes});
  }

  void clear() { totals = Traffic{}; }

  Traffic totals;
  std::function<void(const DramAccess&)> observer;
};

}  // namespace zf::model

#endif
