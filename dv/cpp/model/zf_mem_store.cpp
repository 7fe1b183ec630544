// DRAM and memory-side store models

#include "zf_mem_store.h"

#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "zf_codec.h"

namespace zf::model {

namespace {

uint64_t load64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; ++i) value |= uint64_t(bytes[i]) << (8 * i);
  return value;
}

void store64(uint8_t* bytes, uint64_t value) {
  for (unsigned i = 0; i < 8; ++i) bytes[i] = uint8_t(value >> (8 * i));
}

constexpr uint64_t kLineCover = kSmtEntriesPerLine * kBlockBytes;

}  // namespace

// DRAM image

Segment DramImage::read(uint64_t addr) const {
  auto it = lines_.find(addr);
  if (it == lines_.end()) return Segment{};
  return it->second;
}

void DramImage::write(uint64_t addr, const Segment& data) {
  if (addr % kSegBytes != 0) throw std::logic_error("unaligned DRAM line");
  lines_[addr] = data;
}

// Flat DRAM

Block FlatDram::read(uint64_t block_addr) {
  meter_.count(false, DramKind::Data, block_addr, kBlockBytes);
  ++meter_.totals.fills;
  return peek(block_addr);
}

void FlatDram::write(uint64_t block_addr, const Block& data) {
  meter_.count(true, DramKind::Data, block_addr, kBlockBytes);
  ++meter_.totals.write_backs;
  blocks_[block_addr] = data;
}

Block FlatDram::peek(uint64_t block_addr) const {
  auto it = blocks_.find(block_addr);
  if (it == blocks_.end()) return Block{};
  return it->second;
}

// SMT entries

uint64_t pack_smt(const SmtEntry& entry) {
  return uint64_t(entry.size & 7) | uint64_t(entry.capacity & 7) << 3 |
         (entry.base & kSmtBaseMask) << 8;
}

SmtEntry unpack_smt(uint64_t bits) {
  SmtEntry entry;
  entry.size = unsigned(bits & 7);
  entry.capacity = unsigned((bits >> 3) & 7);
  entry.base = (bits >> 8) & kSmtBaseMask;
  return entry;
}

bool smt_invalid(uint64_t bits) {
  SmtEntry entry = unpack_smt(bits);
  if (bits & kSmtReservedMask) return true;
  if (entry.size > kRawSize || entry.capacity > kRawSize) return true;
  if (entry.capacity == 0 && entry.base != 0) return true;
  return entry.size > entry.capacity;
}

// Metadata cache

void MetadataCache::clear() {
  for (auto& set : sets_) {
    for (auto& line : set) line = Line{};
  }
  tree_.fill(0);
}

MetadataCache::Line* MetadataCache::find(uint64_t line_number) {
  for (auto& line : sets_[line_number % kSets]) {
    if (line.valid && line.line_number == line_number) return &line;
  }
  return nullptr;
}

const MetadataCache::Line* MetadataCache::find(uint64_t line_number) const {
  for (const auto& line : sets_[line_number % kSets]) {
    if (line.valid && line.line_number == line_number) return &line;
  }
  return nullptr;
}

MetadataCache::Line& MetadataCache::victim(uint64_t line_number) {
  unsigned set = unsigned(line_number % kSets);
  for (auto& line : sets_[set]) {
    if (!line.valid) return line;
  }
  unsigned tree = tree_[set];
  unsigned way = (tree & 1) == 0 ? (tree >> 1 & 1) : 2 + (tree >> 2 & 1);
  return sets_[set][way];
}

unsigned MetadataCache::way_of(const Line& line) const {
  const auto& set = sets_[line.line_number % kSets];
  return unsigned(&line - set.data());
}

void MetadataCache::touch(const Line& line) {
  // Point the bits on the way's path away from it
  unsigned set = unsigned(line.line_number % kSets);
  unsigned way = way_of(line);
  uint8_t& tree = tree_[set];
  if (way < 2) {
    tree = uint8_t((tree & 0x4) | 0x1 | (way == 0 ? 0x2 : 0));
  } else {
    tree = uint8_t((tree & 0x2) | (way == 2 ? 0x4 : 0));
  }
}

std::vector<MetadataCache::Line*> MetadataCache::lines() {
  std::vector<Line*> held;
  for (auto& set : sets_) {
    for (auto& line : set) {
      if (line.valid) held.push_back(&line);
    }
  }
  return held;
}

std::vector<const MetadataCache::Line*> MetadataCache::lines() const {
  std::vector<const Line*> held;
  for (const auto& set : sets_) {
    for (const auto& line : set) {
      if (line.valid) held.push_back(&line);
    }
  }
  return held;
}

// Run allocator

RunAllocator::RunAllocator(DramImage& dram, TrafficMeter& meter, uint64_t stack_base,
                           uint64_t covered_bytes)
    : dram_(dram), meter_(meter), stack_base_(stack_base), half_bytes_(covered_bytes / 8) {}

void RunAllocator::reset(uint64_t limit_segments) {
  limit_ = limit_segments;
  bump_ = 0;
  for (auto& stack : stacks_) stack = Stack{};
}

RunAllocator::Stack& RunAllocator::stack(unsigned capacity) {
  if (capacity < 1 || capacity > kStacks) throw std::logic_error("no free-run stack for this capacity");
  return stacks_[capacity - 1];
}

const RunAllocator::Stack& RunAllocator::stack(unsigned capacity) const {
  if (capacity < 1 || capacity > kStacks) throw std::logic_error("no free-run stack for this capacity");
  return stacks_[capacity - 1];
}

uint64_t RunAllocator::beat_addr(unsigned capacity, uint64_t beat) const {
  switch (capacity) {
    case 1:
      return stack_base_ + beat * kSegBytes;
    case 2:
      return stack_base_ + half_bytes_ - (beat + 1) * kSegBytes;
    case 3:
      return stack_base_ + half_bytes_ + beat * kSegBytes;
    default:
      throw std::logic_error("no free-run stack for this capacity");
  }
}

void RunAllocator::push(unsigned capacity, uint64_t base, uint64_t block_addr) {
  if (base > kStackBaseMask) throw std::logic_error("run base beyond bits 39:0 of a stack entry");
  Stack& own = stack(capacity);

  // Spill the four oldest cached entries as one beat
  if (own.chip.size() == kChipEntries) {
    uint64_t half_beats = half_bytes_ / kSegBytes;
    uint64_t shared = capacity == 3 ? own.dram_beats : stacks_[0].dram_beats + stacks_[1].dram_beats;
    if (shared + 1 > half_beats) throw std::logic_error("free-run stack region overflow");
    Segment beat{};
    for (unsigned i = 0; i < kBeatEntries; ++i) store64(&beat[kStackEntryBytes * i], own.chip[i]);
    dram_.write(beat_addr(capacity, own.dram_beats), beat);
    meter_.count(true, DramKind::Stack, block_addr, kSegBytes);
    ++own.dram_beats;
    own.chip.erase(own.chip.begin(), own.chip.begin() + kBeatEntries);
  }
  own.chip.push_back(base);
}

std::optional<uint64_t> RunAllocator::pop(unsigned capacity, uint64_t block_addr) {
  Stack& own = stack(capacity);
  if (own.chip.empty()) return std::nullopt;
  uint64_t base = own.chip.back();
  own.chip.pop_back();

  // Read back the newest spilled beat below the cached entries
  if (own.chip.size() < kRefillBelow && own.dram_beats > 0) {
    --own.dram_beats;
    Segment beat = dram_.read(beat_addr(capacity, own.dram_beats));
    meter_.count(false, DramKind::Stack, block_addr, kSegBytes);
    std::vector<uint64_t> entries;
    for (unsigned i = 0; i < kBeatEntries; ++i) entries.push_back(load64(&beat[kStackEntryBytes * i]));
    own.chip.insert(own.chip.begin(), entries.begin(), entries.end());
  }
  return base;
}

std::optional<uint64_t> RunAllocator::take(unsigned capacity, uint64_t block_addr) {
  if (capacity < 1 || capacity > kRawSize) throw std::logic_error("run capacity out of range");

  // Pop the own stack
  if (capacity <= kStacks) {
    if (auto base = pop(capacity, block_addr)) return base;
  }

  // Take from the bump pointer. A run never crosses a 4 KiB boundary, so the
  // segments skipped before the boundary become a free run of their capacity.
  uint64_t used = bump_ % kBoundarySegments;
  uint64_t remainder = used + capacity > kBoundarySegments ? kBoundarySegments - used : 0;
  if (bump_ + remainder + capacity <= limit_) {
    if (remainder != 0) {
      push(unsigned(remainder), bump_, block_addr);
      bump_ += remainder;
    }
    uint64_t base = bump_;
    bump_ += capacity;
    return base;
  }

  // Split the smallest larger run, keeping its low segments
  for (unsigned larger = capacity + 1; larger <= kStacks; ++larger) {
    if (auto base = pop(larger, block_addr)) {
      push(larger - capacity, *base + capacity, block_addr);
      return base;
    }
  }
  return std::nullopt;
}

void RunAllocator::release(uint64_t base, unsigned capacity, uint64_t block_addr) {
  if (capacity < 1 || capacity > kStacks) throw std::logic_error("only runs of capacity 1 to 3 are freed");
  push(capacity, base, block_addr);
}

size_t RunAllocator::stack_depth(unsigned capacity) const {
  const Stack& own = stack(capacity);
  return own.chip.size() + own.dram_beats * kBeatEntries;
}

std::vector<uint64_t> RunAllocator::stack_contents(unsigned capacity) const {
  const Stack& own = stack(capacity);
  std::vector<uint64_t> bases;
  for (uint64_t beat = 0; beat < own.dram_beats; ++beat) {
    Segment bytes = dram_.read(beat_addr(capacity, beat));
    for (unsigned i = 0; i < kBeatEntries; ++i) bases.push_back(load64(&bytes[kStackEntryBytes * i]));
  }
  for (uint64_t base : own.chip) bases.push_back(base);
  return bases;
}

// Memory-side store

MemStore::MemStore(const StoreConfig& config, TrafficMeter& meter, Counters& counters)
    : config_(config),
      meter_(meter),
      counters_(counters),
      runs_(dram_, meter, config.stack_base, config.covered_bytes) {
  if (config.smt_base % 4096 || config.heap_base % 4096 || config.stack_base % 4096) {
    throw std::invalid_argument("store regions must be 4 KiB aligned");
  }
  if (config.covered_bytes == 0 || config.covered_bytes % 65536) {
    throw std::invalid_argument("SMT_SIZE must be a nonzero multiple of 64 KiB");
  }
  enable();
}

void MemStore::enable() {
  dram_.clear();
  cache_.clear();
  waiting_.clear();
  runs_.reset((config_.heap_limit - config_.heap_base) / kSegBytes);
}

uint64_t MemStore::smt_line_addr(uint64_t block_addr) const {
  return config_.smt_base + block_addr / kLineCover * kSegBytes;
}

MetadataCache::Line& MemStore::lookup(uint64_t block_addr) {
  if (block_addr >= config_.covered_bytes) throw std::out_of_range("address beyond SMT_SIZE");
  uint64_t line_number = block_addr / kLineCover;
  if (auto* line = cache_.find(line_number)) {
    ++counters_.metadata_hits;
    cache_.touch(*line);
    return *line;
  }

  // Write back a dirty victim, then read the whole line
  ++counters_.metadata_misses;
  MetadataCache::Line& line = cache_.victim(line_number);
  if (line.valid && line.dirty) {
    dram_.write(config_.smt_base + line.line_number * kSegBytes, line.bytes);
    meter_.count(true, DramKind::Smt, line.line_number * kLineCover, kSegBytes);
  }
  line.bytes = dram_.read(config_.smt_base + line_number * kSegBytes);
  meter_.count(false, DramKind::Smt, line_number * kLineCover, kSegBytes);
  line.valid = true;
  line.dirty = false;
  line.line_number = line_number;
  cache_.touch(line);
  return line;
}

MemStore::Fill MemStore::read(uint64_t block_addr) {
  Fill fill;
  ++meter_.totals.fills;

  // Serve a block whose write-back waits for heap space from that write-back
  for (auto it = waiting_.rbegin(); it != waiting_.rend(); ++it) {
    if (it->block_addr == block_addr) {
      fill.size = it->size;
      fill.segments = it->segments;
      fill.forwarded = true;
      return fill;
    }
  }

  MetadataCache::Line& line = lookup(block_addr);
  unsigned slot = unsigned(block_addr / kBlockBytes % kSmtEntriesPerLine);
  uint64_t bits = load64(&line.bytes[kSmtEntryBytes * slot]);
  if (smt_invalid(bits)) {
    fill.invalid = true;
    return fill;
  }
  SmtEntry entry = unpack_smt(bits);
  fill.size = entry.size;
  for (unsigned s = 0; s < entry.size; ++s) {
    Segment data = dram_.read(heap_addr(entry.base + s));
    std::memcpy(&fill.segments[kSegBytes * s], data.data(), kSegBytes);
  }
  meter_.count(false, DramKind::Data, block_addr, kSegBytes * entry.size);
  return fill;
}

MemStore::Placement MemStore::place(uint64_t block_addr, unsigned size, const uint8_t* segments,
                                    bool may_allocate) {
  MetadataCache::Line& line = lookup(block_addr);
  unsigned slot = unsigned(block_addr / kBlockBytes % kSmtEntriesPerLine);
  SmtEntry entry = unpack_smt(load64(&line.bytes[kSmtEntryBytes * slot]));

  // Choose the run, exact on first placement and capacity 4 on later growth.
  // The new run is taken before the old one is freed.
  bool first = size > 0 && entry.capacity == 0;
  bool grows = !first && size > entry.capacity;
  if ((first || grows) && !may_allocate) return Placement::NeedsRun;
  if (first) {
    auto base = runs_.take(size, block_addr);
    if (!base) return Placement::Exhausted;
    entry.base = *base;
    entry.capacity = size;
  } else if (grows) {
    auto base = runs_.take(kRawSize, block_addr);
    if (!base) return Placement::Exhausted;
    runs_.release(entry.base, entry.capacity, block_addr);
    entry.base = *base;
    entry.capacity = kRawSize;
  }

  // Write the segments and the entry
  for (unsigned s = 0; s < size; ++s) {
    Segment data;
    std::memcpy(data.data(), segments + kSegBytes * s, kSegBytes);
    dram_.write(heap_addr(entry.base + s), data);
  }
  meter_.count(true, DramKind::Data, block_addr, kSegBytes * size);
  entry.size = size;
  store64(&line.bytes[kSmtEntryBytes * slot], pack_smt(entry));
  line.dirty = true;
  return Placement::Done;
}

bool MemStore::write(uint64_t block_addr, unsigned size, const uint8_t* segments) {
  if (size > kRawSize) throw std::logic_error("write-back size out of range");
  ++meter_.totals.write_backs;

  // Let a write-back that fits its run pass the waiting ones, but never an
  // earlier write-back of its own block
  bool block_waits = std::any_of(waiting_.begin(), waiting_.end(),
                                 [&](const Waiting& held) { return held.block_addr == block_addr; });
  if (!block_waits) {
    Placement placement = place(block_addr, size, segments, waiting_.empty());
    if (placement == Placement::Done) return true;
    if (placement == Placement::Exhausted) ++counters_.heap_exhaustion_events;
  }

  Waiting held{block_addr, size, Block{}};
  if (size != 0) std::memcpy(held.segments.data(), segments, kSegBytes * size);
  waiting_.push_back(held);
  return false;
}

void MemStore::set_heap_limit(uint64_t heap_limit_bytes) {
  config_.heap_limit = heap_limit_bytes;
  runs_.set_limit((heap_limit_bytes - config_.heap_base) / kSegBytes);
  while (!waiting_.empty()) {
    const Waiting& held = waiting_.front();
    if (place(held.block_addr, held.size, held.segments.data(), true) != Placement::Done) {
      ++counters_.heap_exhaustion_events;
      return;
    }
    waiting_.pop_front();
  }
}

void MemStore::write_back_metadata() {
  for (MetadataCache::Line* line : cache_.lines()) {
    if (!line->dirty) continue;
    dram_.write(config_.smt_base + line->line_number * kSegBytes, line->bytes);
    meter_.count(true, DramKind::Smt, line->line_number * kLineCover, kSegBytes);
    line->dirty = false;
  }
}

SmtEntry MemStore::entry(uint64_t block_addr) const {
  uint64_t line_number = block_addr / kLineCover;
  unsigned slot = unsigned(block_addr / kBlockBytes % kSmtEntriesPerLine);
  Segment bytes;
  if (const auto* line = cache_.find(line_number)) {
    bytes = line->bytes;
  } else {
    bytes = dram_.read(config_.smt_base + line_number * kSegBytes);
  }
  return unpack_smt(load64(&bytes[kSmtEntryBytes * slot]));
}

Block MemStore::decode(uint64_t block_addr, bool* error) const {
  for (auto it = waiting_.rbegin(); it != waiting_.rend(); ++it) {
    if (it->block_addr == block_addr) {
      auto decoded = codec::decompress(it->size, it->segments.data());
      if (error) *error = decoded.error;
      return decoded.block;
    }
  }
  SmtEntry smt = entry(block_addr);
  Block segments{};
  for (unsigned s = 0; s < smt.size; ++s) {
    Segment data = dram_.read(heap_addr(smt.base + s));
    std::memcpy(&segments[kSegBytes * s], data.data(), kSegBytes);
  }
  auto decoded = codec::decompress(smt.size, segments.data());
  if (error) *error = decoded.error;
  return decoded.block;
}

}  // namespace zf::model
