// =============================================================================
// tb_meter.cpp : request path load figures per traffic segment
// =============================================================================
#include "tb_meter.h"

#include <cstdio>
#include <string>

#include "tb_util.h"

namespace {

// A burst ends after this many cycles without an event
constexpr uint64_t kBurstGap = 8;

const char* const kKinds[3] = {"predict", "training", "metadata prefetch"};
const char* const kHolds[4] = {"data-array port", "row-update slots", "row-out space", "row order"};

double per(double numerator, double denominator) { return denominator > 0 ? numerator / denominator : 0.0; }

}  // namespace

// -----------------------------------------------------------------------------
// Accumulation
// -----------------------------------------------------------------------------

void Meter::close_burst(Segment& segment) {
  if (!in_burst_) return;
  segment.bursts++;
  segment.burst_peak_sum += burst_peak_;
  if (burst_peak_ > segment.burst_peak_max) segment.burst_peak_max = burst_peak_;
  segment.burst_peaks[burst_peak_ < kQueueLevels ? burst_peak_ : kQueueLevels - 1]++;
  in_burst_   = false;
  burst_peak_ = 0;
}

void Meter::sample(const MeterCycle& c) {
  cycle_++;
  if (c.event && !open_) {
    segments_.emplace_back();
    segments_.back().first = cycle_;
    open_ = true;
  }
  if (!open_) return;
  Segment& s = segments_.back();

  // Field positions of wry_obs_req_t and wry_obs_mdc_t
  unsigned count   = unsigned(get_bits(c.req, 3, 4));
  bool     waiting = get_bits(c.req, 2, 1) != 0;
  unsigned head_op = unsigned(get_bits(c.req, 0, 2));
  unsigned mshr[3] = {unsigned(get_bits(c.mdc, 14, 5)), unsigned(get_bits(c.mdc, 9, 5)),
                      unsigned(get_bits(c.mdc, 4, 5))};

  s.cycles++;
  if (count < kQueueLevels) s.level[count]++;
  for (unsigned k = 0; k < 3; k++) s.mshr_cycles[k] += mshr[k];
  if (waiting && head_op < 3) s.admit_wait[head_op]++;
  for (unsigned h = 0; h < 4; h++) {
    if (get_bits(c.mdc, 3 - h, 1)) s.hold[h]++;
  }

  // Access and merge records
  if (c.acc_valid) {
    s.accesses++;
    if (get_bits(c.acc, 1, 1)) s.shed_predict++;
    if (get_bits(c.acc, 0, 1)) s.shed_train++;
    if (get_bits(c.acc, 2, 1)) s.shed_batch++;
  }
  if (c.merge_valid) {
    bool hit     = get_bits(c.merge, 2, 1) != 0;
    bool tagmiss = get_bits(c.merge, 0, 2) == 2;
    (hit ? s.merge_hit : s.merge_miss)++;
    if (tagmiss) (hit ? s.false_member_hit : s.false_member_miss)++;
  }

  // Bursts and segment end
  if (c.event) {
    if (in_burst_ && cycle_ - s.last_event > kBurstGap) close_burst(s);
    in_burst_   = true;
    s.events++;
    s.last_event = cycle_;
  }
  if (in_burst_ && count > burst_peak_) burst_peak_ = count;
}

void Meter::split() {
  if (!open_) return;
  close_burst(segments_.back());
  open_ = false;
}

// -----------------------------------------------------------------------------
// Report
// -----------------------------------------------------------------------------

void Meter::print() const {
  for (size_t n = 0; n < segments_.size(); n++) {
    const Segment& s = segments_[n];
    double accesses = double(s.accesses);
    printf("meter  segment %zu: cycles %llu to %llu, %llu events, %llu accesses\n", n + 1,
           (unsigned long long)s.first, (unsigned long long)(s.first + s.cycles),
           (unsigned long long)s.events, (unsigned long long)s.accesses);

    // MSHR time by the kind that allocated the register
    uint64_t mshr_total = s.mshr_cycles[0] + s.mshr_cycles[1] + s.mshr_cycles[2];
    printf("meter  segment %zu MSHR-cycles per access: predict %.2f, training %.2f, metadata prefetch %.2f, "
           "all %.2f, mean busy %.2f of 16\n", n + 1, per(s.mshr_cycles[0], accesses),
           per(s.mshr_cycles[1], accesses), per(s.mshr_cycles[2], accesses), per(mshr_total, accesses),
           per(mshr_total, s.cycles));

    // Predict outcomes. A miss whose row belongs to another key is a false-member read.
    uint64_t predicts = s.merge_hit + s.merge_miss + s.shed_predict;
    double   held     = per(s.mshr_cycles[0], s.merge_miss);
    printf("meter  segment %zu predicts: %llu, row on chip %.3f, shed %.3f, missed %.3f; false-member reads "
           "%llu missed and %llu on chip, about %.2f MSHR-cycles per access at %.0f cycles per predict miss\n",
           n + 1, (unsigned long long)predicts, per(s.merge_hit, predicts), per(s.shed_predict, predicts),
           per(s.merge_miss, predicts), (unsigned long long)s.false_member_miss,
           (unsigned long long)s.false_member_hit, per(held * s.false_member_miss, accesses), held);
    printf("meter  segment %zu shed trainings %llu, shed batch triggers %llu\n", n + 1,
           (unsigned long long)s.shed_train, (unsigned long long)s.shed_batch);

    // Request queue
    uint64_t sum = 0;
    unsigned top = 0;
    std::string levels;
    for (unsigned l = 0; l < kQueueLevels; l++) {
      sum += l * s.level[l];
      if (s.level[l]) top = l;
      levels += strf(" %.3f", per(s.level[l], s.cycles));
    }
    printf("meter  segment %zu request queue: mean %.2f, peak %u, share of cycles at 0 to 8:%s\n", n + 1,
           per(sum, s.cycles), top, levels.c_str());
    if (s.bursts) {
      std::string peaks;
      for (unsigned l = 0; l < kQueueLevels; l++) {
        if (s.burst_peaks[l]) peaks += strf(" %u:%llu", l, (unsigned long long)s.burst_peaks[l]);
      }
      printf("meter  segment %zu bursts %llu, queue peak per burst mean %.2f, max %u, count by peak%s\n", n + 1,
             (unsigned long long)s.bursts, per(s.burst_peak_sum, s.bursts), s.burst_peak_max, peaks.c_str());
    }

    // What the requests wait on
    std::string admit;
    for (unsigned k = 0; k < 3; k++) {
      admit += strf("%s %s %llu", k ? "," : "", kKinds[k], (unsigned long long)s.admit_wait[k]);
    }
    std::string hold;
    for (unsigned h = 0; h < 4; h++) {
      hold += strf("%s %s %llu", h ? "," : "", kHolds[h], (unsigned long long)s.hold[h]);
    }
    printf("meter  segment %zu cycles waiting at admission by head request:%s; lookup held on:%s\n", n + 1,
           admit.c_str(), hold.c_str());
  }
}
