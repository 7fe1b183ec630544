// Directed tests: registers, strobes, ordering and flow control

#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

unsigned sets_log2() {
  unsigned bits = 0;
  while ((1u << bits) < kNumSets) ++bits;
  return bits;
}

ApbHandle apb_wait(TopRig& rig, const ApbHandle& transfer) {
  rig.bench().run_until([&] { return transfer->done; }, SliceRegs::kAccessLimit, "APB transfer");
  return transfer;
}

void check_reg(TopRig& rig, uint16_t offset, uint32_t value, bool slverr = false) {
  bool error = false;
  const uint32_t read = rig.regs().read(offset, &error);
  if (read != value || error != slverr)
    rig.context.errors.fail("top.reg", strf("offset 0x%03x reads 0x%08x (pslverr %d), expected "
                                            "0x%08x (pslverr %d)",
                                            offset, read, int(error), value, int(slverr)));
}

// Every register's reset value, read from the first cycle after reset on
void check_reset_values(TopRig& rig) {
  const uint32_t config = (kVariantU ? ZF_VARIANT_U : ZF_VARIANT_C) |
                          ((sets_log2() - ZF_CONFIG_SETS_LOG2_BIAS) << ZF_CONFIG_SETS_LOG2_SHIFT) |
                          (32u << ZF_CONFIG_MSHRS_SHIFT) | (16u << ZF_CONFIG_REQ_ENTRIES_SHIFT);
  check_reg(rig, ZF_REG_ID, ZF_ID_VALUE);
  check_reg(rig, ZF_REG_CONFIG, config);
  check_reg(rig, ZF_REG_CTRL, ZF_CTRL_RESET);
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  rig.context.require((status & ~ZF_STATUS_INIT_DONE_MASK) == 0,
                      strf("STATUS after reset 0x%08x has only INIT_DONE free", status));
  for (uint16_t offset : {ZF_REG_IRQ_STATUS, ZF_REG_IRQ_ENABLE, ZF_REG_MAINT_CTRL,
                          ZF_REG_MAINT_ADDR_LO, ZF_REG_MAINT_ADDR_HI, ZF_REG_ERRLOG_STATUS,
                          ZF_REG_ERRLOG_INFO, ZF_REG_ERRLOG_ADDR_LO, ZF_REG_ERRLOG_ADDR_HI,
                          ZF_REG_ERRLOG_POP})
    check_reg(rig, offset, 0);
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) check_reg(rig, uint16_t(ZF_CNT_BASE + 4 * i), 0);
  for (uint16_t offset = ZF_REG_SMT_BASE_LO; offset <= ZF_REG_STACK_BASE_HI; offset += 4)
    check_reg(rig, offset, 0, !kVariantU);
}

// Register reset values, the enable sequence and its bounds
void enable_and_reset_values(TestContext& context) {
  TopRig rig(context);
  Bench& bench = rig.bench();
  ApbMaster& apb = rig.env->apb;

  // A read waits from the first cycle out of reset until READY
  bench.reset(8);
  const uint64_t release = bench.cycle();
  rig.master().push(UpRequest::read(3, 0x4000));

  // Reset values, read from the first cycle on
  check_reset_values(rig);

  // Offsets without a register and read-only registers refuse writes
  for (uint16_t offset : {0x018, 0x030, 0x0A0, 0x200, 0xFFC}) check_reg(rig, offset, 0, true);
  for (uint16_t offset : {ZF_REG_ID, ZF_REG_CONFIG, ZF_REG_STATUS, ZF_REG_ERRLOG_STATUS,
                          ZF_CNT_READ_HITS})
    context.require(!rig.regs().write(offset, 0xFFFFFFFF),
                    strf("write to read-only 0x%03x refused", offset));
  check_reg(rig, ZF_REG_ID, ZF_ID_VALUE);
  context.require(!rig.regs().write(ZF_REG_MAINT_CTRL, ZF_MAINT_CTRL_START_MASK),
                  "START with OP 0 refused");

  // INIT_DONE within 4 x NUM_SETS + 256 cycles of reset
  const uint64_t init_bound = release + 4 * kNumSets + 256;
  bool init_done = false;
  bool late = false;
  while (!init_done && !bench.stopped() && bench.cycle() < release + 20000) {
    ApbHandle read = apb_wait(rig, apb.read(ZF_REG_STATUS));
    init_done = read->rdata & ZF_STATUS_INIT_DONE_MASK;
    if (!init_done && !late && read->setup_cycle > init_bound) {
      late = true;
      context.errors.fail("top.init_late",
                          strf("INIT_DONE still 0 in a read set up %llu cycles after reset "
                               "(bound %u)",
                               static_cast<unsigned long long>(read->setup_cycle - release),
                               4 * kNumSets + 256));
    }
  }
  std::printf("  INIT_DONE seen %llu cycles after reset\n",
              static_cast<unsigned long long>(bench.cycle() - release));
  context.require(init_done, "INIT_DONE rises");
  if (!init_done) return;
  context.require(rig.master().accepted() == 0, "no request accepted before ENABLE");

  // Layout, with junk in the SMT region that the first enable must clear
  if (kVariantU) {
    std::vector<uint8_t> junk(rig.layout.smt_bytes(), 0xA7);
    rig.dram().memory().write_bytes(rig.layout.smt_base, junk.data(), unsigned(junk.size()));
    context.require(rig.regs().set_layout(rig.layout), "layout registers written");
    const uint64_t smt_base = rig.regs().read(ZF_REG_SMT_BASE_LO) |
                              uint64_t(rig.regs().read(ZF_REG_SMT_BASE_HI)) << 32;
    const uint64_t smt_size = rig.regs().read(ZF_REG_SMT_SIZE_LO) |
                              uint64_t(rig.regs().read(ZF_REG_SMT_SIZE_HI)) << 32;
    context.require(smt_base == rig.layout.smt_base && smt_size == rig.layout.smt_size,
                    "layout registers read back");
  }

  // ENABLE, then READY within its bound
  ApbHandle enable = apb_wait(
      rig, apb.write(ZF_REG_CTRL, ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK));
  const uint64_t enable_done = bench.cycle();
  context.require(!enable->slverr, "CTRL write accepted");
  context.require(rig.master().accepted() == 0, "no request accepted before the ENABLE write");
  bool ready = false;
  late = false;
  uint64_t last_not_ready = enable_done;
  while (!ready && !bench.stopped() && bench.cycle() < enable_done + 20000 + 40 * (rig.layout.smt_size / 512)) {
    ApbHandle read = apb_wait(rig, apb.read(ZF_REG_STATUS));
    ready = read->rdata & ZF_STATUS_READY_MASK;
    if (!ready) last_not_ready = read->setup_cycle;
    if (!ready && !late && !kVariantU && read->setup_cycle > enable_done + 4) {
      late = true;
      context.errors.fail("top.ready_late",
                          strf("READY still 0 in a read set up %llu cycles after the ENABLE "
                               "write completed (bound 4)",
                               static_cast<unsigned long long>(read->setup_cycle - enable_done)));
    }
  }
  context.require(ready, "READY rises");
  if (!ready) return;
  std::printf("  READY seen %llu cycles after the ENABLE write\n",
              static_cast<unsigned long long>(bench.cycle() - enable_done));
  if (kVariantU) {
    const uint64_t lines = rig.layout.smt_size / 512;
    std::printf("  SMT clear: %llu metadata writes, last response at cycle %llu\n",
                static_cast<unsigned long long>(rig.downstream->meta_writes),
                static_cast<unsigned long long>(rig.downstream->last_meta_b));
    context.require(rig.downstream->meta_writes == lines,
                    strf("SMT clear writes SMT_SIZE / 512 = %llu lines",
                         static_cast<unsigned long long>(lines)));
    context.require(last_not_ready <= rig.downstream->last_meta_b + 16,
                    "READY within 16 cycles of the last SMT clear response");
    uint64_t nonzero = 0;
    for (uint64_t offset = 0; offset < rig.layout.smt_bytes(); ++offset)
      nonzero += rig.dram().memory().read(rig.layout.smt_base + offset) != 0;
    context.require(nonzero == 0, strf("SMT region cleared (%llu bytes nonzero)",
                                       static_cast<unsigned long long>(nonzero)));
  }
  rig.drain();
  context.require(rig.master().reads_done() == 1, "the waiting read is served");

  // Read-write registers, byte strobes and the self-clearing counter clear
  rig.regs().write(ZF_REG_IRQ_ENABLE, ZF_IRQ_ALL_MASK);
  check_reg(rig, ZF_REG_IRQ_ENABLE, ZF_IRQ_ALL_MASK);
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0, 0x2);
  check_reg(rig, ZF_REG_IRQ_ENABLE, ZF_IRQ_ALL_MASK);
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);
  check_reg(rig, ZF_REG_IRQ_ENABLE, 0);
  context.require(rig.counter(ZF_CNT_READ_MISSES) == 1, "one read miss counted");
  rig.regs().clear_counters();
  check_reg(rig, ZF_REG_CTRL, ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK);
  check_reg(rig, ZF_CNT_READ_MISSES, 0);
  if (!kVariantU) check_reg(rig, ZF_REG_HEAP_LIMIT_LO, 0, true);
  rig.finish();
}

// Counters, error log and IRQ_STATUS of a slice that has seen no request;
// returns how many read non-zero
unsigned check_quiet(TopRig& rig, const char* when) {
  unsigned moved = 0;
  auto expect_zero = [&](uint16_t offset, const char* key) {
    const uint32_t value = rig.regs().read(offset);
    if (value == 0) return;
    ++moved;
    std::printf("    0x%03x reads 0x%08x %s\n", offset, value, when);
    rig.context.errors.fail(key, strf("offset 0x%03x reads 0x%08x %s with no request, expected 0",
                                      offset, value, when));
  };

  // Expect empty pools as well, because no block was installed
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i)
    expect_zero(uint16_t(ZF_CNT_BASE + 4 * i), "top.quiet_counter");
  for (uint16_t offset : {ZF_REG_ERRLOG_STATUS, ZF_REG_ERRLOG_INFO, ZF_REG_ERRLOG_ADDR_LO,
                          ZF_REG_ERRLOG_ADDR_HI})
    expect_zero(offset, "top.quiet_errlog");
  expect_zero(ZF_REG_IRQ_STATUS, "top.quiet_irq");
  return moved;
}

// One power-up from random flop and RAM values with the shortest reset
void minimum_reset_power_up(TestContext& context, uint64_t seed) {
  constexpr unsigned kMinimumReset = 4;
  // Cover one array only, so that the variant U SMT clear stays short
  TopRig rig(context, RigOptions().power_up(seed).arrays(1));
  Bench& bench = rig.bench();

  // Read every reset value from the first cycle after the minimum reset
  bench.reset(kMinimumReset);
  check_reset_values(rig);

  // Idle past the INIT_DONE bound with ENABLE at 0
  bench.run(4 * kNumSets + 256);
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  const uint32_t idle_free = ZF_STATUS_BACKGROUND_PAUSED_MASK;
  context.require((status & ~idle_free) == ZF_STATUS_INIT_DONE_MASK,
                  strf("STATUS 0x%08x before ENABLE has INIT_DONE and no other bit but "
                       "BACKGROUND_PAUSED", status));
  unsigned moved = check_quiet(rig, "before ENABLE");

  // Bring the slice up, then idle again
  if (rig.enable()) {
    bench.run(1000);
    const uint32_t ready = rig.regs().read(ZF_REG_STATUS);
    context.require((ready & ~idle_free) == (ZF_STATUS_INIT_DONE_MASK | ZF_STATUS_READY_MASK),
                    strf("STATUS 0x%08x after READY has INIT_DONE, READY and no other bit but "
                         "BACKGROUND_PAUSED", ready));
    moved += check_quiet(rig, "after READY");
  }
  context.require(rig.env->irq.rises() == 0, "irq stays low with IRQ_ENABLE at 0");
  rig.finish();
  std::printf("  power-up seed %llu: %u registers non-zero while idle\n",
              static_cast<unsigned long long>(seed), moved);
}

// Power-ups from several random initial states, each held in reset for exactly
// the 4 cycles that the interface asks for
void minimum_reset_power_ups(TestContext& context) {
  constexpr unsigned kPowerUps = 16;
  std::map<std::string, unsigned> power_ups_by_key;
  unsigned failing = 0;
  for (unsigned index = 0; index < kPowerUps; ++index) {
    const uint64_t seed = context.seed * 1000 + index;
    std::printf("  power-up %u of %u\n", index + 1, kPowerUps);
    const std::map<std::string, unsigned> before = context.errors.by_key();
    minimum_reset_power_up(context, seed);

    // Note the checks that fired in this power-up
    std::string fired;
    for (const auto& [key, count] : context.errors.by_key()) {
      const auto earlier = before.find(key);
      const unsigned added = count - (earlier == before.end() ? 0 : earlier->second);
      if (!added) continue;
      ++power_ups_by_key[key];
      fired += strf(" %s x%u", key.c_str(), added);
    }
    if (!fired.empty()) {
      ++failing;
      std::printf("  power-up seed %llu failed:%s\n", static_cast<unsigned long long>(seed),
                  fired.c_str());
    }
  }

  std::printf("  %u of %u power-ups failed\n", failing, kPowerUps);
  for (const auto& [key, count] : power_ups_by_key)
    std::printf("  %s fired in %u of %u power-ups\n", key.c_str(), count, kPowerUps);
}

// Every strobe pattern class on write misses and raw write hits
void strobe_patterns(TestContext& context) {
  TopRig rig(context);
  if (!rig.start()) return;
  Random random(context.seed);
  std::vector<uint64_t> patterns = {
      ~uint64_t(0),          0,
      1,                     uint64_t(1) << 63,
      0x0101010101010101ull, 0x5555555555555555ull,
      0x00FF00FF00FF00FFull, 0x0F0F0F0F0F0F0F0Full,
      0x00000000FFFFFFFFull, 0xFFFFFFFF00000000ull,
      ~(uint64_t(1) << 37),  0x8000000000000001ull,
      0xFF000000000000FFull, 0x0000FFFFFFFF0000ull};
  for (unsigned i = 0; i < 6; ++i) patterns.push_back(random.next() & random.next());
  const uint64_t miss_base = 0x40000;
  const uint64_t hit_base = 0x80000;
  std::printf("  %zu strobe patterns, INCR and WRAP, miss and hit\n", patterns.size());

  // Write misses, one at a time so the counters are exact
  rig.regs().clear_counters();
  unsigned writes = 0;
  for (size_t i = 0; i < patterns.size(); ++i) {
    const uint64_t block = miss_base + kBlockBytes * i;
    rig.run_one(write_strobed(uint8_t(i), block, random_sector(random), patterns[i]));
    rig.run_one(write_strobed(uint8_t(i), block + 96, random_sector(random), patterns[i],
                              kBurstWrap));
    writes += 2;
  }
  context.require(rig.counter(ZF_CNT_WRITE_MISSES) == patterns.size(),
                  "one write miss per new block");
  context.require(rig.counter(ZF_CNT_WRITE_HITS) == writes - patterns.size(),
                  "second sector of each block hits");

  // Raw write hits on blocks read in first
  for (size_t i = 0; i < patterns.size(); ++i)
    rig.run_one(UpRequest::read(uint8_t(i), hit_base + kBlockBytes * i));
  rig.regs().clear_counters();
  for (size_t i = 0; i < patterns.size(); ++i) {
    const uint64_t block = hit_base + kBlockBytes * i;
    rig.run_one(write_strobed(uint8_t(i), block, random_sector(random), patterns[i]));
    rig.run_one(write_strobed(uint8_t(i), block + 32, random_sector(random), patterns[i],
                              kBurstWrap));
    rig.run_one(write_strobed(uint8_t(i), block + 64, random_sector(random),
                              patterns[patterns.size() - 1 - i]));
  }
  context.require(rig.counter(ZF_CNT_WRITE_HITS) == 3 * patterns.size(), "every write hits");
  context.require(rig.counter(ZF_CNT_WRITE_MISSES) == 0, "no write misses");

  // Read everything back, both beat orders, many in flight
  for (size_t i = 0; i < patterns.size(); ++i)
    for (uint64_t base : {miss_base, hit_base})
      for (unsigned offset : {0u, 32u, 64u, 96u})
        rig.master().push(UpRequest::read(uint8_t(random.below(kIdCount)),
                                          base + kBlockBytes * i + offset,
                                          offset % 64 ? kBurstWrap : kBurstIncr));
  rig.finish();
}

// AR and AW to one sector handshaking together: the read sees the old value
void read_after_write_same_cycle(TestContext& context) {
  TopRig rig(context);
  rig.master().config().ar_gap = rig.master().config().aw_gap = 0.0;
  if (!rig.start()) return;
  Random random(context.seed);
  const AxiPins& up = rig.bench().pins.up;
  unsigned together = 0;
  Watcher watcher([&] {
    if (up.ar.fire() && up.aw.fire() && (up.ar.addr / kBlockBytes) == (up.aw.addr / kBlockBytes))
      ++together;
  });
  rig.bench().attach(watcher);

  // Pairs on few blocks, hits and misses
  constexpr unsigned kPairs = 200;
  for (unsigned i = 0; i < kPairs && !rig.bench().stopped(); ++i) {
    const uint64_t block = 0xC0000 + kBlockBytes * random.below(48);
    const uint64_t sector = block + kSectorBytes * random.below(2);
    const bool wrap = random.chance(0.3);
    const uint64_t addr = wrap ? sector + 32 : sector;
    const uint8_t burst = wrap ? kBurstWrap : kBurstIncr;
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), addr, burst));
    rig.master().push(write_strobed(uint8_t((i * 7) % kIdCount), addr, random_sector(random),
                                    random.chance(0.5) ? ~uint64_t(0) : random.next(), burst));
    rig.bench().run_until([&] { return rig.master().queued() == 0; }, 5000, "pair accepted");
  }
  rig.finish();
  std::printf("  %u of %u pairs handshook AR and AW in one cycle\n", together, kPairs);
  context.require(together >= kPairs / 4, "at least a quarter of the pairs met in one cycle");
  context.require(rig.env->scoreboard.reads_checked() == kPairs, "every read checked");
}

// Same-ID responses in acceptance order across 64 IDs
void per_id_order(TestContext& context) {
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t warm = 0x20000;
  const uint64_t cold = 0x80000;

  // Warm blocks resident
  for (unsigned id = 0; id < kIdCount; ++id)
    rig.master().push(UpRequest::read(uint8_t(id), warm + kBlockBytes * id));
  rig.drain();

  // Per ID: a miss, then a hit that must wait for it; then the same for writes
  for (unsigned id = 0; id < kIdCount; ++id) {
    rig.master().push(UpRequest::read(uint8_t(id), cold + kBlockBytes * id));
    rig.master().push(UpRequest::read(uint8_t(id), warm + kBlockBytes * id + 64));
  }
  rig.drain();
  for (unsigned id = 0; id < kIdCount; ++id) {
    rig.master().push(write_full(uint8_t(id), cold + 0x10000 + kBlockBytes * id,
                                 random_sector(random)));
    rig.master().push(write_full(uint8_t(id), warm + kBlockBytes * id, random_sector(random)));
  }
  rig.drain();

  // Random mix on every ID
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 4 * kArrayBytes;
  traffic.hot_blocks = 512;
  TrafficGenerator generator(context.seed, traffic);
  for (unsigned i = 0; i < 2500; ++i) rig.master().push(generator.next());
  rig.finish();
}

// 64 requests held with responses blocked, and not one more
void sixty_four_in_flight(TestContext& context) {
  RigOptions options;
  options.watchdog = 20000;
  TopRig rig(context, options);
  if (!rig.start()) return;
  Random random(context.seed);
  for (unsigned i = 0; i < 32; ++i) rig.run_one(UpRequest::read(0, 0x8000 + kBlockBytes * i));

  // Hits, misses and writes, more than the table holds
  rig.master().hold_responses(true);
  constexpr unsigned kRequests = 80;
  for (unsigned i = 0; i < kRequests; ++i) {
    const uint8_t id = uint8_t(random.below(kIdCount));
    const uint64_t block = (i % 3 ? 0x8000 : 0xC0000) + kBlockBytes * random.below(32);
    if (random.chance(0.3))
      rig.master().push(write_full(id, block + kSectorBytes * random.below(2),
                                   random_sector(random)));
    else
      rig.master().push(UpRequest::read(id, block + kSectorBytes * random.below(2)));
  }
  rig.bench().run_until([&] { return rig.master().accepted() >= 32 + kHeldLimit; }, 20000,
                        "64 requests accepted");
  rig.bench().run(2000);
  const uint64_t held = rig.master().accepted() - 32;
  std::printf("  %llu requests held with responses blocked\n",
              static_cast<unsigned long long>(held));
  context.require(held == kHeldLimit, "exactly 64 requests accepted while responses wait");
  context.require(rig.env->scoreboard.held() == kHeldLimit, "scoreboard holds 64");
  rig.master().hold_responses(false);
  rig.finish();
  context.require(rig.master().accepted() == 32 + kRequests, "every request accepted");
}

// Every unsupported form gets SLVERR with all its beats and counts nothing
void unsupported_bursts(TestContext& context) {
  TopRig rig(context);
  if (!rig.start()) return;
  Random random(context.seed);
  for (unsigned i = 0; i < 8; ++i) rig.run_one(UpRequest::read(1, 0x6000 + kBlockBytes * i));
  rig.settle();

  // Only unsupported requests: counters must not move
  std::vector<uint32_t> before;
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) before.push_back(rig.counter(uint16_t(ZF_CNT_BASE + 4 * i)));
  std::vector<UpRequest> forms;
  for (unsigned form = 0; form < TrafficGenerator::kUnsupportedForms; ++form)
    for (bool write : {false, true})
      for (uint64_t block : {uint64_t(0x6000), uint64_t(0x500000)})
        forms.push_back(TrafficGenerator::unsupported(form, write, uint8_t(form), block));
  for (bool write : {false, true}) {
    forms.push_back(UpRequest::raw(write, 9, 0x6100, 7, 5, kBurstWrap));
    forms.push_back(UpRequest::raw(write, 9, 0x6100, 0, 5, kBurstFixed));
    forms.push_back(UpRequest::raw(write, 10, 0x6180, 3, 4, kBurstIncr));
    forms.push_back(UpRequest::raw(write, 10, 0x6200, 3, 5, kBurstWrap));
    forms.push_back(UpRequest::raw(write, 11, 0x6210, 1, 5, kBurstIncr));
    forms.push_back(UpRequest::raw(write, 11, 0x6000, 15, 3, kBurstIncr));
  }
  if (kVariantU) {
    forms.push_back(UpRequest::read(12, rig.layout.smt_size));
    forms.push_back(UpRequest::raw(true, 12, rig.layout.smt_size + 0x1000, 1, 5, kBurstIncr));
  }
  for (const UpRequest& request : forms) rig.master().push(request);
  rig.drain();
  rig.bench().run(200);
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) {
    const uint16_t offset = uint16_t(ZF_CNT_BASE + 4 * i);
    const uint32_t after = rig.counter(offset);
    if (after != before[i])
      context.errors.fail("top.unsupported_counted",
                          strf("counter 0x%03x moved from %u to %u", offset, before[i], after));
  }
  context.require(rig.env->scoreboard.unsupported_checked() == forms.size(),
                  "every unsupported request answered");
  context.require(rig.counter(ZF_REG_ERRLOG_STATUS) == 0, "no error log entry");

  // Mixed with supported and exclusive requests on shared IDs
  TrafficConfig traffic;
  traffic.base = 0x6000;
  traffic.bytes = 0x4000;
  traffic.unsupported_share = 0.3;
  traffic.lock_share = 0.3;
  traffic.ids = 8;
  TrafficGenerator generator(context.seed + 1, traffic);
  for (unsigned i = 0; i < 800; ++i) rig.master().push(generator.next());
  rig.finish();
}

// Streams of misses at the full request rate, with the MSHRs kept full: every
// accepted read and write is counted once, as a miss
void miss_counts(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(58, 58).arrays(8).limits(3000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t blocks = 2 * kArrayBytes / kBlockBytes;
  const uint64_t write_base = 4 * kArrayBytes;

  // Variant U fills only blocks that were written
  if (kVariantU) {
    std::vector<uint64_t> stored;
    for (uint64_t i = 0; i < blocks; ++i) stored.push_back(kBlockBytes * i);
    if (!rig.store_raw_blocks(random, stored, 1000000)) return;
  }

  // Reads of sector 0 of distinct blocks
  rig.regs().clear_counters();
  for (uint64_t i = 0; i < blocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), kBlockBytes * i));
  rig.drain(1000000);
  rig.settle(100000);
  const uint32_t read_hits = rig.counter(ZF_CNT_READ_HITS);
  const uint32_t read_misses = rig.counter(ZF_CNT_READ_MISSES);
  std::printf("  %llu reads of distinct blocks: read hits %u, read misses %u\n",
              static_cast<unsigned long long>(blocks), read_hits, read_misses);
  context.require(read_hits == 0 && read_misses == blocks, "every read counted once, as a miss");

  // Full-sector writes of distinct blocks that were never touched
  rig.regs().clear_counters();
  for (uint64_t i = 0; i < blocks; ++i)
    rig.master().push(write_full(uint8_t(i % kIdCount), write_base + kBlockBytes * i,
                                 random_sector(random)));
  rig.drain(1000000);
  rig.settle(100000);
  const uint32_t write_hits = rig.counter(ZF_CNT_WRITE_HITS);
  const uint32_t write_misses = rig.counter(ZF_CNT_WRITE_MISSES);
  std::printf("  %llu writes of distinct blocks: write hits %u, write misses %u\n",
              static_cast<unsigned long long>(blocks), write_hits, write_misses);
  context.require(write_hits == 0 && write_misses == blocks, "every write counted once, as a miss");
  rig.finish();
}

}  // namespace

void register_basic_tests(TestRegistry& registry) {
  registry.add(variant_name("enable_and_reset_values"), enable_and_reset_values, 101);
  registry.add(variant_name("strobe_patterns"), strobe_patterns, 102);
  registry.add(variant_name("read_after_write_same_cycle"), read_after_write_same_cycle, 103);
  registry.add(variant_name("per_id_order"), per_id_order, 104);
  registry.add(variant_name("sixty_four_in_flight"), sixty_four_in_flight, 105);
  registry.add(variant_name("unsupported_bursts"), unsupported_bursts, 106);
  registry.add(variant_name("miss_counts"), miss_counts, 107);
  registry.add(variant_name("minimum_reset_power_ups"), minimum_reset_power_ups, 108);
}

}  // namespace zf::top
