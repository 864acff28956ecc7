// Device memory model
#include "memory.h"

#include <algorithm>
#include <cstring>
#include <sstream>

namespace yr {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

}  // namespace

uint8_t SparseMemory::background(uint64_t address) {
  uint64_t mixed = address * 0x9e3779b97f4a7c15ull;
  mixed ^= mixed >> 29;
  return static_cast<uint8_t>(mixed >> 17);
}

SparseMemory::Page& SparseMemory::page(uint64_t number) {
  auto& slot = pages_[number];
  if (!slot) {
    slot = std::make_unique<Page>(kPageBytes);
    for (uint64_t offset = 0; offset < kPageBytes; ++offset) {
      (*slot)[offset] = background(number * kPageBytes + offset);
    }
  }
  return *slot;
}

void SparseMemory::read(uint64_t address, uint8_t* data, size_t size) const {
  size_t index = 0;
  while (index < size) {
    uint64_t byte_address = (address + index) & kAddressMask;
    uint64_t offset = byte_address % kPageBytes;
    size_t chunk = std::min<size_t>(size - index, kPageBytes - offset);
    auto found = pages_.find(byte_address / kPageBytes);
    if (found == pages_.end()) {
      for (size_t part = 0; part < chunk; ++part) data[index + part] = background(byte_address + part);
    } else {
      std::memcpy(data + index, found->second->data() + offset, chunk);
    }
    index += chunk;
  }
}

void SparseMemory::write(uint64_t address, const uint8_t* data, size_t size) {
  size_t index = 0;
  while (index < size) {
    uint64_t byte_address = (address + index) & kAddressMask;
    uint64_t offset = byte_address % kPageBytes;
    size_t chunk = std::min<size_t>(size - index, kPageBytes - offset);
    std::memcpy(page(byte_address / kPageBytes).data() + offset, data + index, chunk);
    index += chunk;
  }
}

void SparseMemory::write_masked(uint64_t address, const uint8_t* data, uint32_t strobe,
                                unsigned lanes) {
  for (unsigned lane = 0; lane < lanes; ++lane) {
    if (strobe >> lane & 1) {
      write(address + lane, data + lane, 1);
    }
  }
}

void SparseMemory::fill(uint64_t address, uint8_t value, size_t size) {
  std::vector<uint8_t> bytes(size, value);
  write(address, bytes.data(), size);
}

uint64_t SparseMemory::read64(uint64_t address) const {
  uint8_t bytes[8];
  read(address, bytes, 8);
  uint64_t value = 0;
  for (int index = 7; index >= 0; --index) value = value << 8 | bytes[index];
  return value;
}

uint32_t SparseMemory::read32(uint64_t address) const {
  return static_cast<uint32_t>(read64(address));
}

uint16_t SparseMemory::read16(uint64_t address) const {
  uint8_t bytes[2];
  read(address, bytes, 2);
  return static_cast<uint16_t>(bytes[0] | bytes[1] << 8);
}

void SparseMemory::write64(uint64_t address, uint64_t value) {
  uint8_t bytes[8];
  for (int index = 0; index < 8; ++index) bytes[index] = static_cast<uint8_t>(value >> 8 * index);
  write(address, bytes, 8);
}

void SparseMemory::write32(uint64_t address, uint32_t value) {
  uint8_t bytes[4];
  for (int index = 0; index < 4; ++index) bytes[index] = static_cast<uint8_t>(value >> 8 * index);
  write(address, bytes, 4);
}

bool SparseMemory::touched(uint64_t address) const {
  return pages_.count((address & kAddressMask) / kPageBytes) != 0;
}

AxiMemory::AxiMemory(SparseMemory& memory, uint64_t seed)
    : memory_(memory), random_(seed * 0x2545f4914f6cdd1dull + 7) {}

void AxiMemory::violation(const std::string& text) {
  violations_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

bool AxiMemory::chance(unsigned percent) {
  return percent != 0 && random_() % 100 < percent;
}

unsigned AxiMemory::latency(unsigned low, unsigned high) {
  if (high <= low) return low;
  return low + static_cast<unsigned>(random_() % (high - low + 1));
}

uint64_t AxiMemory::beat_address(uint64_t address, unsigned beat) {
  return beat == 0 ? address : (address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beat;
}

unsigned AxiMemory::outstanding_writes() const {
  unsigned count = 0;
  for (bool busy : write_id_busy_) count += busy;
  return count;
}

void AxiMemory::reset() {
  reads_.clear();
  write_addresses_.clear();
  early_beats_.clear();
  write_responses_.clear();
  current_read_ = -1;
  current_write_ = -1;
  std::fill(std::begin(read_id_busy_), std::end(read_id_busy_), false);
  std::fill(std::begin(write_id_busy_), std::end(write_id_busy_), false);
  in_ = ManagerIn{};
  last_valid_ = false;
}

void AxiMemory::check_stable(const ManagerOut& out) {
  if (last_out_.arvalid && !last_in_.arready) {
    if (!out.arvalid) {
      violation("ARVALID dropped before ARREADY");
    } else if (out.arid != last_out_.arid || out.araddr != last_out_.araddr ||
               out.arlen != last_out_.arlen || out.arsize != last_out_.arsize ||
               out.arburst != last_out_.arburst || out.arprot != last_out_.arprot ||
               out.arcache != last_out_.arcache || out.arqos != last_out_.arqos) {
      violation("AR payload changed while ARVALID waited for ARREADY");
    }
  }
  if (last_out_.awvalid && !last_in_.awready) {
    if (!out.awvalid) {
      violation("AWVALID dropped before AWREADY");
    } else if (out.awid != last_out_.awid || out.awaddr != last_out_.awaddr ||
               out.awlen != last_out_.awlen || out.awsize != last_out_.awsize ||
               out.awburst != last_out_.awburst || out.awprot != last_out_.awprot ||
               out.awcache != last_out_.awcache || out.awqos != last_out_.awqos) {
      violation("AW payload changed while AWVALID waited for AWREADY");
    }
  }
  if (last_out_.wvalid && !last_in_.wready) {
    if (!out.wvalid) {
      violation("WVALID dropped before WREADY");
    } else if (out.wdata != last_out_.wdata || out.wstrb != last_out_.wstrb ||
               out.wlast != last_out_.wlast) {
      violation("W payload changed while WVALID waited for WREADY");
    }
  }
}

bool AxiMemory::check_burst(const char* channel, uint8_t id, uint64_t address, uint8_t length,
                            uint8_t size, uint8_t burst) {
  std::string where = std::string(channel) + " id " + std::to_string(id) + " address " +
                      hex(address) + " len " + std::to_string(length);
  bool ok = true;
  if (burst != kBurstIncr) {
    violation(where + ": burst type " + std::to_string(burst) + " is not INCR");
    ok = false;
  }
  if (size != 5) {
    violation(where + ": size " + std::to_string(size) + " is not 32 bytes");
    ok = false;
  }
  if (length >= kMaxBurstBeats) {
    violation(where + ": more than 64 beats");
    ok = false;
  }
  uint64_t last_byte = (address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * (length + 1) - 1;
  if ((last_byte >> 12) != (address >> 12)) {
    violation(where + ": burst crosses a 4 KiB boundary");
    ok = false;
  }
  return ok;
}

uint8_t AxiMemory::error_response(bool read, uint64_t address, unsigned beats, int* beat) {
  uint64_t end = (address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beats;
  uint8_t response = kRespOkay;
  for (auto& rule : errors_) {
    if (rule.spent || (read ? !rule.on_read : !rule.on_write)) continue;
    if (end <= rule.low || address >= rule.high) continue;
    if (rule.count != 0) {
      if (++rule.seen != rule.count) continue;
      rule.spent = true;
    }
    if (response == kRespOkay) {
      response = rule.response;
      if (beat) *beat = rule.beat == kMiddleBeat ? static_cast<int>(beats / 2) : rule.beat;
    }
  }
  if (response != kRespOkay) ++errors_injected_;
  return response;
}

bool AxiMemory::hold_match(bool read, uint64_t address, unsigned beats) {
  uint64_t end = (address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beats;
  bool held = false;
  for (auto& rule : holds_) {
    if (rule.spent || rule.on_read != read || end <= rule.low || address >= rule.high) continue;
    if (++rule.seen != std::max(rule.count, 1u)) continue;
    rule.spent = true;
    held = true;
  }
  return held;
}

unsigned AxiMemory::release_holds(uint64_t low, uint64_t high) {
  auto overlaps = [&](uint64_t address, unsigned beats) {
    uint64_t end = (address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beats;
    return address < high && low < end;
  };
  unsigned released = 0;
  for (auto& burst : reads_) {
    if (!burst.held || !overlaps(burst.address, burst.beats)) continue;
    burst.held = false;
    burst.ready_cycle = std::max(burst.ready_cycle, cycle_ + latency(settings_.read_latency_min, settings_.read_latency_max));
    ++released;
  }
  for (auto* queue : {&write_addresses_, &write_responses_}) {
    for (auto& burst : *queue) {
      if (!burst.held || !overlaps(burst.address, burst.beats)) continue;
      burst.held = false;
      if (burst.data_done) {
        burst.ready_cycle = std::max(burst.ready_cycle,
                                     cycle_ + latency(settings_.write_latency_min, settings_.write_latency_max));
      }
      ++released;
    }
  }
  for (auto& rule : holds_) {
    if (rule.low < high && low < rule.high) rule.spent = true;
  }
  return released;
}

unsigned AxiMemory::held_bursts() const {
  unsigned count = 0;
  for (const auto& burst : reads_) count += burst.held;
  for (const auto& burst : write_addresses_) count += burst.held;
  for (const auto& burst : write_responses_) count += burst.held;
  return count;
}

void AxiMemory::accept_read(const ManagerOut& out) {
  check_burst("AR", out.arid, out.araddr, out.arlen, out.arsize, out.arburst);
  uint8_t id = out.arid % kReadIds;
  if (read_id_busy_[id]) {
    violation("AR id " + std::to_string(id) + " reused before its last R beat");
  }
  read_id_busy_[id] = true;

  ReadBurst burst;
  burst.id = id;
  burst.address = out.araddr & kAddressMask;
  burst.beats = std::min<unsigned>(out.arlen + 1u, kMaxBurstBeats);
  burst.ready_cycle = cycle_ + latency(settings_.read_latency_min, settings_.read_latency_max);
  burst.attributes = AccessAttributes{out.arprot, out.arcache, out.arqos, read_valid_cycle_};
  burst.held = hold_match(true, burst.address, burst.beats);
  burst.response = error_response(true, burst.address, burst.beats, &burst.error_beat);
  burst.data.resize(burst.beats);
  for (unsigned beat = 0; beat < burst.beats; ++beat) {
    uint64_t aligned = beat_address(burst.address, beat) & ~uint64_t{kBeatBytes - 1};
    bool good = burst.response == kRespOkay || (burst.error_beat >= 0 && static_cast<int>(beat) != burst.error_beat);
    if (good) {
      memory_.read(aligned, burst.data[beat].data(), kBeatBytes);
    } else {
      for (auto& byte : burst.data[beat]) byte = static_cast<uint8_t>(random_());
    }
  }
  ++read_bursts_;
  if (on_read) {
    on_read(ReadEvent{cycle_, id, burst.address, burst.beats, burst.response, burst.ready_cycle, burst.attributes});
  }
  reads_.push_back(std::move(burst));
}

void AxiMemory::accept_write_address(const ManagerOut& out) {
  check_burst("AW", out.awid, out.awaddr, out.awlen, out.awsize, out.awburst);
  uint8_t id = out.awid % kWriteIds;
  if (write_id_busy_[id]) {
    violation("AW id " + std::to_string(id) + " reused before its B response");
  }
  write_id_busy_[id] = true;

  WriteBurst burst;
  burst.id = id;
  burst.address = out.awaddr & kAddressMask;
  burst.beats = std::min<unsigned>(out.awlen + 1u, kMaxBurstBeats);
  burst.attributes = AccessAttributes{out.awprot, out.awcache, out.awqos, write_valid_cycle_};
  burst.held = hold_match(false, burst.address, burst.beats);
  write_addresses_.push_back(std::move(burst));
  pair_write_data();
}

void AxiMemory::accept_write_data(const WriteBeat& beat) {
  early_beats_.push_back(beat);
  pair_write_data();
}

void AxiMemory::pair_write_data() {
  while (!early_beats_.empty() && !write_addresses_.empty()) {
    WriteBurst& burst = write_addresses_.front();
    WriteBeat beat = early_beats_.front();
    early_beats_.pop_front();
    unsigned index = static_cast<unsigned>(burst.data.size());
    bool last = index + 1 == burst.beats;
    if (beat.last != last) {
      violation("AW id " + std::to_string(burst.id) + " address " + hex(burst.address) +
                ": WLAST " + (beat.last ? "on" : "missing on") + " beat " +
                std::to_string(index) + " of " + std::to_string(burst.beats));
    }
    if (index == 0) {
      uint32_t below = (1u << (burst.address % kBeatBytes)) - 1;
      if (beat.strobe & below) {
        violation("W strobe below the start address of an unaligned burst at " +
                  hex(burst.address));
      }
    }
    burst.data.push_back(beat.data);
    burst.strobe.push_back(beat.strobe);
    if (last || beat.last) {
      finish_write(burst);
      write_addresses_.pop_front();
    }
  }
}

void AxiMemory::finish_write(WriteBurst& burst) {
  burst.data_done = true;

  // Report the data in address order, before the response
  if (on_write_data) {
    on_write_data(WriteEvent{cycle_, burst.id, burst.address, burst.beats, kRespOkay, burst.data, burst.strobe,
                             burst.attributes});
  }
  burst.ready_cycle = cycle_ + latency(settings_.write_latency_min, settings_.write_latency_max);
  burst.response = error_response(false, burst.address, burst.beats);
  write_responses_.push_back(std::move(burst));
}

void AxiMemory::plan_read_data() {
  // Hold a beat that the engine did not take
  if (in_.rvalid && current_read_ >= 0) return;
  in_.rvalid = false;
  current_read_ = -1;
  if (reads_.empty() || chance(settings_.r_stall_percent)) return;

  std::vector<int> ready;
  for (size_t index = 0; index < reads_.size(); ++index) {
    const ReadBurst& burst = reads_[index];
    if (burst.held || burst.ready_cycle > cycle_) continue;
    // Without interleaving a started burst runs to its end
    if (!settings_.interleave && burst.next != 0) {
      ready.assign(1, static_cast<int>(index));
      break;
    }
    ready.push_back(static_cast<int>(index));
  }
  if (ready.empty()) return;
  int chosen = settings_.interleave ? ready[random_() % ready.size()] : ready.front();
  if (!settings_.interleave && settings_.read_ready_order && reads_[chosen].next == 0) {
    for (int index : ready) {
      if (reads_[index].ready_cycle < reads_[chosen].ready_cycle) chosen = index;
    }
  }

  const ReadBurst& burst = reads_[chosen];
  current_read_ = chosen;
  in_.rvalid = true;
  in_.rid = burst.id;
  in_.rdata = burst.data[burst.next];
  bool failed = burst.error_beat < 0 || static_cast<int>(burst.next) == burst.error_beat;
  in_.rresp = failed ? burst.response : kRespOkay;
  in_.rlast = burst.next + 1 == burst.beats;
}

void AxiMemory::plan_write_response() {
  if (in_.bvalid && current_write_ >= 0) return;
  in_.bvalid = false;
  current_write_ = -1;

  std::vector<int> ready;
  for (size_t index = 0; index < write_responses_.size(); ++index) {
    const WriteBurst& burst = write_responses_[index];
    if (!burst.held && burst.ready_cycle <= cycle_) ready.push_back(static_cast<int>(index));
  }
  if (ready.empty()) return;
  int chosen = settings_.reorder_b ? ready[random_() % ready.size()] : ready.front();

  // Commit the data when the response is issued
  WriteBurst& burst = write_responses_[chosen];
  if (burst.response == kRespOkay) {
    for (unsigned beat = 0; beat < burst.data.size(); ++beat) {
      uint64_t aligned = beat_address(burst.address, beat) & ~uint64_t{kBeatBytes - 1};
      memory_.write_masked(aligned, burst.data[beat].data(), burst.strobe[beat], kBeatBytes);
    }
  }
  if (on_write) {
    on_write(WriteEvent{cycle_, burst.id, burst.address, burst.beats, burst.response, burst.data,
                        burst.strobe, burst.attributes});
  }
  current_write_ = chosen;
  in_.bvalid = true;
  in_.bid = burst.id;
  in_.bresp = burst.response;
}

void AxiMemory::step(const ManagerOut& out, ResetPhase phase, uint64_t cycles_running) {
  ++cycle_;

  // Check quiet outputs in reset and leave every transaction behind
  if (phase != ResetPhase::kRunning) {
    if (out.arvalid || out.awvalid || out.wvalid || out.rready || out.bready) {
      violation(std::string("manager valid or ready output high ") +
                (phase == ResetPhase::kAsserted ? "in reset" : "in the reset synchronizer cycles"));
    }
    reset();

    // Offer every ready from the first cycle after reset, so an early request would be taken
    if (phase == ResetPhase::kSynchronizing) {
      in_.arready = true;
      in_.awready = true;
      in_.wready = true;
    }
    return;
  }

  // Check the ready outputs held high two cycles after the reset window
  if (cycles_running >= 2 && (!out.rready || !out.bready)) {
    violation(std::string(out.rready ? "BREADY" : "RREADY") + " low outside reset");
  }
  if (last_valid_) check_stable(out);

  // Note where each address valid rises, a new burst after a handshake included
  bool read_waiting = last_valid_ && last_out_.arvalid && !last_in_.arready;
  bool write_waiting = last_valid_ && last_out_.awvalid && !last_in_.awready;
  if (out.arvalid && !read_waiting) read_valid_cycle_ = cycle_;
  if (out.awvalid && !write_waiting) write_valid_cycle_ = cycle_;

  // Take the transfers of this edge
  if (out.arvalid && in_.arready) accept_read(out);
  if (out.awvalid && in_.awready) accept_write_address(out);
  if (out.wvalid && in_.wready) accept_write_data(WriteBeat{out.wdata, out.wstrb, out.wlast});
  if (in_.rvalid && out.rready) {
    ReadBurst& burst = reads_[current_read_];
    ++read_beats_;
    if (++burst.next == burst.beats) {
      if (burst.response != kRespOkay) ++error_responses_;
      read_id_busy_[burst.id] = false;
      reads_.erase(reads_.begin() + current_read_);
    }
    current_read_ = -1;
    in_.rvalid = false;
  }
  if (in_.bvalid && out.bready) {
    if (in_.bresp != kRespOkay) ++error_responses_;
    write_id_busy_[write_responses_[current_write_].id] = false;
    write_responses_.erase(write_responses_.begin() + current_write_);
    current_write_ = -1;
    in_.bvalid = false;
  }
  if (write_addresses_.size() + write_responses_.size() > kWriteIds) {
    violation("more than 8 writes outstanding");
  }
  last_out_ = out;
  last_in_ = in_;
  last_valid_ = true;

  // Drive the next cycle
  in_.arready = !chance(settings_.ar_stall_percent);
  in_.awready = !chance(settings_.aw_stall_percent) && (!settings_.aw_waits_for_data || !early_beats_.empty());
  in_.wready = !chance(settings_.w_stall_percent) && early_beats_.size() < 4 * kMaxBurstBeats &&
               (!settings_.w_waits_for_address || !write_addresses_.empty());
  plan_read_data();
  plan_write_response();
}

}  // namespace yr
