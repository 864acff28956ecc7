// Memory model self-test
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "memory.h"

using namespace yr;

namespace {

int failures = 0;

void expect(bool condition, const std::string& text) {
  std::printf("memory-selftest: %s %s\n", condition ? "PASS" : "FAIL", text.c_str());
  if (!condition) ++failures;
}

bool has_violation(const AxiMemory& memory, const std::string& fragment) {
  for (const auto& text : memory.violations()) {
    if (text.find(fragment) != std::string::npos) return true;
  }
  return false;
}

// Random legal manager with a shadow copy of the memory
class Exerciser {
 public:
  Exerciser(AxiMemory& memory, uint64_t seed) : memory_(memory), random_(seed) {
    memory_.on_read = [this](const ReadEvent& event) { ready_cycle_[event.id] = event.ready_cycle; };
  }

  uint64_t base = 0x40'0000'0000ull;
  uint64_t span = 64 * 1024;
  unsigned issue_percent = 60;

  void step() {
    ManagerIn in = memory_.in();
    memory_.step(out_, ResetPhase::kRunning, cycle_);
    observe(in);
    plan();
    ++cycle_;
  }

  void run(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles; ++index) step();
  }

  void drain(uint64_t limit) {
    issue_percent = 0;
    for (uint64_t index = 0; index < limit && busy(); ++index) step();
  }

  bool busy() const {
    return !reads_.empty() || !writes_.empty() || out_.arvalid || out_.awvalid || !wqueue_.empty();
  }

  uint64_t data_errors = 0;
  uint64_t reads_checked = 0;
  uint64_t interleaved = 0;
  uint64_t reordered = 0;
  uint64_t error_responses = 0;
  uint64_t min_read_latency = ~0ull;
  uint64_t started_before_due = 0;
  uint64_t started_out_of_due_order = 0;

 private:
  struct Read {
    uint64_t address;
    unsigned beats;
    unsigned next = 0;
    uint64_t issued;
    bool error = false;
  };
  struct Write {
    uint64_t address;
    unsigned beats;
    std::vector<Beat> data;
    uint64_t order;
  };
  struct PendingBeat {
    Beat data;
    bool last;
  };

  void observe(const ManagerIn& in) {
    // Take the handshakes of the edge about to happen
    if (out_.arvalid && in.arready) {
      reads_[out_.arid].issued = cycle_;
      out_.arvalid = false;
    }
    if (out_.awvalid && in.awready) out_.awvalid = false;
    if (out_.wvalid && in.wready) {
      wqueue_.erase(wqueue_.begin());
      out_.wvalid = false;
    }
    if (in.rvalid && out_.rready) {
      auto found = reads_.find(in.rid);
      if (found == reads_.end()) {
        ++data_errors;
        return;
      }
      Read& read = found->second;
      if (read.next == 0) {
        min_read_latency = std::min(min_read_latency, cycle_ - read.issued);
        note_start(in.rid);
      }
      if (last_rid_ >= 0 && last_rid_ != in.rid && !last_rlast_) ++interleaved;
      last_rid_ = in.rid;
      last_rlast_ = in.rlast;
      if (in.rresp != kRespOkay) {
        read.error = true;
      } else {
        uint64_t aligned = (read.address & ~31ull) + 32ull * read.next;
        for (unsigned lane = 0; lane < kBeatBytes; ++lane) {
          if (shadow_byte(aligned + lane) != in.rdata[lane]) {
            ++data_errors;
            break;
          }
        }
        ++reads_checked;
      }
      if (in.rlast != (read.next + 1 == read.beats)) ++data_errors;
      if (++read.next == read.beats) {
        if (read.error) ++error_responses;
        reads_.erase(found);
      }
    }
    if (in.bvalid && out_.bready) {
      auto found = writes_.find(in.bid);
      if (found == writes_.end()) {
        ++data_errors;
        return;
      }
      for (const auto& other : writes_) {
        if (other.second.order < found->second.order) {
          ++reordered;
          break;
        }
      }
      if (in.bresp == kRespOkay) {
        for (unsigned beat = 0; beat < found->second.beats; ++beat) {
          for (unsigned lane = 0; lane < kBeatBytes; ++lane) {
            shadow_[found->second.address + 32ull * beat + lane] = found->second.data[beat][lane];
          }
        }
      } else {
        ++error_responses;
      }
      writes_.erase(found);
    }
  }

  uint8_t shadow_byte(uint64_t address) const {
    auto found = shadow_.find(address);
    return found == shadow_.end() ? SparseMemory::background(address) : found->second;
  }

  bool overlaps_write(uint64_t address, unsigned beats) const {
    for (const auto& write : writes_) {
      if (address < write.second.address + 32ull * write.second.beats &&
          write.second.address < address + 32ull * beats) {
        return true;
      }
    }
    return false;
  }

  void plan() {
    out_.rready = true;
    out_.bready = true;

    // Start a read on a free ID, away from writes in flight
    if (!out_.arvalid && chance(issue_percent)) {
      uint8_t id = static_cast<uint8_t>(random_() % kReadIds);
      unsigned beats = 1 + static_cast<unsigned>(random_() % kMaxBurstBeats);
      uint64_t address = pick_address(beats);
      if (!reads_.count(id) && !overlaps_write(address, beats)) {
        reads_[id] = Read{address, beats, 0, 0};
        out_.arvalid = true;
        out_.arid = id;
        out_.araddr = address;
        out_.arlen = static_cast<uint8_t>(beats - 1);
        out_.arsize = 5;
        out_.arburst = kBurstIncr;
      }
    }

    // Start a write on a free ID, away from reads and writes in flight
    if (!out_.awvalid && chance(issue_percent)) {
      uint8_t id = static_cast<uint8_t>(random_() % kWriteIds);
      unsigned beats = 1 + static_cast<unsigned>(random_() % kMaxBurstBeats);
      uint64_t address = pick_address(beats);
      bool clash = writes_.count(id) || overlaps_write(address, beats);
      for (const auto& read : reads_) {
        if (address < read.second.address + 32ull * read.second.beats &&
            read.second.address < address + 32ull * beats) {
          clash = true;
        }
      }
      if (!clash) {
        Write write{address, beats, {}, order_++};
        for (unsigned beat = 0; beat < beats; ++beat) {
          Beat data;
          for (auto& byte : data) byte = static_cast<uint8_t>(random_());
          write.data.push_back(data);
          wqueue_.push_back(PendingBeat{data, beat + 1 == beats});
        }
        writes_[id] = write;
        out_.awvalid = true;
        out_.awid = id;
        out_.awaddr = address;
        out_.awlen = static_cast<uint8_t>(beats - 1);
        out_.awsize = 5;
        out_.awburst = kBurstIncr;
      }
    }

    // Offer the next write beat
    if (!out_.wvalid && !wqueue_.empty() && chance(80)) {
      out_.wvalid = true;
      out_.wdata = wqueue_.front().data;
      out_.wstrb = 0xffffffffu;
      out_.wlast = wqueue_.front().last;
    }
  }

  uint64_t pick_address(unsigned beats) {
    uint64_t page = base + (random_() % (span / 4096)) * 4096;
    unsigned room = 128 - beats;
    return page + 32ull * (random_() % (room + 1));
  }

  bool chance(unsigned percent) { return percent != 0 && random_() % 100 < percent; }

  AxiMemory& memory_;
  std::mt19937_64 random_;
  ManagerOut out_;
  uint64_t cycle_ = 0;
  uint64_t order_ = 0;
  int last_rid_ = -1;
  bool last_rlast_ = true;
  std::map<uint8_t, Read> reads_;
  // Compare the due cycle of each started burst with those started before it
  void note_start(uint8_t id) {
    uint64_t due = ready_cycle_[id];
    if (due > cycle_ + 1) ++started_before_due;
    if (due < last_started_due_) ++started_out_of_due_order;
    last_started_due_ = due;
  }

  std::map<uint8_t, uint64_t> ready_cycle_;
  uint64_t last_started_due_ = 0;
  std::map<uint8_t, Write> writes_;
  std::vector<PendingBeat> wqueue_;
  std::map<uint64_t, uint8_t> shadow_;
};

void random_traffic(const char* name, const MemorySettings& settings, uint64_t seed,
                    bool expect_interleave, bool expect_reorder) {
  SparseMemory storage;
  AxiMemory memory(storage, seed);
  memory.set_settings(settings);
  Exerciser manager(memory, seed);
  manager.run(20000);
  manager.drain(100000);
  std::string label = std::string(name) + ":";
  for (const auto& text : memory.violations()) std::printf("memory-selftest: %s\n", text.c_str());
  expect(memory.violations().empty(), label + " no protocol violation on legal traffic");
  expect(!manager.busy(), label + " every transaction completed");
  expect(manager.data_errors == 0 && manager.reads_checked > 1000,
         label + " read data matches the shadow (" + std::to_string(manager.reads_checked) +
             " beats)");
  expect(manager.min_read_latency >= settings.read_latency_min,
         label + " read latency at least " + std::to_string(settings.read_latency_min));
  if (expect_interleave) expect(manager.interleaved > 0, label + " R beats interleaved");
  if (!settings.interleave) expect(manager.interleaved == 0, label + " R bursts not interleaved");
  if (expect_reorder) expect(manager.reordered > 0, label + " B responses out of order");
  expect(manager.started_before_due == 0, label + " no burst starts before it is due");
  if (!settings.interleave) {
    bool in_due_order = manager.started_out_of_due_order == 0;
    expect(in_due_order == settings.read_ready_order,
           label + (settings.read_ready_order ? " bursts start in the order they became due"
                                              : " some bursts start ahead of one due earlier"));
  }
}

void error_injection() {
  SparseMemory storage;
  AxiMemory memory(storage, 3);
  ErrorRule range;
  range.on_write = false;
  range.low = 0x40'0000'4000ull;
  range.high = 0x40'0000'5000ull;
  range.response = kRespDecErr;
  memory.add_error(range);
  ErrorRule counted;
  counted.on_read = false;
  counted.count = 5;
  memory.add_error(counted);

  Exerciser manager(memory, 3);
  manager.span = 8 * 4096;
  manager.run(5000);
  manager.drain(100000);
  expect(memory.violations().empty(), "errors: no protocol violation");
  expect(manager.data_errors == 0, "errors: good beats still match the shadow");
  expect(manager.error_responses > 1, "errors: range and count rules fired (" +
                                           std::to_string(memory.errors_injected()) + ")");
}

// Read one 5-beat burst under a rule and return the response of each beat
std::vector<uint8_t> beat_responses(int beat) {
  SparseMemory storage;
  AxiMemory memory(storage, 7);
  ErrorRule rule;
  rule.on_write = false;
  rule.beat = beat;
  memory.add_error(rule);

  ManagerOut out;
  out.arvalid = true;
  out.araddr = 0x40'0000'1000ull;
  out.arlen = 4;
  out.arsize = 5;
  out.arburst = 1;
  out.rready = true;
  out.bready = true;
  std::vector<uint8_t> responses;
  memory.step(ManagerOut{}, ResetPhase::kRunning, 0);
  for (unsigned cycle = 0; cycle < 200 && responses.size() < 5; ++cycle) {
    const ManagerIn& in = memory.in();
    bool address_taken = out.arvalid && in.arready;
    if (in.rvalid) responses.push_back(in.rresp);
    memory.step(out, ResetPhase::kRunning, cycle + 2);
    if (address_taken) out.arvalid = false;
  }
  return responses;
}

void beat_errors() {
  std::vector<uint8_t> every(5, kRespSlvErr);
  std::vector<uint8_t> first = {kRespSlvErr, kRespOkay, kRespOkay, kRespOkay, kRespOkay};
  std::vector<uint8_t> middle = {kRespOkay, kRespOkay, kRespSlvErr, kRespOkay, kRespOkay};
  expect(beat_responses(kEveryBeat) == every, "beat errors: every beat of the burst");
  expect(beat_responses(kFirstBeat) == first, "beat errors: first beat only");
  expect(beat_responses(kMiddleBeat) == middle, "beat errors: middle beat only");
}

// One read burst and one write burst under hold rules: no R beat and no B response until the release
void holds() {
  SparseMemory storage;
  AxiMemory memory(storage, 9);
  HoldRule read_hold;
  read_hold.on_read = true;
  read_hold.low = 0x40'0000'1000ull;
  read_hold.high = 0x40'0000'2000ull;
  memory.add_hold(read_hold);
  HoldRule write_hold;
  write_hold.low = 0x40'0000'3000ull;
  write_hold.high = 0x40'0000'4000ull;
  memory.add_hold(write_hold);

  ManagerOut out;
  out.arvalid = true;
  out.araddr = 0x40'0000'1000ull;
  out.arlen = 3;
  out.arsize = 5;
  out.arburst = 1;
  out.awvalid = true;
  out.awaddr = 0x40'0000'3000ull;
  out.awlen = 0;
  out.awsize = 5;
  out.awburst = 1;
  out.wvalid = true;
  out.wlast = true;
  out.wstrb = ~0u;
  out.rready = true;
  out.bready = true;
  memory.step(ManagerOut{}, ResetPhase::kRunning, 0);
  unsigned beats_held = 0;
  unsigned responses_held = 0;
  for (unsigned cycle = 0; cycle < 300; ++cycle) {
    const ManagerIn& in = memory.in();
    beats_held += in.rvalid;
    responses_held += in.bvalid;
    ManagerOut now = out;
    memory.step(now, ResetPhase::kRunning, cycle + 2);
    if (now.arvalid && in.arready) out.arvalid = false;
    if (now.awvalid && in.awready) out.awvalid = false;
    if (now.wvalid && in.wready) out.wvalid = false;
  }
  expect(beats_held == 0 && responses_held == 0 && memory.held_bursts() == 2,
         "holds: no R beat and no B response while both bursts are held");

  unsigned released = memory.release_holds(0, kAddressMask + 1);
  unsigned beats = 0;
  unsigned responses = 0;
  for (unsigned cycle = 300; cycle < 600; ++cycle) {
    const ManagerIn& in = memory.in();
    beats += in.rvalid;
    responses += in.bvalid;
    memory.step(out, ResetPhase::kRunning, cycle + 2);
  }
  expect(released == 2 && beats == 4 && responses == 1 && memory.violations().empty(),
         "holds: the release lets both bursts complete");
}

// Drive one hand-made cycle sequence and look for the named violation
void breach(const std::string& name, const std::vector<ManagerOut>& cycles, const char* fragment,
            unsigned stall = 0) {
  SparseMemory storage;
  AxiMemory memory(storage, 5);
  MemorySettings settings;
  settings.ar_stall_percent = stall;
  settings.aw_stall_percent = stall;
  settings.w_stall_percent = stall;
  memory.set_settings(settings);
  uint64_t cycle = 0;
  for (const auto& out : cycles) memory.step(out, ResetPhase::kRunning, cycle++);
  expect(has_violation(memory, fragment), "breach " + name + " flagged");
}

ManagerOut idle() {
  ManagerOut out;
  out.rready = true;
  out.bready = true;
  return out;
}

ManagerOut read(uint8_t id, uint64_t address, uint8_t length) {
  ManagerOut out = idle();
  out.arvalid = true;
  out.arid = id;
  out.araddr = address;
  out.arlen = length;
  out.arsize = 5;
  out.arburst = kBurstIncr;
  return out;
}

ManagerOut write(uint8_t id, uint64_t address, uint8_t length) {
  ManagerOut out = idle();
  out.awvalid = true;
  out.awid = id;
  out.awaddr = address;
  out.awlen = length;
  out.awsize = 5;
  out.awburst = kBurstIncr;
  return out;
}

ManagerOut beat(bool last) {
  ManagerOut out = idle();
  out.wvalid = true;
  out.wstrb = 0xffffffffu;
  out.wlast = last;
  return out;
}

void breaches() {
  ManagerOut wrap = read(0, 0x1000, 3);
  wrap.arburst = kBurstWrap;
  breach("burst type", {idle(), wrap, idle()}, "is not INCR");
  ManagerOut narrow = read(0, 0x1000, 3);
  narrow.arsize = 4;
  breach("size", {idle(), narrow, idle()}, "is not 32 bytes");
  breach("length", {idle(), read(0, 0x1000, 64), idle()}, "more than 64 beats");
  breach("4 KiB boundary", {idle(), read(0, 0x1fe0, 1), idle()}, "crosses a 4 KiB");
  breach("read id reuse", {idle(), read(2, 0x1000, 7), read(2, 0x2000, 0), idle()},
         "reused before its last R beat");
  breach("write id reuse",
         {idle(), write(1, 0x1000, 0), beat(true), write(1, 0x2000, 0), beat(true), idle()},
         "reused before its B response");
  breach("early WLAST", {idle(), write(0, 0x1000, 2), beat(true), idle()}, "WLAST on beat 0");
  breach("missing WLAST", {idle(), write(0, 0x1000, 0), beat(false), idle()}, "WLAST missing");
  ManagerOut moved = read(0, 0x1040, 0);
  breach("AR payload change", {idle(), read(0, 0x1000, 0), moved, moved, moved, moved}, "AR payload",
         100);
  breach("ARVALID drop", {idle(), read(0, 0x1000, 0), idle(), idle()}, "ARVALID dropped", 100);
  ManagerOut changed = beat(true);
  changed.wdata[3] = 9;
  breach("W payload change", {idle(), beat(true), changed, changed}, "W payload", 100);
  ManagerOut lazy = idle();
  lazy.rready = false;
  breach("RREADY low", {idle(), idle(), lazy}, "RREADY low");
  ManagerOut requalified = read(0, 0x1000, 0);
  requalified.arqos = 7;
  breach("ARQOS change", {idle(), read(0, 0x1000, 0), requalified, requalified}, "AR payload", 100);
  ManagerOut reprotected = write(0, 0x1000, 0);
  reprotected.awprot = 2;
  breach("AWPROT change", {idle(), write(0, 0x1000, 0), reprotected, reprotected}, "AW payload", 100);

  // Check quiet outputs in reset
  SparseMemory storage;
  AxiMemory memory(storage, 5);
  memory.step(read(0, 0x1000, 0), ResetPhase::kSynchronizing, 0);
  expect(has_violation(memory, "reset synchronizer"), "breach valid in reset flagged");
}

// Check that each burst reports the attributes and the edge of its own address valid
void attributes() {
  SparseMemory storage;
  AxiMemory memory(storage, 5);
  std::vector<ReadEvent> reads;
  std::vector<WriteEvent> writes;
  memory.on_read = [&](const ReadEvent& event) { reads.push_back(event); };
  memory.on_write = [&](const WriteEvent& event) { writes.push_back(event); };

  ManagerOut first = read(0, 0x1000, 0);
  first.arprot = 5;
  first.arcache = 0xb;
  first.arqos = 9;
  ManagerOut second = read(1, 0x2000, 1);
  second.arprot = 2;
  second.arcache = 3;
  second.arqos = 4;
  ManagerOut address = write(0, 0x3000, 0);
  address.awprot = 6;
  address.awcache = 0xf;
  address.awqos = 1;
  address.wvalid = true;
  address.wstrb = 0xffffffffu;
  address.wlast = true;
  std::vector<ManagerOut> cycles = {idle(), first, second, address};
  uint64_t cycle = 0;
  for (const auto& out : cycles) memory.step(out, ResetPhase::kRunning, cycle++);
  for (unsigned index = 0; index < 40; ++index) memory.step(idle(), ResetPhase::kRunning, cycle++);

  bool read_match = reads.size() == 2 && reads[0].attributes.prot == 5 && reads[0].attributes.cache == 0xb &&
                    reads[0].attributes.qos == 9 && reads[1].attributes.prot == 2 && reads[1].attributes.cache == 3 &&
                    reads[1].attributes.qos == 4;
  expect(read_match, "attributes: AR PROT, CACHE and QOS recorded per burst");
  expect(reads.size() == 2 && reads[0].attributes.valid_cycle == 2 && reads[1].attributes.valid_cycle == 3,
         "attributes: a new AR valid right after a handshake counts as a rise");
  bool write_match = writes.size() == 1 && writes[0].attributes.prot == 6 && writes[0].attributes.cache == 0xf &&
                     writes[0].attributes.qos == 1 && writes[0].attributes.valid_cycle == 4;
  expect(write_match, "attributes: AW PROT, CACHE, QOS and valid edge recorded");
}

}  // namespace

int main() {
  std::printf("memory-selftest: start\n");

  MemorySettings quick;
  random_traffic("single-cycle", quick, 1, true, false);

  MemorySettings slow;
  slow.read_latency_min = 20;
  slow.read_latency_max = 500;
  slow.write_latency_min = 1;
  slow.write_latency_max = 300;
  slow.r_stall_percent = 10;
  slow.ar_stall_percent = 30;
  slow.aw_stall_percent = 30;
  slow.w_stall_percent = 30;
  random_traffic("slow with stalls", slow, 2, true, true);

  MemorySettings in_order = slow;
  in_order.interleave = false;
  in_order.reorder_b = false;
  random_traffic("in order", in_order, 4, false, false);

  MemorySettings due_order = in_order;
  due_order.read_latency_min = 300;
  due_order.read_latency_max = 700;
  due_order.read_ready_order = true;
  random_traffic("whole bursts as they become due", due_order, 5, false, false);

  // The exerciser offers W beats without waiting for AWREADY, so both orders must finish
  MemorySettings address_after_data = slow;
  address_after_data.aw_waits_for_data = true;
  random_traffic("address taken after its first data beat", address_after_data, 6, true, true);

  MemorySettings data_after_address = slow;
  data_after_address.w_waits_for_address = true;
  random_traffic("data taken after its address", data_after_address, 7, true, true);

  error_injection();
  beat_errors();
  holds();
  breaches();
  attributes();

  std::printf("memory-selftest: %s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
