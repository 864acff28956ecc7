// Service share and start latency measurement
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "command_file.h"
#include "descriptor.h"

namespace yr {

// One reading of every measured tenant's ARRAY_CYCLES, widened past the 32-bit wrap
struct ServiceSample {
  uint64_t start = 0;
  std::array<uint64_t, kTenants> cycle{};
  std::array<uint64_t, kTenants> value{};
};

enum class ShareCheck { kBoth, kUpper, kReport };

struct ShareSettings {
  std::vector<unsigned> tenants;
  std::array<uint32_t, kTenants> weight{};
  std::array<ShareCheck, kTenants> check{};
  std::array<double, kTenants> cost_per_cycle{};
  uint64_t interval = 10000;
  uint64_t window = 200000;
  double target = 0.05;
};

struct ShareResult {
  unsigned windows = 0;
  double worst_relative = 0.0;
  double worst_points = 0.0;
  unsigned worst_tenant = 0;
  uint64_t worst_window = 0;
  double worst_share = 0.0;
  double worst_weight_share = 0.0;
  std::vector<std::string> starved;
  double busy_share = 0.0;
  double lowest_busy_share = 1.0;
  std::array<double, kTenants> low_share{};
  std::array<double, kTenants> high_share{};
  std::string error;
};

// Shares of array-busy cycles over every window that the samples span
ShareResult evaluate_shares(const ShareSettings& settings, const std::vector<ServiceSample>& samples);

// One newly backlogged tenant's start, polled through its ARRAY_CYCLES
struct StartMeasure {
  unsigned tenant = 0;
  uint64_t serial = 0;
  uint64_t max_cycles = 0;
  uint32_t base = 0;
  uint64_t start = 0;
  uint64_t last_poll = 0;
  uint64_t poll_gap = 0;
  unsigned polls = 0;
  bool based = false;
  bool poll_pending = false;
  bool job_over = false;
  bool done = false;
};

// State of the scheduler measurements, triggers and repeated jobs in the testbench
struct SchedState {
  // Share measurement
  bool sharing = false;
  bool stopping = false;
  ShareSettings share;
  uint64_t next_round = 0;
  unsigned round_reads = 0;
  ServiceSample round;
  std::array<uint32_t, kTenants> raw{};
  std::array<uint64_t, kTenants> wide{};
  std::array<bool, kTenants> seen{};
  std::vector<ServiceSample> samples;

  // Start latency of the next TREE, and of every TREE measured so far
  bool latency_next = false;
  uint64_t latency_max = 0;
  std::vector<StartMeasure> starts;

  // Traffic trigger
  bool trigger_armed = false;
  bool trigger_hit = false;
  bool trigger_read = true;
  std::vector<std::pair<uint64_t, uint64_t>> trigger_ranges;
  std::vector<bool> trigger_seen;
  uint64_t trigger_cycle = 0;

  // Repeated TREE and ACCEPT pairs
  bool looping = false;
  std::deque<Line> queued;
  std::map<uint64_t, Line> loop_accepts;
  Line last_tree;
  uint64_t loop_pairs = 0;

  // Outputs of repeated jobs, compared bit for bit
  bool compare_repeats = false;
  std::map<uint64_t, std::vector<uint8_t>> outputs;
  uint64_t repeats_compared = 0;

  // Save-area beats written by each tenant's current job
  std::array<std::set<uint64_t>, kTenants> saved{};
  uint64_t save_reads = 0;
  uint64_t save_writes = 0;

  // SPILL_COUNT and FILL_COUNT at the last mark
  bool counters_marked = false;
  uint32_t spill_mark = 0;
  uint32_t fill_mark = 0;
};

}  // namespace yr
