// AXI4-Lite register driver
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "axi_pins.h"
#include "memory.h"

namespace yr {

struct LiteRequest {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;
  // AxPROT, or -1 for privileged register accesses and plain doorbell writes
  int prot = -1;
  std::function<void(uint32_t data, uint8_t response)> done;
  // A write whose next request, a read, starts in the same cycle
  bool paired = false;
};

class LiteDriver {
 public:
  explicit LiteDriver(uint64_t seed) : random_(seed ^ 0x5bd1e995u) {}

  void write(uint32_t address, uint32_t data, std::function<void(uint32_t, uint8_t)> done = nullptr);
  void read(uint32_t address, std::function<void(uint32_t, uint8_t)> done);
  void push(LiteRequest request) { queue_.push_back(std::move(request)); }
  void push_pair(LiteRequest write, LiteRequest read);
  bool idle() const { return queue_.empty() && !active_; }
  void set_stall_percent(unsigned percent) { stall_percent_ = percent; }
  void set_doorbell_prot(int prot) { doorbell_prot_ = prot; }
  // Delay AWVALID and WVALID of each write by a random 0 to N cycles after it starts
  void set_write_delays(unsigned address, unsigned data) {
    address_delay_max_ = address;
    data_delay_max_ = data;
  }

  // Call once per rising edge with the engine's outputs sampled before it
  void step(const LiteIn& in, ResetPhase phase);
  const LiteOut& out() const { return out_; }
  void abandon();

  const std::vector<std::string>& violations() const { return violations_; }
  uint64_t transfers() const { return transfers_; }

 private:
  static constexpr uint8_t kProtPrivileged = 1;
  uint8_t protection(const LiteRequest& request) const;
  void start();

  std::mt19937_64 random_;
  std::deque<LiteRequest> queue_;
  LiteRequest current_;
  LiteRequest partner_;
  bool active_ = false;
  bool partner_active_ = false;
  bool partner_address_done_ = false;
  bool write_answered_ = false;
  bool address_done_ = false;
  bool data_done_ = false;
  unsigned stall_percent_ = 0;
  int doorbell_prot_ = -1;
  unsigned address_delay_max_ = 0;
  unsigned data_delay_max_ = 0;
  unsigned address_delay_ = 0;
  unsigned data_delay_ = 0;
  uint64_t start_cycle_ = 0;
  LiteOut out_;
  LiteIn last_in_;
  LiteOut last_out_;
  bool last_valid_ = false;
  uint64_t cycle_ = 0;
  uint64_t transfers_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace yr
