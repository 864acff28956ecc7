// Page allocator charge proof

module yr_page_alloc_quota_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         hold_i,
    input logic         reserve_valid_i,
    input reserve_req_t reserve_req_i,
    input logic         reserve_rsp_ready_i,

    input logic [POOL_PAGES_W-1:0]                   pool_pages_i,
    input logic [NUM_TENANTS-1:0][POOL_PAGES_W-1:0]  reserve_i,
    input logic [NUM_TENANTS-1:0][POOL_PAGES_W-1:0]  limit_i,

    input logic                          taken_i,
    input tenant_t                       taken_tenant_i,
    input logic    [NUM_COUNT_LANES-1:0] freed_valid_i,
    input tenant_t [NUM_COUNT_LANES-1:0] freed_owner_i,
    input logic    [NUM_COUNT_LANES-1:0] freed_defer_i,
    input logic                          splice_valid_i,
    input tenant_t                       splice_tenant_i
);
  localparam int unsigned PagesW = POOL_PAGES_W;
  localparam int unsigned WideW = PagesW + 3;

  logic reserve_ready;
  logic held;
  logic reserve_rsp_valid;
  reserve_rsp_t reserve_rsp;
  logic [NUM_TENANTS-1:0][PagesW-1:0] used;
  logic [NUM_TENANTS-1:0][PagesW-1:0] deferred;
  logic [PagesW-1:0] free_pages;

  yr_page_alloc_quota u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alive_i(1'b1),
      .hold_i(hold_i),
      .held_o(held),
      .reserve_valid_i(reserve_valid_i),
      .reserve_ready_o(reserve_ready),
      .reserve_req_i(reserve_req_i),
      .reserve_rsp_valid_o(reserve_rsp_valid),
      .reserve_rsp_ready_i(reserve_rsp_ready_i),
      .reserve_rsp_o(reserve_rsp),
      .pool_pages_i(pool_pages_i),
      .reserve_i(reserve_i),
      .limit_i(limit_i),
      .taken_i(taken_i),
      .taken_tenant_i(taken_tenant_i),
      .freed_valid_i(freed_valid_i),
      .freed_owner_i(freed_owner_i),
      .freed_defer_i(freed_defer_i),
      .splice_valid_i(splice_valid_i),
      .splice_tenant_i(splice_tenant_i),
      .used_o(used),
      .deferred_o(deferred),
      .free_pages_o(free_pages)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Follow each tenant's reserved, taken and deferred pages as the counters apply them
  logic [WideW-1:0] reserved_q[NUM_TENANTS];
  logic [WideW-1:0] taken_q[NUM_TENANTS];
  logic [WideW-1:0] deferred_q[NUM_TENANTS];
  logic [NUM_TENANTS-1:0][PagesW-1:0] limit_q;
  logic [NUM_COUNT_LANES-1:0] freed_valid_q;
  tenant_t [NUM_COUNT_LANES-1:0] freed_owner_q;
  logic [NUM_COUNT_LANES-1:0] freed_defer_q;
  logic [2:0] freed_now[NUM_TENANTS];
  logic [2:0] freed_late[NUM_TENANTS];
  logic [2:0] defer_now[NUM_TENANTS];
  logic [2:0] defer_late[NUM_TENANTS];
  logic grant;
  logic release_op;

  assign grant = u_dut.grant_now;
  assign release_op = u_dut.release_now;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      freed_now[t] = '0;
      freed_late[t] = '0;
      defer_now[t] = '0;
      defer_late[t] = '0;
      for (int p = 0; p < NUM_COUNT_LANES; p++) begin
        if (freed_valid_i[p] && freed_owner_i[p] == tenant_t'(t)) begin
          freed_now[t] = freed_now[t] + 1'b1;
          if (freed_defer_i[p]) defer_now[t] = defer_now[t] + 1'b1;
        end
        if (freed_valid_q[p] && freed_owner_q[p] == tenant_t'(t)) begin
          freed_late[t] = freed_late[t] + 1'b1;
          if (freed_defer_q[p]) defer_late[t] = defer_late[t] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        reserved_q[t] <= '0;
        taken_q[t] <= '0;
        deferred_q[t] <= '0;
      end
      freed_valid_q <= '0;
      limit_q <= limit_i;
    end else begin
      freed_valid_q <= freed_valid_i;
      freed_owner_q <= freed_owner_i;
      freed_defer_q <= freed_defer_i;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [WideW-1:0] reserved;
        logic [WideW-1:0] taken;
        reserved = reserved_q[t];
        taken = taken_q[t] - WideW'(freed_late[t]);
        if (grant && u_dut.req_q.tenant == tenant_t'(t)) reserved = reserved + WideW'(u_dut.req_q.pages);
        if (release_op && u_dut.req_q.tenant == tenant_t'(t)) reserved = reserved - WideW'(u_dut.req_q.pages);
        if (taken_i && taken_tenant_i == tenant_t'(t)) begin
          reserved = reserved - 1'b1;
          taken = taken + 1'b1;
        end
        reserved_q[t] <= reserved;
        taken_q[t] <= taken;
        deferred_q[t] <= (splice_valid_i && splice_tenant_i == tenant_t'(t))
            ? '0 : deferred_q[t] + WideW'(defer_late[t]);
      end
    end
  end

  // Constrain the other parts of the allocator: a page is taken only against a reservation, a
  // release returns only unused reserve, frees name taken pages, and no deferred free meets the
  // splice of its tenant
  always_comb begin
    if (rst_ni) begin
      assume (limit_i == limit_q);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (taken_i && taken_tenant_i == tenant_t'(t)) begin
          assume (reserved_q[t] != '0);
        end
        assume (WideW'(freed_now[t]) + WideW'(freed_late[t]) <= taken_q[t]);
        if (splice_valid_i && splice_tenant_i == tenant_t'(t)) begin
          assume (defer_late[t] == '0);
        end
      end
      if (release_op) begin
        assume (WideW'(u_dut.req_q.pages) <= reserved_q[u_dut.req_q.tenant]
                - WideW'(taken_i && taken_tenant_i == u_dut.req_q.tenant));
      end
    end
  end

  // Check the charges and the limit, with the decision pipeline's snapshot of the tenant
  logic [4:0] stage;
  tenant_t owner;

  assign stage = u_dut.stage_q;
  assign owner = u_dut.req_q.tenant;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      stage_onehot : assert ((stage & (stage - 1'b1)) == '0 && (stage == '0 || u_dut.busy_q)
                             && (!u_dut.busy_q || stage != '0));
      if (stage[4:1] != '0) begin
        decision_owner : assert (u_dut.req_q.op == RSV_RESERVE
                                 && u_dut.own_used_q >= used[owner]
                                 && u_dut.own_limit_q == limit_q[owner]
                                 && u_dut.own_used_q <= limit_q[owner]);
      end
      if (stage[4:2] != '0) begin
        decision_sum : assert (u_dut.new_used_q
                               == (PagesW + 1)'(u_dut.own_used_q) + (PagesW + 1)'(u_dut.req_q.pages));
      end
      if (stage[4:3] != '0) begin
        decision_limit : assert (u_dut.within_limit_q
                                 == (u_dut.new_used_q <= (PagesW + 1)'(u_dut.own_limit_q)));
      end
      if (stage[4]) begin
        decision_status : assert (u_dut.status_q != ST_OK || u_dut.within_limit_q);
      end
      if (held) begin
        held_idle : assert (!u_dut.busy_q && stage == '0 && !grant);
      end
      if (hold_i) begin
        hold_closes : assert (!reserve_ready);
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assert (reserved_q[t] < WideW'(1 << PagesW) && taken_q[t] < WideW'(1 << PagesW)
                && deferred_q[t] < WideW'(1 << PagesW));
        assert (WideW'(used[t]) == reserved_q[t] + taken_q[t] + deferred_q[t]);
        assert (WideW'(used[t]) <= WideW'(limit_q[t]));
        assert (WideW'(deferred[t]) == deferred_q[t]);
      end
    end
  end

endmodule
