// =============================================================================
// tb_queue.cpp : request queue, trigger queue and miss register checks
// =============================================================================
#include "tb_queue.h"

#include <cstdio>

#include "tb_util.h"

namespace {

const char* const kOps[2]   = {"predict", "training"};
const char* const kHolds[4] = {"own row", "row-out space", "row-update slots", "data-array port"};

}  // namespace

// -----------------------------------------------------------------------------
// Port values of one cycle
// -----------------------------------------------------------------------------

void QueueCheck::reset() {
  cycles_.clear();
  decided_.clear();
  queue_.clear();
  trainings_queued_ = false;
  predicts_queued_  = false;
  sampled_          = false;
  entry_cycle_      = ~uint64_t(0);
}

void QueueCheck::fail(uint64_t cycle, const std::string& text) {
  if (failure_.empty()) failure_ = strf("cycle %llu: ", (unsigned long long)cycle) + text;
}

void QueueCheck::sample(uint64_t cycle, uint32_t req, uint32_t mdc, bool acc_valid, uint64_t acc, unsigned reads,
                        bool mdpf_absent, bool sampled) {
  Cycle now;
  now.cycle        = cycle;
  now.trig_count   = unsigned(get_bits(req, 8, 5));
  now.trig_pending = get_bits(req, 7, 1) != 0;
  now.count        = unsigned(get_bits(req, 3, 4));
  now.waiting      = get_bits(req, 2, 1) != 0;
  now.head_op      = unsigned(get_bits(req, 0, 2));
  now.causes       = unsigned(get_bits(mdc, 0, 4));
  now.acc_valid    = acc_valid;
  if (acc_valid) {
    AccFields fields  = acc_fields(acc);
    now.seq           = fields.seq;
    now.shed_predict  = fields.shed_predict;
    now.shed_train    = fields.shed_train;
    now.shed_batch    = fields.shed_batch;
    now.xlat          = get_bits(acc, 27, 1) != 0;
  }
  if (sampled && !sampled_) entry_cycle_ = cycle;
  sampled_ = sampled;

  // Field ranges
  if (now.count > kEntries) fail(cycle, strf("obs_req_o shows %u requests in a queue of %u", now.count, kEntries));
  if (now.trig_count + unsigned(now.trig_pending) > kTriggers) {
    fail(cycle, strf("obs_req_o shows %u triggers waiting and %u queued in the cycle before, in a queue of %u",
                     now.trig_count, unsigned(now.trig_pending), kTriggers));
  }
  if (now.head_op > 1) fail(cycle, strf("obs_req_o shows head operation %u", now.head_op));
  if (now.waiting && now.count == 0) fail(cycle, "obs_req_o shows the head waiting at admission with the queue empty");

  // Miss registers against the reads on the AXI port, whose ID is the register
  unsigned mshrs[3] = {unsigned(get_bits(mdc, 14, 5)), unsigned(get_bits(mdc, 9, 5)), unsigned(get_bits(mdc, 4, 5))};
  unsigned in_use   = mshrs[0] + mshrs[1] + mshrs[2];
  if (in_use > kMshrs) {
    fail(cycle, strf("obs_mdc_o shows %u miss registers in use (%u predict, %u training, %u metadata prefetch)",
                     in_use, mshrs[0], mshrs[1], mshrs[2]));
  }
  if (in_use < reads) fail(cycle, strf("obs_mdc_o shows %u miss registers in use with %u reads outstanding", in_use, reads));
  if (mdpf_absent && mshrs[2]) fail(cycle, strf("obs_mdc_o shows %u metadata prefetch miss registers in a build without them", mshrs[2]));
  if (in_use > most_mshrs_) most_mshrs_ = in_use;
  if (reads > most_reads_) most_reads_ = reads;

  // At most one cause of a held lookup
  unsigned causes = now.causes;
  if (causes & (causes - 1)) fail(cycle, strf("obs_mdc_o sets lookup hold bits 0x%x, more than one", causes));
  for (unsigned bit = 0; bit < 4; bit++) holds_[bit] += (causes >> bit) & 1;

  cycles_.push_back(now);
  advance();
}

void QueueCheck::decided(const AccessRequests& requests) {
  decided_.push_back(requests);
  advance();
}

unsigned QueueCheck::undecided() const {
  unsigned waiting = 0;
  for (const Cycle& entry : cycles_) waiting += entry.acc_valid;
  return waiting > decided_.size() ? unsigned(waiting - decided_.size()) : 0;
}

// -----------------------------------------------------------------------------
// Queue rule of interface 4.2, one cycle behind the ports
// -----------------------------------------------------------------------------
// A cycle is checked once the next one shows the count it led to and the
// model has decided the requests of its record.

void QueueCheck::advance() {
  while (cycles_.size() >= 2 && failure_.empty()) {
    const Cycle& now = cycles_.front();
    if (now.acc_valid && decided_.empty()) return;
    check(now, cycles_[1]);
    cycles_.pop_front();
  }
}

void QueueCheck::check(const Cycle& now, const Cycle& next) {
  unsigned next_count = next.count;
  cycles_checked_++;
  if (now.count > peak_) peak_ = now.count;
  if (now.count == kEntries) full_cycles_++;

  // Contents followed from pushes and pops
  if (queue_.size() != now.count) {
    fail(now.cycle, strf("obs_req_o shows %u requests, where the pushes and pops seen so far leave %zu", now.count,
                         queue_.size()));
    return;
  }
  if (now.count && now.head_op != queue_.front()) {
    fail(now.cycle, strf("obs_req_o shows a %s at the head, where the queue holds a %s there",
                         kOps[now.head_op & 1], kOps[queue_.front()]));
    return;
  }

  // A hold in the row update or at the row output needs a request of that kind queued earlier
  if ((now.causes & 0xD) && !trainings_queued_) {
    fail(now.cycle, strf("obs_mdc_o sets row-update hold bits 0x%x before any training was queued", now.causes));
  }
  if ((now.causes & 0x2) && !predicts_queued_) {
    fail(now.cycle, "obs_mdc_o sets the row-output hold bit before any predict was queued");
  }

  // Requests of the access decided in this cycle
  bool predict_in = false, train_in = false;
  AccessRequests requests;
  if (now.acc_valid) {
    requests = decided_.front();
    decided_.pop_front();
    if (requests.seq != (now.seq & 0xFFFF)) {
      fail(now.cycle, strf("obs_acc record of seq %u met the model's requests of seq %u", now.seq, requests.seq));
      return;
    }
  }
  check_triggers(now, next, now.acc_valid ? &requests : nullptr);

  // Translation requests go to a queue of their own, but their row-update
  // and row-output holds count as those of any request
  if (now.acc_valid && now.xlat) {
    xlat_records_++;
    predicts_queued_  = predicts_queued_ || (requests.predict && !now.shed_predict);
    trainings_queued_ = trainings_queued_ || (requests.train && !now.shed_train);
  }
  if (now.acc_valid && !now.xlat) {
    records_++;
    unsigned free = kEntries - now.count;

    if (requests.predict) {
      predicts_++;
      if (requests.stamp_possible) stamp_possible_++;
      if (!now.shed_predict && free == 0) {
        fail(now.cycle, strf("seq %u: predict queued with no entry free", now.seq));
      } else if (now.shed_predict && free == 0) {
        shed_full_++;
      } else if (now.shed_predict && !requests.stamp_possible) {
        fail(now.cycle, strf("seq %u: predict shed at f = %u, and no predict of an earlier period of "
                             "full mode was queued", now.seq, free));
      } else if (now.shed_predict) {
        shed_stamp_++;
      }
      predict_in = !now.shed_predict;
    }

    if (requests.train) {
      trainings_++;
      unsigned seen  = free - (predict_in ? 1 : 0);
      bool     queue = seen >= 2;
      if (queue && now.shed_train) {
        fail(now.cycle, strf("seq %u: %straining shed at f = %u%s", now.seq,
                             requests.new_key ? "new-key " : "", seen, predict_in ? " after its predict" : ""));
      } else if (!queue && !now.shed_train) {
        fail(now.cycle, strf("seq %u: %straining queued at f = %u%s", now.seq,
                             requests.new_key ? "new-key " : "", seen, predict_in ? " after its predict" : ""));
      }
      if (now.shed_train) shed_train_++;
      if (now.shed_train && predict_in) shed_train_after_++;
      train_in = !now.shed_train;
    }
  }

  // At most one pop, of the head present at the start of the cycle
  unsigned pushes = unsigned(predict_in) + unsigned(train_in);
  int      pop    = int(now.count + pushes) - int(next_count);
  if (pop < 0 || pop > 1) {
    fail(now.cycle + 1, strf("obs_req_o count moved from %u to %u with %u pushes", now.count, next_count, pushes));
    return;
  }
  if (pop && now.count == 0) {
    fail(now.cycle + 1, "obs_req_o shows a pop from a queue that was empty at the start of the cycle");
    return;
  }
  if (pop && now.waiting) {
    fail(now.cycle + 1, "obs_req_o shows a pop in a cycle whose head waited at admission");
    return;
  }

  // A head present at the start of the cycle that is not popped waits at
  // admission, and bit 2 must show it (datasheet 4.2 and 7)
  if (now.count && !pop) {
    required_waits_++;
    if (!now.waiting) {
      fail(now.cycle, strf("obs_req_o shows the head not waiting at admission, where the count moved from %u to %u "
                           "with %u pushes, so the head was not popped", now.count, next_count, pushes));
      return;
    }
  }
  if (now.waiting) waits_++;
  if (pop) {
    queue_.pop_front();
    pops_++;
  }
  if (predict_in) queue_.push_back(0);
  if (train_in) queue_.push_back(1);
  predicts_queued_  = predicts_queued_ || predict_in;
  trainings_queued_ = trainings_queued_ || train_in;
}

// -----------------------------------------------------------------------------
// Trigger queue of interface 4.8, one cycle behind the ports
// -----------------------------------------------------------------------------
// The trigger of the access decided in a cycle is shed exactly when the
// triggers waiting at its start and the one queued in the cycle before make
// 16, and a queued one shows as queued in the cycle before on the next
// sample. The combiner takes at most one trigger a cycle, except that a
// sampled-mode entry empties the queue.

void QueueCheck::check_triggers(const Cycle& now, const Cycle& next, const AccessRequests* requests) {
  unsigned waiting = now.trig_count + unsigned(now.trig_pending);
  if (now.trig_count > trig_peak_) trig_peak_ = now.trig_count;
  if (waiting >= kTriggers) trig_full_cycles_++;

  // A BATCH write in flight leaves open whether the access triggered
  if (requests && !requests->trigger_known) {
    if (now.shed_batch) shed_batch_++;
    return;
  }

  bool queued = false;
  if (requests && requests->trigger) {
    triggers_++;
    bool full = waiting >= kTriggers;
    if (full && !now.shed_batch) {
      fail(now.cycle, strf("seq %u: batch trigger queued with %u triggers waiting and %u queued in the cycle before",
                           now.seq, now.trig_count, unsigned(now.trig_pending)));
      return;
    }
    if (!full && now.shed_batch) {
      fail(now.cycle, strf("seq %u: batch trigger shed with %u triggers waiting and %u queued in the cycle before",
                           now.seq, now.trig_count, unsigned(now.trig_pending)));
      return;
    }
    if (now.shed_batch) shed_batch_++;
    queued = !now.shed_batch;
  } else if (requests && now.shed_batch) {
    fail(now.cycle, strf("seq %u: batch trigger shed, and the access triggers none", now.seq));
    return;
  }

  bool near_entry = entry_cycle_ != ~uint64_t(0) && now.cycle + kEntrySlack >= entry_cycle_ &&
                    now.cycle <= entry_cycle_ + kEntrySlack;
  if (next.trig_pending != queued && !(near_entry && !next.trig_pending)) {
    fail(next.cycle, strf("obs_req_o shows %s trigger queued in the cycle before, where the access of cycle %llu %s",
                          next.trig_pending ? "a" : "no", (unsigned long long)now.cycle,
                          queued ? "queued one" : "queued none"));
    return;
  }
  unsigned most  = now.trig_count + unsigned(now.trig_pending);
  unsigned least = most > 0 ? most - 1 : 0;
  if (next.trig_count > most || (next.trig_count < least && !near_entry)) {
    fail(next.cycle, strf("obs_req_o trigger count moved from %u to %u with %u queued in the cycle before",
                          now.trig_count, next.trig_count, unsigned(now.trig_pending)));
  }
}

// -----------------------------------------------------------------------------
// Report
// -----------------------------------------------------------------------------

void QueueCheck::print() const {
  printf("queue  cycles checked %llu, obs_acc records %llu (and %llu of the translation class), predicts %llu, "
         "trainings %llu, peak %u, cycles at a full queue %llu, pops %llu\n",
         (unsigned long long)cycles_checked_, (unsigned long long)records_, (unsigned long long)xlat_records_,
         (unsigned long long)predicts_,
         (unsigned long long)trainings_, peak_, (unsigned long long)full_cycles_, (unsigned long long)pops_);
  printf("queue  cycles with the head waiting at admission %llu, required by a head not popped %llu\n",
         (unsigned long long)waits_, (unsigned long long)required_waits_);
  printf("queue  predicts shed at a full queue %llu, shed with entries free %llu (legal for %llu predicts), "
         "trainings shed %llu, of them %llu behind their own predict\n",
         (unsigned long long)shed_full_, (unsigned long long)shed_stamp_, (unsigned long long)stamp_possible_,
         (unsigned long long)shed_train_, (unsigned long long)shed_train_after_);
  printf("queue  batch triggers %llu, shed %llu, most waiting %u, cycles with the trigger queue full %llu\n",
         (unsigned long long)triggers_, (unsigned long long)shed_batch_, trig_peak_,
         (unsigned long long)trig_full_cycles_);
  std::string holds;
  for (unsigned bit = 0; bit < 4; bit++) {
    holds += strf("%s %s %llu", bit ? "," : "", kHolds[bit], (unsigned long long)holds_[bit]);
  }
  printf("queue  most miss registers in use %u, most AXI reads outstanding %u, lookup hold cycles:%s, records "
         "waiting for the model %u\n",
         most_mshrs_, most_reads_, holds.c_str(), undecided());
}
