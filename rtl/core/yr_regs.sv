// Register block

`include "yr_assert.svh"

module yr_regs
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Configuration and pulses
    output regs_cfg_t                     cfg_o,
    output tenant_cfg_t [NUM_TENANTS-1:0] tenant_cfg_o,
    output logic        [NUM_TENANTS-1:0] sq_doorbell_o,
    output logic        [NUM_TENANTS-1:0] cq_doorbell_o,
    output logic        [NUM_TENANTS-1:0] clear_halt_o,

    // Status and events
    input ring_idx_t    [NUM_TENANTS-1:0] sq_head_i,
    input ring_idx_t    [NUM_TENANTS-1:0] cq_tail_i,
    input page_count_t  [NUM_TENANTS-1:0] used_i,
    input ring_status_t [NUM_TENANTS-1:0] ring_status_i,
    input fault_seq_t   [NUM_TENANTS-1:0] fault_seq_i,
    input logic                           idle_i,
    input reg_events_t                    events_i,
    input logic                           busy_valid_i,
    input tenant_t                        busy_tenant_i,

    // Page count read for DBG_PAGE
    output logic       dbg_req_valid_o,
    output page_t      dbg_page_o,
    input  logic       dbg_req_ready_i,
    input  logic       dbg_rsp_valid_i,
    input  count_rsp_t dbg_rsp_i
);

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
  localparam logic [PAGE_OFFSET_W-1:0] OFF_FAULT_COUNT = 12'h040;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_CMD_COUNT = 12'h044;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_ERROR_COUNT = 12'h048;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_AXI_ERROR_COUNT = 12'h04c;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_SPILL_COUNT = 12'h050;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_FILL_COUNT = 12'h054;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_DBG_PAGE = 12'h060;
  localparam logic [PAGE_OFFSET_W-1:0] OFF_DBG_PAGE_INFO = 12'h064;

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
  localparam int unsigned FP32_EXP_LSB = 23;
  localparam int unsigned FP32_EXP_W = 8;
  localparam word_t MAX_POOL_PAGES = word_t'(NUM_PAGES);
  localparam word_t MAX_SLOTS = word_t'(MAX_TABLE_SLOTS);
  localparam word_t MAX_RING_SIZE = word_t'(MAX_RING_ENTRIES);

  localparam int unsigned RESERVE_SUM_W = POOL_PAGES_W + TENANT_W;
  localparam int unsigned NUM_COUNTERS = $bits(reg_events_t);
  localparam int unsigned CNT_FAULT = 0;
  localparam int unsigned CNT_CMD = 1;
  localparam int unsigned CNT_ERROR = 2;
  localparam int unsigned CNT_AXI_ERROR = 3;
  localparam int unsigned CNT_SPILL = 4;
  localparam int unsigned CNT_FILL = 5;

  localparam regs_cfg_t CFG_RESET = '{
      enable: 1'b0,
      pool_base: '0,
      pool_pages: page_count_t'(NUM_PAGES),
      table_base: '0,
      table_slots: '0,
      softmax_scale: SOFTMAX_SCALE_RESET,
      quantum: QUANTUM_RESET[QUANTUM_W-1:0]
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
    REG_FAULT_COUNT,
    REG_CMD_COUNT,
    REG_ERROR_COUNT,
    REG_AXI_ERROR_COUNT,
    REG_SPILL_COUNT,
    REG_FILL_COUNT,
    REG_DBG_PAGE,
    REG_DBG_PAGE_INFO,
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

  typedef enum logic [2:0] {
    WR_COLLECT,
    WR_DECODE,
    WR_CHECK,
    WR_COMMIT,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_ADDR,
    RD_LOOKUP,
    RD_RESP
  } rd_state_e;

  typedef enum logic [1:0] {
    DBG_IDLE,
    DBG_REQ,
    DBG_WAIT
  } dbg_state_e;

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
        OFF_FAULT_COUNT: sel.id = REG_FAULT_COUNT;
        OFF_CMD_COUNT: sel.id = REG_CMD_COUNT;
        OFF_ERROR_COUNT: sel.id = REG_ERROR_COUNT;
        OFF_AXI_ERROR_COUNT: sel.id = REG_AXI_ERROR_COUNT;
        OFF_SPILL_COUNT: sel.id = REG_SPILL_COUNT;
        OFF_FILL_COUNT: sel.id = REG_FILL_COUNT;
        OFF_DBG_PAGE: sel.id = REG_DBG_PAGE;
        OFF_DBG_PAGE_INFO: sel.id = REG_DBG_PAGE_INFO;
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

  regs_cfg_t cfg_q, cfg_d;
  tenant_cfg_t [NUM_TENANTS-1:0] tenant_q, tenant_d;
  logic [RESERVE_SUM_W-1:0] reserve_sum_q, reserve_sum_d;
  logic [NUM_COUNTERS-1:0] events_q;
  word_t [NUM_COUNTERS-1:0] counter_q;
  logic array_busy_q;
  tenant_t array_busy_tenant_q;
  word_t [NUM_TENANTS-1:0] array_cycles_q;
  logic idle_q;

  logic [NUM_TENANTS-1:0] sq_doorbell_q, sq_doorbell_d;
  logic [NUM_TENANTS-1:0] cq_doorbell_q, cq_doorbell_d;
  logic [NUM_TENANTS-1:0] clear_halt_q, clear_halt_d;

  dbg_state_e dbg_state_q, dbg_state_d;
  page_t dbg_page_q, dbg_page_d;
  count_t dbg_count_q, dbg_count_d;
  tenant_t dbg_owner_q, dbg_owner_d;
  logic dbg_done_q, dbg_done_d;

  // Write channel state
  wr_state_e wr_state_q, wr_state_d;
  logic awready_q, awready_d;
  logic wready_q, wready_d;
  logic aw_full_q, aw_full_d;
  logic w_full_q, w_full_d;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic aw_privileged_q;
  word_t w_data_q;
  logic [AXIL_STRB_W-1:0] w_strb_q;
  reg_sel_t wr_sel_q;
  logic wr_legal_q, wr_legal_d;
  logic bvalid_q, bvalid_d;
  logic [1:0] bresp_q, bresp_d;

  // Write check operands
  logic op_ring_enable_q;
  ring_size_t op_sq_size_q;
  ring_size_t op_cq_size_q;
  page_count_t op_reserve_q;
  page_count_t op_limit_q;
  logic [RESERVE_SUM_W-1:0] reserve_room_q;
  logic [RESERVE_SUM_W-1:0] reserve_next_q;

  // Read channel state
  rd_state_e rd_state_q, rd_state_d;
  logic arready_q, arready_d;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic ar_privileged_q;
  logic rvalid_q, rvalid_d;
  word_t rdata_q, rdata_d;
  logic [1:0] rresp_q, rresp_d;

  // Collect AW and W in either order. The readys are flops that reset low, so
  // no transfer is taken in reset or in the first cycle after it.
  always_comb begin
    wr_state_d = wr_state_q;
    aw_full_d  = aw_full_q | (s_axil_awvalid_i & awready_q);
    w_full_d   = w_full_q | (s_axil_wvalid_i & wready_q);
    bvalid_d   = bvalid_q;

    unique case (wr_state_q)
      WR_COLLECT: begin
        if (aw_full_d && w_full_d) begin
          wr_state_d = WR_DECODE;
          aw_full_d  = 1'b0;
          w_full_d   = 1'b0;
        end
      end
      WR_DECODE: wr_state_d = WR_CHECK;
      WR_CHECK:  wr_state_d = WR_COMMIT;
      WR_COMMIT: begin
        wr_state_d = WR_RESP;
        bvalid_d   = 1'b1;
      end
      WR_RESP: begin
        if (s_axil_bready_i) begin
          wr_state_d = WR_COLLECT;
          bvalid_d   = 1'b0;
        end
      end
      default:   wr_state_d = WR_COLLECT;
    endcase

    awready_d = (wr_state_d == WR_COLLECT) && !aw_full_d;
    wready_d  = (wr_state_d == WR_COLLECT) && !w_full_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_COLLECT;
      awready_q  <= 1'b0;
      wready_q   <= 1'b0;
      aw_full_q  <= 1'b0;
      w_full_q   <= 1'b0;
      bvalid_q   <= 1'b0;
    end else begin
      wr_state_q <= wr_state_d;
      awready_q  <= awready_d;
      wready_q   <= wready_d;
      aw_full_q  <= aw_full_d;
      w_full_q   <= w_full_d;
      bvalid_q   <= bvalid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid_i && awready_q) begin
      aw_addr_q <= s_axil_awaddr_i;
      aw_privileged_q <= s_axil_awprot_i[PROT_PRIVILEGED];
    end
    if (s_axil_wvalid_i && wready_q) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // Fetch the addressed tenant's operands. The running sum of the reserves lets
  // a RESERVE write be checked against POOL_PAGES without adding all sixteen.
  reg_sel_t wr_sel;
  tenant_t  wr_tenant;
  tenant_t  quota_tenant;

  assign wr_sel = decode(aw_addr_q);
  assign wr_tenant = wr_sel.tenant;

  // Take RESERVE and LIMIT straight from the tenant address bits, off the decode
  // path, because they only exist in the tenant blocks.
  assign quota_tenant = aw_addr_q[PAGE_OFFSET_W-1:TENANT_OFFSET_W];

  always_ff @(posedge clk_i) begin
    if (wr_state_q == WR_DECODE) begin
      wr_sel_q <= wr_sel;
      op_ring_enable_q <= tenant_q[wr_tenant].ring_enable;
      op_sq_size_q <= tenant_q[wr_tenant].sq_size;
      op_cq_size_q <= tenant_q[wr_tenant].cq_size;
      op_reserve_q <= tenant_q[quota_tenant].reserve;
      op_limit_q <= tenant_q[quota_tenant].limit;
      reserve_room_q <= RESERVE_SUM_W'(cfg_q.pool_pages) - reserve_sum_q +
          RESERVE_SUM_W'(tenant_q[quota_tenant].reserve);
    end
  end

  // Check the value against the register's rules
  always_comb begin
    word_t value;
    logic  locked;
    logic  hi_ok;

    value = w_data_q;
    locked = cfg_q.enable;
    hi_ok = value[AXIL_DATA_W-1:ADDR_HI_W] == '0;
    wr_legal_d = 1'b0;

    case (wr_sel_q.id)
      REG_CTRL: wr_legal_d = value[AXIL_DATA_W-1:CTRL_ENABLE+1] == '0;
      REG_POOL_BASE_LO: wr_legal_d = !locked && aligned(value, POOL_ALIGN_W);
      REG_POOL_BASE_HI: wr_legal_d = !locked && hi_ok;
      REG_POOL_PAGES: begin
        wr_legal_d = !locked && value != '0 && value <= MAX_POOL_PAGES &&
            value >= word_t'(reserve_sum_q);
      end
      REG_TABLE_BASE_LO: wr_legal_d = !locked && aligned(value, TABLE_ALIGN_W);
      REG_TABLE_BASE_HI: wr_legal_d = !locked && hi_ok;
      REG_TABLE_SLOTS: wr_legal_d = !locked && value <= MAX_SLOTS;
      REG_SOFTMAX_SCALE: wr_legal_d = value[FP32_EXP_LSB+:FP32_EXP_W] != '1;
      REG_QUANTUM: wr_legal_d = value[AXIL_DATA_W-1:QUANTUM_W] == '0 && value != '0;
      REG_DBG_PAGE: begin
        wr_legal_d = dbg_state_q == DBG_IDLE && value < word_t'(cfg_q.pool_pages);
      end
      REG_SQ_BASE_LO: wr_legal_d = !op_ring_enable_q && aligned(value, SQ_ALIGN_W);
      REG_SQ_BASE_HI: wr_legal_d = !op_ring_enable_q && hi_ok;
      REG_SQ_SIZE: wr_legal_d = !op_ring_enable_q && ring_size_ok(value);
      REG_CQ_BASE_LO: wr_legal_d = !op_ring_enable_q && aligned(value, CQ_ALIGN_W);
      REG_CQ_BASE_HI: wr_legal_d = !op_ring_enable_q && hi_ok;
      REG_CQ_SIZE: wr_legal_d = !op_ring_enable_q && ring_size_ok(value);
      REG_MSI_ADDR_LO: wr_legal_d = aligned(value, MSI_ALIGN_W);
      REG_MSI_ADDR_HI: wr_legal_d = hi_ok;
      REG_MSI_DATA: wr_legal_d = 1'b1;
      REG_WEIGHT: wr_legal_d = value[AXIL_DATA_W-1:WEIGHT_W] == '0 && value != '0;
      REG_RESERVE: begin
        wr_legal_d = value <= word_t'(op_limit_q) && value <= word_t'(reserve_room_q);
      end
      REG_LIMIT: wr_legal_d = value >= word_t'(op_reserve_q) && value <= MAX_POOL_PAGES;
      REG_SAVE_BASE_LO: wr_legal_d = aligned(value, SAVE_ALIGN_W);
      REG_SAVE_BASE_HI: wr_legal_d = hi_ok;
      REG_WIN_BASE_LO: wr_legal_d = 1'b1;
      REG_WIN_BASE_HI: wr_legal_d = hi_ok;
      REG_WIN_SIZE_LO: wr_legal_d = 1'b1;
      REG_WIN_SIZE_HI: wr_legal_d = hi_ok;
      REG_RING_CTRL: begin
        wr_legal_d = value[AXIL_DATA_W-1:RING_CTRL_W] == '0 &&
            (!value[RING_CTRL_ENABLE] || (op_sq_size_q != '0 && op_cq_size_q != '0));
      end
      REG_DB_SQ_TAIL: wr_legal_d = value < word_t'(op_sq_size_q);
      REG_DB_CQ_HEAD: wr_legal_d = value < word_t'(op_cq_size_q);
      default: wr_legal_d = 1'b0;
    endcase

    // Refuse partial strobes, and unprivileged writes outside the doorbell pages
    if (w_strb_q != '1 || (!aw_privileged_q && !aw_addr_q[DOORBELL_BIT])) begin
      wr_legal_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_state_q == WR_CHECK) begin
      wr_legal_q <= wr_legal_d;
      reserve_next_q <= reserve_sum_q - RESERVE_SUM_W'(op_reserve_q) +
          RESERVE_SUM_W'(w_data_q[POOL_PAGES_W-1:0]);
    end
  end

  // Commit an accepted write
  always_comb begin
    word_t   value;
    tenant_t t;

    value = w_data_q;
    t = wr_sel_q.tenant;
    cfg_d = cfg_q;
    tenant_d = tenant_q;
    reserve_sum_d = reserve_sum_q;
    sq_doorbell_d = '0;
    cq_doorbell_d = '0;
    clear_halt_d = '0;
    dbg_state_d = dbg_state_q;
    dbg_page_d = dbg_page_q;
    dbg_count_d = dbg_count_q;
    dbg_owner_d = dbg_owner_q;
    dbg_done_d = dbg_done_q;
    bresp_d = bresp_q;

    // Track the page count read
    unique case (dbg_state_q)
      DBG_REQ: begin
        if (dbg_req_ready_i) begin
          dbg_state_d = DBG_WAIT;
        end
      end
      DBG_WAIT: begin
        if (dbg_rsp_valid_i) begin
          dbg_state_d = DBG_IDLE;
          dbg_count_d = dbg_rsp_i.count;
          dbg_owner_d = dbg_rsp_i.owner;
          dbg_done_d  = 1'b1;
        end
      end
      default: ;
    endcase

    if (wr_state_q == WR_COMMIT) begin
      bresp_d = wr_legal_q ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end

    if (wr_state_q == WR_COMMIT && wr_legal_q) begin
      case (wr_sel_q.id)
        REG_CTRL: cfg_d.enable = value[CTRL_ENABLE];
        REG_POOL_BASE_LO: cfg_d.pool_base[ADDR_LO_W-1:0] = value & ('1 << POOL_ALIGN_W);
        REG_POOL_BASE_HI: cfg_d.pool_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_POOL_PAGES: cfg_d.pool_pages = value[POOL_PAGES_W-1:0];
        REG_TABLE_BASE_LO: cfg_d.table_base[ADDR_LO_W-1:0] = value & ('1 << TABLE_ALIGN_W);
        REG_TABLE_BASE_HI: cfg_d.table_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_TABLE_SLOTS: cfg_d.table_slots = value[TABLE_SLOTS_W-1:0];
        REG_SOFTMAX_SCALE: cfg_d.softmax_scale = value;
        REG_QUANTUM: cfg_d.quantum = value[QUANTUM_W-1:0];
        REG_DBG_PAGE: begin
          dbg_page_d  = value[PAGE_W-1:0];
          dbg_count_d = '0;
          dbg_owner_d = '0;
          dbg_done_d  = 1'b0;
          dbg_state_d = DBG_REQ;
        end
        REG_SQ_BASE_LO: tenant_d[t].sq_base[ADDR_LO_W-1:0] = value & ('1 << SQ_ALIGN_W);
        REG_SQ_BASE_HI: tenant_d[t].sq_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        // Restart the index only on a new size, as the front end sees no rewrite
        REG_SQ_SIZE: begin
          tenant_d[t].sq_size = value[RING_SIZE_W-1:0];
          if (value[RING_SIZE_W-1:0] != op_sq_size_q) begin
            tenant_d[t].sq_tail = '0;
          end
        end
        REG_CQ_BASE_LO: tenant_d[t].cq_base[ADDR_LO_W-1:0] = value & ('1 << CQ_ALIGN_W);
        REG_CQ_BASE_HI: tenant_d[t].cq_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_CQ_SIZE: begin
          tenant_d[t].cq_size = value[RING_SIZE_W-1:0];
          if (value[RING_SIZE_W-1:0] != op_cq_size_q) begin
            tenant_d[t].cq_head = '0;
          end
        end
        REG_MSI_ADDR_LO: tenant_d[t].msi_addr[ADDR_LO_W-1:0] = value & ('1 << MSI_ALIGN_W);
        REG_MSI_ADDR_HI: tenant_d[t].msi_addr[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_MSI_DATA: tenant_d[t].msi_data = value;
        REG_WEIGHT: tenant_d[t].weight = value[WEIGHT_W-1:0];
        REG_RESERVE: begin
          tenant_d[t].reserve = value[POOL_PAGES_W-1:0];
          reserve_sum_d = reserve_next_q;
        end
        REG_LIMIT: tenant_d[t].limit = value[POOL_PAGES_W-1:0];
        REG_SAVE_BASE_LO: tenant_d[t].save_base[ADDR_LO_W-1:0] = value & ('1 << SAVE_ALIGN_W);
        REG_SAVE_BASE_HI: tenant_d[t].save_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_WIN_BASE_LO: tenant_d[t].win_base[ADDR_LO_W-1:0] = value;
        REG_WIN_BASE_HI: tenant_d[t].win_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_WIN_SIZE_LO: tenant_d[t].win_size[ADDR_LO_W-1:0] = value;
        REG_WIN_SIZE_HI: tenant_d[t].win_size[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_RING_CTRL: begin
          tenant_d[t].ring_enable = value[RING_CTRL_ENABLE];
          clear_halt_d[t] = value[RING_CTRL_CLEAR_HALT];
        end
        REG_DB_SQ_TAIL: begin
          tenant_d[t].sq_tail = value[RING_IDX_W-1:0];
          sq_doorbell_d[t] = 1'b1;
        end
        REG_DB_CQ_HEAD: begin
          tenant_d[t].cq_head = value[RING_IDX_W-1:0];
          cq_doorbell_d[t] = 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
      tenant_q <= {NUM_TENANTS{TENANT_RESET}};
      reserve_sum_q <= '0;
      sq_doorbell_q <= '0;
      cq_doorbell_q <= '0;
      clear_halt_q <= '0;
      dbg_state_q <= DBG_IDLE;
      dbg_page_q <= '0;
      dbg_count_q <= '0;
      dbg_owner_q <= '0;
      dbg_done_q <= 1'b0;
      bresp_q <= AXI_RESP_OKAY;
    end else begin
      cfg_q <= cfg_d;
      tenant_q <= tenant_d;
      reserve_sum_q <= reserve_sum_d;
      sq_doorbell_q <= sq_doorbell_d;
      cq_doorbell_q <= cq_doorbell_d;
      clear_halt_q <= clear_halt_d;
      dbg_state_q <= dbg_state_d;
      dbg_page_q <= dbg_page_d;
      dbg_count_q <= dbg_count_d;
      dbg_owner_q <= dbg_owner_d;
      dbg_done_q <= dbg_done_d;
      bresp_q <= bresp_d;
    end
  end

  // Count event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      counter_q <= '0;
      idle_q <= 1'b0;
    end else begin
      events_q <= events_i;
      idle_q   <= idle_i;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_q[i] <= counter_q[i] + word_t'(events_q[i]);
      end
    end
  end

  // Count array-busy cycles per tenant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      array_busy_q   <= 1'b0;
      array_cycles_q <= '0;
    end else begin
      array_busy_q <= busy_valid_i;
      if (array_busy_q) begin
        array_cycles_q[array_busy_tenant_q] <= array_cycles_q[array_busy_tenant_q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    array_busy_tenant_q <= busy_tenant_i;
  end

  // Step the read channel
  always_comb begin
    rd_state_d = rd_state_q;
    rvalid_d   = rvalid_q;

    unique case (rd_state_q)
      RD_ADDR: begin
        if (s_axil_arvalid_i && arready_q) begin
          rd_state_d = RD_LOOKUP;
        end
      end
      RD_LOOKUP: begin
        rd_state_d = RD_RESP;
        rvalid_d   = 1'b1;
      end
      RD_RESP: begin
        if (s_axil_rready_i) begin
          rd_state_d = RD_ADDR;
          rvalid_d   = 1'b0;
        end
      end
      default: rd_state_d = RD_ADDR;
    endcase

    arready_d = rd_state_d == RD_ADDR;
  end

  // Select the read word
  always_comb begin
    reg_sel_t sel;
    tenant_cfg_t tenant;
    ring_status_t ring_status;
    fault_seq_t fault_seq;
    logic hit;

    sel = decode(ar_addr_q);
    tenant = tenant_q[sel.tenant];
    ring_status = ring_status_i[sel.tenant];
    fault_seq = fault_seq_i[sel.tenant];
    hit = 1'b1;
    rdata_d = '0;

    case (sel.id)
      REG_ID: rdata_d = REGS_ID;
      REG_VERSION: rdata_d = REGS_VERSION;
      REG_CTRL: rdata_d[CTRL_ENABLE] = cfg_q.enable;
      REG_STATUS: rdata_d = word_t'(idle_q);
      REG_POOL_BASE_LO: rdata_d = cfg_q.pool_base[ADDR_LO_W-1:0];
      REG_POOL_BASE_HI: rdata_d = word_t'(cfg_q.pool_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_POOL_PAGES: rdata_d = word_t'(cfg_q.pool_pages);
      REG_TABLE_BASE_LO: rdata_d = cfg_q.table_base[ADDR_LO_W-1:0];
      REG_TABLE_BASE_HI: rdata_d = word_t'(cfg_q.table_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_TABLE_SLOTS: rdata_d = word_t'(cfg_q.table_slots);
      REG_SOFTMAX_SCALE: rdata_d = cfg_q.softmax_scale;
      REG_QUANTUM: rdata_d = word_t'(cfg_q.quantum);
      REG_FAULT_COUNT: rdata_d = counter_q[CNT_FAULT];
      REG_CMD_COUNT: rdata_d = counter_q[CNT_CMD];
      REG_ERROR_COUNT: rdata_d = counter_q[CNT_ERROR];
      REG_AXI_ERROR_COUNT: rdata_d = counter_q[CNT_AXI_ERROR];
      REG_SPILL_COUNT: rdata_d = counter_q[CNT_SPILL];
      REG_FILL_COUNT: rdata_d = counter_q[CNT_FILL];
      REG_DBG_PAGE: rdata_d = word_t'(dbg_page_q);
      REG_DBG_PAGE_INFO: begin
        rdata_d[COUNT_W-1:0] = dbg_count_q;
        rdata_d[DBG_OWNER_LSB+:TENANT_W] = dbg_owner_q;
        rdata_d[FLAG_BIT] = dbg_done_q;
      end
      REG_SQ_BASE_LO: rdata_d = tenant.sq_base[ADDR_LO_W-1:0];
      REG_SQ_BASE_HI: rdata_d = word_t'(tenant.sq_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_SQ_SIZE: rdata_d = word_t'(tenant.sq_size);
      REG_SQ_HEAD: rdata_d = word_t'(sq_head_i[sel.tenant]);
      REG_SQ_TAIL, REG_DB_SQ_TAIL: rdata_d = word_t'(tenant.sq_tail);
      REG_CQ_BASE_LO: rdata_d = tenant.cq_base[ADDR_LO_W-1:0];
      REG_CQ_BASE_HI: rdata_d = word_t'(tenant.cq_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_CQ_SIZE: rdata_d = word_t'(tenant.cq_size);
      REG_CQ_HEAD, REG_DB_CQ_HEAD: rdata_d = word_t'(tenant.cq_head);
      REG_CQ_TAIL: rdata_d = word_t'(cq_tail_i[sel.tenant]);
      REG_MSI_ADDR_LO: rdata_d = tenant.msi_addr[ADDR_LO_W-1:0];
      REG_MSI_ADDR_HI: rdata_d = word_t'(tenant.msi_addr[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_MSI_DATA: rdata_d = tenant.msi_data;
      REG_WEIGHT: rdata_d = word_t'(tenant.weight);
      REG_RESERVE: rdata_d = word_t'(tenant.reserve);
      REG_LIMIT: rdata_d = word_t'(tenant.limit);
      REG_USED: rdata_d = word_t'(used_i[sel.tenant]);
      REG_SAVE_BASE_LO: rdata_d = tenant.save_base[ADDR_LO_W-1:0];
      REG_SAVE_BASE_HI: rdata_d = word_t'(tenant.save_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_WIN_BASE_LO: rdata_d = tenant.win_base[ADDR_LO_W-1:0];
      REG_WIN_BASE_HI: rdata_d = word_t'(tenant.win_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_WIN_SIZE_LO: rdata_d = tenant.win_size[ADDR_LO_W-1:0];
      REG_WIN_SIZE_HI: rdata_d = word_t'(tenant.win_size[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_RING_CTRL: rdata_d[RING_CTRL_ENABLE] = tenant.ring_enable;
      REG_RING_STATUS: rdata_d = word_t'(ring_status);
      REG_FAULT_SEQ: begin
        rdata_d[SEQ_W-1:0] = fault_seq.seq;
        rdata_d[FLAG_BIT]  = fault_seq.valid;
      end
      REG_ARRAY_CYCLES: rdata_d = array_cycles_q[sel.tenant];
      default: hit = 1'b0;
    endcase

    // Hide the global and tenant blocks from unprivileged reads
    if (!ar_privileged_q && !ar_addr_q[DOORBELL_BIT]) begin
      rdata_d = '0;
      hit = 1'b0;
    end

    rresp_d = hit ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_ADDR;
      arready_q <= 1'b0;
      rvalid_q <= 1'b0;
      rresp_q <= AXI_RESP_OKAY;
    end else begin
      rd_state_q <= rd_state_d;
      arready_q  <= arready_d;
      rvalid_q   <= rvalid_d;
      if (rd_state_q == RD_LOOKUP) begin
        rresp_q <= rresp_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_arvalid_i && arready_q) begin
      ar_addr_q <= s_axil_araddr_i;
      ar_privileged_q <= s_axil_arprot_i[PROT_PRIVILEGED];
    end
    if (rd_state_q == RD_LOOKUP) begin
      rdata_q <= rdata_d;
    end
  end

  // Outputs
  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_arready_o = arready_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;
  assign cfg_o = cfg_q;
  assign tenant_cfg_o = tenant_q;
  assign sq_doorbell_o = sq_doorbell_q;
  assign cq_doorbell_o = cq_doorbell_q;
  assign clear_halt_o = clear_halt_q;
  assign dbg_req_valid_o = dbg_state_q == DBG_REQ;
  assign dbg_page_o = dbg_page_q;

  // Secure and instruction bits of the protection, and unused response fields
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i[2:1], s_axil_arprot_i[2:1], aw_addr_q[1:0], dbg_rsp_i};

  // Handshakes
  `YR_ASSERT_STABLE(aw_stable_a, s_axil_awvalid_i, s_axil_awready_o, {s_axil_awaddr_i,
                                                                      s_axil_awprot_i})
  `YR_ASSERT_STABLE(w_stable_a, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i})
  `YR_ASSERT_STABLE(ar_stable_a, s_axil_arvalid_i, s_axil_arready_o, {s_axil_araddr_i,
                                                                      s_axil_arprot_i})
  `YR_ASSERT_STABLE(b_stable_a, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `YR_ASSERT_STABLE(r_stable_a, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `YR_ASSERT_STABLE(dbg_req_stable_a, dbg_req_valid_o, dbg_req_ready_i, dbg_page_o)
  `YR_ASSERT_KNOWN(valid_known_a, {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o,
                                   s_axil_arready_o, s_axil_rvalid_o, dbg_req_valid_o})
  `YR_ASSERT_NEVER(b_early_a, s_axil_bvalid_o && wr_state_q != WR_RESP)
  `YR_ASSERT_NEVER(r_early_a, s_axil_rvalid_o && rd_state_q != RD_RESP)
  `YR_ASSERT_NEVER(aw_ready_full_a, s_axil_awready_o && aw_full_q)
  `YR_ASSERT_NEVER(w_ready_full_a, s_axil_wready_o && w_full_q)
  `YR_ASSERT_KNOWN(array_busy_known_a, busy_valid_i)
  `YR_ASSERT(array_busy_tenant_known_a, busy_valid_i |-> !$isunknown(busy_tenant_i))
  `YR_ASSERT_NEVER(dbg_rsp_unexpected_a, dbg_rsp_valid_i && dbg_state_q != DBG_WAIT)
  `YR_ASSERT(dbg_rsp_page_a, dbg_rsp_valid_i |-> dbg_rsp_i.page == dbg_page_q)

  // Register invariants
  `YR_ASSERT(quantum_legal_a, cfg_q.quantum != '0)
  `YR_ASSERT(pool_pages_legal_a,
             cfg_q.pool_pages != '0 && word_t'(cfg_q.pool_pages) <= MAX_POOL_PAGES)
  `YR_ASSERT(reserve_sum_fits_a, RESERVE_SUM_W'(cfg_q.pool_pages) >= reserve_sum_q)

  for (genvar g = 0; g < NUM_TENANTS; g++) begin : g_tenant_checks
    `YR_ASSERT(weight_legal_a, tenant_q[g].weight != '0)
    `YR_ASSERT(reserve_limit_a, tenant_q[g].reserve <= tenant_q[g].limit)
    `YR_ASSERT(sq_tail_legal_a,
               RING_SIZE_W'(tenant_q[g].sq_tail) < tenant_q[g].sq_size ||
                                (tenant_q[g].sq_size == '0 && tenant_q[g].sq_tail == '0))
    `YR_ASSERT(cq_head_legal_a,
               RING_SIZE_W'(tenant_q[g].cq_head) < tenant_q[g].cq_size ||
                                (tenant_q[g].cq_size == '0 && tenant_q[g].cq_head == '0))
    `YR_ASSERT(enable_sizes_a,
               tenant_q[g].ring_enable |-> tenant_q[g].sq_size != '0 && tenant_q[g].cq_size != '0)
  end

`ifndef SYNTHESIS
  // Check the running reserve sum
  logic [RESERVE_SUM_W-1:0] reserve_total;

  always_comb begin
    reserve_total = '0;
    for (int i = 0; i < NUM_TENANTS; i++) begin
      reserve_total += RESERVE_SUM_W'(tenant_q[i].reserve);
    end
  end

  `YR_ASSERT(reserve_sum_a, reserve_sum_q == reserve_total)
`endif

  // Channel order
  `YR_COVER(aw_before_w_c, aw_full_q && !w_full_q && s_axil_wvalid_i && s_axil_wready_o)
  `YR_COVER(w_before_aw_c, w_full_q && !aw_full_q && s_axil_awvalid_i && s_axil_awready_o)
  `YR_COVER(aw_with_w_c, s_axil_awvalid_i && s_axil_awready_o && s_axil_wvalid_i && s_axil_wready_o)
  `YR_COVER(b_stall_c, s_axil_bvalid_o && !s_axil_bready_i)
  `YR_COVER(r_stall_c, s_axil_rvalid_o && !s_axil_rready_i)

endmodule
