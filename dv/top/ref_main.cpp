// Reference model run on its own
#include <cstdio>
#include <cstring>
#include <set>
#include <string>

#include "command_file.h"
#include "memory.h"
#include "operands.h"
#include "random_case.h"
#include "ref_model.h"
#include "setup.h"

using namespace yr;

namespace {

// Run one command file with every command completing before the next starts
int run(const std::string& path) {
  std::vector<Line> lines = read_command_file(path);
  Setup setup = Setup::defaults();
  RefModel model;
  SparseMemory memory;
  uint64_t seed = 1;
  int failures = 0;
  bool expecting = false;
  Status expected = kOk;
  std::array<int, kSequences> owner;
  owner.fill(-1);
  std::set<uint16_t> kept;
  std::set<uint16_t> unsure;
  bool engine_enabled = true;

  for (size_t index = 0; index < lines.size(); ++index) {
    if (lines[index].keyword == "random") {
      std::vector<Line> generated = random_commands(lines[index], seed, setup.model);
      lines.insert(lines.begin() + static_cast<long>(index) + 1, generated.begin(), generated.end());
      continue;
    }
    // Run a repeated TREE once, with the ACCEPT of an empty path that follows it
    if (lines[index].is_command() && lines[index].has("loop")) {
      lines[index].fields.erase("loop");
      Line accept;
      accept.number = lines[index].number;
      accept.keyword = "ACCEPT";
      accept.fields["seq"] = lines[index].text("seq");
      accept.fields["path"] = "";
      if (lines[index].has("ten")) accept.fields["ten"] = lines[index].text("ten");
      lines.insert(lines.begin() + static_cast<long>(index) + 1, accept);
    }
    const Line& line = lines[index];
    if (line.keyword == "seed") {
      seed = parse_number(line.words.at(0));
      continue;
    }
    if (Setup::is_config(line)) {
      setup.apply(line);
      model.config = setup.model;
      continue;
    }
    if (line.keyword == "data") {
      double scale = line.has("scale") ? std::stod(line.text("scale")) : 1.0;
      fill_rows(memory, line.get("addr"), static_cast<uint32_t>(line.get("rows")), line_seed(line, seed),
                scale);
      continue;
    }
    if (line.keyword == "parents") {
      write_parents(memory, line.get("addr"), make_parents(line, line_seed(line, seed)));
      continue;
    }
    if (line.keyword == "expect") {
      if (!line.has("status")) continue;
      expecting = parse_status(line.text("status"), expected);
      if (!expecting) throw ParseError(line.where() + ": unknown status");
      continue;
    }
    // Follow CTRL.ENABLE, and take a POOL_PAGES or RESERVE write where the model's rule allows it
    if (line.keyword == "engine") {
      engine_enabled = !line.words.empty() && line.words[0] == "start";
      continue;
    }
    if (line.keyword == "set" && !line.words.empty()) {
      bool pool = line.words[0] == "POOL_PAGES";
      uint8_t tenant = static_cast<uint8_t>(line.get("ten", 0));
      uint32_t value = static_cast<uint32_t>(line.get("value"));
      model.config = setup.model;
      bool allowed = pool ? model.pool_pages_allowed(value, engine_enabled) : model.reserve_allowed(tenant, value);
      const char* response = allowed ? "okay" : "slverr";
      bool ok = !line.has("resp") || line.text("resp") == response;
      std::printf("ref: line %d set %s = %u -> %s%s\n", line.number, line.words[0].c_str(), value, response,
                  ok ? "" : "  MISMATCH");
      if (!ok) {
        std::printf("ref: FAIL line %d expected %s\n", line.number, line.text("resp").c_str());
        ++failures;
      }
      if (allowed && pool) setup.model.pool_pages = value;
      if (allowed && !pool) setup.model.tenant[tenant].reserve = value;
      model.config = setup.model;
      continue;
    }
    if (line.keyword == "reset") {
      model.reset();
      engine_enabled = true;
      owner.fill(-1);
      kept.clear();
      unsure.clear();
      continue;
    }
    if (!line.is_command()) continue;

    // Choose the ring and a free table slot as the harness does
    model.config = setup.model;
    uint16_t seq = static_cast<uint16_t>(line.get("seq"));
    int tenant = line.has("ring") ? static_cast<int>(line.get("ring"))
                 : line.has("ten") ? static_cast<int>(line.get("ten"))
                 : seq < kSequences ? owner[seq] : -1;
    if (tenant < 0) tenant = 0;
    uint64_t slot = 0;
    while (slot < setup.model.table_slots && model.slot_held(static_cast<uint32_t>(slot))) ++slot;
    Descriptor descriptor =
        build_descriptor(line, setup.model.table_base + uint64_t{kTableSlotBytes} * slot);
    if (line.has("expect")) {
      expecting = parse_status(line.text("expect"), expected);
      if (!expecting) throw ParseError(line.where() + ": unknown status");
    }

    Operands operands = read_operands(memory, descriptor);
    Uncertainty uncertainty;
    // Without the engine, take an expected AXI_ERROR as a failed transfer of the command's own,
    // for a TREE one of its parent or query reads
    if (expecting && expected == kAxiError) {
      uncertainty.axi_error_required = true;
      uncertainty.setup_error_required = descriptor.opcode() == kTree;
    }
    Verdict verdict = model.evaluate(static_cast<uint8_t>(tenant), descriptor, operands, uncertainty);

    // Take the draft rows of a failed FREE's TREE as released when the case expects a status
    // that only S = 0 gives
    if (expecting && !verdict.allows(expected) && unsure.erase(seq)) {
      model.drop_draft(seq);
      verdict = model.evaluate(static_cast<uint8_t>(tenant), descriptor, operands, uncertainty);
    }
    Status status = verdict.predicted();
    model.apply(static_cast<uint8_t>(tenant), descriptor, operands, status, false);
    if (descriptor.opcode() == kFree && kept.erase(seq) && status != kOk) unsure.insert(seq);
    if (status == kOk && (descriptor.opcode() == kFree || descriptor.opcode() == kAccept)) unsure.erase(seq);

    // Without the engine, take a failed TREE whose next command on the sequence is a FREE
    // expected to fail as aborted while that FREE was pending
    if (descriptor.opcode() == kTree && status == kAxiError) {
      for (size_t later = index + 1; later < lines.size(); ++later) {
        const Line& next = lines[later];
        if (!next.is_command() || !next.has("seq") || next.get("seq") != seq) continue;
        if (next.keyword == "FREE" && next.has("expect") && next.text("expect") == "AXI_ERROR") {
          model.keep_draft(static_cast<uint8_t>(tenant), descriptor, operands);
          kept.insert(seq);
        }
        break;
      }
    }
    if (status == kOk && descriptor.opcode() == kSeqNew) owner[seq] = tenant;
    if (status == kOk && descriptor.opcode() == kFork) owner[descriptor.arg()] = tenant;

    bool ok = !expecting || status == expected;
    std::printf("ref: line %d ten %d %s seq %u -> %s length %u%s\n", line.number, tenant,
                line.keyword.c_str(), seq, verdict.text().c_str(), model.completion_length(descriptor),
                ok ? "" : "  MISMATCH");
    if (!ok) {
      std::printf("ref: FAIL line %d expected %s\n", line.number, status_name(expected));
      ++failures;
    }
    expecting = false;
    std::string accounting = model.check_accounting();
    if (!accounting.empty()) {
      std::printf("ref: FAIL line %d %s\n", line.number, accounting.c_str());
      ++failures;
    }
  }

  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    if (model.used(tenant)) std::printf("ref: tenant %u uses %u pages\n", tenant, model.used(tenant));
  }
  std::printf("ref: %s %s\n", failures ? "FAIL" : "PASS", path.c_str());
  return failures ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s CASE.cmd...\n", argv[0]);
    return 2;
  }
  int result = 0;
  for (int index = 1; index < argc; ++index) {
    try {
      result |= run(argv[index]);
    } catch (const std::exception& error) {
      std::printf("ref: FAIL %s: %s\n", argv[index], error.what());
      result = 1;
    }
  }
  return result;
}
