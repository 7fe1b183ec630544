// Clock, reset and watchdog

#ifndef ZF_BENCH_H
#define ZF_BENCH_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "zf_errors.h"
#include "zf_pins.h"

namespace zf::harness {

// A testbench component. drive() sets its own outputs from its state only,
// observe() sees the settled pins of the cycle before the rising edge.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive() {}
  virtual void observe() {}
  virtual void on_reset() {}
};

// The design under test behind the pins
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void evaluate(SlicePins& pins) = 0;
  virtual void clock_edge() = 0;
};

// Stops a test in which requests wait and no response moves
class Watchdog {
 public:
  void set_limit(uint64_t cycles) { limit_ = cycles; }
  uint64_t limit() const { return limit_; }
  void set_outstanding(std::function<unsigned()> outstanding) {
    outstanding_ = std::move(outstanding);
  }
  // Returns false once the limit is passed
  bool update(const AxiPins& port);
  void restart() { idle_ = 0; }

 private:
  uint64_t limit_ = 5000;
  uint64_t idle_ = 0;
  std::function<unsigned()> outstanding_;
};

class Bench {
 public:
  explicit Bench(Errors& errors) : errors_(errors) { errors_.set_clock(&cycle_); }

  SlicePins pins;
  Watchdog watchdog;

  Errors& errors() { return errors_; }
  void attach(Agent& agent) { agents_.push_back(&agent); }
  void set_dut(Dut* dut) { dut_ = dut; }

  uint64_t cycle() const { return cycle_; }
  bool in_reset() const { return !pins.rst_n; }
  // Cycles since rst_n last rose (0 in the first cycle out of reset)
  uint64_t cycles_out_of_reset() const { return cycle_ - release_cycle_; }
  bool stopped() const { return stopped_; }
  void stop(const std::string& key, const std::string& why);

  void step();
  void run(uint64_t cycles);
  // Steps until done() holds; a limit or a stop fails the wait
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  // Holds rst_n low for the given cycles and releases it
  void reset(unsigned cycles = 8);
  void assert_reset();
  void release_reset();

 private:
  Errors& errors_;
  Dut* dut_ = nullptr;
  std::vector<Agent*> agents_;
  uint64_t cycle_ = 0;
  uint64_t release_cycle_ = 0;
  bool stopped_ = false;
};

}  // namespace zf::harness

#endif
