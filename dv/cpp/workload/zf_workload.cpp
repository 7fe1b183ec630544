// Target workload generators

#include "zf_workload.h"

#include <cmath>
#include <cstring>
#include <stdexcept>
#include <utility>

namespace zf::workload {

namespace {

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void put32(Block& block, unsigned word, uint32_t value) {
  for (unsigned b = 0; b < 4; ++b) block[4 * word + b] = uint8_t(value >> (8 * b));
}

void put64(Block& block, unsigned dword, uint64_t value) {
  for (unsigned b = 0; b < 8; ++b) block[8 * dword + b] = uint8_t(value >> (8 * b));
}

// Heap of the pointer structures: 1 GiB, so every pointer shares its upper word
constexpr uint64_t kHeapBase = 0x00007f3a00000000ull;
constexpr uint64_t kHeapSlots = uint64_t(1) << 27;

}  // namespace

Random::Random(uint64_t seed) {
  uint64_t state = seed;
  for (auto& word : state_) word = splitmix(state);
}

uint64_t Random::next() {
  uint64_t result = rotl(state_[1] * 5, 7) * 9;
  uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

uint64_t mix(uint64_t a, uint64_t b) {
  uint64_t state = a ^ rotl(b, 32) ^ 0x5a464c43ull;
  splitmix(state);
  state ^= b;
  return splitmix(state);
}

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::Zero:
      return "zero pages";
    case Kind::Integer:
      return "integer arrays";
    case Kind::Pointer:
      return "pointer structures";
    case Kind::Float:
      return "floats";
    case Kind::Random:
      return "random data";
  }
  return "?";
}

// Block contents

Block make_block(Kind kind, IntegerForm form, uint64_t seed, uint64_t block_addr,
                 uint64_t version) {
  Block block{};
  uint64_t page = block_addr / kPageBytes;
  uint64_t page_offset = block_addr % kPageBytes;
  Random random(mix(mix(seed, block_addr), version));

  switch (kind) {
    case Kind::Zero:
      break;

    case Kind::Integer:
      switch (form) {
        // 32-bit counts and flags from 0 to 15
        case IntegerForm::SmallRange:
          for (unsigned w = 0; w < 32; ++w) put32(block, w, uint32_t(random.below(16)));
          break;

        // 32-bit ascending indices with a per-page base and stride
        case IntegerForm::Ascending: {
          uint64_t page_hash = mix(mix(seed, page), version);
          uint32_t base = uint32_t(page_hash % (1u << 20));
          uint32_t stride = uint32_t(1 + (page_hash >> 32) % 4);
          uint32_t first = uint32_t(page_offset / 4);
          for (unsigned w = 0; w < 32; ++w) put32(block, w, base + stride * (first + w));
          break;
        }

        // 64-bit values below 2^20
        case IntegerForm::Wide:
          for (unsigned d = 0; d < 16; ++d) put64(block, d, random.below(1u << 20));
          break;
      }
      break;

    // 32-byte nodes: next, child (null one time in four), key below 2^24, value
    case Kind::Pointer:
      for (unsigned node = 0; node < 4; ++node) {
        put64(block, 4 * node + 0, kHeapBase + 8 * random.below(kHeapSlots));
        uint64_t child = kHeapBase + 8 * random.below(kHeapSlots);
        put64(block, 4 * node + 1, random.below(4) == 0 ? 0 : child);
        put64(block, 4 * node + 2, random.below(1u << 24));
        put64(block, 4 * node + 3, kHeapBase + 8 * random.below(kHeapSlots));
      }
      break;

    // Doubles of a smooth field, one page per row
    case Kind::Float: {
      double phase = double(mix(seed, page) % 1000) * (6.283185307179586 / 1000.0);
      for (unsigned d = 0; d < 16; ++d) {
        double x = double(page_offset / 8 + d);
        double y = double(page);
        double value = 300.0 + 20.0 * std::sin(0.02 * x + 0.001 * double(version) + phase) *
                                   std::cos(0.03 * y);
        uint64_t bits;
        std::memcpy(&bits, &value, sizeof bits);
        put64(block, d, bits);
      }
      break;
    }

    case Kind::Random:
      for (unsigned d = 0; d < 16; ++d) put64(block, d, random.next());
      break;
  }
  return block;
}

// Data map

DataMap::DataMap(uint64_t footprint_bytes, uint64_t seed) : footprint_(footprint_bytes), seed_(seed) {
  if (footprint_bytes % kPageBytes != 0) throw std::invalid_argument("footprint not in pages");
  uint64_t pages = footprint_bytes / kPageBytes;

  // Give each kind an equal share, the first kinds taking the remainder
  page_kind_.reserve(pages);
  for (unsigned k = 0; k < kKinds; ++k) {
    uint64_t count = pages / kKinds + (k < pages % kKinds ? 1 : 0);
    page_kind_.insert(page_kind_.end(), count, Kind(k));
  }

  // Shuffle the pages with the data seed
  Random random(seed);
  for (uint64_t i = pages - 1; i > 0; --i) std::swap(page_kind_[i], page_kind_[random.below(i + 1)]);

  // Give integer pages their form in turn
  page_form_.assign(pages, IntegerForm::SmallRange);
  unsigned rank = 0;
  for (uint64_t p = 0; p < pages; ++p) {
    if (page_kind_[p] == Kind::Integer) page_form_[p] = IntegerForm(rank++ % 3);
  }
}

unsigned DataMap::pages_of(Kind kind) const {
  unsigned count = 0;
  for (Kind k : page_kind_) count += k == kind;
  return count;
}

Block DataMap::block(uint64_t block_addr, uint64_t version) const {
  uint64_t page = block_addr / kPageBytes;
  return make_block(page_kind_[page], page_form_[page], seed_, block_addr, version);
}

// Write pass

Request WritePass::next() {
  Request request;
  request.write = true;
  request.addr = next_sector_ * 64;
  Block data = map_.block(request.addr & ~uint64_t(127), 0);
  std::memcpy(request.data.data(), data.data() + (request.addr & 64), 64);
  request.strobes = kFullStrobes;
  ++next_sector_;
  return request;
}

// Request stream

RequestStream::RequestStream(const DataMap& map, uint64_t seed, bool reads_only)
    : map_(map), random_(seed), reads_only_(reads_only) {}

Request RequestStream::next() {
  // Start a run: a stream of 16 sectors or 16 scattered sectors
  if (remaining_ == 0) {
    streaming_ = random_.below(2) == 0;
    if (streaming_) run_base_ = random_.below(map_.footprint() / kRunBytes) * kRunBytes;
    run_position_ = 0;
    remaining_ = kRunRequests;
  }

  Request request;
  if (streaming_) {
    request.addr = run_base_ + 64 * run_position_++;
  } else {
    request.addr = random_.below(map_.footprint() / 64) * 64;
  }
  --remaining_;

  // Give a write the next version of the block's own kind
  request.write = !reads_only_ && random_.below(kWriteOneIn) == 0;
  if (request.write) {
    Block data = map_.block(request.addr & ~uint64_t(127), ++version_);
    std::memcpy(request.data.data(), data.data() + (request.addr & 64), 64);
    request.strobes = kFullStrobes;
  }
  return request;
}

Request SkewedStream::next() {
  // Pick the region, then a uniform sector in it
  Request request;
  if (random_.below(kSkewColdOneIn) == 0) {
    request.addr = kSkewColdBase + random_.below(kSkewColdBytes / 64) * 64;
  } else if (random_.below(4) < kSkewCoreOutOf4) {
    request.addr = random_.below(kSkewCoreBytes / 64) * 64;
  } else {
    request.addr = random_.below(map_.footprint() / 64) * 64;
  }
  return request;
}

}  // namespace zf::workload
