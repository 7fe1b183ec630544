// Slice pin view

#ifndef ZF_PINS_H
#define ZF_PINS_H

#include <array>
#include <cstdint>

namespace zf::harness {

constexpr unsigned kBeatBytes = 32;
constexpr unsigned kSectorBytes = 64;
constexpr unsigned kBlockBytes = 128;
constexpr unsigned kIdCount = 64;
constexpr unsigned kHeldLimit = 64;
constexpr uint32_t kAllStrobes = 0xFFFFFFFFu;
constexpr uint64_t kAddrMask = (uint64_t(1) << 48) - 1;

using Beat = std::array<uint8_t, kBeatBytes>;

// AXI codes
constexpr uint8_t kBurstFixed = 0;
constexpr uint8_t kBurstIncr = 1;
constexpr uint8_t kBurstWrap = 2;
constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespExOkay = 1;
constexpr uint8_t kRespSlvErr = 2;
constexpr uint8_t kRespDecErr = 3;

struct AxiAddr {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t lock = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
  uint8_t qos = 0;
  bool valid = false;
  bool ready = false;

  bool fire() const { return valid && ready; }
  bool same_payload(const AxiAddr& o) const {
    return id == o.id && addr == o.addr && len == o.len && size == o.size && burst == o.burst &&
           lock == o.lock && cache == o.cache && prot == o.prot && qos == o.qos;
  }
};

struct AxiWrite {
  Beat data{};
  uint32_t strb = 0;
  bool last = false;
  bool valid = false;
  bool ready = false;

  bool fire() const { return valid && ready; }
  bool same_payload(const AxiWrite& o) const {
    return data == o.data && strb == o.strb && last == o.last;
  }
};

struct AxiResp {
  uint8_t id = 0;
  uint8_t resp = 0;
  bool valid = false;
  bool ready = false;

  bool fire() const { return valid && ready; }
  bool same_payload(const AxiResp& o) const { return id == o.id && resp == o.resp; }
};

struct AxiRead {
  uint8_t id = 0;
  Beat data{};
  uint8_t resp = 0;
  bool last = false;
  bool valid = false;
  bool ready = false;

  bool fire() const { return valid && ready; }
  bool same_payload(const AxiRead& o) const {
    return id == o.id && data == o.data && resp == o.resp && last == o.last;
  }
};

// One AXI4 port, seen from the wires
struct AxiPins {
  AxiAddr aw;
  AxiWrite w;
  AxiResp b;
  AxiAddr ar;
  AxiRead r;
};

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// Every port of zf_slice; up is s_axi_*, down is m_axi_*
struct SlicePins {
  bool rst_n = false;
  bool irq = false;
  AxiPins up;
  AxiPins down;
  ApbPins apb;
};

// Byte address of beat k of a burst
inline uint64_t beat_address(uint64_t addr, unsigned len, unsigned size, unsigned burst,
                             unsigned k) {
  const uint64_t bytes = uint64_t(1) << size;
  const uint64_t aligned = addr & ~(bytes - 1);
  if (burst == kBurstFixed) return addr;
  if (burst == kBurstWrap) {
    const uint64_t span = bytes * (len + 1);
    const uint64_t base = aligned - aligned % span;
    return base + (aligned - base + k * bytes) % span;
  }
  return (k == 0 ? addr : aligned + k * bytes) & kAddrMask;
}

}  // namespace zf::harness

#endif
