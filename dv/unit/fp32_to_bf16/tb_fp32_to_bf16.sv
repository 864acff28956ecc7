// FP32 to BF16 rounding testbench

module tb_fp32_to_bf16;
  import yr_fp_pkg::*;
  import fp_tb_pkg::*;

  logic clk, rst_n;
  logic valid_in, valid_out;
  logic [31:0] a, b, result;

  fp_harness #(
      .Op(OP_TO_BF16),
      .Name("tb_fp32_to_bf16"),
      .Latency(TO_BF16_LAT)
  ) harness (
      .clk_o(clk),
      .rst_no(rst_n),
      .valid_o(valid_in),
      .a_o(a),
      .b_o(b),
      .valid_i(valid_out),
      .result_i(result)
  );

  yr_fp32_to_bf16 dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .a_i(a),
      .valid_o(valid_out),
      .result_o(result[15:0])
  );

  assign result[31:16] = '0;

endmodule
