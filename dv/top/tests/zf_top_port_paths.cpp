// Input-to-output paths of the AXI ports

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Outputs of the upstream port, as the master sees them
bool same_up_outputs(const AxiPins& a, const AxiPins& b) {
  return a.aw.ready == b.aw.ready && a.w.ready == b.w.ready && a.ar.ready == b.ar.ready &&
         a.b.valid == b.b.valid && a.b.same_payload(b.b) && a.r.valid == b.r.valid &&
         a.r.same_payload(b.r);
}

// Outputs of the downstream port, as the memory sees them
bool same_down_outputs(const AxiPins& a, const AxiPins& b) {
  return a.aw.valid == b.aw.valid && a.aw.same_payload(b.aw) && a.w.valid == b.w.valid &&
         a.w.same_payload(b.w) && a.ar.valid == b.ar.valid && a.ar.same_payload(b.ar) &&
         a.b.ready == b.b.ready && a.r.ready == b.r.ready;
}

std::string up_outputs(const AxiPins& p) {
  return strf("awready %d arready %d wready %d bvalid %d rvalid %d", p.aw.ready, p.ar.ready,
              p.w.ready, p.b.valid, p.r.valid);
}

std::string down_outputs(const AxiPins& p) {
  return strf("awvalid %d wvalid %d arvalid %d bready %d rready %d", p.aw.valid, p.w.valid,
              p.ar.valid, p.b.ready, p.r.ready);
}

struct Change {
  std::string name;
  std::function<void(AxiPins&)> apply;
};

// Changes inputs of one port between clock edges and checks that no output of
// that port moves. Every change starts from the pins as the agents drove them,
// and the model is evaluated again with those pins before the edge.
class PathProbe : public Agent {
 public:
  PathProbe(TestContext& context, Bench& bench, Dut& dut, bool upstream)
      : context_(context), bench_(bench), dut_(dut), upstream_(upstream) {}

  bool enabled = false;
  uint64_t probed_cycles = 0;
  uint64_t probed_r_beats = 0;
  uint64_t changes_tried = 0;
  uint64_t paths_seen = 0;
  // Longest runs of m_axi_rready and m_axi_bready low, and the cycles low
  uint64_t rready_low_run = 0;
  uint64_t bready_low_run = 0;
  uint64_t rready_low_cycles = 0;
  uint64_t bready_low_cycles = 0;

  // Tries one change now and reports whether the port's outputs stayed put
  bool try_change(const Change& change) {
    AxiPins& port = upstream_ ? bench_.pins.up : bench_.pins.down;
    const SlicePins saved = bench_.pins;
    dut_.evaluate(bench_.pins);
    const AxiPins before = port;
    change.apply(port);
    dut_.evaluate(bench_.pins);
    const AxiPins after = port;
    bench_.pins = saved;
    dut_.evaluate(bench_.pins);
    ++changes_tried;

    const bool same = upstream_ ? same_up_outputs(before, after) : same_down_outputs(before, after);
    if (!same) {
      ++paths_seen;
      if (paths_seen <= 8) {
        const std::string from = upstream_ ? up_outputs(before) : down_outputs(before);
        const std::string to = upstream_ ? up_outputs(after) : down_outputs(after);
        std::printf("  cycle %llu: %s moved the outputs from (%s) to (%s)\n",
                    static_cast<unsigned long long>(bench_.cycle()), change.name.c_str(),
                    from.c_str(), to.c_str());
      }
      context_.errors.fail(upstream_ ? "paths.up" : "paths.down",
                           strf("%s changed an output of the same port between clock edges",
                                change.name.c_str()));
    }
    return same;
  }

  void observe() override {
    if (!enabled || bench_.in_reset()) return;
    ++probed_cycles;
    if (!upstream_) count_low_ready();
    for (const Change& change : upstream_ ? up_changes() : down_changes()) try_change(change);
    if (!upstream_ && bench_.pins.down.r.valid) {
      // Every ID selects its own beat count, so the beat's segment and fill
      // bank change with it
      ++probed_r_beats;
      for (unsigned id = 0; id < kIdCount; ++id)
        try_change({strf("m_axi_rid %u", id), [id](AxiPins& p) { p.r.id = uint8_t(id); }});
    }
  }

 private:
  void count_low_ready() {
    const AxiPins& down = bench_.pins.down;
    rready_run_ = down.r.ready ? 0 : rready_run_ + 1;
    bready_run_ = down.b.ready ? 0 : bready_run_ + 1;
    rready_low_cycles += !down.r.ready;
    bready_low_cycles += !down.b.ready;
    rready_low_run = std::max(rready_low_run, rready_run_);
    bready_low_run = std::max(bready_low_run, bready_run_);
  }

  static std::vector<Change> up_changes() {
    return {
        {"s_axi_awvalid", [](AxiPins& p) { p.aw.valid = !p.aw.valid; }},
        {"s_axi_awaddr", [](AxiPins& p) { p.aw.addr ^= 0x1040; }},
        {"s_axi_awid", [](AxiPins& p) { p.aw.id ^= 0x15; }},
        {"s_axi_awlen", [](AxiPins& p) { p.aw.len ^= 0x2; }},
        {"s_axi_wvalid", [](AxiPins& p) { p.w.valid = !p.w.valid; }},
        {"s_axi_wdata", [](AxiPins& p) { p.w.data[3] ^= 0x5A; }},
        {"s_axi_wstrb", [](AxiPins& p) { p.w.strb ^= 0xF0F0F0F0u; }},
        {"s_axi_wlast", [](AxiPins& p) { p.w.last = !p.w.last; }},
        {"s_axi_bready", [](AxiPins& p) { p.b.ready = !p.b.ready; }},
        {"s_axi_arvalid", [](AxiPins& p) { p.ar.valid = !p.ar.valid; }},
        {"s_axi_araddr", [](AxiPins& p) { p.ar.addr ^= 0x1040; }},
        {"s_axi_arid", [](AxiPins& p) { p.ar.id ^= 0x15; }},
        {"s_axi_arvalid and s_axi_awvalid",
         [](AxiPins& p) {
           p.ar.valid = !p.ar.valid;
           p.aw.valid = !p.aw.valid;
         }},
        {"s_axi_rready", [](AxiPins& p) { p.r.ready = !p.r.ready; }},
    };
  }

  static std::vector<Change> down_changes() {
    return {
        {"m_axi_awready", [](AxiPins& p) { p.aw.ready = !p.aw.ready; }},
        {"m_axi_wready", [](AxiPins& p) { p.w.ready = !p.w.ready; }},
        {"m_axi_bvalid", [](AxiPins& p) { p.b.valid = !p.b.valid; }},
        {"m_axi_bid", [](AxiPins& p) { p.b.id ^= 0x15; }},
        {"m_axi_bresp", [](AxiPins& p) { p.b.resp ^= 0x2; }},
        {"m_axi_arready", [](AxiPins& p) { p.ar.ready = !p.ar.ready; }},
        {"m_axi_rvalid", [](AxiPins& p) { p.r.valid = !p.r.valid; }},
        {"m_axi_rdata", [](AxiPins& p) { p.r.data[5] ^= 0xA5; }},
        {"m_axi_rresp", [](AxiPins& p) { p.r.resp ^= 0x2; }},
        {"m_axi_rlast", [](AxiPins& p) { p.r.last = !p.r.last; }},
    };
  }

  TestContext& context_;
  Bench& bench_;
  Dut& dut_;
  bool upstream_;
  uint64_t rready_run_ = 0;
  uint64_t bready_run_ = 0;
};

// Reads, writes, hits and misses with back-pressure on both ports
void random_traffic(TopRig& rig, uint64_t seed, unsigned requests) {
  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 2 * kArrayBytes;
  TrafficGenerator generator(seed, traffic);
  for (unsigned i = 0; i < requests; ++i) rig.master().push(generator.next());
  rig.drain(400000);
}

// AR and AW pins changed while one request-table entry is left
void last_entry_probes(TopRig& rig, PathProbe& probe, const char* when) {
  const AxiPins& up = rig.bench().pins.up;
  const uint64_t seen = probe.paths_seen;
  rig.context.require(rig.master().outstanding() == kHeldLimit - 1,
                      strf("63 requests held when probing (%u)", rig.master().outstanding()));
  auto aw_alone = [](AxiPins& p) {
    p.aw.valid = true;
    p.aw.id = 40;
    p.aw.addr = 0x80000;
    p.aw.len = 1;
    p.aw.size = 5;
    p.aw.burst = kBurstIncr;
    p.ar.valid = false;
  };
  auto ar_alone = [](AxiPins& p) {
    p.ar.valid = true;
    p.ar.id = 41;
    p.ar.addr = 0x80080;
    p.ar.len = 1;
    p.ar.size = 5;
    p.ar.burst = kBurstIncr;
    p.aw.valid = false;
  };

  // Show one channel alone, then raise the other before the edge
  SlicePins& pins = rig.bench().pins;
  const SlicePins saved = pins;
  aw_alone(pins.up);
  probe.try_change({"s_axi_arvalid raised after a lone AW", [&](AxiPins& p) {
                      ar_alone(p);
                      p.aw.valid = true;
                    }});
  pins = saved;
  ar_alone(pins.up);
  probe.try_change({"s_axi_awvalid raised after a lone AR", [&](AxiPins& p) {
                      aw_alone(p);
                      p.ar.valid = true;
                    }});
  pins = saved;
  rig.dut->evaluate(pins);
  std::printf("  %s: %llu paths from the AR and AW valids (arready %d, awready %d as driven)\n",
              when, static_cast<unsigned long long>(probe.paths_seen - seen), up.ar.ready,
              up.aw.ready);
}

// Lets exactly one read answer through, so that one entry frees
bool free_one_entry(TopRig& rig) {
  UpstreamMaster& master = rig.master();
  const uint64_t done = master.reads_done();
  const double bready = master.config().bready;
  master.config().bready = 0.0;
  master.hold_responses(false);
  const bool freed = rig.bench().run_until([&] { return master.reads_done() != done; }, 20000,
                                           "one read answered");
  master.hold_responses(true);
  master.config().bready = bready;
  rig.bench().run(8);
  rig.context.require(master.reads_done() == done + 1, "exactly one read answered");
  return freed;
}

// Upstream port: 63 reads held, then AR and AW changed between edges while
// the last entry is free, once for each turn of the last entry, then random
// traffic with every upstream input changed between edges
void up_port_paths(TestContext& context) {
  TopRig rig(context, RigOptions().steady());
  if (!rig.start()) return;
  Bench& bench = rig.bench();
  UpstreamMaster& master = rig.master();
  PathProbe probe(context, bench, *rig.dut, true);
  bench.attach(probe);

  // Hold 63 reads, which leaves one entry
  std::printf("  holding %u reads with rready low\n", kHeldLimit - 1);
  master.hold_responses(true);
  for (unsigned i = 0; i < kHeldLimit - 1; ++i)
    master.push(UpRequest::read(uint8_t(i % kIdCount), 0x10000 + uint64_t(i) * kBlockBytes));
  bench.run_until([&] { return master.accepted() == kHeldLimit - 1; }, 20000, "63 reads accepted");
  bench.run(1500);
  last_entry_probes(rig, probe, "one entry left, none taken yet");

  // An AR takes the last entry, then one entry frees
  master.push(UpRequest::read(50, 0x60000));
  bench.run_until([&] { return master.accepted() == kHeldLimit; }, 2000, "the last entry taken by AR");
  bench.run(200);
  context.require(!bench.pins.up.ar.ready && !bench.pins.up.aw.ready,
                  "arready and awready low with every entry held");
  if (!free_one_entry(rig)) return;
  last_entry_probes(rig, probe, "one entry left after an AR took the last");

  // An AW takes the last entry, then one entry frees
  Random random(context.seed);
  master.push(write_full(51, 0x61000, random_sector(random)));
  bench.run_until([&] { return master.accepted() == kHeldLimit + 1; }, 2000,
                  "the last entry taken by AW");
  bench.run(200);
  if (!free_one_entry(rig)) return;
  last_entry_probes(rig, probe, "one entry left after an AW took the last");

  master.hold_responses(false);
  rig.drain();

  // Every upstream input changed on every cycle of random traffic
  std::printf("  random traffic with every upstream input changed between edges\n");
  rig.env->master.set_config(UpMasterConfig{});
  probe.enabled = true;
  random_traffic(rig, context.seed, 600);
  probe.enabled = false;
  std::printf("  %llu cycles probed, %llu changes tried, %llu moved an output\n",
              static_cast<unsigned long long>(probe.probed_cycles),
              static_cast<unsigned long long>(probe.changes_tried),
              static_cast<unsigned long long>(probe.paths_seen));
  context.require(probe.probed_cycles > 1000, "random traffic probed for over 1000 cycles");
  rig.finish();
}

// Downstream port: fills among store-backs and growths, then random traffic,
// with every downstream input changed between edges and every offered R beat
// tried with every ID
void down_port_paths(TestContext& context) {
  TopRig rig(context, RigOptions().latency(10, 30));
  if (!rig.start()) return;
  Bench& bench = rig.bench();
  PathProbe probe(context, bench, *rig.dut, false);
  bench.attach(probe);

  // Compressed blocks, whose store-backs and growths write the fill buffer
  // from the tag pipeline while fills arrive
  constexpr unsigned kBlocks = 64;
  const uint64_t compressed = 2 * kArrayBytes;
  const uint64_t fresh = compressed + 2 * kBlocks * kBlockBytes;
  std::printf("  %u compressible blocks written, then read and written among misses\n",
              2 * kBlocks);
  rig.push_compressible(compressed, 2 * kBlocks);
  if (!rig.drain()) return;

  // Referenced blocks are offered for recompression as misses elsewhere tick
  for (unsigned i = 0; i < 2 * kBlocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), compressed + i * kBlockBytes));
  if (!rig.drain()) return;
  const uint64_t ticks = fresh + 2 * kBlocks * kBlockBytes;
  for (unsigned i = 0; i < 4 * kBlocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i % kIdCount), ticks + i * kBlockBytes));
  if (!rig.drain() || !rig.settle(200000)) return;
  const uint32_t recompressed = rig.counter(ZF_CNT_RECOMP_COMMITTED);
  const uint32_t store_backs = rig.counter(ZF_CNT_STORE_BACKS);
  const uint32_t growths = rig.counter(ZF_CNT_GROWTH_INSTALLS);
  probe.enabled = true;
  Random random(context.seed);
  for (unsigned i = 0; i < kBlocks; ++i) {
    const uint8_t id = uint8_t(i % (kIdCount / 2));
    rig.master().push(UpRequest::read(id, compressed + i * kBlockBytes));
    rig.master().push(UpRequest::read(uint8_t(id + kIdCount / 2), fresh + i * kBlockBytes));
    rig.master().push(write_full(id, compressed + (kBlocks + i) * kBlockBytes,
                                 random_sector(random)));
    rig.master().push(UpRequest::read(uint8_t(id + kIdCount / 2),
                                      fresh + (kBlocks + i) * kBlockBytes));
  }
  rig.drain();
  probe.enabled = false;
  const uint32_t new_store_backs = rig.counter(ZF_CNT_STORE_BACKS) - store_backs;
  const uint32_t new_growths = rig.counter(ZF_CNT_GROWTH_INSTALLS) - growths;
  std::printf("  %u blocks recompressed before, then %u store-backs and %u growths among the "
              "misses\n",
              recompressed, new_store_backs, new_growths);
  context.require(new_store_backs + new_growths > 0, "store-backs or growths among the misses");

  probe.enabled = true;
  std::printf("  random traffic with every downstream input changed between edges\n");
  random_traffic(rig, context.seed, 800);
  probe.enabled = false;
  std::printf("  %llu cycles probed, %llu R beats tried with every ID, %llu changes tried, "
              "%llu moved an output\n",
              static_cast<unsigned long long>(probe.probed_cycles),
              static_cast<unsigned long long>(probe.probed_r_beats),
              static_cast<unsigned long long>(probe.changes_tried),
              static_cast<unsigned long long>(probe.paths_seen));
  std::printf("  m_axi_rready low %llu cycles, at most %llu in a row; m_axi_bready low %llu "
              "cycles, at most %llu in a row\n",
              static_cast<unsigned long long>(probe.rready_low_cycles),
              static_cast<unsigned long long>(probe.rready_low_run),
              static_cast<unsigned long long>(probe.bready_low_cycles),
              static_cast<unsigned long long>(probe.bready_low_run));
  context.require(probe.probed_r_beats > 500, "over 500 R beats probed");
  rig.finish();
}

}  // namespace

void register_port_path_tests(TestRegistry& registry) {
  registry.add(variant_name("up_port_paths"), up_port_paths, 1301);
  registry.add(variant_name("down_port_paths"), down_port_paths, 1302);
}

}  // namespace zf::top
