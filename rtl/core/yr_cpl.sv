// Completion and MSI writer

`include "yr_assert.svh"

module yr_cpl
  import yr_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Command outcomes
    input  logic  [NUM_SOURCES-1:0] done_valid_i,
    input  done_t [NUM_SOURCES-1:0] done_i,
    output logic  [NUM_SOURCES-1:0] done_ready_o,

    // Ring settings
    input addr_t     [NUM_TENANTS-1:0]       cq_base_i,
    input ring_idx_t [NUM_TENANTS-1:0]       cq_mask_i,
    input addr_t     [NUM_TENANTS-1:0]       msi_addr_i,
    input logic      [NUM_TENANTS-1:0][31:0] msi_data_i,

    // Ring state
    output ring_idx_t [NUM_TENANTS-1:0] cq_tail_o,
    output logic                        retire_valid_o,
    output tenant_t                     retire_tenant_o,
    output logic      [NUM_TENANTS-1:0] cpl_error_o,
    output logic      [NUM_TENANTS-1:0] msi_error_o,
    output logic                        written_o,
    output logic                        written_error_o,

    // Write port client
    output logic     wr_req_valid_o,
    output wr_req_t  wr_req_o,
    input  logic     wr_req_ready_i,
    output logic     wr_beat_valid_o,
    output wr_beat_t wr_beat_o,
    input  logic     wr_beat_ready_i,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i,

    // Entries or MSIs not yet written
    output logic busy_o
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned INFLIGHT_W = $clog2(SLOTS);
  localparam int unsigned MSI_FLAG = WR_COOKIE_W - 1;
  localparam int unsigned MSI_OPEN_W = INFLIGHT_W + 1;

  typedef struct packed {
    tenant_t tenant;
    logic    error_status;
    logic    acked;
    logic    failed;
  } cpl_slot_t;

  // Source arbitration
  logic [NUM_SOURCES-1:0] source_grant;
  logic [$clog2(NUM_SOURCES)-1:0] source_index;
  logic source_any;
  done_t done_pick;
  logic accept_done;

  yr_arb_rr #(
      .N(NUM_SOURCES)
  ) u_source_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_valid_i),
      .accept_i (accept_done),
      .gnt_o    (source_grant),
      .gnt_idx_o(source_index)
  );

  assign source_any = |done_valid_i;
  assign done_pick  = done_i[source_index];

  // In-flight entries, retired in issue order
  cpl_slot_t [SLOTS-1:0] slots_q;
  logic [SLOTS-1:0] slot_busy_q;
  logic [INFLIGHT_W-1:0] issue_ptr_q;
  logic [INFLIGHT_W-1:0] retire_ptr_q;

  ring_idx_t [NUM_TENANTS-1:0] alloc_tail_q;
  logic [NUM_TENANTS-1:0] alloc_phase_q;
  ring_idx_t [NUM_TENANTS-1:0] pub_tail_q;
  ring_idx_t [NUM_TENANTS-1:0] mask_q;

  // MSI queue
  logic msi_push;
  tenant_t msi_push_tenant;
  logic msi_valid;
  tenant_t msi_tenant;
  logic msi_pop;

  yr_fifo #(
      .T    (tenant_t),
      .DEPTH(SLOTS)
  ) u_msi_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(msi_push),
      .push_i      (msi_push_tenant),
      .push_ready_o(),
      .pop_valid_o (msi_valid),
      .pop_o       (msi_tenant),
      .pop_ready_i (msi_pop),
      .count_o     ()
  );

  // Output staging of one single-beat write
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_REQ,
    OUT_BEAT
  } out_state_e;

  out_state_e out_state_q;
  wr_req_t req_q;
  wr_beat_t beat_q;

  logic out_free;
  logic take_entry;
  logic take_msi;
  /* verilator lint_off UNUSEDSIGNAL */
  // Low address bits only choose strobes
  addr_t entry_addr;
  addr_t msi_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  cpl_t entry;
  tenant_t new_tenant;

  assign out_free = (out_state_q == OUT_IDLE);
  assign new_tenant = done_pick.tenant;

  // Prefer MSIs so completed entries signal promptly
  assign take_msi = out_free && msi_valid;
  assign take_entry = out_free && !msi_valid && source_any && !slot_busy_q[issue_ptr_q];
  assign accept_done = take_entry;
  assign msi_pop = take_msi;

  always_comb begin
    done_ready_o = '0;
    if (take_entry) begin
      done_ready_o = source_grant;
    end
  end

  // Build the completion entry
  always_comb begin
    entry = '0;
    entry.index = 16'(done_pick.index);
    entry.status = done_pick.status;
    entry.opcode = done_pick.opcode;
    entry.seq = done_pick.seq;
    entry.length = done_pick.length;
    entry.flags[CPL_FLAG_PHASE] = ~alloc_phase_q[new_tenant];
    entry_addr = cq_base_i[new_tenant] + (addr_t'(alloc_tail_q[new_tenant]) << 4);
    msi_addr = msi_addr_i[msi_tenant];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_IDLE;
    end else begin
      unique case (out_state_q)
        OUT_IDLE: if (take_entry || take_msi) out_state_q <= OUT_REQ;
        OUT_REQ:  if (wr_req_ready_i) out_state_q <= OUT_BEAT;
        OUT_BEAT: if (wr_beat_ready_i) out_state_q <= OUT_IDLE;
        default:  out_state_q <= OUT_IDLE;
      endcase
    end
  end

  // Align each write down to its beat and strobe only its bytes
  always_ff @(posedge clk_i) begin
    if (take_entry) begin
      req_q.addr <= {entry_addr[AXI_ADDR_W-1:5], 5'b0};
      req_q.beats_m1 <= '0;
      req_q.cookie <= WR_COOKIE_W'(issue_ptr_q);
      beat_q.data <= {2{entry}};
      beat_q.strb <= entry_addr[4] ? {16'hffff, 16'h0000} : {16'h0000, 16'hffff};
      beat_q.last <= 1'b1;
    end else if (take_msi) begin
      req_q.addr <= {msi_addr[AXI_ADDR_W-1:5], 5'b0};
      req_q.beats_m1 <= '0;
      req_q.cookie <= WR_COOKIE_W'(1) << MSI_FLAG | WR_COOKIE_W'(msi_tenant);
      beat_q.data <= {8{msi_data_i[msi_tenant]}};
      beat_q.strb <= AXI_STRB_W'(4'hf) << {msi_addr[4:2], 2'b00};
      beat_q.last <= 1'b1;
    end
  end

  assign wr_req_valid_o = (out_state_q == OUT_REQ);
  assign wr_req_o = req_q;
  assign wr_beat_valid_o = (out_state_q == OUT_BEAT);
  assign wr_beat_o = beat_q;

  // Responses
  logic rsp_is_msi;
  logic [INFLIGHT_W-1:0] rsp_slot;
  tenant_t rsp_tenant;
  logic retire_now;
  cpl_slot_t retire_slot;

  assign rsp_is_msi = wr_rsp_i.cookie[MSI_FLAG];
  assign rsp_slot = wr_rsp_i.cookie[INFLIGHT_W-1:0];
  assign rsp_tenant = wr_rsp_i.cookie[TENANT_W-1:0];
  assign retire_slot = slots_q[retire_ptr_q];
  assign retire_now = slot_busy_q[retire_ptr_q] && retire_slot.acked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
      slot_busy_q <= '0;
      issue_ptr_q <= '0;
      retire_ptr_q <= '0;
      alloc_tail_q <= '0;
      alloc_phase_q <= '0;
      pub_tail_q <= '0;
      mask_q <= '0;
      cpl_error_o <= '0;
      msi_error_o <= '0;
    end else begin
      cpl_error_o <= '0;
      msi_error_o <= '0;

      // Allocate the ring entry
      if (take_entry) begin
        slot_busy_q[issue_ptr_q] <= 1'b1;
        slots_q[issue_ptr_q] <= '{
            tenant: new_tenant,
            error_status: (done_pick.status != ST_OK),
            acked: 1'b0,
            failed: 1'b0
        };
        issue_ptr_q <= issue_ptr_q + INFLIGHT_W'(1);
        alloc_tail_q[new_tenant] <= (alloc_tail_q[new_tenant] + ring_idx_t'(1)) & cq_mask_i[new_tenant];
        if (alloc_tail_q[new_tenant] == cq_mask_i[new_tenant]) begin
          alloc_phase_q[new_tenant] <= ~alloc_phase_q[new_tenant];
        end
      end

      // Record write responses
      if (wr_rsp_valid_i && !rsp_is_msi) begin
        slots_q[rsp_slot].acked  <= 1'b1;
        slots_q[rsp_slot].failed <= wr_rsp_i.err;
      end
      if (wr_rsp_valid_i && rsp_is_msi && wr_rsp_i.err) begin
        msi_error_o[rsp_tenant] <= 1'b1;
      end

      // Publish the tail in issue order
      if (retire_now) begin
        slot_busy_q[retire_ptr_q] <= 1'b0;
        retire_ptr_q <= retire_ptr_q + INFLIGHT_W'(1);
        pub_tail_q[retire_slot.tenant] <=
          (pub_tail_q[retire_slot.tenant] + ring_idx_t'(1)) & cq_mask_i[retire_slot.tenant];
        if (retire_slot.failed) begin
          cpl_error_o[retire_slot.tenant] <= 1'b1;
        end
      end

      // Restart a ring at entry 0 when its size changes
      for (int t = 0; t < NUM_TENANTS; t++) begin
        mask_q[t] <= cq_mask_i[t];
        if (cq_mask_i[t] != mask_q[t]) begin
          alloc_tail_q[t] <= '0;
          alloc_phase_q[t] <= 1'b0;
          pub_tail_q[t] <= '0;
        end
      end
    end
  end

  // Signal MSIs and counters at retire
  assign msi_push = retire_now && !retire_slot.failed && (msi_addr_i[retire_slot.tenant] != '0);
  assign msi_push_tenant = retire_slot.tenant;
  assign retire_valid_o = retire_now;
  assign retire_tenant_o = retire_slot.tenant;
  assign written_o = retire_now && !retire_slot.failed;
  assign written_error_o = retire_now && !retire_slot.failed && retire_slot.error_status;
  assign cq_tail_o = pub_tail_q;

  // Count MSI writes from the output stage to their response
  logic [MSI_OPEN_W-1:0] msi_open_q;
  logic msi_acked;

  assign msi_acked = wr_rsp_valid_i && rsp_is_msi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msi_open_q <= '0;
    end else if (take_msi && !msi_acked) begin
      msi_open_q <= msi_open_q + MSI_OPEN_W'(1);
    end else if (msi_acked && !take_msi) begin
      msi_open_q <= msi_open_q - MSI_OPEN_W'(1);
    end
  end

  assign busy_o = (slot_busy_q != '0) || msi_valid || (out_state_q != OUT_IDLE) ||
                  (msi_open_q != '0);

  // Checks
  `YR_ASSERT_STABLE(a_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `YR_ASSERT_STABLE(a_beat_stable, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `YR_ASSERT(a_rsp_names_busy_slot, (wr_rsp_valid_i && !rsp_is_msi) |-> slot_busy_q[rsp_slot])
  `YR_ASSERT(a_rsp_once, (wr_rsp_valid_i && !rsp_is_msi) |-> !slots_q[rsp_slot].acked)
  `YR_ASSERT(a_entry_only_when_msi_empty, take_entry |-> !msi_valid)
  `YR_ASSERT(a_msi_ack_open, msi_acked |-> (msi_open_q != '0))
  `YR_ASSERT(a_msi_open_bounded, (take_msi && !msi_acked) |-> (msi_open_q != '1))

`ifndef SYNTHESIS
  // Count each ring's taken and published entries, and note the write responses per slot
  ring_idx_t [NUM_TENANTS-1:0] taken_q;
  ring_idx_t [NUM_TENANTS-1:0] published_q;
  logic [SLOTS-1:0] rsp_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      published_q <= '0;
      rsp_seen_q <= '0;
    end else begin
      if (take_entry) begin
        taken_q[new_tenant] <= taken_q[new_tenant] + 1'b1;
        rsp_seen_q[issue_ptr_q] <= 1'b0;
      end
      if (retire_now) begin
        published_q[retire_slot.tenant] <= published_q[retire_slot.tenant] + 1'b1;
      end
      if (wr_rsp_valid_i && !rsp_is_msi) begin
        rsp_seen_q[rsp_slot] <= 1'b1;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (cq_mask_i[t] != mask_q[t]) begin
          taken_q[t] <= '0;
          published_q[t] <= '0;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_ring_order
    `YR_ASSERT(a_entry_in_ring_order,
               (cq_mask_i[t] == mask_q[t]) |-> (alloc_tail_q[t] == (taken_q[t] & mask_q[t])))
    `YR_ASSERT(a_tail_in_ring_order,
               (cq_mask_i[t] == mask_q[t]) |-> (pub_tail_q[t] == (published_q[t] & mask_q[t])))
  end
  `YR_ASSERT(a_published_after_write, retire_now |-> rsp_seen_q[retire_ptr_q])
`endif

endmodule
