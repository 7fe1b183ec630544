// Top-level tests of the slice

#include <cstdio>

#include "zf_top_rig.h"

namespace zf::top {
void register_probe_tests(TestRegistry& registry);
}

int main(int argc, char** argv) {
  // Line buffering, so that a case stopped by its wall-clock limit still
  // leaves every line it printed, its figures among them
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  zf::harness::TestRegistry registry;
  zf::top::register_basic_tests(registry);
  zf::top::register_random_tests(registry);
  zf::top::register_maint_tests(registry);
  zf::top::register_ordering_tests(registry);
  zf::top::register_corner_tests(registry);
  zf::top::register_target_tests(registry);
  zf::top::register_mem_store_tests(registry);
  zf::top::register_lockstep_tests(registry);
  zf::top::register_review_tests(registry);
  zf::top::register_bandwidth_tests(registry);
  zf::top::register_error_tests(registry);
  zf::top::register_rule_tests(registry);
  zf::top::register_fault_tests(registry);
  zf::top::register_rate_tests(registry);
  zf::top::register_store_answer_tests(registry);
  zf::top::register_fill_tests(registry);
  zf::top::register_store_edge_tests(registry);
  zf::top::register_store_cut_tests(registry);
  zf::top::register_reclaim_tests(registry);
  zf::top::register_count_tests(registry);
  zf::top::register_error_count_tests(registry);
  zf::top::register_error_path_tests(registry);
  zf::top::register_pointer_drop_tests(registry);
  zf::top::register_probe_tests(registry);
  zf::top::register_idle_install_tests(registry);
  zf::top::register_hit_latency_tests(registry);
  zf::top::register_port_path_tests(registry);
  zf::top::register_down_order_tests(registry);
  zf::top::register_idle_after_tests(registry);
  zf::top::register_idle_dirty_tests(registry);
  zf::top::register_idle_background_tests(registry);
  zf::top::register_idle_write_tests(registry);
  zf::top::register_idle_unheld_tests(registry);
  zf::top::register_idle_stream_tests(registry);
  return registry.run(zf::top::kVariantU ? "top_u" : "top_c", argc, argv);
}
