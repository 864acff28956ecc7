// Access attribute registers
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "axi_pins.h"
#include "yr_regs.h"

namespace yr {

enum AccessClass : unsigned { kClassOperand, kClassTable, kClassSave, kClassRing, kClassCpl, kClassUrgent, kAccessClasses };

inline const char* access_class_name(unsigned index) {
  static const char* const kNames[kAccessClasses] = {"OPERAND", "TABLE", "SAVE", "RING", "CPL", "URGENT"};
  return index < kAccessClasses ? kNames[index] : "?";
}

inline bool parse_access_class(const std::string& text, unsigned& index) {
  for (unsigned candidate = 0; candidate < kAccessClasses; ++candidate) {
    if (text == access_class_name(candidate)) {
      index = candidate;
      return true;
    }
  }
  return false;
}

// Follows ATTR_* writes on the register port, so that a burst can be judged by the edge its valid rose
class AttributeRegisters {
 public:
  AttributeRegisters() { reset(0); }

  void reset(uint64_t cycle) {
    static const uint32_t kReset[kAccessClasses] = {YR_ATTR_OPERAND_RESET, YR_ATTR_TABLE_RESET, YR_ATTR_SAVE_RESET,
                                                    YR_ATTR_RING_RESET,    YR_ATTR_CPL_RESET,   YR_ATTR_URGENT_RESET};
    for (unsigned index = 0; index < kAccessClasses; ++index) {
      history_[index].clear();
      history_[index].push_back(Change{cycle, cycle, kReset[index]});
    }
    addresses_.clear();
    data_.clear();
  }

  // Call once per edge with the register port pins of that edge
  void watch(const LiteOut& out, const LiteIn& in, uint64_t cycle) {
    if (out.awvalid && in.awready) addresses_.push_back(Pending{out.awaddr, cycle});
    if (out.wvalid && in.wready) data_.push_back(Data{out.wdata, out.wstrb});
    if (!(in.bvalid && out.bready)) return;
    if (addresses_.empty() || data_.empty()) {
      errors_.push_back("register port B response without its address and data");
      return;
    }
    Pending address = addresses_.front();
    Data data = data_.front();
    addresses_.pop_front();
    data_.pop_front();
    int index = register_index(address.address);
    if (index < 0 || in.bresp != YR_RESP_OKAY) return;
    if (data.strobe != 0xf) {
      errors_.push_back("write of ATTR register " + std::to_string(address.address) + " with strobes " +
                        std::to_string(data.strobe) + " answered OKAY");
      return;
    }
    history_[index].push_back(Change{address.cycle, cycle, data.value});
    ++writes_;
  }

  // Values a burst whose address valid rose at this edge may carry
  std::vector<uint32_t> candidates(unsigned index, uint64_t cycle) const {
    std::vector<uint32_t> values;
    uint32_t settled = history_[index].front().value;
    for (const Change& change : history_[index]) {
      if (change.response_cycle < cycle) settled = change.value;
    }
    values.push_back(settled);
    for (const Change& change : history_[index]) {
      if (change.address_cycle <= cycle && cycle <= change.response_cycle) values.push_back(change.value);
    }
    return values;
  }

  uint64_t writes() const { return writes_; }
  std::vector<std::string>& errors() { return errors_; }

  static int register_index(uint32_t address) {
    static const uint32_t kAddresses[kAccessClasses] = {YR_ATTR_OPERAND, YR_ATTR_TABLE, YR_ATTR_SAVE,
                                                        YR_ATTR_RING,    YR_ATTR_CPL,   YR_ATTR_URGENT};
    for (unsigned index = 0; index < kAccessClasses; ++index) {
      if (address == kAddresses[index]) return static_cast<int>(index);
    }
    return -1;
  }

 private:
  struct Change {
    uint64_t address_cycle;
    uint64_t response_cycle;
    uint32_t value;
  };
  struct Pending {
    uint32_t address;
    uint64_t cycle;
  };
  struct Data {
    uint32_t value;
    uint8_t strobe;
  };

  std::array<std::vector<Change>, kAccessClasses> history_;
  std::deque<Pending> addresses_;
  std::deque<Data> data_;
  std::vector<std::string> errors_;
  uint64_t writes_ = 0;
};

}  // namespace yr
