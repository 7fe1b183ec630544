// Upstream monitor and flat-memory scoreboard

#include "zf_scoreboard.h"

namespace zf::harness {

namespace {

std::string describe(const UpTxn& txn) {
  return strf("%s id %u addr 0x%012llx len %u size %u burst %u (accepted cycle %llu)",
              txn.write ? "write" : "read", txn.id, static_cast<unsigned long long>(txn.addr),
              txn.len, txn.size, txn.burst, static_cast<unsigned long long>(txn.accept_cycle));
}

uint64_t word_mask(unsigned word) { return uint64_t(0xFF) << (8 * word); }

}  // namespace

bool UpstreamScoreboard::supported_form(const AxiAddr& request) {
  if (request.len != 1 || request.size != 5) return false;
  if (request.burst == kBurstIncr) return request.addr % kSectorBytes == 0;
  if (request.burst == kBurstWrap) return request.addr % kBeatBytes == 0;
  return false;
}

Outcome UpstreamScoreboard::damage_outcome(const UpTxn& txn) {
  Outcome outcome;
  if (damaged_.empty()) return outcome;
  const uint64_t sector = txn.sector();

  // Read: beats holding a damaged word must fail
  if (!txn.write) {
    for (unsigned word = 0; word < 8; ++word)
      if (damaged(sector + 8 * word)) outcome.error_bytes |= word_mask(word);
    if (outcome.error_bytes) outcome.resp = Expect::kEither;
    return outcome;
  }

  // Write: full strobes repair a word, partial strobes leave it damaged
  for (unsigned word = 0; word < 8; ++word) {
    if (!damaged(sector + 8 * word)) continue;
    const unsigned strobes = (txn.strobe >> (8 * word)) & 0xFF;
    if (strobes == 0xFF) {
      damaged_.erase(sector + 8 * word);
    } else if (strobes) {
      outcome.resp = Expect::kSlverr;
      outcome.unknown_bytes |= word_mask(word);
    } else if (outcome.resp == Expect::kOkay) {
      outcome.resp = Expect::kEither;
    }
  }
  return outcome;
}

bool UpstreamScoreboard::resp_ok(Expect expect, uint8_t resp) const {
  switch (expect) {
    case Expect::kOkay:
      return resp == kRespOkay;
    case Expect::kSlverr:
      return resp == kRespSlvErr;
    default:
      return resp == kRespOkay || resp == kRespSlvErr;
  }
}

UpstreamScoreboard::TxnPtr UpstreamScoreboard::accept(const AxiAddr& pins, bool write) {
  auto txn = std::make_shared<UpTxn>();
  txn->write = write;
  txn->id = pins.id & (kIdCount - 1);
  txn->addr = pins.addr & kAddrMask;
  txn->len = pins.len;
  txn->size = pins.size;
  txn->burst = pins.burst;
  txn->supported = supported_form(pins) && (!covered_limit_ || txn->addr < covered_limit_);
  txn->accept_cycle = bench_.cycle();
  txn->serial = serial_++;
  ++held_;
  if (write) {
    writes_[txn->id].push_back(txn);
    awaiting_data_.push_back(txn);
    return txn;
  }

  // Read: snapshot the sector, then wait for older writes without data
  reads_[txn->id].push_back(txn);
  if (!txn->supported) return txn;
  txn->outcome = hook_ ? hook_(*txn) : damage_outcome(*txn);
  const uint64_t sector = txn->sector();
  for (unsigned i = 0; i < kSectorBytes; ++i) {
    txn->expect[i] = memory_.read(sector + i);
    txn->unknown[i] = !memory_.known(sector + i);
  }
  for (const TxnPtr& older : awaiting_data_) {
    if (older->supported && older->sector() == sector) {
      older->dependents.push_back(txn);
      ++txn->waits;
    }
  }
  if (txn->waits) ++reads_waited_;
  return txn;
}

void UpstreamScoreboard::perform_write(UpTxn& txn) {
  const uint64_t sector = txn.sector();
  uint64_t damaged_before = 0;
  for (unsigned word = 0; word < 8; ++word)
    if (damaged(sector + 8 * word)) damaged_before |= word_mask(word);
  txn.outcome = hook_ ? hook_(txn) : damage_outcome(txn);

  // Bytes written and bytes left undefined
  uint64_t written = 0;
  uint64_t unknown = txn.outcome.unknown_bytes;
  if (txn.outcome.effect == WriteEffect::kApply) written = txn.strobe & ~unknown;
  if (txn.outcome.effect == WriteEffect::kUnknown) unknown |= txn.strobe;
  memory_.write_strobed(sector, txn.data.data(), kSectorBytes, written);
  for (unsigned i = 0; i < kSectorBytes; ++i)
    if ((unknown >> i) & 1) memory_.forget(sector + i);

  // Younger reads already accepted see this write
  for (const TxnPtr& read : txn.dependents) {
    for (unsigned i = 0; i < kSectorBytes; ++i) {
      if ((written >> i) & 1) {
        read->expect[i] = txn.data[i];
        read->unknown[i] = false;
      }
      if ((unknown >> i) & 1) read->unknown[i] = true;
    }
    if (!hook_ && damaged_before) read->outcome = damage_outcome(*read);
    --read->waits;
  }
  txn.dependents.clear();
}

void UpstreamScoreboard::write_beat() {
  if (awaiting_data_.empty() || awaiting_data_.front()->accept_cycle >= bench_.cycle()) {
    bench_.errors().fail("up_sb.w.before_aw", "W beat accepted with no write accepted earlier");
    return;
  }
  TxnPtr txn = awaiting_data_.front();
  if (txn->supported) {
    const uint64_t address = beat_address(txn->addr, txn->len, txn->size, txn->burst, txn->beats);
    const unsigned offset = address & (kSectorBytes - 1) & ~31u;
    for (unsigned i = 0; i < kBeatBytes; ++i) {
      txn->data[offset + i] = port_.w.data[i];
      if ((port_.w.strb >> i) & 1) txn->strobe |= uint64_t(1) << (offset + i);
    }
  }
  if (++txn->beats < txn->len + 1u) return;
  txn->data_done = true;
  awaiting_data_.pop_front();
  if (txn->supported) perform_write(*txn);
}

void UpstreamScoreboard::read_beat() {
  Errors& errors = bench_.errors();
  auto& queue = reads_[port_.r.id & (kIdCount - 1)];
  if (queue.empty()) return;
  TxnPtr txn = queue.front();
  const unsigned beat = txn->beats;

  if (!txn->supported) {
    if (port_.r.resp != kRespSlvErr)
      errors.fail("up_sb.r.unsupported_resp",
                  strf("%s beat %u: resp %u, SLVERR expected", describe(*txn).c_str(), beat,
                       port_.r.resp));
    bool zero = true;
    for (uint8_t byte : port_.r.data) zero = zero && byte == 0;
    if (!zero)
      errors.fail("up_sb.r.unsupported_data",
                  strf("%s beat %u: data not zero", describe(*txn).c_str(), beat));
  } else {
    if (txn->waits && !txn->early_reported) {
      txn->early_reported = true;
      errors.fail("up_sb.r.before_write_data",
                  strf("%s answered before the data of an older write to its sector",
                       describe(*txn).c_str()));
    }
    const unsigned offset =
        beat_address(txn->addr, txn->len, txn->size, txn->burst, beat) & (kSectorBytes - 1) & ~31u;
    const uint64_t beat_bytes = uint64_t(0xFFFFFFFFu) << offset;
    const Expect expect =
        (txn->outcome.error_bytes & beat_bytes) ? Expect::kSlverr : txn->outcome.resp;
    if (!resp_ok(expect, port_.r.resp))
      errors.fail("up_sb.r.resp", strf("%s beat %u: resp %u", describe(*txn).c_str(), beat,
                                       port_.r.resp));
    if (port_.r.resp == kRespOkay) {
      unsigned wrong = 0;
      int first = -1;
      for (unsigned i = 0; i < kBeatBytes; ++i) {
        if (txn->unknown[offset + i] || port_.r.data[i] == txn->expect[offset + i]) continue;
        if (first < 0) first = int(i);
        ++wrong;
      }
      if (wrong)
        errors.fail("up_sb.r.data",
                    strf("%s beat %u: %u bytes differ, first at 0x%012llx got %02x expected %02x",
                         describe(*txn).c_str(), beat, wrong,
                         static_cast<unsigned long long>(txn->sector() + offset + first),
                         port_.r.data[first], txn->expect[offset + first]));
    }
  }

  if (++txn->beats < txn->len + 1u) return;
  queue.pop_front();
  --held_;
  ++(txn->supported ? reads_checked_ : unsupported_checked_);
}

void UpstreamScoreboard::write_response() {
  Errors& errors = bench_.errors();
  auto& queue = writes_[port_.b.id & (kIdCount - 1)];
  if (queue.empty()) return;
  TxnPtr txn = queue.front();
  queue.pop_front();
  --held_;
  if (!txn->data_done)
    errors.fail("up_sb.b.before_data", strf("%s answered before its data", describe(*txn).c_str()));
  if (!txn->supported) {
    ++unsupported_checked_;
    if (port_.b.resp != kRespSlvErr)
      errors.fail("up_sb.b.unsupported_resp",
                  strf("%s: resp %u, SLVERR expected", describe(*txn).c_str(), port_.b.resp));
    return;
  }
  ++writes_checked_;
  if (!resp_ok(txn->outcome.resp, port_.b.resp))
    errors.fail("up_sb.b.resp", strf("%s: resp %u", describe(*txn).c_str(), port_.b.resp));
}

void UpstreamScoreboard::observe() {
  if (bench_.in_reset()) return;
  Errors& errors = bench_.errors();
  const unsigned held_before = held_;

  // wready only while an accepted write waits for data
  const bool waiting = !awaiting_data_.empty() &&
                       awaiting_data_.front()->accept_cycle < bench_.cycle();
  if (slice_rules_ && port_.w.ready && !waiting)
    errors.fail("up_sb.w.ready_without_write", "wready high with no accepted write waiting");

  // Data and responses belong to requests of earlier cycles
  if (port_.w.fire()) write_beat();
  if (port_.r.fire()) read_beat();
  if (port_.b.fire()) write_response();

  // The read is the older one when AR and AW meet
  const unsigned accepts = (port_.ar.fire() ? 1 : 0) + (port_.aw.fire() ? 1 : 0);
  if (slice_rules_ && accepts && held_before + accepts > kHeldLimit)
    errors.fail("up_sb.flow.over_64", strf("request accepted with %u held", held_before));
  if (port_.ar.fire()) accept(port_.ar, false);
  if (port_.aw.fire()) accept(port_.aw, true);
}

void UpstreamScoreboard::finish() {
  if (!held_) return;
  for (const auto& queues : {&reads_, &writes_})
    for (const auto& queue : *queues)
      if (!queue.empty()) {
        bench_.errors().fail("up_sb.unanswered", strf("%u requests unanswered, first %s", held_,
                                                      describe(*queue.front()).c_str()));
        return;
      }
}

void UpstreamScoreboard::on_reset() {
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : writes_) queue.clear();
  awaiting_data_.clear();
  held_ = 0;
}

}  // namespace zf::harness
