// Idle state after write-side work

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "zf_top_idle.h"
#include "zf_top_rig.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

// New tags per set in the final write stream, and the stored blocks of the mix
constexpr unsigned kFinalTags = 2;
constexpr unsigned kMixTags = 4;
constexpr unsigned kMixRequests = 1024;
constexpr unsigned kMixTail = 16;

struct Latency {
  unsigned min;
  unsigned max;
  const char* suffix;
};

constexpr Latency kRated{60, 200, "rated"};
constexpr Latency kSlow{150, 250, "slow"};

RigOptions write_options(const Latency& latency) {
  RigOptions options = idle_options(latency.min, latency.max);
  options.cycle_limit = 3000000;
  return options;
}

struct WriteRig : LoggedRig {
  WriteRig(TestContext& context, const Latency& latency)
      : LoggedRig(context, write_options(latency)) {}
};

struct Counts {
  uint32_t read_misses = 0;
  uint32_t write_misses = 0;
  uint32_t evictions = 0;
  uint32_t write_backs = 0;
  uint32_t metadata = 0;
};

Counts counts(TopRig& rig) {
  Counts result;
  result.read_misses = rig.counter(ZF_CNT_READ_MISSES);
  result.write_misses = rig.counter(ZF_CNT_WRITE_MISSES);
  result.evictions = rig.counter(ZF_CNT_EVICTIONS);
  result.write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  if (kVariantU)
    result.metadata =
        rig.counter(ZF_CNT_METADATA_CACHE_HITS) + rig.counter(ZF_CNT_METADATA_CACHE_MISSES);
  return result;
}

Counts operator-(const Counts& now, const Counts& before) {
  Counts delta;
  delta.read_misses = now.read_misses - before.read_misses;
  delta.write_misses = now.write_misses - before.write_misses;
  delta.evictions = now.evictions - before.evictions;
  delta.write_backs = now.write_backs - before.write_backs;
  delta.metadata = now.metadata - before.metadata;
  return delta;
}

// Block i of a stream over new tags, every set in turn
uint64_t new_block(unsigned first_tag, unsigned i) {
  return block_in_set(first_tag + i / kNumSets, i % kNumSets);
}

uint64_t random_strobe(Random& random) {
  uint64_t strobe = random.next();
  if (strobe == ~uint64_t(0) || strobe == 0) strobe = 0x00FF00FF00FF00FFull;
  return strobe;
}

// Transfers of one kind that the downstream port started after a cycle
unsigned started_after(const PortLog& log, uint64_t cycle, bool write, Region region) {
  unsigned count = 0;
  for (const PortLog::Transfer& transfer : log.down)
    count += transfer.cycle > cycle && transfer.write == write && transfer.region == region;
  return count;
}

unsigned block_writes_open(const PortLog& log, uint64_t cycle) {
  unsigned count = 0;
  for (const PortLog::Transfer& transfer : log.down)
    count += transfer.write && transfer.region == Region::Block && transfer.cycle <= cycle &&
             (!transfer.done || transfer.done > cycle);
  return count;
}

// Idle window after the last B of a write stream logged from its start, and
// the checks that the stream evicted dirty blocks up to its end
Counts idle_after_writes(WriteRig& writes, const Counts& before, unsigned count,
                         const char* workload) {
  TopRig& rig = writes.rig;
  TestContext& context = rig.context;
  const PortLog& log = writes.log;
  const uint64_t last = std::max(log.last_r, log.last_b);
  const unsigned late = started_after(log, log.last_request, true, Region::Block);
  std::printf("  last upstream request at cycle %llu, last R beat at %llu, last B at %llu; %u "
              "block writes started downstream after the last request, %u open at the last "
              "response\n",
              static_cast<unsigned long long>(log.last_request),
              static_cast<unsigned long long>(log.last_r),
              static_cast<unsigned long long>(log.last_b), late, block_writes_open(log, last));

  // Idle rule
  const IdleOutcome outcome = idle_window(rig, last + 1, workload, true);
  std::printf("  pause from idle cycle %u, %llu macro enables in idle cycles 65 to 128\n",
              outcome.held_from, static_cast<unsigned long long>(outcome.macro_enables));
  report_downstream(context, log, rig.bench().cycle(), last,
                    log.last_b >= log.last_r ? "the last B" : "the last R beat");

  // Workload checks
  const Counts delta = counts(rig) - before;
  std::printf("  %u write misses, %u read misses, %u evictions, %u of them dirty\n",
              delta.write_misses, delta.read_misses, delta.evictions, delta.write_backs);
  context.require(delta.write_misses >= count, strf("every write of the stream missed (%u of %u)",
                                                    delta.write_misses, count));
  context.require(4 * delta.evictions >= 3 * count,
                  strf("three writes in four or more evicted a block (%u evictions)",
                       delta.evictions));
  context.require(4 * delta.write_backs >= 3 * delta.evictions,
                  strf("three evictions in four or more were dirty (%u write-backs)",
                       delta.write_backs));
  context.require(late > 0, "a write-back started downstream after the last upstream request");
  return delta;
}

// Full-sector or partial-strobe write misses on stored raw blocks, two new tags
// in every set after the dirty fill, each evicting a dirty block
void write_misses(TestContext& context, const Latency& latency, bool partial) {
  WriteRig writes(context, latency);
  TopRig& rig = writes.rig;
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned count = kFinalTags * kNumSets;
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < count; ++i) blocks.push_back(new_block(kDirtyPerSet, i));
  if (!rig.store_raw_blocks(random, blocks, 400000) || !write_dirty(rig, false)) return;

  // Final writes, alternating sectors
  const Counts before = counts(rig);
  writes.log.restart();
  for (unsigned i = 0; i < count; ++i) {
    const uint64_t addr = blocks[i] + kSectorBytes * (i % 2);
    const uint64_t strobe = partial ? random_strobe(random) : ~uint64_t(0);
    rig.master().push(write_strobed(uint8_t(i % kIdCount), addr, random_sector(random), strobe));
  }
  if (!rig.drain(400000)) return;
  const std::string workload =
      strf("%u %s write misses into sets of dirty blocks", count,
           partial ? "partial-strobe" : "full-sector");
  idle_after_writes(writes, before, count, workload.c_str());
  rig.finish();
}

// Random reads and writes over the dirty fill and stored raw blocks, then
// write misses once every read is answered, so that a B is the last response
void mixed_writes_last(TestContext& context, const Latency& latency) {
  WriteRig writes(context, latency);
  TopRig& rig = writes.rig;
  if (!rig.start()) return;
  Random random(context.seed);
  std::vector<uint64_t> stored;
  for (unsigned i = 0; i < kMixTags * kNumSets; ++i) stored.push_back(new_block(kDirtyPerSet, i));
  if (!rig.store_raw_blocks(random, stored, 400000) || !write_dirty(rig, false)) return;

  // Mix over the dirty fill and the stored blocks but the last few
  const Counts before = counts(rig);
  UpstreamMaster& master = rig.master();
  const uint64_t reads_before = master.reads_done();
  writes.log.restart();
  unsigned reads = 0;
  const unsigned dirty = kDirtyPerSet * kNumSets;
  const unsigned open_stored = unsigned(stored.size()) - kMixTail;
  for (unsigned i = 0; i < kMixRequests; ++i) {
    const uint64_t block = random.below(2) ? uint64_t(kBlockBytes) * random.below(dirty)
                                           : stored[random.below(open_stored)];
    const uint64_t addr = block + kSectorBytes * random.below(2);
    const uint8_t id = uint8_t(i % kIdCount);
    if (random.below(2)) {
      master.push(UpRequest::read(id, addr));
      ++reads;
    } else {
      const uint64_t strobe = random.below(2) ? ~uint64_t(0) : random_strobe(random);
      master.push(write_strobed(id, addr, random_sector(random), strobe));
    }
  }
  if (!rig.bench().run_until([&] { return master.reads_done() - reads_before >= reads; }, 400000,
                             "every read of the mix answered"))
    return;
  const uint64_t reads_answered = rig.bench().cycle();
  const unsigned writes_open = master.outstanding();

  // Write misses on the stored blocks kept back
  for (unsigned i = 0; i < kMixTail; ++i)
    master.push(write_full(uint8_t(i), stored[open_stored + i] + kSectorBytes * (i % 2),
                           random_sector(random)));
  if (!rig.drain(400000)) return;
  std::printf("  %u requests, %u of them reads, answered by cycle %llu with %u writes open, then "
              "%u write misses\n",
              kMixRequests, reads, static_cast<unsigned long long>(reads_answered), writes_open,
              kMixTail);
  context.require(writes.log.last_b > writes.log.last_r, "a B is the last response");
  idle_after_writes(writes, before, kMixTail, "a mix of reads and writes ending with writes");
  rig.finish();
}

// Whole-slice clean or clean-invalidate of the dirty fill. The operation is a
// request until MAINT_BUSY falls, so the idle cycles count from that fall,
// which irq shows one cycle later.
void maintenance(TestContext& context, const Latency& latency, unsigned op) {
  WriteRig writes(context, latency);
  TopRig& rig = writes.rig;
  if (!rig.start() || !write_dirty(rig, false)) return;
  rig.regs().write(ZF_REG_IRQ_ENABLE, ZF_IRQ_MAINT_DONE_MASK);
  rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
  const Counts before = counts(rig);
  const PortLog& log = writes.log;
  writes.log.restart();
  const uint64_t started = rig.bench().cycle();
  if (!rig.maintain(op, true, 0, 2000000)) return;
  context.require(log.irq_rise != 0, "irq rose for MAINT_DONE");
  if (!log.irq_rise) return;
  const uint64_t fell = log.irq_rise - 1;

  // Downstream writes of the operation
  unsigned block_writes = 0;
  unsigned smt_writes = 0;
  uint64_t last_write_done = 0;
  for (const PortLog::Transfer& transfer : log.down) {
    if (!transfer.write) continue;
    block_writes += transfer.region == Region::Block;
    smt_writes += transfer.region == Region::Smt;
    last_write_done = std::max(last_write_done, transfer.done);
  }
  std::printf("  operation from cycle %llu, MAINT_BUSY fell at cycle %llu and was read at %llu; "
              "%u block writes and %u SMT line writes downstream, the last B %lld cycles before "
              "the fall\n",
              static_cast<unsigned long long>(started), static_cast<unsigned long long>(fell),
              static_cast<unsigned long long>(rig.bench().cycle()), block_writes, smt_writes,
              static_cast<long long>(fell) - static_cast<long long>(last_write_done));

  const char* name = op == ZF_MAINT_OP_CLEAN ? "clean" : "clean-invalidate";
  const std::string workload = strf("a whole-slice %s of the dirty fill", name);
  const IdleOutcome outcome = idle_window(rig, fell + 1, workload.c_str(), true);
  std::printf("  pause from idle cycle %u, %llu macro enables in idle cycles 65 to 128\n",
              outcome.held_from, static_cast<unsigned long long>(outcome.macro_enables));
  report_downstream(context, log, rig.bench().cycle(), fell, "the fall of MAINT_BUSY");

  // Workload checks
  const Counts delta = counts(rig) - before;
  const unsigned resident = 16 * kNumSets;
  std::printf("  %u write-backs by the operation\n", delta.write_backs);
  context.require(4 * delta.write_backs >= 3 * resident,
                  strf("the operation wrote back three quarters of a full array of dirty "
                       "blocks or more (%u of %u)",
                       delta.write_backs, resident));
  context.require(last_write_done && last_write_done <= fell && fell - last_write_done <= 64,
                  "the operation's last downstream write ended within 64 cycles of its end");
  if (kVariantU) context.require(smt_writes > 0, "dirty SMT lines written back by the operation");
  rig.finish();
}

// Variant U: compressed blocks stored through the SMT, every set filled with
// dirty raw rewrites of them, then full-sector writes on the rest, whose
// victims grow from their compressed runs to runs of capacity 4
void compressed_rewrites(TestContext& context, const Latency& latency) {
  WriteRig writes(context, latency);
  TopRig& rig = writes.rig;
  if (!rig.start()) return;
  Random random(context.seed);
  const unsigned stored = (kDirtyPerSet + kFinalTags) * kNumSets;

  // Store pointer blocks, which compress
  for (unsigned i = 0; i < stored; ++i) {
    const uint64_t addr = uint64_t(kBlockBytes) * i;
    const workload::Block data =
        workload::make_block(workload::Kind::Pointer, workload::IntegerForm::SmallRange,
                             context.seed, addr, 0);
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.master().push(UpRequest::write_sector(uint8_t(i % kIdCount),
                                                addr + sector * kSectorBytes,
                                                data.data() + sector * kSectorBytes,
                                                ~uint64_t(0)));
  }
  if (!rig.drain(40ull * stored + 200000) ||
      !rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, 2000000) || !rig.settle(100000))
    return;
  unsigned compressed = 0;
  unsigned raw = 0;
  for (unsigned i = 0; i < stored; ++i) {
    const SmtEntry entry = rig.decoder->entry(uint64_t(kBlockBytes) * i);
    compressed += entry.size >= 1 && entry.size <= 3 && entry.capacity == entry.size;
    raw += entry.capacity == 4;
  }
  std::printf("  %u pointer blocks stored, %u of them compressed in runs of 1 to 3 segments, %u "
              "raw\n",
              stored, compressed, raw);
  context.require(4 * compressed >= 3 * stored,
                  "three stored blocks in four or more compressed in DRAM");

  // Dirty raw rewrites in every set, then the final writes
  if (!write_dirty(rig, false)) return;
  const Counts before = counts(rig);
  writes.log.restart();
  const unsigned count = kFinalTags * kNumSets;
  for (unsigned i = 0; i < count; ++i)
    rig.master().push(write_full(uint8_t(i % kIdCount),
                                 new_block(kDirtyPerSet, i) + kSectorBytes * (i % 2),
                                 random_sector(random)));
  if (!rig.drain(400000)) return;
  const PortLog& log = writes.log;
  unsigned smt_transfers = 0;
  unsigned stack_transfers = 0;
  for (const PortLog::Transfer& transfer : log.down) {
    smt_transfers += transfer.region == Region::Smt;
    stack_transfers += transfer.region == Region::Stack;
  }
  const unsigned smt_late = started_after(log, log.last_request, false, Region::Smt) +
                            started_after(log, log.last_request, true, Region::Smt);
  std::printf("  final writes: %u SMT line transfers and %u stack transfers downstream, %u SMT "
              "line transfers after the last upstream request\n",
              smt_transfers, stack_transfers, smt_late);
  const Counts delta = idle_after_writes(
      writes, before, count, "full-sector writes that evict rewrites of compressed blocks");

  // Every write-back of a raw rewrite whose stored run held 1 to 3 segments
  // takes a run of capacity 4 and frees the old one
  const unsigned grown = delta.write_backs > raw ? delta.write_backs - raw : 0;
  std::printf("  %u metadata lookups, at least %u runs grown and freed\n", delta.metadata, grown);
  context.require(delta.metadata >= delta.write_backs + count,
                  "every write-back and every fill of the final writes looked up its SMT entry");
  context.require(smt_late > 0, "SMT lines moved after the last upstream request");
  context.require(2 * grown >= count, "half the final writes or more grew a compressed run");
  rig.finish();
}

}  // namespace

void register_idle_write_tests(TestRegistry& registry) {
  for (const Latency& latency : {kRated, kSlow}) {
    auto name = [&latency](const char* kind) {
      return variant_name(strf("idle_writes_%s_%s", kind, latency.suffix).c_str());
    };
    registry.add(name("full"),
                 [latency](TestContext& context) { write_misses(context, latency, false); });
    registry.add(name("partial"),
                 [latency](TestContext& context) { write_misses(context, latency, true); });
    registry.add(name("mix"),
                 [latency](TestContext& context) { mixed_writes_last(context, latency); });
    registry.add(name("clean"), [latency](TestContext& context) {
      maintenance(context, latency, ZF_MAINT_OP_CLEAN);
    });
    registry.add(name("clean_invalidate"), [latency](TestContext& context) {
      maintenance(context, latency, ZF_MAINT_OP_CLEAN_INVALIDATE);
    });
    if (kVariantU)
      registry.add(name("compressed"),
                   [latency](TestContext& context) { compressed_rewrites(context, latency); });
  }
}

}  // namespace zf::top
