// Top-level testbench
#include "testbench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

#include "operands.h"
#include "random_case.h"
#include "yr_regs.h"

namespace yr {

namespace {

constexpr unsigned kStartupResetCycles = 8;
constexpr unsigned kPageInfoPolls = 64;
constexpr unsigned kPagesCheckedPerCompletion = 48;
constexpr uint32_t kFullScanPages = 8192;
constexpr uint64_t kIdleCycles = 20000;

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

bool overlaps(uint64_t first, uint64_t first_bytes, uint64_t second, uint64_t second_bytes) {
  return first < second + second_bytes && second < first + first_bytes;
}

bool covers(uint64_t outer, uint64_t outer_bytes, uint64_t inner, uint64_t inner_bytes) {
  return inner >= outer && inner + inner_bytes <= outer + outer_bytes;
}

// Operand ranges widened to whole 64-byte lines, since bursts move whole beats
struct Range {
  uint64_t base;
  uint64_t bytes;
};

Range widen(uint64_t base, uint64_t bytes) {
  uint64_t start = base & ~uint64_t{63};
  uint64_t end = (base + bytes + 63) & ~uint64_t{63};
  return Range{start, end - start};
}

}  // namespace

Testbench::Testbench(Dut& dut, const Options& options) : dut_(dut), options_(options) {
  lines_ = read_command_file(options_.case_path);
  for (const Line& line : lines_) {
    if (line.keyword == "seed" && !line.words.empty()) seed_ = parse_number(line.words[0]);
  }
  if (options_.seed_given) seed_ = options_.seed;
  axi_ = std::make_unique<AxiMemory>(memory_, seed_);
  lite_ = std::make_unique<LiteDriver>(seed_);
  axi_->on_read = [this](const ReadEvent& event) { on_read(event); };
  axi_->on_write = [this](const WriteEvent& event) { on_write(event); };
  axi_->on_write_data = [this](const WriteEvent& event) { on_write_data(event); };
  port_attach();
  setup_ = Setup::defaults();
  model_.config = setup_.model;
  owner_hint_.fill(-1);
}

void Testbench::fail(const std::string& text) {
  ++failures_;
  std::printf("top: FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

void Testbench::note(const std::string& text) {
  std::printf("top: cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

ResetPhase Testbench::phase() const {
  if (!reset_n_) return ResetPhase::kAsserted;
  if (cycle_ - released_cycle_ < 2) return ResetPhase::kSynchronizing;
  return ResetPhase::kRunning;
}

void Testbench::tick() {
  // Hold every input low while reset is asserted
  dut_.drive(reset_n_, reset_n_ ? axi_->in() : ManagerIn{}, reset_n_ ? lite_->out() : LiteOut{});
  dut_.clock(false);
  ManagerOut manager = dut_.manager();
  LiteIn lite = dut_.lite();
  ResetPhase current = phase();
  uint64_t running = current == ResetPhase::kRunning ? cycle_ - released_cycle_ - 2 : 0;

  // Let the models take this edge's transfers
  if (current == ResetPhase::kRunning) watch_ports(manager, axi_->in());
  size_t memory_violations = axi_->violations().size();
  size_t lite_violations = lite_->violations().size();
  LiteOut lite_pins = lite_->out();
  axi_->step(manager, current, running);
  if (reset_n_) access_registers_.watch(lite_pins, lite, axi_->cycle());
  lite_->step(lite, current);
  dut_.clock(true);
  ++cycle_;

  for (size_t index = memory_violations; index < axi_->violations().size(); ++index) {
    fail("memory port: " + axi_->violations()[index]);
  }
  for (size_t index = lite_violations; index < lite_->violations().size(); ++index) {
    fail("register port: " + lite_->violations()[index]);
  }
  for (const std::string& error : access_registers_.errors()) fail("access attributes: " + error);
  access_registers_.errors().clear();
  if (dut_.assertion_failed() && !assertion_reported_) {
    assertion_reported_ = true;
    fail("a concurrent assertion failed");
  }

  if (!reset_n_ && reset_cycles_left_ != 0 && --reset_cycles_left_ == 0) {
    reset_n_ = true;
    released_cycle_ = cycle_;
  }
}

void Testbench::start_reset(unsigned cycles) {
  reset_n_ = false;
  reset_cycles_left_ = std::max(cycles, 1u);
  ++resets_;

  // Abandon every command and rebuild the software state
  lite_->abandon();
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    rings_[tenant] = Ring{};
    const TenantSetup& ring = setup_.tenant[tenant];
    memory_.fill(ring.cq_base, 0, uint64_t{kCompletionBytes} * ring.cq_size);
    memory_.fill(ring.sq_base, 0, uint64_t{kDescriptorBytes} * ring.sq_size);
  }
  arrivals_.clear();
  read_track_.fill(ReadTrack{});
  write_track_.clear();
  write_beat_cycles_.clear();
  completion_beat_cycle_.clear();
  scoring_busy_ = false;
  checks_pending_ = 0;
  history_.clear();
  model_.reset();
  model_.config = setup_.model;
  owner_hint_.fill(-1);
  fault_cycle_.fill(0);
  claimed_slots_.clear();
  error_events_.clear();
  pool_written_.clear();
  physical_.clear();
  unsure_drafts_.clear();
  expected_faults_ = 0;
  faults_maybe_ = 0;
  limits_reset();
  error_statuses_ = 0;
  lost_errors_ = 0;
  page_reads_.clear();
  page_read_active_ = false;
  error_responses_at_reset_ = axi_->error_responses();
  sched_reset();
  access_registers_.reset(axi_->cycle());

  // Read the reset values in the first cycle after reset, then program
  expect_register(YR_ID, 0xffffffffu, YR_ID_RESET, "ID after reset");
  expect_register(YR_ATTR_OPERAND, 0xffffffffu, YR_ATTR_OPERAND_RESET, "ATTR_OPERAND after reset");
  expect_register(YR_ATTR_TABLE, 0xffffffffu, YR_ATTR_TABLE_RESET, "ATTR_TABLE after reset");
  expect_register(YR_ATTR_SAVE, 0xffffffffu, YR_ATTR_SAVE_RESET, "ATTR_SAVE after reset");
  expect_register(YR_ATTR_RING, 0xffffffffu, YR_ATTR_RING_RESET, "ATTR_RING after reset");
  expect_register(YR_ATTR_CPL, 0xffffffffu, YR_ATTR_CPL_RESET, "ATTR_CPL after reset");
  expect_register(YR_ATTR_URGENT, 0xffffffffu, YR_ATTR_URGENT_RESET, "ATTR_URGENT after reset");
  expect_register(YR_CTRL, 0xffffffffu, YR_CTRL_RESET, "CTRL after reset");
  expect_register(tenant_register(3, YR_USED), 0xffffffffu, YR_USED_RESET, "USED after reset");
  program(setup_.program(), true);
  configured_ = true;
}

void Testbench::program(const std::vector<RegisterWrite>& writes, bool first_after_reset) {
  for (const RegisterWrite& write : writes) {
    uint32_t address = write.address;
    lite_->write(address, write.value, [this, address](uint32_t, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("register write to " + hex(address) + " refused");
    });
  }
  (void)first_after_reset;
  wait_reason_ = "register programming";
  wait_until_ = [this]() { return lite_->idle() && checks_pending_ == 0 && phase() == ResetPhase::kRunning; };
}

unsigned Testbench::in_flight() const {
  unsigned count = 0;
  for (const Ring& ring : rings_) count += static_cast<unsigned>(ring.in_flight.size());
  return count;
}

bool Testbench::quiet() const {
  if (in_flight() != 0 || !arrivals_.empty() || scoring_busy_ || checks_pending_ != 0 || !lite_->idle()) return false;

  // Wait for the message-signalled writes that follow the last completions
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    const Ring& ring = rings_[tenant];
    if (setup_.tenant[tenant].msi && ring.msi_count + ring.cq_lost < ring.cq_written) return false;
  }
  return axi_->outstanding_writes() == 0;
}

int Testbench::run() {
  std::printf("top: case %s seed %llu\n", options_.case_path.c_str(), static_cast<unsigned long long>(seed_));
  for (const auto& ring : setup_.tenant) {
    memory_.fill(ring.cq_base, 0, uint64_t{kCompletionBytes} * ring.cq_size);
  }
  // Give the reset a falling edge and one clock edge before any check. Flops start from random
  // values, and a flop whose reset net starts low sees no edge until the first clock.
  dut_.assertions(false);
  dut_.drive(true, ManagerIn{}, LiteOut{});
  dut_.clock(false);
  reset_n_ = false;
  configured_ = false;
  dut_.drive(false, ManagerIn{}, LiteOut{});
  dut_.clock(false);
  dut_.clock(true);
  dut_.clock(false);
  dut_.assertions(true);

  while (!finished_ && failures_ <= options_.keep_going) {
    tick();
    poll_completions();
    service_arrivals();
    advance();
    sched_step();

    // A failed assertion or a watchdog ends the run even when failures may accumulate
    if (assertion_reported_) break;
    if (cycle_ >= options_.max_cycles) {
      fail("watchdog: " + std::to_string(cycle_) + " cycles");
      break;
    }
    if (in_flight() != 0 && cycle_ - last_progress_cycle_ > options_.hang_cycles) {
      fail("watchdog: no completion for " + std::to_string(options_.hang_cycles) + " cycles with " +
           std::to_string(in_flight()) + " commands in flight (waiting on " + wait_reason_ + "); running: " +
           running_commands());
      break;
    }
    if (in_flight() == 0) last_progress_cycle_ = cycle_;
  }

  // Fail on missed targets only at the end, so that every measured command of the case reports
  for (const std::string& miss : target_misses_) fail(miss);
  access_report();

  std::ofstream summary(options_.out_dir + "/summary.txt");
  summary << "tree_dumps " << tree_dumps_ << "\n";
  summary << "completions " << completions_ << "\n";
  summary << "order_checked " << order_checks_ << "\n";
  summary << "failed_copies_committed " << copies_committed_ << "\n";
  summary << "failed_copies_undone " << copies_undone_ << "\n";
  summary << "cycles " << cycle_ << "\n";
  summary << "result " << (failures_ ? "FAIL" : "PASS") << "\n";
  std::printf("top: %s %s after %llu cycles, %llu completions, %u TREE dumps\n", failures_ ? "FAIL" : "PASS",
              options_.case_path.c_str(), static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(completions_), tree_dumps_);
  return failures_ ? 1 : 0;
}

void Testbench::advance() {
  while (!finished_) {
    if (wait_until_) {
      if (!wait_until_()) return;
      wait_until_ = nullptr;
      wait_reason_.clear();
    }
    if (checks_pending_ != 0 || scoring_busy_ || !arrivals_.empty()) return;

    // Finish with the final check once everything has completed
    if (next_line_ >= lines_.size()) {
      if (!configured_) {
        start_reset(kStartupResetCycles);
        continue;
      }
      if (!final_started_) {
        final_started_ = true;
        wait_reason_ = "the last completions";
        wait_until_ = [this]() { return quiet(); };
        continue;
      }
      final_check();
      return;
    }

    const Line& line = lines_[next_line_];
    static const std::set<std::string> passive = {"seed", "pool", "table", "tenant", "scale",
                                                  "quantum", "stint", "mem", "error", "data", "parents",
                                                  "lite", "watchdog"};
    if (!configured_ && !passive.count(line.keyword)) {
      // Program the collected configuration from reset before the first action
      start_reset(kStartupResetCycles);
      continue;
    }
    bool done;
    try {
      done = execute(line);
    } catch (const std::exception& error) {
      fail(std::string("command file: ") + error.what());
      return;
    }
    if (!done) return;
    ++next_line_;
  }
}

bool Testbench::execute(const Line& line) {
  const std::string& keyword = line.keyword;
  if (sched_directive(line)) return true;
  if (port_directive(line)) return true;
  if (limits_directive(line)) return true;
  if (line.is_command()) return submit(line);

  if (keyword == "seed") return true;
  if (Setup::is_config(line)) {
    std::vector<RegisterWrite> writes = setup_.apply(line);
    model_.config = setup_.model;
    if (configured_) {
      if (line.has("sq") || line.has("cq") || keyword == "pool" || keyword == "table") {
        throw ParseError(line.where() + ": rings, pool and table are set before the first command");
      }
      program(writes, false);
    }
    return true;
  }
  if (keyword == "mem") {
    memory_directive(line);
    return true;
  }
  if (keyword == "random") {
    std::vector<Line> generated = random_commands(line, seed_, setup_.model);
    note("random stream of " + std::to_string(generated.size()) + " lines");
    lines_.insert(lines_.begin() + static_cast<long>(next_line_) + 1, generated.begin(), generated.end());
    return true;
  }
  if (keyword == "error") {
    error_directive(line);
    return true;
  }
  if (keyword == "hold") {
    hold_directive(line);
    return true;
  }
  if (keyword == "lite") {
    bool delays = line.has("awdelay") || line.has("wdelay");
    if (line.has("stall") || (!line.has("doorbell_prot") && !delays)) {
      lite_->set_stall_percent(static_cast<unsigned>(line.get("stall", 0)));
    }
    if (delays) {
      lite_->set_write_delays(static_cast<unsigned>(line.get("awdelay", 0)), static_cast<unsigned>(line.get("wdelay", 0)));
    }
    if (line.has("doorbell_prot")) lite_->set_doorbell_prot(static_cast<int>(line.get("doorbell_prot")));
    return true;
  }
  if (keyword == "watchdog") {
    options_.max_cycles = line.get("cycles", options_.max_cycles);
    options_.hang_cycles = line.get("hang", options_.hang_cycles);
    return true;
  }
  if (keyword == "data") {
    double scale = line.has("scale") ? std::stod(line.text("scale")) : 1.0;
    int sign = 0;
    if (line.has("sign")) {
      if (line.text("sign") != "positive" && line.text("sign") != "negative") {
        throw ParseError(line.where() + ": sign must be positive or negative");
      }
      sign = line.text("sign") == "positive" ? 1 : -1;
    }
    fill_rows(memory_, line.get("addr"), static_cast<uint32_t>(line.get("rows")), line_seed(line, seed_), scale, sign);
    return true;
  }
  if (keyword == "parents") {
    write_parents(memory_, line.get("addr"), make_parents(line, line_seed(line, seed_)));
    return true;
  }
  if (keyword == "parent") {
    if (!line.has("reads") || line.text("reads") != "once") throw ParseError(line.where() + ": parent reads=once");
    parents_once_ = true;
    note("every TREE from now on may read its parent array once");
    return true;
  }
  if (keyword == "expect") {
    if (line.has("status")) {
      if (!parse_status(line.text("status"), expected_)) throw ParseError(line.where() + ": unknown status");
      expecting_ = true;
    }
    if (line.has("pending")) {
      unsigned tenant = static_cast<unsigned>(line.get("ten"));
      uint64_t pending = 0;
      for (const auto& entry : rings_[tenant].in_flight) pending += entry.second->done_cycle == 0;
      if (pending != line.get("pending")) {
        fail(line.where() + ": tenant " + std::to_string(tenant) + " has " + std::to_string(pending) +
             " commands pending, expected " + line.text("pending"));
      } else {
        note("tenant " + std::to_string(tenant) + " has " + std::to_string(pending) + " commands pending");
      }
    }
    if (line.has("pages")) {
      // Read the count of every known page of the sequence
      uint16_t seq = static_cast<uint16_t>(line.get("seq"));
      uint32_t expected = static_cast<uint32_t>(line.get("pages"));
      const ModelSequence& sequence = model_.sequence(seq);
      note("reading the counts of the " + std::to_string(sequence.blocks.size()) + " pages of seq " + std::to_string(seq));
      for (uint32_t serial : sequence.blocks) {
        int32_t physical = model_.pages().at(serial).physical;
        if (physical < 0) continue;
        read_page_info(static_cast<uint32_t>(physical), [this, physical, expected, seq](uint32_t info) {
          uint32_t count = info & YR_DBG_PAGE_INFO_COUNT_MASK;
          if (count != expected) {
            fail("page " + std::to_string(physical) + " of seq " + std::to_string(seq) + " has count " +
                 std::to_string(count) + ", the case expects " + std::to_string(expected));
          }
        });
      }
    }
    return true;
  }
  if (keyword == "measure") {
    measure_next_ = true;
    measure_max_cycles_ = line.get("max_cycles", 0);
    measure_min_share_ = line.has("min_read_share") ? std::stod(line.text("min_read_share")) : 0.0;
    return true;
  }
  if (keyword == "wait") {
    wait_directive(line);
    return true;
  }
  if (keyword == "reg") {
    register_directive(line);
    return true;
  }
  if (keyword == "attr") {
    access_directive(line);
    return true;
  }
  if (keyword == "cq") {
    unsigned tenant = static_cast<unsigned>(line.get("ten"));
    Ring& ring = rings_[tenant];
    if (!line.words.empty() && line.words[0] == "hold") {
      ring.hold = true;
      note("tenant " + std::to_string(tenant) + " stops reading completions");
    } else if (!line.words.empty() && line.words[0] == "release") {
      ring.hold = false;
      note("tenant " + std::to_string(tenant) + " reads completions again");
    } else {
      throw ParseError(line.where() + ": cq hold or cq release");
    }
    return true;
  }
  if (keyword == "reset") {
    reset_directive(line);
    return true;
  }
  if (keyword == "check") {
    wait_reason_ = "quiet engine for a check";
    wait_until_ = [this]() {
      if (!quiet() || probe_unsure_drafts()) return false;
      note("check of every tenant's pages and charge");
      for (unsigned tenant = 0; tenant < kTenants; ++tenant) check_tenant_pages(static_cast<uint8_t>(tenant));
      return true;
    };
    return true;
  }
  throw ParseError(line.where() + ": unknown keyword");
}

void Testbench::memory_directive(const Line& line) {
  MemorySettings settings = axi_->settings();
  auto range = [&](const std::string& key, unsigned& low, unsigned& high) {
    if (!line.has(key)) return;
    const std::string& text = line.text(key);
    size_t dots = text.find("..");
    low = static_cast<unsigned>(parse_number(text.substr(0, dots)));
    high = dots == std::string::npos ? low : static_cast<unsigned>(parse_number(text.substr(dots + 2)));
  };
  range("read", settings.read_latency_min, settings.read_latency_max);
  range("write", settings.write_latency_min, settings.write_latency_max);
  settings.r_stall_percent = static_cast<unsigned>(line.get("rstall", settings.r_stall_percent));
  settings.ar_stall_percent = static_cast<unsigned>(line.get("arstall", settings.ar_stall_percent));
  settings.aw_stall_percent = static_cast<unsigned>(line.get("awstall", settings.aw_stall_percent));
  settings.w_stall_percent = static_cast<unsigned>(line.get("wstall", settings.w_stall_percent));
  if (line.has("interleave")) settings.interleave = line.text("interleave") == "on";
  if (line.has("rorder")) settings.read_ready_order = line.text("rorder") == "ready";
  if (line.has("reorder")) settings.reorder_b = line.text("reorder") == "on";
  if (line.has("awwait")) settings.aw_waits_for_data = line.text("awwait") == "data";
  if (line.has("wwait")) settings.w_waits_for_address = line.text("wwait") == "address";
  if (settings.aw_waits_for_data && settings.w_waits_for_address) {
    throw ParseError(line.where() + ": awwait=data and wwait=address together would stall every write");
  }
  axi_->set_settings(settings);
  if (configured_) {
    note("memory latency read " + std::to_string(settings.read_latency_min) + ".." +
         std::to_string(settings.read_latency_max) + " write " + std::to_string(settings.write_latency_min) +
         ".." + std::to_string(settings.write_latency_max) + " R stall " +
         std::to_string(settings.r_stall_percent) + "%");
  }
}

void Testbench::error_directive(const Line& line) {
  if (!line.words.empty() && line.words[0] == "clear") {
    axi_->clear_errors();
    return;
  }
  ErrorRule rule;
  std::string kind = line.words.empty() ? "both" : line.words[0];
  rule.on_read = kind != "write";
  rule.on_write = kind != "read";
  if (line.has("range")) {
    const std::string& text = line.text("range");
    size_t dots = text.find("..");
    if (dots == std::string::npos) throw ParseError(line.where() + ": range=LOW..HIGH");
    rule.low = parse_number(text.substr(0, dots));
    rule.high = parse_number(text.substr(dots + 2));
  }
  rule.count = static_cast<unsigned>(line.get("count", 0));
  std::string beat = line.has("beat") ? line.text("beat") : "all";
  if (beat == "first") {
    rule.beat = kFirstBeat;
  } else if (beat == "middle") {
    rule.beat = kMiddleBeat;
  } else if (beat != "all") {
    throw ParseError(line.where() + ": beat must be first, middle or all");
  }
  std::string response = line.has("resp") ? line.text("resp") : "slverr";
  if (response == "slverr") {
    rule.response = kRespSlvErr;
  } else if (response == "decerr") {
    rule.response = kRespDecErr;
  } else {
    throw ParseError(line.where() + ": resp must be slverr or decerr");
  }
  axi_->add_error(rule);
}

void Testbench::hold_directive(const Line& line) {
  std::string kind = line.words.empty() ? std::string() : line.words[0];
  uint64_t low = 0;
  uint64_t high = kAddressMask + 1;
  if (line.has("range")) {
    const std::string& text = line.text("range");
    size_t dots = text.find("..");
    if (dots == std::string::npos) throw ParseError(line.where() + ": range=LOW..HIGH");
    low = parse_number(text.substr(0, dots));
    high = parse_number(text.substr(dots + 2));
  }

  // A release that finds nothing held means the burst the case waited for never came
  if (kind == "release") {
    unsigned released = axi_->release_holds(low, high);
    if (released == 0) {
      fail(line.where() + ": hold release found no held burst");
    } else {
      note("hold: released " + std::to_string(released) + " burst" + (released > 1 ? "s" : ""));
    }
    return;
  }
  if (kind != "read" && kind != "write") throw ParseError(line.where() + ": hold read, hold write or hold release");
  if (!line.has("range")) throw ParseError(line.where() + ": hold needs range=LOW..HIGH");
  HoldRule rule;
  rule.on_read = kind == "read";
  rule.low = low;
  rule.high = high;
  rule.count = static_cast<unsigned>(line.get("count", 1));
  axi_->add_hold(rule);
}

void Testbench::wait_directive(const Line& line) {
  if (line.has("cycles")) {
    uint64_t until = cycle_ + line.get("cycles");
    wait_reason_ = "a fixed number of cycles";
    wait_until_ = [this, until]() { return cycle_ >= until; };
    return;
  }
  if (!line.words.empty() && line.words[0] == "fetched") {
    unsigned tenant = static_cast<unsigned>(line.get("ten"));
    auto head = std::make_shared<int64_t>(-1);
    auto poll = std::make_shared<std::function<void()>>();
    *poll = [this, tenant, head, poll]() {
      lite_->read(tenant_register(tenant, YR_SQ_HEAD), [head](uint32_t data, uint8_t) { *head = data; });
    };
    (*poll)();
    wait_reason_ = "descriptor fetch";
    wait_until_ = [this, tenant, head, poll]() {
      if (!lite_->idle()) return false;
      if (*head == static_cast<int64_t>(rings_[tenant].sq_tail)) return true;
      (*poll)();
      return false;
    };
    return;
  }
  if (line.has("ten")) {
    unsigned tenant = static_cast<unsigned>(line.get("ten"));
    wait_reason_ = "tenant " + std::to_string(tenant) + " completions";
    wait_until_ = [this, tenant]() { return rings_[tenant].in_flight.empty() && arrivals_.empty() && !scoring_busy_; };
    return;
  }
  wait_reason_ = "every completion";
  wait_until_ = [this]() { return quiet(); };
}

void Testbench::register_directive(const Line& line) {
  if (line.words.size() < 2) throw ParseError(line.where() + ": reg read NAME or reg write NAME value=V");
  unsigned tenant = static_cast<unsigned>(line.get("ten", 0));
  uint32_t address;
  if (!register_address(line.words[1], tenant, address)) {
    throw ParseError(line.where() + ": unknown register " + line.words[1]);
  }
  std::string what = line.words[1] + (tenant ? " of tenant " + std::to_string(tenant) : std::string());
  auto done = std::make_shared<bool>(false);
  int prot = line.has("prot") ? static_cast<int>(line.get("prot")) : -1;
  if (prot >= 0) what += " with AxPROT " + std::to_string(prot);
  if (line.words[0] == "write") {
    uint32_t value = static_cast<uint32_t>(line.get("value"));
    uint8_t expected = YR_RESP_OKAY;
    if (line.has("resp")) expected = line.text("resp") == "slverr" ? YR_RESP_SLVERR : YR_RESP_OKAY;
    LiteRequest request;
    request.write = true;
    request.address = address;
    request.data = value;
    request.prot = prot;
    request.done = [this, done, expected, what, value](uint32_t, uint8_t response) {
      if (response != expected) {
        fail("write of " + hex(value) + " to " + what + " answered " + std::to_string(response) +
             ", expected " + std::to_string(expected));
      } else {
        note("write of " + hex(value) + " to " + what + " answered " + std::to_string(response) + " as expected");
      }
      *done = true;
    };
    lite_->push(std::move(request));
  } else if (line.words[0] == "read") {
    uint32_t mask = static_cast<uint32_t>(line.get("mask", 0xffffffffu));
    bool model_value = line.has("expect") && line.text("expect") == "model";
    bool check = line.has("expect");
    uint32_t expected = 0;
    if (model_value) {
      if (line.words[1] != "USED") throw ParseError(line.where() + ": expect=model works for USED only");
      expected = model_.used(static_cast<uint8_t>(tenant));
    } else if (check) {
      expected = static_cast<uint32_t>(line.get("expect"));
    }
    uint8_t expected_response = YR_RESP_OKAY;
    if (line.has("resp")) expected_response = line.text("resp") == "slverr" ? YR_RESP_SLVERR : YR_RESP_OKAY;
    LiteRequest request;
    request.address = address;
    request.prot = prot;
    request.done = [this, done, mask, expected, check, what, expected_response](uint32_t data, uint8_t response) {
      if (response != expected_response) {
        fail("read of " + what + " answered " + std::to_string(response) + ", expected " +
             std::to_string(expected_response));
      }
      if (check && (data & mask) != (expected & mask)) {
        fail(what + " reads " + hex(data) + ", expected " + hex(expected) + " under mask " + hex(mask));
      } else {
        note(what + " reads " + hex(data));
      }
      *done = true;
    };
    lite_->push(std::move(request));
  } else {
    throw ParseError(line.where() + ": reg read or reg write");
  }
  wait_reason_ = "register access";
  wait_until_ = [done]() { return *done; };
}

void Testbench::reset_directive(const Line& line) {
  unsigned cycles = static_cast<unsigned>(line.get("cycles", 4));
  unsigned dropped = in_flight();
  note("reset for " + std::to_string(cycles) + " cycles with " + std::to_string(dropped) +
       " commands in flight, " + std::to_string(axi_->outstanding_reads()) + " reads and " +
       std::to_string(axi_->outstanding_writes()) + " writes outstanding");
  start_reset(cycles);
}

bool Testbench::submit(const Line& line) {
  // Find the ring
  uint16_t seq = static_cast<uint16_t>(line.get("seq"));
  int tenant;
  if (line.has("ring")) {
    tenant = static_cast<int>(line.get("ring"));
  } else if (line.has("ten")) {
    tenant = static_cast<int>(line.get("ten"));
  } else {
    tenant = seq < kSequences ? owner_hint_[seq] : -1;
    if (tenant < 0) tenant = 0;
  }
  if (tenant >= static_cast<int>(kTenants)) throw ParseError(line.where() + ": tenant out of range");
  Ring& ring = rings_[tenant];
  const TenantSetup& layout = setup_.tenant[tenant];

  // Wait for room in the submission ring
  if ((ring.sq_tail + 1) % layout.sq_size == ring.sq_head) {
    if (!ring.head_read_pending) {
      ring.head_read_pending = true;
      lite_->read(tenant_register(static_cast<unsigned>(tenant), YR_SQ_HEAD), [this, tenant](uint32_t data, uint8_t) {
        rings_[tenant].sq_head = data;
        rings_[tenant].head_read_pending = false;
      });
    }
    wait_reason_ = "room in the submission ring";
    return false;
  }

  // Choose a free table slot where the line gives none
  uint64_t table_slot = 0;
  uint32_t slot = 0;
  while (slot < setup_.model.table_slots && (model_.slot_held(slot) || claimed_slots_.count(slot))) ++slot;
  table_slot = setup_.model.table_base + uint64_t{kTableSlotBytes} * slot;

  auto command = std::make_shared<Command>();
  command->serial = ++serial_;
  command->tenant = static_cast<uint8_t>(tenant);
  command->slot = static_cast<uint16_t>(ring.sq_tail);
  command->line = line.number;
  command->descriptor = build_descriptor(line, table_slot);
  command->operands = read_operands(memory_, command->descriptor);
  command->submit_cycle = cycle_;
  command->expecting = expecting_;
  command->expected = expected_;
  if (line.has("expect")) {
    if (!parse_status(line.text("expect"), command->expected)) throw ParseError(line.where() + ": unknown status");
    command->expecting = true;
  }
  expecting_ = false;
  command->measure = measure_next_;
  command->measure_max_cycles = measure_max_cycles_;
  command->measure_min_share = measure_min_share_;
  measure_next_ = false;

  // Write the descriptor and ring the doorbell
  const Descriptor& descriptor = command->descriptor;
  memory_.write(layout.sq_base + uint64_t{kDescriptorBytes} * ring.sq_tail, descriptor.bytes.data(),
                kDescriptorBytes);
  ring.in_flight.emplace(command->slot, command);
  ring.sq_tail = (ring.sq_tail + 1) % layout.sq_size;
  uint8_t opcode = descriptor.opcode();
  if (opcode == kSeqNew && descriptor.arg() < kTenants && seq < kSequences) {
    command->hinted_seq = seq;
    command->previous_hint = owner_hint_[seq];
    command->hint_value = descriptor.arg();
    owner_hint_[seq] = descriptor.arg();
  }
  if (opcode == kFork && descriptor.arg() < kSequences) {
    command->hinted_seq = descriptor.arg();
    command->previous_hint = owner_hint_[descriptor.arg()];
    command->hint_value = tenant;
    owner_hint_[descriptor.arg()] = tenant;
  }
  if ((opcode == kSeqNew || opcode == kFork) && descriptor.addr(0) >= setup_.model.table_base) {
    uint64_t claimed = (descriptor.addr(0) - setup_.model.table_base) / kTableSlotBytes;
    if (claimed < setup_.model.table_slots) claimed_slots_.insert(static_cast<uint32_t>(claimed));
  }
  if (opcode == kTree) {
    ++ring.trees;
    model_.set_tree_live(static_cast<uint8_t>(tenant), true);
  }
  sched_before_doorbell(*command);
  std::weak_ptr<Command> weak = command;
  if (port_holds_doorbell(static_cast<unsigned>(tenant), command)) {
    note("submit line " + std::to_string(line.number) + " tenant " + std::to_string(tenant) + " slot " +
         std::to_string(command->slot) + " " + line.keyword + " seq " + std::to_string(seq) + ", doorbell held");
    return true;
  }
  lite_->write(doorbell_register(static_cast<unsigned>(tenant), YR_DB_SQ_TAIL), ring.sq_tail,
               [this, weak](uint32_t, uint8_t response) {
                 if (response != YR_RESP_OKAY) fail("doorbell write refused");
                 if (auto command = weak.lock()) {
                   command->doorbell_cycle = cycle_;
                   command->beats_at_doorbell = axi_->read_beats();
                 }
               });
  {
    note("submit line " + std::to_string(line.number) + " tenant " + std::to_string(tenant) + " slot " +
         std::to_string(command->slot) + " " + line.keyword + " seq " + std::to_string(seq));
  }
  last_progress_cycle_ = std::max(last_progress_cycle_, cycle_);
  return true;
}

void Testbench::poll_completions() {
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    Ring& ring = rings_[tenant];
    const TenantSetup& layout = setup_.tenant[tenant];
    if (ring.in_flight.empty() && ring.cq_seen == ring.cq_head) continue;

    // Take every entry whose phase shows it is new
    while (true) {
      uint8_t bytes[kCompletionBytes];
      memory_.read(layout.cq_base + uint64_t{kCompletionBytes} * ring.cq_seen, bytes, kCompletionBytes);
      if ((bytes[8] & 1u) != ring.phase) {
        // A lost entry leaves its slot stale, and several entries in a row may be lost
        if (!ring.lost_slots.count(ring.cq_seen)) break;
        uint32_t next = (ring.cq_seen + 1) % layout.cq_size;
        note("tenant " + std::to_string(tenant) + " completion slot " + std::to_string(ring.cq_seen) +
             " left stale by the lost entry");
        ring.lost_slots.erase(ring.cq_seen);
        // Mark the stale slot with this pass's phase, or the next pass would take it for a new entry
        bytes[8] = static_cast<uint8_t>((bytes[8] & ~1u) | ring.phase);
        memory_.write(layout.cq_base + uint64_t{kCompletionBytes} * ring.cq_seen, bytes, kCompletionBytes);
        ring.cq_seen = next;
        if (next == 0) ring.phase ^= 1u;
        continue;
      }
      ring.lost_slots.erase(ring.cq_seen);
      arrivals_.push_back(Arrival{static_cast<uint8_t>(tenant), Completion::decode(bytes), cycle_, false,
                                  layout.cq_base + uint64_t{kCompletionBytes} * ring.cq_seen});
      ring.cq_seen = (ring.cq_seen + 1) % layout.cq_size;
      if (ring.cq_seen == 0) ring.phase ^= 1u;
      last_progress_cycle_ = cycle_;
    }

    // Publish the new head unless software is holding its completions
    if (!ring.hold && ring.cq_head != ring.cq_seen) {
      uint32_t consumed = (ring.cq_seen + layout.cq_size - ring.cq_head) % layout.cq_size;
      ring.cq_consumed += consumed;
      ring.cq_head = ring.cq_seen;
      lite_->write(doorbell_register(tenant, YR_DB_CQ_HEAD), ring.cq_head, [this](uint32_t, uint8_t response) {
        if (response != YR_RESP_OKAY) fail("completion doorbell write refused");
      });
    }
  }
}

void Testbench::service_arrivals() {
  if (scoring_busy_ || arrivals_.empty()) return;
  Arrival arrival = arrivals_.front();
  arrivals_.pop_front();
  Ring& ring = rings_[arrival.tenant];
  // A ring slot can hold a running command and a newer one, so match the opcode and seq too
  auto range = ring.in_flight.equal_range(arrival.entry.index);
  if (range.first == range.second) {
    fail("tenant " + std::to_string(arrival.tenant) + " completion " + arrival.entry.text() +
         " names a ring slot with no command");
    return;
  }
  std::shared_ptr<Command> command = range.first->second;
  for (auto entry = range.first; entry != range.second; ++entry) {
    const Descriptor& descriptor = entry->second->descriptor;
    if (descriptor.opcode() == arrival.entry.opcode && descriptor.seq() == arrival.entry.seq) {
      command = entry->second;
      break;
    }
  }
  command->done_cycle = arrival.cycle;

  // A failed write into a shared partial page may have switched to a copy. The copy is private,
  // so its count tells, where the old page's count could move with a sharer leaving.
  const Descriptor& descriptor = command->descriptor;
  uint8_t opcode = descriptor.opcode();
  uint16_t seq = descriptor.seq();
  if ((opcode == kAppend || opcode == kTree) && arrival.entry.status != kOk && seq < kSequences &&
      model_.sequence(seq).live && model_.sequence(seq).owner == command->tenant) {
    const ModelSequence& sequence = model_.sequence(seq);
    uint32_t end = sequence.length + sequence.pending;
    Uncertainty uncertainty = uncertainty_for(*command);
    Verdict verdict = model_.evaluate(command->tenant, descriptor, command->operands, uncertainty);
    bool shared = end % kTokensPerPage != 0 && sequence.pending == 0 &&
                  (model_.pages().at(sequence.blocks.at(end / kTokensPerPage)).count > 1 || uncertainty.count_maybe_lower);
    int32_t copy = verdict.executes && shared ? find_copy(*command, seq, end / kTokensPerPage) : -1;
    if (copy >= 0) {
      scoring_busy_ = true;
      check_failed_copy(arrival, command, end / kTokensPerPage, static_cast<uint32_t>(copy));
      return;
    }
  }
  score(arrival, command, false);
}

// A copy-on-write is committed at its switch. A failed command must leave its copy either
// committed (copy at count 1 and charged to the tenant, the shared page one count lower) or wholly
// undone (copy back in the pool, the shared page's count as before), and never in between. Other
// running commands can move the shared page's count or take the returned copy, and then only the
// reading that they cannot disturb decides.
void Testbench::check_failed_copy(const Arrival& arrival, std::shared_ptr<Command> command, uint32_t block,
                                  uint32_t copy) {
  uint16_t seq = command->descriptor.seq();
  uint32_t old_serial = model_.sequence(seq).blocks.at(block);
  const ModelPage& old_page = model_.pages().at(old_serial);
  int32_t old_physical = old_page.physical;
  uint32_t old_count = old_page.count;

  // Find what other running commands may disturb
  bool old_steady = old_physical >= 0;
  bool copy_steady = true;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& other = *entry.second;
      if (other.serial == command->serial) continue;
      uint8_t opcode = other.descriptor.opcode();
      if (opcode == kAppend || opcode == kTree) copy_steady = false;
      for (uint16_t number : {other.descriptor.seq(), other.descriptor.arg()}) {
        if (number >= kSequences || (number == other.descriptor.arg() && opcode != kFork)) continue;
        const auto& blocks = model_.sequence(number).blocks;
        if (std::find(blocks.begin(), blocks.end(), old_serial) != blocks.end()) old_steady = false;
      }
    }
  }

  auto decide = [this, arrival, command, seq, block, copy, old_serial, old_physical, old_count, old_steady,
                 copy_steady](uint32_t copy_info, int64_t old_seen) {
    Status status = static_cast<Status>(arrival.entry.status);
    uint32_t copy_count = copy_info & YR_DBG_PAGE_INFO_COUNT_MASK;
    uint32_t copy_owner = (copy_info & YR_DBG_PAGE_INFO_OWNER_MASK) >> YR_DBG_PAGE_INFO_OWNER_SHIFT;
    bool copy_held = copy_count == 1 && copy_owner == command->tenant;
    bool copy_free = copy_count == 0;
    std::string where = std::string(opcode_name(command->descriptor.opcode())) + " seq " + std::to_string(seq) +
                        " (line " + std::to_string(command->line) + ") failed with " + status_name(status) +
                        ": copy page " + std::to_string(copy) + " count " + std::to_string(copy_count) + " owner " +
                        std::to_string(copy_owner) + ", shared page " + std::to_string(old_physical) + " count " +
                        (old_seen < 0 ? std::string("not read") : std::to_string(old_seen)) + ", model " +
                        std::to_string(old_count) + " before the command";

    // Decide from the shared page where nothing else moves it, else from the copy
    bool committed = copy_held;
    bool consistent = true;
    if (old_steady && old_seen >= 0) {
      committed = old_seen + 1 == static_cast<int64_t>(old_count);
      if (!committed && old_seen != static_cast<int64_t>(old_count)) consistent = false;
      if (copy_steady && committed != copy_held) consistent = false;
      if (copy_steady && !committed && !copy_free) consistent = false;
    } else if (copy_steady && !copy_held && !copy_free) {
      consistent = false;
    }
    if (copy_count > 1) consistent = false;
    if (!consistent) fail("copy-on-write neither committed nor undone: " + where);

    // A command that failed before its reservation made no transfer, so it cannot hold a copy
    bool before_grant = status == kQuotaExceeded || status == kPoolEmpty || status == kMalformedTree ||
                        (command->descriptor.opcode() == kTree && status == kAxiError && setup_error(*command));
    if (committed && before_grant) fail("copy-on-write committed by a command that failed before its reservation: " + where);
    committed ? ++copies_committed_ : ++copies_undone_;
    note(std::string("copy-on-write of the failed command ") + (committed ? "was" : "was not") + " committed: " + where);
    scoring_busy_ = false;
    score(arrival, command, committed);

    // Check that the model took the same side
    const ModelSequence& sequence = model_.sequence(seq);
    if (!sequence.live || block >= sequence.blocks.size()) return;
    uint32_t holder = sequence.blocks[block];
    bool model_switched = holder != old_serial;
    if (model_switched != committed) {
      fail(std::string("the model ") + (model_switched ? "switched" : "kept") + " block " + std::to_string(block) +
           " after the engine " + (committed ? "committed" : "undid") + " its copy: " + where);
    } else if (committed) {
      const ModelPage& page = model_.pages().at(holder);
      if (page.count != 1 || page.owner != command->tenant) {
        fail("the model holds the committed copy at count " + std::to_string(page.count) + " owner " +
             std::to_string(page.owner) + ": " + where);
      }
    }
  };

  // Read the copy, then the shared page
  read_page_info(copy, [this, decide, old_physical](uint32_t copy_info) {
    if (old_physical < 0) {
      decide(copy_info, -1);
      return;
    }
    read_page_info(static_cast<uint32_t>(old_physical),
                   [decide, copy_info](uint32_t old_info) { decide(copy_info, old_info & YR_DBG_PAGE_INFO_COUNT_MASK); });
  });
}

Uncertainty Testbench::uncertainty_for(const Command& command) const {
  Uncertainty result;
  auto slot_of = [this](uint64_t bt) -> int64_t {
    if (bt < setup_.model.table_base) return -1;
    return static_cast<int64_t>((bt - setup_.model.table_base) / kTableSlotBytes);
  };

  // Commands still in flight may run before or after this one
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& other = *entry.second;
      if (other.serial == command.serial) continue;
      const Descriptor& descriptor = other.descriptor;
      uint16_t seq = descriptor.seq();
      if (seq >= kSequences) continue;
      const ModelSequence& sequence = model_.sequence(seq);
      uint8_t opcode = descriptor.opcode();
      if (opcode == kAppend || opcode == kTree) {
        result.used_more[other.tenant] += RefModel::blocks_for(descriptor.count()) + 2;
      }
      if ((opcode == kFree || opcode == kAccept) && sequence.live) {
        result.used_less[other.tenant] += static_cast<int64_t>(sequence.blocks.size());
        if (other.tenant == command.tenant) result.count_maybe_lower = true;
        if (opcode == kFree) result.slots_maybe_free.insert(sequence.slot);
      }
      if (opcode == kSeqNew || opcode == kFork) {
        int64_t slot = slot_of(descriptor.addr(0));
        if (slot >= 0) result.slots_maybe_held.insert(static_cast<uint32_t>(slot));
      }
    }
  }

  // Commands that completed after this one was submitted may have run after it
  for (const auto& other : history_) {
    if (other->done_cycle <= command.submit_cycle) continue;
    for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
      result.used_less[tenant] += other->effect.allocated[tenant];
      result.used_more[tenant] += other->effect.released[tenant];
    }
    uint8_t opcode = other->descriptor.opcode();
    if (opcode == kFree && other->status == kOk) {
      result.slots_maybe_held.insert(other->freed_slot);
      if (other->tenant == command.tenant) result.count_maybe_lower = true;
    }
    if (opcode == kAccept && other->tenant == command.tenant) result.count_maybe_lower = true;
    if ((opcode == kSeqNew || opcode == kFork) && other->status == kOk) {
      int64_t slot = slot_of(other->descriptor.addr(0));
      if (slot >= 0) result.slots_maybe_free.insert(static_cast<uint32_t>(slot));
    }
  }
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) result.used_less[tenant] += model_.deferred(tenant);
  return result;
}

bool Testbench::command_touches(const Command& command, uint64_t address, bool read) const {
  const Descriptor& descriptor = command.descriptor;
  uint8_t opcode = descriptor.opcode();
  uint32_t count = descriptor.count();
  uint16_t seq = descriptor.seq();

  // Operands
  if (opcode == kAppend && read) {
    for (unsigned index = 0; index < 2; ++index) {
      Range range = widen(descriptor.addr(index), uint64_t{kRowBytes} * count);
      if (covers(range.base, range.bytes, address, 1)) return true;
    }
  }
  if (opcode == kTree) {
    uint64_t rows = uint64_t{count} * descriptor.grp();
    std::vector<Range> ranges;
    if (read) {
      ranges.push_back(widen(descriptor.addr(0), count));
      ranges.push_back(widen(descriptor.addr(1), kRowBytes * rows));
      ranges.push_back(widen(descriptor.addr(2), uint64_t{kRowBytes} * count));
      ranges.push_back(widen(descriptor.addr(3), uint64_t{kRowBytes} * count));
    } else {
      ranges.push_back(widen(descriptor.addr(4), kRowBytes * rows));
    }
    for (const Range& range : ranges) {
      if (covers(range.base, range.bytes, address, 1)) return true;
    }
    const TenantSetup& layout = setup_.tenant[command.tenant];
    if (covers(layout.save_base, YR_SAVE_AREA_BYTES, address, 1)) return true;
  }

  // Pages and table of the sequence
  const ModelConfig& config = setup_.model;
  bool moves_rows = opcode == kAppend || opcode == kTree || opcode == kAccept;
  if (moves_rows && address >= config.pool_base &&
      address < config.pool_base + uint64_t{kPageBytes} * config.pool_pages) {
    uint32_t physical = static_cast<uint32_t>((address - config.pool_base) / kPageBytes);
    int32_t serial = page_serial(physical);
    if (serial < 0) return opcode == kAppend || opcode == kTree;
    if (seq < kSequences) {
      const auto& blocks = model_.sequence(seq).blocks;
      if (std::find(blocks.begin(), blocks.end(), static_cast<uint32_t>(serial)) != blocks.end()) return true;
    }
  }
  if (address >= config.table_base && address < config.table_base + uint64_t{kTableSlotBytes} * config.table_slots) {
    uint32_t slot = static_cast<uint32_t>((address - config.table_base) / kTableSlotBytes);
    if (seq < kSequences && model_.sequence(seq).live && model_.sequence(seq).slot == slot) return true;
    if ((opcode == kSeqNew || opcode == kFork) && descriptor.addr(0) == config.table_base + uint64_t{kTableSlotBytes} * slot) {
      return true;
    }
  }
  return false;
}

void Testbench::attribute_errors(Command& command, bool& possible, bool& required) const {
  possible = false;
  required = false;
  for (const ErrorEvent& event : error_events_) {
    if (event.cycle < command.submit_cycle || event.cycle > command.done_cycle) continue;
    if (!command_touches(command, event.address, event.read)) continue;
    possible = true;

    // The error is this command's alone when no other running command could have made the transfer
    bool shared = false;
    for (const Ring& ring : rings_) {
      for (const auto& entry : ring.in_flight) {
        const Command& other = *entry.second;
        if (other.serial != command.serial && command_touches(other, event.address, event.read)) shared = true;
      }
    }
    for (const auto& other : history_) {
      if (other->done_cycle >= event.cycle && command_touches(*other, event.address, event.read)) shared = true;
    }
    if (!shared) required = true;
  }
}

void Testbench::score(const Arrival& arrival, std::shared_ptr<Command> command, bool copy_committed) {
  Ring& ring = rings_[arrival.tenant];
  const Completion& entry = arrival.entry;
  const Descriptor& descriptor = command->descriptor;
  uint8_t opcode = descriptor.opcode();
  uint16_t seq = descriptor.seq();
  std::string name = std::string(opcode_name(opcode)) + " seq " + std::to_string(seq) + " (line " +
                     std::to_string(command->line) + ", tenant " + std::to_string(arrival.tenant) + ")";
  ++completions_;
  last_progress_cycle_ = cycle_;

  // Check the entry against its descriptor
  if (!entry.reserved_clear) fail(name + ": completion reserved bytes not zero");
  if (entry.opcode != opcode) fail(name + ": completion opcode " + std::to_string(entry.opcode));
  if (entry.seq != seq) fail(name + ": completion seq " + std::to_string(entry.seq));

  // Judge the status
  read_ahead_before_score(*command, entry.status);
  Uncertainty uncertainty = uncertainty_for(*command);
  attribute_errors(*command, uncertainty.axi_error_possible, uncertainty.axi_error_required);
  uncertainty.setup_error_required = setup_error(*command);
  bool restore_fault = false;
  if (seq < kSequences && model_.sequence(seq).table_fault && fault_cycle_[seq] > command->submit_cycle) {
    model_.sequence(seq).table_fault = false;
    uncertainty.fault_maybe = true;
    restore_fault = true;
  }

  // Allow AXI_ERROR while the tenant holds a failed table line, since its writes that meet its
  // stuck lines are refused
  for (unsigned other = 0; other < kSequences; ++other) {
    const ModelSequence& sequence = model_.sequence(static_cast<uint16_t>(other));
    if (sequence.live && sequence.table_fault && sequence.owner == command->tenant) uncertainty.fault_maybe = true;
  }
  Verdict verdict = model_.evaluate(command->tenant, descriptor, command->operands, uncertainty);
  if (!verdict.allows(static_cast<Status>(entry.status)) && unsure_drafts_.count(seq)) {
    settle_draft(seq, true, "its " + std::string(opcode_name(opcode)) + " completed with " + status_name(entry.status));
    verdict = model_.evaluate(command->tenant, descriptor, command->operands, uncertainty);
  }
  if (restore_fault) model_.sequence(seq).table_fault = true;
  Status status = static_cast<Status>(entry.status);
  if (entry.status != kOk) {
    ++error_statuses_;
    if (arrival.lost) ++lost_errors_;
  }
  note("done " + name + " slot " + std::to_string(entry.index) + ": " + status_name(status) + ", length " +
       std::to_string(entry.length) + (arrival.lost ? " (entry lost)" : ""));
  if (entry.status > kMalformedCommand || !verdict.allows(status)) {
    fail(name + ": status " + status_name(entry.status) + ", model expects " + verdict.text());
    status = verdict.predicted();
  }
  if (command->expecting && status != command->expected) {
    fail(name + ": status " + status_name(status) + ", the case expects " + status_name(command->expected));
  }
  check_output_untouched(*command, status, name);

  // Check per-sequence order
  if (verdict.reached_lock) check_sequence_order(*command, ring, name);
  for (auto found = ring.in_flight.begin(); found != ring.in_flight.end(); ++found) {
    if (found->second == command) {
      ring.in_flight.erase(found);
      break;
    }
  }

  // Apply to the model
  uint32_t length_before = seq < kSequences ? model_.sequence(seq).length : 0;
  bool was_live = seq < kSequences && model_.sequence(seq).live;
  uint8_t owner_before = was_live ? model_.sequence(seq).owner : 0;
  if (opcode == kFree && status == kOk && was_live) command->freed_slot = model_.sequence(seq).slot;
  command->status = status;
  command->effect = model_.apply(command->tenant, descriptor, command->operands, status, copy_committed);
  keep_aborted_draft(*command, ring);
  if (opcode == kTree) {
    if (ring.trees) --ring.trees;
    model_.set_tree_live(command->tenant, ring.trees != 0);
    uint32_t released = model_.release_deferred(command->tenant);
    command->effect.released[command->tenant] += released;
  }
  history_.push_back(command);
  uint64_t oldest = cycle_;
  for (const Ring& other : rings_) {
    for (const auto& other_entry : other.in_flight) oldest = std::min(oldest, other_entry.second->submit_cycle);
  }
  history_.erase(std::remove_if(history_.begin(), history_.end(),
                                [oldest](const std::shared_ptr<Command>& old) { return old->done_cycle < oldest; }),
                 history_.end());
  if (status != kOk && command->hinted_seq >= 0 && owner_hint_[command->hinted_seq] == command->hint_value) {
    owner_hint_[command->hinted_seq] = command->previous_hint;
  }
  if ((opcode == kSeqNew || opcode == kFork) && descriptor.addr(0) >= setup_.model.table_base) {
    claimed_slots_.erase(static_cast<uint32_t>((descriptor.addr(0) - setup_.model.table_base) / kTableSlotBytes));
  }

  // Check the reported length
  uint16_t length = model_.completion_length(descriptor);
  bool length_ok = entry.length == length;
  if (!length_ok && entry.length == 0 && was_live && seq < kSequences && owner_before != command->tenant) length_ok = true;
  if (!length_ok && opcode == kTree && entry.length == 0) {
    for (const auto& other_entry : ring.in_flight) {
      if (other_entry.second->descriptor.opcode() == kFree && other_entry.second->descriptor.seq() == seq) length_ok = true;
    }
  }
  if (!length_ok) fail(name + ": completion length " + std::to_string(entry.length) + ", model " + std::to_string(length));

  // Learn new pages and check the rows that the command wrote
  if (seq < kSequences && status == kOk) {
    const ModelSequence& sequence = model_.sequence(seq);
    if (opcode == kAppend) learn_pages(*command, length_before, sequence.length, command->effect);
    if (opcode == kTree) {
      learn_pages(*command, length_before, length_before + sequence.pending, command->effect);
      if (!sched_repeat_output(*command)) dump_tree(*command);
    }
    if (opcode == kAccept && sequence.length > length_before) {
      for (uint32_t block = length_before / kTokensPerPage; block < RefModel::blocks_for(sequence.length); ++block) {
        check_rows(seq, block, name);
      }
    }
  } else if (seq < kSequences && copy_committed) {
    learn_pages(*command, length_before, length_before, command->effect);
  }
  learn_kept_draft(*command, length_before);
  if (status == kOk && (opcode == kFree || opcode == kAccept)) unsure_drafts_.erase(seq);
  settle_moved_drafts();
  adopt_failed_accept(*command);

  std::string accounting = model_.check_accounting();
  if (!accounting.empty()) fail(name + ": model accounting: " + accounting);

  // Report a measured command
  if (command->measure) report_measure(*command, arrival, name);

  // Check the tenant's pages and charge once it has nothing in flight
  if (ring.in_flight.empty()) check_tenant_pages(command->tenant);
  sched_after_score(*command);
}

// Take the handshakes of this edge: R beats that end a descriptor, W beats of completion entries
// A command that reached its sequence locks must complete after every earlier command of its ring
// that was dispatched on one of its sequences. An earlier command that failed at decode locked
// nothing, so the specification leaves that pair unordered.
void Testbench::check_sequence_order(const Command& command, const Ring& ring, const std::string& name) {
  auto numbers = [](const Descriptor& descriptor) {
    std::set<uint16_t> result;
    if (descriptor.seq() < kSequences) result.insert(descriptor.seq());
    if (descriptor.opcode() == kFork && descriptor.arg() < kSequences) result.insert(descriptor.arg());
    return result;
  };
  std::set<uint16_t> mine = numbers(command.descriptor);
  ++order_checks_;
  for (const auto& entry : ring.in_flight) {
    const Command& earlier = *entry.second;
    if (earlier.serial >= command.serial) continue;
    std::set<uint16_t> theirs = numbers(earlier.descriptor);
    int shared = -1;
    for (uint16_t number : mine) {
      if (theirs.count(number)) shared = number;
    }
    if (shared < 0) continue;

    // Judge the earlier command on the model as it stands, before this one is applied
    Verdict verdict = model_.evaluate(earlier.tenant, earlier.descriptor, earlier.operands, uncertainty_for(earlier));
    std::string other = "line " + std::to_string(earlier.line) + " (" + opcode_name(earlier.descriptor.opcode()) +
                        " seq " + std::to_string(earlier.descriptor.seq()) + ")";
    if (verdict.executes) {
      fail("order: " + name + " completed ahead of " + other + ", an earlier command of its ring on seq " +
           std::to_string(shared) + " that was dispatched");
    } else {
      note("order: " + name + " completed ahead of " + other + ", which failed at decode (" + verdict.text() + ")");
    }
  }
}

void Testbench::watch_ports(const ManagerOut& out, const ManagerIn& in) {
  if (out.arvalid && in.arready) read_track_[out.arid % kReadIds] = ReadTrack{out.araddr & kAddressMask, 0};
  if (in.rvalid && out.rready) {
    ReadTrack& track = read_track_[in.rid % kReadIds];
    descriptor_beat((track.address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * track.beat);
    ++track.beat;
  }

  // Pair W beats with their write addresses, in AW order, whichever came first
  if (out.awvalid && in.awready) write_track_.push_back(WriteTrack{out.awaddr & kAddressMask, out.awlen + 1u, 0});
  if (out.wvalid && in.wready) write_beat_cycles_.push_back(cycle_);
  while (!write_track_.empty() && !write_beat_cycles_.empty()) {
    WriteTrack& burst = write_track_.front();
    uint64_t beat = (burst.address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * burst.done;
    for (const TenantSetup& ring : setup_.tenant) {
      if (covers(ring.cq_base, uint64_t{kCompletionBytes} * ring.cq_size, beat, kBeatBytes)) {
        completion_beat_cycle_[beat] = write_beat_cycles_.front();
      }
    }
    write_beat_cycles_.pop_front();
    if (++burst.done == burst.beats) write_track_.pop_front();
  }
}

// Mark the command whose descriptor ends with this beat, once
void Testbench::descriptor_beat(uint64_t address) {
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    const TenantSetup& ring = setup_.tenant[tenant];
    if (address < ring.sq_base || address >= ring.sq_base + uint64_t{kDescriptorBytes} * ring.sq_size) continue;
    uint64_t offset = address - ring.sq_base;
    if (offset % kDescriptorBytes != kDescriptorBytes - kBeatBytes) return;
    auto range = rings_[tenant].in_flight.equal_range(static_cast<uint16_t>(offset / kDescriptorBytes));
    for (auto entry = range.first; entry != range.second; ++entry) {
      if (entry->second->descriptor_beat_cycle == 0) entry->second->descriptor_beat_cycle = cycle_;
    }
    return;
  }
}

// Cycles at the ports from the R beat that ends the descriptor to the W beat of the completion
// entry, or 0 when either was not seen
uint64_t Testbench::port_interval(const Command& command, const Arrival& arrival) const {
  auto end = completion_beat_cycle_.find(arrival.entry_address & ~uint64_t{kBeatBytes - 1});
  if (command.descriptor_beat_cycle == 0 || end == completion_beat_cycle_.end()) return 0;
  if (end->second < command.descriptor_beat_cycle) return 0;
  return end->second - command.descriptor_beat_cycle;
}

void Testbench::report_measure(const Command& command, const Arrival& arrival, const std::string& name) {
  uint64_t start = command.doorbell_cycle ? command.doorbell_cycle : command.submit_cycle;
  uint64_t cycles = arrival.cycle - start;
  double share = cycles ? static_cast<double>(axi_->read_beats() - command.beats_at_doorbell) / cycles : 0.0;
  char text[240];
  std::snprintf(text, sizeof text, "measure: %s took %llu cycles from doorbell to completion, read beats in %.1f%% of them",
                name.c_str(), static_cast<unsigned long long>(cycles), 100.0 * share);
  std::printf("top: %s\n", text);
  uint64_t ports = port_interval(command, arrival);
  if (ports == 0) {
    fail(name + ": the descriptor's last R beat or the completion's W beat was not seen at the ports");
  } else {
    std::snprintf(text, sizeof text,
                  "measure: %s took %llu cycles at the ports, from the last R beat of its descriptor to the W beat "
                  "of its completion",
                  name.c_str(), static_cast<unsigned long long>(ports));
    std::printf("top: %s\n", text);
  }
  if (command.measure_max_cycles && ports > command.measure_max_cycles) {
    target_misses_.push_back(name + ": took " + std::to_string(ports) + " cycles at the ports, target " +
                             std::to_string(command.measure_max_cycles));
    std::printf("top: target missed: %s\n", target_misses_.back().c_str());
  }
  if (command.measure_min_share > 0.0 && 100.0 * share < command.measure_min_share) {
    target_misses_.push_back(name + ": read beats in " + std::to_string(100.0 * share) + "% of cycles, target " +
                             std::to_string(command.measure_min_share) + "%");
    std::printf("top: target missed: %s\n", target_misses_.back().c_str());
  }
}

std::string Testbench::running_commands() const {
  std::string text;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& command = *entry.second;
      if (!text.empty()) text += ", ";
      text += std::string(opcode_name(command.descriptor.opcode())) + " seq " + std::to_string(command.descriptor.seq()) +
              " (line " + std::to_string(command.line) + ", submitted at cycle " + std::to_string(command.submit_cycle) + ")";
    }
  }
  return text.empty() ? "none" : text;
}

// A page whose holder is being freed, accepted or aborted may already be free in the engine
bool Testbench::page_leaving(uint32_t serial, uint64_t except) const {
  if (unsure_draft_page(serial)) return true;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      if (entry.second->serial == except) continue;
      const Descriptor& descriptor = entry.second->descriptor;
      uint8_t opcode = descriptor.opcode();
      if ((opcode != kFree && opcode != kAccept && opcode != kTree) || descriptor.seq() >= kSequences) continue;
      const auto& blocks = model_.sequence(descriptor.seq()).blocks;
      if (std::find(blocks.begin(), blocks.end(), serial) != blocks.end()) return true;
    }
  }
  return false;
}

// A page that a running command may free: any page under FREE, a page wholly beyond L under
// ACCEPT, and a shared partial page that an APPEND or a TREE may copy away. A sibling's own copy of a
// shared page stays held, so it is never taken for the copy of another command.
bool Testbench::page_may_be_freed(uint32_t serial, uint64_t except) const {
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      if (entry.second->serial == except) continue;
      const Descriptor& descriptor = entry.second->descriptor;
      uint8_t opcode = descriptor.opcode();
      if (descriptor.seq() >= kSequences) continue;
      const ModelSequence& sequence = model_.sequence(descriptor.seq());
      for (uint32_t block = 0; block < sequence.blocks.size(); ++block) {
        if (sequence.blocks[block] != serial) continue;
        if (opcode == kFree) return true;
        if (opcode == kAccept && block >= RefModel::blocks_for(sequence.length)) return true;
        uint32_t end = sequence.length + sequence.pending;
        bool shared = model_.pages().at(serial).count > 1;
        if ((opcode == kAppend || opcode == kTree) && shared && end % kTokensPerPage != 0 && block == end / kTokensPerPage) {
          return true;
        }
      }
    }
  }
  return false;
}

bool Testbench::claimable(uint32_t physical) const {
  int32_t serial = page_serial(physical);
  return serial < 0 || page_leaving(static_cast<uint32_t>(serial));
}

std::string Testbench::page_holders(uint32_t serial) const {
  std::string text;
  for (unsigned seq = 0; seq < kSequences; ++seq) {
    const ModelSequence& sequence = model_.sequence(static_cast<uint16_t>(seq));
    if (!sequence.live) continue;
    for (uint32_t block = 0; block < sequence.blocks.size(); ++block) {
      if (sequence.blocks[block] != serial) continue;
      text += (text.empty() ? "" : ", ") + std::string("seq ") + std::to_string(seq) + " block " + std::to_string(block);
    }
  }
  return text.empty() ? "held by no sequence" : text;
}

int32_t Testbench::page_serial(uint32_t physical) const {
  auto found = physical_.find(physical);
  if (found == physical_.end()) return -1;
  auto page = model_.pages().find(found->second);
  if (page == model_.pages().end() || page->second.physical != static_cast<int32_t>(physical)) return -1;

  // A page the model defers may already be free, since its owner's TREE may not have started
  if (page->second.count == 0) return -1;
  return static_cast<int32_t>(found->second);
}

bool Testbench::rows_match(uint16_t seq, uint32_t block, uint32_t physical, const RowPairs* later) const {
  const ModelSequence& sequence = model_.sequence(seq);
  const ModelPage& page = model_.pages().at(sequence.blocks.at(block));
  uint32_t rows = std::min(kTokensPerPage, sequence.length + sequence.pending - block * kTokensPerPage);
  uint64_t base = setup_.model.pool_base + uint64_t{kPageBytes} * physical;
  Row row;
  for (uint32_t slot = 0; slot < rows; ++slot) {
    const std::pair<Row, Row>* moved = nullptr;
    if (later != nullptr) {
      auto found = later->find(block * kTokensPerPage + slot);
      if (found != later->end()) moved = &found->second;
    }
    memory_.read(base + kRowBytes * slot, row.data(), kRowBytes);
    if (row != page.key[slot] && (moved == nullptr || row != moved->first)) return false;
    memory_.read(base + kPageBytes / 2 + kRowBytes * slot, row.data(), kRowBytes);
    if (row != page.value[slot] && (moved == nullptr || row != moved->second)) return false;
  }
  return true;
}

// Rows that the next command on the sequence, an ACCEPT, may already have moved. The sequence is
// unlocked when the command completes inside the engine, so the ACCEPT can write its first rows
// before this command's completion entry reaches memory. Each such row may hold either value.
Testbench::RowPairs Testbench::later_rows(const Command& command) const {
  RowPairs rows;
  uint16_t seq = command.descriptor.seq();
  if (seq >= kSequences) return rows;
  const Command* next = nullptr;
  for (const auto& entry : rings_[command.tenant].in_flight) {
    const Command& other = *entry.second;
    if (other.serial <= command.serial || other.descriptor.seq() != seq) continue;
    if (next == nullptr || other.serial < next->serial) next = &other;
  }
  if (next == nullptr || next->descriptor.opcode() != kAccept) return rows;

  // Follow the model's ACCEPT, which fails without moving a row if a path bit is at or above S
  const ModelSequence& sequence = model_.sequence(seq);
  uint64_t path = next->descriptor.addr(0);
  if (sequence.pending < 64 && (path >> sequence.pending) != 0) return rows;
  uint32_t kept = 0;
  for (uint32_t node = 0; node < sequence.pending; ++node) {
    if (!(path >> node & 1)) continue;
    uint32_t from = sequence.length + node;
    rows.emplace(sequence.length + kept, std::make_pair(model_.key_at(seq, from), model_.value_at(seq, from)));
    ++kept;
  }
  return rows;
}

// A page written while the command ran that holds the first rows of the block, as a copy would
int32_t Testbench::find_copy(const Command& command, uint16_t seq, uint32_t block) const {
  const ModelSequence& sequence = model_.sequence(seq);
  const ModelPage& page = model_.pages().at(sequence.blocks.at(block));
  uint32_t rows = (sequence.length + sequence.pending) % kTokensPerPage;
  Row row;
  for (const auto& written : pool_written_) {
    if (written.second < command.submit_cycle) continue;
    int32_t holder = page_serial(written.first);
    if (holder >= 0 && (std::find(sequence.blocks.begin(), sequence.blocks.end(), static_cast<uint32_t>(holder)) !=
                            sequence.blocks.end() ||
                        !page_may_be_freed(static_cast<uint32_t>(holder), command.serial))) {
      continue;
    }
    uint64_t base = setup_.model.pool_base + uint64_t{kPageBytes} * written.first;
    bool same = true;
    for (uint32_t slot = 0; slot < rows && same; ++slot) {
      memory_.read(base + kRowBytes * slot, row.data(), kRowBytes);
      same = row == page.key[slot];
      memory_.read(base + kPageBytes / 2 + kRowBytes * slot, row.data(), kRowBytes);
      same = same && row == page.value[slot];
    }
    if (same) return static_cast<int32_t>(written.first);
  }
  return -1;
}

bool Testbench::learn_pages(const Command& command, uint32_t first_position, uint32_t end_position,
                            const Effect& effect, bool may_miss) {
  uint16_t seq = command.descriptor.seq();
  uint32_t first_block = first_position / kTokensPerPage;
  uint32_t last_block = end_position > first_position ? (end_position - 1) / kTokensPerPage : first_block;
  bool partial = first_position % kTokensPerPage != 0;
  const ModelConfig& config = setup_.model;

  // Index the pages written while the command ran by the first row of each slot
  std::unordered_multimap<uint64_t, uint32_t> index;
  auto row_key = [](uint32_t slot, const uint8_t* row) {
    uint64_t key = slot;
    for (unsigned byte = 0; byte < 16; ++byte) key = key * 1099511628211ull ^ row[byte];
    return key;
  };
  bool indexed = false;
  RowPairs later = later_rows(command);
  auto match = [&](uint32_t block) -> int32_t {
    if (!indexed) {
      indexed = true;
      Row row;
      const auto& own = model_.sequence(seq).blocks;
      for (const auto& written : pool_written_) {
        if (written.second < command.submit_cycle || !claimable(written.first)) continue;
        int32_t holder = page_serial(written.first);
        if (holder >= 0 && std::find(own.begin(), own.end(), static_cast<uint32_t>(holder)) != own.end()) continue;
        for (uint32_t slot = 0; slot < kTokensPerPage; ++slot) {
          memory_.read(config.pool_base + uint64_t{kPageBytes} * written.first + kRowBytes * slot, row.data(), 16);
          index.emplace(row_key(slot, row.data()), written.first);
        }
      }
    }
    const ModelSequence& sequence = model_.sequence(seq);
    const ModelPage& page = model_.pages().at(sequence.blocks[block]);
    uint32_t first_row = std::max(first_position, block * kTokensPerPage) % kTokensPerPage;
    if (end_position == first_position) first_row = 0;
    std::set<uint32_t> candidates;
    auto matches = index.equal_range(row_key(first_row, page.key[first_row].data()));
    for (auto candidate = matches.first; candidate != matches.second; ++candidate) candidates.insert(candidate->second);
    auto moved = later.find(block * kTokensPerPage + first_row);
    if (moved != later.end()) {
      matches = index.equal_range(row_key(first_row, moved->second.first.data()));
      for (auto candidate = matches.first; candidate != matches.second; ++candidate) candidates.insert(candidate->second);
    }
    int32_t chosen = -1;
    unsigned alike = 0;
    for (uint32_t candidate : candidates) {
      if (!claimable(candidate) || !rows_match(seq, block, candidate, &later)) continue;
      ++alike;
      if (chosen < 0) chosen = static_cast<int32_t>(candidate);
    }
    if (alike > 1) {
      note("seq " + std::to_string(seq) + " block " + std::to_string(block) + ": " + std::to_string(alike) +
           " pages hold the same rows, page " + std::to_string(chosen) + " taken");
    }
    return chosen;
  };
  auto assign = [&](uint32_t block, int32_t physical) {
    uint32_t serial = model_.sequence(seq).blocks[block];
    model_.page(serial).physical = physical;
    physical_[static_cast<uint32_t>(physical)] = serial;
  };

  for (uint32_t block = first_block; block <= last_block && block < model_.sequence(seq).blocks.size(); ++block) {
    uint32_t serial = model_.sequence(seq).blocks[block];
    int32_t known = model_.page(serial).physical;
    std::string where = "seq " + std::to_string(seq) + " block " + std::to_string(block);
    if (known >= 0) {
      if (rows_match(seq, block, static_cast<uint32_t>(known), &later)) continue;

      // The engine copied a page that the model saw unshared after a sharer left
      if (block == first_block && partial) {
        int32_t copy = match(block);
        if (copy >= 0) {
          model_.adopt_copy(seq, block, command.tenant);
          assign(block, copy);
          note(where + ": the engine copied the partial page while its sharer left");
          continue;
        }
      }
      check_rows(seq, block, "line " + std::to_string(command.line));
      continue;
    }
    int32_t physical = match(block);
    if (physical >= 0) {
      assign(block, physical);
      continue;
    }

    // The engine wrote in place where the model expected a copy
    if (block == first_block && partial && effect.replaced_page != 0 &&
        model_.pages().count(effect.replaced_page) != 0) {
      int32_t old = model_.pages().at(effect.replaced_page).physical;
      std::string text = where + ": the engine wrote the partial page in place while its sharer left";
      if (old >= 0 && model_.undo_copy(seq, block, effect.replaced_page) &&
          rows_match(seq, block, static_cast<uint32_t>(old), &later)) {
        note(text);
        continue;
      }
    }
    if (may_miss) return false;
    fail(where + ": no page written by line " + std::to_string(command.line) + " holds the expected K and V rows");
  }
  return true;
}

void Testbench::check_rows(uint16_t seq, uint32_t block, const std::string& context) {
  const ModelSequence& sequence = model_.sequence(seq);
  const ModelPage& page = model_.pages().at(sequence.blocks.at(block));
  if (page.physical < 0) {
    fail(context + ": seq " + std::to_string(seq) + " block " + std::to_string(block) + " has no known page");
    return;
  }
  uint32_t valid_end = sequence.length + sequence.pending;
  uint32_t rows = std::min(kTokensPerPage, valid_end - block * kTokensPerPage);
  uint64_t base = setup_.model.pool_base + uint64_t{kPageBytes} * static_cast<uint32_t>(page.physical);
  Row row;
  for (uint32_t slot = 0; slot < rows; ++slot) {
    memory_.read(base + kRowBytes * slot, row.data(), kRowBytes);
    bool key_ok = row == page.key[slot];
    memory_.read(base + kPageBytes / 2 + kRowBytes * slot, row.data(), kRowBytes);
    bool value_ok = row == page.value[slot];
    if (!key_ok || !value_ok) {
      fail(context + ": seq " + std::to_string(seq) + " position " + std::to_string(block * kTokensPerPage + slot) +
           (key_ok ? " V" : " K") + " row in page " + std::to_string(page.physical) + " differs from the model");
      return;
    }
  }
}

void Testbench::dump_tree(const Command& command) {
  const Descriptor& descriptor = command.descriptor;
  uint16_t seq = descriptor.seq();
  uint32_t nodes = descriptor.count();
  uint32_t grp = descriptor.grp();
  uint32_t prefix = model_.sequence(seq).length;
  uint32_t rows = nodes * grp;

  std::vector<uint8_t> blob(64, 0);
  auto put32 = [&](size_t offset, uint32_t value) { std::memcpy(&blob[offset], &value, 4); };
  std::memcpy(blob.data(), "YRTREE01", 8);
  put32(8, prefix);
  put32(12, nodes);
  put32(16, grp);
  put32(20, command.tenant);
  put32(24, seq);
  put32(28, 0);
  double scale = setup_.scale();
  std::memcpy(&blob[32], &scale, 8);
  std::vector<uint8_t> parents(64, 0);
  for (uint32_t node = 0; node < nodes; ++node) parents[node] = static_cast<uint8_t>(command.operands.parents[node]);
  blob.insert(blob.end(), parents.begin(), parents.end());
  auto append = [&](const Row& row) { blob.insert(blob.end(), row.begin(), row.end()); };
  for (const Row& row : command.operands.query) append(row);
  for (uint32_t position = 0; position < prefix; ++position) append(model_.key_at(seq, position));
  for (uint32_t position = 0; position < prefix; ++position) append(model_.value_at(seq, position));
  for (const Row& row : command.operands.key) append(row);
  for (const Row& row : command.operands.value) append(row);
  std::vector<uint8_t> output(uint64_t{kRowBytes} * rows);
  memory_.read(descriptor.addr(4), output.data(), output.size());
  blob.insert(blob.end(), output.begin(), output.end());

  char name[64];
  std::snprintf(name, sizeof name, "/tree_%04u.bin", tree_dumps_++);
  std::ofstream file(options_.out_dir + name, std::ios::binary);
  file.write(reinterpret_cast<const char*>(blob.data()), static_cast<std::streamsize>(blob.size()));
  if (!file) fail(std::string("cannot write ") + options_.out_dir + name);
}

void Testbench::read_page_info(uint32_t page, std::function<void(uint32_t)> done) {
  ++checks_pending_;
  page_reads_.push_back(PageRead{page, std::move(done)});
  if (!page_read_active_) start_page_read();
}

// One page read at a time, since a DBG_PAGE write is refused until the last read is done
void Testbench::start_page_read() {
  if (page_reads_.empty()) return;
  page_read_active_ = true;
  uint32_t page = page_reads_.front().page;
  lite_->write(YR_DBG_PAGE, page, [this, page](uint32_t, uint8_t response) {
    if (response != YR_RESP_OKAY) fail("DBG_PAGE write of page " + std::to_string(page) + " refused");
  });
  auto polls = std::make_shared<unsigned>(0);
  auto poll = std::make_shared<std::function<void()>>();
  std::weak_ptr<std::function<void()>> weak = poll;
  *poll = [this, page, polls, weak]() {
    auto again = weak.lock();
    lite_->read(YR_DBG_PAGE_INFO, [this, page, polls, again](uint32_t data, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("DBG_PAGE_INFO read refused");
      if (!(data & YR_DBG_PAGE_INFO_DONE) && ++*polls < kPageInfoPolls) {
        (*again)();
        return;
      }
      PageRead read = std::move(page_reads_.front());
      page_reads_.pop_front();
      --checks_pending_;
      page_read_active_ = false;
      if (data & YR_DBG_PAGE_INFO_DONE) {
        read.done(data);
      } else {
        fail("DBG_PAGE_INFO of page " + std::to_string(page) + " never shows DONE");
      }
      if (!page_read_active_) start_page_read();
    });
  };
  (*poll)();
}

void Testbench::expect_register(uint32_t address, uint32_t mask, uint32_t expected, const std::string& what) {
  ++checks_pending_;
  lite_->read(address, [this, mask, expected, what](uint32_t data, uint8_t response) {
    --checks_pending_;
    if (response != YR_RESP_OKAY) {
      fail(what + ": read refused");
    } else if ((data & mask) != (expected & mask)) {
      fail(what + ": reads " + hex(data) + ", expected " + hex(expected));
    }
  });
}

void Testbench::expect_range(uint32_t address, uint32_t low, uint32_t high, const std::string& what) {
  ++checks_pending_;
  lite_->read(address, [this, low, high, what](uint32_t data, uint8_t response) {
    --checks_pending_;
    if (response != YR_RESP_OKAY) {
      fail(what + ": read refused");
    } else if (data < low || data > high) {
      fail(what + " reads " + std::to_string(data) + ", expected " + std::to_string(low) +
           (high != low ? " to " + std::to_string(high) : std::string()));
    } else {
      note(what + " reads " + std::to_string(data));
    }
  });
}

// The engine must settle once every command has completed
void Testbench::poll_idle(uint64_t deadline) {
  ++checks_pending_;
  lite_->read(YR_STATUS, [this, deadline](uint32_t data, uint8_t response) {
    --checks_pending_;
    if (response != YR_RESP_OKAY) {
      fail("STATUS read refused");
    } else if (!(data & YR_STATUS_IDLE)) {
      if (cycle_ < deadline) {
        poll_idle(deadline);
      } else {
        fail("STATUS.IDLE still 0 " + std::to_string(kIdleCycles) + " cycles after the last completion");
      }
    }
  });
}

void Testbench::check_tenant_pages(uint8_t tenant) {
  if (phase() == ResetPhase::kAsserted) return;

  // Leave the charge of a tenant with draft rows of an unknown outcome to the next check
  for (uint16_t seq : unsure_drafts_) {
    if (model_.sequence(seq).owner == tenant) return;
  }
  expect_register(tenant_register(tenant, YR_USED), YR_USED_MASK, model_.used(tenant),
                  "USED of tenant " + std::to_string(tenant));

  // Sample the tenant's pages, the newest first
  unsigned budget = kPagesCheckedPerCompletion;
  for (auto entry = model_.pages().rbegin(); entry != model_.pages().rend() && budget; ++entry) {
    const ModelPage& page = entry->second;
    if (page.owner != tenant || page.physical < 0) continue;
    --budget;
    uint32_t expected = page.count | uint32_t{tenant} << YR_DBG_PAGE_INFO_OWNER_SHIFT;
    uint32_t physical = static_cast<uint32_t>(page.physical);
    std::string holders = page_holders(entry->first);
    read_page_info(physical, [this, expected, physical, holders](uint32_t info) {
      uint32_t seen = info & (YR_DBG_PAGE_INFO_COUNT_MASK | YR_DBG_PAGE_INFO_OWNER_MASK);
      if (seen != expected) {
        fail("page " + std::to_string(physical) + " (" + holders + "): count " + std::to_string(seen & 0xff) +
             " owner " + std::to_string(seen >> 8 & 0xf) + ", model count " + std::to_string(expected & 0xff) +
             " owner " + std::to_string(expected >> 8 & 0xf));
      }
    });
  }
}

void Testbench::final_check() {
  if (final_checked_) {
    if (quiet()) finished_ = true;
    return;
  }
  if (probe_unsure_drafts()) return;
  final_checked_ = true;
  note("final check after " + std::to_string(table_reads_) + " block-table reads and " +
       std::to_string(table_writes_) + " block-table writes");

  // Check the model and every row of every live sequence
  std::string accounting = model_.check_accounting();
  if (!accounting.empty()) fail("model accounting: " + accounting);
  std::map<int32_t, uint32_t> seen;
  for (unsigned seq = 0; seq < kSequences; ++seq) {
    const ModelSequence& sequence = model_.sequence(static_cast<uint16_t>(seq));
    if (!sequence.live) continue;
    for (uint32_t block = 0; block < sequence.blocks.size(); ++block) {
      check_rows(static_cast<uint16_t>(seq), block, "final check");
    }
  }
  for (const auto& entry : model_.pages()) {
    if (entry.second.physical < 0) continue;
    auto inserted = seen.emplace(entry.second.physical, entry.first);
    if (!inserted.second) fail("page " + std::to_string(entry.second.physical) + " holds two different model pages");
  }

  // Scan the counts of the pool: referenced pages and free pages must partition it
  uint32_t pages = setup_.model.pool_pages;
  if (pages <= kFullScanPages) {
    note("reading the count and owner of all " + std::to_string(pages) + " pages");
    for (uint32_t physical = 0; physical < pages; ++physical) {
      int32_t serial = page_serial(physical);
      uint32_t expected = 0;
      bool check_owner = false;
      if (serial >= 0) {
        const ModelPage& page = model_.pages().at(static_cast<uint32_t>(serial));
        expected = page.count | uint32_t{page.owner} << YR_DBG_PAGE_INFO_OWNER_SHIFT;
        check_owner = true;
      }
      read_page_info(physical, [this, physical, expected, check_owner](uint32_t info) {
        uint32_t mask = YR_DBG_PAGE_INFO_COUNT_MASK | (check_owner ? YR_DBG_PAGE_INFO_OWNER_MASK : 0u);
        if ((info & mask) != expected) {
          fail("page " + std::to_string(physical) + ": count " + std::to_string(info & 0xff) + " owner " +
               std::to_string(info >> 8 & 0xf) + ", model count " + std::to_string(expected & 0xff) +
               (check_owner ? " owner " + std::to_string(expected >> 8 & 0xf) : std::string(" (free)")));
        }
      });
    }
  } else {
    for (unsigned tenant = 0; tenant < kTenants; ++tenant) check_tenant_pages(static_cast<uint8_t>(tenant));
  }
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    expect_register(tenant_register(tenant, YR_USED), YR_USED_MASK, model_.used(tenant),
                    "USED of tenant " + std::to_string(tenant));
    const Ring& ring = rings_[tenant];
    if (setup_.tenant[tenant].msi && ring.msi_count + ring.cq_lost != ring.cq_written) {
      fail("tenant " + std::to_string(tenant) + " sent " + std::to_string(ring.msi_count) + " MSI writes for " +
           std::to_string(ring.cq_written) + " completions");
    }
  }
  expect_range(YR_FAULT_COUNT, expected_faults_, expected_faults_ + faults_maybe_, "FAULT_COUNT");
  poll_idle(cycle_ + kIdleCycles);
  uint32_t written = 0;
  uint32_t lost = 0;
  for (const Ring& ring : rings_) {
    written += ring.cq_written;
    lost += ring.cq_lost;
  }
  expect_range(YR_CMD_COUNT, written - lost, written, "CMD_COUNT");
  expect_range(YR_ERROR_COUNT, error_statuses_ - lost_errors_, error_statuses_, "ERROR_COUNT");
  uint32_t axi_errors = static_cast<uint32_t>(axi_->error_responses() - error_responses_at_reset_);
  expect_range(YR_AXI_ERROR_COUNT, axi_errors, axi_errors, "AXI_ERROR_COUNT");
  wait_reason_ = "final register reads";
  wait_until_ = [this]() { return quiet(); };
}

bool Testbench::table_slot_allowed(uint32_t slot) const {
  return model_.slot_held(slot) || claimed_slots_.count(slot) != 0;
}

bool Testbench::operand_read_allowed(uint64_t address, uint64_t bytes) const {
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Descriptor& descriptor = entry.second->descriptor;
      uint32_t count = descriptor.count();
      std::vector<Range> ranges;
      if (descriptor.opcode() == kAppend) {
        ranges.push_back(widen(descriptor.addr(0), uint64_t{kRowBytes} * count));
        ranges.push_back(widen(descriptor.addr(1), uint64_t{kRowBytes} * count));
      } else if (descriptor.opcode() == kTree) {
        uint64_t rows = uint64_t{count} * descriptor.grp();
        ranges.push_back(widen(descriptor.addr(0), count));
        ranges.push_back(widen(descriptor.addr(1), kRowBytes * rows));
        ranges.push_back(widen(descriptor.addr(2), uint64_t{kRowBytes} * count));
        ranges.push_back(widen(descriptor.addr(3), uint64_t{kRowBytes} * count));
      }
      for (const Range& range : ranges) {
        if (covers(range.base, range.bytes, address, bytes)) return true;
      }
    }
  }
  return false;
}

bool Testbench::operand_write_allowed(uint64_t address, uint64_t bytes) const {
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Descriptor& descriptor = entry.second->descriptor;
      if (descriptor.opcode() != kTree) continue;
      Range range = widen(descriptor.addr(4), uint64_t{kRowBytes} * descriptor.count() * descriptor.grp());
      if (covers(range.base, range.bytes, address, bytes)) return true;
    }
  }
  return false;
}

bool Testbench::pool_read_allowed(uint32_t page, uint32_t first_slot, uint32_t last_slot, bool value_half) const {
  (void)value_half;
  int32_t serial = page_serial(page);
  bool leaving = serial >= 0 && page_leaving(static_cast<uint32_t>(serial));
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& command = *entry.second;
      uint8_t opcode = command.descriptor.opcode();
      uint16_t seq = command.descriptor.seq();
      if (serial < 0 || leaving) {
        // A page the model does not know yet must be one the command wrote itself
        auto written = pool_written_.find(page);
        if ((opcode == kAppend || opcode == kTree) && written != pool_written_.end() &&
            written->second >= command.submit_cycle) {
          return true;
        }
        if (serial < 0) continue;
      }
      if (seq >= kSequences) continue;
      const ModelSequence& sequence = model_.sequence(seq);
      if (!sequence.live || sequence.owner != command.tenant) continue;
      uint32_t limit = sequence.length + sequence.pending + (opcode == kTree ? command.descriptor.count() : 0);
      for (uint32_t block = 0; block < sequence.blocks.size(); ++block) {
        if (sequence.blocks[block] == static_cast<uint32_t>(serial) && block * kTokensPerPage + last_slot < limit) {
          return true;
        }
      }
    }
  }
  (void)first_slot;
  return false;
}

bool Testbench::pool_write_allowed(uint32_t page, uint32_t first_slot, uint32_t last_slot, std::string& why) const {
  int32_t serial = page_serial(page);
  if (serial >= 0 && page_leaving(static_cast<uint32_t>(serial))) serial = -1;
  bool sharer_leaving = false;
  bool writer = false;
  for (const Ring& ring : rings_) {
    for (const auto& entry : ring.in_flight) {
      const Command& command = *entry.second;
      uint8_t opcode = command.descriptor.opcode();
      uint16_t seq = command.descriptor.seq();
      if (opcode == kFree || opcode == kAccept) sharer_leaving = true;
      if (opcode != kAppend && opcode != kTree && opcode != kAccept) continue;
      if (serial < 0) return true;
      if (seq >= kSequences) continue;
      const ModelSequence& sequence = model_.sequence(seq);
      if (!sequence.live || sequence.owner != command.tenant) continue;
      for (uint32_t block = 0; block < sequence.blocks.size(); ++block) {
        if (sequence.blocks[block] != static_cast<uint32_t>(serial)) continue;
        if (block * kTokensPerPage + first_slot < sequence.length) {
          why = "rewrites committed position " + std::to_string(block * kTokensPerPage + first_slot) + " of seq " +
                std::to_string(seq);
          return false;
        }
        writer = true;
      }
    }
  }
  (void)last_slot;
  if (serial < 0) {
    why = "no command that allocates pages is running";
    return false;
  }
  if (!writer) {
    why = "no command on a sequence holding the page is running";
    return false;
  }
  if (model_.pages().at(static_cast<uint32_t>(serial)).count > 1 && !sharer_leaving) {
    why = "the page is shared";
    return false;
  }
  return true;
}

void Testbench::on_read(const ReadEvent& event) {
  uint64_t address = event.address;
  uint64_t bytes = uint64_t{kBeatBytes} * event.beats - address % kBeatBytes;
  std::string where = "read of " + std::to_string(event.beats) + " beats at " + hex(address);
  const ModelConfig& config = setup_.model;

  sched_traffic(true, address, bytes);
  if (event.response != kRespOkay) {
    error_events_.push_back(ErrorEvent{event.cycle + 0, true, address, static_cast<unsigned>(bytes)});
    note("error response injected on " + where);
  }

  // Rings
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    const TenantSetup& ring = setup_.tenant[tenant];
    if (covers(ring.sq_base, uint64_t{kDescriptorBytes} * ring.sq_size, address, bytes)) {
      check_attributes(where, event.attributes, kClassRing, true, false);
      if (event.response != kRespOkay) {
        ++expected_faults_;
        note("tenant " + std::to_string(tenant) + " descriptor fetch failed, ring halts");
      }
      return;
    }
    if (overlaps(ring.cq_base, uint64_t{kCompletionBytes} * ring.cq_size, address, bytes)) {
      fail(where + ": the engine reads a completion ring");
      return;
    }
    if (covers(ring.save_base, YR_SAVE_AREA_BYTES, address, bytes)) {
      check_attributes(where, event.attributes, kClassSave, true, false);
      if (rings_[tenant].trees == 0) fail(where + ": save area of tenant " + std::to_string(tenant) + " with no TREE");
      sched_save_read(tenant, address, bytes);
      return;
    }
  }

  // Block tables
  if (covers(config.table_base, uint64_t{kTableSlotBytes} * config.table_slots, address, bytes)) {
    uint32_t slot = static_cast<uint32_t>((address - config.table_base) / kTableSlotBytes);
    ++table_reads_;

    // Tell walks from cache fills by length. A walk of a table that holds one line also reads
    // one beat, so such a read is either while a FORK or FREE of the slot's sequence runs. A
    // FORK's child slot is claimed until the harness has seen its completion, and a FREE of the
    // child may walk it before then, so a claimed slot counts as walked by any FORK or FREE.
    bool walking = false;
    auto held = model_.slots().find(slot);
    bool claimed = held == model_.slots().end() && claimed_slots_.count(slot) != 0;
    for (const Ring& ring : rings_) {
      for (const auto& entry : ring.in_flight) {
        const Descriptor& descriptor = entry.second->descriptor;
        bool walker = descriptor.opcode() == kFork || descriptor.opcode() == kFree;
        if (walker && (claimed || (held != model_.slots().end() && descriptor.seq() == held->second))) {
          walking = true;
        }
      }
    }
    check_attributes(where, event.attributes, kClassTable, event.beats == 1, event.beats > 1 || walking);
    if (!table_slot_allowed(slot)) fail(where + ": table slot " + std::to_string(slot) + " held by no sequence");
    table_read_ahead(event, slot);
    return;
  }

  // Pages
  if (pool_bound_check(address, bytes, where)) return;
  if (covers(config.pool_base, uint64_t{kPageBytes} * config.pool_pages, address, bytes)) {
    uint32_t page = static_cast<uint32_t>((address - config.pool_base) / kPageBytes);
    uint32_t offset = static_cast<uint32_t>((address - config.pool_base) % kPageBytes);
    bool value_half = offset >= kPageBytes / 2;
    check_attributes(where, event.attributes, kClassOperand, true, false);
    uint32_t first_slot = offset % (kPageBytes / 2) / kRowBytes;
    uint32_t last_slot = (offset + static_cast<uint32_t>(bytes) - 1) % (kPageBytes / 2) / kRowBytes;
    if (!pool_read_allowed(page, first_slot, last_slot, value_half)) {
      int32_t serial = page_serial(page);
      std::string owner = "no known sequence";
      if (serial >= 0) owner = "a page of tenant " + std::to_string(model_.pages().at(static_cast<uint32_t>(serial)).owner);
      auto written = pool_written_.find(page);
      std::string last = written == pool_written_.end() ? "never written" : "last written at cycle " + std::to_string(written->second);
      fail(where + ": page " + std::to_string(page) + " slots " + std::to_string(first_slot) + " to " +
           std::to_string(last_slot) + " (" + owner + ", " + last + ") is read by no running job of its sequence " +
           "below its length; running: " + running_commands());
    }
    return;
  }

  // Operand windows
  operand_read_attributes(event, bytes, where);
  count_parent_reads(address, bytes, where);
  if (!operand_read_allowed(address, bytes)) fail(where + ": outside every running command's operands");
  window_check(address, bytes, true, where);
}

// Entries in the order of their write data, which follows the write addresses
void Testbench::completion_data(uint8_t tenant, const WriteEvent& event) {
  Ring& ring = rings_[tenant];
  const TenantSetup& layout = setup_.tenant[tenant];
  for (unsigned beat = 0; beat < event.data.size(); ++beat) {
    uint64_t beat_address = (event.address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beat;
    for (unsigned half = 0; half < 2; ++half) {
      uint32_t strobe = event.strobe[beat] >> (16 * half) & 0xffffu;
      if (strobe == 0) continue;
      uint64_t entry_address = beat_address + 16 * half;
      if (strobe != 0xffffu) fail("completion entry at " + hex(entry_address) + " written in part");
      uint32_t index = static_cast<uint32_t>((entry_address - layout.cq_base) / kCompletionBytes);
      uint32_t expected = ring.cq_issued % layout.cq_size;
      if (index != expected) {
        fail("tenant " + std::to_string(tenant) + " completion written to slot " + std::to_string(index) +
             ", the tail is at " + std::to_string(expected));
      }
      if (ring.cq_issued - ring.cq_consumed >= layout.cq_size - 1) {
        fail("tenant " + std::to_string(tenant) + " completion ring overrun: " +
             std::to_string(ring.cq_issued - ring.cq_consumed) + " entries unread in a ring of " +
             std::to_string(layout.cq_size));
      }
      ++ring.cq_issued;
    }
  }
}

void Testbench::completion_write(uint8_t tenant, const WriteEvent& event) {
  Ring& ring = rings_[tenant];
  const TenantSetup& layout = setup_.tenant[tenant];
  for (unsigned beat = 0; beat < event.data.size(); ++beat) {
    uint64_t beat_address = (event.address & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beat;
    for (unsigned half = 0; half < 2; ++half) {
      if ((event.strobe[beat] >> (16 * half) & 0xffffu) == 0) continue;
      ++ring.cq_written;
      if (event.response == kRespOkay) continue;

      // A failed entry is lost, but the command behind it still completed
      uint64_t entry_address = beat_address + 16 * half;
      uint32_t index = static_cast<uint32_t>((entry_address - layout.cq_base) / kCompletionBytes);
      ++expected_faults_;
      ++ring.cq_lost;
      ring.lost_slots.insert(index);
      Completion entry = Completion::decode(event.data[beat].data() + 16 * half);
      note("tenant " + std::to_string(tenant) + " completion write failed, ring halts: " + entry.text());
      arrivals_.push_back(Arrival{tenant, entry, event.cycle, true, entry_address});
      last_progress_cycle_ = cycle_;
    }
  }
}

void Testbench::on_write_data(const WriteEvent& event) {
  uint64_t bytes = uint64_t{kBeatBytes} * event.beats - event.address % kBeatBytes;
  sched_traffic(false, event.address, bytes);
  tally_save_data(event);
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    const TenantSetup& ring = setup_.tenant[tenant];
    if (covers(ring.cq_base, uint64_t{kCompletionBytes} * ring.cq_size, event.address, bytes)) {
      completion_data(static_cast<uint8_t>(tenant), event);
      return;
    }
  }
}

void Testbench::on_write(const WriteEvent& event) {
  uint64_t address = event.address;
  uint64_t bytes = uint64_t{kBeatBytes} * event.beats - address % kBeatBytes;
  std::string where = "write of " + std::to_string(event.beats) + " beats at " + hex(address);
  const ModelConfig& config = setup_.model;
  bool failed = event.response != kRespOkay;
  if (failed) note("error response injected on " + where);

  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    const TenantSetup& ring = setup_.tenant[tenant];
    Ring& state = rings_[tenant];
    if (covers(ring.cq_base, uint64_t{kCompletionBytes} * ring.cq_size, address, bytes)) {
      check_attributes(where, event.attributes, kClassCpl, true, false);
      completion_write(static_cast<uint8_t>(tenant), event);
      return;
    }
    if (ring.msi && overlaps(ring.msi_address, 4, address, bytes)) {
      check_attributes(where, event.attributes, kClassCpl, true, false);
      uint32_t lane = static_cast<uint32_t>(ring.msi_address % kBeatBytes);
      uint32_t data = 0;
      std::memcpy(&data, event.data[0].data() + lane, 4);
      if (event.beats != 1 || event.strobe[0] != 0xfu << lane || data != ring.msi_data) {
        fail("tenant " + std::to_string(tenant) + " MSI write " + hex(data) + " strobe " + hex(event.strobe[0]) +
             ", expected " + hex(ring.msi_data) + " on four lanes");
      }
      ++state.msi_count;
      if (state.msi_count + state.cq_lost > state.cq_written) {
        fail("tenant " + std::to_string(tenant) + " MSI without a completion entry written");
      }
      if (failed) ++expected_faults_;
      return;
    }
    if (overlaps(ring.sq_base, uint64_t{kDescriptorBytes} * ring.sq_size, address, bytes)) {
      fail(where + ": the engine writes a submission ring");
      return;
    }
    if (covers(ring.save_base, YR_SAVE_AREA_BYTES, address, bytes)) {
      check_attributes(where, event.attributes, kClassSave, true, false);
      if (state.trees == 0) fail(where + ": save area of tenant " + std::to_string(tenant) + " with no TREE");
      sched_save_write(tenant, address, bytes, !failed);
      if (failed) error_events_.push_back(ErrorEvent{event.cycle, false, address, static_cast<unsigned>(bytes)});
      return;
    }
  }

  // Block tables: a failed write-back marks the sequence
  if (covers(config.table_base, uint64_t{kTableSlotBytes} * config.table_slots, address, bytes)) {
    uint32_t slot = static_cast<uint32_t>((address - config.table_base) / kTableSlotBytes);
    ++table_writes_;
    check_attributes(where, event.attributes, kClassTable, true, false);
    if (child_table_write(event, slot)) return;
    if (!table_slot_allowed(slot)) {
      bool freeing = false;
      for (const Ring& ring : rings_) {
        for (const auto& entry : ring.in_flight) {
          const Descriptor& descriptor = entry.second->descriptor;
          if (descriptor.opcode() == kFree && descriptor.seq() < kSequences &&
              model_.sequence(descriptor.seq()).slot == slot) {
            freeing = true;
          }
        }
      }
      if (!freeing) fail(where + ": table slot " + std::to_string(slot) + " held by no sequence");
    }
    if (failed) {
      ++expected_faults_;
      auto held = model_.slots().find(slot);
      if (held != model_.slots().end()) {
        model_.set_table_fault(held->second);
        fault_cycle_[held->second] = event.cycle;
        note("write-back of seq " + std::to_string(held->second) + " failed, table fault set");
      }
    }
    return;
  }

  // Pages
  if (pool_bound_check(address, bytes, where)) return;
  if (covers(config.pool_base, uint64_t{kPageBytes} * config.pool_pages, address, bytes)) {
    uint32_t page = static_cast<uint32_t>((address - config.pool_base) / kPageBytes);
    uint32_t offset = static_cast<uint32_t>((address - config.pool_base) % kPageBytes);
    uint32_t first_slot = offset % (kPageBytes / 2) / kRowBytes;
    uint32_t last_slot = (offset + static_cast<uint32_t>(bytes) - 1) % (kPageBytes / 2) / kRowBytes;
    check_attributes(where, event.attributes, kClassOperand, true, false);
    std::string why;
    if (!pool_write_allowed(page, first_slot, last_slot, why)) {
      fail(where + ": page " + std::to_string(page) + " slots " + std::to_string(first_slot) + " to " +
           std::to_string(last_slot) + ": " + why + "; running: " + running_commands());
    }
    if (failed) {
      error_events_.push_back(ErrorEvent{event.cycle, false, address, static_cast<unsigned>(bytes)});
    } else {
      pool_written_[page] = event.cycle;
    }
    return;
  }

  // Outputs
  note_output_write(address, bytes);
  if (!operand_write_allowed(address, bytes)) {
    fail(where + ": outside every running TREE's output");
    return;
  }
  window_check(address, bytes, false, where);
  check_attributes(where, event.attributes, kClassOperand, true, false);
  if (failed) error_events_.push_back(ErrorEvent{event.cycle, false, address, static_cast<unsigned>(bytes)});
}

Testbench::AttributeMatch Testbench::check_attributes(const std::string& where, const AccessAttributes& seen,
                                                      unsigned kind, bool normal, bool urgent) {
  auto field = [](uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; };
  std::vector<uint32_t> values = access_registers_.candidates(kind, seen.valid_cycle);
  std::vector<uint32_t> urgent_values = access_registers_.candidates(kClassUrgent, seen.valid_cycle);

  // Try every value the registers may hold at the edge the valid rose
  bool normal_match = false;
  bool urgent_match = false;
  for (uint32_t value : values) {
    if (field(value, YR_ATTR_PROT_MASK, YR_ATTR_PROT_SHIFT) != seen.prot) continue;
    if (field(value, YR_ATTR_CACHE_MASK, YR_ATTR_CACHE_SHIFT) != seen.cache) continue;
    if (normal && field(value, YR_ATTR_QOS_MASK, YR_ATTR_QOS_SHIFT) == seen.qos) normal_match = true;
    for (uint32_t urgent_value : urgent_values) {
      if (urgent && field(urgent_value, YR_ATTR_QOS_MASK, YR_ATTR_QOS_SHIFT) == seen.qos) urgent_match = true;
    }
  }

  // Count the class, and the urgent QoS only where nothing else explains it
  ++access_bursts_[kind];
  if (normal && urgent) ++access_either_;
  if (urgent_match && !normal_match) ++access_bursts_[kClassUrgent];
  if (normal_match) return kMatchNormal;
  if (urgent_match) return kMatchUrgent;

  // Print the first mismatches in full and count the rest
  if (++access_mismatches_ <= 10) {
    std::string expected;
    for (uint32_t value : values) {
      expected += (expected.empty() ? "" : " or ") + std::string("PROT ") +
                  std::to_string(field(value, YR_ATTR_PROT_MASK, YR_ATTR_PROT_SHIFT)) + " CACHE " +
                  std::to_string(field(value, YR_ATTR_CACHE_MASK, YR_ATTR_CACHE_SHIFT));
      if (normal) expected += " QOS " + std::to_string(field(value, YR_ATTR_QOS_MASK, YR_ATTR_QOS_SHIFT));
    }
    if (urgent) {
      expected += " with urgent QOS";
      for (uint32_t value : urgent_values) expected += " " + std::to_string(field(value, YR_ATTR_QOS_MASK, YR_ATTR_QOS_SHIFT));
    }
    fail(where + ": " + access_class_name(kind) + " burst (valid from edge " + std::to_string(seen.valid_cycle) +
         ") carries PROT " + std::to_string(seen.prot) + " CACHE " + std::to_string(seen.cache) + " QOS " +
         std::to_string(seen.qos) + ", expected " + expected);
  }
  return kMatchNone;
}

// A read of par or q is a setup read when no beat of it was read before by its job, else a fill read
void Testbench::operand_read_attributes(const ReadEvent& event, uint64_t bytes, const std::string& where) {
  uint64_t address = event.address;
  uint64_t first_beat = address / kBeatBytes;
  uint64_t last_beat = (address + bytes - 1) / kBeatBytes;
  bool normal = false;
  bool urgent = false;
  bool other_normal = false;
  std::vector<Command*> setup_jobs;

  // Find every reading of the burst among the running commands
  for (Ring& ring : rings_) {
    for (auto& entry : ring.in_flight) {
      Command& command = *entry.second;
      const Descriptor& descriptor = command.descriptor;
      uint32_t count = descriptor.count();
      if (descriptor.opcode() == kAppend) {
        for (unsigned operand = 0; operand < 2; ++operand) {
          Range range = widen(descriptor.addr(operand), uint64_t{kRowBytes} * count);
          if (covers(range.base, range.bytes, address, bytes)) other_normal = true;
        }
        continue;
      }
      if (descriptor.opcode() != kTree) continue;
      for (unsigned operand = 2; operand < 4; ++operand) {
        Range range = widen(descriptor.addr(operand), uint64_t{kRowBytes} * count);
        if (covers(range.base, range.bytes, address, bytes)) other_normal = true;
      }
      Range parents = widen(descriptor.addr(0), count);
      Range queries = widen(descriptor.addr(1), uint64_t{kRowBytes} * count * descriptor.grp());
      if (!covers(parents.base, parents.bytes, address, bytes) && !covers(queries.base, queries.bytes, address, bytes)) {
        continue;
      }
      unsigned old_beats = 0;
      for (uint64_t beat = first_beat; beat <= last_beat; ++beat) old_beats += command.setup_beats.count(beat) != 0;
      if (old_beats == 0) {
        urgent = true;
        setup_jobs.push_back(&command);
      } else if (old_beats == last_beat - first_beat + 1) {
        normal = true;
        other_normal = true;
      } else {
        urgent = true;
        normal = true;
        setup_jobs.push_back(&command);
      }
    }
  }
  normal = normal || other_normal;
  if (!normal && !urgent) {
    fail(where + ": fits no access class");
    return;
  }

  // Charge the setup to the oldest job that has not read the beats, because a tenant sets up one
  // job at a time and a TREE queued behind it shares its operands in a repeated serving step.
  AttributeMatch match = check_attributes(where, event.attributes, kClassOperand, normal, urgent);
  if (setup_jobs.empty() || (match == kMatchNormal && other_normal)) return;
  Command* oldest = *std::min_element(setup_jobs.begin(), setup_jobs.end(),
                                      [](const Command* left, const Command* right) { return left->serial < right->serial; });
  for (uint64_t beat = first_beat; beat <= last_beat; ++beat) oldest->setup_beats.insert(beat);
}

void Testbench::access_directive(const Line& line) {
  if (!line.has("seen")) throw ParseError(line.where() + ": attr seen=CLASS,CLASS,...");
  std::stringstream list(line.text("seen"));
  std::string name;
  while (std::getline(list, name, ',')) {
    unsigned index;
    if (!parse_access_class(name, index)) throw ParseError(line.where() + ": unknown access class " + name);
    access_required_.insert(index);
  }
}

void Testbench::access_report() {
  std::string counts;
  for (unsigned index = 0; index < kAccessClasses; ++index) {
    counts += std::string(index ? ", " : "") + access_class_name(index) + " " + std::to_string(access_bursts_[index]);
  }
  note("access attributes checked: " + counts + " (URGENT counts bursts that only the urgent QoS explains), " +
       std::to_string(access_either_) + " bursts that either QoS explains, " +
       std::to_string(access_registers_.writes()) + " ATTR register writes");
  if (access_mismatches_ > 10) fail(std::to_string(access_mismatches_) + " bursts with wrong access attributes in all");
  for (unsigned index : access_required_) {
    if (access_bursts_[index] == 0) fail(std::string("no burst of access class ") + access_class_name(index) + " was seen");
  }
}

}  // namespace yr
