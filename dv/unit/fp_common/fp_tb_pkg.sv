// Floating-point testbench support

package fp_tb_pkg;

  typedef enum int {
    OP_ADD,
    OP_MUL,
    OP_BF16_MUL,
    OP_FP32_BF16_MUL,
    OP_MAX,
    OP_TO_BF16,
    OP_EXP2,
    OP_RECIP
  } fp_op_e;

  import "DPI-C" function int unsigned fp_ref_eval(
    input int op,
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function real fp_ref_ulp_error(
    input int op,
    input int unsigned x,
    input int unsigned got
  );
  import "DPI-C" function int unsigned fp_ref_from_real(input real value);
  import "DPI-C" function real fp_ref_to_real(input int unsigned bits);

  localparam int unsigned NumEdge32 = 33;
  localparam logic [31:0] Edge32[NumEdge32] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807f_ffff,
      32'h0040_0000,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h00ff_ffff,
      32'h0100_0000,
      32'h7f7f_ffff,
      32'hff7f_ffff,
      32'h7f00_0000,
      32'h7f80_0000,
      32'hff80_0000,
      32'h7fc0_0000,
      32'hffc0_0001,
      32'h7f80_0001,
      32'h7fbf_ffff,
      32'h3f80_0000,
      32'hbf80_0000,
      32'h3f80_0001,
      32'h3f7f_ffff,
      32'h3fff_ffff,
      32'h4b00_0000,
      32'h3380_0000,
      32'h3400_0000,
      32'h1f80_0000,
      32'h5f80_0000,
      32'hc2fc_0000,
      // Products that round up to the smallest normal, and so must flush
      32'h2000_0001,
      32'h1fff_fffe,
      32'h1ffe_03f8
  };

  localparam int unsigned NumEdge16 = 21;
  localparam logic [15:0] Edge16[NumEdge16] = '{
      16'h0000,
      16'h8000,
      16'h0001,
      16'h807f,
      16'h0080,
      16'h8080,
      16'h0081,
      16'h7f7f,
      16'hff7f,
      16'h7f00,
      16'h7f80,
      16'hff80,
      16'h7fc0,
      16'hffc1,
      16'h7f81,
      16'h3f80,
      16'hbf80,
      16'h3f81,
      16'h3fff,
      16'h1f80,
      16'h2001
  };

  // Range limits of exp2: -126, -127, -149, -150, 127, 128 and their neighbours
  localparam int unsigned NumExp2Edge = 26;
  localparam logic [31:0] Exp2Edge[NumExp2Edge] = '{
      32'hc2fc_0000,
      32'hc2fc_0001,
      32'hc2fb_ffff,
      32'hc2fe_0000,
      32'hc315_0000,
      32'hc316_0000,
      32'hc316_0001,
      32'hc317_0000,
      32'h42fe_0000,
      32'h42ff_ffff,
      32'h4300_0000,
      32'h4300_0001,
      32'h8040_0000,
      32'hb380_0000,
      32'h3380_0000,
      32'hb300_0000,
      32'hbf00_0000,
      32'hbf7f_ffff,
      32'hc2c8_0000,
      32'hb000_0000,
      32'haf80_0000,
      32'ha000_0000,
      32'h2f80_0000,
      32'hc2fd_ffff,
      32'hc280_0001,
      32'h3f00_0001
  };

  // Reciprocals at the flush limit 2^126, powers of two, and the softmax range ends
  localparam int unsigned NumRecipEdge = 20;
  localparam logic [31:0] RecipEdge[NumRecipEdge] = '{
      32'h7e80_0000,
      32'h7e80_0001,
      32'h7e7f_ffff,
      32'hfe80_0000,
      32'hfe80_0001,
      32'h7eff_ffff,
      32'h0080_0001,
      32'h8080_0000,
      32'h3fff_ffff,
      32'h4000_0000,
      32'h4000_0001,
      32'h4780_0000,
      32'h477f_ffff,
      32'h3fc0_0000,
      32'h3faa_aaab,
      32'h4040_0000,
      32'h3f81_0000,
      32'h3f80_8000,
      32'hbf80_0001,
      32'h4b7f_ffff
  };

  // Power-of-two probabilities are avoided so that every pattern stays reachable
  function automatic logic [31:0] random_fp32();
    logic [31:0] value = $urandom();
    unique case ($urandom_range(
        9
    ))
      0: value = Edge32[$urandom_range(NumEdge32-1)];
      1, 2: begin
        // Few mantissa bits set, which makes exact ties likely
        value[22:0] = '0;
        repeat ($urandom_range(3)) value[$urandom_range(22)] = 1'b1;
      end
      default: ;
    endcase
    return value;
  endfunction

  // An operand whose exponent is close to the reference, for cancellation and ties
  function automatic logic [31:0] near_fp32(logic [31:0] ref_value);
    logic [31:0] value = random_fp32();
    int offset;
    unique case ($urandom_range(
        3
    ))
      0: offset = 0;
      1: offset = int'($urandom_range(6)) - 3;
      2: offset = int'($urandom_range(4)) + 22;
      default: offset = -(int'($urandom_range(4)) + 22);
    endcase
    value[30:23] = 8'(int'(ref_value[30:23]) + offset);
    if ($urandom_range(3) == 0) value[22:0] = ref_value[22:0] ^ (23'(1) << $urandom_range(22));
    return value;
  endfunction

  function automatic logic [15:0] random_bf16();
    logic [15:0] value = 16'($urandom());
    if ($urandom_range(7) == 0) value = Edge16[$urandom_range(NumEdge16-1)];
    return value;
  endfunction

  // An exponent for b that puts the product near underflow or overflow, or in range
  function automatic logic [7:0] product_exp(logic [7:0] exp_a);
    int target;
    unique case ($urandom_range(
        5
    ))
      0: target = 127 - int'(exp_a) + int'($urandom_range(4)) - 2;
      1: target = 381 - int'(exp_a) + int'($urandom_range(4)) - 2;
      default: target = 127 + int'($urandom_range(120)) - 60;
    endcase
    return 8'(target);
  endfunction

  function automatic logic [31:0] random_exp2_arg();
    unique case ($urandom_range(
        9
    ))
      0: return Edge32[$urandom_range(NumEdge32-1)];
      1: return fp_ref_from_real(-126.0 - real'($urandom()) / 4294967296.0 * 24.0);
      2: return fp_ref_from_real(real'($urandom()) / 4294967296.0 * 128.0);
      3: return {1'b1, 8'($urandom_range(126)), 23'($urandom())};
      4: return {1'b0, 8'($urandom_range(133)), 23'($urandom())};
      5: return $urandom();
      default: return fp_ref_from_real(-150.0 * real'($urandom()) / 4294967296.0);
    endcase
  endfunction

  function automatic logic [31:0] random_recip_arg();
    unique case ($urandom_range(
        9
    ))
      0: return Edge32[$urandom_range(NumEdge32-1)];
      1: return {$urandom_range(1) == 1, 8'($urandom_range(3) + 251), 23'($urandom())};
      2: return {$urandom_range(1) == 1, 8'($urandom_range(255)), 23'(0)};
      3, 4: return $urandom();
      default: return {1'b0, 8'(127 + $urandom_range(16)), 23'($urandom())};
    endcase
  endfunction

  function automatic void random_operands(fp_op_e op, output logic [31:0] a, output logic [31:0] b);
    a = random_fp32();
    b = random_fp32();
    unique case (op)
      OP_ADD, OP_MAX: if ($urandom_range(1) == 1) b = near_fp32(a);
      OP_MUL: if ($urandom_range(1) == 1) b[30:23] = product_exp(a[30:23]);
      OP_BF16_MUL: begin
        a = {16'b0, random_bf16()};
        b = {16'b0, random_bf16()};
        if ($urandom_range(1) == 1) b[14:7] = product_exp(a[14:7]);
      end
      OP_FP32_BF16_MUL: begin
        b = {16'b0, random_bf16()};
        if ($urandom_range(1) == 1) b[14:7] = product_exp(a[30:23]);
      end
      OP_TO_BF16: begin
        // Ties, and values that round up into the exponent
        if ($urandom_range(3) == 0) a[15:0] = 16'h8000;
        if ($urandom_range(7) == 0) a[30:16] = 15'h7f7f;
        if ($urandom_range(7) == 0) a[22:16] = 7'h7f;
      end
      OP_EXP2: a = random_exp2_arg();
      OP_RECIP: a = random_recip_arg();
      default: ;
    endcase
  endfunction

  // Directed operands: every pair of edge values, or every edge value alone
  function automatic int unsigned directed_count(fp_op_e op);
    unique case (op)
      OP_BF16_MUL: return NumEdge16 * NumEdge16;
      OP_FP32_BF16_MUL: return NumEdge32 * NumEdge16;
      OP_TO_BF16: return NumEdge32;
      OP_EXP2: return NumEdge32 + NumExp2Edge;
      OP_RECIP: return NumEdge32 + NumRecipEdge;
      default: return NumEdge32 * NumEdge32;
    endcase
  endfunction

  function automatic void directed_operands(fp_op_e op, int unsigned index, output logic [31:0] a,
                                            output logic [31:0] b);
    unique case (op)
      OP_BF16_MUL: begin
        a = {16'b0, Edge16[index/NumEdge16]};
        b = {16'b0, Edge16[index%NumEdge16]};
      end
      OP_FP32_BF16_MUL: begin
        a = Edge32[index/NumEdge16];
        b = {16'b0, Edge16[index%NumEdge16]};
      end
      OP_TO_BF16, OP_EXP2, OP_RECIP: begin
        if (index < NumEdge32) a = Edge32[index];
        else if (op == OP_EXP2) a = Exp2Edge[index-NumEdge32];
        else a = RecipEdge[index-NumEdge32];
        b = '0;
      end
      default: begin
        a = Edge32[index/NumEdge32];
        b = Edge32[index%NumEdge32];
      end
    endcase
  endfunction

  function automatic bit is_approximate(fp_op_e op);
    return op == OP_EXP2 || op == OP_RECIP;
  endfunction

  // The range each approximate function sees in softmax
  function automatic bit in_softmax_range(fp_op_e op, logic [31:0] x);
    real value = fp_ref_to_real(x);
    if (op == OP_EXP2) return value >= -150.0 && value <= 0.0;
    return value >= 1.0 && value <= 65536.0;
  endfunction

endpackage
