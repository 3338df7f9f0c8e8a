// =============================================================================
// tb_degree.cpp : degree changes against the epoch rules
// =============================================================================
#include "tb_degree.h"

#include <algorithm>

#include "tb_util.h"

namespace {
constexpr size_t kKept = 64;
}

void DegreeCheck::reset() { *this = DegreeCheck(); }

// =============================================================================
// Inputs
// =============================================================================

void DegreeCheck::write(uint32_t offset, uint32_t value, uint64_t edge) {
  switch (offset) {
    case 0x004:
      throttle_old_ = throttle_en_;
      throttle_en_  = (value >> 5) & 1;
      ctrl_edge_    = edge;
      break;
    case 0x008:
      ceiling_old_ = ceiling_;
      ceiling_     = std::clamp<unsigned>((value >> 12) & 7, 1, 4);
      method_edge_ = edge;
      break;
    case 0x010:
      epoch_len_ = std::max<uint32_t>(value & 0xFFFFFF, 1);
      break;
    case 0x01C:
      acc_low_ = value & 15;
      break;
    default:
      return;
  }
  written_edge_ = edge;
  written_      = true;
}

// The epoch length is compared as at least, as the model does, so a lowered
// EPOCH_LEN ends the open epoch at the next event
void DegreeCheck::event(unsigned type, uint64_t edge, bool own_class) {
  if (own_class && type == 1) useful_++;
  if (own_class && type == 2) unused_++;
  if (++epoch_events_ < epoch_len_) return;
  End end;
  end.edge   = edge;
  end.useful = useful_;
  end.unused = unused_;
  ends_.push_back(end);
  epoch_events_ = 0;
  useful_       = 0;
  unused_       = 0;
  while (ends_.size() > kKept && ends_.front().judged) ends_.pop_front();
}

void DegreeCheck::sample(uint64_t edge, bool sampled, unsigned degree) {
  bool follows = !seen_.empty() && seen_.back().edge + 1 == edge;
  Seen before  = follows ? seen_.back() : Seen{0, false, 0};
  if (!follows) seen_.clear();
  seen_.push_back({edge, sampled, degree});
  if (seen_.size() > kKept) seen_.pop_front();

  if (degree < 1 || degree > 4) report(strf("obs_degree_o is %u at cycle %llu, outside 1 to 4", degree,
                                            (unsigned long long)edge));
  if (follows && degree != before.degree) check_change(edge, before.degree, degree);
  if (follows && before.sampled && !sampled) falls_.push_back(edge);

  for (End& end : ends_) {
    if (!end.judged && end.edge + kLatency + 2 <= edge) judge_end(end, edge);
  }
  while (!falls_.empty() && falls_.front() + kLatency <= edge) {
    judge_exit(falls_.front(), edge);
    falls_.pop_front();
  }
}

// =============================================================================
// Rules of the full-mode epoch
// =============================================================================

bool DegreeCheck::halves(const End& end) const {
  uint64_t feedback = end.useful + end.unused;
  return feedback > 0 && 8 * end.useful < acc_low_ * feedback;
}

// Halving an odd degree (3, from METHOD.DEGREE 3) may round either way, as
// the datasheet does not say
bool DegreeCheck::full_rule(unsigned degree, const End& end, unsigned ceiling, unsigned after) const {
  if (halves(end)) return after == std::max(1u, degree / 2) || after == std::max(1u, (degree + 1) / 2);
  return after == std::min(2 * degree, ceiling);
}

// =============================================================================
// Observed history
// =============================================================================

bool DegreeCheck::write_near(uint64_t from, uint64_t to) const {
  return written_ && written_edge_ + kWriteSettle >= from && written_edge_ <= to;
}

const DegreeCheck::Seen* DegreeCheck::seen_at(uint64_t edge) const {
  if (seen_.empty() || edge < seen_.front().edge || edge > seen_.back().edge) return nullptr;
  return &seen_[edge - seen_.front().edge];
}

bool DegreeCheck::modes_over(uint64_t from, uint64_t to, bool* full, bool* sampled) const {
  *full    = false;
  *sampled = false;
  for (uint64_t edge = from; edge <= to; edge++) {
    const Seen* seen = seen_at(edge);
    if (!seen) return false;
    (seen->sampled ? *sampled : *full) = true;
  }
  return true;
}

void DegreeCheck::report(const std::string& text) {
  if (failures_++ == 0) failure_ = text;
}

// =============================================================================
// Checks
// =============================================================================

// A change is the reload of a METHOD write, or the action of one epoch end
// accepted in the kLatency cycles before it, taken in order. An end whose
// mode is in doubt around a mode change may apply either mode's rule.
void DegreeCheck::check_change(uint64_t edge, unsigned before, unsigned after) {
  changes_++;
  if (method_edge_ && edge >= method_edge_ && edge <= method_edge_ + kWriteSettle && after == ceiling_) return;

  std::string tried;
  for (End& end : ends_) {
    if (end.used || (any_used_ && end.edge <= last_used_)) continue;
    if (end.edge >= edge || end.edge + kLatency < edge) continue;
    bool throttle = throttle_en_ || (ctrl_edge_ && end.edge <= ctrl_edge_ + kWriteSettle && throttle_old_);
    bool full = false, sampled = false;
    modes_over(end.edge, edge, &full, &sampled);
    bool legal = false;
    if (throttle && sampled && after == 1) legal = true;
    if (throttle && full) {
      legal |= full_rule(before, end, ceiling_, after);
      if (method_edge_ && end.edge <= method_edge_ + kWriteSettle) {
        legal |= full_rule(before, end, ceiling_old_, after);
      }
    }
    if (legal) {
      end.used   = true;
      last_used_ = end.edge;
      any_used_  = true;
      return;
    }
    tried += strf(" [end at cycle %llu, useful %llu, unused %llu, %s%s]", (unsigned long long)end.edge,
                  (unsigned long long)end.useful, (unsigned long long)end.unused,
                  full ? (sampled ? "full or sampled" : "full") : "sampled", throttle ? "" : ", throttle off");
  }
  report(strf("obs_degree_o went from %u to %u at cycle %llu, which neither a METHOD write nor an epoch end "
              "under interface 5.1 gives (ACC_LOW %u, DEGREE %u):%s",
              before, after, (unsigned long long)edge, acc_low_, ceiling_,
              tried.empty() ? " no unused epoch end in the cycles before" : tried.c_str()));
}

// An epoch end of full mode, alone in its window and followed by no
// sampled-mode entry, leaves the degree that the halve or double rule gives
void DegreeCheck::judge_end(End& end, uint64_t) {
  end.judged = true;
  if (!throttle_en_) return;
  uint64_t from = end.edge > kLatency ? end.edge - kLatency : 0;
  uint64_t to   = end.edge + kLatency + 2;
  if (write_near(from, to)) return;
  for (const End& other : ends_) {
    if (&other == &end) continue;
    if (other.edge + kLatency >= end.edge && other.edge <= end.edge + kLatency) return;
  }
  bool full = false, sampled = false;
  if (!modes_over(from, to, &full, &sampled) || sampled) return;

  unsigned before = seen_at(end.edge)->degree;
  unsigned after  = seen_at(end.edge + kLatency)->degree;
  ends_judged_++;
  if (!full_rule(before, end, ceiling_, after)) {
    report(strf("epoch end accepted at cycle %llu in full mode (useful %llu, unused %llu, ACC_LOW %u, DEGREE %u): "
                "obs_degree_o %u before and %u %llu cycles later, interface 5.1 %s it",
                (unsigned long long)end.edge, (unsigned long long)end.useful, (unsigned long long)end.unused,
                acc_low_, ceiling_, before, after, (unsigned long long)kLatency,
                halves(end) ? "halves" : "doubles up to DEGREE"));
  }
}

// A return to full mode sets degree 1. It is judged when one epoch end alone
// can have given it.
void DegreeCheck::judge_exit(uint64_t fall, uint64_t) {
  uint64_t from = fall > 2 * kLatency + 1 ? fall - 2 * kLatency - 1 : 0;
  uint64_t to   = fall + kLatency;
  if (write_near(from, to)) return;
  unsigned near = 0;
  for (const End& end : ends_) near += end.edge >= from && end.edge <= to;
  if (near != 1) return;
  const Seen* seen = seen_at(to);
  if (!seen || seen->sampled) return;
  exits_judged_++;
  if (seen->degree != 1) {
    report(strf("full mode resumed at cycle %llu with obs_degree_o %u %llu cycles later, interface 5.1 gives 1",
                (unsigned long long)fall, seen->degree, (unsigned long long)kLatency));
  }
}
