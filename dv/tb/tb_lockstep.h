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
  std::array<uint32_t, 12> pf{};
  bool     pfdrop_valid = false;
  unsigned pfdrop_count = 0;
  unsigned part_off     = 0;
  unsigned walk_done    = 0;
  bool     sampled      = false;
  unsigned degree       = 0;        // obs_degree_o bits 2:0
  unsigned xlat_degree  = 0;        // obs_degree_o bits 5:3

  // Translation prefetching
  bool     l2_accepted  = false;    // L2 handshake in this cycle
  uint32_t req          = 0;        // obs_req_o, 21 bits
  uint32_t mmu          = 0;        // obs_mmu_o, 19 bits
  bool     mmu_pf_valid = false;
  bool     mmu_pf_ready = false;
  uint64_t mmu_pf       = 0;        // mmu_pf_o, 57 bits
  bool     in_reset     = false;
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
  bool     xlat;
};

inline AccFields acc_fields(uint64_t bits) {
  return {unsigned(get_bits(bits, 21, 6)), unsigned(get_bits(bits, 5, 16)), get_bits(bits, 4, 1) != 0,
          get_bits(bits, 3, 1) != 0,   get_bits(bits, 2, 1) != 0,
          get_bits(bits, 1, 1) != 0,   get_bits(bits, 0, 1) != 0,   get_bits(bits, 27, 1) != 0};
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
  bool     xlat           = false;  // translation requests, outside the data request queue
  bool     share_shed     = false;  // shed by the translation share
};

// obs_pf carries six records of 61 bits, each with its own valid bit, and
// the class of record r in bit 366 + r. Record 5 is the translation queue.
constexpr unsigned kPfRecords    = 6;
constexpr unsigned kPfRecordBits = 61;
constexpr unsigned kPfXlatLsb    = 366;
constexpr unsigned kPfXlatRecord = 5;

inline uint64_t pf_record(const std::array<uint32_t, 12>& words, unsigned record) {
  return get_wide_bits(words, kPfRecordBits * record, kPfRecordBits);
}

inline bool pf_record_xlat(const std::array<uint32_t, 12>& words, unsigned record) {
  return get_wide_bits(words, kPfXlatLsb + record, 1) != 0;
}

inline bool pf_record_valid(uint64_t record) { return (record >> 60) & 1; }

// Batch header and lines, wry_batch_t
constexpr unsigned kBatchCountLsb = 608;
constexpr unsigned kBatchMergeLsb = 613;
constexpr unsigned kBatchIdxLsb   = 641;
constexpr unsigned kBatchXlatLsb  = 647;

// obs_mmu_o fields, wry_obs_mmu_t
struct MmuFields {
  bool     filtered;
  bool     dropped;
  bool     entered;
  unsigned seq;
};

inline MmuFields mmu_fields(uint64_t bits) {
  return {get_bits(bits, 18, 1) != 0, get_bits(bits, 17, 1) != 0, get_bits(bits, 16, 1) != 0,
          unsigned(get_bits(bits, 0, 16))};
}

// Epoch counts of one class
struct ClassCounts {
  uint64_t issued    = 0;
  uint64_t useful    = 0;
  uint64_t late      = 0;
  uint64_t unused    = 0;
  uint64_t trainings = 0;
  uint64_t matches   = 0;
};

namespace wry {
class CreditLedger;
}

class Lockstep {
public:
  Lockstep();
  ~Lockstep();

  void start(const std::string& build);
  void reset();
  void trace(bool on);

  // Register writes, with the refusal the model expects. A write the design
  // took settles any free invalidate it hangs on as not run.
  bool write_reg(uint32_t offset, uint32_t value, uint64_t cycle, bool refused);

  // Prefetch port at port timing, ahead of the deferred register writes. An
  // accepted ISSUE write is given at the end of its access cycle.
  void issue_write(uint32_t value);
  void pf_port(bool valid, bool ready, bool pulse, uint64_t cycle);
  const wry::CreditLedger& credits() const;

  // One cycle, in the order the model takes it
  void event(uint64_t bits, bool dropped, bool sampled, unsigned part_off, uint64_t cycle);
  void mmu_event(uint64_t bits, uint64_t cycle);
  void observe(const ObsCycle& obs, bool sampled_changed, bool degree_changed, uint64_t cycle);
  void row_write(uint64_t address, const RowBytes& data, bool applied);
  void row_read(uint64_t address);
  void axi_error(bool write);
  void walk_done(unsigned part, uint64_t cycle);
  void bus_error(unsigned part, uint64_t cycle);
  uint32_t status() const;
  uint32_t status_free() const;

  // End of run. FILLS, WRITEBACKS, DRAM_READ_BYTES, DRAM_WRITE_BYTES and
  // BUS_ERRORS come from the memory model's transactions, and are known once
  // every transaction has been answered, unless PMU_CTRL cleared the
  // counters since the last reset.
  void finish();
  bool pmu_known(unsigned index) const;
  uint32_t pmu(unsigned index) const;
  uint32_t pmu_slack(unsigned index) const;
  RowBytes row(unsigned part, uint32_t index) const;
  size_t trainings_pending() const;
  std::array<uint64_t, 4> trainings_behind_other_class() const;
  size_t dirty_rows(unsigned part) const;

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

  // Translation class
  static constexpr unsigned kXlatCounterFirst = 64;
  static constexpr unsigned kXlatCounters     = 16;

  // Counters 64 to 79 as read once the run has drained, against the model.
  // XLAT_SHARE_SHED is held to the range the model gives. Returns false on
  // a mismatch, which is also kept as the divergence.
  bool check_xlat_counters(const std::array<uint32_t, kXlatCounters>& counters);

  unsigned xlat_degree() const;
  ClassCounts class_counts(unsigned cls) const;
  size_t mmu_in_flight() const;
  uint64_t xlat_prefetches() const { return xlat_prefetches_; }
  uint64_t xlat_batches() const { return xlat_batches_; }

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
  uint64_t              xlat_prefetches_ = 0;
  uint64_t              xlat_batches_   = 0;
  std::string           key_row_first_;

  // Memory model counts since the last reset
  uint64_t              axi_reads_        = 0;
  uint64_t              axi_read_errors_  = 0;
  uint64_t              axi_writes_       = 0;
  uint64_t              axi_write_errors_ = 0;
  bool                  axi_exact_        = true;
};
