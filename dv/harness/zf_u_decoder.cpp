// Variant U DRAM decoder

#include "zf_u_decoder.h"

#include <algorithm>
#include <cstring>

#include "zf_pins.h"
#include "zf_slice_regs.h"

namespace zf::harness {

namespace {

constexpr uint64_t kPageBytes = 4096;
constexpr uint64_t kReservedMask =
    ~(ZF_SMT_SIZE_MASK | ZF_SMT_CAPACITY_MASK | ZF_SMT_RUN_BASE_MASK);

}  // namespace

uint64_t SmtEntry::make(unsigned size, unsigned capacity, uint64_t run_base) {
  return (uint64_t(size) << ZF_SMT_SIZE_SHIFT) | (uint64_t(capacity) << ZF_SMT_CAPACITY_SHIFT) |
         ((run_base << ZF_SMT_RUN_BASE_SHIFT) & ZF_SMT_RUN_BASE_MASK);
}

SmtEntry UMemoryDecoder::entry(uint64_t block_addr) const {
  SmtEntry entry;
  entry.raw = dram_.read_u64(layout_.smt_entry(block_addr));
  entry.size = unsigned(entry.raw & ZF_SMT_SIZE_MASK) >> ZF_SMT_SIZE_SHIFT;
  entry.capacity = unsigned((entry.raw & ZF_SMT_CAPACITY_MASK) >> ZF_SMT_CAPACITY_SHIFT);
  entry.run_base = (entry.raw & ZF_SMT_RUN_BASE_MASK) >> ZF_SMT_RUN_BASE_SHIFT;
  return entry;
}

bool UMemoryDecoder::check_entry(uint64_t block_addr, const SmtEntry& entry) {
  const std::string where = strf("block 0x%012llx entry 0x%016llx",
                                 static_cast<unsigned long long>(block_addr),
                                 static_cast<unsigned long long>(entry.raw));
  if (entry.raw & kReservedMask) {
    errors_.fail("u_dec.entry", where + ": reserved bits set");
    return false;
  }
  if (entry.size > 4 || entry.capacity > 4 || entry.size > entry.capacity ||
      (entry.capacity == 0 && entry.run_base != 0)) {
    errors_.fail("u_dec.entry", where + ": size, capacity and run do not agree");
    return false;
  }
  if (!entry.capacity) return true;

  // Run inside the heap and inside one page
  const uint64_t run = layout_.heap_base + uint64_t(kBeatBytes) * entry.run_base;
  const uint64_t run_bytes = uint64_t(kBeatBytes) * entry.capacity;
  if (run + run_bytes > layout_.heap_limit) {
    errors_.fail("u_dec.run_heap", where + ": run beyond HEAP_LIMIT");
    return false;
  }
  if (run % kPageBytes + run_bytes > kPageBytes) {
    errors_.fail("u_dec.run_4k", where + ": run crosses a 4 KiB boundary");
    return false;
  }
  return true;
}

bool UMemoryDecoder::block(uint64_t block_addr, codec::Block& out) {
  const SmtEntry found = entry(block_addr);
  out.fill(0);
  if (!check_entry(block_addr, found)) return false;
  if (found.size == 0) return true;

  // Decode the stored segments
  uint8_t stored[kBlockBytes] = {};
  const uint64_t run = layout_.heap_base + uint64_t(kBeatBytes) * found.run_base;
  dram_.read_bytes(run, stored, kBeatBytes * found.size);
  const codec::Decoded decoded = codec::decompress(found.size, stored);
  if (decoded.error) {
    errors_.fail("u_dec.format", strf("block 0x%012llx size %u: format error in the image",
                                      static_cast<unsigned long long>(block_addr), found.size));
    return false;
  }
  out = decoded.block;

  // The encoder has no freedom, so the stored form must be the codec's
  if (canonical_) {
    const codec::Encoded encoded = codec::compress(out);
    if (encoded.size != found.size ||
        std::memcmp(encoded.bytes.data(), stored, kBeatBytes * found.size) != 0) {
      errors_.fail("u_dec.non_canonical",
                   strf("block 0x%012llx stored with size %u, the codec gives size %u",
                        static_cast<unsigned long long>(block_addr), found.size, encoded.size));
      return false;
    }
  }
  return true;
}

bool UMemoryDecoder::check_run_life(uint64_t block_addr, const SmtEntry& entry) {
  auto found = runs_.find(block_addr);
  if (found == runs_.end()) {
    if (entry.capacity) runs_[block_addr] = RunLife{entry.run_base, entry.capacity, 1, entry.capacity};
    return true;
  }
  RunLife& life = found->second;
  const std::string where =
      strf("block 0x%012llx: run %llu of capacity %u, earlier run %llu of capacity %u",
           static_cast<unsigned long long>(block_addr),
           static_cast<unsigned long long>(entry.run_base), entry.capacity,
           static_cast<unsigned long long>(life.base), life.capacity);
  if (entry.capacity == life.capacity && entry.run_base == life.base) return true;

  // Only growth into a capacity-4 run may replace a run, and a block keeps its run down to size 0
  if (!entry.capacity) {
    errors_.fail("u_dec.run_policy", where + ": run dropped");
    return false;
  }
  if (life.capacity == 4 || entry.capacity != 4) {
    errors_.fail("u_dec.run_policy", where + ": run replaced other than by growth to capacity 4");
    return false;
  }
  life.base = entry.run_base;
  life.capacity = entry.capacity;
  life.segments += entry.capacity;
  if (++life.runs > 2 || life.segments > 7) {
    errors_.fail("u_dec.run_policy",
                 strf("%s: %u runs and %u segments in the block's life", where.c_str(), life.runs,
                      life.segments));
    return false;
  }
  return true;
}

unsigned UMemoryDecoder::compare(const FlatMemory& expected, uint64_t base, uint64_t bytes) {
  unsigned bad = 0;
  segment_owner_.clear();
  const uint64_t first = base & ~uint64_t(kBlockBytes - 1);
  for (uint64_t addr = first; addr < base + bytes; addr += kBlockBytes) {
    codec::Block contents;
    bool good = block(addr, contents);

    // No segment in two runs
    const SmtEntry found = entry(addr);
    for (unsigned s = 0; good && s < found.capacity; ++s) {
      auto claim = segment_owner_.emplace(found.run_base + s, addr);
      if (!claim.second) {
        errors_.fail("u_dec.run_overlap",
                     strf("blocks 0x%012llx and 0x%012llx share heap segment %llu",
                          static_cast<unsigned long long>(claim.first->second),
                          static_cast<unsigned long long>(addr),
                          static_cast<unsigned long long>(found.run_base + s)));
        good = false;
      }
    }

    if (good) good = check_run_life(addr, found);

    // Known bytes of the expected memory
    if (good) {
      for (unsigned i = 0; i < kBlockBytes; ++i) {
        if (!expected.known(addr + i) || expected.read(addr + i) == contents[i]) continue;
        errors_.fail("u_dec.mismatch",
                     strf("block 0x%012llx byte %u: DRAM holds %02x, expected %02x",
                          static_cast<unsigned long long>(addr), i, contents[i],
                          expected.read(addr + i)));
        good = false;
        break;
      }
    }
    if (!good) ++bad;
  }
  return bad;
}

}  // namespace zf::harness
