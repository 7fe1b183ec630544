// Upstream traffic generator

#include "zf_traffic.h"

namespace zf::harness {

TrafficGenerator::TrafficGenerator(uint64_t seed, const TrafficConfig& config)
    : random_(seed), config_(config) {}

uint64_t TrafficGenerator::pick_block() {
  const uint64_t blocks = config_.bytes / kBlockBytes;
  uint64_t index = random_.below(blocks);
  if (config_.hot_blocks) index = mix64(random_.below(config_.hot_blocks)) % blocks;
  return (config_.base & ~uint64_t(kBlockBytes - 1)) + kBlockBytes * index;
}

UpRequest TrafficGenerator::unsupported(unsigned form, bool write, uint8_t id,
                                        uint64_t block_addr) {
  // Each form stays inside its block, so no burst crosses 4 KiB
  switch (form % kUnsupportedForms) {
    case 0:
      return UpRequest::raw(write, id, block_addr, 1, 5, kBurstFixed);
    case 1:
      return UpRequest::raw(write, id, block_addr, 0, 5, kBurstIncr);
    case 2:
      return UpRequest::raw(write, id, block_addr, 3, 5, kBurstIncr);
    case 3:
      return UpRequest::raw(write, id, block_addr + 32, 1, 5, kBurstIncr);
    case 4:
      return UpRequest::raw(write, id, block_addr, 1, 4, kBurstIncr);
    case 5:
      return UpRequest::raw(write, id, block_addr + 32, 3, 5, kBurstWrap);
    case 6:
      return UpRequest::raw(write, id, block_addr, 1, 5, 3);
    default:
      return UpRequest::raw(write, id, block_addr + 8, 1, 5, kBurstIncr);
  }
}

UpRequest TrafficGenerator::next() {
  const bool write = random_.chance(config_.write_share);
  const uint8_t id = uint8_t(random_.below(config_.ids));
  const uint64_t block = pick_block();
  if (random_.chance(config_.unsupported_share))
    return unsupported(unsigned(random_.below(kUnsupportedForms)), write, id, block);

  // Sector and burst
  const uint64_t sector = block + kSectorBytes * random_.below(2);
  const bool wrap = random_.chance(config_.wrap_share);
  const uint64_t addr = wrap ? sector + kBeatBytes * random_.below(2) : sector;
  const uint8_t burst = wrap ? kBurstWrap : kBurstIncr;
  UpRequest request;
  if (write) {
    uint8_t data[kSectorBytes];
    for (uint8_t& byte : data) byte = uint8_t(random_.next());
    uint64_t strobe = ~uint64_t(0);
    if (random_.chance(config_.no_strobe_share))
      strobe = 0;
    else if (random_.chance(config_.partial_strobe_share))
      strobe = random_.next() & random_.next();
    request = UpRequest::write_sector(id, addr, data, strobe, burst);
  } else {
    request = UpRequest::read(id, addr, burst);
  }
  request.lock = random_.chance(config_.lock_share);
  request.cache = uint8_t(random_.below(16));
  request.prot = uint8_t(random_.below(8));
  request.qos = uint8_t(random_.below(16));
  return request;
}

}  // namespace zf::harness
