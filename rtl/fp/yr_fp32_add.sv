// FP32 adder

`include "yr_assert.svh"

module yr_fp32_add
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
    output fp32_t sum_o
);

  localparam int unsigned MagW = FP32_EXP_W + FP32_MAN_W;
  // Significand plus guard, round and sticky bits
  localparam int unsigned ExtW = FP32_SIG_W + 3;
  localparam int unsigned SumW = ExtW + 1;
  // Alignment window with room below the round bit for the sticky bits
  localparam int unsigned AlignW = 2 * FP32_SIG_W + 2;
  localparam int unsigned MaxShift = ExtW - 1;
  localparam int unsigned LeadW = $clog2(SumW);
  localparam int unsigned ExpW = FP32_EXP_W + 2;

  // Classify, order by magnitude, subtract exponents
  fp_class_e class_a, class_b, class_d;
  logic sign_d;
  logic [MagW-1:0] mag_a, mag_b;
  logic b_larger;
  logic [MagW-1:0] larger_mag, smaller_mag;
  logic [FP32_SIG_W-1:0] sig_large_d, sig_small_d;
  logic [FP32_EXP_W-1:0] diff_d;

  assign class_a = fp32_class(a_i.exp, a_i.man);
  assign class_b = fp32_class(b_i.exp, b_i.man);
  assign mag_a = (class_a == FP_ZERO) ? '0 : a_i[MagW-1:0];
  assign mag_b = (class_b == FP_ZERO) ? '0 : b_i[MagW-1:0];
  assign b_larger = mag_b > mag_a;
  assign larger_mag = b_larger ? mag_b : mag_a;
  assign smaller_mag = b_larger ? mag_a : mag_b;
  assign sig_large_d = {larger_mag[MagW-1-:FP32_EXP_W] != '0, larger_mag[FP32_MAN_W-1:0]};
  assign sig_small_d = {smaller_mag[MagW-1-:FP32_EXP_W] != '0, smaller_mag[FP32_MAN_W-1:0]};
  assign diff_d = b_larger ? (b_i.exp - a_i.exp) : (a_i.exp - b_i.exp);

  always_comb begin
    sign_d = b_larger ? b_i.sign : a_i.sign;
    if (class_a == FP_NAN || class_b == FP_NAN ||
        (class_a == FP_INF && class_b == FP_INF && a_i.sign != b_i.sign)) begin
      class_d = FP_NAN;
    end else if (class_a == FP_INF || class_b == FP_INF) begin
      class_d = FP_INF;
      sign_d  = (class_a == FP_INF) ? a_i.sign : b_i.sign;
    end else begin
      class_d = FP_NORMAL;
    end
  end

  logic valid_s1_q;
  fp_class_e class_s1_q;
  logic sign_s1_q, subtract_s1_q, both_negative_s1_q;
  logic [FP32_EXP_W-1:0] exp_s1_q, diff_s1_q;
  logic [FP32_SIG_W-1:0] sig_large_s1_q, sig_small_s1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_s1_q         <= class_d;
      sign_s1_q          <= sign_d;
      subtract_s1_q      <= a_i.sign ^ b_i.sign;
      both_negative_s1_q <= a_i.sign & b_i.sign;
      exp_s1_q           <= larger_mag[MagW-1-:FP32_EXP_W];
      diff_s1_q          <= diff_d;
      sig_large_s1_q     <= sig_large_d;
      sig_small_s1_q     <= sig_small_d;
    end
  end

  // Align the smaller operand, then add or subtract
  logic [AlignW-1:0] shifted;
  logic [ExtW-1:0] aligned, large_ext;
  logic [SumW-1:0] sum_d;

  always_comb begin
    shifted = {sig_small_s1_q, (AlignW - FP32_SIG_W)'(0)};
    if (diff_s1_q > FP32_EXP_W'(MaxShift)) begin
      aligned = {(ExtW - 1)'(0), sig_small_s1_q != '0};
    end else begin
      shifted = shifted >> diff_s1_q;
      aligned = {shifted[AlignW-1-:ExtW-1], shifted[AlignW-ExtW:0] != '0};
    end
  end

  assign large_ext = {sig_large_s1_q, 3'b000};
  assign sum_d = subtract_s1_q ? SumW'(large_ext) - SumW'(aligned) :
                                 SumW'(large_ext) + SumW'(aligned);

  logic valid_s2_q;
  fp_class_e class_s2_q;
  logic sign_s2_q, both_negative_s2_q;
  logic [FP32_EXP_W-1:0] exp_s2_q;
  logic [SumW-1:0] sum_s2_q;

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      class_s2_q         <= class_s1_q;
      sign_s2_q          <= sign_s1_q;
      both_negative_s2_q <= both_negative_s1_q;
      exp_s2_q           <= exp_s1_q;
      sum_s2_q           <= sum_d;
    end
  end

  // Normalize
  logic [LeadW-1:0] lead;
  logic [SumW-2:0] norm;
  logic [FP32_SIG_W-1:0] sig_d;
  logic guard_d, sticky_d;
  logic signed [ExpW-1:0] exp_norm;
  fp_class_e class_norm;
  logic sign_norm;

  // Count leading zeros below the carry bit
  always_comb begin
    lead = LeadW'(SumW - 2);
    for (int i = 0; i < SumW - 1; i++) begin
      if (sum_s2_q[i]) lead = LeadW'(SumW - 2 - i);
    end
  end

  always_comb begin
    norm = sum_s2_q[SumW-2:0] << lead;
    if (sum_s2_q[SumW-1]) begin
      sig_d    = sum_s2_q[SumW-1-:FP32_SIG_W];
      guard_d  = sum_s2_q[SumW-1-FP32_SIG_W];
      sticky_d = sum_s2_q[SumW-2-FP32_SIG_W:0] != '0;
      exp_norm = ExpW'(exp_s2_q) + ExpW'(1);
    end else begin
      sig_d    = norm[SumW-2-:FP32_SIG_W];
      guard_d  = norm[SumW-2-FP32_SIG_W];
      sticky_d = norm[SumW-3-FP32_SIG_W:0] != '0;
      exp_norm = ExpW'(exp_s2_q) - ExpW'(lead);
    end
  end

  // An exact zero is +0 unless both operands were negative, and a result below the normal
  // range flushes to zero with its own sign.
  always_comb begin
    class_norm = class_s2_q;
    sign_norm  = sign_s2_q;
    if (class_s2_q == FP_NORMAL) begin
      if (sum_s2_q == '0) begin
        class_norm = FP_ZERO;
        sign_norm  = both_negative_s2_q;
      end else if (exp_norm <= 0) begin
        class_norm = FP_ZERO;
      end
    end
  end

  logic valid_s3_q;
  fp_class_e class_s3_q;
  logic sign_s3_q, guard_s3_q, sticky_s3_q;
  logic [FP32_SIG_W-1:0] sig_s3_q;
  logic [FP32_EXP_W-1:0] exp_s3_q;
  logic exp_over_s3_q;

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      class_s3_q    <= class_norm;
      sign_s3_q     <= sign_norm;
      sig_s3_q      <= sig_d;
      guard_s3_q    <= guard_d;
      sticky_s3_q   <= sticky_d;
      exp_s3_q      <= exp_norm[FP32_EXP_W-1:0];
      exp_over_s3_q <= exp_norm >= $signed(ExpW'(FP32_EXP_MAX));
    end
  end

  // Round to nearest even and pack
  logic round_up;
  logic [FP32_SIG_W:0] rounded;
  logic [FP32_EXP_W:0] exp_round;
  fp32_t sum_d4, sum_q;

  assign round_up  = guard_s3_q & (sticky_s3_q | sig_s3_q[0]);
  assign rounded   = {1'b0, sig_s3_q} + (FP32_SIG_W + 1)'(round_up);
  assign exp_round = {1'b0, exp_s3_q} + (FP32_EXP_W + 1)'(rounded[FP32_SIG_W]);

  always_comb begin
    if (class_s3_q != FP_NORMAL) begin
      sum_d4 = fp32_special(class_s3_q, sign_s3_q);
    end else if (exp_over_s3_q || exp_round >= (FP32_EXP_W + 1)'(FP32_EXP_MAX)) begin
      sum_d4 = SATURATE ? (FP32_MAX_FINITE | {sign_s3_q, 31'b0}) : fp32_special(FP_INF, sign_s3_q);
    end else begin
      // A carry out of rounding leaves an all-zero mantissa
      sum_d4 = {sign_s3_q, exp_round[FP32_EXP_W-1:0], rounded[FP32_MAN_W-1:0]};
    end
  end

  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      sum_q <= sum_d4;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_q    <= 1'b0;
    end else begin
      valid_s1_q <= valid_i;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_q    <= valid_s3_q;
    end
  end

  assign valid_o = valid_q;
  assign sum_o   = sum_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandsKnown_A, valid_i |-> !$isunknown({a_i, b_i}))
  `YR_ASSERT(SumKnown_A, valid_o |-> !$isunknown(sum_o))

endmodule
