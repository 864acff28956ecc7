// Register block write channel and settings

`include "yr_assert.svh"

module yr_regs_write
  import yr_pkg::*;
  import yr_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite write channels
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

    // Settings and pulses
    output regs_cfg_t                     cfg_o,
    output tenant_cfg_t [NUM_TENANTS-1:0] tenant_cfg_o,
    output logic        [NUM_TENANTS-1:0] sq_doorbell_o,
    output logic        [NUM_TENANTS-1:0] cq_doorbell_o,
    output logic        [NUM_TENANTS-1:0] clear_halt_o,

    // Page charges, the allocator's hold for a POOL_PAGES or RESERVE check, and its restart
    input  page_count_t [NUM_TENANTS-1:0] used_i,
    output logic                          alloc_hold_o,
    input  logic                          alloc_held_i,
    output logic                          pool_restart_o,

    // Page count read for DBG_PAGE, and its result for the read channel
    output logic       dbg_req_valid_o,
    output page_t      dbg_page_o,
    input  logic       dbg_req_ready_i,
    input  logic       dbg_rsp_valid_i,
    input  count_rsp_t dbg_rsp_i,
    output count_t     dbg_count_o,
    output tenant_t    dbg_owner_o,
    output logic       dbg_done_o
);

  typedef enum logic [2:0] {
    WR_COLLECT,
    WR_DECODE,
    WR_CHECK,
    WR_HOLD,
    WR_CLAIM,
    WR_COMMIT,
    WR_RESP
  } wr_state_e;

  localparam int unsigned ClaimStages = 3;
  localparam int unsigned ClaimGroups = 4;
  localparam int unsigned GroupSize = NUM_TENANTS / ClaimGroups;
  localparam int unsigned GroupW = POOL_PAGES_W + $clog2(GroupSize);

  typedef enum logic [1:0] {
    DBG_IDLE,
    DBG_REQ,
    DBG_WAIT
  } dbg_state_e;

  regs_cfg_t cfg_q, cfg_d;
  tenant_cfg_t [NUM_TENANTS-1:0] tenant_q, tenant_d;
  logic [RESERVE_SUM_W-1:0] reserve_sum_q, reserve_sum_d;

  logic [NUM_TENANTS-1:0] sq_doorbell_q, sq_doorbell_d;
  logic [NUM_TENANTS-1:0] cq_doorbell_q, cq_doorbell_d;
  logic [NUM_TENANTS-1:0] clear_halt_q, clear_halt_d;
  logic pool_restart_q, pool_restart_d;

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

  // Charge check of POOL_PAGES and RESERVE
  logic hold_q, hold_d;
  logic claim_start;
  logic [ClaimStages-1:0] claim_stage_q;
  page_count_t [NUM_TENANTS-1:0] claim_q;
  logic [ClaimGroups-1:0][GroupW-1:0] claim_group_q;
  logic [RESERVE_SUM_W-1:0] claim_total_q;
  logic charged_q;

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
      // Check a POOL_PAGES or RESERVE write that meets its other rules against the charges
      WR_CHECK: begin
        wr_state_d = WR_COMMIT;
        if ((wr_sel_q.id == REG_POOL_PAGES || wr_sel_q.id == REG_RESERVE) && wr_legal_d) begin
          wr_state_d = WR_HOLD;
        end
      end
      WR_HOLD: begin
        if (claim_start) begin
          wr_state_d = WR_CLAIM;
        end
      end
      WR_CLAIM: begin
        if (claim_stage_q[ClaimStages-1]) begin
          wr_state_d = WR_COMMIT;
        end
      end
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

  // Hold the allocator's reservations from the check until the cycle after the new value first
  // appears on the settings, so that no grant is decided against the old value after the check
  assign hold_d = (wr_state_d == WR_HOLD) || (wr_state_d == WR_CLAIM) ||
      (hold_q && (wr_state_q == WR_CLAIM || wr_state_q == WR_COMMIT));
  assign claim_start = (wr_state_q == WR_HOLD) && hold_q && alloc_held_i;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      claim_stage_q <= '0;
    end else begin
      hold_q        <= hold_d;
      claim_stage_q <= {claim_stage_q[ClaimStages-2:0], claim_start};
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

  // Fetch the addressed tenant's operands. The running sum of the reserves checks
  // POOL_PAGES and RESERVE against each other without adding all sixteen.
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
      REG_SOFTMAX_SCALE: wr_legal_d = value[SCALE_EXP_LSB+:SCALE_EXP_W] != '1;
      REG_QUANTUM: wr_legal_d = value[AXIL_DATA_W-1:QUANTUM_W] == '0 && value != '0;
      REG_STINT: wr_legal_d = value[AXIL_DATA_W-1:STINT_W] == '0;
      REG_ATTR_OPERAND, REG_ATTR_TABLE, REG_ATTR_SAVE, REG_ATTR_RING, REG_ATTR_CPL: begin
        wr_legal_d = (value & ~ATTR_MASK) == '0;
      end
      REG_ATTR_URGENT: wr_legal_d = (value & ~ATTR_URGENT_MASK) == '0;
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

  // Sum max(USED, RESERVE) over the tenants with the new reserve in place, from charges that
  // can only fall while the allocator is held
  always_ff @(posedge clk_i) begin
    if (claim_start) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        page_count_t kept;
        kept = (tenant_t'(t) == quota_tenant) ? w_data_q[POOL_PAGES_W-1:0] : tenant_q[t].reserve;
        claim_q[t] <= (used_i[t] > kept) ? used_i[t] : kept;
      end
      charged_q <= used_i != '0;
    end
    if (claim_stage_q[0]) begin
      for (int g = 0; g < ClaimGroups; g++) begin
        logic [GroupW-1:0] sum;
        sum = '0;
        for (int k = 0; k < GroupSize; k++) begin
          sum = sum + GroupW'(claim_q[g*GroupSize+k]);
        end
        claim_group_q[g] <= sum;
      end
    end
    if (claim_stage_q[1]) begin
      logic [RESERVE_SUM_W-1:0] sum;
      sum = '0;
      for (int g = 0; g < ClaimGroups; g++) begin
        sum = sum + RESERVE_SUM_W'(claim_group_q[g]);
      end
      claim_total_q <= sum;
    end
  end

  // Refuse a reserve that the pool cannot hold beside the charges, and a smaller pool while any
  // page is charged
  always_ff @(posedge clk_i) begin
    if (wr_state_q == WR_CHECK) begin
      wr_legal_q <= wr_legal_d;
      reserve_next_q <= reserve_sum_q - RESERVE_SUM_W'(op_reserve_q) +
          RESERVE_SUM_W'(w_data_q[POOL_PAGES_W-1:0]);
    end else if (claim_stage_q[ClaimStages-1]) begin
      if (wr_sel_q.id == REG_RESERVE) begin
        wr_legal_q <= wr_legal_q && (claim_total_q <= RESERVE_SUM_W'(cfg_q.pool_pages));
      end else begin
        wr_legal_q <= wr_legal_q && (!charged_q || w_data_q >= word_t'(cfg_q.pool_pages));
      end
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
    pool_restart_d = 1'b0;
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
        // Restart the allocator on a pool written while no page is charged
        REG_POOL_PAGES: begin
          cfg_d.pool_pages = value[POOL_PAGES_W-1:0];
          pool_restart_d   = !charged_q;
        end
        REG_TABLE_BASE_LO: cfg_d.table_base[ADDR_LO_W-1:0] = value & ('1 << TABLE_ALIGN_W);
        REG_TABLE_BASE_HI: cfg_d.table_base[AXI_ADDR_W-1:ADDR_LO_W] = value[ADDR_HI_W-1:0];
        REG_TABLE_SLOTS: cfg_d.table_slots = value[TABLE_SLOTS_W-1:0];
        REG_SOFTMAX_SCALE: cfg_d.softmax_scale = value;
        REG_QUANTUM: cfg_d.quantum = value[QUANTUM_W-1:0];
        REG_STINT: cfg_d.stint = value[STINT_W-1:0];
        REG_ATTR_OPERAND: cfg_d.attr.kind[ACCESS_OPERAND] = attr_of_word(value);
        REG_ATTR_TABLE: cfg_d.attr.kind[ACCESS_TABLE] = attr_of_word(value);
        REG_ATTR_SAVE: cfg_d.attr.kind[ACCESS_SAVE] = attr_of_word(value);
        REG_ATTR_RING: cfg_d.attr.kind[ACCESS_RING] = attr_of_word(value);
        REG_ATTR_CPL: cfg_d.attr.kind[ACCESS_CPL] = attr_of_word(value);
        REG_ATTR_URGENT: cfg_d.attr.urgent_qos = value[ATTR_QOS_LSB+:AXI_QOS_W];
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
      pool_restart_q <= 1'b0;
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
      pool_restart_q <= pool_restart_d;
      dbg_state_q <= dbg_state_d;
      dbg_page_q <= dbg_page_d;
      dbg_count_q <= dbg_count_d;
      dbg_owner_q <= dbg_owner_d;
      dbg_done_q <= dbg_done_d;
      bresp_q <= bresp_d;
    end
  end

  // Outputs
  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign cfg_o = cfg_q;
  assign tenant_cfg_o = tenant_q;
  assign sq_doorbell_o = sq_doorbell_q;
  assign cq_doorbell_o = cq_doorbell_q;
  assign clear_halt_o = clear_halt_q;
  assign pool_restart_o = pool_restart_q;
  assign alloc_hold_o = hold_q;
  assign dbg_req_valid_o = dbg_state_q == DBG_REQ;
  assign dbg_page_o = dbg_page_q;
  assign dbg_count_o = dbg_count_q;
  assign dbg_owner_o = dbg_owner_q;
  assign dbg_done_o = dbg_done_q;

  // Non-secure and instruction bits of the protection, and unused response fields
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i[2:1], aw_addr_q[1:0], dbg_rsp_i};

  // Handshakes
  `YR_ASSERT_NEVER(b_early_a, s_axil_bvalid_o && wr_state_q != WR_RESP)
  `YR_ASSERT_NEVER(aw_ready_full_a, s_axil_awready_o && aw_full_q)
  `YR_ASSERT_NEVER(w_ready_full_a, s_axil_wready_o && w_full_q)
  `YR_ASSERT_NEVER(dbg_rsp_unexpected_a, dbg_rsp_valid_i && dbg_state_q != DBG_WAIT)
  `YR_ASSERT(dbg_rsp_page_a, dbg_rsp_valid_i |-> dbg_rsp_i.page == dbg_page_q)
  `YR_ASSERT_NEVER(claim_unheld_a, (wr_state_q == WR_CLAIM) && !hold_q)
  `YR_ASSERT(hold_through_commit_a,
             (wr_state_q == WR_COMMIT && hold_q) |=> hold_q && wr_state_q != WR_COMMIT)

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

endmodule
