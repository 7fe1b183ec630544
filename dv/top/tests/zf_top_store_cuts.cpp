// Fills through invalid SMT entries

#include <cstdio>
#include <cstring>
#include <iterator>
#include <string>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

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
    registry.add("u_invalid_entry_count", u_invalid_entry_count, 835);
  }
}

}  // namespace zf::top
