// Black-box probes of counters, resets and meeting requests

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr uint8_t kMetaId = 0x20;

// Handshakes counted at the pins
struct PinTally {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t unsupported = 0;
  uint64_t block_reads = 0;
  uint64_t block_writes = 0;
  uint64_t smt_reads = 0;
  std::set<uint64_t> blocks;
};

bool counted_request(const TopRig& rig, const AxiAddr& request) {
  return UpstreamScoreboard::supported_form(request) &&
         (!kVariantU || request.addr < rig.layout.smt_size);
}

std::unique_ptr<Watcher> tally_pins(TopRig& rig, PinTally& tally) {
  Bench& bench = rig.bench();
  return std::make_unique<Watcher>([&rig, &bench, &tally] {
    if (bench.in_reset()) return;
    const AxiPins& up = bench.pins.up;
    const AxiPins& down = bench.pins.down;
    for (const AxiAddr* request : {&up.ar, &up.aw}) {
      if (!request->fire()) continue;
      if (!counted_request(rig, *request)) {
        ++tally.unsupported;
        continue;
      }
      ++(request == &up.ar ? tally.reads : tally.writes);
      tally.blocks.insert(request->addr / kBlockBytes);
    }
    if (down.ar.fire()) {
      if (!(down.ar.id & kMetaId))
        ++tally.block_reads;
      else if (down.ar.addr >= rig.layout.smt_base &&
               down.ar.addr < rig.layout.smt_base + rig.layout.smt_bytes())
        ++tally.smt_reads;
    }
    if (down.aw.fire() && !(down.aw.id & kMetaId)) ++tally.block_writes;
  });
}

struct CounterSnapshot {
  std::array<uint32_t, ZF_CNT_COUNT> value{};
  uint32_t operator[](uint16_t offset) const { return value[(offset - ZF_CNT_BASE) / 4]; }
  uint32_t pooled() const {
    uint32_t sum = 0;
    for (unsigned pool = 0; pool < 4; ++pool) sum += (*this)[uint16_t(ZF_CNT_POOL_OCCUPANCY(pool))];
    return sum;
  }
};

CounterSnapshot read_counters(TopRig& rig) {
  CounterSnapshot snapshot;
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) snapshot.value[i] = rig.counter(uint16_t(ZF_CNT_BASE + 4 * i));
  return snapshot;
}

void check_relation(TestContext& context, bool holds, const std::string& what) {
  std::printf("  %s %s\n", holds ? "holds:" : "FAILS:", what.c_str());
  context.require(holds, what);
}

// Random mixed traffic on many IDs with cleans by address in flight, then
// every counter that the pins can predict or bound
void counter_sums(TestContext& context, bool comp_enable) {
  TopRig rig(context, RigOptions().latency(20, 150).limits(3000000, 20000));
  PinTally tally;
  auto watcher = tally_pins(rig, tally);
  rig.bench().attach(*watcher);
  if (!rig.start(comp_enable)) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  TrafficGenerator generator(context.seed, traffic);
  const auto compressible = one_segment_sector();

  // Requests above the covered memory answer as unsupported in variant U
  if (kVariantU)
    for (unsigned i = 0; i < 8; ++i)
      rig.master().push(i % 2 ? write_full(uint8_t(i), rig.layout.smt_size + kBlockBytes * i,
                                           random_sector(random))
                              : UpRequest::read(uint8_t(i), rig.layout.smt_size + kBlockBytes * i));

  // Traffic in batches, a clean or clean-invalidate by address among each
  unsigned cleans = 0;
  unsigned clean_invalidates = 0;
  for (unsigned batch = 0; batch < 40 && rig.ok(); ++batch) {
    // A third of the full writes carry data that compresses to one segment
    for (unsigned i = 0; i < 150; ++i) {
      UpRequest request = generator.next();
      if (request.write && request.burst == kBurstIncr && request.addr % kSectorBytes == 0 &&
          request.len == 1 && request.size == 5 && random.chance(0.33))
        request = write_full(request.id, request.addr, compressible);
      rig.master().push(request);
    }
    bench.run(random.range(50, 500));
    const bool invalidate = random.chance(0.5);
    const uint64_t block = kBlockBytes * random.below(traffic.bytes / kBlockBytes);
    const unsigned op = invalidate ? ZF_MAINT_OP_CLEAN_INVALIDATE : ZF_MAINT_OP_CLEAN;
    context.require(rig.regs().maintain(op, false, block, 0), "START accepted");
    context.require(rig.wait_maint_idle(400000), "operation completes");
    ++(invalidate ? clean_invalidates : cleans);
  }
  rig.drain(400000);
  context.require(rig.settle(200000), "background work settles");
  const CounterSnapshot c = read_counters(rig);
  std::printf("  pins: %llu reads, %llu writes, %llu unsupported, %zu blocks, %llu block reads, "
              "%llu block writes, %llu SMT line reads; %u cleans, %u clean-invalidates\n",
              static_cast<unsigned long long>(tally.reads),
              static_cast<unsigned long long>(tally.writes),
              static_cast<unsigned long long>(tally.unsupported), tally.blocks.size(),
              static_cast<unsigned long long>(tally.block_reads),
              static_cast<unsigned long long>(tally.block_writes),
              static_cast<unsigned long long>(tally.smt_reads), cleans, clean_invalidates);
  std::printf("  counters:");
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) std::printf(" %u", c.value[i]);
  std::printf("\n");

  // Upstream sums
  const uint64_t read_hits = c[ZF_CNT_READ_HITS];
  const uint64_t writes_hits = c[ZF_CNT_WRITE_HITS];
  const uint64_t misses = uint64_t(c[ZF_CNT_READ_MISSES]) + c[ZF_CNT_WRITE_MISSES];
  check_relation(context, read_hits + c[ZF_CNT_READ_MISSES] == tally.reads,
                 strf("READ_HITS + READ_MISSES (%u + %u) equal the supported reads accepted (%llu)",
                      c[ZF_CNT_READ_HITS], c[ZF_CNT_READ_MISSES],
                      static_cast<unsigned long long>(tally.reads)));
  check_relation(context, writes_hits + c[ZF_CNT_WRITE_MISSES] == tally.writes,
                 strf("WRITE_HITS + WRITE_MISSES (%u + %u) equal the supported writes accepted "
                      "(%llu; GROWTH_INSTALLS %u)",
                      c[ZF_CNT_WRITE_HITS], c[ZF_CNT_WRITE_MISSES],
                      static_cast<unsigned long long>(tally.writes), c[ZF_CNT_GROWTH_INSTALLS]));
  check_relation(context, misses >= tally.blocks.size(),
                 strf("misses (%llu) at least the distinct blocks (%zu), each missed first",
                      static_cast<unsigned long long>(misses), tally.blocks.size()));

  // Compression counters
  check_relation(context, c[ZF_CNT_COMPRESSED_READ_HITS] <= c[ZF_CNT_READ_HITS],
                 strf("COMPRESSED_READ_HITS (%u) within READ_HITS", c[ZF_CNT_COMPRESSED_READ_HITS]));
  check_relation(context, c[ZF_CNT_STORE_BACKS] <= c[ZF_CNT_COMPRESSED_READ_HITS],
                 strf("STORE_BACKS (%u) within COMPRESSED_READ_HITS", c[ZF_CNT_STORE_BACKS]));
  check_relation(context, c[ZF_CNT_GROWTH_INSTALLS] <= c[ZF_CNT_WRITE_HITS],
                 strf("GROWTH_INSTALLS (%u) within WRITE_HITS", c[ZF_CNT_GROWTH_INSTALLS]));
  check_relation(context,
                 uint64_t(c[ZF_CNT_STORE_BACKS]) + c[ZF_CNT_GROWTH_INSTALLS] <= c[ZF_CNT_RECOMP_COMMITTED],
                 "STORE_BACKS + GROWTH_INSTALLS within RECOMP_COMMITTED, installs being raw");
  check_relation(context,
                 c[ZF_CNT_RECOMP_STARTED] == uint64_t(c[ZF_CNT_RECOMP_COMMITTED]) + c[ZF_CNT_RECOMP_ABORTED],
                 strf("RECOMP_STARTED (%u) = COMMITTED (%u) + ABORTED (%u)", c[ZF_CNT_RECOMP_STARTED],
                      c[ZF_CNT_RECOMP_COMMITTED], c[ZF_CNT_RECOMP_ABORTED]));
  if (!comp_enable) {
    bool none = true;
    for (uint16_t offset : {ZF_CNT_COMPRESSED_READ_HITS, ZF_CNT_STORE_BACKS, ZF_CNT_GROWTH_INSTALLS,
                            ZF_CNT_RECOMP_STARTED, ZF_CNT_RECOMP_COMMITTED, ZF_CNT_RECOMP_ABORTED,
                            ZF_CNT_RECOMP_SKIPPED, ZF_CNT_RECOMP_DROPPED})
      none = none && c[offset] == 0;
    check_relation(context, none,
                   "with COMP_ENABLE clear from the start no block is compressed, queued or dropped");
  }

  // Error counters stay zero with errors off
  bool quiet = true;
  for (uint16_t offset : {ZF_CNT_CORRECTED_ERRORS, ZF_CNT_UNCORRECTABLE_ERRORS,
                          ZF_CNT_LEAKED_SEGMENTS, ZF_CNT_DROPPED_ORPHAN_TAGS,
                          ZF_CNT_HEAP_EXHAUSTION_EVENTS})
    quiet = quiet && c[offset] == 0;
  check_relation(context, quiet && rig.regs().read(ZF_REG_ERRLOG_STATUS) == 0,
                 "error counters and the error log stay empty");

  // Residency: every valid block sits in a pool once the slice is quiet
  const uint64_t pooled = c.pooled();
  const uint64_t evictions = c[ZF_CNT_EVICTIONS];
  check_relation(context, pooled <= tally.blocks.size(),
                 strf("blocks in the pools (%llu) within the distinct blocks",
                      static_cast<unsigned long long>(pooled)));
  if (!kVariantU) {
    // Variant C: one 4-beat AR per fill, one AW per write-back
    check_relation(context, tally.block_reads <= misses && misses <= 4 * tally.block_reads,
                   strf("fills (%llu) within misses (%llu) within 4 x fills",
                        static_cast<unsigned long long>(tally.block_reads),
                        static_cast<unsigned long long>(misses)));
    check_relation(context,
                   pooled + evictions <= tally.block_reads &&
                       pooled + evictions + clean_invalidates >= tally.block_reads,
                   strf("pools + EVICTIONS (%llu + %llu) = fills less at most %u removed by "
                        "clean-invalidates",
                        static_cast<unsigned long long>(pooled),
                        static_cast<unsigned long long>(evictions), clean_invalidates));
    check_relation(context, c[ZF_CNT_WRITE_BACKS] == tally.block_writes,
                   strf("WRITE_BACKS (%u) equal the downstream writes (%llu)", c[ZF_CNT_WRITE_BACKS],
                        static_cast<unsigned long long>(tally.block_writes)));
    check_relation(context, c[ZF_CNT_METADATA_CACHE_HITS] == 0 && c[ZF_CNT_METADATA_CACHE_MISSES] == 0,
                   "metadata cache counters zero in variant C");
  } else {
    check_relation(context, tally.block_reads <= misses,
                   strf("block reads (%llu) within misses", static_cast<unsigned long long>(tally.block_reads)));
    check_relation(context,
                   pooled + evictions + clean_invalidates >= tally.block_reads &&
                       pooled + evictions <= misses,
                   strf("pools + EVICTIONS (%llu + %llu) between block reads less clean-invalidates "
                        "and misses",
                        static_cast<unsigned long long>(pooled),
                        static_cast<unsigned long long>(evictions)));
    check_relation(context, tally.block_writes <= c[ZF_CNT_WRITE_BACKS],
                   strf("block writes (%llu) within WRITE_BACKS (%u)",
                        static_cast<unsigned long long>(tally.block_writes), c[ZF_CNT_WRITE_BACKS]));
    check_relation(context, tally.smt_reads <= c[ZF_CNT_METADATA_CACHE_MISSES],
                   strf("SMT line reads (%llu) within METADATA_CACHE_MISSES (%u)",
                        static_cast<unsigned long long>(tally.smt_reads),
                        c[ZF_CNT_METADATA_CACHE_MISSES]));
    check_relation(context,
                   uint64_t(c[ZF_CNT_METADATA_CACHE_HITS]) + c[ZF_CNT_METADATA_CACHE_MISSES] >=
                       c[ZF_CNT_WRITE_BACKS] + tally.block_reads,
                   strf("metadata lookups (%u + %u) cover every write-back and block read",
                        c[ZF_CNT_METADATA_CACHE_HITS], c[ZF_CNT_METADATA_CACHE_MISSES]));
  }
  check_relation(context, c[ZF_CNT_WRITE_BACKS] <= evictions + cleans + clean_invalidates,
                 strf("WRITE_BACKS (%u) within EVICTIONS plus the cleans by address (%u)",
                      c[ZF_CNT_WRITE_BACKS], cleans + clean_invalidates));
  check_relation(context, c[ZF_CNT_WRITE_BACKS] <= tally.writes,
                 "WRITE_BACKS within the writes, each dirty block written once at least");

  // Whole-slice clean: at most one write-back per resident block
  const uint64_t block_writes = tally.block_writes;
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : traffic.bytes);
  const CounterSnapshot cleaned = read_counters(rig);
  const uint64_t cleaned_back = cleaned[ZF_CNT_WRITE_BACKS] - c[ZF_CNT_WRITE_BACKS];
  check_relation(context, cleaned_back <= pooled,
                 strf("the whole clean wrote back %llu blocks, within the %llu resident",
                      static_cast<unsigned long long>(cleaned_back),
                      static_cast<unsigned long long>(pooled)));
  if (!kVariantU)
    check_relation(context, cleaned_back == tally.block_writes - block_writes,
                   "the whole clean's WRITE_BACKS equal its downstream writes");
  check_relation(context, cleaned[ZF_CNT_EVICTIONS] == c[ZF_CNT_EVICTIONS],
                 "maintenance counts no evictions");

  // Whole-slice clean-invalidate of a clean slice: pools empty, nothing written
  rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 400000);
  rig.settle(100000);
  const CounterSnapshot emptied = read_counters(rig);
  check_relation(context, emptied.pooled() == 0,
                 strf("pools empty after the whole clean-invalidate (%u)", emptied.pooled()));
  check_relation(context, emptied[ZF_CNT_WRITE_BACKS] == cleaned[ZF_CNT_WRITE_BACKS] &&
                              emptied[ZF_CNT_EVICTIONS] == cleaned[ZF_CNT_EVICTIONS],
                 "a clean slice writes nothing back and counts no evictions when invalidated");
  rig.finish();
}

void counter_sums_random(TestContext& context) { counter_sums(context, true); }
void counter_sums_no_compression(TestContext& context) { counter_sums(context, false); }


// Upstream and downstream events after a reset, by cycle
struct ReturnLog {
  uint64_t release = 0;
  uint64_t first_accept = 0;
  uint64_t first_clear_aw = 0;
  uint64_t clear_writes = 0;
  uint64_t clear_responses = 0;
  uint64_t last_clear_b = 0;
  bool armed = false;
};

std::unique_ptr<Watcher> log_return(TopRig& rig, ReturnLog& log) {
  Bench& bench = rig.bench();
  return std::make_unique<Watcher>([&rig, &bench, &log] {
    if (bench.in_reset() || !log.armed) return;
    const AxiPins& up = bench.pins.up;
    const AxiPins& down = bench.pins.down;
    if (!log.first_accept && (up.ar.fire() || up.aw.fire())) log.first_accept = bench.cycle();
    if (log.first_accept) return;
    const bool smt = down.aw.addr >= rig.layout.smt_base &&
                     down.aw.addr < rig.layout.smt_base + rig.layout.smt_bytes();
    if (down.aw.valid && (down.aw.id & kMetaId) && smt && !log.first_clear_aw)
      log.first_clear_aw = bench.cycle();
    if (down.aw.fire() && (down.aw.id & kMetaId) && smt) ++log.clear_writes;
    if (down.b.fire() && (down.b.id & kMetaId) && ++log.clear_responses == log.clear_writes)
      log.last_clear_b = bench.cycle();
  });
}

struct StatusRead {
  uint64_t setup = 0;
  uint64_t done = 0;
  uint32_t value = 0;
};

// Holds rst_n low for the minimum 4 cycles, then offers an AR, an AW with
// its data and the first APB write of the enable sequence in the first cycle
// out of reset. Checks that no request is taken before STATUS shows READY,
// the bounds of the enable sequence, and that both requests are served.
// Returns false when the slice did not come back.
bool reset_and_return(TopRig& rig, ReturnLog& log, Random& random, const char* where,
                      bool stop_in_clear = false) {
  TestContext& context = rig.context;
  Bench& bench = rig.bench();
  ApbMaster& apb = rig.env->apb;
  std::printf("  reset %s at cycle %llu, %u requests held\n", where,
              static_cast<unsigned long long>(bench.cycle()), rig.env->scoreboard.held());
  // Cut an APB read after its setup phase
  ApbHandle cut = apb.read(ZF_REG_STATUS);
  bench.run_until([&] { return cut->setup_cycle != 0 || cut->done; }, SliceRegs::kAccessLimit, "APB setup");
  bench.assert_reset();
  log.armed = false;
  bench.run(4);
  rig.env->reset_expected();
  bench.release_reset();
  rig.master().hold_responses(false);
  log = ReturnLog();
  log.release = bench.cycle();
  log.armed = true;

  // First cycle: AR, AW with early W, and the first APB write
  const uint64_t block = kBlockBytes * random.below(2 * kArrayBytes / kBlockBytes);
  const auto sector = random_sector(random);
  rig.master().config().early_w = true;
  rig.master().push(UpRequest::read(9, block));
  rig.master().push(write_full(10, block + kSectorBytes, sector));
  std::vector<ApbHandle> writes;
  if (kVariantU) {
    const ULayout& layout = rig.layout;
    for (const auto& [lo, hi, value] :
         {std::tuple{ZF_REG_SMT_BASE_LO, ZF_REG_SMT_BASE_HI, layout.smt_base},
          std::tuple{ZF_REG_SMT_SIZE_LO, ZF_REG_SMT_SIZE_HI, layout.smt_size},
          std::tuple{ZF_REG_HEAP_BASE_LO, ZF_REG_HEAP_BASE_HI, layout.heap_base},
          std::tuple{ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI, layout.heap_limit},
          std::tuple{ZF_REG_STACK_BASE_LO, ZF_REG_STACK_BASE_HI, layout.stack_base}}) {
      writes.push_back(apb.write(uint16_t(lo), uint32_t(value)));
      writes.push_back(apb.write(uint16_t(hi), uint32_t(value >> 32)));
    }
  }
  writes.push_back(apb.write(ZF_REG_CTRL, ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK));
  bench.run_until([&] { return writes.back()->done; }, 64 * writes.size(), "enable writes");
  bool refused = false;
  for (const ApbHandle& write : writes) refused = refused || write->slverr || write->aborted;
  context.require(writes.front()->setup_cycle == log.release,
                  "the first APB transfer is set up in the first cycle out of reset");
  context.require(!refused, "layout and CTRL writes from the first cycle accepted");
  const uint64_t enabled = writes.back()->done ? bench.cycle() : 0;

  // Poll STATUS until READY
  std::vector<StatusRead> reads;
  const uint64_t clear_lines = kVariantU ? rig.layout.smt_size / 512 : 0;
  const uint64_t limit = bench.cycle() + 4 * kNumSets + 2000 + 40 * clear_lines;
  while (!bench.stopped() && bench.cycle() < limit) {
    if (stop_in_clear && log.clear_writes >= clear_lines / 2) return false;
    ApbHandle read = apb.read(ZF_REG_STATUS);
    bench.run_until([&] { return read->done; }, SliceRegs::kAccessLimit, "STATUS read");
    reads.push_back({read->setup_cycle, bench.cycle(), read->rdata});
    if (read->rdata & ZF_STATUS_READY_MASK) break;
  }
  if (stop_in_clear) {
    context.require(false, "the SMT clear was still running for the reset in it");
    return false;
  }
  const bool ready = !reads.empty() && (reads.back().value & ZF_STATUS_READY_MASK);
  context.require(ready, strf("READY after the reset %s", where));
  if (!ready) return false;

  // Nothing taken while STATUS read READY clear
  uint64_t last_not_ready = 0;
  uint64_t init_seen = 0;
  for (const StatusRead& read : reads) {
    if (!(read.value & ZF_STATUS_READY_MASK)) last_not_ready = read.setup;
    if ((read.value & ZF_STATUS_INIT_DONE_MASK) && !init_seen) init_seen = read.done;
    if (read.value & ZF_STATUS_MAINT_BUSY_MASK) {
      context.errors.fail("top.probe_reset_maint", strf("MAINT_BUSY set after the reset %s", where));
      break;
    }
  }
  bench.run_until([&] { return log.first_accept != 0; }, 2000, "first request accepted");
  std::printf("  out of reset: enable written at +%llu, INIT_DONE seen at +%llu, READY seen at "
              "+%llu, first request taken at +%llu\n",
              static_cast<unsigned long long>(enabled - log.release),
              static_cast<unsigned long long>(init_seen - log.release),
              static_cast<unsigned long long>(reads.back().done - log.release),
              static_cast<unsigned long long>(log.first_accept - log.release));
  context.require(log.first_accept > last_not_ready,
                  strf("no AR or AW taken before READY (taken at +%llu, READY clear in a read "
                       "set up at +%llu)",
                       static_cast<unsigned long long>(log.first_accept - log.release),
                       static_cast<unsigned long long>(last_not_ready - log.release)));

  // Bounds of the enable sequence
  const uint64_t init_bound = log.release + 4 * kNumSets + 256;
  for (const StatusRead& read : reads)
    if (read.setup > init_bound && !(read.value & ZF_STATUS_INIT_DONE_MASK)) {
      context.errors.fail("top.probe_init_late", "INIT_DONE clear past its bound after the reset");
      break;
    }
  if (!kVariantU) {
    const uint64_t ready_bound = std::max(enabled, init_seen) + 4;
    context.require(last_not_ready <= ready_bound,
                    strf("READY within 4 cycles of the later of INIT_DONE and ENABLE (READY clear "
                         "in a read set up %llu cycles after)",
                         static_cast<unsigned long long>(last_not_ready - std::max(enabled, init_seen))));
  } else {
    std::printf("  SMT clear: %llu writes from +%llu, last response at +%llu\n",
                static_cast<unsigned long long>(log.clear_writes),
                static_cast<unsigned long long>(log.first_clear_aw - log.release),
                static_cast<unsigned long long>(log.last_clear_b - log.release));
    context.require(log.clear_writes == clear_lines,
                    strf("SMT clear writes SMT_SIZE / 512 lines (%llu of %llu)",
                         static_cast<unsigned long long>(log.clear_writes),
                         static_cast<unsigned long long>(clear_lines)));
    context.require(log.first_clear_aw > log.release + 256 && log.first_clear_aw > enabled,
                    "SMT clear starts after the ENABLE write and 256 cycles out of reset");
    context.require(last_not_ready <= log.last_clear_b + 16,
                    "READY within 16 cycles of the last SMT clear response");
  }

  // Both requests served, and the written sector reads back
  rig.drain();
  rig.run_one(UpRequest::read(11, block + kSectorBytes));
  return rig.ok();
}

// Counts write data still owed upstream and whether a burst is cut
struct WriteWatch {
  uint64_t owed = 0;
  bool mid_burst = false;
  bool mid_read = false;
};

std::unique_ptr<Watcher> watch_writes(TopRig& rig, WriteWatch& watch) {
  Bench& bench = rig.bench();
  return std::make_unique<Watcher>(
      [&bench, &watch] {
        if (bench.in_reset()) return;
        const AxiPins& up = bench.pins.up;
        if (up.aw.fire()) ++watch.owed;
        if (up.w.fire()) {
          watch.mid_burst = !up.w.last;
          if (up.w.last && watch.owed) --watch.owed;
        }
        if (up.r.fire()) watch.mid_read = !up.r.last;
      },
      [&watch] { watch = WriteWatch(); });
}

// Resets in mid-traffic with writes held, some waiting for data and one cut
// between its beats, or with a read burst cut between its beats, each
// followed by an AR, AW and APB write in the first cycle out of reset
void reset_writes_in_flight(TestContext& context) {
  TopRig rig(context, RigOptions().latency(40, 160).limits(2000000, 20000));
  ReturnLog log;
  auto returns = log_return(rig, log);
  rig.bench().attach(*returns);
  WriteWatch watch;
  auto writes = watch_writes(rig, watch);
  rig.bench().attach(*writes);
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  traffic.write_share = 0.8;
  TrafficGenerator generator(context.seed, traffic);

  for (unsigned round = 0; round < 6 && rig.ok(); ++round) {
    const bool cut_read = round % 2 == 1;
    rig.master().config().early_w = false;
    rig.master().config().w_gap = 0.85;
    rig.master().config().rready = cut_read ? 0.3 : 0.8;
    for (unsigned i = 0; i < 600; ++i) rig.master().push(generator.next());
    bench.run(random.range(100, 600));
    if (cut_read)
      bench.run_until([&] { return watch.mid_read; }, 50000,
                      "a read burst cut between its beats");
    else
      bench.run_until([&] { return watch.owed >= 3 && watch.mid_burst; }, 50000,
                      "a write cut between its beats with more writes owed data");
    const uint64_t owed = watch.owed;
    rig.master().config().w_gap = 0.2;
    rig.master().config().rready = 0.8;
    const std::string where = strf("with %llu writes owed data%s", static_cast<unsigned long long>(owed),
                                   cut_read ? " and a read burst cut" : "");
    if (!reset_and_return(rig, log, random, where.c_str())) break;
    for (unsigned i = 0; i < 300; ++i) rig.master().push(generator.next());
    rig.drain(400000);
  }
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : traffic.bytes);
  rig.finish();
}

// Resets during maintenance: a whole-slice operation waiting for held
// responses, a whole-slice clean writing back, a clean by address writing
// back and, in variant U, the SMT clear of the enable after a reset
void reset_in_maintenance(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 200).limits(3000000, 20000));
  ReturnLog log;
  auto returns = log_return(rig, log);
  rig.bench().attach(*returns);
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  TrafficGenerator generator(context.seed, traffic);
  uint64_t block_writes = 0;
  Watcher down_writes([&] {
    if (!bench.in_reset() && bench.pins.down.aw.fire() && !(bench.pins.down.aw.id & kMetaId))
      ++block_writes;
  });
  bench.attach(down_writes);
  auto maint_busy = [&] { return (rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK) != 0; };

  // Whole-slice operation waiting for responses the master holds
  for (unsigned i = 0; i < 64; ++i) rig.master().push(generator.next());
  bench.run(200);
  rig.master().hold_responses(true);
  bench.run(300);
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 0), "whole START accepted");
  bench.run(50);
  context.require(maint_busy() && rig.env->scoreboard.held() > 0,
                  "the whole-slice operation waits for held responses");
  if (!reset_and_return(rig, log, random, "while a whole-slice operation waits")) return;

  // Whole-slice clean in its write-backs
  rig.push_sector_writes(random, 0, 1500, 64);
  rig.drain(400000);
  block_writes = 0;
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN, true, 0, 0), "whole START accepted");
  bench.run_until([&] { return block_writes >= 40; }, 200000, "whole clean writing back");
  context.require(maint_busy(), "the whole clean still runs");
  if (!reset_and_return(rig, log, random, "while a whole-slice clean writes back")) return;

  // A new whole-slice operation is taken and completes
  rig.push_sector_writes(random, 0, 200, 64);
  rig.drain(400000);
  context.require(rig.maintain(ZF_MAINT_OP_CLEAN, true, 0, 400000), "whole clean after the reset");

  // Clean by address writing back, traffic around it
  const uint64_t dirty = kBlockBytes * 77;
  rig.run_one(write_full(3, dirty, random_sector(random)));
  for (unsigned i = 0; i < 200; ++i) rig.master().push(generator.next());
  block_writes = 0;
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, false, dirty, 0), "START accepted");
  bench.run_until([&] { return bench.pins.down.aw.valid && !(bench.pins.down.aw.id & kMetaId); },
                  20000, "a write-back shown downstream");
  if (!reset_and_return(rig, log, random, "while a clean by address writes back")) return;
  context.require(rig.maintain(ZF_MAINT_OP_CLEAN, false, dirty, 100000), "clean by address after the reset");

  // Variant U: a reset in the SMT clear, then the next enable clears it whole
  if (kVariantU) {
    rig.push_sector_writes(random, 0, 300, 64);
    rig.drain(400000);
    rig.maintain(ZF_MAINT_OP_CLEAN, true, 0, 400000);
    reset_and_return(rig, log, random, "to start an SMT clear", true);
    if (!reset_and_return(rig, log, random, "in the SMT clear")) return;
  }

  for (unsigned i = 0; i < 600; ++i) rig.master().push(generator.next());
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : traffic.bytes);
  rig.finish();
}


// Clean-invalidates by address of one block among reads and writes to both
// of its sectors on many IDs. Memory must hold the block as left by a prefix
// of the writes in acceptance order: every write taken up to the cycle in
// which the START write completed, and none taken after MAINT_BUSY read 0.
void maint_race_same_block(TestContext& context) {
  TopRig rig(context, RigOptions().latency(20, 120).limits(3000000, 20000));
  Bench& bench = rig.bench();
  std::vector<uint64_t> write_accepts;
  Watcher accepts([&] {
    if (!bench.in_reset() && bench.pins.up.aw.fire()) write_accepts.push_back(bench.cycle());
  });
  bench.attach(accepts);
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t hot = block_in_set(5, 9);
  const std::vector<uint64_t> others = {block_in_set(6, 9), block_in_set(2, 40), hot + kBlockBytes};

  // Block values after each write to the hot block, in push order, which
  // is AW acceptance order
  std::array<uint8_t, kBlockBytes> value{};
  rig.expected().read_bytes(hot, value.data(), kBlockBytes);
  std::vector<std::array<uint8_t, kBlockBytes>> states = {value};
  std::vector<size_t> state_write;  // AW index of each state past the first
  size_t writes_pushed = 0;
  unsigned operations = 0;
  unsigned checked = 0;

  for (unsigned round = 0; round < 40 && rig.ok(); ++round) {
    // A burst of requests on 24 IDs, most of them to the hot block
    for (unsigned i = 0; i < 48; ++i) {
      const uint8_t id = uint8_t(random.below(24));
      const bool to_hot = random.chance(0.75);
      const uint64_t block = to_hot ? hot : others[random.below(others.size())];
      const uint64_t sector = block + (random.chance(0.5) ? kSectorBytes : 0);
      const uint8_t burst = random.chance(0.3) ? kBurstWrap : kBurstIncr;
      const uint64_t addr = sector + (burst == kBurstWrap && random.chance(0.5) ? kBeatBytes : 0);
      if (random.chance(0.5)) {
        rig.master().push(UpRequest::read(id, addr, burst));
        continue;
      }
      const auto data = random_sector(random);
      const uint64_t strobe = random.chance(0.5) ? ~uint64_t(0) : random.next();
      rig.master().push(write_strobed(id, addr, data, strobe, burst));
      if (block == hot) {
        const unsigned offset = unsigned(sector - hot);
        for (unsigned byte = 0; byte < kSectorBytes; ++byte)
          if (strobe >> byte & 1) value[offset + byte] = data[byte];
        states.push_back(value);
        state_write.push_back(writes_pushed);
      }
      ++writes_pushed;
    }

    // Clean-invalidate the hot block while the burst is taken
    bench.run(random.range(0, 120));
    ApbHandle start;
    rig.regs().write(ZF_REG_MAINT_ADDR_LO, uint32_t(hot));
    rig.regs().write(ZF_REG_MAINT_ADDR_HI, uint32_t(hot >> 32));
    start = rig.env->apb.write(ZF_REG_MAINT_CTRL, ZF_MAINT_OP_CLEAN_INVALIDATE | ZF_MAINT_CTRL_START_MASK);
    bench.run_until([&] { return start->done; }, SliceRegs::kAccessLimit, "START write");
    const uint64_t started = bench.cycle() - 1;
    context.require(!start->slverr, "START accepted");
    ++operations;
    uint64_t idle_read = 0;
    while (!bench.stopped()) {
      ApbHandle status = rig.env->apb.read(ZF_REG_STATUS);
      bench.run_until([&] { return status->done; }, SliceRegs::kAccessLimit, "STATUS read");
      if (!(status->rdata & ZF_STATUS_MAINT_BUSY_MASK)) {
        idle_read = bench.cycle();
        break;
      }
    }
    if (kVariantU || !idle_read) continue;

    // Memory holds one prefix state between the two bounds
    const size_t before = size_t(std::upper_bound(write_accepts.begin(), write_accepts.end(), started) -
                                 write_accepts.begin());
    const size_t by_idle = size_t(std::upper_bound(write_accepts.begin(), write_accepts.end(), idle_read) -
                                  write_accepts.begin());
    std::array<uint8_t, kBlockBytes> memory{};
    rig.dram().memory().read_bytes(hot, memory.data(), kBlockBytes);
    size_t first = 0;
    while (first < state_write.size() && state_write[first] < before) ++first;
    size_t last = first;
    while (last < state_write.size() && state_write[last] < by_idle) ++last;
    bool found = false;
    for (size_t k = first; k <= last && !found; ++k) found = memory == states[k];
    ++checked;
    if (!found)
      context.errors.fail("top.probe_maint_prefix",
                          strf("operation %u: memory of the hot block matches no write prefix "
                               "from %zu to %zu (writes taken by START %zu, by MAINT_BUSY 0 %zu)",
                               operations, first, last, before, by_idle));
  }
  std::printf("  %u clean-invalidates of the hot block, %u memory copies checked, %zu writes to it\n",
              operations, checked, state_write.size());
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : 2 * kArrayBytes);
  rig.finish();
}

// Per-ID order across a miss and a younger request to another block, a hit
// or an unsupported request: the miss needs a DRAM read of at least 500
// cycles, so a first response sooner belongs to the younger one
void same_id_miss_then_hit(TestContext& context) {
  constexpr unsigned kLatency = 500;
  TopRig rig(context, RigOptions().latency(kLatency, kLatency + 100).limits(2000000, 20000));
  Bench& bench = rig.bench();
  constexpr unsigned kIds = 16;
  std::array<uint64_t, kIdCount> ar_taken{};
  std::array<uint64_t, kIdCount> aw_taken{};
  std::array<uint64_t, kIdCount> first_r{};
  std::array<uint64_t, kIdCount> first_b{};
  bool watching = false;
  Watcher watcher([&] {
    if (bench.in_reset() || !watching) return;
    const AxiPins& up = bench.pins.up;
    if (up.ar.fire() && !ar_taken[up.ar.id]) ar_taken[up.ar.id] = bench.cycle();
    if (up.aw.fire() && !aw_taken[up.aw.id]) aw_taken[up.aw.id] = bench.cycle();
    if (up.r.fire() && !first_r[up.r.id]) first_r[up.r.id] = bench.cycle();
    if (up.b.fire() && !first_b[up.b.id]) first_b[up.b.id] = bench.cycle();
  });
  bench.attach(watcher);
  if (!rig.start()) return;
  Random random(context.seed);

  // Stored blocks to miss on, resident dirty blocks to hit
  std::vector<uint64_t> stored;
  for (unsigned i = 0; i < 4 * kIds; ++i) stored.push_back(block_in_set(1, i));
  if (!rig.store_raw_blocks(random, stored, 400000)) return;
  std::vector<uint64_t> resident;
  for (unsigned i = 0; i < 2 * kIds; ++i) resident.push_back(block_in_set(2, 64 + i));
  for (size_t i = 0; i < resident.size(); ++i) {
    rig.master().push(write_full(uint8_t(i % kIdCount), resident[i], random_sector(random)));
    rig.master().push(write_full(uint8_t(i % kIdCount), resident[i] + kSectorBytes, random_sector(random)));
  }
  rig.drain(400000);
  rig.regs().clear_counters();

  // IDs below kIds: a read miss, a read hit, a write miss, a write hit.
  // The next kIds IDs: the misses followed by unsupported requests.
  watching = true;
  for (unsigned id = 0; id < kIds; ++id) {
    rig.master().push(UpRequest::read(uint8_t(id), stored[id]));
    rig.master().push(UpRequest::read(uint8_t(id), resident[id]));
    rig.master().push(write_full(uint8_t(id), stored[kIds + id], random_sector(random)));
    rig.master().push(write_full(uint8_t(id), resident[kIds + id] + kSectorBytes, random_sector(random)));
  }
  rig.drain(200000);
  const uint32_t read_misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t write_misses = rig.counter(ZF_CNT_WRITE_MISSES);
  context.require(read_misses == kIds && write_misses == kIds,
                  strf("one read and one write miss per ID (%u, %u)", read_misses, write_misses));
  for (unsigned i = 0; i < kIds; ++i) {
    const uint8_t id = uint8_t(kIds + i);
    rig.master().push(UpRequest::read(id, stored[2 * kIds + i]));
    rig.master().push(UpRequest::raw(false, id, resident[i], 0, 5, kBurstIncr));
    rig.master().push(write_full(id, stored[3 * kIds + i], random_sector(random)));
    rig.master().push(UpRequest::raw(true, id, resident[kIds + i], 3, 5, kBurstIncr));
  }
  rig.drain(200000);
  watching = false;
  unsigned early = 0;
  for (unsigned id = 0; id < 2 * kIds; ++id) {
    const bool r_early = first_r[id] < ar_taken[id] + kLatency;
    const bool b_early = first_b[id] < aw_taken[id] + kLatency;
    if (r_early || b_early) {
      ++early;
      context.errors.fail("top.probe_same_id_order",
                          strf("ID %u: first %s %llu cycles after its miss was taken, before any "
                               "fill could return", id, r_early ? "R" : "B",
                               static_cast<unsigned long long>(r_early ? first_r[id] - ar_taken[id]
                                                                       : first_b[id] - aw_taken[id])));
    }
  }
  std::printf("  %u IDs, %u with a response ahead of their miss\n", 2 * kIds, early);
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : 2 * kArrayBytes);
  rig.finish();
}


// COUNTER_CLEAR under traffic: afterwards the upstream counters count the
// requests taken after the clear, give or take those held at the clear and
// the events of the clear cycle, and the pools keep their occupancy
void counter_clear_mid_traffic(TestContext& context) {
  TopRig rig(context, RigOptions().latency(20, 150).limits(2000000, 20000));
  PinTally tally;
  auto watcher = tally_pins(rig, tally);
  rig.bench().attach(*watcher);
  if (!rig.start(false)) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = kArrayBytes;
  TrafficGenerator generator(context.seed, traffic);
  constexpr unsigned kSlack = 4;

  for (unsigned round = 0; round < 6 && rig.ok(); ++round) {
    for (unsigned i = 0; i < 600; ++i) rig.master().push(generator.next());
    bench.run(random.range(300, 1500));

    // Clear among requests in flight
    ApbHandle clear = rig.env->apb.write(ZF_REG_CTRL, ZF_CTRL_ENABLE_MASK | ZF_CTRL_COUNTER_CLEAR_MASK);
    uint64_t reads_at_clear = 0;
    uint64_t writes_at_clear = 0;
    unsigned held_at_clear = 0;
    bench.run_until([&] { return clear->done; }, SliceRegs::kAccessLimit, "COUNTER_CLEAR write");
    reads_at_clear = tally.reads;
    writes_at_clear = tally.writes;
    held_at_clear = rig.env->scoreboard.held();
    context.require(!clear->slverr, "COUNTER_CLEAR accepted");
    rig.drain(400000);
    rig.settle(200000);

    const CounterSnapshot c = read_counters(rig);
    const uint64_t reads = tally.reads - reads_at_clear;
    const uint64_t writes = tally.writes - writes_at_clear;
    const uint64_t read_count = uint64_t(c[ZF_CNT_READ_HITS]) + c[ZF_CNT_READ_MISSES];
    const uint64_t write_count = uint64_t(c[ZF_CNT_WRITE_HITS]) + c[ZF_CNT_WRITE_MISSES];
    std::printf("  round %u: %u held at the clear; reads %llu counted for %llu taken after, writes "
                "%llu for %llu\n",
                round, held_at_clear, static_cast<unsigned long long>(read_count),
                static_cast<unsigned long long>(reads), static_cast<unsigned long long>(write_count),
                static_cast<unsigned long long>(writes));
    check_relation(context,
                   read_count + kSlack >= reads && read_count + write_count <= reads + writes + held_at_clear,
                   "reads counted after the clear between those taken after it and those plus the held");
    check_relation(context, write_count + kSlack >= writes,
                   "writes counted after the clear at least those taken after it");

    // Occupancy survives a clear of a quiet slice
    const uint32_t pooled = c.pooled();
    rig.regs().clear_counters();
    const CounterSnapshot after = read_counters(rig);
    bool zero = true;
    for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) {
      const uint16_t offset = uint16_t(ZF_CNT_BASE + 4 * i);
      if (offset < ZF_CNT_POOL0_OCCUPANCY || offset > ZF_CNT_POOL3_OCCUPANCY) zero = zero && after.value[i] == 0;
    }
    check_relation(context, zero && after.pooled() == pooled,
                   strf("a clear of the quiet slice zeroes every event counter and keeps the %u "
                        "pooled blocks", pooled));
  }
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : traffic.bytes);
  rig.finish();
}

// Bursts of reads and strobed writes on many IDs to one block that misses,
// more than one MSHR takes, with W beats held back so that reads are taken
// before the data of older writes
void meet_on_missing_block(TestContext& context) {
  TopRig rig(context, RigOptions().latency(150, 300).limits(2000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  rig.master().config().early_w = false;
  rig.master().config().w_gap = 0.9;
  rig.master().config().ar_gap = 0.0;
  rig.master().config().aw_gap = 0.0;
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < 24; ++i) blocks.push_back(block_in_set(3 + i % 3, 17 + i));
  if (!rig.store_raw_blocks(random, blocks, 400000)) return;
  rig.regs().clear_counters();

  unsigned requests = 0;
  for (unsigned i = 0; i < blocks.size(); ++i) {
    const uint64_t block = blocks[i];
    const unsigned count = unsigned(random.range(5, 12));
    for (unsigned k = 0; k < count; ++k) {
      const uint8_t id = uint8_t(random.below(kIdCount));
      const uint64_t sector = block + (random.chance(0.5) ? kSectorBytes : 0);
      const bool critical_half = random.chance(0.3);
      if (random.chance(0.5))
        rig.master().push(UpRequest::read(id, sector + (critical_half ? kBeatBytes : 0),
                                          critical_half ? kBurstWrap : kBurstIncr));
      else
        rig.master().push(write_strobed(id, sector, random_sector(random),
                                        random.chance(0.3) ? ~uint64_t(0) : random.next()));
      ++requests;
    }
    if (i % 4 == 3) rig.drain(200000);
  }
  rig.drain(200000);
  const uint64_t waited = rig.env->scoreboard.reads_waited();
  std::printf("  %u requests to %zu missing blocks, %llu reads taken before an older write's data\n",
              requests, blocks.size(), static_cast<unsigned long long>(waited));
  context.require(waited > 0, "some reads were taken before the data of an older write");
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : 4 * kArrayBytes);
  rig.finish();
}


// Reads and strobed writes on many IDs meeting on blocks held compressed,
// so that store-backs and growths take requests that merge behind them
void meet_on_compressed_blocks(TestContext& context) {
  TopRig rig(context, RigOptions().latency(40, 160).limits(3000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  constexpr unsigned kBlocks = 32;
  const uint64_t base = 8 * kArrayBytes / 16;

  // Compressible blocks, referenced, then ticks until many are recompressed
  rig.push_compressible(base, kBlocks);
  rig.drain(200000);
  for (unsigned i = 0; i < kBlocks; ++i) rig.master().push(UpRequest::read(uint8_t(i), base + kBlockBytes * i));
  rig.drain(200000);
  uint64_t stream = 2 * kArrayBytes;
  for (unsigned round = 0; round < 30 && rig.ok(); ++round) {
    for (unsigned i = 0; i < 96; ++i, stream += kBlockBytes)
      rig.master().push(UpRequest::read(uint8_t(i % kIdCount), stream));
    rig.drain(200000);
    if (rig.counter(ZF_CNT_RECOMP_COMMITTED) >= kBlocks / 2) break;
  }
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  rig.regs().clear_counters();
  std::printf("  %u recompressions committed before the bursts\n", committed);

  // Bursts on the blocks, write data held back
  rig.master().config().early_w = false;
  rig.master().config().w_gap = 0.6;
  for (unsigned burst = 0; burst < 40 && rig.ok(); ++burst) {
    for (unsigned k = 0; k < 24; ++k) {
      const uint8_t id = uint8_t(random.below(24));
      const uint64_t block = base + kBlockBytes * random.below(kBlocks);
      const uint64_t sector = block + (random.chance(0.5) ? kSectorBytes : 0);
      const bool critical_half = random.chance(0.3);
      if (random.chance(0.65))
        rig.master().push(UpRequest::read(id, sector + (critical_half ? kBeatBytes : 0),
                                          critical_half ? kBurstWrap : kBurstIncr));
      else
        rig.master().push(write_strobed(id, sector, random_sector(random),
                                        random.chance(0.3) ? ~uint64_t(0) : random.next()));
    }
    bench.run(random.range(20, 200));

    // Recompress again now and then
    if (burst % 8 == 7) {
      rig.drain(200000);
      for (unsigned i = 0; i < 96; ++i, stream += kBlockBytes)
        rig.master().push(UpRequest::read(uint8_t(32 + i % 32), stream));
    }
  }
  rig.drain(400000);
  const uint32_t compressed_hits = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  const uint32_t store_backs = rig.counter(ZF_CNT_STORE_BACKS);
  const uint32_t growths = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  std::printf("  during the bursts: %u compressed read hits, %u store-backs, %u growth installs, "
              "%llu reads taken before an older write's data\n",
              compressed_hits, store_backs, growths,
              static_cast<unsigned long long>(rig.env->scoreboard.reads_waited()));
  context.require(compressed_hits + growths > 0, "requests met compressed blocks");
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : 4 * kArrayBytes);
  rig.finish();
}

}  // namespace

void register_probe_tests(TestRegistry& registry) {
  registry.add(variant_name("counter_sums_random"), counter_sums_random, 901);
  registry.add(variant_name("counter_sums_no_compression"), counter_sums_no_compression, 902);
  registry.add(variant_name("reset_writes_in_flight"), reset_writes_in_flight, 903);
  registry.add(variant_name("reset_in_maintenance"), reset_in_maintenance, 904);
  registry.add(variant_name("maint_race_same_block"), maint_race_same_block, 905);
  registry.add(variant_name("same_id_miss_then_hit"), same_id_miss_then_hit, 906);
  registry.add(variant_name("counter_clear_mid_traffic"), counter_clear_mid_traffic, 907);
  registry.add(variant_name("meet_on_missing_block"), meet_on_missing_block, 908);
  registry.add(variant_name("meet_on_compressed_blocks"), meet_on_compressed_blocks, 909);
}

}  // namespace zf::top
