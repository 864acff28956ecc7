// A full completion ring holds its tenant's commands

module yr_ring_fe_cover
  import yr_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [NUM_TENANTS-1:0]  waiting_i,
    input logic [NUM_TENANTS-1:0]  room_i,
    input ring_idx_t [NUM_TENANTS-1:0] cq_mask_i
);

  logic [NUM_TENANTS-1:0] held;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      held[t] = waiting_i[t] && !room_i[t] && cq_mask_i[t] != '0;
    end
  end

  c_completion_ring_full: cover property (@(posedge clk_i) disable iff (!rst_ni) held != '0);

endmodule

bind yr_ring_fe yr_ring_fe_cover u_ring_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .waiting_i(head_valid & ring_enable_i),
    .room_i   (cq_room),
    .cq_mask_i(cq_mask_i)
);
