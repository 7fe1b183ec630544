// Test registry and runner

#include "zf_runner.h"

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <exception>

namespace zf::harness {

void TestContext::require(bool condition, const std::string& what) {
  if (!condition) errors.fail("test.require", what);
}

void TestRegistry::add(const std::string& name, TestFunction function, uint64_t seed) {
  entries_.push_back({name, std::move(function), seed});
}

void TestRegistry::add_long(const std::string& name, TestFunction function, uint64_t seed) {
  entries_.push_back({name, std::move(function), seed, true});
}

bool TestRegistry::run_one(const Entry& entry, uint64_t seed, bool verbose) {
  TestContext context;
  context.name = entry.name;
  context.seed = seed;
  context.verbose = verbose;
  const auto start = std::chrono::steady_clock::now();
  try {
    entry.function(context);
  } catch (const std::exception& error) {
    context.errors.fail("test.exception", error.what());
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  // Provoked faults must show their checker; nothing else may fail the test
  bool pass = true;
  if (context.must_fire.empty()) {
    pass = context.errors.count() == 0;
  } else {
    for (const std::string& key : context.must_fire) {
      if (context.errors.fired(key)) {
        std::printf("  checker %s fired: %s\n", key.c_str(),
                    context.errors.first_message(key).c_str());
      } else {
        std::printf("  checker %s did not fire\n", key.c_str());
        pass = false;
      }
    }
    for (const char* key : {"test.require", "test.exception"})
      if (context.errors.fired(key)) pass = false;
  }
  std::printf("%s %s (seed %llu, %.2f s)\n", pass ? "pass:" : "FAIL:", entry.name.c_str(),
              static_cast<unsigned long long>(seed), seconds);
  return pass;
}

int TestRegistry::run(const std::string& area, int argc, char** argv) {
  std::vector<std::string> selected;
  bool seed_given = false;
  bool verbose = false;
  uint64_t seed = 0;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) {
      std::string names = arg.substr(6);
      size_t from = 0;
      while (from <= names.size()) {
        const size_t comma = names.find(',', from);
        const std::string name = names.substr(from, comma - from);
        if (!name.empty()) selected.push_back(name);
        if (comma == std::string::npos) break;
        from = comma + 1;
      }
    } else if (arg.rfind("+seed=", 0) == 0) {
      seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
      seed_given = true;
    } else if (arg == "+verbose") {
      verbose = true;
    } else if (arg == "+list") {
      for (const Entry& entry : entries_) std::printf("%s\n", entry.name.c_str());
      return 0;
    }
  }

  // Selected tests in the order asked, or all but the long ones in registry order
  std::vector<const Entry*> plan;
  unsigned failed = 0;
  if (selected.empty()) {
    for (const Entry& entry : entries_)
      if (!entry.long_run) plan.push_back(&entry);
  }
  for (const std::string& name : selected) {
    const Entry* found = nullptr;
    for (const Entry& entry : entries_)
      if (entry.name == name) found = &entry;
    if (found) {
      plan.push_back(found);
    } else {
      std::printf("FAIL: %s (no such test)\n", name.c_str());
      ++failed;
    }
  }

  unsigned passed = 0;
  for (size_t i = 0; i < plan.size(); ++i) {
    std::printf("%s: [%zu/%zu] %s\n", area.c_str(), i + 1, plan.size(), plan[i]->name.c_str());
    std::fflush(stdout);
    if (run_one(*plan[i], seed_given ? seed : plan[i]->seed, verbose))
      ++passed;
    else
      ++failed;
    std::fflush(stdout);
  }
  std::printf("%s: %u passed, %u failed\n", area.c_str(), passed, failed);
  return failed ? 1 : 0;
}

}  // namespace zf::harness
