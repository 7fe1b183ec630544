// Pool movements against the transaction model

#include <algorithm>
#include <cstdio>
#include <deque>
#include <optional>
#include <set>
#include <vector>

#include "zf_slice_model.h"
#include "zf_top_miss_monitor.h"
#include "zf_top_rig.h"
#include "zf_workload.h"

namespace {

std::vector<zf::model::Move> probe_moves;
std::array<uint64_t, 8> probe_move_counts{};

}  // namespace

// Pool probe, called from every bound instance once per movement
extern "C" void zf_top_pool_move(unsigned kind, unsigned tag_id, unsigned pool_from,
                                 unsigned pool_to) {
  probe_moves.push_back(
      zf::model::Move{zf::model::MoveKind(kind & 7), tag_id, pool_from & 7, pool_to & 7});
  ++probe_move_counts[kind & 7];
}

namespace zf::top {

std::array<uint64_t, 8> pool_move_counts() { return probe_move_counts; }

namespace {

using model::Move;
using model::MoveKind;

constexpr unsigned kRequests = 4000;
constexpr unsigned kRecentBlocks = 48;
// Quiet cycles after a response before the next request is issued
constexpr uint64_t kQuietCycles = 24;
constexpr uint64_t kQuietLimit = 600;
// A reference or tick reaches the engine this many cycles after its request
// is accepted at the earliest, so a search seen later is placed behind it
constexpr uint64_t kLookupCycles = 3;
// A hit block counts as busy for a search this long after its response,
// because a store-back or growth MSHR holds it until its install
constexpr uint64_t kBusyTail = 64;
// Requests of the DRAM traffic stream after its write pass, and the merges printed
constexpr uint64_t kFillStreamRequests = 16384;
constexpr unsigned kShownMerges = 40;

// Order in which unexpected movements of one cycle advance the model
unsigned order(MoveKind kind) {
  switch (kind) {
    case MoveKind::TickPromote:
    case MoveKind::TickDemote:
      return 0;
    case MoveKind::Insert:
    case MoveKind::Remove:
      return 1;
    case MoveKind::Return:
      return 2;
    default:
      return 3;
  }
}

struct Issued {
  uint64_t number;
  bool write;
  uint64_t addr;
  std::array<uint8_t, kSectorBytes> data;
  uint64_t accepted;
  uint64_t answered;
  bool begun = false;
  bool miss = false;
  bool held = false;
  std::optional<uint32_t> hit_tag;
};

// Expected movements of one model step, in the model's order
struct Step {
  uint64_t request;
  const char* what;
  std::deque<Move> moves;
};

class PoolLockstep {
 public:
  PoolLockstep(TestContext& context, model::SliceModel& slice)
      : context_(context), model_(slice) {
    model_.set_move_observer([this](const Move& move) { produced_.push_back(move); });
  }

  bool failed() const { return failed_; }
  uint64_t observed() const { return observed_; }
  const std::array<uint64_t, 8>& kinds() const { return kinds_; }

  Issued& issue(bool write, uint64_t addr, const std::array<uint8_t, kSectorBytes>& data,
                uint64_t accepted) {
    requests_.push_back(Issued{requests_.size(), write, addr, data, accepted, ~uint64_t(0)});
    return requests_.back();
  }

  // Match the movements seen in one cycle against the model. Those that open
  // steps expect are taken first, then the rest advance the model with ticks
  // and installs ahead of searches.
  void observe(const std::vector<Move>& group, uint64_t cycle) {
    if (failed_) return;
    cycle_ = cycle;
    std::vector<Move> rest;
    for (const Move& move : group) {
      ++kinds_[unsigned(move.kind) & 7];
      if (context_.verbose)
        std::printf("    seen at %llu: %s\n", static_cast<unsigned long long>(cycle),
                    describe(move).c_str());
      if (!take(move, group.size())) rest.push_back(move);
    }
    observed_ += group.size();
    std::stable_sort(rest.begin(), rest.end(), [](const Move& a, const Move& b) {
      return order(a.kind) < order(b.kind);
    });

    // Retry a movement that no step gave after the others of its cycle,
    // because two searches can report in one cycle and the second one's
    // movements need the first one's step taken before they are searched
    std::vector<Move> deferred;
    for (const Move& move : rest) {
      if (!match(move, group.size(), cycle, false)) deferred.push_back(move);
    }
    for (const Move& move : deferred) {
      if (!match(move, group.size(), cycle, true)) return;
    }
  }

  // Apply every remaining request and check that nothing expected is left
  void finish() {
    if (failed_) return;
    cycle_ = ~uint64_t(0);
    evict_pending();
    while (next_begin_ < requests_.size()) {
      while (!install_owner_.empty()) install_next();
      begin_next();
    }
    while (!install_owner_.empty()) install_next();
    for (const Step& step : steps_) {
      if (step.moves.empty()) continue;
      mismatch(step.request, "nothing", step.moves.front(), step.what);
      return;
    }
  }

 private:
  bool match(const Move& seen, size_t window, uint64_t cycle, bool report) {
    if (take(seen, window)) return true;

    // Advance the model until the seen kind of step has given movements
    const size_t open = steps_.size();
    searched_ = false;
    while (steps_.size() == open && advance(seen, cycle)) {
    }
    if (steps_.size() != open && take(seen, window)) return true;
    if (!report) return false;

    const Step* oldest = nullptr;
    for (const Step& step : steps_)
      if (!step.moves.empty()) {
        oldest = &step;
        break;
      }
    const uint64_t request = oldest ? oldest->request : last_request();
    if (oldest)
      mismatch(request, describe(seen).c_str(), oldest->moves.front(), oldest->what);
    else
      mismatch_none(request, seen);
    return false;
  }

  // The seen movement among the first moves of every open step
  bool take(const Move& seen, size_t window) {
    for (auto step = steps_.begin(); step != steps_.end(); ++step) {
      const size_t depth = std::min(window, step->moves.size());
      for (size_t i = 0; i < depth; ++i) {
        if (!(step->moves[i] == seen)) continue;
        step->moves.erase(step->moves.begin() + long(i));
        if (step->moves.empty()) steps_.erase(step);
        if (seen.kind == MoveKind::Victim) pending_.push_back({seen.tag_id, seen.from, cycle_});
        return true;
      }
    }
    return false;
  }

  bool advance(const Move& seen, uint64_t cycle) {
    switch (seen.kind) {
      case MoveKind::Rotate:
      case MoveKind::Victim:
      case MoveKind::SearchPromote:
        return search(cycle);
      case MoveKind::Return:
        return refuse(seen);
      case MoveKind::Insert:
      case MoveKind::Remove:
        evict_pending();
        if (model_.pending_installs() == 0) {
          while (next_begin_ < requests_.size() && model_.pending_installs() == 0) begin_next();
          if (model_.pending_installs() == 0) return false;
        }
        install_next();
        return true;
      default:
        evict_pending();
        if (next_begin_ >= requests_.size()) return false;
        begin_next();
        return true;
    }
  }

  // Lookups of requests that reached the engine before the search started
  bool search(uint64_t cycle) {
    if (searched_) return false;
    searched_ = true;
    evict_pending();
    while (next_begin_ < requests_.size() &&
           requests_[next_begin_].accepted + kLookupCycles <= cycle)
      begin_next();

    // Hit blocks still in flight, or held by a store-back or growth MSHR
    std::set<uint32_t> busy;
    for (size_t i = next_begin_ > 4 ? next_begin_ - 4 : 0; i < next_begin_; ++i) {
      const Issued& request = requests_[i];
      if (!request.hit_tag) continue;
      const uint64_t tail = request.held ? kBusyTail : 0;
      if (request.accepted <= cycle && cycle <= request.answered + tail)
        busy.insert(*request.hit_tag);
    }
    produced_.clear();
    model_.pick_victim([&](uint32_t id) { return busy.count(id) != 0; });
    model_.recompress();
    push_step(last_request(), "global victim search");
    return true;
  }

  bool refuse(const Move& seen) {
    for (auto pending = pending_.begin(); pending != pending_.end(); ++pending) {
      if (pending->tag_id != seen.tag_id) continue;
      produced_.clear();
      model_.refuse_victim(pending->tag_id, pending->pool);
      pending_.erase(pending);
      push_step(last_request(), "refused victim");
      return true;
    }
    return false;
  }

  // Victims picked in an earlier cycle have passed their eviction by the
  // time a later lookup or install decides, while one picked in the same
  // cycle as an insert came too late for that install's slot choice
  void evict_pending() {
    auto kept = pending_.begin();
    for (const Pending& pending : pending_) {
      if (pending.cycle < cycle_)
        model_.evict_victim(pending.tag_id);
      else
        *kept++ = pending;
    }
    pending_.erase(kept, pending_.end());
  }

  void begin_next() {
    Issued& request = requests_[next_begin_++];

    // An older miss to the same block installs first
    const uint64_t block = request.addr & ~uint64_t(kBlockBytes - 1);
    for (uint64_t owner : install_owner_) {
      if ((requests_[owner].addr & ~uint64_t(kBlockBytes - 1)) != block) continue;
      while (!install_owner_.empty()) {
        const bool last = install_owner_.front() == owner;
        install_next();
        if (last) break;
      }
      break;
    }

    produced_.clear();
    model::Sector data;
    std::copy(request.data.begin(), request.data.end(), data.begin());
    const model::Result result = request.write
                                     ? model_.begin_write(request.addr, data, ~uint64_t(0))
                                     : model_.begin_read(request.addr);
    request.begun = true;
    request.miss = result.outcome == model::Outcome::Miss;
    if (!request.miss) request.hit_tag = result.tag_id;
    request.held = result.store_back || result.growth;
    if (request.miss && !result.error) install_owner_.push_back(request.number);
    push_step(request.number, request.miss ? "tick of its miss" : "hit");
  }

  void install_next() {
    const uint64_t owner = install_owner_.front();
    install_owner_.pop_front();
    produced_.clear();
    model_.finish_install();
    push_step(owner, "install of its miss");
  }

  void push_step(uint64_t request, const char* what) {
    if (context_.verbose)
      for (const Move& move : produced_)
        std::printf("    model request %llu %s: %s\n", static_cast<unsigned long long>(request),
                    what, describe(move).c_str());
    if (!produced_.empty())
      steps_.push_back(Step{request, what, {produced_.begin(), produced_.end()}});
    produced_.clear();
  }

  uint64_t last_request() const { return requests_.empty() ? 0 : requests_.size() - 1; }

  void mismatch(uint64_t request, const char* seen, const Move& expected, const char* what) {
    failed_ = true;
    const Issued& issued = requests_[std::min<uint64_t>(request, last_request())];
    context_.errors.fail(
        "lockstep.mismatch",
        strf("request %llu (%s 0x%012llx, %s): expected %s, seen %s",
             static_cast<unsigned long long>(request), issued.write ? "write" : "read",
             static_cast<unsigned long long>(issued.addr), what, describe(expected).c_str(),
             seen));
  }

  void mismatch_none(uint64_t request, const Move& seen) {
    failed_ = true;
    const Issued& issued = requests_[std::min<uint64_t>(request, last_request())];
    context_.errors.fail("lockstep.mismatch",
                         strf("request %llu (%s 0x%012llx): expected no movement, seen %s",
                              static_cast<unsigned long long>(request),
                              issued.write ? "write" : "read",
                              static_cast<unsigned long long>(issued.addr),
                              describe(seen).c_str()));
  }

  TestContext& context_;
  model::SliceModel& model_;
  std::vector<Issued> requests_;
  size_t next_begin_ = 0;
  std::deque<uint64_t> install_owner_;
  std::deque<Step> steps_;
  std::vector<Move> produced_;
  struct Pending {
    uint32_t tag_id;
    unsigned pool;
    uint64_t cycle;
  };
  std::vector<Pending> pending_;
  uint64_t cycle_ = 0;
  bool searched_ = false;
  uint64_t observed_ = 0;
  std::array<uint64_t, 8> kinds_{};
  bool failed_ = false;
};

// The comparison itself, fed from a second model that reclaims on its own.
// A correct stream must pass and a stream with one movement changed must not.
bool replay_stream(TestContext& context, uint64_t seed, long planted, uint64_t* observed) {
  model::Config config;
  config.num_sets = kNumSets;
  model::SliceModel golden(config);
  std::vector<Move> moves;
  golden.set_move_observer([&](const Move& move) { moves.push_back(move); });
  config.external_reclaim = true;
  model::SliceModel slice(config);
  PoolLockstep lockstep(context, slice);

  Random random(seed);
  std::deque<uint64_t> recent;
  const uint64_t footprint_blocks = 4 * kArrayBytes / kBlockBytes;
  long count = 0;
  for (unsigned i = 0; i < kRequests && !lockstep.failed(); ++i) {
    uint64_t block = !recent.empty() && random.below(10) < 3
                         ? recent[random.below(recent.size())]
                         : random.below(footprint_blocks) * kBlockBytes;
    recent.push_back(block);
    if (recent.size() > kRecentBlocks) recent.pop_front();
    const uint64_t addr = block + kSectorBytes * random.below(2);
    const bool write = random.below(4) == 0;
    const auto data = random_sector(random);
    model::Sector sector;
    std::copy(data.begin(), data.end(), sector.begin());

    // Deliver the request's movements in cycles of one to three
    moves.clear();
    if (write)
      golden.write(addr, sector, ~uint64_t(0));
    else
      golden.read(addr);
    const uint64_t accepted = 1000 * uint64_t(i);
    lockstep.issue(write, addr, data, accepted).answered = accepted + 10;
    uint64_t cycle = accepted + 100;
    for (size_t next = 0; next < moves.size() && !lockstep.failed(); ++cycle) {
      const size_t size = std::min<size_t>(1 + random.below(3), moves.size() - next);
      std::vector<Move> group(moves.begin() + long(next), moves.begin() + long(next + size));
      for (Move& move : group)
        if (count++ == planted) move.tag_id ^= 1;
      if (size > 1) std::swap(group.front(), group.back());
      lockstep.observe(group, cycle);
      next += size;
    }
  }
  lockstep.finish();
  const auto& kinds = lockstep.kinds();
  std::printf("  %llu movements replayed (%llu inserts, %llu tick moves, %llu victims, "
              "%llu search promotions)%s, %s\n",
              static_cast<unsigned long long>(lockstep.observed()),
              static_cast<unsigned long long>(kinds[0]),
              static_cast<unsigned long long>(kinds[1] + kinds[2]),
              static_cast<unsigned long long>(kinds[4]), static_cast<unsigned long long>(kinds[7]),
              planted >= 0 ? " with one changed" : "",
              lockstep.failed() ? "mismatch reported" : "no mismatch");
  *observed = lockstep.observed();
  return !lockstep.failed() && lockstep.observed() > 0;
}

void check_replays(TestContext& context, uint64_t seed) {
  // Replay a correct stream
  uint64_t total = 0;
  const bool clean = replay_stream(context, seed, -1, &total);
  context.require(clean, strf("a stream from the model itself matches (seed %llu)",
                              static_cast<unsigned long long>(seed)));

  // Replay streams with one tag ID changed, which must be caught
  for (long planted : {7L, long(total / 2), long(total) - 2}) {
    TestContext scratch;
    uint64_t observed = 0;
    const bool passed = replay_stream(scratch, seed, planted, &observed);
    context.require(!passed && scratch.errors.fired("lockstep.mismatch"),
                    strf("movement %ld changed is reported (seed %llu)", planted,
                         static_cast<unsigned long long>(seed)));
  }
}

void pool_lockstep_checker(TestContext& context) { check_replays(context, context.seed); }

// The same checks on seeds 0 to 20. Seeds 10 and 11 give a cycle that holds
// the victim of one search and the promotion of the next.
void pool_lockstep_checker_seeds(TestContext& context) {
  for (uint64_t seed = 0; seed <= 20; ++seed) {
    std::printf("  seed %llu\n", static_cast<unsigned long long>(seed));
    check_replays(context, seed);
  }
}

// Single requests on a footprint four times the array, with a share of
// repeats so that references, promotions and demotions occur
void pool_lockstep(TestContext& context) {
  RigOptions options;
  options.smt_size = 4 * kArrayBytes;
  options.cycle_limit = 4000000;
  TopRig rig(context, options);

  model::Config config;
  config.num_sets = kNumSets;
  config.external_reclaim = true;
  model::SliceModel slice(config);
  PoolLockstep lockstep(context, slice);

  // Collect the probe reports of each cycle
  Bench& bench = rig.bench();
  uint64_t last_move = 0;
  bool checking = false;
  Watcher watcher([&] {
    if (probe_moves.empty()) return;
    if (checking) lockstep.observe(probe_moves, bench.cycle());
    last_move = bench.cycle();
    probe_moves.clear();
  });
  bench.attach(watcher);
  probe_moves.clear();
  if (!rig.start()) return;
  context.require(probe_moves.empty() && last_move == 0, "no pool movement before traffic");
  checking = true;

  Random random(context.seed);
  std::deque<uint64_t> recent;
  const uint64_t footprint_blocks = options.smt_size / kBlockBytes;
  for (unsigned i = 0; i < kRequests && rig.ok() && !lockstep.failed(); ++i) {
    // Pick a fresh block or a recent one
    uint64_t block;
    if (!recent.empty() && random.below(10) < 3)
      block = recent[random.below(recent.size())];
    else
      block = random.below(footprint_blocks) * kBlockBytes;
    recent.push_back(block);
    if (recent.size() > kRecentBlocks) recent.pop_front();
    const uint64_t addr = block + kSectorBytes * random.below(2);
    const bool write = random.below(4) == 0;
    const auto data = random_sector(random);

    // Issue it alone and wait for quiet
    const uint64_t accepted = bench.cycle();
    Issued& issued = lockstep.issue(write, addr, data, accepted);
    rig.run_one(write ? write_full(uint8_t(i & 15), addr, data)
                      : UpRequest::read(uint8_t(i & 15), addr));
    issued.answered = bench.cycle();
    const uint64_t answered = issued.answered;
    bench.run_until(
        [&] { return bench.cycle() - std::max(last_move, answered) >= kQuietCycles; },
        kQuietLimit, "quiet pools after a request");
    if (i % 500 == 499)
      std::printf("  %u requests, %llu movements matched\n", i + 1,
                  static_cast<unsigned long long>(lockstep.observed()));
  }

  // Resume paused background work with hits on a resident block, then
  // close the comparison
  for (unsigned i = 0; i < 3 && rig.ok() && !lockstep.failed(); ++i) {
    const uint64_t addr = recent.back();
    Issued& issued = lockstep.issue(false, addr, {}, bench.cycle());
    rig.run_one(UpRequest::read(0, addr));
    issued.answered = bench.cycle();
  }
  bench.run(200);
  checking = false;
  const auto& kinds = lockstep.kinds();
  std::printf("  movements seen: %llu inserts, %llu tick promotions, %llu tick demotions, "
              "%llu rotations, %llu victims, %llu removals, %llu returns, %llu search promotions\n",
              static_cast<unsigned long long>(kinds[0]), static_cast<unsigned long long>(kinds[1]),
              static_cast<unsigned long long>(kinds[2]), static_cast<unsigned long long>(kinds[3]),
              static_cast<unsigned long long>(kinds[4]), static_cast<unsigned long long>(kinds[5]),
              static_cast<unsigned long long>(kinds[6]), static_cast<unsigned long long>(kinds[7]));
  context.require(lockstep.observed() > 0, "pool movements observed (no pool movements observed)");
  if (lockstep.observed() == 0) return;
  context.require(kinds[0] > 0 && kinds[4] > 0, "inserts and victim picks observed");

  // Expected movements left over count only when the traffic ran to its end
  if (rig.ok()) lockstep.finish();
  rig.finish();
}


// The fill comparison's requests and timing (the DRAM traffic workload at 128
// sets, variant C, COMP_ENABLE clear, one request at a time, each pushed as
// soon as the previous one is answered), with every pool movement matched
// against the model as in the pool lockstep. Requests that merge into an MSHR
// instead of hitting are printed, because a merge sends no reference.
void fills_pool_lockstep(TestContext& context) {
  const uint64_t footprint = 8 * kArrayBytes;
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  options.smt_size = footprint;
  options.cycle_limit = 60000000;
  TopRig rig(context, options);
  rig.master().config().max_outstanding = 1;

  model::Config config;
  config.num_sets = kNumSets;
  config.variant = model::Variant::C;
  config.comp_enable = false;
  config.store.covered_bytes = footprint;
  model::SliceModel shadow(config);
  config.external_reclaim = true;
  model::SliceModel slice(config);
  PoolLockstep lockstep(context, slice);
  uint64_t shadow_fills = 0;
  uint64_t lockstep_fills = 0;
  shadow.meter().observer = [&](const model::DramAccess& access) {
    if (!access.write && access.kind == model::DramKind::Data) ++shadow_fills;
  };
  slice.meter().observer = [&](const model::DramAccess& access) {
    if (!access.write && access.kind == model::DramKind::Data) ++lockstep_fills;
  };

  // Collect the probe reports of each cycle and count block reads
  Bench& bench = rig.bench();
  uint64_t design_fills = 0;
  bool checking = false;
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.ar.fire()) ++design_fills;
    if (probe_moves.empty()) return;
    if (checking) lockstep.observe(probe_moves, bench.cycle());
    probe_moves.clear();
  });
  bench.attach(watcher);
  MissMonitor monitor(bench);
  probe_moves.clear();
  if (!rig.start(false)) return;
  checking = true;
  workload::DataMap map(footprint, workload::kMixedDataSeed);

  // Issue one request and wait for its answer
  uint64_t number = 0;
  unsigned merges = 0;
  auto step = [&](const workload::Request& request) {
    std::array<uint8_t, kSectorBytes> data{};
    std::copy(request.data.begin(), request.data.end(), data.begin());
    Issued& issued = lockstep.issue(request.write, request.addr, data, bench.cycle());
    const uint64_t merged_before = monitor.accepted[kOpenMerge];
    const uint8_t id = uint8_t(number % kIdCount);
    rig.master().push(request.write
                          ? UpRequest::write_sector(id, request.addr, request.data.data(), request.strobes)
                          : UpRequest::read(id, request.addr));
    if (!rig.drain(400000)) return false;
    issued.answered = bench.cycle();
    if (request.write)
      shadow.write(request.addr, request.data, request.strobes);
    else
      shadow.read(request.addr);
    if (monitor.accepted[kOpenMerge] != merged_before && merges++ < kShownMerges)
      std::printf("  request %llu, %s 0x%llx merged into an MSHR\n", static_cast<unsigned long long>(number),
                  request.write ? "write" : "read", static_cast<unsigned long long>(request.addr));
    ++number;
    return rig.ok() && !lockstep.failed();
  };
  auto report = [&](const char* what) {
    std::printf("  %s: %llu requests, %llu movements matched, %u merges; fills: design %llu, lockstep "
                "model %llu, reclaiming model %llu\n",
                what, static_cast<unsigned long long>(number),
                static_cast<unsigned long long>(lockstep.observed()), merges,
                static_cast<unsigned long long>(design_fills),
                static_cast<unsigned long long>(lockstep_fills),
                static_cast<unsigned long long>(shadow_fills));
    std::fflush(stdout);
  };

  // Write pass, then the requests of the stream
  workload::WritePass pass(map);
  bool running = true;
  while (running && !pass.done()) {
    running = step(pass.next());
    if (number % 4096 == 0) report("write pass");
  }
  workload::RequestStream stream(map, workload::kMixedStreamSeed, false);
  for (uint64_t i = 0; running && i < kFillStreamRequests; ++i) {
    running = step(stream.next());
    if ((i + 1) % 2048 == 0) report("stream");
  }
  report("end");
  bench.run(200);
  checking = false;
  context.require(lockstep.observed() > 0, "pool movements observed");
  if (rig.ok()) lockstep.finish();
  context.require(running, "every request answered with matching pool movements");
  rig.finish();
}

// Link nodes of one link bank taken, released and taken again. Sets 1 and 5
// share link bank 1. Set 1 fills its primary ways and three nodes, the nodes
// of rows 1 and 0 are emptied by invalidation in that order, and five more
// blocks follow, so the free list must hand out row 0, then row 1, and only
// then the never-used row 3. Set 5 then takes row 4 from the counter.
void node_reuse(TestContext& context) {
  RigOptions options;
  options.smt_size = 4 * kArrayBytes;
  TopRig rig(context, options);

  // Collect the inserts reported by the pool probe
  Bench& bench = rig.bench();
  std::vector<uint32_t> inserted;
  std::vector<uint32_t> removed;
  Watcher watcher([&] {
    for (const Move& move : probe_moves) {
      if (move.kind == MoveKind::Insert) inserted.push_back(move.tag_id);
      if (move.kind == MoveKind::Remove) removed.push_back(move.tag_id);
    }
    probe_moves.clear();
  });
  bench.attach(watcher);
  probe_moves.clear();
  if (!rig.start(false)) return;

  // Run the model beside the design, as a second opinion on each choice
  model::Config config;
  config.num_sets = kNumSets;
  config.comp_enable = false;
  model::SliceModel slice(config);

  constexpr unsigned kBank = 1;
  constexpr unsigned kSetA = kBank;
  constexpr unsigned kSetB = kBank + model::kLinkBanks;
  const uint32_t chained_base = kNumSets * model::kWays;
  auto chained = [&](unsigned row, unsigned slot) {
    return chained_base + (row * model::kLinkBanks + kBank) * 2 + slot;
  };

  // Read one block and check the tag ID of its install
  uint8_t id = 0;
  unsigned checked = 0;
  auto install = [&](uint64_t tag, unsigned set, uint32_t expected, const char* rule) {
    if (bench.stopped()) return;
    inserted.clear();
    const uint64_t block = block_in_set(tag, set);
    rig.run_one(UpRequest::read(uint8_t(id++ & 15), block));
    bench.run(100);
    slice.read(block);
    const auto modelled = slice.find(block);
    context.require(modelled && *modelled == expected,
                    strf("the model installs block 0x%llx as tag %u",
                         static_cast<unsigned long long>(block), expected));
    const bool one = inserted.size() == 1;
    const uint32_t seen = one ? inserted.front() : ~0u;
    if (context.verbose || !one || seen != expected)
      std::printf("  set %u, block 0x%llx (%s): expected tag %u, seen %s\n", set,
                  static_cast<unsigned long long>(block), rule, expected,
                  one ? std::to_string(seen).c_str() : "no single insert");
    context.require(one && seen == expected,
                    strf("block 0x%llx of set %u installed as tag %u (%s)",
                         static_cast<unsigned long long>(block), set, expected, rule));
    ++checked;
  };
  auto invalidate = [&](uint64_t tag, unsigned set) {
    slice.maintain(model::MaintOp::Invalidate, block_in_set(tag, set));
    if (!bench.stopped()) rig.maintain(ZF_MAINT_OP_INVALIDATE, false, block_in_set(tag, set));
  };

  // Fill the primary ways of set 1, then rows 0 to 2 of its link bank
  for (unsigned way = 0; way < model::kWays; ++way)
    install(1 + way, kSetA, kSetA * model::kWays + way, "invalid primary way");
  for (unsigned row = 0; row < 3; ++row) {
    install(17 + 2 * row, kSetA, chained(row, 0), "never-used node");
    install(18 + 2 * row, kSetA, chained(row, 1), "empty slot of a linked node");
  }
  std::printf("  set %u holds 16 primary ways and rows 0 to 2 of link bank %u\n", kSetA, kBank);

  // Release row 1, then row 0
  invalidate(19, kSetA);
  invalidate(20, kSetA);
  invalidate(17, kSetA);
  invalidate(18, kSetA);
  bench.run(200);
  const std::vector<uint32_t> released{chained(1, 0), chained(1, 1), chained(0, 0), chained(0, 1)};
  context.require(removed == released, "the four chained tags of rows 1 and 0 removed in order");
  std::printf("  rows 1 and 0 released in that order (%zu removals seen)\n", removed.size());

  // Released rows come back last in first out, ahead of the counter
  install(23, kSetA, chained(0, 0), "last released node");
  install(24, kSetA, chained(0, 1), "empty slot of a linked node");
  install(25, kSetA, chained(1, 0), "earlier released node");
  install(26, kSetA, chained(1, 1), "empty slot of a linked node");
  install(27, kSetA, chained(3, 0), "never-used node after the stack is empty");

  // Another set of the same bank goes on from the counter
  for (unsigned way = 0; way < model::kWays; ++way)
    install(1 + way, kSetB, kSetB * model::kWays + way, "invalid primary way");
  install(17, kSetB, chained(4, 0), "never-used node of the shared bank");
  std::printf("  %u installs checked\n", checked);
  rig.finish();
}

}  // namespace

void register_lockstep_tests(TestRegistry& registry) {
  registry.add(variant_name("pool_lockstep"), pool_lockstep, 701);
  registry.add(variant_name("pool_lockstep_checker"), pool_lockstep_checker, 702);
  registry.add(variant_name("pool_lockstep_checker_seeds"), pool_lockstep_checker_seeds, 704);
  registry.add(variant_name("node_reuse"), node_reuse, 703);
  if (!kVariantU) registry.add_long(variant_name("fills_pool_lockstep"), fills_pool_lockstep, 611);
}

}  // namespace zf::top
