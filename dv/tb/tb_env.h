// =============================================================================
// tb_env.h : top-level testbench around wry_top
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <unordered_set>
#include <string>
#include <vector>

#include "tb_axi.h"
#include "tb_l2.h"
#include "tb_lockstep.h"
#include "tb_trace.h"
#include "tb_util.h"

class Vwry_top;
class VerilatedContext;

// =============================================================================
// Register map
// =============================================================================
namespace reg {
constexpr uint32_t kId         = 0x000;
constexpr uint32_t kCtrl       = 0x004;
constexpr uint32_t kMethod     = 0x008;
constexpr uint32_t kFilter     = 0x00C;
constexpr uint32_t kEpochLen   = 0x010;
constexpr uint32_t kDecay      = 0x014;
constexpr uint32_t kIssue      = 0x018;
constexpr uint32_t kThrottle   = 0x01C;
constexpr uint32_t kStatus     = 0x020;
constexpr uint32_t kIrqStatus  = 0x024;
constexpr uint32_t kIrqEnable  = 0x028;
constexpr uint32_t kCmd        = 0x02C;
constexpr uint32_t kBuild      = 0x030;
constexpr uint32_t kPartBaseLo = 0x040;
constexpr uint32_t kPartBaseHi = 0x044;
constexpr uint32_t kPartCfg    = 0x048;
constexpr uint32_t kPartStride = 0x010;
constexpr uint32_t kPmu        = 0x100;
constexpr uint32_t kPmuCtrl    = 0x1FC;
}  // namespace reg

// PMU counter numbers
namespace pmu {
enum : unsigned {
  kAccepted = 0, kDropFull, kFiltDisabled, kFiltSecure, kFiltSampled, kFiltReserved,
  kFeedback, kTrained, kKeys, kKeysNew, kPredicts, kTrainings, kPcAlloc, kPredictHit,
  kPredictMiss, kTrainHit, kTrainMiss, kMdpfHit, kMdpfMiss, kMdpfDropMshr, kFills,
  kWritebacks, kDataAccess, kFencedDiscard, kUpdChanged, kUpdUnchanged, kUpdDiscarded,
  kUpdInsDropped, kUpdThinned, kUpdPruned, kMergeDone, kMergeStale, kBatches,
  kPfCandidates, kPfRecent, kPfDropFull, kPfDropProbe, kPfDropStale, kPfIssued,
  kMdpfSent, kMdpfDropWait, kDramReadBytes, kDramWriteBytes, kBusErrors, kPfUseful,
  kPfLate, kPfUnused, kModeChanges, kCount
};
extern const char* const kNames[kCount];
}  // namespace pmu

using PmuSnapshot = std::array<uint32_t, pmu::kCount>;

// =============================================================================
// Options
// =============================================================================
struct Options {
  std::string test   = "run";
  std::string gen    = "listwalk:nodes=4096:pcs=4:passes=4";
  std::string pace   = "every:2";
  std::string build  = "full";
  std::string target = "test";
  uint64_t    seed   = 1;

  // METHOD and CTRL
  unsigned hist      = 4;
  unsigned sparsity  = 4;
  unsigned batch     = 2;
  unsigned degree    = 2;
  bool     order_ctx = false;
  long     thin_frac = -1;
  long     prune_limit = -1;
  int      throttle  = -1;
  int      mdpf      = -1;
  int      probe     = -1;
  int      secure    = -1;

  // Other registers, -1 keeps the reset value
  long     credits     = -1;
  long     stale       = -1;
  long     mdpf_wait   = -1;
  long     epoch_len   = -1;
  long     rotate      = -1;
  long     decay_shift = -1;
  long     part_size   = -1;

  AxiConfig axi;
  L2Config  l2;

  bool     model      = true;   // lockstep with the reference model
  unsigned window     = 8;      // passes counted as steady state
  unsigned watchdog   = 5000;
  uint64_t max_cycles = 0;
  bool     keep_going = false;  // a design assertion is recorded, not fatal
  bool     verbose    = false;
  bool     model_trace = false;
};

// =============================================================================
// Testbench
// =============================================================================
class Tb {
public:
  Tb(const Options& options, int argc, char** argv);
  ~Tb();

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  void step();
  void run(uint64_t cycles);
  uint64_t now() const { return edge_; }

  // Reset with every port model; release leaves the block running
  void reset_assert();
  void reset_release();
  void reset(unsigned cycles = 8);
  bool in_reset() const { return reset_edges_ < 3; }

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  struct ApbResult {
    uint32_t data  = 0;
    bool     error = false;
  };
  ApbResult apb(bool write, uint32_t address, uint32_t data);
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t value);
  PmuSnapshot read_pmu();

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  void configure();
  uint64_t part_base(unsigned part) const { return part_base_[part]; }
  unsigned part_size(unsigned part) const { return part_size_[part]; }
  bool feature(unsigned bit) const { return (build_reg_ >> bit) & 1; }

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  void set_trace(TraceGen* trace) { trace_ = trace; }
  void set_pace(const std::string& pace);
  void push_event(const L2Event& event) { direct_.push_back(event); }
  void hold_part(unsigned part, bool hold) { held_parts_ = hold ? (held_parts_ | (1u << part)) : (held_parts_ & ~(1u << part)); }
  void pause(bool on) { paused_ = on; }
  bool traffic_done() const;
  bool quiet() const;
  bool drain(unsigned quiet_cycles = 64);
  // Hold the trace before the first access of a pass or phase (0 for none)
  void stop_at(unsigned pass, unsigned phase = 0);
  bool at_stop() const { return at_stop_; }
  void set_reset_noise(bool on) { reset_noise_ = on; }
  unsigned walks_done() const { return walks_done_; }
  void clear_walks_done() { walks_done_ = 0; }

  // ---------------------------------------------------------------------------
  // Checks and results
  // ---------------------------------------------------------------------------
  // fail() stops the run, flag() records a failure and lets it go on
  void fail(const std::string& text);
  void flag(const std::string& text);
  bool failed() const { return !failure_.empty() || !lockstep_.divergence().empty(); }
  bool passed() const { return !failed() && flags_.empty(); }
  std::string failure() const;
  const std::vector<std::string>& flags() const { return flags_; }
  void require_model();
  bool end_checks(const PmuSnapshot& counters);

  // Harness counts since the last reset
  struct Counts {
    uint64_t accepted   = 0;
    uint64_t by_type[4] = {0, 0, 0, 0};
    uint64_t late       = 0;
    uint64_t drops      = 0;
    uint64_t pf_issued  = 0;
    uint64_t probes     = 0;
    uint64_t ar         = 0;
    uint64_t aw         = 0;
    uint64_t bus_errors = 0;
    uint64_t mode_changes = 0;
    uint64_t batches    = 0;
  };
  const Counts& counts() const { return counts_; }

  // Port-level cover points, printed at the end of every run
  std::map<std::string, uint64_t>& cover() { return cover_; }
  void hit(const std::string& point, uint64_t count = 1) { cover_[point] += count; }

  L2Model&       l2() { return l2_; }
  AxiMem&        mem() { return mem_; }
  Lockstep&      lockstep() { return lockstep_; }
  const Options& options() const { return options_; }
  bool           sampled() const { return sampled_; }
  unsigned       degree() const { return degree_; }
  bool           irq() const { return irq_; }

  // Edges of the last event and prefetch handshakes
  uint64_t last_event_edge() const { return last_event_edge_; }
  uint64_t first_event_edge() const { return first_event_edge_; }
  uint64_t last_pf_edge() const { return last_pf_edge_; }
  uint64_t first_pf_after(uint64_t edge) const;

  // Row indices of the accesses accepted for a partition
  const std::unordered_set<uint32_t>& rows_touched(unsigned part) const { return rows_touched_[part & 3]; }

  // Walk completions the harness expects, reported to the model on irq_o
  void expect_walk(unsigned part) { walks_pending_ |= 1u << part; }
  void complete_walk(unsigned part);

  void log(const std::string& text) const;

private:
  struct Sample;
  void sample(Sample& s);
  void process(const Sample& s);
  void drive();
  void apply_pins();
  bool next_event(L2Event& event);
  bool pace_allows();
  void pack_event(const L2Event& event);

  Options                   options_;
  std::unique_ptr<VerilatedContext> context_;
  Vwry_top*                 top_ = nullptr;
  L2Model                   l2_;
  AxiMem                    mem_;
  Lockstep                  lockstep_;
  Rng                       rng_;

  uint64_t                  edge_        = 0;
  bool                      rst_low_     = true;
  unsigned                  reset_edges_ = 0;

  // Events
  TraceGen*                 trace_ = nullptr;
  std::deque<L2Event>       pending_;
  std::deque<L2Event>       direct_;
  bool                      ev_valid_    = false;
  L2Event                   ev_current_{};
  uint64_t                  ev_bits_     = 0;
  uint64_t                  ev_noise_    = 0;
  bool                      credit_in_    = false;
  bool                      probe_rsp_in_ = false;
  bool                      probe_hit_in_ = false;
  unsigned                  held_parts_  = 0;
  bool                      paused_      = false;
  enum class Pace { Every, Burst, Random } pace_kind_ = Pace::Every;
  unsigned                  pace_a_ = 1;
  unsigned                  pace_b_ = 0;
  double                    pace_p_ = 1.0;
  uint64_t                  pace_count_ = 0;

  // Events waiting two cycles for their drop flag
  struct Accepted {
    uint64_t edge;
    uint64_t bits;
    bool     sampled;
    unsigned part_off;
  };
  std::deque<Accepted>      accepted_;

  // APB
  bool                      psel_ = false, penable_ = false, pwrite_ = false;
  uint32_t                  paddr_ = 0, pwdata_ = 0;

  // Prefetch port
  int                       credits_ = 16;
  unsigned                  credit_reload_ = 16;
  unsigned                  probes_out_ = 0;
  bool                      probe_wait_ = false;
  uint64_t                  probe_last_ = 0;
  std::deque<std::pair<uint64_t, uint64_t>> issued_obs_;   // (edge, pf bits)
  std::deque<std::pair<uint64_t, uint64_t>> issued_port_;  // (edge, pf bits)

  // Observed state
  bool                      sampled_ = false;
  unsigned                  degree_  = 0;
  bool                      irq_     = false;
  unsigned                  walks_pending_ = 0;
  uint64_t                  last_event_edge_ = 0;
  uint64_t                  first_event_edge_ = 0;
  uint64_t                  last_pf_edge_    = 0;
  uint64_t                  last_progress_   = 0;
  uint64_t                  last_activity_   = 0;
  bool                      pf_valid_seen_   = false;
  unsigned                  walks_done_      = 0;
  bool                      reset_noise_     = false;

  // Trace look-ahead, so that a run can stop at a pass or phase boundary
  bool                      exhausted_   = false;
  bool                      have_ahead_  = false;
  Access                    ahead_{};
  unsigned                  ahead_pass_  = 0;
  unsigned                  ahead_phase_ = 0;
  unsigned                  stop_pass_   = 0;
  unsigned                  stop_phase_  = 0;
  bool                      at_stop_     = false;

  // Port model results taken into the lockstep order
  struct RowWrite {
    uint64_t address;
    RowBytes data;
    bool     applied;
  };
  std::vector<RowWrite>     rows_written_;
  std::vector<unsigned>     errors_pending_;

  // Register writes, bus errors and walk completions reach the model in
  // acceptance order: after the events accepted up to their edge, before
  // any accepted later
  struct Deferred {
    uint64_t              edge;
    std::function<void()> action;
  };
  std::deque<Deferred>      deferred_;
  void defer(std::function<void()> action) { deferred_.push_back({edge_, std::move(action)}); }
  void apply_deferred(uint64_t up_to);

  // APB transfer in progress
  bool                      apb_done_ = false;
  unsigned                  apb_wait_ = 0;
  ApbResult                 apb_result_;

  std::deque<uint64_t>      pf_edges_;
  std::array<std::unordered_set<uint32_t>, 4> rows_touched_;

  std::set<std::string>     reset_reported_;
  bool                      assert_reported_   = false;
  bool                      axi_reported_      = false;
  bool                      watchdog_reported_ = false;

  // Configuration as programmed
  std::array<uint64_t, 4>   part_base_{};
  std::array<unsigned, 4>   part_size_{{18, 18, 18, 18}};
  uint32_t                  build_reg_ = 0;
  bool                      probe_on_ = true;

  Counts                    counts_;
  std::map<std::string, uint64_t> cover_;
  std::string               failure_;
  std::vector<std::string>  flags_;
  bool                      ready_reported_ = false;
};

// =============================================================================
// Tests
// =============================================================================
struct TestResult {
  bool                      pass = false;
  std::vector<std::string>  notes;
};

int run_test(Tb& tb, const Options& options);
