// Device memory model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_pins.h"

namespace yr {

constexpr uint64_t kAddressMask = (uint64_t{1} << 40) - 1;
constexpr unsigned kMaxBurstBeats = 64;
constexpr unsigned kReadIds = 16;
constexpr unsigned kWriteIds = 8;

// Bytes never written read back as a hash of their address, so a stray read is visible
class SparseMemory {
 public:
  void read(uint64_t address, uint8_t* data, size_t size) const;
  void write(uint64_t address, const uint8_t* data, size_t size);
  void write_masked(uint64_t address, const uint8_t* data, uint32_t strobe, unsigned lanes);
  void fill(uint64_t address, uint8_t value, size_t size);
  uint64_t read64(uint64_t address) const;
  uint32_t read32(uint64_t address) const;
  uint16_t read16(uint64_t address) const;
  void write64(uint64_t address, uint64_t value);
  void write32(uint64_t address, uint32_t value);
  bool touched(uint64_t address) const;
  static uint8_t background(uint64_t address);

 private:
  static constexpr uint64_t kPageBytes = 4096;
  using Page = std::vector<uint8_t>;
  Page& page(uint64_t number);
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

struct MemorySettings {
  unsigned read_latency_min = 1;
  unsigned read_latency_max = 1;
  unsigned write_latency_min = 1;
  unsigned write_latency_max = 1;
  unsigned r_stall_percent = 0;
  unsigned ar_stall_percent = 0;
  unsigned aw_stall_percent = 0;
  unsigned w_stall_percent = 0;
  bool interleave = true;
  // Without interleaving, start the due burst that became due first rather than the oldest
  bool read_ready_order = false;
  bool reorder_b = true;
  // Hold AWREADY until the burst's first W beat is taken, or WREADY until its address is taken
  bool aw_waits_for_data = false;
  bool w_waits_for_address = false;
};

// An error fires on every burst overlapping [low, high), or, with count N, on the Nth such burst
struct ErrorRule {
  bool on_read = true;
  bool on_write = true;
  uint64_t low = 0;
  uint64_t high = kAddressMask + 1;
  unsigned count = 0;
  unsigned seen = 0;
  uint8_t response = kRespSlvErr;
  bool spent = false;
  // Read bursts: the beat that carries the error (kEveryBeat, kFirstBeat or kMiddleBeat)
  int beat = -1;
};

// The data of a read burst or the B response of a write burst overlapping [low, high) waits for a
// release, on the Nth such burst only (the first by default)
struct HoldRule {
  bool on_read = false;
  uint64_t low = 0;
  uint64_t high = 0;
  unsigned count = 1;
  unsigned seen = 0;
  bool spent = false;
};

constexpr int kEveryBeat = -1;
constexpr int kFirstBeat = 0;
constexpr int kMiddleBeat = -2;

// AxPROT, AxCACHE and AxQOS of a burst, and the edge at which its address valid was first seen
struct AccessAttributes {
  uint8_t prot = 0;
  uint8_t cache = 0;
  uint8_t qos = 0;
  uint64_t valid_cycle = 0;
};

enum class ResetPhase { kAsserted, kSynchronizing, kRunning };

struct ReadEvent {
  uint64_t cycle;
  uint8_t id;
  uint64_t address;
  unsigned beats;
  uint8_t response;
  uint64_t ready_cycle;
  AccessAttributes attributes;
};

struct WriteEvent {
  uint64_t cycle;
  uint8_t id;
  uint64_t address;
  unsigned beats;
  uint8_t response;
  std::vector<Beat> data;
  std::vector<uint32_t> strobe;
  AccessAttributes attributes;
};

class AxiMemory {
 public:
  AxiMemory(SparseMemory& memory, uint64_t seed);

  void set_settings(const MemorySettings& settings) { settings_ = settings; }
  const MemorySettings& settings() const { return settings_; }
  void add_error(const ErrorRule& rule) { errors_.push_back(rule); }
  void clear_errors() { errors_.clear(); }
  void add_hold(const HoldRule& rule) { holds_.push_back(rule); }
  // Let the held bursts overlapping the range go after a fresh latency, and drop the rules that
  // have not fired there; returns the number of bursts let go
  unsigned release_holds(uint64_t low, uint64_t high);
  unsigned held_bursts() const;

  // Call once per rising edge with the outputs sampled before it
  void step(const ManagerOut& out, ResetPhase phase, uint64_t cycles_running);
  const ManagerIn& in() const { return in_; }

  std::function<void(const ReadEvent&)> on_read;
  std::function<void(const WriteEvent&)> on_write;
  std::function<void(const WriteEvent&)> on_write_data;

  const std::vector<std::string>& violations() const { return violations_; }
  unsigned outstanding_reads() const { return static_cast<unsigned>(reads_.size()); }
  unsigned outstanding_writes() const;
  uint64_t read_beats() const { return read_beats_; }
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t errors_injected() const { return errors_injected_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t cycle() const { return cycle_; }

 private:
  struct ReadBurst {
    uint8_t id;
    uint64_t address;
    unsigned beats;
    unsigned next = 0;
    uint64_t ready_cycle;
    uint8_t response;
    std::vector<Beat> data;
    int error_beat = kEveryBeat;
    AccessAttributes attributes;
    bool held = false;
  };
  struct WriteBurst {
    uint8_t id;
    uint64_t address;
    unsigned beats;
    uint8_t response;
    std::vector<Beat> data;
    std::vector<uint32_t> strobe;
    uint64_t ready_cycle = 0;
    bool data_done = false;
    AccessAttributes attributes;
    bool held = false;
  };
  struct WriteBeat {
    Beat data;
    uint32_t strobe;
    bool last;
  };

  void reset();
  void violation(const std::string& text);
  void check_stable(const ManagerOut& out);
  bool check_burst(const char* channel, uint8_t id, uint64_t address, uint8_t length,
                   uint8_t size, uint8_t burst);
  uint8_t error_response(bool read, uint64_t address, unsigned beats, int* beat = nullptr);
  unsigned latency(unsigned low, unsigned high);
  bool hold_match(bool read, uint64_t address, unsigned beats);
  bool chance(unsigned percent);
  void accept_read(const ManagerOut& out);
  void accept_write_address(const ManagerOut& out);
  void accept_write_data(const WriteBeat& beat);
  void pair_write_data();
  void finish_write(WriteBurst& burst);
  void plan_read_data();
  void plan_write_response();
  static uint64_t beat_address(uint64_t address, unsigned beat);

  SparseMemory& memory_;
  MemorySettings settings_;
  std::vector<ErrorRule> errors_;
  std::vector<HoldRule> holds_;
  std::mt19937_64 random_;
  ManagerIn in_;
  ManagerOut last_out_;
  ManagerIn last_in_;
  bool last_valid_ = false;
  uint64_t cycle_ = 0;
  uint64_t read_valid_cycle_ = 0;
  uint64_t write_valid_cycle_ = 0;

  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> write_addresses_;
  std::deque<WriteBeat> early_beats_;
  std::deque<WriteBurst> write_responses_;
  int current_read_ = -1;
  int current_write_ = -1;
  bool read_id_busy_[kReadIds] = {};
  bool write_id_busy_[kWriteIds] = {};

  std::vector<std::string> violations_;
  uint64_t read_beats_ = 0;
  uint64_t read_bursts_ = 0;
  uint64_t write_bursts_ = 0;
  uint64_t errors_injected_ = 0;
  uint64_t error_responses_ = 0;
};

}  // namespace yr
