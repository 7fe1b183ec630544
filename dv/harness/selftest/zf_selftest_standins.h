// Self-test stand-ins

#ifndef ZF_SELFTEST_STANDINS_H
#define ZF_SELFTEST_STANDINS_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <set>
#include <vector>

#include "zf_bench.h"
#include "zf_codec.h"
#include "zf_dram.h"
#include "zf_flat_memory.h"
#include "zf_random.h"

namespace zf::selftest {

using namespace zf::harness;

// Faults the stand-ins can commit on purpose, one per negative test
enum class Fault {
  kNone,
  kCorruptData,
  kSwapSameIdReads,
  kSwapSameIdWrites,
  kInterleave,
  kChangeStalledR,
  kDropStalledR,
  kOkayUnsupported,
  kShortBurst,
  kWriteFirst,
  kStall,
  kEarlyWready,
  kStrayId,
  kEarlyRead,
  kChangeStalledAw,
  kWBeforeAw,
  kWrongWlast,
  kPartialStrobe,
  kNoDrain,
  kOkayOnDamage,
};

struct SlaveConfig {
  double arready = 0.8;
  double awready = 0.8;
  double wready = 0.8;
  unsigned latency_max = 24;
  double r_gap = 0.2;
  double b_gap = 0.2;
  unsigned held_limit = kHeldLimit;
  // Requests at or above are unsupported, as above SMT_SIZE in variant U; 0 for none
  uint64_t covered_limit = 0;
  Fault fault = Fault::kNone;
  // Events (reads performed, or responses sent for kStall) before the fault
  unsigned fault_after = 0;
};

// Self-test stand-in for the slice's upstream port: a perfect memory that
// performs requests in acceptance order and answers per ID in order. It is
// no model of the slice.
class SelftestMemorySlave : public Agent {
 public:
  SelftestMemorySlave(Bench& bench, AxiPins& port, uint64_t seed, FlatMemory::Fill fill,
                      SlaveConfig config);

  FlatMemory memory;
  // Uncorrectable 64-bit words of a raw block
  std::set<uint64_t> damaged;
  bool fault_applied() const { return fault_applied_; }
  unsigned held() const { return held_; }
  void set_wready(double chance) { config_.wready = chance; }

  void drive() override;
  void observe() override;
  void on_reset() override;

 private:
  struct Op {
    bool write = false;
    uint8_t id = 0;
    uint64_t addr = 0;
    uint8_t len = 0;
    uint8_t size = 0;
    uint8_t burst = 0;
    bool supported = false;
    uint64_t accept_cycle = 0;
    std::array<uint8_t, kSectorBytes> data{};
    uint64_t strobe = 0;
    unsigned w_beats = 0;
    bool data_done = false;
    std::vector<Beat> beats;
    std::vector<uint8_t> beat_resp;
    uint8_t resp = kRespOkay;
    uint64_t due = 0;
    unsigned sent = 0;
    bool short_burst = false;
    bool stray_id = false;
  };
  using OpPtr = std::shared_ptr<Op>;

  bool faulty(Fault fault) const { return config_.fault == fault && !fault_applied_; }
  void accept(const AxiAddr& pins, bool write);
  void perform(Op& op);
  void perform_ready();
  OpPtr pick(std::array<std::deque<OpPtr>, kIdCount>& queues, bool reads, int exclude_id = -1);
  void finish_response();

  Bench& bench_;
  AxiPins& port_;
  Random random_;
  SlaveConfig config_;
  bool fault_applied_ = false;

  std::deque<OpPtr> order_;
  std::deque<OpPtr> awaiting_data_;
  std::array<std::deque<OpPtr>, kIdCount> r_queues_;
  std::array<std::deque<OpPtr>, kIdCount> b_queues_;
  OpPtr r_current_;
  OpPtr r_suspended_;
  OpPtr b_current_;
  bool r_shown_ = false;
  bool b_shown_ = false;
  bool r_stalled_ = false;
  unsigned held_ = 0;
  unsigned reads_performed_ = 0;
  unsigned responses_ = 0;
};

struct DownOp {
  bool write = false;
  bool meta = false;
  uint64_t addr = 0;
  unsigned beats = 4;
  std::vector<Beat> data;
  // Faults: a fixed ID even when busy, or no wait for overlapping transactions
  int force_id = -1;
  bool ignore_hazard = false;
};

struct DownMasterConfig {
  double gap = 0.2;
  double w_gap = 0.2;
  double rready = 0.8;
  double bready = 0.8;
  Fault fault = Fault::kNone;
};

// Self-test stand-in for the slice's downstream port: issues queued DRAM
// transactions under the interface's rules (IDs unique while outstanding, no
// overlap) and checks read data against its own reference memory.
class SelftestDramMaster : public Agent {
 public:
  SelftestDramMaster(Bench& bench, AxiPins& port, uint64_t seed, FlatMemory::Fill fill,
                     DownMasterConfig config);

  FlatMemory reference;
  void push(const DownOp& op) { queue_.push_back(std::make_shared<Pending>(Pending{op})); }
  bool idle() const { return queue_.empty() && in_flight_.empty() && !shown_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t bytes_read() const { return bytes_read_; }
  uint64_t bytes_written() const { return bytes_written_; }
  bool fault_applied() const { return fault_applied_; }

  void drive() override;
  void observe() override;
  void on_reset() override;

 private:
  struct Pending {
    DownOp op;
    uint8_t id = 0;
    unsigned w_sent = 0;
    unsigned r_received = 0;
    int bad_beat = -1;
    bool failed = false;
    std::vector<Beat> expect;
  };
  using PendingPtr = std::shared_ptr<Pending>;

  bool faulty(Fault fault) const { return config_.fault == fault && !fault_applied_; }
  bool can_issue(const Pending& pending, int* id) const;
  void retire(const PendingPtr& pending);

  Bench& bench_;
  AxiPins& port_;
  Random random_;
  DownMasterConfig config_;
  bool fault_applied_ = false;

  std::deque<PendingPtr> queue_;
  std::vector<PendingPtr> in_flight_;
  std::deque<PendingPtr> w_queue_;
  PendingPtr shown_;
  bool w_shown_ = false;
  bool aw_stalled_ = false;
  bool hold_aw_ = false;
  std::array<PendingPtr, kIdCount> reads_by_id_{};
  std::array<PendingPtr, kIdCount> writes_by_id_{};
  uint64_t error_responses_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t bytes_read_ = 0;
  uint64_t bytes_written_ = 0;
};

struct RegisterFileConfig {
  unsigned max_wait = 3;
  // Every access takes exactly max_wait wait states
  bool fixed_wait = false;
  unsigned init_cycles = 40;
  unsigned ready_delay = 3;
};

// Self-test stand-in for the APB register port and irq: ID, CONFIG, CTRL,
// STATUS, IRQ_STATUS and IRQ_ENABLE with the access rules of the register map
class SelftestRegisterFile : public Agent {
 public:
  SelftestRegisterFile(Bench& bench, SlicePins& pins, uint64_t seed, RegisterFileConfig config);

  void raise(uint32_t causes) { raised_ |= causes; }
  uint32_t ctrl() const { return ctrl_; }

  void drive() override;
  void observe() override;
  void on_reset() override;

 private:
  uint32_t read_register(uint16_t offset, bool* error) const;
  bool write_register(uint16_t offset, uint32_t value, uint8_t strb);

  Bench& bench_;
  SlicePins& pins_;
  Random random_;
  RegisterFileConfig config_;
  bool active_ = false;
  unsigned waited_ = 0;
  unsigned wait_target_ = 0;
  bool write_ = false;
  uint16_t addr_ = 0;
  uint32_t wdata_ = 0;
  uint8_t strb_ = 0;
  uint32_t ctrl_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t raised_ = 0;
  uint64_t enabled_cycles_ = 0;
  bool irq_ = false;
};

// Lays out variant U blocks in a DRAM image the way the interface gives it:
// SMT entries, runs of 1 to 4 segments that never cross 4 KiB, images from the codec
class UImageBuilder {
 public:
  explicit UImageBuilder(const ULayout& layout) : layout_(layout), next_segment_(0) {}

  struct Write {
    uint64_t addr;
    std::vector<uint8_t> bytes;
  };
  // Stores a block; returns the DRAM writes, segments first and SMT line last
  std::vector<Write> store(uint64_t block_addr, const codec::Block& block);
  uint64_t entry(uint64_t block_addr) const;

 private:
  uint64_t allocate(unsigned capacity);

  ULayout layout_;
  uint64_t next_segment_;
  std::vector<uint64_t> entries_;
};

// Block contents of the kinds the workloads name: zero, arrays, repeats, random
codec::Block random_block(Random& random);

}  // namespace zf::selftest

#endif
