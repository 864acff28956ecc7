// Sequence table with its block-table cache

`include "yr_assert.svh"

module yr_seq_table
  import yr_pkg::*;
#(
    parameter int unsigned NUM_UPDATERS   = 4,
    parameter int unsigned NUM_BT_CLIENTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input addr_t table_base_i,

    // Flop view of every sequence
    output logic    [NUM_SEQS-1:0] live_o,
    output lock_e   [NUM_SEQS-1:0] lock_o,
    output logic    [NUM_SEQS-1:0] fault_o,
    output tenant_t [NUM_SEQS-1:0] tenant_o,

    // Entry lookup
    input  logic       lookup_valid_i,
    input  seq_t       lookup_seq_i,
    output logic       lookup_ready_o,
    output logic       lookup_rsp_valid_o,
    output seq_entry_t lookup_rsp_o,

    // Updates, port 0 first
    input  logic     [NUM_UPDATERS-1:0] upd_valid_i,
    input  seq_upd_t [NUM_UPDATERS-1:0] upd_i,
    output logic     [NUM_UPDATERS-1:0] upd_ready_o,

    // Table-fault report
    output logic fault_event_o,
    output seq_t fault_seq_o,

    // Failed read of a touched line
    output logic touch_fault_o,

    // Block-table cache clients
    input  logic    [NUM_BT_CLIENTS-1:0] bt_req_valid_i,
    input  bt_req_t [NUM_BT_CLIENTS-1:0] bt_req_i,
    output logic    [NUM_BT_CLIENTS-1:0] bt_req_ready_o,
    output logic    [NUM_BT_CLIENTS-1:0] bt_rsp_valid_o,
    output bt_rsp_t                      bt_rsp_o,
    input  logic    [NUM_BT_CLIENTS-1:0] bt_rsp_ready_i,
    input  logic                         bt_touch_valid_i,
    input  bt_touch_t                    bt_touch_i,

    // Table walks
    input  logic          probe_valid_i,
    input  bt_probe_req_t probe_i,
    output logic          probe_ready_o,
    output logic          probe_rsp_valid_o,
    output bt_probe_rsp_t probe_rsp_o,
    input  logic          walk_active_i,
    input  seq_t          walk_seq_i,
    input  seq_t          wb_query_seq_i,
    output logic          wb_pending_o,
    output logic          cache_busy_o,

    // Cache fills
    output logic     fill_req_valid_o,
    output rd_req_t  fill_req_o,
    input  logic     fill_req_ready_i,
    input  logic     fill_word_valid_i,
    input  rd_word_t fill_word_i,
    output logic     fill_word_ready_o,

    // Write-backs
    output logic     wb_req_valid_o,
    output wr_req_t  wb_req_o,
    input  logic     wb_req_ready_i,
    output logic     wb_beat_valid_o,
    output wr_beat_t wb_beat_o,
    input  logic     wb_beat_ready_i,
    input  logic     wb_rsp_valid_i,
    input  wr_rsp_t  wb_rsp_i
);

  localparam int unsigned FIELDS_W = TENANT_W + LEN_W + NODE_CNT_W + SLOT_W + LIST_W;

  typedef struct packed {
    tenant_t               tenant;
    len_t                  length;
    logic [NODE_CNT_W-1:0] draft;
    slot_t                 slot;
    logic [LIST_W-1:0]     list_offset;
  } fields_t;

  logic [NUM_SEQS-1:0] live_q;
  lock_e [NUM_SEQS-1:0] lock_q;
  logic [NUM_SEQS-1:0] fault_q;
  tenant_t [NUM_SEQS-1:0] tenant_q;

  // Pick one update a cycle
  logic [NUM_UPDATERS-1:0] grant;
  logic [$clog2(NUM_UPDATERS)-1:0] grant_index;
  logic grant_any;
  seq_upd_t upd;
  logic upd_apply;

  yr_arb_prio #(
      .N(NUM_UPDATERS)
  ) u_upd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (upd_valid_i),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index),
      .any_o    (grant_any)
  );

  assign upd_ready_o = grant;
  assign upd = upd_i[grant_index];

  // Drop a job's update when FREE has taken the sequence over. Each request is judged from its
  // own lock before the arbiter, so that the lock mux runs beside the arbiter and not after it.
  logic [NUM_UPDATERS-1:0] upd_keep;
  logic [NUM_UPDATERS-1:0] upd_fields;

  for (genvar u = 0; u < NUM_UPDATERS; u++) begin : g_keep
    assign upd_keep[u] = !(upd_i[u].unless_draining && lock_q[upd_i[u].seq] == LOCK_DRAINING);
    assign upd_fields[u] = upd_keep[u] && upd_i[u].write_fields;
  end

  assign upd_apply = |(grant & upd_keep);

  // Decide the drop again at each entry from its own lock, so that the wide lock mux stays off
  // the path into the flops
  logic [NUM_SEQS-1:0] apply_at;

  for (genvar e = 0; e < NUM_SEQS; e++) begin : g_apply
    assign apply_at[e] = grant_any && (upd.seq == seq_t'(e)) &&
        !(upd.unless_draining && lock_q[e] == LOCK_DRAINING);
  end

  // Apply updates to the flops
  logic wb_fault;
  seq_t wb_fault_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      lock_q   <= '{default: LOCK_IDLE};
      fault_q  <= '0;
      tenant_q <= '0;
    end else begin
      for (int e = 0; e < NUM_SEQS; e++) begin
        if (apply_at[e]) begin
          if (upd.write_live) live_q[e] <= upd.entry.live;
          if (upd.write_lock) lock_q[e] <= upd.entry.lock;
          if (upd.write_fault) fault_q[e] <= upd.entry.fault;
          if (upd.write_fields) tenant_q[e] <= upd.entry.tenant;
        end
      end
      if (wb_fault) begin
        fault_q[wb_fault_seq] <= 1'b1;
      end
    end
  end

  assign live_o   = live_q;
  assign lock_o   = lock_q;
  assign fault_o  = fault_q;
  assign tenant_o = tenant_q;

  // Fields of live sequences
  fields_t write_fields;
  fields_t read_fields;
  logic lookup_q;
  seq_t lookup_seq_q;

  assign write_fields = '{
          tenant: upd.entry.tenant,
          length: upd.entry.length,
          draft: upd.entry.draft,
          slot: upd.entry.slot,
          list_offset: upd.entry.list_offset
      };

  yr_ram_1r1w #(
      .WIDTH(FIELDS_W),
      .DEPTH(NUM_SEQS)
  ) u_fields (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(|(grant & upd_fields)),
      .waddr_i(upd.seq),
      .wdata_i(write_fields),
      .read_i (lookup_valid_i),
      .raddr_i(lookup_seq_i),
      .rdata_o(read_fields)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      lookup_seq_q <= '0;
    end else begin
      lookup_q <= lookup_valid_i;
      if (lookup_valid_i) lookup_seq_q <= lookup_seq_i;
    end
  end

  assign lookup_ready_o = 1'b1;
  assign lookup_rsp_valid_o = lookup_q;
  always_comb begin
    lookup_rsp_o.live = live_q[lookup_seq_q];
    lookup_rsp_o.lock = lock_q[lookup_seq_q];
    lookup_rsp_o.fault = fault_q[lookup_seq_q];
    lookup_rsp_o.tenant = read_fields.tenant;
    lookup_rsp_o.length = read_fields.length;
    lookup_rsp_o.draft = read_fields.draft;
    lookup_rsp_o.slot = read_fields.slot;
    lookup_rsp_o.list_offset = read_fields.list_offset;
  end

  // Block-table cache
  yr_bt_cache #(
      .NUM_CLIENTS(NUM_BT_CLIENTS)
  ) u_cache (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .table_base_i     (table_base_i),
      .seq_tenant_i     (tenant_q),
      .req_valid_i      (bt_req_valid_i),
      .req_i            (bt_req_i),
      .req_ready_o      (bt_req_ready_o),
      .rsp_valid_o      (bt_rsp_valid_o),
      .rsp_o            (bt_rsp_o),
      .rsp_ready_i      (bt_rsp_ready_i),
      .touch_valid_i    (bt_touch_valid_i),
      .touch_i          (bt_touch_i),
      .touch_fault_o    (touch_fault_o),
      .probe_valid_i    (probe_valid_i),
      .probe_i          (probe_i),
      .probe_ready_o    (probe_ready_o),
      .probe_rsp_valid_o(probe_rsp_valid_o),
      .probe_rsp_o      (probe_rsp_o),
      .walk_active_i    (walk_active_i),
      .walk_seq_i       (walk_seq_i),
      .wb_query_seq_i   (wb_query_seq_i),
      .wb_pending_o     (wb_pending_o),
      .wb_fault_o       (wb_fault),
      .wb_fault_seq_o   (wb_fault_seq),
      .busy_o           (cache_busy_o),
      .fill_req_valid_o (fill_req_valid_o),
      .fill_req_o       (fill_req_o),
      .fill_req_ready_i (fill_req_ready_i),
      .fill_word_valid_i(fill_word_valid_i),
      .fill_word_i      (fill_word_i),
      .fill_word_ready_o(fill_word_ready_o),
      .wb_req_valid_o   (wb_req_valid_o),
      .wb_req_o         (wb_req_o),
      .wb_req_ready_i   (wb_req_ready_i),
      .wb_beat_valid_o  (wb_beat_valid_o),
      .wb_beat_o        (wb_beat_o),
      .wb_beat_ready_i  (wb_beat_ready_i),
      .wb_rsp_valid_i   (wb_rsp_valid_i),
      .wb_rsp_i         (wb_rsp_i)
  );

  assign fault_event_o = wb_fault;
  assign fault_seq_o   = wb_fault_seq;

  // Checks
  `YR_ASSERT(a_one_update, $onehot0(upd_ready_o))
  `YR_ASSERT(
      a_create_free_only,
      (upd_apply && upd.write_live && upd.entry.live && upd.write_fields && upd.entry.lock == LOCK_IDLE && upd.write_fault) |-> (!live_q[upd.seq] || lock_q[upd.seq] == LOCK_BUSY))
  `YR_ASSERT(a_fields_write, (|(grant & upd_fields)) == (upd_apply && upd.write_fields))
  `YR_ASSERT(a_apply_one, apply_at == (upd_apply ? (NUM_SEQS'(1) << upd.seq) : '0))
  `YR_ASSERT(a_fault_live, wb_fault |-> live_q[wb_fault_seq])

endmodule
