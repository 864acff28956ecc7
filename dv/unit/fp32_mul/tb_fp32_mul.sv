// FP32 multiplier testbench

module tb_fp32_mul;
  import yr_fp_pkg::*;
  import fp_tb_pkg::*;

  logic clk, rst_n;
  logic valid_in, valid_out;
  logic [31:0] a, b, product;

  fp_harness #(
      .Op(OP_MUL),
      .Name("tb_fp32_mul"),
      .Latency(FP32_MUL_LAT)
  ) harness (
      .clk_o(clk),
      .rst_no(rst_n),
      .valid_o(valid_in),
      .a_o(a),
      .b_o(b),
      .valid_i(valid_out),
      .result_i(product)
  );

  yr_fp32_mul dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .a_i(a),
      .b_i(b),
      .valid_o(valid_out),
      .product_o(product)
  );

endmodule
