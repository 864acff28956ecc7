// Stream datapath testbench

module tb_datapath;
  import yr_pkg::*;
  import yr_fp_pkg::*;

  import "DPI-C" function void dp_init(
    input int seed,
    input int unsigned scale_bits
  );
  import "DPI-C" function int dp_job_new(
    input int prefix,
    input int nodes,
    input int grp,
    input int kind
  );
  import "DPI-C" function int unsigned dp_q_bits(
    input int id,
    input int row,
    input int chunk
  );
  import "DPI-C" function longint unsigned dp_mask_bits(
    input int id,
    input int row
  );
  import "DPI-C" function int unsigned dp_kv_bits(
    input int id,
    input int token,
    input int is_v,
    input int chunk
  );
  import "DPI-C" function int dp_check(
    input int id,
    input int row,
    input int dim,
    input int bits
  );
  import "DPI-C" function real dp_expected(
    input int id,
    input int row,
    input int dim
  );
  import "DPI-C" function longint dp_checked();
  import "DPI-C" function longint dp_within();
  import "DPI-C" function real dp_worst_ulps();
  import "DPI-C" function longint dp_nan_checked();
  import "DPI-C" function void dp_set_scale(input int unsigned scale_bits);
  import "DPI-C" function longint dp_unspecified_skipped();
  import "DPI-C" function longint dp_saturated_scores();
  import "DPI-C" function longint dp_infinite_outputs();

  // SOFTMAX_SCALE of 1/sqrt(128)
  localparam logic [31:0] Scale = 32'h3db5_04f3;
  localparam int unsigned WatchdogCycles = 60000;
  localparam real TargetShare = 0.999;
  localparam int unsigned MaxJobs = 16;
  // Job kinds of the reference, and a SOFTMAX_SCALE of 2^125 that saturates most scaled scores
  localparam int JobNormal = 0;
  localparam int JobNanLeaf = 1;
  localparam int JobHugeQk = 2;
  localparam int JobHugeV = 3;
  localparam int JobInfQ = 4;
  localparam logic [31:0] HugeScale = 32'h7e00_0000;
  localparam int unsigned ChunksPerRow = ROW_BITS / 32;
  localparam int unsigned ChunksPerWord = ROB_WORD_W / 32;

  typedef struct {
    int id;
    int prefix;
    int nodes;
    int grp;
    int rows;
    int ctx;
    int tenant;
    addr_t out;
    int pages;
    int done_pages;
    bit fin_sent;
    bit fin_done;
    bit bad_burst;
    int err_page;
  } job_t;

  typedef struct {
    int job;
    int page;
  } page_ref_t;

  typedef struct {
    int job;
    bit err;
  } expect_done_t;

  typedef struct {
    addr_t addr;
    int beats;
    int cookie;
    bit err;
  } burst_t;

  typedef struct {
    longint unsigned due;
    int cookie;
    bit err;
  } response_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] scale_bits = Scale;
  longint unsigned cycle = 0;
  int seed = 1;
  int failures = 0;

  job_t jobs[MaxJobs];
  int num_jobs = 0;
  int ctx_job[NUM_CONTEXTS];
  expect_done_t expect_done[NUM_CONTEXTS][$];
  page_ref_t plan[$];
  bit move_done = 1'b0;
  int move_job = -1;
  int move_after = 0;
  int move_to = 0;
  int feed_gap = 0;

  int busy_expected[NUM_TENANTS];
  int busy_seen[NUM_TENANTS];

  logic [AXI_DATA_W-1:0] memory[longint unsigned];
  burst_t granted[$];
  int beat_count = 0;
  response_t responses[$];

  bit measure = 1'b0;
  longint unsigned first_row_cycle = 0;
  longint unsigned last_row_cycle = 0;
  int rows_seen = 0;

  // Ports of the three units
  logic ticket_valid = 1'b0;
  ticket_t ticket;
  logic ticket_ready;
  logic busy_valid;
  tenant_t busy_tenant;
  logic word_valid = 1'b0;
  rd_word_t word;
  logic word_is_v;
  logic word_ready;
  logic fin_valid = 1'b0;
  fin_req_t fin;
  logic fin_ready;
  logic q_wr_valid = 1'b0;
  q_wr_t q_wr;
  logic q_wr_ready;
  logic mask_wr_valid = 1'b0;
  mask_wr_t mask_wr;
  logic mask_wr_ready;
  logic stat_rd_valid = 1'b0;
  ctx_row_t stat_rd;
  logic stat_rd_ready;
  logic stat_rsp_valid;
  row_stat_t stat_rsp;
  logic stat_wr_valid = 1'b0;
  stat_wr_t stat_wr;
  logic stat_wr_ready;
  logic acc_rd_valid = 1'b0;
  ctx_row_t acc_rd;
  logic acc_rd_ready;
  logic acc_rsp_valid;
  logic [ACC_ROW_BITS-1:0] acc_rsp;
  logic acc_wr_valid = 1'b0;
  acc_wr_t acc_wr;
  logic acc_wr_ready;
  logic out_req_valid;
  wr_req_t out_req;
  logic out_req_ready = 1'b0;
  logic out_beat_valid;
  wr_beat_t out_beat;
  logic out_beat_ready = 1'b0;
  logic out_rsp_valid = 1'b0;
  wr_rsp_t out_rsp;
  logic ticket_done_valid;
  stream_done_t ticket_done;
  logic fin_done_valid;
  stream_done_t fin_done;

  logic v_word_valid;
  v_word_t v_word;
  logic v_release_valid;
  logic v_release_slot;
  logic fin_job_valid;
  fin_req_t fin_job;
  logic out_credit;
  logic score_valid;
  score_row_t score;
  logic prob_valid;
  prob_row_t prob;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL tb_datapath: watchdog at cycle %0d", cycle);
    end
  end

  // Context loads and spill reads, idle unless a phase drives them
  logic [NUM_CONTEXTS-1:0] ctx_loading = '0;
  ctx_t release_ctx = '0;
  logic [MAX_ROWS-1:0] release_stat = '1;
  logic [MAX_ROWS-1:0] release_acc = '1;

  yr_qk_array u_qk (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .scale_i          (scale_bits),
      .ticket_valid_i   (ticket_valid),
      .ticket_i         (ticket),
      .ticket_ready_o   (ticket_ready),
      .loading_i        (ctx_loading),
      .release_ctx_i    (release_ctx),
      .release_stat_i   (release_stat),
      .release_acc_i    (release_acc),
      .word_valid_i     (word_valid),
      .word_i           (word),
      .word_is_v_i      (word_is_v),
      .word_ready_o     (word_ready),
      .fin_valid_i      (fin_valid),
      .fin_i            (fin),
      .fin_ready_o      (fin_ready),
      .q_wr_valid_i     (q_wr_valid),
      .q_wr_i           (q_wr),
      .q_wr_ready_o     (q_wr_ready),
      .mask_wr_valid_i  (mask_wr_valid),
      .mask_wr_i        (mask_wr),
      .mask_wr_ready_o  (mask_wr_ready),
      .v_word_valid_o   (v_word_valid),
      .v_word_o         (v_word),
      .v_release_valid_i(v_release_valid),
      .v_release_slot_i (v_release_slot),
      .fin_job_valid_o  (fin_job_valid),
      .fin_job_o        (fin_job),
      .out_credit_i     (out_credit),
      .score_valid_o    (score_valid),
      .score_o          (score),
      .busy_valid_o     (busy_valid),
      .busy_tenant_o    (busy_tenant)
  );

  // Count array-busy cycles per tenant
  always @(posedge clk) begin
    if (rst_n && busy_valid === 1'b1) busy_seen[busy_tenant]++;
  end

  task automatic check_busy(string phase);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (busy_seen[t] != busy_expected[t]) begin
        fail($sformatf(
             "%s: tenant %0d had %0d array-busy cycles, expected %0d",
             phase,
             t,
             busy_seen[t],
             busy_expected[t]
             ));
      end
      busy_seen[t] = 0;
      busy_expected[t] = 0;
    end
  endtask

  yr_softmax u_softmax (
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
      .stat_rsp_ready_i(1'b1),
      .stat_wr_valid_i (stat_wr_valid),
      .stat_wr_i       (stat_wr),
      .stat_wr_ready_o (stat_wr_ready)
  );

  yr_pv_array u_pv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .prob_valid_i       (prob_valid),
      .prob_i             (prob),
      .v_word_valid_i     (v_word_valid),
      .v_word_i           (v_word),
      .v_release_valid_o  (v_release_valid),
      .v_release_slot_o   (v_release_slot),
      .fin_job_valid_i    (fin_job_valid),
      .fin_job_i          (fin_job),
      .out_credit_o       (out_credit),
      .ticket_done_valid_o(ticket_done_valid),
      .ticket_done_o      (ticket_done),
      .fin_done_valid_o   (fin_done_valid),
      .fin_done_o         (fin_done),
      .out_req_valid_o    (out_req_valid),
      .out_req_o          (out_req),
      .out_req_ready_i    (out_req_ready),
      .out_beat_valid_o   (out_beat_valid),
      .out_beat_o         (out_beat),
      .out_beat_ready_i   (out_beat_ready),
      .out_rsp_valid_i    (out_rsp_valid),
      .out_rsp_i          (out_rsp),
      .acc_rd_valid_i     (acc_rd_valid),
      .acc_rd_i           (acc_rd),
      .acc_rd_ready_o     (acc_rd_ready),
      .acc_rsp_valid_o    (acc_rsp_valid),
      .acc_rsp_o          (acc_rsp),
      .acc_rsp_ready_i    (1'b1),
      .acc_wr_valid_i     (acc_wr_valid),
      .acc_wr_i           (acc_wr),
      .acc_wr_ready_o     (acc_wr_ready)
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
      $error("FAIL tb_datapath: %s", what);
    end
  endfunction

  // Job and page bookkeeping
  function automatic int prefix_pages(int j);
    return (jobs[j].prefix + PAGE_TOKENS - 1) / PAGE_TOKENS;
  endfunction

  function automatic int add_job(int prefix, int nodes, int grp, int ctx, addr_t out, int kind);
    job_t job;
    job.id = dp_job_new(prefix, nodes, grp, kind);
    job.prefix = prefix;
    job.nodes = nodes;
    job.grp = grp;
    job.rows = nodes * grp;
    job.ctx = ctx;
    job.tenant = (5 * num_jobs + 3) % NUM_TENANTS;
    job.out = out;
    job.pages = (prefix + PAGE_TOKENS - 1) / PAGE_TOKENS + (nodes + PAGE_TOKENS - 1) / PAGE_TOKENS;
    job.done_pages = 0;
    job.fin_sent = 1'b0;
    job.fin_done = 1'b0;
    job.bad_burst = 1'b0;
    job.err_page = -1;
    jobs[num_jobs] = job;
    ctx_job[ctx] = num_jobs;
    return num_jobs++;
  endfunction

  function automatic logic [ROW_BITS-1:0] q_row(int j, int row);
    logic [ROW_BITS-1:0] data;
    for (int c = 0; c < ChunksPerRow; c++) begin
      data[32*c+:32] = dp_q_bits(jobs[j].id, row, c);
    end
    return data;
  endfunction

  function automatic logic [ROB_WORD_W-1:0] kv_word(int j, int token, bit is_v, int half);
    logic [ROB_WORD_W-1:0] data;
    for (int c = 0; c < ChunksPerWord; c++) begin
      data[32*c+:32] = dp_kv_bits(jobs[j].id, token, is_v, half * ChunksPerWord + c);
    end
    return data;
  endfunction

  // Scheduler side: context loads, spill and fill
  task automatic write_q(int ctx, int row, logic [ROW_BITS-1:0] data);
    q_wr = '{ctx: ctx_t'(ctx), row: row_idx_t'(row), data: data};
    `HANDSHAKE(q_wr_valid, q_wr_ready);
  endtask

  task automatic write_mask(int ctx, int row, logic [MAX_NODES-1:0] mask);
    mask_wr = '{ctx: ctx_t'(ctx), row: row_idx_t'(row), mask: mask};
    `HANDSHAKE(mask_wr_valid, mask_wr_ready);
  endtask

  task automatic load_context(int j, int ctx);
    for (int r = 0; r < jobs[j].rows; r++) begin
      write_q(ctx, r, q_row(j, r));
      write_mask(ctx, r, MAX_NODES'(dp_mask_bits(jobs[j].id, r)));
    end
  endtask

  task automatic read_stat(int ctx, int row, output row_stat_t stat);
    stat_rd = '{ctx: ctx_t'(ctx), row: row_idx_t'(row)};
    `HANDSHAKE(stat_rd_valid, stat_rd_ready);
    `WAIT_VALID(stat_rsp_valid);
    stat = stat_rsp;
    @(negedge clk);
  endtask

  task automatic read_acc(int ctx, int row, output logic [ACC_ROW_BITS-1:0] data);
    acc_rd = '{ctx: ctx_t'(ctx), row: row_idx_t'(row)};
    `HANDSHAKE(acc_rd_valid, acc_rd_ready);
    `WAIT_VALID(acc_rsp_valid);
    data = acc_rsp;
    @(negedge clk);
  endtask

  task automatic write_stat(int ctx, int row, row_stat_t stat);
    stat_wr = '{ctx: ctx_t'(ctx), row: row_idx_t'(row), stat: stat};
    `HANDSHAKE(stat_wr_valid, stat_wr_ready);
  endtask

  task automatic write_acc(int ctx, int row, logic [ACC_ROW_BITS-1:0] data);
    acc_wr = '{ctx: ctx_t'(ctx), row: row_idx_t'(row), data: data};
    `HANDSHAKE(acc_wr_valid, acc_wr_ready);
  endtask

  // Move a drained job to another context, as a spill followed by a fill
  task automatic move_context(int j, int to);
    row_stat_t stats[MAX_ROWS];
    logic [ACC_ROW_BITS-1:0] accs[MAX_ROWS];
    int from = jobs[j].ctx;
    $display("tb_datapath: cycle %0d, moving job %0d from context %0d to %0d", cycle, j, from, to);
    for (int r = 0; r < jobs[j].rows; r++) begin
      read_stat(from, r, stats[r]);
      read_acc(from, r, accs[r]);
    end
    load_context(j, to);
    for (int r = 0; r < jobs[j].rows; r++) begin
      write_stat(to, r, stats[r]);
      write_acc(to, r, accs[r]);
    end
    jobs[j].ctx = to;
    ctx_job[to] = j;
  endtask

  // KV fetch side: a ticket, then each group's K words and V words
  task automatic send_word(logic [ROB_WORD_W-1:0] data, bit is_v, bit err);
    while ($urandom_range(
        99
    ) < feed_gap) begin
      @(negedge clk);
    end
    word = '{data: data, beats_m1: 2'd3, last: 1'b0, err: err};
    word_is_v = is_v;
    `HANDSHAKE(word_valid, word_ready);
  endtask

  task automatic feed_page(int j, int p);
    int first_token;
    int tokens;
    int base;
    bit tree;
    int count;
    if (j == move_job && p >= move_after) begin
      while (!move_done) @(negedge clk);
    end
    tree = p >= prefix_pages(j);
    if (tree) begin
      first_token = (p - prefix_pages(j)) * PAGE_TOKENS;
      tokens = jobs[j].nodes - first_token;
      base = jobs[j].prefix + first_token;
    end else begin
      first_token = p * PAGE_TOKENS;
      tokens = jobs[j].prefix - first_token;
      base = first_token;
    end
    if (tokens > PAGE_TOKENS) tokens = PAGE_TOKENS;
    ticket = '{
        ctx: ctx_t'(jobs[j].ctx),
        tenant: tenant_t'(jobs[j].tenant),
        rows_m1: ROW_W'(jobs[j].rows - 1),
        tokens: 5'(tokens),
        tree: tree,
        node_base: NODE_W'(tree ? first_token : 0),
        first: p == 0,
        last: p == jobs[j].pages - 1
    };
    expect_done[jobs[j].ctx].push_back('{job: j, err: p == jobs[j].err_page});
    busy_expected[jobs[j].tenant] += jobs[j].rows * ((tokens + GROUP_TOKENS - 1) / GROUP_TOKENS);
    `HANDSHAKE(ticket_valid, ticket_ready);
    count = 0;
    for (int g = 0; g < tokens; g += GROUP_TOKENS) begin
      int t = (tokens - g > GROUP_TOKENS) ? GROUP_TOKENS : tokens - g;
      for (int is_v = 0; is_v < 2; is_v++) begin
        for (int w = 0; w < 2 * t; w++) begin
          send_word(kv_word(j, base + g + w / 2, is_v[0], w % 2), is_v[0],
                    (p == jobs[j].err_page) && (count == 5));
          count++;
        end
      end
    end
  endtask

  task automatic feed_plan();
    while (plan.size() != 0) begin
      page_ref_t next = plan.pop_front();
      feed_page(next.job, next.page);
    end
  endtask

  // Pages of several jobs, each job in its own order, mixed at random
  task automatic make_plan(int first_job, int last_job, bit alternate);
    int next_page[MaxJobs];
    int left = 0;
    int pick = first_job;
    for (int j = first_job; j <= last_job; j++) begin
      next_page[j] = 0;
      left += jobs[j].pages;
    end
    while (left != 0) begin
      if (alternate) begin
        pick = (pick == last_job) ? first_job : pick + 1;
      end else begin
        pick = first_job + $urandom_range(last_job - first_job);
      end
      if (next_page[pick] == jobs[pick].pages) continue;
      if (pick == move_job && next_page[pick] == move_after) begin
        bit others = 1'b0;
        for (int j = first_job; j <= last_job; j++) begin
          if (j != pick && next_page[j] != jobs[j].pages) others = 1'b1;
        end
        if (others) continue;
      end
      plan.push_back('{job: pick, page: next_page[pick]});
      next_page[pick]++;
      left--;
    end
  endtask

  // Finalize each job once all its pages are back, or only once every job's pages are back
  task automatic finalize_jobs(int first_job, int last_job, bit together);
    int finished = 0;
    for (int j = first_job; j <= last_job && together; j++) begin
      while (jobs[j].done_pages != jobs[j].pages) @(negedge clk);
    end
    while (finished != last_job - first_job + 1) begin
      bit sent = 1'b0;
      for (int j = first_job; j <= last_job && !sent; j++) begin
        if (!jobs[j].fin_sent && jobs[j].done_pages == jobs[j].pages) begin
          fin = '{ctx: ctx_t'(jobs[j].ctx), rows_m1: ROW_W'(jobs[j].rows - 1), out: jobs[j].out};
          `HANDSHAKE(fin_valid, fin_ready);
          jobs[j].fin_sent = 1'b1;
          finished++;
          sent = 1'b1;
        end
      end
      if (!sent) @(negedge clk);
    end
    for (int j = first_job; j <= last_job; j++) begin
      while (!jobs[j].fin_done) @(negedge clk);
    end
  endtask

  task automatic mover();
    if (move_job < 0) return;
    while (!(jobs[ctx_job[move_to]].fin_done && jobs[move_job].done_pages == move_after)) begin
      @(negedge clk);
    end
    move_context(move_job, move_to);
    move_done = 1'b1;
  endtask

  // Score every output element of a job against the double-precision reference
  task automatic check_outputs(int j);
    int bad = 0;
    int missing = 0;
    for (int r = 0; r < jobs[j].rows; r++) begin
      for (int b = 0; b < ROW_BEATS; b++) begin
        longint unsigned key = (longint'(jobs[j].out) + r * ROW_BYTES + b * BEAT_BYTES) / BEAT_BYTES;
        logic [AXI_DATA_W-1:0] beat;
        if (!memory.exists(key)) begin
          missing++;
          continue;
        end
        beat = memory[key];
        for (int e = 0; e < AXI_DATA_W / BF16_W; e++) begin
          int dim = b * (AXI_DATA_W / BF16_W) + e;
          if (!dp_check(jobs[j].id, r, dim, int'(beat[BF16_W*e+:BF16_W]))) begin
            bad++;
            if (bad <= 3) begin
              $display("tb_datapath: job %0d row %0d dim %0d got %h expected %g", j, r, dim,
                       beat[BF16_W*e+:BF16_W], dp_expected(jobs[j].id, r, dim));
            end
          end
        end
      end
    end
    if (missing != 0) fail($sformatf("job %0d: %0d output beats never written", j, missing));
    $display("tb_datapath: job %0d (%0d rows, prefix %0d, %0d nodes): %0d elements beyond 2 ulps",
             j, jobs[j].rows, jobs[j].prefix, jobs[j].nodes, bad);
  endtask

  // Page retire and finalize reports
  always @(posedge clk) begin
    expect_done_t e;
    int j;
    if (rst_n && ticket_done_valid) begin
      if (expect_done[ticket_done.ctx].size() == 0) begin
        fail($sformatf("page retired on idle context %0d", ticket_done.ctx));
      end else begin
        e = expect_done[ticket_done.ctx].pop_front();
        if (ticket_done.err != e.err) begin
          fail($sformatf("job %0d page error flag %0b, expected %0b", e.job, ticket_done.err, e.err
               ));
        end
        jobs[e.job].done_pages++;
      end
    end
    if (rst_n && fin_done_valid) begin
      j = ctx_job[fin_done.ctx];
      if (!jobs[j].fin_sent || jobs[j].fin_done) begin
        fail($sformatf("unexpected finalize report on context %0d", fin_done.ctx));
      end
      if (fin_done.err != jobs[j].bad_burst) begin
        fail($sformatf("job %0d finalize error flag %0b", j, fin_done.err));
      end
      jobs[j].fin_done = 1'b1;
      $display("tb_datapath: cycle %0d, job %0d finalized", cycle, j);
    end
  end

  // Rows leaving the QK array while the stream is timed
  always @(posedge clk) begin
    if (measure && score_valid && !score.tag.fin) begin
      if (rows_seen == 0) first_row_cycle = cycle;
      last_row_cycle = cycle;
      rows_seen++;
    end
  end

  // Write port and memory: random grant, gapless beats, random beat stalls, responses out of order

  always @(posedge clk) begin
    burst_t burst;
    int job;
    if (rst_n) begin
      if (granted.size() != 0) begin
        if (!out_beat_valid) begin
          fail("beat missing in a granted output burst");
        end else if (out_beat_ready) begin
          burst = granted[0];
          memory[(burst.addr+beat_count*BEAT_BYTES)/BEAT_BYTES] = out_beat.data;
          if (out_beat.strb != '1) fail("partial output beat");
          beat_count++;
          if (out_beat.last != (beat_count == burst.beats)) fail("wrong last flag");
          if (beat_count == burst.beats) begin
            responses.push_back('{due: cycle + $urandom_range(3, 40), cookie: burst.cookie,
                                err: burst.err});
            void'(granted.pop_front());
            beat_count = 0;
          end
        end
      end
      if (out_req_valid && out_req_ready) begin
        job = ctx_job[out_req.cookie];
        burst.addr = out_req.addr;
        burst.beats = out_req.beats_m1 + 1;
        burst.cookie = out_req.cookie;
        burst.err = jobs[job].bad_burst && (out_req.addr == jobs[job].out);
        if (out_req.addr[4:0] != '0 ||
            (out_req.addr[11:0] + burst.beats * BEAT_BYTES) > KV_HALF_BYTES) begin
          fail($sformatf("burst at %h of %0d beats crosses 4 KiB", out_req.addr, burst.beats));
        end
        granted.push_back(burst);
      end
      // Hold off one beat in five outside the timed stream, as the write port does while W stalls
      out_beat_ready <= granted.size() != 0 && (measure || $urandom_range(99) >= 20);
      out_req_ready  <= $urandom_range(99) < 60;
      out_rsp_valid  <= 1'b0;
      foreach (responses[i]) begin
        if (responses[i].due <= cycle) begin
          out_rsp_valid <= 1'b1;
          out_rsp <= '{cookie: WR_COOKIE_W'(responses[i].cookie), err: responses[i].err};
          responses.delete(i);
          break;
        end
      end
    end else begin
      out_beat_ready <= 1'b0;
      out_req_ready  <= 1'b0;
      out_rsp_valid  <= 1'b0;
    end
  end

  // No port takes a transfer while the block is in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if ({ticket_ready, word_ready, fin_ready, q_wr_ready, mask_wr_ready, stat_rd_ready,
           stat_wr_ready, acc_rd_ready, acc_wr_ready, out_req_valid, out_beat_valid} !== '0) begin
        fail("a port is ready or valid in reset");
      end
    end
  end

  // Follow a spill of the victim's rows from the first page of a new job on the spilled context:
  // the ticket waits for the loading flag, and each row of the first group for its release
  logic [MAX_ROWS-1:0] released_q = '1;
  logic [MAX_ROWS-1:0] stat_released_q = '1;
  logic [MAX_ROWS-1:0] acc_released_q = '1;
  int takeover_ctx = -1;
  longint loaded_at;
  longint ticket_at;
  int held_cycles;

  always @(posedge clk) begin
    released_q <= release_stat & release_acc;
    stat_released_q <= release_stat;
    acc_released_q <= release_acc;
    if (rst_n && takeover_ctx >= 0) begin
      if (u_qk.u_issue.issue_valid_o && !u_qk.u_issue.issue_o.tag.fin &&
          u_qk.u_issue.issue_o.tag.first && int'(u_qk.u_issue.issue_o.tag.ctx) == takeover_ctx &&
          !released_q[u_qk.u_issue.issue_o.tag.row]) begin
        fail($sformatf(
             "row %0d of the new job issued before the spill read it", u_qk.u_issue.issue_o.tag.row
             ));
      end
      if (u_qk.u_issue.row_held) held_cycles++;
      if (u_softmax.u_store.wr_valid_i && int'(u_softmax.u_store.wr_ctx_i) == takeover_ctx &&
          !stat_released_q[u_softmax.u_store.wr_row_i]) begin
        fail($sformatf(
             "statistics of row %0d written before the spill read them", u_softmax.u_store.wr_row_i
             ));
      end
      if (u_pv.u_store.wr_valid_i && int'(u_pv.u_store.wr_ctx_i) == takeover_ctx &&
          !acc_released_q[u_pv.u_store.wr_row_i]) begin
        fail($sformatf("accumulator row %0d written before the spill read it", u_pv.u_store.wr_row_i
             ));
      end
      if (ticket_valid && ticket_ready && int'(ticket.ctx) == takeover_ctx && ticket.first) begin
        ticket_at = cycle;
      end
    end
  end

  task automatic takeover_spill(int j, int behind, int victim_rows);
    int ctx = jobs[j].ctx;
    takeover_ctx = ctx;
    held_cycles = 0;
    ticket_at = -1;
    ctx_loading[ctx] = 1'b1;
    release_ctx = ctx_t'(ctx);
    for (int r = 0; r < MAX_ROWS; r++) begin
      release_stat[r] = r >= victim_rows;
      release_acc[r]  = r >= victim_rows;
    end
    plan.push_back('{job: j, page: 0});
    for (int p = 0; p < jobs[behind].pages; p++) plan.push_back('{job: behind, page: p});
    for (int p = 1; p < jobs[j].pages; p++) plan.push_back('{job: j, page: p});
    fork
      feed_plan();
      finalize_jobs(j, behind, 1'b0);
      begin
        repeat (200) @(negedge clk);
        load_context(j, ctx);
        @(negedge clk);
        ctx_loading[ctx] = 1'b0;
        loaded_at = cycle;
        for (int r = 0; r < victim_rows; r++) begin
          repeat (3) @(negedge clk);
          release_stat[r] = 1'b1;
        end
        for (int r = 0; r < victim_rows; r++) begin
          repeat (16) @(negedge clk);
          release_acc[r] = 1'b1;
        end
      end
    join
    takeover_ctx = -1;
    $display(
        "tb_datapath: first ticket taken at cycle %0d, loaded at %0d, first group held %0d cycles",
        ticket_at, loaded_at, held_cycles);
    if (ticket_at < loaded_at) fail("the first ticket was taken before its context was loaded");
    if (held_cycles == 0) fail("no row of the new job waited for the spill");
  endtask

  // Reset the block and forget everything in flight
  task automatic restart(int first_job, int last_job);
    rst_n = 1'b0;
    {ticket_valid, word_valid, fin_valid, q_wr_valid, mask_wr_valid} = '0;
    {stat_rd_valid, stat_wr_valid, acc_rd_valid, acc_wr_valid} = '0;
    repeat (4) @(negedge clk);
    plan.delete();
    for (int c = 0; c < NUM_CONTEXTS; c++) expect_done[c].delete();
    granted.delete();
    responses.delete();
    beat_count = 0;
    for (int j = first_job; j <= last_job; j++) begin
      for (int r = 0; r < jobs[j].rows; r++) begin
        for (int b = 0; b < ROW_BEATS; b++) begin
          memory.delete((longint'(jobs[j].out) + r * ROW_BYTES + b * BEAT_BYTES) / BEAT_BYTES);
        end
      end
      jobs[j].done_pages = 0;
      jobs[j].fin_sent   = 1'b0;
      jobs[j].fin_done   = 1'b0;
    end
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  initial begin
    longint checked;
    longint inside_limit;
    real share;
    int groups;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    dp_init(seed, Scale);
    $display("tb_datapath: seed %0d", seed);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Mixed jobs with word gaps, a word error, an output error and a context move
    void'(add_job(1, 1, 1, 0, 40'h40_3000_0000, JobNormal));
    void'(add_job(15, 23, 2, 1, 40'h40_3001_0700, JobNormal));
    void'(add_job(16, 64, 1, 2, 40'h40_3002_0300, JobNanLeaf));
    void'(add_job(17, 16, 4, 3, 40'h40_3003_0f00, JobNormal));
    jobs[2].err_page = 1;
    jobs[3].bad_burst = 1'b1;
    move_job = 1;
    move_after = 2;
    move_to = 0;
    for (int j = 0; j < num_jobs; j++) load_context(j, jobs[j].ctx);
    $display("tb_datapath: cycle %0d, contexts loaded, mixed stream starts", cycle);
    make_plan(0, 3, 1'b0);
    feed_gap = 20;
    fork
      feed_plan();
      finalize_jobs(0, 3, 1'b0);
      mover();
    join
    for (int j = 0; j <= 3; j++) check_outputs(j);
    check_busy("mixed stream");

    // Two 64-row jobs with words always ready, timed at the QK output
    void'(add_job(64, 1, 64, 0, 40'h40_3004_0000, JobNormal));
    void'(add_job(48, 2, 32, 1, 40'h40_3005_0100, JobNormal));
    load_context(4, 0);
    load_context(5, 1);
    groups = 0;
    for (int j = 4; j <= 5; j++) begin
      groups += (jobs[j].prefix + GROUP_TOKENS - 1) / GROUP_TOKENS;
      groups += (jobs[j].nodes + GROUP_TOKENS - 1) / GROUP_TOKENS;
    end
    $display("tb_datapath: cycle %0d, timed stream of %0d groups starts", cycle, groups);
    make_plan(4, 5, 1'b1);
    feed_gap = 0;
    measure  = 1'b1;
    fork
      feed_plan();
      finalize_jobs(4, 5, 1'b1);
    join
    measure = 1'b0;
    for (int j = 4; j <= 5; j++) check_outputs(j);
    check_busy("timed stream");

    // Reset in the middle of two jobs, then the same jobs again from the start
    void'(add_job(40, 8, 4, 2, 40'h40_3006_0800, JobNormal));
    void'(add_job(24, 9, 7, 3, 40'h40_3007_0000, JobNormal));
    load_context(6, 2);
    load_context(7, 3);
    make_plan(6, 7, 1'b0);
    feed_gap = 10;
    fork
      begin
        fork
          feed_plan();
          finalize_jobs(6, 7, 1'b0);
        join
      end
      repeat ($urandom_range(150, 600)) @(negedge clk);
    join_any
    disable fork;
    $display("tb_datapath: cycle %0d, reset with %0d and %0d pages of jobs 6 and 7 retired", cycle,
             jobs[6].done_pages, jobs[7].done_pages);
    restart(6, 7);
    foreach (busy_seen[t]) begin
      busy_seen[t] = 0;
      busy_expected[t] = 0;
    end
    load_context(6, 2);
    load_context(7, 3);
    make_plan(6, 7, 1'b0);
    fork
      feed_plan();
      finalize_jobs(6, 7, 1'b0);
    join
    for (int j = 6; j <= 7; j++) check_outputs(j);
    check_busy("stream after reset");

    // Extreme inputs: scores beyond the FP32 range, overflowing outputs and an infinite Q element
    void'(add_job(20, 8, 2, 0, 40'h40_3008_0000, JobHugeQk));
    void'(add_job(17, 6, 3, 1, 40'h40_3009_0000, JobHugeV));
    void'(add_job(9, 12, 2, 2, 40'h40_300a_0000, JobInfQ));
    void'(add_job(12, 5, 1, 3, 40'h40_300b_0000, JobNormal));
    for (int j = 8; j <= 11; j++) load_context(j, j - 8);
    $display("tb_datapath: cycle %0d, extreme inputs start", cycle);
    make_plan(8, 11, 1'b0);
    feed_gap = 10;
    fork
      feed_plan();
      finalize_jobs(8, 11, 1'b0);
    join
    for (int j = 8; j <= 11; j++) check_outputs(j);
    check_busy("extreme inputs");

    // Change the scale between jobs so that the scaling itself saturates
    scale_bits = HugeScale;
    dp_set_scale(HugeScale);
    repeat (8) @(negedge clk);
    void'(add_job(30, 10, 2, 0, 40'h40_300c_0000, JobNormal));
    void'(add_job(16, 16, 4, 1, 40'h40_300d_0000, JobNormal));
    load_context(12, 0);
    load_context(13, 1);
    $display("tb_datapath: cycle %0d, saturating scale starts", cycle);
    make_plan(12, 13, 1'b0);
    fork
      feed_plan();
      finalize_jobs(12, 13, 1'b0);
    join
    for (int j = 12; j <= 13; j++) check_outputs(j);
    check_busy("saturating scale");
    $display("tb_datapath: %0d saturated scores, %0d infinite outputs, %0d unspecified elements",
             dp_saturated_scores(), dp_infinite_outputs(), dp_unspecified_skipped());
    if (dp_saturated_scores() == 0 || dp_infinite_outputs() == 0 || dp_unspecified_skipped() == 0)
    begin
      fail("the extreme jobs reached no saturated score, infinite output or unspecified row");
    end

    // A new job on a context taken over from a victim of 16 rows, with a second job behind it
    scale_bits = Scale;
    dp_set_scale(Scale);
    repeat (8) @(negedge clk);
    void'(add_job(20, 8, 4, 0, 40'h40_300e_0000, JobNormal));
    void'(add_job(12, 6, 2, 1, 40'h40_300f_0000, JobNormal));
    load_context(15, 1);
    $display("tb_datapath: cycle %0d, takeover of a context being spilled starts", cycle);
    takeover_spill(14, 15, 16);
    for (int j = 14; j <= 15; j++) check_outputs(j);
    check_busy("takeover");

    if (rows_seen != groups * MAX_ROWS) begin
      fail($sformatf("timed stream issued %0d rows, expected %0d", rows_seen, groups * MAX_ROWS));
    end else if (last_row_cycle - first_row_cycle + 1 != rows_seen) begin
      fail($sformatf(
           "timed stream took %0d cycles for %0d groups, %0d bubbles",
           last_row_cycle - first_row_cycle + 1,
           groups,
           last_row_cycle - first_row_cycle + 1 - rows_seen
           ));
    end else begin
      $display("PASS tb_datapath: 64 rows took %0d cycles per group over %0d groups, no bubble",
               (last_row_cycle - first_row_cycle + 1) / groups, groups);
    end

    checked = dp_checked();
    inside_limit = dp_within();
    share = real'(inside_limit) / real'(checked);
    $display("tb_datapath: %0d of %0d output elements within 2 BF16 ulps (%.4f%%), worst %.2f ulps",
             inside_limit, checked, 100.0 * share, dp_worst_ulps());
    $display("tb_datapath: %0d elements of rows that see a NaN node checked for NaN",
             dp_nan_checked());
    if (share < TargetShare) begin
      fail($sformatf("accuracy share %.4f%% below %.1f%%", 100.0 * share, 100.0 * TargetShare));
    end else begin
      $display("PASS tb_datapath: accuracy share at least %.1f%%", 100.0 * TargetShare);
    end

    if (failures != 0) begin
      $fatal(1, "FAIL tb_datapath: %0d failures", failures);
    end
    $display("PASS tb_datapath: seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

endmodule
