// Completion writer proof

module yr_cpl_fv
  import yr_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_SOURCES-1:0] done_valid_i,
    input done_t [NUM_SOURCES-1:0] done_i,

    input ring_idx_t [NUM_TENANTS-1:0] cq_mask_i,
    input addr_t     [NUM_TENANTS-1:0] msi_addr_i,

    input logic    wr_req_ready_i,
    input logic    wr_beat_ready_i,
    input logic    wr_rsp_valid_i,
    input wr_rsp_t wr_rsp_i,

    input logic choose_i
);
  localparam int unsigned SlotW = 3;
  localparam int unsigned OrdinalW = RING_IDX_W + 1;
  localparam int unsigned MsiFlag = WR_COOKIE_W - 1;

  logic [NUM_SOURCES-1:0] done_ready;
  ring_idx_t [NUM_TENANTS-1:0] cq_tail;
  logic retire_valid;
  tenant_t retire_tenant;
  logic [NUM_TENANTS-1:0] cpl_error;
  logic [NUM_TENANTS-1:0] msi_error;
  logic written;
  logic written_error;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic busy;

  yr_cpl #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .done_valid_i(done_valid_i),
      .done_i(done_i),
      .done_ready_o(done_ready),
      .cq_base_i('0),
      .cq_mask_i(cq_mask_i),
      .msi_addr_i(msi_addr_i),
      .msi_data_i('0),
      .cq_tail_o(cq_tail),
      .retire_valid_o(retire_valid),
      .retire_tenant_o(retire_tenant),
      .cpl_error_o(cpl_error),
      .msi_error_o(msi_error),
      .written_o(written),
      .written_error_o(written_error),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o(wr_req),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_o(wr_beat),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i(wr_rsp_i),
      .busy_o(busy)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Give the unit one cycle to take the ring sizes, since a size change restarts a ring
  logic settled_q;

  always_ff @(posedge clk_i) begin
    settled_q <= rst_ni;
  end

  // Count each tenant's allocated and published entries
  logic [OrdinalW-1:0] allocated_q[NUM_TENANTS];
  logic [OrdinalW-1:0] published_q[NUM_TENANTS];
  logic [NUM_SOURCES-1:0] done_wait_q;
  done_t [NUM_SOURCES-1:0] done_last_q;
  ring_idx_t [NUM_TENANTS-1:0] mask_q;
  logic take;
  done_t taken;

  assign take = done_ready != '0;

  always_comb begin
    taken = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (done_ready[s]) taken = done_i[s];
    end
  end

  // Follow the writes in flight: entry slots whose beat is out, and MSIs
  logic [7:0] slot_sent_q;
  logic [7:0] slot_acked_q;
  logic [3:0] msi_sent_q;
  logic beat_done;
  logic req_is_msi;

  assign beat_done = wr_beat_valid && wr_beat_ready_i;
  assign req_is_msi = wr_req.cookie[MsiFlag];

  // Choose one entry freely and follow it
  logic chosen_q;
  tenant_t chosen_tenant_q;
  logic [SlotW-1:0] chosen_slot_q;
  logic [OrdinalW-1:0] chosen_ordinal_q;
  logic chosen_acked_q;
  logic chosen_retired_q;
  logic chosen_live;
  logic choose;

  assign choose = take && choose_i && !chosen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        allocated_q[t] <= '0;
        published_q[t] <= '0;
      end
      done_wait_q <= '0;
      slot_sent_q <= '0;
      slot_acked_q <= '0;
      msi_sent_q <= '0;
      chosen_q <= 1'b0;
      chosen_acked_q <= 1'b0;
      chosen_retired_q <= 1'b0;
      mask_q <= cq_mask_i;
    end else begin
      done_wait_q <= done_valid_i & ~done_ready;
      done_last_q <= done_i;
      if (take) begin
        allocated_q[taken.tenant] <= allocated_q[taken.tenant] + 1'b1;
        slot_acked_q[u_dut.issue_ptr_q] <= 1'b0;
      end
      if (retire_valid) begin
        published_q[retire_tenant] <= published_q[retire_tenant] + 1'b1;
      end
      if (beat_done && !req_is_msi) begin
        slot_sent_q[wr_req.cookie[SlotW-1:0]] <= 1'b1;
      end
      msi_sent_q <= msi_sent_q + 4'(beat_done && req_is_msi) -
                    4'(wr_rsp_valid_i && wr_rsp_i.cookie[MsiFlag]);
      if (wr_rsp_valid_i && !wr_rsp_i.cookie[MsiFlag]) begin
        slot_sent_q[wr_rsp_i.cookie[SlotW-1:0]] <= 1'b0;
        slot_acked_q[wr_rsp_i.cookie[SlotW-1:0]] <= 1'b1;
      end

      if (chosen_live && retire_valid && retire_tenant == chosen_tenant_q
          && published_q[chosen_tenant_q] == chosen_ordinal_q) begin
        chosen_retired_q <= 1'b1;
      end
      if (choose) begin
        chosen_q <= 1'b1;
        chosen_tenant_q <= taken.tenant;
        chosen_slot_q <= u_dut.issue_ptr_q;
        chosen_ordinal_q <= allocated_q[taken.tenant];
        chosen_acked_q <= 1'b0;
      end else if (chosen_q && wr_rsp_valid_i && !wr_rsp_i.cookie[MsiFlag]
                   && wr_rsp_i.cookie[SlotW-1:0] == chosen_slot_q) begin
        chosen_acked_q <= 1'b1;
      end
    end
  end

  // Constrain the sources, the ring sizes and the write port
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (done_wait_q[s]) begin
          assume (done_valid_i[s] && done_i[s] == done_last_q[s]);
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assume (cq_mask_i[t] == mask_q[t]);
      end
      if (!settled_q) begin
        assume (done_valid_i == '0);
      end
      if (wr_rsp_valid_i) begin
        if (wr_rsp_i.cookie[MsiFlag]) begin
          assume (msi_sent_q != '0);
        end else begin
          assume (wr_rsp_i.cookie[MsiFlag-1:SlotW] == '0 && slot_sent_q[wr_rsp_i.cookie[SlotW-1:0]]);
        end
      end
    end
    if (!rst_ni || init_q) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assume (cq_mask_i[t] != '0 && ((cq_mask_i[t] + 1'b1) & cq_mask_i[t]) == '0);
      end
    end
  end

  // Check ring positions, the phase flag and the order of publication
  logic [OrdinalW-1:0] size[NUM_TENANTS];
  cpl_t chosen_entry;

  ring_idx_t chosen_position;
  addr_t chosen_addr;

  assign chosen_position = ring_idx_t'(chosen_ordinal_q) & mask_q[chosen_tenant_q];
  assign chosen_addr = {addr_t'(chosen_position) << 4} & ~addr_t'(31);
  assign chosen_live = chosen_q && !chosen_retired_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      size[t] = OrdinalW'(mask_q[t]) + 1'b1;
    end
    chosen_entry = u_dut.beat_q.data[127:0];
  end

  // Relate the counts to the unit's slots, which retire in issue order
  logic [3:0] occupancy;
  logic [3:0] tenant_slots[NUM_TENANTS];
  logic [3:0] ahead_of_chosen;

  always_comb begin
    occupancy = '0;
    ahead_of_chosen = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_slots[t] = '0;
    end
    for (int i = 0; i < 8; i++) begin
      occupancy = occupancy + 4'(u_dut.slot_busy_q[i]);
      if (u_dut.slot_busy_q[i]) begin
        tenant_slots[u_dut.slots_q[i].tenant] = tenant_slots[u_dut.slots_q[i].tenant] + 1'b1;
        if (u_dut.slots_q[i].tenant == chosen_tenant_q
            && 3'(i - u_dut.retire_ptr_q) < 3'(chosen_slot_q - u_dut.retire_ptr_q)) begin
          ahead_of_chosen = ahead_of_chosen + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && settled_q) begin
      slots_in_order : assert (u_dut.issue_ptr_q == 3'(u_dut.retire_ptr_q + occupancy)
                               && occupancy <= 4'd8);
      for (int i = 0; i < 8; i++) begin
        assert (u_dut.slot_busy_q[i] == (4'(3'(i - u_dut.retire_ptr_q)) < occupancy));
        if (u_dut.slot_busy_q[i]) begin
          assert (u_dut.slots_q[i].acked == slot_acked_q[i]);
          assert (!(slot_sent_q[i] && slot_acked_q[i]));
        end else begin
          assert (!slot_sent_q[i]);
        end
      end
      if (u_dut.out_state_q != 2'd0 && !req_is_msi) begin
        write_pending : assert (wr_req.cookie[MsiFlag-1:SlotW] == '0
                                && u_dut.slot_busy_q[wr_req.cookie[SlotW-1:0]]
                                && !slot_sent_q[wr_req.cookie[SlotW-1:0]]
                                && !slot_acked_q[wr_req.cookie[SlotW-1:0]]);
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assert (tenant_slots[t] == 4'(allocated_q[t] - published_q[t]));
      end
      if (chosen_live) begin
        chosen_in_flight : assert (u_dut.slot_busy_q[chosen_slot_q]
                                   && u_dut.slots_q[chosen_slot_q].tenant == chosen_tenant_q
                                   && u_dut.slots_q[chosen_slot_q].acked == chosen_acked_q
                                   && OrdinalW'(chosen_ordinal_q - published_q[chosen_tenant_q])
                                      == OrdinalW'(ahead_of_chosen));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && settled_q) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assert (mask_q[t] != '0 && ((mask_q[t] + 1'b1) & mask_q[t]) == '0
                && u_dut.mask_q[t] == mask_q[t]);
        assert (u_dut.alloc_tail_q[t] == (ring_idx_t'(allocated_q[t]) & mask_q[t]));
        assert (cq_tail[t] == (ring_idx_t'(published_q[t]) & mask_q[t]));
        assert (OrdinalW'(allocated_q[t] - published_q[t]) <= OrdinalW'(8));
        assert (u_dut.alloc_phase_q[t] == ((allocated_q[t] & size[t]) != '0));
      end
      // The unit is idle only with no entry in flight and no MSI queued, staged or unanswered
      msi_in_flight : assert (u_dut.msi_open_q
                              == 4'(msi_sent_q + 4'((wr_req_valid || wr_beat_valid) && req_is_msi)));
      if (!busy) begin
        idle_empty : assert (occupancy == '0 && slot_sent_q == '0 && msi_sent_q == '0
                             && !u_dut.msi_valid && !wr_req_valid && !wr_beat_valid);
      end
      if (chosen_live && retire_valid && retire_tenant == chosen_tenant_q
          && published_q[chosen_tenant_q] == chosen_ordinal_q) begin
        published_after_write : assert (chosen_acked_q);
      end
      if (chosen_live && wr_req_valid && !req_is_msi
          && wr_req.cookie[SlotW-1:0] == chosen_slot_q) begin
        entry_at_position : assert (wr_req.addr == chosen_addr
                                    && wr_beat.strb == (chosen_position[0] ? {16'hffff, 16'h0}
                                                                            : {16'h0, 16'hffff}));
        entry_phase : assert (chosen_entry.flags[CPL_FLAG_PHASE]
                              == ((chosen_ordinal_q & size[chosen_tenant_q]) == '0));
      end
    end
  end

endmodule
