// =============================================================================
// tb_rowupd.cpp : wry_rowupd unit testbench
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vwry_rowupd.h"
#include "row_model.h"
#include "verilated.h"

using namespace rowmodel;

namespace {

// =============================================================================
// Packed struct layout (offsets from bit 0, matching wry_pkg)
// =============================================================================
constexpr int kLineW  = 38;
#ifdef WRY_SIZE_LAYOUT
constexpr int kSlotW  = 7;
#else
constexpr int kSlotW  = 10;
#endif
constexpr int kSlots  = 1 << kSlotW;
constexpr int kEntryW = 44;

// wry_row_t
constexpr int kRowTag   = 484;
constexpr int kRowEpoch = 504;
constexpr int kRowRsvd  = 508;
constexpr int kRowBits  = 512;

// wry_upd_cmd_t
constexpr int kCmdSucc   = 0;
constexpr int kCmdHist   = 304;
constexpr int kCmdSeq    = 308;
constexpr int kCmdEpoch  = 324;
constexpr int kCmdNewKey = 328;
constexpr int kCmdTag    = 329;
constexpr int kCmdPart   = 349;
constexpr int kCmdSlot   = 351;

// wry_upd_res_t
constexpr int kResRow      = 0;
constexpr int kResDropped  = 512;
constexpr int kResAll      = 516;
constexpr int kResOutcome  = 517;
constexpr int kResSeq      = 520;
constexpr int kResPart     = 536;
constexpr int kResSlot     = 538;

// wry_cfg_t fields used here
constexpr int kCfgPruneLimit = 254;
constexpr int kCfgThinFrac   = 258;

// wry_pmu_upd_t
constexpr int kPmuPruned     = 0;
constexpr int kPmuThinned    = 1;
constexpr int kPmuInsDropped = 2;
constexpr int kPmuDiscarded  = 3;
constexpr int kPmuUnchanged  = 4;
constexpr int kPmuChanged    = 5;

template <typename W>
void put_bits(W& w, int lo, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1) {
      w[b / 32] |= mask;
    } else {
      w[b / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& w, int lo, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    v |= static_cast<uint64_t>((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

template <typename W>
void put_row(W& w, int lo, const Row& r) {
  for (int j = 0; j < kEntries; j++) {
    int base = lo + kEntryW * j;
    put_bits(w, base, kLineW, r.entry[j].line);
    put_bits(w, base + kLineW, 3, r.entry[j].pos);
    put_bits(w, base + kLineW + 3, 3, r.entry[j].conf);
  }
  put_bits(w, lo + kRowTag, 20, r.key_tag);
  put_bits(w, lo + kRowEpoch, 4, r.epoch);
  put_bits(w, lo + kRowRsvd, 4, r.rsvd);
}

template <typename W>
Row get_row(const W& w, int lo) {
  Row r;
  for (int j = 0; j < kEntries; j++) {
    int base = lo + kEntryW * j;
    r.entry[j].line = get_bits(w, base, kLineW);
    r.entry[j].pos = static_cast<int>(get_bits(w, base + kLineW, 3));
    r.entry[j].conf = static_cast<int>(get_bits(w, base + kLineW + 3, 3));
  }
  r.key_tag = static_cast<uint32_t>(get_bits(w, lo + kRowTag, 20));
  r.epoch = static_cast<int>(get_bits(w, lo + kRowEpoch, 4));
  r.rsvd = static_cast<int>(get_bits(w, lo + kRowRsvd, 4));
  return r;
}

std::string row_text(const Row& r) {
  std::string s;
  char buf[96];
  snprintf(buf, sizeof buf, "tag %05x epoch %d rsvd %d\n", r.key_tag, r.epoch, r.rsvd);
  s += buf;
  for (int j = 0; j < kEntries; j++) {
    snprintf(buf, sizeof buf, "    [%2d] line %010llx pos %d conf %d\n", j,
             static_cast<unsigned long long>(r.entry[j].line), r.entry[j].pos, r.entry[j].conf);
    s += buf;
  }
  return s;
}

// =============================================================================
// Harness acting as the metadata cache
// =============================================================================
struct Command {
  int slot = 0;
  int part = 0;
  int seq = 0;
  Training t;
};

struct Expect {
  Command cmd;
  Method method;
  Result res;
};

class Harness {
 public:
  Harness(bool thin_en, bool decay_en, uint32_t seed)
      : thin_en_(thin_en), decay_en_(decay_en), rng_(seed) {
    top_ = new Vwry_rowupd;
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->in_valid_i = 0;
    set_method(4, 2);
    top_->eval();
  }
  ~Harness() {
    top_->final();
    delete top_;
  }

  std::mt19937& rng() { return rng_; }
  bool thin_en() const { return thin_en_; }
  bool decay_en() const { return decay_en_; }
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  int checked() const { return checked_; }

  void set_method(int limit, int frac) {
    put_bits(top_->cfg_i, kCfgPruneLimit, 4, limit);
    put_bits(top_->cfg_i, kCfgThinFrac, 3, frac);
    method_.prune_limit = limit;
    method_.thin_frac = thin_en_ ? frac : 0;
    method_.thin_en = thin_en_;
    method_.decay_en = decay_en_;
  }

  // Rows of the data array as the harness stores them, and the model's copy
  Row& mem(int slot) { return mem_[slot]; }
  void load(int slot, const Row& r) {
    mem_[slot] = r;
    model_[slot] = r;
  }
  // A slot may be refilled once no update of it is in flight and its last
  // result is old enough to be neither forwarded nor still being written.
  bool quiet(int slot) const {
    auto it = inflight_.find(slot);
    if (it != inflight_.end() && it->second != 0) return false;
    auto last = last_out_.find(slot);
    return last == last_out_.end() || cycle_ >= last->second + 3;
  }
  bool idle() const { return expect_.empty(); }

  void reset(int cycles) {
    top_->rst_ni = 0;
    top_->in_valid_i = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      top_->clk_i = 0;
      top_->eval();
      if (top_->out_valid_o || top_->pmu_o != 0) error("output active in reset");
      top_->clk_i = 1;
      top_->eval();
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    top_->eval();
    // Updates in flight are lost, so the model falls back to the stored rows
    expect_.clear();
    inflight_.clear();
    apply_written();
    model_ = mem_;
  }

  // One clock cycle. The source offers a command or nothing and learns whether
  // it was taken. The stored row offered is the data array as read in the
  // previous cycle, so it misses results presented in the last cycle.
  bool step(const Command* cmd) {
    top_->clk_i = 0;
    top_->eval();
    check_output();

    bool taken = false;
    if (cmd != nullptr) {
      drive(*cmd);
      top_->in_valid_i = 1;
      top_->eval();
      taken = top_->in_ready_o;
      if (taken) accept(*cmd);
    } else {
      top_->in_valid_i = 0;
      randomize_payload();
      top_->eval();
    }

    apply_written();
    written_last_ = written_now_;
    written_rows_ = written_now_rows_;
    written_now_.clear();
    written_now_rows_.clear();

    top_->clk_i = 1;
    top_->eval();
    cycle_++;
    check_assertions();
    top_->in_valid_i = 0;
    return taken;
  }

  void drain() {
    for (int i = 0; i < 64 && !expect_.empty(); i++) step(nullptr);
    step(nullptr);
    step(nullptr);
    if (!expect_.empty()) error("updates never completed");
  }

  // Assertion failures are counted rather than fatal, so the run finishes
  void check_assertions() {
    uint64_t n = Verilated::defaultContextp()->errorCount();
    if (n != assert_errors_) {
      error("RTL assertion failed");
      assert_errors_ = n;
    }
  }

  void error(const std::string& msg) {
    if (errors_ < 20) printf("  cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), msg.c_str());
    errors_++;
  }

  Result last_result() const { return last_; }

  void print_stats() {
    printf("  changed %d unchanged %d discarded %d thinned %d pruned %d dropped %d match %d\n",
           stats_[0], stats_[1], stats_[2], stats_[3], stats_[4], stats_[5], stats_[6]);
    for (int& n : stats_) n = 0;
  }

 private:
  void drive(const Command& c) {
    put_bits(top_->in_cmd_i, kCmdSlot, kSlotW, c.slot);
    put_bits(top_->in_cmd_i, kCmdPart, 2, c.part);
    put_bits(top_->in_cmd_i, kCmdTag, 20, c.t.key_tag);
    put_bits(top_->in_cmd_i, kCmdNewKey, 1, c.t.new_key);
    put_bits(top_->in_cmd_i, kCmdEpoch, 4, c.t.epoch);
    put_bits(top_->in_cmd_i, kCmdSeq, 16, c.seq);
    put_bits(top_->in_cmd_i, kCmdHist, 4, c.t.hist);
    for (int q = 0; q < kMaxHist; q++) {
      put_bits(top_->in_cmd_i, kCmdSucc + kLineW * q, kLineW, c.t.succ[q]);
    }
    put_row(top_->in_row_i, 0, mem_[c.slot]);
  }

  void randomize_payload() {
    for (int i = 0; i < kRowBits / 32; i++) top_->in_row_i[i] = rng_();
    for (int i = 0; i < 12; i++) top_->in_cmd_i[i] = rng_();
  }

  void accept(const Command& c) {
    Expect e;
    e.cmd = c;
    e.method = method_;
    e.res = train(model_[c.slot], c.t, method_);
    // Only a changed row is written back, as in the metadata cache
    if (e.res.outcome == kChanged) model_[c.slot] = e.res.row;
    expect_.push_back(e);
    inflight_[c.slot]++;
  }

  void check_output() {
    uint32_t pmu = top_->pmu_o;
    if (!top_->out_valid_o) {
      if (pmu != 0) error("pmu pulse without a result");
      return;
    }
    if (expect_.empty()) {
      error("result with no update outstanding");
      return;
    }
    Expect e = expect_.front();
    expect_.pop_front();
    inflight_[e.cmd.slot]--;
    last_out_[e.cmd.slot] = cycle_;
    checked_++;

    int slot = static_cast<int>(get_bits(top_->out_o, kResSlot, kSlotW));
    int part = static_cast<int>(get_bits(top_->out_o, kResPart, 2));
    int seq = static_cast<int>(get_bits(top_->out_o, kResSeq, 16));
    int outcome = static_cast<int>(get_bits(top_->out_o, kResOutcome, 3));
    int all = static_cast<int>(get_bits(top_->out_o, kResAll, 1));
    int dropped = static_cast<int>(get_bits(top_->out_o, kResDropped, 4));
    Row row = get_row(top_->out_o, kResRow);

    char buf[256];
    if (slot != e.cmd.slot || part != e.cmd.part || seq != e.cmd.seq) {
      snprintf(buf, sizeof buf, "identity slot %d part %d seq %d, expected %d %d %d", slot, part,
               seq, e.cmd.slot, e.cmd.part, e.cmd.seq);
      error(buf);
    }
    if (outcome != e.res.outcome || all != e.res.match || dropped != e.res.dropped) {
      snprintf(buf, sizeof buf,
               "seq %d outcome %d match %d dropped %d, expected %d %d %d", seq, outcome, all,
               dropped, e.res.outcome, e.res.match, e.res.dropped);
      error(buf);
    }
    if (!row.same_bits(e.res.row)) {
      error("seq " + std::to_string(seq) + " row\n  got " + row_text(row) + "  expected " +
            row_text(e.res.row));
    }
    uint32_t want = (e.res.outcome == kChanged ? 1u << kPmuChanged : 0) |
                    (e.res.outcome == kUnchanged ? 1u << kPmuUnchanged : 0) |
                    (e.res.outcome == kDiscarded ? 1u << kPmuDiscarded : 0) |
                    (e.res.dropped ? 1u << kPmuInsDropped : 0) |
                    (e.res.thinned ? 1u << kPmuThinned : 0) |
                    (e.res.pruned ? 1u << kPmuPruned : 0);
    if (pmu != want) {
      snprintf(buf, sizeof buf, "seq %d pmu %02x, expected %02x", seq, pmu, want);
      error(buf);
    }
    last_ = e.res;
    stats_[e.res.outcome]++;
    if (e.res.thinned) stats_[3]++;
    if (e.res.pruned) stats_[4]++;
    if (e.res.dropped) stats_[5]++;
    if (e.res.match) stats_[6]++;

    // The data array takes the row only when it changed
    if (outcome == kChanged) {
      written_now_.push_back(slot);
      written_now_rows_.push_back(row);
    }
  }

  void apply_written() {
    for (size_t i = 0; i < written_last_.size(); i++) mem_[written_last_[i]] = written_rows_[i];
    written_last_.clear();
    written_rows_.clear();
  }

  bool thin_en_;
  bool decay_en_;
  std::mt19937 rng_;
  Vwry_rowupd* top_;
  Method method_;
  std::map<int, Row> mem_;
  std::map<int, Row> model_;
  std::map<int, int> inflight_;
  std::map<int, uint64_t> last_out_;
  std::deque<Expect> expect_;
  std::vector<int> written_now_;
  std::vector<Row> written_now_rows_;
  std::vector<int> written_last_;
  std::vector<Row> written_rows_;
  Result last_;
  int stats_[7] = {};
  uint64_t cycle_ = 0;
  uint64_t assert_errors_ = 0;
  int errors_ = 0;
  int checked_ = 0;
};

// =============================================================================
// Stimulus
// =============================================================================
struct Pools {
  std::vector<uint64_t> lines;
  std::vector<uint32_t> tags;
};

uint64_t rand_line(std::mt19937& g) {
  return ((static_cast<uint64_t>(g()) << 32) | g()) & ((1ull << kLineW) - 1);
}

Pools make_pools(std::mt19937& g) {
  Pools p;
  for (int i = 0; i < 10; i++) p.lines.push_back(rand_line(g));
  for (int i = 0; i < 3; i++) p.tags.push_back(g() & 0xfffff);
  return p;
}

Row random_row(std::mt19937& g, const Pools& p, int epoch_now) {
  Row r;
  int fill = static_cast<int>(g() % 12);
  for (int j = 0; j < kEntries; j++) {
    Entry& e = r.entry[j];
    if (static_cast<int>(g() % 11) < fill) {
      e.line = (g() % 8) ? p.lines[g() % p.lines.size()] : rand_line(g);
      e.pos = static_cast<int>(g() % 8);
      e.conf = 1 + static_cast<int>(g() % 7);
    } else if (g() % 3 == 0) {
      // Empty entry that still holds an old line
      e.line = rand_line(g);
      e.pos = static_cast<int>(g() % 8);
    }
  }
  r.key_tag = p.tags[g() % p.tags.size()];
  static const int back[] = {0, 0, 0, 1, 1, 2, 3, 5, 16, 17, 15};
  r.epoch = (epoch_now - back[g() % 11] + 64) % 16;
  r.rsvd = (g() % 50 == 0) ? static_cast<int>(g() % 16) : 0;
  return r;
}

Training random_training(std::mt19937& g, const Pools& p, int epoch_now) {
  Training t;
  t.key_tag = p.tags[g() % p.tags.size()];
  t.new_key = (g() % 3) == 0;
  t.epoch = epoch_now;
  t.hist = 1 + static_cast<int>(g() % 8);
  for (int q = 0; q < kMaxHist; q++) {
    t.succ[q] = (g() % 6) ? p.lines[g() % p.lines.size()] : rand_line(g);
  }
  return t;
}

enum class SlotMode { kHot, kWide, kSame, kAlternate };

struct Phase {
  const char* name;
  SlotMode mode;
  int updates;
  int gap_pct;
};

int run_random(Harness& h, const Phase& ph, int& seq) {
  std::mt19937& g = h.rng();
  Pools pools = make_pools(g);
  int errors_before = h.errors();
  int epoch = static_cast<int>(g() % 16);
  int alternate = 0;
  int sent = 0;
  std::map<int, bool> loaded;

  h.set_method(1 + static_cast<int>(g() % 11), static_cast<int>(g() % 8));

  while (sent < ph.updates) {
    if (g() % 200 == 0) h.set_method(1 + static_cast<int>(g() % 11), static_cast<int>(g() % 8));
    if (g() % 100 == 0) epoch = (epoch + 1) % 16;

    int slot = 0;
    switch (ph.mode) {
      case SlotMode::kHot: slot = static_cast<int>(g() % 4); break;
      case SlotMode::kWide: slot = static_cast<int>(g() % kSlots); break;
      case SlotMode::kSame: slot = 7; break;
      case SlotMode::kAlternate: slot = 100 + (alternate++ & 1); break;
    }

    // Refill a quiet slot now and then, as an eviction and fill would
    if (h.quiet(slot) && (!loaded[slot] || g() % 20 == 0)) {
      h.load(slot, random_row(g, pools, epoch));
      loaded[slot] = true;
    }

    if (static_cast<int>(g() % 100) < ph.gap_pct) {
      h.step(nullptr);
      continue;
    }

    Command c;
    c.slot = slot;
    c.part = static_cast<int>(g() % 4);
    c.seq = seq & 0xffff;
    c.t = random_training(g, pools, epoch);
    while (!h.step(&c)) {
    }
    seq++;
    sent++;

    if (g() % 2000 == 0) {
      h.reset(1 + static_cast<int>(g() % 3));
      // An update offered in the first cycle after reset
      if (h.quiet(slot)) h.load(slot, random_row(g, pools, epoch));
      Command first = c;
      first.seq = seq & 0xffff;
      if (!h.step(&first)) h.error("update refused in the first cycle after reset");
      seq++;
    }
  }
  h.drain();
  return h.errors() - errors_before;
}

// =============================================================================
// Directed cases
// =============================================================================
struct Tally {
  int passed = 0;
  int failed = 0;
  void record(const char* name, bool ok) {
    printf("%-48s %s\n", name, ok ? "pass" : "FAIL");
    (ok ? passed : failed)++;
  }
};

Entry ent(uint64_t line, int pos, int conf) {
  Entry e;
  e.line = line;
  e.pos = pos;
  e.conf = conf;
  return e;
}

// Run one training on an idle engine; returns the checked model result
Result single(Harness& h, int& seq, const Row& stored, const Training& t, int slot = 5) {
  h.drain();
  h.load(slot, stored);
  Command c;
  c.slot = slot;
  c.part = 1;
  c.seq = seq++ & 0xffff;
  c.t = t;
  while (!h.step(&c)) {
  }
  h.drain();
  return h.last_result();
}

constexpr uint32_t kTag = 0x1234a;
constexpr uint64_t kB = 0x0b0b0b0b0bull;
constexpr uint64_t kC = 0x0c0c0c0c0cull;
constexpr uint64_t kD = 0x0d0d0d0d0dull;
constexpr uint64_t kE = 0x0e0e0e0e0eull;
constexpr uint64_t kF = 0x0f0f0f0f0full;

void directed(Harness& h, Tally& tally, int& seq) {
  int e0 = h.errors();
  auto ok = [&](bool cond) { return cond && h.errors() == e0; };

  // Thinning runs before pruning and keeps the strongest successor
  {
    e0 = h.errors();
    h.set_method(4, 2);
    Row r;
    r.key_tag = kTag;
    r.epoch = 3;
    r.entry[0] = ent(kB, 0, 7);
    r.entry[1] = ent(kC, 0, 1);
    r.entry[2] = ent(kD, 0, 1);
    r.entry[3] = ent(kE, 0, 1);
    Training t;
    t.key_tag = kTag;
    t.epoch = 3;
    t.hist = 1;
    t.succ[0] = kF;
    Result res = single(h, seq, r, t);
    bool good;
    if (h.thin_en()) {
      // F takes the lowest empty entry once C, D and E are thinned
      good = res.row.entry[0] == ent(kB, 0, 7) && res.row.entry[1] == ent(kF, 0, 1) &&
             res.row.entry[2].conf == 0 && res.row.entry[3].conf == 0 && res.thinned && !res.pruned;
    } else {
      good = res.row.entry[0].conf == 0 && res.row.entry[1].conf == 0 && res.pruned &&
             entries_at(res.row, 0) == 0;
    }
    tally.record("thin before prune keeps the peak", ok(good));
  }

  // A member key whose row decays to nothing still trains
  {
    e0 = h.errors();
    h.set_method(4, 2);
    Row r;
    r.key_tag = kTag;
    r.epoch = 2;
    r.entry[4] = ent(kC, 0, 3);
    r.entry[6] = ent(kD, 1, 2);
    Training t;
    t.key_tag = kTag;
    t.new_key = false;
    t.epoch = 6;
    t.hist = 2;
    t.succ[0] = kC;
    t.succ[1] = kE;
    Result res = single(h, seq, r, t);
    bool good = res.outcome == kChanged;
    if (h.decay_en()) {
      good = good && res.row.entry[0] == ent(kC, 0, 1) && res.row.entry[1] == ent(kE, 1, 1) &&
             res.row.entry[4].conf == 0 && !res.match;
    } else {
      good = good && res.row.entry[4] == ent(kC, 0, 4) && res.row.entry[0] == ent(kE, 1, 1);
    }
    tally.record("member key on a row decayed to zero", ok(good));
  }

  // Restoring the stored confidences after a decay still writes the row
  {
    e0 = h.errors();
    Row r;
    r.key_tag = kTag;
    r.epoch = 9;
    r.entry[0] = ent(kB, 0, 2);
    Training t;
    t.key_tag = kTag;
    t.epoch = 10;
    t.hist = 1;
    t.succ[0] = kB;
    Result res = single(h, seq, r, t);
    bool good = res.outcome == kChanged && res.match;
    if (h.decay_en()) {
      good = good && res.row.entry[0] == ent(kB, 0, 2) && res.row.epoch == 10;
    } else {
      good = good && res.row.entry[0] == ent(kB, 0, 3) && res.row.epoch == 0;
    }
    tally.record("restored confidences with a new epoch", ok(good));
  }

  // Saturation at 7 leaves the row unchanged
  {
    e0 = h.errors();
    Row r;
    r.key_tag = kTag;
    r.epoch = h.decay_en() ? 4 : 0;
    r.entry[3] = ent(kB, 0, 7);
    r.entry[5] = ent(kC, 1, 7);
    Training t;
    t.key_tag = kTag;
    t.epoch = 4;
    t.hist = 2;
    t.succ[0] = kB;
    t.succ[1] = kC;
    Result res = single(h, seq, r, t);
    bool good = res.outcome == kUnchanged && res.match && res.row.entry[3].conf == 7;
    tally.record("saturation at 7 is unchanged", ok(good));
  }

  // A full row with nothing to thin drops the insertion
  {
    e0 = h.errors();
    h.set_method(11, 2);
    Row r;
    r.key_tag = kTag;
    r.epoch = h.decay_en() ? 1 : 0;
    for (int j = 0; j < kEntries; j++) r.entry[j] = ent(0x100 + j, j % 8, 6);
    Training t;
    t.key_tag = kTag;
    t.epoch = 1;
    t.hist = 2;
    t.succ[0] = 0x100;
    t.succ[1] = kF;
    Result res = single(h, seq, r, t);
    bool good = res.dropped == 1 && res.outcome == kChanged && res.row.entry[0].conf == 7 &&
                !res.match && res.thinned == h.thin_en();
    tally.record("full row drops an insertion", ok(good));
    h.set_method(4, 2);
  }

  // Pruning a position whose entries survive thinning
  {
    e0 = h.errors();
    h.set_method(2, 2);
    Row r;
    r.key_tag = kTag;
    r.epoch = h.decay_en() ? 1 : 0;
    r.entry[0] = ent(kB, 3, 7);
    r.entry[1] = ent(kC, 3, 6);
    r.entry[2] = ent(kD, 0, 5);
    Training t;
    t.key_tag = kTag;
    t.epoch = 1;
    t.hist = 4;
    t.succ[0] = kD;
    t.succ[1] = kE;
    t.succ[2] = kE;
    t.succ[3] = kF;
    Result res = single(h, seq, r, t);
    bool good = res.pruned && res.row.entry[0].conf == 0 && res.row.entry[1].conf == 0 &&
                entries_at(res.row, 3) == 0;
    tally.record("prune a position over the limit", ok(good));
    h.set_method(4, 2);
  }

  // A key that is its own successor, at two positions
  {
    e0 = h.errors();
    constexpr uint64_t kKey = 0x2aaaaaaaaaull;
    Row r;
    r.key_tag = 0x55555;
    Training t;
    t.key_tag = kTag;
    t.new_key = true;
    t.epoch = 7;
    t.hist = 3;
    t.succ[0] = kKey;
    t.succ[1] = kB;
    t.succ[2] = kKey;
    r.entry[0] = ent(kKey, 0, 5);
    Result res = single(h, seq, r, t);
    bool good = res.outcome == kChanged && res.row.key_tag == kTag &&
                res.row.entry[0] == ent(kKey, 0, 1) && res.row.entry[1] == ent(kB, 1, 1) &&
                res.row.entry[2] == ent(kKey, 2, 1);
    // A second training of the same row finds all three
    Result again = single(h, seq, res.row, t);
    good = good && again.match && again.row.entry[2] == ent(kKey, 2, 2);
    tally.record("key that is its own successor", ok(good));
  }

  // A nonzero reserved field alone leaves the row unchanged
  {
    e0 = h.errors();
    Row r;
    r.key_tag = kTag;
    r.epoch = h.decay_en() ? 5 : 0;
    r.rsvd = 9;
    r.entry[0] = ent(kB, 0, 7);
    Training t;
    t.key_tag = kTag;
    t.epoch = 5;
    t.hist = 1;
    t.succ[0] = kB;
    Result res = single(h, seq, r, t);
    bool good = res.outcome == kUnchanged && res.row.rsvd == 0 && res.row.entry[0] == r.entry[0];
    tally.record("reserved bits ignored in the compare", ok(good));
  }

  // Member key on another key's row, and on an empty row
  {
    e0 = h.errors();
    Row r;
    r.key_tag = 0x77777;
    r.entry[2] = ent(kB, 0, 3);
    Training t;
    t.key_tag = kTag;
    t.new_key = false;
    t.hist = 1;
    t.succ[0] = kB;
    Result a = single(h, seq, r, t);
    Row empty;
    empty.key_tag = kTag;
    empty.entry[1] = ent(kC, 0, 0);
    Result b = single(h, seq, empty, t);
    bool good = a.outcome == kDiscarded && a.row.same_bits(r) && b.outcome == kDiscarded &&
                b.row.same_bits(empty);
    tally.record("member key discarded on foreign or empty row", ok(good));
  }

  // Back-to-back trainings of one row and of two alternating rows
  {
    e0 = h.errors();
    h.drain();
    Row r;
    r.key_tag = kTag;
    h.load(9, r);
    h.load(10, r);
    Training t;
    t.key_tag = kTag;
    t.new_key = true;
    t.epoch = 0;
    t.hist = 1;
    t.succ[0] = kB;
    uint64_t start = h.cycle();
    for (int i = 0; i < 8; i++) {
      Command c;
      c.slot = 9;
      c.seq = seq++ & 0xffff;
      c.t = t;
      while (!h.step(&c)) {
      }
    }
    uint64_t same_cycles = h.cycle() - start;
    h.drain();
    bool good = h.mem(9).entry[0] == ent(kB, 0, 7);
    for (int i = 0; i < 8; i++) {
      Command c;
      c.slot = 9 + (i & 1);
      c.seq = seq++ & 0xffff;
      c.t = t;
      c.t.succ[0] = kC;
      while (!h.step(&c)) {
      }
    }
    h.drain();
    good = good && h.mem(9).entry[1] == ent(kC, 0, 4) && h.mem(10).entry[0] == ent(kC, 0, 4);
    printf("  same-row updates: 8 in %llu cycles\n", static_cast<unsigned long long>(same_cycles));
    good = good && same_cycles <= 8 * 5;
    tally.record("back-to-back same and alternating rows", ok(good));
  }

  // One update per cycle across distinct rows
  {
    e0 = h.errors();
    h.drain();
    Row r;
    r.key_tag = kTag;
    for (int s = 200; s < 264; s++) h.load(s % kSlots, r);
    Training t;
    t.key_tag = kTag;
    t.new_key = true;
    t.hist = 8;
    for (int q = 0; q < kMaxHist; q++) t.succ[q] = 0x300 + q;
    uint64_t start = h.cycle();
    for (int s = 200; s < 264; s++) {
      Command c;
      c.slot = s % kSlots;
      c.seq = seq++ & 0xffff;
      c.t = t;
      while (!h.step(&c)) {
      }
    }
    uint64_t cycles = h.cycle() - start;
    h.drain();
    printf("  distinct-row updates: 64 in %llu cycles\n", static_cast<unsigned long long>(cycles));
    tally.record("one update per cycle on distinct rows", ok(cycles == 64));
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::defaultContextp()->errorLimit(1 << 30);
  bool thin_en = true;
  bool decay_en = true;
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a == "--no-thin") thin_en = false;
    if (a == "--no-decay") decay_en = false;
    if (a.rfind("--seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(a.substr(7)));
  }
  printf("wry_rowupd: thin %d decay %d seed %u\n", thin_en, decay_en, seed);

  Harness h(thin_en, decay_en, seed);
  Tally tally;
  int seq = 0;
  h.reset(3);

  directed(h, tally, seq);

  const Phase phases[] = {
      {"random hot rows", SlotMode::kHot, 20000, 20},
      {"random hot rows, no gaps", SlotMode::kHot, 20000, 0},
      {"random wide rows", SlotMode::kWide, 20000, 10},
      {"random one row", SlotMode::kSame, 5000, 0},
      {"random alternating rows", SlotMode::kAlternate, 5000, 0},
  };
  for (const Phase& ph : phases) {
    int before = h.checked();
    h.print_stats();
    int errs = run_random(h, ph, seq);
    h.print_stats();
    char name[80];
    snprintf(name, sizeof name, "%s (%d results)", ph.name, h.checked() - before);
    tally.record(name, errs == 0 && h.checked() > before);
  }

  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
