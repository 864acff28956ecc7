// Transaction-level reference model
#include "ref_model.h"

#include <algorithm>
#include <sstream>

namespace yr {

namespace {

constexpr uint64_t kAddressSpace = uint64_t{1} << 40;
constexpr uint64_t kHighAddressBits = ~(kAddressSpace - 1);
constexpr uint32_t kMaxPoolPages = 65536;

bool aligned(uint64_t address, uint64_t alignment) { return address % alignment == 0; }

}  // namespace

bool Verdict::allows(Status status) const {
  return std::find(allowed.begin(), allowed.end(), status) != allowed.end();
}

std::string Verdict::text() const {
  std::string text;
  for (Status status : allowed) {
    if (!text.empty()) text += " or ";
    text += status_name(status);
  }
  if (!detail.empty()) text += " (" + detail + ")";
  return text;
}

void RefModel::reset() {
  sequences_.fill(ModelSequence{});
  pages_.clear();
  used_.fill(0);
  for (auto& list : deferred_) list.clear();
  tree_live_.fill(false);
  slots_.clear();
  kept_drafts_.clear();
}

void RefModel::keep_draft(uint8_t tenant, const Descriptor& descriptor, const Operands& operands) {
  kept_drafts_[descriptor.seq()] = KeptDraft{tenant, descriptor, operands};
}

// Free the pages wholly beyond L at once, since the job that deferred them has retired
void RefModel::drop_draft(uint16_t seq) {
  ModelSequence& sequence = sequences_[seq];
  sequence.pending = 0;
  while (sequence.blocks.size() > blocks_for(sequence.length)) {
    auto page = pages_.find(sequence.blocks.back());
    sequence.blocks.pop_back();
    if (page == pages_.end() || page->second.count == 0 || --page->second.count != 0) continue;
    --used_[page->second.owner];
    pages_.erase(page);
  }
}

uint32_t RefModel::free_pages() const {
  uint64_t charged = 0;
  for (uint32_t used : used_) charged += used;
  return charged > config.pool_pages ? 0 : static_cast<uint32_t>(config.pool_pages - charged);
}

bool RefModel::tree_valid(const std::vector<int8_t>& parents) {
  if (parents.empty() || parents[0] != -1) return false;
  for (size_t node = 1; node < parents.size(); ++node) {
    if (parents[node] < 0 || static_cast<size_t>(parents[node]) >= node) return false;
  }
  return true;
}

// A range that runs past the 40-bit address space lies outside every window, whatever WIN_SIZE says
bool RefModel::in_window(uint8_t tenant, uint64_t address, uint64_t size) const {
  const TenantConfig& window = config.tenant[tenant];
  if (address > kAddressSpace || size > kAddressSpace - address) return false;
  return address >= window.window_base && address - window.window_base <= window.window_size &&
         size <= window.window_size - (address - window.window_base);
}

bool RefModel::pool_pages_allowed(uint32_t pages, bool engine_enabled) const {
  if (engine_enabled || pages < 1 || pages > kMaxPoolPages) return false;
  uint64_t reserves = 0;
  bool charged = false;
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    reserves += config.tenant[tenant].reserve;
    charged |= used_[tenant] != 0;
  }
  if (pages < reserves) return false;

  // Lower the pool only while no page is charged, since a charged page may lie above the new end
  return !charged || pages >= config.pool_pages;
}

bool RefModel::reserve_allowed(uint8_t tenant, uint32_t reserve) const {
  if (reserve > config.tenant[tenant].limit) return false;
  uint64_t promised = 0;
  for (unsigned index = 0; index < kTenants; ++index) {
    uint32_t held = index == tenant ? reserve : config.tenant[index].reserve;
    promised += std::max(used_[index], held);
  }
  return promised <= config.pool_pages;
}

Status RefModel::static_check(uint8_t tenant, const Descriptor& descriptor) const {
  uint8_t opcode = descriptor.opcode();
  if (opcode < kSeqNew || opcode > kFree) return kMalformedCommand;
  for (unsigned offset = 48; offset < kDescriptorBytes; ++offset) {
    if (descriptor.bytes[offset] != 0) return kMalformedCommand;
  }

  // Check unused fields are zero
  bool uses_grp = opcode == kTree;
  bool uses_arg = opcode == kSeqNew || opcode == kFork;
  bool uses_count = opcode == kAppend || opcode == kTree;
  unsigned addresses = opcode == kTree ? 5 : opcode == kAppend ? 2 : opcode == kFree ? 0 : 1;
  if (!uses_grp && descriptor.grp() != 0) return kMalformedCommand;
  if (!uses_arg && descriptor.arg() != 0) return kMalformedCommand;
  if (!uses_count && descriptor.count() != 0) return kMalformedCommand;
  for (unsigned index = addresses; index < 5; ++index) {
    if (descriptor.addr(index) != 0) return kMalformedCommand;
  }
  if (opcode != kAccept) {
    for (unsigned index = 0; index < addresses; ++index) {
      if (descriptor.addr(index) & kHighAddressBits) return kMalformedCommand;
    }
  }

  // Check numbers and ranges
  uint16_t seq = descriptor.seq();
  if (seq >= kSequences) return kMalformedCommand;
  if (opcode == kFork && descriptor.arg() >= kSequences) return kMalformedCommand;
  if (opcode == kSeqNew && descriptor.arg() >= kTenants) return kMalformedCommand;
  uint32_t count = descriptor.count();
  uint32_t grp = descriptor.grp();
  if (opcode == kAppend && (count < 1 || count > kMaxTokens)) return kMalformedCommand;
  if (opcode == kTree && (count < 1 || count > kMaxRows || grp < 1 || grp > kMaxRows ||
                          count * grp > kMaxRows)) {
    return kMalformedCommand;
  }

  // Check alignment and windows
  if (opcode == kAppend) {
    for (unsigned index = 0; index < 2; ++index) {
      uint64_t address = descriptor.addr(index);
      if (!aligned(address, kRowBytes)) return kMalformedCommand;
      if (!in_window(tenant, address, uint64_t{kRowBytes} * count)) return kMalformedCommand;
    }
  }
  if (opcode == kTree) {
    uint64_t rows = uint64_t{count} * grp;
    uint64_t par = descriptor.addr(0), q = descriptor.addr(1), kn = descriptor.addr(2);
    uint64_t vn = descriptor.addr(3), out = descriptor.addr(4);
    if (!aligned(par, 64) || !aligned(q, kRowBytes) || !aligned(kn, 4096) || !aligned(vn, 4096) ||
        !aligned(out, kRowBytes)) {
      return kMalformedCommand;
    }
    if (!in_window(tenant, par, count) || !in_window(tenant, q, kRowBytes * rows) ||
        !in_window(tenant, kn, uint64_t{kRowBytes} * count) ||
        !in_window(tenant, vn, uint64_t{kRowBytes} * count) || !in_window(tenant, out, kRowBytes * rows)) {
      return kMalformedCommand;
    }
  }
  if (opcode == kSeqNew || opcode == kFork) {
    uint64_t bt = descriptor.addr(0);
    if (!aligned(bt, kTableSlotBytes)) return kMalformedCommand;
    if (bt < config.table_base || bt - config.table_base >= uint64_t{kTableSlotBytes} * config.table_slots) {
      return kMalformedCommand;
    }
  }
  return kOk;
}

uint32_t RefModel::pages_needed(uint16_t seq, uint32_t rows, bool& copy_on_write) const {
  const ModelSequence& sequence = sequences_[seq];
  uint32_t end = sequence.length + sequence.pending;
  uint32_t pages = blocks_for(end + rows) - blocks_for(end);
  copy_on_write = false;
  if (end % kTokensPerPage != 0) {
    const ModelPage& last = pages_.at(sequence.blocks[end / kTokensPerPage]);
    if (last.count > 1) {
      copy_on_write = true;
      ++pages;
    }
  }
  return pages;
}

bool RefModel::grant(uint8_t tenant, uint32_t pages, int64_t used_shift,
                     const std::array<int64_t, kTenants>& shift, Status& status) const {
  std::array<int64_t, kTenants> used{};
  int64_t charged = 0;
  for (unsigned index = 0; index < kTenants; ++index) {
    used[index] = std::max<int64_t>(0, int64_t{used_[index]} + shift[index]);
  }
  used[tenant] = std::max<int64_t>(0, int64_t{used_[tenant]} + used_shift);
  if (used[tenant] + pages > config.tenant[tenant].limit) {
    status = kQuotaExceeded;
    return false;
  }
  used[tenant] += pages;
  int64_t reserves = 0;
  for (unsigned index = 0; index < kTenants; ++index) {
    charged += used[index];
    reserves += std::max<int64_t>(0, int64_t{config.tenant[index].reserve} - used[index]);
  }
  if (int64_t{config.pool_pages} - charged < reserves) {
    status = kPoolEmpty;
    return false;
  }
  status = kOk;
  return true;
}

Verdict RefModel::evaluate(uint8_t tenant, const Descriptor& descriptor, const Operands& operands,
                           const Uncertainty& uncertainty) const {
  Verdict verdict;
  auto finish = [&](Status status, const std::string& detail) {
    verdict.allowed.insert(verdict.allowed.begin(), status);
    verdict.detail = detail;
    return verdict;
  };

  // Check the descriptor alone
  Status status = static_check(tenant, descriptor);
  if (status != kOk) return finish(status, "decode step 1");

  uint8_t opcode = descriptor.opcode();
  uint16_t seq = descriptor.seq();
  const ModelSequence& sequence = sequences_[seq];

  // Check ownership
  if (opcode == kSeqNew) {
    if (descriptor.arg() != tenant) return finish(kForeignSequence, "ten is not the ring's tenant");
    if (sequence.live && sequence.owner != tenant) return finish(kForeignSequence, "seq owned by another tenant");
  } else if (!sequence.live || sequence.owner != tenant) {
    return finish(kForeignSequence, sequence.live ? "seq owned by another tenant" : "seq not live");
  }
  if (opcode == kFork) {
    const ModelSequence& child = sequences_[descriptor.arg()];
    if (child.live && child.owner != tenant) return finish(kForeignSequence, "new owned by another tenant");
  }

  // Check state after the wait
  verdict.reached_lock = true;
  if (opcode == kSeqNew && sequence.live) return finish(kMalformedCommand, "seq live");
  if (opcode == kFork && sequences_[descriptor.arg()].live) return finish(kMalformedCommand, "new live");
  if (opcode == kSeqNew || opcode == kFork) {
    uint32_t slot = static_cast<uint32_t>((descriptor.addr(0) - config.table_base) / kTableSlotBytes);
    bool held = slots_.count(slot) != 0;
    if (held && !uncertainty.slots_maybe_free.count(slot)) return finish(kMalformedCommand, "table slot in use");
    if (held || uncertainty.slots_maybe_held.count(slot)) {
      verdict.allowed.push_back(kMalformedCommand);
      verdict.detail = "table slot freed or taken by a command running at the same time";
    }
  }
  if ((opcode == kAppend || opcode == kFork || opcode == kTree) && sequence.pending != 0) {
    return finish(kMalformedCommand, "pending draft rows");
  }
  if ((opcode == kAppend || opcode == kTree) && sequence.length + descriptor.count() > kMaxTokens) {
    return finish(kMalformedCommand, "length limit");
  }
  if (opcode == kAccept) {
    uint64_t path = descriptor.addr(0);
    if (sequence.pending < 64 && (path >> sequence.pending) != 0) {
      return finish(kMalformedCommand, "path bit at or above S");
    }
  }
  if (opcode != kFree && sequence.table_fault) return finish(kAxiError, "table fault");
  if (opcode != kFree && uncertainty.fault_maybe) verdict.allowed.push_back(kAxiError);

  // Execute
  verdict.executes = true;
  Status result = kOk;
  if (opcode == kTree && uncertainty.setup_error_required) return finish(kAxiError, "parent or query read failed");
  if (opcode == kTree && !tree_valid(operands.parents)) return finish(kMalformedTree, "");
  if (opcode == kAppend || opcode == kTree) {
    verdict.pages_needed = pages_needed(seq, descriptor.count(), verdict.copy_on_write);
    if (verdict.pages_needed != 0) {
      // Reservations of other tenants running at the same time may come before or after this one
      const auto& more = uncertainty.used_more;
      std::array<int64_t, kTenants> less{};
      for (unsigned index = 0; index < kTenants; ++index) less[index] = -uncertainty.used_less[index];
      Status worst;
      grant(tenant, verdict.pages_needed, more[tenant], more, worst);
      result = worst;

      // Try every charge of the requester between its ends. A charge inside the range can fail on
      // the pool where the low end passes and the high end fails on the limit.
      const std::array<int64_t, kTenants>* ends[] = {&less, &more};
      for (int64_t shift = less[tenant]; shift <= more[tenant]; ++shift) {
        for (const auto* others : ends) {
          Status other;
          grant(tenant, verdict.pages_needed, shift, *others, other);
          if (other != result && !verdict.allows(other)) verdict.allowed.push_back(other);
        }
      }
    }
  }
  if (opcode == kFork) {
    for (uint32_t serial : sequence.blocks) {
      if (pages_.at(serial).count >= kMaxCount) {
        result = kCountOverflow;
        if (uncertainty.count_maybe_lower) verdict.allowed.push_back(kOk);
        break;
      }
    }
  }

  // A transfer fails only once the reservation is granted, and wins over a count overflow
  bool granted = result == kOk || result == kCountOverflow;
  if (uncertainty.axi_error_required && granted) {
    result = kAxiError;
  } else if (uncertainty.axi_error_possible || uncertainty.axi_error_required) {
    verdict.allowed.push_back(kAxiError);
  }
  verdict.allowed.erase(std::remove(verdict.allowed.begin(), verdict.allowed.end(), result),
                        verdict.allowed.end());
  if (uncertainty.axi_error_required) {
    verdict.allowed.erase(std::remove(verdict.allowed.begin(), verdict.allowed.end(), kOk),
                          verdict.allowed.end());
  }
  return finish(result, verdict.detail);
}

uint32_t RefModel::allocate(uint8_t tenant) {
  ModelPage page;
  page.serial = next_serial_++;
  page.owner = tenant;
  page.count = 1;
  ++used_[tenant];
  uint32_t serial = page.serial;
  pages_.emplace(serial, page);
  return serial;
}

void RefModel::release(uint32_t serial, Effect& effect) {
  ModelPage& page = pages_.at(serial);
  if (page.count == 0) return;
  if (--page.count != 0) return;
  effect.freed_pages.push_back(serial);
  if (tree_live_[page.owner]) {
    page.deferred = true;
    deferred_[page.owner].push_back(serial);
    return;
  }
  ++effect.released[page.owner];
  --used_[page.owner];
  pages_.erase(serial);
}

void RefModel::set_tree_live(uint8_t tenant, bool live) { tree_live_[tenant] = live; }

uint32_t RefModel::release_deferred(uint8_t tenant) {
  uint32_t count = 0;
  for (uint32_t serial : deferred_[tenant]) {
    auto found = pages_.find(serial);
    if (found == pages_.end() || found->second.count != 0) continue;
    --used_[tenant];
    pages_.erase(found);
    ++count;
  }
  deferred_[tenant].clear();
  return count;
}

void RefModel::write_row(uint16_t seq, uint32_t position, const Row& key, const Row& value) {
  ModelSequence& sequence = sequences_[seq];
  uint32_t block = position / kTokensPerPage;
  ModelPage& page = pages_.at(sequence.blocks.at(block));
  page.key[position % kTokensPerPage] = key;
  page.value[position % kTokensPerPage] = value;
}

void RefModel::copy_partial(uint16_t seq, uint8_t tenant, Effect& effect) {
  ModelSequence& sequence = sequences_[seq];
  uint32_t end = sequence.length + sequence.pending;
  uint32_t block = end / kTokensPerPage;
  uint32_t old_serial = sequence.blocks.at(block);
  uint32_t serial = allocate(tenant);
  ++effect.allocated[tenant];
  effect.new_pages.push_back(serial);
  effect.replaced_page = old_serial;
  ModelPage& copy = pages_.at(serial);
  const ModelPage& old = pages_.at(old_serial);
  for (uint32_t slot = 0; slot < end % kTokensPerPage; ++slot) {
    copy.key[slot] = old.key[slot];
    copy.value[slot] = old.value[slot];
  }
  sequence.blocks[block] = serial;
  release(old_serial, effect);
}

Effect RefModel::apply(uint8_t tenant, const Descriptor& descriptor, const Operands& operands,
                       Status status, bool copy_committed) {
  Effect effect;
  uint8_t opcode = descriptor.opcode();
  uint16_t seq = descriptor.seq();

  // Put back the draft rows of a TREE that aborted while this FREE was pending, when the FREE
  // fails. Its walk found them in the table, so S keeps the node count and the pages stay charged.
  auto kept = kept_drafts_.find(seq);
  if (opcode == kFree && kept != kept_drafts_.end()) {
    KeptDraft draft = kept->second;
    kept_drafts_.erase(kept);
    if (status != kOk) return apply(draft.tenant, draft.descriptor, draft.operands, kOk, false);
  }

  // Keep a committed copy-on-write of a failed command. Nothing else changes, so a FREE whose
  // walk read failed keeps the sequence, its slot and every count, and a failed ACCEPT keeps L,
  // S and the draft pages.
  if (status != kOk) {
    if ((opcode == kAppend || opcode == kTree) && copy_committed) copy_partial(seq, tenant, effect);
    return effect;
  }

  ModelSequence& sequence = sequences_[seq];
  switch (opcode) {
    case kSeqNew: {
      sequence = ModelSequence{};
      sequence.live = true;
      sequence.owner = tenant;
      sequence.slot = static_cast<uint32_t>((descriptor.addr(0) - config.table_base) / kTableSlotBytes);
      sequence.list_offset = static_cast<uint8_t>(seq % 16);
      slots_[sequence.slot] = seq;
      break;
    }
    case kAppend:
    case kTree: {
      bool copy_on_write = false;
      uint32_t rows = descriptor.count();
      pages_needed(seq, rows, copy_on_write);
      if (copy_on_write) copy_partial(seq, tenant, effect);
      uint32_t start = sequence.length;
      for (uint32_t row = 0; row < rows; ++row) {
        uint32_t position = start + row;
        if (position / kTokensPerPage >= sequence.blocks.size()) {
          uint32_t serial = allocate(tenant);
          ++effect.allocated[tenant];
          effect.new_pages.push_back(serial);
          sequence.blocks.push_back(serial);
        }
        write_row(seq, position, operands.key.at(row), operands.value.at(row));
      }
      if (opcode == kAppend) {
        sequence.length += rows;
      } else {
        sequence.pending = rows;
      }
      break;
    }
    case kFork: {
      ModelSequence& child = sequences_[descriptor.arg()];
      child = ModelSequence{};
      child.live = true;
      child.owner = sequence.owner;
      child.length = sequence.length;
      child.slot = static_cast<uint32_t>((descriptor.addr(0) - config.table_base) / kTableSlotBytes);
      child.list_offset = sequence.list_offset;
      child.blocks = sequence.blocks;
      for (uint32_t serial : child.blocks) ++pages_.at(serial).count;
      slots_[child.slot] = descriptor.arg();
      break;
    }
    case kAccept: {
      uint64_t path = descriptor.addr(0);
      uint32_t kept = 0;
      for (uint32_t node = 0; node < 64; ++node) {
        if (!(path >> node & 1)) continue;
        uint32_t from = sequence.length + node;
        uint32_t to = sequence.length + kept;
        Row key = key_at(seq, from);
        Row value = value_at(seq, from);
        write_row(seq, to, key, value);
        ++kept;
      }
      sequence.length += kept;
      sequence.pending = 0;
      while (sequence.blocks.size() > blocks_for(sequence.length)) {
        release(sequence.blocks.back(), effect);
        sequence.blocks.pop_back();
      }
      break;
    }
    case kFree: {
      for (uint32_t serial : sequence.blocks) release(serial, effect);
      slots_.erase(sequence.slot);
      sequence = ModelSequence{};
      break;
    }
    default:
      break;
  }
  return effect;
}

void RefModel::adopt_copy(uint16_t seq, uint32_t block, uint8_t tenant) {
  ModelSequence& sequence = sequences_[seq];
  uint32_t old_serial = sequence.blocks.at(block);
  uint32_t serial = allocate(tenant);
  ModelPage& copy = pages_.at(serial);
  const ModelPage& old = pages_.at(old_serial);
  copy.key = old.key;
  copy.value = old.value;
  sequence.blocks[block] = serial;
  Effect effect;
  release(old_serial, effect);
}

bool RefModel::undo_copy(uint16_t seq, uint32_t block, uint32_t old_serial) {
  ModelSequence& sequence = sequences_[seq];
  auto old = pages_.find(old_serial);
  if (old == pages_.end() || old->second.count == 0) return false;
  uint32_t serial = sequence.blocks.at(block);
  const ModelPage& copy = pages_.at(serial);
  old->second.key = copy.key;
  old->second.value = copy.value;
  ++old->second.count;
  sequence.blocks[block] = old_serial;
  Effect effect;
  release(serial, effect);
  return true;
}

uint16_t RefModel::completion_length(const Descriptor& descriptor) const {
  uint16_t seq = descriptor.seq();
  if (seq >= kSequences || !sequences_[seq].live) return 0;
  return static_cast<uint16_t>(sequences_[seq].length);
}

const Row& RefModel::key_at(uint16_t seq, uint32_t position) const {
  const ModelSequence& sequence = sequences_[seq];
  return pages_.at(sequence.blocks.at(position / kTokensPerPage)).key[position % kTokensPerPage];
}

const Row& RefModel::value_at(uint16_t seq, uint32_t position) const {
  const ModelSequence& sequence = sequences_[seq];
  return pages_.at(sequence.blocks.at(position / kTokensPerPage)).value[position % kTokensPerPage];
}

std::string RefModel::check_accounting() const {
  std::map<uint32_t, uint32_t> references;
  for (unsigned seq = 0; seq < kSequences; ++seq) {
    const ModelSequence& sequence = sequences_[seq];
    if (!sequence.live) continue;
    if (sequence.blocks.size() != blocks_for(sequence.length + sequence.pending)) {
      return "seq " + std::to_string(seq) + " has " + std::to_string(sequence.blocks.size()) +
             " blocks for " + std::to_string(sequence.length + sequence.pending) + " positions";
    }
    for (uint32_t serial : sequence.blocks) ++references[serial];
  }
  std::array<uint32_t, kTenants> charged{};
  for (const auto& entry : pages_) {
    const ModelPage& page = entry.second;
    uint32_t expected = references.count(entry.first) ? references[entry.first] : 0;
    if (page.count != expected) {
      return "model page " + std::to_string(entry.first) + " count " + std::to_string(page.count) +
             " but " + std::to_string(expected) + " references";
    }
    if (page.count == 0 && !page.deferred) return "model page " + std::to_string(entry.first) + " leaked";
    ++charged[page.owner];
  }
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    if (charged[tenant] != used_[tenant]) {
      return "tenant " + std::to_string(tenant) + " charged " + std::to_string(charged[tenant]) +
             " pages but used is " + std::to_string(used_[tenant]);
    }
  }
  return "";
}

}  // namespace yr
