// Replacement engine unit test against the pool model

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vzf_repl_lint_top.h"
#include "Vzf_repl_lint_top___024root.h"
#include "verilated.h"
#include "zf_pools.h"

namespace {

using zf::model::Pools;

constexpr unsigned kIdBits = 12;  // TAG_ID_W at 128 sets
constexpr uint32_t kIds = 1u << kIdBits;
constexpr uint32_t kIdMask = kIds - 1;
constexpr unsigned kCountBits = kIdBits + 1;
constexpr unsigned kPools = 4;
constexpr unsigned kPending = 8;
constexpr unsigned kRowBits = kIdBits - 2;
constexpr unsigned kAhead = 3;
// Bit positions in a pool's list record
constexpr unsigned kGenerationBits = 4;
constexpr unsigned kPrevBits = kIdBits + kGenerationBits;
constexpr unsigned kListGeneration = 0;
constexpr unsigned kListStatePos = kListGeneration + kGenerationBits;
constexpr unsigned kListCount = kListStatePos + 2 + 2;
constexpr unsigned kListTail = kListCount + kCountBits;
constexpr unsigned kListFilled = kListTail + kIdBits;
constexpr unsigned kListKnown = kListFilled + 2;
constexpr unsigned kListReferenced = kListKnown + kAhead;
constexpr unsigned kListAhead = kListReferenced + kAhead;
constexpr unsigned kListBits = kListAhead + kAhead * kIdBits;
constexpr unsigned kBacklogCounter = 14;  // CNT_TICK_BACKLOG
constexpr unsigned kDroppedCounter = 11;  // CNT_RECOMP_DROPPED
constexpr unsigned kCorrectedCounter = 19;  // CNT_CORRECTED_ERRORS
constexpr unsigned kUncorrectableCounter = 20;  // CNT_UNCORRECTABLE_ERRORS
constexpr unsigned kErrAddrBits = 48;  // address field below the error detail
constexpr unsigned kTagBits = 48 - 7 - 7;  // TAG_W at 128 sets
constexpr uint64_t kTagMask = (uint64_t(1) << kTagBits) - 1;

// Tag bits that an insert of an ID sends, different for every insert
uint64_t make_tag(uint32_t id, uint32_t serial) {
  uint64_t mixed = (uint64_t(serial) * 0x9e3779b97f4a7c15ull) ^ (uint64_t(id) << 7) ^ 0x2545f491ull;
  return mixed & kTagMask;
}

#define ENGINE(name) zf_repl_lint_top__DOT__u_repl_unit__DOT__##name

// Bits [lsb + width - 1 : lsb] of a wide Verilator signal
template <typename Words>
uint32_t wide_bits(const Words& words, unsigned lsb, unsigned width) {
  uint64_t both = words[lsb / 32];
  if (lsb % 32 + width > 32) both |= uint64_t(words[lsb / 32 + 1]) << 32;
  return uint32_t(both >> (lsb % 32)) & ((1u << width) - 1);
}

// Operation kinds of the interface
enum OpKind : unsigned {
  kReference = 0,
  kInsert = 1,
  kRemove = 2,
  kReplace = 3,
  kTick = 4,
  kRefused = 5,
  kDropped = 6
};

struct Offer {
  uint32_t id;
  uint64_t tag;
  unsigned pool;
};

// Victim fields: {tag_id, tag, pool, pending}
uint32_t victim_id(uint64_t victim) { return uint32_t(victim >> (kTagBits + 2 + 3)) & kIdMask; }
uint64_t victim_tag(uint64_t victim) { return (victim >> (2 + 3)) & kTagMask; }
unsigned victim_pool(uint64_t victim) { return unsigned(victim >> 3) & 3; }

class Bench {
 public:
  Bench() : dut_(new Vzf_repl_lint_top), model_(kIds), next_(kIds, 0), prev_(kIds, 0), state_(kIds, 0) {}
  ~Bench() { dut_->final(); }

  Vzf_repl_lint_top___024root* root() { return dut_->rootp; }

  void reset() {
    dut_->rst_n = 0;
    dut_->op_valid = 0;
    dut_->victim_ready = 0;
    dut_->reclaim_valid = 0;
    dut_->reclaim = 0;
    dut_->offer_ready = 1;
    dut_->cmd = 0;
    dut_->errlog_ready = 1;
    dut_->busy = 0;
    for (int i = 0; i < 4; ++i) cycle();
    dut_->rst_n = 1;
    for (int i = 0; i < 2; ++i) cycle();
    model_.reset();
    pending_.clear();
    busy_.clear();
  }

  // Record the writes of one RAM group at its banks
  template <typename Addr, typename Data>
  static void snoop(uint8_t en, uint8_t we, Addr addr, Data data, unsigned data_bits,
                    std::vector<uint32_t>& mirror) {
    for (unsigned bank = 0; bank < 4; ++bank) {
      if ((en >> bank & 1) && (we >> bank & 1)) {
        uint32_t row = uint32_t(uint64_t(addr) >> (bank * kRowBits)) & ((1u << kRowBits) - 1);
        mirror[(row << 2) | bank] =
            uint32_t(uint64_t(data) >> (bank * data_bits)) & ((1u << data_bits) - 1);
      }
    }
  }

  // Reads of words marked damaged in one RAM group; a write repairs the word
  template <typename Addr>
  static unsigned count_damaged(uint8_t en, uint8_t we, Addr addr, std::vector<uint8_t>& damaged,
                                std::vector<uint32_t>& read_ids) {
    unsigned reads = 0;
    for (unsigned bank = 0; bank < 4; ++bank) {
      if (!(en >> bank & 1)) continue;
      uint32_t row = uint32_t(uint64_t(addr) >> (bank * kRowBits)) & ((1u << kRowBits) - 1);
      uint32_t id = (row << 2) | bank;
      if (we >> bank & 1) {
        damaged[id] = 0;
      } else if (damaged[id]) {
        ++reads;
        read_ids.push_back(id);
      }
    }
    return reads;
  }

  // One clock, recording RAM writes, offers and victims at the edge
  void cycle() {
    dut_->clk = 0;
    dut_->eval();
    dut_->busy = busy_.count(uint32_t(dut_->busy_id)) ? 1 : 0;
    dut_->eval();
    auto* r = root();
    snoop(r->ENGINE(u_next__DOT__bank_en), r->ENGINE(u_next__DOT__bank_we),
          r->ENGINE(u_next__DOT__bank_addr), r->ENGINE(u_next__DOT__bank_data), kIdBits, next_);
    snoop(r->ENGINE(u_prev__DOT__bank_en), r->ENGINE(u_prev__DOT__bank_we),
          r->ENGINE(u_prev__DOT__bank_addr), r->ENGINE(u_prev__DOT__bank_data), kPrevBits, prev_);
    snoop(r->ENGINE(u_state__DOT__bank_en), r->ENGINE(u_state__DOT__bank_we),
          r->ENGINE(u_state__DOT__bank_addr), r->ENGINE(u_state__DOT__bank_data), 4, state_);
    damaged_now_.clear();
    unsigned damaged = count_damaged(r->ENGINE(u_next__DOT__bank_en), r->ENGINE(u_next__DOT__bank_we),
                                     r->ENGINE(u_next__DOT__bank_addr), damaged_next_, damaged_now_) +
                       count_damaged(r->ENGINE(u_state__DOT__bank_en), r->ENGINE(u_state__DOT__bank_we),
                                     r->ENGINE(u_state__DOT__bank_addr), damaged_state_, damaged_now_) +
                       count_damaged(r->ENGINE(u_prev__DOT__bank_en), r->ENGINE(u_prev__DOT__bank_we),
                                     r->ENGINE(u_prev__DOT__bank_addr), damaged_prev_, damaged_now_);
    damaged_reads_ += damaged;
    damaged_peak_ = std::max(damaged_peak_, damaged);
    // Tag-bit reads of damaged words, one RAM per low ID bit; a write repairs the word
    uint32_t tag_addr = r->ENGINE(u_tags__DOT__read_addr);
    for (unsigned half = 0; half < 2; ++half) {
      uint32_t id = (tag_addr >> (half * (kIdBits - 1)) & ((1u << (kIdBits - 1)) - 1)) << 1 | half;
      if ((r->ENGINE(u_tags__DOT__read_en) >> half & 1) && damaged_tags_[id]) ++damaged_tag_reads_;
    }
    if (r->ENGINE(u_tags__DOT__write_half)) damaged_tags_[r->ENGINE(u_tags__DOT__write_id)] = 0;
    if (dut_->offer_valid && dut_->offer_ready) {
      uint64_t offer = dut_->offer;
      offers_.push_back({uint32_t(offer >> (kTagBits + 2)) & kIdMask, (offer >> 2) & kTagMask,
                         unsigned(offer & 3)});
    }
    if (observer_) observer_();
    reclaim_taken_ = dut_->reclaim_valid && dut_->reclaim_ready;
    victim_taken_ = dut_->victim_valid && dut_->victim_ready;
    ops_accepted_ += dut_->op_valid && dut_->op_ready;
    backlog_steps_ += counter(kBacklogCounter);
    dropped_offers_ += counter(kDroppedCounter);
    corrected_ += counter(kCorrectedCounter);
    uncorrectable_ += counter(kUncorrectableCounter);
    if (dut_->errlog_valid && dut_->errlog_ready) {
      logged_.push_back(wide_bits(dut_->errlog, kErrAddrBits, 16));
      logged_kinds_.push_back(unsigned(wide_bits(dut_->errlog, kErrAddrBits + 20, 4)));
    }
    dut_->clk = 1;
    dut_->eval();
    ++cycles_;
  }

  // Counter step of this cycle
  unsigned counter(unsigned index) { return wide_bits(dut_->count, index * 3, 3); }

  bool idle() {
    auto* r = root();
    return r->ENGINE(engine_idle) && !dut_->offer_valid;
  }

  bool wait_idle(unsigned limit = 20000) {
    for (unsigned i = 0; i < limit; ++i) {
      if (idle()) return true;
      cycle();
    }
    return false;
  }

  // Operation word {kind[2:0], tag_id, tag, pool}; inserts and replaces carry
  // fresh tag bits, which the bench remembers
  uint64_t op_word(unsigned kind, uint32_t id, unsigned pool = 0) {
    uint64_t tag = 0;
    if (kind == kInsert || kind == kReplace) {
      tag = make_tag(id, ++tag_serial_);
      tags_[id] = tag;
    }
    return (uint64_t(kind) << (kIdBits + kTagBits + 2)) | (uint64_t(id) << (kTagBits + 2)) |
           (tag << 2) | pool;
  }

  // Send one operation and wait until it has been carried out
  bool send(unsigned kind, uint32_t id, unsigned pool = 0) {
    dut_->op = op_word(kind, id, pool);
    dut_->op_valid = 1;
    unsigned before = ops_accepted_;
    for (unsigned i = 0; i < 1000 && ops_accepted_ == before; ++i) cycle();
    dut_->op_valid = 0;
    if (ops_accepted_ == before) return false;
    return wait_idle();
  }

  // Insert a tag at the tail of a pool in the model and the design
  bool insert(uint32_t id, unsigned pool = 0) {
    model_.insert_tail(id, pool);
    return send(kInsert, id, pool);
  }

  // Field of pool p's list record {ahead, referenced, known, filled, tail,
  // count, next_busy, state_busy, state_pos, generation}
  uint32_t list_field(unsigned p, unsigned lsb, unsigned width) {
    return wide_bits(root()->ENGINE(u_lists__DOT__list_q), p * kListBits + lsb, width);
  }

  // Compare the four lists, the flops and the link words with the model
  bool compare(std::string* why) {
    std::string model_why;
    if (!model_.check(&model_why)) {
      *why = "model: " + model_why;
      return false;
    }
    for (unsigned p = 0; p < kPools; ++p) {
      uint32_t count = list_field(p, kListCount, kCountBits);
      std::vector<uint32_t> want = model_.contents(p);
      if (count != want.size()) {
        *why = "pool " + std::to_string(p) + " count " + std::to_string(count) + " want " +
               std::to_string(want.size());
        return false;
      }
      // The lookahead holds the first three members with their reference bits
      uint32_t pool_filled = list_field(p, kListFilled, 2);
      uint32_t known = list_field(p, kListKnown, kAhead);
      uint32_t refs = list_field(p, kListReferenced, kAhead);
      if (pool_filled != std::min<uint32_t>(count, kAhead)) {
        *why = "lookahead of pool " + std::to_string(p) + " holds " +
               std::to_string(pool_filled) + " entries";
        return false;
      }
      for (uint32_t i = 0; i < pool_filled; ++i) {
        if (list_field(p, kListAhead + i * kIdBits, kIdBits) != want[i] || !(known >> i & 1) ||
            (refs >> i & 1) != unsigned(model_.referenced(want[i]))) {
          *why = "lookahead entry " + std::to_string(i) + " of pool " + std::to_string(p);
          return false;
        }
      }
      if (count == 0) continue;
      std::vector<uint32_t> got;
      uint32_t id = want[0];
      for (uint32_t i = 0; i < count; ++i) {
        got.push_back(id);
        id = next_[id];
      }
      for (uint32_t i = 0; i < count; ++i) {
        if (got[i] != want[i]) {
          *why = "pool " + std::to_string(p) + " position " + std::to_string(i) + " holds " +
                 std::to_string(got[i]) + " want " + std::to_string(want[i]);
          return false;
        }
        if (i > 0 && (prev_[got[i]] & kIdMask) != got[i - 1]) {
          *why = "prev link of " + std::to_string(got[i]);
          return false;
        }
        unsigned state = state_[got[i]];
        if (!(state >> 3 & 1) || (state >> 1 & 3) != p ||
            (state & 1) != unsigned(model_.referenced(got[i]))) {
          *why = "state of " + std::to_string(got[i]);
          return false;
        }
      }
      if (list_field(p, kListTail, kIdBits) != want.back()) {
        *why = "tail flop of pool " + std::to_string(p);
        return false;
      }
    }
    // Pending table
    std::set<uint32_t> dut_pending;
    for (unsigned e = 0; e < kPending; ++e) {
      if (wide_bits(dut_->pending, kPending * kIdBits + e, 1)) {
        dut_pending.insert(wide_bits(dut_->pending, e * kIdBits, kIdBits));
      }
    }
    std::set<uint32_t> want_pending;
    for (auto& entry : pending_) want_pending.insert(entry.first);
    if (dut_pending != want_pending) {
      *why = "pending table differs";
      return false;
    }
    // A pending victim belongs to no pool
    for (uint32_t id : want_pending) {
      if (state_[id] != 0) {
        *why = "state of pending victim " + std::to_string(id) + " names a pool";
        return false;
      }
    }
    return true;
  }

  // Run a victim search on both sides
  bool search(std::string* why) {
    std::vector<uint32_t> moved;
    int64_t last_id = -1;
    int last_pool = -1;
    auto excluded = [&](uint32_t id) {
      last_id = id;
      last_pool = model_.pool_of(id);
      return busy_.count(id) != 0;
    };
    auto picked = model_.pick_victim(excluded, moved);
    offers_.clear();
    dut_->reclaim_valid = 1;
    bool ended = false;
    for (unsigned i = 0; i < 20000 && !ended; ++i) {
      cycle();
      ended = reclaim_taken_;
    }
    dut_->reclaim_valid = 0;
    cycle();
    bool answered = dut_->victim_valid;
    if (!ended) {
      *why = "search did not end";
      return false;
    }
    if (!picked) {
      if (answered) {
        *why = "engine picked a victim the model did not";
        return false;
      }
      // Offers leave after their tag bits are read, so they are counted once idle
      if (!wait_idle()) {
        *why = "engine not idle after the search";
        return false;
      }
      return check_offers(moved, why);
    }
    if (!answered) {
      *why = "no victim, model picked " + std::to_string(*picked);
      return false;
    }
    uint32_t got = victim_id(dut_->victim);
    unsigned pool = victim_pool(dut_->victim);
    if (got != *picked || int64_t(got) != last_id || int(pool) != last_pool) {
      *why = "victim " + std::to_string(got) + " want " + std::to_string(*picked);
      return false;
    }
    if (victim_tag(dut_->victim) != tags_[got]) {
      *why = "victim " + std::to_string(got) + " carries the wrong tag bits";
      return false;
    }
    dut_->victim_ready = 1;
    cycle();
    dut_->victim_ready = 0;
    pending_.push_back({got, pool});
    if (!wait_idle()) {
      *why = "engine not idle after the search";
      return false;
    }
    return check_offers(moved, why);
  }

  bool check_offers(const std::vector<uint32_t>& moved, std::string* why) {
    if (offers_.size() != moved.size()) {
      *why = "offers " + std::to_string(offers_.size()) + " want " + std::to_string(moved.size());
      return false;
    }
    for (size_t i = 0; i < moved.size(); ++i) {
      if (offers_[i].id != moved[i]) {
        *why = "offer " + std::to_string(i) + " names the wrong tag";
        return false;
      }
      if (offers_[i].tag != tags_[moved[i]]) {
        *why = "offer " + std::to_string(i) + " carries the wrong tag bits";
        return false;
      }
    }
    return true;
  }

  bool tick(std::string* why) {
    std::vector<uint32_t> moved;
    model_.tick(moved);
    offers_.clear();
    if (!send(kTick, 0)) {
      *why = "tick not finished";
      return false;
    }
    if (!check_offers(moved, why)) return false;
    for (size_t i = 0; i < moved.size(); ++i) {
      if (int(offers_[i].pool) != model_.pool_of(moved[i])) {
        *why = "offer pool of " + std::to_string(moved[i]);
        return false;
      }
    }
    return true;
  }

  // A random member of the pools, or kNone
  uint32_t random_member(std::mt19937& rng) {
    std::vector<uint32_t> all;
    for (unsigned p = 0; p < kPools; ++p) {
      auto c = model_.contents(p);
      all.insert(all.end(), c.begin(), c.end());
    }
    if (all.empty()) return Pools::kNone;
    return all[rng() % all.size()];
  }

  uint32_t random_free(std::mt19937& rng) {
    for (int tries = 0; tries < 10000; ++tries) {
      uint32_t id = rng() & kIdMask;
      if (model_.member(id)) continue;
      bool held = false;
      for (auto& entry : pending_) held |= entry.first == id;
      if (!held) return id;
    }
    return Pools::kNone;
  }

  // Flip bits of one word of the next, previous or state RAM. Tag IDs below
  // 2048 sit in tile row 0 of every bank at 128 sets.
  void flip_word(char group, uint32_t id, uint8_t bits) {
    auto* r = root();
    uint32_t addr = id >> 2;
#define ZF_TILE(group, bank)                                                                 \
  r->ENGINE(u_##group##__DOT__g_bank__BRA__##bank##__KET____DOT__u_ram__DOT__g_macros__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__0__KET____DOT__u_tile__DOT__g_fakeram_512x8__DOT__u_macro__DOT__u_model__DOT__mem)
    unsigned index = (group == 'n' ? 0 : group == 'p' ? 4 : 8) + (id & 3);
    switch (index) {
      case 0: ZF_TILE(next, 0)[addr] ^= bits; break;
      case 1: ZF_TILE(next, 1)[addr] ^= bits; break;
      case 2: ZF_TILE(next, 2)[addr] ^= bits; break;
      case 3: ZF_TILE(next, 3)[addr] ^= bits; break;
      case 4: ZF_TILE(prev, 0)[addr] ^= bits; break;
      case 5: ZF_TILE(prev, 1)[addr] ^= bits; break;
      case 6: ZF_TILE(prev, 2)[addr] ^= bits; break;
      case 7: ZF_TILE(prev, 3)[addr] ^= bits; break;
      case 8: ZF_TILE(state, 0)[addr] ^= bits; break;
      case 9: ZF_TILE(state, 1)[addr] ^= bits; break;
      case 10: ZF_TILE(state, 2)[addr] ^= bits; break;
      default: ZF_TILE(state, 3)[addr] ^= bits; break;
    }
#undef ZF_TILE
  }

  // Tag-bit RAM that holds a tag ID, split by the ID's low bit. Tag IDs
  // below 256 sit in tile row 0 of both RAMs at 128 sets.
  auto& tag_ram(uint32_t id) {
    auto* r = root();
#define ZF_TAG_TILE(half)                                                                    \
  r->ENGINE(u_tags__DOT__g_half__BRA__##half##__KET____DOT__u_ram__DOT__g_macros__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__0__KET____DOT__u_tile__DOT__g_fakeregfile_128x64__DOT__u_macro__DOT__u_model__DOT__mem)
    return (id & 1) ? ZF_TAG_TILE(1) : ZF_TAG_TILE(0);
#undef ZF_TAG_TILE
  }

  void flip_tag_bits(uint32_t id, uint64_t bits) { tag_ram(id)[id >> 1] ^= bits; }

  // Drop members from the model's pool as a cut list loses them
  void lose(const std::vector<uint32_t>& ids) {
    for (uint32_t id : ids) model_.remove(id);
  }

  // Expect the damaged words counted and the tag IDs logged since the last clear
  bool damage_reported(unsigned words, std::vector<uint32_t> ids, std::string* why) {
    for (int i = 0; i < 8; ++i) cycle();
    std::sort(logged_.begin(), logged_.end());
    std::sort(ids.begin(), ids.end());
    if (uncorrectable_ != words || logged_ != ids) {
      *why = "counted " + std::to_string(uncorrectable_) + " uncorrectable words and logged " +
             std::to_string(logged_.size()) + " events";
      return false;
    }
    uncorrectable_ = 0;
    logged_.clear();
    return true;
  }

  std::unique_ptr<Vzf_repl_lint_top> dut_;
  Pools model_;
  std::vector<uint32_t> next_;
  std::vector<uint32_t> prev_;
  std::vector<uint32_t> state_;
  std::vector<uint64_t> tags_ = std::vector<uint64_t>(kIds, 0);
  uint32_t tag_serial_ = 0;
  std::vector<std::pair<uint32_t, unsigned>> pending_;
  std::set<uint32_t> busy_;
  std::vector<Offer> offers_;
  std::function<void()> observer_;
  bool victim_taken_ = false;
  bool reclaim_taken_ = false;
  unsigned ops_accepted_ = 0;
  uint64_t backlog_steps_ = 0;
  uint64_t dropped_offers_ = 0;
  uint64_t corrected_ = 0;
  std::vector<uint8_t> damaged_next_ = std::vector<uint8_t>(kIds, 0);
  std::vector<uint8_t> damaged_state_ = std::vector<uint8_t>(kIds, 0);
  std::vector<uint8_t> damaged_prev_ = std::vector<uint8_t>(kIds, 0);
  std::vector<uint8_t> damaged_tags_ = std::vector<uint8_t>(kIds, 0);
  std::vector<uint32_t> damaged_now_;
  uint64_t damaged_reads_ = 0;
  uint64_t damaged_tag_reads_ = 0;
  unsigned damaged_peak_ = 0;
  uint64_t uncorrectable_ = 0;
  std::vector<unsigned> logged_kinds_;
  std::vector<uint32_t> logged_;
  uint64_t cycles_ = 0;
};

// One random step; false with a reason on a mismatch
bool random_step(Bench& bench, std::mt19937& rng, unsigned busy_percent, std::string* why) {
  unsigned choice = rng() % 100;
  auto& model = bench.model_;
  if (choice < 30) {
    uint32_t id = bench.random_free(rng);
    if (id == Pools::kNone) return true;
    model.insert_tail(id, 0);
    if (rng() % 100 < busy_percent) bench.busy_.insert(id);
    if (!bench.send(kInsert, id)) return *why = "insert not finished", false;
  } else if (choice < 55) {
    uint32_t id = bench.random_member(rng);
    if (id == Pools::kNone) return true;
    model.set_referenced(id, true);
    if (!bench.send(kReference, id)) return *why = "reference not finished", false;
  } else if (choice < 62) {
    uint32_t id = bench.random_member(rng);
    if (id == Pools::kNone) return true;
    model.remove(id);
    bench.busy_.erase(id);
    if (!bench.send(kRemove, id)) return *why = "remove not finished", false;
  } else if (choice < 68) {
    uint32_t id = bench.random_member(rng);
    if (id == Pools::kNone) return true;
    model.remove(id);
    model.insert_tail(id, 0);
    if (!bench.send(kReplace, id)) return *why = "replace not finished", false;
  } else if (choice < 85) {
    return bench.tick(why);
  } else if (choice < 93) {
    if (bench.pending_.size() >= kPending) return true;
    return bench.search(why);
  } else if (!bench.pending_.empty()) {
    // Settle a pending victim: evicted, refused or dropped
    size_t index = rng() % bench.pending_.size();
    auto entry = bench.pending_[index];
    bench.pending_.erase(bench.pending_.begin() + long(index));
    unsigned how = rng() % 3;
    if (how == 0) {
      if (!bench.send(kRemove, entry.first)) return *why = "eviction not finished", false;
    } else if (how == 1) {
      model.insert_tail(entry.first, entry.second);
      if (!bench.send(kRefused, entry.first)) return *why = "refusal not finished", false;
    } else {
      if (!bench.send(kDropped, entry.first)) return *why = "drop not finished", false;
    }
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  unsigned passed = 0;
  unsigned failed = 0;
  auto report = [&](const std::string& name, bool ok, const std::string& why) {
    if (ok) {
      ++passed;
      std::printf("repl: %s passed\n", name.c_str());
    } else {
      ++failed;
      std::printf("FAIL: %s (%s)\n", name.c_str(), why.c_str());
    }
    std::fflush(stdout);
  };

  // Random mixes, compared after every operation
  struct Mix {
    const char* name;
    unsigned seed;
    unsigned steps;
    unsigned busy_percent;
  };
  const Mix mixes[] = {{"mix_idle_1", 1, 1500, 0},  {"mix_idle_2", 2, 1500, 0},
                       {"mix_busy_3", 3, 1500, 20}, {"mix_busy_4", 4, 1500, 60},
                       {"mix_long_5", 5, 4000, 10}};
  for (const Mix& mix : mixes) {
    Bench bench;
    bench.reset();
    std::mt19937 rng(mix.seed);
    std::string why;
    bool ok = true;
    std::printf("repl: running %s, %u steps\n", mix.name, mix.steps);
    for (unsigned step = 0; step < mix.steps && ok; ++step) {
      ok = random_step(bench, rng, mix.busy_percent, &why);
      if (ok) ok = bench.compare(&why);
      if (!ok) why = "step " + std::to_string(step) + ": " + why;
    }
    report(mix.name, ok, why);
  }

  // A pool 0 full of busy blocks gives up after 97 rotations
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 150 && ok; ++id) {
      bench.busy_.insert(id);
      ok = bench.insert(id);
    }
    for (uint32_t id = 200; id < 210 && ok; ++id) {
      ok = bench.insert(id);
    }
    std::mt19937 rng(7);
    for (int i = 0; i < 6 && ok; ++i) ok = bench.tick(&why);
    for (int i = 0; i < 4 && ok; ++i) ok = bench.search(&why) && bench.compare(&why);
    if (!ok && why.empty()) why = "setup";
    report("rotation_bound", ok, why);
  }

  // Referenced heads: at most 8 promotions per pool and sweep
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 40 && ok; ++id) {
      ok = bench.insert(id);
      bench.model_.set_referenced(id, true);
      if (ok) ok = bench.send(kReference, id);
    }
    for (int i = 0; i < 3 && ok; ++i) ok = bench.search(&why) && bench.compare(&why);
    if (!ok && why.empty()) why = "setup";
    report("promotion_bound", ok, why);
  }

  // Replaces of the whole lookahead, back to back and last entry first: each
  // removal's relink write holds off the refill until the next replace has
  // started, so the pool must keep its head from the removed tag's next link
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 10 && ok; ++id) ok = bench.insert(id);
    if (!ok) why = "setup";
    std::printf("repl: replacing the lookahead of a pool of 10 back to back\n");
    const uint32_t order[] = {2, 1, 0};
    for (uint32_t id : order) {
      if (!ok) break;
      bench.model_.remove(id);
      bench.model_.insert_tail(id, 0);
      bench.dut_->op = bench.op_word(kReplace, id);
      bench.dut_->op_valid = 1;
      unsigned before = bench.ops_accepted_;
      for (unsigned i = 0; i < 1000 && bench.ops_accepted_ == before; ++i) bench.cycle();
      if (bench.ops_accepted_ == before) ok = false, why = "replace not taken";
    }
    bench.dut_->op_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle after the replaces";
    if (ok) ok = bench.compare(&why);
    for (int i = 0; i < 2 && ok; ++i) ok = bench.tick(&why) && bench.compare(&why);
    report("replace_lookahead", ok, why);
  }

  // Search over empty pools answers nothing
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = bench.search(&why) && bench.compare(&why);
    report("empty_search", ok, why);
  }

  // The busy query is live only while a search runs or is asked for
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 8 && ok; ++id) {
      ok = bench.insert(id);
    }
    if (!ok) why = "setup";
    for (unsigned i = 0; i < 16 && ok; ++i) {
      bench.cycle();
      if (bench.dut_->busy_live) ok = false, why = "busy query live without a search";
    }
    // Look at the query before the edge, so no victim is picked here
    bench.dut_->reclaim_valid = 1;
    bench.dut_->eval();
    if (ok && !bench.dut_->busy_live) ok = false, why = "busy query not live for a request";
    bench.dut_->reclaim_valid = 0;
    bench.dut_->eval();
    if (ok) ok = bench.search(&why) && bench.compare(&why);
    report("busy_query_live", ok, why);
  }

  // A victim request that finds the engine paused ends at once without a victim
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 8 && ok; ++id) {
      ok = bench.insert(id);
    }
    if (!ok) why = "setup";
    bench.dut_->cmd = 4;  // pause
    bench.cycle();
    bench.dut_->reclaim_valid = 1;
    bool ended = false;
    bool searched = false;
    for (unsigned i = 0; i < 20 && ok && !ended; ++i) {
      bench.cycle();
      ended = bench.reclaim_taken_;
      searched |= bench.root()->ENGINE(search_active) != 0;
    }
    bench.dut_->reclaim_valid = 0;
    for (unsigned i = 0; i < 4; ++i) bench.cycle();
    if (ok && !ended) ok = false, why = "request not ended while paused";
    if (ok && (searched || bench.dut_->victim_valid)) ok = false, why = "searched while paused";
    bench.dut_->cmd = 0;
    if (ok) ok = bench.search(&why) && bench.compare(&why);
    report("pause_request", ok, why);
  }

  // A victim that the write stage dropped stays resident in no pool, and its
  // later reference, eviction and replacement leave the lists intact
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 12 && ok; ++id) ok = bench.insert(id);
    for (int i = 0; i < 2 && ok; ++i) ok = bench.tick(&why);
    if (ok) ok = bench.search(&why) && bench.compare(&why);
    uint32_t victim = ok && !bench.pending_.empty() ? bench.pending_.back().first : Pools::kNone;
    if (ok && victim == Pools::kNone) ok = false, why = "no victim";
    if (ok) {
      bench.pending_.clear();
      ok = bench.send(kDropped, victim) && bench.compare(&why);
    }
    if (ok) ok = bench.send(kReference, victim) && bench.compare(&why);
    if (ok) ok = bench.send(kRemove, victim) && bench.compare(&why);
    if (ok) {
      bench.model_.insert_tail(victim, 0);
      ok = bench.send(kReplace, victim) && bench.compare(&why);
    }
    for (int i = 0; i < 4 && ok; ++i) ok = bench.tick(&why) && bench.compare(&why);
    if (!ok && why.empty()) why = "operation not finished";
    report("dropped_victim_resident", ok, why);
  }

  // Damaged tag bits: a double error goes out with the victim and with an
  // offer, both logged, and single errors of the promoted heads are corrected
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 16 && ok; ++id) ok = bench.insert(id);
    for (uint32_t id = 0; id < 4 && ok; ++id) {
      bench.model_.set_referenced(id, true);
      ok = bench.send(kReference, id);
    }
    if (!ok) why = "setup";
    bench.flip_tag_bits(0, 0x5);
    bench.flip_tag_bits(1, 0x8);
    bench.flip_tag_bits(2, 0x10);
    bench.flip_tag_bits(3, 0x400);
    bench.flip_tag_bits(4, 0x30);
    std::vector<uint32_t> moved;
    auto picked = bench.model_.pick_victim([](uint32_t) { return false; }, moved);
    bench.offers_.clear();
    bench.corrected_ = 0;
    bench.uncorrectable_ = 0;
    bench.logged_.clear();
    bench.dut_->reclaim_valid = 1;
    bool ended = false;
    for (unsigned i = 0; i < 200 && ok && !ended; ++i) {
      bench.cycle();
      ended = bench.reclaim_taken_;
    }
    bench.dut_->reclaim_valid = 0;
    bench.cycle();
    if (ok && (!ended || !picked || *picked != 4 || moved.size() != 4)) {
      ok = false, why = "search did not pick tag 4 behind four promotions";
    }
    if (ok && (!bench.dut_->victim_valid || victim_id(bench.dut_->victim) != 4)) {
      ok = false, why = "no victim 4";
    }
    if (ok && victim_tag(bench.dut_->victim) == bench.tags_[4]) {
      ok = false, why = "victim carries undamaged bits";
    }
    bench.dut_->victim_ready = 1;
    bench.cycle();
    bench.dut_->victim_ready = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    for (int i = 0; i < 8; ++i) bench.cycle();
    if (ok && bench.offers_.size() != 4) ok = false, why = "four offers expected";
    for (size_t i = 0; i < bench.offers_.size() && ok; ++i) {
      bool intact = bench.offers_[i].tag == bench.tags_[bench.offers_[i].id];
      if (intact != (bench.offers_[i].id != 0)) {
        ok = false, why = "offer " + std::to_string(bench.offers_[i].id) + " bits";
      }
    }
    if (ok && (bench.corrected_ != 3 || bench.uncorrectable_ != 2)) {
      ok = false, why = "counted " + std::to_string(bench.corrected_) + " corrected and " +
                        std::to_string(bench.uncorrectable_) + " uncorrectable";
    }
    std::sort(bench.logged_.begin(), bench.logged_.end());
    if (ok && bench.logged_ != std::vector<uint32_t>{0, 4}) ok = false, why = "logged tag IDs";
    // The write stage drops the victim, which is later evicted from its set
    if (ok) ok = bench.send(kDropped, 4) && bench.compare(&why);
    if (ok) ok = bench.send(kRemove, 4) && bench.compare(&why);
    // Repair the words, so the ticks that follow offer intact bits
    bench.flip_tag_bits(0, 0x5);
    bench.flip_tag_bits(1, 0x8);
    bench.flip_tag_bits(2, 0x10);
    bench.flip_tag_bits(3, 0x400);
    for (int i = 0; i < 4 && ok; ++i) ok = bench.tick(&why) && bench.compare(&why);
    if (!ok && why.empty()) why = "operation not finished";
    report("tag_bits_errors", ok, why);
  }

  // Two damaged offers and a damaged victim while the control unit takes no
  // report: every word is logged with its own tag ID once the log takes again
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 16 && ok; ++id) ok = bench.insert(id);
    for (uint32_t id = 0; id < 4 && ok; ++id) {
      bench.model_.set_referenced(id, true);
      ok = bench.send(kReference, id);
    }
    if (!ok) why = "setup";
    std::printf("repl: tag_bits_errors_held, double errors in tags 0, 1 and 4\n");
    bench.flip_tag_bits(0, 0x5);
    bench.flip_tag_bits(1, 0x18);
    bench.flip_tag_bits(2, 0x10);
    bench.flip_tag_bits(3, 0x400);
    bench.flip_tag_bits(4, 0x30);
    std::vector<uint32_t> moved;
    auto picked = bench.model_.pick_victim([](uint32_t) { return false; }, moved);
    bench.offers_.clear();
    bench.corrected_ = 0;
    bench.uncorrectable_ = 0;
    bench.logged_.clear();
    bench.dut_->errlog_ready = 0;
    bench.dut_->reclaim_valid = 1;
    bool ended = false;
    for (unsigned i = 0; i < 200 && ok && !ended; ++i) {
      bench.cycle();
      ended = bench.reclaim_taken_;
    }
    bench.dut_->reclaim_valid = 0;
    bench.cycle();
    if (ok && (!ended || !picked || *picked != 4 || moved.size() != 4)) {
      ok = false, why = "search did not pick tag 4 behind four promotions";
    }
    bench.dut_->victim_ready = 1;
    bench.cycle();
    bench.dut_->victim_ready = 0;
    for (int i = 0; i < 16; ++i) bench.cycle();
    bench.dut_->errlog_ready = 1;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    for (int i = 0; i < 8; ++i) bench.cycle();
    if (ok && bench.offers_.size() != 4) ok = false, why = "four offers expected";
    if (ok && (bench.corrected_ != 2 || bench.uncorrectable_ != 3)) {
      ok = false, why = "counted " + std::to_string(bench.corrected_) + " corrected and " +
                        std::to_string(bench.uncorrectable_) + " uncorrectable";
    }
    std::sort(bench.logged_.begin(), bench.logged_.end());
    if (ok && bench.logged_ != std::vector<uint32_t>{0, 1, 4}) {
      ok = false, why = "logged " + std::to_string(bench.logged_.size()) + " tag IDs";
      for (uint32_t id : bench.logged_) why += " " + std::to_string(id);
    }
    if (ok) ok = bench.send(kDropped, 4) && bench.compare(&why);
    if (ok) ok = bench.send(kRemove, 4) && bench.compare(&why);
    bench.flip_tag_bits(0, 0x5);
    bench.flip_tag_bits(1, 0x18);
    bench.flip_tag_bits(2, 0x10);
    bench.flip_tag_bits(3, 0x400);
    for (int i = 0; i < 4 && ok; ++i) ok = bench.tick(&why) && bench.compare(&why);
    if (!ok && why.empty()) why = "operation not finished";
    report("tag_bits_errors_held", ok, why);
  }

  // Ticks that offer damaged tag bits while the control unit takes no report:
  // every damaged word is counted, and the words past the engine's report
  // queue leave with a lost report (kind 15) instead of an entry
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    for (uint32_t id = 0; id < 32 && ok; ++id) ok = bench.insert(id);
    for (uint32_t id = 0; id < 32 && ok; ++id) {
      bench.model_.set_referenced(id, true);
      ok = bench.send(kReference, id);
    }
    if (!ok) why = "setup";
    for (uint32_t id = 0; id < 32; ++id) bench.flip_tag_bits(id, 0x3);
    bench.uncorrectable_ = 0;
    bench.logged_.clear();
    bench.logged_kinds_.clear();
    bench.dut_->errlog_ready = 0;
    unsigned damaged = 0;
    for (int i = 0; i < 12 && ok; ++i) {
      std::vector<uint32_t> moved;
      bench.model_.tick(moved);
      bench.offers_.clear();
      // The engine is not idle while its reports wait, so give each tick a
      // fixed time instead
      bench.dut_->op = bench.op_word(kTick, 0);
      bench.dut_->op_valid = 1;
      unsigned before = bench.ops_accepted_;
      for (unsigned wait = 0; wait < 1000 && bench.ops_accepted_ == before; ++wait) bench.cycle();
      bench.dut_->op_valid = 0;
      for (int wait = 0; wait < 64; ++wait) bench.cycle();
      ok = bench.ops_accepted_ != before && bench.offers_.size() == moved.size();
      if (!ok) why = "tick not finished";
      for (const auto& offer : bench.offers_) damaged += offer.tag != bench.tags_[offer.id];
      if (ok) ok = bench.compare(&why);
    }
    for (int i = 0; i < 16; ++i) bench.cycle();
    bench.dut_->errlog_ready = 1;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    for (int i = 0; i < 8; ++i) bench.cycle();
    unsigned entries = 0;
    unsigned lost = 0;
    for (unsigned kind : bench.logged_kinds_) {
      entries += kind == 10;
      lost += kind == 15;
    }
    std::printf("repl: tag_bits_errors_lost, %u damaged offers, %llu counted, %u entries, %u lost "
                "reports\n", damaged, (unsigned long long)bench.uncorrectable_, entries, lost);
    if (ok && (damaged < 8 || bench.uncorrectable_ != damaged)) {
      ok = false, why = "damaged offers not all counted";
    }
    if (ok && (entries + lost != bench.logged_kinds_.size() || entries < 5 ||
               (entries < damaged && lost == 0) || entries > damaged)) {
      ok = false, why = "damaged offers neither logged nor reported lost";
    }
    report("tag_bits_errors_lost", ok, why);
  }

  // Ticks and replacements back to back, as a miss stream with set-local
  // evictions sends them, first alone and then with a reference each, as hits
  // send them; the model follows the engine's order. A miss every four cycles
  // must leave the engine one cycle of margin. The last stream replaces the
  // members of pool 0 in the order they came in, as misses into full sets
  // without hits can, so every replacement takes the head or the entry behind
  // it while the refills of the lookahead are in flight.
  struct ReplaceStream {
    const char* name;
    bool references;
    bool in_order;
    double limit;
  };
  const ReplaceStream replace_streams[] = {{"stream_replace", false, false, 3.0},
                                           {"stream_replace_refs", true, false, 4.0},
                                           {"stream_replace_in_order", false, true, 3.0}};
  for (const ReplaceStream& run : replace_streams) {
    constexpr unsigned kPairs = 1000;
    constexpr uint32_t kMembers = 2000;
    Bench bench;
    bench.reset();
    std::mt19937 rng(21);
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    const std::string name = run.name;
    std::printf("repl: %s setup\n", run.name);
    for (uint32_t id = 0; id < kMembers && ok; ++id) ok = bench.insert(id);
    for (uint32_t id = 0; id < kMembers && ok && !run.in_order; id += 3) {
      model.set_referenced(id, true);
      ok = bench.send(kReference, id);
    }
    for (int i = 0; i < 200 && ok; ++i) ok = bench.tick(&why);
    if (!ok && why.empty()) why = "setup";
    std::deque<std::pair<unsigned, uint32_t>> stream;
    for (unsigned i = 0; i < kPairs; ++i) {
      stream.push_back({kTick, 0});
      stream.push_back({kReplace, run.in_order ? i % kMembers : uint32_t(rng() % kMembers)});
      if (run.references) stream.push_back({kReference, uint32_t(rng() % kMembers)});
    }
    std::string stream_why;
    unsigned moves = 0;
    unsigned offers = 0;
    bool accepted = false;
    auto* r = bench.root();
    bench.observer_ = [&]() {
      auto* dut = bench.dut_.get();
      accepted = dut->op_valid && dut->op_ready;
      offers += dut->offer_valid && dut->offer_ready;
      if (r->ENGINE(u_seq__DOT__start_tick)) {
        std::vector<uint32_t> moved;
        model.tick(moved);
        moves += unsigned(moved.size());
      }
      if (r->ENGINE(u_seq__DOT__pop)) {
        unsigned kind = r->ENGINE(u_seq__DOT__front_kind);
        uint32_t id = r->ENGINE(u_seq__DOT__front_id);
        if (kind == kReplace) {
          model.remove(id);
          model.insert_tail(id, 0);
        } else if (kind == kReference) {
          model.set_referenced(id, true);
        } else {
          stream_why = "unexpected operation kind " + std::to_string(kind);
        }
      }
    };
    uint64_t start = bench.cycles_;
    bool holding = false;
    while (ok && stream_why.empty() && !stream.empty() && bench.cycles_ < start + 40ull * kPairs) {
      // Reference the head of pool 0 every other time, so the ticks move blocks
      if (!holding && stream.front().first == kReference && rng() % 2 && model.size(0) != 0) {
        stream.front().second = model.contents(0).front();
      }
      if (!holding) bench.dut_->op = bench.op_word(stream.front().first, stream.front().second);
      holding = true;
      bench.dut_->op_valid = 1;
      bench.cycle();
      if (accepted) {
        holding = false;
        stream.pop_front();
      }
    }
    bench.dut_->op_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle after the stream";
    uint64_t cycles = bench.cycles_ - start;
    bench.observer_ = nullptr;
    if (ok && !stream_why.empty()) ok = false, why = stream_why;
    if (ok && !stream.empty()) ok = false, why = "stream not taken";
    if (ok) ok = bench.compare(&why);
    if (ok && offers != moves) {
      ok = false, why = std::to_string(offers) + " offers for " + std::to_string(moves) + " moves";
    }
    double rate = double(cycles) / kPairs;
    std::printf("repl: %u ticks with a replacement%s each in %llu cycles, %.2f cycles per tick "
                "(limit %.1f), %u blocks changed pool\n",
                kPairs, run.references ? " and a reference" : "", (unsigned long long)cycles, rate,
                run.limit, moves);
    report(name + "_model", ok, why);
    report(name + "_rate", ok && rate <= run.limit, "measured " + std::to_string(rate));
  }

  // Single errors in the next and state words of every member, read by the
  // refills of several pools at once: every damaged read is counted exactly
  // once
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    constexpr uint32_t kMembers = 64;
    for (uint32_t id = 0; id < kMembers && ok; ++id) ok = bench.insert(id);
    // Spread the tags over the pools by referencing the lower heads before each tick
    for (int round = 0; round < 40 && ok; ++round) {
      for (unsigned pool = 0; pool < 3 && ok; ++pool) {
        if (model.size(pool) == 0) continue;
        uint32_t head = model.contents(pool).front();
        model.set_referenced(head, true);
        ok = bench.send(kReference, head);
      }
      if (ok) ok = bench.tick(&why);
    }
    if (!ok && why.empty()) why = "setup";
    std::printf("repl: damaged_links_counted with pools of %u, %u, %u, %u tags\n", model.size(0),
                model.size(1), model.size(2), model.size(3));
    // Tag IDs below 2048 sit in tile row 0 of every bank at 128 sets
    auto* r = bench.root();
#define ZF_TILE(group, bank)                                                                 \
  r->ENGINE(u_##group##__DOT__g_bank__BRA__##bank##__KET____DOT__u_ram__DOT__g_macros__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__0__KET____DOT__u_tile__DOT__g_fakeram_512x8__DOT__u_macro__DOT__u_model__DOT__mem)
    auto flip = [&](bool state, uint32_t id) {
      uint32_t addr = id >> 2;
      switch ((state ? 4 : 0) + (id & 3)) {
        case 0: ZF_TILE(next, 0)[addr] ^= 1; break;
        case 1: ZF_TILE(next, 1)[addr] ^= 1; break;
        case 2: ZF_TILE(next, 2)[addr] ^= 1; break;
        case 3: ZF_TILE(next, 3)[addr] ^= 1; break;
        case 4: ZF_TILE(state, 0)[addr] ^= 1; break;
        case 5: ZF_TILE(state, 1)[addr] ^= 1; break;
        case 6: ZF_TILE(state, 2)[addr] ^= 1; break;
        default: ZF_TILE(state, 3)[addr] ^= 1; break;
      }
    };
#undef ZF_TILE
    for (uint32_t id = 0; id < kMembers; ++id) {
      flip(false, id);
      flip(true, id);
      bench.damaged_next_[id] = 1;
      bench.damaged_state_[id] = 1;
    }
    for (int i = 0; i < 8; ++i) bench.cycle();
    bench.corrected_ = 0;
    bench.uncorrectable_ = 0;
    bench.damaged_reads_ = 0;
    bench.damaged_peak_ = 0;
    // Ticks back to back, so the refills of all pools overlap
    bench.dut_->op = bench.op_word(kTick, 0);
    bench.dut_->op_valid = 1;
    unsigned first = bench.ops_accepted_;
    for (int i = 0; i < 24 && ok; ++i) {
      std::vector<uint32_t> moved;
      model.tick(moved);
      for (int wait = 0; wait < 100 && bench.ops_accepted_ == first + unsigned(i); ++wait) {
        bench.cycle();
      }
      if (bench.ops_accepted_ != first + unsigned(i) + 1) ok = false, why = "tick not taken";
      if (i == 23) bench.dut_->op_valid = 0;
    }
    bench.dut_->op_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    for (int i = 0; i < 8; ++i) bench.cycle();
    std::printf("repl: %llu damaged words read, at most %u in one cycle, %llu corrected counted\n",
                (unsigned long long)bench.damaged_reads_, bench.damaged_peak_,
                (unsigned long long)bench.corrected_);
    if (ok && bench.damaged_reads_ == 0) ok = false, why = "no damaged word was read";
    if (ok && (bench.corrected_ != bench.damaged_reads_ || bench.uncorrectable_ != 0)) {
      ok = false, why = "corrected count differs from the damaged reads";
    }
    if (ok) ok = bench.compare(&why);
    report("damaged_links_counted", ok, why);
  }

  // More damaged words of one kind in one cycle than a counter step holds
  // (seven), so the engine must carry the rest into later steps. Three ticks
  // and two removals go back to back: a removal's three words reach the
  // counters beside the refills of two pools and an offer's tag bits, and
  // later the refills of all four pools come back together. The first run
  // damages one bit of every word of the members and notes the refill and
  // tag-bit reads of each cycle. The second run sends the same operations and
  // damages two bits only in the words that reach the counters in its
  // busiest cycle, because every double error cuts its pool and would change
  // the reads that follow. Seed 191 gives nine corrected and eight
  // uncorrectable words in one cycle.
  struct CarryRun {
    const char* test;
    bool doubles;
  };
  const CarryRun carry_runs[] = {{"damaged_words_carried_corrected", false},
                                 {"damaged_words_carried_uncorrectable", true}};
  std::vector<unsigned> refill_reads;
  std::vector<unsigned> tag_reads;
  for (const CarryRun& run : carry_runs) {
    constexpr unsigned kTicks = 3;
    Bench bench;
    bench.reset();
    std::mt19937 rng(191);
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    // Take members below 256, whose tag bits sit in tile row 0
    std::vector<uint32_t> members;
    std::set<uint32_t> taken;
    while (members.size() < 80) {
      uint32_t id = rng() % 256;
      if (taken.insert(id).second) members.push_back(id);
    }
    for (uint32_t id : members) {
      if (ok) ok = bench.insert(id);
    }
    // Fill pool 3, then pool 1, then pool 2
    for (unsigned round = 0; round < 54 && ok; ++round) {
      unsigned pools = round < 20 ? 0xf : round < 37 ? 0xb : 0x7;
      for (unsigned pool = 0; pool < kPools && ok; ++pool) {
        if (!(pools >> pool & 1) || model.size(pool) == 0) continue;
        uint32_t head = model.contents(pool).front();
        if (model.referenced(head)) continue;
        model.set_referenced(head, true);
        ok = bench.send(kReference, head);
      }
      if (ok) ok = bench.tick(&why);
    }
    // Reference the heads that the ticks will meet, all of pool 0's
    for (unsigned pool = 0; pool < kPools && ok; ++pool) {
      auto contents = model.contents(pool);
      for (unsigned position = 0; position <= kTicks && position < contents.size() && ok;
           ++position) {
        uint32_t id = contents[position];
        if ((pool != 0 && rng() % 2) || model.referenced(id)) continue;
        model.set_referenced(id, true);
        ok = bench.send(kReference, id);
      }
    }
    if (ok) ok = bench.compare(&why);
    if (!ok) {
      report(run.test, false, "setup: " + why);
      continue;
    }
    // Remove a member deep inside each of two pools, so both links are used
    std::vector<uint32_t> removed;
    const unsigned first_pool = unsigned(rng() % kPools);
    const unsigned second_pool = unsigned(first_pool + 1 + rng() % (kPools - 1)) % kPools;
    for (unsigned pool : {first_pool, second_pool}) {
      auto contents = model.contents(pool);
      if (contents.size() > 8) removed.push_back(contents[5 + rng() % (contents.size() - 7)]);
    }
    std::printf("repl: %s with pools of %u, %u, %u, %u tags, %u ticks, then removing", run.test,
                model.size(0), model.size(1), model.size(2), model.size(3), kTicks);
    for (uint32_t id : removed) std::printf(" %u", id);
    std::printf("\n");
    if (!run.doubles) {
      for (uint32_t id : members) {
        for (char group : {'n', 'p', 's'}) bench.flip_word(group, id, 0x1);
        bench.flip_tag_bits(id, 0x1);
        bench.damaged_next_[id] = 1;
        bench.damaged_prev_[id] = 1;
        bench.damaged_state_[id] = 1;
        bench.damaged_tags_[id] = 1;
      }
    }
    bench.corrected_ = 0;
    bench.uncorrectable_ = 0;
    bench.damaged_reads_ = 0;
    bench.damaged_tag_reads_ = 0;
    // Pick the busiest cycle of the first run
    size_t busiest = 0;
    for (size_t index = 0; index + 1 < refill_reads.size(); ++index) {
      if (refill_reads[index] + tag_reads[index + 1] >
          refill_reads[busiest] + tag_reads[busiest + 1]) {
        busiest = index;
      }
    }
    // Watch the damaged words that reach the counters in each cycle
    auto* r = bench.root();
    const uint64_t start = bench.cycles_;
    unsigned peak = 0;
    unsigned injected = 0;
    bench.observer_ = [&]() {
      unsigned found = run.doubles ? r->ENGINE(uncorrectable) : r->ENGINE(corrected);
      peak = std::max(peak, found);
      const uint64_t now = bench.cycles_ - start;
      uint32_t next_grants = r->ENGINE(next_rd_grant) & 0xf;
      uint32_t state_grants = r->ENGINE(state_rd_grant) & 0xf;
      uint32_t tag_en = r->ENGINE(u_tags__DOT__read_en);
      uint32_t tag_addr = r->ENGINE(u_tags__DOT__read_addr);
      if (!run.doubles) {
        refill_reads.push_back(unsigned(__builtin_popcount(next_grants) +
                                        __builtin_popcount(state_grants)));
        tag_reads.push_back(unsigned(__builtin_popcount(tag_en)));
      } else if (now == busiest) {
        for (unsigned pool = 0; pool < kPools; ++pool) {
          uint32_t next_id = uint32_t(r->ENGINE(next_rd_id) >> (pool * kIdBits)) & kIdMask;
          uint32_t state_id = uint32_t(r->ENGINE(state_rd_id) >> (pool * kIdBits)) & kIdMask;
          if (next_grants >> pool & 1) {
            bench.flip_word('n', next_id, 0x3);
            bench.damaged_next_[next_id] = 1;
            ++injected;
          }
          if (state_grants >> pool & 1) {
            bench.flip_word('s', state_id, 0x3);
            bench.damaged_state_[state_id] = 1;
            ++injected;
          }
        }
      } else if (now == busiest + 1) {
        // Tag bits read one cycle after the refills reach the counters with them
        for (unsigned half = 0; half < 2; ++half) {
          if (!(tag_en >> half & 1)) continue;
          uint32_t id = (tag_addr >> (half * (kIdBits - 1)) & ((1u << (kIdBits - 1)) - 1)) << 1 | half;
          bench.flip_tag_bits(id, 0x3);
          bench.damaged_tags_[id] = 1;
          ++injected;
        }
      }
    };
    // Send the ticks and removals back to back
    for (unsigned index = 0; index < kTicks + removed.size() && ok; ++index) {
      bool tick = index < kTicks;
      if (tick) {
        std::vector<uint32_t> moved;
        model.tick(moved);
      } else {
        model.remove(removed[index - kTicks]);
      }
      bench.dut_->op = bench.op_word(tick ? kTick : kRemove, tick ? 0 : removed[index - kTicks]);
      bench.dut_->op_valid = 1;
      unsigned before = bench.ops_accepted_;
      for (unsigned wait = 0; wait < 100 && bench.ops_accepted_ == before; ++wait) bench.cycle();
      if (bench.ops_accepted_ == before) ok = false, why = "operation not taken";
    }
    bench.dut_->op_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    for (int i = 0; i < 8; ++i) bench.cycle();
    bench.observer_ = nullptr;
    uint64_t read = bench.damaged_reads_ + bench.damaged_tag_reads_ + injected;
    uint64_t counted = run.doubles ? bench.uncorrectable_ : bench.corrected_;
    uint64_t other = run.doubles ? bench.corrected_ : bench.uncorrectable_;
    if (run.doubles) {
      std::printf("repl: %s, two bits damaged in %u words read around cycle %zu\n", run.test,
                  injected, busiest);
    }
    std::printf("repl: %s, %llu damaged words read, at most %u in one cycle, %llu counted\n",
                run.test, (unsigned long long)read, peak, (unsigned long long)counted);
    if (ok && peak <= 7) {
      ok = false, why = "at most " + std::to_string(peak) + " damaged words in one cycle";
    }
    if (ok && (counted != read || other != 0)) {
      ok = false, why = "counted " + std::to_string(counted) + " of " + std::to_string(read) +
                        " damaged words and " + std::to_string(other) + " of the other kind";
    }
    if (ok && !run.doubles) ok = bench.compare(&why);
    report(run.test, ok, why);
  }

  // Power-up values of the carry registers never reach the counters: after
  // the four cycles of reset, with no damaged word read, no counter may step.
  // The first bench starts both registers at 40, which a reset that failed
  // to clear them could not drain in four cycles of at most seven, whatever
  // the random sums of the first cycle add. The second bench keeps the
  // random power-up values, which are the same in every bench of one run.
  {
    std::string why;
    bool ok = true;
    for (unsigned start = 0; start < 2; ++start) {
      Bench bench;
      auto* r = bench.root();
      if (start == 0) {
        r->ENGINE(corrected_owed_q) = 40;
        r->ENGINE(uncorrectable_owed_q) = 40;
      }
      std::printf("repl: carry_reset, carry registers %u and %u before the reset\n",
                  unsigned(r->ENGINE(corrected_owed_q)), unsigned(r->ENGINE(uncorrectable_owed_q)));
      uint64_t corrected = 0;
      uint64_t uncorrectable = 0;
      bench.observer_ = [&]() {
        if (!bench.dut_->rst_n) return;
        corrected += bench.counter(kCorrectedCounter);
        uncorrectable += bench.counter(kUncorrectableCounter);
      };
      bench.reset();
      for (int i = 0; i < 16; ++i) bench.cycle();
      bench.observer_ = nullptr;
      std::string bench_why;
      if (corrected != 0 || uncorrectable != 0) {
        bench_why = "bench " + std::to_string(start) + " counted " + std::to_string(corrected) +
                    " corrected and " + std::to_string(uncorrectable) + " uncorrectable words";
      } else if (!bench.idle()) {
        bench_why = "bench " + std::to_string(start) + " not idle";
      }
      if (!bench_why.empty()) {
        why += (ok ? "" : ", ") + bench_why;
        ok = false;
      }
    }
    report("carry_reset", ok, why);
  }

  // A double error in a next link that a refill reads ends the pool at its
  // last good member. The members behind the break are in no pool, so their
  // set-local eviction, replacement and reference leave the pool alone.
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    std::mt19937 rng(41);
    for (uint32_t id = 0; id < 20 && ok; ++id) ok = bench.insert(id);
    if (!ok) why = "setup";
    std::printf("repl: damaged_link_lost_members, next link of tag 2 damaged\n");
    bench.flip_word('n', 2, 0x3);
    bench.uncorrectable_ = 0;
    bench.logged_.clear();
    // Evict the head, so the refill reads the damaged link behind tag 2
    bench.model_.remove(0);
    if (ok) ok = bench.send(kRemove, 0);
    std::vector<uint32_t> lost;
    for (uint32_t id = 3; id < 20; ++id) lost.push_back(id);
    bench.lose(lost);
    if (ok) ok = bench.compare(&why) && bench.damage_reported(1, {2}, &why);
    if (ok) ok = bench.send(kRemove, 10) && bench.compare(&why);
    if (ok && bench.state_[10] != 0) ok = false, why = "state of evicted tag 10 names a pool";
    bench.model_.insert_tail(11, 0);
    if (ok) ok = bench.send(kReplace, 11) && bench.compare(&why);
    if (ok) ok = bench.send(kReference, 12) && bench.compare(&why);
    if (ok) ok = bench.send(kRemove, 19) && bench.compare(&why);
    for (unsigned step = 0; step < 400 && ok; ++step) {
      ok = random_step(bench, rng, 10, &why) && bench.compare(&why);
      if (!ok) why = "step " + std::to_string(step) + ": " + why;
    }
    if (!ok && why.empty()) why = "operation not finished";
    report("damaged_link_lost_members", ok, why);
  }

  // A removal whose own words are damaged ends the pool before the removed
  // tag, so the tag is listed once when it is installed again
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    std::mt19937 rng(43);
    for (uint32_t id = 0; id < 20 && ok; ++id) ok = bench.insert(id);
    if (!ok) why = "setup";
    bench.uncorrectable_ = 0;
    bench.logged_.clear();
    // Next link of a member behind the lookahead
    std::printf("repl: damaged_removal, next link of tag 8 damaged\n");
    bench.flip_word('n', 8, 0x3);
    std::vector<uint32_t> lost = {8};
    for (uint32_t id = 3; id < 20; ++id) lost.push_back(id);
    bench.lose(lost);
    if (ok) ok = bench.send(kRemove, 8) && bench.compare(&why);
    if (ok) ok = bench.damage_reported(1, {8}, &why);
    bench.model_.insert_tail(8, 0);
    if (ok) ok = bench.send(kInsert, 8) && bench.compare(&why);
    // Previous link of the second member of the lookahead
    std::printf("repl: damaged_removal, previous link of tag 1 damaged\n");
    for (uint32_t id = 30; id < 36 && ok; ++id) ok = bench.insert(id);
    bench.flip_word('p', 1, 0x3);
    bench.lose({1, 2, 8, 30, 31, 32, 33, 34, 35});
    if (ok) ok = bench.send(kRemove, 1) && bench.compare(&why);
    if (ok) ok = bench.damage_reported(1, {1}, &why);
    bench.model_.insert_tail(1, 0);
    if (ok) ok = bench.send(kReplace, 1) && bench.compare(&why);
    // State word, whose pool is unknown: every pool ends at its lookahead
    std::printf("repl: damaged_removal, state word of tag 50 damaged\n");
    for (uint32_t id = 40; id < 60 && ok; ++id) ok = bench.insert(id);
    bench.flip_word('s', 50, 0x3);
    lost.clear();
    for (uint32_t id = 41; id < 60; ++id) lost.push_back(id);
    bench.lose(lost);
    if (ok) ok = bench.send(kRemove, 50) && bench.compare(&why);
    if (ok) ok = bench.damage_reported(1, {50}, &why);
    bench.model_.insert_tail(50, 0);
    if (ok) ok = bench.send(kInsert, 50) && bench.compare(&why);
    for (unsigned step = 0; step < 400 && ok; ++step) {
      ok = random_step(bench, rng, 10, &why) && bench.compare(&why);
      if (!ok) why = "step " + std::to_string(step) + ": " + why;
    }
    if (!ok && why.empty()) why = "operation not finished";
    report("damaged_removal", ok, why);
  }

  // Damaged words of different tags found in one cycle: the next links that
  // the refills of pools 1 and 2 read after a tick, with the tag bits of the
  // tick's offers, then the state words that the refills read next, found
  // while the control unit takes no report. Every word makes a kind 10 entry
  // with its own tag ID.
  struct OwnIdsRun {
    const char* test;
    const char* name;
    char group;
    unsigned position;
    bool tag_bits;
    bool held;
  };
  const OwnIdsRun own_ids_runs[] = {
      {"damaged_next_links_own_ids", "next links", 'n', 2, true, false},
      {"damaged_state_words_own_ids", "state words", 's', 3, false, true}};
  for (const OwnIdsRun& run : own_ids_runs) {
    std::string why;
    bool ok = true;
    do {
      Bench bench;
      bench.reset();
      auto& model = bench.model_;
      for (uint32_t id = 0; id < 64 && ok; ++id) ok = bench.insert(id);
      // Move tags up to pool 3 by referencing every head before each tick,
      // then fill pools 1 and 2 from pools 0 and 3 by referencing the heads
      // of pools 0 and 1 only, until the words that the refills of pools 1
      // and 2 read together sit in two banks
      auto spread = [&]() {
        if (model.size(1) <= run.position || model.size(2) <= run.position) return false;
        uint32_t first = model.contents(1)[run.position];
        uint32_t second = model.contents(2)[run.position];
        return (first & 3) != (second & 3);
      };
      for (int round = 0; ok && (round < 48 || !spread()) && round < 80; ++round) {
        for (unsigned pool = 0; pool < (round < 40 ? 4u : 2u) && ok; ++pool) {
          if (model.size(pool) == 0) continue;
          uint32_t head = model.contents(pool).front();
          model.set_referenced(head, true);
          ok = bench.send(kReference, head);
        }
        if (ok) ok = bench.tick(&why);
      }
      if (ok) ok = bench.compare(&why);
      if (ok && !spread()) {
        ok = false, why = "no two banks, pools of";
        for (unsigned pool = 0; pool < kPools; ++pool) why += " " + std::to_string(model.size(pool));
        for (unsigned pool = 1; pool < 3; ++pool) {
          why += " |";
          for (uint32_t id : model.contents(pool)) why += " " + std::to_string(id);
        }
      }
      if (!ok) {
        why = "setup: " + why;
        break;
      }
      std::vector<uint32_t> words = {model.contents(1)[run.position],
                                     model.contents(2)[run.position]};
      std::vector<uint32_t> want = words;
      for (uint32_t id : words) {
        bench.flip_word(run.group, id, 0x3);
        (run.group == 'n' ? bench.damaged_next_ : bench.damaged_state_)[id] = 1;
      }
      std::string named = std::string(run.name) + " of tags " + std::to_string(words[0]) +
                          " and " + std::to_string(words[1]);
      if (run.tag_bits) {
        for (unsigned pool = 1; pool < 3; ++pool) {
          uint32_t head = model.contents(pool).front();
          bench.flip_tag_bits(head, 0x3);
          want.push_back(head);
          named += ", tag bits of " + std::to_string(head);
        }
      }
      std::printf("repl: %s, %s%s\n", run.test, named.c_str(),
                  run.held ? ", reports held" : "");
      bench.uncorrectable_ = 0;
      bench.logged_.clear();
      bench.logged_kinds_.clear();
      bool together = false;
      bench.observer_ = [&]() {
        auto& now = bench.damaged_now_;
        if (std::count(now.begin(), now.end(), words[0]) &&
            std::count(now.begin(), now.end(), words[1])) {
          together = true;
        }
      };
      // The tick demotes the unreferenced heads of pools 1 and 2 in one
      // cycle, so both pools refill together
      std::vector<uint32_t> moved;
      model.tick(moved);
      bench.offers_.clear();
      if (run.held) bench.dut_->errlog_ready = 0;
      bench.dut_->op = bench.op_word(kTick, 0);
      bench.dut_->op_valid = 1;
      unsigned before = bench.ops_accepted_;
      for (unsigned wait = 0; wait < 1000 && bench.ops_accepted_ == before; ++wait) bench.cycle();
      bench.dut_->op_valid = 0;
      for (int wait = 0; wait < 64; ++wait) bench.cycle();
      bench.dut_->errlog_ready = 1;
      if (bench.ops_accepted_ == before || !bench.wait_idle()) {
        ok = false, why = "tick not finished";
        break;
      }
      for (int wait = 0; wait < 8; ++wait) bench.cycle();
      bench.observer_ = nullptr;
      std::vector<uint32_t> offered;
      for (const auto& offer : bench.offers_) offered.push_back(offer.id);
      if (offered != moved) {
        ok = false, why = "offers differ from the model's tick";
        break;
      }
      if (!together) {
        ok = false, why = "damaged words not read in one cycle";
        break;
      }
      std::string logged;
      for (size_t i = 0; i < bench.logged_.size(); ++i) {
        logged += " " + std::to_string(bench.logged_kinds_[i]) + ":" +
                  std::to_string(bench.logged_[i]);
      }
      std::printf("repl: %s, %llu counted, entries (kind:tag ID)%s\n", run.test,
                  (unsigned long long)bench.uncorrectable_, logged.c_str());
      std::sort(bench.logged_.begin(), bench.logged_.end());
      std::sort(want.begin(), want.end());
      if (bench.uncorrectable_ != want.size() ||
          std::count(bench.logged_kinds_.begin(), bench.logged_kinds_.end(), 10u) !=
              long(bench.logged_kinds_.size()) ||
          bench.logged_ != want) {
        ok = false, why = std::string(run.name) + ": counted " +
                          std::to_string(bench.uncorrectable_) + " and logged" + logged;
        break;
      }
      // Each pool ends at its last good member: behind a damaged next link,
      // or before a damaged state word
      for (unsigned pool = 1; pool < 3; ++pool) {
        auto members = model.contents(pool);
        auto at = std::find(members.begin(), members.end(), words[pool - 1]);
        if (at == members.end()) {
          ok = false, why = "damaged tag left its pool in the model";
          break;
        }
        bench.lose(std::vector<uint32_t>(at + (run.group == 'n' ? 1 : 0), members.end()));
      }
      if (ok && !bench.compare(&why)) ok = false, why = std::string(run.name) + ": " + why;
    } while (false);
    report(run.test, ok, why);
  }

  // A member lost behind a cut keeps its previous link, and with it the
  // generation of the cut. After 16 or more further cuts of its pool, its
  // removal must still leave the pool count and the live members alone, also
  // the live members that its stale links name.
  for (unsigned kind : {kRemove, kReplace}) {
    const std::string name =
        std::string("generation_wrap_") + (kind == kRemove ? "remove" : "replace");
    constexpr unsigned kCuts = 16;
    constexpr uint32_t kLost = 10;
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    auto cut_at = [&](uint32_t tail) {
      // Damage the state word of the tail and evict it, which cuts every pool
      model.remove(tail);
      bench.flip_word('s', tail, 0x3);
      if (ok) ok = bench.send(kRemove, tail) && bench.compare(&why);
      if (ok) ok = bench.damage_reported(1, {tail}, &why);
    };
    for (uint32_t id = 0; id < 20 && ok; ++id) ok = bench.insert(id);
    if (!ok) why = "setup";
    bench.uncorrectable_ = 0;
    bench.logged_.clear();
    // Cut 1 keeps tags 0 to 2 and loses 3 to 18, whose links stay as they were
    std::vector<uint32_t> lost;
    for (uint32_t id = 3; id < 19; ++id) lost.push_back(id);
    bench.lose(lost);
    cut_at(19);
    const uint32_t stale_prev = bench.prev_[kLost] & kIdMask;
    const uint32_t stale_next = bench.next_[kLost];
    std::printf("repl: %s, tag %u lost behind cut 1 with links to %u and %u\n", name.c_str(),
                kLost, stale_prev, stale_next);
    // Evict the lost neighbours and make them live members of pool 0 in the
    // other order, inside the lookahead so that later cuts keep them
    if (ok) ok = bench.send(kRemove, stale_prev) && bench.send(kRemove, stale_next);
    for (uint32_t id : {0u, 1u}) {
      model.remove(id);
      if (ok) ok = bench.send(kRemove, id);
    }
    if (ok) ok = bench.insert(stale_next) && bench.insert(stale_prev) && bench.compare(&why);
    for (unsigned cut = 2; cut <= kCuts && ok; ++cut) {
      const uint32_t tail = 100 + cut;
      if (ok) ok = bench.insert(tail);
      cut_at(tail);
      if (ok && cut % 4 == 0) {
        std::printf("repl: %s, %u cuts, generation %u\n", name.c_str(), cut,
                    bench.list_field(0, kListGeneration, kGenerationBits));
      }
    }
    if (!ok && why.empty()) why = "operation not finished";
    // Remove or replace the lost tag
    const uint32_t count = bench.list_field(0, kListCount, kCountBits);
    const uint32_t next_before = bench.next_[stale_prev];
    const uint32_t prev_before = bench.prev_[stale_next];
    if (kind == kReplace) model.insert_tail(kLost, 0);
    if (ok) ok = bench.send(kind, kLost);
    if (!ok && why.empty()) why = "lost tag's operation not finished";
    const uint32_t count_after = bench.list_field(0, kListCount, kCountBits);
    std::printf("repl: %s, pool 0 holds %u tags before and %u after\n", name.c_str(), count,
                count_after);
    if (ok && count_after != count + (kind == kReplace ? 1 : 0)) {
      ok = false, why = "pool 0 count changed from " + std::to_string(count) + " to " +
                        std::to_string(count_after);
    }
    // A replacement appends the tag behind the tail, which is tag 9
    const uint32_t next_want = kind == kReplace ? kLost : next_before;
    if (ok && (bench.next_[stale_prev] != next_want || bench.prev_[stale_next] != prev_before)) {
      ok = false, why = "links of the live members " + std::to_string(stale_prev) + " and " +
                        std::to_string(stale_next) + " rewritten";
    }
    if (ok) ok = bench.compare(&why);
    report(name, ok, why);
  }

  // A removal with a damaged previous link sent right behind a tick that
  // moves the head, so the refill that reads the link to the removed tag can
  // still be in flight: the removal must wait for it and cut the pool before
  // the tag
  for (unsigned attempt = 0; attempt < 12; ++attempt) {
    const unsigned gap = attempt / 2;
    const unsigned kind = attempt % 2 ? kReplace : kRemove;
    const std::string name = std::string("damaged_removal_refill_") +
                             (kind == kRemove ? "remove_" : "replace_") + std::to_string(gap);
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    for (uint32_t id = 0; id < 20 && ok; ++id) ok = bench.insert(id);
    model.set_referenced(0, true);
    if (ok) ok = bench.send(kReference, 0);
    if (!ok) why = "setup";
    bench.flip_word('p', 3, 0x3);
    std::vector<uint32_t> moved;
    model.tick(moved);
    std::vector<uint32_t> lost = {3};
    for (uint32_t id = 4; id < 20; ++id) lost.push_back(id);
    bench.lose(lost);
    if (kind == kReplace) model.insert_tail(3, 0);
    const unsigned kinds[] = {kTick, kind};
    for (unsigned index = 0; index < 2 && ok; ++index) {
      if (index == 1) {
        for (unsigned wait = 0; wait < gap; ++wait) bench.cycle();
      }
      bench.dut_->op = bench.op_word(kinds[index], 3);
      bench.dut_->op_valid = 1;
      unsigned before = bench.ops_accepted_;
      for (unsigned i = 0; i < 100 && bench.ops_accepted_ == before; ++i) bench.cycle();
      bench.dut_->op_valid = 0;
      if (bench.ops_accepted_ == before) ok = false, why = "operation not taken";
    }
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    if (ok) ok = bench.compare(&why);
    report(name, ok, why);
  }

  // A removal of a member behind the lookahead sent right behind a tick whose
  // refill reads a damaged next link of tag 2 or state word of tag 3, so
  // that the cut and the removal can come in one cycle. A cut in the cycle
  // of the removal or before it loses the member, and the removal must then
  // leave the cut pool alone.
  for (unsigned attempt = 0; attempt < 32; ++attempt) {
    const unsigned gap = attempt / 2 % 8;
    const unsigned kind = attempt % 2 ? kReplace : kRemove;
    const bool state_word = attempt >= 16;
    const std::string name = std::string("cut_beside_removal_") +
                             (state_word ? "state_" : "next_") +
                             (kind == kRemove ? "remove_" : "replace_") + std::to_string(gap);
    constexpr uint32_t kDeep = 10;
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    for (uint32_t id = 0; id < 20 && ok; ++id) ok = bench.insert(id);
    model.set_referenced(0, true);
    if (ok) ok = bench.send(kReference, 0);
    if (!ok) why = "setup";
    if (state_word) bench.flip_word('s', 3, 0x3);
    else bench.flip_word('n', 2, 0x3);
    std::vector<uint32_t> moved;
    model.tick(moved);
    const unsigned kinds[] = {kTick, kind};
    uint64_t removal_cycle = 0;
    uint64_t cut_cycle = 0;
    auto* r = bench.root();
    bench.observer_ = [&]() {
      if (r->ENGINE(u_lists__DOT__slow_apply)) removal_cycle = bench.cycles_;
      if (r->ENGINE(u_lists__DOT__cut) & 1) cut_cycle = bench.cycles_;
    };
    for (unsigned index = 0; index < 2 && ok; ++index) {
      if (index == 1) {
        for (unsigned wait = 0; wait < gap; ++wait) bench.cycle();
      }
      bench.dut_->op = bench.op_word(kinds[index], kDeep);
      bench.dut_->op_valid = 1;
      unsigned before = bench.ops_accepted_;
      for (unsigned i = 0; i < 100 && bench.ops_accepted_ == before; ++i) bench.cycle();
      bench.dut_->op_valid = 0;
      if (bench.ops_accepted_ == before) ok = false, why = "operation not taken";
    }
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    bench.observer_ = nullptr;
    std::printf("repl: %s, cut in cycle %lld of the removal\n", name.c_str(),
                (long long)(cut_cycle - removal_cycle));
    // Follow the design's order of the two in the model
    std::vector<uint32_t> lost;
    for (uint32_t id = 3; id < 20; ++id) lost.push_back(id);
    if (cut_cycle > removal_cycle) {
      model.remove(kDeep);
      if (kind == kReplace) model.insert_tail(kDeep, 0);
      bench.lose(lost);
    } else {
      bench.lose(lost);
      if (kind == kReplace) model.insert_tail(kDeep, 0);
    }
    if (ok) ok = bench.compare(&why);
    report(name, ok, why);
  }

  // References back to back, as a stream of hits sends them, each setting the
  // bit in the state word and in the look-ahead. They must take under half the
  // four cycles of an operation that reads its links, a reference to a word
  // whose write still waits being held back until it is written.
  {
    constexpr unsigned kRefs = 1000;
    constexpr uint32_t kMembers = 300;
    Bench bench;
    bench.reset();
    std::mt19937 rng(31);
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    for (uint32_t id = 0; id < kMembers && ok; ++id) ok = bench.insert(id);
    if (!ok) why = "setup";
    bool accepted = false;
    std::string stream_why;
    auto* r = bench.root();
    bench.observer_ = [&]() {
      accepted = bench.dut_->op_valid && bench.dut_->op_ready;
      if (r->ENGINE(u_seq__DOT__pop)) {
        if (r->ENGINE(u_seq__DOT__front_kind) != kReference) stream_why = "unexpected operation";
        model.set_referenced(r->ENGINE(u_seq__DOT__front_id), true);
      }
    };
    uint64_t start = bench.cycles_;
    unsigned sent = 0;
    bool holding = false;
    while (ok && sent < kRefs && bench.cycles_ < start + 20ull * kRefs) {
      // Reference the pool heads now and then, so the look-ahead takes bits
      if (!holding) {
        uint32_t id = uint32_t(rng() % kMembers);
        if (rng() % 4 == 0) id = model.contents(0)[rng() % 3];
        bench.dut_->op = bench.op_word(kReference, id);
      }
      holding = true;
      bench.dut_->op_valid = 1;
      bench.cycle();
      if (accepted) holding = false, ++sent;
    }
    bench.dut_->op_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle";
    uint64_t cycles = bench.cycles_ - start;
    bench.observer_ = nullptr;
    if (ok && !stream_why.empty()) ok = false, why = stream_why;
    if (ok && sent != kRefs) ok = false, why = "references not taken";
    if (ok) ok = bench.compare(&why);
    double rate = double(cycles) / kRefs;
    std::printf("repl: %u references in %llu cycles, %.2f cycles each (limit 2.0)\n", kRefs,
                (unsigned long long)cycles, rate);
    report("reference_stream", ok && rate < 2.0, ok ? "measured " + std::to_string(rate) : why);
  }

  // Every kind of operation back to back in random order, with victim
  // searches, so removals, replacements and references overlap ticks,
  // refills and each other; the model follows the order in which the engine
  // takes the operations
  for (unsigned seed : {51u, 52u, 53u}) {
    constexpr unsigned kOps = 6000;
    constexpr uint32_t kMembers = 600;
    const std::string name = "stream_mixed_" + std::to_string(seed);
    Bench bench;
    bench.reset();
    std::mt19937 rng(seed);
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    std::printf("repl: %s, %u operations\n", name.c_str(), kOps);
    for (uint32_t id = 0; id < kMembers && ok; ++id) ok = bench.insert(id);
    if (!ok) why = "setup";
    uint32_t fresh = kMembers;
    std::deque<std::pair<unsigned, uint32_t>> stream;
    std::deque<int64_t> expected_victims;
    std::string stream_why;
    bool accepted = false;
    bool reclaim_done = false;
    unsigned victims = 0;
    unsigned taken_back = 0;
    auto* r = bench.root();
    auto pending_erase = [&](uint32_t id) {
      for (auto it = bench.pending_.begin(); it != bench.pending_.end(); ++it) {
        if (it->first == id) {
          bench.pending_.erase(it);
          return true;
        }
      }
      return false;
    };
    bench.observer_ = [&]() {
      auto* dut = bench.dut_.get();
      accepted = dut->op_valid && dut->op_ready;
      reclaim_done = dut->reclaim_valid && dut->reclaim_ready;
      if (r->ENGINE(u_seq__DOT__start_tick)) {
        std::vector<uint32_t> moved;
        model.tick(moved);
      }
      if (r->ENGINE(u_seq__DOT__search_start)) {
        std::vector<uint32_t> moved;
        auto picked = model.pick_victim([](uint32_t) { return false; }, moved);
        expected_victims.push_back(picked ? int64_t(*picked) : -1);
      }
      if (dut->victim_valid && dut->victim_ready) {
        uint32_t got = victim_id(dut->victim);
        while (!expected_victims.empty() && expected_victims.front() < 0) {
          expected_victims.pop_front();
        }
        if (expected_victims.empty() || expected_victims.front() != int64_t(got)) {
          stream_why = "victim " + std::to_string(got) + " not the model's";
        } else {
          expected_victims.pop_front();
        }
        bench.pending_.push_back({got, victim_pool(dut->victim)});
        ++victims;
      }
      if (r->ENGINE(u_seq__DOT__pop)) {
        unsigned kind = r->ENGINE(u_seq__DOT__front_kind);
        uint32_t id = r->ENGINE(u_seq__DOT__front_id);
        bool pending = pending_erase(id);
        // A victim not handed on yet is taken back by its tag's removal
        if (!pending && (kind == kRemove || kind == kReplace)) {
          auto it = std::find(expected_victims.begin(), expected_victims.end(), int64_t(id));
          if (it != expected_victims.end()) expected_victims.erase(it), ++taken_back;
        }
        if (kind == kInsert) {
          model.insert_tail(id, 0);
        } else if (kind == kRemove) {
          model.remove(id);
        } else if (kind == kReplace) {
          model.remove(id);
          model.insert_tail(id, 0);
        } else if (kind == kReference) {
          if (pending) bench.pending_.push_back({id, 0});
          else if (model.member(id)) model.set_referenced(id, true);
        } else {
          stream_why = "unexpected operation kind " + std::to_string(kind);
        }
      }
    };
    // Draw the operations as they are sent. A removal or replacement can
    // reach the engine after a search has picked its tag, and then takes the
    // victim back if it has not been handed on yet.
    auto draw = [&]() -> std::pair<unsigned, uint32_t> {
      unsigned choice = rng() % 100;
      uint32_t member = bench.random_member(rng);
      if (choice < 25) return {kTick, 0};
      if (choice < 40 || member == Pools::kNone) return {kInsert, fresh++};
      if (choice < 52) return {kRemove, member};
      if (choice < 64) return {kReplace, member};
      if (choice < 70 && model.size(0) != 0) return {kReference, model.contents(0).front()};
      return {kReference, member};
    };
    uint64_t start = bench.cycles_;
    bool holding = false;
    bool reclaim_gap = false;
    bool asking = false;
    unsigned sent = 0;
    bench.dut_->victim_ready = 1;
    while (ok && stream_why.empty() && bench.cycles_ < start + 20ull * kOps) {
      auto* dut = bench.dut_.get();
      if (!holding && sent < kOps) {
        auto next = draw();
        dut->op = bench.op_word(next.first, next.second);
        holding = true;
      }
      dut->op_valid = holding;
      // Ask for a victim now and then while the pending table has room, and
      // hold the request until it is answered
      if (!asking && !reclaim_gap && sent < kOps && bench.pending_.size() < 6) {
        asking = rng() % 16 == 0;
      }
      dut->reclaim_valid = asking;
      bench.cycle();
      reclaim_gap = reclaim_done;
      if (reclaim_done) asking = false;
      if (accepted) holding = false, ++sent;
      // Evict a pending victim now and then, as the write stage does
      if (!holding && !bench.pending_.empty() && rng() % 4 == 0) {
        dut->op = bench.op_word(kRemove, bench.pending_.front().first);
        holding = true;
        --sent;
      }
      if (sent >= kOps && !holding && !asking) break;
    }
    bench.dut_->op_valid = 0;
    bench.dut_->reclaim_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle after the stream";
    bench.observer_ = nullptr;
    if (ok && !stream_why.empty()) ok = false, why = stream_why;
    if (ok && sent < kOps) ok = false, why = "stream not taken";
    if (ok) ok = bench.compare(&why);
    std::printf("repl: %s took %llu cycles with %u victims, %u taken back before handover\n",
                name.c_str(), (unsigned long long)(bench.cycles_ - start), victims, taken_back);
    report(name, ok, why);
  }

  // Streamed ticks and inserts with victim picks: the model follows the engine's
  // order of ticks, inserts and searches, and the rate must reach one pair per
  // four cycles, first with a victim every fourth pair, then with one per pair
  // and every victim found at the head of pool 0
  struct Stream {
    const char* name;
    unsigned pick_every;
    unsigned pool0_referenced;
  };
  const Stream streams[] = {{"stream", 4, 20}, {"stream_victims", 1, 0}};
  for (const Stream& run : streams) {
    constexpr unsigned kPairs = 1000;
    const unsigned kPickEvery = run.pick_every;
    constexpr double kCyclesPerPair = 4.0;
    const std::string name = run.name;
    std::printf("repl: %s with a victim every %u pairs\n", run.name, kPickEvery);
    Bench bench;
    bench.reset();
    std::mt19937 rng(11);
    std::string why;
    bool ok = true;
    auto& model = bench.model_;

    // Spread tags over the four pools with victim searches that promote
    // referenced heads, then leave unreferenced heads in pool 0
    std::printf("repl: stream setup\n");
    uint32_t fresh = 0;
    auto reference_pool = [&](unsigned pool, unsigned percent) {
      for (uint32_t id : model.contents(pool)) {
        if (!ok || rng() % 100 >= percent) continue;
        model.set_referenced(id, true);
        ok = bench.send(kReference, id);
        if (!ok) why = "setup reference";
      }
    };
    auto search_and_refuse = [&](unsigned searches) {
      for (unsigned i = 0; i < searches && ok; ++i) {
        ok = bench.search(&why);
        if (!ok || bench.pending_.empty()) continue;
        auto entry = bench.pending_.back();
        bench.pending_.pop_back();
        model.insert_tail(entry.first, entry.second);
        ok = bench.send(kRefused, entry.first);
        if (!ok) why = "setup refusal";
      }
    };
    for (; fresh < 2500 && ok; ++fresh) {
      model.insert_tail(fresh, 0);
      ok = bench.send(kInsert, fresh);
      if (!ok) why = "setup insert";
    }
    reference_pool(0, 100);
    search_and_refuse(100);
    reference_pool(1, 100);
    search_and_refuse(80);
    reference_pool(2, 100);
    search_and_refuse(60);
    for (unsigned p = 1; p < kPools; ++p) reference_pool(p, 50);
    for (uint32_t id : model.contents(0)) {
      if (!ok) break;
      model.remove(id);
      model.insert_tail(id, 0);
      ok = bench.send(kReplace, id);
      if (!ok) why = "setup replace";
    }
    reference_pool(0, run.pool0_referenced);
    if (ok) ok = bench.compare(&why);
    std::printf("repl: stream starts with pools of %u, %u, %u, %u tags\n", model.size(0),
                model.size(1), model.size(2), model.size(3));

    // Operations in order; victims are removed as soon as they arrive
    std::deque<std::pair<unsigned, uint32_t>> stream;
    for (unsigned i = 0; i < kPairs; ++i) {
      stream.push_back({kTick, 0});
      stream.push_back({kInsert, fresh++});
    }
    std::deque<std::pair<unsigned, uint32_t>> evictions;
    std::deque<int64_t> expected_victims;
    unsigned pairs_sent = 0;
    unsigned picks_started = 0;
    unsigned picks_found = 0;
    unsigned moves = 0;
    uint64_t ticks_done = 0;
    std::string stream_why;
    unsigned list_changes = 0;
    std::vector<uint64_t> pair_cycles;
    bool accepted = false;
    bool reclaim_done = false;
    auto* r = bench.root();
    bench.observer_ = [&]() {
      auto* dut = bench.dut_.get();
      accepted = dut->op_valid && dut->op_ready;
      reclaim_done = dut->reclaim_valid && dut->reclaim_ready;
      uint64_t changes = r->ENGINE(change);
      list_changes += unsigned(changes >> 19 & 1) + unsigned(changes >> 39 & 1);
      if (r->ENGINE(u_seq__DOT__search_start)) {
        std::vector<uint32_t> moved;
        auto picked = model.pick_victim([](uint32_t) { return false; }, moved);
        expected_victims.push_back(picked ? int64_t(*picked) : -1);
        ++picks_started;
      }
      if (r->ENGINE(u_seq__DOT__start_tick)) {
        std::vector<uint32_t> moved;
        model.tick(moved);
        moves += unsigned(moved.size());
        ++ticks_done;
      }
      if (r->ENGINE(u_seq__DOT__pop)) {
        unsigned kind = r->ENGINE(u_seq__DOT__front_kind);
        uint32_t id = r->ENGINE(u_seq__DOT__front_id);
        if (kind == kInsert) {
          model.insert_tail(id, 0);
        } else if (kind == kRemove) {
          auto it = bench.pending_.begin();
          while (it != bench.pending_.end() && it->first != id) ++it;
          if (it == bench.pending_.end()) stream_why = "removal of a tag that is not pending";
          else bench.pending_.erase(it);
        } else {
          stream_why = "unexpected operation kind " + std::to_string(kind);
        }
      }
      if (dut->victim_valid && dut->victim_ready) {
        uint32_t got = victim_id(dut->victim);
        unsigned pool = victim_pool(dut->victim);
        if (victim_tag(dut->victim) != bench.tags_[got]) {
          stream_why = "victim " + std::to_string(got) + " carries the wrong tag bits";
        }
        while (!expected_victims.empty() && expected_victims.front() < 0) {
          expected_victims.pop_front();
        }
        if (expected_victims.empty() || expected_victims.front() != int64_t(got)) {
          stream_why = "victim " + std::to_string(got) + " not the model's";
        } else {
          expected_victims.pop_front();
        }
        bench.pending_.push_back({got, pool});
        evictions.push_back({kRemove, got});
        ++picks_found;
      }
    };

    // Drive the operations as fast as they are taken
    uint64_t start = bench.cycles_;
    uint64_t limit = start + 40ull * kPairs;
    // Victims owed to the stream, asked for one at a time with a cycle between
    // requests, as the allocator does
    unsigned owed = 0;
    bool reclaim_gap = false;
    bool holding = false;
    bool from_evictions = false;
    bench.dut_->victim_ready = 1;
    while (ok && stream_why.empty() && bench.cycles_ < limit) {
      auto* dut = bench.dut_.get();
      // Hold an offered operation until it is taken
      if (!holding) {
        from_evictions = !evictions.empty();
        holding = from_evictions || !stream.empty();
        if (holding) {
          auto next = from_evictions ? evictions.front() : stream.front();
          dut->op = bench.op_word(next.first, next.second);
        }
      }
      dut->op_valid = holding;
      dut->reclaim_valid = owed != 0 && !reclaim_gap;
      bench.cycle();
      reclaim_gap = reclaim_done;
      if (reclaim_done) --owed;
      if (accepted) {
        holding = false;
        if (from_evictions) {
          evictions.pop_front();
        } else {
          // Owe a victim after every pick_every pairs
          if (stream.front().first == kInsert) {
            ++pairs_sent;
            pair_cycles.push_back(bench.cycles_);
            if (pairs_sent % kPickEvery == 0) ++owed;
          }
          stream.pop_front();
        }
      }
      if (stream.empty() && evictions.empty() && owed == 0) {
        dut->op_valid = 0;
        dut->reclaim_valid = 0;
        if (bench.idle()) break;
      }
    }
    uint64_t cycles = bench.cycles_ - start;
    bench.dut_->op_valid = 0;
    bench.dut_->reclaim_valid = 0;
    if (ok && !stream_why.empty()) ok = false, why = stream_why;
    if (ok && (!stream.empty() || !bench.wait_idle())) ok = false, why = "stream did not finish";
    if (ok) ok = bench.compare(&why);
    if (ok && picks_found == 0) ok = false, why = "no victim was picked";
    bench.observer_ = nullptr;
    std::printf("repl: stream of %u tick+insert pairs, %u ticks, %u list changes, %u blocks "
                "changed pool, %u victims, %llu cycles\n",
                pairs_sent, unsigned(ticks_done), list_changes, moves, picks_found,
                (unsigned long long)cycles);
    std::printf("repl: stream ends with pools of %u, %u, %u, %u tags\n", model.size(0),
                model.size(1), model.size(2), model.size(3));
    report(name + "_model", ok, why);

    // The heaviest window of 100 pairs, while the upper pools still hold tags
    double window_rate = 0.0;
    for (size_t i = 100; i < pair_cycles.size(); i += 100) {
      window_rate = std::max(window_rate, double(pair_cycles[i] - pair_cycles[i - 100]) / 100.0);
    }
    std::printf("repl: slowest window of 100 pairs took %.2f cycles per pair\n", window_rate);
    double rate = double(cycles) / double(kPairs);
    std::printf("repl: %.2f cycles per tick+insert pair (limit %.1f), %llu tick backlog steps, "
                "%llu offers dropped\n",
                rate, kCyclesPerPair, (unsigned long long)bench.backlog_steps_,
                (unsigned long long)bench.dropped_offers_);
    report(name + "_rate", ok && pairs_sent == kPairs && rate <= kCyclesPerPair,
           "measured " + std::to_string(rate) + " cycles per pair");
  }

  // Ticks, replacements and references on the tags of one bank, back to
  // back. The state reads keep the bank busy, so its write queue drains
  // slowly while the references write their referenced bits. No write may be
  // lost, and the group's checker stops the run on a queue past its depth.
  for (unsigned seed : {29u, 30u, 31u}) {
    constexpr unsigned kRounds = 5000;
    constexpr uint32_t kMembers = 512;
    constexpr unsigned kBank = 0;
    const std::string name = "reference_write_queue_" + std::to_string(seed);
    Bench bench;
    bench.reset();
    std::mt19937 rng(seed);
    std::string why;
    bool ok = true;
    auto& model = bench.model_;
    std::vector<uint32_t> members;
    std::printf("repl: %s setup\n", name.c_str());
    for (uint32_t index = 0; index < kMembers && ok; ++index) {
      members.push_back(4 * index + kBank);
      ok = bench.insert(members.back());
    }
    for (uint32_t index = 0; index < kMembers && ok; index += 3) {
      model.set_referenced(members[index], true);
      ok = bench.send(kReference, members[index]);
    }
    for (int i = 0; i < 100 && ok; ++i) ok = bench.tick(&why);
    if (!ok && why.empty()) why = "setup";
    std::deque<std::pair<unsigned, uint32_t>> stream;
    for (unsigned i = 0; i < kRounds; ++i) {
      stream.push_back({kTick, 0});
      stream.push_back({kReplace, members[rng() % kMembers]});
      stream.push_back({kReference, members[rng() % kMembers]});
      stream.push_back({kReference, members[rng() % kMembers]});
    }
    auto* r = bench.root();
    std::string stream_why;
    bool accepted = false;
    unsigned peak_fill = 0;
    bench.observer_ = [&]() {
      auto* dut = bench.dut_.get();
      accepted = dut->op_valid && dut->op_ready;
      uint32_t fills = r->ENGINE(u_state__DOT__fill_q);
      for (unsigned bank = 0; bank < 4; ++bank) {
        peak_fill = std::max(peak_fill, unsigned(fills >> (4 * bank) & 15));
      }
      if (r->ENGINE(u_seq__DOT__start_tick)) {
        std::vector<uint32_t> moved;
        model.tick(moved);
      }
      if (r->ENGINE(u_seq__DOT__pop)) {
        unsigned kind = r->ENGINE(u_seq__DOT__front_kind);
        uint32_t id = r->ENGINE(u_seq__DOT__front_id);
        if (kind == kReplace) {
          model.remove(id);
          model.insert_tail(id, 0);
        } else if (kind == kReference) {
          model.set_referenced(id, true);
        } else {
          stream_why = "unexpected operation kind " + std::to_string(kind);
        }
      }
    };
    const uint64_t start = bench.cycles_;
    const uint64_t limit = start + 40ull * kRounds;
    bool holding = false;
    while (ok && stream_why.empty() && !stream.empty() && bench.cycles_ < limit) {
      // Reference a pool head every other time, so the ticks move blocks between pools
      if (!holding && stream.front().first == kReference && rng() % 2) {
        const unsigned pool = rng() % kPools;
        if (model.size(pool) != 0) stream.front().second = model.contents(pool).front();
      }
      if (!holding) bench.dut_->op = bench.op_word(stream.front().first, stream.front().second);
      holding = true;
      bench.dut_->op_valid = 1;
      bench.cycle();
      if (accepted) {
        holding = false;
        stream.pop_front();
      }
    }
    bench.dut_->op_valid = 0;
    if (ok && !bench.wait_idle()) ok = false, why = "engine not idle after the stream";
    bench.observer_ = nullptr;
    std::printf("repl: %u rounds in %llu cycles, state write queue peak %u\n", kRounds,
                (unsigned long long)(bench.cycles_ - start), peak_fill);
    if (ok && !stream_why.empty()) ok = false, why = stream_why;
    if (ok && !stream.empty()) ok = false, why = "stream not taken";
    if (ok) ok = bench.compare(&why);
    report(name, ok, why);
  }

  std::printf("repl: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
