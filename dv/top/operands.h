// Operand data for command files
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "command_file.h"
#include "memory.h"
#include "ref_model.h"

namespace yr {

uint16_t float_to_bf16(float value);

// Rows of 128 BF16 values drawn from a normal distribution, fixed by the seed. A sign of +1 or -1
// takes the magnitudes with that sign.
void fill_rows(SparseMemory& memory, uint64_t address, uint32_t rows, uint64_t seed, double scale, int sign = 0);

// Parent arrays: an explicit list, or a chain, a star or a random tree
std::vector<int8_t> make_parents(const Line& line, uint64_t seed);
void write_parents(SparseMemory& memory, uint64_t address, const std::vector<int8_t>& parents);

// Snapshot of what a command reads from its operand window
Operands read_operands(const SparseMemory& memory, const Descriptor& descriptor);

// Data directive seeds that differ per line unless a seed is given
uint64_t line_seed(const Line& line, uint64_t case_seed);

}  // namespace yr
