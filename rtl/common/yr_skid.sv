// Registered skid slice

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    input  T     in_i,
    output logic in_ready_o,
    output logic out_valid_o,
    output T     out_o,
    input  logic out_ready_i
);
  `include "yr_assert.svh"

  logic out_valid_q;
  logic skid_valid_q;
  T out_q;
  T skid_q;
  logic accept;
  logic load_out;

  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign accept = in_valid_i && in_ready_o;
  assign load_out = out_ready_i || !out_valid_q;

  // Move data between the two slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (load_out) begin
      out_valid_q  <= skid_valid_q || accept;
      skid_valid_q <= 1'b0;
    end else if (accept) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_out) begin
      out_q <= skid_valid_q ? skid_q : in_i;
    end
    if (accept && !load_out) begin
      skid_q <= in_i;
    end
  end

  `YR_ASSERT_NEVER(skid_without_out_a, skid_valid_q && !out_valid_q)
  `YR_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `YR_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `YR_ASSERT_STABLE(in_stable_a, in_valid_i, in_ready_o, in_i)
  `YR_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i, out_o)

endmodule
