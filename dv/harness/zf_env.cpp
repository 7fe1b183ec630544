// Top-level test environment

#include "zf_env.h"

namespace zf::harness {

SliceEnv::SliceEnv(TestContext& context, Dut* dut, const EnvConfig& env_config)
    : config(env_config),
      bench(context.errors),
      master(bench, bench.pins.up, mix64(context.seed ^ 0x1001), env_config.master),
      scoreboard(bench, bench.pins.up, expected),
      dram(bench, bench.pins.down, mix64(context.seed ^ 0x2002), env_config.dram),
      apb(bench, bench.pins.apb),
      regs(bench, apb),
      irq(bench, bench.pins),
      up_checker(bench, bench.pins.up, "up", AxiProtocolChecker::ResetSide::kSlave),
      down_checker(bench, bench.pins.down, "down", AxiProtocolChecker::ResetSide::kMaster) {
  bench.set_dut(dut);
  bench.watchdog.set_limit(env_config.watchdog_cycles);
  bench.watchdog.set_outstanding([this] { return scoreboard.held(); });

  // Variant C reads memory through misses; variant U starts from a cleared SMT
  dram.config().format = config.variant_u ? DramFormat::kVariantU : DramFormat::kVariantC;
  if (config.variant_u) {
    scoreboard.set_covered_limit(config.layout.smt_size);
  } else {
    dram.memory().set_fill(hash_fill(config.fill_seed));
    expected.set_fill(hash_fill(config.fill_seed));
  }
  if (config.variant_u && !config.dram.check_layout) {
    dram.config().check_layout = true;
    dram.config().layout = config.layout;
  }

  for (Agent* agent : std::initializer_list<Agent*>{&master, &dram, &apb, &scoreboard, &irq,
                                                    &up_checker, &down_checker})
    bench.attach(*agent);
}

void SliceEnv::reset_expected() {
  if (config.variant_u)
    expected.set_fill(nullptr);
  else
    expected.copy_from(dram.memory());
}

bool SliceEnv::drain(uint64_t limit) {
  return bench.run_until([this] { return master.idle(); }, limit, "all requests answered");
}

}  // namespace zf::harness
