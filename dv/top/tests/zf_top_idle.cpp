// Idle window checks

#include "zf_top_idle.h"

#include <cstdio>
#include <numeric>
#include <string>
#include <utility>
#include <vector>

#include "zf_workload.h"

namespace zf::top {

namespace {

constexpr unsigned kIdleLimit = 5000;

// A state change within this many cycles of a valid on the downstream port
// is put down to the write-backs already on their way, which the idle rule
// lets the port take
constexpr unsigned kDownstreamGrace = 4;

bool downstream_busy(const AxiPins& down) {
  return down.ar.valid || down.aw.valid || down.w.valid || down.r.valid || down.b.valid;
}

}  // namespace

IdleOutcome idle_window(TopRig& rig, uint64_t last_response, const char* workload,
                        bool status_at_64) {
  Bench& bench = rig.bench();
  TestContext& context = rig.context;
  IdleOutcome outcome;
  const unsigned entered = unsigned(bench.cycle() - last_response);
  std::printf("  %s: idle from cycle %llu, %u downstream writes outstanding\n", workload,
              static_cast<unsigned long long>(last_response), rig.dram().writes_outstanding());
  context.require(entered < 64, strf("idle window entered by idle cycle 64 (%u)", entered));

  // Step to idle cycle 64, noting the pause and the downstream traffic
  unsigned cycle = entered;
  unsigned since_busy = kIdleLimit;
  auto step = [&] {
    const bool busy = downstream_busy(bench.pins.down);
    const bool paused = paused_in_next_cycle(bench);
    since_busy = busy || downstream_busy(bench.pins.down) ? 0 : since_busy + 1;
    return paused;
  };
  auto note = [&](bool paused) {
    if (paused) {
      if (!outcome.first_paused) outcome.first_paused = cycle;
      if (!outcome.held_from) outcome.held_from = cycle;
    } else {
      outcome.held_from = 0;
    }
    return paused;
  };

  // With status_at_64, time a first STATUS read, so that the second can be
  // queued to complete in idle cycle 64
  ApbHandle timing_read;
  ApbHandle status_read;
  unsigned timing_queued = cycle;
  unsigned lead = 0;
  if (status_at_64) timing_read = rig.env->apb.read(ZF_REG_STATUS);
  while (cycle < 64 && !bench.stopped()) {
    if (lead && !status_read && cycle + lead >= 64)
      status_read = rig.env->apb.read(ZF_REG_STATUS);
    ++cycle;
    note(step());
    if (timing_read && timing_read->done && !lead) lead = cycle - timing_queued;
    if (status_read && status_read->done && !outcome.status_cycle) {
      outcome.status_cycle = cycle;
      outcome.status = status_read->rdata;
    }
  }
  if (status_at_64) {
    context.require(status_read != nullptr, "STATUS read queued before idle cycle 64");
    while (status_read && !status_read->done && cycle < 128 && !bench.stopped()) {
      ++cycle;
      note(step());
    }
    if (status_read && status_read->done && !outcome.status_cycle) outcome.status_cycle = cycle;
    if (status_read) outcome.status = status_read->rdata;
    std::printf("  STATUS read at idle cycle %u: 0x%08x, BACKGROUND_PAUSED %u\n",
                outcome.status_cycle, outcome.status,
                (outcome.status & ZF_STATUS_BACKGROUND_PAUSED_MASK) ? 1u : 0u);
  }

  // Watch idle cycles 65 to 128
  const Activity before = activity();
  std::vector<uint8_t> previous = design_state(*rig.top);
  std::vector<uint64_t> gates_before = gate_open_counts();
  unsigned gate_reports = 0;
  while (cycle < 128 && !bench.stopped()) {
    ++cycle;
    if (!note(step())) ++outcome.unpaused_cycles;

    // Open gates, the port's response gate apart near downstream traffic
    const std::vector<uint64_t>& gates = gate_open_counts();
    for (size_t gate = 0; gate < gates.size(); ++gate) {
      const uint64_t opened = gates[gate] - gates_before[gate];
      if (!opened) continue;
      if (since_busy <= kDownstreamGrace && downstream_response_gate(gate)) {
        outcome.response_gate_cycles += opened;
        continue;
      }
      outcome.gate_open_cycles += opened;
      if (++gate_reports <= 4)
        std::printf("  clock gate open at idle cycle %u: %s\n", cycle, gate_name(gate).c_str());
    }
    gates_before = gates;

    std::vector<uint8_t> now = design_state(*rig.top);
    // The register block settles in the cycle after an early STATUS read, so
    // the comparison starts one cycle later then
    const bool settling = status_at_64 && cycle == outcome.status_cycle + 1;
    if (now != previous && !settling) {
      ++outcome.changed_cycles;
      if (since_busy > kDownstreamGrace && ++outcome.quiet_changed_cycles <= 4) {
        size_t offset = 0;
        while (now[offset] == previous[offset]) ++offset;
        if (since_busy >= cycle)
          std::printf("  state change at idle cycle %u, no downstream traffic since the last "
                      "response, first at byte %zu\n",
                      cycle, offset);
        else
          std::printf("  state change at idle cycle %u, %u cycles after downstream traffic, "
                      "first at byte %zu\n",
                      cycle, since_busy, offset);
      }
    }
    if (since_busy <= kDownstreamGrace) ++outcome.downstream_cycles;
    previous.swap(now);
  }
  const Activity after = activity();
  outcome.macro_enables = after.macro_enables - before.macro_enables;
  context.require(outcome.gate_open_cycles + outcome.response_gate_cycles ==
                      after.gate_open_cycles - before.gate_open_cycles,
                  "every gate-open cycle of the window named");

  // Follow a late pause
  while (!outcome.held_from && cycle < kIdleLimit && !bench.stopped()) {
    ++cycle;
    note(paused_in_next_cycle(bench));
  }

  // Report
  if (outcome.held_from)
    std::printf("  BACKGROUND_PAUSED set from idle cycle %u (first seen at %u)\n",
                outcome.held_from, outcome.first_paused);
  else
    std::printf("  BACKGROUND_PAUSED not set by idle cycle %u\n", kIdleLimit);
  std::printf("  idle cycles 65 to 128: %llu macro enables, %llu gate-open cycles (and %llu of "
              "the downstream response gate near downstream traffic), %llu cycles "
              "with a state change (%llu away from downstream traffic), %llu cycles near "
              "downstream traffic, %llu cycles not paused\n",
              static_cast<unsigned long long>(outcome.macro_enables),
              static_cast<unsigned long long>(outcome.gate_open_cycles),
              static_cast<unsigned long long>(outcome.response_gate_cycles),
              static_cast<unsigned long long>(outcome.changed_cycles),
              static_cast<unsigned long long>(outcome.quiet_changed_cycles),
              static_cast<unsigned long long>(outcome.downstream_cycles),
              static_cast<unsigned long long>(outcome.unpaused_cycles));

  // Checks
  const std::string after_workload = std::string(" after ") + workload;
  context.require(outcome.held_from != 0 && outcome.held_from <= 64,
                  strf("BACKGROUND_PAUSED set by idle cycle 64%s (idle cycle %u)",
                       after_workload.c_str(), outcome.held_from));
  context.require(outcome.unpaused_cycles == 0, "BACKGROUND_PAUSED held to idle cycle 128" +
                                                    after_workload);
  context.require(outcome.macro_enables == 0, "no macro enabled while idle" + after_workload);
  context.require(outcome.gate_open_cycles == 0, "no clock gate open while idle" + after_workload);
  context.require(outcome.quiet_changed_cycles == 0, "no state change while idle" + after_workload);
  if (status_at_64) {
    context.require(outcome.status_cycle != 0 && outcome.status_cycle <= 64,
                    strf("STATUS read by idle cycle 64 (idle cycle %u)", outcome.status_cycle));
    context.require(outcome.status & ZF_STATUS_BACKGROUND_PAUSED_MASK,
                    "STATUS.BACKGROUND_PAUSED reads 1 at idle cycle 64");
  } else {
    const uint32_t status = rig.regs().read(ZF_REG_STATUS);
    context.require(status & ZF_STATUS_BACKGROUND_PAUSED_MASK, "STATUS.BACKGROUND_PAUSED reads 1");
  }
  return outcome;
}

bool write_dirty(TopRig& rig, bool mixed) {
  Random random(rig.context.seed);
  const unsigned blocks = kDirtyPerSet * kNumSets;
  unsigned compressible = 0;
  for (unsigned i = 0; i < blocks; ++i) {
    const uint64_t addr = uint64_t(kBlockBytes) * i;
    const bool pointer = mixed && random.below(2);
    compressible += pointer;
    const workload::Kind kind = pointer ? workload::Kind::Pointer : workload::Kind::Random;
    const workload::Block data = workload::make_block(kind, workload::IntegerForm::SmallRange,
                                                      rig.context.seed, addr, 0);
    for (unsigned sector = 0; sector < 2; ++sector)
      rig.master().push(UpRequest::write_sector(uint8_t(i % kIdCount),
                                                addr + sector * kSectorBytes,
                                                data.data() + sector * kSectorBytes,
                                                ~uint64_t(0)));
  }
  if (!rig.drain(40ull * blocks + 200000)) return false;
  std::printf("  blocks 0 to %u written, %u of them compressible, last B at cycle %llu\n",
              blocks - 1, compressible, static_cast<unsigned long long>(rig.bench().cycle()));
  return true;
}

const char* region_name(Region region) {
  switch (region) {
    case Region::Smt: return "SMT line";
    case Region::Stack: return "stack";
    default: return "block";
  }
}

// Transactions still open keep their place in the ID queues, so that their
// responses do not close a later transaction of the same ID
void PortLog::restart() {
  first_ar = last_ar = last_r = last_b = last_request = irq_rise = read_bytes = 0;
  down.clear();
  for (auto* queues : {&reads_, &writes_})
    for (auto& queue : *queues)
      for (size_t& index : queue) index = kUntracked;
}

void PortLog::observe() {
  if (bench_.in_reset()) return;
  const AxiPins& up = bench_.pins.up;
  const AxiPins& port = bench_.pins.down;
  const uint64_t cycle = bench_.cycle();
  if (up.ar.fire() && !first_ar) first_ar = cycle;
  if (up.ar.fire()) last_ar = cycle;
  if (up.ar.fire() || up.aw.fire()) last_request = cycle;
  if (up.r.fire()) {
    read_bytes += kBeatBytes;
    if (up.r.last) last_r = cycle;
  }
  if (up.b.fire()) last_b = cycle;
  if (bench_.pins.irq && !irq_level_ && !irq_rise) irq_rise = cycle;
  irq_level_ = bench_.pins.irq;
  if (port.r.fire() && port.r.last) close(reads_[port.r.id & (kIdCount - 1)], cycle);
  if (port.b.fire()) close(writes_[port.b.id & (kIdCount - 1)], cycle);
  if (port.ar.fire()) open(reads_[port.ar.id & (kIdCount - 1)], false, port.ar.addr, cycle);
  if (port.aw.fire()) open(writes_[port.aw.id & (kIdCount - 1)], true, port.aw.addr, cycle);
}

void PortLog::on_reset() {
  restart();
  irq_level_ = false;
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : writes_) queue.clear();
}

void PortLog::open(std::deque<size_t>& queue, bool write, uint64_t addr, uint64_t cycle) {
  Transfer transfer;
  transfer.cycle = cycle;
  transfer.write = write;
  transfer.addr = addr;
  if (layout_ && addr >= layout_->smt_base && addr < layout_->smt_base + layout_->smt_bytes())
    transfer.region = Region::Smt;
  else if (layout_ && addr >= layout_->stack_base &&
           addr < layout_->stack_base + layout_->stack_bytes())
    transfer.region = Region::Stack;
  queue.push_back(down.size());
  down.push_back(transfer);
}

void PortLog::close(std::deque<size_t>& queue, uint64_t cycle) {
  if (queue.empty()) return;
  if (queue.front() != kUntracked) down[queue.front()].done = cycle;
  queue.pop_front();
}

void report_downstream(TestContext& context, const PortLog& log, uint64_t now,
                       uint64_t reference, const char* reference_name) {
  const long report_cycle = long(now - reference);
  unsigned after[2][3] = {};
  unsigned late[2][3] = {};
  long last[2][3] = {};
  long first = -1;
  unsigned open_reads = 0;
  unsigned open_metadata = 0;
  for (const PortLog::Transfer& transfer : log.down) {
    if (transfer.done && transfer.done <= reference) continue;
    const long idle = long(transfer.cycle) - long(reference);
    const long end = transfer.done ? long(transfer.done - reference) : report_cycle;
    const unsigned kind = unsigned(transfer.region);
    if (idle >= 0) {
      if (first < 0) first = idle;
      ++after[transfer.write][kind];
      late[transfer.write][kind] += idle > 64;
      last[transfer.write][kind] = idle;
    }
    const bool open_after_64 = end > 64;
    if (open_after_64 && !transfer.write) ++open_reads;
    if (open_after_64 && transfer.write && transfer.region != Region::Block) ++open_metadata;
    std::printf("  %s%s%s %ld: %s %s at 0x%llx, %s %ld\n",
                idle >= 0 ? "" : "open at ", idle >= 0 ? "" : reference_name,
                idle >= 0 ? "idle cycle" : ", from idle cycle", idle,
                region_name(transfer.region), transfer.write ? "write" : "read",
                static_cast<unsigned long long>(transfer.addr),
                transfer.done ? "ends at idle cycle" : "still open at idle cycle", end);
  }
  for (unsigned write = 0; write < 2; ++write)
    for (Region region : {Region::Block, Region::Smt, Region::Stack}) {
      const unsigned kind = unsigned(region);
      if (!after[write][kind]) continue;
      std::printf("  after %s: %u %s %ss, %u of them after idle cycle 64, the last at idle "
                  "cycle %ld\n",
                  reference_name, after[write][kind], region_name(region), write ? "write" : "read",
                  late[write][kind], last[write][kind]);
    }
  if (first < 0)
    std::printf("  after %s: no downstream transfer started\n", reference_name);
  else
    std::printf("  after %s: first downstream transfer at idle cycle %ld\n", reference_name,
                first);

  // Only the write-backs already on their way may be taken after idle cycle 64
  context.require(open_reads == 0,
                  strf("every downstream read ended by idle cycle 64 (%u open after it)",
                       open_reads));
  context.require(open_metadata == 0,
                  strf("every SMT line and stack write ended by idle cycle 64 (%u open after it)",
                       open_metadata));
}

LoggedRig::LoggedRig(TestContext& context, const RigOptions& options)
    : rig(context, options), log(rig.bench(), kVariantU ? &rig.layout : nullptr) {
  rig.bench().attach(log);
  std::printf("  DRAM latency %u to %u cycles, answers in any order\n", options.dram_min,
              options.dram_max);
}

std::vector<unsigned> block_order(uint64_t seed, unsigned count) {
  std::vector<unsigned> order(count);
  std::iota(order.begin(), order.end(), 0u);
  if (seed != 1) {
    Random random(seed);
    for (unsigned i = count - 1; i > 0; --i) std::swap(order[i], order[random.below(i + 1)]);
  }
  return order;
}

RigOptions idle_options(unsigned latency_min, unsigned latency_max) {
  RigOptions options = RigOptions().steady().latency(latency_min, latency_max);
  options.smt_size = uint64_t(2) << 20;
  options.cycle_limit = 1000000;
  options.watchdog = 20000;
  return options;
}

}  // namespace zf::top
