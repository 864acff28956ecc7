// Page allocator free list

module yr_page_alloc_list
  import yr_pkg::*;
#(
    parameter logic [LIST_W-1:0] LIST = '0,
    localparam int unsigned EntryW = PAGE_ENTRY_W,
    localparam int unsigned FreshW = PAGE_ENTRY_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [POOL_PAGES_W-1:0] pool_pages_i,
    input logic                    restart_i,

    // Take
    input  logic              pop_linked_i,
    input  logic              pop_fresh_i,
    output logic [EntryW-1:0] head_o,
    output logic [FreshW-1:0] fresh_o,
    output logic              linked_nonempty_o,
    output logic              linked_ready_o,
    output logic              fresh_left_o,

    // Released pages
    input  logic                 release_valid_i,
    input  logic    [EntryW-1:0] release_entry_i,
    input  tenant_t              release_tenant_i,
    input  logic                 release_defer_i,
    output logic    [       2:0] release_space_o,

    // Deferred-list splice, and the one accepted for the next cycle
    input logic    splice_valid_i,
    input tenant_t splice_tenant_i,
    input logic    splice_next_valid_i,
    input tenant_t splice_next_tenant_i
);
  `include "yr_assert.svh"

  localparam int unsigned ListDepth = 1 << EntryW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam logic [FreshW-1:0] LenOne = FreshW'(1);
  localparam logic [FreshW-1:0] LenTwo = FreshW'(2);

  typedef struct packed {
    logic [EntryW-1:0] entry;
    tenant_t           tenant;
    logic              defer;
  } release_t;

  // Free list registers
  logic [FreshW-1:0] length_q, length_d;
  logic [EntryW-1:0] head_q, head_d;
  logic [EntryW-1:0] next_q, next_d;
  logic next_valid_q, next_valid_d;
  logic [EntryW-1:0] after_q, after_d;
  logic after_valid_q, after_valid_d;
  logic [EntryW-1:0] tail_q, tail_d;
  logic read_back_q;
  logic nonempty_q;
  logic ready_q;
  logic [FreshW-1:0] fresh_q, fresh_d;
  logic fresh_left_q;

  // Deferred lists, one per tenant
  logic [EntryW-1:0] defer_head_q[NUM_TENANTS];
  logic [EntryW-1:0] defer_head_d[NUM_TENANTS];
  logic [EntryW-1:0] defer_tail_q[NUM_TENANTS];
  logic [EntryW-1:0] defer_tail_d[NUM_TENANTS];
  logic [FreshW-1:0] defer_length_q[NUM_TENANTS];
  logic [FreshW-1:0] defer_length_d[NUM_TENANTS];
  logic [EntryW-1:0] splice_head_q;
  logic [EntryW-1:0] splice_tail_q;
  logic [FreshW-1:0] splice_length_q;

  // Release queue
  release_t queue_q[QueueDepth];
  release_t queue_d[QueueDepth];
  logic [QueuePtrW-1:0] queue_write_q, queue_write_d;
  logic [QueuePtrW-1:0] queue_read_q, queue_read_d;
  logic [QueueCountW-1:0] queue_count_q, queue_count_d;
  release_t queue_head;
  logic queue_pop;

  // Link RAM port, and its command for the next cycle
  logic link_req;
  logic link_write;
  logic [EntryW-1:0] link_addr;
  logic [EntryW-1:0] link_wdata;
  logic [EntryW-1:0] link_rdata;
  logic link_req_q, link_req_d;
  logic link_write_q, link_write_d;
  logic link_chain_q, link_chain_d;
  logic [EntryW-1:0] link_addr_q, link_addr_d;
  logic [EntryW-1:0] link_wdata_q, link_wdata_d;
  logic prefetch_q;

  logic next_known;
  logic after_known;
  logic [EntryW-1:0] next_entry;
  logic [EntryW-1:0] after_entry;
  logic splice_now;
  logic [FreshW-1:0] length_grown;
  logic [3:0] grown_over;
  logic [2:0] left_over;
  logic popped_empty;
  logic popped_one;
  logic push_free;
  logic push_defer;
  logic [FreshW-1:0] splice_length;

  logic prefetch_now;
  logic link_req_now;
  logic link_write_now;
  logic [EntryW-1:0] link_addr_now;
  logic [EntryW-1:0] link_wdata_now;

  logic next_known_d;
  logic after_known_d;
  logic splice_write_d;
  logic prefetch_d;
  release_t queue_head_d;
  logic queue_pop_d;
  logic push_write_d;

  yr_ram_1p #(
      .WIDTH(EntryW),
      .DEPTH(ListDepth)
  ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (link_req),
      .write_i(link_write),
      .addr_i (link_addr),
      .wdata_i(link_wdata),
      .rdata_o(link_rdata)
  );

  // Drive the link RAM from flops, with the read data of the last cycle as the only bypass
  assign link_req = link_req_q;
  assign link_write = link_write_q;
  assign link_addr = link_chain_q ? link_rdata : link_addr_q;
  assign link_wdata = link_wdata_q;

  // Count the entries known from the head on, with a link read landing in the first unknown one
  assign next_known = next_valid_q || read_back_q;
  assign after_known = after_valid_q || (read_back_q && next_valid_q);
  assign next_entry = next_valid_q ? next_q : link_rdata;
  assign after_entry = after_valid_q ? after_q : link_rdata;

  // Take the splicing tenant's deferred list a cycle ahead, from the tenant accepted for the next
  // cycle, so that the splice length no longer follows a 16-way select in the length add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splice_head_q   <= '0;
      splice_tail_q   <= '0;
      splice_length_q <= '0;
    end else begin
      splice_head_q   <= defer_head_d[splice_next_tenant_i];
      splice_tail_q   <= defer_tail_d[splice_next_tenant_i];
      splice_length_q <= defer_length_d[splice_next_tenant_i];
    end
  end

  assign splice_length = splice_length_q;
  assign splice_now = splice_valid_i && (splice_length != '0);

  // Form the new length's small compares without the take in the adder, since the take arrives
  // late and steers only the last select
  always_comb begin
    length_grown = length_q + FreshW'(push_free);
    if (splice_now) begin
      length_grown = length_q + splice_length;
    end
    for (int k = 0; k < 4; k++) begin
      grown_over[k] = length_grown > FreshW'(k);
    end
    for (int k = 0; k < 3; k++) begin
      left_over[k] = pop_linked_i ? grown_over[k+1] : grown_over[k];
    end
  end

  assign popped_empty = pop_linked_i ? (length_q == LenOne) : (length_q == '0);
  assign popped_one = pop_linked_i ? (length_q == LenTwo) : (length_q == LenOne);

  assign queue_head = queue_q[queue_read_q];
  assign queue_pop = (queue_count_q != '0) && !splice_valid_i && !prefetch_q;
  assign push_free = queue_pop && !queue_head.defer;
  assign push_defer = queue_pop && queue_head.defer;

  // Recompute the port user of this cycle from the present state, for the checks
  always_comb begin
    logic splice_write_now;
    logic push_write_now;
    splice_write_now = splice_now && (length_q != '0);
    prefetch_now = !splice_write_now && !(next_known && after_known) &&
        (length_q > FreshW'(next_known) + FreshW'(after_known) + LenOne);
    push_write_now = queue_pop && (queue_head.defer ?
        (defer_length_q[queue_head.tenant] != '0) : (length_q != '0));
    link_req_now = splice_write_now || prefetch_q || push_write_now;
    link_write_now = splice_write_now || (!prefetch_q && push_write_now);
    link_wdata_now = splice_write_now ? splice_head_q : queue_head.entry;
    if (splice_write_now) begin
      link_addr_now = tail_q;
    end else if (prefetch_q) begin
      link_addr_now = next_known ? next_entry : head_q;
    end else begin
      link_addr_now = queue_head.defer ? defer_tail_q[queue_head.tenant] : tail_q;
    end
  end

  // Decide the port user of the next cycle from the next state. The link of the last known entry
  // is read ahead whether or not the head is popped meanwhile, so that a take never steers the
  // RAM. A splice writes first, then a read ahead, then the head of the release queue.
  always_comb begin
    next_known_d = next_valid_d || prefetch_q;
    after_known_d = after_valid_d || (prefetch_q && next_valid_d);
    splice_write_d = splice_next_valid_i && (defer_length_d[splice_next_tenant_i] != '0) &&
        left_over[0];
    prefetch_d = !splice_write_d && !after_known_d && (next_known_d ? left_over[2] : left_over[1]);

    queue_head_d = queue_d[queue_read_d];
    queue_pop_d = (queue_count_d != '0) && !splice_next_valid_i && !prefetch_d;
    // A take may empty the list in the same cycle, and the link of its old tail is then never read
    push_write_d = queue_pop_d && (queue_head_d.defer ?
        (defer_length_d[queue_head_d.tenant] != '0) : left_over[0]);

    link_req_d   = splice_write_d || prefetch_d || push_write_d;
    link_write_d = splice_write_d || (!prefetch_d && push_write_d);
    link_chain_d = 1'b0;
    link_addr_d  = head_d;
    link_wdata_d = queue_head_d.entry;
    if (splice_write_d) begin
      link_addr_d  = tail_d;
      link_wdata_d = defer_head_d[splice_next_tenant_i];
    end else if (prefetch_d) begin
      link_chain_d = next_known_d && !next_valid_d;
      if (next_valid_d) begin
        link_addr_d = next_d;
      end
    end else if (queue_head_d.defer) begin
      link_addr_d = defer_tail_d[queue_head_d.tenant];
    end else begin
      link_addr_d = tail_d;
    end
  end

  // Update the free list
  always_comb begin
    length_d = length_grown - FreshW'(pop_linked_i);
    head_d = head_q;
    next_d = next_entry;
    next_valid_d = next_known;
    after_d = after_entry;
    after_valid_d = after_known;
    tail_d = tail_q;

    if (pop_linked_i) begin
      head_d = next_entry;
      next_d = after_entry;
      next_valid_d = after_known;
      after_valid_d = 1'b0;
    end

    if (splice_now) begin
      tail_d   = splice_tail_q;
      if (length_q == '0) begin
        head_d = splice_head_q;
        next_valid_d = 1'b0;
        after_valid_d = 1'b0;
      end else if (length_q == LenOne) begin
        next_d = splice_head_q;
        next_valid_d = 1'b1;
      end
    end

    if (push_free) begin
      tail_d   = queue_head.entry;
      if (popped_empty) begin
        head_d = queue_head.entry;
        next_valid_d = 1'b0;
        after_valid_d = 1'b0;
      end else if (popped_one) begin
        next_d = queue_head.entry;
        next_valid_d = 1'b1;
      end
    end
  end

  // Update the deferred lists
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      defer_head_d[t]   = defer_head_q[t];
      defer_tail_d[t]   = defer_tail_q[t];
      defer_length_d[t] = defer_length_q[t];
    end
    if (splice_valid_i) begin
      defer_length_d[splice_tenant_i] = '0;
    end
    if (push_defer) begin
      defer_tail_d[queue_head.tenant]   = queue_head.entry;
      defer_length_d[queue_head.tenant] = defer_length_q[queue_head.tenant] + LenOne;
      if (defer_length_q[queue_head.tenant] == '0) begin
        defer_head_d[queue_head.tenant] = queue_head.entry;
      end
    end
  end

  assign fresh_d = fresh_q + FreshW'(pop_fresh_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q     <= '0;
      head_q       <= '0;
      next_q       <= '0;
      next_valid_q <= 1'b0;
      after_q       <= '0;
      after_valid_q <= 1'b0;
      tail_q       <= '0;
      read_back_q  <= 1'b0;
      nonempty_q   <= 1'b0;
      ready_q      <= 1'b0;
      fresh_q      <= '0;
      fresh_left_q <= 1'b0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        defer_head_q[t]   <= '0;
        defer_tail_q[t]   <= '0;
        defer_length_q[t] <= '0;
      end
    end else if (restart_i) begin
      length_q      <= '0;
      next_valid_q  <= 1'b0;
      after_valid_q <= 1'b0;
      read_back_q   <= 1'b0;
      nonempty_q    <= 1'b0;
      ready_q       <= 1'b0;
      fresh_q       <= '0;
      fresh_left_q  <= {FreshW'(0), LIST} < pool_pages_i;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        defer_length_q[t] <= '0;
      end
    end else begin
      length_q <= length_d;
      head_q <= head_d;
      next_q <= next_d;
      next_valid_q <= next_valid_d;
      after_q <= after_d;
      after_valid_q <= after_valid_d;
      tail_q <= tail_d;
      read_back_q <= prefetch_q;
      nonempty_q <= left_over[0];
      ready_q <= left_over[0] && (!left_over[1] || next_known_d);
      fresh_q <= fresh_d;
      fresh_left_q <= {fresh_d, LIST} < pool_pages_i;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        defer_head_q[t]   <= defer_head_d[t];
        defer_tail_q[t]   <= defer_tail_d[t];
        defer_length_q[t] <= defer_length_d[t];
      end
    end
  end

  // Queue released pages until the link port is free
  assign queue_write_d = queue_write_q + QueuePtrW'(release_valid_i);
  assign queue_read_d = queue_read_q + QueuePtrW'(queue_pop);
  assign queue_count_d = queue_count_q + QueueCountW'(release_valid_i) - QueueCountW'(queue_pop);

  // A splice also frees the tenant's pages still in the queue, which its total already counts
  always_comb begin
    for (int k = 0; k < QueueDepth; k++) begin
      queue_d[k] = queue_q[k];
      if (splice_valid_i && (queue_q[k].tenant == splice_tenant_i)) begin
        queue_d[k].defer = 1'b0;
      end
    end
    if (release_valid_i) begin
      queue_d[queue_write_q] = '{
          entry: release_entry_i,
          tenant: release_tenant_i,
          defer: release_defer_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
      for (int k = 0; k < QueueDepth; k++) begin
        queue_q[k] <= '0;
      end
    end else if (restart_i) begin
      queue_read_q  <= queue_write_q;
      queue_count_q <= '0;
    end else begin
      queue_write_q <= queue_write_d;
      queue_read_q  <= queue_read_d;
      queue_count_q <= queue_count_d;
      for (int k = 0; k < QueueDepth; k++) begin
        queue_q[k] <= queue_d[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_req_q   <= 1'b0;
      link_write_q <= 1'b0;
      link_chain_q <= 1'b0;
      prefetch_q   <= 1'b0;
    end else if (restart_i) begin
      link_req_q   <= 1'b0;
      link_write_q <= 1'b0;
      link_chain_q <= 1'b0;
      prefetch_q   <= 1'b0;
    end else begin
      link_req_q   <= link_req_d;
      link_write_q <= link_write_d;
      link_chain_q <= link_chain_d;
      prefetch_q   <= prefetch_d;
    end
  end

  always_ff @(posedge clk_i) begin
    link_addr_q  <= link_addr_d;
    link_wdata_q <= link_wdata_d;
  end

  assign head_o = head_q;
  assign fresh_o = fresh_q;
  // Keep the take's view of the list in flops, because it heads the longest path
  assign linked_nonempty_o = nonempty_q;
  assign linked_ready_o = ready_q;
  assign fresh_left_o = fresh_left_q;
  assign release_space_o = 3'(QueueDepth) - 3'(queue_count_q);

  `YR_ASSERT_NEVER(pop_unready_a, pop_linked_i && !linked_ready_o)
  `YR_ASSERT_NEVER(pop_in_splice_a, pop_linked_i && splice_valid_i)
  `YR_ASSERT(splice_ahead_a,
             splice_valid_i |-> (splice_length_q == defer_length_q[splice_tenant_i]) &&
                 (splice_head_q == defer_head_q[splice_tenant_i]) &&
                 (splice_tail_q == defer_tail_q[splice_tenant_i]))
  `YR_ASSERT_NEVER(pop_both_a, pop_linked_i && pop_fresh_i)
  `YR_ASSERT_NEVER(fresh_empty_a, pop_fresh_i && !fresh_left_q)
  `YR_ASSERT_NEVER(queue_overflow_a, release_valid_i && (queue_count_q == 3'(QueueDepth)))
  `YR_ASSERT_NEVER(release_unused_a, release_valid_i && ({1'b0, release_entry_i} >= fresh_q))
  `YR_ASSERT_NEVER(read_back_short_a, read_back_q && (length_q < LenTwo))
  `YR_ASSERT_NEVER(after_twice_a, read_back_q && after_valid_q)
  `YR_ASSERT_NEVER(after_alone_a, after_valid_q && !next_valid_q)
  `YR_ASSERT_NEVER(known_over_a,
                   (length_q != '0) && ((FreshW'(next_known) + FreshW'(after_known)) >= length_q))
  `YR_ASSERT_NEVER(splice_early_a, splice_valid_i && !$past(splice_next_valid_i))
  `YR_ASSERT(prefetch_plan_a, prefetch_q == prefetch_now)
  `YR_ASSERT(link_plan_a,
            (link_req == link_req_now) && (link_write == link_write_now) && (!link_req ||
            ((link_addr == link_addr_now) && (!link_write || (link_wdata == link_wdata_now)))))
  `YR_ASSERT_NEVER(length_over_a, length_q > FreshW'(ListDepth))
  `YR_ASSERT(
      ready_flags_a,
      (nonempty_q == (length_q != '0)) && (ready_q == ((length_q == LenOne) || ((length_q >= LenTwo) && next_known))))
  `YR_ASSERT_NEVER(
      splice_defer_a,
      splice_valid_i && release_valid_i && release_defer_i && (release_tenant_i == splice_tenant_i))
  `YR_ASSERT_NEVER(restart_busy_a, restart_i && (pop_linked_i || pop_fresh_i || release_valid_i))
  `YR_ASSERT_NEVER(pop_outside_pool_a,
                   (pop_linked_i && ({1'b0, head_q, LIST} >= pool_pages_i)) ||
                       (pop_fresh_i && ({fresh_q, LIST} >= pool_pages_i)))
  `YR_ASSERT_KNOWN(pop_known_a, {pop_linked_i, pop_fresh_i, release_valid_i, splice_valid_i,
                                 restart_i})

`ifndef SYNTHESIS
  // Count the pages held in the lists and the queue
  localparam int unsigned HeldW = FreshW + $clog2(NUM_TENANTS + 2);

  logic [HeldW-1:0] held_pages;
  logic head_queued;

  always_comb begin
    held_pages = HeldW'(length_q) + HeldW'(queue_count_q);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      held_pages = held_pages + HeldW'(defer_length_q[t]);
    end
    head_queued = 1'b0;
    for (int k = 0; k < QueueDepth; k++) begin
      logic [QueuePtrW-1:0] offset;
      offset = QueuePtrW'(k) - queue_read_q;
      if (QueueCountW'(offset) < queue_count_q && queue_q[k].entry == head_q) begin
        head_queued = 1'b1;
      end
    end
  end
`endif

  `YR_ASSERT_NEVER(held_over_fresh_a, held_pages > HeldW'(fresh_q))
  `YR_ASSERT_NEVER(fresh_over_a, fresh_q > FreshW'(ListDepth))
  `YR_ASSERT_NEVER(pop_queued_a, pop_linked_i && head_queued)

endmodule
