// Segment allocator

#ifndef ZF_SEGMENT_ALLOC_H
#define ZF_SEGMENT_ALLOC_H

#include <array>
#include <cstdint>
#include <vector>

#include "zf_model_types.h"

namespace zf::model {

// Per-bank free stacks of segment pointers {row, bank[3:0]}
class SegmentAllocator {
 public:
  explicit SegmentAllocator(uint32_t num_segments);

  void reset();
  uint32_t free_count() const { return free_count_; }
  uint32_t num_segments() const { return num_segments_; }

  // Take count segments, all or none
  bool take(unsigned count, std::array<uint32_t, kRawSize>& pointers);
  void release(uint32_t pointer);

  bool is_free(uint32_t pointer) const { return free_flag_[pointer] != 0; }
  uint32_t allocated_in_bank(unsigned bank) const { return allocated_[bank]; }

 private:
  uint32_t take_one();

  uint32_t num_segments_;
  uint32_t rows_;
  uint32_t free_count_ = 0;
  unsigned next_bank_ = 0;
  std::array<std::vector<uint32_t>, kDataBanks> stacks_;
  std::array<uint32_t, kDataBanks> allocated_{};
  std::vector<uint8_t> free_flag_;
};

}  // namespace zf::model

#endif
