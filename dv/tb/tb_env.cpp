// =============================================================================
// tb_env.cpp : top-level testbench around wry_top
// =============================================================================
#include "tb_env.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>

#include "Vwry_top.h"
#include "verilated.h"

namespace pmu {
const char* const kNames[kCount] = {
  "EV_ACCEPTED", "EV_DROP_FULL", "EV_FILT_DISABLED", "EV_FILT_SECURE", "SHED_PREDICT",
  "EV_FILT_RESERVED", "EV_FEEDBACK", "EV_TRAINED", "KEYS", "KEYS_NEW", "PREDICTS",
  "TRAININGS", "PC_ALLOC", "PREDICT_HIT", "PREDICT_MISS", "TRAIN_HIT", "TRAIN_MISS",
  "MDPF_HIT", "MDPF_MISS", "MDPF_DROP_MSHR", "FILLS", "WRITEBACKS", "DATA_ACCESS",
  "FENCED_DISCARD", "UPD_CHANGED", "UPD_UNCHANGED", "UPD_DISCARDED", "UPD_INS_DROPPED",
  "UPD_THINNED", "UPD_PRUNED", "MERGE_DONE", "MERGE_STALE", "BATCHES", "PF_CANDIDATES",
  "PF_RECENT", "PF_DROP_FULL", "PF_DROP_PROBE", "PF_DROP_STALE", "PF_ISSUED", "MDPF_SENT",
  "MDPF_DROP_WAIT", "DRAM_READ_BYTES", "DRAM_WRITE_BYTES", "BUS_ERRORS", "PF_USEFUL",
  "PF_LATE", "PF_UNUSED", "MODE_CHANGES", "SHED_TRAIN", "WB_DISCARD", "SHED_TRAIN_NEW",
  "SHED_BATCH",
};

const char* const kXNames[kXCount] = {
  "XLAT_EV_ACCEPTED", "XLAT_EV_FILT_RESERVED", "XLAT_EV_FILT_OFF", "XLAT_EV_DROP_FULL", "XLAT_EV_FEEDBACK",
  "XLAT_EV_FILT_DISABLED", "XLAT_EV_FILT_SECURE", "XLAT_EV_TRAINED", "XLAT_PF_CANDIDATES", "XLAT_PF_RECENT",
  "XLAT_PF_DROP_FULL", "XLAT_PF_DROP_STALE", "XLAT_PF_ISSUED", "XLAT_PF_USEFUL", "XLAT_PF_LATE",
  "XLAT_SHARE_SHED",
};
}  // namespace pmu

std::string strf(const char* format, ...) {
  char    buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof(buffer), format, args);
  va_end(args);
  return buffer;
}

std::string row_text(const RowBytes& row) {
  std::string text = strf("tag %05llx epoch %llu:", (unsigned long long)row_field(row, 484, 20),
                          (unsigned long long)row_field(row, 504, 4));
  for (unsigned j = 0; j < 11; j++) {
    uint64_t conf = row_field(row, 44 * j + 41, 3);
    if (!conf) continue;
    text += strf(" %010llx@%llu/%llu", (unsigned long long)row_field(row, 44 * j, 38),
                 (unsigned long long)row_field(row, 44 * j + 38, 3) + 1, (unsigned long long)conf);
  }
  return text;
}

// =============================================================================
// Hashes of the specification
// =============================================================================

uint32_t spec_row_index(uint64_t line, unsigned ns, unsigned size) {
  uint64_t hash = (line & 0x3ffff) ^ ((((line >> 18) & 0x1ff) << 9) | ((line >> 27) & 0x1ff)) ^
                  ((uint64_t(ns & 1) << 2) | ((line >> 36) & 3));
  return uint32_t(hash & ((1ull << size) - 1));
}

uint32_t spec_key_tag(uint64_t line, unsigned ns) {
  uint64_t mixed = ((line & 0xff) << 12) | (((line >> 8) & 0x3ff) << 2) | (uint64_t(ns & 1) << 1) | 1;
  return uint32_t(((line >> 18) ^ mixed) & 0xfffff);
}

bool spec_sampled_class(uint64_t line) {
  uint64_t folded = 0;
  for (unsigned lsb = 0; lsb <= 30; lsb += 6) folded ^= (line >> lsb) & 7;
  return folded == 0;
}

// =============================================================================
// Port layouts of the packed structs (first member in the upper bits)
// =============================================================================
namespace {

uint64_t pack_event_bits(const L2Event& event) {
  uint64_t bits = 0;
  set_bits(bits, 0, 1, event.ns);
  set_bits(bits, 1, 2, event.part);
  set_bits(bits, 3, 16, event.pc);
  set_bits(bits, 19, 38, event.line);
  set_bits(bits, 57, 1, event.late);
  set_bits(bits, 58, 2, event.type);
  return bits;
}

struct PfFields {
  uint64_t line;
  unsigned part;
  unsigned ns;
};

PfFields pf_fields(uint64_t bits) {
  return {get_bits(bits, 3, 38), unsigned(get_bits(bits, 1, 2)), unsigned(get_bits(bits, 0, 1))};
}

// obs_pf: outcome [2:0], seq [18:3], pf [59:19]. Record 5 and the class
// bits lie above the five records the model reads.
constexpr unsigned kObsPfOutcomeLsb = 0;
constexpr unsigned kObsPfSeqLsb     = 3;
constexpr unsigned kXlatRecord      = 5;
constexpr unsigned kObsPfClassLsb   = 366;

// obs_req: skid count [20:16], translation requests in flight [15:13]
constexpr unsigned kReqSkidLsb      = 16;
constexpr unsigned kReqXlatLsb      = 13;

// obs_mmu: filtered [18], dropped [17], entered [16], seq [15:0]
constexpr unsigned kXSkidDepth      = 8;
constexpr unsigned kXShare          = 4;
constexpr unsigned kXInFlightBound  = 16;
constexpr unsigned kObsPfPfLsb      = 19;
constexpr uint64_t kPfMask          = (1ull << 41) - 1;

// Prefetch port of the previous cycle, for the held-request check. It lives
// here rather than in Tb, and one harness runs per process.
struct PfPortSeen {
  bool     held     = false;           // offered and not taken
  uint64_t pf       = 0;
  bool     sampled  = false;
  bool     drop_due = false;           // head drop record expected in this cycle
  uint64_t drop_pf  = 0;
  bool     withdrawn = false;          // offer withdrawn by a CREDITS write, line still queued
  uint64_t withdrawn_pf = 0;
};

PfPortSeen pf_port_seen;

}  // namespace

// =============================================================================
// Construction
// =============================================================================

struct Tb::Sample {
  bool     ev_valid    = false;
  bool     ev_ready    = false;
  bool     pf_valid    = false;
  bool     pf_ready    = false;
  uint64_t pf          = 0;
  bool     credit      = false;
  bool     probe_valid = false;
  bool     probe_ready = false;
  uint64_t probe       = 0;
  bool     probe_rsp   = false;
  AxiPins  axi;
  bool     axi_any_valid = false;
  bool     psel = false, penable = false, pready = false, pslverr = false;
  uint32_t prdata = 0;
  bool     irq = false;
  uint32_t req = 0;
  uint32_t mdc = 0;
  ObsCycle obs;
  bool     rst_high     = false;
  bool     mmu_ev_valid = false;
  bool     mmu_ev_ready = false;
  bool     mmu_pf_valid = false;
  bool     mmu_pf_ready = false;
  uint64_t mmu_pf       = 0;
  uint32_t obs_mmu      = 0;
  unsigned xdegree      = 0;
  std::array<uint32_t, 12> pf_words{};
};

Tb::Tb(const Options& options, int argc, char** argv) : options_(options), rng_(options.seed) {
  context_.reset(new VerilatedContext);
  std::vector<std::string> args(argv, argv + argc);
  bool have_reset = false, have_seed = false;
  for (const auto& arg : args) {
    have_reset |= arg.rfind("+verilator+rand+reset+", 0) == 0;
    have_seed |= arg.rfind("+verilator+seed+", 0) == 0;
  }

  // Random initial state by default, on a seed fixed by --seed
  if (!have_reset) args.push_back("+verilator+rand+reset+2");
  if (!have_seed) args.push_back(strf("+verilator+seed+%llu", (unsigned long long)(options.seed % 1000000 + 1)));
  std::vector<const char*> pointers;
  for (const auto& arg : args) pointers.push_back(arg.c_str());
  context_->commandArgs(int(pointers.size()), pointers.data());
  context_->fatalOnError(false);
  context_->fatalOnVpiError(false);
  top_ = new Vwry_top(context_.get(), "wry_top");

  l2_.configure(options.l2, options.seed);
  mem_.configure(options.axi, options.seed);
  mem_.on_read = [this](uint64_t address, uint64_t) {
    counts_.ar++;
    lockstep_.row_read(address);
  };
  mem_.on_write = [this](uint64_t address, const RowBytes& data, bool applied, uint64_t) {
    rows_written_.push_back({address, data, applied});
  };
  mem_.on_error = [this](uint64_t address, bool write, uint64_t now) {
    counts_.bus_errors++;
    lockstep_.axi_error(write);
    hit("bus error response");
    int part = mem_.part_of(address);
    if (part < 0) fail(strf("axi: error response for %011llx outside every region", (unsigned long long)address));
    else errors_pending_.push_back({unsigned(part), now});
  };
  set_pace(options.pace);
  by_seq_.assign(65536, SeqInfo{0, 0, 0, 0, 0, 0});
  xlat_seq_.assign(65536, false);
  mmu_.configure(options.mmu, options.seed);
  set_xpace(options.xpace);
  lockstep_.start(options.build);
  lockstep_.trace(options.model_trace);

  // Inputs idle, then a falling reset edge so that the asynchronous reset
  // acts from the first cycle whatever the random initial value of rst_ni
  top_->clk_i = 0;
  apply_pins();
  top_->rst_ni = 1;
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
}

Tb::~Tb() {
  if (top_) top_->final();
  delete top_;
}

void Tb::log(const std::string& text) const {
  if (options_.verbose) printf("[%8llu] %s\n", (unsigned long long)edge_, text.c_str());
}

void Tb::fail(const std::string& text) {
  if (options_.keep_going) flag(text);
  else if (failure_.empty()) failure_ = strf("cycle %llu: ", (unsigned long long)edge_) + text;
}

bool Tb::failed() const {
  return !failure_.empty() || (!options_.keep_going && !lockstep_.divergence().empty());
}

void Tb::invariant(unsigned number, const std::string& text) {
  Invariant& entry = invariants_[number - 1];
  if (entry.violations++ == 0) {
    entry.first = text;
    fail(strf("invariant %u: ", number) + text);
  }
}

void Tb::print_invariants() const {
  meter_.print();
  queue_check_.print();
  static const char* const names[] = {
    "prefetch lines in the rows of the PC's keys",
    "no read older than a write issued before it",
    "accounting of accepted events every cycle",
  };
  static const char* const units[] = {"batch lines", "reads of written rows", "cycles"};
  for (unsigned i = 0; i < 3; i++) {
    const Invariant& entry = invariants_[i];
    printf("invariant %u %-44s %10llu %-22s %llu violations%s%s\n", i + 1, names[i],
           (unsigned long long)entry.checked, units[i], (unsigned long long)entry.violations,
           entry.first.empty() ? "" : ", first: ", entry.first.c_str());
  }
  printf("invariant 3 most accesses in flight %llu, bound %llu\n", (unsigned long long)most_in_flight_,
         (unsigned long long)kInFlightBound);
}

void Tb::flag(const std::string& text) {
  flags_.push_back(strf("cycle %llu: ", (unsigned long long)edge_) + text);
}

std::string Tb::failure() const {
  if (!failure_.empty()) return failure_;
  if (!lockstep_.divergence().empty()) return "model divergence: " + lockstep_.divergence();
  if (!flags_.empty()) return flags_.front();
  return unmet();
}

std::string Tb::unmet() const {
  if (queue_check_.required_waits() < options_.min_head_waits) {
    return strf("queue: obs_req_o had to show the head waiting at admission in %llu cycles, at least %u required",
                (unsigned long long)queue_check_.required_waits(), options_.min_head_waits);
  }
  if (counts_.shed_batch < options_.min_shed_batch) {
    return strf("%llu batch triggers shed, at least %u required", (unsigned long long)counts_.shed_batch,
                options_.min_shed_batch);
  }
  return "";
}

Tb::PassCounts& Tb::pass_slot(unsigned pass) {
  if (pass >= pass_counts_.size()) pass_counts_.resize(pass + 1);
  return pass_counts_[pass];
}

// =============================================================================
// Pacing
// =============================================================================

void Tb::set_pace(const std::string& pace) {
  unsigned a = 0, b = 0;
  double   p = 0;
  if (pace == "dep") {
    pace_kind_ = Pace::Dependent;
  } else if (sscanf(pace.c_str(), "every:%u", &a) == 1 && a >= 1) {
    pace_kind_ = Pace::Every;
    pace_a_    = a;
  } else if (sscanf(pace.c_str(), "burst:%u:%u", &a, &b) == 2 && a >= 1) {
    pace_kind_ = Pace::Burst;
    pace_a_    = a;
    pace_b_    = b;
  } else if (sscanf(pace.c_str(), "random:%lf", &p) == 1 && p > 0) {
    pace_kind_ = Pace::Random;
    pace_p_    = p;
  } else {
    fail("bad pacing '" + pace + "' (dep, every:N, burst:N:GAP or random:P)");
    pace_kind_ = Pace::Every;
    pace_a_    = 1;
  }
  pace_count_ = 0;
}

bool Tb::pace_allows() {
  uint64_t slot = pace_count_++;
  switch (pace_kind_) {
    case Pace::Every: return slot % pace_a_ == 0;
    case Pace::Burst: return slot % (pace_a_ + pace_b_) < pace_a_;
    case Pace::Random: return rng_.chance(pace_p_);
    case Pace::Dependent: return true;
  }
  return true;
}

// =============================================================================
// Event source
// =============================================================================

void Tb::set_trace(TraceGen* trace) {
  trace_      = trace;
  exhausted_  = false;
  have_ahead_ = false;
  at_stop_    = false;
}

// Next access of the trace short of the stop point
bool Tb::pull_trace(Access& access, unsigned& pass, unsigned& phase) {
  if (!trace_ || exhausted_) return false;
  if (!have_ahead_) {
    if (!trace_->next(ahead_)) {
      exhausted_ = true;
      return false;
    }
    have_ahead_  = true;
    ahead_pass_  = trace_->pass();
    ahead_phase_ = trace_->phase();
  }
  if ((stop_pass_ && ahead_pass_ >= stop_pass_) || (stop_phase_ && ahead_phase_ >= stop_phase_)) {
    at_stop_ = true;
    return false;
  }
  have_ahead_ = false;
  access = ahead_;
  pass   = ahead_pass_;
  phase  = ahead_phase_;
  return true;
}

// Each stream issues its next access once the L2 has answered the one
// before, one demand per cycle, oldest trace position first. The number of
// streams sets the memory-level parallelism.
void Tb::dispatch_dependent() {
  Access   access;
  unsigned pass = 0, phase = 0;
  while (queued_ < kLookahead && pull_trace(access, pass, phase)) {
    uint32_t key    = uint32_t(access.pc) | uint32_t(access.part) << 16 | uint32_t(access.ns) << 18;
    Stream&  stream = streams_[key];
    stream.queue.push_back({order_next_++, access, pass, phase});
    queued_++;
    if (stream.queue.size() == 1 && !stream.waiting) stream_ready_.insert({stream.queue.front().order, key});
  }
  while (!stream_busy_.empty() && stream_busy_.begin()->first <= edge_) {
    uint32_t key    = stream_busy_.begin()->second;
    Stream&  stream = streams_[key];
    stream_busy_.erase(stream_busy_.begin());
    stream.waiting = false;
    if (!stream.queue.empty()) stream_ready_.insert({stream.queue.front().order, key});
  }
  if (paused_ || stream_ready_.empty() || pending_.size() >= kL2Backlog) return;

  uint32_t key    = stream_ready_.begin()->second;
  Stream&  stream = streams_[key];
  stream_ready_.erase(stream_ready_.begin());
  Queued next = stream.queue.front();
  stream.queue.pop_front();
  queued_--;
  uint64_t latency = l2_.demand(next.access, edge_, pending_, next.pass);
  stream.ready_at  = edge_ + std::max<uint64_t>(1, latency);
  stream.waiting   = true;
  stream_busy_.insert({stream.ready_at, key});
}

bool Tb::next_event(L2Event& event) {
  if (!direct_.empty()) {
    event = direct_.front();
    direct_.pop_front();
    return true;
  }
  if (events_held_) return false;
  for (;;) {
    if (pace_kind_ != Pace::Dependent) {
      while (pending_.empty() && !paused_) {
        Access   access;
        unsigned pass = 0, phase = 0;
        if (!pull_trace(access, pass, phase)) break;
        l2_.demand(access, edge_, pending_, pass);
      }
    }
    if (pending_.empty()) return false;
    event = pending_.front();
    pending_.pop_front();
    if (!((held_parts_ >> event.part) & 1)) return true;
  }
}

void Tb::stop_at(unsigned pass, unsigned phase) {
  stop_pass_  = pass;
  stop_phase_ = phase;
  at_stop_    = false;
}

bool Tb::mmu_traffic_done() const {
  if (mmu_ev_valid_ || !mmu_pending_.empty() || !mmu_direct_.empty()) return false;
  return !xtrace_ || mmu_paused_ || (xexhausted_ && !have_xahead_);
}

bool Tb::traffic_done() const {
  if (!mmu_traffic_done()) return false;
  if (!direct_.empty() || ev_valid_ || !pending_.empty()) return false;
  if (paused_) return true;
  if (queued_ || !stream_busy_.empty()) return false;
  return at_stop_ || exhausted_ || !trace_;
}

bool Tb::l2_traffic_done() const {
  return direct_.empty() && !ev_valid_ && pending_.empty() && queued_ == 0;
}

bool Tb::quiet() const {
  return !ev_valid_ && direct_.empty() && accepted_.empty() && deferred_.empty() && mem_.idle() && probes_out_ == 0 &&
         !pf_valid_seen_ && !mmu_ev_valid_ && mmu_direct_.empty() && mmu_pending_.empty() && xskid_.empty() &&
         xin_flight_.empty() && !xpf_held_ && edge_ - last_activity_ >= 1;
}

bool Tb::drain(unsigned quiet_cycles) {
  uint64_t start = edge_;
  uint64_t limit = std::max<uint64_t>(200000, options_.watchdog * 4ull);
  while (!failed()) {
    if (quiet() && edge_ - last_activity_ >= quiet_cycles) {
      meter_.split();
      if (queue_check_.undecided()) {
        fail(strf("queue: %u obs_acc records still wait for the model at a quiet point", queue_check_.undecided()));
        return false;
      }
      return true;
    }
    if (edge_ - start > limit) {
      fail(strf("drain: no quiet point within %llu cycles (%u reads, %u writes, %u probes outstanding)",
                (unsigned long long)limit, mem_.reads_outstanding(), mem_.writes_outstanding(),
                probes_out_));
      return false;
    }
    step();
  }
  return false;
}

// =============================================================================
// Clock
// =============================================================================

void Tb::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !failed(); i++) step();
}

void Tb::sample(Sample& s) {
  Vwry_top& t = *top_;
  s.ev_valid    = t.ev_valid_i;
  s.ev_ready    = t.ev_ready_o;
  s.pf_valid    = t.pf_valid_o;
  s.pf_ready    = t.pf_ready_i;
  s.pf          = t.pf_o;
  s.credit      = t.pf_credit_i;
  s.probe_valid = t.probe_req_valid_o;
  s.probe_ready = t.probe_req_ready_i;
  s.probe       = t.probe_req_o;
  s.probe_rsp   = t.probe_rsp_valid_i;

  AxiPins& a = s.axi;
  a.arvalid = t.m_axi_arvalid_o;
  a.arid    = t.m_axi_arid_o;
  a.araddr  = t.m_axi_araddr_o;
  a.arlen   = t.m_axi_arlen_o;
  a.arsize  = t.m_axi_arsize_o;
  a.arburst = t.m_axi_arburst_o;
  a.arcache = t.m_axi_arcache_o;
  a.arprot  = t.m_axi_arprot_o;
  a.awvalid = t.m_axi_awvalid_o;
  a.awid    = t.m_axi_awid_o;
  a.awaddr  = t.m_axi_awaddr_o;
  a.awlen   = t.m_axi_awlen_o;
  a.awsize  = t.m_axi_awsize_o;
  a.awburst = t.m_axi_awburst_o;
  a.awcache = t.m_axi_awcache_o;
  a.awprot  = t.m_axi_awprot_o;
  a.wvalid  = t.m_axi_wvalid_o;
  for (unsigned w = 0; w < 4; w++) a.wdata[w] = t.m_axi_wdata_o[w];
  a.wstrb   = t.m_axi_wstrb_o;
  a.wlast   = t.m_axi_wlast_o;
  a.bready  = t.m_axi_bready_o;
  a.rready  = t.m_axi_rready_o;
  s.axi_any_valid = a.arvalid || a.awvalid || a.wvalid || a.bready || a.rready;

  s.psel    = t.psel_i;
  s.penable = t.penable_i;
  s.pready  = t.pready_o;
  s.pslverr = t.pslverr_o;
  s.prdata  = t.prdata_o;
  s.irq     = t.irq_o;

  ObsCycle& o = s.obs;
  o.drop        = t.obs_drop_o;
  o.acc_valid   = t.obs_acc_valid_o;
  o.acc         = t.obs_acc_o;
  o.upd_valid   = t.obs_upd_valid_o;
  o.upd         = t.obs_upd_o;
  o.merge_valid = t.obs_merge_valid_o;
  o.merge       = t.obs_merge_o;
  o.batch_valid = t.obs_batch_valid_o;
  for (unsigned w = 0; w < o.batch.size(); w++) o.batch[w] = t.obs_batch_o[w];
  o.pf_valid    = t.obs_pf_valid_o;
  for (unsigned w = 0; w < o.pf.size(); w++) o.pf[w] = t.obs_pf_o[w];
  o.pfdrop_valid = t.obs_pfdrop_valid_o;
  o.pfdrop_count = t.obs_pfdrop_count_o;
  o.sampled     = t.obs_sampled_o;
  o.part_off    = t.obs_part_off_o;
  o.walk_done   = t.obs_walk_done_o;
  o.degree      = t.obs_degree_o & 7;
  s.xdegree     = (t.obs_degree_o >> 3) & 7;
  s.req         = t.obs_req_o;
  s.mdc         = t.obs_mdc_o;
  for (unsigned w = 0; w < s.pf_words.size(); w++) s.pf_words[w] = t.obs_pf_o[w];

  s.rst_high     = t.rst_ni;
  s.mmu_ev_valid = t.mmu_ev_valid_i;
  s.mmu_ev_ready = t.mmu_ev_ready_o;
  s.mmu_pf_valid = t.mmu_pf_valid_o;
  s.mmu_pf_ready = t.mmu_pf_ready_i;
  s.mmu_pf       = t.mmu_pf_o;
  s.obs_mmu      = t.obs_mmu_o;

  o.xlat_degree  = s.xdegree;
  o.l2_accepted  = t.ev_valid_i && t.ev_ready_o;
  o.req          = t.obs_req_o;
  o.mmu          = t.obs_mmu_o;
  o.mmu_pf_valid = t.mmu_pf_valid_o;
  o.mmu_pf_ready = t.mmu_pf_ready_i;
  o.mmu_pf       = t.mmu_pf_o;
  o.in_reset     = !t.rst_ni;

  bool data_acc = o.acc_valid && !get_bits(o.acc, 27, 1);
  meter_.sample({t.ev_valid_i && t.ev_ready_o, t.obs_req_o, t.obs_mdc_o, data_acc, o.acc, o.merge_valid,
                 o.merge});
}

void Tb::step() {
  Sample s;
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  sample(s);

  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  edge_++;

  process(s);
  drive();

  if (context_->gotError() && !assert_reported_) {
    assert_reported_ = true;
    if (options_.keep_going) flag("assertion failed in the design");
    else fail("assertion failed in the design");
  }
  if (options_.max_cycles && edge_ > options_.max_cycles) fail("cycle limit reached");
}

// =============================================================================
// Handshakes and checks at one edge
// =============================================================================

void Tb::process(const Sample& s) {
  bool in_rst = rst_low_ || reset_edges_ < 3;
  if (!rst_low_ && reset_edges_ < 3) reset_edges_++;

  // APB completion
  if (s.psel && s.penable) {
    if (s.pready) {
      apb_done_    = true;
      apb_result_  = {s.prdata, s.pslverr};
      apb_sampled_ = s.obs.sampled;
      apb_degree_  = s.obs.degree;
      apb_sampled_before_ = sampled_;
      apb_degree_before_  = degree_;
      apb_xdegree_before_ = xdegree_;
      if (in_rst && (!s.pslverr || s.prdata != 0)) {
        flag("apb: access in reset did not answer pslverr with zero data");
      }
    } else if (++apb_wait_ > 16) {
      fail("apb: pready low in the access phase");
    }
  }

  // Reset: every output quiet, each fault reported once. The sample before
  // the first edge after power-up is skipped, because a reset whose
  // synchronized copy starts low is only seen by the flops at a clock edge.
  if (in_rst && edge_ > 1) {
    const std::pair<bool, const char*> quiet_outputs[] = {
      {s.ev_ready, "ev_ready_o high"},
      {s.pf_valid, "pf_valid_o high"},
      {s.probe_valid, "probe_req_valid_o high"},
      {s.axi.arvalid, "m_axi_arvalid_o high"},
      {s.axi.awvalid, "m_axi_awvalid_o high"},
      {s.axi.wvalid, "m_axi_wvalid_o high"},
      {s.axi.bready, "m_axi_bready_o high"},
      {s.axi.rready, "m_axi_rready_o high"},
      {s.irq, "irq_o high"},
      {s.psel && !s.pready, "pready_o low"},
      {s.mmu_ev_ready, "mmu_ev_ready_o high"},
      {s.mmu_pf_valid, "mmu_pf_valid_o high"},
    };
    for (const auto& output : quiet_outputs) {
      if (output.first && reset_reported_.insert(output.second).second) {
        flag(strf("%s while the block is in reset (%u edges after rst_ni rose)", output.second,
                  rst_low_ ? 0 : reset_edges_));
      }
    }
  }
  if (in_rst) {
    pf_valid_seen_ = false;
    pf_port_seen   = PfPortSeen();
    process_mmu(s, false, true);
    return;
  }

  // Events
  if (!s.ev_ready && !ready_reported_) {
    ready_reported_ = true;
    fail("ev_ready_o low while the block is out of reset");
  }
  bool sampled_changed = s.obs.sampled != sampled_;
  bool degree_changed  = s.obs.degree != degree_;
  if (sampled_changed) {
    counts_.mode_changes++;
    log(strf("mode %s", s.obs.sampled ? "sampled" : "full"));
  }
  if (s.obs.sampled) counts_.sampled_cycles++;
  bool drop_matched = false;
  while (!accepted_.empty() && accepted_.front().edge + 2 <= edge_) {
    Accepted entry = accepted_.front();
    accepted_.pop_front();
    apply_deferred(entry.edge - 1);
    bool dropped = s.obs.drop && entry.edge + 2 == edge_;
    lockstep_.event(entry.bits, dropped, entry.sampled, entry.part_off, entry.edge);
    if (dropped) {
      counts_.drops++;
      pass_slot(current_pass_).drops++;
      drop_matched = true;
    }
  }
  apply_deferred(edge_ - 2);
  if (s.obs.drop && !drop_matched) fail("obs_drop_o without an event accepted two cycles earlier");
  bool l2_handshake = s.ev_valid && s.ev_ready;
  if (l2_handshake) {
    unsigned seq = unsigned(numbered_++ & 0xffff);
    xlat_seq_[seq]  = false;
    last_event_seq_ = seq;
    accepted_.push_back({edge_, ev_bits_, s.obs.sampled, s.obs.part_off});
    if (counts_.accepted++ == 0) first_event_edge_ = edge_;
    if (options_.model_trace) fprintf(stderr, "tb: cycle %llu accepted seq %u\n", (unsigned long long)edge_, seq);
    const L2Event& event = ev_current_;
    counts_.by_type[event.type & 3]++;
    degree_check_.event(event.type & 3, edge_);
    xdegree_check_.event(event.type & 3, edge_, false);
    if (event.type == 1 && event.late) counts_.late++;
    by_seq_[seq] = {event.line, event.pass, event.part, event.ns, event.pc, edge_};
    current_pass_ = std::max<unsigned>(current_pass_, event.pass);
    PassCounts& pass = pass_slot(event.pass);
    if (event.type == 0) pass.misses++;
    if (event.type == 1) pass.useful++;
    if (event.type == 1 && event.late) pass.late++;
    last_event_edge_ = edge_;
    last_activity_   = edge_;
    ev_valid_        = false;

    // Classes of section 3, as far as the ports tell them
    if (event.type <= 1) {
      if ((s.obs.part_off >> (event.part & 3)) & 1) counts_.filt_disabled++;
      else if (!event.ns && !secure_train_) counts_.filt_secure++;
      else {
        counts_.access_in++;
        in_flight_.push_back({uint16_t(seq), event.pc});
      }
      rows_touched_[event.part & 3].insert(spec_row_index(event.line, event.ns, part_size_[event.part & 3]));
    }
  }

  process_mmu(s, l2_handshake, false);
  process_records(s);
  check_accounting();
  process_xpf(s);

  // Prefetch port and credits. The model keeps its own ledger, and the
  // prefetches the L2 holds are counted here apart from it.
  bool credits_changed = false;
  if (credits_due_) {
    credits_changed = credits_due_ != credits_now_;
    credits_now_    = credits_due_;
    credits_due_    = 0;
  }
  unsigned holding  = l2_holding_;
  bool     withdraw = credits_changed && holding >= credits_now_;
  lockstep_.pf_port(s.pf_valid, s.pf_ready, s.credit, edge_);
  if (s.pf_valid && holding >= credits_now_) {
    fail(strf("pf_valid_o raised with no credit held: the L2 holds %u prefetches, CREDITS %u", holding,
              credits_now_));
  }
  if (holding >= credits_now_) {
    hit("credits exhausted");
    counts_.credit_stall++;
  }
  if (s.pf_valid && !s.pf_ready) hit("prefetch held by pf_ready_i");
  if (s.pf_valid && s.pf_ready) {
    PfFields pf = pf_fields(s.pf);
    l2_holding_++;
    most_held_    = std::max(most_held_, l2_holding_);
    last_pf_line_ = pf.line;
    counts_.pf_issued++;
    pass_slot(current_pass_).issued++;
    issued_port_.push_back({edge_, s.pf & ((1ull << 41) - 1)});
    l2_.prefetch(pf.line, uint8_t(pf.part), uint8_t(pf.ns), edge_, pending_);
    last_pf_edge_  = edge_;
    last_activity_ = edge_;
    pf_edges_.push_back(edge_);
    if (pf_edges_.size() > 256) pf_edges_.pop_front();
  }
  pf_valid_seen_ = s.pf_valid;
  if (s.credit && holding > 0) {
    l2_holding_--;
    counts_.credits_back++;
    credit_edges_.push_back(edge_);
    if (credit_edges_.size() > 256) credit_edges_.pop_front();
  }

  // Held request. It may leave pf_o without a handshake only as a drop of
  // its line at the head, seen in the obs_pf head record one cycle later.
  // The fence that makes such a drop legal is not visible at the ports, so
  // the flush itself is left to the model.
  PfPortSeen& port   = pf_port_seen;
  uint64_t    pf_now = s.pf & kPfMask;
  if (port.drop_due) {
    uint64_t head    = pf_record(s.obs.pf, 4);
    unsigned outcome = unsigned(get_bits(head, kObsPfOutcomeLsb, 3));
    bool     dropped = s.obs.pf_valid && pf_record_valid(head) &&
                       get_bits(head, kObsPfPfLsb, 41) == port.drop_pf &&
                       (outcome == 3 || outcome == 4 || outcome == 5);
    if (!dropped) {
      fail(strf("prefetch %010llx left pf_o without a handshake, and the head record does not drop it",
                (unsigned long long)pf_fields(port.drop_pf).line));
    }
    port.drop_due = false;
  }
  if (port.held && s.pf_valid && pf_now != port.pf) {
    fail(strf("pf_o changed from line %010llx to %010llx with pf_valid_o held high and no transfer",
              (unsigned long long)pf_fields(port.pf).line, (unsigned long long)pf_fields(pf_now).line));
  }
  if (port.held && !s.pf_valid && withdraw) {
    port.withdrawn    = true;
    port.withdrawn_pf = port.pf;
    counts_.pf_withdrawn++;
    hit("offer withdrawn by a CREDITS write");
  } else if (port.held && !s.pf_valid) {
    port.drop_due = true;
    port.drop_pf  = port.pf;
  }

  // A withdrawn line stays at the head, so it is the next line offered
  // unless a head record drops it first
  if (port.withdrawn) {
    uint64_t head    = pf_record(s.obs.pf, 4);
    unsigned outcome = unsigned(get_bits(head, kObsPfOutcomeLsb, 3));
    if (s.obs.pf_valid && pf_record_valid(head) && get_bits(head, kObsPfPfLsb, 41) == port.withdrawn_pf &&
        (outcome == 3 || outcome == 4 || outcome == 5)) {
      port.withdrawn = false;
      hit("withdrawn line dropped at the head");
    } else if (s.pf_valid) {
      if (pf_now != port.withdrawn_pf) {
        fail(strf("prefetch %010llx offered while the withdrawn line %010llx was not dropped",
                  (unsigned long long)pf_fields(pf_now).line, (unsigned long long)pf_fields(port.withdrawn_pf).line));
      }
      if (!port.held) hit("withdrawn line offered again");
      port.withdrawn = false;
    }
  }

  // A line leaves the head as stale only in a cycle in which pf_valid_o is
  // low, so its record never follows a cycle that offered it
  uint64_t head_now = pf_record(s.obs.pf, 4);
  if (port.held && s.obs.pf_valid && pf_record_valid(head_now) &&
      get_bits(head_now, kObsPfOutcomeLsb, 3) == 4 && get_bits(head_now, kObsPfPfLsb, 41) == port.pf) {
    fail(strf("prefetch %010llx dropped as stale at the head in a cycle in which pf_valid_o offered it",
              (unsigned long long)pf_fields(port.pf).line));
  }

  // Sampled mode offers nothing but the request held when it began, and
  // that one only in its first cycle
  if (s.obs.sampled && s.pf_valid && (port.sampled || !port.held || pf_now != port.pf)) {
    fail(strf("prefetch %010llx offered in sampled mode", (unsigned long long)pf_fields(pf_now).line));
  }
  port.held    = s.pf_valid && !s.pf_ready;
  port.pf      = pf_now;
  port.sampled = s.obs.sampled;

  while (!issued_obs_.empty() && !issued_port_.empty()) {
    if (issued_obs_.front().second != issued_port_.front().second) {
      PfFields seen = pf_fields(issued_port_.front().second);
      PfFields told = pf_fields(issued_obs_.front().second);
      fail(strf("prefetch %010llx on pf_o, but obs_pf reported %010llx as the next issue",
                (unsigned long long)seen.line, (unsigned long long)told.line));
    }
    issued_obs_.pop_front();
    issued_port_.pop_front();
  }
  if (!issued_obs_.empty() && edge_ - issued_obs_.front().first > 64) {
    fail("obs_pf reported an issue that never appeared on pf_o");
  }
  if (!issued_port_.empty() && edge_ - issued_port_.front().first > 64) {
    fail("prefetch on pf_o with no obs_pf issue record");
  }

  // Probe port
  if (s.probe_valid && !probe_on_) fail("probe_req_valid_o raised with the probe left out or disabled");
  if (probe_wait_ && (!s.probe_valid || s.probe != probe_last_)) {
    fail("probe request withdrawn or changed before probe_req_ready_i");
  }
  probe_wait_ = s.probe_valid && !s.probe_ready;
  probe_last_ = s.probe;
  if (s.probe_rsp && probes_out_ > 0) probes_out_--;
  if (s.probe_valid && s.probe_ready) {
    if (++probes_out_ > 4) fail("more than four probes outstanding");
    if (probes_out_ == 4) hit("four probes outstanding");
    counts_.probes++;
    l2_.probe(pf_fields(s.probe).line, edge_);
    last_activity_ = edge_;
  }

  // Metadata memory, with the second invariant and the write fences
  uint64_t writes = mem_.stats().writes, handshakes = mem_.stats().handshakes;
  uint64_t reads_checked = mem_.stats().reads_after_write, stale = mem_.stats().stale_reads;
  uint64_t fenced = mem_.stats().fenced_writes;
  mem_.edge(s.axi, edge_);
  if (mem_.stats().writes != writes) counts_.aw++;
  if (mem_.stats().handshakes != handshakes) last_activity_ = edge_;
  invariants_[1].checked += mem_.stats().reads_after_write - reads_checked;
  if (mem_.stats().stale_reads != stale) invariant(2, mem_.stale_read());
  if (mem_.stats().fenced_writes != fenced && fenced == 0) fail("axi: " + mem_.fence_error());
  if (mem_.reads_outstanding() == 16) hit("16 reads outstanding");
  if (mem_.writes_outstanding() >= 8) hit("8 writes outstanding");
  if (mem_.reads_outstanding() && mem_.writes_outstanding()) hit("reads and writes outstanding together");
  if (!mem_.error().empty() && !axi_reported_) {
    axi_reported_ = true;
    fail(mem_.error());
  }
  for (const auto& written : rows_written_) lockstep_.row_write(written.address, written.data, written.applied);
  rows_written_.clear();
  for (const auto& error : errors_pending_) {
    unsigned part = error.first;
    uint64_t at   = error.second;
    defer([this, part, at] { lockstep_.bus_error(part, at); });
    enabled_parts_ &= ~(1u << part);
    status_edge_ = edge_;
    mem_.fence_writes(part, at + 2);
    log(strf("bus error, partition %u", part));
    if (options_.model_trace) fprintf(stderr, "tb: cycle %llu bus error, partition %u\n", (unsigned long long)edge_, part);
  }
  errors_pending_.clear();

  // Command completion
  for (unsigned part = 0; part < 4; part++) {
    if ((s.obs.walk_done >> part) & 1) complete_walk(part);
  }
  if (s.irq && !irq_enable_ && !irq_) fail("irq_o raised with IRQ_ENABLE clear");
  irq_ = s.irq;

  // Watchdog
  bool waiting = ev_valid_ || mmu_ev_valid_ || !mem_.idle() || probes_out_ > 0 || !accepted_.empty() ||
                 !xin_flight_.empty();
  if (!waiting || last_activity_ == edge_) last_progress_ = edge_;
  if (edge_ - last_progress_ > options_.watchdog && !watchdog_reported_) {
    watchdog_reported_ = true;
    fail(strf("watchdog: no progress for %u cycles (event %s, %u reads, %u writes, %u probes outstanding)",
              options_.watchdog, ev_valid_ ? "waiting" : "idle", mem_.reads_outstanding(),
              mem_.writes_outstanding(), probes_out_));
  }
}

// =============================================================================
// Observation records
// =============================================================================

void Tb::process_records(const Sample& s) {
  bool sampled_changed = s.obs.sampled != sampled_;
  bool degree_changed  = s.obs.degree != degree_;

  bool xlat_acc = s.obs.acc_valid && get_bits(s.obs.acc, 27, 1);
  if (xlat_acc) {
    AccFields acc = acc_fields(s.obs.acc);
    unsigned  in_flight = unsigned(get_bits(s.req, kReqXlatLsb, 3));
    xcounts_.processed++;
    if (acc.sampled) xcounts_.processed_sampled++;
    xcounts_.shed_predict += acc.shed_predict;
    xcounts_.shed_train += acc.shed_train;
    counts_.shed_predict += acc.shed_predict;
    counts_.shed_train += acc.shed_train;
    counts_.shed_batch += acc.shed_batch;
    if (acc.shed_predict || acc.shed_train) hit("translation request shed");
    if (acc.shed_train) hit("translation training shed");
    if (acc.shed_predict && (in_flight >= kXShare || xin_flight_last_ >= kXShare)) {
      hit("translation predict shed with the share full");
    }
    if (acc.sampled) hit("translation access in sampled mode");
    if (!xlat_seq_[acc.seq]) {
      fail(strf("obs_acc record of the translation class with seq %u, which no MMU event took", acc.seq));
    } else if (xin_flight_.empty() || xin_flight_.front() != acc.seq) {
      fail(strf("obs_acc record of the translation class with seq %u, where the oldest MMU access in flight is %s",
                acc.seq, xin_flight_.empty() ? "none" : strf("seq %u", xin_flight_.front()).c_str()));
    } else {
      xin_flight_.pop_front();
    }

    // The share sheds a training only with 3 or more requests in flight,
    // whichever of the access's two pushes goes first
    if (acc.shed_train && in_flight + 1 < kXShare) {
      fail(strf("translation training of seq %u shed with %u translation requests in flight", acc.seq, in_flight));
    }
  }
  if (s.obs.acc_valid && !xlat_acc) {
    AccFields acc  = acc_fields(s.obs.acc);
    if (xlat_seq_[acc.seq]) fail(strf("obs_acc record of the data class with seq %u, which an MMU event took", acc.seq));
    const SeqInfo& info = by_seq_[acc.seq];
    PassCounts& pass = pass_slot(info.pass);
    counts_.processed++;
    pass.processed++;
    if (acc.sampled) {
      counts_.processed_sampled++;
      pass.sampled++;
    }
    counts_.shed_predict += acc.shed_predict;
    counts_.shed_train += acc.shed_train;
    counts_.shed_batch += acc.shed_batch;
    counts_.data_shed += acc.shed_predict + acc.shed_train + acc.shed_batch;
    pass.shed_predict += acc.shed_predict;
    pass.shed_train += acc.shed_train;
    if (acc.shed_predict) hit("predict shed");
    if (acc.shed_train) hit("training shed");
    if (acc.shed_batch) hit("batch trigger shed");
    if (acc.sampled) hit("access processed in sampled mode");
    if (keep_processed_) {
      processed_.push_back({info.line, acc.idx, info.part, info.ns, info.pc, acc.sampled, acc.shed_train,
                            acc.filter_clear, edge_, uint16_t(acc.seq)});
    }
    if (acc.filter_clear) {
      counts_.filter_clears++;
      hit("access after a filter clear");
    }

    // Accesses ahead of this one that never reached the PC table were dropped
    while (!in_flight_.empty() && in_flight_.front().seq != acc.seq) in_flight_.pop_front();
    if (!in_flight_.empty()) in_flight_.pop_front();
  }

  if (options_.model_trace && (s.obs.upd_valid || s.obs.merge_valid || s.obs.batch_valid || s.obs.pf_valid ||
                               s.obs.acc_valid)) {
    fprintf(stderr, "tb: cycle %llu\n", (unsigned long long)edge_);
  }
  uint64_t key_misses = lockstep_.key_row_misses();
  uint64_t key_lines  = lockstep_.key_row_lines();
  lockstep_.observe(s.obs, sampled_changed, degree_changed, edge_);

  // Request queue and miss registers, with the requests the model decided
  // Translation records take part in the trigger queue alone
  queue_check_.sample(edge_, s.req, s.mdc, s.obs.acc_valid, s.obs.acc, mem_.reads_outstanding(),
                      build_reg_ != 0 && !feature(0), s.obs.sampled);
  AccessRequests requests;
  while (lockstep_.next_requests(&requests)) queue_check_.decided(requests);
  if (!queue_check_.failure().empty() && !queue_reported_) {
    queue_reported_ = true;
    fail("queue: " + queue_check_.failure());
  }

  // New-key sheds, told apart by the model. The pass figures are of the data
  // class, whose trainings alone they count.
  uint32_t shed_new = lockstep_.pmu(pmu::kShedTrainNew);
  if (shed_new > shed_new_seen_) {
    uint32_t added = shed_new - shed_new_seen_;
    unsigned pass = s.obs.acc_valid ? by_seq_[acc_fields(s.obs.acc).seq].pass : current_pass_;
    counts_.shed_train_new += added;
    if (!xlat_acc) pass_slot(pass).shed_train_new += added;
    hit("new-key training shed", added);
  }
  shed_new_seen_ = shed_new;
  invariants_[0].checked += lockstep_.key_row_lines() - key_lines;
  if (lockstep_.key_row_misses() != key_misses) {
    invariants_[0].violations += lockstep_.key_row_misses() - key_misses - 1;
    invariant(1, lockstep_.key_row_first());
  }
  if (sampled_changed) hit(s.obs.sampled ? "sampled mode entered" : "full mode resumed");
  if (degree_changed && degree_ != 0) hit(s.obs.degree < degree_ ? "degree halved" : "degree raised");

  // Degree changes against the epoch rules, first failure flagged
  degree_check_.sample(edge_, s.obs.sampled, s.obs.degree);
  if (degree_check_.failures() && !degree_reported_++) flag("degree: " + degree_check_.failure());
  if (xlat_checked_) {
    xdegree_check_.sample(edge_, s.obs.sampled, s.xdegree);
    if (xdegree_check_.failures() && !xdegree_reported_++) flag("translation degree: " + xdegree_check_.failure());
  }
  if (s.xdegree != xdegree_ && xdegree_ != 0) {
    hit(s.xdegree < xdegree_ ? "translation degree lowered" : "translation degree raised");
  }
  xdegree_ = s.xdegree;
  xin_flight_last_ = unsigned(get_bits(s.req, kReqXlatLsb, 3));
  sampled_ = s.obs.sampled;
  degree_  = s.obs.degree;
  if (s.obs.upd_valid || s.obs.merge_valid || s.obs.batch_valid || s.obs.pf_valid || s.obs.drop ||
      s.obs.acc_valid) {
    last_activity_ = edge_;
  }

  bool xlat_batch = s.obs.batch_valid && get_wide_bits(s.obs.batch, 647, 1);
  if (xlat_batch) xcounts_.batches++;
  if (s.obs.batch_valid) {
    counts_.batches++;
    unsigned count = unsigned(get_wide_bits(s.obs.batch, kBatchCountLsb, 5));
    bool     merge = get_wide_bits(s.obs.batch, kBatchMergeLsb, 1);
    counts_.batch_lines += count;
    hit(merge ? "batch after a merge" : "batch on the access count");
    if (count == 0) {
      hit("batch empty");
      counts_.batches_empty++;
    }
    if (count >= 16) hit("batch of 16 lines");
    if (s.obs.pfdrop_valid && s.obs.pfdrop_count > 0) {
      hit("lines lost at a full input buffer");
      counts_.lines_lost += s.obs.pfdrop_count;
    }
    if (s.obs.pfdrop_valid && s.obs.pfdrop_count > count) {
      fail(strf("obs_pfdrop reports %u lines lost of a batch of %u", s.obs.pfdrop_count, count));
    }
  }
  if (s.obs.pfdrop_valid && !s.obs.batch_valid) fail("obs_pfdrop_valid_o without a batch on obs_batch");

  if (s.obs.merge_valid) {
    static const char* const outcomes[] = {"merge done", "merge stale", "merge tag miss", "merge outcome 3"};
    unsigned outcome = unsigned(get_bits(s.obs.merge, 0, 2));
    bool     hit_row = get_bits(s.obs.merge, 2, 1);
    unsigned age     = unsigned(get_bits(s.obs.merge, 3, 8));
    hit(outcomes[outcome]);
    counts_.merges[outcome]++;
    merges_seen_[uint16_t(get_bits(s.obs.merge, 11, 16))] = {edge_, outcome};
    if (outcome == 0) {
      if (hit_row) counts_.merge_hits++;
      else counts_.merge_age_sum += age;
      if (age >= options_.hist) counts_.merge_too_old++;
    }
    if (!hit_row && age) hit("merge of a filled row at age above 0");
  }
  if (s.obs.upd_valid) {
    static const char* const outcomes[] = {"training written", "training unchanged", "training discarded",
                                           "training outcome 3", "training outcome 4", "training outcome 5",
                                           "training outcome 6", "training outcome 7"};
    hit(outcomes[get_bits(s.obs.upd, 0, 3)]);
    if (get_bits(s.obs.upd, 21, 1)) hit(std::string("translation ") + outcomes[get_bits(s.obs.upd, 0, 3)]);
  }
  unsigned records = 0;
  for (unsigned r = 0; r < kXlatRecord; r++) {
    static const char* const outcomes[] = {"line issued", "line recent", "line queue full", "line probe hit",
                                           "line stale", "line flushed", "line outcome 6", "line outcome 7"};
    uint64_t bits = pf_record(s.obs.pf, r);
    if (!pf_record_valid(bits)) continue;
    if (!s.obs.pf_valid) fail(strf("obs_pf record %u valid with obs_pf_valid_o low", r));
    records++;
    unsigned outcome = unsigned(get_bits(bits, kObsPfOutcomeLsb, 3));
    bool     xlat    = get_wide_bits(s.pf_words, kObsPfClassLsb + r, 1);
    if (xlat && r == 4) fail("obs_pf head record of the data issue queue carries the translation class");
    if (xlat) {
      xcounts_.line_drops[outcome]++;
      hit(std::string("translation ") + outcomes[outcome]);
      if (outcome != 1 && outcome != 2 && outcome != 5) {
        fail(strf("obs_pf record %u of a translation line has outcome %u", r, outcome));
      }
      continue;
    }
    hit(outcomes[outcome]);
    counts_.pf_outcome[outcome]++;
    if (r < 4 && outcome != 1 && outcome != 2 && outcome != 5) {
      fail(strf("obs_pf record %u has outcome %u, only recent, queue full or flushed are legal", r, outcome));
    }
    if (r == 4 && (outcome == 1 || outcome == 2)) {
      fail(strf("obs_pf head record has outcome %u, only issued, probe hit, stale or flushed are legal", outcome));
    }
    if (r == 4 && outcome == 0) issued_obs_.push_back({edge_, get_bits(bits, kObsPfPfLsb, 41)});
  }
  if (pf_record_valid(get_wide_bits(s.pf_words, kPfRecordBits * kXlatRecord, kPfRecordBits))) records++;
  if (s.obs.pf_valid && !records) fail("obs_pf_valid_o high with no valid record");
  if (records > 1) hit("several obs_pf records in one cycle");
  if (s.obs.drop) hit("access dropped at a full skid buffer");
}

// Accepted accesses are processed, dropped or still in flight, and the
// skid buffer and event pipeline hold at most kInFlightBound of them
void Tb::check_accounting() {
  invariants_[2].checked++;
  uint64_t settled = counts_.processed + counts_.drops;
  if (settled > counts_.access_in) {
    invariant(3, strf("%llu accesses processed or dropped, only %llu accepted as accesses (%llu accepted "
                      "events in all)", (unsigned long long)settled, (unsigned long long)counts_.access_in,
                      (unsigned long long)counts_.accepted));
    return;
  }
  uint64_t in_flight = counts_.access_in - settled;
  most_in_flight_ = std::max(most_in_flight_, in_flight);
  if (in_flight > kInFlightBound) {
    invariant(3, strf("%llu accesses in flight, bound %llu (%llu accepted events, %llu processed, %llu "
                      "dropped)", (unsigned long long)in_flight, (unsigned long long)kInFlightBound,
                      (unsigned long long)counts_.accepted, (unsigned long long)counts_.processed,
                      (unsigned long long)counts_.drops));
  }
}

void Tb::apply_deferred(uint64_t up_to) {
  while (!deferred_.empty() && deferred_.front().edge <= up_to) {
    Deferred entry = std::move(deferred_.front());
    deferred_.pop_front();
    entry.action();
  }
}

void Tb::note_clear(bool walk, unsigned part, uint64_t edge) {
  ClearSeen clear{edge, walk, part, unsigned(in_flight_.size()), {}};
  for (const InFlight& access : in_flight_) clear.pcs.insert(access.pc);
  clears_seen_.push_back(clear);
  if (!in_flight_.empty()) hit("filter clear with accesses in flight");
}

void Tb::complete_walk(unsigned part) {
  note_clear(true, part, edge_);
  status_edge_ = edge_;
  uint64_t at  = edge_;

  // The fence is lifted in the cycle of the pulse, so an event accepted in
  // that cycle is already an access. The completion therefore goes to the
  // model ahead of the events of its own edge.
  deferred_.push_back({edge_ - 1, [this, part, at] { lockstep_.walk_done(part, at); }});
  walks_pending_ &= ~(1u << part);
  walks_done_ |= 1u << part;
  mem_.lift_fence(part);
  hit("partition command completed");
  log(strf("walk done, partition %u", part));
}

uint64_t Tb::first_pf_after(uint64_t edge) const {
  for (uint64_t pf_edge : pf_edges_) {
    if (pf_edge > edge) return pf_edge;
  }
  return 0;
}

uint64_t Tb::first_credit_after(uint64_t edge) const {
  for (uint64_t credit_edge : credit_edges_) {
    if (credit_edge > edge) return credit_edge;
  }
  return 0;
}

// =============================================================================
// MMU event port and translation skid buffer
// =============================================================================

// The skid buffer is rebuilt from the ports. A cycle is free when no L2
// event is accepted and obs_req_o shows the L2 skid buffer empty, and the
// oldest waiting MMU event enters in every free cycle.
void Tb::process_mmu(const Sample& s, bool l2_handshake, bool in_rst) {
  if (in_rst) {
    xskid_.clear();
    mmu_seen_.clear();
    xin_flight_.clear();
    xpf_held_ = false;
    xpf_taken_.clear();
    xin_flight_last_ = 0;
    return;
  }

  // An edge with rst_ni low is no transfer, whatever the MMU sampled
  bool handshake = s.mmu_ev_valid && s.mmu_ev_ready && s.rst_high;
  if (!s.mmu_ev_ready && !mmu_ready_reported_) {
    mmu_ready_reported_ = true;
    fail("mmu_ev_ready_o low while the block is out of reset");
  }

  // Counts at the start of the cycle
  unsigned skid_l2   = unsigned(get_bits(s.req, kReqSkidLsb, 5));
  unsigned in_flight = unsigned(get_bits(s.req, kReqXlatLsb, 3));
  counts_.most_l2_skid = std::max<uint64_t>(counts_.most_l2_skid, skid_l2);
  if (skid_l2 > 16) fail(strf("obs_req_o shows %u accesses in the L2 skid buffer of 16", skid_l2));
  if (in_flight > kXShare) fail(strf("obs_req_o shows %u translation requests in flight, the share is 4", in_flight));
  if (in_flight == kXShare) {
    xcounts_.share_cycles++;
    hit("translation share reached");
  }
  bool     free_cycle = !l2_handshake && skid_l2 == 0;
  unsigned start      = unsigned(xskid_.size());
  bool     leaves     = free_cycle && start > 0;
  if (start >= kXSkidDepth) {
    xcounts_.skid_full++;
    hit("translation skid buffer full");
  }

  // First classification at the handshake
  MmuSeen seen{edge_, false, false, false, 0};
  if (handshake) {
    const MmuEvent& event = mmu_current_;
    lockstep_.mmu_event(mmu_event_bits(event), edge_);
    if (xcounts_.accepted++ == 0) xcounts_.first_edge = edge_;
    xcounts_.last_edge = edge_;
    mmu_ev_valid_  = false;
    last_activity_ = edge_;
    if (event.type < 3) hit(strf("MMU event of type %u accepted", unsigned(event.type)));
    if (event.type == 3) {
      seen.filtered = true;
      xcounts_.filt_reserved++;
      hit("MMU event filtered, reserved type");
    } else if (!xlat_en_) {
      seen.filtered = true;
      xcounts_.filt_off++;
      hit("MMU event filtered, translation off");
    } else if (start >= kXSkidDepth && !leaves) {
      seen.dropped = true;
      xcounts_.drops++;
      hit("MMU event dropped at a full translation skid buffer");
    } else {
      xskid_.push_back({event, edge_});
    }
  }

  // Entry into the pipeline, with the second classification
  if (free_cycle && !xskid_.empty()) {
    XSkid    entry = xskid_.front();
    unsigned seq   = unsigned(numbered_++ & 0xffff);
    const MmuEvent& event = entry.event;
    xskid_.pop_front();
    seen.entered = true;
    seen.seq     = uint16_t(seq);
    xcounts_.entered++;
    xcounts_.by_type[event.type & 3]++;
    if (event.type == 1 && event.late) xcounts_.late++;
    if (entry.edge != edge_) {
      xcounts_.waited++;
      xcounts_.wait_sum += edge_ - entry.edge;
    }
    degree_check_.event(event.type & 3, edge_, false);
    xdegree_check_.event(event.type & 3, edge_, true);
    xlat_seq_[seq] = true;
    by_seq_[seq]   = {event.vpn, 0, event.part, event.ns, event.ctx, entry.edge};
    if (event.type == 2) {
      xcounts_.feedback++;
    } else if ((s.obs.part_off >> (event.part & 3)) & 1) {
      xcounts_.filt_disabled++;
      hit("MMU event filtered, partition disabled or fenced");
    } else if (!event.ns && !secure_train_) {
      xcounts_.filt_secure++;
      hit("MMU event filtered, secure");
    } else {
      xcounts_.access_in++;
      xin_flight_.push_back(uint16_t(seq));
      if (!event.ns) hit("secure MMU access queued");
      if (event.part != 0) hit("MMU access of partition 1 to 3 queued");
    }
  }

  // Accounting of the MMU port
  uint64_t held = xskid_.size() + xin_flight_.size();
  xcounts_.most_in_flight = std::max(xcounts_.most_in_flight, held);
  xcounts_.most_skid      = std::max<uint64_t>(xcounts_.most_skid, xskid_.size());
  if (held > kXInFlightBound) {
    fail(strf("%llu MMU events in flight, bound %u", (unsigned long long)held, kXInFlightBound));
  }

  // obs_mmu_o describes the cycle two edges back
  mmu_seen_.push_back(seen);
  while (!mmu_seen_.empty() && mmu_seen_.front().edge + 2 <= edge_) {
    MmuSeen  old  = mmu_seen_.front();
    uint32_t bits = s.obs_mmu;
    mmu_seen_.pop_front();
    if (old.edge + 2 != edge_) continue;
    bool filtered = get_bits(bits, 18, 1), dropped = get_bits(bits, 17, 1), entered = get_bits(bits, 16, 1);
    unsigned seq = unsigned(get_bits(bits, 0, 16));
    if (filtered != old.filtered || dropped != old.dropped || entered != old.entered ||
        (entered && seq != old.seq)) {
      fail(strf("obs_mmu_o for cycle %llu is filtered %u dropped %u entered %u seq %u, the ports give filtered "
                "%u dropped %u entered %u seq %u", (unsigned long long)old.edge, filtered, dropped, entered,
                entered ? seq : 0u, old.filtered, old.dropped, old.entered, old.entered ? old.seq : 0u));
    }
  }
}

// =============================================================================
// Translation prefetch port
// =============================================================================

void Tb::process_xpf(const Sample& s) {
  uint64_t record  = get_wide_bits(s.pf_words, kPfRecordBits * kXlatRecord, kPfRecordBits);
  bool     valid   = pf_record_valid(record);
  unsigned outcome = unsigned(get_bits(record, kObsPfOutcomeLsb, 3));
  unsigned seq     = unsigned(get_bits(record, kObsPfSeqLsb, 16));
  bool     xclass  = get_wide_bits(s.pf_words, kObsPfClassLsb + kXlatRecord, 1);
  if (valid && !xclass) fail("obs_pf record 5 valid without its class bit");
  if (valid && !s.obs.pf_valid) fail("obs_pf record 5 valid with obs_pf_valid_o low");
  if (valid) {
    xcounts_.rec_outcome[outcome]++;
    if (outcome != 0 && outcome != 4 && outcome != 5) fail(strf("obs_pf record 5 has outcome %u", outcome));
    if (outcome == 4) hit("translation line stale");
    if (outcome == 5) hit("translation line flushed");
  }

  // A transfer is reported in record 5 one cycle later
  if (!xpf_taken_.empty() && xpf_taken_.front().first + 1 == edge_) {
    XlatPrefetch taken    = xlat_prefetch_fields(xpf_taken_.front().second);
    uint64_t     expected = taken.vpn << 3 | uint64_t(taken.part) << 1 | taken.ns;
    if (!valid || outcome != 0 || get_bits(record, kObsPfPfLsb, 41) != expected) {
      fail(strf("translation prefetch of page %010llx taken at cycle %llu, and obs_pf record 5 does not report it",
                (unsigned long long)taken.vpn, (unsigned long long)xpf_taken_.front().first));
    } else if (xkey_measure_ && xlat_seq_[seq] && !xlat_measured_[seq]) {
      xlat_measured_[seq] = true;
      uint64_t latency = xpf_taken_.front().first - by_seq_[seq].edge;
      xcounts_.latency_sum += latency;
      xcounts_.latency_count++;
      xcounts_.latency_max = std::max(xcounts_.latency_max, latency);
    }
    xpf_taken_.pop_front();
  } else if (valid && outcome == 0) {
    fail("obs_pf record 5 reports a taken translation line with no transfer in the cycle before");
  }

  // Presented payload held until taken, outside reset
  bool new_line = s.mmu_pf_valid && !(xpf_held_ && s.mmu_pf == xpf_bits_);
  if (xpf_held_ && (!s.mmu_pf_valid || s.mmu_pf != xpf_bits_)) {
    fail(strf("translation prefetch of page %010llx withdrawn or changed before mmu_pf_ready_i",
              (unsigned long long)xlat_prefetch_fields(xpf_bits_).vpn));
  }

  // A line is presented in sampled mode only when it was examined in full mode
  if (s.obs.sampled && new_line && sampled_) {
    fail(strf("translation prefetch of page %010llx presented in sampled mode",
              (unsigned long long)xlat_prefetch_fields(s.mmu_pf).vpn));
  }
  if (s.mmu_pf_valid && !s.mmu_pf_ready) {
    xcounts_.pf_held++;
    hit("translation prefetch held by mmu_pf_ready_i");
  }
  if (s.mmu_pf_valid && s.mmu_pf_ready) {
    XlatPrefetch taken = xlat_prefetch_fields(s.mmu_pf);
    xcounts_.pf_issued++;
    xpf_taken_.push_back({edge_, s.mmu_pf});
    mmu_.prefetch(taken, edge_, mmu_pending_);
    last_activity_ = edge_;
    hit(s.obs.sampled ? "translation prefetch taken in sampled mode" : "translation prefetch taken");
  }
  xpf_held_ = s.mmu_pf_valid && !s.mmu_pf_ready;
  xpf_bits_ = s.mmu_pf;
}

// =============================================================================
// MMU demand translations
// =============================================================================

void Tb::set_xpace(const std::string& pace) {
  unsigned every = 0;
  if (pace == "dep") {
    xpace_kind_ = Pace::Dependent;
  } else if (sscanf(pace.c_str(), "every:%u", &every) == 1 && every >= 1) {
    xpace_kind_  = Pace::Every;
    xpace_every_ = every;
  } else {
    fail("bad MMU pacing '" + pace + "' (dep or every:N)");
  }
  xpace_count_ = 0;
}

// Each context stream waits for its previous translation, in trace order
void Tb::dispatch_mmu() {
  if (mmu_reset_left_) {
    mmu_reset_left_--;
    mmu_ev_valid_ = false;
    return;
  }
  if (!mmu_paused_ && mmu_pending_.size() < kMmuBacklog && xtrace_) {
    bool slot = xpace_kind_ != Pace::Every || xpace_count_++ % xpace_every_ == 0;
    if (slot && !have_xahead_ && !xexhausted_) {
      if (xtrace_->next(xahead_)) have_xahead_ = true;
      else xexhausted_ = true;
    }
    if (slot && have_xahead_) {
      uint32_t  key   = uint32_t(xahead_.pc) | uint32_t(xahead_.part) << 16 | uint32_t(xahead_.ns) << 18;
      uint64_t& ready = xstream_ready_[key];
      if (xpace_kind_ == Pace::Every || ready <= edge_) {
        uint64_t latency = mmu_.demand(xahead_, edge_, mmu_pending_);
        if (rng_.chance(options_.xreserved)) {
          mmu_pending_.push_back({3, false, xahead_.line ^ 1, xahead_.pc, xahead_.part, xahead_.ns});
        }
        ready        = edge_ + std::max<uint64_t>(1, latency);
        have_xahead_ = false;
      }
    }
  }
  if (!mmu_ev_valid_) {
    std::deque<MmuEvent>& source = mmu_direct_.empty() ? mmu_pending_ : mmu_direct_;
    if (!source.empty()) {
      mmu_current_  = source.front();
      mmu_bits_     = mmu_event_bits(mmu_current_);
      mmu_ev_valid_ = true;
      source.pop_front();
    }
  }
}

void Tb::reset_mmu(unsigned cycles) {
  mmu_.reset();
  mmu_pending_.clear();
  mmu_direct_.clear();
  xstream_ready_.clear();
  have_xahead_    = false;
  mmu_ev_valid_   = false;
  mmu_reset_left_ = cycles;
  mmu_ready_in_   = false;
  apply_pins();
}

XPmuSnapshot Tb::read_xpmu() {
  XPmuSnapshot counters{};
  for (unsigned n = 0; n < pmu::kXCount; n++) counters[n] = read(reg::kPmu + 4 * (pmu::kXFirst + n));
  return counters;
}

// Translation counters with nothing in flight
bool Tb::end_xchecks(const XPmuSnapshot& c) {
  const XCounts& x = xcounts_;
  const std::pair<unsigned, uint64_t> expected[] = {
    {pmu::kXAccepted, x.accepted},         {pmu::kXFiltReserved, x.filt_reserved},
    {pmu::kXFiltOff, x.filt_off},          {pmu::kXDropFull, x.drops},
    {pmu::kXFeedback, x.feedback},         {pmu::kXFiltDisabled, x.filt_disabled},
    {pmu::kXFiltSecure, x.filt_secure},    {pmu::kXTrained, x.processed},
    {pmu::kXIssued, x.pf_issued},          {pmu::kXUseful, x.by_type[1]},
    {pmu::kXLate, x.late},                 {pmu::kXRecent, x.line_drops[1]},
  };
  for (const auto& entry : expected) {
    if (c[entry.first] != uint32_t(entry.second)) {
      flag(strf("PMU %s is %u, the ports give %llu", pmu::kXNames[entry.first], c[entry.first],
                (unsigned long long)entry.second));
    }
  }
  uint64_t stale = x.rec_outcome[4] + x.rec_outcome[5] + x.line_drops[5];
  if (c[pmu::kXDropStale] != uint32_t(stale)) {
    flag(strf("PMU XLAT_PF_DROP_STALE is %u, obs_pf gives %llu stale or flushed translation lines",
              c[pmu::kXDropStale], (unsigned long long)stale));
  }
  if (c[pmu::kXDropFullLine] < uint32_t(x.line_drops[2])) {
    flag(strf("PMU XLAT_PF_DROP_FULL is %u, below the %llu queue-full records of obs_pf", c[pmu::kXDropFullLine],
              (unsigned long long)x.line_drops[2]));
  }
  // Every shed translation request counts at most once in XLAT_SHARE_SHED,
  // so the excess is a lower bound on metadata prefetches dropped there
  uint64_t requests_shed = x.shed_predict + x.shed_train;
  if (c[pmu::kXShareShed] > requests_shed) {
    hit("translation metadata prefetch dropped by the share", c[pmu::kXShareShed] - requests_shed);
  }
  if (c[pmu::kXShareShed] < uint32_t(x.shed_train)) {
    flag(strf("PMU XLAT_SHARE_SHED is %u, below the %llu translation trainings shed", c[pmu::kXShareShed],
              (unsigned long long)x.shed_train));
  }
  uint64_t settled = uint64_t(c[pmu::kXFiltReserved]) + c[pmu::kXFiltOff] + c[pmu::kXDropFull] +
                     c[pmu::kXFeedback] + c[pmu::kXFiltDisabled] + c[pmu::kXFiltSecure] + c[pmu::kXTrained];
  if (uint32_t(settled) != c[pmu::kXAccepted]) {
    flag(strf("accounting: XLAT_EV_ACCEPTED %u, counters 65 to 71 sum to %llu after drain", c[pmu::kXAccepted],
              (unsigned long long)settled));
  }
  if (x.access_in != x.processed) {
    flag(strf("accounting: %llu MMU accesses entered the pipeline, %llu obs_acc records of the translation class",
              (unsigned long long)x.access_in, (unsigned long long)x.processed));
  }
  return !failed();
}

// =============================================================================
// Inputs for the next cycle
// =============================================================================

void Tb::pack_event(const L2Event& event) {
  ev_current_ = event;
  ev_bits_    = pack_event_bits(event);
}

void Tb::drive() {
  bool out_of_reset = !rst_low_ && reset_edges_ >= 3;

  // Events, offered from the first cycle out of reset. Directed events are
  // offered at once, outside the pacing.
  if (out_of_reset && pace_kind_ == Pace::Dependent) dispatch_dependent();
  if (out_of_reset && !ev_valid_ && (!direct_.empty() || pace_allows())) {
    L2Event event;
    if (next_event(event)) {
      pack_event(event);
      ev_valid_ = true;
    }
  }
  if (!out_of_reset) ev_valid_ = false;
  ev_noise_ = rng_.next() & ((1ull << 60) - 1);

  // L2 ports, with noise on credit and probe answers in reset when asked
  l2_.drive(edge_ + 1);
  if (out_of_reset) {
    credit_in_    = l2_.credit_pulse();
    probe_rsp_in_ = l2_.probe_valid();
    probe_hit_in_ = l2_.probe_hit();
  } else {
    credit_in_    = reset_noise_ && rng_.chance(0.5);
    probe_rsp_in_ = reset_noise_ && rng_.chance(0.5);
    probe_hit_in_ = rng_.chance(0.5);
  }

  // MMU, which is not reset with the block
  dispatch_mmu();
  mmu_.drive(edge_ + 1);
  mmu_ready_in_ = mmu_reset_left_ ? false : mmu_.pf_ready();
  mmu_noise_    = rng_.next() & ((1ull << 60) - 1);

  // Metadata memory
  if (!rst_low_) mem_.drive(edge_);
  apply_pins();
}

// Pins from the current state, without advancing any model
void Tb::apply_pins() {
  Vwry_top& t = *top_;
  t.scan_mode_i = 0;
  t.ev_valid_i = ev_valid_;
  t.ev_i       = ev_valid_ ? ev_bits_ : ev_noise_;

  t.mmu_ev_valid_i = mmu_ev_valid_;
  t.mmu_ev_i       = mmu_ev_valid_ ? mmu_bits_ : mmu_noise_;
  t.mmu_pf_ready_i = mmu_ready_in_;

  t.pf_ready_i        = l2_.pf_ready();
  t.probe_req_ready_i = l2_.probe_ready();
  t.pf_credit_i       = credit_in_;
  t.probe_rsp_valid_i = probe_rsp_in_;
  t.probe_rsp_hit_i   = probe_hit_in_;

  const AxiDrive& m = mem_.out();
  t.m_axi_arready_i = m.arready;
  t.m_axi_awready_i = m.awready;
  t.m_axi_wready_i  = m.wready;
  t.m_axi_rvalid_i  = m.rvalid;
  t.m_axi_rid_i     = m.rid;
  for (unsigned w = 0; w < 4; w++) t.m_axi_rdata_i[w] = m.rdata[w];
  t.m_axi_rresp_i   = m.rresp;
  t.m_axi_rlast_i   = m.rlast;
  t.m_axi_bvalid_i  = m.bvalid;
  t.m_axi_bid_i     = m.bid;
  t.m_axi_bresp_i   = m.bresp;

  t.psel_i    = psel_;
  t.penable_i = penable_;
  t.pwrite_i  = pwrite_;
  t.paddr_i   = paddr_;
  t.pwdata_i  = pwdata_;
  t.pstrb_i   = 0xf;
  t.pprot_i   = 0;

  t.rst_ni = rst_low_ ? 0 : 1;
}

// =============================================================================
// Reset
// =============================================================================

void Tb::reset_assert() {
  rst_low_     = true;
  reset_edges_ = 0;
  ev_valid_    = false;
  apply_deferred(~0ull);
  accepted_.clear();
  issued_obs_.clear();
  issued_port_.clear();
  probes_out_  = 0;
  probe_wait_  = false;
  mem_.reset();
  l2_.reset_ports();
  lockstep_.reset();
  queue_check_.reset();
  counts_      = Counts();
  shed_new_seen_ = 0;
  in_flight_.clear();
  enabled_parts_ = 0;
  clears_seen_.clear();
  l2_holding_  = 0;
  most_held_   = 0;
  credits_now_ = 16;
  credits_due_ = 0;
  sampled_     = false;
  degree_      = 0;
  degree_check_.reset();
  degree_reported_ = 0;
  xdegree_check_.reset();
  xdegree_reported_ = 0;
  xcounts_     = XCounts();
  numbered_    = 0;
  xskid_.clear();
  mmu_seen_.clear();
  xin_flight_.clear();
  xpf_held_    = false;
  xpf_taken_.clear();
  xlat_en_     = false;
  xlat_measured_.assign(65536, false);
  status_read_edge_ = 0;
  walks_pending_ = 0;
  secure_train_ = false;
  irq_enable_   = 0;
  credit_in_    = false;
  probe_rsp_in_ = false;
  apply_pins();
  top_->eval();
}

void Tb::reset_release() {
  rst_low_     = false;
  reset_edges_ = 0;
  top_->rst_ni = 1;
}

void Tb::reset(unsigned cycles) {
  reset_assert();
  run(cycles);
  reset_release();
  while (in_reset() && !failed()) step();
  part_base_ = {};
  part_size_ = {{18, 18, 18, 18}};
  probe_on_  = true;
  probe_on_  = build_reg_ == 0 || feature(3);
  last_activity_ = edge_;
  last_progress_ = edge_;
}

// =============================================================================
// APB
// =============================================================================

Tb::ApbResult Tb::apb(bool write, uint32_t address, uint32_t data) {
  psel_     = true;
  penable_  = false;
  pwrite_   = write;
  paddr_    = address & 0xfff;
  pwdata_   = data;
  apb_done_ = false;
  apb_wait_ = 0;
  apply_pins();
  step();
  penable_ = true;
  apply_pins();
  while (!apb_done_ && apb_wait_ <= 16) step();
  psel_     = false;
  penable_  = false;
  apb_edge_ = edge_;
  apply_pins();
  return apb_result_;
}

uint32_t Tb::read(uint32_t address) {
  ApbResult result = apb(false, address, 0);
  if (result.error) flag(strf("apb: read of 0x%03x answered pslverr", address));
  if (address == reg::kStatus && !result.error) check_status(result.data);
  return result.data;
}

// STATUS against the model. Fences and completions may reach STATUS a few
// cycles away from their observation, so a read that close to a command,
// completion, bus error or partition write is not compared. CMD_BUSY is
// compared only where the model has no command at all, and BUSY is not
// compared for a partition whose further invalidate is free.
//
// SAMPLED and DEGREE are compared on every read with obs_sampled_o and
// obs_degree_o of the setup phase, the cycle before the access phase, as
// datasheet section 8.5 gives them.
void Tb::check_status(uint32_t seen) {
  uint64_t at = edge_;
  uint32_t state = uint32_t(apb_sampled_before_) | (apb_degree_before_ & 7u) << 1;
  status_modes_checked_++;
  status_read_edge_    = at;
  status_read_sampled_ = apb_sampled_;
  status_read_degree_  = apb_degree_;
  if ((seen & 0xFu) != state) {
    flag(strf("STATUS read at cycle %llu: SAMPLED %u DEGREE %u, obs_sampled_o %u and obs_degree_o %u in the "
              "setup phase (%u and %u in the access phase)", (unsigned long long)at, seen & 1u,
              (seen >> 1) & 7u, unsigned(apb_sampled_before_), apb_degree_before_, unsigned(apb_sampled_),
              apb_degree_));
  }
  if (((seen >> 17) & 7u) != apb_xdegree_before_) {
    flag(strf("STATUS read at cycle %llu: XLAT_DEGREE %u, obs_degree_o bits 5:3 %u in the setup phase",
              (unsigned long long)at, (seen >> 17) & 7u, apb_xdegree_before_));
  }
  defer([this, seen, at] {
    uint32_t expected = lockstep_.status();
    if (at <= status_edge_ + kStatusSettle) return;
    uint32_t mask = 0xFFF0 & ~lockstep_.status_free();
    if (!(expected >> 16)) mask |= 1u << 16;
    if ((seen & mask) != (expected & mask)) {
      flag(strf("STATUS read at cycle %llu: 0x%05x, the model expected 0x%05x (bits 0x%05x compared)",
                (unsigned long long)at, seen & mask, expected & mask, mask));
    }
    statuses_checked_++;
  });
}

void Tb::watch_status() {
  if (failed() || in_reset()) return;
  bool moved = sampled_ != status_read_sampled_ || degree_ != status_read_degree_;
  if (moved || edge_ >= status_read_edge_ + kStatusPeriod) read(reg::kStatus);
}

void Tb::write(uint32_t address, uint32_t value) {
  ApbResult result = apb(true, address, value);
  bool refused = result.error;
  uint64_t at = edge_;
  if (!refused) {
    degree_check_.write(address, value, at);
    xdegree_check_.write(address, value, at);
  }
  if (address == reg::kCmd || (address >= 0x040 && address < 0x080)) status_edge_ = edge_;
  defer([this, address, value, refused, at] {
    bool refused_expected = !lockstep_.write_reg(address, value, at, refused);
    if (refused_expected != refused) {
      flag(strf("apb: write of 0x%08x to 0x%03x %s, the model expected %s", value, address,
                refused ? "refused" : "accepted", refused_expected ? "a refusal" : "acceptance"));
    }
  });
  if (result.error) return;
  if (address >= reg::kPartCfg && address < reg::kPartCfg + 4 * reg::kPartStride &&
      (address - reg::kPartCfg) % reg::kPartStride == 0) {
    unsigned part = (address - reg::kPartCfg) / reg::kPartStride;
    bool     was  = (enabled_parts_ >> part) & 1;
    if ((value & 1) && !was) note_clear(false, part, at);
    enabled_parts_ = (value & 1) ? (enabled_parts_ | 1u << part) : (enabled_parts_ & ~(1u << part));
  }
  if (address == reg::kIssue) {
    credits_due_ = std::clamp<unsigned>(value & 31, 1, 31);
    lockstep_.issue_write(value);
  }
  if (address == reg::kIrqEnable) irq_enable_ = value & 0xff;
  if (address == reg::kCtrl) {
    probe_on_     = feature(3) && ((value >> 4) & 1);
    secure_train_ = (value >> 1) & 1;
    xlat_en_      = (value >> 6) & 1;
    if (xlat_en_) xlat_checked_ = true;
  }

  // An invalidate fences the partition's writes from the next cycle on
  if (address == reg::kCmd && ((value >> 2) & 3) == 2) mem_.fence_writes(value & 3, edge_ + 1);
}

PmuSnapshot Tb::read_pmu() {
  PmuSnapshot counters{};
  for (unsigned n = 0; n < pmu::kCount; n++) counters[n] = read(reg::kPmu + 4 * n);
  return counters;
}

// =============================================================================
// Configuration from the options
// =============================================================================

void Tb::configure() {
  static const std::pair<const char*, uint32_t> builds[] = {
    {"full", 0x1f}, {"no_mdpf", 0x1e}, {"no_thin", 0x1d},
    {"no_decay", 0x1b}, {"no_probe", 0x17}, {"no_vote", 0x0f},
  };
  build_reg_ = read(reg::kBuild);
  for (const auto& build : builds) {
    if (options_.build == build.first && build_reg_ != build.second) {
      flag(strf("BUILD register 0x%02x, expected 0x%02x for build %s", build_reg_, build.second,
                build.first));
    }
  }
  // Features follow the build when the register cannot be trusted
  for (const auto& build : builds) {
    if (options_.build == build.first) build_reg_ = build.second;
  }

  // Partition regions, 4 GB apart, programmed while disabled
  unsigned size = options_.part_size >= 0 ? unsigned(options_.part_size) : 18;
  for (unsigned p = 0; p < 4; p++) {
    uint64_t base    = uint64_t(p + 1) << 32;
    uint32_t offset  = reg::kPartBaseLo + p * reg::kPartStride;
    part_base_[p] = base;
    part_size_[p] = size;
    write(offset, uint32_t(base & 0xffffffc0u));
    write(offset + 4, uint32_t(base >> 32) & 0xfff);
    write(offset + 8, size << 8);
    mem_.set_region(p, base, size);
  }

  const Options& o = options_;
  uint32_t method = (o.hist & 15) | (o.sparsity & 15) << 4 | (o.batch & 7) << 8 | (o.degree & 7) << 12 |
                    uint32_t(o.thin_frac >= 0 ? o.thin_frac : 2) << 16 |
                    uint32_t(o.prune_limit >= 0 ? o.prune_limit : 4) << 20;
  write(reg::kMethod, method);
  if (o.rotate >= 0) write(reg::kFilter, uint32_t(o.rotate));
  if (o.epoch_len >= 0) write(reg::kEpochLen, uint32_t(o.epoch_len));
  if (o.decay_shift >= 0) write(reg::kDecay, uint32_t(o.decay_shift));
  if (o.credits >= 0 || o.stale >= 0 || o.mdpf_wait >= 0) {
    uint32_t issue = uint32_t(o.credits >= 0 ? o.credits : 16) |
                     uint32_t(o.stale >= 0 ? o.stale : 64) << 8 |
                     uint32_t(o.mdpf_wait >= 0 ? o.mdpf_wait : 16) << 16;
    write(reg::kIssue, issue);
  }
  for (unsigned p = 0; p < 4; p++) write(reg::kPartCfg + p * reg::kPartStride, size << 8 | 1);

  bool xlat_on = o.xlat_en >= 0 ? o.xlat_en != 0 : (!o.xgen.empty() || o.xsame);
  uint32_t ctrl = 1u | uint32_t(o.secure > 0) << 1 | uint32_t(o.order_ctx) << 2 |
                  uint32_t(o.mdpf != 0) << 3 | uint32_t(o.probe != 0) << 4 |
                  uint32_t(o.throttle != 0) << 5 | uint32_t(xlat_on) << 6;
  write(reg::kCtrl, ctrl);
  log(strf("configured: METHOD %08x CTRL %02x BUILD %02x", method, ctrl, build_reg_));
}
