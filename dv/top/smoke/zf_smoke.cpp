// Top-level smoke test

#include <cstdio>
#include <memory>

#include "Vzf_slice.h"
#include "verilated.h"
#include "zf_harness.h"
#include "zf_slice_regs.h"
#include "zf_verilated.h"

#ifndef ZF_NUM_SETS
#define ZF_NUM_SETS 1024
#endif

#ifndef ZF_SMOKE_VARIANT
#define ZF_SMOKE_VARIANT 0
#endif

namespace zf::smoke {

using namespace zf::harness;

namespace {

constexpr unsigned kNumSets = ZF_NUM_SETS;
constexpr bool kVariantU = ZF_SMOKE_VARIANT == 1;
// INIT_DONE bound of the interface specification, plus the register read that sees it
constexpr uint64_t kInitLimit = 4 * kNumSets + 256 + 64;
constexpr uint64_t kDrainLimit = 20000;

unsigned log2_of(unsigned value) {
  unsigned bits = 0;
  while ((1u << bits) < value) ++bits;
  return bits;
}

// Verilated slice whose assertion failures fail the test
class CheckedSlice : public VerilatedSlice<Vzf_slice> {
 public:
  CheckedSlice(VerilatedContext& context, Vzf_slice& top, Errors& errors)
      : VerilatedSlice<Vzf_slice>(top), context_(context), errors_(errors) {}

  void clock_edge() override {
    VerilatedSlice<Vzf_slice>::clock_edge();
    if (context_.gotError()) {
      errors_.fail("rtl.assertion", "an assertion in the design fired (see above)");
      context_.gotError(false);
    }
    if (context_.gotFinish()) {
      errors_.fail("rtl.finish", "the design called $finish");
      context_.gotFinish(false);
    }
  }

 private:
  VerilatedContext& context_;
  Errors& errors_;
};

// One slice in its environment, with no back-pressure
struct Rig {
  explicit Rig(TestContext& context) {
    verilated.fatalOnError(false);
    verilated.randReset(2);
    verilated.randSeed(int(mix64(context.seed) & 0x7FFFFFFF));
    top = std::make_unique<Vzf_slice>(&verilated);
    dut = std::make_unique<CheckedSlice>(verilated, *top, context.errors);
    EnvConfig config;
    config.variant_u = kVariantU;
    config.layout.smt_base = 0x100000000ull;
    config.layout.smt_size = uint64_t(1) << 20;
    config.layout.stack_base = 0x200000000ull;
    config.layout.heap_base = 0x300000000ull;
    config.layout.heap_limit = config.layout.heap_base + (uint64_t(2) << 20);
    config.master.ar_gap = config.master.aw_gap = config.master.w_gap = 0.0;
    config.master.rready = config.master.bready = 1.0;
    config.dram.latency_min = config.dram.latency_max = 20;
    env = std::make_unique<SliceEnv>(context, dut.get(), config);
  }

  VerilatedContext verilated;
  std::unique_ptr<Vzf_slice> top;
  std::unique_ptr<CheckedSlice> dut;
  std::unique_ptr<SliceEnv> env;
};

// ID and CONFIG after reset, and INIT_DONE within its bound
void registers(TestContext& context) {
  Rig rig(context);
  SliceEnv& env = *rig.env;
  std::printf("  reset\n");
  env.bench.reset(8);
  const uint32_t id = env.regs.read(ZF_REG_ID);
  const uint32_t config = env.regs.read(ZF_REG_CONFIG);
  const uint32_t expected_config = (kVariantU ? 1u : 0u) | (log2_of(kNumSets) - 6) << 4 |
                                   32u << 8 | 16u << 16;
  std::printf("  ID 0x%08x, CONFIG 0x%08x\n", id, config);
  context.require(id == 0x5A464C43u, strf("ID reads 0x%08x", id));
  context.require(config == expected_config,
                  strf("CONFIG reads 0x%08x, expected 0x%08x", config, expected_config));
  const bool init_done = env.regs.wait_status(ZF_STATUS_INIT_DONE_MASK, kInitLimit, "INIT_DONE");
  std::printf("  INIT_DONE %s after %llu cycles\n", init_done ? "set" : "not set",
              static_cast<unsigned long long>(env.bench.cycles_out_of_reset()));
  context.require(init_done, "INIT_DONE within its bound");
}

// Enable through APB, write one sector, read it and its neighbour back
void write_read(TestContext& context) {
  Rig rig(context);
  SliceEnv& env = *rig.env;
  std::printf("  reset and enable\n");
  env.bench.reset(8);
  const ULayout* layout = kVariantU ? &env.config.layout : nullptr;
  if (!env.regs.bring_up(layout, 4 * kInitLimit, true)) {
    context.require(false, "STATUS.READY after the enable sequence");
    return;
  }
  std::printf("  READY after %llu cycles\n",
              static_cast<unsigned long long>(env.bench.cycles_out_of_reset()));

  constexpr uint64_t kBlock = 0x12345680;
  uint8_t data[kSectorBytes];
  for (unsigned byte = 0; byte < kSectorBytes; ++byte) data[byte] = uint8_t(0xA5 ^ (byte * 7));

  std::printf("  write sector at 0x%llx\n", static_cast<unsigned long long>(kBlock));
  env.master.push(UpRequest::write_sector(1, kBlock, data, ~uint64_t(0)));
  context.require(env.drain(kDrainLimit), "write answered");

  std::printf("  read it back, then the other sector of the block\n");
  env.master.push(UpRequest::read(2, kBlock));
  env.master.push(UpRequest::read(3, kBlock + kSectorBytes + kBeatBytes, kBurstWrap));
  context.require(env.drain(kDrainLimit), "reads answered");
  env.finish();

  std::printf("  %llu writes and %llu reads checked\n",
              static_cast<unsigned long long>(env.scoreboard.writes_checked()),
              static_cast<unsigned long long>(env.scoreboard.reads_checked()));
  context.require(env.scoreboard.writes_checked() == 1, "one write checked");
  context.require(env.scoreboard.reads_checked() == 2, "two reads checked");
}

}  // namespace

}  // namespace zf::smoke

int main(int argc, char** argv) {
  using namespace zf::smoke;
  zf::harness::TestRegistry registry;
  registry.add(kVariantU ? "top_smoke_registers_u" : "top_smoke_registers", registers);
  registry.add(kVariantU ? "top_smoke_write_read_u" : "top_smoke_write_read", write_read);
  return registry.run("top-smoke", argc, argv);
}
