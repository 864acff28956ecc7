// Scheduler context claims, fills and spills

`include "yr_assert.svh"

module yr_sched_ctx
  import yr_pkg::*;
#(
    parameter int unsigned TICKET_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs
    input addr_t    [NUM_TENANTS-1:0]                 save_base_i,
    input logic     [NUM_TENANTS-1:0]                 new_job_i,
    input logic     [NUM_TENANTS-1:0]                 spilled_i,
    input logic     [NUM_TENANTS-1:0]                 streaming_i,
    input logic     [NUM_TENANTS-1:0]                 in_spill_i,
    input logic                                       new_pending_i,
    input logic     [NUM_TENANTS-1:0][NODE_CNT_W-1:0] job_nodes_i,
    input logic     [NUM_TENANTS-1:0][NODE_CNT_W-1:0] job_grp_i,
    input row_idx_t [NUM_TENANTS-1:0]                 job_rows_m1_i,
    input addr_t    [NUM_TENANTS-1:0]                 job_par_i,
    input addr_t    [NUM_TENANTS-1:0]                 job_q_i,
    input logic     [NUM_TENANTS-1:0]                 job_first_i,

    // Contexts and visits
    input logic    [NUM_CONTEXTS-1:0]               ctx_busy_i,
    input tenant_t [NUM_CONTEXTS-1:0]               ctx_owner_i,
    input logic    [NUM_CONTEXTS-1:0][TICKET_W-1:0] tickets_i,
    input logic    [NUM_CONTEXTS-1:0][  TICKET_W:0] age_i,
    input logic    [NUM_CONTEXTS-1:0]               issued_all_i,
    input logic    [NUM_CONTEXTS-1:0]               ctx_first_i,
    input tenant_t                                  visit_tenant_i,
    input logic                                     visit_ctx_valid_i,
    input ctx_t                                     visit_ctx_i,
    input logic                                     visit_waiting_i,
    input logic                                     next_valid_i,
    input tenant_t                                  next_tenant_i,
    input logic    [ NUM_TENANTS-1:0]               serves_i,
    input logic    [ NUM_TENANTS-1:0]               fresh_i,
    input logic    [NUM_CONTEXTS-1:0]               paged_i,

    // Claims and loads
    output logic                      claim_o,
    output logic                      claim_fill_o,
    output logic    [NUM_TENANTS-1:0] claim_sel_o,
    output tenant_t                   claim_tenant_o,
    output ctx_t                      claim_ctx_o,
    output logic                      load_done_o,
    output status_e                   load_status_o,
    output tenant_t                   load_owner_o,

    // Spills
    output logic    spill_start_o,
    output logic    [NUM_CONTEXTS-1:0] drain_o,
    output ctx_t    victim_ctx_o,
    output tenant_t victim_tenant_o,
    output logic    victim_data_o,
    output logic    spill_done_o,
    output logic    spill_err_o,
    output tenant_t spill_owner_o,
    output logic    spill_rows_read_o,

    // Context loads and spill reads for the QK array's holds
    output logic    [NUM_CONTEXTS-1:0] loading_o,
    output ctx_t                       release_ctx_o,
    output logic    [    MAX_ROWS-1:0] release_stat_o,
    output logic    [    MAX_ROWS-1:0] release_acc_o,

    // Setup and fill reads
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Access class of the setup or fill read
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

    // Context stores
    output logic                         q_wr_valid_o,
    output q_wr_t                        q_wr_o,
    input  logic                         q_wr_ready_i,
    output logic                         mask_wr_valid_o,
    output mask_wr_t                     mask_wr_o,
    input  logic                         mask_wr_ready_i,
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

    // Save-area writes
    output logic     spill_req_valid_o,
    output wr_req_t  spill_req_o,
    input  logic     spill_req_ready_i,
    output logic     spill_beat_valid_o,
    output wr_beat_t spill_beat_o,
    input  logic     spill_beat_ready_i,
    input  logic     spill_rsp_valid_i,
    input  wr_rsp_t  spill_rsp_i,

    // Counted events
    output logic spill_event_o,
    output logic fill_event_o
);

  // Give a free context and the loader to a new job first, else to the spilled job of the next visit
  tenant_t new_tenant;
  ctx_t free_ctx;
  logic free_found;
  logic claim_ctx_found;
  logic handover;
  ctx_t handover_ctx;
  logic spill_reading;
  logic [NUM_CONTEXTS-1:0] spill_rows_left;
  logic drain_valid_q;
  ctx_t drain_ctx_q;
  logic fill_next_found;
  tenant_t fill_next;
  logic fill_found_q;
  logic fill_allowed;
  logic claim_new;
  logic load_busy;
  logic loading_q;
  tenant_t load_owner_q;

  always_comb begin
    free_ctx = '0;
    free_found = 1'b0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (!ctx_busy_i[c] && !spill_rows_left[c]) begin
        free_ctx = ctx_t'(c);
        free_found = 1'b1;
      end
    end

    // Take the first spilled tenant in round order from the current visit whose visit will stream
    fill_next_found = 1'b0;
    fill_next = '0;
    for (int i = NUM_TENANTS - 1; i >= 0; i--) begin
      tenant_t t;
      t = visit_tenant_i + tenant_t'(i);
      if (spilled_i[t] && (serves_i[t] || (visit_waiting_i && i == 0))) begin
        fill_next_found = 1'b1;
        fill_next = t;
      end
    end
  end

  // Choose the tenant of the next claim a cycle ahead. The choice is checked against the job
  // states when it is used, so that a job state reaches only the claim enable and never the
  // addresses of the load.
  logic new_waiting;
  tenant_t choice_tenant_d;
  logic choice_new_q;
  tenant_t choice_tenant_q;

  // Keep the choice one-hot for the claim enable and in a binary copy for the compares with the
  // visit, so that neither waits on the fan-out of the register that feeds the load. The copy is
  // kept, or synthesis would join it with choice_tenant_q.
  logic [NUM_TENANTS-1:0] choice_sel_q;
  (* keep *) tenant_t choice_copy_q;
  logic choice_spilled;

  assign new_waiting = (new_job_i != '0);
  assign choice_tenant_d = new_waiting ? new_tenant : fill_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_new_q <= 1'b0;
      choice_tenant_q <= '0;
      choice_sel_q <= NUM_TENANTS'(1);
      choice_copy_q <= '0;
      fill_found_q <= 1'b0;
    end else begin
      choice_new_q <= new_waiting;
      choice_tenant_q <= choice_tenant_d;
      choice_copy_q <= choice_tenant_d;
      fill_found_q <= fill_next_found;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        choice_sel_q[t] <= (choice_tenant_d == tenant_t'(t));
      end
    end
  end

  `YR_ASSERT(a_choice_copies,
             choice_sel_q == (NUM_TENANTS'(1) << choice_tenant_q) && choice_copy_q == choice_tenant_q)

  // Take the chosen job's fields with the choice. A claimed job waits for its claim or its fill in
  // both cycles, so its fields cannot change in between, and software must leave SAVE_BASE alone
  // while the job runs.
  logic [NODE_CNT_W-1:0] choice_nodes_q;
  logic [NODE_CNT_W-1:0] choice_grp_q;
  row_idx_t choice_rows_m1_q;
  addr_t choice_par_q;
  addr_t choice_query_q;
  addr_t choice_base_q;
  logic choice_first_q;

  always_ff @(posedge clk_i) begin
    choice_nodes_q <= job_nodes_i[choice_tenant_d];
    choice_grp_q <= job_grp_i[choice_tenant_d];
    choice_rows_m1_q <= job_rows_m1_i[choice_tenant_d];
    choice_par_q <= job_par_i[choice_tenant_d];
    choice_query_q <= job_q_i[choice_tenant_d];
    choice_base_q <= save_base_i[choice_tenant_d];
    choice_first_q <= job_first_i[choice_tenant_d];
  end

  `YR_ASSERT(a_choice_fields,
             claim_o |-> ({choice_nodes_q, choice_grp_q, choice_rows_m1_q, choice_par_q,
                           choice_query_q, choice_base_q, choice_first_q} ==
                          {job_nodes_i[choice_tenant_q], job_grp_i[choice_tenant_q],
                           job_rows_m1_i[choice_tenant_q], job_par_i[choice_tenant_q],
                           job_q_i[choice_tenant_q], save_base_i[choice_tenant_q],
                           job_first_i[choice_tenant_q]}))

  // Look-ahead fills stop while a new job is on its way
  assign claim_new = choice_new_q && ((new_job_i & choice_sel_q) != '0);
  assign choice_spilled = (spilled_i & choice_sel_q) != '0;
  assign fill_allowed = !choice_new_q && fill_found_q && choice_spilled && !new_waiting &&
                        (!new_pending_i || (visit_waiting_i && choice_copy_q == visit_tenant_i));
  assign claim_ctx_found = free_found || handover;
  assign claim_o = !load_busy && claim_ctx_found && (claim_new || fill_allowed);
  assign claim_ctx_o = free_found ? free_ctx : handover_ctx;
  assign claim_fill_o = !choice_new_q;
  assign claim_tenant_o = choice_tenant_q;
  assign claim_sel_o = choice_sel_q;

  yr_arb_rr #(
      .N(NUM_TENANTS)
  ) u_claim_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (new_job_i),
      .accept_i (claim_o && claim_new),
      .gnt_o    (),
      .gnt_idx_o(new_tenant)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_owner_q <= '0;
      loading_q <= 1'b0;
    end else if (claim_o) begin
      load_owner_q <= claim_tenant_o;
      loading_q <= 1'b1;
    end else if (load_done_o) begin
      loading_q <= 1'b0;
    end
  end

  yr_sched_load u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (claim_o),
      .resume_i        (claim_fill_o),
      .fill_i          (claim_fill_o && !choice_first_q),
      .job_i           (claim_tenant_o),
      .ctx_i           (claim_ctx_o),
      .nodes_i         (choice_nodes_q),
      .grp_i           (choice_grp_q),
      .rows_m1_i       (choice_rows_m1_q),
      .par_i           (choice_par_q),
      .q_i             (choice_query_q),
      .save_base_i     (choice_base_q),
      .busy_o          (load_busy),
      .status_o        (load_status_o),
      .loading_o       (loading_o),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_o        (rd_req_o),
      .rd_req_sel_o    (rd_req_sel_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_word_valid_i (rd_word_valid_i),
      .rd_word_i       (rd_word_i),
      .rd_word_ready_o (rd_word_ready_o),
      .tm_valid_o      (tm_valid_o),
      .tm_nodes_o      (tm_nodes_o),
      .tm_parents_o    (tm_parents_o),
      .tm_ready_i      (tm_ready_i),
      .tm_node_valid_i (tm_node_valid_i),
      .tm_node_i       (tm_node_i),
      .tm_ancestors_i  (tm_ancestors_i),
      .tm_done_valid_i (tm_done_valid_i),
      .tm_done_status_i(tm_done_status_i),
      .tm_done_ready_o (tm_done_ready_o),
      .q_wr_valid_o    (q_wr_valid_o),
      .q_wr_o          (q_wr_o),
      .q_wr_ready_i    (q_wr_ready_i),
      .mask_wr_valid_o (mask_wr_valid_o),
      .mask_wr_o       (mask_wr_o),
      .mask_wr_ready_i (mask_wr_ready_i),
      .stat_wr_valid_o (stat_wr_valid_o),
      .stat_wr_o       (stat_wr_o),
      .stat_wr_ready_i (stat_wr_ready_i),
      .acc_wr_valid_o  (acc_wr_valid_o),
      .acc_wr_o        (acc_wr_o),
      .acc_wr_ready_i  (acc_wr_ready_i)
  );

  assign load_done_o  = loading_q && !load_busy;
  assign load_owner_o = load_owner_q;

  // Spill a drained context when a job waits or a fill is due and no context is free. For a new
  // tenant any drained context qualifies.
  logic spill_need;
  logic spill_ready;
  logic spill_busy;
  logic newcomer;
  logic [NUM_CONTEXTS-1:0] victim_ok;
  ctx_t newcomer_ctx;
  tenant_t newcomer_owner;
  tenant_t spill_owner_q;

  assign newcomer = new_waiting || new_pending_i;

  always_comb begin
    victim_ok = '0;
    newcomer_ctx = '0;
    newcomer_owner = ctx_owner_i[0];
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      victim_ok[c] = ctx_busy_i[c] && streaming_i[ctx_owner_i[c]] && tickets_i[c] == '0 &&
                     !issued_all_i[c] && !(visit_ctx_valid_i && visit_ctx_i == ctx_t'(c));
      if (victim_ok[c]) begin
        newcomer_ctx = ctx_t'(c);
        newcomer_owner = ctx_owner_i[c];
      end
    end
  end

  // Otherwise spill ahead the context whose tenant comes furthest in round order from the current
  // visit, never the current or the next visit, and only one that comes after the tenant to be
  // filled, since a fill that pushes out a tenant served before it gains nothing. A job that has
  // loaded no page since it started or resumed is kept, unless the round waits for the fill,
  // and so is a newly backlogged tenant that is about to jump.
  logic ahead_found;
  ctx_t ahead_ctx;
  tenant_t ahead_owner;
  tenant_t target_distance;
  logic fill_target;

  assign target_distance = choice_copy_q - visit_tenant_i;
  assign fill_target = !choice_new_q && choice_spilled;

  always_comb begin
    tenant_t furthest;
    ahead_found = 1'b0;
    ahead_ctx = '0;
    ahead_owner = ctx_owner_i[0];
    furthest = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      tenant_t owner;
      tenant_t distance;
      logic candidate;
      owner = ctx_owner_i[c];
      distance = owner - visit_tenant_i;
      candidate = ctx_busy_i[c] && streaming_i[owner] && !issued_all_i[c] &&
                  !(visit_ctx_valid_i && visit_ctx_i == ctx_t'(c)) && owner != visit_tenant_i &&
                  !(next_valid_i && owner == next_tenant_i) && distance > target_distance &&
                  (paged_i[c] || visit_waiting_i) && !fresh_i[owner];
      if (candidate && (!ahead_found || distance > furthest)) begin
        ahead_found = 1'b1;
        ahead_ctx = ctx_t'(c);
        ahead_owner = owner;
        furthest = distance;
      end
    end
  end

  // Choose the victim and its owner a cycle ahead, so that the choice reaches the spill's
  // addresses and the saved cursor from a register. The spill start checks again that the chosen
  // context may go. The owner cannot change in between, because only a handover claims a busy
  // context and a context being handed over is in its spill, never streaming.
  logic victim_valid_q;
  logic victim_newcomer_q;
  ctx_t victim_q;
  tenant_t victim_owner_q;
  logic victim_kept;
  logic victim_for_new;
  logic victim_for_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
      victim_newcomer_q <= 1'b0;
      victim_q <= '0;
      victim_owner_q <= '0;
    end else begin
      victim_valid_q <= newcomer ? (victim_ok != '0) : (fill_target && ahead_found);
      victim_newcomer_q <= newcomer;
      victim_q <= newcomer ? newcomer_ctx : ahead_ctx;
      victim_owner_q <= newcomer ? newcomer_owner : ahead_owner;
    end
  end

  `YR_ASSERT(a_victim_owner,
             (victim_valid_q && ctx_busy_i[victim_q]) |-> victim_owner_q == ctx_owner_i[victim_q])

  // Check the victim for both kinds of spill, so that the new-job hint only selects at the end
  assign victim_kept = victim_valid_q && ctx_busy_i[victim_q] && streaming_i[victim_owner_q] &&
                       tickets_i[victim_q] == '0 && !issued_all_i[victim_q] &&
                       !(visit_ctx_valid_i && visit_ctx_i == victim_q);
  assign victim_for_new = victim_kept && victim_newcomer_q;
  assign victim_for_fill = victim_kept && !victim_newcomer_q && fill_target &&
                           victim_owner_q != visit_tenant_i &&
                           !(next_valid_i && victim_owner_q == next_tenant_i);

  assign victim_ctx_o = victim_q;
  assign victim_tenant_o = victim_owner_q;
  assign victim_data_o = !ctx_first_i[victim_q];
  // Start freeing a context already at the doorbell of a new tenant, to save its dispatch time
  assign spill_need = (newcomer || fill_found_q) && !free_found;
  assign spill_ready = !free_found && !spill_busy && (in_spill_i == '0);
  assign spill_start_o = spill_ready &&
                         (newcomer ? victim_for_new : (fill_found_q && victim_for_fill));

  // Hand the context being freed to a new job while its spill runs. Setup writes only query and
  // mask rows, which the spill never reads. The QK array holds the new job's first ticket until
  // those rows are written, and each row's first update until the spill has read that row.
  logic freeing_q;
  ctx_t freeing_ctx_q;
  tenant_t freeing_owner_q;
  ctx_t spill_ctx_q;

  // A victim whose spill fails keeps the context to drain, so only a running spill hands over
  logic freeing_ok;

  assign freeing_ok = freeing_q && ctx_busy_i[freeing_ctx_q] && in_spill_i[freeing_owner_q];
  // Take a context over from the cycle after its spill starts, to keep the spill start out of the
  // claim
  assign handover_ctx = freeing_ctx_q;
  assign handover = new_waiting && !free_found && freeing_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeing_q <= 1'b0;
      freeing_ctx_q <= '0;
      freeing_owner_q <= '0;
    end else if (spill_start_o) begin
      freeing_q <= 1'b1;
      freeing_ctx_q <= victim_ctx_o;
      freeing_owner_q <= victim_tenant_o;
    end else if ((claim_o && handover) || !freeing_ok) begin
      freeing_q <= 1'b0;
    end
  end

  `YR_ASSERT(a_freeing_owner, freeing_q |-> freeing_owner_q == ctx_owner_i[freeing_ctx_q])

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_ctx_q <= '0;
    end else if (spill_start_o) begin
      spill_ctx_q <= victim_ctx_o;
    end
  end

  // Count the spill's accumulator row reads, which go in ascending order after the statistics.
  // No claim but a takeover may meet the context before the last of them.
  logic [ROW_W:0] spill_rows_q;
  logic [ROW_W:0] spill_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_rows_q  <= '0;
      spill_reads_q <= '0;
    end else if (spill_start_o) begin
      spill_rows_q  <= (ROW_W + 1)'(job_rows_m1_i[victim_tenant_o]) + (ROW_W + 1)'(1);
      spill_reads_q <= '0;
    end else if (acc_rd_valid_o && acc_rd_ready_i) begin
      spill_reads_q <= spill_reads_q + (ROW_W + 1)'(1);
    end
  end

  assign spill_reading = spill_busy && (spill_reads_q != spill_rows_q);

  always_comb begin
    spill_rows_left = '0;
    if (spill_reading) spill_rows_left[spill_ctx_q] = 1'b1;
  end

  // Mark a context to drain for a new tenant at its doorbell, also one whose visit has not ended
  // and while another spill runs. The context whose last page is oldest is taken, because pages
  // retire in order and its tickets come back first.
  logic [NUM_CONTEXTS-1:0] drain_ok;
  logic drain_found;
  ctx_t drain_pick;
  logic drain_keep;
  logic drain_start;

  always_comb begin
    logic [TICKET_W:0] oldest;
    drain_ok    = '0;
    drain_pick  = '0;
    drain_found = 1'b0;
    oldest      = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      tenant_t owner;
      owner = ctx_owner_i[c];
      drain_ok[c] = ctx_busy_i[c] && streaming_i[owner] && !issued_all_i[c] &&
                    !(visit_ctx_valid_i && visit_ctx_i == ctx_t'(c));
      if (drain_ok[c] && (!drain_found || age_i[c] > oldest)) begin
        drain_pick  = ctx_t'(c);
        drain_found = 1'b1;
        oldest      = age_i[c];
      end
    end
  end

  assign drain_start = drain_found && !spill_start_o && newcomer && spill_need && !freeing_q;
  assign drain_keep = drain_valid_q && newcomer && spill_need && !spill_start_o &&
                      ctx_busy_i[drain_ctx_q] &&
                      streaming_i[ctx_owner_i[drain_ctx_q]] && !issued_all_i[drain_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_ctx_q   <= '0;
    end else if (drain_valid_q) begin
      drain_valid_q <= drain_keep;
    end else if (drain_start) begin
      drain_valid_q <= 1'b1;
      drain_ctx_q   <= drain_pick;
    end
  end

  always_comb begin
    drain_o = '0;
    if (drain_valid_q) drain_o[drain_ctx_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_owner_q <= '0;
    end else if (spill_start_o) begin
      spill_owner_q <= victim_tenant_o;
    end
  end

  assign spill_owner_o = spill_owner_q;

  // Note a takeover of the context being spilled
  logic spill_shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_shared_q <= 1'b0;
    end else if (claim_o && handover) begin
      spill_shared_q <= 1'b1;
    end else if (spill_start_o) begin
      spill_shared_q <= 1'b0;
    end
  end

  yr_sched_spill u_spill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (spill_start_o && victim_data_o),
      .ctx_i           (victim_ctx_o),
      .rows_m1_i       (job_rows_m1_i[victim_tenant_o]),
      .save_base_i     (save_base_i[victim_tenant_o]),
      .shared_i        (spill_shared_q),
      .busy_o          (spill_busy),
      .done_o          (spill_done_o),
      .err_o           (spill_err_o),
      .release_ctx_o   (release_ctx_o),
      .release_stat_o  (release_stat_o),
      .release_acc_o   (release_acc_o),
      .rows_read_o     (spill_rows_read_o),
      .stat_rd_valid_o (stat_rd_valid_o),
      .stat_rd_o       (stat_rd_o),
      .stat_rd_ready_i (stat_rd_ready_i),
      .stat_rsp_valid_i(stat_rsp_valid_i),
      .stat_rsp_i      (stat_rsp_i),
      .stat_rsp_ready_o(stat_rsp_ready_o),
      .acc_rd_valid_o  (acc_rd_valid_o),
      .acc_rd_o        (acc_rd_o),
      .acc_rd_ready_i  (acc_rd_ready_i),
      .acc_rsp_valid_i (acc_rsp_valid_i),
      .acc_rsp_i       (acc_rsp_i),
      .acc_rsp_ready_o (acc_rsp_ready_o),
      .wr_req_valid_o  (spill_req_valid_o),
      .wr_req_o        (spill_req_o),
      .wr_req_ready_i  (spill_req_ready_i),
      .wr_beat_valid_o (spill_beat_valid_o),
      .wr_beat_o       (spill_beat_o),
      .wr_beat_ready_i (spill_beat_ready_i),
      .wr_rsp_valid_i  (spill_rsp_valid_i),
      .wr_rsp_i        (spill_rsp_i)
  );

  // Count spills and fills as they start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_event_o <= 1'b0;
      fill_event_o  <= 1'b0;
    end else begin
      spill_event_o <= spill_start_o;
      fill_event_o  <= claim_o && claim_fill_o;
    end
  end

  // Checks
  `YR_ASSERT(a_spill_drained,
             spill_start_o |-> (tickets_i[victim_ctx_o] == '0 && !issued_all_i[victim_ctx_o]))
  `YR_ASSERT(a_claim_free, claim_o |-> (!ctx_busy_i[claim_ctx_o] || handover))
  `YR_ASSERT(a_claim_drained, claim_o |-> (tickets_i[claim_ctx_o] == '0))
  `YR_ASSERT(a_victim_streams, spill_start_o |-> streaming_i[victim_tenant_o])
  `YR_ASSERT(a_drain_needed, drain_valid_q |-> ctx_busy_i[drain_ctx_q])
  `YR_ASSERT_NEVER(a_spill_and_claim, spill_start_o && claim_o && claim_fill_o &&
                                      claim_ctx_o == victim_ctx_o)
  `YR_ASSERT(a_handover_new_job,
             (claim_o && ctx_busy_i[claim_ctx_o]) |-> (handover && !claim_fill_o))
  `YR_ASSERT_NEVER(a_fill_in_spill, claim_o && claim_fill_o && spill_rows_left[claim_ctx_o])
  `YR_ASSERT_NEVER(a_claim_reading,
                   claim_o && !ctx_busy_i[claim_ctx_o] && spill_rows_left[claim_ctx_o])

endmodule
