// KV write command context

`include "yr_assert.svh"

module yr_kv_write_ctx
  import yr_pkg::*;
#(
    parameter bit SCRATCH = 1'b0,
    parameter int unsigned WINDOW = 5,
    localparam int unsigned ChunkRowsW = $clog2(BURST_ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t pool_base_i,

    // Job: APPEND or ACCEPT, or for the scratch context draft rows or their release
    input  logic                       job_valid_i,
    output logic                       job_ready_o,
    input  logic                       job_trim_i,
    input  tenant_t                    job_tenant_i,
    input  seq_t                       job_seq_i,
    input  seq_entry_t                 job_entry_i,
    input  len_t                       job_count_i,
    input  addr_t                      job_key_i,
    input  addr_t                      job_value_i,
    input  logic       [MAX_NODES-1:0] job_path_i,
    input  logic       [NUM_TENANTS-1:0] job_abort_i,

    // Outcome
    output logic           report_valid_o,
    input  logic           report_ready_i,
    output status_e        report_status_o,
    output len_t           report_length_o,
    output scratch_event_e report_event_o,

    // Draft rows handed to the copy engine
    output logic                       draft_valid_o,
    input  logic                       draft_ready_i,
    output seq_t                       draft_seq_o,
    output logic  [SLOT_IN_PAGE_W-1:0] draft_first_slot_o,
    output logic  [    NODE_CNT_W-1:0] draft_nodes_o,
    output addr_t                      draft_key_o,
    output addr_t                      draft_value_o,
    output page_t [        WINDOW-1:0] draft_pages_o,

    // Sequence table update
    output logic     upd_valid_o,
    output seq_upd_t upd_o,
    input  logic     upd_ready_i,

    // Block-table cache
    output logic    bt_req_valid_o,
    output bt_req_t bt_req_o,
    input  logic    bt_req_ready_i,
    input  logic    bt_rsp_valid_i,
    input  bt_rsp_t bt_rsp_i,

    // Page allocator
    output logic         rsv_valid_o,
    output reserve_req_t rsv_req_o,
    input  logic         rsv_ready_i,
    input  logic         rsv_rsp_valid_i,
    input  reserve_rsp_t rsv_rsp_i,
    output logic         take_valid_o,
    output alloc_req_t   take_req_o,
    input  logic         take_ready_i,
    input  logic         take_rsp_valid_i,
    input  page_t        take_rsp_i,
    output logic         cnt_valid_o,
    output count_req_t   cnt_req_o,
    input  logic         cnt_ready_i,
    input  logic         cnt_rsp_valid_i,
    input  count_rsp_t   cnt_rsp_i,

    // Copy chunks
    output logic                   chunk_valid_o,
    input  logic                   chunk_ready_i,
    output addr_t                  chunk_src_o,
    output addr_t                  chunk_dst_o,
    output logic  [ChunkRowsW-1:0] chunk_rows_m1_o,
    input  logic                   move_busy_i,
    input  logic                   move_error_i
);

  localparam int unsigned SlotW = SLOT_IN_PAGE_W;
  localparam int unsigned RowsW = SLOT_IN_PAGE_W + 1;
  localparam int unsigned BlockCountW = BLOCK_W + 1;
  localparam int unsigned WinW = $clog2(WINDOW + 1);
  localparam int unsigned PosW = NODE_CNT_W + 1;
  localparam int unsigned RowShift = $clog2(ROW_BYTES);
  localparam int unsigned OutW = 3;


  logic run_q;
  kv_step_e state_q;
  kv_step_e state_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Run handshake
  logic run_valid;
  logic run_ready;
  logic run_idle;

  // Job registers
  logic trim_q;
  tenant_t tenant_q;
  seq_t seq_q;
  seq_entry_t entry_q;
  len_t count_q;
  logic job_take;
  logic is_append;
  logic is_accept;
  logic is_draft;
  logic is_release;

  logic draft_abort;

  assign job_ready_o = run_q && (state_q == KV_IDLE);
  assign job_take = job_valid_i && job_ready_o;
  assign is_append = !SCRATCH && !trim_q;
  assign is_accept = !SCRATCH && trim_q;
  assign is_draft = SCRATCH && !trim_q;
  assign is_release = SCRATCH && trim_q;
  assign draft_abort = is_draft && (state_q != KV_IDLE) && job_abort_i[tenant_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q <= 1'b0;
    end else if (job_take) begin
      trim_q <= job_trim_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      tenant_q <= job_tenant_i;
      seq_q <= job_seq_i;
      entry_q <= job_entry_i;
      count_q <= job_count_i;
    end
  end

  // Block and window arithmetic of the job
  logic [SlotW-1:0] first_slot_q;
  logic partial_q;
  block_t base_block_q;
  len_t write_end_q;
  logic [BlockCountW-1:0] new_first_q;
  logic [BlockCountW-1:0] new_blocks_q;
  logic [WinW-1:0] span_blocks_q;
  logic [NODE_CNT_W-1:0] draft_rows;
  logic [PosW-1:0] span;
  logic [LEN_W:0] write_end;
  logic [BlockCountW-1:0] new_end;

  assign draft_rows = is_accept ? entry_q.draft : count_q[NODE_CNT_W-1:0];
  assign span = PosW'(entry_q.length[SlotW-1:0]) + PosW'(draft_rows);
  assign write_end = (LEN_W + 1)'(entry_q.length) + (LEN_W + 1)'(count_q);
  assign new_end = BlockCountW'((write_end + (LEN_W + 1)'(PAGE_TOKENS - 1)) >> SlotW);

  always_ff @(posedge clk_i) begin
    if (state_q == KV_START) begin
      first_slot_q <= entry_q.length[SlotW-1:0];
      partial_q <= (entry_q.length[SlotW-1:0] != '0);
      base_block_q <= block_t'(entry_q.length >> SlotW);
      write_end_q <= len_t'(write_end);
      new_first_q <= BlockCountW'(((LEN_W + 1)'(entry_q.length) + (LEN_W + 1)'(PAGE_TOKENS - 1)) >>
                                  SlotW);
      span_blocks_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
    end
    if (state_q == KV_LAST_COUNT) begin
      new_blocks_q <= new_end - new_first_q;
    end
  end

  // Shared request and response bookkeeping
  logic [OutW-1:0] bt_out_q;
  logic [OutW-1:0] cnt_out_q;
  logic bt_take;
  logic cnt_take;
  logic take_take;
  logic err_q;

  assign bt_take   = bt_req_valid_o && bt_req_ready_i;
  assign cnt_take  = cnt_valid_o && cnt_ready_i;
  assign take_take = take_valid_o && take_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bt_out_q  <= '0;
      cnt_out_q <= '0;
    end else begin
      bt_out_q  <= bt_out_q + OutW'(bt_take) - OutW'(bt_rsp_valid_i);
      cnt_out_q <= cnt_out_q + OutW'(cnt_take) - OutW'(cnt_rsp_valid_i);
    end
  end

  page_t [WINDOW-1:0] window_q;
  logic [WINDOW-1:0] window_ok_q;
  logic [WinW-1:0] look_hi_q;
  logic [WinW-1:0] look_issue_q;
  logic [WinW-1:0] look_resp_q;
  block_t look_base_q;
  logic look_err_q;
  kv_step_e look_after_q;
  logic [WinW-1:0] dec_hi_q;
  logic [WinW-1:0] dec_issue_q;
  kv_step_e dec_after_q;
  logic look_done;
  logic dec_done;
  logic dec_ok;
  logic dec_skip;

  assign look_done = (look_issue_q == look_hi_q) && (bt_out_q == '0);
  assign dec_ok = |(window_ok_q & (WINDOW'(1) << dec_issue_q));
  assign dec_skip = (dec_issue_q != dec_hi_q) && !dec_ok;
  assign dec_done = (dec_issue_q == dec_hi_q) && (cnt_out_q == '0);

  // Row cursor of APPEND and copy-on-write state
  len_t pos_q;
  len_t rem_q;
  addr_t key_q;
  addr_t value_q;
  page_t page_q;
  page_t cow_page_q;
  logic cow_taken_q;
  logic cow_switched_q;
  logic lost_q;
  logic shared_q;
  logic [POOL_PAGES_W-1:0] reserved_q;
  logic [POOL_PAGES_W-1:0] taken_q;
  logic [BlockCountW-1:0] new_taken_q;
  logic [BlockCountW-1:0] undone_q;
  logic [BlockCountW-1:0] undo_left;
  logic [RowsW-1:0] run_rows;
  logic [RowsW-1:0] slot_room;
  block_t take_block;
  logic [POOL_PAGES_W-1:0] need_pages;

  assign slot_room  = RowsW'(PAGE_TOKENS) - RowsW'(pos_q[SlotW-1:0]);
  assign run_rows   = (rem_q < len_t'(slot_room)) ? RowsW'(rem_q) : slot_room;
  assign take_block = is_append ? block_t'(pos_q >> SlotW) : block_t'(new_first_q + new_taken_q);
  assign need_pages = POOL_PAGES_W'(new_blocks_q) + POOL_PAGES_W'(shared_q);
  assign undo_left  = new_taken_q - undone_q;

  // ACCEPT moves
  logic path_more;
  logic path_issue;
  logic [PosW-1:0] src_pos;
  logic [PosW-1:0] dst_pos;
  logic [RowsW-1:0] move_rows;
  logic [NODE_CNT_W-1:0] accepted;

  if (!SCRATCH) begin : g_path
    yr_kv_write_path u_path (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (job_take && job_trim_i),
        .path_i      (job_path_i),
        .first_slot_i(job_entry_i.length[SlotW-1:0]),
        .step_i      (state_q == KV_MOVE && !look_err_q),
        .close_i     (state_q == KV_MOVE_RUN && run_ready),
        .more_o      (path_more),
        .issue_o     (path_issue),
        .src_pos_o   (src_pos),
        .dst_pos_o   (dst_pos),
        .rows_o      (move_rows),
        .accepted_o  (accepted)
    );
  end else begin : g_no_path
    logic unused_path;

    assign path_more = 1'b0;
    assign path_issue = 1'b0;
    assign src_pos = '0;
    assign dst_pos = '0;
    assign move_rows = '0;
    assign accepted = '0;
    assign unused_path = ^job_path_i;
  end

  // Outcome of the job, chosen when it finishes
  logic finish;
  status_e finish_status;

  // Step the job and drive its requests
  logic recall_done;
  logic run_src_pool;
  page_t run_src_page;
  logic [SlotW-1:0] run_src_slot;
  page_t run_dst_page;
  logic [SlotW-1:0] run_dst_slot;
  logic [RowsW-1:0] run_rows_out;

  yr_kv_write_seq #(
      .SCRATCH(SCRATCH),
      .WINDOW (WINDOW)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .job_take_i      (job_take),
      .is_append_i     (is_append),
      .is_accept_i     (is_accept),
      .is_draft_i      (is_draft),
      .is_release_i    (is_release),
      .tenant_i        (tenant_q),
      .seq_i           (seq_q),
      .entry_i         (entry_q),
      .partial_i       (partial_q),
      .shared_i        (shared_q),
      .err_i           (err_q),
      .bt_idle_i       (bt_out_q == '0),
      .look_err_i      (look_err_q),
      .lost_i          (lost_q),
      .cow_taken_i     (cow_taken_q),
      .cow_switched_i  (cow_switched_q),
      .pos_slot_i      (pos_q[SlotW-1:0]),
      .rem_i           (rem_q),
      .base_block_i    (base_block_q),
      .take_block_i    (take_block),
      .new_blocks_i    (new_blocks_q),
      .new_taken_i     (new_taken_q),
      .undo_left_i     (undo_left),
      .need_pages_i    (need_pages),
      .reserved_i      (reserved_q),
      .taken_i         (taken_q),
      .page_i          (page_q),
      .cow_page_i      (cow_page_q),
      .window_i        (window_q),
      .first_slot_i    (first_slot_q),
      .nodes_i         (count_q[NODE_CNT_W-1:0]),
      .write_end_i     (write_end_q),
      .accepted_i      (accepted),
      .run_rows_i      (run_rows),
      .src_pos_i       (src_pos),
      .dst_pos_i       (dst_pos),
      .move_rows_i     (move_rows),
      .look_issue_i    (look_issue_q),
      .look_hi_i       (look_hi_q),
      .look_base_i     (look_base_q),
      .look_done_i     (look_done),
      .look_after_i    (look_after_q),
      .dec_issue_i     (dec_issue_q),
      .dec_hi_i        (dec_hi_q),
      .dec_ok_i        (dec_ok),
      .dec_done_i      (dec_done),
      .dec_after_i     (dec_after_q),
      .recall_done_i   (recall_done),
      .run_valid_o     (run_valid),
      .run_src_pool_o  (run_src_pool),
      .run_src_page_o  (run_src_page),
      .run_src_slot_o  (run_src_slot),
      .run_dst_page_o  (run_dst_page),
      .run_dst_slot_o  (run_dst_slot),
      .run_rows_o      (run_rows_out),
      .run_ready_i     (run_ready),
      .run_idle_i      (run_idle),
      .move_busy_i     (move_busy_i),
      .path_issue_i    (path_issue),
      .path_more_i     (path_more),
      .upd_valid_o     (upd_valid_o),
      .upd_o           (upd_o),
      .upd_ready_i     (upd_ready_i),
      .report_valid_o  (report_valid_o),
      .report_status_o (report_status_o),
      .report_length_o (report_length_o),
      .report_event_o  (report_event_o),
      .report_ready_i  (report_ready_i),
      .draft_ready_i   (draft_ready_i),
      .next_state_o    (state_d),
      .finish_o        (finish),
      .finish_status_o (finish_status),
      .bt_req_valid_o  (bt_req_valid_o),
      .bt_req_o        (bt_req_o),
      .bt_req_ready_i  (bt_req_ready_i),
      .bt_rsp_valid_i  (bt_rsp_valid_i),
      .bt_rsp_i        (bt_rsp_i),
      .rsv_valid_o     (rsv_valid_o),
      .rsv_req_o       (rsv_req_o),
      .rsv_ready_i     (rsv_ready_i),
      .rsv_rsp_valid_i (rsv_rsp_valid_i),
      .rsv_rsp_i       (rsv_rsp_i),
      .take_valid_o    (take_valid_o),
      .take_req_o      (take_req_o),
      .take_ready_i    (take_ready_i),
      .take_rsp_valid_i(take_rsp_valid_i),
      .cnt_valid_o     (cnt_valid_o),
      .cnt_req_o       (cnt_req_o),
      .cnt_ready_i     (cnt_ready_i),
      .cnt_rsp_valid_i (cnt_rsp_valid_i)
  );

  // Keep the pages an APPEND takes, and the draft pages of each tenant's TREE, so that an undo
  // or a release never has to read them back through the cache, whose refill may fail
  logic recall_read;
  logic recall_valid_q;
  logic [BLOCK_W-1:0] recall_index;
  logic [BlockCountW-1:0] recall_base_q;
  page_t recall_page;
  page_t [WINDOW-1:0] kept_pages;

  assign recall_read  = (state_q == KV_RECALL) && (look_issue_q != look_hi_q);
  assign recall_index = BLOCK_W'(recall_base_q + BlockCountW'(look_issue_q));
  assign recall_done  = (look_issue_q == look_hi_q) && !recall_valid_q;

  yr_kv_write_keep #(
      .SCRATCH(SCRATCH),
      .WINDOW (WINDOW)
  ) u_keep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_valid_i  (is_append && (state_q == KV_TAKE_WAIT) && take_rsp_valid_i),
      .take_index_i  (BLOCK_W'(new_taken_q)),
      .take_page_i   (take_rsp_i),
      .recall_valid_i(recall_read),
      .recall_index_i(recall_index),
      .recall_page_o (recall_page),
      .keep_valid_i  (finish && is_draft && (finish_status == ST_OK)),
      .keep_tenant_i (tenant_q),
      .keep_seq_i    (seq_q),
      .keep_pages_i  (window_q),
      .fetch_valid_i (job_take && job_trim_i),
      .fetch_tenant_i(job_tenant_i),
      .fetch_seq_i   (job_seq_i),
      .fetch_draft_i (job_entry_i.draft != '0),
      .fetch_pages_o (kept_pages)
  );
  // Registers of the job steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KV_IDLE;
      err_q <= 1'b0;
      look_err_q <= 1'b0;
      cow_taken_q <= 1'b0;
      cow_switched_q <= 1'b0;
      lost_q <= 1'b0;
      shared_q <= 1'b0;
      reserved_q <= '0;
      taken_q <= '0;
      new_taken_q <= '0;
      undone_q <= '0;
      look_issue_q <= '0;
      look_resp_q <= '0;
      look_hi_q <= '0;
      dec_issue_q <= '0;
      dec_hi_q <= '0;
      look_after_q <= KV_IDLE;
      dec_after_q <= KV_IDLE;
      window_ok_q <= '0;
      recall_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      recall_valid_q <= recall_read;

      // Clear the job state at the start, then record transfer and table errors
      if (job_take) begin
        err_q <= 1'b0;
        look_err_q <= 1'b0;
        cow_taken_q <= 1'b0;
        cow_switched_q <= 1'b0;
        lost_q <= 1'b0;
        shared_q <= 1'b0;
        reserved_q <= '0;
        taken_q <= '0;
        new_taken_q <= '0;
        undone_q <= '0;
        window_ok_q <= '0;
      end else begin
        if (move_error_i || (bt_rsp_valid_i && bt_rsp_i.err && state_q != KV_LOOK)) begin
          err_q <= 1'b1;
        end

        // Fail the draft rows of a TREE that has already failed, so that a copy-on-write not yet
        // switched is undone. A failed TREE keeps only a copy committed before its failure.
        if (draft_abort) err_q <= 1'b1;
      end

      // Set up the window lookups and decrements of each job step
      if (state_q == KV_START) begin
        look_base_q <= block_t'(entry_q.length >> SlotW);
        if (is_append || is_draft) begin
          look_issue_q <= '0;
          look_resp_q <= '0;
          look_hi_q <= WinW'(1);
          look_after_q <= KV_LAST_COUNT;
        end else if (is_accept) begin
          look_issue_q <= '0;
          look_resp_q <= '0;
          look_hi_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
          look_after_q <= KV_MOVE;
        end else begin
          look_issue_q <= WinW'(entry_q.length[SlotW-1:0] != '0);
          look_resp_q <= WinW'(entry_q.length[SlotW-1:0] != '0);
          look_hi_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
          look_after_q <= KV_DEC;
          dec_issue_q <= WinW'(entry_q.length[SlotW-1:0] != '0);
          dec_hi_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
          dec_after_q <= KV_TRIMMED;
        end
      end

      if (state_q == KV_MOVE_DRAIN) begin
        dec_issue_q <= WinW'((PosW'(first_slot_q) + PosW'(accepted) + PosW'(PAGE_TOKENS - 1)) >>
                             SlotW);
        dec_hi_q <= span_blocks_q;
        dec_after_q <= KV_TRIMMED;
      end

      if (state_q == KV_UNDO_PAGES) begin
        if (is_draft) begin
          dec_issue_q <= WinW'(partial_q);
          dec_hi_q <= WinW'(partial_q) + WinW'(new_taken_q);
          dec_after_q <= KV_UNDONE;
        end else if (undo_left != '0) begin
          recall_base_q <= undone_q;
          window_ok_q <= '0;
          look_base_q <= block_t'(new_first_q + undone_q);
          look_issue_q <= '0;
          look_resp_q <= '0;
          look_hi_q <= (undo_left > BlockCountW'(WINDOW)) ? WinW'(WINDOW) : WinW'(undo_left);
          undone_q <= undone_q +
              ((undo_left > BlockCountW'(WINDOW)) ? BlockCountW'(WINDOW) : undo_left);
          look_after_q <= KV_DEC;
          dec_issue_q <= '0;
          dec_hi_q <= (undo_left > BlockCountW'(WINDOW)) ? WinW'(WINDOW) : WinW'(undo_left);
          dec_after_q <= KV_UNDO_PAGES;
        end
      end

      // Look up pages of the window
      if (state_q == KV_LOOK) begin
        if (bt_take) look_issue_q <= look_issue_q + 1'b1;
        if (bt_rsp_valid_i) begin
          look_resp_q <= look_resp_q + 1'b1;
          window_ok_q[look_resp_q] <= !bt_rsp_i.err;
          if (bt_rsp_i.err) look_err_q <= 1'b1;
        end
      end

      // Recall kept pages of the window
      if (state_q == KV_RECALL) begin
        if (recall_read) look_issue_q <= look_issue_q + 1'b1;
        if (recall_valid_q) begin
          look_resp_q <= look_resp_q + 1'b1;
          window_ok_q[look_resp_q] <= 1'b1;
        end
      end
      if (state_q == KV_START && is_release) begin
        window_ok_q <= '1;
      end

      // Release pages of the window
      if (state_q == KV_DEC && (cnt_take || dec_skip)) begin
        dec_issue_q <= dec_issue_q + 1'b1;
      end

      // Copy-on-write of the partial last page
      if (state_q == KV_LAST_COUNT_WAIT && cnt_rsp_valid_i) begin
        shared_q <= (cnt_rsp_i.count > count_t'(1));
      end
      if (state_q == KV_RESERVE_WAIT && rsv_rsp_valid_i && rsv_rsp_i.status == ST_OK) begin
        reserved_q <= need_pages;
      end
      if (take_rsp_valid_i) begin
        taken_q <= taken_q + 1'b1;
      end
      if (state_q == KV_COW_TAKE_WAIT && take_rsp_valid_i) begin
        cow_taken_q <= 1'b1;
      end
      if (state_q == KV_COW_SWITCH_WAIT && bt_rsp_valid_i && !bt_rsp_i.err) begin
        cow_switched_q <= 1'b1;
      end
      if (state_q == KV_TAKE_WAIT && take_rsp_valid_i && is_draft) begin
        window_ok_q[WinW'(partial_q)+WinW'(new_taken_q)] <= 1'b1;
      end
      if (state_q == KV_TABLE_WAIT && bt_rsp_valid_i) begin
        if (bt_rsp_i.err) begin
          lost_q <= 1'b1;
        end else begin
          new_taken_q <= new_taken_q + 1'b1;
        end
      end
    end
  end

  // Datapath registers of the job steps
  always_ff @(posedge clk_i) begin
    if (job_take) begin
      key_q   <= job_key_i;
      value_q <= job_value_i;
    end
    if (state_q == KV_START) begin
      pos_q <= entry_q.length;
      rem_q <= count_q;
    end
    if (state_q == KV_LOOK && bt_rsp_valid_i) begin
      window_q[look_resp_q] <= bt_rsp_i.page;
    end
    if (state_q == KV_RECALL && recall_valid_q) begin
      window_q[look_resp_q] <= recall_page;
    end
    if (state_q == KV_START && is_release) begin
      window_q <= kept_pages;
    end
    if (state_q == KV_COW_TAKE_WAIT && take_rsp_valid_i) begin
      cow_page_q <= take_rsp_i;
    end
    if (state_q == KV_COW_DEC_WAIT && cnt_rsp_valid_i) begin
      window_q[0] <= cow_page_q;
    end
    if (state_q == KV_TAKE_WAIT && take_rsp_valid_i) begin
      page_q <= take_rsp_i;
      if (is_draft) window_q[WinW'(partial_q)+WinW'(new_taken_q)] <= take_rsp_i;
    end
    if (state_q == KV_BLOCK && is_append && pos_q[SlotW-1:0] != '0) begin
      page_q <= window_q[0];
    end
    if (state_q == KV_RUN && run_ready) begin
      pos_q   <= pos_q + len_t'(run_rows);
      rem_q   <= rem_q - len_t'(run_rows);
      key_q   <= key_q + (addr_t'(run_rows) << RowShift);
      value_q <= value_q + (addr_t'(run_rows) << RowShift);
    end
  end

  assign draft_valid_o = (state_q == KV_PUSH);
  assign draft_seq_o = seq_q;
  assign draft_first_slot_o = first_slot_q;
  assign draft_nodes_o = count_q[NODE_CNT_W-1:0];
  assign draft_key_o = key_q;
  assign draft_value_o = value_q;
  assign draft_pages_o = window_q;

  yr_kv_write_run u_run (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pool_base_i    (pool_base_i),
      .run_valid_i    (run_valid),
      .run_ready_o    (run_ready),
      .run_src_pool_i (run_src_pool),
      .run_src_key_i  (key_q),
      .run_src_value_i(value_q),
      .run_src_page_i (run_src_page),
      .run_src_slot_i (run_src_slot),
      .run_dst_page_i (run_dst_page),
      .run_dst_slot_i (run_dst_slot),
      .run_rows_i     (run_rows_out),
      .chunk_valid_o  (chunk_valid_o),
      .chunk_ready_i  (chunk_ready_i),
      .chunk_src_o    (chunk_src_o),
      .chunk_dst_o    (chunk_dst_o),
      .chunk_rows_m1_o(chunk_rows_m1_o),
      .idle_o         (run_idle)
  );

  // Only the count of a read is used, the flags of a decrement are the allocator's
  logic unused_count_fields;

  assign unused_count_fields = ^{cnt_rsp_i.page, cnt_rsp_i.owner, cnt_rsp_i.overflow,
                                 cnt_rsp_i.released, cnt_rsp_i.deferred};

  // Checks
  `YR_ASSERT_STABLE(a_bt_stable, bt_req_valid_o, bt_req_ready_i, bt_req_o)
  `YR_ASSERT_STABLE(a_rsv_stable, rsv_valid_o, rsv_ready_i, rsv_req_o)
  `YR_ASSERT_STABLE(a_take_stable, take_valid_o, take_ready_i, take_req_o)
  `YR_ASSERT_STABLE(a_cnt_stable, cnt_valid_o, cnt_ready_i, cnt_req_o)
  `YR_ASSERT_STABLE(a_upd_stable, upd_valid_o, upd_ready_i, upd_o)
  `YR_ASSERT_STABLE(a_report_stable, report_valid_o, report_ready_i, {
                    report_status_o, report_length_o, report_event_o})
  `YR_ASSERT_STABLE(a_draft_stable, draft_valid_o, draft_ready_i, {draft_seq_o, draft_first_slot_o,
                                                                   draft_nodes_o, draft_key_o,
                                                                   draft_value_o, draft_pages_o})
  `YR_ASSERT_NEVER(a_take_unreserved, take_take && (taken_q >= reserved_q))
  `YR_ASSERT_NEVER(a_release_over,
                   rsv_valid_o && rsv_req_o.op == RSV_RELEASE && (reserved_q < taken_q))
  `YR_ASSERT_NEVER(a_bt_rsp_unowned, bt_rsp_valid_i && (bt_out_q == '0))
  `YR_ASSERT_NEVER(a_cnt_rsp_unowned, cnt_rsp_valid_i && (cnt_out_q == '0))
  `YR_ASSERT_NEVER(a_take_rsp_unowned,
                   take_rsp_valid_i && !(state_q == KV_TAKE_WAIT || state_q == KV_COW_TAKE_WAIT))
  `YR_ASSERT_NEVER(a_rsv_rsp_unowned,
                   rsv_rsp_valid_i && !(state_q == KV_RESERVE_WAIT || state_q == KV_RELEASE_WAIT))
  `YR_ASSERT_NEVER(a_window_overrun, (state_q == KV_LOOK) && (look_hi_q > WinW'(WINDOW)))
  `YR_ASSERT_NEVER(a_bt_overflow, bt_take && (bt_out_q == '1))
  `YR_ASSERT_NEVER(a_cnt_overflow, cnt_take && (cnt_out_q == '1))
  `YR_ASSERT_KNOWN(a_state_known, state_q)

endmodule
