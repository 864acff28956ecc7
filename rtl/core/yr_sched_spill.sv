// Scheduler context spill

`include "yr_assert.svh"

module yr_sched_spill
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context to spill
    input  logic     start_i,
    input  ctx_t     ctx_i,
    input  row_idx_t rows_m1_i,
    input  addr_t    save_base_i,
    input  logic     shared_i,
    output logic     busy_o,
    output logic     done_o,
    output logic     err_o,

    // Rows read so far, for a new job that took the context over
    output ctx_t                release_ctx_o,
    output logic [MAX_ROWS-1:0] release_stat_o,
    output logic [MAX_ROWS-1:0] release_acc_o,
    output logic                rows_read_o,

    // Row statistics
    output logic      stat_rd_valid_o,
    output ctx_row_t  stat_rd_o,
    input  logic      stat_rd_ready_i,
    input  logic      stat_rsp_valid_i,
    input  row_stat_t stat_rsp_i,
    output logic      stat_rsp_ready_o,

    // Accumulator rows
    output logic                        acc_rd_valid_o,
    output ctx_row_t                    acc_rd_o,
    input  logic                        acc_rd_ready_i,
    input  logic                        acc_rsp_valid_i,
    input  logic     [ACC_ROW_BITS-1:0] acc_rsp_i,
    output logic                        acc_rsp_ready_o,

    // Save-area writes
    output logic     wr_req_valid_o,
    output wr_req_t  wr_req_o,
    input  logic     wr_req_ready_i,
    output logic     wr_beat_valid_o,
    output wr_beat_t wr_beat_o,
    input  logic     wr_beat_ready_i,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i
);

  localparam int unsigned RowCntW = ROW_W + 1;
  localparam int unsigned AccBeats = ACC_ROW_BITS / AXI_DATA_W;
  localparam int unsigned AccBeatW = $clog2(AccBeats);
  localparam int unsigned StatBytes = 16;
  localparam int unsigned StatSlotBits = StatBytes * 8;
  localparam int unsigned StatOffset = MAX_ROWS * ACC_ROW_BITS / 8;
  localparam int unsigned RegionBeatW = ROW_W + AccBeatW + 1;
  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned PageBeatW = $clog2(BoundaryBytes / BEAT_BYTES);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned BurstW = BEATS_W + 1;
  localparam int unsigned OutW = $clog2(MAX_ROWS * AccBeats / 8 + MAX_ROWS / 2 + 1);

  typedef enum logic [1:0] {
    S_IDLE,
    S_STATS,
    S_WRITE,
    S_WAIT
  } spill_state_e;

  spill_state_e state_q;
  ctx_t ctx_q;
  logic [RowCntW-1:0] rows_q;
  logic err_q;

  // Collect the row statistics
  row_stat_t [MAX_ROWS-1:0] stat_q;
  logic [RowCntW-1:0] stat_req_q;
  logic [RowCntW-1:0] stat_in_q;
  logic stat_rd_fire;
  logic stat_take;

  assign stat_rd_valid_o = (state_q == S_STATS) && (stat_req_q != rows_q);
  assign stat_rd_o.ctx = ctx_q;
  assign stat_rd_o.row = row_idx_t'(stat_req_q);
  assign stat_rsp_ready_o = 1'b1;
  assign stat_rd_fire = stat_rd_valid_o && stat_rd_ready_i;
  assign stat_take = stat_rsp_valid_i && (state_q == S_STATS);

  always_ff @(posedge clk_i) begin
    if (stat_take) stat_q[stat_in_q[ROW_W-1:0]] <= stat_rsp_i;
  end

  // Write the statistics region, then the accumulator region
  logic in_acc_q;
  addr_t addr_q;
  logic [RegionBeatW-1:0] left_q;
  logic [RegionBeatW-1:0] stat_beats;
  logic [PageBeatW:0] to_boundary;
  logic [BurstW-1:0] burst;
  logic [BurstW-1:0] w_left_q;
  logic [OutW-1:0] outstanding_q;
  logic burst_ready;
  logic req_fire;
  logic beat_fire;

  assign stat_beats = (RegionBeatW'(rows_q) + RegionBeatW'(1)) >> 1;
  assign to_boundary = (PageBeatW + 1)'(1 << PageBeatW) -
                       (PageBeatW + 1)'(addr_q[BeatShift+:PageBeatW]);

  // Read accumulator rows ahead of the beats that carry them
  logic [ACC_ROW_BITS-1:0] row_q;
  logic row_valid_q;
  logic [AccBeatW-1:0] row_beat_q;
  logic [RowCntW-1:0] acc_req_q;
  logic row_load;
  logic row_last_beat;

  // Take the takeover flag only between requests, so that a waiting request stays as it is
  logic shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_q <= 1'b0;
    end else if (!wr_req_valid_o || wr_req_ready_i) begin
      shared_q <= shared_i;
    end
  end

  // End a burst of the accumulator region with the row in hand once a new job has taken the
  // context over. That job shares the accumulator banks, and the array's own reads and writes go
  // first, so the next row can come late. Before the takeover the banks have no other user, and
  // bursts stay long to keep the write port's eight tags busy at high latency.
  always_comb begin
    burst = BurstW'(MAX_BURST_BEATS);
    if (RegionBeatW'(burst) > left_q) burst = BurstW'(left_q);
    if ((PageBeatW + 1)'(burst) > to_boundary) burst = BurstW'(to_boundary);
    if (in_acc_q && shared_q && burst > BurstW'(AccBeats) - BurstW'(row_beat_q)) begin
      burst = BurstW'(AccBeats) - BurstW'(row_beat_q);
    end
  end

  assign acc_rd_valid_o = (state_q == S_WRITE) && (acc_req_q != rows_q);
  assign acc_rd_o.ctx = ctx_q;
  assign acc_rd_o.row = row_idx_t'(acc_req_q);
  assign row_last_beat = beat_fire && in_acc_q && (row_beat_q == AccBeatW'(AccBeats - 1));
  assign row_load = acc_rsp_valid_i && (!row_valid_q || row_last_beat);
  assign acc_rsp_ready_o = row_load;

  // Release each row once the spill has taken its statistics and its accumulator row. Rows at or
  // above the victim's R hold nothing of it and start released, and every row is released again
  // when the spill ends or is reset, so that a new job never waits for a read that does not come.
  logic [ RowCntW-1:0] acc_in_q;
  logic [MAX_ROWS-1:0] release_stat_q;
  logic [MAX_ROWS-1:0] release_acc_q;
  logic [MAX_ROWS-1:0] above_victim;

  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      above_victim[r] = (RowCntW'(r) > RowCntW'(rows_m1_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_in_q <= '0;
      release_stat_q <= '1;
      release_acc_q <= '1;
    end else if (state_q == S_IDLE) begin
      acc_in_q <= '0;
      if (start_i) begin
        release_stat_q <= above_victim;
        release_acc_q  <= above_victim;
      end else begin
        release_stat_q <= '1;
        release_acc_q  <= '1;
      end
    end else begin
      if (stat_take) release_stat_q[stat_in_q[ROW_W-1:0]] <= 1'b1;
      if (row_load) begin
        acc_in_q <= acc_in_q + RowCntW'(1);
        release_acc_q[acc_in_q[ROW_W-1:0]] <= 1'b1;
      end
    end
  end

  assign release_ctx_o  = ctx_q;
  assign release_stat_o = release_stat_q;
  assign release_acc_o  = release_acc_q;
  assign rows_read_o    = busy_o && (acc_in_q == rows_q);

  // Ask for a burst once its first beat is in hand. The rows after it are read ahead in time
  // unless a new job shares the banks, and then the burst ends with the row in hand (above).
  assign burst_ready = (left_q != '0) && (w_left_q == '0) && (!in_acc_q || row_valid_q);
  assign wr_req_valid_o = (state_q == S_WRITE) && burst_ready;
  assign wr_req_o.addr = addr_q;
  assign wr_req_o.beats_m1 = BEATS_W'(burst - BurstW'(1));
  assign wr_req_o.cookie = '0;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;

  // Beats of the granted burst
  logic [RegionBeatW-1:0] stat_beat_q;
  logic [AXI_DATA_W-1:0] stat_data;
  logic [RowCntW-1:0] stat_row;

  always_comb begin
    stat_data = '0;
    for (int h = 0; h < 2; h++) begin
      stat_row = RowCntW'({stat_beat_q[ROW_W-2:0], 1'b0}) + RowCntW'(h);
      if (stat_row < rows_q) begin
        stat_data[StatSlotBits*h+:FP32_W] = stat_q[stat_row[ROW_W-1:0]].m;
        stat_data[StatSlotBits*h+FP32_W+:FP32_W] = stat_q[stat_row[ROW_W-1:0]].l;
        stat_data[StatSlotBits*h+2*FP32_W] = stat_q[stat_row[ROW_W-1:0]].seen;
      end
    end
  end

  assign wr_beat_valid_o = (w_left_q != '0) && (!in_acc_q || row_valid_q);
  assign wr_beat_o.data = in_acc_q ? row_q[AXI_DATA_W*row_beat_q+:AXI_DATA_W] : stat_data;
  assign wr_beat_o.strb = '1;
  assign wr_beat_o.last = (w_left_q == BurstW'(1));
  assign beat_fire = wr_beat_valid_o && wr_beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      stat_req_q <= '0;
      stat_in_q <= '0;
      in_acc_q <= 1'b0;
      left_q <= '0;
      w_left_q <= '0;
      outstanding_q <= '0;
      acc_req_q <= '0;
      row_valid_q <= 1'b0;
      row_beat_q <= '0;
      stat_beat_q <= '0;
      err_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (start_i) begin
            state_q <= S_STATS;
            stat_req_q <= '0;
            stat_in_q <= '0;
            in_acc_q <= 1'b0;
            acc_req_q <= '0;
            row_valid_q <= 1'b0;
            row_beat_q <= '0;
            stat_beat_q <= '0;
            err_q <= 1'b0;
          end
        end
        S_STATS: begin
          if (stat_rd_fire) stat_req_q <= stat_req_q + RowCntW'(1);
          if (stat_take) stat_in_q <= stat_in_q + RowCntW'(1);
          if (stat_take && stat_in_q == rows_q - RowCntW'(1)) begin
            state_q <= S_WRITE;
            left_q  <= stat_beats;
          end
        end
        S_WRITE: begin
          if (acc_rd_valid_o && acc_rd_ready_i) acc_req_q <= acc_req_q + RowCntW'(1);
          if (req_fire) begin
            w_left_q <= burst;
            left_q <= left_q - RegionBeatW'(burst);
            outstanding_q <= outstanding_q + OutW'(1) - OutW'(wr_rsp_valid_i);
          end else begin
            outstanding_q <= outstanding_q - OutW'(wr_rsp_valid_i);
          end
          if (beat_fire) begin
            w_left_q <= w_left_q - BurstW'(1);
            if (in_acc_q) begin
              row_beat_q <= row_beat_q + AccBeatW'(1);
            end else begin
              stat_beat_q <= stat_beat_q + RegionBeatW'(1);
            end
          end
          if (row_load) begin
            row_valid_q <= 1'b1;
          end else if (row_last_beat) begin
            row_valid_q <= 1'b0;
          end
          // Move to the accumulator region once the last statistics beat is sent
          if (!in_acc_q && left_q == '0 && w_left_q == '0) begin
            in_acc_q <= 1'b1;
            left_q   <= RegionBeatW'(rows_q) << AccBeatW;
          end
          if (in_acc_q && left_q == '0 && w_left_q == '0) state_q <= S_WAIT;
        end
        S_WAIT: begin
          outstanding_q <= outstanding_q - OutW'(wr_rsp_valid_i);
          if (outstanding_q == OutW'(wr_rsp_valid_i)) state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
      if (wr_rsp_valid_i && wr_rsp_i.err) err_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == S_IDLE) begin
      ctx_q  <= ctx_i;
      rows_q <= RowCntW'(rows_m1_i) + RowCntW'(1);
      addr_q <= save_base_i + addr_t'(StatOffset);
    end else if (state_q == S_WRITE) begin
      if (req_fire) begin
        addr_q <= addr_q + (addr_t'(burst) << BeatShift);
      end else if (!in_acc_q && left_q == '0 && w_left_q == '0) begin
        addr_q <= addr_q - addr_t'(StatOffset) - (addr_t'(stat_beats) << BeatShift);
      end
    end
    if (row_load) row_q <= acc_rsp_i;
  end

  assign busy_o = (state_q != S_IDLE);
  assign done_o = (state_q == S_WAIT) && (outstanding_q == OutW'(wr_rsp_valid_i));
  assign err_o  = err_q || (wr_rsp_valid_i && wr_rsp_i.err);

  logic unused_cookie;
  assign unused_cookie = ^wr_rsp_i.cookie;

  // Checks
  `YR_ASSERT_NEVER(a_start_busy, start_i && busy_o)
  `YR_ASSERT_NEVER(a_rsp_unexpected, wr_rsp_valid_i && outstanding_q == '0 && !req_fire)
  `YR_ASSERT_NEVER(a_stat_rsp_unexpected, stat_rsp_valid_i && state_q != S_STATS)
  `YR_ASSERT(a_beats_follow, (w_left_q != '0) |-> wr_beat_valid_o)
  `YR_ASSERT(a_burst_in_page, wr_req_valid_o |-> ((PageBeatW + 1)'(burst) <= to_boundary))
  `YR_ASSERT_STABLE(a_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `YR_ASSERT_STABLE(a_beat_stable, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)

  // Release checks: every row is read before the write phase ends, and nothing is held while idle
  `YR_ASSERT(a_released_at_end, (state_q == S_WAIT) |-> (&release_stat_q && &release_acc_q))
  `YR_ASSERT(a_released_idle,
             (state_q == S_IDLE) |=> (busy_o || (&release_stat_q && &release_acc_q)))
  `YR_ASSERT(a_rows_read_before_wait, (state_q == S_WAIT) |-> rows_read_o)
  `YR_ASSERT_NEVER(a_acc_rsp_extra, row_load && acc_in_q == rows_q)

endmodule
