// Ring front end proof

module yr_ring_fe_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ring_idx_t [NUM_TENANTS-1:0] cq_mask_i,
    input ring_idx_t [NUM_TENANTS-1:0] host_pop_i,
    input logic cpl_retire_valid_i,
    input tenant_t cpl_retire_tenant_i,
    input logic [NUM_TENANTS-1:0] cpl_error_i,
    input logic [NUM_TENANTS-1:0] msi_error_i,

    input logic enable_i,
    input addr_t table_base_i,
    input logic [ SLOT_W:0] table_slots_i,
    input logic [NUM_TENANTS-1:0] ring_enable_i,
    input addr_t [NUM_TENANTS-1:0] sq_base_i,
    input ring_idx_t [NUM_TENANTS-1:0] sq_mask_i,
    input ring_idx_t [NUM_TENANTS-1:0] sq_tail_i,
    input addr_t [NUM_TENANTS-1:0] win_base_i,
    input logic [NUM_TENANTS-1:0][AXI_ADDR_W:0] win_size_i,
    input logic [NUM_TENANTS-1:0] clear_halt_i,
    input logic desc_req_ready_i,
    input logic desc_word_valid_i,
    input rd_word_t desc_word_i,
    input logic [NUM_SEQS-1:0] seq_live_i,
    input lock_e [NUM_SEQS-1:0] seq_lock_i,
    input logic [NUM_SEQS-1:0] seq_fault_i,
    input tenant_t [NUM_SEQS-1:0] seq_tenant_i,
    input logic lookup_ready_i,
    input logic lookup_rsp_valid_i,
    input seq_entry_t lookup_rsp_i,
    input logic upd_ready_i,
    input logic [NUM_TENANTS-1:0] has_job_i,
    input logic kvw_ready_i,
    input logic fork_ready_i,
    input logic tree_ready_i,
    input logic done_ready_i,
    input logic slot_release_valid_i,
    input slot_t slot_release_i
);
  localparam int unsigned InFlightW = RING_IDX_W + 2;

  ring_idx_t [NUM_TENANTS-1:0] sq_head;
  logic [NUM_TENANTS-1:0][3:0] ring_status;
  fault_count_t fault_count;
  logic desc_req_valid;
  rd_req_t desc_req;
  logic desc_word_ready;
  logic lookup_valid;
  seq_t lookup_seq;
  logic upd_valid;
  seq_upd_t upd;
  logic [NUM_TENANTS-1:0] tree_pending;
  logic kvw_valid;
  dispatch_t kvw;
  logic fork_valid;
  dispatch_t fork_cmd;
  logic tree_valid;
  dispatch_t tree;
  logic done_valid;
  done_t done;
  logic busy;
  ring_idx_t [NUM_TENANTS-1:0] cq_head_i;
  ring_idx_t [NUM_TENANTS-1:0] cq_tail_i;

  yr_ring_fe u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .table_base_i(table_base_i),
      .table_slots_i(table_slots_i),
      .ring_enable_i(ring_enable_i),
      .sq_base_i(sq_base_i),
      .sq_mask_i(sq_mask_i),
      .sq_tail_i(sq_tail_i),
      .cq_mask_i(cq_mask_i),
      .cq_head_i(cq_head_i),
      .win_base_i(win_base_i),
      .win_size_i(win_size_i),
      .clear_halt_i(clear_halt_i),
      .sq_head_o(sq_head),
      .ring_status_o(ring_status),
      .fault_count_o(fault_count),
      .cq_tail_i(cq_tail_i),
      .cpl_retire_valid_i(cpl_retire_valid_i),
      .cpl_retire_tenant_i(cpl_retire_tenant_i),
      .cpl_error_i(cpl_error_i),
      .msi_error_i(msi_error_i),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_o(desc_req),
      .desc_req_ready_i(desc_req_ready_i),
      .desc_word_valid_i(desc_word_valid_i),
      .desc_word_i(desc_word_i),
      .desc_word_ready_o(desc_word_ready),
      .seq_live_i(seq_live_i),
      .seq_lock_i(seq_lock_i),
      .seq_fault_i(seq_fault_i),
      .seq_tenant_i(seq_tenant_i),
      .lookup_valid_o(lookup_valid),
      .lookup_seq_o(lookup_seq),
      .lookup_ready_i(lookup_ready_i),
      .lookup_rsp_valid_i(lookup_rsp_valid_i),
      .lookup_rsp_i(lookup_rsp_i),
      .upd_valid_o(upd_valid),
      .upd_o(upd),
      .upd_ready_i(upd_ready_i),
      .has_job_i(has_job_i),
      .tree_pending_o(tree_pending),
      .kvw_valid_o(kvw_valid),
      .kvw_o(kvw),
      .kvw_ready_i(kvw_ready_i),
      .fork_valid_o(fork_valid),
      .fork_o(fork_cmd),
      .fork_ready_i(fork_ready_i),
      .tree_valid_o(tree_valid),
      .tree_o(tree),
      .tree_ready_i(tree_ready_i),
      .done_valid_o(done_valid),
      .done_o(done),
      .done_ready_i(done_ready_i),
      .slot_release_valid_i(slot_release_valid_i),
      .slot_release_i(slot_release_i),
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

  // Model the completion ring: the tail moves on each retire, the host moves the head up to it
  ring_idx_t [NUM_TENANTS-1:0] mask_q;
  ring_idx_t [NUM_TENANTS-1:0] head_q;
  ring_idx_t [NUM_TENANTS-1:0] tail_q;
  logic [InFlightW-1:0] in_flight_q[NUM_TENANTS];
  ring_idx_t used[NUM_TENANTS];

  assign cq_head_i = head_q;
  assign cq_tail_i = tail_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      used[t] = (tail_q[t] - head_q[t]) & mask_q[t];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= cq_mask_i;
      head_q <= '0;
      tail_q <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        in_flight_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic up;
        logic down;
        up = u_dut.consume && u_dut.tenant_q == tenant_t'(t);
        down = cpl_retire_valid_i && cpl_retire_tenant_i == tenant_t'(t);
        in_flight_q[t] <= in_flight_q[t] + InFlightW'(up) - InFlightW'(down);
        tail_q[t] <= (tail_q[t] + ring_idx_t'(down)) & mask_q[t];
        head_q[t] <= (head_q[t] + host_pop_i[t]) & mask_q[t];
      end
    end
  end

  // Constrain the ring sizes, the retires and the host
  always_comb begin
    if (rst_ni) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assume (cq_mask_i[t] == mask_q[t]);
        assume (host_pop_i[t] <= used[t]);
      end
      if (cpl_retire_valid_i) begin
        assume (in_flight_q[cpl_retire_tenant_i] != '0);
      end
      assume ((cpl_error_i & (cpl_error_i - 1'b1)) == '0);
      assume ((msi_error_i & (msi_error_i - 1'b1)) == '0);
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assume (((cq_mask_i[t] + 1'b1) & cq_mask_i[t]) == '0);
      end
    end
  end

  // Check the room of every completion ring
  logic reserved;

  // Count the states from READ to DECIDE, in which the picked command is not yet consumed
  assign reserved = (4'(u_dut.state_q) >= 4'd1) && (4'(u_dut.state_q) <= 4'd6);

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assert (((mask_q[t] + 1'b1) & mask_q[t]) == '0 && u_dut.cq_mask_i[t] == mask_q[t]);
        assert (InFlightW'(u_dut.pending[t]) == in_flight_q[t]);
        assert (InFlightW'(used[t]) + in_flight_q[t] <= InFlightW'(mask_q[t]));
        if (reserved && u_dut.tenant_q == tenant_t'(t)) begin
          assert (InFlightW'(used[t]) + in_flight_q[t] < InFlightW'(mask_q[t]));
        end
        if (!busy) begin
          assert (in_flight_q[t] == '0);
        end
      end

      // Read, consume and lock only for a head that the fetch unit still holds, so that a
      // flushed command is fetched again and never lost or run twice
      read_held : assert (!u_dut.buffer_read || u_dut.head_valid[u_dut.tenant_q]);
      consume_held : assert (!u_dut.consume || u_dut.head_valid[u_dut.tenant_q]);
      if (!u_dut.head_valid[u_dut.tenant_q] && u_dut.state_q != 4'd7) begin
        nothing_offered : assert (!kvw_valid && !fork_valid && !tree_valid && !upd_valid);
      end
    end
  end

endmodule
