// Codec unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzf_codec_tb.h"
#include "verilated.h"
#include "zf_codec.h"
#include "zf_codec_gen.h"

namespace {

using zf::codec::Block;
using namespace zf::codec::gen;

constexpr unsigned kCompLatencyLimit = 6;
// Decompressor latency by size: from the command for size 0, else from the last segment
constexpr unsigned kDecLatencyLimit[5] = {4, 3, 2, 2, 2};
constexpr unsigned kWatchdogCycles = 2000;
constexpr unsigned kMaxReports = 25;

unsigned passed = 0;
unsigned failed = 0;
unsigned reports = 0;
FILE* failure_log = nullptr;

std::string hex_words(const uint8_t* bytes, unsigned words) {
  std::string text;
  char buffer[24];
  for (unsigned w = 0; w < words; ++w) {
    uint32_t value = 0;
    std::memcpy(&value, bytes + 4 * w, 4);
    std::snprintf(buffer, sizeof buffer, "%08X%s", value, (w % 8 == 7) ? "\n    " : " ");
    text += buffer;
  }
  return text;
}

void report(const std::string& text) {
  ++failed;
  if (reports < kMaxReports) {
    std::printf("FAIL %s\n", text.c_str());
    ++reports;
  }
  if (failure_log) std::fprintf(failure_log, "FAIL %s\n\n", text.c_str());
}

void pass() { ++passed; }

struct CompJob {
  Block block;
  unsigned tag;
  zf::codec::Encoded expected;
  std::string origin;
  uint64_t last_beat_cycle = 0;
  bool valid_seen = false;
};

struct DecJob {
  unsigned size;
  Block segments;  // first 32 * size bytes are sent
  unsigned sector;
  unsigned tag;
  bool expect_error;
  Block expected;
  std::string origin;
  uint64_t input_done_cycle = 0;
  bool input_done = false;
  bool valid_seen = false;
  unsigned beats = 0;
  unsigned beats_failed = 0;
  bool first_error = false;
  bool gap = false;
  uint64_t last_beat_cycle = 0;
};

struct Config {
  const char* name;
  unsigned comp_gap_pct;      // in_valid held low
  unsigned comp_stall_pct;    // out_ready low at the compressor
  unsigned cmd_gap_pct;
  unsigned seg_gap_pct;
  unsigned dec_stall_pct;     // out_ready low at the decompressor
  bool isolated;              // next command only after the previous block's output
  bool timing_checks;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), top_(new Vzf_codec_tb{context}), rng_(seed) {}
  ~Bench() { top_->final(); }

  Rng& rng() { return rng_; }

  void reset() {
    top_->comp_in_valid = 0;
    top_->comp_out_ready = 0;
    top_->dec_cmd_valid = 0;
    top_->dec_seg_valid = 0;
    top_->dec_out_ready = 0;
    new_roundtrip_block();
    top_->rst_n = 0;
    for (unsigned i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    comp_jobs_.clear();
    comp_expect_.clear();
    cmd_jobs_.clear();
    seg_jobs_.clear();
    dec_expect_.clear();
    comp_beat_ = 0;
    seg_index_ = 0;
    comp_in_held_ = cmd_held_ = seg_held_ = false;
    comp_out_prev_valid_ = dec_out_prev_valid_ = false;
    rt_start_ = top_->rt_blocks;
  }

  void add_block(const Block& block, const std::string& origin) {
    CompJob job;
    job.block = block;
    job.tag = unsigned(rng_() & 0xff);
    job.expected = zf::codec::compress(block);
    job.origin = origin;
    comp_jobs_.push_back(job);
  }

  void add_command(unsigned size, const Block& segments, bool expect_error, const Block& expected,
                   const std::string& origin, int sector = -1) {
    auto job = std::make_shared<DecJob>();
    job->size = size;
    job->segments = segments;
    job->sector = sector < 0 ? unsigned(rng_() & 1) : unsigned(sector);
    job->tag = unsigned(rng_() & 0xff);
    job->expect_error = expect_error;
    job->expected = expected;
    job->origin = origin;
    cmd_jobs_.push_back(job);
  }

  bool idle() const {
    return comp_jobs_.empty() && comp_expect_.empty() && cmd_jobs_.empty() && seg_jobs_.empty() &&
           dec_expect_.empty();
  }

  // Runs until every queued job has come out; false on a hang
  bool run(const Config& config) {
    config_ = config;
    uint64_t last_progress = cycle_;
    while (!idle()) {
      if (step()) last_progress = cycle_;
      if (context_->gotFinish()) {
        report(std::string(config.name) + ": simulation stopped by an assertion");
        return false;
      }
      if (cycle_ - last_progress > kWatchdogCycles) {
        char text[320];
        std::snprintf(text, sizeof text,
                      "%s: watchdog, no handshake for %u cycles at cycle %llu (compressor blocks "
                      "%zu to send, %zu results owed; decompressor commands %zu to send, %zu owed "
                      "segments, %zu owed output)",
                      config.name, kWatchdogCycles, (unsigned long long)cycle_, comp_jobs_.size(),
                      comp_expect_.size(), cmd_jobs_.size(), seg_jobs_.size(), dec_expect_.size());
        report(text);
        return false;
      }
    }
    return true;
  }

  // Lets the round-trip harness run on its own
  void run_cycles(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !context_->gotFinish(); ++i) {
      top_->comp_in_valid = 0;
      top_->dec_cmd_valid = 0;
      top_->dec_seg_valid = 0;
      top_->comp_out_ready = 1;
      top_->dec_out_ready = 1;
      top_->clk = 0;
      top_->eval();
      const bool done = top_->rt_done;
      top_->clk = 1;
      top_->eval();
      context_->timeInc(1);
      ++cycle_;
      if (done) new_roundtrip_block();
    }
  }

  unsigned roundtrips() const { return unsigned(uint16_t(top_->rt_blocks - rt_start_)); }
  unsigned max_comp_latency() const { return max_comp_latency_; }
  unsigned max_dec_latency() const { return max_dec_latency_; }
  uint64_t cycle() const { return cycle_; }
  unsigned blocks_of_size(unsigned size) const { return sizes_[size]; }

 private:
  using DecPtr = std::shared_ptr<DecJob>;

  bool chance(unsigned pct) { return pct && unsigned(rng_() % 100) < pct; }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void new_roundtrip_block() {
    const Kind kind = static_cast<Kind>(rng_() % static_cast<unsigned>(Kind::kCount));
    const Block block = make_block(kind, rng_);
    for (unsigned w = 0; w < 32; ++w) top_->rt_block[w] = word_of(block, w);
    top_->rt_sector = rng_() & 1;
    top_->rt_tag = rng_() & 0xff;
  }

  // One clock: drive, sample handshakes, clock edge, update queues
  bool step() {
    // Drive the compressor input
    const bool comp_offer = !comp_jobs_.empty() && (comp_in_held_ || !chance(config_.comp_gap_pct));
    top_->comp_in_valid = comp_offer;
    if (comp_offer) {
      const CompJob& job = comp_jobs_.front();
      for (unsigned k = 0; k < 4; ++k) top_->comp_in_data[k] = word_of(job.block, 4 * comp_beat_ + k);
      // Vary the tag on later beats, where it must be ignored, but hold it through a stall
      if (!comp_in_held_) comp_noise_tag_ = unsigned(rng_() & 0xff);
      top_->comp_in_tag = comp_beat_ == 0 ? job.tag : comp_noise_tag_;
    }
    top_->comp_out_ready = !chance(config_.comp_stall_pct);

    // Drive the decompressor command and segments
    const bool cmd_offer = !cmd_jobs_.empty() &&
                           (!config_.isolated || (seg_jobs_.empty() && dec_expect_.empty())) &&
                           (cmd_held_ || !chance(config_.cmd_gap_pct));
    top_->dec_cmd_valid = cmd_offer;
    if (cmd_offer) {
      const DecJob& job = *cmd_jobs_.front();
      top_->dec_cmd_size = job.size;
      top_->dec_cmd_sector = job.sector;
      top_->dec_cmd_tag = job.tag;
    }
    const bool seg_offer = !seg_jobs_.empty() && (seg_held_ || !chance(config_.seg_gap_pct));
    top_->dec_seg_valid = seg_offer;
    if (seg_offer) {
      const DecJob& job = *seg_jobs_.front();
      for (unsigned k = 0; k < 8; ++k) {
        uint32_t value;
        std::memcpy(&value, job.segments.data() + 32 * seg_index_ + 4 * k, 4);
        top_->dec_seg_data[k] = value;
      }
    }
    top_->dec_out_ready = !chance(config_.dec_stall_pct);

    top_->clk = 0;
    top_->eval();

    // Sample the handshakes of this edge
    const bool comp_in_fire = comp_offer && top_->comp_in_ready;
    const bool comp_out_fire = top_->comp_out_valid && top_->comp_out_ready;
    const bool cmd_fire = cmd_offer && top_->dec_cmd_ready;
    const bool seg_fire = seg_offer && top_->dec_seg_ready;
    const bool dec_out_fire = top_->dec_out_valid && top_->dec_out_ready;

    if (config_.timing_checks && comp_offer && !top_->comp_in_ready) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: compressor in_ready low at cycle %llu with out_ready high",
                    config_.name, (unsigned long long)cycle_);
      report(text);
    }
    check_comp_output();
    check_dec_output();
    if (comp_out_fire) take_comp_result();
    if (dec_out_fire) take_dec_beat();
    const bool done = top_->rt_done;

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);

    // Advance the stimulus
    comp_in_held_ = comp_offer && !comp_in_fire;
    cmd_held_ = cmd_offer && !cmd_fire;
    seg_held_ = seg_offer && !seg_fire;
    if (comp_in_fire && ++comp_beat_ == 8) {
      comp_beat_ = 0;
      comp_jobs_.front().last_beat_cycle = cycle_;
      comp_expect_.push_back(comp_jobs_.front());
      comp_jobs_.pop_front();
    }
    if (cmd_fire) {
      DecPtr job = cmd_jobs_.front();
      cmd_jobs_.pop_front();
      job->input_done_cycle = cycle_;
      job->input_done = job->size == 0;
      dec_expect_.push_back(job);
      if (job->size > 0) seg_jobs_.push_back(job);
    }
    if (seg_fire && ++seg_index_ == seg_jobs_.front()->size) {
      seg_jobs_.front()->input_done_cycle = cycle_;
      seg_jobs_.front()->input_done = true;
      seg_index_ = 0;
      seg_jobs_.pop_front();
    }
    if (done) new_roundtrip_block();
    ++cycle_;
    return comp_in_fire || comp_out_fire || cmd_fire || seg_fire || dec_out_fire;
  }

  // Output valid must hold with stable contents until taken
  void check_comp_output() {
    if (comp_out_prev_valid_) {
      bool stable = top_->comp_out_valid && top_->comp_out_size == comp_prev_size_ &&
                    top_->comp_out_tag == comp_prev_tag_;
      for (unsigned w = 0; w < 24; ++w) stable = stable && top_->comp_out_image[w] == comp_prev_image_[w];
      if (!stable) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: compressor output changed before out_ready at cycle %llu",
                      config_.name, (unsigned long long)cycle_);
        report(text);
      }
    }
    comp_out_prev_valid_ = top_->comp_out_valid && !top_->comp_out_ready;
    comp_prev_size_ = top_->comp_out_size;
    comp_prev_tag_ = top_->comp_out_tag;
    for (unsigned w = 0; w < 24; ++w) comp_prev_image_[w] = top_->comp_out_image[w];

    if (!top_->comp_out_valid) return;
    if (comp_expect_.empty()) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: compressor out_valid with no block outstanding at cycle %llu",
                    config_.name, (unsigned long long)cycle_);
      report(text);
      return;
    }
    CompJob& job = comp_expect_.front();
    if (job.valid_seen) return;
    job.valid_seen = true;
    const unsigned latency = unsigned(cycle_ - job.last_beat_cycle);
    if (!config_.timing_checks) return;
    if (latency > max_comp_latency_) max_comp_latency_ = latency;
    if (latency > kCompLatencyLimit) {
      char text[200];
      std::snprintf(text, sizeof text, "%s: compressor latency %u cycles (limit %u) for %s",
                    config_.name, latency, kCompLatencyLimit, job.origin.c_str());
      report(text);
    } else {
      pass();
    }
  }

  void check_dec_output() {
    if (dec_out_prev_valid_) {
      bool stable = top_->dec_out_valid && top_->dec_out_index == dec_prev_index_ &&
                    top_->dec_out_last == dec_prev_last_ && top_->dec_out_error == dec_prev_error_ &&
                    top_->dec_out_tag == dec_prev_tag_;
      for (unsigned w = 0; w < 8; ++w) stable = stable && top_->dec_out_data[w] == dec_prev_data_[w];
      if (!stable) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "%s: decompressor output changed before out_ready at cycle %llu", config_.name,
                      (unsigned long long)cycle_);
        report(text);
      }
    }
    dec_out_prev_valid_ = top_->dec_out_valid && !top_->dec_out_ready;
    dec_prev_index_ = top_->dec_out_index;
    dec_prev_last_ = top_->dec_out_last;
    dec_prev_error_ = top_->dec_out_error;
    dec_prev_tag_ = top_->dec_out_tag;
    for (unsigned w = 0; w < 8; ++w) dec_prev_data_[w] = top_->dec_out_data[w];

    if (!top_->dec_out_valid) return;
    if (dec_expect_.empty()) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: decompressor out_valid with no command outstanding at cycle %llu",
                    config_.name, (unsigned long long)cycle_);
      report(text);
      return;
    }
    DecJob& job = *dec_expect_.front();
    if (job.valid_seen) return;
    job.valid_seen = true;
    if (!job.input_done) {
      report(std::string(config_.name) + ": decompressor output before the last segment of " +
             job.origin);
      return;
    }
    if (!config_.timing_checks || !config_.isolated) return;
    const unsigned latency = unsigned(cycle_ - job.input_done_cycle);
    if (latency > max_dec_latency_) max_dec_latency_ = latency;
    const unsigned limit = kDecLatencyLimit[job.size < 5 ? job.size : 4];
    if (latency > limit) {
      char text[200];
      std::snprintf(text, sizeof text, "%s: decompressor latency %u cycles (limit %u), size %u, %s",
                    config_.name, latency, limit, job.size, job.origin.c_str());
      report(text);
    } else {
      pass();
    }
  }

  void take_comp_result() {
    if (comp_expect_.empty()) return;
    CompJob job = comp_expect_.front();
    comp_expect_.pop_front();
    Block image{};
    for (unsigned w = 0; w < 24; ++w) set_word(image, w, top_->comp_out_image[w]);
    const unsigned size = top_->comp_out_size;
    const unsigned tag = top_->comp_out_tag;

    // Compare with the reference image bit for bit
    Block expected_image{};
    if (job.expected.size >= 1 && job.expected.size <= 3)
      std::memcpy(expected_image.data(), job.expected.bytes.data(), 96);
    ++sizes_[job.expected.size];
    if (size == job.expected.size && image == expected_image && tag == job.tag) {
      pass();
    } else {
      report(std::string(config_.name) + ": compressor, " + job.origin + "\n  block\n    " +
             hex_words(job.block.data(), 32) + "\n  expected size " +
             std::to_string(job.expected.size) + " tag " + std::to_string(job.tag) + " image\n    " +
             hex_words(expected_image.data(), 24) + "\n  seen size " + std::to_string(size) +
             " tag " + std::to_string(tag) + " image\n    " + hex_words(image.data(), 24));
    }

    // Round-trip the stored form in both sectors
    Block segments{};
    if (size == 4)
      segments = job.block;
    else if (size >= 1 && size <= 3)
      std::memcpy(segments.data(), image.data(), 32 * size);
    if (size <= 4) {
      for (int sector = 0; sector < 2; ++sector)
        add_command(size, segments, false, job.block, "round trip of " + job.origin, sector);
    }
  }

  void take_dec_beat() {
    if (dec_expect_.empty()) return;
    DecPtr pointer = dec_expect_.front();
    DecJob& job = *pointer;
    const unsigned c = job.sector;
    const unsigned order[4] = {2 * c, 2 * c + 1, c ? 0u : 2u, c ? 1u : 3u};
    const unsigned index = top_->dec_out_index;
    const bool last = top_->dec_out_last;
    const bool error = top_->dec_out_error;
    if (job.beats == 0) job.first_error = error;

    bool ok = index == order[job.beats] && last == (job.beats == 3) &&
              top_->dec_out_tag == job.tag && error == job.first_error &&
              error == job.expect_error;
    std::string detail;
    if (!job.expect_error) {
      Block seen{};
      bool data_ok = true;
      for (unsigned w = 0; w < 8; ++w) {
        data_ok = data_ok && top_->dec_out_data[w] == word_of(job.expected, 8 * index + w);
        set_word(seen, w, top_->dec_out_data[w]);
      }
      if (!data_ok) {
        detail = "\n  quarter " + std::to_string(index) + " expected\n    " +
                 hex_words(job.expected.data() + 32 * index, 8) + "\n  seen\n    " +
                 hex_words(seen.data(), 8);
      }
      ok = ok && data_ok;
    }
    if (!ok && job.beats_failed++ == 0) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "beat %u: index %u (expected %u) last %d error %d (expected %d) tag %u "
                    "(expected %u)",
                    job.beats, index, order[job.beats], last, error, job.expect_error,
                    unsigned(top_->dec_out_tag), job.tag);
      report(std::string(config_.name) + ": decompressor, " + job.origin + ", size " +
             std::to_string(job.size) + ", sector " + std::to_string(job.sector) +
             "\n  segments\n    " + hex_words(job.segments.data(), 8 * job.size) +
             "\n  expected block\n    " + hex_words(job.expected.data(), 32) + "\n  " + text +
             detail);
    }

    // Beats of one block must be back to back
    if (config_.timing_checks && job.beats > 0 && cycle_ != job.last_beat_cycle + 1 && !job.gap) {
      job.gap = true;
      char text[200];
      std::snprintf(text, sizeof text, "%s: decompressor beat %u came %llu cycles after beat %u, %s",
                    config_.name, job.beats, (unsigned long long)(cycle_ - job.last_beat_cycle),
                    job.beats - 1, job.origin.c_str());
      report(text);
    }
    job.last_beat_cycle = cycle_;
    if (++job.beats == 4) {
      if (job.beats_failed == 0) pass();
      if (config_.timing_checks && !job.gap) pass();
      dec_expect_.pop_front();
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vzf_codec_tb> top_;
  Rng rng_;
  Config config_{};
  uint64_t cycle_ = 0;

  std::deque<CompJob> comp_jobs_;
  std::deque<CompJob> comp_expect_;
  unsigned comp_beat_ = 0;
  bool comp_in_held_ = false;
  unsigned comp_noise_tag_ = 0;

  std::deque<DecPtr> cmd_jobs_;
  std::deque<DecPtr> seg_jobs_;
  std::deque<DecPtr> dec_expect_;
  unsigned seg_index_ = 0;
  bool cmd_held_ = false;
  bool seg_held_ = false;

  bool comp_out_prev_valid_ = false;
  unsigned comp_prev_size_ = 0, comp_prev_tag_ = 0;
  uint32_t comp_prev_image_[24] = {};
  bool dec_out_prev_valid_ = false;
  unsigned dec_prev_index_ = 0, dec_prev_last_ = 0, dec_prev_error_ = 0, dec_prev_tag_ = 0;
  uint32_t dec_prev_data_[8] = {};

  uint16_t rt_start_ = 0;
  unsigned sizes_[5] = {};
  unsigned max_comp_latency_ = 0;
  unsigned max_dec_latency_ = 0;
};

// Directed blocks
std::vector<std::pair<std::string, Block>> directed_blocks(Rng& rng) {
  std::vector<std::pair<std::string, Block>> list;
  auto words_block = [](const std::vector<uint32_t>& words) {
    Block block{};
    for (unsigned i = 0; i < words.size() && i < 32; ++i) set_word(block, i, words[i]);
    return block;
  };

  list.push_back({"all zero", Block{}});
  for (uint32_t value : {0x12345678u, 0x00000001u, 0xffffffffu, 0x80000000u}) {
    Block block{};
    for (unsigned i = 0; i < 32; ++i) set_word(block, i, value);
    list.push_back({"all equal", block});
  }
  for (unsigned position = 0; position < 32; ++position) {
    Block block{};
    set_word(block, position, position == 5 ? 0xDEADBEEF : 0x1000 + position);
    list.push_back({"one nonzero word at " + std::to_string(position), block});
  }
  list.push_back({"worked example, mixed types", words_block({5, 5, 0, 7, 5, 9, 9, 7})});
  {
    Block block{};
    for (unsigned i = 0; i < 32; ++i) set_word(block, i, i % 2 ? 0xBBBB0002 : 0xAAAA0001);
    list.push_back({"alternating pair", block});
  }
  {
    Block block{};
    for (unsigned i = 0; i < 32; ++i) set_word(block, i, i % 2 ? 0 : i / 2);
    list.push_back({"64-bit integers 0..15", block});
  }
  {
    Block block{};
    for (unsigned i = 0; i < 16; ++i) set_dword(block, i, 0x00007f12345600a0ull + 64 * (i % 5));
    list.push_back({"pointers", block});
  }
  {
    Block block{};
    const double values[] = {1.0, 2.5, 1.0, -3.75, 1e-300, 2.5, 0.0, 1.0};
    for (unsigned i = 0; i < 16; ++i) {
      uint64_t bits;
      std::memcpy(&bits, &values[i % 8], 8);
      set_dword(block, i, bits);
    }
    list.push_back({"doubles", block});
  }

  // Image lengths around the segment and raw boundaries
  auto literals_then = [&](unsigned literals, unsigned backrefs) {
    std::vector<uint32_t> words;
    for (unsigned v = 1; v <= literals; ++v) words.push_back(v);
    for (unsigned k = 0; k < backrefs; ++k) words.push_back(1 + (k % 2));
    return words_block(words);
  };
  list.push_back({"image of 8 words", literals_then(6, 0)});
  list.push_back({"image of 9 words", literals_then(7, 0)});
  list.push_back({"image of 16 words", literals_then(14, 0)});
  list.push_back({"image of 17 words", literals_then(15, 0)});
  list.push_back({"image of 24 words, 22 literals", literals_then(22, 0)});
  list.push_back({"image of 25 words, 23 literals", literals_then(23, 0)});
  list.push_back({"image of 24 words, 21 literals and 6 indices", literals_then(21, 6)});
  list.push_back({"image of 25 words, 21 literals and 7 indices", literals_then(21, 7)});
  list.push_back({"image of 24 words, 20 literals and 12 indices", literals_then(20, 12)});
  {
    std::vector<uint32_t> words;
    for (unsigned v = 1; v <= 32; ++v) words.push_back(v);
    list.push_back({"32 distinct words", words_block(words)});
  }

  // First occurrence, repeat priority, zero priority
  list.push_back({"first occurrence among equal words",
                  words_block({0xA, 0, 0xA, 0, 0xA, 0xB, 0xA, 0xB, 0, 0xB, 0xA})});
  list.push_back({"repeat before back-reference", words_block({0xA, 0xB, 0xA, 0xA, 0xB, 0xB, 0xA})});
  list.push_back({"zero before repeat", words_block({0xA, 0, 0, 0xA, 0xA, 0, 0})});
  list.push_back({"negative one and zero", words_block({0xffffffff, 0, 0xffffffff, 0xffffffff, 1})});

  // Indices that straddle image words, with high index values
  {
    std::vector<uint32_t> words(13, 0);
    const uint32_t x = 0x13, y = 0x14, z = 0x15;
    words.insert(words.end(), {x, y, z});
    const uint32_t cycle[] = {x, z, y, z, x, y};
    for (unsigned i = 0; i < 16; ++i) words.push_back(cycle[i % 6]);
    list.push_back({"straddling indices 13..15", words_block(words)});
  }
  {
    std::vector<uint32_t> words(28, 0);
    words.insert(words.end(), {0x77, 0x88, 0x77, 0x88});
    list.push_back({"indices 28 and 29", words_block(words)});
  }
  {
    std::vector<uint32_t> words;
    for (unsigned v = 1; v <= 16; ++v) words.push_back(0x100 * v);
    for (unsigned k = 0; k < 16; ++k) words.push_back(0x100 * (16 - k));
    list.push_back({"16 literals and 16 indices 15..0", words_block(words)});
  }

  // One of each generator
  for (unsigned k = 0; k < static_cast<unsigned>(Kind::kCount); ++k) {
    const Kind kind = static_cast<Kind>(k);
    list.push_back({std::string("generator ") + kind_name(kind), make_block(kind, rng)});
  }
  return list;
}

struct Malformed {
  std::string name;
  unsigned size;
  std::vector<uint32_t> image;
  bool error;
};

// Directed decoder images, each breaking at most one rule
std::vector<Malformed> directed_images() {
  std::vector<Malformed> list;
  list.push_back({"repeat at word 0", 1, {0x00000001}, true});
  list.push_back({"literal then repeat at word 0 position", 1, {0x00000007, 0, 0x11}, false});
  list.push_back({"index equal to its own word", 1, {0x0000000B, 0, 0x11, 0x00000001}, true});
  list.push_back({"index above its own word, naming a literal", 1,
                  {0x000000EF, 0, 0x11, 0x22, 0x33, 0x00000003}, true});
  list.push_back({"index naming a zero word", 1, {0x000000B0, 0, 0x11, 0x00000000}, true});
  list.push_back({"index naming a repeat word", 1, {0x00000027, 0, 0x11, 0x00000001}, true});
  list.push_back({"index naming a back-reference", 1,
                  {0x0000008B, 0, 0x11, 0x00000000 | (1u << 5)}, true});
  list.push_back({"index naming a literal", 1, {0x0000008F, 0, 0x11, 0x22, 0x00000001}, false});
  {
    // 6 literals fill one segment, 7 do not
    Malformed fits{"6 literals in size 1", 1, {0x00000FFF, 0}, false};
    Malformed over{"7 literals in size 1", 1, {0x00003FFF, 0}, true};
    for (unsigned v = 1; v <= 6; ++v) {
      fits.image.push_back(v);
      over.image.push_back(v);
    }
    list.push_back(fits);
    list.push_back(over);
  }
  {
    Malformed fits{"22 literals in size 3", 3, {0xFFFFFFFF, 0x00000FFF}, false};
    Malformed over{"23 literals in size 3", 3, {0xFFFFFFFF, 0x00003FFF}, true};
    for (unsigned v = 1; v <= 22; ++v) {
      fits.image.push_back(v);
      over.image.push_back(v);
    }
    list.push_back(fits);
    list.push_back(over);
  }
  {
    // 6 literals and one index need 9 words
    Malformed over{"6 literals and 1 index in size 1", 1, {0x00002FFF, 0, 1, 2, 3, 4, 5, 6}, true};
    list.push_back(over);
    Malformed fits{"6 literals and 1 index in size 2", 2, {0x00002FFF, 0, 1, 2, 3, 4, 5, 6, 0}, false};
    list.push_back(fits);
  }
  list.push_back({"image of 3 words in size 3", 3, {0x00000003, 0, 0x55}, false});
  list.push_back({"dirty padding", 1, {0x00000003, 0, 0x55, 0xffffffff, 0x1234, 0, 0, 0x80000000}, false});
  return list;
}

Block image_block(const std::vector<uint32_t>& image) {
  Block block{};
  for (unsigned w = 0; w < image.size() && w < 32; ++w) set_word(block, w, image[w]);
  return block;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);

  uint64_t seed = 1;
  unsigned scale = 1;
  const char* log_path = nullptr;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+scale=", 7)) scale = unsigned(std::strtoul(argv[i] + 7, nullptr, 0));
    if (!std::strncmp(argv[i], "+failures=", 10)) log_path = argv[i] + 10;
  }
  if (log_path) failure_log = std::fopen(log_path, "w");

  Bench bench(context.get(), seed);
  Rng& rng = bench.rng();

  const Config no_pressure{"no back-pressure", 0, 0, 0, 0, 0, false, true};
  const Config isolated{"isolated decompressor", 0, 0, 0, 0, 0, true, true};
  const Config pressure{"back-pressure", 30, 35, 30, 30, 35, false, false};
  const Config heavy{"heavy back-pressure", 70, 80, 60, 70, 85, false, false};
  const Config held{"held output", 0, 90, 0, 0, 0, false, false};

  auto run_phase = [&](const Config& config, const char* title) {
    const unsigned before_pass = passed, before_fail = failed;
    const bool finished = bench.run(config);
    std::printf("codec: %-44s %6u passed, %u failed%s (cycle %llu)\n", title, passed - before_pass,
                failed - before_fail, finished ? "" : ", stopped", (unsigned long long)bench.cycle());
    std::fflush(stdout);
    bench.reset();
  };

  // Queue generated images of every fault class
  auto add_images = [&](unsigned count) {
    for (unsigned n = 0; n < count; ++n) {
      const Fault fault = static_cast<Fault>(n % static_cast<unsigned>(Fault::kCount));
      const Image image = make_image(fault, rng, n % 3 == 0);
      bench.add_command(image.size, image.bytes, fault != Fault::kNone, image.expected,
                        std::string("generated image, fault ") + fault_name(fault));
    }
  };
  auto add_raw = [&](unsigned count) {
    for (unsigned n = 0; n < count; ++n) {
      Block block{};
      for (auto& byte : block) byte = uint8_t(rng());
      bench.add_command(4, block, false, block, "raw pass-through");
    }
  };
  auto add_random_blocks = [&](unsigned count) {
    for (unsigned n = 0; n < count; ++n) {
      const Kind kind = static_cast<Kind>(rng() % static_cast<unsigned>(Kind::kCount));
      bench.add_block(make_block(kind, rng), std::string("random ") + kind_name(kind) + " block");
    }
  };

  bench.reset();

  // Directed blocks and images
  for (const auto& [name, block] : directed_blocks(rng)) bench.add_block(block, name);
  for (const Malformed& image : directed_images())
    for (int sector = 0; sector < 2; ++sector)
      bench.add_command(image.size, image_block(image.image), image.error,
                        zf::codec::decompress(image.size, image_block(image.image).data()).block,
                        "directed image, " + image.name, sector);
  run_phase(no_pressure, "directed, no back-pressure");
  for (const auto& [name, block] : directed_blocks(rng)) bench.add_block(block, name);
  for (const Malformed& image : directed_images())
    bench.add_command(image.size, image_block(image.image), image.error,
                      zf::codec::decompress(image.size, image_block(image.image).data()).block,
                      "directed image, " + image.name);
  run_phase(pressure, "directed, back-pressure");

  // Random blocks on fixed seeds
  add_random_blocks(1500 * scale);
  run_phase(no_pressure, "random blocks, no back-pressure");
  add_random_blocks(1500 * scale);
  add_images(500 * scale);
  add_raw(100 * scale);
  run_phase(pressure, "random blocks and images, back-pressure");
  add_random_blocks(500 * scale);
  add_images(300 * scale);
  run_phase(heavy, "random blocks and images, heavy back-pressure");

  // Stream blocks back to back into a mostly held output, so that every stage stalls full
  add_random_blocks(300 * scale);
  run_phase(held, "random blocks, output held");

  // Require every size to have been exercised
  std::printf("codec: compressed blocks of size 0..4:");
  for (unsigned size = 0; size < 5; ++size) {
    std::printf(" %u", bench.blocks_of_size(size));
    if (bench.blocks_of_size(size) < 200 * scale) {
      report("too few blocks of size " + std::to_string(size));
    } else {
      pass();
    }
  }
  std::printf("\n");

  // Decompressor latency, one block at a time
  add_images(400 * scale);
  add_raw(50 * scale);
  for (unsigned n = 0; n < 20; ++n) bench.add_command(0, Block{}, false, Block{}, "size 0");
  run_phase(isolated, "images one at a time, latency");

  // Round-trip harness with its bound checker
  const unsigned errors_before = unsigned(context->errorCount());
  bench.run_cycles(40000ull * scale);
  const unsigned roundtrips = bench.roundtrips();
  const unsigned assertion_errors = unsigned(context->errorCount()) - errors_before;
  if (roundtrips < 500 * scale) {
    report("round-trip harness finished only " + std::to_string(roundtrips) + " blocks");
  } else {
    pass();
  }
  std::printf("codec: round-trip harness: %u blocks\n", roundtrips);

  // Count assertion failures anywhere in the run
  const unsigned total_assertions = unsigned(context->errorCount());
  for (unsigned i = 0; i < total_assertions; ++i) ++failed;
  std::printf("codec: %u assertion failures (%u in the harness run)\n", total_assertions,
              assertion_errors);
  std::printf("codec: largest compressor latency %u cycles, decompressor %u cycles\n",
              bench.max_comp_latency(), bench.max_dec_latency());
  if (failure_log) std::fclose(failure_log);

  std::printf("codec: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
