// FP32 multiplier

`include "yr_assert.svh"

module yr_fp32_mul
  import yr_fp_pkg::*;
#(
    // Give the largest finite value instead of infinity when finite operands overflow
    parameter bit SATURATE = 1'b0
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output logic  valid_o,
    output fp32_t product_o
);

  localparam int unsigned HalfW = FP32_SIG_W / 2;
  localparam int unsigned PartW = 2 * HalfW;

  // Classify, split significands into 12-bit halves, add exponents
  fp_class_e class_a, class_b, class_d;
  logic [FP32_SIG_W-1:0] sig_a, sig_b;

  assign class_a = fp32_class(a_i.exp, a_i.man);
  assign class_b = fp32_class(b_i.exp, b_i.man);
  assign class_d = fp_product_class(class_a, class_b);

  assign sig_a   = {1'b1, a_i.man};
  assign sig_b   = {1'b1, b_i.man};

  logic valid_s1_q;
  fp_class_e class_s1_q;
  logic sign_s1_q;
  logic signed [FP32_PROD_EXP_W-1:0] exp_s1_q;
  logic [PartW-1:0] high_high_s1_q, high_low_s1_q, low_high_s1_q, low_low_s1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_s1_q <= class_d;
      sign_s1_q <= a_i.sign ^ b_i.sign;
      exp_s1_q <= $signed(
          FP32_PROD_EXP_W'(a_i.exp) + FP32_PROD_EXP_W'(b_i.exp) - FP32_PROD_EXP_W'(FP32_BIAS)
      );
      high_high_s1_q <= sig_a[FP32_SIG_W-1-:HalfW] * sig_b[FP32_SIG_W-1-:HalfW];
      high_low_s1_q <= sig_a[FP32_SIG_W-1-:HalfW] * sig_b[HalfW-1:0];
      low_high_s1_q <= sig_a[HalfW-1:0] * sig_b[FP32_SIG_W-1-:HalfW];
      low_low_s1_q <= sig_a[HalfW-1:0] * sig_b[HalfW-1:0];
    end
  end

  // Add the cross terms
  logic valid_s2_q;
  fp_class_e class_s2_q;
  logic sign_s2_q;
  logic signed [FP32_PROD_EXP_W-1:0] exp_s2_q;
  logic [PartW-1:0] high_high_s2_q, low_low_s2_q;
  logic [PartW:0] cross_s2_q;

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      class_s2_q     <= class_s1_q;
      sign_s2_q      <= sign_s1_q;
      exp_s2_q       <= exp_s1_q;
      high_high_s2_q <= high_high_s1_q;
      low_low_s2_q   <= low_low_s1_q;
      cross_s2_q     <= (PartW + 1)'(high_low_s1_q) + (PartW + 1)'(low_high_s1_q);
    end
  end

  // Assemble the full product
  logic valid_s3_q;
  fp_class_e class_s3_q;
  logic sign_s3_q;
  logic signed [FP32_PROD_EXP_W-1:0] exp_s3_q;
  logic [FP32_PROD_W-1:0] prod_s3_q;

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      class_s3_q <= class_s2_q;
      sign_s3_q  <= sign_s2_q;
      exp_s3_q   <= exp_s2_q;
      prod_s3_q  <= {high_high_s2_q, low_low_s2_q} + (FP32_PROD_W'(cross_s2_q) << HalfW);
    end
  end

  // Normalize by one bit and decide the rounding
  logic valid_s4_q;
  fp_class_e class_s4_q;
  logic sign_s4_q;
  fp32_round_t round_s4_q;

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      class_s4_q <= class_s3_q;
      sign_s4_q  <= sign_s3_q;
      round_s4_q <= fp32_round_decide(class_s3_q, exp_s3_q, prod_s3_q);
    end
  end

  // Round to nearest even and pack
  fp32_t product_d, product_q;
  fp32_t rounded;

  assign rounded   = fp32_round_pack(round_s4_q, sign_s4_q);
  assign product_d = SATURATE ? fp32_saturate(rounded, class_s4_q) : rounded;

  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      product_q <= product_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      valid_q    <= 1'b0;
    end else begin
      valid_s1_q <= valid_i;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_q    <= valid_s4_q;
    end
  end

  assign valid_o   = valid_q;
  assign product_o = product_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandsKnown_A, valid_i |-> !$isunknown({a_i, b_i}))
  `YR_ASSERT(ProductKnown_A, valid_o |-> !$isunknown(product_o))

endmodule
