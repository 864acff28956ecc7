// Reciprocal

`include "yr_assert.svh"

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_fp_recip
  import yr_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t x_i,
    output logic  valid_o,
    output fp32_t result_o
);

  // The divisor d = 1.m has 23 fraction bits and the seed y0 has 10. After the first
  // Newton-Raphson step y1 keeps 20 fraction bits, and the final y2 keeps 36.
  localparam int unsigned IndexW = 7;
  localparam int unsigned SeedW = 10;
  localparam int unsigned SliceW = FP32_SIG_W / 2;
  localparam int unsigned SeedPartW = SliceW + SeedW;
  localparam int unsigned Prod0W = FP32_SIG_W + SeedW;
  localparam int unsigned Step0W = 21;
  localparam int unsigned Step0HighW = Step0W - SeedW;
  localparam int unsigned Y1W = 20;
  localparam int unsigned Y1SliceW = Y1W / 2;
  localparam int unsigned Y1PartW = SliceW + Y1SliceW;
  localparam int unsigned ErrW = 29;
  localparam int unsigned ErrDropW = 7;
  localparam int unsigned StepW = ErrW - ErrDropW;
  localparam int unsigned StepSliceW = StepW / 2;
  localparam int unsigned CorrSliceW = 8;
  localparam int unsigned CorrPartW = CorrSliceW + StepSliceW;
  localparam int unsigned Y2W = 36;
  // 1/x is 2y * 2^(253 - exp); exponents from 253 on give results under 2^-126
  localparam logic [FP32_EXP_W-1:0] ExpFlush = 8'd253;

  // Classify and look up the seed
  fp_class_e x_class, class_d;
  logic [SeedW-1:0] seed;

  assign x_class = fp32_class(x_i.exp, x_i.man);

  always_comb begin
    unique case (x_class)
      FP_NAN:  class_d = FP_NAN;
      FP_INF:  class_d = FP_ZERO;
      FP_ZERO: class_d = FP_INF;
      default: begin
        if (x_i.exp > ExpFlush || (x_i.exp == ExpFlush && x_i.man != '0)) class_d = FP_ZERO;
        else class_d = FP_NORMAL;
      end
    endcase
  end

  yr_fp_recip_table seed_rom (
      .index_i(x_i.man[FP32_MAN_W-1-:IndexW]),
      .seed_o (seed)
  );

  logic valid_s1_q;
  fp_class_e class_s1_q;
  logic sign_s1_q, pow2_s1_q;
  logic [FP32_EXP_W-1:0] exp_s1_q;
  logic [FP32_SIG_W-1:0] divisor_s1_q;
  logic [SeedW-1:0] seed_s1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_s1_q   <= class_d;
      sign_s1_q    <= x_i.sign;
      pow2_s1_q    <= x_i.man == '0;
      exp_s1_q     <= x_i.exp;
      divisor_s1_q <= {1'b1, x_i.man};
      seed_s1_q    <= seed;
    end
  end

  // Multiply d by y0 in two slices
  logic valid_s2_q;
  fp_class_e class_s2_q;
  logic sign_s2_q, pow2_s2_q;
  logic [FP32_EXP_W-1:0] exp_s2_q;
  logic [FP32_SIG_W-1:0] divisor_s2_q;
  logic [SeedW-1:0] seed_s2_q;
  logic [SeedPartW-1:0] prod0_high_s2_q, prod0_low_s2_q;

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      class_s2_q      <= class_s1_q;
      sign_s2_q       <= sign_s1_q;
      pow2_s2_q       <= pow2_s1_q;
      exp_s2_q        <= exp_s1_q;
      divisor_s2_q    <= divisor_s1_q;
      seed_s2_q       <= seed_s1_q;
      prod0_high_s2_q <= divisor_s1_q[FP32_SIG_W-1-:SliceW] * seed_s1_q;
      prod0_low_s2_q  <= divisor_s1_q[SliceW-1:0] * seed_s1_q;
    end
  end

  // Form e0 = 2 - d*y0 with 20 fraction bits
  localparam logic [Prod0W:0] Two0 = (Prod0W + 1)'(1) << Prod0W;

  logic [Prod0W:0] step0_diff;

  assign step0_diff = Two0 - ((Prod0W + 1)'(prod0_high_s2_q) << SliceW) -
      (Prod0W + 1)'(prod0_low_s2_q);

  logic valid_s3_q;
  fp_class_e class_s3_q;
  logic sign_s3_q, pow2_s3_q;
  logic [FP32_EXP_W-1:0] exp_s3_q;
  logic [FP32_SIG_W-1:0] divisor_s3_q;
  logic [SeedW-1:0] seed_s3_q;
  logic [Step0W-1:0] step0_s3_q;

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      class_s3_q   <= class_s2_q;
      sign_s3_q    <= sign_s2_q;
      pow2_s3_q    <= pow2_s2_q;
      exp_s3_q     <= exp_s2_q;
      divisor_s3_q <= divisor_s2_q;
      seed_s3_q    <= seed_s2_q;
      step0_s3_q   <= Step0W'(step0_diff >> (Prod0W - Step0W));
    end
  end

  // Multiply y0 by e0 in two slices
  logic valid_s4_q;
  fp_class_e class_s4_q;
  logic sign_s4_q, pow2_s4_q;
  logic [FP32_EXP_W-1:0] exp_s4_q;
  logic [FP32_SIG_W-1:0] divisor_s4_q;
  logic [SeedW+Step0HighW-1:0] y1_high_s4_q;
  logic [2*SeedW-1:0] y1_low_s4_q;

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      class_s4_q   <= class_s3_q;
      sign_s4_q    <= sign_s3_q;
      pow2_s4_q    <= pow2_s3_q;
      exp_s4_q     <= exp_s3_q;
      divisor_s4_q <= divisor_s3_q;
      y1_high_s4_q <= seed_s3_q * step0_s3_q[Step0W-1-:Step0HighW];
      y1_low_s4_q  <= seed_s3_q * step0_s3_q[SeedW-1:0];
    end
  end

  // Sum y1 = y0*e0 and keep 20 fraction bits
  logic [SeedW+Step0W-1:0] y1_full;

  assign y1_full = ((SeedW + Step0W)'(y1_high_s4_q) << SeedW) + (SeedW + Step0W)'(y1_low_s4_q);

  logic valid_s5_q;
  fp_class_e class_s5_q;
  logic sign_s5_q, pow2_s5_q;
  logic [FP32_EXP_W-1:0] exp_s5_q;
  logic [FP32_SIG_W-1:0] divisor_s5_q;
  logic [Y1W-1:0] y1_s5_q;

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      class_s5_q   <= class_s4_q;
      sign_s5_q    <= sign_s4_q;
      pow2_s5_q    <= pow2_s4_q;
      exp_s5_q     <= exp_s4_q;
      divisor_s5_q <= divisor_s4_q;
      y1_s5_q      <= Y1W'(y1_full >> (SeedW + Step0W - 1 - Y1W));
    end
  end

  // Multiply d by y1 in four slices
  logic [SliceW-1:0] divisor_high, divisor_low;
  logic [Y1SliceW-1:0] y1_high, y1_low;

  assign divisor_high = divisor_s5_q[FP32_SIG_W-1-:SliceW];
  assign divisor_low = divisor_s5_q[SliceW-1:0];
  assign y1_high = y1_s5_q[Y1W-1-:Y1SliceW];
  assign y1_low = y1_s5_q[Y1SliceW-1:0];

  logic valid_s6_q;
  fp_class_e class_s6_q;
  logic sign_s6_q, pow2_s6_q;
  logic [FP32_EXP_W-1:0] exp_s6_q;
  logic [Y1W-1:0] y1_s6_q;
  logic [Y1PartW-1:0] prod1_hh_s6_q, prod1_hl_s6_q, prod1_lh_s6_q, prod1_ll_s6_q;

  always_ff @(posedge clk_i) begin
    if (valid_s5_q) begin
      class_s6_q    <= class_s5_q;
      sign_s6_q     <= sign_s5_q;
      pow2_s6_q     <= pow2_s5_q;
      exp_s6_q      <= exp_s5_q;
      y1_s6_q       <= y1_s5_q;
      prod1_hh_s6_q <= divisor_high * y1_high;
      prod1_hl_s6_q <= divisor_high * y1_low;
      prod1_lh_s6_q <= divisor_low * y1_high;
      prod1_ll_s6_q <= divisor_low * y1_low;
    end
  end

  // Form h = 1 - d*y1 with 43 fraction bits. Only the low 29 bits of the sum are formed,
  // because h stays below 2^-15, and 7 fraction bits are dropped afterwards.
  logic [ErrW-1:0] err_full;

  assign err_full = ErrW'(0) - (ErrW'(prod1_hh_s6_q) << (2 * SliceW - 2)) -
      (ErrW'(prod1_hl_s6_q) << SliceW) - (ErrW'(prod1_lh_s6_q) << Y1SliceW) -
      ErrW'(prod1_ll_s6_q);

  logic valid_s7_q;
  fp_class_e class_s7_q;
  logic sign_s7_q, pow2_s7_q;
  logic [FP32_EXP_W-1:0] exp_s7_q;
  logic [Y1W-1:0] y1_s7_q;
  logic [StepW-1:0] err_s7_q;

  always_ff @(posedge clk_i) begin
    if (valid_s6_q) begin
      class_s7_q <= class_s6_q;
      sign_s7_q  <= sign_s6_q;
      pow2_s7_q  <= pow2_s6_q;
      exp_s7_q   <= exp_s6_q;
      y1_s7_q    <= y1_s6_q;
      err_s7_q   <= StepW'(err_full >> ErrDropW);
    end
  end

  // Multiply the top 16 bits of y1 by h in four slices
  logic [CorrSliceW-1:0] corr_y_high, corr_y_low;
  logic [StepSliceW-1:0] corr_err_high, corr_err_low;

  assign corr_y_high = y1_s7_q[Y1W-1-:CorrSliceW];
  assign corr_y_low = y1_s7_q[Y1W-1-CorrSliceW-:CorrSliceW];
  assign corr_err_high = err_s7_q[StepW-1-:StepSliceW];
  assign corr_err_low = err_s7_q[StepSliceW-1:0];

  logic valid_s8_q;
  fp_class_e class_s8_q;
  logic sign_s8_q, pow2_s8_q;
  logic [FP32_EXP_W-1:0] exp_s8_q;
  logic [Y1W-1:0] y1_s8_q;
  logic [CorrPartW-1:0] corr_hh_s8_q, corr_hl_s8_q, corr_lh_s8_q, corr_ll_s8_q;

  always_ff @(posedge clk_i) begin
    if (valid_s7_q) begin
      class_s8_q   <= class_s7_q;
      sign_s8_q    <= sign_s7_q;
      pow2_s8_q    <= pow2_s7_q;
      exp_s8_q     <= exp_s7_q;
      y1_s8_q      <= y1_s7_q;
      corr_hh_s8_q <= corr_y_high * corr_err_high;
      corr_hl_s8_q <= corr_y_high * corr_err_low;
      corr_lh_s8_q <= corr_y_low * corr_err_high;
      corr_ll_s8_q <= corr_y_low * corr_err_low;
    end
  end

  // Sum y2 = y1 + y1*h with 36 fraction bits. The slice products carry 33, 44, 41 and 52.
  logic [Y2W-1:0] y2_d;

  assign y2_d = (Y2W'(y1_s8_q) << (Y2W - Y1W)) + (Y2W'(corr_hh_s8_q) << 3) +
      Y2W'(corr_hl_s8_q >> 8) + Y2W'(corr_lh_s8_q >> 5) + Y2W'(corr_ll_s8_q >> 16);

  logic valid_s9_q;
  fp_class_e class_s9_q;
  logic sign_s9_q, pow2_s9_q;
  logic [FP32_EXP_W-1:0] exp_s9_q;
  logic [Y2W-1:0] y2_s9_q;

  always_ff @(posedge clk_i) begin
    if (valid_s8_q) begin
      class_s9_q <= class_s8_q;
      sign_s9_q  <= sign_s8_q;
      pow2_s9_q  <= pow2_s8_q;
      exp_s9_q   <= exp_s8_q;
      y2_s9_q    <= y2_d;
    end
  end

  // Round 2*y2 to nearest and pack. A power of two has an exact reciprocal.
  localparam int unsigned DropW = Y2W - 1 - FP32_MAN_W;

  logic [Y2W:0] rounded;
  logic carry;
  logic [FP32_MAN_W-1:0] man;
  logic [FP32_EXP_W-1:0] exp_biased;
  fp32_t result_d, result_q;

  assign rounded = (Y2W + 1)'(y2_s9_q) + (Y2W + 1)'(1 << (DropW - 1));
  assign carry = rounded[Y2W] | pow2_s9_q;
  assign man = (rounded[Y2W] || pow2_s9_q) ? '0 : rounded[Y2W-2-:FP32_MAN_W];
  assign exp_biased = ExpFlush - exp_s9_q + FP32_EXP_W'(carry);

  always_comb begin
    if (class_s9_q != FP_NORMAL) begin
      result_d = fp32_special(class_s9_q, sign_s9_q);
    end else begin
      result_d = {sign_s9_q, exp_biased, man};
    end
  end

  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (valid_s9_q) begin
      result_q <= result_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      valid_s5_q <= 1'b0;
      valid_s6_q <= 1'b0;
      valid_s7_q <= 1'b0;
      valid_s8_q <= 1'b0;
      valid_s9_q <= 1'b0;
      valid_q    <= 1'b0;
    end else begin
      valid_s1_q <= valid_i;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
      valid_s6_q <= valid_s5_q;
      valid_s7_q <= valid_s6_q;
      valid_s8_q <= valid_s7_q;
      valid_s9_q <= valid_s8_q;
      valid_q    <= valid_s9_q;
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandKnown_A, valid_i |-> !$isunknown(x_i))
  `YR_ASSERT(ResultKnown_A, valid_o |-> !$isunknown(result_o))
  // h stays below 2^-15 with the seed table's error of 2^-7.9, which leaves one spare bit
  `YR_ASSERT(StepErrorInRange_A, valid_s7_q |-> class_s7_q != FP_NORMAL || !err_s7_q[StepW-1])
  // y2 lies within 2^-29 below 1/d, and 1/d > 1/2 + 2^-25, so the leading one never moves
  `YR_ASSERT(SecondStepInRange_A, valid_s9_q |-> class_s9_q != FP_NORMAL || y2_s9_q[Y2W-1])

endmodule
