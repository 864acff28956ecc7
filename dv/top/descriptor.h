// Descriptors, completions and statuses
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace yr {

constexpr unsigned kTenants = 16;
constexpr unsigned kSequences = 512;
constexpr unsigned kTokensPerPage = 16;
constexpr unsigned kRowBytes = 256;
constexpr unsigned kPageBytes = 8192;
constexpr unsigned kTableSlotBytes = 4096;
constexpr unsigned kMaxTokens = 32768;
constexpr unsigned kMaxRows = 64;
constexpr unsigned kMaxCount = 255;
constexpr unsigned kDescriptorBytes = 64;
constexpr unsigned kCompletionBytes = 16;

enum Opcode : uint8_t {
  kSeqNew = 1,
  kAppend = 2,
  kFork = 3,
  kTree = 4,
  kAccept = 5,
  kFree = 6,
};

enum Status : uint8_t {
  kOk = 0,
  kQuotaExceeded = 1,
  kPoolEmpty = 2,
  kForeignSequence = 3,
  kMalformedTree = 4,
  kCountOverflow = 5,
  kAxiError = 6,
  kMalformedCommand = 7,
};

const char* opcode_name(unsigned opcode);
const char* status_name(unsigned status);
bool parse_status(const std::string& text, Status& status);

struct Descriptor {
  std::array<uint8_t, kDescriptorBytes> bytes{};

  uint8_t opcode() const { return bytes[0]; }
  uint8_t grp() const { return bytes[1]; }
  uint16_t seq() const { return get16(2); }
  uint16_t arg() const { return get16(4); }
  uint16_t count() const { return get16(6); }
  uint64_t addr(unsigned index) const { return get64(8 + 8 * index); }

  void set_opcode(uint8_t value) { bytes[0] = value; }
  void set_grp(uint8_t value) { bytes[1] = value; }
  void set_seq(uint16_t value) { set16(2, value); }
  void set_arg(uint16_t value) { set16(4, value); }
  void set_count(uint16_t value) { set16(6, value); }
  void set_addr(unsigned index, uint64_t value) { set64(8 + 8 * index, value); }

  uint16_t get16(unsigned offset) const {
    return static_cast<uint16_t>(bytes[offset] | bytes[offset + 1] << 8);
  }
  uint64_t get64(unsigned offset) const {
    uint64_t value = 0;
    for (int index = 7; index >= 0; --index) value = value << 8 | bytes[offset + index];
    return value;
  }
  void set16(unsigned offset, uint16_t value) {
    bytes[offset] = static_cast<uint8_t>(value);
    bytes[offset + 1] = static_cast<uint8_t>(value >> 8);
  }
  void set64(unsigned offset, uint64_t value) {
    for (unsigned index = 0; index < 8; ++index) {
      bytes[offset + index] = static_cast<uint8_t>(value >> 8 * index);
    }
  }
};

struct Completion {
  uint16_t index = 0;
  uint8_t status = 0;
  uint8_t opcode = 0;
  uint16_t seq = 0;
  uint16_t length = 0;
  uint8_t flags = 0;
  bool reserved_clear = true;

  static Completion decode(const uint8_t* bytes);
  std::string text() const;
};

}  // namespace yr
