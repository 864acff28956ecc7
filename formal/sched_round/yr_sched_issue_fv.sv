// Scheduler round proof

module yr_sched_issue_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tenant_t watch_i,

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

    input logic                             start_i,
    input ctx_t                             start_ctx_i,
    input tenant_t                          start_tenant_i,
    input logic     [PAGE_TOKEN_CNT_W-1:0]  start_prefix_last_i,
    input logic     [PAGE_TOKEN_CNT_W-1:0]  start_tree_last_i,
    input logic     [            BLOCK_W:0] start_prefix_left_i,
    input logic     [                  2:0] start_tree_left_i,
    input row_idx_t                         start_rows_m1_i,
    input logic                             start_first_i,
    input logic                             start_prime_i,
    input logic                             start_keep_i,

    input logic [NUM_CONTEXTS-1:0] stop_i,
    input logic [NUM_CONTEXTS-1:0] park_i,
    input logic [NUM_CONTEXTS-1:0] drain_i,
    input logic [NUM_CONTEXTS-1:0] prime_ok_i,

    input logic page_ready_i,
    input logic page_fail_valid_i,
    input ctx_t page_fail_ctx_i,
    input logic ticket_done_valid_i,
    input ctx_t ticket_done_ctx_i
);
  localparam int unsigned Others = NUM_TENANTS - 1;
  localparam int unsigned TurnBound = 2 * Others;
  localparam int unsigned CountW = 6;
  localparam int unsigned WideW = WEIGHT_W + QUANTUM_W + 8;
  localparam int unsigned PageCost = MAX_ROWS * PAGE_GROUPS;

  logic [NUM_CONTEXTS-1:0] issued_all;
  logic [NUM_CONTEXTS-1:0][2:0] tickets;
  tenant_t visit_tenant;
  logic visit_ctx_valid;
  ctx_t visit_ctx;
  logic page_valid;
  page_req_t page;

  yr_sched_issue #(
      .MAX_PAGES (4),
      .HOLD_PAGES(3)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .quantum_i          (quantum_i),
      .stint_i            (stint_i),
      .weight_i           (weight_i),
      .backlogged_i       (backlogged_i),
      .owed_i             (owed_i),
      .between_i          (between_i),
      .fill_i             (fill_i),
      .fill_tenant_i      (fill_tenant_i),
      .hold_i             (hold_i),
      .reserve_i          (reserve_i),
      .start_i            (start_i),
      .start_prime_i      (start_prime_i),
      .start_keep_i       (start_keep_i),
      .start_ctx_i        (start_ctx_i),
      .start_tenant_i     (start_tenant_i),
      .start_seq_i        ('0),
      .start_slot_i       ('0),
      .start_rows_m1_i    (start_rows_m1_i),
      .start_key_i        ('0),
      .start_value_i      ('0),
      .start_block_i      ('0),
      .start_prefix_left_i(start_prefix_left_i),
      .start_prefix_last_i(start_prefix_last_i),
      .start_tree_page_i  ('0),
      .start_tree_left_i  (start_tree_left_i),
      .start_tree_last_i  (start_tree_last_i),
      .start_first_i      (start_first_i),
      .stop_i             (stop_i),
      .park_i             (park_i),
      .drain_i            (drain_i),
      .prime_ok_i         (prime_ok_i),
      .issued_all_o       (issued_all),
      .tickets_o          (tickets),
      .primed_o           (),
      .age_o              (),
      .first_o            (),
      .block_o            (),
      .prefix_left_o      (),
      .tree_page_o        (),
      .tree_left_o        (),
      .visit_tenant_o     (visit_tenant),
      .visit_ctx_valid_o  (visit_ctx_valid),
      .visit_ctx_o        (visit_ctx),
      .waiting_o          (),
      .next_valid_o       (),
      .next_tenant_o      (),
      .serves_o           (),
      .fresh_o            (),
      .paged_o            (),
      .page_valid_o       (page_valid),
      .page_o             (page),
      .page_ready_i       (page_ready_i),
      .page_fail_valid_i  (page_fail_valid_i),
      .page_fail_ctx_i    (page_fail_ctx_i),
      .ticket_done_valid_i(ticket_done_valid_i),
      .ticket_done_ctx_i  (ticket_done_ctx_i)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Keep the settings and the watched tenant fixed after reset
  tenant_t watch_q;
  logic [QUANTUM_W-1:0] quantum_q;
  logic [STINT_W-1:0] stint_q;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    quantum_q <= quantum_i;
    stint_q <= stint_i;
    weight_q <= weight_i;
  end

  // Follow the contexts claimed by a new job that still sets up. The job table lets such a
  // context load its first page (prime_ok_i) from the claim until the stream starts without a
  // break, so a drop of prime_ok_i ends the claim.
  logic [NUM_CONTEXTS-1:0] claimed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (start_i && start_ctx_i == ctx_t'(c)) begin
          claimed_q[c] <= start_prime_i;
        end else if (!prime_ok_i[c]) begin
          claimed_q[c] <= 1'b0;
        end
      end
    end
  end

  // Constrain the job table and the arrays to what they do
  logic [NUM_TENANTS-1:0] active_of;
  logic serving;

  assign serving = 3'(u_dut.visit_q) == 3'd4;

  always_comb begin
    active_of = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (u_dut.active_q[c]) active_of[u_dut.tenant_q[c]] = 1'b1;
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (watch_i == watch_q && quantum_i == quantum_q && stint_i == stint_q &&
              weight_i == weight_q);
    end
    assume (quantum_i != '0);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      assume (weight_i[t] != '0);
      if (active_of[t] || owed_i[t]) assume (backlogged_i[t]);
    end
    if (start_i) begin
      assume (!u_dut.active_q[start_ctx_i] && !active_of[start_tenant_i]);
      assume (!(serving && u_dut.cur_q == start_tenant_i));
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (c != int'(start_ctx_i) && claimed_q[c]) assume (u_dut.tenant_q[c] != start_tenant_i);
      end
    end

    // Keep a claimed job's cursor only on its own context, and start any other stream on a
    // drained context that is not primed
    if (start_i && start_keep_i) begin
      assume (!start_prime_i && claimed_q[start_ctx_i] && prime_ok_i[start_ctx_i] &&
              u_dut.tenant_q[start_ctx_i] == start_tenant_i);
    end
    if (start_i && !start_keep_i) begin
      assume (tickets[start_ctx_i] == '0 && !u_dut.primed_q[start_ctx_i]);
      assume (start_tree_left_i != '0);
      assume (start_prefix_last_i != '0 && start_prefix_last_i <= PAGE_TOKEN_CNT_W'(PAGE_TOKENS));
      assume (start_tree_last_i != '0 && start_tree_last_i <= PAGE_TOKEN_CNT_W'(PAGE_TOKENS));
    end

    // Fill only a job that has no context, and never the tenant of the visit in progress or of an
    // interrupted one
    if (fill_i) begin
      assume (!active_of[fill_tenant_i] && !(serving && u_dut.cur_q == fill_tenant_i) &&
              !(u_dut.resume_valid_q && u_dut.resume_q == fill_tenant_i));
    end
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (park_i[c]) begin
        assume (tickets[c] == '0 && !issued_all[c] && !(visit_ctx_valid && visit_ctx == ctx_t'(c)));
      end
    end
    if (ticket_done_valid_i) assume (tickets[ticket_done_ctx_i] != '0);
    if (page_fail_valid_i) assume (tickets[page_fail_ctx_i] != '0);
    if (ticket_done_valid_i && page_fail_valid_i && ticket_done_ctx_i == page_fail_ctx_i) begin
      assume (tickets[page_fail_ctx_i] >= 3'd2);
    end
  end

  // Follow the picks and the round's place
  logic picking;
  tenant_t place;

  assign picking = (3'(u_dut.visit_q) == 3'd0) && u_dut.pick_valid;
  assign place = u_dut.place_q;

  // Count the visits that other tenants start while the watched tenant stays ready, regular ones
  // and jumps apart, from the watched tenant's last pick
  logic watch_ready;
  logic watch_picked;
  logic [CountW-1:0] regular_q;
  logic [CountW-1:0] jumps_q;
  logic [NUM_TENANTS-1:0] jumped_q;
  logic wrapped_q;

  assign watch_ready = u_dut.tenant_ready[watch_q];
  assign watch_picked = picking && u_dut.pick == watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !watch_ready || watch_picked) begin
      regular_q <= '0;
      jumps_q <= '0;
      jumped_q <= '0;
      wrapped_q <= 1'b0;
    end else if (picking && u_dut.pick_jump) begin
      jumps_q <= jumps_q + 1'b1;
      jumped_q[u_dut.pick] <= 1'b1;
    end else if (picking && !u_dut.pick_resume) begin
      regular_q <= regular_q + 1'b1;
      if (u_dut.round_end) wrapped_q <= 1'b1;
    end
  end

  // Count the tenants still to come before the watched one from the round's place
  tenant_t ahead;
  logic [CountW-1:0] jumped_count;

  assign ahead = watch_q - place - 1'b1;

  always_comb begin
    jumped_count = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      jumped_count = jumped_count + CountW'(jumped_q[t]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      turn_bound : assert (8'(regular_q) + 8'(jumps_q) <= 8'(TurnBound));

      // Relate the counts to the round's place and to the newly backlogged tenants
      regular_left : assert (8'(regular_q) + 8'(ahead) <= 8'(Others));
      jumps_counted : assert (jumps_q == jumped_count && !jumped_q[watch_q]);
      if (!u_dut.jump_q) place_cur : assert (u_dut.cur_q == place);
      if (u_dut.resume_valid_q) place_resume : assert (u_dut.resume_q == place);
      if (wrapped_q) wrapped_before : assert (place < watch_q);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (jumped_q[t]) begin
          assert (!u_dut.fresh_q[t] && (wrapped_q || u_dut.had_job_q[t]));
        end
      end
      visit_legal : assert (3'(u_dut.visit_q) <= 3'd4);

      // Charge every visit's page, and a primed page outside the visits
      prime_charge : assert ((!u_dut.charge_visit_q || u_dut.charge_cost_q) &&
                             (!u_dut.charge_visit_sub_q || u_dut.charge_sub_q));
    end
  end

  // Count the credited visits of the watched tenant since its last page, while it stays ready
  typedef logic signed [WideW-1:0] wide_t;

  logic [CountW-1:0] credits_q;
  logic watch_load;
  wide_t deficit;
  wide_t stint;
  wide_t credit;
  wide_t used;
  wide_t resume_used;
  wide_t floor_value;
  wide_t deficit_max;

  assign watch_load = u_dut.load && u_dut.cur_q == watch_q;
  assign deficit = wide_t'($signed(u_dut.deficit_q[watch_q]));
  assign stint = wide_t'({1'b0, stint_q});
  assign credit = wide_t'({1'b0, weight_q[watch_q]}) * wide_t'({1'b0, quantum_q});
  assign used = wide_t'({1'b0, u_dut.stint_used_q});
  assign resume_used = wide_t'({1'b0, u_dut.resume_used_q});
  assign floor_value = -(stint + wide_t'(2 * PageCost));
  assign deficit_max = wide_t'(u_dut.DeficitMax);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !watch_ready || watch_load) begin
      credits_q <= '0;
    end else if (3'(u_dut.visit_q) == 3'd3 && !u_dut.charging && u_dut.cur_q == watch_q &&
                 !u_dut.jump_q && credits_q != '1) begin
      credits_q <= credits_q + 1'b1;
    end
  end

  logic watch_serving;
  logic watch_resumes;

  assign watch_serving = serving && u_dut.cur_q == watch_q;
  assign watch_resumes = u_dut.resume_valid_q && u_dut.resume_q == watch_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // Credit no tenant more regular visits than it needs to repay one stint and two pages
      credit_bound : assert (credits_q == '0 || wide_t'(credits_q - 1'b1) * credit < stint +
                             wide_t'(2 * PageCost));

      // Keep the deficit above one stint and two pages below zero
      deficit_floor : assert (deficit > floor_value);
      if (credits_q != '0) begin
        credit_sum : assert (u_dut.had_job_q[watch_q] &&
                             (deficit > floor_value + wide_t'(credits_q) * credit ||
                              deficit == deficit_max));
        if (deficit > wide_t'(0)) begin
          credit_spent : assert ((u_dut.cur_q == watch_q &&
                                  (3'(u_dut.visit_q) == 3'd1 || serving || u_dut.jump_q)) ||
                                 watch_resumes);
        end
      end

      // Tie a stint's deficit to the cost it has charged, while it serves or waits to resume. A
      // primed page of a new job can be charged while the last job's visit waits to resume.
      if (watch_serving && u_dut.stint_on_q && !u_dut.stint_used_q[STINT_W]) begin
        stint_sum : assert (deficit + used + wide_t'(PageCost) >= wide_t'(0));
      end
      if (watch_resumes && u_dut.resume_stint_on_q && !u_dut.resume_used_q[STINT_W]) begin
        resume_sum : assert (deficit + resume_used + wide_t'(PageCost) >= wide_t'(0));
      end
      if (watch_resumes && u_dut.stint_due_q[watch_q]) begin
        resume_due : assert (deficit + wide_t'(PageCost) >= wide_t'(0) &&
                             !u_dut.resume_stint_on_q);
      end
      if (watch_serving) begin
        serve_not_due : assert (!u_dut.stint_due_q[watch_q]);
      end
      if (u_dut.resume_valid_q) begin
        resume_between : assert (u_dut.jump_q || 3'(u_dut.visit_q) == 3'd0);
      end
      if (serving && !u_dut.jump_q) serve_not_fresh : assert (!u_dut.fresh_q[u_dut.cur_q]);
      if (u_dut.resume_valid_q && u_dut.resume_stint_on_q) begin
        resume_not_fresh : assert (!u_dut.fresh_q[u_dut.resume_q] &&
                                   !(u_dut.jump_q && u_dut.resume_q == u_dut.cur_q));
      end
      if (u_dut.charge_visit_q || u_dut.charge_visit_sub_q) begin
        charge_serving : assert (serving && u_dut.charge_tenant_q == u_dut.cur_q);
        if (u_dut.cur_q == watch_q) begin
          charge_fresh : assert (credits_q == '0);
          charge_allowed : assert (deficit > wide_t'(0) || (u_dut.stint_on_q &&
                                   u_dut.stint_used_q < (STINT_W + 1)'(stint_q)));
        end
      end else if (u_dut.charge_cost_q || u_dut.charge_sub_q) begin
        prime_paid : assert (!u_dut.deficit_q[u_dut.charge_tenant_q][u_dut.DeficitW-1]);
        if (u_dut.charge_tenant_q == watch_q) prime_fresh : assert (credits_q == '0);
      end
      if (3'(u_dut.visit_q) == 3'd3) begin
        credit_held : assert (wide_t'({1'b0, u_dut.credit_q}) ==
                              wide_t'({1'b0, weight_q[u_dut.cur_q]}) * wide_t'({1'b0, quantum_q}));
      end
      charge_single : assert (!(u_dut.charge_cost_q && u_dut.charge_sub_q));
      cost_page : assert (u_dut.cost_q <= 9'(PageCost));
      if (u_dut.charge_cost_q) page_tokens : assert (page.tokens <= 5'(PAGE_TOKENS));
      if (u_dut.load) begin
        load_own : assert (u_dut.active_q[u_dut.cur_ctx_q] &&
                           u_dut.tenant_q[u_dut.cur_ctx_q] == u_dut.cur_q);
      end
      if (serving) begin
        for (int c = 0; c < NUM_CONTEXTS; c++) begin
          if (u_dut.active_q[c] && u_dut.tenant_q[c] == u_dut.cur_q) begin
            assert (c == int'(u_dut.cur_ctx_q));
          end
        end
      end
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (u_dut.primed_q[c]) assert (claimed_q[c]);
        if (claimed_q[c]) assert (!u_dut.active_q[c]);
        if (u_dut.active_q[c] || claimed_q[c]) begin
          assert (u_dut.prefix_last_q[c] != '0 && u_dut.prefix_last_q[c] <= 5'(PAGE_TOKENS) &&
                  u_dut.tree_last_q[c] != '0 && u_dut.tree_last_q[c] <= 5'(PAGE_TOKENS));
          for (int d = 0; d < NUM_CONTEXTS; d++) begin
            if (d != c && (u_dut.active_q[d] || claimed_q[d])) begin
              assert (u_dut.tenant_q[c] != u_dut.tenant_q[d]);
            end
          end
        end
      end
    end
  end

endmodule
