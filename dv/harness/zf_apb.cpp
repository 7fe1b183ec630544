// APB4 master, register helpers and interrupt monitor

#include "zf_apb.h"

#include "zf_slice_regs.h"

namespace zf::harness {

namespace {

constexpr unsigned kWaitLimit = 3;
constexpr unsigned kWaitLimitAfterReset = 8;
constexpr uint64_t kEarlySetupCycles = 4;

}  // namespace

ApbHandle ApbMaster::read(uint16_t addr) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->addr = addr;
  queue_.push_back(transfer);
  return transfer;
}

ApbHandle ApbMaster::write(uint16_t addr, uint32_t value, uint8_t strb) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->write = true;
  transfer->addr = addr;
  transfer->wdata = value;
  transfer->strb = strb;
  queue_.push_back(transfer);
  return transfer;
}

void ApbMaster::drive() {
  if (bench_.in_reset()) {
    port_.psel = port_.penable = false;
    return;
  }
  if (phase_ == Phase::kIdle && !queue_.empty()) {
    current_ = queue_.front();
    queue_.pop_front();
    current_->setup_cycle = bench_.cycle();
    current_->setup_after_reset = bench_.cycles_out_of_reset();
    phase_ = Phase::kSetup;
  }
  port_.psel = phase_ != Phase::kIdle;
  port_.penable = phase_ == Phase::kAccess;
  if (!current_) return;
  port_.pwrite = current_->write;
  port_.paddr = current_->addr & 0xFFF;
  port_.pwdata = current_->write ? current_->wdata : 0;
  port_.pstrb = current_->write ? current_->strb : 0;
  port_.pprot = 0;
}

void ApbMaster::observe() {
  if (bench_.in_reset()) {
    if (port_.pready) bench_.errors().fail("apb.reset_active", "pready high in reset");
    return;
  }
  if (phase_ == Phase::kSetup) {
    phase_ = Phase::kAccess;
    return;
  }
  if (phase_ != Phase::kAccess) return;
  if (!port_.pready) {
    const bool early = current_->setup_after_reset < kEarlySetupCycles;
    const unsigned limit = early ? kWaitLimitAfterReset : kWaitLimit;
    if (++current_->wait_states == limit + 1)
      bench_.errors().fail("apb.wait_states",
                           strf("transfer at 0x%03x over %u wait states", current_->addr, limit));
    return;
  }
  current_->rdata = port_.prdata;
  current_->slverr = port_.pslverr;
  current_->done = true;
  current_.reset();
  phase_ = Phase::kIdle;
}

void ApbMaster::on_reset() {
  if (current_) {
    current_->done = current_->aborted = true;
    current_.reset();
  }
  for (const ApbHandle& transfer : queue_) transfer->done = transfer->aborted = true;
  queue_.clear();
  phase_ = Phase::kIdle;
}

void IrqMonitor::observe() {
  if (bench_.in_reset() && pins_.irq) bench_.errors().fail("irq.reset_active", "irq high in reset");
  if (pins_.irq && !level_) {
    ++rises_;
    last_rise_ = bench_.cycle();
  }
  level_ = pins_.irq;
}

bool IrqMonitor::wait_for(bool level, uint64_t limit) {
  return bench_.run_until([&] { return level_ == level; }, limit,
                          level ? "irq high" : "irq low");
}

ApbHandle SliceRegs::finish(const ApbHandle& transfer) {
  bench_.run_until([&] { return transfer->done; }, kAccessLimit,
                   strf("APB transfer at 0x%03x", transfer->addr));
  return transfer;
}

uint32_t SliceRegs::read(uint16_t offset, bool* slverr) {
  ApbHandle transfer = finish(apb_.read(offset));
  if (slverr) *slverr = transfer->slverr;
  return transfer->rdata;
}

bool SliceRegs::write(uint16_t offset, uint32_t value, uint8_t strb) {
  ApbHandle transfer = finish(apb_.write(offset, value, strb));
  return transfer->done && !transfer->aborted && !transfer->slverr;
}

bool SliceRegs::write_pair(uint16_t lo_offset, uint16_t hi_offset, uint64_t value) {
  const bool low = write(lo_offset, uint32_t(value));
  const bool high = write(hi_offset, uint32_t(value >> 32) & ZF_LAYOUT_HI_MASK);
  return low && high;
}

bool SliceRegs::wait_status(uint32_t mask, uint64_t limit, const char* what) {
  const uint64_t start = bench_.cycle();
  while (bench_.cycle() - start < limit && !bench_.stopped()) {
    if ((read(ZF_REG_STATUS) & mask) == mask) return true;
  }
  bench_.errors().fail("regs.status_timeout", strf("%s not set in %llu cycles", what,
                                                   static_cast<unsigned long long>(limit)));
  return false;
}

bool SliceRegs::set_layout(const ULayout& layout) {
  bool ok = write_pair(ZF_REG_SMT_BASE_LO, ZF_REG_SMT_BASE_HI, layout.smt_base);
  ok = write_pair(ZF_REG_SMT_SIZE_LO, ZF_REG_SMT_SIZE_HI, layout.smt_size) && ok;
  ok = write_pair(ZF_REG_HEAP_BASE_LO, ZF_REG_HEAP_BASE_HI, layout.heap_base) && ok;
  ok = write_pair(ZF_REG_HEAP_LIMIT_LO, ZF_REG_HEAP_LIMIT_HI, layout.heap_limit) && ok;
  ok = write_pair(ZF_REG_STACK_BASE_LO, ZF_REG_STACK_BASE_HI, layout.stack_base) && ok;
  return ok;
}

bool SliceRegs::set_enable(bool enable, bool comp_enable) {
  const uint32_t value = (enable ? ZF_CTRL_ENABLE_MASK : 0u) |
                         (comp_enable ? ZF_CTRL_COMP_ENABLE_MASK : 0u);
  return write(ZF_REG_CTRL, value);
}

bool SliceRegs::bring_up(const ULayout* layout, uint64_t limit, bool comp_enable) {
  if (!wait_status(ZF_STATUS_INIT_DONE_MASK, limit, "STATUS.INIT_DONE")) return false;
  if (layout && !set_layout(*layout)) {
    bench_.errors().fail("regs.layout", "layout register write refused");
    return false;
  }
  if (!set_enable(true, comp_enable)) {
    bench_.errors().fail("regs.enable", "CTRL write refused");
    return false;
  }
  return wait_status(ZF_STATUS_READY_MASK, limit, "STATUS.READY");
}

bool SliceRegs::maintain(unsigned op, bool whole, uint64_t block_addr, uint64_t wait_limit) {
  if (!whole) {
    write(ZF_REG_MAINT_ADDR_LO, uint32_t(block_addr) & ZF_MAINT_ADDR_LO_MASK);
    write(ZF_REG_MAINT_ADDR_HI, uint32_t(block_addr >> 32) & ZF_MAINT_ADDR_HI_MASK);
  }
  const uint32_t value = ((op << ZF_MAINT_CTRL_OP_SHIFT) & ZF_MAINT_CTRL_OP_MASK) |
                         (whole ? ZF_MAINT_CTRL_WHOLE_MASK : 0u) | ZF_MAINT_CTRL_START_MASK;
  if (!write(ZF_REG_MAINT_CTRL, value)) return false;
  if (!wait_limit) return true;
  const uint64_t start = bench_.cycle();
  while (bench_.cycle() - start < wait_limit && !bench_.stopped())
    if (!(read(ZF_REG_STATUS) & ZF_STATUS_MAINT_BUSY_MASK)) return true;
  bench_.errors().fail("regs.maint_timeout", "MAINT_BUSY still set");
  return false;
}

void SliceRegs::clear_counters() {
  write(ZF_REG_CTRL, read(ZF_REG_CTRL) | ZF_CTRL_COUNTER_CLEAR_MASK);
}

uint32_t SliceRegs::irq_status() { return read(ZF_REG_IRQ_STATUS); }

void SliceRegs::clear_irq(uint32_t mask) { write(ZF_REG_IRQ_STATUS, mask & ZF_IRQ_ALL_MASK); }

bool SliceRegs::pop_errlog(ErrlogEntry* entry) {
  if (!(read(ZF_REG_ERRLOG_STATUS) & ZF_ERRLOG_STATUS_COUNT_MASK)) return false;
  const uint32_t info = read(ZF_REG_ERRLOG_INFO);
  entry->kind = (info & ZF_ERRLOG_INFO_KIND_MASK) >> ZF_ERRLOG_INFO_KIND_SHIFT;
  entry->source = (info & ZF_ERRLOG_INFO_SOURCE_MASK) >> ZF_ERRLOG_INFO_SOURCE_SHIFT;
  entry->detail = (info & ZF_ERRLOG_INFO_DETAIL_MASK) >> ZF_ERRLOG_INFO_DETAIL_SHIFT;
  entry->addr = read(ZF_REG_ERRLOG_ADDR_LO) |
                (uint64_t(read(ZF_REG_ERRLOG_ADDR_HI) & ZF_ERRLOG_ADDR_HI_MASK) << 32);
  write(ZF_REG_ERRLOG_POP, ZF_ERRLOG_POP_MASK);
  return true;
}

}  // namespace zf::harness
