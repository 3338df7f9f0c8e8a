// =============================================================================
// wry_model.cpp : event-order lockstep model and record checks
// =============================================================================

#include "wry_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <deque>
#include <limits>
#include <map>

namespace wry {

namespace {

constexpr int64_t kNever = std::numeric_limits<int64_t>::max();

std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

const char* upd_name(unsigned outcome) {
  static const char* names[] = {"written", "unchanged", "discarded", "fenced"};
  return outcome < 4 ? names[outcome] : "invalid";
}

const char* merge_name(unsigned outcome) {
  static const char* names[] = {"merged", "stale", "tag miss", "sampled"};
  return outcome < 4 ? names[outcome] : "invalid";
}

const char* pf_name(unsigned outcome) {
  static const char* names[] = {"issued", "recent", "queue full", "probe hit", "stale", "flushed"};
  return outcome < 6 ? names[outcome] : "invalid";
}

std::string lines_str(const std::vector<uint64_t>& lines) {
  std::string text = "[";
  for (size_t j = 0; j < lines.size(); ++j) {
    text += format("%s0x%llx", j ? " " : "", static_cast<unsigned long long>(lines[j]));
  }
  return text + "]";
}

// PMU counter numbers of interface 8.6
enum Pmu : unsigned {
  kPmuEvAccepted     = 0,
  kPmuEvDropFull     = 1,
  kPmuEvFiltDisabled = 2,
  kPmuEvFiltSecure   = 3,
  kPmuShedPredict    = 4,
  kPmuEvFiltReserved = 5,
  kPmuEvFeedback     = 6,
  kPmuEvTrained      = 7,
  kPmuKeys           = 8,
  kPmuKeysNew        = 9,
  kPmuPredicts       = 10,
  kPmuTrainings      = 11,
  kPmuPcAlloc        = 12,
  kPmuUpdChanged     = 24,
  kPmuUpdUnchanged   = 25,
  kPmuUpdDiscarded   = 26,
  kPmuUpdInsDropped  = 27,
  kPmuUpdThinned     = 28,
  kPmuUpdPruned      = 29,
  kPmuMergeDone      = 30,
  kPmuMergeStale     = 31,
  kPmuBatches        = 32,
  kPmuPfCandidates   = 33,
  kPmuPfRecent       = 34,
  kPmuPfDropFull     = 35,
  kPmuPfDropProbe    = 36,
  kPmuPfDropStale    = 37,
  kPmuPfIssued       = 38,
  kPmuPfUseful       = 44,
  kPmuPfLate         = 45,
  kPmuPfUnused       = 46,
  kPmuModeChanges    = 47,
  kPmuShedTrain      = 48,
  kPmuWbDiscard      = 49,
  kPmuShedTrainNew   = 50,
  kPmuShedBatch      = 51,

  kPmuXlatEvAccepted     = 64,
  kPmuXlatEvFiltReserved = 65,
  kPmuXlatEvFiltOff      = 66,
  kPmuXlatEvDropFull     = 67,
  kPmuXlatEvFeedback     = 68,
  kPmuXlatEvFiltDisabled = 69,
  kPmuXlatEvFiltSecure   = 70,
  kPmuXlatEvTrained      = 71,
  kPmuXlatPfCandidates   = 72,
  kPmuXlatPfRecent       = 73,
  kPmuXlatPfDropFull     = 74,
  kPmuXlatPfDropStale    = 75,
  kPmuXlatPfIssued       = 76,
  kPmuXlatPfUseful       = 77,
  kPmuXlatPfLate         = 78,
  kPmuXlatShareShed      = 79
};

enum Walk : uint8_t { kWalkNone = 0, kWalkFlush = 1, kWalkInvalidate = 2 };

}  // namespace

// =============================================================================
// Model state
// =============================================================================
struct Model::Impl {
  // ---------------------------------------------------------------------------
  // PC table
  // ---------------------------------------------------------------------------
  // Fields of a merge or a batch that a METHOD or CTRL write can change
  struct Params {
    unsigned hist;
    unsigned batch;
    bool     order_ctx;

    bool operator==(const Params& other) const {
      return hist == other.hist && batch == other.batch && order_ctx == other.order_ctx;
    }
  };

  struct AccessRec {
    uint64_t line;
    uint16_t seq;
    bool     key;
    bool     new_key;
    bool     sampled;
    bool     shed_batch;               // its trigger resets the counter and forms no batch
    unsigned batch;
    Params   legal;                    // earliest METHOD and CTRL its batch may take
    uint64_t serial;
  };

  // METHOD, FILTER and PART_CFG.SIZE as the access was accepted
  struct Method {
    unsigned hist;
    unsigned sparsity;
    unsigned batch;
    unsigned prune_limit;
    unsigned thin_frac;
    unsigned rotate;
    unsigned part_size;
    bool     order_ctx;
    uint64_t serial;                   // METHOD and CTRL writes applied so far
  };

  // METHOD and CTRL fields after one write of either register
  struct MethodWrite {
    uint64_t serial;
    unsigned hist;
    unsigned sparsity;
    unsigned batch;
    unsigned prune_limit;
    unsigned thin_frac;
    bool     order_ctx;
  };

  struct PendingAccess {
    Event    ev;
    uint16_t seq;
    uint8_t  epoch;
    uint64_t number;                   // access number since reset
    Method   method;
  };

  struct MergeBatch {
    int64_t  count;
    uint16_t seq;
  };

  // Uncut stream of a merge and the parameters its merge batch takes
  struct Pool {
    std::vector<Candidate> stream;
    unsigned               batch;
    bool                   order_ctx;
  };

  // One stream the design may hold, with the pools of its merge batches
  // not yet seen, in the order of merge_batches
  struct Branch {
    std::vector<Candidate> stream;
    std::deque<Pool>       pools;
  };

  struct Trigger {
    int64_t  count;
    uint16_t seq;
    unsigned batch;
    bool     order_ctx;
    Params   legal;
    uint64_t serial;
  };

  struct Alloc {
    uint64_t serial = 0;
    unsigned set = 0, way = 0;
    uint8_t  part = 0;
    bool     ns = true;
    uint32_t tag = 0;
    bool     live = true;
    bool     xlat = false;
    uint16_t ctx = 0;                  // PC hash, or the context identifier of a translation entry

    int64_t  count = 0;
    unsigned sparsity = 0;
    std::deque<AccessRec> access;
    int64_t  access_base = 0;
    std::deque<int64_t> keys;
    std::map<int64_t, uint64_t> key_lines;
    int64_t last_batch = -1;
    std::map<int64_t, bool> order_ctx_at;      // order in force per access, sparse

    // Streams, advanced only by merge and batch records. Every branch is a
    // stream that the METHOD and CTRL values legal so far can give, and
    // batch records remove the branches they contradict. Branch 0 gives the
    // expected lines of a failure.
    std::vector<Branch>     branches{Branch()};
    int64_t                 last_merge = 0;
    int64_t                 last_pool = 0;
    std::deque<MergeBatch>  merge_batches;
    std::deque<std::pair<int64_t, Row>> merged_rows;

    // Batch counter, evaluated lazily up to the batch records, and the same
    // counter kept at every access to judge the batch shed flag
    int64_t                 counter_count = 0;
    unsigned                counter = 0;
    unsigned                access_counter = 0;

    // Key-list slots taken by a merged row, by key index, with the count of
    // the merge and the seq of the row's predict
    std::map<int64_t, std::pair<int64_t, uint16_t>> taken;

    unsigned outstanding = 0;

    const AccessRec& at(int64_t index) const { return access[size_t(index - access_base)]; }

    // The entry index is read as {set, way}, set times four plus way
    unsigned idx() const { return set * kPcWays + way; }

    const AccessRec* find(int64_t index) const {
      if (index < access_base || index >= access_base + int64_t(access.size())) return nullptr;
      return &access[size_t(index - access_base)];
    }

    int64_t leave_count(int64_t index) const {
      auto it = std::lower_bound(keys.begin(), keys.end(), index);
      if (it == keys.end() || *it != index) return std::numeric_limits<int64_t>::min();
      size_t rank = size_t(it - keys.begin());
      if (rank + kKeySlots < keys.size()) return keys[rank + kKeySlots] + 1;
      return kNever;
    }
  };

  struct Way {
    bool     valid = false;
    uint32_t tag = 0;
    std::shared_ptr<Alloc> alloc;
  };

  struct PcSet {
    std::array<Way, kPcWays> way{};
    PcPlru plru;
  };

  struct Predict {
    std::shared_ptr<Alloc> alloc;
    int64_t  index;
    uint64_t line;
    uint16_t seq;
    uint8_t  part;
    uint32_t row_index;
    uint32_t key_tag;
    Row      row;
    Params   legal;
    uint64_t serial;
  };

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  struct PendingTrain {
    uint16_t    seq;
    uint8_t     part;
    bool        xlat = false;
    TrainInput  input;
    unsigned    prune_limit;
    unsigned    thin_frac;
    TrainResult result;
  };

  struct RowState {
    Row committed;
    bool dirty = false;                // changed since its content last reached DRAM
    std::deque<PendingTrain> pending;
    const Row& latest() const { return pending.empty() ? committed : pending.back().result.row; }
  };

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  struct PfLine {
    uint64_t line        = 0;
    uint8_t  part        = 0;
    bool     ns          = true;
    uint16_t seq         = 0;
    bool     doomed      = false;      // in the queue when sampled mode began
    uint64_t batch_cycle = 0;
    uint64_t handled     = 0;          // cycle the line was handled in
    unsigned lane        = 0;          // handling order within that cycle
    bool     xlat        = false;
    uint16_t ctx         = 0;          // context identifier of a translation line
  };

  struct SampledSpan {
    uint64_t start;
    uint64_t end;                      // first cycle of full mode after it
    bool     exact;                    // start taken from the harness
  };

  struct FenceSpan {
    uint64_t start;
    uint64_t end;
    bool     open;
  };

  static constexpr unsigned kLanes      = 4;
  static constexpr unsigned kRecentSets = 16;
  static constexpr unsigned kRecentWays = kRecentDepth / kRecentSets;

  Build  build;
  Config cfg;
  bool   trace = false;
  std::string first_divergence;

  uint64_t accepted = 0;
  uint64_t epoch_events = 0;
  uint64_t completed_epochs = 0;
  EventClass last_class = kClassAccess;
  bool     sampled = false;
  unsigned degree = 2;
  unsigned degree_base = 2;
  std::deque<std::pair<uint64_t, unsigned>> degree_log;
  static constexpr uint64_t kRankDepth = 3;

  // Sampled-mode stamps of interface 5.2, for the legality of a predict shed
  // with entries free. A new stamp is due after any sampled period and is
  // taken by the next queued predict; a stamp can run out only once three
  // periods of full mode have queued predicts (two stamp bits, stamp 0 never
  // given), and only while a stamp is due.
  bool     stamp_due     = false;
  uint64_t stamp_periods = 1;

  // Predicts queued in the current period of full mode and in any earlier
  // one since reset, for the requests handed to the harness
  bool     period_predict  = false;
  bool     earlier_predict = false;
  // A harness that takes none leaves the oldest to fall away
  static constexpr size_t kRequestsKept = 65536;
  std::deque<AccRequests> requests_out;

  std::array<PcSet, kPcSets> sets{};
  uint64_t alloc_serial = 0;
  std::array<std::deque<std::shared_ptr<Alloc>>, kPcSets * kPcWays> by_idx{};

  // Newest allocation of each entry that has given an obs_merge or obs_batch
  // record. Records of one entry come in the order the combiner took them,
  // so a row recorded after a record of a later allocation was judged after
  // the reallocation.
  std::array<uint64_t, kPcSets * kPcWays> recorded_serial{};
  KeyFilter filter;

  std::deque<Predict> predicts;
  std::map<uint64_t, RowState> rows;
  std::map<uint32_t, std::deque<uint64_t>> train_index;
  std::map<uint64_t, Row> dram;

  uint64_t now = 0;                    // latest harness cycle seen
  std::deque<PfLine> input;
  uint64_t input_cycle = 0;            // cycle whose start the input buffer shows
  std::deque<PfLine> handled;          // handled lines whose outcome is not yet known
  std::deque<PfLine> queue;
  std::deque<PfLine> xqueue;           // translation queue, presented line first
  std::array<std::deque<PfLine>, kRecentSets> recent;
  std::deque<BatchIssues> batch_log;
  std::vector<SampledSpan> spans;
  bool end_exact = true;
  // The line already offered at sampled-mode entry may still be issued in
  // that first cycle, so the first head record after entry is let through.
  // The harness checks the cycle and the earlier offer on the port.
  bool entry_head_open = false;
  std::array<std::vector<FenceSpan>, 4> fences;

  std::array<uint8_t, 4> walk{};
  std::array<bool, 4>    error{};

  // Last cycle at which the rule 3 view of each partition may have changed
  static constexpr int64_t kNoChange = INT64_MIN / 2;
  std::array<int64_t, 4> filter_change{{kNoChange, kNoChange, kNoChange, kNoChange}};

  std::array<uint64_t, kPmuCounters> pmu{};
  MergeCounts merges;
  std::array<uint64_t, 4> trainings_behind_other_class{};

  // Accesses waiting for their obs_acc record, and records ahead of their event
  static constexpr size_t kEarlyMax = 4;
  std::deque<PendingAccess> pending_access;
  std::deque<AccRecord> early_acc;
  uint64_t access_number = 0;

  // METHOD and CTRL writes, for events in flight at a write (datasheet 6.4)
  static constexpr size_t kMethodLog = 256;
  static constexpr size_t kBranchMax = 64;
  std::deque<MethodWrite> method_log;
  uint64_t method_serial = 0;

  // Throttle view of interface 5.1, by epoch number
  struct EpochStats {
    uint64_t useful     = 0;
    uint64_t unused     = 0;
    uint64_t trainings  = 0;
    uint64_t matches    = 0;
    unsigned min_degree = 0;
    uint64_t end_access = 0;           // accesses accepted when the epoch ended
    uint64_t end_cycle  = 0;           // cycle that accepted the event ending it
  };
  std::map<uint64_t, EpochStats> epoch_stats;
  bool     acc_sampled = false;        // mode of the last access processed
  int64_t  used_end    = -1;           // epoch end of the last mode change
  int64_t  first_low   = 0;            // first epoch that may count as low
  uint64_t acc_cycle   = Model::kNoCycle;  // cycle of the last obs_acc record
  uint64_t epochs_lost = 0;                 // epochs dropped by the size limit

  // An access whose obs_acc record comes kModeLatency cycles or more after
  // the acceptance of an epoch-ending event is processed in the mode that
  // the epoch end gave, and an access whose record comes earlier is not
  // (interface 5.1). The mode register changes 5 cycles after that
  // acceptance, and the record of an access decided from then on follows
  // a cycle after the decision.
  static constexpr uint64_t kModeLatency = 6;
  static constexpr size_t   kEpochsKept  = 8;
  static constexpr size_t   kEpochsMax   = 65536;

  struct ModeChange {
    bool        open       = false;
    bool        to_sampled = false;
    uint16_t    seq        = 0;
    uint64_t    number     = 0;        // access number of the first access in the new mode
    uint64_t    deadline   = 0;        // accepted events by which an epoch end must come
    uint64_t    cycle      = Model::kNoCycle;  // record of the first access in the new mode
    uint64_t    before     = Model::kNoCycle;  // record of the access before it
    std::string why;
  };
  ModeChange change;

  // Filter clears not yet taken by a flagged access, and flagged accesses
  // seen before their clear reached the model
  struct ClearFlag {
    uint64_t cycle = 0;
    uint16_t seq   = 0;
  };
  std::deque<uint64_t>  clears;
  std::deque<ClearFlag> early_flags;
  uint64_t last_flag      = 0;
  bool     flag_seen      = false;
  uint64_t last_unflagged = 0;
  bool     unflagged_seen = false;
  uint16_t unflagged_seq  = 0;

  // Invalidate in progress per partition
  static constexpr uint64_t kNoCycle = Model::kNoCycle;
  std::array<bool, 4>     invalidating{};
  std::array<bool, 4>     invalidate_next{};
  std::array<bool, 4>     invalidate_free{};   // a further invalidate may follow or not
  std::array<bool, 4>     walk_free{};         // the walk in force may not exist
  std::array<bool, 4>     clean{{true, true, true, true}};
  std::array<uint64_t, 4> write_bar{{kNoCycle, kNoCycle, kNoCycle, kNoCycle}};
  std::array<std::map<uint32_t, Row>, 4> fence_rows;
  bool wb_exact = true;                // WB_DISCARD follows from the rows alone

  // ===========================================================================
  // Helpers
  // ===========================================================================
  Verdict note(Verdict verdict) {
    if (!verdict.ok && first_divergence.empty()) first_divergence = verdict.what;
    if (!verdict.ok && trace) std::fprintf(stderr, "model: DIVERGENCE %s\n", verdict.what.c_str());
    return verdict;
  }

  bool fenced(uint8_t part) const { return walk[part & 3u] != kWalkNone; }

  void use_degree(unsigned value) {
    degree = value;
    EpochStats& open = epoch_stats[completed_epochs];
    open.min_degree = std::min(open.min_degree, value);
  }

  // A batch is ranked three cycles before its record, with the degree that
  // obs_degree_o showed then, so recent changes are kept with their cycle
  void degree_seen(unsigned value, uint64_t cycle) {
    if (cycle == kNoCycle) {
      degree_log.clear();
    } else {
      if (degree_log.empty()) degree_base = degree;
      degree_log.push_back({cycle, value});
      if (degree_log.size() > 8) {
        degree_base = degree_log.front().second;
        degree_log.pop_front();
      }
    }
    use_degree(value);
  }

  unsigned degree_of_batch(uint64_t record_cycle, bool xlat = false) const {
    if (xlat) {
      if (record_cycle == kNoCycle || record_cycle < kRankDepth) return xdegree;
      const CycleSeen* at = seen_at(record_cycle - kRankDepth);
      return at != nullptr && at->degree != 0 ? at->degree : xdegree;
    }
    if (record_cycle == kNoCycle || degree_log.empty()) return degree;
    uint64_t ranked = record_cycle >= kRankDepth ? record_cycle - kRankDepth : 0;
    for (auto it = degree_log.rbegin(); it != degree_log.rend(); ++it) {
      if (it->first <= ranked) return it->second;
    }
    return degree_base;
  }

  uint8_t stamp() const {
    unsigned shift = cfg.decay_shift;
    uint64_t value = shift >= 64 ? 0 : (completed_epochs >> shift);
    return static_cast<uint8_t>(value & 0xFu);
  }

  static uint64_t row_key(uint8_t part, uint32_t index) {
    return uint64_t(part & 3u) << 32 | index;
  }

  static uint32_t train_key(uint8_t part, uint16_t seq) {
    return uint32_t(part & 3u) << 16 | seq;
  }

  uint64_t row_addr(uint8_t part, uint32_t index) const {
    return cfg.part_base[part & 3u] + uint64_t(index) * 64u;
  }

  RowState& row_state(uint8_t part, uint32_t index) {
    uint64_t key = row_key(part, index);
    auto it = rows.find(key);
    if (it != rows.end()) return it->second;
    RowState& state = rows[key];
    auto mem = dram.find(row_addr(part, index));
    if (mem != dram.end()) state.committed = mem->second;
    return state;
  }

  // Drop every row state of a partition, so rows reload from the DRAM image
  void forget_rows(uint8_t part) {
    for (auto it = rows.begin(); it != rows.end();) {
      if ((it->first >> 32) == part) {
        for (const PendingTrain& t : it->second.pending) unindex(t.part, t.seq, it->first);
        it = rows.erase(it);
      } else {
        ++it;
      }
    }
  }

  void unindex(uint8_t part, uint16_t seq, uint64_t key) {
    auto it = train_index.find(train_key(part, seq));
    if (it == train_index.end()) return;
    auto pos = std::find(it->second.begin(), it->second.end(), key);
    if (pos != it->second.end()) it->second.erase(pos);
    if (it->second.empty()) train_index.erase(it);
  }

  void recompute(RowState& state) {
    Row base = state.committed;
    for (PendingTrain& t : state.pending) {
      t.result = train_row(base, t.input, t.prune_limit, t.thin_frac, build);
      base = t.result.row;
    }
  }

  // ===========================================================================
  // Event intake
  // ===========================================================================
  bool model_off(uint8_t part) const {
    return !cfg.enable || !cfg.part_enable[part] || fenced(part);
  }

  void mark_filter_change(unsigned mask, uint64_t cycle) {
    for (unsigned p = 0; p < 4; ++p) {
      if (mask & (1u << p)) filter_change[p] = static_cast<int64_t>(cycle);
    }
  }

  Verdict event(const Event& ev, bool dropped, bool /*sampled_at_accept*/, int part_off,
                uint64_t cycle) {
    uint64_t number = accepted++;
    uint16_t seq = static_cast<uint16_t>(number & 0xFFFFu);
    see_cycle(cycle);
    uint8_t epoch = stamp();

    // Throttle counts of the open epoch
    EpochStats& open = epoch_stats[completed_epochs];
    if (ev.type == kPrefetchHit) ++open.useful;
    if (ev.type == kUnused) ++open.unused;
    if (ev.type == kPrefetchHit) ++class_open[0].useful;
    if (ev.type == kPrefetchHit && ev.late) ++class_open[0].late;
    if (ev.type == kUnused) ++class_open[0].unused;

    ++pmu[kPmuEvAccepted];
    if (ev.type == kPrefetchHit) {
      ++pmu[kPmuPfUseful];
      if (ev.late) ++pmu[kPmuPfLate];
    }
    if (ev.type == kUnused) ++pmu[kPmuPfUnused];

    uint8_t part = ev.part & 3u;
    bool off = model_off(part);
    Verdict legal = late_flags();
    if (part_off >= 0) {
      bool seen = (unsigned(part_off) >> part) & 1u;
      int64_t since = static_cast<int64_t>(cycle) - filter_change[part];
      if (seen != off && since > kFilterSettle) {
        legal = note(Verdict::fail(format(
            "seq %u: obs_part_off_o[%u] is %u at acceptance, model expects %u "
            "%lld cycles after the last change",
            seq, part, unsigned(seen), unsigned(off), static_cast<long long>(since))));
      }
      off = seen;
    }

    EventClass cls;
    if (ev.type == kReserved) {
      cls = kClassReserved;
    } else if (ev.type == kUnused) {
      cls = kClassFeedback;
    } else if (off) {
      cls = kClassDisabled;
    } else if (!ev.ns && !cfg.secure_train) {
      cls = kClassSecure;
    } else if (dropped) {
      cls = kClassDropped;
    } else {
      cls = kClassAccess;
    }
    last_class = cls;

    // Accesses are counted in EV_TRAINED when the PC table processes them
    static const unsigned counter_of[] = {kPmuEvFiltReserved, kPmuEvFeedback, kPmuEvFiltDisabled,
                                          kPmuEvFiltSecure, kPmuEvDropFull};
    if (cls != kClassAccess) ++pmu[counter_of[cls]];

    if (cls == kClassAccess) {
      Method method{cfg.hist,      cfg.sparsity, cfg.batch,           cfg.prune_limit,
                    cfg.thin_frac, cfg.rotate,   cfg.part_size[part], cfg.order_ctx,
                    method_serial};
      pending_access.push_back(PendingAccess{ev, seq, epoch, access_number++, method});
      if (pending_access.size() > kInFlightMax) {
        PendingAccess lost = pending_access.front();
        pending_access.pop_front();
        legal = note(Verdict::fail(format(
            "seq %u: more than %u accesses wait for obs_acc records, the oldest is seq %u",
            seq, kInFlightMax, lost.seq)));
      }
    }

    end_of_event(cycle);

    if (dropped && cls != kClassDropped) {
      return note(Verdict::fail(format(
          "seq %u: obs_drop_o reported a drop, model classifies the event as filtered (class %u)",
          seq, unsigned(cls))));
    }
    if (!early_acc.empty() && cls == kClassAccess) {
      AccRecord record = early_acc.front();
      early_acc.pop_front();
      legal = pick(legal, on_acc(record));
    } else if (!early_acc.empty() && early_acc.front().seq == seq) {
      early_acc.pop_front();
      legal = pick(legal, note(Verdict::fail(format(
          "seq %u: obs_acc record for an event the model classifies as filtered (class %u)", seq,
          unsigned(cls)))));
    }
    Verdict mode = settle_change(false);
    return legal.ok ? mode : legal;
  }

  // The event that completes an epoch is stamped with the epoch it ends,
  // and EPOCH_LEN is compared as at least so that a lowered value takes
  // effect at once. The specification leaves both open.
  void end_of_event(uint64_t cycle) {
    if (++epoch_events < std::max(cfg.epoch_len, 1u)) return;
    epoch_events = 0;
    EpochStats& ended = epoch_stats[completed_epochs];
    ended.end_access = access_number;
    ended.end_cycle = cycle;
    ++completed_epochs;
    EpochStats& next = epoch_stats[completed_epochs];
    next.min_degree = degree;
    trim_epochs();
    xlat_epoch_end(cycle);
    class_open[0] = ClassCounts();
  }

  // ===========================================================================
  // Mode changes seen on obs_acc, interface 5.1
  // ===========================================================================
  // A training counts in the epoch open in the cycle of its obs_upd record.
  // The model hears of events two cycles after acceptance and has no cycle
  // for the record, so it files the training one epoch early at most, and
  // epoch e is judged on the trainings filed in e - 1 and e. The checks
  // below are therefore necessary conditions of the rules, not the rules
  // themselves.
  void window(uint64_t end, uint64_t* trainings, uint64_t* matches) const {
    *trainings = 0;
    *matches = 0;
    for (uint64_t e = end == 0 ? 0 : end - 1; e <= end; ++e) {
      auto it = epoch_stats.find(e);
      if (it == epoch_stats.end()) continue;
      *trainings += it->second.trainings;
      *matches += it->second.matches;
    }
  }

  bool may_be_low(uint64_t e, std::string* why) const {
    auto it = epoch_stats.find(e);
    if (it == epoch_stats.end()) return true;
    const EpochStats& st = it->second;
    uint64_t feedback = st.useful + st.unused;
    uint64_t trainings = 0, matches = 0;
    window(e, &trainings, &matches);

    // Low only with a data training in the epoch (translation section 7)
    bool trained = trainings > 0 || cfg.low_without_training;
    if (trained && feedback > 0 && 8 * st.useful < cfg.acc_low * feedback && st.min_degree == 1) {
      return true;
    }
    if (cfg.match_low > 0 && trainings > 0 && (cfg.match_low > 8 || matches < trainings)) {
      return true;
    }
    *why = format("epoch %llu cannot be low (useful %llu, unused %llu, least degree %u, "
                  "trainings %llu, matches %llu)",
                  static_cast<unsigned long long>(e), static_cast<unsigned long long>(st.useful),
                  static_cast<unsigned long long>(st.unused), st.min_degree,
                  static_cast<unsigned long long>(trainings),
                  static_cast<unsigned long long>(matches));
    return false;
  }

  // Very low is judged as loosely as low, because trainings finish after
  // their fills and may fall on either side of an epoch end.
  bool may_be_very_low(uint64_t e) const {
    uint64_t trainings = 0, matches = 0;
    window(e, &trainings, &matches);
    return cfg.match_low > 0 && trainings > 0 && (cfg.match_low > 8 || matches < trainings);
  }

  bool may_be_high(uint64_t e, std::string* why) const {
    uint64_t trainings = 0, matches = 0;
    window(e, &trainings, &matches);
    if (trainings > 0 && cfg.match_high <= 8 && (cfg.match_high == 0 || matches > 0)) return true;
    *why = format("epoch %llu cannot have a high match rate (trainings %llu, matches %llu)",
                  static_cast<unsigned long long>(e), static_cast<unsigned long long>(trainings),
                  static_cast<unsigned long long>(matches));
    return false;
  }

  bool change_legal(bool to_sampled, uint64_t end, uint64_t number, std::string* why) const {
    if (int64_t(end) <= used_end) {
      *why = format("epoch end %llu already gave a mode change", static_cast<unsigned long long>(end));
      return false;
    }
    if (!cfg.throttle_en) {
      *why = "CTRL.THROTTLE_EN is clear";
      return false;
    }
    auto it = epoch_stats.find(end);
    if (it != epoch_stats.end() && it->second.end_access > number + kInFlightMax) {
      *why = format("access %llu was not in flight at epoch end %llu",
                    static_cast<unsigned long long>(number), static_cast<unsigned long long>(end));
      return false;
    }
    if (!to_sampled) return may_be_high(end, why);
    if (int64_t(end) >= first_low && may_be_very_low(end)) return true;
    if (int64_t(end) < first_low + 1) {
      *why = format("epoch end %llu comes before two epochs that may be low (first %lld)",
                    static_cast<unsigned long long>(end), static_cast<long long>(first_low));
      return false;
    }
    return may_be_low(end, why) && may_be_low(end - 1, why);
  }

  // Keeps every epoch that a later mode change can still name, and the two
  // before the oldest of them for the low rules
  void trim_epochs() {
    while (epoch_stats.size() > kEpochsKept) {
      auto third = std::next(epoch_stats.begin(), 3);
      bool named = acc_cycle != Model::kNoCycle &&
                   third->second.end_cycle + kModeLatency > acc_cycle;
      if (named && epoch_stats.size() <= kEpochsMax) break;
      if (named) epochs_lost = epoch_stats.begin()->first + 1;
      epoch_stats.erase(epoch_stats.begin());
    }
  }

  // Tries the epoch ends not yet used, oldest first, and gives the change
  // to the first that allows it. An earlier end never narrows what the next
  // change may use, so no later change is refused for this choice. With
  // record cycles the ends are those that kModeLatency allows, and all of
  // them are known when the record arrives. Without cycles the last four
  // ends are tried until two more events have come, and with final set an
  // open change that found none is reported.
  Verdict settle_change(bool final) {
    if (!change.open) return Verdict::pass();
    bool timed = change.cycle != Model::kNoCycle;
    bool after = change.before != Model::kNoCycle;
    uint64_t oldest = completed_epochs > 4 ? completed_epochs - 4 : 0;
    bool tried = false;
    for (const auto& [end, stats] : epoch_stats) {
      if (end >= completed_epochs) break;
      if (int64_t(end) <= used_end) continue;
      if (timed) {
        if (stats.end_cycle + kModeLatency > change.cycle) break;
        if (after && stats.end_cycle + kModeLatency <= change.before) continue;
      } else if (end < oldest) {
        continue;
      }
      tried = true;
      std::string why;
      if (!change_legal(change.to_sampled, end, change.number, &why)) {
        change.why = why;
        continue;
      }
      change.open = false;
      used_end = int64_t(end);
      if (!change.to_sampled) first_low = int64_t(end) + 2;
      if (trace) std::fprintf(stderr, "model: mode change at seq %u follows epoch end %llu\n",
                              change.seq, static_cast<unsigned long long>(end));
      return Verdict::pass();
    }

    // Ends dropped by the size limit could have given the change
    if (timed && epochs_lost > 0 &&
        (!after || epoch_stats.begin()->second.end_cycle + kModeLatency > change.before)) {
      change.why = format("epoch ends before %llu were dropped by the model's limit of %zu epochs",
                          static_cast<unsigned long long>(epochs_lost), kEpochsMax);
    } else if (timed && !tried) {
      uint64_t first = after && change.before >= kModeLatency ? change.before + 1 - kModeLatency : 0;
      uint64_t last = change.cycle >= kModeLatency ? change.cycle - kModeLatency : 0;
      change.why = format("no unused epoch end was accepted from cycle %llu to cycle %llu",
                          static_cast<unsigned long long>(first),
                          static_cast<unsigned long long>(last));
    }
    if (!timed && !final && accepted <= change.deadline) return Verdict::pass();
    change.open = false;
    return note(Verdict::fail(format("seq %u: obs_acc reports %s mode, which no epoch end allows: %s",
                                     change.seq, change.to_sampled ? "sampled" : "full",
                                     change.why.empty() ? "no epoch has ended" : change.why.c_str())));
  }

  // ===========================================================================
  // METHOD and CTRL writes in flight, datasheet 4.7 and 6.4
  // ===========================================================================
  void log_method() {
    method_log.push_back(MethodWrite{++method_serial, cfg.hist, cfg.sparsity, cfg.batch,
                                     cfg.prune_limit, cfg.thin_frac, cfg.order_ctx});
    while (method_log.size() > kMethodLog) method_log.pop_front();
  }

  // base and every distinct value written after serial, oldest first
  std::vector<Params> params_since(const Params& base, uint64_t serial) const {
    std::vector<Params> out{base};
    for (const MethodWrite& w : method_log) {
      if (w.serial <= serial) continue;
      Params p{w.hist, w.batch, w.order_ctx};
      if (std::find(out.begin(), out.end(), p) == out.end()) out.push_back(p);
    }
    return out;
  }

  // Requests of an access under one METHOD value, and whether its record
  // allows them
  bool record_allows(const Alloc& a, int64_t index, bool filter_hit, bool sampled_now,
                     uint64_t line, const Method& m, const AccRecord& record) const {
    bool key = filter_hit ||
               (a.sparsity + 1 >= m.sparsity && (!sampled_now || in_sample_class(line)));
    bool predicts = key && !sampled_now;
    const AccessRec* k = index >= int64_t(m.hist) ? a.find(index - m.hist) : nullptr;
    bool trains = k && k->key && (!sampled_now || k->new_key || in_sample_class(k->line));
    bool triggers = !sampled_now && a.access_counter + 1 >= m.batch;
    bool stamp_shed_legal = (stamp_due || sampled_now || sampled) && stamp_periods >= 3;
    if (record.shed_batch && !triggers) return false;
    if (record.shed_predict && !predicts) return false;
    if (record.shed_train && !trains) return false;
    return !(trains && !record.shed_train && predicts && record.shed_predict && !stamp_shed_legal);
  }

  // An access in flight at a METHOD or CTRL write may be processed with the
  // value at acceptance or with any value written since. Values its record
  // rules out are dropped and the newest one left is taken. The record
  // cannot tell every pair apart (a training that is not shed, for one), so
  // an access that the design processed with an older value can still
  // diverge later. legal receives the oldest value left, from which the
  // access's merges and batches may choose. batch_varies is set when the
  // values left differ in BATCH.
  Method choose_method(const PendingAccess& acc, const AccRecord& record, const Alloc& a,
                       int64_t index, bool filter_hit, uint64_t line, Params* legal,
                       uint64_t* legal_serial, bool* batch_varies) {
    std::vector<Method> options{acc.method};
    for (const MethodWrite& w : method_log) {
      if (w.serial <= acc.method.serial) continue;
      Method m = acc.method;
      m.hist = w.hist;
      m.sparsity = w.sparsity;
      m.batch = w.batch;
      m.prune_limit = w.prune_limit;
      m.thin_frac = w.thin_frac;
      m.order_ctx = w.order_ctx;
      m.serial = w.serial;
      options.push_back(m);
    }

    std::vector<Method> allowed;
    for (const Method& m : options) {
      if (record_allows(a, index, filter_hit, record.sampled, line, m, record)) allowed.push_back(m);
    }
    Method chosen = allowed.empty() ? acc.method : allowed.back();
    const Method& oldest = allowed.empty() ? acc.method : allowed.front();
    *batch_varies = std::any_of(allowed.begin(), allowed.end(),
                                [&](const Method& m) { return m.batch != chosen.batch; });
    *legal = Params{oldest.hist, oldest.batch, oldest.order_ctx};
    *legal_serial = oldest.serial;
    if (trace && options.size() > 1) {
      std::fprintf(stderr, "model: seq %u in flight at a METHOD or CTRL write, %zu of %zu values "
                   "allowed, H %u k %u taken\n", acc.seq, allowed.size(), options.size(),
                   chosen.hist, chosen.batch);
    }
    return chosen;
  }

  // ===========================================================================
  // PC table
  // ===========================================================================
  // The PC table can decide an access before event() reports it, so a
  // record with no access pending waits for the next event
  Verdict on_acc(const AccRecord& record) {
    if (pending_access.empty()) {
      if (early_acc.size() >= kEarlyMax) {
        return note(Verdict::fail(format("seq %u: obs_acc record (entry %u) with no access pending",
                                         record.seq, record.idx)));
      }
      early_acc.push_back(record);
      return Verdict::pass();
    }
    PendingAccess acc = pending_access.front();
    if (acc.seq != record.seq) {
      return note(Verdict::fail(format("seq %u: obs_acc record, the next access is seq %u",
                                       record.seq, acc.seq)));
    }
    pending_access.pop_front();

    // Mode of the record, checked against the epoch rules
    Verdict verdict = Verdict::pass();
    if (record.sampled != acc_sampled) {
      if (change.open) verdict = settle_change(true);
      acc_sampled = record.sampled;
      change = ModeChange{true, record.sampled, record.seq, acc.number, accepted + 2,
                          record.cycle, acc_cycle, ""};
      Verdict settled = settle_change(false);
      if (verdict.ok) verdict = settled;
      if (record.sampled != sampled) set_sampled(record.sampled, kNoCycle);
    }
    acc_cycle = record.cycle;

    Verdict cleared = take_clear(record);
    if (verdict.ok) verdict = cleared;
    Verdict processed = access(acc, record);
    return verdict.ok ? processed : verdict;
  }

  // ===========================================================================
  // Filter clears, interface 4.3 and 7
  // ===========================================================================
  // due is the first cycle whose obs_acc record must carry the flag. A
  // flag that arrives before the model has heard of its clear waits
  // kClearReport cycles for it.
  void note_clear(uint64_t due) {
    if (!early_flags.empty() && due <= early_flags.front().cycle) {
      early_flags.pop_front();
      return;
    }
    if (flag_seen && due <= last_flag) return;
    clears.push_back(due);
    if (trace) std::fprintf(stderr, "model: filter clear due from cycle %llu\n",
                            static_cast<unsigned long long>(due));

    // A record without the flag passed on before the clear reached the model
    if (unflagged_seen && last_unflagged >= due && (!flag_seen || last_unflagged > last_flag)) {
      note(Verdict::fail(format(
          "seq %u: obs_acc record at cycle %llu carries no filter-clear flag, due from cycle %llu",
          unflagged_seq, static_cast<unsigned long long>(last_unflagged),
          static_cast<unsigned long long>(due))));
      clears.clear();
    }
  }

  Verdict late_flags() {
    if (early_flags.empty() || now <= early_flags.front().cycle + kClearReport) {
      return Verdict::pass();
    }
    ClearFlag flag = early_flags.front();
    early_flags.pop_front();
    return note(Verdict::fail(format(
        "seq %u: obs_acc record at cycle %llu carries the filter-clear flag, but no clear is due "
        "by then",
        flag.seq, static_cast<unsigned long long>(flag.cycle))));
  }

  Verdict take_clear(const AccRecord& record) {
    uint64_t cycle = record.cycle == Model::kNoCycle ? now : record.cycle;
    see_cycle(cycle);
    Verdict verdict = late_flags();
    if (record.filter_clear) {
      bool owned = false;
      while (!clears.empty() && clears.front() <= cycle) {
        clears.pop_front();
        owned = true;
      }
      if (!owned) early_flags.push_back(ClearFlag{cycle, record.seq});
      flag_seen = true;
      last_flag = cycle;
      filter.clear();
      if (trace) std::fprintf(stderr, "model: seq %u clears the filter\n", record.seq);
      return verdict;
    }
    unflagged_seen = true;
    last_unflagged = cycle;
    unflagged_seq = record.seq;
    if (!clears.empty() && clears.front() <= cycle && verdict.ok) {
      verdict = note(Verdict::fail(format(
          "seq %u: obs_acc record at cycle %llu carries no filter-clear flag, due from cycle %llu",
          record.seq, static_cast<unsigned long long>(cycle),
          static_cast<unsigned long long>(clears.front()))));
      clears.clear();
    }
    return verdict;
  }

  std::shared_ptr<Alloc> lookup(const Event& ev) {
    unsigned set = pc_set(ev.pc_hash);
    uint32_t tag = pc_tag(ev.pc_hash, ev.part, ev.ns, ev.xlat);
    PcSet& pcset = sets[set];

    int hit = -1;
    for (unsigned w = 0; w < kPcWays; ++w) {
      if (pcset.way[w].valid && pcset.way[w].tag == tag) hit = int(w);
    }

    // Allocate the first invalid way, else the pseudo-LRU victim
    if (hit < 0) {
      for (unsigned w = 0; w < kPcWays && hit < 0; ++w) {
        if (!pcset.way[w].valid) hit = int(w);
      }
      if (hit < 0) hit = int(pcset.plru.victim());
      Way& way = pcset.way[unsigned(hit)];
      if (way.valid) way.alloc->live = false;
      auto alloc = std::make_shared<Alloc>();
      alloc->serial = ++alloc_serial;
      alloc->set = set;
      alloc->way = unsigned(hit);
      alloc->part = ev.part & 3u;
      alloc->ns = ev.ns;
      alloc->xlat = ev.xlat;
      alloc->ctx = ev.pc_hash;
      alloc->tag = tag;
      way.valid = true;
      way.tag = tag;
      way.alloc = alloc;
      auto& list = by_idx[alloc->idx()];
      list.push_back(alloc);
      while (list.size() > 4 && list.front()->outstanding == 0) list.pop_front();
      ++pmu[kPmuPcAlloc];
      if (trace) std::fprintf(stderr, "model: alloc pc entry %u serial %llu\n", alloc->idx(),
                              static_cast<unsigned long long>(alloc->serial));
    }
    pcset.plru.touch(unsigned(hit));
    return pcset.way[unsigned(hit)].alloc;
  }

  Verdict access(const PendingAccess& acc, const AccRecord& record) {
    const Event& ev = acc.ev;
    uint16_t seq = acc.seq;
    bool sampled_now = record.sampled;
    std::shared_ptr<Alloc> alloc = lookup(ev);
    Alloc& a = *alloc;
    int64_t index = a.count;
    uint64_t line = ev.line & kLineMask;
    uint8_t part = ev.part & 3u;
    bool xlat = ev.xlat;
    ++pmu[xlat ? kPmuXlatEvTrained : kPmuEvTrained];
    if (xlat && mmu_pipeline > 0) --mmu_pipeline;

    bool filter_hit = filter.query(line, part, ev.ns, xlat);
    Params legal;
    uint64_t legal_serial = 0;
    bool batch_varies = false;
    const Method m =
        choose_method(acc, record, a, index, filter_hit, line, &legal, &legal_serial, &batch_varies);

    Verdict verdict = Verdict::pass();
    if (record.idx != a.idx()) {
      verdict = note(Verdict::fail(format("seq %u: obs_acc entry index expected %u, seen %u", seq,
                                          a.idx(), record.idx)));
    }
    if (record.xlat != xlat) {
      verdict = pick(verdict, note(Verdict::fail(format("seq %u: obs_acc class %u, model expects %u", seq,
                                                        unsigned(record.xlat), unsigned(xlat)))));
    }

    // Key decision. The counter test is "at least S" so that a lowered
    // SPARSITY takes effect at once; the specification says "reaches". A
    // new key is not inserted here but when its training is queued.
    bool key = false, new_key = false;
    if (filter_hit) {
      key = true;
      a.sparsity = 0;
    } else if (++a.sparsity >= m.sparsity) {
      a.sparsity = 0;
      if (!sampled_now || in_sample_class(line)) {
        key = true;
        new_key = true;
      }
    }
    if (key) ++pmu[kPmuKeys];
    if (new_key) ++pmu[kPmuKeysNew];
    if (trace) {
      std::fprintf(stderr, "model: seq %u access entry %u index %lld line 0x%llx%s%s%s%s%s%s\n", seq,
                   a.idx(), static_cast<long long>(index), static_cast<unsigned long long>(line),
                   key ? " key" : "", new_key ? " new" : "", sampled_now ? " sampled" : "",
                   record.shed_predict ? " shed-predict" : "", record.shed_train ? " shed-train" : "",
                   record.shed_batch ? " shed-batch" : "");
    }

    // Batch trigger, judged here for the shed flag. A shed trigger still
    // resets the counter, and next_trigger() passes over it.
    bool triggers = false;
    if (!sampled_now && ++a.access_counter >= m.batch) {
      a.access_counter = 0;
      triggers = true;
    }
    if (record.shed_batch && !triggers) {
      verdict = pick(verdict, note(Verdict::fail(format(
          "seq %u: obs_acc sheds a batch trigger, but the access triggers none%s", seq,
          sampled_now ? " in sampled mode" : ""))));
    }
    bool shed_batch = record.shed_batch && triggers;
    if (shed_batch) ++pmu[kPmuShedBatch];

    // History. The access's own BATCH and HIST set its trigger and its
    // training. Its batches and the merge of its predict may also take any
    // value legal from legal on (datasheet 4.7 and 6.4).
    a.access.push_back(AccessRec{line, seq, key, new_key, sampled_now, shed_batch, m.batch, legal,
                                 legal_serial});
    if (a.order_ctx_at.empty() || a.order_ctx_at.rbegin()->second != m.order_ctx) {
      a.order_ctx_at[index] = m.order_ctx;
    }
    if (key) {
      a.keys.push_back(index);
      a.key_lines[index] = line;
    }

    // Predict, before the training of the same access
    bool predicts_now = key && !sampled_now;
    if (record.shed_predict && !predicts_now) {
      verdict = pick(verdict, note(Verdict::fail(format(
          "seq %u: obs_acc sheds a predict, but the access issues none", seq))));
    }
    if (sampled_now || sampled) stamp_due = true;
    if (sampled_now) end_period();
    AccRequests requests;
    requests.seq = seq;
    requests.trigger = triggers;
    requests.trigger_known = !batch_varies;
    requests.predict = predicts_now;
    requests.stamp_possible = predicts_now && earlier_predict;
    requests.xlat = xlat;

    // Translation share, from obs_req_o bits 15:13 beside the record, which
    // show the start of the decision cycle. A record without a cycle is not
    // judged, and its sheds may or may not be the share's.
    unsigned share_room = kXlatShare;
    bool share_judged = xlat && record.cycle != Model::kNoCycle;
    if (share_judged) {
      const CycleSeen* at = seen_at(record.cycle);
      if (at == nullptr) {
        verdict = pick(verdict, note(Verdict::fail(format(
            "seq %u: translation access without the obs_req_o of its record cycle", seq))));
      } else {
        share_room = kXlatShare - std::min(kXlatShare, at->xlat_inflight);
      }
    }
    if (xlat && !share_judged) {
      share_unjudged += unsigned(predicts_now && record.shed_predict) + unsigned(record.shed_train);
    }
    bool share_full_predict = xlat && predicts_now && share_room == 0;
    if (share_judged && predicts_now && record.shed_predict && !share_full_predict && !earlier_predict) {
      verdict = pick(verdict, note(Verdict::fail(format(
          "seq %u: translation predict shed with %u of %u share entries free", seq, share_room, kXlatShare))));
    }
    if (share_full_predict && record.shed_predict) {
      requests.share_shed = true;
      ++pmu[kPmuXlatShareShed];
    }
    if (share_full_predict && !record.shed_predict) {
      verdict = pick(verdict, note(Verdict::fail(format(
          "seq %u: translation predict queued with %u translation requests in flight", seq, kXlatShare))));
    }
    if (predicts_now && !record.shed_predict) (sampled ? earlier_predict : period_predict) = true;
    if (predicts_now && record.shed_predict) {
      ++pmu[kPmuShedPredict];
    } else if (predicts_now) {
      if (stamp_due) ++stamp_periods;
      stamp_due = false;
      uint32_t ri = row_index(line, ev.ns, m.part_size, xlat);
      Predict p;
      p.alloc = alloc;
      p.index = index;
      p.line = line;
      p.seq = seq;
      p.part = part;
      p.row_index = ri;
      p.key_tag = key_tag(line, ev.ns, xlat);
      p.row = decay_row(row_state(part, ri).latest(), acc.epoch, build.decay);
      p.legal = legal;
      p.serial = legal_serial;
      ++pmu[kPmuPredicts];

      // A full-mode access reported after sampled mode began has its row
      // returned in sampled mode, which discards it without a record
      if (!sampled) {
        predicts.push_back(p);
        ++a.outstanding;
      }
      if (trace) std::fprintf(stderr, "model: seq %u predict row %u:0x%x %s\n", seq, part, ri,
                              p.row.str().c_str());
    }

    // Training of the key H accesses back
    unsigned hist = m.hist;
    const AccessRec* k = index >= int64_t(hist) ? a.find(index - hist) : nullptr;
    bool trains = k && k->key && (!sampled_now || k->new_key || in_sample_class(k->line));
    requests.train = trains;
    requests.new_key = trains && k->new_key;
    requests_out.push_back(requests);
    if (requests_out.size() > kRequestsKept) requests_out.pop_front();
    if (record.shed_train && !trains) {
      verdict = pick(verdict, note(Verdict::fail(format(
          "seq %u: obs_acc sheds a training, but the access issues none", seq))));
    }

    // A predict is shed at a full queue, where the training pushed after it
    // in the same cycle finds fewer than 2 free entries as well, or for want
    // of a stamp, which leaves the queue free for the training
    bool stamp_shed_legal = stamp_due && stamp_periods >= 3;
    if (share_judged && trains) {
      unsigned ahead = predicts_now && !record.shed_predict ? 1 : 0;
      bool full = share_room <= ahead;
      if (record.shed_train && !full) {
        verdict = pick(verdict, note(Verdict::fail(format(
            "seq %u: translation training shed with share entries free", seq))));
      }
      if (record.shed_train && full) {
        requests.share_shed = true;
        ++pmu[kPmuXlatShareShed];
      }
      if (!record.shed_train && full) {
        verdict = pick(verdict, note(Verdict::fail(format(
            "seq %u: translation training queued past the share of %u", seq, kXlatShare))));
      }
      requests_out.back().share_shed = requests.share_shed;
    }
    if (xlat && record.cycle != Model::kNoCycle) {
      unsigned pushed = unsigned(predicts_now && !record.shed_predict) + unsigned(trains && !record.shed_train);
      share_pushed(record.cycle - 1, pushed);
    }
    if (!xlat && trains && !record.shed_train && predicts_now && record.shed_predict && !stamp_shed_legal) {
      verdict = pick(verdict, note(Verdict::fail(format(
          "seq %u: obs_acc sheds the predict at a full queue but queued the training of key seq "
          "%u of the same access, which needs 2 free entries",
          seq, k->seq))));
    }
    if (trains && record.shed_train) {
      ++pmu[k->new_key ? kPmuShedTrainNew : kPmuShedTrain];
      if (trace && k->new_key) {
        std::fprintf(stderr, "model: seq %u new key 0x%llx shed, not inserted\n", seq,
                     static_cast<unsigned long long>(k->line));
      }
    } else if (trains) {
      PendingTrain t;
      t.seq = seq;
      t.part = part;
      t.xlat = xlat;
      t.input.key_tag = key_tag(k->line, ev.ns, xlat);
      t.input.new_key = k->new_key;
      t.input.epoch = acc.epoch;
      for (int64_t j = index - hist + 1; j < index; ++j) t.input.succ.push_back(a.at(j).line);
      t.input.succ.push_back(line);
      t.prune_limit = m.prune_limit;
      t.thin_frac = m.thin_frac;
      uint32_t ri = row_index(k->line, ev.ns, m.part_size, xlat);
      RowState& state = row_state(part, ri);
      t.result = train_row(state.latest(), t.input, t.prune_limit, t.thin_frac, build);
      unsigned other = 0;
      for (const PendingTrain& older : state.pending) other += older.xlat != xlat;
      if (other) ++trainings_behind_other_class[std::min(other, 4u) - 1];
      state.pending.push_back(t);
      train_index[train_key(part, seq)].push_back(row_key(part, ri));
      ++pmu[kPmuTrainings];

      // Insertion of access i, seen from the next access on
      if (k->new_key) filter.insert(k->line, part, ev.ns, m.rotate, xlat);
      if (trace) std::fprintf(stderr, "model: seq %u train row %u:0x%x %s -> %s\n", seq, part, ri,
                              upd_name(t.result.outcome), t.result.row.str().c_str());
    }

    a.count = index + 1;

    // A trigger of an access reported after sampled mode began is discarded
    if (sampled && !sampled_now) {
      Trigger ignored;
      while (next_trigger(a, a.count, &ignored)) {
      }
    }
    trim(a);
    return verdict;
  }

  void end_period() {
    earlier_predict = earlier_predict || period_predict;
    period_predict = false;
  }

  static Verdict pick(const Verdict& first, const Verdict& second) {
    return first.ok ? second : first;
  }

  // Keep the history the stream timeline and outstanding predicts still need
  void trim(Alloc& a) {
    int64_t keep = std::min<int64_t>(a.counter_count, a.count - 2 * int64_t(RING_KEEP));
    for (const Predict& p : predicts) {
      if (p.alloc.get() == &a) keep = std::min(keep, p.index);
    }
    while (a.access_base < keep && a.access.size() > RING_KEEP) {
      a.access.pop_front();
      ++a.access_base;
    }
    while (a.keys.size() > 4 * kKeySlots && a.keys[kKeySlots] < keep) {
      a.key_lines.erase(a.keys.front());
      a.taken.erase(a.keys.front());
      a.keys.pop_front();
    }
  }

  static constexpr unsigned RING_KEEP = 16;

  // ===========================================================================
  // Batch counter
  // ===========================================================================
  // Advances the counter access by access until a trigger fires or limit is
  // reached. Sampled accesses leave it as it is.
  bool next_trigger(Alloc& a, int64_t limit, Trigger* out) {
    while (a.counter_count < limit && a.counter_count < a.count) {
      int64_t index = a.counter_count;
      const AccessRec& rec = a.at(index);
      a.counter_count = index + 1;
      if (rec.sampled) continue;

      // "At least k", so that a lowered BATCH takes effect at once
      if (++a.counter >= rec.batch) {
        a.counter = 0;
        if (rec.shed_batch) continue;
        out->count = index + 1;
        out->seq = rec.seq;
        out->batch = rec.batch;
        auto it = a.order_ctx_at.upper_bound(index);
        out->order_ctx = it == a.order_ctx_at.begin() ? cfg.order_ctx : std::prev(it)->second;
        out->legal = rec.legal;
        out->serial = rec.serial;
        return true;
      }
    }
    return false;
  }

  // ===========================================================================
  // Training records
  // ===========================================================================
  Verdict on_upd(const UpdRecord& record) {
    uint8_t part = record.part & 3u;
    auto idx = train_index.find(train_key(part, record.seq));
    if (idx == train_index.end()) {
      return note(Verdict::fail(format(
          "seq %u: obs_upd record (part %u, outcome %s) for a training the model has not issued",
          record.seq, part, upd_name(record.outcome))));
    }
    uint64_t key = idx->second.front();
    RowState& state = rows[key];
    uint32_t ri = static_cast<uint32_t>(key & 0xFFFFFFFFu);

    auto pos = std::find_if(state.pending.begin(), state.pending.end(),
                            [&](const PendingTrain& t) { return t.seq == record.seq; });
    if (pos == state.pending.end()) {
      return note(Verdict::fail(format("seq %u: training index lost for row %u:0x%x", record.seq,
                                       part, ri)));
    }

    // Earlier trainings of the row without a record were discarded by the
    // fence, which is legal only while the partition is fenced
    if (pos != state.pending.begin()) {
      if (!fenced(part)) {
        return note(Verdict::fail(format(
            "seq %u: obs_upd record for row %u:0x%x arrived before the training of seq %u, "
            "which comes first in event order",
            record.seq, part, ri, state.pending.front().seq)));
      }
      while (state.pending.begin() != pos) {
        unindex(part, state.pending.front().seq, key);
        state.pending.pop_front();
      }
      recompute(state);
      pos = state.pending.begin();
    }

    // A fenced training has no record; outcome 3 is still accepted under a fence
    if (record.outcome == kUpdFenced) {
      if (!fenced(part)) {
        return note(Verdict::fail(format(
            "seq %u: training of row %u:0x%x reported fenced, partition %u is not fenced",
            record.seq, part, ri, part)));
      }
      unindex(part, record.seq, key);
      state.pending.pop_front();
      recompute(state);
      return Verdict::pass();
    }

    PendingTrain t = state.pending.front();
    unindex(part, record.seq, key);
    state.pending.pop_front();
    if (invalidating[part] && t.result.row != state.committed) {
      fence_rows[part].emplace(ri, state.committed);
    }
    state.committed = t.result.row;
    if (t.result.outcome == kUpdWritten) state.dirty = true;

    // Throttle counts of the open epoch. The mode rules count data trainings alone.
    Verdict class_seen = Verdict::pass();
    if (record.xlat != t.xlat) {
      class_seen = note(Verdict::fail(format("seq %u: obs_upd class %u, the training has class %u", record.seq,
                                             unsigned(record.xlat), unsigned(t.xlat))));
    }
    if (t.result.outcome != kUpdDiscarded) {
      ++class_open[t.xlat].trainings;
      if (t.result.match) ++class_open[t.xlat].matches;
    }
    if (t.result.outcome != kUpdDiscarded && !t.xlat) {
      EpochStats& open = epoch_stats[completed_epochs];
      ++open.trainings;
      if (t.result.match) ++open.matches;
      if (trace) std::fprintf(stderr, "model: seq %u training filed in epoch %llu%s\n", record.seq,
                              static_cast<unsigned long long>(completed_epochs),
                              t.result.match ? " match" : "");
    }

    switch (t.result.outcome) {
      case kUpdWritten:   ++pmu[kPmuUpdChanged]; break;
      case kUpdUnchanged: ++pmu[kPmuUpdUnchanged]; break;
      default:            ++pmu[kPmuUpdDiscarded]; break;
    }
    if (t.result.ins_dropped) ++pmu[kPmuUpdInsDropped];
    if (t.result.thinned) ++pmu[kPmuUpdThinned];
    if (t.result.pruned) ++pmu[kPmuUpdPruned];

    if (record.outcome != t.result.outcome) {
      return note(Verdict::fail(format(
          "seq %u: training of row %u:0x%x expected %s, seen %s; row after training %s", record.seq,
          part, ri, upd_name(t.result.outcome), upd_name(record.outcome),
          t.result.row.str().c_str())));
    }
    return class_seen;
  }

  // ===========================================================================
  // Merge records
  // ===========================================================================
  // Keys listed at count that the predict's row matches: the predict's line
  // at an index congruent to the predict's modulo 256, in a slot that has
  // not taken a row. taken_seen is set when such a key was listed with its
  // slot taken.
  static std::vector<int64_t> matching_keys(const Alloc& a, const Predict& p, int64_t count,
                                            bool* taken_seen) {
    std::vector<int64_t> found;
    *taken_seen = false;
    auto it = std::lower_bound(a.keys.begin(), a.keys.end(), count);
    for (unsigned slots = 0; it != a.keys.begin() && slots < kKeySlots; ++slots) {
      int64_t index = *--it;
      if (index < p.index) break;
      if ((index - p.index) % 256 != 0) continue;
      auto line = a.key_lines.find(index);
      if (line == a.key_lines.end() || line->second != p.line) continue;
      auto taken = a.taken.find(index);
      if (taken != a.taken.end() && taken->second.first <= count) {
        *taken_seen = true;
        continue;
      }
      found.push_back(index);
    }
    return found;
  }

  Verdict on_merge(const MergeRecord& record) {
    auto it = std::find_if(predicts.begin(), predicts.end(),
                           [&](const Predict& p) { return p.seq == record.seq; });
    if (it == predicts.end()) {
      return note(Verdict::fail(format(
          "seq %u: obs_merge record (entry %u, outcome %s) for no outstanding predict", record.seq,
          record.idx, merge_name(record.outcome))));
    }
    Predict p = *it;
    predicts.erase(it);
    Alloc& a = *p.alloc;
    --a.outstanding;

    if (record.idx != a.idx()) {
      return note(Verdict::fail(format("seq %u: obs_merge entry index expected %u, seen %u",
                                       record.seq, a.idx(), record.idx)));
    }
    if (record.xlat != a.xlat) {
      return note(Verdict::fail(format("seq %u: obs_merge class %u, entry %u has class %u", record.seq,
                                       unsigned(record.xlat), a.idx(), unsigned(a.xlat))));
    }

    // The age wraps at 256 accesses (datasheet 4.7), so the count of the
    // record is the latest count congruent to i + 1 + a that the entry has
    // reached. Accesses in flight are far fewer than 256, so it is unique.
    int64_t count = p.index + 1 + record.age;
    if (count <= a.count) count += (a.count - count) / 256 * 256;
    bool tag_miss = p.row.key_tag != p.key_tag;
    bool taken_seen = false;
    std::vector<int64_t> matches = matching_keys(a, p, count, &taken_seen);

    // Outcome 3 exists in the package, but sampled mode discards rows
    // without a record, so any record other than these three diverges
    if (record.outcome != kMergeDone && record.outcome != kMergeStale &&
        record.outcome != kMergeTagMiss) {
      return note(Verdict::fail(format("seq %u: merge outcome %s is not allowed here", record.seq,
                                       merge_name(record.outcome))));
    }
    if (record.outcome == kMergeDone) {
      ++pmu[kPmuMergeDone];
    } else {
      ++pmu[kPmuMergeStale];
    }

    // Reallocation since the predict. A row recorded after a record of a
    // later allocation of the entry was judged after the reallocation and
    // must be stale. Otherwise a reallocated entry gives no age, so a stale
    // record is legal and the others are judged on the old allocation as far
    // as it went.
    uint64_t& recorded = recorded_serial[a.idx()];
    uint64_t later = recorded;
    recorded = std::max(recorded, a.serial);
    if (later > a.serial && record.outcome != kMergeStale) {
      return note(Verdict::fail(format(
          "seq %u: %s at age %u, stale expected: entry %u was reallocated since the predict "
          "(allocation %llu issued it, a record of allocation %llu came first)",
          record.seq, merge_name(record.outcome), record.age, a.idx(),
          static_cast<unsigned long long>(a.serial), static_cast<unsigned long long>(later))));
    }
    if (!a.live && record.outcome == kMergeStale) {
      ++merges.stale_moved;
      return Verdict::pass();
    }
    if (count > a.count) {
      return note(Verdict::fail(format(
          "seq %u: %s at age %u means access count %lld, entry %u has only reached %lld",
          record.seq, merge_name(record.outcome), record.age, static_cast<long long>(count),
          a.idx(), static_cast<long long>(a.count))));
    }

    // The outcome is exact: stale without a matching slot, else a tag miss
    // when the key tag differs, else merged (datasheet 7)
    uint8_t expected = matches.empty() ? kMergeStale : tag_miss ? kMergeTagMiss : kMergeDone;
    if (record.outcome != expected) {
      std::string why;
      if (expected == kMergeStale) {
        why = format("entry %u lists no key of the key's line at an index congruent to %lld%s",
                     a.idx(), static_cast<long long>(p.index),
                     taken_seen ? " whose slot has not taken a row" : "");
      } else if (expected == kMergeTagMiss) {
        why = format("row %u:0x%x holds tag 0x%05x, the key's is 0x%05x", p.part, p.row_index,
                     p.row.key_tag, p.key_tag);
      } else {
        why = format("entry %u lists key index %lld of the key's line with its slot free and row "
                     "%u:0x%x holds the key's tag",
                     a.idx(), static_cast<long long>(matches.front()), p.part, p.row_index);
      }
      return note(Verdict::fail(format(
          "seq %u: %s at age %u (access count %lld), %s expected: %s", record.seq,
          merge_name(record.outcome), record.age, static_cast<long long>(count),
          merge_name(expected), why.c_str())));
    }
    if (record.outcome == kMergeStale) {
      ++(taken_seen ? merges.stale_taken : merges.stale_gone);
      if (trace && taken_seen) {
        std::fprintf(stderr, "model: seq %u stale at count %lld, its slot already took a row\n",
                     record.seq, static_cast<long long>(count));
      }
      return Verdict::pass();
    }
    if (record.outcome == kMergeTagMiss) {
      ++merges.tag_miss;
      return Verdict::pass();
    }

    // A hit merges at age 0 unless later accesses of the PC have already
    // passed the PC table, which the access-count bound above covers
    if (count < a.last_merge || count < a.last_pool) {
      return note(Verdict::fail(format(
          "seq %u: merge at access count %lld of entry %u arrived after stream work at count %lld",
          record.seq, static_cast<long long>(count), a.idx(),
          static_cast<long long>(std::max(a.last_merge, a.last_pool)))));
    }

    // The row takes every slot it matches
    for (int64_t index : matches) a.taken[index] = {count, p.seq};
    int64_t merged_index = matches.front();
    ++merges.merged;
    if (merged_index != p.index) ++merges.alias_merged;

    // Merge every branch under every value legal for the predict, keep the
    // uncut stream for the merge batch, then cut
    std::vector<Params> options = params_since(p.legal, p.serial);
    std::vector<Branch> merged;
    for (const Branch& branch : a.branches) {
      for (const Params& option : options) {
        Branch next = branch;
        merge_row(next.stream, p.row, count, record.age, option.hist, build.vote);
        next.pools.push_back(Pool{next.stream, option.batch, option.order_ctx});
        cut_stream(next.stream, count, option.order_ctx);
        add_branch(merged, std::move(next));
      }
    }
    Verdict verdict = Verdict::pass();
    if (merged.size() > kBranchMax) {
      merged.resize(kBranchMax);
      verdict = note(Verdict::fail(format(
          "seq %u: more than %zu streams of entry %u are legal after METHOD and CTRL writes, the "
          "model cannot follow them all",
          record.seq, kBranchMax, a.idx())));
    }
    a.branches = std::move(merged);
    a.merge_batches.push_back(MergeBatch{count, p.seq});
    a.last_merge = count;
    a.merged_rows.push_back({merged_index, p.row});
    while (a.merged_rows.size() > 2 * RING_KEEP) a.merged_rows.pop_front();
    ++a.outstanding;
    if (trace) std::fprintf(stderr, "model: seq %u merged into entry %u at count %lld, %zu streams\n",
                            record.seq, a.idx(), static_cast<long long>(count), a.branches.size());
    return verdict;
  }

  static bool same_stream(const std::vector<Candidate>& x, const std::vector<Candidate>& y) {
    return std::equal(x.begin(), x.end(), y.begin(), y.end(),
                      [](const Candidate& c, const Candidate& d) {
                        return c.line == d.line && c.due == d.due && c.conf == d.conf &&
                               c.ctx == d.ctx;
                      });
  }

  static void add_branch(std::vector<Branch>& branches, Branch&& branch) {
    for (const Branch& held : branches) {
      if (!same_stream(held.stream, branch.stream) || held.pools.size() != branch.pools.size()) {
        continue;
      }
      bool same = true;
      for (size_t i = 0; i < held.pools.size() && same; ++i) {
        same = same_stream(held.pools[i].stream, branch.pools[i].stream) &&
               held.pools[i].batch == branch.pools[i].batch &&
               held.pools[i].order_ctx == branch.pools[i].order_ctx;
      }
      if (same) return;
    }
    branches.push_back(std::move(branch));
  }

  // ===========================================================================
  // Batch records
  // ===========================================================================
  Verdict on_batch(const BatchRecord& record, std::vector<uint64_t>* expected) {
    if (expected) expected->clear();
    if (record.idx >= kPcSets * kPcWays) {
      return note(Verdict::fail(format("seq %u: batch entry index %u out of range", record.seq,
                                       record.idx)));
    }
    if (record.count > kMaxPick) {
      return note(Verdict::fail(format("seq %u: batch of entry %u reports %u lines, more than the %u that "
                                       "k times l allows", record.seq, record.idx, record.count, kMaxPick)));
    }
    auto& candidates = by_idx[record.idx];
    std::vector<uint64_t> lines;
    std::shared_ptr<Alloc> owner;
    int64_t count = 0;

    if (record.after_merge) {
      for (auto it = candidates.rbegin(); it != candidates.rend() && !owner; ++it) {
        Alloc& a = **it;
        if (!a.merge_batches.empty() && a.merge_batches.front().seq == record.seq) owner = *it;
      }
      if (!owner) {
        return note(Verdict::fail(format(
            "seq %u: merge batch of entry %u with no merge outstanding in the model", record.seq,
            record.idx)));
      }
      MergeBatch mb = owner->merge_batches.front();
      owner->merge_batches.pop_front();
      --owner->outstanding;
      count = mb.count;

      // Keep the branches whose pool gives the lines seen
      unsigned degree_used = degree_of_batch(record.cycle, record.xlat);
      std::vector<Branch> kept;
      for (Branch& branch : owner->branches) {
        Pool pool = std::move(branch.pools.front());
        branch.pools.pop_front();
        std::vector<uint64_t> found =
            select_batch(pool.stream, count, pool.batch, degree_used, pool.order_ctx);
        if (&branch == &owner->branches.front()) lines = found;
        if (found == record.lines) kept.push_back(std::move(branch));
      }
      if (!kept.empty()) {
        lines = record.lines;
        owner->branches = std::move(kept);
      } else {
        owner->branches.resize(1);
      }
      if ((count & 0xFF) != record.acc) {
        note(Verdict::fail(format("seq %u: merge batch pooled at count %u, expected %lld mod 256",
                                  record.seq, record.acc, static_cast<long long>(count & 0xFF))));
      }
    } else {
      Verdict verdict = trigger_batch(record, candidates, &owner, &count, &lines);
      if (!verdict.ok) return verdict;
    }

    Alloc& a = *owner;
    a.last_batch = count;
    recorded_serial[a.idx()] = std::max(recorded_serial[a.idx()], a.serial);
    if (expected) *expected = lines;
    if (trace) {
      std::fprintf(stderr, "model: seq %u %s batch of entry %u at count %lld %s lost %u\n",
                   record.seq, record.after_merge ? "merge" : "trigger", a.idx(),
                   static_cast<long long>(count), lines_str(record.lines).c_str(), record.lost);
    }
    ++pmu[kPmuBatches];
    pmu[record.xlat ? kPmuXlatPfCandidates : kPmuPfCandidates] += lines.size();

    // First invariant: every line sits in a merged row of a recent key
    for (uint64_t line : lines) {
      bool seen = false;
      for (const auto& merged : a.merged_rows) {
        if (count - merged.first > int64_t(RING_KEEP)) continue;
        for (const RowEntry& e : merged.second.entry) seen |= e.conf != 0 && e.line == line;
      }
      if (!seen) {
        note(Verdict::fail(format("seq %u: batch line 0x%llx is in no row of a recent key of "
                                  "entry %u (model invariant)",
                                  record.seq, static_cast<unsigned long long>(line), a.idx())));
      }
    }

    // Lines lost at the input buffer are the lowest ranked and have no
    // obs_pf record
    Verdict buffered = Verdict::pass();
    batch_lines(record, lines, a.part, a.ns, a.xlat, a.ctx, &buffered);
    if (record.xlat != a.xlat) {
      buffered = pick(buffered, note(Verdict::fail(format("seq %u: batch class %u, entry %u has class %u",
                                                          record.seq, unsigned(record.xlat), a.idx(),
                                                          unsigned(a.xlat)))));
    }

    if (record.part != a.part || record.ns != a.ns) {
      return note(Verdict::fail(format(
          "seq %u: batch of entry %u carries part %u ns %u, expected part %u ns %u", record.seq,
          record.idx, record.part, record.ns, a.part, a.ns)));
    }
    if (record.lines != lines) {
      std::string late = count < a.last_merge ? format(", reported after a merge at count %lld",
                                                        static_cast<long long>(a.last_merge))
                                              : "";
      return note(Verdict::fail(format(
          "seq %u: batch of entry %u at count %lld (%s%s) expected %s, seen %s", record.seq,
          record.idx, static_cast<long long>(count), record.after_merge ? "merge" : "trigger",
          late.c_str(), lines_str(lines).c_str(), lines_str(record.lines).c_str())));
    }
    return buffered;
  }

  Verdict trigger_batch(const BatchRecord& record,
                        const std::deque<std::shared_ptr<Alloc>>& candidates,
                        std::shared_ptr<Alloc>* owner, int64_t* count,
                        std::vector<uint64_t>* lines) {
    // The newest allocation of the entry first, then older ones that may
    // still owe a batch pooled before their reallocation
    std::string reason;
    for (auto it = candidates.rbegin(); it != candidates.rend(); ++it) {
      Alloc& a = **it;
      int64_t pooled = a.count - ((a.count - record.acc) & 0xFF);
      if (pooled < a.last_pool) continue;

      int64_t saved_count = a.counter_count;
      unsigned saved_counter = a.counter;

      Trigger trigger;
      if (!next_trigger(a, pooled, &trigger) || trigger.seq != record.seq) {
        if (reason.empty()) {
          reason = format("no trigger of seq %u due by access count %lld of entry %u", record.seq,
                          static_cast<long long>(pooled), a.idx());
        }
        a.counter_count = saved_count;
        a.counter = saved_counter;
        continue;
      }

      // Pool from each stream as every merge reported so far left it, with
      // the batch size and ordering of the trigger first, then the other
      // values legal for the triggering access
      std::vector<Params> options = params_since(trigger.legal, trigger.serial);
      auto own = std::find_if(options.begin(), options.end(), [&](const Params& option) {
        return option.batch == trigger.batch && option.order_ctx == trigger.order_ctx;
      });
      if (own != options.end()) std::rotate(options.begin(), own, own + 1);
      unsigned degree_used = degree_of_batch(record.cycle, record.xlat);
      std::vector<Branch> kept;
      for (size_t b = 0; b < a.branches.size(); ++b) {
        bool match = false;
        for (const Params& option : options) {
          std::vector<uint64_t> found = select_batch(a.branches[b].stream, pooled, option.batch,
                                                     degree_used, option.order_ctx);
          if (b == 0 && &option == &options.front()) *lines = found;
          match = match || found == record.lines;
        }
        if (match) kept.push_back(std::move(a.branches[b]));
      }
      if (!kept.empty()) {
        *lines = record.lines;
        a.branches = std::move(kept);
      } else {
        a.branches.resize(1);
      }
      a.last_pool = pooled;
      *owner = *it;
      *count = pooled;
      return Verdict::pass();
    }
    return note(Verdict::fail(format("seq %u: trigger batch of entry %u pooled at count %u mod "
                                     "256 is not legal: %s",
                                     record.seq, record.idx, record.acc,
                                     reason.empty() ? "no allocation owes a batch" : reason.c_str())));
  }

  // ===========================================================================
  // Issue stage, interface 4.9
  // ===========================================================================
  static bool same_line(const PfLine& a, uint64_t line, uint8_t part, bool ns) {
    return a.line == line && a.part == part && a.ns == ns && !a.xlat;
  }

  // Recent-filter match of the translation specification, section 3
  static bool same_entry(const PfLine& a, const PfLine& b) {
    return a.line == b.line && a.part == b.part && a.ns == b.ns && a.xlat == b.xlat &&
           (!a.xlat || a.ctx == b.ctx);
  }

  static unsigned recent_set(uint64_t line) {
    return unsigned((line ^ (line >> 4) ^ (line >> 8) ^ (line >> 12)) & 0xFu);
  }

  void see_cycle(uint64_t cycle) { now = std::max(now, cycle); }

  // Sampled mode covers some cycle of [first, last]. A span whose start was
  // not given by the harness may have begun at any earlier cycle, so it can
  // only make a flush legal, never required.
  void sampled_during(uint64_t first, uint64_t last, bool* maybe, bool* sure) const {
    *maybe = false;
    *sure = false;
    for (const SampledSpan& span : spans) {
      if (span.end <= first) continue;
      if (!span.exact) {
        *maybe = true;
      } else if (span.start <= last) {
        *maybe = true;
        *sure = true;
      }
    }
  }

  bool in_recent(const PfLine& l) const {
    for (const PfLine& r : recent[recent_set(l.line)]) {
      if (same_entry(r, l)) return true;
    }
    for (const PfLine& q : l.xlat ? xqueue : queue) {
      if (same_entry(q, l)) return true;
    }
    return false;
  }

  // Outcome of a line handled in its cycle, against the queue and recent
  // filter as the lines handled before it in that cycle left them
  uint8_t handle_outcome(const PfLine& l, bool* flush_maybe) const {
    bool sure = false;
    sampled_during(l.batch_cycle, l.handled, flush_maybe, &sure);
    if (sure) return kPfFlushed;
    if (in_recent(l)) return kPfRecent;
    if (l.xlat ? xqueue.size() >= kXlatQueueDepth : queue.size() >= kQueueDepth) return kPfQueueFull;
    return kPfIssued;                  // stands for enqueued
  }

  // Lines of the input buffer handled in cycles before cycle
  void advance_input(uint64_t cycle) {
    while (input_cycle < cycle) {
      if (input.empty()) {
        input_cycle = cycle;
        break;
      }
      for (unsigned lane = 0; lane < kLanes && !input.empty(); ++lane) {
        PfLine l = input.front();
        input.pop_front();
        l.handled = input_cycle;
        l.lane = lane;
        handled.push_back(l);
      }
      ++input_cycle;
    }
  }

  void batch_lines(const BatchRecord& record, const std::vector<uint64_t>& lines, uint8_t part,
                   bool ns, bool xlat, uint16_t ctx, Verdict* verdict) {
    see_cycle(record.cycle);
    if (record.cycle < input_cycle) {
      *verdict = pick(*verdict, note(Verdict::fail(format(
          "seq %u: batch at cycle %llu, the input buffer has already handled cycle %llu",
          record.seq, static_cast<unsigned long long>(record.cycle),
          static_cast<unsigned long long>(input_cycle - 1)))));
    }
    advance_input(record.cycle);

    // Loss at the input buffer
    size_t held = input.size();
    size_t total = held + lines.size();
    size_t lost = total > kInputDepth + kLanes ? total - (kInputDepth + kLanes) : 0;
    pmu[xlat ? kPmuXlatPfDropFull : kPmuPfDropFull] += lost;
    if (record.lost != lost) {
      *verdict = pick(*verdict, note(Verdict::fail(format(
          "seq %u: batch of %zu lines meets %zu buffered lines and loses %zu, obs_pfdrop reports "
          "%u",
          record.seq, lines.size(), held, lost, record.lost))));
    }
    BatchIssues logged;
    logged.seq = record.seq;
    logged.after_merge = record.after_merge;
    logged.cycle = record.cycle;
    logged.lines = unsigned(lines.size());
    logged.lost = unsigned(lost);
    batch_log.push_back(logged);
    if (batch_log.size() > Model::kBatchesKept) batch_log.pop_front();

    for (size_t j = 0; j + lost < lines.size(); ++j) {
      PfLine l;
      l.line = lines[j];
      l.part = part;
      l.ns = ns;
      l.seq = record.seq;
      l.batch_cycle = record.cycle;
      l.xlat = xlat;
      l.ctx = ctx;
      input.push_back(l);
    }
    advance_input(record.cycle + 1);
  }

  // Lines handled before cycle that have no record were enqueued
  Verdict settle(uint64_t cycle) {
    Verdict verdict = Verdict::pass();
    while (!handled.empty() && handled.front().handled < cycle) {
      PfLine l = handled.front();
      handled.pop_front();
      verdict = pick(verdict, enqueue(l));
    }
    return verdict;
  }

  Verdict enqueue(PfLine l) {
    bool flush_maybe = false;
    uint8_t expected = handle_outcome(l, &flush_maybe);
    l.doomed = false;
    for (const SampledSpan& span : spans) l.doomed |= span.start > l.handled;
    (l.xlat ? xqueue : queue).push_back(l);
    if (expected == kPfIssued) return Verdict::pass();
    return note(Verdict::fail(format(
        "seq %u: line 0x%llx handled in cycle %llu has no record, so it was enqueued; expected %s",
        l.seq, static_cast<unsigned long long>(l.line), static_cast<unsigned long long>(l.handled),
        pf_name(expected))));
  }

  // A fence of the partition certainly (sure) or possibly covered some
  // cycle of [first, last]
  bool fence_during(uint8_t part, uint64_t first, uint64_t last, bool sure) const {
    for (const FenceSpan& span : fences[part & 3u]) {
      uint64_t end = span.open ? ~uint64_t(0) : span.end;
      uint64_t start = sure ? span.start + kFilterSettle : span.start;
      if (sure) end = span.open ? end : (end > uint64_t(kFilterSettle) ? end - kFilterSettle : 0);
      if (!sure && !span.open) end += kFilterSettle;
      if (start <= last && end >= first && start <= end) return true;
    }
    return false;
  }

  Verdict on_pf(const PfRecord& record) {
    uint8_t part = record.part & 3u;
    uint64_t line = record.line & kLineMask;
    see_cycle(record.cycle);
    uint64_t work = record.cycle == 0 ? 0 : record.cycle - 1;
    std::string tag = format("seq %u: line 0x%llx part %u ns %u %s in cycle %llu", record.seq,
                             static_cast<unsigned long long>(line), part, record.ns,
                             pf_name(record.outcome), static_cast<unsigned long long>(work));
    if (trace) std::fprintf(stderr, "model: %s\n", tag.c_str());
    auto matches = [&](const PfLine& l) {
      return l.line == line && l.part == part && l.ns == record.ns && l.xlat == record.xlat &&
             l.seq == record.seq;
    };

    // Records 0 to 3 name their line by handling order, because a trigger
    // batch and a merge batch of one access can hold the same line
    bool lane_record = record.index >= 0 && record.index < int(kLanes);
    auto matches_handled = [&](const PfLine& l) {
      return matches(l) && (!lane_record || (l.handled == work && l.lane == unsigned(record.index)));
    };

    advance_input(record.cycle);
    Verdict verdict = settle(work);

    // A drop of a line handled in that cycle
    auto it = std::find_if(handled.begin(), handled.end(), matches_handled);
    bool handled_drop = record.outcome == kPfRecent || record.outcome == kPfQueueFull ||
                        (record.outcome == kPfFlushed && it != handled.end() && it->handled == work &&
                         record.index != int(kLanes));
    if (handled_drop) {
      if (it == handled.end() || it->handled != work) {
        return note(Verdict::fail(tag + format(": no line of that batch was handled in that cycle "
                                               "as line %d",
                                               record.index)));
      }
      while (handled.front().handled == work && !matches_handled(handled.front())) {
        PfLine l = handled.front();
        handled.pop_front();
        verdict = pick(verdict, enqueue(l));
      }
      PfLine l = handled.front();
      handled.pop_front();
      bool flush_maybe = false;
      uint8_t expected = handle_outcome(l, &flush_maybe);
      switch (record.outcome) {
        case kPfRecent:    ++pmu[l.xlat ? kPmuXlatPfRecent : kPmuPfRecent]; break;
        case kPfQueueFull: ++pmu[l.xlat ? kPmuXlatPfDropFull : kPmuPfDropFull]; break;
        default:           ++pmu[l.xlat ? kPmuXlatPfDropStale : kPmuPfDropStale]; break;
      }
      bool legal = expected == record.outcome || (record.outcome == kPfFlushed && flush_maybe);
      if (!legal) {
        std::string want = expected == kPfIssued ? "an enqueue" : pf_name(expected);
        verdict = pick(verdict, note(Verdict::fail(tag + format(": expected %s, the queue holds "
                                                                "%zu lines",
                                                                want.c_str(), queue.size()))));
      }
      return verdict;
    }

    // The line that left the head of the queue, after the lines handled in
    // that cycle have entered it
    verdict = pick(verdict, settle(work + 1));
    if (record.index == int(kXlatRecord) || record.xlat) {
      return pick(verdict, xlat_leave(record, tag, work));
    }
    auto head = std::find_if(queue.begin(), queue.end(), matches);
    if (head == queue.end()) {
      return note(Verdict::fail(tag + ": no such line is queued"));
    }
    PfLine l = *head;
    bool at_head = head == queue.begin();
    bool first_after_entry = entry_head_open;
    entry_head_open = false;
    queue.erase(head);
    uint64_t waited = work >= l.handled ? work - l.handled : 0;
    if (!at_head) {
      verdict = pick(verdict, note(Verdict::fail(tag + format(
          ": left ahead of line 0x%llx of seq %u",
          static_cast<unsigned long long>(queue.front().line), queue.front().seq))));
    }

    // Stale limits are checked one cycle either way, since the wait is
    // counted from the cycle the line was handled
    bool fenced_sure = fence_during(part, l.handled, work, true);
    bool fenced_maybe = fence_during(part, l.handled, work, false);
    switch (record.outcome) {
      case kPfIssued: {
        ++pmu[kPmuPfIssued];
        log_issue(l, work);
        std::deque<PfLine>& set = recent[recent_set(l.line)];
        set.push_back(l);
        if (set.size() > kRecentWays) set.pop_front();
        if (l.doomed && !(at_head && first_after_entry)) {
          verdict = pick(verdict, note(Verdict::fail(tag + ": issued after sampled mode began")));
        } else if (fenced_sure) {
          verdict = pick(verdict, note(Verdict::fail(tag + ": issued, its partition was fenced")));
        } else if (cfg.stale_limit != 0 && waited > cfg.stale_limit + 1u) {
          verdict = pick(verdict, note(Verdict::fail(tag + format(
              ": issued after waiting %llu cycles, STALE_LIMIT is %u",
              static_cast<unsigned long long>(waited), cfg.stale_limit))));
        }
        break;
      }
      case kPfProbeHit:
        ++pmu[kPmuPfDropProbe];
        if (!build.probe) {
          verdict = pick(verdict, note(Verdict::fail(tag + ": probe hit without the probe built in")));
        }
        break;
      case kPfStale:
        ++pmu[kPmuPfDropStale];
        if (cfg.stale_limit == 0 || waited + 1 < cfg.stale_limit) {
          verdict = pick(verdict, note(Verdict::fail(tag + format(
              ": stale after waiting %llu cycles, STALE_LIMIT is %u",
              static_cast<unsigned long long>(waited), cfg.stale_limit))));
        }
        break;
      case kPfFlushed: {
        // Sampled mode that began in the cycle the line was handled also
        // drops it, so any sampled cycle up to the flush makes it legal
        bool sampled_maybe = false;
        bool sampled_sure = false;
        sampled_during(l.handled, work, &sampled_maybe, &sampled_sure);
        ++pmu[kPmuPfDropStale];
        if (!l.doomed && !fenced_maybe && !sampled_maybe) {
          verdict = pick(verdict, note(Verdict::fail(
              tag + ": flushed at the head, but no sampled mode or fence met it")));
        }
        break;
      }
      default:
        verdict = pick(verdict, note(Verdict::fail(tag + ": unknown outcome")));
        break;
    }
    return verdict;
  }

  // Record 5: the translation line that left the translation queue in work
  static constexpr unsigned kXlatRecord = 5;

  Verdict xlat_leave(const PfRecord& record, const std::string& tag, uint64_t work) {
    if (record.index != int(kXlatRecord) || !record.xlat) {
      return note(Verdict::fail(tag + format(": record %d class %u, the translation queue reports in "
                                             "record 5 with class 1",
                                             record.index, unsigned(record.xlat))));
    }
    auto matches = [&](const PfLine& l) {
      return l.line == (record.line & kLineMask) && l.part == (record.part & 3u) && l.ns == record.ns &&
             l.seq == record.seq;
    };
    auto it = std::find_if(xqueue.begin(), xqueue.end(), matches);
    if (it == xqueue.end()) return note(Verdict::fail(tag + ": no such translation line is queued"));
    size_t position = size_t(it - xqueue.begin());
    PfLine l = *it;
    xqueue.erase(it);
    uint64_t waited = work >= l.handled ? work - l.handled : 0;
    const CycleSeen* at = seen_at(work);
    bool sampled_then = at != nullptr ? at->sampled : sampled;
    Verdict verdict = Verdict::pass();

    switch (record.outcome) {
      case kPfIssued: {
        if (position != 0) {
          verdict = note(Verdict::fail(tag + ": taken ahead of an older translation line"));
        }

        // Translation prefetches are compared in their own order with the port
        if (xpf_taken.empty() || xpf_taken.front().first != work) {
          verdict = pick(verdict, note(Verdict::fail(tag + ": taken with no transfer on mmu_pf_o in that cycle")));
        } else {
          XlatPf want{l.line, l.ctx, l.part, l.ns};
          XlatPf seen = xpf_taken.front().second;
          xpf_taken.pop_front();
          if (seen != want) {
            verdict = pick(verdict, note(Verdict::fail(tag + format(
                ": mmu_pf_o carried vpn %010llx ctx %04x part %u ns %u, model expects ctx %04x of the entry",
                static_cast<unsigned long long>(seen.vpn), seen.ctx, seen.part, unsigned(seen.ns), l.ctx))));
          }
        }
        if (!sampled_then) {
          std::deque<PfLine>& set = recent[recent_set(l.line)];
          set.push_back(l);
          if (set.size() > kRecentWays) set.pop_front();
          xlat_lookup(l, work);
        }
        log_issue(l, work);
        break;
      }
      case kPfStale:
        ++pmu[kPmuXlatPfDropStale];
        if (position > 1) verdict = note(Verdict::fail(tag + ": dropped behind the next translation line"));
        if (cfg.stale_limit == 0 || waited + 1 < cfg.stale_limit) {
          verdict = pick(verdict, note(Verdict::fail(tag + format(
              ": stale after waiting %llu cycles, STALE_LIMIT is %u",
              static_cast<unsigned long long>(waited), cfg.stale_limit))));
        }
        break;
      case kPfFlushed: {
        ++pmu[kPmuXlatPfDropStale];
        bool sampled_maybe = false, sampled_sure = false;
        sampled_during(l.handled, work, &sampled_maybe, &sampled_sure);
        bool fenced_maybe = fence_during(l.part, l.handled, work, false);
        if (position > 1) verdict = note(Verdict::fail(tag + ": dropped behind the next translation line"));
        if (!l.doomed && !fenced_maybe && !sampled_maybe && !sampled_then) {
          verdict = pick(verdict, note(Verdict::fail(tag + ": flushed, but no sampled mode or fence met it")));
        }
        break;
      }
      default:
        verdict = note(Verdict::fail(tag + ": outcome not legal for the translation queue"));
        break;
    }
    return verdict;
  }

  void log_issue(const PfLine& l, uint64_t cycle) {
    for (auto it = batch_log.rbegin(); it != batch_log.rend(); ++it) {
      if (it->seq != l.seq || it->cycle != l.batch_cycle) continue;
      ++it->issued;
      it->first_issue = std::min(it->first_issue, cycle);
      return;
    }
  }

  bool access_settled(uint16_t seq) {
    for (const PendingAccess& p : pending_access) {
      if (p.seq == seq) return false;
    }
    for (const AccRecord& r : early_acc) {
      if (r.seq == seq) return false;
    }
    for (const Predict& p : predicts) {
      if (p.seq == seq) return false;
    }
    for (const std::deque<PfLine>* lines : {&input, &handled, &queue}) {
      for (const PfLine& l : *lines) {
        if (l.seq == seq) return false;
      }
    }

    // Triggers are counted lazily, so the counter is put back as finish() does
    for (auto& list : by_idx) {
      for (auto& alloc : list) {
        Alloc& a = *alloc;
        for (const MergeBatch& mb : a.merge_batches) {
          if (mb.seq == seq) return false;
        }
        if (!a.live) continue;
        int64_t saved_count = a.counter_count;
        unsigned saved_counter = a.counter;
        Trigger trigger;
        bool owed = false;
        while (!owed && next_trigger(a, a.count, &trigger)) owed = trigger.seq == seq;
        a.counter_count = saved_count;
        a.counter = saved_counter;
        if (owed) return false;
      }
    }
    return true;
  }

  // ===========================================================================
  // Mode
  // ===========================================================================
  void set_sampled(bool on, uint64_t cycle) {
    bool exact = cycle != kNoCycle;
    if (exact) see_cycle(cycle);

    // A change first seen on obs_acc takes its cycle from obs_sampled_o
    if (on == sampled) {
      if (exact && !spans.empty() && !spans.back().exact && on) {
        spans.back().start = cycle;
        spans.back().exact = true;
      }
      if (exact && !spans.empty() && !on && !end_exact) {
        spans.back().end = cycle;
        end_exact = true;
      }
      return;
    }
    sampled = on;
    if (trace) std::fprintf(stderr, "model: %s mode after %llu events\n", on ? "sampled" : "full",
                            static_cast<unsigned long long>(accepted));
    ++pmu[kPmuModeChanges];
    if (!on) {
      if (!spans.empty()) spans.back().end = exact ? cycle : now;
      end_exact = exact;
      return;
    }
    stamp_due = true;
    end_period();
    spans.push_back(SampledSpan{exact ? cycle : now, ~uint64_t(0), exact});
    if (spans.size() > 8) spans.erase(spans.begin());

    // Entry discards predicts, merges and batches in flight and empties streams
    if (trace) std::fprintf(stderr, "model: sampled entry discards %zu predicts\n", predicts.size());
    for (Predict& p : predicts) --p.alloc->outstanding;
    predicts.clear();
    for (auto& list : by_idx) {
      for (auto& alloc : list) {
        Alloc& a = *alloc;
        a.outstanding -= unsigned(a.merge_batches.size());
        a.merge_batches.clear();
        Trigger ignored;
        while (next_trigger(a, a.count, &ignored)) {
        }
        a.branches.assign(1, Branch());
        a.last_merge = a.count;
        a.last_pool = a.count;
      }
    }

    for (PfLine& l : queue) l.doomed = true;
    entry_head_open = true;
  }

  // ===========================================================================
  // Registers
  // ===========================================================================
  static unsigned clamp(unsigned value, unsigned low, unsigned high) {
    return std::min(std::max(value, low), high);
  }

  bool write_reg(uint32_t offset, uint32_t value, uint64_t cycle) {
    see_cycle(cycle);
    if (offset == 0x004) mark_filter_change(0xFu, cycle);
    if (offset == 0x02C) mark_filter_change(1u << (value & 3u), cycle);
    if (offset >= 0x040 && offset < 0x080 && (offset & 0xFu) == 0x8) {
      mark_filter_change(1u << ((offset - 0x040) / 0x10), cycle);
    }

    switch (offset) {
      case 0x004:
        cfg.enable       = value & 1u;
        cfg.secure_train = (value >> 1) & 1u;
        cfg.order_ctx    = (value >> 2) & 1u;
        if (cfg.mdpf_en != bool((value >> 3) & 1u)) mdpf_en_cycle = cycle;
        cfg.mdpf_en      = (value >> 3) & 1u;
        cfg.probe_en     = (value >> 4) & 1u;
        cfg.throttle_en  = (value >> 5) & 1u;
        if (cfg.xlat_en != bool((value >> 6) & 1u)) note_xlat_en((value >> 6) & 1u, cycle);
        cfg.xlat_en      = (value >> 6) & 1u;
        log_method();
        return true;
      case 0x008:
        cfg.hist        = clamp(value & 0xFu, 1, 8);
        cfg.sparsity    = clamp((value >> 4) & 0xFu, 1, 15);
        cfg.batch       = clamp((value >> 8) & 0x7u, 1, 4);
        cfg.degree      = clamp((value >> 12) & 0x7u, 1, 4);
        cfg.thin_frac   = (value >> 16) & 0x7u;
        cfg.prune_limit = clamp((value >> 20) & 0xFu, 1, 11);
        use_degree(cfg.degree);
        xlat_method_write(cycle);
        log_method();
        return true;
      case 0x00C:
        cfg.rotate = value & 0xFFFFu;
        return true;
      case 0x010:
        // EPOCH_LEN 0 is stored as 1, the nearest count that ends an epoch
        cfg.epoch_len = std::max(value & 0xFFFFFFu, 1u);
        return true;
      case 0x014:
        cfg.decay_shift = value & 0x1Fu;
        return true;
      case 0x018:
        cfg.credits     = clamp(value & 0x1Fu, 1, 31);
        cfg.stale_limit = (value >> 8) & 0xFFu;
        cfg.mdpf_wait   = clamp((value >> 16) & 0xFFu, 1, 255);
        return true;
      case 0x01C:
        cfg.acc_low    = value & 0xFu;
        cfg.match_low  = (value >> 4) & 0xFu;
        cfg.match_high = (value >> 8) & 0xFu;
        return true;
      case 0x024:
      case 0x028:
        return true;
      case 0x02C: {
        uint8_t part = value & 3u;
        uint8_t kind = (value >> 2) & 3u;
        if (kind != kWalkFlush && kind != kWalkInvalidate) return false;
        for (uint8_t w : walk) {
          if (w != kWalkNone) return false;
        }
        walk[part] = kind;
        open_fence(part, cycle);
        if (kind == kWalkInvalidate) start_invalidate(part, cycle + 1);
        return true;
      }
      case 0x1FC:
        if (value & 1u) {
          pmu.fill(0);
          lookup_counts.share_maybe = 0;
          share_unjudged = 0;
          wb_exact = std::none_of(invalidating.begin(), invalidating.end(),
                                  [](bool busy) { return busy; });
        }
        return true;
      default:
        break;
    }

    if (offset >= 0x040 && offset < 0x080) {
      uint8_t part = (offset - 0x040) / 0x10;
      unsigned reg = (offset - 0x040) % 0x10;
      bool idle = !fenced(part) && !invalidate_next[part];
      bool movable = !cfg.part_enable[part] && idle && clean[part];
      if (reg == 0x0) {
        if (!movable) return false;
        cfg.part_base[part] = (cfg.part_base[part] & ~uint64_t(0xFFFFFFFFu)) | (value & ~0x3Fu);
        forget_rows(part);
        return true;
      }
      if (reg == 0x4) {
        if (!movable) return false;
        cfg.part_base[part] = (cfg.part_base[part] & 0xFFFFFFFFu) | uint64_t(value & 0xFFFu) << 32;
        forget_rows(part);
        return true;
      }
      if (reg == 0x8) {
        unsigned size = clamp((value >> 8) & 0x1Fu, 0, 18);
        bool enable = value & 1u;
        bool enabling = enable && !cfg.part_enable[part];
        if (size != cfg.part_size[part] && !movable) return false;
        if (enabling && !idle) return false;
        if (size != cfg.part_size[part]) forget_rows(part);
        cfg.part_size[part] = size;
        // Rows of a partition that was only disabled stay cached, dirty ones
        // included, so only a clean partition starts again from DRAM
        if (enabling) {
          note_clear(cycle + kClearAfterEnable);
          error[part] = false;
          if (clean[part]) forget_rows(part);
          clean[part] = false;
        }
        cfg.part_enable[part] = enable;
        return true;
      }
    }
    return false;
  }

  // ===========================================================================
  // Memory and partitions
  // ===========================================================================
  bool decode(uint64_t addr, uint8_t* part, uint32_t* index) const {
    for (uint8_t p = 0; p < 4; ++p) {
      uint64_t base = cfg.part_base[p];
      uint64_t span = uint64_t(64) << cfg.part_size[p];
      if (addr >= base && addr < base + span && ((addr - base) & 63u) == 0) {
        *part = p;
        *index = static_cast<uint32_t>((addr - base) / 64u);
        return true;
      }
    }
    return false;
  }

  void open_fence(uint8_t part, uint64_t cycle) {
    std::vector<FenceSpan>& list = fences[part];
    if (!list.empty() && list.back().open) return;
    list.push_back(FenceSpan{cycle, cycle, true});
    if (list.size() > 8) list.erase(list.begin());
  }

  void start_invalidate(uint8_t part, uint64_t bar) {
    if (!invalidating[part]) fence_rows[part].clear();
    invalidating[part] = true;
    write_bar[part] = std::min(write_bar[part], bar);
  }

  Verdict on_row_write(uint64_t addr, const Row& data, bool applied, uint64_t aw_cycle) {
    uint8_t part = 0;
    uint32_t index = 0;
    if (!decode(addr, &part, &index)) {
      return note(Verdict::fail(format("row write at 0x%llx falls in no partition region",
                                       static_cast<unsigned long long>(addr))));
    }
    RowState& state = row_state(part, index);
    Verdict verdict = Verdict::pass();

    // Under invalidate only a write issued before the command is legal, and
    // it can hold only the trainings reported before the command
    const Row* expected = &state.committed;
    if (invalidating[part]) {
      auto before = fence_rows[part].find(index);
      if (before != fence_rows[part].end()) expected = &before->second;
      if (aw_cycle != kNoCycle && aw_cycle >= write_bar[part]) {
        verdict = note(Verdict::fail(format(
            "row write %u:0x%x issued at cycle %llu, partition %u is under invalidate and allows "
            "no write from cycle %llu",
            part, index, static_cast<unsigned long long>(aw_cycle), part,
            static_cast<unsigned long long>(write_bar[part]))));
      }
    }
    if (!(data == *expected) && verdict.ok) {
      verdict = note(Verdict::fail(format("row write %u:0x%x expected %s, seen %s", part, index,
                                          expected->str().c_str(), data.str().c_str())));
    }
    // A write of older data, such as a buffered eviction of a row trained
    // again since, leaves the row dirty. A write answered with an error has
    // still taken the row out of the cache, so it is not discarded later.
    if (applied) dram[addr] = data;
    if (data == state.committed) state.dirty = false;
    return verdict;
  }

  Verdict walk_done(uint8_t part, uint64_t cycle) {
    part &= 3u;
    note_clear((cycle == kNoCycle ? now : cycle) + kClearAfterWalk);
    uint8_t kind = walk[part];
    if (kind == kWalkNone) {
      return note(Verdict::fail(format("walk completion on partition %u with no command", part)));
    }
    // A flush that met a bus error discarded its remaining dirty rows, and
    // the invalidate of the error follows it
    bool follow = invalidate_next[part];
    bool free   = invalidate_free[part] && !follow;
    invalidate_next[part] = false;
    invalidate_free[part] = false;
    walk_free[part]       = free;
    if (kind == kWalkInvalidate && !cfg.part_enable[part]) clean[part] = true;
    walk[part] = follow || free ? uint8_t(kWalkInvalidate) : uint8_t(kWalkNone);
    if (!follow && !free) {
      invalidating[part] = false;
      write_bar[part] = kNoCycle;
      fence_rows[part].clear();
      if (!fences[part].empty()) {
        fences[part].back().open = false;
        fences[part].back().end = now;
      }
    }

    // Unreported trainings and predicts of the partition were fenced. An
    // invalidate discards every dirty row, cached or in the writeback buffer,
    // and so does a flush that met a bus error. A row trained back to its
    // DRAM content is still dirty and counted.
    Verdict verdict = Verdict::pass();
    for (auto& entry : rows) {
      if ((entry.first >> 32) != part) continue;
      RowState& state = entry.second;
      for (const PendingTrain& t : state.pending) unindex(t.part, t.seq, entry.first);
      state.pending.clear();
      if ((kind == kWalkInvalidate || follow) && state.dirty) ++pmu[kPmuWbDiscard];
      if (kind == kWalkFlush && !follow) {
        uint32_t index = static_cast<uint32_t>(entry.first & 0xFFFFFFFFu);
        auto mem = dram.find(row_addr(part, index));
        Row stored = mem == dram.end() ? Row() : mem->second;
        if (stored != state.committed && verdict.ok) {
          verdict = note(Verdict::fail(format(
              "flush of partition %u completed, row 0x%x holds %s in DRAM, expected %s", part,
              index, stored.str().c_str(), state.committed.str().c_str())));
        }
      }
    }
    forget_rows(part);
    for (auto it = predicts.begin(); it != predicts.end();) {
      if (it->part == part) {
        --it->alloc->outstanding;
        it = predicts.erase(it);
      } else {
        ++it;
      }
    }
    return verdict;
  }

  uint32_t status() const {
    uint32_t value = 0;
    bool command = false;
    for (uint8_t part = 0; part < 4; ++part) {
      bool busy = fenced(part) || invalidate_next[part];
      command |= busy;
      value |= uint32_t(cfg.part_enable[part]) << (4 + part);
      value |= uint32_t(busy) << (8 + part);
      value |= uint32_t(error[part]) << (12 + part);
    }
    return value | uint32_t(command) << 16;
  }

  // BUSY of a partition whose further invalidate is free can read either way
  uint32_t status_free() const {
    uint32_t mask = 0;
    for (uint8_t part = 0; part < 4; ++part) {
      if (walk_free[part]) mask |= 1u << (8 + part);
    }
    return mask;
  }

  // A write refused only because of a free invalidate tells that the design
  // runs none, so the model drops it before taking the write
  bool write_free(uint32_t offset) const {
    if (offset == 0x02C) {
      return std::any_of(walk_free.begin(), walk_free.end(), [](bool free) { return free; });
    }
    if (offset >= 0x040 && offset < 0x080) return walk_free[(offset - 0x040) / 0x10];
    return false;
  }

  void drop_free_walks(uint32_t offset) {
    for (uint8_t part = 0; part < 4; ++part) {
      bool hit = offset == 0x02C || (offset >= 0x040 && offset < 0x080 && (offset - 0x040) / 0x10 == part);
      if (!hit || !walk_free[part]) continue;
      walk_free[part]    = false;
      walk[part]         = kWalkNone;
      invalidating[part] = false;
      write_bar[part]    = kNoCycle;
      fence_rows[part].clear();
      if (!fences[part].empty()) {
        fences[part].back().open = false;
        fences[part].back().end  = now;
      }
    }
  }

  // An error on a partition with a flush in force adds an invalidate after
  // it. An error during an invalidate of the partition, running or waiting,
  // may add one or none, so the model accepts both.
  void bus_error(uint8_t part, uint64_t cycle) {
    part &= 3u;
    mark_filter_change(1u << part, cycle);
    cfg.part_enable[part] = false;
    error[part] = true;
    see_cycle(cycle);
    open_fence(part, cycle);
    if (walk[part] == kWalkNone) {
      walk[part] = kWalkInvalidate;
    } else if (walk_free[part]) {
      walk_free[part] = false;
      invalidate_free[part] = true;
    } else if (walk[part] == kWalkInvalidate) {
      if (!invalidate_next[part]) invalidate_free[part] = true;
    } else {
      invalidate_next[part] = true;
    }
    start_invalidate(part, cycle + 2);
  }

  // ===========================================================================
  // Batch invariant
  // ===========================================================================
  Row current_row(uint8_t part, uint32_t index) const {
    auto it = rows.find(row_key(part, index));
    if (it != rows.end()) return it->second.latest();
    auto mem = dram.find(row_addr(part, index));
    return mem == dram.end() ? Row() : mem->second;
  }

  static bool holds(const Row& row, uint64_t line) {
    for (const RowEntry& e : row.entry) {
      if (e.conf != 0 && e.line == line) return true;
    }
    return false;
  }

  bool line_in_key_rows(uint8_t pc_idx, uint64_t line) const {
    if (pc_idx >= kPcSets * kPcWays) return false;
    line &= kLineMask;
    for (const auto& alloc : by_idx[pc_idx]) {
      const Alloc& a = *alloc;

      // Keys listed at some count from the entry's last batch on, because a
      // batch can pool below the current count
      int64_t since = std::max<int64_t>(a.last_batch, 0);
      for (int64_t index : a.keys) {
        if (index >= a.count || a.leave_count(index) <= since) continue;
        auto key = a.key_lines.find(index);
        if (key == a.key_lines.end()) continue;
        uint32_t ri = row_index(key->second, a.ns, cfg.part_size[a.part], a.xlat);
        if (holds(current_row(a.part, ri), line)) return true;
        for (const auto& merged : a.merged_rows) {
          if (merged.first == index && holds(merged.second, line)) return true;
        }
      }
    }
    return false;
  }

  // ===========================================================================
  // End of run
  // ===========================================================================
  Verdict finish() {
    Verdict mode = settle_change(true);
    if (!mode.ok) return mode;
    if (!early_flags.empty()) {
      now = std::max(now, early_flags.front().cycle + kClearReport + 1);
      Verdict flags = late_flags();
      if (!flags.ok) return flags;
    }
    if (!pending_access.empty()) {
      return note(Verdict::fail(format("seq %u: access never reported on obs_acc",
                                       pending_access.front().seq)));
    }
    if (!early_acc.empty()) {
      return note(Verdict::fail(format("seq %u: obs_acc record of an event never accepted",
                                       early_acc.front().seq)));
    }
    for (const auto& entry : rows) {
      if (!entry.second.pending.empty()) {
        const PendingTrain& t = entry.second.pending.front();
        return note(Verdict::fail(format("seq %u: training of row %u:0x%x never reported", t.seq,
                                         t.part, unsigned(entry.first & 0xFFFFFFFFu))));
      }
    }
    if (!predicts.empty()) {
      return note(Verdict::fail(format("seq %u: predict of entry %u never merged",
                                       predicts.front().seq, predicts.front().alloc->idx())));
    }
    for (auto& list : by_idx) {
      for (auto& alloc : list) {
        Alloc& a = *alloc;
        if (!a.merge_batches.empty()) {
          return note(Verdict::fail(format("seq %u: merge batch of entry %u never seen",
                                           a.merge_batches.front().seq, a.idx())));
        }
        int64_t saved_count = a.counter_count;
        unsigned saved_counter = a.counter;
        Trigger trigger;
        bool owed = a.live && next_trigger(a, a.count, &trigger);
        a.counter_count = saved_count;
        a.counter = saved_counter;
        if (owed) {
          return note(Verdict::fail(format("seq %u: trigger batch of entry %u never seen",
                                           trigger.seq, a.idx())));
        }
      }
    }
    advance_input(input_cycle + input.size() + 1);
    Verdict settled = settle(~uint64_t(0));
    if (!settled.ok) return settled;
    if (!queue.empty()) {
      return note(Verdict::fail(format("seq %u: line 0x%llx still queued at the end",
                                       queue.front().seq,
                                       static_cast<unsigned long long>(queue.front().line))));
    }
    return Verdict::pass();
  }

  // ===========================================================================
  // Translation class: MMU intake, share, degree and port
  // ===========================================================================
  struct MmuWait {
    MmuEvent ev;
    uint64_t cycle;                    // handshake cycle
  };

  struct CycleSeen {
    uint64_t cycle;
    bool     l2;
    unsigned skid;
    unsigned part_off;
    bool     sampled;
    unsigned degree;
    unsigned xlat_inflight;
  };

  struct XlatEnd {
    uint64_t cycle;                    // cycle the ending event took its number
    uint64_t useful;
    uint64_t unused;
    bool     sampled_before;
    bool     throttle;
    unsigned ceiling;
  };

  // Handshakes not yet judged on obs_mmu_o, by cycle
  std::deque<MmuWait> mmu_arrivals;
  std::deque<MmuWait> xskid;
  std::deque<CycleSeen> cycles_seen;
  uint64_t mmu_first = 0;              // first cycle seen since reset
  bool     mmu_started = false;
  MmuClass last_mmu = kMmuQueued;
  uint64_t mmu_pipeline = 0;           // entered and waiting for the PC table

  // CTRL.XLAT_EN changes with the cycle of the write, oldest first
  std::deque<std::pair<uint64_t, bool>> xlat_en_log;
  bool     xlat_en_base = false;

  // Epoch counts by class, open epoch
  std::array<ClassCounts, 2> class_open{};

  // Translation degree: value in force, the value before the last change
  // and the cycle until which either is accepted
  unsigned xdegree = 2;
  unsigned xdegree_old = 2;
  uint64_t xdegree_until = 0;
  std::deque<XlatEnd> xlat_ends;
  uint64_t method_write_cycle = 0;
  bool     method_written = false;

  // Translation prefetch port
  bool     xpf_presented = false;
  XlatPf   xpf_payload;
  std::deque<XlatPf> xlat_log;
  std::deque<std::pair<uint64_t, XlatPf>> xpf_taken;  // transfers awaiting record 5
  std::map<uint16_t, uint16_t> xlat_batch_ctx;       // seq of a translation batch to ctx

  bool xlat_en_at(uint64_t cycle) const {
    bool value = xlat_en_base;
    for (const auto& [written, on] : xlat_en_log) {
      if (written < cycle) value = on;
    }
    return value;
  }

  void note_xlat_en(bool on, uint64_t cycle) {
    xlat_en_log.push_back({cycle, on});
    while (xlat_en_log.size() > 16) {
      xlat_en_base = xlat_en_log.front().second;
      xlat_en_log.pop_front();
    }
  }

  const CycleSeen* seen_at(uint64_t cycle) const {
    for (const CycleSeen& c : cycles_seen) {
      if (c.cycle == cycle) return &c;
    }
    return nullptr;
  }

  Verdict mmu_event(const MmuEvent& ev, uint64_t cycle) {
    if (!mmu_arrivals.empty() && mmu_arrivals.back().cycle >= cycle) {
      return note(Verdict::fail(format("MMU handshakes at cycles %llu and %llu: one per cycle, in order",
                                       static_cast<unsigned long long>(mmu_arrivals.back().cycle),
                                       static_cast<unsigned long long>(cycle))));
    }
    mmu_arrivals.push_back({ev, cycle});
    ++pmu[kPmuXlatEvAccepted];
    return Verdict::pass();
  }

  // Second classification and numbering of an MMU event that entered the
  // pipeline in cycle, with obs_part_off_o of that cycle for rule 2
  Verdict mmu_enter(const MmuWait& wait, uint64_t cycle, uint16_t seq_seen, unsigned part_off) {
    const MmuEvent& ev = wait.ev;
    uint64_t number = accepted++;
    uint16_t seq = static_cast<uint16_t>(number & 0xFFFFu);
    uint8_t epoch = stamp();
    Verdict legal = late_flags();
    if (seq != seq_seen) {
      legal = note(Verdict::fail(format("cycle %llu: obs_mmu_o seq %u, model numbers the MMU event %u",
                                        static_cast<unsigned long long>(cycle), seq_seen, seq)));
    }

    ClassCounts& open = class_open[1];
    if (ev.type == kPrefetchHit) {
      ++open.useful;
      ++pmu[kPmuXlatPfUseful];
      if (ev.late) {
        ++open.late;
        ++pmu[kPmuXlatPfLate];
      }
    }
    if (ev.type == kUnused) ++open.unused;

    uint8_t part = ev.part & 3u;
    bool off = (part_off >> part) & 1u;
    int64_t since = static_cast<int64_t>(cycle) - filter_change[part];
    if (off != model_off(part) && since > kFilterSettle) {
      legal = note(Verdict::fail(format(
          "MMU seq %u: obs_part_off_o[%u] is %u at entry, model expects %u", seq, part, unsigned(off),
          unsigned(model_off(part)))));
    }

    MmuClass cls;
    if (ev.type == kUnused) {
      cls = kMmuFeedback;
      ++pmu[kPmuXlatEvFeedback];
    } else if (off) {
      cls = kMmuDisabled;
      ++pmu[kPmuXlatEvFiltDisabled];
    } else if (!ev.ns && !cfg.secure_train) {
      cls = kMmuSecure;
      ++pmu[kPmuXlatEvFiltSecure];
    } else {
      cls = kMmuAccess;
    }
    last_mmu = cls;

    if (cls == kMmuAccess) {
      Method method{cfg.hist,      cfg.sparsity, cfg.batch,           cfg.prune_limit,
                    cfg.thin_frac, cfg.rotate,   cfg.part_size[part], cfg.order_ctx,
                    method_serial};
      pending_access.push_back(PendingAccess{ev.as_event(), seq, epoch, access_number++, method});
      ++mmu_pipeline;
    }
    end_of_event(cycle);

    if (!early_acc.empty() && cls == kMmuAccess) {
      AccRecord record = early_acc.front();
      early_acc.pop_front();
      legal = pick(legal, on_acc(record));
    }
    Verdict mode = settle_change(false);
    return legal.ok ? mode : legal;
  }

  // Judges the MMU port of cycle, two cycles behind, from obs_mmu_o
  Verdict mmu_judge(uint64_t cycle, const MmuRecord& seen) {
    const CycleSeen* at = seen_at(cycle);
    if (at == nullptr) return Verdict::pass();
    bool free_cycle = !at->l2 && at->skid == 0;

    // Arrival of the cycle, first rules of section 4
    const MmuWait* arrival = nullptr;
    while (!mmu_arrivals.empty() && mmu_arrivals.front().cycle < cycle) {
      Verdict lost = note(Verdict::fail(format("MMU handshake of cycle %llu was reported too late",
                                               static_cast<unsigned long long>(mmu_arrivals.front().cycle))));
      mmu_arrivals.pop_front();
      return lost;
    }
    if (!mmu_arrivals.empty() && mmu_arrivals.front().cycle == cycle) arrival = &mmu_arrivals.front();

    bool filtered = false, queued = false, dropped_legal = false;
    if (arrival != nullptr) {
      if (arrival->ev.type == kReserved) {
        filtered = true;
        last_mmu = kMmuReserved;
      } else if (!xlat_en_at(cycle)) {
        filtered = true;
        last_mmu = kMmuOff;
      } else {
        queued = true;
      }
    }
    if (seen.filtered != filtered) {
      return note(Verdict::fail(format("cycle %llu: obs_mmu_o filtered is %u, model expects %u (%s)",
                                       static_cast<unsigned long long>(cycle + 2), unsigned(seen.filtered),
                                       unsigned(filtered),
                                       arrival == nullptr ? "no MMU handshake"
                                                          : arrival->ev.type == kReserved ? "reserved type"
                                                                                          : "CTRL.XLAT_EN")));
    }

    // Entry of the oldest waiting event in a free cycle, bypass included
    size_t waiting = xskid.size();
    bool leaves = free_cycle && (waiting > 0 || queued);
    if (queued && waiting >= kXlatSkidDepth && !leaves) dropped_legal = true;
    if (seen.dropped && !dropped_legal) {
      return note(Verdict::fail(format("cycle %llu: MMU event dropped with %zu of %u entries taken%s",
                                       static_cast<unsigned long long>(cycle), waiting, kXlatSkidDepth,
                                       leaves ? " and one leaving" : "")));
    }
    if (!seen.dropped && dropped_legal) {
      return note(Verdict::fail(format("cycle %llu: MMU event at a full translation skid buffer not dropped",
                                       static_cast<unsigned long long>(cycle))));
    }
    if (seen.entered != leaves) {
      return note(Verdict::fail(format(
          "cycle %llu: obs_mmu_o entered is %u, model expects %u (free %u, %zu waiting, arrival %u)",
          static_cast<unsigned long long>(cycle), unsigned(seen.entered), unsigned(leaves),
          unsigned(free_cycle), waiting, unsigned(queued))));
    }

    if (filtered) ++pmu[last_mmu == kMmuReserved ? kPmuXlatEvFiltReserved : kPmuXlatEvFiltOff];
    if (seen.dropped) {
      last_mmu = kMmuDropped;
      ++pmu[kPmuXlatEvDropFull];
    } else if (queued) {
      xskid.push_back(*arrival);
    }
    if (arrival != nullptr) mmu_arrivals.pop_front();

    Verdict result = Verdict::pass();
    if (leaves) {
      MmuWait oldest = xskid.front();
      xskid.pop_front();
      result = mmu_enter(oldest, cycle, seen.seq, at->part_off);
    }
    return result;
  }

  // Accepted MMU events equal the counted ones plus those in flight
  Verdict mmu_accounting(uint64_t cycle) {
    uint64_t counted = 0;
    for (unsigned n = kPmuXlatEvFiltReserved; n <= kPmuXlatEvTrained; ++n) counted += pmu[n];
    uint64_t in_flight = mmu_arrivals.size() + xskid.size() + mmu_pipeline;
    if (pmu[kPmuXlatEvAccepted] != counted + in_flight) {
      return note(Verdict::fail(format("cycle %llu: %llu MMU events accepted, %llu counted and %llu in flight",
                                       static_cast<unsigned long long>(cycle),
                                       static_cast<unsigned long long>(pmu[kPmuXlatEvAccepted]),
                                       static_cast<unsigned long long>(counted),
                                       static_cast<unsigned long long>(in_flight))));
    }
    if (xskid.size() + mmu_pipeline > kMmuInFlightMax) {
      return note(Verdict::fail(format("cycle %llu: %llu MMU events in flight, at most %u",
                                       static_cast<unsigned long long>(cycle),
                                       static_cast<unsigned long long>(xskid.size() + mmu_pipeline),
                                       kMmuInFlightMax)));
    }
    return Verdict::pass();
  }

  // Translation degree of section 7, judged kXlatDegreeLatency cycles
  // after the epoch end against obs_degree_o bits 5:3
  static constexpr uint64_t kXlatDegreeLatency = 6;
  static constexpr uint64_t kXlatWriteSettle   = 8;
  static constexpr uint64_t kXlatApplyDelay    = 4;

  void xlat_epoch_end(uint64_t cycle) {
    const ClassCounts& counts = class_open[1];
    xlat_ends.push_back({cycle, counts.useful, counts.unused, sampled_now(), cfg.throttle_en, cfg.degree});
    class_open = {};
  }

  bool sampled_now() const {
    return cycles_seen.empty() ? false : cycles_seen.back().sampled;
  }

  // The return to full mode is taken from the fall of obs_sampled_o, which
  // can come later than the epoch end that gave it. An end in full mode is
  // judged once a rise of obs_sampled_o could no longer follow it.
  Verdict xlat_degree_check(uint64_t cycle, unsigned shown, bool sampled_shown, bool sampled_before) {
    if (sampled_before && !sampled_shown) {
      xdegree_old = xdegree;
      xdegree = 1;
      xdegree_until = cycle + kXlatDegreeLatency;
    }

    // An end is applied kXlatApplyDelay cycles after its event took its
    // number, and obs_sampled_o shows the mode it gives one cycle later. An
    // end applied in sampled mode, or one that enters it, keeps the degree,
    // and a return was taken at the fall above.
    while (!xlat_ends.empty() && xlat_ends.front().cycle + kXlatDegreeLatency + 2 <= cycle) {
      XlatEnd end = xlat_ends.front();
      xlat_ends.pop_front();
      if (!end.throttle) continue;
      const CycleSeen* applied = seen_at(end.cycle + kXlatApplyDelay);
      const CycleSeen* after = seen_at(end.cycle + kXlatApplyDelay + 1);
      if (applied == nullptr || after == nullptr || applied->sampled || after->sampled) continue;
      unsigned next;
      uint64_t feedback = end.useful + end.unused;
      if (feedback > 0 && 8 * end.useful < cfg.acc_low * feedback) {
        next = std::max(1u, xdegree / 2);
      } else {
        next = std::min(std::max(xdegree * 2, 1u), std::max(end.ceiling, 1u));
      }
      if (next != xdegree) {
        xdegree_old = xdegree;
        xdegree = next;
        xdegree_until = end.cycle + kXlatDegreeLatency + 2;
      }
    }
    bool settling = cycle <= xdegree_until ||
                    (method_written && cycle <= method_write_cycle + kXlatWriteSettle);
    if (shown == xdegree || (settling && shown == xdegree_old)) return Verdict::pass();

    // An epoch end not yet judged may already show its value
    bool pending = false, pending_return = false;
    for (const XlatEnd& end : xlat_ends) {
      pending |= end.throttle && !end.sampled_before;
      pending_return |= end.throttle && end.sampled_before && sampled_shown;
    }
    if (pending && (shown == std::max(1u, xdegree / 2) ||
                    shown == std::min(xdegree * 2, std::max(cfg.degree, 1u)))) {
      return Verdict::pass();
    }
    if (pending_return && shown == 1) return Verdict::pass();
    if (settling && method_written && shown == std::max(1u, cfg.degree)) return Verdict::pass();
    return note(Verdict::fail(format("cycle %llu: translation degree %u on obs_degree_o, model expects %u",
                                     static_cast<unsigned long long>(cycle), shown, xdegree)));
  }

  void xlat_method_write(uint64_t cycle) {
    xdegree_old = xdegree;
    xdegree = std::max(1u, cfg.degree);
    method_write_cycle = cycle;
    method_written = true;
  }

  // Translation prefetch port: a presented payload holds until its transfer
  Verdict xlat_port(const CycleView& view) {
    if (view.in_reset) {
      xpf_presented = false;
      return Verdict::pass();
    }
    Verdict result = Verdict::pass();
    if (xpf_presented && (!view.mmu_pf_valid || view.mmu_pf != xpf_payload)) {
      result = note(Verdict::fail(format("cycle %llu: translation prefetch %010llx ctx %04x withdrawn or "
                                         "changed before its transfer",
                                         static_cast<unsigned long long>(view.cycle),
                                         static_cast<unsigned long long>(xpf_payload.vpn), xpf_payload.ctx)));
    }
    xpf_presented = view.mmu_pf_valid && !view.mmu_pf_ready;
    xpf_payload = view.mmu_pf;
    if (view.mmu_pf_valid && view.mmu_pf_ready) {
      xlat_log.push_back(view.mmu_pf);
      if (xlat_log.size() > Model::kBatchesKept) xlat_log.pop_front();
      xpf_taken.push_back({view.cycle, view.mmu_pf});
      ++class_open[1].issued;
      ++pmu[kPmuXlatPfIssued];
    }
    return result;
  }

  // ===========================================================================
  // Share ledger and metadata-prefetch lookups of translation lines
  // ===========================================================================
  // The block reports neither the cycle of a lookup nor whether it sent or
  // dropped the prefetch, so each lookup is given a window of cycles in which
  // its prefetch can be sent. A member whose window meets a cycle with the
  // share full may have been dropped and counted in XLAT_SHARE_SHED.
  static constexpr uint64_t kLookupSlack  = 4;
  static constexpr uint64_t kShareSettle  = 8;
  static constexpr size_t   kShareLogKept = 320;

  struct ShareCycle {
    uint64_t cycle;
    unsigned inflight;                 // at the start of the cycle
    unsigned pushes;                   // translation requests queued in it
  };

  struct XlatLookup {
    uint64_t issued;                   // cycle of the transfer
    uint64_t last;                     // last cycle its prefetch can be sent in
    uint64_t line;
    uint8_t  part;
    bool     ns;
    bool     member;                   // a member at some check in its window
  };

  std::deque<ShareCycle> share_log;
  std::deque<XlatLookup> xlookups;
  uint64_t mdpf_en_cycle = kNoCycle;   // last CTRL write that changed MDPF_EN
  XlatLookupCounts lookup_counts;
  uint64_t share_unjudged = 0;         // translation sheds of records without a cycle

  void share_seen(uint64_t cycle, unsigned inflight) {
    if (!share_log.empty() && share_log.back().cycle >= cycle) return;
    share_log.push_back({cycle, inflight, 0});
    while (share_log.size() > kShareLogKept) share_log.pop_front();
  }

  void share_pushed(uint64_t cycle, unsigned pushes) {
    for (auto it = share_log.rbegin(); it != share_log.rend(); ++it) {
      if (it->cycle == cycle) {
        it->pushes += pushes;
        return;
      }
      if (it->cycle < cycle) break;
    }
  }

  // A cycle missing from the ledger counts as full
  bool share_full_during(uint64_t first, uint64_t last) const {
    uint64_t expect = first;
    for (const ShareCycle& c : share_log) {
      if (c.cycle < first) continue;
      if (c.cycle > last) break;
      if (c.cycle != expect) return true;
      if (c.inflight + c.pushes >= kXlatShare) return true;
      ++expect;
    }
    return expect <= last;
  }

  // Transfer of a translation line, taken in cycle in full mode
  void xlat_lookup(const PfLine& l, uint64_t cycle) {
    bool enabled = cfg.mdpf_en || (mdpf_en_cycle != kNoCycle && now <= mdpf_en_cycle + kFilterSettle);
    int64_t since = static_cast<int64_t>(cycle) - filter_change[l.part];
    if (!build.mdpf || !enabled) return;
    if (model_off(l.part) && since > kFilterSettle) return;
    XlatLookup lookup{cycle, cycle + cfg.mdpf_wait + kLookupSlack, l.line, l.part, l.ns, false};
    lookup.member = filter.query(l.line, l.part, l.ns, true);
    ++lookup_counts.lookups;
    xlookups.push_back(lookup);
    if (trace) {
      std::fprintf(stderr, "model: translation lookup of 0x%llx row %u:0x%x%s\n",
                   static_cast<unsigned long long>(l.line), l.part,
                   row_index(l.line, l.ns, cfg.part_size[l.part], true), lookup.member ? " member" : "");
    }
  }

  // Queries the open lookups again and closes those whose window has passed
  void xlat_lookups_step(uint64_t cycle) {
    for (XlatLookup& lookup : xlookups) {
      if (!lookup.member && cycle <= lookup.last + 2) {
        lookup.member = filter.query(lookup.line, lookup.part, lookup.ns, true);
      }
    }
    while (!xlookups.empty() && xlookups.front().last + kShareSettle < cycle) {
      const XlatLookup& lookup = xlookups.front();
      if (lookup.member) ++lookup_counts.members;
      if (lookup.member && share_full_during(lookup.issued, lookup.last)) {
        ++lookup_counts.share_maybe;
        if (trace) {
          std::fprintf(stderr, "model: translation metadata prefetch of 0x%llx may be dropped by the share\n",
                       static_cast<unsigned long long>(lookup.line));
        }
      }
      xlookups.pop_front();
    }
  }

  // Lookups whose prefetch may have been dropped by the share, the open
  // ones included
  uint64_t share_drops_possible() const { return lookup_counts.share_maybe + xlookups.size() + share_unjudged; }

  Verdict on_cycle(const CycleView& view) {
    see_cycle(view.cycle);
    cycles_seen.push_back({view.cycle, view.l2_accepted, view.req.skid_count, view.part_off, view.sampled,
                           (view.degree >> 3) & 7u, view.req.xlat_inflight});
    while (cycles_seen.size() > 16) cycles_seen.pop_front();
    if (!mmu_started) {
      mmu_started = true;
      mmu_first = view.cycle;
    }

    Verdict result = Verdict::pass();
    if (view.in_reset) return xlat_port(view);

    if (view.req.xlat_inflight > kXlatShare) {
      result = pick(result, note(Verdict::fail(format("cycle %llu: %u translation requests in flight, at most %u",
                                                      static_cast<unsigned long long>(view.cycle),
                                                      view.req.xlat_inflight, kXlatShare))));
    }
    if (view.cycle > 0) share_seen(view.cycle - 1, view.req.xlat_inflight);
    xlat_lookups_step(view.cycle);

    if (view.cycle >= mmu_first + 2) {
      result = pick(result, mmu_judge(view.cycle - 2, view.mmu));
    } else if (view.mmu.filtered || view.mmu.dropped || view.mmu.entered) {
      result = pick(result, note(Verdict::fail(format("cycle %llu: obs_mmu_o record without an MMU cycle before it",
                                                      static_cast<unsigned long long>(view.cycle)))));
    }
    result = pick(result, mmu_accounting(view.cycle));
    bool sampled_before = cycles_seen.size() > 1 && cycles_seen[cycles_seen.size() - 2].sampled;
    result = pick(result, xlat_degree_check(view.cycle, (view.degree >> 3) & 7u, view.sampled, sampled_before));
    result = pick(result, xlat_port(view));
    if (!xpf_taken.empty() && xpf_taken.front().first + 2 <= view.cycle) {
      result = pick(result, note(Verdict::fail(format(
          "cycle %llu: translation prefetch %010llx taken on mmu_pf_o without a record 5 in the next cycle",
          static_cast<unsigned long long>(xpf_taken.front().first),
          static_cast<unsigned long long>(xpf_taken.front().second.vpn)))));
      xpf_taken.pop_front();
    }
    return result;
  }

  void xlat_reset() {
    mmu_arrivals.clear();
    xskid.clear();
    cycles_seen.clear();
    mmu_started = false;
    mmu_pipeline = 0;
    last_mmu = kMmuQueued;
    xlat_en_log.clear();
    xlat_en_base = false;
    class_open = {};
    xdegree = cfg.degree;
    xdegree_old = cfg.degree;
    xdegree_until = 0;
    xlat_ends.clear();
    method_written = false;
    share_log.clear();
    xlookups.clear();
    lookup_counts = XlatLookupCounts();
    share_unjudged = 0;
    mdpf_en_cycle = kNoCycle;
    xpf_presented = false;
    xlat_log.clear();
    xpf_taken.clear();
    xlat_batch_ctx.clear();
  }

  void reset() {
    Build keep_build = build;
    bool keep_trace = trace;
    std::map<uint64_t, Row> keep_dram;
    keep_dram.swap(dram);

    build = keep_build;
    cfg = Config();
    trace = keep_trace;
    accepted = 0;
    epoch_events = 0;
    completed_epochs = 0;
    last_class = kClassAccess;
    sampled = false;
    stamp_due = false;
    stamp_periods = 1;
    period_predict = false;
    earlier_predict = false;
    requests_out.clear();
    degree = cfg.degree;
    degree_log.clear();
    sets = {};
    alloc_serial = 0;
    for (auto& list : by_idx) list.clear();
    recorded_serial.fill(0);
    filter.clear();
    predicts.clear();
    rows.clear();
    train_index.clear();
    now = 0;
    input.clear();
    input_cycle = 0;
    handled.clear();
    queue.clear();
    xqueue.clear();
    for (auto& set : recent) set.clear();
    batch_log.clear();
    spans.clear();
    end_exact = true;
    entry_head_open = false;
    for (auto& list : fences) list.clear();
    walk = {};
    error = {};
    filter_change.fill(kNoChange);
    clears.clear();
    early_flags.clear();
    flag_seen = false;
    unflagged_seen = false;
    pmu.fill(0);
    merges = MergeCounts();
    trainings_behind_other_class = {};
    pending_access.clear();
    early_acc.clear();
    access_number = 0;
    method_log.clear();
    epoch_stats.clear();
    epoch_stats[0].min_degree = degree;
    acc_sampled = false;
    used_end = -1;
    first_low = 0;
    acc_cycle = kNoCycle;
    epochs_lost = 0;
    change = ModeChange();
    invalidating = {};
    invalidate_next = {};
    invalidate_free = {};
    walk_free       = {};
    clean.fill(true);
    write_bar.fill(kNoCycle);
    for (auto& rows_of : fence_rows) rows_of.clear();
    wb_exact = true;
    xlat_reset();
    dram.swap(keep_dram);
  }
};

// =============================================================================
// Public interface
// =============================================================================
Model::Model(const Build& build) : impl_(new Impl) {
  impl_->build = build;
  impl_->reset();
}

Model::~Model() = default;

void Model::reset() { impl_->reset(); }

const Build& Model::build() const { return impl_->build; }
const Config& Model::config() const { return impl_->cfg; }

bool Model::write_reg(uint32_t offset, uint32_t value, uint64_t cycle) {
  return impl_->write_reg(offset, value, cycle);
}

void Model::set_config(const Config& config) {
  impl_->cfg = config;
  impl_->use_degree(config.degree);
  impl_->xdegree = impl_->xdegree_old = config.degree;
  impl_->xlat_en_base = config.xlat_en;
  impl_->xlat_en_log.clear();
}

Verdict Model::event(const Event& ev, bool dropped, bool sampled, int part_off, uint64_t cycle) {
  return impl_->event(ev, dropped, sampled, part_off, cycle);
}

EventClass Model::last_class() const { return impl_->last_class; }

Verdict Model::mmu_event(const MmuEvent& ev, uint64_t cycle) { return impl_->mmu_event(ev, cycle); }
Verdict Model::on_cycle(const CycleView& view) { return impl_->on_cycle(view); }
MmuClass Model::last_mmu_class() const { return impl_->last_mmu; }
unsigned Model::xlat_degree() const { return impl_->xdegree; }

ClassCounts Model::class_counts(unsigned cls) const { return impl_->class_open[cls & 1u]; }

size_t Model::mmu_in_flight() const {
  return impl_->mmu_arrivals.size() + impl_->xskid.size() + impl_->mmu_pipeline;
}

const std::deque<XlatPf>& Model::xlat_issued() const { return impl_->xlat_log; }

void Model::set_sampled(bool sampled, uint64_t cycle) { impl_->set_sampled(sampled, cycle); }
void Model::set_degree(unsigned degree, uint64_t cycle) { impl_->degree_seen(degree, cycle); }

Verdict Model::on_acc(const AccRecord& record) { return impl_->on_acc(record); }
Verdict Model::on_upd(const UpdRecord& record) { return impl_->on_upd(record); }
Verdict Model::on_merge(const MergeRecord& record) { return impl_->on_merge(record); }

Verdict Model::on_batch(const BatchRecord& record, std::vector<uint64_t>* expected) {
  return impl_->on_batch(record, expected);
}

Verdict Model::on_pf(const PfRecord& record) { return impl_->on_pf(record); }

Verdict Model::on_row_write(uint64_t addr, const Row& data, bool applied, uint64_t aw_cycle) {
  return impl_->on_row_write(addr, data, applied, aw_cycle);
}

void Model::dram_write(uint64_t addr, const Row& data) { impl_->dram[addr] = data; }

Row Model::dram_read(uint64_t addr) const {
  auto it = impl_->dram.find(addr);
  return it == impl_->dram.end() ? Row() : it->second;
}

bool Model::decode_row_addr(uint64_t addr, uint8_t* part, uint32_t* row) const {
  return impl_->decode(addr, part, row);
}

Verdict Model::walk_done(uint8_t part, uint64_t cycle) { return impl_->walk_done(part, cycle); }
void Model::bus_error(uint8_t part, uint64_t cycle) { impl_->bus_error(part, cycle); }
uint32_t Model::status() const { return impl_->status(); }
uint32_t Model::status_free() const { return impl_->status_free(); }
bool Model::write_free(uint32_t offset) const { return impl_->write_free(offset); }
void Model::drop_free_walks(uint32_t offset) { impl_->drop_free_walks(offset); }

Verdict Model::finish() { return impl_->finish(); }

const std::string& Model::divergence() const { return impl_->first_divergence; }

const MergeCounts& Model::merge_counts() const { return impl_->merges; }

std::array<uint64_t, 4> Model::trainings_behind_other_class() const { return impl_->trainings_behind_other_class; }

bool Model::pmu_known(unsigned n) const {
  if (n == kPmuWbDiscard) {
    const Impl& m = *impl_;
    return m.wb_exact &&
           std::none_of(m.invalidating.begin(), m.invalidating.end(), [](bool busy) { return busy; });
  }
  if (n >= kPmuXlatEvAccepted) return n <= kPmuXlatShareShed;
  return n <= kPmuPcAlloc || (n >= kPmuUpdChanged && n <= kPmuPfIssued) ||
         (n >= kPmuPfUseful && n <= kPmuShedTrain) || n == kPmuShedTrainNew || n == kPmuShedBatch;
}

uint32_t Model::pmu_slack(unsigned n) const {
  return n == kPmuXlatShareShed ? static_cast<uint32_t>(impl_->share_drops_possible()) : 0;
}

XlatLookupCounts Model::xlat_lookups() const { return impl_->lookup_counts; }

bool Model::wb_discard_settled(uint32_t* count) const {
  const Impl& m = *impl_;
  *count = static_cast<uint32_t>(m.pmu[kPmuWbDiscard]);
  if (!m.wb_exact) return false;
  for (uint8_t part = 0; part < 4; ++part) {
    if (m.invalidating[part] && (!m.walk_free[part] || dirty_rows(part) != 0)) return false;
  }
  return true;
}

uint32_t Model::pmu(unsigned n) const {
  if (n >= kPmuCounters || !pmu_known(n)) return 0;
  if (n == kPmuXlatShareShed) return static_cast<uint32_t>(impl_->pmu[n] + impl_->share_drops_possible());
  return static_cast<uint32_t>(impl_->pmu[n]);
}

Row Model::row(uint8_t part, uint32_t index) const { return impl_->current_row(part, index); }

bool Model::line_in_key_rows(uint8_t pc_idx, uint64_t line) const {
  return impl_->line_in_key_rows(pc_idx, line);
}

size_t Model::trainings_pending() const {
  size_t count = 0;
  for (const auto& entry : impl_->rows) count += entry.second.pending.size();
  return count;
}

size_t Model::dirty_rows(uint8_t part) const {
  size_t count = 0;
  for (const auto& entry : impl_->rows) {
    if ((entry.first >> 32) == (part & 3u) && entry.second.dirty) count++;
  }
  return count;
}

uint64_t Model::accepted() const { return impl_->accepted; }
uint8_t Model::stamped_epoch() const { return impl_->stamp(); }

bool Model::next_requests(AccRequests* requests) {
  if (impl_->requests_out.empty()) return false;
  *requests = impl_->requests_out.front();
  impl_->requests_out.pop_front();
  return true;
}

bool Model::filter_member(uint64_t line, uint8_t part, bool ns) const {
  return impl_->filter.query(line, part, ns);
}

void Model::set_trace(bool on) { impl_->trace = on; }

const std::deque<BatchIssues>& Model::batch_issues() const { return impl_->batch_log; }

bool Model::access_settled(uint16_t seq) { return impl_->access_settled(seq); }

// =============================================================================
// Prefetch credits
// =============================================================================

void CreditLedger::reset() { *this = CreditLedger(); }

void CreditLedger::write_issue(uint32_t value) { written_ = std::min(std::max(value & 0x1Fu, 1u), 31u); }

// A pulse returns a prefetch outstanding at the start of its cycle, so a
// pulse that meets a transfer with none outstanding returns nothing.
Verdict CreditLedger::step(uint64_t cycle, bool valid, bool ready, bool pulse) {
  withdraws_ = false;
  if (written_) {
    withdraws_ = written_ != credits_ && outstanding_ >= written_;
    credits_ = written_;
    written_ = 0;
  }

  unsigned start = outstanding_;
  Verdict verdict = Verdict::pass();
  if (start >= credits_) ++withheld_;
  if (valid && start >= credits_) {
    verdict = Verdict::fail(format("cycle %llu: pf_valid_o high with %u prefetches outstanding, CREDITS %u",
                                   static_cast<unsigned long long>(cycle), start, credits_));
  }

  if (valid && ready) ++outstanding_;
  if (pulse) {
    if (start) --outstanding_;
    else ++ignored_;
  }
  most_ = std::max(most_, outstanding_);
  return verdict;
}

}  // namespace wry
