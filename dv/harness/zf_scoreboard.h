// Upstream monitor and flat-memory scoreboard

#ifndef ZF_SCOREBOARD_H
#define ZF_SCOREBOARD_H

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <vector>

#include "zf_bench.h"
#include "zf_flat_memory.h"

namespace zf::harness {

enum class Expect { kOkay, kSlverr, kEither };
enum class WriteEffect { kApply, kDiscard, kUnknown };

// Expected result of one supported request. Sector byte masks have bit k for
// byte k of the 64-byte sector.
struct Outcome {
  Expect resp = Expect::kOkay;
  // Read: every beat holding one of these bytes must be SLVERR
  uint64_t error_bytes = 0;
  WriteEffect effect = WriteEffect::kApply;
  // Write: bytes left undefined once it is performed
  uint64_t unknown_bytes = 0;
};

struct UpTxn {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  bool supported = false;
  uint64_t accept_cycle = 0;
  uint64_t serial = 0;
  Outcome outcome;
  unsigned beats = 0;
  // Read: sector value at acceptance, patched by older writes still without data
  std::array<uint8_t, kSectorBytes> expect{};
  std::bitset<kSectorBytes> unknown;
  unsigned waits = 0;
  bool early_reported = false;
  // Write: sector data in address order
  std::array<uint8_t, kSectorBytes> data{};
  uint64_t strobe = 0;
  bool data_done = false;
  std::vector<std::shared_ptr<UpTxn>> dependents;

  uint64_t sector() const { return addr & ~uint64_t(kSectorBytes - 1); }
};

// Rebuilds upstream transactions from the pins. A write is performed at its
// AW handshake in acceptance order (AR before AW in one cycle), with its data
// filled in when its last W beat arrives. Each read is checked against the
// memory as it stood at its AR handshake.
class UpstreamScoreboard : public Agent {
 public:
  using Hook = std::function<Outcome(const UpTxn&)>;

  UpstreamScoreboard(Bench& bench, const AxiPins& port, FlatMemory& memory)
      : bench_(bench), port_(port), memory_(memory) {}

  static bool supported_form(const AxiAddr& request);
  // The slice's own port rules: wready only for an accepted write, at most 64 held
  void set_slice_rules(bool check) { slice_rules_ = check; }
  // Variant U: requests at or above SMT_SIZE are unsupported; 0 for none
  void set_covered_limit(uint64_t limit) { covered_limit_ = limit; }
  // Outcome of supported requests: reads at acceptance, writes once their data is complete
  void set_hook(Hook hook) { hook_ = std::move(hook); }
  // Damaged 64-bit word of a raw block (uncorrectable data)
  void mark_damaged(uint64_t addr) { damaged_.insert(addr & ~uint64_t(7)); }
  bool damaged(uint64_t addr) const { return damaged_.count(addr & ~uint64_t(7)) != 0; }
  size_t damaged_words() const { return damaged_.size(); }
  Outcome damage_outcome(const UpTxn& txn);

  FlatMemory& memory() { return memory_; }
  unsigned held() const { return held_; }
  bool idle() const { return held_ == 0; }
  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t writes_checked() const { return writes_checked_; }
  uint64_t unsupported_checked() const { return unsupported_checked_; }
  // Reads accepted while an older write to their sector still lacked data
  uint64_t reads_waited() const { return reads_waited_; }
  // Every accepted request must have been answered
  void finish();

  void observe() override;
  void on_reset() override;

 private:
  using TxnPtr = std::shared_ptr<UpTxn>;

  TxnPtr accept(const AxiAddr& pins, bool write);
  void write_beat();
  void perform_write(UpTxn& txn);
  void read_beat();
  void write_response();
  bool resp_ok(Expect expect, uint8_t resp) const;

  Bench& bench_;
  const AxiPins& port_;
  FlatMemory& memory_;
  Hook hook_;
  std::set<uint64_t> damaged_;
  uint64_t covered_limit_ = 0;
  bool slice_rules_ = true;

  std::array<std::deque<TxnPtr>, kIdCount> reads_;
  std::array<std::deque<TxnPtr>, kIdCount> writes_;
  std::deque<TxnPtr> awaiting_data_;
  unsigned held_ = 0;
  uint64_t serial_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t writes_checked_ = 0;
  uint64_t unsupported_checked_ = 0;
  uint64_t reads_waited_ = 0;
};

}  // namespace zf::harness

#endif
