// Scheduler page issue

`include "yr_assert.svh"

module yr_sched_issue
  import yr_pkg::*;
#(
    parameter int unsigned MAX_PAGES = 4,
    parameter int unsigned HOLD_PAGES = 3,
    localparam int unsigned TicketW = $clog2(MAX_PAGES + 1),
    localparam int unsigned TreePageW = $clog2(MAX_NODES / PAGE_TOKENS),
    localparam int unsigned TreeCntW = TreePageW + 1,
    localparam int unsigned AgeW = TicketW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and tenant state
    input logic [  QUANTUM_W-1:0]               quantum_i,
    input logic [    STINT_W-1:0]               stint_i,
    input logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight_i,
    input logic [NUM_TENANTS-1:0]               backlogged_i,
    input logic [NUM_TENANTS-1:0]               owed_i,
    input logic [NUM_TENANTS-1:0]               between_i,
    input logic                                 fill_i,
    input tenant_t                              fill_tenant_i,
    input logic                                 hold_i,
    input logic                                 reserve_i,

    // Stream of a job whose draft rows are reserved
    input logic                            start_i,
    input logic                            start_prime_i,
    input logic                            start_keep_i,
    input ctx_t                            start_ctx_i,
    input tenant_t                         start_tenant_i,
    input seq_t                            start_seq_i,
    input slot_t                           start_slot_i,
    input row_idx_t                        start_rows_m1_i,
    input addr_t                           start_key_i,
    input addr_t                           start_value_i,
    input logic     [           BLOCK_W:0] start_block_i,
    input logic     [           BLOCK_W:0] start_prefix_left_i,
    input logic     [PAGE_TOKEN_CNT_W-1:0] start_prefix_last_i,
    input logic     [       TreePageW-1:0] start_tree_page_i,
    input logic     [        TreeCntW-1:0] start_tree_left_i,
    input logic     [PAGE_TOKEN_CNT_W-1:0] start_tree_last_i,
    input logic                            start_first_i,

    // Context state
    input  logic [NUM_CONTEXTS-1:0]                stop_i,
    input  logic [NUM_CONTEXTS-1:0]                park_i,
    input  logic [NUM_CONTEXTS-1:0]                drain_i,
    input  logic [NUM_CONTEXTS-1:0]                prime_ok_i,
    output logic [NUM_CONTEXTS-1:0]                issued_all_o,
    output logic [NUM_CONTEXTS-1:0][  TicketW-1:0] tickets_o,
    output logic [NUM_CONTEXTS-1:0]                primed_o,
    output logic [NUM_CONTEXTS-1:0][   AgeW-1:0] age_o,
    output logic [NUM_CONTEXTS-1:0]                first_o,
    output logic [NUM_CONTEXTS-1:0][    BLOCK_W:0] block_o,
    output logic [NUM_CONTEXTS-1:0][    BLOCK_W:0] prefix_left_o,
    output logic [NUM_CONTEXTS-1:0][TreePageW-1:0] tree_page_o,
    output logic [NUM_CONTEXTS-1:0][ TreeCntW-1:0] tree_left_o,

    // Visits
    output tenant_t visit_tenant_o,
    output logic    visit_ctx_valid_o,
    output ctx_t    visit_ctx_o,
    output logic    waiting_o,
    output logic    next_valid_o,
    output tenant_t next_tenant_o,
    output logic [NUM_TENANTS-1:0] serves_o,
    output logic [NUM_TENANTS-1:0] fresh_o,
    output logic [NUM_CONTEXTS-1:0] paged_o,

    // Pages to the KV fetch unit and their outcome
    output logic      page_valid_o,
    output page_req_t page_o,
    input  logic      page_ready_i,
    input  logic      page_fail_valid_i,
    input  ctx_t      page_fail_ctx_i,
    input  logic      ticket_done_valid_i,
    input  ctx_t      ticket_done_ctx_i
);

  localparam int unsigned CreditW = WEIGHT_W + QUANTUM_W;
  localparam int unsigned DeficitW = CreditW + 3;
  localparam int unsigned CostW = $clog2(MAX_ROWS * PAGE_GROUPS + 1);
  localparam int unsigned GroupCntW = $clog2(PAGE_GROUPS + 1);
  localparam int unsigned TotalW = TicketW;
  localparam int unsigned KeyShift = $clog2(KV_HALF_BYTES);
  localparam int unsigned BeatShift = $clog2(2 * ROW_BEATS);

  typedef logic signed [DeficitW:0] sum_t;

  localparam sum_t DeficitMax = sum_t'({1'b0, {(DeficitW - 1) {1'b1}}});

  // Stream cursor of each context
  logic [NUM_CONTEXTS-1:0] active_q;
  logic [NUM_CONTEXTS-1:0] first_q;
  logic [NUM_CONTEXTS-1:0] issued_all_q;
  tenant_t [NUM_CONTEXTS-1:0] tenant_q;
  seq_t [NUM_CONTEXTS-1:0] seq_q;
  slot_t [NUM_CONTEXTS-1:0] slot_q;
  row_idx_t [NUM_CONTEXTS-1:0] rows_m1_q;
  addr_t [NUM_CONTEXTS-1:0] key_q;
  addr_t [NUM_CONTEXTS-1:0] value_q;
  logic [NUM_CONTEXTS-1:0][BLOCK_W:0] block_q;
  logic [NUM_CONTEXTS-1:0][BLOCK_W:0] prefix_left_q;
  logic [NUM_CONTEXTS-1:0][PAGE_TOKEN_CNT_W-1:0] prefix_last_q;
  logic [NUM_CONTEXTS-1:0][TreePageW-1:0] tree_page_q;
  logic [NUM_CONTEXTS-1:0][TreeCntW-1:0] tree_left_q;
  logic [NUM_CONTEXTS-1:0][PAGE_TOKEN_CNT_W-1:0] tree_last_q;
  logic [NUM_CONTEXTS-1:0][TicketW-1:0] tickets_q;
  logic [TotalW-1:0] total_q;

  // Visit state
  typedef enum logic [2:0] {
    V_PICK,
    V_WAIT,
    V_CREDIT,
    V_ADD,
    V_SERVE
  } visit_e;

  visit_e visit_q;
  tenant_t cur_q;
  tenant_t place_q;
  ctx_t cur_ctx_q;
  logic jump_q;
  logic resume_valid_q;
  tenant_t resume_q;
  logic [CreditW-1:0] credit_q;
  logic [NUM_TENANTS-1:0][DeficitW-1:0] deficit_q;
  logic [NUM_TENANTS-1:0] fresh_q;
  logic [NUM_TENANTS-1:0] had_job_q;
  logic charge_cost_q;
  logic charge_sub_q;
  logic charge_visit_q;
  logic charge_visit_sub_q;
  tenant_t charge_tenant_q;
  logic [CostW-1:0] cost_q;

  // Find the tenants with a page to issue, and those between jobs that keep their turn
  logic [NUM_CONTEXTS-1:0] ctx_ready;
  logic [NUM_TENANTS-1:0] passing;

  assign passing = between_i & ~fresh_q;

  logic [NUM_TENANTS-1:0] tenant_ready;
  logic [NUM_TENANTS-1:0] in_round;
  ctx_t [NUM_TENANTS-1:0] ctx_of;

  always_comb begin
    tenant_ready = '0;
    ctx_of = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      ctx_ready[c] = active_q[c] && !stop_i[c] && !drain_i[c];
      if (ctx_ready[c]) begin
        tenant_ready[tenant_q[c]] = 1'b1;
        ctx_of[tenant_q[c]] = ctx_t'(c);
      end
    end
    in_round = tenant_ready | owed_i | passing;
  end

  // Load a primed context's first page ahead of the visits. The choice comes from flops only.
  // A tenant in debt waits for its visit instead, so that the pages charged outside the visits
  // stay bounded and a tenant of one-page jobs cannot run ahead of its share.
  logic [NUM_CONTEXTS-1:0] primed_q;
  logic [NUM_CONTEXTS-1:0] prime_ready;
  logic prime_pending;
  ctx_t prime_ctx;
  ctx_t page_ctx;

  always_comb begin
    prime_ctx = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      prime_ready[c] = primed_q[c] && !deficit_q[tenant_q[c]][DeficitW-1];
      if (prime_ready[c]) prime_ctx = ctx_t'(c);
    end
  end

  assign prime_pending = (prime_ready != '0);
  assign page_ctx = prime_pending ? prime_ctx : cur_ctx_q;

  // Next page of the primed or visited context
  page_req_t next_page;
  logic next_prefix;

  assign next_prefix = prefix_left_q[page_ctx] != '0;

  always_comb begin
    next_page = '0;
    next_page.ctx = page_ctx;
    next_page.tenant = tenant_q[page_ctx];
    next_page.seq = seq_q[page_ctx];
    next_page.slot = slot_q[page_ctx];
    next_page.rows_m1 = rows_m1_q[page_ctx];
    next_page.first = first_q[page_ctx];
    next_page.tokens = 5'(PAGE_TOKENS);
    if (next_prefix) begin
      next_page.block = block_t'(block_q[page_ctx]);
      if (prefix_left_q[page_ctx] == (BLOCK_W + 1)'(1)) begin
        next_page.tokens = prefix_last_q[page_ctx];
      end
    end else begin
      next_page.tree = 1'b1;
      next_page.key_addr = key_q[page_ctx];
      next_page.value_addr = value_q[page_ctx];
      next_page.node_base = NODE_W'({tree_page_q[page_ctx], SLOT_IN_PAGE_W'(0)});
      if (tree_left_q[page_ctx] == TreeCntW'(1)) begin
        next_page.tokens = tree_last_q[page_ctx];
        next_page.last   = 1'b1;
      end
    end
  end

  // Decide the visit
  logic charging;
  logic deficit_positive;
  logic [NUM_TENANTS-1:0] jumpers;
  logic [NUM_TENANTS-1:0] later;
  logic issue_room;
  logic prime_load;
  logic load;
  logic any_load;
  logic interrupt;
  logic visit_over;
  logic stint_more;
  logic stint_on_q;
  logic [STINT_W:0] stint_used_q;
  logic [NUM_TENANTS-1:0] stint_due_q;
  logic resume_stint_on_q;
  logic [STINT_W:0] resume_used_q;

  assign stint_more = stint_on_q && (stint_used_q < (STINT_W + 1)'(stint_i));

  assign charging = charge_cost_q || charge_sub_q;
  assign deficit_positive = !deficit_q[cur_q][DeficitW-1] && (deficit_q[cur_q] != '0);
  assign jumpers = tenant_ready & fresh_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      later[t] = in_round[t] && (tenant_t'(t) > place_q);
    end
  end

  // Keep one ticket for a new job's first page while one is on its way
  assign issue_room = !page_valid_o && !prime_pending &&
                      (total_q < (reserve_i ? TotalW'(MAX_PAGES - 1) : TotalW'(MAX_PAGES))) &&
                      (!hold_i || tickets_q[cur_ctx_q] < TicketW'(HOLD_PAGES));
  assign visit_over = !tenant_ready[cur_q] || (!deficit_positive && !stint_more);
  assign interrupt = !jump_q && (jumpers != '0);
  assign load = (visit_q == V_SERVE) && !charging && !visit_over && !interrupt && issue_room;
  assign prime_load = prime_pending && !page_valid_o && !charging &&
                      (total_q < TotalW'(MAX_PAGES));
  assign any_load = load || prime_load;

  function automatic tenant_t lowest(logic [NUM_TENANTS-1:0] set);
    tenant_t index;
    index = '0;
    for (int t = NUM_TENANTS - 1; t >= 0; t--) begin
      if (set[t]) index = tenant_t'(t);
    end
    return index;
  endfunction

  // Choose the next tenant: a newly backlogged one first, then an interrupted visit, then in turn.
  // A spilled tenant keeps its turn, and the visit waits for its fill. A jump leaves the round's
  // place where it was, so that the tenants after that place are not passed over.
  tenant_t pick;
  logic pick_valid;
  logic pick_jump;
  logic pick_resume;
  logic round_end;

  always_comb begin
    pick = lowest(in_round);
    pick_valid = (in_round != '0);
    pick_jump = 1'b0;
    pick_resume = 1'b0;
    round_end = 1'b0;
    if (jumpers != '0) begin
      pick = lowest(jumpers);
      pick_jump = 1'b1;
    end else if (resume_valid_q && in_round[resume_q]) begin
      pick = resume_q;
      pick_resume = 1'b1;
    end else if (later != '0) begin
      pick = lowest(later);
    end else begin
      round_end = pick_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q <= V_PICK;
      cur_q <= '0;
      place_q <= '0;
      cur_ctx_q <= '0;
      jump_q <= 1'b0;
      resume_valid_q <= 1'b0;
      resume_q <= '0;
      stint_on_q <= 1'b0;
      resume_stint_on_q <= 1'b0;
      resume_used_q <= '0;
    end else begin
      unique case (visit_q)
        V_PICK: begin
          if (pick_valid) begin
            cur_q <= pick;
            cur_ctx_q <= ctx_of[pick];
            jump_q <= pick_jump;
            if (!pick_jump) begin
              place_q <= pick;
              resume_valid_q <= 1'b0;
            end
            if (!pick_resume) begin
              visit_q <= V_CREDIT;
            end else begin
              visit_q <= tenant_ready[pick] ? V_SERVE : V_WAIT;
              stint_on_q <= resume_stint_on_q || stint_due_q[pick];
            end
          end
        end
        V_CREDIT: visit_q <= V_ADD;
        V_ADD: if (!charging) visit_q <= V_WAIT;

        // Serve once the tenant is resident. A visit that earns no positive deficit ends here,
        // so that a spilled tenant is credited without a fill. A newly backlogged tenant does not
        // wait for the fill: the visit is put aside, already credited, and resumed after the jump.
        // A tenant between jobs is credited and passed over without waiting
        V_WAIT: begin
          if (!deficit_positive || !in_round[cur_q] ||
              (passing[cur_q] && !tenant_ready[cur_q])) begin
            visit_q <= V_PICK;
          end else if (interrupt) begin
            resume_valid_q <= 1'b1;
            resume_q <= cur_q;
            resume_stint_on_q <= 1'b0;
            visit_q <= V_PICK;
          end else if (tenant_ready[cur_q]) begin
            cur_ctx_q  <= ctx_of[cur_q];
            stint_on_q <= stint_due_q[cur_q];
            visit_q    <= V_SERVE;
          end
        end
        V_SERVE: begin
          if (!charging && (visit_over || interrupt)) begin
            if (!visit_over) begin
              resume_valid_q <= 1'b1;
              resume_q <= cur_q;
              resume_stint_on_q <= stint_on_q;
              resume_used_q <= stint_used_q;
            end
            visit_q <= V_PICK;
          end
        end
        default: visit_q <= V_PICK;
      endcase
    end
  end

  // Mark a tenant for a stint when it is filled, and count what its stint has taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stint_due_q  <= '0;
      stint_used_q <= '0;
    end else begin
      if (fill_i) stint_due_q[fill_tenant_i] <= 1'b1;
      if (visit_q == V_WAIT && tenant_ready[cur_q] && deficit_positive && in_round[cur_q] &&
          !interrupt) begin
        stint_due_q[cur_q] <= 1'b0;
        stint_used_q <= '0;
      end else if (visit_q == V_PICK && pick_valid && pick_resume) begin
        // A visit put aside while it waited for its fill may come back already filled
        if (tenant_ready[pick] && stint_due_q[pick]) begin
          stint_due_q[pick] <= 1'b0;
          stint_used_q <= '0;
        end else begin
          stint_used_q <= resume_used_q;
        end
      end else if (charge_sub_q && charge_visit_sub_q && stint_used_q[STINT_W] == 1'b0) begin
        stint_used_q <= stint_used_q + (STINT_W + 1)'(cost_q);
      end
    end
  end

  // Credit a visit, charge each page, and clear tenants that sat out a whole round
  logic [CostW-1:0] array_cost;
  logic [CostW-1:0] read_cost;
  logic [GroupCntW-1:0] groups;
  sum_t credited;

  assign groups = GroupCntW'((page_o.tokens + 5'd3) >> $clog2(GROUP_TOKENS));
  assign array_cost = CostW'((ROW_W + 1)'(page_o.rows_m1) + (ROW_W + 1)'(1)) * CostW'(groups);
  assign read_cost = CostW'(page_o.tokens) << BeatShift;
  assign credited = sum_t'($signed(deficit_q[cur_q])) + sum_t'({1'b0, credit_q});

  // Bound the credit a tenant banks between jobs to one visit
  sum_t credit_bound;
  logic [DeficitW-1:0] deficit_kept;

  assign credit_bound = sum_t'({1'b0, credit_q});
  assign deficit_kept = (sum_t'($signed(deficit_q[cur_q])) > credit_bound) ? deficit_q[cur_q] :
                        DeficitW'(credit_bound);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      fresh_q <= '1;
      had_job_q <= '0;
      credit_q <= '0;
      charge_cost_q <= 1'b0;
      charge_sub_q <= 1'b0;
      charge_visit_q <= 1'b0;
      charge_visit_sub_q <= 1'b0;
      charge_tenant_q <= '0;
      cost_q <= '0;
    end else begin
      charge_cost_q <= any_load;
      charge_sub_q  <= charge_cost_q;
      charge_visit_q <= load;
      charge_visit_sub_q <= charge_visit_q;
      if (any_load) charge_tenant_q <= tenant_q[page_ctx];
      if (charge_cost_q) begin
        cost_q <= (array_cost > read_cost) ? array_cost : read_cost;
      end
      if (visit_q == V_CREDIT) begin
        credit_q <= CreditW'(weight_i[cur_q]) * CreditW'(quantum_i);
      end

      if (visit_q == V_PICK && pick_valid && pick_jump) begin
        fresh_q[pick] <= 1'b0;
      end
      if (visit_q == V_PICK && round_end) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (!had_job_q[t]) begin
            deficit_q[t] <= '0;
            fresh_q[t]   <= 1'b1;
          end
        end
        had_job_q <= backlogged_i;
      end else begin
        had_job_q <= had_job_q | backlogged_i;
      end

      if (visit_q == V_ADD && !charging) begin
        if (passing[cur_q] && !tenant_ready[cur_q] && credited > credit_bound) begin
          deficit_q[cur_q] <= deficit_kept;
        end else begin
          deficit_q[cur_q] <= (credited > DeficitMax) ? DeficitW'(DeficitMax) : DeficitW'(credited);
        end
      end
      if (charge_sub_q) begin
        deficit_q[charge_tenant_q] <= deficit_q[charge_tenant_q] - DeficitW'(cost_q);
      end
    end
  end

  // Load a page and move the cursor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_o <= 1'b0;
    end else if (any_load) begin
      page_valid_o <= 1'b1;
    end else if (page_ready_i) begin
      page_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_load) begin
      page_o <= next_page;
    end
  end

  logic [NUM_CONTEXTS-1:0] keep_ctx;
  logic [NUM_CONTEXTS-1:0] loaded_ctx;

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      keep_ctx[c] = start_i && start_keep_i && start_ctx_i == ctx_t'(c);
      loaded_ctx[c] = any_load && page_ctx == ctx_t'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      issued_all_q <= '0;
      first_q <= '0;
      block_q <= '0;
      prefix_left_q <= '0;
      tree_page_q <= '0;
      tree_left_q <= '0;
      primed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (start_i && !start_keep_i && start_ctx_i == ctx_t'(c)) begin
          active_q[c] <= !start_prime_i;
          primed_q[c] <= start_prime_i;
          issued_all_q[c] <= 1'b0;
          first_q[c] <= start_first_i;
          block_q[c] <= start_block_i;
          prefix_left_q[c] <= start_prefix_left_i;
          tree_page_q[c] <= start_tree_page_i;
          tree_left_q[c] <= start_tree_left_i;
        end else if (keep_ctx[c] || loaded_ctx[c]) begin
          // A primed page held back by its tenant's debt can go out in the cycle its stream
          // starts, so the stream start keeps the cursor's step
          if (keep_ctx[c]) begin
            active_q[c] <= !issued_all_q[c];
            primed_q[c] <= 1'b0;
          end
          if (loaded_ctx[c]) begin
            primed_q[c] <= 1'b0;
            first_q[c] <= 1'b0;
            if (next_prefix) begin
              block_q[c] <= block_q[c] + (BLOCK_W + 1)'(1);
              prefix_left_q[c] <= prefix_left_q[c] - (BLOCK_W + 1)'(1);
            end else begin
              tree_page_q[c] <= tree_page_q[c] + TreePageW'(1);
              tree_left_q[c] <= tree_left_q[c] - TreeCntW'(1);
            end
            if (next_page.last) begin
              active_q[c] <= 1'b0;
              issued_all_q[c] <= 1'b1;
            end
          end
        end else if (stop_i[c] || park_i[c]) begin
          active_q[c] <= 1'b0;
          primed_q[c] <= 1'b0;
        end else if (!prime_ok_i[c]) begin
          primed_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (start_i && !start_keep_i && start_ctx_i == ctx_t'(c)) begin
        tenant_q[c] <= start_tenant_i;
        seq_q[c] <= start_seq_i;
        slot_q[c] <= start_slot_i;
        rows_m1_q[c] <= start_rows_m1_i;
        key_q[c] <= start_key_i;
        value_q[c] <= start_value_i;
        prefix_last_q[c] <= start_prefix_last_i;
        tree_last_q[c] <= start_tree_last_i;
      end else if (any_load && page_ctx == ctx_t'(c) && !next_prefix) begin
        key_q[c]   <= key_q[c] + (addr_t'(1) << KeyShift);
        value_q[c] <= value_q[c] + (addr_t'(1) << KeyShift);
      end
    end
  end

  // Count page tickets in flight, from the request to its retire or refusal
  logic [NUM_CONTEXTS-1:0] ticket_add;
  logic [NUM_CONTEXTS-1:0] ticket_done;
  logic [NUM_CONTEXTS-1:0] ticket_fail;

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      ticket_add[c]  = any_load && page_ctx == ctx_t'(c);
      ticket_done[c] = ticket_done_valid_i && ticket_done_ctx_i == ctx_t'(c);
      ticket_fail[c] = page_fail_valid_i && page_fail_ctx_i == ctx_t'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tickets_q <= '0;
      total_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        tickets_q[c] <= tickets_q[c] + TicketW'(ticket_add[c]) - TicketW'(ticket_done[c]) -
                        TicketW'(ticket_fail[c]);
      end
      total_q <= total_q + TotalW'(any_load) - TotalW'(ticket_done_valid_i) -
                 TotalW'(page_fail_valid_i);
    end
  end

  assign tickets_o = tickets_q;
  assign primed_o  = primed_q;

  // Count the pages loaded since each context's last page. Pages retire in load order, so the
  // context with the largest count has its tickets back first. The count saturates past the
  // page limit, where it no longer orders anything.
  logic [NUM_CONTEXTS-1:0][AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '1;
    end else if (any_load) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (page_ctx == ctx_t'(c)) begin
          age_q[c] <= '0;
        end else if (age_q[c] != '1) begin
          age_q[c] <= age_q[c] + AgeW'(1);
        end
      end
    end
  end

  assign age_o = age_q;
  assign issued_all_o = issued_all_q;
  assign first_o = first_q;
  assign block_o = block_q;
  assign prefix_left_o = prefix_left_q;
  assign tree_page_o = tree_page_q;
  assign tree_left_o = tree_left_q;

  // Show the visit to the choice of victims and fills
  assign visit_tenant_o = cur_q;
  assign waiting_o = (visit_q == V_WAIT) && deficit_positive && !tenant_ready[cur_q] &&
                     !passing[cur_q];

  always_comb begin
    visit_ctx_valid_o = 1'b0;
    visit_ctx_o = cur_ctx_q;
    if (visit_q == V_PICK) begin
      visit_ctx_valid_o = pick_valid && tenant_ready[pick];
      visit_ctx_o = ctx_of[pick];
    end else if (visit_q == V_SERVE) begin
      visit_ctx_valid_o = 1'b1;
    end else begin
      visit_ctx_valid_o = tenant_ready[cur_q];
      visit_ctx_o = ctx_of[cur_q];
    end
  end

  // Find the next visit: an interrupted one, else the next in round order
  logic [NUM_TENANTS-1:0] earlier;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      earlier[t] = in_round[t] && (tenant_t'(t) < place_q);
    end
  end

  assign next_valid_o  = (resume_valid_q && in_round[resume_q]) || ((later | earlier) != '0);
  assign next_tenant_o = (resume_valid_q && in_round[resume_q]) ? resume_q :
                         (later != '0) ? lowest(later) : lowest(earlier);

  // Refresh one tenant's credit a cycle, and flag the tenants whose next visit will stream
  tenant_t refresh_q;
  logic [NUM_TENANTS-1:0][CreditW-1:0] credit_of_q;
  logic [NUM_TENANTS-1:0] serves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_q <= '0;
      credit_of_q <= '0;
      serves_q <= '0;
    end else begin
      refresh_q <= refresh_q + tenant_t'(1);
      credit_of_q[refresh_q] <= CreditW'(weight_i[refresh_q]) * CreditW'(quantum_i);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        serves_q[t] <= (sum_t'($signed(deficit_q[t])) + sum_t'({1'b0, credit_of_q[t]})) >
                       sum_t'(0);
      end
    end
  end

  assign serves_o = serves_q;
  assign fresh_o  = fresh_q;

  // Note the contexts that have loaded a page since their job started or resumed
  logic [NUM_CONTEXTS-1:0] paged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paged_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (start_i && start_ctx_i == ctx_t'(c)) begin
          paged_q[c] <= 1'b0;
        end else if (load && cur_ctx_q == ctx_t'(c)) begin
          paged_q[c] <= 1'b1;
        end
      end
    end
  end

  assign paged_o = paged_q;

  // Checks
  `YR_ASSERT_STABLE(a_page_stable, page_valid_o, page_ready_i, page_o)
  `YR_ASSERT(a_total_limit, total_q <= TotalW'(MAX_PAGES))
  `YR_ASSERT_NEVER(a_done_underflow, ticket_done_valid_i && tickets_q[ticket_done_ctx_i] == '0)
  `YR_ASSERT_NEVER(a_fail_underflow, page_fail_valid_i && tickets_q[page_fail_ctx_i] == '0)
  logic same_ctx_out;
  assign same_ctx_out = ticket_done_valid_i && page_fail_valid_i &&
                        (ticket_done_ctx_i == page_fail_ctx_i);
  `YR_ASSERT_NEVER(a_both_underflow, same_ctx_out && tickets_q[page_fail_ctx_i] < TicketW'(2))
  `YR_ASSERT_NEVER(a_start_active, start_i && active_q[start_ctx_i])
  `YR_ASSERT_NEVER(a_start_tickets, start_i && !start_keep_i && tickets_q[start_ctx_i] != '0)
  `YR_ASSERT(a_start_pages, (start_i && !start_keep_i) |-> (start_tree_left_i != '0))
  `YR_ASSERT(a_prime_first, prime_load |-> first_q[prime_ctx])
  `YR_ASSERT_NEVER(a_prime_and_visit, prime_load && load)
  `YR_ASSERT_NEVER(a_park_loaded, any_load && park_i[page_ctx])
  `YR_ASSERT_NEVER(a_drain_loaded, load && drain_i[cur_ctx_q])

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_park_checks
    `YR_ASSERT(a_park_drained, park_i[c] |-> (tickets_q[c] == '0 && !issued_all_q[c]))
  end
  `YR_ASSERT(a_load_own_context, load |-> (tenant_q[cur_ctx_q] == cur_q && ctx_ready[cur_ctx_q]))
  `YR_ASSERT(a_credit_nonzero, (visit_q == V_ADD) |-> (credit_q != '0))
  `YR_ASSERT(a_hold_limit, (hold_i && load) |-> (tickets_q[cur_ctx_q] < TicketW'(HOLD_PAGES)))
  `YR_ASSERT(a_total_is_sum, total_q == tickets_q[0] + tickets_q[1] + tickets_q[2] + tickets_q[3])
  `YR_ASSERT_KNOWN(a_visit_known, visit_q)

`ifndef SYNTHESIS
  // Bound the visits that other tenants start while a tenant stays ready: at most one regular
  // visit and one jump of each other tenant before its own pick
  localparam int unsigned TurnBound = 2 * (NUM_TENANTS - 1);

  logic picking;

  assign picking = (visit_q == V_PICK) && pick_valid;

  for (genvar w = 0; w < NUM_TENANTS; w++) begin : g_turn_checks
    logic [7:0] others_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_q <= '0;
      end else if (!tenant_ready[w] || (picking && pick == tenant_t'(w))) begin
        others_q <= '0;
      end else if (picking && !pick_resume) begin
        others_q <= others_q + 8'd1;
      end
    end

    `YR_ASSERT(a_turn_bound, others_q <= 8'(TurnBound))
  end

  // Keep every deficit above one stint and two pages below zero, and credit a ready tenant at most
  // the regular visits it needs to repay that before its next page. The second page is a new
  // job's first page, which is charged at its claim before the tenant's first visit. A fill that meets an
  // interrupted visit of its tenant lets the resumed visit start a second stint, so the checks of
  // that tenant wait until its deficit is positive again.
  localparam int unsigned PageCost = MAX_ROWS * PAGE_GROUPS;

  logic [STINT_W-1:0] stint_peak_q;
  sum_t deficit_floor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stint_peak_q <= '0;
    end else if (stint_i > stint_peak_q) begin
      stint_peak_q <= stint_i;
    end
  end

  assign deficit_floor = -(sum_t'({1'b0, stint_peak_q}) + sum_t'(2 * PageCost));

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_credit_checks
    logic [7:0] credits_q;
    logic [CreditW-1:0] credit_low_q;
    logic [CreditW-1:0] credit_now;
    logic restarted_q;
    logic window_reset;

    assign credit_now = CreditW'(weight_i[t]) * CreditW'(quantum_i);
    assign window_reset = !tenant_ready[t] || (load && cur_q == tenant_t'(t)) || restarted_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        restarted_q <= 1'b0;
      end else if (fill_i && fill_tenant_i == tenant_t'(t) && resume_valid_q &&
                   resume_q == tenant_t'(t)) begin
        restarted_q <= 1'b1;
      end else if (!deficit_q[t][DeficitW-1] && deficit_q[t] != '0) begin
        restarted_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credits_q <= '0;
        credit_low_q <= '0;
      end else if (window_reset) begin
        credits_q <= '0;
        credit_low_q <= credit_now;
      end else begin
        if (visit_q == V_ADD && !charging && cur_q == tenant_t'(t) && !jump_q &&
            credits_q != '1) begin
          credits_q <= credits_q + 8'd1;
        end
        if (credit_now < credit_low_q) credit_low_q <= credit_now;
      end
    end

    `YR_ASSERT(a_deficit_floor, !restarted_q |-> (sum_t'($signed(deficit_q[t])) > deficit_floor))
    `YR_ASSERT(a_credit_bound,
               (!restarted_q && credits_q != '0) |->
               ((DeficitW + 8)'(credits_q - 8'd1) * (DeficitW + 8)'(credit_low_q) <
                (DeficitW + 8)'(stint_peak_q) + (DeficitW + 8)'(2 * PageCost)))
  end
`endif

endmodule
