// Self-test stand-ins

#include "zf_selftest_standins.h"

#include <algorithm>
#include <cstring>

#include "zf_scoreboard.h"
#include "zf_slice_regs.h"

namespace zf::selftest {

namespace {

constexpr uint8_t kMetaIdBit = 0x20;
constexpr uint64_t kDrainCycles = 256;

bool overlaps(const DownOp& a, const DownOp& b) {
  const uint64_t bytes_a = uint64_t(a.beats) * kBeatBytes;
  const uint64_t bytes_b = uint64_t(b.beats) * kBeatBytes;
  return a.addr < b.addr + bytes_b && b.addr < a.addr + bytes_a;
}

}  // namespace

// Memory slave

SelftestMemorySlave::SelftestMemorySlave(Bench& bench, AxiPins& port, uint64_t seed,
                                         FlatMemory::Fill fill, SlaveConfig config)
    : memory(std::move(fill)), bench_(bench), port_(port), random_(seed), config_(config) {}

void SelftestMemorySlave::accept(const AxiAddr& pins, bool write) {
  auto op = std::make_shared<Op>();
  op->write = write;
  op->id = pins.id;
  op->addr = pins.addr;
  op->len = pins.len;
  op->size = pins.size;
  op->burst = pins.burst;
  op->supported = UpstreamScoreboard::supported_form(pins) &&
                  (!config_.covered_limit || pins.addr < config_.covered_limit);
  op->accept_cycle = bench_.cycle();
  ++held_;
  if (write) awaiting_data_.push_back(op);

  // A read that skips older writes without data
  if (!write && faulty(Fault::kEarlyRead) && !awaiting_data_.empty()) {
    fault_applied_ = true;
    perform(*op);
    r_queues_[op->id].push_back(op);
    return;
  }
  order_.push_back(op);
}

void SelftestMemorySlave::perform(Op& op) {
  const uint64_t sector = op.addr & ~uint64_t(kSectorBytes - 1);
  op.resp = op.supported ? kRespOkay : kRespSlvErr;
  if (!op.supported && faulty(Fault::kOkayUnsupported)) {
    fault_applied_ = true;
    op.resp = kRespOkay;
  }
  if (op.write) {
    if (!op.supported) return;

    // Damaged words: full strobes repair, partial strobes fail the write
    uint64_t strobe = op.strobe;
    for (unsigned word = 0; word < 8; ++word) {
      if (!damaged.count(sector + 8 * word)) continue;
      const unsigned strobes = (strobe >> (8 * word)) & 0xFF;
      if (strobes == 0xFF) {
        damaged.erase(sector + 8 * word);
      } else if (strobes) {
        op.resp = kRespSlvErr;
        strobe &= ~(uint64_t(0xFF) << (8 * word));
      }
    }
    memory.write_strobed(sector, op.data.data(), kSectorBytes, strobe);
  } else {
    // Damaged words fail their beats, unless the fault hides them once
    bool hide_damage = false;
    for (unsigned word = 0; word < 8 && op.supported; ++word)
      if (damaged.count(sector + 8 * word) && faulty(Fault::kOkayOnDamage)) hide_damage = true;
    if (hide_damage) fault_applied_ = true;
    for (unsigned k = 0; k <= op.len; ++k) {
      Beat beat{};
      uint8_t resp = op.resp;
      if (op.supported) {
        const unsigned offset =
            beat_address(op.addr, op.len, op.size, op.burst, k) & (kSectorBytes - 1) & ~31u;
        memory.read_bytes(sector + offset, beat.data(), kBeatBytes);
        for (unsigned word = 0; word < 4; ++word)
          if (damaged.count(sector + offset + 8 * word) && !hide_damage) resp = kRespSlvErr;
      }
      op.beats.push_back(beat);
      op.beat_resp.push_back(resp);
    }
    if (op.supported && faulty(Fault::kCorruptData) && reads_performed_ >= config_.fault_after) {
      fault_applied_ = true;
      op.beats[0][5] ^= 0x5A;
    }
    if (op.supported && faulty(Fault::kShortBurst) && reads_performed_ >= config_.fault_after) {
      fault_applied_ = true;
      op.short_burst = true;
    }
    if (faulty(Fault::kStrayId)) {
      fault_applied_ = true;
      op.stray_id = true;
    }
    ++reads_performed_;
  }
  op.due = bench_.cycle() + 1 + random_.below(config_.latency_max);
}

void SelftestMemorySlave::perform_ready() {
  while (!order_.empty()) {
    OpPtr head = order_.front();
    if (head->write && !head->data_done) return;
    order_.pop_front();
    perform(*head);
    (head->write ? b_queues_ : r_queues_)[head->id].push_back(head);
  }
}

SelftestMemorySlave::OpPtr SelftestMemorySlave::pick(std::array<std::deque<OpPtr>, kIdCount>& queues,
                                                     bool reads, int exclude_id) {
  const uint64_t now = bench_.cycle();
  if (config_.fault == Fault::kStall && responses_ >= config_.fault_after) {
    fault_applied_ = true;
    return nullptr;
  }

  // Younger response of one ID first, once
  const Fault swap = reads ? Fault::kSwapSameIdReads : Fault::kSwapSameIdWrites;
  if (faulty(swap)) {
    for (auto& queue : queues) {
      if (queue.size() < 2 || queue[0]->due > now || queue[1]->due > now) continue;
      OpPtr second = queue[1];
      queue.erase(queue.begin() + 1);
      fault_applied_ = true;
      return second;
    }
  }

  std::vector<unsigned> ready;
  for (unsigned id = 0; id < kIdCount; ++id)
    if (int(id) != exclude_id && !queues[id].empty() && queues[id].front()->due <= now)
      ready.push_back(id);
  if (ready.empty()) return nullptr;
  auto& queue = queues[ready[random_.below(ready.size())]];
  OpPtr chosen = queue.front();
  queue.pop_front();
  return chosen;
}

void SelftestMemorySlave::drive() {
  if (bench_.in_reset()) {
    port_.ar.ready = port_.aw.ready = port_.w.ready = false;
    port_.r.valid = port_.b.valid = false;
    return;
  }

  // Acceptance within the held limit
  port_.ar.ready = held_ < config_.held_limit && random_.chance(config_.arready);
  port_.aw.ready = held_ + (port_.ar.ready ? 1u : 0u) < config_.held_limit &&
                   random_.chance(config_.awready);
  const bool waiting = !awaiting_data_.empty() &&
                       awaiting_data_.front()->accept_cycle < bench_.cycle();
  port_.w.ready = (waiting && random_.chance(config_.wready)) || faulty(Fault::kEarlyWready);
  if (faulty(Fault::kEarlyWready) && !waiting) fault_applied_ = true;

  // Read data
  if (!r_current_) r_current_ = pick(r_queues_, true);
  if (r_current_ && !r_shown_ && !random_.chance(config_.r_gap)) r_shown_ = true;
  port_.r.valid = r_shown_;
  if (r_shown_) {
    Op& op = *r_current_;
    if (r_stalled_ && faulty(Fault::kChangeStalledR)) {
      fault_applied_ = true;
      op.beats[op.sent][0] ^= 0xFF;
    }
    if (r_stalled_ && faulty(Fault::kDropStalledR)) {
      fault_applied_ = true;
      port_.r.valid = false;
    }
    port_.r.id = op.stray_id ? (op.id + 1) & (kIdCount - 1) : op.id;
    port_.r.data = op.beats[op.sent];
    port_.r.resp = op.beat_resp[op.sent];
    port_.r.last = op.sent == op.len || op.short_burst;
  }

  // Write responses
  if (!b_current_) b_current_ = pick(b_queues_, false);
  if (b_current_ && !b_shown_ && !random_.chance(config_.b_gap)) b_shown_ = true;
  port_.b.valid = b_shown_;
  if (b_shown_) {
    port_.b.id = b_current_->id;
    port_.b.resp = b_current_->resp;
  }
}

void SelftestMemorySlave::observe() {
  if (bench_.in_reset()) return;
  r_stalled_ = port_.r.valid && !port_.r.ready;

  // Read beats; a burst may be cut into by another on purpose
  if (port_.r.fire()) {
    Op& op = *r_current_;
    r_shown_ = false;
    ++op.sent;
    if (op.sent == op.len + 1u || op.short_burst) {
      --held_;
      ++responses_;
      r_current_ = r_suspended_;
      r_suspended_.reset();
    } else if (faulty(Fault::kInterleave)) {
      OpPtr other = pick(r_queues_, true, op.id);
      if (other) {
        fault_applied_ = true;
        r_suspended_ = r_current_;
        r_current_ = other;
      }
    }
  }
  if (port_.b.fire()) {
    b_shown_ = false;
    b_current_.reset();
    --held_;
    ++responses_;
  }

  // Write data of older writes
  if (port_.w.fire() && !awaiting_data_.empty()) {
    Op& op = *awaiting_data_.front();
    if (op.supported) {
      const uint64_t address = beat_address(op.addr, op.len, op.size, op.burst, op.w_beats);
      const unsigned offset = address & (kSectorBytes - 1) & ~31u;
      for (unsigned i = 0; i < kBeatBytes; ++i) {
        op.data[offset + i] = port_.w.data[i];
        if ((port_.w.strb >> i) & 1) op.strobe |= uint64_t(1) << (offset + i);
      }
    }
    if (++op.w_beats == op.len + 1u) {
      op.data_done = true;
      awaiting_data_.pop_front();
    }
  }

  // New requests, the read first unless the fault says otherwise
  const bool both = port_.ar.fire() && port_.aw.fire();
  if (both && faulty(Fault::kWriteFirst)) {
    fault_applied_ = true;
    accept(port_.aw, true);
    accept(port_.ar, false);
  } else {
    if (port_.ar.fire()) accept(port_.ar, false);
    if (port_.aw.fire()) accept(port_.aw, true);
  }
  perform_ready();
}

void SelftestMemorySlave::on_reset() {
  order_.clear();
  awaiting_data_.clear();
  for (auto& queue : r_queues_) queue.clear();
  for (auto& queue : b_queues_) queue.clear();
  r_current_.reset();
  r_suspended_.reset();
  b_current_.reset();
  r_shown_ = b_shown_ = r_stalled_ = false;
  held_ = 0;
}

// DRAM master

SelftestDramMaster::SelftestDramMaster(Bench& bench, AxiPins& port, uint64_t seed,
                                       FlatMemory::Fill fill, DownMasterConfig config)
    : reference(std::move(fill)), bench_(bench), port_(port), random_(seed), config_(config) {}

bool SelftestDramMaster::can_issue(const Pending& pending, int* id) const {
  const DownOp& op = pending.op;
  if (!op.ignore_hazard) {
    for (const PendingPtr& other : in_flight_)
      if ((op.write || other->op.write) && overlaps(op, other->op)) return false;
  }
  if (op.force_id >= 0) {
    *id = op.force_id;
    return true;
  }
  const auto& busy = op.write ? writes_by_id_ : reads_by_id_;
  const unsigned first = op.meta ? kMetaIdBit : 0;
  for (unsigned candidate = first; candidate < first + kMetaIdBit; ++candidate)
    if (!busy[candidate]) {
      *id = int(candidate);
      return true;
    }
  return false;
}

void SelftestDramMaster::retire(const PendingPtr& pending) {
  in_flight_.erase(std::find(in_flight_.begin(), in_flight_.end(), pending));
  auto& by_id = pending->op.write ? writes_by_id_ : reads_by_id_;
  if (by_id[pending->id] == pending) by_id[pending->id].reset();
}

void SelftestDramMaster::drive() {
  if (bench_.in_reset()) {
    port_.ar.valid = port_.aw.valid = port_.w.valid = false;
    port_.r.ready = port_.b.ready = false;
    return;
  }

  // Next transaction, in queue order
  int id = 0;
  if (!shown_ && !queue_.empty() && !random_.chance(config_.gap) && can_issue(*queue_.front(), &id)) {
    shown_ = queue_.front();
    queue_.pop_front();
    shown_->id = uint8_t(id);
    in_flight_.push_back(shown_);
    (shown_->op.write ? writes_by_id_ : reads_by_id_)[id] = shown_;
    if (shown_->op.write) {
      w_queue_.push_back(shown_);
      bytes_written_ += uint64_t(shown_->op.beats) * kBeatBytes;
      if (faulty(Fault::kWBeforeAw)) {
        fault_applied_ = true;
        hold_aw_ = true;
      }
    } else {
      bytes_read_ += uint64_t(shown_->op.beats) * kBeatBytes;
      for (unsigned k = 0; k < shown_->op.beats; ++k) {
        Beat beat;
        reference.read_bytes(shown_->op.addr + kBeatBytes * k, beat.data(), kBeatBytes);
        shown_->expect.push_back(beat);
      }
    }
  } else if (hold_aw_) {
    hold_aw_ = false;
  }

  // Address channels
  AxiAddr* shown_channel = nullptr;
  port_.ar.valid = port_.aw.valid = false;
  if (shown_ && !(hold_aw_ && shown_->op.write)) {
    shown_channel = shown_->op.write ? &port_.aw : &port_.ar;
    if (aw_stalled_ && shown_->op.write && faulty(Fault::kChangeStalledAw)) {
      fault_applied_ = true;
      shown_->op.addr += kBlockBytes;
    }
    shown_channel->valid = true;
    shown_channel->id = shown_->id;
    shown_channel->addr = shown_->op.addr;
    shown_channel->len = uint8_t(shown_->op.beats - 1);
    shown_channel->size = 5;
    shown_channel->burst = kBurstIncr;
    shown_channel->lock = 0;
    shown_channel->cache = 0x3;
    shown_channel->prot = 0;
    shown_channel->qos = 0;
  }

  // Write data, never ahead of its AW unless the fault says so
  if (!w_shown_ && !w_queue_.empty() && !random_.chance(config_.w_gap)) w_shown_ = true;
  port_.w.valid = w_shown_;
  if (w_shown_) {
    Pending& head = *w_queue_.front();
    if (head.w_sent == 0 && head.op.beats > 1 && head.bad_beat < 0 &&
        (faulty(Fault::kPartialStrobe) || faulty(Fault::kWrongWlast))) {
      fault_applied_ = true;
      head.bad_beat = 0;
    }
    const bool bad = int(head.w_sent) == head.bad_beat;
    port_.w.data = head.op.data[head.w_sent];
    port_.w.strb = bad && config_.fault == Fault::kPartialStrobe ? 0x0000FFFFu : kAllStrobes;
    port_.w.last = head.w_sent + 1 == head.op.beats || (bad && config_.fault == Fault::kWrongWlast);
  }

  // Responses are taken at once for 256 cycles after reset
  const uint64_t since = bench_.cycles_out_of_reset();
  const bool drain = since < kDrainCycles;
  port_.r.ready = drain || random_.chance(config_.rready);
  port_.b.ready = drain || random_.chance(config_.bready);
  if (faulty(Fault::kNoDrain) && since >= 8 && since < 16) {
    if (since == 15) fault_applied_ = true;
    port_.r.ready = port_.b.ready = false;
  }
}

void SelftestDramMaster::observe() {
  if (bench_.in_reset()) return;
  Errors& errors = bench_.errors();
  aw_stalled_ = port_.aw.valid && !port_.aw.ready;

  // Responses
  if (port_.r.fire()) {
    PendingPtr pending = reads_by_id_[port_.r.id & (kIdCount - 1)];
    if (!pending) {
      errors.fail("selftest.r_id", strf("R with ID 0x%02x and no read outstanding", port_.r.id));
    } else {
      const unsigned beat = pending->r_received++;
      if (port_.r.resp != kRespOkay && !pending->failed) {
        pending->failed = true;
        ++error_responses_;
      }
      if (port_.r.resp == kRespOkay && port_.r.data != pending->expect[beat])
        errors.fail("selftest.r_data",
                    strf("read 0x%012llx beat %u differs from the reference",
                         static_cast<unsigned long long>(pending->op.addr), beat));
      if (pending->r_received == pending->op.beats) {
        ++reads_checked_;
        retire(pending);
      }
    }
  }
  if (port_.b.fire()) {
    PendingPtr pending = writes_by_id_[port_.b.id & (kIdCount - 1)];
    if (!pending) {
      errors.fail("selftest.b_id", strf("B with ID 0x%02x and no write outstanding", port_.b.id));
    } else {
      const uint64_t bytes = uint64_t(pending->op.beats) * kBeatBytes;
      if (port_.b.resp == kRespOkay) {
        for (unsigned k = 0; k < pending->op.beats; ++k)
          reference.write_bytes(pending->op.addr + kBeatBytes * k, pending->op.data[k].data(),
                                kBeatBytes);
      } else {
        ++error_responses_;
        reference.forget_bytes(pending->op.addr, unsigned(bytes));
      }
      retire(pending);
    }
  }

  // Requests and data
  if (port_.ar.fire() || port_.aw.fire()) shown_.reset();
  if (port_.w.fire()) {
    w_shown_ = false;
    Pending& head = *w_queue_.front();
    if (++head.w_sent == head.op.beats) w_queue_.pop_front();
  }
}

void SelftestDramMaster::on_reset() {
  queue_.clear();
  in_flight_.clear();
  w_queue_.clear();
  shown_.reset();
  w_shown_ = aw_stalled_ = hold_aw_ = false;
  reads_by_id_.fill(nullptr);
  writes_by_id_.fill(nullptr);
}

// Register file

SelftestRegisterFile::SelftestRegisterFile(Bench& bench, SlicePins& pins, uint64_t seed,
                                           RegisterFileConfig config)
    : bench_(bench), pins_(pins), random_(seed), config_(config) {
  on_reset();
}

void SelftestRegisterFile::on_reset() {
  active_ = false;
  ctrl_ = ZF_CTRL_RESET;
  irq_status_ = irq_enable_ = raised_ = 0;
  enabled_cycles_ = 0;
  irq_ = false;
}

uint32_t SelftestRegisterFile::read_register(uint16_t offset, bool* error) const {
  const bool init_done = bench_.cycles_out_of_reset() >= config_.init_cycles;
  *error = false;
  switch (offset & 0xFFC) {
    case ZF_REG_ID:
      return ZF_ID_VALUE;
    case ZF_REG_CONFIG:
      return 0x00102040u;
    case ZF_REG_CTRL:
      return ctrl_;
    case ZF_REG_STATUS:
      return (init_done ? ZF_STATUS_INIT_DONE_MASK : 0u) |
             (enabled_cycles_ >= config_.ready_delay ? ZF_STATUS_READY_MASK : 0u);
    case ZF_REG_IRQ_STATUS:
      return irq_status_;
    case ZF_REG_IRQ_ENABLE:
      return irq_enable_;
    default:
      *error = true;
      return 0;
  }
}

bool SelftestRegisterFile::write_register(uint16_t offset, uint32_t value, uint8_t strb) {
  uint32_t mask = 0;
  for (unsigned byte = 0; byte < 4; ++byte)
    if ((strb >> byte) & 1) mask |= 0xFFu << (8 * byte);
  switch (offset & 0xFFC) {
    case ZF_REG_CTRL: {
      const uint32_t writable = ZF_CTRL_ENABLE_MASK | ZF_CTRL_COMP_ENABLE_MASK;
      ctrl_ = (ctrl_ & ~(mask & writable)) | (value & mask & writable);
      return true;
    }
    case ZF_REG_IRQ_STATUS:
      irq_status_ &= ~(value & mask);
      return true;
    case ZF_REG_IRQ_ENABLE:
      irq_enable_ = (irq_enable_ & ~(mask & ZF_IRQ_ALL_MASK)) | (value & mask & ZF_IRQ_ALL_MASK);
      return true;
    default:
      return false;
  }
}

void SelftestRegisterFile::drive() {
  ApbPins& apb = pins_.apb;
  pins_.irq = !bench_.in_reset() && irq_;
  if (bench_.in_reset() || !active_) {
    apb.pready = false;
    apb.pslverr = false;
    apb.prdata = 0;
    return;
  }
  apb.pready = waited_ >= wait_target_;
  bool error = false;
  const uint32_t value = read_register(addr_, &error);
  const bool writable =
      addr_ == ZF_REG_CTRL || addr_ == ZF_REG_IRQ_STATUS || addr_ == ZF_REG_IRQ_ENABLE;
  apb.prdata = write_ ? 0 : value;
  apb.pslverr = apb.pready && (write_ ? !writable : error);
}

void SelftestRegisterFile::observe() {
  if (bench_.in_reset()) return;
  const ApbPins& apb = pins_.apb;

  // Interrupt causes and the registered irq
  irq_status_ |= raised_;
  raised_ = 0;
  irq_ = (irq_status_ & irq_enable_) != 0;
  enabled_cycles_ = (ctrl_ & ZF_CTRL_ENABLE_MASK) &&
                            bench_.cycles_out_of_reset() >= config_.init_cycles
                        ? enabled_cycles_ + 1
                        : 0;

  // Setup phase latches the transfer; access phase completes it
  if (apb.psel && !apb.penable) {
    active_ = true;
    waited_ = 0;
    wait_target_ = config_.fixed_wait ? config_.max_wait
                                      : unsigned(random_.below(config_.max_wait + 1));
    write_ = apb.pwrite;
    addr_ = apb.paddr & 0xFFC;
    wdata_ = apb.pwdata;
    strb_ = apb.pstrb;
  } else if (active_ && apb.psel && apb.penable) {
    if (!apb.pready) {
      ++waited_;
      return;
    }
    if (write_) write_register(addr_, wdata_, strb_);
    active_ = false;
  }
}

// Variant U image builder

uint64_t UImageBuilder::allocate(unsigned capacity) {
  // Runs stay inside one page; the remainder before a boundary is skipped
  const uint64_t per_page = 4096 / kBeatBytes;
  if (next_segment_ % per_page + capacity > per_page)
    next_segment_ += per_page - next_segment_ % per_page;
  const uint64_t base = next_segment_;
  next_segment_ += capacity;
  return base;
}

uint64_t UImageBuilder::entry(uint64_t block_addr) const {
  const uint64_t index = block_addr / kBlockBytes;
  return index < entries_.size() ? entries_[index] : 0;
}

std::vector<UImageBuilder::Write> UImageBuilder::store(uint64_t block_addr,
                                                       const codec::Block& block) {
  const uint64_t index = block_addr / kBlockBytes;
  if (entries_.size() <= index) entries_.resize(index + 1, 0);
  const codec::Encoded encoded = codec::compress(block);

  // Keep the run when it fits, else take a run of exactly the size or of 4
  uint64_t old = entries_[index];
  unsigned capacity = unsigned((old & ZF_SMT_CAPACITY_MASK) >> ZF_SMT_CAPACITY_SHIFT);
  uint64_t run = (old & ZF_SMT_RUN_BASE_MASK) >> ZF_SMT_RUN_BASE_SHIFT;
  if (encoded.size > capacity) {
    capacity = capacity ? 4 : encoded.size;
    run = allocate(capacity);
  }
  const uint64_t value = (uint64_t(encoded.size) << ZF_SMT_SIZE_SHIFT) |
                         (uint64_t(capacity) << ZF_SMT_CAPACITY_SHIFT) |
                         ((run << ZF_SMT_RUN_BASE_SHIFT) & ZF_SMT_RUN_BASE_MASK);
  entries_[index] = capacity ? value : 0;

  std::vector<Write> writes;
  if (encoded.size) {
    Write segments{layout_.heap_base + kBeatBytes * run, {}};
    segments.bytes.assign(encoded.bytes.begin(), encoded.bytes.begin() + kBeatBytes * encoded.size);
    writes.push_back(segments);
  }

  // The SMT line holding the entry
  const uint64_t first = index & ~uint64_t(3);
  Write line{layout_.smt_base + 8 * first, std::vector<uint8_t>(kBeatBytes, 0)};
  for (unsigned i = 0; i < 4; ++i) {
    const uint64_t word = first + i < entries_.size() ? entries_[first + i] : 0;
    for (unsigned b = 0; b < 8; ++b) line.bytes[8 * i + b] = uint8_t(word >> (8 * b));
  }
  writes.push_back(line);
  return writes;
}

codec::Block random_block(Random& random) {
  codec::Block block{};
  switch (random.below(6)) {
    case 0:
      break;
    case 1: {
      const uint32_t word = uint32_t(random.next());
      for (unsigned i = 0; i < 32; ++i) std::memcpy(&block[4 * i], &word, 4);
      break;
    }
    case 2: {
      const uint64_t start = random.below(1000);
      for (unsigned i = 0; i < 16; ++i) {
        const uint64_t value = start + i;
        std::memcpy(&block[8 * i], &value, 8);
      }
      break;
    }
    case 3: {
      const uint32_t pair[2] = {uint32_t(random.next()), uint32_t(random.next())};
      for (unsigned i = 0; i < 32; ++i) std::memcpy(&block[4 * i], &pair[i % 2], 4);
      break;
    }
    case 4: {
      const unsigned words = unsigned(random.range(1, 24));
      for (unsigned i = 0; i < words; ++i) {
        const uint32_t value = uint32_t(random.next()) | 1;
        std::memcpy(&block[4 * i], &value, 4);
      }
      break;
    }
    default:
      for (uint8_t& byte : block) byte = uint8_t(random.next());
  }
  return block;
}

}  // namespace zf::selftest
