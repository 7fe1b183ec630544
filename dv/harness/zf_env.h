// Top-level test environment

#ifndef ZF_ENV_H
#define ZF_ENV_H

#include <cstdint>

#include "zf_apb.h"
#include "zf_axi_checker.h"
#include "zf_bench.h"
#include "zf_dram.h"
#include "zf_flat_memory.h"
#include "zf_runner.h"
#include "zf_scoreboard.h"
#include "zf_up_master.h"

namespace zf::harness {

struct EnvConfig {
  bool variant_u = false;
  ULayout layout;
  DramConfig dram;
  UpMasterConfig master;
  uint64_t watchdog_cycles = 5000;
  // Seed of the DRAM's initial contents, which variant C reads through misses
  uint64_t fill_seed = 7;
};

// Every agent of a top-level test around one design: upstream driver,
// monitor and scoreboard, DRAM model, APB and irq, and handshake checkers on
// both AXI ports
class SliceEnv {
 public:
  SliceEnv(TestContext& context, Dut* dut, const EnvConfig& config);

  EnvConfig config;
  Bench bench;
  FlatMemory expected;
  UpstreamMaster master;
  UpstreamScoreboard scoreboard;
  DramModel dram;
  ApbMaster apb;
  SliceRegs regs;
  IrqMonitor irq;
  AxiProtocolChecker up_checker;
  AxiProtocolChecker down_checker;

  // Runs until every queued request is answered
  bool drain(uint64_t limit);
  // Unanswered requests fail the test
  void finish() { scoreboard.finish(); }
  // A reset loses the cache contents: variant C then reads the DRAM copy, and
  // variant U reads zero once the first enable has cleared the SMT
  void reset_expected();
};

}  // namespace zf::harness

#endif
