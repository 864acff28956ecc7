// FP32 adder testbench

module tb_fp32_add;
  import yr_fp_pkg::*;
  import fp_tb_pkg::*;

  logic clk, rst_n;
  logic valid_in, valid_out;
  logic [31:0] a, b, sum;

  fp_harness #(
      .Op(OP_ADD),
      .Name("tb_fp32_add"),
      .Latency(FP32_ADD_LAT)
  ) harness (
      .clk_o(clk),
      .rst_no(rst_n),
      .valid_o(valid_in),
      .a_o(a),
      .b_o(b),
      .valid_i(valid_out),
      .result_i(sum)
  );

  yr_fp32_add dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .a_i(a),
      .b_i(b),
      .valid_o(valid_out),
      .sum_o(sum)
  );

endmodule
