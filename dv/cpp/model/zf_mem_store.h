// DRAM and memory-side store models

#ifndef ZF_MEM_STORE_H
#define ZF_MEM_STORE_H

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <unordered_map>
#include <vector>

#include "zf_model_types.h"

namespace zf::model {

// Sparse DRAM contents in 32-byte lines, absent lines reading as zero
class DramImage {
 public:
  Segment read(uint64_t addr) const;
  void write(uint64_t addr, const Segment& data);
  void clear() { lines_.clear(); }
  size_t lines_held() const { return lines_.size(); }

 private:
  std::unordered_map<uint64_t, Segment> lines_;
};

// Variant C memory: raw 128-byte blocks
class FlatDram {
 public:
  explicit FlatDram(TrafficMeter& meter) : meter_(meter) {}

  Block read(uint64_t block_addr);
  void write(uint64_t block_addr, const Block& data);
  void preload(uint64_t block_addr, const Block& data) { blocks_[block_addr] = data; }
  Block peek(uint64_t block_addr) const;

 private:
  TrafficMeter& meter_;
  std::unordered_map<uint64_t, Block> blocks_;
};

// SMT entry: [2:0] size, [5:3] run capacity, [47:8] run base in segments
struct SmtEntry {
  unsigned size = 0;
  unsigned capacity = 0;
  uint64_t base = 0;
};

constexpr unsigned kSmtEntriesPerLine = 4;
constexpr unsigned kSmtEntryBytes = 8;
constexpr uint64_t kSmtBaseMask = (uint64_t(1) << 40) - 1;
constexpr uint64_t kSmtReservedMask = 0xffff0000000000c0ull;

uint64_t pack_smt(const SmtEntry& entry);
SmtEntry unpack_smt(uint64_t bits);
// An entry a fill must refuse: reserved bits set, size or capacity above 4,
// or size above a nonzero capacity
bool smt_invalid(uint64_t bits);

// Metadata cache: whole SMT lines, write-back, 3-bit tree pseudo-LRU per set
class MetadataCache {
 public:
  static constexpr unsigned kSets = 32;
  static constexpr unsigned kWays = 4;

  struct Line {
    bool valid = false;
    bool dirty = false;
    uint64_t line_number = 0;
    Segment bytes{};
  };

  void clear();
  Line* find(uint64_t line_number);
  const Line* find(uint64_t line_number) const;

  // Way to refill for line_number: the lowest invalid way, else the way the
  // tree bits point to
  Line& victim(uint64_t line_number);
  void touch(const Line& line);
  unsigned way_of(const Line& line) const;
  unsigned tree_bits(unsigned set) const { return tree_[set]; }
  std::vector<Line*> lines();
  std::vector<const Line*> lines() const;

 private:
  std::array<std::array<Line, kWays>, kSets> sets_{};
  // Bit 0 picks the pair (0 ways 0 and 1), bit 1 a way of 0 and 1, bit 2 of 2 and 3
  std::array<uint8_t, kSets> tree_{};
};

// Heap runs: LIFO stacks of free runs for capacities 1 to 3 with cached
// tops, bump pointer, split. Capacity-4 runs are never freed.
class RunAllocator {
 public:
  static constexpr unsigned kStacks = 3;
  static constexpr unsigned kChipEntries = 8;
  static constexpr unsigned kBeatEntries = 4;
  static constexpr unsigned kRefillBelow = 2;
  static constexpr unsigned kStackEntryBytes = 8;
  static constexpr uint64_t kStackBaseMask = (uint64_t(1) << 40) - 1;
  static constexpr uint64_t kBoundarySegments = 4096 / kSegBytes;

  // covered_bytes is SMT_SIZE: the stack region is covered_bytes / 4 bytes
  RunAllocator(DramImage& dram, TrafficMeter& meter, uint64_t stack_base, uint64_t covered_bytes);

  void reset(uint64_t limit_segments);
  void set_limit(uint64_t limit_segments) { limit_ = limit_segments; }
  uint64_t limit() const { return limit_; }
  uint64_t bump() const { return bump_; }

  // Segment offset of a run of this capacity, or none when the heap is exhausted
  std::optional<uint64_t> take(unsigned capacity, uint64_t block_addr);
  void release(uint64_t base, unsigned capacity, uint64_t block_addr);

  size_t stack_depth(unsigned capacity) const;
  size_t chip_depth(unsigned capacity) const { return stack(capacity).chip.size(); }
  uint64_t dram_beats(unsigned capacity) const { return stack(capacity).dram_beats; }
  // Oldest first, the DRAM part before the cached top
  std::vector<uint64_t> stack_contents(unsigned capacity) const;
  // DRAM address of a spilled beat: stack 1 grows up from the region base,
  // stack 2 down from its middle, stack 3 up from its middle
  uint64_t beat_addr(unsigned capacity, uint64_t beat) const;

 private:
  struct Stack {
    std::vector<uint64_t> chip;
    uint64_t dram_beats = 0;
  };

  Stack& stack(unsigned capacity);
  const Stack& stack(unsigned capacity) const;
  void push(unsigned capacity, uint64_t base, uint64_t block_addr);
  std::optional<uint64_t> pop(unsigned capacity, uint64_t block_addr);

  DramImage& dram_;
  TrafficMeter& meter_;
  uint64_t stack_base_;
  uint64_t half_bytes_;
  uint64_t limit_ = 0;
  uint64_t bump_ = 0;
  std::array<Stack, kStacks> stacks_;
};

// Variant U memory-side store
class MemStore {
 public:
  struct Fill {
    unsigned size = 0;
    Block segments{};
    bool forwarded = false;
    bool invalid = false;
  };

  MemStore(const StoreConfig& config, TrafficMeter& meter, Counters& counters);

  // Clear the SMT, the heap and the stacks, as the enable bit does
  void enable();

  Fill read(uint64_t block_addr);
  // Returns false when the write-back waits: the heap is exhausted for it, or
  // it needs a run or its block has a write-back waiting while others wait
  bool write(uint64_t block_addr, unsigned size, const uint8_t* segments);
  void set_heap_limit(uint64_t heap_limit_bytes);
  bool waiting() const { return !waiting_.empty(); }
  size_t waiting_count() const { return waiting_.size(); }
  bool covers(uint64_t block_addr) const { return block_addr < config_.covered_bytes; }

  // Write back every dirty metadata-cache line and keep it, clean
  void write_back_metadata();

  // Inspection without traffic
  SmtEntry entry(uint64_t block_addr) const;
  Block decode(uint64_t block_addr, bool* error = nullptr) const;
  uint64_t smt_line_addr(uint64_t block_addr) const;
  RunAllocator& runs() { return runs_; }
  const DramImage& dram() const { return dram_; }
  // Back-door access for tests that damage DRAM contents
  DramImage& dram_back_door() { return dram_; }
  const MetadataCache& metadata() const { return cache_; }

 private:
  struct Waiting {
    uint64_t block_addr;
    unsigned size;
    Block segments;
  };

  enum class Placement { Done, NeedsRun, Exhausted };

  MetadataCache::Line& lookup(uint64_t block_addr);
  Placement place(uint64_t block_addr, unsigned size, const uint8_t* segments, bool may_allocate);
  uint64_t heap_addr(uint64_t segment) const { return config_.heap_base + segment * kSegBytes; }

  StoreConfig config_;
  TrafficMeter& meter_;
  Counters& counters_;
  DramImage dram_;
  MetadataCache cache_;
  RunAllocator runs_;
  std::deque<Waiting> waiting_;
};

}  // namespace zf::model

#endif
