// Variant U DRAM decoder

#ifndef ZF_U_DECODER_H
#define ZF_U_DECODER_H

#include <cstdint>
#include <map>

#include "zf_codec.h"
#include "zf_dram.h"
#include "zf_errors.h"
#include "zf_flat_memory.h"

namespace zf::harness {

struct SmtEntry {
  uint64_t raw = 0;
  unsigned size = 0;
  unsigned capacity = 0;
  uint64_t run_base = 0;

  static uint64_t make(unsigned size, unsigned capacity, uint64_t run_base);
};

// Rebuilds covered memory from the SMT and the heap as the slice left them in
// DRAM, so it holds only after the SMT lines have been written back.
class UMemoryDecoder {
 public:
  UMemoryDecoder(const FlatMemory& dram, const ULayout& layout, Errors& errors)
      : dram_(dram), layout_(layout), errors_(errors) {}

  // Stored image must equal the codec's own image of the block
  void set_canonical_check(bool check) { canonical_ = check; }

  SmtEntry entry(uint64_t block_addr) const;
  // False, with an error reported, when the entry or the image is bad
  bool block(uint64_t block_addr, codec::Block& out);
  // Decodes every block of a range, checks runs for shared segments and compares
  // with expected; returns the number of bad blocks
  unsigned compare(const FlatMemory& expected, uint64_t base, uint64_t bytes);

  // Runs seen by earlier compares are kept, so every compare also checks the
  // run policy against them. Forget them when the SMT is cleared.
  void forget_runs() { runs_.clear(); }
  size_t blocks_with_runs() const { return runs_.size(); }

 private:
  struct RunLife {
    uint64_t base = 0;
    unsigned capacity = 0;
    unsigned runs = 0;
    unsigned segments = 0;
  };

  bool check_entry(uint64_t block_addr, const SmtEntry& entry);
  bool check_run_life(uint64_t block_addr, const SmtEntry& entry);

  const FlatMemory& dram_;
  ULayout layout_;
  Errors& errors_;
  bool canonical_ = true;
  std::map<uint64_t, uint64_t> segment_owner_;
  std::map<uint64_t, RunLife> runs_;
};

}  // namespace zf::harness

#endif
