// Per-context row RAM

module yr_ctx_ram
  import yr_pkg::*;
#(
    parameter int unsigned WIDTH = ROW_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 rd_valid_i,
    input  ctx_t                 rd_ctx_i,
    input  row_idx_t             rd_row_i,
    output logic     [WIDTH-1:0] rd_data_o,

    input  logic                 wr_valid_i,
    input  ctx_t                 wr_ctx_i,
    input  row_idx_t             wr_row_i,
    input  logic     [WIDTH-1:0] wr_data_i,
    output logic                 wr_ready_o
);
  `include "yr_assert.svh"

  logic [NUM_CONTEXTS-1:0][WIDTH-1:0] rdata;
  ctx_t rd_ctx_q;
  logic run_q;

  // Hold the ports off in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Give the stream read priority over a write to the same context
  assign wr_ready_o = run_q && !(rd_valid_i && (rd_ctx_i == wr_ctx_i));

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx
    logic read;
    logic write;

    assign read  = rd_valid_i && (rd_ctx_i == ctx_t'(c));
    assign write = wr_valid_i && wr_ready_o && (wr_ctx_i == ctx_t'(c));

    yr_ram_1p #(
        .WIDTH  (WIDTH),
        .DEPTH  (MAX_ROWS),
        .LATENCY(CTX_RAM_LAT)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (read || write),
        .write_i(write),
        .addr_i (read ? rd_row_i : wr_row_i),
        .wdata_i(wr_data_i),
        .rdata_o(rdata[c])
    );
  end

  // Select the context that was read
  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_ctx_q <= rd_ctx_i;
    end
  end

  assign rd_data_o = rdata[rd_ctx_q];

  `YR_ASSERT_KNOWN(rd_valid_known_a, rd_valid_i)
  `YR_ASSERT_KNOWN(wr_valid_known_a, wr_valid_i)
  `YR_ASSERT_STABLE(wr_stable_a, wr_valid_i, wr_ready_o, {wr_ctx_i, wr_row_i, wr_data_i})

endmodule
