// Back-door RAM access

#ifndef ZF_TOP_BACKDOOR_H
#define ZF_TOP_BACKDOOR_H

#include <cstdint>
#include <string>
#include <vector>

#include "verilated.h"

// The back door walks Verilator's scope table. A simulator build whose model
// has no symbol table sets ZF_TOP_BACKDOOR to 0, and its error cases then fail
// at once instead of planting errors.
#ifndef ZF_TOP_BACKDOOR
#if __has_include("verilated_syms.h")
#define ZF_TOP_BACKDOOR 1
#else
#define ZF_TOP_BACKDOOR 0
#endif
#endif

namespace zf::top {

// One logical RAM behind a wrapper: its macro tiles, or its flop array
class BackdoorRam {
 public:
  struct Tile {
    unsigned row = 0;
    unsigned col = 0;
    unsigned depth = 0;
    unsigned width = 0;
    unsigned element_bytes = 0;
    uint8_t* data = nullptr;
  };

  std::string name;
  std::vector<Tile> tiles;

  unsigned tile_depth() const { return tiles.front().depth; }
  unsigned tile_width() const { return tiles.front().width; }
  // Words and bits as the wrapper's user sees them
  uint64_t depth() const;
  unsigned width() const;
  bool get(uint64_t word, unsigned bit) const;
  void flip(uint64_t word, unsigned bit);
  // Bits [first + count - 1 : first] of a word, count up to 64
  uint64_t field(uint64_t word, unsigned first, unsigned count) const;

 private:
  const Tile* locate(uint64_t word, unsigned bit, uint64_t* address, unsigned* offset) const;
};

// Every wrapper RAM of the design, found through the scope table
class Backdoor {
 public:
  explicit Backdoor(VerilatedContext& context);

  const std::vector<BackdoorRam>& rams() const { return rams_; }
  // RAMs whose scope name contains every given part, in name order
  std::vector<BackdoorRam*> find(const std::vector<std::string>& parts);
  void print() const;

 private:
  std::vector<BackdoorRam> rams_;
};

// Check bits of the SECDED code of the RAM wrappers, stored above the data
// bits as {check, data}, for data words of up to 64 bits
unsigned secded_check_bits(unsigned data_bits);
uint64_t secded_check(uint64_t data, unsigned data_bits);

}  // namespace zf::top

#endif
