// Idle window checks

#ifndef ZF_TOP_IDLE_H
#define ZF_TOP_IDLE_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "zf_top_rig.h"

namespace zf::top {

enum class Region { Block, Smt, Stack };

const char* region_name(Region region);

// Handshakes on both ports: the first AR, last R beat and last B upstream,
// and every downstream AR and AW with the cycle of its last R beat or B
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
  uint64_t last_r = 0;
  uint64_t last_b = 0;
  uint64_t read_bytes = 0;
  std::vector<Transfer> down;

  uint64_t last_response() const { return last_r > last_b ? last_r : last_b; }

  // Transactions still open keep their place in the ID queues, so that their
  // responses do not close a later transaction of the same ID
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
};

// Lists the downstream transfers open at the last answer (cycle
// last_response) or started after it, with their idle cycles, and checks that
// every downstream read and every SMT line or stack write ended by idle cycle
// 64, so that only block writes remain
void report_downstream(TestContext& context, const PortLog& log, uint64_t last_response,
                       uint64_t now);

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

}  // namespace zf::top

#endif
