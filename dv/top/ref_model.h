// Transaction-level reference model
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "descriptor.h"

namespace yr {

using Row = std::array<uint8_t, kRowBytes>;

struct TenantConfig {
  uint64_t window_base = 0;
  uint64_t window_size = 0;
  uint32_t reserve = 0;
  uint32_t limit = 0;
  uint32_t weight = 1;
};

struct ModelConfig {
  uint64_t pool_base = 0;
  uint32_t pool_pages = 0;
  uint64_t table_base = 0;
  uint32_t table_slots = 0;
  std::array<TenantConfig, kTenants> tenant{};
};

// A page as the model knows it; the engine's page ID is learned, never predicted
struct ModelPage {
  uint32_t serial = 0;
  int32_t physical = -1;
  uint8_t owner = 0;
  uint32_t count = 0;
  bool deferred = false;
  std::array<Row, kTokensPerPage> key{};
  std::array<Row, kTokensPerPage> value{};
};

struct ModelSequence {
  bool live = false;
  uint8_t owner = 0;
  uint32_t length = 0;
  uint32_t pending = 0;
  uint32_t slot = 0;
  uint8_t list_offset = 0;
  bool table_fault = false;
  std::vector<uint32_t> blocks;
};

// Operand rows read from device memory when the command is submitted
struct Operands {
  std::vector<Row> key;
  std::vector<Row> value;
  std::vector<Row> query;
  std::vector<int8_t> parents;
};

// What other commands running at the same time may have changed
struct Uncertainty {
  std::array<int64_t, kTenants> used_more{};
  std::array<int64_t, kTenants> used_less{};
  std::set<uint32_t> slots_maybe_free;
  std::set<uint32_t> slots_maybe_held;
  bool fault_maybe = false;
  bool count_maybe_lower = false;
  bool axi_error_possible = false;
  bool axi_error_required = false;
  // A failed read of a TREE's parent array or query rows, which wins over every later check
  bool setup_error_required = false;
};

struct Verdict {
  std::vector<Status> allowed;
  uint32_t pages_needed = 0;
  bool copy_on_write = false;
  // Passed the format and ownership checks, so the command waits for its sequence locks
  bool reached_lock = false;
  bool executes = false;
  std::string detail;

  bool allows(Status status) const;
  Status predicted() const { return allowed.front(); }
  std::string text() const;
};

// Accounting change of one applied command
struct Effect {
  std::array<uint32_t, kTenants> allocated{};
  std::array<uint32_t, kTenants> released{};
  std::vector<uint32_t> new_pages;
  std::vector<uint32_t> freed_pages;
  uint32_t replaced_page = 0;
};

class RefModel {
 public:
  ModelConfig config;

  void reset();

  Verdict evaluate(uint8_t tenant, const Descriptor& descriptor, const Operands& operands,
                   const Uncertainty& uncertainty) const;
  // A failed APPEND or TREE on a shared partial page may have committed its copy-on-write
  Effect apply(uint8_t tenant, const Descriptor& descriptor, const Operands& operands, Status status,
               bool copy_committed);
  uint16_t completion_length(const Descriptor& descriptor) const;

  // The engine decided a copy-on-write differently, since a sharer left at the same time
  void adopt_copy(uint16_t seq, uint32_t block, uint8_t tenant);
  bool undo_copy(uint16_t seq, uint32_t block, uint32_t old_serial);

  void set_tree_live(uint8_t tenant, bool live);
  // A TREE aborted while FREE of its READING sequence was pending; a failed FREE keeps its draft rows
  void keep_draft(uint8_t tenant, const Descriptor& descriptor, const Operands& operands);
  // The aborted TREE released its draft rows itself, long before the engine showed it
  void drop_draft(uint16_t seq);
  void set_table_fault(uint16_t seq) { sequences_[seq].table_fault = true; }
  uint32_t release_deferred(uint8_t tenant);

  const ModelSequence& sequence(uint16_t seq) const { return sequences_[seq]; }
  ModelSequence& sequence(uint16_t seq) { return sequences_[seq]; }
  const std::map<uint32_t, ModelPage>& pages() const { return pages_; }
  ModelPage& page(uint32_t serial) { return pages_.at(serial); }
  uint32_t used(uint8_t tenant) const { return used_[tenant]; }
  uint32_t deferred(uint8_t tenant) const { return static_cast<uint32_t>(deferred_[tenant].size()); }
  uint32_t free_pages() const;
  bool slot_held(uint32_t slot) const { return slots_.count(slot) != 0; }
  const std::map<uint32_t, uint16_t>& slots() const { return slots_; }
  bool tree_live(uint8_t tenant) const { return tree_live_[tenant]; }

  // Whether a write of POOL_PAGES or of a tenant's RESERVE is taken, from the charges as they stand
  bool pool_pages_allowed(uint32_t pages, bool engine_enabled) const;
  bool reserve_allowed(uint8_t tenant, uint32_t reserve) const;

  // Pages a command needs, and whether it copies the partial last page
  uint32_t pages_needed(uint16_t seq, uint32_t rows, bool& copy_on_write) const;
  const Row& key_at(uint16_t seq, uint32_t position) const;
  const Row& value_at(uint16_t seq, uint32_t position) const;
  std::string check_accounting() const;

  static bool tree_valid(const std::vector<int8_t>& parents);
  static uint32_t blocks_for(uint32_t positions) {
    return (positions + kTokensPerPage - 1) / kTokensPerPage;
  }

 private:
  Status static_check(uint8_t tenant, const Descriptor& descriptor) const;
  bool in_window(uint8_t tenant, uint64_t address, uint64_t size) const;
  bool grant(uint8_t tenant, uint32_t pages, int64_t used_shift,
             const std::array<int64_t, kTenants>& shift, Status& status) const;
  uint32_t allocate(uint8_t tenant);
  void release(uint32_t serial, Effect& effect);
  void write_row(uint16_t seq, uint32_t position, const Row& key, const Row& value);
  void copy_partial(uint16_t seq, uint8_t tenant, Effect& effect);

  std::array<ModelSequence, kSequences> sequences_{};
  std::map<uint32_t, ModelPage> pages_;
  std::array<uint32_t, kTenants> used_{};
  std::array<std::vector<uint32_t>, kTenants> deferred_{};
  std::array<bool, kTenants> tree_live_{};
  std::map<uint32_t, uint16_t> slots_;
  struct KeptDraft {
    uint8_t tenant;
    Descriptor descriptor;
    Operands operands;
  };
  std::map<uint16_t, KeptDraft> kept_drafts_;
  uint32_t next_serial_ = 1;
};

}  // namespace yr
