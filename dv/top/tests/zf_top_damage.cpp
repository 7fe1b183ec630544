// Pointer words and the error log

#include "zf_top_damage.h"

#include <cstdio>

namespace zf::top {

namespace {

constexpr unsigned kSetBits = __builtin_ctz(kNumSets);
constexpr unsigned kPointerBits = kSetBits + 6;

}  // namespace

unsigned pointer_code_bits() { return kPointerBits + secded_check_bits(kPointerBits); }

bool pointer_coded(const BackdoorRam& ram, uint64_t word, unsigned index) {
  const unsigned code_bits = pointer_code_bits();
  const uint64_t data = ram.field(word, index * code_bits, kPointerBits);
  const uint64_t check = ram.field(word, index * code_bits + kPointerBits, code_bits - kPointerBits);
  return check == secded_check(data, kPointerBits);
}

uint64_t pointer_value(const BackdoorRam& ram, uint64_t word, unsigned index) {
  return ram.field(word, index * pointer_code_bits(), kPointerBits);
}

void print_pointers(const BackdoorRam& ram, uint64_t tag_id, const char* what) {
  std::printf("  pointers of %s in %s word %llu:", what, ram.name.c_str(),
              static_cast<unsigned long long>(tag_id));
  for (unsigned k = 0; k < 4; ++k)
    std::printf(" %llu", static_cast<unsigned long long>(pointer_value(ram, tag_id, k)));
  std::printf("\n");
}

void damage_pointer(BackdoorRam& ram, uint64_t tag_id, unsigned index) {
  const unsigned first = index * pointer_code_bits();
  ram.flip(tag_id, first + 1);
  ram.flip(tag_id, first + 4);
  std::printf("  double error planted in pointer %u of word %llu\n", index,
              static_cast<unsigned long long>(tag_id));
}

BackdoorRam* pointer_ram(TestContext& context, Backdoor& backdoor, uint64_t tag_id) {
  const unsigned code_bits = pointer_code_bits();
  std::vector<BackdoorRam*> found;
  for (BackdoorRam* ram : backdoor.find({})) {
    // Macro tiles can pad the word by a few bits above the four pointers
    if (ram->depth() != 32 * uint64_t(kNumSets) || ram->width() < 4 * code_bits ||
        ram->width() >= 4 * code_bits + 8)
      continue;
    bool coded = true;
    for (unsigned k = 0; k < 4; ++k) coded = coded && pointer_coded(*ram, tag_id, k);
    if (coded) found.push_back(ram);
  }
  if (found.size() != 1) {
    std::printf("  %zu pointer RAMs match word %llu\n", found.size(),
                static_cast<unsigned long long>(tag_id));
    backdoor.print();
  }
  context.require(found.size() == 1, strf("the pointer RAM word %llu found once (%zu)",
                                          static_cast<unsigned long long>(tag_id), found.size()));
  return found.size() == 1 ? found.front() : nullptr;
}

std::vector<ErrlogEntry> pop_log(TopRig& rig) {
  std::vector<ErrlogEntry> entries;
  ErrlogEntry entry;
  while (rig.regs().pop_errlog(&entry)) {
    std::printf("  logged: kind %u, source %u, address 0x%llx, detail %u\n", entry.kind,
                entry.source, static_cast<unsigned long long>(entry.addr), entry.detail);
    entries.push_back(entry);
  }
  return entries;
}

void clear_reports(TopRig& rig) {
  ErrlogEntry entry;
  while (rig.regs().pop_errlog(&entry)) {
  }
  rig.regs().clear_irq(ZF_IRQ_ALL_MASK);
  rig.regs().clear_counters();
}

TestFunction backdoor_case(TestFunction function) {
  // Print more errors than usual, because the design's own checkers can
  // use up the first eight before the case's checks are reached
  if (ZF_TOP_BACKDOOR)
    return [function](TestContext& context) {
      context.errors.set_print_limit(40);
      function(context);
    };

  // Fail rather than skip when the build has no scope table for the back door
  return [](TestContext& context) {
    context.errors.fail("top.backdoor", "this build has no scope table for the back door");
  };
}

}  // namespace zf::top
