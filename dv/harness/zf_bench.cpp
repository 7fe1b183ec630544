// Clock, reset and watchdog

#include "zf_bench.h"

namespace zf::harness {

bool Watchdog::update(const AxiPins& port) {
  const bool progress = port.r.fire() || port.b.fire() || (port.r.valid && !port.r.ready) ||
                        (port.b.valid && !port.b.ready);
  const bool waiting = outstanding_ && outstanding_() > 0;
  if (!limit_ || progress || !waiting) {
    idle_ = 0;
    return true;
  }
  return ++idle_ <= limit_;
}

void Bench::stop(const std::string& key, const std::string& why) {
  if (!stopped_) errors_.fail(key, why);
  stopped_ = true;
}

void Bench::step() {
  for (Agent* agent : agents_) agent->drive();
  if (dut_) dut_->evaluate(pins);
  for (Agent* agent : agents_) agent->observe();

  // Watch upstream progress outside reset
  if (pins.rst_n && !watchdog.update(pins.up))
    stop("watchdog.stall",
         strf("no upstream response for %llu cycles with requests outstanding",
              static_cast<unsigned long long>(watchdog.limit())));

  if (dut_) dut_->clock_edge();
  ++cycle_;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stopped_; ++i) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit,
                      const std::string& what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    if (stopped_) return false;
    step();
  }
  if (done()) return true;
  errors_.fail("bench.timeout", strf("%s not reached in %llu cycles", what.c_str(),
                                     static_cast<unsigned long long>(limit)));
  return false;
}

void Bench::assert_reset() {
  pins.rst_n = false;
  for (Agent* agent : agents_) agent->on_reset();
  watchdog.restart();
}

void Bench::release_reset() {
  pins.rst_n = true;
  release_cycle_ = cycle_;
}

void Bench::reset(unsigned cycles) {
  assert_reset();
  run(cycles);
  release_reset();
}

}  // namespace zf::harness
