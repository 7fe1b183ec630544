// Top-level tests of the slice

#include "zf_top_rig.h"

int main(int argc, char** argv) {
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
  return registry.run(zf::top::kVariantU ? "top_u" : "top_c", argc, argv);
}
