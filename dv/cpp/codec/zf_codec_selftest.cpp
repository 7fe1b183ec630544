// Codec reference model self-test

#include <cstdio>
#include <vector>

#include "zf_codec.h"
#include "zf_codec_gen.h"

namespace {

using zf::codec::Block;
using namespace zf::codec::gen;

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const char* what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what);
  }
}

struct Example {
  const char* name;
  std::vector<uint32_t> words;  // word 0 first, the rest zero
  bool fill_all;                // repeat words[0] over the block
  unsigned size;
  std::vector<uint32_t> image;  // every image word of the segments
};

Block block_of(const Example& example) {
  std::array<uint32_t, 32> words{};
  for (unsigned i = 0; i < 32; ++i) {
    if (example.fill_all)
      words[i] = example.words[0];
    else if (i < example.words.size())
      words[i] = example.words[i];
  }
  return from_words(words);
}

std::vector<Example> examples() {
  std::vector<Example> list;
  list.push_back({"all zero", {0}, true, 0, {}});
  list.push_back({"all words equal", {0x12345678}, true, 1,
                  {0x55555557, 0x55555555, 0x12345678, 0, 0, 0, 0, 0}});
  list.push_back({"one nonzero word", {0, 0, 0, 0, 0, 0xDEADBEEF}, false, 1,
                  {0x00000C00, 0, 0xDEADBEEF, 0, 0, 0, 0, 0}});
  list.push_back({"mixed types", {5, 5, 0, 7, 5, 9, 9, 7}, false, 1,
                  {0x00009EC7, 0, 5, 7, 9, 0x60, 0, 0}});
  {
    Example alternating{"alternating pair", {}, false, 2,
                        {0xAAAAAAAF, 0xAAAAAAAA, 0xAAAA0001, 0xBBBB0002, 0x02008020, 0x00802008,
                         0x80200802, 0x20080200, 0x00020080, 0, 0, 0, 0, 0, 0, 0}};
    for (unsigned i = 0; i < 32; ++i) alternating.words.push_back(i % 2 ? 0xBBBB0002 : 0xAAAA0001);
    list.push_back(alternating);
  }
  {
    Example integers{"array of 64-bit integers", {}, false, 3, {0x33333330, 0x33333333}};
    for (unsigned i = 0; i < 32; ++i) integers.words.push_back(i % 2 ? 0 : i / 2);
    for (unsigned v = 1; v <= 15; ++v) integers.image.push_back(v);
    while (integers.image.size() < 24) integers.image.push_back(0);
    list.push_back(integers);
  }
  {
    Example largest{"largest compressed image", {}, false, 3, {0xFFFFFFFF, 0x00000FFF}};
    for (unsigned v = 1; v <= 22; ++v) {
      largest.words.push_back(v);
      largest.image.push_back(v);
    }
    list.push_back(largest);
  }
  {
    Example raw{"raw fallback", {}, false, 4, {}};
    for (unsigned v = 1; v <= 23; ++v) raw.words.push_back(v);
    for (unsigned i = 0; i < 32; ++i) raw.image.push_back(i < 23 ? i + 1 : 0);
    list.push_back(raw);
  }
  return list;
}

// Computes the image length from the words alone, without the encoder
unsigned reference_length(const Block& block) {
  unsigned literals = 0, backrefs = 0;
  for (unsigned i = 0; i < 32; ++i) {
    const uint32_t w = word_of(block, i);
    if (w == 0 || (i > 0 && w == word_of(block, i - 1))) continue;
    bool seen = false;
    for (unsigned j = 0; j < i; ++j) seen = seen || word_of(block, j) == w;
    seen ? ++backrefs : ++literals;
  }
  return 2 + literals + (5 * backrefs + 31) / 32;
}

}  // namespace

int main() {
  // Check the worked examples word by word
  std::printf("codec selftest: worked examples\n");
  for (const Example& example : examples()) {
    const Block block = block_of(example);
    const auto encoded = zf::codec::compress(block);
    char what[160];
    std::snprintf(what, sizeof what, "%s: size %u, expected %u", example.name, encoded.size,
                  example.size);
    check(encoded.size == example.size, what);
    for (unsigned w = 0; w < 32; ++w) {
      const uint32_t expected = w < example.image.size() ? example.image[w] : 0;
      std::snprintf(what, sizeof what, "%s: image word %u is %08X, expected %08X", example.name, w,
                    word_of(encoded.bytes, w), expected);
      check(word_of(encoded.bytes, w) == expected, what);
    }
    const auto decoded = zf::codec::decompress(encoded.size, encoded.bytes.data());
    std::snprintf(what, sizeof what, "%s: round trip", example.name);
    check(!decoded.error && decoded.block == block, what);
  }

  // Round-trip random blocks of every pattern
  std::printf("codec selftest: random round trips\n");
  Rng rng(0x2f0c0dec);
  unsigned sizes[5] = {};
  for (unsigned n = 0; n < 200000; ++n) {
    const Kind kind = static_cast<Kind>(n % static_cast<unsigned>(Kind::kCount));
    const Block block = make_block(kind, rng);
    const auto encoded = zf::codec::compress(block);
    const auto decoded = zf::codec::decompress(encoded.size, encoded.bytes.data());
    const unsigned length = reference_length(block);
    bool zero = true;
    for (uint8_t b : block) zero = zero && b == 0;
    const unsigned expected_size = zero ? 0 : length > 24 ? 4 : (length + 7) / 8;
    bool tail_zero = true;
    for (unsigned b = 32 * encoded.size; b < 128; ++b) tail_zero = tail_zero && encoded.bytes[b] == 0;
    char what[160];
    std::snprintf(what, sizeof what, "round trip %u (%s): size %u expected %u error %d", n,
                  kind_name(kind), encoded.size, expected_size, decoded.error);
    check(encoded.size == expected_size && tail_zero && !decoded.error && decoded.block == block,
          what);
    ++sizes[encoded.size < 5 ? encoded.size : 0];
    if (failed > 20) break;
  }
  std::printf("codec selftest: sizes 0..4 seen %u %u %u %u %u\n", sizes[0], sizes[1], sizes[2],
              sizes[3], sizes[4]);
  for (unsigned s = 0; s < 5; ++s) check(sizes[s] > 1000, "every size occurs");

  // Decode generated images, with and without faults
  std::printf("codec selftest: generated images and format errors\n");
  for (unsigned f = 0; f < static_cast<unsigned>(Fault::kCount); ++f) {
    const Fault fault = static_cast<Fault>(f);
    for (unsigned n = 0; n < 20000; ++n) {
      const Image image = make_image(fault, rng, n % 2);
      const auto decoded = zf::codec::decompress(image.size, image.bytes.data());
      char what[160];
      std::snprintf(what, sizeof what, "image %u fault %s: error %d", n, fault_name(fault),
                    decoded.error);
      if (fault == Fault::kNone)
        check(!decoded.error && decoded.block == image.expected, what);
      else
        check(decoded.error, what);
      if (failed > 40) break;
    }
  }

  // Check size 4 and out-of-range sizes
  Block raw{};
  for (unsigned b = 0; b < 128; ++b) raw[b] = uint8_t(b * 7 + 1);
  const auto decoded_raw = zf::codec::decompress(4, raw.data());
  check(!decoded_raw.error && decoded_raw.block == raw, "size 4 pass-through");
  check(zf::codec::decompress(5, raw.data()).error, "size 5 is an error");
  const auto decoded_zero = zf::codec::decompress(0, nullptr);
  check(!decoded_zero.error && decoded_zero.block == Block{}, "size 0 gives zeros");

  // Show a truncated image to the decoder
  Block two{};
  for (unsigned i = 0; i < 32; ++i) set_word(two, i, i % 2 ? 0xBBBB0002 : 0xAAAA0001);
  check(zf::codec::decompress(1, zf::codec::compress(two).bytes.data()).error,
        "size 2 image given as size 1");

  std::printf("codec-selftest: %u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
