// FP32 maximum

`include "yr_assert.svh"

module yr_fp32_max
  import yr_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output logic  valid_o,
    output fp32_t max_o
);

  localparam int unsigned KeyW = $bits(fp32_t);

  fp_class_e class_a, class_b;
  fp32_t a_flush, b_flush;
  logic [KeyW-1:0] key_a, key_b;
  fp32_t max_d, max_q;
  logic valid_q;

  // Flush subnormals to signed zero
  assign class_a = fp32_class(a_i.exp, a_i.man);
  assign class_b = fp32_class(b_i.exp, b_i.man);
  assign a_flush = (class_a == FP_ZERO) ? fp32_special(FP_ZERO, a_i.sign) : a_i;
  assign b_flush = (class_b == FP_ZERO) ? fp32_special(FP_ZERO, b_i.sign) : b_i;

  // Map to an unsigned total order in which -0 sits just below +0
  assign key_a   = a_flush.sign ? {1'b0, ~a_flush[KeyW-2:0]} : {1'b1, a_flush[KeyW-2:0]};
  assign key_b   = b_flush.sign ? {1'b0, ~b_flush[KeyW-2:0]} : {1'b1, b_flush[KeyW-2:0]};

  always_comb begin
    if (class_a == FP_NAN || class_b == FP_NAN) begin
      max_d = FP32_QNAN;
    end else if (key_b > key_a) begin
      max_d = b_flush;
    end else begin
      max_d = a_flush;
    end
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
      max_q <= max_d;
    end
  end

  assign valid_o = valid_q;
  assign max_o   = max_q;

  `YR_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `YR_ASSERT(OperandsKnown_A, valid_i |-> !$isunknown({a_i, b_i}))
  `YR_ASSERT(MaxKnown_A, valid_o |-> !$isunknown(max_o))

endmodule
