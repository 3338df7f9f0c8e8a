// =============================================================================
// tb_axi.h : AXI4 subordinate memory model with protocol checks
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_util.h"

// Manager outputs, sampled before the edge
struct AxiPins {
  bool     arvalid = false;
  unsigned arid    = 0;
  uint64_t araddr  = 0;
  unsigned arlen   = 0;
  unsigned arsize  = 0;
  unsigned arburst = 0;
  unsigned arcache = 0;
  unsigned arprot  = 0;
  bool     awvalid = false;
  unsigned awid    = 0;
  uint64_t awaddr  = 0;
  unsigned awlen   = 0;
  unsigned awsize  = 0;
  unsigned awburst = 0;
  unsigned awcache = 0;
  unsigned awprot  = 0;
  bool     wvalid  = false;
  std::array<uint32_t, 4> wdata{};
  unsigned wstrb   = 0;
  bool     wlast   = false;
  bool     bready  = false;
  bool     rready  = false;
};

// Subordinate outputs, driven for the next cycle
struct AxiDrive {
  bool     arready = false;
  bool     awready = false;
  bool     wready  = false;
  bool     rvalid  = false;
  unsigned rid     = 0;
  std::array<uint32_t, 4> rdata{};
  unsigned rresp   = 0;
  bool     rlast   = false;
  bool     bvalid  = false;
  unsigned bid     = 0;
  unsigned bresp   = 0;
};

struct AxiConfig {
  unsigned latency_min = 40;
  unsigned latency_max = 400;
  double   ready       = 0.7;  // AR, AW and W ready probability
  double   valid       = 0.8;  // R and B presentation probability
  long     error_read  = -1;   // 1-based read to answer with SLVERR
  long     error_write = -1;   // 1-based write to answer with SLVERR
  double   error_rate  = 0.0;
};

struct AxiStats {
  uint64_t handshakes    = 0;  // on any channel
  uint64_t reads         = 0;
  uint64_t writes        = 0;
  uint64_t errors        = 0;
  uint64_t responses     = 0;  // B handshakes
  unsigned max_reads     = 0;
  unsigned max_writes    = 0;
  uint64_t interleaved   = 0;  // R beats that switched ID mid-burst
  uint64_t overlap_reads = 0;  // reads accepted while a write was in flight
  uint64_t reads_after_write = 0;  // reads of a row written before, checked by issue order
  uint64_t stale_reads   = 0;  // of those, returning a row older than a write issued before
  uint64_t fenced_writes = 0;  // AW raised into a fenced region
  uint64_t late_fenced   = 0;  // AW raised before its region was fenced, accepted after
};

class AxiMem {
public:
  struct Region {
    bool     valid = false;
    uint64_t base  = 0;
    unsigned size  = 0;  // log2 rows
  };

  void configure(const AxiConfig& config, uint64_t seed);
  void set_region(unsigned part, uint64_t base, unsigned size);

  // Handshakes at an edge, then the drive for the following cycle
  void edge(const AxiPins& pins, uint64_t now);
  void drive(uint64_t now);
  const AxiDrive& out() const { return out_; }

  // Reset with the block: outstanding transactions are abandoned, and a
  // write whose beats have all arrived is still applied
  void reset();

  // No write into a partition's region may be raised on AW from an edge on,
  // until the fence is lifted
  void fence_writes(unsigned part, uint64_t from_edge);
  void lift_fence(unsigned part) { fence_from_[part & 3] = kNoFence; }

  // First read that returned a row older than a write issued before it
  const std::string& stale_read() const { return stale_read_; }
  const std::string& fence_error() const { return fence_error_; }

  // Rows
  RowBytes read_row(uint64_t address) const;
  const std::unordered_map<uint64_t, RowBytes>& rows() const { return memory_; }
  int part_of(uint64_t address) const;
  uint64_t row_index(unsigned part, uint64_t address) const;

  // A write with its address in and beats missing
  bool write_partial(uint64_t* address) const {
    for (const Write& write : writes_) {
      if (write.have_address && write.beats.size() < 4) {
        *address = write.address;
        return true;
      }
    }
    return false;
  }

  bool idle() const { return reads_.empty() && writes_.empty() && beats_.empty(); }
  unsigned reads_outstanding() const { return unsigned(reads_.size()); }
  unsigned writes_outstanding() const { return unsigned(writes_.size()); }
  const AxiStats& stats() const { return stats_; }
  const std::string& error() const { return error_; }

  // Observers: read issued, write complete (applied unless answered with an
  // error), error response
  std::function<void(uint64_t address, uint64_t now)>                                  on_read;
  std::function<void(uint64_t address, const RowBytes&, bool applied, uint64_t now)>  on_write;
  std::function<void(uint64_t address, bool write, uint64_t now)>                      on_error;

private:
  struct Read {
    unsigned id;
    uint64_t address;
    uint64_t due;
    unsigned beat = 0;
    bool     error;
    RowBytes data;
    uint64_t version;   // write whose data the read returns
    uint64_t required;  // last write of the row issued before the read
  };
  struct Write {
    unsigned id;
    uint64_t address;
    uint64_t version = 0;
    bool     have_address = false;
    std::vector<std::array<uint32_t, 4>> beats;
    bool     complete = false;
    uint64_t due      = 0;
    bool     error    = false;
  };

  void violation(const std::string& text);
  void check_address(const char* channel, uint64_t address, unsigned len, unsigned size,
                     unsigned burst, unsigned cache, unsigned prot);
  void take_beat(const std::array<uint32_t, 4>& data, bool last, uint64_t now);
  void finish_write(Write& write, uint64_t now);
  void apply_write(const Write& write);
  RowBytes beats_to_row(const Write& write) const;

  static constexpr uint64_t kNoFence = ~0ull;

  AxiConfig                              config_;
  Rng                                    rng_;
  std::array<Region, 4>                  regions_{};
  std::unordered_map<uint64_t, RowBytes> memory_;
  std::deque<Read>                       reads_;
  std::deque<Write>                      writes_;   // in AW order
  std::deque<std::pair<std::array<uint32_t, 4>, bool>> beats_;  // W ahead of AW
  int                                    r_current_ = -1;
  int                                    b_current_ = -1;
  unsigned                               r_last_id_ = 99;
  bool                                   r_mid_burst_ = false;
  AxiPins                                last_pins_;
  AxiDrive                               last_ready_;
  AxiDrive                               out_;
  AxiStats                               stats_;
  std::string                            error_;

  // Write order per row: versions issued on AW and held in the memory
  std::unordered_map<uint64_t, uint64_t> issued_version_;
  std::unordered_map<uint64_t, uint64_t> held_version_;
  std::array<uint64_t, 4>                fence_from_{{kNoFence, kNoFence, kNoFence, kNoFence}};
  uint64_t                               aw_raised_ = 0;
  bool                                   aw_waiting_ = false;
  std::string                            stale_read_;
  std::string                            fence_error_;
};
