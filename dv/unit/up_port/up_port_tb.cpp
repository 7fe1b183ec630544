// Upstream port unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzf_up_port_lint_top.h"
#include "verilated.h"

namespace {

// Variant U answers addresses at or above SMT_SIZE with SLVERR
#ifdef ZF_TB_VARIANT_U
constexpr bool kVariantU = true;
#else
constexpr bool kVariantU = false;
#endif

constexpr unsigned kBeatBytes = 32;
constexpr unsigned kBlockBytes = 128;
constexpr unsigned kEntries = 64;
constexpr unsigned kOutcomeDone = 0;
constexpr unsigned kOutcomeParked = 1;
constexpr unsigned kOutcomeRetry = 2;
constexpr unsigned kRetryNoMshr = 0;
constexpr unsigned kRetryTargetsFull = 1;
constexpr unsigned kRetryWriteBack = 2;
constexpr unsigned kRetryReplay = 3;
constexpr unsigned kRespOkay = 0;
constexpr unsigned kRespSlverr = 2;
constexpr unsigned kKindRead = 0;
constexpr unsigned kKindWrite = 1;
constexpr unsigned kKindClean = 5;

using Beat = std::array<uint8_t, kBeatBytes>;
using Block = std::array<uint8_t, kBlockBytes>;

// Wide port access
template <class Wide>
void put_beat(Wide& wide, const Beat& beat) {
  for (unsigned word = 0; word < kBeatBytes / 4; ++word) {
    wide[word] = uint32_t(beat[4 * word]) | uint32_t(beat[4 * word + 1]) << 8 |
                 uint32_t(beat[4 * word + 2]) << 16 | uint32_t(beat[4 * word + 3]) << 24;
  }
}

template <class Wide>
Beat get_beat(const Wide& wide) {
  Beat beat{};
  for (unsigned byte = 0; byte < kBeatBytes; ++byte) beat[byte] = uint8_t(wide[byte / 4] >> (8 * (byte % 4)));
  return beat;
}

// Initial memory content, the same for the stand-in and the reference
uint8_t initial_byte(uint64_t block, unsigned offset) {
  uint64_t x = block * 0x9E3779B97F4A7C15ull + offset * 0xBF58476D1CE4E5B9ull;
  x ^= x >> 29;
  return uint8_t(x * 0x94D049BB133111EBull >> 56);
}

struct Memory {
  std::map<uint64_t, Block> blocks;
  Block& at(uint64_t block) {
    auto it = blocks.find(block);
    if (it == blocks.end()) {
      Block fresh;
      for (unsigned i = 0; i < kBlockBytes; ++i) fresh[i] = initial_byte(block, i);
      it = blocks.emplace(block, fresh).first;
    }
    return it->second;
  }
};

struct Request {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 1;
  uint8_t size = 5;
  uint8_t burst = 1;
  std::vector<Beat> wdata;
  std::vector<uint32_t> wstrb;
  bool form_supported() const {
    return len == 1 && size == 5 &&
           ((burst == 1 && (addr & 63) == 0) || (burst == 2 && (addr & 31) == 0));
  }
  bool supported(uint64_t smt_size) const {
    return form_supported() && (!kVariantU || addr < smt_size);
  }
};

struct Expected {
  Request request;
  std::vector<Beat> data;
  bool error = false;
};

// Valid/ready channel source with random gaps before each item
template <class Item>
struct Source {
  std::deque<Item> queue;
  bool shown = false;
  double gap = 0.3;
  bool step(std::mt19937_64& rng) {
    if (!shown && !queue.empty()) shown = std::uniform_real_distribution<>(0, 1)(rng) >= gap;
    return shown;
  }
  void taken() {
    queue.pop_front();
    shown = false;
  }
};

struct HitBeat {
  unsigned req;
  unsigned beat;
  Beat data;
  bool error;
  bool damaged = false;
  unsigned ptr = 0;
};

// Error report of the port, as taken by the control unit
struct Report {
  unsigned kind;
  unsigned source;
  unsigned detail;
  uint64_t addr;
};

struct Completion {
  unsigned req;
  unsigned outcome;
  unsigned retry;
  unsigned resp;
};

struct TargetDone {
  unsigned req;
  unsigned resp;
};

struct WbufReq {
  unsigned req;
  unsigned beat;
};

// Operation in the tag-pipeline stand-in
struct Op {
  unsigned req = 0;
  unsigned kind = 0;
  uint64_t block = 0;
  unsigned sector = 0;
  uint64_t due = 0;
  unsigned beats_seen = 0;
  std::array<Beat, 2> wdata{};
  std::array<uint32_t, 2> wstrb{};
};

struct Mshr {
  std::deque<Op> targets;
  uint64_t fill_time = 0;
  bool busy = false;  // a write target waits for its data
  Op current;
};

struct Config {
  double hit_rate = 0.55;
  double park_rate = 0.3;
  double retry_rate = 0.1;
  double replay_rate = 0.03;
  double lookup_ready = 0.8;
  double rready = 0.8;
  double bready = 0.8;
  double wbuf_data_ready = 0.8;
  double errlog_ready = 1.0;
  double standin_gap = 0.3;
  double request_gap = 0.3;
  unsigned max_latency = 8;
  unsigned fill_delay = 5;  // fewest cycles from a park to its fill, 40 more at random
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    dut_ = std::make_unique<Vzf_up_port_lint_top>(context_.get());
    clear_inputs();
  }

  Vzf_up_port_lint_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  Config config;
  uint64_t smt_size = uint64_t(1) << 24;
  std::vector<std::string> errors;
  bool enable = false;
  bool hold_responses = false;
  bool hold_answer = false;
  bool check_hold = false;  // report a last answer started under the hold
  std::vector<uint64_t> answer_cycles;  // last R beats and Bs taken, in order
  unsigned lookups_seen = 0;
  unsigned lookups_write = 0;
  unsigned maint_lookups = 0;
  unsigned maint_done_seen = 0;
  unsigned hit_error_next = 0;  // read hits whose beat 1 carries an error
  bool hit_error_damaged = true;  // such a beat is a damaged raw read, not a decompressor error
  std::vector<Report> reports;
  std::vector<Report> damaged_sent;  // reports owed for the damaged beats taken
  unsigned uncorrectable_counted = 0;
  std::function<void()> on_cycle;

  double uniform() { return std::uniform_real_distribution<>(0, 1)(rng_); }
  unsigned below(unsigned n) { return unsigned(rng_() % n); }

  void error(const std::string& text) {
    if (errors.size() < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    errors.push_back(text);
  }

  bool assertions_failed() const { return context_->gotError(); }
  void clear_assertions() { context_->gotError(false); }

  // Queue requests on the master
  void push(const Request& request) {
    if (request.write) aw_.queue.push_back(request);
    else ar_.queue.push_back(request);
  }

  bool master_idle() const {
    return ar_.queue.empty() && aw_.queue.empty() && w_.empty() && outstanding() == 0;
  }
  unsigned outstanding() const {
    unsigned count = 0;
    for (auto& [id, list] : r_expect_) count += list.size();
    for (auto& [id, list] : b_expect_) count += list.size();
    return count + (r_current_ ? 1 : 0);
  }
  unsigned accepted() const { return accepted_; }

  void reset(unsigned cycles = 6) {
    rst_ = true;
    for (unsigned i = 0; i < cycles; ++i) {
      drive_reset_inputs();
      dut_->eval();
      if (dut_->s_axi_arready || dut_->s_axi_awready || dut_->s_axi_wready || dut_->s_axi_rvalid ||
          dut_->s_axi_bvalid) {
        error("ready or valid high in reset");
      }
      tick();
    }
    rst_ = false;
    forget();
  }

  // Drop every request in flight on both sides, as a reset does
  void forget() {
    ar_ = {};
    aw_ = {};
    w_.clear();
    w_beat_ = 0;
    aw_shown_pushed_ = false;
    r_expect_.clear();
    b_expect_.clear();
    r_current_.reset();
    r_beat_ = 0;
    r_shown_ = false;
    b_shown_ = false;
    taken_hist_.clear();
    started_hist_.clear();
    hold_hist_.clear();
    offered_hist_.clear();
    ops_.clear();
    mshrs_.clear();
    write_ops_.clear();
    complete_ = {};
    hit_ = {};
    fill_ = {};
    target_ = {};
    tag_wbuf_ = {};
    miss_wbuf_ = {};
    wakes_.clear();
    reference_ = memory_;
  }

  // Memory contents shared by the stand-in and the reference
  void reload(const Memory& memory) {
    memory_ = memory;
    reference_ = memory;
  }

  void step() {
    drive();
    dut_->eval();
    sample();
    if (on_cycle) on_cycle();
    tick();
  }

  bool run_until_idle(uint64_t limit) {
    uint64_t end = cycle_ + limit;
    while (cycle_ < end) {
      step();
      if (master_idle() && backend_idle()) return true;
    }
    error("time-out with " + std::to_string(outstanding()) + " responses outstanding");
    return false;
  }

  bool backend_idle() const { return ops_.empty() && mshrs_.empty() && write_ops_.empty(); }

 private:
  void clear_inputs() {
    auto& d = *dut_;
    d.clk = 0;
    d.rst_n = 0;
    d.s_axi_arvalid = 0;
    d.s_axi_awvalid = 0;
    d.s_axi_wvalid = 0;
    d.s_axi_rready = 0;
    d.s_axi_bready = 0;
    d.lookup_ready = 0;
    d.tag_wbuf_req_valid = 0;
    d.tag_wbuf_data_ready = 0;
    d.complete_valid = 0;
    d.hit_valid = 0;
    d.miss_wbuf_req_valid = 0;
    d.miss_wbuf_data_ready = 0;
    d.fill_valid = 0;
    d.target_done_valid = 0;
    d.wake = 0;
    d.cfg_enable = 0;
    d.cfg_smt_size = 0;
    d.cmd_hold_answer = 0;
    d.maint_valid = 0;
    d.maint_done_ready = 1;
    d.errlog_ready = 1;
    d.hit_damaged = 0;
    d.hit_ptr = 0;
  }

  void drive_reset_inputs() {
    clear_inputs();
    // A master that keeps offering during reset must not be taken
    dut_->s_axi_arvalid = 1;
    dut_->s_axi_awvalid = 1;
    dut_->s_axi_wvalid = 1;
    dut_->s_axi_arlen = 1;
    dut_->s_axi_arsize = 5;
    dut_->s_axi_arburst = 1;
  }

  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
  }

  void drive() {
    auto& d = *dut_;
    d.rst_n = 1;
    d.cfg_enable = enable;
    d.cfg_smt_size = smt_size;
    d.cmd_hold_answer = hold_answer;

    // Master address channels
    ar_.gap = config.request_gap;
    aw_.gap = config.request_gap;
    d.s_axi_arvalid = ar_.step(rng_);
    if (d.s_axi_arvalid) {
      const Request& r = ar_.queue.front();
      d.s_axi_arid = r.id;
      d.s_axi_araddr = r.addr;
      d.s_axi_arlen = r.len;
      d.s_axi_arsize = r.size;
      d.s_axi_arburst = r.burst;
    }
    d.s_axi_awvalid = aw_.step(rng_);
    if (d.s_axi_awvalid) {
      const Request& r = aw_.queue.front();
      d.s_axi_awid = r.id;
      d.s_axi_awaddr = r.addr;
      d.s_axi_awlen = r.len;
      d.s_axi_awsize = r.size;
      d.s_axi_awburst = r.burst;
      // W may be shown as soon as its AW is shown
      if (!aw_shown_pushed_) {
        w_.push_back(r);
        aw_shown_pushed_ = true;
      }
    }
    d.s_axi_wvalid = !w_.empty() && uniform() < 0.8;
    if (d.s_axi_wvalid) {
      const Request& r = w_.front();
      put_beat(d.s_axi_wdata, r.wdata[w_beat_]);
      d.s_axi_wstrb = r.wstrb[w_beat_];
      d.s_axi_wlast = w_beat_ == r.len;
    }
    d.s_axi_rready = !hold_responses && uniform() < config.rready;
    d.s_axi_bready = !hold_responses && uniform() < config.bready;

    // Stand-in side
    d.lookup_ready = uniform() < config.lookup_ready;
    process_ops();
    complete_.gap = config.standin_gap;
    hit_.gap = config.standin_gap;
    d.complete_valid = complete_.step(rng_);
    if (d.complete_valid) {
      auto& c = complete_.queue.front();
      d.complete_req = c.req;
      d.complete_outcome = c.outcome;
      d.complete_retry = c.retry;
      d.complete_resp = c.resp;
      d.complete_mshr = 0;
    }
    d.hit_valid = hit_.step(rng_);
    if (d.hit_valid) {
      auto& h = hit_.queue.front();
      d.hit_req = h.req;
      d.hit_beat = h.beat;
      put_beat(d.hit_data, h.data);
      d.hit_error = h.error;
      d.hit_damaged = h.damaged;
      d.hit_ptr = h.ptr;
    }
    d.fill_valid = fill_.step(rng_);
    if (d.fill_valid) {
      auto& h = fill_.queue.front();
      d.fill_req = h.req;
      d.fill_beat = h.beat;
      put_beat(d.fill_data, h.data);
      d.fill_error = h.error;
    }
    d.target_done_valid = target_.step(rng_);
    if (d.target_done_valid) {
      d.target_done_req = target_.queue.front().req;
      d.target_done_resp = target_.queue.front().resp;
    }
    d.tag_wbuf_req_valid = tag_wbuf_.step(rng_);
    if (d.tag_wbuf_req_valid) {
      d.tag_wbuf_req_entry = tag_wbuf_.queue.front().req;
      d.tag_wbuf_req_beat = tag_wbuf_.queue.front().beat;
    }
    d.miss_wbuf_req_valid = miss_wbuf_.step(rng_);
    if (d.miss_wbuf_req_valid) {
      d.miss_wbuf_req_entry = miss_wbuf_.queue.front().req;
      d.miss_wbuf_req_beat = miss_wbuf_.queue.front().beat;
    }
    d.tag_wbuf_data_ready = uniform() < config.wbuf_data_ready;
    d.errlog_ready = uniform() < config.errlog_ready;
    d.miss_wbuf_data_ready = uniform() < config.wbuf_data_ready;
    auto wake = wakes_.find(cycle_);
    d.wake = wake == wakes_.end() ? 0 : wake->second;
    if (wake != wakes_.end()) wakes_.erase(wake);
    // Stray wake-ups are harmless
    if (uniform() < 0.01) d.wake |= 1u << below(4);
  }

  // Acceptance order: AR before AW in one cycle
  void sample() {
    auto& d = *dut_;
    if (d.s_axi_arvalid && d.s_axi_arready) {
      Request r = ar_.queue.front();
      ar_.taken();
      ++accepted_;
      Expected e{r, {}, !r.supported(smt_size)};
      if (r.supported(smt_size)) {
        Block& block = reference_.at(r.addr / kBlockBytes);
        unsigned sector = (r.addr / 64) % 2;
        unsigned first = (r.addr / 32) % 2;
        for (unsigned k = 0; k < 2; ++k) {
          Beat beat;
          unsigned half = first ^ k;
          for (unsigned i = 0; i < kBeatBytes; ++i) beat[i] = block[sector * 64 + half * 32 + i];
          e.data.push_back(beat);
        }
      }
      r_expect_[r.id].push_back(e);
    }
    if (d.s_axi_awvalid && d.s_axi_awready) {
      Request r = aw_.queue.front();
      aw_.taken();
      aw_shown_pushed_ = false;
      ++accepted_;
      if (r.supported(smt_size)) {
        Block& block = reference_.at(r.addr / kBlockBytes);
        unsigned sector = (r.addr / 64) % 2;
        unsigned first = (r.addr / 32) % 2;
        for (unsigned k = 0; k < 2; ++k) {
          unsigned half = first ^ k;
          for (unsigned i = 0; i < kBeatBytes; ++i) {
            if ((r.wstrb[k] >> i) & 1) block[sector * 64 + half * 32 + i] = r.wdata[k][i];
          }
        }
      }
      b_expect_[r.id].push_back(Expected{r, {}, !r.supported(smt_size)});
    }
    if (d.s_axi_wvalid && d.s_axi_wready) {
      if (w_.empty()) {
        error("W taken with no write shown");
      } else if (++w_beat_ > w_.front().len) {
        w_.pop_front();
        w_beat_ = 0;
      }
    }
    watch_hold();
    check_r();
    check_b();
    sample_backend();
  }

  // The port registers the hold and the offers of a cycle, and an answer it starts
  // shows one cycle later. An answer that shows in cycle c was therefore started
  // in c - 1 under the hold and offers of c - 2, with the requests taken up to
  // c - 2 in the table and the answers shown up to c - 1 already started.
  void watch_hold() {
    auto& d = *dut_;
    if (rst_) return;
    bool r_new = d.s_axi_rvalid && !r_shown_;
    bool b_new = d.s_axi_bvalid && !b_shown_;
    unsigned taken_now = (d.s_axi_arvalid && d.s_axi_arready) + (d.s_axi_awvalid && d.s_axi_awready);
    size_t n = taken_hist_.size();
    if (check_hold && (r_new || b_new) && n >= 2) {
      bool held = hold_hist_[n - 2] && !offered_hist_[n - 2];
      uint64_t open = taken_hist_[n - 2] - started_hist_[n - 1];
      if (held && open == unsigned(r_new) + unsigned(b_new)) {
        error(std::string("last answer started under the hold (") + (r_new ? "R" : "") +
              (b_new ? "B" : "") + ")");
      }
    }
    uint64_t taken = (n ? taken_hist_[n - 1] : 0) + taken_now;
    uint64_t started = (n ? started_hist_[n - 1] : 0) + r_new + b_new;
    taken_hist_.push_back(taken);
    started_hist_.push_back(started);
    hold_hist_.push_back(d.cmd_hold_answer);
    offered_hist_.push_back(d.s_axi_arvalid || d.s_axi_awvalid || d.maint_valid);
    if (d.s_axi_rvalid && d.s_axi_rready && d.s_axi_rlast) r_shown_ = false;
    else if (d.s_axi_rvalid) r_shown_ = true;
    b_shown_ = d.s_axi_bvalid && !d.s_axi_bready;
    if (d.s_axi_rvalid && d.s_axi_rready && d.s_axi_rlast) answer_cycles.push_back(cycle_);
    if (d.s_axi_bvalid && d.s_axi_bready) answer_cycles.push_back(cycle_);
  }

  void trace() {
    static bool on = std::getenv("UP_PORT_TRACE") != nullptr;
    if (!on) return;
    auto& d = *dut_;
    if (d.s_axi_rvalid && d.s_axi_rready) std::printf("%llu R id %u resp %u last %u\n", (unsigned long long)cycle_, d.s_axi_rid, d.s_axi_rresp, d.s_axi_rlast);
    if (d.s_axi_bvalid && d.s_axi_bready) std::printf("%llu B id %u resp %u\n", (unsigned long long)cycle_, d.s_axi_bid, d.s_axi_bresp);
    if (d.lookup_valid && d.lookup_ready) std::printf("%llu L req %u kind %u block %llx\n", (unsigned long long)cycle_, d.lookup_req, d.lookup_kind, (unsigned long long)d.lookup_block);
    if (d.complete_valid && d.complete_ready) std::printf("%llu C req %u outcome %u retry %u\n", (unsigned long long)cycle_, d.complete_req, d.complete_outcome, d.complete_retry);
    if (d.hit_valid && d.hit_ready) std::printf("%llu H req %u beat %u err %u\n", (unsigned long long)cycle_, d.hit_req, d.hit_beat, d.hit_error);
    if (d.fill_valid && d.fill_ready) std::printf("%llu F req %u beat %u\n", (unsigned long long)cycle_, d.fill_req, d.fill_beat);
    if (d.target_done_valid && d.target_done_ready) std::printf("%llu T req %u\n", (unsigned long long)cycle_, d.target_done_req);
    if (d.wake) std::printf("%llu W %x\n", (unsigned long long)cycle_, d.wake);
    if (d.s_axi_arvalid && d.s_axi_arready) std::printf("%llu AR id %u addr %llx\n", (unsigned long long)cycle_, d.s_axi_arid, (unsigned long long)d.s_axi_araddr);
    if (d.s_axi_awvalid && d.s_axi_awready) std::printf("%llu AW id %u addr %llx\n", (unsigned long long)cycle_, d.s_axi_awid, (unsigned long long)d.s_axi_awaddr);
  }

  void check_r() {
    auto& d = *dut_;
    trace();
    if (!(d.s_axi_rvalid && d.s_axi_rready)) return;
    unsigned id = d.s_axi_rid;
    if (!r_current_) {
      auto& list = r_expect_[id];
      if (list.empty()) {
        error("R beat for ID " + std::to_string(id) + " with no read outstanding");
        return;
      }
      r_current_ = std::make_unique<Expected>(list.front());
      list.pop_front();
      r_beat_ = 0;
    } else if (r_current_->request.id != id) {
      error("R beats of two bursts interleaved");
    }
    const Expected& e = *r_current_;
    bool last = r_beat_ == e.request.len;
    if (bool(d.s_axi_rlast) != last) error("rlast on beat " + std::to_string(r_beat_));
    Beat beat = get_beat(d.s_axi_rdata);
    if (e.error) {
      if (d.s_axi_rresp != kRespSlverr) error("unsupported read beat without SLVERR");
      if (beat != Beat{}) error("unsupported read beat with nonzero data");
    } else if (d.s_axi_rresp == kRespSlverr && hit_error_expected_ > 0) {
      --hit_error_expected_;
      ++hit_errors_seen_;
    } else if (d.s_axi_rresp != kRespOkay) {
      error("read beat with SLVERR");
    } else if (beat != e.data[r_beat_]) {
      error("read data differs, ID " + std::to_string(id) + " address " +
            std::to_string(e.request.addr) + " beat " + std::to_string(r_beat_));
    }
    if (last) r_current_.reset();
    else ++r_beat_;
  }

  void check_b() {
    auto& d = *dut_;
    if (!(d.s_axi_bvalid && d.s_axi_bready)) return;
    auto& list = b_expect_[d.s_axi_bid];
    if (list.empty()) {
      error("B for ID " + std::to_string(d.s_axi_bid) + " with no write outstanding");
      return;
    }
    unsigned want = list.front().error ? kRespSlverr : kRespOkay;
    if (d.s_axi_bresp != want) error("B response " + std::to_string(d.s_axi_bresp));
    list.pop_front();
  }

  // Stand-in for the tag pipeline and miss engine
  void sample_backend() {
    auto& d = *dut_;
    if (d.lookup_valid && d.lookup_ready) {
      Op op;
      op.req = d.lookup_req;
      op.kind = d.lookup_kind;
      op.block = d.lookup_block;
      op.sector = d.lookup_sector;
      op.due = cycle_ + 1 + below(config.max_latency);
      ops_block_[op.req] = op.block;
      ++lookups_seen;
      if (op.kind == kKindWrite) ++lookups_write;
      if (op.kind & 4) ++maint_lookups;
      ops_.push_back(op);
    }
    if (d.complete_valid && d.complete_ready) complete_.taken();
    if (d.hit_valid && d.hit_ready) {
      const HitBeat& h = hit_.queue.front();
      if (h.damaged) damaged_sent.push_back({1, 1, h.ptr, ops_block_[h.req] * kBlockBytes});
      hit_.taken();
    }
    if (d.errlog_valid && d.errlog_ready) {
      reports.push_back({d.errlog_kind, d.errlog_source, d.errlog_detail, d.errlog_addr});
    }
    uncorrectable_counted += d.count_uncorrectable;
    if (d.fill_valid && d.fill_ready) fill_.taken();
    if (d.target_done_valid && d.target_done_ready) target_.taken();
    if (d.tag_wbuf_req_valid && d.tag_wbuf_req_ready) tag_wbuf_.taken();
    if (d.miss_wbuf_req_valid && d.miss_wbuf_req_ready) miss_wbuf_.taken();
    if (d.tag_wbuf_data_valid && d.tag_wbuf_data_ready) {
      take_wbuf(d.tag_wbuf_data_entry, d.tag_wbuf_data_beat, get_beat(d.tag_wbuf_data_data),
                d.tag_wbuf_data_strb, false);
    }
    if (d.miss_wbuf_data_valid && d.miss_wbuf_data_ready) {
      take_wbuf(d.miss_wbuf_data_entry, d.miss_wbuf_data_beat, get_beat(d.miss_wbuf_data_data),
                d.miss_wbuf_data_strb, true);
    }
    if (d.maint_done_valid && d.maint_done_ready) ++maint_done_seen;
  }

  void apply_write(const Op& op) {
    Block& block = memory_.at(op.block);
    for (unsigned half = 0; half < 2; ++half) {
      for (unsigned i = 0; i < kBeatBytes; ++i) {
        if ((op.wstrb[half] >> i) & 1) block[op.sector * 64 + half * 32 + i] = op.wdata[half][i];
      }
    }
  }

  void read_beats(const Op& op, Source<HitBeat>& out, bool error_beat, bool damaged = false) {
    Block& block = memory_.at(op.block);
    for (unsigned half = 0; half < 2; ++half) {
      HitBeat beat{op.req, half, {}, error_beat && half == 1};
      beat.damaged = damaged && beat.error;
      beat.ptr = damaged ? below(1u << 13) : 0;
      for (unsigned i = 0; i < kBeatBytes; ++i) beat.data[i] = block[op.sector * 64 + half * 32 + i];
      out.queue.push_back(beat);
    }
  }

  void take_wbuf(unsigned req, unsigned beat, const Beat& data, uint32_t strb, bool from_miss) {
    auto it = write_ops_.find(req);
    if (it == write_ops_.end()) {
      error("write-buffer data for entry " + std::to_string(req) + " not asked for");
      return;
    }
    Op& op = it->second;
    op.wdata[beat] = data;
    op.wstrb[beat] = strb;
    if (++op.beats_seen < 2) return;
    apply_write(op);
    if (from_miss) {
      target_.queue.push_back({op.req, kRespOkay});
      mshrs_[op.block].busy = false;
    } else {
      complete_.queue.push_back({op.req, kOutcomeDone, 0, kRespOkay});
    }
    write_ops_.erase(it);
  }

  void fetch(const Op& op, Source<WbufReq>& out) {
    Op copy = op;
    copy.beats_seen = 0;
    write_ops_[op.req] = copy;
    out.queue.push_back({op.req, 0});
    out.queue.push_back({op.req, 1});
  }

  void schedule_wake(unsigned reason, uint64_t when) { wakes_[when] |= 1u << reason; }

  void process_ops() {
    // One lookup outcome per cycle
    for (auto it = ops_.begin(); it != ops_.end(); ++it) {
      if (it->due > cycle_) continue;
      Op op = *it;
      ops_.erase(it);
      decide(op);
      break;
    }
    // MSHRs walk their targets in order
    for (auto it = mshrs_.begin(); it != mshrs_.end();) {
      Mshr& m = it->second;
      if (m.busy || m.fill_time > cycle_) {
        ++it;
        continue;
      }
      if (m.targets.empty()) {
        schedule_wake(kRetryTargetsFull, cycle_ + 1 + below(3));
        schedule_wake(kRetryNoMshr, cycle_ + 1 + below(3));
        it = mshrs_.erase(it);
        continue;
      }
      Op op = m.targets.front();
      m.targets.pop_front();
      if (op.kind == kKindRead) {
        read_beats(op, fill_, false);
        target_.queue.push_back({op.req, kRespOkay});
      } else {
        m.busy = true;
        fetch(op, miss_wbuf_);
      }
      ++it;
    }
  }

  void decide(Op& op) {
    if (op.kind & 4) {
      complete_.queue.push_back({op.req, kOutcomeDone, 0, kRespOkay});
      return;
    }
    auto mshr = mshrs_.find(op.block);
    if (mshr != mshrs_.end()) {
      if (mshr->second.targets.size() + (mshr->second.busy ? 1 : 0) >= 4) {
        complete_.queue.push_back({op.req, kOutcomeRetry, kRetryTargetsFull, kRespOkay});
      } else {
        mshr->second.targets.push_back(op);
        complete_.queue.push_back({op.req, kOutcomeParked, 0, kRespOkay});
      }
      return;
    }
    double pick = uniform();
    if (pick < config.retry_rate) {
      unsigned reason = below(3);
      complete_.queue.push_back({op.req, kOutcomeRetry, reason, kRespOkay});
      // The wake-up may come before the retry reaches the port
      schedule_wake(reason, cycle_ + below(12));
      return;
    }
    pick -= config.retry_rate;
    if (pick < config.replay_rate) {
      complete_.queue.push_back({op.req, kOutcomeRetry, kRetryReplay, kRespOkay});
      return;
    }
    pick -= config.replay_rate;
    if (pick < config.park_rate) {
      Mshr& m = mshrs_[op.block];
      m.fill_time = cycle_ + config.fill_delay + below(40);
      m.targets.push_back(op);
      complete_.queue.push_back({op.req, kOutcomeParked, 0, kRespOkay});
      return;
    }
    if (op.kind == kKindRead) {
      bool error_beat = hit_error_next > 0;
      if (error_beat) {
        --hit_error_next;
        ++hit_error_expected_;
      }
      read_beats(op, hit_, error_beat, error_beat && hit_error_damaged);
      complete_.queue.push_back({op.req, kOutcomeDone, 0, kRespOkay});
    } else {
      fetch(op, tag_wbuf_);
    }
  }

 public:
  unsigned hit_errors_seen() const { return hit_errors_seen_; }

  // One report per damaged raw hit beat, in the order the beats were taken, each counted once
  void check_reports() {
    for (unsigned i = 0; i < 4; ++i) step();
    if (reports.size() != damaged_sent.size()) {
      error(std::to_string(reports.size()) + " error reports for " +
            std::to_string(damaged_sent.size()) + " damaged beats");
    }
    for (size_t i = 0; i < reports.size() && i < damaged_sent.size(); ++i) {
      const Report& got = reports[i];
      const Report& want = damaged_sent[i];
      if (got.kind != want.kind || got.source != want.source || got.detail != want.detail ||
          got.addr != want.addr) {
        char text[160];
        std::snprintf(text, sizeof text, "report %zu: kind %u source %u detail %u address 0x%llx", i,
                      got.kind, got.source, got.detail, (unsigned long long)got.addr);
        error(text);
      }
    }
    if (uncorrectable_counted != damaged_sent.size()) {
      error("UNCORRECTABLE_ERRORS counted " + std::to_string(uncorrectable_counted) + " times");
    }
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzf_up_port_lint_top> dut_;
  uint64_t cycle_ = 0;
  bool rst_ = false;
  unsigned accepted_ = 0;

  // Master
  Source<Request> ar_;
  Source<Request> aw_;
  bool aw_shown_pushed_ = false;
  std::deque<Request> w_;
  unsigned w_beat_ = 0;
  std::map<unsigned, std::deque<Expected>> r_expect_;
  std::map<unsigned, std::deque<Expected>> b_expect_;
  std::unique_ptr<Expected> r_current_;
  unsigned r_beat_ = 0;
  bool r_shown_ = false;
  bool b_shown_ = false;
  std::vector<uint64_t> taken_hist_;
  std::vector<uint64_t> started_hist_;
  std::vector<bool> hold_hist_;
  std::vector<bool> offered_hist_;
  unsigned hit_error_expected_ = 0;
  unsigned hit_errors_seen_ = 0;
  Memory reference_;

  // Stand-in
  Memory memory_;
  std::deque<Op> ops_;
  std::map<uint64_t, Mshr> mshrs_;
  std::map<unsigned, Op> write_ops_;
  Source<Completion> complete_;
  Source<HitBeat> hit_;
  Source<HitBeat> fill_;
  Source<TargetDone> target_;
  Source<WbufReq> tag_wbuf_;
  Source<WbufReq> miss_wbuf_;
  std::map<uint64_t, unsigned> wakes_;
  std::map<unsigned, uint64_t> ops_block_;
};

// Request builders

// WRAP for an address in the upper half of a sector, INCR otherwise
uint8_t burst_of(uint64_t addr) { return (addr & 32) ? 2 : 1; }
Request make_read(uint8_t id, uint64_t addr, uint8_t burst = 1) {
  Request r;
  r.id = id;
  r.addr = addr;
  r.burst = burst;
  return r;
}

Request make_write(std::mt19937_64& rng, uint8_t id, uint64_t addr, uint8_t burst = 1, bool all_strobes = false) {
  Request r;
  r.write = true;
  r.id = id;
  r.addr = addr;
  r.burst = burst;
  for (unsigned k = 0; k < 2; ++k) {
    Beat beat;
    for (auto& byte : beat) byte = uint8_t(rng());
    r.wdata.push_back(beat);
    r.wstrb.push_back(all_strobes ? 0xFFFFFFFFu : uint32_t(rng()));
  }
  return r;
}

Request make_raw(bool write, uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) {
  Request r;
  r.write = write;
  r.id = id;
  r.addr = addr;
  r.len = len;
  r.size = size;
  r.burst = burst;
  for (unsigned k = 0; k <= len; ++k) {
    r.wdata.push_back(Beat{});
    r.wstrb.push_back(0xFFFFFFFFu);
  }
  return r;
}

struct Runner {
  uint64_t seed;
  unsigned passed = 0;
  unsigned failed = 0;

  void run(const std::string& name, const std::function<void(Bench&)>& body) {
    std::printf("up_port: case %s\n", name.c_str());
    std::fflush(stdout);
    Bench bench(seed + passed + failed);
    bench.reset();
    body(bench);
    bench.check_reports();
    std::printf("  %u requests accepted, %u lookups, %llu cycles\n", bench.accepted(), bench.lookups_seen,
                (unsigned long long)bench.cycle());
    bool ok = bench.errors.empty() && !bench.assertions_failed();
    if (bench.assertions_failed()) std::printf("  assertion failed in the RTL checkers\n");
    if (ok) {
      ++passed;
    } else {
      ++failed;
      std::printf("FAIL: %s\n", name.c_str());
    }
    std::fflush(stdout);
  }
};

// Random supported traffic over a few blocks and IDs
void random_traffic(Bench& bench, std::mt19937_64& rng, unsigned count, unsigned blocks, unsigned ids) {
  for (unsigned i = 0; i < count; ++i) {
    uint64_t block = 0x1000 + rng() % blocks;
    uint64_t addr = block * kBlockBytes + (rng() % 2) * 64;
    uint8_t burst = 1;
    if (rng() % 2) {
      burst = 2;
      addr += (rng() % 2) * 32;
    }
    uint8_t id = uint8_t(rng() % ids);
    if (rng() % 2) bench.push(make_write(rng, id, addr, burst));
    else bench.push(make_read(id, addr, burst));
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  Runner runner{seed};
  std::mt19937_64 rng(seed);

  // Readies stay low in reset and until enable
  runner.run("readies_low_in_reset", [&](Bench& b) { b.reset(20); });

  runner.run("readies_low_before_enable", [&](Bench& b) {
    b.push(make_read(1, 0x4000));
    b.push(make_write(rng, 2, 0x8000));
    for (unsigned i = 0; i < 50; ++i) {
      b.step();
      if (b.dut().s_axi_arready || b.dut().s_axi_awready) b.error("ready high while not enabled");
    }
    if (b.accepted() != 0) b.error("request accepted while not enabled");
    b.enable = true;
    b.run_until_idle(2000);
  });

  // A request already offered is taken in the first enabled cycle
  runner.run("access_first_cycle_after_enable", [&](Bench& b) {
    b.config.request_gap = 0;
    b.push(make_read(3, 0x2000));
    for (unsigned i = 0; i < 10; ++i) b.step();
    b.enable = true;
    b.step();
    if (b.accepted() != 1) b.error("read not taken in the first enabled cycle");
    b.run_until_idle(2000);
  });

  // Read after a write to the same block sees the write, even with late W
  runner.run("read_after_write_same_block", [&](Bench& b) {
    b.enable = true;
    for (unsigned i = 0; i < 20; ++i) {
      uint64_t addr = 0x10000 + i * 0x100;
      b.push(make_write(rng, 1, addr, 1));
      b.push(make_read(2, addr + (i % 2) * 64, 1));
      b.push(make_read(3, addr, 2));
    }
    b.run_until_idle(20000);
  });

  // AR and AW to one block in one cycle: the read is older
  runner.run("ar_aw_same_cycle", [&](Bench& b) {
    b.enable = true;
    b.config.request_gap = 0;
    unsigned same_cycle = 0;
    b.on_cycle = [&]() {
      auto& d = b.dut();
      if (d.s_axi_arvalid && d.s_axi_arready && d.s_axi_awvalid && d.s_axi_awready &&
          d.s_axi_araddr / kBlockBytes == d.s_axi_awaddr / kBlockBytes) {
        ++same_cycle;
      }
    };
    for (unsigned i = 0; i < 30; ++i) {
      uint64_t addr = 0x20000 + i * 0x80;
      b.push(make_read(4, addr));
      b.push(make_write(rng, 5, addr, 1, true));
      b.run_until_idle(5000);
    }
    if (same_cycle < 20) b.error("only " + std::to_string(same_cycle) + " same-cycle pairs");
  });

  // Pairs keep meeting in one cycle while the table is full
  runner.run("ar_aw_pairs_table_full", [&](Bench& b) {
    b.enable = true;
    b.config.request_gap = 0;
    b.config.rready = 0.3;
    b.config.bready = 0.3;
    constexpr unsigned kPairs = 160;
    unsigned same_cycle = 0;
    bool full_seen = false;
    b.on_cycle = [&]() {
      auto& d = b.dut();
      if (d.s_axi_arvalid && d.s_axi_arready && d.s_axi_awvalid && d.s_axi_awready) ++same_cycle;
      if (!d.s_axi_arready && !d.s_axi_awready) full_seen = true;
    };
    for (unsigned i = 0; i < kPairs; ++i) {
      uint64_t addr = 0x28000 + (i % 24) * 0x80;
      b.push(make_read(uint8_t(i % 8), addr));
      b.push(make_write(rng, uint8_t(i % 8), addr, 1, true));
    }
    b.run_until_idle(40000);
    std::printf("  %u of %u pairs met in one cycle\n", same_cycle, kPairs);
    if (!full_seen) b.error("the table never filled");
    if (same_cycle < kPairs * 3 / 4) b.error("only " + std::to_string(same_cycle) + " same-cycle pairs");
  });

  // With one entry left and no response on its way, a pair does not wait for a second entry
  runner.run("last_entry_pair_no_response", [&](Bench& b) {
    b.enable = true;
    b.config.park_rate = 1;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.config.request_gap = 0;
    b.config.fill_delay = 3000;
    for (unsigned i = 0; i < kEntries - 1; ++i) b.push(make_read(uint8_t(i % 8), 0x70000 + i * 0x80));
    for (unsigned i = 0; i < 500 && b.accepted() < kEntries - 1; ++i) b.step();
    const uint64_t offered = b.cycle();
    b.push(make_read(9, 0x78000));
    b.push(make_write(rng, 9, 0x78080));
    for (unsigned i = 0; i < 100 && b.accepted() < kEntries; ++i) b.step();
    std::printf("  last entry taken %llu cycles after the pair was queued\n",
                (unsigned long long)(b.cycle() - offered));
    if (b.accepted() != kEntries) b.error("the last entry was not taken");
    else if (b.cycle() - offered > 3) b.error("the pair waited for a second entry with none on its way");
    b.run_until_idle(20000);
  });

  // Every unsupported form gets SLVERR with all its beats
  struct Form {
    const char* name;
    uint8_t len, size, burst;
    unsigned offset;
  };
  const Form forms[] = {
      {"len0", 0, 5, 1, 0},          {"len3", 3, 5, 1, 0},        {"len255", 255, 5, 1, 0},
      {"size4", 1, 4, 1, 0},         {"size6", 1, 6, 1, 0},       {"burst_fixed", 1, 5, 0, 0},
      {"burst_reserved", 1, 5, 3, 0}, {"incr_at_32", 1, 5, 1, 32}, {"wrap_at_16", 1, 5, 2, 16},
      {"incr_at_8", 1, 5, 1, 8},
  };
  for (const Form& f : forms) {
    for (bool write : {false, true}) {
      std::string name = std::string("unsupported_") + (write ? "write_" : "read_") + f.name;
      runner.run(name, [&](Bench& b) {
        b.enable = true;
        b.config.retry_rate = 0;
        b.config.replay_rate = 0;
        b.push(make_read(7, 0x30000));
        b.push(make_raw(write, 7, 0x30000 + f.offset, f.len, f.size, f.burst));
        b.push(make_write(rng, 7, 0x30000));
        b.push(make_read(7, 0x30000));
        b.run_until_idle(5000);
        if (b.lookups_seen != 3) b.error("unsupported request reached the stand-in");
      });
    }
  }

  // Variant U serves only addresses below SMT_SIZE, variant C every address
  runner.run("smt_size_range", [&](Bench& b) {
    b.enable = true;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.config.park_rate = 0;
    b.smt_size = 0x70000;
    const uint64_t limit = b.smt_size;
    const uint64_t addrs[] = {limit - 0x80, limit - 0x40, limit - 0x20, limit, limit + 0x20,
                              limit + 0x40, limit + 0x80, uint64_t(1) << 47};
    for (uint64_t addr : addrs) {
      b.push(make_read(1, addr, burst_of(addr)));
      b.push(make_write(rng, 2, addr, burst_of(addr)));
    }
    b.run_until_idle(5000);
    const unsigned in_range = kVariantU ? 6 : 16;
    std::printf("  %u lookups for %u requests below the limit\n", b.lookups_seen, in_range);
    if (b.lookups_seen != in_range) b.error("requests at or above SMT_SIZE reached the stand-in");
  });

  // 64 requests held with R and B stalled, then drained
  runner.run("sixty_four_in_flight", [&](Bench& b) {
    b.enable = true;
    b.hold_responses = true;
    b.config.request_gap = 0;
    for (unsigned i = 0; i < 80; ++i) {
      if (i % 2) b.push(make_write(rng, uint8_t(i % 8), 0x40000 + i * 0x80));
      else b.push(make_read(uint8_t(i % 8), 0x40000 + i * 0x80));
    }
    for (unsigned i = 0; i < 600; ++i) b.step();
    if (b.accepted() != kEntries) b.error("held " + std::to_string(b.accepted()) + " requests, not 64");
    if (b.dut().s_axi_arready || b.dut().s_axi_awready) b.error("ready high with the table full");
    b.hold_responses = false;
    b.run_until_idle(20000);
  });

  // Hit data with an error gives SLVERR on that beat
  runner.run("hit_data_error_beat", [&](Bench& b) {
    b.enable = true;
    b.config.hit_rate = 1;
    b.config.park_rate = 0;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.hit_error_next = 1;
    b.push(make_read(9, 0x50000));
    b.run_until_idle(2000);
    if (b.hit_errors_seen() != 1) b.error("beat with hit error not answered SLVERR");
  });

  // The first R beat leaves two cycles after the later of the answer and the critical beat
  runner.run("hit_latency", [&](Bench& b) {
    b.enable = true;
    b.config.park_rate = 0;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.config.request_gap = 0;
    b.config.rready = 1;
    b.config.lookup_ready = 1;
    b.config.max_latency = 1;
    b.config.standin_gap = 0;
    for (unsigned i = 0; i < 8; ++i) {
      uint64_t accepted = 0, looked_up = 0, answered = 0, critical = 0, first_beat = 0;
      bool in_burst = false;
      const uint64_t addr = 0x5A000 + i * 0x80 + (i % 2) * 64 + ((i / 2) % 2) * 32;
      b.on_cycle = [&]() {
        auto& d = b.dut();
        if (d.s_axi_arvalid && d.s_axi_arready) accepted = b.cycle();
        if (d.lookup_valid && d.lookup_ready) looked_up = b.cycle();
        if (d.complete_valid && d.complete_ready) answered = b.cycle();
        if (d.hit_valid && d.hit_ready && d.hit_beat == ((addr >> 5) & 1)) critical = b.cycle();
        if (d.s_axi_rvalid && !in_burst && first_beat == 0) first_beat = b.cycle();
        if (d.s_axi_rvalid) in_burst = true;
      };
      b.push(make_read(uint8_t(i), addr, burst_of(addr)));
      b.run_until_idle(500);
      b.on_cycle = nullptr;
      const uint64_t ready_at = std::max(answered, critical);
      std::printf("  read 0x%llx: lookup +%llu, answer +%llu, critical beat +%llu, first R beat +%llu\n",
                  (unsigned long long)addr, (unsigned long long)(looked_up - accepted),
                  (unsigned long long)(answered - accepted), (unsigned long long)(critical - accepted),
                  (unsigned long long)(first_beat - accepted));
      if (looked_up != accepted + 1) b.error("lookup not in the cycle after the AR handshake");
      if (first_beat != ready_at + 2) b.error("first R beat not two cycles after the answer and the critical beat");
    }
  });

  // Damaged raw hit beats are logged and counted once each, also while the log holds back
  runner.run("hit_damage_reports", [&](Bench& b) {
    b.enable = true;
    b.config.park_rate = 0;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.config.errlog_ready = 0.3;
    b.hit_error_next = 40;
    for (unsigned i = 0; i < 60; ++i) b.push(make_read(uint8_t(i % 4), 0x58000 + (i % 9) * 0x80 + (i % 2) * 64));
    b.run_until_idle(20000);
    std::printf("  %zu damaged beats, %zu reports\n", b.damaged_sent.size(), b.reports.size());
    if (b.hit_errors_seen() != 40) b.error("not every damaged beat answered SLVERR");
    if (b.damaged_sent.size() != 40) b.error("the stand-in sent " + std::to_string(b.damaged_sent.size()) + " damaged beats");
  });

  // A decompressor error beat gets SLVERR but is no report of the port
  runner.run("hit_error_not_damaged", [&](Bench& b) {
    b.enable = true;
    b.config.park_rate = 0;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.hit_error_next = 5;
    b.hit_error_damaged = false;
    for (unsigned i = 0; i < 5; ++i) b.push(make_read(uint8_t(i), 0x5C000 + i * 0x80));
    b.run_until_idle(5000);
    if (b.hit_errors_seen() != 5) b.error("error beats not answered SLVERR");
  });

  // By-address maintenance step among requests to its block
  runner.run("maintenance_by_address", [&](Bench& b) {
    b.enable = true;
    bool sent = false;
    for (unsigned i = 0; i < 6; ++i) b.push(make_write(rng, 1, 0x60000 + (i % 2) * 64));
    b.on_cycle = [&]() {
      auto& d = b.dut();
      if (d.maint_valid && d.maint_ready) sent = true;
    };
    for (unsigned i = 0; i < 5; ++i) b.step();
    b.dut().maint_op = 1;
    b.dut().maint_whole = 0;
    b.dut().maint_block = 0x60000 / kBlockBytes;
    for (unsigned i = 0; i < 50 && !sent; ++i) {
      b.dut().maint_valid = 1;
      b.step();
    }
    b.dut().maint_valid = 0;
    for (unsigned i = 0; i < 6; ++i) b.push(make_read(2, 0x60000 + (i % 2) * 64));
    b.run_until_idle(10000);
    for (unsigned i = 0; i < 20; ++i) b.step();
    if (!sent || b.maint_lookups != 1 || b.maint_done_seen != 1) b.error("maintenance step not performed once");
  });

  // Random traffic with hits, parks, merges, retries and back-pressure
  runner.run("random_traffic", [&](Bench& b) {
    b.enable = true;
    random_traffic(b, rng, 4000, 12, 4);
    b.run_until_idle(200000);
    if (b.lookups_write == 0) b.error("no write reached the stand-in");
  });

  runner.run("random_traffic_many_ids", [&](Bench& b) {
    b.enable = true;
    b.config.request_gap = 0;
    b.config.rready = 0.5;
    b.config.bready = 0.5;
    random_traffic(b, rng, 3000, 40, 64);
    b.run_until_idle(200000);
  });

  // Reset in mid-traffic drops everything; traffic after it is served normally
  runner.run("reset_mid_traffic", [&](Bench& b) {
    b.enable = true;
    random_traffic(b, rng, 600, 8, 4);
    for (unsigned i = 0; i < 700; ++i) b.step();
    b.reset(5);
    b.enable = false;
    for (unsigned i = 0; i < 5; ++i) b.step();
    if (!b.dut().status_drained) b.error("table not empty after reset");
    b.enable = true;
    random_traffic(b, rng, 1000, 8, 4);
    b.run_until_idle(100000);
  });

  // The answer hold keeps back a lone answer until it drops, and then it leaves within three cycles
  for (bool write : {false, true}) {
    runner.run(std::string("hold_lone_") + (write ? "write" : "read"), [&](Bench& b) {
      b.enable = true;
      b.check_hold = true;
      b.hold_answer = true;
      b.config.park_rate = 0.5;
      b.config.retry_rate = 0;
      b.config.replay_rate = 0;
      b.config.rready = 1;
      b.config.bready = 1;
      for (unsigned i = 0; i < 6; ++i) {
        if (write) b.push(make_write(rng, uint8_t(i), 0x62000 + i * 0x80));
        else b.push(make_read(uint8_t(i), 0x62000 + i * 0x80));
        for (unsigned k = 0; k < 300; ++k) b.step();
        if (b.outstanding() != 1) b.error("the lone answer was not held");
        b.hold_answer = false;
        uint64_t dropped = b.cycle();
        while (b.outstanding() != 0 && b.cycle() < dropped + 20) b.step();
        std::printf("  answer %u taken %llu cycles after the hold dropped\n", i,
                    (unsigned long long)(b.answer_cycles.back() - dropped));
        if (b.answer_cycles.size() != i + 1 || b.answer_cycles.back() > dropped + 3) {
          b.error("the held answer did not leave within three cycles of the hold dropping");
        }
        b.hold_answer = true;
      }
      b.hold_answer = false;
      b.run_until_idle(2000);
    });
  }

  // A request offered under the hold releases the held answer, and the new one is held in turn
  runner.run("hold_released_by_offer", [&](Bench& b) {
    b.enable = true;
    b.check_hold = true;
    b.hold_answer = true;
    b.config.retry_rate = 0;
    b.config.replay_rate = 0;
    b.config.request_gap = 0;
    b.config.rready = 1;
    b.config.bready = 1;
    uint64_t offered = 0;
    b.on_cycle = [&]() {
      if (offered == 0 && (b.dut().s_axi_arvalid || b.dut().s_axi_awvalid)) offered = b.cycle();
    };
    b.push(make_read(1, 0x64000));
    for (unsigned k = 0; k < 200; ++k) b.step();
    for (unsigned i = 0; i < 8; ++i) {
      size_t answers = b.answer_cycles.size();
      offered = 0;
      if (i % 2) b.push(make_write(rng, uint8_t(i), 0x64000 + i * 0x80));
      else b.push(make_read(uint8_t(i), 0x64000 + i * 0x80));
      for (unsigned k = 0; k < 200; ++k) b.step();
      if (b.answer_cycles.size() != answers + 1) {
        b.error("an offer did not release exactly the held answer");
      } else {
        std::printf("  held answer taken %llu cycles after the offer\n",
                    (unsigned long long)(b.answer_cycles[answers] - offered));
        if (b.answer_cycles[answers] > offered + 3) b.error("the held answer left late after the offer");
      }
      if (b.outstanding() != 1) b.error("the new lone answer was not held");
    }
    b.hold_answer = false;
    b.run_until_idle(2000);
  });

  // Answers that leave other requests open are never held: under a constant hold a stream
  // answers exactly as without it, but for its last two answers. A B that leaves only an R
  // burst in flight is a last answer, so the two can swap.
  runner.run("hold_stream_keeps_rate", [&](Bench& b) {
    std::vector<uint64_t> cycles[2];
    for (unsigned pass = 0; pass < 2; ++pass) {
      Bench run(seed * 7 + 3);
      run.reset();
      run.enable = true;
      run.check_hold = true;
      run.hold_answer = pass == 1;
      run.config.request_gap = 0;
      run.config.rready = 0.7;
      run.config.bready = 0.7;
      std::mt19937_64 traffic(seed * 11 + 5);
      random_traffic(run, traffic, 400, 24, 8);
      for (unsigned k = 0; k < 20000 && !(run.accepted() == 400 && run.outstanding() <= 1); ++k) run.step();
      for (unsigned k = 0; k < 300; ++k) run.step();
      if (pass == 1 && run.outstanding() != 1) b.error("the last answer of the stream was not held");
      run.hold_answer = false;
      run.run_until_idle(20000);
      for (auto& e : run.errors) b.error(e);
      if (run.assertions_failed()) b.error("assertion failed in the RTL checkers");
      cycles[pass] = run.answer_cycles;
    }
    std::printf("  %zu answers without the hold, %zu with it\n", cycles[0].size(), cycles[1].size());
    if (cycles[0].size() != 400 || cycles[1].size() != 400) {
      b.error("not every request answered");
    } else {
      for (size_t i = 0; i + 2 < 400; ++i) {
        if (cycles[0][i] != cycles[1][i]) {
          b.error("answer " + std::to_string(i) + " moved under the hold");
          break;
        }
      }
      std::printf("  last answer at cycle %llu without the hold, %llu with it\n",
                  (unsigned long long)cycles[0][399], (unsigned long long)cycles[1][399]);
    }
  });

  // Random traffic in short groups, with reads and writes answered together, R and B held
  // low by the master and the hold switching: no last answer starts under the hold
  runner.run("hold_random_groups", [&](Bench& b) {
    b.enable = true;
    b.check_hold = true;
    b.config.rready = 0.5;
    b.config.bready = 0.5;
    b.config.request_gap = 0.2;
    b.config.max_latency = 3;
    b.config.fill_delay = 2;
    b.on_cycle = [&]() {
      if (b.uniform() < 0.02) b.hold_answer = !b.hold_answer;
    };
    for (unsigned group = 0; group < 150; ++group) {
      unsigned count = 1 + b.below(3);
      for (unsigned i = 0; i < count; ++i) {
        uint64_t addr = 0x66000 + b.below(10) * 0x80 + b.below(2) * 64;
        uint8_t id = uint8_t(b.below(4));
        if (b.below(2)) b.push(make_write(rng, id, addr, 1, true));
        else b.push(make_read(id, addr));
      }
      for (unsigned k = 0, end = 40 + b.below(120); k < end; ++k) b.step();
    }
    b.on_cycle = nullptr;
    b.hold_answer = false;
    b.run_until_idle(20000);
  });

  std::printf("up_port variant %s: %u passed, %u failed\n", kVariantU ? "U" : "C", runner.passed,
              runner.failed);
  return runner.failed == 0 ? 0 : 1;
}
