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

  typedef enum logic [5:0] {
    S_IDLE,
    S_START,
    S_LOOK,
    S_DEC,
    S_LAST_COUNT,
    S_LAST_COUNT_WAIT,
    S_RESERVE,
    S_RESERVE_WAIT,
    S_COW_TAKE,
    S_COW_TAKE_WAIT,
    S_COW_COPY,
    S_COW_DRAIN,
    S_COW_SWITCH,
    S_COW_SWITCH_WAIT,
    S_COW_DEC,
    S_COW_DEC_WAIT,
    S_BLOCK,
    S_TAKE,
    S_TAKE_WAIT,
    S_TABLE,
    S_TABLE_WAIT,
    S_RUN,
    S_DRAIN,
    S_MOVE,
    S_MOVE_RUN,
    S_MOVE_DRAIN,
    S_TRIMMED,
    S_UNDO,
    S_UNDO_COW,
    S_UNDO_COW_WAIT,
    S_UNDO_LOST,
    S_UNDO_LOST_WAIT,
    S_UNDO_PAGES,
    S_UNDONE,
    S_RELEASE,
    S_RELEASE_WAIT,
    S_UPDATE,
    S_REPORT,
    S_PUSH
  } state_e;

  logic   run_q;
  state_e state_q;
  state_e state_d;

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

  assign job_ready_o = run_q && (state_q == S_IDLE);
  assign job_take = job_valid_i && job_ready_o;
  assign is_append = !SCRATCH && !trim_q;
  assign is_accept = !SCRATCH && trim_q;
  assign is_draft = SCRATCH && !trim_q;
  assign is_release = SCRATCH && trim_q;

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
    if (state_q == S_START) begin
      first_slot_q <= entry_q.length[SlotW-1:0];
      partial_q <= (entry_q.length[SlotW-1:0] != '0);
      base_block_q <= block_t'(entry_q.length >> SlotW);
      write_end_q <= len_t'(write_end);
      new_first_q <= BlockCountW'(((LEN_W + 1)'(entry_q.length) + (LEN_W + 1)'(PAGE_TOKENS - 1)) >>
                                  SlotW);
      span_blocks_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
    end
    if (state_q == S_LAST_COUNT) begin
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

  // Page window: entry i holds the page of block base + i
  function automatic page_t window_page(page_t [WINDOW-1:0] pages, logic [PosW-1:0] index);
    window_page = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (index == PosW'(i)) window_page = pages[i];
    end
  endfunction

  page_t [WINDOW-1:0] window_q;
  logic [WINDOW-1:0] window_ok_q;
  logic [WinW-1:0] look_hi_q;
  logic [WinW-1:0] look_issue_q;
  logic [WinW-1:0] look_resp_q;
  block_t look_base_q;
  logic look_err_q;
  state_e look_after_q;
  logic [WinW-1:0] dec_hi_q;
  logic [WinW-1:0] dec_issue_q;
  state_e dec_after_q;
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
        .step_i      (state_q == S_MOVE && !look_err_q),
        .close_i     (state_q == S_MOVE_RUN && run_ready),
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
  status_e end_status_q;
  len_t end_report_length_q;
  logic upd_fields_q;
  logic upd_lock_q;
  logic [NODE_CNT_W-1:0] upd_draft_q;
  len_t upd_length_q;

  // Step the job
  always_comb begin
    state_d = state_q;
    finish = 1'b0;
    finish_status = ST_OK;

    unique case (state_q)
      S_IDLE: if (job_take) state_d = S_START;

      S_START: begin
        if (is_append || is_draft) begin
          state_d = (entry_q.length[SlotW-1:0] != '0) ? S_LOOK : S_LAST_COUNT;
        end else if (is_accept && entry_q.draft == '0) begin
          finish = 1'b1;
        end else begin
          state_d = S_LOOK;
        end
      end

      S_LOOK: if (look_done) state_d = look_after_q;

      S_DEC: if (dec_done) state_d = dec_after_q;

      S_LAST_COUNT: begin
        if (look_err_q) begin
          finish = 1'b1;
          finish_status = ST_AXI_ERROR;
        end else if (partial_q) begin
          state_d = cnt_take ? S_LAST_COUNT_WAIT : S_LAST_COUNT;
        end else begin
          state_d = S_RESERVE;
        end
      end

      S_LAST_COUNT_WAIT: if (cnt_rsp_valid_i) state_d = S_RESERVE;

      S_RESERVE: begin
        if (need_pages == '0) begin
          state_d = S_BLOCK;
        end else if (rsv_valid_o && rsv_ready_i) begin
          state_d = S_RESERVE_WAIT;
        end
      end

      S_RESERVE_WAIT: begin
        if (rsv_rsp_valid_i) begin
          if (rsv_rsp_i.status != ST_OK) begin
            finish = 1'b1;
            finish_status = rsv_rsp_i.status;
          end else begin
            state_d = shared_q ? S_COW_TAKE : S_BLOCK;
          end
        end
      end

      S_COW_TAKE: if (take_take) state_d = S_COW_TAKE_WAIT;
      S_COW_TAKE_WAIT: if (take_rsp_valid_i) state_d = S_COW_COPY;
      S_COW_COPY: if (run_valid && run_ready) state_d = S_COW_DRAIN;
      S_COW_DRAIN: if (run_idle && !move_busy_i) state_d = err_q ? S_UNDO : S_COW_SWITCH;
      S_COW_SWITCH: if (bt_take) state_d = S_COW_SWITCH_WAIT;
      // An entry write that fails has not switched the table, so the copy is undone
      S_COW_SWITCH_WAIT: if (bt_rsp_valid_i) state_d = bt_rsp_i.err ? S_UNDO : S_COW_DEC;
      S_COW_DEC: if (cnt_take) state_d = S_COW_DEC_WAIT;
      S_COW_DEC_WAIT: if (cnt_rsp_valid_i) state_d = S_BLOCK;

      S_BLOCK: begin
        if (err_q || (is_append && rem_q == '0) || (is_draft && new_taken_q == new_blocks_q)) begin
          state_d = S_DRAIN;
        end else if (is_append && pos_q[SlotW-1:0] != '0) begin
          state_d = S_RUN;
        end else begin
          state_d = S_TAKE;
        end
      end

      S_TAKE: if (take_take) state_d = S_TAKE_WAIT;
      S_TAKE_WAIT: if (take_rsp_valid_i) state_d = S_TABLE;
      S_TABLE: if (bt_take) state_d = S_TABLE_WAIT;

      // A failed entry write leaves the page out of the table, so it is released on its own
      S_TABLE_WAIT: begin
        if (bt_rsp_valid_i) begin
          if (bt_rsp_i.err) begin
            state_d = S_DRAIN;
          end else begin
            state_d = is_append ? S_RUN : S_BLOCK;
          end
        end
      end
      S_RUN: if (run_valid && run_ready) state_d = S_BLOCK;

      S_DRAIN: begin
        if (run_idle && !move_busy_i && bt_out_q == '0) begin
          if (err_q) begin
            state_d = S_UNDO;
          end else begin
            finish = 1'b1;
          end
        end
      end

      S_MOVE: begin
        if (look_err_q) begin
          finish = 1'b1;
          finish_status = ST_AXI_ERROR;
        end else if (path_issue) begin
          state_d = S_MOVE_RUN;
        end else if (!path_more) begin
          state_d = S_MOVE_DRAIN;
        end
      end

      S_MOVE_RUN: if (run_valid && run_ready) state_d = S_MOVE;

      S_MOVE_DRAIN: begin
        if (run_idle && !move_busy_i) begin
          if (err_q) begin
            finish = 1'b1;
            finish_status = ST_AXI_ERROR;
          end else begin
            state_d = S_DEC;
          end
        end
      end

      S_TRIMMED: begin
        finish = 1'b1;
        finish_status = look_err_q ? ST_AXI_ERROR : ST_OK;
      end

      S_UNDONE: begin
        finish = 1'b1;
        finish_status = ST_AXI_ERROR;
      end

      S_UNDO: begin
        if (cow_taken_q && !cow_switched_q) begin
          state_d = S_UNDO_COW;
        end else begin
          state_d = lost_q ? S_UNDO_LOST : S_UNDO_PAGES;
        end
      end
      S_UNDO_COW: if (cnt_take) state_d = S_UNDO_COW_WAIT;
      S_UNDO_COW_WAIT: if (cnt_rsp_valid_i) state_d = lost_q ? S_UNDO_LOST : S_UNDO_PAGES;
      S_UNDO_LOST: if (cnt_take) state_d = S_UNDO_LOST_WAIT;
      S_UNDO_LOST_WAIT: if (cnt_rsp_valid_i) state_d = S_UNDO_PAGES;

      // Release new pages through their table entries, a window at a time
      S_UNDO_PAGES: begin
        if (is_draft) begin
          state_d = S_DEC;
        end else if (undo_left == '0) begin
          finish = 1'b1;
          finish_status = ST_AXI_ERROR;
        end else begin
          state_d = S_LOOK;
        end
      end

      S_RELEASE: begin
        if (reserved_q == taken_q) begin
          state_d = (upd_fields_q || upd_lock_q) ? S_UPDATE : S_REPORT;
        end else if (rsv_valid_o && rsv_ready_i) begin
          state_d = S_RELEASE_WAIT;
        end
      end

      S_RELEASE_WAIT: begin
        if (rsv_rsp_valid_i) state_d = (upd_fields_q || upd_lock_q) ? S_UPDATE : S_REPORT;
      end

      S_UPDATE: if (upd_ready_i) state_d = S_REPORT;

      S_REPORT: begin
        if (report_ready_i) begin
          state_d = (is_draft && end_status_q == ST_OK) ? S_PUSH : S_IDLE;
        end
      end

      S_PUSH: if (draft_ready_i) state_d = S_IDLE;

      default: state_d = S_IDLE;
    endcase

    if (finish) state_d = S_RELEASE;
  end

  // Registers of the job steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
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
      look_after_q <= S_IDLE;
      dec_after_q <= S_IDLE;
      window_ok_q <= '0;
    end else begin
      state_q <= state_d;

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
        if (move_error_i || (bt_rsp_valid_i && bt_rsp_i.err && state_q != S_LOOK)) begin
          err_q <= 1'b1;
        end
      end

      // Set up the window lookups and decrements of each job step
      if (state_q == S_START) begin
        look_base_q <= block_t'(entry_q.length >> SlotW);
        if (is_append || is_draft) begin
          look_issue_q <= '0;
          look_resp_q <= '0;
          look_hi_q <= WinW'(1);
          look_after_q <= S_LAST_COUNT;
        end else if (is_accept) begin
          look_issue_q <= '0;
          look_resp_q <= '0;
          look_hi_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
          look_after_q <= S_MOVE;
        end else begin
          look_issue_q <= WinW'(entry_q.length[SlotW-1:0] != '0);
          look_resp_q <= WinW'(entry_q.length[SlotW-1:0] != '0);
          look_hi_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
          look_after_q <= S_DEC;
          dec_issue_q <= WinW'(entry_q.length[SlotW-1:0] != '0);
          dec_hi_q <= WinW'((span + PosW'(PAGE_TOKENS - 1)) >> SlotW);
          dec_after_q <= S_TRIMMED;
        end
      end

      if (state_q == S_MOVE_DRAIN) begin
        dec_issue_q <= WinW'((PosW'(first_slot_q) + PosW'(accepted) + PosW'(PAGE_TOKENS - 1)) >>
                             SlotW);
        dec_hi_q <= span_blocks_q;
        dec_after_q <= S_TRIMMED;
      end

      if (state_q == S_UNDO_PAGES) begin
        if (is_draft) begin
          dec_issue_q <= WinW'(partial_q);
          dec_hi_q <= WinW'(partial_q) + WinW'(new_taken_q);
          dec_after_q <= S_UNDONE;
        end else if (undo_left != '0) begin
          look_base_q <= block_t'(new_first_q + undone_q);
          look_issue_q <= '0;
          look_resp_q <= '0;
          look_hi_q <= (undo_left > BlockCountW'(WINDOW)) ? WinW'(WINDOW) : WinW'(undo_left);
          undone_q <= undone_q +
              ((undo_left > BlockCountW'(WINDOW)) ? BlockCountW'(WINDOW) : undo_left);
          look_after_q <= S_DEC;
          dec_issue_q <= '0;
          dec_hi_q <= (undo_left > BlockCountW'(WINDOW)) ? WinW'(WINDOW) : WinW'(undo_left);
          dec_after_q <= S_UNDO_PAGES;
        end
      end

      // Look up pages of the window
      if (state_q == S_LOOK) begin
        if (bt_take) look_issue_q <= look_issue_q + 1'b1;
        if (bt_rsp_valid_i) begin
          look_resp_q <= look_resp_q + 1'b1;
          window_ok_q[look_resp_q] <= !bt_rsp_i.err;
          if (bt_rsp_i.err) look_err_q <= 1'b1;
        end
      end

      // Release pages of the window
      if (state_q == S_DEC && (cnt_take || dec_skip)) begin
        dec_issue_q <= dec_issue_q + 1'b1;
      end

      // Copy-on-write of the partial last page
      if (state_q == S_LAST_COUNT_WAIT && cnt_rsp_valid_i) begin
        shared_q <= (cnt_rsp_i.count > count_t'(1));
      end
      if (state_q == S_RESERVE_WAIT && rsv_rsp_valid_i && rsv_rsp_i.status == ST_OK) begin
        reserved_q <= need_pages;
      end
      if (take_rsp_valid_i) begin
        taken_q <= taken_q + 1'b1;
      end
      if (state_q == S_COW_TAKE_WAIT && take_rsp_valid_i) begin
        cow_taken_q <= 1'b1;
      end
      if (state_q == S_COW_SWITCH_WAIT && bt_rsp_valid_i && !bt_rsp_i.err) begin
        cow_switched_q <= 1'b1;
      end
      if (state_q == S_TAKE_WAIT && take_rsp_valid_i && is_draft) begin
        window_ok_q[WinW'(partial_q)+WinW'(new_taken_q)] <= 1'b1;
      end
      if (state_q == S_TABLE_WAIT && bt_rsp_valid_i) begin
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
    if (state_q == S_START) begin
      pos_q <= entry_q.length;
      rem_q <= count_q;
    end
    if (state_q == S_LOOK && bt_rsp_valid_i) begin
      window_q[look_resp_q] <= bt_rsp_i.page;
    end
    if (state_q == S_COW_TAKE_WAIT && take_rsp_valid_i) begin
      cow_page_q <= take_rsp_i;
    end
    if (state_q == S_COW_DEC_WAIT && cnt_rsp_valid_i) begin
      window_q[0] <= cow_page_q;
    end
    if (state_q == S_TAKE_WAIT && take_rsp_valid_i) begin
      page_q <= take_rsp_i;
      if (is_draft) window_q[WinW'(partial_q)+WinW'(new_taken_q)] <= take_rsp_i;
    end
    if (state_q == S_BLOCK && is_append && pos_q[SlotW-1:0] != '0) begin
      page_q <= window_q[0];
    end
    if (state_q == S_RUN && run_ready) begin
      pos_q   <= pos_q + len_t'(run_rows);
      rem_q   <= rem_q - len_t'(run_rows);
      key_q   <= key_q + (addr_t'(run_rows) << RowShift);
      value_q <= value_q + (addr_t'(run_rows) << RowShift);
    end
  end

  // Choose the outcome when the job finishes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_status_q <= ST_OK;
      upd_fields_q <= 1'b0;
      upd_lock_q   <= 1'b0;
    end else if (finish) begin
      end_status_q <= finish_status;
      upd_fields_q <= (finish_status == ST_OK) || is_release;
      upd_lock_q   <= !SCRATCH;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      upd_draft_q <= (is_draft && finish_status == ST_OK) ? count_q[NODE_CNT_W-1:0] : '0;
      if (finish_status != ST_OK || is_draft || is_release) begin
        upd_length_q <= entry_q.length;
        end_report_length_q <= entry_q.length;
      end else if (is_accept) begin
        upd_length_q <= entry_q.length + len_t'(accepted);
        end_report_length_q <= entry_q.length + len_t'(accepted);
      end else begin
        upd_length_q <= write_end_q;
        end_report_length_q <= write_end_q;
      end
    end
  end

  // Requests on the shared ports
  always_comb begin
    bt_req_valid_o = 1'b0;
    bt_req_o = '0;
    bt_req_o.seq = seq_q;
    bt_req_o.slot = entry_q.slot;
    unique case (state_q)
      S_LOOK: begin
        bt_req_valid_o = (look_issue_q != look_hi_q);
        bt_req_o.block = look_base_q + block_t'(look_issue_q);
      end
      S_COW_SWITCH: begin
        bt_req_valid_o = 1'b1;
        bt_req_o.write = 1'b1;
        bt_req_o.block = base_block_q;
        bt_req_o.page  = cow_page_q;
      end
      S_TABLE: begin
        bt_req_valid_o = 1'b1;
        bt_req_o.write = 1'b1;
        bt_req_o.no_fill = (take_block[SlotW-1:0] == '0);
        bt_req_o.block = take_block;
        bt_req_o.page = page_q;
      end
      default: ;
    endcase
  end

  always_comb begin
    rsv_valid_o = 1'b0;
    rsv_req_o.op = RSV_RESERVE;
    rsv_req_o.tenant = tenant_q;
    rsv_req_o.pages = need_pages;
    if (state_q == S_RESERVE) begin
      rsv_valid_o = (need_pages != '0);
    end else if (state_q == S_RELEASE) begin
      rsv_valid_o = (reserved_q != taken_q);
      rsv_req_o.op = RSV_RELEASE;
      rsv_req_o.pages = reserved_q - taken_q;
    end
  end

  assign take_valid_o = (state_q == S_COW_TAKE) || (state_q == S_TAKE);
  assign take_req_o.tenant = tenant_q;
  assign take_req_o.list = alloc_list(
      entry_q.list_offset,
      (state_q == S_COW_TAKE) ? base_block_q[LIST_W-1:0] : take_block[LIST_W-1:0]
  );

  always_comb begin
    cnt_valid_o = 1'b0;
    cnt_req_o.op = CNT_DEC;
    cnt_req_o.page = window_q[0];
    unique case (state_q)
      S_LAST_COUNT: begin
        cnt_valid_o  = partial_q && !look_err_q;
        cnt_req_o.op = CNT_READ;
      end
      S_COW_DEC: cnt_valid_o = 1'b1;
      S_UNDO_COW: begin
        cnt_valid_o = 1'b1;
        cnt_req_o.page = cow_page_q;
      end
      S_UNDO_LOST: begin
        cnt_valid_o = 1'b1;
        cnt_req_o.page = page_q;
      end
      S_DEC: begin
        cnt_valid_o = (dec_issue_q != dec_hi_q) && dec_ok;
        cnt_req_o.page = window_page(window_q, PosW'(dec_issue_q));
      end
      default:   ;
    endcase
  end

  always_comb begin
    upd_valid_o = (state_q == S_UPDATE);
    upd_o = '0;
    upd_o.seq = seq_q;
    upd_o.unless_draining = is_release;
    upd_o.write_fields = upd_fields_q;
    upd_o.write_lock = upd_lock_q;
    upd_o.entry = entry_q;
    upd_o.entry.lock = LOCK_IDLE;
    upd_o.entry.length = upd_length_q;
    upd_o.entry.draft = upd_draft_q;
  end

  assign report_valid_o = (state_q == S_REPORT);
  assign report_status_o = end_status_q;
  assign report_length_o = end_report_length_q;
  assign report_event_o = is_release ? SCRATCH_RELEASED : SCRATCH_RESERVED;

  assign draft_valid_o = (state_q == S_PUSH);
  assign draft_seq_o = seq_q;
  assign draft_first_slot_o = first_slot_q;
  assign draft_nodes_o = count_q[NODE_CNT_W-1:0];
  assign draft_key_o = key_q;
  assign draft_value_o = value_q;
  assign draft_pages_o = window_q;

  // Row runs: APPEND pages, the copy-on-write copy and ACCEPT moves
  logic run_src_pool;
  page_t run_src_page;
  logic [SlotW-1:0] run_src_slot;
  page_t run_dst_page;
  logic [SlotW-1:0] run_dst_slot;
  logic [RowsW-1:0] run_rows_out;

  always_comb begin
    run_valid = 1'b0;
    run_src_pool = 1'b1;
    run_src_page = window_q[0];
    run_src_slot = '0;
    run_dst_page = cow_page_q;
    run_dst_slot = '0;
    run_rows_out = RowsW'(first_slot_q);
    unique case (state_q)
      S_COW_COPY: run_valid = 1'b1;
      S_RUN: begin
        run_valid = 1'b1;
        run_src_pool = 1'b0;
        run_dst_page = page_q;
        run_dst_slot = pos_q[SlotW-1:0];
        run_rows_out = run_rows;
      end
      S_MOVE_RUN: begin
        run_valid = 1'b1;
        run_src_page = window_page(window_q, PosW'(src_pos[PosW-1:SlotW]));
        run_src_slot = src_pos[SlotW-1:0];
        run_dst_page = window_page(window_q, PosW'(dst_pos[PosW-1:SlotW]));
        run_dst_slot = dst_pos[SlotW-1:0];
        run_rows_out = move_rows;
      end
      default: ;
    endcase
  end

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
                   take_rsp_valid_i && !(state_q == S_TAKE_WAIT || state_q == S_COW_TAKE_WAIT))
  `YR_ASSERT_NEVER(a_rsv_rsp_unowned,
                   rsv_rsp_valid_i && !(state_q == S_RESERVE_WAIT || state_q == S_RELEASE_WAIT))
  `YR_ASSERT_NEVER(a_window_overrun, (state_q == S_LOOK) && (look_hi_q > WinW'(WINDOW)))
  `YR_ASSERT_NEVER(a_bt_overflow, bt_take && (bt_out_q == '1))
  `YR_ASSERT_NEVER(a_cnt_overflow, cnt_take && (cnt_out_q == '1))
  `YR_ASSERT_KNOWN(a_state_known, state_q)

endmodule
