// Memory-side store unit testbench

#include <algorithm>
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
#include "verilated.h"
#include "zf_bench.h"
#include "zf_codec.h"
#include "zf_dram.h"
#include "zf_u_decoder.h"
#include "zf_verilated.h"

using namespace zf::harness;
using zf::codec::Block;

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
  unsigned wresp_hold = 0;  // ready one cycle in this many; 0 keeps it high
  unsigned beat_ = 0;
  unsigned wresp_cycle_ = 0;
  bool sent_req_ = false;
  uint64_t accepted = 0;
  std::map<unsigned, std::vector<uint8_t>> partial_;
  std::map<unsigned, unsigned> partial_resp_;

  void drive() override {
    top_.req_valid = 0;
    top_.wdata_valid = 0;
    top_.rdata_ready = 1;
    top_.wresp_ready = wresp_hold == 0 || ++wresp_cycle_ % wresp_hold == 0;
    if (bench_.in_reset() || queue.empty()) return;
    const Op& op = queue.front();
    if (!sent_req_) {
      top_.req_valid = 1;
      top_.req = (uint64_t(op.write) << 49) | (op.block << 8) | (uint64_t(op.size) << 5) | op.id;
    } else {
      top_.wdata_valid = 1;
      set_beat(top_.wdata, 1, &op.image[kBeatBytes * beat_]);
      set_bits(top_.wdata, 0, 1, beat_ + 1 == op.size);
    }
  }

  void observe() override {
    if (bench_.in_reset()) return;
    if (top_.req_valid && top_.req_ready) {
      ++accepted;
      const Op& op = queue.front();
      (op.write ? writes : reads)[op.id] = op;
      if (op.write && op.size) {
        sent_req_ = true;
        beat_ = 0;
      } else {
        queue.pop_front();
      }
    } else if (top_.wdata_valid && top_.wdata_ready) {
      if (++beat_ == queue.front().size) {
        sent_req_ = false;
        queue.pop_front();
      }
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
    }
  }

  void on_reset() override {
    queue.clear();
    reads.clear();
    writes.clear();
    partial_.clear();
    partial_resp_.clear();
    sent_req_ = false;
  }

  bool idle() const { return queue.empty() && reads.empty() && writes.empty(); }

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
  }

  void enable(bool on) { top_->cfg_enable = on; }
  bool init_done() const { return top_->status_init_done; }
  bool smt_cleared() const { return top_->status_smt_cleared; }
  bool heap_wait() const { return top_->status_heap_wait; }

  void step() {
    // Collect side channels each cycle
    if (top_->errlog_valid && top_->errlog_ready) errkinds_.push_back(top_->errlog_kind);
    exhaustion_ += top_->count_heap_exhaustion;
    md_hits_ += top_->count_mdcache_hits;
    md_misses_ += top_->count_mdcache_misses;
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

  bool flush() {
    flush_seen_ = false;
    top_->flush_valid = 1;
    top_->flush = 0;
    bool taken = run_until([&] { return bool(top_->flush_ready); }, 1000);
    step();
    top_->flush_valid = 0;
    return taken && run_until([&] { return flush_seen_; }, 200000);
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
    exhaustion_ = 0;
    issue_write(32, raw[32]);
    ok = run_until([&] { return heap_wait(); }, 5000) && ok;
    for (int i = 0; i < 500; ++i) step();
    bool waiting = heap_wait() && driver_.writes.size() == 1;
    bool logged = std::count(errkinds_.begin(), errkinds_.end(), 7u) == 1 && exhaustion_ == 1;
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

  void case_hit_rate() {
    std::printf("mem_store: rate with metadata hits\n");
    DramConfig& config = dram_->config();
    DramConfig saved = config;
    config.latency_min = 58;
    config.latency_max = 58;
    config.arready = 1.0;
    config.awready = 1.0;
    config.wready = 1.0;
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

    // Keep the request queue of the stand-in busy
    uint64_t accepted = driver_.accepted;
    uint64_t first = 0;
    bool started = false;
    auto open_count = [&](bool write) {
      size_t count = (write ? driver_.writes : driver_.reads).size();
      for (const Op& op : driver_.queue) count += op.write == write;
      return count;
    };
    for (unsigned n = 0; n < operations && ok; ++n) {
      bool write = pick.chance(0.5);
      uint64_t block;
      do block = pick.below(blocks);
      while (block_busy(block));
      while (driver_.queue.size() >= 4 || open_count(write) >= (write ? 8u : 32u)) {
        step();
        if (!started && driver_.accepted != accepted) {
          started = true;
          first = bench_.cycle() - 1;
        }
        if (bench_.cycle() > 20000000) {
          ok = false;
          break;
        }
      }
      while (block_busy(block)) {
        step();
        if (bench_.cycle() > 20000000) {
          ok = false;
          break;
        }
      }
      if (write) {
        Block contents;
        do contents = make_block(data, 4);
        while (zf::codec::compress(contents).size != 4);
        issue_write(block, contents);
      } else {
        issue_read(block);
      }
      if (n % 64 == 0) ok = check_reads() == 0 && ok;
    }
    ok = drain() && ok;
    uint64_t last = bench_.cycle();
    if (!started) first = last;
    ok = check_reads() == 0 && ok;
    double rate = double(last - first) / operations;
    std::printf("  %u operations in %llu cycles, %.2f cycles per block (target at most 4), %llu metadata misses\n",
                operations, (unsigned long long)(last - first), rate,
                (unsigned long long)(md_misses_ - misses_before));
    config = saved;
    result("metadata_hit_rate", ok && rate <= 4.0);
  }

  int finish() {
    std::printf("mem_store: %u passed, %u failed\n", passed_, failed_);
    return failed_ ? 1 : 0;
  }

  std::unique_ptr<Vzf_mem_store_lint_top> top_;
  Errors errors_;
  Bench bench_;
  StoreDut dut_;
  XferDriver driver_;
  std::unique_ptr<DramModel> dram_;
  Random random_;
  std::map<uint64_t, Block> reference_;
  std::vector<unsigned> errkinds_;
  uint64_t exhaustion_ = 0;
  bool flush_seen_ = false;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
  unsigned errors_at_case_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t md_hits_ = 0;
  uint64_t md_misses_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  Test test;
  test.case_smt_clear();
  test.case_four_k();
  test.case_growth();
  test.case_random();
  test.case_write_response_stall();
  test.case_write_back_and_decode();
  test.case_exhaustion();
  test.case_hit_rate();
  return test.finish();
}
