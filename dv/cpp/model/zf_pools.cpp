// Replacement pools

#include "zf_pools.h"

#include <algorithm>

namespace zf::model {

Pools::Pools(uint32_t num_ids) : num_ids_(num_ids) { reset(); }

void Pools::reset() {
  next_.assign(num_ids_, kNone);
  prev_.assign(num_ids_, kNone);
  pool_.assign(num_ids_, -1);
  ref_.assign(num_ids_, 0);
  for (unsigned p = 0; p < kPools; ++p) {
    head_[p] = kNone;
    tail_[p] = kNone;
    count_[p] = 0;
  }
}

std::string describe(const Move& move) {
  static const char* const names[] = {"insert",  "tick promotion", "tick demotion",
                                      "rotation", "victim",         "removal",
                                      "return",   "search promotion"};
  std::string text = names[unsigned(move.kind) & 7];
  text += " of tag " + std::to_string(move.tag_id);
  text += " pool " + (move.from == kNoPool ? std::string("-") : std::to_string(move.from));
  text += " to " + (move.to == kNoPool ? std::string("-") : std::to_string(move.to));
  return text;
}

void Pools::report(MoveKind kind, uint32_t id, unsigned from, unsigned to) {
  if (observer) observer(Move{kind, id, from, to});
}

void Pools::insert_tail(uint32_t id, unsigned pool) {
  link_tail(id, pool);
  report(MoveKind::Insert, id, kNoPool, pool);
}

void Pools::return_tail(uint32_t id, unsigned pool) {
  link_tail(id, pool);
  report(MoveKind::Return, id, pool, pool);
}

void Pools::remove(uint32_t id) {
  int pool = pool_[id];
  if (pool < 0) return;
  unlink(id);
  ref_[id] = 0;
  report(MoveKind::Remove, id, unsigned(pool), kNoPool);
}

void Pools::link_tail(uint32_t id, unsigned pool) {
  pool_[id] = int8_t(pool);
  prev_[id] = tail_[pool];
  next_[id] = kNone;
  if (tail_[pool] == kNone) {
    head_[pool] = id;
  } else {
    next_[tail_[pool]] = id;
  }
  tail_[pool] = id;
  ++count_[pool];
}

void Pools::unlink(uint32_t id) {
  int pool = pool_[id];
  if (prev_[id] == kNone) {
    head_[pool] = next_[id];
  } else {
    next_[prev_[id]] = next_[id];
  }
  if (next_[id] == kNone) {
    tail_[pool] = prev_[id];
  } else {
    prev_[next_[id]] = prev_[id];
  }
  next_[id] = kNone;
  prev_[id] = kNone;
  pool_[id] = -1;
  --count_[pool];
}

void Pools::move_tail(uint32_t id, unsigned pool) {
  unlink(id);
  link_tail(id, pool);
}

std::vector<uint32_t> Pools::contents(unsigned pool) const {
  std::vector<uint32_t> ids;
  ids.reserve(count_[pool]);
  for (uint32_t id = head_[pool]; id != kNone; id = next_[id]) ids.push_back(id);
  return ids;
}

void Pools::tick(std::vector<uint32_t>& moved) {
  // Take every head before any move, then move them in pool order
  uint32_t heads[kPools];
  for (unsigned p = 0; p < kPools; ++p) heads[p] = head_[p];

  for (unsigned p = 0; p < kPools; ++p) {
    uint32_t id = heads[p];
    if (id == kNone) continue;
    bool promote = ref_[id] != 0;
    if (!promote && p == 0) continue;
    unsigned dest = promote ? std::min(p + 1, kPools - 1) : p - 1;
    ref_[id] = 0;
    move_tail(id, dest);
    report(promote ? MoveKind::TickPromote : MoveKind::TickDemote, id, p, dest);
    if (dest != p) moved.push_back(id);
  }
}

std::optional<uint32_t> Pools::pick_victim(const std::function<bool(uint32_t)>& excluded,
                                           std::vector<uint32_t>& moved, VictimSearch* stats) {
  VictimSearch local;
  VictimSearch& search = stats ? *stats : local;

  // Sweep the pools from the lowest up until a sweep finds a victim or
  // promotes nothing, because only promotions change what the next sweep sees
  for (;;) {
    ++search.sweeps;
    bool promoted = false;
    // Leave a pool as soon as its eighth promotion or 97th rotation is done
    for (unsigned p = 0; p < kPools; ++p) {
      unsigned promotions = 0;
      unsigned rotations = 0;
      while (head_[p] != kNone && promotions < kMaxPromotions && rotations < kMaxRotations) {
        uint32_t id = head_[p];
        if (excluded && excluded(id)) {
          move_tail(id, p);
          report(MoveKind::Rotate, id, p, p);
          ++rotations;
          ++search.rotations;
          continue;
        }
        if (ref_[id]) {
          ref_[id] = 0;
          unsigned dest = std::min(p + 1, kPools - 1);
          move_tail(id, dest);
          report(MoveKind::SearchPromote, id, p, dest);
          if (dest != p) moved.push_back(id);
          ++promotions;
          ++search.promotions;
          promoted = true;
          continue;
        }
        unlink(id);
        ref_[id] = 0;
        report(MoveKind::Victim, id, p, kNoPool);
        return id;
      }
      ++search.pools_left;
    }
    if (!promoted) return std::nullopt;
  }
}

bool Pools::check(std::string* why) const {
  auto fail = [&](const std::string& text) {
    if (why) *why = text;
    return false;
  };
  std::vector<uint8_t> seen(num_ids_, 0);
  for (unsigned p = 0; p < kPools; ++p) {
    uint32_t count = 0;
    uint32_t previous = kNone;
    for (uint32_t id = head_[p]; id != kNone; id = next_[id]) {
      if (id >= num_ids_) return fail("pool link out of range");
      if (seen[id]) return fail("pool list revisits tag " + std::to_string(id));
      seen[id] = 1;
      if (pool_[id] != int(p)) return fail("pool field disagrees for tag " + std::to_string(id));
      if (prev_[id] != previous) return fail("prev link broken at tag " + std::to_string(id));
      previous = id;
      if (++count > num_ids_) return fail("pool list does not end");
    }
    if (tail_[p] != previous) return fail("pool tail wrong in pool " + std::to_string(p));
    if (count != count_[p]) return fail("pool count wrong in pool " + std::to_string(p));
  }
  for (uint32_t id = 0; id < num_ids_; ++id) {
    if (pool_[id] >= 0 && !seen[id]) return fail("tag in no list " + std::to_string(id));
    if (pool_[id] < 0 && ref_[id]) return fail("reference bit on free tag " + std::to_string(id));
  }
  return true;
}

}  // namespace zf::model
