// Top-level test rig

#include "zf_top_rig.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vzf_slice__Syms.h"

namespace {

zf::top::Activity probe_counts;
std::vector<std::string> gate_names;
std::vector<uint64_t> gate_counts;

}  // namespace

// Activity probes, called from the bound probe modules
extern "C" void zf_top_probe_macro() { ++probe_counts.macro_enables; }
extern "C" int zf_top_probe_gate_id(const char* path) {
  gate_names.emplace_back(path);
  gate_counts.push_back(0);
  return int(gate_names.size() - 1);
}
extern "C" void zf_top_probe_gate(int id) {
  ++probe_counts.gate_open_cycles;
  ++gate_counts[size_t(id)];
}
extern "C" void zf_top_probe_paused() { ++probe_counts.paused_cycles; }

namespace zf::top {

Activity activity() { return probe_counts; }

const std::vector<uint64_t>& gate_open_counts() { return gate_counts; }

std::string gate_name(size_t gate) {
  std::string name = gate_names.at(gate);
  const size_t probe = name.rfind(".u_top_probe");
  if (probe != std::string::npos) name.erase(probe);
  return name;
}

bool downstream_response_gate(size_t gate) {
  static const std::string kResponseGate = ".u_mem_store.u_axi.u_response_gate";
  const std::string name = gate_name(gate);
  return name.size() >= kResponseGate.size() &&
         name.compare(name.size() - kResponseGate.size(), kResponseGate.size(), kResponseGate) == 0;
}

bool paused_in_next_cycle(Bench& bench) {
  const uint64_t before = probe_counts.paused_cycles;
  bench.step();
  return probe_counts.paused_cycles != before;
}

std::vector<uint8_t> design_state(Vzf_slice& top) {
  const auto* syms = top.rootp->vlSymsp;
  const auto* bytes = reinterpret_cast<const uint8_t*>(syms);
  return std::vector<uint8_t>(bytes, bytes + sizeof(*syms));
}

std::string variant_name(const char* base) { return std::string(kVariantU ? "u_" : "c_") + base; }

ULayout make_layout(uint64_t smt_size) {
  ULayout layout;
  layout.smt_size = smt_size;
  layout.smt_base = uint64_t(0x1) << 32;
  layout.heap_base = uint64_t(0x2) << 32;
  layout.heap_limit = layout.heap_base + 2 * smt_size;
  layout.stack_base = uint64_t(0x3) << 32;
  return layout;
}

void ReadLatencyMeter::observe() {
  if (bench_.in_reset()) return;
  const AxiPins& up = bench_.pins.up;

  // First beat of a burst ends the latency of the oldest read of its ID
  if (up.r.fire()) {
    auto& queue = accepted_[up.r.id & (kIdCount - 1)];
    if (!in_burst_ && !queue.empty()) {
      latencies.push_back(bench_.cycle() - queue.front());
      queue.pop_front();
    }
    in_burst_ = !up.r.last;
  }
  if (up.ar.fire()) accepted_[up.ar.id & (kIdCount - 1)].push_back(bench_.cycle());
}

void ReadLatencyMeter::on_reset() {
  for (auto& queue : accepted_) queue.clear();
  in_burst_ = false;
}

void DownstreamMeter::observe() {
  if (bench_.in_reset()) return;
  const AxiPins& down = bench_.pins.down;
  constexpr uint8_t kMetaId = 0x20;

  // Read data and outstanding block reads
  if (down.r.fire()) {
    const unsigned id = down.r.id & (kIdCount - 1);
    if (beats_left_[id] && --beats_left_[id] == 0 && !(id & kMetaId) && reads_outstanding)
      --reads_outstanding;
  }
  if (down.ar.fire()) {
    const uint64_t bytes = uint64_t(down.ar.len + 1) * kBeatBytes;
    read_bytes += bytes;
    const uint64_t addr = down.ar.addr;
    if (layout && addr >= layout->smt_base && addr < layout->smt_base + layout->smt_bytes())
      smt_read_bytes += bytes;
    else if (layout && addr >= layout->stack_base &&
             addr < layout->stack_base + layout->stack_bytes())
      stack_read_bytes += bytes;
    else {
      data_read_bytes += bytes;
      ++data_reads_by_beats[std::min<unsigned>(down.ar.len + 1u, 4)];
    }
    beats_left_[down.ar.id & (kIdCount - 1)] = down.ar.len + 1u;
    if (down.ar.id & kMetaId) {
      meta_read_bytes += bytes;
    } else if (++reads_outstanding > max_reads_outstanding) {
      max_reads_outstanding = reads_outstanding;
    }
  }

  // Metadata writes and their last response
  if (down.aw.fire()) write_bytes += uint64_t(down.aw.len + 1) * kBeatBytes;
  if (down.aw.fire() && (down.aw.id & kMetaId)) ++meta_writes;
  if (down.b.fire() && (down.b.id & kMetaId)) last_meta_b = bench_.cycle();
}

void CycleLimit::observe() {
  if (bench_.cycle() >= limit_)
    bench_.stop("top.cycle_limit", strf("test ran past its limit of %llu cycles",
                                        static_cast<unsigned long long>(limit_)));
}

void CheckedSlice::clock_edge() {
  VerilatedSlice<Vzf_slice>::clock_edge();
  if (context_.gotError()) {
    errors_.fail("rtl.assertion", "an assertion or $error in the design fired (see above)");
    context_.gotError(false);
  }
  if (context_.gotFinish()) {
    errors_.fail("rtl.finish", "the design called $finish");
    context_.gotFinish(false);
  }
}

TopRig::TopRig(TestContext& test_context, const RigOptions& rig_options)
    : context(test_context), options(rig_options), layout(make_layout(rig_options.smt_size)) {
  // Flops and RAMs start from values drawn from the seed
  verilated = std::make_unique<VerilatedContext>();
  verilated->fatalOnError(false);
  // ZF_TOP_RAND_RESET=0 starts from zeros instead, to tell initial-value faults apart
  const char* rand_reset = std::getenv("ZF_TOP_RAND_RESET");
  verilated->randReset(rand_reset ? std::atoi(rand_reset) : 2);
  verilated->randSeed(int(mix64(options.power_up_seed.value_or(context.seed)) & 0x7FFFFFFF));
  top = std::make_unique<Vzf_slice>(verilated.get());
  dut = std::make_unique<CheckedSlice>(*verilated, *top, context.errors);

  // Environment and back-pressure
  EnvConfig config;
  config.variant_u = kVariantU;
  config.layout = layout;
  config.watchdog_cycles = options.watchdog;
  config.dram.latency_min = options.dram_min;
  config.dram.latency_max = options.dram_max;
  config.dram.reorder = options.reorder;
  if (options.backpressure) {
    config.dram.arready = config.dram.awready = config.dram.wready = 0.8;
    config.dram.r_gap = config.dram.b_gap = 0.1;
  } else {
    config.master.ar_gap = config.master.aw_gap = config.master.w_gap = 0.0;
    config.master.rready = config.master.bready = 1.0;
  }
  env = std::make_unique<SliceEnv>(context, dut.get(), config);
  latency = std::make_unique<ReadLatencyMeter>(env->bench);
  downstream = std::make_unique<DownstreamMeter>(env->bench);
  if (kVariantU) downstream->layout = &layout;
  cycle_limit = std::make_unique<CycleLimit>(env->bench, options.cycle_limit);
  env->bench.attach(*latency);
  env->bench.attach(*downstream);
  env->bench.attach(*cycle_limit);
  if (kVariantU) {
    decoder = std::make_unique<UMemoryDecoder>(env->dram.memory(), layout, context.errors);
    decoder_reset = std::make_unique<Watcher>([] {}, [this] { decoder->forget_runs(); });
    env->bench.attach(*decoder_reset);
  }
  std::printf("  seed %llu, %s, %u sets\n", static_cast<unsigned long long>(context.seed),
              kVariantU ? "variant U" : "variant C", kNumSets);
  if (options.power_up_seed)
    std::printf("  power-up seed %llu\n", static_cast<unsigned long long>(*options.power_up_seed));
}

TopRig::~TopRig() {
  top->final();
  // Clear the bench's clock from the errors, which outlive the rig when a case runs several
  context.errors.set_clock(nullptr);
}

bool TopRig::start(bool comp_enable) {
  bench().reset(8);
  return enable(comp_enable);
}

bool TopRig::enable(bool comp_enable) {
  // Initialization bound plus margin; variant U adds the SMT clear
  const uint64_t limit = 4 * kNumSets + 2000 + (kVariantU ? 40 * (layout.smt_size / 512) : 0);
  const bool up = regs().bring_up(kVariantU ? &layout : nullptr, limit, comp_enable);
  context.require(up, "enable sequence completes");
  if (up)
    std::printf("  enabled at cycle %llu\n", static_cast<unsigned long long>(bench().cycle()));
  return up;
}

bool TopRig::drain(uint64_t limit) {
  const bool done = env->drain(limit);
  context.require(done, "every request answered");
  return done;
}

bool TopRig::run_one(const UpRequest& request, uint64_t limit) {
  master().push(request);
  return drain(limit);
}

void TopRig::finish() {
  drain();
  env->finish();
  std::printf("  %llu reads, %llu writes, %llu unsupported checked; %llu cycles\n",
              static_cast<unsigned long long>(env->scoreboard.reads_checked()),
              static_cast<unsigned long long>(env->scoreboard.writes_checked()),
              static_cast<unsigned long long>(env->scoreboard.unsupported_checked()),
              static_cast<unsigned long long>(bench().cycle()));
}

bool TopRig::wait_counter(uint16_t offset, uint32_t value, uint64_t limit) {
  const uint64_t start_cycle = bench().cycle();
  while (bench().cycle() - start_cycle < limit && !bench().stopped())
    if (counter(offset) >= value) return true;
  context.errors.fail("top.counter_wait", strf("counter 0x%03x did not reach %u in %llu cycles",
                                               offset, value,
                                               static_cast<unsigned long long>(limit)));
  return false;
}

bool TopRig::settle(uint64_t limit) {
  return regs().wait_status(ZF_STATUS_BACKGROUND_PAUSED_MASK, limit, "STATUS.BACKGROUND_PAUSED");
}

bool TopRig::maintain(unsigned op, bool whole, uint64_t block_addr, uint64_t limit) {
  const bool done = regs().maintain(op, whole, block_addr, limit);
  context.require(done, strf("maintenance op %u%s completes", op, whole ? " (whole)" : ""));
  return done;
}

bool TopRig::wait_maint_idle(uint64_t limit) {
  const uint64_t start_cycle = bench().cycle();
  while (!bench().stopped() && bench().cycle() - start_cycle < limit)
    if (!(regs().read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK)) return true;
  context.errors.fail("top.maint_busy", "MAINT_BUSY did not fall");
  return false;
}

void TopRig::push_sector_writes(Random& random, uint64_t base, uint64_t blocks, unsigned ids) {
  for (uint64_t i = 0; i < blocks; ++i)
    master().push(write_full(uint8_t(i % ids), base + kBlockBytes * i, random_sector(random)));
}

void TopRig::push_compressible(uint64_t base, unsigned count) {
  const auto sector = one_segment_sector();
  for (unsigned i = 0; i < count; ++i) {
    master().push(write_full(uint8_t(i), base + kBlockBytes * i, sector));
    master().push(write_full(uint8_t(i), base + kBlockBytes * i + kSectorBytes, sector));
  }
}

bool TopRig::store_raw_blocks(Random& random, const std::vector<uint64_t>& blocks,
                              uint64_t limit) {
  std::printf("  %zu blocks written with random data and cleaned to DRAM first\n", blocks.size());
  for (size_t i = 0; i < blocks.size(); ++i) {
    const uint8_t id = uint8_t(i % kIdCount);
    master().push(write_full(id, blocks[i], random_sector(random)));
    master().push(write_full(id, blocks[i] + kSectorBytes, random_sector(random)));
  }
  if (!drain(limit)) return false;
  if (!maintain(ZF_MAINT_OP_CLEAN_INVALIDATE, true, 0, limit) || !settle(100000)) return false;
  std::printf("  blocks stored at cycle %llu\n", static_cast<unsigned long long>(bench().cycle()));
  return true;
}

unsigned TopRig::compare_memory(uint64_t base, uint64_t bytes) {
  if (kVariantU) {
    const unsigned bad = decoder->compare(expected(), base, bytes);
    std::printf("  DRAM decoded through the SMT: %u of %llu blocks bad, %zu blocks with runs "
                "tracked\n",
                bad, static_cast<unsigned long long>(bytes / kBlockBytes),
                decoder->blocks_with_runs());
    return bad;
  }
  uint64_t first = 0;
  const uint64_t differ = dram().memory().compare_known(expected(), base, bytes, &first);
  std::printf("  DRAM compared flat: %llu bytes differ\n", static_cast<unsigned long long>(differ));
  if (differ)
    context.errors.fail("top.dram_compare",
                        strf("%llu bytes of DRAM differ from the scoreboard, first at 0x%012llx",
                             static_cast<unsigned long long>(differ),
                             static_cast<unsigned long long>(first)));
  return unsigned(differ);
}

unsigned TopRig::checkpoint(uint64_t base, uint64_t bytes, uint64_t limit) {
  if (!drain()) return ~0u;
  std::printf("  checkpoint at cycle %llu: whole-slice clean\n",
              static_cast<unsigned long long>(bench().cycle()));
  if (!maintain(ZF_MAINT_OP_CLEAN, true, 0, limit)) return ~0u;
  const unsigned bad = compare_memory(base, bytes);
  context.require(bad == 0, "memory agrees with the scoreboard at the checkpoint");
  return bad;
}

void TopRig::expect_dram_copy(uint64_t block_addr) {
  uint8_t block[kBlockBytes];
  dram().memory().read_bytes(block_addr, block, kBlockBytes);
  expected().write_bytes(block_addr, block, kBlockBytes);
}

uint64_t block_in_set(uint64_t tag, unsigned set) { return (tag * kNumSets + set) * kBlockBytes; }

std::array<uint8_t, kSectorBytes> one_segment_sector() {
  std::array<uint8_t, kSectorBytes> data;
  for (unsigned i = 0; i < kSectorBytes; i += 4) {
    const uint32_t word = 0x12345678;
    std::memcpy(&data[i], &word, 4);
  }
  return data;
}

std::array<uint8_t, kSectorBytes> random_sector(Random& random) {
  std::array<uint8_t, kSectorBytes> data;
  for (uint8_t& byte : data) byte = uint8_t(random.next());
  return data;
}

UpRequest write_full(uint8_t id, uint64_t addr, const std::array<uint8_t, kSectorBytes>& data) {
  return UpRequest::write_sector(id, addr, data.data(), ~uint64_t(0));
}

UpRequest write_strobed(uint8_t id, uint64_t addr, const std::array<uint8_t, kSectorBytes>& data,
                        uint64_t strobe, uint8_t burst) {
  return UpRequest::write_sector(id, addr, data.data(), strobe, burst);
}

uint64_t smt_line_address(const ULayout& layout, uint64_t block_addr) {
  return (layout.smt_base + ZF_SMT_ENTRY_BYTES * (block_addr / kBlockBytes)) & ~uint64_t(kBeatBytes - 1);
}

void fail_block_while(TopRig& rig, const uint64_t& block_addr, const bool& failing) {
  rig.env->scoreboard.set_hook([&block_addr, &failing](const UpTxn& txn) {
    Outcome outcome;
    if (failing && txn.addr / kBlockBytes == block_addr / kBlockBytes) {
      outcome.resp = Expect::kSlverr;
      outcome.error_bytes = ~uint64_t(0);
      outcome.effect = WriteEffect::kDiscard;
    }
    return outcome;
  });
}

void print_figure(const char* name, double value, const char* target) {
  std::printf("figure: %s = %.4g (target %s)\n", name, value, target);
}

// Block of a given codec size: a few distinct words repeated, drawn until the size fits
codec::Block block_of_size(Random& random, unsigned size) {
  for (unsigned attempt = 0; attempt < 100000; ++attempt) {
    codec::Block block{};
    if (size == 0) return block;
    const unsigned distinct = size == 1 ? 1 : unsigned(random.range(2, size == 4 ? 32 : 20));
    std::vector<uint32_t> words(distinct);
    for (uint32_t& word : words) word = uint32_t(random.next()) | 1u;
    for (unsigned w = 0; w < 32; ++w) {
      const uint32_t word = words[random.below(distinct)];
      std::memcpy(&block[4 * w], &word, 4);
    }
    if (codec::compress(block).size == size) return block;
  }
  return codec::Block{};
}

}  // namespace zf::top
