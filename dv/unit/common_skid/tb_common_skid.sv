// Skid slice unit test

module tb_common_skid;

  localparam int unsigned Cycles = 30000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned ResetAt = 12345;

  typedef logic [31:0] data_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned transfers = 0;
  int unsigned streaming = 0;
  int unsigned streamed = 0;

  logic in_valid = 1'b0;
  data_t in_data = '0;
  logic in_ready;
  logic out_valid;
  data_t out_data;
  logic out_ready = 1'b0;
  data_t model[$];

  always #5 clk_i = ~clk_i;

  yr_skid #(
      .T(data_t)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid),
      .in_i(in_data),
      .in_ready_o(in_ready),
      .out_valid_o(out_valid),
      .out_o(out_data),
      .out_ready_i(out_ready)
  );

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  // Run, reset once in mid-traffic, and judge
  initial begin
    $display("tb_common_skid: seed %0d", plusarg_seed());
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == ResetAt);
    #2 rst_ni = 1'b0;
    $display("tb_common_skid: reset in traffic at cycle %0d", cycle);
    @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == Cycles);
    $display("tb_common_skid: %0d transfers, %0d of %0d streaming cycles moved data", transfers,
             streamed, streaming);
    if (transfers < Cycles / 4) begin
      $display("FAIL tb_common_skid: too little traffic");
      errors++;
    end
    if ((streaming == 0) || (streamed != streaming)) begin
      $display("FAIL tb_common_skid: throughput below one transfer per cycle");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_common_skid");
    end else begin
      $display("FAIL tb_common_skid: %0d errors", errors);
      $fatal(1, "tb_common_skid failed");
    end
    $finish;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_common_skid: watchdog expired");
    end
  end

  // Check against the queue, then drive the next cycle
  initial begin
    int unsigned in_rate;
    int unsigned out_rate;
    bit was_streaming;
    void'($urandom(plusarg_seed()));
    in_rate = 50;
    out_rate = 50;
    was_streaming = 1'b0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        model.delete();
        in_valid  <= ($urandom_range(1) == 1);
        in_data   <= data_t'($urandom);
        out_ready <= ($urandom_range(1) == 1);
        was_streaming = 1'b0;
        continue;
      end

      if (out_valid != (model.size() > 0)) begin
        $error("skid: out_valid %0b with %0d held", out_valid, model.size());
        errors++;
      end
      if (in_ready != (model.size() < 2)) begin
        $error("skid: in_ready %0b with %0d held", in_ready, model.size());
        errors++;
      end
      if (out_valid && out_ready && (model.size() > 0)) begin
        data_t expected;
        expected = model.pop_front();
        transfers++;
        if (out_data !== expected) begin
          $error("skid: out %h, expected %h", out_data, expected);
          errors++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      // Count steady streaming cycles once the pipe is primed
      if (was_streaming && in_valid && out_ready) begin
        streaming++;
        if (in_ready && out_valid) begin
          streamed++;
        end
      end
      was_streaming = in_valid && out_ready && in_ready && out_valid;

      if ((cycle % PhaseCycles) == 0) begin
        in_rate  = $urandom_range(100, 10);
        out_rate = $urandom_range(100, 10);
      end
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < in_rate);
        in_data  <= data_t'($urandom);
      end
      out_ready <= ($urandom_range(99) < out_rate);
    end
  end

endmodule
