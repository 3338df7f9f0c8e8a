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
#include <unordered_map>
#include <unordered_set>
#include <string>
#include <vector>

#include "tb_axi.h"
#include "tb_degree.h"
#include "tb_l2.h"
#include "tb_lockstep.h"
#include "tb_meter.h"
#include "tb_mmu.h"
#include "tb_queue.h"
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
constexpr uint32_t kVersion    = 0x034;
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
  kAccepted = 0, kDropFull, kFiltDisabled, kFiltSecure, kShedPredict, kFiltReserved,
  kFeedback, kTrained, kKeys, kKeysNew, kPredicts, kTrainings, kPcAlloc, kPredictHit,
  kPredictMiss, kTrainHit, kTrainMiss, kMdpfHit, kMdpfMiss, kMdpfDropMshr, kFills,
  kWritebacks, kDataAccess, kFencedDiscard, kUpdChanged, kUpdUnchanged, kUpdDiscarded,
  kUpdInsDropped, kUpdThinned, kUpdPruned, kMergeDone, kMergeStale, kBatches,
  kPfCandidates, kPfRecent, kPfDropFull, kPfDropProbe, kPfDropStale, kPfIssued,
  kMdpfSent, kMdpfDropWait, kDramReadBytes, kDramWriteBytes, kBusErrors, kPfUseful,
  kPfLate, kPfUnused, kModeChanges, kShedTrain, kWbDiscard, kShedTrainNew, kShedBatch, kCount
};
extern const char* const kNames[kCount];

// Translation counters, numbered from 64
enum : unsigned {
  kXAccepted = 0, kXFiltReserved, kXFiltOff, kXDropFull, kXFeedback, kXFiltDisabled, kXFiltSecure,
  kXTrained, kXCandidates, kXRecent, kXDropFullLine, kXDropStale, kXIssued, kXUseful, kXLate, kXShareShed,
  kXCount
};
constexpr unsigned kXFirst = 64;
extern const char* const kXNames[kXCount];
}  // namespace pmu

using PmuSnapshot  = std::array<uint32_t, pmu::kCount>;
using XPmuSnapshot = std::array<uint32_t, pmu::kXCount>;

// =============================================================================
// Options
// =============================================================================
struct Options {
  std::string test   = "run";
  std::string gen    = "listwalk:nodes=4096:pcs=4:passes=4";
  std::string pace   = "dep";
  std::string build  = "full";
  std::string target = "test";
  uint64_t    seed   = 1;

  // METHOD and CTRL
  unsigned hist        = 4;
  unsigned sparsity    = 4;
  unsigned batch       = 2;
  unsigned degree      = 2;
  bool     order_ctx   = false;
  long     thin_frac   = -1;
  long     prune_limit = -1;
  int      throttle    = -1;
  int      mdpf        = -1;
  int      probe       = -1;
  int      secure      = -1;

  // Other registers, -1 keeps the reset value
  long     credits     = -1;
  long     stale       = -1;
  long     mdpf_wait   = -1;
  long     issue_write = -1;     // ISSUE value of the credit tests
  long     epoch_len   = -1;
  long     rotate      = -1;
  long     decay_shift = -1;
  long     part_size   = -1;

  AxiConfig axi;
  L2Config  l2;

  unsigned window      = 8;      // passes counted as steady state
  unsigned full_from   = 0;      // first pass (1-based) that must run in full mode, 0 none
  unsigned max_drops   = ~0u;    // drops allowed over the run
  unsigned min_shed    = 0;      // shed requests the run must see
  unsigned min_shed_batch = 0;   // shed batch triggers the run must see
  unsigned min_head_waits = 0;   // cycles in which obs_req_o must show the head waiting at admission
  unsigned min_taken   = 0;      // rows the model must judge stale at a taken key-list slot
  unsigned min_pf      = 0;      // prefetches the L2 must take
  unsigned reallocs    = 16;     // allocation of the PC way that repeats the lines in realloc_wrap
  long     phase_offset = -1;    // events into an epoch at which the throttle test's second phase starts
  bool     flush_check = false;  // flush and compare every row in DRAM at the end
  bool     key_check   = false;  // every new key's row holds its successors
  unsigned watchdog    = 5000;
  uint64_t max_cycles  = 0;
  bool     keep_going  = false;  // every failure is recorded and the run goes on
  bool     verbose     = false;
  bool     model_trace = false;

  // MMU ports
  std::string xgen;                // demand translations, empty for none
  std::string xpace  = "dep";
  int      xlat_en     = -1;       // CTRL.XLAT_EN, set with MMU traffic by default
  bool     xsame       = false;    // translations follow the data trace exactly
  MmuConfig mmu;
  unsigned min_xpf     = 0;        // translation prefetches the MMU must take
  unsigned min_xdrops  = 0;        // MMU events dropped at a full translation skid buffer
  unsigned min_xshare  = 0;        // cycles with 4 translation requests in flight
  unsigned min_xshed   = 0;        // translation requests shed by the share
  bool     no_xdrops   = false;    // any MMU event dropped fails the run
  bool     no_data_shed = false;   // a data request shed after the first pass fails the run
  double   xreserved   = 0;        // share of MMU demands followed by a type 3 event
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
  XPmuSnapshot read_xpmu();
  uint64_t last_apb_edge() const { return apb_edge_; }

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
  void set_trace(TraceGen* trace);
  void set_pace(const std::string& pace);
  void push_event(const L2Event& event) { direct_.push_back(event); }
  void push_mmu_event(const MmuEvent& event) { mmu_direct_.push_back(event); }
  void set_xtrace(TraceGen* trace) { xtrace_ = trace; xexhausted_ = false; }
  void set_xpace(const std::string& pace);
  void pause_mmu(bool on) { mmu_paused_ = on; }
  // Reset of the MMU alone: it drops its events and holds both ports idle
  void reset_mmu(unsigned cycles);
  bool mmu_traffic_done() const;
  void hold_part(unsigned part, bool hold) { held_parts_ = hold ? (held_parts_ | (1u << part)) : (held_parts_ & ~(1u << part)); }
  void pause(bool on) { paused_ = on; mmu_paused_ = on; }
  void pause_l2(bool on) { paused_ = on; }
  // No L2 event is offered but directed ones, the L2 model's backlog included
  void hold_events(bool on) { events_held_ = on; }
  bool traffic_done() const;
  // No L2 event offered, waiting or still to come from accesses already drawn
  bool l2_traffic_done() const;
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
  bool failed() const;
  bool passed() const { return !failed() && flags_.empty() && lockstep_.divergence().empty() && unmet().empty(); }
  std::string failure() const;
  // First requirement of the options on the whole run that is not met, judged
  // with the result
  std::string unmet() const;
  const std::vector<std::string>& flags() const { return flags_; }
  bool end_checks(const PmuSnapshot& counters);
  void print_invariants() const;

  // Harness counts since the last reset
  struct Counts {
    uint64_t accepted      = 0;
    uint64_t by_type[4]    = {0, 0, 0, 0};
    uint64_t late          = 0;
    uint64_t drops         = 0;
    uint64_t filt_disabled = 0;
    uint64_t filt_secure   = 0;
    uint64_t access_in     = 0;  // accesses queued for the PC table
    uint64_t processed     = 0;  // obs_acc records
    uint64_t processed_sampled = 0;
    uint64_t shed_predict  = 0;
    uint64_t shed_train    = 0;  // member and new-key trainings
    uint64_t shed_train_new = 0; // new-key trainings, as the model classed them
    uint64_t shed_batch    = 0;  // batch triggers
    uint64_t pf_issued     = 0;
    uint64_t probes        = 0;
    uint64_t ar            = 0;
    uint64_t aw            = 0;
    uint64_t bus_errors    = 0;
    uint64_t mode_changes  = 0;
    uint64_t batches       = 0;
    uint64_t batches_empty = 0;
    uint64_t batch_lines   = 0;
    uint64_t lines_lost    = 0;
    uint64_t merges[4]     = {0, 0, 0, 0};
    uint64_t merge_hits    = 0;
    uint64_t merge_age_sum = 0;  // of rows merged from DRAM
    uint64_t merge_too_old = 0;  // merged at an age past the history length
    uint64_t pf_outcome[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    uint64_t credit_stall  = 0;  // cycles with no credit held
    uint64_t credits_back  = 0;  // credit pulses that returned a prefetch
    uint64_t pf_withdrawn  = 0;  // offers withdrawn by a CREDITS write
    uint64_t sampled_cycles = 0;
    uint64_t filter_clears = 0;  // obs_acc records with the filter-clear flag
    uint64_t data_shed     = 0;  // requests of L2 accesses shed, any kind
    uint64_t most_l2_skid  = 0;  // obs_req_o bits 20:16
  };

  // MMU port counts since the last reset
  struct XCounts {
    uint64_t accepted      = 0;
    uint64_t by_type[4]    = {0, 0, 0, 0};  // of the events that took a number
    uint64_t late          = 0;
    uint64_t filt_reserved = 0;
    uint64_t filt_off      = 0;
    uint64_t drops         = 0;
    uint64_t entered       = 0;
    uint64_t feedback      = 0;
    uint64_t filt_disabled = 0;
    uint64_t filt_secure   = 0;
    uint64_t access_in     = 0;
    uint64_t processed     = 0;  // obs_acc records of the translation class
    uint64_t processed_sampled = 0;
    uint64_t shed_predict  = 0;
    uint64_t shed_train    = 0;
    uint64_t pf_issued     = 0;
    uint64_t pf_held       = 0;  // cycles presented with mmu_pf_ready_i low
    uint64_t rec_outcome[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    uint64_t line_drops[8] = {0, 0, 0, 0, 0, 0, 0, 0};  // records 0 to 3
    uint64_t share_cycles  = 0;  // cycles with 4 requests in flight
    uint64_t skid_full     = 0;  // cycles starting with 8 events buffered
    uint64_t waited        = 0;  // events that did not enter at their handshake
    uint64_t wait_sum      = 0;
    uint64_t batches       = 0;
    uint64_t latency_sum   = 0;  // key-to-prefetch
    uint64_t latency_count = 0;
    uint64_t latency_max   = 0;
    uint64_t most_in_flight = 0;
    uint64_t most_skid     = 0;
    uint64_t first_edge    = 0;  // first MMU handshake
    uint64_t last_edge     = 0;
  };
  const XCounts& xcounts() const { return xcounts_; }
  MmuModel& mmu() { return mmu_; }
  unsigned xdegree() const { return xdegree_; }
  bool xlat_enabled() const { return xlat_en_; }
  uint64_t numbered() const { return numbered_; }
  const DegreeCheck& xdegree_check() const { return xdegree_check_; }
  bool xlat_checked() const { return xlat_checked_; }
  // Key-to-prefetch latency is taken only while mmu_pf_ready_i stays high
  void measure_xlat_latency(bool on) { xkey_measure_ = on; }
  bool end_xchecks(const XPmuSnapshot& counters);
  const Counts& counts() const { return counts_; }

  // Per-pass figures, by the pass of the access that caused each record
  struct PassCounts {
    uint64_t processed = 0;
    uint64_t sampled   = 0;
    uint64_t misses    = 0;
    uint64_t useful    = 0;
    uint64_t late      = 0;
    uint64_t issued    = 0;
    uint64_t drops     = 0;
    uint64_t shed_predict   = 0;
    uint64_t shed_train     = 0;
    uint64_t shed_train_new = 0;
  };
  const std::vector<PassCounts>& passes() const { return pass_counts_; }

  // Port-level cover points, printed at the end of every run
  std::map<std::string, uint64_t>& cover() { return cover_; }
  void hit(const std::string& point, uint64_t count = 1) { cover_[point] += count; }

  L2Model&       l2() { return l2_; }
  AxiMem&        mem() { return mem_; }
  Lockstep&      lockstep() { return lockstep_; }
  const Vwry_top& top() const { return *top_; }
  const Options& options() const { return options_; }
  bool           sampled() const { return sampled_; }
  unsigned       degree() const { return degree_; }
  bool           irq() const { return irq_; }

  // Edges of the last event and prefetch handshakes
  uint64_t last_event_edge() const { return last_event_edge_; }
  uint64_t first_event_edge() const { return first_event_edge_; }
  unsigned last_event_seq() const { return last_event_seq_; }
  uint64_t last_pf_edge() const { return last_pf_edge_; }
  uint64_t last_pf_line() const { return last_pf_line_; }
  uint64_t first_pf_after(uint64_t edge) const;
  uint64_t first_credit_after(uint64_t edge) const;

  // Prefetches the L2 holds as counted at the ports, and CREDITS in force
  unsigned l2_holding() const { return l2_holding_; }
  unsigned most_held() const { return most_held_; }
  unsigned credits_in_force() const { return credits_now_; }

  // Row indices of the accesses accepted for a partition
  const std::unordered_set<uint32_t>& rows_touched(unsigned part) const { return rows_touched_[part & 3]; }

  // Processed accesses in event order, kept only when asked for
  struct Processed {
    uint64_t line;
    unsigned idx;
    uint8_t  part;
    uint8_t  ns;
    uint16_t pc;
    bool     sampled;
    bool     shed_train;
    bool     filter_clear;
    uint64_t edge;
    uint16_t seq;
  };
  void keep_processed(bool on) { keep_processed_ = on; }

  // Last obs_merge record of the predict of each seq
  struct MergeSeen {
    uint64_t edge;
    unsigned outcome;
  };
  const MergeSeen* merge_seen(uint16_t seq) const {
    auto found = merges_seen_.find(seq);
    return found == merges_seen_.end() ? nullptr : &found->second;
  }
  const std::vector<Processed>& processed() const { return processed_; }

  // Filter clears seen at the ports, with the accesses in flight at each
  struct ClearSeen {
    uint64_t           edge;
    bool               walk;       // walk completion, else an enabling write
    unsigned           part;
    unsigned           in_flight;
    std::set<uint16_t> pcs;
  };
  const std::vector<ClearSeen>& clears_seen() const { return clears_seen_; }

  // Walk completions the harness expects, reported to the model on obs_walk_done_o
  void expect_walk(unsigned part) { walks_pending_ |= 1u << part; }
  void complete_walk(unsigned part);
  uint64_t statuses_checked() const { return statuses_checked_; }
  uint64_t status_modes_checked() const { return status_modes_checked_; }

  // Read STATUS when the mode or degree moved since the last read, and at
  // least every kStatusPeriod cycles
  void watch_status();
  const DegreeCheck& degree_check() const { return degree_check_; }

  void log(const std::string& text) const;

private:
  struct Sample;
  void sample(Sample& s);
  void process(const Sample& s);
  void process_records(const Sample& s);
  void check_accounting();
  void drive();
  void apply_pins();
  bool next_event(L2Event& event);
  bool pull_trace(Access& access, unsigned& pass, unsigned& phase);
  void dispatch_dependent();
  bool pace_allows();
  void pack_event(const L2Event& event);
  void process_mmu(const Sample& s, bool l2_handshake, bool in_rst);
  void process_xpf(const Sample& s);
  void dispatch_mmu();
  void invariant(unsigned number, const std::string& text);
  void check_status(uint32_t seen);

  Options                   options_;
  std::unique_ptr<VerilatedContext> context_;
  Vwry_top*                 top_ = nullptr;
  L2Model                   l2_;
  AxiMem                    mem_;
  Meter                     meter_;
  QueueCheck                queue_check_;
  bool                      queue_reported_ = false;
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
  bool                      events_held_ = false;
  enum class Pace { Every, Burst, Random, Dependent } pace_kind_ = Pace::Dependent;
  unsigned                  pace_a_ = 1;
  unsigned                  pace_b_ = 0;
  double                    pace_p_ = 1.0;
  uint64_t                  pace_count_ = 0;

  // Dependent pacing: each stream waits for its previous access
  struct Queued {
    uint64_t order;
    Access   access;
    unsigned pass;
    unsigned phase;
  };
  struct Stream {
    std::deque<Queued> queue;
    uint64_t           ready_at = 0;
    bool               waiting  = false;  // held in the timed heap
  };
  std::unordered_map<uint32_t, Stream> streams_;
  std::set<std::pair<uint64_t, uint32_t>> stream_ready_;  // (head order, stream)
  std::set<std::pair<uint64_t, uint32_t>> stream_busy_;   // (ready edge, stream)
  uint64_t                  queued_      = 0;
  uint64_t                  order_next_  = 0;
  static constexpr uint64_t kLookahead   = 2048;
  static constexpr unsigned kL2Backlog   = 8;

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
  uint64_t                  apb_edge_ = 0;
  bool                      apb_sampled_ = false;  // obs_sampled_o in the access phase
  unsigned                  apb_degree_  = 0;      // obs_degree_o in the access phase
  bool                      apb_sampled_before_ = false;  // the same in the cycle before
  unsigned                  apb_degree_before_  = 0;
  unsigned                  apb_xdegree_before_ = 0;

  // Prefetch port
  unsigned                  l2_holding_  = 0;
  unsigned                  most_held_   = 0;
  unsigned                  credits_now_ = 16;
  unsigned                  credits_due_ = 0;      // written, in force from the next cycle
  uint64_t                  last_pf_line_ = 0;
  unsigned                  probes_out_ = 0;
  bool                      probe_wait_ = false;
  uint64_t                  probe_last_ = 0;
  std::deque<std::pair<uint64_t, uint64_t>> issued_obs_;   // (edge, pf bits)
  std::deque<std::pair<uint64_t, uint64_t>> issued_port_;  // (edge, pf bits)

  // Observed state
  bool                      sampled_ = false;
  unsigned                  degree_  = 0;
  bool                      irq_     = false;
  bool                      secure_train_ = false;
  uint32_t                  irq_enable_   = 0;
  unsigned                  walks_pending_ = 0;
  uint64_t                  last_event_edge_ = 0;
  unsigned                  last_event_seq_  = 0;
  uint64_t                  first_event_edge_ = 0;
  uint64_t                  last_pf_edge_    = 0;
  uint64_t                  last_progress_   = 0;
  uint64_t                  last_activity_   = 0;
  bool                      pf_valid_seen_   = false;
  unsigned                  walks_done_      = 0;
  uint64_t                  status_edge_     = 0;   // last command, completion or bus error
  uint64_t                  statuses_checked_ = 0;
  uint64_t                  status_modes_checked_ = 0;
  static constexpr uint64_t kStatusSettle  = 8;
  static constexpr uint64_t kStatusPeriod  = 1024;
  uint64_t                  status_read_edge_    = 0;
  bool                      status_read_sampled_ = false;
  unsigned                  status_read_degree_  = 0;
  DegreeCheck               degree_check_;
  uint64_t                  degree_reported_ = 0;
  bool                      reset_noise_     = false;

  // Pass and line of each accepted event by seq
  struct SeqInfo {
    uint64_t line;
    uint16_t pass;
    uint8_t  part;
    uint8_t  ns;
    uint16_t pc;
    uint64_t edge;
  };
  std::vector<SeqInfo>      by_seq_;
  unsigned                  current_pass_ = 0;
  std::vector<PassCounts>   pass_counts_;
  PassCounts&               pass_slot(unsigned pass);
  bool                      keep_processed_ = false;
  uint32_t                  shed_new_seen_  = 0;
  std::vector<Processed>    processed_;
  std::unordered_map<uint16_t, MergeSeen> merges_seen_;

  // Accesses accepted and not yet decided, and the filter clears
  struct InFlight {
    uint16_t seq;
    uint16_t pc;
  };
  std::deque<InFlight>      in_flight_;
  unsigned                  enabled_parts_ = 0;
  std::vector<ClearSeen>    clears_seen_;
  void note_clear(bool walk, unsigned part, uint64_t edge);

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
  std::vector<std::pair<unsigned, uint64_t>> errors_pending_;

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
  std::deque<uint64_t>      credit_edges_;
  std::array<std::unordered_set<uint32_t>, 4> rows_touched_;

  // The three invariants, each counted on its own
  struct Invariant {
    uint64_t    checked    = 0;
    uint64_t    violations = 0;
    std::string first;
  };
  std::array<Invariant, 3>  invariants_;
  uint64_t                  most_in_flight_ = 0;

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
  XCounts                   xcounts_;

  // Shared event numbering: L2 events at the handshake, MMU events at
  // pipeline entry
  uint64_t                  numbered_ = 0;

  // MMU model and its ports
  MmuModel                  mmu_;
  TraceGen*                 xtrace_ = nullptr;
  bool                      xexhausted_ = false;
  bool                      have_xahead_ = false;
  Access                    xahead_{};
  std::deque<MmuEvent>      mmu_pending_;
  std::deque<MmuEvent>      mmu_direct_;
  std::unordered_map<uint32_t, uint64_t> xstream_ready_;
  Pace                      xpace_kind_ = Pace::Dependent;
  unsigned                  xpace_every_ = 8;
  uint64_t                  xpace_count_ = 0;
  bool                      mmu_paused_ = false;
  unsigned                  mmu_reset_left_ = 0;
  bool                      mmu_ev_valid_ = false;
  MmuEvent                  mmu_current_{};
  uint64_t                  mmu_bits_ = 0;
  uint64_t                  mmu_noise_ = 0;
  bool                      mmu_ready_in_ = true;
  static constexpr unsigned kMmuBacklog = 8;

  // Translation skid buffer as the ports give it
  struct XSkid {
    MmuEvent event;
    uint64_t edge;
  };
  std::deque<XSkid>         xskid_;
  struct MmuSeen {
    uint64_t edge;
    bool     filtered;
    bool     dropped;
    bool     entered;
    uint16_t seq;
  };
  std::deque<MmuSeen>       mmu_seen_;
  std::deque<uint16_t>      xin_flight_;
  std::vector<bool>         xlat_seq_;
  bool                      xlat_en_ = false;
  uint64_t                  xlat_en_edge_ = 0;
  bool                      xlat_en_before_ = false;
  bool                      xlat_checked_ = false;
  bool                      mmu_ready_reported_ = false;
  bool                      xkey_measure_ = false;
  std::vector<bool>         xlat_measured_ = std::vector<bool>(65536, false);

  // Translation prefetch port
  bool                      xpf_held_ = false;
  uint64_t                  xpf_bits_ = 0;
  std::deque<std::pair<uint64_t, uint64_t>> xpf_taken_;  // (edge, payload)
  std::deque<uint64_t>      xkey_edges_;                  // translation key handshakes, ready high

  unsigned                  xdegree_ = 0;
  unsigned                  xin_flight_last_ = 0;  // obs_req_o bits 15:13 of the last sample
  DegreeCheck               xdegree_check_;
  uint64_t                  xdegree_reported_ = 0;
  std::map<std::string, uint64_t> cover_;
  std::string               failure_;
  std::vector<std::string>  flags_;
  bool                      ready_reported_ = false;
};

// In-flight bound of the accounting invariant (skid buffer and event pipeline)
constexpr uint64_t kInFlightBound = 24;

// =============================================================================
// Tests
// =============================================================================
int run_test(Tb& tb, const Options& options);
