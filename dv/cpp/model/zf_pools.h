// Replacement pools

#ifndef ZF_POOLS_H
#define ZF_POOLS_H

#include <cstdint>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "zf_model_types.h"

namespace zf::model {

// Pool movements in the numbering of the top-level pool probe. Pool 4
// stands for no list (the source of an insert, the destination of a removal).
enum class MoveKind : unsigned {
  Insert = 0,
  TickPromote = 1,
  TickDemote = 2,
  Rotate = 3,
  Victim = 4,
  Remove = 5,
  Return = 6,
  SearchPromote = 7,
};

constexpr unsigned kNoPool = 4;

struct Move {
  MoveKind kind;
  uint32_t tag_id;
  unsigned from;
  unsigned to;

  bool operator==(const Move& other) const {
    return kind == other.kind && tag_id == other.tag_id && from == other.from && to == other.to;
  }
};

std::string describe(const Move& move);

struct VictimSearch {
  unsigned promotions = 0;
  unsigned rotations = 0;
  unsigned pools_left = 0;
  unsigned sweeps = 0;
};

// Four FIFO pools as doubly linked lists over tag IDs
class Pools {
 public:
  static constexpr uint32_t kNone = 0xffffffffu;

  explicit Pools(uint32_t num_ids);

  void reset();
  void insert_tail(uint32_t id, unsigned pool);
  void remove(uint32_t id);
  // A refused victim goes back to the tail of the pool it was picked from
  void return_tail(uint32_t id, unsigned pool);

  bool member(uint32_t id) const { return pool_[id] >= 0; }
  int pool_of(uint32_t id) const { return pool_[id]; }
  bool referenced(uint32_t id) const { return ref_[id] != 0; }
  void set_referenced(uint32_t id, bool on) { ref_[id] = on ? 1 : 0; }
  uint32_t head(unsigned pool) const { return head_[pool]; }
  uint32_t size(unsigned pool) const { return count_[pool]; }
  std::vector<uint32_t> contents(unsigned pool) const;

  // Apply one miss tick. Every ID that changed pool is appended to moved.
  void tick(std::vector<uint32_t>& moved);

  // Pick a global victim and unlink it. excluded() names busy or pending IDs.
  std::optional<uint32_t> pick_victim(const std::function<bool(uint32_t)>& excluded,
                                      std::vector<uint32_t>& moved, VictimSearch* stats = nullptr);

  bool check(std::string* why) const;

  // Receives every movement as it is applied
  std::function<void(const Move&)> observer;

 private:
  void unlink(uint32_t id);
  void link_tail(uint32_t id, unsigned pool);
  void move_tail(uint32_t id, unsigned pool);
  void report(MoveKind kind, uint32_t id, unsigned from, unsigned to);

  uint32_t num_ids_;
  std::vector<uint32_t> next_;
  std::vector<uint32_t> prev_;
  std::vector<int8_t> pool_;
  std::vector<uint8_t> ref_;
  uint32_t head_[kPools];
  uint32_t tail_[kPools];
  uint32_t count_[kPools];
};

}  // namespace zf::model

#endif
