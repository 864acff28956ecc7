// Scheduler context fill from the save area

`include "yr_assert.svh"

module yr_sched_fill
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context to fill, started with its setup
    input  logic     start_i,
    input  ctx_t     ctx_i,
    input  row_idx_t rows_m1_i,
    input  addr_t    save_base_i,
    input  logic     setup_reqs_done_i,
    output logic     busy_o,
    output logic     err_o,

    // Save-area reads, after the setup's own
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Context stores
    output logic     stat_wr_valid_o,
    output stat_wr_t stat_wr_o,
    input  logic     stat_wr_ready_i,
    output logic     acc_wr_valid_o,
    output acc_wr_t  acc_wr_o,
    input  logic     acc_wr_ready_i
);

  localparam int unsigned RowCntW = ROW_W + 1;
  localparam int unsigned AccBeats = ACC_ROW_BITS / AXI_DATA_W;
  localparam int unsigned AccBeatW = $clog2(AccBeats);
  localparam int unsigned AccWords = ACC_ROW_BITS / ROB_WORD_W;
  localparam int unsigned AccWordW = $clog2(AccWords);
  localparam int unsigned StatSlotBits = 128;
  localparam int unsigned StatsPerWord = ROB_WORD_W / StatSlotBits;
  localparam int unsigned StatSlotW = $clog2(StatsPerWord);
  localparam int unsigned StatOffset = MAX_ROWS * ACC_ROW_BITS / 8;
  localparam int unsigned RegionBeatW = ROW_W + AccBeatW + 1;
  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned PageBeatW = $clog2(BoundaryBytes / BEAT_BYTES);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned BurstW = BEATS_W + 1;

  logic active_q;
  ctx_t ctx_q;
  logic [RowCntW-1:0] rows_q;
  logic err_q;

  // Issue the statistics bursts, then the accumulator bursts
  logic req_acc_q;
  addr_t addr_q;
  logic [RegionBeatW-1:0] left_q;
  logic [PageBeatW:0] to_boundary;
  logic [BurstW-1:0] burst;
  logic req_load;
  logic reqs_done;

  assign to_boundary = (PageBeatW + 1)'(1 << PageBeatW) -
                       (PageBeatW + 1)'(addr_q[BeatShift+:PageBeatW]);

  always_comb begin
    burst = BurstW'(MAX_BURST_BEATS);
    if (RegionBeatW'(burst) > left_q) burst = BurstW'(left_q);
    if ((PageBeatW + 1)'(burst) > to_boundary) burst = BurstW'(to_boundary);
  end

  assign reqs_done = req_acc_q && (left_q == '0);
  assign req_load = active_q && setup_reqs_done_i && !reqs_done && (left_q != '0) &&
                    (!rd_req_valid_o || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      req_acc_q <= 1'b0;
      left_q <= '0;
    end else if (start_i) begin
      req_acc_q <= 1'b0;
      left_q <= (RegionBeatW'(rows_m1_i) + RegionBeatW'(2)) >> 1;
    end else begin
      if (req_load) begin
        rd_req_valid_o <= 1'b1;
      end else if (rd_req_ready_i) begin
        rd_req_valid_o <= 1'b0;
      end
      if (req_load) begin
        left_q <= left_q - RegionBeatW'(burst);
      end else if (active_q && !req_acc_q && left_q == '0 && !rd_req_valid_o) begin
        req_acc_q <= 1'b1;
        left_q <= RegionBeatW'(rows_q) << AccBeatW;
      end
    end
  end

  addr_t base_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_q <= save_base_i;
      addr_q <= save_base_i + addr_t'(StatOffset);
    end else if (req_load) begin
      rd_req_o.addr <= addr_q;
      rd_req_o.beats_m1 <= BEATS_W'(burst - BurstW'(1));
      addr_q <= addr_q + (addr_t'(burst) << BeatShift);
    end else if (active_q && !req_acc_q && left_q == '0 && !rd_req_valid_o) begin
      addr_q <= base_q;
    end
  end

  // Hold one word of statistics and write its rows one a cycle
  logic [ROB_WORD_W-1:0] stat_word_q;
  logic stat_word_valid_q;
  logic [RowCntW-1:0] stat_row_q;
  logic stat_take;
  logic stat_word_end;
  logic [StatSlotBits-1:0] slot;

  assign slot = stat_word_q[StatSlotBits*stat_row_q[StatSlotW-1:0]+:StatSlotBits];
  assign stat_wr_valid_o = stat_word_valid_q;
  assign stat_wr_o.ctx = ctx_q;
  assign stat_wr_o.row = row_idx_t'(stat_row_q);
  assign stat_wr_o.stat.m = slot[FP32_W-1:0];
  assign stat_wr_o.stat.l = slot[2*FP32_W-1:FP32_W];
  assign stat_wr_o.stat.seen = slot[2*FP32_W];
  assign stat_take = stat_wr_valid_o && stat_wr_ready_i;
  assign stat_word_end = stat_take && ((stat_row_q[StatSlotW-1:0] == StatSlotW'(StatsPerWord - 1))
                                       || (stat_row_q == rows_q - RowCntW'(1)));

  // Gather four words into an accumulator row
  logic [AccWords-2:0][ROB_WORD_W-1:0] acc_low_q;
  logic [AccWordW-1:0] acc_word_q;
  logic [RowCntW-1:0] acc_row_q;
  logic in_stats;
  logic word_take;

  assign in_stats = (stat_row_q != rows_q);
  assign rd_word_ready_o = active_q && (in_stats ? !stat_word_valid_q :
                                        (acc_row_q != rows_q && !acc_wr_valid_o));
  assign word_take = rd_word_valid_i && rd_word_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_word_valid_q <= 1'b0;
      stat_row_q <= '0;
      acc_word_q <= '0;
      acc_row_q <= '0;
      acc_wr_valid_o <= 1'b0;
      err_q <= 1'b0;
    end else if (start_i) begin
      stat_row_q <= '0;
      acc_word_q <= '0;
      acc_row_q <= '0;
      err_q <= 1'b0;
    end else begin
      if (word_take) begin
        err_q <= err_q || rd_word_i.err;
        if (in_stats) begin
          stat_word_valid_q <= 1'b1;
        end else begin
          acc_word_q <= acc_word_q + AccWordW'(1);
          if (acc_word_q == AccWordW'(AccWords - 1)) acc_wr_valid_o <= 1'b1;
        end
      end
      if (stat_take) stat_row_q <= stat_row_q + RowCntW'(1);
      if (stat_word_end) stat_word_valid_q <= 1'b0;
      if (acc_wr_valid_o && acc_wr_ready_i) begin
        acc_wr_valid_o <= 1'b0;
        acc_row_q <= acc_row_q + RowCntW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ctx_q  <= ctx_i;
      rows_q <= RowCntW'(rows_m1_i) + RowCntW'(1);
    end
    if (word_take && in_stats) stat_word_q <= rd_word_i.data;
    if (word_take && !in_stats) begin
      if (acc_word_q == AccWordW'(AccWords - 1)) begin
        acc_wr_o.ctx  <= ctx_q;
        acc_wr_o.row  <= row_idx_t'(acc_row_q);
        acc_wr_o.data <= {rd_word_i.data, acc_low_q};
      end else begin
        acc_low_q[acc_word_q] <= rd_word_i.data;
      end
    end
  end

  // Finish once every row is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (reqs_done && !rd_req_valid_o && !in_stats && acc_row_q == rows_q) begin
      active_q <= 1'b0;
    end
  end

  assign busy_o = active_q;
  assign err_o  = err_q;

  logic unused_last;
  assign unused_last = rd_word_i.last;

  // Checks
  `YR_ASSERT_NEVER(a_start_busy, start_i && active_q)
  `YR_ASSERT_STABLE(a_rd_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `YR_ASSERT_STABLE(a_stat_wr_stable, stat_wr_valid_o, stat_wr_ready_i, stat_wr_o)
  `YR_ASSERT_STABLE(a_acc_wr_stable, acc_wr_valid_o, acc_wr_ready_i, acc_wr_o)
  `YR_ASSERT(a_acc_word_full,
             (word_take && !in_stats) |-> (rd_word_i.beats_m1 == 2'(ROB_BEATS_PER_WORD - 1)))
  `YR_ASSERT(
      a_rd_in_page,
      rd_req_valid_o |-> ((PageBeatW + 1)'(rd_req_o.addr[BeatShift+:PageBeatW]) + (PageBeatW + 1)'(rd_req_o.beats_m1) < (PageBeatW + 1)'(1 << PageBeatW)))

endmodule
