// Page allocator proof

module yr_page_alloc_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [POOL_PAGES_W-1:0]                  pool_pages_i,
    input logic                                     restart_i,
    input logic                                     hold_i,
    input logic [NUM_TENANTS-1:0][POOL_PAGES_W-1:0] reserve_i,
    input logic [NUM_TENANTS-1:0][POOL_PAGES_W-1:0] limit_i,

    input logic [NUM_TENANTS-1:0] job_live_i,
    input logic                   retire_valid_i,
    input tenant_t                retire_tenant_i,

    input logic         reserve_valid_i,
    input reserve_req_t reserve_req_i,
    input logic         reserve_rsp_ready_i,

    input logic       take_valid_i,
    input alloc_req_t take_req_i,
    input logic       take_rsp_ready_i,

    input logic       [NUM_COUNT_LANES-1:0] count_valid_i,
    input count_req_t [NUM_COUNT_LANES-1:0] count_req_i,
    input logic       [NUM_COUNT_LANES-1:0] count_rsp_ready_i,

    input logic  debug_valid_i,
    input page_t debug_page_i,
    input logic  debug_rsp_ready_i
);
  localparam int unsigned PagesW = POOL_PAGES_W;
  localparam int unsigned NumLanes = NUM_COUNT_LANES;
  localparam int unsigned NumPages = 1 << PAGE_W;
  localparam int unsigned WideW = PagesW + 2;
  localparam int unsigned RefW = COUNT_W + 1;
  localparam int unsigned EntryW = PAGE_ENTRY_W;

  logic retire_ready;
  logic reserve_ready;
  logic reserve_rsp_valid;
  reserve_rsp_t reserve_rsp;
  logic take_ready;
  logic take_rsp_valid;
  page_t take_rsp;
  logic [NumLanes-1:0] count_ready;
  logic [NumLanes-1:0] count_rsp_valid;
  count_rsp_t [NumLanes-1:0] count_rsp;
  logic debug_ready;
  logic debug_rsp_valid;
  count_rsp_t debug_rsp;
  logic [NUM_TENANTS-1:0][PagesW-1:0] used;
  logic [NUM_TENANTS-1:0][PagesW-1:0] deferred;
  logic [PagesW-1:0] free_pages;
  logic held;

  yr_page_alloc u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pool_pages_i       (pool_pages_i),
      .restart_i          (restart_i),
      .hold_i             (hold_i),
      .held_o             (held),
      .reserve_i          (reserve_i),
      .limit_i            (limit_i),
      .used_o             (used),
      .deferred_o         (deferred),
      .free_pages_o       (free_pages),
      .job_live_i         (job_live_i),
      .retire_valid_i     (retire_valid_i),
      .retire_ready_o     (retire_ready),
      .retire_tenant_i    (retire_tenant_i),
      .reserve_valid_i    (reserve_valid_i),
      .reserve_ready_o    (reserve_ready),
      .reserve_req_i      (reserve_req_i),
      .reserve_rsp_valid_o(reserve_rsp_valid),
      .reserve_rsp_ready_i(reserve_rsp_ready_i),
      .reserve_rsp_o      (reserve_rsp),
      .take_valid_i       (take_valid_i),
      .take_ready_o       (take_ready),
      .take_req_i         (take_req_i),
      .take_rsp_valid_o   (take_rsp_valid),
      .take_rsp_ready_i   (take_rsp_ready_i),
      .take_rsp_o         (take_rsp),
      .count_valid_i      (count_valid_i),
      .count_ready_o      (count_ready),
      .count_req_i        (count_req_i),
      .count_rsp_valid_o  (count_rsp_valid),
      .count_rsp_ready_i  (count_rsp_ready_i),
      .count_rsp_o        (count_rsp),
      .debug_valid_i      (debug_valid_i),
      .debug_ready_o      (debug_ready),
      .debug_page_i       (debug_page_i),
      .debug_rsp_valid_o  (debug_rsp_valid),
      .debug_rsp_ready_i  (debug_rsp_ready_i),
      .debug_rsp_o        (debug_rsp)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Keep the settings and every request offered but not taken
  logic [PagesW-1:0] pool_q;
  logic [NUM_TENANTS-1:0][PagesW-1:0] reserve_q;
  logic [NUM_TENANTS-1:0][PagesW-1:0] limit_q;
  logic reserve_wait_q;
  reserve_req_t reserve_req_q;
  logic take_wait_q;
  alloc_req_t take_req_q;
  logic [NumLanes-1:0] count_wait_q;
  count_req_t [NumLanes-1:0] count_req_q;
  logic debug_wait_q;
  page_t debug_page_q;

  always_ff @(posedge clk_i) begin
    pool_q <= pool_pages_i;
    if (!rst_ni) begin
      reserve_q <= reserve_i;
      limit_q <= limit_i;
      reserve_wait_q <= 1'b0;
      take_wait_q <= 1'b0;
      count_wait_q <= '0;
      debug_wait_q <= 1'b0;
    end else begin
      reserve_wait_q <= reserve_valid_i && !reserve_ready;
      reserve_req_q <= reserve_req_i;
      take_wait_q <= take_valid_i && !take_ready;
      take_req_q <= take_req_i;
      count_wait_q <= count_valid_i & ~count_ready;
      count_req_q <= count_req_i;
      debug_wait_q <= debug_valid_i && !debug_ready;
      debug_page_q <= debug_page_i;
    end
  end

  // Follow each page's references and each tenant's unused reserve as the clients see them
  logic [NumPages-1:0] taken_q;
  tenant_t owner_q[NumPages];
  logic [RefW-1:0] refs_q[NumPages];
  logic [2:0] dec_wait_q[NumPages];
  logic [WideW-1:0] reserved_q[NUM_TENANTS];
  logic [1:0] take_wait_count_q[NUM_TENANTS];
  logic [WideW-1:0] holding_q[NUM_TENANTS];

  logic take_accept;
  logic [NumLanes-1:0] count_accept;
  logic [2:0] dec_now[NumPages];
  logic [NumPages-1:0] inc_now;
  logic grant;
  logic release_op;
  tenant_t request_tenant;
  logic [EntryW-1:0] apply_entry[NUM_FREE_LISTS];
  page_t apply_page[NUM_FREE_LISTS];
  logic [RefW-1:0] refs_after[NUM_FREE_LISTS];
  logic overflow_after[NUM_FREE_LISTS];

  assign take_accept = take_valid_i && take_ready;
  assign count_accept = count_valid_i & count_ready;
  assign grant = u_dut.u_quota.grant_now;
  assign release_op = u_dut.u_quota.release_now;
  assign request_tenant = u_dut.u_quota.req_q.tenant;

  always_comb begin
    for (int g = 0; g < NumPages; g++) begin
      dec_now[g] = '0;
      inc_now[g] = 1'b0;
      for (int p = 0; p < NumLanes; p++) begin
        if (count_accept[p] && count_req_i[p].page == page_t'(g)) begin
          if (count_req_i[p].op == CNT_DEC) dec_now[g] = dec_now[g] + 1'b1;
          if (count_req_i[p].op == CNT_INC) inc_now[g] = 1'b1;
        end
      end
    end
  end

  // Apply each bank's update to the followed count as the specification states it
  always_comb begin
    for (int s = 0; s < NUM_FREE_LISTS; s++) begin
      logic [RefW-1:0] count_was;
      apply_entry[s] = u_dut.u_count.apply_entry_q[s];
      apply_page[s] = {apply_entry[s], LIST_W'(s)};
      count_was = refs_q[apply_page[s]];
      refs_after[s] = count_was;
      overflow_after[s] = 1'b0;
      if (u_dut.u_count.apply_op_q[s] == CNT_INC) begin
        if (count_was == RefW'(COUNT_MAX)) overflow_after[s] = 1'b1;
        else refs_after[s] = count_was + 1'b1;
      end else if (u_dut.u_count.apply_op_q[s] == CNT_DEC) begin
        refs_after[s] = count_was - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
      for (int g = 0; g < NumPages; g++) begin
        refs_q[g] <= '0;
        dec_wait_q[g] <= '0;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        reserved_q[t] <= '0;
        take_wait_count_q[t] <= '0;
        holding_q[t] <= '0;
      end
    end else begin
      for (int g = 0; g < NumPages; g++) begin
        logic [2:0] waiting;
        waiting = dec_wait_q[g] + dec_now[g];
        for (int s = 0; s < NUM_FREE_LISTS; s++) begin
          if (u_dut.u_count.apply_valid_q[s] && apply_page[s] == page_t'(g)
              && u_dut.u_count.apply_op_q[s] == CNT_DEC) begin
            waiting = waiting - 1'b1;
          end
        end
        dec_wait_q[g] <= waiting;
      end
      for (int s = 0; s < NUM_FREE_LISTS; s++) begin
        if (u_dut.u_count.apply_valid_q[s]) refs_q[apply_page[s]] <= refs_after[s];
        if (u_dut.release_valid[s]) taken_q[{u_dut.release_entry[s], LIST_W'(s)}] <= 1'b0;
      end
      if (u_dut.taken) begin
        taken_q[u_dut.taken_page] <= 1'b1;
        owner_q[u_dut.taken_page] <= u_dut.taken_tenant;
        refs_q[u_dut.taken_page] <= RefW'(1);
      end

      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [WideW-1:0] reserved;
        logic [WideW-1:0] holding;
        logic [1:0] waiting;
        reserved = reserved_q[t];
        holding = holding_q[t];
        waiting = take_wait_count_q[t];
        if (grant && request_tenant == tenant_t'(t)) reserved = reserved + WideW'(u_dut.u_quota.req_q.pages);
        if (release_op && request_tenant == tenant_t'(t)) reserved = reserved - WideW'(u_dut.u_quota.req_q.pages);
        if (take_accept && take_req_i.tenant == tenant_t'(t)) waiting = waiting + 1'b1;
        if (u_dut.taken && u_dut.taken_tenant == tenant_t'(t)) begin
          reserved = reserved - 1'b1;
          holding = holding + 1'b1;
          waiting = waiting - 1'b1;
        end
        for (int s = 0; s < NUM_FREE_LISTS; s++) begin
          if (u_dut.release_valid[s] && u_dut.release_tenant[s] == tenant_t'(t)) begin
            holding = holding - 1'b1;
          end
        end
        reserved_q[t] <= reserved;
        holding_q[t] <= holding;
        take_wait_count_q[t] <= waiting;
      end
    end
  end

  // Constrain the clients: requests hold until taken, settings stay, an update names a page whose
  // count still covers every decrement in flight, and for the charges a take spends a reservation
  // and a release returns only unused reserve. The take path does not read the charges, so the
  // page proof leaves takes free and reaches its first release about eight cycles sooner.
  // The pool grows at any time and shrinks only at a restart, which the register block sends while
  // no page is charged and the reservations are held. Without the charges a restart comes while
  // no page is taken or deferred and no take or update waits.
  logic [NUM_FREE_LISTS-1:0] list_idle;
  logic nothing_deferred;

  for (genvar s = 0; s < NUM_FREE_LISTS; s++) begin : g_idle
    always_comb begin
      list_idle[s] = 1'b1;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        list_idle[s] &= u_dut.g_list[s].u_list.defer_length_q[t] == '0;
      end
      for (int k = 0; k < 4; k++) begin
        logic [1:0] offset;
        offset = 2'(k) - u_dut.g_list[s].u_list.queue_read_q;
        if (3'(offset) < 3'(u_dut.g_list[s].u_list.queue_count_q)
            && u_dut.g_list[s].u_list.queue_q[k].defer) begin
          list_idle[s] = 1'b0;
        end
      end
    end
  end

  assign nothing_deferred = &list_idle;

  always_comb begin
    if (rst_ni) begin
      assume ((pool_pages_i == pool_q || pool_pages_i > pool_q || restart_i)
              && pool_pages_i <= PagesW'(NumPages));
      if (restart_i || u_dut.restart_q) begin
        assume (taken_q == '0 && nothing_deferred && !take_valid_i && !u_dut.u_take.slot_valid
                && count_valid_i == '0);
      end
`ifdef YR_FV_CHARGES
      if (restart_i) assume (used == '0 && hold_i && held);
`endif
      assume (reserve_i == reserve_q && limit_i == limit_q);
      if (reserve_wait_q) assume (reserve_valid_i && reserve_req_i == reserve_req_q);
      if (take_wait_q) assume (take_valid_i && take_req_i == take_req_q);
      if (debug_wait_q) assume (debug_valid_i && debug_page_i == debug_page_q);
      for (int p = 0; p < NumLanes; p++) begin
        if (count_wait_q[p]) assume (count_valid_i[p] && count_req_i[p] == count_req_q[p]);
        if (count_valid_i[p]) assume (count_req_i[p].op inside {CNT_INC, CNT_DEC, CNT_READ});
      end
`ifdef YR_FV_CHARGES
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [WideW-1:0] spent;
        spent = WideW'(take_accept && take_req_i.tenant == tenant_t'(t));
        if (release_op && request_tenant == tenant_t'(t)) begin
          spent = spent + WideW'(u_dut.u_quota.req_q.pages);
        end
        assume (WideW'(take_wait_count_q[t]) + spent <= reserved_q[t]);
      end
`endif
      for (int g = 0; g < NumPages; g++) begin
        if (inc_now[g] || dec_now[g] != '0) begin
          assume (taken_q[g] && refs_q[g] >= RefW'(dec_wait_q[g]) + RefW'(dec_now[g])
                  + RefW'(inc_now[g]));
        end
      end
    end
  end

  // Check each update against the followed count, and the charges against the pages held
  logic [2:0] freed_late[NUM_TENANTS];

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      freed_late[t] = '0;
      for (int p = 0; p < NumLanes; p++) begin
        if (u_dut.u_quota.freed_valid_q[p] && u_dut.u_quota.freed_owner_q[p] == tenant_t'(t)) begin
          freed_late[t] = freed_late[t] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_FREE_LISTS; s++) begin : g_bank
    always_ff @(posedge clk_i) begin
      // A read may race a take or a release of its page, so only updates are compared
      if (rst_ni && !init_q && u_dut.u_count.apply_valid_q[s]
          && u_dut.u_count.apply_op_q[s] != CNT_READ) begin
        count_exact : assert (RefW'(u_dut.u_count.result[s].stored.count) == refs_after[s]
                              && u_dut.u_count.result[s].overflow == overflow_after[s]
                              && u_dut.u_count.result[s].released
                                 == (u_dut.u_count.apply_op_q[s] == CNT_DEC
                                     && refs_after[s] == '0));
        count_owner : assert (u_dut.u_count.result[s].stored.owner == owner_q[apply_page[s]]);
      end
    end
  end

`ifdef YR_FV_CHARGES
  // Count each tenant's deferred pages in the lists and release queues, and those freed a cycle
  // ago that the charges have not yet added
  localparam int unsigned DeferW = EntryW + 4;

  logic [NUM_FREE_LISTS-1:0][NUM_TENANTS-1:0][DeferW-1:0] list_deferred;
  logic [DeferW-1:0] held_deferred[NUM_TENANTS];
  logic [DeferW-1:0] counted_deferred[NUM_TENANTS];

  for (genvar s = 0; s < NUM_FREE_LISTS; s++) begin : g_defer
    always_comb begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        list_deferred[s][t] = DeferW'(u_dut.g_list[s].u_list.defer_length_q[t]);
        for (int k = 0; k < 4; k++) begin
          logic [1:0] offset;
          offset = 2'(k) - u_dut.g_list[s].u_list.queue_read_q;
          if (3'(offset) < 3'(u_dut.g_list[s].u_list.queue_count_q)
              && u_dut.g_list[s].u_list.queue_q[k].defer
              && u_dut.g_list[s].u_list.queue_q[k].tenant == tenant_t'(t)) begin
            list_deferred[s][t] = list_deferred[s][t] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      held_deferred[t] = '0;
      for (int s = 0; s < NUM_FREE_LISTS; s++) begin
        held_deferred[t] = held_deferred[t] + list_deferred[s][t];
      end
      counted_deferred[t] = DeferW'(deferred[t]);
      for (int p = 0; p < NumLanes; p++) begin
        if (u_dut.u_quota.freed_valid_q[p] && u_dut.u_quota.freed_defer_q[p]
            && u_dut.u_quota.freed_owner_q[p] == tenant_t'(t)) begin
          counted_deferred[t] = counted_deferred[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    always_ff @(posedge clk_i) begin
      if (rst_ni && !init_q) begin
        within_limit : assert (used[t] <= limit_q[t]);
        charge_exact : assert (WideW'(used[t]) == reserved_q[t] + holding_q[t]
                               + WideW'(deferred[t]) + WideW'(freed_late[t]));
        deferred_exact : assert (counted_deferred[t] == held_deferred[t]);
      end
    end
  end
`endif

  // Check that a take finds its page free, a release finds it held by its owner at count 0, and
  // that every list's pages plus the pages taken from it make up its handed-out range
  localparam int unsigned SumW = EntryW + 4;

  logic [2:0] freed_lanes;
  logic [2:0] released_lists;

  always_comb begin
    freed_lanes = '0;
    released_lists = '0;
    for (int p = 0; p < NumLanes; p++) freed_lanes = freed_lanes + 3'(u_dut.freed_valid[p]);
    for (int s = 0; s < NUM_FREE_LISTS; s++) released_lists = released_lists + 3'(u_dut.release_valid[s]);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (u_dut.taken) begin
        take_free : assert (!taken_q[u_dut.taken_page] && refs_q[u_dut.taken_page] == '0);
        take_in_pool : assert (PagesW'(u_dut.taken_page) < u_dut.pool_pages_q);
      end
      release_per_list : assert (freed_lanes == released_lists);
    end
  end

  for (genvar s = 0; s < NUM_FREE_LISTS; s++) begin : g_list
    page_t released;
    logic [SumW-1:0] list_pages;
    logic [SumW-1:0] taken_pages;

    assign released = {u_dut.release_entry[s], LIST_W'(s)};

    always_comb begin
      list_pages = SumW'(u_dut.g_list[s].u_list.length_q)
          + SumW'(u_dut.g_list[s].u_list.queue_count_q);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        list_pages = list_pages + SumW'(u_dut.g_list[s].u_list.defer_length_q[t]);
      end
      taken_pages = '0;
      for (int e = 0; e < (1 << EntryW); e++) begin
        taken_pages = taken_pages + SumW'(taken_q[{EntryW'(e), LIST_W'(s)}]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && !init_q) begin
        if (u_dut.release_valid[s]) begin
          release_held : assert (taken_q[released] && refs_q[released] == '0
                                 && owner_q[released] == u_dut.release_tenant[s]);
        end
        pages_conserved : assert (list_pages + taken_pages == SumW'(u_dut.fresh[s]));
      end
    end
  end

endmodule
