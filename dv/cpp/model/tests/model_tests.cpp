// Transaction model unit tests

#include <cstdio>
#include <cstring>
#include <exception>
#include <stdexcept>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "zf_codec.h"
#include "zf_mem_store.h"
#include "zf_pools.h"
#include "zf_slice_model.h"
#include "zf_workload.h"

using namespace zf::model;
namespace wl = zf::workload;

namespace {

struct Case {
  std::string reason;
  unsigned checks = 0;
  bool ok = true;

  void expect(bool condition, const std::string& what) {
    ++checks;
    if (!condition && ok) {
      ok = false;
      reason = what;
    }
  }
};

unsigned g_passed = 0;
unsigned g_failed = 0;

void run_case(const char* name, const std::function<void(Case&)>& body) {
  std::printf("model: running %s\n", name);
  std::fflush(stdout);
  Case test;
  try {
    body(test);
  } catch (const std::exception& error) {
    test.expect(false, std::string("exception: ") + error.what());
  }
  if (test.checks == 0) test.expect(false, "case checked nothing");
  if (test.ok) {
    ++g_passed;
    std::printf("PASS: %s (%u checks)\n", name, test.checks);
  } else {
    ++g_failed;
    std::printf("FAIL: %s %s\n", name, test.reason.c_str());
  }
}

std::string text(uint64_t value) { return std::to_string(value); }

Config small_config(Variant variant, unsigned segments, unsigned watermark) {
  Config config;
  config.num_sets = 4;
  config.variant = variant;
  config.num_segments = segments;
  config.low_watermark = watermark;
  config.store.covered_bytes = uint64_t(1) << 30;
  return config;
}

uint64_t small_addr(unsigned tag, unsigned set) { return (uint64_t(tag) * 4 + set) * 128; }

Sector sector_of(const Block& block, unsigned half) {
  Sector sector;
  std::memcpy(sector.data(), block.data() + 64 * half, 64);
  return sector;
}

Block words_block(uint32_t word) {
  Block block{};
  for (unsigned w = 0; w < 32; ++w) {
    for (unsigned b = 0; b < 4; ++b) block[4 * w + b] = uint8_t(word >> (8 * b));
  }
  return block;
}

// Pools

void pool_tick_hand_worked(Case& test) {
  Pools pools(16);
  const uint32_t a = 1, b = 2, c = 3, d = 4, e = 5, f = 6;
  pools.insert_tail(a, 0);
  pools.insert_tail(b, 0);
  pools.insert_tail(c, 0);
  pools.insert_tail(d, 1);
  pools.insert_tail(e, 2);
  pools.insert_tail(f, 3);
  pools.set_referenced(a, true);
  pools.set_referenced(d, true);
  pools.set_referenced(f, true);

  // Tick 1: A up, D up, E down, F to its own tail
  std::vector<uint32_t> moved;
  pools.tick(moved);
  test.expect(pools.contents(0) == std::vector<uint32_t>{b, c}, "tick 1 pool 0");
  test.expect(pools.contents(1) == std::vector<uint32_t>{a, e}, "tick 1 pool 1");
  test.expect(pools.contents(2) == std::vector<uint32_t>{d}, "tick 1 pool 2");
  test.expect(pools.contents(3) == std::vector<uint32_t>{f}, "tick 1 pool 3");
  test.expect(moved == std::vector<uint32_t>{a, d, e}, "tick 1 offers");
  test.expect(!pools.referenced(a) && !pools.referenced(d) && !pools.referenced(f),
              "tick 1 clears moved reference bits");

  // Tick 2: B stays, A, D and F move down
  moved.clear();
  pools.tick(moved);
  test.expect(pools.contents(0) == std::vector<uint32_t>{b, c, a}, "tick 2 pool 0");
  test.expect(pools.contents(1) == std::vector<uint32_t>{e, d}, "tick 2 pool 1");
  test.expect(pools.contents(2) == std::vector<uint32_t>{f}, "tick 2 pool 2");
  test.expect(pools.size(3) == 0, "tick 2 pool 3 empty");
  test.expect(moved == std::vector<uint32_t>{a, d, f}, "tick 2 offers");

  // Tick 3: a reference off the head stays, E up, F down
  pools.set_referenced(c, true);
  pools.set_referenced(e, true);
  moved.clear();
  pools.tick(moved);
  test.expect(pools.contents(0) == std::vector<uint32_t>{b, c, a}, "tick 3 pool 0");
  test.expect(pools.contents(1) == std::vector<uint32_t>{d, f}, "tick 3 pool 1");
  test.expect(pools.contents(2) == std::vector<uint32_t>{e}, "tick 3 pool 2");
  test.expect(moved == std::vector<uint32_t>{e, f}, "tick 3 offers");
  test.expect(pools.referenced(c), "tick 3 keeps a reference off the head");

  std::string why;
  test.expect(pools.check(&why), "pool lists: " + why);
}

void victim_search_bounds(Case& test) {
  // Eight promotions in pool 0, then the victim comes from pool 1
  {
    Pools pools(64);
    for (uint32_t id = 0; id < 10; ++id) {
      pools.insert_tail(id, 0);
      pools.set_referenced(id, true);
    }
    pools.insert_tail(20, 1);
    std::vector<uint32_t> moved;
    VictimSearch search;
    auto victim = pools.pick_victim(nullptr, moved, &search);
    test.expect(victim && *victim == 20, "victim from pool 1 after 8 promotions");
    test.expect(search.promotions == 8, "8 promotions, saw " + text(search.promotions));
    test.expect(moved.size() == 8, "8 promoted blocks offered");
    test.expect(pools.contents(0) == std::vector<uint32_t>{8, 9}, "pool 0 keeps the rest");
    test.expect(pools.contents(1) == std::vector<uint32_t>{0, 1, 2, 3, 4, 5, 6, 7},
                "promoted blocks at the pool 1 tail");
  }

  // 97 rotations of busy blocks, then the search moves up
  {
    Pools pools(256);
    for (uint32_t id = 0; id < 120; ++id) pools.insert_tail(id, 0);
    pools.insert_tail(200, 2);
    std::vector<uint32_t> moved;
    VictimSearch search;
    auto victim = pools.pick_victim([](uint32_t id) { return id < 120; }, moved, &search);
    test.expect(victim && *victim == 200, "victim from pool 2 past busy pool 0");
    test.expect(search.rotations == 97, "97 rotations, saw " + text(search.rotations));
    test.expect(pools.head(0) == 97, "pool 0 rotated by 97");
    test.expect(moved.empty(), "rotations offer nothing");
  }

  // The pool is left right after its eighth promotion or 97th rotation
  {
    Pools pools(256);
    for (uint32_t id = 0; id < 8; ++id) {
      pools.insert_tail(id, 0);
      pools.set_referenced(id, true);
    }
    pools.insert_tail(8, 0);
    pools.insert_tail(20, 1);
    std::vector<uint32_t> moved;
    auto victim = pools.pick_victim(nullptr, moved);
    test.expect(victim && *victim == 20, "idle head after 8 promotions is left for the next pool");
    test.expect(pools.contents(0) == std::vector<uint32_t>{8}, "pool 0 keeps its idle head");
  }
  {
    Pools pools(256);
    for (uint32_t id = 0; id < 98; ++id) pools.insert_tail(id, 0);
    pools.insert_tail(200, 1);
    std::vector<uint32_t> moved;
    auto victim = pools.pick_victim([](uint32_t id) { return id < 97; }, moved);
    test.expect(victim && *victim == 200 && pools.head(0) == 97,
                "idle head after 97 rotations is left for the next pool");
  }

  // Pool 3 only: promotions go to its own tail, and a second sweep picks
  {
    Pools pools(64);
    for (uint32_t id = 0; id < 10; ++id) {
      pools.insert_tail(id, 3);
      pools.set_referenced(id, true);
    }
    std::vector<uint32_t> moved;
    VictimSearch search;
    auto victim = pools.pick_victim(nullptr, moved, &search);
    test.expect(victim && *victim == 0, "pool 3 victim after a second sweep");
    test.expect(search.sweeps == 2, "two sweeps, saw " + text(search.sweeps));
    test.expect(moved.empty(), "pool 3 promotions offer nothing");
  }

  // Nothing to pick
  {
    Pools pools(8);
    pools.insert_tail(1, 0);
    std::vector<uint32_t> moved;
    auto victim = pools.pick_victim([](uint32_t) { return true; }, moved);
    test.expect(!victim, "every block excluded gives no victim");
    std::string why;
    test.expect(pools.check(&why), "pool lists: " + why);
  }
}

void move_log_hand_worked(Case& test) {
  Pools pools(16);
  std::vector<Move> log;
  pools.observer = [&](const Move& move) { log.push_back(move); };
  const uint32_t a = 1, b = 2, c = 3, d = 4, e = 5, f = 6;
  pools.insert_tail(a, 0);
  pools.insert_tail(b, 0);
  pools.insert_tail(c, 0);
  pools.insert_tail(d, 1);
  pools.insert_tail(e, 2);
  pools.insert_tail(f, 3);
  test.expect(log.size() == 6 && log[0] == Move{MoveKind::Insert, a, kNoPool, 0} &&
                  log[5] == Move{MoveKind::Insert, f, kNoPool, 3},
              "inserts logged from no pool");

  // Tick: promotions, a demotion and pool 3 to its own tail, in pool order
  pools.set_referenced(a, true);
  pools.set_referenced(d, true);
  pools.set_referenced(f, true);
  log.clear();
  std::vector<uint32_t> moved;
  pools.tick(moved);
  std::vector<Move> tick{{MoveKind::TickPromote, a, 0, 1},
                         {MoveKind::TickPromote, d, 1, 2},
                         {MoveKind::TickDemote, e, 2, 1},
                         {MoveKind::TickPromote, f, 3, 3}};
  test.expect(log == tick, "tick moves logged in pool order");

  // Search: a busy head rotates, a referenced head is promoted, then the victim
  pools.set_referenced(c, true);
  log.clear();
  auto victim = pools.pick_victim([&](uint32_t id) { return id == b; }, moved);
  std::vector<Move> search{{MoveKind::Rotate, b, 0, 0},
                           {MoveKind::SearchPromote, c, 0, 1},
                           {MoveKind::Rotate, b, 0, 0}};
  test.expect(victim && *victim == a, "victim from pool 1");
  bool head_ok = log.size() >= 3 && std::equal(search.begin(), search.end(), log.begin());
  test.expect(head_ok, "search starts with rotation, promotion, rotation");
  test.expect(!log.empty() && log.back() == Move{MoveKind::Victim, a, 1, kNoPool},
              "victim pick logged last");
  unsigned rotations = 0;
  for (const Move& move : log) rotations += move.kind == MoveKind::Rotate;
  test.expect(rotations == kMaxRotations, "pool 0 left after 97 rotations: " + text(rotations));

  // Removal of a listed tag, none for a tag out of every list
  log.clear();
  pools.remove(a);
  pools.remove(e);
  test.expect(log.size() == 1 && log[0] == Move{MoveKind::Remove, e, 1, kNoPool},
              "only the listed tag logs a removal");
  test.expect(describe(tick[2]) == "tick demotion of tag 5 pool 2 to 1", "movement text");
}

// Stepped requests with searches placed by the caller give the same
// movements as whole requests with reclaim inside the model
void stepped_against_whole(Case& test) {
  Config whole_config = small_config(Variant::C, 512, 64);
  Config stepped_config = whole_config;
  stepped_config.external_reclaim = true;
  SliceModel whole(whole_config);
  SliceModel stepped(stepped_config);
  std::vector<Move> whole_log;
  std::vector<Move> stepped_log;
  whole.set_move_observer([&](const Move& move) { whole_log.push_back(move); });
  stepped.set_move_observer([&](const Move& move) { stepped_log.push_back(move); });

  wl::Random random(31);
  unsigned misses = 0;
  unsigned searches = 0;
  for (unsigned i = 0; i < 6000; ++i) {
    uint64_t addr = random.below(1024) * 128 + 64 * random.below(2);
    bool is_write = random.below(4) == 0;
    Sector data{};
    data[0] = uint8_t(i);
    Result a = is_write ? whole.write(addr, data, ~uint64_t(0)) : whole.read(addr);
    Result b = is_write ? stepped.begin_write(addr, data, ~uint64_t(0)) : stepped.begin_read(addr);
    if (b.outcome == Outcome::Miss) {
      b = stepped.finish_install();
      ++misses;
    }
    while (stepped.free_segments() < stepped_config.low_watermark && stepped.search()) ++searches;
    stepped.recompress();
    if (a.tag_id != b.tag_id || a.outcome != b.outcome) {
      test.expect(false, "request " + text(i) + " differs between whole and stepped");
      return;
    }
  }
  test.expect(misses > 1000 && searches > 500,
              "traffic misses and searches: " + text(misses) + ", " + text(searches));
  test.expect(stepped.pending_installs() == 0, "no install left pending");
  test.expect(whole_log.size() > 10000, "movements logged: " + text(whole_log.size()));
  test.expect(whole_log == stepped_log, "stepped movements equal whole movements");

  unsigned kinds[8] = {};
  for (const Move& move : stepped_log) ++kinds[unsigned(move.kind)];
  test.expect(kinds[0] && kinds[1] && kinds[2] && kinds[4] && kinds[5] && kinds[7],
              "inserts, tick moves, victims, removals and search promotions all occur");
  std::string why;
  test.expect(stepped.check(&why), "invariants: " + why);
}

void pending_victim_steps(Case& test) {
  Config config = small_config(Variant::C, 1024, 16);
  config.external_reclaim = true;
  SliceModel model(config);
  std::vector<Move> log;
  model.set_move_observer([&](const Move& move) { log.push_back(move); });
  for (unsigned t = 0; t < 3; ++t) model.read(small_addr(t, 0));
  const uint32_t first = model.primary_id(0, 0);
  const uint32_t second = model.primary_id(0, 1);

  // A busy head rotates, the next idle head is picked and stays valid
  log.clear();
  auto victim = model.pick_victim([&](uint32_t id) { return id == first; });
  test.expect(victim && *victim == second, "busy head skipped, next head picked");
  test.expect(log.size() == 2 && log[0] == Move{MoveKind::Rotate, first, 0, 0} &&
                  log[1] == Move{MoveKind::Victim, second, 0, kNoPool},
              "rotation and victim pick logged");
  test.expect(model.entry(second).valid && model.entry(second).pool < 0,
              "pending victim valid and out of every pool");

  // A refused victim returns to the tail of its pool
  log.clear();
  model.refuse_victim(second, 0);
  test.expect(log.size() == 1 && log[0] == Move{MoveKind::Return, second, 0, 0}, "return logged");
  test.expect(model.pool_contents(0).back() == second, "returned victim at the pool 0 tail");

  // An evicted victim leaves its slot free for the next install
  victim = model.pick_victim(nullptr);
  test.expect(victim && *victim == model.primary_id(0, 2), "head after the rotation picked");
  model.evict_victim(*victim);
  test.expect(!model.entry(*victim).valid, "evicted victim invalid");
  log.clear();
  Result install = model.begin_read(small_addr(9, 0));
  test.expect(install.outcome == Outcome::Miss && log.empty(), "miss with a quiet tick");
  test.expect(model.pending_installs() == 1, "install pending after the lookup");
  install = model.finish_install();
  test.expect(install.tag_id == *victim && log.size() == 1 &&
                  log[0] == Move{MoveKind::Insert, *victim, kNoPool, 0},
              "install takes the freed way");

  // A set-local victim skips a pending global victim
  Config tiny = small_config(Variant::C, 4096, 16);
  tiny.external_reclaim = true;
  SliceModel full(tiny);
  for (unsigned t = 0; t < 32; ++t) full.read(small_addr(t, 2));
  auto pending = full.pick_victim(nullptr);
  test.expect(pending && *pending == full.primary_id(2, 0), "pool 0 head of set 2 picked");
  Result local = full.read(small_addr(100, 2));
  test.expect(local.evicted && local.tag_id == full.primary_id(2, 1),
              "set-local victim after the pending way 0, got " + text(local.tag_id));
  full.evict_victim(*pending);
  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

// Tag store

void install_slot_order(Case& test) {
  SliceModel model(small_config(Variant::C, 1024, 16));
  const unsigned set = 1;
  for (unsigned t = 0; t < 32; ++t) {
    Result result = model.read(small_addr(t, set));
    uint32_t expected;
    if (t < 16) {
      expected = model.primary_id(set, t);
    } else {
      unsigned row = (t - 16) / 2;
      expected = model.chained_id(row * 4 + set, (t - 16) % 2);
    }
    test.expect(result.outcome == Outcome::Miss && result.tag_id == expected,
                "block " + text(t) + " in tag " + text(result.tag_id) + ", expected " + text(expected));
  }
  std::vector<uint32_t> chain{29, 25, 21, 17, 13, 9, 5, 1};
  test.expect(model.chain(set) == chain, "new nodes linked at the chain head");

  Result deep = model.read(small_addr(16, set));
  test.expect(deep.outcome == Outcome::RawHit && deep.links == 8, "tail node at chain position 8");
  Result near = model.read(small_addr(31, set));
  test.expect(near.outcome == Outcome::RawHit && near.links == 1, "head node at chain position 1");
  Result primary = model.read(small_addr(3, set));
  test.expect(primary.links == 0, "primary hit walks no link");

  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

void partial_tag_walk(Case& test) {
  test.expect(SliceModel::partial_tag(0) == 0 && SliceModel::partial_tag(0x2a) == 0x2a, "small tags fold to themselves");
  test.expect(SliceModel::partial_tag(0x12345678) == 0x08, "0x12345678 folds to 0x08");
  test.expect(SliceModel::partial_tag(0x7fffffff) == 0x80, "31-bit tag padded with zeros");
  test.expect(SliceModel::partial_tag(0x300000001ull) == 0x02, "34-bit tag folds its top group");

  // Tags 0x110, 0x213 and 17 share partial tag 0x11
  SliceModel model(small_config(Variant::C, 1024, 16));
  const unsigned set = 1;
  for (unsigned t = 0; t < 20; ++t) model.read(small_addr(t, set));
  Result alias = model.read(small_addr(0x110, set));
  test.expect(alias.outcome == Outcome::Miss && alias.walk == 2, "false partial match walks to node 2");
  Result other = model.read(small_addr(0x213, set));
  test.expect(other.outcome == Outcome::Miss && other.walk == 3, "miss walks to the last partial match");
  Result none = model.read(small_addr(0x40, set));
  test.expect(none.outcome == Outcome::Miss && none.walk == 0, "no partial match, no walk");

  // The chain is now (0x40), (0x110, 0x213), (18, 19), (16, 17)
  Result deep = model.read(small_addr(17, set));
  test.expect(deep.outcome == Outcome::RawHit && deep.walk == 4, "hit walks past a false match");
  Result near = model.read(small_addr(0x110, set));
  test.expect(near.outcome == Outcome::RawHit && near.walk == 2, "hit stops at the full match");
  Result primary = model.read(small_addr(1, set));
  test.expect(primary.outcome == Outcome::RawHit && primary.walk == 0, "primary hit walks nothing");
}

void victim_pointer_rotation(Case& test) {
  SliceModel model(small_config(Variant::C, 1024, 16));
  const unsigned set = 2;
  for (unsigned t = 0; t < 32; ++t) model.read(small_addr(t, set));
  test.expect(model.victim_pointer(set) == 0, "pointer starts at 0");

  // Record the block in every entry index before the evictions
  std::vector<uint32_t> ids;
  std::vector<uint64_t> addrs;
  auto chain = model.chain(set);
  for (unsigned index = 0; index < 32; ++index) {
    uint32_t id = index < 16 ? model.primary_id(set, index)
                             : model.chained_id(chain[(index - 16) / 2], (index - 16) % 2);
    ids.push_back(id);
    addrs.push_back(model.entry(id).block_addr);
  }

  // Every new block evicts the entry at the pointer and moves it on
  for (unsigned j = 0; j < 32; ++j) {
    Result result = model.read(small_addr(100 + j, set));
    test.expect(result.evicted && result.evicted_addr == addrs[j],
                "install " + text(j) + " evicted the entry at index " + text(j));
    test.expect(result.tag_id == ids[j], "install " + text(j) + " reuses the victim slot");
    test.expect(model.victim_pointer(set) == (j + 1) % 32, "pointer after install " + text(j));
  }
  test.expect(model.chain(set) == chain, "set-local evictions keep the chain");
  test.expect(model.counters().evictions == 32, "32 evictions counted");

  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

void node_free_on_eviction(Case& test) {
  SliceModel model(small_config(Variant::C, 1024, 16));
  const unsigned set = 2;
  for (unsigned t = 0; t < 20; ++t) model.read(small_addr(t, set));
  test.expect(model.chain(set) == std::vector<uint32_t>{6, 2}, "two nodes from link bank 2");

  // Empty a node, which unlinks it, and take it back first from the stack
  model.maintain(MaintOp::Invalidate, small_addr(18, set));
  model.maintain(MaintOp::Invalidate, small_addr(19, set));
  test.expect(model.chain(set) == std::vector<uint32_t>{2}, "empty node unlinked");
  Result result = model.read(small_addr(40, set));
  test.expect(result.tag_id == model.chained_id(6, 0), "freed node reused first");
  test.expect(model.chain(set) == std::vector<uint32_t>{6, 2}, "reused node at the head");

  // Keep a node with one slot left, and fill free slots in chain order
  model.maintain(MaintOp::Invalidate, small_addr(16, set));
  test.expect(model.chain(set) == std::vector<uint32_t>{6, 2}, "half-empty node stays linked");
  result = model.read(small_addr(41, set));
  test.expect(result.tag_id == model.chained_id(6, 1), "head node slot 1 first");
  result = model.read(small_addr(42, set));
  test.expect(result.tag_id == model.chained_id(2, 0), "then the tail node slot");

  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

// Requests through the pools

void pool_model_sequence(Case& test) {
  SliceModel model(small_config(Variant::C, 1024, 16));
  uint64_t a = small_addr(0, 0), b = small_addr(0, 1), c = small_addr(0, 2), d = small_addr(1, 0);
  uint32_t id_a = model.primary_id(0, 0), id_b = model.primary_id(1, 0);
  uint32_t id_c = model.primary_id(2, 0), id_d = model.primary_id(0, 1);

  model.read(a);
  model.read(a + 64);
  test.expect(model.pools().referenced(id_a), "hit sets the reference bit");

  // B ticks: A moves up and is recompressed to size 0
  model.read(b);
  test.expect(model.pool_contents(0) == std::vector<uint32_t>{id_b}, "after B pool 0");
  test.expect(model.pool_contents(1) == std::vector<uint32_t>{id_a}, "after B pool 1");
  test.expect(model.entry(id_a).size == 0, "zero block recompressed to size 0");
  test.expect(model.counters().recomp_started == 1 && model.counters().recomp_committed == 1,
              "one recompression committed");

  // C ticks: B stays at the head, A drops back to pool 0 and stays compressed
  model.read(c);
  test.expect(model.pool_contents(0) == std::vector<uint32_t>{id_b, id_a, id_c}, "after C pool 0");
  test.expect(model.pool_contents(1).empty(), "after C pool 1");
  test.expect(model.counters().recomp_offered == 2 && model.counters().recomp_started == 1,
              "a compressed block offered again is not restarted");
  test.expect(model.counters().recomp_skipped == 1, "the start of a compressed block counts as skipped");

  // A compressed hit stores the block back raw in place
  Result result = model.read(a);
  test.expect(result.outcome == Outcome::CompressedHit && result.size_at_lookup == 0,
              "size 0 hit is a compressed hit");
  test.expect(model.entry(id_a).size == kRawSize, "store-back leaves the block raw");
  test.expect(model.counters().store_backs == 1, "one store-back");
  test.expect(model.pool_contents(0) == std::vector<uint32_t>{id_b, id_a, id_c},
              "store-back keeps the pool position");

  model.read(d);
  test.expect(model.pool_contents(0) == std::vector<uint32_t>{id_b, id_a, id_c, id_d},
              "after D pool 0");
  test.expect(model.pools().referenced(id_a), "A keeps its reference bit off the head");

  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

void compressed_hit_and_growth(Case& test) {
  for (Variant variant : {Variant::C, Variant::U}) {
    std::string tag = variant == Variant::C ? "C: " : "U: ";
    SliceModel model(small_config(variant, 1024, 16));
    uint64_t x = small_addr(0, 0), y = small_addr(0, 1), z = small_addr(0, 2);
    Block original = wl::make_block(wl::Kind::Pointer, wl::IntegerForm::SmallRange, 9, x, 0);
    unsigned size = zf::codec::compress(original).size;
    test.expect(size >= 1 && size <= 3, tag + "pointer block compresses");

    // Place X in memory through a write and a clean-invalidate
    model.write(x, sector_of(original, 0), ~uint64_t(0));
    model.write(x + 64, sector_of(original, 1), ~uint64_t(0));
    model.maintain(MaintOp::CleanInvalidate, x);
    test.expect(!model.find(x), tag + "X invalidated");

    model.read(x);
    model.read(x + 64);
    model.read(y);
    uint32_t id = *model.find(x);
    test.expect(model.entry(id).size == size, tag + "X recompressed after the tick");

    Result hit = model.read(x);
    test.expect(hit.outcome == Outcome::CompressedHit && hit.store_back, tag + "compressed hit");
    test.expect(hit.data == sector_of(original, 0), tag + "compressed hit data");
    test.expect(model.entry(id).size == kRawSize, tag + "stored back raw");

    // Z ticks X (referenced, pool 1) up to pool 2 and compresses it again
    model.read(z);
    test.expect(model.entry(id).pool == 2 && model.entry(id).size == size, tag + "X compressed in pool 2");

    Sector fresh{};
    for (unsigned i = 0; i < 64; ++i) fresh[i] = uint8_t(0xA0 + i);
    uint64_t strobes = 0x00000000FFFF0000ull;
    Result grow = model.write(x + 64, fresh, strobes);
    test.expect(grow.growth && model.entry(id).size == kRawSize && model.entry(id).dirty,
                tag + "write to a compressed block grows it raw and dirty");
    test.expect(model.counters().growth_installs == 1, tag + "one growth install");

    Block expected = original;
    for (unsigned i = 16; i < 32; ++i) expected[64 + i] = fresh[i];
    test.expect(model.read(x + 64).data == sector_of(expected, 1), tag + "merged sector read back");
    test.expect(model.read(x).data == sector_of(expected, 0), tag + "other sector unchanged");

    // Write back and fetch again
    model.maintain(MaintOp::CleanInvalidate, x);
    Result again = model.read(x + 64);
    test.expect(again.outcome == Outcome::Miss && again.data == sector_of(expected, 1),
                tag + "written-back block read from memory");
    test.expect(model.model_errors() == 0, tag + "no image mismatch");
    std::string why;
    test.expect(model.check(&why), tag + "invariants: " + why);
  }
}

void reclaim_at_watermark(Case& test) {
  SliceModel model(small_config(Variant::C, 64, 8));
  for (unsigned t = 0; t < 14; ++t) model.read(small_addr(t, t % 4));
  test.expect(model.free_segments() == 8, "14 raw blocks leave 8 segments");
  test.expect(model.counters().evictions == 0, "no eviction above the watermark");

  // The 15th block drops below the watermark: the pool 0 head goes
  uint32_t head = model.pool_contents(0).front();
  uint64_t head_addr = model.entry(head).block_addr;
  model.read(small_addr(14, 2));
  test.expect(model.counters().evictions == 1, "one global victim");
  test.expect(!model.find(head_addr), "victim was the pool 0 head");
  test.expect(model.free_segments() >= 8, "free count back at the watermark");
  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

void queue_drop_rule(Case& test) {
  // Zero memory makes victims of size 0, so one request can reclaim many times
  SliceModel model(small_config(Variant::C, 256, 64));
  wl::Random random(11);

  bool saw_drop = false;
  bool rule_held = true;
  for (unsigned n = 0; n < 40000 && rule_held; ++n) {
    uint64_t before_offered = model.counters().recomp_offered;
    uint64_t before_dropped = model.counters().recomp_dropped;
    bool hot = random.below(4) != 0;
    uint64_t block = hot ? random.below(64) : random.below(256);
    model.read(block * 128 + 64 * random.below(2));
    uint64_t offered = model.counters().recomp_offered - before_offered;
    uint64_t dropped = model.counters().recomp_dropped - before_dropped;
    if (offered <= kRecompQueueDepth && dropped != 0) rule_held = false;
    if (dropped > offered) rule_held = false;
    if (!model.recomp_queue().empty()) rule_held = false;
    if (dropped != 0) saw_drop = true;
  }
  test.expect(rule_held, "drops only beyond 16 offers, queue empty between requests");
  test.expect(saw_drop, "traffic reached a full queue");
  test.expect(model.counters().recomp_queue_peak == kRecompQueueDepth,
              "queue holds 16 entries, peak " + text(model.counters().recomp_queue_peak));
  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

void comp_disabled(Case& test) {
  Config config = small_config(Variant::C, 0, 32);
  config.comp_enable = false;
  SliceModel model(config);
  wl::Random random(12);
  for (unsigned n = 0; n < 20000; ++n) {
    uint64_t block = random.below(4) ? random.below(48) : random.below(1024);
    uint64_t addr = block * 128 + 64 * random.below(2);
    if (random.below(3) == 0) {
      Sector data{};
      data[random.below(64)] = uint8_t(1 + random.below(255));
      model.write(addr, data, ~uint64_t(0));
    } else {
      model.read(addr);
    }
  }
  const Counters& counters = model.counters();
  test.expect(counters.recomp_offered == 0 && counters.recomp_started == 0, "no recompression");
  test.expect(counters.compressed_read_hits == 0, "no compressed hit");
  test.expect(counters.read_hits > 0 && counters.evictions > 0, "traffic hit and evicted");
  bool all_raw = true;
  for (uint32_t id = 0; id < model.num_tag_ids(); ++id) {
    TagView view = model.entry(id);
    if (view.valid && view.size != kRawSize) all_raw = false;
  }
  test.expect(all_raw, "every block raw");
}

void maintenance_ops(Case& test) {
  SliceModel model(small_config(Variant::C, 1024, 16));
  Block old_value = words_block(0x11111111);
  model.flat_dram().preload(small_addr(5, 1), old_value);
  Sector fresh;
  fresh.fill(0x5A);

  // Invalidate drops dirty data, so memory shows through again
  model.write(small_addr(5, 1), fresh, ~uint64_t(0));
  model.maintain(MaintOp::Invalidate, small_addr(5, 1));
  test.expect(model.counters().write_backs == 0, "invalidate writes nothing back");
  test.expect(model.read(small_addr(5, 1)).data == sector_of(old_value, 0), "old value after invalidate");

  // Clean writes back and keeps the block
  model.write(small_addr(5, 1), fresh, ~uint64_t(0));
  model.maintain(MaintOp::Clean, small_addr(5, 1));
  uint32_t id = *model.find(small_addr(5, 1));
  test.expect(model.counters().write_backs == 1 && !model.entry(id).dirty, "clean writes back once");
  test.expect(model.flat_dram().peek(small_addr(5, 1))[0] == 0x5A, "memory holds the cleaned data");

  // Whole-slice clean, then clean-invalidate
  for (unsigned t = 10; t < 50; ++t) model.write(small_addr(t, t % 4), fresh, 1);
  uint64_t before = model.counters().write_backs;
  model.maintain_all(MaintOp::Clean);
  test.expect(model.counters().write_backs - before == 40, "whole clean writes every dirty block");
  model.maintain_all(MaintOp::Clean);
  test.expect(model.counters().write_backs - before == 40, "second clean writes nothing");
  model.write(small_addr(12, 0), fresh, 3);
  model.maintain_all(MaintOp::CleanInvalidate);
  test.expect(model.counters().write_backs - before == 41, "clean-invalidate writes the dirty block");
  bool empty = model.free_segments() == 1024;
  for (unsigned p = 0; p < kPools; ++p) empty = empty && model.pool_contents(p).empty();
  test.expect(empty, "whole-slice invalidate empties pools and refills the free lists");
  test.expect(!model.find(small_addr(12, 0)), "no block resident");
  test.expect(model.read(small_addr(12, 0)).data[1] == 0x5A, "data survives in memory");
  std::string why;
  test.expect(model.check(&why), "invariants: " + why);
}

void whole_slice_walk(Case& test) {
  // Write-backs leave set by set, primary ways first, then the chain from its head
  SliceModel model(small_config(Variant::C, 1024, 16));
  Sector data{};
  data.fill(0x3C);
  model.write(small_addr(0, 1), data, ~uint64_t(0));
  for (unsigned t = 19; t-- > 0;) model.write(small_addr(t, 0), data, ~uint64_t(0));
  std::vector<uint64_t> order;
  model.meter().observer = [&](const DramAccess& access) {
    if (access.write) order.push_back(access.block_addr);
  };
  model.maintain_all(MaintOp::Clean);
  model.meter().observer = nullptr;
  std::vector<uint64_t> expected;
  for (unsigned t = 18; t >= 3; --t) expected.push_back(small_addr(t, 0));
  for (unsigned t : {0, 2, 1}) expected.push_back(small_addr(t, 0));
  expected.push_back(small_addr(0, 1));
  test.expect(model.chain(0).size() == 2, "set 0 holds two nodes");
  test.expect(order == expected, "write-back order of the whole-slice clean");

  // Variant U cleans every dirty metadata-cache line as well
  SliceModel store_model(small_config(Variant::U, 1024, 16));
  for (uint64_t b = 0; b < 8; ++b) store_model.write(b * 4096, data, ~uint64_t(0));
  store_model.maintain_all(MaintOp::Clean);
  uint64_t smt_written = store_model.traffic().write_bytes[unsigned(DramKind::Smt)];
  bool clean = true;
  for (const auto* line : store_model.mem_store().metadata().lines()) {
    Segment held = store_model.mem_store().dram().read(store_model.config().store.smt_base + 32 * line->line_number);
    clean = clean && !line->dirty && held == line->bytes;
  }
  test.expect(smt_written == 8 * 32 && clean, "8 dirty SMT lines written back, every line clean");
  store_model.maintain_all(MaintOp::Clean);
  test.expect(store_model.traffic().write_bytes[unsigned(DramKind::Smt)] == smt_written, "second clean writes nothing");
}

// Memory-side store

void smt_entry_packing(Case& test) {
  SmtEntry entry{3, 4, 0x12345678ABull};
  uint64_t bits = pack_smt(entry);
  test.expect(bits == 0x12345678AB23ull, "packed entry bits");
  SmtEntry back = unpack_smt(bits);
  test.expect(back.size == 3 && back.capacity == 4 && back.base == 0x12345678ABull, "unpacked entry");
  SmtEntry zero = unpack_smt(0);
  test.expect(zero.size == 0 && zero.capacity == 0 && zero.base == 0, "all-zero entry");
  test.expect(pack_smt(SmtEntry{1, 1, kSmtBaseMask}) >> 48 == 0, "bits 63:48 stay zero");

  // The entry of block 3 sits in bytes 24..31 of its line once written back
  TrafficMeter meter;
  Counters counters;
  StoreConfig config;
  MemStore store(config, meter, counters);
  Block data = words_block(0xCAFEF00D);
  auto encoded = zf::codec::compress(data);
  store.write(3 * 128, encoded.size, encoded.bytes.data());
  for (uint64_t line = 32; line <= 128; line += 32) store.read(line * 512);
  Segment raw = store.dram().read(config.smt_base);
  uint64_t stored = 0;
  for (unsigned i = 0; i < 8; ++i) stored |= uint64_t(raw[24 + i]) << (8 * i);
  test.expect(stored == pack_smt(SmtEntry{1, 1, 0}), "entry 3 of line 0 in DRAM");
  bool others_zero = true;
  for (unsigned i = 0; i < 24; ++i) others_zero = others_zero && raw[i] == 0;
  test.expect(others_zero, "entries 0..2 stay zero");
  test.expect(store.decode(3 * 128) == data, "block decodes through the SMT");
}

void metadata_cache(Case& test) {
  TrafficMeter meter;
  Counters counters;
  MemStore store(StoreConfig{}, meter, counters);

  // One line covers four blocks
  for (uint64_t b = 0; b < 4; ++b) store.read(b * 128);
  test.expect(counters.metadata_misses == 1 && counters.metadata_hits == 3, "4 blocks, 1 line read");
  test.expect(meter.totals.read_bytes[unsigned(DramKind::Smt)] == 32, "32 SMT bytes read");

  // Lines 32, 64 and 96 fill ways 1 to 3 in order, and the tree bits end at
  // 000. The hit on line 0 sets 011, so line 128 replaces way 2 (line 64),
  // although line 32 in way 1 is the least recently used.
  for (uint64_t line : {32, 64, 96}) store.read(line * 512);
  test.expect(store.metadata().tree_bits(0) == 0, "tree bits 000 after ways 0 to 3");
  store.read(0);
  test.expect(store.metadata().tree_bits(0) == 3, "hit on way 0 points to way 2 or 3");
  store.read(128 * 512);
  test.expect(counters.metadata_misses == 5, "5 misses after filling set 0");
  store.read(0);
  test.expect(counters.metadata_misses == 5, "line 0 kept (recently used)");
  store.read(32 * 512);
  test.expect(counters.metadata_misses == 5, "line 32 kept by the tree");
  store.read(64 * 512);
  test.expect(counters.metadata_misses == 6, "line 64 was the tree victim");
  test.expect(store.metadata().tree_bits(0) == 0, "refill of way 3 leaves 000");
  test.expect(meter.totals.write_bytes[unsigned(DramKind::Smt)] == 0, "clean lines not written");

  // A dirty line is written back when it leaves: lines 160 to 256 replace
  // ways 0, 2, 1 and then 3, which holds line 64
  Block data = words_block(7);
  auto encoded = zf::codec::compress(data);
  store.write(64 * 512, encoded.size, encoded.bytes.data());
  for (uint64_t line : {160, 192, 224}) store.read(line * 512);
  test.expect(meter.totals.write_bytes[unsigned(DramKind::Smt)] == 0, "dirty line stays for three refills");
  store.read(256 * 512);
  test.expect(meter.totals.write_bytes[unsigned(DramKind::Smt)] == 32, "dirty line written back");
  test.expect(store.decode(64 * 512) == data, "written block decodes");
  test.expect(counters.metadata_hits + counters.metadata_misses == 4 + 3 + 5 + 1 + 4,
              "one lookup per transfer");
}

void run_allocation(Case& test) {
  DramImage dram;
  TrafficMeter meter;
  RunAllocator runs(dram, meter, 0x100000, 0x10000);

  // Exact runs from the bump pointer
  runs.reset(1000);
  test.expect(runs.take(1, 0) == 0u && runs.take(2, 0) == 1u && runs.take(4, 0) == 3u, "bump runs");
  test.expect(runs.bump() == 7, "bump after 7 segments");

  // 4 KiB rule: the remainder before the boundary becomes a free run
  runs.reset(1000);
  for (unsigned i = 0; i < 125; ++i) runs.take(1, 0);
  test.expect(runs.take(4, 0) == 128u, "run starts at the boundary");
  test.expect(runs.stack_contents(3) == std::vector<uint64_t>{125}, "3 remainder segments on stack 3");
  test.expect(runs.take(3, 0) == 125u, "remainder reused by its capacity");
  test.expect(runs.take(3, 0) == 132u, "then the bump pointer again");
  for (unsigned i = 0; i < 61; ++i) runs.take(2, 0);
  test.expect(runs.bump() == 258 && runs.stack_contents(1) == std::vector<uint64_t>{255},
              "1 remainder segment on stack 1");
  runs.reset(1000);
  for (unsigned i = 0; i < 127; ++i) runs.take(2, 0);
  test.expect(runs.bump() == 254, "bump at 254");
  test.expect(runs.take(3, 0) == 256u && runs.stack_contents(2) == std::vector<uint64_t>{254},
              "2 remainder segments on stack 2");

  // LIFO reuse
  runs.release(10, 1, 0);
  runs.release(20, 1, 0);
  test.expect(runs.take(1, 0) == 20u && runs.take(1, 0) == 10u, "free runs reused last in first out");

  // Split when the bump pointer is at the limit, then exhaustion
  runs.reset(6);
  runs.take(3, 0);
  runs.take(3, 0);
  runs.release(0, 3, 0);
  test.expect(runs.take(1, 0) == 0u, "split a capacity-3 run for capacity 1");
  test.expect(runs.stack_contents(2) == std::vector<uint64_t>{1}, "2 segments left on stack 2");
  test.expect(runs.take(1, 0) == 1u && runs.stack_contents(1) == std::vector<uint64_t>{2},
              "split the capacity-2 run");
  test.expect(runs.take(1, 0) == 2u, "last segment from stack 1");
  test.expect(!runs.take(1, 0), "heap exhausted");
  runs.release(0, 3, 0);
  test.expect(!runs.take(4, 0) && runs.stack_depth(3) == 1, "capacity 4 is never split from a stack");

  // The heap bound counts the remainder
  runs.reset(130);
  for (unsigned i = 0; i < 63; ++i) runs.take(2, 0);
  test.expect(!runs.take(4, 0) && runs.stack_depth(2) == 0, "remainder plus run beyond the limit refused");
  runs.set_limit(132);
  test.expect(runs.take(4, 0) == 128u && runs.stack_contents(2) == std::vector<uint64_t>{126},
              "raised limit lets the run proceed");

}

void stack_spill_refill(Case& test) {
  DramImage dram;
  TrafficMeter meter;
  RunAllocator runs(dram, meter, 0x100000, 0x10000);
  const auto stack_reads = [&] { return meter.totals.read_bytes[unsigned(DramKind::Stack)]; };
  const auto stack_writes = [&] { return meter.totals.write_bytes[unsigned(DramKind::Stack)]; };
  runs.reset(100000);

  // Eight cached, the ninth push spills the oldest four as one beat
  for (uint64_t i = 0; i < 8; ++i) runs.release(1000 + i, 1, 0);
  test.expect(stack_writes() == 0 && runs.chip_depth(1) == 8, "8 entries cached without a spill");
  runs.release(1008, 1, 0);
  test.expect(stack_writes() == 32 && runs.chip_depth(1) == 5 && runs.dram_beats(1) == 1,
              "ninth push spills 4 entries in one beat");
  for (uint64_t i = 9; i < 13; ++i) runs.release(1000 + i, 1, 0);
  test.expect(stack_writes() == 64 && runs.chip_depth(1) == 5 && runs.stack_depth(1) == 13,
              "second spill at the next full cache, 13 held");

  // Pops read a beat back once fewer than two stay cached
  bool order = true;
  for (uint64_t i = 13; i-- > 10;) order = order && runs.take(1, 0) == 1000 + i;
  test.expect(stack_reads() == 0 && runs.chip_depth(1) == 2, "no refill with 2 cached");
  order = order && runs.take(1, 0) == 1009;
  test.expect(stack_reads() == 32 && runs.chip_depth(1) == 5 && runs.dram_beats(1) == 1,
              "refill of 4 entries when 1 is left");
  for (uint64_t i = 9; i-- > 0;) order = order && runs.take(1, 0) == 1000 + i;
  test.expect(order, "spilled entries come back in LIFO order");
  test.expect(stack_reads() == 64 && runs.stack_depth(1) == 0, "two beats read back, stack empty");

  // Three stacks with 64-bit entries, placed in the region of SMT_SIZE / 4 bytes
  const uint64_t high = (uint64_t(1) << 39) + 0x12345678ull;
  for (unsigned capacity = 1; capacity <= 3; ++capacity) {
    for (uint64_t i = 0; i < 9; ++i) runs.release(high + 16 * capacity + i, capacity, 0);
  }
  test.expect(runs.beat_addr(1, 0) == 0x100000 && runs.beat_addr(2, 0) == 0x101fe0 &&
                  runs.beat_addr(2, 1) == 0x101fc0 && runs.beat_addr(3, 0) == 0x102000,
              "stack 1 up from the base, stack 2 down from SMT_SIZE / 8, stack 3 up from there");
  bool entries = true;
  for (unsigned capacity = 1; capacity <= 3; ++capacity) {
    Segment beat = dram.read(runs.beat_addr(capacity, 0));
    for (unsigned i = 0; i < 4; ++i) {
      uint64_t value = 0;
      for (unsigned b = 0; b < 8; ++b) value |= uint64_t(beat[8 * i + b]) << (8 * b);
      entries = entries && value == high + 16 * capacity + i;
    }
  }
  test.expect(entries, "spilled beats hold four 64-bit entries, oldest first");
  bool refused = false;
  try {
    runs.release(0, 4, 0);
  } catch (const std::logic_error&) {
    refused = true;
  }
  test.expect(refused, "no stack for capacity-4 runs");
  refused = false;
  try {
    runs.release(uint64_t(1) << 40, 1, 0);
  } catch (const std::logic_error&) {
    refused = true;
  }
  test.expect(refused, "run base limited to bits 39:0");

  // Stacks 1 and 2 share one half of the region, stack 3 has the other
  runs.reset(100000);
  bool overflow = false;
  for (uint64_t i = 0; i < 4000 && !overflow; ++i) {
    try {
      runs.release(i, 1 + unsigned(i % 2), 0);
    } catch (const std::logic_error&) {
      overflow = true;
    }
  }
  test.expect(overflow && runs.dram_beats(1) + runs.dram_beats(2) == 256, "stacks 1 and 2 share 8 KiB");
  overflow = false;
  for (uint64_t i = 0; i < 4000 && !overflow; ++i) {
    try {
      runs.release(i, 3, 0);
    } catch (const std::logic_error&) {
      overflow = true;
    }
  }
  test.expect(overflow && runs.dram_beats(3) == 256, "stack 3 has 8 KiB");
}

void store_run_life(Case& test) {
  TrafficMeter meter;
  Counters counters;
  MemStore store(StoreConfig{}, meter, counters);
  const uint64_t addr = 0x4000;
  const auto data_writes = [&] { return meter.totals.write_bytes[unsigned(DramKind::Data)]; };

  // Take an exact run on first placement and keep it when shrinking
  std::vector<std::pair<unsigned, uint64_t>> steps{{2, 64}, {1, 32}, {3, 96}, {0, 0}, {4, 128}};
  std::vector<SmtEntry> entries;
  uint64_t before = 0;
  for (auto [size, bytes] : steps) {
    Block image{};
    for (unsigned i = 0; i < 32 * size; ++i) image[i] = uint8_t(i + size);
    store.write(addr, size, image.data());
    entries.push_back(store.entry(addr));
    test.expect(data_writes() - before == bytes, "size " + text(size) + " writes " + text(bytes) + " bytes");
    before = data_writes();
  }
  test.expect(entries[0].capacity == 2, "first run exact");
  test.expect(entries[1].capacity == 2 && entries[1].base == entries[0].base, "shrink keeps the run");
  test.expect(entries[2].capacity == 4 && store.runs().stack_contents(2) == std::vector<uint64_t>{entries[0].base},
              "growth frees the old run and takes capacity 4");
  test.expect(entries[3].size == 0 && entries[3].capacity == 4, "size 0 keeps the run");
  test.expect(entries[4].base == entries[2].base, "raw fits the capacity-4 run");
  test.expect(store.runs().bump() == 6, "6 heap segments for one block");

  // Reads move size x 32 bytes
  meter.clear();
  MemStore::Fill fill = store.read(addr);
  test.expect(fill.size == 4 && meter.totals.read_bytes[unsigned(DramKind::Data)] == 128, "raw fill 128 bytes");
  store.write(addr, 0, nullptr);
  meter.clear();
  fill = store.read(addr);
  test.expect(fill.size == 0 && meter.totals.read_bytes[unsigned(DramKind::Data)] == 0, "size 0 moves no data");
}

void heap_exhaustion(Case& test) {
  TrafficMeter meter;
  Counters counters;
  StoreConfig config;
  config.heap_limit = config.heap_base + 4 * kSegBytes;
  MemStore store(config, meter, counters);
  Block a = wl::make_block(wl::Kind::Random, wl::IntegerForm::SmallRange, 1, 0, 0);
  Block b = words_block(0x0BADCAFE);
  auto encoded_b = zf::codec::compress(b);

  test.expect(store.write(0, kRawSize, a.data()), "raw block fits the heap");
  test.expect(!store.write(128, encoded_b.size, encoded_b.bytes.data()), "second block waits");
  test.expect(counters.heap_exhaustion_events == 1 && store.waiting(), "exhaustion counted");
  MemStore::Fill fill = store.read(128);
  test.expect(fill.forwarded && fill.size == encoded_b.size, "waiting block served from its write-back");

  // A write-back that fits its run goes on, one that needs a run waits in order
  Block c = words_block(0x00C0FFEE);
  auto encoded_c = zf::codec::compress(c);
  test.expect(store.write(0, encoded_c.size, encoded_c.bytes.data()) && store.decode(0) == c,
              "write-back that fits its run passes the waiting one");
  test.expect(!store.write(256, encoded_b.size, encoded_b.bytes.data()) && store.waiting_count() == 2,
              "write-back that needs a run waits behind");
  Block d = words_block(0x0D0D0D0D);
  auto encoded_d = zf::codec::compress(d);
  test.expect(!store.write(128, encoded_d.size, encoded_d.bytes.data()) && store.waiting_count() == 3,
              "write-back of a waiting block waits behind its earlier one");
  fill = store.read(128);
  test.expect(fill.forwarded && zf::codec::decompress(fill.size, fill.segments.data()).block == d,
              "fill served from the newest waiting write-back");
  test.expect(counters.heap_exhaustion_events == 1, "later waits are not new exhaustion events");

  // A raise that is still too small places what fits and counts again
  store.set_heap_limit(config.heap_base + 5 * kSegBytes);
  test.expect(store.waiting_count() == 2 && counters.heap_exhaustion_events == 2,
              "one segment more places one block");
  store.set_heap_limit(config.heap_base + 4096);
  test.expect(!store.waiting(), "raised limit places the waiting blocks");
  test.expect(store.decode(128) == d && store.decode(256) == b && store.decode(0) == c,
              "every block decodes to its last write-back");
}

void smt_entry_checks(Case& test) {
  test.expect(!smt_invalid(0) && !smt_invalid(pack_smt(SmtEntry{4, 4, 77})) &&
                  !smt_invalid(pack_smt(SmtEntry{1, 3, 5})),
              "written entries are valid");
  test.expect(smt_invalid(pack_smt(SmtEntry{5, 4, 0})) && smt_invalid(pack_smt(SmtEntry{1, 5, 0})),
              "size or capacity above 4");
  test.expect(smt_invalid(pack_smt(SmtEntry{3, 2, 0})), "size above a nonzero capacity");
  test.expect(smt_invalid(pack_smt(SmtEntry{1, 0, 0})), "size with no run");
  test.expect(smt_invalid(pack_smt(SmtEntry{0, 0, 9})), "run base with no run");
  test.expect(smt_invalid(uint64_t(1) << 6) && smt_invalid(uint64_t(1) << 63), "reserved bits");

  // A fill that finds an invalid entry fails and installs nothing
  SliceModel model(small_config(Variant::U, 1024, 16));
  Segment line{};
  line[8] = 0x05;
  model.mem_store().dram_back_door().write(model.config().store.smt_base, line);
  Result bad = model.read(128);
  test.expect(bad.error && !model.find(128), "fill of an invalid entry fails");
  Result good = model.read(0);
  test.expect(!good.error && good.outcome == Outcome::Miss, "other entry of the line still served");
}

void unsupported_address(Case& test) {
  SliceModel model(small_config(Variant::U, 1024, 16));
  uint64_t beyond = model.config().store.covered_bytes;
  Sector data{};
  data.fill(1);
  Result read = model.read(beyond);
  Result write = model.write(beyond + 64, data, ~uint64_t(0));
  model.maintain(MaintOp::CleanInvalidate, beyond);
  const Counters& counters = model.counters();
  test.expect(read.error && write.error, "requests at or above SMT_SIZE get an error");
  test.expect(counters.read_misses + counters.write_misses + counters.read_hits + counters.write_hits == 0,
              "unsupported requests are not counted");
  test.expect(model.traffic().total_read() == 0 && model.pool_contents(0).empty(), "nothing moved");
  Result last = model.read(beyond - 128);
  test.expect(!last.error && last.outcome == Outcome::Miss, "last covered block served");
}

// Random traffic against a flat memory

struct RandomRun {
  Config config;
  unsigned footprint_blocks;
  unsigned hot_blocks;
  unsigned requests;
  uint64_t seed;
};

void random_against_flat(Case& test, const RandomRun& run) {
  SliceModel model(run.config);
  std::unordered_map<uint64_t, Block> reference;
  wl::Random random(run.seed);
  uint64_t mismatches = 0;
  bool invariants = true;
  std::string why;

  for (unsigned n = 0; n < run.requests; ++n) {
    bool hot = random.below(2) == 0;
    uint64_t block = (hot ? random.below(run.hot_blocks) : random.below(run.footprint_blocks)) * 128;
    unsigned half = unsigned(random.below(2));
    uint64_t addr = block + 64 * half;
    unsigned action = unsigned(random.below(100));

    if (action < 30) {
      // Write a sector of some kind, one write in four with random strobes
      wl::Kind kind = wl::Kind(random.below(wl::kKinds));
      Block data = wl::make_block(kind, wl::IntegerForm(random.below(3)), run.seed, block, n + 1);
      uint64_t strobes = random.below(4) == 0 ? random.next() : ~uint64_t(0);
      Sector sector = sector_of(data, half);
      model.write(addr, sector, strobes);
      Block& expected = reference[block];
      for (unsigned i = 0; i < 64; ++i) {
        if ((strobes >> i) & 1) expected[64 * half + i] = sector[i];
      }
    } else if (action < 31) {
      model.maintain(random.below(2) ? MaintOp::Clean : MaintOp::CleanInvalidate, addr);
    } else {
      Result result = model.read(addr);
      Block expected = reference.count(block) ? reference[block] : Block{};
      if (result.error || result.data != sector_of(expected, half)) ++mismatches;
    }

    if (n == run.requests / 2) model.maintain_all(MaintOp::CleanInvalidate);
    if (n % 2000 == 0 && invariants && !model.check(&why)) invariants = false;
  }
  test.expect(mismatches == 0, text(mismatches) + " read mismatches");
  test.expect(invariants, "invariants: " + why);
  test.expect(model.model_errors() == 0, "image self-checks failed");

  // Every block reads back through peek, then through memory after a clean
  bool peek_ok = true;
  for (uint64_t b = 0; b < run.footprint_blocks; ++b) {
    Block expected = reference.count(b * 128) ? reference[b * 128] : Block{};
    if (model.peek_block(b * 128) != expected) peek_ok = false;
  }
  test.expect(peek_ok, "peek agrees with the flat memory");
  model.maintain_all(MaintOp::Clean);
  bool memory_ok = true;
  for (uint64_t b = 0; b < run.footprint_blocks; ++b) {
    Block expected = reference.count(b * 128) ? reference[b * 128] : Block{};
    Block stored = run.config.variant == Variant::C ? model.flat_dram().peek(b * 128)
                                                    : model.mem_store().decode(b * 128);
    if (stored != expected) memory_ok = false;
  }
  test.expect(memory_ok, "memory after a whole-slice clean agrees with the flat memory");

  // The run must have reached the interesting paths
  const Counters& counters = model.counters();
  test.expect(counters.evictions > 0 && counters.write_backs > 0, "evictions with write-backs");
  if (run.config.comp_enable) {
    test.expect(counters.recomp_committed > 0 && counters.compressed_read_hits > 0 &&
                    counters.store_backs > 0 && counters.growth_installs > 0,
                "recompression, compressed hits, store-backs and growth all seen");
  }
  if (run.config.variant == Variant::U) {
    test.expect(counters.metadata_hits > 0 && counters.metadata_misses > 0, "metadata cache used");
  }
}

// Directed workloads on the model

void latency_sequence(Case& test) {
  Config config;
  SliceModel model(config);
  unsigned sets = config.num_sets;
  using wl::latency_addr;
  uint64_t compressed = latency_addr(wl::kLatencyCompressedTag, wl::kLatencyCompressedSet, sets);
  uint64_t ticker = latency_addr(wl::kLatencyTickTag, wl::kLatencyTickSet, sets);
  model.flat_dram().preload(compressed, words_block(wl::kLatencyCompressedWord));
  auto random_block = [](uint64_t addr) {
    return wl::make_block(wl::Kind::Random, wl::IntegerForm::SmallRange, wl::kLatencyDataSeed, addr, 0);
  };
  model.flat_dram().preload(ticker, random_block(ticker));
  for (unsigned t = 1; t <= 32; ++t) {
    uint64_t addr = latency_addr(t, wl::kLatencyChainSet, sets);
    model.flat_dram().preload(addr, random_block(addr));
  }

  model.read(compressed);
  model.read(compressed + 64);
  model.read(ticker);
  uint32_t id = *model.find(compressed);
  test.expect(model.entry(id).size == 1 && model.counters().recomp_committed == 1,
              "step 3 compresses the block to size 1");
  unsigned miss_walks = 0;
  for (unsigned t = 1; t <= 32; ++t) miss_walks += model.read(latency_addr(t, wl::kLatencyChainSet, sets)).walk;
  test.expect(miss_walks == 0, "step 4 misses find no partial match and walk no node");

  Result raw = model.read(latency_addr(1, wl::kLatencyChainSet, sets));
  test.expect(raw.outcome == Outcome::RawHit && raw.links == 0 && raw.walk == 0, "raw hit with no chain");
  for (unsigned k = 1; k <= 8; ++k) {
    Result chained = model.read(latency_addr(33 - 2 * k, wl::kLatencyChainSet, sets));
    test.expect(chained.outcome == Outcome::RawHit && chained.links == k && chained.walk == k,
                "raw hit at chain position " + text(k) + ", walked " + text(chained.walk));
  }
  Result hit = model.read(compressed);
  test.expect(hit.outcome == Outcome::CompressedHit && hit.size_at_lookup == 1 && hit.links == 0,
              "compressed hit of size 1 in a primary way");
}

void idle_sequence(Case& test) {
  Config config;
  SliceModel model(config);
  for (unsigned i = 0; i < wl::kIdleBlocks; ++i) {
    uint64_t warm = 128 * i;
    uint64_t cold = wl::kIdleMissBase + 128 * i;
    model.flat_dram().preload(
        warm, wl::make_block(wl::Kind::Pointer, wl::IntegerForm::SmallRange, wl::kIdleDataSeed, warm, 0));
    model.flat_dram().preload(
        cold, wl::make_block(wl::Kind::Random, wl::IntegerForm::SmallRange, wl::kIdleDataSeed, cold, 0));
  }
  for (unsigned i = 0; i < wl::kIdleBlocks; ++i) model.read(128 * i);
  for (unsigned i = 0; i < wl::kIdleBlocks; ++i) model.read(128 * i + 64);
  bool ready = model.pool_contents(0).size() == wl::kIdleBlocks && model.counters().recomp_offered == 0;
  for (uint32_t id : model.pool_contents(0)) ready = ready && model.pools().referenced(id);
  test.expect(ready, "step 1 leaves 64 referenced raw blocks in pool 0");

  for (unsigned i = 0; i < wl::kIdleBlocks; ++i) model.read(wl::kIdleMissBase + 128 * i);
  test.expect(model.counters().recomp_offered >= wl::kIdleBlocks,
              "the miss stream offers at least 64 blocks, saw " + text(model.counters().recomp_offered));
  test.expect(model.counters().recomp_started == wl::kIdleBlocks, "every promoted block recompressed once");
}

void workload_generator(Case& test) {
  wl::DataMap map(wl::kMixedFootprint, wl::kMixedDataSeed);
  std::vector<unsigned> pages;
  for (unsigned k = 0; k < wl::kKinds; ++k) pages.push_back(map.pages_of(wl::Kind(k)));
  test.expect(pages == std::vector<unsigned>{820, 819, 819, 819, 819}, "equal page shares");
  wl::DataMap again(wl::kMixedFootprint, wl::kMixedDataSeed);
  bool same = true;
  for (uint64_t addr = 0; addr < wl::kMixedFootprint; addr += 4096 * 37) {
    same = same && map.kind_of(addr) == again.kind_of(addr) && map.block(addr, 3) == again.block(addr, 3);
  }
  test.expect(same, "generator is deterministic");

  wl::RequestStream first(map, wl::kMixedStreamSeed, false);
  wl::RequestStream second(map, wl::kMixedStreamSeed, false);
  unsigned writes = 0;
  bool aligned = true;
  bool equal = true;
  for (unsigned n = 0; n < 64000; ++n) {
    wl::Request r = first.next();
    wl::Request s = second.next();
    equal = equal && r.addr == s.addr && r.write == s.write && r.data == s.data;
    aligned = aligned && r.addr % 64 == 0 && r.addr < wl::kMixedFootprint;
    writes += r.write;
  }
  test.expect(equal && aligned, "request stream repeats and stays in the footprint");
  test.expect(writes > 15000 && writes < 17000, "about a quarter writes: " + text(writes));

  uint64_t zero_page = 0;
  uint64_t random_page = 0;
  while (map.kind_of(zero_page) != wl::Kind::Zero) zero_page += 4096;
  while (map.kind_of(random_page) != wl::Kind::Random) random_page += 4096;
  test.expect(zf::codec::compress(map.block(zero_page, 0)).size == 0, "zero page block has size 0");
  test.expect(zf::codec::compress(map.block(random_page, 0)).size == kRawSize, "random block is raw");
}

}  // namespace

int main() {
  run_case("pool_tick_hand_worked", pool_tick_hand_worked);
  run_case("victim_search_bounds", victim_search_bounds);
  run_case("move_log_hand_worked", move_log_hand_worked);
  run_case("install_slot_order", install_slot_order);
  run_case("partial_tag_walk", partial_tag_walk);
  run_case("victim_pointer_rotation", victim_pointer_rotation);
  run_case("node_free_on_eviction", node_free_on_eviction);
  run_case("pool_model_sequence", pool_model_sequence);
  run_case("stepped_against_whole", stepped_against_whole);
  run_case("pending_victim_steps", pending_victim_steps);
  run_case("compressed_hit_and_growth", compressed_hit_and_growth);
  run_case("reclaim_at_watermark", reclaim_at_watermark);
  run_case("queue_drop_rule", queue_drop_rule);
  run_case("comp_disabled", comp_disabled);
  run_case("maintenance_ops", maintenance_ops);
  run_case("whole_slice_walk", whole_slice_walk);
  run_case("smt_entry_packing", smt_entry_packing);
  run_case("metadata_cache", metadata_cache);
  run_case("run_allocation", run_allocation);
  run_case("stack_spill_refill", stack_spill_refill);
  run_case("store_run_life", store_run_life);
  run_case("heap_exhaustion", heap_exhaustion);
  run_case("smt_entry_checks", smt_entry_checks);
  run_case("unsupported_address", unsupported_address);

  // Random traffic: small slices with heavy eviction, then full size
  Config small_c = small_config(Variant::C, 0, 32);
  Config small_u = small_config(Variant::U, 0, 32);
  Config full_u;
  full_u.variant = Variant::U;
  Config full_c_off;
  full_c_off.comp_enable = false;
  run_case("random_small_c", [&](Case& test) { random_against_flat(test, {small_c, 2048, 96, 60000, 21}); });
  run_case("random_small_u", [&](Case& test) { random_against_flat(test, {small_u, 2048, 96, 60000, 22}); });
  run_case("random_full_u", [&](Case& test) { random_against_flat(test, {full_u, 65536, 4096, 200000, 23}); });
  run_case("random_full_c_off",
           [&](Case& test) { random_against_flat(test, {full_c_off, 65536, 4096, 100000, 24}); });

  run_case("latency_sequence", latency_sequence);
  run_case("idle_sequence", idle_sequence);
  run_case("workload_generator", workload_generator);

  std::printf("model: %u passed, %u failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
