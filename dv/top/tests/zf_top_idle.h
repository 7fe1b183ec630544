// Idle window checks

#ifndef ZF_TOP_IDLE_H
#define ZF_TOP_IDLE_H

#include <cstdint>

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

}  // namespace zf::top

#endif
