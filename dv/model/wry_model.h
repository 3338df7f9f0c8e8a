// =============================================================================
// wry_model.h : transaction-level reference model of Wryneck-PF
// =============================================================================

#ifndef WRY_MODEL_H
#define WRY_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

namespace wry {

// =============================================================================
// Sizes
// =============================================================================
constexpr unsigned kLineBits      = 38;
constexpr unsigned kRowEntries    = 11;
constexpr unsigned kConfMax       = 7;
constexpr unsigned kPcSets        = 16;
constexpr unsigned kPcWays        = 4;
constexpr unsigned kKeySlots      = 8;
constexpr unsigned kStreamCands   = 24;
constexpr unsigned kSumConfMax    = 63;
constexpr unsigned kContextMax    = 15;
constexpr unsigned kMaxPick       = 16;
constexpr unsigned kQueueDepth    = 16;
constexpr unsigned kInputDepth    = 32;
constexpr unsigned kRecentDepth   = 64;
constexpr unsigned kFilterWords   = 512;
constexpr unsigned kSkidDepth     = 16;
constexpr unsigned kPmuCounters   = 80;
constexpr unsigned kInFlightMax   = 24;
constexpr unsigned kXlatSkidDepth = 8;
constexpr unsigned kXlatShare     = 4;
constexpr unsigned kXlatQueueDepth = 8;
constexpr unsigned kMmuInFlightMax = 16;
constexpr int64_t  kFilterSettle  = 8;
constexpr uint64_t kClearAfterWalk   = 1;
constexpr uint64_t kClearAfterEnable = 2;
constexpr uint64_t kClearReport      = 4;

constexpr uint64_t kLineMask = (uint64_t(1) << kLineBits) - 1;

// =============================================================================
// L2 event as seen on ev_i
// =============================================================================
enum EventType : uint8_t { kDemandMiss = 0, kPrefetchHit = 1, kUnused = 2, kReserved = 3 };

struct Event {
  uint8_t  type    = kDemandMiss;
  bool     late    = false;
  uint64_t line    = 0;
  uint16_t pc_hash = 0;
  uint8_t  part    = 0;
  bool     ns      = true;

  bool     xlat    = false;            // translation class, line is the VPN and pc_hash the ctx

  // Decode the packed wry_l2_event_t (60 bits, ns in bit 0)
  static Event from_bits(uint64_t bits);
};

// =============================================================================
// MMU port
// =============================================================================
// wry_mmu_event_t has the layout of wry_l2_event_t
struct MmuEvent {
  uint8_t  type = kDemandMiss;
  bool     late = false;
  uint64_t vpn  = 0;
  uint16_t ctx  = 0;
  uint8_t  part = 0;
  bool     ns   = true;

  static MmuEvent from_bits(uint64_t bits);
  Event as_event() const;
};

// Translation prefetch on mmu_pf_o, wry_xpf_t (57 bits)
struct XlatPf {
  uint64_t vpn  = 0;
  uint16_t ctx  = 0;
  uint8_t  part = 0;
  bool     ns   = true;

  static XlatPf from_bits(uint64_t bits);
  uint64_t bits() const;
  bool operator==(const XlatPf& other) const { return bits() == other.bits(); }
  bool operator!=(const XlatPf& other) const { return bits() != other.bits(); }
};

// obs_mmu_o, wry_obs_mmu_t (19 bits)
struct MmuRecord {
  bool     filtered = false;           // event accepted two cycles earlier, rule 1 or 2 at handshake
  bool     dropped  = false;           // event accepted two cycles earlier, full skid buffer
  bool     entered  = false;           // an MMU event entered the pipeline two cycles earlier
  uint16_t seq      = 0;

  static MmuRecord from_bits(uint64_t bits);
};

// Fields of obs_req_o (21 bits) that the model reads, all at the start of the cycle
struct ReqView {
  unsigned count         = 0;          // data request queue, bits 6:3
  unsigned xlat_inflight = 0;          // bits 15:13
  unsigned skid_count    = 0;          // L2 skid buffer, bits 20:16

  static ReqView from_bits(uint64_t bits);
};

// Ports and observations of one clock cycle that the translation checks need
struct CycleView {
  uint64_t  cycle        = 0;
  bool      l2_accepted  = false;      // ev_valid_i && ev_ready_o in this cycle
  ReqView   req;
  MmuRecord mmu;
  unsigned  part_off     = 0;          // obs_part_off_o
  unsigned  degree       = 0;          // obs_degree_o, 6 bits
  bool      sampled      = false;      // obs_sampled_o
  bool      mmu_pf_valid = false;
  bool      mmu_pf_ready = false;
  XlatPf    mmu_pf;
  bool      in_reset     = false;
};

// Classification of an MMU event, at its handshake and at pipeline entry
enum MmuClass : uint8_t {
  kMmuReserved = 0,
  kMmuOff,
  kMmuDropped,
  kMmuQueued,
  kMmuFeedback,
  kMmuDisabled,
  kMmuSecure,
  kMmuAccess
};

// Epoch counts of one class (datasheet section 5.1 with the translation
// class of the throttle)
struct ClassCounts {
  uint64_t issued    = 0;
  uint64_t useful    = 0;
  uint64_t late      = 0;
  uint64_t unused    = 0;
  uint64_t trainings = 0;
  uint64_t matches   = 0;
};

// Classification of an accepted event, interface section 3
enum EventClass : uint8_t {
  kClassReserved = 0,
  kClassFeedback,
  kClassDisabled,
  kClassSecure,
  kClassDropped,
  kClassAccess
};

// =============================================================================
// Metadata row
// =============================================================================
struct RowEntry {
  uint64_t line = 0;
  uint8_t  pos  = 0;                   // stored field, position minus one
  uint8_t  conf = 0;                   // 0 marks an empty entry

  bool operator==(const RowEntry& other) const {
    return line == other.line && pos == other.pos && conf == other.conf;
  }
};

struct Row {
  std::array<RowEntry, kRowEntries> entry{};
  uint32_t key_tag = 0;
  uint8_t  epoch   = 0;

  // Reserved bits are ignored, as on read
  bool operator==(const Row& other) const;
  bool operator!=(const Row& other) const { return !(*this == other); }
  bool has_entries() const;

  // 16 words of 32 bits, word 0 holds row bits 31:0 (Verilator VlWide order)
  static Row from_words(const uint32_t* words);
  void to_words(uint32_t* words) const;

  // 64 bytes, little endian as on the AXI port
  static Row from_bytes(const uint8_t* bytes);
  void to_bytes(uint8_t* bytes) const;

  std::string str() const;
};

// =============================================================================
// Hashes of interface section 4.1, bit exact
// =============================================================================
// Hashes with the class c of the translation specification, section 3. With
// xlat false each one is the data hash.
uint32_t row_hash(uint64_t line, bool ns, bool xlat = false);
uint32_t row_index(uint64_t line, bool ns, unsigned size, bool xlat = false);
uint32_t key_tag(uint64_t line, bool ns, bool xlat = false);

struct FilterHash {
  uint32_t word = 0;
  std::array<uint8_t, 3> bitpos{};
};
FilterHash filter_hash(uint64_t line, uint8_t part, bool ns, bool xlat = false);

// Sample class of sampled mode, 0 is the sampled class
uint32_t sample_class(uint64_t line);
bool in_sample_class(uint64_t line);

uint32_t pc_set(uint16_t pc_hash);
uint32_t pc_tag(uint16_t pc_hash, uint8_t part, bool ns, bool xlat = false);

// Row decayed by (stamp - row.epoch) mod 16 halvings
Row decay_row(const Row& row, uint8_t stamp, bool decay_enabled);

// =============================================================================
// Build features (interface 1.2) and run-time configuration (section 8)
// =============================================================================
struct Build {
  bool mdpf  = true;
  bool thin  = true;
  bool decay = true;
  bool probe = true;
  bool vote  = true;

  // "full", "no_mdpf", "no_thin", "no_decay", "no_probe" or "no_vote"
  static Build from_name(const std::string& name);
  uint32_t reg() const;                // value of the BUILD register
};

// Every field defaults to its register reset value
struct Config {
  // CTRL
  bool     enable       = false;
  bool     xlat_en      = false;
  bool     secure_train = false;
  bool     order_ctx    = false;
  bool     mdpf_en      = true;
  bool     probe_en     = true;
  bool     throttle_en  = true;

  // METHOD
  unsigned hist         = 4;
  unsigned sparsity     = 4;
  unsigned batch        = 2;
  unsigned degree       = 2;
  unsigned thin_frac    = 2;
  unsigned prune_limit  = 4;

  unsigned rotate       = 0x2000;      // FILTER.ROTATE
  unsigned epoch_len    = 0x4000;      // EPOCH_LEN
  unsigned decay_shift  = 6;           // DECAY.SHIFT

  // ISSUE
  unsigned credits      = 16;
  unsigned stale_limit  = 64;
  unsigned mdpf_wait    = 16;

  // THROTTLE
  unsigned acc_low      = 2;
  unsigned match_low    = 1;
  unsigned match_high   = 3;

  // PART_BASE and PART_CFG
  std::array<uint64_t, 4> part_base{};     // byte address, 64-byte aligned
  std::array<unsigned, 4> part_size{{18, 18, 18, 18}};
  std::array<bool, 4>     part_enable{};

  // Mode rule of release 1.0, in which an epoch of low accuracy at data
  // degree 1 is low without a training. The block no longer has it, and
  // only the self-test sets it to reach sampled mode quickly.
  bool     low_without_training = false;
};

// =============================================================================
// Observation records (interface section 7), decoded from wry_pkg layouts
// =============================================================================
enum MergeOutcome : uint8_t { kMergeDone = 0, kMergeStale = 1, kMergeTagMiss = 2, kMergeSampled = 3 };
enum UpdOutcome   : uint8_t { kUpdWritten = 0, kUpdUnchanged = 1, kUpdDiscarded = 2, kUpdFenced = 3 };
enum PfOutcome    : uint8_t {
  kPfIssued = 0, kPfRecent = 1, kPfQueueFull = 2, kPfProbeHit = 3, kPfStale = 4, kPfFlushed = 5
};

struct MergeRecord {
  uint8_t  idx     = 0;                // PC entry index, {set, way}
  uint16_t seq     = 0;                // seq of the key access
  uint8_t  age     = 0;
  bool     hit     = false;
  uint8_t  outcome = kMergeDone;
  bool     xlat    = false;

  static MergeRecord from_bits(uint64_t bits);       // wry_obs_merge_t
};

struct BatchRecord {
  uint8_t  idx         = 0;
  uint8_t  acc         = 0;            // access count A at pooling, mod 256
  uint16_t seq         = 0;
  uint8_t  part        = 0;
  bool     ns          = true;
  bool     after_merge = false;
  unsigned count       = 0;            // line count as reported, up to 31
  std::vector<uint64_t> lines;         // first line of the batch first
  unsigned lost        = 0;            // obs_pfdrop_count_o in the batch's cycle
  uint64_t cycle       = 0;            // harness cycle the record appeared
  bool     xlat        = false;

  static BatchRecord from_words(const uint32_t* words);  // wry_obs_batch_t, 648 bits
};

struct PfRecord {
  uint64_t line    = 0;
  uint8_t  part    = 0;
  bool     ns      = true;
  uint16_t seq     = 0;                // seq of the batch
  uint8_t  outcome = kPfIssued;
  uint64_t cycle   = 0;                // harness cycle the record appeared
  int      index   = -1;               // record number in obs_pf_o, -1 when unknown
  bool     xlat    = false;            // obs_pf_o bit 366 + index

  static PfRecord from_bits(uint64_t bits);           // wry_obs_pf_rec_t
};

struct AccRecord {
  uint8_t  idx          = 0;           // PC entry index, {set, way}
  uint16_t seq          = 0;
  bool     filter_clear = false;       // first access decided after a filter clear
  bool     sampled      = false;       // mode the access was processed in
  bool     shed_batch   = false;       // its batch trigger was shed
  bool     shed_predict = false;
  bool     shed_train   = false;
  uint64_t cycle        = ~uint64_t(0);  // harness cycle the record appeared, all ones when unknown
  bool     xlat         = false;

  static AccRecord from_bits(uint64_t bits);          // wry_obs_acc_t, 28 bits
};

// One batch record and the prefetches the model paired with it. The trigger
// batch and the merge batch of an access both carry the access's seq.
struct BatchIssues {
  uint16_t seq         = 0;
  bool     after_merge = false;
  uint64_t cycle       = 0;              // harness cycle the record appeared
  unsigned lines       = 0;              // lost lines included
  unsigned lost        = 0;
  unsigned issued      = 0;
  uint64_t first_issue = ~uint64_t(0);   // cycle of the first issue handshake
};

// Requests of one processed access, for the request queue check of the
// harness. A predict with entries free may be shed only while a predict of an
// earlier period of full mode can still be outstanding (interface 5.2).
struct AccRequests {
  uint16_t seq            = 0;
  bool     predict        = false;
  bool     train          = false;
  bool     new_key        = false;
  bool     stamp_possible = false;
  bool     trigger        = false;     // a batch trigger in full mode
  bool     trigger_known  = true;      // no BATCH written in flight leaves it open
  bool     xlat           = false;     // requests go to the translation request queue
  bool     share_shed     = false;     // a shed request was shed by the translation share
};

// Metadata-prefetch lookups of translation lines taken in full mode, and how
// many of their prefetches the translation share may have dropped
struct XlatLookupCounts {
  uint64_t lookups     = 0;
  uint64_t members     = 0;              // a filter member within its window
  uint64_t share_maybe = 0;              // a member whose window met a full share
};

// How the model judged the obs_merge records so far. A row merged into a
// later key of its line at a congruent index is an alias merge, and a stale
// row of an entry that was not reallocated is either without a listed key of
// its line at a congruent index or finds that key's slot taken.
struct MergeCounts {
  uint64_t merged       = 0;
  uint64_t alias_merged = 0;
  uint64_t stale_moved  = 0;             // entry reallocated since the predict
  uint64_t stale_gone   = 0;             // no congruent key of the line listed
  uint64_t stale_taken  = 0;             // the congruent key's slot was taken
  uint64_t tag_miss     = 0;
};

struct UpdRecord {
  uint16_t seq     = 0;
  uint8_t  part    = 0;
  uint8_t  outcome = kUpdWritten;
  bool     xlat    = false;

  static UpdRecord from_bits(uint64_t bits);          // wry_obs_upd_t
};

// Result of one check. ok is false on the first mismatch it found, and what
// says what was expected, what was seen and the seq concerned.
struct Verdict {
  bool        ok = true;
  std::string what;

  static Verdict pass() { return Verdict(); }
  static Verdict fail(const std::string& text) { return Verdict{false, text}; }
};

// =============================================================================
// Pure pieces of the method, exposed for the self-test
// =============================================================================
struct TrainInput {
  uint32_t key_tag = 0;
  bool     new_key = false;
  uint8_t  epoch   = 0;
  std::vector<uint64_t> succ;          // s[1..H], succ[0] is position 1
};

struct TrainResult {
  Row     row;                         // row after the training (equal to stored when not written)
  uint8_t outcome     = kUpdWritten;
  bool    match       = false;
  bool    thinned     = false;
  bool    pruned      = false;
  bool    ins_dropped = false;
};

TrainResult train_row(const Row& stored, const TrainInput& in, unsigned prune_limit,
                      unsigned thin_frac, const Build& build);

struct Candidate {
  uint64_t line = 0;
  int64_t  due  = 0;                   // current position is due minus the access count
  unsigned conf = 0;
  unsigned ctx  = 0;
};

// The vector index of a candidate is its slot, and ties in the active
// ordering go to the earlier slot (interface 4.7 and 4.8).

// Merge a decayed row of a key at age into the stream at access count count,
// leaving the stream uncut and in slot order, new candidates last
void merge_row(std::vector<Candidate>& stream, const Row& row, int64_t count, int64_t age,
               unsigned hist, bool vote);

// Store a merged stream in the active ordering and keep its 24 first
void cut_stream(std::vector<Candidate>& stream, int64_t count, bool order_ctx);

// Pool positions 1..batch, combine duplicates, order, keep batch x degree lines
std::vector<uint64_t> select_batch(const std::vector<Candidate>& stream, int64_t count,
                                   unsigned batch, unsigned degree, bool order_ctx);

// Tree pseudo-LRU of one PC set (interface 4.2)
struct PcPlru {
  bool b0 = false, b1 = false, b2 = false;
  unsigned victim() const;
  void touch(unsigned way);
};

// Two-bank key filter with word-valid flags (interface 4.3)
class KeyFilter {
 public:
  KeyFilter();
  bool query(uint64_t line, uint8_t part, bool ns, bool xlat = false) const;
  void insert(uint64_t line, uint8_t part, bool ns, unsigned rotate, bool xlat = false);
  void clear();
  unsigned active() const { return active_; }
  unsigned count() const { return count_; }

 private:
  std::array<std::array<uint64_t, kFilterWords>, 2> word_{};
  std::array<std::array<bool, kFilterWords>, 2>     valid_{};
  unsigned active_ = 0;
  unsigned count_  = 0;
};

// =============================================================================
// Prefetch credits
// =============================================================================
// Stepped once a cycle out of reset with the prefetch port of that cycle. A
// CREDITS value written in an access cycle is taken at the next step.
class CreditLedger {
 public:
  void reset();
  void write_issue(uint32_t value);
  Verdict step(uint64_t cycle, bool valid, bool ready, bool pulse);

  unsigned credits() const { return credits_; }
  unsigned outstanding() const { return outstanding_; }
  unsigned most_outstanding() const { return most_; }

  // The step just taken is the first of a new CREDITS value that leaves no
  // credit, so an offer held into it is withdrawn
  bool withdraws() const { return withdraws_; }

  uint64_t withheld() const { return withheld_; }
  uint64_t ignored_pulses() const { return ignored_; }

 private:
  unsigned credits_     = 16;
  unsigned written_     = 0;
  unsigned outstanding_ = 0;
  unsigned most_        = 0;
  bool     withdraws_   = false;
  uint64_t withheld_    = 0;
  uint64_t ignored_     = 0;
};

// =============================================================================
// Lockstep model
// =============================================================================
//
// Call order within one clock cycle, as the harness sees the ports:
//   1. event() for each event accepted two cycles earlier, in acceptance order,
//      with the drop flag taken from obs_drop_o;
//   2. on_acc() for the obs_acc record of the cycle;
//   3. the other observation records (on_upd, on_merge, on_batch, on_pf);
//   4. set_sampled() and set_degree() when obs_sampled_o or obs_degree_o changed;
//   4a. on_cycle() with the ports of the cycle, and mmu_event() for an MMU
//      handshake of the cycle;
//   5. register writes, commands, walk completion, bus errors and AXI writes.
// event() classifies an event and queues an access. The access is processed
// by on_acc(), in the mode and with the shed requests of its record. Every
// check returns a Verdict. The first failing Verdict is also kept and
// returned by divergence().
class Model {
 public:
  static constexpr uint64_t kNoCycle = ~uint64_t(0);

  explicit Model(const Build& build = Build());
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  // Reset of the block: registers, PC table, filter, streams, queue and
  // counters return to reset values. Rows return to the DRAM image, because
  // rows cached and not yet written back are lost.
  void reset();

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  const Build&  build() const;
  const Config& config() const;

  // Mirror an APB write. Fields are clamped to their legal range as the
  // registers do. Returns false when the write is expected to be refused
  // (pslverr), in which case nothing changes. CMD starts a command. cycle
  // is the harness cycle of the write, used to time the rule 3 filter.
  bool write_reg(uint32_t offset, uint32_t value, uint64_t cycle = 0);

  // Set a whole configuration directly, as for a test that programs the
  // registers before the first event. Does not clear the filter.
  void set_config(const Config& config);

  // ---------------------------------------------------------------------------
  // Events and mode
  // ---------------------------------------------------------------------------
  // One accepted event. dropped is true when obs_drop_o reported it.
  // sampled is obs_sampled_o in its acceptance cycle and no longer changes
  // the class, because sampled mode filters no event. part_off is
  // obs_part_off_o in the handshake cycle, or -1 to use the model's own view
  // for rule 3. Returns a failing Verdict when the drop flag is impossible (a
  // drop of an event the model filters), when part_off disagrees with the
  // model more than kFilterSettle cycles after the last CTRL, CMD or PART_CFG
  // write or bus error of the partition, when more than kInFlightMax
  // accesses wait for their obs_acc record, or when a mode change seen on
  // an obs_acc record without a cycle found no epoch end within the next
  // two events. A record with a cycle is judged at once (on_acc).
  Verdict event(const Event& ev, bool dropped, bool sampled, int part_off = -1,
                uint64_t cycle = 0);

  // Class the model gave to the last event
  EventClass last_class() const;

  // The PC table processed the oldest queued access. A record that comes
  // before event() has reported its access waits for it. Fails when the seq
  // is not that access, the entry index differs, a shed flag is set on a
  // request the model did not issue or on a batch trigger of an access that
  // triggers none in full mode, a training is queued while the predict
  // of the same access was shed, or the mode changes where the epoch
  // rules of 5.1 do not allow it. With record.cycle given, the epoch end
  // must have been accepted 6 cycles or more before this record and less
  // than 6 before the record ahead of it. A new key enters the filter when
  // its training is queued, and a shed one never does. The filter is
  // cleared at a record with the filter-clear flag. The flag is due on the
  // first record from kClearAfterWalk cycles after an obs_walk_done_o
  // pulse, or kClearAfterEnable cycles after an enabling PART_CFG write,
  // and a flag on any other record fails.
  Verdict on_acc(const AccRecord& record);

  // obs_sampled_o changed in cycle, the first cycle it shows the new value.
  // Entry empties every stream and discards every predict, merge and batch
  // in flight, unless the first obs_acc record in sampled mode already did.
  // Without the cycle the flush of the issue stage is checked loosely.
  void set_sampled(bool sampled, uint64_t cycle = kNoCycle);

  // Data degree (obs_degree_o bits 2:0) changed in cycle, the first cycle it
  // shows the new value. A batch uses the degree of its class shown three
  // cycles before its record.
  void set_degree(unsigned degree, uint64_t cycle = kNoCycle);

  // ---------------------------------------------------------------------------
  // MMU port and translation class
  // ---------------------------------------------------------------------------
  // One MMU handshake (mmu_ev_valid_i && mmu_ev_ready_o) in cycle. It must
  // reach the model before on_cycle() of cycle + 2. Classifies the event at
  // the handshake and places it in the translation skid buffer.
  Verdict mmu_event(const MmuEvent& ev, uint64_t cycle);

  // Ports of one cycle, called once per cycle after the event() calls of that
  // cycle and before on_acc(). Judges obs_mmu_o (bit 18 exactly, bits 17
  // and 16 for legality), numbers an entered MMU event, checks the
  // translation degree of obs_degree_o bits 5:3, the translation share
  // against obs_req_o bits 15:13, the mmu_pf port against the model's
  // translation queue and the invariants of the MMU port.
  Verdict on_cycle(const CycleView& view);

  // Class the model gave to the last MMU event, at the handshake or entry
  MmuClass last_mmu_class() const;

  // Translation degree the model holds in force, 1 to 4
  unsigned xlat_degree() const;

  // Epoch counts of the open epoch, class 0 data and 1 translation
  ClassCounts class_counts(unsigned cls) const;

  // MMU events in the translation skid buffer and the event pipeline
  size_t mmu_in_flight() const;

  // Translation prefetches taken on the mmu_pf port so far, oldest first
  // (the last kBatchesKept of them)
  const std::deque<XlatPf>& xlat_issued() const;

  // ---------------------------------------------------------------------------
  // Observation records
  // ---------------------------------------------------------------------------
  Verdict on_upd(const UpdRecord& record);

  // The outcome is judged exactly at the count the age gives: stale when
  // the entry was reallocated or no key-list slot that has not taken a row
  // holds the key's line at a congruent index, else a tag miss when the key
  // tag differs, else merged. A merged row takes every slot it matched.
  Verdict on_merge(const MergeRecord& record);

  // expected receives the model's batch lines (compared with record.lines).
  // record.cycle and record.lost are checked against the input buffer rule.
  Verdict on_batch(const BatchRecord& record, std::vector<uint64_t>* expected = nullptr);

  // One valid record of obs_pf_o, records of one cycle in record order.
  // record.cycle is the cycle it appeared, so it describes the cycle before.
  // Lines handled without a record are taken as enqueued.
  Verdict on_pf(const PfRecord& record);

  // ---------------------------------------------------------------------------
  // Metadata memory and partitions
  // ---------------------------------------------------------------------------
  // A row write on the AXI port (address and full data). Compared with the
  // model's row after the trainings reported so far, or for a partition
  // under invalidate, after those reported before the command. With applied
  // set, the DRAM image takes the data. aw_cycle is the cycle AWVALID rose
  // for the write. When given, a write of a partition under invalidate
  // issued from the cycle after the CMD write, or from the second cycle
  // after the error response, fails.
  Verdict on_row_write(uint64_t addr, const Row& data, bool applied = true,
                       uint64_t aw_cycle = kNoCycle);

  // Backdoor write of the testbench memory (zero-fill of a region, for one)
  void dram_write(uint64_t addr, const Row& data);
  Row dram_read(uint64_t addr) const;

  // Partition and row index of a DRAM address under the current bases
  bool decode_row_addr(uint64_t addr, uint8_t* part, uint32_t* row) const;

  // Completion of the command in progress on part (IRQ_STATUS.WALK_DONE),
  // seen on obs_walk_done_o in cycle. Work of the partition still unreported
  // is taken as discarded by the fence. The key filter is not cleared here
  // but at the next obs_acc record that carries the filter-clear flag.
  Verdict walk_done(uint8_t part, uint64_t cycle = kNoCycle);

  // STATUS fields the model knows (interface 8.5): ENABLED, BUSY, ERROR and
  // CMD_BUSY. SAMPLED and DEGREE are left 0.
  uint32_t status() const;

  // STATUS bits that may read either way, the BUSY bits of partitions whose
  // further invalidate after a bus error is free (interface 6.4)
  uint32_t status_free() const;

  // Whether the acceptance of a write at offset hangs on such a free
  // invalidate. drop_free_walks(offset) takes them as not run, once the
  // design has accepted the write.
  bool write_free(uint32_t offset) const;
  void drop_free_walks(uint32_t offset);

  // An error response on a transaction of part: the partition is disabled
  // and an invalidate starts, fencing it until walk_done(part)
  void bus_error(uint8_t part, uint64_t cycle = 0);

  // ---------------------------------------------------------------------------
  // End of run and inspection
  // ---------------------------------------------------------------------------
  // Checks that nothing the model expects is still unreported
  Verdict finish();

  // First failing Verdict of any call, empty when none failed
  const std::string& divergence() const;

  // PMU counter n (interface 8.6), low 32 bits. pmu_known(n) tells whether
  // the model knows it at this point, exactly or within pmu_slack(n); the
  // others return 0.
  // WB_DISCARD is known only with no invalidate in progress, and not at all
  // after a counter clear that met an invalidate, until the next reset.
  uint32_t pmu(unsigned n) const;
  bool pmu_known(unsigned n) const;

  // WB_DISCARD at the end of a run, true when it is exact. An invalidate
  // that a bus error may or may not add after the one it met stays open in
  // the model, but it can discard nothing once its partition holds no dirty
  // row, so the count is exact then too.
  bool wb_discard_settled(uint32_t* count) const;

  // How far the design's counter n may fall short of pmu(n). Only
  // XLAT_SHARE_SHED has any, one for every translation metadata prefetch that
  // the share may have dropped, and is exact when that is none.
  uint32_t pmu_slack(unsigned n) const;

  // Metadata-prefetch lookups of translation lines since reset
  XlatLookupCounts xlat_lookups() const;

  // Current row of (part, index) after every training issued so far
  Row row(uint8_t part, uint32_t index) const;

  // True when line is held with nonzero confidence in the current row of a
  // key in the key list of PC entry pc_idx, or in the row as its predict
  // read it. A key counts when it was listed at any access count since the
  // entry's last batch, and allocations of the entry that still owe work are
  // searched too. It can be called before or after on_batch.
  bool line_in_key_rows(uint8_t pc_idx, uint64_t line) const;

  // Trainings issued and not yet reported on obs_upd
  size_t trainings_pending() const;

  // Rows of a partition changed by a reported training since their content
  // last reached DRAM
  size_t dirty_rows(uint8_t part) const;

  const MergeCounts& merge_counts() const;

  // Trainings queued while 1, 2, 3, or 4 and more trainings of the other
  // class on their row were still without their obs_upd record
  std::array<uint64_t, 4> trainings_behind_other_class() const;

  uint64_t accepted() const;
  uint8_t  stamped_epoch() const;      // decay epoch the next event will carry

  // Requests of the accesses processed since the last call, oldest first.
  // Returns false when none is waiting.
  bool next_requests(AccRequests* requests);

  bool     filter_member(uint64_t line, uint8_t part, bool ns) const;

  // The last kBatchesKept batch records with their issued prefetches,
  // oldest first
  static constexpr size_t kBatchesKept = 4096;
  const std::deque<BatchIssues>& batch_issues() const;

  // True once the model expects nothing more of the access of seq apart
  // from its training: its obs_acc record, the merge of its predict, its
  // merge and trigger batches and an outcome for every line of them
  bool access_settled(uint16_t seq);

  // Optional trace of every model step to stderr
  void set_trace(bool on);

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

}  // namespace wry

#endif
