// =============================================================================
// tb_queue.h : request queue, trigger queue and miss register checks
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "tb_lockstep.h"

class QueueCheck {
public:
  static constexpr unsigned kEntries  = 8;
  static constexpr unsigned kTriggers = 16;
  static constexpr unsigned kMshrs    = 16;

  // Cycles around a sampled-mode entry in which the trigger queue may empty
  static constexpr uint64_t kEntrySlack = 4;

  void reset();

  // One cycle out of reset. reads is the number of AXI reads outstanding
  // after the previous edge. mdpf_absent is set on a build without metadata
  // prefetching, and sampled is obs_sampled_o.
  void sample(uint64_t cycle, uint32_t req, uint32_t mdc, bool acc_valid, uint64_t acc, unsigned reads,
              bool mdpf_absent, bool sampled);

  // Requests of the next access the model processed, in record order
  void decided(const AccessRequests& requests);

  // Records still waiting for the model at the end of a run
  unsigned undecided() const;

  // Cycles checked in which the head was not popped, so bit 2 of obs_req_o
  // had to show it waiting at admission
  uint64_t required_waits() const { return required_waits_; }

  const std::string& failure() const { return failure_; }
  void print() const;

private:
  struct Cycle {
    uint64_t cycle      = 0;
    unsigned count      = 0;
    bool     waiting    = false;
    unsigned head_op    = 0;
    unsigned causes     = 0;
    bool     acc_valid  = false;
    unsigned seq        = 0;
    bool     shed_predict = false;
    bool     shed_train   = false;
    bool     shed_batch   = false;
    bool     xlat         = false;
    unsigned trig_count   = 0;
    bool     trig_pending = false;
  };

  void advance();
  void check(const Cycle& now, const Cycle& next);
  void check_triggers(const Cycle& now, const Cycle& next, const AccessRequests* requests);
  void fail(uint64_t cycle, const std::string& text);

  std::deque<Cycle>          cycles_;
  std::deque<AccessRequests> decided_;
  std::deque<unsigned>       queue_;  // operation of each queued request, head first
  std::string                failure_;
  bool                       trainings_queued_ = false;
  bool                       predicts_queued_  = false;
  bool                       sampled_          = false;
  uint64_t                   entry_cycle_      = ~uint64_t(0);

  // Figures of the run
  uint64_t cycles_checked_    = 0;
  uint64_t records_           = 0;
  uint64_t xlat_records_      = 0;  // of the translation class, triggers only
  uint64_t predicts_          = 0;
  uint64_t trainings_         = 0;
  uint64_t shed_full_         = 0;  // predicts shed with no entry free
  uint64_t shed_stamp_        = 0;  // predicts shed with entries free
  uint64_t stamp_possible_    = 0;  // predicts for which that was legal
  uint64_t shed_train_        = 0;
  uint64_t shed_train_after_  = 0;  // shed behind a predict of the same access
  uint64_t triggers_          = 0;
  uint64_t shed_batch_        = 0;
  uint64_t trig_full_cycles_  = 0;
  unsigned trig_peak_         = 0;
  uint64_t full_cycles_       = 0;
  uint64_t pops_              = 0;
  uint64_t waits_             = 0;  // cycles with bit 2 of obs_req_o set
  uint64_t required_waits_    = 0;  // cycles whose head was not popped
  unsigned peak_              = 0;
  unsigned most_mshrs_        = 0;
  unsigned most_reads_        = 0;
  std::array<uint64_t, 4> holds_{};
};
