// Pointer words and the error log

#ifndef ZF_TOP_DAMAGE_H
#define ZF_TOP_DAMAGE_H

#include <cstdint>
#include <vector>

#include "zf_top_backdoor.h"
#include "zf_top_rig.h"

namespace zf::top {

// Bits of one coded segment pointer, data and check
unsigned pointer_code_bits();
// Whether one pointer of a pointer RAM word holds a valid code word
bool pointer_coded(const BackdoorRam& ram, uint64_t word, unsigned index);
uint64_t pointer_value(const BackdoorRam& ram, uint64_t word, unsigned index);
void print_pointers(const BackdoorRam& ram, uint64_t tag_id, const char* what);
// Flips two bits of one pointer's code word, so that it is uncorrectable
void damage_pointer(BackdoorRam& ram, uint64_t tag_id, unsigned index);

// The one RAM whose word at tag_id holds four coded pointers. Any other
// number of matches fails the test and prints every RAM.
BackdoorRam* pointer_ram(TestContext& context, Backdoor& backdoor, uint64_t tag_id);

// Empties the error log, printing every entry
std::vector<ErrlogEntry> pop_log(TopRig& rig);
// Empties the log quietly, clears the interrupts and the counters
void clear_reports(TopRig& rig);

// A back-door case with a raised error print limit, or a failure in a build
// without the back door's scope table
TestFunction backdoor_case(TestFunction function);

}  // namespace zf::top

#endif
