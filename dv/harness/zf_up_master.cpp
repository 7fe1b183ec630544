// Upstream AXI4 master

#include "zf_up_master.h"

#include <cstring>

namespace zf::harness {

UpRequest UpRequest::read(uint8_t id, uint64_t addr, uint8_t burst) {
  UpRequest request;
  request.id = id;
  request.addr = addr;
  request.burst = burst;
  return request;
}

UpRequest UpRequest::write_sector(uint8_t id, uint64_t addr, const uint8_t* data, uint64_t strobe,
                                  uint8_t burst) {
  UpRequest request = read(id, addr, burst);
  request.write = true;
  for (unsigned k = 0; k < 2; ++k) {
    const unsigned offset = beat_address(addr, 1, 5, burst, k) & (kSectorBytes - 1) & ~31u;
    Beat beat;
    std::memcpy(beat.data(), data + offset, kBeatBytes);
    request.data.push_back(beat);
    request.strb.push_back(uint32_t(strobe >> offset));
  }
  return request;
}

UpRequest UpRequest::raw(bool write, uint8_t id, uint64_t addr, uint8_t len, uint8_t size,
                         uint8_t burst) {
  UpRequest request;
  request.write = write;
  request.id = id;
  request.addr = addr;
  request.len = len;
  request.size = size;
  request.burst = burst;
  if (write) {
    request.data.assign(len + 1u, Beat{});
    request.strb.assign(len + 1u, kAllStrobes);
  }
  return request;
}

UpstreamMaster::UpstreamMaster(Bench& bench, AxiPins& port, uint64_t seed, UpMasterConfig config)
    : bench_(bench), port_(port), random_(seed), config_(config) {}

void UpstreamMaster::push(const UpRequest& request) {
  auto pending = std::make_shared<Pending>();
  pending->request = request;
  pending->completion.request = request;
  (request.write ? aw_queue_ : ar_queue_).push_back(pending);
}

unsigned UpstreamMaster::queued() const {
  return unsigned(ar_queue_.size() + aw_queue_.size()) + (ar_shown_ ? 1 : 0) +
         (aw_shown_ ? 1 : 0);
}

bool UpstreamMaster::may_issue() const {
  if (!config_.max_outstanding) return true;
  return outstanding_ + (ar_shown_ ? 1u : 0u) + (aw_shown_ ? 1u : 0u) < config_.max_outstanding;
}

static void show_address(AxiAddr& pins, const UpRequest* request) {
  pins.valid = request != nullptr;
  if (!request) return;
  // Drive only the port's ID bits. The model does not truncate an input, so a wider
  // value would spill into the neighbouring fields of the request.
  pins.id = request->id & (kIdCount - 1);
  pins.addr = request->addr & kAddrMask;
  pins.len = request->len;
  pins.size = request->size;
  pins.burst = request->burst;
  pins.lock = request->lock;
  pins.cache = request->cache;
  pins.prot = request->prot;
  pins.qos = request->qos;
}

void UpstreamMaster::drive() {
  if (bench_.in_reset()) {
    port_.ar.valid = port_.aw.valid = port_.w.valid = false;
    port_.r.ready = port_.b.ready = false;
    return;
  }

  // Pick the next address of each channel
  if (!ar_shown_ && !ar_queue_.empty() && may_issue() && !random_.chance(config_.ar_gap)) {
    ar_shown_ = ar_queue_.front();
    ar_queue_.pop_front();
  }
  if (!aw_shown_ && !aw_queue_.empty() && may_issue() && !random_.chance(config_.aw_gap)) {
    aw_shown_ = aw_queue_.front();
    aw_queue_.pop_front();
    aw_shown_->aw_shown = true;
    w_queue_.push_back(aw_shown_);
  }
  show_address(port_.ar, ar_shown_ ? &ar_shown_->request : nullptr);
  show_address(port_.aw, aw_shown_ ? &aw_shown_->request : nullptr);

  // Write data in AW order
  if (!w_shown_ && !w_queue_.empty()) {
    const Pending& head = *w_queue_.front();
    const bool allowed = head.aw_done || (config_.early_w && head.aw_shown);
    if (allowed && !random_.chance(config_.w_gap)) w_shown_ = true;
  }
  port_.w.valid = w_shown_;
  if (w_shown_) {
    const Pending& head = *w_queue_.front();
    port_.w.data = head.request.data[head.w_sent];
    port_.w.strb = head.request.strb[head.w_sent];
    port_.w.last = head.w_sent == head.request.len;
  }

  // Response back-pressure
  port_.r.ready = !hold_ && random_.chance(config_.rready);
  port_.b.ready = !hold_ && random_.chance(config_.bready);
}

void UpstreamMaster::complete(const PendingPtr& pending) {
  --outstanding_;
  pending->completion.done_cycle = bench_.cycle();
  if (pending->request.write)
    ++writes_done_;
  else
    ++reads_done_;
  if (on_complete) on_complete(pending->completion);
}

void UpstreamMaster::observe() {
  if (bench_.in_reset()) return;
  Errors& errors = bench_.errors();

  // Responses
  if (port_.r.fire()) {
    const uint8_t id = port_.r.id & (kIdCount - 1);
    if (r_in_burst_ && id != r_burst_id_)
      errors.fail("up.r.interleave", strf("R beat of ID %u inside the burst of ID %u", id,
                                          r_burst_id_));
    auto& queue = reads_[id];
    if (queue.empty()) {
      errors.fail("up.r.unexpected_id", strf("R beat with ID %u and no read outstanding", id));
    } else {
      PendingPtr head = queue.front();
      const size_t beat = head->completion.data.size();
      head->completion.data.push_back(port_.r.data);
      head->completion.resp.push_back(port_.r.resp);
      const bool last = beat == head->request.len;
      if (port_.r.last != last)
        errors.fail("up.r.last", strf("ID %u beat %zu of %u: rlast %d", id, beat,
                                      head->request.len + 1u, int(port_.r.last)));
      r_in_burst_ = !last;
      r_burst_id_ = id;
      if (last) {
        queue.pop_front();
        complete(head);
      }
    }
  }
  if (port_.b.fire()) {
    const uint8_t id = port_.b.id & (kIdCount - 1);
    auto& queue = writes_[id];
    if (queue.empty()) {
      errors.fail("up.b.unexpected_id", strf("B with ID %u and no write outstanding", id));
    } else {
      PendingPtr head = queue.front();
      queue.pop_front();
      if (head->w_sent < head->request.len + 1u)
        errors.fail("up.b.before_w", strf("B for ID %u after %u of %u W beats", id, head->w_sent,
                                          head->request.len + 1u));
      head->completion.resp.push_back(port_.b.resp);
      complete(head);
    }
  }

  // Requests and write data
  if (port_.ar.fire()) {
    ar_shown_->completion.accept_cycle = bench_.cycle();
    reads_[ar_shown_->request.id & (kIdCount - 1)].push_back(ar_shown_);
    ar_shown_.reset();
    ++outstanding_;
    ++accepted_;
  }
  if (port_.aw.fire()) {
    aw_shown_->aw_done = true;
    aw_shown_->completion.accept_cycle = bench_.cycle();
    writes_[aw_shown_->request.id & (kIdCount - 1)].push_back(aw_shown_);
    aw_shown_.reset();
    ++outstanding_;
    ++accepted_;
  }
  if (port_.w.fire()) {
    Pending& head = *w_queue_.front();
    w_shown_ = false;
    if (++head.w_sent == head.request.len + 1u) w_queue_.pop_front();
  }
}

void UpstreamMaster::on_reset() {
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  ar_shown_.reset();
  aw_shown_.reset();
  w_shown_ = false;
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : writes_) queue.clear();
  r_in_burst_ = false;
  outstanding_ = 0;
}

}  // namespace zf::harness
