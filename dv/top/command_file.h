// Command file reader
#pragma once

#include <cstdint>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "descriptor.h"

namespace yr {

struct ParseError : std::runtime_error {
  using std::runtime_error::runtime_error;
};

uint64_t parse_number(const std::string& text);
int64_t parse_signed(const std::string& text);
std::vector<int64_t> parse_list(const std::string& text);

// One line: a command (upper case keyword) or a harness directive (lower case keyword)
struct Line {
  int number = 0;
  std::string keyword;
  std::vector<std::string> words;
  std::map<std::string, std::string> fields;

  bool is_command() const;
  bool has(const std::string& key) const { return fields.count(key) != 0; }
  const std::string& text(const std::string& key) const;
  uint64_t get(const std::string& key) const;
  uint64_t get(const std::string& key, uint64_t fallback) const;
  std::string where() const;
};

std::vector<Line> read_command_file(const std::string& path);
Line parse_line(const std::string& text, int number);

// Build a descriptor from a command line; bt is used where the line leaves it out
Descriptor build_descriptor(const Line& line, uint64_t table_slot);

}  // namespace yr
