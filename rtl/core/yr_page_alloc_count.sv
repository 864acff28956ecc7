// Page allocator count banks

module yr_page_alloc_count
  import yr_pkg::*;
#(
    localparam int unsigned EntryW   = PAGE_ENTRY_W,
    localparam int unsigned FreshW   = PAGE_ENTRY_W + 1,
    localparam int unsigned NumLanes = NUM_COUNT_LANES,
    localparam int unsigned NumBanks = NUM_FREE_LISTS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,

    // Update lanes
    input  logic       [NumLanes-1:0] count_valid_i,
    output logic       [NumLanes-1:0] count_ready_o,
    input  count_req_t [NumLanes-1:0] count_req_i,
    output logic       [NumLanes-1:0] count_rsp_valid_o,
    input  logic       [NumLanes-1:0] count_rsp_ready_i,
    output count_rsp_t [NumLanes-1:0] count_rsp_o,

    // Debug read
    input  logic       debug_valid_i,
    output logic       debug_ready_o,
    input  page_t      debug_page_i,
    output logic       debug_rsp_valid_o,
    input  logic       debug_rsp_ready_i,
    output count_rsp_t debug_rsp_o,

    // Count 1 and owner of a page just taken
    input logic    init_valid_i,
    input page_t   init_page_i,
    input tenant_t init_owner_i,

    input logic [   NumBanks-1:0][FreshW-1:0] fresh_i,
    input logic [   NumBanks-1:0][       2:0] release_space_i,
    input logic [NUM_TENANTS-1:0]             defer_enable_i,

    // Pages whose count reached zero, per free list
    output logic    [NumBanks-1:0]             release_valid_o,
    output logic    [NumBanks-1:0][EntryW-1:0] release_entry_o,
    output tenant_t [NumBanks-1:0]             release_tenant_o,
    output logic    [NumBanks-1:0]             release_defer_o,

    // The same pages per lane, for the charges
    output logic    [NumLanes-1:0] freed_valid_o,
    output tenant_t [NumLanes-1:0] freed_owner_o,
    output logic    [NumLanes-1:0] freed_defer_o
);
  `include "yr_assert.svh"

  localparam int unsigned NumPorts = NumLanes + 1;
  localparam int unsigned DebugPort = NumLanes;
  // One entry more than the stages in flight, so that a lane with its response ready issues every
  // cycle
  localparam int unsigned RspDepth = 5;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  // Up to three initializations can wait while a read and its write-back hold the port, and the
  // FIFO refuses a push when full even as it pops, so four entries are needed.
  localparam int unsigned InitDepth = 4;
  localparam int unsigned BankDepth = 1 << EntryW;
  localparam count_t CountOne = count_t'(1);

  typedef struct packed {
    tenant_t owner;
    count_t  count;
  } stored_t;

  typedef struct packed {
    logic [EntryW-1:0] entry;
    tenant_t           owner;
  } init_t;

  typedef struct packed {
    stored_t stored;
    logic overflow;
    logic released;
  } result_t;

  // Request slots, one per lane and one for debug reads
  logic [NumPorts-1:0] port_valid;
  count_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0] port_ready;
  logic [NumPorts-1:0] slot_valid;
  count_req_t [NumPorts-1:0] slot;
  logic [NumPorts-1:0][LIST_W-1:0] slot_bank;
  logic [NumPorts-1:0][EntryW-1:0] slot_entry;
  logic [NumPorts-1:0] eligible;
  logic [NumPorts-1:0] dispatch;

  // Read stage, per bank, which drives the RAM from flops
  logic [NumBanks-1:0] bank_valid_q;
  count_op_e [NumBanks-1:0] bank_op_q;
  logic [NumBanks-1:0][EntryW-1:0] bank_entry_q;
  logic [NumBanks-1:0] bank_forward_q;
  logic [NumBanks-1:0] bank_busy;
  logic [NumBanks-1:0] bank_read;

  // Result stage, per bank
  logic [NumBanks-1:0] apply_valid_q;
  count_op_e [NumBanks-1:0] apply_op_q;
  logic [NumBanks-1:0][EntryW-1:0] apply_entry_q;
  logic [NumBanks-1:0] apply_forward_q;
  stored_t [NumBanks-1:0] last_q;
  logic [NumBanks-1:0] write_back;
  logic [NumBanks-1:0][NumPorts-1:0] bank_request;
  logic [NumBanks-1:0][NumPorts-1:0] bank_grant;
  logic [NumBanks-1:0] bank_start;
  count_op_e [NumBanks-1:0] start_op;
  logic [NumBanks-1:0][EntryW-1:0] start_entry;
  result_t [NumBanks-1:0] result;
  logic [NumBanks-1:0] handed;
  logic [NumBanks-1:0] underflow;

  // Read and result stages, per port
  logic [NumPorts-1:0] port_issue_q;
  logic [NumPorts-1:0][LIST_W-1:0] port_issue_bank_q;
  page_t [NumPorts-1:0] port_issue_page_q;
  count_op_e [NumPorts-1:0] port_issue_op_q;
  logic [NumPorts-1:0] port_read_q;
  logic [NumPorts-1:0][LIST_W-1:0] port_read_bank_q;
  page_t [NumPorts-1:0] port_read_page_q;
  count_op_e [NumPorts-1:0] port_read_op_q;

  // Result stage, per port
  logic [NumPorts-1:0] port_done_q;
  page_t [NumPorts-1:0] port_done_page_q;
  count_op_e [NumPorts-1:0] port_done_op_q;
  result_t [NumPorts-1:0] port_done_result_q;
  logic [NumPorts-1:0] port_done_defer;
  count_rsp_t [NumPorts-1:0] port_done_rsp;

  logic [NumPorts-1:0] rsp_valid;
  logic [NumPorts-1:0] rsp_ready;
  count_rsp_t [NumPorts-1:0] rsp;
  logic [NumPorts-1:0][RspCountW-1:0] rsp_count;
  logic [NumPorts-1:0] rsp_space;

  // Initialization writes and RAM ports
  logic [NumBanks-1:0] init_push;
  logic [NumBanks-1:0] init_space;
  logic [NumBanks-1:0] init_pending;
  init_t [NumBanks-1:0] init_head;
  logic [NumBanks-1:0] init_write;
  logic [NumBanks-1:0] ram_req;
  logic [NumBanks-1:0] ram_write;
  logic [NumBanks-1:0][EntryW-1:0] ram_addr;
  stored_t [NumBanks-1:0] ram_wdata;
  stored_t [NumBanks-1:0] ram_rdata;

  logic [NumBanks-1:0][1:0] dec_in_flight;
  logic [NumBanks-1:0] dec_room;

  // Merge the debug port into the lanes
  always_comb begin
    port_valid = {debug_valid_i, count_valid_i};
    for (int p = 0; p < NumLanes; p++) begin
      port_req[p] = count_req_i[p];
    end
    port_req[DebugPort] = '{op: CNT_READ, page: debug_page_i};
  end

  assign count_ready_o = port_ready[NumLanes-1:0];
  assign debug_ready_o = port_ready[DebugPort];

  // Hold each request in a skid slice, so that ready never waits for the arbiters
  for (genvar p = 0; p < NumPorts; p++) begin : g_slot
    logic in_valid;
    logic in_ready;

    assign in_valid = port_valid[p] && alive_i;
    assign port_ready[p] = alive_i && in_ready;

    yr_skid #(
        .T(count_req_t)
    ) u_slot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid),
        .in_i       (port_req[p]),
        .in_ready_o (in_ready),
        .out_valid_o(slot_valid[p]),
        .out_o      (slot[p]),
        .out_ready_i(dispatch[p])
    );
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      slot_bank[p]  = slot[p].page[LIST_W-1:0];
      slot_entry[p] = slot[p].page[PAGE_W-1:LIST_W];
    end
  end

  // Count the DECs that may still release a page into each list queue
  always_comb begin
    for (int s = 0; s < NumBanks; s++) begin
      dec_in_flight[s] = 2'(bank_valid_q[s] && (bank_op_q[s] == CNT_DEC)) +
          2'(apply_valid_q[s] && (apply_op_q[s] == CNT_DEC));
      for (int p = 0; p < NumLanes; p++) begin
        if (port_done_q[p] && (port_done_op_q[p] == CNT_DEC) &&
            (port_done_page_q[p][LIST_W-1:0] == LIST_W'(s))) begin
          dec_in_flight[s] = dec_in_flight[s] + 2'd1;
        end
      end
      dec_room[s] = {1'b0, dec_in_flight[s]} < release_space_i[s];
    end
  end

  // Decide which slots may start this cycle
  always_comb begin
    for (int s = 0; s < NumBanks; s++) begin
      bank_busy[s] = bank_valid_q[s] && (bank_op_q[s] != CNT_READ);
    end
    for (int p = 0; p < NumPorts; p++) begin
      logic [LIST_W-1:0] b;
      logic port_free;
      logic room;
      b = slot_bank[p];
      port_free = !init_pending[b] && (!bank_busy[b] || (bank_entry_q[b] == slot_entry[p]));
      room = (RspCountW'(rsp_count[p]) + RspCountW'(port_issue_q[p]) + RspCountW'(port_read_q[p]) +
          RspCountW'(port_done_q[p])) < RspCountW'(RspDepth);
      eligible[p] = slot_valid[p] && port_free && room && ((slot[p].op != CNT_DEC) || dec_room[b]);
    end
    for (int s = 0; s < NumBanks; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        bank_request[s][p] = eligible[p] && (slot_bank[p] == LIST_W'(s));
      end
    end
  end

  for (genvar s = 0; s < NumBanks; s++) begin : g_arb
    yr_arb_rr #(
        .N(NumPorts)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_request[s]),
        .accept_i (bank_start[s]),
        .gnt_o    (bank_grant[s]),
        .gnt_idx_o()
    );
  end

  always_comb begin
    for (int s = 0; s < NumBanks; s++) begin
      bank_start[s]  = (bank_request[s] != '0);
      start_op[s]    = CNT_READ;
      start_entry[s] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (bank_grant[s][p]) begin
          start_op[s]    = slot[p].op;
          start_entry[s] = slot_entry[p];
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      dispatch[p] = 1'b0;
      for (int s = 0; s < NumBanks; s++) begin
        dispatch[p] = dispatch[p] | bank_grant[s][p];
      end
    end
  end

  // Write back the update in the result stage, else read for the one in the read stage, else
  // write a pending initialization. The arbiters decide a cycle ahead, so that no grant reaches
  // the address pins of the 16 tiles in its own cycle.
  always_comb begin
    for (int s = 0; s < NumBanks; s++) begin
      write_back[s] = apply_valid_q[s] && (apply_op_q[s] != CNT_READ);
      bank_read[s] = bank_valid_q[s] && !bank_forward_q[s];
      init_write[s] = !write_back[s] && !bank_read[s] && init_pending[s];
      ram_req[s] = write_back[s] || bank_read[s] || init_write[s];
      ram_write[s] = write_back[s] || init_write[s];
      if (write_back[s]) begin
        ram_addr[s]  = apply_entry_q[s];
        ram_wdata[s] = result[s].stored;
      end else if (bank_read[s]) begin
        ram_addr[s]  = bank_entry_q[s];
        ram_wdata[s] = result[s].stored;
      end else begin
        ram_addr[s]  = init_head[s].entry;
        ram_wdata[s] = '{owner: init_head[s].owner, count: CountOne};
      end
    end
  end

  for (genvar s = 0; s < NumBanks; s++) begin : g_bank
    assign init_push[s] = init_valid_i && (init_page_i[LIST_W-1:0] == LIST_W'(s));

    yr_fifo #(
        .T(init_t),
        .DEPTH(InitDepth)
    ) u_init (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(init_push[s]),
        .push_i      ('{entry: init_page_i[PAGE_W-1:LIST_W], owner: init_owner_i}),
        .push_ready_o(init_space[s]),
        .pop_valid_o (init_pending[s]),
        .pop_o       (init_head[s]),
        .pop_ready_i (init_write[s]),
        .count_o     ()
    );

    yr_ram_1p #(
        .WIDTH($bits(stored_t)),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[s]),
        .write_i(ram_write[s]),
        .addr_i (ram_addr[s]),
        .wdata_i(ram_wdata[s]),
        .rdata_o(ram_rdata[s])
    );
  end

  // Apply the update to the stored, forwarded or never-written count
  always_comb begin
    for (int s = 0; s < NumBanks; s++) begin
      stored_t base;
      handed[s] = apply_forward_q[s] || ({1'b0, apply_entry_q[s]} < fresh_i[s]);
      if (apply_forward_q[s]) begin
        base = last_q[s];
      end else if (handed[s]) begin
        base = ram_rdata[s];
      end else begin
        base = '0;
      end
      result[s] = '{stored: base, overflow: 1'b0, released: 1'b0};
      underflow[s] = 1'b0;
      case (apply_op_q[s])
        CNT_INC: begin
          if (base.count == COUNT_MAX) begin
            result[s].overflow = 1'b1;
          end else begin
            result[s].stored.count = base.count + CountOne;
          end
        end
        CNT_DEC: begin
          if (base.count == '0) begin
            underflow[s] = 1'b1;
          end else begin
            result[s].stored.count = base.count - CountOne;
            result[s].released = (base.count == CountOne);
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q    <= '0;
      bank_forward_q  <= '0;
      apply_valid_q   <= '0;
      apply_forward_q <= '0;
    end else begin
      bank_valid_q    <= bank_start;
      bank_forward_q  <= bank_start & bank_busy;
      apply_valid_q   <= bank_valid_q;
      apply_forward_q <= bank_forward_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumBanks; s++) begin
      if (bank_start[s]) begin
        bank_op_q[s]    <= start_op[s];
        bank_entry_q[s] <= start_entry[s];
      end
      if (bank_valid_q[s]) begin
        apply_op_q[s]    <= bank_op_q[s];
        apply_entry_q[s] <= bank_entry_q[s];
      end
      if (apply_valid_q[s]) begin
        last_q[s] <= result[s].stored;
      end
    end
  end

  // Follow each port's update through the read and result stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_issue_q <= '0;
      port_read_q  <= '0;
      port_done_q  <= '0;
    end else begin
      port_issue_q <= dispatch;
      port_read_q  <= port_issue_q;
      port_done_q  <= port_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (dispatch[p]) begin
        port_issue_bank_q[p] <= slot_bank[p];
        port_issue_page_q[p] <= slot[p].page;
        port_issue_op_q[p]   <= slot[p].op;
      end
      if (port_issue_q[p]) begin
        port_read_bank_q[p] <= port_issue_bank_q[p];
        port_read_page_q[p] <= port_issue_page_q[p];
        port_read_op_q[p]   <= port_issue_op_q[p];
      end
      if (port_read_q[p]) begin
        port_done_page_q[p]   <= port_read_page_q[p];
        port_done_op_q[p]     <= port_read_op_q[p];
        port_done_result_q[p] <= result[port_read_bank_q[p]];
      end
    end
  end

  // Return responses in order per port
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_done_defer[p] = port_done_result_q[p].released &&
          defer_enable_i[port_done_result_q[p].stored.owner];
      port_done_rsp[p] = '{
          page: port_done_page_q[p],
          count: port_done_result_q[p].stored.count,
          owner: port_done_result_q[p].stored.owner,
          overflow: port_done_result_q[p].overflow,
          released: port_done_result_q[p].released,
          deferred: port_done_defer[p]
      };
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_rsp
    yr_fifo #(
        .T(count_rsp_t),
        .DEPTH(RspDepth)
    ) u_rsp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(port_done_q[p]),
        .push_i      (port_done_rsp[p]),
        .push_ready_o(rsp_space[p]),
        .pop_valid_o (rsp_valid[p]),
        .pop_o       (rsp[p]),
        .pop_ready_i (rsp_ready[p]),
        .count_o     (rsp_count[p])
    );
  end

  assign rsp_ready = {debug_rsp_ready_i, count_rsp_ready_i};
  assign count_rsp_valid_o = rsp_valid[NumLanes-1:0];
  assign debug_rsp_valid_o = rsp_valid[DebugPort];
  assign debug_rsp_o = rsp[DebugPort];

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      count_rsp_o[p] = rsp[p];
    end
  end

  // Hand released pages to their free lists and to the charges
  always_comb begin
    release_valid_o  = '0;
    release_entry_o  = '0;
    release_tenant_o = '0;
    release_defer_o  = '0;
    for (int p = 0; p < NumLanes; p++) begin
      logic [LIST_W-1:0] list;
      list = port_done_page_q[p][LIST_W-1:0];
      freed_valid_o[p] = port_done_q[p] && port_done_result_q[p].released;
      freed_owner_o[p] = port_done_result_q[p].stored.owner;
      freed_defer_o[p] = port_done_defer[p];
      if (freed_valid_o[p]) begin
        release_valid_o[list]  = 1'b1;
        release_entry_o[list]  = port_done_page_q[p][PAGE_W-1:LIST_W];
        release_tenant_o[list] = port_done_result_q[p].stored.owner;
        release_defer_o[list]  = port_done_defer[p];
      end
    end
  end

  for (genvar p = 0; p < NumLanes; p++) begin : g_lane_checks
    `YR_ASSERT_STABLE(count_stable_a, count_valid_i[p], count_ready_o[p], count_req_i[p])
    `YR_ASSERT_NEVER(count_op_a,
                     count_valid_i[p] && !(count_req_i[p].op inside {CNT_INC, CNT_DEC, CNT_READ}))
  end

  for (genvar s = 0; s < NumBanks; s++) begin : g_bank_checks
    `YR_ASSERT_NEVER(update_unused_a, write_back[s] && !handed[s])
    `YR_ASSERT_NEVER(dec_at_zero_a, apply_valid_q[s] && underflow[s])
    `YR_ASSERT_NEVER(port_clash_a, write_back[s] && bank_read[s])
    `YR_ASSERT(grant_one_a, $onehot0(bank_grant[s]))
    `YR_ASSERT_NEVER(init_lost_a, init_push[s] && !init_space[s])
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_checks
    `YR_ASSERT_NEVER(rsp_lost_a, port_done_q[p] && !rsp_space[p])
  end

  `YR_ASSERT_STABLE(debug_stable_a, debug_valid_i, debug_ready_o, debug_page_i)
  `YR_ASSERT_KNOWN(valid_known_a, {count_valid_i, debug_valid_i, init_valid_i})
  `YR_ASSERT_KNOWN(rsp_valid_known_a, {count_rsp_valid_o, debug_rsp_valid_o})

endmodule
