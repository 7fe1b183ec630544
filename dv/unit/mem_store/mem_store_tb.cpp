// Memory-side store unit testbench

#include <algorithm>
#include <cstdlib>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vzf_mem_store_lint_top.h"
#include "Vzf_mem_store_lint_top___024root.h"
#include "verilated.h"
#include "zf_bench.h"
#include "zf_codec.h"
#include "zf_dram.h"
#include "zf_u_decoder.h"
#include "zf_verilated.h"

using namespace zf::harness;
using zf::codec::Block;

namespace {

// Cycles with each clock gate open, by the probe's instance name
std::map<std::string, uint64_t> gate_open_cycles;

// Cycles with a metadata RAM macro enabled
uint64_t macro_enable_cycles = 0;

}  // namespace

extern "C" void zf_mem_store_probe_gate(const char* name) { ++gate_open_cycles[name]; }
extern "C" void zf_mem_store_probe_macro() { ++macro_enable_cycles; }

namespace {

// Packed struct fields on Verilator wide ports
template <class Wide>
void set_bits(Wide& wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
}

template <class Wide>
uint64_t get_bits(const Wide& wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    value |= uint64_t((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <class Wide>
void set_beat(Wide& wide, unsigned lsb, const uint8_t* bytes) {
  for (unsigned byte = 0; byte < kBeatBytes; ++byte) set_bits(wide, lsb + 8 * byte, 8, bytes[byte]);
}

template <class Wide>
void get_beat_at(const Wide& wide, unsigned lsb, uint8_t* bytes) {
  for (unsigned byte = 0; byte < kBeatBytes; ++byte) bytes[byte] = uint8_t(get_bits(wide, lsb + 8 * byte, 8));
}

// Layout of the test
constexpr uint64_t kSmtBase = 0x100000;
constexpr uint64_t kSmtSize = 0x20000;  // 1,024 blocks in 256 SMT lines
constexpr uint64_t kStackBase = 0x200000;
constexpr uint64_t kHeapBase = 0x400000;
constexpr uint64_t kHeapLimit = kHeapBase + 0x40000;
constexpr unsigned kBlocks = kSmtSize / kBlockBytes;

struct Op {
  bool write = false;
  uint64_t block = 0;  // in 128-byte units
  unsigned size = 0;
  unsigned id = 0;
  Block image{};
  Block expected{};
  uint64_t finished = 0;  // cycle of the last read beat
};

// Miss-engine stand-in on the block-transfer interface
class XferDriver : public Agent {
 public:
  XferDriver(Bench& bench, Vzf_mem_store_lint_top& top) : bench_(bench), top_(top) {}

  std::deque<Op> queue;
  std::map<unsigned, Op> reads;   // by id
  std::map<unsigned, Op> writes;  // by id
  std::vector<std::pair<Op, std::vector<uint8_t>>> read_done;
  std::vector<std::pair<unsigned, unsigned>> write_done;  // id, resp
  std::vector<uint64_t> write_done_cycles;
  unsigned wresp_hold = 0;  // ready one cycle in this many; 0 keeps it high
  unsigned rdata_hold = 0;  // the same for read data
  std::deque<Op> data_;  // accepted writes whose beats are still to go
  unsigned beat_ = 0;
  unsigned wresp_cycle_ = 0;
  unsigned rdata_cycle_ = 0;
  uint64_t accepted = 0;
  std::map<unsigned, std::vector<uint8_t>> partial_;
  std::map<unsigned, unsigned> partial_resp_;

  void drive() override {
    top_.req_valid = 0;
    top_.wdata_valid = 0;
    top_.rdata_ready = rdata_hold == 0 || ++rdata_cycle_ % rdata_hold == 0;
    top_.wresp_ready = wresp_hold == 0 || ++wresp_cycle_ % wresp_hold == 0;
    if (bench_.in_reset()) return;
    // Requests and write beats go on their own channels, as from the miss
    // engine: the beats of a write follow its request in request order
    if (!queue.empty()) {
      const Op& op = queue.front();
      top_.req_valid = 1;
      top_.req = (uint64_t(op.write) << 49) | (op.block << 8) | (uint64_t(op.size) << 5) | op.id;
    }
    if (!data_.empty()) {
      const Op& op = data_.front();
      top_.wdata_valid = 1;
      set_beat(top_.wdata, 1, &op.image[kBeatBytes * beat_]);
      set_bits(top_.wdata, 0, 1, beat_ + 1 == op.size);
    }
  }

  void observe() override {
    if (bench_.in_reset()) return;
    if (top_.wdata_valid && top_.wdata_ready) {
      if (++beat_ == data_.front().size) {
        beat_ = 0;
        data_.pop_front();
      }
    }
    if (top_.req_valid && top_.req_ready) {
      ++accepted;
      const Op& op = queue.front();
      (op.write ? writes : reads)[op.id] = op;
      if (op.write && op.size) data_.push_back(op);
      queue.pop_front();
    }
    if (top_.rdata_valid && top_.rdata_ready) {
      unsigned id = unsigned(get_bits(top_.rdata, 264, 5));
      unsigned size = unsigned(get_bits(top_.rdata, 261, 3));
      unsigned seg = unsigned(get_bits(top_.rdata, 259, 2));
      bool last = get_bits(top_.rdata, 2, 1);
      unsigned resp = unsigned(get_bits(top_.rdata, 0, 2));
      auto it = reads.find(id);
      if (it == reads.end()) {
        bench_.errors().fail("xfer.r_unexpected", strf("read data for idle id %u", id));
      } else {
        auto& bytes = partial_[id];
        uint8_t beat[kBeatBytes];
        get_beat_at(top_.rdata, 3, beat);
        if (size && seg != bytes.size() / kBeatBytes)
          bench_.errors().fail("xfer.r_order", strf("id %u segment %u out of order", id, seg));
        if (size) bytes.insert(bytes.end(), beat, beat + kBeatBytes);
        partial_resp_[id] |= resp;
        if (last) {
          Op done = it->second;
          done.size = size;
          done.finished = bench_.cycle();
          if (partial_resp_[id]) done.id |= 0x100;
          read_done.push_back({done, bytes});
          reads.erase(it);
          partial_.erase(id);
          partial_resp_.erase(id);
        }
      }
    }
    if (top_.wresp_valid && top_.wresp_ready) {
      unsigned id = unsigned(top_.wresp >> 2) & 31;
      unsigned resp = unsigned(top_.wresp & 3);
      if (!writes.count(id)) bench_.errors().fail("xfer.b_unexpected", strf("write response for idle id %u", id));
      writes.erase(id);
      write_done.push_back({id, resp});
      write_done_cycles.push_back(bench_.cycle());
    }
  }

  void on_reset() override {
    queue.clear();
    reads.clear();
    writes.clear();
    partial_.clear();
    partial_resp_.clear();
    data_.clear();
    beat_ = 0;
  }

  bool idle() const { return queue.empty() && data_.empty() && reads.empty() && writes.empty(); }

 private:
  Bench& bench_;
  Vzf_mem_store_lint_top& top_;
};

class StoreDut : public Dut {
 public:
  explicit StoreDut(Vzf_mem_store_lint_top& top) : top_(top) {}
  void evaluate(SlicePins& pins) override {
    top_.rst_n = pins.rst_n;
    AxiPins& down = pins.down;
    top_.m_axi_awready = down.aw.ready;
    top_.m_axi_wready = down.w.ready;
    top_.m_axi_bid = down.b.id;
    top_.m_axi_bresp = down.b.resp;
    top_.m_axi_bvalid = down.b.valid;
    top_.m_axi_arready = down.ar.ready;
    top_.m_axi_rid = down.r.id;
    put_beat(top_.m_axi_rdata, down.r.data);
    top_.m_axi_rresp = down.r.resp;
    top_.m_axi_rlast = down.r.last;
    top_.m_axi_rvalid = down.r.valid;
    top_.eval();
    down.aw.id = top_.m_axi_awid;
    down.aw.addr = top_.m_axi_awaddr;
    down.aw.len = top_.m_axi_awlen;
    down.aw.size = top_.m_axi_awsize;
    down.aw.burst = top_.m_axi_awburst;
    down.aw.lock = top_.m_axi_awlock;
    down.aw.cache = top_.m_axi_awcache;
    down.aw.prot = top_.m_axi_awprot;
    down.aw.qos = top_.m_axi_awqos;
    down.aw.valid = top_.m_axi_awvalid;
    get_beat(top_.m_axi_wdata, down.w.data);
    down.w.strb = top_.m_axi_wstrb;
    down.w.last = top_.m_axi_wlast;
    down.w.valid = top_.m_axi_wvalid;
    down.b.ready = top_.m_axi_bready;
    down.ar.id = top_.m_axi_arid;
    down.ar.addr = top_.m_axi_araddr;
    down.ar.len = top_.m_axi_arlen;
    down.ar.size = top_.m_axi_arsize;
    down.ar.burst = top_.m_axi_arburst;
    down.ar.lock = top_.m_axi_arlock;
    down.ar.cache = top_.m_axi_arcache;
    down.ar.prot = top_.m_axi_arprot;
    down.ar.qos = top_.m_axi_arqos;
    down.ar.valid = top_.m_axi_arvalid;
    down.r.ready = top_.m_axi_rready;
  }
  void clock_edge() override {
    top_.clk = 1;
    top_.eval();
    top_.clk = 0;
    top_.eval();
  }

 private:
  Vzf_mem_store_lint_top& top_;
};

// Downstream order watch: an SMT line write must not describe a run whose
// data write still waits for its response, and block reads in flight are
// counted to show overlap
class OrderMonitor : public Agent {
 public:
  OrderMonitor(Bench& bench, Errors& errors) : bench_(bench), errors_(errors) {}

  void observe() override {
    if (bench_.in_reset()) return;
    const AxiPins& down = bench_.pins.down;
    // W bursts follow the order in which their AW is first presented, which
    // can be before the AW handshake
    if (down.aw.valid && !aw_seen_) {
      w_order_.push_back({down.aw.addr, down.aw.len, down.aw.id});
      aw_seen_ = true;
    }
    if (down.aw.fire()) {
      writes_[down.aw.id] = {down.aw.addr, down.aw.len, down.aw.id};
      aw_seen_ = false;
      if (in_smt(down.aw.addr)) ++line_writes_by_addr[down.aw.addr];
      if (in_stacks(down.aw.addr)) {
        stack_writes.push_back(down.aw.addr);
        stack_writes_open_.insert(down.aw.id);
        max_stack_writes = std::max<uint64_t>(max_stack_writes, stack_writes_open_.size());
      }
    }
    if (down.ar.fire() && in_stacks(down.ar.addr)) stack_reads.push_back(down.ar.addr);
    if (down.b.fire()) stack_writes_open_.erase(down.b.id);
    if (down.w.fire() && !w_order_.empty()) {
      const Write write = w_order_.front();
      if (in_smt(write.addr) && !w_started_) check_line(write.id, write.addr, down.w.data);
      w_started_ = !down.w.last;
      if (down.w.last) w_order_.pop_front();
    }
    if (down.b.fire()) writes_.erase(down.b.id);
    if (down.ar.fire() && in_heap(down.ar.addr)) {
      reads_.insert(down.ar.id);
      max_reads = std::max<uint64_t>(max_reads, reads_.size());
    }
    if (down.r.fire() && down.r.last) reads_.erase(down.r.id);
    if (down.ar.fire() && in_smt(down.ar.addr)) {
      ++line_reads_by_addr[down.ar.addr];
      line_reads_open_.insert(down.ar.id);
      max_line_reads = std::max<uint64_t>(max_line_reads, line_reads_open_.size());
    }
    if (down.r.fire() && down.r.last) {
      auto it = line_reads_open_.find(down.r.id);
      if (it != line_reads_open_.end()) line_reads_open_.erase(it);
    }
  }

  void on_reset() override {
    writes_.clear();
    stack_writes_open_.clear();
    w_order_.clear();
    reads_.clear();
    line_reads_open_.clear();
    w_started_ = false;
    aw_seen_ = false;
  }

  void set_layout(uint64_t smt_base, uint64_t smt_size, uint64_t heap_base, uint64_t heap_limit,
                  uint64_t stack_base) {
    smt_base_ = smt_base;
    smt_bytes_ = smt_size / 16;
    heap_base_ = heap_base;
    stack_base_ = stack_base;
    stack_bytes_ = smt_size / 4;
    (void)heap_limit;
  }

  // Writes downstream still waiting for their response
  size_t writes_open() const { return writes_.size(); }

  uint64_t max_stack_writes = 0;
  std::vector<uint64_t> stack_writes;
  std::vector<uint64_t> stack_reads;
  uint64_t line_writes = 0;
  uint64_t early_lines = 0;
  uint64_t max_reads = 0;
  uint64_t max_line_reads = 0;
  std::map<uint64_t, unsigned> line_reads_by_addr;
  std::map<uint64_t, unsigned> line_writes_by_addr;

 private:
  struct Write {
    uint64_t addr = 0;
    unsigned len = 0;
    unsigned id = 0;
  };

  bool in_smt(uint64_t addr) const { return addr >= smt_base_ && addr < smt_base_ + smt_bytes_; }
  bool in_heap(uint64_t addr) const { return addr >= heap_base_; }
  bool in_stacks(uint64_t addr) const { return addr >= stack_base_ && addr < stack_base_ + stack_bytes_; }

  void check_line(unsigned line_id, uint64_t line_addr, const Beat& data) {
    ++line_writes;
    for (unsigned entry = 0; entry < 4; ++entry) {
      uint64_t value = 0;
      for (unsigned byte = 0; byte < 8; ++byte) value |= uint64_t(data[8 * entry + byte]) << (8 * byte);
      unsigned size = value & 7;
      uint64_t base = heap_base_ + 32 * ((value >> 8) & 0xFFFFFFFFFFull);
      if (size == 0 || size > 4 || (value >> 63)) continue;
      for (const auto& pending : writes_) {
        if (pending.first == line_id || !in_heap(pending.second.addr)) continue;
        uint64_t end = pending.second.addr + 32 * (pending.second.len + 1);
        if (pending.second.addr < base + 32 * size && base < end) {
          if (early_lines++ < 4)
            errors_.fail("order.line_before_data",
                         strf("SMT line 0x%llx written while the data write to 0x%llx it maps has no response",
                              (unsigned long long)line_addr, (unsigned long long)pending.second.addr));
        }
      }
    }
  }

  Bench& bench_;
  Errors& errors_;
  std::map<unsigned, Write> writes_;
  std::deque<Write> w_order_;
  std::set<unsigned> reads_;
  std::multiset<unsigned> line_reads_open_;
  std::set<unsigned> stack_writes_open_;
  bool w_started_ = false;
  bool aw_seen_ = false;
  uint64_t smt_base_ = 0;
  uint64_t smt_bytes_ = 0;
  uint64_t heap_base_ = 0;
  uint64_t stack_base_ = 0;
  uint64_t stack_bytes_ = 0;
};

// Blocks of a chosen compressed size
Block make_block(Random& random, unsigned target) {
  Block block{};
  if (target == 0) return block;
  unsigned literals = target == 1 ? 4 : target == 2 ? 12 : target == 3 ? 20 : 32;
  std::set<unsigned> words;
  while (words.size() < literals) words.insert(unsigned(random.below(32)));
  for (unsigned word : words) {
    uint32_t value = uint32_t(random.next()) | 0x80000000u;
    std::memcpy(&block[4 * word], &value, 4);
  }
  return block;
}

class Test {
 public:
  Test()
      : top_(std::make_unique<Vzf_mem_store_lint_top>()),
        bench_(errors_),
        dut_(*top_),
        driver_(bench_, *top_),
        monitor_(bench_, errors_),
        random_(7) {
    DramConfig config;
    config.format = DramFormat::kVariantU;
    config.latency_min = 60;
    config.latency_max = 200;
    config.reorder = true;
    config.arready = 0.8;
    config.awready = 0.8;
    config.wready = 0.8;
    config.check_layout = true;
    dram_ = std::make_unique<DramModel>(bench_, bench_.pins.down, 11, config);
    bench_.attach(driver_);
    bench_.attach(*dram_);
    bench_.attach(monitor_);
    bench_.set_dut(&dut_);
    bench_.watchdog.set_limit(0);
    top_->errlog_ready = 1;
    top_->flush_done_ready = 1;
  }

  void layout(uint64_t heap_limit) {
    ULayout& layout = dram_->config().layout;
    layout.smt_base = kSmtBase;
    layout.smt_size = kSmtSize;
    layout.heap_base = kHeapBase;
    layout.heap_limit = heap_limit;
    layout.stack_base = kStackBase;
    top_->cfg_stack_base = kStackBase;
    top_->cfg_heap_limit = heap_limit;
    top_->cfg_heap_base = kHeapBase;
    top_->cfg_smt_size = kSmtSize;
    top_->cfg_smt_base = kSmtBase;
    monitor_.set_layout(kSmtBase, kSmtSize, kHeapBase, heap_limit, kStackBase);
  }

  void enable(bool on) { top_->cfg_enable = on; }
  bool init_done() const { return top_->status_init_done; }
  bool smt_cleared() const { return top_->status_smt_cleared; }
  bool heap_wait() const { return top_->status_heap_wait; }

  void step() {
    // Collect side channels each cycle
    if (top_->errlog_valid && top_->errlog_ready) {
      errkinds_.push_back(top_->errlog_kind);
      entries_.push_back(log_entry());
    }
    exhaustion_ += top_->count_heap_exhaustion;
    md_hits_ += top_->count_mdcache_hits;
    md_misses_ += top_->count_mdcache_misses;
    uncorrectable_ += get_bits(top_->count, kUncorrectableCounter * 3, 3);
    if (top_->flush_done_valid) flush_seen_ = true;
    bench_.step();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      step();
    }
    return done();
  }

  // Reset, program the layout and enable: the SMT is cleared
  bool start(uint64_t heap_limit) {
    enable(false);
    layout(heap_limit);
    bench_.assert_reset();
    for (int i = 0; i < 8; ++i) step();
    bench_.release_reset();
    reference_.clear();
    if (!run_until([&] { return init_done(); }, 200)) return false;
    enable(true);
    bool went_low = run_until([&] { return !init_done(); }, 20);
    bool cleared_early = smt_cleared();
    bool done = run_until([&] { return init_done() && smt_cleared() && top_->req_ready; }, 50000);
    if (!went_low || cleared_early || !done)
      std::printf("  clear: init_done fell %d, smt_cleared early %d, finished %d\n", went_low, cleared_early, done);
    return went_low && !cleared_early && done;
  }

  // A free transfer ID, waiting for one when all 32 are in use
  unsigned next_id(bool write) {
    auto& busy = write ? driver_.writes : driver_.reads;
    for (uint64_t cycles = 0; cycles < 100000; ++cycles) {
      for (unsigned tries = 0; tries < 64; ++tries) {
        unsigned id = unsigned(random_.below(32));
        bool queued = false;
        for (const Op& op : driver_.queue) queued |= op.write == write && op.id == id;
        if (!busy.count(id) && !queued) return id;
      }
      step();
    }
    errors_.fail("tb.no_id", "no transfer ID became free");
    return 0;
  }

  bool block_busy(uint64_t block) const {
    for (const auto& entry : driver_.reads) if (entry.second.block == block) return true;
    for (const auto& entry : driver_.writes) if (entry.second.block == block) return true;
    for (const Op& op : driver_.queue) if (op.block == block) return true;
    return false;
  }

  void issue_write(uint64_t block, const Block& contents) {
    auto encoded = zf::codec::compress(contents);
    Op op;
    op.write = true;
    op.block = block;
    op.size = encoded.size;
    op.id = next_id(true);
    op.image = encoded.bytes;
    reference_[block] = contents;
    driver_.queue.push_back(op);
  }

  void issue_read(uint64_t block) {
    Op op;
    op.block = block;
    op.id = next_id(false);
    op.expected = reference_.count(block) ? reference_[block] : Block{};
    driver_.queue.push_back(op);
  }

  // Checks finished reads against the reference
  unsigned check_reads() {
    unsigned bad = 0;
    for (auto& done : driver_.read_done) {
      const Op& op = done.first;
      ++reads_checked_;
      const Block& expected = op.expected;
      auto decoded = zf::codec::decompress(op.size, done.second.data());
      if ((op.id & 0x100) || decoded.error || decoded.block != expected) {
        if (bad++ < 4)
          std::printf("  read of block %llu size %u %s\n", (unsigned long long)op.block, op.size,
                      (op.id & 0x100) ? "answered with an error" : "returned wrong data");
      }
    }
    driver_.read_done.clear();
    return bad;
  }

  bool drain(uint64_t limit = 200000) { return run_until([&] { return driver_.idle(); }, limit); }

  // Metadata write-back of the whole cache, or with whole clear the write
  // fence that ends a clean by address
  bool flush(bool whole = true, uint64_t limit = 200000) {
    flush_seen_ = false;
    top_->flush_valid = 1;
    top_->flush_whole = whole;
    bool taken = run_until([&] { return bool(top_->flush_ready); }, 1000);
    step();
    top_->flush_valid = 0;
    return taken && run_until([&] { return flush_seen_; }, limit);
  }

  uint64_t smt_entry(uint64_t block) { return dram_->memory().read_u64(kSmtBase + 8 * block); }

  void result(const char* name, bool ok) {
    if (!ok || errors_.count() != errors_at_case_ || Verilated::gotError()) {
      std::printf("FAIL: %s\n", name);
      ++failed_;
      Verilated::threadContextp()->gotError(false);
    } else {
      std::printf("  %s passed\n", name);
      ++passed_;
    }
    errors_at_case_ = errors_.count();
    std::fflush(stdout);
  }

  // Cases

  void case_smt_clear() {
    std::printf("mem_store: SMT clear at enable\n");
    dram_->memory().clear();
    for (uint64_t offset = 0; offset < kSmtSize / 16; offset += 8) dram_->memory().write_u64(kSmtBase + offset, 0x1234567800000019ull);
    bool ok = start(kHeapLimit);
    for (uint64_t offset = 0; ok && offset < kSmtSize / 16; offset += 8) ok = dram_->memory().read_u64(kSmtBase + offset) == 0;
    // Every block then reads as zero
    for (unsigned block = 0; block < 16; ++block) issue_read(block * 37 % kBlocks);
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    result("smt_clear", ok);
  }

  void case_four_k() {
    std::printf("mem_store: 4 KiB rule from an empty heap\n");
    bool ok = true;
    Random local(3);
    for (unsigned k = 0; k < 43; ++k) {
      Block contents;
      do contents = make_block(local, 3);
      while (zf::codec::compress(contents).size != 3);
      issue_write(k, contents);
      ok = drain() && ok;
    }
    // A size-2 block then takes the two segments left before the boundary
    Block two;
    do two = make_block(local, 2);
    while (zf::codec::compress(two).size != 2);
    issue_write(43, two);
    ok = drain() && ok && flush();
    for (unsigned k = 0; k < 43 && ok; ++k) {
      uint64_t entry = smt_entry(k);
      uint64_t base = (entry >> 8) & 0xFFFFFFFFFFull;
      uint64_t want = k < 42 ? 3 * k : 128;
      if (base != want || (entry & 7) != 3 || ((entry >> 3) & 7) != 3) {
        std::printf("  block %u entry 0x%016llx, run base %llu expected\n", k, (unsigned long long)entry, (unsigned long long)want);
        ok = false;
      }
    }
    uint64_t rest = smt_entry(43);
    if (((rest >> 8) & 0xFFFFFFFFFFull) != 126 || ((rest >> 3) & 7) != 2) {
      std::printf("  size-2 block entry 0x%016llx, run of 2 at 126 expected\n", (unsigned long long)rest);
      ok = false;
    }
    for (unsigned k = 0; k < 44; ++k) issue_read(k);
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    result("four_k_rule", ok);
  }

  void case_growth() {
    std::printf("mem_store: growth through sizes 1 to 4\n");
    bool ok = true;
    Random local(5);
    const uint64_t block = 100;
    std::set<std::pair<uint64_t, unsigned>> runs;
    unsigned expected_cap[5] = {0, 1, 4, 4, 4};
    for (unsigned size = 1; size <= 4; ++size) {
      Block contents;
      do contents = make_block(local, size);
      while (zf::codec::compress(contents).size != size);
      issue_write(block, contents);
      ok = drain() && ok && flush();
      uint64_t entry = smt_entry(block);
      unsigned cap = unsigned((entry >> 3) & 7);
      runs.insert({(entry >> 8) & 0xFFFFFFFFFFull, cap});
      if ((entry & 7) != size || cap != expected_cap[size]) {
        std::printf("  size %u: entry 0x%016llx\n", size, (unsigned long long)entry);
        ok = false;
      }
      issue_read(block);
      ok = drain() && ok;
      ok = check_reads() == 0 && ok;
    }
    // Shrink keeps the run
    issue_write(block, make_block(local, 1));
    ok = drain() && ok && flush();
    runs.insert({(smt_entry(block) >> 8) & 0xFFFFFFFFFFull, unsigned((smt_entry(block) >> 3) & 7)});
    unsigned held = 0;
    for (const auto& run : runs) held += run.second;
    if (held > 7 || runs.size() != 2) {
      std::printf("  block held %u segments in %zu runs\n", held, runs.size());
      ok = false;
    }
    result("growth", ok);
  }

  void case_random() {
    std::printf("mem_store: random traffic over %u blocks\n", kBlocks);
    bool ok = true;
    unsigned bad = 0;
    for (unsigned n = 0; n < 12000 && ok; ++n) {
      uint64_t block = random_.below(kBlocks);
      while (block_busy(block) || driver_.reads.size() + driver_.writes.size() + driver_.queue.size() >= 12) {
        step();
        if (bench_.cycle() > 3000000) {
          ok = false;
          break;
        }
      }
      if (random_.chance(0.5)) issue_write(block, make_block(random_, unsigned(random_.below(5))));
      else issue_read(block);
      if (n % 64 == 0) bad += check_reads();
    }
    ok = drain() && ok;
    bad += check_reads();
    if (bad) std::printf("  %u reads wrong\n", bad);
    std::printf("  %llu reads checked, %llu DRAM reads, %llu DRAM writes, metadata %llu hits %llu misses, cycle %llu\n",
                (unsigned long long)reads_checked_, (unsigned long long)dram_->reads(),
                (unsigned long long)dram_->writes(), (unsigned long long)md_hits_,
                (unsigned long long)md_misses_, (unsigned long long)bench_.cycle());
    result("random_traffic", ok && bad == 0 && md_misses_ > 256);
  }

  // Hold the write response back, so that DRAM write responses queue behind it
  void case_write_response_stall() {
    std::printf("mem_store: writes with the write response held\n");
    bool ok = true;
    driver_.wresp_hold = 8;
    for (unsigned n = 0; n < 600 && ok; ++n) {
      uint64_t block = random_.below(kBlocks);
      while (block_busy(block) || driver_.reads.size() + driver_.writes.size() + driver_.queue.size() >= 12) {
        step();
        if (bench_.cycle() > 4000000) {
          ok = false;
          break;
        }
      }
      issue_write(block, make_block(random_, unsigned(random_.below(5))));
    }
    ok = drain() && ok;
    driver_.wresp_hold = 0;
    std::printf("  %llu DRAM writes, cycle %llu\n", (unsigned long long)dram_->writes(),
                (unsigned long long)bench_.cycle());
    result("write_response_stall", ok);
  }

  // Local answers (all-zero blocks) and DRAM beats meet at a held read
  // data ready
  void case_read_data_stall() {
    std::printf("mem_store: fills with the read data held\n");
    bool ok = true;
    unsigned bad = 0;
    driver_.rdata_hold = 3;
    for (unsigned n = 0; n < 1200 && ok; ++n) {
      uint64_t block = random_.below(kBlocks);
      while (block_busy(block) || driver_.reads.size() + driver_.writes.size() + driver_.queue.size() >= 12) {
        step();
        if (bench_.cycle() > 6000000) {
          ok = false;
          break;
        }
      }
      if (random_.chance(0.3)) issue_write(block, make_block(random_, unsigned(random_.below(5))));
      else issue_read(block);
      if (n % 64 == 0) bad += check_reads();
    }
    ok = drain() && ok;
    bad += check_reads();
    driver_.rdata_hold = 0;
    std::printf("  %llu DRAM reads, %u fills wrong, cycle %llu\n", (unsigned long long)dram_->reads(), bad,
                (unsigned long long)bench_.cycle());
    result("read_data_stall", ok && bad == 0);
  }

  // The DRAM interleaves the R beats of different IDs beat by beat, and
  // every fill must still arrive with its own segments in order
  void case_interleaved_read_data() {
    std::printf("mem_store: fills with read data interleaved across IDs\n");
    bool ok = true;
    unsigned bad = 0;
    DramConfig& config = dram_->config();
    const DramConfig saved = config;
    config.interleave = true;

    // Spread the latencies so that several bursts are due at once
    config.latency_min = 60;
    config.latency_max = 200;
    const uint64_t interleaved_before = dram_->interleaved_beats();
    for (unsigned n = 0; n < 3600 && ok; ++n) {
      uint64_t block = random_.below(kBlocks);
      while (block_busy(block) || driver_.reads.size() + driver_.writes.size() + driver_.queue.size() >= 24) {
        step();
        if (bench_.cycle() > 8000000) {
          ok = false;
          break;
        }
      }
      if (random_.chance(0.3)) issue_write(block, make_block(random_, unsigned(random_.below(5))));
      else issue_read(block);
      if (n % 64 == 0) bad += check_reads();
    }
    ok = drain() && ok;
    bad += check_reads();
    config = saved;
    const uint64_t interleaved = dram_->interleaved_beats() - interleaved_before;
    std::printf("  %llu interleaved R beats, %u fills wrong, cycle %llu\n", (unsigned long long)interleaved, bad,
                (unsigned long long)bench_.cycle());
    result("interleaved_read_data", ok && bad == 0 && interleaved >= 16);
  }

  void case_write_back_and_decode() {
    std::printf("mem_store: metadata write-back and decode of DRAM\n");
    bool ok = flush();
    FlatMemory expected;
    for (const auto& entry : reference_) expected.write_bytes(entry.first * kBlockBytes, entry.second.data(), kBlockBytes);
    for (unsigned block = 0; block < kBlocks; ++block)
      if (!reference_.count(block)) expected.write_bytes(block * uint64_t(kBlockBytes), Block{}.data(), kBlockBytes);
    UMemoryDecoder decoder(dram_->memory(), dram_->config().layout, errors_);
    unsigned bad = decoder.compare(expected, 0, kSmtSize);
    if (bad) std::printf("  %u blocks decode wrong\n", bad);
    result("metadata_write_back_decode", ok && bad == 0);
  }

  void case_exhaustion() {
    std::printf("mem_store: heap exhaustion and limit raise\n");
    bool ok = start(kHeapBase + 4096);
    Random local(9);
    std::vector<Block> raw;
    for (unsigned k = 0; k < 33; ++k) raw.push_back(make_block(local, 4));
    for (unsigned k = 0; k < 32; ++k) issue_write(k, raw[k]);
    ok = drain() && ok;
    errkinds_.clear();
    entries_.clear();
    exhaustion_ = 0;
    issue_write(32, raw[32]);
    ok = run_until([&] { return heap_wait(); }, 5000) && ok;
    for (int i = 0; i < 500; ++i) step();
    bool waiting = heap_wait() && driver_.writes.size() == 1;
    bool logged = expect_entry(7, 32 * kBlockBytes, 0, 4) && exhaustion_ == 1;
    if (!waiting || !logged) std::printf("  waiting %d, kind 7 logged and counted %d\n", waiting, logged);
    // Fills go on, and a fill of the waiting block takes its data
    issue_read(5);
    issue_read(32);
    bool reads_ok = run_until([&] { return driver_.reads.empty() && driver_.queue.empty(); }, 5000) && check_reads() == 0;
    if (!reads_ok) std::printf("  fills during the wait failed\n");
    layout(kHeapBase + 8192);
    bool resumed = run_until([&] { return driver_.idle(); }, 5000) && !heap_wait();
    issue_read(32);
    ok = drain() && ok && check_reads() == 0;
    result("heap_exhaustion", ok && waiting && logged && reads_ok && resumed);
  }

  // Fixed 58-cycle latency and channels always ready, for the rate cases
  struct RateDram {
    explicit RateDram(DramConfig& config) : config_(config), saved_(config) {
      config.latency_min = 58;
      config.latency_max = 58;
      config.arready = 1.0;
      config.awready = 1.0;
      config.wready = 1.0;
    }
    ~RateDram() { config_ = saved_; }
    DramConfig& config_;
    DramConfig saved_;
  };

  // Fills and write-backs of raw blocks drawn from the footprint, each with
  // probability one half, with at most 32 fills and 8 write-backs open.
  // Returns the cycles from the first request handshake to the last answer.
  uint64_t mixed_stream(unsigned blocks, unsigned operations, Random& data, Random& pick, uint64_t limit, bool& ok,
                        double write_share = 0.5) {
    const uint64_t deadline = bench_.cycle() + limit;
    uint64_t accepted = driver_.accepted;
    uint64_t first = 0;
    bool started = false;
    auto open_count = [&](bool write) {
      size_t count = (write ? driver_.writes : driver_.reads).size();
      for (const Op& op : driver_.queue) count += op.write == write;
      return count;
    };
    auto wait_while = [&](const std::function<bool()>& busy) {
      while (ok && busy()) {
        step();
        if (!started && driver_.accepted != accepted) {
          started = true;
          first = bench_.cycle() - 1;
        }
        if (bench_.cycle() > deadline) ok = false;
      }
    };
    for (unsigned n = 0; n < operations && ok; ++n) {
      bool write = pick.chance(write_share);
      uint64_t block;
      do block = pick.below(blocks);
      while (block_busy(block));
      wait_while([&] { return driver_.queue.size() >= 4 || open_count(write) >= (write ? 8u : 32u); });
      if (write) issue_write(block, sized_block(data, 4));
      else issue_read(block);
      if (n % 64 == 0) ok = check_reads() == 0 && ok;
    }
    ok = drain() && ok;
    uint64_t last = bench_.cycle();
    if (!started) first = last;
    ok = check_reads() == 0 && ok;
    return last - first;
  }

  void case_hit_rate() {
    std::printf("mem_store: rate with metadata hits\n");
    RateDram dram(dram_->config());
    bool ok = start(kHeapLimit);
    const unsigned blocks = 256;
    const unsigned operations = 2048;
    Random data(21);
    Random pick(22);

    // Give every block a capacity-4 run, then read each once
    for (unsigned block = 0; block < blocks; ++block) {
      Block contents;
      do contents = make_block(data, 4);
      while (zf::codec::compress(contents).size != 4);
      issue_write(block, contents);
      if (driver_.queue.size() > 4) ok = run_until([&] { return driver_.queue.size() <= 4; }, 10000) && ok;
    }
    ok = drain() && ok;
    for (unsigned block = 0; block < blocks; ++block) {
      issue_read(block);
      if (driver_.queue.size() > 4) ok = run_until([&] { return driver_.queue.size() <= 4; }, 10000) && ok;
    }
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    uint64_t misses_before = md_misses_;
    monitor_.max_reads = 0;

    // Keep the request queue of the stand-in busy
    uint64_t cycles = mixed_stream(blocks, operations, data, pick, 1000000, ok);
    double rate = double(cycles) / operations;
    std::printf("  %u operations in %llu cycles, %.2f cycles per block (target at most 4), %llu metadata misses\n",
                operations, (unsigned long long)cycles, rate,
                (unsigned long long)(md_misses_ - misses_before));
    std::printf("  at most %llu block reads in flight downstream\n", (unsigned long long)monitor_.max_reads);
    result("metadata_hit_rate", ok && rate <= 4.0 && monitor_.max_reads >= 8);
  }

  // Entry 0 of a cached line gets two flipped data bits. The data RAM is
  // tiled from 128x64 macros, so column 0 holds entry 0.
  void damage_line(unsigned set, unsigned way) {
    auto* root = top_->rootp;
    auto& mem =
        root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__u_data_ram__DOT__g_macros__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__0__KET____DOT__u_tile__DOT__g_fakeram7_128x64__DOT__u_macro__DOT__u_model__DOT__mem;
    mem[set * 4 + way] ^= 3ull;
  }

  // Entries 0 and 1 of a cached line get two flipped data bits each. An entry
  // is 72 bits wide, so entry 1 starts at bit 8 of column 1.
  void damage_two_entries(unsigned set, unsigned way) {
    auto* root = top_->rootp;
    root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__u_data_ram__DOT__g_macros__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__0__KET____DOT__u_tile__DOT__g_fakeram7_128x64__DOT__u_macro__DOT__u_model__DOT__mem[set * 4 + way] ^= 3ull;
    root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__u_data_ram__DOT__g_macros__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__1__KET____DOT__u_tile__DOT__g_fakeram7_128x64__DOT__u_macro__DOT__u_model__DOT__mem[set * 4 + way] ^= 3ull << 8;
  }

  // Two flipped bits in the cached tag of every valid way of a metadata set
  void damage_tags(unsigned set) {
    auto* root = top_->rootp;
    uint8_t valid = root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__valid_q[set];
    if (valid & 1) root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__g_tag_ram__BRA__0__KET____DOT__u_ram__DOT__g_flops__DOT__mem[set] ^= 3ull;
    if (valid & 2) root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__g_tag_ram__BRA__1__KET____DOT__u_ram__DOT__g_flops__DOT__mem[set] ^= 3ull;
    if (valid & 4) root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__g_tag_ram__BRA__2__KET____DOT__u_ram__DOT__g_flops__DOT__mem[set] ^= 3ull;
    if (valid & 8) root->zf_mem_store_lint_top__DOT__u_store__DOT__u_mdcache__DOT__g_tag_ram__BRA__3__KET____DOT__u_ram__DOT__g_flops__DOT__mem[set] ^= 3ull;
  }

  Block sized_block(Random& random, unsigned size) {
    Block contents;
    do contents = make_block(random, size);
    while (zf::codec::compress(contents).size != size);
    return contents;
  }

  // Error log event fields: kind [71:68], source [67:64], detail [63:48], address [47:0]
  struct LogEntry {
    unsigned kind;
    unsigned source;
    unsigned detail;
    uint64_t addr;
  };

  LogEntry log_entry() const {
    const auto& event = top_->errlog;
    uint64_t low = (uint64_t(event[1]) << 32) | event[0];
    LogEntry entry;
    entry.kind = (event[2] >> 4) & 15;
    entry.source = event[2] & 15;
    entry.detail = unsigned(low >> 48);
    entry.addr = low & ((uint64_t(1) << 48) - 1);
    return entry;
  }

  // Checks that the log holds exactly one entry of the kind, made by the store
  // with the address and detail given; a zero address range means exactly base
  bool expect_entry(unsigned kind, uint64_t base, uint64_t limit, unsigned detail) {
    unsigned found = 0;
    bool ok = true;
    for (const LogEntry& entry : entries_) {
      if (entry.kind != kind) continue;
      ++found;
      bool in_range = limit ? entry.addr >= base && entry.addr < limit : entry.addr == base;
      std::printf("  kind %u source %u address 0x%llx detail 0x%x\n", entry.kind, entry.source,
                  (unsigned long long)entry.addr, entry.detail);
      ok = ok && entry.source == 7 && in_range && entry.detail == detail;
    }
    if (found != 1) std::printf("  %u entries of kind %u, expected 1\n", found, kind);
    return ok && found == 1;
  }

  unsigned kind_count(unsigned kind) const { return unsigned(std::count(errkinds_.begin(), errkinds_.end(), kind)); }

  // Takes the finished reads, returning how many were answered with an error
  unsigned failed_reads() {
    unsigned failed = 0;
    for (auto& done : driver_.read_done) failed += (done.first.id & 0x100) ? 1 : 0;
    driver_.read_done.clear();
    return failed;
  }

  void case_line_after_data() {
    std::printf("mem_store: evicted SMT line after the data it maps\n");
    DramConfig& config = dram_->config();
    DramConfig saved = config;
    config.latency_min = 600;
    config.latency_max = 600;
    bool ok = start(kHeapLimit);
    Random local(13);
    uint64_t lines_before = monitor_.line_writes;
    uint64_t early_before = monitor_.early_lines;
    // Lines r + 32 j share metadata set r. Each round gives the block a run
    // first, then rewrites it, makes its line the least recent of the set
    // and misses at once, so the dirty line is evicted while the data write
    // still waits for its response.
    unsigned placed = 0;
    for (unsigned round = 0; round < 4; ++round) {
      auto block_of = [&](unsigned j) { return uint64_t(4 * (round + 32 * j)); };
      issue_write(block_of(0) + 1, sized_block(local, 4));
      ok = drain() && ok && flush();
      for (unsigned j = 0; j < 4; ++j) issue_read(block_of(j));
      ok = drain() && ok;
      issue_write(block_of(0) + 1, sized_block(local, 4));
      for (unsigned j = 1; j < 4; ++j) issue_read(block_of(j));
      issue_read(block_of(4));
      ok = drain() && ok;
      uint64_t entry = smt_entry(block_of(0) + 1);
      placed += (entry & 7) == 4 && ((entry >> 3) & 7) == 4;
    }
    for (unsigned round = 0; round < 4; ++round) issue_read(4 * round + 1);
    ok = drain() && ok;
    if (placed != 4) std::printf("  %u of 4 evicted entries found in DRAM\n", placed);
    ok = placed == 4 && ok;
    ok = check_reads() == 0 && ok;
    uint64_t lines = monitor_.line_writes - lines_before;
    uint64_t early = monitor_.early_lines - early_before;
    std::printf("  %llu SMT line writes, %llu before the data they map\n", (unsigned long long)lines,
                (unsigned long long)early);
    config = saved;
    result("line_after_block_data", ok && lines >= 4 && early == 0);
  }

  // Work left. Every metadata RAM enable and every SMT line or stack transfer
  // must come while work left is raised, or in the cycle after it falls.
  // Each round rewrites blocks of four lines of one metadata set and then
  // misses in four other lines of the set, which evicts the dirty lines. Once
  // the last answer is given and work left has fallen, nothing of that kind
  // may start, and work left must fall while block writes are still open.
  void case_work_left() {
    std::printf("mem_store: work left after the last answer\n");
    DramConfig& config = dram_->config();
    DramConfig saved = config;
    config.latency_min = 20;
    config.latency_max = 600;
    bool ok = start(kHeapLimit);
    Random local(71);
    const AxiPins& down = bench_.pins.down;
    auto metadata_addr = [](uint64_t addr) {
      return (addr >= kSmtBase && addr < kSmtBase + kSmtSize / 16) ||
             (addr >= kStackBase && addr < kStackBase + kSmtSize / 4);
    };

    // Watch every cycle: metadata work with work left low
    uint64_t unflagged = 0;
    uint64_t late = 0;
    bool answered = false;
    bool ar_before = false;
    bool aw_before = false;
    bool left_before = false;
    auto watch = [&] {
      const bool left = top_->status_work_left;
      const uint64_t enables = macro_enable_cycles;
      step();
      bool started = macro_enable_cycles != enables;
      started |= down.ar.valid && !ar_before && metadata_addr(down.ar.addr);
      started |= down.aw.valid && !aw_before && metadata_addr(down.aw.addr);
      ar_before = down.ar.valid && !down.ar.ready;
      aw_before = down.aw.valid && !down.aw.ready;
      if (started && !left && !left_before) {
        if (unflagged++ < 4)
          std::printf("  metadata work at cycle %llu with work left low\n",
                      (unsigned long long)bench_.cycle());
        late += answered;
      }
      left_before = left;
    };

    unsigned rounds_open = 0;
    const unsigned rounds = 32;
    for (unsigned round = 0; round < rounds && ok; ++round) {
      const unsigned set = round % 32;
      for (unsigned j = 0; j < 4; ++j)
        issue_write(4 * (set + 32 * j) + local.below(4), make_block(local, 4));
      for (unsigned j = 4; j < 8; ++j)
        issue_write(4 * (set + 32 * j) + local.below(4), make_block(local, 1 + unsigned(local.below(4))));
      answered = false;
      uint64_t cycles = 0;
      while (!driver_.idle() && cycles++ < 200000) watch();
      ok = driver_.idle() && ok;

      // After the last answer: work left falls, then only block write beats
      // and responses until drained, and 64 cycles after that
      answered = true;
      cycles = 0;
      while (top_->status_work_left && cycles++ < 20000) watch();
      ok = !top_->status_work_left && ok;
      rounds_open += monitor_.writes_open() > 0;
      unsigned quiet = 0;
      for (cycles = 0; cycles < 20000 && quiet < 64; ++cycles) {
        watch();
        ok = !top_->status_work_left && ok;
        quiet = top_->status_drained ? quiet + 1 : 0;
      }
      ok = quiet == 64 && ok;
    }
    ok = check_reads() == 0 && ok;
    std::printf("  %u of %u rounds with block writes open as work left fell; %llu starts of "
                "metadata work with work left low, %llu of them after the last answer\n",
                rounds_open, rounds, (unsigned long long)unflagged, (unsigned long long)late);
    config = saved;
    result("work_left", ok && rounds_open > 0 && unflagged == 0);
  }

  void case_errors() {
    std::printf("mem_store: downstream errors and a damaged metadata line\n");
    bool ok = start(kHeapLimit);
    Random local(17);

    // SMT line read fails for a fill and for a write-back
    errkinds_.clear();
    DramErrorRule line_rule;
    line_rule.base = kSmtBase + 8 * 600;
    line_rule.bytes = 32;
    line_rule.writes = false;
    dram_->add_error(line_rule);
    issue_read(600);
    issue_write(601, sized_block(local, 2));
    ok = drain() && ok;
    unsigned line_read = failed_reads();
    bool line_write = !driver_.write_done.empty() && driver_.write_done.back().second == 2;
    bool line_logged = run_until([&] { return kind_count(5) == 1 && kind_count(6) == 1; }, 100);
    dram_->clear_errors();
    reference_.erase(601);
    std::printf("  SMT line read error: fill failed %u, write-back failed %d, kinds 5 and 6 logged %d\n", line_read,
                line_write, line_logged);
    ok = ok && line_read == 1 && line_write && line_logged;

    // Block read fails
    errkinds_.clear();
    issue_write(10, sized_block(local, 4));
    ok = drain() && ok;
    DramErrorRule heap_rule;
    heap_rule.base = kHeapBase;
    heap_rule.bytes = kHeapLimit - kHeapBase;
    heap_rule.writes = false;
    dram_->add_error(heap_rule);
    issue_read(10);
    ok = drain() && ok;
    unsigned block_read = failed_reads();
    dram_->clear_errors();
    bool block_logged = run_until([&] { return kind_count(5) == 1; }, 100);
    std::printf("  block read error: fill failed %u, kind 5 logged %d\n", block_read, block_logged);
    ok = ok && block_read == 1 && block_logged;

    // Block write fails after the write-back was answered
    errkinds_.clear();
    driver_.write_done.clear();
    heap_rule.writes = true;
    heap_rule.reads = false;
    dram_->add_error(heap_rule);
    issue_write(11, sized_block(local, 3));
    ok = drain() && ok;
    ok = run_until([&] { return kind_count(6) == 1; }, 5000) && ok;
    dram_->clear_errors();
    reference_.erase(11);
    bool write_answered = driver_.write_done.size() == 1 && driver_.write_done[0].second == 0;
    std::printf("  block write error: answered OKAY %d, kind 6 logged %d\n", write_answered, kind_count(6) == 1);
    ok = ok && write_answered && kind_count(6) == 1;

    // Damaged clean line: dropped, read again from DRAM, fill correct
    errkinds_.clear();
    issue_write(40, sized_block(local, 3));
    ok = drain() && ok && flush();
    issue_read(40);
    ok = drain() && ok && check_reads() == 0;
    unsigned set = (40 / 4) % 32;
    for (unsigned way = 0; way < 4; ++way) damage_line(set, way);
    issue_read(40);
    ok = drain() && ok;
    unsigned clean_bad = check_reads();
    bool clean_logged = kind_count(11) >= 1;
    std::printf("  damaged clean line: wrong reads %u, kind 11 logged %d\n", clean_bad, clean_logged);
    ok = ok && clean_bad == 0 && clean_logged;

    // Damaged dirty line: written back poisoned, so the fill fails; a new
    // write-back then places the block again
    errkinds_.clear();
    issue_write(44, sized_block(local, 2));
    ok = drain() && ok;
    set = (44 / 4) % 32;
    for (unsigned way = 0; way < 4; ++way) damage_line(set, way);
    issue_read(44);
    ok = drain() && ok;
    unsigned dirty_failed = failed_reads();
    bool dirty_logged = kind_count(11) >= 1;
    issue_write(44, sized_block(local, 3));
    issue_read(44);
    ok = drain() && ok;
    unsigned again_bad = check_reads();
    std::printf("  damaged dirty line: fill failed %u, kind 11 logged %d, read after a new write-back wrong %u\n",
                dirty_failed, dirty_logged, again_bad);
    ok = ok && dirty_failed == 1 && dirty_logged && again_bad == 0;
    result("error_paths", ok);
  }

  // Log entries of failed transfers carry the downstream address, the
  // response in detail [1:0] and the traffic class in [3:2]
  void case_log_entries() {
    std::printf("mem_store: error log entries of failed transfers\n");
    constexpr unsigned kSlvErr = 2;
    constexpr unsigned kDecErr = 3;
    constexpr unsigned kClassLine = 1 << 2;
    constexpr unsigned kClassClear = 3 << 2;
    Random local(29);

    // First SMT clear write answers DECERR
    DramErrorRule clear_rule;
    clear_rule.base = kSmtBase + 64;
    clear_rule.bytes = 32;
    clear_rule.reads = false;
    clear_rule.resp = kDecErr;
    clear_rule.count = 1;
    dram_->add_error(clear_rule);
    entries_.clear();
    bool ok = start(kHeapLimit);
    ok = run_until([&] { return !entries_.empty(); }, 100) && ok;
    dram_->clear_errors();
    bool clear_logged = expect_entry(6, kSmtBase + 64, 0, kClassClear | kDecErr);
    std::printf("  SMT clear write: logged as specified %d\n", clear_logged);

    // Block read answers DECERR on its runs in the heap
    issue_write(20, sized_block(local, 4));
    ok = drain() && ok;
    entries_.clear();
    DramErrorRule heap_rule;
    heap_rule.base = kHeapBase;
    heap_rule.bytes = kHeapLimit - kHeapBase;
    heap_rule.writes = false;
    heap_rule.resp = kDecErr;
    dram_->add_error(heap_rule);
    issue_read(20);
    ok = drain() && ok;
    unsigned block_read = failed_reads();
    dram_->clear_errors();
    ok = run_until([&] { return !entries_.empty(); }, 100) && ok;
    for (int i = 0; i < 100; ++i) step();
    bool read_logged = expect_entry(5, kHeapBase, kHeapLimit, kDecErr);
    std::printf("  block read: fill failed %u, logged as specified %d\n", block_read, read_logged);

    // Block write answers SLVERR after the write-back was answered
    entries_.clear();
    heap_rule.writes = true;
    heap_rule.reads = false;
    heap_rule.resp = kSlvErr;
    dram_->add_error(heap_rule);
    issue_write(21, sized_block(local, 3));
    ok = drain() && ok;
    ok = run_until([&] { return !entries_.empty(); }, 5000) && ok;
    dram_->clear_errors();
    reference_.erase(21);
    for (int i = 0; i < 100; ++i) step();
    bool write_logged = expect_entry(6, kHeapBase, kHeapLimit, kSlvErr);
    std::printf("  block write: logged as specified %d\n", write_logged);

    // SMT line read fails for a fill and for a write-back of its blocks
    entries_.clear();
    const uint64_t line = kSmtBase + 8 * 800;
    DramErrorRule line_rule;
    line_rule.base = line;
    line_rule.bytes = 32;
    line_rule.writes = false;
    dram_->add_error(line_rule);
    issue_read(800);
    issue_write(801, sized_block(local, 2));
    ok = drain() && ok;
    unsigned line_fill = failed_reads();
    ok = run_until([&] { return entries_.size() >= 2; }, 100) && ok;
    dram_->clear_errors();
    reference_.erase(801);
    for (int i = 0; i < 100; ++i) step();
    bool line_read_logged = expect_entry(5, line, 0, kClassLine | kSlvErr);
    bool line_wb_logged = expect_entry(6, line, 0, kClassLine | kSlvErr);
    std::printf("  SMT line read: fill failed %u, fill logged %d, write-back logged %d\n", line_fill, line_read_logged,
                line_wb_logged);

    // Damaged clean line: kind 11 at the line address
    entries_.clear();
    issue_write(48, sized_block(local, 3));
    ok = drain() && ok && flush();
    issue_read(48);
    ok = drain() && ok && check_reads() == 0;
    unsigned set = (48 / 4) % 32;
    for (unsigned way = 0; way < 4; ++way) damage_line(set, way);
    issue_read(48);
    ok = drain() && ok && check_reads() == 0;
    for (int i = 0; i < 100; ++i) step();
    bool damaged_logged = expect_entry(11, kSmtBase + 8 * 48, 0, 0);
    std::printf("  damaged clean line: logged as specified %d\n", damaged_logged);

    result("error_log_entries", ok && clear_logged && block_read == 1 && read_logged && write_logged &&
                                    line_fill == 1 && line_read_logged && line_wb_logged && damaged_logged);
  }

  void case_heap_waits() {
    std::printf("mem_store: several write-backs waiting for heap space\n");
    bool ok = start(kHeapBase + 4096);
    Random local(19);
    for (unsigned k = 0; k < 32; ++k) issue_write(k, sized_block(local, 4));
    ok = drain() && ok;
    errkinds_.clear();
    entries_.clear();
    exhaustion_ = 0;
    // The first waiting block needs a run of 2, the others runs of 4
    std::vector<Block> waiting;
    for (unsigned k = 0; k < 3; ++k) {
      waiting.push_back(sized_block(local, k == 0 ? 2 : 4));
      issue_write(40 + k, waiting.back());
    }
    ok = run_until([&] { return heap_wait() && driver_.queue.empty(); }, 5000) && ok;
    for (int i = 0; i < 300; ++i) step();
    bool held = heap_wait() && driver_.writes.size() == 3 && exhaustion_ == 1;
    bool detail = expect_entry(7, 40 * kBlockBytes, 0, 2);
    // Fills go on meanwhile, and a fill of a waiting block takes its data
    for (unsigned k = 0; k < 8; ++k) issue_read(k);
    issue_read(41);
    bool fills = run_until([&] { return driver_.reads.empty() && driver_.queue.empty(); }, 5000) &&
                 check_reads() == 0;
    layout(kHeapBase + 8192);
    bool resumed = run_until([&] { return driver_.idle(); }, 10000) && !heap_wait();
    for (unsigned k = 0; k < 3; ++k) issue_read(40 + k);
    ok = drain() && ok;
    bool read_back = check_reads() == 0;
    std::printf("  held in order %d, capacity 2 logged %d, fills during the wait %d, resumed %d, read back %d, "
                "events %llu\n", held, detail, fills, resumed, read_back, (unsigned long long)exhaustion_);
    result("heap_waits_in_order", ok && held && detail && fills && resumed && read_back);
  }

  // A dirty line with one damaged entry: the other blocks of the line keep
  // their entries and runs
  void case_damaged_entry() {
    std::printf("mem_store: damaged entry of a dirty line\n");
    bool ok = start(kHeapLimit);
    Random local(43);
    errkinds_.clear();
    Block first = sized_block(local, 2);
    Block second = sized_block(local, 2);
    Block third = sized_block(local, 3);
    issue_write(44, first);
    issue_write(45, second);
    issue_write(46, third);
    ok = drain() && ok && flush();
    uint64_t placed = smt_entry(45);
    // Rewrite 45 so the line is dirty, then damage entry 0 (block 44)
    second = sized_block(local, 2);
    issue_write(45, second);
    ok = drain() && ok;
    unsigned set = (44 / 4) % 32;
    for (unsigned way = 0; way < 4; ++way) damage_line(set, way);
    issue_read(44);
    ok = drain() && ok;
    unsigned damaged_failed = failed_reads();
    issue_read(45);
    issue_read(46);
    ok = drain() && ok;
    unsigned intact_bad = check_reads();
    // A write-back that fits keeps the run of the intact entry
    issue_write(45, sized_block(local, 1));
    ok = drain() && ok && flush();
    uint64_t kept = smt_entry(45);
    bool same_run = ((kept >> 8) & 0xFFFFFFFFFFull) == ((placed >> 8) & 0xFFFFFFFFFFull) &&
                    ((kept >> 3) & 7) == 2 && (kept >> 63) == 0;
    uint64_t lost = smt_entry(44);
    std::printf("  damaged block fill failed %u, intact fills wrong %u, run kept %d, damaged entry 0x%016llx\n",
                damaged_failed, intact_bad, same_run, (unsigned long long)lost);
    result("damaged_entry_keeps_line", ok && damaged_failed == 1 && intact_bad == 0 && same_run &&
                                           (lost >> 63) == 1 && kind_count(11) >= 1);
  }

  // A clean cached line with two damaged entries is dropped once, and each
  // entry makes a kind-11 entry and a count of its own
  void case_two_damaged_entries() {
    std::printf("mem_store: two damaged entries of one cached line\n");
    bool ok = start(kHeapLimit);
    Random local(93);
    issue_write(56, sized_block(local, 3));
    issue_write(57, sized_block(local, 2));
    ok = drain() && ok && flush();
    issue_read(56);
    ok = drain() && ok && check_reads() == 0;
    for (int i = 0; i < 16; ++i) step();
    entries_.clear();
    const uint64_t counted_before = uncorrectable_;
    const unsigned set = (56 / 4) % 32;
    for (unsigned way = 0; way < 4; ++way) damage_two_entries(set, way);
    issue_read(57);
    ok = drain() && ok && check_reads() == 0;
    for (int i = 0; i < 100; ++i) step();
    unsigned logged = 0;
    for (const LogEntry& entry : entries_) {
      if (entry.kind == 11 && entry.source == 7 && entry.addr == kSmtBase + 8 * 56 && entry.detail == 0) ++logged;
    }
    const uint64_t counted = uncorrectable_ - counted_before;
    std::printf("  %u matching kind-11 entries of %zu logged, %llu uncorrectable errors counted (2 expected)\n",
                logged, entries_.size(), (unsigned long long)counted);
    result("two_damaged_entries_two_reports", ok && logged == 2 && entries_.size() == 2 && counted == 2);
  }

  // Failed block reads while the control unit takes no report: a source holds
  // two reports, and a third is dropped with a lost report that sets OVERFLOW
  void case_held_reports() {
    std::printf("mem_store: downstream read errors while the log takes no report\n");
    bool ok = start(kHeapLimit);
    Random local(97);
    constexpr unsigned kDecErr = 3;
    for (unsigned k = 0; k < 3; ++k) issue_write(24 + k, sized_block(local, 4));
    ok = drain() && ok && flush();
    DramErrorRule heap_rule;
    heap_rule.base = kHeapBase;
    heap_rule.bytes = kHeapLimit - kHeapBase;
    heap_rule.writes = false;
    heap_rule.resp = kDecErr;
    bool held_ok = true;
    for (unsigned reads : {2u, 3u}) {
      for (int i = 0; i < 16; ++i) step();
      entries_.clear();
      failed_reads();
      dram_->add_error(heap_rule);
      top_->errlog_ready = 0;
      for (unsigned k = 0; k < reads; ++k) issue_read(24 + k);
      ok = drain() && ok;
      for (int i = 0; i < 50; ++i) step();
      const unsigned failed = failed_reads();
      dram_->clear_errors();
      top_->errlog_ready = 1;
      for (int i = 0; i < 100; ++i) step();
      unsigned read_entries = 0;
      unsigned lost = 0;
      for (const LogEntry& entry : entries_) {
        if (entry.kind == 5 && entry.source == 7) ++read_entries;
        if (entry.kind == 15 && entry.source == 7) ++lost;
      }
      const unsigned expected_lost = reads > 2 ? 1 : 0;
      std::printf("  %u failed reads: %u kind-5 reports and %u lost reports (%u and %u expected)\n",
                  failed, read_entries, lost, std::min(reads, 2u), expected_lost);
      held_ok = held_ok && failed == reads && read_entries == std::min(reads, 2u) &&
                lost == expected_lost && entries_.size() == read_entries + lost;
    }
    result("held_reports_kept_or_lost", ok && held_ok);
  }

  // A fill through an invalid SMT entry is reported by the decision, and a
  // damaged cached tag by the lookup. The read of line 3, whose tag is
  // damaged, follows the read of block 44, whose entry is invalid, by 0 to
  // 15 cycles, so that in some round both reports fall in one cycle. Every
  // report must make its own entry and count.
  void case_two_reports() {
    std::printf("mem_store: damaged metadata found by the decision and the lookup together\n");
    bool ok = start(kHeapLimit);
    Random local(91);
    // Entry 44 invalid in DRAM, as in the damaged entry case
    issue_write(44, sized_block(local, 2));
    issue_write(45, sized_block(local, 2));
    issue_write(46, sized_block(local, 3));
    ok = drain() && ok && flush();
    issue_write(45, sized_block(local, 2));
    ok = drain() && ok;
    for (unsigned way = 0; way < 4; ++way) damage_line(11, way);
    issue_read(44);
    ok = drain() && ok && flush();
    ok = (smt_entry(44) >> 63) == 1 && ok;
    // Both lines cached
    issue_read(44);
    issue_read(12);
    ok = drain() && ok;
    failed_reads();
    for (int i = 0; i < 16; ++i) step();
    entries_.clear();
    const uint64_t counted_before = uncorrectable_;
    unsigned rounds = 0;
    unsigned failed = 0;
    for (unsigned delta = 0; delta <= 15 && ok; ++delta) {
      damage_tags(3);
      issue_read(44);
      for (unsigned i = 0; i < delta; ++i) step();
      issue_read(12);
      ok = drain() && ok;
      for (int i = 0; i < 16; ++i) step();
      failed += failed_reads();
      ++rounds;
    }
    unsigned logged = 0;
    for (const LogEntry& entry : entries_) {
      if (entry.kind != 11 || entry.source != 7) continue;
      ++logged;
    }
    const uint64_t counted = uncorrectable_ - counted_before;
    std::printf("  %u rounds, %u fills failed, %u kind-11 entries and %llu uncorrectable errors counted "
                "(%u each expected)\n",
                rounds, failed, logged, (unsigned long long)counted, 2 * rounds);
    result("two_reports_in_one_cycle", ok && rounds == 16 && failed == rounds && logged == 2 * rounds &&
                                           counted == 2 * rounds);
  }

  // Keeps the downstream latency fixed for a case
  struct FixedLatency {
    FixedLatency(DramConfig& config, unsigned cycles) : config_(config), saved_(config) {
      config.latency_min = cycles;
      config.latency_max = cycles;
    }
    ~FixedLatency() { config_ = saved_; }
    DramConfig& config_;
    DramConfig saved_;
  };

  uint64_t line_address(uint64_t line) const { return kSmtBase + 32 * line; }

  // Metadata lines r + 32 j share set r, so lines 0 to 31 each have a set
  // of their own
  void case_one_fetch_per_line() {
    std::printf("mem_store: one SMT line read for every op of a missing line\n");
    FixedLatency latency(dram_->config(), 300);
    bool ok = start(kHeapLimit);
    Random local(23);
    monitor_.line_reads_by_addr.clear();
    // Ops of lines 1 and 2 interleaved with single misses of lines 3 to 8
    for (unsigned k = 0; k < 4; ++k) {
      issue_read(4 * 1 + k);
      issue_write(4 * 2 + k, sized_block(local, 1 + k % 4));
      issue_read(4 * (3 + k));
    }
    for (unsigned k = 0; k < 4; ++k) {
      issue_read(4 * 2 + k);
      issue_write(4 * 1 + k, sized_block(local, 2));
    }
    ok = drain() && ok;
    for (unsigned k = 0; k < 4; ++k) issue_read(4 * 1 + k);
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    unsigned repeated = 0;
    for (const auto& entry : monitor_.line_reads_by_addr) {
      if (entry.second > 1) {
        std::printf("  SMT line at 0x%llx read %u times\n", (unsigned long long)entry.first, entry.second);
        ++repeated;
      }
    }
    // Lines 1 to 6 are read once each; a prefetch may read lines past them
    bool all = true;
    for (unsigned line = 1; line <= 6; ++line) all = monitor_.line_reads_by_addr.count(kSmtBase + 32 * line) && all;
    std::printf("  %zu SMT lines read, %u of them more than once, lines 1 to 6 read %d\n",
                monitor_.line_reads_by_addr.size(), repeated, all);
    result("one_fetch_per_line", ok && repeated == 0 && all);
  }

  // Fills of a resident line finish while a line read of another is open
  void case_hit_under_miss() {
    std::printf("mem_store: hits under a metadata miss\n");
    FixedLatency latency(dram_->config(), 400);
    bool ok = start(kHeapLimit);
    Random local(29);
    // Make line 5 resident, with one placed block
    issue_write(4 * 5, sized_block(local, 2));
    ok = drain() && ok;
    for (unsigned k = 0; k < 4; ++k) issue_read(4 * 5 + k);
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    // A fill of a missing line, then fills of the resident one
    uint64_t begin = bench_.cycle();
    issue_read(4 * 9);
    for (unsigned round = 0; round < 3; ++round)
      for (unsigned k = 1; k < 4; ++k) issue_read(4 * 5 + k);
    ok = drain() && ok;
    uint64_t miss_done = 0;
    uint64_t last_hit = 0;
    for (const auto& done : driver_.read_done) {
      if (done.first.block == 4 * 9) miss_done = done.first.finished;
      else last_hit = std::max(last_hit, done.first.finished);
    }
    ok = check_reads() == 0 && ok;
    std::printf("  missing fill done after %llu cycles, the 9 fills of the resident line after %llu\n",
                (unsigned long long)(miss_done - begin), (unsigned long long)(last_hit - begin));
    result("hit_under_miss", ok && miss_done > 0 && last_hit > 0 && last_hit < miss_done);
  }

  // Line reads of several missing lines overlap
  void case_miss_under_miss() {
    std::printf("mem_store: several metadata misses at once\n");
    FixedLatency latency(dram_->config(), 400);
    bool ok = start(kHeapLimit);
    Random local(31);
    // Lines 40 to 43 in sets 8 to 11, lines 12 and 44 in set 12
    for (unsigned line = 40; line < 44; ++line) issue_write(4 * line + 1, sized_block(local, 3));
    issue_write(4 * 12, sized_block(local, 2));
    issue_write(4 * 44, sized_block(local, 4));
    ok = drain() && ok && flush();
    ok = evict_sets() && ok;
    ok = check_reads() == 0 && ok;
    monitor_.max_line_reads = 0;
    uint64_t begin = bench_.cycle();
    for (unsigned line = 40; line < 44; ++line) issue_read(4 * line + 1);
    issue_read(4 * 12);
    issue_read(4 * 44);
    ok = drain() && ok;
    uint64_t cycles = bench_.cycle() - begin;
    ok = check_reads() == 0 && ok;
    std::printf("  6 fills of 6 missing lines in %llu cycles, at most %llu line reads open\n",
                (unsigned long long)cycles, (unsigned long long)monitor_.max_line_reads);
    result("miss_under_miss", ok && monitor_.max_line_reads >= 4);
  }

  // Pushes the lines of sets 8 to 12 out of the metadata cache by reading
  // four other lines of each set
  bool evict_sets() {
    for (unsigned set = 8; set <= 12; ++set)
      for (unsigned j = 2; j < 6; ++j) issue_read(4 * (set + 32 * j));
    return drain();
  }

  // Several ops of one block behind a metadata miss, and a fill right behind
  // a write-back whose block write waits for its response
  void case_block_order() {
    std::printf("mem_store: op order on one block across misses\n");
    FixedLatency latency(dram_->config(), 300);
    bool ok = start(kHeapLimit);
    Random local(37);
    const uint64_t block = 4 * 50 + 2;
    // Write, fill, write, fill of one block, the first op missing, with ops
    // of other lines between them
    issue_write(block, sized_block(local, 2));
    issue_read(4 * 51);
    issue_read(block);
    issue_write(4 * 52, sized_block(local, 1));
    issue_write(block, sized_block(local, 4));
    issue_read(block);
    issue_write(block, sized_block(local, 3));
    issue_read(block);
    ok = drain() && ok;
    unsigned missing = check_reads();
    // Line resident: the fill follows the write-back at once
    issue_write(block, sized_block(local, 4));
    issue_read(block);
    issue_write(block, Block{});
    issue_read(block);
    ok = drain() && ok;
    unsigned resident = check_reads();
    std::printf("  wrong fills: %u behind a miss, %u on a resident line\n", missing, resident);
    result("block_order_across_misses", ok && missing == 0 && resident == 0);
  }

  // Block rate on a footprint twice the metadata cache
  // Fills of consecutive raw blocks over twice the metadata cache, whose
  // lines were written back before, a few lines out of order. With the lines fetched ahead of the
  // stream the read data port is the limit, at 17 beats for every four
  // blocks (4.25 cycles a fill). Without them every fill holds its op for a
  // line read, and 16 ops that each wait about 100 cycles allow one fill
  // every 6 cycles or so.
  void case_stream_prefetch() {
    std::printf("mem_store: SMT lines fetched ahead of a fill stream out of order\n");
    RateDram dram(dram_->config());
    bool ok = start(kHeapLimit);
    Random data(43);
    for (unsigned block = 0; block < kBlocks; ++block) {
      issue_write(block, sized_block(data, 4));
      if (driver_.queue.size() > 4) ok = run_until([&] { return driver_.queue.size() <= 4; }, 10000) && ok;
    }
    ok = drain() && ok && flush();
    monitor_.line_reads_by_addr.clear();
    uint64_t misses_before = md_misses_;
    uint64_t hits_before = md_hits_;

    // Stream the fills, up to 32 open, each moved back by up to 32 blocks (8
    // lines) at random, as the miss engine sends a stream of misses
    std::vector<std::pair<uint64_t, unsigned>> keyed;
    Random shuffle(44);
    for (unsigned block = 0; block < kBlocks; ++block) keyed.push_back({block + shuffle.below(32), block});
    std::stable_sort(keyed.begin(), keyed.end(),
                     [](const auto& a, const auto& b) { return a.first < b.first; });
    std::vector<unsigned> order;
    for (const auto& entry : keyed) order.push_back(entry.second);
    const uint64_t deadline = bench_.cycle() + 200000;
    uint64_t accepted = driver_.accepted;
    uint64_t first = 0;
    for (unsigned block : order) {
      if (!ok) break;
      while (ok && driver_.reads.size() + driver_.queue.size() >= 32) {
        step();
        if (!first && driver_.accepted != accepted) first = bench_.cycle() - 1;
        if (bench_.cycle() > deadline) ok = false;
      }
      issue_read(block);
    }
    ok = drain() && ok;
    const uint64_t cycles = bench_.cycle() - first;
    ok = check_reads() == 0 && ok;
    unsigned repeated = 0;
    for (const auto& entry : monitor_.line_reads_by_addr) repeated += entry.second > 1;
    const double rate = double(cycles) / kBlocks;
    std::printf("  %u fills in %llu cycles, %.2f cycles per fill (at most 5), metadata %llu hits %llu misses\n",
                kBlocks, (unsigned long long)cycles, rate, (unsigned long long)(md_hits_ - hits_before),
                (unsigned long long)(md_misses_ - misses_before));
    std::printf("  %zu SMT lines read, %u of them more than once\n", monitor_.line_reads_by_addr.size(), repeated);

    // A second stream from block 0, after the first reached the SMT end, must
    // not go on fetching past the end (the DRAM model flags such a read)
    for (unsigned block = 0; block < 256 && ok; ++block) {
      while (ok && driver_.reads.size() + driver_.queue.size() >= 32) {
        step();
        if (bench_.cycle() > deadline) ok = false;
      }
      issue_read(block);
    }
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    result("stream_prefetch", ok && rate <= 5.0 && repeated == 0);
  }

  // Fills accepted in consecutive cycles: ten of lines far apart start no
  // prefetch, and ten of consecutive lines fetch the six lines past the last
  void case_stream_detector() {
    std::printf("mem_store: stream detection with fills in consecutive cycles\n");
    FixedLatency latency(dram_->config(), 200);
    bool ok = start(kHeapLimit);
    monitor_.line_reads_by_addr.clear();
    const std::vector<unsigned> scattered = {10, 100, 30, 120, 60, 140, 80, 160, 20, 180};
    for (unsigned line : scattered) issue_read(4 * line);
    ok = drain() && ok;
    unsigned stray = 0;
    for (const auto& entry : monitor_.line_reads_by_addr) {
      const uint64_t line = (entry.first - kSmtBase) / 32;
      if (std::find(scattered.begin(), scattered.end(), unsigned(line)) == scattered.end()) {
        std::printf("  line %llu read after scattered fills\n", (unsigned long long)line);
        ++stray;
      }
    }
    monitor_.line_reads_by_addr.clear();
    for (unsigned line = 200; line < 210; ++line) issue_read(4 * line + 1);
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    unsigned ahead = 0;
    unsigned beyond = 0;
    for (const auto& entry : monitor_.line_reads_by_addr) {
      const uint64_t line = (entry.first - kSmtBase) / 32;
      if (line >= 210 && line <= 215) ++ahead;
      if (line > 215 || line < 200) ++beyond;
    }
    std::printf("  %u stray line reads after scattered fills, %u of lines 210 to 215 fetched ahead, "
                "%u outside the window\n", stray, ahead, beyond);
    for (unsigned line = 200; line <= 215; ++line) {
      if (!monitor_.line_reads_by_addr.count(kSmtBase + 32 * uint64_t(line)))
        std::printf("  line %u not read\n", line);
    }
    result("stream_detector", ok && stray == 0 && ahead == 6 && beyond == 0);
  }

  // Every clock gate opens under traffic, and none is open from the 64th
  // idle cycle on
  void case_idle_gates() {
    std::printf("mem_store: clock gates under traffic and when idle\n");
    bool ok = start(kHeapLimit);
    Random local(61);
    gate_open_cycles.clear();
    for (unsigned n = 0; n < 600 && ok; ++n) {
      uint64_t block = local.below(kBlocks);
      while (block_busy(block) || driver_.reads.size() + driver_.writes.size() + driver_.queue.size() >= 12) {
        step();
        if (bench_.cycle() > 4000000) ok = false;
        if (!ok) break;
      }
      if (local.chance(0.5)) issue_write(block, make_block(local, unsigned(local.below(5))));
      else issue_read(block);
    }
    ok = drain() && ok;
    ok = check_reads() == 0 && ok;
    // Stack spills and block writes still wait for their responses
    ok = run_until([&] { return bool(top_->status_drained); }, 5000) && ok;
    const size_t opened = gate_open_cycles.size();
    for (const auto& entry : gate_open_cycles)
      std::printf("  %s open in %llu cycles\n", entry.first.c_str(), (unsigned long long)entry.second);
    for (int i = 0; i < 64; ++i) step();
    gate_open_cycles.clear();
    for (int i = 0; i < 64; ++i) step();
    uint64_t idle_open = 0;
    for (const auto& entry : gate_open_cycles) {
      std::printf("  %s open in idle cycle 64 to 127\n", entry.first.c_str());
      idle_open += entry.second;
    }
    std::printf("  %zu clock gates opened under traffic (7 expected), %llu open gate cycles when idle\n",
                opened, (unsigned long long)idle_open);
    result("idle_gates", ok && opened == 7 && idle_open == 0);
  }

  // A damaged dirty line is dropped while a miss takes a dirty victim. The
  // miss is sent from 8 cycles before to 8 cycles after the fill of the
  // damaged line, so that in some round the drop and the victim read meet.
  // The dropped line must still reach DRAM with its intact entries.
  void case_drop_beside_victim() {
    std::printf("mem_store: dirty line dropped beside a dirty victim read\n");
    bool ok = true;
    unsigned rounds = 0;
    unsigned bad = 0;
    for (int delta = -8; delta <= 8 && ok; ++delta) {
      ok = start(kHeapLimit) && ok;
      Random local(80 + unsigned(delta + 8));
      // Line 11 (blocks 44 to 47) dirty, entry 44 to be damaged
      issue_write(44, sized_block(local, 2));
      issue_write(45, sized_block(local, 2));
      issue_write(46, sized_block(local, 3));
      ok = drain() && ok && flush();
      issue_write(45, sized_block(local, 2));
      ok = drain() && ok;
      // Line 20 dirty and the pseudo-LRU victim of metadata set 20
      issue_write(80, sized_block(local, 2));
      ok = drain() && ok;
      for (unsigned j = 1; j < 4; ++j) issue_read(4 * (20 + 32 * j));
      ok = drain() && ok;
      ok = check_reads() == 0 && ok;
      for (unsigned way = 0; way < 4; ++way) damage_line(11, way);
      // The fill of the damaged block and the miss, delta cycles apart
      if (delta < 0) issue_read(4 * (20 + 32 * 4));
      else issue_read(44);
      for (int i = 0; i < std::abs(delta); ++i) step();
      if (delta < 0) issue_read(44);
      else issue_read(4 * (20 + 32 * 4));
      ok = drain() && ok;
      driver_.read_done.clear();
      ok = flush() && ok;
      // The intact blocks of both lines read back through DRAM, since line
      // 11 was dropped and line 20 evicted
      issue_read(45);
      issue_read(46);
      issue_read(80);
      ok = drain() && ok;
      bad += check_reads();
      ok = (smt_entry(44) >> 63) == 1 && ok;
      ++rounds;
    }
    std::printf("  %u rounds, %u intact blocks read wrong\n", rounds, bad);
    result("drop_beside_victim", ok && rounds == 17 && bad == 0);
  }

  void case_miss_rate() {
    std::printf("mem_store: rate with metadata hits and misses\n");
    RateDram dram(dram_->config());
    bool ok = start(kHeapLimit);
    const unsigned blocks = kBlocks;
    const unsigned operations = 4096;
    Random data(41);
    Random pick(42);

    // Every block gets a capacity-4 run
    for (unsigned block = 0; block < blocks; ++block) {
      issue_write(block, sized_block(data, 4));
      if (driver_.queue.size() > 4) ok = run_until([&] { return driver_.queue.size() <= 4; }, 10000) && ok;
    }
    ok = drain() && ok;
    uint64_t misses_before = md_misses_;
    uint64_t hits_before = md_hits_;
    monitor_.max_line_reads = 0;

    uint64_t cycles = mixed_stream(blocks, operations, data, pick, 1000000, ok);
    double rate = double(cycles) / operations;
    std::printf("  %u operations in %llu cycles, %.2f cycles per block, metadata %llu hits %llu misses\n", operations,
                (unsigned long long)cycles, rate, (unsigned long long)(md_hits_ - hits_before),
                (unsigned long long)(md_misses_ - misses_before));
    std::printf("  at most %llu SMT line reads open\n", (unsigned long long)monitor_.max_line_reads);
    result("metadata_miss_rate", ok);
  }

  // A line miss whose dirty victim was written back, then whose own line
  // read fails. The victim stays in its way, clean, so neither the next miss
  // in the set nor a metadata write-back may write it again.
  void case_failed_read_after_victim() {
    std::printf("mem_store: failed line read after a dirty victim write-back\n");
    bool ok = start(kHeapLimit);
    Random local(47);
    errkinds_.clear();

    // Lines 20 + 32 j share set 20
    auto block_of = [](unsigned j) { return uint64_t(4 * (20 + 32 * j)); };
    const uint64_t victim_addr = line_address(20);
    const uint64_t missing_addr = line_address(20 + 32 * 4);

    // Fill the empty set in way order, the dirty victim line first
    issue_write(block_of(0) + 2, sized_block(local, 2));
    ok = drain() && ok;
    for (unsigned j = 1; j < 4; ++j) {
      issue_read(block_of(j));
      ok = drain() && ok;
    }
    ok = check_reads() == 0 && ok;
    monitor_.line_writes_by_addr.clear();
    monitor_.line_reads_by_addr.clear();

    // Fail the first read of the missing line
    DramErrorRule rule;
    rule.base = missing_addr;
    rule.bytes = 32;
    rule.writes = false;
    rule.count = 1;
    dram_->add_error(rule);
    issue_read(block_of(4) + 1);
    ok = drain() && ok;
    unsigned failed = failed_reads();
    bool logged = run_until([&] { return kind_count(5) == 1; }, 100);
    unsigned written = monitor_.line_writes_by_addr[victim_addr];
    dram_->clear_errors();
    std::printf("  fill failed %u, kind 5 logged %d, victim line written %u times\n", failed, logged, written);

    // Miss the line again, write back the cache and refetch the victim
    issue_read(block_of(4) + 1);
    issue_read(block_of(4));
    ok = drain() && ok && flush();
    issue_read(block_of(0) + 2);
    issue_read(block_of(0) + 3);
    ok = drain() && ok;
    unsigned bad = check_reads();

    // Place a block in the line that failed and read it back
    issue_write(block_of(4) + 1, sized_block(local, 3));
    ok = drain() && ok;
    issue_read(block_of(4) + 1);
    ok = drain() && ok;
    bad += check_reads();
    unsigned total = monitor_.line_writes_by_addr[victim_addr];
    unsigned reads = monitor_.line_reads_by_addr[missing_addr];
    std::printf("  victim line written %u times in all, missing line read %u times, fills wrong %u\n", total,
                reads, bad);
    result("failed_read_after_victim", ok && failed == 1 && logged && written == 1 && total == 1 && reads == 2 &&
                                           bad == 0);
  }

  // A clean by address ends with the write fence. It is answered at once
  // with no block write in flight, and otherwise only when every block
  // write issued before it has its response, so a failed write is logged by
  // then. A write issued after the fence does not hold it.
  void case_write_fence() {
    std::printf("mem_store: write fence after a failed block write\n");
    FixedLatency latency(dram_->config(), 400);
    bool ok = start(kHeapLimit);
    Random local(53);
    uint64_t begin = bench_.cycle();
    const bool quick = flush(false, 20);
    const uint64_t quick_cycles = bench_.cycle() - begin;

    // Place block 60, then rewrite it into its run with the write failing
    issue_write(60, sized_block(local, 3));
    ok = drain() && ok;
    ok = run_until([&] { return monitor_.writes_open() == 0; }, 2000) && ok;
    entries_.clear();
    driver_.write_done.clear();
    DramErrorRule rule;
    rule.base = kHeapBase;
    rule.bytes = kHeapLimit - kHeapBase;
    rule.reads = false;
    rule.count = 1;
    dram_->add_error(rule);
    issue_write(60, sized_block(local, 3));
    ok = drain() && ok;
    reference_.erase(60);
    const bool answered = driver_.write_done.size() == 1 && driver_.write_done[0].second == 0;

    // Fence, then a write to another block right behind it
    flush_seen_ = false;
    top_->flush_valid = 1;
    top_->flush_whole = 0;
    const bool taken = run_until([&] { return bool(top_->flush_ready); }, 100);
    step();
    top_->flush_valid = 0;
    const uint64_t fence_start = bench_.cycle();
    issue_write(61, sized_block(local, 2));
    const bool fenced = run_until([&] { return flush_seen_; }, 5000);
    const uint64_t fence_cycles = bench_.cycle() - fence_start;
    const unsigned logged = kind_count_entries(6);
    const size_t later_open = monitor_.writes_open();
    ok = drain() && ok;
    ok = run_until([&] { return bool(top_->status_drained); }, 5000) && ok;
    dram_->clear_errors();
    issue_read(61);
    ok = drain() && ok && check_reads() == 0;
    std::printf("  idle fence in %llu cycles, write-back answered OKAY %d, fence answered after %llu cycles with "
                "%u kind 6 entries and %zu later writes open\n",
                (unsigned long long)quick_cycles, answered, (unsigned long long)fence_cycles, logged, later_open);
    result("write_fence", ok && quick && answered && taken && fenced && logged == 1 && later_open >= 1);
  }

  unsigned kind_count_entries(unsigned kind) const {
    unsigned found = 0;
    for (const LogEntry& entry : entries_) found += entry.kind == kind;
    return found;
  }

  // Growth frees runs of capacity 1 onto stack 1, and every fourth push past
  // eight spills a beat. With a long latency several spills are in flight,
  // all failing, and each log entry names its own beat. A refill that fails
  // is logged with the beat it read.
  void case_stack_transfers() {
    std::printf("mem_store: failed stack spills in flight and a failed refill\n");
    constexpr unsigned kStackClass = 2 << 2;
    constexpr unsigned kSlvErr = 2;
    FixedLatency latency(dram_->config(), 400);
    DramErrorRule rule;
    rule.base = kStackBase;
    rule.bytes = kSmtSize / 4;
    Random local(59);
    bool ok = true;
    auto place = [&](uint64_t first, unsigned count, unsigned size) {
      for (unsigned k = 0; k < count; ++k) {
        issue_write(first + k, sized_block(local, size));
        if (driver_.queue.size() > 4) ok = run_until([&] { return driver_.queue.size() <= 4; }, 20000) && ok;
      }
      ok = drain() && ok;
      ok = run_until([&] { return bool(top_->status_drained); }, 5000) && ok;
    };

    // Spills: 48 runs of capacity 1 freed by growth make 10 spills
    ok = start(kHeapLimit) && ok;
    place(200, 48, 1);
    monitor_.stack_writes.clear();
    monitor_.max_stack_writes = 0;
    entries_.clear();
    rule.reads = false;
    dram_->add_error(rule);
    place(200, 48, 4);
    dram_->clear_errors();
    std::multiset<uint64_t> spilled(monitor_.stack_writes.begin(), monitor_.stack_writes.end());
    std::multiset<uint64_t> logged;
    bool details = true;
    for (const LogEntry& entry : entries_) {
      if (entry.kind != 6) continue;
      logged.insert(entry.addr);
      details = details && entry.source == 7 && entry.detail == (kStackClass | kSlvErr);
    }
    // A failed spill cuts its stack back to its beat, so later spills reuse
    // the failed addresses; the first spills in flight still have their own
    std::set<uint64_t> distinct(spilled.begin(), spilled.end());
    const bool spills_ok = spilled.size() == 10 && distinct.size() >= monitor_.max_stack_writes &&
                           distinct.size() < spilled.size() && logged == spilled && details;
    std::printf("  %zu spills at %zu addresses, at most %llu in flight, %zu logged with their own address %d\n",
                spilled.size(), distinct.size(), (unsigned long long)monitor_.max_stack_writes, logged.size(),
                logged == spilled);

    // Refill: spills that succeed, then pops of stack 1 until a refill fails
    ok = start(kHeapLimit) && ok;
    place(200, 48, 1);
    place(200, 48, 4);
    monitor_.stack_reads.clear();
    entries_.clear();
    rule.reads = true;
    rule.writes = false;
    dram_->add_error(rule);
    place(300, 8, 1);
    dram_->clear_errors();
    // A failed refill loses its beat, so the next pop refills again
    std::vector<uint64_t> refills;
    bool refill_ok = !monitor_.stack_reads.empty();
    for (const LogEntry& entry : entries_) {
      if (entry.kind != 5) continue;
      std::printf("  refill logged at 0x%llx detail 0x%x\n", (unsigned long long)entry.addr, entry.detail);
      refills.push_back(entry.addr);
      refill_ok = refill_ok && entry.detail == (kStackClass | kSlvErr);
    }
    refill_ok = refill_ok && refills == monitor_.stack_reads;
    std::printf("  %zu refills, each failed refill logged with its beat %d\n", monitor_.stack_reads.size(),
                refill_ok);
    result("stack_transfers", ok && spills_ok && monitor_.max_stack_writes >= 2 && refill_ok);
  }

  // A fill whose cached line is found damaged is dropped, looks up again and
  // misses: it counts as one metadata miss and no hit
  void case_drop_counts_miss() {
    std::printf("mem_store: metadata counts of a fill whose line is dropped\n");
    bool ok = start(kHeapLimit);
    Random local(67);
    issue_write(52, sized_block(local, 3));
    ok = drain() && ok && flush();
    issue_read(52);
    ok = drain() && ok && check_reads() == 0;
    const unsigned set = (52 / 4) % 32;
    for (unsigned way = 0; way < 4; ++way) damage_line(set, way);
    const uint64_t hits = md_hits_;
    const uint64_t misses = md_misses_;
    issue_read(52);
    ok = drain() && ok && check_reads() == 0;
    for (int i = 0; i < 8; ++i) step();
    std::printf("  %llu hits and %llu misses counted for the fill\n", (unsigned long long)(md_hits_ - hits),
                (unsigned long long)(md_misses_ - misses));
    result("dropped_line_counts_miss", ok && md_hits_ == hits && md_misses_ == misses + 1);
  }

  // Write-backs of raw blocks that fit their runs, every lookup a hit
  void case_write_rate() {
    std::printf("mem_store: write-back rate with metadata hits\n");
    RateDram dram(dram_->config());
    bool ok = start(kHeapLimit);
    const unsigned blocks = 256;
    const unsigned operations = 2048;
    Random data(71);
    Random pick(72);
    for (unsigned block = 0; block < blocks; ++block) {
      issue_write(block, sized_block(data, 4));
      if (driver_.queue.size() > 4) ok = run_until([&] { return driver_.queue.size() <= 4; }, 10000) && ok;
    }
    ok = drain() && ok;
    const uint64_t misses_before = md_misses_;
    driver_.write_done_cycles.clear();

    // Every round writes the blocks once in the same random order, as
    // evictions do, so a block is written again only after all the others,
    // never while its last write waits for its response (which would hold
    // the new write back)
    const uint64_t begin = bench_.cycle();
    const uint64_t deadline = begin + 1000000;
    std::vector<uint64_t> order(blocks);
    for (unsigned block = 0; block < blocks; ++block) order[block] = block;
    for (unsigned block = blocks - 1; block > 0; --block) std::swap(order[block], order[pick.below(block + 1)]);
    for (unsigned n = 0; n < operations && ok; ++n) {
      while (ok && (driver_.queue.size() >= 4 || driver_.writes.size() + driver_.queue.size() >= 8)) {
        step();
        if (bench_.cycle() > deadline) ok = false;
      }
      issue_write(order[n % blocks], sized_block(data, 4));
    }
    ok = drain() && ok;
    const uint64_t cycles = bench_.cycle() - begin;
    // The rate is taken between the first and the last answer, since the
    // write data channel itself allows exactly one raw block in 4 cycles
    const auto& answered = driver_.write_done_cycles;
    const double rate = answered.size() == operations ?
        double(answered.back() - answered.front()) / (operations - 1) : 0.0;
    std::printf("  %u write-backs in %llu cycles, %.3f cycles per block between answers (target at most 4), "
                "%llu metadata misses\n", operations, (unsigned long long)cycles, rate,
                (unsigned long long)(md_misses_ - misses_before));
    result("metadata_write_rate", ok && answered.size() == operations && rate <= 4.0 &&
                                      md_misses_ == misses_before);
  }

  // Write-backs of raw blocks that miss the metadata cache. Every round
  // takes the 256 SMT lines in one random order, which a 128-line cache
  // with pseudo-LRU cannot hold, so nearly every write-back misses and
  // evicts a dirty line. The first pass gives each block its run, the second
  // writes into the runs. Up to 32 write-backs are open, as the miss engine
  // allows. The rates are reported for the record; the checks are that
  // every write-back is answered and every block reads back.
  void case_write_miss_rate() {
    std::printf("mem_store: write-back rate with metadata misses\n");
    RateDram dram(dram_->config());
    bool ok = start(kHeapLimit);
    const unsigned lines = kBlocks / 4;
    Random data(81);
    Random pick(82);
    std::vector<uint64_t> order(lines);
    for (unsigned line = 0; line < lines; ++line) order[line] = line;
    for (unsigned line = lines - 1; line > 0; --line) std::swap(order[line], order[pick.below(line + 1)]);

    // Write every block once per pass and time the answers
    auto pass = [&](const char* label) {
      const uint64_t misses_before = md_misses_;
      const uint64_t deadline = bench_.cycle() + 2000000;
      driver_.write_done_cycles.clear();
      for (unsigned n = 0; n < kBlocks && ok; ++n) {
        const uint64_t block = 4 * order[n % lines] + n / lines;
        while (ok && (driver_.queue.size() >= 4 || driver_.writes.size() + driver_.queue.size() >= 32)) {
          step();
          if (bench_.cycle() > deadline) ok = false;
        }
        issue_write(block, sized_block(data, 4));
      }
      ok = drain() && ok;
      const auto& answered = driver_.write_done_cycles;
      const double rate = answered.size() == kBlocks ?
          double(answered.back() - answered.front()) / (kBlocks - 1) : 0.0;
      std::printf("  %s: %zu write-backs, %.2f cycles per block between answers, %llu metadata misses\n",
                  label, answered.size(), rate, (unsigned long long)(md_misses_ - misses_before));
      ok = ok && answered.size() == kBlocks;
    };
    pass("first write of each block");
    pass("writes into existing runs");

    // Read every block back
    for (unsigned block = 0; block < kBlocks && ok; ++block) {
      while (ok && driver_.reads.size() + driver_.queue.size() >= 32) step();
      issue_read(block);
    }
    ok = drain() && ok;
    const unsigned bad = check_reads();
    std::printf("  %u of %u blocks read back wrong\n", bad, kBlocks);
    result("metadata_write_miss_rate", ok && bad == 0);
  }

  unsigned cases_run() const { return passed_ + failed_; }

  int finish() {
    std::printf("mem_store: %u passed, %u failed\n", passed_, failed_);
    return failed_ ? 1 : 0;
  }

  std::unique_ptr<Vzf_mem_store_lint_top> top_;
  Errors errors_;
  Bench bench_;
  StoreDut dut_;
  XferDriver driver_;
  OrderMonitor monitor_;
  std::unique_ptr<DramModel> dram_;
  Random random_;
  std::map<uint64_t, Block> reference_;
  std::vector<unsigned> errkinds_;
  std::vector<LogEntry> entries_;
  uint64_t exhaustion_ = 0;
  bool flush_seen_ = false;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
  unsigned errors_at_case_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t md_hits_ = 0;
  uint64_t md_misses_ = 0;
  uint64_t uncorrectable_ = 0;
  // Counter number of UNCORRECTABLE_ERRORS in the counter steps
  static constexpr unsigned kUncorrectableCounter = 20;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  Test test;
  const char* only = std::getenv("ZF_CASE");
  if (only && *only && std::string(only) != "functional") {
    std::string name = only;
    if (name == "errors") test.case_errors();
    if (name == "workleft") test.case_work_left();
    if (name == "log") test.case_log_entries();
    if (name == "line") test.case_line_after_data();
    if (name == "heap") test.case_heap_waits();
    if (name == "exhaustion") test.case_exhaustion();
    if (name == "fetch") test.case_one_fetch_per_line();
    if (name == "hum") test.case_hit_under_miss();
    if (name == "mum") test.case_miss_under_miss();
    if (name == "order") test.case_block_order();
    if (name == "rate") test.case_miss_rate();
    if (name == "stream") test.case_stream_prefetch();
    if (name == "detector") test.case_stream_detector();
    if (name == "gates") test.case_idle_gates();
    if (name == "drop") test.case_drop_beside_victim();
    if (name == "damaged") test.case_damaged_entry();
    if (name == "tworeports") test.case_two_reports();
    if (name == "twoentries") test.case_two_damaged_entries();
    if (name == "held") test.case_held_reports();
    if (name == "victim") test.case_failed_read_after_victim();
    if (name == "rstall") {
      test.start(kHeapLimit);
      test.case_read_data_stall();
    }
    if (name == "hitrate") test.case_hit_rate();
    if (name == "writerate") test.case_write_rate();
    if (name == "writemiss") test.case_write_miss_rate();
    if (name == "fence") test.case_write_fence();
    if (name == "stack") test.case_stack_transfers();
    if (name == "dropcount") test.case_drop_counts_miss();
    if (name == "interleave") {
      test.start(kHeapLimit);
      test.case_interleaved_read_data();
    }
    if (test.cases_run() == 0) {
      std::printf("FAIL: no case named %s\n", only);
      std::printf("mem_store: 0 passed, 1 failed\n");
      return 1;
    }
    return test.finish();
  }
  // Each rate case runs in a process of its own when ZF_CASE names it, so
  // that the random answer order of the DRAM model in it does not depend on
  // the cases before; ZF_CASE=functional runs the others
  const bool rates = !(only && std::string(only) == "functional");
  if (rates) {
    test.case_hit_rate();
    test.case_write_rate();
    test.case_write_miss_rate();
    test.case_miss_rate();
    test.case_stream_prefetch();
  }
  test.case_smt_clear();
  test.case_four_k();
  test.case_growth();
  test.case_random();
  test.case_write_response_stall();
  test.case_read_data_stall();
  test.case_write_back_and_decode();
  test.case_exhaustion();
  test.case_line_after_data();
  test.case_work_left();
  test.case_errors();
  test.case_log_entries();
  test.case_heap_waits();
  test.case_damaged_entry();
  test.case_two_reports();
  test.case_two_damaged_entries();
  test.case_held_reports();
  test.case_one_fetch_per_line();
  test.case_hit_under_miss();
  test.case_miss_under_miss();
  test.case_block_order();
  test.case_failed_read_after_victim();
  test.case_stream_detector();
  test.case_idle_gates();
  test.case_drop_beside_victim();
  test.case_write_fence();
  test.case_stack_transfers();
  test.case_drop_counts_miss();
  test.case_interleaved_read_data();
  return test.finish();
}
