// Pointer and metadata errors found off the hit path

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <string>
#include <utility>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_damage.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr unsigned kChainedSlots = 16;
constexpr uint64_t kExtraBase = uint64_t(1) << 20;
constexpr unsigned kExtraBlocks = 1200;

// Pointers that hold the value, in every word that an install wrote. An
// install codes all four pointers, and a word never written rarely does.
unsigned pointer_uses(const BackdoorRam& ram, uint64_t value) {
  unsigned uses = 0;
  for (uint64_t word = 0; word < ram.depth(); ++word) {
    bool written = true;
    for (unsigned k = 0; k < 4; ++k) written = written && pointer_coded(ram, word, k);
    if (!written) continue;
    for (unsigned k = 0; k < 4; ++k) uses += pointer_value(ram, word, k) == value;
  }
  return uses;
}

// Check the log holds exactly the kind-3 entries of the block, one per index
void expect_pointer_entries(TopRig& rig, uint64_t block_addr, const std::vector<unsigned>& indices) {
  TestContext& context = rig.context;
  std::vector<unsigned> details;
  unsigned others = 0;
  for (const ErrlogEntry& entry : pop_log(rig)) {
    if (entry.kind == ZF_ERR_POINTER && entry.source == ZF_SRC_TAG_PIPELINE &&
        entry.addr == block_addr)
      details.push_back(entry.detail);
    else
      ++others;
  }
  std::vector<unsigned> expected = indices;
  std::sort(expected.begin(), expected.end());
  std::sort(details.begin(), details.end());
  std::string seen;
  for (unsigned detail : details) seen += strf(" %u", detail);
  context.require(details == expected,
                  strf("one kind 3 entry from the tag pipeline at 0x%llx for each of %zu damaged "
                       "pointers, pointer indices seen:%s",
                       static_cast<unsigned long long>(block_addr), expected.size(),
                       seen.empty() ? " none" : seen.c_str()));
  context.require(others == 0, strf("no other log entry (%u seen)", others));
}

// Memory copy of a block that was never written back: zero in variant U,
// the DRAM contents in variant C. Take it before any write-back could change it.
std::array<uint8_t, kBlockBytes> memory_copy(TopRig& rig, uint64_t block_addr) {
  std::array<uint8_t, kBlockBytes> bytes{};
  if (!kVariantU) rig.dram().memory().read_bytes(block_addr, bytes.data(), kBlockBytes);
  return bytes;
}

void push_block(TopRig& rig, uint8_t id, uint64_t block_addr, Random& random) {
  rig.master().push(write_full(id, block_addr, random_sector(random)));
  rig.master().push(write_full(id, block_addr + kSectorBytes, random_sector(random)));
}

RigOptions error_options() { return RigOptions().latency(60, 120).arrays(16).limits(6000000, 20000); }

// Damaged pointers of a resident block, found when a fill into its full set
// replaces it. X is written first, so it holds way 0, which is where the
// set-local victim pointer of a new row starts.
void evict_damaged_pointers(TestContext& context, const std::vector<unsigned>& indices, bool clean) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 41;
  const uint64_t x = block_in_set(1, set);

  // Write X, and clean it when asked
  push_block(rig, 0, x, random);
  if (!rig.drain()) return;
  if (clean && !rig.maintain(ZF_MAINT_OP_CLEAN, false, x)) return;

  // Fill the other primary ways and every chained slot of the set
  for (unsigned tag = 2; tag < 2 + 15 + kChainedSlots; ++tag)
    push_block(rig, uint8_t(tag % kIdCount), block_in_set(tag, set), random);
  if (!rig.drain() || !rig.settle()) return;
  std::printf("  X at 0x%llx%s and %u other blocks resident in set %u\n",
              static_cast<unsigned long long>(x), clean ? ", clean," : ", dirty,",
              15 + kChainedSlots, set);

  // Damage the pointers of X
  const uint64_t tag_id = uint64_t(set) << 4;
  BackdoorRam* pointers = pointer_ram(context, backdoor, tag_id);
  if (pointers == nullptr) return;
  print_pointers(*pointers, tag_id, "X");
  std::vector<uint64_t> x_pointers;
  for (unsigned k = 0; k < 4; ++k) x_pointers.push_back(pointer_value(*pointers, tag_id, k));
  std::vector<uint64_t> lost;
  for (unsigned index : indices) lost.push_back(pointer_value(*pointers, tag_id, index));
  const std::array<uint8_t, kBlockBytes> x_copy = memory_copy(rig, x);
  clear_reports(rig);
  for (unsigned index : indices) damage_pointer(*pointers, tag_id, index);

  // Write Y into the full set, which replaces X
  const uint64_t y = block_in_set(2 + 15 + kChainedSlots, set);
  push_block(rig, 1, y, random);
  if (!rig.drain()) return;
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, unsigned(indices.size()), 20000);
  rig.settle();

  // Check the counts, the interrupt and the log
  const unsigned damaged = unsigned(indices.size());
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  const uint32_t irq = rig.regs().irq_status();
  std::printf("  after Y: uncorrectable %u, leaked %u, write-backs %u, evictions %u, "
              "IRQ_STATUS 0x%x\n",
              uncorrectable, leaked, write_backs, rig.counter(ZF_CNT_EVICTIONS), irq);
  context.require(uncorrectable == damaged,
                  strf("UNCORRECTABLE_ERRORS +%u for %u damaged pointers, +%u seen", damaged,
                       damaged, uncorrectable));
  context.require(leaked == damaged,
                  strf("LEAKED_SEGMENTS +%u for %u dropped pointers, +%u seen", damaged, damaged,
                       leaked));
  context.require(write_backs == 0, strf("X dropped without a write-back (%u seen)", write_backs));
  context.require(irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  expect_pointer_entries(rig, x, indices);

  // Fill many more blocks, so that a released damaged segment would be handed out
  for (unsigned i = 0; i < kExtraBlocks; ++i)
    push_block(rig, uint8_t(i % kIdCount), kExtraBase + kBlockBytes * i, random);
  if (!rig.drain(2000000)) return;
  std::printf("  %u more blocks written\n", kExtraBlocks);

  // Check no damaged segment has a user again. The pointers of Y, which
  // stays resident, must be found, so that the search is shown to work.
  for (unsigned k = 0; k < 4; ++k)
    std::printf("  X's segment %llu: %u pointers name it\n",
                static_cast<unsigned long long>(x_pointers[k]), pointer_uses(*pointers, x_pointers[k]));
  const uint64_t y_pointer = pointer_value(*pointers, tag_id, 3);
  const unsigned y_uses = pointer_uses(*pointers, y_pointer);
  std::printf("  Y's pointer 3, segment %llu: %u pointers name it\n",
              static_cast<unsigned long long>(y_pointer), y_uses);
  context.require(y_uses >= 1, "the search finds a pointer of Y");
  for (size_t i = 0; i < lost.size(); ++i) {
    const unsigned uses = pointer_uses(*pointers, lost[i]);
    std::printf("  segment %llu of pointer %u: %u pointers name it\n",
                static_cast<unsigned long long>(lost[i]), indices[i], uses);
    context.require(uses == 0, strf("segment %llu of damaged pointer %u never handed out again "
                                    "(%u pointers name it)",
                                    static_cast<unsigned long long>(lost[i]), indices[i], uses));
  }

  // Read every block back: X its memory copy, the others their data
  if (!clean) rig.expected().write_bytes(x, x_copy.data(), kBlockBytes);
  std::vector<uint64_t> blocks = {x, y};
  for (unsigned tag = 2; tag < 2 + 15 + kChainedSlots; ++tag) blocks.push_back(block_in_set(tag, set));
  for (unsigned i = 0; i < kExtraBlocks; ++i) blocks.push_back(kExtraBase + kBlockBytes * i);
  for (size_t i = 0; i < blocks.size(); ++i)
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.master().push(UpRequest::read(uint8_t(i % kIdCount), blocks[i] + kSectorBytes * sector));
  const unsigned errors_before = context.errors.count();
  const unsigned data_before = context.errors.count("up_sb.r.data");
  const unsigned resp_before = context.errors.count("up_sb.r.resp");
  const unsigned assertions_before = context.errors.count("rtl.assertion");
  if (!rig.drain(2000000)) return;
  std::printf("  %zu blocks read back: %u checker errors, %u of read data, %u of read "
              "responses, %u design assertions\n",
              blocks.size(), context.errors.count() - errors_before,
              context.errors.count("up_sb.r.data") - data_before,
              context.errors.count("up_sb.r.resp") - resp_before,
              context.errors.count("rtl.assertion") - assertions_before);
  const std::vector<ErrlogEntry> later = pop_log(rig);
  context.require(later.empty(), strf("no log entry after the drop (%zu seen)", later.size()));
  rig.finish();
}

// A damaged pointer of the oldest block, found when reclaim takes it as the
// first global victim. X is written first and never referenced, so it stays
// at the head of pool 0 while the other writes fill the slice.
void reclaim_damaged_pointer(TestContext& context) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Bench& bench = rig.bench();
  Random random(context.seed);
  const unsigned set = 41;
  const unsigned index = 2;
  const uint64_t x = block_in_set(1, set);
  push_block(rig, 0, x, random);
  if (!rig.drain() || !rig.settle()) return;

  // Damage pointer 2 of X
  const uint64_t tag_id = uint64_t(set) << 4;
  BackdoorRam* pointers = pointer_ram(context, backdoor, tag_id);
  if (pointers == nullptr) return;
  print_pointers(*pointers, tag_id, "X");
  const uint64_t lost = pointer_value(*pointers, tag_id, index);
  const std::array<uint8_t, kBlockBytes> x_copy = memory_copy(rig, x);
  clear_reports(rig);
  damage_pointer(*pointers, tag_id, index);

  // Count downstream writes at the address of X (variant C only, because
  // variant U writes blocks into its heap)
  unsigned writes_of_x = 0;
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.aw.fire() &&
        (bench.pins.down.aw.addr & ~uint64_t(kBlockBytes - 1)) == x)
      ++writes_of_x;
  });
  bench.attach(watcher);

  // Write more blocks than the slice holds, so that reclaim starts
  const unsigned blocks = unsigned(kArrayBytes / kBlockBytes) + 64;
  for (unsigned i = 0; i < blocks; ++i)
    push_block(rig, uint8_t(i % kIdCount), kExtraBase + kBlockBytes * i, random);
  if (!rig.drain(4000000)) return;
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, 1, 20000);
  rig.settle(100000);
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  const uint32_t irq = rig.regs().irq_status();
  std::printf("  %u blocks written: evictions %u, write-backs %u, uncorrectable %u, leaked %u, "
              "IRQ_STATUS 0x%x, downstream writes at X %u\n",
              blocks, rig.counter(ZF_CNT_EVICTIONS), rig.counter(ZF_CNT_WRITE_BACKS),
              uncorrectable, leaked, irq, writes_of_x);
  context.require(rig.counter(ZF_CNT_EVICTIONS) > 0, "reclaim evicted blocks");
  context.require(uncorrectable == 1, strf("UNCORRECTABLE_ERRORS +1, +%u seen", uncorrectable));
  context.require(leaked == 1, strf("LEAKED_SEGMENTS +1, +%u seen", leaked));
  context.require(irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  if (!kVariantU)
    context.require(writes_of_x == 0, strf("X not written back (%u writes seen)", writes_of_x));
  expect_pointer_entries(rig, x, {index});

  // Check the lost segment has no user, then read X's memory copy
  const unsigned uses = pointer_uses(*pointers, lost);
  std::printf("  segment %llu of pointer %u: %u pointers name it\n",
              static_cast<unsigned long long>(lost), index, uses);
  context.require(uses == 0, strf("segment %llu of the damaged pointer never handed out again "
                                  "(%u pointers name it)",
                                  static_cast<unsigned long long>(lost), uses));
  rig.expected().write_bytes(x, x_copy.data(), kBlockBytes);
  rig.run_one(UpRequest::read(1, x));
  rig.run_one(UpRequest::read(1, x + kSectorBytes));
  pop_log(rig);
  rig.finish();
}

// A compressed block whose pointer is damaged, found by a read hit
void compressed_hit_damaged_pointer(TestContext& context) {
  TopRig rig(context, error_options().steady());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 9;
  const unsigned index = 2;
  const uint64_t x = block_in_set(3, set);

  // Write X with data of codec size 3 and reference it
  const codec::Block data = block_of_size(random, 3);
  for (unsigned sector = 0; sector < 2; ++sector) {
    std::array<uint8_t, kSectorBytes> bytes;
    std::memcpy(bytes.data(), data.data() + kSectorBytes * sector, kSectorBytes);
    rig.run_one(write_full(0, x + kSectorBytes * sector, bytes));
  }
  rig.run_one(UpRequest::read(0, x + kSectorBytes));

  // Tick X out of pool 0 with a miss, so that it is recompressed
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  rig.run_one(UpRequest::read(1, block_in_set(4, set + 1)));
  rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 1, 20000);
  if (!rig.settle()) return;
  context.require(rig.counter(ZF_CNT_RECOMP_COMMITTED) == committed + 1, "X recompressed");

  // Damage pointer 2 of the three
  const uint64_t tag_id = uint64_t(set) << 4;
  BackdoorRam* pointers = pointer_ram(context, backdoor, tag_id);
  if (pointers == nullptr) return;
  print_pointers(*pointers, tag_id, "X");
  const std::array<uint8_t, kBlockBytes> x_copy = memory_copy(rig, x);
  clear_reports(rig);
  damage_pointer(*pointers, tag_id, index);

  // Read X, which gets SLVERR, then let the drop finish
  bool failing = true;
  fail_block_while(rig, x, failing);
  rig.run_one(UpRequest::read(2, x));
  failing = false;
  rig.env->scoreboard.set_hook(nullptr);
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, 1, 20000);
  rig.settle();

  // Check the counts, the interrupt and the log
  const uint32_t compressed_hits = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  const uint32_t irq = rig.regs().irq_status();
  std::printf("  after the read: read hits %u, compressed read hits %u, uncorrectable %u, "
              "leaked %u, IRQ_STATUS 0x%x\n",
              rig.counter(ZF_CNT_READ_HITS), compressed_hits, uncorrectable, leaked, irq);
  context.require(compressed_hits == 0,
                  strf("COMPRESSED_READ_HITS +0 for a hit dropped on its pointer, +%u seen",
                       compressed_hits));
  context.require(uncorrectable == 1, strf("UNCORRECTABLE_ERRORS +1, +%u seen", uncorrectable));
  context.require(leaked == 1, strf("LEAKED_SEGMENTS +1, +%u seen", leaked));
  context.require(irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  expect_pointer_entries(rig, x, {index});

  // X reads its memory copy
  rig.expected().write_bytes(x, x_copy.data(), kBlockBytes);
  rig.run_one(UpRequest::read(3, x));
  rig.run_one(UpRequest::read(3, x + kSectorBytes));
  pop_log(rig);
  rig.finish();
}

// Two damaged entries of one cached SMT line, found by the one read of that line
void u_metadata_entries_damaged(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const uint64_t line_base = 0x6000;
  std::vector<uint64_t> blocks;
  for (unsigned i = 0; i < kBeatBytes / ZF_SMT_ENTRY_BYTES; ++i)
    blocks.push_back(line_base + kBlockBytes * i);
  if (!rig.store_raw_blocks(random, blocks, 400000)) return;

  // A fill and an invalidate by address leave the line cached and clean
  rig.run_one(UpRequest::read(1, blocks[0]));
  rig.maintain(ZF_MAINT_OP_INVALIDATE, false, blocks[0], 100000);
  if (!rig.settle(100000)) return;

  // Find the cached entries of blocks 2 and 3
  const unsigned check_bits = secded_check_bits(64);
  std::vector<std::pair<BackdoorRam*, std::pair<uint64_t, unsigned>>> spots;
  for (unsigned b = 2; b < 4; ++b) {
    const SmtEntry smt = rig.decoder->entry(blocks[b]);
    const uint64_t check = secded_check(smt.raw, 64);
    unsigned found = 0;
    for (BackdoorRam* ram : backdoor.find({"u_mem_store"})) {
      if (ram->width() < 64 + check_bits) continue;
      for (uint64_t word = 0; word < ram->depth(); ++word)
        for (unsigned bit = 0; bit + 64 + check_bits <= ram->width(); ++bit)
          if (ram->field(word, bit, 64) == smt.raw &&
              ram->field(word, bit + 64, check_bits) == check) {
            ++found;
            spots.push_back({ram, {word, bit}});
          }
    }
    context.require(found == 1, strf("the cached SMT entry of block 0x%llx found once (%u)",
                                     static_cast<unsigned long long>(blocks[b]), found));
    if (found != 1) return;
  }
  for (const auto& [ram, place] : spots)
    std::printf("  entry in %s word %llu at bit %u\n", ram->name.c_str(),
                static_cast<unsigned long long>(place.first), place.second);

  // Damage both entries
  clear_reports(rig);
  for (const auto& [ram, place] : spots) {
    ram->flip(place.first, place.second + 9);
    ram->flip(place.first, place.second + 10);
  }

  // A fill of block 0 reads the line and finds both
  rig.run_one(UpRequest::read(2, blocks[0]));
  if (!rig.settle(100000)) return;
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  const uint32_t irq = rig.regs().irq_status();
  std::printf("  after the fill: uncorrectable %u, IRQ_STATUS 0x%x\n", uncorrectable, irq);
  const uint64_t line = smt_line_address(rig.layout, blocks[0]);
  unsigned matching = 0;
  unsigned others = 0;
  for (const ErrlogEntry& entry : pop_log(rig)) {
    if (entry.kind == ZF_ERR_METADATA_CACHE && entry.source == ZF_SRC_MEMORY_STORE &&
        entry.addr == line && entry.detail == 0)
      ++matching;
    else
      ++others;
  }
  context.require(matching == 2,
                  strf("two kind 11 entries from the store at SMT line 0x%llx, %u seen",
                       static_cast<unsigned long long>(line), matching));
  context.require(others == 0, strf("no other log entry (%u seen)", others));
  context.require(uncorrectable == 2,
                  strf("UNCORRECTABLE_ERRORS +2 for two damaged entries, +%u seen", uncorrectable));
  context.require(irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");

  // The clean line was read again from DRAM, so blocks 2 and 3 read their data
  for (unsigned b = 2; b < 4; ++b)
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.run_one(UpRequest::read(uint8_t(b), blocks[b] + kSectorBytes * sector));
  const std::vector<ErrlogEntry> later = pop_log(rig);
  context.require(later.empty(), strf("no log entry for the reads after (%zu seen)", later.size()));
  rig.finish();
}

}  // namespace

void register_error_path_tests(TestRegistry& registry) {
  registry.add(variant_name("evict_damaged_pointer"),
               backdoor_case([](TestContext& context) { evict_damaged_pointers(context, {2}, false); }),
               931);
  registry.add(variant_name("evict_damaged_pointer_clean"),
               backdoor_case([](TestContext& context) { evict_damaged_pointers(context, {2}, true); }),
               932);
  registry.add(variant_name("evict_damaged_pointers"),
               backdoor_case([](TestContext& context) { evict_damaged_pointers(context, {1, 3}, false); }),
               933);
  registry.add(variant_name("reclaim_damaged_pointer"), backdoor_case(reclaim_damaged_pointer), 936);
  registry.add(variant_name("compressed_hit_damaged_pointer"),
               backdoor_case(compressed_hit_damaged_pointer), 934);
  if (kVariantU)
    registry.add("u_metadata_entries_damaged", backdoor_case(u_metadata_entries_damaged), 935);
}

}  // namespace zf::top
