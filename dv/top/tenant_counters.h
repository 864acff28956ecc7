// Per-tenant counter checks
#pragma once

#include <array>
#include <cstdint>

#include "descriptor.h"

namespace yr {

// Array-busy cycles that a TREE of this shape adds to its tenant's ARRAY_CYCLES
uint64_t tree_array_cycles(uint32_t length, uint32_t nodes, uint32_t grp);

// Readings and expectations since the last "tally mark"
struct TallyState {
  bool marked = false;
  bool idle_at_mark = false;
  std::array<uint32_t, kTenants> cycles_mark{};
  std::array<uint64_t, kTenants> cycles_low{};
  std::array<uint64_t, kTenants> cycles_high{};
  std::array<uint32_t, kTenants> trees_ok{};
  std::array<uint32_t, kTenants> trees_failed{};
  uint32_t spill_mark = 0;
  uint32_t fill_mark = 0;

  // Spills and fills seen at the port: the statistics beat at offset 32768 written or read
  std::array<uint32_t, kTenants> spill_writes{};
  std::array<uint32_t, kTenants> fill_reads{};
};

// Progress of the spill that a tenant's job is writing, in the order of its bursts
struct SpillTrack {
  bool open = false;
  uint32_t rows = 0;
  uint64_t next_accumulator = 0;
  uint64_t serial = 0;
  uint64_t next_statistics = 0;
};

}  // namespace yr
