// Top-level test rig

#ifndef ZF_TOP_RIG_H
#define ZF_TOP_RIG_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "Vzf_slice.h"
#include "verilated.h"
#include "zf_codec.h"
#include "zf_harness.h"
#include "zf_slice_regs.h"
#include "zf_verilated.h"

#ifndef ZF_TOP_VARIANT
#define ZF_TOP_VARIANT 0
#endif

#ifndef ZF_NUM_SETS
#define ZF_NUM_SETS 1024
#endif

namespace zf::top {

using namespace zf::harness;

constexpr bool kVariantU = ZF_TOP_VARIANT == 1;
constexpr unsigned kNumSets = ZF_NUM_SETS;
constexpr uint64_t kArrayBytes = uint64_t(kNumSets) * 16 * kBlockBytes;

// Test name with its variant, so both builds report distinct cases
std::string variant_name(const char* base);

// Variant U layout for a covered size: SMT, stacks and a heap of twice the size
ULayout make_layout(uint64_t smt_size);

struct RigOptions {
  // Random gaps and ready on every channel of both ports
  bool backpressure = true;
  unsigned dram_min = 10;
  unsigned dram_max = 60;
  bool reorder = true;
  uint64_t smt_size = uint64_t(1) << 20;
  uint64_t watchdog = 5000;
  // Upper bound of the whole test in cycles
  uint64_t cycle_limit = 400000;
  bool comp_enable = true;
  // Seed of the random flop and RAM values at power-up, the case's seed if unset
  std::optional<uint64_t> power_up_seed;

  // Set-up in one expression, for example RigOptions().latency(100, 200).arrays(16)
  RigOptions& latency(unsigned min, unsigned max) {
    dram_min = min;
    dram_max = max;
    return *this;
  }
  RigOptions& steady() {
    backpressure = false;
    return *this;
  }
  RigOptions& arrays(uint64_t count) {
    smt_size = count * kArrayBytes;
    return *this;
  }
  RigOptions& limits(uint64_t cycles, uint64_t watchdog_cycles = 5000) {
    cycle_limit = cycles;
    watchdog = watchdog_cycles;
    return *this;
  }
  RigOptions& power_up(uint64_t seed) {
    power_up_seed = seed;
    return *this;
  }
};

// First-beat latency of every read, by ID in acceptance order
class ReadLatencyMeter : public Agent {
 public:
  explicit ReadLatencyMeter(Bench& bench) : bench_(bench) {}

  std::vector<uint64_t> latencies;
  void observe() override;
  void on_reset() override;

 private:
  Bench& bench_;
  std::array<std::deque<uint64_t>, kIdCount> accepted_{};
  bool in_burst_ = false;
};

// Downstream traffic seen at the pins: bytes, outstanding fills and the
// last write response of metadata traffic
class DownstreamMeter : public Agent {
 public:
  explicit DownstreamMeter(Bench& bench) : bench_(bench) {}

  uint64_t read_bytes = 0;
  uint64_t meta_read_bytes = 0;
  uint64_t meta_writes = 0;
  uint64_t last_meta_b = 0;
  unsigned reads_outstanding = 0;
  unsigned max_reads_outstanding = 0;
  // Read bytes by region in variant U: SMT lines, free-run stacks, the rest
  uint64_t smt_read_bytes = 0;
  uint64_t stack_read_bytes = 0;
  uint64_t data_read_bytes = 0;
  // Block data reads by burst length in beats (1 to 4; longer ones counted at 4)
  std::array<uint64_t, 5> data_reads_by_beats{};
  uint64_t write_bytes = 0;
  const ULayout* layout = nullptr;
  void clear() {
    read_bytes = meta_read_bytes = meta_writes = 0;
    smt_read_bytes = stack_read_bytes = data_read_bytes = write_bytes = 0;
    data_reads_by_beats.fill(0);
  }

  void observe() override;
  void on_reset() override { reads_outstanding = 0; }

 private:
  Bench& bench_;
  std::array<unsigned, kIdCount> beats_left_{};
};

// Calls a function on every observed cycle; it must live as long as the bench
class Watcher : public Agent {
 public:
  explicit Watcher(std::function<void()> watch, std::function<void()> reset = nullptr)
      : watch_(std::move(watch)), reset_(std::move(reset)) {}
  void observe() override { watch_(); }
  void on_reset() override {
    if (reset_) reset_();
  }

 private:
  std::function<void()> watch_;
  std::function<void()> reset_;
};

// Stops a test that runs past its cycle budget
class CycleLimit : public Agent {
 public:
  CycleLimit(Bench& bench, uint64_t limit) : bench_(bench), limit_(limit) {}
  void observe() override;

 private:
  Bench& bench_;
  uint64_t limit_;
};

// Verilated slice whose assertion failures and $finish fail the test
class CheckedSlice : public VerilatedSlice<Vzf_slice> {
 public:
  CheckedSlice(VerilatedContext& context, Vzf_slice& top, Errors& errors)
      : VerilatedSlice<Vzf_slice>(top), context_(context), errors_(errors) {}
  void clock_edge() override;

 private:
  VerilatedContext& context_;
  Errors& errors_;
};

// Counts of the activity probes bound into the macro models and clock gates
struct Activity {
  uint64_t macro_enables = 0;
  uint64_t gate_open_cycles = 0;
  uint64_t paused_cycles = 0;
};
Activity activity();

// Open cycles of each clock gate, indexed in the order the gates were named
const std::vector<uint64_t>& gate_open_counts();
std::string gate_name(size_t gate);

// The downstream port's response registers of variant U, whose gate opens to
// take the responses of transfers already on their way
bool downstream_response_gate(size_t gate);

// Steps the bench one cycle and tells whether BACKGROUND_PAUSED was set in it
bool paused_in_next_cycle(Bench& bench);

// Whole model state of the Verilated design, as bytes
std::vector<uint8_t> design_state(Vzf_slice& top);

// One slice with its environment
class TopRig {
 public:
  TopRig(TestContext& context, const RigOptions& options = {});
  ~TopRig();

  TestContext& context;
  RigOptions options;
  ULayout layout;
  std::unique_ptr<VerilatedContext> verilated;
  std::unique_ptr<Vzf_slice> top;
  std::unique_ptr<CheckedSlice> dut;
  std::unique_ptr<SliceEnv> env;
  std::unique_ptr<ReadLatencyMeter> latency;
  std::unique_ptr<DownstreamMeter> downstream;
  std::unique_ptr<CycleLimit> cycle_limit;
  // Variant U: keeps the runs seen at earlier checkpoints until a reset
  std::unique_ptr<UMemoryDecoder> decoder;
  std::unique_ptr<Watcher> decoder_reset;

  Bench& bench() { return env->bench; }
  SliceRegs& regs() { return env->regs; }
  UpstreamMaster& master() { return env->master; }
  DramModel& dram() { return env->dram; }
  FlatMemory& expected() { return env->expected; }
  bool ok() const { return env->bench.stopped() == false && context.errors.count() == 0; }

  // Reset and the enable sequence
  bool start(bool comp_enable = true);
  // Enable sequence alone, after a reset that the case drove
  bool enable(bool comp_enable = true);
  // Runs until every request is answered
  bool drain(uint64_t limit = 200000);
  // Pushes one request and waits for its response
  bool run_one(const UpRequest& request, uint64_t limit = 20000);
  void finish();
  uint32_t counter(uint16_t offset) { return regs().read(offset); }
  // Polls a counter until it reaches a value
  bool wait_counter(uint16_t offset, uint32_t value, uint64_t limit);
  // Runs until background work has settled (BACKGROUND_PAUSED)
  bool settle(uint64_t limit = 20000);
  // Starts a maintenance operation and waits for MAINT_BUSY to fall
  bool maintain(unsigned op, bool whole, uint64_t block_addr, uint64_t limit = 200000);
  // Polls STATUS until MAINT_BUSY falls
  bool wait_maint_idle(uint64_t limit);
  // Queues a full-sector write to sector 0 of each block of a run, IDs below a bound
  void push_sector_writes(Random& random, uint64_t base, uint64_t blocks, unsigned ids);
  // Queues both sectors of blocks that compress to one segment, one ID per block
  void push_compressible(uint64_t base, unsigned count);
  // Writes random data, which stays raw, to both sectors of every block and
  // cleans and invalidates the whole slice, so that later misses fill stored
  // blocks. Variant U moves no data for a block that was never written.
  bool store_raw_blocks(Random& random, const std::vector<uint64_t>& blocks, uint64_t limit);
  // Memory compared with the scoreboard, decoded through the SMT in variant U
  unsigned compare_memory(uint64_t base, uint64_t bytes);
  // Drain, whole-slice clean, then compare_memory; returns the bad blocks or bytes
  unsigned checkpoint(uint64_t base, uint64_t bytes, uint64_t limit = 2000000);
  // Known DRAM bytes of a block, as the next miss would read them (variant C)
  void expect_dram_copy(uint64_t block_addr);
};

// Request helpers
uint64_t block_in_set(uint64_t tag, unsigned set);
std::array<uint8_t, kSectorBytes> random_sector(Random& random);

// Block of a given codec size, drawn until the codec gives that size
codec::Block block_of_size(Random& random, unsigned size);
// Sector whose block compresses to one segment (every word equal)
std::array<uint8_t, kSectorBytes> one_segment_sector();
UpRequest write_full(uint8_t id, uint64_t addr, const std::array<uint8_t, kSectorBytes>& data);
UpRequest write_strobed(uint8_t id, uint64_t addr, const std::array<uint8_t, kSectorBytes>& data,
                        uint64_t strobe, uint8_t burst = kBurstIncr);

// Address of the SMT line that holds a block's entry (variant U)
uint64_t smt_line_address(const ULayout& layout, uint64_t block_addr);

// Requests to one block fail while the flag is set: reads get SLVERR on every
// beat, writes get SLVERR and are not performed. Both references must live
// as long as the rig, or until the hook is cleared.
void fail_block_while(TopRig& rig, const uint64_t& block_addr, const bool& failing);

// Pool movements reported by the pool probes since the start, by kind
constexpr unsigned kPoolMoveTickDemote = 2;
std::array<uint64_t, 8> pool_move_counts();

// Figure line of a target test
void print_figure(const char* name, double value, const char* target);

// Test groups
void register_basic_tests(TestRegistry& registry);
void register_random_tests(TestRegistry& registry);
void register_maint_tests(TestRegistry& registry);
void register_ordering_tests(TestRegistry& registry);
void register_corner_tests(TestRegistry& registry);
void register_target_tests(TestRegistry& registry);
void register_mem_store_tests(TestRegistry& registry);
void register_lockstep_tests(TestRegistry& registry);
void register_review_tests(TestRegistry& registry);
void register_bandwidth_tests(TestRegistry& registry);
void register_error_tests(TestRegistry& registry);
void register_rule_tests(TestRegistry& registry);
void register_fault_tests(TestRegistry& registry);
void register_rate_tests(TestRegistry& registry);
void register_store_answer_tests(TestRegistry& registry);
void register_fill_tests(TestRegistry& registry);
void register_store_edge_tests(TestRegistry& registry);
void register_store_cut_tests(TestRegistry& registry);
void register_reclaim_tests(TestRegistry& registry);
void register_count_tests(TestRegistry& registry);
void register_idle_install_tests(TestRegistry& registry);
void register_hit_latency_tests(TestRegistry& registry);
void register_port_path_tests(TestRegistry& registry);
void register_down_order_tests(TestRegistry& registry);
void register_error_count_tests(TestRegistry& registry);
void register_error_path_tests(TestRegistry& registry);
void register_pointer_drop_tests(TestRegistry& registry);
void register_idle_after_tests(TestRegistry& registry);
void register_idle_dirty_tests(TestRegistry& registry);
void register_idle_background_tests(TestRegistry& registry);
void register_idle_write_tests(TestRegistry& registry);
void register_idle_unheld_tests(TestRegistry& registry);
void register_idle_stream_tests(TestRegistry& registry);

}  // namespace zf::top

#endif
