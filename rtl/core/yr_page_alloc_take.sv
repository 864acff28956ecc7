// Page allocator take path

module yr_page_alloc_take
  import yr_pkg::*;
#(
    localparam int unsigned EntryW = PAGE_ENTRY_W,
    localparam int unsigned FreshW = PAGE_ENTRY_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,
    input logic block_i,

    input  logic       take_valid_i,
    output logic       take_ready_o,
    input  alloc_req_t take_req_i,
    output logic       take_rsp_valid_o,
    input  logic       take_rsp_ready_i,
    output page_t      take_rsp_o,

    // Free list state
    input logic [NUM_FREE_LISTS-1:0]             linked_nonempty_i,
    input logic [NUM_FREE_LISTS-1:0]             linked_ready_i,
    input logic [NUM_FREE_LISTS-1:0]             fresh_left_i,
    input logic [NUM_FREE_LISTS-1:0][EntryW-1:0] head_i,
    input logic [NUM_FREE_LISTS-1:0][FreshW-1:0] fresh_i,

    output logic [NUM_FREE_LISTS-1:0] pop_linked_o,
    output logic [NUM_FREE_LISTS-1:0] pop_fresh_o,

    // Count initialization and charge
    output logic    taken_o,
    output page_t   taken_page_o,
    output tenant_t taken_tenant_o
);
  `include "yr_assert.svh"

  localparam int unsigned RspDepth = 2;

  logic in_valid;
  logic in_ready;
  logic slot_valid;
  alloc_req_t slot;
  logic fire;
  logic rsp_space;

  logic [NUM_FREE_LISTS-1:0] available;
  logic [NUM_FREE_LISTS-1:0] onward;
  logic [NUM_FREE_LISTS-1:0] first_onward;
  logic [NUM_FREE_LISTS-1:0] first_any;
  logic [NUM_FREE_LISTS-1:0] pick;
  logic found;
  logic [LIST_W-1:0] chosen;
  logic use_linked;
  logic use_fresh;
  logic [EntryW-1:0] entry;
  page_t page;

  // Find the first list with a page, starting at the requested one
  assign available = linked_nonempty_i | fresh_left_i;

  // Search upwards from the requested list and from list 0 side by side, so that the choice stays
  // one-hot. It heads the path into the link RAMs' chip enables, where a rotation and an index add
  // took too long.
  always_comb begin
    logic seen_onward;
    logic seen_any;
    seen_onward = 1'b0;
    seen_any = 1'b0;
    for (int k = 0; k < NUM_FREE_LISTS; k++) begin
      onward[k] = available[k] && (LIST_W'(k) >= slot.list);
      first_onward[k] = onward[k] && !seen_onward;
      first_any[k] = available[k] && !seen_any;
      seen_onward |= onward[k];
      seen_any |= available[k];
    end
  end

  assign found = |available;
  assign pick = (|onward) ? first_onward : first_any;

  always_comb begin
    chosen = '0;
    entry  = '0;
    for (int k = 0; k < NUM_FREE_LISTS; k++) begin
      if (pick[k]) begin
        chosen |= LIST_W'(k);
        entry  |= linked_ready_i[k] ? head_i[k] : fresh_i[k][EntryW-1:0];
      end
    end
  end

  // Prefer recycled pages, and fall back on fresh ones while the next link is in flight
  assign use_linked = |(pick & linked_ready_i);
  assign use_fresh = !use_linked && |(pick & fresh_left_i);
  assign page = {entry, chosen};

  assign fire = slot_valid && found && (use_linked || use_fresh) && !block_i && rsp_space;

  assign pop_linked_o = pick & linked_ready_i & {NUM_FREE_LISTS{fire}};
  assign pop_fresh_o = pick & ~linked_ready_i & fresh_left_i & {NUM_FREE_LISTS{fire}};

  // Hold the request in a skid slice, so that ready never waits for the list choice
  assign in_valid = take_valid_i && alive_i;
  assign take_ready_o = alive_i && in_ready;

  yr_skid #(
      .T(alloc_req_t)
  ) u_slot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_i       (take_req_i),
      .in_ready_o (in_ready),
      .out_valid_o(slot_valid),
      .out_o      (slot),
      .out_ready_i(fire)
  );

  yr_fifo #(
      .T(page_t),
      .DEPTH(RspDepth)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fire),
      .push_i      (page),
      .push_ready_o(rsp_space),
      .pop_valid_o (take_rsp_valid_o),
      .pop_o       (take_rsp_o),
      .pop_ready_i (take_rsp_ready_i),
      .count_o     ()
  );

  assign taken_o = fire;
  assign taken_page_o = page;
  assign taken_tenant_o = slot.tenant;

  `YR_ASSERT(one_pick_a, $onehot0(pick) && (found == (pick != '0)))
  `YR_ASSERT_STABLE(take_stable_a, take_valid_i, take_ready_o, take_req_i)
  `YR_ASSERT_KNOWN(take_valid_known_a, take_valid_i)
  `YR_ASSERT_KNOWN(take_rsp_known_a, take_rsp_valid_o)

endmodule
