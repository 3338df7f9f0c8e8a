// =============================================================================
// tb_degree.h : degree changes against the epoch rules
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <string>

class DegreeCheck {
public:
  void reset();

  // Accepted register writes, at the edge that completed them
  void write(uint32_t offset, uint32_t value, uint64_t edge);

  // Numbered event, at the edge it took its number. An event of the other
  // class counts towards the epoch alone.
  void event(unsigned type, uint64_t edge, bool own_class = true);

  // obs_sampled_o and obs_degree_o of the cycle that ends at edge, after the
  // events of that edge
  void sample(uint64_t edge, bool sampled, unsigned degree);

  const std::string& failure() const { return failure_; }
  uint64_t failures() const { return failures_; }
  uint64_t changes() const { return changes_; }
  uint64_t ends_judged() const { return ends_judged_; }
  uint64_t exits_judged() const { return exits_judged_; }

  // The datasheet times the mode change of an epoch end only, for obs_acc
  // records 6 cycles or more after the acceptance of the ending event. The
  // degree comes from the same action of the same end, so it is held to the
  // same bound on obs_degree_o.
  static constexpr uint64_t kLatency = 6;

  // A register write reaches the degree within this many cycles
  static constexpr uint64_t kWriteSettle = 8;

private:
  struct End {
    uint64_t edge   = 0;
    uint64_t useful = 0;
    uint64_t unused = 0;
    bool     used   = false;
    bool     judged = false;
  };
  struct Seen {
    uint64_t edge;
    bool     sampled;
    unsigned degree;
  };

  bool halves(const End& end) const;
  bool full_rule(unsigned degree, const End& end, unsigned ceiling, unsigned after) const;
  bool write_near(uint64_t from, uint64_t to) const;
  const Seen* seen_at(uint64_t edge) const;
  bool modes_over(uint64_t from, uint64_t to, bool* full, bool* sampled) const;
  void check_change(uint64_t edge, unsigned before, unsigned after);
  void judge_end(End& end, uint64_t edge);
  void judge_exit(uint64_t fall, uint64_t edge);
  void report(const std::string& text);

  // Registers as written
  uint32_t epoch_len_    = 0x4000;
  unsigned acc_low_      = 2;
  bool     throttle_en_  = true;
  unsigned ceiling_      = 2;
  unsigned ceiling_old_  = 2;
  bool     throttle_old_ = true;
  uint64_t method_edge_  = 0;
  uint64_t ctrl_edge_    = 0;
  uint64_t written_edge_ = 0;  // METHOD, CTRL, THROTTLE or EPOCH_LEN
  bool     written_      = false;

  // Open epoch
  uint64_t epoch_events_ = 0;
  uint64_t useful_       = 0;
  uint64_t unused_       = 0;

  std::deque<End>      ends_;
  std::deque<Seen>     seen_;
  std::deque<uint64_t> falls_;
  uint64_t             last_used_ = 0;
  bool                 any_used_  = false;

  std::string failure_;
  uint64_t    failures_     = 0;
  uint64_t    changes_      = 0;
  uint64_t    ends_judged_  = 0;
  uint64_t    exits_judged_ = 0;
};
