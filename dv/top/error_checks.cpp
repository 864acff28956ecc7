// Error-path checks of the testbench
#include "testbench.h"

#include <memory>
#include <string>
#include <vector>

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
         " pending, which now owns its draft pages");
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
       " draft rows of the aborted TREE");
  learn_pages(*tree, length_before, length_before + sequence.pending, command.effect);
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
