// BF16 multiplier with exact FP32 product

`include "yr_assert.svh"

module yr_fp_bf16_mul
  import yr_fp_pkg::*;
#(
    // Give the largest finite value instead of infinity when finite operands overflow
    parameter bit SATURATE = 1'b0
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  bf16_t a_i,
    input  bf16_t b_i,
    output logic  valid_o,
    output fp32_t product_o
);

  localparam int unsigned ProdW = 2 * BF16_SIG_W;
  localparam int unsigned ExpW = FP32_EXP_W + 2;
  localparam int unsigned PadW = FP32_MAN_W - (ProdW - 2);

  // Classify, multiply significands, add exponents
  fp_class_e class_a, class_b, class_d;
  logic [ProdW-1:0] prod_d;
  logic [ ExpW-1:0] exp_sum_d;

  assign class_a = bf16_class(a_i.exp, a_i.man);
  assign class_b = bf16_class(b_i.exp, b_i.man);
  assign class_d = fp_product_class(class_a, class_b);

  assign prod_d = {1'b1, a_i.man} * {1'b1, b_i.man};
  assign exp_sum_d = ExpW'(a_i.exp) + ExpW'(b_i.exp);

  logic valid_s1_q;
  fp_class_e class_s1_q;
  logic sign_s1_q;
  logic [ProdW-1:0] prod_s1_q;
  logic [ExpW-1:0] exp_sum_s1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_s1_q   <= class_d;
      sign_s1_q    <= a_i.sign ^ b_i.sign;
      prod_s1_q    <= prod_d;
      exp_sum_s1_q <= exp_sum_d;
    end
  end

  // Normalize by one bit, check range, pack
  logic carry;
  logic signed [ExpW-1:0] exp_biased;
  logic [FP32_MAN_W-1:0] man;
  fp32_t product_d, product_q;

  assign carry = prod_s1_q[ProdW-1];
  assign exp_biased = $signed(exp_sum_s1_q) - $signed(ExpW'(FP32_BIAS)) + $signed(ExpW'(carry));
  assign man = carry ? {prod_s1_q[ProdW-2:0], (PadW - 1)'(0)} : {prod_s1_q[ProdW-3:0], PadW'(0)};

  // The product is exact, so a value below the normal range flushes without rounding
  always_comb begin
    if (class_s1_q != FP_NORMAL) begin
      product_d = fp32_special(class_s1_q, sign_s1_q);
    end else if (exp_biased >= $signed(ExpW'(FP32_EXP_MAX))) begin
      product_d = SATURATE ? (FP32_MAX_FINITE | {sign_s1_q, 31'b0}) :
          fp32_special(FP_INF, sign_s1_q);
    end else if (exp_biased <= 0) begin
      product_d = fp32_special(FP_ZERO, sign_s1_q);
    end else begin
      product_d = {sign_s1_q, exp_biased[FP32_EXP_W-1:0], man};
    end
  end

  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      product_q <= product_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_q    <= 1'b0;
    end else begin
      valid_s1_q <= valid_i;
      valid_q    <= valid_s1_q;
    end
  end

  assign valid_o   = valid_q;
  assign product_o = product_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandsKnown_A, valid_i |-> !$isunknown({a_i, b_i}))
  `YR_ASSERT(ProductKnown_A, valid_o |-> !$isunknown(product_o))

endmodule
