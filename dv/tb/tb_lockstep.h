// =============================================================================
// tb_lockstep.h : adapter between the harness and the reference model
// =============================================================================
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "tb_util.h"

// Raw observation words as sampled at the ports
struct ObsCycle {
  bool     drop        = false;
  bool     upd_valid   = false;
  uint64_t upd         = 0;
  bool     merge_valid = false;
  uint64_t merge       = 0;
  bool     batch_valid = false;
  std::array<uint32_t, 21> batch{};
  bool     pf_valid    = false;
  uint64_t pf          = 0;
  bool     pfdrop_valid = false;
  unsigned pfdrop_count = 0;
  unsigned part_off    = 0;
  bool     sampled     = false;
  unsigned degree      = 0;
};

// The model sits behind this class so that the harness builds and runs when
// the model is not linked. Every check then reports "model: not linked".
class Lockstep {
public:
  Lockstep();
  ~Lockstep();

  bool linked() const;
  void enable(bool on) { enabled_ = on && linked(); }
  bool enabled() const { return enabled_; }

  void start(const std::string& build);
  void reset();
  void trace(bool on);

  // Register writes, with the refusal the model expects
  bool write_reg(uint32_t offset, uint32_t value, bool* refused_expected, uint64_t cycle);

  // One cycle, in the order the model takes it
  void event(uint64_t bits, bool dropped, bool sampled, unsigned part_off, uint64_t cycle);
  void observe(const ObsCycle& obs, bool sampled_changed, bool degree_changed);
  void row_write(uint64_t address, const RowBytes& data, bool applied);
  void walk_done(unsigned part);
  void bus_error(unsigned part, uint64_t cycle);

  // End of run
  void finish();
  bool pmu_known(unsigned index) const;
  uint32_t pmu(unsigned index) const;
  uint32_t pmu_slack(unsigned index) const;
  bool row(unsigned part, uint32_t index, RowBytes& data) const;

  // First divergence, empty while in step
  const std::string& divergence() const { return divergence_; }
  uint64_t batches() const { return batches_; }
  uint64_t rows_checked() const { return rows_; }

private:
  void verdict(bool ok, const std::string& what);

  struct Impl;
  std::unique_ptr<Impl> impl_;
  bool                  enabled_ = false;
  std::string           divergence_;
  uint64_t              batches_ = 0;
  uint64_t              rows_    = 0;
};
