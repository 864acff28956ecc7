// KV write port sharing

`include "yr_assert.svh"

module yr_kv_write_share #(
    parameter type REQ_T = logic,
    parameter type RSP_T = logic,
    parameter int unsigned N = 2,
    parameter bit RESPONSE = 1'b1,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requesters
    input  logic [N-1:0] req_valid_i,
    input  REQ_T [N-1:0] req_i,
    output logic [N-1:0] req_ready_o,
    output logic [N-1:0] rsp_valid_o,
    output RSP_T         rsp_o,

    // Shared port
    output logic out_valid_o,
    output REQ_T out_o,
    input  logic out_ready_i,
    input  logic rsp_valid_i,
    input  RSP_T rsp_i,
    output logic rsp_ready_o
);

  logic run_q;
  logic [IdxW-1:0] grant_index;
  logic held_q;
  logic [IdxW-1:0] held_index_q;
  logic [IdxW-1:0] pick;
  logic owner_ready;
  logic accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Rotate between requesters
  yr_arb_rr #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid_i),
      .accept_i (accept),
      .gnt_o    (),
      .gnt_idx_o(grant_index)
  );

  // Keep an offered request on the port until it is taken
  assign pick = held_q ? held_index_q : grant_index;
  assign out_valid_o = run_q && (req_valid_i != '0) && owner_ready;

  always_comb begin
    out_o = '0;
    for (int i = 0; i < N; i++) begin
      if (pick == IdxW'(i)) out_o = req_i[i];
    end
  end
  assign accept = out_valid_o && out_ready_i;

  always_comb begin
    req_ready_o = '0;
    if (accept) req_ready_o[pick] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_index_q <= '0;
    end else begin
      held_q <= out_valid_o && !out_ready_i;
      if (!held_q) held_index_q <= grant_index;
    end
  end

  // Return each response to its requester
  if (RESPONSE) begin : g_response
    logic owner_valid;
    logic [IdxW-1:0] owner;

    yr_fifo #(
        .T    (logic [IdxW-1:0]),
        .DEPTH(DEPTH)
    ) u_owner (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(accept),
        .push_i      (pick),
        .push_ready_o(owner_ready),
        .pop_valid_o (owner_valid),
        .pop_o       (owner),
        .pop_ready_i (rsp_valid_i && rsp_ready_o),
        .count_o     ()
    );

    assign rsp_ready_o = run_q;
    assign rsp_o = rsp_i;

    always_comb begin
      rsp_valid_o = '0;
      if (rsp_valid_i) rsp_valid_o[owner] = 1'b1;
    end

    `YR_ASSERT(a_rsp_owned, rsp_valid_i |-> owner_valid)
  end else begin : g_no_response
    logic unused_rsp;

    assign owner_ready = 1'b1;
    assign rsp_ready_o = 1'b0;
    assign rsp_valid_o = '0;
    assign rsp_o = rsp_i;
    assign unused_rsp = rsp_valid_i;
  end

  // Checks
  `YR_ASSERT_STABLE(a_out_stable, out_valid_o, out_ready_i, out_o)
  `YR_ASSERT(a_held_requests, held_q |-> req_valid_i[held_index_q])
  `YR_ASSERT(a_one_ready, $onehot0(req_ready_o))

endmodule
