// Pool size, reserves, windows and table reads ahead
#include <algorithm>
#include <sstream>

#include "testbench.h"
#include "yr_regs.h"

namespace yr {

namespace {

constexpr uint64_t kAddressSpace = uint64_t{1} << 40;
constexpr uint64_t kStopCycles = 100000;

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

bool covers(uint64_t outer, uint64_t outer_bytes, uint64_t inner, uint64_t inner_bytes) {
  return inner >= outer && inner + inner_bytes <= outer + outer_bytes;
}

struct OperandRange {
  uint64_t base;
  uint64_t bytes;
};

// Operand ranges of a running command, read or written
std::vector<OperandRange> operand_ranges(const Descriptor& descriptor, bool read) {
  uint64_t count = descriptor.count();
  uint64_t rows = count * descriptor.grp();
  std::vector<OperandRange> ranges;
  if (descriptor.opcode() == kAppend && read) {
    ranges.push_back({descriptor.addr(0), kRowBytes * count});
    ranges.push_back({descriptor.addr(1), kRowBytes * count});
  }
  if (descriptor.opcode() == kTree && read) {
    ranges.push_back({descriptor.addr(0), count});
    ranges.push_back({descriptor.addr(1), kRowBytes * rows});
    ranges.push_back({descriptor.addr(2), kRowBytes * count});
    ranges.push_back({descriptor.addr(3), kRowBytes * count});
  }
  if (descriptor.opcode() == kTree && !read) ranges.push_back({descriptor.addr(4), kRowBytes * rows});
  return ranges;
}

}  // namespace

struct LimitState {
  bool engine_enabled = true;
  uint32_t largest_pool = 0;
  uint64_t reads_ahead_failed = 0;

  // A failed read of a running TREE's table line, judged when the TREE completes
  struct FailedRead {
    uint64_t serial;
    uint64_t address;
    uint64_t cycle;
    bool shared;
  };
  std::vector<FailedRead> failed_reads;
};

void Testbench::limits_reset() {
  if (!limits_) limits_ = std::make_shared<LimitState>();
  limits_->engine_enabled = true;
  limits_->failed_reads.clear();
}

bool Testbench::limits_directive(const Line& line) {
  if (!limits_) limits_ = std::make_shared<LimitState>();
  LimitState& state = *limits_;
  const std::string first = line.words.empty() ? std::string() : line.words[0];

  if (line.keyword == "engine" && first == "stop") {
    // Clear CTRL.ENABLE, then poll STATUS until the engine reports idle
    uint64_t deadline = cycle_ + line.get("timeout", kStopCycles);
    auto idle = std::make_shared<bool>(false);
    auto poll = std::make_shared<std::function<void()>>();
    std::weak_ptr<std::function<void()>> weak = poll;
    *poll = [this, deadline, idle, weak]() {
      auto again = weak.lock();
      lite_->read(YR_STATUS, [this, deadline, idle, again](uint32_t data, uint8_t response) {
        if (response != YR_RESP_OKAY) fail("STATUS read refused while the engine stops");
        if (!(data & YR_STATUS_IDLE)) {
          if (cycle_ < deadline) {
            (*again)();
          } else {
            fail("STATUS.IDLE still 0 after CTRL.ENABLE was cleared");
            *idle = true;
          }
          return;
        }

        // Idle means that no fetched command is still without its completion and no burst is open
        for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
          for (const auto& entry : rings_[tenant].in_flight) {
            const Command& command = *entry.second;
            if (command.descriptor_beat_cycle == 0 || command.done_cycle != 0) continue;
            bool arrived = false;
            for (const Arrival& arrival : arrivals_) {
              arrived |= arrival.tenant == tenant && arrival.entry.index == command.slot;
            }
            if (!arrived) {
              fail("STATUS.IDLE reads 1 while " + std::string(opcode_name(command.descriptor.opcode())) + " seq " +
                   std::to_string(command.descriptor.seq()) + " (line " + std::to_string(command.line) +
                   "), whose descriptor was read, has no completion");
            }
          }
        }
        if (axi_->outstanding_reads() != 0 || axi_->outstanding_writes() != 0) {
          fail("STATUS.IDLE reads 1 with " + std::to_string(axi_->outstanding_reads()) + " reads and " +
               std::to_string(axi_->outstanding_writes()) + " writes open on the manager port");
        }
        note("engine stopped: STATUS.IDLE reads 1");
        *idle = true;
      });
    };
    lite_->write(YR_CTRL, 0, [this, poll](uint32_t, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("CTRL write of 0 refused");
      (*poll)();
    });
    state.engine_enabled = false;
    wait_reason_ = "the engine to stop";
    wait_until_ = [idle]() { return *idle; };
    return true;
  }

  if (line.keyword == "engine" && first == "start") {
    auto done = std::make_shared<bool>(false);
    lite_->write(YR_CTRL, YR_CTRL_ENABLE, [this, done](uint32_t, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("CTRL write of ENABLE refused");
      *done = true;
    });
    state.engine_enabled = true;
    wait_reason_ = "CTRL write";
    wait_until_ = [done]() { return *done; };
    return true;
  }
  if (line.keyword == "engine") throw ParseError(line.where() + ": engine stop or engine start");

  if (line.keyword == "set") {
    if (first != "POOL_PAGES" && first != "RESERVE") throw ParseError(line.where() + ": set POOL_PAGES or set RESERVE");
    bool pool = first == "POOL_PAGES";
    unsigned tenant = static_cast<unsigned>(line.get("ten", 0));
    if (tenant >= kTenants) throw ParseError(line.where() + ": tenant out of range");
    uint32_t value = static_cast<uint32_t>(line.get("value"));
    int case_response = -1;
    if (line.has("resp")) {
      const std::string& text = line.text("resp");
      if (text != "okay" && text != "slverr") throw ParseError(line.where() + ": resp must be okay or slverr");
      case_response = text == "okay" ? YR_RESP_OKAY : YR_RESP_SLVERR;
    }
    uint32_t address = pool ? uint32_t{YR_POOL_PAGES} : tenant_register(tenant, YR_RESERVE);
    std::string what = pool ? std::string("POOL_PAGES") : "RESERVE of tenant " + std::to_string(tenant);
    int where_line = line.number;

    // Judge the write once the charges stand still, then write it and read the register back
    auto stage = std::make_shared<unsigned>(0);
    wait_reason_ = "a quiet engine for a write of " + what;
    wait_until_ = [this, stage, pool, tenant, value, case_response, address, what, where_line]() {
      if (*stage == 0) {
        if (!quiet()) return false;
        LimitState& limits = *limits_;
        bool allowed = pool ? model_.pool_pages_allowed(value, limits.engine_enabled)
                            : model_.reserve_allowed(static_cast<uint8_t>(tenant), value);
        uint8_t expected = allowed ? YR_RESP_OKAY : YR_RESP_SLVERR;
        if (case_response >= 0 && case_response != expected) {
          fail("line " + std::to_string(where_line) + ": the case expects " +
               (case_response == YR_RESP_OKAY ? "OKAY" : "SLVERR") + " for " + what + " = " + std::to_string(value) +
               ", the model's rule gives " + (allowed ? "OKAY" : "SLVERR"));
        }
        uint32_t before = pool ? setup_.model.pool_pages : setup_.model.tenant[tenant].reserve;
        uint32_t after = allowed ? value : before;
        *stage = 1;
        lite_->write(address, value, [this, expected, what, value, allowed, pool, tenant, before](uint32_t, uint8_t response) {
          if (response != expected) {
            fail("write of " + std::to_string(value) + " to " + what + " answered " +
                 (response == YR_RESP_OKAY ? "OKAY" : "SLVERR") + ", the model's rule gives " +
                 (allowed ? "OKAY" : "SLVERR"));
          } else {
            note("write of " + std::to_string(value) + " to " + what + " answered " + (allowed ? "OKAY" : "SLVERR") +
                 " as the model's rule gives");
          }

          // Follow the model's rule, so that later checks judge against it
          if (!allowed) return;
          if (pool) {
            limits_->largest_pool = std::max({limits_->largest_pool, before, value});
            setup_.model.pool_pages = value;
          } else {
            setup_.model.tenant[tenant].reserve = value;
          }
          model_.config = setup_.model;
        });
        lite_->read(address, [this, stage, what, after](uint32_t data, uint8_t response) {
          if (response != YR_RESP_OKAY) {
            fail("read of " + what + " refused");
          } else if (data != after) {
            fail(what + " reads " + std::to_string(data) + " after the write, expected " + std::to_string(after));
          }
          *stage = 2;
        });
        return false;
      }
      return *stage == 2;
    };
    return true;
  }

  if (line.keyword == "expect" && line.has("reads_ahead_failed")) {
    uint64_t expected = line.get("reads_ahead_failed");
    if (state.reads_ahead_failed != expected) {
      fail(line.where() + ": " + std::to_string(state.reads_ahead_failed) +
           " failed reads of a TREE's table line were reads ahead, the case expects " + std::to_string(expected));
    } else {
      note(std::to_string(expected) + " failed reads of a TREE's table line were reads ahead, as the case expects");
    }
    return true;
  }
  return false;
}

// A page at or above POOL_PAGES lies outside the pool once the pool has been made smaller
bool Testbench::pool_bound_check(uint64_t address, uint64_t bytes, const std::string& where) {
  if (!limits_) return false;
  const ModelConfig& config = setup_.model;
  uint32_t largest = std::max(limits_->largest_pool, config.pool_pages);
  uint64_t end = config.pool_base + uint64_t{kPageBytes} * config.pool_pages;
  uint64_t top = config.pool_base + uint64_t{kPageBytes} * largest;
  if (address + bytes <= end || address >= top) return false;
  uint64_t page = (std::max(address, end) - config.pool_base) / kPageBytes;
  fail(where + ": page " + std::to_string(page) + " is at or above POOL_PAGES " + std::to_string(config.pool_pages));
  return true;
}

// An operand access must lie inside the window of the tenant whose running command names it, and
// a window ends at the top of the 40-bit space whatever WIN_SIZE says
void Testbench::window_check(uint64_t address, uint64_t bytes, bool read, const std::string& where) {
  std::string named;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& command = *entry.second;
      const TenantConfig& window = setup_.model.tenant[command.tenant];
      uint64_t window_end = std::min(window.window_base + window.window_size, kAddressSpace);
      for (const OperandRange& range : operand_ranges(command.descriptor, read)) {
        uint64_t start = range.base & ~uint64_t{63};
        uint64_t end = (range.base + range.bytes + 63) & ~uint64_t{63};
        if (!covers(start, end - start, address, bytes)) continue;
        if (range.base >= window.window_base && range.base + range.bytes <= window_end) return;
        named = std::string(opcode_name(command.descriptor.opcode())) + " seq " +
                std::to_string(command.descriptor.seq()) + " (line " + std::to_string(command.line) +
                "), whose range " + hex(range.base) + " + " + hex(range.bytes) + " leaves tenant " +
                std::to_string(command.tenant) + "'s window " + hex(window.window_base) + " to " + hex(window_end);
      }
    }
  }
  if (!named.empty()) fail(where + ": named only by " + named);
}

// Keep the failed reads of a running TREE's table lines. The TREE's own reads cannot be told from
// the read ahead at its decode, so its status decides when it completes.
void Testbench::table_read_ahead(const ReadEvent& event, uint32_t slot) {
  if (!limits_ || event.beats != 1) return;
  const Command* tree = nullptr;
  unsigned fetched = 0;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& command = *entry.second;
      const Descriptor& descriptor = command.descriptor;
      uint16_t seq = descriptor.seq();
      if (seq >= kSequences) continue;
      const ModelSequence& sequence = model_.sequence(seq);
      bool own = sequence.live && sequence.owner == command.tenant && sequence.slot == slot;
      // A FORK or FREE of the sequence walks the same table, so its reads are not told apart
      if (own && (descriptor.opcode() == kFree || descriptor.opcode() == kFork)) return;
      if (!own || command.descriptor_beat_cycle == 0) continue;
      ++fetched;
      if (descriptor.opcode() == kTree && (!tree || command.serial < tree->serial)) tree = &command;
    }
  }
  if (!tree || event.response == kRespOkay) return;
  note("TREE seq " + std::to_string(tree->descriptor.seq()) + " (line " + std::to_string(tree->line) +
       ") table line read at " + hex(event.address) + " failed");

  // A later command on the sequence may run once the TREE has let it go, before its completion
  // is seen, so a read made while one was fetched may be that command's
  limits_->failed_reads.push_back({tree->serial, event.address, event.cycle, fetched > 1});
}

// A TREE that completes OK made no read that failed, so each failed read of its table line was a
// read ahead, which raises FAULT_COUNT and fails no command. After any other status a failed read
// may have been a read ahead or the TREE's own.
void Testbench::read_ahead_before_score(const Command& command, uint8_t status) {
  if (!limits_ || command.descriptor.opcode() != kTree) return;
  auto& failed = limits_->failed_reads;
  for (const LimitState::FailedRead& read : failed) {
    if (read.serial != command.serial) continue;
    std::string what = "failed read of the table line at " + hex(read.address) + " at cycle " +
                       std::to_string(read.cycle) + " for TREE seq " + std::to_string(command.descriptor.seq()) +
                       " (line " + std::to_string(command.line) + ")";
    if (status != kOk || read.shared) {
      ++faults_maybe_;
      note(what + " may have been its read ahead, so FAULT_COUNT may rise by one");
      continue;
    }
    ++expected_faults_;
    ++limits_->reads_ahead_failed;
    for (auto error = error_events_.begin(); error != error_events_.end(); ++error) {
      if (error->read && error->cycle == read.cycle && error->address == read.address) {
        error_events_.erase(error);
        break;
      }
    }
    note(what + " was its read ahead, since the TREE completed OK: FAULT_COUNT must rise by one");
  }
  failed.erase(std::remove_if(failed.begin(), failed.end(),
                              [&command](const LimitState::FailedRead& read) { return read.serial == command.serial; }),
               failed.end());
}

}  // namespace yr
