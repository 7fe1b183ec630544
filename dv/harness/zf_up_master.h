// Upstream AXI4 master

#ifndef ZF_UP_MASTER_H
#define ZF_UP_MASTER_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "zf_bench.h"
#include "zf_random.h"

namespace zf::harness {

struct UpRequest {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 1;
  uint8_t size = 5;
  uint8_t burst = kBurstIncr;
  uint8_t lock = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
  uint8_t qos = 0;
  std::vector<Beat> data;
  std::vector<uint32_t> strb;

  // 64-byte read, INCR at a sector or WRAP at a 32-byte address
  static UpRequest read(uint8_t id, uint64_t addr, uint8_t burst = kBurstIncr);
  // 64-byte write; data and strobe are given in address order over the sector
  static UpRequest write_sector(uint8_t id, uint64_t addr, const uint8_t* data, uint64_t strobe,
                                uint8_t burst = kBurstIncr);
  // Any burst form, write data zero-filled with all strobes
  static UpRequest raw(bool write, uint8_t id, uint64_t addr, uint8_t len, uint8_t size,
                       uint8_t burst);
};

struct UpMasterConfig {
  double ar_gap = 0.2;
  double aw_gap = 0.2;
  double w_gap = 0.2;
  double rready = 0.8;
  double bready = 0.8;
  // W of a write may be shown once its AW is shown
  bool early_w = true;
  // Accepted and unanswered requests the master allows itself, 0 for no limit
  unsigned max_outstanding = 0;
};

struct UpCompletion {
  UpRequest request;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;
  std::vector<Beat> data;
  std::vector<uint8_t> resp;
};

// Issues queued requests with random gaps and back-pressure. Checks framing of
// R and B: the ID has a request outstanding, R bursts are not interleaved,
// rlast is on the last beat, B follows the last W beat.
class UpstreamMaster : public Agent {
 public:
  UpstreamMaster(Bench& bench, AxiPins& port, uint64_t seed, UpMasterConfig config = {});

  void push(const UpRequest& request);
  void set_config(const UpMasterConfig& config) { config_ = config; }
  UpMasterConfig& config() { return config_; }
  void hold_responses(bool hold) { hold_ = hold; }

  unsigned queued() const;
  unsigned outstanding() const { return outstanding_; }
  bool idle() const { return queued() == 0 && outstanding_ == 0; }
  uint64_t reads_done() const { return reads_done_; }
  uint64_t writes_done() const { return writes_done_; }
  uint64_t accepted() const { return accepted_; }

  std::function<void(const UpCompletion&)> on_complete;

  void drive() override;
  void observe() override;
  void on_reset() override;

 private:
  struct Pending {
    UpRequest request;
    bool aw_shown = false;
    bool aw_done = false;
    unsigned w_sent = 0;
    UpCompletion completion;
  };
  using PendingPtr = std::shared_ptr<Pending>;

  bool may_issue() const;
  void complete(const PendingPtr& pending);

  Bench& bench_;
  AxiPins& port_;
  Random random_;
  UpMasterConfig config_;
  bool hold_ = false;

  std::deque<PendingPtr> ar_queue_;
  std::deque<PendingPtr> aw_queue_;
  std::deque<PendingPtr> w_queue_;
  PendingPtr ar_shown_;
  PendingPtr aw_shown_;
  bool w_shown_ = false;
  std::array<std::deque<PendingPtr>, kIdCount> reads_;
  std::array<std::deque<PendingPtr>, kIdCount> writes_;
  bool r_in_burst_ = false;
  uint8_t r_burst_id_ = 0;
  unsigned outstanding_ = 0;
  uint64_t reads_done_ = 0;
  uint64_t writes_done_ = 0;
  uint64_t accepted_ = 0;
};

}  // namespace zf::harness

#endif
