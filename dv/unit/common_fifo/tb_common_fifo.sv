// FIFO unit test

module tb_common_fifo;

  localparam int unsigned NumFifos = 5;
  localparam int unsigned Depths[NumFifos] = '{1, 2, 3, 4, 5};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned PhaseCycles = 700;
  localparam int unsigned ResetAt[2] = '{15000, 27001};

  typedef logic [15:0] data_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned pushes[NumFifos];
  int unsigned fills[NumFifos];

  always #5 clk_i = ~clk_i;

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  // Run, reset twice in mid-traffic, and judge
  initial begin
    $display("tb_common_fifo: seed %0d", plusarg_seed());
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int r = 0; r < 2; r++) begin
      wait (cycle == ResetAt[r]);
      #2 rst_ni = 1'b0;
      $display("tb_common_fifo: reset in traffic at cycle %0d", cycle);
      repeat (2) @(posedge clk_i);
      #2 rst_ni = 1'b1;
    end
    wait (cycle == Cycles);
    for (int i = 0; i < NumFifos; i++) begin
      $display("tb_common_fifo: depth %0d took %0d pushes and was full for %0d cycles", Depths[i],
               pushes[i], fills[i]);
      if ((pushes[i] < Cycles / 8) || (fills[i] == 0)) begin
        $display("FAIL tb_common_fifo: depth %0d saw too little traffic", Depths[i]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS tb_common_fifo");
    end else begin
      $display("FAIL tb_common_fifo: %0d errors", errors);
      $fatal(1, "tb_common_fifo failed");
    end
    $finish;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_common_fifo: watchdog expired");
    end
  end

  for (genvar g = 0; g < NumFifos; g++) begin : g_fifo
    localparam int unsigned Depth = Depths[g];
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic push_valid = 1'b0;
    data_t push_data = '0;
    logic push_ready;
    logic pop_valid;
    data_t pop_data;
    logic pop_ready = 1'b0;
    logic [CountW-1:0] count;
    data_t model[$];

    yr_fifo #(
        .T(data_t),
        .DEPTH(Depth)
    ) u_dut (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(push_valid),
        .push_i(push_data),
        .push_ready_o(push_ready),
        .pop_valid_o(pop_valid),
        .pop_o(pop_data),
        .pop_ready_i(pop_ready),
        .count_o(count)
    );

    // Check against the queue, then drive the next cycle
    initial begin
      int unsigned push_rate;
      int unsigned pop_rate;
      void'($urandom(plusarg_seed() * 17 + g));
      pushes[g] = 0;
      fills[g]  = 0;
      push_rate = 50;
      pop_rate  = 50;
      forever begin
        @(posedge clk_i);
        if (!rst_ni) begin
          model.delete();
          push_valid <= ($urandom_range(1) == 1);
          push_data  <= data_t'($urandom);
          pop_ready  <= ($urandom_range(1) == 1);
          continue;
        end

        if (count != CountW'(model.size())) begin
          $error("fifo %0d: count %0d, model %0d", Depth, count, model.size());
          errors++;
        end
        if (push_ready != (model.size() < Depth)) begin
          $error("fifo %0d: push_ready %0b with %0d entries", Depth, push_ready, model.size());
          errors++;
        end
        if (pop_valid != (model.size() > 0)) begin
          $error("fifo %0d: pop_valid %0b with %0d entries", Depth, pop_valid, model.size());
          errors++;
        end
        if (pop_valid && pop_ready && (model.size() > 0)) begin
          data_t expected;
          expected = model.pop_front();
          if (pop_data !== expected) begin
            $error("fifo %0d: popped %h, expected %h", Depth, pop_data, expected);
            errors++;
          end
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
          pushes[g]++;
        end
        if (model.size() == Depth) begin
          fills[g]++;
        end

        if ((cycle % PhaseCycles) == 0) begin
          push_rate = $urandom_range(100, 5);
          pop_rate  = $urandom_range(100, 5);
        end
        if (!push_valid || push_ready) begin
          push_valid <= ($urandom_range(99) < push_rate);
          push_data  <= data_t'($urandom);
        end
        pop_ready <= ($urandom_range(99) < pop_rate);
      end
    end
  end

endmodule
