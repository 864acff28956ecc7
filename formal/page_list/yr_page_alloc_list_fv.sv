// Page free list proof

module yr_page_alloc_list_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [POOL_PAGES_W-1:0] pool_pages_i,
    input logic                    restart_i,
    input logic                    pop_linked_i,
    input logic                    pop_fresh_i,

    input logic                    release_valid_i,
    input logic [PAGE_ENTRY_W-1:0] release_entry_i,
    input tenant_t                 release_tenant_i,
    input logic                    release_defer_i,

    input logic    splice_next_valid_i,
    input tenant_t splice_next_tenant_i,

    input logic [PAGE_ENTRY_W-1:0] chosen_i
);
  localparam int unsigned EntryW = PAGE_ENTRY_W;
  localparam int unsigned FreshW = PAGE_ENTRY_W + 1;
  localparam int unsigned ListDepth = 1 << EntryW;
  localparam int unsigned WideW = FreshW + 3;

  logic [EntryW-1:0] head;
  logic [FreshW-1:0] fresh;
  logic linked_nonempty;
  logic linked_ready;
  logic fresh_left;
  logic [2:0] release_space;
  logic splice_valid_q;
  tenant_t splice_tenant_q;

  yr_page_alloc_list u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pool_pages_i(pool_pages_i),
      .restart_i(restart_i),
      .pop_linked_i(pop_linked_i),
      .pop_fresh_i(pop_fresh_i),
      .head_o(head),
      .fresh_o(fresh),
      .linked_nonempty_o(linked_nonempty),
      .linked_ready_o(linked_ready),
      .fresh_left_o(fresh_left),
      .release_valid_i(release_valid_i),
      .release_entry_i(release_entry_i),
      .release_tenant_i(release_tenant_i),
      .release_defer_i(release_defer_i),
      .release_space_o(release_space),
      .splice_valid_i(splice_valid_q),
      .splice_tenant_i(splice_tenant_q),
      .splice_next_valid_i(splice_next_valid_i),
      .splice_next_tenant_i(splice_next_tenant_i)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Splice one cycle after it is announced, as the retire does
  logic [POOL_PAGES_W-1:0] pool_pages_q;

  always_ff @(posedge clk_i) begin
    pool_pages_q <= pool_pages_i;
    if (!rst_ni) begin
      splice_valid_q <= 1'b0;
      splice_tenant_q <= '0;
    end else begin
      splice_valid_q <= splice_next_valid_i;
      splice_tenant_q <= splice_next_tenant_i;
    end
  end

  // Mark the pages handed out and not yet released
  logic [ListDepth-1:0] taken_q;
  logic [WideW-1:0] taken_count;
  logic [WideW-1:0] free_count;
  logic [EntryW-1:0] popped;
  logic pop;

  assign pop = pop_linked_i || pop_fresh_i;
  assign popped = pop_linked_i ? head : fresh[EntryW-1:0];

  always_comb begin
    taken_count = '0;
    for (int e = 0; e < ListDepth; e++) begin
      taken_count = taken_count + WideW'(taken_q[e]);
    end
    free_count = WideW'(u_dut.length_q) + WideW'(u_dut.queue_count_q);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      free_count = free_count + WideW'(u_dut.defer_length_q[t]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (release_valid_i) taken_q[release_entry_i] <= 1'b0;
      if (pop) taken_q[popped] <= 1'b1;
    end
  end

  // Follow one page chosen by the solver through the lists
  typedef enum logic [2:0] {
    AT_UNBORN,
    AT_TAKEN,
    AT_QUEUE,
    AT_FREE,
    AT_DEFER
  } place_e;

  place_e place_q;
  logic [EntryW-1:0] chosen_q;
  logic [FreshW-1:0] position_q;
  logic [1:0] slot_q;
  tenant_t tenant_q;
  logic [FreshW-1:0] defer_length;
  logic [1:0] slot_offset;

  assign slot_offset = slot_q - u_dut.queue_read_q;

  assign defer_length = u_dut.defer_length_q[tenant_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      place_q <= AT_UNBORN;
      chosen_q <= chosen_i;
      position_q <= '0;
      slot_q <= '0;
      tenant_q <= '0;
    end else if (restart_i) begin
      place_q <= AT_UNBORN;
    end else begin
      case (place_q)
        AT_UNBORN: begin
          if (pop_fresh_i && fresh[EntryW-1:0] == chosen_q) place_q <= AT_TAKEN;
        end
        AT_TAKEN: begin
          if (release_valid_i && release_entry_i == chosen_q) begin
            place_q <= AT_QUEUE;
            slot_q <= u_dut.queue_write_q;
          end
        end
        AT_QUEUE: begin
          if (u_dut.queue_pop && u_dut.queue_read_q == slot_q) begin
            if (u_dut.queue_head.defer) begin
              place_q <= AT_DEFER;
              tenant_q <= u_dut.queue_head.tenant;
              position_q <= u_dut.defer_length_q[u_dut.queue_head.tenant];
            end else begin
              place_q <= AT_FREE;
              position_q <= u_dut.length_q - FreshW'(pop_linked_i);
            end
          end
        end
        AT_FREE: begin
          if (pop_linked_i) begin
            if (position_q == '0) place_q <= AT_TAKEN;
            position_q <= position_q - 1'b1;
          end
        end
        AT_DEFER: begin
          if (splice_valid_q && splice_tenant_q == tenant_q) begin
            place_q <= AT_FREE;
            position_q <= u_dut.length_q + position_q;
          end
        end
        default: ;
      endcase
    end
  end

  // Constrain the take, the count unit and the retire as the allocator drives them. The pool
  // grows at any time and shrinks only at a restart, which comes while no page is taken or
  // deferred.
  logic nothing_deferred;

  always_comb begin
    nothing_deferred = 1'b1;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      nothing_deferred &= u_dut.defer_length_q[t] == '0;
    end
    for (int k = 0; k < 4; k++) begin
      logic [1:0] offset;
      offset = 2'(k) - u_dut.queue_read_q;
      if (3'(offset) < 3'(u_dut.queue_count_q) && u_dut.queue_q[k].defer) nothing_deferred = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume ((pool_pages_i == pool_pages_q || pool_pages_i > pool_pages_q || restart_i)
              && pool_pages_i <= POOL_PAGES_W'(1 << PAGE_W));
      if (restart_i) begin
        assume (taken_q == '0 && nothing_deferred && !pop && !release_valid_i);
      end
      assume (!(pop_linked_i && pop_fresh_i));
      if (pop_linked_i) assume (linked_ready && !splice_valid_q);
      if (pop_fresh_i) assume (fresh_left);
      if (release_valid_i) begin
        assume (release_space != '0 && taken_q[release_entry_i]);
        assume (!(pop && popped == release_entry_i));
        if (release_defer_i) begin
          assume (!(splice_valid_q && release_tenant_i == splice_tenant_q));
        end
      end
    end
  end

  // Check that no page is handed out twice, none is lost, and no count wraps
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (pop_linked_i) begin
        linked_not_taken : assert (!taken_q[head] && {1'b0, head} < fresh);
        chosen_at_head : assert ((head == chosen_q) == (place_q == AT_FREE && position_q == '0));
      end
      if (pop_fresh_i) begin
        fresh_not_taken : assert (!taken_q[fresh[EntryW-1:0]] && fresh < FreshW'(ListDepth));
      end
      if (pop) begin
        popped_in_pool : assert (POOL_PAGES_W'({popped, LIST_W'(0)}) < pool_pages_i);
      end
      pages_conserved : assert (free_count + taken_count == WideW'(fresh));
      lengths_bounded : assert (u_dut.length_q <= FreshW'(ListDepth)
                                && fresh <= FreshW'(ListDepth));
      chosen_unborn : assert ((place_q == AT_UNBORN) == ({1'b0, chosen_q} >= fresh));
      chosen_taken : assert ((place_q == AT_TAKEN) == taken_q[chosen_q]);
      if (place_q == AT_FREE) begin
        chosen_free : assert (position_q < u_dut.length_q);
      end
      if (place_q == AT_DEFER) begin
        chosen_deferred : assert (position_q < defer_length);
      end
      if (place_q == AT_QUEUE) begin
        chosen_queued : assert (u_dut.queue_q[slot_q].entry == chosen_q
                                && 3'(slot_offset) < 3'(u_dut.queue_count_q));
      end
    end
  end

endmodule
