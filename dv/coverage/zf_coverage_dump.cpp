// Coverage dump at the end of simulation

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Every model instance writes its own file from its final block, because a
// test can build several models and each one's counters go with it. The
// files are merged after the run. Without ZF_COVERAGE_DIR nothing is
// written, so that a case run by hand leaves no files behind; the report
// fails every case whose log does not name its file.
extern "C" void zf_coverage_write() {
  static unsigned written = 0;
  const char* folder = std::getenv("ZF_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string path = folder;
  path += "/coverage_" + std::to_string(getpid()) + "_" + std::to_string(written++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path.c_str());
  std::printf("  coverage written to %s\n", path.c_str());
}
