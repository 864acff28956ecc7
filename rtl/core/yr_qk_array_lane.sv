// QK products of one dimension

module yr_qk_array_lane
  import yr_pkg::*;
  import yr_fp_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic  [GROUP_TOKENS-1:0] valid_i,
    input  bf16_t                    q_i,
    input  bf16_t [GROUP_TOKENS-1:0] k_i,
    output logic  [GROUP_TOKENS-1:0] valid_o,
    output fp32_t [GROUP_TOKENS-1:0] product_o
);
  for (genvar j = 0; j < GROUP_TOKENS; j++) begin : g_token
    yr_fp_bf16_mul #(
        .SATURATE(1'b1)
    ) u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i[j]),
        .a_i      (q_i),
        .b_i      (k_i[j]),
        .valid_o  (valid_o[j]),
        .product_o(product_o[j])
    );
  end

endmodule
