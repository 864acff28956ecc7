// Round-robin arbiter

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_arb_rr #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            accept_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);
  `include "yr_assert.svh"

  localparam logic [IdxW-1:0] LastIdx = IdxW'(N - 1);

  logic [IdxW-1:0] next_q;
  logic [N-1:0] eligible;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  // Prefer requests at or above the pointer, else wrap
  always_comb begin
    for (int i = 0; i < N; i++) begin
      eligible[i] = (IdxW'(i) >= next_q);
    end
  end

  assign masked_req = req_i & eligible;
  assign pick = (masked_req != '0) ? masked_req : req_i;

  always_comb begin
    gnt_o = '0;
    gnt_idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick[i]) begin
        gnt_o = '0;
        gnt_o[i] = 1'b1;
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  // Move the pointer past a taken grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (accept_i && (req_i != '0)) begin
      next_q <= (gnt_idx_o == LastIdx) ? '0 : gnt_idx_o + 1'b1;
    end
  end

  `YR_ASSERT(grant_onehot_a, $onehot0(gnt_o))
  `YR_ASSERT(grant_is_request_a, (gnt_o & ~req_i) == '0)
  `YR_ASSERT_NEVER(accept_without_request_a, accept_i && (req_i == '0))
  `YR_ASSERT_KNOWN(accept_known_a, accept_i)

endmodule
