// =============================================================================
// tb_tests.cpp : top-level tests, perf measurements and report
// =============================================================================
#include <algorithm>
#include <cmath>
#include <functional>
#include <map>
#include <unordered_map>
#include <unordered_set>

#include "Vwry_top.h"
#include "tb_env.h"
#include "wry_model.h"

namespace {

// =============================================================================
// Report helpers
// =============================================================================

struct Window {
  PmuSnapshot pmu{};
  bool        pmu_read = false;
  Tb::Counts  counts;
  Tb::XCounts xcounts;
  AxiStats    axi;
  L2Stats     l2;
};

// The counters are read only while the run is healthy, because a failed run
// no longer completes APB transfers
Window snapshot(Tb& tb) {
  Window window;
  window.pmu_read = !tb.failed();
  if (window.pmu_read) window.pmu = tb.read_pmu();
  window.counts = tb.counts();
  window.xcounts = tb.xcounts();
  window.axi    = tb.mem().stats();
  window.l2     = tb.l2().stats();
  return window;
}

double ratio(double numerator, double denominator) {
  return denominator > 0 ? numerator / denominator : 0.0;
}

struct Figures {
  uint64_t events     = 0;
  uint64_t misses     = 0;
  uint64_t useful     = 0;
  uint64_t late       = 0;
  uint64_t issued     = 0;
  uint64_t md_bytes   = 0;
  uint64_t row_access = 0;
  uint64_t drops      = 0;
  uint64_t shed_predict   = 0;
  uint64_t shed_train     = 0;   // member keys
  uint64_t shed_train_new = 0;
  uint64_t shed_batch     = 0;
  uint64_t processed  = 0;
  uint64_t sampled    = 0;
  bool     pmu_read   = false;

  double coverage() const { return ratio(useful, misses + useful); }
  double accuracy() const { return ratio(useful, issued); }
  double lateness() const { return ratio(late, useful); }
  double md_per_demand() const { return ratio(md_bytes, 64.0 * (misses + useful)); }
  double access_per_event() const { return ratio(row_access, events); }
  double full_share() const { return processed ? 1.0 - ratio(sampled, processed) : 0.0; }
};

Figures figures_between(const Window& from, const Window& to) {
  Figures f;
  f.events     = to.counts.accepted - from.counts.accepted;
  f.misses     = to.counts.by_type[0] - from.counts.by_type[0];
  f.useful     = to.counts.by_type[1] - from.counts.by_type[1];
  f.late       = to.counts.late - from.counts.late;
  f.issued     = to.counts.pf_issued - from.counts.pf_issued;
  f.md_bytes   = 64 * ((to.counts.ar - from.counts.ar) + (to.counts.aw - from.counts.aw));
  f.row_access = uint32_t(to.pmu[pmu::kDataAccess] - from.pmu[pmu::kDataAccess]);
  f.pmu_read   = from.pmu_read && to.pmu_read;
  f.drops      = to.counts.drops - from.counts.drops;
  f.shed_predict   = to.counts.shed_predict - from.counts.shed_predict;
  f.shed_train_new = to.counts.shed_train_new - from.counts.shed_train_new;
  f.shed_train     = to.counts.shed_train - from.counts.shed_train - f.shed_train_new;
  f.shed_batch     = to.counts.shed_batch - from.counts.shed_batch;
  f.processed  = to.counts.processed - from.counts.processed;
  f.sampled    = to.counts.processed_sampled - from.counts.processed_sampled;
  return f;
}

void print_figures(const char* label, const Figures& f) {
  std::string access = f.pmu_read ? strf("%.3f", f.access_per_event()) : std::string("unread");
  printf("figure %-7s events %llu  coverage %.3f  accuracy %.3f  lateness %.3f  metadata bytes per demand "
         "byte %.3f  row accesses per event %s  drops %llu  shed predicts %llu  shed member trainings %llu  "
         "shed new-key trainings %llu  shed batch triggers %llu  full mode %.3f\n",
         label, (unsigned long long)f.events, f.coverage(), f.accuracy(), f.lateness(), f.md_per_demand(),
         access.c_str(), (unsigned long long)f.drops, (unsigned long long)f.shed_predict,
         (unsigned long long)f.shed_train, (unsigned long long)f.shed_train_new,
         (unsigned long long)f.shed_batch, f.full_share());
}

// What keeps misses from becoming prefetched hits
void print_limits(const char* label, const Window& from, const Window& to) {
  auto pmu_delta = [&](unsigned n) { return (unsigned long long)uint32_t(to.pmu[n] - from.pmu[n]); };
  const Tb::Counts& a = from.counts;
  const Tb::Counts& b = to.counts;
  auto delta = [](uint64_t x, uint64_t y) { return (unsigned long long)(y - x); };
  uint64_t merged   = b.merges[0] - a.merges[0];
  uint64_t hits     = b.merge_hits - a.merge_hits;
  uint64_t filled   = merged - hits;
  uint64_t batches  = b.batches - a.batches;
  printf("limit  %-7s credits withheld %llu cycles; lines recent %llu, queue full %llu, probe hit %llu, stale "
         "%llu, flushed %llu, lost at the input buffer %llu\n",
         label, delta(a.credit_stall, b.credit_stall), delta(a.pf_outcome[1], b.pf_outcome[1]),
         delta(a.pf_outcome[2], b.pf_outcome[2]), delta(a.pf_outcome[3], b.pf_outcome[3]),
         delta(a.pf_outcome[4], b.pf_outcome[4]), delta(a.pf_outcome[5], b.pf_outcome[5]),
         delta(a.lines_lost, b.lines_lost));
  printf("limit  %-7s batches %llu, empty %llu (%.3f), lines per batch %.2f; merges %llu (hit %llu, filled "
         "%llu at mean age %.2f), too old for the history %llu, stale %llu, tag miss %llu\n",
         label, (unsigned long long)batches, delta(a.batches_empty, b.batches_empty),
         ratio(double(b.batches_empty - a.batches_empty), double(batches)),
         ratio(double(b.batch_lines - a.batch_lines), double(batches)), (unsigned long long)merged,
         (unsigned long long)hits, (unsigned long long)filled,
         ratio(double(b.merge_age_sum - a.merge_age_sum), double(filled)),
         delta(a.merge_too_old, b.merge_too_old), delta(a.merges[1], b.merges[1]), delta(a.merges[2], b.merges[2]));
  if (!from.pmu_read || !to.pmu_read) {
    printf("limit  %-7s counters unread, the run failed\n", label);
    return;
  }
  printf("limit  %-7s predicts %llu, metadata cache misses %llu (%.3f), shed %llu; trainings %llu, shed %llu "
         "member and %llu new-key; metadata prefetches sent %llu, hit %llu, read DRAM %llu, dropped for MSHRs "
         "%llu, lookups dropped %llu\n",
         label, pmu_delta(pmu::kPredicts), pmu_delta(pmu::kPredictMiss),
         ratio(double(pmu_delta(pmu::kPredictMiss)), double(pmu_delta(pmu::kPredicts))),
         pmu_delta(pmu::kShedPredict), pmu_delta(pmu::kTrainings), pmu_delta(pmu::kShedTrain),
         pmu_delta(pmu::kShedTrainNew),
         pmu_delta(pmu::kMdpfSent), pmu_delta(pmu::kMdpfHit), pmu_delta(pmu::kMdpfMiss),
         pmu_delta(pmu::kMdpfDropMshr), pmu_delta(pmu::kMdpfDropWait));
}

// Targets are printed whatever the outcome, with the make target that ran them
bool report_target(Tb& tb, const std::string& name, double value, const char* relation,
                   double limit, const std::string& unit) {
  if (tb.failed()) {
    printf("target %-44s not measured, the run failed  (make %s)\n", name.c_str(), tb.options().target.c_str());
    return false;
  }
  bool met = std::string(relation) == "<=" ? value <= limit
           : std::string(relation) == "<"  ? value < limit
           : std::string(relation) == ">=" ? value >= limit
           : false;
  printf("target %-44s %10.3f %s %-8.3g %-10s %s  (make %s)\n", name.c_str(), value, relation,
         limit, unit.c_str(), met ? "met" : "MISSED", tb.options().target.c_str());
  if (!met) tb.flag(strf("target missed: %s %.3f, required %s %g", name.c_str(), value, relation, limit));
  return met;
}

void target_not_measured(Tb& tb, const std::string& name, const std::string& why) {
  printf("target %-44s not measured, %s  (make %s)\n", name.c_str(), why.c_str(), tb.options().target.c_str());
  tb.flag(strf("target %s not measured: %s", name.c_str(), why.c_str()));
}

// =============================================================================
// Run loop pieces
// =============================================================================

// Step until the trace stops or runs out
void run_traffic(Tb& tb) {
  while (!tb.failed() && !tb.traffic_done()) {
    tb.step();
    tb.watch_status();
  }
}

// Step until a number of further events has been accepted
void run_events(Tb& tb, uint64_t events) {
  uint64_t target = tb.counts().accepted + events;
  while (!tb.failed() && tb.counts().accepted < target && !tb.traffic_done()) tb.step();
}

void wait_until(Tb& tb, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = tb.now();
  while (!tb.failed() && !done()) {
    if (tb.now() - start > limit) {
      tb.fail(strf("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what.c_str()));
      return;
    }
    tb.step();
  }
}

std::unique_ptr<TraceGen> build_trace(Tb& tb, const std::string& spec, uint64_t seed) {
  std::string error;
  auto trace = make_trace(spec, seed, error);
  if (!trace) tb.fail("trace: " + error);
  return trace;
}

// =============================================================================
// End-of-run checks
// =============================================================================

void check_counter(Tb& tb, unsigned index, uint64_t expected, const PmuSnapshot& counters,
                   const char* source) {
  uint32_t value = counters[index];
  if (value != uint32_t(expected)) {
    tb.flag(strf("PMU %s is %u, %s counted %llu", pmu::kNames[index], value, source,
                 (unsigned long long)uint32_t(expected)));
  }
}

}  // namespace

bool Tb::end_checks(const PmuSnapshot& c) {
  const Counts& n = counts_;

  // Without L2 events every metadata prefetch is of a translation row
  if (!n.accepted && xcounts_.accepted && c[pmu::kMdpfSent]) {
    hit("translation metadata prefetch sent", c[pmu::kMdpfSent]);
  }

  // Counts the harness makes at the ports
  check_counter(*this, pmu::kAccepted, n.accepted, c, "the harness");
  check_counter(*this, pmu::kDropFull, n.drops, c, "obs_drop_o");
  check_counter(*this, pmu::kFiltReserved, n.by_type[3], c, "the harness");
  check_counter(*this, pmu::kFiltDisabled, n.filt_disabled, c, "obs_part_off_o at acceptance");
  check_counter(*this, pmu::kFiltSecure, n.filt_secure, c, "the harness");
  check_counter(*this, pmu::kFeedback, n.by_type[2], c, "the harness");
  check_counter(*this, pmu::kTrained, n.processed, c, "obs_acc");
  check_counter(*this, pmu::kShedPredict, n.shed_predict, c, "obs_acc");
  check_counter(*this, pmu::kShedTrainNew, n.shed_train_new, c, "the model on obs_acc");
  check_counter(*this, pmu::kShedBatch, n.shed_batch, c, "obs_acc");
  uint32_t shed_trainings = c[pmu::kShedTrain] + c[pmu::kShedTrainNew];
  if (shed_trainings != uint32_t(n.shed_train)) {
    flag(strf("PMU SHED_TRAIN plus SHED_TRAIN_NEW is %u, obs_acc shed %llu trainings", shed_trainings,
              (unsigned long long)n.shed_train));
  }
  check_counter(*this, pmu::kPfUseful, n.by_type[1], c, "the harness");
  check_counter(*this, pmu::kPfLate, n.late, c, "the harness");
  check_counter(*this, pmu::kPfUnused, n.by_type[2], c, "the harness");
  check_counter(*this, pmu::kPfIssued, n.pf_issued, c, "the harness");
  check_counter(*this, pmu::kBusErrors, n.bus_errors, c, "the AXI model");
  check_counter(*this, pmu::kModeChanges, n.mode_changes, c, "obs_sampled_o");

  // Accounting with nothing in flight
  uint64_t classified = uint64_t(c[pmu::kTrained]) + c[pmu::kFeedback] + c[pmu::kFiltDisabled] +
                        c[pmu::kFiltSecure] + c[pmu::kFiltReserved] + c[pmu::kDropFull];
  if (uint32_t(classified) != c[pmu::kAccepted]) {
    flag(strf("accounting: %u accepted, %llu trained, feedback, filtered or dropped after drain",
              c[pmu::kAccepted], (unsigned long long)classified));
  }
  if (n.access_in != n.processed + n.drops) {
    flag(strf("accounting: %llu accesses accepted, %llu processed and %llu dropped after drain",
              (unsigned long long)n.access_in, (unsigned long long)n.processed, (unsigned long long)n.drops));
  }

  // Counters the model knows exactly
  unsigned compared = 0;
  std::string with_model, unchecked;
  for (unsigned i = 0; i < pmu::kCount; i++) {
    if (!lockstep_.pmu_known(i)) {
      unchecked += std::string(unchecked.empty() ? "" : " ") + pmu::kNames[i];
      continue;
    }
    compared++;
    with_model += std::string(with_model.empty() ? "" : " ") + pmu::kNames[i];
    uint32_t expected = lockstep_.pmu(i);
    uint32_t slack    = lockstep_.pmu_slack(i);
    if (c[i] > expected || expected - c[i] > slack) {
      if (slack) {
        flag(strf("PMU %s is %u, the model expects %u to %u", pmu::kNames[i], c[i], expected - slack, expected));
      } else {
        flag(strf("PMU %s is %u, the model expects %u", pmu::kNames[i], c[i], expected));
      }
    }
  }
  printf("check  PMU counters against the model: %u compared (%s)\n", compared, with_model.c_str());
  printf("check  PMU counters not compared with the model: %s\n", unchecked.c_str());
  return !failed();
}

namespace {

// Drain, read the counters and close the run
void finish_run(Tb& tb, PmuSnapshot* counters = nullptr) {
  // A trace not yet used up would keep offering events during the reads
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  PmuSnapshot final_counters{};
  XPmuSnapshot xcounters{};
  if (!tb.failed()) {
    final_counters = tb.read_pmu();
    tb.end_checks(final_counters);
    // Release 1.0 leaves 0x200 to 0x23C unmapped, so the translation
    // counters are read only in runs that use translation
    if (tb.xcounts().accepted || tb.xlat_checked()) {
      xcounters = tb.read_xpmu();
      tb.end_xchecks(xcounters);
      tb.lockstep().check_xlat_counters(xcounters);
    }
  }

  // A stopped run leaves accesses unreported, which is no divergence
  if (!tb.failed()) tb.lockstep().finish();
  const Options& o = tb.options();
  if (o.max_drops != ~0u && tb.counts().drops > o.max_drops) {
    tb.flag(strf("%llu accesses dropped, at most %u allowed", (unsigned long long)tb.counts().drops, o.max_drops));
  }
  uint64_t shed = tb.counts().shed_predict + tb.counts().shed_train;
  if (shed < o.min_shed) {
    tb.flag(strf("%llu requests shed, at least %u required", (unsigned long long)shed, o.min_shed));
  }
  if (tb.counts().pf_issued < o.min_pf) {
    tb.flag(strf("%llu prefetches taken by the L2, at least %u required", (unsigned long long)tb.counts().pf_issued,
                 o.min_pf));
  }
  uint64_t taken = tb.lockstep().merges_judged().stale_taken;
  if (taken < o.min_taken) {
    tb.flag(strf("%llu rows judged stale at a taken key-list slot, at least %u required",
                 (unsigned long long)taken, o.min_taken));
  }
  if (!tb.failed()) {
    const PmuSnapshot& c = final_counters;
    printf("pmu    accepted %u trained %u keys %u (new %u) predicts %u (hit %u) trainings %u fills %u "
           "writebacks %u data accesses %u batches %u issued %u shed predicts %u member trainings %u new-key "
           "trainings %u batch triggers %u wb discarded %u\n",
           c[pmu::kAccepted], c[pmu::kTrained], c[pmu::kKeys], c[pmu::kKeysNew], c[pmu::kPredicts],
           c[pmu::kPredictHit], c[pmu::kTrainings], c[pmu::kFills], c[pmu::kWritebacks],
           c[pmu::kDataAccess], c[pmu::kBatches], c[pmu::kPfIssued], c[pmu::kShedPredict],
           c[pmu::kShedTrain], c[pmu::kShedTrainNew], c[pmu::kShedBatch], c[pmu::kWbDiscard]);
  }
  if (!tb.failed() && (tb.xcounts().accepted || tb.xlat_checked())) {
    const XPmuSnapshot& x = xcounters;
    printf("pmu    translation:");
    for (unsigned n = 0; n < pmu::kXCount; n++) printf(" %s %u", pmu::kXNames[n], x[n]);
    printf("\n");
  }

  // Requirements of the translation options
  const Tb::XCounts& x = tb.xcounts();
  const std::pair<uint64_t, std::pair<unsigned, const char*>> wanted[] = {
    {x.pf_issued, {o.min_xpf, "translation prefetches taken"}},
    {x.drops, {o.min_xdrops, "MMU events dropped at a full translation skid buffer"}},
    {x.share_cycles, {o.min_xshare, "cycles with 4 translation requests in flight"}},
    {x.shed_predict + x.shed_train, {o.min_xshed, "translation requests shed"}},
  };
  for (const auto& entry : wanted) {
    if (entry.first < entry.second.first) {
      tb.flag(strf("%llu %s, at least %u required", (unsigned long long)entry.first, entry.second.second,
                   entry.second.first));
    }
  }
  if (o.no_data_shed) {
    uint64_t shed = 0;
    for (size_t pass = 1; pass < tb.passes().size(); pass++) {
      shed += tb.passes()[pass].shed_predict + tb.passes()[pass].shed_train;
    }
    if (shed) tb.flag(strf("%llu data requests shed after the first pass", (unsigned long long)shed));
  }
  if (o.no_xdrops && x.drops) tb.flag(strf("%llu MMU events dropped", (unsigned long long)x.drops));
  bool xtraffic = !o.xgen.empty() || o.xsame;
  if (xtraffic && !x.accepted) tb.flag("no MMU event accepted");
  if (xtraffic && tb.xlat_enabled() && !x.entered) tb.flag("no MMU event entered the pipeline");
  if (counters) *counters = final_counters;
}

// Figures of the translation class, printed by every run with MMU traffic
void print_xlat(Tb& tb) {
  const Tb::XCounts& x = tb.xcounts();
  if (!x.accepted && !tb.xlat_checked()) return;
  const MmuStats& m = tb.mmu().stats();
  uint64_t misses = x.by_type[0], useful = x.by_type[1], unused = x.by_type[2];
  printf("xlat   MMU events accepted %llu, filtered reserved %llu, filtered off %llu, dropped %llu, entered %llu "
         "(waited %llu, mean wait %.2f), feedback %llu, filtered disabled %llu secure %llu, processed %llu\n",
         (unsigned long long)x.accepted, (unsigned long long)x.filt_reserved, (unsigned long long)x.filt_off,
         (unsigned long long)x.drops, (unsigned long long)x.entered, (unsigned long long)x.waited,
         ratio(double(x.wait_sum), double(x.waited)), (unsigned long long)x.feedback,
         (unsigned long long)x.filt_disabled, (unsigned long long)x.filt_secure, (unsigned long long)x.processed);
  printf("xlat   translations %llu, TLB hits %llu, walks %llu, prefetch buffer hits %llu (late %llu), evicted "
         "unused %llu, prefetches taken %llu (redundant %llu), held by ready %llu cycles\n",
         (unsigned long long)m.translations, (unsigned long long)m.tlb_hits, (unsigned long long)m.walks,
         (unsigned long long)m.useful, (unsigned long long)m.late, (unsigned long long)m.unused,
         (unsigned long long)m.prefetches, (unsigned long long)m.redundant, (unsigned long long)x.pf_held);
  printf("xlat   lines taken %llu, stale %llu, flushed %llu at the queue; recent %llu, queue full %llu, flushed %llu "
         "at the line check; batches %llu; requests shed %llu predicts %llu trainings; share reached %llu cycles; "
         "skid buffer full %llu cycles, peak %llu; most in flight %llu\n",
         (unsigned long long)x.rec_outcome[0], (unsigned long long)x.rec_outcome[4],
         (unsigned long long)x.rec_outcome[5], (unsigned long long)x.line_drops[1],
         (unsigned long long)x.line_drops[2], (unsigned long long)x.line_drops[5], (unsigned long long)x.batches,
         (unsigned long long)x.shed_predict, (unsigned long long)x.shed_train, (unsigned long long)x.share_cycles,
         (unsigned long long)x.skid_full, (unsigned long long)x.most_skid, (unsigned long long)x.most_in_flight);
  std::string latency = x.latency_count
    ? strf("mean %.2f max %llu over %llu batches", ratio(double(x.latency_sum), double(x.latency_count)),
           (unsigned long long)x.latency_max, (unsigned long long)x.latency_count)
    : std::string("not measured");
  printf("figure xlat    coverage of TLB misses %.3f  accuracy %.3f  lateness %.3f  key-to-prefetch latency %s  "
         "mode %s  degree %u  translation degree %u\n",
         ratio(double(useful), double(misses + useful)), ratio(double(useful), double(useful + unused)),
         ratio(double(x.late), double(useful)), latency.c_str(), tb.sampled() ? "sampled" : "full", tb.degree(),
         tb.xdegree());
  const DegreeCheck& degree = tb.xdegree_check();
  printf("check  translation degree changes %llu, epoch ends judged %llu, returns judged %llu, %llu failures\n",
         (unsigned long long)degree.changes(), (unsigned long long)degree.ends_judged(),
         (unsigned long long)degree.exits_judged(), (unsigned long long)degree.failures());
}

void print_common(Tb& tb) {
  const Tb::Counts& n = tb.counts();
  const AxiStats&   a = tb.mem().stats();
  printf("count  events %llu (miss %llu, prefetch hit %llu, unused %llu), dropped %llu, shed predicts %llu, "
         "shed member trainings %llu, shed new-key trainings %llu, shed batch triggers %llu, batches %llu, "
         "prefetches %llu, probes %llu\n",
         (unsigned long long)n.accepted, (unsigned long long)n.by_type[0],
         (unsigned long long)n.by_type[1], (unsigned long long)n.by_type[2],
         (unsigned long long)n.drops, (unsigned long long)n.shed_predict,
         (unsigned long long)(n.shed_train - n.shed_train_new), (unsigned long long)n.shed_train_new,
         (unsigned long long)n.shed_batch, (unsigned long long)n.batches,
         (unsigned long long)n.pf_issued, (unsigned long long)n.probes);
  printf("count  AXI reads %llu, writes %llu, errors %llu, most outstanding %u reads %u writes, "
         "interleaved beats %llu, writes accepted after their fence %llu\n",
         (unsigned long long)a.reads, (unsigned long long)a.writes, (unsigned long long)a.errors,
         a.max_reads, a.max_writes, (unsigned long long)a.interleaved, (unsigned long long)a.late_fenced);
  printf("mode   accesses processed %llu, in sampled mode %llu (%.3f), changes %llu, %s at the end, "
         "%llu cycles sampled\n",
         (unsigned long long)n.processed, (unsigned long long)n.processed_sampled,
         ratio(double(n.processed_sampled), double(n.processed)), (unsigned long long)n.mode_changes,
         tb.sampled() ? "sampled" : "full", (unsigned long long)n.sampled_cycles);
  printf("model  accesses %llu, batches compared %llu, rows compared %llu\n",
         (unsigned long long)tb.lockstep().accesses(), (unsigned long long)tb.lockstep().batches(),
         (unsigned long long)tb.lockstep().rows_checked());
  Lockstep::MergeJudged m = tb.lockstep().merges_judged();
  printf("model  rows merged %llu (into a later key of the line %llu), stale %llu (entry reallocated %llu, "
         "no congruent key listed %llu, key-list slot taken %llu), tag miss %llu\n",
         (unsigned long long)m.merged, (unsigned long long)m.alias_merged,
         (unsigned long long)(m.stale_moved + m.stale_gone + m.stale_taken), (unsigned long long)m.stale_moved,
         (unsigned long long)m.stale_gone, (unsigned long long)m.stale_taken, (unsigned long long)m.tag_miss);
  tb.print_invariants();
  const wry::CreditLedger& ledger = tb.lockstep().credits();
  printf("check  credits: CREDITS %u at the end, the L2 held at most %u prefetches (model ledger %u), %llu "
         "credits returned, %llu offers withdrawn by a CREDITS write, %llu credit pulses with none outstanding\n",
         tb.credits_in_force(), tb.most_held(), ledger.most_outstanding(), (unsigned long long)n.credits_back,
         (unsigned long long)n.pf_withdrawn, (unsigned long long)ledger.ignored_pulses());
  const DegreeCheck& degree = tb.degree_check();
  printf("check  STATUS read %llu times, SAMPLED and DEGREE compared on each; degree changes %llu, epoch ends "
         "judged %llu, returns to full mode judged %llu, against the rules of 5.1, %llu failures\n",
         (unsigned long long)tb.status_modes_checked(), (unsigned long long)degree.changes(),
         (unsigned long long)degree.ends_judged(), (unsigned long long)degree.exits_judged(),
         (unsigned long long)degree.failures());
  if (a.interleaved) tb.hit("read beats interleaved across IDs", a.interleaved);
  std::array<uint64_t, 4> behind = tb.lockstep().trainings_behind_other_class();
  uint64_t mixed = behind[0] + behind[1] + behind[2] + behind[3];
  if (mixed) tb.hit("training queued behind the other class on its row", mixed);
  if (a.overlap_reads) tb.hit("read issued with a write in flight", a.overlap_reads);
  for (const auto& point : tb.cover()) {
    printf("cover  %-40s %llu\n", point.first.c_str(), (unsigned long long)point.second);
  }
  print_xlat(tb);
  if (!tb.xlat_checked()) printf("check  translation degree not checked, CTRL.XLAT_EN was never set\n");
  std::string divergence = tb.lockstep().divergence();
  printf("divergence %s\n", divergence.empty() ? "none" : divergence.c_str());
}

// =============================================================================
// Row checks after a flush
// =============================================================================

// Flush a partition and wait for its completion
bool flush_partition(Tb& tb, unsigned part) {
  tb.write(reg::kIrqEnable, 0x0f);
  tb.expect_walk(part);
  tb.write(reg::kCmd, part | 1u << 2);
  wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "flush completion");
  if (tb.failed()) return false;
  tb.clear_walks_done();
  tb.write(reg::kIrqStatus, 1u << part);
  tb.drain();
  return !tb.failed();
}

// Every DRAM row of a partition, and every row an access of it could have
// trained, against the model's row
void compare_partition(Tb& tb, unsigned part, const char* after) {
  std::unordered_set<uint32_t> rows;
  for (const auto& entry : tb.mem().rows()) {
    uint64_t address = entry.first << 6;
    if (tb.mem().part_of(address) == int(part)) rows.insert(uint32_t(tb.mem().row_index(part, address)));
  }
  for (uint32_t index : tb.rows_touched(part)) rows.insert(index);
  unsigned compared = 0, differ = 0;
  for (uint32_t index : rows) {
    RowBytes expected = tb.lockstep().row(part, index);
    RowBytes stored   = tb.mem().read_row(tb.part_base(part) + 64ull * index);
    expected[63] &= 0x0f;
    stored[63] &= 0x0f;
    compared++;
    if (expected != stored && differ++ == 0) {
      tb.flag(strf("after %s, row %u of partition %u in DRAM is {%s}, the model has {%s}", after, index, part,
                   row_text(stored).c_str(), row_text(expected).c_str()));
    }
  }
  printf("check  %s of partition %u: %u rows compared with the model, %u differ\n", after, part, compared, differ);
}

// =============================================================================
// New keys and their rows
// =============================================================================

// Key filter of the specification: two banks of 512 words, three bits a line
class SpecFilter {
public:
  bool query(uint64_t line, unsigned part, unsigned ns) const {
    Hash h = hash(line, part, ns);
    for (unsigned bank = 0; bank < 2; bank++) {
      if (valid_[bank][h.word] && (words_[bank][h.word] & h.bits) == h.bits) return true;
    }
    return false;
  }

  void clear() {
    for (auto& bank : valid_) bank.fill(false);
    active_ = 0;
    count_  = 0;
  }

  void insert(uint64_t line, unsigned part, unsigned ns, unsigned rotate) {
    Hash h = hash(line, part, ns);
    if (!valid_[active_][h.word]) words_[active_][h.word] = 0;
    valid_[active_][h.word] = true;
    words_[active_][h.word] |= h.bits;
    if (++count_ >= rotate) {
      active_ ^= 1;
      valid_[active_].fill(false);
      count_ = 0;
    }
  }

private:
  struct Hash {
    unsigned word;
    uint64_t bits;
  };

  static Hash hash(uint64_t line, unsigned part, unsigned ns) {
    uint64_t x = (line & ((1ull << 38) - 1)) | uint64_t(ns & 1) << 38 | uint64_t(part & 3) << 39;
    auto f = [x](unsigned lsb, unsigned width) { return (x >> lsb) & ((1ull << width) - 1); };
    unsigned word = unsigned(f(0, 9) ^ f(9, 9) ^ f(18, 9) ^ f(27, 9) ^ f(36, 5));
    unsigned bit0 = unsigned(f(0, 6) ^ f(18, 6) ^ f(35, 6));
    unsigned bit1 = unsigned(f(6, 6) ^ f(24, 6) ^ (f(30, 5) << 1 | f(17, 1)));
    unsigned bit2 = unsigned(f(12, 6) ^ f(30, 6) ^ f(5, 6));
    return {word, 1ull << bit0 | 1ull << bit1 | 1ull << bit2};
  }

  std::array<std::array<uint64_t, 512>, 2> words_{};
  std::array<std::array<bool, 512>, 2>     valid_{};
  unsigned                                 active_ = 0;
  unsigned                                 count_  = 0;
};

// After a flush, the row of every new key whose training was queued holds the
// key's tag and each successor at its position. A new key enters the filter
// when its training is queued, H accesses of its entry later, and a shed
// training inserts nothing. A row that a later new key took over is skipped.
void check_new_key_rows(Tb& tb, const Options& o) {
  unsigned hist     = std::clamp(o.hist, 1u, 8u);
  unsigned sparsity = std::clamp(o.sparsity, 1u, 15u);
  unsigned rotate   = o.rotate > 0 ? unsigned(o.rotate) : 0x2000;
  const auto& accesses = tb.processed();

  // One allocation of a PC entry and its accesses
  struct Allocation {
    uint16_t pc = 0;
    uint8_t  part = 0;
    uint8_t  ns = 0;
    unsigned counter = 0;
    std::vector<size_t> order;
  };
  SpecFilter filter;
  std::unordered_map<unsigned, Allocation> entries;
  std::vector<bool> is_new(accesses.size(), false);
  std::vector<size_t> trained_by(accesses.size(), SIZE_MAX);
  std::unordered_map<size_t, std::vector<size_t>> successors;
  unsigned shed = 0, young = 0, lost = 0;

  // Key decisions and insertions in event order. A different PC in the
  // entry means a reallocation, which empties the history.
  for (size_t i = 0; i < accesses.size(); i++) {
    const Tb::Processed& access = accesses[i];
    Allocation& entry = entries[access.idx];
    if (entry.order.empty() || entry.pc != access.pc || entry.part != access.part || entry.ns != access.ns) {
      for (size_t j = entry.order.size() > hist ? entry.order.size() - hist : 0; j < entry.order.size(); j++) {
        if (is_new[entry.order[j]]) lost++;
      }
      entry = Allocation();
      entry.pc = access.pc;
      entry.part = access.part;
      entry.ns = access.ns;
    }

    if (access.filter_clear) filter.clear();
    if (filter.query(access.line, access.part, access.ns)) {
      entry.counter = 0;
    } else if (++entry.counter >= sparsity) {
      entry.counter = 0;
      is_new[i] = !access.sampled || spec_sampled_class(access.line);
    }

    size_t position = entry.order.size();
    entry.order.push_back(i);
    if (position < hist) continue;
    size_t trainee = entry.order[position - hist];
    if (!is_new[trainee]) continue;
    if (access.shed_train) {
      shed++;
      continue;
    }
    const Tb::Processed& owner = accesses[trainee];
    filter.insert(owner.line, owner.part, owner.ns, rotate);
    trained_by[trainee] = i;
    successors[trainee].assign(entry.order.end() - hist, entry.order.end());
  }
  for (auto& entry : entries) {
    const std::vector<size_t>& order = entry.second.order;
    for (size_t j = order.size() > hist ? order.size() - hist : 0; j < order.size(); j++) {
      if (is_new[order[j]]) young++;
    }
  }

  // The last trained new key of each row owns it
  std::unordered_map<uint64_t, size_t> owner;
  for (size_t i = 0; i < accesses.size(); i++) {
    if (trained_by[i] == SIZE_MAX) continue;
    const Tb::Processed& access = accesses[i];
    uint64_t row = uint64_t(access.part) << 32 | spec_row_index(access.line, access.ns, tb.part_size(access.part));
    if (owner.count(row) == 0 || trained_by[owner[row]] < trained_by[i]) owner[row] = i;
  }

  unsigned checked = 0, skipped = 0, missing = 0;
  for (const auto& entry : successors) {
    size_t i = entry.first;
    const Tb::Processed& key = accesses[i];
    uint32_t index = spec_row_index(key.line, key.ns, tb.part_size(key.part));
    if (owner[uint64_t(key.part) << 32 | index] != i) {
      skipped++;
      continue;
    }
    checked++;
    RowBytes row = tb.mem().read_row(tb.part_base(key.part) + 64ull * index);
    bool good = row_field(row, 484, 20) == spec_key_tag(key.line, key.ns);
    for (unsigned q = 1; q <= hist && good; q++) {
      uint64_t successor = accesses[entry.second[q - 1]].line;
      bool found = false;
      for (unsigned j = 0; j < 11 && !found; j++) {
        found = row_field(row, 44 * j, 38) == successor && row_field(row, 44 * j + 38, 3) == q - 1 &&
                row_field(row, 44 * j + 41, 3) != 0;
      }
      good = found;
    }
    if (!good && missing++ == 0) {
      tb.flag(strf("new key %010llx (pc %u) lacks its row or successors: row %u of partition %u is {%s}",
                   (unsigned long long)key.line, key.idx, index, key.part, row_text(row).c_str()));
    }
  }
  printf("check  new-key rows: %u checked, %u missing, %u taken over by a later key, %u trainings shed, %u "
         "entries reallocated before age H, %u without H successors\n",
         checked, missing, skipped, shed, lost, young);
  if (checked == 0) tb.flag("new-key rows: no key could be checked");
}

// =============================================================================
// Generator run, with per-pass and steady-state figures
// =============================================================================

// Every pass from the given one on must run in full mode and prefetch
bool check_full_passes(Tb& tb, unsigned from, unsigned passes) {
  bool good = true;
  const auto& counts = tb.passes();
  for (unsigned pass = from; pass < passes; pass++) {
    Tb::PassCounts c = pass < counts.size() ? counts[pass] : Tb::PassCounts();
    if (c.sampled) {
      tb.flag(strf("pass %u: %llu of %llu accesses processed in sampled mode", pass + 1,
                   (unsigned long long)c.sampled, (unsigned long long)c.processed));
      good = false;
    }
    if (!c.issued) {
      tb.flag(strf("pass %u issued no prefetch", pass + 1));
      good = false;
    }
  }
  return good;
}

void print_passes(Tb& tb) {
  const auto& counts = tb.passes();
  if (counts.size() < 2) return;
  for (size_t pass = 0; pass < counts.size(); pass++) {
    const Tb::PassCounts& c = counts[pass];
    printf("pass   %2zu  processed %7llu  sampled %7llu  misses %7llu  prefetch hits %7llu  late %6llu  "
           "issued %7llu  drops %5llu  shed predicts %5llu member %5llu new %5llu  coverage %.3f\n",
           pass + 1, (unsigned long long)c.processed, (unsigned long long)c.sampled, (unsigned long long)c.misses,
           (unsigned long long)c.useful, (unsigned long long)c.late, (unsigned long long)c.issued,
           (unsigned long long)c.drops, (unsigned long long)c.shed_predict,
           (unsigned long long)(c.shed_train - c.shed_train_new), (unsigned long long)c.shed_train_new,
           ratio(double(c.useful), double(c.useful + c.misses)));
  }
}

// With xsame the MMU walks the data trace itself, so every page equals a
// line and every context equals a PC hash
std::unique_ptr<TraceGen> build_xtrace(Tb& tb, const Options& o) {
  if (o.xsame) return build_trace(tb, o.xgen.empty() ? o.gen : o.xgen, o.seed);
  if (o.xgen.empty()) {
    tb.fail("translation test without --xgen or --xsame");
    return nullptr;
  }
  return build_trace(tb, o.xgen, o.seed + 1);
}

std::unique_ptr<TraceGen> build_data(Tb& tb, const Options& o) {
  if (o.gen == "none") return nullptr;
  return build_trace(tb, o.gen, o.seed);
}

int test_run(Tb& tb, const Options& o, bool efficiency_targets, bool warm = false) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  std::unique_ptr<TraceGen> xtrace;
  if (!o.xgen.empty() || o.xsame) {
    xtrace = build_xtrace(tb, o);
    if (!xtrace) return 1;
  }
  tb.reset();
  tb.configure();
  tb.keep_processed(o.key_check);
  tb.measure_xlat_latency(o.mmu.pf_ready >= 1.0);
  Window begin = snapshot(tb);
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());

  unsigned passes = trace->passes();
  unsigned start  = passes > o.window ? passes - o.window : 0;
  Window   steady = begin;
  if (start > 0) {
    if (warm) tb.set_pace("dep");
    tb.stop_at(start);
    run_traffic(tb);
    tb.pause_mmu(true);
    if (!tb.failed()) tb.drain();
    if (!tb.failed()) steady = snapshot(tb);
    tb.pause_mmu(false);
    tb.stop_at(0);
    if (warm) tb.set_pace(o.pace);
  } else if (warm) {
    tb.fail(strf("warm test needs more passes than the window of %u", o.window));
    return 1;
  }
  run_traffic(tb);
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  Window end = snapshot(tb);

  // Rows in DRAM after a flush of every partition that saw traffic
  if ((o.flush_check || o.key_check) && !tb.failed()) {
    for (unsigned part = 0; part < 4 && !tb.failed(); part++) {
      if (tb.rows_touched(part).empty()) continue;
      if (flush_partition(tb, part)) compare_partition(tb, part, "flush");
    }
    if (o.key_check && !tb.failed()) check_new_key_rows(tb, o);
  }
  finish_run(tb);

  print_common(tb);
  print_passes(tb);
  Figures whole = figures_between(begin, end);
  print_figures("whole", whole);
  print_limits("whole", begin, end);
  bool window_full = true;
  if (o.full_from) window_full = check_full_passes(tb, o.full_from - 1, passes);
  if (start > 0) {
    Figures window = figures_between(steady, end);
    printf("window last %u of %u passes\n", passes - start, passes);
    print_figures("window", window);
    print_limits("window", steady, end);
    if (efficiency_targets) {
      if (!window_full || window.sampled || !window.issued) {
        const char* why = "the window was not entirely in full mode while prefetching";
        target_not_measured(tb, "row accesses per event", why);
        target_not_measured(tb, "metadata DRAM bytes per demand byte", why);
      } else {
        report_target(tb, "row accesses per event", window.access_per_event(), "<=", 1.0, "");
        report_target(tb, "metadata DRAM bytes per demand byte", window.md_per_demand(), "<", 0.40, "");
      }
    }
  } else if (efficiency_targets) {
    tb.flag("efficiency targets need more passes than the window");
  }
  return 0;
}

// =============================================================================
// Perf 1: event rate with rows on chip
// =============================================================================

// A page chase beside the walk needs two whole passes of its own before the
// legs, and the data walk keeps running until then
constexpr unsigned kWarmPasses = 2;

// Data warm passes, with the MMU trace running beside them. The warm-up ends
// on the data stop point, never on the end of the MMU trace, because a run
// to the end of the MMU trace leaves only MMU events flowing for millions of
// cycles and no MMU event for the legs.
unsigned warm_throughput(Tb& tb, TraceGen& trace, TraceGen* xtrace) {
  unsigned passes = kWarmPasses;
  unsigned most   = trace.passes() / 4;
  tb.set_pace("every:2");
  tb.stop_at(passes);
  while (!tb.failed()) {
    if (xtrace) {
      while (!tb.failed() && !(tb.at_stop() && tb.l2_traffic_done())) {
        tb.step();
        tb.watch_status();
      }
    } else {
      run_traffic(tb);
    }
    if (!xtrace || xtrace->pass() >= kWarmPasses || tb.failed()) break;
    if (passes >= most) {
      tb.fail(strf("warm-up: the MMU trace finished %u of %u passes in %u data passes", xtrace->pass(),
                   kWarmPasses, passes));
      break;
    }
    tb.stop_at(++passes);
  }
  if (xtrace) tb.pause(true);
  if (!tb.failed()) tb.drain();
  tb.stop_at(0);
  return passes;
}

struct LegRun {
  uint64_t cycles       = 0;
  uint64_t translations = 0;
  uint64_t skid_peak    = 0;
};

// Offer the leg, taking the L2 skid peak of bits 20:16 of obs_req_o over
// the leg alone
LegRun run_leg(Tb& tb, uint64_t events) {
  LegRun   run;
  uint64_t start        = tb.now();
  uint64_t translations = tb.mmu().stats().translations;
  uint64_t target       = tb.counts().accepted + events;
  tb.pause(false);
  while (!tb.failed() && tb.counts().accepted < target && !tb.traffic_done()) {
    tb.step();
    run.skid_peak = std::max<uint64_t>(run.skid_peak, (uint32_t(tb.top().obs_req_o) >> 16) & 31);
  }
  run.cycles       = tb.now() - start;
  run.translations = tb.mmu().stats().translations - translations;
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  return run;
}

int test_throughput(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  std::unique_ptr<TraceGen> xtrace;
  if (!o.xgen.empty()) {
    xtrace = build_trace(tb, o.xgen, o.seed + 1);
    if (!xtrace) return 1;
  }
  unsigned xevery = 0;
  if (xtrace && sscanf(o.xpace.c_str(), "every:%u", &xevery) != 1) {
    tb.fail("throughput: MMU events need a fixed pace (--xpace every:N)");
    return 1;
  }
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());

  // Warm the working set
  uint64_t warm_start = tb.now();
  unsigned warm       = warm_throughput(tb, *trace, xtrace.get());
  if (!tb.failed()) {
    printf("perf   warm-up: %u data passes, %llu events, %llu MMU events, %llu cycles, %s mode at the end\n",
           warm, (unsigned long long)tb.counts().accepted, (unsigned long long)tb.xcounts().accepted,
           (unsigned long long)(tb.now() - warm_start), tb.sampled() ? "sampled" : "full");
  }

  struct Leg {
    const char* pace;
    const char* name;
    const char* label;
  };
  const Leg legs[] = {{"burst:32:32", "1 per cycle in bursts of 32", "burst"},
                      {"every:2", "1 per 2 cycles", "every2"}};
  for (const Leg& leg : legs) {
    if (tb.failed()) break;
    Window before = snapshot(tb);
    tb.set_pace(leg.pace);
    LegRun run = run_leg(tb, 100000);
    if (tb.failed()) break;
    Window after = snapshot(tb);
    print_figures(leg.label, figures_between(before, after));
    uint64_t events  = after.counts.accepted - before.counts.accepted;
    uint64_t drops   = after.counts.drops - before.counts.drops;
    uint32_t pmu_drop = after.pmu[pmu::kDropFull] - before.pmu[pmu::kDropFull];
    uint32_t hits    = after.pmu[pmu::kPredictHit] - before.pmu[pmu::kPredictHit];
    uint32_t misses  = after.pmu[pmu::kPredictMiss] - before.pmu[pmu::kPredictMiss];
    uint64_t sampled = after.counts.processed_sampled - before.counts.processed_sampled;
    uint64_t shed    = after.counts.data_shed - before.counts.data_shed;
    uint64_t xdrops  = after.xcounts.drops - before.xcounts.drops;
    uint64_t xevents = after.xcounts.accepted - before.xcounts.accepted;
    uint64_t xsampled = after.xcounts.processed_sampled - before.xcounts.processed_sampled;
    uint64_t shed_batch = after.counts.shed_batch - before.counts.shed_batch;
    uint32_t pmu_batch  = after.pmu[pmu::kShedBatch] - before.pmu[pmu::kShedBatch];
    bool     full_mode  = sampled == 0 && xsampled == 0;
    printf("perf   %s: %llu events, %llu dropped (PMU %u), %llu requests shed, %llu batch triggers shed (PMU %u), "
           "predict hits %u misses %u, %llu accesses in sampled mode, %llu cycles\n", leg.name,
           (unsigned long long)events, (unsigned long long)drops, pmu_drop, (unsigned long long)shed,
           (unsigned long long)shed_batch, pmu_batch, hits, misses, (unsigned long long)sampled,
           (unsigned long long)run.cycles);
    if (xtrace) {
      printf("perf   %s: %llu translations, %llu MMU events, %llu dropped, %llu translation accesses in sampled "
             "mode, %llu translation predicts and %llu trainings shed, %llu translation prefetches taken, L2 skid "
             "buffer peak %llu\n",
             leg.name, (unsigned long long)run.translations, (unsigned long long)xevents,
             (unsigned long long)xdrops, (unsigned long long)xsampled,
             (unsigned long long)(after.xcounts.shed_predict - before.xcounts.shed_predict),
             (unsigned long long)(after.xcounts.shed_train - before.xcounts.shed_train),
             (unsigned long long)(after.xcounts.pf_issued - before.xcounts.pf_issued),
             (unsigned long long)run.skid_peak);
      if (xevents == 0) tb.flag(strf("no MMU event accepted in the %s leg", leg.name));

      // One translation per pace slot, so a short count means the MMU trace
      // ran dry or the MMU port held events back
      if ((run.translations + 1) * xevery < run.cycles) {
        tb.flag(strf("%llu translations in the %llu cycles of the %s leg, below one per %u cycles",
                     (unsigned long long)run.translations, (unsigned long long)run.cycles, leg.name, xevery));
      }
      if (!full_mode) {
        target_not_measured(tb, std::string("MMU drops at ") + leg.name, "accesses were processed in sampled mode");
        target_not_measured(tb, std::string("L2 skid peak at ") + leg.name, "accesses were processed in sampled mode");
      } else {
        report_target(tb, std::string("MMU drops at ") + leg.name, double(xdrops), "<=", 0, "events");
        report_target(tb, std::string("L2 skid peak at ") + leg.name, double(run.skid_peak), "<=", 0, "accesses");
      }
    }
    printf("perf   %s: mode %s\n", leg.name,
           full_mode ? "full throughout" : strf("sampled for %llu data and %llu translation accesses",
                                                (unsigned long long)sampled, (unsigned long long)xsampled).c_str());
    if (events < 100000) tb.flag(strf("only %llu of 100000 events offered", (unsigned long long)events));
    if (pmu_drop != uint32_t(drops)) {
      tb.flag(strf("EV_DROP_FULL rose by %u, obs_drop_o pulsed %llu times", pmu_drop, (unsigned long long)drops));
    }
    if (pmu_batch != uint32_t(shed_batch)) {
      tb.flag(strf("SHED_BATCH rose by %u, obs_acc shed %llu batch triggers", pmu_batch,
                   (unsigned long long)shed_batch));
    }

    // Requests and batch triggers are both judged with rows on chip
    for (unsigned kind = 0; kind < 3; kind++) {
      static const char* const prefixes[] = {"drops at ", "sheds at ", "batch sheds at "};
      std::string name = std::string(prefixes[kind]) + leg.name;
      if (!full_mode) {
        target_not_measured(tb, name, "accesses were processed in sampled mode");
      } else if (hits + misses == 0 || misses * 20 > hits + misses) {
        target_not_measured(tb, name, strf("rows were not on chip (predict hit rate %.3f)", ratio(hits, hits + misses)));
      } else if (kind == 0) {
        report_target(tb, name, double(drops), "<=", 0, "events");
      } else if (kind == 1) {
        report_target(tb, name, double(shed), "<=", 0, "requests");
      } else {
        report_target(tb, name, double(pmu_batch), "<=", 0, "triggers");
      }
    }
  }
  tb.pause(false);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Perf 2: first prefetch after a key event whose row is on chip
// =============================================================================

// Each access is settled before the next is offered, so a late batch is
// waited for and never missed. The wait bound is ten times the longest
// default DRAM read.
constexpr uint64_t kLatencySettle  = 4000;
constexpr size_t   kLatencyMinimum = 32;
constexpr uint64_t kLatencyLimit   = 12;

// obs_acc record of seq among those kept since index from
bool find_processed(const Tb& tb, unsigned seq, size_t& from, uint64_t* line) {
  const std::vector<Tb::Processed>& done = tb.processed();
  for (; from < done.size(); from++) {
    if (done[from].seq != (seq & 0xffffu)) continue;
    *line = done[from].line;
    return true;
  }
  return false;
}

// The walk is warmed up to its last pass. With an MMU trace beside it the
// warm-up ends on the data stop point, never on the end of the MMU trace,
// so that MMU events still flow through the measured pass. The page chase
// goes on alone until it has made two passes, and both sources are paused
// for the drain.
void warm_latency(Tb& tb, unsigned passes, TraceGen* xtrace) {
  tb.stop_at(passes - 1);
  if (!xtrace) {
    run_traffic(tb);
    tb.drain();
    return;
  }
  while (!tb.failed() && !(tb.at_stop() && tb.l2_traffic_done())) {
    tb.step();
    tb.watch_status();
  }
  while (!tb.failed() && xtrace->pass() < kWarmPasses && !tb.mmu_traffic_done()) {
    tb.step();
    tb.watch_status();
  }
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  tb.pause(false);
}

int test_latency(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  std::unique_ptr<TraceGen> xtrace;
  if (!o.xgen.empty()) {
    xtrace = build_trace(tb, o.xgen, o.seed + 1);
    if (!xtrace) return 1;
  }
  unsigned xevery = 0;
  if (xtrace && sscanf(o.xpace.c_str(), "every:%u", &xevery) != 1) {
    tb.fail("latency: MMU events need a fixed pace (--xpace every:N)");
    return 1;
  }
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());

  // Warm-up
  uint64_t warm_start = tb.now();
  warm_latency(tb, trace->passes(), xtrace.get());
  if (xtrace && !tb.failed()) {
    unsigned chased = tb.mmu_traffic_done() ? xtrace->passes() : xtrace->pass();
    printf("perf   warm-up: %u data passes, %llu events, %llu MMU events, MMU trace passes done %u, %llu cycles, %s "
           "mode at the end\n", trace->passes() - 1, (unsigned long long)tb.counts().accepted,
           (unsigned long long)tb.xcounts().accepted, chased, (unsigned long long)(tb.now() - warm_start),
           tb.sampled() ? "sampled" : "full");
    if (chased < kWarmPasses) {
      tb.flag(strf("warm-up: the MMU trace made %u of %u passes", chased, kWarmPasses));
    }
  }
  tb.keep_processed(true);
  uint64_t          pass_start     = tb.now();
  uint64_t          translations   = tb.mmu().stats().translations;
  const Tb::Counts  counts_before  = tb.counts();
  const Tb::XCounts xcounts_before = tb.xcounts();

  // Accesses of the last pass one at a time
  std::vector<uint64_t> samples;
  unsigned keys_on_chip = 0;
  unsigned without_prefetch = 0;
  unsigned by_merge = 0;
  unsigned keys_missed = 0;
  size_t   processed_from = 0;
  std::string slow;
  while (!tb.failed()) {
    Access access;
    if (!trace->next(access)) break;
    std::deque<L2Event> events;
    tb.l2().demand(access, tb.now(), events);
    if (events.empty()) continue;

    uint32_t keys_before   = tb.read(reg::kPmu + 4 * pmu::kKeys);
    uint32_t hits_before   = tb.read(reg::kPmu + 4 * pmu::kPredictHit);
    uint32_t misses_before = xtrace ? tb.read(reg::kPmu + 4 * pmu::kPredictMiss) : 0;
    uint64_t first = tb.counts().accepted;
    for (const L2Event& event : events) tb.push_event(event);
    uint64_t accepted = first + events.size();
    wait_until(tb, [&] { return tb.counts().accepted >= accepted; }, 1000, "event acceptance");
    if (tb.failed()) break;

    // The demand event comes last, after any unused-prefetch event
    uint64_t event_edge = tb.last_event_edge();
    unsigned seq        = tb.last_event_seq();
    uint64_t line       = 0;
    wait_until(tb, [&] { return find_processed(tb, seq, processed_from, &line); }, kLatencySettle,
               strf("the obs_acc record of seq %u", seq));
    if (tb.failed()) break;
    if (line != access.line) {
      tb.fail(strf("latency: seq %u is line %010llx, the access offered was %010llx", seq,
                   (unsigned long long)line, (unsigned long long)access.line));
      break;
    }
    wait_until(tb, [&] { return tb.lockstep().access_settled(seq); }, kLatencySettle,
               strf("the merge, batches and prefetches of seq %u", seq));
    if (tb.failed()) break;

    uint32_t keys    = tb.read(reg::kPmu + 4 * pmu::kKeys) - keys_before;
    uint32_t hits    = tb.read(reg::kPmu + 4 * pmu::kPredictHit) - hits_before;
    bool     on_chip = keys == 1 && hits == 1;

    // KEYS and PREDICT_HIT count both classes. Beside MMU events a data key
    // is taken as on chip when its predict was merged and no predict of
    // either class missed meanwhile.
    if (xtrace) {
      uint32_t misses = tb.read(reg::kPmu + 4 * pmu::kPredictMiss) - misses_before;
      const Tb::MergeSeen* merge = tb.merge_seen(uint16_t(seq));
      bool predicted = merge && merge->edge >= event_edge;
      on_chip = predicted && hits > 0 && misses == 0;
      keys_missed += predicted && misses > 0;
    }
    if (on_chip) {
      keys_on_chip++;

      // First issue over the trigger and merge batches of the access
      uint64_t issue = ~uint64_t(0);
      bool     merge = false;
      for (const Lockstep::BatchIssued& batch : tb.lockstep().batches_of(seq, event_edge)) {
        if (!batch.issued || batch.first_issue >= issue) continue;
        issue = batch.first_issue;
        merge = batch.after_merge;
      }
      if (issue == ~uint64_t(0)) {
        without_prefetch++;
      } else if (tb.first_pf_after(issue - 1) != issue) {
        tb.fail(strf("latency: the model issued a prefetch of seq %u at cycle %llu, pf_o shows no handshake there",
                     seq, (unsigned long long)issue));
        break;
      } else {
        samples.push_back(issue - event_edge);
        by_merge += merge;
        if (issue - event_edge > kLatencyLimit && slow.empty()) {
          slow = strf("seq %u, line %010llx, handshake at cycle %llu, first prefetch at cycle %llu%s", seq,
                      (unsigned long long)access.line, (unsigned long long)event_edge, (unsigned long long)issue,
                      merge ? " from the merge batch" : "");
        }
      }
    }

    // MMU events keep arriving, so the block is never quiet between accesses
    if (xtrace) tb.run(32);
    else tb.drain(16);
  }

  // Measured pass
  uint64_t cycles = tb.now() - pass_start;
  translations    = tb.mmu().stats().translations - translations;
  if (xtrace) {
    tb.pause(true);
    if (!tb.failed()) tb.drain();
  }
  const Tb::XCounts& x = tb.xcounts();
  uint64_t sampled    = tb.counts().processed_sampled - counts_before.processed_sampled;
  uint64_t xsampled   = x.processed_sampled - xcounts_before.processed_sampled;
  uint64_t xevents    = x.accepted - xcounts_before.accepted;
  bool     full_mode  = sampled == 0 && xsampled == 0;
  bool     mmu_flowed = true;
  printf("perf   key events with the row on chip %u, with a prefetch %zu\n", keys_on_chip, samples.size());
  printf("perf   latency measured on %zu key events (%u led by the merge batch), %u issued no prefetch\n",
         samples.size(), by_merge, without_prefetch);
  if (xtrace) {
    printf("perf   measured pass: %llu cycles, %llu translations, %llu MMU events accepted, %llu dropped, %llu "
           "translation prefetches taken, %u data keys left out for a predict miss of either class\n",
           (unsigned long long)cycles, (unsigned long long)translations, (unsigned long long)xevents,
           (unsigned long long)(x.drops - xcounts_before.drops),
           (unsigned long long)(x.pf_issued - xcounts_before.pf_issued), keys_missed);
    if (xevents == 0) {
      tb.flag("no MMU event accepted in the measured pass");
      mmu_flowed = false;
    }

    // One translation per pace slot, so a short count means the MMU trace
    // ran dry or the MMU port held events back
    if ((translations + 1) * xevery < cycles) {
      tb.flag(strf("%llu translations in the %llu cycles of the measured pass, below one per %u cycles",
                   (unsigned long long)translations, (unsigned long long)cycles, xevery));
      mmu_flowed = false;
    }
  }
  printf("perf   measured pass: mode %s\n",
         full_mode ? "full throughout" : strf("sampled for %llu data and %llu translation accesses",
                                              (unsigned long long)sampled, (unsigned long long)xsampled).c_str());

  if (tb.failed()) {
    target_not_measured(tb, "first prefetch after a key event", "the run stopped on a failure");
  } else if (!full_mode) {
    target_not_measured(tb, "first prefetch after a key event", "accesses were processed in sampled mode");
  } else if (!mmu_flowed) {
    target_not_measured(tb, "first prefetch after a key event",
                        strf("MMU events fell short of one per %u cycles in the measured pass", xevery));
  } else if (samples.size() < kLatencyMinimum) {
    target_not_measured(tb, "first prefetch after a key event",
                        strf("only %zu key events with the row on chip issued a prefetch, %zu required",
                             samples.size(), kLatencyMinimum));
  } else {
    uint64_t worst = *std::max_element(samples.begin(), samples.end());
    uint64_t best  = *std::min_element(samples.begin(), samples.end());
    double   mean  = 0;
    for (uint64_t s : samples) mean += double(s);
    mean /= double(samples.size());
    size_t over = std::count_if(samples.begin(), samples.end(), [](uint64_t s) { return s > kLatencyLimit; });
    printf("perf   latency cycles min %llu mean %.2f max %llu, %zu over %llu cycles%s%s\n", (unsigned long long)best,
           mean, (unsigned long long)worst, over, (unsigned long long)kLatencyLimit, slow.empty() ? "" : ", first ",
           slow.c_str());
    report_target(tb, "first prefetch after a key event", double(worst), "<=", double(kLatencyLimit), "cycles");
  }
  tb.set_trace(nullptr);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Perf 4: sampled mode on an uncorrelated trace and back
// =============================================================================

// Type 3 events up to the next epoch boundary. They are filtered at intake
// and change nothing but the epoch count, so a phase starts a whole epoch.
void align_to_epoch(Tb& tb, uint64_t epoch) {
  uint64_t pad = (epoch - tb.numbered() % epoch) % epoch;
  for (uint64_t i = 0; i < pad; i++) tb.push_event({3, false, 0x2a5a5a5a5ull + i, 0x0bad, 0, 1});
  uint64_t target = tb.counts().accepted + pad;
  wait_until(tb, [&] { return tb.counts().accepted >= target; }, 4 * pad + 1000, "epoch alignment");
}

int test_throttle(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  uint64_t epoch = uint64_t(o.epoch_len > 0 ? o.epoch_len : 0x4000);
  Window begin = snapshot(tb);

  struct Point {
    uint64_t events;
    uint32_t access;
    bool     sampled;
  };
  std::vector<Point> points;
  uint64_t phase_start[3] = {0, 0, 0};
  uint64_t enter_at = 0, exit_at = 0;
  bool     entered = false, sampled_at_resume = false;

  // With an offset, the last warm pass is placed so that the uncorrelated
  // phase starts that many events into an epoch. The pass length is taken as
  // the mean of the earlier warm passes.
  bool offset = o.phase_offset >= 0;
  if (offset) {
    TraceSpec spec;
    std::string error;
    unsigned warm = spec.parse(o.gen, error) ? unsigned(spec.get("warm", 0)) : 0;
    if (warm < 2) {
      tb.fail("--phase-offset needs a phase trace with at least 2 warm passes");
      return 1;
    }
    tb.stop_at(warm - 1);
    run_traffic(tb);
    tb.drain();
    uint64_t done  = tb.counts().accepted;
    uint64_t pass  = done / (warm - 1);
    uint64_t start = (done + pass) % epoch;
    uint64_t pad   = (uint64_t(o.phase_offset) % epoch + epoch - start) % epoch;
    for (uint64_t i = 0; i < pad; i++) tb.push_event({3, false, 0x2a5a5a5a5ull + i, 0x0bad, 0, 1});
    wait_until(tb, [&] { return tb.counts().accepted >= done + pad; }, 4 * pad + 1000, "epoch offset");
  }

  // Learn the pattern, then the uncorrelated phase, then the pattern again
  for (unsigned phase = 0; phase < 3 && !tb.failed(); phase++) {
    if (phase > 1 || (phase == 1 && !offset)) {
      tb.drain();
      align_to_epoch(tb, epoch);
    }
    phase_start[phase] = tb.counts().accepted;
    if (phase == 2) sampled_at_resume = tb.sampled();
    tb.stop_at(0, phase < 2 ? phase + 1 : 0);
    uint64_t next_point = tb.counts().accepted;
    bool     last       = tb.sampled();
    while (!tb.failed() && !tb.traffic_done()) {
      tb.step();
      uint64_t events = tb.counts().accepted;
      if (tb.sampled() != last) {
        last = tb.sampled();
        if (phase == 1 && last && !entered) {
          entered  = true;
          enter_at = events;
        }
        if (phase == 2 && !last && !exit_at) exit_at = events;
      }
      if (phase == 1 && events >= next_point) {
        next_point = events + 1024;
        points.push_back({events, tb.read(reg::kPmu + 4 * pmu::kDataAccess), tb.sampled()});
      }
    }
    printf("perf   phase %u from event %llu, %s at its end\n", phase, (unsigned long long)phase_start[phase],
           tb.sampled() ? "sampled" : "full");
  }
  finish_run(tb);
  print_common(tb);
  print_figures("whole", figures_between(begin, snapshot(tb)));

  // Row accesses per event in each mode of the uncorrelated phase
  double full_access = 0, full_events = 0, sampled_access = 0, sampled_events = 0;
  for (size_t i = 1; i < points.size(); i++) {
    const Point& a = points[i - 1];
    const Point& b = points[i];
    if (a.sampled != b.sampled) continue;
    (a.sampled ? sampled_access : full_access) += double(uint32_t(b.access - a.access));
    (a.sampled ? sampled_events : full_events) += double(b.events - a.events);
  }
  double full_rate    = ratio(full_access, full_events);
  double sampled_rate = ratio(sampled_access, sampled_events);
  printf("perf   uncorrelated phase: %.3f row accesses per event in full mode over %.0f events, %.3f in "
         "sampled mode over %.0f events\n", full_rate, full_events, sampled_rate, sampled_events);

  // Epoch boundaries passed from the start of a phase to the mode change
  auto epochs = [&](uint64_t start, uint64_t at) { return double(at / epoch - start / epoch); };
  printf("perf   sampled mode entered %llu events into the uncorrelated phase, full mode %llu events into the "
         "resumed pattern (epoch %llu events)\n",
         (unsigned long long)(enter_at ? enter_at - phase_start[1] : 0),
         (unsigned long long)(exit_at ? exit_at - phase_start[2] : 0), (unsigned long long)epoch);
  if (!enter_at) {
    target_not_measured(tb, "epochs to enter sampled mode", "sampled mode was never entered");
    target_not_measured(tb, "data-array access cut in sampled mode", "sampled mode was never entered");
    target_not_measured(tb, "epochs to return to full mode", "sampled mode was never entered");
    return 0;
  }
  if (offset) {
    uint64_t into = phase_start[1] % epoch;
    printf("perf   uncorrelated phase started %llu events into its epoch, %.2f epochs before the entry\n",
           (unsigned long long)into, double(enter_at - phase_start[1]) / double(epoch));
    if (into < epoch / 4 || into > 3 * epoch / 4) {
      target_not_measured(tb, "epochs to enter sampled mode",
                          strf("the phase started %llu events into its epoch, not near the middle",
                               (unsigned long long)into));
    } else {
      report_target(tb, "epochs to enter sampled mode", double(enter_at - phase_start[1]) / double(epoch), "<=", 2,
                    "epochs");
    }
  } else {
    report_target(tb, "epochs to enter sampled mode", epochs(phase_start[1], enter_at), "<=", 2, "epochs");
  }
  if (full_events < 1024 || sampled_events < 1024) {
    target_not_measured(tb, "data-array access cut in sampled mode", "too few events in one of the modes");
  } else {
    report_target(tb, "data-array access cut in sampled mode",
                  sampled_rate > 0 ? full_rate / sampled_rate : 1e9, ">=", 8, "times");
  }
  if (!sampled_at_resume) {
    target_not_measured(tb, "epochs to return to full mode", "the block left sampled mode before the pattern resumed");
  } else if (!exit_at) {
    report_target(tb, "epochs to return to full mode", 1e9, "<=", 2, "epochs");
  } else {
    report_target(tb, "epochs to return to full mode", epochs(phase_start[2], exit_at), "<=", 2, "epochs");
  }
  return 0;
}

// =============================================================================
// Perf 4 at a fixed port rate: sampled-mode saving
// =============================================================================

// The rate of --pace is judged against target 5, and the same trace at one
// event per 4 and per 8 cycles is printed with no target. Each leg starts
// from reset with a seed of its own, so its lines differ from those whose
// rows an earlier leg left in DRAM.
int test_throttle_rated(Tb& tb, const Options& o) {
  unsigned rated = 0;
  if (sscanf(o.pace.c_str(), "every:%u", &rated) != 1 || rated == 0) {
    tb.fail("throttle_rated needs a fixed rate (--pace every:N), not '" + o.pace + "'");
    return 1;
  }
  TraceSpec spec;
  std::string error;
  unsigned warm = spec.parse(o.gen, error) && spec.name == "phase" ? unsigned(spec.get("warm", 0)) : 0;
  if (warm < 2) {
    tb.fail("throttle_rated needs a phase trace with at least 2 warm passes");
    return 1;
  }
  uint64_t epoch = uint64_t(o.epoch_len > 0 ? o.epoch_len : 0x4000);
  constexpr uint64_t kPointEvents = 512;

  struct Point {
    Tb::Counts counts;
    uint32_t   access  = 0;
    bool       read    = false;
    bool       sampled = false;
    uint64_t   edge    = 0;
  };
  auto take_point = [&] {
    Point point;
    point.counts  = tb.counts();
    point.sampled = tb.sampled();
    point.edge    = tb.now();
    point.read    = !tb.failed();
    if (point.read) point.access = tb.read(reg::kPmu + 4 * pmu::kDataAccess);
    return point;
  };
  auto window_of = [](const Point& point) {
    Window window;
    window.counts = point.counts;
    window.pmu[pmu::kDataAccess] = point.access;
    window.pmu_read = point.read;
    return window;
  };
  auto rate_name = [](unsigned every) {
    return every == 1 ? std::string("1 event per cycle") : strf("1 event per %u cycles", every);
  };

  // Step the trace to its stop, reading DATA_ACCESS every kPointEvents events
  // and noting the first mode change
  auto run_points = [&](std::vector<Point>& points, uint64_t& changed_at) {
    uint64_t next    = tb.counts().accepted + kPointEvents;
    uint64_t changes = tb.counts().mode_changes;
    changed_at = 0;
    points.push_back(take_point());
    while (!tb.failed() && !tb.traffic_done()) {
      tb.step();
      tb.watch_status();
      if (!changed_at && tb.counts().mode_changes != changes) changed_at = tb.counts().accepted;
      if (tb.counts().accepted >= next) {
        next += kPointEvents;
        points.push_back(take_point());
        if (!changed_at && tb.counts().mode_changes != changes) changed_at = tb.counts().accepted;
      }
    }
  };

  // Points from index first on that keep its mode
  struct Span {
    size_t first = 0;
    size_t last  = 0;
  };
  auto span_from = [](const std::vector<Point>& points, size_t first) {
    Span span{first, first};
    while (span.last + 1 < points.size() &&
           points[span.last + 1].counts.mode_changes == points[first].counts.mode_changes) {
      span.last++;
    }
    return span;
  };

  struct Leg {
    unsigned every;
    uint64_t seed;
    bool     judged;
  };
  std::vector<Leg> legs = {{rated, o.seed, true}};
  for (unsigned every : {4u, 8u}) {
    if (every != rated) legs.push_back({every, o.seed + legs.size(), false});
  }

  for (const Leg& leg : legs) {
    if (tb.failed()) break;
    std::string rate = rate_name(leg.every);
    auto trace = build_trace(tb, o.gen, leg.seed);
    if (!trace) return 1;
    printf("perf   leg at %s, seed %llu\n", rate.c_str(), (unsigned long long)leg.seed);
    tb.reset();
    tb.configure();
    tb.pause(false);
    tb.set_pace(strf("every:%u", leg.every));
    Window begin = snapshot(tb);
    tb.set_trace(trace.get());

    // Correlated phase, judged from its second pass on
    tb.stop_at(1);
    run_traffic(tb);
    std::vector<Point> correlated;
    uint64_t           correlated_change = 0;
    tb.stop_at(0, 1);
    run_points(correlated, correlated_change);
    tb.drain();
    correlated.push_back(take_point());

    // Uncorrelated phase from an epoch boundary, read once more after the
    // drain so that accesses still in flight at its last event count
    align_to_epoch(tb, epoch);
    Window             uncorrelated_begin = snapshot(tb);
    uint64_t           phase_start        = tb.counts().accepted;
    std::vector<Point> points;
    uint64_t           enter_at = 0;
    tb.stop_at(0, 2);
    run_points(points, enter_at);
    uint64_t phase_events = tb.counts().accepted - phase_start;
    uint64_t phase_cycles = tb.now() - points.front().edge;
    tb.drain();
    points.push_back(take_point());
    Window uncorrelated_end = snapshot(tb);
    bool   entered = enter_at && !points.front().sampled;

    // The same lists again
    align_to_epoch(tb, epoch);
    Window             resumed_begin     = snapshot(tb);
    uint64_t           resume_start      = tb.counts().accepted;
    bool               sampled_at_resume = tb.sampled();
    std::vector<Point> resumed;
    uint64_t           exit_at = 0;
    tb.stop_at(0);
    run_points(resumed, exit_at);
    finish_run(tb);
    tb.set_trace(nullptr);
    if (leg.judged) print_common(tb);
    Window end = snapshot(tb);

    // Full mode runs from the start of the uncorrelated phase to its first
    // mode change, and sampled mode from the first point after the entry to
    // the next change or the end of the phase
    Span full{0, 0}, sampled{0, 0};
    if (!points.front().sampled) full = span_from(points, 0);
    for (size_t i = 0; i < points.size(); i++) {
      if (points[i].sampled) {
        sampled = span_from(points, i);
        break;
      }
    }
    Figures full_figures    = figures_between(window_of(points[full.first]), window_of(points[full.last]));
    Figures sampled_figures = figures_between(window_of(points[sampled.first]), window_of(points[sampled.last]));
    if (full.first == full.last) full_figures = Figures();
    if (sampled.first == sampled.last) sampled_figures = Figures();

    // Correlated accesses per event over the intervals that stay in full mode
    double correlated_access = 0, correlated_events = 0;
    for (size_t i = 1; i < correlated.size(); i++) {
      const Point& a = correlated[i - 1];
      const Point& b = correlated[i];
      if (a.sampled || a.counts.mode_changes != b.counts.mode_changes || !a.read || !b.read) continue;
      correlated_access += double(uint32_t(b.access - a.access));
      correlated_events += double(b.counts.accepted - a.counts.accepted);
    }

    std::string label = strf("@%u", leg.every);
    print_figures(("correlated" + label).c_str(),
                  figures_between(window_of(correlated.front()), window_of(correlated.back())));
    print_figures(("full" + label).c_str(), full_figures);
    print_figures(("sampled" + label).c_str(), sampled_figures);
    print_figures(("resumed" + label).c_str(), figures_between(resumed_begin, end));
    print_figures(("whole" + label).c_str(), figures_between(begin, end));
    print_limits(("uncorrelated" + label).c_str(), uncorrelated_begin, uncorrelated_end);

    double full_rate    = full_figures.access_per_event();
    double sampled_rate = sampled_figures.access_per_event();
    double cut          = sampled_rate > 0 ? full_rate / sampled_rate : 0.0;
    double cycles_per_event = ratio(double(phase_cycles), double(phase_events));
    auto   epochs = [&](uint64_t start, uint64_t at) { return double(at / epoch - start / epoch); };
    auto   ends   = [&](uint64_t start, uint64_t at) {
      uint64_t count = at / epoch - start / epoch;
      return strf("%llu epoch %s", (unsigned long long)count, count == 1 ? "end" : "ends");
    };
    printf("perf   %s: uncorrelated phase of %llu events at 1 per %.3f cycles; full mode %.3f data-array accesses "
           "per event over %llu events (correlated phase %.3f over %.0f), sampled mode %.3f over %llu events, "
           "cut %.2f times\n",
           rate.c_str(), (unsigned long long)phase_events, cycles_per_event, full_rate,
           (unsigned long long)full_figures.events, ratio(correlated_access, correlated_events), correlated_events,
           sampled_rate, (unsigned long long)sampled_figures.events, cut);
    printf("perf   %s: sampled mode %s, full mode %s (epoch %llu events)\n", rate.c_str(),
           entered ? ("after " + ends(phase_start, enter_at)).c_str() : "never entered",
           exit_at ? ("again after " + ends(resume_start, exit_at)).c_str()
                   : sampled_at_resume ? "never again" : "before the lists resumed",
           (unsigned long long)epoch);

    // A figure of an idle window or off the rate is no measurement
    std::string unmeasured;
    if (!entered) {
      unmeasured = "sampled mode was never entered in the uncorrelated phase";
    } else if (std::fabs(cycles_per_event - leg.every) > 0.01 * leg.every) {
      unmeasured = strf("the uncorrelated phase ran at 1 event per %.3f cycles", cycles_per_event);
    } else if (!full_figures.pmu_read || !sampled_figures.pmu_read) {
      unmeasured = "DATA_ACCESS was not read";
    } else if (!full_figures.events) {
      unmeasured = "no event was accepted in full mode";
    } else if (!full_figures.row_access) {
      unmeasured = "no data-array access in full mode";
    } else if (!sampled_figures.events) {
      unmeasured = "no event was accepted in sampled mode";
    } else if (!sampled_figures.row_access) {
      unmeasured = "no data-array access in sampled mode";
    }

    if (!leg.judged) {
      printf("perf   cut at %s: %s, no target at this rate\n", rate.c_str(),
             unmeasured.empty() ? strf("%.2f times", cut).c_str() : ("not measured, " + unmeasured).c_str());
      continue;
    }
    std::string at = " at " + rate;
    if (!entered) {
      target_not_measured(tb, "epochs to enter sampled mode" + at,
                          points.front().sampled ? "the uncorrelated phase started in sampled mode"
                                                 : "sampled mode was never entered");
    } else {
      report_target(tb, "epochs to enter sampled mode" + at, epochs(phase_start, enter_at), "<=", 2, "epochs");
    }
    if (!unmeasured.empty()) {
      target_not_measured(tb, "data-array access cut in sampled mode" + at, unmeasured);
    } else {
      report_target(tb, "data-array access cut in sampled mode" + at, cut, ">=", 8, "times");
    }
    if (!sampled_at_resume) {
      target_not_measured(tb, "epochs to return to full mode" + at,
                          "the block was not in sampled mode when the lists resumed");
    } else if (!exit_at) {
      std::string name   = "epochs to return to full mode" + at;
      std::string passed = ends(resume_start, tb.counts().accepted);
      printf("target %-44s none in %s, MISSED  (make %s)\n", name.c_str(), passed.c_str(), o.target.c_str());
      tb.flag(strf("target missed: %s, no return in %s", name.c_str(), passed.c_str()));
    } else {
      report_target(tb, "epochs to return to full mode" + at, epochs(resume_start, exit_at), "<=", 2, "epochs");
    }
  }
  return 0;
}

// =============================================================================
// Reset in mid-traffic, and with AXI writes pending
// =============================================================================

// Accesses around the reset release. An event waits from the release. On
// even rounds the setup phase of an ID read falls on the third edge, so its
// access phase completes at the fourth edge, the first answered normally. On
// odd rounds a write of IRQ_ENABLE completes at the third edge and must be
// refused.
void first_cycle_access(Tb& tb, unsigned round) {
  tb.push_event({0, false, 0x123456789ull, 0x4321, 0, 1});
  uint64_t accepted = tb.counts().accepted;
  tb.reset_release();
  tb.step();
  uint64_t first = tb.now() + 3;

  if (round & 1) {
    Tb::ApbResult early = tb.apb(true, reg::kIrqEnable, 0xff);
    if (!early.error) tb.flag("IRQ_ENABLE write completing at the third edge after reset answered without pslverr");
    tb.step();
  } else {
    tb.step();
    Tb::ApbResult id = tb.apb(false, reg::kId, 0);
    if (id.error || id.data != 0x57525950u) {
      tb.flag(strf("ID read completing at the fourth edge after reset gave 0x%08x%s", id.data,
                   id.error ? " with pslverr" : ""));
    }
  }

  if (tb.counts().accepted <= accepted || tb.first_event_edge() != first) {
    tb.flag(strf("event offered in the first cycle out of reset was not accepted at once "
                 "(first handshake at edge %llu, expected %llu)",
                 (unsigned long long)tb.first_event_edge(), (unsigned long long)first));
  }
  if (round & 1) {
    Tb::ApbResult enable = tb.apb(false, reg::kIrqEnable, 0);
    if (enable.error || enable.data != 0) {
      tb.flag(strf("IRQ_ENABLE reads 0x%02x after a write refused in reset", enable.data));
    }
  }
}

int test_reset(Tb& tb, const Options& o, bool with_writes) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());

  unsigned rounds = 3;
  for (unsigned round = 0; round < rounds && !tb.failed(); round++) {
    uint64_t row_address = 0;
    RowBytes before{};
    if (with_writes) {
      wait_until(tb, [&] { return tb.mem().write_partial(&row_address); }, 400000,
                 "an AXI write with beats missing");
      before = tb.mem().read_row(row_address);
    } else {
      run_events(tb, 3000 + 1000 * round);
    }
    if (tb.failed()) break;
    tb.log(strf("reset in traffic, round %u", round));
    tb.set_reset_noise(true);
    tb.reset_assert();
    tb.run(5);
    tb.set_reset_noise(false);
    first_cycle_access(tb, round);
    if (with_writes && tb.mem().read_row(row_address) != before) {
      tb.flag(strf("row %011llx changed by a write cut by reset", (unsigned long long)row_address));
    }
    tb.configure();
  }
  run_traffic(tb);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Bus error: partition disabled, interrupt raised, re-enabled
// =============================================================================

int test_bus_error(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0xff);
  tb.set_trace(trace.get());

  wait_until(tb, [&] { return tb.irq(); }, 400000, "the bus error interrupt");
  if (tb.failed()) {
    finish_run(tb);
    print_common(tb);
    return 0;
  }
  uint32_t irq_status = tb.read(reg::kIrqStatus);
  uint32_t status     = tb.read(reg::kStatus);
  unsigned errors     = (irq_status >> 4) & 15;
  if (tb.counts().bus_errors == 0) tb.flag("irq_o raised before any error response");
  if (errors == 0 || (errors & (errors - 1))) {
    tb.flag(strf("IRQ_STATUS 0x%02x after one error response, expected one BUS_ERR bit", irq_status));
  }
  unsigned part = errors ? unsigned(__builtin_ctz(errors)) : 0;
  if (!((status >> (12 + part)) & 1)) tb.flag(strf("STATUS.ERROR clear for partition %u", part));
  if ((status >> (4 + part)) & 1) tb.flag(strf("STATUS.ENABLED still set for partition %u", part));
  printf("check  bus error on partition %u: IRQ_STATUS 0x%02x STATUS 0x%05x\n", part, irq_status, status);

  // Wait for the invalidate, and for those of any later errors
  tb.expect_walk(part);
  tb.write(reg::kIrqStatus, 1u << (4 + part));
  wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "the invalidate after the error");
  wait_until(tb, [&] { return ((tb.read(reg::kStatus) >> 8) & 15) == 0; }, 400000, "every partition idle");
  tb.write(reg::kIrqStatus, 0xff);
  tb.run(2);
  if (tb.irq()) tb.flag("irq_o still high with IRQ_STATUS cleared");

  // Events of the partition are filtered until it is enabled again
  run_events(tb, 2000);
  if (!tb.failed()) {
    uint32_t filtered = tb.read(reg::kPmu + 4 * pmu::kFiltDisabled);
    if (filtered == 0) tb.flag("no event filtered while the partition was disabled");
    uint32_t offset = reg::kPartCfg + part * reg::kPartStride;
    tb.write(offset, (tb.part_size(part) << 8) | 1);
    status = tb.read(reg::kStatus);
    if ((status >> (12 + part)) & 1) tb.flag("STATUS.ERROR not cleared by enabling the partition");
    if (!((status >> (4 + part)) & 1)) tb.flag("partition not enabled again");
  }
  run_traffic(tb);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Flush and invalidate with traffic in flight
// =============================================================================

int test_walk(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0x0f);
  tb.set_trace(trace.get());

  const unsigned part = 0;
  for (unsigned kind : {1u, 2u}) {
    if (tb.failed()) break;
    run_events(tb, 6000);

    // Stop new events of the partition; the rest keep flowing
    tb.hold_part(part, true);
    tb.expect_walk(part);
    tb.write(reg::kCmd, part | kind << 2);
    uint32_t status = tb.read(reg::kStatus);
    if (!((status >> 16) & 1) && !tb.walks_done()) tb.flag("STATUS.CMD_BUSY clear right after the command");
    wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000,
               kind == 1 ? "flush completion" : "invalidate completion");
    if (tb.failed()) break;
    tb.clear_walks_done();
    status = tb.read(reg::kStatus);
    uint32_t irq_status = tb.read(reg::kIrqStatus);
    if ((status >> (8 + part)) & 1) tb.flag("STATUS.BUSY still set after completion");
    if (!(irq_status & (1u << part))) tb.flag("IRQ_STATUS.WALK_DONE not set after completion");
    tb.write(reg::kIrqStatus, 1u << part);

    // Every row of the partition in DRAM matches the model's row
    tb.pause(true);
    tb.drain();
    compare_partition(tb, part, kind == 1 ? "flush" : "invalidate");
    tb.hold_part(part, false);
    tb.pause(false);
  }
  run_traffic(tb);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// Rows of a partition that the model holds newer than DRAM, so dirty in the
// cache or on their way to memory
unsigned rows_newer_than_dram(Tb& tb, unsigned part) {
  unsigned newer = 0;
  for (uint32_t index : tb.rows_touched(part)) {
    RowBytes expected = tb.lockstep().row(part, index);
    RowBytes stored   = tb.mem().read_row(tb.part_base(part) + 64ull * index);
    expected[63] &= 0x0f;
    stored[63] &= 0x0f;
    if (expected != stored) newer++;
  }
  return newer;
}

// Partition 1 fills evict the dirty rows of partition 0 while partition 0
// is invalidated. The AXI model fails the run on any write of partition 0
// raised on AW from the cycle after the command.
int test_invalidate(Tb& tb, const Options& o) {
  auto dirty = build_trace(tb, "listwalk:nodes=16384:pcs=8:passes=2:part=0", o.seed);
  auto fills = build_trace(tb, o.gen, o.seed + 1);
  if (!dirty || !fills) return 1;
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0x0f);

  // Error responses are held back until the command. An error before it
  // invalidates partition 0 early and leaves no dirty row to discard.
  AxiConfig quiet = o.axi;
  quiet.error_read  = -1;
  quiet.error_write = -1;
  quiet.error_rate  = 0.0;
  bool with_errors  = o.axi.error_read > 0 || o.axi.error_write > 0 || o.axi.error_rate > 0;
  tb.mem().configure(quiet, o.seed);

  // Dirty rows of partition 0 in the cache
  tb.set_trace(dirty.get());
  run_traffic(tb);
  uint32_t before = tb.read(reg::kPmu + 4 * pmu::kWritebacks);

  // Fills of partition 1, then the invalidate in their midst
  tb.set_trace(fills.get());
  run_events(tb, 400);
  unsigned dirty_rows = rows_newer_than_dram(tb, 0);
  tb.expect_walk(0);
  tb.write(reg::kCmd, 0u | 2u << 2);
  uint64_t command = tb.last_apb_edge();

  // Errors from the command on, the Nth read or write counted from it
  uint64_t errors_before = tb.counts().bus_errors;
  if (with_errors) {
    AxiConfig armed = o.axi;
    if (armed.error_read > 0) armed.error_read += long(tb.mem().stats().reads);
    if (armed.error_write > 0) armed.error_write += long(tb.mem().stats().writes);
    tb.mem().configure(armed, o.seed + 2);
  }
  wait_until(tb, [&] { return tb.walks_done() & 1; }, 400000, "invalidate completion");
  uint64_t errors_in_walk = tb.counts().bus_errors - errors_before;
  uint32_t discarded = tb.read(reg::kPmu + 4 * pmu::kWbDiscard);
  uint32_t after     = tb.read(reg::kPmu + 4 * pmu::kWritebacks);
  printf("check  invalidate at cycle %llu, completed by cycle %llu: %u rows of partition 0 newer than DRAM at "
         "the command, %u dirty rows discarded, %u rows written meanwhile, %llu error responses meanwhile, %llu "
         "partition 0 writes raised before the command and accepted after\n",
         (unsigned long long)command, (unsigned long long)tb.now(), dirty_rows, discarded, after - before,
         (unsigned long long)errors_in_walk, (unsigned long long)tb.mem().stats().late_fenced);
  if (!tb.failed() && dirty_rows == 0) {
    tb.flag("invalidate: no row of partition 0 was newer than DRAM at the command, so none could be discarded");
  }
  if (!tb.failed() && discarded == 0) {
    tb.flag("invalidate: no dirty row of partition 0 was discarded, so the ordering was not exercised");
  }
  if (!tb.failed() && with_errors && errors_in_walk == 0) {
    tb.flag("invalidate: no error response came while the invalidate was in progress");
  }
  tb.clear_walks_done();
  tb.write(reg::kIrqStatus, 0x0f);

  // Invalidates started by the errors, then the rest without errors
  if (with_errors) {
    wait_until(tb, [&] { return ((tb.read(reg::kStatus) >> 8) & 15) == 0; }, 400000, "every partition idle");
    tb.mem().configure(quiet, o.seed + 3);
    tb.clear_walks_done();
    tb.write(reg::kIrqStatus, 0xff);
  }

  run_traffic(tb);
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  if (!tb.failed()) compare_partition(tb, 0, "invalidate");
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Filter clears with accesses in flight
// =============================================================================

// Every PC of the trace must have an access decided this many cycles after
// each clear, so that no PC was held back around it
constexpr uint64_t kClearWindow = 64;

// Traffic of every PC runs at one event per cycle throughout. The filter is
// cleared by a flush and an invalidate of partition 1, by enabling it again
// after a disable, and by enabling the partition of a bus error again.
int test_clear_in_flight(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0xff);
  tb.keep_processed(true);
  tb.set_trace(trace.get());
  const unsigned part = 1;
  std::vector<std::pair<size_t, std::string>> judged;

  // Flush and invalidate completing
  for (unsigned kind : {1u, 2u}) {
    if (tb.failed()) break;
    run_events(tb, 3000);
    tb.expect_walk(part);
    tb.write(reg::kCmd, part | kind << 2);
    wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000,
               kind == 1 ? "flush completion" : "invalidate completion");
    if (tb.failed()) break;
    judged.push_back({tb.clears_seen().size() - 1, kind == 1 ? "flush" : "invalidate"});
    tb.clear_walks_done();
    tb.write(reg::kIrqStatus, 1u << part);
  }

  // Enabled again after a disable
  uint32_t config = reg::kPartCfg + part * reg::kPartStride;
  if (!tb.failed()) {
    run_events(tb, 3000);
    tb.write(config, tb.part_size(part) << 8);
    run_events(tb, 500);
    tb.write(config, tb.part_size(part) << 8 | 1);
    judged.push_back({tb.clears_seen().size() - 1, "enable after a disable"});
  }

  // Enabled again after an error response to the next read
  if (!tb.failed()) {
    run_events(tb, 3000);
    AxiConfig quiet = o.axi;
    quiet.error_read  = -1;
    quiet.error_write = -1;
    quiet.error_rate  = 0.0;
    AxiConfig armed = quiet;
    armed.error_read = long(tb.mem().stats().reads) + 1;
    tb.mem().configure(armed, o.seed + 1);
    wait_until(tb, [&] { return tb.irq(); }, 400000, "the bus error interrupt");
    tb.mem().configure(quiet, o.seed + 2);
    unsigned errors = (tb.read(reg::kIrqStatus) >> 4) & 15;
    unsigned failed = errors ? unsigned(__builtin_ctz(errors)) : 0;
    tb.expect_walk(failed);
    wait_until(tb, [&] { return (tb.walks_done() >> failed) & 1; }, 400000, "the invalidate after the error");
    wait_until(tb, [&] { return ((tb.read(reg::kStatus) >> 8) & 15) == 0; }, 400000, "every partition idle");
    tb.clear_walks_done();
    tb.write(reg::kIrqStatus, 0xff);
    run_events(tb, 500);
    tb.write(reg::kPartCfg + failed * reg::kPartStride, tb.part_size(failed) << 8 | 1);
    if (!tb.failed()) judged.push_back({tb.clears_seen().size() - 1, "enable after a bus error"});
  }
  run_events(tb, 2000);
  finish_run(tb);
  print_common(tb);

  // Each clear against the records decided around it
  const auto& decided = tb.processed();
  std::set<uint16_t> every_pc;
  for (const Tb::Processed& access : decided) every_pc.insert(access.pc);
  std::vector<bool> required(tb.clears_seen().size(), false);
  for (const auto& entry : judged) required[entry.first] = true;
  for (size_t i = 0; i < tb.clears_seen().size(); i++) {
    const Tb::ClearSeen& clear = tb.clears_seen()[i];
    uint64_t due = clear.edge + (clear.walk ? 1 : 2);
    const Tb::Processed* flagged = nullptr;
    std::set<uint16_t> after;
    for (const Tb::Processed& access : decided) {
      if (access.edge < due) continue;
      if (!flagged) flagged = &access;
      if (access.edge >= due + kClearWindow) break;
      after.insert(access.pc);
    }
    std::string name = clear.walk ? strf("walk of partition %u", clear.part) : strf("enable of partition %u", clear.part);
    for (const auto& entry : judged) {
      if (entry.first == i) name = entry.second + ", " + name;
    }
    printf("check  filter clear by %s at cycle %llu: %u accesses of %zu PCs in flight, first record due from "
           "cycle %llu is %s at cycle %llu%s, %zu of %zu PCs decided within %llu cycles\n",
           name.c_str(), (unsigned long long)clear.edge, clear.in_flight, clear.pcs.size(), (unsigned long long)due,
           flagged ? strf("seq %u", unsigned(flagged->seq)).c_str() : "none",
           flagged ? (unsigned long long)flagged->edge : 0ull, flagged && flagged->filter_clear ? " with the flag" : "",
           after.size(), every_pc.size(), (unsigned long long)kClearWindow);
    if (!required[i] || tb.failed()) continue;
    if (clear.in_flight == 0) tb.flag(strf("no access in flight at the %s", name.c_str()));
    if (after.size() < every_pc.size()) {
      tb.flag(strf("%zu of %zu PCs decided an access within %llu cycles of the %s", after.size(), every_pc.size(),
                   (unsigned long long)kClearWindow, name.c_str()));
    }
  }
  if (judged.size() < 4 && !tb.failed()) tb.flag("not every clear of the test was reached");
  printf("count  filter-clear flags %llu, filter clears seen %zu\n", (unsigned long long)tb.counts().filter_clears,
         tb.clears_seen().size());
  return 0;
}

// =============================================================================
// Flush and invalidate with trainings outstanding, then learning again
// =============================================================================

// A flush and then an invalidate, each written once trainings are waiting on
// slow fills. The completion clears the filter, so the keys are made new again
// over the next trace pass and the pass after that must predict as well as the
// last whole pass before the write. That fails when the fence leaves filter
// members with untrained rows.
//
// The judged pass is counted from the pass of the completion, because the
// wait for four trainings can carry the write late into a pass, and the pass
// after a late completion is then still mostly relearning. The invalidate is
// written only after the judged pass of the flush, to keep its own relearning
// out of that pass. Passes are read from the accesses processed, since the
// trace generator runs up to kLookahead accesses ahead of them.
int test_relearn(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  const unsigned passes = trace->passes();
  if (passes < 8) {
    tb.fail("relearn needs a trace of at least 8 passes");
    return 1;
  }
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0x0f);
  tb.set_trace(trace.get());

  struct Command {
    unsigned    kind;
    const char* name;
    unsigned    written   = 0;
    unsigned    completed = 0;
    size_t      pending   = 0;
  };
  Command commands[] = {{1, "flush"}, {2, "invalidate"}};
  const unsigned part = 0;

  // Flush and invalidate, one after the other
  unsigned earliest = 3;
  for (Command& command : commands) {
    if (tb.failed()) break;
    if (earliest + 2 > passes) {
      tb.flag(strf("the %s cannot be judged, as its earliest pass %u leaves no second pass after it in a %u-pass "
                   "trace",
                   command.name, earliest, passes));
      break;
    }
    tb.stop_at(earliest - 1);
    run_traffic(tb);
    tb.stop_at(0);
    run_events(tb, 1000);
    // Rows are mostly cached once relearned, so four trainings can take
    // several passes to line up
    wait_until(tb, [&] { return tb.lockstep().trainings_pending() >= 4; }, 250000, "four trainings outstanding");
    if (tb.failed()) break;
    command.pending = tb.lockstep().trainings_pending();
    command.written = unsigned(tb.passes().size());
    tb.hold_part(part, true);
    tb.expect_walk(part);
    tb.write(reg::kCmd, part | command.kind << 2);
    wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, std::string(command.name) + " completion");
    if (tb.failed()) break;
    tb.clear_walks_done();
    tb.write(reg::kIrqStatus, 1u << part);
    tb.hold_part(part, false);

    // Pass of the first access processed after the release
    uint64_t processed = tb.counts().processed;
    wait_until(tb, [&] { return tb.counts().processed > processed || tb.traffic_done(); }, 100000,
               "an access after the " + std::string(command.name));
    if (tb.failed()) break;
    command.completed = unsigned(tb.passes().size());
    earliest = command.completed + 3;
  }
  run_traffic(tb);
  finish_run(tb);
  print_common(tb);
  print_passes(tb);

  // Coverage of the second pass after each completion against the last whole
  // pass before the write
  const auto& counts = tb.passes();
  auto coverage = [&](unsigned pass) {
    const Tb::PassCounts& c = counts[pass - 1];
    return ratio(double(c.useful), double(c.useful + c.misses));
  };
  for (const Command& command : commands) {
    if (tb.failed() || !command.completed) break;
    unsigned before = command.written - 1;
    unsigned judged = command.completed + 2;
    if (judged > counts.size()) {
      tb.flag(strf("the %s completed in pass %u, so pass %u is judged, past the %zu passes run", command.name,
                   command.completed, judged, counts.size()));
      break;
    }
    double ahead = coverage(before);
    double next  = coverage(command.completed + 1);
    double after = coverage(judged);
    printf("check  %s written in pass %u with %zu trainings outstanding, completed in pass %u: coverage %.3f in "
           "pass %u, %.3f in pass %u, %.3f in pass %u\n",
           command.name, command.written, command.pending, command.completed, ahead, before, next,
           command.completed + 1, after, judged);
    if (ahead <= 0) {
      tb.flag(strf("pass %u before the %s learned nothing", before, command.name));
    } else if (after < 0.5 * ahead) {
      tb.flag(strf("pass %u after the %s reached coverage %.3f, under half of the %.3f before it", judged,
                   command.name, after, ahead));
    }
  }
  return 0;
}

// =============================================================================
// Register map
// =============================================================================

int test_registers(Tb& tb, const Options&) {
  tb.reset();
  struct Reset {
    uint32_t    offset;
    uint32_t    value;
    const char* name;
  };
  const Reset resets[] = {
    {reg::kId, 0x57525950, "ID"},           {reg::kCtrl, 0x38, "CTRL"},
    {reg::kMethod, 0x00422244, "METHOD"},   {reg::kFilter, 0x2000, "FILTER"},
    {reg::kEpochLen, 0x4000, "EPOCH_LEN"},  {reg::kDecay, 6, "DECAY"},
    {reg::kIssue, 0x00104010, "ISSUE"},     {reg::kThrottle, 0x312, "THROTTLE"},
    {reg::kIrqStatus, 0, "IRQ_STATUS"},     {reg::kIrqEnable, 0, "IRQ_ENABLE"},
    {reg::kVersion, 0x00000101, "VERSION"},
  };
  unsigned checked = 0;
  for (const Reset& r : resets) {
    uint32_t value = tb.read(r.offset);
    checked++;
    if (value != r.value) tb.flag(strf("%s reset value 0x%08x, expected 0x%08x", r.name, value, r.value));
  }
  for (unsigned p = 0; p < 4; p++) {
    uint32_t base = reg::kPartBaseLo + p * reg::kPartStride;
    uint32_t lo = tb.read(base), hi = tb.read(base + 4), cfg = tb.read(base + 8);
    checked += 3;
    if (lo || hi || cfg != 0x1200) {
      tb.flag(strf("partition %u reset values %08x %08x %08x, expected 0 0 00001200", p, lo, hi, cfg));
    }
  }
  for (unsigned n = 0; n < pmu::kCount; n++) {
    uint32_t value = tb.read(reg::kPmu + 4 * n);
    checked++;
    if (value) tb.flag(strf("PMU %s is %u after reset", pmu::kNames[n], value));
  }
  for (unsigned n = 0; n < pmu::kXCount; n++) {
    uint32_t value = tb.read(reg::kPmu + 4 * (pmu::kXFirst + n));
    checked++;
    if (value) tb.flag(strf("PMU %s is %u after reset", pmu::kXNames[n], value));
  }
  uint32_t status = tb.read(reg::kStatus);
  if (status & ~0xe000eu) {
    tb.flag(strf("STATUS 0x%08x after reset, only DEGREE and XLAT_DEGREE may be set", status));
  }
  if (((status >> 1) & 7) != tb.degree()) {
    tb.flag(strf("STATUS.DEGREE %u differs from obs_degree_o %u", (status >> 1) & 7, tb.degree()));
  }
  if (((status >> 17) & 7) != tb.xdegree()) {
    tb.flag(strf("STATUS.XLAT_DEGREE %u differs from obs_degree_o bits 5:3 %u", (status >> 17) & 7, tb.xdegree()));
  }
  uint32_t build = tb.read(reg::kBuild);
  if (build & ~0x1fu) tb.flag(strf("BUILD 0x%08x has bits above 4", build));

  // Unmapped addresses answer pslverr on reads and writes, and change nothing
  std::vector<uint32_t> unmapped = {0x038, 0x03C, 0x080, 0x0C0, 0x0FC, 0x1D0, 0x1F8, 0x240, 0x400, 0xFFC};
  for (uint32_t offset : unmapped) {
    Tb::ApbResult r = tb.apb(false, offset, 0);
    Tb::ApbResult w = tb.apb(true, offset, 0xffffffff);
    checked += 2;
    if (!r.error || !w.error) tb.flag(strf("unmapped address 0x%03x answered without pslverr", offset));
    if (r.data) tb.flag(strf("unmapped address 0x%03x read 0x%08x", offset, r.data));
  }

  // Read-only registers refuse writes
  for (uint32_t offset : {reg::kId, reg::kStatus, reg::kBuild, reg::kVersion, reg::kPmu,
                          reg::kPmu + 4 * (pmu::kCount - 1), reg::kPmu + 4 * pmu::kXFirst,
                          reg::kPmu + 4 * (pmu::kXFirst + pmu::kXCount - 1)}) {
    uint32_t before = tb.read(offset);
    Tb::ApbResult w = tb.apb(true, offset, ~before);
    checked++;
    if (!w.error) tb.flag(strf("write to read-only 0x%03x answered without pslverr", offset));
    if (tb.read(offset) != before) tb.flag(strf("write to read-only 0x%03x changed it", offset));
  }

  // Fields stored at the nearest legal value
  struct Clamp {
    uint32_t    offset;
    uint32_t    written;
    uint32_t    expected;
    const char* what;
  };
  const Clamp clamps[] = {
    {reg::kMethod, 0x00000000, 0x00101111, "METHOD all zero"},
    {reg::kMethod, 0x00ff7fff, 0x00b744f8, "METHOD all ones"},
    {reg::kMethod, 0x00533381, 0x00533381, "METHOD in range"},
    {reg::kIssue, 0x00000000, 0x00010001, "ISSUE all zero"},
    {reg::kIssue, 0x00ffff1f, 0x00ffff1f, "ISSUE in range"},
    {reg::kFilter, 0x0000abcd, 0x0000abcd, "FILTER"},
    {reg::kFilter, 0x00000000, 0x00000001, "FILTER zero"},
    {reg::kEpochLen, 0x00000000, 0x00000001, "EPOCH_LEN zero"},
    {reg::kPartCfg, 0x00001f00, 0x00001200, "PART_CFG size over 18"},
    {reg::kEpochLen, 0x00123456, 0x00123456, "EPOCH_LEN"},
    {reg::kDecay, 0x0000001f, 0x0000001f, "DECAY"},
    {reg::kThrottle, 0x00000765, 0x00000765, "THROTTLE"},
    {reg::kIrqEnable, 0x000000ff, 0x000000ff, "IRQ_ENABLE"},
    {reg::kCtrl, 0x0000003f, 0x0000003f, "CTRL"},
    {reg::kCtrl, 0x0000007f, 0x0000007f, "CTRL with XLAT_EN"},
  };
  for (const Clamp& c : clamps) {
    tb.write(c.offset, c.written);
    uint32_t value = tb.read(c.offset);
    checked++;
    if (value != c.expected) {
      tb.flag(strf("%s: wrote 0x%08x, read 0x%08x, expected 0x%08x", c.what, c.written, value, c.expected));
    }
  }
  tb.write(reg::kCtrl, 0x38);
  tb.write(reg::kIrqEnable, 0);

  // Base and size refused while the partition is enabled
  tb.write(reg::kPartBaseLo, 0x40000000);
  tb.write(reg::kPartCfg, 0x1001);
  Tb::ApbResult base = tb.apb(true, reg::kPartBaseLo, 0x80000000);
  Tb::ApbResult size = tb.apb(true, reg::kPartCfg, 0x0c01);
  checked += 2;
  if (!base.error) tb.flag("PART_BASE_LO write accepted while the partition is enabled");
  if (!size.error) tb.flag("PART_CFG size change accepted while the partition is enabled");
  if (tb.read(reg::kPartBaseLo) != 0x40000000) tb.flag("refused PART_BASE_LO write changed it");
  if (tb.read(reg::kPartCfg) != 0x1001) tb.flag("refused PART_CFG write changed it");
  tb.write(reg::kPartCfg, 0x1000);
  checked++;

  // Disabled but enabled since its last invalidate: not clean, so base and
  // size stay. The model flags any answer that differs from interface 6.4.
  tb.write(reg::kPartCfg, 0x0c00);
  tb.write(reg::kPartBaseLo, 0x80000000);
  if (tb.read(reg::kPartBaseLo) != 0x40000000) tb.flag("PART_BASE_LO of a partition that is not clean changed");
  if (tb.read(reg::kPartCfg) != 0x1000) tb.flag("SIZE of a partition that is not clean changed");
  tb.expect_walk(0);
  tb.write(reg::kCmd, 0x8);
  tb.write(reg::kPartCfg, 0x1001);
  wait_until(tb, [&] { return tb.walks_done() & 1; }, 100000, "invalidate completion");
  tb.clear_walks_done();
  tb.run(16);
  tb.read(reg::kStatus);
  tb.write(reg::kPartCfg, 0x0c00);
  tb.write(reg::kPartBaseLo, 0x80000000);
  if (tb.read(reg::kPartCfg) != 0x0c00) tb.flag("SIZE of a clean partition not changed");
  if (tb.read(reg::kPartBaseLo) != 0x80000000) tb.flag("PART_BASE_LO of a clean partition not changed");
  checked += 8;

  // PMU clear
  tb.apb(true, reg::kPmuCtrl, 1);
  printf("check  %u register accesses checked\n", checked);
  print_common(tb);
  return 0;
}

}  // namespace

// =============================================================================
// METHOD and CTRL rewritten mid-run
// =============================================================================

// Deepest position held with confidence in the model's rows of the accesses
// seen so far
unsigned deepest_position(Tb& tb) {
  unsigned deepest = 0;
  for (unsigned part = 0; part < 4; part++) {
    for (uint32_t index : tb.rows_touched(part)) {
      RowBytes row = tb.lockstep().row(part, index);
      for (unsigned j = 0; j < 11; j++) {
        if (row_field(row, 44 * j + 41, 3) == 0) continue;
        deepest = std::max(deepest, unsigned(row_field(row, 44 * j + 38, 3)) + 1);
      }
    }
  }
  return deepest;
}

int test_method(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());

  // DEGREE keeps its configured value, so only the reload changes it
  auto method_with = [&](unsigned hist) {
    return (hist & 15) | (o.sparsity & 15) << 4 | (o.batch & 7) << 8 | (o.degree & 7) << 12 |
           uint32_t(o.thin_frac >= 0 ? o.thin_frac : 2) << 16 |
           uint32_t(o.prune_limit >= 0 ? o.prune_limit : 4) << 20;
  };
  const unsigned histories[] = {6, 2, 8, 3};
  unsigned configured = std::clamp<unsigned>(o.degree, 1, 4);
  uint32_t ctrl       = tb.read(reg::kCtrl);
  unsigned rewrites   = 0;
  for (unsigned round = 0; round < 4 && !tb.failed(); round++) {
    wait_until(tb, [&] { return tb.traffic_done() || (!tb.sampled() && tb.degree() < configured); }, 4000000,
               "a lowered degree in full mode");
    if (tb.failed() || tb.traffic_done()) break;

    // New HIST and the other ordering
    unsigned hist    = histories[round];
    unsigned before  = tb.degree();
    unsigned deepest = deepest_position(tb);
    uint64_t batches = tb.lockstep().batches();
    tb.write(reg::kMethod, method_with(hist));
    ctrl ^= 1u << 2;
    tb.write(reg::kCtrl, ctrl);
    tb.run(4);
    printf("check  METHOD rewritten with HIST %u and DEGREE %u at degree %u, degree %u four cycles later; "
           "ORDER_CTX now %u\n", hist, configured, before, tb.degree(), (ctrl >> 2) & 1);
    if (!tb.sampled() && tb.degree() != configured && tb.degree() >= before) {
      tb.flag(strf("degree %u after METHOD was rewritten with DEGREE %u", tb.degree(), configured));
    }
    uint32_t method_read = tb.read(reg::kMethod);
    uint32_t ctrl_read   = tb.read(reg::kCtrl);
    if (method_read != method_with(hist)) {
      tb.flag(strf("METHOD reads 0x%08x after a write of 0x%08x", method_read, method_with(hist)));
    }
    if (ctrl_read != ctrl) tb.flag(strf("CTRL reads 0x%02x after a write of 0x%02x", ctrl_read, ctrl));
    rewrites++;

    // Batches and rows under the new values, both compared with the model
    run_events(tb, 2000);
    uint64_t compared = tb.lockstep().batches() - batches;
    unsigned deeper   = deepest_position(tb);
    printf("check  %llu batches compared with the model since the rewrite; deepest row position %u before, "
           "%u after\n", (unsigned long long)compared, deepest, deeper);
    if (tb.failed()) break;
    if (compared == 0) tb.flag(strf("no batch compared with the model after HIST %u was written", hist));
    if (hist > deepest && deeper <= deepest) {
      tb.flag(strf("HIST raised to %u, and no row gained a position beyond %u", hist, deepest));
    }
  }
  if (!tb.failed() && rewrites == 0) tb.flag("the degree was never lowered in full mode, so no rewrite was tried");
  run_traffic(tb);

  // Rows trained under every HIST, in DRAM after a flush
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  for (unsigned part = 0; part < 4 && !tb.failed(); part++) {
    if (tb.rows_touched(part).empty()) continue;
    if (flush_partition(tb, part)) compare_partition(tb, part, "flush");
  }
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Moving a partition that is disabled but not clean
// =============================================================================

int test_part_move(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0x0f);
  tb.set_trace(trace.get());
  run_events(tb, 6000);

  // Disabled with rows still cached: size and base changes are refused
  const unsigned part  = 0;
  uint32_t       cfg   = reg::kPartCfg + part * reg::kPartStride;
  uint32_t       lo    = cfg - 8;
  unsigned       size  = tb.part_size(part);
  uint32_t       base  = uint32_t(tb.part_base(part) & 0xffffffc0u);
  tb.write(cfg, size << 8);
  tb.write(cfg, (size > 10 ? 10 : size + 1) << 8);
  tb.write(lo, base + 0x100000);
  uint32_t status = tb.read(reg::kStatus);
  printf("check  partition %u disabled and not clean: STATUS 0x%05x\n", part, status);

  // Invalidate, then the same writes of the old values are accepted
  tb.expect_walk(part);
  tb.write(reg::kCmd, part | 2u << 2);
  tb.write(cfg, (size << 8) | 1);
  wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "invalidate completion");
  tb.clear_walks_done();
  tb.run(16);
  tb.write(lo, base);
  tb.write(cfg, size << 8);
  status = tb.read(reg::kStatus);
  printf("check  partition %u clean: STATUS 0x%05x\n", part, status);
  tb.write(cfg, (size << 8) | 1);

  run_traffic(tb);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Decay with an epoch end after every event
// =============================================================================

// Trainings seen in the model's rows, sorted by what decay had done to the
// row before them
struct DecayWatch {
  std::unordered_map<uint64_t, RowBytes> last;
  unsigned written   = 0;
  unsigned retrained = 0;
  unsigned emptied   = 0;

  static unsigned peak(const RowBytes& row) {
    unsigned highest = 0;
    for (unsigned j = 0; j < 11; j++) highest = std::max(highest, unsigned(row_field(row, 44 * j + 41, 3)));
    return highest;
  }

  void poll(Tb& tb) {
    for (unsigned part = 0; part < 4; part++) {
      for (uint32_t index : tb.rows_touched(part)) {
        RowBytes row = tb.lockstep().row(part, index);
        auto found   = last.emplace(uint64_t(part) << 32 | index, row);
        if (found.second || found.first->second == row) continue;
        const RowBytes& old = found.first->second;
        written++;

        // Same key, aged by at least one decay epoch, with confidence to lose
        unsigned elapsed  = unsigned(row_field(row, 504, 4) - row_field(old, 504, 4)) & 15;
        bool     same_key = row_field(row, 484, 20) == row_field(old, 484, 20);
        unsigned old_peak = peak(old);
        if (same_key && elapsed > 0 && old_peak > 0) {
          if (peak(row) > 0) retrained++;
          if ((old_peak >> std::min(elapsed, 3u)) == 0) emptied++;
        }
        found.first->second = row;
      }
    }
  }
};

int test_decay(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  if (!tb.feature(2)) {
    tb.fail("decay is not built in, so no row can be decayed");
    return 1;
  }
  Window begin = snapshot(tb);
  tb.set_trace(trace.get());

  DecayWatch watch;
  while (!tb.failed() && !tb.traffic_done()) {
    tb.step();
    watch.poll(tb);
  }
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  watch.poll(tb);
  Window end = snapshot(tb);

  for (unsigned part = 0; part < 4 && !tb.failed(); part++) {
    if (tb.rows_touched(part).empty()) continue;
    if (flush_partition(tb, part)) compare_partition(tb, part, "flush");
  }
  finish_run(tb);
  print_common(tb);
  Figures whole = figures_between(begin, end);
  print_figures("whole", whole);
  print_limits("whole", begin, end);
  printf("check  decay: %u row writes in the model, %u of a row aged by decay that still held confidence after "
         "the training, %u of a row that decay had emptied\n", watch.written, watch.retrained, watch.emptied);
  if (tb.failed()) return 0;
  if (whole.useful == 0) tb.flag("decay: coverage 0, no prefetched line was used");
  if (watch.retrained == 0) tb.flag("decay: no row was decayed and trained again");
  return 0;
}

// =============================================================================
// Moving a partition with metadata prefetches in flight at its disable
// =============================================================================

struct MdpfCounts {
  uint32_t sent = 0;
  uint32_t hit  = 0;
  uint32_t miss = 0;

  bool operator==(const MdpfCounts& other) const {
    return sent == other.sent && hit == other.hit && miss == other.miss;
  }
};

MdpfCounts read_mdpf(Tb& tb) {
  MdpfCounts counts;
  counts.sent = tb.read(reg::kPmu + 4 * pmu::kMdpfSent);
  counts.hit  = tb.read(reg::kPmu + 4 * pmu::kMdpfHit);
  counts.miss = tb.read(reg::kPmu + 4 * pmu::kMdpfMiss);
  return counts;
}

// Every DRAM row of a partition's region at the given base, and every row its
// accesses could have trained, against the model's row
void compare_region(Tb& tb, unsigned part, uint64_t base, const char* after) {
  std::unordered_set<uint32_t> rows;
  for (const auto& entry : tb.mem().rows()) {
    uint64_t address = entry.first << 6;
    if (tb.mem().part_of(address) == int(part)) rows.insert(uint32_t((address - base) >> 6));
  }
  for (uint32_t index : tb.rows_touched(part)) rows.insert(index);
  unsigned compared = 0, differ = 0;
  for (uint32_t index : rows) {
    RowBytes expected = tb.lockstep().row(part, index);
    RowBytes stored   = tb.mem().read_row(base + 64ull * index);
    expected[63] &= 0x0f;
    stored[63] &= 0x0f;
    compared++;
    if (expected != stored && differ++ == 0) {
      tb.flag(strf("after %s, row %u of partition %u in DRAM is {%s}, the model has {%s}", after, index, part,
                   row_text(stored).c_str(), row_text(expected).c_str()));
    }
  }
  printf("check  %s of partition %u: %u rows compared with the model, %u differ\n", after, part, compared, differ);
}

int test_part_move_mdpf(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  if (!tb.feature(0)) {
    tb.fail("metadata prefetching is not built in, so none can be in flight");
    return 1;
  }
  tb.write(reg::kIrqEnable, 0x0f);
  tb.set_trace(trace.get());

  // Rows learned over two passes
  tb.stop_at(2);
  run_traffic(tb);
  tb.stop_at(0);

  // Disable just after a metadata prefetch read DRAM, which memory holds
  // for 150 cycles or more. The test line keeps pf_ready_i mostly low and
  // lifts the stale limit, so the issue queue is full of lines of the
  // partition at the disable and issues them over the next few hundred
  // cycles. A disable does not flush them, so only the enable check of the
  // lookup keeps their metadata prefetches back. With that check reversed
  // (revisions d3dcd29 and 91ba2fc) the test fails.
  const unsigned part   = 0;
  uint32_t       cfg    = reg::kPartCfg + part * reg::kPartStride;
  unsigned       size   = tb.part_size(part);
  uint32_t       misses = tb.read(reg::kPmu + 4 * pmu::kMdpfMiss);
  bool           caught = false;
  while (!tb.failed() && !tb.traffic_done()) {
    uint32_t now_misses = tb.read(reg::kPmu + 4 * pmu::kMdpfMiss);
    if (now_misses != misses && tb.mem().reads_outstanding() > 0) {
      caught = true;
      break;
    }
    misses = now_misses;
  }
  if (!caught) {
    if (!tb.failed()) tb.flag("no metadata prefetch read DRAM before the trace ended");
    finish_run(tb);
    print_common(tb);
    return 0;
  }
  tb.pause(true);
  tb.write(cfg, size << 8);
  uint64_t disabled_at = tb.last_apb_edge();
  unsigned reads       = tb.mem().reads_outstanding();

  // Queued lines and rows of predicts in flight still issue lines of the
  // partition, which is only disabled and not fenced
  tb.run(8);
  MdpfCounts settled     = read_mdpf(tb);
  uint64_t   issued_from = tb.counts().pf_issued;
  tb.run(2000);
  MdpfCounts disabled    = read_mdpf(tb);
  uint64_t   issued_late = tb.counts().pf_issued - issued_from;

  // Invalidate, so the partition is clean
  tb.expect_walk(part);
  tb.write(reg::kCmd, part | 2u << 2);
  wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "invalidate completion");
  tb.clear_walks_done();
  tb.write(reg::kIrqStatus, 0x0f);
  tb.run(64);
  MdpfCounts clean = read_mdpf(tb);
  printf("check  partition %u disabled at cycle %llu with %u reads outstanding; metadata prefetches sent, hit "
         "and read DRAM: %u %u %u after 8 cycles, %u %u %u after 2,000, %u %u %u once clean\n",
         part, (unsigned long long)disabled_at, reads, settled.sent, settled.hit, settled.miss, disabled.sent,
         disabled.hit, disabled.miss, clean.sent, clean.hit, clean.miss);
  printf("check  partition %u disabled: %llu lines issued from 8 to 2,008 cycles after the disable\n", part,
         (unsigned long long)issued_late);
  if (!tb.failed() && issued_late == 0) {
    tb.flag(strf("no line of partition %u was issued after its disable, so no metadata prefetch lookup met the "
                 "disabled partition", part));
  }
  if (!tb.failed() && !(clean == settled)) {
    tb.flag(strf("metadata prefetches made while partition %u was disabled: %u sent, %u hit, %u read DRAM", part,
                 clean.sent - settled.sent, clean.hit - settled.hit, clean.miss - settled.miss));
  }

  // Moved 64 MB up with SIZE written again, then enabled on the same lines
  uint64_t old_base = tb.part_base(part);
  uint64_t new_base = old_base + (1ull << 26);
  tb.write(cfg - 8, uint32_t(new_base & 0xffffffc0u));
  tb.write(cfg - 4, uint32_t(new_base >> 32) & 0xfff);
  tb.write(cfg, size << 8);
  tb.mem().set_region(part, new_base, size);
  uint32_t base_read = tb.read(cfg - 8);
  if (base_read != uint32_t(new_base & 0xffffffc0u)) {
    tb.flag(strf("PART_BASE_LO reads 0x%08x after the move to 0x%08x", base_read, uint32_t(new_base)));
  }
  tb.write(cfg, size << 8 | 1);
  tb.pause(false);
  run_traffic(tb);

  // Rows in the new region after a flush
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  tb.write(reg::kIrqEnable, 0x0f);
  tb.expect_walk(part);
  tb.write(reg::kCmd, part | 1u << 2);
  wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "flush completion");
  tb.clear_walks_done();
  tb.write(reg::kIrqStatus, 1u << part);
  if (!tb.failed()) tb.drain();
  if (!tb.failed()) compare_region(tb, part, new_base, "move and flush");
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Predict fills held across several sampled-mode entries
// =============================================================================

int test_sampled_fill(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();

  // Reads in issue order, with the mode and the entries into sampled mode
  // counted at issue
  struct Read {
    uint64_t entries;
    bool     sampled;
  };
  std::deque<Read> reads;
  uint64_t entries = 0, issued = 0, retired = 0, last_change = 0;
  bool     sampled = false;
  auto     chained = tb.mem().on_read;
  tb.mem().on_read = [&](uint64_t address, uint64_t now) {
    if (chained) chained(address, now);
    reads.push_back({entries, tb.sampled()});
    issued++;
  };

  // Fills issued in full mode and back in full mode, by entries spanned.
  // Reads are retired in issue order, which a fixed memory latency keeps to
  // within a few cycles, so returns close to a mode change are left out.
  std::map<uint64_t, uint64_t> spans;
  uint64_t near_change = 0;
  auto account = [&] {
    if (tb.sampled() != sampled) {
      sampled = tb.sampled();
      if (sampled) entries++;
      last_change = tb.now();
    }
    uint64_t done = issued - tb.mem().reads_outstanding();
    for (; retired < done && !reads.empty(); retired++) {
      Read read = reads.front();
      reads.pop_front();
      if (read.sampled || sampled || entries == read.entries) continue;
      if (tb.now() - last_change < 16) {
        near_change++;
        continue;
      }
      spans[entries - read.entries]++;
    }
  };

  tb.set_trace(trace.get());
  while (!tb.failed() && !tb.traffic_done()) {
    tb.step();
    account();
  }
  tb.pause(true);
  wait_until(tb, [&] {
    account();
    return tb.quiet();
  }, 400000, "the last fill");
  finish_run(tb);
  tb.mem().on_read = chained;
  print_common(tb);

  uint64_t four_or_more = 0;
  std::string histogram;
  for (const auto& span : spans) {
    histogram += strf(" %llu:%llu", (unsigned long long)span.first, (unsigned long long)span.second);
    if (span.first >= 4) four_or_more += span.second;
  }
  printf("check  fills issued in full mode and returned in full mode, by sampled-mode entries spanned "
         "(entries:fills):%s; %llu returned within 16 cycles of a mode change\n",
         histogram.empty() ? " none" : histogram.c_str(), (unsigned long long)near_change);
  if (!tb.failed() && four_or_more == 0) {
    tb.flag("no fill issued in full mode was held across four or more sampled-mode entries");
  }
  return 0;
}

// =============================================================================
// Sampled-mode write-around, then the same rows in full mode
// =============================================================================

// A row read and written again in sampled mode within the read latency and
// 200 cycles is taken as written around. Pseudo-LRU keeps the newest way of
// a set, so an installed row is rarely evicted that soon.
int test_write_around(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();

  const uint64_t window = o.axi.latency_max + 200;
  std::map<uint64_t, uint64_t> read_in_sampled;   // address, issue cycle
  std::unordered_set<uint64_t> around;
  uint64_t written_around = 0, read_again = 0, read_again_full = 0;

  auto chained_read  = tb.mem().on_read;
  auto chained_write = tb.mem().on_write;
  tb.mem().on_read = [&](uint64_t address, uint64_t now) {
    if (chained_read) chained_read(address, now);
    if (around.count(address)) {
      read_again++;
      if (!tb.sampled()) read_again_full++;
    }
    if (tb.sampled()) {
      read_in_sampled[address] = now;
    } else {
      read_in_sampled.erase(address);
    }
  };
  tb.mem().on_write = [&](uint64_t address, const RowBytes& data, bool applied, uint64_t now) {
    if (chained_write) chained_write(address, data, applied, now);
    auto read = read_in_sampled.find(address);
    if (read == read_in_sampled.end()) return;
    if (applied && tb.sampled() && now - read->second <= window) {
      written_around++;
      around.insert(address);
    }
    read_in_sampled.erase(read);
  };

  tb.set_trace(trace.get());
  run_traffic(tb);
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  finish_run(tb);
  tb.mem().on_read  = chained_read;
  tb.mem().on_write = chained_write;
  print_common(tb);
  print_passes(tb);

  printf("check  rows written within %llu cycles of their read in sampled mode %llu (%zu rows), read again %llu, "
         "of them in full mode %llu\n",
         (unsigned long long)window, (unsigned long long)written_around, around.size(),
         (unsigned long long)read_again, (unsigned long long)read_again_full);
  if (!tb.failed() && written_around == 0) {
    tb.flag("no row was written back within the read latency of its sampled-mode read");
  }
  if (!tb.failed() && read_again_full == 0) {
    tb.flag("no row written around in sampled mode was read again in full mode");
  }
  return 0;
}

// =============================================================================
// Fence just after a fill with trainings of its row held behind it
// =============================================================================

int test_fence_fill(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  if (o.axi.latency_min != o.axi.latency_max || o.axi.valid < 1.0 || o.axi.ready < 1.0) {
    tb.fail("fence_fill needs a fixed memory latency with AXI ready and valid always high");
    return 1;
  }
  tb.reset();
  tb.configure();
  tb.keep_processed(true);
  tb.set_trace(trace.get());

  // Cycles from the start of an APB write to the edge it takes effect
  uint64_t started = tb.now();
  tb.write(reg::kIrqEnable, 0x0f);
  uint64_t lead = tb.last_apb_edge() - started;

  // Reads of the partition, with the trainings of their row processed since
  const unsigned part    = 0;
  const uint64_t latency = o.axi.latency_min;
  struct Fill {
    uint64_t issued;
    uint32_t row;
    unsigned trainings;
  };
  std::deque<Fill> fills;
  auto chained = tb.mem().on_read;
  tb.mem().on_read = [&](uint64_t address, uint64_t now) {
    if (chained) chained(address, now);
    if (tb.mem().part_of(address) == int(part)) {
      fills.push_back({now, uint32_t(tb.mem().row_index(part, address)), 0});
    }
  };

  // With H 1 an access trains the row of the previous access of its PC
  std::unordered_map<uint16_t, uint32_t> last_row;
  size_t seen = 0;
  auto count_trainings = [&] {
    const auto& records = tb.processed();
    for (; seen < records.size(); seen++) {
      const Tb::Processed& access = records[seen];
      auto previous = last_row.find(access.pc);
      if (previous != last_row.end() && !access.shed_train && !access.sampled) {
        for (Fill& fill : fills) {
          if (fill.row == previous->second) fill.trainings++;
        }
      }
      last_row[access.pc] = spec_row_index(access.line, access.ns, tb.part_size(access.part));
    }
  };

  // One flush per round, placed an offset after a fill of a row with two or
  // more trainings behind it falls due. Its beats can come a few cycles late
  // behind other reads, and the window is not seen at the ports, so the
  // offsets are swept.
  const unsigned rounds = 96, offsets = 24;
  unsigned placed = 0, with_held = 0;
  std::map<long, unsigned> by_offset;
  std::map<long, uint32_t> discards_by_offset;
  uint32_t fenced = tb.read(reg::kPmu + 4 * pmu::kFencedDiscard);
  for (unsigned round = 0; round < rounds && !tb.failed() && !tb.traffic_done(); round++) {
    unsigned offset = round % offsets;
    uint64_t fire   = 0;
    uint32_t row    = 0;
    while (!tb.failed() && !tb.traffic_done() && fire == 0) {
      tb.step();
      count_trainings();
      while (!fills.empty() && fills.front().issued + latency + offset < tb.now() + lead) fills.pop_front();
      for (const Fill& fill : fills) {
        if (fill.trainings >= 2) {
          fire = fill.issued + latency + offset;
          row  = fill.row;
          break;
        }
      }
    }
    if (fire == 0) break;
    while (!tb.failed() && tb.now() + lead < fire) {
      tb.step();
      count_trainings();
    }

    // Flush, with the trace held until the partition is clean
    tb.pause(true);
    tb.expect_walk(part);
    tb.write(reg::kCmd, part | 1u << 2);
    long landed = long(tb.last_apb_edge()) - long(fire - offset);
    unsigned held = 0;
    for (const Fill& fill : fills) {
      if (fill.row == row) held = std::max(held, fill.trainings);
    }
    placed++;
    if (held >= 2) with_held++;
    by_offset[landed]++;
    wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "flush completion");
    tb.clear_walks_done();
    tb.write(reg::kIrqStatus, 1u << part);
    if (!tb.failed()) tb.drain();
    count_trainings();
    fills.clear();

    // Nothing is fenced between rounds, so every discard belongs to this flush
    uint32_t now_fenced = tb.read(reg::kPmu + 4 * pmu::kFencedDiscard);
    discards_by_offset[landed] += now_fenced - fenced;
    fenced = now_fenced;
    if (!tb.failed()) compare_partition(tb, part, strf("flush %u", round + 1).c_str());
    tb.pause(false);
  }
  tb.mem().on_read = chained;
  finish_run(tb);
  print_common(tb);

  std::string histogram, discards;
  for (const auto& entry : by_offset) histogram += strf(" %ld:%u", entry.first, entry.second);
  for (const auto& entry : discards_by_offset) discards += strf(" %ld:%u", entry.first, entry.second);
  printf("check  fence_fill: %u flushes, %u of them with two or more trainings of the fill's row processed while "
         "it was outstanding; flushes by cycles after the read fell due (offset:flushes):%s\n",
         placed, with_held, histogram.empty() ? " none" : histogram.c_str());
  printf("check  fence_fill: FENCED_DISCARD by offset (offset:requests):%s\n",
         discards.empty() ? " none" : discards.c_str());
  if (!tb.failed() && with_held < rounds) {
    tb.flag(strf("fence_fill: only %u of %u flushes followed a fill with trainings held behind it", with_held,
                 rounds));
  }
  return 0;
}

// =============================================================================
// Request queue in bursts of keys
// =============================================================================

// Access at which the queue of 4.2 reaches the training limit in a burst at
// one access per cycle, each access pushing a predict and a training
constexpr unsigned kFirstShed = 6;
constexpr unsigned kMinBursts = 16;

struct BurstSeen {
  unsigned accesses     = 0;
  unsigned predicts     = 0;  // queued or shed, as the model counts them
  unsigned trainings    = 0;
  unsigned keyed_run    = 0;  // accesses from the first on that issued both
  unsigned shed_predict = 0;
  unsigned shed_train   = 0;
  unsigned first_shed   = 0;  // access of the first shed training, 1-based
  unsigned kept_after   = 0;  // trainings queued after the first shed
  unsigned start_load   = 0;
  unsigned peak_load    = 0;
  unsigned port_hold    = 0;  // lookup cycles held before the first shed
  unsigned other_hold   = 0;
  unsigned first_port   = 0;  // first access decided after a row-update write held the lookup
  bool     sampled      = false;
  bool     spread       = false;  // not decided at one access per cycle
  uint64_t last_edge    = 0;
  uint64_t reads        = 0;
  std::vector<unsigned> loads;
};

std::string histogram_text(const std::map<unsigned, unsigned>& counts) {
  std::string text;
  for (const auto& entry : counts) text += strf(" %u:%u", entry.first, entry.second);
  return text.empty() ? " none" : text;
}

std::string loads_text(const BurstSeen& burst) {
  std::string text;
  for (unsigned load : burst.loads) text += strf(" %u", load);
  return text;
}

// A burst is held to the claim of 4.2 when it starts with at least twice
// kFirstShed accesses that each issued a predict and a training, at one per
// cycle from an empty queue, with no row read from DRAM. Many PCs may shed
// earlier once a row-update write takes the data array port, which the
// stagger trace provokes with the keys of its lead PCs just before a burst.
int test_burst(Tb& tb, const Options& o, bool many_pcs) {
  unsigned length = 0, gap = 0;
  if (sscanf(o.pace.c_str(), "burst:%u:%u", &length, &gap) != 2 || length < 2 * kFirstShed) {
    tb.fail(strf("burst test needs --pace burst:N:GAP with N of %u or more", 2 * kFirstShed));
    return 1;
  }
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  unsigned passes = trace->passes();
  if (passes <= o.window) {
    tb.fail(strf("burst test needs more passes than the window of %u", o.window));
    return 1;
  }
  tb.reset();
  tb.configure();
  tb.keep_processed(true);
  tb.set_trace(trace.get());

  // Learn
  tb.set_pace("every:4");
  tb.stop_at(passes - o.window);
  run_traffic(tb);
  if (!tb.failed()) tb.drain();
  tb.stop_at(0);

  // Bursts
  Lockstep& model = tb.lockstep();
  auto predicts_issued  = [&] { return model.pmu(pmu::kPredicts) + model.pmu(pmu::kShedPredict); };
  auto trainings_issued = [&] {
    return model.pmu(pmu::kTrainings) + model.pmu(pmu::kShedTrain) + model.pmu(pmu::kShedTrainNew);
  };
  std::vector<BurstSeen> bursts;
  size_t   first     = tb.processed().size();
  uint64_t drops     = tb.counts().drops;
  uint64_t reads     = tb.mem().stats().reads;
  uint64_t shed      = tb.counts().shed_predict;
  uint32_t predicts  = predicts_issued();
  uint32_t trainings = trainings_issued();
  tb.set_pace(o.pace);
  while (!tb.failed() && !tb.traffic_done()) {
    const Vwry_top& top = tb.top();
    bool     acc_port = top.obs_acc_valid_o;
    unsigned load     = (top.obs_req_o >> 3) & 15;
    unsigned hold     = top.obs_mdc_o & 15;
    size_t   before   = tb.processed().size();
    tb.step();
    if (tb.failed()) break;

    if (tb.processed().size() != before) {
      if (!acc_port || tb.processed().size() != before + 1) {
        tb.fail("obs_acc record taken by the harness differs from the port read beside it");
        break;
      }
      const Tb::Processed& record = tb.processed().back();
      unsigned position = unsigned((before - first) % length) + 1;
      if (position == 1) {
        if (!bursts.empty()) bursts.back().reads = tb.mem().stats().reads - reads;
        reads = tb.mem().stats().reads;
        bursts.emplace_back();
      }
      BurstSeen& burst = bursts.back();
      uint32_t predicts_now  = predicts_issued();
      uint32_t trainings_now = trainings_issued();
      bool     predict       = predicts_now != predicts;
      bool     training      = trainings_now != trainings;
      if (predict && training && burst.keyed_run == burst.accesses) burst.keyed_run++;
      burst.accesses++;
      burst.predicts += predict;
      burst.trainings += training;
      burst.shed_predict += unsigned(tb.counts().shed_predict - shed);
      predicts  = predicts_now;
      trainings = trainings_now;
      shed      = tb.counts().shed_predict;
      burst.sampled |= record.sampled;
      if (position == 1) burst.start_load = load;
      else if (record.edge != burst.last_edge + 1) burst.spread = true;
      burst.last_edge = record.edge;
      burst.peak_load = std::max(burst.peak_load, load);
      burst.loads.push_back(load);
      if (record.shed_train) {
        burst.shed_train++;
        if (!burst.first_shed) burst.first_shed = position;
      } else if (training && burst.first_shed) {
        burst.kept_after++;
      }
    }

    // A hold seen now delays the accesses decided from this cycle on
    if (!bursts.empty() && bursts.back().accesses < length) {
      BurstSeen& burst = bursts.back();
      if ((hold & 8) && !burst.first_port) burst.first_port = burst.accesses + 1;
      if (!burst.first_shed && (hold & 8)) burst.port_hold++;
      else if (!burst.first_shed && hold) burst.other_hold++;
    }
  }
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  if (!bursts.empty()) bursts.back().reads = tb.mem().stats().reads - reads;
  if (!tb.failed() && tb.counts().drops != drops) {
    tb.flag(strf("%llu accesses dropped in the bursts, so the access positions are unknown",
                 (unsigned long long)(tb.counts().drops - drops)));
  }
  finish_run(tb);
  print_common(tb);

  // Claims
  std::map<std::string, unsigned> skipped;
  std::map<unsigned, unsigned>    first_at, first_at_held, shed_per_burst, port_at;
  unsigned keyed = 0, held = 0, other = 0, wrong = 0, shed_predicts = 0, peak = 0;
  const BurstSeen* example = nullptr;
  std::string      first_wrong;
  for (size_t b = 0; b < bursts.size(); b++) {
    const BurstSeen& burst = bursts[b];
    if (burst.keyed_run < 2 * kFirstShed) continue;
    keyed++;
    const char* skip = burst.accesses != length ? "incomplete"
                     : burst.spread       ? "not at one access per cycle"
                     : burst.sampled      ? "sampled mode"
                     : burst.reads        ? "row read from DRAM"
                     : burst.start_load   ? "queue not empty at the first access"
                     : nullptr;
    if (skip) {
      skipped[skip]++;
      continue;
    }
    if (!example) example = &burst;
    bool port = burst.port_hold > 0;
    held += port;
    other += !port && burst.other_hold > 0;
    (port ? first_at_held : first_at)[burst.first_shed]++;
    shed_per_burst[burst.shed_train]++;
    port_at[burst.first_port]++;
    shed_predicts += burst.shed_predict;
    peak = std::max(peak, burst.peak_load);

    bool good = burst.kept_after == 0;
    if (many_pcs && port) good &= burst.first_shed >= 1 && burst.first_shed <= kFirstShed;
    else good &= burst.first_shed == kFirstShed;
    if (!good && wrong++ == 0) {
      first_wrong = strf("burst %zu: first shed training at access %u, %u shed, %u queued after it, lookup "
                         "held %u cycles by a row-update write and %u by other causes, queue load%s",
                         b + 1, burst.first_shed, burst.shed_train, burst.kept_after, burst.port_hold,
                         burst.other_hold, loads_text(burst).c_str());
    }
  }
  unsigned qualified = keyed;
  std::string skip_text;
  for (const auto& entry : skipped) {
    qualified -= entry.second;
    skip_text += strf(", %u %s", entry.second, entry.first.c_str());
  }

  printf("figure bursts  %zu bursts of %u, %u starting with %u or more keys, %u held to the claim%s  (make %s)\n",
         bursts.size(), length, keyed, 2 * kFirstShed, qualified, skip_text.c_str(), o.target.c_str());
  printf("figure bursts  first shed training at access (access:bursts):%s; with a row-update write holding the "
         "lookup before it:%s  (make %s)\n",
         histogram_text(first_at).c_str(), histogram_text(first_at_held).c_str(), o.target.c_str());
  printf("figure bursts  trainings shed per burst (shed:bursts):%s; predicts shed %u; lookup held before the first "
         "shed by a row-update write in %u bursts and by other causes only in %u; peak queue load %u  (make %s)\n",
         histogram_text(shed_per_burst).c_str(), shed_predicts, held, other, peak, o.target.c_str());
  printf("figure bursts  first access decided after a row-update write held the lookup (access:bursts, 0 "
         "none):%s  (make %s)\n", histogram_text(port_at).c_str(), o.target.c_str());
  if (example) printf("check  queue load at each access of the first burst held to the claim:%s\n",
                      loads_text(*example).c_str());
  printf("check  claim of 4.2: first shed training at access %u%s, and every later training of the burst shed\n",
         kFirstShed, many_pcs ? ", or earlier after a row-update write took the data array port" : "");

  if (tb.failed()) return 0;
  if (qualified < kMinBursts) {
    tb.flag(strf("only %u bursts could be held to the claim, %u are needed", qualified, kMinBursts));
  }
  if (many_pcs && held == 0) {
    tb.flag("no burst held to the claim had its lookup held by a row-update write before the first shed");
  }
  if (wrong) tb.flag(strf("%u of %u bursts differ from the claim of 4.2, first %s", wrong, qualified,
                          first_wrong.c_str()));
  return 0;
}

// =============================================================================
// Translation prefetching
// =============================================================================

uint64_t xlat_in_flight(const Tb& tb) { return (uint64_t(tb.top().obs_req_o) >> 13) & 7; }
bool     xlat_presented(const Tb& tb) { return tb.top().mmu_pf_valid_o; }

void close_xlat(Tb& tb, bool to_end = false) {
  tb.mmu().hold_ready(-1);
  if (to_end) run_traffic(tb);
  finish_run(tb);
  print_common(tb);
}

// Demand translations alone or beside a data trace
int test_xlat(Tb& tb, const Options& o) {
  auto trace = build_data(tb, o);
  auto xtrace = build_xtrace(tb, o);
  if (tb.failed() || !xtrace) return 1;
  tb.reset();
  tb.configure();
  tb.measure_xlat_latency(o.mmu.pf_ready >= 1.0);
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());
  close_xlat(tb, true);
  return 0;
}

// Events held across a block reset, and the MMU reset alone. Round 0 holds
// the ready low until a line is presented and raises it at the reset edge.
int test_xlat_reset(Tb& tb, const Options& o, bool presented_only) {
  auto trace = build_data(tb, o);
  auto xtrace = build_xtrace(tb, o);
  if (tb.failed() || !xtrace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());

  const unsigned rounds = 3;
  for (unsigned round = 0; round < rounds && !tb.failed(); round++) {
    unsigned kind = presented_only ? 0 : round;
    uint64_t target = tb.xcounts().entered + 400;
    wait_until(tb, [&] { return tb.xcounts().entered >= target; }, 400000, "MMU events in traffic");
    if (tb.failed()) break;

    // MMU reset alone, with a line presented and the ready low
    if (kind == 2) {
      tb.mmu().hold_ready(0);
      wait_until(tb, [&] { return xlat_presented(tb); }, 100000, "a translation prefetch presented");
      uint64_t taken = tb.xcounts().pf_issued;
      tb.log("MMU reset alone");
      tb.reset_mmu(40);
      tb.run(60);
      tb.mmu().hold_ready(1);
      tb.run(4);
      if (tb.xcounts().pf_issued == taken) tb.flag("the line presented across the MMU reset was not taken after it");
      tb.mmu().hold_ready(-1);
      printf("check  MMU reset alone in round %u\n", round);
      continue;
    }

    if (kind == 0) {
      tb.mmu().hold_ready(0);
      wait_until(tb, [&] { return xlat_presented(tb); }, 100000, "a translation prefetch presented");
      if (tb.failed()) break;
      tb.mmu().hold_ready(1);
    }

    // Reset with an MMU event waiting from the release on
    uint64_t issued = tb.xcounts().pf_issued;
    tb.set_reset_noise(true);
    tb.reset_assert();
    tb.push_mmu_event({0, false, 0x1a2b3c4d5ull + round, uint16_t(0x5a5 + round), 0, 1});
    if (kind == 1) tb.push_event({0, false, 0x123456789ull + round, 0x4321, 0, 1});
    else tb.pause_l2(true);
    tb.run(5);
    tb.set_reset_noise(false);
    tb.reset_release();
    tb.step();
    uint64_t first = tb.now() + 3;
    tb.run(4);
    if (tb.xcounts().accepted == 0 || tb.xcounts().first_edge != first) {
      tb.flag(strf("MMU event offered through reset was not accepted at the first edge out of reset (round %u, "
                   "first handshake at edge %llu, expected %llu)", round,
                   (unsigned long long)tb.xcounts().first_edge, (unsigned long long)first));
    }
    if (kind == 0 && tb.xcounts().pf_issued != 0) {
      tb.flag(strf("a translation prefetch was taken across the reset (%llu before it)", (unsigned long long)issued));
    }
    printf("check  block reset in round %u, MMU handshake at edge %llu, %llu MMU events accepted after it\n", round,
           (unsigned long long)tb.xcounts().first_edge, (unsigned long long)tb.xcounts().accepted);
    tb.pause_l2(false);
    tb.mmu().hold_ready(-1);
    tb.configure();
  }

  // CTRL.XLAT_EN is cleared by the reset, so traffic runs on after the last
  // reconfiguration until translations enter the pipeline again
  if (!tb.failed()) {
    wait_until(tb, [&] { return tb.xcounts().entered >= 16; }, 400000, "MMU events after the last reset");
  }
  close_xlat(tb);
  return 0;
}

// Uncorrelated data puts the block into sampled mode beside a learned page
// chase. The data then stops, and the block must stay in sampled mode and
// take no new translation line until correlated data returns it.
int test_xlat_mode_idle(Tb& tb, const Options& o) {
  auto xtrace = build_xtrace(tb, o);
  auto noise  = build_trace(tb, "random:count=200000:pcs=8", o.seed + 7);
  auto walk   = build_trace(tb, "listwalk:nodes=1024:pcs=4:passes=40", o.seed + 9);
  if (tb.failed() || !xtrace) return 1;
  tb.reset();
  tb.configure();
  tb.set_xtrace(xtrace.get());

  // The chase learns first, with no data traffic
  uint64_t learned = tb.xcounts().pf_issued + 64;
  wait_until(tb, [&] { return tb.xcounts().pf_issued >= learned; }, 400000, "the page chase to prefetch");
  tb.set_trace(noise.get());
  wait_until(tb, [&] { return tb.sampled(); }, 400000, "sampled mode on uncorrelated data");
  if (tb.failed()) {
    close_xlat(tb);
    return 0;
  }

  // Data idle for eight epochs of MMU events. The harness has already drawn
  // up to 2,048 accesses of the noise trace, so the count starts once they
  // have all been offered.
  tb.set_trace(nullptr);
  wait_until(tb, [&] { return tb.l2_traffic_done(); }, 400000, "the data accesses already drawn");
  tb.run(64);
  uint64_t taken    = tb.xcounts().pf_issued;
  uint64_t numbered = tb.numbered();
  uint64_t accepted = tb.counts().accepted;
  uint64_t epoch    = o.epoch_len > 0 ? uint64_t(o.epoch_len) : 0x4000;
  bool     left     = false;
  wait_until(tb, [&] { left |= !tb.sampled(); return left || tb.numbered() >= numbered + 8 * epoch; }, 1000000,
             "eight epochs of MMU events with the data idle");
  if (tb.counts().accepted != accepted) {
    tb.flag(strf("%llu L2 events accepted in the idle phase", (unsigned long long)(tb.counts().accepted - accepted)));
  }
  uint64_t during = tb.xcounts().pf_issued - taken;
  printf("check  data idle: %llu events numbered, %s, %llu translation prefetches taken\n",
         (unsigned long long)(tb.numbered() - numbered), left ? "full mode resumed" : "still sampled",
         (unsigned long long)during);
  if (left) tb.flag("the block left sampled mode with no data-class training");
  if (during) tb.flag(strf("%llu translation prefetches taken in sampled mode with the data idle",
                           (unsigned long long)during));

  // Correlated data returns the block to full mode, and the chase prefetches
  tb.set_trace(walk.get());
  wait_until(tb, [&] { return !tb.sampled(); }, 400000, "full mode on correlated data");
  uint64_t again = tb.xcounts().pf_issued + 16;
  wait_until(tb, [&] { return tb.xcounts().pf_issued >= again; }, 400000, "translation prefetches after the return");
  close_xlat(tb);
  return 0;
}

// The ready is held low across a sampled-mode entry and past the staleness
// limit. The presented line must stay, the lines behind it go, and the
// line is taken when the ready rises.
int test_xlat_ready_low(Tb& tb, const Options& o) {
  auto xtrace = build_xtrace(tb, o);
  auto walk   = build_data(tb, o);
  auto noise  = build_trace(tb, "random:count=200000:pcs=8", o.seed + 7);
  if (tb.failed() || !xtrace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(walk.get());
  tb.set_xtrace(xtrace.get());

  uint64_t learned = tb.xcounts().pf_issued + 64;
  wait_until(tb, [&] { return tb.xcounts().pf_issued >= learned; }, 400000, "the page chase to prefetch");
  tb.mmu().hold_ready(0);
  wait_until(tb, [&] { return xlat_presented(tb); }, 200000, "a translation prefetch presented");
  uint64_t dropped = tb.xcounts().rec_outcome[4] + tb.xcounts().rec_outcome[5];
  tb.set_trace(noise.get());
  wait_until(tb, [&] { return tb.sampled(); }, 400000, "sampled mode with the ready low");
  tb.run(200);
  uint64_t issued = tb.xcounts().pf_issued;
  if (!xlat_presented(tb)) tb.flag("no translation prefetch presented after the sampled-mode entry");
  tb.mmu().hold_ready(1);
  tb.run(2);
  printf("check  ready low across the entry: %llu lines dropped behind the presented line, taken %s\n",
         (unsigned long long)(tb.xcounts().rec_outcome[4] + tb.xcounts().rec_outcome[5] - dropped),
         tb.xcounts().pf_issued > issued ? "in sampled mode" : "never");
  if (tb.xcounts().pf_issued != issued + 1) {
    tb.flag(strf("%llu translation prefetches taken when the ready rose in sampled mode, 1 expected",
                 (unsigned long long)(tb.xcounts().pf_issued - issued)));
  }
  tb.run(64);
  if (tb.xcounts().pf_issued != issued + 1) tb.flag("a translation prefetch was taken in sampled mode after the held one");
  tb.set_trace(nullptr);
  close_xlat(tb);
  return 0;
}

// A bus error, then a flush and an invalidate of partition 0, each with
// translation requests in flight and a line presented with the ready low
int test_xlat_fence(Tb& tb, const Options& o) {
  auto trace = build_data(tb, o);
  auto xtrace = build_xtrace(tb, o);
  if (tb.failed() || !xtrace) return 1;
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0xff);
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());

  wait_until(tb, [&] { return tb.irq(); }, 400000, "the bus error interrupt");
  if (tb.failed()) {
    close_xlat(tb);
    return 0;
  }
  unsigned errors = (tb.read(reg::kIrqStatus) >> 4) & 15;
  unsigned part   = errors ? unsigned(__builtin_ctz(errors)) : 0;
  printf("check  bus error on partition %u with %llu translation requests in flight\n", part,
         (unsigned long long)xlat_in_flight(tb));
  tb.expect_walk(part);
  tb.write(reg::kIrqStatus, 1u << (4 + part));
  wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "the invalidate after the error");
  wait_until(tb, [&] { return ((tb.read(reg::kStatus) >> 8) & 15) == 0; }, 400000, "every partition idle");
  tb.write(reg::kIrqStatus, 0xff);
  tb.write(reg::kPartCfg + part * reg::kPartStride, (tb.part_size(part) << 8) | 1);
  tb.clear_walks_done();

  // Flush, then invalidate, of partition 0 with the ready low
  const std::pair<uint32_t, const char*> commands[] = {{0x4, "flush"}, {0x8, "invalidate"}};
  for (const auto& command : commands) {
    if (tb.failed()) break;
    tb.mmu().hold_ready(0);
    wait_until(tb, [&] { return xlat_presented(tb) && xlat_in_flight(tb) > 0; }, 400000,
               "translation requests in flight with a line presented");
    if (tb.failed()) break;
    uint64_t in_flight = xlat_in_flight(tb);
    uint64_t issued    = tb.xcounts().pf_issued;
    tb.expect_walk(0);
    tb.write(reg::kCmd, command.first);
    wait_until(tb, [&] { return tb.walks_done() & 1; }, 400000, std::string("the ") + command.second);
    printf("check  %s of partition 0 with %llu translation requests in flight and the ready low, %s\n",
           command.second, (unsigned long long)in_flight, tb.failed() ? "not completed" : "completed");
    if (tb.xcounts().pf_issued != issued) tb.flag("a translation prefetch was taken with the ready low");
    tb.clear_walks_done();
    tb.mmu().hold_ready(-1);
    tb.run(500);
  }
  close_xlat(tb);
  return 0;
}

// XLAT_EN toggled while an MMU event arrives in every cycle. Bit 18 of
// obs_mmu_o is checked for each event against the write edges.
int test_xlat_enable_edge(Tb& tb, const Options& o) {
  auto trace = build_data(tb, o);
  auto xtrace = build_xtrace(tb, o);
  if (tb.failed() || !xtrace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  tb.set_xtrace(xtrace.get());
  Rng rng(o.seed ^ 0xc7a1ull);
  uint32_t ctrl = tb.read(reg::kCtrl);
  unsigned toggles = 0;
  for (; toggles < 64 && !tb.failed(); toggles++) {
    tb.run(rng.range(8, 80));
    ctrl ^= 1u << 6;
    tb.write(reg::kCtrl, ctrl);
  }
  printf("check  XLAT_EN written %u times, %llu MMU events filtered off, %llu entered\n", toggles,
         (unsigned long long)tb.xcounts().filt_off, (unsigned long long)tb.xcounts().entered);
  if (!tb.xcounts().filt_off || !tb.xcounts().entered) tb.flag("XLAT_EN toggles did not both filter and pass events");
  close_xlat(tb);
  return 0;
}

// =============================================================================
// Both request classes on one row
// =============================================================================

// Partition 0 alone, of one row, so every key of both classes trains and
// predicts that row. Each round sends three MMU misses of one context on
// consecutive cycles, then 24 L2 misses of one PC, on lines drawn from a set
// of 16. The model fails the run on an obs_upd record of the row that comes
// ahead of an earlier training, and on a merge or batch that misses one.
int test_row_order(Tb& tb, const Options& o) {
  Rng rng(o.seed * 0x9e3779b9ull + 11);
  tb.reset();
  tb.configure();
  for (unsigned part = 1; part < 4; part++) {
    tb.write(reg::kPartCfg + part * reg::kPartStride, tb.part_size(part) << 8);
  }

  std::vector<uint64_t> lines;
  while (lines.size() < 16) {
    uint64_t line = rng.range(1, (1ull << 28) - 1);
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }

  constexpr unsigned kRounds = 20;
  unsigned rounds = 0;
  for (; rounds < kRounds && !tb.failed(); rounds++) {
    for (unsigned n = 0; n < 3; n++) {
      tb.push_mmu_event({0, false, lines[rng.range(0, 15)], 0x4321, 0, 1});
    }
    tb.run(3 + 6);
    for (unsigned n = 0; n < 24; n++) tb.push_event({0, false, lines[rng.range(0, 15)], 0x1234, 0, 1});
    tb.run(24 + rng.range(0, 40));
  }
  printf("check  %u rounds of 3 MMU and 24 L2 misses on one row, %llu trainings unreported at the end of "
         "the traffic\n",
         rounds, (unsigned long long)tb.lockstep().trainings_pending());
  finish_run(tb);

  // Trainings queued behind unreported trainings of the other class, by how
  // many of those were ahead. Without them the order rule is not exercised.
  std::array<uint64_t, 4> behind = tb.lockstep().trainings_behind_other_class();
  printf("check  trainings queued behind 1, 2, 3 and 4 or more unreported trainings of the other class on the "
         "row: %llu %llu %llu %llu\n",
         (unsigned long long)behind[0], (unsigned long long)behind[1], (unsigned long long)behind[2],
         (unsigned long long)behind[3]);
  if (!tb.failed() && (behind[0] < 8 || behind[1] + behind[2] + behind[3] < 8)) {
    tb.flag("fewer than 8 trainings queued behind one, or behind more than one, unreported training of the other "
            "class, so the order rule was not exercised");
  }
  print_common(tb);
  return 0;
}

// =============================================================================
// Translation requests on the rows of data keys
// =============================================================================

// The class enters the row hash at bit 3, so a page equal to a line with bit
// 3 inverted has the row of that line. Lines are drawn with bit 3 clear, so
// no page is also a line.
uint64_t aliasing_page(uint64_t line) { return line | 8; }

std::vector<uint64_t> lines_on_own_rows(Rng& rng, size_t count, unsigned size, std::unordered_set<uint32_t>& rows) {
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint64_t line = rng.range(1, (1ull << 28) - 1) & ~uint64_t(8);
    if (rows.insert(spec_row_index(line, 1, size)).second) lines.push_back(line);
  }
  return lines;
}

uint32_t read_counter(Tb& tb, unsigned index) { return tb.read(reg::kPmu + 4 * index); }

// Handshake edge of the first prefetch of the merge or trigger batches of
// seq, as the model paired them, or 0 when none was issued
uint64_t first_issue_of(Tb& tb, unsigned seq, uint64_t event_edge) {
  uint64_t issue = ~uint64_t(0);
  for (const Lockstep::BatchIssued& batch : tb.lockstep().batches_of(seq, event_edge)) {
    if (batch.issued && batch.first_issue < issue) issue = batch.first_issue;
  }
  return issue == ~uint64_t(0) ? 0 : issue;
}

struct LatencyFigure {
  uint64_t count = 0;
  uint64_t sum   = 0;
  uint64_t worst = 0;

  void add(uint64_t cycles) {
    count++;
    sum += cycles;
    worst = std::max(worst, cycles);
  }
  double mean() const { return ratio(double(sum), double(count)); }
};

// Slots of the measured accesses: an MMU event 0 to 10 cycles ahead of the
// L2 event, then one without
constexpr unsigned kAliasLeads    = 11;
constexpr unsigned kAliasLines    = 96;
constexpr unsigned kAliasPasses   = 3;
constexpr unsigned kAliasMinimum  = 8;
constexpr uint64_t kAliasLimit    = 12;
constexpr uint16_t kAliasPc       = 0x1234;
constexpr uint16_t kAliasContext  = 0x4321;

// A context first trains the pages, so every page is a member key. The lines
// of one PC then take the rows with their own tags, and the trainings of the
// pages are discarded from then on. At H 2 the MMU event of page j + 2 trains
// the row of line j, and each measured access of line j is led by it.
int test_alias_latency(Tb& tb, const Options& o) {
  if (o.hist != 2 || o.sparsity != 1 || o.throttle != 0) {
    tb.fail("alias: the test needs --hist 2, --sparsity 1 and --throttle 0");
    return 1;
  }
  Rng rng(o.seed * 0x9e3779b9ull + 23);
  tb.reset();
  tb.configure();
  std::unordered_set<uint32_t> rows;
  const std::vector<uint64_t> lines = lines_on_own_rows(rng, kAliasLines, tb.part_size(0), rows);
  auto page_event = [&](size_t j) {
    return MmuEvent{0, false, aliasing_page(lines[j % kAliasLines]), kAliasContext, 0, 1};
  };
  auto line_event = [&](size_t j) { return L2Event{0, false, lines[j % kAliasLines], kAliasPc, 0, 1}; };

  // Pages, then lines, each settled before the next
  for (size_t j = 0; j < 3 * kAliasLines + 2 && !tb.failed(); j++) {
    tb.push_mmu_event(page_event(j));
    tb.drain(8);
  }
  for (size_t j = 0; j < 3 * kAliasLines && !tb.failed(); j++) {
    tb.push_event(line_event(j));
    tb.drain(8);
  }
  tb.keep_processed(true);

  // Measured passes, one access at a time
  std::array<LatencyFigure, kAliasLeads + 1> by_slot{};
  std::array<LatencyFigure, kAliasLeads + 1> to_merge{};
  LatencyFigure led;
  unsigned on_chip = 0, not_on_chip = 0, without_prefetch = 0, over = 0;
  std::string first_over;
  size_t processed_from = 0;
  for (size_t j = 0; j < kAliasPasses * kAliasLines && !tb.failed(); j++) {
    unsigned slot = unsigned(j % (kAliasLeads + 1));
    bool     with_page = slot < kAliasLeads;
    uint32_t keys_before   = read_counter(tb, pmu::kKeys);
    uint32_t hits_before   = read_counter(tb, pmu::kPredictHit);
    uint32_t misses_before = read_counter(tb, pmu::kPredictMiss);
    uint64_t mmu_before    = tb.xcounts().accepted;
    if (with_page) {
      tb.push_mmu_event(page_event(j + 2));
      tb.run(slot);
    }
    uint64_t accepted = tb.counts().accepted;
    tb.push_event(line_event(j));
    wait_until(tb, [&] { return tb.counts().accepted > accepted; }, 1000, "event acceptance");
    if (tb.failed()) break;
    uint64_t event_edge = tb.last_event_edge();
    unsigned seq        = tb.last_event_seq();
    if (with_page && (tb.xcounts().accepted != mmu_before + 1 || event_edge - tb.xcounts().last_edge != slot)) {
      tb.fail(strf("alias: the MMU event of seq %u was to lead its L2 event by %u cycles", seq, slot));
      break;
    }

    uint64_t line = 0;
    wait_until(tb, [&] { return find_processed(tb, seq, processed_from, &line); }, kLatencySettle,
               strf("the obs_acc record of seq %u", seq));
    wait_until(tb, [&] { return tb.lockstep().access_settled(seq); }, kLatencySettle,
               strf("the merge, batches and prefetches of seq %u", seq));
    tb.drain(16);
    if (tb.failed()) break;

    // Every predict of the access and of its MMU event hit
    uint32_t keys   = read_counter(tb, pmu::kKeys) - keys_before;
    uint32_t hits   = read_counter(tb, pmu::kPredictHit) - hits_before;
    uint32_t misses = read_counter(tb, pmu::kPredictMiss) - misses_before;
    if (keys != 1u + with_page || hits != keys || misses != 0) {
      not_on_chip++;
      continue;
    }
    on_chip++;
    const Tb::MergeSeen* merge = tb.merge_seen(uint16_t(seq));
    if (merge) to_merge[slot].add(merge->edge - event_edge);
    uint64_t issue = first_issue_of(tb, seq, event_edge);
    if (!issue) {
      without_prefetch++;
      continue;
    }
    if (tb.first_pf_after(issue - 1) != issue) {
      tb.fail(strf("alias: the model issued a prefetch of seq %u at cycle %llu, pf_o shows no handshake there", seq,
                   (unsigned long long)issue));
      break;
    }
    uint64_t latency = issue - event_edge;
    by_slot[slot].add(latency);
    if (with_page) led.add(latency);
    if (latency > kAliasLimit && over++ == 0) {
      first_over = strf("seq %u, line %010llx, MMU event %u cycles ahead, %llu cycles", seq,
                        (unsigned long long)line, slot, (unsigned long long)latency);
    }
  }

  printf("perf   key events with every predict hitting %u, others %u, with no prefetch issued %u\n", on_chip,
         not_on_chip, without_prefetch);
  for (unsigned slot = 0; slot <= kAliasLeads; slot++) {
    const LatencyFigure& f = by_slot[slot];
    std::string lead = slot < kAliasLeads ? strf("MMU event %2u cycles ahead", slot) : std::string("no MMU event");
    printf("perf   latency with %-26s count %3llu mean %6.2f max %3llu; to the merge record mean %6.2f max %3llu\n",
           lead.c_str(), (unsigned long long)f.count, f.mean(), (unsigned long long)f.worst, to_merge[slot].mean(),
           (unsigned long long)to_merge[slot].worst);
  }
  printf("perf   latency with an MMU event on the row  count %llu mean %.2f max %llu, %u over %llu cycles%s%s\n",
         (unsigned long long)led.count, led.mean(), (unsigned long long)led.worst, over,
         (unsigned long long)kAliasLimit, over ? ", first " : "", first_over.c_str());

  const char* name = "first prefetch after a key on a page's row";
  unsigned thin = 0;
  for (const LatencyFigure& f : by_slot) thin += f.count < kAliasMinimum;
  if (tb.failed()) {
    target_not_measured(tb, name, "the run stopped on a failure");
  } else if (thin) {
    target_not_measured(tb, name, strf("%u slots have fewer than %u key events with a prefetch", thin, kAliasMinimum));
  } else {
    report_target(tb, name, double(led.worst), "<=", double(kAliasLimit), "cycles");
    report_target(tb, "first prefetch after a key, no MMU event", double(by_slot[kAliasLeads].worst), "<=",
                  double(kAliasLimit), "cycles");
  }
  finish_run(tb);
  print_common(tb);
  return 0;
}

// Four PCs of 32 lines each, with S 4 and H 4, so a quarter of the events are
// keys. Rows are warmed at one event per 16 cycles.
constexpr unsigned kAgedPcs      = 4;
constexpr unsigned kAgedLines    = 32;
constexpr unsigned kAgedWarm     = 4;
constexpr unsigned kAgedPasses   = 3;
constexpr unsigned kAgedTail     = 1000;
constexpr uint16_t kAgedPc       = 0x1230;
constexpr uint16_t kAgedContext  = 0x5678;
constexpr unsigned kAgedMmuStart = 16;
constexpr unsigned kAgedMmuGap   = 8;
constexpr uint64_t kAgedMinBusy  = 100;

struct AgedSeen {
  uint64_t      events       = 0;
  uint64_t      drops        = 0;
  uint64_t      shed         = 0;
  uint64_t      longest_wait = 0;
  uint64_t      full_share   = 0;  // cycles with 4 translation requests in flight
  unsigned      keys_hit     = 0;
  unsigned      keys_missed  = 0;
  unsigned      without_prefetch = 0;
  LatencyFigure latency;           // to the first prefetch
  LatencyFigure to_merge;          // to the obs_merge record
  PmuSnapshot   pmu{};
  uint32_t      share_shed   = 0;
};

// One event per 2 cycles for whole passes over the lines, with the MMU events
// of pages at one per 8 cycles from cycle 16 on. Every cycle is sampled
// until the tail ends, for the data head waiting at admission (obs_req_o
// bits 6:3 and 2) and the hit flag of each data merge.
AgedSeen aged_window(Tb& tb, const std::vector<uint64_t>& lines, const std::vector<MmuEvent>& pages) {
  AgedSeen seen;
  PmuSnapshot before = tb.read_pmu();
  uint32_t share_before = tb.read(reg::kPmu + 4 * (pmu::kXFirst + pmu::kXShareShed));
  Tb::Counts counts = tb.counts();

  struct DataEvent {
    uint64_t edge;
    int      hit = -1;
  };
  std::unordered_map<unsigned, DataEvent> data;
  uint64_t accepted = tb.counts().accepted;
  uint64_t waiting  = 0;
  uint64_t events   = uint64_t(kAgedPasses) * lines.size();
  for (uint64_t cycle = 0; cycle < 2 * events + kAgedTail && !tb.failed(); cycle++) {
    if (cycle % 2 == 0 && cycle / 2 < events) {
      uint64_t j = cycle / 2;
      tb.push_event({0, false, lines[(j % kAgedPcs) * kAgedLines + (j / kAgedPcs) % kAgedLines],
                     uint16_t(kAgedPc + j % kAgedPcs), 0, 1});
    }
    if (cycle >= kAgedMmuStart && (cycle - kAgedMmuStart) % kAgedMmuGap == 0) {
      uint64_t m = (cycle - kAgedMmuStart) / kAgedMmuGap;
      if (m < pages.size()) tb.push_mmu_event(pages[m]);
    }
    tb.step();

    if (tb.counts().accepted != accepted) {
      accepted = tb.counts().accepted;
      data[tb.last_event_seq()] = {tb.last_event_edge()};
    }
    const Vwry_top& top = tb.top();
    uint64_t req = uint64_t(top.obs_req_o);
    waiting = ((req >> 3) & 15) != 0 && ((req >> 2) & 1) ? waiting + 1 : 0;
    seen.longest_wait = std::max(seen.longest_wait, waiting);
    seen.full_share += xlat_in_flight(tb) == 4;
    if (top.obs_merge_valid_o) {
      uint64_t merge = uint64_t(top.obs_merge_o);
      auto found = data.find(unsigned((merge >> 11) & 0xffff));
      if (!((merge >> 33) & 1) && found != data.end()) found->second.hit = int((merge >> 2) & 1);
    }
  }
  tb.drain(16);
  if (tb.failed()) return seen;

  seen.events = data.size();
  seen.drops  = tb.counts().drops - counts.drops;
  seen.shed   = tb.counts().data_shed - counts.data_shed;
  for (const auto& entry : data) {
    if (entry.second.hit < 0) continue;
    if (!entry.second.hit) {
      seen.keys_missed++;
      continue;
    }
    seen.keys_hit++;
    const Tb::MergeSeen* merge = tb.merge_seen(uint16_t(entry.first));
    if (merge) seen.to_merge.add(merge->edge - entry.second.edge);
    uint64_t issue = first_issue_of(tb, entry.first, entry.second.edge);
    if (issue) seen.latency.add(issue - entry.second.edge);
    else seen.without_prefetch++;
  }
  PmuSnapshot after = tb.read_pmu();
  for (unsigned n = 0; n < pmu::kCount; n++) seen.pmu[n] = after[n] - before[n];
  seen.share_shed = tb.read(reg::kPmu + 4 * (pmu::kXFirst + pmu::kXShareShed)) - share_before;
  return seen;
}

void print_aged(const char* label, const AgedSeen& s) {
  printf("perf   %-8s data events %llu, dropped %llu, requests shed %llu; data head waiting at admission for at most "
         "%llu cycles in a row; 4 translation requests in flight for %llu cycles\n",
         label, (unsigned long long)s.events, (unsigned long long)s.drops, (unsigned long long)s.shed,
         (unsigned long long)s.longest_wait, (unsigned long long)s.full_share);
  printf("perf   %-8s key predicts hit %u, missed %u; cycles from the handshake of a key that hit to its merge "
         "record: count %llu mean %.2f max %llu\n",
         label, s.keys_hit, s.keys_missed, (unsigned long long)s.to_merge.count, s.to_merge.mean(),
         (unsigned long long)s.to_merge.worst);
  printf("perf   %-8s to its first prefetch: count %llu mean %.2f max %llu, %u without a prefetch\n", label,
         (unsigned long long)s.latency.count, s.latency.mean(), (unsigned long long)s.latency.worst,
         s.without_prefetch);
  printf("pmu    %-8s EV_DROP_FULL %u SHED_PREDICT %u SHED_TRAIN %u SHED_TRAIN_NEW %u SHED_BATCH %u "
         "XLAT_SHARE_SHED %u\n",
         label, s.pmu[pmu::kDropFull], s.pmu[pmu::kShedPredict], s.pmu[pmu::kShedTrain], s.pmu[pmu::kShedTrainNew],
         s.pmu[pmu::kShedBatch], s.share_shed);
}

// A context makes a new key of a cold page, trains it while its predict waits
// for the fill, and predicts it again, so the second predict heads the
// translation queue until the fill returns. The same windows run without the
// MMU events first.
int test_aged_hold(Tb& tb, const Options& o) {
  if (o.hist != 4 || o.sparsity != 4 || o.throttle != 0) {
    tb.fail("aged: the test needs H 4, S 4 and --throttle 0");
    return 1;
  }
  Rng rng(o.seed * 0x9e3779b9ull + 29);
  tb.reset();
  tb.configure();
  std::unordered_set<uint32_t> rows;
  const std::vector<uint64_t> lines = lines_on_own_rows(rng, kAgedPcs * kAgedLines, tb.part_size(0), rows);
  std::vector<MmuEvent> pages;
  for (uint64_t line : lines_on_own_rows(rng, 8, tb.part_size(0), rows)) {
    pages.push_back({0, false, aliasing_page(line), kAgedContext, 0, 1});
  }

  // Three pages, the cold key, four pages of which the last trains the key,
  // then the key again
  pages.push_back(pages[3]);

  // Warm rows
  for (uint64_t j = 0; j < uint64_t(kAgedWarm) * lines.size() && !tb.failed(); j++) {
    tb.push_event({0, false, lines[(j % kAgedPcs) * kAgedLines + (j / kAgedPcs) % kAgedLines],
                   uint16_t(kAgedPc + j % kAgedPcs), 0, 1});
    tb.run(16);
  }
  tb.drain(16);

  AgedSeen alone = tb.failed() ? AgedSeen() : aged_window(tb, lines, {});
  AgedSeen beside = tb.failed() ? AgedSeen() : aged_window(tb, lines, pages);
  print_aged("alone", alone);
  print_aged("beside", beside);

  const std::pair<const char*, const AgedSeen*> windows[] = {{"alone", &alone}, {"beside an aged head", &beside}};
  for (const auto& window : windows) {
    const AgedSeen& s = *window.second;
    std::string suffix = strf(" at one event per 2 cycles, %s", window.first);
    if (tb.failed()) {
      target_not_measured(tb, "data requests shed" + suffix, "the run stopped on a failure");
    } else if (s.keys_missed || !s.keys_hit) {
      target_not_measured(tb, "data requests shed" + suffix,
                          strf("%u key predicts missed and %u hit, every data row must be on chip", s.keys_missed,
                               s.keys_hit));
    } else {
      report_target(tb, "data events dropped" + suffix, double(s.pmu[pmu::kDropFull]), "<=", 0, "events");
      report_target(tb, "data requests shed" + suffix, double(s.shed), "<=", 0, "requests");
    }
  }
  if (!tb.failed() && beside.full_share < kAgedMinBusy) {
    tb.flag(strf("aged: 4 translation requests were in flight for %llu cycles, at least %llu required for the "
                 "head to age on its fill",
                 (unsigned long long)beside.full_share, (unsigned long long)kAgedMinBusy));
  }
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// STALE_LIMIT lowered under an offered prefetch
// =============================================================================

bool pf_offered(const Tb& tb) { return tb.top().pf_valid_o; }
uint64_t pf_offered_line(const Tb& tb) { return uint64_t(tb.top().pf_o) >> 3; }

// Lines of a batch enqueued in the cycle shown, from the batch of the cycle
// before and the drop records that follow it. Called once a cycle with the
// input buffer empty, which holds while batches stay at four lines or fewer.
struct EnqueueWatch {
  unsigned batch_lines = 0;
  unsigned sample(const Tb& tb) {
    const Vwry_top& t = tb.top();
    unsigned dropped = 0;
    for (unsigned r = 0; r < 4; r++) dropped += unsigned(get_wide_bits(t.obs_pf_o, 61 * r + 60, 1));
    unsigned entered = batch_lines > dropped ? batch_lines - dropped : 0;
    batch_lines = t.obs_batch_valid_o ? unsigned(get_wide_bits(t.obs_batch_o, 608, 5)) : 0;
    return entered;
  }
};

// ISSUE is written with STALE_LIMIT 2, 3, 4 and 5 while a line has been
// offered with pf_ready_i low for 30 to 50 cycles, and then with 12 once the
// offered line has waited 55 cycles and a second line has just entered the
// queue. The port checks fail the run when the offered line changes or is
// dropped as stale while pf_valid_o is high.
int test_stale_lower(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  Rng rng(o.seed + 5);
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  wait_until(tb, [&] { return tb.counts().pf_issued >= 64; }, 400000, "the walk to prefetch");

  const unsigned limits[] = {2, 3, 4, 5, 12};
  unsigned left_untaken = 0;
  for (unsigned limit : limits) {
    if (tb.failed()) break;
    bool second = limit == 12;
    uint64_t offered = 0, line = 0, issued = 0;
    unsigned entered = 0;
    if (!second) {
      tb.l2().hold_ready(0);
      tb.run(2);
      wait_until(tb, [&] { return pf_offered(tb); }, 100000, "a prefetch offered");
      if (tb.failed()) break;
      offered = tb.now();
      line    = pf_offered_line(tb);
      issued  = tb.counts().pf_issued;
      tb.run(rng.range(30, 50));
    } else {
      // Lines queued behind the offered one age with it and go stale too, so
      // events are let in one at a time until the offered line is alone,
      // and an attempt that leaves other lines behind it is given up and
      // tried again. Events are then let in until a line enters the queue.
      bool placed = false;
      EnqueueWatch watch;
      unsigned in_queue = 0;
      auto one_event = [&] {
        uint64_t accepted = tb.counts().accepted;
        tb.hold_events(false);
        wait_until(tb, [&] { in_queue += watch.sample(tb); return tb.counts().accepted > accepted; }, 100000,
                   "an event accepted");
        tb.hold_events(true);
        for (unsigned n = 0; n < 24 && !tb.failed() && !pf_offered(tb); n++) {
          tb.step();
          in_queue += watch.sample(tb);
        }
      };
      for (unsigned attempt = 0; attempt < 64 && !placed && !tb.failed(); attempt++) {
        tb.l2().hold_ready(-1);
        tb.hold_events(true);
        wait_until(tb, [&] { return !pf_offered(tb) && tb.now() - tb.last_pf_edge() > 64 && tb.quiet(); }, 100000,
                   "the issue queue to empty");
        tb.l2().hold_ready(0);
        tb.run(2);
        in_queue = 0;
        watch    = EnqueueWatch{};
        while (!tb.failed() && !pf_offered(tb)) one_event();
        for (unsigned n = 0; n < 8 && !tb.failed(); n++) {
          tb.step();
          in_queue += watch.sample(tb);
        }
        if (tb.failed()) break;

        // A batch line that entered with the offered one is taken out of
        // the way by one transfer, and then becomes the offered line
        if (in_queue == 2) {
          uint64_t first = pf_offered_line(tb);
          issued = tb.counts().pf_issued;
          tb.l2().hold_ready(1);
          tb.step();
          in_queue += watch.sample(tb);
          tb.l2().hold_ready(0);
          for (unsigned n = 0; n < 4 && !tb.failed(); n++) {
            tb.step();
            in_queue += watch.sample(tb);
          }
          if (tb.counts().pf_issued != issued + 1 || !pf_offered(tb) || pf_offered_line(tb) == first) continue;
          in_queue--;
        }
        if (in_queue != 1) continue;
        offered = tb.now();
        line    = pf_offered_line(tb);
        issued  = tb.counts().pf_issued;
        while (!tb.failed() && tb.now() - offered < 50) {
          tb.step();
          in_queue += watch.sample(tb);
        }
        if (in_queue != 1) continue;
        while (!tb.failed() && tb.now() - offered < 70 && !entered) {
          uint64_t accepted = tb.counts().accepted;
          tb.hold_events(false);
          wait_until(tb, [&] { entered = watch.sample(tb); return tb.counts().accepted > accepted; }, 100000,
                     "an event accepted");
          tb.hold_events(true);
          for (unsigned n = 0; n < 24 && !tb.failed() && !entered; n++) {
            tb.step();
            entered = watch.sample(tb);
          }
        }
        placed = !tb.failed() && entered && tb.now() - offered >= 53 && pf_offered(tb) &&
                pf_offered_line(tb) == line;
        if (!placed) entered = 0;
      }
      if (!tb.failed() && !placed) tb.fail("no attempt placed a line behind the offered one after 53 cycles");
      if (tb.failed()) break;
    }
    uint64_t waited = tb.now() - offered;
    tb.write(reg::kIssue, 16u | limit << 8 | 16u << 16);
    uint64_t written = tb.last_apb_edge();

    // The line has waited longer than every new limit, and STALE_LIMIT was
    // 0 before. It must stay offered in the cycle after the access cycle,
    // fall in the next one and be dropped as stale there.
    bool sampled   = tb.top().obs_sampled_o;
    bool kept      = pf_offered(tb) && pf_offered_line(tb) == line;
    tb.step();
    bool fell      = !pf_offered(tb);
    sampled       |= tb.top().obs_sampled_o;
    tb.step();
    uint64_t head  = get_wide_bits(tb.top().obs_pf_o, 61 * 4, 61);
    bool     stale = tb.top().obs_pf_valid_o && ((head >> 60) & 1) && (head & 7) == 4 &&
                     ((head >> 22) & ((1ull << 38) - 1)) == line;
    sampled       |= tb.top().obs_sampled_o;
    if (!tb.failed() && !sampled) {
      if (!kept) {
        tb.flag(strf("line %010llx not offered in the cycle after the access cycle of the STALE_LIMIT %u write",
                     (unsigned long long)line, limit));
      } else if (!fell || !stale) {
        tb.flag(strf("line %010llx, %llu cycles old, %s in the second cycle after the access cycle of the "
                     "STALE_LIMIT %u write",
                     (unsigned long long)line, (unsigned long long)waited,
                     fell ? "not dropped as stale" : "still offered", limit));
      }
    }
    if (sampled) printf("check  STALE_LIMIT %u write met sampled mode, its timing not judged\n", limit);
    tb.run(14);
    bool still = pf_offered(tb) && pf_offered_line(tb) == line && tb.counts().pf_issued == issued;
    printf("check  STALE_LIMIT %u written at cycle %llu with line %010llx offered since cycle %llu (%llu cycles)%s, "
           "%s\n",
           limit, (unsigned long long)written, (unsigned long long)line, (unsigned long long)offered,
           (unsigned long long)waited,
           second ? strf(", %u lines entered the queue just before", entered).c_str() : "",
           still ? "still offered 16 cycles later" : "left the port");
    if (still) tb.flag(strf("line offered %llu cycles still held 16 cycles after STALE_LIMIT %u was written",
                            (unsigned long long)waited, limit));
    if (!still) left_untaken++;

    tb.l2().hold_ready(-1);
    tb.hold_events(false);
    run_events(tb, 200);
    tb.write(reg::kIssue, 16u | 0u << 8 | 16u << 16);
    run_events(tb, 200);
  }
  printf("check  %u of 5 offered lines left the port after the write\n", left_untaken);
  tb.l2().hold_ready(-1);
  tb.set_trace(nullptr);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Predict outstanding across 16 reallocations of its PC entry
// =============================================================================

// Tree pseudo-LRU of one PC table set, with every way valid
struct PlruSet {
  unsigned b0 = 0, b1 = 0, b2 = 0;
  void touch(unsigned way) {
    if (way < 2) {
      b0 = 1;
      b1 = (way & 1) ^ 1;
    } else {
      b0 = 0;
      b2 = (way & 1) ^ 1;
    }
  }
  unsigned victim() const { return b0 == 0 ? b1 : 2 + b2; }
};

// PC hashes 0x25, 0x35 and 0x45 take three ways of set 5, and 0x15 the
// fourth with six accesses whose predicts read DRAM. PC hashes 0x645,
// 0x655 and so on then take the set's victim one access at a time, until
// 0x15's way has been reallocated --reallocs less one times (15 by
// default). The PC that takes it next repeats the six lines, so its key
// list holds the lines of 0x15 at the same indices when the first row
// returns. That row must be stale. With other_part the new owner is in
// partition 1, and the rows in DRAM were trained by the six lines and
// flushed first, so they hold the keys' tags.
int test_realloc_wrap(Tb& tb, const Options& o, bool other_part) {
  Rng rng(o.seed * 0x2545f491ull + 3);
  tb.reset();
  tb.configure();
  tb.keep_processed(true);

  // One access, offered once the one before it was processed
  auto access = [&](uint16_t pc, uint64_t line, uint8_t part) {
    size_t before = tb.processed().size();
    tb.push_event({0, false, line, pc, part, 1});
    wait_until(tb, [&] { return tb.processed().size() > before; }, 2000, "an access to be processed");
    return tb.failed() ? Tb::Processed{} : tb.processed().back();
  };

  std::vector<uint64_t> lines;
  while (lines.size() < 7) {
    uint64_t line = rng.range(1, (1ull << 30) - 1);
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  uint64_t warm = lines.back();
  lines.pop_back();

  // Rows of the six lines trained with their tags, then written to DRAM
  if (other_part) {
    for (uint64_t line : lines) access(0x13, line, 0);
    for (unsigned n = 0; n < o.hist; n++) access(0x13, rng.range(1, (1ull << 30) - 1), 0);
    tb.drain();
    if (!tb.failed()) flush_partition(tb, 0);
  }

  // The row of the line of the series accesses, brought on chip
  access(0x17, warm, 0);
  tb.drain();

  PlruSet  plru;
  unsigned set = 0, way = 0;
  bool     same_set = true;
  for (uint16_t pc : {0x25, 0x35, 0x45}) {
    Tb::Processed seen = access(pc, rng.range(1, (1ull << 30) - 1), 0);
    if (pc == 0x25) set = seen.idx / 4;
    same_set &= seen.idx / 4 == set;
    plru.touch(seen.idx % 4);
  }
  std::vector<uint16_t> first_seqs;
  uint64_t first_processed = 0;
  for (uint64_t line : lines) {
    Tb::Processed seen = access(0x15, line, 0);
    if (first_seqs.empty()) first_processed = seen.edge;
    way = seen.idx % 4;
    same_set &= seen.idx / 4 == set;
    plru.touch(way);
    first_seqs.push_back(seen.seq);
  }
  uint64_t predicted = tb.now();
  if (!same_set) tb.flag("PC hashes 0x25, 0x35, 0x45 and 0x15 were not placed in one PC table set");

  // The series, until the allocation of the way given by --reallocs
  if (o.reallocs < 1 || o.reallocs > 1024) {
    tb.fail("realloc_wrap: --reallocs must be 1 to 1024");
    return 1;
  }
  unsigned reallocations = 0, series = 0;
  uint64_t first_reallocation = 0;
  uint16_t owner = 0;
  uint64_t repeated = 0;
  while (!tb.failed() && series < 8 * o.reallocs + 64) {
    uint16_t pc = uint16_t(0x645 + 0x10 * series++);
    if (plru.victim() == way && reallocations == o.reallocs - 1) {
      owner = pc;
      for (uint64_t line : lines) {
        Tb::Processed seen = access(pc, line, other_part ? 1 : 0);
        if (!repeated) repeated = tb.now();
        if (seen.idx != set * 4 + way) tb.flag(strf("PC hash 0x%03x left the way it was allocated", pc));
        plru.touch(way);
      }
      break;
    }
    unsigned expected = plru.victim();
    Tb::Processed seen = access(pc, warm, 0);
    if (seen.idx / 4 != set || seen.idx % 4 != expected) {
      tb.flag(strf("PC hash 0x%03x allocated entry %u, the pseudo-LRU victim is entry %u", pc, seen.idx,
                   set * 4 + expected));
      break;
    }
    if (expected == way && !reallocations) first_reallocation = tb.now();
    if (expected == way) reallocations++;
    plru.touch(expected);
  }

  // The row's record is judged in its cycle, ahead of the records it affects
  const Tb::MergeSeen* merge = nullptr;
  if (!first_seqs.empty()) {
    wait_until(tb, [&] { return (merge = tb.merge_seen(first_seqs.front())) != nullptr; }, 4000,
               "the row of the first predict");
  }
  printf("check  way %u of set %u: 0x15 predicted by cycle %llu, reallocated %u times, PC hash 0x%03x in "
         "partition %u repeated the lines from cycle %llu; row of seq %u recorded %s\n",
         way, set, (unsigned long long)predicted, reallocations + (owner ? 1 : 0), owner, other_part ? 1 : 0,
         (unsigned long long)repeated, first_seqs.empty() ? 0 : first_seqs.front(),
         merge ? strf("at cycle %llu with outcome %u", (unsigned long long)merge->edge, merge->outcome).c_str()
               : "never");
  if (!tb.failed() && !owner) {
    tb.flag(strf("the way of PC hash 0x15 was not allocated %u times", o.reallocs));
  }
  // The row cannot be decided before its read returns, which is at least
  // the shortest read latency after its predict, so a way reallocated
  // before that makes the row stale
  if (!tb.failed() && merge && first_reallocation &&
      first_reallocation < first_processed + o.axi.latency_min - 8 && merge->outcome != 1) {
    tb.fail(strf("row of the predict of seq %u recorded with outcome %u, stale expected, as its entry was "
                 "reallocated before its read could return",
                 first_seqs.front(), merge->outcome));
  }
  if (!tb.failed() && merge && owner && merge->edge < repeated) {
    tb.flag("the row of the first predict returned before the last owner repeated its line, so the case "
            "was not reached");
  }
  tb.drain();
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Flush with a write error, rows written and discarded
// =============================================================================

// Four rounds of random traffic on partition 0 of 64 rows, each drained and
// followed by a flush of the partition whose first, second or third write is
// answered with SLVERR. The error's invalidate discards the dirty rows whose
// writes were not yet issued. In every round WRITEBACKS must count the writes
// raised on AW, and the dirty rows at the command must equal those writes
// plus WB_DISCARD.
int test_flush_error(Tb& tb, const Options& o) {
  Rng rng(o.seed + 9);
  tb.reset();
  tb.configure();
  tb.write(reg::kIrqEnable, 0xff);
  AxiConfig quiet = o.axi;
  quiet.error_read  = -1;
  quiet.error_write = -1;
  quiet.error_rate  = 0.0;
  tb.mem().configure(quiet, o.seed);

  constexpr unsigned kRounds = 4;
  unsigned discarding = 0;
  uint64_t writeback_reads = 0, writeback_reads_open = 0;
  for (unsigned round = 0; round < kRounds && !tb.failed(); round++) {
    auto trace = build_trace(tb, o.gen, o.seed + 100 * round);
    if (!trace) break;
    tb.set_trace(trace.get());
    run_traffic(tb);
    tb.set_trace(nullptr);
    tb.drain();
    if (tb.failed()) break;

    uint32_t writebacks = tb.read(reg::kPmu + 4 * pmu::kWritebacks);
    uint32_t discards   = tb.read(reg::kPmu + 4 * pmu::kWbDiscard);
    uint64_t aw         = tb.counts().aw;
    uint64_t errors     = tb.counts().bus_errors;
    size_t   dirty      = tb.lockstep().dirty_rows(0);
    AxiConfig armed = quiet;
    armed.error_write = long(tb.mem().stats().writes) + long(rng.range(1, 3));
    tb.mem().configure(armed, o.seed + round);

    tb.expect_walk(0);
    tb.write(reg::kCmd, 0u | 1u << 2);

    // WRITEBACKS counts at B, so a read never shows more than the B
    // responses up to its access cycle, even with writes raised on AW
    uint64_t responses = tb.mem().stats().responses;
    uint64_t command   = tb.now();
    while (!tb.failed() && !(tb.counts().bus_errors > errors && tb.irq())) {
      if (tb.now() - command > 400000) {
        tb.fail("timed out after 400000 cycles waiting for the write error of the flush");
        break;
      }
      uint64_t raised_before = tb.counts().aw - aw;
      uint32_t counted       = tb.read(reg::kPmu + 4 * pmu::kWritebacks) - writebacks;
      uint64_t answered      = tb.mem().stats().responses - responses;
      writeback_reads++;
      if (raised_before > answered) writeback_reads_open++;
      if (counted > answered) {
        tb.flag(strf("round %u: WRITEBACKS read %u at cycle %llu with %llu writes raised on AW and %llu answered "
                     "on B",
                     round, counted, (unsigned long long)tb.last_apb_edge(),
                     (unsigned long long)(tb.counts().aw - aw), (unsigned long long)answered));
        break;
      }
    }
    wait_until(tb, [&] { return ((tb.read(reg::kStatus) >> 8) & 15) == 0; }, 400000, "partition 0 idle");
    tb.mem().configure(quiet, o.seed + round + 50);
    tb.drain();
    if (tb.failed()) break;

    uint32_t written   = tb.read(reg::kPmu + 4 * pmu::kWritebacks) - writebacks;
    uint32_t discarded = tb.read(reg::kPmu + 4 * pmu::kWbDiscard) - discards;
    uint64_t raised    = tb.counts().aw - aw;
    uint64_t failed    = tb.counts().bus_errors - errors;
    printf("check  round %u: %zu dirty rows at the flush, %llu writes raised on AW (%llu answered with an "
           "error), WRITEBACKS rose by %u, WB_DISCARD by %u\n",
           round, dirty, (unsigned long long)raised, (unsigned long long)failed, written, discarded);
    if (written > raised || written + failed < raised) {
      tb.flag(strf("round %u: WRITEBACKS rose by %u, %llu writes were raised on AW with %llu errors", round,
                   written, (unsigned long long)raised, (unsigned long long)failed));
    }
    if (raised + discarded != dirty) {
      tb.flag(strf("round %u: %zu dirty rows at the flush, %llu written and %u discarded", round, dirty,
                   (unsigned long long)raised, discarded));
    }
    if (discarded) discarding++;

    tb.clear_walks_done();
    tb.write(reg::kIrqStatus, 0xff);
    tb.write(reg::kPartCfg, tb.part_size(0) << 8 | 1);
  }
  if (!tb.failed() && discarding == 0) tb.flag("no round discarded a dirty row, so the case was not reached");
  printf("check  WRITEBACKS read %llu times during the flushes, %llu of them with a write raised on AW at least "
         "2 cycles before and not yet answered\n",
         (unsigned long long)writeback_reads, (unsigned long long)writeback_reads_open);
  if (!tb.failed() && writeback_reads_open == 0) {
    tb.flag("no WRITEBACKS read met a write raised on AW and not yet answered, so the count at B was not checked");
  }
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Credits across ISSUE writes
// =============================================================================

struct CreditWrite {
  uint32_t value    = 0;
  uint64_t edge     = 0;   // access cycle of the write
  unsigned before   = 0;   // CREDITS in force before it
  unsigned after    = 0;
  unsigned holding  = 0;   // prefetches the L2 holds once it applies
  uint64_t issued   = 0;
};

CreditWrite write_credits(Tb& tb, uint32_t value) {
  CreditWrite w;
  w.value   = value;
  w.before  = tb.credits_in_force();
  w.after   = std::clamp<unsigned>(value & 31, 1, 31);
  tb.write(reg::kIssue, value);
  w.edge    = tb.last_apb_edge();
  w.holding = tb.l2_holding();
  w.issued  = tb.counts().pf_issued;
  printf("check  ISSUE 0x%08x written at cycle %llu, CREDITS %u to %u, the L2 holding %u prefetches\n", value,
         (unsigned long long)w.edge, w.before, w.after, w.holding);
  return w;
}

// The walk runs until the L2 holds count prefetches. The credit latency of
// these tests keeps every credit thousands of cycles away, so a return
// before that point leaves the case unbuilt and fails the run.
bool start_credit_walk(Tb& tb, const Options& o, TraceGen* trace, Window& begin, unsigned count,
                       bool idle_port) {
  if (o.issue_write < 0) {
    tb.fail("the credit tests need --issue-write");
    return false;
  }
  tb.reset();
  tb.configure();
  begin = snapshot(tb);
  tb.set_trace(trace);
  wait_until(tb, [&] { return tb.l2_holding() >= count && (!idle_port || !pf_offered(tb)); }, 100000,
             strf("the L2 to hold %u prefetches", count));
  if (!tb.failed() && tb.counts().credits_back) {
    tb.fail(strf("%llu credits returned before the L2 held %u prefetches",
                 (unsigned long long)tb.counts().credits_back, count));
  }
  return !tb.failed();
}

// With STALE_LIMIT 0 lines stay queued until credits return, so the run
// ends only once the L2 holds nothing and no line is offered.
void finish_credit_walk(Tb& tb, const Window& begin) {
  tb.l2().hold_ready(-1);
  run_traffic(tb);
  tb.pause(true);
  wait_until(tb, [&] { return tb.l2_holding() == 0 && !pf_offered(tb) && tb.now() - tb.last_pf_edge() > 16; },
             40000, "every credit to return");
  if (!tb.failed()) tb.drain();
  Window end = snapshot(tb);
  finish_run(tb);
  print_common(tb);
  print_passes(tb);
  print_figures("whole", figures_between(begin, end));
  print_limits("whole", begin, end);
}

// ISSUE is written with a value that keeps CREDITS once the L2 holds CREDITS
// prefetches. No transfer may follow until a credit returns, and transfers
// must resume after it.
int test_credit_hold(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  Window begin;
  unsigned credits = o.credits >= 0 ? std::clamp<unsigned>(unsigned(o.credits), 1, 31) : 16;
  if (start_credit_walk(tb, o, trace.get(), begin, credits, true)) {
    CreditWrite w = write_credits(tb, uint32_t(o.issue_write));
    if (w.after != w.before) tb.fail("credit_hold writes a value that changes CREDITS");

    uint64_t returned = 0, resumed = 0;
    while (!tb.failed() && !resumed && !tb.traffic_done()) {
      tb.step();
      if (!returned) returned = tb.first_credit_after(w.edge);
      resumed = tb.first_pf_after(w.edge);
    }
    if (!tb.failed()) {
      printf("check  first credit returned at cycle %llu, first transfer after the write at cycle %llu\n",
             (unsigned long long)returned, (unsigned long long)resumed);
      if (!resumed) tb.fail("the walk ended with no transfer after the write");
      else if (!returned || resumed <= returned) {
        tb.fail(strf("transfer at cycle %llu after the ISSUE write at cycle %llu, before any credit returned",
                     (unsigned long long)resumed, (unsigned long long)w.edge));
      }
    }
  }
  finish_credit_walk(tb, begin);
  return 0;
}

// CREDITS is lowered below the prefetches the L2 holds while a line is
// offered with pf_ready_i low. The offer must be withdrawn in the cycle after
// the access cycle, and the same line must be the first one taken, once the
// L2 holds fewer than the new CREDITS. The test list runs it with
// STALE_LIMIT 0, so the line cannot go stale in the wait.
int test_credit_lower(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  Window begin;
  unsigned credits = o.credits >= 0 ? std::clamp<unsigned>(unsigned(o.credits), 1, 31) : 16;
  unsigned after   = std::clamp<unsigned>(unsigned(o.issue_write) & 31, 1, 31);
  unsigned target  = credits > after + 2 ? credits - 2 : after;
  if (after >= credits) tb.fail("credit_lower needs --issue-write below CREDITS");
  if (!tb.failed() && start_credit_walk(tb, o, trace.get(), begin, target, false)) {
    tb.l2().hold_ready(0);
    tb.run(2);
    wait_until(tb, [&] { return pf_offered(tb); }, 20000, "a prefetch offered with pf_ready_i low");
  }
  if (!tb.failed()) {
    uint64_t line      = pf_offered_line(tb);
    uint64_t withdrawn = tb.counts().pf_withdrawn;
    CreditWrite w = write_credits(tb, uint32_t(o.issue_write));
    tb.step();
    if (!tb.failed() && tb.counts().pf_withdrawn != withdrawn + 1) {
      tb.fail(strf("line %010llx offered across the write was not withdrawn in the cycle after the access cycle",
                   (unsigned long long)line));
    }
    tb.l2().hold_ready(-1);
    uint64_t freed = 0;
    wait_until(tb, [&] {
      if (!freed && tb.l2_holding() < after) freed = tb.now();
      return tb.counts().pf_issued > w.issued;
    }, 20000, "the first transfer after the write");
    if (!tb.failed()) {
      uint64_t taken   = tb.last_pf_edge();
      uint64_t first   = tb.first_credit_after(w.edge);
      unsigned holding = tb.l2_holding();
      printf("check  line %010llx withdrawn at cycle %llu; first credit returned at cycle %llu, first transfer at "
             "cycle %llu (line %010llx), the L2 holding %u after it\n",
             (unsigned long long)line, (unsigned long long)(w.edge + 1), (unsigned long long)first,
             (unsigned long long)taken, (unsigned long long)tb.last_pf_line(), holding);
      if (tb.last_pf_line() != line) {
        tb.fail(strf("first transfer after the withdrawal carried line %010llx, not the withdrawn line %010llx",
                     (unsigned long long)tb.last_pf_line(), (unsigned long long)line));
      }

      // The first credit held again must take the line, ahead of a later
      // credit return, as the raised value does in credit_raise
      uint64_t next_return = freed ? tb.first_credit_after(freed) : 0;
      if (!tb.failed() && (!freed || (next_return && next_return < taken))) {
        tb.fail(strf("withdrawn line transferred at cycle %llu, after the credit return at cycle %llu that followed "
                     "the one leaving the L2 under CREDITS %u at cycle %llu",
                     (unsigned long long)taken, (unsigned long long)next_return, after, (unsigned long long)freed));
      }
    }
  }
  finish_credit_walk(tb, begin);
  return 0;
}

// CREDITS is raised while the L2 holds the old CREDITS prefetches and lines
// wait in the queue. The transfers the new value allows must follow ahead of
// any credit return.
int test_credit_raise(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  Window begin;
  unsigned credits = o.credits >= 0 ? std::clamp<unsigned>(unsigned(o.credits), 1, 31) : 16;
  unsigned after   = std::clamp<unsigned>(unsigned(o.issue_write) & 31, 1, 31);
  if (after <= credits) tb.fail("credit_raise needs --issue-write above CREDITS");
  if (!tb.failed() && start_credit_walk(tb, o, trace.get(), begin, credits, true)) {
    tb.run(200);
    if (tb.counts().credits_back) tb.fail("a credit returned before the write");
  }
  if (!tb.failed()) {
    CreditWrite w = write_credits(tb, uint32_t(o.issue_write));
    unsigned allowed = after - w.holding;
    auto done = [&] {
      return tb.counts().pf_issued - w.issued >= allowed || tb.first_credit_after(w.edge) != 0;
    };
    wait_until(tb, done, 4000, "the transfers of the new CREDITS or a credit return");
    if (!tb.failed()) {
      uint64_t taken = tb.counts().pf_issued - w.issued;
      uint64_t first = tb.first_pf_after(w.edge);
      printf("check  %llu transfers after the write ahead of the first credit return, the first at cycle %llu "
             "(%llu cycles after the access cycle)\n",
             (unsigned long long)taken, (unsigned long long)first, (unsigned long long)(first - w.edge));
      if (taken < allowed) {
        tb.fail(strf("%llu of the %u transfers the new CREDITS allows came before the first credit returned",
                     (unsigned long long)taken, allowed));
      }
    }
  }
  finish_credit_walk(tb, begin);
  return 0;
}

// =============================================================================
// Dispatch
// =============================================================================

int run_test(Tb& tb, const Options& o) {
  printf("test   %s, build %s, gen %s, seed %llu\n", o.test.c_str(), o.build.c_str(), o.gen.c_str(),
         (unsigned long long)o.seed);
  printf("config H %u, S %u, k %u, l %u, order %s, pace %s\n", o.hist, o.sparsity, o.batch, o.degree,
         o.order_ctx ? "context" : "confidence", o.pace.c_str());
  if (!o.xgen.empty() || o.xsame) {
    printf("config MMU gen %s, pace %s, ready %.2f, walks %u to %u cycles, TLB %u, buffer %u%s\n",
           o.xsame ? "as the data trace" : o.xgen.c_str(), o.xpace.c_str(), o.mmu.pf_ready, o.mmu.walk_min,
           o.mmu.walk_max, o.mmu.tlb_entries, o.mmu.buffer_entries, o.mmu.bypass ? ", TLB bypassed" : "");
  }

  static const std::map<std::string, std::function<int(Tb&, const Options&)>> tests = {
    {"run",        [](Tb& t, const Options& p) { return test_run(t, p, false); }},
    {"efficiency", [](Tb& t, const Options& p) { return test_run(t, p, true); }},
    {"warm",       [](Tb& t, const Options& p) { return test_run(t, p, false, true); }},
    {"throughput", test_throughput},
    {"latency",    test_latency},
    {"throttle",   test_throttle},
    {"throttle_rated", test_throttle_rated},
    {"reset",      [](Tb& t, const Options& p) { return test_reset(t, p, false); }},
    {"reset_axi",  [](Tb& t, const Options& p) { return test_reset(t, p, true); }},
    {"bus_error",  test_bus_error},
    {"walk",       test_walk},
    {"clear_in_flight", test_clear_in_flight},
    {"invalidate", test_invalidate},
    {"registers",  test_registers},
    {"method",     test_method},
    {"part_move",  test_part_move},
    {"relearn",    test_relearn},
    {"decay",      test_decay},
    {"part_move_mdpf", test_part_move_mdpf},
    {"sampled_fill", test_sampled_fill},
    {"write_around", test_write_around},
    {"fence_fill",   test_fence_fill},
    {"burst_loop",   [](Tb& t, const Options& p) { return test_burst(t, p, false); }},
    {"burst_pcs",    [](Tb& t, const Options& p) { return test_burst(t, p, true); }},
    {"xlat",         test_xlat},
    {"xlat_reset",   [](Tb& t, const Options& p) { return test_xlat_reset(t, p, false); }},
    {"xlat_reset_presented", [](Tb& t, const Options& p) { return test_xlat_reset(t, p, true); }},
    {"xlat_mode_idle", test_xlat_mode_idle},
    {"xlat_ready_low", test_xlat_ready_low},
    {"xlat_fence",   test_xlat_fence},
    {"xlat_enable_edge", test_xlat_enable_edge},
    {"row_order",    test_row_order},
    {"alias_latency", test_alias_latency},
    {"aged_hold",    test_aged_hold},
    {"stale_lower",  test_stale_lower},
    {"realloc_wrap", [](Tb& t, const Options& p) { return test_realloc_wrap(t, p, false); }},
    {"realloc_wrap_part", [](Tb& t, const Options& p) { return test_realloc_wrap(t, p, true); }},
    {"flush_error",  test_flush_error},
    {"credit_hold",  test_credit_hold},
    {"credit_lower", test_credit_lower},
    {"credit_raise", test_credit_raise},
  };
  auto found = tests.find(o.test);
  if (found == tests.end()) {
    tb.fail("unknown test '" + o.test + "'");
  } else {
    found->second(tb, o);
  }

  bool pass = tb.passed();
  printf("cycles %llu\n", (unsigned long long)tb.now());
  for (size_t i = 0; i < tb.flags().size() && i < 20; i++) printf("fail   %s\n", tb.flags()[i].c_str());
  if (pass) printf("result PASS\n");
  else printf("result FAIL: %s\n", tb.failure().c_str());
  return pass ? 0 : 1;
}
