// =============================================================================
// tb_tests.cpp : top-level tests, perf measurements and report
// =============================================================================
#include <algorithm>
#include <cmath>
#include <functional>
#include <map>
#include <unordered_set>

#include "Vwry_top.h"
#include "tb_env.h"

namespace {

// =============================================================================
// Report helpers
// =============================================================================

struct Window {
  PmuSnapshot     pmu{};
  Tb::Counts      counts;
  AxiStats        axi;
  L2Stats         l2;
};

Window snapshot(Tb& tb) {
  Window window;
  window.pmu    = tb.read_pmu();
  window.counts = tb.counts();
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

  double coverage() const { return ratio(useful, misses + useful); }
  double accuracy() const { return ratio(useful, issued); }
  double lateness() const { return ratio(late, useful); }
  double md_per_demand() const { return ratio(md_bytes, 64.0 * (misses + useful)); }
  double access_per_event() const { return ratio(row_access, events); }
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
  return f;
}

void print_figures(const char* label, const Figures& f) {
  printf("figure %-7s events %llu  coverage %.3f  accuracy %.3f  lateness %.3f  "
         "metadata bytes per demand byte %.3f  row accesses per event %.3f\n",
         label, (unsigned long long)f.events, f.coverage(), f.accuracy(), f.lateness(),
         f.md_per_demand(), f.access_per_event());
}

// Targets are printed whatever the outcome, with the make target that ran them
bool report_target(Tb& tb, const std::string& name, double value, const char* relation,
                   double limit, const std::string& unit) {
  if (tb.failed()) {
    printf("target %-34s not measured, the run failed  (make %s)\n", name.c_str(), tb.options().target.c_str());
    return false;
  }
  bool met = std::string(relation) == "<=" ? value <= limit
           : std::string(relation) == "<"  ? value < limit
           : std::string(relation) == ">=" ? value >= limit
           : false;
  printf("target %-34s %10.3f %s %-8.3g %-10s %s  (make %s)\n", name.c_str(), value, relation,
         limit, unit.c_str(), met ? "met" : "MISSED", tb.options().target.c_str());
  if (!met) tb.flag(strf("target missed: %s %.3f, required %s %g", name.c_str(), value, relation, limit));
  return met;
}

// =============================================================================
// Run loop pieces
// =============================================================================

// Step until the trace stops or runs out
void run_traffic(Tb& tb) {
  while (!tb.failed() && !tb.traffic_done()) tb.step();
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

// An error response may or may not count as a row read or written, so the
// expected count may fall short by the number of errors
void check_counter(Tb& tb, unsigned index, uint64_t expected, const PmuSnapshot& counters,
                   const char* source, uint64_t slack = 0) {
  uint32_t value = counters[index];
  uint32_t below = uint32_t(value - uint32_t(expected - slack));
  if (below > slack) {
    tb.flag(strf("PMU %s is %u, %s counted %llu", pmu::kNames[index], value, source,
                 (unsigned long long)uint32_t(expected)));
  }
}

}  // namespace

bool Tb::end_checks(const PmuSnapshot& c) {
  const Counts& n = counts_;

  // Counts the harness makes at the ports
  check_counter(*this, pmu::kAccepted, n.accepted, c, "the harness");
  check_counter(*this, pmu::kDropFull, n.drops, c, "obs_drop_o");
  check_counter(*this, pmu::kFiltReserved, n.by_type[3], c, "the harness");
  check_counter(*this, pmu::kFeedback, n.by_type[2], c, "the harness");
  check_counter(*this, pmu::kPfUseful, n.by_type[1], c, "the harness");
  check_counter(*this, pmu::kPfLate, n.late, c, "the harness");
  check_counter(*this, pmu::kPfUnused, n.by_type[2], c, "the harness");
  check_counter(*this, pmu::kPfIssued, n.pf_issued, c, "the harness");
  uint64_t errors = n.bus_errors;
  check_counter(*this, pmu::kFills, n.ar, c, "the AXI model", errors);
  check_counter(*this, pmu::kWritebacks, n.aw, c, "the AXI model", errors);
  check_counter(*this, pmu::kDramReadBytes, 64 * n.ar, c, "the AXI model", 64 * errors);
  check_counter(*this, pmu::kDramWriteBytes, 64 * n.aw, c, "the AXI model", 64 * errors);
  check_counter(*this, pmu::kBusErrors, n.bus_errors, c, "the AXI model");
  check_counter(*this, pmu::kModeChanges, n.mode_changes, c, "obs_sampled_o");

  // Accounting with nothing in flight
  uint64_t classified = uint64_t(c[pmu::kTrained]) + c[pmu::kFeedback] + c[pmu::kFiltDisabled] +
                        c[pmu::kFiltSecure] + c[pmu::kFiltSampled] + c[pmu::kFiltReserved] +
                        c[pmu::kDropFull];
  if (uint32_t(classified) != c[pmu::kAccepted]) {
    flag(strf("accounting: %u accepted, %llu trained, feedback, filtered or dropped after drain",
              c[pmu::kAccepted], (unsigned long long)classified));
  }

  // Counters the model knows exactly
  unsigned compared = 0;
  for (unsigned i = 0; i < pmu::kCount; i++) {
    if (!lockstep_.pmu_known(i)) continue;
    compared++;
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
  if (lockstep_.enabled()) printf("check  PMU counters against the model: %u compared\n", compared);
  return !failed();
}

namespace {

// Drain, read the counters and close the run
void finish_run(Tb& tb, PmuSnapshot* counters = nullptr) {
  // A trace not yet used up would keep offering events during the reads
  tb.pause(true);
  if (!tb.failed()) tb.drain();
  PmuSnapshot final_counters{};
  if (!tb.failed()) {
    final_counters = tb.read_pmu();
    tb.end_checks(final_counters);
  }
  tb.lockstep().finish();
  if (!tb.failed()) {
    const PmuSnapshot& c = final_counters;
    printf("pmu    accepted %u trained %u keys %u (new %u) predicts %u (hit %u) trainings %u fills %u "
           "writebacks %u data accesses %u batches %u issued %u\n",
           c[pmu::kAccepted], c[pmu::kTrained], c[pmu::kKeys], c[pmu::kKeysNew], c[pmu::kPredicts],
           c[pmu::kPredictHit], c[pmu::kTrainings], c[pmu::kFills], c[pmu::kWritebacks],
           c[pmu::kDataAccess], c[pmu::kBatches], c[pmu::kPfIssued]);
  }
  if (counters) *counters = final_counters;
}

void print_common(Tb& tb) {
  const Tb::Counts& n = tb.counts();
  const AxiStats&   a = tb.mem().stats();
  printf("count  events %llu (miss %llu, prefetch hit %llu, unused %llu), dropped %llu, batches %llu, "
         "prefetches %llu, probes %llu\n",
         (unsigned long long)n.accepted, (unsigned long long)n.by_type[0],
         (unsigned long long)n.by_type[1], (unsigned long long)n.by_type[2],
         (unsigned long long)n.drops, (unsigned long long)n.batches,
         (unsigned long long)n.pf_issued, (unsigned long long)n.probes);
  printf("count  AXI reads %llu, writes %llu, errors %llu, most outstanding %u reads %u writes, "
         "interleaved beats %llu\n",
         (unsigned long long)a.reads, (unsigned long long)a.writes, (unsigned long long)a.errors,
         a.max_reads, a.max_writes, (unsigned long long)a.interleaved);
  if (tb.lockstep().linked()) {
    printf("model  batches compared %llu, rows compared %llu\n",
           (unsigned long long)tb.lockstep().batches(), (unsigned long long)tb.lockstep().rows_checked());
  }
  const AxiStats& axi = tb.mem().stats();
  if (axi.interleaved) tb.hit("read beats interleaved across IDs", axi.interleaved);
  if (axi.overlap_reads) tb.hit("read issued with a write in flight", axi.overlap_reads);
  for (const auto& point : tb.cover()) {
    printf("cover  %-40s %llu\n", point.first.c_str(), (unsigned long long)point.second);
  }
  std::string divergence = tb.lockstep().divergence();
  printf("divergence %s\n", !tb.lockstep().linked() ? "unknown (model: not linked)"
                            : !tb.lockstep().enabled() ? "unknown (model not used)"
                            : divergence.empty() ? "none" : divergence.c_str());
}

// =============================================================================
// Generator run, with steady-state figures over the last passes
// =============================================================================

int test_run(Tb& tb, const Options& o, bool efficiency_targets) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());

  unsigned passes = trace->passes();
  unsigned start  = passes > o.window ? passes - o.window : 0;
  Window   begin;
  Window   steady = begin;
  if (start > 0) {
    tb.stop_at(start);
    run_traffic(tb);
    if (!tb.failed()) tb.drain();
    if (!tb.failed()) steady = snapshot(tb);
    tb.stop_at(0);
  }
  run_traffic(tb);
  PmuSnapshot counters{};
  finish_run(tb, &counters);
  Window end = snapshot(tb);

  print_common(tb);
  Figures whole = figures_between(begin, end);
  print_figures("whole", whole);
  if (start > 0) {
    Figures window = figures_between(steady, end);
    printf("window last %u of %u passes\n", passes - start, passes);
    print_figures("window", window);
    if (efficiency_targets) {
      report_target(tb, "row accesses per event", window.access_per_event(), "<=", 1.0, "");
      report_target(tb, "metadata DRAM bytes per demand byte", window.md_per_demand(), "<", 0.40, "");
    }
  } else if (efficiency_targets) {
    tb.flag("efficiency targets need more passes than the window");
  }
  return 0;
}

// =============================================================================
// Perf 1: event rate with rows on chip
// =============================================================================

int test_throughput(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());

  // Warm the working set
  tb.set_pace("every:2");
  tb.stop_at(2);
  run_traffic(tb);
  tb.drain();
  tb.stop_at(0);

  struct Leg {
    const char* pace;
    const char* name;
  };
  const Leg legs[] = {{"burst:32:32", "1 per cycle in bursts of 32"}, {"every:2", "1 per 2 cycles"}};
  for (const Leg& leg : legs) {
    if (tb.failed()) break;
    Window before = snapshot(tb);
    tb.set_pace(leg.pace);
    tb.pause(false);
    run_events(tb, 100000);
    tb.pause(true);
    tb.drain();
    if (tb.failed()) break;
    Window after = snapshot(tb);
    uint64_t events  = after.counts.accepted - before.counts.accepted;
    uint64_t drops   = after.counts.drops - before.counts.drops;
    uint32_t pmu_drop = after.pmu[pmu::kDropFull] - before.pmu[pmu::kDropFull];
    uint32_t hits    = after.pmu[pmu::kPredictHit] - before.pmu[pmu::kPredictHit];
    uint32_t misses  = after.pmu[pmu::kPredictMiss] - before.pmu[pmu::kPredictMiss];
    printf("perf   %s: %llu events, %llu dropped (PMU %u), predict hits %u misses %u\n", leg.name,
           (unsigned long long)events, (unsigned long long)drops, pmu_drop, hits, misses);
    if (events < 100000) tb.flag(strf("only %llu of 100000 events offered", (unsigned long long)events));
    if (hits + misses == 0 || misses * 20 > hits + misses) {
      printf("note   rows were not on chip for this leg (predict hit rate %.3f)\n",
             ratio(hits, hits + misses));
    }
    if (pmu_drop != uint32_t(drops)) {
      tb.flag(strf("EV_DROP_FULL rose by %u, obs_drop_o pulsed %llu times", pmu_drop, (unsigned long long)drops));
    }
    report_target(tb, std::string("drops at ") + leg.name, double(drops), "<=", 0, "events");
  }
  tb.pause(false);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Perf 2: first prefetch after a key event whose row is on chip
// =============================================================================

int test_latency(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());

  unsigned passes = trace->passes();
  tb.stop_at(passes - 1);
  run_traffic(tb);
  tb.drain();

  // Events one at a time from the last pass, idle in between
  std::vector<uint64_t> samples;
  unsigned keys_on_chip = 0;
  for (unsigned n = 0; n < 400 && !tb.failed(); n++) {
    Access access;
    if (!trace->next(access)) break;
    std::deque<L2Event> events;
    tb.l2().demand(access, tb.now(), events);
    uint32_t keys_before = tb.read(reg::kPmu + 4 * pmu::kKeys);
    uint32_t hits_before = tb.read(reg::kPmu + 4 * pmu::kPredictHit);
    for (const L2Event& event : events) tb.push_event(event);
    uint64_t accepted = tb.counts().accepted + events.size();
    wait_until(tb, [&] { return tb.counts().accepted >= accepted; }, 1000, "event acceptance");
    uint64_t event_edge = tb.last_event_edge();
    uint64_t pf_before  = tb.last_pf_edge();
    tb.run(48);
    uint32_t keys = tb.read(reg::kPmu + 4 * pmu::kKeys) - keys_before;
    uint32_t hits = tb.read(reg::kPmu + 4 * pmu::kPredictHit) - hits_before;
    if (keys != 1 || hits != 1) continue;
    keys_on_chip++;
    if (tb.last_pf_edge() != pf_before && tb.last_pf_edge() > event_edge) {
      // Only the first prefetch after the event counts, so track it directly
      samples.push_back(tb.first_pf_after(event_edge) - event_edge);
    }
    tb.drain(16);
  }

  printf("perf   key events with the row on chip %u, with a prefetch %zu\n", keys_on_chip, samples.size());
  if (samples.size() < 8) {
    tb.flag(strf("latency: only %zu key events with the row on chip produced a prefetch", samples.size()));
    report_target(tb, "first prefetch after a key event", 0, ">=", 1, "cycles");
  } else {
    uint64_t worst = *std::max_element(samples.begin(), samples.end());
    uint64_t best  = *std::min_element(samples.begin(), samples.end());
    double   mean  = 0;
    for (uint64_t s : samples) mean += double(s);
    mean /= double(samples.size());
    printf("perf   latency cycles min %llu mean %.2f max %llu\n", (unsigned long long)best, mean,
           (unsigned long long)worst);
    report_target(tb, "first prefetch after a key event", double(worst), "<=", 12, "cycles");
  }
  tb.set_trace(nullptr);
  finish_run(tb);
  print_common(tb);
  return 0;
}

// =============================================================================
// Perf 4: sampled mode on an uncorrelated trace and back
// =============================================================================

int test_throttle(Tb& tb, const Options& o) {
  auto trace = build_trace(tb, o.gen, o.seed);
  if (!trace) return 1;
  tb.reset();
  tb.configure();
  tb.set_trace(trace.get());
  uint64_t epoch = uint64_t(o.epoch_len > 0 ? o.epoch_len : 0x4000);

  struct Point {
    uint64_t events;
    uint32_t access;
    bool     sampled;
    unsigned phase;
  };
  std::vector<Point> points;
  uint64_t enter_at = 0, exit_at = 0, phase_at = 0;
  bool     phase_seen = false;
  bool     last_sampled = false;
  uint64_t next_point = 0;
  tb.stop_at(0, 1);
  while (!tb.failed()) {
    if (tb.traffic_done()) {
      if (tb.at_stop() && !phase_seen) {
        phase_seen = true;
        phase_at   = tb.counts().accepted;
        tb.stop_at(0, 0);
        continue;
      }
      break;
    }
    tb.step();
    uint64_t events = tb.counts().accepted;
    if (tb.sampled() != last_sampled) {
      last_sampled = tb.sampled();
      if (last_sampled && !enter_at && !phase_seen) enter_at = events;
      if (!last_sampled && phase_seen && !exit_at) exit_at = events;
    }
    if (events >= next_point) {
      next_point = events + 1024;
      uint32_t access = tb.read(reg::kPmu + 4 * pmu::kDataAccess);
      points.push_back({tb.counts().accepted, access, tb.sampled(), phase_seen ? 1u : 0u});
    }
  }
  finish_run(tb);
  print_common(tb);

  // Row accesses per event in each mode of the uncorrelated phase
  double full_access = 0, full_events = 0, sampled_access = 0, sampled_events = 0;
  for (size_t i = 1; i < points.size(); i++) {
    const Point& a = points[i - 1];
    const Point& b = points[i];
    if (a.phase || b.phase || a.sampled != b.sampled) continue;
    (a.sampled ? sampled_access : full_access) += double(uint32_t(b.access - a.access));
    (a.sampled ? sampled_events : full_events) += double(b.events - a.events);
  }
  double full_rate    = ratio(full_access, full_events);
  double sampled_rate = ratio(sampled_access, sampled_events);
  printf("perf   uncorrelated phase: %.3f row accesses per event in full mode, %.3f in sampled mode\n",
         full_rate, sampled_rate);
  printf("perf   sampled mode entered after %llu events, left %llu events after correlation resumed\n",
         (unsigned long long)enter_at,
         (unsigned long long)(exit_at ? exit_at - phase_at : 0));
  report_target(tb, "epochs to enter sampled mode", enter_at ? double(enter_at) / double(epoch) : 1e9,
                "<=", 2, "epochs");
  report_target(tb, "data-array access cut in sampled mode",
                sampled_rate > 0 ? full_rate / sampled_rate : (full_rate > 0 && sampled_events > 0 ? 1e9 : 0),
                ">=", 8, "times");
  report_target(tb, "epochs to return to full mode",
                exit_at ? double(exit_at - phase_at) / double(epoch) : 1e9, "<=", 2, "epochs");
  return 0;
}

// =============================================================================
// Reset in mid-traffic, and with AXI writes pending
// =============================================================================

// Access in the first cycle out of reset: an event and an APB read
void first_cycle_access(Tb& tb) {
  tb.push_event({0, false, 0x123456789ull, 0x4321, 0, 1});
  uint64_t accepted = tb.counts().accepted;
  tb.reset_release();
  tb.step();
  tb.step();
  tb.step();
  uint64_t first = tb.now() + 1;
  Tb::ApbResult id = tb.apb(false, reg::kId, 0);
  if (id.error || id.data != 0x57525950u) {
    tb.flag(strf("ID read in the first cycle out of reset gave 0x%08x%s", id.data, id.error ? " with pslverr" : ""));
  }
  if (tb.counts().accepted <= accepted || tb.first_event_edge() != first) {
    tb.flag(strf("event offered in the first cycle out of reset was not accepted at once "
                 "(first handshake at edge %llu, expected %llu)",
                 (unsigned long long)tb.first_event_edge(), (unsigned long long)first));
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
    first_cycle_access(tb);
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

  // Clear the error bit, then wait for the invalidate to complete. A
  // completion already in IRQ_STATUS raises no new edge on irq_o.
  tb.expect_walk(part);
  tb.write(reg::kIrqStatus, 1u << (4 + part));
  if (!((tb.walks_done() >> part) & 1)) {
    if (tb.read(reg::kIrqStatus) & (1u << part)) {
      if (!((tb.walks_done() >> part) & 1)) tb.complete_walk(part);
    } else {
      wait_until(tb, [&] { return (tb.walks_done() >> part) & 1; }, 400000, "the invalidate after the error");
    }
  }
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
    unsigned compared = 0, differ = 0;
    std::unordered_set<uint32_t> seen;
    for (const auto& entry : tb.mem().rows()) {
      uint64_t address = entry.first << 6;
      if (tb.mem().part_of(address) != int(part)) continue;
      seen.insert(uint32_t(tb.mem().row_index(part, address)));
    }
    for (uint32_t index : tb.rows_touched(part)) seen.insert(index);
    for (uint32_t index : seen) {
      RowBytes expected{};
      if (!tb.lockstep().row(part, index, expected)) break;
      RowBytes stored = tb.mem().read_row(tb.part_base(part) + 64ull * index);
      expected[63] &= 0x0f;
      stored[63] &= 0x0f;
      compared++;
      if (expected != stored && differ++ == 0) {
        tb.flag(strf("after %s, row %u of partition %u in DRAM is {%s}, the model has {%s}",
                     kind == 1 ? "flush" : "invalidate", index, part, row_text(stored).c_str(),
                     row_text(expected).c_str()));
      }
    }
    printf("check  %s of partition %u: %u rows compared with the model, %u differ\n",
           kind == 1 ? "flush" : "invalidate", part, compared, differ);
    tb.hold_part(part, false);
    tb.pause(false);
  }
  run_traffic(tb);
  finish_run(tb);
  print_common(tb);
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
  uint32_t status = tb.read(reg::kStatus);
  if (status & ~0xeu) tb.flag(strf("STATUS 0x%08x after reset, only DEGREE may be set", status));
  if (((status >> 1) & 7) != tb.degree()) {
    tb.flag(strf("STATUS.DEGREE %u differs from obs_degree_o %u", (status >> 1) & 7, tb.degree()));
  }
  uint32_t build = tb.read(reg::kBuild);
  if (build & ~0x1fu) tb.flag(strf("BUILD 0x%08x has bits above 4", build));

  // Unmapped addresses answer pslverr on reads and writes, and change nothing
  std::vector<uint32_t> unmapped = {0x034, 0x038, 0x03C, 0x080, 0x0C0, 0x0FC, 0x1C0, 0x1F8, 0x200, 0x400, 0xFFC};
  for (uint32_t offset : unmapped) {
    Tb::ApbResult r = tb.apb(false, offset, 0);
    Tb::ApbResult w = tb.apb(true, offset, 0xffffffff);
    checked += 2;
    if (!r.error || !w.error) tb.flag(strf("unmapped address 0x%03x answered without pslverr", offset));
    if (r.data) tb.flag(strf("unmapped address 0x%03x read 0x%08x", offset, r.data));
  }

  // Read-only registers refuse writes
  for (uint32_t offset : {reg::kId, reg::kStatus, reg::kBuild, reg::kPmu, reg::kPmu + 4 * 47}) {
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
  Tb::ApbResult off = tb.apb(true, reg::kPartCfg, 0x1000);
  if (off.error) tb.flag("disabling an idle partition was refused");
  checked++;

  // PMU clear
  tb.apb(true, reg::kPmuCtrl, 1);
  printf("check  %u register accesses checked\n", checked);
  print_common(tb);
  return 0;
}

}  // namespace

// =============================================================================
// Dispatch
// =============================================================================

int run_test(Tb& tb, const Options& o) {
  printf("test   %s, build %s, gen %s, seed %llu\n", o.test.c_str(), o.build.c_str(), o.gen.c_str(),
         (unsigned long long)o.seed);
  printf("config H %u, S %u, k %u, l %u, order %s, pace %s\n", o.hist, o.sparsity, o.batch, o.degree,
         o.order_ctx ? "context" : "confidence", o.pace.c_str());
  printf("model  %s\n", !tb.lockstep().linked() ? "not linked" : tb.lockstep().enabled() ? "linked, lockstep" : "linked, not used");

  static const std::map<std::string, std::function<int(Tb&, const Options&)>> tests = {
    {"run",        [](Tb& t, const Options& p) { return test_run(t, p, false); }},
    {"efficiency", [](Tb& t, const Options& p) { return test_run(t, p, true); }},
    {"throughput", test_throughput},
    {"latency",    test_latency},
    {"throttle",   test_throttle},
    {"reset",      [](Tb& t, const Options& p) { return test_reset(t, p, false); }},
    {"reset_axi",  [](Tb& t, const Options& p) { return test_reset(t, p, true); }},
    {"bus_error",  test_bus_error},
    {"walk",       test_walk},
    {"registers",  test_registers},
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
