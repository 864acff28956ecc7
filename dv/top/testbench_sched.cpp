// Scheduler measurements, traffic triggers and repeated jobs
#include <algorithm>
#include <cstdio>
#include <cstring>

#include "testbench.h"
#include "yr_regs.h"

namespace yr {

namespace {

constexpr uint64_t kTriggerTimeout = 2'000'000;

std::vector<unsigned> tenant_list(const Line& line, const std::string& key) {
  std::vector<unsigned> tenants;
  if (!line.has(key)) return tenants;
  const std::string& text = line.text(key);
  size_t dots = text.find("..");
  if (dots != std::string::npos) {
    uint64_t low = parse_number(text.substr(0, dots));
    uint64_t high = parse_number(text.substr(dots + 2));
    for (uint64_t tenant = low; tenant <= high; ++tenant) tenants.push_back(static_cast<unsigned>(tenant));
  } else {
    for (int64_t tenant : parse_list(text)) tenants.push_back(static_cast<unsigned>(tenant));
  }
  for (unsigned tenant : tenants) {
    if (tenant >= kTenants) throw ParseError(line.where() + ": tenant out of range");
  }
  return tenants;
}

uint64_t fnv(uint64_t hash, const void* data, size_t bytes) {
  const uint8_t* byte = static_cast<const uint8_t*>(data);
  for (size_t index = 0; index < bytes; ++index) {
    hash ^= byte[index];
    hash *= 0x100000001b3ull;
  }
  return hash;
}

}  // namespace

bool Testbench::sched_directive(const Line& line) {
  const std::string& keyword = line.keyword;
  std::string first = line.words.empty() ? std::string() : line.words[0];

  if (tally_directive(line)) return true;
  if (line.is_command() && line.has("loop")) {
    loop_start(line);
    return true;
  }
  if (keyword == "loop" && first == "stop") {
    sched_.looping = false;
    note("repeated jobs stop after " + std::to_string(sched_.loop_pairs) + " pairs");
    return true;
  }
  if (keyword == "fairness") {
    if (first == "start") {
      share_start(line);
    } else if (first == "stop") {
      share_stop();
    } else {
      throw ParseError(line.where() + ": fairness start or fairness stop");
    }
    return true;
  }
  if (keyword == "measure" && first == "start") {
    sched_.latency_next = true;
    sched_.latency_max = line.get("max_cycles", 0);
    return true;
  }
  if (keyword == "wait" && (first == "read" || first == "write")) {
    trigger_wait(line, first == "read");
    return true;
  }
  if (keyword == "repeats" && first == "compare") {
    sched_.compare_repeats = true;
    return true;
  }
  if (keyword == "counters") {
    counters_directive(line);
    return true;
  }
  if (keyword == "expect" && line.has("errors")) {
    uint64_t expected = line.get("errors");
    uint64_t seen = axi_->errors_injected();
    if (seen != expected) {
      fail(line.where() + ": " + std::to_string(seen) + " error responses injected, the case expects " +
           std::to_string(expected));
    } else {
      note(std::to_string(seen) + " error responses injected as the case expects");
    }
    return true;
  }
  return false;
}

// Submit the pair N times now and once more whenever one of its ACCEPTs completes
void Testbench::loop_start(const Line& line) {
  if (line.keyword != "TREE") throw ParseError(line.where() + ": loop= goes on a TREE");
  unsigned depth = static_cast<unsigned>(line.get("loop"));
  Line tree = line;
  tree.fields.erase("loop");
  sched_.looping = true;
  for (unsigned index = 0; index < std::max(depth, 1u); ++index) loop_queue(tree);
}

void Testbench::loop_queue(const Line& tree) {
  Line accept;
  accept.number = tree.number;
  accept.keyword = "ACCEPT";
  accept.fields["seq"] = tree.text("seq");
  accept.fields["path"] = "";
  if (tree.has("ten")) accept.fields["ten"] = tree.text("ten");
  if (tree.has("expect")) accept.fields["expect"] = "OK";
  accept.fields["loop_of"] = "";
  sched_.queued.push_back(tree);
  sched_.queued.push_back(accept);
  ++sched_.loop_pairs;
}

void Testbench::sched_step() {
  // Submit queued jobs without taking the script's expectations
  while (!sched_.queued.empty() && configured_ && phase() == ResetPhase::kRunning) {
    Line line = sched_.queued.front();
    bool loop_accept = line.has("loop_of");
    line.fields.erase("loop_of");
    bool saved_expecting = expecting_;
    Status saved_expected = expected_;
    bool saved_measure = measure_next_;
    bool saved_latency = sched_.latency_next;
    std::string saved_reason = wait_reason_;
    expecting_ = false;
    measure_next_ = false;
    sched_.latency_next = false;
    uint64_t serial_before = serial_;
    bool submitted = submit(line);
    expecting_ = saved_expecting;
    expected_ = saved_expected;
    measure_next_ = saved_measure;
    sched_.latency_next = saved_latency;
    wait_reason_ = saved_reason;
    if (!submitted) break;
    if (line.keyword == "TREE") sched_.last_tree = line;
    if (loop_accept && serial_ != serial_before) sched_.loop_accepts[serial_] = sched_.last_tree;
    sched_.queued.pop_front();
  }

  share_step();
  latency_step();
}

// Read every measured tenant's ARRAY_CYCLES once per interval
void Testbench::share_step() {
  if (!sharing_reads_due()) return;
  sched_.round = ServiceSample{};
  sched_.round.start = cycle_;
  sched_.round_reads = static_cast<unsigned>(sched_.share.tenants.size());
  for (unsigned tenant : sched_.share.tenants) {
    lite_->read(tenant_register(tenant, YR_ARRAY_CYCLES), [this, tenant](uint32_t data, uint8_t response) {
      if (response != YR_RESP_OKAY) fail("ARRAY_CYCLES of tenant " + std::to_string(tenant) + " refused");
      if (sched_.seen[tenant]) sched_.wide[tenant] += static_cast<uint32_t>(data - sched_.raw[tenant]);
      sched_.seen[tenant] = true;
      sched_.raw[tenant] = data;
      sched_.round.value[tenant] = sched_.wide[tenant];
      sched_.round.cycle[tenant] = cycle_;
      if (--sched_.round_reads == 0) sched_.samples.push_back(sched_.round);
    });
  }
  sched_.next_round += sched_.share.interval;
  if (sched_.next_round <= cycle_) {
    fail("ARRAY_CYCLES readings fell behind their interval of " + std::to_string(sched_.share.interval) + " cycles");
    sched_.next_round = cycle_ + sched_.share.interval;
  }
}

bool Testbench::sharing_reads_due() const {
  return sched_.sharing && !sched_.stopping && sched_.round_reads == 0 && cycle_ >= sched_.next_round &&
         phase() == ResetPhase::kRunning;
}

void Testbench::share_start(const Line& line) {
  ShareSettings& share = sched_.share;
  share = ShareSettings{};
  share.tenants = tenant_list(line, "tenants");
  if (share.tenants.empty()) throw ParseError(line.where() + ": tenants= missing");
  share.interval = line.get("interval", 10000);
  share.window = line.get("window", 200000);
  share.target = (line.has("target") ? std::stod(line.text("target")) : 5.0) / 100.0;
  if (share.interval == 0 || share.interval > 10000) throw ParseError(line.where() + ": interval of 1 to 10000 cycles");
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    share.weight[tenant] = setup_.model.tenant[tenant].weight;
    share.check[tenant] = ShareCheck::kBoth;
    share.cost_per_cycle[tenant] = 1.0;
  }
  for (unsigned tenant : tenant_list(line, "upper")) share.check[tenant] = ShareCheck::kUpper;
  for (unsigned tenant : tenant_list(line, "report")) share.check[tenant] = ShareCheck::kReport;

  // A page of R rows takes 4 R array cycles and is charged the larger of that and 256 read beats
  if (line.has("rows")) {
    std::string text = line.text("rows");
    size_t position = 0;
    while (position < text.size()) {
      size_t comma = text.find(',', position);
      std::string item = text.substr(position, comma == std::string::npos ? std::string::npos : comma - position);
      size_t colon = item.find(':');
      if (colon == std::string::npos) throw ParseError(line.where() + ": rows=TENANT:ROWS,...");
      unsigned tenant = static_cast<unsigned>(parse_number(item.substr(0, colon)));
      double rows = static_cast<double>(parse_number(item.substr(colon + 1)));
      if (tenant >= kTenants || rows < 1 || rows > kMaxRows) throw ParseError(line.where() + ": bad rows=");
      share.cost_per_cycle[tenant] = std::max(4.0 * rows, 256.0) / (4.0 * rows);
      if (comma == std::string::npos) break;
      position = comma + 1;
    }
  }

  sched_.samples.clear();
  sched_.seen.fill(false);
  sched_.wide.fill(0);
  sched_.sharing = true;
  sched_.stopping = false;
  sched_.next_round = cycle_;
  std::string weights;
  for (unsigned tenant : share.tenants) weights += " " + std::to_string(tenant) + ":" + std::to_string(share.weight[tenant]);
  note("fairness measurement starts, ARRAY_CYCLES read every " + std::to_string(share.interval) +
       " cycles, windows of " + std::to_string(share.window) + " cycles, weights" + weights);
}

void Testbench::share_stop() {
  sched_.stopping = true;
  wait_reason_ = "the last ARRAY_CYCLES readings";
  wait_until_ = [this]() {
    if (sched_.round_reads != 0) return false;
    sched_.sharing = false;
    share_report();
    return true;
  };
}

void Testbench::share_report() {
  const ShareSettings& share = sched_.share;
  ShareResult result = evaluate_shares(share, sched_.samples);
  if (!result.error.empty()) {
    fail("fairness: " + result.error + " (" + std::to_string(sched_.samples.size()) + " readings)");
    return;
  }

  // Print each tenant's range of shares
  double weight_sum = 0.0;
  for (unsigned tenant : share.tenants) weight_sum += share.weight[tenant];
  for (unsigned tenant : share.tenants) {
    char text[200];
    std::snprintf(text, sizeof text, "fairness: tenant %2u weight %u share %.4f to %.4f against %.4f%s", tenant,
                  share.weight[tenant], result.low_share[tenant], result.high_share[tenant],
                  share.weight[tenant] / weight_sum,
                  share.check[tenant] == ShareCheck::kUpper    ? " (upper bound only)"
                  : share.check[tenant] == ShareCheck::kReport ? " (reported only)"
                                                               : "");
    note(text);
  }

  char text[600];
  std::snprintf(text, sizeof text,
                "measure: fairness over %u windows of %llu cycles: worst relative deviation %.1f%% (tenant %u, "
                "share %.4f against %.4f, window from cycle %llu), worst deviation %.2f points, target %.1f%%, "
                "no-starvation check %s (%zu starved tenant windows), array busy %.1f%% of cycles (lowest window "
                "%.1f%%)",
                result.windows, static_cast<unsigned long long>(share.window), 100.0 * result.worst_relative,
                result.worst_tenant, result.worst_share, result.worst_weight_share,
                static_cast<unsigned long long>(result.worst_window), result.worst_points, 100.0 * share.target,
                result.starved.empty() ? "passed" : "failed", result.starved.size(), 100.0 * result.busy_share,
                100.0 * result.lowest_busy_share);
  std::printf("top: %s\n", text);
  for (size_t index = 0; index < result.starved.size() && index < 8; ++index) {
    fail("fairness: no array cycle for " + result.starved[index]);
  }
  if (result.worst_relative > share.target) {
    char reason[200];
    std::snprintf(reason, sizeof reason, "fairness: worst relative deviation %.1f%% misses the target of %.1f%%",
                  100.0 * result.worst_relative, 100.0 * share.target);
    fail(reason);
  }
}

// Arm a start measurement: read the tenant's ARRAY_CYCLES, then ring its doorbell
void Testbench::sched_before_doorbell(const Command& command) {
  if (!sched_.latency_next || command.descriptor.opcode() != kTree) return;
  sched_.latency_next = false;
  size_t index = sched_.starts.size();
  StartMeasure measure;
  measure.tenant = command.tenant;
  measure.serial = command.serial;
  measure.max_cycles = sched_.latency_max;
  measure.poll_pending = true;
  sched_.starts.push_back(measure);
  lite_->read(tenant_register(command.tenant, YR_ARRAY_CYCLES), [this, index](uint32_t data, uint8_t response) {
    if (index >= sched_.starts.size()) return;
    StartMeasure& start = sched_.starts[index];
    if (response != YR_RESP_OKAY) fail("ARRAY_CYCLES of tenant " + std::to_string(start.tenant) + " refused");
    start.base = data;
    start.based = true;
    start.start = cycle_;
    start.last_poll = cycle_;
    start.poll_pending = false;
  });
}

// Poll each measured tenant's ARRAY_CYCLES until it moves
void Testbench::latency_step() {
  if (phase() != ResetPhase::kRunning) return;
  for (size_t index = 0; index < sched_.starts.size(); ++index) {
    const StartMeasure& start = sched_.starts[index];
    if (start.done || start.poll_pending || !start.based) continue;
    latency_poll(index);
  }
}

void Testbench::latency_poll(size_t index) {
  StartMeasure& measure = sched_.starts[index];
  bool job_over = measure.job_over;
  measure.poll_pending = true;
  lite_->read(tenant_register(measure.tenant, YR_ARRAY_CYCLES), [this, index, job_over](uint32_t data, uint8_t response) {
    if (index >= sched_.starts.size()) return;
    StartMeasure& start = sched_.starts[index];
    start.poll_pending = false;
    if (start.done) return;
    ++start.polls;
    start.poll_gap = std::max(start.poll_gap, cycle_ - start.last_poll);
    start.last_poll = cycle_;
    if (response != YR_RESP_OKAY) {
      fail("ARRAY_CYCLES of tenant " + std::to_string(start.tenant) + " refused");
      start.done = true;
      return;
    }
    if (data == start.base) {
      if (job_over) {
        fail("start latency: ARRAY_CYCLES of tenant " + std::to_string(start.tenant) + " did not move during its TREE");
        start.done = true;
      }
      return;
    }
    start.done = true;
    uint64_t cycles = cycle_ - start.start;
    char text[300];
    std::snprintf(text, sizeof text,
                  "measure: start latency of tenant %u: %llu cycles from its doorbell to its first array cycle "
                  "(upper bound, polled every %llu cycles or less)",
                  start.tenant, static_cast<unsigned long long>(cycles),
                  static_cast<unsigned long long>(start.poll_gap));
    std::printf("top: %s\n", text);
    // Fail at the end of the case, so that a later newcomer's start still reports
    if (start.max_cycles && cycles > start.max_cycles) {
      target_misses_.push_back("start latency of tenant " + std::to_string(start.tenant) + ": " +
                               std::to_string(cycles) + " cycles, target " + std::to_string(start.max_cycles));
      std::printf("top: target missed: %s\n", target_misses_.back().c_str());
    }
  });
}

void Testbench::sched_after_score(const Command& command) {
  tally_after_score(command);
  if (command.descriptor.opcode() == kTree) sched_.saved[command.tenant].clear();
  for (StartMeasure& start : sched_.starts) {
    if (command.serial == start.serial) start.job_over = true;
  }
  auto found = sched_.loop_accepts.find(command.serial);
  if (found == sched_.loop_accepts.end()) return;
  Line tree = found->second;
  sched_.loop_accepts.erase(found);
  if (sched_.looping) loop_queue(tree);
}

// Compare a repeated job's outputs with the first run of the same inputs instead of dumping them
bool Testbench::sched_repeat_output(const Command& command) {
  if (!sched_.compare_repeats) return false;
  const Descriptor& descriptor = command.descriptor;
  uint16_t seq = descriptor.seq();
  uint32_t prefix = model_.sequence(seq).length;
  uint32_t rows = uint32_t{descriptor.count()} * descriptor.grp();

  // Hash every input of the attention
  uint64_t key = 0xcbf29ce484222325ull;
  uint32_t header[4] = {seq, prefix, descriptor.count(), descriptor.grp()};
  key = fnv(key, header, sizeof header);
  key = fnv(key, &setup_.scale_bits, sizeof setup_.scale_bits);
  key = fnv(key, command.operands.parents.data(), command.operands.parents.size());
  for (const Row& row : command.operands.query) key = fnv(key, row.data(), row.size());
  for (const Row& row : command.operands.key) key = fnv(key, row.data(), row.size());
  for (const Row& row : command.operands.value) key = fnv(key, row.data(), row.size());
  for (uint32_t position = 0; position < prefix; ++position) {
    key = fnv(key, model_.key_at(seq, position).data(), kRowBytes);
    key = fnv(key, model_.value_at(seq, position).data(), kRowBytes);
  }

  std::vector<uint8_t> output(uint64_t{kRowBytes} * rows);
  memory_.read(descriptor.addr(4), output.data(), output.size());
  auto found = sched_.outputs.find(key);
  if (found == sched_.outputs.end()) {
    sched_.outputs.emplace(key, std::move(output));
    return false;
  }
  ++sched_.repeats_compared;
  if (found->second != output) {
    size_t index = 0;
    while (found->second[index] == output[index]) ++index;
    fail("TREE seq " + std::to_string(seq) + " (line " + std::to_string(command.line) + "): output row " +
         std::to_string(index / kRowBytes) + " differs from the first run of the same inputs");
  }
  return true;
}

void Testbench::trigger_wait(const Line& line, bool read) {
  std::string text;
  sched_.trigger_ranges.clear();
  if (line.has("range")) {
    // Several ranges wait until a burst has reached each of them, in any order
    text = line.text("range");
    size_t start = 0;
    while (start <= text.size()) {
      size_t comma = text.find(',', start);
      std::string part = text.substr(start, comma == std::string::npos ? std::string::npos : comma - start);
      size_t dots = part.find("..");
      if (dots == std::string::npos) throw ParseError(line.where() + ": range=LOW..HIGH[,LOW..HIGH...]");
      sched_.trigger_ranges.emplace_back(parse_number(part.substr(0, dots)), parse_number(part.substr(dots + 2)));
      if (comma == std::string::npos) break;
      start = comma + 1;
    }
  } else {
    // Find the pool page that holds a block of a sequence
    uint16_t seq = static_cast<uint16_t>(line.get("seq"));
    const ModelSequence& sequence = model_.sequence(seq);
    if (!sequence.live || sequence.blocks.empty()) throw ParseError(line.where() + ": seq has no pages");
    uint64_t block = line.text("block") == "last" ? sequence.blocks.size() - 1 : line.get("block");
    if (block >= sequence.blocks.size()) throw ParseError(line.where() + ": block beyond the sequence");
    int32_t physical = model_.pages().at(sequence.blocks[block]).physical;
    if (physical < 0) {
      fail(line.where() + ": the page of block " + std::to_string(block) + " is not known");
      return;
    }
    uint64_t low = setup_.model.pool_base + uint64_t{kPageBytes} * static_cast<uint32_t>(physical);
    sched_.trigger_ranges.emplace_back(low, low + kPageBytes);
    text = "block " + std::to_string(block) + " of seq " + std::to_string(seq) + " (page " + std::to_string(physical) + ")";
  }
  sched_.trigger_seen.assign(sched_.trigger_ranges.size(), false);
  sched_.trigger_armed = true;
  sched_.trigger_hit = false;
  sched_.trigger_read = read;
  uint64_t deadline = cycle_ + line.get("timeout", kTriggerTimeout);
  std::string what = std::string(read ? "read" : "write") + " in " + text;
  wait_reason_ = "a " + what;
  wait_until_ = [this, deadline, what]() {
    if (sched_.trigger_hit) {
      note("trigger: " + what + " at cycle " + std::to_string(sched_.trigger_cycle));
      return true;
    }
    if (cycle_ >= deadline) {
      fail("trigger: no " + what + " before cycle " + std::to_string(deadline));
      sched_.trigger_armed = false;
      return true;
    }
    return false;
  };
}

void Testbench::sched_traffic(bool read, uint64_t address, uint64_t bytes) {
  if (!sched_.trigger_armed || sched_.trigger_hit || read != sched_.trigger_read) return;
  bool all = true;
  for (size_t index = 0; index < sched_.trigger_ranges.size(); ++index) {
    const auto& range = sched_.trigger_ranges[index];
    if (address < range.second && range.first < address + bytes) sched_.trigger_seen[index] = true;
    all = all && sched_.trigger_seen[index];
  }
  if (all) {
    sched_.trigger_hit = true;
    sched_.trigger_armed = false;
    sched_.trigger_cycle = cycle_;
  }
}

// A fill reads back only beats that the same job's spill wrote and had answered
void Testbench::sched_save_write(unsigned tenant, uint64_t address, uint64_t bytes, bool done) {
  ++sched_.save_writes;
  tally_save_traffic(tenant, false, address, bytes);
  if (!done) return;
  for (uint64_t beat = address / kBeatBytes; beat * kBeatBytes < address + bytes; ++beat) sched_.saved[tenant].insert(beat);
}

void Testbench::sched_save_read(unsigned tenant, uint64_t address, uint64_t bytes) {
  ++sched_.save_reads;
  tally_save_traffic(tenant, true, address, bytes);
  for (uint64_t beat = address / kBeatBytes; beat * kBeatBytes < address + bytes; ++beat) {
    if (!sched_.saved[tenant].count(beat)) {
      fail("fill read at " + std::to_string(beat * kBeatBytes - setup_.tenant[tenant].save_base) +
           " bytes into the save area of tenant " + std::to_string(tenant) + ", which its job has not written");
      return;
    }
  }
}

void Testbench::counters_directive(const Line& line) {
  std::string first = line.words.empty() ? std::string() : line.words[0];
  if (first != "mark" && first != "expect") throw ParseError(line.where() + ": counters mark or counters expect");
  if (first == "expect" && !sched_.counters_marked) throw ParseError(line.where() + ": counters expect before a mark");
  auto values = std::make_shared<std::array<uint32_t, 2>>();
  auto pending = std::make_shared<unsigned>(2);
  const uint32_t addresses[2] = {YR_SPILL_COUNT, YR_FILL_COUNT};
  for (unsigned index = 0; index < 2; ++index) {
    lite_->read(addresses[index], [this, values, pending, index](uint32_t data, uint8_t response) {
      if (response != YR_RESP_OKAY) fail(std::string(index ? "FILL_COUNT" : "SPILL_COUNT") + " read refused");
      (*values)[index] = data;
      --*pending;
    });
  }
  std::string spills = line.has("spills") ? line.text("spills") : "any";
  std::string fills = line.has("fills") ? line.text("fills") : "any";
  for (const std::string& rule : {spills, fills}) {
    if (rule == "any" || rule == "moved" || rule == "zero") continue;
    size_t dots = rule.find("..");
    parse_number(rule.substr(0, dots));
    if (dots != std::string::npos) parse_number(rule.substr(dots + 2));
  }
  // A range of jobs that ended while spilled, where the case cannot tell how many did
  int64_t unfilled_low = -1;
  int64_t unfilled_high = -1;
  if (line.has("unfilled")) {
    const std::string& text = line.text("unfilled");
    size_t dots = text.find("..");
    unfilled_low = static_cast<int64_t>(parse_number(text.substr(0, dots)));
    unfilled_high = dots == std::string::npos ? unfilled_low : static_cast<int64_t>(parse_number(text.substr(dots + 2)));
  }
  bool mark = first == "mark";
  wait_reason_ = "SPILL_COUNT and FILL_COUNT";
  wait_until_ = [this, values, pending, mark, spills, fills, unfilled_low, unfilled_high]() {
    if (*pending != 0) return false;
    if (mark) {
      sched_.counters_marked = true;
      sched_.spill_mark = (*values)[0];
      sched_.fill_mark = (*values)[1];
      note("SPILL_COUNT " + std::to_string((*values)[0]) + ", FILL_COUNT " + std::to_string((*values)[1]));
      return true;
    }
    uint32_t spilled = (*values)[0] - sched_.spill_mark;
    uint32_t filled = (*values)[1] - sched_.fill_mark;
    note("since the mark " + std::to_string(spilled) + " spills and " + std::to_string(filled) + " fills");
    auto judge = [this](const std::string& name, const std::string& rule, uint32_t moved) {
      if (rule == "any") return;
      if (rule == "moved") {
        if (moved == 0) fail(name + " did not move");
        return;
      }
      if (rule == "zero") {
        if (moved != 0) fail(name + " moved by " + std::to_string(moved) + ", expected no change");
        return;
      }

      // A count or a range from the case's model of the victim rule
      size_t dots = rule.find("..");
      uint64_t low = parse_number(rule.substr(0, dots));
      uint64_t high = dots == std::string::npos ? low : parse_number(rule.substr(dots + 2));
      if (moved < low || moved > high) {
        fail(name + " moved by " + std::to_string(moved) + ", the model of the victim rule gives " +
             std::to_string(low) + (high != low ? " to " + std::to_string(high) : std::string()));
      } else {
        note(name + " moved by " + std::to_string(moved) + ", within " + std::to_string(low) + " to " +
             std::to_string(high));
      }
    };
    judge("SPILL_COUNT", spills, spilled);
    judge("FILL_COUNT", fills, filled);
    int64_t difference = static_cast<int64_t>(spilled) - static_cast<int64_t>(filled);
    if (unfilled_low >= 0 && (difference < unfilled_low || difference > unfilled_high)) {
      fail(std::to_string(spilled) + " spills and " + std::to_string(filled) + " fills, but " +
           std::to_string(unfilled_low) + " to " + std::to_string(unfilled_high) + " jobs can have ended while spilled");
    }
    return true;
  };
}

void Testbench::sched_reset() {
  tally_reset();
  sched_.queued.clear();
  sched_.loop_accepts.clear();
  sched_.looping = false;
  sched_.round_reads = 0;
  for (auto& beats : sched_.saved) beats.clear();
  if (sched_.sharing) {
    fail("fairness: a reset during the measurement");
    sched_.sharing = false;
  }
  for (const StartMeasure& start : sched_.starts) {
    if (!start.done) fail("start latency of tenant " + std::to_string(start.tenant) + ": a reset during the measurement");
  }
  sched_.starts.clear();
}

}  // namespace yr
