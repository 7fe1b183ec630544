// Memory-side store cases at the ports

#include <cstdio>
#include <deque>
#include <map>

#include "zf_top_rig.h"

namespace zf::top {

namespace {

// Watches the downstream port: an SMT line write may not describe a run
// whose data write still waits for its response
class LineOrderWatch {
 public:
  LineOrderWatch(TopRig& rig) : rig_(rig) {}

  uint64_t line_writes = 0;
  uint64_t early_lines = 0;

  void observe() {
    const AxiPins& down = rig_.bench().pins.down;
    if (!rig_.bench().pins.rst_n) {
      writes_.clear();
      w_order_.clear();
      w_started_ = false;
      aw_seen_ = false;
      return;
    }
    // W bursts follow the order in which their AW is first presented
    if (down.aw.valid && !aw_seen_) {
      w_order_.push_back({down.aw.addr, down.aw.len, down.aw.id});
      aw_seen_ = true;
    }
    if (down.aw.fire()) {
      writes_[down.aw.id] = {down.aw.addr, down.aw.len, down.aw.id};
      aw_seen_ = false;
    }
    if (down.w.fire() && !w_order_.empty()) {
      const Write write = w_order_.front();
      if (in_smt(write.addr) && !w_started_) check_line(write.id, down.w.data);
      w_started_ = !down.w.last;
      if (down.w.last) w_order_.pop_front();
    }
    if (down.b.fire()) writes_.erase(down.b.id);
  }

 private:
  struct Write {
    uint64_t addr = 0;
    unsigned len = 0;
    unsigned id = 0;
  };

  bool in_smt(uint64_t addr) const {
    return addr >= rig_.layout.smt_base && addr < rig_.layout.smt_base + rig_.layout.smt_bytes();
  }

  void check_line(unsigned line_id, const Beat& data) {
    ++line_writes;
    for (unsigned entry = 0; entry < 4; ++entry) {
      uint64_t value = 0;
      for (unsigned byte = 0; byte < 8; ++byte) value |= uint64_t(data[8 * entry + byte]) << (8 * byte);
      const unsigned size = value & 7;
      if (size == 0 || size > 4 || (value >> 63)) continue;
      const uint64_t base = rig_.layout.heap_base + 32 * ((value >> 8) & 0xFFFFFFFFFFull);
      for (const auto& pending : writes_) {
        if (pending.first == line_id || pending.second.addr < rig_.layout.heap_base) continue;
        const uint64_t end = pending.second.addr + 32 * (pending.second.len + 1);
        if (pending.second.addr < base + 32 * size && base < end) ++early_lines;
      }
    }
  }

  TopRig& rig_;
  std::map<unsigned, Write> writes_;
  std::deque<Write> w_order_;
  bool w_started_ = false;
  bool aw_seen_ = false;
};

// Write-backs over a footprint of eight arrays with slow memory, so metadata
// lines are evicted while block data is still on its way
void store_line_after_data(TestContext& context) {
  RigOptions options;
  options.dram_min = 150;
  options.dram_max = 300;
  options.smt_size = 8 * kArrayBytes;
  options.cycle_limit = 2000000;
  TopRig rig(context, options);
  if (!rig.start()) return;
  LineOrderWatch watch(rig);
  Watcher watcher([&] { watch.observe(); });
  rig.bench().attach(watcher);

  TrafficConfig traffic;
  traffic.base = 0;
  traffic.bytes = 8 * kArrayBytes;
  traffic.write_share = 0.6;
  traffic.unsupported_share = 0.0;
  TrafficGenerator generator(context.seed, traffic);
  for (unsigned i = 0; i < 8000 && !rig.bench().stopped(); ++i) {
    rig.master().push(generator.next());
    if (i % 1000 == 999) std::printf("  %u requests issued\n", i + 1);
  }
  rig.drain(1200000);
  // The whole-slice clean writes back the dirty blocks and SMT lines, which
  // the line watch also sees
  rig.checkpoint(0, rig.layout.smt_size, 1200000);
  std::printf("  %llu SMT line writes, %llu before the data they map, write-backs %u\n",
              static_cast<unsigned long long>(watch.line_writes),
              static_cast<unsigned long long>(watch.early_lines), rig.counter(ZF_CNT_WRITE_BACKS));
  context.require(watch.line_writes > 0, "SMT lines were written back");
  context.require(watch.early_lines == 0, "no SMT line reached DRAM before the data it maps");
  rig.finish();
}

}  // namespace

void register_mem_store_tests(TestRegistry& registry) {
  if (kVariantU) registry.add(variant_name("store_line_after_data"), store_line_after_data, 601);
}

}  // namespace zf::top
