// Floating-point formats and latencies

package yr_fp_pkg;

  // Calling a package function makes the linter count every constant here as
  // unused in each module that leaves some of them untouched.
  /* verilator lint_off UNUSEDPARAM */

  // Pipeline depths in cycles, valid_i to valid_o
  localparam int unsigned BF16_MUL_LAT = 2;
  localparam int unsigned FP32_BF16_MUL_LAT = 4;
  localparam int unsigned FP32_ADD_LAT = 4;
  localparam int unsigned FP32_MUL_LAT = 5;
  localparam int unsigned FP32_MAX_LAT = 1;
  localparam int unsigned EXP2_LAT = 8;
  localparam int unsigned RECIP_LAT = 10;
  localparam int unsigned TO_BF16_LAT = 1;

  // FP32 fields
  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned FP32_MAN_W = 23;
  localparam int unsigned FP32_SIG_W = FP32_MAN_W + 1;
  localparam int unsigned FP32_BIAS = 127;
  localparam logic [FP32_EXP_W-1:0] FP32_EXP_MAX = 8'hff;

  // BF16 fields
  localparam int unsigned BF16_EXP_W = 8;
  localparam int unsigned BF16_MAN_W = 7;
  localparam int unsigned BF16_SIG_W = BF16_MAN_W + 1;
  localparam logic [BF16_EXP_W-1:0] BF16_EXP_MAX = 8'hff;

  // Significand products and their exponents before normalization
  localparam int unsigned FP32_PROD_W = 2 * FP32_SIG_W;
  localparam int unsigned FP32_PROD_EXP_W = FP32_EXP_W + 2;

  typedef struct packed {
    logic                  sign;
    logic [FP32_EXP_W-1:0] exp;
    logic [FP32_MAN_W-1:0] man;
  } fp32_t;

  typedef struct packed {
    logic                  sign;
    logic [BF16_EXP_W-1:0] exp;
    logic [BF16_MAN_W-1:0] man;
  } bf16_t;

  // Canonical quiet NaN and other fixed encodings
  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;
  localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;
  localparam logic [31:0] FP32_POS_INF = 32'h7f80_0000;
  localparam logic [31:0] FP32_MAX_FINITE = 32'h7f7f_ffff;
  localparam logic [31:0] FP32_ONE = 32'h3f80_0000;

  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    FP_NORMAL,
    FP_ZERO,
    FP_INF,
    FP_NAN
  } fp_class_e;

  // Subnormal encodings classify as zero, so every unit flushes its inputs
  function automatic fp_class_e fp32_class(logic [FP32_EXP_W-1:0] exp, logic [FP32_MAN_W-1:0] man);
    if (exp == '0) return FP_ZERO;
    if (exp != FP32_EXP_MAX) return FP_NORMAL;
    return (man == '0) ? FP_INF : FP_NAN;
  endfunction

  function automatic fp_class_e bf16_class(logic [BF16_EXP_W-1:0] exp, logic [BF16_MAN_W-1:0] man);
    if (exp == '0) return FP_ZERO;
    if (exp != BF16_EXP_MAX) return FP_NORMAL;
    return (man == '0) ? FP_INF : FP_NAN;
  endfunction

  function automatic fp_class_e fp_product_class(fp_class_e a, fp_class_e b);
    if (a == FP_NAN || b == FP_NAN || (a == FP_INF && b == FP_ZERO) ||
        (a == FP_ZERO && b == FP_INF)) begin
      return FP_NAN;
    end
    if (a == FP_INF || b == FP_INF) return FP_INF;
    if (a == FP_ZERO || b == FP_ZERO) return FP_ZERO;
    return FP_NORMAL;
  endfunction

  // Encode a zero, infinity or NaN result
  function automatic fp32_t fp32_special(fp_class_e cls, logic sign);
    fp32_t result;
    unique case (cls)
      FP_INF:  result = FP32_POS_INF | {sign, 31'b0};
      FP_NAN:  result = FP32_QNAN;
      default: result = {sign, 31'b0};
    endcase
    return result;
  endfunction

  // Largest finite magnitude in place of an overflow, for the saturating forms of the units
  function automatic fp32_t fp32_saturate(fp32_t value, fp_class_e cls);
    if (cls == FP_NORMAL && value.exp == FP32_EXP_MAX) return FP32_MAX_FINITE | {value.sign, 31'b0};
    return value;
  endfunction

  // Round a significand product in [1, 4), with its binary point below the top two bits,
  // to nearest even. Underflow is judged before rounding and overflow after it.
  // Product normalized by one bit, with its rounding decided but not applied
  typedef struct packed {
    fp_class_e cls;
    logic signed [FP32_PROD_EXP_W-1:0] exp;
    logic [FP32_MAN_W-1:0] man;
    logic round_up;
  } fp32_round_t;

  function automatic fp32_round_t fp32_round_decide(fp_class_e cls,
                                                    logic signed [FP32_PROD_EXP_W-1:0] exp,
                                                    logic [FP32_PROD_W-1:0] prod);
    fp32_round_t result;
    logic carry, guard, sticky;

    carry = prod[FP32_PROD_W-1];
    result.exp = exp + $signed(FP32_PROD_EXP_W'(carry));
    if (carry) begin
      result.man = prod[FP32_PROD_W-2-:FP32_MAN_W];
      guard      = prod[FP32_PROD_W-2-FP32_MAN_W];
      sticky     = prod[FP32_PROD_W-3-FP32_MAN_W:0] != '0;
    end else begin
      result.man = prod[FP32_PROD_W-3-:FP32_MAN_W];
      guard      = prod[FP32_PROD_W-3-FP32_MAN_W];
      sticky     = prod[FP32_PROD_W-4-FP32_MAN_W:0] != '0;
    end
    result.round_up = guard & (sticky | result.man[0]);

    // Flush a result below the normal range to zero
    result.cls = (cls == FP_NORMAL && result.exp <= 0) ? FP_ZERO : cls;
    return result;
  endfunction

  function automatic fp32_t fp32_round_pack(fp32_round_t value, logic sign);
    logic [FP32_MAN_W:0] rounded;
    logic signed [FP32_PROD_EXP_W-1:0] exp_round;

    rounded   = {1'b0, value.man} + (FP32_MAN_W + 1)'(value.round_up);
    exp_round = value.exp + $signed(FP32_PROD_EXP_W'(rounded[FP32_MAN_W]));

    if (value.cls != FP_NORMAL) return fp32_special(value.cls, sign);
    if (exp_round >= $signed(FP32_PROD_EXP_W'(FP32_EXP_MAX))) return fp32_special(FP_INF, sign);
    return {sign, exp_round[FP32_EXP_W-1:0], rounded[FP32_MAN_W-1:0]};
  endfunction

endpackage
