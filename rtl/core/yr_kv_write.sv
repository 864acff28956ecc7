// KV write and commit

`include "yr_assert.svh"

module yr_kv_write
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t pool_base_i,

    // APPEND and ACCEPT from dispatch
    input  logic      cmd_valid_i,
    input  dispatch_t cmd_i,
    output logic      cmd_ready_o,

    // TREE draft rows and their release
    input  logic         scratch_valid_i,
    input  scratch_req_t scratch_i,
    output logic         scratch_ready_o,
    input  logic         scratch_release_valid_i,
    input  scratch_req_t scratch_release_i,
    output logic         scratch_release_ready_o,
    output logic         scratch_rsp_valid_o,
    output scratch_rsp_t scratch_rsp_o,
    input  logic [NUM_TENANTS-1:0] scratch_abort_i,

    // Sequence table
    output logic     upd_valid_o,
    output seq_upd_t upd_o,
    input  logic     upd_ready_i,

    // Block-table cache
    output logic    bt_req_valid_o,
    output bt_req_t bt_req_o,
    input  logic    bt_req_ready_i,
    input  logic    bt_rsp_valid_i,
    input  bt_rsp_t bt_rsp_i,
    output logic    bt_rsp_ready_o,

    // Page allocator
    output logic         rsv_valid_o,
    output reserve_req_t rsv_req_o,
    input  logic         rsv_ready_i,
    input  logic         rsv_rsp_valid_i,
    input  reserve_rsp_t rsv_rsp_i,
    output logic         rsv_rsp_ready_o,
    output logic         take_valid_o,
    output alloc_req_t   take_req_o,
    input  logic         take_ready_i,
    input  logic         take_rsp_valid_i,
    input  page_t        take_rsp_i,
    output logic         take_rsp_ready_o,
    output logic         cnt_valid_o,
    output count_req_t   cnt_req_o,
    input  logic         cnt_ready_i,
    input  logic         cnt_rsp_valid_i,
    input  count_rsp_t   cnt_rsp_i,
    output logic         cnt_rsp_ready_o,

    // Read client
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Write client
    output logic     wr_req_valid_o,
    output wr_req_t  wr_req_o,
    input  logic     wr_req_ready_i,
    output logic     wr_beat_valid_o,
    output wr_beat_t wr_beat_o,
    input  logic     wr_beat_ready_i,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i,

    // Command outcome
    output logic  done_valid_o,
    output done_t done_o,
    input  logic  done_ready_i
);

  localparam int unsigned NumCtx = 2;
  localparam int unsigned CtxCmd = 0;
  localparam int unsigned CtxScratch = 1;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceDraft = 2;
  localparam int unsigned Window = 5;
  localparam int unsigned ChunkRowsW = $clog2(BURST_ROWS);

  logic [NumCtx-1:0] job_valid;
  logic [NumCtx-1:0] job_ready;
  logic [NumCtx-1:0] job_trim;
  tenant_t [NumCtx-1:0] job_tenant;
  seq_t [NumCtx-1:0] job_seq;
  seq_entry_t [NumCtx-1:0] job_entry;
  len_t [NumCtx-1:0] job_count;
  addr_t [NumCtx-1:0] job_key;
  addr_t [NumCtx-1:0] job_value;
  logic [NumCtx-1:0][MAX_NODES-1:0] job_path;

  logic [NumCtx-1:0] report_valid;
  logic [NumCtx-1:0] report_ready;
  status_e [NumCtx-1:0] report_status;
  len_t [NumCtx-1:0] report_length;
  scratch_event_e [NumCtx-1:0] report_event;

  logic [NumCtx-1:0] upd_valid;
  seq_upd_t [NumCtx-1:0] upd;
  logic [NumCtx-1:0] upd_ready;
  logic [NumCtx-1:0] bt_valid;
  bt_req_t [NumCtx-1:0] bt_req;
  logic [NumCtx-1:0] bt_ready;
  logic [NumCtx-1:0] bt_rsp_valid;
  bt_rsp_t bt_rsp;
  logic [NumCtx-1:0] rsv_valid;
  reserve_req_t [NumCtx-1:0] rsv_req;
  logic [NumCtx-1:0] rsv_ready;
  logic [NumCtx-1:0] rsv_rsp_valid;
  reserve_rsp_t rsv_rsp;
  logic [NumCtx-1:0] take_valid;
  alloc_req_t [NumCtx-1:0] take_req;
  logic [NumCtx-1:0] take_ready;
  logic [NumCtx-1:0] take_rsp_valid;
  page_t take_rsp;
  logic [NumCtx-1:0] cnt_valid;
  count_req_t [NumCtx-1:0] cnt_req;
  logic [NumCtx-1:0] cnt_ready;
  logic [NumCtx-1:0] cnt_rsp_valid;
  count_rsp_t cnt_rsp;

  logic [NumSources-1:0] chunk_valid;
  logic [NumSources-1:0] chunk_ready;
  addr_t [NumSources-1:0] chunk_src;
  addr_t [NumSources-1:0] chunk_dst;
  logic [NumSources-1:0][ChunkRowsW-1:0] chunk_rows_m1;
  logic [NumSources-1:0] move_busy;
  logic [NumSources-1:0] move_error;

  logic draft_valid;
  logic draft_ready;
  seq_t draft_seq;
  logic [SLOT_IN_PAGE_W-1:0] draft_first_slot;
  logic [NODE_CNT_W-1:0] draft_nodes;
  addr_t draft_key;
  addr_t draft_value;
  page_t [Window-1:0] draft_pages;
  logic written_valid;
  logic written_ready;
  seq_t written_seq;
  status_e written_status;

  // Commands: one APPEND or ACCEPT at a time
  ring_idx_t cmd_index_q;
  opcode_e cmd_opcode_q;
  tenant_t cmd_tenant_q;
  seq_t cmd_seq_q;

  assign job_valid[CtxCmd] = cmd_valid_i;
  assign cmd_ready_o = job_ready[CtxCmd];
  assign job_trim[CtxCmd] = (cmd_i.cmd.opcode == OP_ACCEPT);
  assign job_tenant[CtxCmd] = cmd_i.cmd.tenant;
  assign job_seq[CtxCmd] = cmd_i.cmd.seq;
  assign job_entry[CtxCmd] = cmd_i.entry;
  assign job_count[CtxCmd] = cmd_i.cmd.count;
  assign job_key[CtxCmd] = cmd_i.cmd.addr0;
  assign job_value[CtxCmd] = cmd_i.cmd.addr1;
  assign job_path[CtxCmd] = cmd_i.cmd.path;

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_index_q <= cmd_i.cmd.index;
      cmd_opcode_q <= cmd_i.cmd.opcode;
      cmd_tenant_q <= cmd_i.cmd.tenant;
      cmd_seq_q <= cmd_i.cmd.seq;
    end
  end

  assign done_valid_o = report_valid[CtxCmd];
  assign report_ready[CtxCmd] = done_ready_i;

  always_comb begin
    done_o = '0;
    done_o.tenant = cmd_tenant_q;
    done_o.index = cmd_index_q;
    done_o.opcode = cmd_opcode_q;
    done_o.seq[SEQ_W-1:0] = cmd_seq_q;
    done_o.status = report_status[CtxCmd];
    done_o.length = report_length[CtxCmd];
  end

  // Scratch jobs: take reservations and releases in turn
  logic prefer_release_q;
  logic pick_release;
  scratch_req_t scratch_job;
  seq_t scratch_seq_q;

  assign pick_release = scratch_release_valid_i && (!scratch_valid_i || prefer_release_q);
  assign scratch_job = pick_release ? scratch_release_i : scratch_i;
  assign job_valid[CtxScratch] = scratch_valid_i || scratch_release_valid_i;
  assign scratch_ready_o = job_ready[CtxScratch] && !pick_release;
  assign scratch_release_ready_o = job_ready[CtxScratch] && pick_release;
  assign job_trim[CtxScratch] = pick_release;
  assign job_tenant[CtxScratch] = scratch_job.tenant;
  assign job_seq[CtxScratch] = scratch_job.seq;
  assign job_entry[CtxScratch] = scratch_job.entry;
  assign job_count[CtxScratch] = len_t'(scratch_job.nodes);
  assign job_key[CtxScratch] = scratch_job.key_addr;
  assign job_value[CtxScratch] = scratch_job.value_addr;
  assign job_path[CtxScratch] = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_release_q <= 1'b0;
    end else if (job_valid[CtxScratch] && job_ready[CtxScratch]) begin
      prefer_release_q <= !pick_release;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid[CtxScratch] && job_ready[CtxScratch]) begin
      scratch_seq_q <= scratch_job.seq;
    end
  end

  // Scratch events, reservation and release ahead of written rows
  logic rsp_valid_q;
  scratch_rsp_t rsp_q;

  assign report_ready[CtxScratch] = 1'b1;
  assign written_ready = !report_valid[CtxScratch];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= report_valid[CtxScratch] || written_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_valid[CtxScratch]) begin
      rsp_q.seq <= scratch_seq_q;
      rsp_q.event_kind <= report_event[CtxScratch];
      rsp_q.status <= report_status[CtxScratch];
    end else begin
      rsp_q.seq <= written_seq;
      rsp_q.event_kind <= SCRATCH_WRITTEN;
      rsp_q.status <= written_status;
    end
  end

  assign scratch_rsp_valid_o = rsp_valid_q;
  assign scratch_rsp_o = rsp_q;

  // Contexts
  yr_kv_write_ctx #(
      .SCRATCH(1'b0),
      .WINDOW (Window)
  ) u_cmd_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pool_base_i       (pool_base_i),
      .job_valid_i       (job_valid[CtxCmd]),
      .job_ready_o       (job_ready[CtxCmd]),
      .job_trim_i        (job_trim[CtxCmd]),
      .job_tenant_i      (job_tenant[CtxCmd]),
      .job_seq_i         (job_seq[CtxCmd]),
      .job_entry_i       (job_entry[CtxCmd]),
      .job_count_i       (job_count[CtxCmd]),
      .job_key_i         (job_key[CtxCmd]),
      .job_value_i       (job_value[CtxCmd]),
      .job_path_i        (job_path[CtxCmd]),
      .job_abort_i       ('0),
      .report_valid_o    (report_valid[CtxCmd]),
      .report_ready_i    (report_ready[CtxCmd]),
      .report_status_o   (report_status[CtxCmd]),
      .report_length_o   (report_length[CtxCmd]),
      .report_event_o    (report_event[CtxCmd]),
      .draft_valid_o     (),
      .draft_ready_i     (1'b0),
      .draft_seq_o       (),
      .draft_first_slot_o(),
      .draft_nodes_o     (),
      .draft_key_o       (),
      .draft_value_o     (),
      .draft_pages_o     (),
      .upd_valid_o       (upd_valid[CtxCmd]),
      .upd_o             (upd[CtxCmd]),
      .upd_ready_i       (upd_ready[CtxCmd]),
      .bt_req_valid_o    (bt_valid[CtxCmd]),
      .bt_req_o          (bt_req[CtxCmd]),
      .bt_req_ready_i    (bt_ready[CtxCmd]),
      .bt_rsp_valid_i    (bt_rsp_valid[CtxCmd]),
      .bt_rsp_i          (bt_rsp),
      .rsv_valid_o       (rsv_valid[CtxCmd]),
      .rsv_req_o         (rsv_req[CtxCmd]),
      .rsv_ready_i       (rsv_ready[CtxCmd]),
      .rsv_rsp_valid_i   (rsv_rsp_valid[CtxCmd]),
      .rsv_rsp_i         (rsv_rsp),
      .take_valid_o      (take_valid[CtxCmd]),
      .take_req_o        (take_req[CtxCmd]),
      .take_ready_i      (take_ready[CtxCmd]),
      .take_rsp_valid_i  (take_rsp_valid[CtxCmd]),
      .take_rsp_i        (take_rsp),
      .cnt_valid_o       (cnt_valid[CtxCmd]),
      .cnt_req_o         (cnt_req[CtxCmd]),
      .cnt_ready_i       (cnt_ready[CtxCmd]),
      .cnt_rsp_valid_i   (cnt_rsp_valid[CtxCmd]),
      .cnt_rsp_i         (cnt_rsp),
      .chunk_valid_o     (chunk_valid[CtxCmd]),
      .chunk_ready_i     (chunk_ready[CtxCmd]),
      .chunk_src_o       (chunk_src[CtxCmd]),
      .chunk_dst_o       (chunk_dst[CtxCmd]),
      .chunk_rows_m1_o   (chunk_rows_m1[CtxCmd]),
      .move_busy_i       (move_busy[CtxCmd]),
      .move_error_i      (move_error[CtxCmd])
  );

  yr_kv_write_ctx #(
      .SCRATCH(1'b1),
      .WINDOW (Window)
  ) u_scratch_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pool_base_i       (pool_base_i),
      .job_valid_i       (job_valid[CtxScratch]),
      .job_ready_o       (job_ready[CtxScratch]),
      .job_trim_i        (job_trim[CtxScratch]),
      .job_tenant_i      (job_tenant[CtxScratch]),
      .job_seq_i         (job_seq[CtxScratch]),
      .job_entry_i       (job_entry[CtxScratch]),
      .job_count_i       (job_count[CtxScratch]),
      .job_key_i         (job_key[CtxScratch]),
      .job_value_i       (job_value[CtxScratch]),
      .job_path_i        (job_path[CtxScratch]),
      .job_abort_i       (scratch_abort_i),
      .report_valid_o    (report_valid[CtxScratch]),
      .report_ready_i    (report_ready[CtxScratch]),
      .report_status_o   (report_status[CtxScratch]),
      .report_length_o   (report_length[CtxScratch]),
      .report_event_o    (report_event[CtxScratch]),
      .draft_valid_o     (draft_valid),
      .draft_ready_i     (draft_ready),
      .draft_seq_o       (draft_seq),
      .draft_first_slot_o(draft_first_slot),
      .draft_nodes_o     (draft_nodes),
      .draft_key_o       (draft_key),
      .draft_value_o     (draft_value),
      .draft_pages_o     (draft_pages),
      .upd_valid_o       (upd_valid[CtxScratch]),
      .upd_o             (upd[CtxScratch]),
      .upd_ready_i       (upd_ready[CtxScratch]),
      .bt_req_valid_o    (bt_valid[CtxScratch]),
      .bt_req_o          (bt_req[CtxScratch]),
      .bt_req_ready_i    (bt_ready[CtxScratch]),
      .bt_rsp_valid_i    (bt_rsp_valid[CtxScratch]),
      .bt_rsp_i          (bt_rsp),
      .rsv_valid_o       (rsv_valid[CtxScratch]),
      .rsv_req_o         (rsv_req[CtxScratch]),
      .rsv_ready_i       (rsv_ready[CtxScratch]),
      .rsv_rsp_valid_i   (rsv_rsp_valid[CtxScratch]),
      .rsv_rsp_i         (rsv_rsp),
      .take_valid_o      (take_valid[CtxScratch]),
      .take_req_o        (take_req[CtxScratch]),
      .take_ready_i      (take_ready[CtxScratch]),
      .take_rsp_valid_i  (take_rsp_valid[CtxScratch]),
      .take_rsp_i        (take_rsp),
      .cnt_valid_o       (cnt_valid[CtxScratch]),
      .cnt_req_o         (cnt_req[CtxScratch]),
      .cnt_ready_i       (cnt_ready[CtxScratch]),
      .cnt_rsp_valid_i   (cnt_rsp_valid[CtxScratch]),
      .cnt_rsp_i         (cnt_rsp),
      .chunk_valid_o     (chunk_valid[CtxScratch]),
      .chunk_ready_i     (chunk_ready[CtxScratch]),
      .chunk_src_o       (chunk_src[CtxScratch]),
      .chunk_dst_o       (chunk_dst[CtxScratch]),
      .chunk_rows_m1_o   (chunk_rows_m1[CtxScratch]),
      .move_busy_i       (move_busy[CtxScratch]),
      .move_error_i      (move_error[CtxScratch])
  );

  // Draft-row copies
  yr_kv_write_draft #(
      .WINDOW(Window)
  ) u_draft (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pool_base_i     (pool_base_i),
      .job_valid_i     (draft_valid),
      .job_ready_o     (draft_ready),
      .job_seq_i       (draft_seq),
      .job_first_slot_i(draft_first_slot),
      .job_nodes_i     (draft_nodes),
      .job_key_i       (draft_key),
      .job_value_i     (draft_value),
      .job_pages_i     (draft_pages),
      .report_valid_o  (written_valid),
      .report_ready_i  (written_ready),
      .report_seq_o    (written_seq),
      .report_status_o (written_status),
      .chunk_valid_o   (chunk_valid[SourceDraft]),
      .chunk_ready_i   (chunk_ready[SourceDraft]),
      .chunk_src_o     (chunk_src[SourceDraft]),
      .chunk_dst_o     (chunk_dst[SourceDraft]),
      .chunk_rows_m1_o (chunk_rows_m1[SourceDraft]),
      .move_busy_i     (move_busy[SourceDraft]),
      .move_error_i    (move_error[SourceDraft])
  );

  // Shared ports, one request at a time from either context
  yr_kv_write_share #(
      .REQ_T   (seq_upd_t),
      .RSP_T   (logic),
      .N       (NumCtx),
      .RESPONSE(1'b0)
  ) u_upd_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(upd_valid),
      .req_i      (upd),
      .req_ready_o(upd_ready),
      .rsp_valid_o(),
      .rsp_o      (),
      .out_valid_o(upd_valid_o),
      .out_o      (upd_o),
      .out_ready_i(upd_ready_i),
      .rsp_valid_i(1'b0),
      .rsp_i      (1'b0),
      .rsp_ready_o()
  );

  yr_kv_write_share #(
      .REQ_T(bt_req_t),
      .RSP_T(bt_rsp_t),
      .N    (NumCtx)
  ) u_bt_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(bt_valid),
      .req_i      (bt_req),
      .req_ready_o(bt_ready),
      .rsp_valid_o(bt_rsp_valid),
      .rsp_o      (bt_rsp),
      .out_valid_o(bt_req_valid_o),
      .out_o      (bt_req_o),
      .out_ready_i(bt_req_ready_i),
      .rsp_valid_i(bt_rsp_valid_i),
      .rsp_i      (bt_rsp_i),
      .rsp_ready_o(bt_rsp_ready_o)
  );

  yr_kv_write_share #(
      .REQ_T(reserve_req_t),
      .RSP_T(reserve_rsp_t),
      .N    (NumCtx)
  ) u_rsv_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(rsv_valid),
      .req_i      (rsv_req),
      .req_ready_o(rsv_ready),
      .rsp_valid_o(rsv_rsp_valid),
      .rsp_o      (rsv_rsp),
      .out_valid_o(rsv_valid_o),
      .out_o      (rsv_req_o),
      .out_ready_i(rsv_ready_i),
      .rsp_valid_i(rsv_rsp_valid_i),
      .rsp_i      (rsv_rsp_i),
      .rsp_ready_o(rsv_rsp_ready_o)
  );

  yr_kv_write_share #(
      .REQ_T(alloc_req_t),
      .RSP_T(page_t),
      .N    (NumCtx)
  ) u_take_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(take_valid),
      .req_i      (take_req),
      .req_ready_o(take_ready),
      .rsp_valid_o(take_rsp_valid),
      .rsp_o      (take_rsp),
      .out_valid_o(take_valid_o),
      .out_o      (take_req_o),
      .out_ready_i(take_ready_i),
      .rsp_valid_i(take_rsp_valid_i),
      .rsp_i      (take_rsp_i),
      .rsp_ready_o(take_rsp_ready_o)
  );

  yr_kv_write_share #(
      .REQ_T(count_req_t),
      .RSP_T(count_rsp_t),
      .N    (NumCtx),
      .DEPTH(8)
  ) u_cnt_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(cnt_valid),
      .req_i      (cnt_req),
      .req_ready_o(cnt_ready),
      .rsp_valid_o(cnt_rsp_valid),
      .rsp_o      (cnt_rsp),
      .out_valid_o(cnt_valid_o),
      .out_o      (cnt_req_o),
      .out_ready_i(cnt_ready_i),
      .rsp_valid_i(cnt_rsp_valid_i),
      .rsp_i      (cnt_rsp_i),
      .rsp_ready_o(cnt_rsp_ready_o)
  );

  // Row copies through one read and one write client
  yr_kv_write_move #(
      .NUM_SOURCES(NumSources)
  ) u_move (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chunk_valid_i  (chunk_valid),
      .chunk_src_i    (chunk_src),
      .chunk_dst_i    (chunk_dst),
      .chunk_rows_m1_i(chunk_rows_m1),
      .chunk_ready_o  (chunk_ready),
      .busy_o         (move_busy),
      .error_o        (move_error),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_o       (rd_req_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_word_valid_i(rd_word_valid_i),
      .rd_word_i      (rd_word_i),
      .rd_word_ready_o(rd_word_ready_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_o       (wr_req_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_beat_valid_o(wr_beat_valid_o),
      .wr_beat_o      (wr_beat_o),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i)
  );

  // Checks
  `YR_ASSERT_STABLE(a_done_stable, done_valid_o, done_ready_i, done_o)
  `YR_ASSERT(a_cmd_opcode,
             cmd_valid_i |-> (cmd_i.cmd.opcode == OP_APPEND || cmd_i.cmd.opcode == OP_ACCEPT))
  `YR_ASSERT(a_scratch_one_pick, !(scratch_ready_o && scratch_release_ready_o))
  `YR_ASSERT_KNOWN(a_valid_known, {upd_valid_o, bt_req_valid_o, rsv_valid_o, take_valid_o,
                                   cnt_valid_o, rd_req_valid_o, wr_req_valid_o, wr_beat_valid_o,
                                   done_valid_o, scratch_rsp_valid_o})

endmodule
