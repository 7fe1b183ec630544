// Byte-granular flat memory

#include "zf_flat_memory.h"

#include "zf_pins.h"
#include "zf_random.h"

namespace zf::harness {

FlatMemory::Page& FlatMemory::page(uint64_t addr) {
  const uint64_t number = (addr & kAddrMask) / kPageBytes;
  auto& slot = pages_[number];
  if (!slot) {
    slot = std::make_unique<Page>();
    for (unsigned i = 0; i < kPageBytes; ++i) slot->data[i] = fill_byte(number * kPageBytes + i);
  }
  return *slot;
}

void FlatMemory::copy_from(const FlatMemory& other) {
  if (&other == this) return;
  fill_ = other.fill_;
  pages_.clear();
  for (const auto& entry : other.pages_)
    pages_[entry.first] = std::make_unique<Page>(*entry.second);
}

uint8_t FlatMemory::read(uint64_t addr) const {
  addr &= kAddrMask;
  auto it = pages_.find(addr / kPageBytes);
  return it == pages_.end() ? fill_byte(addr) : it->second->data[addr % kPageBytes];
}

bool FlatMemory::known(uint64_t addr) const {
  addr &= kAddrMask;
  auto it = pages_.find(addr / kPageBytes);
  return it == pages_.end() || !it->second->unknown[addr % kPageBytes];
}

void FlatMemory::write(uint64_t addr, uint8_t value) {
  Page& target = page(addr);
  target.data[addr % kPageBytes] = value;
  target.unknown[addr % kPageBytes] = false;
}

void FlatMemory::forget(uint64_t addr) { page(addr).unknown[addr % kPageBytes] = true; }

void FlatMemory::read_bytes(uint64_t addr, uint8_t* out, unsigned count) const {
  for (unsigned i = 0; i < count; ++i) out[i] = read(addr + i);
}

void FlatMemory::write_bytes(uint64_t addr, const uint8_t* data, unsigned count) {
  for (unsigned i = 0; i < count; ++i) write(addr + i, data[i]);
}

void FlatMemory::forget_bytes(uint64_t addr, unsigned count) {
  for (unsigned i = 0; i < count; ++i) forget(addr + i);
}

void FlatMemory::write_strobed(uint64_t addr, const uint8_t* data, unsigned count,
                               uint64_t strobe) {
  for (unsigned i = 0; i < count; ++i)
    if ((strobe >> i) & 1) write(addr + i, data[i]);
}

uint64_t FlatMemory::compare_known(const FlatMemory& other, uint64_t base, uint64_t bytes,
                                   uint64_t* first) const {
  uint64_t differ = 0;
  for (uint64_t addr = base; addr < base + bytes; ++addr) {
    if (!known(addr) || !other.known(addr) || read(addr) == other.read(addr)) continue;
    if (!differ && first) *first = addr;
    ++differ;
  }
  return differ;
}

uint64_t FlatMemory::read_u64(uint64_t addr) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; ++i) value |= uint64_t(read(addr + i)) << (8 * i);
  return value;
}

void FlatMemory::write_u64(uint64_t addr, uint64_t value) {
  for (unsigned i = 0; i < 8; ++i) write(addr + i, uint8_t(value >> (8 * i)));
}

FlatMemory::Fill hash_fill(uint64_t seed) {
  return [seed](uint64_t addr) { return uint8_t(mix64((addr >> 3) ^ (seed << 40)) >> (8 * (addr & 7))); };
}

}  // namespace zf::harness
