// Harness self-test through Verilator

#include <cstdio>

#include "Vzf_selftest_port_wires.h"
#include "verilated.h"
#include "zf_harness.h"
#include "zf_verilated.h"

namespace zf::selftest {

using namespace zf::harness;

namespace {

using Wires = Vzf_selftest_port_wires;

// Random values on every input pin; checks that each comes out on its twin
class PinScrambler : public Agent {
 public:
  PinScrambler(Bench& bench, uint64_t seed) : bench_(bench), random_(seed) {}

  void drive() override {
    SlicePins& pins = bench_.pins;
    scramble_addr(pins.up.aw);
    scramble_addr(pins.up.ar);
    for (uint8_t& byte : pins.up.w.data) byte = uint8_t(random_.next());
    pins.up.w.strb = uint32_t(random_.next());
    pins.up.w.last = random_.chance(0.5);
    pins.up.w.valid = random_.chance(0.5);
    pins.up.b.ready = random_.chance(0.5);
    pins.up.r.ready = random_.chance(0.5);
    pins.down.aw.ready = random_.chance(0.5);
    pins.down.w.ready = random_.chance(0.5);
    pins.down.ar.ready = random_.chance(0.5);
    pins.down.b.id = uint8_t(random_.below(kIdCount));
    pins.down.b.resp = uint8_t(random_.below(4));
    pins.down.b.valid = random_.chance(0.5);
    pins.down.r.id = uint8_t(random_.below(kIdCount));
    for (uint8_t& byte : pins.down.r.data) byte = uint8_t(random_.next());
    pins.down.r.resp = uint8_t(random_.below(4));
    pins.down.r.last = random_.chance(0.5);
    pins.down.r.valid = random_.chance(0.5);
    pins.apb.psel = random_.chance(0.5);
    pins.apb.penable = random_.chance(0.5);
    pins.apb.pwrite = random_.chance(0.5);
    pins.apb.paddr = uint16_t(random_.below(4096));
    pins.apb.pwdata = uint32_t(random_.next());
    pins.apb.pstrb = uint8_t(random_.below(16));
    pins.apb.pprot = uint8_t(random_.below(8));
  }

  void observe() override {
    const SlicePins& pins = bench_.pins;
    Errors& errors = bench_.errors();
    ++checked_;
    auto check = [&](bool same, const char* port) {
      if (!same) errors.fail(std::string("adapter.") + port, "value did not cross the adapter");
    };
    check(pins.down.aw.same_payload(pins.up.aw) && pins.down.aw.valid == pins.up.aw.valid, "aw");
    check(pins.down.ar.same_payload(pins.up.ar) && pins.down.ar.valid == pins.up.ar.valid, "ar");
    check(pins.down.w.same_payload(pins.up.w) && pins.down.w.valid == pins.up.w.valid, "w");
    check(pins.up.b.same_payload(pins.down.b) && pins.up.b.valid == pins.down.b.valid, "b");
    check(pins.up.r.same_payload(pins.down.r) && pins.up.r.valid == pins.down.r.valid, "r");
    check(pins.up.aw.ready == pins.down.aw.ready && pins.up.w.ready == pins.down.w.ready &&
              pins.up.ar.ready == pins.down.ar.ready,
          "ready");
    check(pins.down.b.ready == pins.up.b.ready && pins.down.r.ready == pins.up.r.ready, "resp_ready");
    const uint32_t echo = pins.apb.pwdata ^ pins.apb.paddr ^ (uint32_t(pins.apb.pprot) << 4 | pins.apb.pstrb);
    check(pins.apb.prdata == echo && pins.apb.pready == (pins.apb.psel && pins.apb.penable) &&
              pins.apb.pslverr == pins.apb.pwrite,
          "apb");
    check(pins.irq == (bench_.in_reset() ? false : last_psel_), "irq");
    last_psel_ = !bench_.in_reset() && pins.apb.psel;
  }

  uint64_t checked() const { return checked_; }

 private:
  void scramble_addr(AxiAddr& channel) {
    channel.id = uint8_t(random_.below(kIdCount));
    channel.addr = random_.next() & kAddrMask;
    channel.len = uint8_t(random_.next());
    channel.size = uint8_t(random_.below(8));
    channel.burst = uint8_t(random_.below(4));
    channel.lock = uint8_t(random_.below(2));
    channel.cache = uint8_t(random_.below(16));
    channel.prot = uint8_t(random_.below(8));
    channel.qos = uint8_t(random_.below(16));
    channel.valid = random_.chance(0.5);
  }

  Bench& bench_;
  Random random_;
  bool last_psel_ = false;
  uint64_t checked_ = 0;
};

void adapter_port_wiring(TestContext& context) {
  VerilatedContext verilated;
  Wires top(&verilated);
  VerilatedSlice<Wires> dut(top);
  Bench bench(context.errors);
  bench.set_dut(&dut);
  PinScrambler scrambler(bench, context.seed);
  bench.attach(scrambler);
  bench.reset(4);
  bench.run(1000);
  std::printf("  %llu cycles of pins checked\n", static_cast<unsigned long long>(scrambler.checked()));
  context.require(scrambler.checked() == 1004, "every cycle checked");
}

// Upstream master to DRAM model through the Verilated wires. Reads and writes
// use separate regions because the wires do not order them.
void adapter_passthrough_traffic(TestContext& context) {
  constexpr uint64_t kReadRegion = 0x10000;
  constexpr uint64_t kWriteRegion = 0x20000;
  constexpr uint64_t kBytes = 32 * 1024;
  VerilatedContext verilated;
  Wires top(&verilated);
  VerilatedSlice<Wires> dut(top);
  Bench bench(context.errors);
  bench.set_dut(&dut);

  UpMasterConfig master_config;
  master_config.early_w = false;
  UpstreamMaster master(bench, bench.pins.up, mix64(context.seed), master_config);
  DramConfig dram_config;
  dram_config.format = DramFormat::kGeneric;
  dram_config.latency_min = 5;
  dram_config.latency_max = 40;
  dram_config.arready = dram_config.awready = dram_config.wready = 0.7;
  dram_config.r_gap = 0.1;
  dram_config.unique_ids = false;
  dram_config.no_overlap = false;
  dram_config.check_reset_drain = false;
  DramModel dram(bench, bench.pins.down, mix64(context.seed + 1), dram_config);
  dram.memory().set_fill(hash_fill(context.seed));
  FlatMemory expected(hash_fill(context.seed));
  UpstreamScoreboard scoreboard(bench, bench.pins.up, expected);
  scoreboard.set_slice_rules(false);
  AxiProtocolChecker up_checker(bench, bench.pins.up, "up", AxiProtocolChecker::ResetSide::kSlave);
  AxiProtocolChecker down_checker(bench, bench.pins.down, "down",
                                  AxiProtocolChecker::ResetSide::kMaster);
  for (Agent* agent : std::initializer_list<Agent*>{&master, &dram, &scoreboard, &up_checker,
                                                    &down_checker})
    bench.attach(*agent);
  bench.watchdog.set_outstanding([&] { return scoreboard.held(); });
  bench.reset(4);

  // Reads of one region and writes of another
  TrafficConfig reads;
  reads.base = kReadRegion;
  reads.bytes = kBytes;
  reads.write_share = 0.0;
  reads.unsupported_share = 0.0;
  TrafficConfig writes = reads;
  writes.base = kWriteRegion;
  writes.write_share = 1.0;
  TrafficGenerator read_traffic(context.seed + 2, reads);
  TrafficGenerator write_traffic(context.seed + 3, writes);
  for (unsigned i = 0; i < 4000; ++i) {
    master.push(read_traffic.next());
    master.push(write_traffic.next());
  }
  context.require(bench.run_until([&] { return master.idle(); }, 200000, "traffic answered"),
                  "traffic drained");
  scoreboard.finish();
  std::printf("  %llu reads, %llu writes checked in %llu cycles\n",
              static_cast<unsigned long long>(scoreboard.reads_checked()),
              static_cast<unsigned long long>(scoreboard.writes_checked()),
              static_cast<unsigned long long>(bench.cycle()));
  context.require(scoreboard.reads_checked() == 4000 && scoreboard.writes_checked() == 4000,
                  "every request checked");
  context.require(dram.memory().compare_known(expected, kWriteRegion, kBytes) == 0,
                  "DRAM holds the scoreboard's writes");
}

}  // namespace

void register_verilated_tests(TestRegistry& registry) {
  registry.add("adapter_port_wiring", adapter_port_wiring, 81);
  registry.add("adapter_passthrough_traffic", adapter_passthrough_traffic, 82);
}

}  // namespace zf::selftest
