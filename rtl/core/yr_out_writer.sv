// Output row writer

module yr_out_writer
  import yr_pkg::*;
  import yr_fp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     job_valid_i,
    input fin_req_t job_i,

    input  logic                    row_valid_i,
    input  ctx_t                    row_ctx_i,
    input  row_idx_t                row_index_i,
    input  bf16_t    [HEAD_DIM-1:0] row_data_i,
    output logic                    credit_o,

    output logic    req_valid_o,
    output wr_req_t req_o,
    input  logic    req_ready_i,

    output logic     beat_valid_o,
    output wr_beat_t beat_o,
    input  logic     beat_ready_i,

    input logic    rsp_valid_i,
    input wr_rsp_t rsp_i,

    output logic         done_valid_o,
    output stream_done_t done_o
);
  `include "yr_assert.svh"

  localparam int unsigned PtrW = $clog2(OUT_BUF_ROWS);
  localparam int unsigned RowAddrW = AXI_ADDR_W - $clog2(ROW_BYTES);
  localparam int unsigned RowsIn4kW = $clog2(KV_HALF_BYTES / ROW_BYTES);
  localparam int unsigned BurstRowsW = $clog2(BURST_ROWS + 1);
  localparam int unsigned BeatW = $clog2(ROW_BEATS);
  localparam int unsigned BurstBeatW = BEATS_W;
  localparam int unsigned OutstandingW = $clog2(MAX_ROWS + 1);

  typedef logic [PtrW:0] ptr_t;
  typedef logic [RowAddrW-1:0] row_addr_t;

  typedef struct packed {
    ctx_t     ctx;
    row_idx_t row;
  } meta_t;

  typedef struct packed {
    row_addr_t          addr;
    logic [BEATS_W-1:0] beats_m1;
    ctx_t               ctx;
    logic               last;
  } burst_t;

  // Jobs by context
  row_addr_t [NUM_CONTEXTS-1:0] base_q;
  logic [NUM_CONTEXTS-1:0][RowAddrW-ROW_W-1:0] base_next_q;
  row_idx_t [NUM_CONTEXTS-1:0] rows_m1_q;
  logic [NUM_CONTEXTS-1:0] active_q;
  logic [NUM_CONTEXTS-1:0] issued_q;
  logic [NUM_CONTEXTS-1:0] err_q;
  logic [NUM_CONTEXTS-1:0][OutstandingW-1:0] outstanding_q;

  // Row ring
  ptr_t wr_ptr_q;
  ptr_t plan_ptr_q;
  ptr_t rd_ptr_q;
  logic filled_q;

  // Keep the ring's address registers apart from the pointers. Each drives the address pins of
  // every tile, and merged with a pointer it loads the pointer compares with those pins.
  (* keep *) logic [PtrW-1:0] wr_addr_q;
  (* keep *) logic [PtrW-1:0] rd_addr_q;
  meta_t [OUT_BUF_ROWS-1:0] meta_q;
  logic [ROW_BITS-1:0] rdata;

  // Burst planning
  meta_t head;
  logic [ROW_W:0] head_low;
  row_addr_t head_addr;
  logic [PtrW:0] to_end;
  logic [RowsIn4kW:0] to_4k;
  logic [BurstRowsW-1:0] rows;
  logic plan_valid_q;
  burst_t plan_q;
  logic [BurstRowsW-1:0] plan_rows_q;
  ptr_t planned_avail;
  logic plan_push;
  logic req_push_ready;
  logic req_pop_valid;
  burst_t req_head;
  logic req_fire;

  // Beats
  logic beat_push_ready;
  logic beat_pop_valid;
  logic [BEATS_W-1:0] beat_head;
  logic [BurstBeatW-1:0] burst_beat_q;
  logic beat_fire;
  logic beat_last;
  logic read_pend_q;
  logic row_valid_q;
  logic [ROW_BITS-1:0] row_q;
  logic [BeatW-1:0] beat_index_q;
  logic [AXI_DATA_W-1:0] next_beat;
  logic beat_valid_q;
  logic [AXI_DATA_W-1:0] beat_q;
  logic advance;
  logic read;

  logic [NUM_CONTEXTS-1:0] finished;
  ctx_t done_ctx;

  // Record each job's output address and rows
  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      base_q[job_i.ctx] <= job_i.out[AXI_ADDR_W-1-:RowAddrW];
      base_next_q[job_i.ctx] <= job_i.out[AXI_ADDR_W-1-:RowAddrW-ROW_W] + 1'b1;
      rows_m1_q[job_i.ctx] <= job_i.rows_m1;
    end
  end

  // Store incoming rows
  yr_ram_1r1w #(
      .WIDTH  (ROW_BITS),
      .DEPTH  (OUT_BUF_ROWS),
      .LATENCY(1)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(row_valid_i),
      .waddr_i(wr_addr_q),
      .wdata_i(row_data_i),
      .read_i (read),
      .raddr_i(rd_addr_q),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      wr_addr_q <= '0;
    end else if (row_valid_i) begin
      wr_ptr_q  <= wr_ptr_q + 1'b1;
      wr_addr_q <= wr_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      meta_q[wr_ptr_q[PtrW-1:0]] <= '{ctx: row_ctx_i, row: row_index_i};
    end
  end

  // Size the next burst to at most eight rows, within the job and within one 4 KiB page
  assign head = meta_q[plan_ptr_q[PtrW-1:0]];

  // Add the row to the low bits of the base only, and let the carry choose between the upper bits
  // and their increment, which the job's record holds
  assign head_low = {1'b0, base_q[head.ctx][ROW_W-1:0]} + {1'b0, head.row};
  assign head_addr = {
    head_low[ROW_W] ? base_next_q[head.ctx] : base_q[head.ctx][RowAddrW-1:ROW_W],
    head_low[ROW_W-1:0]
  };

  assign to_end = {1'b0, rows_m1_q[head.ctx]} - {1'b0, head.row} + 1'b1;
  assign to_4k = (RowsIn4kW + 1)'(1 << RowsIn4kW) - {1'b0, head_addr[RowsIn4kW-1:0]};

  always_comb begin
    rows = BurstRowsW'(BURST_ROWS);
    if (to_end < (PtrW + 1)'(rows)) begin
      rows = BurstRowsW'(to_end);
    end
    if (to_4k < (RowsIn4kW + 1)'(rows)) begin
      rows = BurstRowsW'(to_4k);
    end
  end

  assign planned_avail = wr_ptr_q - plan_ptr_q;
  assign plan_push = plan_valid_q && (planned_avail >= ptr_t'(plan_rows_q)) && req_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
      plan_ptr_q   <= '0;
    end else if (plan_push) begin
      plan_valid_q <= 1'b0;
      plan_ptr_q   <= plan_ptr_q + ptr_t'(plan_rows_q);
    end else if (!plan_valid_q && (wr_ptr_q != plan_ptr_q)) begin
      plan_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!plan_valid_q) begin
      plan_q.addr <= head_addr;
      plan_q.beats_m1 <= BEATS_W'({rows, {BeatW{1'b0}}} - 1'b1);
      plan_q.ctx <= head.ctx;
      plan_q.last <= (PtrW + 1)'(rows) == to_end;
      plan_rows_q <= rows;
    end
  end

  // Request a burst once all its rows are here
  yr_fifo #(
      .T    (burst_t),
      .DEPTH(2)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(plan_push),
      .push_i      (plan_q),
      .push_ready_o(req_push_ready),
      .pop_valid_o (req_pop_valid),
      .pop_o       (req_head),
      .pop_ready_i (req_fire),
      .count_o     ()
  );

  assign req_valid_o = req_pop_valid && beat_push_ready;
  assign req_o.addr = {req_head.addr, {($clog2(ROW_BYTES)) {1'b0}}};
  assign req_o.beats_m1 = req_head.beats_m1;
  assign req_o.cookie = WR_COOKIE_W'(req_head.ctx);
  assign req_fire = req_valid_o && req_ready_i;

  // Queue granted bursts until their beats are sent
  yr_fifo #(
      .T    (logic [BEATS_W-1:0]),
      .DEPTH(2)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_fire),
      .push_i      (req_head.beats_m1),
      .push_ready_o(beat_push_ready),
      .pop_valid_o (beat_pop_valid),
      .pop_o       (beat_head),
      .pop_ready_i (beat_fire && beat_last),
      .count_o     ()
  );

  // Read rows ahead of the grant, so that a granted burst sends a beat every cycle. The beats
  // leave through a skid slice with a registered ready, which keeps the write port's ready off the
  // read decision and the RAM address. That ready arrives late through the port's client choice.
  yr_skid #(
      .T(logic [AXI_DATA_W-1:0])
  ) u_beat_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_pend_q || row_valid_q),
      .in_i       (next_beat),
      .in_ready_o (advance),
      .out_valid_o(beat_valid_q),
      .out_o      (beat_q),
      .out_ready_i(beat_pop_valid && beat_ready_i)
  );

  assign next_beat = read_pend_q ? rdata[AXI_DATA_W-1:0] :
      row_q[beat_index_q*AXI_DATA_W+:AXI_DATA_W];

  assign beat_valid_o = beat_valid_q && beat_pop_valid;
  assign beat_fire = beat_valid_o && beat_ready_i;
  assign beat_last = burst_beat_q == beat_head;
  assign beat_o.data = beat_q;
  assign beat_o.strb = '1;
  assign beat_o.last = beat_last;

  assign read = filled_q && !read_pend_q &&
      (!row_valid_q || (advance && (beat_index_q == BeatW'(ROW_BEATS - 1))));
  assign credit_o = read_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      rd_addr_q <= '0;
      filled_q <= 1'b0;
      read_pend_q <= 1'b0;
      row_valid_q <= 1'b0;
      beat_index_q <= '0;
      burst_beat_q <= '0;
    end else begin
      read_pend_q <= read;
      if (read) begin
        rd_ptr_q  <= rd_ptr_q + 1'b1;
        rd_addr_q <= rd_addr_q + 1'b1;
      end

      // Compare the next pointers, so that the read decision starts from a flop
      filled_q <= (wr_ptr_q + ptr_t'(row_valid_i)) != (rd_ptr_q + ptr_t'(read));
      if (read_pend_q) begin
        row_valid_q  <= 1'b1;
        beat_index_q <= advance ? BeatW'(1) : '0;
      end else if (row_valid_q && advance) begin
        beat_index_q <= beat_index_q + 1'b1;
        if (beat_index_q == BeatW'(ROW_BEATS - 1)) begin
          row_valid_q <= 1'b0;
        end
      end
      if (beat_fire) begin
        burst_beat_q <= beat_last ? '0 : burst_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pend_q) begin
      row_q <= rdata;
    end
  end

  // Count bursts and responses per job
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx
    logic sent;
    logic answered;

    assign sent = req_fire && (req_head.ctx == ctx_t'(c));
    assign answered = rsp_valid_i && (rsp_i.cookie == WR_COOKIE_W'(c));
    assign finished[c] = active_q[c] && issued_q[c] && (outstanding_q[c] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[c] <= 1'b0;
        issued_q[c] <= 1'b0;
        err_q[c] <= 1'b0;
        outstanding_q[c] <= '0;
      end else begin
        if (job_valid_i && (job_i.ctx == ctx_t'(c))) begin
          active_q[c] <= 1'b1;
          issued_q[c] <= 1'b0;
          err_q[c] <= 1'b0;
        end else if (finished[c] && (done_ctx == ctx_t'(c))) begin
          active_q[c] <= 1'b0;
        end
        if (sent && req_head.last) begin
          issued_q[c] <= 1'b1;
        end
        if (answered && rsp_i.err) begin
          err_q[c] <= 1'b1;
        end
        if (sent && !answered) begin
          outstanding_q[c] <= outstanding_q[c] + 1'b1;
        end else if (answered && !sent) begin
          outstanding_q[c] <= outstanding_q[c] - 1'b1;
        end
      end
    end

    `YR_ASSERT_NEVER(job_while_active_a, job_valid_i && (job_i.ctx == ctx_t'(c)) && active_q[c])
    `YR_ASSERT_NEVER(row_without_job_a, row_valid_i && (row_ctx_i == ctx_t'(c)) && !active_q[c])
    `YR_ASSERT_NEVER(stray_response_a, answered && (outstanding_q[c] == '0))
  end

  // Report one finished job per cycle
  always_comb begin
    done_ctx = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (finished[c]) begin
        done_ctx = ctx_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= finished != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    done_o.ctx <= done_ctx;
    done_o.err <= err_q[done_ctx];
  end

  `YR_ASSERT(head_addr_a, (!plan_valid_q && (wr_ptr_q != plan_ptr_q)) |->
                         (head_addr == base_q[head.ctx] + row_addr_t'(head.row)))
  `YR_ASSERT(filled_a, filled_q == (rd_ptr_q != wr_ptr_q))
  `YR_ASSERT(addr_copies_a, (wr_addr_q == wr_ptr_q[PtrW-1:0]) && (rd_addr_q == rd_ptr_q[PtrW-1:0]))
  `YR_ASSERT_NEVER(ring_overflow_a, row_valid_i && ((wr_ptr_q - rd_ptr_q) == ptr_t'(OUT_BUF_ROWS)))
  `YR_ASSERT_STABLE(req_stable_a, req_valid_o, req_ready_i, req_o)
  `YR_ASSERT_STABLE(beat_stable_a, beat_valid_o, beat_ready_i, beat_o)
  `YR_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_i)
  `YR_ASSERT(burst_gapless_a, (beat_fire && !beat_last) |=> beat_valid_o)

endmodule
