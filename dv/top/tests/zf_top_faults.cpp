// Downstream errors, the error log and a pointer error

#include <algorithm>
#include <cstdio>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

struct LogCheck {
  unsigned kind;
  uint64_t addr;
  unsigned traffic_class;
};

// Sources allowed for a downstream error: the miss engine, and in variant U
// also the memory-side store
bool downstream_source(unsigned source) {
  return source == ZF_SRC_MISS_ENGINE || (kVariantU && source == ZF_SRC_MEMORY_STORE);
}

// Pops one entry and checks it against a downstream error
void expect_downstream_entry(TopRig& rig, const LogCheck& check, const char* what) {
  ErrlogEntry entry;
  const bool popped = rig.regs().pop_errlog(&entry);
  const unsigned resp = (entry.detail & ZF_ERR_DETAIL_RESP_MASK) >> ZF_ERR_DETAIL_RESP_SHIFT;
  const unsigned traffic =
      (entry.detail & ZF_ERR_DETAIL_CLASS_MASK) >> ZF_ERR_DETAIL_CLASS_SHIFT;
  std::printf("  %s: log kind %u, source %u, address 0x%012llx, detail 0x%x\n", what, entry.kind,
              entry.source, static_cast<unsigned long long>(entry.addr), entry.detail);
  rig.context.require(popped, strf("%s: an error log entry", what));
  if (!popped) return;
  rig.context.require(entry.kind == check.kind, strf("%s: kind %u logged", what, check.kind));
  rig.context.require(downstream_source(entry.source), strf("%s: source of a downstream error", what));
  rig.context.require(entry.addr == check.addr,
                      strf("%s: downstream address 0x%012llx logged", what,
                           static_cast<unsigned long long>(check.addr)));
  rig.context.require(resp == kRespSlvErr && traffic == check.traffic_class,
                      strf("%s: detail holds SLVERR and traffic class %u", what,
                           check.traffic_class));
}

// Downstream address of a block's data: the block itself in variant C, the
// start of its run in variant U
uint64_t data_address(TopRig& rig, uint64_t block) {
  if (!kVariantU) return block;
  const SmtEntry entry = rig.decoder->entry(block);
  return rig.layout.heap_base + kBeatBytes * entry.run_base;
}

bool irq_settles(TopRig& rig, bool level) {
  rig.bench().run(2);
  return rig.env->irq.level() == level;
}

// A failed fill with three merged targets and a failed write-back by a clean
void downstream_errors(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(150, 150));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  const uint64_t fill_block = 0x20000;
  const uint64_t clean_block = 0x30000;
  if (kVariantU && !rig.store_raw_blocks(random, {fill_block, clean_block}, 400000)) return;
  rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
  rig.regs().write(ZF_REG_IRQ_ENABLE, ZF_IRQ_DOWNSTREAM_ERROR_MASK);

  // Fill fails: read, write and read of one block share its MSHR
  const uint64_t fill_address = data_address(rig, fill_block);
  DramErrorRule read_error;
  read_error.base = fill_address;
  read_error.bytes = kBlockBytes;
  read_error.writes = false;
  read_error.count = 1;
  rig.dram().add_error(read_error);
  bool failing = true;
  fail_block_while(rig, fill_block, failing);
  rig.master().push(UpRequest::read(1, fill_block));
  rig.master().push(write_full(2, fill_block + 64, random_sector(random)));
  rig.master().push(UpRequest::read(3, fill_block + 64, kBurstWrap));
  rig.drain();
  failing = false;
  std::printf("  failed fill answered at cycle %llu\n",
              static_cast<unsigned long long>(bench.cycle()));
  context.require((rig.counter(ZF_REG_ERRLOG_STATUS) & ZF_ERRLOG_STATUS_COUNT_MASK) == 1,
                  "one error log entry for the failed fill");
  expect_downstream_entry(rig, {ZF_ERR_DOWNSTREAM_READ, fill_address, ZF_TRAFFIC_BLOCK_DATA},
                          "failed fill");
  context.require(rig.regs().irq_status() & ZF_IRQ_DOWNSTREAM_ERROR_MASK,
                  "IRQ_STATUS.DOWNSTREAM_ERROR raised by the failed fill");
  context.require(irq_settles(rig, true), "irq high with DOWNSTREAM_ERROR enabled");

  // W1C: a clear with its strobe low has no effect
  rig.regs().write(ZF_REG_IRQ_STATUS, ZF_IRQ_DOWNSTREAM_ERROR_MASK, 0x0);
  context.require(rig.regs().irq_status() & ZF_IRQ_DOWNSTREAM_ERROR_MASK,
                  "a clear with its strobe low keeps the bit");
  rig.regs().clear_irq(ZF_IRQ_DOWNSTREAM_ERROR_MASK);
  context.require(!(rig.regs().irq_status() & ZF_IRQ_DOWNSTREAM_ERROR_MASK), "W1C clears the bit");
  context.require(irq_settles(rig, false), "irq low once the bit is cleared");

  // Nothing was installed: the next read misses and returns the memory copy
  rig.regs().clear_counters();
  rig.run_one(UpRequest::read(4, fill_block + 64));
  context.require(rig.counter(ZF_CNT_READ_MISSES) == 1 && rig.counter(ZF_CNT_READ_HITS) == 0,
                  "the block of the failed fill is not resident");

  // Write-back fails under a clean by address
  rig.run_one(write_full(5, clean_block, random_sector(random)));
  rig.run_one(write_full(5, clean_block + 64, random_sector(random)));
  DramErrorRule write_error;
  write_error.base = kVariantU ? rig.layout.heap_base : clean_block;
  write_error.bytes = kVariantU ? rig.layout.heap_limit - rig.layout.heap_base : kBlockBytes;
  write_error.reads = false;
  write_error.count = 1;
  rig.dram().add_error(write_error);
  uint64_t failed_write_address = ~uint64_t(0);
  unsigned data_writes = 0;
  const AxiPins& down = bench.pins.down;
  Watcher watcher([&] {
    if (bench.in_reset() || !down.aw.fire()) return;
    const uint64_t addr = down.aw.addr;
    if (addr < write_error.base || addr >= write_error.base + write_error.bytes) return;
    if (!data_writes++) failed_write_address = addr;
  });
  bench.attach(watcher);
  context.require(rig.maintain(ZF_MAINT_OP_CLEAN, false, clean_block, 100000),
                  "the clean completes after its write-back failed");
  context.require(data_writes == 1, strf("one block write for the clean (%u)", data_writes));
  expect_downstream_entry(rig, {ZF_ERR_DOWNSTREAM_WRITE, failed_write_address,
                                ZF_TRAFFIC_BLOCK_DATA},
                          "failed write-back");
  const uint32_t irq_status = rig.regs().irq_status();
  context.require(irq_status & ZF_IRQ_DOWNSTREAM_ERROR_MASK,
                  "IRQ_STATUS.DOWNSTREAM_ERROR raised by the failed write-back");
  context.require(irq_status & ZF_IRQ_MAINT_DONE_MASK, "MAINT_DONE raised");
  context.require(irq_settles(rig, true), "irq high again");

  // The block counts as written: it stays resident and clean
  rig.maintain(ZF_MAINT_OP_CLEAN, false, clean_block, 100000);
  context.require(data_writes == 1, "a second clean writes nothing back");
  rig.regs().clear_counters();
  rig.run_one(UpRequest::read(6, clean_block));
  rig.run_one(UpRequest::read(6, clean_block + 64));
  context.require(rig.counter(ZF_CNT_READ_HITS) == 2, "the cleaned block stays resident");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "no further log entry");
  rig.env->scoreboard.set_hook(nullptr);
  rig.finish();
}

// Ten failed fills, one at a time, against a log of eight entries
void errlog_overflow(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(40, 40));
  if (!rig.start()) return;
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);
  constexpr unsigned kFills = 10;
  constexpr unsigned kDepth = unsigned(ZF_ERRLOG_DEPTH);

  // Variant C fails the block read, variant U the SMT line read of a block
  // that was never written, whose fill reads nothing else
  std::vector<uint64_t> addresses;
  uint64_t block = 0;
  bool failing = false;
  fail_block_while(rig, block, failing);
  for (unsigned i = 0; i < kFills && !rig.bench().stopped(); ++i) {
    block = 0x8000 + 0x10000 * uint64_t(i);
    const uint64_t address = kVariantU ? smt_line_address(rig.layout, block) : block;
    addresses.push_back(address);
    DramErrorRule rule;
    rule.base = address;
    rule.bytes = kVariantU ? kBeatBytes : kBlockBytes;
    rule.writes = false;
    rule.count = 1;
    rig.dram().add_error(rule);
    failing = true;
    rig.run_one(UpRequest::read(uint8_t(i), block));
    failing = false;
    const uint32_t status = rig.counter(ZF_REG_ERRLOG_STATUS);
    const unsigned count = (status & ZF_ERRLOG_STATUS_COUNT_MASK) >> ZF_ERRLOG_STATUS_COUNT_SHIFT;
    const bool overflow = status & ZF_ERRLOG_STATUS_OVERFLOW_MASK;
    const bool overflow_irq = rig.regs().irq_status() & ZF_IRQ_ERRLOG_OVERFLOW_MASK;
    std::printf("  failed fill %u: ERRLOG_STATUS 0x%x\n", i, status);
    context.require(count == std::min(i + 1, kDepth), strf("log holds %u entries after fill %u",
                                                          std::min(i + 1, kDepth), i));
    context.require(overflow == (i >= kDepth), strf("OVERFLOW after fill %u", i));
    context.require(overflow_irq == (i >= kDepth), strf("IRQ_STATUS.ERRLOG_OVERFLOW after fill %u", i));
  }
  rig.env->scoreboard.set_hook(nullptr);

  // Check irq against the mask
  const uint32_t pending = rig.regs().irq_status();
  context.require(pending == (ZF_IRQ_DOWNSTREAM_ERROR_MASK | ZF_IRQ_ERRLOG_OVERFLOW_MASK),
                  strf("IRQ_STATUS 0x%x holds DOWNSTREAM_ERROR and ERRLOG_OVERFLOW", pending));
  context.require(irq_settles(rig, false), "irq low while every cause is masked");
  rig.regs().write(ZF_REG_IRQ_ENABLE, ZF_IRQ_ERRLOG_OVERFLOW_MASK);
  context.require(irq_settles(rig, true), "irq high once ERRLOG_OVERFLOW is enabled");
  rig.regs().clear_irq(ZF_IRQ_DOWNSTREAM_ERROR_MASK);
  context.require(irq_settles(rig, true), "irq stays high while the enabled cause is set");
  rig.regs().clear_irq(ZF_IRQ_ERRLOG_OVERFLOW_MASK);
  context.require(irq_settles(rig, false), "irq low once the enabled cause is cleared");

  // A pop with its strobe low has no effect
  rig.regs().write(ZF_REG_ERRLOG_POP, ZF_ERRLOG_POP_MASK, 0x0);
  context.require((rig.counter(ZF_REG_ERRLOG_STATUS) & ZF_ERRLOG_STATUS_COUNT_MASK) == kDepth,
                  "a pop with its strobe low removes nothing");

  // Pop the oldest eight in order, OVERFLOW clearing with the last
  for (unsigned i = 0; i < kDepth && !rig.bench().stopped(); ++i) {
    const uint32_t status = rig.counter(ZF_REG_ERRLOG_STATUS);
    context.require(bool(status & ZF_ERRLOG_STATUS_OVERFLOW_MASK),
                    strf("OVERFLOW still set before pop %u", i));
    expect_downstream_entry(rig, {ZF_ERR_DOWNSTREAM_READ, addresses[i],
                                  kVariantU ? unsigned(ZF_TRAFFIC_SMT_LINE)
                                            : unsigned(ZF_TRAFFIC_BLOCK_DATA)},
                            strf("entry %u", i).c_str());
  }
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "empty log, OVERFLOW cleared");
  for (uint16_t offset : {ZF_REG_ERRLOG_INFO, ZF_REG_ERRLOG_ADDR_LO, ZF_REG_ERRLOG_ADDR_HI})
    context.require(rig.counter(offset) == 0, strf("empty log reads 0 at 0x%03x", offset));
  context.require(rig.regs().write(ZF_REG_ERRLOG_POP, ZF_ERRLOG_POP_MASK),
                  "a pop of the empty log is accepted");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "a pop of the empty log has no effect");
  context.require(rig.regs().irq_status() == 0, "no new cause");

  // The blocks were not installed and read their memory copies now
  for (unsigned i = 0; i < kFills; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), 0x8000 + 0x10000 * uint64_t(i)));
  rig.finish();
}

// A double error in segment pointer 1 of a dirty raw block, found by a read
// of its sector 0
void pointer_double_error(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 53;
  const uint64_t x = block_in_set(7, set);
  rig.master().push(write_full(1, x, random_sector(random)));
  rig.master().push(write_full(1, x + kSectorBytes, random_sector(random)));
  rig.drain();

  // Find the pointer word of X. It took way 0 of its empty set, so its tag
  // ID is {0, set, 0}.
  constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
  constexpr unsigned kPointerBits = kSetBits + 6;
  const unsigned code_bits = kPointerBits + secded_check_bits(kPointerBits);
  const uint64_t tag_id = uint64_t(set) << 4;
  std::vector<BackdoorRam*> found;
  for (BackdoorRam* ram : backdoor.find({})) {
    // Macro tiles can pad the word by a few bits above the four pointers
    if (ram->depth() != 32 * uint64_t(kNumSets) || ram->width() < 4 * code_bits ||
        ram->width() >= 4 * code_bits + 8)
      continue;
    bool coded = true;
    for (unsigned k = 0; k < 4; ++k) {
      const uint64_t data = ram->field(tag_id, k * code_bits, kPointerBits);
      const uint64_t check = ram->field(tag_id, k * code_bits + kPointerBits, code_bits - kPointerBits);
      coded = coded && check == secded_check(data, kPointerBits);
    }
    if (coded) found.push_back(ram);
  }
  if (found.size() != 1) backdoor.print();
  context.require(found.size() == 1, strf("the pointer RAM word of X found once (%zu)", found.size()));
  if (found.size() != 1) return;
  BackdoorRam& pointers = *found.front();
  std::printf("  pointers of X in %s word %llu: %llu %llu %llu %llu\n", pointers.name.c_str(),
              static_cast<unsigned long long>(tag_id),
              static_cast<unsigned long long>(pointers.field(tag_id, 0, kPointerBits)),
              static_cast<unsigned long long>(pointers.field(tag_id, code_bits, kPointerBits)),
              static_cast<unsigned long long>(pointers.field(tag_id, 2 * code_bits, kPointerBits)),
              static_cast<unsigned long long>(pointers.field(tag_id, 3 * code_bits, kPointerBits)));
  pointers.flip(tag_id, code_bits + 0);
  pointers.flip(tag_id, code_bits + 2);

  // The read gets SLVERR, the block is dropped and one segment is leaked
  bool failing = true;
  fail_block_while(rig, x, failing);
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  rig.run_one(UpRequest::read(2, x));
  failing = false;
  rig.env->scoreboard.set_hook(nullptr);

  // Wait for the drop, which counts the leak after the read has its answer
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, 1, 20000);
  rig.settle();
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  std::printf("  leaked segments %u, IRQ_STATUS 0x%x\n", leaked, rig.regs().irq_status());
  context.require(leaked == 1, strf("LEAKED_SEGMENTS 1 for one pointer, %u seen", leaked));
  context.require(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  ErrlogEntry entry;
  const bool logged = rig.regs().pop_errlog(&entry);
  std::printf("  logged: kind %u, source %u, address 0x%llx, detail %u\n", entry.kind, entry.source,
              static_cast<unsigned long long>(entry.addr), entry.detail);
  context.require(logged && entry.kind == ZF_ERR_POINTER && entry.source == ZF_SRC_TAG_PIPELINE &&
                      entry.addr == x && entry.detail == 1,
                  "kind 3 logged by the tag pipeline with X and pointer index 1");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "one log entry");

  // X's writes are lost: it misses and reads its memory copy, with no write-back
  if (kVariantU) {
    const uint8_t zero[kBlockBytes] = {};
    rig.expected().write_bytes(x, zero, kBlockBytes);
  } else {
    rig.expect_dram_copy(x);
  }
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t hits = rig.counter(ZF_CNT_READ_HITS);
  rig.run_one(UpRequest::read(3, x + kSectorBytes));
  rig.run_one(UpRequest::read(4, x));
  context.require(rig.counter(ZF_CNT_READ_MISSES) == misses + 1 &&
                      rig.counter(ZF_CNT_READ_HITS) == hits + 1,
                  "X missed once and was filled again");
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) == write_backs, "X was not written back");
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : x + kBlockBytes);
  rig.finish();
}

// A failed SMT clear write at the first enable: READY still rises, and the
// failure is logged with its line address and traffic class 3
void u_smt_clear_error(TestContext& context) {
  TopRig rig(context);
  Bench& bench = rig.bench();
  DramErrorRule rule;
  rule.base = rig.layout.smt_base;
  rule.bytes = rig.layout.smt_bytes();
  rule.reads = false;
  rule.count = 1;
  rig.dram().add_error(rule);
  uint64_t first_clear = ~uint64_t(0);
  const AxiPins& down = bench.pins.down;
  Watcher watcher([&] {
    if (bench.in_reset() || !down.aw.fire() || first_clear != ~uint64_t(0)) return;
    if (down.aw.addr >= rule.base && down.aw.addr < rule.base + rule.bytes) first_clear = down.aw.addr;
  });
  bench.attach(watcher);
  if (!rig.start()) return;
  context.require(first_clear != ~uint64_t(0), "the SMT clear wrote the SMT region");
  if (first_clear == ~uint64_t(0)) return;

  // The four blocks of the lost line read undefined data
  const uint64_t first_block = (first_clear - rig.layout.smt_base) / ZF_SMT_ENTRY_BYTES * kBlockBytes;
  rig.expected().forget_bytes(first_block, 4 * kBlockBytes);
  expect_downstream_entry(rig, {ZF_ERR_DOWNSTREAM_WRITE, first_clear, ZF_TRAFFIC_SMT_CLEAR},
                          "failed SMT clear write");
  context.require(rig.regs().irq_status() & ZF_IRQ_DOWNSTREAM_ERROR_MASK,
                  "IRQ_STATUS.DOWNSTREAM_ERROR raised");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "one log entry");

  // The rest of the covered memory reads zero
  for (unsigned i = 0; i < 32; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), first_block + 4 * kBlockBytes + 0x1000 * i));
  rig.finish();
}

// A write-back whose SMT line read fails (variant U): the write-back is
// dropped and logged as kind 6, and the clean that caused it completes
void u_smt_line_error_write_back(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120));
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t x = 0x4000;
  rig.run_one(write_full(1, x, random_sector(random)));
  rig.run_one(write_full(1, x + kSectorBytes, random_sector(random)));

  // Push the line of X out of its metadata set with eight other lines of the
  // set (line numbers 32 apart), read through fills of blocks never written
  for (unsigned k = 0; k < 8; ++k) rig.run_one(UpRequest::read(uint8_t(k), 0x8000 + 0x4000 * uint64_t(k)));
  rig.settle(100000);
  const uint64_t line = smt_line_address(rig.layout, x);
  DramErrorRule rule;
  rule.base = line;
  rule.bytes = kBeatBytes;
  rule.writes = false;
  rule.count = 1;
  rig.dram().add_error(rule);
  unsigned line_reads = 0;
  Bench& bench = rig.bench();
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.ar.fire() && bench.pins.down.ar.addr == line) ++line_reads;
  });
  bench.attach(watcher);

  // Clean X: its write-back needs the line and loses it
  context.require(rig.maintain(ZF_MAINT_OP_CLEAN, false, x, 100000), "the clean completes");
  std::printf("  reads of the SMT line of X during the clean: %u\n", line_reads);
  context.require(line_reads == 1, "the write-back read the SMT line of X once");
  expect_downstream_entry(rig, {ZF_ERR_DOWNSTREAM_WRITE, line, ZF_TRAFFIC_SMT_LINE},
                          "write-back whose SMT line read failed");
  context.require(rig.regs().irq_status() & ZF_IRQ_DOWNSTREAM_ERROR_MASK,
                  "IRQ_STATUS.DOWNSTREAM_ERROR raised");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "one log entry");

  // X stays resident and clean: it hits, and a second clean writes nothing
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  rig.maintain(ZF_MAINT_OP_CLEAN, false, x, 100000);
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) == write_backs, "X stays clean");
  const uint32_t hits = rig.counter(ZF_CNT_READ_HITS);
  rig.run_one(UpRequest::read(2, x));
  rig.run_one(UpRequest::read(2, x + kSectorBytes));
  context.require(rig.counter(ZF_CNT_READ_HITS) == hits + 2, "X stays resident");
  rig.finish();
}

// The 64-bit code word {check, data} of a data-bank word holding the value
bool find_data_word(TopRig& rig, Backdoor& backdoor, uint64_t value, BackdoorRam** ram,
                    uint64_t* word, unsigned* bit) {
  const uint64_t check = secded_check(value, 64);
  const unsigned check_bits = secded_check_bits(64);
  unsigned found = 0;
  for (BackdoorRam* bank : backdoor.find({"u_data_array", "u_ram"}))
    for (uint64_t row = 0; row < bank->depth(); ++row)
      for (unsigned first = 0; first + 64 + check_bits <= bank->width(); ++first)
        if (bank->field(row, first, 64) == value &&
            bank->field(row, first + 64, check_bits) == check) {
          ++found;
          *ram = bank;
          *word = row;
          *bit = first;
        }
  rig.context.require(found == 1, strf("data word 0x%016llx found once in the data banks (%u)",
                                       static_cast<unsigned long long>(value), found));
  return found == 1;
}

// Single-bit errors in a data word, a segment pointer and a tag entry are
// corrected on the way and counted, and log nothing
void single_errors(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 29;
  const uint64_t x = block_in_set(3, set);
  rig.run_one(write_full(1, x, random_sector(random)));
  rig.run_one(write_full(1, x + kSectorBytes, random_sector(random)));
  rig.regs().clear_counters();

  // One bit of data word 2 of sector 0
  uint64_t value = 0;
  rig.expected().read_bytes(x + 16, reinterpret_cast<uint8_t*>(&value), 8);
  BackdoorRam* bank = nullptr;
  uint64_t row = 0;
  unsigned first = 0;
  if (!find_data_word(rig, backdoor, value, &bank, &row, &first)) return;
  bank->flip(row, first + 37);
  rig.run_one(UpRequest::read(2, x));
  const uint32_t data_corrected = rig.counter(ZF_CNT_CORRECTED_ERRORS);
  std::printf("  data word: %u corrected\n", data_corrected);
  context.require(data_corrected >= 1, "the data bit is corrected and counted");

  // One bit of pointer 2, read by sector 1. X took way 0 of its empty set.
  constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
  constexpr unsigned kPointerBits = kSetBits + 6;
  const unsigned code_bits = kPointerBits + secded_check_bits(kPointerBits);
  const uint64_t tag_id = uint64_t(set) << 4;
  std::vector<BackdoorRam*> pointer_rams = backdoor.find({"u_ptr_ram"});
  context.require(pointer_rams.size() == 1, "the pointer RAM found by name");
  if (pointer_rams.size() != 1) return;
  BackdoorRam& pointers = *pointer_rams.front();
  const uint64_t pointer = pointers.field(tag_id, 2 * code_bits, kPointerBits);
  context.require(pointers.field(tag_id, 2 * code_bits + kPointerBits, code_bits - kPointerBits) ==
                      secded_check(pointer, kPointerBits),
                  "pointer 2 of X is a code word");
  pointers.flip(tag_id, 2 * code_bits + 3);
  rig.run_one(UpRequest::read(3, x + kSectorBytes));
  const uint32_t corrected = rig.counter(ZF_CNT_CORRECTED_ERRORS);
  std::printf("  pointer: %u corrected in all\n", corrected);
  context.require(corrected > data_corrected, "the pointer bit is corrected and counted");

  // One bit of the tag entry of X in its set row, in either field order
  constexpr unsigned kTagBits = 48 - 7 - kSetBits;
  constexpr unsigned kEntryBits = kTagBits + 6;
  const uint64_t tag = x >> (7 + kSetBits);
  const uint64_t entries[] = {tag | uint64_t(1) << kTagBits | uint64_t(1) << (kTagBits + 1) |
                                  uint64_t(4) << (kTagBits + 2),
                              tag << 6 | uint64_t(1) << 5 | uint64_t(1) << 4 | uint64_t(4) << 1};
  std::vector<BackdoorRam*> set_rams =
      backdoor.find({"u_set_ram", strf("g_bank[%u]", set & 3), "u_ram"});
  context.require(set_rams.size() == 1, "the set RAM bank of X found by name");
  if (set_rams.size() != 1) return;
  BackdoorRam& rows = *set_rams.front();
  const unsigned entry_check = secded_check_bits(kEntryBits);
  int entry_bit = -1;
  unsigned entry_found = 0;
  for (uint64_t value : entries)
    for (unsigned bit = 0; bit + kEntryBits + entry_check <= rows.width(); ++bit)
      if (rows.field(set >> 2, bit, kEntryBits) == value &&
          rows.field(set >> 2, bit + kEntryBits, entry_check) == secded_check(value, kEntryBits)) {
        ++entry_found;
        entry_bit = int(bit);
      }
  context.require(entry_found == 1, strf("the tag entry of X found once in its row (%u)", entry_found));
  if (entry_found != 1) return;
  rows.flip(set >> 2, unsigned(entry_bit) + 2);
  rig.run_one(UpRequest::read(5, x + kSectorBytes, kBurstWrap));
  const uint32_t with_entry = rig.counter(ZF_CNT_CORRECTED_ERRORS);
  std::printf("  tag entry: %u corrected in all\n", with_entry);
  context.require(with_entry > corrected, "the tag entry bit is corrected and counted");

  // Nothing uncorrectable, nothing logged, the block still whole
  context.require(rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS) == 0, "no uncorrectable error counted");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "no log entry");
  context.require(!(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK), "UNCORRECTABLE not raised");
  context.require(rig.counter(ZF_CNT_LEAKED_SEGMENTS) == 0, "nothing leaked");
  rig.run_one(UpRequest::read(4, x, kBurstWrap));
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : x + kBlockBytes);
  rig.finish();
}

// A double error in the one segment of a compressed dirty block: the read
// gets SLVERR on both beats and the block is dropped without write-back
void compressed_data_error(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(60, 120).arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  const unsigned set = 17;
  const uint64_t x = block_in_set(3, set);

  // A compressible dirty block, referenced, then ticked out of pool 0 and
  // recompressed to one segment
  const auto sector = one_segment_sector();
  rig.run_one(write_full(0, x, sector));
  rig.run_one(write_full(0, x + kSectorBytes, sector));
  rig.run_one(UpRequest::read(0, x + kSectorBytes));
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  rig.run_one(UpRequest::read(1, block_in_set(4, set + 1)));
  if (!rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 1, 20000)) return;
  rig.settle(100000);

  // Its segment, through pointer 0 of tag ID {0, set, 0}
  constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
  constexpr unsigned kPointerBits = kSetBits + 6;
  std::vector<BackdoorRam*> pointer_rams = backdoor.find({"u_ptr_ram"});
  context.require(pointer_rams.size() == 1, "the pointer RAM found by name");
  if (pointer_rams.size() != 1) return;
  const uint64_t pointer = pointer_rams.front()->field(uint64_t(set) << 4, 0, kPointerBits);
  const unsigned bank = unsigned(pointer & 15);
  const uint64_t row = pointer >> 4;
  std::vector<BackdoorRam*> banks =
      backdoor.find({"u_data_array", strf("g_bank[%u]", bank), "u_ram"});
  context.require(banks.size() == 1, strf("data bank %u found by name", bank));
  if (banks.size() != 1) return;
  BackdoorRam& ram = *banks.front();
  const unsigned check_bits = secded_check_bits(64);
  int first = -1;
  for (unsigned bit = 0; first < 0 && bit + 64 + check_bits <= ram.width(); ++bit)
    if (ram.field(row, bit + 64, check_bits) == secded_check(ram.field(row, bit, 64), 64) &&
        ram.field(row, bit, 64) != 0)
      first = int(bit);
  std::printf("  X compressed, pointer 0 = %llu (bank %u, row %llu), first nonzero code word at "
              "bit %d\n",
              static_cast<unsigned long long>(pointer), bank, static_cast<unsigned long long>(row),
              first);
  context.require(first >= 0, "a nonzero code word in the segment of X");
  if (first < 0) return;
  ram.flip(row, unsigned(first) + 1);
  ram.flip(row, unsigned(first) + 2);

  // The read fails on both beats, and the dirty data is lost
  bool failing = true;
  fail_block_while(rig, x, failing);
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  rig.run_one(UpRequest::read(2, x));
  failing = false;
  rig.env->scoreboard.set_hook(nullptr);
  rig.settle(100000);
  context.require(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  ErrlogEntry entry;
  const bool logged = rig.regs().pop_errlog(&entry);
  std::printf("  logged: kind %u, source %u, address 0x%llx, detail %u\n", entry.kind, entry.source,
              static_cast<unsigned long long>(entry.addr), entry.detail);
  context.require(logged && entry.kind == ZF_ERR_DATA && entry.addr == x,
                  "kind 1 logged with the block address");
  context.require(entry.detail == pointer, "the detail holds the segment pointer");
  context.require(entry.source == ZF_SRC_UPSTREAM_PORT || entry.source == ZF_SRC_TAG_PIPELINE ||
                      entry.source == ZF_SRC_RECOMPRESSION || entry.source == ZF_SRC_MISS_ENGINE,
                  "source 1, 2, 5 or 6 as the error log table gives for kind 1");
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) == write_backs, "no write-back of the dropped block");
  context.require(rig.counter(ZF_CNT_LEAKED_SEGMENTS) == 0, "its segment released, not leaked");
  if (kVariantU) {
    const uint8_t zero[kBlockBytes] = {};
    rig.expected().write_bytes(x, zero, kBlockBytes);
  } else {
    rig.expect_dram_copy(x);
  }
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES);
  rig.run_one(UpRequest::read(3, x + kSectorBytes));
  context.require(rig.counter(ZF_CNT_READ_MISSES) == misses + 1, "the next read misses");
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : x + kBlockBytes);
  rig.finish();
}

// A double error in the pool state word of a resident block, found by the
// reference of a hit: logged as kind 10 with the tag ID, the block still
// served, and the pools empty after a whole-slice clean-invalidate
void pool_state_double_error(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120).arrays(16).limits(3000000, 20000));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 45;
  const uint64_t x = block_in_set(6, set);
  rig.run_one(write_full(1, x, random_sector(random)));
  rig.run_one(write_full(1, x + kSectorBytes, random_sector(random)));
  rig.settle(100000);

  // The state word of tag ID {0, set, 0}: bank by the low two bits of the ID
  const uint64_t tag_id = uint64_t(set) << 4;
  std::vector<BackdoorRam*> rams =
      backdoor.find({"u_repl_unit", "u_state", strf("g_bank[%u]", unsigned(tag_id & 3)), "u_ram"});
  context.require(rams.size() == 1, "the pool state bank found by name");
  if (rams.size() != 1) return;
  BackdoorRam& state = *rams.front();
  const uint64_t row = tag_id >> 2;
  const uint64_t word = state.field(row, 0, 4);
  const bool coded = state.field(row, 4, secded_check_bits(4)) == secded_check(word, 4);
  std::printf("  state word of tag ID %llu: 0x%llx, code %s\n", static_cast<unsigned long long>(tag_id),
              static_cast<unsigned long long>(word), coded ? "valid" : "not found");
  context.require(coded && word != 0, "the state word of X holds a member");
  if (!coded || word == 0) return;
  state.flip(row, 0);
  state.flip(row, 1);

  // A hit references X: the word is judged and logged, the data is served
  rig.run_one(UpRequest::read(2, x));
  rig.settle(100000);
  context.require(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  ErrlogEntry entry;
  const bool logged = rig.regs().pop_errlog(&entry);
  std::printf("  logged: kind %u, source %u, address 0x%llx, detail %u\n", entry.kind, entry.source,
              static_cast<unsigned long long>(entry.addr), entry.detail);
  context.require(logged && entry.kind == ZF_ERR_REPLACEMENT_LINK &&
                      entry.source == ZF_SRC_REPLACEMENT && entry.addr == 0 && entry.detail == tag_id,
                  "kind 10 logged by the replacement engine with the tag ID");
  rig.run_one(UpRequest::read(3, x + kSectorBytes));

  // A whole-slice clean-invalidate rebuilds the pools
  rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0);
  for (unsigned pool = 0; pool < 4; ++pool)
    context.require(rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool))) == 0,
                    strf("pool %u empty after the clean-invalidate", pool));
  rig.compare_memory(0, kVariantU ? rig.layout.smt_size : x + kBlockBytes);
  rig.run_one(UpRequest::read(4, x));
  rig.finish();
}

// A double error in the cached SMT entry of a clean metadata line (variant
// U): the line is dropped and read again, the fill returns the block, and
// kind 11 is logged with the line address
void u_metadata_line_error(TestContext& context) {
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
  std::printf("  SMT entry of X 0x%016llx found %u times%s%s\n", static_cast<unsigned long long>(smt.raw),
              found, found ? " in " : "", found ? found_ram->name.c_str() : "");
  if (found != 1) backdoor.print();
  context.require(found == 1, "the cached SMT entry of X found once in the store's RAMs");
  if (found != 1) return;
  found_ram->flip(found_word, found_bit + 9);
  found_ram->flip(found_word, found_bit + 10);

  // The next fill of X reads the line again and returns the block
  rig.regs().clear_counters();
  const uint64_t smt_reads = rig.downstream->smt_read_bytes;
  rig.run_one(UpRequest::read(2, x + kSectorBytes));
  rig.run_one(UpRequest::read(2, x));
  std::printf("  SMT line bytes read %llu; read misses %u, metadata hits %u\n",
              static_cast<unsigned long long>(rig.downstream->smt_read_bytes - smt_reads),
              rig.counter(ZF_CNT_READ_MISSES), rig.counter(ZF_CNT_METADATA_CACHE_HITS));
  context.require(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  ErrlogEntry entry;
  const bool logged = rig.regs().pop_errlog(&entry);
  std::printf("  logged: kind %u, source %u, address 0x%llx, detail %u; metadata misses %u\n",
              entry.kind, entry.source, static_cast<unsigned long long>(entry.addr), entry.detail,
              rig.counter(ZF_CNT_METADATA_CACHE_MISSES));
  context.require(logged && entry.kind == ZF_ERR_METADATA_CACHE && entry.source == ZF_SRC_MEMORY_STORE &&
                      entry.addr == smt_line_address(rig.layout, x) && entry.detail == 0,
                  "kind 11 logged by the store with the SMT line address");
  context.require(rig.downstream->smt_read_bytes > smt_reads, "the line is read again from DRAM");
  rig.finish();
}

}  // namespace

void register_fault_tests(TestRegistry& registry) {
  registry.add(variant_name("downstream_errors"), downstream_errors, 801);
  registry.add(variant_name("errlog_overflow"), errlog_overflow, 802);
  if (kVariantU) registry.add("u_smt_clear_error", u_smt_clear_error, 812);
  if (kVariantU) registry.add("u_smt_line_error_write_back", u_smt_line_error_write_back, 815);
  // Fail rather than skip when the build has no scope table for the back door
  TestFunction pointer_case = pointer_double_error;
  if (!ZF_TOP_BACKDOOR)
    pointer_case = [](TestContext& context) {
      context.errors.fail("top.backdoor", "this build has no scope table for the back door");
    };
  registry.add(variant_name("pointer_double_error"), pointer_case, 808);
  TestFunction single_case = single_errors;
  if (!ZF_TOP_BACKDOOR)
    single_case = [](TestContext& context) {
      context.errors.fail("top.backdoor", "this build has no scope table for the back door");
    };
  registry.add(variant_name("single_errors"), single_case, 816);
  TestFunction compressed_case = compressed_data_error;
  if (!ZF_TOP_BACKDOOR)
    compressed_case = [](TestContext& context) {
      context.errors.fail("top.backdoor", "this build has no scope table for the back door");
    };
  registry.add(variant_name("compressed_data_error"), compressed_case, 817);
  TestFunction state_case = pool_state_double_error;
  if (!ZF_TOP_BACKDOOR)
    state_case = [](TestContext& context) {
      context.errors.fail("top.backdoor", "this build has no scope table for the back door");
    };
  registry.add(variant_name("pool_state_double_error"), state_case, 818);
  if (kVariantU) {
    TestFunction line_case = u_metadata_line_error;
    if (!ZF_TOP_BACKDOOR)
      line_case = [](TestContext& context) {
        context.errors.fail("top.backdoor", "this build has no scope table for the back door");
      };
    registry.add("u_metadata_line_error", line_case, 819);
  }
}

}  // namespace zf::top
