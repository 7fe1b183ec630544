// Replacement engine unit test against the pool model

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vzf_repl.h"
#include "Vzf_repl___024root.h"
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
  unsigned pool;
};

class Bench {
 public:
  Bench() : dut_(new Vzf_repl), model_(kIds), next_(kIds, 0), prev_(kIds, 0), state_(kIds, 0) {}
  ~Bench() { dut_->final(); }

  Vzf_repl___024root* root() { return dut_->rootp; }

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

  // One clock, recording link writes, offers and victims at the edge
  void cycle() {
    dut_->clk = 0;
    dut_->eval();
    dut_->busy = busy_.count(uint32_t(dut_->busy_id)) ? 1 : 0;
    dut_->eval();
    auto* r = root();
    for (unsigned s = 0; s < 3; ++s) {
      if ((r->zf_repl__DOT__next_valid_q >> s & 1) && (r->zf_repl__DOT__next_grant >> s & 1) &&
          (r->zf_repl__DOT__next_write_q >> s & 1)) {
        next_[field(r->zf_repl__DOT__next_id_q, s)] = field(r->zf_repl__DOT__next_data_q, s);
      }
    }
    for (unsigned s = 0; s < 2; ++s) {
      if ((r->zf_repl__DOT__prev_valid_q >> s & 1) && (r->zf_repl__DOT__prev_grant >> s & 1) &&
          (r->zf_repl__DOT__prev_write_q >> s & 1)) {
        prev_[field(r->zf_repl__DOT__prev_id_q, s)] = field(r->zf_repl__DOT__prev_data_q, s);
      }
    }
    if ((r->zf_repl__DOT__state_valid_q & 1) && (r->zf_repl__DOT__state_grant & 1) &&
        (r->zf_repl__DOT__state_write_q & 1)) {
      state_[r->zf_repl__DOT__state_id_q & kIdMask] = r->zf_repl__DOT__state_data_q & 7;
    }
    if (dut_->offer_valid && dut_->offer_ready) {
      offers_.push_back({uint32_t(dut_->offer >> 2) & kIdMask, unsigned(dut_->offer & 3)});
    }
    victim_taken_ = dut_->victim_valid && dut_->victim_ready;
    ops_accepted_ += dut_->op_valid && dut_->op_ready;
    dut_->clk = 1;
    dut_->eval();
    ++cycles_;
  }

  static uint32_t field(uint64_t word, unsigned index) {
    return uint32_t(word >> (index * kIdBits)) & kIdMask;
  }

  bool idle() {
    auto* r = root();
    return r->zf_repl__DOT__state_q == 0 && !r->zf_repl__DOT__tick_active_q &&
           r->zf_repl__DOT__backlog_q == 0 && !r->zf_repl__DOT__search_active_q &&
           !dut_->offer_valid;
  }

  bool wait_idle(unsigned limit = 20000) {
    for (unsigned i = 0; i < limit; ++i) {
      if (idle()) return true;
      cycle();
    }
    return false;
  }

  // Send one operation and wait until it has been carried out
  bool send(unsigned kind, uint32_t id, unsigned pool = 0) {
    auto* r = root();
    (void)r;
    // op = {kind[2:0], tag_id, tag, pool}
    const unsigned tag_bits = 48 - 7 - 7;
    uint64_t op = (uint64_t(kind) << (kIdBits + tag_bits + 2)) |
                  (uint64_t(id) << (tag_bits + 2)) | pool;
    dut_->op = op;
    dut_->op_valid = 1;
    unsigned before = ops_accepted_;
    for (unsigned i = 0; i < 1000 && ops_accepted_ == before; ++i) cycle();
    dut_->op_valid = 0;
    if (ops_accepted_ == before) return false;
    return wait_idle();
  }

  // Compare the four lists, the flops and the link words with the model
  bool compare(std::string* why) {
    auto* r = root();
    uint64_t heads = r->zf_repl__DOT__head_q;
    uint64_t seconds = r->zf_repl__DOT__second_q;
    uint64_t thirds = r->zf_repl__DOT__third_q;
    uint64_t tails = r->zf_repl__DOT__tail_q;
    uint64_t counts = r->zf_repl__DOT__count_q;
    std::string model_why;
    if (!model_.check(&model_why)) {
      *why = "model: " + model_why;
      return false;
    }
    for (unsigned p = 0; p < kPools; ++p) {
      uint32_t count = uint32_t(counts >> (p * kCountBits)) & ((1u << kCountBits) - 1);
      std::vector<uint32_t> want = model_.contents(p);
      if (count != want.size()) {
        *why = "pool " + std::to_string(p) + " count " + std::to_string(count) + " want " +
               std::to_string(want.size());
        return false;
      }
      if (count == 0) continue;
      std::vector<uint32_t> got;
      uint32_t id = field(heads, p);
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
        if (i > 0 && prev_[got[i]] != got[i - 1]) {
          *why = "prev link of " + std::to_string(got[i]);
          return false;
        }
        unsigned state = state_[got[i]];
        if ((state >> 1) != p || (state & 1) != unsigned(model_.referenced(got[i]))) {
          *why = "state of " + std::to_string(got[i]);
          return false;
        }
      }
      if (count >= 2 && field(seconds, p) != want[1]) {
        *why = "second flop of pool " + std::to_string(p);
        return false;
      }
      if (count >= 3 && field(thirds, p) != want[2]) {
        *why = "third flop of pool " + std::to_string(p);
        return false;
      }
      if (field(tails, p) != want.back()) {
        *why = "tail flop of pool " + std::to_string(p);
        return false;
      }
    }
    // Pending table
    std::set<uint32_t> dut_pending;
    for (unsigned e = 0; e < kPending; ++e) {
      if (r->zf_repl__DOT__pending_valid_q >> e & 1) {
        dut_pending.insert(uint32_t(pending_word(e)));
      }
    }
    std::set<uint32_t> want_pending;
    for (auto& entry : pending_) want_pending.insert(entry.first);
    if (dut_pending != want_pending) {
      *why = "pending table differs";
      return false;
    }
    return true;
  }

  uint32_t pending_word(unsigned entry) {
    auto& words = root()->zf_repl__DOT__pending_id_q;
    unsigned bit = entry * kIdBits;
    uint64_t low = words[bit / 32];
    uint64_t high = (bit / 32 + 1 < 3) ? words[bit / 32 + 1] : 0;
    uint64_t both = low | (high << 32);
    return uint32_t(both >> (bit % 32)) & kIdMask;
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
      dut_->clk = 0;
      dut_->eval();
      ended = dut_->reclaim_ready;
      cycle();
    }
    dut_->reclaim_valid = 0;
    cycle();
    bool answered = dut_->victim_valid;
    if (!ended) {
      *why = "search did not end";
      return false;
    }
    if (!check_offers(moved, why)) return false;
    if (!picked) {
      if (answered) {
        *why = "engine picked a victim the model did not";
        return false;
      }
      return wait_idle();
    }
    if (!answered) {
      *why = "no victim, model picked " + std::to_string(*picked);
      return false;
    }
    uint32_t got = uint32_t(dut_->victim >> (34 + 2 + 3)) & kIdMask;
    unsigned pool = unsigned(dut_->victim >> 3) & 3;
    if (got != *picked || int64_t(got) != last_id || int(pool) != last_pool) {
      *why = "victim " + std::to_string(got) + " want " + std::to_string(*picked);
      return false;
    }
    dut_->victim_ready = 1;
    cycle();
    dut_->victim_ready = 0;
    pending_.push_back({got, pool});
    return wait_idle();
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

  std::unique_ptr<Vzf_repl> dut_;
  Pools model_;
  std::vector<uint32_t> next_;
  std::vector<uint32_t> prev_;
  std::vector<uint32_t> state_;
  std::vector<std::pair<uint32_t, unsigned>> pending_;
  std::set<uint32_t> busy_;
  std::vector<Offer> offers_;
  bool victim_taken_ = false;
  unsigned ops_accepted_ = 0;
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
      bench.model_.insert_tail(id, 0);
      bench.busy_.insert(id);
      ok = bench.send(kInsert, id);
    }
    for (uint32_t id = 200; id < 210 && ok; ++id) {
      bench.model_.insert_tail(id, 0);
      ok = bench.send(kInsert, id);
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
      bench.model_.insert_tail(id, 0);
      ok = bench.send(kInsert, id);
      bench.model_.set_referenced(id, true);
      if (ok) ok = bench.send(kReference, id);
    }
    for (int i = 0; i < 3 && ok; ++i) ok = bench.search(&why) && bench.compare(&why);
    if (!ok && why.empty()) why = "setup";
    report("promotion_bound", ok, why);
  }

  // Search over empty pools answers nothing
  {
    Bench bench;
    bench.reset();
    std::string why;
    bool ok = bench.search(&why) && bench.compare(&why);
    report("empty_search", ok, why);
  }

  std::printf("repl: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
