// RAM wrapper unit test

module tb_common_ram;

  localparam int unsigned NumChecks = 9;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned ResetAt = 12007;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors[NumChecks];
  int unsigned reads[NumChecks];
  string names[NumChecks] = '{
      "1p 40x16 flops",
      "1p 64x24 flops latency 2",
      "1p 600x72 tiled",
      "1p 1024x64 tiled latency 2",
      "1r1w 64x16 flops",
      "1r1w 200x70 tiled",
      "1r1w 300x100 tiled latency 2",
      "1r1w 128x64 tiled one row",
      "1p 4096x12 tiled in rows"
  };

  always #5 clk_i = ~clk_i;

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  ram_1p_check #(
      .WIDTH  (16),
      .DEPTH  (40),
      .LATENCY(1)
  ) u_1p_flops (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[0]),
      .reads_o(reads[0])
  );

  ram_1p_check #(
      .WIDTH  (24),
      .DEPTH  (64),
      .LATENCY(2)
  ) u_1p_flops_l2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[1]),
      .reads_o(reads[1])
  );

  ram_1p_check #(
      .WIDTH  (72),
      .DEPTH  (600),
      .LATENCY(1)
  ) u_1p_tiled (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[2]),
      .reads_o(reads[2])
  );

  ram_1p_check #(
      .WIDTH  (64),
      .DEPTH  (1024),
      .LATENCY(2)
  ) u_1p_tiled_l2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[3]),
      .reads_o(reads[3])
  );

  ram_1r1w_check #(
      .WIDTH  (16),
      .DEPTH  (64),
      .LATENCY(1)
  ) u_1r1w_flops (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[4]),
      .reads_o(reads[4])
  );

  ram_1r1w_check #(
      .WIDTH  (70),
      .DEPTH  (200),
      .LATENCY(1)
  ) u_1r1w_tiled (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[5]),
      .reads_o(reads[5])
  );

  ram_1r1w_check #(
      .WIDTH  (100),
      .DEPTH  (300),
      .LATENCY(2)
  ) u_1r1w_tiled_l2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[6]),
      .reads_o(reads[6])
  );

  // One macro deep, so the row select is a constant
  ram_1r1w_check #(
      .WIDTH  (64),
      .DEPTH  (128),
      .LATENCY(1)
  ) u_1r1w_one_row (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[7]),
      .reads_o(reads[7])
  );

  // Two macros deep, as the free lists' link RAMs
  ram_1p_check #(
      .WIDTH  (12),
      .DEPTH  (4096),
      .LATENCY(1)
  ) u_1p_rows (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .errors_o(errors[8]),
      .reads_o(reads[8])
  );

  // Run, reset once in mid-traffic, and judge
  initial begin
    int unsigned total;
    $display("tb_common_ram: seed %0d", plusarg_seed());
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == ResetAt);
    #2 rst_ni = 1'b0;
    $display("tb_common_ram: reset in traffic at cycle %0d", cycle);
    repeat (2) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == Cycles);
    total = 0;
    for (int i = 0; i < NumChecks; i++) begin
      if ((errors[i] == 0) && (reads[i] >= Cycles / 8)) begin
        $display("PASS %s: %0d reads checked", names[i], reads[i]);
      end else begin
        $display("FAIL %s: %0d errors, %0d reads checked", names[i], errors[i], reads[i]);
        total++;
      end
    end
    if (total == 0) begin
      $display("PASS tb_common_ram");
    end else begin
      $fatal(1, "tb_common_ram failed");
    end
    $finish;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_common_ram: watchdog expired");
    end
  end

endmodule
