// Blocks dropped on damaged segment pointers

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_damage.h"
#include "zf_top_rig.h"

namespace zf::top {

namespace {

constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
constexpr unsigned kTagBits = 48 - 7 - kSetBits;
constexpr unsigned kEntryDataBits = kTagBits + 6;
constexpr unsigned kChainedSlots = 16;

RigOptions drop_options() { return RigOptions().latency(60, 120).arrays(16).limits(3000000, 20000); }

uint64_t tag_of(uint64_t block_addr) { return block_addr >> (7 + kSetBits); }

void push_block(TopRig& rig, uint8_t id, uint64_t block_addr, Random& random) {
  rig.master().push(write_full(id, block_addr, random_sector(random)));
  rig.master().push(write_full(id, block_addr + kSectorBytes, random_sector(random)));
}

// Memory copy of a block that was never written back: zero in variant U,
// the DRAM contents in variant C. Take it before any write-back could change it.
std::array<uint8_t, kBlockBytes> memory_copy(TopRig& rig, uint64_t block_addr) {
  std::array<uint8_t, kBlockBytes> bytes{};
  if (!kVariantU) rig.dram().memory().read_bytes(block_addr, bytes.data(), kBlockBytes);
  return bytes;
}

struct Reports {
  uint32_t uncorrectable = 0;
  uint32_t leaked = 0;
  uint32_t write_backs = 0;
  uint32_t skipped = 0;
  uint32_t irq = 0;
  // Kind-3 entries of the block by pointer index, and every other entry
  std::vector<unsigned> details;
  unsigned others = 0;
};

// Read the counters, the interrupt and the whole log
Reports take_reports(TopRig& rig, uint64_t block_addr) {
  Reports reports;
  reports.uncorrectable = rig.counter(ZF_CNT_UNCORRECTABLE_ERRORS);
  reports.leaked = rig.counter(ZF_CNT_LEAKED_SEGMENTS);
  reports.write_backs = rig.counter(ZF_CNT_WRITE_BACKS);
  reports.skipped = rig.counter(ZF_CNT_RECOMP_SKIPPED);
  reports.irq = rig.regs().irq_status();
  std::printf("  uncorrectable %u, leaked %u, write-backs %u, recompressions started %u, "
              "committed %u, aborted %u, skipped %u, IRQ_STATUS 0x%x\n",
              reports.uncorrectable, reports.leaked, reports.write_backs,
              rig.counter(ZF_CNT_RECOMP_STARTED), rig.counter(ZF_CNT_RECOMP_COMMITTED),
              rig.counter(ZF_CNT_RECOMP_ABORTED), reports.skipped, reports.irq);
  for (const ErrlogEntry& entry : pop_log(rig)) {
    if (entry.kind == ZF_ERR_POINTER && entry.source == ZF_SRC_TAG_PIPELINE &&
        entry.addr == block_addr)
      reports.details.push_back(entry.detail);
    else
      ++reports.others;
  }
  std::sort(reports.details.begin(), reports.details.end());
  return reports;
}

// One kind-3 entry, one uncorrectable error and one leaked segment per damaged pointer
void expect_drop_reports(TestContext& context, const Reports& reports, uint64_t block_addr,
                         const std::vector<unsigned>& indices) {
  const unsigned damaged = unsigned(indices.size());
  std::vector<unsigned> expected = indices;
  std::sort(expected.begin(), expected.end());
  std::string seen;
  for (unsigned detail : reports.details) seen += strf(" %u", detail);
  context.require(reports.details == expected,
                  strf("one kind 3 entry from the tag pipeline at 0x%llx for each of %u damaged "
                       "pointers, pointer indices seen:%s",
                       static_cast<unsigned long long>(block_addr), damaged,
                       seen.empty() ? " none" : seen.c_str()));
  context.require(reports.others == 0, strf("no other log entry (%u seen)", reports.others));
  context.require(reports.uncorrectable == damaged,
                  strf("UNCORRECTABLE_ERRORS +%u for %u damaged pointers, +%u seen", damaged,
                       damaged, reports.uncorrectable));
  context.require(reports.leaked == damaged,
                  strf("LEAKED_SEGMENTS +%u for %u dropped pointers, +%u seen", damaged, damaged,
                       reports.leaked));
  context.require(reports.irq & ZF_IRQ_UNCORRECTABLE_MASK, "IRQ_STATUS.UNCORRECTABLE raised");
}

// Valid tag entries of a block in the set rows and link nodes, matched on the
// tag bits alone. Every case gives the block a tag that no other block of the
// case has, and every place found is printed.
unsigned tags_holding(TestContext& context, Backdoor& backdoor, uint64_t block_addr) {
  std::vector<BackdoorRam*> rams = backdoor.find({"u_set_ram"});
  const std::vector<BackdoorRam*> links = backdoor.find({"u_tag_pipe", "u_link"});
  rams.insert(rams.end(), links.begin(), links.end());
  context.require(!rams.empty() && !links.empty(), "back door finds the set and link RAMs");
  const unsigned check_bits = secded_check_bits(kEntryDataBits);
  const uint64_t tag_mask = (uint64_t(1) << kTagBits) - 1;
  const uint64_t wanted = tag_of(block_addr) | uint64_t(1) << kTagBits;
  unsigned count = 0;
  for (BackdoorRam* ram : rams)
    for (uint64_t word = 0; word < ram->depth(); ++word) {
      std::vector<uint8_t> bits(ram->width());
      for (unsigned bit = 0; bit < bits.size(); ++bit) bits[bit] = ram->get(word, bit);
      const auto field = [&bits](unsigned first, unsigned count) {
        uint64_t value = 0;
        for (unsigned i = 0; i < count; ++i) value |= uint64_t(bits[first + i]) << i;
        return value;
      };
      for (unsigned bit = 0; bit + kEntryDataBits + check_bits <= bits.size(); ++bit) {
        const uint64_t data = field(bit, kEntryDataBits);
        if ((data & (tag_mask | uint64_t(1) << kTagBits)) != wanted) continue;
        if (field(bit + kEntryDataBits, check_bits) != secded_check(data, kEntryDataBits)) continue;
        ++count;
        std::printf("  tag of 0x%llx in %s word %llu at bit %u, flags 0x%llx\n",
                    static_cast<unsigned long long>(block_addr), ram->name.c_str(),
                    static_cast<unsigned long long>(word), bit,
                    static_cast<unsigned long long>(data >> kTagBits));
      }
    }
  return count;
}

// Read both sectors of every block and report the checker errors of the reads
void read_back(TestContext& context, TopRig& rig, const std::vector<uint64_t>& blocks) {
  const unsigned errors_before = context.errors.count();
  const unsigned data_before = context.errors.count("up_sb.r.data");
  const unsigned resp_before = context.errors.count("up_sb.r.resp");
  for (size_t i = 0; i < blocks.size(); ++i)
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.master().push(UpRequest::read(uint8_t(i % kIdCount), blocks[i] + kSectorBytes * sector));
  if (!rig.drain()) return;
  std::printf("  %zu blocks read back: %u checker errors, %u of read data, %u of read responses\n",
              blocks.size(), context.errors.count() - errors_before,
              context.errors.count("up_sb.r.data") - data_before,
              context.errors.count("up_sb.r.resp") - resp_before);
}

// Runs until one of the counters has moved off zero, or the limit passes
bool wait_any(TopRig& rig, const std::vector<uint16_t>& offsets, uint64_t limit) {
  const uint64_t start_cycle = rig.bench().cycle();
  while (!rig.bench().stopped() && rig.bench().cycle() - start_cycle < limit)
    for (uint16_t offset : offsets)
      if (rig.counter(offset) != 0) return true;
  return false;
}

// Downstream writes at a block's address (variant C writes blocks in place)
class BlockWrites {
 public:
  BlockWrites(TopRig& rig, uint64_t block_addr)
      : watcher_([this, &rig, block_addr] {
          Bench& bench = rig.bench();
          if (!bench.in_reset() && bench.pins.down.aw.fire() &&
              (bench.pins.down.aw.addr & ~uint64_t(kBlockBytes - 1)) == block_addr)
            ++count;
        }) {
    rig.bench().attach(watcher_);
  }
  unsigned count = 0;

 private:
  Watcher watcher_;
};

// A raw block offered to recompression, with damaged pointers, reached by
// the start. X holds compressible data, is written first into an empty slice
// and is referenced, so the first miss after the damage ticks it from the
// head of pool 0 into pool 1, which offers it. Those misses are the writes of
// the other blocks, two of them in the set of X.
void recomp_start_damaged(TestContext& context, const std::vector<unsigned>& indices) {
  TopRig rig(context, drop_options().steady());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Random random(context.seed);
  const unsigned set = 9;
  const uint64_t x = block_in_set(3, set);
  const std::vector<uint64_t> others = {block_in_set(5, set), block_in_set(6, set),
                                        block_in_set(7, set + 1)};

  // Write X compressible into way 0 and reference it
  const auto sector = one_segment_sector();
  rig.run_one(write_full(0, x, sector));
  rig.run_one(write_full(0, x + kSectorBytes, sector));
  rig.run_one(UpRequest::read(2, x + kSectorBytes));
  if (!rig.settle()) return;
  const uint32_t started_before = rig.counter(ZF_CNT_RECOMP_STARTED);
  const uint32_t skipped_before = rig.counter(ZF_CNT_RECOMP_SKIPPED);
  std::printf("  X at 0x%llx written and referenced, recompressions started %u, skipped %u\n",
              static_cast<unsigned long long>(x), started_before, skipped_before);
  context.require(started_before == 0 && skipped_before == 0, "X not offered before the damage");

  // Damage the pointers of X
  const uint64_t tag_id = uint64_t(set) << 4;
  BackdoorRam* pointers = pointer_ram(context, backdoor, tag_id);
  if (pointers == nullptr) return;
  print_pointers(*pointers, tag_id, "X");
  const std::array<uint8_t, kBlockBytes> x_copy = memory_copy(rig, x);
  clear_reports(rig);
  for (unsigned index : indices) damage_pointer(*pointers, tag_id, index);
  BlockWrites writes_of_x(rig, x);

  // Write the others, whose misses tick X, then let the start reach X
  for (size_t i = 0; i < others.size(); ++i) push_block(rig, uint8_t(3 + i), others[i], random);
  if (!rig.drain()) return;
  const bool reached = wait_any(rig,
                                {ZF_CNT_LEAKED_SEGMENTS, ZF_CNT_RECOMP_SKIPPED,
                                 ZF_CNT_RECOMP_STARTED, ZF_CNT_UNCORRECTABLE_ERRORS},
                                20000);
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, unsigned(indices.size()), 2000);
  if (!rig.settle()) return;
  context.require(reached, "the recompression queue answered for X");

  // Check the drop and its reports
  const Reports reports = take_reports(rig, x);
  std::printf("  downstream writes at X %u\n", writes_of_x.count);
  expect_drop_reports(context, reports, x, indices);
  // The misses queue X twice. The first start drops it, and the second entry
  // then finds X invalid, which is one of the counter's reasons. A start
  // answered as skipped for the damage would make it two.
  context.require(reports.skipped <= 1,
                  strf("RECOMP_SKIPPED at most +1, for the entry behind the drop, because a "
                       "damaged pointer is none of its reasons, +%u seen",
                       reports.skipped));
  context.require(reports.write_backs == 0 && writes_of_x.count == 0,
                  strf("X dropped without a write-back (%u write-backs, %u writes at X)",
                       reports.write_backs, writes_of_x.count));
  const unsigned tags = tags_holding(context, backdoor, x);
  context.require(tags == 0, strf("no tag holds X after the drop (%u seen)", tags));

  // X misses and reads its memory copy
  rig.expected().write_bytes(x, x_copy.data(), kBlockBytes);
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES);
  rig.run_one(UpRequest::read(4, x));
  const uint32_t x_misses = rig.counter(ZF_CNT_READ_MISSES) - misses;
  std::printf("  read of X: read misses +%u\n", x_misses);
  context.require(x_misses == 1, strf("the read of X misses (read misses +%u)", x_misses));

  // Every block reads its data
  std::vector<uint64_t> blocks = {x};
  blocks.insert(blocks.end(), others.begin(), others.end());
  read_back(context, rig, blocks);
  const std::vector<ErrlogEntry> later = pop_log(rig);
  context.require(later.empty(), strf("no log entry after the drop (%zu seen)", later.size()));
  rig.finish();
}

// A compressed block whose pointers are damaged after its read hit has read
// them, so that the store-back install finds the damage. The damage is
// planted at the first R beat of the read, which the decompressor sends
// before the store-back can install. For growth, a full-sector write takes
// the place of the read, and the damage is planted 18 cycles after its AW
// handshake, two cycles later than the first R beat of the read. The raw
// neighbour is written after the recompression, so that X alone is offered
// before it.
void store_back_damaged(TestContext& context, const std::vector<unsigned>& indices, bool growth) {
  TopRig rig(context, drop_options().steady());
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Bench& bench = rig.bench();
  Random random(context.seed);
  const unsigned set = 9;
  const unsigned size = 3;
  const uint64_t x = block_in_set(3, set);
  const uint64_t neighbour = block_in_set(5, set);

  // Write X with data of codec size 3 and reference it
  const codec::Block data = block_of_size(random, size);
  for (unsigned sector = 0; sector < 2; ++sector) {
    std::array<uint8_t, kSectorBytes> bytes;
    std::memcpy(bytes.data(), data.data() + kSectorBytes * sector, kSectorBytes);
    rig.run_one(write_full(0, x + kSectorBytes * sector, bytes));
  }
  rig.run_one(UpRequest::read(0, x + kSectorBytes));

  // Tick X out of pool 0 with misses until it is recompressed
  const uint64_t tag_id = uint64_t(set) << 4;
  std::vector<uint64_t> tick_blocks;
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  for (unsigned miss = 0; miss < 4 && rig.counter(ZF_CNT_RECOMP_COMMITTED) == committed; ++miss) {
    tick_blocks.push_back(block_in_set(10 + miss, set + 1));
    rig.run_one(UpRequest::read(1, tick_blocks.back()));
    rig.settle();
  }
  if (!rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, committed + 1, 20000) || !rig.settle()) return;
  push_block(rig, 1, neighbour, random);
  if (!rig.drain() || !rig.settle()) return;
  BackdoorRam* pointers = pointer_ram(context, backdoor, tag_id);
  if (pointers == nullptr) return;
  print_pointers(*pointers, tag_id, "X, recompressed");
  std::vector<uint64_t> old_pointers;
  for (unsigned k = 0; k < 4; ++k) old_pointers.push_back(pointer_value(*pointers, tag_id, k));
  clear_reports(rig);

  // Plant the damage at the first R beat of the read, or 18 cycles after the
  // AW handshake of the write, if the pointer word still holds the
  // compressed block's pointers then
  const uint8_t request_id = 5;
  const uint64_t growth_delay = 18;
  bool planted = false;
  bool intact = false;
  uint64_t accept_cycle = 0;
  uint64_t plant_cycle = 0;
  uint64_t install_cycle = 0;
  int write_resp = -1;
  Watcher planter([&] {
    if (bench.in_reset()) return;
    if (bench.pins.up.b.fire() && bench.pins.up.b.id == request_id) write_resp = bench.pins.up.b.resp;
    if (planted && install_cycle == 0 && pointer_coded(*pointers, tag_id, indices.front()))
      install_cycle = bench.cycle();
    if (planted) return;
    if (!growth && bench.pins.up.ar.fire() && bench.pins.up.ar.id == request_id)
      accept_cycle = bench.cycle();
    if (growth && bench.pins.up.aw.fire() && bench.pins.up.aw.id == request_id)
      accept_cycle = bench.cycle();
    if (growth && (accept_cycle == 0 || bench.cycle() != accept_cycle + growth_delay)) return;
    if (!growth && (!bench.pins.up.r.fire() || bench.pins.up.r.id != request_id)) return;
    planted = true;
    plant_cycle = bench.cycle();
    intact = true;
    for (unsigned k = 0; k < 4; ++k)
      intact = intact && pointer_coded(*pointers, tag_id, k) &&
               pointer_value(*pointers, tag_id, k) == old_pointers[k];
    if (intact)
      for (unsigned index : indices) damage_pointer(*pointers, tag_id, index);
  });
  bench.attach(planter);
  BlockWrites writes_of_x(rig, x);

  // Read or write X, which hits compressed and opens the store-back or growth
  if (growth)
    rig.run_one(write_full(request_id, x, random_sector(random)));
  else
    rig.run_one(UpRequest::read(request_id, x));
  rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, unsigned(indices.size()), 20000);
  if (!rig.settle()) return;
  std::printf("  %s accepted at cycle %llu, damage planted at cycle %llu, pointer word %s then, "
              "damaged pointer coded again at %+lld\n",
              growth ? "write" : "read", static_cast<unsigned long long>(accept_cycle),
              static_cast<unsigned long long>(plant_cycle),
              planted ? (intact ? "unchanged" : "already rewritten") : "never seen",
              install_cycle ? static_cast<long long>(install_cycle - plant_cycle) : -1LL);
  if (growth) std::printf("  write response %d\n", write_resp);
  context.require(planted && intact,
                  "the damage planted while the pointer word held the compressed pointers");
  if (!planted || !intact) return;
  print_pointers(*pointers, tag_id, "X's tag ID after the install");

  // Check the drop, its reports and the tags that hold X
  const uint32_t store_backs = rig.counter(ZF_CNT_STORE_BACKS);
  const uint32_t growths = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  const Reports reports = take_reports(rig, x);
  std::printf("  store-backs %u, growth installs %u, downstream writes at X %u\n", store_backs,
              growths, writes_of_x.count);
  expect_drop_reports(context, reports, x, indices);
  context.require(reports.write_backs == 0 && writes_of_x.count == 0,
                  strf("the old block of X dropped without a write-back (%u write-backs, %u "
                       "writes at X)",
                       reports.write_backs, writes_of_x.count));
  const unsigned tags = tags_holding(context, backdoor, x);
  std::printf("  tags holding X: %u\n", tags);
  context.require(tags <= 1, strf("X held by at most one tag (%u seen)", tags));

  // X reads the data of the fill buffer, which the install places as a new
  // block, with the write merged for growth
  std::vector<uint64_t> blocks = {x, neighbour};
  blocks.insert(blocks.end(), tick_blocks.begin(), tick_blocks.end());
  read_back(context, rig, blocks);
  const unsigned tags_after = tags_holding(context, backdoor, x);
  context.require(tags_after <= 1,
                  strf("X held by at most one tag after the reads (%u seen)", tags_after));
  const std::vector<ErrlogEntry> later = pop_log(rig);
  context.require(later.empty(), strf("no log entry after the drop (%zu seen)", later.size()));
  rig.finish();
}

// How the block with a damaged pointer is reached after its read
enum class Follow { kClean, kInvalidate, kEvict };

// A read that finds a damaged pointer, followed within a few cycles by a
// maintenance step or an eviction of the same block. Each trial uses its own
// set and waits a different number of cycles, so that the second operation
// meets the drop at several points of its way. For the eviction, X sits in
// way 0 of a full set and a miss on Y replaces it. Trial 0 sends no read of
// X and measures the cycles from the acceptance of Y to its install, and the
// later trials send the read of X at offsets around that install.
void read_then_follow(TestContext& context, Follow follow) {
  TopRig rig(context, drop_options().steady().latency(100, 100));
  if (!rig.start()) return;
  Backdoor backdoor(*rig.verilated);
  Bench& bench = rig.bench();
  Random random(context.seed);
  const unsigned index = 2;
  const std::vector<int> delays =
      follow == Follow::kEvict
          ? std::vector<int>{0, -32, -28, -24, -22, -20, -18, -16, -14, -12, -10, -8, -4, 0, 8}
          : std::vector<int>{0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 24};
  uint64_t install_delay = 0;

  // Track the trial's blocks: writes at X, acceptance of both, the install of Y
  uint64_t x = 0;
  uint64_t y = ~uint64_t(0);
  unsigned writes_of_x = 0;
  uint64_t accept_cycle = 0;
  uint64_t read_cycle = 0;
  uint64_t install_cycle = 0;
  BackdoorRam* pointers = nullptr;
  uint64_t tag_id = 0;
  Watcher watcher([&] {
    if (bench.in_reset()) return;
    if (bench.pins.up.ar.fire() && bench.pins.up.ar.addr == x && read_cycle == 0)
      read_cycle = bench.cycle();
    if (bench.pins.up.ar.fire() && bench.pins.up.ar.addr == y && accept_cycle == 0)
      accept_cycle = bench.cycle();
    // Take the install as the cycle in which the damaged pointer is coded again
    if (pointers && install_cycle == 0 && accept_cycle != 0 && pointer_coded(*pointers, tag_id, index))
      install_cycle = bench.cycle();
    if (bench.pins.down.aw.fire() && (bench.pins.down.aw.addr & ~uint64_t(kBlockBytes - 1)) == x)
      ++writes_of_x;
  });
  bench.attach(watcher);

  unsigned doubled = 0;
  for (size_t trial = 0; trial < delays.size() && !bench.stopped(); ++trial) {
    const unsigned set = 20 + unsigned(trial);
    x = block_in_set(100 + unsigned(trial), set);
    y = ~uint64_t(0);
    std::vector<uint64_t> others;

    // Write X into way 0, and for an eviction fill the rest of its set
    push_block(rig, 0, x, random);
    if (!rig.drain()) return;
    if (follow == Follow::kEvict) {
      for (unsigned tag = 2; tag < 2 + 15 + kChainedSlots; ++tag) {
        others.push_back(block_in_set(tag, set));
        push_block(rig, uint8_t(tag % kIdCount), others.back(), random);
      }
      if (!rig.drain()) return;
    }
    if (!rig.settle()) return;

    // Damage pointer 2 of X. Every read of X from here on gets SLVERR, or
    // OKAY with the memory copy once X has been dropped.
    tag_id = uint64_t(set) << 4;
    pointers = pointer_ram(context, backdoor, tag_id);
    if (pointers == nullptr) return;
    const std::array<uint8_t, kBlockBytes> x_copy = memory_copy(rig, x);
    clear_reports(rig);
    if (follow == Follow::kEvict && trial == 0)
      std::printf("  trial 0: X at 0x%llx, no read of X\n", static_cast<unsigned long long>(x));
    else
      std::printf("  trial %zu: X at 0x%llx, delay %d\n", trial, static_cast<unsigned long long>(x),
                  delays[trial]);
    damage_pointer(*pointers, tag_id, index);
    rig.expected().write_bytes(x, x_copy.data(), kBlockBytes);
    writes_of_x = 0;
    accept_cycle = 0;
    read_cycle = 0;
    install_cycle = 0;
    bool failing = true;
    const Expect damaged_read = follow == Follow::kEvict ? Expect::kEither : Expect::kSlverr;
    rig.env->scoreboard.set_hook([&](const UpTxn& txn) {
      Outcome outcome;
      if (failing && txn.addr / kBlockBytes == x / kBlockBytes) outcome.resp = damaged_read;
      return outcome;
    });

    if (follow == Follow::kEvict) {
      // Miss on Y into the full set, then read X near the install of Y. Each
      // Y has an SMT line of its own, so that variant U reads it from memory
      // in every trial, and stays below the covered size of 4 MiB.
      y = block_in_set(150 + unsigned(trial), set);
      others.push_back(y);
      rig.master().push(UpRequest::read(1, y));
      if (!bench.run_until([&] { return accept_cycle != 0; }, 2000, "the acceptance of Y")) return;
      if (trial > 0) {
        const int64_t wait = int64_t(install_delay) + delays[trial] - 1;
        bench.run(uint64_t(std::max<int64_t>(0, wait)));
        rig.master().push(UpRequest::read(2, x));
      }
      if (!rig.drain()) return;
    } else {
      // Read X, then start the maintenance step by address a few cycles later
      const unsigned op = follow == Follow::kClean ? ZF_MAINT_OP_CLEAN : ZF_MAINT_OP_INVALIDATE;
      rig.regs().write(ZF_REG_MAINT_ADDR_LO, uint32_t(x) & ZF_MAINT_ADDR_LO_MASK);
      rig.regs().write(ZF_REG_MAINT_ADDR_HI, uint32_t(x >> 32) & ZF_MAINT_ADDR_HI_MASK);
      rig.master().push(UpRequest::read(2, x));
      bench.run(uint64_t(delays[trial]));
      rig.regs().write(ZF_REG_MAINT_CTRL, ((op << ZF_MAINT_CTRL_OP_SHIFT) & ZF_MAINT_CTRL_OP_MASK) |
                                              ZF_MAINT_CTRL_START_MASK);
      if (!rig.wait_maint_idle(100000) || !rig.drain()) return;
    }
    failing = false;
    rig.env->scoreboard.set_hook(nullptr);
    rig.wait_counter(ZF_CNT_LEAKED_SEGMENTS, 1, 20000);
    if (!rig.settle()) return;
    bench.run(200);
    if (follow == Follow::kEvict) {
      std::printf("  trial %zu: Y accepted at cycle %llu, pointer word of way 0 rewritten at +%lld, "
                  "read of X accepted at %+lld from it\n",
                  trial, static_cast<unsigned long long>(accept_cycle),
                  install_cycle ? static_cast<long long>(install_cycle - accept_cycle) : -1LL,
                  read_cycle && install_cycle
                      ? static_cast<long long>(read_cycle) - static_cast<long long>(install_cycle)
                      : 0LL);
      if (trial == 0) {
        context.require(install_cycle != 0, "the install of Y rewrote the pointer word of way 0");
        install_delay = install_cycle ? install_cycle - accept_cycle : 0;
      }
    }
    pointers = nullptr;

    // Check one entry and one count for the one damaged pointer
    const uint32_t evictions = rig.counter(ZF_CNT_EVICTIONS);
    const Reports reports = take_reports(rig, x);
    std::printf("  trial %zu: evictions %u, downstream writes at X %u, kind 3 entries %zu\n", trial,
                evictions, writes_of_x, reports.details.size());
    doubled += reports.details.size() > 1 || reports.uncorrectable > 1 || reports.leaked > 1;
    expect_drop_reports(context, reports, x, {index});
    context.require(writes_of_x == 0, strf("X not written downstream (%u writes seen)", writes_of_x));
    if (follow != Follow::kEvict)
      context.require(reports.write_backs == 0,
                      strf("X dropped without a write-back (%u seen)", reports.write_backs));
    // A read of X that came after the eviction misses and installs X again
    const unsigned tags = tags_holding(context, backdoor, x);
    if (follow == Follow::kEvict)
      context.require(tags <= 1, strf("X held by at most one tag (%u seen)", tags));
    else
      context.require(tags == 0, strf("no tag holds X after the drop (%u seen)", tags));

    // X reads its memory copy and the others their data
    others.insert(others.begin(), x);
    read_back(context, rig, others);
    const std::vector<ErrlogEntry> later = pop_log(rig);
    context.require(later.empty(), strf("no log entry after the drop (%zu seen)", later.size()));
  }
  std::printf("  %zu trials, %u with the pointer logged or counted more than once\n",
              delays.size(), doubled);
  x = ~uint64_t(0);
  rig.finish();
}

}  // namespace

void register_pointer_drop_tests(TestRegistry& registry) {
  registry.add(variant_name("recomp_start_damaged_pointer"),
               backdoor_case([](TestContext& context) { recomp_start_damaged(context, {2}); }), 941);
  registry.add(variant_name("recomp_start_damaged_pointers"),
               backdoor_case([](TestContext& context) { recomp_start_damaged(context, {1, 3}); }),
               942);
  registry.add(variant_name("store_back_damaged_pointer"),
               backdoor_case([](TestContext& context) { store_back_damaged(context, {2}, false); }),
               943);
  registry.add(variant_name("store_back_damaged_pointers"),
               backdoor_case(
                   [](TestContext& context) { store_back_damaged(context, {0, 2}, false); }),
               944);
  registry.add(variant_name("growth_damaged_pointer"),
               backdoor_case([](TestContext& context) { store_back_damaged(context, {2}, true); }),
               948);
  registry.add(variant_name("growth_damaged_pointers"),
               backdoor_case([](TestContext& context) { store_back_damaged(context, {0, 2}, true); }),
               949);
  registry.add(variant_name("read_then_clean_damaged_pointer"),
               backdoor_case([](TestContext& context) { read_then_follow(context, Follow::kClean); }),
               945);
  registry.add(variant_name("read_then_invalidate_damaged_pointer"),
               backdoor_case(
                   [](TestContext& context) { read_then_follow(context, Follow::kInvalidate); }),
               946);
  registry.add(variant_name("read_then_evict_damaged_pointer"),
               backdoor_case([](TestContext& context) { read_then_follow(context, Follow::kEvict); }),
               947);
}

}  // namespace zf::top
