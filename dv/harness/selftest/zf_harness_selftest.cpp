// Harness self-test

#include <cstdio>
#include <cstring>
#include <functional>
#include <vector>

#include "zf_harness.h"
#include "zf_selftest_standins.h"
#include "zf_slice_regs.h"

namespace zf::selftest {

void register_verilated_tests(TestRegistry& registry);

namespace {

constexpr uint64_t kRegion = 0x40000;
constexpr uint64_t kRegionBytes = 64 * 1024;
constexpr uint64_t kDrainLimit = 400000;

// Upstream rig: master, scoreboard and checker against the memory stand-in

struct LoopbackRig {
  LoopbackRig(TestContext& context, const SlaveConfig& slave_config,
              const UpMasterConfig& master_config = {})
      : bench(context.errors),
        expected(hash_fill(context.seed)),
        slave(bench, bench.pins.up, mix64(context.seed + 1), hash_fill(context.seed), slave_config),
        master(bench, bench.pins.up, mix64(context.seed + 2), master_config),
        scoreboard(bench, bench.pins.up, expected),
        checker(bench, bench.pins.up, "up", AxiProtocolChecker::ResetSide::kSlave) {
    bench.attach(master);
    bench.attach(slave);
    bench.attach(scoreboard);
    bench.attach(checker);
    bench.watchdog.set_limit(2000);
    bench.watchdog.set_outstanding([this] { return scoreboard.held(); });
    bench.reset(8);
  }

  void push_traffic(const TrafficConfig& config, unsigned count, uint64_t seed) {
    TrafficGenerator generator(seed, config);
    for (unsigned i = 0; i < count; ++i) master.push(generator.next());
  }

  bool drain(uint64_t limit = kDrainLimit) {
    const bool done =
        bench.run_until([this] { return master.idle(); }, limit, "all requests answered");
    scoreboard.finish();
    return done;
  }

  Bench bench;
  FlatMemory expected;
  SelftestMemorySlave slave;
  UpstreamMaster master;
  UpstreamScoreboard scoreboard;
  AxiProtocolChecker checker;
};

TrafficConfig region_traffic() {
  TrafficConfig config;
  config.base = kRegion;
  config.bytes = kRegionBytes;
  return config;
}

void require_same_memory(TestContext& context, LoopbackRig& rig) {
  uint64_t first = 0;
  const uint64_t differ =
      rig.slave.memory.compare_known(rig.expected, kRegion, kRegionBytes, &first);
  context.require(differ == 0, strf("scoreboard memory differs from the stand-in in %llu bytes, "
                                    "first 0x%llx",
                                    static_cast<unsigned long long>(differ),
                                    static_cast<unsigned long long>(first)));
}

void loopback_random(TestContext& context) {
  SlaveConfig slave;
  slave.latency_max = 40;
  LoopbackRig rig(context, slave);
  rig.push_traffic(region_traffic(), 20000, context.seed);
  context.require(rig.drain(), "traffic drained");
  std::printf("  %llu reads, %llu writes, %llu unsupported checked in %llu cycles\n",
              static_cast<unsigned long long>(rig.scoreboard.reads_checked()),
              static_cast<unsigned long long>(rig.scoreboard.writes_checked()),
              static_cast<unsigned long long>(rig.scoreboard.unsupported_checked()),
              static_cast<unsigned long long>(rig.bench.cycle()));
  context.require(rig.scoreboard.reads_checked() > 9000, "over 9000 reads checked");
  context.require(rig.scoreboard.writes_checked() > 9000, "over 9000 writes checked");
  context.require(rig.scoreboard.unsupported_checked() > 200, "over 200 unsupported checked");
  require_same_memory(context, rig);
}

void loopback_hot_blocks(TestContext& context) {
  SlaveConfig slave;
  UpMasterConfig master;
  master.w_gap = 0.6;
  LoopbackRig rig(context, slave, master);
  TrafficConfig traffic = region_traffic();
  traffic.hot_blocks = 6;
  traffic.ids = 8;
  rig.push_traffic(traffic, 10000, context.seed);
  context.require(rig.drain(), "traffic drained");
  std::printf("  %llu reads accepted before older write data\n",
              static_cast<unsigned long long>(rig.scoreboard.reads_waited()));
  context.require(rig.scoreboard.reads_waited() > 200, "reads met writes without data");
  require_same_memory(context, rig);
}

void loopback_same_cycle(TestContext& context, Fault fault) {
  SlaveConfig slave;
  slave.arready = slave.awready = slave.wready = 1.0;
  slave.fault = fault;
  UpMasterConfig master;
  master.ar_gap = master.aw_gap = master.w_gap = 0.0;
  LoopbackRig rig(context, slave, master);

  // Read and write of one sector shown together, one pair at a time
  Random random(context.seed);
  unsigned together = 0;
  uint64_t read_accept = 0;
  uint64_t write_accept = 0;
  rig.master.on_complete = [&](const UpCompletion& done) {
    (done.request.write ? write_accept : read_accept) = done.accept_cycle;
  };
  for (unsigned i = 0; i < 50; ++i) {
    const uint64_t sector = kRegion + kSectorBytes * random.below(kRegionBytes / kSectorBytes);
    uint8_t data[kSectorBytes];
    for (uint8_t& byte : data) byte = uint8_t(random.next());
    rig.master.push(UpRequest::read(1, sector));
    rig.master.push(UpRequest::write_sector(2, sector, data, ~uint64_t(0)));
    rig.bench.run_until([&] { return rig.master.idle(); }, 2000, "pair answered");
    if (read_accept == write_accept) ++together;
  }
  rig.scoreboard.finish();
  std::printf("  %u of 50 pairs accepted in one cycle\n", together);
  context.require(together == 50, "every pair accepted in one cycle");
}

void loopback_same_cycle_ar_aw(TestContext& context) { loopback_same_cycle(context, Fault::kNone); }

void loopback_backpressure_hold(TestContext& context) {
  SlaveConfig slave;
  LoopbackRig rig(context, slave);
  rig.master.hold_responses(true);
  for (unsigned i = 0; i < 80; ++i)
    rig.master.push(UpRequest::read(uint8_t(i % kIdCount), kRegion + kSectorBytes * i));
  rig.bench.run(3000);
  std::printf("  %u held with responses refused\n", rig.scoreboard.held());
  context.require(rig.scoreboard.held() == kHeldLimit, "64 requests held");
  rig.master.hold_responses(false);
  context.require(rig.drain(), "traffic drained");
}

void loopback_reset_midtraffic(TestContext& context) {
  SlaveConfig slave;
  LoopbackRig rig(context, slave);
  rig.push_traffic(region_traffic(), 1000, context.seed);
  rig.bench.run(600);
  context.require(rig.scoreboard.held() > 0, "requests in flight at reset");
  rig.bench.reset(6);

  // The stand-in keeps its memory through reset, so the scoreboard takes a copy
  rig.expected.clear();
  rig.expected.copy_from(rig.slave.memory);
  rig.push_traffic(region_traffic(), 1000, context.seed + 1);
  context.require(rig.drain(), "traffic after reset drained");
  require_same_memory(context, rig);
}

void loopback_damage(TestContext& context, Fault fault) {
  SlaveConfig slave;
  slave.fault = fault;
  LoopbackRig rig(context, slave);
  TrafficConfig traffic = region_traffic();
  traffic.hot_blocks = 16;
  traffic.partial_strobe_share = 0.5;
  traffic.no_strobe_share = 0.05;
  traffic.unsupported_share = 0.0;

  // Damage words of the blocks the traffic uses
  Random random(context.seed);
  TrafficGenerator blocks(context.seed, traffic);
  for (unsigned i = 0; i < 40; ++i) {
    const uint64_t word = (blocks.next().addr & ~uint64_t(kSectorBytes - 1)) + 8 * random.below(8);
    rig.slave.damaged.insert(word);
    rig.scoreboard.mark_damaged(word);
  }
  const size_t damaged_before = rig.slave.damaged.size();
  unsigned failed = 0;
  rig.master.on_complete = [&](const UpCompletion& done) {
    for (uint8_t resp : done.resp) failed += resp == kRespSlvErr;
  };
  rig.push_traffic(traffic, 3000, context.seed);
  context.require(rig.drain(), "traffic drained");
  std::printf("  %zu damaged words, %zu left, %u SLVERR responses\n", damaged_before,
              rig.slave.damaged.size(), failed);
  if (fault != Fault::kNone) return;
  context.require(failed > 0, "damaged words answered with SLVERR");
  context.require(rig.slave.damaged.size() < damaged_before, "writes repaired words");
  context.require(rig.slave.damaged.size() == rig.scoreboard.damaged_words(),
                  "scoreboard tracks the damaged words");
  require_same_memory(context, rig);
}

void loopback_damaged_words(TestContext& context) { loopback_damage(context, Fault::kNone); }

void neg_okay_on_damage(TestContext& context) {
  loopback_damage(context, Fault::kOkayOnDamage);
  context.expect_fire("up_sb.r.resp");
}

void loopback_covered_limit(TestContext& context) {
  SlaveConfig slave;
  slave.covered_limit = kRegion + kRegionBytes / 2;
  LoopbackRig rig(context, slave);
  rig.scoreboard.set_covered_limit(slave.covered_limit);
  rig.push_traffic(region_traffic(), 4000, context.seed);
  context.require(rig.drain(), "traffic drained");
  std::printf("  %llu requests above the limit answered SLVERR\n",
              static_cast<unsigned long long>(rig.scoreboard.unsupported_checked()));
  context.require(rig.scoreboard.unsupported_checked() > 1500, "requests above the limit");
  require_same_memory(context, rig);
}

// Upstream faults

void loopback_fault(TestContext& context, Fault fault, const char* key, double write_share = 0.5,
                    unsigned fault_after = 20) {
  SlaveConfig slave;
  slave.fault = fault;
  slave.fault_after = fault_after;
  UpMasterConfig master;
  master.rready = 0.5;
  LoopbackRig rig(context, slave, master);
  TrafficConfig traffic = region_traffic();
  traffic.write_share = write_share;
  traffic.unsupported_share = fault == Fault::kOkayUnsupported ? 0.2 : 0.02;
  rig.push_traffic(traffic, 400, context.seed);
  rig.bench.run_until([&] { return rig.master.idle(); }, 40000, "traffic answered");
  context.require(rig.slave.fault_applied(), "fault committed");
  context.expect_fire(key);
}

void neg_same_id_read_order(TestContext& context) {
  SlaveConfig slave;
  slave.fault = Fault::kSwapSameIdReads;
  LoopbackRig rig(context, slave);
  for (unsigned i = 0; i < 20; ++i) rig.master.push(UpRequest::read(5, kRegion + kSectorBytes * (i % 2)));
  rig.bench.run_until([&] { return rig.master.idle(); }, 5000, "reads answered");
  context.require(rig.slave.fault_applied(), "fault committed");
  context.expect_fire("up_sb.r.data");
}

void neg_same_id_write_order(TestContext& context) {
  SlaveConfig slave;
  slave.fault = Fault::kSwapSameIdWrites;
  LoopbackRig rig(context, slave);
  uint8_t data[kSectorBytes] = {};
  for (unsigned i = 0; i < 10; ++i) {
    rig.master.push(TrafficGenerator::unsupported(1, true, 7, kRegion));
    rig.master.push(UpRequest::write_sector(7, kRegion + kBlockBytes, data, ~uint64_t(0)));
  }
  rig.bench.run_until([&] { return rig.master.idle(); }, 5000, "writes answered");
  context.require(rig.slave.fault_applied(), "fault committed");
  context.expect_fire("up_sb.b.unsupported_resp");
}

void neg_read_sees_younger_write(TestContext& context) {
  loopback_same_cycle(context, Fault::kWriteFirst);
  context.expect_fire("up_sb.r.data");
}

void neg_watchdog_stall(TestContext& context) {
  SlaveConfig slave;
  slave.fault = Fault::kStall;
  slave.fault_after = 30;
  LoopbackRig rig(context, slave);
  rig.bench.watchdog.set_limit(500);
  rig.push_traffic(region_traffic(), 200, context.seed);
  rig.bench.run_until([&] { return rig.master.idle(); }, 20000, "traffic answered");
  context.require(rig.bench.stopped(), "bench stopped by the watchdog");
  context.expect_fire("watchdog.stall");
}

void neg_wready_idle(TestContext& context) {
  SlaveConfig slave;
  slave.fault = Fault::kEarlyWready;
  UpMasterConfig master;
  master.early_w = false;
  LoopbackRig rig(context, slave, master);
  rig.push_traffic(region_traffic(), 50, context.seed);
  rig.drain(20000);
  context.require(rig.slave.fault_applied(), "fault committed");
  context.expect_fire("up_sb.w.ready_without_write");
}

void neg_stray_rid(TestContext& context) {
  SlaveConfig slave;
  slave.fault = Fault::kStrayId;
  LoopbackRig rig(context, slave);
  rig.master.push(UpRequest::read(3, kRegion));
  rig.bench.run(200);
  context.expect_fire("up.r.unexpected_id");
}

void neg_read_before_write_data(TestContext& context) {
  SlaveConfig slave;
  slave.fault = Fault::kEarlyRead;
  slave.arready = slave.awready = 1.0;
  slave.wready = 0.0;
  UpMasterConfig master;
  master.ar_gap = master.aw_gap = 0.0;
  LoopbackRig rig(context, slave, master);
  uint8_t data[kSectorBytes];
  std::memset(data, 0x3C, sizeof data);

  // Write data is held back until the read has been answered
  rig.master.push(UpRequest::write_sector(1, kRegion, data, ~uint64_t(0)));
  rig.bench.run(2);
  rig.master.push(UpRequest::read(2, kRegion));
  rig.bench.run_until([&] { return rig.master.reads_done() == 1; }, 500, "read answered");
  rig.slave.set_wready(1.0);
  rig.bench.run_until([&] { return rig.master.idle(); }, 500, "write answered");
  context.require(rig.slave.fault_applied(), "fault committed");
  context.expect_fire("up_sb.r.before_write_data");
}

void neg_held_over_64(TestContext& context) {
  SlaveConfig slave;
  slave.held_limit = kHeldLimit + 2;
  LoopbackRig rig(context, slave);
  rig.master.hold_responses(true);
  for (unsigned i = 0; i < 70; ++i)
    rig.master.push(UpRequest::read(uint8_t(i % kIdCount), kRegion + kSectorBytes * i));
  rig.bench.run(3000);
  context.expect_fire("up_sb.flow.over_64");
}

// DRAM rig: the DRAM model under the downstream master stand-in

struct DramRig {
  DramRig(TestContext& context, const DramConfig& dram_config, const DownMasterConfig& master_config,
          FlatMemory::Fill fill)
      : bench(context.errors),
        dram(bench, bench.pins.down, mix64(context.seed + 3), dram_config),
        master(bench, bench.pins.down, mix64(context.seed + 4), fill, master_config),
        checker(bench, bench.pins.down, "down", AxiProtocolChecker::ResetSide::kMaster) {
    dram.memory().set_fill(fill);
    bench.attach(master);
    bench.attach(dram);
    bench.attach(checker);
    bench.reset(8);
  }

  bool drain(uint64_t limit = kDrainLimit) {
    return bench.run_until([this] { return master.idle(); }, limit, "DRAM traffic done");
  }

  void report() {
    std::printf("  %llu reads, %llu writes, %llu bytes read, %llu written, %llu overtakes, "
                "%llu cycles\n",
                static_cast<unsigned long long>(dram.reads()),
                static_cast<unsigned long long>(dram.writes()),
                static_cast<unsigned long long>(dram.bytes_read()),
                static_cast<unsigned long long>(dram.bytes_written()),
                static_cast<unsigned long long>(dram.overtakes()),
                static_cast<unsigned long long>(bench.cycle()));
  }

  Bench bench;
  DramModel dram;
  SelftestDramMaster master;
  AxiProtocolChecker checker;
};

DramConfig busy_dram(DramFormat format) {
  DramConfig config;
  config.format = format;
  config.latency_min = 60;
  config.latency_max = 200;
  config.arready = 0.7;
  config.awready = 0.7;
  config.wready = 0.8;
  config.r_gap = 0.1;
  config.b_gap = 0.1;
  return config;
}

ULayout test_layout() {
  ULayout layout;
  layout.smt_base = 0x100000;
  layout.smt_size = 64 * 1024;
  layout.heap_base = 0x200000;
  layout.heap_limit = 0x280000;
  layout.stack_base = 0x300000;
  return layout;
}

DownOp block_op(Random& random, bool write, uint64_t addr, unsigned beats, bool meta = false) {
  DownOp op;
  op.write = write;
  op.meta = meta;
  op.addr = addr;
  op.beats = beats;
  if (write) {
    op.data.resize(beats);
    for (Beat& beat : op.data)
      for (uint8_t& byte : beat) byte = uint8_t(random.next());
  }
  return op;
}

void require_counters(TestContext& context, DramRig& rig) {
  context.require(rig.dram.bytes_read() == rig.master.bytes_read(), "DRAM read bytes counted");
  context.require(rig.dram.bytes_written() == rig.master.bytes_written(),
                  "DRAM written bytes counted");
}

void dram_c_random(TestContext& context) {
  DramRig rig(context, busy_dram(DramFormat::kVariantC), {}, hash_fill(context.seed));
  Random random(context.seed);
  for (unsigned i = 0; i < 6000; ++i)
    rig.master.push(block_op(random, random.chance(0.5), kRegion + kBlockBytes * random.below(128), 4));
  context.require(rig.drain(), "traffic drained");
  rig.report();
  context.require(rig.master.reads_checked() > 2500, "over 2500 reads checked");
  context.require(rig.dram.overtakes() > 1000, "responses overtook older ones");
  require_counters(context, rig);
  context.require(rig.dram.memory().compare_known(rig.master.reference, kRegion, 128 * kBlockBytes) == 0,
                  "DRAM holds every written block");
}

void dram_c_in_order(TestContext& context) {
  DramConfig config = busy_dram(DramFormat::kVariantC);
  config.reorder = false;
  config.latency_min = config.latency_max = 60;
  DramRig rig(context, config, {}, hash_fill(context.seed));
  Random random(context.seed);
  for (unsigned i = 0; i < 400; ++i)
    rig.master.push(block_op(random, random.chance(0.5), kRegion + kBlockBytes * random.below(64), 4));
  context.require(rig.drain(), "traffic drained");
  rig.report();
  context.require(rig.dram.overtakes() == 0, "no response overtook");
  require_counters(context, rig);
}

void dram_c_errors(TestContext& context) {
  DramRig rig(context, busy_dram(DramFormat::kVariantC), {}, hash_fill(context.seed));
  DramErrorRule reads;
  reads.base = kRegion;
  reads.bytes = kBlockBytes;
  reads.writes = false;
  rig.dram.add_error(reads);
  DramErrorRule writes;
  writes.base = kRegion + kBlockBytes;
  writes.bytes = kBlockBytes;
  writes.reads = false;
  writes.resp = kRespDecErr;
  writes.count = 2;
  rig.dram.add_error(writes);
  Random random(context.seed);
  for (unsigned i = 0; i < 200; ++i)
    rig.master.push(block_op(random, random.chance(0.5), kRegion + kBlockBytes * random.below(4), 4));
  context.require(rig.drain(), "traffic drained");
  rig.report();
  std::printf("  %llu error responses\n", static_cast<unsigned long long>(rig.dram.error_responses()));
  context.require(rig.dram.error_responses() > 2, "errors injected");
  context.require(rig.master.error_responses() == rig.dram.error_responses(),
                  "every injected error seen by the master");
}

void dram_u_random(TestContext& context) {
  const ULayout layout = test_layout();
  DramConfig config = busy_dram(DramFormat::kVariantU);
  config.check_layout = true;
  config.layout = layout;
  DramRig rig(context, config, {}, hash_fill(context.seed));
  Random random(context.seed);
  for (unsigned i = 0; i < 6000; ++i) {
    const bool write = random.chance(0.5);
    switch (random.below(3)) {
      case 0:
        rig.master.push(block_op(random, write, layout.smt_base + kBeatBytes * random.below(64), 1, true));
        break;
      case 1:
        rig.master.push(block_op(random, write, layout.stack_base + kBeatBytes * random.below(64), 1, true));
        break;
      default:
        rig.master.push(block_op(random, write, layout.heap_base + kBlockBytes * random.below(256),
                                 unsigned(random.range(1, 4))));
    }
  }
  context.require(rig.drain(), "traffic drained");
  rig.report();
  require_counters(context, rig);
  context.require(rig.dram.meta_bytes_read() > 0 && rig.dram.meta_bytes_written() > 0,
                  "metadata bytes counted");
}

// Writes through the DRAM model as variant U would lay blocks out, then decodes
void dram_u_decode(TestContext& context) {
  const ULayout layout = test_layout();
  DramConfig config = busy_dram(DramFormat::kVariantU);
  config.check_layout = true;
  config.layout = layout;
  DramRig rig(context, config, {}, nullptr);
  FlatMemory truth;
  UImageBuilder builder(layout);
  Random random(context.seed);
  const uint64_t blocks = layout.smt_size / kBlockBytes;
  unsigned stored = 0;
  for (unsigned round = 0; round < 3; ++round) {
    for (unsigned i = 0; i < 400; ++i) {
      const uint64_t addr = kBlockBytes * random.below(blocks);
      const codec::Block block = random_block(random);
      truth.write_bytes(addr, block.data(), kBlockBytes);
      for (const UImageBuilder::Write& write : builder.store(addr, block)) {
        DownOp op;
        op.write = true;
        op.addr = write.addr;
        op.beats = unsigned(write.bytes.size() / kBeatBytes);
        op.meta = write.addr >= layout.smt_base && write.addr < layout.smt_base + layout.smt_bytes();
        op.data.resize(op.beats);
        for (unsigned k = 0; k < op.beats; ++k)
          std::memcpy(op.data[k].data(), &write.bytes[kBeatBytes * k], kBeatBytes);
        rig.master.push(op);
      }
      ++stored;
    }
  }
  context.require(rig.drain(), "traffic drained");
  rig.report();
  UMemoryDecoder decoder(rig.dram.memory(), layout, context.errors);
  const unsigned bad = decoder.compare(truth, 0, layout.smt_size);
  std::printf("  %u blocks stored, %llu decoded, %u bad\n", stored,
              static_cast<unsigned long long>(blocks), bad);
  context.require(bad == 0, "DRAM decodes to the stored blocks");
}

void dram_fault(TestContext& context, DramFormat format, Fault fault, const char* key,
                const std::function<void(DramRig&, Random&)>& traffic) {
  DramConfig config = busy_dram(format);
  if (format == DramFormat::kVariantU) {
    config.check_layout = true;
    config.layout = test_layout();
  }
  DownMasterConfig master;
  master.fault = fault;
  master.w_gap = 0.0;
  DramRig rig(context, config, master, hash_fill(context.seed));
  Random random(context.seed);
  traffic(rig, random);
  rig.drain(50000);
  if (fault != Fault::kNone) context.require(rig.master.fault_applied(), "fault committed");
  context.expect_fire(key);
}

void c_blocks(DramRig& rig, Random& random) {
  for (unsigned i = 0; i < 60; ++i)
    rig.master.push(block_op(random, random.chance(0.5), kRegion + kBlockBytes * random.below(32), 4));
}

void neg_dram_id_reuse(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kNone, "dram.id_reuse", [](DramRig& rig, Random& random) {
    rig.master.push(block_op(random, false, kRegion, 4));
    DownOp again = block_op(random, false, kRegion + kBlockBytes, 4);
    again.force_id = 0;
    rig.master.push(again);
  });
}

void neg_dram_cross_4k(TestContext& context) {
  dram_fault(context, DramFormat::kVariantU, Fault::kNone, "dram.cross_4k", [](DramRig& rig, Random& random) {
    rig.master.push(block_op(random, true, test_layout().heap_base + 4096 - 64, 4));
  });
}

void neg_dram_overlap(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kNone, "dram.overlap", [](DramRig& rig, Random& random) {
    rig.master.push(block_op(random, true, kRegion, 4));
    DownOp read = block_op(random, false, kRegion, 4);
    read.ignore_hazard = true;
    rig.master.push(read);
  });
}

void neg_dram_c_format(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kNone, "dram.c_format", [](DramRig& rig, Random& random) {
    rig.master.push(block_op(random, false, kRegion, 2));
  });
}

void neg_dram_meta_len(TestContext& context) {
  dram_fault(context, DramFormat::kVariantU, Fault::kNone, "dram.u_meta_len", [](DramRig& rig, Random& random) {
    rig.master.push(block_op(random, false, test_layout().smt_base, 2, true));
  });
}

void neg_dram_region(TestContext& context) {
  dram_fault(context, DramFormat::kVariantU, Fault::kNone, "dram.u_region", [](DramRig& rig, Random& random) {
    rig.master.push(block_op(random, true, test_layout().heap_base, 1, true));
  });
}

void neg_dram_aw_payload_change(TestContext& context) {
  DramConfig config = busy_dram(DramFormat::kVariantC);
  config.awready = 0.2;
  DownMasterConfig master;
  master.fault = Fault::kChangeStalledAw;
  DramRig rig(context, config, master, hash_fill(context.seed));
  Random random(context.seed);
  c_blocks(rig, random);
  rig.drain(50000);
  context.require(rig.master.fault_applied(), "fault committed");
  context.expect_fire("down.aw.payload_changed");
}

void neg_dram_w_before_aw(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kWBeforeAw, "dram.w_before_aw", c_blocks);
}

void neg_dram_partial_strobe(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kPartialStrobe, "dram.wstrb", c_blocks);
}

void neg_dram_wlast(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kWrongWlast, "dram.wlast", c_blocks);
}

void neg_dram_reset_drain(TestContext& context) {
  dram_fault(context, DramFormat::kVariantC, Fault::kNoDrain, "dram.reset_drain", c_blocks);
}

// Variant U decoder on a directly built image

struct DecoderImage {
  explicit DecoderImage(uint64_t seed) : layout(test_layout()), builder(layout), random(seed) {
    for (uint64_t addr = 0; addr < layout.smt_size; addr += kBlockBytes) {
      const codec::Block block = random_block(random);
      truth.write_bytes(addr, block.data(), kBlockBytes);
      for (const UImageBuilder::Write& write : builder.store(addr, block))
        dram.write_bytes(write.addr, write.bytes.data(), unsigned(write.bytes.size()));
    }
  }

  // First block whose entry has the given size
  uint64_t find(unsigned size) const {
    for (uint64_t addr = 0; addr < layout.smt_size; addr += kBlockBytes)
      if ((builder.entry(addr) & ZF_SMT_SIZE_MASK) == size) return addr;
    return ~uint64_t(0);
  }

  unsigned decode(Errors& errors) {
    UMemoryDecoder decoder(dram, layout, errors);
    return decoder.compare(truth, 0, layout.smt_size);
  }

  ULayout layout;
  UImageBuilder builder;
  Random random;
  FlatMemory dram;
  FlatMemory truth;
};

void decoder_direct(TestContext& context) {
  DecoderImage image(context.seed);
  unsigned sizes[5] = {};
  for (uint64_t addr = 0; addr < image.layout.smt_size; addr += kBlockBytes)
    ++sizes[image.builder.entry(addr) & ZF_SMT_SIZE_MASK];
  std::printf("  blocks of size 0..4: %u %u %u %u %u\n", sizes[0], sizes[1], sizes[2], sizes[3],
              sizes[4]);
  for (unsigned size = 0; size <= 4; ++size)
    context.require(sizes[size] > 0, strf("blocks of size %u present", size));
  context.require(image.decode(context.errors) == 0, "image decodes to the blocks");
}

void decoder_fault(TestContext& context, const char* key,
                   const std::function<void(DecoderImage&)>& damage) {
  DecoderImage image(context.seed);
  damage(image);
  context.require(image.decode(context.errors) > 0, "bad blocks counted");
  context.expect_fire(key);
}

uint64_t run_of(DecoderImage& image, uint64_t addr) {
  const uint64_t entry = image.builder.entry(addr);
  return image.layout.heap_base +
         kBeatBytes * ((entry & ZF_SMT_RUN_BASE_MASK) >> ZF_SMT_RUN_BASE_SHIFT);
}

void neg_decoder_corrupt_image(TestContext& context) {
  decoder_fault(context, "u_dec.mismatch", [](DecoderImage& image) {
    const uint64_t addr = image.find(1);
    const uint64_t literal = run_of(image, addr) + 8;
    image.dram.write(literal, image.dram.read(literal) ^ 0x10);
  });
}

void neg_decoder_format(TestContext& context) {
  decoder_fault(context, "u_dec.format", [](DecoderImage& image) {
    const uint64_t run = run_of(image, image.find(2));
    image.dram.write(run, uint8_t((image.dram.read(run) & ~3u) | 1u));
  });
}

void neg_decoder_bad_entry(TestContext& context) {
  decoder_fault(context, "u_dec.entry", [](DecoderImage& image) {
    const uint64_t addr = image.find(3);
    const uint64_t entry = image.builder.entry(addr);
    image.dram.write_u64(image.layout.smt_entry(addr),
                         (entry & ~ZF_SMT_CAPACITY_MASK) | (uint64_t(2) << ZF_SMT_CAPACITY_SHIFT));
  });
}

void neg_decoder_shared_run(TestContext& context) {
  decoder_fault(context, "u_dec.run_overlap", [](DecoderImage& image) {
    const uint64_t first = image.find(4);
    uint64_t second = first + kBlockBytes;
    while ((image.builder.entry(second) & ZF_SMT_SIZE_MASK) != 4) second += kBlockBytes;
    image.dram.write_u64(image.layout.smt_entry(second), image.builder.entry(first));
  });
}

void neg_decoder_run_4k(TestContext& context) {
  decoder_fault(context, "u_dec.run_4k", [](DecoderImage& image) {
    const uint64_t addr = image.find(2);
    image.dram.write_u64(image.layout.smt_entry(addr), SmtEntry::make(2, 2, 4096 / kBeatBytes - 1));
  });
}

void neg_decoder_non_canonical(TestContext& context) {
  decoder_fault(context, "u_dec.non_canonical", [](DecoderImage& image) {
    // A compressible block stored raw in a fresh run
    const uint64_t addr = image.find(1);
    const uint64_t run_segment = 0x3000;
    uint8_t block[kBlockBytes];
    image.truth.read_bytes(addr, block, kBlockBytes);
    image.dram.write_bytes(image.layout.heap_base + kBeatBytes * run_segment, block, kBlockBytes);
    image.dram.write_u64(image.layout.smt_entry(addr), SmtEntry::make(4, 4, run_segment));
  });
}

// Moves a size-2 block into a fresh run of a capacity between two compares by one decoder
unsigned decode_after_move(TestContext& context, unsigned capacity) {
  DecoderImage image(context.seed);
  UMemoryDecoder decoder(image.dram, image.layout, context.errors);
  context.require(decoder.compare(image.truth, 0, image.layout.smt_size) == 0,
                  "first checkpoint clean");
  const uint64_t addr = image.find(2);
  const uint64_t run_segment = 0x3000;
  uint8_t stored[2 * kBeatBytes];
  image.dram.read_bytes(run_of(image, addr), stored, sizeof(stored));
  image.dram.write_bytes(image.layout.heap_base + kBeatBytes * run_segment, stored,
                         sizeof(stored));
  image.dram.write_u64(image.layout.smt_entry(addr), SmtEntry::make(2, capacity, run_segment));
  return decoder.compare(image.truth, 0, image.layout.smt_size);
}

void decoder_run_growth(TestContext& context) {
  context.require(decode_after_move(context, 4) == 0, "growth into a capacity-4 run accepted");
}

void neg_decoder_run_policy(TestContext& context) {
  context.require(decode_after_move(context, 3) > 0, "bad blocks counted");
  context.expect_fire("u_dec.run_policy");
}

// APB master, register helpers and irq

struct ApbRig {
  ApbRig(TestContext& context, const RegisterFileConfig& config)
      : bench(context.errors),
        apb(bench, bench.pins.apb),
        regs(bench, apb),
        irq(bench, bench.pins),
        registers(bench, bench.pins, mix64(context.seed + 5), config) {
    bench.attach(apb);
    bench.attach(registers);
    bench.attach(irq);
    bench.reset(8);
  }

  Bench bench;
  ApbMaster apb;
  SliceRegs regs;
  IrqMonitor irq;
  SelftestRegisterFile registers;
};

void apb_register_helpers(TestContext& context) {
  ApbRig rig(context, {});
  bool error = true;
  context.require(rig.regs.read(ZF_REG_ID, &error) == ZF_ID_VALUE && !error, "ID reads ZFLC");
  context.require(rig.regs.read(ZF_REG_CTRL) == ZF_CTRL_RESET, "CTRL reset value");
  context.require(!rig.regs.write(ZF_REG_ID, 0), "write to ID refused");
  rig.regs.read(0x200, &error);
  context.require(error, "unmapped offset refused");
  context.require(rig.regs.bring_up(nullptr, 2000), "enable sequence");
  context.require(rig.registers.ctrl() == (ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK),
                  "ENABLE and COMP_ENABLE set");

  // Byte strobes
  rig.regs.write(ZF_REG_IRQ_ENABLE, ZF_IRQ_ALL_MASK, 0x2);
  context.require(rig.regs.read(ZF_REG_IRQ_ENABLE) == 0, "strobe-less byte kept");
  rig.regs.write(ZF_REG_IRQ_ENABLE, ZF_IRQ_DOWNSTREAM_ERROR_MASK);

  // Interrupt rises with an enabled cause and falls when cleared
  rig.registers.raise(ZF_IRQ_MAINT_DONE_MASK);
  rig.bench.run(5);
  context.require(!rig.irq.level(), "disabled cause keeps irq low");
  rig.registers.raise(ZF_IRQ_DOWNSTREAM_ERROR_MASK);
  context.require(rig.irq.wait_for(true, 20), "irq rises");
  context.require(rig.regs.irq_status() ==
                      (ZF_IRQ_DOWNSTREAM_ERROR_MASK | ZF_IRQ_MAINT_DONE_MASK),
                  "IRQ_STATUS holds both causes");
  rig.regs.clear_irq(ZF_IRQ_DOWNSTREAM_ERROR_MASK);
  context.require(rig.irq.wait_for(false, 20), "irq falls");
  context.require(rig.irq.rises() == 1, "one rising edge");
}

void neg_apb_wait_states(TestContext& context) {
  RegisterFileConfig config;
  config.max_wait = 5;
  config.fixed_wait = true;
  ApbRig rig(context, config);
  rig.bench.run(10);
  rig.regs.read(ZF_REG_ID);
  context.expect_fire("apb.wait_states");
}

// The top-level environment around the memory and register stand-ins
void env_loopback(TestContext& context) {
  EnvConfig config;
  config.master.rready = 0.6;
  SliceEnv env(context, nullptr, config);
  env.dram.config().check_reset_drain = false;
  SelftestMemorySlave slave(env.bench, env.bench.pins.up, mix64(context.seed),
                            hash_fill(config.fill_seed), {});
  SelftestRegisterFile registers(env.bench, env.bench.pins, mix64(context.seed + 1), {});
  env.bench.attach(slave);
  env.bench.attach(registers);
  env.bench.reset(8);
  context.require(env.regs.bring_up(nullptr, 2000), "enable sequence");
  TrafficGenerator generator(context.seed, region_traffic());
  for (unsigned i = 0; i < 6000; ++i) env.master.push(generator.next());
  context.require(env.drain(kDrainLimit), "traffic drained");
  env.finish();
  uint64_t first = 0;
  context.require(slave.memory.compare_known(env.expected, kRegion, kRegionBytes, &first) == 0,
                  "scoreboard memory matches the stand-in");
  context.require(env.scoreboard.reads_checked() > 1000, "over 1000 reads checked");
}

}  // namespace

void register_tests(TestRegistry& registry) {
  // Upstream driver, monitor and scoreboard on correct traffic
  registry.add("loopback_random", loopback_random, 1);
  registry.add("loopback_hot_blocks", loopback_hot_blocks, 2);
  registry.add("loopback_same_cycle_ar_aw", loopback_same_cycle_ar_aw, 3);
  registry.add("loopback_backpressure_hold", loopback_backpressure_hold, 4);
  registry.add("loopback_reset_midtraffic", loopback_reset_midtraffic, 5);
  registry.add("loopback_damaged_words", loopback_damaged_words, 6);
  registry.add("loopback_covered_limit", loopback_covered_limit, 7);
  registry.add("env_loopback", env_loopback, 8);

  // Upstream checkers firing on stand-in faults
  registry.add("neg_wrong_read_data",
               [](TestContext& c) { loopback_fault(c, Fault::kCorruptData, "up_sb.r.data"); }, 11);
  registry.add("neg_same_id_read_order", neg_same_id_read_order, 12);
  registry.add("neg_same_id_write_order", neg_same_id_write_order, 13);
  registry.add("neg_r_interleave",
               [](TestContext& c) { loopback_fault(c, Fault::kInterleave, "up.r.interleave", 0.2); }, 14);
  registry.add("neg_r_payload_change",
               [](TestContext& c) { loopback_fault(c, Fault::kChangeStalledR, "up.r.payload_changed"); }, 15);
  registry.add("neg_r_valid_drop",
               [](TestContext& c) { loopback_fault(c, Fault::kDropStalledR, "up.r.valid_dropped"); }, 16);
  registry.add("neg_unsupported_okay",
               [](TestContext& c) {
                 loopback_fault(c, Fault::kOkayUnsupported, "up_sb.r.unsupported_resp", 0.0);
               },
               17);
  registry.add("neg_short_burst",
               [](TestContext& c) { loopback_fault(c, Fault::kShortBurst, "up.r.last"); }, 18);
  registry.add("neg_read_sees_younger_write", neg_read_sees_younger_write, 19);
  registry.add("neg_watchdog_stall", neg_watchdog_stall, 20);
  registry.add("neg_wready_idle", neg_wready_idle, 21);
  registry.add("neg_stray_rid", neg_stray_rid, 22);
  registry.add("neg_read_before_write_data", neg_read_before_write_data, 23);
  registry.add("neg_held_over_64", neg_held_over_64, 24);
  registry.add("neg_okay_on_damage", neg_okay_on_damage, 25);

  // DRAM model on correct traffic
  registry.add("dram_c_random", dram_c_random, 31);
  registry.add("dram_c_in_order", dram_c_in_order, 32);
  registry.add("dram_c_errors", dram_c_errors, 33);
  registry.add("dram_u_random", dram_u_random, 34);
  registry.add("dram_u_decode", dram_u_decode, 35);

  // DRAM checkers firing on master faults
  registry.add("neg_dram_id_reuse", neg_dram_id_reuse, 41);
  registry.add("neg_dram_cross_4k", neg_dram_cross_4k, 42);
  registry.add("neg_dram_overlap", neg_dram_overlap, 43);
  registry.add("neg_dram_c_format", neg_dram_c_format, 44);
  registry.add("neg_dram_meta_len", neg_dram_meta_len, 45);
  registry.add("neg_dram_region", neg_dram_region, 46);
  registry.add("neg_dram_aw_payload_change", neg_dram_aw_payload_change, 47);
  registry.add("neg_dram_w_before_aw", neg_dram_w_before_aw, 48);
  registry.add("neg_dram_partial_strobe", neg_dram_partial_strobe, 49);
  registry.add("neg_dram_wlast", neg_dram_wlast, 50);
  registry.add("neg_dram_reset_drain", neg_dram_reset_drain, 51);

  // Variant U decoder
  registry.add("decoder_direct", decoder_direct, 61);
  registry.add("neg_decoder_corrupt_image", neg_decoder_corrupt_image, 62);
  registry.add("neg_decoder_format", neg_decoder_format, 63);
  registry.add("neg_decoder_bad_entry", neg_decoder_bad_entry, 64);
  registry.add("neg_decoder_shared_run", neg_decoder_shared_run, 65);
  registry.add("neg_decoder_run_4k", neg_decoder_run_4k, 66);
  registry.add("neg_decoder_non_canonical", neg_decoder_non_canonical, 67);
  registry.add("decoder_run_growth", decoder_run_growth, 68);
  registry.add("neg_decoder_run_policy", neg_decoder_run_policy, 69);

  // APB and irq
  registry.add("apb_register_helpers", apb_register_helpers, 71);
  registry.add("neg_apb_wait_states", neg_apb_wait_states, 72);
}

}  // namespace zf::selftest

int main(int argc, char** argv) {
  zf::harness::TestRegistry registry;
  zf::selftest::register_tests(registry);
  zf::selftest::register_verilated_tests(registry);
  return registry.run("harness", argc, argv);
}
