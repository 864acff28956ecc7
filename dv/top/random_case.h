// Random command streams
#pragma once

#include <cstdint>
#include <vector>

#include "command_file.h"
#include "ref_model.h"

namespace yr {

// Expand a random directive into data lines and commands, fixed by the seed
std::vector<Line> random_commands(const Line& directive, uint64_t seed, const ModelConfig& config);

}  // namespace yr
