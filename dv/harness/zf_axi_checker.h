// AXI handshake checker

#ifndef ZF_AXI_CHECKER_H
#define ZF_AXI_CHECKER_H

#include <string>

#include "zf_bench.h"

namespace zf::harness {

// Valid held until ready and payload stable on all five channels of one port.
// In reset the outputs of the checked side must be low.
class AxiProtocolChecker : public Agent {
 public:
  enum class ResetSide { kNone, kMaster, kSlave };

  AxiProtocolChecker(Bench& bench, const AxiPins& port, std::string name, ResetSide side)
      : bench_(bench), port_(port), name_(std::move(name)), side_(side) {}

  void observe() override;

 private:
  template <class Channel>
  void check(const Channel& now, Channel& last, bool& stalled, const char* channel);
  void check_reset();

  Bench& bench_;
  const AxiPins& port_;
  std::string name_;
  ResetSide side_;
  AxiPins last_;
  bool stalled_aw_ = false;
  bool stalled_w_ = false;
  bool stalled_b_ = false;
  bool stalled_ar_ = false;
  bool stalled_r_ = false;
};

}  // namespace zf::harness

#endif
