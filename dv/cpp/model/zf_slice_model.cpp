// Slice transaction model

#include "zf_slice_model.h"

#include <algorithm>
#include <cstring>
#include <stdexcept>
#include <unordered_set>

#include "zf_codec.h"

namespace zf::model {

namespace {

unsigned log2_exact(unsigned value) {
  unsigned bits = 0;
  while ((1u << bits) < value) ++bits;
  if ((1u << bits) != value) throw std::invalid_argument("NUM_SETS must be a power of two");
  return bits;
}

void merge_sector(Block& block, unsigned offset, const Sector& data, uint64_t strobes) {
  for (unsigned i = 0; i < kSectorBytes; ++i) {
    if ((strobes >> i) & 1) block[offset + i] = data[i];
  }
}

Sector sector_of(const Block& block, unsigned offset) {
  Sector sector;
  std::memcpy(sector.data(), block.data() + offset, kSectorBytes);
  return sector;
}

}  // namespace

SliceModel::SliceModel(const Config& config)
    : config_(config),
      set_bits_(log2_exact(config.num_sets)),
      num_nodes_(config.num_sets * kMaxNodes),
      chained_base_(config.num_sets * kWays),
      num_ids_(2 * config.num_sets * kWays),
      comp_enable_(config.comp_enable),
      pools_(2 * config.num_sets * kWays),
      segments_(config.num_segments ? config.num_segments : config.num_sets * kSegsPerSet),
      flat_(meter_) {
  if (config.num_sets < kLinkBanks) throw std::invalid_argument("NUM_SETS below 4");
  if (config.variant == Variant::U) {
    store_ = std::make_unique<MemStore>(config.store, meter_, counters_);
  }
  reset_storage();
}

void SliceModel::reset_storage() {
  entries_.assign(num_ids_, Entry{});
  data_.assign(num_ids_, Block{});
  images_.assign(num_ids_, Block{});
  sets_.assign(config_.num_sets, SetState{});
  node_set_.assign(num_nodes_, -1);

  // Stack nodes {row, bank[1:0]} so that row 0 of each link bank pops first
  uint32_t rows = num_nodes_ / kLinkBanks;
  for (unsigned bank = 0; bank < kLinkBanks; ++bank) {
    auto& stack = node_stacks_[bank];
    stack.clear();
    for (uint32_t row = rows; row-- > 0;) stack.push_back(row * kLinkBanks + bank);
  }

  pools_.reset();
  segments_.reset();
  queue_.clear();
  installs_.clear();
}

void SliceModel::clear_counters() {
  counters_ = Counters{};
  meter_.clear();
}

// Addresses and tag IDs

uint32_t SliceModel::chained_id(uint32_t node, unsigned slot) const {
  return chained_base_ + node * kSlotsPerNode + slot;
}

unsigned SliceModel::set_of(uint64_t addr) const {
  return unsigned((addr >> 7) & (config_.num_sets - 1));
}

uint64_t SliceModel::tag_of(uint64_t addr) const { return (addr & kAddrMask) >> (set_bits_ + 7); }

unsigned SliceModel::owner_set(uint32_t tag_id) const {
  if (!is_chained(tag_id)) return tag_id / kWays;
  int32_t set = node_set_[node_of(tag_id)];
  if (set < 0) throw std::logic_error("chained tag on a free node");
  return unsigned(set);
}

uint64_t SliceModel::block_addr(uint32_t tag_id) const {
  return entries_[tag_id].tag << (set_bits_ + 7) | uint64_t(owner_set(tag_id)) << 7;
}

std::optional<uint32_t> SliceModel::slot_at(unsigned set, unsigned index) const {
  if (index < kWays) return primary_id(set, index);
  unsigned position = (index - kWays) / kSlotsPerNode;
  const auto& chain = sets_[set].chain;
  if (position >= chain.size()) return std::nullopt;
  return chained_id(chain[position], (index - kWays) % kSlotsPerNode);
}

unsigned SliceModel::chain_position(uint32_t tag_id) const {
  if (!is_chained(tag_id)) return 0;
  const auto& chain = sets_[owner_set(tag_id)].chain;
  auto it = std::find(chain.begin(), chain.end(), node_of(tag_id));
  return unsigned(it - chain.begin()) + 1;
}

unsigned SliceModel::partial_tag(uint64_t tag) {
  unsigned partial = 0;
  for (; tag != 0; tag >>= 8) partial ^= unsigned(tag & 0xff);
  return partial;
}

bool SliceModel::supported(uint64_t addr) const {
  return config_.variant == Variant::C || store_->covers(addr & ~uint64_t(kBlockBytes - 1));
}

SliceModel::Lookup SliceModel::lookup(uint64_t addr) const {
  Lookup found;
  unsigned set = set_of(addr);
  uint64_t tag = tag_of(addr);
  for (unsigned way = 0; way < kWays; ++way) {
    const Entry& entry = entries_[primary_id(set, way)];
    if (entry.valid && entry.tag == tag) {
      found.id = primary_id(set, way);
      return found;
    }
  }

  // Walk from the head while a partial match lies ahead, comparing full tags
  unsigned partial = partial_tag(tag);
  const auto& chain = sets_[set].chain;
  for (unsigned position = 0; position < chain.size(); ++position) {
    for (unsigned slot = 0; slot < kSlotsPerNode; ++slot) {
      uint32_t id = chained_id(chain[position], slot);
      const Entry& entry = entries_[id];
      if (!entry.valid || partial_tag(entry.tag) != partial) continue;
      found.walk = position + 1;
      if (entry.tag == tag) {
        found.id = id;
        return found;
      }
    }
  }
  return found;
}

std::optional<uint32_t> SliceModel::find(uint64_t addr) const {
  unsigned set = set_of(addr);
  uint64_t tag = tag_of(addr);
  for (unsigned index = 0; index < kSetEntries; ++index) {
    auto slot = slot_at(set, index);
    if (!slot) break;
    const Entry& entry = entries_[*slot];
    if (entry.valid && entry.tag == tag) return *slot;
  }
  return std::nullopt;
}

TagView SliceModel::entry(uint32_t tag_id) const {
  TagView view;
  const Entry& entry = entries_[tag_id];
  view.valid = entry.valid;
  if (!entry.valid) return view;
  view.dirty = entry.dirty;
  view.incompressible = entry.incompressible;
  view.size = entry.size;
  view.block_addr = block_addr(tag_id);
  view.pointers = entry.pointers;
  view.pool = pools_.pool_of(tag_id);
  view.referenced = pools_.referenced(tag_id);
  return view;
}

Block SliceModel::peek_block(uint64_t addr) const {
  uint64_t block = addr & kAddrMask & ~uint64_t(kBlockBytes - 1);
  if (auto id = find(block)) return data_[*id];
  if (config_.variant == Variant::C) return flat_.peek(block);
  return store_->decode(block);
}

// Upstream requests

Result SliceModel::read(uint64_t addr) {
  Result result = begin_read(addr);
  if (!result.error && result.outcome == Outcome::Miss && !installs_.empty()) {
    result = finish_install();
  }
  background();
  return result;
}

Result SliceModel::write(uint64_t addr, const Sector& data, uint64_t strobes) {
  Result result = begin_write(addr, data, strobes);
  if (!result.error && result.outcome == Outcome::Miss && !installs_.empty()) {
    result = finish_install();
  }
  background();
  return result;
}

Result SliceModel::begin_read(uint64_t addr) {
  addr &= kAddrMask;
  Result result;
  if (!supported(addr)) {
    result.error = true;
    return result;
  }
  Lookup found = lookup(addr);
  if (found.id) {
    result = hit_read(addr, *found.id, found);
    background();
    return result;
  }
  result = begin_miss(addr, false, nullptr, 0);
  result.walk = found.walk;
  if (!installs_.empty()) installs_.back().result.walk = found.walk;
  return result;
}

Result SliceModel::begin_write(uint64_t addr, const Sector& data, uint64_t strobes) {
  addr &= kAddrMask;
  Result result;
  if (!supported(addr)) {
    result.error = true;
    return result;
  }
  Lookup found = lookup(addr);
  if (found.id) {
    result = hit_write(addr, *found.id, found, data, strobes);
    background();
    return result;
  }
  result = begin_miss(addr, true, &data, strobes);
  result.walk = found.walk;
  if (!installs_.empty()) installs_.back().result.walk = found.walk;
  return result;
}

Result SliceModel::hit_read(uint64_t addr, uint32_t tag_id, const Lookup& found) {
  Result result;
  Entry& entry = entries_[tag_id];
  pools_.set_referenced(tag_id, true);
  ++counters_.read_hits;
  result.tag_id = tag_id;
  result.links = chain_position(tag_id);
  result.walk = found.walk;
  result.size_at_lookup = entry.size;
  result.data = sector_of(data_[tag_id], unsigned(addr & kSectorBytes));

  // Decompress on the read path and store the block back raw
  if (entry.size == kRawSize) {
    result.outcome = Outcome::RawHit;
  } else {
    result.outcome = Outcome::CompressedHit;
    ++counters_.compressed_read_hits;
    check_image(tag_id);
    store_back(tag_id);
    result.store_back = true;
  }
  return result;
}

Result SliceModel::hit_write(uint64_t addr, uint32_t tag_id, const Lookup& found,
                             const Sector& data, uint64_t strobes) {
  Result result;
  Entry& entry = entries_[tag_id];
  pools_.set_referenced(tag_id, true);
  ++counters_.write_hits;
  result.tag_id = tag_id;
  result.links = chain_position(tag_id);
  result.walk = found.walk;
  result.size_at_lookup = entry.size;
  result.outcome = entry.size == kRawSize ? Outcome::RawHit : Outcome::CompressedHit;

  // Grow a compressed block to raw before merging
  if (entry.size != kRawSize) {
    check_image(tag_id);
    install_raw(tag_id, data_[tag_id]);
    ++counters_.growth_installs;
    result.growth = true;
  }
  merge_sector(data_[tag_id], unsigned(addr & kSectorBytes), data, strobes);
  entry.dirty = true;
  entry.incompressible = false;
  return result;
}

Result SliceModel::begin_miss(uint64_t addr, bool is_write, const Sector* data,
                              uint64_t strobes) {
  Result result;
  result.outcome = Outcome::Miss;
  uint64_t block = addr & ~uint64_t(kBlockBytes - 1);
  if (is_write) {
    ++counters_.write_misses;
  } else {
    ++counters_.read_misses;
  }

  // Tick the pools at the primary miss, before the fill returns
  std::vector<uint32_t> moved;
  pools_.tick(moved);
  offer(moved);

  Block filled;
  if (!fill(block, filled)) {
    result.error = true;
    return result;
  }
  if (is_write) merge_sector(filled, unsigned(addr & kSectorBytes), *data, strobes);
  result.data = sector_of(filled, unsigned(addr & kSectorBytes));
  installs_.push_back(PendingInstall{addr, is_write, filled, result});
  return result;
}

Result SliceModel::finish_install() {
  if (installs_.empty()) throw std::logic_error("no install pending");
  PendingInstall pending = installs_.front();
  installs_.pop_front();
  Result& result = pending.result;
  unsigned set = set_of(pending.addr);

  // Reserve four segments, then pick the slot
  std::array<uint32_t, kRawSize> pointers{};
  take_segments(kRawSize, pointers);
  uint32_t id = choose_slot(set, result);

  Entry& entry = entries_[id];
  entry = Entry{};
  entry.valid = true;
  entry.dirty = pending.is_write;
  entry.size = kRawSize;
  entry.tag = tag_of(pending.addr);
  entry.pointers = pointers;
  data_[id] = pending.filled;
  images_[id] = Block{};
  pools_.insert_tail(id, 0);

  result.tag_id = id;
  result.links = chain_position(id);
  result.size_at_lookup = kRawSize;
  background();
  return result;
}

bool SliceModel::fill(uint64_t block, Block& data) {
  if (config_.variant == Variant::C) {
    data = flat_.read(block);
    return true;
  }
  MemStore::Fill stored = store_->read(block);
  if (stored.invalid) return false;
  auto decoded = codec::decompress(stored.size, stored.segments.data());
  if (decoded.error) return false;
  data = decoded.block;
  return true;
}

uint32_t SliceModel::choose_slot(unsigned set, Result& result) {
  SetState& state = sets_[set];

  // Take an invalid primary way
  for (unsigned way = 0; way < kWays; ++way) {
    if (!entries_[primary_id(set, way)].valid) return primary_id(set, way);
  }

  // Take an empty slot of a linked node, in chain order
  for (uint32_t node : state.chain) {
    for (unsigned slot = 0; slot < kSlotsPerNode; ++slot) {
      if (!entries_[chained_id(node, slot)].valid) return chained_id(node, slot);
    }
  }

  // Link a new node at the chain head
  auto& stack = node_stacks_[set % kLinkBanks];
  if (state.chain.size() < kMaxNodes && !stack.empty()) {
    uint32_t node = stack.back();
    stack.pop_back();
    node_set_[node] = int32_t(set);
    state.chain.insert(state.chain.begin(), node);
    return chained_id(node, 0);
  }

  // Evict the set-local victim at or after the rotating pointer
  for (unsigned i = 0; i < kSetEntries; ++i) {
    unsigned index = (state.victim_pointer + i) % kSetEntries;
    auto slot = slot_at(set, index);
    if (!slot) continue;
    const Entry& entry = entries_[*slot];
    // A valid tag out of every pool is a pending global victim
    if (!entry.valid || entry.busy || !pools_.member(*slot)) continue;
    state.victim_pointer = (index + 1) % kSetEntries;
    result.evicted = true;
    result.evicted_addr = block_addr(*slot);
    if (entry.dirty) write_back(*slot);
    remove_tag(*slot, false);
    ++counters_.evictions;
    return *slot;
  }
  throw std::logic_error("no set-local victim in a single-outstanding model");
}

void SliceModel::install_raw(uint32_t tag_id, const Block& data) {
  Entry& entry = entries_[tag_id];
  entry.busy = true;
  std::array<uint32_t, kRawSize> pointers{};
  take_segments(kRawSize, pointers);
  release_storage(tag_id);
  entry.pointers = pointers;
  entry.size = kRawSize;
  entry.busy = false;
  data_[tag_id] = data;
  images_[tag_id] = Block{};
}

void SliceModel::store_back(uint32_t tag_id) {
  install_raw(tag_id, data_[tag_id]);
  ++counters_.store_backs;
}

void SliceModel::check_image(uint32_t tag_id) {
  const Entry& entry = entries_[tag_id];
  auto decoded = codec::decompress(entry.size, images_[tag_id].data());
  if (decoded.error || decoded.block != data_[tag_id]) ++model_errors_;
}

// Removal and write-back

void SliceModel::write_back(uint32_t tag_id) {
  const Entry& entry = entries_[tag_id];
  uint64_t addr = block_addr(tag_id);
  ++counters_.write_backs;
  if (config_.variant == Variant::C) {
    if (entry.size != kRawSize) check_image(tag_id);
    flat_.write(addr, data_[tag_id]);
    return;
  }

  // Compress raw blocks on the way out and send compressed ones as they are
  if (entry.size == kRawSize) {
    auto encoded = codec::compress(data_[tag_id]);
    store_->write(addr, encoded.size, encoded.bytes.data());
  } else {
    store_->write(addr, entry.size, images_[tag_id].data());
  }
}

void SliceModel::release_storage(uint32_t tag_id) {
  Entry& entry = entries_[tag_id];
  for (unsigned s = 0; s < entry.size; ++s) segments_.release(entry.pointers[s]);
  entry.pointers = {};
  entry.size = 0;
}

void SliceModel::remove_tag(uint32_t tag_id, bool free_node) {
  unsigned set = owner_set(tag_id);
  release_storage(tag_id);
  pools_.remove(tag_id);
  entries_[tag_id] = Entry{};
  data_[tag_id] = Block{};
  images_[tag_id] = Block{};
  if (!free_node || !is_chained(tag_id)) return;

  // Unlink and free a node whose two slots are empty
  uint32_t node = node_of(tag_id);
  for (unsigned slot = 0; slot < kSlotsPerNode; ++slot) {
    if (entries_[chained_id(node, slot)].valid) return;
  }
  auto& chain = sets_[set].chain;
  chain.erase(std::find(chain.begin(), chain.end(), node));
  node_set_[node] = -1;
  node_stacks_[set % kLinkBanks].push_back(node);
}

void SliceModel::evict(uint32_t tag_id) {
  if (entries_[tag_id].dirty) write_back(tag_id);
  remove_tag(tag_id, true);
  ++counters_.evictions;
}

// Maintenance

void SliceModel::maintain(MaintOp op, uint64_t addr) {
  if (!supported(addr & kAddrMask)) return;
  auto id = find(addr & kAddrMask);
  if (!id) return;
  Entry& entry = entries_[*id];
  if (op != MaintOp::Invalidate && entry.dirty) {
    write_back(*id);
    entry.dirty = false;
  }
  if (op != MaintOp::Clean) remove_tag(*id, true);
}

void SliceModel::maintain_all(MaintOp op) {
  // Walk every set: primary ways, then chained slots in chain order
  if (op != MaintOp::Invalidate) {
    for (unsigned set = 0; set < config_.num_sets; ++set) {
      for (unsigned index = 0; index < kSetEntries; ++index) {
        auto slot = slot_at(set, index);
        if (!slot) break;
        Entry& entry = entries_[*slot];
        if (!entry.valid || !entry.dirty) continue;
        write_back(*slot);
        entry.dirty = false;
      }
    }
  }
  if (op != MaintOp::Clean) reset_storage();
  if (op != MaintOp::Invalidate && store_) store_->write_back_metadata();
}

// Background work

void SliceModel::take_segments(unsigned count, std::array<uint32_t, kRawSize>& pointers) {
  while (segments_.free_count() < count) {
    if (!reclaim_one()) throw std::logic_error("no global victim while segments are short");
  }
  segments_.take(count, pointers);
}

bool SliceModel::reclaim_one() {
  std::vector<uint32_t> moved;
  auto victim = pools_.pick_victim([this](uint32_t id) { return entries_[id].busy; }, moved);
  offer(moved);
  if (!victim) return false;
  evict(*victim);
  return true;
}

void SliceModel::offer(const std::vector<uint32_t>& moved) {
  if (!comp_enable_) return;
  for (uint32_t id : moved) {
    ++counters_.recomp_offered;
    if (queue_.size() == kRecompQueueDepth) {
      ++counters_.recomp_dropped;
    } else {
      queue_.push_back({id, block_addr(id)});
      counters_.recomp_queue_peak = std::max<uint64_t>(counters_.recomp_queue_peak, queue_.size());
    }
  }
}

void SliceModel::drain_queue() {
  while (!queue_.empty()) {
    RecompEntry item = queue_.front();
    queue_.pop_front();
    Entry& entry = entries_[item.tag_id];

    // Discard entries uncounted while compression is off, and skip a start
    // whose slot no longer holds the same raw, idle, compressible block
    if (!comp_enable_) continue;
    bool same = entry.valid && block_addr(item.tag_id) == item.block_addr;
    bool pending = same && !pools_.member(item.tag_id);
    if (!same || entry.busy || pending || entry.size != kRawSize || entry.incompressible) {
      ++counters_.recomp_skipped;
      continue;
    }

    ++counters_.recomp_started;
    auto encoded = codec::compress(data_[item.tag_id]);
    if (encoded.size == kRawSize) {
      entry.incompressible = true;
      ++counters_.recomp_committed;
      continue;
    }

    // Take segments without waiting, and abort when none are left
    std::array<uint32_t, kRawSize> pointers{};
    if (!segments_.take(encoded.size, pointers)) {
      ++counters_.recomp_aborted;
      continue;
    }
    release_storage(item.tag_id);
    entry.pointers = pointers;
    entry.size = encoded.size;
    images_[item.tag_id] = encoded.bytes;
    ++counters_.recomp_committed;
  }
}

bool SliceModel::search() { return reclaim_one(); }

std::optional<uint32_t> SliceModel::pick_victim(const std::function<bool(uint32_t)>& busy) {
  std::vector<uint32_t> moved;
  auto victim = pools_.pick_victim(
      [&](uint32_t id) { return entries_[id].busy || (busy && busy(id)); }, moved);
  offer(moved);
  return victim;
}

void SliceModel::evict_victim(uint32_t tag_id) {
  if (entries_[tag_id].valid) evict(tag_id);
}

void SliceModel::refuse_victim(uint32_t tag_id, unsigned pool) {
  if (entries_[tag_id].valid && !pools_.member(tag_id)) pools_.return_tail(tag_id, pool);
}

void SliceModel::recompress() { drain_queue(); }

void SliceModel::extra_tick() {
  std::vector<uint32_t> moved;
  pools_.tick(moved);
  offer(moved);
  background();
}

void SliceModel::background() {
  drain_queue();
  while (!config_.external_reclaim && segments_.free_count() < config_.low_watermark) {
    if (!reclaim_one()) break;
  }
  drain_queue();
}

// Invariants

bool SliceModel::check(std::string* why) const {
  auto fail = [&](const std::string& text) {
    if (why) *why = text;
    return false;
  };
  std::string detail;
  if (!pools_.check(&detail)) return fail(detail);

  // Check segment ownership, pool membership and one tag per block
  std::vector<int64_t> owner(segments_.num_segments(), -1);
  std::unordered_set<uint64_t> blocks;
  uint32_t owned = 0;
  for (uint32_t id = 0; id < num_ids_; ++id) {
    const Entry& entry = entries_[id];
    if (!entry.valid) {
      if (pools_.member(id)) return fail("invalid tag in a pool: " + std::to_string(id));
      continue;
    }
    if (is_chained(id) && node_set_[node_of(id)] < 0) return fail("valid tag on a free node");
    if (!pools_.member(id)) return fail("valid tag in no pool: " + std::to_string(id));
    if (entry.busy) return fail("busy tag between requests");
    if (entry.size > kRawSize) return fail("size out of range");
    if (!blocks.insert(block_addr(id)).second) return fail("block held by two tags");
    for (unsigned s = 0; s < entry.size; ++s) {
      uint32_t pointer = entry.pointers[s];
      if (pointer >= owner.size()) return fail("pointer out of range");
      if (segments_.is_free(pointer)) return fail("owned segment on the free list");
      if (owner[pointer] >= 0) return fail("segment owned by two tags");
      owner[pointer] = id;
      ++owned;
    }
    if (entry.size != kRawSize) {
      auto decoded = codec::decompress(entry.size, images_[id].data());
      if (decoded.error || decoded.block != data_[id]) return fail("image disagrees with data");
    }
  }
  if (owned + segments_.free_count() != segments_.num_segments()) {
    return fail("segments neither owned nor free");
  }

  // Check chain bound, bank and owner, empty nodes and node accounting
  std::vector<uint8_t> node_seen(num_nodes_, 0);
  for (unsigned set = 0; set < config_.num_sets; ++set) {
    const auto& chain = sets_[set].chain;
    if (chain.size() > kMaxNodes) return fail("chain beyond eight nodes");
    for (uint32_t node : chain) {
      if (node_seen[node]++) return fail("node linked twice");
      if (node_set_[node] != int32_t(set)) return fail("node set field disagrees");
      if (node % kLinkBanks != set % kLinkBanks) return fail("node from another link bank");
      if (!entries_[chained_id(node, 0)].valid && !entries_[chained_id(node, 1)].valid) {
        return fail("empty node left linked");
      }
    }
  }
  for (unsigned bank = 0; bank < kLinkBanks; ++bank) {
    for (uint32_t node : node_stacks_[bank]) {
      if (node_seen[node]++) return fail("free node also linked or stacked twice");
      if (node_set_[node] >= 0) return fail("free node keeps a set");
      if (node % kLinkBanks != bank) return fail("node on another bank's stack");
    }
  }
  for (uint32_t node = 0; node < num_nodes_; ++node) {
    if (!node_seen[node]) return fail("node lost");
  }
  return true;
}

}  // namespace zf::model
