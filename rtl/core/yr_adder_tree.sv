// FP32 adder tree

module yr_adder_tree
  import yr_fp_pkg::*;
#(
    parameter int unsigned INPUTS = 4,
    parameter bit SATURATE = 1'b0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  fp32_t [INPUTS-1:0] operands_i,
    output logic               valid_o,
    output fp32_t              sum_o
);
  `include "yr_assert.svh"

  // Split into two halves and one adder, down to a single adder
  if (INPUTS == 2) begin : g_pair
    yr_fp32_add #(
        .SATURATE(SATURATE)
    ) u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .a_i    (operands_i[0]),
        .b_i    (operands_i[1]),
        .valid_o(valid_o),
        .sum_o  (sum_o)
    );
  end else begin : g_split
    localparam int unsigned Half = INPUTS >> 1;

    logic  low_valid;
    logic  high_valid;
    fp32_t low_sum;
    fp32_t high_sum;

    yr_adder_tree #(
        .INPUTS  (Half),
        .SATURATE(SATURATE)
    ) u_low (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (valid_i),
        .operands_i(operands_i[Half-1:0]),
        .valid_o   (low_valid),
        .sum_o     (low_sum)
    );

    yr_adder_tree #(
        .INPUTS  (Half),
        .SATURATE(SATURATE)
    ) u_high (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (valid_i),
        .operands_i(operands_i[INPUTS-1:Half]),
        .valid_o   (high_valid),
        .sum_o     (high_sum)
    );

    yr_fp32_add #(
        .SATURATE(SATURATE)
    ) u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(low_valid),
        .a_i    (low_sum),
        .b_i    (high_sum),
        .valid_o(valid_o),
        .sum_o  (sum_o)
    );

    `YR_ASSERT(halves_agree_a, low_valid == high_valid)
  end

  if ((INPUTS < 2) || (INPUTS != (1 << $clog2(INPUTS)))) begin : g_bad_inputs
    $error("yr_adder_tree: INPUTS must be a power of two, at least 2");
  end

endmodule
