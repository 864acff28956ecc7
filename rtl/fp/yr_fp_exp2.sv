// Base-2 exponential

`include "yr_assert.svh"

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_fp_exp2
  import yr_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t x_i,
    output logic  valid_o,
    output fp32_t result_o
);

  // Fixed-point x has 8 integer and 32 fraction bits. Unless noted otherwise, the
  // fraction path below keeps values in units of 2^-32.
  localparam int unsigned IntW = 8;
  localparam int unsigned FracW = 32;
  localparam int unsigned FixW = IntW + FracW;
  localparam int unsigned ShiftW = $clog2(FixW + 1);
  localparam int unsigned IndexW = 6;
  localparam int unsigned RestW = FracW - 2 * IndexW;
  localparam int unsigned CoarseW = 31;
  localparam int unsigned FineW = 24;
  localparam int unsigned SliceW = 12;
  localparam int unsigned PartW = 2 * SliceW;
  localparam int unsigned LinearW = 24;
  localparam int unsigned LinearSliceW = 12;
  localparam int unsigned SquareInW = 10;
  localparam int unsigned SquareW = 2 * SquareInW;
  localparam int unsigned PolyW = 24;
  localparam int unsigned ScaleSliceW = 10;
  localparam int unsigned ScalePartW = ScaleSliceW + SliceW;
  localparam int unsigned PowW = FracW + 1;
  localparam int unsigned ResultW = FracW + 2;
  localparam int unsigned ExpW = FP32_EXP_W + 1;

  // Inputs of 128 and above overflow, and below -126 the result is under the normal range
  localparam logic [30:0] OverflowMag = 31'h4300_0000;
  localparam logic [30:0] UnderflowMag = 31'h42fc_0000;
  localparam int unsigned ShiftBase = FP32_BIAS + IntW - 1;
  // ln(2) with 24 fraction bits, and ln(2)^2/2 with 12
  localparam logic [23:0] Ln2 = 24'hb1_7218;
  localparam logic [9:0] HalfLn2Squared = 10'd984;
  localparam int unsigned LinearFullW = RestW + $bits(Ln2);

  // Classify, check range, shift x to fixed point
  fp_class_e x_class, class_d;
  logic [FP32_EXP_W-1:0] shift;
  logic [FixW-1:0] magnitude_d;

  assign x_class = fp32_class(x_i.exp, x_i.man);
  assign shift   = FP32_EXP_W'(ShiftBase) - x_i.exp;

  always_comb begin
    if (x_class == FP_NAN) begin
      class_d = FP_NAN;
    end else if (!x_i.sign && x_i[30:0] >= OverflowMag) begin
      class_d = FP_INF;
    end else if (x_i.sign && x_i[30:0] > UnderflowMag) begin
      class_d = FP_ZERO;
    end else begin
      class_d = FP_NORMAL;
    end
  end

  always_comb begin
    magnitude_d = '0;
    if (x_class == FP_NORMAL && shift < FP32_EXP_W'(FixW)) begin
      magnitude_d = {1'b1, x_i.man, (FixW - FP32_SIG_W)'(0)} >> shift[ShiftW-1:0];
    end
  end

  logic valid_s1_q;
  fp_class_e class_s1_q;
  logic sign_s1_q;
  logic [FixW-1:0] magnitude_s1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_s1_q     <= class_d;
      sign_s1_q      <= x_i.sign;
      magnitude_s1_q <= magnitude_d;
    end
  end

  // Negate, then split into integer part n and fraction f
  logic [FixW-1:0] fixed;

  assign fixed = sign_s1_q ? -magnitude_s1_q : magnitude_s1_q;

  logic valid_s2_q;
  fp_class_e class_s2_q;
  logic signed [IntW-1:0] int_s2_q;
  logic [FracW-1:0] frac_s2_q;

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      class_s2_q <= class_s1_q;
      int_s2_q   <= $signed(fixed[FixW-1:FracW]);
      frac_s2_q  <= fixed[FracW-1:0];
    end
  end

  // Look up 2^f1 and 2^f2 - 1, and start the series for the remainder f3
  logic [CoarseW-1:0] coarse;
  logic [  FineW-1:0] fine;
  logic [  RestW-1:0] rest;
  logic [RestW+LinearSliceW-1:0] linear_high, linear_low;

  yr_fp_exp2_table table_rom (
      .coarse_index_i(frac_s2_q[FracW-1-:IndexW]),
      .fine_index_i  (frac_s2_q[FracW-1-IndexW-:IndexW]),
      .coarse_o      (coarse),
      .fine_o        (fine)
  );

  assign rest = frac_s2_q[RestW-1:0];
  assign linear_high = rest * Ln2[$bits(Ln2)-1-:LinearSliceW];
  assign linear_low = rest * Ln2[LinearSliceW-1:0];

  logic valid_s3_q;
  fp_class_e class_s3_q;
  logic signed [IntW-1:0] int_s3_q;
  logic [CoarseW-1:0] coarse_s3_q;
  logic [PartW-1:0] fine_s3_q;
  logic [RestW+LinearSliceW-1:0] linear_high_s3_q, linear_low_s3_q;
  logic [SquareW-1:0] square_s3_q;

  // Register the linear term as two slice products, which the next stage adds up, so that no
  // stage holds a whole 20 by 24 bit product. The square of the top of f3 has 44 fraction bits.
  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      class_s3_q       <= class_s2_q;
      int_s3_q         <= int_s2_q;
      coarse_s3_q      <= coarse;
      fine_s3_q        <= fine;
      linear_high_s3_q <= linear_high;
      linear_low_s3_q  <= linear_low;
      square_s3_q      <= rest[RestW-1-:SquareInW] * rest[RestW-1-:SquareInW];
    end
  end

  // Multiply 2^f1 by 2^f2 - 1 in slices, and finish the series 2^f3 - 1
  logic [PartW-1:0] coarse_top, fine_top;
  logic [LinearFullW-1:0] linear_full;
  logic [LinearW-1:0] linear;
  logic [SquareW+$bits(HalfLn2Squared)-1:0] square_term;

  assign coarse_top = coarse_s3_q[CoarseW-1-:PartW];
  assign fine_top = fine_s3_q;
  assign square_term = square_s3_q * HalfLn2Squared;

  // The linear term keeps 36 fraction bits
  assign linear_full = (LinearFullW'(linear_high_s3_q) << LinearSliceW) +
      LinearFullW'(linear_low_s3_q);
  assign linear = LinearW'(linear_full >> 20);

  logic valid_s4_q;
  fp_class_e class_s4_q;
  logic signed [IntW-1:0] int_s4_q;
  logic [CoarseW-1:0] coarse_s4_q;
  logic [PartW-1:0] high_high_s4_q, high_low_s4_q, low_high_s4_q, low_low_s4_q;
  logic [PolyW-1:0] poly_s4_q;

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      class_s4_q     <= class_s3_q;
      int_s4_q       <= int_s3_q;
      coarse_s4_q    <= coarse_s3_q;
      high_high_s4_q <= coarse_top[PartW-1-:SliceW] * fine_top[PartW-1-:SliceW];
      high_low_s4_q  <= coarse_top[PartW-1-:SliceW] * fine_top[SliceW-1:0];
      low_high_s4_q  <= coarse_top[SliceW-1:0] * fine_top[PartW-1-:SliceW];
      low_low_s4_q   <= coarse_top[SliceW-1:0] * fine_top[SliceW-1:0];
      poly_s4_q      <= linear + PolyW'(square_term >> 20);
    end
  end

  // Sum 2^(f1+f2) = 2^f1 + 2^f1 (2^f2 - 1). The slice products carry 29, 41 and 53
  // fraction bits.
  logic [PowW-1:0] pow_d;

  logic [ PartW:0] cross_sum;

  assign cross_sum = (PartW + 1)'(high_low_s4_q) + (PartW + 1)'(low_high_s4_q);
  assign pow_d = (PowW'(coarse_s4_q) << 2) + (PowW'(high_high_s4_q) << 3) + PowW'(cross_sum >> 9) +
      PowW'(low_low_s4_q >> 21);

  logic valid_s5_q;
  fp_class_e class_s5_q;
  logic signed [IntW-1:0] int_s5_q;
  logic [PowW-1:0] pow_s5_q;
  logic [PolyW-1:0] poly_s5_q;

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      class_s5_q <= class_s4_q;
      int_s5_q   <= int_s4_q;
      pow_s5_q   <= pow_d;
      poly_s5_q  <= poly_s4_q;
    end
  end

  // Multiply the top of 2^(f1+f2) by 2^f3 - 1 in slices
  logic valid_s6_q;
  fp_class_e class_s6_q;
  logic signed [IntW-1:0] int_s6_q;
  logic [PowW-1:0] pow_s6_q;
  logic [ScalePartW-1:0] scale_high_high_s6_q, scale_high_low_s6_q, scale_low_high_s6_q;

  always_ff @(posedge clk_i) begin
    if (valid_s5_q) begin
      class_s6_q <= class_s5_q;
      int_s6_q <= int_s5_q;
      pow_s6_q <= pow_s5_q;
      scale_high_high_s6_q <= pow_s5_q[PowW-1-:ScaleSliceW] * poly_s5_q[PolyW-1-:SliceW];
      scale_high_low_s6_q <= pow_s5_q[PowW-1-:ScaleSliceW] * poly_s5_q[SliceW-1:0];
      scale_low_high_s6_q <= pow_s5_q[PowW-1-ScaleSliceW-:ScaleSliceW] * poly_s5_q[PolyW-1-:SliceW];
    end
  end

  // Sum 2^f = 2^(f1+f2) + 2^(f1+f2) (2^f3 - 1). The slice products carry 33, 45 and 43
  // fraction bits, and the low-by-low slice is below 2^-33 and left out.
  logic [ResultW-1:0] result_d;

  assign result_d = ResultW'(pow_s6_q) + ResultW'(scale_high_high_s6_q >> 1) +
      ResultW'(scale_high_low_s6_q >> 13) + ResultW'(scale_low_high_s6_q >> 11);

  logic valid_s7_q;
  fp_class_e class_s7_q;
  logic signed [IntW-1:0] int_s7_q;
  logic [ResultW-1:0] result_s7_q;

  always_ff @(posedge clk_i) begin
    if (valid_s6_q) begin
      class_s7_q  <= class_s6_q;
      int_s7_q    <= int_s6_q;
      result_s7_q <= result_d;
    end
  end

  // Round to nearest, scale by 2^n, pack
  localparam int unsigned DropW = FracW - FP32_MAN_W;

  logic [ResultW-1:0] rounded;
  logic carry;
  logic [FP32_MAN_W-1:0] man;
  logic [ExpW-1:0] exp_biased;
  fp32_t result_out_d, result_q;

  assign rounded = result_s7_q + ResultW'(1 << (DropW - 1));
  assign carry = rounded[ResultW-1];
  assign man = carry ? rounded[FracW-:FP32_MAN_W] : rounded[FracW-1-:FP32_MAN_W];
  assign exp_biased = ExpW'(int_s7_q) + ExpW'(FP32_BIAS) + ExpW'(carry);

  always_comb begin
    if (class_s7_q != FP_NORMAL) begin
      result_out_d = fp32_special(class_s7_q, 1'b0);
    end else if (exp_biased >= ExpW'(FP32_EXP_MAX)) begin
      result_out_d = FP32_POS_INF;
    end else begin
      result_out_d = {1'b0, exp_biased[FP32_EXP_W-1:0], man};
    end
  end

  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (valid_s7_q) begin
      result_q <= result_out_d;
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
      valid_q    <= 1'b0;
    end else begin
      valid_s1_q <= valid_i;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
      valid_s6_q <= valid_s5_q;
      valid_s7_q <= valid_s6_q;
      valid_q    <= valid_s7_q;
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandKnown_A, valid_i |-> !$isunknown(x_i))
  `YR_ASSERT(ResultKnown_A, valid_o |-> !$isunknown(result_o))
  // 2^f lies in [1, 2), so the fraction path never loses its leading one
  `YR_ASSERT(FractionInRange_A,
             valid_s7_q |-> class_s7_q != FP_NORMAL || result_s7_q[ResultW-1-:2] == 2'b01)

endmodule
