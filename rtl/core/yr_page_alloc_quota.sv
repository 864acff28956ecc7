// Page allocator reserve and charges

module yr_page_alloc_quota
  import yr_pkg::*;
#(
    localparam int unsigned PagesW   = POOL_PAGES_W,
    localparam int unsigned NumLanes = NUM_COUNT_LANES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,

    // Reservations held for a register check
    input  logic hold_i,
    output logic held_o,

    input  logic         reserve_valid_i,
    output logic         reserve_ready_o,
    input  reserve_req_t reserve_req_i,
    output logic         reserve_rsp_valid_o,
    input  logic         reserve_rsp_ready_i,
    output reserve_rsp_t reserve_rsp_o,

    input logic [     PagesW-1:0]             pool_pages_i,
    input logic [NUM_TENANTS-1:0][PagesW-1:0] reserve_i,
    input logic [NUM_TENANTS-1:0][PagesW-1:0] limit_i,

    // Charge events
    input logic                   taken_i,
    input tenant_t                taken_tenant_i,
    input logic    [NumLanes-1:0] freed_valid_i,
    input tenant_t [NumLanes-1:0] freed_owner_i,
    input logic    [NumLanes-1:0] freed_defer_i,
    input logic                   splice_valid_i,
    input tenant_t                splice_tenant_i,

    output logic [NUM_TENANTS-1:0][PagesW-1:0] used_o,
    output logic [NUM_TENANTS-1:0][PagesW-1:0] deferred_o,
    output logic [     PagesW-1:0]             free_pages_o
);
  `include "yr_assert.svh"

  localparam int unsigned NumStages = 5;
  localparam int unsigned NumGroups = 4;
  localparam int unsigned GroupSize = NUM_TENANTS / NumGroups;
  localparam int unsigned WideW = PagesW + 1;
  localparam int unsigned GroupW = PagesW + $clog2(GroupSize);
  localparam int unsigned TotalW = PagesW + $clog2(NUM_TENANTS);
  localparam int unsigned FreedW = $clog2(NumLanes + 1);

  // Counters and register copies
  logic [NUM_TENANTS-1:0][PagesW-1:0] used_q, used_d;
  logic [NUM_TENANTS-1:0][PagesW-1:0] pending_q, pending_d;
  logic [NUM_TENANTS-1:0][PagesW-1:0] deferred_q, deferred_d;
  logic [PagesW-1:0] out_q, out_d;
  logic [NUM_TENANTS-1:0][PagesW-1:0] reserve_q;
  logic [NUM_TENANTS-1:0][PagesW-1:0] limit_q;

  // Decision pipeline
  logic held_q;
  logic busy_q;
  logic [NumStages-1:0] stage_q;
  reserve_req_t req_q;
  logic [NUM_TENANTS-1:0][PagesW-1:0] claim_q;
  logic [PagesW-1:0] own_used_q;
  logic [PagesW-1:0] own_reserve_q;
  logic [PagesW-1:0] own_limit_q;
  logic [NumGroups-1:0][GroupW-1:0] group_q;
  logic [NumLanes-1:0] freed_valid_q;
  tenant_t [NumLanes-1:0] freed_owner_q;
  logic [NumLanes-1:0] freed_defer_q;
  logic [PagesW-1:0] free_pages_q;
  logic [WideW-1:0] new_used_q;
  logic [PagesW-1:0] old_claim_q;
  logic [TotalW-1:0] total_q;
  logic [WideW-1:0] growth_q;
  logic within_limit_q;
  status_e status_q;

  logic rsp_space;
  logic rsp_push;
  reserve_rsp_t rsp;
  logic release_now;
  logic grant_now;
  logic [WideW-1:0] new_claim;
  logic [TotalW:0] claim_after;
  logic [NUM_TENANTS-1:0][FreedW-1:0] freed_count;
  logic [NUM_TENANTS-1:0][FreedW-1:0] defer_count;
  logic [FreedW-1:0] freed_total;
  logic [PagesW-1:0] splice_pages;

  assign reserve_ready_o = alive_i && !busy_q && rsp_space && !hold_i;
  assign release_now = stage_q[0] && (req_q.op == RSV_RELEASE);
  assign grant_now = stage_q[NumStages-1] && (status_q == ST_OK);
  assign splice_pages = deferred_q[splice_tenant_i];

  // Walk a reservation through snapshot, sums, claim and decision. Once the hold has met no
  // decision under way, the charges can only fall until the hold ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      busy_q  <= 1'b0;
      stage_q <= '0;
      req_q   <= '0;
    end else begin
      held_q  <= hold_i && !busy_q;
      stage_q <= {stage_q[NumStages-2:0], 1'b0};
      if (reserve_valid_i && reserve_ready_o) begin
        busy_q  <= 1'b1;
        stage_q <= NumStages'(1);
        req_q   <= reserve_req_i;
      end else if (release_now) begin
        busy_q  <= 1'b0;
        stage_q <= '0;
      end else if (stage_q[NumStages-1]) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign new_claim   = (new_used_q > WideW'(own_reserve_q)) ? new_used_q : WideW'(own_reserve_q);
  assign claim_after = (TotalW + 1)'(total_q) + (TotalW + 1)'(growth_q);

  // The free pages cover every unused reserve exactly when the sum of max(used, RESERVE) over
  // the tenants fits the pool, and that sum needs no signed arithmetic
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        claim_q[t] <= (used_q[t] > reserve_q[t]) ? used_q[t] : reserve_q[t];
      end
      own_used_q    <= used_q[req_q.tenant];
      own_reserve_q <= reserve_q[req_q.tenant];
      own_limit_q   <= limit_q[req_q.tenant];
    end
    if (stage_q[1]) begin
      for (int g = 0; g < NumGroups; g++) begin
        logic [GroupW-1:0] sum;
        sum = '0;
        for (int k = 0; k < GroupSize; k++) begin
          sum = sum + GroupW'(claim_q[g*GroupSize+k]);
        end
        group_q[g] <= sum;
      end
      new_used_q  <= WideW'(own_used_q) + WideW'(req_q.pages);
      old_claim_q <= (own_used_q > own_reserve_q) ? own_used_q : own_reserve_q;
    end
    if (stage_q[2]) begin
      logic [TotalW-1:0] sum;
      sum = '0;
      for (int g = 0; g < NumGroups; g++) begin
        sum = sum + TotalW'(group_q[g]);
      end
      total_q <= sum;
      growth_q <= new_claim - WideW'(old_claim_q);
      within_limit_q <= new_used_q <= WideW'(own_limit_q);
    end
    if (stage_q[3]) begin
      if (!within_limit_q) begin
        status_q <= ST_QUOTA_EXCEEDED;
      end else if (claim_after > (TotalW + 1)'(pool_pages_i)) begin
        status_q <= ST_POOL_EMPTY;
      end else begin
        status_q <= ST_OK;
      end
    end
  end

  // Count the pages freed and deferred per tenant a cycle late, off the update path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_valid_q <= '0;
      freed_owner_q <= '0;
      freed_defer_q <= '0;
    end else begin
      freed_valid_q <= freed_valid_i;
      freed_owner_q <= freed_owner_i;
      freed_defer_q <= freed_defer_i;
    end
  end

  always_comb begin
    freed_total = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      freed_count[t] = '0;
      defer_count[t] = '0;
      for (int p = 0; p < NumLanes; p++) begin
        if (freed_valid_q[p] && (freed_owner_q[p] == tenant_t'(t))) begin
          if (freed_defer_q[p]) begin
            defer_count[t] = defer_count[t] + 1'b1;
          end else begin
            freed_count[t] = freed_count[t] + 1'b1;
          end
        end
      end
    end
    for (int p = 0; p < NumLanes; p++) begin
      freed_total = freed_total + FreedW'(freed_valid_q[p] && !freed_defer_q[p]);
    end
  end

  // Update the charges
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [PagesW-1:0] grown;
      logic [PagesW-1:0] returned;
      logic [PagesW-1:0] spliced;
      logic [PagesW-1:0] taken;
      grown = (grant_now && (req_q.tenant == tenant_t'(t))) ? req_q.pages : '0;
      returned = (release_now && (req_q.tenant == tenant_t'(t))) ? req_q.pages : '0;
      spliced = (splice_valid_i && (splice_tenant_i == tenant_t'(t))) ? deferred_q[t] : '0;
      taken = PagesW'(taken_i && (taken_tenant_i == tenant_t'(t)));
      used_d[t] = used_q[t] + grown - returned - spliced - PagesW'(freed_count[t]);
      pending_d[t] = pending_q[t] + grown - returned - taken;
      deferred_d[t] = (splice_valid_i && (splice_tenant_i == tenant_t'(t))) ?
          '0 : deferred_q[t] + PagesW'(defer_count[t]);
    end
    out_d = out_q + PagesW'(taken_i) - PagesW'(freed_total) - (splice_valid_i ? splice_pages : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      pending_q    <= '0;
      deferred_q   <= '0;
      out_q        <= '0;
      free_pages_q <= '0;
      reserve_q    <= '0;
      limit_q      <= '0;
    end else begin
      used_q       <= used_d;
      pending_q    <= pending_d;
      deferred_q   <= deferred_d;
      out_q        <= out_d;
      free_pages_q <= pool_pages_i - out_q;
      reserve_q    <= reserve_i;
      limit_q      <= limit_i;
    end
  end

  // Answer a release at once and a reservation after its decision
  assign rsp_push = release_now || stage_q[NumStages-1];
  assign rsp = '{status: release_now ? ST_OK : status_q};

  yr_fifo #(
      .T(reserve_rsp_t),
      .DEPTH(2)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rsp_push),
      .push_i      (rsp),
      .push_ready_o(rsp_space),
      .pop_valid_o (reserve_rsp_valid_o),
      .pop_o       (reserve_rsp_o),
      .pop_ready_i (reserve_rsp_ready_i),
      .count_o     ()
  );

  assign held_o = held_q;
  assign used_o = used_q;
  assign deferred_o = deferred_q;
  assign free_pages_o = free_pages_q;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_checks
    `YR_ASSERT_NEVER(take_unreserved_a,
                     taken_i && (taken_tenant_i == tenant_t'(t)) && (pending_q[t] == '0))
    `YR_ASSERT_NEVER(release_unreserved_a,
                     release_now && (req_q.tenant == tenant_t'(t)) && (req_q.pages > pending_q[t]))
    `YR_ASSERT_NEVER(splice_with_defer_a,
                     splice_valid_i && (splice_tenant_i == tenant_t'(t)) && (defer_count[t] != '0))
  end

  `YR_ASSERT_STABLE(reserve_stable_a, reserve_valid_i, reserve_ready_o, reserve_req_i)
  `YR_ASSERT_NEVER(held_busy_a, held_q && busy_q)
  `YR_ASSERT_NEVER(held_grant_a, held_q && grant_now)
  `YR_ASSERT_NEVER(rsp_lost_a, rsp_push && !rsp_space)
  `YR_ASSERT_NEVER(out_over_pool_a, out_q > pool_pages_i)
  `YR_ASSERT_KNOWN(reserve_valid_known_a, reserve_valid_i)

endmodule
