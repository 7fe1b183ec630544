// Stack cuts after failed spills, and fills through invalid SMT entries

#include <cstdio>
#include <cstring>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "zf_codec.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Downstream writes at the pins: each must lie in a region of the layout, and
// no stack write may go to a beat whose earlier write has no response yet.
// Every fifth stack write is answered SLVERR.
class SpillWatch : public Agent {
 public:
  SpillWatch(Bench& bench, DramModel& dram, const ULayout& layout) : bench_(bench), dram_(dram), layout_(layout) {}

  static constexpr unsigned kFailEvery = 5;

  uint64_t stack_writes = 0;
  uint64_t stack_reads = 0;
  uint64_t failed_spills = 0;
  uint64_t early_rewrites = 0;
  uint64_t stray_writes = 0;

  void observe() override {
    if (bench_.in_reset()) return;
    const AxiPins& down = bench_.pins.down;

    // Retire the beat of each answered stack write
    if (down.b.fire()) {
      auto found = write_ids_.find(down.b.id);
      if (found != write_ids_.end()) {
        if (down.b.resp >= kRespSlvErr) ++failed_spills;
        auto beat = pending_.find(found->second);
        if (beat != pending_.end() && --beat->second == 0) pending_.erase(beat);
        write_ids_.erase(found);
      }
    }

    if (down.ar.fire() && in_region(down.ar.addr, kBeatBytes, layout_.stack_base, layout_.stack_bytes()))
      ++stack_reads;
    if (!down.aw.fire()) return;
    const uint64_t addr = down.aw.addr;
    const uint64_t bytes = uint64_t(down.aw.len + 1) * kBeatBytes;

    // Check the region of every write
    const bool smt = in_region(addr, bytes, layout_.smt_base, layout_.smt_bytes());
    const bool stack = in_region(addr, bytes, layout_.stack_base, layout_.stack_bytes());
    const bool heap = in_region(addr, bytes, layout_.heap_base, layout_.heap_limit - layout_.heap_base);
    if (!smt && !stack && !heap) {
      if (stray_writes < 4)
        std::printf("  write at 0x%llx, %llu bytes, lies in no region of the layout\n",
                    static_cast<unsigned long long>(addr), static_cast<unsigned long long>(bytes));
      ++stray_writes;
    }
    if (!stack) return;

    // Check the beat of every spill, then arm the failure of every fifth
    if (pending_.count(addr)) {
      if (early_rewrites < 4)
        std::printf("  spill at 0x%llx while its earlier write has no response\n",
                    static_cast<unsigned long long>(addr));
      ++early_rewrites;
    }
    ++pending_[addr];
    write_ids_[down.aw.id] = addr;
    ++stack_writes;
    // The model judges a write at its AW handshake, before this agent sees
    // it, so a rule added now fails the next stack write
    if (stack_writes % kFailEvery == kFailEvery - 1) {
      DramErrorRule rule;
      rule.base = layout_.stack_base;
      rule.bytes = layout_.stack_bytes();
      rule.reads = false;
      rule.count = 1;
      dram_.clear_errors();
      dram_.add_error(rule);
    }
  }

 private:
  static bool in_region(uint64_t addr, uint64_t bytes, uint64_t base, uint64_t size) {
    return addr >= base && addr + bytes <= base + size;
  }

  Bench& bench_;
  DramModel& dram_;
  const ULayout& layout_;
  std::map<unsigned, uint64_t> write_ids_;
  std::map<uint64_t, unsigned> pending_;
};

// Writes both sectors of every block with a block of the given size and
// cleans the whole slice, so every block is written back
bool write_and_clean(TopRig& rig, Random& random, const std::vector<uint64_t>& blocks, unsigned size,
                     const char* what) {
  for (size_t i = 0; i < blocks.size() && !rig.bench().stopped(); ++i) {
    const codec::Block block = block_of_size(random, size);
    const uint8_t id = uint8_t(i % 32);
    rig.master().push(UpRequest::write_sector(id, blocks[i], &block[0], ~uint64_t(0)));
    rig.master().push(UpRequest::write_sector(id, blocks[i] + kSectorBytes, &block[kSectorBytes], ~uint64_t(0)));
  }
  if (!rig.drain(2000000)) return false;
  const bool cleaned = rig.maintain(ZF_MAINT_OP_CLEAN, true, 0, 8000000);
  std::printf("  %s: %zu blocks of size %u written and cleaned at cycle %llu\n", what, blocks.size(), size,
              static_cast<unsigned long long>(rig.bench().cycle()));
  std::fflush(stdout);
  return cleaned;
}

std::vector<uint64_t> block_range(uint64_t base, unsigned count) {
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < count; ++i) blocks.push_back(base + kBlockBytes * i);
  return blocks;
}

// Spills of the capacity-1 stack at a long memory latency, every fifth one
// failing. A cut that comes while a spill waits for its turn must move that
// spill to the cut beat, so no spill lands on a beat still being written and
// no refill hands out runs from a beat that was never written.
void u_spill_cut_waiting(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(150, 300).limits(60000000, 60000));
  if (!rig.start()) return;
  Random random(context.seed);
  SpillWatch watch(rig.bench(), rig.dram(), rig.layout);
  rig.bench().attach(watch);
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);
  constexpr unsigned kBlocks = 110;
  const std::vector<uint64_t> first = block_range(0x00000, kBlocks);
  const std::vector<uint64_t> second = block_range(0x10000, kBlocks);

  // Runs of capacity 1, freed by raw rewrites so the stack spills
  if (!write_and_clean(rig, random, first, 1, "first group")) return;
  if (!write_and_clean(rig, random, first, 4, "first group raw, freeing its runs")) return;
  std::printf("  %llu stack writes, %llu of them failed\n", static_cast<unsigned long long>(watch.stack_writes),
              static_cast<unsigned long long>(watch.failed_spills));
  context.require(watch.failed_spills >= 2, "at least two spills failed");

  // Take the freed runs back, which refills the stack past its cuts
  const uint64_t reads_before = watch.stack_reads;
  if (!write_and_clean(rig, random, second, 1, "second group, taking runs")) return;
  std::printf("  %llu stack reads by the second group\n",
              static_cast<unsigned long long>(watch.stack_reads - reads_before));
  rig.dram().clear_errors();

  // Spill beats, write regions, then every block through the SMT and upstream
  std::printf("  %llu spills to a beat still being written, %llu writes outside the layout\n",
              static_cast<unsigned long long>(watch.early_rewrites),
              static_cast<unsigned long long>(watch.stray_writes));
  context.require(watch.early_rewrites == 0, "no spill goes to a beat whose earlier write has no response");
  context.require(watch.stray_writes == 0, "every downstream write lies in a region of the layout");
  const unsigned bad = rig.compare_memory(0, 0x20000);
  context.require(bad == 0, strf("no block shares a segment or lost its data (%u bad)", bad));
  if (!rig.maintain(ZF_MAINT_OP_INVALIDATE, true, 0, 400000)) return;
  std::vector<uint64_t> every = first;
  every.insert(every.end(), second.begin(), second.end());
  for (size_t i = 0; i < every.size(); ++i) {
    rig.master().push(UpRequest::read(uint8_t(i % 32), every[i]));
    rig.master().push(UpRequest::read(uint8_t(i % 32), every[i] + kSectorBytes));
  }
  if (!rig.drain(2000000)) return;
  rig.finish();
}

// One form of an invalid SMT entry, made from the block's valid entry
struct InvalidForm {
  const char* name;
  uint64_t (*make)(uint64_t valid);
};

uint64_t size_five(uint64_t valid) {
  const uint64_t fields = ZF_SMT_SIZE_MASK | ZF_SMT_CAPACITY_MASK;
  return (valid & ~fields) | (uint64_t(5) << ZF_SMT_SIZE_SHIFT) | (uint64_t(5) << ZF_SMT_CAPACITY_SHIFT);
}
uint64_t reserved_low(uint64_t valid) { return valid | (uint64_t(1) << 6); }
uint64_t reserved_high(uint64_t valid) { return valid | (uint64_t(1) << 63); }
uint64_t size_over_capacity(uint64_t valid) {
  const uint64_t fields = ZF_SMT_SIZE_MASK | ZF_SMT_CAPACITY_MASK;
  return (valid & ~fields) | (uint64_t(4) << ZF_SMT_SIZE_SHIFT) | (uint64_t(3) << ZF_SMT_CAPACITY_SHIFT);
}
uint64_t base_without_run(uint64_t valid) {
  // Keep a nonzero run base, so the entry cannot read as an all-zero block
  const uint64_t fields = ZF_SMT_SIZE_MASK | ZF_SMT_CAPACITY_MASK;
  const uint64_t base = valid & ZF_SMT_RUN_BASE_MASK;
  return (valid & ~fields) | (base ? 0 : uint64_t(1) << ZF_SMT_RUN_BASE_SHIFT);
}

// A fill of a block whose SMT entry, on a line not in the metadata cache, is
// invalid in DRAM gets SLVERR on both beats, logs one kind 11 entry with the
// SMT line address, raises IRQ_STATUS.UNCORRECTABLE and counts one
// uncorrectable error. Each form of an invalid entry is tried on a block of
// its own line and metadata set.
void u_invalid_entry_count(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 120).limits(4000000, 40000));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  const InvalidForm forms[] = {
      {"size 5 and capacity 5", size_five},
      {"reserved bit 6 set", reserved_low},
      {"reserved bit 63 set", reserved_high},
      {"size 4 above capacity 3", size_over_capacity},
      {"run base with capacity 0", base_without_run},
  };
  constexpr uint64_t kLineBytes = 4 * kBlockBytes;
  constexpr uint64_t kSetStride = 32 * kLineBytes;
  // Lines 7 apart, so no stream of lines is prefetched
  constexpr uint64_t kLineStride = 7 * kLineBytes;
  std::vector<uint64_t> blocks;
  for (unsigned k = 0; k < std::size(forms); ++k) blocks.push_back(kSetStride + k * kLineStride);
  if (!rig.store_raw_blocks(random, blocks, 400000)) return;

  // Push the lines out of their metadata sets with fills of blocks never written
  for (unsigned k = 0; k < std::size(forms); ++k)
    for (unsigned other = 0; other < 8; ++other)
      rig.master().push(UpRequest::read(uint8_t(other), (2 + other) * kSetStride + k * kLineStride));
  if (!rig.drain(400000) || !rig.settle(100000)) return;

  // Make every entry invalid in DRAM
  for (unsigned k = 0; k < std::size(forms); ++k) {
    const uint64_t entry_addr = rig.layout.smt_entry(blocks[k]);
    uint8_t bytes[8];
    rig.dram().memory().read_bytes(entry_addr, bytes, 8);
    uint64_t valid = 0;
    std::memcpy(&valid, bytes, 8);
    const uint64_t invalid = forms[k].make(valid);
    std::memcpy(bytes, &invalid, 8);
    rig.dram().memory().write_bytes(entry_addr, bytes, 8);
    std::printf("  block 0x%llx: entry 0x%016llx made 0x%016llx, %s\n", static_cast<unsigned long long>(blocks[k]),
                static_cast<unsigned long long>(valid), static_cast<unsigned long long>(invalid), forms[k].name);
  }

  // R beats and SMT line reads of the block under test
  uint64_t block = 0;
  bool failing = false;
  fail_block_while(rig, block, failing);
  unsigned slverr_beats = 0;
  unsigned okay_beats = 0;
  unsigned line_reads = 0;
  uint64_t line = 0;
  Watcher watcher([&] {
    if (bench.in_reset()) return;
    if (bench.pins.up.r.fire()) ++(bench.pins.up.r.resp == kRespSlvErr ? slverr_beats : okay_beats);
    if (bench.pins.down.ar.fire() && bench.pins.down.ar.addr == line) ++line_reads;
  });
  bench.attach(watcher);

  for (unsigned k = 0; k < std::size(forms); ++k) {
    block = blocks[k];
    line = smt_line_address(rig.layout, block);
    std::printf("  read of block 0x%llx, %s\n", static_cast<unsigned long long>(block), forms[k].name);

    // Start from an empty log, a clear interrupt and a known count
    ErrlogEntry entry;
    while (rig.regs().pop_errlog(&entry)) {
    }
    rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
    const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
    slverr_beats = okay_beats = line_reads = 0;

    // One read of a sector of the block
    failing = true;
    rig.run_one(UpRequest::read(uint8_t(k), block + kSectorBytes * (k % 2)));
    failing = false;
    rig.settle(100000);
    const uint32_t counted = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS) - uncorrectable;
    const bool irq = rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK;
    unsigned logged = 0;
    unsigned matching = 0;
    while (rig.regs().pop_errlog(&entry)) {
      std::printf("    logged: kind %u, source %u, address 0x%llx, detail %u\n", entry.kind, entry.source,
                  static_cast<unsigned long long>(entry.addr), entry.detail);
      ++logged;
      if (entry.kind == ZF_ERR_METADATA_CACHE && entry.source == ZF_SRC_MEMORY_STORE && entry.addr == line &&
          entry.detail == 0)
        ++matching;
    }
    std::printf("    %u SLVERR and %u OKAY beats, %u line reads, UNCORRECTABLE %u, counted %u\n", slverr_beats,
                okay_beats, line_reads, irq ? 1 : 0, counted);
    const std::string form = forms[k].name;
    context.require(line_reads == 1, form + ": the SMT line is read from DRAM");
    context.require(slverr_beats == 2 && okay_beats == 0, form + ": both R beats get SLVERR");
    context.require(logged == 1 && matching == 1, form + ": one kind 11 entry with the SMT line address");
    context.require(irq, form + ": IRQ_STATUS.UNCORRECTABLE raised");
    context.require(counted == 1, form + strf(": UNCORRECTABLE_ERRORS grew by 1 (%u)", counted));
  }
  rig.finish();
}

}  // namespace

void register_store_cut_tests(TestRegistry& registry) {
  if (kVariantU) {
    registry.add("u_spill_cut_waiting", u_spill_cut_waiting, 834);
    registry.add("u_invalid_entry_count", u_invalid_entry_count, 835);
  }
}

}  // namespace zf::top
