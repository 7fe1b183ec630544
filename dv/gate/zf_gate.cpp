// Gate-level random case

#include <cstdio>
#include <memory>

#include "Vzf_slice.h"
#include "verilated.h"
#include "zf_harness.h"
#include "zf_random.h"
#include "zf_slice_regs.h"
#include "zf_verilated.h"

#ifndef ZF_NUM_SETS
#define ZF_NUM_SETS 128
#endif

#ifndef ZF_GATE_VARIANT
#define ZF_GATE_VARIANT 0
#endif

namespace zf::gate {

using namespace zf::harness;

namespace {

constexpr unsigned kNumSets = ZF_NUM_SETS;
constexpr bool kVariantU = ZF_GATE_VARIANT == 1;
constexpr uint64_t kSmtSize = uint64_t(1) << 20;
// Initialization bound plus margin; variant U adds the SMT clear
constexpr uint64_t kEnableLimit = 4 * kNumSets + 2000 + (kVariantU ? 40 * (kSmtSize / 512) : 0);
constexpr uint64_t kDrainLimit = 400000;
constexpr uint64_t kSetStride = uint64_t(kNumSets) * kBlockBytes;
// Inside the region that the SMT of variant U maps
constexpr uint64_t kBase = 0;
// Three times the ways of a set in each of four sets, so that blocks are
// evicted dirty and written back
constexpr unsigned kSets = 4;
constexpr unsigned kBlocksPerSet = 48;
constexpr unsigned kRequests = 600;

// One slice in its environment, with no back-pressure
struct Rig {
  explicit Rig(TestContext& context) {
    verilated.fatalOnError(false);
    verilated.randReset(2);
    verilated.randSeed(int(mix64(context.seed) & 0x7FFFFFFF));
    top = std::make_unique<Vzf_slice>(&verilated);
    dut = std::make_unique<VerilatedSlice<Vzf_slice>>(*top);
    EnvConfig config;
    config.variant_u = kVariantU;
    config.layout.smt_base = uint64_t(0x1) << 32;
    config.layout.smt_size = kSmtSize;
    config.layout.heap_base = uint64_t(0x2) << 32;
    config.layout.heap_limit = config.layout.heap_base + 2 * kSmtSize;
    config.layout.stack_base = uint64_t(0x3) << 32;
    config.master.rready = config.master.bready = 1.0;
    config.dram.latency_min = 20;
    config.dram.latency_max = 60;
    env = std::make_unique<SliceEnv>(context, dut.get(), config);
  }

  VerilatedContext verilated;
  std::unique_ptr<Vzf_slice> top;
  std::unique_ptr<VerilatedSlice<Vzf_slice>> dut;
  std::unique_ptr<SliceEnv> env;
};

// Reads and sector writes over a few sets, with misses and write-backs
void random_sets(TestContext& context) {
  Rig rig(context);
  SliceEnv& env = *rig.env;
  std::printf("  reset and enable\n");
  env.bench.reset(8);
  const ULayout* layout = kVariantU ? &env.config.layout : nullptr;
  if (!env.regs.bring_up(layout, kEnableLimit, true)) {
    context.require(false, "STATUS.READY after the enable sequence");
    return;
  }
  std::printf("  READY after %llu cycles\n",
              static_cast<unsigned long long>(env.bench.cycles_out_of_reset()));

  // Draw the requests
  Random random(mix64(context.seed));
  for (unsigned index = 0; index < kRequests; ++index) {
    const uint64_t set = random.below(kSets);
    const uint64_t block = random.below(kBlocksPerSet);
    const uint64_t sector = random.below(2);
    const uint64_t addr = kBase + set * kBlockBytes + block * kSetStride + sector * kSectorBytes;
    const uint8_t id = uint8_t(index % kIdCount);
    if (random.chance(0.5)) {
      uint8_t data[kSectorBytes];
      for (uint8_t& byte : data) byte = uint8_t(random.next());
      const uint64_t strobe = random.chance(0.25) ? random.next() : ~uint64_t(0);
      env.master.push(UpRequest::write_sector(id, addr, data, strobe));
    } else {
      env.master.push(UpRequest::read(id, addr));
    }
  }
  std::printf("  %u requests over %u sets\n", kRequests, kSets);
  context.require(env.drain(kDrainLimit), "every request answered");
  env.finish();

  // Count what the case covered
  const uint32_t read_misses = env.regs.read(ZF_CNT_READ_MISSES);
  const uint32_t write_misses = env.regs.read(ZF_CNT_WRITE_MISSES);
  const uint32_t write_backs = env.regs.read(ZF_CNT_WRITE_BACKS);
  std::printf("  %llu writes and %llu reads checked\n",
              static_cast<unsigned long long>(env.scoreboard.writes_checked()),
              static_cast<unsigned long long>(env.scoreboard.reads_checked()));
  std::printf("  read misses %u, write misses %u, write-backs %u, cycles %llu\n", read_misses,
              write_misses, write_backs,
              static_cast<unsigned long long>(env.bench.cycles_out_of_reset()));
  context.require(env.scoreboard.writes_checked() > 0, "writes checked");
  context.require(env.scoreboard.reads_checked() > 0, "reads checked");
  context.require(read_misses + write_misses > 0, "misses seen");
  context.require(write_backs > 0, "write-backs seen");
}

}  // namespace

}  // namespace zf::gate

int main(int argc, char** argv) {
  using namespace zf::gate;
  zf::harness::TestRegistry registry;
  registry.add(kVariantU ? "gate_random_sets_u" : "gate_random_sets_c", random_sets);
  return registry.run("gate", argc, argv);
}
