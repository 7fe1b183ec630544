// APB4 master, register helpers and interrupt monitor

#ifndef ZF_APB_H
#define ZF_APB_H

#include <cstdint>
#include <deque>
#include <memory>

#include "zf_bench.h"
#include "zf_dram.h"

namespace zf::harness {

struct ApbTransfer {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  bool done = false;
  bool aborted = false;
  uint32_t rdata = 0;
  bool slverr = false;
  unsigned wait_states = 0;
  uint64_t setup_cycle = 0;
  uint64_t setup_after_reset = 0;
};
using ApbHandle = std::shared_ptr<ApbTransfer>;

// One transfer at a time, back to back. Wait states above 3 (8 for a setup
// phase in the first 4 cycles after reset) are reported.
class ApbMaster : public Agent {
 public:
  ApbMaster(Bench& bench, ApbPins& port) : bench_(bench), port_(port) {}

  ApbHandle read(uint16_t addr);
  ApbHandle write(uint16_t addr, uint32_t value, uint8_t strb = 0xF);
  bool idle() const { return queue_.empty() && !current_; }

  void drive() override;
  void observe() override;
  void on_reset() override;

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  Bench& bench_;
  ApbPins& port_;
  std::deque<ApbHandle> queue_;
  ApbHandle current_;
  Phase phase_ = Phase::kIdle;
};

// Level of irq, its rising edges and its state in reset
class IrqMonitor : public Agent {
 public:
  IrqMonitor(Bench& bench, const SlicePins& pins) : bench_(bench), pins_(pins) {}

  bool level() const { return level_; }
  uint64_t rises() const { return rises_; }
  uint64_t last_rise() const { return last_rise_; }
  bool wait_for(bool level, uint64_t limit);

  void observe() override;

 private:
  Bench& bench_;
  const SlicePins& pins_;
  bool level_ = false;
  uint64_t rises_ = 0;
  uint64_t last_rise_ = 0;
};

struct ErrlogEntry {
  unsigned kind = 0;
  unsigned source = 0;
  unsigned detail = 0;
  uint64_t addr = 0;
};

// Blocking register access through the APB master; every call runs the bench
class SliceRegs {
 public:
  SliceRegs(Bench& bench, ApbMaster& apb) : bench_(bench), apb_(apb) {}

  uint32_t read(uint16_t offset, bool* slverr = nullptr);
  // Returns false on pslverr
  bool write(uint16_t offset, uint32_t value, uint8_t strb = 0xF);
  bool write_pair(uint16_t lo_offset, uint16_t hi_offset, uint64_t value);

  bool wait_status(uint32_t mask, uint64_t limit, const char* what);
  bool set_layout(const ULayout& layout);
  // Enable sequence: INIT_DONE, layout (variant U), ENABLE, READY
  bool bring_up(const ULayout* layout, uint64_t limit, bool comp_enable = true);
  bool set_enable(bool enable, bool comp_enable = true);
  // Starts a maintenance operation and, when asked, waits for MAINT_BUSY to fall
  bool maintain(unsigned op, bool whole, uint64_t block_addr, uint64_t wait_limit);
  uint32_t counter(uint16_t offset) { return read(offset); }
  void clear_counters();
  uint32_t irq_status();
  void clear_irq(uint32_t mask);
  bool pop_errlog(ErrlogEntry* entry);

  static constexpr uint64_t kAccessLimit = 64;

 private:
  ApbHandle finish(const ApbHandle& transfer);

  Bench& bench_;
  ApbMaster& apb_;
};

}  // namespace zf::harness

#endif
