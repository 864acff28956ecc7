// Row statistics of all contexts

module yr_ctx_stat_store
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      rd_valid_i,
    input  ctx_t      rd_ctx_i,
    input  row_idx_t  rd_row_i,
    output row_stat_t rd_stat_o,

    input logic      wr_valid_i,
    input ctx_t      wr_ctx_i,
    input row_idx_t  wr_row_i,
    input row_stat_t wr_stat_i,

    input  logic     sched_rd_valid_i,
    input  ctx_row_t sched_rd_i,
    output logic     sched_rd_ready_o,

    output logic      sched_rsp_valid_o,
    output row_stat_t sched_rsp_o,
    input  logic      sched_rsp_ready_i,

    input  logic     sched_wr_valid_i,
    input  stat_wr_t sched_wr_i,
    output logic     sched_wr_ready_o
);
  `include "yr_assert.svh"

  localparam int unsigned StatW = $bits(row_stat_t);

  logic [NUM_CONTEXTS-1:0][StatW-1:0] rdata;
  ctx_t rd_ctx_q;
  ctx_t sched_ctx_q;
  logic sched_pend_q;
  logic sched_rd_fire;
  logic sched_wr_fire;
  logic run_q;

  // Hold the ports off in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Give the stream priority, so that the scheduler waits for a free cycle of its context
  assign sched_rd_ready_o = run_q && !(rd_valid_i && (rd_ctx_i == sched_rd_i.ctx)) &&
      !sched_pend_q && !sched_rsp_valid_o;
  assign sched_wr_ready_o = run_q && !(wr_valid_i && (wr_ctx_i == sched_wr_i.ctx));
  assign sched_rd_fire = sched_rd_valid_i && sched_rd_ready_o;
  assign sched_wr_fire = sched_wr_valid_i && sched_wr_ready_o;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx
    logic stream_read;
    logic stream_write;
    logic sched_read;
    logic sched_write;

    assign stream_read  = rd_valid_i && (rd_ctx_i == ctx_t'(c));
    assign stream_write = wr_valid_i && (wr_ctx_i == ctx_t'(c));
    assign sched_read   = sched_rd_fire && (sched_rd_i.ctx == ctx_t'(c));
    assign sched_write  = sched_wr_fire && (sched_wr_i.ctx == ctx_t'(c));

    yr_ram_1r1w #(
        .WIDTH  (StatW),
        .DEPTH  (MAX_ROWS),
        .LATENCY(CTX_RAM_LAT)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .write_i(stream_write || sched_write),
        .waddr_i(stream_write ? wr_row_i : sched_wr_i.row),
        .wdata_i(stream_write ? wr_stat_i : sched_wr_i.stat),
        .read_i (stream_read || sched_read),
        .raddr_i(stream_read ? rd_row_i : sched_rd_i.row),
        .rdata_o(rdata[c])
    );
  end

  // Select the stream read
  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_ctx_q <= rd_ctx_i;
    end
  end

  assign rd_stat_o = rdata[rd_ctx_q];

  // Hold the scheduler read until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_pend_q <= 1'b0;
      sched_rsp_valid_o <= 1'b0;
    end else begin
      sched_pend_q <= sched_rd_fire;
      if (sched_pend_q) begin
        sched_rsp_valid_o <= 1'b1;
      end else if (sched_rsp_ready_i) begin
        sched_rsp_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_rd_fire) begin
      sched_ctx_q <= sched_rd_i.ctx;
    end
    if (sched_pend_q) begin
      sched_rsp_o <= rdata[sched_ctx_q];
    end
  end

  `YR_ASSERT_KNOWN(rd_valid_known_a, rd_valid_i)
  `YR_ASSERT_KNOWN(wr_valid_known_a, wr_valid_i)
  `YR_ASSERT_KNOWN(sched_rd_valid_known_a, sched_rd_valid_i)
  `YR_ASSERT_KNOWN(sched_wr_valid_known_a, sched_wr_valid_i)
  `YR_ASSERT_STABLE(sched_rd_stable_a, sched_rd_valid_i, sched_rd_ready_o, sched_rd_i)
  `YR_ASSERT_STABLE(sched_wr_stable_a, sched_wr_valid_i, sched_wr_ready_o, sched_wr_i)
  `YR_ASSERT_STABLE(sched_rsp_stable_a, sched_rsp_valid_o, sched_rsp_ready_i, sched_rsp_o)

endmodule
