// Operand data for command files
#include "operands.h"

#include <cmath>
#include <cstring>
#include <random>

namespace yr {

uint16_t float_to_bf16(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  if ((bits & 0x7fffffffu) > 0x7f800000u) return static_cast<uint16_t>(bits >> 16 | 0x40);
  uint32_t rounding = 0x7fffu + (bits >> 16 & 1u);
  return static_cast<uint16_t>((bits + rounding) >> 16);
}

void fill_rows(SparseMemory& memory, uint64_t address, uint32_t rows, uint64_t seed, double scale, int sign) {
  std::mt19937_64 random(seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull);
  auto uniform = [&]() { return (static_cast<double>(random() >> 11) + 0.5) / 9007199254740992.0; };
  std::vector<uint8_t> row(kRowBytes);
  for (uint32_t index = 0; index < rows; ++index) {
    // Draw normal values by the Box-Muller method, which is the same on every library
    for (unsigned element = 0; element < kRowBytes / 2; element += 2) {
      double radius = std::sqrt(-2.0 * std::log(uniform()));
      double angle = 6.283185307179586 * uniform();
      double cosine = std::cos(angle), sine = std::sin(angle);
      if (sign != 0) {
        cosine = sign * std::fabs(cosine);
        sine = sign * std::fabs(sine);
      }
      uint16_t first = float_to_bf16(static_cast<float>(scale * radius * cosine));
      uint16_t second = float_to_bf16(static_cast<float>(scale * radius * sine));
      row[2 * element] = static_cast<uint8_t>(first);
      row[2 * element + 1] = static_cast<uint8_t>(first >> 8);
      row[2 * element + 2] = static_cast<uint8_t>(second);
      row[2 * element + 3] = static_cast<uint8_t>(second >> 8);
    }
    memory.write(address + uint64_t{kRowBytes} * index, row.data(), kRowBytes);
  }
}

std::vector<int8_t> make_parents(const Line& line, uint64_t seed) {
  std::vector<int8_t> parents;
  if (line.has("list")) {
    for (int64_t value : parse_list(line.text("list"))) {
      if (value < -128 || value > 127) throw ParseError(line.where() + ": parent out of a signed byte");
      parents.push_back(static_cast<int8_t>(value));
    }
    return parents;
  }
  uint64_t nodes = line.get("nodes");
  if (nodes < 1 || nodes > 64) throw ParseError(line.where() + ": nodes must be 1 to 64");
  std::string shape = line.text("shape");
  std::mt19937_64 random(seed);
  parents.push_back(-1);
  for (uint64_t node = 1; node < nodes; ++node) {
    if (shape == "chain") {
      parents.push_back(static_cast<int8_t>(node - 1));
    } else if (shape == "star") {
      parents.push_back(0);
    } else if (shape == "random") {
      parents.push_back(static_cast<int8_t>(random() % node));
    } else {
      throw ParseError(line.where() + ": shape must be chain, star or random");
    }
  }
  return parents;
}

void write_parents(SparseMemory& memory, uint64_t address, const std::vector<int8_t>& parents) {
  std::vector<uint8_t> bytes(parents.begin(), parents.end());
  memory.write(address, bytes.data(), bytes.size());
}

Operands read_operands(const SparseMemory& memory, const Descriptor& descriptor) {
  Operands operands;
  auto read_rows = [&](uint64_t address, uint32_t rows, std::vector<Row>& out) {
    out.resize(rows);
    for (uint32_t index = 0; index < rows; ++index) {
      memory.read(address + uint64_t{kRowBytes} * index, out[index].data(), kRowBytes);
    }
  };
  uint32_t count = descriptor.count();
  if (descriptor.opcode() == kAppend && count <= kMaxTokens) {
    read_rows(descriptor.addr(0), count, operands.key);
    read_rows(descriptor.addr(1), count, operands.value);
  }
  if (descriptor.opcode() == kTree && count >= 1 && count <= kMaxRows && descriptor.grp() <= kMaxRows) {
    std::vector<uint8_t> bytes(count);
    memory.read(descriptor.addr(0), bytes.data(), count);
    operands.parents.assign(bytes.begin(), bytes.end());
    read_rows(descriptor.addr(1), count * descriptor.grp(), operands.query);
    read_rows(descriptor.addr(2), count, operands.key);
    read_rows(descriptor.addr(3), count, operands.value);
  }
  return operands;
}

uint64_t line_seed(const Line& line, uint64_t case_seed) {
  if (line.has("seed")) return line.get("seed");
  return case_seed * 1000003ull + static_cast<uint64_t>(line.number);
}

}  // namespace yr
