// MSHR, tick and transfer events seen on the unit interfaces

#include "zf_top_miss_monitor.h"

#include <cstdio>

namespace {

zf::top::MissMonitor* active_monitor = nullptr;
std::array<std::vector<std::string>, zf::top::kProbeSources> probe_names;

}  // namespace

// Called by every bound probe instance at time 0, again for each new model
// of one process, which keeps the instance's number
extern "C" unsigned zf_top_event_register(unsigned source, const char* name) {
  if (source >= zf::top::kProbeSources) return 0;
  auto& names = probe_names[source];
  const std::string text = name ? name : "";
  for (unsigned i = 0; i < names.size(); ++i)
    if (names[i] == text) return i;
  names.push_back(text);
  return unsigned(names.size() - 1);
}

// Called by the bound probes in every cycle with a handshake
extern "C" void zf_top_event(unsigned source, unsigned instance_id, unsigned long long first,
                             unsigned long long second) {
  if (active_monitor && source < zf::top::kProbeSources)
    active_monitor->event(zf::top::ProbeSource(source), instance_id, first, second);
}

namespace zf::top {

MissMonitor::MissMonitor(Bench& bench) : bench_(bench) {
  if (active_monitor) std::printf("  miss monitor: a second monitor replaces the first\n");
  active_monitor = this;
}

MissMonitor::~MissMonitor() {
  if (active_monitor == this) active_monitor = nullptr;
}

std::vector<std::string> MissMonitor::instances(ProbeSource source) {
  return probe_names[unsigned(source)];
}

void MissMonitor::clear() {
  ticks = 0;
  evict_commands = evict_waited_install = evict_wait_cycles = evict_install_cycles = 0;
  evict_blocked_ = false;
  accepted.fill(0);
  for (auto& row : refused) row.fill(0);
  refused_while_free = opens_without_answer = answers_without_open = 0;
  reopened_early = install_replays = wakes_no_mshr = refused_after_wake = 0;
  free_to_wake = Span();
  frees_.clear();
  announced_free_ = int64_t(kMshrCount) - held;
  held_max = held;
  open_to_read = read_to_fill = fill_to_install = install_to_done = done_to_free = lifetime = Span();
  idle_before_open = Span();
  over_budget = 0;
}

void MissMonitor::try_free(unsigned index) {
  Mshr& mshr = mshrs_[index];
  if (!mshr.held || !mshr.done || mshr.answered < mshr.parked) return;
  const uint64_t freed = mshr.last_answer > mshr.done ? mshr.last_answer : mshr.done;
  if (mshr.kind == kOpenMiss) {
    if (mshr.read) open_to_read.add(mshr.read - mshr.opened);
    if (mshr.read && mshr.fill) read_to_fill.add(mshr.fill - mshr.read);
    if (mshr.fill && mshr.install) fill_to_install.add(mshr.install - mshr.fill);
    if (mshr.install) install_to_done.add(mshr.done - mshr.install);
    done_to_free.add(freed - mshr.done);
    lifetime.add(freed - mshr.opened);
    if (freed - mshr.opened > kMshrBudgetCycles) ++over_budget;
  }
  mshr.held = false;
  mshr.freed = freed;
  frees_.push_back(freed);
  mshr.parked = mshr.answered = 0;
  --held;
}

void MissMonitor::event(ProbeSource source, unsigned instance, uint64_t first, uint64_t second) {
  (void)instance;
  const uint64_t now = bench_.cycle();
  switch (source) {
    case ProbeSource::ReplOp:
      if (first == kReplTick) ++ticks;
      break;

    // Opens are answered in order
    case ProbeSource::Open:
      opens_.push_back(PendingOpen{unsigned(first >> 8) & 7, second});
      break;
    case ProbeSource::OpenResp: {
      if (opens_.empty()) {
        ++answers_without_open;
        break;
      }
      const PendingOpen open = opens_.front();
      opens_.pop_front();
      const bool ok = (first >> 16) & 1;
      const unsigned retry = unsigned(first >> 8) & 3;
      const unsigned index = unsigned(first) % kMshrCount;
      if (!ok) {
        ++refused[open.kind][retry];
        if (retry == kRetryNoMshr && held < kMshrCount) ++refused_while_free;
        if (retry == kRetryNoMshr && announced_free_ > 0) ++refused_after_wake;
        break;
      }
      ++accepted[open.kind];
      if (open.kind != kOpenMiss && open.kind != kOpenStoreBack && open.kind != kOpenGrowth) break;
      --announced_free_;
      Mshr& mshr = mshrs_[index];
      if (mshr.held) {
        ++reopened_early;
      } else {
        ++held;
        if (held > held_max) held_max = held;
        if (mshr.freed) idle_before_open.add(now - mshr.freed);
      }
      mshr.held = true;
      mshr.kind = open.kind;
      mshr.opened = now;
      mshr.read = mshr.fill = mshr.install = mshr.done = 0;
      break;
    }

    case ProbeSource::Install: {
      Mshr& mshr = mshrs_[first % kMshrCount];
      if (mshr.held && !mshr.install) mshr.install = now;
      break;
    }
    case ProbeSource::InstallResp: {
      const unsigned index = unsigned(first) % kMshrCount;
      if (second == kInstallReplay) ++install_replays;
      if (second != kInstallDone || !mshrs_[index].held) break;
      mshrs_[index].done = now;
      try_free(index);
      break;
    }

    // Parked lookups and their answers
    case ProbeSource::Complete: {
      const unsigned outcome = unsigned(second >> 16) & 3;
      if (outcome != kOutcomeParked) break;
      const unsigned index = unsigned(second) % kMshrCount;
      parked_req_[first] = index;
      ++mshrs_[index].parked;
      break;
    }
    case ProbeSource::TargetDone: {
      auto found = parked_req_.find(first);
      if (found == parked_req_.end()) break;
      Mshr& mshr = mshrs_[found->second];
      ++mshr.answered;
      mshr.last_answer = now;
      const unsigned index = found->second;
      parked_req_.erase(found);
      try_free(index);
      break;
    }
    case ProbeSource::Wake:
      if (first & (1u << kRetryNoMshr)) {
        ++wakes_no_mshr;
        ++announced_free_;
        if (!frees_.empty()) {
          free_to_wake.add(now >= frees_.front() ? now - frees_.front() : 0);
          frees_.pop_front();
        }
      }
      break;

    // Block reads carry the MSHR index as their ID
    case ProbeSource::XferReq: {
      const bool write = (first >> 8) & 1;
      const unsigned id = unsigned(first & 0xff);
      if (write || id >= kMshrCount) break;
      Mshr& mshr = mshrs_[id];
      if (mshr.held && !mshr.read) mshr.read = now;
      break;
    }
    case ProbeSource::XferRdata: {
      const unsigned id = unsigned(first & 0xff);
      if (id >= kMshrCount) break;
      Mshr& mshr = mshrs_[id];
      if (mshr.held && mshr.read && !mshr.fill) mshr.fill = now;
      break;
    }
    case ProbeSource::XferWresp:
      break;

    // A port D command waits until its bank grants it
    case ProbeSource::EvictWait: {
      const bool accepted = first & 1;
      if (first & 2) {
        ++evict_install_cycles;
        evict_blocked_ = true;
      }
      if (!accepted) ++evict_wait_cycles;
      if (accepted) {
        ++evict_commands;
        if (evict_blocked_) ++evict_waited_install;
        evict_blocked_ = false;
      }
      break;
    }
  }
}

void MissMonitor::print_port_d(const char* label) const {
  const double share = evict_commands ? 100.0 * double(evict_waited_install) / double(evict_commands) : 0.0;
  std::printf("  port D %s: %llu commands, %llu (%.1f %%) waited for a bank granted to port B, "
              "%llu waiting cycles, %llu of them on port B\n",
              label, static_cast<unsigned long long>(evict_commands),
              static_cast<unsigned long long>(evict_waited_install), share,
              static_cast<unsigned long long>(evict_wait_cycles),
              static_cast<unsigned long long>(evict_install_cycles));
}

void MissMonitor::print(const char* label) const {
  auto line = [](const char* what, const Span& span) {
    std::printf("    %-34s %8llu  mean %7.1f  max %6llu cycles\n", what,
                static_cast<unsigned long long>(span.count), span.mean(),
                static_cast<unsigned long long>(span.max));
  };
  uint64_t refused_total = 0;
  for (const auto& row : refused)
    for (uint64_t count : row) refused_total += count;
  std::printf("  MSHR lifetimes %s (open to free: install done and every parked target answered)\n",
              label);
  line("open to block read request", open_to_read);
  line("block read to last fill segment", read_to_fill);
  line("last fill segment to first install", fill_to_install);
  line("first install to install done", install_to_done);
  line("install done to last target answer", done_to_free);
  line("open to free", lifetime);
  line("free to the MSHR wake-up", free_to_wake);
  line("free to the next open of the index", idle_before_open);
  std::printf("    lifetimes past %u cycles: %llu of %llu; MSHRs held at most %u\n",
              kMshrBudgetCycles, static_cast<unsigned long long>(over_budget),
              static_cast<unsigned long long>(lifetime.count), held_max);
  std::printf("    opens accepted: miss %llu, merge %llu, store-back %llu, growth %llu, write-back %llu\n",
              static_cast<unsigned long long>(accepted[kOpenMiss]),
              static_cast<unsigned long long>(accepted[kOpenMerge]),
              static_cast<unsigned long long>(accepted[kOpenStoreBack]),
              static_cast<unsigned long long>(accepted[kOpenGrowth]),
              static_cast<unsigned long long>(accepted[kOpenWriteBack]));
  std::printf("    opens refused %llu: miss for want of an MSHR %llu (%llu of them while fewer than "
              "%u MSHRs were held), miss for a write-back %llu, write-back for a slot %llu\n",
              static_cast<unsigned long long>(refused_total),
              static_cast<unsigned long long>(refused[kOpenMiss][kRetryNoMshr]),
              static_cast<unsigned long long>(refused_while_free), kMshrCount,
              static_cast<unsigned long long>(refused[kOpenMiss][2]),
              static_cast<unsigned long long>(refused[kOpenWriteBack][2] +
                                              refused[kOpenWriteBack][kRetryNoMshr]));
  std::printf("    miss opens refused after more MSHR wake-ups than MSHR opens %llu\n",
              static_cast<unsigned long long>(refused_after_wake));
  std::printf("    install replays %llu, MSHR wake-ups %llu, MSHRs opened again before their "
              "free condition %llu, ticks %llu\n",
              static_cast<unsigned long long>(install_replays),
              static_cast<unsigned long long>(wakes_no_mshr),
              static_cast<unsigned long long>(reopened_early), static_cast<unsigned long long>(ticks));
}

}  // namespace zf::top
