// Downstream DRAM model

#ifndef ZF_DRAM_H
#define ZF_DRAM_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "zf_bench.h"
#include "zf_flat_memory.h"
#include "zf_random.h"

namespace zf::harness {

// Variant U memory layout as programmed in the layout registers
struct ULayout {
  uint64_t smt_base = 0;
  uint64_t smt_size = 0;
  uint64_t heap_base = 0;
  uint64_t heap_limit = 0;
  uint64_t stack_base = 0;

  uint64_t smt_bytes() const { return smt_size / 16; }
  uint64_t stack_bytes() const { return smt_size / 4; }
  uint64_t smt_entry(uint64_t block_addr) const { return smt_base + 8 * (block_addr / 128); }
};

// kGeneric takes any burst and checks only handshakes, for stand-in use
enum class DramFormat { kGeneric, kVariantC, kVariantU };

struct DramConfig {
  DramFormat format = DramFormat::kVariantC;
  unsigned latency_min = 60;
  unsigned latency_max = 60;
  // Answer across IDs in the order latencies expire, else in acceptance order
  bool reorder = true;
  // Pick the read to answer anew for every R beat, so that the bursts of
  // different IDs interleave beat by beat (needs reorder)
  bool interleave = false;
  // Keep the outstanding transactions through a reset of the slice and
  // answer them afterwards, as a memory that is not reset does
  bool survive_reset = false;
  double arready = 1.0;
  double awready = 1.0;
  double wready = 1.0;
  double r_gap = 0.0;
  double b_gap = 0.0;
  bool unique_ids = true;
  bool no_overlap = true;
  bool check_layout = false;
  ULayout layout;
  // rready and bready high from 4 cycles after reset until 256
  bool check_reset_drain = true;
};

struct DramErrorRule {
  uint64_t base = 0;
  uint64_t bytes = 0;
  bool reads = true;
  bool writes = true;
  uint8_t resp = kRespSlvErr;
  // Transactions still to fail, 0 for every one
  unsigned count = 0;
};

// AXI4 slave with a byte memory. Writes land when their last W beat arrives;
// reads take their data at the AR handshake.
class DramModel : public Agent {
 public:
  DramModel(Bench& bench, AxiPins& port, uint64_t seed, DramConfig config = {});

  DramConfig& config() { return config_; }
  FlatMemory& memory() { return memory_; }
  void add_error(const DramErrorRule& rule) { rules_.push_back(rule); }
  void clear_errors() { rules_.clear(); }

  uint64_t bytes_read() const { return bytes_read_; }
  uint64_t bytes_written() const { return bytes_written_; }
  uint64_t meta_bytes_read() const { return meta_bytes_read_; }
  uint64_t meta_bytes_written() const { return meta_bytes_written_; }
  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }
  uint64_t error_responses() const { return error_responses_; }
  // Responses that overtook an older transaction of their direction
  uint64_t overtakes() const { return overtakes_; }
  // R beats that followed a beat of another unfinished burst
  uint64_t interleaved_beats() const { return interleaved_beats_; }
  // Responses handshaked after a reset for transactions accepted before it
  uint64_t stale_beats() const { return stale_beats_; }
  uint64_t stale_responses() const { return stale_responses_; }
  void clear_counters();
  unsigned outstanding() const { return unsigned(read_list_.size() + write_list_.size()); }
  unsigned writes_outstanding() const { return unsigned(write_list_.size()); }
  // Reads of data blocks, whose IDs have bit 5 clear
  unsigned block_reads_outstanding() const;
  // Transactions from before the last reset still to be answered
  unsigned stale_outstanding() const;

  void drive() override;
  void observe() override;
  void on_reset() override;

 private:
  struct Txn {
    bool write = false;
    uint8_t id = 0;
    uint64_t addr = 0;
    uint8_t len = 0;
    uint8_t size = 0;
    uint8_t burst = 0;
    uint64_t serial = 0;
    uint64_t due = 0;
    uint8_t resp = kRespOkay;
    std::vector<Beat> data;
    std::vector<uint32_t> strb;
    unsigned beats = 0;
    bool data_done = false;
    // Accepted before the last reset
    bool stale = false;

    uint64_t bytes() const { return uint64_t(len + 1) << size; }
  };
  using TxnPtr = std::shared_ptr<Txn>;
  struct EarlyBeat {
    Beat data;
    uint32_t strb;
    bool last;
  };

  unsigned latency();
  uint8_t error_for(const Txn& txn);
  void check_request(const AxiAddr& request, bool write);
  void check_overlap(const Txn& txn);
  void add_write_beat(Txn& txn, const Beat& data, uint32_t strb, bool last);
  TxnPtr pick(std::deque<TxnPtr>& list, const TxnPtr& avoid = nullptr);
  void accept_read();
  void accept_write();

  Bench& bench_;
  AxiPins& port_;
  Random random_;
  DramConfig config_;
  FlatMemory memory_;
  std::vector<DramErrorRule> rules_;

  std::deque<TxnPtr> read_list_;
  std::deque<TxnPtr> write_list_;
  std::deque<TxnPtr> awaiting_data_;
  std::deque<EarlyBeat> early_beats_;
  std::array<unsigned, kIdCount> reads_per_id_{};
  std::array<unsigned, kIdCount> writes_per_id_{};
  TxnPtr r_current_;
  TxnPtr b_current_;
  bool r_shown_ = false;
  bool b_shown_ = false;
  bool w_early_reported_ = false;
  bool drain_reported_ = false;
  uint64_t serial_ = 0;

  uint64_t bytes_read_ = 0;
  uint64_t bytes_written_ = 0;
  uint64_t meta_bytes_read_ = 0;
  uint64_t meta_bytes_written_ = 0;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
  uint64_t error_responses_ = 0;
  uint64_t overtakes_ = 0;
  uint64_t interleaved_beats_ = 0;
  uint64_t stale_beats_ = 0;
  uint64_t stale_responses_ = 0;
  TxnPtr r_last_;
};

}  // namespace zf::harness

#endif
