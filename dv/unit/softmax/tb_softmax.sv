// Online softmax testbench

module tb_softmax;
  import yr_pkg::*;
  import yr_fp_pkg::*;

  import "DPI-C" function void sm_init(input int seed);
  import "DPI-C" function int unsigned sm_score();
  import "DPI-C" function void sm_row(
    input int ctx,
    input int row,
    input int first,
    input int fin,
    input int visible,
    input int unsigned s0,
    input int unsigned s1,
    input int unsigned s2,
    input int unsigned s3,
    output real alpha,
    output real p0,
    output real p1,
    output real p2,
    output real p3,
    output int acc_read
  );
  import "DPI-C" function int sm_close(
    input real expected,
    input int unsigned got_bits,
    input real bound
  );
  import "DPI-C" function void sm_stat(
    input  int  ctx,
    input  int  row,
    output real m,
    output real l,
    output int  seen
  );
  import "DPI-C" function void sm_set_stat(
    input int ctx,
    input int row,
    input int unsigned m_bits,
    input int unsigned l_bits,
    input int seen
  );
  import "DPI-C" function real sm_value(input int unsigned bits);

  localparam softmax_timing_t SoftmaxT = softmax_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_MAX_LAT, EXP2_LAT, RECIP_LAT
  );
  localparam pv_timing_t PvT = pv_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_BF16_MUL_LAT, TO_BF16_LAT
  );
  localparam int unsigned GroupCycles = stream_group_cycles(
      SoftmaxT.write, PvT.acc_read, PvT.write
  );
  // Bounds on relative error: one step of the recurrence, and a sum carried over many groups
  localparam real StepBound = 1.0 / 65536.0;
  localparam real SumBound = 1.0 / 16384.0;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned NumJobs = 24;

  typedef struct {
    row_tag_t tag;
    logic [GROUP_TOKENS-1:0] visible;
    logic acc_read;
    real alpha;
    real prob[GROUP_TOKENS];
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned last_start = 0;
  int seed = 1;
  int failures = 0;
  int rows_checked = 0;
  int stats_checked = 0;
  expect_t expected[$];

  logic score_valid = 1'b0;
  score_row_t score;
  logic prob_valid;
  prob_row_t prob;
  logic stat_rd_valid = 1'b0;
  ctx_row_t stat_rd;
  logic stat_rd_ready;
  logic stat_rsp_valid;
  row_stat_t stat_rsp;
  logic stat_rsp_ready = 1'b0;
  logic stat_wr_valid = 1'b0;
  stat_wr_t stat_wr;
  logic stat_wr_ready;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL tb_softmax: watchdog at cycle %0d", cycle);
    end
  end

  yr_softmax dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .score_valid_i   (score_valid),
      .score_i         (score),
      .prob_valid_o    (prob_valid),
      .prob_o          (prob),
      .stat_rd_valid_i (stat_rd_valid),
      .stat_rd_i       (stat_rd),
      .stat_rd_ready_o (stat_rd_ready),
      .stat_rsp_valid_o(stat_rsp_valid),
      .stat_rsp_o      (stat_rsp),
      .stat_rsp_ready_i(stat_rsp_ready),
      .stat_wr_valid_i (stat_wr_valid),
      .stat_wr_i       (stat_wr),
      .stat_wr_ready_o (stat_wr_ready)
  );

  // Tasks drive at the falling edge and look at ready a little later, so that every simulator
  // sees the transfer at the next rising edge
  `define HANDSHAKE(valid, ready) \
    valid = 1'b1; \
    #1; \
    while (!(ready)) begin \
      @(negedge clk); \
      #1; \
    end \
    @(negedge clk); \
    valid = 1'b0

  `define WAIT_VALID(valid) \
    #1; \
    while (!(valid)) begin \
      @(negedge clk); \
      #1; \
    end

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $error("FAIL tb_softmax: %s", what);
    end
  endfunction

  // One group or finalize pass over rows 0 to rows - 1, started as the QK issue would
  task automatic drive_pass(int ctx, int rows, bit first, bit fin, int all_masked);
    while ((cycle - last_start < GroupCycles) || cycle[0]) @(negedge clk);
    last_start = cycle;
    for (int r = 0; r < rows; r++) begin
      score_row_t row;
      expect_t e;
      int acc_read;
      real p[GROUP_TOKENS];
      row.tag = '0;
      row.tag.ctx = ctx_t'(ctx);
      row.tag.row = row_idx_t'(r);
      row.tag.fin = fin;
      row.tag.first = first && !fin;
      row.tag.group_start = !fin && (r == 0);
      row.tag.page_end = !fin && (r == rows - 1);
      row.tag.pass_end = fin && (r == rows - 1);
      row.visible = fin ? '0 : GROUP_TOKENS'($urandom());
      if (r == all_masked || $urandom_range(9) == 0) row.visible = '0;
      for (int j = 0; j < GROUP_TOKENS; j++) begin
        row.score[j] = row.visible[j] ? sm_score() : FP32_NEG_INF;
      end
      sm_row(ctx, r, int'(first), int'(fin), int'(row.visible), row.score[0], row.score[1],
             row.score[2], row.score[3], e.alpha, p[0], p[1], p[2], p[3], acc_read);
      e.tag = row.tag;
      e.visible = fin ? '0 : row.visible;
      e.acc_read = acc_read[0];
      e.prob = p;
      expected.push_back(e);
      score_valid = 1'b1;
      score = row;
      @(negedge clk);
    end
    score_valid = 1'b0;
  endtask

  // Compare each row leaving the unit with the reference
  always @(posedge clk) begin
    expect_t e;
    if (rst_n && prob_valid) begin
      if (expected.size() == 0) begin
        fail("row out of nowhere");
      end else begin
        e = expected.pop_front();
        rows_checked++;
        if (prob.tag != e.tag || prob.visible != e.visible || prob.acc_read != e.acc_read) begin
          fail($sformatf(
               "row %p visible %b acc_read %b, expected %p %b %b",
               prob.tag,
               prob.visible,
               prob.acc_read,
               e.tag,
               e.visible,
               e.acc_read
               ));
        end
        if (!sm_close(e.alpha, prob.alpha, e.tag.fin ? SumBound : StepBound)) begin
          fail($sformatf(
               "context %0d row %0d%s: alpha %g, expected %g",
               e.tag.ctx,
               e.tag.row,
               e.tag.fin ? " finalize" : "",
               sm_value(
                   prob.alpha
               ),
               e.alpha
               ));
        end
        for (int j = 0; j < GROUP_TOKENS; j++) begin
          if (!sm_close(e.prob[j], prob.prob[j], StepBound)) begin
            fail($sformatf(
                 "context %0d row %0d: p%0d %g, expected %g",
                 e.tag.ctx,
                 e.tag.row,
                 j,
                 sm_value(
                     prob.prob[j]
                 ),
                 e.prob[j]
                 ));
          end
        end
      end
    end
  end

  // Scheduler port: read a row's statistics, and write them as a fill does
  task automatic read_stat(int ctx, int row, output row_stat_t stat);
    stat_rd = '{ctx: ctx_t'(ctx), row: row_idx_t'(row)};
    `HANDSHAKE(stat_rd_valid, stat_rd_ready);
    repeat ($urandom_range(2)) @(negedge clk);
    stat_rsp_ready = 1'b1;
    `WAIT_VALID(stat_rsp_valid);
    stat = stat_rsp;
    @(negedge clk);
    stat_rsp_ready = 1'b0;
  endtask

  task automatic write_stat(int ctx, int row, row_stat_t stat);
    stat_wr = '{ctx: ctx_t'(ctx), row: row_idx_t'(row), stat: stat};
    `HANDSHAKE(stat_wr_valid, stat_wr_ready);
    sm_set_stat(ctx, row, stat.m, stat.l, int'(stat.seen));
  endtask

  task automatic check_stats(int ctx, int rows);
    row_stat_t stat;
    real m;
    real l;
    int seen;
    for (int r = 0; r < rows; r++) begin
      read_stat(ctx, r, stat);
      sm_stat(ctx, r, m, l, seen);
      stats_checked++;
      if (stat.seen != seen[0]) begin
        fail($sformatf("context %0d row %0d: seen %0b, expected %0d", ctx, r, stat.seen, seen));
      end else if (seen != 0 && (!sm_close(m, stat.m, 0.0) || !sm_close(l, stat.l, SumBound))) begin
        fail($sformatf(
             "context %0d row %0d: m %g l %g, expected %g %g",
             ctx,
             r,
             sm_value(
                 stat.m
             ),
             sm_value(
                 stat.l
             ),
             m,
             l
             ));
      end
    end
  endtask

  // Copy a context's statistics into another one, as a spill and a later fill do
  task automatic move_stats(int from, int to, int rows);
    row_stat_t stat;
    for (int r = 0; r < rows; r++) begin
      read_stat(from, r, stat);
      write_stat(to, r, stat);
    end
  endtask

  task automatic drain();
    repeat (SoftmaxT.write + 4) @(negedge clk);
  endtask

  initial begin
    int ctx_rows[NUM_CONTEXTS];
    int ctx_groups[NUM_CONTEXTS];
    int ctx_masked[NUM_CONTEXTS];
    int jobs_done = 0;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sm_init(seed);
    $display("tb_softmax: seed %0d, %0d cycles per group at least", seed, GroupCycles);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Short directed case: one row, first group, all tokens masked, then finalize
    drive_pass(0, 1, 1'b1, 1'b0, 0);
    drive_pass(0, 1, 1'b0, 1'b1, -1);
    drain();
    check_stats(0, 1);
    $display("tb_softmax: cycle %0d, masked single row done", cycle);

    // Jobs on all four contexts, groups interleaved at random
    for (int c = 0; c < NUM_CONTEXTS; c++) ctx_groups[c] = 0;
    while (jobs_done < NumJobs) begin
      int c = $urandom_range(NUM_CONTEXTS - 1);
      if (ctx_groups[c] == 0) begin
        ctx_rows[c]   = ($urandom_range(3) == 0) ? MAX_ROWS : $urandom_range(1, MAX_ROWS);
        ctx_groups[c] = $urandom_range(1, 12);
        ctx_masked[c] = $urandom_range(ctx_rows[c] - 1);
        drive_pass(c, ctx_rows[c], 1'b1, 1'b0, ctx_masked[c]);
      end else begin
        drive_pass(c, ctx_rows[c], 1'b0, 1'b0, ctx_masked[c]);
      end
      ctx_groups[c]--;

      // Spill and refill a context beside the others now and then
      if (ctx_groups[c] != 0 && $urandom_range(7) == 0) begin
        int to = (c + 1 + $urandom_range(NUM_CONTEXTS - 2)) % NUM_CONTEXTS;
        if (ctx_groups[to] == 0) begin
          drain();
          check_stats(c, ctx_rows[c]);
          move_stats(c, to, ctx_rows[c]);
          ctx_rows[to]   = ctx_rows[c];
          ctx_groups[to] = ctx_groups[c];
          ctx_masked[to] = ctx_masked[c];
          ctx_groups[c]  = 0;
          $display("tb_softmax: cycle %0d, context %0d moved to %0d", cycle, c, to);
          continue;
        end
      end

      if (ctx_groups[c] == 0) begin
        drain();
        check_stats(c, ctx_rows[c]);
        drive_pass(c, ctx_rows[c], 1'b0, 1'b1, -1);
        jobs_done++;
      end
    end
    drain();

    if (expected.size() != 0) fail($sformatf("%0d rows never came out", expected.size()));
    if (failures != 0) begin
      $fatal(1, "FAIL tb_softmax: %0d failures in %0d rows", failures, rows_checked);
    end
    $display("PASS tb_softmax: seed %0d, %0d rows and %0d statistics checked in %0d cycles", seed,
             rows_checked, stats_checked, cycle);
    $finish;
  end

endmodule
