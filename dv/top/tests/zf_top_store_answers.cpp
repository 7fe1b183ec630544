// Maintenance completion, heap exhaustion and stack transfer answers

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <vector>

#include "zf_codec.h"
#include "zf_top_backdoor.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Downstream writes from AW to B, and the cycle in which irq rises
class WriteTracker : public Agent {
 public:
  explicit WriteTracker(TopRig& rig) : rig_(rig) {}

  std::map<unsigned, uint64_t> outstanding;
  uint64_t writes = 0;
  uint64_t responses = 0;
  uint64_t last_response = 0;
  uint64_t irq_rise = 0;
  // Writes still without their response when irq rose
  size_t open_at_irq = 0;

  void arm() {
    irq_rise = 0;
    open_at_irq = 0;
    was_high_ = rig_.env->irq.level();
  }

  void observe() override {
    Bench& bench = rig_.bench();
    if (bench.in_reset()) return;
    const AxiPins& down = bench.pins.down;
    if (down.b.fire()) {
      outstanding.erase(down.b.id);
      ++responses;
      last_response = bench.cycle();
    }
    if (down.aw.fire()) {
      outstanding[down.aw.id] = down.aw.addr;
      ++writes;
    }
    const bool high = rig_.env->irq.level();
    if (high && !was_high_ && !irq_rise) {
      irq_rise = bench.cycle();
      open_at_irq = outstanding.size();
    }
    was_high_ = high;
  }

 private:
  TopRig& rig_;
  bool was_high_ = false;
};

// Runs a maintenance operation with MAINT_DONE as the only enabled interrupt,
// and checks that no downstream write is left without its response when the
// interrupt rises
void expect_done_after_responses(TopRig& rig, WriteTracker& tracker, bool whole, uint64_t block,
                                 const char* what) {
  TestContext& context = rig.context;
  rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
  rig.regs().write(ZF_REG_IRQ_ENABLE, ZF_IRQ_MAINT_DONE_MASK);
  const uint64_t writes_before = tracker.writes;
  tracker.arm();
  const uint64_t start = rig.bench().cycle();
  const bool done = rig.maintain(ZF_MAINT_OP_CLEAN, whole, block, 2000000);
  rig.bench().run_until([&] { return tracker.outstanding.empty(); }, 5000, "write responses");
  std::printf("  %s: %llu downstream writes, the last response at cycle +%lld, MAINT_DONE at cycle "
              "+%lld with %zu writes unanswered\n",
              what, static_cast<unsigned long long>(tracker.writes - writes_before),
              static_cast<long long>(tracker.last_response - start),
              static_cast<long long>(tracker.irq_rise ? tracker.irq_rise - start : 0), tracker.open_at_irq);
  context.require(done, strf("%s completes", what));
  context.require(tracker.writes > writes_before, strf("%s writes downstream", what));
  context.require(tracker.irq_rise != 0, strf("%s raises MAINT_DONE", what));
  context.require(tracker.open_at_irq == 0,
                  strf("%s completes only after every write has its response (%zu open)", what,
                       tracker.open_at_irq));
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);
  rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
}

// A clean by address and a whole-slice clean complete only after every
// write-back they caused has its DRAM write response. The DRAM answers after
// 400 cycles, so a completion at issue is seen.
void clean_after_write_responses(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(40, 40).limits(3000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  WriteTracker tracker(rig);
  rig.bench().attach(tracker);

  // Dirty raw blocks, resident
  const unsigned blocks = 96;
  for (unsigned i = 0; i < blocks; ++i) {
    const uint64_t block = 0x10000 + kBlockBytes * i;
    rig.master().push(write_full(uint8_t(i % 32), block, random_sector(random)));
    rig.master().push(write_full(uint8_t(i % 32), block + kSectorBytes, random_sector(random)));
  }
  if (!rig.drain()) return;
  context.require(rig.settle(100000), "background work settles");
  rig.dram().config().latency_min = rig.dram().config().latency_max = 400;

  // By address, then the whole slice
  expect_done_after_responses(rig, tracker, false, 0x10000, "clean by address");
  expect_done_after_responses(rig, tracker, true, 0, "whole-slice clean");
  rig.dram().config().latency_min = rig.dram().config().latency_max = 40;
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : 0x100000);
  rig.finish();
}

// Heap exhaustion logs the capacity that the waiting write-back needs: 1 for
// a block of one segment, 4 for a raw block
void u_heap_exhausted_capacity(TestContext& context) {
  TopRig rig(context, RigOptions().limits(2000000, 20000));
  // One 4 KiB page of heap: 32 raw blocks fill it exactly
  rig.layout.heap_limit = rig.layout.heap_base + 4096;
  if (!rig.start()) return;
  Random random(context.seed);
  std::vector<uint64_t> stored;
  for (unsigned i = 0; i < 32; ++i) stored.push_back(kBlockBytes * 3 * i);
  if (!rig.store_raw_blocks(random, stored, 400000)) return;
  context.require(!(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_HEAP_WAIT_MASK),
                  "32 raw blocks fit the page of heap");

  // A block that compresses to one segment, cleaned, waits for a run of 1
  auto wait_for_run = [&](uint64_t block, bool compressible, unsigned capacity, uint32_t events) {
    const auto sector = one_segment_sector();
    rig.run_one(write_full(1, block, compressible ? sector : random_sector(random)));
    rig.run_one(write_full(1, block + kSectorBytes, compressible ? sector : random_sector(random)));
    context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN, false, block, 0), "START accepted");
    const bool waiting = rig.regs().wait_status(ZF_STATUS_HEAP_WAIT_MASK, 100000, "STATUS.HEAP_WAIT");
    context.require(waiting, "HEAP_WAIT set");
    ErrlogEntry entry;
    const bool logged = rig.regs().pop_errlog(&entry);
    std::printf("  block 0x%llx waits: log kind %u, source %u, address 0x%llx, detail %u; "
                "capacity needed %u\n",
                static_cast<unsigned long long>(block), entry.kind, entry.source,
                static_cast<unsigned long long>(entry.addr), entry.detail, capacity);
    context.require(logged && entry.kind == ZF_ERR_HEAP_EXHAUSTED && entry.source == ZF_SRC_MEMORY_STORE &&
                        entry.addr == block,
                    "kind 7 logged by the store with the block address");
    context.require((entry.detail & 7) == capacity,
                    strf("kind 7 detail gives capacity %u, %u logged", capacity, entry.detail & 7));
    context.require(rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS) == events,
                    strf("%u exhaustion events", events));
  };
  wait_for_run(0x40000, true, 1, 1);

  // A second page lets it go; 31 raw blocks then leave 3 segments, too few for a raw block
  const uint64_t second_limit = rig.layout.heap_base + 2 * 4096;
  context.require(rig.regs().write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI, second_limit),
                  "limit raised by one page");
  context.require(rig.wait_maint_idle(100000), "the clean finishes after the raise");
  std::vector<uint64_t> more;
  for (unsigned i = 0; i < 31; ++i) more.push_back(0x60000 + kBlockBytes * i);
  for (uint64_t block : more) {
    rig.master().push(write_full(2, block, random_sector(random)));
    rig.master().push(write_full(2, block + kSectorBytes, random_sector(random)));
  }
  if (!rig.drain()) return;
  for (uint64_t block : more) rig.maintain(ZF_MAINT_OP_CLEAN, false, block, 100000);
  context.require(!(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_HEAP_WAIT_MASK),
                  "31 raw blocks fit the second page");
  wait_for_run(0x80000, false, 4, 2);

  // Raise to the full heap and compare memory
  context.require(rig.regs().write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI,
                                        rig.layout.heap_base + 2 * rig.layout.smt_size),
                  "limit raised to the full heap");
  context.require(rig.wait_maint_idle(100000), "the second clean finishes after the raise");
  rig.checkpoint(0, 0x100000);
  rig.finish();
}

// Stack transfers at the pins: outstanding reads and writes in the stack
// region, and the address of every failed one in order
class StackTracker : public Agent {
 public:
  StackTracker(Bench& bench, const ULayout& layout) : bench_(bench), layout_(layout) {}

  unsigned reads_open = 0;
  unsigned writes_open = 0;
  unsigned reads_max = 0;
  unsigned writes_max = 0;
  unsigned both_max = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;
  std::vector<uint64_t> failed_reads;
  std::vector<uint64_t> failed_writes;

  void clear() {
    reads_max = reads_open;
    writes_max = writes_open;
    both_max = reads_open + writes_open;
    reads = writes = 0;
    failed_reads.clear();
    failed_writes.clear();
  }

  void observe() override {
    if (bench_.in_reset()) return;
    const AxiPins& down = bench_.pins.down;
    if (down.r.fire() && down.r.last) {
      auto found = read_ids_.find(down.r.id);
      if (found != read_ids_.end()) {
        if (down.r.resp >= kRespSlvErr) failed_reads.push_back(found->second);
        read_ids_.erase(found);
        --reads_open;
      }
    }
    if (down.b.fire()) {
      auto found = write_ids_.find(down.b.id);
      if (found != write_ids_.end()) {
        if (down.b.resp >= kRespSlvErr) failed_writes.push_back(found->second);
        write_ids_.erase(found);
        --writes_open;
      }
    }
    if (down.ar.fire() && in_stack(down.ar.addr)) {
      read_ids_[down.ar.id] = down.ar.addr;
      ++reads;
      reads_max = std::max(reads_max, ++reads_open);
    }
    if (down.aw.fire() && in_stack(down.aw.addr)) {
      write_ids_[down.aw.id] = down.aw.addr;
      ++writes;
      writes_max = std::max(writes_max, ++writes_open);
    }
    both_max = std::max(both_max, reads_open + writes_open);
  }

 private:
  bool in_stack(uint64_t addr) const {
    return addr >= layout_.stack_base && addr < layout_.stack_base + layout_.stack_bytes();
  }

  Bench& bench_;
  const ULayout& layout_;
  std::map<unsigned, uint64_t> read_ids_;
  std::map<unsigned, uint64_t> write_ids_;
};

// Pops the log and checks one entry per failed stack transfer, each with
// its own transfer's address: kind 5 for a refill, kind 6 for a spill
void expect_stack_entries(TopRig& rig, const std::vector<uint64_t>& reads,
                          const std::vector<uint64_t>& writes) {
  TestContext& context = rig.context;
  std::multiset<std::pair<unsigned, uint64_t>> expected;
  for (uint64_t addr : reads) expected.insert({ZF_ERR_DOWNSTREAM_READ, addr});
  for (uint64_t addr : writes) expected.insert({ZF_ERR_DOWNSTREAM_WRITE, addr});
  for (const auto& item : expected)
    std::printf("  failed %s at 0x%llx\n", item.first == ZF_ERR_DOWNSTREAM_READ ? "refill" : "spill",
                static_cast<unsigned long long>(item.second));
  std::multiset<std::pair<unsigned, uint64_t>> logged;
  unsigned wrong = 0;
  ErrlogEntry entry;
  while (rig.regs().pop_errlog(&entry)) {
    const unsigned traffic = (entry.detail & ZF_ERR_DETAIL_CLASS_MASK) >> ZF_ERR_DETAIL_CLASS_SHIFT;
    const bool known = expected.count({entry.kind, entry.addr}) > 0;
    std::printf("  logged: kind %u, source %u, address 0x%llx, traffic class %u%s\n", entry.kind,
                entry.source, static_cast<unsigned long long>(entry.addr), traffic,
                known ? "" : " (no failed transfer of this kind at this address)");
    if (entry.source != ZF_SRC_MEMORY_STORE || traffic != ZF_TRAFFIC_STACK) ++wrong;
    logged.insert({entry.kind, entry.addr});
  }
  context.require(logged.size() == expected.size(),
                  strf("%zu entries for %zu failed transfers", logged.size(), expected.size()));
  context.require(wrong == 0, "every entry is the store's with traffic class 2");
  context.require(logged == expected, "each entry carries its own transfer's kind and address");
}

// Spills of one free-run stack and refills of the two others in flight
// together, the first of each failing. Blocks of one segment give up their
// runs when they are written raw, which spills, while new blocks of two and
// three segments take runs back, which refills.
void u_stack_transfer_errors(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(300, 300).limits(8000000, 40000));
  if (!rig.start()) return;
  Random random(context.seed);
  StackTracker stacks(rig.bench(), rig.layout);
  rig.bench().attach(stacks);
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);
  constexpr unsigned kFailures = 4;
  struct Stored {
    uint64_t addr;
    unsigned size;
  };

  // Writes blocks of the given sizes and cleans the slice
  auto write_blocks = [&](const std::vector<Stored>& blocks, const char* what) {
    for (size_t i = 0; i < blocks.size() && !rig.bench().stopped(); ++i) {
      const codec::Block block = block_of_size(random, blocks[i].size);
      const uint8_t id = uint8_t(i % 32);
      rig.master().push(UpRequest::write_sector(id, blocks[i].addr, &block[0], ~uint64_t(0)));
      rig.master().push(
          UpRequest::write_sector(id, blocks[i].addr + kSectorBytes, &block[kSectorBytes], ~uint64_t(0)));
    }
    rig.drain(400000);
    const bool cleaned = rig.maintain(ZF_MAINT_OP_CLEAN, true, 0, 2000000);
    std::printf("  %s: %zu blocks; stack reads %llu, writes %llu, at most %u reads, %u writes and %u "
                "transfers in flight\n",
                what, blocks.size(), static_cast<unsigned long long>(stacks.reads),
                static_cast<unsigned long long>(stacks.writes), stacks.reads_max, stacks.writes_max,
                stacks.both_max);
    return cleaned;
  };
  auto group = [](uint64_t base, unsigned count, unsigned first_size, unsigned sizes) {
    std::vector<Stored> blocks;
    for (unsigned i = 0; i < count; ++i) blocks.push_back({base + kBlockBytes * i, first_size + i % sizes});
    return blocks;
  };
  auto raw = [](std::vector<Stored> blocks) {
    for (Stored& block : blocks) block.size = 4;
    return blocks;
  };

  // Runs of capacity 2 and 3 freed into their stacks, which spill to DRAM,
  // and runs of capacity 1 held by a second group
  const std::vector<Stored> pairs = group(0, 192, 2, 2);
  const std::vector<Stored> singles = group(0x20000, 128, 1, 1);
  std::vector<Stored> first = pairs;
  first.insert(first.end(), singles.begin(), singles.end());
  if (!write_blocks(first, "blocks of sizes 1 to 3")) return;
  if (!write_blocks(raw(pairs), "the blocks of sizes 2 and 3 raw, freeing their runs")) return;
  context.require(stacks.writes > 0, "the freed runs spill");

  // Spills of capacity 1 beside refills of capacities 2 and 3, some failing
  stacks.clear();
  DramErrorRule error;
  error.base = rig.layout.stack_base;
  error.bytes = rig.layout.stack_bytes();
  error.writes = false;
  error.count = kFailures;
  rig.dram().add_error(error);
  error.reads = false;
  error.writes = true;
  rig.dram().add_error(error);
  std::vector<Stored> mixed;
  const std::vector<Stored> fresh = group(0x40000, 128, 2, 2);
  const std::vector<Stored> grown = raw(singles);
  for (size_t i = 0; i < fresh.size(); ++i) {
    mixed.push_back(fresh[i]);
    mixed.push_back(grown[i]);
  }
  if (!write_blocks(mixed, "new blocks of sizes 2 and 3 beside the blocks of size 1 raw")) return;
  rig.dram().clear_errors();
  context.require(stacks.reads > 0 && stacks.writes > 0, "the stacks both spill and refill");
  context.require(stacks.both_max >= 2,
                  strf("several stack transfers in flight at once (%u seen)", stacks.both_max));
  std::vector<uint64_t> failed = stacks.failed_reads;
  failed.insert(failed.end(), stacks.failed_writes.begin(), stacks.failed_writes.end());
  context.require(stacks.failed_reads.size() == std::min<uint64_t>(kFailures, stacks.reads) &&
                      stacks.failed_writes.size() == std::min<uint64_t>(kFailures, stacks.writes),
                  "the first refills and spills failed");
  expect_stack_entries(rig, stacks.failed_reads, stacks.failed_writes);
  rig.compare_memory(0, rig.layout.smt_size);
  rig.finish();
}

// After a cached SMT line is dropped for an uncorrectable entry and read
// again, the lookup that reads it counts as a metadata-cache miss
void u_metadata_refetch_counts(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const uint64_t x = 0x6000;
  if (!rig.store_raw_blocks(random, {x}, 400000)) return;

  // A fill and an invalidate by address leave the line of X cached and clean
  rig.run_one(UpRequest::read(1, x));
  rig.maintain(ZF_MAINT_OP_INVALIDATE, false, x, 100000);
  rig.settle(100000);
  const SmtEntry smt = rig.decoder->entry(x);
  const uint64_t check = secded_check(smt.raw, 64);
  const unsigned check_bits = secded_check_bits(64);
  BackdoorRam* found_ram = nullptr;
  uint64_t found_word = 0;
  unsigned found_bit = 0;
  unsigned found = 0;
  for (BackdoorRam* ram : backdoor.find({"u_mem_store"})) {
    if (ram->width() < 64 + check_bits) continue;
    for (uint64_t word = 0; word < ram->depth(); ++word)
      for (unsigned bit = 0; bit + 64 + check_bits <= ram->width(); ++bit)
        if (ram->field(word, bit, 64) == smt.raw && ram->field(word, bit + 64, check_bits) == check) {
          ++found;
          found_ram = ram;
          found_word = word;
          found_bit = bit;
        }
  }
  context.require(found == 1, strf("the cached SMT entry of X found once in the store's RAMs (%u)", found));
  if (found != 1) return;
  found_ram->flip(found_word, found_bit + 9);
  found_ram->flip(found_word, found_bit + 10);

  // One fill of X: its lookup finds the damaged entry, drops the line and reads it again
  rig.regs().clear_counters();
  const uint64_t smt_reads = rig.downstream->smt_read_bytes;
  rig.run_one(UpRequest::read(2, x + kSectorBytes));
  rig.run_one(UpRequest::read(2, x));
  const uint32_t hits = rig.counter(ZF_CNT_METADATA_CACHE_HITS);
  const uint32_t misses = rig.counter(ZF_CNT_METADATA_CACHE_MISSES);
  std::printf("  SMT line bytes read %llu; read misses %u, read hits %u; metadata hits %u, misses %u\n",
              static_cast<unsigned long long>(rig.downstream->smt_read_bytes - smt_reads),
              rig.counter(ZF_CNT_READ_MISSES), rig.counter(ZF_CNT_READ_HITS), hits, misses);
  context.require(rig.downstream->smt_read_bytes > smt_reads, "the line is read again from DRAM");
  context.require(rig.counter(ZF_CNT_READ_MISSES) == 1, "one fill of X");
  context.require(misses == 1, strf("METADATA_CACHE_MISSES counts the line read again (%u)", misses));
  context.require(hits == 0, strf("METADATA_CACHE_HITS counts no hit for the dropped line (%u)", hits));
  ErrlogEntry entry;
  while (rig.regs().pop_errlog(&entry)) {
  }
  rig.finish();
}

}  // namespace

void register_store_answer_tests(TestRegistry& registry) {
  registry.add(variant_name("clean_after_write_responses"), clean_after_write_responses, 820);
  if (kVariantU) {
    registry.add("u_heap_exhausted_capacity", u_heap_exhausted_capacity, 821);
    registry.add("u_stack_transfer_errors", u_stack_transfer_errors, 822);
    registry.add("u_metadata_refetch_counts", u_metadata_refetch_counts, 823);
  }
}

}  // namespace zf::top
