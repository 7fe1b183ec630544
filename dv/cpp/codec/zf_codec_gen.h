// Block and image generators for codec tests

#ifndef ZF_CODEC_GEN_H
#define ZF_CODEC_GEN_H

#include <array>
#include <cstdint>
#include <cstring>
#include <random>

#include "zf_codec.h"

namespace zf::codec::gen {

using Rng = std::mt19937_64;

enum class Kind {
  kZero,
  kEqual,
  kOneNonzero,
  kAlternating,
  kInt64,
  kPointers,
  kDoubles,
  kRandom,
  kDistinct,
  kCount
};

inline const char* kind_name(Kind kind) {
  static const char* const names[] = {"zero",     "equal",   "one-nonzero",
                                      "alternating", "int64", "pointers",
                                      "doubles",  "random",  "distinct"};
  return names[static_cast<unsigned>(kind)];
}

inline uint32_t word_of(const Block& block, unsigned i) {
  return uint32_t(block[4 * i]) | uint32_t(block[4 * i + 1]) << 8 |
         uint32_t(block[4 * i + 2]) << 16 | uint32_t(block[4 * i + 3]) << 24;
}

inline void set_word(Block& block, unsigned i, uint32_t value) {
  for (unsigned b = 0; b < 4; ++b) block[4 * i + b] = uint8_t(value >> (8 * b));
}

inline void set_dword(Block& block, unsigned i, uint64_t value) {
  set_word(block, 2 * i, uint32_t(value));
  set_word(block, 2 * i + 1, uint32_t(value >> 32));
}

inline uint32_t nonzero_word(Rng& rng) {
  uint32_t value;
  do value = uint32_t(rng()); while (value == 0);
  return value;
}

inline Block from_words(const std::array<uint32_t, 32>& words) {
  Block block{};
  for (unsigned i = 0; i < 32; ++i) set_word(block, i, words[i]);
  return block;
}

// Blocks of one workload pattern
inline Block make_block(Kind kind, Rng& rng) {
  Block block{};
  switch (kind) {
    case Kind::kZero:
      break;
    case Kind::kEqual: {
      const uint32_t value = nonzero_word(rng);
      for (unsigned i = 0; i < 32; ++i) set_word(block, i, value);
      break;
    }
    case Kind::kOneNonzero:
      set_word(block, unsigned(rng() % 32), nonzero_word(rng));
      break;
    case Kind::kAlternating: {
      const uint32_t a = nonzero_word(rng);
      uint32_t b = nonzero_word(rng);
      while (b == a) b = nonzero_word(rng);
      for (unsigned i = 0; i < 32; ++i) set_word(block, i, i % 2 ? b : a);
      break;
    }
    case Kind::kInt64: {
      uint64_t value = rng() % 4096;
      const uint64_t stride = rng() % 5;
      for (unsigned i = 0; i < 16; ++i, value += stride) set_dword(block, i, value);
      break;
    }
    case Kind::kPointers: {
      const uint64_t base = 0x00007f0000000000ull | (rng() & 0xffffffff0ull);
      for (unsigned i = 0; i < 16; ++i) {
        const unsigned choice = unsigned(rng() % 4);
        set_dword(block, i, choice == 0 ? 0 : base + 64 * (rng() % 64));
      }
      break;
    }
    case Kind::kDoubles: {
      const double values[] = {0.0, 1.0, -1.0, 0.5, 3.14159, 1e-3, 2.0, 100.0};
      const unsigned distinct = 1 + unsigned(rng() % 8);
      for (unsigned i = 0; i < 16; ++i) {
        const double value = values[rng() % distinct] + (rng() % 3 == 0 ? double(rng() % 1000) : 0.0);
        uint64_t bits;
        std::memcpy(&bits, &value, sizeof bits);
        set_dword(block, i, bits);
      }
      break;
    }
    case Kind::kRandom:
      for (unsigned i = 0; i < 32; ++i) set_word(block, i, uint32_t(rng()));
      break;
    case Kind::kDistinct:
    case Kind::kCount: {
      // Draw from d distinct values with zeros and runs mixed in
      const unsigned distinct = unsigned(rng() % 29);
      std::array<uint32_t, 32> alphabet{};
      for (unsigned k = 0; k < distinct; ++k) alphabet[k] = nonzero_word(rng);
      const unsigned zero_pct = unsigned(rng() % 60);
      const unsigned run_pct = unsigned(rng() % 40);
      std::array<uint32_t, 32> words{};
      for (unsigned i = 0; i < 32; ++i) {
        const unsigned roll = unsigned(rng() % 100);
        if (distinct == 0 || roll < zero_pct)
          words[i] = 0;
        else if (i > 0 && roll < zero_pct + run_pct)
          words[i] = words[i - 1];
        else
          words[i] = i < distinct && rng() % 2 ? alphabet[i] : alphabet[rng() % distinct];
      }
      block = from_words(words);
      break;
    }
  }
  return block;
}

enum class Fault { kNone, kRepeatAtZero, kIndexNotBelow, kIndexToNonLiteral, kTooLong, kCount };

inline const char* fault_name(Fault fault) {
  static const char* const names[] = {"none", "repeat-at-word-0", "index-not-below",
                                      "index-to-non-literal", "length-exceeds-size"};
  return names[static_cast<unsigned>(fault)];
}

struct Image {
  unsigned size;     // 1..3
  Block bytes;       // first 32 * size bytes are the segments
  Block expected;    // decoded block, meaningful only without a fault
  Fault fault;
  unsigned length;   // image words from the type map
};

// Builds a random image, canonical or not, with exactly one fault class or
// none. Padding is random when dirty_padding is set.
inline Image make_image(Fault fault, Rng& rng, bool dirty_padding) {
  enum { kZeroT = 0, kRepeatT = 1, kBackrefT = 2, kLiteralT = 3 };
  for (;;) {
    std::array<unsigned, 32> type{};
    std::array<unsigned, 32> index{};
    const unsigned lit_pct = 1 + unsigned(rng() % 70);
    const unsigned br_pct = unsigned(rng() % 60);
    const unsigned rep_pct = unsigned(rng() % 30);
    unsigned literals = 0;
    unsigned backrefs = 0;
    for (unsigned i = 0; i < 32; ++i) {
      const unsigned roll = unsigned(rng() % 100);
      if (roll < lit_pct) {
        type[i] = kLiteralT;
      } else if (roll < lit_pct + br_pct && literals > 0) {
        type[i] = kBackrefT;
      } else if (roll < lit_pct + br_pct + rep_pct && i > 0) {
        type[i] = kRepeatT;
      } else {
        type[i] = kZeroT;
      }
      if (i == 0 && fault == Fault::kRepeatAtZero) type[i] = kZeroT;
      if (type[i] == kLiteralT) ++literals;
      if (type[i] == kBackrefT) {
        ++backrefs;
        unsigned j;
        do j = unsigned(rng() % i); while (type[j] != kLiteralT);
        index[i] = j;
      }
    }
    const unsigned length = 2 + literals + (5 * backrefs + 31) / 32;

    // Choose the size and place the fault
    unsigned size;
    if (fault == Fault::kTooLong) {
      if (length <= 8) continue;
      size = 1 + unsigned(rng() % std::min(3u, (length - 1) / 8));
    } else {
      if (length > 24) continue;
      const unsigned needed = (length + 7) / 8;
      size = needed + unsigned(rng() % (4 - needed));
    }
    if (fault == Fault::kRepeatAtZero) type[0] = kRepeatT;
    if (fault == Fault::kIndexNotBelow) {
      // Point at a later literal so that only this rule is broken
      unsigned from = 32, to = 32;
      for (unsigned i = 0; i < 32 && from == 32; ++i) {
        if (type[i] != kBackrefT) continue;
        for (unsigned j = i + 1; j < 32; ++j)
          if (type[j] == kLiteralT) {
            from = i;
            to = j;
            break;
          }
      }
      if (from == 32) continue;
      index[from] = to;
    }
    if (fault == Fault::kIndexToNonLiteral) {
      // Point at an earlier non-literal so that only this rule is broken
      std::array<unsigned, 64> from{}, to{};
      unsigned options = 0;
      for (unsigned i = 0; i < 32; ++i) {
        if (type[i] != kBackrefT) continue;
        for (unsigned j = 0; j < i && options < 64; ++j)
          if (type[j] != kLiteralT) {
            from[options] = i;
            to[options] = j;
            ++options;
          }
      }
      if (options == 0) continue;
      const unsigned pick = unsigned(rng() % options);
      index[from[pick]] = to[pick];
    }

    // Fill values and the expected block
    std::array<uint32_t, 40> image{};
    std::array<uint32_t, 32> words{};
    unsigned next = 2;
    for (unsigned i = 0; i < 32; ++i) {
      image[(2 * i) / 32] |= type[i] << ((2 * i) % 32);
      switch (type[i]) {
        case kZeroT: words[i] = 0; break;
        case kRepeatT: words[i] = i ? words[i - 1] : 0; break;
        case kLiteralT:
          // Any value is legal here, zero and duplicates included
          words[i] = rng() % 8 == 0 ? (rng() % 2 ? 0 : (i ? words[i - 1] : 1)) : uint32_t(rng());
          image[next++] = words[i];
          break;
        default: words[i] = index[i] < i ? words[index[i]] : 0; break;
      }
    }
    unsigned bit = 0;
    for (unsigned i = 0; i < 32; ++i) {
      if (type[i] != kBackrefT) continue;
      for (unsigned k = 0; k < 5; ++k, ++bit)
        if ((index[i] >> k) & 1) image[next + bit / 32] |= 1u << (bit % 32);
    }
    if (dirty_padding) {
      const unsigned end_bit = 32 * next + bit;
      for (unsigned b = end_bit; b < 256 * size; ++b)
        if (rng() % 2) image[b / 32] |= 1u << (b % 32);
    }

    Image result{};
    result.size = size;
    result.fault = fault;
    result.length = length;
    for (unsigned w = 0; w < 8 * size; ++w) set_word(result.bytes, w, image[w]);
    result.expected = from_words(words);
    return result;
  }
}

}  // namespace zf::codec::gen

#endif
