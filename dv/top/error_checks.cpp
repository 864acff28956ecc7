// Error-path checks of the testbench
#include "testbench.h"

#include <memory>
#include <string>
#include <vector>

#include "yr_regs.h"

namespace yr {

namespace {

bool inside(uint64_t base, uint64_t bytes, uint64_t address) { return address >= base && address - base < bytes; }

}  // namespace

// A failed parent or query read of this TREE, made while it ran
bool Testbench::setup_error(const Command& command) const {
  const Descriptor& descriptor = command.descriptor;
  if (descriptor.opcode() != kTree) return false;
  uint64_t par = descriptor.addr(0) & ~uint64_t{kBeatBytes - 1};
  uint64_t par_bytes = descriptor.addr(0) % kBeatBytes + descriptor.count();
  uint64_t query_bytes = uint64_t{kRowBytes} * descriptor.count() * descriptor.grp();
  for (const ErrorEvent& event : error_events_) {
    if (!event.read || event.cycle < command.submit_cycle || event.cycle > command.done_cycle) continue;
    uint64_t last = event.address + event.bytes - 1;
    bool parent = inside(par, par_bytes, event.address) || inside(par, par_bytes, last) ||
                  (event.address <= par && last >= par);
    bool query = inside(descriptor.addr(1), query_bytes, event.address) ||
                 inside(descriptor.addr(1), query_bytes, last) ||
                 (event.address <= descriptor.addr(1) && last >= descriptor.addr(1));
    if (parent || query) return true;
  }
  return false;
}

// Mark the running TREE whose output range a write reaches, when no other running TREE shares it
void Testbench::note_output_write(uint64_t address, uint64_t bytes) {
  std::vector<Command*> writers;
  for (Ring& ring : rings_) {
    for (auto& entry : ring.in_flight) {
      Command& command = *entry.second;
      const Descriptor& descriptor = command.descriptor;
      if (descriptor.opcode() != kTree) continue;
      uint64_t out_bytes = uint64_t{kRowBytes} * descriptor.count() * descriptor.grp();
      if (address < descriptor.addr(4) + out_bytes && descriptor.addr(4) < address + bytes) {
        writers.push_back(&command);
      }
    }
  }
  if (writers.size() == 1) writers.front()->output_written = true;
}

// Only a TREE that ends with OK or AXI_ERROR may have written its output
void Testbench::check_output_untouched(const Command& command, Status status, const std::string& name) {
  if (command.descriptor.opcode() != kTree || !command.output_written) return;
  if (status == kOk || status == kAxiError) return;
  fail(name + ": output rows written by a TREE that completed with " + status_name(status));
}

// A failed write of a table slot that a running FORK names and no live sequence holds is the
// FORK's child table, which fails the FORK and sets no table fault
bool Testbench::child_table_write(const WriteEvent& event, uint32_t slot) {
  if (model_.slot_held(slot)) return false;
  const ModelConfig& config = setup_.model;
  uint64_t slot_base = config.table_base + uint64_t{kTableSlotBytes} * slot;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Descriptor& descriptor = entry.second->descriptor;
      if (descriptor.opcode() != kFork || descriptor.addr(0) != slot_base) continue;
      if (event.response != kRespOkay) {
        uint64_t bytes = uint64_t{kBeatBytes} * event.beats - event.address % kBeatBytes;
        error_events_.push_back(ErrorEvent{event.cycle, false, event.address, static_cast<unsigned>(bytes)});
        note("child table write of FORK seq " + std::to_string(descriptor.seq()) + " failed");
      }
      return true;
    }
  }
  return false;
}

// Count the reads of each running TREE's parent array, which the engine reads once, at setup
void Testbench::count_parent_reads(uint64_t address, uint64_t bytes, const std::string& where) {
  for (Ring& ring : rings_) {
    for (auto& entry : ring.in_flight) {
      Command& command = *entry.second;
      const Descriptor& descriptor = command.descriptor;
      if (descriptor.opcode() != kTree) continue;
      if (address >= descriptor.addr(0) + descriptor.count() || descriptor.addr(0) >= address + bytes) continue;
      ++command.parent_reads;
      if (parents_once_ && command.parent_reads > 1) {
        fail(where + ": parent array of the TREE of line " + std::to_string(command.line) + " read " +
             std::to_string(command.parent_reads) + " times");
      }
    }
  }
}

// A TREE that aborts while FREE of its READING sequence is pending leaves its draft pages to that
// FREE. Keep the job until the FREE ends, since a FREE whose walk fails leaves them in the table.
// A job that fails before its draft rows are written never makes the sequence READING, and then
// releases them itself while the FREE waits. The ports do not show which came first.
void Testbench::keep_aborted_draft(const Command& command, const Ring& ring) {
  const Descriptor& descriptor = command.descriptor;
  if (descriptor.opcode() != kTree || command.status != kAxiError) return;
  for (const auto& entry : ring.in_flight) {
    const Command& other = *entry.second;
    if (other.descriptor.opcode() != kFree || other.descriptor.seq() != descriptor.seq()) continue;
    if (other.serial < command.serial || other.descriptor_beat_cycle == 0) continue;
    model_.keep_draft(command.tenant, descriptor, command.operands);
    kept_drafts_[descriptor.seq()] = std::make_shared<Command>(command);
    note("TREE seq " + std::to_string(descriptor.seq()) + " aborted with FREE of line " + std::to_string(other.line) +
         " pending, which owns its draft pages if it found the sequence READING");
    return;
  }
}

// Learn the draft pages that a failed FREE left in the table
void Testbench::learn_kept_draft(const Command& command, uint32_t length_before) {
  uint16_t seq = command.descriptor.seq();
  if (command.descriptor.opcode() != kFree) return;
  auto kept = kept_drafts_.find(seq);
  if (kept == kept_drafts_.end()) return;
  std::shared_ptr<Command> tree = kept->second;
  kept_drafts_.erase(kept);
  if (command.status == kOk) return;
  const ModelSequence& sequence = model_.sequence(seq);
  note("FREE seq " + std::to_string(seq) + " failed, so the sequence keeps " + std::to_string(sequence.pending) +
       " draft rows of the aborted TREE, unless the TREE released them before the FREE was dispatched");
  unsure_drafts_.insert(seq);
  if (!learn_pages(*tree, length_before, length_before + sequence.pending, command.effect, true)) {
    settle_draft(seq, true, "its draft pages no longer hold the draft rows");
  }
}

// A draft page of such a sequence may already be free in the engine
bool Testbench::unsure_draft_page(uint32_t serial) const {
  for (uint16_t seq : unsure_drafts_) {
    const ModelSequence& sequence = model_.sequence(seq);
    for (uint32_t block = RefModel::blocks_for(sequence.length); block < sequence.blocks.size(); ++block) {
      if (sequence.blocks[block] == serial) return true;
    }
  }
  return false;
}

// Take the draft rows as kept, or as released by the aborted TREE
void Testbench::settle_draft(uint16_t seq, bool released, const std::string& reason) {
  if (!unsure_drafts_.erase(seq)) return;
  if (released) model_.drop_draft(seq);
  note("seq " + std::to_string(seq) + (released ? " lost" : " kept") + " the draft rows of its aborted TREE, since " +
       reason);
}

// A draft page that another command has taken was released by the aborted TREE
void Testbench::settle_moved_drafts() {
  std::vector<uint16_t> moved;
  for (uint16_t seq : unsure_drafts_) {
    const ModelSequence& sequence = model_.sequence(seq);
    for (uint32_t block = RefModel::blocks_for(sequence.length); block < sequence.blocks.size(); ++block) {
      uint32_t serial = sequence.blocks[block];
      int32_t physical = model_.pages().at(serial).physical;
      if (physical < 0) continue;
      auto holder = physical_.find(static_cast<uint32_t>(physical));
      if (holder != physical_.end() && holder->second != serial) moved.push_back(seq);
    }
  }
  for (uint16_t seq : moved) settle_draft(seq, true, "another command took one of its draft pages");
}

// Read the count of one draft page wholly beyond L of each such sequence. Return true while the
// reads are outstanding.
bool Testbench::probe_unsure_drafts() {
  bool started = false;
  std::vector<uint16_t> blind;
  for (uint16_t seq : unsure_drafts_) {
    const ModelSequence& sequence = model_.sequence(seq);
    uint32_t block = RefModel::blocks_for(sequence.length);
    if (block >= sequence.blocks.size() || model_.pages().at(sequence.blocks[block]).physical < 0) {
      blind.push_back(seq);
      continue;
    }
    const ModelPage& page = model_.pages().at(sequence.blocks[block]);
    uint32_t physical = static_cast<uint32_t>(page.physical);
    uint32_t expected = page.count | uint32_t{page.owner} << YR_DBG_PAGE_INFO_OWNER_SHIFT;
    started = true;
    read_page_info(physical, [this, seq, physical, expected](uint32_t info) {
      uint32_t mask = YR_DBG_PAGE_INFO_COUNT_MASK | YR_DBG_PAGE_INFO_OWNER_MASK;
      settle_draft(seq, (info & mask) != expected,
                   "page " + std::to_string(physical) + " reads count " + std::to_string(info & 0xff));
    });
  }

  // Draft rows that share the last page of L leave no count behind, and nothing follows to tell
  for (uint16_t seq : blind) settle_draft(seq, false, "no page of its own tells otherwise");
  return started;
}

// Take the draft rows of a failed ACCEPT as memory holds them. The failed row moves leave them
// undefined, and a later ACCEPT or TREE must see the same rows as the engine.
void Testbench::adopt_failed_accept(const Command& command) {
  const Descriptor& descriptor = command.descriptor;
  uint16_t seq = descriptor.seq();
  if (descriptor.opcode() != kAccept || command.status != kAxiError || seq >= kSequences) return;
  const ModelSequence& sequence = model_.sequence(seq);
  if (!sequence.live || sequence.pending == 0) return;
  uint32_t end = sequence.length + sequence.pending;
  for (uint32_t position = sequence.length; position < end; ++position) {
    ModelPage& page = model_.page(sequence.blocks.at(position / kTokensPerPage));
    if (page.physical < 0) {
      fail("ACCEPT seq " + std::to_string(seq) + " (line " + std::to_string(command.line) + "): draft position " +
           std::to_string(position) + " has no known page");
      return;
    }
    uint64_t base = setup_.model.pool_base + uint64_t{kPageBytes} * static_cast<uint32_t>(page.physical);
    uint32_t slot = position % kTokensPerPage;
    memory_.read(base + kRowBytes * slot, page.key[slot].data(), kRowBytes);
    memory_.read(base + kPageBytes / 2 + kRowBytes * slot, page.value[slot].data(), kRowBytes);
  }
  note("ACCEPT seq " + std::to_string(seq) + " failed, so its " + std::to_string(sequence.pending) +
       " draft rows are taken as memory holds them");
}

}  // namespace yr
