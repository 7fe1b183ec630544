// Verilated top-level adapter

#ifndef ZF_VERILATED_H
#define ZF_VERILATED_H

#include <cstdint>
#include <functional>
#include <type_traits>

#include "zf_bench.h"
#include "zf_pins.h"

namespace zf::harness {

// Verilator gives ports up to 64 bits as integers and wider ones as word arrays
template <class Wide>
void put_beat(Wide& port, const Beat& beat) {
  for (unsigned word = 0; word < kBeatBytes / 4; ++word)
    port[word] = uint32_t(beat[4 * word]) | uint32_t(beat[4 * word + 1]) << 8 |
                 uint32_t(beat[4 * word + 2]) << 16 | uint32_t(beat[4 * word + 3]) << 24;
}

template <class Wide>
void get_beat(const Wide& port, Beat& beat) {
  for (unsigned word = 0; word < kBeatBytes / 4; ++word)
    for (unsigned byte = 0; byte < 4; ++byte) beat[4 * word + byte] = uint8_t(port[word] >> (8 * byte));
}

// Address channel, by port prefix (s_axi_aw, m_axi_ar, ...)
#define ZF_PUT_ADDR(top, prefix, channel)  \
  do {                                     \
    top.prefix##id = (channel).id;         \
    top.prefix##addr = (channel).addr;     \
    top.prefix##len = (channel).len;       \
    top.prefix##size = (channel).size;     \
    top.prefix##burst = (channel).burst;   \
    top.prefix##lock = (channel).lock;     \
    top.prefix##cache = (channel).cache;   \
    top.prefix##prot = (channel).prot;     \
    top.prefix##qos = (channel).qos;       \
    top.prefix##valid = (channel).valid;   \
  } while (0)

#define ZF_GET_ADDR(top, prefix, channel) \
  do {                                    \
    (channel).id = top.prefix##id;        \
    (channel).addr = top.prefix##addr;    \
    (channel).len = top.prefix##len;      \
    (channel).size = top.prefix##size;    \
    (channel).burst = top.prefix##burst;  \
    (channel).lock = top.prefix##lock;    \
    (channel).cache = top.prefix##cache;  \
    (channel).prot = top.prefix##prot;    \
    (channel).qos = top.prefix##qos;      \
    (channel).valid = top.prefix##valid;  \
  } while (0)

template <class Top>
void drive_inputs(Top& top, const SlicePins& pins) {
  top.rst_n = pins.rst_n;

  // Upstream, master side
  ZF_PUT_ADDR(top, s_axi_aw, pins.up.aw);
  put_beat(top.s_axi_wdata, pins.up.w.data);
  top.s_axi_wstrb = pins.up.w.strb;
  top.s_axi_wlast = pins.up.w.last;
  top.s_axi_wvalid = pins.up.w.valid;
  top.s_axi_bready = pins.up.b.ready;
  ZF_PUT_ADDR(top, s_axi_ar, pins.up.ar);
  top.s_axi_rready = pins.up.r.ready;

  // Downstream, memory side
  top.m_axi_awready = pins.down.aw.ready;
  top.m_axi_wready = pins.down.w.ready;
  top.m_axi_bid = pins.down.b.id;
  top.m_axi_bresp = pins.down.b.resp;
  top.m_axi_bvalid = pins.down.b.valid;
  top.m_axi_arready = pins.down.ar.ready;
  top.m_axi_rid = pins.down.r.id;
  put_beat(top.m_axi_rdata, pins.down.r.data);
  top.m_axi_rresp = pins.down.r.resp;
  top.m_axi_rlast = pins.down.r.last;
  top.m_axi_rvalid = pins.down.r.valid;

  // Registers
  top.apb_psel = pins.apb.psel;
  top.apb_penable = pins.apb.penable;
  top.apb_pwrite = pins.apb.pwrite;
  top.apb_paddr = pins.apb.paddr;
  top.apb_pwdata = pins.apb.pwdata;
  top.apb_pstrb = pins.apb.pstrb;
  top.apb_pprot = pins.apb.pprot;
}

template <class Top>
void sample_outputs(const Top& top, SlicePins& pins) {
  pins.irq = top.irq;

  // Upstream, slave side
  pins.up.aw.ready = top.s_axi_awready;
  pins.up.w.ready = top.s_axi_wready;
  pins.up.b.id = top.s_axi_bid;
  pins.up.b.resp = top.s_axi_bresp;
  pins.up.b.valid = top.s_axi_bvalid;
  pins.up.ar.ready = top.s_axi_arready;
  pins.up.r.id = top.s_axi_rid;
  get_beat(top.s_axi_rdata, pins.up.r.data);
  pins.up.r.resp = top.s_axi_rresp;
  pins.up.r.last = top.s_axi_rlast;
  pins.up.r.valid = top.s_axi_rvalid;

  // Downstream, master side
  ZF_GET_ADDR(top, m_axi_aw, pins.down.aw);
  get_beat(top.m_axi_wdata, pins.down.w.data);
  pins.down.w.strb = top.m_axi_wstrb;
  pins.down.w.last = top.m_axi_wlast;
  pins.down.w.valid = top.m_axi_wvalid;
  pins.down.b.ready = top.m_axi_bready;
  ZF_GET_ADDR(top, m_axi_ar, pins.down.ar);
  pins.down.r.ready = top.m_axi_rready;

  // Registers
  pins.apb.prdata = top.apb_prdata;
  pins.apb.pready = top.apb_pready;
  pins.apb.pslverr = top.apb_pslverr;
}

#undef ZF_PUT_ADDR
#undef ZF_GET_ADDR

// Runs a Verilated model with the ports of zf_slice as the design under test.
// Inputs change while clk is low; the rising edge follows the observe phase.
template <class Top>
class VerilatedSlice : public Dut {
 public:
  explicit VerilatedSlice(Top& top) : top_(top) { top_.clk = 0; }

  // Called after every settled evaluation and after every edge, for traces
  std::function<void()> on_eval;

  void evaluate(SlicePins& pins) override {
    drive_inputs(top_, pins);
    top_.clk = 0;
    top_.eval();
    if (on_eval) on_eval();
    sample_outputs(top_, pins);
  }

  void clock_edge() override {
    top_.clk = 1;
    top_.eval();
    if (on_eval) on_eval();
    top_.clk = 0;
  }

 private:
  Top& top_;
};

}  // namespace zf::harness

#endif
