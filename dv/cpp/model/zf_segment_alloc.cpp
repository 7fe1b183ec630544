// Segment allocator

#include "zf_segment_alloc.h"

#include <stdexcept>

namespace zf::model {

SegmentAllocator::SegmentAllocator(uint32_t num_segments)
    : num_segments_(num_segments), rows_(num_segments / kDataBanks) {
  if (num_segments == 0 || num_segments % kDataBanks != 0) {
    throw std::invalid_argument("segment count must be a multiple of 16");
  }
  reset();
}

void SegmentAllocator::reset() {
  // Fill each stack so that row 0 is popped first
  for (unsigned bank = 0; bank < kDataBanks; ++bank) {
    auto& stack = stacks_[bank];
    stack.clear();
    for (uint32_t row = rows_; row-- > 0;) stack.push_back(row * kDataBanks + bank);
    allocated_[bank] = 0;
  }
  free_flag_.assign(num_segments_, 1);
  free_count_ = num_segments_;
  next_bank_ = 0;
}

uint32_t SegmentAllocator::take_one() {
  // Prefer banks that already hold segments, round-robin
  for (unsigned i = 0; i < kDataBanks; ++i) {
    unsigned bank = (next_bank_ + i) % kDataBanks;
    if (allocated_[bank] != 0 && !stacks_[bank].empty()) {
      next_bank_ = (bank + 1) % kDataBanks;
      uint32_t pointer = stacks_[bank].back();
      stacks_[bank].pop_back();
      return pointer;
    }
  }

  // Open the lowest empty bank
  for (unsigned bank = 0; bank < kDataBanks; ++bank) {
    if (allocated_[bank] == 0 && !stacks_[bank].empty()) {
      next_bank_ = (bank + 1) % kDataBanks;
      uint32_t pointer = stacks_[bank].back();
      stacks_[bank].pop_back();
      return pointer;
    }
  }
  throw std::logic_error("segment allocator empty with a nonzero free count");
}

bool SegmentAllocator::take(unsigned count, std::array<uint32_t, kRawSize>& pointers) {
  if (count > kRawSize || count > free_count_) return false;
  for (unsigned i = 0; i < count; ++i) {
    uint32_t pointer = take_one();
    free_flag_[pointer] = 0;
    ++allocated_[pointer % kDataBanks];
    --free_count_;
    pointers[i] = pointer;
  }
  return true;
}

void SegmentAllocator::release(uint32_t pointer) {
  if (pointer >= num_segments_ || free_flag_[pointer]) {
    throw std::logic_error("segment released twice or out of range");
  }
  free_flag_[pointer] = 1;
  --allocated_[pointer % kDataBanks];
  ++free_count_;
  stacks_[pointer % kDataBanks].push_back(pointer);
}

}  // namespace zf::model
