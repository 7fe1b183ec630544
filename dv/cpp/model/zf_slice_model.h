// Slice transaction model

#ifndef ZF_SLICE_MODEL_H
#define ZF_SLICE_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "zf_mem_store.h"
#include "zf_model_types.h"
#include "zf_pools.h"
#include "zf_segment_alloc.h"

namespace zf::model {

enum class Outcome { RawHit, CompressedHit, Miss };
enum class MaintOp { Clean = 1, Invalidate = 2, CleanInvalidate = 3 };

struct Result {
  Outcome outcome = Outcome::Miss;
  bool error = false;
  Sector data{};
  uint32_t tag_id = 0;
  // Chain position of the hit or installed node, 1 at the chain head, 0 for a primary way
  unsigned links = 0;
  // Nodes the lookup's chain walk read: up to the hit node, or on a miss up
  // to the last node with a partial match
  unsigned walk = 0;
  unsigned size_at_lookup = 0;
  bool store_back = false;
  bool growth = false;
  bool evicted = false;
  uint64_t evicted_addr = 0;
};

struct TagView {
  bool valid = false;
  bool dirty = false;
  bool incompressible = false;
  unsigned size = 0;
  uint64_t block_addr = 0;
  std::array<uint32_t, kRawSize> pointers{};
  int pool = -1;
  bool referenced = false;
};

struct RecompEntry {
  uint32_t tag_id;
  uint64_t block_addr;
};

class SliceModel {
 public:
  explicit SliceModel(const Config& config);

  // Upstream requests on the 64-byte sector at addr. In variant U an address
  // at or above SMT_SIZE is unsupported: it gets an error and changes nothing.
  Result read(uint64_t addr);
  Result write(uint64_t addr, const Sector& data, uint64_t strobes);

  // Maintenance by address and for the whole slice
  void maintain(MaintOp op, uint64_t addr);
  void maintain_all(MaintOp op);

  // Requests in steps, for a caller that follows the design's order: the
  // lookup with its tick or reference, then the install of a miss, with
  // global victim searches placed between them by the caller
  Result begin_read(uint64_t addr);
  Result begin_write(uint64_t addr, const Sector& data, uint64_t strobes);
  Result finish_install();
  size_t pending_installs() const { return installs_.size(); }
  // One global victim search with the eviction of its victim
  bool search();
  // A search whose victim stays pending until it is evicted or refused.
  // busy() names blocks the caller knows to be busy.
  std::optional<uint32_t> pick_victim(const std::function<bool(uint32_t)>& busy);
  void evict_victim(uint32_t tag_id);
  void refuse_victim(uint32_t tag_id, unsigned pool);
  // Recompression of every queued offer
  void recompress();
  // One more tick of the pools with no miss, as a design would apply that
  // ticks again for a lookup that passes the pipeline again
  void extra_tick();
  void set_move_observer(std::function<void(const Move&)> observer) {
    pools_.observer = std::move(observer);
  }

  void set_comp_enable(bool on) { comp_enable_ = on; }
  bool comp_enable() const { return comp_enable_; }

  // Tag IDs and addresses
  unsigned set_bits() const { return set_bits_; }
  uint32_t num_tag_ids() const { return num_ids_; }
  uint32_t primary_id(unsigned set, unsigned way) const { return set * kWays + way; }
  uint32_t chained_id(uint32_t node, unsigned slot) const;
  unsigned set_of(uint64_t addr) const;
  uint64_t tag_of(uint64_t addr) const;
  uint64_t block_addr(uint32_t tag_id) const;
  // XOR of the tag's 8-bit groups
  static unsigned partial_tag(uint64_t tag);

  // Inspection
  std::optional<uint32_t> find(uint64_t addr) const;
  TagView entry(uint32_t tag_id) const;
  std::vector<uint32_t> pool_contents(unsigned pool) const { return pools_.contents(pool); }
  std::vector<uint32_t> chain(unsigned set) const { return sets_[set].chain; }
  unsigned victim_pointer(unsigned set) const { return sets_[set].victim_pointer; }
  uint32_t free_segments() const { return segments_.free_count(); }
  std::vector<RecompEntry> recomp_queue() const { return {queue_.begin(), queue_.end()}; }
  Block peek_block(uint64_t addr) const;
  const Pools& pools() const { return pools_; }

  const Config& config() const { return config_; }
  const Counters& counters() const { return counters_; }
  const Traffic& traffic() const { return meter_.totals; }
  TrafficMeter& meter() { return meter_; }
  void clear_counters();

  FlatDram& flat_dram() { return flat_; }
  MemStore& mem_store() { return *store_; }

  // Structural invariants, and the count of failed image self-checks
  bool check(std::string* why) const;
  uint64_t model_errors() const { return model_errors_; }

 private:
  struct Entry {
    bool valid = false;
    bool dirty = false;
    bool incompressible = false;
    bool busy = false;
    unsigned size = 0;
    uint64_t tag = 0;
    std::array<uint32_t, kRawSize> pointers{};
  };

  struct SetState {
    unsigned victim_pointer = 0;
    std::vector<uint32_t> chain;
  };

  struct Lookup {
    std::optional<uint32_t> id;
    unsigned walk = 0;
  };

  struct PendingInstall {
    uint64_t addr;
    bool is_write;
    Block filled;
    Result result;
  };

  void reset_storage();
  bool is_chained(uint32_t tag_id) const { return tag_id >= chained_base_; }
  uint32_t node_of(uint32_t tag_id) const { return (tag_id - chained_base_) / kSlotsPerNode; }
  unsigned owner_set(uint32_t tag_id) const;
  std::optional<uint32_t> slot_at(unsigned set, unsigned index) const;
  unsigned chain_position(uint32_t tag_id) const;
  bool supported(uint64_t addr) const;
  Lookup lookup(uint64_t addr) const;

  // Request steps
  Result begin_miss(uint64_t addr, bool is_write, const Sector* data, uint64_t strobes);
  Result hit_read(uint64_t addr, uint32_t tag_id, const Lookup& found);
  Result hit_write(uint64_t addr, uint32_t tag_id, const Lookup& found, const Sector& data,
                   uint64_t strobes);
  bool fill(uint64_t block, Block& data);
  uint32_t choose_slot(unsigned set, Result& result);
  void install_raw(uint32_t tag_id, const Block& data);
  void store_back(uint32_t tag_id);
  void check_image(uint32_t tag_id);

  // Removal and write-back
  void write_back(uint32_t tag_id);
  void release_storage(uint32_t tag_id);
  void remove_tag(uint32_t tag_id, bool free_node);
  void evict(uint32_t tag_id);

  // Background work
  void take_segments(unsigned count, std::array<uint32_t, kRawSize>& pointers);
  bool reclaim_one();
  void offer(const std::vector<uint32_t>& moved);
  void drain_queue();
  void background();

  Config config_;
  unsigned set_bits_;
  uint32_t num_nodes_;
  uint32_t chained_base_;
  uint32_t num_ids_;
  bool comp_enable_;

  std::vector<Entry> entries_;
  std::vector<Block> data_;
  std::vector<Block> images_;
  std::vector<SetState> sets_;
  std::vector<int32_t> node_set_;
  std::array<std::vector<uint32_t>, kLinkBanks> node_stacks_;

  Pools pools_;
  SegmentAllocator segments_;
  std::deque<RecompEntry> queue_;
  std::deque<PendingInstall> installs_;

  Counters counters_;
  TrafficMeter meter_;
  FlatDram flat_;
  std::unique_ptr<MemStore> store_;
  uint64_t model_errors_ = 0;
};

}  // namespace zf::model

#endif
