// Submission-ring descriptor fetch

`include "yr_assert.svh"

module yr_ring_fetch
  import yr_pkg::*;
#(
    parameter int unsigned BUF_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring settings
    input logic                        enable_i,
    input logic      [NUM_TENANTS-1:0] ring_enable_i,
    input addr_t     [NUM_TENANTS-1:0] sq_base_i,
    input ring_idx_t [NUM_TENANTS-1:0] sq_mask_i,
    input ring_idx_t [NUM_TENANTS-1:0] sq_tail_i,
    input logic      [NUM_TENANTS-1:0] halted_i,

    // Halt request on a failed fetch
    output logic    fetch_error_o,
    output tenant_t fetch_error_tenant_o,

    // Descriptor reads
    output logic     req_valid_o,
    output rd_req_t  req_o,
    input  logic     req_ready_i,
    input  logic     word_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A descriptor is one word, so its beat count and last flag add nothing
    input  rd_word_t word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     word_ready_o,

    // Head descriptor of each ring
    output ring_idx_t [NUM_TENANTS-1:0] head_o,
    output logic      [NUM_TENANTS-1:0] head_valid_o,
    output logic      [NUM_TENANTS-1:0] head_is_tree_o,
    input  logic                        read_i,
    input  tenant_t                     read_tenant_i,
    output desc_t                       desc_o,
    input  logic                        consume_i,
    input  tenant_t                     consume_tenant_i,

    // Reads outstanding or descriptors held
    output logic busy_o
);

  localparam int unsigned BUF_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_WORDS = NUM_TENANTS * BUF_DEPTH;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_WORDS);
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned PENDING_DEPTH = 16;
  // A ring steps its epoch only at a flush that drops a read issued since its last step, so an
  // outstanding read is at most PENDING_DEPTH steps old. One bit more than that keeps an old read
  // from matching again after several flushes.
  localparam int unsigned EPOCH_W = $clog2(PENDING_DEPTH) + 1;

  typedef struct packed {
    tenant_t            tenant;
    logic [BUF_W-1:0]   slot;
    logic [EPOCH_W-1:0] epoch;
  } pending_t;

  ring_idx_t [NUM_TENANTS-1:0] head_q;
  ring_idx_t [NUM_TENANTS-1:0] fetch_q;
  ring_idx_t [NUM_TENANTS-1:0] mask_q;
  logic [NUM_TENANTS-1:0][BUF_DEPTH-1:0] valid_q;
  logic [NUM_TENANTS-1:0][BUF_DEPTH-1:0] tree_q;
  logic [NUM_TENANTS-1:0][EPOCH_W-1:0] epoch_q;
  logic [NUM_TENANTS-1:0] active;
  logic [NUM_TENANTS-1:0] flush;
  logic [NUM_TENANTS-1:0] drop;
  logic [NUM_TENANTS-1:0] want;

  // Decide which rings may fetch
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      active[t] = enable_i && ring_enable_i[t] && !halted_i[t] && (sq_mask_i[t] != '0);
      flush[t] = !enable_i || !ring_enable_i[t] || halted_i[t] || (sq_mask_i[t] != mask_q[t]);
      drop[t] = flush[t] && (fetch_q[t] != head_q[t]);
      want[t] = active[t] && !flush[t] && (fetch_q[t] != (sq_tail_i[t] & sq_mask_i[t])) &&
                (((fetch_q[t] - head_q[t]) & sq_mask_i[t]) < ring_idx_t'(BUF_DEPTH));
    end
  end

  // Pick a ring to fetch from
  tenant_t grant_tenant;
  logic issue;
  logic pending_ready;
  logic req_valid_q;
  rd_req_t req_q;

  yr_arb_rr #(
      .N(NUM_TENANTS)
  ) u_fetch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want),
      .accept_i (issue),
      .gnt_o    (),
      .gnt_idx_o(grant_tenant)
  );

  assign issue = (|want) && (!req_valid_q || req_ready_i) && pending_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  // Form each ring's next descriptor address beside the grant, which then only selects one
  addr_t [NUM_TENANTS-1:0] next_addr;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      next_addr[t] = sq_base_i[t] + (addr_t'(fetch_q[t]) << 6);
    end
  end

  // Read one descriptor of two beats
  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q.addr <= next_addr[grant_tenant];
      req_q.beats_m1 <= BEATS_W'(DESC_BYTES / BEAT_BYTES - 1);
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // Remember where each read lands
  pending_t pending_in;
  pending_t pending_out;
  logic pending_valid;

  assign pending_in = '{
          tenant: grant_tenant,
          slot: fetch_q[grant_tenant][BUF_W-1:0],
          epoch: epoch_q[grant_tenant]
      };

  yr_fifo #(
      .T    (pending_t),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(issue),
      .push_i      (pending_in),
      .push_ready_o(pending_ready),
      .pop_valid_o (pending_valid),
      .pop_o       (pending_out),
      .pop_ready_i (word_valid_i),
      .count_o     ()
  );

  logic word_current;
  logic word_store;
  logic [7:0] word_opcode;

  assign word_ready_o = 1'b1;
  assign word_opcode = word_i.data[7:0];
  assign word_current = word_valid_i && (pending_out.epoch == epoch_q[pending_out.tenant]);
  assign word_store = word_current && !word_i.err;
  assign fetch_error_o = word_current && word_i.err;
  assign fetch_error_tenant_o = pending_out.tenant;

  // Set a stored word's valid bit one cycle after its write, because the decode of its ring and
  // slot behind the epoch compare missed the clock. A flush of its ring in either cycle drops it.
  logic store_q;
  tenant_t store_tenant_q;
  logic [BUF_W-1:0] store_slot_q;
  logic store_tree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= 1'b0;
    end else begin
      store_q <= word_store && !flush[pending_out.tenant];
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_store) begin
      store_tenant_q <= pending_out.tenant;
      store_slot_q   <= pending_out.slot;
      store_tree_q   <= (word_opcode == OP_TREE);
    end
  end

  // Descriptor buffer, four entries per ring
  // The read data is registered, because the front end's checks missed the clock when they
  // started at the macro's output.
  yr_ram_1r1w #(
      .WIDTH  (DESC_W),
      .DEPTH  (BUF_WORDS),
      .LATENCY(2)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(word_store),
      .waddr_i(BUF_ADDR_W'({pending_out.tenant, pending_out.slot})),
      .wdata_i(word_i.data[DESC_W-1:0]),
      .read_i (read_i),
      .raddr_i(BUF_ADDR_W'({read_tenant_i, head_q[read_tenant_i][BUF_W-1:0]})),
      .rdata_o(desc_o)
  );

  // Track fetch and head pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      fetch_q <= '0;
      mask_q  <= '0;
      valid_q <= '0;
      tree_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        mask_q[t] <= sq_mask_i[t];

        // Disown the reads in flight of a flushed ring
        if (drop[t]) begin
          epoch_q[t] <= epoch_q[t] + EPOCH_W'(1);
        end

        // Restart the ring at entry 0 when its size changes
        if (sq_mask_i[t] != mask_q[t]) begin
          head_q[t]  <= '0;
          fetch_q[t] <= '0;
          valid_q[t] <= '0;
        end else if (drop[t]) begin
          fetch_q[t] <= head_q[t];
          valid_q[t] <= '0;
        end else begin
          if (issue && grant_tenant == tenant_t'(t)) begin
            fetch_q[t] <= (fetch_q[t] + ring_idx_t'(1)) & sq_mask_i[t];
          end
          if (store_q && store_tenant_q == tenant_t'(t)) begin
            valid_q[t][store_slot_q] <= 1'b1;
            tree_q[t][store_slot_q]  <= store_tree_q;
          end
          if (consume_i && consume_tenant_i == tenant_t'(t)) begin
            valid_q[t][head_q[t][BUF_W-1:0]] <= 1'b0;
            head_q[t] <= (head_q[t] + ring_idx_t'(1)) & sq_mask_i[t];
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head_o[t] = head_q[t];
      head_valid_o[t] = valid_q[t][head_q[t][BUF_W-1:0]] && !flush[t];
      head_is_tree_o[t] = tree_q[t][head_q[t][BUF_W-1:0]];
    end
  end

  assign busy_o = pending_valid || store_q || (valid_q != '0);

  // Checks
  `YR_ASSERT_STABLE(a_req_stable, req_valid_o, req_ready_i, req_o)
  `YR_ASSERT(a_word_expected, word_valid_i |-> pending_valid)
  `YR_ASSERT(a_consume_valid, consume_i |-> head_valid_o[consume_tenant_i])
  `YR_ASSERT(a_read_valid, read_i |-> head_valid_o[read_tenant_i])

`ifndef SYNTHESIS
  // A stored word fills an empty slot between the head and the fetch pointer
  logic [BUF_W-1:0] store_ahead;
  ring_idx_t store_span;
  logic store_in_window;

  assign store_ahead = store_slot_q - head_q[store_tenant_q][BUF_W-1:0];
  assign store_span = (fetch_q[store_tenant_q] - head_q[store_tenant_q]) & mask_q[store_tenant_q];
  assign store_in_window = (ring_idx_t'(store_ahead) < store_span) &&
                           !valid_q[store_tenant_q][store_slot_q];

  `YR_ASSERT(a_store_in_window, (store_q && !flush[store_tenant_q]) |-> store_in_window)
`endif

endmodule
