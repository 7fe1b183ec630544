// Downstream DRAM model

#include "zf_dram.h"

#include <algorithm>

namespace zf::harness {

namespace {

constexpr uint8_t kMetaIdBit = 0x20;
constexpr uint8_t kDramCache = 0x3;
constexpr uint64_t kPageBytes = 4096;
constexpr unsigned kDrainFrom = 4;
constexpr unsigned kDrainUntil = 256;
constexpr uint8_t kErrorFill = 0xA5;

bool overlaps(uint64_t base_a, uint64_t bytes_a, uint64_t base_b, uint64_t bytes_b) {
  return base_a < base_b + bytes_b && base_b < base_a + bytes_a;
}

bool inside(uint64_t addr, uint64_t bytes, uint64_t base, uint64_t size) {
  return addr >= base && addr + bytes <= base + size;
}

}  // namespace

DramModel::DramModel(Bench& bench, AxiPins& port, uint64_t seed, DramConfig config)
    : bench_(bench), port_(port), random_(seed), config_(config) {}

void DramModel::clear_counters() {
  bytes_read_ = bytes_written_ = meta_bytes_read_ = meta_bytes_written_ = 0;
  reads_ = writes_ = error_responses_ = 0;
}

unsigned DramModel::block_reads_outstanding() const {
  return unsigned(std::count_if(read_list_.begin(), read_list_.end(),
                                [](const TxnPtr& txn) { return !(txn->id & kMetaIdBit); }));
}

unsigned DramModel::stale_outstanding() const {
  auto stale = [](const TxnPtr& txn) { return txn->stale; };
  return unsigned(std::count_if(read_list_.begin(), read_list_.end(), stale) +
                  std::count_if(write_list_.begin(), write_list_.end(), stale));
}

unsigned DramModel::latency() {
  return unsigned(random_.range(config_.latency_min,
                                std::max(config_.latency_min, config_.latency_max)));
}

uint8_t DramModel::error_for(const Txn& txn) {
  for (DramErrorRule& rule : rules_) {
    if (!(txn.write ? rule.writes : rule.reads)) continue;
    if (!overlaps(txn.addr, txn.bytes(), rule.base, rule.bytes)) continue;
    if (rule.count == 1) rule.reads = rule.writes = false;
    if (rule.count > 1) --rule.count;
    ++error_responses_;
    return rule.resp;
  }
  return kRespOkay;
}

void DramModel::check_request(const AxiAddr& request, bool write) {
  if (config_.format == DramFormat::kGeneric) return;
  Errors& errors = bench_.errors();
  const std::string what = strf("%s id 0x%02x addr 0x%012llx len %u", write ? "AW" : "AR",
                                request.id, static_cast<unsigned long long>(request.addr),
                                request.len);
  const uint64_t bytes = uint64_t(request.len + 1) * kBeatBytes;

  // Common rules
  if (request.burst != kBurstIncr) errors.fail("dram.burst", what + ": burst not INCR");
  if (request.size != 5) errors.fail("dram.size", what + ": size not 32 bytes");
  if (request.len > 3) errors.fail("dram.len", what + ": more than 4 beats");
  if (request.addr % kBeatBytes) errors.fail("dram.align", what + ": not 32-byte aligned");
  if (request.addr % kPageBytes + bytes > kPageBytes)
    errors.fail("dram.cross_4k", what + ": crosses a 4 KiB boundary");
  if (request.lock || request.cache != kDramCache || request.prot || request.qos)
    errors.fail("dram.attr", what + ": lock, cache, prot or qos not as specified");

  // Variant C: whole raw blocks only
  const bool meta = request.id & kMetaIdBit;
  if (config_.format == DramFormat::kVariantC) {
    if (request.len != 3 || request.addr % kBlockBytes)
      errors.fail("dram.c_format", what + ": not a 128-byte aligned 4-beat burst");
    if (meta) errors.fail("dram.c_id", what + ": ID bit 5 set");
    return;
  }

  // Variant U: metadata beats and heap runs
  if (meta && request.len != 0) errors.fail("dram.u_meta_len", what + ": metadata of several beats");
  if (!config_.check_layout) return;
  const ULayout& layout = config_.layout;
  if (meta) {
    if (!inside(request.addr, bytes, layout.smt_base, layout.smt_bytes()) &&
        !inside(request.addr, bytes, layout.stack_base, layout.stack_bytes()))
      errors.fail("dram.u_region", what + ": metadata outside the SMT and stack regions");
  } else if (!inside(request.addr, bytes, layout.heap_base, layout.heap_limit - layout.heap_base)) {
    errors.fail("dram.u_region", what + ": block data outside the heap");
  }
}

void DramModel::check_overlap(const Txn& txn) {
  if (!config_.no_overlap) return;
  auto clash = [&](const std::deque<TxnPtr>& list, const char* kind) {
    for (const TxnPtr& other : list)
      if (overlaps(txn.addr, txn.bytes(), other->addr, other->bytes())) {
        bench_.errors().fail(
            "dram.overlap",
            strf("%s id 0x%02x addr 0x%012llx overlaps outstanding %s id 0x%02x addr 0x%012llx",
                 txn.write ? "write" : "read", txn.id, static_cast<unsigned long long>(txn.addr),
                 kind, other->id, static_cast<unsigned long long>(other->addr)));
        return;
      }
  };
  clash(write_list_, "write");
  if (txn.write) clash(read_list_, "read");
}

DramModel::TxnPtr DramModel::pick(std::deque<TxnPtr>& list, const TxnPtr& avoid) {
  const uint64_t now = bench_.cycle();
  std::vector<TxnPtr> ready;
  uint64_t seen = 0;
  for (const TxnPtr& txn : list) {
    const uint64_t bit = uint64_t(1) << (txn->id & (kIdCount - 1));
    const bool first_of_id = !(seen & bit);
    seen |= bit;
    const bool due = txn->due <= now && (!txn->write || txn->data_done);
    if (!config_.reorder) {
      if (due) ready.push_back(txn);
      break;
    }
    if (first_of_id && due) ready.push_back(txn);
  }
  if (ready.empty()) return nullptr;
  if (avoid && ready.size() > 1) ready.erase(std::remove(ready.begin(), ready.end(), avoid), ready.end());
  TxnPtr chosen = ready[random_.below(ready.size())];
  const bool started = !chosen->write && chosen->beats != 0;
  if (chosen != list.front() && !started) ++overtakes_;
  return chosen;
}

void DramModel::drive() {
  if (bench_.in_reset()) {
    port_.ar.ready = port_.aw.ready = port_.w.ready = false;
    port_.r.valid = config_.survive_reset && r_shown_;
    port_.b.valid = config_.survive_reset && b_shown_;
    return;
  }
  port_.ar.ready = random_.chance(config_.arready);
  port_.aw.ready = random_.chance(config_.awready);
  port_.w.ready = random_.chance(config_.wready);

  // Read data, one burst at a time unless interleaved
  if (!r_current_) r_current_ = pick(read_list_, config_.interleave ? r_last_ : nullptr);
  if (r_current_ && !r_shown_ && !random_.chance(config_.r_gap)) r_shown_ = true;
  port_.r.valid = r_shown_;
  if (r_shown_) {
    port_.r.id = r_current_->id;
    port_.r.data = r_current_->data[r_current_->beats];
    port_.r.resp = r_current_->resp;
    port_.r.last = r_current_->beats == r_current_->len;
  }

  // Write responses
  if (!b_current_) b_current_ = pick(write_list_);
  if (b_current_ && !b_shown_ && !random_.chance(config_.b_gap)) b_shown_ = true;
  port_.b.valid = b_shown_;
  if (b_shown_) {
    port_.b.id = b_current_->id;
    port_.b.resp = b_current_->resp;
  }
}

void DramModel::add_write_beat(Txn& txn, const Beat& data, uint32_t strb, bool last) {
  const unsigned beat = txn.beats++;
  if (txn.id & kMetaIdBit) meta_bytes_written_ += kBeatBytes;
  if (last != (beat == txn.len))
    bench_.errors().fail("dram.wlast", strf("write id 0x%02x beat %u of %u: wlast %d", txn.id,
                                            beat, txn.len + 1u, int(last)));
  txn.data.push_back(data);
  txn.strb.push_back(strb);
  if (txn.beats < txn.len + 1u) return;

  // Last beat: land the data, then answer after the latency
  txn.data_done = true;
  awaiting_data_.pop_front();
  txn.due = bench_.cycle() + latency();
  if (txn.resp != kRespOkay) return;
  for (unsigned k = 0; k <= txn.len; ++k) {
    const uint64_t address = beat_address(txn.addr, txn.len, txn.size, txn.burst, k);
    memory_.write_strobed(address & ~uint64_t(kBeatBytes - 1), txn.data[k].data(), kBeatBytes,
                          txn.strb[k]);
  }
}

void DramModel::accept_read() {
  check_request(port_.ar, false);
  auto txn = std::make_shared<Txn>();
  txn->id = port_.ar.id & (kIdCount - 1);
  txn->addr = port_.ar.addr & kAddrMask;
  txn->len = port_.ar.len;
  txn->size = port_.ar.size;
  txn->burst = port_.ar.burst;
  txn->serial = serial_++;
  txn->due = bench_.cycle() + latency();
  if (config_.unique_ids && reads_per_id_[txn->id])
    bench_.errors().fail("dram.id_reuse", strf("read ID 0x%02x reused while outstanding", txn->id));
  check_overlap(*txn);
  txn->resp = error_for(*txn);

  for (unsigned k = 0; k <= txn->len; ++k) {
    Beat beat;
    const uint64_t address = beat_address(txn->addr, txn->len, txn->size, txn->burst, k);
    memory_.read_bytes(address & ~uint64_t(kBeatBytes - 1), beat.data(), kBeatBytes);
    if (txn->resp != kRespOkay) beat.fill(kErrorFill);
    txn->data.push_back(beat);
  }
  const uint64_t bytes = uint64_t(txn->len + 1) * kBeatBytes;
  bytes_read_ += bytes;
  if (txn->id & kMetaIdBit) meta_bytes_read_ += bytes;
  ++reads_;
  ++reads_per_id_[txn->id];
  read_list_.push_back(txn);
}

void DramModel::accept_write() {
  check_request(port_.aw, true);
  auto txn = std::make_shared<Txn>();
  txn->write = true;
  txn->id = port_.aw.id & (kIdCount - 1);
  txn->addr = port_.aw.addr & kAddrMask;
  txn->len = port_.aw.len;
  txn->size = port_.aw.size;
  txn->burst = port_.aw.burst;
  txn->serial = serial_++;
  txn->due = ~uint64_t(0);
  if (config_.unique_ids && writes_per_id_[txn->id])
    bench_.errors().fail("dram.id_reuse",
                         strf("write ID 0x%02x reused while outstanding", txn->id));
  check_overlap(*txn);
  txn->resp = error_for(*txn);
  ++writes_;
  ++writes_per_id_[txn->id];
  write_list_.push_back(txn);
  awaiting_data_.push_back(txn);

  // Beats that came before their AW
  while (!early_beats_.empty() && !awaiting_data_.empty()) {
    const EarlyBeat beat = early_beats_.front();
    early_beats_.pop_front();
    add_write_beat(*awaiting_data_.front(), beat.data, beat.strb, beat.last);
  }
}

void DramModel::observe() {
  if (bench_.in_reset()) {
    drain_reported_ = false;
    return;
  }
  Errors& errors = bench_.errors();

  // Responses of the slice before reset are drained
  const uint64_t since = bench_.cycles_out_of_reset();
  if (config_.check_reset_drain && since >= kDrainFrom && since < kDrainUntil &&
      !(port_.r.ready && port_.b.ready) && !drain_reported_) {
    drain_reported_ = true;
    errors.fail("dram.reset_drain", strf("rready or bready low %llu cycles after reset",
                                         static_cast<unsigned long long>(since)));
  }

  // Responses
  if (port_.r.fire()) {
    r_shown_ = false;
    if (r_current_->stale) ++stale_beats_;
    if (r_last_ && r_last_ != r_current_ && r_last_->beats <= r_last_->len) ++interleaved_beats_;
    r_last_ = r_current_;
    if (++r_current_->beats == r_current_->len + 1u) {
      read_list_.erase(std::find(read_list_.begin(), read_list_.end(), r_current_));
      --reads_per_id_[r_current_->id];
      r_current_.reset();
    } else if (config_.interleave) {
      r_current_.reset();
    }
  }
  if (port_.b.fire()) {
    b_shown_ = false;
    if (b_current_->stale) ++stale_responses_;
    write_list_.erase(std::find(write_list_.begin(), write_list_.end(), b_current_));
    --writes_per_id_[b_current_->id];
    b_current_.reset();
  }

  // Write data, no earlier than its AW: a beat needs an accepted AW still
  // short of data, or the AW shown now with room for it
  if (port_.w.valid) {
    const bool legal = !awaiting_data_.empty() ||
                       (port_.aw.valid && early_beats_.size() < port_.aw.len + 1u);
    if (!legal && !w_early_reported_)
      errors.fail("dram.w_before_aw", "wvalid asserted before the AW of its burst");
    w_early_reported_ = !legal;
  }
  if (port_.w.fire()) {
    if (config_.format != DramFormat::kGeneric && port_.w.strb != kAllStrobes)
      errors.fail("dram.wstrb", strf("wstrb 0x%08x, all ones expected", port_.w.strb));
    bytes_written_ += kBeatBytes;
    if (!awaiting_data_.empty())
      add_write_beat(*awaiting_data_.front(), port_.w.data, port_.w.strb, port_.w.last);
    else
      early_beats_.push_back({port_.w.data, port_.w.strb, port_.w.last});
  }

  // Requests; this cycle's completions are already retired
  if (port_.ar.fire()) accept_read();
  if (port_.aw.fire()) accept_write();
}

void DramModel::on_reset() {
  if (config_.survive_reset) {
    // Old transactions stay and are answered after the reset. A write still
    // short of data would take the beats of a later write, so it is an error.
    if (!awaiting_data_.empty())
      bench_.errors().fail("dram.cut_write",
                           strf("reset with %zu write bursts short of data", awaiting_data_.size()));
    for (const TxnPtr& txn : awaiting_data_) {
      write_list_.erase(std::find(write_list_.begin(), write_list_.end(), txn));
      --writes_per_id_[txn->id];
    }
    awaiting_data_.clear();
    early_beats_.clear();
    for (const TxnPtr& txn : read_list_) txn->stale = true;
    for (const TxnPtr& txn : write_list_) txn->stale = true;
    w_early_reported_ = false;
    return;
  }
  r_last_.reset();
  read_list_.clear();
  write_list_.clear();
  awaiting_data_.clear();
  early_beats_.clear();
  reads_per_id_.fill(0);
  writes_per_id_.fill(0);
  r_current_.reset();
  b_current_.reset();
  r_shown_ = b_shown_ = false;
  w_early_reported_ = false;
}

}  // namespace zf::harness
