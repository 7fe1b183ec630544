// Error cases left out of the simulator build

#include "zf_top_rig.h"

namespace zf::top {

// The simulator's model has no symbol table for the back-door RAM access, so
// its build leaves the error-injection cases out
void register_error_tests(TestRegistry&) {}

}  // namespace zf::top
