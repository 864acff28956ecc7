// Command file reader
#include "command_file.h"

#include <cctype>
#include <fstream>
#include <sstream>

namespace yr {

namespace {

const std::map<std::string, Opcode> kOpcodes = {
    {"SEQ_NEW", kSeqNew}, {"APPEND", kAppend}, {"FORK", kFork},
    {"TREE", kTree},      {"ACCEPT", kAccept}, {"FREE", kFree},
};

// Descriptor field of each command keyword
struct FieldPlace {
  enum Kind { kGrp, kSeq, kArg, kCount, kAddr } kind;
  unsigned index;
};

const std::map<std::string, FieldPlace>& command_fields(Opcode opcode) {
  static const std::map<Opcode, std::map<std::string, FieldPlace>> table = {
      {kSeqNew, {{"ten", {FieldPlace::kArg, 0}}, {"bt", {FieldPlace::kAddr, 0}}}},
      {kAppend,
       {{"tok", {FieldPlace::kCount, 0}}, {"k", {FieldPlace::kAddr, 0}}, {"v", {FieldPlace::kAddr, 1}}}},
      {kFork, {{"new", {FieldPlace::kArg, 0}}, {"bt", {FieldPlace::kAddr, 0}}}},
      {kTree,
       {{"nodes", {FieldPlace::kCount, 0}},
        {"par", {FieldPlace::kAddr, 0}},
        {"q", {FieldPlace::kAddr, 1}},
        {"kn", {FieldPlace::kAddr, 2}},
        {"vn", {FieldPlace::kAddr, 3}},
        {"out", {FieldPlace::kAddr, 4}}}},
      {kAccept, {}},
      {kFree, {}},
  };
  return table.at(opcode);
}

void place(Descriptor& descriptor, FieldPlace field, uint64_t value, const std::string& where) {
  auto check = [&](uint64_t limit) {
    if (value > limit) throw ParseError(where + ": value " + std::to_string(value) + " too wide");
  };
  switch (field.kind) {
    case FieldPlace::kGrp:
      check(0xff);
      descriptor.set_grp(static_cast<uint8_t>(value));
      break;
    case FieldPlace::kSeq:
      check(0xffff);
      descriptor.set_seq(static_cast<uint16_t>(value));
      break;
    case FieldPlace::kArg:
      check(0xffff);
      descriptor.set_arg(static_cast<uint16_t>(value));
      break;
    case FieldPlace::kCount:
      check(0xffff);
      descriptor.set_count(static_cast<uint16_t>(value));
      break;
    case FieldPlace::kAddr:
      descriptor.set_addr(field.index, value);
      break;
  }
}

}  // namespace

uint64_t parse_number(const std::string& text) {
  std::string digits;
  for (char character : text) {
    if (character != '_') digits += character;
  }
  if (digits.empty()) throw ParseError("empty number");
  int base = 10;
  size_t start = 0;
  if (digits.size() > 2 && digits[0] == '0' && (digits[1] == 'x' || digits[1] == 'X')) {
    base = 16;
    start = 2;
  }
  uint64_t value = 0;
  for (size_t index = start; index < digits.size(); ++index) {
    char character = static_cast<char>(std::tolower(static_cast<unsigned char>(digits[index])));
    unsigned digit;
    if (character >= '0' && character <= '9') {
      digit = static_cast<unsigned>(character - '0');
    } else if (base == 16 && character >= 'a' && character <= 'f') {
      digit = static_cast<unsigned>(character - 'a' + 10);
    } else {
      throw ParseError("bad number '" + text + "'");
    }
    uint64_t next = value * static_cast<uint64_t>(base) + digit;
    if (next / static_cast<uint64_t>(base) != value) throw ParseError("number too large '" + text + "'");
    value = next;
  }
  return value;
}

int64_t parse_signed(const std::string& text) {
  if (!text.empty() && text[0] == '-') return -static_cast<int64_t>(parse_number(text.substr(1)));
  return static_cast<int64_t>(parse_number(text));
}

std::vector<int64_t> parse_list(const std::string& text) {
  std::vector<int64_t> values;
  std::string item;
  std::istringstream stream(text);
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) values.push_back(parse_signed(item));
  }
  return values;
}

bool Line::is_command() const { return kOpcodes.count(keyword) != 0; }

const std::string& Line::text(const std::string& key) const {
  auto found = fields.find(key);
  if (found == fields.end()) throw ParseError(where() + ": missing " + key + "=");
  return found->second;
}

uint64_t Line::get(const std::string& key) const {
  try {
    return parse_number(text(key));
  } catch (const ParseError& error) {
    if (std::string(error.what()).rfind("line", 0) == 0) throw;
    throw ParseError(where() + ": " + key + ": " + error.what());
  }
}

uint64_t Line::get(const std::string& key, uint64_t fallback) const {
  return has(key) ? get(key) : fallback;
}

std::string Line::where() const { return "line " + std::to_string(number) + " (" + keyword + ")"; }

Line parse_line(const std::string& text, int number) {
  Line line;
  line.number = number;
  std::string body = text.substr(0, text.find('#'));
  std::istringstream stream(body);
  std::string token;
  while (stream >> token) {
    if (line.keyword.empty()) {
      line.keyword = token;
      continue;
    }
    size_t equals = token.find('=');
    if (equals == std::string::npos) {
      line.words.push_back(token);
    } else {
      line.fields[token.substr(0, equals)] = token.substr(equals + 1);
    }
  }
  return line;
}

std::vector<Line> read_command_file(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw ParseError("cannot open " + path);
  std::vector<Line> lines;
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    Line line = parse_line(text, ++number);
    if (!line.keyword.empty()) lines.push_back(line);
  }
  return lines;
}

Descriptor build_descriptor(const Line& line, uint64_t table_slot) {
  Opcode opcode = kOpcodes.at(line.keyword);
  Descriptor descriptor;
  descriptor.set_opcode(opcode);
  descriptor.set_seq(static_cast<uint16_t>(line.get("seq")));
  const auto& names = command_fields(opcode);

  // Fill the named fields of the command
  for (const auto& field : line.fields) {
    const std::string& key = field.first;
    std::string where = line.where() + " " + key;
    if (key == "seq" || key == "ring" || key == "expect") continue;
    if (key == "ten" && opcode != kSeqNew) continue;
    if (key == "path" && opcode == kAccept) {
      uint64_t bitmap = 0;
      for (int64_t node : parse_list(field.second)) {
        if (node < 0 || node > 63) throw ParseError(where + ": node out of 0 to 63");
        bitmap |= uint64_t{1} << node;
      }
      descriptor.set_addr(0, bitmap);
      continue;
    }
    if (key == "grp" && opcode == kTree) {
      place(descriptor, {FieldPlace::kGrp, 0}, line.get(key), where);
      continue;
    }
    auto named = names.find(key);
    if (named != names.end()) {
      place(descriptor, named->second, line.get(key), where);
      continue;
    }
    if (key == "opcode" || key == "grp" || key == "arg" || key == "count" ||
        key.rfind("addr", 0) == 0 || key.rfind("byte", 0) == 0) {
      continue;
    }
    throw ParseError(where + ": unknown field");
  }
  if (opcode == kFork || opcode == kSeqNew) {
    if (!line.has("bt")) descriptor.set_addr(0, table_slot);
  }
  if (opcode == kTree && !line.has("grp")) descriptor.set_grp(1);

  // Apply raw overrides last, so malformed descriptors can be written
  for (const auto& field : line.fields) {
    const std::string& key = field.first;
    std::string where = line.where() + " " + key;
    if (key == "opcode") {
      uint64_t value = line.get(key);
      if (value > 0xff) throw ParseError(where + ": too wide");
      descriptor.bytes[0] = static_cast<uint8_t>(value);
    } else if (key == "grp" && opcode != kTree) {
      place(descriptor, {FieldPlace::kGrp, 0}, line.get(key), where);
    } else if (key == "arg") {
      place(descriptor, {FieldPlace::kArg, 0}, line.get(key), where);
    } else if (key == "count") {
      place(descriptor, {FieldPlace::kCount, 0}, line.get(key), where);
    } else if (key.rfind("addr", 0) == 0) {
      unsigned index = static_cast<unsigned>(parse_number(key.substr(4)));
      if (index > 4) throw ParseError(where + ": no such address field");
      descriptor.set_addr(index, line.get(key));
    } else if (key.rfind("byte", 0) == 0) {
      unsigned offset = static_cast<unsigned>(parse_number(key.substr(4)));
      uint64_t value = line.get(key);
      if (offset >= kDescriptorBytes || value > 0xff) throw ParseError(where + ": bad raw byte");
      descriptor.bytes[offset] = static_cast<uint8_t>(value);
    }
  }
  return descriptor;
}

}  // namespace yr
