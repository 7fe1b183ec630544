// Byte-granular flat memory

#ifndef ZF_FLAT_MEMORY_H
#define ZF_FLAT_MEMORY_H

#include <array>
#include <bitset>
#include <cstdint>
#include <functional>
#include <memory>
#include <unordered_map>

namespace zf::harness {

// Sparse 48-bit byte memory. Untouched bytes read from the fill function; a
// byte can be marked unknown when its value is undefined by the interface.
class FlatMemory {
 public:
  using Fill = std::function<uint8_t(uint64_t)>;

  explicit FlatMemory(Fill fill = nullptr) : fill_(std::move(fill)) {}

  void set_fill(Fill fill) {
    pages_.clear();
    fill_ = std::move(fill);
  }
  void clear() { pages_.clear(); }
  // Takes the other memory's fill, pages and unknown marks
  void copy_from(const FlatMemory& other);

  uint8_t read(uint64_t addr) const;
  bool known(uint64_t addr) const;
  void write(uint64_t addr, uint8_t value);
  void forget(uint64_t addr);

  void read_bytes(uint64_t addr, uint8_t* out, unsigned count) const;
  void write_bytes(uint64_t addr, const uint8_t* data, unsigned count);
  void forget_bytes(uint64_t addr, unsigned count);
  // Byte k of data written where bit k of strobe is set
  void write_strobed(uint64_t addr, const uint8_t* data, unsigned count, uint64_t strobe);
  // Bytes of a range known in both memories that differ; the first goes to *first
  uint64_t compare_known(const FlatMemory& other, uint64_t base, uint64_t bytes,
                         uint64_t* first = nullptr) const;
  uint64_t read_u64(uint64_t addr) const;
  void write_u64(uint64_t addr, uint64_t value);

  // Pages written so far, for comparisons
  template <class Visit>
  void for_each_page(Visit visit) const {
    for (const auto& entry : pages_) visit(entry.first * kPageBytes);
  }

  static constexpr unsigned kPageBytes = 4096;

 private:
  struct Page {
    std::array<uint8_t, kPageBytes> data;
    std::bitset<kPageBytes> unknown;
  };

  uint8_t fill_byte(uint64_t addr) const { return fill_ ? fill_(addr) : 0; }
  Page& page(uint64_t addr);

  Fill fill_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

// Address-hashed contents, so every byte of a region has a distinct value
FlatMemory::Fill hash_fill(uint64_t seed);

}  // namespace zf::harness

#endif
