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

    // Deferred-list splice
    input logic    splice_valid_i,
    input tenant_t splice_tenant_i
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

  // Release queue
  release_t queue_q[QueueDepth];
  logic [QueuePtrW-1:0] queue_write_q;
  logic [QueuePtrW-1:0] queue_read_q;
  logic [QueueCountW-1:0] queue_count_q;
  release_t queue_head;
  logic queue_pop;

  // Link RAM port
  logic link_req;
  logic link_write;
  logic [EntryW-1:0] link_addr;
  logic [EntryW-1:0] link_wdata;
  logic [EntryW-1:0] link_rdata;

  logic next_known;
  logic [EntryW-1:0] next_entry;
  logic splice_now;
  logic splice_write;
  logic pop_read;
  logic refill_read;
  logic [FreshW-1:0] length_popped;
  logic push_free;
  logic push_defer;
  logic push_write;
  logic [FreshW-1:0] splice_length;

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

  // Pick the port user of this cycle
  assign next_known = next_valid_q || read_back_q;
  assign next_entry = next_valid_q ? next_q : link_rdata;
  assign splice_length = defer_length_q[splice_tenant_i];
  assign splice_now = splice_valid_i && (splice_length != '0);
  assign splice_write = splice_now && (length_q != '0);
  assign pop_read = pop_linked_i && (length_q > LenTwo);
  assign refill_read = !pop_linked_i && !splice_write && (length_q >= LenTwo) && !next_known;
  assign length_popped = length_q - FreshW'(pop_linked_i);

  assign queue_head = queue_q[queue_read_q];
  assign queue_pop = (queue_count_q != '0) && !splice_valid_i && !pop_read && !refill_read;
  assign push_free = queue_pop && !queue_head.defer;
  assign push_defer = queue_pop && queue_head.defer;
  assign push_write = (push_free && (length_popped != '0)) ||
      (push_defer && (defer_length_q[queue_head.tenant] != '0));

  always_comb begin
    link_req   = 1'b0;
    link_write = 1'b0;
    link_addr  = head_q;
    link_wdata = queue_head.entry;
    if (splice_write) begin
      link_req   = 1'b1;
      link_write = 1'b1;
      link_addr  = tail_q;
      link_wdata = defer_head_q[splice_tenant_i];
    end else if (pop_read) begin
      link_req  = 1'b1;
      link_addr = next_entry;
    end else if (refill_read) begin
      link_req  = 1'b1;
      link_addr = head_q;
    end else if (push_write) begin
      link_req   = 1'b1;
      link_write = 1'b1;
      link_addr  = queue_head.defer ? defer_tail_q[queue_head.tenant] : tail_q;
    end
  end

  // Update the free list
  always_comb begin
    length_d = length_q;
    head_d = head_q;
    next_d = next_q;
    next_valid_d = next_valid_q;
    tail_d = tail_q;

    if (read_back_q) begin
      next_d = link_rdata;
      next_valid_d = 1'b1;
    end

    if (pop_linked_i) begin
      head_d = next_entry;
      next_valid_d = 1'b0;
      length_d = length_popped;
    end

    if (splice_now) begin
      tail_d   = defer_tail_q[splice_tenant_i];
      length_d = length_q + splice_length;
      if (length_q == '0) begin
        head_d = defer_head_q[splice_tenant_i];
        next_valid_d = 1'b0;
      end else if (length_q == LenOne) begin
        next_d = defer_head_q[splice_tenant_i];
        next_valid_d = 1'b1;
      end
    end

    if (push_free) begin
      tail_d   = queue_head.entry;
      length_d = length_popped + LenOne;
      if (length_popped == '0) begin
        head_d = queue_head.entry;
      end else if (length_popped == LenOne) begin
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
    end else begin
      length_q <= length_d;
      head_q <= head_d;
      next_q <= next_d;
      next_valid_q <= next_valid_d;
      tail_q <= tail_d;
      read_back_q <= pop_read || refill_read;
      nonempty_q <= (length_d != '0);
      ready_q      <= (length_d == LenOne) ||
          ((length_d >= LenTwo) && (next_valid_d || pop_read || refill_read));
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (release_valid_i) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QueueCountW'(release_valid_i) - QueueCountW'(queue_pop);
    end
  end

  // A splice also frees the tenant's pages still in the queue, which its total already counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < QueueDepth; k++) begin
        queue_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < QueueDepth; k++) begin
        if (splice_valid_i && (queue_q[k].tenant == splice_tenant_i)) begin
          queue_q[k].defer <= 1'b0;
        end
      end
      if (release_valid_i) begin
        queue_q[queue_write_q] <= '{
            entry: release_entry_i,
            tenant: release_tenant_i,
            defer: release_defer_i
        };
      end
    end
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
  `YR_ASSERT_NEVER(pop_both_a, pop_linked_i && pop_fresh_i)
  `YR_ASSERT_NEVER(fresh_empty_a, pop_fresh_i && !fresh_left_q)
  `YR_ASSERT_NEVER(queue_overflow_a, release_valid_i && (queue_count_q == 3'(QueueDepth)))
  `YR_ASSERT_NEVER(release_unused_a, release_valid_i && ({1'b0, release_entry_i} >= fresh_q))
  `YR_ASSERT_NEVER(read_back_short_a, read_back_q && (length_q < LenTwo))
  `YR_ASSERT_NEVER(next_twice_a, read_back_q && next_valid_q)
  `YR_ASSERT_NEVER(length_over_a, length_q > FreshW'(ListDepth))
  `YR_ASSERT(
      ready_flags_a,
      (nonempty_q == (length_q != '0)) && (ready_q == ((length_q == LenOne) || ((length_q >= LenTwo) && next_known))))
  `YR_ASSERT_NEVER(
      splice_defer_a,
      splice_valid_i && release_valid_i && release_defer_i && (release_tenant_i == splice_tenant_i))
  `YR_ASSERT_KNOWN(pop_known_a, {pop_linked_i, pop_fresh_i, release_valid_i, splice_valid_i})

endmodule
