// Register map

package yr_regs_pkg;
  import yr_pkg::*;

  typedef logic [AXIL_DATA_W-1:0] word_t;

  // Address map
  localparam int unsigned DOORBELL_BIT = 16;
  localparam int unsigned PROT_PRIVILEGED = 0;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned TENANT_OFFSET_W = 8;
  localparam int unsigned REGION_W = DOORBELL_BIT - PAGE_OFFSET_W;
  localparam logic [REGION_W-1:0] REGION_GLOBAL = 4'h0;
  localparam logic [REGION_W-1:0] REGION_TENANTS = 4'h1;

  localparam logic [PAGE_OFFSET_W-1:0] OFF_ID = 12'h000;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_VERSION = 12'h004;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_CTRL = 12'h008;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_STATUS = 12'h00c;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_POOL_BASE_LO = 12'h010;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_POOL_BASE_HI = 12'h014;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_POOL_PAGES = 12'h018;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_TABLE_BASE_LO = 12'h020;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_TABLE_BASE_HI = 12'h024;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_TABLE_SLOTS = 12'h028;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_SOFTMAX_SCALE = 12'h030;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_QUANTUM = 12'h034;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_STINT = 12'h038;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_FAULT_COUNT = 12'h040;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_CMD_COUNT = 12'h044;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ERROR_COUNT = 12'h048;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_AXI_ERROR_COUNT = 12'h04c;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_SPILL_COUNT = 12'h050;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_FILL_COUNT = 12'h054;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_DBG_PAGE = 12'h060;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_DBG_PAGE_INFO = 12'h064;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ATTR_OPERAND = 12'h070;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ATTR_TABLE = 12'h074;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ATTR_SAVE = 12'h078;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ATTR_RING = 12'h07c;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ATTR_CPL = 12'h080;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ATTR_URGENT = 12'h084;

  localparam logic [TENANT_OFFSET_W-1:0] OFF_SQ_BASE_LO = 8'h00;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_SQ_BASE_HI = 8'h04;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_SQ_SIZE = 8'h08;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_SQ_HEAD = 8'h0c;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_SQ_TAIL = 8'h10;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_CQ_BASE_LO = 8'h14;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_CQ_BASE_HI = 8'h18;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_CQ_SIZE = 8'h1c;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_CQ_HEAD = 8'h20;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_CQ_TAIL = 8'h24;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_MSI_ADDR_LO = 8'h28;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_MSI_ADDR_HI = 8'h2c;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_MSI_DATA = 8'h30;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_WEIGHT = 8'h34;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_RESERVE = 8'h38;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_LIMIT = 8'h3c;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_USED = 8'h40;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_SAVE_BASE_LO = 8'h44;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_SAVE_BASE_HI = 8'h48;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_WIN_BASE_LO = 8'h4c;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_WIN_BASE_HI = 8'h50;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_WIN_SIZE_LO = 8'h54;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_WIN_SIZE_HI = 8'h58;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_RING_CTRL = 8'h5c;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_RING_STATUS = 8'h60;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_FAULT_SEQ = 8'h64;
  localparam logic [TENANT_OFFSET_W-1:0] OFF_ARRAY_CYCLES = 8'h68;

  localparam logic [PAGE_OFFSET_W-1:0] OFF_DB_SQ_TAIL = 12'h000;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_DB_CQ_HEAD = 12'h004;

  // Constants and fields
  localparam word_t REGS_ID = 32'h5944_5341;
  localparam word_t REGS_VERSION = 32'h0001_0000;
  localparam word_t SOFTMAX_SCALE_RESET = 32'h3db5_04f3;
  localparam word_t QUANTUM_RESET = 32'd256;
  localparam word_t STINT_RESET = 32'd1536;
  localparam word_t WEIGHT_RESET = 32'd1;

  localparam int unsigned ADDR_LO_W = AXIL_DATA_W;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;
  localparam int unsigned POOL_ALIGN_W = 13;
  localparam int unsigned TABLE_ALIGN_W = 12;
  localparam int unsigned SQ_ALIGN_W = 6;
  localparam int unsigned CQ_ALIGN_W = 4;
  localparam int unsigned MSI_ALIGN_W = 2;
  localparam int unsigned SAVE_ALIGN_W = 8;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned RING_CTRL_ENABLE = 0;
  localparam int unsigned RING_CTRL_CLEAR_HALT = 1;
  localparam int unsigned RING_CTRL_W = 2;
  localparam int unsigned FLAG_BIT = AXIL_DATA_W - 1;
  localparam int unsigned DBG_OWNER_LSB = COUNT_W;
  localparam int unsigned SCALE_EXP_LSB = 23;
  localparam int unsigned SCALE_EXP_W = 8;
  localparam word_t MAX_POOL_PAGES = word_t'(NUM_PAGES);
  localparam word_t MAX_SLOTS = word_t'(MAX_TABLE_SLOTS);
  localparam word_t MAX_RING_SIZE = word_t'(MAX_RING_ENTRIES);

  localparam int unsigned RESERVE_SUM_W = POOL_PAGES_W + TENANT_W;
  localparam int unsigned NUM_COUNTERS = 6;
  localparam int unsigned CNT_FAULT = 0;
  localparam int unsigned CNT_CMD = 1;
  localparam int unsigned CNT_ERROR = 2;
  localparam int unsigned CNT_AXI_ERROR = 3;
  localparam int unsigned CNT_SPILL = 4;
  localparam int unsigned CNT_FILL = 5;

  // Access attributes: PROT, CACHE and QOS fields of the ATTR registers
  localparam int unsigned ATTR_PROT_LSB = 0;
  localparam int unsigned ATTR_CACHE_LSB = 4;
  localparam int unsigned ATTR_QOS_LSB = 8;
  localparam word_t ATTR_MASK = 32'h0000_0ff7;
  localparam word_t ATTR_URGENT_MASK = 32'h0000_0f00;
  localparam word_t ATTR_OPERAND_RESET = 32'h0000_0032;
  localparam word_t ATTR_ENGINE_RESET = 32'h0000_0033;
  localparam word_t ATTR_URGENT_RESET = 32'h0000_0400;

  // A write that sets a reserved bit is refused, so those bits are never taken
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic axi_attr_t attr_of_word(input word_t value);
    axi_attr_t attr;
    attr.prot  = value[ATTR_PROT_LSB+:AXI_PROT_W];
    attr.cache = value[ATTR_CACHE_LSB+:AXI_CACHE_W];
    attr.qos   = value[ATTR_QOS_LSB+:AXI_QOS_W];
    return attr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t word_of_attr(input axi_attr_t attr);
    word_t value;
    value = '0;
    value[ATTR_PROT_LSB+:AXI_PROT_W] = attr.prot;
    value[ATTR_CACHE_LSB+:AXI_CACHE_W] = attr.cache;
    value[ATTR_QOS_LSB+:AXI_QOS_W] = attr.qos;
    return value;
  endfunction

  // Tenant operands are unprivileged, the engine's own structures privileged
  function automatic axi_attr_cfg_t attr_cfg_reset();
    axi_attr_cfg_t cfg;
    for (int k = 0; k < NUM_ACCESS_KINDS; k++) begin
      cfg.kind[k] = attr_of_word(ATTR_ENGINE_RESET);
    end
    cfg.kind[ACCESS_OPERAND] = attr_of_word(ATTR_OPERAND_RESET);
    cfg.urgent_qos = ATTR_URGENT_RESET[ATTR_QOS_LSB+:AXI_QOS_W];
    return cfg;
  endfunction

  localparam regs_cfg_t CFG_RESET = '{
      enable: 1'b0,
      pool_base: '0,
      pool_pages: page_count_t'(NUM_PAGES),
      table_base: '0,
      table_slots: '0,
      softmax_scale: SOFTMAX_SCALE_RESET,
      quantum: QUANTUM_RESET[QUANTUM_W-1:0],
      stint: STINT_RESET[STINT_W-1:0],
      attr: attr_cfg_reset()
  };

  localparam tenant_cfg_t TENANT_RESET = '{
      ring_enable: 1'b0,
      sq_base: '0,
      sq_size: '0,
      sq_tail: '0,
      cq_base: '0,
      cq_size: '0,
      cq_head: '0,
      msi_addr: '0,
      msi_data: '0,
      weight: WEIGHT_RESET[WEIGHT_W-1:0],
      reserve: '0,
      limit: '0,
      save_base: '0,
      win_base: '0,
      win_size: '0
  };

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_STATUS,
    REG_POOL_BASE_LO,
    REG_POOL_BASE_HI,
    REG_POOL_PAGES,
    REG_TABLE_BASE_LO,
    REG_TABLE_BASE_HI,
    REG_TABLE_SLOTS,
    REG_SOFTMAX_SCALE,
    REG_QUANTUM,
    REG_STINT,
    REG_FAULT_COUNT,
    REG_CMD_COUNT,
    REG_ERROR_COUNT,
    REG_AXI_ERROR_COUNT,
    REG_SPILL_COUNT,
    REG_FILL_COUNT,
    REG_DBG_PAGE,
    REG_DBG_PAGE_INFO,
    REG_ATTR_OPERAND,
    REG_ATTR_TABLE,
    REG_ATTR_SAVE,
    REG_ATTR_RING,
    REG_ATTR_CPL,
    REG_ATTR_URGENT,
    REG_SQ_BASE_LO,
    REG_SQ_BASE_HI,
    REG_SQ_SIZE,
    REG_SQ_HEAD,
    REG_SQ_TAIL,
    REG_CQ_BASE_LO,
    REG_CQ_BASE_HI,
    REG_CQ_SIZE,
    REG_CQ_HEAD,
    REG_CQ_TAIL,
    REG_MSI_ADDR_LO,
    REG_MSI_ADDR_HI,
    REG_MSI_DATA,
    REG_WEIGHT,
    REG_RESERVE,
    REG_LIMIT,
    REG_USED,
    REG_SAVE_BASE_LO,
    REG_SAVE_BASE_HI,
    REG_WIN_BASE_LO,
    REG_WIN_BASE_HI,
    REG_WIN_SIZE_LO,
    REG_WIN_SIZE_HI,
    REG_RING_CTRL,
    REG_RING_STATUS,
    REG_FAULT_SEQ,
    REG_ARRAY_CYCLES,
    REG_DB_SQ_TAIL,
    REG_DB_CQ_HEAD
  } reg_e;

  typedef struct packed {
    reg_e    id;
    tenant_t tenant;
  } reg_sel_t;


  function automatic reg_sel_t decode(input logic [AXIL_ADDR_W-1:0] addr);
    reg_sel_t sel;
    logic [PAGE_OFFSET_W-1:0] page_offset;
    logic [TENANT_OFFSET_W-1:0] tenant_offset;
    logic [REGION_W-1:0] region;

    // Ignore the byte lane bits
    page_offset = {addr[PAGE_OFFSET_W-1:2], 2'b00};
    tenant_offset = page_offset[TENANT_OFFSET_W-1:0];
    region = addr[DOORBELL_BIT-1:PAGE_OFFSET_W];
    sel.id = REG_NONE;
    sel.tenant = '0;

    if (addr[DOORBELL_BIT]) begin
      sel.tenant = region;
      case (page_offset)
        OFF_DB_SQ_TAIL: sel.id = REG_DB_SQ_TAIL;
        OFF_DB_CQ_HEAD: sel.id = REG_DB_CQ_HEAD;
        default: sel.id = REG_NONE;
      endcase
    end else if (region == REGION_GLOBAL) begin
      case (page_offset)
        OFF_ID: sel.id = REG_ID;
        OFF_VERSION: sel.id = REG_VERSION;
        OFF_CTRL: sel.id = REG_CTRL;
        OFF_STATUS: sel.id = REG_STATUS;
        OFF_POOL_BASE_LO: sel.id = REG_POOL_BASE_LO;
        OFF_POOL_BASE_HI: sel.id = REG_POOL_BASE_HI;
        OFF_POOL_PAGES: sel.id = REG_POOL_PAGES;
        OFF_TABLE_BASE_LO: sel.id = REG_TABLE_BASE_LO;
        OFF_TABLE_BASE_HI: sel.id = REG_TABLE_BASE_HI;
        OFF_TABLE_SLOTS: sel.id = REG_TABLE_SLOTS;
        OFF_SOFTMAX_SCALE: sel.id = REG_SOFTMAX_SCALE;
        OFF_QUANTUM: sel.id = REG_QUANTUM;
        OFF_STINT: sel.id = REG_STINT;
        OFF_FAULT_COUNT: sel.id = REG_FAULT_COUNT;
        OFF_CMD_COUNT: sel.id = REG_CMD_COUNT;
        OFF_ERROR_COUNT: sel.id = REG_ERROR_COUNT;
        OFF_AXI_ERROR_COUNT: sel.id = REG_AXI_ERROR_COUNT;
        OFF_SPILL_COUNT: sel.id = REG_SPILL_COUNT;
        OFF_FILL_COUNT: sel.id = REG_FILL_COUNT;
        OFF_DBG_PAGE: sel.id = REG_DBG_PAGE;
        OFF_DBG_PAGE_INFO: sel.id = REG_DBG_PAGE_INFO;
        OFF_ATTR_OPERAND: sel.id = REG_ATTR_OPERAND;
        OFF_ATTR_TABLE: sel.id = REG_ATTR_TABLE;
        OFF_ATTR_SAVE: sel.id = REG_ATTR_SAVE;
        OFF_ATTR_RING: sel.id = REG_ATTR_RING;
        OFF_ATTR_CPL: sel.id = REG_ATTR_CPL;
        OFF_ATTR_URGENT: sel.id = REG_ATTR_URGENT;
        default: sel.id = REG_NONE;
      endcase
    end else if (region == REGION_TENANTS) begin
      sel.tenant = page_offset[PAGE_OFFSET_W-1:TENANT_OFFSET_W];
      case (tenant_offset)
        OFF_SQ_BASE_LO: sel.id = REG_SQ_BASE_LO;
        OFF_SQ_BASE_HI: sel.id = REG_SQ_BASE_HI;
        OFF_SQ_SIZE: sel.id = REG_SQ_SIZE;
        OFF_SQ_HEAD: sel.id = REG_SQ_HEAD;
        OFF_SQ_TAIL: sel.id = REG_SQ_TAIL;
        OFF_CQ_BASE_LO: sel.id = REG_CQ_BASE_LO;
        OFF_CQ_BASE_HI: sel.id = REG_CQ_BASE_HI;
        OFF_CQ_SIZE: sel.id = REG_CQ_SIZE;
        OFF_CQ_HEAD: sel.id = REG_CQ_HEAD;
        OFF_CQ_TAIL: sel.id = REG_CQ_TAIL;
        OFF_MSI_ADDR_LO: sel.id = REG_MSI_ADDR_LO;
        OFF_MSI_ADDR_HI: sel.id = REG_MSI_ADDR_HI;
        OFF_MSI_DATA: sel.id = REG_MSI_DATA;
        OFF_WEIGHT: sel.id = REG_WEIGHT;
        OFF_RESERVE: sel.id = REG_RESERVE;
        OFF_LIMIT: sel.id = REG_LIMIT;
        OFF_USED: sel.id = REG_USED;
        OFF_SAVE_BASE_LO: sel.id = REG_SAVE_BASE_LO;
        OFF_SAVE_BASE_HI: sel.id = REG_SAVE_BASE_HI;
        OFF_WIN_BASE_LO: sel.id = REG_WIN_BASE_LO;
        OFF_WIN_BASE_HI: sel.id = REG_WIN_BASE_HI;
        OFF_WIN_SIZE_LO: sel.id = REG_WIN_SIZE_LO;
        OFF_WIN_SIZE_HI: sel.id = REG_WIN_SIZE_HI;
        OFF_RING_CTRL: sel.id = REG_RING_CTRL;
        OFF_RING_STATUS: sel.id = REG_RING_STATUS;
        OFF_FAULT_SEQ: sel.id = REG_FAULT_SEQ;
        OFF_ARRAY_CYCLES: sel.id = REG_ARRAY_CYCLES;
        default: sel.id = REG_NONE;
      endcase
    end
    return sel;
  endfunction

  function automatic logic aligned(input word_t value, input int unsigned align_w);
    return (value & ((word_t'(1) << align_w) - 1)) == '0;
  endfunction

  // Zero, or a power of two from 2 to the largest ring
  function automatic logic ring_size_ok(input word_t value);
    return value <= MAX_RING_SIZE && $onehot0(value) && !value[0];
  endfunction

endpackage
