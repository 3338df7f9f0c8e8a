// =============================================================================
// tb_lockstep.cpp : adapter between the harness and the reference model
// =============================================================================
#include "tb_lockstep.h"

#ifdef TB_HAVE_MODEL
#include "wry_model.h"
#endif

// =============================================================================
// Model linked
// =============================================================================
#ifdef TB_HAVE_MODEL

struct Lockstep::Impl {
  std::unique_ptr<wry::Model> model;
};

Lockstep::Lockstep() : impl_(new Impl) {}
Lockstep::~Lockstep() = default;

bool Lockstep::linked() const { return true; }

void Lockstep::start(const std::string& build) {
  impl_->model.reset(new wry::Model(wry::Build::from_name(build)));
  divergence_.clear();
  batches_ = 0;
  rows_    = 0;
}

void Lockstep::reset() {
  if (impl_->model) impl_->model->reset();
}

void Lockstep::trace(bool on) {
  if (impl_->model) impl_->model->set_trace(on);
}

void Lockstep::verdict(bool ok, const std::string& what) {
  if (!ok && divergence_.empty()) divergence_ = what.empty() ? "model check failed" : what;
}

bool Lockstep::write_reg(uint32_t offset, uint32_t value, bool* refused_expected, uint64_t cycle) {
  if (!enabled_) return false;
  bool accepted = impl_->model->write_reg(offset, value, cycle);
  if (refused_expected) *refused_expected = !accepted;
  return true;
}

void Lockstep::event(uint64_t bits, bool dropped, bool sampled, unsigned part_off, uint64_t cycle) {
  if (!enabled_) return;
  wry::Verdict result = impl_->model->event(wry::Event::from_bits(bits), dropped, sampled,
                                            int(part_off & 0xFu), cycle);
  verdict(result.ok, result.what);
}

void Lockstep::observe(const ObsCycle& obs, bool sampled_changed, bool degree_changed) {
  if (!enabled_) return;
  wry::Model& model = *impl_->model;
  if (obs.upd_valid) {
    wry::Verdict result = model.on_upd(wry::UpdRecord::from_bits(obs.upd));
    verdict(result.ok, result.what);
  }
  if (obs.merge_valid) {
    wry::Verdict result = model.on_merge(wry::MergeRecord::from_bits(obs.merge));
    verdict(result.ok, result.what);
  }
  if (obs.batch_valid) {
    std::vector<uint64_t> expected;
    wry::BatchRecord record = wry::BatchRecord::from_words(obs.batch.data());
    record.lost = obs.pfdrop_valid ? obs.pfdrop_count : 0;
    wry::Verdict result = model.on_batch(record, &expected);
    batches_++;
    if (!result.ok) {
      std::string seen, want;
      for (uint64_t line : record.lines) seen += strf(" %010llx", (unsigned long long)line);
      for (uint64_t line : expected) want += strf(" %010llx", (unsigned long long)line);
      verdict(false, result.what + strf(" [batch seq %u pc %u: design%s, model%s]",
                                        record.seq, record.idx, seen.c_str(), want.c_str()));
    }
  }
  if (obs.pf_valid) {
    wry::Verdict result = model.on_pf(wry::PfRecord::from_bits(obs.pf));
    verdict(result.ok, result.what);
  }
  if (sampled_changed) model.set_sampled(obs.sampled);
  if (degree_changed) model.set_degree(obs.degree);
}

void Lockstep::row_write(uint64_t address, const RowBytes& data, bool applied) {
  if (!enabled_) return;
  wry::Verdict result = impl_->model->on_row_write(address, wry::Row::from_bytes(data.data()),
                                                   applied);
  rows_++;
  verdict(result.ok, result.what);
}

void Lockstep::walk_done(unsigned part) {
  if (!enabled_) return;
  wry::Verdict result = impl_->model->walk_done(uint8_t(part));
  verdict(result.ok, result.what);
}

void Lockstep::bus_error(unsigned part, uint64_t cycle) {
  if (enabled_) impl_->model->bus_error(uint8_t(part), cycle);
}

void Lockstep::finish() {
  if (!enabled_) return;
  wry::Verdict result = impl_->model->finish();
  verdict(result.ok, result.what);
  if (divergence_.empty() && !impl_->model->divergence().empty()) {
    divergence_ = impl_->model->divergence();
  }
}

bool Lockstep::pmu_known(unsigned index) const {
  return enabled_ && wry::Model::pmu_known(index);
}

uint32_t Lockstep::pmu(unsigned index) const {
  return enabled_ ? impl_->model->pmu(index) : 0;
}

uint32_t Lockstep::pmu_slack(unsigned index) const {
  return enabled_ ? impl_->model->pmu_slack(index) : 0;
}

bool Lockstep::row(unsigned part, uint32_t index, RowBytes& data) const {
  if (!enabled_) return false;
  impl_->model->row(uint8_t(part), index).to_bytes(data.data());
  return true;
}

// =============================================================================
// Model absent
// =============================================================================
#else

struct Lockstep::Impl {};

Lockstep::Lockstep() : impl_(new Impl) {}
Lockstep::~Lockstep() = default;

bool Lockstep::linked() const { return false; }
void Lockstep::start(const std::string&) {}
void Lockstep::reset() {}
void Lockstep::trace(bool) {}
void Lockstep::verdict(bool, const std::string&) {}
bool Lockstep::write_reg(uint32_t, uint32_t, bool*, uint64_t) { return false; }
void Lockstep::event(uint64_t, bool, bool, unsigned, uint64_t) {}
void Lockstep::observe(const ObsCycle&, bool, bool) {}
void Lockstep::row_write(uint64_t, const RowBytes&, bool) {}
void Lockstep::walk_done(unsigned) {}
void Lockstep::bus_error(unsigned, uint64_t) {}
void Lockstep::finish() {}
bool Lockstep::pmu_known(unsigned) const { return false; }
uint32_t Lockstep::pmu(unsigned) const { return 0; }
uint32_t Lockstep::pmu_slack(unsigned) const { return 0; }
bool Lockstep::row(unsigned, uint32_t, RowBytes&) const { return false; }

#endif
