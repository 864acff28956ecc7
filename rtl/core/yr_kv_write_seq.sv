// KV write job sequencer

`include "yr_assert.svh"

module yr_kv_write_seq
  import yr_pkg::*;
#(
    parameter bit SCRATCH = 1'b0,
    parameter int unsigned WINDOW = 5,
    localparam int unsigned WinW = $clog2(WINDOW + 1),
    localparam int unsigned BlockCountW = BLOCK_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Job state
    input kv_step_e                        state_i,
    input logic                            job_take_i,
    input logic                            is_append_i,
    input logic                            is_accept_i,
    input logic                            is_draft_i,
    input logic                            is_release_i,
    input tenant_t                         tenant_i,
    input seq_t                            seq_i,
    input seq_entry_t                      entry_i,
    input logic                            partial_i,
    input logic                            shared_i,
    input logic                            err_i,
    input logic                            bt_idle_i,
    input logic                            look_err_i,
    input logic                            lost_i,
    input logic                            cow_taken_i,
    input logic                            cow_switched_i,
    input logic       [SLOT_IN_PAGE_W-1:0] pos_slot_i,
    input len_t                            rem_i,
    input block_t                          base_block_i,
    input block_t                          take_block_i,
    input logic       [   BlockCountW-1:0] new_blocks_i,
    input logic       [   BlockCountW-1:0] new_taken_i,
    input logic       [   BlockCountW-1:0] undo_left_i,
    input logic       [  POOL_PAGES_W-1:0] need_pages_i,
    input logic       [  POOL_PAGES_W-1:0] reserved_i,
    input logic       [  POOL_PAGES_W-1:0] taken_i,
    input page_t                           page_i,
    input page_t                           cow_page_i,
    input page_t      [        WINDOW-1:0] window_i,
    input logic       [SLOT_IN_PAGE_W-1:0] first_slot_i,
    input logic       [    NODE_CNT_W-1:0] nodes_i,
    input len_t                            write_end_i,
    input logic       [    NODE_CNT_W-1:0] accepted_i,
    input logic       [  SLOT_IN_PAGE_W:0] run_rows_i,
    input logic       [      NODE_CNT_W:0] src_pos_i,
    input logic       [      NODE_CNT_W:0] dst_pos_i,
    input logic       [  SLOT_IN_PAGE_W:0] move_rows_i,

    // Window lookups, decrements and recalls
    input logic     [WinW-1:0] look_issue_i,
    input logic     [WinW-1:0] look_hi_i,
    input block_t              look_base_i,
    input logic                look_done_i,
    input kv_step_e            look_after_i,
    input logic     [WinW-1:0] dec_issue_i,
    input logic     [WinW-1:0] dec_hi_i,
    input logic                dec_ok_i,
    input logic                dec_done_i,
    input kv_step_e            dec_after_i,
    input logic                recall_done_i,

    // Row runs and ACCEPT moves
    output logic                       run_valid_o,
    output logic                       run_src_pool_o,
    output page_t                      run_src_page_o,
    output logic  [SLOT_IN_PAGE_W-1:0] run_src_slot_o,
    output page_t                      run_dst_page_o,
    output logic  [SLOT_IN_PAGE_W-1:0] run_dst_slot_o,
    output logic  [  SLOT_IN_PAGE_W:0] run_rows_o,
    input  logic                       run_ready_i,
    input  logic                       run_idle_i,
    input  logic                       move_busy_i,
    input  logic                       path_issue_i,
    input  logic                       path_more_i,

    // Outcome
    output logic           upd_valid_o,
    output seq_upd_t       upd_o,
    input  logic           upd_ready_i,
    output logic           report_valid_o,
    output status_e        report_status_o,
    output len_t           report_length_o,
    output scratch_event_e report_event_o,
    input  logic           report_ready_i,
    input  logic           draft_ready_i,
    output kv_step_e       next_state_o,
    output logic           finish_o,
    output status_e        finish_status_o,

    // Requests
    output logic         bt_req_valid_o,
    output bt_req_t      bt_req_o,
    input  logic         bt_req_ready_i,
    input  logic         bt_rsp_valid_i,
    input  bt_rsp_t      bt_rsp_i,
    output logic         rsv_valid_o,
    output reserve_req_t rsv_req_o,
    input  logic         rsv_ready_i,
    input  logic         rsv_rsp_valid_i,
    input  reserve_rsp_t rsv_rsp_i,
    output logic         take_valid_o,
    output alloc_req_t   take_req_o,
    input  logic         take_ready_i,
    input  logic         take_rsp_valid_i,
    output logic         cnt_valid_o,
    output count_req_t   cnt_req_o,
    input  logic         cnt_ready_i,
    input  logic         cnt_rsp_valid_i
);

  localparam int unsigned SlotW = SLOT_IN_PAGE_W;
  localparam int unsigned PosW = NODE_CNT_W + 1;
  localparam int unsigned RowsW = SLOT_IN_PAGE_W + 1;

  // Page window: entry i holds the page of block base + i
  function automatic page_t window_page(page_t [WINDOW-1:0] pages, logic [PosW-1:0] index);
    window_page = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (index == PosW'(i)) window_page = pages[i];
    end
  endfunction

  page_t first_page;
  page_t dec_page;

  assign first_page = window_i[0];
  assign dec_page   = window_page(window_i, PosW'(dec_issue_i));

  // Outcome of the job, chosen when it finishes
  status_e end_status_q;
  len_t end_report_length_q;
  logic upd_fields_q;
  logic upd_lock_q;
  logic [NODE_CNT_W-1:0] upd_draft_q;
  len_t upd_length_q;


  // Order the table update and the report. A command's completion is handed over before its
  // sequence is unlocked, while draft rows are recorded before the scheduler hears of them.
  logic update_first;
  logic update_last;

  assign update_first = SCRATCH && (upd_fields_q || upd_lock_q);
  assign update_last  = !SCRATCH && (upd_fields_q || upd_lock_q);

  logic bt_take;
  logic cnt_take;
  logic take_take;
  logic run_valid;

  assign bt_take = bt_req_valid_o && bt_req_ready_i;
  assign cnt_take = cnt_valid_o && cnt_ready_i;
  assign take_take = take_valid_o && take_ready_i;
  assign run_valid = (state_i == KV_COW_COPY) || (state_i == KV_RUN) || (state_i == KV_MOVE_RUN);
  assign run_valid_o = run_valid;

  // Step the job
  always_comb begin
    next_state_o = state_i;
    finish_o = 1'b0;
    finish_status_o = ST_OK;

    unique case (state_i)
      KV_IDLE: if (job_take_i) next_state_o = KV_START;

      KV_START: begin
        if (is_append_i || is_draft_i) begin
          next_state_o = (entry_i.length[SlotW-1:0] != '0) ? KV_LOOK : KV_LAST_COUNT;
        end else if (is_accept_i && entry_i.draft == '0) begin
          finish_o = 1'b1;
        end else if (is_release_i) begin
          next_state_o = KV_DEC;
        end else begin
          next_state_o = KV_LOOK;
        end
      end

      KV_LOOK: if (look_done_i) next_state_o = look_after_i;

      KV_DEC: if (dec_done_i) next_state_o = dec_after_i;

      KV_LAST_COUNT: begin
        if (look_err_i) begin
          finish_o = 1'b1;
          finish_status_o = ST_AXI_ERROR;
        end else if (partial_i) begin
          next_state_o = cnt_take ? KV_LAST_COUNT_WAIT : KV_LAST_COUNT;
        end else begin
          next_state_o = KV_RESERVE;
        end
      end

      KV_LAST_COUNT_WAIT: if (cnt_rsp_valid_i) next_state_o = KV_RESERVE;

      KV_RESERVE: begin
        if (need_pages_i == '0) begin
          next_state_o = KV_BLOCK;
        end else if (rsv_valid_o && rsv_ready_i) begin
          next_state_o = KV_RESERVE_WAIT;
        end
      end

      KV_RESERVE_WAIT: begin
        if (rsv_rsp_valid_i) begin
          if (rsv_rsp_i.status != ST_OK) begin
            finish_o = 1'b1;
            finish_status_o = rsv_rsp_i.status;
          end else if (err_i) begin
            finish_o = 1'b1;
            finish_status_o = ST_AXI_ERROR;
          end else begin
            next_state_o = shared_i ? KV_COW_TAKE : KV_BLOCK;
          end
        end
      end

      KV_COW_TAKE: if (take_take) next_state_o = KV_COW_TAKE_WAIT;
      KV_COW_TAKE_WAIT: if (take_rsp_valid_i) next_state_o = KV_COW_COPY;
      KV_COW_COPY: if (run_valid && run_ready_i) next_state_o = KV_COW_DRAIN;
      KV_COW_DRAIN: if (run_idle_i && !move_busy_i) next_state_o = err_i ? KV_UNDO : KV_COW_SWITCH;
      KV_COW_SWITCH: if (bt_take) next_state_o = KV_COW_SWITCH_WAIT;
      // An entry write that fails has not switched the table, so the copy is undone
      KV_COW_SWITCH_WAIT: if (bt_rsp_valid_i) next_state_o = bt_rsp_i.err ? KV_UNDO : KV_COW_DEC;
      KV_COW_DEC: if (cnt_take) next_state_o = KV_COW_DEC_WAIT;
      KV_COW_DEC_WAIT: if (cnt_rsp_valid_i) next_state_o = KV_BLOCK;

      KV_BLOCK: begin
        if (err_i || (is_append_i && rem_i == '0) || (is_draft_i && new_taken_i == new_blocks_i)) begin
          next_state_o = KV_DRAIN;
        end else if (is_append_i && pos_slot_i != '0) begin
          next_state_o = KV_RUN;
        end else begin
          next_state_o = KV_TAKE;
        end
      end

      KV_TAKE: if (take_take) next_state_o = KV_TAKE_WAIT;
      KV_TAKE_WAIT: if (take_rsp_valid_i) next_state_o = KV_TABLE;
      KV_TABLE: if (bt_take) next_state_o = KV_TABLE_WAIT;

      // A failed entry write leaves the page out of the table, so it is released on its own
      KV_TABLE_WAIT: begin
        if (bt_rsp_valid_i) begin
          if (bt_rsp_i.err) begin
            next_state_o = KV_DRAIN;
          end else begin
            next_state_o = is_append_i ? KV_RUN : KV_BLOCK;
          end
        end
      end
      KV_RUN: if (run_valid && run_ready_i) next_state_o = KV_BLOCK;

      KV_DRAIN: begin
        if (run_idle_i && !move_busy_i && bt_idle_i) begin
          if (err_i) begin
            next_state_o = KV_UNDO;
          end else begin
            finish_o = 1'b1;
          end
        end
      end

      KV_MOVE: begin
        if (look_err_i) begin
          finish_o = 1'b1;
          finish_status_o = ST_AXI_ERROR;
        end else if (path_issue_i) begin
          next_state_o = KV_MOVE_RUN;
        end else if (!path_more_i) begin
          next_state_o = KV_MOVE_DRAIN;
        end
      end

      KV_MOVE_RUN: if (run_valid && run_ready_i) next_state_o = KV_MOVE;

      KV_MOVE_DRAIN: begin
        if (run_idle_i && !move_busy_i) begin
          if (err_i) begin
            finish_o = 1'b1;
            finish_status_o = ST_AXI_ERROR;
          end else begin
            next_state_o = KV_DEC;
          end
        end
      end

      KV_TRIMMED: begin
        finish_o = 1'b1;
        finish_status_o = look_err_i ? ST_AXI_ERROR : ST_OK;
      end

      KV_UNDONE: begin
        finish_o = 1'b1;
        finish_status_o = ST_AXI_ERROR;
      end

      KV_UNDO: begin
        if (cow_taken_i && !cow_switched_i) begin
          next_state_o = KV_UNDO_COW;
        end else begin
          next_state_o = lost_i ? KV_UNDO_LOST : KV_UNDO_PAGES;
        end
      end
      KV_UNDO_COW: if (cnt_take) next_state_o = KV_UNDO_COW_WAIT;
      KV_UNDO_COW_WAIT: if (cnt_rsp_valid_i) next_state_o = lost_i ? KV_UNDO_LOST : KV_UNDO_PAGES;
      KV_UNDO_LOST: if (cnt_take) next_state_o = KV_UNDO_LOST_WAIT;
      KV_UNDO_LOST_WAIT: if (cnt_rsp_valid_i) next_state_o = KV_UNDO_PAGES;

      // Release new pages a window at a time, from the pages kept when they were taken
      KV_UNDO_PAGES: begin
        if (is_draft_i) begin
          next_state_o = KV_DEC;
        end else if (undo_left_i == '0) begin
          finish_o = 1'b1;
          finish_status_o = ST_AXI_ERROR;
        end else begin
          next_state_o = KV_RECALL;
        end
      end

      KV_RECALL: if (recall_done_i) next_state_o = KV_DEC;

      KV_RELEASE: begin
        if (reserved_i == taken_i) begin
          next_state_o = update_first ? KV_UPDATE : KV_REPORT;
        end else if (rsv_valid_o && rsv_ready_i) begin
          next_state_o = KV_RELEASE_WAIT;
        end
      end

      KV_RELEASE_WAIT: begin
        if (rsv_rsp_valid_i) next_state_o = update_first ? KV_UPDATE : KV_REPORT;
      end

      KV_UPDATE: if (upd_ready_i) next_state_o = SCRATCH ? KV_REPORT : KV_IDLE;

      KV_REPORT: begin
        if (report_ready_i) begin
          if (update_last) begin
            next_state_o = KV_UPDATE;
          end else begin
            next_state_o = (is_draft_i && end_status_q == ST_OK) ? KV_PUSH : KV_IDLE;
          end
        end
      end

      KV_PUSH: if (draft_ready_i) next_state_o = KV_IDLE;

      default: next_state_o = KV_IDLE;
    endcase

    if (finish_o) next_state_o = KV_RELEASE;
  end

  // Requests on the shared ports
  always_comb begin
    bt_req_valid_o = 1'b0;
    bt_req_o = '0;
    bt_req_o.seq = seq_i;
    bt_req_o.slot = entry_i.slot;
    unique case (state_i)
      KV_LOOK: begin
        bt_req_valid_o = (look_issue_i != look_hi_i);
        bt_req_o.block = look_base_i + block_t'(look_issue_i);
      end
      KV_COW_SWITCH: begin
        bt_req_valid_o = 1'b1;
        bt_req_o.write = 1'b1;
        bt_req_o.block = base_block_i;
        bt_req_o.page  = cow_page_i;
      end
      KV_TABLE: begin
        bt_req_valid_o = 1'b1;
        bt_req_o.write = 1'b1;
        bt_req_o.no_fill = (take_block_i[SlotW-1:0] == '0);
        bt_req_o.block = take_block_i;
        bt_req_o.page = page_i;
      end
      default: ;
    endcase
  end

  always_comb begin
    rsv_valid_o = 1'b0;
    rsv_req_o.op = RSV_RESERVE;
    rsv_req_o.tenant = tenant_i;
    rsv_req_o.pages = need_pages_i;
    if (state_i == KV_RESERVE) begin
      rsv_valid_o = (need_pages_i != '0);
    end else if (state_i == KV_RELEASE) begin
      rsv_valid_o = (reserved_i != taken_i);
      rsv_req_o.op = RSV_RELEASE;
      rsv_req_o.pages = reserved_i - taken_i;
    end
  end

  assign take_valid_o = (state_i == KV_COW_TAKE) || (state_i == KV_TAKE);
  assign take_req_o.tenant = tenant_i;
  assign take_req_o.list = alloc_list(
      entry_i.list_offset,
      (state_i == KV_COW_TAKE) ? base_block_i[LIST_W-1:0] : take_block_i[LIST_W-1:0]
  );

  always_comb begin
    cnt_valid_o = 1'b0;
    cnt_req_o.op = CNT_DEC;
    cnt_req_o.page = first_page;
    unique case (state_i)
      KV_LAST_COUNT: begin
        cnt_valid_o  = partial_i && !look_err_i;
        cnt_req_o.op = CNT_READ;
      end
      KV_COW_DEC: cnt_valid_o = 1'b1;
      KV_UNDO_COW: begin
        cnt_valid_o = 1'b1;
        cnt_req_o.page = cow_page_i;
      end
      KV_UNDO_LOST: begin
        cnt_valid_o = 1'b1;
        cnt_req_o.page = page_i;
      end
      KV_DEC: begin
        cnt_valid_o = (dec_issue_i != dec_hi_i) && dec_ok_i;
        cnt_req_o.page = dec_page;
      end
      default: ;
    endcase
  end


  // Choose the outcome when the job finishes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_status_q <= ST_OK;
      upd_fields_q <= 1'b0;
      upd_lock_q   <= 1'b0;
    end else if (finish_o) begin
      end_status_q <= finish_status_o;
      upd_fields_q <= (finish_status_o == ST_OK) || is_release_i;
      upd_lock_q   <= !SCRATCH;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_o) begin
      upd_draft_q <= (is_draft_i && finish_status_o == ST_OK) ? nodes_i : '0;
      if (finish_status_o != ST_OK || is_draft_i || is_release_i) begin
        upd_length_q <= entry_i.length;
        end_report_length_q <= entry_i.length;
      end else if (is_accept_i) begin
        upd_length_q <= entry_i.length + len_t'(accepted_i);
        end_report_length_q <= entry_i.length + len_t'(accepted_i);
      end else begin
        upd_length_q <= write_end_i;
        end_report_length_q <= write_end_i;
      end
    end
  end

  always_comb begin
    upd_valid_o = (state_i == KV_UPDATE);
    upd_o = '0;
    upd_o.seq = seq_i;
    upd_o.unless_draining = is_release_i;
    upd_o.write_fields = upd_fields_q;
    upd_o.write_lock = upd_lock_q;
    upd_o.entry = entry_i;
    upd_o.entry.lock = LOCK_IDLE;
    upd_o.entry.length = upd_length_q;
    upd_o.entry.draft = upd_draft_q;
  end

  assign report_valid_o  = (state_i == KV_REPORT);
  assign report_status_o = end_status_q;
  assign report_length_o = end_report_length_q;
  assign report_event_o  = is_release_i ? SCRATCH_RELEASED : SCRATCH_RESERVED;

  // Row runs: APPEND pages, the copy-on-write copy and ACCEPT moves
  always_comb begin
    run_src_pool_o = 1'b1;
    run_src_page_o = window_i[0];
    run_src_slot_o = '0;
    run_dst_page_o = cow_page_i;
    run_dst_slot_o = '0;
    run_rows_o = RowsW'(first_slot_i);
    unique case (state_i)
      KV_RUN: begin
        run_src_pool_o = 1'b0;
        run_dst_page_o = page_i;
        run_dst_slot_o = pos_slot_i;
        run_rows_o = run_rows_i;
      end
      KV_MOVE_RUN: begin
        run_src_page_o = window_page(window_i, PosW'(src_pos_i[PosW-1:SlotW]));
        run_src_slot_o = src_pos_i[SlotW-1:0];
        run_dst_page_o = window_page(window_i, PosW'(dst_pos_i[PosW-1:SlotW]));
        run_dst_slot_o = dst_pos_i[SlotW-1:0];
        run_rows_o = move_rows_i;
      end
      default: ;
    endcase
  end

  // Only some fields of the entry and of the answers decide the steps
  logic unused_fields;

  assign unused_fields = ^{bt_rsp_i.page, rsv_rsp_i, entry_i};

  `YR_ASSERT_KNOWN(a_next_known, next_state_o)

endmodule
