// =============================================================================
// tb_l2.h : tag-only L2 model, prefetch and probe ports
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "tb_trace.h"
#include "tb_util.h"

struct L2Event {
  uint8_t  type;
  bool     late;
  uint64_t line;
  uint16_t pc;
  uint8_t  part;
  uint8_t  ns;
  uint16_t pass = 0;
};

struct L2Stats {
  uint64_t demands       = 0;
  uint64_t hits          = 0;
  uint64_t misses        = 0;  // type 0
  uint64_t useful        = 0;  // type 1
  uint64_t late          = 0;
  uint64_t unused        = 0;  // type 2
  uint64_t prefetches    = 0;
  uint64_t redundant     = 0;  // prefetch of a line already present
  uint64_t probes        = 0;
  uint64_t probe_hits    = 0;
  uint64_t credits       = 0;
};

struct L2Config {
  unsigned kbytes         = 2048;
  unsigned ways           = 16;
  unsigned fill_min       = 80;
  unsigned fill_max       = 200;
  unsigned hit_latency    = 12;  // a demand hit, as seen by the next dependent access
  unsigned probe_latency  = 1;
  unsigned credit_min     = 0;  // credit return after the transfer, 0 with the fill
  unsigned credit_max     = 0;
  double   pf_ready       = 1.0;
  double   probe_ready    = 1.0;
  bool     bypass         = false;  // every demand is a miss event
};

class L2Model {
public:
  void configure(const L2Config& config, uint64_t seed);

  // Demand access, appending the events it causes. Returns the cycles until
  // its data returns: the hit latency, the rest of a prefetch fill still in
  // flight, or a miss latency drawn like a fill.
  uint64_t demand(const Access& access, uint64_t now, std::deque<L2Event>& events, unsigned pass = 0);

  // Prefetch and probe handshakes
  void prefetch(uint64_t line, uint8_t part, uint8_t ns, uint64_t now, std::deque<L2Event>& events);
  void probe(uint64_t line, uint64_t now);

  // Port drive for the cycle ending at edge 'edge'
  void drive(uint64_t edge);
  bool credit_pulse() const { return credit_pulse_; }
  bool probe_valid() const { return probe_valid_; }
  bool probe_hit() const { return probe_hit_; }
  bool pf_ready() const { return pf_ready_; }
  // pf_ready_i held at a level from the next cycle, -1 for the random rate
  void hold_ready(int level) { ready_hold_ = level; }
  bool probe_ready() const { return probe_ready_; }

  // Port logic reset with the block
  void reset_ports();

  const L2Stats& stats() const { return stats_; }

private:
  struct Way {
    bool     valid      = false;
    bool     prefetched = false;
    uint64_t line       = 0;
    uint64_t used       = 0;
    uint64_t fill_edge  = 0;
    uint8_t  part       = 0;
    uint8_t  ns         = 1;
  };

  Way* find(uint64_t line);
  Way& victim(uint64_t line, std::deque<L2Event>& events, unsigned pass);

  L2Config              config_;
  Rng                   rng_;
  unsigned              sets_ = 1;
  std::vector<Way>      ways_;
  uint64_t              stamp_ = 0;
  std::deque<uint64_t>  credit_edges_;
  struct Answer {
    uint64_t edge;
    bool     hit;
  };
  std::deque<Answer>    probe_answers_;
  bool                  credit_pulse_ = false;
  bool                  probe_valid_  = false;
  bool                  probe_hit_    = false;
  bool                  pf_ready_     = true;
  int                   ready_hold_   = -1;
  bool                  probe_ready_  = true;
  L2Stats               stats_;
};
