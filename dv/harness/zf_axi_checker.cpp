// AXI handshake checker

#include "zf_axi_checker.h"

namespace zf::harness {

template <class Channel>
void AxiProtocolChecker::check(const Channel& now, Channel& last, bool& stalled,
                               const char* channel) {
  if (stalled) {
    if (!now.valid)
      bench_.errors().fail(name_ + "." + channel + ".valid_dropped",
                           strf("%s valid fell before ready", channel));
    else if (!now.same_payload(last))
      bench_.errors().fail(name_ + "." + channel + ".payload_changed",
                           strf("%s payload changed while valid and not ready", channel));
  }
  stalled = now.valid && !now.ready;
  last = now;
}

void AxiProtocolChecker::check_reset() {
  const AxiPins& p = port_;
  bool busy = false;
  if (side_ == ResetSide::kMaster)
    busy = p.aw.valid || p.w.valid || p.ar.valid || p.r.ready || p.b.ready;
  else if (side_ == ResetSide::kSlave)
    busy = p.aw.ready || p.w.ready || p.ar.ready || p.r.valid || p.b.valid;
  if (busy) bench_.errors().fail(name_ + ".reset_active", "valid or ready high in reset");
}

void AxiProtocolChecker::observe() {
  if (bench_.in_reset()) {
    check_reset();
    stalled_aw_ = stalled_w_ = stalled_b_ = stalled_ar_ = stalled_r_ = false;
    return;
  }
  check(port_.aw, last_.aw, stalled_aw_, "aw");
  check(port_.w, last_.w, stalled_w_, "w");
  check(port_.b, last_.b, stalled_b_, "b");
  check(port_.ar, last_.ar, stalled_ar_, "ar");
  check(port_.r, last_.r, stalled_r_, "r");
}

}  // namespace zf::harness
