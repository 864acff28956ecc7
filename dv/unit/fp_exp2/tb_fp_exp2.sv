// Base-2 exponential testbench

module tb_fp_exp2;
  import yr_fp_pkg::*;
  import fp_tb_pkg::*;

  logic clk, rst_n;
  logic valid_in, valid_out;
  logic [31:0] a, b, result;

  fp_harness #(
      .Op(OP_EXP2),
      .Name("tb_fp_exp2"),
      .Latency(EXP2_LAT),
      .NumRandom(100000),
      .MaxUlp(0.6)
  ) harness (
      .clk_o(clk),
      .rst_no(rst_n),
      .valid_o(valid_in),
      .a_o(a),
      .b_o(b),
      .valid_i(valid_out),
      .result_i(result)
  );

  yr_fp_exp2 dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .x_i(a),
      .valid_o(valid_out),
      .result_o(result)
  );

endmodule
