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

  // Significand plus guard, round and sticky bits
  localparam int unsigned ExtW = FP32_SIG_W + 3;
  localparam int unsigned SumW = ExtW + 1;
  // Alignment shift by the low exponent difference bits, with room below the round bit for
  // every sticky bit of the largest such shift
  localparam int unsigned ShiftW = $clog2(ExtW);
  localparam int unsigned AlignW = FP32_SIG_W + 2 ** ShiftW;
  localparam int unsigned LeadW = $clog2(SumW);
  localparam int unsigned ExpW = FP32_EXP_W + 2;

  // Classify and order by magnitude. The order is taken from the raw fields, which differ from
  // the flushed ones only when both operands are zero, and then the sum is zero and takes the
  // sign of an exact zero.
  fp_class_e class_a, class_b, class_d;
  logic sign_d;
  logic b_later, same_exp, b_larger;
  logic [FP32_SIG_W-1:0] sig_a, sig_b, sig_large_d;

  assign class_a = fp32_class(a_i.exp, a_i.man);
  assign class_b = fp32_class(b_i.exp, b_i.man);
  assign b_later = b_i.exp > a_i.exp;
  assign same_exp = b_i.exp == a_i.exp;
  assign b_larger = b_later || (same_exp && b_i.man > a_i.man);
  assign sig_a = (class_a == FP_ZERO) ? '0 : {1'b1, a_i.man};
  assign sig_b = (class_b == FP_ZERO) ? '0 : {1'b1, b_i.man};
  assign sig_large_d = b_larger ? sig_b : sig_a;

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

  // Align both operands, each by its own exponent difference, and keep the smaller one. The
  // shifts then start from the exponents alone, in parallel with the magnitude compare.
  function automatic logic [ExtW-1:0] align(logic [FP32_SIG_W-1:0] sig,
                                            logic [FP32_EXP_W-1:0] shift);
    logic [AlignW-1:0] shifted;
    shifted = {sig, (AlignW - FP32_SIG_W)'(0)} >> shift[ShiftW-1:0];
    if (shift[FP32_EXP_W-1:ShiftW] != '0) return {(ExtW - 1)'(0), sig != '0};
    return {shifted[AlignW-1-:ExtW-1], shifted[AlignW-ExtW:0] != '0};
  endfunction

  logic [FP32_EXP_W-1:0] shift_a, shift_b;
  logic [ExtW-1:0] aligned_a, aligned_b, aligned_d;

  assign shift_a   = b_i.exp - a_i.exp;
  assign shift_b   = a_i.exp - b_i.exp;
  assign aligned_a = align(sig_a, shift_a);
  assign aligned_b = align(sig_b, shift_b);
  assign aligned_d = b_later ? aligned_a : same_exp ? (b_larger ? aligned_a : aligned_b) : aligned_b;

  logic valid_s1_q;
  fp_class_e class_s1_q;
  logic sign_s1_q, subtract_s1_q, both_negative_s1_q;
  logic [FP32_EXP_W-1:0] exp_s1_q;
  logic [FP32_SIG_W-1:0] sig_large_s1_q;
  logic [ExtW-1:0] aligned_s1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_s1_q         <= class_d;
      sign_s1_q          <= sign_d;
      subtract_s1_q      <= a_i.sign ^ b_i.sign;
      both_negative_s1_q <= a_i.sign & b_i.sign;
      exp_s1_q           <= b_later ? b_i.exp : a_i.exp;
      sig_large_s1_q     <= sig_large_d;
      aligned_s1_q       <= aligned_d;
    end
  end

  // Add or subtract
  logic [ExtW-1:0] large_ext;
  logic [SumW-1:0] sum_d;

  assign large_ext = {sig_large_s1_q, 3'b000};
  assign sum_d = subtract_s1_q ? SumW'(large_ext) - SumW'(aligned_s1_q) :
                                 SumW'(large_ext) + SumW'(aligned_s1_q);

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
