// Block codec reference model

#include "zf_codec.h"

#include <cstring>

namespace zf::codec {

namespace {

constexpr unsigned kWords = 32;
constexpr unsigned kImageWords = 32;
constexpr unsigned kMaxCompressedWords = 24;
constexpr unsigned kIndexBits = 5;

enum Type : unsigned { kZero = 0, kRepeat = 1, kBackref = 2, kLiteral = 3 };

using Words = std::array<uint32_t, kImageWords>;

Words to_words(const uint8_t* bytes, unsigned count) {
  Words words{};
  for (unsigned i = 0; i < count; ++i) {
    words[i] = uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 |
               uint32_t(bytes[4 * i + 2]) << 16 |
               uint32_t(bytes[4 * i + 3]) << 24;
  }
  return words;
}

Block to_bytes(const Words& words) {
  Block bytes{};
  for (unsigned i = 0; i < kImageWords; ++i) {
    for (unsigned b = 0; b < 4; ++b) bytes[4 * i + b] = uint8_t(words[i] >> (8 * b));
  }
  return bytes;
}

unsigned image_length(unsigned literals, unsigned backrefs) {
  return 2 + literals + (kIndexBits * backrefs + 31) / 32;
}

}  // namespace

Encoded compress(const Block& block) {
  const Words words = to_words(block.data(), kWords);
  Encoded result{};

  // Detect the all-zero block
  bool all_zero = true;
  for (uint32_t word : words) all_zero = all_zero && word == 0;
  if (all_zero) {
    result.size = 0;
    return result;
  }

  // Assign types and indices
  std::array<unsigned, kWords> type{};
  std::array<unsigned, kWords> index{};
  unsigned literals = 0;
  unsigned backrefs = 0;
  for (unsigned i = 0; i < kWords; ++i) {
    if (words[i] == 0) {
      type[i] = kZero;
      continue;
    }
    if (i > 0 && words[i] == words[i - 1]) {
      type[i] = kRepeat;
      continue;
    }
    unsigned first = i;
    for (unsigned j = 0; j < i; ++j) {
      if (words[j] == words[i]) {
        first = j;
        break;
      }
    }
    if (first < i) {
      type[i] = kBackref;
      index[i] = first;
      ++backrefs;
    } else {
      type[i] = kLiteral;
      ++literals;
    }
  }

  // Fall back to raw when the image does not fit
  const unsigned length = image_length(literals, backrefs);
  if (length > kMaxCompressedWords) {
    result.size = 4;
    result.bytes = block;
    return result;
  }

  // Build the image
  Words image{};
  for (unsigned i = 0; i < kWords; ++i) image[(2 * i) / 32] |= type[i] << ((2 * i) % 32);
  unsigned next = 2;
  for (unsigned i = 0; i < kWords; ++i) {
    if (type[i] == kLiteral) image[next++] = words[i];
  }
  unsigned bit = 0;
  for (unsigned i = 0; i < kWords; ++i) {
    if (type[i] != kBackref) continue;
    for (unsigned k = 0; k < kIndexBits; ++k, ++bit) {
      if ((index[i] >> k) & 1) image[next + bit / 32] |= 1u << (bit % 32);
    }
  }

  result.size = (length + 7) / 8;
  result.bytes = to_bytes(image);
  return result;
}

Decoded decompress(unsigned size, const uint8_t* segments) {
  Decoded result{};
  if (size == 0) return result;
  if (size > 4) {
    result.error = true;
    return result;
  }
  if (size == 4) {
    std::memcpy(result.block.data(), segments, result.block.size());
    return result;
  }

  const unsigned owned = 8 * size;
  const Words image = to_words(segments, owned);

  // Read the type map and count the sections
  std::array<unsigned, kWords> type{};
  unsigned literals = 0;
  unsigned backrefs = 0;
  for (unsigned i = 0; i < kWords; ++i) {
    type[i] = (image[(2 * i) / 32] >> ((2 * i) % 32)) & 3;
    literals += type[i] == kLiteral;
    backrefs += type[i] == kBackref;
  }
  bool error = type[0] == kRepeat;
  if (image_length(literals, backrefs) > owned) error = true;

  // Rebuild the words
  Words words{};
  unsigned next = 2;
  unsigned bit = 0;
  const unsigned index_base = 2 + literals;
  for (unsigned i = 0; i < kWords; ++i) {
    switch (type[i]) {
      case kZero:
        words[i] = 0;
        break;
      case kRepeat:
        words[i] = i > 0 ? words[i - 1] : 0;
        break;
      case kLiteral:
        words[i] = next < kImageWords ? image[next] : 0;
        ++next;
        break;
      default: {
        unsigned index = 0;
        for (unsigned k = 0; k < kIndexBits; ++k, ++bit) {
          const unsigned w = index_base + bit / 32;
          if (w < kImageWords && ((image[w] >> (bit % 32)) & 1)) index |= 1u << k;
        }
        if (index >= i || type[index] != kLiteral) error = true;
        words[i] = index < i ? words[index] : 0;
        break;
      }
    }
  }

  result.error = error;
  result.block = to_bytes(words);
  return result;
}

}  // namespace zf::codec
