// Test registry and runner

#ifndef ZF_RUNNER_H
#define ZF_RUNNER_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "zf_errors.h"

namespace zf::harness {

// What one test sees. Checkers report into errors; a test that provokes a
// fault names the checker keys that must fire.
struct TestContext {
  std::string name;
  uint64_t seed = 1;
  bool verbose = false;
  Errors errors;
  std::vector<std::string> must_fire;

  void expect_fire(const std::string& key) { must_fire.push_back(key); }
  // A condition of the test itself, never excused by expect_fire
  void require(bool condition, const std::string& what);
};

using TestFunction = std::function<void(TestContext&)>;

class TestRegistry {
 public:
  void add(const std::string& name, TestFunction function, uint64_t seed = 1);
  // A long measurement runs only when named with +test
  void add_long(const std::string& name, TestFunction function, uint64_t seed = 1);
  // Arguments: +test=NAME[,NAME...] (repeatable), +seed=N, +list, +verbose.
  // Prints FAIL: <name> per failed test and "<area>: N passed, M failed";
  // returns the exit code.
  int run(const std::string& area, int argc, char** argv);

 private:
  struct Entry {
    std::string name;
    TestFunction function;
    uint64_t seed;
    bool long_run = false;
  };
  bool run_one(const Entry& entry, uint64_t seed, bool verbose);

  std::vector<Entry> entries_;
};

}  // namespace zf::harness

#endif
