// Double-bit errors planted by back door

#include <cstdio>
#include <cstring>
#include <iterator>
#include <utility>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_damage.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Field widths at the built size
constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
constexpr unsigned kTagBits = 48 - 7 - kSetBits;
constexpr unsigned kEntryDataBits = kTagBits + 6;
constexpr unsigned kNodeBits = kSetBits + 3;
constexpr unsigned kLinkDataBits = kSetBits + kNodeBits;
constexpr unsigned kPrimaryWays = 16;

constexpr unsigned kKindData = 1;
constexpr unsigned kKindTagEntry = 2;
constexpr unsigned kKindLink = 4;
constexpr unsigned kKindWriteBack = 8;

uint64_t tag_of(uint64_t block_addr) { return block_addr >> (7 + kSetBits); }
unsigned set_of(uint64_t block_addr) { return unsigned(block_addr >> 7) & (kNumSets - 1); }

// Data bits of the entry of a valid raw block, as in the Tag entry table
uint64_t raw_entry(uint64_t block_addr, bool dirty) {
  return tag_of(block_addr) | uint64_t(1) << kTagBits | uint64_t(dirty) << (kTagBits + 1) |
         uint64_t(4) << (kTagBits + 2);
}

struct Spot {
  BackdoorRam* ram = nullptr;
  uint64_t word = 0;
  unsigned bit = 0;
};

// RAMs of a kind, found by name; an empty list fails the test and prints every RAM
std::vector<BackdoorRam*> rams_named(TestContext& context, Backdoor& backdoor,
                                     const std::vector<std::string>& parts, const char* what) {
  std::vector<BackdoorRam*> rams = backdoor.find(parts);
  if (rams.empty()) {
    backdoor.print();
    context.require(false, strf("back door finds the %s", what));
  } else {
    std::printf("  back door: %zu %s RAMs, first %s (%llu x %u)\n", rams.size(), what,
                rams.front()->name.c_str(),
                static_cast<unsigned long long>(rams.front()->depth()), rams.front()->width());
  }
  return rams;
}

bool holds(const BackdoorRam& ram, uint64_t word, unsigned bit, uint64_t value, unsigned bits) {
  for (unsigned i = 0; i < bits; ++i)
    if (ram.get(word, bit + i) != bool((value >> i) & 1)) return false;
  return true;
}

// Every code word {check, data} of the given data bits, at any bit of any word
std::vector<Spot> find_code(const std::vector<BackdoorRam*>& rams, uint64_t data, unsigned bits) {
  const uint64_t check = secded_check(data, bits);
  const unsigned check_bits = secded_check_bits(bits);
  std::vector<Spot> found;
  for (BackdoorRam* ram : rams)
    for (uint64_t word = 0; word < ram->depth(); ++word)
      for (unsigned bit = 0; bit + bits + check_bits <= ram->width(); ++bit)
        if (holds(*ram, word, bit, data, bits) && holds(*ram, word, bit + bits, check, check_bits))
          found.push_back({ram, word, bit});
  return found;
}

// The code word of a valid raw block's tag entry, laid out as in the Tag entry
// table. A recompression may have set the incompressible bit, and the entry of
// a block with other flags is reported, so that the case says what it found.
std::vector<Spot> find_entry(TestContext& context, const std::vector<BackdoorRam*>& rams,
                             uint64_t block_addr, bool dirty) {
  const uint64_t incompressible = uint64_t(1) << (kTagBits + 5);
  std::vector<Spot> found = find_code(rams, raw_entry(block_addr, dirty), kEntryDataBits);
  const std::vector<Spot> marked =
      find_code(rams, raw_entry(block_addr, dirty) | incompressible, kEntryDataBits);
  found.insert(found.end(), marked.begin(), marked.end());
  if (found.empty()) {
    for (uint64_t flags = 0; flags < 64; ++flags) {
      const uint64_t entry = tag_of(block_addr) | flags << kTagBits;
      if (!find_code(rams, entry, kEntryDataBits).empty())
        std::printf("  note: the entry of 0x%llx holds flags 0x%llx (valid, dirty, size, "
                    "incompressible from bit 0)\n",
                    static_cast<unsigned long long>(block_addr),
                    static_cast<unsigned long long>(flags));
    }
  }
  context.require(found.size() == 1, strf("entry of 0x%llx found once (%zu)",
                                          static_cast<unsigned long long>(block_addr),
                                          found.size()));
  return found;
}

// Plants a double error in the code word whose data starts at the spot
void plant_double(const Spot& spot, unsigned first, unsigned second) {
  spot.ram->flip(spot.word, spot.bit + first);
  spot.ram->flip(spot.word, spot.bit + second);
  std::printf("  double error planted in %s word %llu, bits %u and %u\n", spot.ram->name.c_str(),
              static_cast<unsigned long long>(spot.word), spot.bit + first, spot.bit + second);
}

// A block that never reached memory reads its memory copy after it is lost:
// the DRAM contents in variant C, zero in variant U
void expect_memory_copy(TopRig& rig, uint64_t block_addr) {
  if (kVariantU) {
    const uint8_t zero[kBlockBytes] = {};
    rig.expected().write_bytes(block_addr, zero, kBlockBytes);
  } else {
    rig.expect_dram_copy(block_addr);
  }
}

void write_block(TopRig& rig, uint8_t id, uint64_t block_addr, Random& random) {
  rig.master().push(write_full(id, block_addr, random_sector(random)));
  rig.master().push(write_full(id, block_addr + kSectorBytes, random_sector(random)));
}

uint64_t block_word(TopRig& rig, uint64_t addr) {
  uint64_t word = 0;
  rig.expected().read_bytes(addr, reinterpret_cast<uint8_t*>(&word), 8);
  return word;
}

// Data word of a resident raw block in the data banks
bool find_data_word(TestContext& context, TopRig& rig, Backdoor& backdoor, uint64_t addr,
                    Spot* spot) {
  const std::vector<BackdoorRam*> banks =
      rams_named(context, backdoor, {"u_data_array", "u_ram"}, "data bank");
  if (banks.empty()) return false;
  const std::vector<Spot> found = find_code(banks, block_word(rig, addr), 64);
  context.require(found.size() == 1, strf("data word at 0x%llx found once in the data banks (%zu)",
                                          static_cast<unsigned long long>(addr), found.size()));
  if (found.size() != 1) return false;
  *spot = found.front();
  return true;
}

unsigned pool_total(TopRig& rig) {
  unsigned total = 0;
  for (unsigned pool = 0; pool < 4; ++pool)
    total += rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool)));
  return total;
}

// Exactly one entry of the kind in the log, with its source, address and detail
void expect_logged(TopRig& rig, unsigned kind, unsigned source, uint64_t addr, int detail) {
  unsigned count = 0;
  for (const ErrlogEntry& entry : pop_log(rig)) {
    if (entry.kind != kind) continue;
    ++count;
    rig.context.require(entry.source == source, strf("kind %u logged by source %u, expected %u",
                                                     kind, entry.source, source));
    rig.context.require(entry.addr == addr,
                        strf("kind %u logged at 0x%llx, expected 0x%llx", kind,
                             static_cast<unsigned long long>(entry.addr),
                             static_cast<unsigned long long>(addr)));
    if (detail >= 0)
      rig.context.require(entry.detail == unsigned(detail),
                          strf("kind %u logged with detail %u, expected %d", kind, entry.detail,
                               detail));
  }
  rig.context.require(count == 1, strf("one entry of kind %u in the error log, %u seen", kind,
                                       count));
}

void expect_uncorrectable_irq(TopRig& rig) {
  const uint32_t irq = rig.regs().irq_status();
  std::printf("  IRQ_STATUS 0x%x, uncorrectable errors %u\n", irq,
              rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS));
  rig.context.require(irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
  rig.context.require(rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS) > 0, "UNCORRECTABLE_ERRORS counted");
}

RigOptions error_options() { return RigOptions().latency(60, 120).arrays(16).limits(3000000, 20000); }

// Row 10: a double error in a primary tag entry found by a read of its block
void tag_entry_double_error(TestContext& context) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 41;

  // Three dirty raw blocks in one set
  for (unsigned t = 1; t <= 3; ++t) write_block(rig, uint8_t(t), block_in_set(t, set), random);
  rig.drain();
  const uint64_t x = block_in_set(2, set);
  const unsigned pools_before = pool_total(rig);

  // The entry of X in its set row
  const std::vector<BackdoorRam*> set_rams = rams_named(context, backdoor, {"u_set_ram"}, "set");
  const std::vector<Spot> found = find_entry(context, set_rams, x, true);
  if (found.size() != 1) return;

  // Damage two data bits of the entry; X never reached memory
  plant_double(found.front(), 4, 5);
  expect_memory_copy(rig, x);
  rig.run_one(UpRequest::read(4, x));
  rig.run_one(UpRequest::read(5, x + kSectorBytes));
  for (unsigned t = 1; t <= 3; t += 2) rig.run_one(UpRequest::read(uint8_t(t), block_in_set(t, set)));

  // Cleared entry, nothing released, leaked storage counted, tag out of its pool
  const uint32_t leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  const unsigned pools_after = pool_total(rig);
  std::printf("  leaked segments %u, blocks in pools %u before and %u after\n", leaked,
              pools_before, pools_after);
  context.require(leaked == 4, strf("LEAKED_SEGMENTS 4 for one tag entry, %u seen", leaked));
  context.require(pools_after == pools_before,
                  "the damaged tag left its pool and X came back as a new tag");
  expect_uncorrectable_irq(rig);
  expect_logged(rig, kKindTagEntry, 2, uint64_t(set) << 7, -1);
  rig.finish();
}

// Row 11: a link pointer error cuts off a node holding dirty blocks A and B.
// A is fetched again, written, written back and evicted; the cut-off tags are
// dropped without write-back when reclaim picks them, so A keeps its new data.
void link_double_error_orphan(TestContext& context) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 77;

  // 16 primary blocks and one node of two, all dirty. The primary ways are
  // filled first, because installs follow the order in which fills return.
  for (unsigned t = 1; t <= kPrimaryWays; ++t)
    write_block(rig, uint8_t(t), block_in_set(t, set), random);
  rig.drain();
  for (unsigned t = kPrimaryWays + 1; t <= kPrimaryWays + 2; ++t)
    write_block(rig, uint8_t(t), block_in_set(t, set), random);
  rig.drain();
  const uint64_t a = block_in_set(kPrimaryWays + 1, set);
  const uint64_t b = block_in_set(kPrimaryWays + 2, set);

  // The node of A, and in it the code word over {set, next}
  const std::vector<BackdoorRam*> link_rams =
      rams_named(context, backdoor, {"u_tag_pipe", "u_link"}, "link");
  const std::vector<Spot> found = find_entry(context, link_rams, a, true);
  if (found.size() != 1) return;
  const Spot node = found.front();
  const unsigned link_check_bits = secded_check_bits(kLinkDataBits);
  std::vector<Spot> links;
  for (unsigned bit = 0; bit + kLinkDataBits + link_check_bits <= node.ram->width(); ++bit) {
    const uint64_t data = node.ram->field(node.word, bit, kLinkDataBits);
    const bool names_set = (data >> kNodeBits) == set || (data & (kNumSets - 1)) == set;
    if (names_set && node.ram->field(node.word, bit + kLinkDataBits, link_check_bits) ==
                         secded_check(data, kLinkDataBits))
      links.push_back({node.ram, node.word, bit});
  }
  context.require(links.size() == 1, strf("the link code word of A's node found once (%zu)",
                                          links.size()));
  if (links.size() != 1) return;
  plant_double(links.front(), 0, 1);

  // A misses and reads its memory copy, and B is lost the same way
  expect_memory_copy(rig, a);
  expect_memory_copy(rig, b);
  rig.run_one(UpRequest::read(1, a));
  expect_uncorrectable_irq(rig);
  expect_logged(rig, kKindLink, 2, uint64_t(set) << 7, -1);

  // A written again, then evicted by misses into its set
  write_block(rig, 2, a, random);
  rig.drain();
  const uint32_t write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  for (unsigned t = 100; t < 180; ++t)
    rig.master().push(UpRequest::read(uint8_t(t % 64), block_in_set(t, set)));
  rig.drain();
  std::printf("  write-backs after the set was refilled: %u\n",
              rig.counter(ZF_CNT_WRITE_BACKS) - write_backs);

  // Misses over twice the array make reclaim pick every old tag
  for (uint64_t i = 0; i < 2 * kArrayBytes / kBlockBytes; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % 64), 8 * kArrayBytes + kBlockBytes * i));
  rig.drain(2000000);
  const uint32_t orphans = rig.counter(ZF_CNT_DROPPED_ORPHAN_TAGS);
  std::printf("  orphan tags dropped %u\n", orphans);
  context.require(orphans == 2, strf("both cut-off tags dropped as orphans, %u seen", orphans));

  // Memory holds A's newer data and B's memory copy
  rig.run_one(UpRequest::read(3, a));
  rig.run_one(UpRequest::read(4, a + kSectorBytes));
  rig.run_one(UpRequest::read(5, b));
  rig.finish();
}

// Row 19: a damaged word of a raw block read, written with some strobes and repaired
void data_error_masked_write(TestContext& context) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const uint64_t x = block_in_set(5, 60);
  write_block(rig, 1, x, random);
  rig.drain();

  // Damage word 1 (bytes 8 to 15)
  Spot spot;
  if (!find_data_word(context, rig, backdoor, x + 8, &spot)) return;
  plant_double(spot, 3, 40);
  rig.env->scoreboard.mark_damaged(x + 8);

  // A read gets SLVERR on beat 0 only
  rig.run_one(UpRequest::read(2, x));
  expect_uncorrectable_irq(rig);
  expect_logged(rig, kKindData, 1, x, -1);

  // Some strobes of the word: SLVERR, and the word stays damaged
  const auto data = random_sector(random);
  rig.run_one(write_strobed(3, x, data, ~uint64_t(0) & ~(uint64_t(0xF0) << 8)));
  rig.run_one(UpRequest::read(4, x));
  context.require(rig.env->scoreboard.damaged(x + 8), "word still damaged after a masked write");

  // Every strobe of the word repairs it
  rig.run_one(write_strobed(5, x, random_sector(random), uint64_t(0xFF) << 8));
  context.require(!rig.env->scoreboard.damaged(x + 8), "word repaired by a full-strobe write");
  rig.run_one(UpRequest::read(6, x));
  rig.run_one(UpRequest::read(7, x + kSectorBytes));
  rig.finish();
}

// Row 19: a masked write that leaves a damaged word poisoned is answered with
// SLVERR, logged once as kind 1 by the tag pipeline and counted
void masked_write_double_error(TestContext& context) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  Bench& bench = rig.bench();
  const uint64_t x = block_in_set(6, 61);
  write_block(rig, 1, x, random);
  rig.drain();

  // Damage word 2 (bytes 16 to 23)
  Spot spot;
  if (!find_data_word(context, rig, backdoor, x + 16, &spot)) return;
  plant_double(spot, 7, 50);
  rig.env->scoreboard.mark_damaged(x + 16);

  // Start from an empty log and a clear interrupt
  pop_log(rig);
  rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
  context.require(!(rig.regs().irq_status() & ZF_IRQ_UNCORRECTABLE_MASK),
                  "IRQ_STATUS.UNCORRECTABLE clear before the write");
  const uint32_t uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);

  // Count the B responses of the masked write
  const uint8_t write_id = 3;
  unsigned slverr = 0;
  unsigned okay = 0;
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.up.b.fire() && bench.pins.up.b.id == write_id)
      ++(bench.pins.up.b.resp == 2 ? slverr : okay);
  });
  bench.attach(watcher);

  // Every byte of the sector but four of the damaged word
  rig.run_one(write_strobed(write_id, x, random_sector(random), ~(uint64_t(0x0F) << 16)));
  std::printf("  masked write answered: %u SLVERR, %u OKAY\n", slverr, okay);
  context.require(slverr == 1 && okay == 0, "the masked write gets SLVERR");
  context.require(rig.env->scoreboard.damaged(x + 16), "word still damaged after a masked write");
  expect_uncorrectable_irq(rig);
  const uint32_t counted = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS) - uncorrectable;
  context.require(counted == 1, strf("UNCORRECTABLE_ERRORS grew by 1, %u seen", counted));
  expect_logged(rig, kKindData, 2, x, -1);

  // The other words of the block read back right, and once the damaged word is
  // written whole the merged words of its beat do too
  rig.run_one(UpRequest::read(4, x + kSectorBytes));
  rig.run_one(write_strobed(5, x, random_sector(random), uint64_t(0xFF) << 16));
  context.require(!rig.env->scoreboard.damaged(x + 16), "word repaired by a full-strobe write");
  rig.run_one(UpRequest::read(6, x));
  rig.run_one(UpRequest::read(7, x + kSectorBytes));
  rig.finish();
}

// Row 19: a dirty block with a damaged word is not written back
void data_error_write_back(TestContext& context) {
  TopRig rig(context, error_options());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  Bench& bench = rig.bench();
  const unsigned set = 90;
  const uint64_t x = block_in_set(1, set);
  write_block(rig, 1, x, random);
  rig.drain();

  Spot spot;
  if (!find_data_word(context, rig, backdoor, x + 40, &spot)) return;
  plant_double(spot, 0, 63);

  // No downstream write at the address of X (variant U writes into the heap,
  // where the read below shows whether X was stored)
  unsigned writes_of_x = 0;
  Watcher watcher([&] {
    if (!bench.in_reset() && bench.pins.down.aw.fire() &&
        (bench.pins.down.aw.addr & ~uint64_t(kBlockBytes - 1)) == x)
      ++writes_of_x;
  });
  bench.attach(watcher);

  // Clean-invalidate X by address, so its write-back reads the damaged word
  rig.maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, false, x);
  rig.settle();
  std::printf("  downstream writes at the address of X %u\n", writes_of_x);
  context.require(writes_of_x == 0, "the damaged block is not written downstream");
  expect_uncorrectable_irq(rig);

  // One kind 8 entry and no kind 1
  unsigned kind8 = 0;
  unsigned kind1 = 0;
  for (const ErrlogEntry& entry : pop_log(rig)) {
    kind8 += entry.kind == kKindWriteBack && entry.source == 6 && entry.addr == x;
    kind1 += entry.kind == kKindData;
  }
  context.require(kind8 == 1 && kind1 == 0, strf("one kind 8 entry for X and no kind 1 (%u, %u)",
                                                 kind8, kind1));

  // X reads its older memory copy
  expect_memory_copy(rig, x);
  rig.run_one(UpRequest::read(2, x));
  rig.run_one(UpRequest::read(3, x + kSectorBytes));
  rig.finish();
}

// Row 19: a damaged word in the raw segments of a block under recompression
void data_error_recomp(TestContext& context) {
  TopRig rig(context, error_options().steady());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  const uint64_t x = block_in_set(3, 9);

  // A compressible block, referenced, with one word made unique so it can be found
  auto sector = one_segment_sector();
  rig.run_one(write_full(0, x, sector));
  const uint32_t marker = 0x0BADF00D;
  std::memcpy(&sector[16], &marker, 4);
  rig.run_one(write_full(0, x + kSectorBytes, sector));
  rig.run_one(UpRequest::read(0, x + kSectorBytes));

  Spot spot;
  if (!find_data_word(context, rig, backdoor, x + kSectorBytes + 16, &spot)) return;
  plant_double(spot, 5, 6);
  rig.env->scoreboard.mark_damaged(x + kSectorBytes + 16);

  // A miss ticks X out of pool 0 and the recompression reads the damaged word
  const uint32_t aborted = rig.counter(ZF_CNT_RECOMP_ABORTED);
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  rig.run_one(UpRequest::read(1, block_in_set(4, 10)));
  rig.wait_counter(ZF_CNT_RECOMP_ABORTED, aborted + 1, 20000);
  rig.settle();
  context.require(rig.counter(ZF_CNT_RECOMP_COMMITTED) == committed, "no recompression committed");
  expect_uncorrectable_irq(rig);
  expect_logged(rig, kKindData, 5, x, -1);

  // X stays raw: a read is no compressed hit and fails only on the damaged beat
  const uint32_t compressed_hits = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  rig.run_one(UpRequest::read(2, x + kSectorBytes));
  rig.run_one(UpRequest::read(3, x));
  context.require(rig.counter(ZF_CNT_COMPRESSED_READ_HITS) == compressed_hits,
                  "X is read raw after the abort");
  rig.finish();
}

}  // namespace

void register_error_tests(TestRegistry& registry) {
  const std::pair<const char*, TestFunction> cases[] = {
      {"tag_entry_double_error", tag_entry_double_error},
      {"link_double_error_orphan", link_double_error_orphan},
      {"data_error_masked_write", data_error_masked_write},
      {"data_error_write_back", data_error_write_back},
      {"data_error_recomp", data_error_recomp},
      {"masked_write_double_error", masked_write_double_error},
  };
  const uint64_t seeds[] = {810, 811, 819, 820, 821, 822};
  for (size_t i = 0; i < std::size(cases); ++i) {
    TestFunction function = cases[i].second;
    // Fail rather than skip a case that cannot plant its error
    if (!ZF_TOP_BACKDOOR)
      function = [](TestContext& context) {
        context.errors.fail("top.backdoor", "this build has no scope table for the back door");
      };
    registry.add(variant_name(cases[i].first), function, seeds[i]);
  }
}

}  // namespace zf::top
