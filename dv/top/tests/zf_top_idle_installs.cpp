// Idle state after a stream of answered misses

#include <cstdio>
#include <cstring>

#include "zf_top_rig.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

using workload::IntegerForm;
using workload::Kind;

// The idle-power workload with its pointer blocks written upstream, so that it
// runs in both variants. The pause must be set by idle cycle 64 after the last
// R beat, and from there to idle cycle 128 nothing may move. The DRAM latency
// sets how many answered misses still wait for their installs at the last
// R beat.
void idle_installs_at(TestContext& context, unsigned dram_latency) {
  RigOptions options;
  options.backpressure = false;
  options.dram_min = options.dram_max = dram_latency;
  std::printf("  DRAM latency %u cycles\n", dram_latency);
  // Cover the miss blocks at 1 MiB in variant U
  options.smt_size = uint64_t(2) << 20;
  TopRig rig(context, options);

  // Preload the miss blocks, variant C only, because the store of variant U
  // reads zero for every block that was never written
  if (!kVariantU) {
    for (unsigned i = 0; i < workload::kIdleBlocks; ++i) {
      const uint64_t miss = workload::kIdleMissBase + kBlockBytes * i;
      const workload::Block data = workload::make_block(
          Kind::Random, IntegerForm::SmallRange, workload::kIdleDataSeed, miss, 0);
      rig.dram().memory().write_bytes(miss, data.data(), kBlockBytes);
      rig.expected().write_bytes(miss, data.data(), kBlockBytes);
    }
  }
  if (!rig.start()) return;

  // Write the pointer blocks, both sectors with full strobes
  for (unsigned i = 0; i < workload::kIdleBlocks && rig.ok(); ++i) {
    const uint64_t block = kBlockBytes * i;
    const workload::Block data = workload::make_block(Kind::Pointer, IntegerForm::SmallRange,
                                                      workload::kIdleDataSeed, block, 0);
    for (unsigned sector = 0; sector < 2; ++sector) {
      std::array<uint8_t, kSectorBytes> bytes{};
      std::memcpy(bytes.data(), data.data() + sector * kSectorBytes, kSectorBytes);
      rig.run_one(write_full(0, block + sector * kSectorBytes, bytes));
    }
  }
  std::printf("  %u pointer blocks written\n", workload::kIdleBlocks);

  // Read hits on sector 1, one at a time
  for (unsigned i = 0; i < workload::kIdleBlocks && rig.ok(); ++i)
    rig.run_one(UpRequest::read(0, kBlockBytes * i + kSectorBytes));
  std::printf("  %u read hits done\n", workload::kIdleBlocks);

  // Misses back to back on IDs 0 to 63
  for (unsigned i = 0; i < workload::kIdleBlocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), workload::kIdleMissBase + kBlockBytes * i));
  if (!rig.drain()) return;
  Bench& bench = rig.bench();
  const uint64_t last_response = bench.cycle();
  std::printf("  %u misses answered, last R beat at cycle %llu\n", workload::kIdleBlocks,
              static_cast<unsigned long long>(last_response));

  // Find the first idle cycle with the pause set
  unsigned first_paused = 0;
  for (unsigned cycle = 1; cycle <= 64 && !bench.stopped(); ++cycle) {
    if (paused_in_next_cycle(bench) && !first_paused) first_paused = cycle;
  }
  if (first_paused)
    std::printf("  BACKGROUND_PAUSED first set at idle cycle %u\n", first_paused);
  else
    std::printf("  BACKGROUND_PAUSED not set by idle cycle 64\n");
  context.require(first_paused != 0, "BACKGROUND_PAUSED set by idle cycle 64");

  // From idle cycle 64 to 128 nothing toggles, no macro is enabled and the
  // pause holds
  const std::vector<uint8_t> reference = design_state(*rig.top);
  const Activity before = activity();
  uint64_t changed_cycles = 0;
  uint64_t unpaused_cycles = 0;
  for (unsigned cycle = 64; cycle < 128 && !bench.stopped(); ++cycle) {
    const bool paused = paused_in_next_cycle(bench);
    unpaused_cycles += !paused;
    if (paused && !first_paused) first_paused = cycle + 1;
    changed_cycles += design_state(*rig.top) != reference;
  }
  const Activity after = activity();
  std::printf("  idle cycles 64 to 128: %llu macro enables, %llu gate-open cycles, %llu cycles "
              "with a state change, %llu cycles not paused\n",
              static_cast<unsigned long long>(after.macro_enables - before.macro_enables),
              static_cast<unsigned long long>(after.gate_open_cycles - before.gate_open_cycles),
              static_cast<unsigned long long>(changed_cycles),
              static_cast<unsigned long long>(unpaused_cycles));
  context.require(after.macro_enables == before.macro_enables, "no macro enabled while idle");
  context.require(after.gate_open_cycles == before.gate_open_cycles,
                  "no clock gate open while idle");
  context.require(changed_cycles == 0, "no flop toggles while idle");
  context.require(unpaused_cycles == 0, "BACKGROUND_PAUSED holds while idle");

  // Report how late the pause came, if it came after the window
  unsigned paused_at = first_paused;
  for (unsigned cycle = 129; !paused_at && cycle <= 2000 && !bench.stopped(); ++cycle) {
    if (paused_in_next_cycle(bench)) paused_at = cycle;
  }
  if (paused_at > 64)
    std::printf("  BACKGROUND_PAUSED set at idle cycle %u\n", paused_at);
  else if (!paused_at)
    std::printf("  BACKGROUND_PAUSED not set by idle cycle 2000\n");

  // The register reads the same once the window is over
  const uint32_t status = rig.regs().read(ZF_REG_STATUS);
  context.require(status & ZF_STATUS_BACKGROUND_PAUSED_MASK, "STATUS.BACKGROUND_PAUSED reads 1");
  rig.finish();
}

void idle_installs(TestContext& context) { idle_installs_at(context, 100); }
void idle_installs_near(TestContext& context) { idle_installs_at(context, 20); }
void idle_installs_far(TestContext& context) { idle_installs_at(context, 300); }

}  // namespace

void register_idle_install_tests(TestRegistry& registry) {
  registry.add(variant_name("idle_installs"), idle_installs, 834);
  registry.add(variant_name("idle_installs_near"), idle_installs_near, 834);
  registry.add(variant_name("idle_installs_far"), idle_installs_far, 834);
}

}  // namespace zf::top
