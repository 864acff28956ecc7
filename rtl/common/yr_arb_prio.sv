// Fixed-priority arbiter

module yr_arb_prio #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            any_o
);
  `include "yr_assert.svh"

  // Pick the lowest requesting index
  always_comb begin
    gnt_o = '0;
    gnt_idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        gnt_o = '0;
        gnt_o[i] = 1'b1;
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  assign any_o = |req_i;

  `YR_ASSERT(grant_onehot_a, $onehot0(gnt_o))
  `YR_ASSERT(grant_iff_request_a, any_o == (gnt_o != '0))
  `YR_ASSERT(grant_is_request_a, (gnt_o & ~req_i) == '0)

endmodule
