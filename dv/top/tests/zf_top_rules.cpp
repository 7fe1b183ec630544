// Register, enable, maintenance and background-work rules

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

// ENABLE cleared among traffic and set again, with maintenance while it is clear
void enable_toggle(TestContext& context) {
  TopRig rig(context);
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  const uint64_t footprint = kArrayBytes / 2;
  const uint64_t resident = footprint;
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = footprint;
  TrafficGenerator generator(context.seed, traffic);

  // Blocks made resident, one of them dirty
  for (unsigned i = 0; i < 16; ++i) rig.master().push(UpRequest::read(uint8_t(i), resident + kBlockBytes * i));
  rig.drain();
  const uint64_t dirty = resident + 16 * kBlockBytes;
  rig.run_one(write_full(0, dirty, random_sector(random)));

  // Clear ENABLE while requests are offered
  const ApbPins& apb = bench.pins.apb;
  const AxiPins& up = bench.pins.up;
  uint64_t disabled_at = 0;
  std::vector<uint64_t> late_accepts;
  bool watching = false;
  Watcher watcher([&] {
    if (!watching || bench.in_reset()) return;
    if (!disabled_at && apb.psel && apb.penable && apb.pready && apb.pwrite &&
        apb.paddr == ZF_REG_CTRL)
      disabled_at = bench.cycle();
    else if (disabled_at && (up.ar.fire() || up.aw.fire()))
      late_accepts.push_back(bench.cycle());
  });
  bench.attach(watcher);
  for (unsigned i = 0; i < 800; ++i) rig.master().push(generator.next());
  bench.run(random.range(200, 600));
  watching = true;
  const bool cleared = rig.regs().set_enable(false, true);
  context.require(cleared, "CTRL write that clears ENABLE accepted");

  // Let the accepted requests finish, W beats included
  bench.run_until([&] { return rig.env->scoreboard.idle(); }, 200000,
                  "requests accepted before ENABLE was cleared answered");
  watching = false;
  const unsigned waiting = rig.master().queued();
  std::printf("  ENABLE cleared at cycle %llu; %u requests still offered, %zu accepted after\n",
              static_cast<unsigned long long>(disabled_at), waiting, late_accepts.size());
  context.require(disabled_at > 0, "the CTRL write seen at the APB port");
  context.require(late_accepts.empty(),
                  strf("no AR or AW accepted after the write completed (first at cycle %llu)",
                       static_cast<unsigned long long>(late_accepts.empty() ? 0 : late_accepts[0])));
  context.require(waiting > 0, "requests were still offered");
  context.require(!(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_READY_MASK), "READY clear");

  // Maintenance and background work go on while ENABLE is clear
  context.require(rig.maintain(ZF_MAINT_OP_CLEAN, false, dirty, 100000),
                  "a clean by address completes while ENABLE is clear");
  if (!kVariantU) {
    uint64_t first = 0;
    const uint64_t differ = rig.dram().memory().compare_known(rig.expected(), dirty, kBlockBytes, &first);
    context.require(differ == 0, "memory holds the cleaned block");
  }
  context.require(rig.settle(100000), "background work settles while ENABLE is clear");

  // Set again: no initialization, the cache kept its contents
  const uint64_t meta_writes = rig.downstream->meta_writes;
  const uint64_t enable_cycle = bench.cycle();
  context.require(rig.regs().set_enable(true, true), "CTRL write that sets ENABLE accepted");
  const bool ready = rig.regs().wait_status(ZF_STATUS_READY_MASK, 64, "STATUS.READY");
  std::printf("  READY again %llu cycles after the CTRL write began\n",
              static_cast<unsigned long long>(bench.cycle() - enable_cycle));
  context.require(ready, "READY within 64 cycles of the second enable");
  context.require(rig.downstream->meta_writes == meta_writes, "the second enable writes no SMT line");
  rig.drain(400000);
  rig.regs().clear_counters();
  for (unsigned i = 0; i < 16; ++i) rig.master().push(UpRequest::read(uint8_t(i), resident + kBlockBytes * i + 64));
  rig.drain();
  context.require(rig.counter(ZF_CNT_READ_HITS) == 16 && rig.counter(ZF_CNT_READ_MISSES) == 0,
                  "blocks resident before ENABLE was cleared still hit");
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : resident + kBlockBytes * 17);
  rig.finish();
}

struct RecompCounts {
  uint32_t started, committed, aborted, skipped, dropped;
  bool operator==(const RecompCounts& other) const {
    return started == other.started && committed == other.committed &&
           aborted == other.aborted && skipped == other.skipped && dropped == other.dropped;
  }
};

RecompCounts recomp_counts(TopRig& rig) {
  return {rig.counter(ZF_CNT_RECOMP_STARTED), rig.counter(ZF_CNT_RECOMP_COMMITTED),
          rig.counter(ZF_CNT_RECOMP_ABORTED), rig.counter(ZF_CNT_RECOMP_SKIPPED),
          rig.counter(ZF_CNT_RECOMP_DROPPED)};
}

void print_recomp(const char* what, const RecompCounts& counts) {
  std::printf("  %s: started %u, committed %u, aborted %u, skipped %u, dropped %u\n", what,
              counts.started, counts.committed, counts.aborted, counts.skipped, counts.dropped);
}

// COMP_ENABLE cleared: pool changes queue and count nothing until it is set again
void comp_enable_off(TestContext& context) {
  TopRig rig(context, RigOptions().limits(3000000, 20000));
  if (!rig.start()) return;
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  traffic.hot_blocks = 0;
  TrafficGenerator generator(context.seed, traffic);

  // Compressible blocks below SMT_SIZE of variant U, referenced, then misses
  // that tick them out of pool 0
  auto pool_traffic = [&](uint64_t base) {
    rig.push_compressible(base, 64);
    rig.drain();
    for (unsigned i = 0; i < 64; ++i) rig.master().push(UpRequest::read(uint8_t(i), base + kBlockBytes * i));
    rig.drain();
    for (unsigned i = 0; i < 1500; ++i) rig.master().push(generator.next());
    rig.drain(400000);
  };
  pool_traffic(3 * kArrayBytes);
  rig.settle(100000);
  const RecompCounts on = recomp_counts(rig);
  print_recomp("compression on", on);
  context.require(on.started > 0, "recompressions started while COMP_ENABLE is set");

  // Cleared: work in flight ends, then nothing more is started, skipped or dropped
  context.require(rig.regs().set_enable(true, false), "COMP_ENABLE cleared");
  rig.settle(100000);
  const RecompCounts drained = recomp_counts(rig);
  const uint32_t evictions = rig.counter(ZF_CNT_EVICTIONS);
  pool_traffic(3 * kArrayBytes + 0x10000);
  rig.settle(100000);
  const RecompCounts off = recomp_counts(rig);
  print_recomp("compression off", off);
  std::printf("  evictions while off: %u\n", rig.counter(ZF_CNT_EVICTIONS) - evictions);
  context.require(rig.counter(ZF_CNT_EVICTIONS) > evictions, "blocks left the slice while off");
  context.require(off == drained, "no recompression counter moves while COMP_ENABLE is clear");
  context.require(off.started == off.committed + off.aborted, "RECOMP_STARTED = COMMITTED + ABORTED");

  // Set again: recompression resumes
  context.require(rig.regs().set_enable(true, true), "COMP_ENABLE set again");
  pool_traffic(3 * kArrayBytes + 0x20000);
  rig.settle(100000);
  const RecompCounts again = recomp_counts(rig);
  print_recomp("compression on again", again);
  context.require(again.started > off.started, "recompressions start again");
  rig.finish();
}

// A burst of misses that leaves ticks queued, the pause after it and the
// resume at the next handshake
void pause_resume_ticks(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(58, 58).limits(2000000, 20000));
  if (!rig.start()) return;
  Bench& bench = rig.bench();
  constexpr unsigned kMisses = 1024;
  const uint64_t base = 2 * kArrayBytes;

  // Burst of read misses at the full request rate
  rig.regs().clear_counters();
  for (unsigned i = 0; i < kMisses; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), base + kBlockBytes * i));
  rig.drain(400000);
  const uint64_t last_response = bench.cycle();

  // From idle cycle 64 nothing toggles and no macro is enabled
  bench.run(64);
  const std::vector<uint8_t> reference = design_state(*rig.top);
  const Activity before = activity();
  uint64_t changed_cycles = 0;
  for (unsigned cycle = 64; cycle < 256 && !bench.stopped(); ++cycle) {
    bench.step();
    changed_cycles += design_state(*rig.top) != reference;
  }
  const Activity after = activity();
  std::printf("  idle cycles 64 to 256 after the last response at cycle %llu: %llu macro "
              "enables, %llu gate-open cycles, %llu cycles with a state change\n",
              static_cast<unsigned long long>(last_response),
              static_cast<unsigned long long>(after.macro_enables - before.macro_enables),
              static_cast<unsigned long long>(after.gate_open_cycles - before.gate_open_cycles),
              static_cast<unsigned long long>(changed_cycles));
  context.require(after.macro_enables == before.macro_enables, "no macro enabled while idle");
  context.require(after.gate_open_cycles == before.gate_open_cycles, "no clock gate open while idle");
  context.require(changed_cycles == 0, "no flop toggles while idle");

  // Paused, and nothing moves over a long quiet stretch
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  context.require(status & ZF_STATUS_BACKGROUND_PAUSED_MASK, "BACKGROUND_PAUSED set when idle");
  std::array<uint32_t, 4> pools{};
  for (unsigned pool = 0; pool < 4; ++pool)
    pools[pool] = rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool)));
  const RecompCounts paused = recomp_counts(rig);
  std::printf("  paused: pools %u %u %u %u, tick backlog counted %u\n", pools[0], pools[1],
              pools[2], pools[3], rig.counter(ZF_CNT_TICK_BACKLOG));
  bench.run(2000);
  for (unsigned pool = 0; pool < 4; ++pool)
    context.require(rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool))) == pools[pool],
                    strf("pool %u unchanged while paused", pool));
  context.require(recomp_counts(rig) == paused, "no recompression while paused");
  context.require(paused.started == paused.committed + paused.aborted,
                  "RECOMP_STARTED = COMMITTED + ABORTED while paused");

  // A hit resumes the work at its handshake, and the slice pauses again after it
  const AxiPins& up = bench.pins.up;
  bool accepted = false;
  Watcher watcher([&] { accepted = accepted || (!bench.in_reset() && up.ar.fire()); });
  bench.attach(watcher);
  rig.master().push(UpRequest::read(0, base + 64));
  bench.run_until([&] { return accepted; }, 1000, "read accepted");
  const uint32_t resumed = rig.regs().read(ZF_REG_STATUS);
  context.require(!(resumed & ZF_STATUS_BACKGROUND_PAUSED_MASK),
                  "BACKGROUND_PAUSED clear right after an AR handshake");
  rig.drain();
  context.require(rig.settle(100000), "pauses again after the hit");
  rig.finish();
}

// Write-backs wait for heap while fills, hits and other write-backs go on,
// then the limit is raised in halves after one lowering write is refused
void u_heap_raise_fills_go_on(TestContext& context) {
  TopRig rig(context, RigOptions().limits(2000000, 20000));
  const uint64_t full_limit = rig.layout.heap_limit;
  // One 4 KiB page of heap: 32 raw blocks fill it exactly
  rig.layout.heap_limit = rig.layout.heap_base + 4096;
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  std::vector<uint64_t> stored;
  for (unsigned i = 0; i < 32; ++i) stored.push_back(kBlockBytes * 3 * i);
  if (!rig.store_raw_blocks(random, stored, 400000)) return;
  context.require(!(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_HEAP_WAIT_MASK),
                  "32 raw blocks fit the page of heap");

  // A new raw block cleaned by address needs a run that is not there
  const uint64_t waiting_block = 0x40000;
  rig.run_one(write_full(1, waiting_block, random_sector(random)));
  rig.run_one(write_full(1, waiting_block + 64, random_sector(random)));
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN, false, waiting_block, 0), "START accepted");
  context.require(rig.regs().wait_status(ZF_STATUS_HEAP_WAIT_MASK, 100000, "STATUS.HEAP_WAIT"),
                  "HEAP_WAIT set");
  ErrlogEntry entry;
  context.require(rig.regs().pop_errlog(&entry) && entry.kind == ZF_ERR_HEAP_EXHAUSTED &&
                      entry.addr == waiting_block,
                  "kind 7 logged with the block address");
  context.require(rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS) == 1, "one exhaustion event");

  // Fills of stored blocks, fills of blocks never written, hits and writes
  for (unsigned i = 0; i < 32; ++i) {
    rig.master().push(UpRequest::read(uint8_t(i), stored[i] + 64));
    rig.master().push(UpRequest::read(uint8_t(32 + i), 0x80000 + kBlockBytes * i));
    rig.master().push(write_full(uint8_t(i), 0xC0000 + kBlockBytes * i, random_sector(random)));
  }
  rig.drain(200000);
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  std::printf("  96 requests answered at cycle %llu, STATUS 0x%x\n",
              static_cast<unsigned long long>(bench.cycle()), status);
  context.require(status & ZF_STATUS_HEAP_WAIT_MASK, "HEAP_WAIT still set after the requests");
  context.require(status & ZF_STATUS_MAINT_BUSY_MASK, "the clean still waits for its run");

  // Write the low half, then a high half that would lower the limit
  const uint64_t old_limit = rig.layout.heap_limit;
  auto limit_in_use = [&] {
    return uint64_t(rig.regs().read(ZF_REG_HEAP_LIMIT_LO)) |
           (uint64_t(rig.regs().read(ZF_REG_HEAP_LIMIT_HI) & ZF_LAYOUT_HI_MASK) << 32);
  };
  context.require(rig.regs().write(ZF_REG_HEAP_LIMIT_LO, uint32_t(full_limit) & ZF_LAYOUT_LO_MASK),
                  "HEAP_LIMIT_LO written while enabled");
  context.require(limit_in_use() == old_limit, "the low half is held until the high half");
  const uint32_t lower_high = uint32_t(old_limit >> 32) - 1;
  context.require(!rig.regs().write(ZF_REG_HEAP_LIMIT_HI, lower_high),
                  "a high half that lowers the limit is refused");
  context.require(limit_in_use() == old_limit, "the refused write leaves the limit");
  context.require(!rig.regs().write(ZF_REG_SMT_BASE_LO, 0), "SMT_BASE refused while enabled");
  bench.run(500);
  context.require(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_HEAP_WAIT_MASK,
                  "HEAP_WAIT still set before the raise");

  // The raise lets the write-back go
  context.require(rig.regs().write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI, full_limit),
                  "limit raised");
  context.require(limit_in_use() == full_limit, "the raised limit reads back");
  context.require(rig.wait_maint_idle(100000), "the clean finishes after the raise");
  context.require(!(rig.regs().read(ZF_REG_STATUS) & ZF_STATUS_HEAP_WAIT_MASK), "HEAP_WAIT clear");
  context.require(rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS) == 1, "no second exhaustion event");
  rig.checkpoint(0, 0x100000);
  rig.finish();
}

// APB rules: refused START before INIT_DONE, ignored address bits, byte
// strobes on trigger bits, MAINT_CTRL fields and occupancies across a clear
void register_rules(TestContext& context) {
  TopRig rig(context, RigOptions().latency(150, 200));
  Bench& bench = rig.bench();
  bench.reset(8);
  bool error = false;
  const bool refused = !rig.regs().write(ZF_REG_MAINT_CTRL, ZF_MAINT_CTRL_START_MASK | ZF_MAINT_OP_CLEAN);
  const uint32_t early_status = rig.regs().read(ZF_REG_STATUS);
  context.require(!(early_status & ZF_STATUS_INIT_DONE_MASK), "INIT_DONE still 0 early after reset");
  context.require(refused, "START refused while INIT_DONE is 0");
  context.require(!(early_status & ZF_STATUS_MAINT_BUSY_MASK), "no operation started before INIT_DONE");
  if (!rig.enable()) return;
  Random random(context.seed);

  // Address bits [1:0] are ignored
  for (uint16_t low = 1; low < 4; ++low) {
    const uint32_t id = rig.regs().read(uint16_t(ZF_REG_ID + low), &error);
    context.require(id == ZF_ID_VALUE && !error, strf("ID read at offset %u", low));
  }
  context.require(rig.regs().write(uint16_t(ZF_REG_IRQ_ENABLE + 3), ZF_IRQ_MAINT_DONE_MASK),
                  "write with address bits [1:0] set accepted");
  context.require(rig.regs().read(ZF_REG_IRQ_ENABLE) == ZF_IRQ_MAINT_DONE_MASK,
                  "it reaches the whole register");
  rig.regs().write(ZF_REG_IRQ_ENABLE, 0);

  // COUNTER_CLEAR only with the strobe of its byte
  for (unsigned i = 0; i < 32; ++i) rig.master().push(UpRequest::read(uint8_t(i), 0x10000 + kBlockBytes * i));
  rig.drain();
  rig.settle(100000);
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t ctrl = ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK;
  rig.regs().write(ZF_REG_CTRL, ctrl | ZF_CTRL_COUNTER_CLEAR_MASK, 0x1);
  context.require(rig.counter(ZF_CNT_READ_MISSES) == misses && misses == 32,
                  "COUNTER_CLEAR with its byte strobe low clears nothing");
  std::array<uint32_t, 4> pools{};
  for (unsigned pool = 0; pool < 4; ++pool)
    pools[pool] = rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool)));
  rig.regs().write(ZF_REG_CTRL, ZF_CTRL_COUNTER_CLEAR_MASK, 0x2);
  context.require(rig.counter(ZF_CNT_READ_MISSES) == 0, "COUNTER_CLEAR with its strobe clears");
  context.require(rig.regs().read(ZF_REG_CTRL) == ctrl,
                  "CTRL keeps ENABLE and COMP_ENABLE and reads COUNTER_CLEAR as 0");
  for (unsigned pool = 0; pool < 4; ++pool)
    context.require(rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool))) == pools[pool],
                    strf("pool %u occupancy not cleared", pool));
  context.require(pools[0] + pools[1] + pools[2] + pools[3] == 32, "the 32 blocks are in the pools");

  // MAINT_ADDR fields
  rig.regs().write(ZF_REG_MAINT_ADDR_LO, 0xFFFFFFFF);
  rig.regs().write(ZF_REG_MAINT_ADDR_HI, 0xFFFFFFFF);
  context.require(rig.regs().read(ZF_REG_MAINT_ADDR_LO) == ZF_MAINT_ADDR_LO_MASK,
                  "MAINT_ADDR_LO bits [6:0] read 0");
  context.require(rig.regs().read(ZF_REG_MAINT_ADDR_HI) == ZF_MAINT_ADDR_HI_MASK,
                  "MAINT_ADDR_HI holds bits [15:0]");

  // MAINT_CTRL fields, and START reading MAINT_BUSY
  rig.regs().write(ZF_REG_MAINT_CTRL, ZF_MAINT_OP_INVALIDATE);
  context.require(rig.regs().read(ZF_REG_MAINT_CTRL) == ZF_MAINT_OP_INVALIDATE,
                  "OP reads back without START");
  const uint64_t block = 0x10000;
  rig.run_one(write_full(1, block, random_sector(random)));
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN, false, block, 0), "START accepted");
  const uint32_t busy_ctrl = rig.regs().read(ZF_REG_MAINT_CTRL);
  context.require(busy_ctrl == (ZF_MAINT_CTRL_START_MASK | ZF_MAINT_OP_CLEAN),
                  strf("MAINT_CTRL reads 0x%08x while the clean waits for its write-back", busy_ctrl));
  context.require(!rig.regs().write(ZF_REG_MAINT_CTRL, ZF_MAINT_OP_INVALIDATE),
                  "MAINT_CTRL write refused while busy");
  context.require(!rig.regs().write(ZF_REG_MAINT_ADDR_HI, 0), "MAINT_ADDR_HI write refused while busy");
  rig.wait_maint_idle(100000);
  context.require(rig.regs().read(ZF_REG_MAINT_CTRL) == ZF_MAINT_OP_CLEAN,
                  "MAINT_CTRL keeps OP and reads START as 0 when done");
  context.require(rig.regs().read(ZF_REG_MAINT_ADDR_LO) == (block & ZF_MAINT_ADDR_LO_MASK) &&
                      rig.regs().read(ZF_REG_MAINT_ADDR_HI) == 0,
                  "MAINT_ADDR unchanged by the refused write");
  context.require(rig.regs().irq_status() == ZF_IRQ_MAINT_DONE_MASK, "MAINT_DONE raised alone");
  rig.finish();
}

// Clean and clean-invalidate, by address and whole slice, started at random
// points of random traffic on a small footprint, then memory compared
void random_maintenance(TestContext& context) {
  TopRig rig(context, RigOptions().latency(20, 200).limits(4000000, 20000));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 64 * 1024;
  traffic.write_share = 0.5;
  TrafficGenerator generator(context.seed, traffic);
  constexpr unsigned kOperations = 48;
  unsigned whole = 0;

  for (unsigned op_index = 0; op_index < kOperations && rig.ok(); ++op_index) {
    for (unsigned i = 0; i < 150; ++i) rig.master().push(generator.next());
    bench.run(random.range(20, 400));
    const unsigned op = random.chance(0.5) ? ZF_MAINT_OP_CLEAN : ZF_MAINT_OP_CLEAN_INVALIDATE;
    const bool whole_slice = random.below(8) == 0;
    const uint64_t block = kBlockBytes * random.below(traffic.bytes / kBlockBytes);
    whole += whole_slice;
    context.require(rig.regs().maintain(op, whole_slice, block, 0),
                    strf("START of operation %u accepted", op_index));
    context.require(rig.wait_maint_idle(400000), strf("operation %u completes", op_index));
  }
  std::printf("  %u operations, %u of them whole-slice, among %llu requests\n", kOperations,
              whole, static_cast<unsigned long long>(rig.master().accepted()));
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : traffic.bytes);
  rig.finish();
}

// Writes whose strobes are all low: a hit marks the block dirty, and a miss
// allocates the block
void zero_strobe_writes(TestContext& context) {
  TopRig rig(context, RigOptions().latency(60, 120));
  if (!rig.start()) return;
  Random random(context.seed);
  const uint64_t resident = 0x24000;
  const uint64_t missing = 0x28000;
  rig.run_one(UpRequest::read(1, resident));
  rig.settle(100000);
  rig.regs().clear_counters();

  // A clean by address of the clean block writes nothing back
  rig.maintain(ZF_MAINT_OP_CLEAN, false, resident, 100000);
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) == 0, "a clean block is not written back");

  // No strobe: the hit makes it dirty, so the next clean writes it back
  rig.run_one(write_strobed(2, resident + kSectorBytes, random_sector(random), 0));
  context.require(rig.counter(ZF_CNT_WRITE_HITS) == 1, "the write hits");
  rig.maintain(ZF_MAINT_OP_CLEAN, false, resident, 100000);
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) == 1,
                  strf("the block written with no strobe is written back (%u)",
                       rig.counter(ZF_CNT_WRITE_BACKS)));

  // No strobe on a miss: the block is allocated, then both sectors hit
  rig.run_one(write_strobed(3, missing, random_sector(random), 0));
  rig.run_one(UpRequest::read(3, missing));
  rig.run_one(UpRequest::read(3, missing + kSectorBytes));
  context.require(rig.counter(ZF_CNT_WRITE_MISSES) == 1 && rig.counter(ZF_CNT_READ_HITS) == 2,
                  "the write miss allocates the block");
  rig.maintain(ZF_MAINT_OP_CLEAN, false, missing, 100000);
  context.require(rig.counter(ZF_CNT_WRITE_BACKS) == 2, "and marks it dirty");
  rig.checkpoint(0, kVariantU ? rig.layout.smt_size : 0x30000);
  rig.finish();
}

// Requests that merge into an open fill count as misses: per block a read of
// each sector and a write, all accepted while its fill is on its way
void merge_counts(TestContext& context) {
  TopRig rig(context, RigOptions().steady().latency(250, 250));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  constexpr unsigned kBlocks = 16;
  rig.regs().clear_counters();
  const uint64_t downstream_reads = rig.dram().bytes_read();
  for (unsigned i = 0; i < kBlocks; ++i) {
    const uint64_t block = 0x40000 + kBlockBytes * 5 * i;
    rig.master().push(UpRequest::read(uint8_t(i), block));
    rig.master().push(UpRequest::read(uint8_t(16 + i), block + kSectorBytes));
    rig.master().push(write_full(uint8_t(32 + i), block + kSectorBytes, random_sector(random)));
  }
  const uint64_t start = bench.cycle();
  bench.run_until([&] { return rig.master().accepted() >= 3 * kBlocks; }, 1000, "every request accepted");
  std::printf("  %u requests accepted in %llu cycles, fills answer after 250\n", 3 * kBlocks,
              static_cast<unsigned long long>(bench.cycle() - start));
  rig.drain();
  rig.settle(100000);
  const uint32_t read_hits = rig.counter(ZF_CNT_READ_HITS);
  const uint32_t read_misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t write_hits = rig.counter(ZF_CNT_WRITE_HITS);
  const uint32_t write_misses = rig.counter(ZF_CNT_WRITE_MISSES);
  std::printf("  read hits %u, read misses %u, write hits %u, write misses %u; %llu DRAM read bytes\n",
              read_hits, read_misses, write_hits, write_misses,
              static_cast<unsigned long long>(rig.dram().bytes_read() - downstream_reads));
  context.require(read_misses == 2 * kBlocks && read_hits == 0,
                  "every read that opened or merged into a fill counted as a read miss");
  context.require(write_misses == kBlocks && write_hits == 0,
                  "every write merged into a fill counted as a write miss");
  rig.finish();
}

// A raise that leaves the first waiting write-back still without a run is a
// new exhaustion event
void u_heap_raise_short(TestContext& context) {
  TopRig rig(context, RigOptions().limits(3000000, 20000));
  const uint64_t full_limit = rig.layout.heap_limit;
  rig.layout.heap_limit = rig.layout.heap_base + 4096;
  if (!rig.start()) return;
  Random random(context.seed);

  // One page of heap holds the runs of 32 raw blocks
  std::vector<uint64_t> stored;
  for (unsigned i = 0; i < 32; ++i) stored.push_back(kBlockBytes * i);
  if (!rig.store_raw_blocks(random, stored, 400000)) return;

  // 33 more raw blocks, cleaned as a whole, wait for heap
  for (unsigned i = 0; i < 33; ++i) {
    const uint64_t block = 0x20000 + kBlockBytes * i;
    rig.master().push(write_full(uint8_t(i), block, random_sector(random)));
    rig.master().push(write_full(uint8_t(i), block + kSectorBytes, random_sector(random)));
  }
  rig.drain();
  context.require(rig.regs().maintain(ZF_MAINT_OP_CLEAN, true, 0, 0), "START accepted");
  context.require(rig.regs().wait_status(ZF_STATUS_HEAP_WAIT_MASK, 100000, "STATUS.HEAP_WAIT"),
                  "HEAP_WAIT set");
  rig.bench().run(2000);
  const uint32_t first_events = rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS);
  ErrlogEntry entry;
  unsigned kind7 = 0;
  while (rig.regs().pop_errlog(&entry)) kind7 += entry.kind == ZF_ERR_HEAP_EXHAUSTED;
  std::printf("  before the raise: %u exhaustion events, %u entries of kind 7\n", first_events, kind7);
  context.require(first_events == 1 && kind7 == 1, "one exhaustion event while the queue waits");
  rig.regs().clear_irq(ZF_IRQ_HEAP_EXHAUSTED_MASK);

  // Raise by one page, which 32 of them take
  context.require(rig.regs().write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI,
                                        rig.layout.heap_base + 8192),
                  "limit raised by one page");
  rig.bench().run(20000);
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  const uint32_t events = rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS);
  kind7 = 0;
  while (rig.regs().pop_errlog(&entry)) kind7 += entry.kind == ZF_ERR_HEAP_EXHAUSTED;
  std::printf("  after one page: STATUS 0x%x, %u exhaustion events, %u new entries of kind 7\n",
              status, events, kind7);
  context.require((status & ZF_STATUS_HEAP_WAIT_MASK) && (status & ZF_STATUS_MAINT_BUSY_MASK),
                  "the 33rd write-back still waits");
  context.require(events == 2 && kind7 == 1, "the short raise is a second exhaustion event");
  context.require(rig.regs().irq_status() & ZF_IRQ_HEAP_EXHAUSTED_MASK, "HEAP_EXHAUSTED raised again");

  // The full raise finishes the clean
  rig.regs().write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI, full_limit);
  context.require(rig.wait_maint_idle(400000), "the clean finishes after the full raise");
  context.require(rig.counter(ZF_CNT_HEAP_EXHAUSTION_EVENTS) == 2, "no third event");
  rig.compare_memory(0, 0x40000);
  rig.finish();
}

// A reset after traffic, errors and maintenance returns every register,
// counter, occupancy and the error log to its reset value
void reset_clears_state(TestContext& context) {
  TopRig rig(context, RigOptions().latency(40, 120));
  if (!rig.start()) return;
  Random random(context.seed);
  Bench& bench = rig.bench();
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  TrafficGenerator generator(context.seed, traffic);

  // Traffic, a failed fill, a clean and every interrupt enabled
  for (unsigned i = 0; i < 1500; ++i) rig.master().push(generator.next());
  rig.drain(400000);
  const uint64_t failing_block = 3 * kArrayBytes;
  DramErrorRule rule;
  rule.base = kVariantU ? smt_line_address(rig.layout, failing_block) : failing_block;
  rule.bytes = kVariantU ? kBeatBytes : kBlockBytes;
  rule.writes = false;
  rule.count = 1;
  rig.dram().add_error(rule);
  bool failing = true;
  fail_block_while(rig, failing_block, failing);
  rig.run_one(UpRequest::read(1, failing_block));
  failing = false;
  rig.env->scoreboard.set_hook(nullptr);
  rig.maintain(ZF_MAINT_OP_CLEAN, false, kBlockBytes * 9, 100000);
  rig.regs().write(ZF_REG_IRQ_ENABLE, ZF_IRQ_ALL_MASK);
  rig.regs().write(ZF_REG_MAINT_CTRL, ZF_MAINT_OP_INVALIDATE);
  bench.run(10);
  unsigned pooled = 0;
  for (unsigned pool = 0; pool < 4; ++pool) pooled += rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool)));
  std::printf("  before the reset: %u blocks in the pools, %u read misses, ERRLOG_STATUS 0x%x, "
              "IRQ_STATUS 0x%x, irq %d\n",
              pooled, rig.counter(ZF_CNT_READ_MISSES), rig.counter(ZF_REG_ERRLOG_STATUS),
              rig.regs().irq_status(), int(rig.env->irq.level()));
  context.require(pooled > 0 && rig.counter(ZF_REG_ERRLOG_STATUS) != 0 && rig.env->irq.level(),
                  "state to clear before the reset");

  // Reset, and every register read before INIT_DONE
  bench.assert_reset();
  bench.run(8);
  rig.env->reset_expected();
  bench.release_reset();
  context.require(!rig.env->irq.level(), "irq low after the reset");
  std::vector<std::pair<uint16_t, uint32_t>> expected = {
      {ZF_REG_CTRL, ZF_CTRL_RESET},       {ZF_REG_IRQ_STATUS, 0},     {ZF_REG_IRQ_ENABLE, 0},
      {ZF_REG_MAINT_CTRL, 0},             {ZF_REG_MAINT_ADDR_LO, 0},  {ZF_REG_MAINT_ADDR_HI, 0},
      {ZF_REG_ERRLOG_STATUS, 0},          {ZF_REG_ERRLOG_INFO, 0},    {ZF_REG_ERRLOG_ADDR_LO, 0},
      {ZF_REG_ERRLOG_ADDR_HI, 0}};
  if (kVariantU)
    for (uint16_t offset = ZF_REG_SMT_BASE_LO; offset <= ZF_REG_STACK_BASE_HI; offset += 4)
      expected.push_back({offset, 0});
  for (unsigned i = 0; i < ZF_CNT_COUNT; ++i) expected.push_back({uint16_t(ZF_CNT_BASE + 4 * i), 0});
  unsigned wrong = 0;
  for (const auto& [offset, value] : expected) {
    const uint32_t read = rig.regs().read(offset);
    if (read == value) continue;
    ++wrong;
    context.errors.fail("top.reset_value", strf("offset 0x%03x reads 0x%08x after the reset, "
                                                "expected 0x%08x", offset, read, value));
  }
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  // INIT_DONE and BACKGROUND_PAUSED follow the idle slice by then
  const uint32_t settled = ZF_STATUS_INIT_DONE_MASK | ZF_STATUS_BACKGROUND_PAUSED_MASK;
  context.require((status & ~settled) == 0,
                  strf("STATUS 0x%x after the reset has no READY, MAINT_BUSY or HEAP_WAIT", status));
  std::printf("  %zu registers read after the reset, %u wrong\n", expected.size() + 1, wrong);

  // Up again: the first requests miss and read the memory copy
  rig.enable();
  for (unsigned i = 0; i < 16; ++i) rig.master().push(UpRequest::read(uint8_t(i), kBlockBytes * i));
  rig.drain();
  context.require(rig.counter(ZF_CNT_READ_HITS) == 0 && rig.counter(ZF_CNT_READ_MISSES) == 16,
                  "reads after the reset miss");
  rig.finish();
}

}  // namespace

void register_rule_tests(TestRegistry& registry) {
  registry.add(variant_name("enable_toggle"), enable_toggle, 803);
  registry.add(variant_name("comp_enable_off"), comp_enable_off, 804);
  registry.add(variant_name("pause_resume_ticks"), pause_resume_ticks, 805);
  registry.add(variant_name("register_rules"), register_rules, 806);
  registry.add(variant_name("random_maintenance"), random_maintenance, 809);
  registry.add(variant_name("zero_strobe_writes"), zero_strobe_writes, 810);
  registry.add(variant_name("merge_counts"), merge_counts, 811);
  registry.add(variant_name("reset_clears_state"), reset_clears_state, 814);
  if (kVariantU) registry.add("u_heap_raise_fills_go_on", u_heap_raise_fills_go_on, 807);
  if (kVariantU) registry.add("u_heap_raise_short", u_heap_raise_short, 813);
}

}  // namespace zf::top
