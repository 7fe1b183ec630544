// Seeded random source

#ifndef ZF_RANDOM_H
#define ZF_RANDOM_H

#include <cstdint>
#include <random>

namespace zf::harness {

// Plain modulo draws, so a seed gives the same run with every standard library
class Random {
 public:
  explicit Random(uint64_t seed = 1) : engine_(seed) {}

  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t bound) { return bound ? engine_() % bound : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  bool chance(double probability) {
    if (probability <= 0.0) return false;
    if (probability >= 1.0) return true;
    return (engine_() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

inline uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

}  // namespace zf::harness

#endif
