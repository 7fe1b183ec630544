// MSHR, tick and transfer events seen on the unit interfaces

#ifndef ZF_TOP_MISS_MONITOR_H
#define ZF_TOP_MISS_MONITOR_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

#include "zf_harness.h"

namespace zf::top {

using harness::Bench;

// Event sources, as numbered in the bound probes
enum class ProbeSource : unsigned {
  ReplOp = 0,
  Open = 1,
  OpenResp = 2,
  Install = 3,
  InstallResp = 4,
  Complete = 5,
  TargetDone = 6,
  Wake = 7,
  XferReq = 8,
  XferRdata = 9,
  XferWresp = 10,
  EvictWait = 11,
};
constexpr unsigned kProbeSources = 12;

// Codes of the package enums that the monitor decodes
constexpr unsigned kReplTick = 4;
constexpr unsigned kOpenMiss = 0;
constexpr unsigned kOpenMerge = 1;
constexpr unsigned kOpenStoreBack = 2;
constexpr unsigned kOpenGrowth = 3;
constexpr unsigned kOpenWriteBack = 4;
constexpr unsigned kRetryNoMshr = 0;
constexpr unsigned kOutcomeParked = 1;
constexpr unsigned kInstallDone = 0;
constexpr unsigned kInstallReplay = 1;
constexpr unsigned kMshrCount = 32;
constexpr unsigned kMshrBudgetCycles = 128;

// Count, sum and largest value of one phase
struct Span {
  uint64_t count = 0;
  uint64_t sum = 0;
  uint64_t max = 0;
  void add(uint64_t value) {
    ++count;
    sum += value;
    if (value > max) max = value;
  }
  double mean() const { return count ? double(sum) / double(count) : 0.0; }
};

// Follows every MSHR from its open to the point at which the Slice
// specification frees it: install done and every parked target answered.
// Only one monitor may be alive at a time.
class MissMonitor {
 public:
  explicit MissMonitor(Bench& bench);
  ~MissMonitor();
  MissMonitor(const MissMonitor&) = delete;
  MissMonitor& operator=(const MissMonitor&) = delete;

  void clear();
  void event(ProbeSource source, unsigned instance, uint64_t first, uint64_t second);

  // Ticks accepted by the replacement engine
  uint64_t ticks = 0;
  // Accepted opens by kind, refused opens by kind and retry reason
  std::array<uint64_t, 8> accepted{};
  std::array<std::array<uint64_t, 4>, 8> refused{};
  // Refusals for want of an MSHR while fewer than 32 MSHRs were held
  uint64_t refused_while_free = 0;
  uint64_t opens_without_answer = 0;
  uint64_t answers_without_open = 0;
  // An MSHR opened again before it met the free condition
  uint64_t reopened_early = 0;
  uint64_t install_replays = 0;
  uint64_t wakes_no_mshr = 0;
  // Refusals for want of an MSHR after more MSHR wake-ups than opens since
  // the monitor was cleared, when every MSHR was free at the clear
  uint64_t refused_after_wake = 0;
  // Cycles from the free condition to the MSHR wake-up, oldest first
  Span free_to_wake;
  unsigned held = 0;
  unsigned held_max = 0;

  // Phases of MSHRs of the miss kind, from open to free
  Span open_to_read;
  Span read_to_fill;
  Span fill_to_install;
  Span install_to_done;
  Span done_to_free;
  Span lifetime;
  uint64_t over_budget = 0;
  // Cycles an MSHR index stayed free before its next open
  Span idle_before_open;

  // Port D commands, those that waited for a bank granted to port B, and
  // their waiting cycles
  uint64_t evict_commands = 0;
  uint64_t evict_waited_install = 0;
  uint64_t evict_wait_cycles = 0;
  uint64_t evict_install_cycles = 0;
  void print_port_d(const char* label) const;

  uint64_t primary_misses() const { return accepted[kOpenMiss]; }
  // Instances seen per source, by their hierarchical names
  static std::vector<std::string> instances(ProbeSource source);
  void print(const char* label) const;

 private:
  struct Mshr {
    bool held = false;
    unsigned kind = 0;
    uint64_t opened = 0;
    uint64_t read = 0;
    uint64_t fill = 0;
    uint64_t install = 0;
    uint64_t done = 0;
    uint64_t freed = 0;
    unsigned parked = 0;
    unsigned answered = 0;
    uint64_t last_answer = 0;
  };
  struct PendingOpen {
    unsigned kind;
    uint64_t block;
  };

  void try_free(unsigned index);

  Bench& bench_;
  bool evict_blocked_ = false;
  std::deque<PendingOpen> opens_;
  std::deque<uint64_t> frees_;
  int64_t announced_free_ = int64_t(kMshrCount);
  std::array<Mshr, kMshrCount> mshrs_{};
  std::unordered_map<uint64_t, unsigned> parked_req_;
};

}  // namespace zf::top

#endif
