// Register block read channel and counters

`include "yr_assert.svh"

module yr_regs_read
  import yr_pkg::*;
  import yr_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite read channels
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Settings and the last page count read
    input regs_cfg_t                     cfg_i,
    input tenant_cfg_t [NUM_TENANTS-1:0] tenant_cfg_i,
    input page_t                         dbg_page_i,
    input count_t                        dbg_count_i,
    input tenant_t                       dbg_owner_i,
    input logic                          dbg_done_i,

    // Status and events
    input ring_idx_t    [NUM_TENANTS-1:0] sq_head_i,
    input ring_idx_t    [NUM_TENANTS-1:0] cq_tail_i,
    input page_count_t  [NUM_TENANTS-1:0] used_i,
    input ring_status_t [NUM_TENANTS-1:0] ring_status_i,
    input fault_seq_t   [NUM_TENANTS-1:0] fault_seq_i,
    input logic                           idle_i,
    input reg_events_t                    events_i,
    input logic                           busy_valid_i,
    input tenant_t                        busy_tenant_i
);

  typedef enum logic [1:0] {
    RD_ADDR,
    RD_LOOKUP,
    RD_RESP
  } rd_state_e;

  reg_events_t events_q;
  word_t [NUM_COUNTERS-1:0] increment;
  word_t [NUM_COUNTERS-1:0] counter_q;
  logic array_busy_q;
  tenant_t array_busy_tenant_q;
  word_t [NUM_TENANTS-1:0] array_cycles_q;
  logic idle_q;

  // Read channel state
  rd_state_e rd_state_q, rd_state_d;
  logic arready_q, arready_d;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic ar_privileged_q;
  logic rvalid_q, rvalid_d;
  word_t rdata_q, rdata_d;
  logic [1:0] rresp_q, rresp_d;

  // Count every event of a cycle, several faults or failed bursts at once
  assign increment[CNT_FAULT] = word_t'(events_q.fault);
  assign increment[CNT_CMD] = word_t'(events_q.cpl_written);
  assign increment[CNT_ERROR] = word_t'(events_q.cpl_error);
  assign increment[CNT_AXI_ERROR] = word_t'(events_q.axi_error);
  assign increment[CNT_SPILL] = word_t'(events_q.spill);
  assign increment[CNT_FILL] = word_t'(events_q.fill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      counter_q <= '0;
      idle_q <= 1'b0;
    end else begin
      events_q <= events_i;
      idle_q   <= idle_i;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_q[i] <= counter_q[i] + increment[i];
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
    tenant = tenant_cfg_i[sel.tenant];
    ring_status = ring_status_i[sel.tenant];
    fault_seq = fault_seq_i[sel.tenant];
    hit = 1'b1;
    rdata_d = '0;

    case (sel.id)
      REG_ID: rdata_d = REGS_ID;
      REG_VERSION: rdata_d = REGS_VERSION;
      REG_CTRL: rdata_d[CTRL_ENABLE] = cfg_i.enable;
      REG_STATUS: rdata_d = word_t'(idle_q);
      REG_POOL_BASE_LO: rdata_d = cfg_i.pool_base[ADDR_LO_W-1:0];
      REG_POOL_BASE_HI: rdata_d = word_t'(cfg_i.pool_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_POOL_PAGES: rdata_d = word_t'(cfg_i.pool_pages);
      REG_TABLE_BASE_LO: rdata_d = cfg_i.table_base[ADDR_LO_W-1:0];
      REG_TABLE_BASE_HI: rdata_d = word_t'(cfg_i.table_base[AXI_ADDR_W-1:ADDR_LO_W]);
      REG_TABLE_SLOTS: rdata_d = word_t'(cfg_i.table_slots);
      REG_SOFTMAX_SCALE: rdata_d = cfg_i.softmax_scale;
      REG_QUANTUM: rdata_d = word_t'(cfg_i.quantum);
      REG_STINT: rdata_d = word_t'(cfg_i.stint);
      REG_ATTR_OPERAND: rdata_d = word_of_attr(cfg_i.attr.kind[ACCESS_OPERAND]);
      REG_ATTR_TABLE: rdata_d = word_of_attr(cfg_i.attr.kind[ACCESS_TABLE]);
      REG_ATTR_SAVE: rdata_d = word_of_attr(cfg_i.attr.kind[ACCESS_SAVE]);
      REG_ATTR_RING: rdata_d = word_of_attr(cfg_i.attr.kind[ACCESS_RING]);
      REG_ATTR_CPL: rdata_d = word_of_attr(cfg_i.attr.kind[ACCESS_CPL]);
      REG_ATTR_URGENT: rdata_d = word_t'(cfg_i.attr.urgent_qos) << ATTR_QOS_LSB;
      REG_FAULT_COUNT: rdata_d = counter_q[CNT_FAULT];
      REG_CMD_COUNT: rdata_d = counter_q[CNT_CMD];
      REG_ERROR_COUNT: rdata_d = counter_q[CNT_ERROR];
      REG_AXI_ERROR_COUNT: rdata_d = counter_q[CNT_AXI_ERROR];
      REG_SPILL_COUNT: rdata_d = counter_q[CNT_SPILL];
      REG_FILL_COUNT: rdata_d = counter_q[CNT_FILL];
      REG_DBG_PAGE: rdata_d = word_t'(dbg_page_i);
      REG_DBG_PAGE_INFO: begin
        rdata_d[COUNT_W-1:0] = dbg_count_i;
        rdata_d[DBG_OWNER_LSB+:TENANT_W] = dbg_owner_i;
        rdata_d[FLAG_BIT] = dbg_done_i;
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
  assign s_axil_arready_o = arready_q;
  assign s_axil_rvalid_o  = rvalid_q;
  assign s_axil_rdata_o   = rdata_q;
  assign s_axil_rresp_o   = rresp_q;

  // Non-secure and instruction bits of the protection
  logic unused_inputs;
  assign unused_inputs = ^s_axil_arprot_i[2:1];

  `YR_ASSERT_NEVER(r_early_a, s_axil_rvalid_o && rd_state_q != RD_RESP)
  `YR_ASSERT_KNOWN(array_busy_known_a, busy_valid_i)
  `YR_ASSERT(array_busy_tenant_known_a, busy_valid_i |-> !$isunknown(busy_tenant_i))
  `YR_COVER(r_stall_c, s_axil_rvalid_o && !s_axil_rready_i)

endmodule
