// KV write row runs to copy chunks

`include "yr_assert.svh"

module yr_kv_write_run
  import yr_pkg::*;
#(
    localparam int unsigned RowsW = SLOT_IN_PAGE_W + 1,
    localparam int unsigned ChunkRowsW = $clog2(BURST_ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t pool_base_i,

    // Run of rows into one page
    input  logic                       run_valid_i,
    output logic                       run_ready_o,
    input  logic                       run_src_pool_i,
    input  addr_t                      run_src_key_i,
    input  addr_t                      run_src_value_i,
    input  page_t                      run_src_page_i,
    input  logic  [SLOT_IN_PAGE_W-1:0] run_src_slot_i,
    input  page_t                      run_dst_page_i,
    input  logic  [SLOT_IN_PAGE_W-1:0] run_dst_slot_i,
    input  logic  [         RowsW-1:0] run_rows_i,

    // Copy chunks of at most one burst
    output logic                   chunk_valid_o,
    input  logic                   chunk_ready_i,
    output addr_t                  chunk_src_o,
    output addr_t                  chunk_dst_o,
    output logic  [ChunkRowsW-1:0] chunk_rows_m1_o,
    output logic                   idle_o
);

  localparam int unsigned PageShift = $clog2(PAGE_BYTES);
  localparam int unsigned HighW = AXI_ADDR_W - PageShift;
  localparam int unsigned RowShift = $clog2(ROW_BYTES);
  localparam int unsigned HalfRows = BURST_ROWS;
  localparam addr_t PartBytes = addr_t'(HalfRows * ROW_BYTES);

  typedef enum logic [1:0] {
    STEP_KEY_LOW,
    STEP_KEY_HIGH,
    STEP_VALUE_LOW,
    STEP_VALUE_HIGH
  } step_e;

  logic run_q;
  logic [3:0] pending_q;
  addr_t key_base_q;
  addr_t value_base_q;
  logic [HighW-1:0] dst_high_q;
  logic [SLOT_IN_PAGE_W-1:0] dst_slot_q;
  logic [RowsW-1:0] rows_q;
  logic chunk_valid_q;
  logic take_run;
  logic load_chunk;
  logic [HighW-1:0] src_high;
  logic [HighW-1:0] dst_high;
  logic long_run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign run_ready_o = run_q && (pending_q == '0);
  assign take_run = run_valid_i && run_ready_o;
  assign idle_o = (pending_q == '0) && !chunk_valid_q;

  // The pool is 8 KiB aligned, so its low bits are not read
  logic unused_pool_low;

  assign unused_pool_low = ^pool_base_i[PageShift-1:0];

  // Latch the run with its page addresses
  assign src_high = pool_base_i[AXI_ADDR_W-1:PageShift] + HighW'(run_src_page_i);
  assign dst_high = pool_base_i[AXI_ADDR_W-1:PageShift] + HighW'(run_dst_page_i);
  assign long_run = (run_rows_i > RowsW'(HalfRows));

  always_ff @(posedge clk_i) begin
    if (take_run) begin
      if (run_src_pool_i) begin
        key_base_q   <= {src_high, 1'b0, run_src_slot_i, RowShift'(0)};
        value_base_q <= {src_high, 1'b1, run_src_slot_i, RowShift'(0)};
      end else begin
        key_base_q   <= run_src_key_i;
        value_base_q <= run_src_value_i;
      end
      dst_high_q <= dst_high;
      dst_slot_q <= run_dst_slot_i;
      rows_q <= run_rows_i;
    end
  end

  // Issue K low, K high, V low, V high, skipping the high parts of short runs
  step_e step;
  logic  part_high;
  logic  half_value;

  always_comb begin
    step = STEP_KEY_LOW;
    for (int s = 3; s >= 0; s--) begin
      if (pending_q[s]) step = step_e'(s);
    end
  end

  assign part_high  = (step == STEP_KEY_HIGH) || (step == STEP_VALUE_HIGH);
  assign half_value = (step == STEP_VALUE_LOW) || (step == STEP_VALUE_HIGH);
  assign load_chunk = (pending_q != '0) && (!chunk_valid_q || chunk_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      chunk_valid_q <= 1'b0;
    end else begin
      if (take_run) begin
        pending_q <= {long_run, 1'b1, long_run, 1'b1};
      end else if (load_chunk) begin
        pending_q[step] <= 1'b0;
      end
      if (load_chunk) begin
        chunk_valid_q <= 1'b1;
      end else if (chunk_ready_i) begin
        chunk_valid_q <= 1'b0;
      end
    end
  end

  // Form the chunk addresses
  addr_t src_base;
  logic [SLOT_IN_PAGE_W-1:0] dst_slot;

  assign src_base = half_value ? value_base_q : key_base_q;
  assign dst_slot = dst_slot_q + (part_high ? SLOT_IN_PAGE_W'(HalfRows) : '0);

  always_ff @(posedge clk_i) begin
    if (load_chunk) begin
      chunk_src_o <= src_base + (part_high ? PartBytes : '0);
      chunk_dst_o <= {dst_high_q, half_value, dst_slot, RowShift'(0)};
      if (part_high) begin
        chunk_rows_m1_o <= ChunkRowsW'(rows_q - RowsW'(HalfRows + 1));
      end else if (rows_q > RowsW'(HalfRows)) begin
        chunk_rows_m1_o <= ChunkRowsW'(HalfRows - 1);
      end else begin
        chunk_rows_m1_o <= ChunkRowsW'(rows_q - 1'b1);
      end
    end
  end

  assign chunk_valid_o = chunk_valid_q;

  // Checks
  `YR_ASSERT(a_rows_range, take_run |-> (run_rows_i != '0 && run_rows_i <= RowsW'(PAGE_TOKENS)))
  `YR_ASSERT(a_run_in_page,
             take_run |-> ((RowsW'(run_dst_slot_i) + run_rows_i) <= RowsW'(PAGE_TOKENS)))
  `YR_ASSERT(
      a_pool_run_in_page,
      (take_run && run_src_pool_i) |-> ((RowsW'(run_src_slot_i) + run_rows_i) <= RowsW'(PAGE_TOKENS)))
  `YR_ASSERT_STABLE(a_chunk_stable, chunk_valid_o, chunk_ready_i, {chunk_src_o, chunk_dst_o,
                                                                   chunk_rows_m1_o})
  `YR_ASSERT_KNOWN(a_run_valid_known, run_valid_i)

endmodule
