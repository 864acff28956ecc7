// Scheduler request port

`include "yr_assert.svh"

module yr_sched_port #(
    parameter type T = logic,
    parameter int unsigned N = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests, one per job
    input logic [N-1:0] req_i,
    input T     [N-1:0] payload_i,

    // Shared handshake
    output logic         valid_o,
    output T             payload_o,
    input  logic         ready_i,
    output logic [N-1:0] accept_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_index;
  logic load;
  logic [N-1:0] owner_q;

  // Take a new request only while the port is empty, so that a request is never loaded twice
  assign load = !valid_o && (req_i != '0);

  yr_arb_rr #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .accept_i (load),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      owner_q <= '0;
    end else if (load) begin
      valid_o <= 1'b1;
      owner_q <= grant;
    end else if (ready_i) begin
      valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      payload_o <= payload_i[grant_index];
    end
  end

  assign accept_o = (valid_o && ready_i) ? owner_q : '0;

  // Checks
  `YR_ASSERT_STABLE(a_port_stable, valid_o, ready_i, payload_o)
  `YR_ASSERT(a_owner_requests, valid_o |-> ((owner_q & req_i) == owner_q))
  `YR_ASSERT(a_owner_onehot, valid_o |-> $onehot(owner_q))

endmodule
