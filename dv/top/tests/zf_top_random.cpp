// Random traffic and reset in mid-traffic

#include <cstdio>
#include <functional>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

void print_hit_rate(TopRig& rig) {
  const double hits = rig.counter(ZF_CNT_READ_HITS) + rig.counter(ZF_CNT_WRITE_HITS);
  const double misses = rig.counter(ZF_CNT_READ_MISSES) + rig.counter(ZF_CNT_WRITE_MISSES);
  std::printf("  hits %.0f, misses %.0f, evictions %u, write-backs %u\n", hits, misses,
              rig.counter(ZF_CNT_EVICTIONS), rig.counter(ZF_CNT_WRITE_BACKS));
}

// Recompressions balance once the slice is quiet
void check_recomp_balance(TopRig& rig) {
  rig.settle();
  const uint32_t started = rig.counter(ZF_CNT_RECOMP_STARTED);
  const uint32_t committed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  const uint32_t aborted = rig.counter(ZF_CNT_RECOMP_ABORTED);
  std::printf("  recompressions: %u started, %u committed, %u aborted\n", started, committed,
              aborted);
  rig.context.require(started == committed + aborted, "RECOMP_STARTED = COMMITTED + ABORTED");
}

// A footprint of a quarter of the array: nearly every request hits
void random_small_footprint(TestContext& context) {
  TopRig rig(context);
  if (!rig.start()) return;
  TrafficConfig traffic;
  traffic.base = 0x10000;
  traffic.bytes = kArrayBytes / 4;
  TrafficGenerator generator(context.seed, traffic);
  for (uint64_t block = 0; block < traffic.bytes; block += kBlockBytes)
    rig.master().push(UpRequest::read(uint8_t(block / kBlockBytes), traffic.base + block));
  for (unsigned i = 0; i < 2000; ++i) rig.master().push(generator.next());
  rig.drain();
  rig.regs().clear_counters();
  for (unsigned i = 0; i < 3000; ++i) rig.master().push(generator.next());
  rig.drain();
  print_hit_rate(rig);
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES) + rig.counter(ZF_CNT_WRITE_MISSES);
  context.require(misses == 0, strf("no misses once the footprint is resident (%u)", misses));
  check_recomp_balance(rig);
  rig.finish();
}

// A footprint of eight arrays with slow, reordering DRAM
void random_large_footprint(TestContext& context) {
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  options.smt_size = 8 * kArrayBytes;
  TopRig rig(context, options);
  if (!rig.start()) return;
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 8 * kArrayBytes;
  TrafficGenerator generator(context.seed, traffic);
  for (unsigned i = 0; i < 4000; ++i) rig.master().push(generator.next());
  rig.drain(400000);
  print_hit_rate(rig);
  std::printf("  %llu DRAM responses overtook an older one\n",
              static_cast<unsigned long long>(rig.dram().overtakes()));
  context.require(rig.counter(ZF_CNT_EVICTIONS) > 0, "blocks were evicted");
  check_recomp_balance(rig);
  rig.finish();
}

// Resets under traffic, between the W beats of a write and during
// initialization, each followed by requests presented from the first cycle
void reset_mid_traffic(TestContext& context) {
  RigOptions options;
  options.dram_min = 20;
  options.dram_max = 120;
  options.cycle_limit = 600000;
  TopRig rig(context, options);
  rig.master().config().w_gap = 0.5;
  if (!rig.start()) return;
  Bench& bench = rig.bench();
  const AxiPins& up = bench.pins.up;
  bool mid_write = false;
  Watcher watcher([&] {
    if (!bench.in_reset() && up.w.fire()) mid_write = !up.w.last;
  });
  bench.attach(watcher);
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  TrafficGenerator generator(context.seed, traffic);
  Random random(context.seed);

  for (unsigned round = 0; round < 3 && !bench.stopped(); ++round) {
    for (unsigned i = 0; i < 800; ++i) rig.master().push(generator.next());
    if (round == 1)
      bench.run_until([&] { return mid_write; }, 20000, "a write between its W beats");
    else
      bench.run(random.range(400, 2000));
    std::printf("  round %u: reset at cycle %llu with %u requests held\n", round,
                static_cast<unsigned long long>(bench.cycle()), rig.env->scoreboard.held());

    // Reset; a reset during initialization follows in the last round
    bench.assert_reset();
    bench.run(8);
    rig.env->reset_expected();
    bench.release_reset();
    if (round == 2) {
      bench.run(60);
      bench.assert_reset();
      bench.run(5);
      bench.release_reset();
    }

    // AR, AW and APB from the first cycle out of reset, held until accepted
    const uint64_t release = bench.cycle();
    const uint64_t accepted_at_release = rig.master().accepted();
    const uint64_t block = kBlockBytes * random.below(traffic.bytes / kBlockBytes);
    rig.master().push(UpRequest::read(5, block));
    rig.master().push(write_full(6, block + 64, random_sector(random)));
    ApbHandle id = rig.env->apb.read(ZF_REG_ID);
    bench.run_until([&] { return id->done; }, 16, "APB read in the first cycles");
    context.require(id->done && id->setup_cycle == release && id->rdata == ZF_ID_VALUE &&
                        !id->slverr,
                    "APB read set up in the first cycle after reset reads ID");
    const uint64_t accepted_before = rig.master().accepted();
    context.require(accepted_before == accepted_at_release, "nothing accepted before ENABLE");
    if (!rig.regs().bring_up(kVariantU ? &rig.layout : nullptr, 4 * kNumSets + 2000 + 40 * (rig.layout.smt_size / 512))) break;
    const uint64_t enabled = bench.cycle();
    bench.run_until([&] { return rig.master().accepted() >= accepted_before + 2; }, 100,
                    "first requests accepted");
    std::printf("  first requests accepted %llu cycles after READY was read\n",
                static_cast<unsigned long long>(bench.cycle() - enabled));
    rig.drain();

    // Read back the sector written from the first cycle
    rig.run_one(UpRequest::read(7, block + 64));
  }

  // Traffic after the last reset
  for (unsigned i = 0; i < 1000; ++i) rig.master().push(generator.next());
  rig.finish();
}

}  // namespace

void register_random_tests(TestRegistry& registry) {
  registry.add(variant_name("random_small_footprint"), random_small_footprint, 201);
  registry.add(variant_name("random_large_footprint"), random_large_footprint, 202);
  registry.add(variant_name("reset_mid_traffic"), reset_mid_traffic, 203);
}

}  // namespace zf::top
