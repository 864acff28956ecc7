// One-read one-write RAM checker

module ram_1r1w_check #(
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned DEPTH   = 40,
    parameter int unsigned LATENCY = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned reads_o
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PhaseCycles = 300;

  typedef logic [WIDTH-1:0] data_t;

  logic write = 1'b0;
  logic [AddrW-1:0] waddr = '0;
  data_t wdata = '0;
  logic read = 1'b0;
  logic [AddrW-1:0] raddr = '0;
  data_t rdata;
  data_t model[int unsigned];

  yr_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .LATENCY(LATENCY)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(write),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .read_i (read),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  function automatic data_t random_data();
    data_t value;
    logic [31:0] word;
    for (int i = 0; i < WIDTH; i++) begin
      if ((i % 32) == 0) word = $urandom;
      value[i] = word[i%32];
    end
    return value;
  endfunction

  // Compare the held output, advance the read pipe, then drive
  initial begin
    bit expect_valid;
    data_t expect_data;
    bit pending_valid;
    bit pending_known;
    data_t pending_data;
    int unsigned window_base;
    int unsigned window_size;
    int unsigned cycle;
    if (WIDTH * DEPTH > yr_ram_pkg::FLOP_MAX_BITS) begin
      $display("ram_1r1w %0dx%0d: tiled on %s", DEPTH, WIDTH, yr_ram_pkg::pick_regfile(WIDTH, DEPTH
               ).name());
    end else begin
      $display("ram_1r1w %0dx%0d: flops", DEPTH, WIDTH);
    end
    void'($urandom(plusarg_seed() * 7 + WIDTH * DEPTH + LATENCY));
    errors_o = 0;
    reads_o = 0;
    expect_valid = 1'b0;
    pending_valid = 1'b0;
    window_base = 0;
    window_size = DEPTH;
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle++;
      // The array has no reset, so a write presented in reset still lands
      if (!rst_ni) begin
        if (write) begin
          model[int'(waddr)] = wdata;
        end
        expect_valid  = 1'b0;
        pending_valid = 1'b0;
        read  <= 1'b0;
        write <= 1'b0;
        continue;
      end

      if (expect_valid && (rdata !== expect_data)) begin
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
        errors_o++;
      end

      if (LATENCY == 2) begin
        if (pending_valid) begin
          expect_valid = pending_known;
          expect_data  = pending_data;
        end
        pending_valid = 1'b0;
      end
      // A read of the written word returns the old data
      if (read) begin
        bit known;
        data_t value;
        known = model.exists(int'(raddr));
        value = known ? model[int'(raddr)] : '0;
        if (known) reads_o++;
        if (LATENCY == 1) begin
          expect_valid = known;
          expect_data  = value;
        end else begin
          pending_valid = 1'b1;
          pending_known = known;
          pending_data  = value;
        end
      end
      if (write) begin
        model[int'(waddr)] = wdata;
      end

      // Focus on a window part of the time so reads hit written words
      if ((cycle % PhaseCycles) == 0) begin
        window_size = ($urandom_range(1) == 1) ? DEPTH : $urandom_range(8, 1);
        window_base = $urandom_range(DEPTH - window_size);
      end
      read  <= ($urandom_range(3) != 0);
      write <= ($urandom_range(2) != 0);
      raddr <= AddrW'(window_base + $urandom_range(window_size - 1));
      waddr <= AddrW'(window_base + $urandom_range(window_size - 1));
      wdata <= random_data();
    end
  end

endmodule
