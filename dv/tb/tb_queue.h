// =============================================================================
// tb_queue.h : request queue and miss register checks
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "tb_lockstep.h"

class QueueCheck {
public:
  static constexpr unsigned kEntries = 8;
  static constexpr unsigned kMshrs   = 16;

  void reset();

  // One cycle out of reset. reads is the number of AXI reads outstanding
  // after the previous edge. mdpf_absent is set on a build without metadata
  // prefetching.
  void sample(uint64_t cycle, uint32_t req, uint32_t mdc, bool acc_valid, uint64_t acc, unsigned reads,
              bool mdpf_absent);

  // Requests of the next access the model processed, in record order
  void decided(const AccessRequests& requests);

  // Records still waiting for the model at the end of a run
  unsigned undecided() const;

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
  };

  void advance();
  void check(const Cycle& now, unsigned next_count);
  void fail(uint64_t cycle, const std::string& text);

  std::deque<Cycle>          cycles_;
  std::deque<AccessRequests> decided_;
  std::deque<unsigned>       queue_;  // operation of each queued request, head first
  std::string                failure_;
  bool                       trainings_queued_ = false;
  bool                       predicts_queued_  = false;

  // Figures of the run
  uint64_t cycles_checked_    = 0;
  uint64_t records_           = 0;
  uint64_t predicts_          = 0;
  uint64_t trainings_         = 0;
  uint64_t shed_full_         = 0;  // predicts shed with no entry free
  uint64_t shed_stamp_        = 0;  // predicts shed with entries free
  uint64_t stamp_possible_    = 0;  // predicts for which that was legal
  uint64_t shed_train_        = 0;
  uint64_t shed_train_after_  = 0;  // shed behind a predict of the same access
  uint64_t full_cycles_       = 0;
  uint64_t pops_              = 0;
  unsigned peak_              = 0;
  unsigned most_mshrs_        = 0;
  unsigned most_reads_        = 0;
  std::array<uint64_t, 4> holds_{};
};
