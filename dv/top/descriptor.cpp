// Descriptors, completions and statuses
#include "descriptor.h"

#include <cstdio>

namespace yr {

namespace {

const char* const kOpcodeNames[] = {"OPCODE_0", "SEQ_NEW", "APPEND", "FORK", "TREE", "ACCEPT", "FREE"};
const char* const kStatusNames[] = {"OK",          "QUOTA_EXCEEDED", "POOL_EMPTY", "FOREIGN_SEQUENCE",
                                    "MALFORMED_TREE", "COUNT_OVERFLOW", "AXI_ERROR", "MALFORMED_COMMAND"};

}  // namespace

const char* opcode_name(unsigned opcode) {
  return opcode < sizeof kOpcodeNames / sizeof kOpcodeNames[0] ? kOpcodeNames[opcode] : "OPCODE_?";
}

const char* status_name(unsigned status) {
  return status < sizeof kStatusNames / sizeof kStatusNames[0] ? kStatusNames[status] : "STATUS_?";
}

bool parse_status(const std::string& text, Status& status) {
  for (unsigned code = 0; code < sizeof kStatusNames / sizeof kStatusNames[0]; ++code) {
    if (text == kStatusNames[code]) {
      status = static_cast<Status>(code);
      return true;
    }
  }
  return false;
}

Completion Completion::decode(const uint8_t* bytes) {
  Completion entry;
  entry.index = static_cast<uint16_t>(bytes[0] | bytes[1] << 8);
  entry.status = bytes[2];
  entry.opcode = bytes[3];
  entry.seq = static_cast<uint16_t>(bytes[4] | bytes[5] << 8);
  entry.length = static_cast<uint16_t>(bytes[6] | bytes[7] << 8);
  entry.flags = bytes[8];
  for (unsigned offset = 9; offset < kCompletionBytes; ++offset) {
    if (bytes[offset] != 0) entry.reserved_clear = false;
  }
  return entry;
}

std::string Completion::text() const {
  char buffer[160];
  std::snprintf(buffer, sizeof buffer, "slot %u %s seq %u %s length %u phase %u", index,
                opcode_name(opcode), seq, status_name(status), length, flags & 1u);
  return buffer;
}

}  // namespace yr
