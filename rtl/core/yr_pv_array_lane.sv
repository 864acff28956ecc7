// PV accumulate of one dimension

module yr_pv_array_lane
  import yr_pkg::*;
  import yr_fp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  [GROUP_TOKENS-1:0] mul_valid_i,
    input fp32_t [GROUP_TOKENS-1:0] prob_i,
    input bf16_t [GROUP_TOKENS-1:0] v_i,

    input logic                    sum_valid_i,
    input logic [GROUP_TOKENS-1:0] keep_i,

    input logic  scale_valid_i,
    input fp32_t acc_i,
    input fp32_t alpha_i,

    input logic add_valid_i,
    input logic round_valid_i,

    output logic  sum_valid_o,
    output logic  scaled_valid_o,
    output logic  new_valid_o,
    output fp32_t acc_o,
    output logic  out_valid_o,
    output bf16_t out_o
);
  localparam pv_timing_t T = pv_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_BF16_MUL_LAT, TO_BF16_LAT
  );
  localparam int unsigned ScaledDone = T.acc_ready + FP32_MUL_LAT;
  localparam int unsigned ScaledWait = T.add_start - ScaledDone;
  localparam int unsigned SumWait = T.add_start - T.sum_done;

  fp32_t [GROUP_TOKENS-1:0] product;
  fp32_t [GROUP_TOKENS-1:0] kept;
  fp32_t sum;
  fp32_t scaled;
  fp32_t sum_join;
  fp32_t scaled_join;

  // Keep only the products of visible tokens, so that a NaN in a hidden V lane never leaks
  for (genvar j = 0; j < GROUP_TOKENS; j++) begin : g_token
    yr_fp32_bf16_mul u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (mul_valid_i[j]),
        .a_i      (prob_i[j]),
        .b_i      (v_i[j]),
        .valid_o  (),
        .product_o(product[j])
    );

    assign kept[j] = keep_i[j] ? product[j] : '0;
  end

  yr_adder_tree #(
      .INPUTS(GROUP_TOKENS)
  ) u_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (sum_valid_i),
      .operands_i(kept),
      .valid_o   (sum_valid_o),
      .sum_o     (sum)
  );

  yr_fp32_mul u_rescale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (scale_valid_i),
      .a_i      (acc_i),
      .b_i      (alpha_i),
      .valid_o  (scaled_valid_o),
      .product_o(scaled)
  );

  // Align the rescaled accumulator with the new sum
  if (ScaledWait > 0) begin : g_scaled_delay
    fp32_t [ScaledWait-1:0] delay_q;
    always_ff @(posedge clk_i) begin
      delay_q[0] <= scaled;
      for (int k = 1; k < ScaledWait; k++) begin
        delay_q[k] <= delay_q[k-1];
      end
    end
    assign scaled_join = delay_q[ScaledWait-1];
  end else begin : g_scaled_direct
    assign scaled_join = scaled;
  end

  if (SumWait > 0) begin : g_sum_delay
    fp32_t [SumWait-1:0] delay_q;
    always_ff @(posedge clk_i) begin
      delay_q[0] <= sum;
      for (int k = 1; k < SumWait; k++) begin
        delay_q[k] <= delay_q[k-1];
      end
    end
    assign sum_join = delay_q[SumWait-1];
  end else begin : g_sum_direct
    assign sum_join = sum;
  end

  yr_fp32_add u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(add_valid_i),
      .a_i    (scaled_join),
      .b_i    (sum_join),
      .valid_o(new_valid_o),
      .sum_o  (acc_o)
  );

  yr_fp32_to_bf16 u_round (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (round_valid_i),
      .a_i     (acc_o),
      .valid_o (out_valid_o),
      .result_o(out_o)
  );

endmodule
