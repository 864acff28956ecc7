// Harness configuration and register map
#include "setup.h"

#include <cstring>
#include <map>

#include "yr_regs.h"

namespace yr {

namespace {

constexpr uint64_t kMsiArea = 0x40'0000'0000ull;
constexpr uint64_t kTableArea = 0x40'0010'0000ull;
constexpr uint64_t kSubmissionArea = 0x40'0100'0000ull;
constexpr uint64_t kCompletionArea = 0x40'0180'0000ull;
constexpr uint64_t kSaveArea = 0x40'0200'0000ull;
constexpr uint64_t kWindowArea = 0x40'2000'0000ull;
constexpr uint64_t kWindowBytes = 0x2000'0000ull;
constexpr uint64_t kPoolArea = 0x44'0000'0000ull;

uint32_t low(uint64_t value) { return static_cast<uint32_t>(value); }
uint32_t high(uint64_t value) { return static_cast<uint32_t>(value >> 32); }

bool on(const Line& line, const std::string& key, bool fallback) {
  if (!line.has(key)) return fallback;
  const std::string& text = line.text(key);
  if (text == "on" || text == "1") return true;
  if (text == "off" || text == "0") return false;
  throw ParseError(line.where() + ": " + key + " must be on or off");
}

const std::map<std::string, uint32_t> kGlobal = {
    {"ID", YR_ID},
    {"VERSION", YR_VERSION},
    {"CTRL", YR_CTRL},
    {"STATUS", YR_STATUS},
    {"POOL_BASE_LO", YR_POOL_BASE_LO},
    {"POOL_BASE_HI", YR_POOL_BASE_HI},
    {"POOL_PAGES", YR_POOL_PAGES},
    {"TABLE_BASE_LO", YR_TABLE_BASE_LO},
    {"TABLE_BASE_HI", YR_TABLE_BASE_HI},
    {"TABLE_SLOTS", YR_TABLE_SLOTS},
    {"SOFTMAX_SCALE", YR_SOFTMAX_SCALE},
    {"QUANTUM", YR_QUANTUM},
    {"STINT", YR_STINT},
    {"FAULT_COUNT", YR_FAULT_COUNT},
    {"CMD_COUNT", YR_CMD_COUNT},
    {"ERROR_COUNT", YR_ERROR_COUNT},
    {"AXI_ERROR_COUNT", YR_AXI_ERROR_COUNT},
    {"SPILL_COUNT", YR_SPILL_COUNT},
    {"FILL_COUNT", YR_FILL_COUNT},
    {"DBG_PAGE", YR_DBG_PAGE},
    {"DBG_PAGE_INFO", YR_DBG_PAGE_INFO},
    {"ATTR_OPERAND", YR_ATTR_OPERAND},
    {"ATTR_TABLE", YR_ATTR_TABLE},
    {"ATTR_SAVE", YR_ATTR_SAVE},
    {"ATTR_RING", YR_ATTR_RING},
    {"ATTR_CPL", YR_ATTR_CPL},
    {"ATTR_URGENT", YR_ATTR_URGENT},
};

const std::map<std::string, uint32_t> kTenant = {
    {"SQ_BASE_LO", YR_SQ_BASE_LO},     {"SQ_BASE_HI", YR_SQ_BASE_HI},
    {"SQ_SIZE", YR_SQ_SIZE},           {"SQ_HEAD", YR_SQ_HEAD},
    {"SQ_TAIL", YR_SQ_TAIL},           {"CQ_BASE_LO", YR_CQ_BASE_LO},
    {"CQ_BASE_HI", YR_CQ_BASE_HI},     {"CQ_SIZE", YR_CQ_SIZE},
    {"CQ_HEAD", YR_CQ_HEAD},           {"CQ_TAIL", YR_CQ_TAIL},
    {"MSI_ADDR_LO", YR_MSI_ADDR_LO},   {"MSI_ADDR_HI", YR_MSI_ADDR_HI},
    {"MSI_DATA", YR_MSI_DATA},         {"WEIGHT", YR_WEIGHT},
    {"RESERVE", YR_RESERVE},           {"LIMIT", YR_LIMIT},
    {"USED", YR_USED},                 {"SAVE_BASE_LO", YR_SAVE_BASE_LO},
    {"SAVE_BASE_HI", YR_SAVE_BASE_HI}, {"WIN_BASE_LO", YR_WIN_BASE_LO},
    {"WIN_BASE_HI", YR_WIN_BASE_HI},   {"WIN_SIZE_LO", YR_WIN_SIZE_LO},
    {"WIN_SIZE_HI", YR_WIN_SIZE_HI},   {"RING_CTRL", YR_RING_CTRL},
    {"RING_STATUS", YR_RING_STATUS},   {"FAULT_SEQ", YR_FAULT_SEQ},
    {"ARRAY_CYCLES", YR_ARRAY_CYCLES},
};

const std::map<std::string, uint32_t> kDoorbell = {
    {"DB_SQ_TAIL", YR_DB_SQ_TAIL},
    {"DB_CQ_HEAD", YR_DB_CQ_HEAD},
};

}  // namespace

uint32_t tenant_register(unsigned tenant, uint32_t offset) { return YR_TENANT(tenant) + offset; }

uint32_t doorbell_register(unsigned tenant, uint32_t offset) { return YR_DOORBELL(tenant) + offset; }

bool register_address(const std::string& name, unsigned tenant, uint32_t& address) {
  if (kGlobal.count(name)) {
    address = kGlobal.at(name);
    return true;
  }
  if (kTenant.count(name)) {
    address = tenant_register(tenant, kTenant.at(name));
    return true;
  }
  if (kDoorbell.count(name)) {
    address = doorbell_register(tenant, kDoorbell.at(name));
    return true;
  }
  return false;
}

Setup Setup::defaults() {
  Setup setup;
  setup.model.pool_base = kPoolArea;
  setup.model.pool_pages = 4096;
  setup.model.table_base = kTableArea;
  setup.model.table_slots = YR_TABLE_SLOTS_MAX;
  for (unsigned tenant = 0; tenant < kTenants; ++tenant) {
    TenantConfig& config = setup.model.tenant[tenant];
    config.window_base = kWindowArea + kWindowBytes * ((tenant + kTenants - 3) % kTenants);
    config.window_size = kWindowBytes;
    config.reserve = 0;
    config.limit = setup.model.pool_pages;
    config.weight = 1;
    TenantSetup& ring = setup.tenant[tenant];
    ring.sq_base = kSubmissionArea + 0x4'0000ull * tenant;
    ring.cq_base = kCompletionArea + 0x1'0000ull * tenant;
    ring.msi_address = kMsiArea + 0x40ull * tenant;
    ring.msi_data = 0x5a00u + tenant;
    ring.save_base = kSaveArea + 0x1'0000ull * tenant;
  }
  return setup;
}

bool Setup::is_config(const Line& line) {
  return line.keyword == "pool" || line.keyword == "table" || line.keyword == "tenant" ||
         line.keyword == "scale" || line.keyword == "quantum" || line.keyword == "stint";
}

double Setup::scale() const {
  float value;
  std::memcpy(&value, &scale_bits, sizeof value);
  return value;
}

std::vector<RegisterWrite> Setup::program_tenant(unsigned index) const {
  const TenantSetup& ring = tenant[index];
  const TenantConfig& config = model.tenant[index];
  uint64_t msi = ring.msi ? ring.msi_address : 0;
  auto at = [&](uint32_t offset) { return tenant_register(index, offset); };
  return {
      {at(YR_RING_CTRL), 0},
      {at(YR_SQ_BASE_LO), low(ring.sq_base)},
      {at(YR_SQ_BASE_HI), high(ring.sq_base)},
      {at(YR_SQ_SIZE), ring.sq_size},
      {at(YR_CQ_BASE_LO), low(ring.cq_base)},
      {at(YR_CQ_BASE_HI), high(ring.cq_base)},
      {at(YR_CQ_SIZE), ring.cq_size},
      {at(YR_MSI_ADDR_LO), low(msi)},
      {at(YR_MSI_ADDR_HI), high(msi)},
      {at(YR_MSI_DATA), ring.msi_data},
      {at(YR_WEIGHT), config.weight},
      {at(YR_LIMIT), config.limit},
      {at(YR_RESERVE), config.reserve},
      {at(YR_SAVE_BASE_LO), low(ring.save_base)},
      {at(YR_SAVE_BASE_HI), high(ring.save_base)},
      {at(YR_WIN_BASE_LO), low(config.window_base)},
      {at(YR_WIN_BASE_HI), high(config.window_base)},
      {at(YR_WIN_SIZE_LO), low(config.window_size)},
      {at(YR_WIN_SIZE_HI), high(config.window_size)},
      {at(YR_RING_CTRL), ring.enabled ? YR_RING_CTRL_ENABLE : 0u},
  };
}

std::vector<RegisterWrite> Setup::program() const {
  std::vector<RegisterWrite> writes = {
      {YR_CTRL, 0},
      {YR_POOL_BASE_LO, low(model.pool_base)},
      {YR_POOL_BASE_HI, high(model.pool_base)},
      {YR_POOL_PAGES, model.pool_pages},
      {YR_TABLE_BASE_LO, low(model.table_base)},
      {YR_TABLE_BASE_HI, high(model.table_base)},
      {YR_TABLE_SLOTS, model.table_slots},
      {YR_SOFTMAX_SCALE, scale_bits},
      {YR_QUANTUM, quantum},
  };
  // Leave STINT at its reset value unless the case sets it
  if (stint_written) writes.push_back({YR_STINT, stint});
  for (unsigned index = 0; index < kTenants; ++index) {
    auto ring = program_tenant(index);
    writes.insert(writes.end(), ring.begin(), ring.end());
  }
  writes.push_back({YR_CTRL, YR_CTRL_ENABLE});
  return writes;
}

std::vector<RegisterWrite> Setup::apply(const Line& line) {
  std::vector<RegisterWrite> writes;
  if (line.keyword == "pool") {
    model.pool_base = line.get("base", model.pool_base);
    uint32_t pages = static_cast<uint32_t>(line.get("pages", model.pool_pages));
    // Keep default limits equal to the pool
    for (auto& config : model.tenant) {
      if (config.limit == model.pool_pages) config.limit = pages;
    }
    model.pool_pages = pages;
    return program();
  }
  if (line.keyword == "table") {
    model.table_base = line.get("base", model.table_base);
    model.table_slots = static_cast<uint32_t>(line.get("slots", model.table_slots));
    return program();
  }
  if (line.keyword == "scale") {
    scale_bits = static_cast<uint32_t>(line.get("bits"));
    return {{YR_SOFTMAX_SCALE, scale_bits}};
  }
  if (line.keyword == "quantum") {
    quantum = static_cast<uint32_t>(line.get("value"));
    return {{YR_QUANTUM, quantum}};
  }
  if (line.keyword == "stint") {
    stint = static_cast<uint32_t>(line.get("value"));
    stint_written = true;
    return {{YR_STINT, stint}};
  }

  // Tenant settings
  if (line.words.empty()) throw ParseError(line.where() + ": tenant number missing");
  unsigned index = static_cast<unsigned>(parse_number(line.words[0]));
  if (index >= kTenants) throw ParseError(line.where() + ": tenant out of range");
  TenantConfig& config = model.tenant[index];
  TenantSetup& ring = tenant[index];
  auto at = [&](uint32_t offset) { return tenant_register(index, offset); };
  bool rings_changed = false;
  // Raise LIMIT before RESERVE and lower RESERVE before LIMIT, or the write is refused
  uint32_t old_reserve = config.reserve;
  if (line.has("reserve")) config.reserve = static_cast<uint32_t>(line.get("reserve"));
  if (line.has("limit")) config.limit = static_cast<uint32_t>(line.get("limit"));
  if (line.has("limit") && config.limit >= old_reserve) writes.push_back({at(YR_LIMIT), config.limit});
  if (line.has("reserve")) writes.push_back({at(YR_RESERVE), config.reserve});
  if (line.has("limit") && config.limit < old_reserve) writes.push_back({at(YR_LIMIT), config.limit});
  if (line.has("weight")) {
    config.weight = static_cast<uint32_t>(line.get("weight"));
    writes.push_back({at(YR_WEIGHT), config.weight});
  }
  if (line.has("win")) {
    const std::string& text = line.text("win");
    size_t colon = text.find(':');
    if (colon == std::string::npos) throw ParseError(line.where() + ": win=BASE:SIZE");
    config.window_base = parse_number(text.substr(0, colon));
    config.window_size = parse_number(text.substr(colon + 1));
    writes.push_back({at(YR_WIN_BASE_LO), low(config.window_base)});
    writes.push_back({at(YR_WIN_BASE_HI), high(config.window_base)});
    writes.push_back({at(YR_WIN_SIZE_LO), low(config.window_size)});
    writes.push_back({at(YR_WIN_SIZE_HI), high(config.window_size)});
  }
  if (line.has("save")) {
    ring.save_base = line.get("save");
    writes.push_back({at(YR_SAVE_BASE_LO), low(ring.save_base)});
    writes.push_back({at(YR_SAVE_BASE_HI), high(ring.save_base)});
  }
  if (line.has("sq")) {
    ring.sq_size = static_cast<uint32_t>(line.get("sq"));
    rings_changed = true;
  }
  if (line.has("cq")) {
    ring.cq_size = static_cast<uint32_t>(line.get("cq"));
    rings_changed = true;
  }
  if (line.has("msi")) {
    ring.msi = on(line, "msi", ring.msi);
    rings_changed = true;
  }
  if (line.has("enable")) {
    ring.enabled = on(line, "enable", ring.enabled);
    rings_changed = true;
  }
  if (rings_changed) return program_tenant(index);
  return writes;
}

}  // namespace yr
