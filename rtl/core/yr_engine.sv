// Yarram-SDA speculative-decoding attention engine

`include "yr_assert.svh"

module yr_engine
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [ AXI_WID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           3:0] m_axi_awqos_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [ AXI_WID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [ AXI_RID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           3:0] m_axi_arqos_o,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [ AXI_RID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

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
    output logic [            1:0] s_axil_rresp_o
);

  localparam int unsigned NUM_DONE = 4;
  localparam int unsigned DONE_FE = 0;
  localparam int unsigned DONE_KVW = 1;
  localparam int unsigned DONE_FORK = 2;
  localparam int unsigned DONE_SCHED = 3;
  localparam int unsigned UPD_FE = 0;
  localparam int unsigned UPD_FORK = 1;
  localparam int unsigned UPD_KVW = 2;
  localparam int unsigned UPD_SCHED = 3;
  localparam int unsigned BT_FETCH = 0;
  localparam int unsigned BT_KVW = 1;
  localparam int unsigned SINGLE_KVW = 0;
  localparam int unsigned SINGLE_FETCH = 1;
  localparam int unsigned DISPATCH_QUEUE = 4;

  // Reset synchronizer
  logic rst_n;

  yr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register block
  regs_cfg_t cfg;
  tenant_cfg_t [NUM_TENANTS-1:0] tenant_cfg;
  // Fetch follows the tail registers, so the doorbell pulses add nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_TENANTS-1:0] sq_doorbell;
  logic [NUM_TENANTS-1:0] cq_doorbell;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TENANTS-1:0] clear_halt;
  ring_idx_t [NUM_TENANTS-1:0] sq_head;
  ring_idx_t [NUM_TENANTS-1:0] cq_tail;
  page_count_t [NUM_TENANTS-1:0] used;
  logic [NUM_TENANTS-1:0][3:0] fe_ring_status;
  ring_status_t [NUM_TENANTS-1:0] ring_status;
  fault_seq_t [NUM_TENANTS-1:0] fault_seq_q;
  reg_events_t events;
  logic array_busy_valid;
  tenant_t array_busy_tenant;
  logic idle;
  logic dbg_req_valid;
  page_t dbg_page;
  logic dbg_req_ready;
  logic dbg_rsp_valid;
  count_rsp_t dbg_rsp;
  logic alloc_hold;
  logic alloc_held;
  logic pool_restart;

  yr_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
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
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .cfg_o           (cfg),
      .tenant_cfg_o    (tenant_cfg),
      .sq_doorbell_o   (sq_doorbell),
      .cq_doorbell_o   (cq_doorbell),
      .clear_halt_o    (clear_halt),
      .sq_head_i       (sq_head),
      .cq_tail_i       (cq_tail),
      .used_i          (used),
      .ring_status_i   (ring_status),
      .fault_seq_i     (fault_seq_q),
      .idle_i          (idle),
      .events_i        (events),
      .busy_valid_i    (array_busy_valid),
      .busy_tenant_i   (array_busy_tenant),
      .alloc_hold_o    (alloc_hold),
      .alloc_held_i    (alloc_held),
      .pool_restart_o  (pool_restart),
      .dbg_req_valid_o (dbg_req_valid),
      .dbg_page_o      (dbg_page),
      .dbg_req_ready_i (dbg_req_ready),
      .dbg_rsp_valid_i (dbg_rsp_valid),
      .dbg_rsp_i       (dbg_rsp)
  );

  // Ring settings in the units' terms
  logic [NUM_TENANTS-1:0] ring_enable;
  addr_t [NUM_TENANTS-1:0] sq_base;
  ring_idx_t [NUM_TENANTS-1:0] sq_mask;
  ring_idx_t [NUM_TENANTS-1:0] sq_tail;
  addr_t [NUM_TENANTS-1:0] cq_base;
  ring_idx_t [NUM_TENANTS-1:0] cq_mask;
  ring_idx_t [NUM_TENANTS-1:0] cq_head;
  addr_t [NUM_TENANTS-1:0] msi_addr;
  logic [NUM_TENANTS-1:0][31:0] msi_data;
  addr_t [NUM_TENANTS-1:0] win_base;
  logic [NUM_TENANTS-1:0][AXI_ADDR_W:0] win_size;
  page_count_t [NUM_TENANTS-1:0] reserve;
  page_count_t [NUM_TENANTS-1:0] limit;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight;
  addr_t [NUM_TENANTS-1:0] save_base;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ring_enable[t] = tenant_cfg[t].ring_enable;
      sq_base[t] = tenant_cfg[t].sq_base;
      sq_mask[t] = (tenant_cfg[t].sq_size == '0) ? '0 : ring_idx_t'(tenant_cfg[t].sq_size - 1'b1);
      sq_tail[t] = tenant_cfg[t].sq_tail;
      cq_base[t] = tenant_cfg[t].cq_base;
      cq_mask[t] = (tenant_cfg[t].cq_size == '0) ? '0 : ring_idx_t'(tenant_cfg[t].cq_size - 1'b1);
      cq_head[t] = tenant_cfg[t].cq_head;
      msi_addr[t] = tenant_cfg[t].msi_addr;
      msi_data[t] = tenant_cfg[t].msi_data;
      win_base[t] = tenant_cfg[t].win_base;
      win_size[t] = (AXI_ADDR_W + 1)'(tenant_cfg[t].win_size);
      reserve[t] = tenant_cfg[t].reserve;
      limit[t] = tenant_cfg[t].limit;
      weight[t] = tenant_cfg[t].weight;
      save_base[t] = tenant_cfg[t].save_base;
      ring_status[t] = ring_status_t'(fe_ring_status[t]);
    end
  end

  // Read clients
  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  rd_req_t [NUM_RD_CLIENTS-1:0] rd_req;
  // The stream entries of these vectors stay inside the KV fetch unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  rd_word_t rd_word;
  logic [NUM_RD_CLIENTS-1:0] rd_word_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_RD_CLIENTS-1:0] rd_word_ready;
  access_sel_t [NUM_RD_CLIENTS-1:0] rd_req_sel;
  access_sel_t sched_rd_sel;
  access_sel_t [NUM_WR_CLIENTS-1:0] wr_req_sel;

  // Write clients
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  wr_req_t wr_req[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  logic [NUM_WR_CLIENTS-1:0] wr_beat_valid;
  wr_beat_t wr_beat[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_beat_ready;
  logic [NUM_WR_CLIENTS-1:0] wr_rsp_valid;
  wr_rsp_t wr_rsp;

  // Name the access class of each client; the loader names its own
  always_comb begin
    rd_req_sel = '0;
    rd_req_sel[RD_STREAM] = '{kind: ACCESS_OPERAND, urgent: 1'b0};
    rd_req_sel[RD_SETUP] = sched_rd_sel;
    rd_req_sel[RD_DESC] = '{kind: ACCESS_RING, urgent: 1'b0};
    rd_req_sel[RD_CFILL] = '{kind: ACCESS_TABLE, urgent: 1'b0};
    rd_req_sel[RD_WALK] = '{kind: ACCESS_TABLE, urgent: 1'b1};
    rd_req_sel[RD_KVW] = '{kind: ACCESS_OPERAND, urgent: 1'b0};
    wr_req_sel = '0;
    wr_req_sel[WR_CPL] = '{kind: ACCESS_CPL, urgent: 1'b0};
    wr_req_sel[WR_SPILL] = '{kind: ACCESS_SAVE, urgent: 1'b0};
    wr_req_sel[WR_OUT] = '{kind: ACCESS_OPERAND, urgent: 1'b0};
    wr_req_sel[WR_WB] = '{kind: ACCESS_TABLE, urgent: 1'b0};
    wr_req_sel[WR_WALK] = '{kind: ACCESS_TABLE, urgent: 1'b0};
    wr_req_sel[WR_KVW] = '{kind: ACCESS_OPERAND, urgent: 1'b0};
  end

  // Command outcomes
  logic [NUM_DONE-1:0] done_valid;
  done_t [NUM_DONE-1:0] done;
  logic [NUM_DONE-1:0] done_ready;

  // Sequence table users
  logic [NUM_SEQS-1:0] seq_live;
  lock_e [NUM_SEQS-1:0] seq_lock;
  logic [NUM_SEQS-1:0] seq_fault;
  tenant_t [NUM_SEQS-1:0] seq_tenant;
  logic lookup_valid;
  seq_t lookup_seq;
  logic lookup_ready;
  logic lookup_rsp_valid;
  seq_entry_t lookup_rsp;
  logic [3:0] upd_valid;
  seq_upd_t [3:0] upd;
  logic [3:0] upd_ready;

  // Dispatch
  logic kvw_push_valid;
  dispatch_t kvw_push;
  logic kvw_push_ready;
  logic fork_push_valid;
  dispatch_t fork_push;
  logic fork_push_ready;
  logic kvw_cmd_valid;
  dispatch_t kvw_cmd;
  logic kvw_cmd_ready;
  logic fork_cmd_valid;
  dispatch_t fork_cmd;
  logic fork_cmd_ready;
  logic tree_cmd_valid;
  dispatch_t tree_cmd;
  logic tree_cmd_ready;
  logic slot_release_valid;
  slot_t slot_release;

  // Jobs
  logic [NUM_TENANTS-1:0] has_job;
  logic [NUM_TENANTS-1:0] job_live;
  seq_t [NUM_TENANTS-1:0] job_seq;
  logic [NUM_TENANTS-1:0] tree_pending;
  logic hold;
  logic retire_valid;
  // The allocator splices by tenant alone
  /* verilator lint_off UNUSEDSIGNAL */
  retire_t retire;
  /* verilator lint_on UNUSEDSIGNAL */
  logic retire_ready;

  // Completion unit
  logic cpl_retire_valid;
  tenant_t cpl_retire_tenant;
  logic [NUM_TENANTS-1:0] cpl_error;
  logic [NUM_TENANTS-1:0] msi_error;
  logic cpl_written;
  logic cpl_written_error;
  fault_count_t fe_faults;
  logic bt_touch_valid;
  bt_touch_t bt_touch;
  logic fe_busy;
  logic cpl_busy;
  logic table_busy;

  yr_ring_fe u_ring_fe (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .enable_i            (cfg.enable),
      .table_base_i        (cfg.table_base),
      .table_slots_i       (cfg.table_slots),
      .ring_enable_i       (ring_enable),
      .sq_base_i           (sq_base),
      .sq_mask_i           (sq_mask),
      .sq_tail_i           (sq_tail),
      .cq_mask_i           (cq_mask),
      .cq_head_i           (cq_head),
      .win_base_i          (win_base),
      .win_size_i          (win_size),
      .clear_halt_i        (clear_halt),
      .sq_head_o           (sq_head),
      .ring_status_o       (fe_ring_status),
      .fault_count_o       (fe_faults),
      .cq_tail_i           (cq_tail),
      .cpl_retire_valid_i  (cpl_retire_valid),
      .cpl_retire_tenant_i (cpl_retire_tenant),
      .cpl_error_i         (cpl_error),
      .msi_error_i         (msi_error),
      .desc_req_valid_o    (rd_req_valid[RD_DESC]),
      .desc_req_o          (rd_req[RD_DESC]),
      .desc_req_ready_i    (rd_req_ready[RD_DESC]),
      .desc_word_valid_i   (rd_word_valid[RD_DESC]),
      .desc_word_i         (rd_word),
      .desc_word_ready_o   (rd_word_ready[RD_DESC]),
      .seq_live_i          (seq_live),
      .seq_lock_i          (seq_lock),
      .seq_fault_i         (seq_fault),
      .seq_tenant_i        (seq_tenant),
      .lookup_valid_o      (lookup_valid),
      .lookup_seq_o        (lookup_seq),
      .lookup_ready_i      (lookup_ready),
      .lookup_rsp_valid_i  (lookup_rsp_valid),
      .lookup_rsp_i        (lookup_rsp),
      .upd_valid_o         (upd_valid[UPD_FE]),
      .upd_o               (upd[UPD_FE]),
      .upd_ready_i         (upd_ready[UPD_FE]),
      .bt_touch_valid_o    (bt_touch_valid),
      .bt_touch_o          (bt_touch),
      .has_job_i           (has_job),
      .tree_pending_o      (tree_pending),
      .kvw_valid_o         (kvw_push_valid),
      .kvw_o               (kvw_push),
      .kvw_ready_i         (kvw_push_ready),
      .fork_valid_o        (fork_push_valid),
      .fork_o              (fork_push),
      .fork_ready_i        (fork_push_ready),
      .tree_valid_o        (tree_cmd_valid),
      .tree_o              (tree_cmd),
      .tree_ready_i        (tree_cmd_ready),
      .done_valid_o        (done_valid[DONE_FE]),
      .done_o              (done[DONE_FE]),
      .done_ready_i        (done_ready[DONE_FE]),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_i      (slot_release),
      .busy_o              (fe_busy)
  );

  // Queue commands per unit so that one busy unit does not hold a ring's later commands
  yr_fifo #(
      .T    (dispatch_t),
      .DEPTH(DISPATCH_QUEUE)
  ) u_kvw_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(kvw_push_valid),
      .push_i      (kvw_push),
      .push_ready_o(kvw_push_ready),
      .pop_valid_o (kvw_cmd_valid),
      .pop_o       (kvw_cmd),
      .pop_ready_i (kvw_cmd_ready),
      .count_o     ()
  );

  yr_fifo #(
      .T    (dispatch_t),
      .DEPTH(DISPATCH_QUEUE)
  ) u_fork_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(fork_push_valid),
      .push_i      (fork_push),
      .push_ready_o(fork_push_ready),
      .pop_valid_o (fork_cmd_valid),
      .pop_o       (fork_cmd),
      .pop_ready_i (fork_cmd_ready),
      .count_o     ()
  );

  yr_cpl #(
      .NUM_SOURCES(NUM_DONE)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .done_valid_i   (done_valid),
      .done_i         (done),
      .done_ready_o   (done_ready),
      .cq_base_i      (cq_base),
      .cq_mask_i      (cq_mask),
      .msi_addr_i     (msi_addr),
      .msi_data_i     (msi_data),
      .cq_tail_o      (cq_tail),
      .retire_valid_o (cpl_retire_valid),
      .retire_tenant_o(cpl_retire_tenant),
      .cpl_error_o    (cpl_error),
      .msi_error_o    (msi_error),
      .written_o      (cpl_written),
      .written_error_o(cpl_written_error),
      .wr_req_valid_o (wr_req_valid[WR_CPL]),
      .wr_req_o       (wr_req[WR_CPL]),
      .wr_req_ready_i (wr_req_ready[WR_CPL]),
      .wr_beat_valid_o(wr_beat_valid[WR_CPL]),
      .wr_beat_o      (wr_beat[WR_CPL]),
      .wr_beat_ready_i(wr_beat_ready[WR_CPL]),
      .wr_rsp_valid_i (wr_rsp_valid[WR_CPL]),
      .wr_rsp_i       (wr_rsp),
      .busy_o         (cpl_busy)
  );

  // Sequence table and block-table cache
  logic [1:0] bt_req_valid;
  bt_req_t [1:0] bt_req;
  logic [1:0] bt_req_ready;
  logic [1:0] bt_rsp_valid;
  bt_rsp_t bt_rsp;
  logic [1:0] bt_rsp_ready;
  logic probe_valid;
  bt_probe_req_t probe;
  logic probe_ready;
  logic probe_rsp_valid;
  bt_probe_rsp_t probe_rsp;
  logic walk_active;
  seq_t walk_seq;
  seq_t wb_query_seq;
  logic wb_pending;
  logic table_fault;
  seq_t table_fault_seq;
  logic touch_fault;

  yr_seq_table #(
      .NUM_UPDATERS  (4),
      .NUM_BT_CLIENTS(2)
  ) u_seq_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .table_base_i      (cfg.table_base),
      .live_o            (seq_live),
      .lock_o            (seq_lock),
      .fault_o           (seq_fault),
      .tenant_o          (seq_tenant),
      .lookup_valid_i    (lookup_valid),
      .lookup_seq_i      (lookup_seq),
      .lookup_ready_o    (lookup_ready),
      .lookup_rsp_valid_o(lookup_rsp_valid),
      .lookup_rsp_o      (lookup_rsp),
      .upd_valid_i       (upd_valid),
      .upd_i             (upd),
      .upd_ready_o       (upd_ready),
      .fault_event_o     (table_fault),
      .fault_seq_o       (table_fault_seq),
      .touch_fault_o     (touch_fault),
      .bt_req_valid_i    (bt_req_valid),
      .bt_req_i          (bt_req),
      .bt_req_ready_o    (bt_req_ready),
      .bt_rsp_valid_o    (bt_rsp_valid),
      .bt_rsp_o          (bt_rsp),
      .bt_rsp_ready_i    (bt_rsp_ready),
      .bt_touch_valid_i  (bt_touch_valid),
      .bt_touch_i        (bt_touch),
      .probe_valid_i     (probe_valid),
      .probe_i           (probe),
      .probe_ready_o     (probe_ready),
      .probe_rsp_valid_o (probe_rsp_valid),
      .probe_rsp_o       (probe_rsp),
      .walk_active_i     (walk_active),
      .walk_seq_i        (walk_seq),
      .wb_query_seq_i    (wb_query_seq),
      .wb_pending_o      (wb_pending),
      .cache_busy_o      (table_busy),
      .fill_req_valid_o  (rd_req_valid[RD_CFILL]),
      .fill_req_o        (rd_req[RD_CFILL]),
      .fill_req_ready_i  (rd_req_ready[RD_CFILL]),
      .fill_word_valid_i (rd_word_valid[RD_CFILL]),
      .fill_word_i       (rd_word),
      .fill_word_ready_o (rd_word_ready[RD_CFILL]),
      .wb_req_valid_o    (wr_req_valid[WR_WB]),
      .wb_req_o          (wr_req[WR_WB]),
      .wb_req_ready_i    (wr_req_ready[WR_WB]),
      .wb_beat_valid_o   (wr_beat_valid[WR_WB]),
      .wb_beat_o         (wr_beat[WR_WB]),
      .wb_beat_ready_i   (wr_beat_ready[WR_WB]),
      .wb_rsp_valid_i    (wr_rsp_valid[WR_WB]),
      .wb_rsp_i          (wr_rsp)
  );

  // Record the last table fault per tenant
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fault_seq_q <= '0;
    end else if (table_fault) begin
      fault_seq_q[seq_tenant[table_fault_seq]] <= '{valid: 1'b1, seq: table_fault_seq};
    end
  end

  // Page allocator and its count lanes
  logic rsv_valid;
  reserve_req_t rsv_req;
  logic rsv_ready;
  logic rsv_rsp_valid;
  reserve_rsp_t rsv_rsp;
  logic rsv_rsp_ready;
  logic take_valid;
  alloc_req_t take_req;
  logic take_ready;
  logic take_rsp_valid;
  page_t take_rsp;
  logic take_rsp_ready;
  logic [NUM_COUNT_LANES-1:0] lane_valid;
  count_req_t [NUM_COUNT_LANES-1:0] lane_req;
  logic [NUM_COUNT_LANES-1:0] lane_ready;
  logic [NUM_COUNT_LANES-1:0] lane_rsp_valid;
  count_rsp_t [NUM_COUNT_LANES-1:0] lane_rsp;
  logic [NUM_COUNT_LANES-1:0] lane_rsp_ready;
  logic [NUM_COUNT_LANES-1:0] walk_cnt_valid;
  count_req_t [NUM_COUNT_LANES-1:0] walk_cnt_req;
  logic [NUM_COUNT_LANES-1:0] walk_cnt_ready;
  logic [NUM_COUNT_LANES-1:0] walk_cnt_rsp_valid;
  count_rsp_t [NUM_COUNT_LANES-1:0] walk_cnt_rsp;
  logic [NUM_COUNT_LANES-1:0] walk_cnt_rsp_ready;
  logic [1:0] single_cnt_valid;
  count_req_t [1:0] single_cnt_req;
  logic [1:0] single_cnt_ready;
  logic [1:0] single_cnt_rsp_valid;
  count_rsp_t [1:0] single_cnt_rsp;
  logic [1:0] single_cnt_rsp_ready;

  yr_page_alloc u_page_alloc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .pool_pages_i       (cfg.pool_pages),
      .restart_i          (pool_restart),
      .hold_i             (alloc_hold),
      .held_o             (alloc_held),
      .reserve_i          (reserve),
      .limit_i            (limit),
      .used_o             (used),
      .deferred_o         (),
      .free_pages_o       (),
      .job_live_i         (job_live),
      .retire_valid_i     (retire_valid),
      .retire_ready_o     (retire_ready),
      .retire_tenant_i    (retire.tenant),
      .reserve_valid_i    (rsv_valid),
      .reserve_ready_o    (rsv_ready),
      .reserve_req_i      (rsv_req),
      .reserve_rsp_valid_o(rsv_rsp_valid),
      .reserve_rsp_ready_i(rsv_rsp_ready),
      .reserve_rsp_o      (rsv_rsp),
      .take_valid_i       (take_valid),
      .take_ready_o       (take_ready),
      .take_req_i         (take_req),
      .take_rsp_valid_o   (take_rsp_valid),
      .take_rsp_ready_i   (take_rsp_ready),
      .take_rsp_o         (take_rsp),
      .count_valid_i      (lane_valid),
      .count_ready_o      (lane_ready),
      .count_req_i        (lane_req),
      .count_rsp_valid_o  (lane_rsp_valid),
      .count_rsp_ready_i  (lane_rsp_ready),
      .count_rsp_o        (lane_rsp),
      .debug_valid_i      (dbg_req_valid),
      .debug_ready_o      (dbg_req_ready),
      .debug_page_i       (dbg_page),
      .debug_rsp_valid_o  (dbg_rsp_valid),
      .debug_rsp_ready_i  (1'b1),
      .debug_rsp_o        (dbg_rsp)
  );

  yr_count_share #(
      .NUM_SINGLE(2)
  ) u_count_share (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .walk_valid_i      (walk_cnt_valid),
      .walk_req_i        (walk_cnt_req),
      .walk_ready_o      (walk_cnt_ready),
      .walk_rsp_valid_o  (walk_cnt_rsp_valid),
      .walk_rsp_o        (walk_cnt_rsp),
      .walk_rsp_ready_i  (walk_cnt_rsp_ready),
      .single_valid_i    (single_cnt_valid),
      .single_req_i      (single_cnt_req),
      .single_ready_o    (single_cnt_ready),
      .single_rsp_valid_o(single_cnt_rsp_valid),
      .single_rsp_o      (single_cnt_rsp),
      .single_rsp_ready_i(single_cnt_rsp_ready),
      .lane_valid_o      (lane_valid),
      .lane_req_o        (lane_req),
      .lane_ready_i      (lane_ready),
      .lane_rsp_valid_i  (lane_rsp_valid),
      .lane_rsp_i        (lane_rsp),
      .lane_rsp_ready_o  (lane_rsp_ready)
  );

  // Fork and free walks
  yr_fork_cow u_fork_cow (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .table_base_i        (cfg.table_base),
      .cmd_valid_i         (fork_cmd_valid),
      .cmd_i               (fork_cmd),
      .cmd_ready_o         (fork_cmd_ready),
      .job_live_i          (job_live),
      .job_seq_i           (job_seq),
      .upd_valid_o         (upd_valid[UPD_FORK]),
      .upd_o               (upd[UPD_FORK]),
      .upd_ready_i         (upd_ready[UPD_FORK]),
      .probe_valid_o       (probe_valid),
      .probe_o             (probe),
      .probe_ready_i       (probe_ready),
      .probe_rsp_valid_i   (probe_rsp_valid),
      .probe_rsp_i         (probe_rsp),
      .walk_active_o       (walk_active),
      .walk_seq_o          (walk_seq),
      .wb_query_seq_o      (wb_query_seq),
      .wb_pending_i        (wb_pending),
      .rd_req_valid_o      (rd_req_valid[RD_WALK]),
      .rd_req_o            (rd_req[RD_WALK]),
      .rd_req_ready_i      (rd_req_ready[RD_WALK]),
      .rd_word_valid_i     (rd_word_valid[RD_WALK]),
      .rd_word_i           (rd_word),
      .rd_word_ready_o     (rd_word_ready[RD_WALK]),
      .wr_req_valid_o      (wr_req_valid[WR_WALK]),
      .wr_req_o            (wr_req[WR_WALK]),
      .wr_req_ready_i      (wr_req_ready[WR_WALK]),
      .wr_beat_valid_o     (wr_beat_valid[WR_WALK]),
      .wr_beat_o           (wr_beat[WR_WALK]),
      .wr_beat_ready_i     (wr_beat_ready[WR_WALK]),
      .wr_rsp_valid_i      (wr_rsp_valid[WR_WALK]),
      .wr_rsp_i            (wr_rsp),
      .cnt_valid_o         (walk_cnt_valid),
      .cnt_req_o           (walk_cnt_req),
      .cnt_ready_i         (walk_cnt_ready),
      .cnt_rsp_valid_i     (walk_cnt_rsp_valid),
      .cnt_rsp_i           (walk_cnt_rsp),
      .cnt_rsp_ready_o     (walk_cnt_rsp_ready),
      .done_valid_o        (done_valid[DONE_FORK]),
      .done_o              (done[DONE_FORK]),
      .done_ready_i        (done_ready[DONE_FORK]),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_o      (slot_release)
  );

  // KV write and commit
  logic scratch_valid;
  scratch_req_t scratch;
  logic scratch_ready;
  logic scratch_release_valid;
  scratch_req_t scratch_release;
  logic scratch_release_ready;
  logic scratch_rsp_valid;
  scratch_rsp_t scratch_rsp;
  logic [NUM_TENANTS-1:0] scratch_abort;

  yr_kv_write u_kv_write (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .pool_base_i            (cfg.pool_base),
      .cmd_valid_i            (kvw_cmd_valid),
      .cmd_i                  (kvw_cmd),
      .cmd_ready_o            (kvw_cmd_ready),
      .scratch_valid_i        (scratch_valid),
      .scratch_i              (scratch),
      .scratch_ready_o        (scratch_ready),
      .scratch_release_valid_i(scratch_release_valid),
      .scratch_release_i      (scratch_release),
      .scratch_release_ready_o(scratch_release_ready),
      .scratch_rsp_valid_o    (scratch_rsp_valid),
      .scratch_rsp_o          (scratch_rsp),
      .scratch_abort_i        (scratch_abort),
      .upd_valid_o            (upd_valid[UPD_KVW]),
      .upd_o                  (upd[UPD_KVW]),
      .upd_ready_i            (upd_ready[UPD_KVW]),
      .bt_req_valid_o         (bt_req_valid[BT_KVW]),
      .bt_req_o               (bt_req[BT_KVW]),
      .bt_req_ready_i         (bt_req_ready[BT_KVW]),
      .bt_rsp_valid_i         (bt_rsp_valid[BT_KVW]),
      .bt_rsp_i               (bt_rsp),
      .bt_rsp_ready_o         (bt_rsp_ready[BT_KVW]),
      .rsv_valid_o            (rsv_valid),
      .rsv_req_o              (rsv_req),
      .rsv_ready_i            (rsv_ready),
      .rsv_rsp_valid_i        (rsv_rsp_valid),
      .rsv_rsp_i              (rsv_rsp),
      .rsv_rsp_ready_o        (rsv_rsp_ready),
      .take_valid_o           (take_valid),
      .take_req_o             (take_req),
      .take_ready_i           (take_ready),
      .take_rsp_valid_i       (take_rsp_valid),
      .take_rsp_i             (take_rsp),
      .take_rsp_ready_o       (take_rsp_ready),
      .cnt_valid_o            (single_cnt_valid[SINGLE_KVW]),
      .cnt_req_o              (single_cnt_req[SINGLE_KVW]),
      .cnt_ready_i            (single_cnt_ready[SINGLE_KVW]),
      .cnt_rsp_valid_i        (single_cnt_rsp_valid[SINGLE_KVW]),
      .cnt_rsp_i              (single_cnt_rsp[SINGLE_KVW]),
      .cnt_rsp_ready_o        (single_cnt_rsp_ready[SINGLE_KVW]),
      .rd_req_valid_o         (rd_req_valid[RD_KVW]),
      .rd_req_o               (rd_req[RD_KVW]),
      .rd_req_ready_i         (rd_req_ready[RD_KVW]),
      .rd_word_valid_i        (rd_word_valid[RD_KVW]),
      .rd_word_i              (rd_word),
      .rd_word_ready_o        (rd_word_ready[RD_KVW]),
      .wr_req_valid_o         (wr_req_valid[WR_KVW]),
      .wr_req_o               (wr_req[WR_KVW]),
      .wr_req_ready_i         (wr_req_ready[WR_KVW]),
      .wr_beat_valid_o        (wr_beat_valid[WR_KVW]),
      .wr_beat_o              (wr_beat[WR_KVW]),
      .wr_beat_ready_i        (wr_beat_ready[WR_KVW]),
      .wr_rsp_valid_i         (wr_rsp_valid[WR_KVW]),
      .wr_rsp_i               (wr_rsp),
      .done_valid_o           (done_valid[DONE_KVW]),
      .done_o                 (done[DONE_KVW]),
      .done_ready_i           (done_ready[DONE_KVW])
  );

  // Tree-mask generator
  logic tm_valid;
  logic [NODE_CNT_W-1:0] tm_nodes;
  logic [MAX_NODES-1:0][7:0] tm_parents;
  logic tm_ready;
  logic tm_node_valid;
  logic [NODE_W-1:0] tm_node;
  logic [MAX_NODES-1:0] tm_ancestors;
  logic tm_done_valid;
  status_e tm_done_status;
  logic tm_done_ready;

  yr_tree_mask u_tree_mask (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tree_valid_i (tm_valid),
      .nodes_i      (tm_nodes),
      .parents_i    (tm_parents),
      .tree_ready_o (tm_ready),
      .node_valid_o (tm_node_valid),
      .node_o       (tm_node),
      .ancestors_o  (tm_ancestors),
      .done_valid_o (tm_done_valid),
      .done_status_o(tm_done_status),
      .done_ready_i (tm_done_ready)
  );

  // Scheduler
  logic page_valid;
  page_req_t page;
  logic page_ready;
  logic page_fail_valid;
  page_fail_t page_fail;
  logic ticket_done_valid;
  stream_done_t ticket_done;
  logic fin_valid;
  fin_req_t fin;
  logic fin_ready;
  logic fin_done_valid;
  stream_done_t fin_done;
  logic q_wr_valid;
  q_wr_t q_wr;
  logic q_wr_ready;
  logic mask_wr_valid;
  mask_wr_t mask_wr;
  logic mask_wr_ready;
  logic stat_rd_valid;
  ctx_row_t stat_rd;
  logic stat_rd_ready;
  logic stat_rsp_valid;
  row_stat_t stat_rsp;
  logic stat_rsp_ready;
  logic stat_wr_valid;
  stat_wr_t stat_wr;
  logic stat_wr_ready;
  logic acc_rd_valid;
  ctx_row_t acc_rd;
  logic acc_rd_ready;
  logic acc_rsp_valid;
  logic [ACC_ROW_BITS-1:0] acc_rsp;
  logic acc_rsp_ready;
  logic acc_wr_valid;
  acc_wr_t acc_wr;
  logic acc_wr_ready;
  logic spill_event;
  logic fill_event;
  logic [NUM_CONTEXTS-1:0] ctx_loading;
  ctx_t release_ctx;
  logic [MAX_ROWS-1:0] release_stat;
  logic [MAX_ROWS-1:0] release_acc;

  yr_sched u_sched (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .quantum_i              (cfg.quantum),
      .stint_i                (cfg.stint),
      .weight_i               (weight),
      .save_base_i            (save_base),
      .cmd_valid_i            (tree_cmd_valid),
      .cmd_i                  (tree_cmd),
      .cmd_ready_o            (tree_cmd_ready),
      .has_job_o              (has_job),
      .job_live_o             (job_live),
      .job_seq_o              (job_seq),
      .tree_pending_i         (tree_pending),
      .hold_o                 (hold),
      .seq_lock_i             (seq_lock),
      .upd_valid_o            (upd_valid[UPD_SCHED]),
      .upd_o                  (upd[UPD_SCHED]),
      .upd_ready_i            (upd_ready[UPD_SCHED]),
      .rd_req_valid_o         (rd_req_valid[RD_SETUP]),
      .rd_req_o               (rd_req[RD_SETUP]),
      .rd_req_sel_o           (sched_rd_sel),
      .rd_req_ready_i         (rd_req_ready[RD_SETUP]),
      .rd_word_valid_i        (rd_word_valid[RD_SETUP]),
      .rd_word_i              (rd_word),
      .rd_word_ready_o        (rd_word_ready[RD_SETUP]),
      .tm_valid_o             (tm_valid),
      .tm_nodes_o             (tm_nodes),
      .tm_parents_o           (tm_parents),
      .tm_ready_i             (tm_ready),
      .tm_node_valid_i        (tm_node_valid),
      .tm_node_i              (tm_node),
      .tm_ancestors_i         (tm_ancestors),
      .tm_done_valid_i        (tm_done_valid),
      .tm_done_status_i       (tm_done_status),
      .tm_done_ready_o        (tm_done_ready),
      .scratch_valid_o        (scratch_valid),
      .scratch_o              (scratch),
      .scratch_ready_i        (scratch_ready),
      .scratch_release_valid_o(scratch_release_valid),
      .scratch_release_o      (scratch_release),
      .scratch_release_ready_i(scratch_release_ready),
      .scratch_rsp_valid_i    (scratch_rsp_valid),
      .scratch_rsp_i          (scratch_rsp),
      .scratch_abort_o        (scratch_abort),
      .page_valid_o           (page_valid),
      .page_o                 (page),
      .page_ready_i           (page_ready),
      .page_fail_valid_i      (page_fail_valid),
      .page_fail_i            (page_fail),
      .ticket_done_valid_i    (ticket_done_valid),
      .ticket_done_i          (ticket_done),
      .fin_valid_o            (fin_valid),
      .fin_o                  (fin),
      .fin_ready_i            (fin_ready),
      .fin_done_valid_i       (fin_done_valid),
      .fin_done_i             (fin_done),
      .q_wr_valid_o           (q_wr_valid),
      .q_wr_o                 (q_wr),
      .q_wr_ready_i           (q_wr_ready),
      .mask_wr_valid_o        (mask_wr_valid),
      .mask_wr_o              (mask_wr),
      .mask_wr_ready_i        (mask_wr_ready),
      .stat_rd_valid_o        (stat_rd_valid),
      .stat_rd_o              (stat_rd),
      .stat_rd_ready_i        (stat_rd_ready),
      .stat_rsp_valid_i       (stat_rsp_valid),
      .stat_rsp_i             (stat_rsp),
      .stat_rsp_ready_o       (stat_rsp_ready),
      .stat_wr_valid_o        (stat_wr_valid),
      .stat_wr_o              (stat_wr),
      .stat_wr_ready_i        (stat_wr_ready),
      .acc_rd_valid_o         (acc_rd_valid),
      .acc_rd_o               (acc_rd),
      .acc_rd_ready_i         (acc_rd_ready),
      .acc_rsp_valid_i        (acc_rsp_valid),
      .acc_rsp_i              (acc_rsp),
      .acc_rsp_ready_o        (acc_rsp_ready),
      .acc_wr_valid_o         (acc_wr_valid),
      .acc_wr_o               (acc_wr),
      .acc_wr_ready_i         (acc_wr_ready),
      .spill_req_valid_o      (wr_req_valid[WR_SPILL]),
      .spill_req_o            (wr_req[WR_SPILL]),
      .spill_req_ready_i      (wr_req_ready[WR_SPILL]),
      .spill_beat_valid_o     (wr_beat_valid[WR_SPILL]),
      .spill_beat_o           (wr_beat[WR_SPILL]),
      .spill_beat_ready_i     (wr_beat_ready[WR_SPILL]),
      .spill_rsp_valid_i      (wr_rsp_valid[WR_SPILL]),
      .spill_rsp_i            (wr_rsp),
      .retire_valid_o         (retire_valid),
      .retire_o               (retire),
      .retire_ready_i         (retire_ready),
      .done_valid_o           (done_valid[DONE_SCHED]),
      .done_o                 (done[DONE_SCHED]),
      .done_ready_i           (done_ready[DONE_SCHED]),
      .loading_o              (ctx_loading),
      .release_ctx_o          (release_ctx),
      .release_stat_o         (release_stat),
      .release_acc_o          (release_acc),
      .spill_event_o          (spill_event),
      .fill_event_o           (fill_event)
  );

  // KV fetch and the read path
  logic ticket_valid;
  ticket_t ticket;
  logic ticket_ready;
  logic stream_word_valid;
  rd_word_t stream_word;
  logic stream_word_is_v;
  logic stream_word_ready;

  yr_kv_fetch u_kv_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .pool_base_i      (cfg.pool_base),
      .attr_cfg_i       (cfg.attr),
      .page_valid_i     (page_valid),
      .page_i           (page),
      .page_ready_o     (page_ready),
      .page_fail_valid_o(page_fail_valid),
      .page_fail_o      (page_fail),
      .hold_i           (hold),
      .loading_i        (ctx_loading),
      .stream_tags_o    (),
      .ticket_valid_o   (ticket_valid),
      .ticket_o         (ticket),
      .ticket_ready_i   (ticket_ready),
      .word_valid_o     (stream_word_valid),
      .word_o           (stream_word),
      .word_is_v_o      (stream_word_is_v),
      .word_ready_i     (stream_word_ready),
      .bt_req_valid_o   (bt_req_valid[BT_FETCH]),
      .bt_req_o         (bt_req[BT_FETCH]),
      .bt_req_ready_i   (bt_req_ready[BT_FETCH]),
      .bt_rsp_valid_i   (bt_rsp_valid[BT_FETCH]),
      .bt_rsp_i         (bt_rsp),
      .bt_rsp_ready_o   (bt_rsp_ready[BT_FETCH]),
      .cnt_valid_o      (single_cnt_valid[SINGLE_FETCH]),
      .cnt_req_o        (single_cnt_req[SINGLE_FETCH]),
      .cnt_ready_i      (single_cnt_ready[SINGLE_FETCH]),
      .cnt_rsp_valid_i  (single_cnt_rsp_valid[SINGLE_FETCH]),
      .cnt_rsp_i        (single_cnt_rsp[SINGLE_FETCH]),
      .cnt_rsp_ready_o  (single_cnt_rsp_ready[SINGLE_FETCH]),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_i         (rd_req),
      .rd_req_sel_i     (rd_req_sel),
      .rd_req_ready_o   (rd_req_ready),
      .rd_word_o        (rd_word),
      .rd_word_valid_o  (rd_word_valid),
      .rd_word_ready_i  (rd_word_ready),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arqos_o    (m_axi_arqos_o),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i)
  );

  // The stream is not a client of the shared request ports
  assign rd_req_valid[RD_STREAM] = 1'b0;
  assign rd_req[RD_STREAM] = '0;
  assign rd_word_ready[RD_STREAM] = 1'b0;

  // Arrays
  logic v_word_valid;
  v_word_t v_word;
  logic v_release_valid;
  logic v_release_slot;
  logic fin_job_valid;
  fin_req_t fin_job;
  logic out_credit;
  logic score_valid;
  score_row_t score;
  logic prob_valid;
  prob_row_t prob;

  yr_qk_array u_qk_array (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .scale_i          (cfg.softmax_scale),
      .ticket_valid_i   (ticket_valid),
      .ticket_i         (ticket),
      .ticket_ready_o   (ticket_ready),
      .loading_i        (ctx_loading),
      .release_ctx_i    (release_ctx),
      .release_stat_i   (release_stat),
      .release_acc_i    (release_acc),
      .word_valid_i     (stream_word_valid),
      .word_i           (stream_word),
      .word_is_v_i      (stream_word_is_v),
      .word_ready_o     (stream_word_ready),
      .fin_valid_i      (fin_valid),
      .fin_i            (fin),
      .fin_ready_o      (fin_ready),
      .q_wr_valid_i     (q_wr_valid),
      .q_wr_i           (q_wr),
      .q_wr_ready_o     (q_wr_ready),
      .mask_wr_valid_i  (mask_wr_valid),
      .mask_wr_i        (mask_wr),
      .mask_wr_ready_o  (mask_wr_ready),
      .v_word_valid_o   (v_word_valid),
      .v_word_o         (v_word),
      .v_release_valid_i(v_release_valid),
      .v_release_slot_i (v_release_slot),
      .fin_job_valid_o  (fin_job_valid),
      .fin_job_o        (fin_job),
      .out_credit_i     (out_credit),
      .score_valid_o    (score_valid),
      .score_o          (score),
      .busy_valid_o     (array_busy_valid),
      .busy_tenant_o    (array_busy_tenant)
  );

  yr_softmax u_softmax (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .score_valid_i   (score_valid),
      .score_i         (score),
      .prob_valid_o    (prob_valid),
      .prob_o          (prob),
      .stat_rd_valid_i (stat_rd_valid),
      .stat_rd_i       (stat_rd),
      .stat_rd_ready_o (stat_rd_ready),
      .stat_rsp_valid_o(stat_rsp_valid),
      .stat_rsp_o      (stat_rsp),
      .stat_rsp_ready_i(stat_rsp_ready),
      .stat_wr_valid_i (stat_wr_valid),
      .stat_wr_i       (stat_wr),
      .stat_wr_ready_o (stat_wr_ready)
  );

  yr_pv_array u_pv_array (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .prob_valid_i       (prob_valid),
      .prob_i             (prob),
      .v_word_valid_i     (v_word_valid),
      .v_word_i           (v_word),
      .v_release_valid_o  (v_release_valid),
      .v_release_slot_o   (v_release_slot),
      .fin_job_valid_i    (fin_job_valid),
      .fin_job_i          (fin_job),
      .out_credit_o       (out_credit),
      .ticket_done_valid_o(ticket_done_valid),
      .ticket_done_o      (ticket_done),
      .fin_done_valid_o   (fin_done_valid),
      .fin_done_o         (fin_done),
      .out_req_valid_o    (wr_req_valid[WR_OUT]),
      .out_req_o          (wr_req[WR_OUT]),
      .out_req_ready_i    (wr_req_ready[WR_OUT]),
      .out_beat_valid_o   (wr_beat_valid[WR_OUT]),
      .out_beat_o         (wr_beat[WR_OUT]),
      .out_beat_ready_i   (wr_beat_ready[WR_OUT]),
      .out_rsp_valid_i    (wr_rsp_valid[WR_OUT]),
      .out_rsp_i          (wr_rsp),
      .acc_rd_valid_i     (acc_rd_valid),
      .acc_rd_i           (acc_rd),
      .acc_rd_ready_o     (acc_rd_ready),
      .acc_rsp_valid_o    (acc_rsp_valid),
      .acc_rsp_o          (acc_rsp),
      .acc_rsp_ready_i    (acc_rsp_ready),
      .acc_wr_valid_i     (acc_wr_valid),
      .acc_wr_i           (acc_wr),
      .acc_wr_ready_o     (acc_wr_ready)
  );

  // AXI write port
  yr_axi_wr u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_valid_i    (wr_req_valid),
      .req_i          (wr_req),
      .req_sel_i      (wr_req_sel),
      .req_ready_o    (wr_req_ready),
      .beat_valid_i   (wr_beat_valid),
      .beat_i         (wr_beat),
      .beat_ready_o   (wr_beat_ready),
      .rsp_valid_o    (wr_rsp_valid),
      .rsp_o          (wr_rsp),
      .attr_cfg_i     (cfg.attr),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // Count failed bursts on the manager port: a read burst once at its last beat, a write at its B
  logic [NUM_RD_TAGS-1:0] read_failed_q;
  logic read_burst_failed;
  logic write_burst_failed;

  assign read_burst_failed = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i &&
                             (read_failed_q[m_axi_rid_i] || m_axi_rresp_i != AXI_RESP_OKAY);
  assign write_burst_failed = m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i != AXI_RESP_OKAY;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_failed_q <= '0;
    end else if (m_axi_rvalid_i && m_axi_rready_o) begin
      if (m_axi_rlast_i) begin
        read_failed_q[m_axi_rid_i] <= 1'b0;
      end else if (m_axi_rresp_i != AXI_RESP_OKAY) begin
        read_failed_q[m_axi_rid_i] <= 1'b1;
      end
    end
  end

  // Pass every event of the cycle to the counters, which add them all at once
  always_comb begin
    events = '0;
    events.fill = fill_event;
    events.spill = spill_event;
    events.axi_error = AXI_ERROR_COUNT_W'(read_burst_failed) +
                       AXI_ERROR_COUNT_W'(write_burst_failed);
    events.cpl_error = cpl_written_error;
    events.cpl_written = cpl_written;
    events.fault = fe_faults + fault_count_t'(table_fault) + fault_count_t'(touch_fault);
  end

  // Show the engine idle when no command taken from a ring is unfinished and the table cache has
  // no read ahead or write-back out. Every term is a flop or an OR of flops, and the register block
  // registers the result.
  assign idle = !fe_busy && !cpl_busy && !(|has_job) && !table_busy;

  // Checks
  `YR_ASSERT_KNOWN(a_arvalid_known, m_axi_arvalid_o)
  `YR_ASSERT_KNOWN(a_awvalid_known, m_axi_awvalid_o)
  `YR_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o)

endmodule
