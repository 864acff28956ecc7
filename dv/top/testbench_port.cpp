// Register port under traffic
#include <algorithm>
#include <map>
#include <sstream>

#include "testbench.h"
#include "yr_regs.h"

namespace yr {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

// The event counters, one entry per counter, in the order of their reads
struct CounterRead {
  const char* name;
  uint32_t address;
};

constexpr CounterRead kCounters[] = {
    {"CMD_COUNT", YR_CMD_COUNT},
    {"ERROR_COUNT", YR_ERROR_COUNT},
    {"AXI_ERROR_COUNT", YR_AXI_ERROR_COUNT},
};

}  // namespace

struct PortState {
  // Cycles of the B responses of completion entries, all and those with a status other than OK
  std::vector<uint64_t> written;
  std::vector<uint64_t> failed;
  uint32_t last[3] = {};
  // Commands written to a ring whose doorbell is held, per tenant
  std::map<unsigned, std::vector<std::weak_ptr<void>>> held;
};

// Count completion entries as their write responses are issued, for the counter bounds
void Testbench::port_attach() {
  port_ = std::make_shared<PortState>();
  auto previous = axi_->on_write;
  axi_->on_write = [this, previous](const WriteEvent& event) {
    if (previous) previous(event);
    if (event.response != kRespOkay) return;
    uint64_t bytes = uint64_t{kBeatBytes} * event.beats - event.address % kBeatBytes;
    for (const TenantSetup& ring : setup_.tenant) {
      uint64_t ring_bytes = uint64_t{kCompletionBytes} * ring.cq_size;
      if (event.address < ring.cq_base || event.address + bytes > ring.cq_base + ring_bytes) continue;
      for (unsigned beat = 0; beat < event.data.size(); ++beat) {
        for (unsigned half = 0; half < 2; ++half) {
          if ((event.strobe[beat] >> (16 * half) & 0xffffu) == 0) continue;
          Completion entry = Completion::decode(event.data[beat].data() + 16 * half);
          port_->written.push_back(cycle_);
          if (entry.status != kOk) port_->failed.push_back(cycle_);
        }
      }
      return;
    }
  };
}

bool Testbench::port_directive(const Line& line) {
  if (line.keyword != "port") return false;
  if (line.words.empty()) {
    throw ParseError(line.where() + ": port read, write, pair, counters, busy, doorbell, hold, release or ring");
  }
  const std::string& action = line.words[0];

  if (action == "counters") {
    // Counters start at the reset before the first command, and a later reset would clear them
    if (resets_ > 1) throw ParseError(line.where() + ": port counters works only before any reset directive");
    uint64_t pushed = cycle_;
    uint64_t low_events[2];
    for (unsigned kind = 0; kind < 2; ++kind) {
      const std::vector<uint64_t>& events = kind == 0 ? port_->written : port_->failed;
      // An event counts for a read whose AR handshake is at least one edge after the B
      // handshake. The B handshake follows the issue by one edge and the AR the push by one.
      low_events[kind] = static_cast<uint64_t>(
          std::upper_bound(events.begin(), events.end(), pushed >= 3 ? pushed - 3 : 0) - events.begin());
      if (pushed < 3) low_events[kind] = 0;
    }
    uint64_t low_axi = axi_->error_responses() - error_responses_at_reset_;
    auto done = std::make_shared<unsigned>(0);
    for (unsigned index = 0; index < 3; ++index) {
      uint32_t low = index < 2 ? static_cast<uint32_t>(low_events[index]) : static_cast<uint32_t>(low_axi);
      low = std::max(low, port_->last[index]);
      ++checks_pending_;
      lite_->read(kCounters[index].address, [this, index, low, done](uint32_t data, uint8_t response) {
        --checks_pending_;
        ++*done;
        // A read burst may be counted at its failing beat, before its last
        uint32_t high = index == 0   ? static_cast<uint32_t>(port_->written.size())
                        : index == 1 ? static_cast<uint32_t>(port_->failed.size())
                                     : static_cast<uint32_t>(axi_->errors_injected());
        const char* name = kCounters[index].name;
        if (response != YR_RESP_OKAY) {
          fail(std::string(name) + " read under traffic refused");
        } else if (data < low || data > high) {
          fail(std::string(name) + " reads " + std::to_string(data) + " under traffic, expected " +
               std::to_string(low) + " to " + std::to_string(high));
        } else {
          note(std::string(name) + " reads " + std::to_string(data) + " under traffic (" + std::to_string(low) +
               " to " + std::to_string(high) + ")");
          port_->last[index] = data;
        }
      });
    }
    return true;
  }

  if (action == "busy") {
    // A command whose descriptor was fetched and whose completion has not been written keeps
    // the engine from being idle
    uint64_t pushed = cycle_;
    ++checks_pending_;
    lite_->read(YR_STATUS, [this, pushed](uint32_t data, uint8_t response) {
      --checks_pending_;
      bool running = false;
      for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
        for (const auto& entry : rings_[tenant].in_flight) {
          const Command& command = *entry.second;
          if (command.descriptor_beat_cycle == 0 || command.descriptor_beat_cycle >= pushed || command.done_cycle != 0) {
            continue;
          }
          // An entry already seen in memory but not yet scored counts as written
          bool arrived = false;
          for (const Arrival& arrival : arrivals_) {
            arrived |= arrival.tenant == tenant && arrival.entry.index == command.slot;
          }
          running |= !arrived;
        }
      }
      if (response != YR_RESP_OKAY) {
        fail("STATUS read under traffic refused");
      } else if (!running) {
        fail("STATUS read under traffic: no fetched command was running, so the case cannot check IDLE");
      } else if (data & YR_STATUS_IDLE) {
        fail("STATUS.IDLE reads 1 while a fetched command has no completion");
      } else {
        note("STATUS reads " + hex(data) + " with commands running");
      }
    });
    return true;
  }

  if (action == "doorbell") {
    // Ring the doorbell again with the tail it already holds, which must add no command
    unsigned tenant = static_cast<unsigned>(line.get("ten"));
    if (tenant >= kTenants) throw ParseError(line.where() + ": tenant out of range");
    uint32_t tail = rings_[tenant].sq_tail;
    lite_->write(doorbell_register(tenant, YR_DB_SQ_TAIL), tail, [this, tenant, tail](uint32_t, uint8_t response) {
      if (response != YR_RESP_OKAY) {
        fail("repeated doorbell " + std::to_string(tail) + " of tenant " + std::to_string(tenant) + " refused");
      } else {
        note("tenant " + std::to_string(tenant) + " doorbell rung again with tail " + std::to_string(tail));
      }
    });
    return true;
  }

  if (action == "hold") {
    // Write descriptors without ringing the doorbell, as a driver that batches them does
    unsigned tenant = static_cast<unsigned>(line.get("ten"));
    if (tenant >= kTenants) throw ParseError(line.where() + ": tenant out of range");
    port_->held[tenant];
    note("tenant " + std::to_string(tenant) + " holds its doorbell");
    return true;
  }

  if (action == "release") {
    // Ring once with the tail of every descriptor written while held
    unsigned tenant = static_cast<unsigned>(line.get("ten"));
    auto found = port_->held.find(tenant);
    if (found == port_->held.end()) throw ParseError(line.where() + ": the doorbell of this tenant is not held");
    std::vector<std::weak_ptr<void>> commands = std::move(found->second);
    port_->held.erase(found);
    uint32_t tail = rings_[tenant].sq_tail;
    note("tenant " + std::to_string(tenant) + " rings its doorbell once with tail " + std::to_string(tail) + " for " +
         std::to_string(commands.size()) + " commands");
    lite_->write(doorbell_register(tenant, YR_DB_SQ_TAIL), tail, [this, commands](uint32_t, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("doorbell write refused");
      for (const auto& weak : commands) {
        if (auto held = weak.lock()) {
          Command& command = *std::static_pointer_cast<Command>(held);
          command.doorbell_cycle = cycle_;
          command.beats_at_doorbell = axi_->read_beats();
        }
      }
    });
    return true;
  }

  if (action == "ring") {
    port_ring(line);
    return true;
  }

  if (action == "pair") {
    port_pair(line);
    return true;
  }

  if (action != "read" && action != "write") {
    throw ParseError(line.where() + ": port read, write, pair, counters, busy, doorbell, hold, release or ring");
  }

  // Raw access by address or by name, with strobes and protection of the case's choice
  uint32_t address;
  unsigned tenant = static_cast<unsigned>(line.get("ten", 0));
  if (line.has("addr")) {
    address = static_cast<uint32_t>(line.get("addr"));
  } else if (line.words.size() < 2 || !register_address(line.words[1], tenant, address)) {
    throw ParseError(line.where() + ": port " + action + " needs addr= or a register name");
  }
  if (address > 0x1ffffu) throw ParseError(line.where() + ": the register port decodes 17 address bits");
  std::string what = (line.has("addr") ? std::string() : line.words[1] + " at ") + hex(address);
  uint8_t expected_response = YR_RESP_OKAY;
  if (line.has("resp")) {
    if (line.text("resp") != "slverr" && line.text("resp") != "okay") throw ParseError(line.where() + ": resp=okay|slverr");
    expected_response = line.text("resp") == "slverr" ? YR_RESP_SLVERR : YR_RESP_OKAY;
  }
  LiteRequest request;
  request.address = address;
  request.prot = line.has("prot") ? static_cast<int>(line.get("prot")) : (address < YR_DOORBELL_BASE ? 1 : 0);
  auto done = std::make_shared<bool>(false);
  if (action == "write") {
    request.write = true;
    request.data = static_cast<uint32_t>(line.get("value"));
    request.strobe = static_cast<uint8_t>(line.get("strobe", 0xf));
    what += " (data " + hex(request.data) + " strobe " + hex(request.strobe) + ")";
    request.done = [this, done, what, expected_response](uint32_t, uint8_t response) {
      if (response != expected_response) {
        fail("write of " + what + " answered " + std::to_string(response) + ", expected " +
             std::to_string(expected_response));
      } else {
        note("write of " + what + " answered " + std::to_string(response) + " as expected");
      }
      *done = true;
    };
  } else {
    bool check = line.has("expect");
    uint32_t expected = check ? static_cast<uint32_t>(line.get("expect")) : 0;
    uint32_t mask = static_cast<uint32_t>(line.get("mask", 0xffffffffu));
    request.done = [this, done, what, check, expected, mask, expected_response](uint32_t data, uint8_t response) {
      if (response != expected_response) {
        fail("read of " + what + " answered " + std::to_string(response) + ", expected " +
             std::to_string(expected_response));
      }
      if (check && (data & mask) != (expected & mask)) {
        fail("read of " + what + " returns " + hex(data) + ", expected " + hex(expected) + " under mask " + hex(mask));
      } else {
        note("read of " + what + " returns " + hex(data));
      }
      *done = true;
    };
  }
  lite_->push(std::move(request));
  wait_reason_ = "register access";
  wait_until_ = [done]() { return *done; };
  return true;
}

// A write and a read presented in the same cycle. A read of the written register may return the
// old or the new value, so the case lists every value it accepts.
void Testbench::port_pair(const Line& line) {
  unsigned tenant = static_cast<unsigned>(line.get("ten", 0));
  auto address_of = [&](const std::string& name_key, const std::string& address_key) {
    uint32_t address;
    if (line.has(address_key)) {
      address = static_cast<uint32_t>(line.get(address_key));
    } else if (!line.has(name_key) || !register_address(line.text(name_key), tenant, address)) {
      throw ParseError(line.where() + ": port pair needs " + name_key + "=NAME or " + address_key + "=A");
    }
    if (address > 0x1ffffu) throw ParseError(line.where() + ": the register port decodes 17 address bits");
    return address;
  };
  auto response_of = [&](const std::string& key) {
    if (!line.has(key)) return static_cast<uint8_t>(YR_RESP_OKAY);
    if (line.text(key) != "slverr" && line.text(key) != "okay") throw ParseError(line.where() + ": " + key + "=okay|slverr");
    return static_cast<uint8_t>(line.text(key) == "slverr" ? YR_RESP_SLVERR : YR_RESP_OKAY);
  };
  uint32_t write_address = address_of("write", "waddr");
  uint32_t read_address = address_of("read", "raddr");
  uint8_t write_response = response_of("wresp");
  uint8_t read_response = response_of("rresp");
  std::vector<uint32_t> accepted;
  if (line.has("expect")) {
    for (int64_t value : parse_list(line.text("expect"))) accepted.push_back(static_cast<uint32_t>(value));
  }
  uint32_t value = static_cast<uint32_t>(line.get("value"));
  std::string what = hex(write_address) + " and a read of " + hex(read_address);
  auto left = std::make_shared<unsigned>(2);

  LiteRequest write;
  write.address = write_address;
  write.data = value;
  write.prot = write_address < YR_DOORBELL_BASE ? 1 : 0;
  write.done = [this, left, what, value, write_response](uint32_t, uint8_t response) {
    --*left;
    if (response != write_response) {
      fail("paired write of " + hex(value) + " to " + what + ": write answered " + std::to_string(response) +
           ", expected " + std::to_string(write_response));
    }
  };
  LiteRequest read;
  read.address = read_address;
  read.prot = read_address < YR_DOORBELL_BASE ? 1 : 0;
  read.done = [this, left, what, accepted, read_response](uint32_t data, uint8_t response) {
    --*left;
    bool known = accepted.empty() || std::find(accepted.begin(), accepted.end(), data) != accepted.end();
    if (response != read_response) {
      fail("paired write to " + what + ": read answered " + std::to_string(response) + ", expected " +
           std::to_string(read_response));
    } else if (!known) {
      fail("paired write to " + what + ": read returns " + hex(data) + ", not one of the values allowed");
    } else {
      note("paired write to " + what + ": read returns " + hex(data));
    }
  };
  lite_->push_pair(std::move(write), std::move(read));
  wait_reason_ = "paired register access";
  wait_until_ = [left]() { return *left == 0; };
}

bool Testbench::port_holds_doorbell(unsigned tenant, const std::shared_ptr<Command>& command) {
  auto found = port_->held.find(tenant);
  if (found == port_->held.end()) return false;
  found->second.push_back(std::static_pointer_cast<void>(command));
  return true;
}

// Disable a quiet ring, give it new sizes, check the four indices and enable it again
void Testbench::port_ring(const Line& line) {
  unsigned tenant = static_cast<unsigned>(line.get("ten"));
  if (tenant >= kTenants) throw ParseError(line.where() + ": tenant out of range");
  Ring& ring = rings_[tenant];
  if (!ring.in_flight.empty() || ring.cq_seen != ring.cq_head) {
    throw ParseError(line.where() + ": the ring must be quiet, put wait ten=" + std::to_string(tenant) + " before");
  }
  TenantSetup& layout = setup_.tenant[tenant];
  uint32_t sq_size = static_cast<uint32_t>(line.get("sq", layout.sq_size));
  uint32_t cq_size = static_cast<uint32_t>(line.get("cq", layout.cq_size));
  bool sq_new = sq_size != layout.sq_size;
  bool cq_new = cq_size != layout.cq_size;
  uint32_t sq_index = sq_new ? 0 : ring.sq_tail;
  uint32_t cq_index = cq_new ? 0 : ring.cq_head;
  std::string name = "tenant " + std::to_string(tenant);
  auto done = std::make_shared<bool>(false);

  auto write = [this, name](uint32_t address, uint32_t value, const std::string& what,
                            std::function<void()> after = nullptr) {
    lite_->write(address, value, [this, name, value, what, after](uint32_t, uint8_t response) {
      if (response != YR_RESP_OKAY) fail(name + " write of " + std::to_string(value) + " to " + what + " refused");
      if (after) after();
    });
  };
  auto expect = [this, name](uint32_t address, uint32_t value, const std::string& what) {
    lite_->read(address, [this, name, value, what](uint32_t data, uint8_t response) {
      if (response != YR_RESP_OKAY || data != value) {
        fail(name + " " + what + " reads " + std::to_string(data) + " after the ring change, expected " +
             std::to_string(value));
      } else {
        note(name + " " + what + " reads " + std::to_string(data));
      }
    });
  };

  note(name + " ring sizes " + std::to_string(layout.sq_size) + " and " + std::to_string(layout.cq_size) +
       " become " + std::to_string(sq_size) + " and " + std::to_string(cq_size));
  write(tenant_register(tenant, YR_RING_CTRL), 0, "RING_CTRL");
  expect(tenant_register(tenant, YR_SQ_HEAD), ring.sq_tail, "SQ_HEAD before the change");
  write(tenant_register(tenant, YR_SQ_SIZE), sq_size, "SQ_SIZE");
  write(tenant_register(tenant, YR_CQ_SIZE), cq_size, "CQ_SIZE", [this, tenant, sq_new, cq_new, sq_size, cq_size]() {
    // Take the new sizes once they are written, and clear the rings as a driver would
    Ring& state = rings_[tenant];
    TenantSetup& ring_layout = setup_.tenant[tenant];
    ring_layout.sq_size = sq_size;
    ring_layout.cq_size = cq_size;
    if (sq_new) {
      state.sq_tail = 0;
      state.sq_head = 0;
      memory_.fill(ring_layout.sq_base, 0, uint64_t{kDescriptorBytes} * sq_size);
    }
    if (cq_new) {
      state.cq_head = 0;
      state.cq_seen = 0;
      state.phase = 1;
      state.cq_issued = 0;
      state.cq_consumed = 0;
      state.lost_slots.clear();
      memory_.fill(ring_layout.cq_base, 0, uint64_t{kCompletionBytes} * cq_size);
    }
  });
  expect(tenant_register(tenant, YR_SQ_HEAD), sq_index, "SQ_HEAD");
  expect(tenant_register(tenant, YR_SQ_TAIL), sq_index, "SQ_TAIL");
  expect(tenant_register(tenant, YR_CQ_HEAD), cq_index, "CQ_HEAD");
  expect(tenant_register(tenant, YR_CQ_TAIL), cq_index, "CQ_TAIL");
  write(tenant_register(tenant, YR_RING_CTRL), YR_RING_CTRL_ENABLE, "RING_CTRL", [done]() { *done = true; });
  wait_reason_ = "ring change";
  wait_until_ = [done]() { return *done; };
}

}  // namespace yr
