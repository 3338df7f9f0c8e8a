// =============================================================================
// tb_mmu.h : MMU model with TLB, prefetch buffer and walker
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <list>
#include <set>
#include <string>
#include <unordered_map>

#include "tb_trace.h"
#include "tb_util.h"

struct MmuEvent {
  uint8_t  type;
  bool     late;
  uint64_t vpn;
  uint16_t ctx;
  uint8_t  part;
  uint8_t  ns;
};

struct XlatPrefetch {
  uint64_t vpn;
  uint16_t ctx;
  uint8_t  part;
  uint8_t  ns;
};

// Layouts of mmu_ev_i and mmu_pf_o
uint64_t mmu_event_bits(const MmuEvent& event);
XlatPrefetch xlat_prefetch_fields(uint64_t bits);

struct MmuStats {
  uint64_t translations = 0;
  uint64_t tlb_hits     = 0;
  uint64_t walks        = 0;  // type 0
  uint64_t useful       = 0;  // type 1
  uint64_t late         = 0;
  uint64_t unused       = 0;  // type 2
  uint64_t prefetches   = 0;  // taken from mmu_pf
  uint64_t redundant    = 0;  // already in the TLB or the buffer
  uint64_t resets       = 0;
};

struct MmuConfig {
  unsigned tlb_entries    = 64;
  unsigned buffer_entries = 16;
  unsigned walk_min       = 20;
  unsigned walk_max       = 200;
  unsigned hit_latency    = 2;
  double   pf_ready       = 1.0;
  bool     bypass         = false;  // every demand misses the TLB
};

class MmuModel {
public:
  void configure(const MmuConfig& config, uint64_t seed);

  // Demand translation, appending the events it causes. Returns the cycles
  // until the translation is ready for the next dependent access.
  uint64_t demand(const Access& access, uint64_t now, std::deque<MmuEvent>& events);

  // Prefetch taken on mmu_pf, with the unused evictions it causes
  void prefetch(const XlatPrefetch& request, uint64_t now, std::deque<MmuEvent>& events);

  // mmu_pf_ready_i for the cycle ending at edge, unless held by a test
  void drive(uint64_t edge);
  bool pf_ready() const { return pf_ready_; }
  void hold_ready(int level) { ready_hold_ = level; }
  void set_ready_rate(double rate) { config_.pf_ready = rate; }

  // Reset of the MMU alone: TLB, buffer and walks are lost
  void reset();

  const MmuStats& stats() const { return stats_; }
  const MmuConfig& config() const { return config_; }

private:
  struct Key {
    uint64_t vpn;
    uint16_t ctx;
    uint8_t  part;
    bool operator==(const Key& other) const {
      return vpn == other.vpn && ctx == other.ctx && part == other.part;
    }
  };
  struct KeyHash {
    size_t operator()(const Key& key) const {
      return std::hash<uint64_t>()(key.vpn * 0x9e3779b97f4a7c15ull ^ uint64_t(key.ctx) << 40 ^ key.part);
    }
  };
  struct Buffered {
    Key      key;
    uint8_t  ns;
    uint64_t ready_edge;
  };

  void tlb_insert(const Key& key);

  MmuConfig config_;
  Rng       rng_;

  // TLB in LRU order, most recent first
  std::list<Key>                                                  tlb_;
  std::unordered_map<Key, std::list<Key>::iterator, KeyHash>      tlb_index_;

  // Prefetch buffer in fill order, oldest first
  std::list<Buffered>                                             buffer_;
  std::unordered_map<Key, std::list<Buffered>::iterator, KeyHash> buffer_index_;

  bool     pf_ready_   = true;
  int      ready_hold_ = -1;
  MmuStats stats_;
};
