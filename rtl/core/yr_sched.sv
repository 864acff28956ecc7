// Tenant scheduler

`include "yr_assert.svh"

module yr_sched
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input logic  [  QUANTUM_W-1:0]               quantum_i,
    input logic  [    STINT_W-1:0]               stint_i,
    input logic  [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight_i,
    input addr_t [NUM_TENANTS-1:0]               save_base_i,

    // TREE dispatch
    input  logic      cmd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A dispatch carries the fields of every opcode
    input  dispatch_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      cmd_ready_o,

    // Jobs
    output logic [NUM_TENANTS-1:0] has_job_o,
    output logic [NUM_TENANTS-1:0] job_live_o,
    output seq_t [NUM_TENANTS-1:0] job_seq_o,
    input  logic [NUM_TENANTS-1:0] tree_pending_i,
    output logic                   hold_o,

    // Sequence table
    input  lock_e    [NUM_SEQS-1:0] seq_lock_i,
    output logic                    upd_valid_o,
    output seq_upd_t                upd_o,
    input  logic                    upd_ready_i,

    // Setup reads
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Access class of the setup read
    output access_sel_t rd_req_sel_o,

    // Tree-mask generator
    output logic                          tm_valid_o,
    output logic    [NODE_CNT_W-1:0]      tm_nodes_o,
    output logic    [ MAX_NODES-1:0][7:0] tm_parents_o,
    input  logic                          tm_ready_i,
    input  logic                          tm_node_valid_i,
    input  logic    [    NODE_W-1:0]      tm_node_i,
    input  logic    [ MAX_NODES-1:0]      tm_ancestors_i,
    input  logic                          tm_done_valid_i,
    input  status_e                       tm_done_status_i,
    output logic                          tm_done_ready_o,

    // Draft rows in the KV write unit
    output logic         scratch_valid_o,
    output scratch_req_t scratch_o,
    input  logic         scratch_ready_i,
    output logic         scratch_release_valid_o,
    output scratch_req_t scratch_release_o,
    input  logic         scratch_release_ready_i,
    input  logic         scratch_rsp_valid_i,
    input  scratch_rsp_t scratch_rsp_i,
    output logic [NUM_TENANTS-1:0] scratch_abort_o,

    // Stream pages
    output logic         page_valid_o,
    output page_req_t    page_o,
    input  logic         page_ready_i,
    input  logic         page_fail_valid_i,
    input  page_fail_t   page_fail_i,
    input  logic         ticket_done_valid_i,
    input  stream_done_t ticket_done_i,

    // Finalize
    output logic         fin_valid_o,
    output fin_req_t     fin_o,
    input  logic         fin_ready_i,
    input  logic         fin_done_valid_i,
    input  stream_done_t fin_done_i,

    // Context loads
    output logic     q_wr_valid_o,
    output q_wr_t    q_wr_o,
    input  logic     q_wr_ready_i,
    output logic     mask_wr_valid_o,
    output mask_wr_t mask_wr_o,
    input  logic     mask_wr_ready_i,

    // Spill and fill
    output logic                         stat_rd_valid_o,
    output ctx_row_t                     stat_rd_o,
    input  logic                         stat_rd_ready_i,
    input  logic                         stat_rsp_valid_i,
    input  row_stat_t                    stat_rsp_i,
    output logic                         stat_rsp_ready_o,
    output logic                         stat_wr_valid_o,
    output stat_wr_t                     stat_wr_o,
    input  logic                         stat_wr_ready_i,
    output logic                         acc_rd_valid_o,
    output ctx_row_t                     acc_rd_o,
    input  logic                         acc_rd_ready_i,
    input  logic                         acc_rsp_valid_i,
    input  logic      [ACC_ROW_BITS-1:0] acc_rsp_i,
    output logic                         acc_rsp_ready_o,
    output logic                         acc_wr_valid_o,
    output acc_wr_t                      acc_wr_o,
    input  logic                         acc_wr_ready_i,
    output logic                         spill_req_valid_o,
    output wr_req_t                      spill_req_o,
    input  logic                         spill_req_ready_i,
    output logic                         spill_beat_valid_o,
    output wr_beat_t                     spill_beat_o,
    input  logic                         spill_beat_ready_i,
    input  logic                         spill_rsp_valid_i,
    input  wr_rsp_t                      spill_rsp_i,

    // Retire and completion
    output logic    retire_valid_o,
    output retire_t retire_o,
    input  logic    retire_ready_i,
    output logic    done_valid_o,
    output done_t   done_o,
    input  logic    done_ready_i,

    // Context loads and spill reads for the QK array's holds
    output logic [NUM_CONTEXTS-1:0] loading_o,
    output ctx_t                    release_ctx_o,
    output logic [    MAX_ROWS-1:0] release_stat_o,
    output logic [    MAX_ROWS-1:0] release_acc_o,

    // Counted events
    output logic spill_event_o,
    output logic fill_event_o
);

  localparam int unsigned MaxPages = 4;
  localparam int unsigned HoldPages = 3;
  localparam int unsigned TicketW = $clog2(MaxPages + 1);
  localparam int unsigned TreePageW = $clog2(MAX_NODES / PAGE_TOKENS);
  localparam int unsigned TreeCntW = TreePageW + 1;
  localparam int unsigned KeyShift = $clog2(KV_HALF_BYTES);
  localparam int unsigned RowsW = 2 * NODE_CNT_W;

  typedef struct packed {
    ring_idx_t                   index;
    seq_t                        seq;
    seq_entry_t                  entry;
    logic [NODE_CNT_W-1:0]       nodes;
    logic [NODE_CNT_W-1:0]       grp;
    row_idx_t                    rows_m1;
    logic [BLOCK_W:0]            prefix_pages;
    logic [PAGE_TOKEN_CNT_W-1:0] prefix_last;
    logic [TreeCntW-1:0]         tree_pages;
    logic [PAGE_TOKEN_CNT_W-1:0] tree_last;
    addr_t                       par;
    addr_t                       q;
    addr_t                       kn;
    addr_t                       vn;
    addr_t                       out;
  } job_t;

  // Ports stay closed in the first cycle after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Job table, one TREE job per tenant
  job_t [NUM_TENANTS-1:0] job_q;
  ctx_t [NUM_TENANTS-1:0] ctx_q;
  logic [NUM_TENANTS-1:0] has_ctx_q;
  logic [NUM_TENANTS-1:0] in_setup;
  logic [NUM_TENANTS-1:0] owed;
  logic [NUM_TENANTS-1:0] between;
  logic [NUM_TENANTS-1:0] job_abort;
  logic [NUM_TENANTS-1:0] spill_end;
  logic [NUM_TENANTS-1:0] retire_accept;
  logic stream_start;
  logic start_prime;
  logic start_keep;
  tenant_t start_tenant;
  logic [NUM_TENANTS-1:0] prime_ok;

  // Stream cursor of each job while it has no context
  logic [NUM_TENANTS-1:0][BLOCK_W:0] cur_block_q;
  logic [NUM_TENANTS-1:0][BLOCK_W:0] cur_prefix_left_q;
  logic [NUM_TENANTS-1:0][TreePageW-1:0] cur_tree_page_q;
  logic [NUM_TENANTS-1:0][TreeCntW-1:0] cur_tree_left_q;
  logic [NUM_TENANTS-1:0] cur_first_q;

  // Contexts
  logic [NUM_CONTEXTS-1:0] ctx_busy_q;
  tenant_t [NUM_CONTEXTS-1:0] ctx_owner_q;
  logic [NUM_CONTEXTS-1:0][TicketW-1:0] tickets;
  logic [NUM_CONTEXTS-1:0][TicketW:0] page_age;
  logic [NUM_CONTEXTS-1:0] issued_all;
  logic [NUM_CONTEXTS-1:0] ctx_primed;
  logic [NUM_CONTEXTS-1:0] stop;
  logic [NUM_CONTEXTS-1:0] park;
  logic [NUM_CONTEXTS-1:0] drain;
  logic [NUM_CONTEXTS-1:0] ctx_first;
  logic [NUM_CONTEXTS-1:0][BLOCK_W:0] ctx_block;
  logic [NUM_CONTEXTS-1:0][BLOCK_W:0] ctx_prefix_left;
  logic [NUM_CONTEXTS-1:0][TreePageW-1:0] ctx_tree_page;
  logic [NUM_CONTEXTS-1:0][TreeCntW-1:0] ctx_tree_left;
  tenant_t visit_tenant;
  logic visit_ctx_valid;
  ctx_t visit_ctx;
  logic visit_waiting;
  logic next_valid;
  tenant_t next_tenant;
  logic [NUM_TENANTS-1:0] serves;
  logic [NUM_TENANTS-1:0] fresh;
  logic [NUM_CONTEXTS-1:0] paged;

  // Accept a dispatch
  job_t new_job;
  logic [RowsW-1:0] new_rows;
  logic [LEN_W:0] length_up;
  logic [NODE_CNT_W-1:0] nodes_up;
  logic take;

  // Tokens of the last page of a run, 16 when the run fills it
  function automatic logic [PAGE_TOKEN_CNT_W-1:0] last_tokens(logic [SLOT_IN_PAGE_W-1:0] low);
    return (low == '0) ? PAGE_TOKEN_CNT_W'(PAGE_TOKENS) : PAGE_TOKEN_CNT_W'(low);
  endfunction

  assign cmd_ready_o = alive_q && !has_job_o[cmd_i.cmd.tenant];
  assign take = cmd_valid_i && cmd_ready_o;
  assign new_rows = RowsW'(cmd_i.cmd.count) * RowsW'(cmd_i.cmd.grp);
  assign length_up = (LEN_W + 1)'(cmd_i.entry.length) + (LEN_W + 1)'(PAGE_TOKENS - 1);
  assign nodes_up = NODE_CNT_W'(cmd_i.cmd.count) + NODE_CNT_W'(PAGE_TOKENS - 1);

  always_comb begin
    new_job.index = cmd_i.cmd.index;
    new_job.seq = cmd_i.cmd.seq;
    new_job.entry = cmd_i.entry;
    new_job.nodes = NODE_CNT_W'(cmd_i.cmd.count);
    new_job.grp = cmd_i.cmd.grp;
    new_job.rows_m1 = row_idx_t'(new_rows - RowsW'(1));
    new_job.prefix_pages = (BLOCK_W + 1)'(length_up >> SLOT_IN_PAGE_W);
    new_job.prefix_last = last_tokens(cmd_i.entry.length[SLOT_IN_PAGE_W-1:0]);
    new_job.tree_pages = TreeCntW'(nodes_up >> SLOT_IN_PAGE_W);
    new_job.tree_last = last_tokens(cmd_i.cmd.count[SLOT_IN_PAGE_W-1:0]);
    new_job.par = cmd_i.cmd.addr0;
    new_job.q = cmd_i.cmd.addr1;
    new_job.kn = cmd_i.cmd.addr2;
    new_job.vn = cmd_i.cmd.addr3;
    new_job.out = cmd_i.cmd.addr4;
  end

  // Context claims, fills and spills
  logic [NUM_TENANTS-1:0] claim_req;
  logic [NUM_TENANTS-1:0] claim_sel;
  tenant_t claim_tenant;
  ctx_t claim_ctx;
  logic claim;
  logic claim_fill;
  logic load_done;
  status_e load_status;
  tenant_t load_owner_q;
  logic spill_start;
  logic spill_done;
  logic spill_err;
  ctx_t victim_ctx;
  tenant_t victim_tenant;
  logic victim_data;
  tenant_t spill_owner_q;
  logic [NUM_TENANTS-1:0] spilled;
  logic [NUM_TENANTS-1:0] streaming;
  logic [NUM_TENANTS-1:0] in_spill;
  logic [NUM_TENANTS-1:0][NODE_CNT_W-1:0] job_nodes;
  logic [NUM_TENANTS-1:0][NODE_CNT_W-1:0] job_grp;
  row_idx_t [NUM_TENANTS-1:0] job_rows_m1;
  addr_t [NUM_TENANTS-1:0] job_par;
  addr_t [NUM_TENANTS-1:0] job_q_addr;
  seq_entry_t [NUM_TENANTS-1:0] job_entry;
  ring_idx_t [NUM_TENANTS-1:0] job_index;
  addr_t [NUM_TENANTS-1:0] job_key;
  addr_t [NUM_TENANTS-1:0] job_value;
  addr_t [NUM_TENANTS-1:0] job_out;

  // Spread the job fields over the units
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      job_seq_o[t] = job_q[t].seq;
      job_entry[t] = job_q[t].entry;
      job_index[t] = job_q[t].index;
      job_nodes[t] = job_q[t].nodes;
      job_grp[t] = job_q[t].grp;
      job_rows_m1[t] = job_q[t].rows_m1;
      job_par[t] = job_q[t].par;
      job_q_addr[t] = job_q[t].q;
      job_key[t] = job_q[t].kn;
      job_value[t] = job_q[t].vn;
      job_out[t] = job_q[t].out;
    end
  end

  yr_sched_ctx #(
      .TICKET_W(TicketW)
  ) u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .save_base_i       (save_base_i),
      .new_job_i         (claim_req),
      .spilled_i         (spilled),
      .streaming_i       (streaming),
      .in_spill_i        (in_spill),
      .new_pending_i     ((tree_pending_i & ~has_job_o) != '0),
      .job_nodes_i       (job_nodes),
      .job_grp_i         (job_grp),
      .job_rows_m1_i     (job_rows_m1),
      .job_par_i         (job_par),
      .job_q_i           (job_q_addr),
      .job_first_i       (cur_first_q),
      .ctx_busy_i        (ctx_busy_q),
      .ctx_owner_i       (ctx_owner_q),
      .tickets_i         (tickets),
      .age_i             (page_age),
      .issued_all_i      (issued_all),
      .ctx_first_i       (ctx_first),
      .visit_tenant_i    (visit_tenant),
      .visit_ctx_valid_i (visit_ctx_valid),
      .visit_ctx_i       (visit_ctx),
      .visit_waiting_i   (visit_waiting),
      .next_valid_i      (next_valid),
      .next_tenant_i     (next_tenant),
      .serves_i          (serves),
      .fresh_i           (fresh),
      .paged_i           (paged),
      .claim_o           (claim),
      .claim_fill_o      (claim_fill),
      .claim_sel_o       (claim_sel),
      .claim_tenant_o    (claim_tenant),
      .claim_ctx_o       (claim_ctx),
      .load_done_o       (load_done),
      .load_status_o     (load_status),
      .load_owner_o      (load_owner_q),
      .spill_start_o     (spill_start),
      .drain_o           (drain),
      .victim_ctx_o      (victim_ctx),
      .victim_tenant_o   (victim_tenant),
      .victim_data_o     (victim_data),
      .spill_done_o      (spill_done),
      .spill_err_o       (spill_err),
      .spill_owner_o     (spill_owner_q),
      .spill_rows_read_o (),
      .loading_o         (loading_o),
      .release_ctx_o     (release_ctx_o),
      .release_stat_o    (release_stat_o),
      .release_acc_o     (release_acc_o),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_o          (rd_req_o),
      .rd_req_sel_o      (rd_req_sel_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_word_valid_i   (rd_word_valid_i),
      .rd_word_i         (rd_word_i),
      .rd_word_ready_o   (rd_word_ready_o),
      .tm_valid_o        (tm_valid_o),
      .tm_nodes_o        (tm_nodes_o),
      .tm_parents_o      (tm_parents_o),
      .tm_ready_i        (tm_ready_i),
      .tm_node_valid_i   (tm_node_valid_i),
      .tm_node_i         (tm_node_i),
      .tm_ancestors_i    (tm_ancestors_i),
      .tm_done_valid_i   (tm_done_valid_i),
      .tm_done_status_i  (tm_done_status_i),
      .tm_done_ready_o   (tm_done_ready_o),
      .q_wr_valid_o      (q_wr_valid_o),
      .q_wr_o            (q_wr_o),
      .q_wr_ready_i      (q_wr_ready_i),
      .mask_wr_valid_o   (mask_wr_valid_o),
      .mask_wr_o         (mask_wr_o),
      .mask_wr_ready_i   (mask_wr_ready_i),
      .stat_rd_valid_o   (stat_rd_valid_o),
      .stat_rd_o         (stat_rd_o),
      .stat_rd_ready_i   (stat_rd_ready_i),
      .stat_rsp_valid_i  (stat_rsp_valid_i),
      .stat_rsp_i        (stat_rsp_i),
      .stat_rsp_ready_o  (stat_rsp_ready_o),
      .stat_wr_valid_o   (stat_wr_valid_o),
      .stat_wr_o         (stat_wr_o),
      .stat_wr_ready_i   (stat_wr_ready_i),
      .acc_rd_valid_o    (acc_rd_valid_o),
      .acc_rd_o          (acc_rd_o),
      .acc_rd_ready_i    (acc_rd_ready_i),
      .acc_rsp_valid_i   (acc_rsp_valid_i),
      .acc_rsp_i         (acc_rsp_i),
      .acc_rsp_ready_o   (acc_rsp_ready_o),
      .acc_wr_valid_o    (acc_wr_valid_o),
      .acc_wr_o          (acc_wr_o),
      .acc_wr_ready_i    (acc_wr_ready_i),
      .spill_req_valid_o (spill_req_valid_o),
      .spill_req_o       (spill_req_o),
      .spill_req_ready_i (spill_req_ready_i),
      .spill_beat_valid_o(spill_beat_valid_o),
      .spill_beat_o      (spill_beat_o),
      .spill_beat_ready_i(spill_beat_ready_i),
      .spill_rsp_valid_i (spill_rsp_valid_i),
      .spill_rsp_i       (spill_rsp_i),
      .spill_event_o     (spill_event_o),
      .fill_event_o      (fill_event_o)
  );

  // Take a victim's context out of the stream in the cycle its spill starts
  always_comb begin
    park = '0;
    if (spill_start) park[victim_ctx] = 1'b1;
  end

  assign scratch_abort_o = job_abort;

  // Stop the stream of an aborted job
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      stop[c] = ctx_busy_q[c] && job_abort[ctx_owner_q[c]];
    end
  end

  // Let a primed context load its first page only while its new job sets up or waits to stream
  logic [NUM_CONTEXTS-1:0] ctx_prime_ok_q;
  logic reserve_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_prime_ok_q <= '0;
      reserve_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        ctx_prime_ok_q[c] <= ctx_busy_q[c] && prime_ok[ctx_owner_q[c]];
      end
      reserve_q <= ((tree_pending_i & ~has_job_o) != '0) || (claim_req != '0);
    end
  end

  addr_t start_offset;

  assign start_offset = addr_t'(cur_tree_page_q[start_tenant]) << KeyShift;

  yr_sched_issue #(
      .MAX_PAGES (MaxPages),
      .HOLD_PAGES(HoldPages)
  ) u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .quantum_i          (quantum_i),
      .stint_i            (stint_i),
      .weight_i           (weight_i),
      .backlogged_i       (has_job_o),
      .owed_i             (owed),
      .between_i          (between | (tree_pending_i & ~has_job_o)),
      .fill_i             (claim && claim_fill),
      .fill_tenant_i      (claim_tenant),
      .hold_i             (hold_o),
      .reserve_i          (reserve_q),
      .start_i            (stream_start),
      .start_prime_i      (start_prime),
      .start_keep_i       (start_keep),
      .start_ctx_i        (ctx_q[start_tenant]),
      .start_tenant_i     (start_tenant),
      .start_seq_i        (job_q[start_tenant].seq),
      .start_slot_i       (job_q[start_tenant].entry.slot),
      .start_rows_m1_i    (job_q[start_tenant].rows_m1),
      .start_key_i        (job_q[start_tenant].kn + start_offset),
      .start_value_i      (job_q[start_tenant].vn + start_offset),
      .start_block_i      (cur_block_q[start_tenant]),
      .start_prefix_left_i(cur_prefix_left_q[start_tenant]),
      .start_prefix_last_i(job_q[start_tenant].prefix_last),
      .start_tree_page_i  (cur_tree_page_q[start_tenant]),
      .start_tree_left_i  (cur_tree_left_q[start_tenant]),
      .start_tree_last_i  (job_q[start_tenant].tree_last),
      .start_first_i      (cur_first_q[start_tenant]),
      .stop_i             (stop),
      .park_i             (park),
      .drain_i            (drain),
      .prime_ok_i         (ctx_prime_ok_q),
      .issued_all_o       (issued_all),
      .tickets_o          (tickets),
      .primed_o           (ctx_primed),
      .age_o              (page_age),
      .first_o            (ctx_first),
      .block_o            (ctx_block),
      .prefix_left_o      (ctx_prefix_left),
      .tree_page_o        (ctx_tree_page),
      .tree_left_o        (ctx_tree_left),
      .visit_tenant_o     (visit_tenant),
      .visit_ctx_valid_o  (visit_ctx_valid),
      .visit_ctx_o        (visit_ctx),
      .waiting_o          (visit_waiting),
      .next_valid_o       (next_valid),
      .next_tenant_o      (next_tenant),
      .serves_o           (serves),
      .fresh_o            (fresh),
      .paged_o            (paged),
      .page_valid_o       (page_valid_o),
      .page_o             (page_o),
      .page_ready_i       (page_ready_i),
      .page_fail_valid_i  (page_fail_valid_i),
      .page_fail_ctx_i    (page_fail_i.ctx),
      .ticket_done_valid_i(ticket_done_valid_i),
      .ticket_done_ctx_i  (ticket_done_i.ctx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      ctx_busy_q <= '0;
      ctx_owner_q <= '0;
      has_ctx_q <= '0;
      cur_block_q <= '0;
      cur_prefix_left_q <= '0;
      cur_tree_page_q <= '0;
      cur_tree_left_q <= '0;
      cur_first_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (take && cmd_i.cmd.tenant == tenant_t'(t)) begin
          cur_block_q[t] <= '0;
          cur_prefix_left_q[t] <= new_job.prefix_pages;
          cur_tree_page_q[t] <= '0;
          cur_tree_left_q[t] <= new_job.tree_pages;
          cur_first_q[t] <= 1'b1;
        end

        // Free the context at the retire, or at the end of a spill unless a new job has taken it
        // over. A tenant in its retire takes no dispatch, so the dispatch does not gate this and
        // stays off the path into the busy flags.
        if (retire_accept[t] || spill_end[t]) begin
          if (has_ctx_q[t]) ctx_busy_q[ctx_q[t]] <= 1'b0;
          has_ctx_q[t] <= 1'b0;
        end
      end
      if (spill_start) begin
        cur_block_q[victim_tenant] <= ctx_block[victim_ctx];
        cur_prefix_left_q[victim_tenant] <= ctx_prefix_left[victim_ctx];
        cur_tree_page_q[victim_tenant] <= ctx_tree_page[victim_ctx];
        cur_tree_left_q[victim_tenant] <= ctx_tree_left[victim_ctx];
        cur_first_q[victim_tenant] <= ctx_first[victim_ctx];
      end
      if (claim) begin
        if (ctx_busy_q[claim_ctx]) has_ctx_q[ctx_owner_q[claim_ctx]] <= 1'b0;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (claim_sel[t]) begin
            ctx_q[t] <= claim_ctx;
            has_ctx_q[t] <= 1'b1;
          end
        end
        ctx_busy_q[claim_ctx] <= 1'b1;
        ctx_owner_q[claim_ctx] <= claim_tenant;
      end
    end
  end

  `YR_ASSERT_NEVER(a_take_retire, take && retire_accept[cmd_i.cmd.tenant])

  always_ff @(posedge clk_i) begin
    if (take) begin
      job_q[cmd_i.cmd.tenant] <= new_job;
    end
  end

  yr_sched_job #(
      .TICKET_W(TicketW)
  ) u_job (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .take_i                 (take),
      .take_tenant_i          (cmd_i.cmd.tenant),
      .job_seq_i              (job_seq_o),
      .job_entry_i            (job_entry),
      .job_index_i            (job_index),
      .job_nodes_i            (job_nodes),
      .job_rows_m1_i          (job_rows_m1),
      .job_key_i              (job_key),
      .job_value_i            (job_value),
      .job_out_i              (job_out),
      .ctx_i                  (ctx_q),
      .has_ctx_i              (has_ctx_q),
      .tickets_i              (tickets),
      .issued_all_i           (issued_all),
      .primed_i               (ctx_primed),
      .claim_i                (claim),
      .claim_fill_i           (claim_fill),
      .claim_sel_i            (claim_sel),
      .load_done_i            (load_done),
      .load_status_i          (load_status),
      .load_owner_i           (load_owner_q),
      .spill_start_i          (spill_start),
      .victim_tenant_i        (victim_tenant),
      .victim_data_i          (victim_data),
      .spill_done_i           (spill_done),
      .spill_err_i            (spill_err),
      .spill_owner_i          (spill_owner_q),
      .has_job_o              (has_job_o),
      .live_o                 (job_live_o),
      .claim_req_o            (claim_req),
      .spilled_o              (spilled),
      .streaming_o            (streaming),
      .in_spill_o             (in_spill),
      .in_setup_o             (in_setup),
      .owed_o                 (owed),
      .between_o              (between),
      .abort_o                (job_abort),
      .spill_end_o            (spill_end),
      .retire_accept_o        (retire_accept),
      .stream_start_o         (stream_start),
      .start_prime_o          (start_prime),
      .start_keep_o           (start_keep),
      .start_tenant_o         (start_tenant),
      .prime_ok_o             (prime_ok),
      .seq_lock_i             (seq_lock_i),
      .upd_valid_o            (upd_valid_o),
      .upd_o                  (upd_o),
      .upd_ready_i            (upd_ready_i),
      .scratch_valid_o        (scratch_valid_o),
      .scratch_o              (scratch_o),
      .scratch_ready_i        (scratch_ready_i),
      .scratch_release_valid_o(scratch_release_valid_o),
      .scratch_release_o      (scratch_release_o),
      .scratch_release_ready_i(scratch_release_ready_i),
      .scratch_rsp_valid_i    (scratch_rsp_valid_i),
      .scratch_rsp_i          (scratch_rsp_i),
      .page_fail_valid_i      (page_fail_valid_i),
      .page_fail_i            (page_fail_i),
      .ticket_done_valid_i    (ticket_done_valid_i),
      .ticket_done_i          (ticket_done_i),
      .fin_valid_o            (fin_valid_o),
      .fin_o                  (fin_o),
      .fin_ready_i            (fin_ready_i),
      .fin_done_valid_i       (fin_done_valid_i),
      .fin_done_i             (fin_done_i),
      .retire_valid_o         (retire_valid_o),
      .retire_o               (retire_o),
      .retire_ready_i         (retire_ready_i),
      .done_valid_o           (done_valid_o),
      .done_o                 (done_o),
      .done_ready_i           (done_ready_i)
  );

  // Contexts held by each job
  logic [NUM_CONTEXTS-1:0][NUM_TENANTS-1:0] ctx_holders;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        ctx_holders[c][t] = has_ctx_q[t] && (ctx_q[t] == ctx_t'(c));
      end
    end
  end

  // Hold the stream to fewer tags while a new job is on its way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_o <= 1'b0;
    end else begin
      hold_o <= ((tree_pending_i & ~has_job_o) != '0) || (in_setup != '0);
    end
  end

  // Checks
  `YR_ASSERT(a_cmd_is_tree, (cmd_valid_i && cmd_ready_o) |-> (cmd_i.cmd.opcode == OP_TREE))
  `YR_ASSERT(a_cmd_rows,
             (cmd_valid_i && cmd_ready_o) |-> (new_rows != '0 && new_rows <= RowsW'(MAX_ROWS)))
  `YR_ASSERT_STABLE(a_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i)
  `YR_ASSERT(a_claim_free,
             claim |-> (!ctx_busy_q[claim_ctx] || in_spill[ctx_owner_q[claim_ctx]] ||
                        (spill_start && victim_ctx == claim_ctx)))
  `YR_ASSERT_NEVER(a_fail_unowned, page_fail_valid_i && !ctx_busy_q[page_fail_i.ctx])
  `YR_ASSERT_NEVER(a_ticket_unowned, ticket_done_valid_i && !ctx_busy_q[ticket_done_i.ctx])
  `YR_ASSERT_NEVER(a_fin_unowned, fin_done_valid_i && !ctx_busy_q[fin_done_i.ctx])

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_job_checks
    `YR_ASSERT(a_ctx_owned,
               has_ctx_q[t] |-> (ctx_busy_q[ctx_q[t]] && ctx_owner_q[ctx_q[t]] == tenant_t'(t)))
  end

  // Find the contexts given up by their holder's retire or spill end, the only ways to free one
  logic [NUM_CONTEXTS-1:0] ctx_given_up;

  always_comb begin
    ctx_given_up = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (has_ctx_q[t] && (retire_accept[t] || spill_end[t])) ctx_given_up[ctx_q[t]] = 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx_checks
    `YR_ASSERT(a_ctx_freed_by_holder, $fell(ctx_busy_q[c]) |-> $past(ctx_given_up[c]))
    `YR_ASSERT(a_ctx_one_owner, ctx_busy_q[c] |-> $onehot(ctx_holders[c]))
    `YR_ASSERT_NEVER(a_ctx_two_owners, !$onehot0(ctx_holders[c]))
  end

`ifndef SYNTHESIS
  // Change a context's owner or busy flag only by a claim, and take over a busy context only
  // from a job whose spill has started
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_owner_checks
    `YR_ASSERT(a_owner_by_claim,
               !$stable(ctx_owner_q[c]) |-> $past(claim && claim_ctx == ctx_t'(c)))
    `YR_ASSERT(a_busy_by_claim, $rose(ctx_busy_q[c]) |-> $past(claim && claim_ctx == ctx_t'(c)))
  end
  `YR_ASSERT(a_claim_takeover,
             (claim && ctx_busy_q[claim_ctx]) |-> (!claim_fill && in_spill[ctx_owner_q[claim_ctx]]))

  // Follow each finalize to its completion, during which its context takes no page
  logic [NUM_CONTEXTS-1:0] fin_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_open_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (fin_done_valid_i && fin_done_i.ctx == ctx_t'(c)) begin
          fin_open_q[c] <= 1'b0;
        end else if (fin_valid_o && fin_ready_i && fin_o.ctx == ctx_t'(c)) begin
          fin_open_q[c] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_fin_checks
    `YR_ASSERT(a_fin_open_drained,
               fin_open_q[c] |-> (ctx_busy_q[c] && tickets[c] == '0 && issued_all[c]))
  end
`endif

endmodule
