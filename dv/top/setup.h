// Harness configuration and register map
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "command_file.h"
#include "ref_model.h"

namespace yr {

struct RegisterWrite {
  uint32_t address;
  uint32_t value;
};

struct TenantSetup {
  bool enabled = true;
  bool msi = true;
  uint64_t sq_base = 0;
  uint32_t sq_size = 64;
  uint64_t cq_base = 0;
  uint32_t cq_size = 64;
  uint64_t msi_address = 0;
  uint32_t msi_data = 0;
  uint64_t save_base = 0;
};

struct Setup {
  ModelConfig model;
  uint32_t scale_bits = 0x3DB504F3u;
  uint32_t quantum = 0x100;
  bool stint_written = false;
  uint32_t stint = 1536;
  std::array<TenantSetup, kTenants> tenant{};

  static Setup defaults();
  static bool is_config(const Line& line);

  // Apply a configuration line and return the registers that it changes
  std::vector<RegisterWrite> apply(const Line& line);
  std::vector<RegisterWrite> program() const;
  std::vector<RegisterWrite> program_tenant(unsigned tenant) const;
  double scale() const;
};

uint32_t tenant_register(unsigned tenant, uint32_t offset);
uint32_t doorbell_register(unsigned tenant, uint32_t offset);

// Register offset by name (tenant registers need the tenant, doorbells too)
bool register_address(const std::string& name, unsigned tenant, uint32_t& address);

}  // namespace yr
