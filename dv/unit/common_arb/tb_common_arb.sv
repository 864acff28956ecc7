// Arbiter unit test

module tb_common_arb;

  localparam int unsigned N = 5;
  localparam int unsigned IdxW = $clog2(N);
  localparam int unsigned Cycles = 30000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned ResetAt = 20011;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned accepts = 0;
  int unsigned max_wait = 0;

  logic [N-1:0] rr_req = '0;
  logic rr_accept = 1'b0;
  logic [N-1:0] rr_gnt;
  logic [IdxW-1:0] rr_idx;
  logic [N-1:0] prio_req = '0;
  logic [N-1:0] prio_gnt;
  logic [IdxW-1:0] prio_idx;
  logic prio_any;
  logic single_req = 1'b0;
  logic single_accept = 1'b0;
  logic single_rr_gnt;
  logic single_rr_idx;
  logic single_prio_gnt;
  logic single_prio_idx;
  logic single_prio_any;

  always #5 clk_i = ~clk_i;

  yr_arb_rr #(
      .N(N)
  ) u_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(rr_req),
      .accept_i(rr_accept),
      .gnt_o(rr_gnt),
      .gnt_idx_o(rr_idx)
  );

  yr_arb_prio #(
      .N(N)
  ) u_prio (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(prio_req),
      .gnt_o(prio_gnt),
      .gnt_idx_o(prio_idx),
      .any_o(prio_any)
  );

  yr_arb_rr #(
      .N(1)
  ) u_single_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(single_req),
      .accept_i(single_accept),
      .gnt_o(single_rr_gnt),
      .gnt_idx_o(single_rr_idx)
  );

  yr_arb_prio #(
      .N(1)
  ) u_single_prio (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(single_req),
      .gnt_o(single_prio_gnt),
      .gnt_idx_o(single_prio_idx),
      .any_o(single_prio_any)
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
    $display("tb_common_arb: seed %0d", plusarg_seed());
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == ResetAt);
    #2 rst_ni = 1'b0;
    $display("tb_common_arb: reset in traffic at cycle %0d", cycle);
    @(posedge clk_i);
    #2 rst_ni = 1'b1;
    wait (cycle == Cycles);
    $display("tb_common_arb: %0d round-robin grants taken, longest wait %0d grants", accepts,
             max_wait);
    if (accepts < Cycles / 4) begin
      $display("FAIL tb_common_arb: too few grants taken");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_common_arb");
    end else begin
      $display("FAIL tb_common_arb: %0d errors", errors);
      $fatal(1, "tb_common_arb failed");
    end
    $finish;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_common_arb: watchdog expired");
    end
  end

  // Check both arbiters, then drive the next cycle
  initial begin
    int unsigned pointer;
    int unsigned waits[N];
    int unsigned req_rate;
    int unsigned accept_rate;
    void'($urandom(plusarg_seed()));
    pointer = 0;
    req_rate = 50;
    accept_rate = 50;
    foreach (waits[i]) waits[i] = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        pointer = 0;
        foreach (waits[i]) waits[i] = 0;
        rr_req <= '0;
        prio_req <= '0;
        rr_accept <= 1'b0;
        single_req <= 1'b0;
        single_accept <= 1'b0;
        continue;
      end

      // Round robin: first request at or after the pointer
      begin
        int expected;
        expected = -1;
        for (int k = 0; k < N; k++) begin
          int i;
          i = (pointer + k) % N;
          if ((expected < 0) && rr_req[i]) begin
            expected = i;
          end
        end
        if (expected < 0) begin
          if (rr_gnt != '0) begin
            $error("rr: grant %b without request", rr_gnt);
            errors++;
          end
        end else if ((rr_gnt != (N'(1) << expected)) || (rr_idx != IdxW'(expected))) begin
          $error("rr: req %b pointer %0d gave %b/%0d, expected %0d", rr_req, pointer, rr_gnt,
                 rr_idx, expected);
          errors++;
        end
        if (rr_accept && (expected >= 0)) begin
          accepts++;
          for (int i = 0; i < N; i++) begin
            if (i == expected) begin
              waits[i] = 0;
            end else if (rr_req[i]) begin
              waits[i]++;
              if (waits[i] > max_wait) max_wait = waits[i];
              if (waits[i] >= N) begin
                $error("rr: requester %0d passed over %0d times", i, waits[i]);
                errors++;
              end
            end
          end
          pointer = (expected + 1) % N;
        end
      end

      // Fixed priority: lowest index wins
      begin
        int expected;
        expected = -1;
        for (int i = N - 1; i >= 0; i--) begin
          if (prio_req[i]) expected = i;
        end
        if (prio_any != (expected >= 0)) begin
          $error("prio: any %0b for req %b", prio_any, prio_req);
          errors++;
        end
        if (expected < 0) begin
          if (prio_gnt != '0) begin
            $error("prio: grant %b without request", prio_gnt);
            errors++;
          end
        end else if ((prio_gnt != (N'(1) << expected)) || (prio_idx != IdxW'(expected))) begin
          $error("prio: req %b gave %b/%0d, expected %0d", prio_req, prio_gnt, prio_idx, expected);
          errors++;
        end
      end

      // One requester
      if ((single_rr_gnt != single_req) || (single_prio_gnt != single_req) ||
          (single_prio_any != single_req) || single_rr_idx || single_prio_idx) begin
        $error("single: req %0b gave rr %0b prio %0b", single_req, single_rr_gnt, single_prio_gnt);
        errors++;
      end

      // Requests stay up until granted, like a real client
      if ((cycle % PhaseCycles) == 0) begin
        req_rate = $urandom_range(100, 10);
        accept_rate = $urandom_range(100, 20);
      end
      begin
        logic [N-1:0] next_req;
        logic next_accept;
        logic next_single;
        for (int i = 0; i < N; i++) begin
          if (rr_req[i] && !(rr_accept && rr_gnt[i])) begin
            next_req[i] = 1'b1;
          end else begin
            next_req[i] = ($urandom_range(99) < req_rate);
          end
        end
        next_accept = (next_req != '0) && ($urandom_range(99) < accept_rate);
        rr_req <= next_req;
        rr_accept <= next_accept;
        prio_req <= N'($urandom);
        next_single = ($urandom_range(1) == 1);
        single_req <= next_single;
        single_accept <= next_single && ($urandom_range(1) == 1);
      end
    end
  end

endmodule
