// Block codec reference model

#ifndef ZF_CODEC_H
#define ZF_CODEC_H

#include <array>
#include <cstdint>

namespace zf::codec {

using Block = std::array<uint8_t, 128>;

// size 0..4; the first 32 * size bytes are the stored segments (the image for
// 1..3, the raw block for 4), the rest is zero
struct Encoded {
  unsigned size;
  Block bytes;
};

Encoded compress(const Block& block);

struct Decoded {
  bool error;
  Block block;
};

// Reads 32 * size bytes. A size above 4 is reported as an error and nothing
// is read.
Decoded decompress(unsigned size, const uint8_t* segments);

}  // namespace zf::codec

#endif
