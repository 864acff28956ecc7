// Per-tenant counter checks
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "testbench.h"
#include "yr_regs.h"

namespace yr {

namespace {

constexpr uint64_t kStatisticsOffset = 32768;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint64_t groups(uint32_t tokens) { return (uint64_t{tokens} + 3) / 4; }

}  // namespace

// Every page of 16 tokens holds four groups, so the groups of a stream are those of its token counts
uint64_t tree_array_cycles(uint32_t length, uint32_t nodes, uint32_t grp) {
  return uint64_t{nodes} * grp * (groups(length) + groups(nodes));
}

bool Testbench::tally_directive(const Line& line) {
  if (line.keyword != "tally") return false;
  std::string first = line.words.empty() ? std::string() : line.words[0];
  if (first != "mark" && first != "expect" && first != "zero") {
    throw ParseError(line.where() + ": tally mark, tally expect or tally zero");
  }

  // Read every tenant's ARRAY_CYCLES, then SPILL_COUNT and FILL_COUNT
  auto values = std::make_shared<std::array<uint32_t, kTenants + 2>>();
  auto pending = std::make_shared<unsigned>(kTenants + 2);
  for (unsigned index = 0; index < kTenants + 2; ++index) {
    uint32_t address = index < kTenants ? tenant_register(index, YR_ARRAY_CYCLES)
                       : index == kTenants ? YR_SPILL_COUNT
                                           : YR_FILL_COUNT;
    lite_->read(address, [this, values, pending, index](uint32_t data, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("tally: counter read " + std::to_string(index) + " refused");
      (*values)[index] = data;
      --*pending;
    });
  }

  wait_reason_ = "tally counter reads";
  if (first == "mark") {
    wait_until_ = [this, values, pending]() {
      if (*pending != 0) return false;
      tally_ = TallyState{};
      tally_.marked = true;
      for (unsigned tenant = 0; tenant < kTenants; ++tenant) tally_.cycles_mark[tenant] = (*values)[tenant];
      tally_.spill_mark = (*values)[kTenants];
      tally_.fill_mark = (*values)[kTenants + 1];
      tally_.idle_at_mark = true;
      for (const Ring& ring : rings_) tally_.idle_at_mark &= ring.trees == 0;
      note("tally mark: SPILL_COUNT " + std::to_string(tally_.spill_mark) + ", FILL_COUNT " +
           std::to_string(tally_.fill_mark) + (tally_.idle_at_mark ? ", no TREE in flight" : ", TREEs in flight"));
      return true;
    };
    return true;
  }

  if (first == "zero") {
    wait_until_ = [this, values, pending]() {
      if (*pending != 0) return false;
      for (unsigned index = 0; index < kTenants + 2; ++index) {
        std::string name = index < kTenants ? "ARRAY_CYCLES of tenant " + std::to_string(index)
                           : index == kTenants ? std::string("SPILL_COUNT")
                                               : std::string("FILL_COUNT");
        if ((*values)[index] != 0) fail("tally: " + name + " reads " + std::to_string((*values)[index]) + ", expected 0");
      }
      note("tally: every ARRAY_CYCLES, SPILL_COUNT and FILL_COUNT reads 0");
      return true;
    };
    return true;
  }

  if (!tally_.marked) {
    fail(line.where() + ": tally expect without a mark since the last reset");
    wait_until_ = [pending]() { return *pending == 0; };
    return true;
  }

  // Leave a tenant with a TREE in flight unbounded above, because its stream may be anywhere
  auto in_flight_high = std::make_shared<std::array<uint64_t, kTenants>>();
  bool idle_now = true;
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    if (rings_[tenant].trees == 0) continue;
    idle_now = false;
    (*in_flight_high)[tenant] = UINT32_MAX;
  }
  // Tenants whose jobs must have written their statistics in a spill since the mark
  std::vector<unsigned> spilled;
  if (line.has("spilled")) {
    std::string list = line.text("spilled");
    for (size_t start = 0; start < list.size();) {
      size_t comma = list.find(',', start);
      if (comma == std::string::npos) comma = list.size();
      spilled.push_back(static_cast<unsigned>(std::stoul(list.substr(start, comma - start), nullptr, 0)));
      if (spilled.back() >= kTenants) throw ParseError(line.where() + ": tenant out of range");
      start = comma + 1;
    }
  }
  int line_number = line.number;
  wait_until_ = [this, values, pending, in_flight_high, idle_now, line_number, spilled]() {
    if (*pending != 0) return false;
    std::string where = "tally (line " + std::to_string(line_number) + ")";

    // ARRAY_CYCLES against the TREEs completed since the mark
    for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
      uint64_t moved = static_cast<uint32_t>((*values)[tenant] - tally_.cycles_mark[tenant]);
      uint64_t low = tally_.cycles_low[tenant];
      uint64_t high = tally_.cycles_high[tenant] + (*in_flight_high)[tenant];
      std::string text = "ARRAY_CYCLES of tenant " + std::to_string(tenant) + " moved by " + std::to_string(moved) +
                         " over " + std::to_string(tally_.trees_ok[tenant]) + " good and " +
                         std::to_string(tally_.trees_failed[tenant]) + " failed TREEs";
      if (moved < low || moved > high) {
        fail(where + ": " + text + ", expected " + std::to_string(low) +
             (high != low ? " to " + std::to_string(high) : std::string()));
      } else if (moved != 0 || high != 0) {
        note(where + ": " + text + " as expected");
      }
    }

    // SPILL_COUNT and FILL_COUNT against what the port saw
    uint32_t spills = (*values)[kTenants] - tally_.spill_mark;
    uint32_t fills = (*values)[kTenants + 1] - tally_.fill_mark;
    uint32_t spill_writes = 0;
    uint32_t fill_reads = 0;
    uint32_t failed = 0;
    for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
      spill_writes += tally_.spill_writes[tenant];
      fill_reads += tally_.fill_reads[tenant];
      failed += tally_.trees_failed[tenant];
    }
    note(where + ": " + std::to_string(spills) + " spills and " + std::to_string(fills) + " fills counted, " +
         std::to_string(spill_writes) + " statistics writes and " + std::to_string(fill_reads) +
         " statistics reads seen");
    if (spills < spill_writes) {
      fail(where + ": SPILL_COUNT moved by " + std::to_string(spills) + ", but " + std::to_string(spill_writes) +
           " spills wrote their statistics");
    }
    if (fills < fill_reads) {
      fail(where + ": FILL_COUNT moved by " + std::to_string(fills) + ", but " + std::to_string(fill_reads) +
           " fills read statistics");
    }
    if (tally_.idle_at_mark && fills > spills) {
      fail(where + ": " + std::to_string(fills) + " fills after " + std::to_string(spills) + " spills");
    }
    for (unsigned tenant : spilled) {
      if (tally_.spill_writes[tenant] == 0) {
        fail(where + ": tenant " + std::to_string(tenant) + " wrote no spill statistics since the mark");
      } else {
        note(where + ": tenant " + std::to_string(tenant) + " wrote its statistics in " +
             std::to_string(tally_.spill_writes[tenant]) + " spills");
      }
    }
    if (tally_.idle_at_mark && idle_now && spills - fills > failed) {
      fail(where + ": " + std::to_string(spills - fills) + " jobs ended while spilled, but only " +
           std::to_string(failed) + " TREEs failed");
    }
    return true;
  };
  return true;
}

void Testbench::tally_after_score(const Command& command) {
  const Descriptor& descriptor = command.descriptor;
  if (!tally_.marked || descriptor.opcode() != kTree || descriptor.seq() >= kSequences) return;
  uint64_t cost = tree_array_cycles(model_.sequence(descriptor.seq()).length, descriptor.count(), descriptor.grp());
  if (command.status == kOk) {
    tally_.cycles_low[command.tenant] += cost;
    ++tally_.trees_ok[command.tenant];
  } else {
    ++tally_.trees_failed[command.tenant];
  }
  tally_.cycles_high[command.tenant] += cost;
}

void Testbench::tally_save_traffic(unsigned tenant, bool read, uint64_t address, uint64_t bytes) {
  uint64_t statistics = setup_.tenant[tenant].save_base + kStatisticsOffset;
  if (address > statistics || address + bytes <= statistics) return;
  if (read) {
    ++tally_.fill_reads[tenant];
  } else {
    ++tally_.spill_writes[tenant];
  }
}

void Testbench::tally_reset() {
  tally_.marked = false;
  spill_track_.fill(SpillTrack{});
}

void Testbench::tally_save_data(const WriteEvent& event) {
  uint64_t bytes = uint64_t{kBeatBytes} * event.beats - event.address % kBeatBytes;
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    uint64_t base = setup_.tenant[tenant].save_base;
    if (event.address < base + YR_SAVE_AREA_BYTES && base < event.address + bytes) {
      check_spill_burst(tenant, event);
      return;
    }
  }
}

// A spill writes the statistics, then the accumulator rows in ascending order, in the layout
// of the save area, and every row it writes has seen an unmasked token on the job's first page
void Testbench::check_spill_burst(unsigned tenant, const WriteEvent& event) {
  SpillTrack& track = spill_track_[tenant];
  uint64_t offset = event.address - setup_.tenant[tenant].save_base;
  std::string where = "spill of tenant " + std::to_string(tenant) + ", burst at offset " + std::to_string(offset);

  // Find the tenant's job, the oldest TREE in flight, because later ones wait for it
  const Command* job = nullptr;
  for (const auto& entry : rings_[tenant].in_flight) {
    const Command& command = *entry.second;
    if (command.descriptor.opcode() == kTree && (job == nullptr || command.serial < job->serial)) job = &command;
  }
  if (job == nullptr) return;
  uint32_t rows = uint32_t{job->descriptor.count()} * job->descriptor.grp();
  if (track.serial != job->serial) track = SpillTrack{false, rows, 0, job->serial};

  for (unsigned beat = 0; beat < event.beats; ++beat) {
    if (event.strobe[beat] != 0xffffffffu) {
      fail(where + ": beat " + std::to_string(beat) + " has strobes " + hex(event.strobe[beat]));
      return;
    }
  }

  // Statistics: one record of 16 bytes per row, and a zero record after an odd last row. They
  // take one burst unless a 4 KiB boundary cuts them, which happens when SAVE_BASE is not aligned
  // to 4 KiB.
  if (offset >= kStatisticsOffset) {
    if (track.open) {
      fail(where + ": a new spill starts after " + std::to_string(track.next_accumulator) + " of " +
           std::to_string(512 * rows) + " accumulator bytes of the last one");
    }
    uint64_t length = uint64_t{kBeatBytes} * event.beats;
    uint64_t expected = (uint64_t{16} * rows + kBeatBytes - 1) / kBeatBytes * kBeatBytes;
    uint64_t start = offset == kStatisticsOffset ? kStatisticsOffset : track.next_statistics;
    uint64_t end = kStatisticsOffset + expected;
    bool cut = offset + length < end && (event.address + length) % 4096 != 0;
    if (offset != start || start == 0 || offset + length > end || cut) {
      fail(where + ": statistics burst of " + std::to_string(length) + " bytes, expected " +
           std::to_string(expected) + " bytes from offset " + std::to_string(kStatisticsOffset) +
           ", cut only at 4 KiB boundaries");
      return;
    }
    uint32_t first_row = static_cast<uint32_t>((offset - kStatisticsOffset) / 16);
    for (uint32_t row = first_row; (row - first_row) * 16 < length; ++row) {
      const uint8_t* record = event.data[(row - first_row) / 2].data() + 16 * (row % 2);
      bool zero_tail = true;
      for (unsigned index = 9; index < 16; ++index) zero_tail &= record[index] == 0;
      if (row >= rows) {
        for (unsigned index = 0; index < 9; ++index) zero_tail &= record[index] == 0;
        if (!zero_tail) fail(where + ": the record after the last row is not zero");
        continue;
      }
      uint32_t maximum;
      uint32_t sum;
      std::memcpy(&maximum, record, 4);
      std::memcpy(&sum, record + 4, 4);
      bool finite_max = (maximum >> 23 & 0xff) != 0xff;
      bool positive_sum = (sum >> 31) == 0 && sum != 0 && (sum >> 23 & 0xff) != 0xff;
      if (!zero_tail || record[8] != 1 || !finite_max || !positive_sum) {
        fail(where + ": statistics of row " + std::to_string(row) + " read m " + hex(maximum) + " l " + hex(sum) +
             " flag byte " + std::to_string(record[8]) + (zero_tail ? "" : " with nonzero bytes 9 to 15"));
        return;
      }
    }
    track.next_statistics = offset + length;
    if (track.next_statistics < end) return;
    track.next_statistics = 0;
    track.open = true;
    track.next_accumulator = 0;
    return;
  }

  // Accumulator rows, in ascending order from offset 0
  if (!track.open) {
    fail(where + ": accumulator bytes without the statistics first");
    return;
  }
  if (offset != track.next_accumulator) {
    fail(where + ": accumulator burst out of order, the spill had written " + std::to_string(track.next_accumulator) +
         " bytes");
    return;
  }
  track.next_accumulator += uint64_t{kBeatBytes} * event.beats;
  if (track.next_accumulator > uint64_t{512} * rows) {
    fail(where + ": accumulator bytes past row " + std::to_string(rows - 1));
  } else if (track.next_accumulator == uint64_t{512} * rows) {
    track.open = false;
  }
}

}  // namespace yr
