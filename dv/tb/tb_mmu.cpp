// =============================================================================
// tb_mmu.cpp : MMU model with TLB, prefetch buffer and walker
// =============================================================================
#include "tb_mmu.h"

#include <algorithm>

// =============================================================================
// Port layouts
// =============================================================================

uint64_t mmu_event_bits(const MmuEvent& event) {
  uint64_t bits = 0;
  set_bits(bits, 0, 1, event.ns);
  set_bits(bits, 1, 2, event.part);
  set_bits(bits, 3, 16, event.ctx);
  set_bits(bits, 19, 38, event.vpn);
  set_bits(bits, 57, 1, event.late);
  set_bits(bits, 58, 2, event.type);
  return bits;
}

XlatPrefetch xlat_prefetch_fields(uint64_t bits) {
  return {get_bits(bits, 19, 38), uint16_t(get_bits(bits, 3, 16)), uint8_t(get_bits(bits, 1, 2)),
          uint8_t(get_bits(bits, 0, 1))};
}

// =============================================================================
// Translations
// =============================================================================

void MmuModel::configure(const MmuConfig& config, uint64_t seed) {
  config_ = config;
  rng_.seed(seed ^ 0x6d6d75ull);
  reset();
}

void MmuModel::reset() {
  tlb_.clear();
  tlb_index_.clear();
  buffer_.clear();
  buffer_index_.clear();
  pf_ready_ = true;
  stats_.resets++;
}

void MmuModel::tlb_insert(const Key& key) {
  auto found = tlb_index_.find(key);
  if (found != tlb_index_.end()) {
    tlb_.splice(tlb_.begin(), tlb_, found->second);
    return;
  }
  if (tlb_.size() >= config_.tlb_entries) {
    tlb_index_.erase(tlb_.back());
    tlb_.pop_back();
  }
  tlb_.push_front(key);
  tlb_index_[key] = tlb_.begin();
}

uint64_t MmuModel::demand(const Access& access, uint64_t now, std::deque<MmuEvent>& events) {
  Key key{access.line, access.pc, access.part};
  stats_.translations++;

  if (!config_.bypass) {
    auto found = tlb_index_.find(key);
    if (found != tlb_index_.end()) {
      tlb_.splice(tlb_.begin(), tlb_, found->second);
      stats_.tlb_hits++;
      return config_.hit_latency;
    }
  }

  // A buffered translation moves to the TLB, late while its walk runs
  auto buffered = buffer_index_.find(key);
  if (buffered != buffer_index_.end()) {
    uint64_t ready = buffered->second->ready_edge;
    bool     late  = ready > now;
    buffer_.erase(buffered->second);
    buffer_index_.erase(buffered);
    events.push_back({1, late, access.line, access.pc, access.part, access.ns});
    stats_.useful++;
    if (late) stats_.late++;
    tlb_insert(key);
    return late ? std::max<uint64_t>(ready - now, config_.hit_latency) : config_.hit_latency;
  }

  events.push_back({0, false, access.line, access.pc, access.part, access.ns});
  stats_.walks++;
  tlb_insert(key);
  return rng_.range(config_.walk_min, config_.walk_max);
}

void MmuModel::prefetch(const XlatPrefetch& request, uint64_t now, std::deque<MmuEvent>& events) {
  Key key{request.vpn, request.ctx, request.part};
  stats_.prefetches++;
  if ((!config_.bypass && tlb_index_.count(key)) || buffer_index_.count(key)) {
    stats_.redundant++;
    return;
  }

  // The oldest entry makes room, and it was never used
  if (buffer_.size() >= config_.buffer_entries) {
    const Buffered& oldest = buffer_.front();
    events.push_back({2, false, oldest.key.vpn, oldest.key.ctx, oldest.key.part, oldest.ns});
    stats_.unused++;
    buffer_index_.erase(oldest.key);
    buffer_.pop_front();
  }
  buffer_.push_back({key, request.ns, now + rng_.range(config_.walk_min, config_.walk_max)});
  buffer_index_[key] = std::prev(buffer_.end());
}

void MmuModel::drive(uint64_t) {
  if (ready_hold_ >= 0) pf_ready_ = ready_hold_ != 0;
  else pf_ready_ = rng_.chance(config_.pf_ready);
}
