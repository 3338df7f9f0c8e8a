// =============================================================================
// tb_lockstep.h : adapter between the harness and the reference model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "tb_util.h"

// Raw observation words as sampled at the ports
struct ObsCycle {
  bool     drop         = false;
  bool     acc_valid    = false;
  uint64_t acc          = 0;
  bool     upd_valid    = false;
  uint64_t upd          = 0;
  bool     merge_valid  = false;
  uint64_t merge        = 0;
  bool     batch_valid  = false;
  std::array<uint32_t, 21> batch{};
  bool     pf_valid     = false;
  std::array<uint32_t, 10> pf{};
  bool     pfdrop_valid = false;
  unsigned pfdrop_count = 0;
  unsigned part_off     = 0;
  unsigned walk_done    = 0;
  bool     sampled      = false;
  unsigned degree       = 0;
};

// obs_acc fields, wry_obs_acc_t
struct AccFields {
  unsigned idx;
  unsigned seq;
  bool     filter_clear;
  bool     sampled;
  bool     shed_batch;
  bool     shed_predict;
  bool     shed_train;
};

inline AccFields acc_fields(uint64_t bits) {
  return {unsigned(get_bits(bits, 21, 6)), unsigned(get_bits(bits, 5, 16)), get_bits(bits, 4, 1) != 0,
          get_bits(bits, 3, 1) != 0,   get_bits(bits, 2, 1) != 0,
          get_bits(bits, 1, 1) != 0,   get_bits(bits, 0, 1) != 0};
}

// Requests of one processed access, as the model decided them
struct AccessRequests {
  unsigned seq            = 0;
  bool     predict        = false;
  bool     train          = false;
  bool     new_key        = false;
  bool     stamp_possible = false;  // a predict shed with entries free is legal
  bool     trigger        = false;  // a batch trigger in full mode
  bool     trigger_known  = true;   // no BATCH write in flight leaves it open
};

// obs_pf carries five records of 61 bits, each with its own valid bit
constexpr unsigned kPfRecords    = 5;
constexpr unsigned kPfRecordBits = 61;

inline uint64_t pf_record(const std::array<uint32_t, 10>& words, unsigned record) {
  return get_wide_bits(words, kPfRecordBits * record, kPfRecordBits);
}

inline bool pf_record_valid(uint64_t record) { return (record >> 60) & 1; }

// Batch header and lines, wry_batch_t
constexpr unsigned kBatchCountLsb = 608;
constexpr unsigned kBatchMergeLsb = 613;
constexpr unsigned kBatchIdxLsb   = 641;

class Lockstep {
public:
  Lockstep();
  ~Lockstep();

  void start(const std::string& build);
  void reset();
  void trace(bool on);

  // Register writes, with the refusal the model expects
  bool write_reg(uint32_t offset, uint32_t value, uint64_t cycle);

  // One cycle, in the order the model takes it
  void event(uint64_t bits, bool dropped, bool sampled, unsigned part_off, uint64_t cycle);
  void observe(const ObsCycle& obs, bool sampled_changed, bool degree_changed, uint64_t cycle);
  void row_write(uint64_t address, const RowBytes& data, bool applied);
  void walk_done(unsigned part, uint64_t cycle);
  void bus_error(unsigned part, uint64_t cycle);
  uint32_t status() const;

  // End of run
  void finish();
  bool pmu_known(unsigned index) const;
  uint32_t pmu(unsigned index) const;
  uint32_t pmu_slack(unsigned index) const;
  RowBytes row(unsigned part, uint32_t index) const;
  size_t trainings_pending() const;

  // Requests of the next processed access not yet taken, false when none
  bool next_requests(AccessRequests* requests);

  // Batches of the access of seq recorded from cycle since on, with the
  // prefetches the model paired with each
  struct BatchIssued {
    bool     after_merge = false;
    uint64_t cycle       = 0;
    unsigned lines       = 0;
    unsigned lost        = 0;
    unsigned issued      = 0;
    uint64_t first_issue = ~uint64_t(0);  // issue handshake edge
  };
  std::vector<BatchIssued> batches_of(unsigned seq, uint64_t since) const;

  // Nothing but a training is still owed for the access of seq
  bool access_settled(unsigned seq);

  // First divergence, empty while in step
  const std::string& divergence() const { return divergence_; }
  uint64_t batches() const { return batches_; }
  uint64_t rows_checked() const { return rows_; }
  uint64_t accesses() const { return accesses_; }

  // First invariant, checked apart from the batch comparison
  uint64_t key_row_lines() const { return key_row_lines_; }
  uint64_t key_row_misses() const { return key_row_misses_; }
  const std::string& key_row_first() const { return key_row_first_; }

  // How the model judged the obs_merge records
  struct MergeJudged {
    uint64_t merged       = 0;
    uint64_t alias_merged = 0;
    uint64_t stale_moved  = 0;
    uint64_t stale_gone   = 0;
    uint64_t stale_taken  = 0;
    uint64_t tag_miss     = 0;
  };
  MergeJudged merges_judged() const;

private:
  void verdict(bool ok, const std::string& what);

  struct Impl;
  std::unique_ptr<Impl> impl_;
  std::string           divergence_;
  uint64_t              batches_        = 0;
  uint64_t              rows_           = 0;
  uint64_t              accesses_       = 0;
  uint64_t              key_row_lines_  = 0;
  uint64_t              key_row_misses_ = 0;
  std::string           key_row_first_;
};
