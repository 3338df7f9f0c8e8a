// =============================================================================
// tb_l2.cpp : tag-only L2 model, prefetch and probe ports
// =============================================================================
#include "tb_l2.h"

#include <algorithm>

void L2Model::configure(const L2Config& config, uint64_t seed) {
  config_ = config;
  rng_.seed(seed ^ 0x12c0ffeeull);
  unsigned lines = std::max(1u, config.kbytes * 1024 / 64);
  sets_ = std::max(1u, lines / std::max(1u, config.ways));
  ways_.assign(size_t(sets_) * config.ways, Way());
}

L2Model::Way* L2Model::find(uint64_t line) {
  Way* set = &ways_[size_t(line % sets_) * config_.ways];
  for (unsigned w = 0; w < config_.ways; w++) {
    if (set[w].valid && set[w].line == line) return &set[w];
  }
  return nullptr;
}

// Invalid way first, else least recently used. An unused prefetched
// victim is reported as a type 2 event.
L2Model::Way& L2Model::victim(uint64_t line, std::deque<L2Event>& events, unsigned pass) {
  Way* set    = &ways_[size_t(line % sets_) * config_.ways];
  Way* chosen = nullptr;
  for (unsigned w = 0; w < config_.ways && !chosen; w++) {
    if (!set[w].valid) chosen = &set[w];
  }
  if (!chosen) {
    chosen = &set[0];
    for (unsigned w = 1; w < config_.ways; w++) {
      if (set[w].used < chosen->used) chosen = &set[w];
    }
  }
  if (chosen->valid && chosen->prefetched) {
    events.push_back({2, false, chosen->line, 0, chosen->part, chosen->ns, uint16_t(pass)});
    stats_.unused++;
  }
  *chosen = Way();
  return *chosen;
}

// =============================================================================
// Demand accesses
// =============================================================================

uint64_t L2Model::demand(const Access& access, uint64_t now, std::deque<L2Event>& events, unsigned pass) {
  stats_.demands++;
  uint16_t tag = uint16_t(pass);
  uint64_t miss_latency = rng_.range(config_.fill_min, config_.fill_max);
  if (config_.bypass) {
    events.push_back({0, false, access.line, access.pc, access.part, access.ns, tag});
    stats_.misses++;
    return miss_latency;
  }

  Way* way = find(access.line);
  if (way) {
    way->used = ++stamp_;
    uint64_t latency = config_.hit_latency;
    if (way->fill_edge > now) latency = std::max<uint64_t>(latency, way->fill_edge - now);
    if (way->prefetched) {
      bool late = now < way->fill_edge;
      way->prefetched = false;
      events.push_back({1, late, access.line, access.pc, access.part, access.ns, tag});
      stats_.useful++;
      if (late) stats_.late++;
    } else {
      stats_.hits++;
    }
    return latency;
  }

  Way& fresh = victim(access.line, events, pass);
  fresh.valid     = true;
  fresh.line      = access.line;
  fresh.used      = ++stamp_;
  fresh.fill_edge = now + miss_latency;
  fresh.part      = access.part;
  fresh.ns        = access.ns;
  events.push_back({0, false, access.line, access.pc, access.part, access.ns, tag});
  stats_.misses++;
  return miss_latency;
}

// =============================================================================
// Prefetch and probe ports
// =============================================================================

void L2Model::prefetch(uint64_t line, uint8_t part, uint8_t ns, uint64_t now,
                       std::deque<L2Event>& events) {
  stats_.prefetches++;
  uint64_t done = now + rng_.range(config_.fill_min, config_.fill_max);
  if (config_.bypass || find(line)) {
    stats_.redundant++;
  } else {
    Way& fresh = victim(line, events, 0);
    fresh.valid      = true;
    fresh.prefetched = true;
    fresh.line       = line;
    fresh.used       = ++stamp_;
    fresh.fill_edge  = done;
    fresh.part       = part;
    fresh.ns         = ns;
  }

  // The credit is drawn apart only when asked for, so that runs without it
  // keep their random sequence
  if (config_.credit_max) done = now + rng_.range(config_.credit_min, config_.credit_max);
  credit_edges_.push_back(done);
}

void L2Model::probe(uint64_t line, uint64_t now) {
  stats_.probes++;
  bool hit = !config_.bypass && find(line);
  if (hit) stats_.probe_hits++;
  uint64_t edge = now + std::max(1u, config_.probe_latency);
  if (!probe_answers_.empty()) edge = std::max(edge, probe_answers_.back().edge + 1);
  probe_answers_.push_back({edge, hit});
}

void L2Model::drive(uint64_t edge) {
  credit_pulse_ = false;
  if (!credit_edges_.empty()) {
    std::sort(credit_edges_.begin(), credit_edges_.end());
    if (credit_edges_.front() <= edge) {
      credit_edges_.pop_front();
      credit_pulse_ = true;
      stats_.credits++;
    }
  }

  probe_valid_ = false;
  probe_hit_   = false;
  if (!probe_answers_.empty() && probe_answers_.front().edge <= edge) {
    probe_valid_ = true;
    probe_hit_   = probe_answers_.front().hit;
    probe_answers_.pop_front();
  }

  pf_ready_    = rng_.chance(config_.pf_ready);
  if (ready_hold_ >= 0) pf_ready_ = ready_hold_ != 0;
  probe_ready_ = rng_.chance(config_.probe_ready);
}

void L2Model::reset_ports() {
  credit_edges_.clear();
  probe_answers_.clear();
  credit_pulse_ = false;
  probe_valid_  = false;
  probe_hit_    = false;
}
