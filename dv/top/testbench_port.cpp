// Register port under traffic
#include <algorithm>
#include <map>
#include <random>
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
  // Manager-port traffic is refused from the STATUS.IDLE reading until CTRL.ENABLE is set again
  bool idle_quiet = false;
  uint64_t idle_cycle = 0;
  std::mt19937_64 random;
};

// Count completion entries as their write responses are issued, for the counter bounds
void Testbench::port_attach() {
  port_ = std::make_shared<PortState>();
  port_->random.seed(seed_ ^ 0x1d1e5ull);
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

  // Refuse every read, write and write response while the engine has reported itself idle
  auto quiet_read = axi_->on_read;
  axi_->on_read = [this, quiet_read](const ReadEvent& event) {
    if (quiet_read) quiet_read(event);
    if (port_->idle_quiet) port_idle_traffic("read of " + std::to_string(event.beats) + " beats at " + hex(event.address));
  };
  auto quiet_data = axi_->on_write_data;
  axi_->on_write_data = [this, quiet_data](const WriteEvent& event) {
    if (quiet_data) quiet_data(event);
    if (port_->idle_quiet) {
      port_idle_traffic("write data of " + std::to_string(event.beats) + " beats at " + hex(event.address));
    }
  };
  auto quiet_response = axi_->on_write;
  axi_->on_write = [this, quiet_response](const WriteEvent& event) {
    if (quiet_response) quiet_response(event);
    if (port_->idle_quiet) port_idle_traffic("write response of the burst at " + hex(event.address));
  };
}

bool Testbench::port_directive(const Line& line) {
  if (line.keyword != "port") return false;
  if (line.words.empty()) {
    throw ParseError(line.where() + ": port read, write, pair, counters, busy, idle, doorbell, hold, release or ring");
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

  if (action == "idle") {
    port_idle(line);
    return true;
  }

  if (action == "pair") {
    port_pair(line);
    return true;
  }

  if (action != "read" && action != "write") {
    throw ParseError(line.where() + ": port read, write, pair, counters, busy, idle, doorbell, hold, release or ring");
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

// Poll STATUS with CTRL.ENABLE at 0 until IDLE reads 1. Every command that the engine took from a
// ring must have its completion by then, and the manager port must stay quiet until the directive
// sets CTRL.ENABLE again. SQ_HEAD tells taken commands from those still rung.
void Testbench::port_idle(const Line& line) {
  struct Poll {
    enum Stage { kControl, kPolling, kHeads, kQuiet, kRecheck, kEnable, kEnabling, kDone };
    Stage stage = kControl;
    bool reading = false;
    uint64_t deadline = 0;
    uint64_t next = 0;
    uint64_t quiet_until = 0;
    unsigned polls = 0;
    unsigned left = 0;
    unsigned untaken = 0;
    std::map<unsigned, uint32_t> heads;
  };
  const std::string where = line.where();
  const uint64_t timeout = line.get("timeout", 100000);
  const uint64_t quiet = line.get("quiet", 2000);
  const unsigned want_fetched = static_cast<unsigned>(line.get("fetched", 0));
  const unsigned want_untaken = static_cast<unsigned>(line.get("untaken", 0));
  auto poll = std::make_shared<Poll>();
  poll->deadline = cycle_ + timeout;

  auto completed = [this](unsigned tenant, const Command& command) {
    if (command.done_cycle != 0) return true;
    for (const Arrival& arrival : arrivals_) {
      if (arrival.tenant == tenant && arrival.entry.index == command.slot &&
          arrival.entry.opcode == command.descriptor.opcode() && arrival.entry.seq == command.descriptor.seq()) {
        return true;
      }
    }
    return false;
  };
  auto name_of = [](const Command& command) {
    return std::string(opcode_name(command.descriptor.opcode())) + " seq " + std::to_string(command.descriptor.seq()) +
           " (line " + std::to_string(command.line) + ", slot " + std::to_string(command.slot) + ")";
  };

  // Count the fetched commands still without completion, which the case may require
  unsigned fetched = 0;
  unsigned rung = 0;
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    for (const auto& entry : rings_[tenant].in_flight) {
      if (completed(tenant, *entry.second)) continue;
      ++(entry.second->descriptor_beat_cycle != 0 ? fetched : rung);
    }
  }
  note("port idle: " + std::to_string(fetched) + " fetched commands without completion, " + std::to_string(rung) +
       " not yet fetched");
  if (fetched < want_fetched) {
    fail(where + ": " + std::to_string(fetched) + " fetched commands without completion, the case needs " +
         std::to_string(want_fetched) + ", so it cannot check IDLE");
  }

  // Take the SQ_HEAD readings at IDLE, then check the commands behind each head
  auto check_heads = [this, poll, completed, name_of]() {
    for (const auto& reading : poll->heads) {
      unsigned tenant = reading.first;
      uint32_t head = reading.second;
      const Ring& ring = rings_[tenant];
      uint32_t size = setup_.tenant[tenant].sq_size;
      std::set<uint32_t> untaken_slots;
      for (uint32_t slot = head % size; slot != ring.sq_tail; slot = (slot + 1) % size) untaken_slots.insert(slot);
      std::map<uint16_t, uint64_t> newest;
      for (const auto& entry : ring.in_flight) newest[entry.first] = std::max(newest[entry.first], entry.second->serial);
      for (const auto& entry : ring.in_flight) {
        const Command& command = *entry.second;
        if (untaken_slots.count(command.slot) && newest[command.slot] == command.serial) {
          ++poll->untaken;
          continue;
        }
        if (!completed(tenant, command)) {
          fail("STATUS.IDLE read 1 at cycle " + std::to_string(port_->idle_cycle) + " with CTRL.ENABLE 0 while " +
               name_of(command) + " of tenant " + std::to_string(tenant) + ", taken from its ring (SQ_HEAD " +
               std::to_string(head) + ", tail " + std::to_string(ring.sq_tail) + "), has no completion");
        }
      }
    }
  };
  auto read_heads = [this, poll](bool again) {
    poll->left = 0;
    for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
      if (again ? !poll->heads.count(tenant) : rings_[tenant].in_flight.empty()) continue;
      ++poll->left;
      lite_->read(tenant_register(tenant, YR_SQ_HEAD), [this, poll, tenant, again](uint32_t data, uint8_t response) {
        --poll->left;
        if (response != YR_RESP_OKAY) {
          fail("SQ_HEAD read of tenant " + std::to_string(tenant) + " refused while the engine is idle");
        } else if (!again) {
          poll->heads[tenant] = data & YR_SQ_HEAD_MASK;
        } else if ((data & YR_SQ_HEAD_MASK) != poll->heads[tenant]) {
          fail("SQ_HEAD of tenant " + std::to_string(tenant) + " moved from " + std::to_string(poll->heads[tenant]) +
               " to " + std::to_string(data & YR_SQ_HEAD_MASK) + " while STATUS.IDLE was 1 and CTRL.ENABLE 0");
        }
      });
    }
  };

  poll->reading = true;
  lite_->read(YR_CTRL, [this, poll, where](uint32_t data, uint8_t response) {
    poll->reading = false;
    poll->stage = Poll::kPolling;
    if (response != YR_RESP_OKAY || (data & YR_CTRL_ENABLE)) {
      fail(where + ": CTRL reads " + hex(data) + ", port idle needs CTRL.ENABLE at 0");
    }
  });

  wait_reason_ = "STATUS.IDLE with CTRL.ENABLE 0";
  wait_until_ = [this, poll, timeout, quiet, want_untaken, where, read_heads, check_heads, completed]() {
    if (poll->reading) return false;
    switch (poll->stage) {
      case Poll::kControl:
        return false;

      case Poll::kPolling: {
        // Read STATUS every 0 to 8 cycles, as a driver that polls would
        if (cycle_ > poll->deadline) {
          unsigned taken = 0;
          unsigned rung = 0;
          for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
            for (const auto& entry : rings_[tenant].in_flight) {
              if (!completed(tenant, *entry.second)) ++(entry.second->descriptor_beat_cycle != 0 ? taken : rung);
            }
          }
          fail(where + ": STATUS.IDLE still 0 after " + std::to_string(poll->polls) + " readings over " +
               std::to_string(timeout) + " cycles with CTRL.ENABLE 0 (" +
               std::to_string(taken) + " fetched commands and " + std::to_string(rung) +
               " unfetched ones without completion, " + std::to_string(axi_->outstanding_reads()) + " reads and " +
               std::to_string(axi_->outstanding_writes()) + " writes outstanding)");
          poll->stage = Poll::kDone;
          return true;
        }
        if (cycle_ < poll->next) return false;
        poll->reading = true;
        ++poll->polls;
        lite_->read(YR_STATUS, [this, poll, read_heads](uint32_t data, uint8_t response) {
          poll->reading = false;
          if (response != YR_RESP_OKAY) fail("STATUS read refused");
          if (!(data & YR_STATUS_IDLE)) {
            poll->next = cycle_ + port_->random() % 9;
            return;
          }
          port_->idle_cycle = cycle_;
          port_->idle_quiet = true;
          note("port idle: STATUS.IDLE reads 1 after " + std::to_string(poll->polls) + " readings");
          if (axi_->outstanding_reads() != 0 || axi_->outstanding_writes() != 0) {
            fail("STATUS.IDLE read 1 with CTRL.ENABLE 0 while " + std::to_string(axi_->outstanding_reads()) +
                 " reads and " + std::to_string(axi_->outstanding_writes()) + " writes are outstanding");
          }
          read_heads(false);
          poll->stage = Poll::kHeads;
        });
        return false;
      }

      case Poll::kHeads:
        if (poll->left != 0) return false;
        check_heads();
        note("port idle: " + std::to_string(poll->untaken) + " commands rung and not taken while idle");
        if (poll->untaken < want_untaken) {
          fail(where + ": " + std::to_string(poll->untaken) + " commands were left rung and untaken, the case needs " +
               std::to_string(want_untaken) + ", so it cannot check IDLE with commands in the rings");
        }
        poll->quiet_until = port_->idle_cycle + quiet;
        poll->stage = Poll::kQuiet;
        return false;

      case Poll::kQuiet:
        if (cycle_ < poll->quiet_until) return false;
        read_heads(true);
        poll->stage = Poll::kRecheck;
        return false;

      case Poll::kRecheck:
        if (poll->left != 0) return false;
        poll->stage = Poll::kEnable;
        return false;

      case Poll::kEnable:
        // Stop watching as the write that sets ENABLE starts, since its effect follows the handshake
        if (!lite_->idle()) return false;
        port_->idle_quiet = false;
        note("port idle: the manager port stayed quiet for " + std::to_string(cycle_ - port_->idle_cycle) +
             " cycles, CTRL.ENABLE set again");
        poll->stage = Poll::kEnabling;
        poll->reading = true;
        lite_->write(YR_CTRL, YR_CTRL_ENABLE, [this, poll](uint32_t, uint8_t response) {
          poll->reading = false;
          poll->stage = Poll::kDone;
          if (response != YR_RESP_OKAY) fail("CTRL write of ENABLE after the idle check refused");
        });
        return false;

      case Poll::kEnabling:
        return false;

      case Poll::kDone:
        return true;
    }
    return true;
  };
}

void Testbench::port_idle_traffic(const std::string& what) {
  // Report the first transfer only
  fail("manager port " + what + " after STATUS.IDLE read 1 at cycle " + std::to_string(port_->idle_cycle) +
       " with CTRL.ENABLE 0");
  port_->idle_quiet = false;
}

}  // namespace yr
