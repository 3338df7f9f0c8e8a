// =============================================================================
// tb_mdmem.cpp : wry_mdmem unit testbench
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vwry_mdmem.h"
#include "verilated.h"

namespace {

// =============================================================================
// Packed struct layout (offsets from bit 0, matching wry_pkg)
// =============================================================================
constexpr int kRowBits  = 512;
constexpr int kRowWords = kRowBits / 32;
constexpr int kBeatBits = 128;
constexpr int kBeats    = 4;
constexpr int kRowIdxW  = 18;
constexpr int kRowAddrW = 38;
constexpr int kNumMshr  = 16;
constexpr int kNumWb    = 8;
constexpr int kNumPart  = 4;

// wry_fill_req_t: id, part, row
constexpr int kFillReqRow  = 0;
constexpr int kFillReqPart = 18;
constexpr int kFillReqId   = 20;
// wry_fill_rsp_t: id, err, row
constexpr int kFillRspRow = 0;
constexpr int kFillRspErr = 512;
constexpr int kFillRspId  = 513;
// wry_wb_req_t: id, part, row, data
constexpr int kWbReqData = 0;
constexpr int kWbReqRow  = 512;
constexpr int kWbReqPart = 530;
constexpr int kWbReqId   = 532;
// wry_wb_rsp_t: id, err, dropped
constexpr int kWbRspDropped = 0;
constexpr int kWbRspErr     = 1;
constexpr int kWbRspId      = 2;
// wry_cfg_t part_base
constexpr int kCfgPartBase = 20;
// wry_pmu_mem_t
constexpr int kPmuBusError = 0;
constexpr int kPmuWrRow    = 1;
constexpr int kPmuRdRow    = 2;

constexpr int kRespOkay   = 0;
constexpr int kRespSlverr = 2;

using RowData = std::array<uint32_t, kRowWords>;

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

// Scalar ports of up to 64 bits
struct Scalar {
  uint64_t v;
  uint32_t operator[](int i) const { return static_cast<uint32_t>(v >> (32 * i)); }
};

uint64_t key_of(int part, int row) { return (static_cast<uint64_t>(part) << kRowIdxW) | row; }

// Contents of a row never written by the test
RowData initial_data(uint64_t addr) {
  RowData d;
  uint64_t x = addr * 0x9e3779b97f4a7c15ull + 1;
  for (int i = 0; i < kRowWords; i++) {
    x ^= x >> 29;
    x *= 0xbf58476d1ce4e5b9ull;
    x ^= x >> 32;
    d[i] = static_cast<uint32_t>(x);
  }
  return d;
}

// =============================================================================
// AXI memory model
// =============================================================================
struct ReadTxn {
  int id = 0;
  uint64_t addr = 0;
  uint64_t ready_at = 0;
  int beat = 0;
  RowData data{};
  bool err = false;
};

struct WriteTxn {
  int id = 0;
  uint64_t addr = 0;
  int beats = 0;
  RowData data{};
  uint64_t ready_at = 0;
  bool complete = false;
};

struct Knobs {
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int r_valid_pct = 70;
  int b_valid_pct = 70;
  int rsp_ready_pct = 70;
  int fill_pct = 30;
  int wb_pct = 15;
  int lat_min = 40;
  int lat_max = 400;
  int r_err_per_mille = 5;
  int b_err_per_mille = 10;
  int rows_per_part = 12;
  bool wb_over_fill = false;
  int fill_on_b_pct = 0;
  int drop_flip_per_mille = 0;
  int force_part = -1;
};

constexpr uint64_t kReleaseBound = 200;
constexpr uint64_t kNever = UINT64_MAX;

// =============================================================================
// Harness acting as the metadata cache and the memory
// =============================================================================
struct Fill {
  int part = 0;
  int row = 0;
  std::vector<RowData> allowed;
  bool known = true;
  int held_by = -1;
  uint64_t released_at = 0;
  bool issued = false;
};

struct Writeback {
  int part = 0;
  int row = 0;
  RowData data{};
};

class Harness {
 public:
  explicit Harness(uint32_t seed) : rng_(seed) {
    top_ = new Vwry_mdmem;
    top_->clk_i = 0;
    top_->rst_ni = 1;
    for (int p = 0; p < kNumPart; p++) {
      base_[p] = (static_cast<uint64_t>(rng_()) << 8 | (rng_() & 0xff)) &
                 ((1ull << (kRowAddrW - 1)) - 1);
      put_bits(top_->cfg_i, kCfgPartBase + kRowAddrW * p, kRowAddrW, base_[p]);
    }
    top_->eval();
  }
  ~Harness() {
    top_->final();
    delete top_;
  }

  Knobs knobs;
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }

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

  // Counters for the closing report
  int fills_done = 0;
  int writes_done = 0;
  int held_reads = 0;
  int max_reads = 0;
  int max_writes = 0;
  int read_errors = 0;
  int write_errors = 0;
  int interleaved = 0;
  int writes_dropped = 0;
  int shown_then_fenced = 0;
  int error_pairs = 0;
  int aw_after_error = 0;
  int pmu_errors() const { return pmu_err_; }

  // Partitions invalidated by command. Error invalidates are added on top.
  void set_drop(int mask) { drop_mask_ = mask; }

  bool quiet() const {
    return fills_.empty() && wbs_.empty() && reads_.empty() && writes_.empty() && !fill_offer_ &&
           !wb_offer_ && err_due_ == 0 && err_drop_ == 0;
  }

  void reset(int cycles) {
    top_->rst_ni = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      top_->clk_i = 0;
      top_->eval();
      if (top_->m_axi_arvalid_o || top_->m_axi_awvalid_o || top_->m_axi_wvalid_o ||
          top_->m_axi_rready_o || top_->m_axi_bready_o || top_->fill_rsp_valid_o ||
          top_->wb_rsp_valid_o || top_->err_mask_o || top_->fill_req_ready_o ||
          top_->wb_req_ready_o) {
        error("valid or ready high in reset");
      }
      top_->clk_i = 1;
      top_->eval();
      cycle_++;
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    top_->eval();

    // The memory is reset with the block. A write that may have landed leaves
    // its row unknown.
    for (auto& w : writes_) unknown_addr_[w.addr] = true;
    for (auto& kv : wbs_) unknown_addr_[addr_of(kv.second.part, kv.second.row)] = true;
    if (wb_offer_) unknown_addr_[addr_of(wb_offer_req_.part, wb_offer_req_.row)] = true;
    fills_.clear();
    wbs_.clear();
    reads_.clear();
    writes_.clear();
    w_beats_.clear();
    r_cur_ = -1;
    b_cur_ = -1;
    fill_offer_ = false;
    wb_offer_ = false;
    err_due_ = 0;
    err_drop_ = 0;
    err_rise_ = 0;
    for (int p = 0; p < kNumPart; p++) fence_from_[p] = kNever;
    pending_rsp_.clear();
    pending_b_.clear();
    aw_order_.clear();
    // Pulses still in flight are lost with the reset
    pmu_rd_ = rd_rows_;
    pmu_wr_ = wr_rows_;
    pmu_err_ = bus_errors_;
    ar_prev_valid_ = aw_prev_valid_ = w_prev_valid_ = rsp_prev_valid_ = false;
    top_->m_axi_rvalid_i = 0;
    top_->m_axi_bvalid_i = 0;
    top_->fill_req_valid_i = 0;
    top_->wb_req_valid_i = 0;
    aw_issued_.clear();
  }

  // Offer a fill in this cycle whatever the knobs say
  void force_fill() { force_fill_ = true; }

  void step(bool traffic) {
    top_->clk_i = 0;
    top_->eval();

    drop_prev_ = drop_used_;
    if (knobs.drop_flip_per_mille > 0 &&
        static_cast<int>(rng_() % 1000) < knobs.drop_flip_per_mille) {
      drop_mask_ ^= 1 << (rng_() % kNumPart);
    }
    // Error invalidates, raised and later completed as wry_csr would
    for (int p = 0; p < kNumPart; p++) {
      if (((err_drop_ >> p) & 1) && release_at_[p] <= cycle_) {
        err_drop_ &= ~(1 << p);
        fence_from_[p] = kNever;
      }
    }
    err_drop_ |= err_rise_;
    err_rise_ = 0;

    drop_used_ = drop_mask_ | err_drop_;
    top_->part_drop_i = drop_used_;
    top_->eval();

    check_outputs_before();
    drive_memory();
    if (traffic) {
      offer_requests();
    } else {
      if (!fill_offer_) top_->fill_req_valid_i = 0;
      if (!wb_offer_) top_->wb_req_valid_i = 0;
    }
    top_->fill_rsp_ready_i = pct(knobs.rsp_ready_pct);
    top_->eval();

    handshakes();

    top_->clk_i = 1;
    top_->eval();
    cycle_++;
    check_assertions();
  }

  void drain(int limit) {
    for (int i = 0; i < limit && !quiet(); i++) step(false);
    for (int i = 0; i < 4; i++) step(false);
    if (!quiet()) {
      char buf[128];
      snprintf(buf, sizeof buf, "did not drain: fills %zu wbs %zu reads %zu writes %zu errs %x",
               fills_.size(), wbs_.size(), reads_.size(), writes_.size(), err_due_ | err_drop_);
      error(buf);
    }
    if (pmu_rd_ != rd_rows_ || pmu_wr_ != wr_rows_ || pmu_err_ != bus_errors_) {
      char buf[128];
      snprintf(buf, sizeof buf, "pmu rd %d wr %d err %d, expected %d %d %d", pmu_rd_, pmu_wr_,
               pmu_err_, rd_rows_, wr_rows_, bus_errors_);
      error(buf);
    }
  }

  // Directed write then read of one row
  void write_then_read(int part, int row) {
    directed_key_ = static_cast<int64_t>(key_of(part, row));
    directed_stage_ = 1;
  }
  bool directed_done() const { return directed_stage_ == 0; }

 private:
  bool pct(int p) { return static_cast<int>(rng_() % 100) < p; }
  int lat() { return knobs.lat_min + static_cast<int>(rng_() % (knobs.lat_max - knobs.lat_min + 1)); }
  uint64_t invalidate_cycles() { return 10 + rng_() % 50; }

  // An error response in this cycle must reach err_mask_o in the next one
  void note_error(int part) {
    err_due_ |= 1 << part;
    if (fence_from_[part] == kNever) fence_from_[part] = cycle_ + 2;
    release_at_[part] = std::max(release_at_[part], cycle_ + 2 + invalidate_cycles());
  }

  uint64_t addr_of(int part, int row) const {
    return ((base_[part] + static_cast<uint64_t>(row)) & ((1ull << kRowAddrW) - 1)) << 6;
  }

  RowData mem_read(uint64_t addr) {
    auto it = mem_.find(addr);
    return it == mem_.end() ? initial_data(addr) : it->second;
  }

  // Current contents as the cache sees them, and whether they are known
  RowData current(uint64_t addr, bool* known) {
    auto it = latest_.find(addr);
    *known = !unknown_addr_[addr];
    return it == latest_.end() ? initial_data(addr) : it->second;
  }

  bool fill_in_flight(uint64_t key) const {
    for (auto& kv : fills_) {
      if (key_of(kv.second.part, kv.second.row) == key) return true;
    }
    return fill_offer_ && key_of(fill_offer_req_.part, fill_offer_req_.row) == key;
  }
  bool wb_in_flight(uint64_t key) const {
    for (auto& kv : wbs_) {
      if (key_of(kv.second.part, kv.second.row) == key) return true;
    }
    return wb_offer_ && key_of(wb_offer_req_.part, wb_offer_req_.row) == key;
  }

  void pick_row(int* part, int* row) {
    *part = static_cast<int>(rng_() % kNumPart);
    if (knobs.force_part >= 0) *part = knobs.force_part;
    if (rng_() % 10 == 0) {
      *row = static_cast<int>(rng_() % (1 << kRowIdxW));
    } else {
      *row = static_cast<int>(rng_() % knobs.rows_per_part) * 37;
    }
  }

  // ---------------------------------------------------------------------------
  // Metadata-cache side
  // ---------------------------------------------------------------------------
  void offer_requests() {
    // Writeback first, so a fill chosen below never meets an offered write
    if (!wb_offer_ && (pct(knobs.wb_pct) || directed_stage_ == 1)) {
      std::vector<int> free_ids;
      for (int i = 0; i < kNumWb; i++) {
        if (!wbs_.count(i)) free_ids.push_back(i);
      }
      int part, row;
      pick_row(&part, &row);
      if (directed_stage_ == 1) {
        part = static_cast<int>(directed_key_ >> kRowIdxW);
        row = static_cast<int>(directed_key_ & ((1 << kRowIdxW) - 1));
      }
      uint64_t key = key_of(part, row);
      bool fill_clash = fill_in_flight(key) && !knobs.wb_over_fill;
      if (!free_ids.empty() && !fill_clash && !wb_in_flight(key)) {
        wb_offer_ = true;
        wb_offer_id_ = free_ids[rng_() % free_ids.size()];
        wb_offer_req_.part = part;
        wb_offer_req_.row = row;
        for (auto& w : wb_offer_req_.data) w = rng_();
        top_->wb_req_valid_i = 1;
        put_bits(top_->wb_req_i, kWbReqId, 3, wb_offer_id_);
        put_bits(top_->wb_req_i, kWbReqPart, 2, part);
        put_bits(top_->wb_req_i, kWbReqRow, kRowIdxW, row);
        for (int i = 0; i < kRowWords; i++) top_->wb_req_i[i] = wb_offer_req_.data[i];
        if (directed_stage_ == 1) directed_stage_ = 2;
      }
    }
    if (!wb_offer_) top_->wb_req_valid_i = 0;

    bool want_fill = pct(knobs.fill_pct) || force_fill_ || directed_stage_ == 3 ||
                     (b_cur_ >= 0 && pct(knobs.fill_on_b_pct));
    if (!fill_offer_ && want_fill) {
      std::vector<int> free_ids;
      for (int i = 0; i < kNumMshr; i++) {
        if (!fills_.count(i)) free_ids.push_back(i);
      }
      int part, row;
      pick_row(&part, &row);
      if (directed_stage_ == 3) {
        part = static_cast<int>(directed_key_ >> kRowIdxW);
        row = static_cast<int>(directed_key_ & ((1 << kRowIdxW) - 1));
      }
      // Aim some fills at the row whose write response is being taken now
      if (b_cur_ >= 0 && top_->m_axi_bready_o && pct(knobs.fill_on_b_pct)) {
        auto wb = wbs_.find(writes_[b_cur_].id);
        if (wb != wbs_.end()) {
          part = wb->second.part;
          row = wb->second.row;
        }
      }
      uint64_t key = key_of(part, row);
      bool offered_write = wb_offer_ && key_of(wb_offer_req_.part, wb_offer_req_.row) == key;
      if (!free_ids.empty() && !fill_in_flight(key) && (!offered_write || knobs.wb_over_fill)) {
        fill_offer_ = true;
        fill_offer_id_ = free_ids[rng_() % free_ids.size()];
        fill_offer_req_.part = part;
        fill_offer_req_.row = row;
        uint32_t v = (static_cast<uint32_t>(fill_offer_id_) << kFillReqId) |
                     (static_cast<uint32_t>(part) << kFillReqPart) | static_cast<uint32_t>(row);
        top_->fill_req_valid_i = 1;
        top_->fill_req_i = v;
        force_fill_ = false;
        if (directed_stage_ == 3) directed_stage_ = 4;
      }
    }
    if (!fill_offer_) top_->fill_req_valid_i = 0;
  }

  // ---------------------------------------------------------------------------
  // Memory side: drive R and B, and ready on AR, AW, W
  // ---------------------------------------------------------------------------
  void drive_memory() {
    top_->m_axi_arready_i = pct(knobs.ar_ready_pct);
    top_->m_axi_awready_i = pct(knobs.aw_ready_pct);
    top_->m_axi_wready_i = pct(knobs.w_ready_pct);

    // A beat once offered is held until taken
    if (r_cur_ < 0 && pct(knobs.r_valid_pct)) {
      std::vector<int> ready;
      for (size_t i = 0; i < reads_.size(); i++) {
        if (reads_[i].ready_at <= cycle_) ready.push_back(static_cast<int>(i));
      }
      if (!ready.empty()) {
        r_cur_ = ready[rng_() % ready.size()];
        ReadTxn& t = reads_[r_cur_];
        if (last_r_id_ >= 0 && last_r_id_ != t.id && reads_.size() > 1) interleaved++;
        r_resp_ = (static_cast<int>(rng_() % 1000) < knobs.r_err_per_mille) ? kRespSlverr : kRespOkay;
        top_->m_axi_rvalid_i = 1;
        top_->m_axi_rid_i = t.id;
        top_->m_axi_rresp_i = r_resp_;
        top_->m_axi_rlast_i = t.beat == kBeats - 1;
        for (int i = 0; i < kBeatBits / 32; i++) {
          top_->m_axi_rdata_i[i] = r_resp_ == kRespOkay ? t.data[t.beat * 4 + i] : rng_();
        }
      }
    }
    if (r_cur_ < 0) top_->m_axi_rvalid_i = 0;

    if (b_cur_ < 0 && pct(knobs.b_valid_pct)) {
      std::vector<int> ready;
      for (size_t i = 0; i < writes_.size(); i++) {
        if (writes_[i].complete && writes_[i].ready_at <= cycle_) ready.push_back(static_cast<int>(i));
      }
      if (!ready.empty()) {
        b_cur_ = ready[rng_() % ready.size()];
        b_resp_ = (static_cast<int>(rng_() % 1000) < knobs.b_err_per_mille) ? kRespSlverr : kRespOkay;
        top_->m_axi_bvalid_i = 1;
        top_->m_axi_bid_i = writes_[b_cur_].id;
        top_->m_axi_bresp_i = b_resp_;
      }
    }
    if (b_cur_ < 0) top_->m_axi_bvalid_i = 0;
  }

  // ---------------------------------------------------------------------------
  // Every transfer of this cycle
  // ---------------------------------------------------------------------------
  void handshakes() {
    char buf[256];
    bool r_failed = false;
    bool b_failed = false;

    // Request ports
    if (fill_offer_ && top_->fill_req_ready_o) {
      Fill f;
      f.part = fill_offer_req_.part;
      f.row = fill_offer_req_.row;
      f.allowed.push_back(current(addr_of(f.part, f.row), &f.known));
      // A fill of a row with a write tracked must wait for that write
      for (auto& kv : wbs_) {
        if (kv.second.part == f.part && kv.second.row == f.row) {
          held_reads++;
          f.held_by = kv.first;
        }
      }
      fills_[fill_offer_id_] = f;
      fill_offer_ = false;
    }
    if (wb_offer_ && top_->wb_req_ready_o) {
      uint64_t addr = addr_of(wb_offer_req_.part, wb_offer_req_.row);
      wbs_[wb_offer_id_] = wb_offer_req_;
      latest_[addr] = wb_offer_req_.data;
      unknown_addr_[addr] = false;
      // A fill already in flight may return the old or the new contents
      for (auto& kv : fills_) {
        if (addr_of(kv.second.part, kv.second.row) != addr) continue;
        kv.second.allowed.push_back(wb_offer_req_.data);
        if (!kv.second.issued) {
          kv.second.held_by = wb_offer_id_;
          kv.second.released_at = 0;
        }
      }
      wb_offer_ = false;
      if (directed_stage_ == 2) directed_stage_ = 3;
    }

    // AR
    if (top_->m_axi_arvalid_o && top_->m_axi_arready_i) {
      int id = top_->m_axi_arid_o;
      uint64_t addr = top_->m_axi_araddr_o;
      check_burst("AR", top_->m_axi_arlen_o, top_->m_axi_arsize_o, top_->m_axi_arburst_o,
                  top_->m_axi_arcache_o, top_->m_axi_arprot_o, addr);
      auto it = fills_.find(id);
      if (it == fills_.end()) {
        error("AR for an id with no fill");
      } else if (it->second.released_at != 0 && cycle_ > it->second.released_at + kReleaseBound) {
        snprintf(buf, sizeof buf, "AR id %d issued %llu cycles after its write finished", id,
                 static_cast<unsigned long long>(cycle_ - it->second.released_at));
        error(buf);
      } else if (addr != addr_of(it->second.part, it->second.row)) {
        it->second.issued = true;
        snprintf(buf, sizeof buf, "AR id %d addr %llx, expected %llx", id,
                 static_cast<unsigned long long>(addr),
                 static_cast<unsigned long long>(addr_of(it->second.part, it->second.row)));
        error(buf);
      }
      if (it != fills_.end()) it->second.issued = true;
      for (auto& r : reads_) {
        if (r.id == id) error("two reads with one ARID");
      }
      for (auto& w : writes_) {
        if (w.addr == addr) error("read issued while a write of its row is outstanding");
      }
      ReadTxn t;
      t.id = id;
      t.addr = addr;
      t.ready_at = cycle_ + lat();
      t.data = mem_read(addr);
      reads_.push_back(t);
      max_reads = std::max(max_reads, static_cast<int>(reads_.size()));
      if (reads_.size() > kNumMshr) error("more than 16 reads outstanding");
    }

    // No AW of a partition raised from the second cycle after its error
    // response until its invalidate completes
    if (top_->m_axi_awvalid_o && !aw_prev_valid_) {
      auto it = wbs_.find(top_->m_axi_awid_o);
      if (it != wbs_.end() && cycle_ >= fence_from_[it->second.part]) {
        aw_after_error++;
        snprintf(buf, sizeof buf, "AW id %d of partition %d raised %llu cycles after its error response",
                 static_cast<int>(top_->m_axi_awid_o), it->second.part,
                 static_cast<unsigned long long>(cycle_ - fence_from_[it->second.part] + 2));
        error(buf);
      }
    }

    // AW
    if (top_->m_axi_awvalid_o && top_->m_axi_awready_i) {
      int id = top_->m_axi_awid_o;
      uint64_t addr = top_->m_axi_awaddr_o;
      check_burst("AW", top_->m_axi_awlen_o, top_->m_axi_awsize_o, top_->m_axi_awburst_o,
                  top_->m_axi_awcache_o, top_->m_axi_awprot_o, addr);
      auto it = wbs_.find(id);
      if (it == wbs_.end()) {
        error("AW for an id with no writeback");
      } else if (addr != addr_of(it->second.part, it->second.row)) {
        error("AW address");
      } else if ((drop_used_ >> it->second.part) & 1) {
        // Only an AW raised before the drop may still complete
        if (aw_prev_valid_) {
          shown_then_fenced++;
        } else {
          error("AW issued for a partition being invalidated");
        }
      }
      aw_issued_.insert(id);
      for (auto& w : writes_) {
        if (w.id == id) error("two writes with one AWID");
        if (w.addr == addr) error("two writes of one row outstanding");
      }
      WriteTxn t;
      t.id = id;
      t.addr = addr;
      writes_.push_back(t);
      aw_order_.push_back(static_cast<int>(writes_.size()) - 1);
      max_writes = std::max(max_writes, static_cast<int>(writes_.size()));
      if (writes_.size() > kNumWb) error("more than 8 writes outstanding");
      attach_w_beats();
    }

    // W
    if (top_->m_axi_wvalid_o && top_->m_axi_wready_i) {
      std::array<uint32_t, 4> beat;
      for (int i = 0; i < 4; i++) beat[i] = top_->m_axi_wdata_o[i];
      if (top_->m_axi_wstrb_o != 0xffff) error("write strobes not all ones");
      w_beats_.push_back({beat, static_cast<bool>(top_->m_axi_wlast_o)});
      attach_w_beats();
    }

    // R
    if (r_cur_ >= 0 && top_->m_axi_rready_o) {
      ReadTxn& t = reads_[r_cur_];
      last_r_id_ = t.id;
      if (r_resp_ != kRespOkay) t.err = true;
      t.beat++;
      if (t.beat == kBeats) {
        rd_rows_++;
        auto it = fills_.find(t.id);
        if (t.err) {
          read_errors++;
          bus_errors_++;
          r_failed = true;
          if (it != fills_.end()) note_error(it->second.part);
        }
        pending_rsp_[t.id] = t.err;
        reads_.erase(reads_.begin() + r_cur_);
      }
      r_cur_ = -1;
    }

    // B
    if (b_cur_ >= 0 && top_->m_axi_bready_o) {
      WriteTxn t = writes_[b_cur_];
      writes_.erase(writes_.begin() + b_cur_);
      for (auto& o : aw_order_) {
        if (o > b_cur_) o--;
      }
      wr_rows_++;
      bool err = b_resp_ != kRespOkay;
      auto it = wbs_.find(t.id);
      if (err) {
        write_errors++;
        bus_errors_++;
        b_failed = true;
        if (it != wbs_.end()) note_error(it->second.part);
        // The row never took the data, so reads waiting for it see old contents
        unknown_addr_[t.addr] = true;
        for (auto& kv : fills_) {
          if (addr_of(kv.second.part, kv.second.row) == t.addr) kv.second.known = false;
        }
      } else {
        mem_[t.addr] = t.data;
      }
      pending_b_.push_back({t.id, err});
      b_cur_ = -1;
    }
    if (r_failed && b_failed) error_pairs++;

    // Fill response
    if (top_->fill_rsp_valid_o && top_->fill_rsp_ready_i) {
      int id = static_cast<int>(get_bits(top_->fill_rsp_o, kFillRspId, 4));
      bool err = get_bits(top_->fill_rsp_o, kFillRspErr, 1);
      auto it = fills_.find(id);
      auto pr = pending_rsp_.find(id);
      if (it == fills_.end() || pr == pending_rsp_.end()) {
        snprintf(buf, sizeof buf, "fill response for id %d that has not completed", id);
        error(buf);
      } else {
        if (err != pr->second) error("fill response error flag");
        if (!err && it->second.known) {
          RowData got;
          for (int i = 0; i < kRowWords; i++) got[i] = top_->fill_rsp_o[i];
          const auto& allowed = it->second.allowed;
          if (std::find(allowed.begin(), allowed.end(), got) == allowed.end()) {
            snprintf(buf, sizeof buf, "fill id %d part %d row %d data %08x..., expected %08x...", id,
                     it->second.part, it->second.row, got[0], allowed.back()[0]);
            error(buf);
          }
        }
        fills_done++;
        fills_.erase(it);
        pending_rsp_.erase(pr);
      }
    }
    rsp_prev_valid_ = top_->fill_rsp_valid_o && !top_->fill_rsp_ready_i;
    if (rsp_prev_valid_) {
      for (int i = 0; i < 17; i++) rsp_prev_[i] = top_->fill_rsp_o[i];
    }

    ar_prev_valid_ = top_->m_axi_arvalid_o && !top_->m_axi_arready_i;
    ar_prev_ = {top_->m_axi_arid_o, top_->m_axi_araddr_o};
    aw_prev_valid_ = top_->m_axi_awvalid_o && !top_->m_axi_awready_i;
    aw_prev_ = {top_->m_axi_awid_o, top_->m_axi_awaddr_o};
    w_prev_valid_ = top_->m_axi_wvalid_o && !top_->m_axi_wready_i;
    for (int i = 0; i < 4; i++) w_prev_[i] = top_->m_axi_wdata_o[i];
    w_prev_last_ = top_->m_axi_wlast_o;
  }

  void check_burst(const char* ch, int len, int size, int burst, int cache, int prot, uint64_t addr) {
    if (len != 3 || size != 4 || burst != 1 || cache != 3 || prot != 2 || (addr & 63) != 0) {
      char buf[160];
      snprintf(buf, sizeof buf, "%s shape len %d size %d burst %d cache %d prot %d addr %llx", ch,
               len, size, burst, cache, prot, static_cast<unsigned long long>(addr));
      error(buf);
    }
  }

  // W beats belong to AWs in AW order and may arrive before their AW
  void attach_w_beats() {
    while (!w_beats_.empty() && !aw_order_.empty()) {
      WriteTxn& t = writes_[aw_order_.front()];
      auto& b = w_beats_.front();
      for (int i = 0; i < 4; i++) t.data[t.beats * 4 + i] = b.first[i];
      if (b.second != (t.beats == kBeats - 1)) error("WLAST on the wrong beat");
      t.beats++;
      w_beats_.pop_front();
      if (t.beats == kBeats) {
        t.complete = true;
        t.ready_at = cycle_ + lat();
        auto it = wbs_.find(t.id);
        if (it != wbs_.end() && t.data != it->second.data) error("write data differs from request");
        aw_order_.pop_front();
      }
    }
  }

  // Outputs that depend only on the state of the previous edge
  void check_outputs_before() {
    char buf[160];
    if (ar_prev_valid_ && (!top_->m_axi_arvalid_o || top_->m_axi_arid_o != ar_prev_.first ||
                           top_->m_axi_araddr_o != ar_prev_.second)) {
      error("AR dropped or changed before ready");
    }
    if (aw_prev_valid_ && (!top_->m_axi_awvalid_o || top_->m_axi_awid_o != aw_prev_.first ||
                           top_->m_axi_awaddr_o != aw_prev_.second)) {
      error("AW dropped or changed before ready");
    }
    if (w_prev_valid_) {
      bool same = top_->m_axi_wvalid_o && top_->m_axi_wlast_o == w_prev_last_;
      for (int i = 0; i < 4; i++) same = same && top_->m_axi_wdata_o[i] == w_prev_[i];
      if (!same) error("W dropped or changed before ready");
    }
    if (rsp_prev_valid_) {
      bool same = top_->fill_rsp_valid_o;
      for (int i = 0; i < 17; i++) same = same && top_->fill_rsp_o[i] == rsp_prev_[i];
      if (!same) error("fill response dropped or changed before ready");
    }

    // Write responses, one cycle after B
    int rsp_id = (top_->wb_rsp_o >> kWbRspId) & 7;
    bool rsp_err = (top_->wb_rsp_o >> kWbRspErr) & 1;
    bool rsp_dropped = (top_->wb_rsp_o >> kWbRspDropped) & 1;
    if (top_->wb_rsp_valid_o && !rsp_err && wbs_.count(rsp_id) && !aw_issued_.count(rsp_id)) {
      // A write dropped before its AW, answered with the dropped flag
      int id = rsp_id;
      if (!rsp_dropped) {
        snprintf(buf, sizeof buf, "write id %d dropped before its AW without the dropped flag", id);
        error(buf);
      }
      const Writeback& wb = wbs_[id];
      uint64_t addr = addr_of(wb.part, wb.row);
      if (!((drop_prev_ >> wb.part) & 1)) {
        snprintf(buf, sizeof buf, "write id %d of partition %d dropped without part_drop_i", id,
                 wb.part);
        error(buf);
      }
      latest_[addr] = mem_read(addr);
      for (auto& kv : fills_) {
        if (kv.second.held_by == id && kv.second.released_at == 0) kv.second.released_at = cycle_;
        // The row never took the data. A fill issued before an earlier
        // write of the row may still return what the row held before it.
        if (addr_of(kv.second.part, kv.second.row) == addr) {
          auto& allowed = kv.second.allowed;
          allowed.erase(std::remove(allowed.begin(), allowed.end(), wb.data), allowed.end());
          allowed.push_back(latest_[addr]);
        }
      }
      wbs_.erase(id);
      writes_dropped++;
      if (directed_stage_ == 4) directed_stage_ = 5;
      if (!pending_b_.empty()) {
        error("write response missing");
        pending_b_.clear();
      }
    } else if (top_->wb_rsp_valid_o) {
      int id = rsp_id;
      bool err = rsp_err;
      if (rsp_dropped) {
        snprintf(buf, sizeof buf, "write id %d answered on B carries the dropped flag", id);
        error(buf);
      }
      if (pending_b_.empty() || pending_b_.front().first != id || pending_b_.front().second != err) {
        snprintf(buf, sizeof buf, "write response id %d err %d unexpected", id, err);
        error(buf);
      } else {
        pending_b_.pop_front();
        for (auto& kv : fills_) {
          if (kv.second.held_by == id && kv.second.released_at == 0) kv.second.released_at = cycle_;
        }
        wbs_.erase(id);
        aw_issued_.erase(id);
        writes_done++;
        if (directed_stage_ == 4) directed_stage_ = 5;
      }
    } else if (!pending_b_.empty()) {
      error("write response missing");
      pending_b_.clear();
    }
    if (directed_stage_ == 5 && fills_.empty()) directed_stage_ = 0;

    // Bus errors, every partition of a cycle together, one cycle later. The
    // reported mask starts the error invalidates, as in wry_csr.
    int err_mask = top_->err_mask_o;
    if (err_mask != err_due_) {
      snprintf(buf, sizeof buf, "err_mask_o %x, expected %x", err_mask, err_due_);
      error(buf);
    }
    err_due_ = 0;
    err_rise_ = err_mask;
    for (int p = 0; p < kNumPart; p++) {
      if ((err_mask >> p) & 1) {
        release_at_[p] = std::max(release_at_[p], cycle_ + 1 + invalidate_cycles());
      }
    }

    uint32_t pmu = top_->pmu_o;
    if ((pmu >> kPmuRdRow) & 1) pmu_rd_++;
    if ((pmu >> kPmuWrRow) & 1) pmu_wr_++;
    if ((pmu >> kPmuBusError) & 1) pmu_err_++;
  }

  std::mt19937 rng_;
  Vwry_mdmem* top_;
  uint64_t base_[kNumPart];
  uint64_t cycle_ = 0;
  uint64_t assert_errors_ = 0;
  int errors_ = 0;

  std::map<uint64_t, RowData> mem_;
  std::map<uint64_t, RowData> latest_;
  std::map<uint64_t, bool> unknown_addr_;
  std::map<int, Fill> fills_;
  std::map<int, Writeback> wbs_;
  std::map<int, bool> pending_rsp_;
  std::deque<std::pair<int, bool>> pending_b_;
  std::vector<ReadTxn> reads_;
  std::vector<WriteTxn> writes_;
  std::deque<int> aw_order_;
  std::deque<std::pair<std::array<uint32_t, 4>, bool>> w_beats_;
  int err_due_ = 0;
  int err_drop_ = 0;
  int err_rise_ = 0;
  uint64_t fence_from_[kNumPart] = {kNever, kNever, kNever, kNever};
  uint64_t release_at_[kNumPart] = {};

  bool fill_offer_ = false;
  int fill_offer_id_ = 0;
  Writeback fill_offer_req_;
  bool wb_offer_ = false;
  int wb_offer_id_ = 0;
  Writeback wb_offer_req_;
  bool force_fill_ = false;

  int r_cur_ = -1;
  int r_resp_ = 0;
  int last_r_id_ = -1;
  int b_cur_ = -1;
  int b_resp_ = 0;

  bool ar_prev_valid_ = false;
  std::pair<uint64_t, uint64_t> ar_prev_;
  bool aw_prev_valid_ = false;
  std::pair<uint64_t, uint64_t> aw_prev_;
  bool w_prev_valid_ = false;
  std::array<uint32_t, 4> w_prev_{};
  bool w_prev_last_ = false;
  bool rsp_prev_valid_ = false;
  std::array<uint32_t, 17> rsp_prev_{};

  int rd_rows_ = 0;
  int wr_rows_ = 0;
  int bus_errors_ = 0;
  int pmu_rd_ = 0;
  int pmu_wr_ = 0;
  int pmu_err_ = 0;

  int64_t directed_key_ = 0;
  int directed_stage_ = 0;

  int drop_mask_ = 0;
  int drop_prev_ = 0;
  int drop_used_ = 0;
  std::set<int> aw_issued_;
};

struct Tally {
  int passed = 0;
  int failed = 0;
  void record(const std::string& name, bool ok) {
    printf("%-52s %s\n", name.c_str(), ok ? "pass" : "FAIL");
    (ok ? passed : failed)++;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::defaultContextp()->errorLimit(1 << 30);
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(a.substr(7)));
  }
  printf("wry_mdmem: seed %u\n", seed);

  Harness h(seed);
  Tally tally;
  h.reset(3);

  // A read of a row whose write is outstanding returns the written data
  {
    int e0 = h.errors();
    h.knobs.r_err_per_mille = 0;
    h.knobs.b_err_per_mille = 0;
    h.knobs.lat_min = 300;
    h.knobs.lat_max = 400;
    h.knobs.fill_pct = 0;
    h.knobs.wb_pct = 0;
    h.write_then_read(2, 74);
    for (int i = 0; i < 3000 && !h.directed_done(); i++) h.step(true);
    h.drain(2000);
    tally.record("read held behind a write of its row", h.errors() == e0 && h.directed_done() &&
                                                           h.held_reads >= 1);
  }

  // A write of a partition being invalidated is dropped and answered
  {
    int e0 = h.errors();
    int dropped0 = h.writes_dropped;
    h.knobs.aw_ready_pct = 100;
    h.set_drop(1 << 1);
    h.write_then_read(1, 90);
    for (int i = 0; i < 3000 && !h.directed_done(); i++) h.step(true);
    h.drain(2000);
    h.set_drop(0);
    tally.record("write of a dropped partition answered without AW",
                 h.errors() == e0 && h.directed_done() && h.writes_dropped == dropped0 + 1);
  }

  // An AW raised before the drop cannot be withdrawn and completes
  {
    int e0 = h.errors();
    int writes0 = h.writes_done;
    int shown0 = h.shown_then_fenced;
    h.knobs.aw_ready_pct = 0;
    h.write_then_read(3, 17);
    for (int i = 0; i < 30; i++) h.step(true);
    h.set_drop(1 << 3);
    h.knobs.aw_ready_pct = 100;
    for (int i = 0; i < 3000 && !h.directed_done(); i++) h.step(true);
    h.drain(2000);
    h.set_drop(0);
    tally.record("write with AW raised before the drop completes",
                 h.errors() == e0 && h.directed_done() && h.writes_done == writes0 + 1 &&
                     h.shown_then_fenced == shown0 + 1);
  }

  // A read of partition 0 and a write of partition 1 fail in one cycle, and
  // a write of partition 1 taken in the next cycle must not reach AW
  {
    int e0 = h.errors();
    int pairs0 = h.error_pairs;
    int dropped0 = h.writes_dropped;
    int pmu0 = h.pmu_errors();
    Knobs quiet;
    quiet.ar_ready_pct = 100;
    quiet.aw_ready_pct = 100;
    quiet.w_ready_pct = 100;
    quiet.r_valid_pct = 0;
    quiet.b_valid_pct = 0;
    quiet.rsp_ready_pct = 100;
    quiet.fill_pct = 0;
    quiet.wb_pct = 0;
    quiet.lat_min = 5;
    quiet.lat_max = 5;
    quiet.r_err_per_mille = 0;
    quiet.b_err_per_mille = 0;
    h.knobs = quiet;

    h.knobs.force_part = 1;
    h.knobs.wb_pct = 100;
    h.step(true);
    h.knobs = quiet;
    h.knobs.force_part = 0;
    h.knobs.fill_pct = 100;
    h.step(true);
    h.knobs = quiet;
    for (int i = 0; i < 40; i++) h.step(false);

    // Three good beats, then the last beat and the B, both SLVERR
    h.knobs.r_valid_pct = 100;
    for (int i = 0; i < 3; i++) h.step(false);
    h.knobs.b_valid_pct = 100;
    h.knobs.r_err_per_mille = 1000;
    h.knobs.b_err_per_mille = 1000;
    h.step(false);

    h.knobs = quiet;
    h.knobs.force_part = 1;
    h.knobs.wb_pct = 100;
    h.step(true);
    h.knobs = quiet;
    for (int i = 0; i < 20; i++) h.step(false);
    h.knobs.r_valid_pct = 100;
    h.knobs.b_valid_pct = 100;
    h.drain(2000);
    tally.record("errors of two partitions in one cycle fence both",
                 h.errors() == e0 && h.error_pairs == pairs0 + 1 &&
                     h.writes_dropped == dropped0 + 1 && h.aw_after_error == 0 &&
                     h.pmu_errors() == pmu0 + 2);
  }

  // Random traffic under several shapes
  struct Phase {
    const char* name;
    int cycles;
    Knobs knobs;
  };
  Knobs base;
  Knobs heavy = base;
  heavy.fill_pct = 90;
  heavy.wb_pct = 60;
  heavy.ar_ready_pct = 95;
  heavy.aw_ready_pct = 95;
  heavy.w_ready_pct = 95;
  heavy.r_valid_pct = 95;
  heavy.b_valid_pct = 95;
  heavy.rsp_ready_pct = 95;
  heavy.rows_per_part = 200;
  Knobs slow = base;
  slow.ar_ready_pct = 20;
  slow.aw_ready_pct = 20;
  slow.w_ready_pct = 20;
  slow.r_valid_pct = 20;
  slow.b_valid_pct = 20;
  slow.rsp_ready_pct = 20;
  Knobs hot = base;
  hot.rows_per_part = 2;
  hot.wb_pct = 40;
  hot.fill_pct = 60;
  hot.fill_on_b_pct = 30;
  Knobs crossing = hot;
  crossing.wb_over_fill = true;
  crossing.ar_ready_pct = 30;
  Knobs errors = base;
  errors.r_err_per_mille = 60;
  errors.b_err_per_mille = 120;
  Knobs dropping = hot;
  dropping.drop_flip_per_mille = 10;
  dropping.aw_ready_pct = 40;
  const Phase phases[] = {
      {"random traffic", 60000, base},
      {"saturated traffic", 40000, heavy},
      {"slow channels", 60000, slow},
      {"hot rows, reads behind writes", 60000, hot},
      {"writes over fills in flight", 60000, crossing},
      {"frequent SLVERR", 40000, errors},
      {"partitions dropped under traffic", 60000, dropping},
  };
  for (const Phase& ph : phases) {
    int e0 = h.errors();
    int fills0 = h.fills_done;
    int writes0 = h.writes_done;
    h.knobs = ph.knobs;
    for (int i = 0; i < ph.cycles; i++) h.step(true);
    h.set_drop(0);
    h.drain(20000);
    char name[128];
    snprintf(name, sizeof name, "%s (%d fills, %d writes)", ph.name, h.fills_done - fills0,
             h.writes_done - writes0);
    tally.record(name, h.errors() == e0 && h.fills_done > fills0 && h.writes_done > writes0);
  }
  printf("  max outstanding reads %d writes %d, held reads %d, interleaved beats %d\n", h.max_reads,
         h.max_writes, h.held_reads, h.interleaved);
  printf("  read errors %d write errors %d\n", h.read_errors, h.write_errors);
  printf("  writes dropped %d, AW raised before a drop %d\n", h.writes_dropped,
         h.shown_then_fenced);
  tally.record("outstanding reads reach 16 and writes reach 8",
               h.max_reads == 16 && h.max_writes == 8);
  tally.record("interleaved read beats and both error kinds seen",
               h.interleaved > 0 && h.read_errors > 0 && h.write_errors > 0);
  tally.record("random drops both before and after AW seen",
               h.writes_dropped > 1 && h.shown_then_fenced > 1);

  // Reset with traffic in flight, then a fill in the first cycle after it
  {
    int e0 = h.errors();
    int fills0 = h.fills_done;
    h.knobs = base;
    h.knobs.fill_pct = 80;
    h.knobs.wb_pct = 40;
    for (int round = 0; round < 5; round++) {
      for (int i = 0; i < 700; i++) h.step(true);
      h.reset(1 + round % 3);
      h.force_fill();
      h.step(true);
    }
    h.drain(20000);
    tally.record("reset in mid-traffic", h.errors() == e0 && h.fills_done > fills0);
  }

  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
