// Random command streams
#include "random_case.h"

#include <algorithm>
#include <cstdio>
#include <random>
#include <string>

namespace yr {

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// What the generator expects of each sequence if every command succeeds
struct Plan {
  bool live = false;
  unsigned tenant = 0;
  uint32_t length = 0;
  uint32_t pending = 0;
};

}  // namespace

std::vector<Line> random_commands(const Line& directive, uint64_t seed, const ModelConfig& config) {
  std::mt19937_64 random(seed * 0x9e3779b97f4a7c15ull + static_cast<uint64_t>(directive.number));
  auto pick = [&](uint64_t count) { return count ? random() % count : 0; };
  auto chance = [&](unsigned percent) { return pick(100) < percent; };

  unsigned commands = static_cast<unsigned>(directive.get("count"));
  std::vector<int64_t> tenants = parse_list(directive.text("tenants"));
  const std::string& range = directive.text("seqs");
  size_t dots = range.find("..");
  if (dots == std::string::npos || tenants.empty()) throw ParseError(directive.where() + ": seqs=LOW..HIGH tenants=A,B");
  unsigned first = static_cast<unsigned>(parse_number(range.substr(0, dots)));
  unsigned last = static_cast<unsigned>(parse_number(range.substr(dots + 2)));
  uint32_t max_tokens = static_cast<uint32_t>(directive.get("maxtok", 64));
  unsigned bad_percent = static_cast<unsigned>(directive.get("bad", 5));
  unsigned wait_percent = static_cast<unsigned>(directive.get("waits", 5));
  unsigned fork_percent = static_cast<unsigned>(directive.get("forks", 15));
  unsigned error_percent = static_cast<unsigned>(directive.get("errors", 0));
  if (fork_percent > 35) throw ParseError(directive.where() + ": forks= at most 35");
  if (last < first || last >= kSequences) throw ParseError(directive.where() + ": bad seqs range");

  std::vector<Plan> plans(last + 1);
  for (unsigned seq = first; seq <= last; ++seq) plans[seq].tenant = static_cast<unsigned>(tenants[seq % tenants.size()]);

  // Operands come from the top half of each window, bumped per command
  std::vector<uint64_t> next(kTenants);
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    next[tenant] = config.tenant[tenant].window_base + config.tenant[tenant].window_size / 2;
  }
  auto take = [&](unsigned tenant, uint64_t bytes, uint64_t alignment) {
    uint64_t address = (next[tenant] + alignment - 1) / alignment * alignment;
    next[tenant] = address + bytes;
    if (next[tenant] > config.tenant[tenant].window_base + config.tenant[tenant].window_size) {
      throw ParseError(directive.where() + ": random operands overflow the window of tenant " + std::to_string(tenant));
    }
    return address;
  };

  std::vector<std::string> text;
  // Every data line gets its own seed, so that no two operands hold the same rows
  auto rows = [&](uint64_t address, uint32_t count) {
    text.push_back("data addr=" + hex(address) + " rows=" + std::to_string(count) + " seed=" + std::to_string(random() >> 1));
  };

  for (unsigned index = 0; index < commands; ++index) {
    unsigned seq = first + static_cast<unsigned>(pick(last - first + 1));
    Plan& plan = plans[seq];
    unsigned tenant = plan.tenant;
    std::string ten = " ten=" + std::to_string(tenant);

    if (chance(wait_percent)) text.push_back("wait");

    // Arm one failed burst on the pool or the table window, spent once it fires
    if (error_percent != 0 && chance(error_percent)) {
      bool pool = chance(60);
      uint64_t low = pool ? config.pool_base : config.table_base;
      uint64_t high = pool ? low + uint64_t{kPageBytes} * config.pool_pages : low + uint64_t{kTableSlotBytes} * config.table_slots;
      static const char* const beats[] = {"first", "middle", "all"};
      bool read = chance(pool ? 70 : 50);
      std::string line = std::string("error ") + (read ? "read" : "write") + " range=" + hex(low) + ".." + hex(high) +
                         " count=" + std::to_string(1 + pick(6)) + " resp=" + (chance(50) ? "slverr" : "decerr");
      if (read) line += std::string(" beat=") + beats[pick(3)];
      text.push_back(line);
    }

    if (!plan.live) {
      text.push_back("SEQ_NEW" + ten + " seq=" + std::to_string(seq));
      plan.live = true;
      plan.length = 0;
      plan.pending = 0;
      continue;
    }

    unsigned roll = static_cast<unsigned>(pick(100));
    if (plan.pending != 0 && roll < 60) {
      // Accept a random ascending subset of the drafts
      std::string path;
      unsigned kept = 0;
      for (uint32_t node = 0; node < plan.pending; ++node) {
        if (chance(30)) {
          path += (path.empty() ? "" : ",") + std::to_string(node);
          ++kept;
        }
      }
      text.push_back("ACCEPT" + ten + " seq=" + std::to_string(seq) + " path=" + path);
      plan.length += kept;
      plan.pending = 0;
    } else if (roll < 40) {
      uint32_t tokens = 1 + static_cast<uint32_t>(pick(max_tokens));
      tokens = std::min<uint32_t>(tokens, kMaxTokens - std::min<uint32_t>(plan.length, kMaxTokens - 1));
      uint64_t key = take(tenant, uint64_t{kRowBytes} * tokens, kRowBytes);
      uint64_t value = take(tenant, uint64_t{kRowBytes} * tokens, kRowBytes);
      rows(key, tokens);
      rows(value, tokens);
      std::string fields = " tok=" + std::to_string(tokens) + " k=" + hex(key) + " v=" + hex(value);
      if (chance(bad_percent)) fields = " tok=" + std::to_string(tokens) + " k=" + hex(key + 0x80) + " v=" + hex(value);
      text.push_back("APPEND" + ten + " seq=" + std::to_string(seq) + fields);
      if (plan.pending == 0) plan.length += tokens;
    } else if (roll < 65) {
      uint32_t nodes = 1 + static_cast<uint32_t>(pick(kMaxRows));
      uint32_t grp = 1 + static_cast<uint32_t>(pick(kMaxRows / nodes));
      uint64_t par = take(tenant, 64, 64);
      uint64_t query = take(tenant, uint64_t{kRowBytes} * nodes * grp, kRowBytes);
      uint64_t key = take(tenant, uint64_t{kRowBytes} * nodes, 4096);
      uint64_t value = take(tenant, uint64_t{kRowBytes} * nodes, 4096);
      uint64_t out = take(tenant, uint64_t{kRowBytes} * nodes * grp, kRowBytes);
      static const char* const shapes[] = {"random", "chain", "star"};
      text.push_back("parents addr=" + hex(par) + " nodes=" + std::to_string(nodes) + " shape=" + shapes[pick(3)] +
                     " seed=" + std::to_string(random() >> 1));
      if (chance(bad_percent)) text.push_back("parents addr=" + hex(par) + " list=-1,-1");
      rows(query, nodes * grp);
      rows(key, nodes);
      rows(value, nodes);
      text.push_back("TREE" + ten + " seq=" + std::to_string(seq) + " nodes=" + std::to_string(nodes) + " grp=" +
                     std::to_string(grp) + " par=" + hex(par) + " q=" + hex(query) + " kn=" + hex(key) + " vn=" +
                     hex(value) + " out=" + hex(out));
      if (plan.pending == 0) plan.pending = nodes;
    } else if (roll < 65 + fork_percent) {
      // Fork into a free sequence number of the same tenant
      for (unsigned attempt = 0; attempt < 8; ++attempt) {
        unsigned child = first + static_cast<unsigned>(pick(last - first + 1));
        if (plans[child].live || plans[child].tenant != tenant) continue;
        text.push_back("FORK" + ten + " seq=" + std::to_string(seq) + " new=" + std::to_string(child));
        if (plan.pending == 0) plans[child] = Plan{true, tenant, plan.length, 0};
        break;
      }
    } else {
      text.push_back("FREE" + ten + " seq=" + std::to_string(seq));
      plan = Plan{false, tenant, 0, 0};
    }
  }
  text.push_back("wait");

  std::vector<Line> lines;
  for (const std::string& entry : text) lines.push_back(parse_line(entry, directive.number));
  return lines;
}

}  // namespace yr
