// Free-run stacks, heap bound and stream detector at their edges

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <vector>

#include "zf_codec.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr uint64_t kSegmentBytes = 32;
constexpr uint64_t kSmtLineBlocks = 4;
constexpr uint64_t kSmtLineBytes = 32;

// Stack region transfers at the pins, with the addresses of failed writes
class StackWatch : public Agent {
 public:
  StackWatch(Bench& bench, const ULayout& layout) : bench_(bench), layout_(layout) {}

  uint64_t reads = 0;
  uint64_t writes = 0;
  std::vector<uint64_t> read_addresses;
  std::vector<uint64_t> failed_writes;

  void clear() {
    reads = writes = 0;
    read_addresses.clear();
    failed_writes.clear();
  }

  void observe() override {
    if (bench_.in_reset()) return;
    const AxiPins& down = bench_.pins.down;
    if (down.b.fire()) {
      auto found = write_ids_.find(down.b.id);
      if (found != write_ids_.end()) {
        if (down.b.resp >= kRespSlvErr) failed_writes.push_back(found->second);
        write_ids_.erase(found);
      }
    }
    if (down.ar.fire() && in_stack(down.ar.addr)) {
      ++reads;
      read_addresses.push_back(down.ar.addr);
    }
    if (down.aw.fire() && in_stack(down.aw.addr)) {
      ++writes;
      write_ids_[down.aw.id] = down.aw.addr;
    }
  }

 private:
  bool in_stack(uint64_t addr) const {
    return addr >= layout_.stack_base && addr < layout_.stack_base + layout_.stack_bytes();
  }

  Bench& bench_;
  const ULayout& layout_;
  std::map<unsigned, uint64_t> write_ids_;
};

// Writes both sectors of every block with a block of its size, then cleans
// the whole slice so that every block is written back
bool write_and_clean(TopRig& rig, Random& random, const std::vector<uint64_t>& blocks, unsigned size,
                     const char* what) {
  for (size_t i = 0; i < blocks.size() && !rig.bench().stopped(); ++i) {
    const codec::Block block = block_of_size(random, size);
    const uint8_t id = uint8_t(i % 32);
    rig.master().push(UpRequest::write_sector(id, blocks[i], &block[0], ~uint64_t(0)));
    rig.master().push(UpRequest::write_sector(id, blocks[i] + kSectorBytes, &block[kSectorBytes], ~uint64_t(0)));
  }
  if (!rig.drain(800000)) return false;
  const bool cleaned = rig.maintain(ZF_MAINT_OP_CLEAN, true, 0, 4000000);
  std::printf("  %s: %zu blocks of size %u written and cleaned\n", what, blocks.size(), size);
  std::fflush(stdout);
  return cleaned;
}

std::vector<uint64_t> block_range(uint64_t base, unsigned count) {
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < count; ++i) blocks.push_back(base + kBlockBytes * i);
  return blocks;
}

// Reads both sectors of every block back through the scoreboard after a
// whole-slice invalidate, so each one is filled from what the store holds
bool read_back(TopRig& rig, const std::vector<uint64_t>& blocks) {
  if (!rig.maintain(ZF_MAINT_OP_INVALIDATE, true, 0, 400000)) return false;
  for (size_t i = 0; i < blocks.size(); ++i) {
    rig.master().push(UpRequest::read(uint8_t(i % 32), blocks[i]));
    rig.master().push(UpRequest::read(uint8_t(i % 32), blocks[i] + kSectorBytes));
  }
  return rig.drain(800000);
}

// A failed spill of the capacity-1 stack, at a stack beat that an earlier
// spill wrote and a refill read back, must lose the runs it carried. Were the
// beat read back again, its stale runs, which now hold live blocks, would be
// handed out a second time.
void u_spill_error_refill(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 60).limits(20000000, 40000));
  if (!rig.start()) return;
  Random random(context.seed);
  StackWatch stacks(rig.bench(), rig.layout);
  rig.bench().attach(stacks);
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);
  constexpr unsigned kBlocks = 64;
  constexpr unsigned kFailedSpills = 4;
  const std::vector<uint64_t> first = block_range(0x00000, kBlocks);
  const std::vector<uint64_t> second = block_range(0x10000, kBlocks);
  const std::vector<uint64_t> third = block_range(0x20000, kBlocks);
  const std::vector<uint64_t> fourth = block_range(0x30000, kBlocks);

  // Free 64 runs of capacity 1, which spill, and take them back by refills
  if (!write_and_clean(rig, random, first, 1, "first group")) return;
  if (!write_and_clean(rig, random, first, 4, "first group raw, freeing its runs")) return;
  const uint64_t first_spills = stacks.writes;
  stacks.clear();
  if (!write_and_clean(rig, random, second, 1, "second group, taking the freed runs")) return;
  const uint64_t first_refills = stacks.reads;
  std::printf("  %llu spills of the freed runs, %llu refills by the second group\n",
              static_cast<unsigned long long>(first_spills), static_cast<unsigned long long>(first_refills));
  context.require(first_spills >= 8 && first_refills >= 8, "the freed runs spill and are read back");

  // Free 64 more runs with the first spills failing, so those beats keep the
  // runs of the second group
  stacks.clear();
  if (!write_and_clean(rig, random, third, 1, "third group")) return;
  DramErrorRule error;
  error.base = rig.layout.stack_base;
  error.bytes = rig.layout.stack_bytes();
  error.reads = false;
  error.count = kFailedSpills;
  rig.dram().add_error(error);
  if (!write_and_clean(rig, random, third, 4, "third group raw, spills failing")) return;
  rig.dram().clear_errors();
  const std::vector<uint64_t> failed = stacks.failed_writes;
  for (uint64_t addr : failed)
    std::printf("  failed spill at 0x%llx\n", static_cast<unsigned long long>(addr));
  context.require(failed.size() == kFailedSpills, strf("%u spills failed (%zu seen)", kFailedSpills, failed.size()));

  // One kind 6 entry by the store for each failed spill
  std::multiset<uint64_t> logged;
  ErrlogEntry entry;
  unsigned other = 0;
  while (rig.regs().pop_errlog(&entry)) {
    const unsigned traffic = (entry.detail & ZF_ERR_DETAIL_CLASS_MASK) >> ZF_ERR_DETAIL_CLASS_SHIFT;
    std::printf("  logged: kind %u, source %u, address 0x%llx, traffic class %u\n", entry.kind, entry.source,
                static_cast<unsigned long long>(entry.addr), traffic);
    if (entry.kind == ZF_ERR_DOWNSTREAM_WRITE && entry.source == ZF_SRC_MEMORY_STORE && traffic == ZF_TRAFFIC_STACK)
      logged.insert(entry.addr);
    else
      ++other;
  }
  context.require(logged == std::multiset<uint64_t>(failed.begin(), failed.end()) && other == 0,
                  "each failed spill is logged once as kind 6 with its own address");

  // Take runs again, which drains the stack past the failed beats
  stacks.clear();
  if (!write_and_clean(rig, random, fourth, 1, "fourth group, taking runs")) return;
  unsigned stale_reads = 0;
  for (uint64_t addr : stacks.read_addresses)
    if (std::find(failed.begin(), failed.end(), addr) != failed.end()) ++stale_reads;
  std::printf("  %llu refills by the fourth group, %u of them at a beat whose spill failed\n",
              static_cast<unsigned long long>(stacks.reads), stale_reads);

  // Every block keeps its own segments and data
  std::vector<uint64_t> every = first;
  for (const auto* group : {&second, &third, &fourth}) every.insert(every.end(), group->begin(), group->end());
  const unsigned bad = rig.compare_memory(0, 0x40000);
  context.require(bad == 0, strf("no block shares a segment or lost its data (%u bad)", bad));
  if (!read_back(rig, every)) return;
  rig.finish();
}

// A heap of the size that the Slice specification states never runs out, at
// the smallest covered size, taken as far as it goes: every block first
// written back at size 3 and then raw, so it takes runs of 3 and 4 from the
// bump pointer. The limit is the bound rounded up to the limit's 4 KiB step.
void u_heap_bound_edge(TestContext& context) {
  const uint64_t smt_size = uint64_t(64) << 10;
  RigOptions options = RigOptions().steady().latency(30, 60).limits(20000000, 40000);
  options.smt_size = smt_size;
  TopRig rig(context, options);
  const uint64_t blocks = smt_size / kBlockBytes;
  const uint64_t bound_segments = ((7 * blocks + 14) * 128 + 124) / 125;
  const uint64_t heap_bytes = (bound_segments * kSegmentBytes + 4095) / 4096 * 4096;
  rig.layout.heap_limit = rig.layout.heap_base + heap_bytes;
  std::printf("  %llu covered blocks, bound %llu segments, heap of %llu bytes\n",
              static_cast<unsigned long long>(blocks), static_cast<unsigned long long>(bound_segments),
              static_cast<unsigned long long>(heap_bytes));
  if (!rig.start()) return;
  Random random(context.seed);
  const std::vector<uint64_t> every = block_range(0, unsigned(blocks));

  // Runs of 3 for every block, then runs of 4
  if (!write_and_clean(rig, random, every, 3, "every block")) return;
  if (!write_and_clean(rig, random, every, 4, "every block raw")) return;
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  const uint32_t events = rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS);
  const uint32_t irq = rig.regs().read(ZF_REG_IRQ_STATUS);
  unsigned exhausted_logged = 0;
  ErrlogEntry entry;
  while (rig.regs().pop_errlog(&entry))
    if (entry.kind == ZF_ERR_HEAP_EXHAUSTED) ++exhausted_logged;
  std::printf("  HEAP_WAIT %u, HEAP_EXHAUSTED %u, exhaustion events %u, kind 7 entries %u\n",
              (status & ZF_STATUS_HEAP_WAIT_MASK) ? 1 : 0, (irq & ZF_IRQ_HEAP_EXHAUSTED_MASK) ? 1 : 0, events,
              exhausted_logged);
  context.require(!(status & ZF_STATUS_HEAP_WAIT_MASK) && !(irq & ZF_IRQ_HEAP_EXHAUSTED_MASK) && events == 0 &&
                      exhausted_logged == 0,
                  "the heap of the stated bound never runs out");

  // Data and runs through the SMT, then every block read back
  const unsigned bad = rig.compare_memory(0, smt_size);
  context.require(bad == 0, strf("every block decodes to its data (%u bad)", bad));
  if (!read_back(rig, every)) return;
  rig.finish();
}

// The stream detector compares SMT lines by their low 16 bits. Two streams of
// fills exactly 65,536 lines apart are interleaved, the upper one ending at
// the last SMT line. The lines they alias may start a few prefetches that no
// fill needs, but no line past the SMT end is read, and every fill is
// answered with its data.
void u_stream_alias_lines(TestContext& context) {
  constexpr uint64_t kAliasLines = uint64_t(1) << 16;
  constexpr unsigned kStreamLines = 32;
  // Prefetches not needed by any fill: a window of 6 lines for each stream, twice over
  constexpr uint64_t kSpareLines = 24;
  const uint64_t smt_size = uint64_t(33) << 20;
  RigOptions options = RigOptions().steady().latency(60, 60).limits(30000000, 40000);
  options.smt_size = smt_size;
  TopRig rig(context, options);
  if (!rig.start()) return;
  const uint64_t smt_lines = smt_size / (kSmtLineBlocks * kBlockBytes);
  const uint64_t upper_first = smt_lines - kStreamLines;
  const uint64_t lower_first = upper_first - kAliasLines;

  // SMT line reads at the pins
  Bench& bench = rig.bench();
  std::set<uint64_t> lines_read;
  uint64_t past_end = 0;
  Watcher watcher([&] {
    if (bench.in_reset() || !bench.pins.down.ar.fire()) return;
    const uint64_t addr = bench.pins.down.ar.addr;
    if (addr < rig.layout.smt_base || addr >= rig.layout.smt_base + 2 * rig.layout.smt_bytes()) return;
    const uint64_t line = (addr - rig.layout.smt_base) / kSmtLineBytes;
    if (line >= smt_lines) ++past_end;
    lines_read.insert(line);
  });
  bench.attach(watcher);

  // Store data in the blocks of both streams, then start from an empty slice
  Random random(context.seed);
  std::vector<uint64_t> blocks;
  for (uint64_t first : {lower_first, upper_first})
    for (uint64_t line = first; line < first + kStreamLines; ++line)
      for (uint64_t b = 0; b < kSmtLineBlocks; ++b) blocks.push_back((line * kSmtLineBlocks + b) * kBlockBytes);
  if (!rig.store_raw_blocks(random, blocks, 4000000)) return;

  // Read 256 other lines so that the metadata cache holds none of the streams
  for (uint64_t line = 0; line < 256; ++line)
    rig.master().push(UpRequest::read(uint8_t(line % 32), (1024 + line) * kSmtLineBlocks * kBlockBytes));
  if (!rig.drain(2000000)) return;
  if (!rig.maintain(ZF_MAINT_OP_INVALIDATE, true, 0, 400000) || !rig.settle(100000)) return;
  lines_read.clear();
  past_end = 0;

  // Fills of the two streams in turn, one line of each at a time
  std::set<uint64_t> needed;
  for (unsigned i = 0; i < kStreamLines; ++i) {
    for (uint64_t first : {lower_first, upper_first}) {
      const uint64_t line = first + i;
      needed.insert(line);
      for (uint64_t b = 0; b < kSmtLineBlocks; ++b) {
        const uint64_t block = (line * kSmtLineBlocks + b) * kBlockBytes;
        rig.master().push(UpRequest::read(uint8_t((i * 8 + b) % 32), block));
      }
    }
  }
  if (!rig.drain(2000000)) return;
  rig.settle(200000);
  uint64_t spare = 0;
  for (uint64_t line : lines_read)
    if (!needed.count(line)) ++spare;
  std::printf("  %zu SMT lines read for %zu lines filled: %llu not needed, %llu past the SMT end\n",
              lines_read.size(), needed.size(), static_cast<unsigned long long>(spare),
              static_cast<unsigned long long>(past_end));
  context.require(past_end == 0, "no SMT line past the SMT end is read");
  context.require(spare <= kSpareLines,
                  strf("at most %llu prefetched lines not needed (%llu)", static_cast<unsigned long long>(kSpareLines),
                       static_cast<unsigned long long>(spare)));
  for (uint64_t line : needed)
    context.require(lines_read.count(line) > 0, strf("SMT line %llu read", static_cast<unsigned long long>(line)));
  rig.finish();
}

}  // namespace

void register_store_edge_tests(TestRegistry& registry) {
  if (kVariantU) {
    registry.add("u_spill_error_refill", u_spill_error_refill, 831);
    registry.add("u_heap_bound_edge", u_heap_bound_edge, 832);
    registry.add("u_stream_alias_lines", u_stream_alias_lines, 833);
  }
}

}  // namespace zf::top
