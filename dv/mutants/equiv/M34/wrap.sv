// Sequence table with the lookup answer masked by its valid

module `WRAP_NAME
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

    // Block-table cache clients
    input  logic    [NUM_BT_CLIENTS-1:0] bt_req_valid_i,
    input  bt_req_t [NUM_BT_CLIENTS-1:0] bt_req_i,
    output logic    [NUM_BT_CLIENTS-1:0] bt_req_ready_o,
    output logic    [NUM_BT_CLIENTS-1:0] bt_rsp_valid_o,
    output bt_rsp_t                      bt_rsp_o,
    input  logic    [NUM_BT_CLIENTS-1:0] bt_rsp_ready_i,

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

  seq_entry_t raw_rsp;

  `WRAP_INNER #(.NUM_UPDATERS(NUM_UPDATERS), .NUM_BT_CLIENTS(NUM_BT_CLIENTS)) u_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .table_base_i(table_base_i),
      .live_o(live_o),
      .lock_o(lock_o),
      .fault_o(fault_o),
      .tenant_o(tenant_o),
      .lookup_valid_i(lookup_valid_i),
      .lookup_seq_i(lookup_seq_i),
      .lookup_ready_o(lookup_ready_o),
      .lookup_rsp_valid_o(lookup_rsp_valid_o),
      .lookup_rsp_o(raw_rsp),
      .upd_valid_i(upd_valid_i),
      .upd_i(upd_i),
      .upd_ready_o(upd_ready_o),
      .fault_event_o(fault_event_o),
      .fault_seq_o(fault_seq_o),
      .bt_req_valid_i(bt_req_valid_i),
      .bt_req_i(bt_req_i),
      .bt_req_ready_o(bt_req_ready_o),
      .bt_rsp_valid_o(bt_rsp_valid_o),
      .bt_rsp_o(bt_rsp_o),
      .bt_rsp_ready_i(bt_rsp_ready_i),
      .probe_valid_i(probe_valid_i),
      .probe_i(probe_i),
      .probe_ready_o(probe_ready_o),
      .probe_rsp_valid_o(probe_rsp_valid_o),
      .probe_rsp_o(probe_rsp_o),
      .walk_active_i(walk_active_i),
      .walk_seq_i(walk_seq_i),
      .wb_query_seq_i(wb_query_seq_i),
      .wb_pending_o(wb_pending_o),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_o(fill_req_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_word_valid_i(fill_word_valid_i),
      .fill_word_i(fill_word_i),
      .fill_word_ready_o(fill_word_ready_o),
      .wb_req_valid_o(wb_req_valid_o),
      .wb_req_o(wb_req_o),
      .wb_req_ready_i(wb_req_ready_i),
      .wb_beat_valid_o(wb_beat_valid_o),
      .wb_beat_o(wb_beat_o),
      .wb_beat_ready_i(wb_beat_ready_i),
      .wb_rsp_valid_i(wb_rsp_valid_i),
      .wb_rsp_i(wb_rsp_i)
  );

  // Only an answered lookup carries an entry
  assign lookup_rsp_o = lookup_rsp_valid_o ? raw_rsp : '0;
endmodule
