// =============================================================================
// tb_meter.h : request path load figures per traffic segment
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <vector>

// Port values of one cycle
struct MeterCycle {
  bool     event       = false;
  uint32_t req         = 0;  // obs_req_o
  uint32_t mdc         = 0;  // obs_mdc_o
  bool     acc_valid   = false;
  uint64_t acc         = 0;
  bool     merge_valid = false;
  uint64_t merge       = 0;
};

class Meter {
public:
  void sample(const MeterCycle& cycle);
  void print() const;

  // Ends the segment at a drain of the test
  void split();

  static constexpr unsigned kQueueLevels = 9;

private:
  struct Segment {
    uint64_t first = 0;
    uint64_t last_event = 0;
    uint64_t cycles = 0;
    uint64_t events = 0;
    uint64_t accesses = 0;
    uint64_t shed_predict = 0;
    uint64_t shed_train = 0;
    uint64_t shed_batch = 0;
    uint64_t merge_hit = 0;
    uint64_t merge_miss = 0;
    uint64_t false_member_miss = 0;
    uint64_t false_member_hit = 0;
    std::array<uint64_t, 3> mshr_cycles{};
    std::array<uint64_t, 3> admit_wait{};
    std::array<uint64_t, 4> hold{};
    std::array<uint64_t, kQueueLevels> level{};
    uint64_t bursts = 0;
    uint64_t burst_peak_sum = 0;
    unsigned burst_peak_max = 0;
    std::array<uint64_t, kQueueLevels> burst_peaks{};
  };

  void close_burst(Segment& segment);

  std::vector<Segment> segments_;
  uint64_t cycle_ = 0;
  bool     open_ = false;
  bool     in_burst_ = false;
  unsigned burst_peak_ = 0;
};
