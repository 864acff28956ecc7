// Page allocator

module yr_page_alloc
  import yr_pkg::*;
#(
    localparam int unsigned PagesW   = POOL_PAGES_W,
    localparam int unsigned NumLanes = NUM_COUNT_LANES
) (
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  logic [     PagesW-1:0]             pool_pages_i,
    input  logic                               restart_i,
    input  logic                               hold_i,
    output logic                               held_o,
    input  logic [NUM_TENANTS-1:0][PagesW-1:0] reserve_i,
    input  logic [NUM_TENANTS-1:0][PagesW-1:0] limit_i,
    output logic [NUM_TENANTS-1:0][PagesW-1:0] used_o,
    output logic [NUM_TENANTS-1:0][PagesW-1:0] deferred_o,
    output logic [     PagesW-1:0]             free_pages_o,

    // Jobs
    input  logic    [NUM_TENANTS-1:0] job_live_i,
    input  logic                      retire_valid_i,
    output logic                      retire_ready_o,
    input  tenant_t                   retire_tenant_i,

    // Reservations
    input  logic         reserve_valid_i,
    output logic         reserve_ready_o,
    input  reserve_req_t reserve_req_i,
    output logic         reserve_rsp_valid_o,
    input  logic         reserve_rsp_ready_i,
    output reserve_rsp_t reserve_rsp_o,

    // Page takes
    input  logic       take_valid_i,
    output logic       take_ready_o,
    input  alloc_req_t take_req_i,
    output logic       take_rsp_valid_o,
    input  logic       take_rsp_ready_i,
    output page_t      take_rsp_o,

    // Count updates
    input  logic       [NumLanes-1:0] count_valid_i,
    output logic       [NumLanes-1:0] count_ready_o,
    input  count_req_t [NumLanes-1:0] count_req_i,
    output logic       [NumLanes-1:0] count_rsp_valid_o,
    input  logic       [NumLanes-1:0] count_rsp_ready_i,
    output count_rsp_t [NumLanes-1:0] count_rsp_o,

    // Debug count read
    input  logic       debug_valid_i,
    output logic       debug_ready_o,
    input  page_t      debug_page_i,
    output logic       debug_rsp_valid_o,
    input  logic       debug_rsp_ready_i,
    output count_rsp_t debug_rsp_o
);
  `include "yr_assert.svh"

  localparam int unsigned EntryW = PAGE_ENTRY_W;
  localparam int unsigned FreshW = PAGE_ENTRY_W + 1;

  logic alive_q;
  logic [PagesW-1:0] pool_pages_q;
  logic restart_q;
  logic retire_q;
  tenant_t retire_tenant_q;
  logic retire_now;
  logic [NUM_TENANTS-1:0] defer_enable;

  logic [NUM_FREE_LISTS-1:0] pop_linked;
  logic [NUM_FREE_LISTS-1:0] pop_fresh;
  logic [NUM_FREE_LISTS-1:0][EntryW-1:0] head;
  logic [NUM_FREE_LISTS-1:0][FreshW-1:0] fresh;
  logic [NUM_FREE_LISTS-1:0] linked_nonempty;
  logic [NUM_FREE_LISTS-1:0] linked_ready;
  logic [NUM_FREE_LISTS-1:0] fresh_left;
  logic [NUM_FREE_LISTS-1:0][2:0] release_space;
  logic [NUM_FREE_LISTS-1:0] release_valid;
  logic [NUM_FREE_LISTS-1:0][EntryW-1:0] release_entry;
  tenant_t [NUM_FREE_LISTS-1:0] release_tenant;
  logic [NUM_FREE_LISTS-1:0] release_defer;

  logic taken;
  page_t taken_page;
  tenant_t taken_tenant;
  logic [NumLanes-1:0] freed_valid;
  tenant_t [NumLanes-1:0] freed_owner;
  logic [NumLanes-1:0] freed_defer;

  // Hold every port closed until the first cycle out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q         <= 1'b0;
      pool_pages_q    <= '0;
      restart_q       <= 1'b0;
      retire_q        <= 1'b0;
      retire_tenant_q <= '0;
    end else begin
      alive_q         <= 1'b1;
      pool_pages_q    <= pool_pages_i;
      restart_q       <= restart_i;
      retire_q        <= retire_now;
      retire_tenant_q <= retire_tenant_i;
    end
  end

  assign retire_ready_o = alive_q;
  assign retire_now = retire_valid_i && retire_ready_o;

  // Stop deferring a tenant's pages from its retire until the splice one cycle later
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      defer_enable[t] = job_live_i[t] && !(retire_now && (retire_tenant_i == tenant_t'(t))) &&
          !(retire_q && (retire_tenant_q == tenant_t'(t)));
    end
  end

  yr_page_alloc_quota u_quota (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alive_i            (alive_q),
      .hold_i             (hold_i),
      .held_o             (held_o),
      .reserve_valid_i    (reserve_valid_i),
      .reserve_ready_o    (reserve_ready_o),
      .reserve_req_i      (reserve_req_i),
      .reserve_rsp_valid_o(reserve_rsp_valid_o),
      .reserve_rsp_ready_i(reserve_rsp_ready_i),
      .reserve_rsp_o      (reserve_rsp_o),
      .pool_pages_i       (pool_pages_q),
      .reserve_i          (reserve_i),
      .limit_i            (limit_i),
      .taken_i            (taken),
      .taken_tenant_i     (taken_tenant),
      .freed_valid_i      (freed_valid),
      .freed_owner_i      (freed_owner),
      .freed_defer_i      (freed_defer),
      .splice_valid_i     (retire_q),
      .splice_tenant_i    (retire_tenant_q),
      .used_o             (used_o),
      .deferred_o         (deferred_o),
      .free_pages_o       (free_pages_o)
  );

  yr_page_alloc_take u_take (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alive_i          (alive_q),
      .block_i          (retire_q),
      .take_valid_i     (take_valid_i),
      .take_ready_o     (take_ready_o),
      .take_req_i       (take_req_i),
      .take_rsp_valid_o (take_rsp_valid_o),
      .take_rsp_ready_i (take_rsp_ready_i),
      .take_rsp_o       (take_rsp_o),
      .linked_nonempty_i(linked_nonempty),
      .linked_ready_i   (linked_ready),
      .fresh_left_i     (fresh_left),
      .head_i           (head),
      .fresh_i          (fresh),
      .pop_linked_o     (pop_linked),
      .pop_fresh_o      (pop_fresh),
      .taken_o          (taken),
      .taken_page_o     (taken_page),
      .taken_tenant_o   (taken_tenant)
  );

  for (genvar l = 0; l < NUM_FREE_LISTS; l++) begin : g_list
    yr_page_alloc_list #(
        .LIST(LIST_W'(l))
    ) u_list (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .pool_pages_i     (pool_pages_q),
        .restart_i        (restart_q),
        .pop_linked_i     (pop_linked[l]),
        .pop_fresh_i      (pop_fresh[l]),
        .head_o           (head[l]),
        .fresh_o          (fresh[l]),
        .linked_nonempty_o(linked_nonempty[l]),
        .linked_ready_o   (linked_ready[l]),
        .fresh_left_o     (fresh_left[l]),
        .release_valid_i  (release_valid[l]),
        .release_entry_i  (release_entry[l]),
        .release_tenant_i (release_tenant[l]),
        .release_defer_i  (release_defer[l]),
        .release_space_o  (release_space[l]),
        .splice_valid_i   (retire_q),
        .splice_tenant_i  (retire_tenant_q),
        .splice_next_valid_i (retire_now),
        .splice_next_tenant_i(retire_tenant_i)
    );
  end

  yr_page_alloc_count u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alive_i          (alive_q),
      .count_valid_i    (count_valid_i),
      .count_ready_o    (count_ready_o),
      .count_req_i      (count_req_i),
      .count_rsp_valid_o(count_rsp_valid_o),
      .count_rsp_ready_i(count_rsp_ready_i),
      .count_rsp_o      (count_rsp_o),
      .debug_valid_i    (debug_valid_i),
      .debug_ready_o    (debug_ready_o),
      .debug_page_i     (debug_page_i),
      .debug_rsp_valid_o(debug_rsp_valid_o),
      .debug_rsp_ready_i(debug_rsp_ready_i),
      .debug_rsp_o      (debug_rsp_o),
      .init_valid_i     (taken),
      .init_page_i      (taken_page),
      .init_owner_i     (taken_tenant),
      .fresh_i          (fresh),
      .release_space_i  (release_space),
      .defer_enable_i   (defer_enable),
      .release_valid_o  (release_valid),
      .release_entry_o  (release_entry),
      .release_tenant_o (release_tenant),
      .release_defer_o  (release_defer),
      .freed_valid_o    (freed_valid),
      .freed_owner_o    (freed_owner),
      .freed_defer_o    (freed_defer)
  );

  `YR_ASSERT_NEVER(restart_charged_a, restart_q && (used_o != '0))
  `YR_ASSERT_KNOWN(restart_known_a, {restart_i, hold_i})
  `YR_ASSERT_KNOWN(retire_valid_known_a, retire_valid_i)
  `YR_ASSERT_KNOWN(job_live_known_a, job_live_i)
  `YR_ASSERT_KNOWN(ready_known_a, {reserve_ready_o, take_ready_o, count_ready_o, debug_ready_o})

`ifndef SYNTHESIS
  // Mark the pages taken and not yet released, with their owners. The marks are not reset, so
  // only those of pages below a list's fresh counter are read.
  localparam int unsigned NumPages = 1 << PAGE_W;
  localparam int unsigned HeldW = FreshW + $clog2(NUM_TENANTS + 2);
  localparam int unsigned SteadyW = 3;

  logic held_q[NumPages];
  tenant_t held_owner_q[NumPages];
  logic [NUM_FREE_LISTS-1:0][FreshW-1:0] list_held_q;
  logic take_held;
  logic [NUM_FREE_LISTS-1:0] release_owned;
  logic [NUM_FREE_LISTS-1:0] release_pages;
  logic [NUM_FREE_LISTS-1:0] pages_conserved;
  logic [$clog2(NumLanes+1)-1:0] freed_lanes;
  logic [$clog2(NumLanes+1)-1:0] released_lists;

  function automatic logic handed(page_t page);
    return {1'b0, page[PAGE_W-1:LIST_W]} < fresh[page[LIST_W-1:0]];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_held_q <= '0;
    end else begin
      for (int l = 0; l < NUM_FREE_LISTS; l++) begin
        list_held_q[l] <= list_held_q[l]
            + FreshW'(taken && (taken_page[LIST_W-1:0] == LIST_W'(l)))
            - FreshW'(release_valid[l]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NUM_FREE_LISTS; l++) begin
      if (release_valid[l]) held_q[{release_entry[l], LIST_W'(l)}] <= 1'b0;
    end
    if (taken) begin
      held_q[taken_page] <= 1'b1;
      held_owner_q[taken_page] <= taken_tenant;
    end
  end

  assign take_held = taken && handed(taken_page) && held_q[taken_page];

  // Compare each list's pages with those its fresh range has handed out
  always_comb begin
    freed_lanes = '0;
    released_lists = '0;
    for (int p = 0; p < NumLanes; p++) begin
      freed_lanes = freed_lanes + $bits(freed_lanes)'(freed_valid[p]);
    end
    for (int l = 0; l < NUM_FREE_LISTS; l++) begin
      page_t page;
      page = {release_entry[l], LIST_W'(l)};
      released_lists = released_lists + $bits(released_lists)'(release_valid[l]);
      release_owned[l] = handed(page) && held_q[page] && (held_owner_q[page] == release_tenant[l]);
      release_pages[l] = !release_valid[l] || release_owned[l];
    end
  end

  for (genvar l = 0; l < NUM_FREE_LISTS; l++) begin : g_conserve
    assign pages_conserved[l] = (HeldW'(g_list[l].u_list.held_pages) + HeldW'(list_held_q[l]))
        == HeldW'(fresh[l]);
  end

  // Count the cycles since each tenant's limit last moved
  logic [NUM_TENANTS-1:0][SteadyW-1:0] limit_steady_q;
  logic [NUM_TENANTS-1:0][PagesW-1:0] limit_last_q;
  logic [NUM_TENANTS-1:0][PagesW-1:0] used_last_q;
  logic [NUM_TENANTS-1:0] over_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_steady_q <= '0;
      limit_last_q <= '0;
      used_last_q <= '0;
    end else begin
      limit_last_q <= limit_i;
      used_last_q <= used_o;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (limit_i[t] != limit_last_q[t]) begin
          limit_steady_q[t] <= '0;
        end else if (limit_steady_q[t] != '1) begin
          limit_steady_q[t] <= limit_steady_q[t] + 1'b1;
        end
      end
    end
  end

  // A charge grows only by a grant, whose decision read the limit of six cycles before
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      over_limit[t] = (used_o[t] > used_last_q[t]) && (used_o[t] > limit_i[t])
          && (limit_steady_q[t] == '1);
    end
  end
`endif

  `YR_ASSERT_NEVER(a_take_held, take_held)
  `YR_ASSERT(a_release_held, &release_pages)
  `YR_ASSERT(a_release_per_list, freed_lanes == released_lists)
  `YR_ASSERT(a_pages_conserved, &pages_conserved)
  `YR_ASSERT_NEVER(a_over_limit, |over_limit)

  for (genvar p = 0; p < NumLanes; p++) begin : g_count_checks
    `YR_ASSERT_NEVER(a_count_wraps, count_rsp_valid_o[p] &&
                     ((count_rsp_o[p].overflow && (count_rsp_o[p].count != COUNT_MAX)) ||
                      (count_rsp_o[p].released && (count_rsp_o[p].count != '0))))
  end

endmodule
