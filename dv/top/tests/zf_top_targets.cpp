// Target measurements on the stated workloads

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <unordered_map>
#include <unordered_set>

#include "zf_slice_model.h"
#include "zf_top_rig.h"
#include "zf_workload.h"

namespace zf::top {

namespace {

using workload::IntegerForm;
using workload::Kind;

// Windows of the decompression share in the RTL run, an eighth of the stated
// ones, so the full-size run stays within a few minutes
constexpr uint64_t kShareWarmup = workload::kShareWarmupRequests / 8;
constexpr uint64_t kShareMeasured = workload::kShareMeasuredRequests / 8;

std::string output_dir() {
  const char* dir = std::getenv("ZF_TOP_OUT");
  return dir ? dir : "build/top_tests";
}

// Places a block in DRAM, the scoreboard and the model
void preload(TopRig& rig, model::SliceModel* model, uint64_t block, const workload::Block& data) {
  rig.dram().memory().write_bytes(block, data.data(), kBlockBytes);
  rig.expected().write_bytes(block, data.data(), kBlockBytes);
  if (model) {
    model::Block copy;
    std::memcpy(copy.data(), data.data(), kBlockBytes);
    model->flat_dram().preload(block, copy);
  }
}

UpRequest from_workload(const workload::Request& request, uint8_t id) {
  if (request.write) return UpRequest::write_sector(id, request.addr, request.data.data(), request.strobes);
  return UpRequest::read(id, request.addr);
}

// Requests accepted while an older request to their block is still
// unanswered. In variant C a fill read of the block during that time marks
// the older request as a miss, so a request behind it merged into its MSHR
// and was counted as a miss, where a one-at-a-time run would hit. Fills of a
// block soon after its previous fill are counted as well.
class SameBlockMeter : public Agent {
 public:
  explicit SameBlockMeter(Bench& bench) : bench_(bench) {}

  uint64_t reads = 0;
  uint64_t reads_behind = 0;
  uint64_t reads_behind_miss = 0;
  uint64_t writes_behind_miss = 0;
  uint64_t fills = 0;
  uint64_t early_refills = 0;
  static constexpr uint64_t kRefillWindow = 64;
  void clear() { reads = reads_behind = reads_behind_miss = writes_behind_miss = fills = early_refills = 0; }

  void observe() override {
    if (bench_.in_reset()) return;
    const AxiPins& up = bench_.pins.up;

    // Responses end their requests before new ones are counted
    if (up.r.fire() && up.r.last) release(reads_[up.r.id & (kIdCount - 1)], false);
    if (up.b.fire()) release(writes_[up.b.id & (kIdCount - 1)], true);
    if (up.ar.fire()) {
      ++reads;
      reads_behind += accept(up.ar.addr, reads_[up.ar.id & (kIdCount - 1)]);
    }
    if (up.aw.fire()) accept(up.aw.addr, writes_[up.aw.id & (kIdCount - 1)]);

    // Variant C fills: one 4-beat read per primary miss
    const AxiPins& down = bench_.pins.down;
    if (!kVariantU && down.ar.fire()) {
      const uint64_t block = (down.ar.addr & kAddrMask) / kBlockBytes;
      ++fills;
      const auto open = open_.find(block);
      if (open != open_.end()) missed_groups_.insert(open->second.group);
      const auto last = last_fill_.find(block);
      if (last != last_fill_.end() && accepted_ - last->second <= kRefillWindow) ++early_refills;
      last_fill_[block] = accepted_;
    }
  }

  void on_reset() override {
    open_.clear();
    last_fill_.clear();
    missed_groups_.clear();
    for (auto& queue : reads_) queue.clear();
    for (auto& queue : writes_) queue.clear();
  }

 private:
  struct Open {
    unsigned count = 0;
    uint64_t group = 0;
  };
  struct Held {
    uint64_t block = 0;
    uint64_t group = 0;
    bool behind = false;
  };

  // Returns whether the request waits behind an older one to its block
  bool accept(uint64_t addr, std::deque<Held>& queue) {
    const uint64_t block = (addr & kAddrMask) / kBlockBytes;
    Open& open = open_[block];
    const bool behind = open.count > 0;
    if (!behind) open.group = ++groups_;
    ++open.count;
    queue.push_back({block, open.group, behind});
    ++accepted_;
    return behind;
  }

  void release(std::deque<Held>& queue, bool write) {
    if (queue.empty()) return;
    const Held held = queue.front();
    queue.pop_front();
    if (held.behind && missed_groups_.count(held.group)) ++(write ? writes_behind_miss : reads_behind_miss);
    const auto open = open_.find(held.block);
    if (open != open_.end() && --open->second.count == 0) {
      missed_groups_.erase(open->second.group);
      open_.erase(open);
    }
  }

  Bench& bench_;
  uint64_t accepted_ = 0;
  uint64_t groups_ = 0;
  std::unordered_map<uint64_t, Open> open_;
  std::unordered_set<uint64_t> missed_groups_;
  std::unordered_map<uint64_t, uint64_t> last_fill_;
  std::array<std::deque<Held>, kIdCount> reads_;
  std::array<std::deque<Held>, kIdCount> writes_;
};

// Single-outstanding reads classified by the model
void read_hit_latency(TestContext& context) {
  RigOptions options;
  options.backpressure = false;
  options.dram_min = options.dram_max = 60;
  TopRig rig(context, options);
  rig.master().config().max_outstanding = 1;
  model::Config model_config;
  model_config.num_sets = kNumSets;
  model::SliceModel model(model_config);
  auto at = [](unsigned tag, unsigned set) { return workload::latency_addr(tag, set, kNumSets); };

  // Step 1: preload
  workload::Block compressible;
  for (unsigned i = 0; i < kBlockBytes; i += 4) {
    const uint32_t word = workload::kLatencyCompressedWord;
    std::memcpy(&compressible[i], &word, 4);
  }
  preload(rig, &model, at(workload::kLatencyCompressedTag, workload::kLatencyCompressedSet),
          compressible);
  auto random_block = [&](uint64_t addr) {
    return workload::make_block(Kind::Random, IntegerForm::SmallRange, workload::kLatencyDataSeed,
                                addr, 0);
  };
  for (unsigned t = 1; t <= 32; ++t)
    preload(rig, &model, at(t, workload::kLatencyChainSet),
            random_block(at(t, workload::kLatencyChainSet)));
  const uint64_t tick_block = at(workload::kLatencyTickTag, workload::kLatencyTickSet);
  preload(rig, &model, tick_block, random_block(tick_block));
  if (!rig.start()) return;

  auto measure = [&](uint64_t addr, model::Result* result) -> uint64_t {
    const size_t before = rig.latency->latencies.size();
    rig.run_one(UpRequest::read(0, addr));
    const model::Result predicted = model.read(addr);
    if (result) *result = predicted;
    return rig.latency->latencies.size() > before ? rig.latency->latencies.back() : ~uint64_t(0);
  };

  // Steps 2 and 3: the compressible block referenced, then recompressed by a tick
  const uint64_t compressed = at(workload::kLatencyCompressedTag, workload::kLatencyCompressedSet);
  measure(compressed, nullptr);
  measure(compressed + 64, nullptr);
  measure(tick_block, nullptr);
  rig.wait_counter(ZF_CNT_RECOMP_COMMITTED, 1, 20000);

  // Step 4: 32 misses build the chain of set 5
  for (unsigned t = 1; t <= 32; ++t) measure(at(t, workload::kLatencyChainSet), nullptr);
  rig.settle();

  // Step 5: measured reads
  model::Result result;
  const uint64_t primary = measure(at(1, workload::kLatencyChainSet), &result);
  context.require(result.outcome == model::Outcome::RawHit && result.links == 0,
                  "model: A(1, 5) is a raw primary hit");
  print_figure("read_hit_latency_primary", double(primary), "<= 12");
  context.require(primary <= 12, strf("raw primary hit latency %llu above 12",
                                      static_cast<unsigned long long>(primary)));
  for (unsigned k = 1; k <= 8; ++k) {
    const uint64_t latency = measure(at(33 - 2 * k, workload::kLatencyChainSet), &result);
    context.require(result.outcome == model::Outcome::RawHit && result.links == k,
                    strf("model: A(%u, 5) is a raw hit at chain position %u (model %u)",
                         33 - 2 * k, k, result.links));
    const std::string name = strf("read_hit_latency_chain_%u", k);
    const std::string target = strf("<= %u", 12 + k);
    print_figure(name.c_str(), double(latency), target.c_str());
    context.require(latency <= 12 + k, strf("raw hit at chain position %u: latency %llu", k,
                                            static_cast<unsigned long long>(latency)));
  }
  const uint32_t compressed_hits = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  const uint64_t latency = measure(compressed, &result);
  context.require(result.outcome == model::Outcome::CompressedHit,
                  "model: A(40, 6) is a compressed hit");
  context.require(rig.counter(ZF_CNT_COMPRESSED_READ_HITS) == compressed_hits + 1,
                  "the slice counts a compressed read hit");
  const std::string target = strf("<= %llu", static_cast<unsigned long long>(primary + 6));
  print_figure("read_hit_latency_compressed", double(latency), target.c_str());
  context.require(latency <= primary + 6, "compressed hit within 6 cycles of the raw hit");
  rig.finish();
}

// Activity from idle cycle 64 to 128 after a miss stream that fills the queue
void idle_power(TestContext& context) {
  RigOptions options;
  options.backpressure = false;
  options.dram_min = options.dram_max = 100;
  TopRig rig(context, options);
  for (unsigned i = 0; i < workload::kIdleBlocks; ++i) {
    const uint64_t block = kBlockBytes * i;
    const uint64_t miss = workload::kIdleMissBase + kBlockBytes * i;
    preload(rig, nullptr, block,
            workload::make_block(Kind::Pointer, IntegerForm::SmallRange, workload::kIdleDataSeed,
                                 block, 0));
    preload(rig, nullptr, miss,
            workload::make_block(Kind::Random, IntegerForm::SmallRange, workload::kIdleDataSeed,
                                 miss, 0));
  }
  if (!rig.start()) return;

  // Step 1: misses, then hits that set the reference bits
  for (unsigned i = 0; i < workload::kIdleBlocks; ++i)
    rig.run_one(UpRequest::read(0, kBlockBytes * i));
  for (unsigned i = 0; i < workload::kIdleBlocks; ++i)
    rig.run_one(UpRequest::read(0, kBlockBytes * i + 64));

  // Step 2: 64 misses in flight on IDs 0 to 63
  for (unsigned i = 0; i < workload::kIdleBlocks; ++i)
    rig.master().push(UpRequest::read(uint8_t(i), workload::kIdleMissBase + kBlockBytes * i));
  rig.drain();

  // Step 3: ports idle; compare the design state from idle cycle 64 on
  Bench& bench = rig.bench();
  const uint64_t idle_start = bench.cycle();
  bench.run(64);
  const std::vector<uint8_t> reference = design_state(*rig.top);
  const Activity before = activity();
  uint64_t changed_cycles = 0;
  uint64_t changed_bytes = 0;
  size_t first_offset = 0;
  for (unsigned cycle = 64; cycle < 128 && !bench.stopped(); ++cycle) {
    bench.step();
    const std::vector<uint8_t> now = design_state(*rig.top);
    uint64_t differ = 0;
    for (size_t i = 0; i < now.size(); ++i)
      if (now[i] != reference[i]) {
        if (!differ && !changed_cycles) first_offset = i;
        ++differ;
      }
    if (differ) ++changed_cycles;
    changed_bytes = std::max(changed_bytes, differ);
  }
  const Activity after = activity();
  std::printf("  idle window: cycles %llu to %llu after the last R beat; state %zu bytes\n",
              static_cast<unsigned long long>(64), static_cast<unsigned long long>(bench.cycle() - idle_start),
              reference.size());
  if (changed_cycles)
    std::printf("  model state changed in %llu cycles, up to %llu bytes, first at byte offset %zu\n",
                static_cast<unsigned long long>(changed_cycles),
                static_cast<unsigned long long>(changed_bytes), first_offset);
  print_figure("idle_macro_enables", double(after.macro_enables - before.macro_enables), "0");
  print_figure("idle_clock_gate_open_cycles",
               double(after.gate_open_cycles - before.gate_open_cycles), "0");
  print_figure("idle_state_changed_cycles", double(changed_cycles), "0");
  context.require(after.macro_enables == before.macro_enables, "no macro enabled while idle");
  context.require(after.gate_open_cycles == before.gate_open_cycles,
                  "no clock gate open while idle");
  context.require(changed_cycles == 0, "no flop toggles while idle");
  const uint32_t dropped = rig.counter(ZF_CNT_RECOMP_DROPPED);
  std::printf("  recompressions dropped %u, committed %u\n", dropped,
              rig.counter(ZF_CNT_RECOMP_COMMITTED));
  context.require(dropped > 0, "the miss stream filled the recompression queue");
  rig.finish();
}

// Compressed read hits over read hits on a working set of half the array.
// At full size this is the stated workload with the windows of the Target
// workloads document. The 128-set build runs a scaled copy with short windows.
void decompression_share(TestContext& context) {
  constexpr bool kFullSize = kNumSets == 1024;
  RigOptions options;
  options.backpressure = false;
  options.cycle_limit = kFullSize ? 40000000 : 2000000;
  TopRig rig(context, options);
  rig.master().config().max_outstanding = 1;
  if (!rig.start()) return;
  const uint64_t footprint = kArrayBytes / 2;
  const uint64_t warmup = kFullSize ? kShareWarmup : 2048;
  const uint64_t measured = kFullSize ? kShareMeasured : 4096;
  if (kFullSize)
    context.require(footprint == workload::kShareFootprint, "footprint is the stated 1 MiB");
  workload::DataMap map(footprint, workload::kShareDataSeed);
  std::printf("  %s workload: footprint %llu KiB, warm-up %llu, measured %llu requests\n",
              kFullSize ? "stated" : "scaled", static_cast<unsigned long long>(footprint >> 10),
              static_cast<unsigned long long>(warmup), static_cast<unsigned long long>(measured));

  // Write pass and warm-up, one request at a time
  Bench& bench = rig.bench();
  auto run_requests = [&](auto next, uint64_t count, uint8_t id, const char* what) {
    const uint64_t start_cycle = bench.cycle();
    for (uint64_t i = 0; i < count && !bench.stopped(); ++i) {
      rig.master().push(from_workload(next(), id));
      if ((i + 1) % 4096 == 0 || i + 1 == count) {
        if (!rig.drain(4000000)) return false;
        std::printf("  %s: %llu of %llu requests, %llu cycles\n", what,
                    static_cast<unsigned long long>(i + 1), static_cast<unsigned long long>(count),
                    static_cast<unsigned long long>(bench.cycle() - start_cycle));
        std::fflush(stdout);
      }
    }
    return !bench.stopped();
  };
  workload::WritePass pass(map);
  if (!run_requests([&] { return pass.next(); }, pass.length(), 0, "write pass")) return;
  workload::RequestStream stream(map, workload::kShareStreamSeed, true);
  if (!run_requests([&] { return stream.next(); }, warmup, 1, "warm-up")) return;

  // Measured window from cleared counters
  rig.regs().clear_counters();
  if (!run_requests([&] { return stream.next(); }, measured, 2, "measured")) return;
  const double hits = rig.counter(ZF_CNT_READ_HITS);
  const double compressed = rig.counter(ZF_CNT_COMPRESSED_READ_HITS);
  const uint32_t misses = rig.counter(ZF_CNT_READ_MISSES);
  std::printf("  read hits %.0f, compressed read hits %.0f, read misses %u, recompressions "
              "committed %u\n",
              hits, compressed, misses, rig.counter(ZF_CNT_RECOMP_COMMITTED));
  context.require(hits + misses == double(measured), "every measured read counted once");
  const double share = hits > 0 ? compressed / hits : 1.0;
  print_figure(kFullSize ? "decompression_share" : "decompression_share_scaled", share,
               "<= 0.05");
  context.require(hits > 0, "read hits counted");
  context.require(share <= 0.05, strf("decompression share %.4f above 0.05", share));
  rig.finish();
}

// DRAM read bytes per upstream read on the mixed workload: variant C without
// compression is the reference, variant U the measured build. The footprint is
// eight arrays as stated, and below full size the windows shrink with the array.
void dram_traffic(TestContext& context) {
  const uint64_t scale = 1024 / kNumSets;
  const uint64_t footprint = 8 * kArrayBytes;
  const uint64_t warmup = workload::kMixedWarmupRequests / scale;
  const uint64_t measured = workload::kMixedMeasuredRequests / scale;
  RigOptions options;
  options.dram_min = 60;
  options.dram_max = 200;
  options.smt_size = footprint;
  options.cycle_limit = 40000000;
  TopRig rig(context, options);
  if (!rig.start(kVariantU)) return;
  SameBlockMeter same_block(rig.bench());
  rig.bench().attach(same_block);
  workload::DataMap map(footprint, workload::kMixedDataSeed);
  std::printf("  footprint %llu KiB, warm-up %llu, measured %llu requests; %s\n",
              static_cast<unsigned long long>(footprint >> 10),
              static_cast<unsigned long long>(warmup), static_cast<unsigned long long>(measured),
              kVariantU ? "variant U, compression on" : "variant C, COMP_ENABLE clear");

  // Requests pushed in groups so the queue stays short
  Bench& bench = rig.bench();
  Random ids(context.seed);
  std::array<uint64_t, workload::kKinds> kind_reads{};
  uint64_t reads = 0;
  auto run_requests = [&](auto next, uint64_t count, bool random_ids, const char* what) {
    const uint64_t start_cycle = bench.cycle();
    for (uint64_t i = 0; i < count && !bench.stopped(); ++i) {
      const workload::Request request = next();
      if (!request.write) {
        ++reads;
        ++kind_reads[unsigned(map.kind_of(request.addr))];
      }
      rig.master().push(from_workload(request, random_ids ? uint8_t(ids.below(kIdCount)) : 0));
      if ((i + 1) % 8192 == 0 || i + 1 == count) {
        if (!rig.drain(4000000)) return false;
        std::printf("  %s: %llu of %llu requests, %llu cycles\n", what,
                    static_cast<unsigned long long>(i + 1), static_cast<unsigned long long>(count),
                    static_cast<unsigned long long>(bench.cycle() - start_cycle));
        std::fflush(stdout);
      }
    }
    return !bench.stopped();
  };

  // Write pass and warm-up
  workload::WritePass pass(map);
  if (!run_requests([&] { return pass.next(); }, pass.length(), false, "write pass")) return;
  workload::RequestStream stream(map, workload::kMixedStreamSeed, false);
  if (!run_requests([&] { return stream.next(); }, warmup, true, "warm-up")) return;

  // Measured requests from cleared counters
  rig.downstream->clear();
  same_block.clear();
  rig.regs().clear_counters();
  reads = 0;
  kind_reads.fill(0);
  if (!run_requests([&] { return stream.next(); }, measured, true, "measured")) return;
  const DownstreamMeter& down = *rig.downstream;
  const double per_read = double(down.read_bytes) / double(reads);
  const double hits = rig.counter(ZF_CNT_READ_HITS);
  std::printf("  %llu upstream reads, read hit rate %.4f, %llu DRAM read bytes\n",
              static_cast<unsigned long long>(reads), hits / double(reads),
              static_cast<unsigned long long>(down.read_bytes));
  std::printf("  per read: block data %.2f, SMT lines %.2f, free-run stacks %.2f bytes\n",
              double(down.data_read_bytes) / double(reads),
              double(down.smt_read_bytes) / double(reads),
              double(down.stack_read_bytes) / double(reads));
  std::printf("  block data reads by length: 1 beat %llu, 2 beats %llu, 3 beats %llu, "
              "4 beats or more %llu\n",
              static_cast<unsigned long long>(down.data_reads_by_beats[1]),
              static_cast<unsigned long long>(down.data_reads_by_beats[2]),
              static_cast<unsigned long long>(down.data_reads_by_beats[3]),
              static_cast<unsigned long long>(down.data_reads_by_beats[4]));
  if (kVariantU)
    std::printf("  metadata cache hits %u, misses %u; evictions %u, write-backs %u\n",
                rig.counter(ZF_CNT_METADATA_CACHE_HITS), rig.counter(ZF_CNT_METADATA_CACHE_MISSES),
                rig.counter(ZF_CNT_EVICTIONS), rig.counter(ZF_CNT_WRITE_BACKS));
  const double read_misses = rig.counter(ZF_CNT_READ_MISSES);
  const double write_misses = rig.counter(ZF_CNT_WRITE_MISSES);
  std::printf("  read misses %.0f, write misses %.0f; reads accepted behind an unanswered "
              "request to their block %llu (%.4f of reads)\n",
              read_misses, write_misses, static_cast<unsigned long long>(same_block.reads_behind),
              double(same_block.reads_behind) / double(reads));
  unsigned pooled = 0;
  for (unsigned pool = 0; pool < 4; ++pool) pooled += rig.counter(uint16_t(ZF_CNT_POOL_OCCUPANCY(pool)));
  std::printf("  blocks in the pools at the end %u, evictions %u; %llu raw blocks fit the array\n",
              pooled, rig.counter(ZF_CNT_EVICTIONS),
              static_cast<unsigned long long>(kArrayBytes / kBlockBytes));
  if (!kVariantU) {
    std::printf("  fills %llu (%.4f per read), misses merged into an open fill %.0f, fills "
                "within %llu requests of the block's previous fill %llu\n",
                static_cast<unsigned long long>(same_block.fills),
                double(same_block.fills) / double(reads),
                read_misses + write_misses - double(same_block.fills),
                static_cast<unsigned long long>(SameBlockMeter::kRefillWindow),
                static_cast<unsigned long long>(same_block.early_refills));
    std::printf("  reads behind a miss of their block %llu, writes %llu; read hit rate with "
                "the reads behind a miss counted as hits %.4f\n",
                static_cast<unsigned long long>(same_block.reads_behind_miss),
                static_cast<unsigned long long>(same_block.writes_behind_miss),
                (hits + double(same_block.reads_behind_miss)) / double(reads));
  }
  for (unsigned k = 0; k < workload::kKinds; ++k)
    std::printf("  reads of %s: %llu\n", workload::kind_name(workload::Kind(k)),
                static_cast<unsigned long long>(kind_reads[k]));

  const std::string reference_file = output_dir() + "/dram_reference_c.txt";
  if (!kVariantU) {
    print_figure("dram_read_bytes_per_read_c_uncompressed", per_read, "reference for variant U");
    std::ofstream out(reference_file);
    out << per_read << "\n";
    context.require(bool(out), "reference figure written to " + reference_file);
  } else {
    print_figure("dram_read_bytes_per_read_u", per_read, "numerator of the ratio");
    std::ifstream in(reference_file);
    double reference = 0;
    in >> reference;
    context.require(bool(in) && reference > 0,
                    "variant C reference figure read from " + reference_file);
    if (reference > 0) {
      const double ratio = per_read / reference;
      print_figure("dram_traffic_ratio", ratio, "<= 0.7");
      context.require(ratio <= 0.7, strf("DRAM traffic ratio %.3f above 0.7", ratio));
    }

    // Stored sizes by kind, read through the SMT after a whole-slice clean
    if (rig.maintain(ZF_MAINT_OP_CLEAN, true, 0, 4000000)) {
      std::array<std::array<uint64_t, 5>, workload::kKinds> sizes{};
      UMemoryDecoder decoder(rig.dram().memory(), rig.layout, context.errors);
      for (uint64_t block = 0; block < footprint; block += kBlockBytes) {
        const SmtEntry entry = decoder.entry(block);
        ++sizes[unsigned(map.kind_of(block))][std::min(entry.size, 4u)];
      }
      std::printf("  stored size after the clean     0       1       2       3       4\n");
      for (unsigned k = 0; k < workload::kKinds; ++k)
        std::printf("  %-28s %7llu %7llu %7llu %7llu %7llu\n",
                    workload::kind_name(workload::Kind(k)),
                    static_cast<unsigned long long>(sizes[k][0]),
                    static_cast<unsigned long long>(sizes[k][1]),
                    static_cast<unsigned long long>(sizes[k][2]),
                    static_cast<unsigned long long>(sizes[k][3]),
                    static_cast<unsigned long long>(sizes[k][4]));
      rig.compare_memory(0, footprint);
    }
  }
  rig.finish();
}

}  // namespace

void register_target_tests(TestRegistry& registry) {
  if (!kVariantU) {
    registry.add(variant_name("read_hit_latency"), read_hit_latency, 601);
    registry.add(variant_name("idle_power"), idle_power, 602);
    if (kNumSets == 1024)
      registry.add_long(variant_name("decompression_share_full"), decompression_share, 605);
    else
      registry.add(variant_name("decompression_share"), decompression_share, 603);
  }
  registry.add(variant_name("dram_traffic"), dram_traffic, 604);
}

}  // namespace zf::top
