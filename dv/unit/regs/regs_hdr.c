/* Register header table for the register testbench */

#include <string.h>

#include "../../../sw/yr_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { SCOPE_GLOBAL = 0, SCOPE_TENANT = 1, SCOPE_DOORBELL = 2 };
enum { ACCESS_RW = 0, ACCESS_RO = 1, ACCESS_DOORBELL = 2 };

struct reg_entry {
  const char *name;
  int scope;
  unsigned offset;
  unsigned reset;
  unsigned mask;
  int access;
};

#define REG(scope, name, access) \
  { #name, scope, YR_##name, YR_##name##_RESET, YR_##name##_MASK, access }

static const struct reg_entry regs[] = {
    REG(SCOPE_GLOBAL, ID, ACCESS_RO),
    REG(SCOPE_GLOBAL, VERSION, ACCESS_RO),
    REG(SCOPE_GLOBAL, CTRL, ACCESS_RW),
    REG(SCOPE_GLOBAL, STATUS, ACCESS_RO),
    REG(SCOPE_GLOBAL, POOL_BASE_LO, ACCESS_RW),
    REG(SCOPE_GLOBAL, POOL_BASE_HI, ACCESS_RW),
    REG(SCOPE_GLOBAL, POOL_PAGES, ACCESS_RW),
    REG(SCOPE_GLOBAL, TABLE_BASE_LO, ACCESS_RW),
    REG(SCOPE_GLOBAL, TABLE_BASE_HI, ACCESS_RW),
    REG(SCOPE_GLOBAL, TABLE_SLOTS, ACCESS_RW),
    REG(SCOPE_GLOBAL, SOFTMAX_SCALE, ACCESS_RW),
    REG(SCOPE_GLOBAL, QUANTUM, ACCESS_RW),
    REG(SCOPE_GLOBAL, STINT, ACCESS_RW),
    REG(SCOPE_GLOBAL, FAULT_COUNT, ACCESS_RO),
    REG(SCOPE_GLOBAL, CMD_COUNT, ACCESS_RO),
    REG(SCOPE_GLOBAL, ERROR_COUNT, ACCESS_RO),
    REG(SCOPE_GLOBAL, AXI_ERROR_COUNT, ACCESS_RO),
    REG(SCOPE_GLOBAL, SPILL_COUNT, ACCESS_RO),
    REG(SCOPE_GLOBAL, FILL_COUNT, ACCESS_RO),
    REG(SCOPE_GLOBAL, DBG_PAGE, ACCESS_RW),
    REG(SCOPE_GLOBAL, DBG_PAGE_INFO, ACCESS_RO),
    REG(SCOPE_GLOBAL, ATTR_OPERAND, ACCESS_RW),
    REG(SCOPE_GLOBAL, ATTR_TABLE, ACCESS_RW),
    REG(SCOPE_GLOBAL, ATTR_SAVE, ACCESS_RW),
    REG(SCOPE_GLOBAL, ATTR_RING, ACCESS_RW),
    REG(SCOPE_GLOBAL, ATTR_CPL, ACCESS_RW),
    REG(SCOPE_GLOBAL, ATTR_URGENT, ACCESS_RW),
    REG(SCOPE_TENANT, SQ_BASE_LO, ACCESS_RW),
    REG(SCOPE_TENANT, SQ_BASE_HI, ACCESS_RW),
    REG(SCOPE_TENANT, SQ_SIZE, ACCESS_RW),
    REG(SCOPE_TENANT, SQ_HEAD, ACCESS_RO),
    REG(SCOPE_TENANT, SQ_TAIL, ACCESS_RO),
    REG(SCOPE_TENANT, CQ_BASE_LO, ACCESS_RW),
    REG(SCOPE_TENANT, CQ_BASE_HI, ACCESS_RW),
    REG(SCOPE_TENANT, CQ_SIZE, ACCESS_RW),
    REG(SCOPE_TENANT, CQ_HEAD, ACCESS_RO),
    REG(SCOPE_TENANT, CQ_TAIL, ACCESS_RO),
    REG(SCOPE_TENANT, MSI_ADDR_LO, ACCESS_RW),
    REG(SCOPE_TENANT, MSI_ADDR_HI, ACCESS_RW),
    REG(SCOPE_TENANT, MSI_DATA, ACCESS_RW),
    REG(SCOPE_TENANT, WEIGHT, ACCESS_RW),
    REG(SCOPE_TENANT, RESERVE, ACCESS_RW),
    REG(SCOPE_TENANT, LIMIT, ACCESS_RW),
    REG(SCOPE_TENANT, USED, ACCESS_RO),
    REG(SCOPE_TENANT, SAVE_BASE_LO, ACCESS_RW),
    REG(SCOPE_TENANT, SAVE_BASE_HI, ACCESS_RW),
    REG(SCOPE_TENANT, WIN_BASE_LO, ACCESS_RW),
    REG(SCOPE_TENANT, WIN_BASE_HI, ACCESS_RW),
    REG(SCOPE_TENANT, WIN_SIZE_LO, ACCESS_RW),
    REG(SCOPE_TENANT, WIN_SIZE_HI, ACCESS_RW),
    REG(SCOPE_TENANT, RING_CTRL, ACCESS_RW),
    REG(SCOPE_TENANT, RING_STATUS, ACCESS_RO),
    REG(SCOPE_TENANT, FAULT_SEQ, ACCESS_RO),
    REG(SCOPE_TENANT, ARRAY_CYCLES, ACCESS_RO),
    REG(SCOPE_DOORBELL, DB_SQ_TAIL, ACCESS_DOORBELL),
    REG(SCOPE_DOORBELL, DB_CQ_HEAD, ACCESS_DOORBELL),
};

#define NUM_REGS ((int)(sizeof regs / sizeof regs[0]))

struct named_value {
  const char *name;
  unsigned value;
};

#define VALUE(name) { #name, YR_##name }

static const struct named_value fields[] = {
    VALUE(NUM_TENANTS),
    VALUE(TENANT_BASE),
    VALUE(TENANT_STRIDE),
    VALUE(DOORBELL_BASE),
    VALUE(DOORBELL_STRIDE),
    VALUE(RESP_OKAY),
    VALUE(RESP_SLVERR),
    VALUE(CTRL_ENABLE),
    VALUE(STATUS_IDLE),
    VALUE(DBG_PAGE_INFO_COUNT_SHIFT),
    VALUE(DBG_PAGE_INFO_COUNT_MASK),
    VALUE(DBG_PAGE_INFO_OWNER_SHIFT),
    VALUE(DBG_PAGE_INFO_OWNER_MASK),
    VALUE(DBG_PAGE_INFO_DONE),
    VALUE(RING_CTRL_ENABLE),
    VALUE(RING_CTRL_CLEAR_HALT),
    VALUE(RING_STATUS_HALTED),
    VALUE(RING_STATUS_DESC_ERROR),
    VALUE(RING_STATUS_CPL_ERROR),
    VALUE(RING_STATUS_MSI_ERROR),
    VALUE(FAULT_SEQ_VALID),
    VALUE(FAULT_SEQ_SEQ_MASK),
    VALUE(POOL_PAGES_MAX),
    VALUE(TABLE_SLOTS_MAX),
    VALUE(RING_SIZE_MIN),
    VALUE(RING_SIZE_MAX),
    VALUE(WEIGHT_MAX),
    VALUE(QUANTUM_MAX),
    VALUE(STINT_MAX),
    VALUE(LIMIT_MAX),
    VALUE(POOL_BASE_ALIGN),
    VALUE(TABLE_BASE_ALIGN),
    VALUE(SQ_BASE_ALIGN),
    VALUE(CQ_BASE_ALIGN),
    VALUE(MSI_ADDR_ALIGN),
    VALUE(SAVE_BASE_ALIGN),
};

#define NUM_FIELDS ((int)(sizeof fields / sizeof fields[0]))

int hdr_reg_count(void) { return NUM_REGS; }

const char *hdr_reg_name(int i) { return i >= 0 && i < NUM_REGS ? regs[i].name : ""; }

int hdr_reg_scope(int i) { return i >= 0 && i < NUM_REGS ? regs[i].scope : -1; }

unsigned hdr_reg_offset(int i) { return i >= 0 && i < NUM_REGS ? regs[i].offset : 0u; }

unsigned hdr_reg_reset(int i) { return i >= 0 && i < NUM_REGS ? regs[i].reset : 0u; }

unsigned hdr_reg_mask(int i) { return i >= 0 && i < NUM_REGS ? regs[i].mask : 0u; }

int hdr_reg_access(int i) { return i >= 0 && i < NUM_REGS ? regs[i].access : -1; }

unsigned hdr_tenant(int t) { return YR_TENANT(t); }

unsigned hdr_doorbell(int t) { return YR_DOORBELL(t); }

/* Look up a field or limit by name, without the YR_ prefix. Sets *found to 0
 * when the header has no such name. */
unsigned hdr_value(const char *name, int *found) {
  for (int i = 0; i < NUM_FIELDS; i++) {
    if (strcmp(fields[i].name, name) == 0) {
      *found = 1;
      return fields[i].value;
    }
  }
  *found = 0;
  return 0u;
}

#ifdef __cplusplus
}
#endif
