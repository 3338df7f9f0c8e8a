// =============================================================================
// tb_lockstep.cpp : adapter between the harness and the reference model
// =============================================================================
#include "tb_lockstep.h"

#include "wry_model.h"

namespace {

// PMU counters of the memory transactions
constexpr unsigned kPmuFills          = 20;
constexpr unsigned kPmuWritebacks     = 21;
constexpr unsigned kPmuDramReadBytes  = 41;
constexpr unsigned kPmuDramWriteBytes = 42;
constexpr unsigned kPmuBusErrors      = 43;
constexpr unsigned kPmuWbDiscard      = 49;
constexpr unsigned kPmuCtrlOffset     = 0x1FC;
constexpr uint64_t kRowBytes          = 64;

const char* const kXlatCounterNames[Lockstep::kXlatCounters] = {
  "XLAT_EV_ACCEPTED",      "XLAT_EV_FILT_RESERVED", "XLAT_EV_FILT_OFF",    "XLAT_EV_DROP_FULL",
  "XLAT_EV_FEEDBACK",      "XLAT_EV_FILT_DISABLED", "XLAT_EV_FILT_SECURE", "XLAT_EV_TRAINED",
  "XLAT_PF_CANDIDATES",    "XLAT_PF_RECENT",        "XLAT_PF_DROP_FULL",   "XLAT_PF_DROP_STALE",
  "XLAT_PF_ISSUED",        "XLAT_PF_USEFUL",        "XLAT_PF_LATE",        "XLAT_SHARE_SHED",
};

bool axi_counter(unsigned index) {
  return index == kPmuFills || index == kPmuWritebacks || index == kPmuDramReadBytes ||
         index == kPmuDramWriteBytes || index == kPmuBusErrors;
}

}  // namespace

struct Lockstep::Impl {
  std::unique_ptr<wry::Model> model;
  wry::CreditLedger           credits;
};

Lockstep::Lockstep() : impl_(new Impl) {}
Lockstep::~Lockstep() = default;

void Lockstep::start(const std::string& build) {
  impl_->model.reset(new wry::Model(wry::Build::from_name(build)));
  divergence_.clear();
  batches_         = 0;
  rows_            = 0;
  accesses_        = 0;
  xlat_prefetches_ = 0;
  xlat_batches_    = 0;
  axi_reads_        = 0;
  axi_read_errors_  = 0;
  axi_writes_       = 0;
  axi_write_errors_ = 0;
  axi_exact_        = true;
}

void Lockstep::reset() {
  impl_->model->reset();
  impl_->credits.reset();
  axi_reads_        = 0;
  axi_read_errors_  = 0;
  axi_writes_       = 0;
  axi_write_errors_ = 0;
  axi_exact_        = true;
}

void Lockstep::trace(bool on) { impl_->model->set_trace(on); }

void Lockstep::verdict(bool ok, const std::string& what) {
  if (!ok && divergence_.empty()) divergence_ = what.empty() ? "model check failed" : what;
}

bool Lockstep::write_reg(uint32_t offset, uint32_t value, uint64_t cycle, bool refused) {
  // A clear may drop increments on their way, so the memory counts are not
  // exact after it
  if (offset == kPmuCtrlOffset && (value & 1u)) axi_exact_ = false;

  bool accepted = impl_->model->write_reg(offset, value, cycle);
  if (!accepted && !refused && impl_->model->write_free(offset)) {
    impl_->model->drop_free_walks(offset);
    accepted = impl_->model->write_reg(offset, value, cycle);
  }
  return accepted;
}

void Lockstep::issue_write(uint32_t value) { impl_->credits.write_issue(value); }

void Lockstep::pf_port(bool valid, bool ready, bool pulse, uint64_t cycle) {
  wry::Verdict result = impl_->credits.step(cycle, valid, ready, pulse);
  verdict(result.ok, result.what);
}

const wry::CreditLedger& Lockstep::credits() const { return impl_->credits; }

uint32_t Lockstep::status() const { return impl_->model->status(); }
uint32_t Lockstep::status_free() const { return impl_->model->status_free(); }

void Lockstep::event(uint64_t bits, bool dropped, bool sampled, unsigned part_off, uint64_t cycle) {
  wry::Verdict result = impl_->model->event(wry::Event::from_bits(bits), dropped, sampled,
                                            int(part_off & 0xFu), cycle);
  verdict(result.ok, result.what);
}

void Lockstep::mmu_event(uint64_t bits, uint64_t cycle) {
  wry::Verdict result = impl_->model->mmu_event(wry::MmuEvent::from_bits(bits), cycle);
  verdict(result.ok, result.what);
}

// =============================================================================
// Observation records of one cycle
// =============================================================================

void Lockstep::observe(const ObsCycle& obs, bool sampled_changed, bool degree_changed, uint64_t cycle) {
  wry::Model& model = *impl_->model;

  // MMU port, request counts and translation port ahead of the records
  wry::CycleView view;
  view.cycle        = cycle;
  view.l2_accepted  = obs.l2_accepted;
  view.req          = wry::ReqView::from_bits(obs.req);
  view.mmu          = wry::MmuRecord::from_bits(obs.mmu);
  view.part_off     = obs.part_off;
  view.degree       = obs.degree > 7 ? obs.degree & 63u : obs.degree | (obs.xlat_degree & 7u) << 3;
  view.sampled      = obs.sampled;
  view.mmu_pf_valid = obs.mmu_pf_valid;
  view.mmu_pf_ready = obs.mmu_pf_ready;
  view.mmu_pf       = wry::XlatPf::from_bits(obs.mmu_pf);
  view.in_reset     = obs.in_reset;
  if (obs.mmu_pf_valid && obs.mmu_pf_ready && !obs.in_reset) xlat_prefetches_++;
  wry::Verdict cycle_result = model.on_cycle(view);
  verdict(cycle_result.ok, cycle_result.what);

  // Access record first, so the mode of the access is known to the rest
  if (obs.acc_valid) {
    wry::AccRecord record = wry::AccRecord::from_bits(obs.acc);
    record.cycle = cycle;
    wry::Verdict result = model.on_acc(record);
    accesses_++;
    verdict(result.ok, result.what);
  }
  if (obs.upd_valid) {
    wry::Verdict result = model.on_upd(wry::UpdRecord::from_bits(obs.upd));
    verdict(result.ok, result.what);
  }
  if (obs.merge_valid) {
    wry::Verdict result = model.on_merge(wry::MergeRecord::from_bits(obs.merge));
    verdict(result.ok, result.what);
  }
  if (obs.batch_valid) {
    wry::BatchRecord record = wry::BatchRecord::from_words(obs.batch.data());
    record.lost  = obs.pfdrop_valid ? obs.pfdrop_count : 0;
    record.cycle = cycle;

    // Every line held in a row of one of the PC's keys
    for (uint64_t line : record.lines) {
      key_row_lines_++;
      if (model.line_in_key_rows(record.idx, line)) continue;
      if (key_row_misses_++ == 0) {
        key_row_first_ = strf("cycle %llu: line %010llx of batch seq %u (pc %u) is in no row of the "
                              "PC's keys", (unsigned long long)cycle, (unsigned long long)line,
                              record.seq, record.idx);
      }
    }

    std::vector<uint64_t> expected;
    wry::Verdict result = model.on_batch(record, &expected);
    batches_++;
    if (record.xlat) xlat_batches_++;
    if (!result.ok) {
      std::string seen, want;
      for (uint64_t line : record.lines) seen += strf(" %010llx", (unsigned long long)line);
      for (uint64_t line : expected) want += strf(" %010llx", (unsigned long long)line);
      verdict(false, result.what + strf(" [batch seq %u pc %u: design%s, model%s]",
                                        record.seq, record.idx, seen.c_str(), want.c_str()));
    }
  }
  for (unsigned r = 0; r < kPfRecords && obs.pf_valid; r++) {
    uint64_t bits = pf_record(obs.pf, r);
    if (!pf_record_valid(bits)) continue;
    wry::PfRecord record = wry::PfRecord::from_bits(bits);
    record.cycle = cycle;
    record.index = int(r);
    record.xlat  = pf_record_xlat(obs.pf, r);
    wry::Verdict result = model.on_pf(record);
    verdict(result.ok, result.what);
  }
  if (sampled_changed) model.set_sampled(obs.sampled);
  if (degree_changed) model.set_degree(obs.degree & 7u, cycle);
}

// =============================================================================
// Memory, partitions and end of run
// =============================================================================

void Lockstep::row_read(uint64_t) { axi_reads_++; }

void Lockstep::axi_error(bool write) { (write ? axi_write_errors_ : axi_read_errors_)++; }

void Lockstep::row_write(uint64_t address, const RowBytes& data, bool applied) {
  axi_writes_++;
  wry::Verdict result = impl_->model->on_row_write(address, wry::Row::from_bytes(data.data()), applied);
  rows_++;
  verdict(result.ok, result.what);
}

void Lockstep::walk_done(unsigned part, uint64_t cycle) {
  wry::Verdict result = impl_->model->walk_done(uint8_t(part), cycle);
  verdict(result.ok, result.what);
}

void Lockstep::bus_error(unsigned part, uint64_t cycle) { impl_->model->bus_error(uint8_t(part), cycle); }

void Lockstep::finish() {
  wry::Verdict result = impl_->model->finish();
  verdict(result.ok, result.what);
  if (divergence_.empty() && !impl_->model->divergence().empty()) divergence_ = impl_->model->divergence();
}

bool Lockstep::pmu_known(unsigned index) const {
  if (axi_counter(index)) return axi_exact_;
  uint32_t discarded = 0;
  if (index == kPmuWbDiscard) return impl_->model->wb_discard_settled(&discarded);
  return impl_->model->pmu_known(index);
}

size_t Lockstep::trainings_pending() const { return impl_->model->trainings_pending(); }
std::array<uint64_t, 4> Lockstep::trainings_behind_other_class() const {
  return impl_->model->trainings_behind_other_class();
}
size_t Lockstep::dirty_rows(unsigned part) const { return impl_->model->dirty_rows(uint8_t(part)); }

bool Lockstep::next_requests(AccessRequests* requests) {
  wry::AccRequests decided;
  if (!impl_->model->next_requests(&decided)) return false;
  *requests = {decided.seq,     decided.predict,        decided.train,         decided.new_key,
               decided.stamp_possible, decided.trigger, decided.trigger_known, decided.xlat,
               decided.share_shed};
  return true;
}

std::vector<Lockstep::BatchIssued> Lockstep::batches_of(unsigned seq, uint64_t since) const {
  std::vector<BatchIssued> found;
  for (const wry::BatchIssues& batch : impl_->model->batch_issues()) {
    if (batch.seq != (seq & 0xffffu) || batch.cycle < since) continue;
    found.push_back({batch.after_merge, batch.cycle, batch.lines, batch.lost, batch.issued, batch.first_issue});
  }
  return found;
}

bool Lockstep::access_settled(unsigned seq) { return impl_->model->access_settled(uint16_t(seq)); }

// A read counts as a fill only without an error response, and in
// DRAM_READ_BYTES with or without one. Every write counts once answered.
uint32_t Lockstep::pmu(unsigned index) const {
  uint32_t discarded = 0;
  if (index == kPmuWbDiscard) return impl_->model->wb_discard_settled(&discarded) ? discarded : 0;
  if (!axi_counter(index)) return impl_->model->pmu(index);
  if (!axi_exact_) return 0;
  switch (index) {
    case kPmuFills:          return uint32_t(axi_reads_ - axi_read_errors_);
    case kPmuWritebacks:     return uint32_t(axi_writes_);
    case kPmuDramReadBytes:  return uint32_t(kRowBytes * axi_reads_);
    case kPmuDramWriteBytes: return uint32_t(kRowBytes * axi_writes_);
    default:                 return uint32_t(axi_read_errors_ + axi_write_errors_);
  }
}

Lockstep::MergeJudged Lockstep::merges_judged() const {
  const wry::MergeCounts& m = impl_->model->merge_counts();
  return {m.merged, m.alias_merged, m.stale_moved, m.stale_gone, m.stale_taken, m.tag_miss};
}

uint32_t Lockstep::pmu_slack(unsigned index) const {
  return axi_counter(index) ? 0 : impl_->model->pmu_slack(index);
}

RowBytes Lockstep::row(unsigned part, uint32_t index) const {
  RowBytes data{};
  impl_->model->row(uint8_t(part), index).to_bytes(data.data());
  return data;
}

// =============================================================================
// Translation class
// =============================================================================

unsigned Lockstep::xlat_degree() const { return impl_->model->xlat_degree(); }

ClassCounts Lockstep::class_counts(unsigned cls) const {
  wry::ClassCounts c = impl_->model->class_counts(cls);
  return {c.issued, c.useful, c.late, c.unused, c.trainings, c.matches};
}

size_t Lockstep::mmu_in_flight() const { return impl_->model->mmu_in_flight(); }

bool Lockstep::check_xlat_counters(const std::array<uint32_t, kXlatCounters>& counters) {
  const wry::Model& model = *impl_->model;
  std::string first;
  for (unsigned j = 0; j < kXlatCounters; j++) {
    unsigned n        = kXlatCounterFirst + j;
    uint32_t expected = model.pmu(n);
    uint32_t slack    = model.pmu_slack(n);
    uint32_t seen     = counters[j];
    std::string what;
    if (!model.pmu_known(n)) {
      what = strf("PMU %s is %u and the model does not know it", kXlatCounterNames[j], seen);
    } else if (seen > expected || expected - seen > slack) {
      what = slack ? strf("PMU %s is %u, the model expects %u to %u", kXlatCounterNames[j], seen, expected - slack,
                          expected)
                   : strf("PMU %s is %u, the model expects %u", kXlatCounterNames[j], seen, expected);
    }
    if (!what.empty() && first.empty()) first = what;
  }

  wry::XlatLookupCounts lookups = model.xlat_lookups();
  uint32_t shed  = model.pmu(kXlatCounterFirst + 15);
  uint32_t slack = model.pmu_slack(kXlatCounterFirst + 15);
  printf("check  translation PMU counters against the model: %u compared, XLAT_SHARE_SHED %u, model %u to %u "
         "(%llu lookups, %llu members, %llu may meet a full share)\n",
         kXlatCounters, counters[15], shed - slack, shed, (unsigned long long)lookups.lookups,
         (unsigned long long)lookups.members, (unsigned long long)lookups.share_maybe);
  verdict(first.empty(), first);
  return first.empty();
}
