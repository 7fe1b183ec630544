// Idle window checks

#ifndef ZF_TOP_IDLE_H
#define ZF_TOP_IDLE_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

struct IdleOutcome {
  unsigned first_paused = 0;
  unsigned held_from = 0;
  uint64_t macro_enables = 0;
  uint64_t gate_open_cycles = 0;
  // Open cycles of the downstream port's response gate near downstream
  // traffic, which the idle rule lets the port take
  uint64_t response_gate_cycles = 0;
  uint64_t changed_cycles = 0;
  uint64_t quiet_changed_cycles = 0;
  uint64_t downstream_cycles = 0;
  uint64_t unpaused_cycles = 0;
  // Idle cycle in which an early STATUS read completed, and its value
  unsigned status_cycle = 0;
  uint32_t status = 0;
};

// Runs the idle window after the last R beat or B at cycle last_response and
// checks the idle rule on it: the pause set by idle cycle 64 and held to 128,
// and no macro enable, no open clock gate other than the downstream port's
// response gate near downstream traffic, and no state change away from
// downstream traffic in idle cycles 65 to 128. STATUS is read after the window, or with
// status_at_64 in the APB transfer that completes at idle cycle 64. The
// caller may have spent a few of the first idle cycles on register writes.
IdleOutcome idle_window(TopRig& rig, uint64_t last_response, const char* workload,
                        bool status_at_64 = false);

// Steady ports, fixed or random DRAM latency, an SMT of 2 MiB
RigOptions idle_options(unsigned latency_min, unsigned latency_max);

// Block order drawn from the seed, address order on seed 1
std::vector<unsigned> block_order(uint64_t seed, unsigned count);

// Blocks of the dirty fill in every set: the primary ways and both slots of
// one link node
constexpr unsigned kDirtyPerSet = 18;

// Writes both sectors of blocks 0 to kDirtyPerSet x sets - 1 and takes every
// B. Mixed data draws pointer blocks, which compress, or random ones.
bool write_dirty(TopRig& rig, bool mixed);

enum class Region { Block, Smt, Stack };
const char* region_name(Region region);

// Handshakes on both ports: the first AR, the last R beat and B and the last
// AR or AW upstream, the first cycle of irq, and every downstream AR and AW
// with the cycle of its last R beat or B
class PortLog : public Agent {
 public:
  struct Transfer {
    uint64_t cycle = 0;
    uint64_t done = 0;
    bool write = false;
    Region region = Region::Block;
    uint64_t addr = 0;
  };

  PortLog(Bench& bench, const ULayout* layout) : bench_(bench), layout_(layout) {}

  uint64_t first_ar = 0;
  uint64_t last_ar = 0;
  uint64_t last_r = 0;
  uint64_t last_b = 0;
  uint64_t last_request = 0;
  uint64_t irq_rise = 0;
  uint64_t read_bytes = 0;
  std::vector<Transfer> down;

  uint64_t last_response() const { return last_r > last_b ? last_r : last_b; }

  void restart();
  void observe() override;
  void on_reset() override;

 private:
  void open(std::deque<size_t>& queue, bool write, uint64_t addr, uint64_t cycle);
  void close(std::deque<size_t>& queue, uint64_t cycle);

  static constexpr size_t kUntracked = ~size_t(0);

  Bench& bench_;
  const ULayout* layout_;
  std::array<std::deque<size_t>, kIdCount> reads_{};
  std::array<std::deque<size_t>, kIdCount> writes_{};
  bool irq_level_ = false;
};

// A test rig with a port log attached
struct LoggedRig {
  TopRig rig;
  PortLog log;

  LoggedRig(TestContext& context, const RigOptions& options);
};

// Downstream transfers open at cycle reference (the last response, named by
// reference_name) or started after it, with their idle cycles. By idle cycle
// 64 every downstream read and every SMT line or stack write must have ended,
// so that only block writes remain.
void report_downstream(TestContext& context, const PortLog& log, uint64_t now,
                       uint64_t reference, const char* reference_name);

}  // namespace zf::top

#endif
