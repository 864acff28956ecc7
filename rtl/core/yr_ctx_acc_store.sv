// Accumulator rows of all contexts

module yr_ctx_acc_store
  import yr_pkg::*;
#(
    parameter int unsigned WIDTH = ACC_ROW_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 rd_valid_i,
    input  ctx_t                 rd_ctx_i,
    input  row_idx_t             rd_row_i,
    output logic     [WIDTH-1:0] rd_data_o,

    input logic                 wr_valid_i,
    input ctx_t                 wr_ctx_i,
    input row_idx_t             wr_row_i,
    input logic     [WIDTH-1:0] wr_data_i,

    input  logic     sched_rd_valid_i,
    input  ctx_row_t sched_rd_i,
    output logic     sched_rd_ready_o,

    output logic                    sched_rsp_valid_o,
    output logic [ACC_ROW_BITS-1:0] sched_rsp_o,
    input  logic                    sched_rsp_ready_i,

    input  logic    sched_wr_valid_i,
    input  acc_wr_t sched_wr_i,
    output logic    sched_wr_ready_o
);
  `include "yr_assert.svh"

  localparam int unsigned Banks = 2;
  localparam int unsigned BankRows = MAX_ROWS / Banks;
  localparam int unsigned BankW = $clog2(NUM_CONTEXTS * Banks);
  localparam int unsigned BankAddrW = ROW_W - 1;

  typedef logic [BankW-1:0] bank_t;

  logic [NUM_CONTEXTS*Banks-1:0][WIDTH-1:0] rdata;
  bank_t rd_bank;
  bank_t wr_bank;
  bank_t sched_rd_bank;
  bank_t sched_wr_bank;
  bank_t rd_bank_q;
  bank_t sched_bank_q;
  logic sched_pend_q;
  logic sched_rd_fire;
  logic sched_wr_fire;
  logic run_q;

  // Map even rows to bank 0 and odd rows to bank 1 of each context
  assign rd_bank = {rd_ctx_i, rd_row_i[0]};
  assign wr_bank = {wr_ctx_i, wr_row_i[0]};
  assign sched_rd_bank = {sched_rd_i.ctx, sched_rd_i.row[0]};
  assign sched_wr_bank = {sched_wr_i.ctx, sched_wr_i.row[0]};

  // Hold the ports off in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Give the stream priority, so that the scheduler waits for a cycle in which its bank is idle
  assign sched_rd_ready_o = run_q && !(rd_valid_i && (rd_bank == sched_rd_bank)) &&
      !(wr_valid_i && (wr_bank == sched_rd_bank)) && !sched_pend_q && !sched_rsp_valid_o;
  assign sched_wr_ready_o = run_q && !(rd_valid_i && (rd_bank == sched_wr_bank)) &&
      !(wr_valid_i && (wr_bank == sched_wr_bank)) &&
      !(sched_rd_fire && (sched_rd_bank == sched_wr_bank));
  assign sched_rd_fire = sched_rd_valid_i && sched_rd_ready_o;
  assign sched_wr_fire = sched_wr_valid_i && sched_wr_ready_o;

  for (genvar b = 0; b < NUM_CONTEXTS * Banks; b++) begin : g_bank
    logic stream_read;
    logic stream_write;
    logic sched_read;
    logic sched_write;
    logic [BankAddrW-1:0] addr;
    logic [WIDTH-1:0] wdata;

    assign stream_read  = rd_valid_i && (rd_bank == bank_t'(b));
    assign stream_write = wr_valid_i && (wr_bank == bank_t'(b));
    assign sched_read   = sched_rd_fire && (sched_rd_bank == bank_t'(b));
    assign sched_write  = sched_wr_fire && (sched_wr_bank == bank_t'(b));

    always_comb begin
      if (stream_read) begin
        addr = rd_row_i[ROW_W-1:1];
      end else if (stream_write) begin
        addr = wr_row_i[ROW_W-1:1];
      end else if (sched_read) begin
        addr = sched_rd_i.row[ROW_W-1:1];
      end else begin
        addr = sched_wr_i.row[ROW_W-1:1];
      end
    end

    assign wdata = stream_write ? wr_data_i : sched_wr_i.data[WIDTH-1:0];

    yr_ram_1p #(
        .WIDTH  (WIDTH),
        .DEPTH  (BankRows),
        .LATENCY(CTX_RAM_LAT)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (stream_read || stream_write || sched_read || sched_write),
        .write_i(!stream_read && (stream_write || sched_write)),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata[b])
    );

    `YR_ASSERT_NEVER(bank_collision_a, stream_read && stream_write)
  end

  // Select the banks that were read
  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data_o = rdata[rd_bank_q];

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
      sched_bank_q <= sched_rd_bank;
    end
    if (sched_pend_q) begin
      sched_rsp_o <= ACC_ROW_BITS'(rdata[sched_bank_q]);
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
