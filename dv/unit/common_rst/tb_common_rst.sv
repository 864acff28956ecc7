// Reset synchronizer unit test

module tb_common_rst;

  localparam int unsigned Resets = 200;
  localparam int unsigned Watchdog = 20000;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic rst_no;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk_i = ~clk_i;

  yr_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  task automatic check(input logic expected, input string what);
    if (rst_no !== expected) begin
      $error("rst_sync: %s, rst_no %b", what, rst_no);
      errors++;
    end
  endtask

  // Assert and release at random phases, counting edges to release
  initial begin
    $display("tb_common_rst: seed %0d", plusarg_seed());
    void'($urandom(plusarg_seed()));
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    #1;
    check(1'b0, "not held at start");
    for (int r = 0; r < Resets; r++) begin
      int unsigned low_edges;
      low_edges = $urandom_range(4);
      repeat (low_edges) begin
        @(posedge clk_i);
        #1 check(1'b0, "released while rst_ni low");
      end
      @(posedge clk_i);
      #($urandom_range(8, 1));
      rst_ni = 1'b1;
      #0 check(1'b0, "released without a clock edge");
      @(posedge clk_i);
      #1 check(1'b0, "released after one edge");
      @(posedge clk_i);
      #1 check(1'b1, "not released after two edges");
      repeat ($urandom_range(5) + 1) @(posedge clk_i);
      #($urandom_range(8, 1));
      rst_ni = 1'b0;
      #1 check(1'b0, "not cleared at once");
    end
    if (errors == 0) begin
      $display("PASS tb_common_rst: %0d resets", Resets);
    end else begin
      $display("FAIL tb_common_rst: %0d errors", errors);
      $fatal(1, "tb_common_rst failed");
    end
    $finish;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_common_rst: watchdog expired");
    end
  end

endmodule
