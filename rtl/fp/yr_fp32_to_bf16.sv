// FP32 to BF16 rounding

`include "yr_assert.svh"

module yr_fp32_to_bf16
  import yr_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t a_i,
    output logic  valid_o,
    output bf16_t result_o
);

  localparam int unsigned DropW = FP32_MAN_W - BF16_MAN_W;
  localparam int unsigned MagW = BF16_EXP_W + BF16_MAN_W;

  fp_class_e a_class;
  logic [MagW-1:0] kept;
  logic [DropW-1:0] dropped;
  logic round_up;
  bf16_t result_d, result_q;
  logic valid_q;

  assign a_class = fp32_class(a_i.exp, a_i.man);
  assign kept = {a_i.exp, a_i.man[FP32_MAN_W-1-:BF16_MAN_W]};
  assign dropped = a_i.man[DropW-1:0];

  // Round to nearest even on the dropped half
  assign round_up = dropped[DropW-1] && (kept[0] || (dropped[DropW-2:0] != '0));

  // A carry out of the mantissa lands in the exponent, and all-ones becomes infinity
  always_comb begin
    unique case (a_class)
      FP_NAN:  result_d = BF16_QNAN;
      FP_ZERO: result_d = {a_i.sign, {MagW{1'b0}}};
      default: result_d = {a_i.sign, kept + MagW'(round_up)};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      result_q <= result_d;
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandKnown_A, valid_i |-> !$isunknown(a_i))
  `YR_ASSERT(ResultKnown_A, valid_o |-> !$isunknown(result_o))

endmodule
