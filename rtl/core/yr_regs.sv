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

    // Page allocator hold and restart
    output logic alloc_hold_o,
    input  logic alloc_held_i,
    output logic pool_restart_o,

    // Page count read for DBG_PAGE
    output logic       dbg_req_valid_o,
    output page_t      dbg_page_o,
    input  logic       dbg_req_ready_i,
    input  logic       dbg_rsp_valid_i,
    input  count_rsp_t dbg_rsp_i
);

  count_t  dbg_count;
  tenant_t dbg_owner;
  logic    dbg_done;

  // Write channels, settings and doorbells
  yr_regs_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .cfg_o           (cfg_o),
      .tenant_cfg_o    (tenant_cfg_o),
      .sq_doorbell_o   (sq_doorbell_o),
      .cq_doorbell_o   (cq_doorbell_o),
      .clear_halt_o    (clear_halt_o),
      .used_i          (used_i),
      .alloc_hold_o    (alloc_hold_o),
      .alloc_held_i    (alloc_held_i),
      .pool_restart_o  (pool_restart_o),
      .dbg_req_valid_o (dbg_req_valid_o),
      .dbg_page_o      (dbg_page_o),
      .dbg_req_ready_i (dbg_req_ready_i),
      .dbg_rsp_valid_i (dbg_rsp_valid_i),
      .dbg_rsp_i       (dbg_rsp_i),
      .dbg_count_o     (dbg_count),
      .dbg_owner_o     (dbg_owner),
      .dbg_done_o      (dbg_done)
  );

  // Read channels and counters
  yr_regs_read u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .cfg_i           (cfg_o),
      .tenant_cfg_i    (tenant_cfg_o),
      .dbg_page_i      (dbg_page_o),
      .dbg_count_i     (dbg_count),
      .dbg_owner_i     (dbg_owner),
      .dbg_done_i      (dbg_done),
      .sq_head_i       (sq_head_i),
      .cq_tail_i       (cq_tail_i),
      .used_i          (used_i),
      .ring_status_i   (ring_status_i),
      .fault_seq_i     (fault_seq_i),
      .idle_i          (idle_i),
      .events_i        (events_i),
      .busy_valid_i    (busy_valid_i),
      .busy_tenant_i   (busy_tenant_i)
  );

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
                                   s_axil_arready_o, s_axil_rvalid_o, dbg_req_valid_o,
                                   alloc_hold_o, pool_restart_o})

endmodule
