// Back-door RAM access

#include "zf_top_backdoor.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>

#if ZF_TOP_BACKDOOR
#include "verilated_syms.h"
#endif

namespace zf::top {

namespace {

// Index of a generate loop in a scope name ("g_row[3]" gives 3), 0 if absent
unsigned loop_index(const std::string& scope, const std::string& loop) {
  const size_t at = scope.rfind(loop + "[");
  if (at == std::string::npos) return 0;
  return unsigned(std::strtoul(scope.c_str() + at + loop.size() + 1, nullptr, 10));
}

#if ZF_TOP_BACKDOOR
unsigned element_bytes(const VerilatedVar& var, unsigned width) {
  switch (var.vltype()) {
    case VLVT_UINT8: return 1;
    case VLVT_UINT16: return 2;
    case VLVT_UINT32: return 4;
    case VLVT_UINT64: return 8;
    case VLVT_WDATA: return 4 * ((width + 31) / 32);
    default: return 0;
  }
}

#endif

}  // namespace

uint64_t BackdoorRam::depth() const {
  unsigned rows = 0;
  for (const Tile& tile : tiles) rows = std::max(rows, tile.row + 1);
  return uint64_t(rows) * tile_depth();
}

unsigned BackdoorRam::width() const {
  unsigned cols = 0;
  for (const Tile& tile : tiles) cols = std::max(cols, tile.col + 1);
  return cols * tile_width();
}

const BackdoorRam::Tile* BackdoorRam::locate(uint64_t word, unsigned bit, uint64_t* address,
                                             unsigned* offset) const {
  const unsigned row = unsigned(word / tile_depth());
  const unsigned col = bit / tile_width();
  *address = word % tile_depth();
  *offset = bit % tile_width();
  for (const Tile& tile : tiles)
    if (tile.row == row && tile.col == col) return &tile;
  return nullptr;
}

bool BackdoorRam::get(uint64_t word, unsigned bit) const {
  uint64_t address;
  unsigned offset;
  const Tile* tile = locate(word, bit, &address, &offset);
  if (!tile) return false;
  const uint8_t* element = tile->data + address * tile->element_bytes;
  return (element[offset / 8] >> (offset % 8)) & 1;
}

void BackdoorRam::flip(uint64_t word, unsigned bit) {
  uint64_t address;
  unsigned offset;
  const Tile* tile = locate(word, bit, &address, &offset);
  if (!tile) return;
  uint8_t* element = tile->data + address * tile->element_bytes;
  element[offset / 8] ^= uint8_t(1u << (offset % 8));
}

uint64_t BackdoorRam::field(uint64_t word, unsigned first, unsigned count) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= uint64_t(get(word, first + i)) << i;
  return value;
}

#if ZF_TOP_BACKDOOR
Backdoor::Backdoor(VerilatedContext& context) {
  // Group the arrays by the scope of their wrapper. A macro tile sits below
  // the wrapper's g_macros block, a flop RAM in its g_flops block.
  std::map<std::string, BackdoorRam> found;
  const VerilatedScopeNameMap* scopes = context.scopeNameMap();
  if (!scopes) return;
  for (const auto& [scope_name, scope] : *scopes) {
    const VerilatedVarNameMap* vars = scope->varsp();
    if (!vars) continue;
    const auto entry = vars->find("mem");
    if (entry == vars->end()) continue;
    const VerilatedVar& var = entry->second;
    if (var.udims() != 1) continue;
    const std::string scope_text = scope_name;
    size_t cut = scope_text.find(".g_macros");
    if (cut == std::string::npos) cut = scope_text.find(".g_flops");
    const std::string wrapper = scope_text.substr(0, cut);

    BackdoorRam::Tile tile;
    tile.width = unsigned(std::abs(var.left(0) - var.right(0)) + 1);
    tile.depth = unsigned(std::abs(var.left(1) - var.right(1)) + 1);
    tile.element_bytes = element_bytes(var, tile.width);
    tile.data = static_cast<uint8_t*>(var.datap());
    if (!tile.element_bytes || !tile.data) continue;
    tile.row = loop_index(scope_text, "g_row");
    tile.col = loop_index(scope_text, "g_col");
    BackdoorRam& ram = found[wrapper];
    ram.name = wrapper;
    ram.tiles.push_back(tile);
  }
  for (auto& [name, ram] : found) rams_.push_back(std::move(ram));
}
#else
Backdoor::Backdoor(VerilatedContext&) {}
#endif

std::vector<BackdoorRam*> Backdoor::find(const std::vector<std::string>& parts) {
  std::vector<BackdoorRam*> matches;
  for (BackdoorRam& ram : rams_) {
    bool all = true;
    for (const std::string& part : parts) all = all && ram.name.find(part) != std::string::npos;
    if (all) matches.push_back(&ram);
  }
  return matches;
}

void Backdoor::print() const {
  for (const BackdoorRam& ram : rams_)
    std::printf("  back door: %s, %llu x %u in %zu tiles\n", ram.name.c_str(),
                static_cast<unsigned long long>(ram.depth()), ram.width(), ram.tiles.size());
}

unsigned secded_check_bits(unsigned data_bits) {
  unsigned check = 2;
  while ((1u << (check - 1)) - check < data_bits) ++check;
  return check;
}

// Hsiao columns, lightest odd weights first. A weight used up whole is taken
// in order, and from the last, partial weight each pick takes the free column
// whose rows carry the fewest ones so far.
uint64_t secded_check(uint64_t data, unsigned data_bits) {
  const unsigned check_bits = secded_check_bits(data_bits);
  std::vector<unsigned> columns;
  std::vector<bool> taken(1u << check_bits, false);
  std::vector<unsigned> row_load(check_bits, 0);
  for (unsigned weight = 3; weight <= check_bits && columns.size() < data_bits; weight += 2) {
    std::vector<unsigned> group;
    for (unsigned value = 0; value < (1u << check_bits); ++value)
      if (unsigned(__builtin_popcount(value)) == weight) group.push_back(value);
    if (data_bits - columns.size() >= group.size()) {
      columns.insert(columns.end(), group.begin(), group.end());
      continue;
    }
    while (columns.size() < data_bits) {
      unsigned best = 0;
      unsigned best_cost = ~0u;
      for (unsigned value : group) {
        if (taken[value]) continue;
        unsigned cost = 0;
        for (unsigned row = 0; row < check_bits; ++row)
          if ((value >> row) & 1) cost += row_load[row];
        if (cost < best_cost) {
          best = value;
          best_cost = cost;
        }
      }
      taken[best] = true;
      columns.push_back(best);
      for (unsigned row = 0; row < check_bits; ++row)
        if ((best >> row) & 1) ++row_load[row];
    }
  }

  // XOR the columns of the set data bits
  uint64_t check = 0;
  for (unsigned bit = 0; bit < data_bits; ++bit)
    if ((data >> bit) & 1) check ^= columns[bit];
  return check;
}

}  // namespace zf::top
