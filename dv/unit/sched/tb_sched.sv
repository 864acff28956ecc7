// Scheduler unit testbench

module tb_sched;
  import yr_pkg::*;

  localparam int unsigned MaxPages = 4;
  localparam int unsigned HoldPages = 3;
  localparam longint unsigned StallLimit = 20_000;
  localparam longint unsigned MoveLimit = 12_000;
  localparam longint unsigned CycleLimit = 10_000_000;
  localparam int unsigned HoldCycles = 40;
  localparam addr_t JobBase = 40'h10_0000_0000;
  localparam addr_t SaveBase = 40'h20_0000_0000;
  localparam int unsigned SaveStride = 65536;
  localparam int unsigned StatOffset = 32768;
  localparam int unsigned MaxErrors = 20;
  localparam int EventDelay = 1;
  localparam int ScratchDelay = 2;

  typedef enum int {
    ERR_NONE,
    ERR_TREE_SELF,
    ERR_TREE_ROOTS,
    ERR_TREE_ROOT0,
    ERR_PAR_AXI,
    ERR_Q_AXI,
    ERR_QUOTA,
    ERR_POOL,
    ERR_FOREIGN,
    ERR_PAGE_AXI,
    ERR_TICKET,
    ERR_FIN,
    ERR_WRITTEN,
    ERR_SPILL_AXI,
    ERR_FILL_AXI
  } err_e;

  // One TREE job and everything the testbench expects of it
  class job_c;
    int id;
    tenant_t tenant;
    seq_t seq;
    ring_idx_t index;
    slot_t slot;
    int length;
    int nodes;
    int grp;
    int rows;
    addr_t par;
    addr_t q;
    addr_t kn;
    addr_t vn;
    addr_t out;
    logic [7:0] parents[MAX_NODES];
    logic [MAX_NODES-1:0] ancestors[MAX_NODES];
    err_e err;
    int err_page;
    bit drain;
    status_e want_status;
    page_req_t pages[$];

    // Progress
    longint dispatched;
    bit setup_started;
    bit setup_open;
    addr_t q_next;
    int ctx;
    bit has_ctx;
    bit q_done[MAX_ROWS];
    bit mask_done[MAX_ROWS];
    int q_rows;
    int mask_rows;
    bit scratch_seen;
    bit reserved;
    bit reserve_closed;
    longint reserve_seen_at;
    bit written_ok;
    longint written_at;
    bit aborted;
    longint abort_at;
    int pages_issued;
    bit fin_seen;
    bit fin_finished;
    bit release_seen;
    bit released;
    bit busy_seen;
    bit drained_at_busy;
    bit drained;
    lock_e upd_log[$];
    bit completed;
    bit retired;
    longint first_page_at;
    bit primed;
    longint last_page_at;
    longint cost_sum;

    // Spill and fill, and the expected context contents
    bit away;
    int spills;
    int fills;
    int spill_beats;
    int spill_bursts_open;
    bit handed;
    bit err_injected;
    bit par_rewritten;
    int pages_at_fill;
    int pages_at_start;
    logic [ACC_ROW_BITS-1:0] exp_acc[MAX_ROWS];
    row_stat_t exp_stat[MAX_ROWS];

    function new(int id);
      this.id = id;
      ctx = -1;
      has_ctx = 0;
      setup_started = 0;
      setup_open = 0;
      q_rows = 0;
      mask_rows = 0;
      scratch_seen = 0;
      reserved = 0;
      reserve_closed = 0;
      reserve_seen_at = -1;
      written_ok = 0;
      written_at = -1;
      aborted = 0;
      abort_at = -1;
      pages_issued = 0;
      fin_seen = 0;
      fin_finished = 0;
      release_seen = 0;
      released = 0;
      busy_seen = 0;
      drained_at_busy = 0;
      drained = 0;
      retired = 0;
      first_page_at = -1;
      primed = 0;
      last_page_at = -1;
      cost_sum = 0;
      away = 0;
      spills = 0;
      fills = 0;
      spill_beats = 0;
      spill_bursts_open = 0;
      handed = 0;
      err_injected = 0;
      par_rewritten = 0;
      pages_at_fill = -1;
      pages_at_start = 0;
      foreach (q_done[r]) q_done[r] = 0;
      foreach (mask_done[r]) mask_done[r] = 0;
    endfunction
  endclass

  typedef lock_e lock_list_t[$];

  typedef struct {
    longint due;
    seq_t seq;
    scratch_event_e kind;
    status_e status;
  } scratch_event_t;

  typedef struct {
    job_c job;
    int ctx;
    int page;
    int cost;
    longint due;
  } flight_t;

  typedef struct {
    addr_t addr;
    int beats;
    int sent;
    longint due;
  } read_t;

  typedef struct {
    longint due;
    int ctx;
    bit err;
    job_c job;
  } fin_event_t;

  // Clock and reset
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // Design under test and its tree-mask generator
  logic [QUANTUM_W-1:0] quantum;
  logic [STINT_W-1:0] stint;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight;
  addr_t [NUM_TENANTS-1:0] save_base;
  logic cmd_valid;
  dispatch_t cmd;
  logic cmd_ready;
  logic [NUM_TENANTS-1:0] has_job;
  logic [NUM_TENANTS-1:0] job_live;
  seq_t [NUM_TENANTS-1:0] job_seq;
  logic [NUM_TENANTS-1:0] tree_pending;
  logic hold;
  lock_e [NUM_SEQS-1:0] seq_lock;
  logic upd_valid;
  seq_upd_t upd;
  logic upd_ready;
  logic rd_req_valid;
  rd_req_t rd_req;
  logic rd_req_ready;
  logic rd_word_valid;
  rd_word_t rd_word;
  logic rd_word_ready;
  logic tm_valid;
  logic [NODE_CNT_W-1:0] tm_nodes;
  logic [MAX_NODES-1:0][7:0] tm_parents;
  logic tm_ready;
  logic tm_node_valid;
  logic [NODE_W-1:0] tm_node;
  logic [MAX_NODES-1:0] tm_ancestors;
  logic tm_done_valid;
  status_e tm_done_status;
  logic tm_done_ready;
  logic scratch_valid;
  scratch_req_t scratch;
  logic scratch_ready;
  logic release_valid;
  scratch_req_t release_req;
  logic release_ready;
  logic scratch_rsp_valid;
  scratch_rsp_t scratch_rsp;
  logic page_valid;
  page_req_t page;
  logic page_ready;
  logic page_fail_valid;
  page_fail_t page_fail;
  logic ticket_done_valid;
  stream_done_t ticket_done;
  logic fin_valid;
  fin_req_t fin;
  logic fin_ready;
  logic fin_done_valid;
  stream_done_t fin_done;
  logic q_wr_valid;
  q_wr_t q_wr;
  logic q_wr_ready;
  logic mask_wr_valid;
  mask_wr_t mask_wr;
  logic mask_wr_ready;
  logic stat_rd_valid;
  ctx_row_t stat_rd;
  logic stat_rd_ready;
  logic stat_rsp_valid;
  row_stat_t stat_rsp;
  logic stat_rsp_ready;
  logic stat_wr_valid;
  stat_wr_t stat_wr;
  logic stat_wr_ready;
  logic acc_rd_valid;
  ctx_row_t acc_rd;
  logic acc_rd_ready;
  logic acc_rsp_valid;
  logic [ACC_ROW_BITS-1:0] acc_rsp;
  logic acc_rsp_ready;
  logic acc_wr_valid;
  acc_wr_t acc_wr;
  logic acc_wr_ready;
  logic spill_req_valid;
  wr_req_t spill_req;
  logic spill_req_ready;
  logic spill_beat_valid;
  wr_beat_t spill_beat;
  logic spill_beat_ready;
  logic spill_rsp_valid;
  wr_rsp_t spill_rsp;

  // Array side of the context stores
  logic arr_rd_valid;
  ctx_t arr_rd_ctx;
  row_idx_t arr_rd_row;
  logic arr_wr_valid;
  ctx_t arr_wr_ctx;
  row_idx_t arr_wr_row;
  logic [ACC_ROW_BITS-1:0] arr_wr_acc;
  row_stat_t arr_wr_stat;
  logic [ACC_ROW_BITS-1:0] arr_acc;
  row_stat_t arr_stat;
  logic retire_valid;
  retire_t retire;
  logic retire_ready;
  logic done_valid;
  done_t done;
  logic done_ready;
  logic spill_event;
  logic fill_event;
  logic [NUM_CONTEXTS-1:0] ctx_loading;
  ctx_t release_ctx;
  logic [MAX_ROWS-1:0] release_stat;
  logic [MAX_ROWS-1:0] release_acc;

  yr_sched u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .quantum_i              (quantum),
      .stint_i                (stint),
      .weight_i               (weight),
      .save_base_i            (save_base),
      .cmd_valid_i            (cmd_valid),
      .cmd_i                  (cmd),
      .cmd_ready_o            (cmd_ready),
      .has_job_o              (has_job),
      .job_live_o             (job_live),
      .job_seq_o              (job_seq),
      .tree_pending_i         (tree_pending),
      .hold_o                 (hold),
      .seq_lock_i             (seq_lock),
      .upd_valid_o            (upd_valid),
      .upd_o                  (upd),
      .upd_ready_i            (upd_ready),
      .rd_req_valid_o         (rd_req_valid),
      .rd_req_o               (rd_req),
      .rd_req_ready_i         (rd_req_ready),
      .rd_word_valid_i        (rd_word_valid),
      .rd_word_i              (rd_word),
      .rd_word_ready_o        (rd_word_ready),
      .tm_valid_o             (tm_valid),
      .tm_nodes_o             (tm_nodes),
      .tm_parents_o           (tm_parents),
      .tm_ready_i             (tm_ready),
      .tm_node_valid_i        (tm_node_valid),
      .tm_node_i              (tm_node),
      .tm_ancestors_i         (tm_ancestors),
      .tm_done_valid_i        (tm_done_valid),
      .tm_done_status_i       (tm_done_status),
      .tm_done_ready_o        (tm_done_ready),
      .scratch_valid_o        (scratch_valid),
      .scratch_o              (scratch),
      .scratch_ready_i        (scratch_ready),
      .scratch_release_valid_o(release_valid),
      .scratch_release_o      (release_req),
      .scratch_release_ready_i(release_ready),
      .scratch_rsp_valid_i    (scratch_rsp_valid),
      .scratch_rsp_i          (scratch_rsp),
      .page_valid_o           (page_valid),
      .page_o                 (page),
      .page_ready_i           (page_ready),
      .page_fail_valid_i      (page_fail_valid),
      .page_fail_i            (page_fail),
      .ticket_done_valid_i    (ticket_done_valid),
      .ticket_done_i          (ticket_done),
      .fin_valid_o            (fin_valid),
      .fin_o                  (fin),
      .fin_ready_i            (fin_ready),
      .fin_done_valid_i       (fin_done_valid),
      .fin_done_i             (fin_done),
      .q_wr_valid_o           (q_wr_valid),
      .q_wr_o                 (q_wr),
      .q_wr_ready_i           (q_wr_ready),
      .mask_wr_valid_o        (mask_wr_valid),
      .mask_wr_o              (mask_wr),
      .mask_wr_ready_i        (mask_wr_ready),
      .stat_rd_valid_o        (stat_rd_valid),
      .stat_rd_o              (stat_rd),
      .stat_rd_ready_i        (stat_rd_ready),
      .stat_rsp_valid_i       (stat_rsp_valid),
      .stat_rsp_i             (stat_rsp),
      .stat_rsp_ready_o       (stat_rsp_ready),
      .stat_wr_valid_o        (stat_wr_valid),
      .stat_wr_o              (stat_wr),
      .stat_wr_ready_i        (stat_wr_ready),
      .acc_rd_valid_o         (acc_rd_valid),
      .acc_rd_o               (acc_rd),
      .acc_rd_ready_i         (acc_rd_ready),
      .acc_rsp_valid_i        (acc_rsp_valid),
      .acc_rsp_i              (acc_rsp),
      .acc_rsp_ready_o        (acc_rsp_ready),
      .acc_wr_valid_o         (acc_wr_valid),
      .acc_wr_o               (acc_wr),
      .acc_wr_ready_i         (acc_wr_ready),
      .spill_req_valid_o      (spill_req_valid),
      .spill_req_o            (spill_req),
      .spill_req_ready_i      (spill_req_ready),
      .spill_beat_valid_o     (spill_beat_valid),
      .spill_beat_o           (spill_beat),
      .spill_beat_ready_i     (spill_beat_ready),
      .spill_rsp_valid_i      (spill_rsp_valid),
      .spill_rsp_i            (spill_rsp),
      .retire_valid_o         (retire_valid),
      .retire_o               (retire),
      .retire_ready_i         (retire_ready),
      .done_valid_o           (done_valid),
      .done_o                 (done),
      .done_ready_i           (done_ready),
      .loading_o              (ctx_loading),
      .release_ctx_o          (release_ctx),
      .release_stat_o         (release_stat),
      .release_acc_o          (release_acc),
      .spill_event_o          (spill_event),
      .fill_event_o           (fill_event)
  );

  yr_ctx_acc_store u_acc_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (arr_rd_valid),
      .rd_ctx_i         (arr_rd_ctx),
      .rd_row_i         (arr_rd_row),
      .rd_data_o        (arr_acc),
      .wr_valid_i       (arr_wr_valid),
      .wr_ctx_i         (arr_wr_ctx),
      .wr_row_i         (arr_wr_row),
      .wr_data_i        (arr_wr_acc),
      .sched_rd_valid_i (acc_rd_valid),
      .sched_rd_i       (acc_rd),
      .sched_rd_ready_o (acc_rd_ready),
      .sched_rsp_valid_o(acc_rsp_valid),
      .sched_rsp_o      (acc_rsp),
      .sched_rsp_ready_i(acc_rsp_ready),
      .sched_wr_valid_i (acc_wr_valid),
      .sched_wr_i       (acc_wr),
      .sched_wr_ready_o (acc_wr_ready)
  );

  yr_ctx_stat_store u_stat_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (arr_rd_valid),
      .rd_ctx_i         (arr_rd_ctx),
      .rd_row_i         (arr_rd_row),
      .rd_stat_o        (arr_stat),
      .wr_valid_i       (arr_wr_valid),
      .wr_ctx_i         (arr_wr_ctx),
      .wr_row_i         (arr_wr_row),
      .wr_stat_i        (arr_wr_stat),
      .sched_rd_valid_i (stat_rd_valid),
      .sched_rd_i       (stat_rd),
      .sched_rd_ready_o (stat_rd_ready),
      .sched_rsp_valid_o(stat_rsp_valid),
      .sched_rsp_o      (stat_rsp),
      .sched_rsp_ready_i(stat_rsp_ready),
      .sched_wr_valid_i (stat_wr_valid),
      .sched_wr_i       (stat_wr),
      .sched_wr_ready_o (stat_wr_ready)
  );

  yr_tree_mask u_tree_mask (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tree_valid_i (tm_valid),
      .nodes_i      (tm_nodes),
      .parents_i    (tm_parents),
      .tree_ready_o (tm_ready),
      .node_valid_o (tm_node_valid),
      .node_o       (tm_node),
      .ancestors_o  (tm_ancestors),
      .done_valid_o (tm_done_valid),
      .done_status_o(tm_done_status),
      .done_ready_i (tm_done_ready)
  );

  // Test state
  int unsigned seed;
  int unsigned errors;
  longint cycle;
  longint last_progress;
  longint last_move;
  int job_count;
  int finished;
  int seq_next;
  job_c to_dispatch[$];
  job_c by_tenant[NUM_TENANTS];
  job_c ctx_owner[NUM_CONTEXTS];
  job_c spilling[NUM_CONTEXTS];
  int spill_acc_reads[NUM_CONTEXTS];
  job_c setup_job;
  job_c all_jobs[$];

  // Knobs of the current phase
  int ready_pct;
  int word_pct;
  int fetch_lo;
  int fetch_hi;
  int written_lo;
  int written_hi;
  int pending_pct;
  int array_div;
  int read_lo;
  int read_hi;
  int bresp_lo;
  int bresp_hi;

  // Stub models
  logic [7:0] par_mem[addr_t];
  bit err_beat[addr_t];
  read_t reads[$];
  scratch_event_t scratch_events[$];
  flight_t fetching[$];
  flight_t arraying[$];
  int array_left;
  fin_event_t fin_events[$];
  int inflight[NUM_CONTEXTS];
  int inflight_start[NUM_CONTEXTS];
  int inflight_prev[NUM_CONTEXTS];
  int inflight_drop[NUM_CONTEXTS];
  lock_e locks[NUM_SEQS];
  bit hold_must_prev;
  bit hold_may_prev;
  bit hold_prev;
  bit page_valid_prev;
  logic [NUM_TENANTS-1:0] expect_has_job;
  logic [NUM_TENANTS-1:0] expect_live;
  bit in_reset;
  bit running = 0;
  int seen_hold_limit;
  int seen_drain_abort;
  int seen_release;
  int seen_spills;
  int seen_fills;
  int seen_data_spills;
  int seen_refills;
  int seen_away_abort;
  int seen_handovers;
  int seen_primed;
  int seen_primed_early;
  int release_waits;
  int seen_away_drain;
  int seen_spill_err;
  int seen_fill_err;
  bit fill_err_owed;
  bit free_away_owed;
  bit abort_away_owed;
  int checked_rows;
  int spill_events;
  int fill_events;
  int fills_unseen;
  int seen_par_rewrites;
  int seen_rewritten_fills;
  int seen_empty_fills;
  int seen_early_masks;

  // A fill rebuilds its masks from the copy of the parent word, so its first mask rows may come
  // before its first read names the job. They are kept until then.
  typedef struct {
    int ctx;
    int row;
    logic [MAX_NODES-1:0] mask;
  } early_mask_t;

  bit fill_claimed;
  early_mask_t early_masks[$];

  // Victim and stint rules
  int victims_checked;
  int newcomer_victims;
  int stints_met;
  int stints_cut;
  longint rounds_seen;
  longint round_fills;
  int cur_prev;
  int run_tenant;
  job_c run_job;
  longint run_cost;
  bit run_stint;
  job_c stint_job[NUM_TENANTS];
  longint run_start;

  // Save areas, spill bursts and the array walk over context rows
  typedef struct {
    addr_t addr;
    int beats;
    int sent;
    job_c job;
  } burst_t;

  typedef struct {
    longint due;
    bit err;
    job_c job;
  } bresp_t;

  typedef struct {
    bit fin;
    job_c job;
    int ctx;
    int page;
    longint due;
    bit err;
  } walk_t;

  logic [AXI_DATA_W-1:0] save_mem[addr_t];
  burst_t spill_bursts[$];
  bresp_t spill_bresps[$];
  logic [31:0] ctx_qword[NUM_CONTEXTS][MAX_ROWS];
  logic [MAX_NODES-1:0] ctx_mask[NUM_CONTEXTS][MAX_ROWS];
  walk_t walks[$];
  bit walking;
  walk_t walk;
  int walk_rows[$];
  int walk_step;
  logic [31:0] walk_key;

  // Next values of the inputs, applied after each edge
  logic n_cmd_valid;
  dispatch_t n_cmd;
  logic n_upd_ready;
  logic n_rd_req_ready;
  logic n_rd_word_valid;
  rd_word_t n_rd_word;
  logic n_scratch_ready;
  logic n_release_ready;
  logic n_scratch_rsp_valid;
  scratch_rsp_t n_scratch_rsp;
  logic n_page_ready;
  logic n_page_fail_valid;
  page_fail_t n_page_fail;
  logic n_ticket_done_valid;
  stream_done_t n_ticket_done;
  logic n_fin_ready;
  logic n_fin_done_valid;
  stream_done_t n_fin_done;
  logic n_q_wr_ready;
  logic n_mask_wr_ready;
  logic n_retire_ready;
  logic n_done_ready;
  logic [NUM_TENANTS-1:0] n_tree_pending;
  lock_e [NUM_SEQS-1:0] n_seq_lock;
  logic n_spill_req_ready;
  logic n_spill_beat_ready;
  logic n_spill_rsp_valid;
  wr_rsp_t n_spill_rsp;
  logic n_arr_rd_valid;
  ctx_t n_arr_rd_ctx;
  row_idx_t n_arr_rd_row;
  logic n_arr_wr_valid;
  ctx_t n_arr_wr_ctx;
  row_idx_t n_arr_wr_row;
  logic [ACC_ROW_BITS-1:0] n_arr_wr_acc;
  row_stat_t n_arr_wr_stat;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "FAIL: tb_sched seed %0d, too many errors", seed);
  endfunction

  // Memory contents: a hash of the address, or the parent bytes the testbench placed
  function automatic logic [31:0] hash32(logic [63:0] x);
    logic [63:0] h;
    h = x ^ 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 31);
    h = h * 64'hbf58_476d_1ce4_e5b9;
    h = h ^ (h >> 29);
    h = h * 64'h94d0_49bb_1331_11eb;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(addr_t addr);
    logic [AXI_DATA_W-1:0] data;
    if (save_mem.exists(addr)) return save_mem[addr];
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      data[32*w+:32] = hash32(64'(addr) + 64'(4 * w));
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (par_mem.exists(addr + addr_t'(b))) data[8*b+:8] = par_mem[addr+addr_t'(b)];
    end
    return data;
  endfunction

  function automatic logic [ROW_BITS-1:0] row_data(addr_t addr);
    logic [ROW_BITS-1:0] data;
    for (int b = 0; b < ROW_BEATS; b++) begin
      data[AXI_DATA_W*b+:AXI_DATA_W] = beat_data(addr + addr_t'(BEAT_BYTES * b));
    end
    return data;
  endfunction

  function automatic status_e expected_status(err_e err);
    case (err)
      ERR_NONE: return ST_OK;
      ERR_TREE_SELF, ERR_TREE_ROOTS, ERR_TREE_ROOT0: return ST_MALFORMED_TREE;
      ERR_QUOTA: return ST_QUOTA_EXCEEDED;
      ERR_POOL: return ST_POOL_EMPTY;
      ERR_FOREIGN: return ST_FOREIGN_SEQUENCE;
      default: return ST_AXI_ERROR;
    endcase
  endfunction

  function automatic bit setup_fails(job_c job);
    return job.err inside {ERR_TREE_SELF, ERR_TREE_ROOTS, ERR_TREE_ROOT0, ERR_PAR_AXI, ERR_Q_AXI};
  endfunction

  function automatic bit malformed(job_c job);
    return job.err inside {ERR_TREE_SELF, ERR_TREE_ROOTS, ERR_TREE_ROOT0};
  endfunction

  function automatic int page_cost(page_req_t p);
    int array_cycles = (int'(p.rows_m1) + 1) * ((int'(p.tokens) + 3) / 4);
    int read_beats = 16 * int'(p.tokens);
    return (array_cycles > read_beats) ? array_cycles : read_beats;
  endfunction

  // Array stand-in whose results depend on the context: the query row, the mask row, and the
  // accumulator and statistics left by the previous pages
  function automatic void arr_update(bit first, logic [31:0] key, int r, logic [31:0] qword,
                                     logic [MAX_NODES-1:0] mask,
                                     inout logic [ACC_ROW_BITS-1:0] acc, inout row_stat_t stat);
    int w = int'((key + 32'(r)) % 128);
    if (first) begin
      stat.m = hash32({key, 32'(r)});
      stat.l = qword ^ mask[31:0] ^ mask[63:32];
      stat.seen = key[0];
      for (int i = 0; i < HEAD_DIM; i++) acc[32*i+:32] = hash32({key ^ 32'(i), qword ^ 32'(r)});
    end else begin
      stat.m = stat.m ^ hash32({key + stat.l, 32'(r)});
      stat.l = stat.l + key + qword + mask[31:0];
      stat.seen = stat.seen ^ key[1];
      acc[32*w+:32] = acc[32*w+:32] * 32'd5 + stat.m;
      acc[32*(127-w)+:32] = acc[32*(127-w)+:32] ^ stat.l ^ mask[63:32];
    end
  endfunction

  function automatic logic [31:0] page_key(job_c job, int page);
    return hash32({32'(job.id), 32'(page)});
  endfunction

  function automatic addr_t save_base_of(int t);
    return SaveBase + addr_t'(SaveStride * t) + addr_t'(256 * (t % 16));
  endfunction

  // Tenant whose save area holds addr, or -1
  function automatic int save_tenant(addr_t addr);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (addr >= save_base_of(t) && addr < save_base_of(t) + addr_t'(SAVE_BYTES)) return t;
    end
    return -1;
  endfunction

  function automatic int spill_beats_of(job_c job);
    return job.rows * (ACC_ROW_BITS / AXI_DATA_W) + (job.rows + 1) / 2;
  endfunction

  // A job whose context was taken back: no ticket in flight, last page not issued, spill done
  function automatic void check_spilled(job_c job, string how, bit running = 1'b0);
    if (inflight[job.ctx] != 0) fail($sformatf("job %0d spilled with tickets in flight (%s)", job.id, how));
    if (job.pages_issued >= job.pages.size()) fail($sformatf("job %0d spilled after its last page", job.id));
    if (job.fin_seen) fail($sformatf("job %0d spilled after finalize", job.id));
    if (!job.reserved) fail($sformatf("job %0d spilled before its reservation", job.id));
    if (job.pages_issued > 0 && !job.err_injected && !running) begin
      if (job.spill_beats != spill_beats_of(job) || job.spill_bursts_open != 0) begin
        fail($sformatf("job %0d context reused before its spill was written (%0d of %0d beats, %0d open)",
                       job.id, job.spill_beats, spill_beats_of(job), job.spill_bursts_open));
      end
    end
    if (job.pages_issued == 0 && job.spill_beats != 0) fail("spill of a job with no page");
    if (ctx_owner[job.ctx] == job) ctx_owner[job.ctx] = null;
    job.has_ctx = 0;
    job.away = 1;
    job.spill_beats = 0;
    seen_spills++;
  endfunction

  // The only page in flight in a context is its new job's first, loaded at the claim
  function automatic bit primed_only(int ctx);
    job_c owner = ctx_owner[ctx];
    return owner != null && owner.fills == 0 && owner.pages_issued == 1;
  endfunction

  // A context taken over while its spill runs: the victim's checks, with the beats counted on
  function automatic void hand_over(job_c owner, int ctx);
    int beats = owner.spill_beats;
    check_spilled(owner, "context taken over", 1'b1);
    owner.spill_beats = beats;
    owner.handed = 1;
    spilling[ctx] = owner;
    seen_handovers++;
  endfunction

  // The spill of a taken-over context must have read the rows a job uses before it uses them: a
  // new job's own rows, and every row for a fill
  function automatic void spill_read(int ctx, string what, job_c user);
    job_c owner = spilling[ctx];
    int need;
    if (owner == null) return;
    need = owner.rows;
    if (user != null && user.fills == 0 && user.rows < need) need = user.rows;
    if (owner.pages_issued > 0 && spill_acc_reads[ctx] < need) begin
      fail($sformatf("%s in context %0d before the spill of job %0d read its rows (%0d of %0d)",
                     what, ctx, owner.id, spill_acc_reads[ctx], need));
    end
    if (owner.pages_issued == 0 || spill_acc_reads[ctx] == owner.rows) spilling[ctx] = null;
  endfunction

  // Round distance from the current visit, as the round runs in tenant order
  function automatic int ahead_of(int tenant, int cur);
    return (tenant - cur + NUM_TENANTS) % NUM_TENANTS;
  endfunction

  // Check a spill against the victim rule. For a new tenant any drained context may go. Otherwise
  // the victim is the resident context whose tenant comes furthest ahead of the current visit,
  // never the current or the next visit, only one that comes after the tenant to be filled, and
  // not a newly backlogged tenant. A job that has issued no page since it started or was filled
  // is kept, unless the round waits for the fill.
  // The design chooses the victim a cycle before the spill starts, so each spill is compared with
  // the model's choice of the cycle before
  int model_victim = -1;
  int model_victim_prev = -1;
  int model_cur;
  int model_cur_prev;
  int model_target;
  int model_target_prev;

  function automatic void check_victim();
    int target = int'(u_dut.u_ctx.choice_tenant_q);
    job_c victim = by_tenant[u_dut.victim_tenant];
    if (u_dut.u_ctx.newcomer) begin
      newcomer_victims++;
      return;
    end
    if (by_tenant[target] == null || !by_tenant[target].reserved || u_dut.has_ctx_q[target])
      fail($sformatf("spill ahead for tenant %0d, which is not spilled", target));
    if (victim != null && victim.pages_at_fill >= 0 && victim.pages_issued == victim.pages_at_fill &&
        !u_dut.visit_waiting)
      fail($sformatf("job %0d spilled ahead before it issued a page since its fill", victim.id));
    if (model_victim_prev < 0) begin
      fail($sformatf("spill of context %0d with no victim allowed (visit %0d, fill %0d)",
                     u_dut.victim_ctx, model_cur_prev, model_target_prev));
    end else if (int'(u_dut.victim_ctx) != model_victim_prev) begin
      fail($sformatf("spill of context %0d (tenant %0d), expected context %0d, visit %0d, fill %0d",
                     u_dut.victim_ctx, u_dut.victim_tenant, model_victim_prev, model_cur_prev,
                     model_target_prev));
    end
    victims_checked++;
  endfunction

  // The model's victim for a spill ahead in the current cycle, or -1
  function automatic void choose_victim();
    int cur = int'(u_dut.u_issue.cur_q);
    int target = int'(u_dut.u_ctx.choice_tenant_q);
    int best = -1;
    int best_ahead = -1;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      int owner = int'(u_dut.ctx_owner_q[c]);
      if (!u_dut.ctx_busy_q[c] || !u_dut.streaming[owner] || u_dut.issued_all[c]) continue;
      if (owner == cur || (u_dut.next_valid && owner == int'(u_dut.next_tenant))) continue;
      if (u_dut.visit_ctx_valid && int'(u_dut.visit_ctx) == c) continue;
      if (ahead_of(owner, cur) <= ahead_of(target, cur)) continue;
      if (u_dut.fresh[owner]) continue;
      if (by_tenant[owner] != null && !u_dut.visit_waiting &&
          by_tenant[owner].pages_issued == by_tenant[owner].pages_at_start) begin
        continue;
      end
      if (ahead_of(owner, cur) > best_ahead) begin
        best = c;
        best_ahead = ahead_of(owner, cur);
      end
    end
    model_victim_prev = model_victim;
    model_cur_prev = model_cur;
    model_target_prev = model_target;
    model_victim = best;
    model_cur = cur;
    model_target = target;
  endfunction

  // Visit length without a fill. Keep bounds on each tenant's deficit from the credit rule and the
  // page costs alone. A tenant with pages left whose deficit plus one credit is positive is never
  // passed over, so while one waits, two pages of a tenant in a row belong to one visit, and that
  // visit may load a page only while its deficit is positive.
  localparam longint NewcomerMargin = 4;

  longint deficit_high[NUM_TENANTS];
  longint deficit_low[NUM_TENANTS];
  bit deficit_unknown[NUM_TENANTS];
  longint visit_credit[NUM_TENANTS];
  bit visit_due[NUM_TENANTS];
  bit visit_stint[NUM_TENANTS];
  longint stint_spent[NUM_TENANTS];
  job_c visit_job[NUM_TENANTS];
  longint visit_loaded_at[NUM_TENANTS];
  int visit_last_tenant;
  longint newcomer_at;
  longint page_loaded_at;
  bit visit_valid_prev;
  int visits_checked;
  longint visits_checked_total;

  function automatic longint credit_of(int t);
    return longint'(weight[t]) * longint'(quantum);
  endfunction

  function automatic void clear_visits();
    foreach (deficit_high[t]) begin
      deficit_high[t] = 0;
      deficit_low[t] = 0;
      deficit_unknown[t] = 0;
      visit_credit[t] = credit_of(t);
      visit_due[t] = 0;
      visit_stint[t] = 0;
      stint_spent[t] = 0;
      visit_job[t] = null;
      visit_loaded_at[t] = cycle;
    end
    visit_last_tenant = -1;
    newcomer_at = cycle;
    page_loaded_at = cycle;
    visit_valid_prev = 0;
  endfunction

  // Note new tenants, the largest credit and each page's load. A new tenant may mark a context to
  // drain, which takes its tenant out of the round and may credit it without a page.
  function automatic void watch_visits();
    bit newcomer = (tree_pending & ~has_job) != '0;
    foreach (by_tenant[t]) begin
      if (by_tenant[t] != null && !by_tenant[t].setup_started) newcomer = 1;
      if (credit_of(t) > visit_credit[t]) visit_credit[t] = credit_of(t);
    end
    if (newcomer) newcomer_at = cycle;
    if (page_valid && !visit_valid_prev) page_loaded_at = cycle - 1;
    visit_valid_prev = page_valid;
  endfunction

  function automatic bit newcomer_since(longint at);
    return newcomer_at >= at - NewcomerMargin;
  endfunction

  function automatic void visit_page(job_c job, page_req_t p);
    int tenant = int'(p.tenant);
    int prev = visit_last_tenant;
    int due_tenant = -1;
    longint cost = longint'(page_cost(p));

    // Charge a new job's first page, loaded at its claim outside the visits, and leave its first
    // visit unchecked
    if (job.primed && job.pages_issued == 0) begin
      deficit_high[tenant] -= cost;
      deficit_low[tenant] -= cost;
      deficit_unknown[tenant] = 1;
      return;
    end

    // End the visit before a run that does not start a job. Only a new job can cut in, so that
    // visit spent its deficit if it had pages left, and every stint begun before it is over. A
    // job whose first page went out at its claim starts its first visit with its second page.
    if (prev != tenant && !p.first && !(job.primed && job.pages_issued == 1)) begin
      if (prev >= 0 && visit_job[prev] != null && !visit_job[prev].aborted &&
          visit_job[prev].pages_issued < visit_job[prev].pages.size() &&
          !newcomer_since(visit_loaded_at[prev])) begin
        if (deficit_unknown[prev] || deficit_high[prev] > 0) deficit_high[prev] = 0;
        deficit_unknown[prev] = 0;
      end
      foreach (visit_stint[t]) if (t != tenant) visit_stint[t] = 0;
    end

    // Find a tenant that would have been served between two visits
    if (prev == tenant && visit_job[tenant] == job && !newcomer_since(visit_loaded_at[tenant])) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        job_c other = by_tenant[t];
        if (t == tenant || other == null || other.aborted) continue;
        if (other.pages_issued == 0 || other.pages_issued >= other.pages.size()) continue;
        if (deficit_low[t] + credit_of(t) > 0) begin
          due_tenant = t;
          break;
        end
      end
    end

    // Credit a new job, which may keep one visit's credit, and a visit that may be new
    if (newcomer_since(visit_loaded_at[tenant])) deficit_unknown[tenant] = 1;
    if (visit_job[tenant] != job) begin
      deficit_high[tenant] = ((deficit_high[tenant] > 0) ? deficit_high[tenant] : 0) +
                             visit_credit[tenant];
    end
    if (visit_due[tenant]) begin
      visit_due[tenant] = 0;
      visit_stint[tenant] = 1;
      stint_spent[tenant] = 0;
    end
    if (due_tenant < 0) begin
      deficit_high[tenant] = ((deficit_high[tenant] > 0) ? deficit_high[tenant] : 0) +
                             visit_credit[tenant];
    end else if (!visit_stint[tenant] && !deficit_unknown[tenant]) begin
      visits_checked++;
      visits_checked_total++;
      if (deficit_high[tenant] <= 0) begin
        fail($sformatf({"tenant %0d loaded page %0d of job %0d with its deficit spent (at most %0d), ",
                        "while tenant %0d was due (deficit at least %0d, credit %0d)"},
                       tenant, job.pages_issued, job.id, deficit_high[tenant], due_tenant,
                       deficit_low[due_tenant], credit_of(due_tenant)));
      end
    end

    // Charge the page
    deficit_high[tenant] -= cost;
    if (visit_stint[tenant]) begin
      stint_spent[tenant] += cost;
      deficit_low[tenant] = 1 - stint_spent[tenant];
    end else begin
      deficit_low[tenant] = 1 - cost;
    end
    visit_credit[tenant] = credit_of(tenant);
    visit_job[tenant] = job;
    visit_loaded_at[tenant] = page_loaded_at;
    visit_last_tenant = tenant;
  endfunction

  // Close a run of pages of one tenant. A visit that follows a fill must take at least STINT,
  // unless its job ran out of pages, aborted or lost its context, or a new tenant cut in.
  function automatic void close_run(bit cut_in);
    if (run_tenant < 0 || !run_stint) return;
    if (run_cost >= longint'(stint)) begin
      stints_met++;
    end else if (run_job.pages_issued >= run_job.pages.size() || run_job.aborted ||
                 run_job.away || run_job.abort_at >= 0 || cut_in) begin
      stints_cut++;
    end else begin
      fail($sformatf("tenant %0d streamed %0d after its fill, STINT %0d, from cycle %0d", run_tenant, run_cost,
                     stint, run_start));
    end
  endfunction

  function automatic void count_run(job_c job, page_req_t p, bit first_visit);
    if (int'(p.tenant) != run_tenant || job != run_job) begin
      close_run(p.first || first_visit);
      run_tenant = int'(p.tenant);
      run_job = job;
      run_cost = 0;
      run_start = cycle;
      run_stint = (stint_job[p.tenant] == job) && stint != 0;
      stint_job[p.tenant] = null;
    end
    run_cost += page_cost(p);
  endfunction

  function automatic void clear_runs();
    run_tenant = -1;
    run_job = null;
    run_cost = 0;
    run_stint = 0;
    foreach (stint_job[t]) stint_job[t] = null;
    clear_visits();
  endfunction

  // Count rounds as the visit passes the highest tenant, and the fills in them
  function automatic void count_rounds();
    int cur = int'(u_dut.u_issue.cur_q);
    if (u_dut.claim && u_dut.claim_fill) round_fills++;
    if (cur < cur_prev) rounds_seen++;
    cur_prev = cur;
  endfunction

  // Turn of a tenant that stays ready. Between two of its visits, every other tenant may start one
  // visit in turn and one jump. In the phase every page costs one credit except a job's last, which
  // costs less, so a visit that starts with its deficit at 0 or below loads one page. A jump loads
  // no page past its job's second, so any later page of a job belongs to a visit in turn.
  int turn_tenant = -1;
  int turn_tenants;
  bit turn_armed;
  int turn_visits[NUM_TENANTS];
  int turn_in_turn[NUM_TENANTS];
  int turn_others;
  int turn_checked;
  int turn_most;
  int turn_most_one;
  bit turn_fresh_prev[NUM_TENANTS];
  int turn_cur_prev;
  bit turn_cur_jumped;
  int jumps_between;
  int jumps_into_visit;
  int jumps_after_jump;

  function automatic void clear_turn();
    foreach (turn_visits[t]) begin
      turn_visits[t] = 0;
      turn_in_turn[t] = 0;
    end
    turn_others = 0;
  endfunction

  function automatic void watch_turn(job_c job);
    int t = int'(job.tenant);
    int bound = 2 * (turn_tenants - 1);

    // Skip the page loaded at the claim
    if (job.pages_issued == 0) return;
    if (t == turn_tenant) begin
      if (turn_armed) turn_checked++;
      turn_armed = 1;
      clear_turn();
      return;
    end
    if (!turn_armed) return;

    // Count the visit and check both bounds
    turn_visits[t]++;
    if (job.pages_issued >= 2) turn_in_turn[t]++;
    turn_others++;
    if (turn_others > turn_most) turn_most = turn_others;
    if (turn_visits[t] > turn_most_one) turn_most_one = turn_visits[t];
    if (turn_others > bound) begin
      fail($sformatf("%0d visits of other tenants between two visits of tenant %0d, bound %0d",
                     turn_others, turn_tenant, bound));
    end
    if (turn_visits[t] > 2 || turn_in_turn[t] > 1) begin
      fail($sformatf("tenant %0d started %0d visits (%0d in turn) between two visits of tenant %0d",
                     t, turn_visits[t], turn_in_turn[t], turn_tenant));
    end
  endfunction

  // Sort the jumps by what they met. A jump clears its tenant's fresh mark. While an interrupted
  // visit waits it is the next visit, and the next tenant in turn is never the tenant that set the
  // round's place.
  function automatic void watch_jumps();
    int cur = int'(u_dut.u_issue.cur_q);
    bit jumped = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (turn_fresh_prev[t] && !u_dut.fresh[t] && by_tenant[t] != null) begin
        jumped = 1;
        if (turn_cur_jumped) jumps_after_jump++;
        else if (u_dut.next_valid && int'(u_dut.next_tenant) == turn_cur_prev) jumps_into_visit++;
        else jumps_between++;
      end
      turn_fresh_prev[t] = u_dut.fresh[t];
    end
    if (jumped) turn_cur_jumped = 1;
    else if (cur != turn_cur_prev) turn_cur_jumped = 0;
    turn_cur_prev = cur;
  endfunction

  // Build a job with its tree, operands, expected pages and error plan
  function automatic job_c new_job(int tenant, int length, int nodes, int grp, err_e err,
                                   bit drain);
    job_c job = new(job_count);
    addr_t base = JobBase + (addr_t'(job_count) << 22);
    int prefix_pages = (length + PAGE_TOKENS - 1) / PAGE_TOKENS;
    int tree_pages = (nodes + PAGE_TOKENS - 1) / PAGE_TOKENS;
    job_count++;

    job.tenant = tenant_t'(tenant);
    while (seq_in_use(seq_next)) seq_next = (seq_next + 1) % NUM_SEQS;
    job.seq = seq_t'(seq_next);
    seq_next = (seq_next + 1) % NUM_SEQS;
    job.index = ring_idx_t'($urandom);
    job.slot = slot_t'($urandom);
    job.length = length;
    job.nodes = nodes;
    job.grp = grp;
    job.rows = nodes * grp;
    job.err = err;
    job.drain = drain;
    job.want_status = expected_status(err);
    if (err inside {ERR_SPILL_AXI, ERR_FILL_AXI}) job.want_status = ST_OK;
    job.par = base + addr_t'(64 * pick(0, 15));
    job.q = base + 40'h1000 + addr_t'(256 * pick(0, 15));
    job.kn = base + 40'h10_0000;
    job.vn = base + 40'h20_0000;
    job.out = base + 40'h30_0000;

    // A valid tree, then the planted fault
    job.parents[0] = 8'hff;
    for (int n = 1; n < MAX_NODES; n++) job.parents[n] = (n < nodes) ? 8'(pick(0, n - 1)) : 8'h55;
    case (err)
      ERR_TREE_SELF: begin
        int n = pick(1, nodes - 1);
        job.parents[n] = 8'(n + pick(0, 1));
      end
      ERR_TREE_ROOTS: job.parents[pick(1, nodes-1)] = 8'(-pick(1, 3));
      ERR_TREE_ROOT0: job.parents[0] = 8'(pick(0, 1) ? 0 : 8'h80);
      default: ;
    endcase
    for (int b = 0; b < nodes; b++) par_mem[job.par+addr_t'(b)] = job.parents[b];
    for (int n = 0; n < nodes; n++) begin
      job.ancestors[n] = '0;
      if (n > 0 && !malformed(job)) job.ancestors[n] = job.ancestors[job.parents[n]];
      job.ancestors[n][n] = 1'b1;
    end
    if (err == ERR_PAR_AXI) err_beat[job.par] = 1;
    if (err == ERR_Q_AXI) err_beat[job.q+addr_t'(256*pick(0, job.rows-1)+32*pick(0, 7))] = 1;

    // Pages in issue order
    for (int b = 0; b < prefix_pages; b++) begin
      page_req_t p = '0;
      p.tenant = job.tenant;
      p.seq = job.seq;
      p.slot = job.slot;
      p.block = block_t'(b);
      p.tokens = 5'((b == prefix_pages - 1) ? length - PAGE_TOKENS * b : PAGE_TOKENS);
      p.rows_m1 = row_idx_t'(job.rows - 1);
      job.pages.push_back(p);
    end
    for (int m = 0; m < tree_pages; m++) begin
      page_req_t p = '0;
      p.tenant = job.tenant;
      p.seq = job.seq;
      p.slot = job.slot;
      p.tree = 1'b1;
      p.key_addr = job.kn + addr_t'(KV_HALF_BYTES * m);
      p.value_addr = job.vn + addr_t'(KV_HALF_BYTES * m);
      p.node_base = NODE_W'(PAGE_TOKENS * m);
      p.tokens = 5'((m == tree_pages - 1) ? nodes - PAGE_TOKENS * m : PAGE_TOKENS);
      p.rows_m1 = row_idx_t'(job.rows - 1);
      job.pages.push_back(p);
    end
    job.pages[0].first = 1'b1;
    job.pages[job.pages.size()-1].last = 1'b1;
    job.err_page = pick(0, job.pages.size() - 1);
    if (drain) job.err_page = job.pages.size() - 1;
    all_jobs.push_back(job);
    return job;
  endfunction

  function automatic bit seq_in_use(int s);
    foreach (all_jobs[i]) begin
      if (int'(all_jobs[i].seq) == s && !all_jobs[i].retired) return 1;
    end
    return locks[s] != LOCK_IDLE;
  endfunction

  function automatic job_c job_of_seq(seq_t s);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (by_tenant[t] != null && by_tenant[t].seq == s && !by_tenant[t].retired)
        return by_tenant[t];
    end
    return null;
  endfunction

  // Lock updates the job must have made by its retire
  function automatic lock_list_t expected_locks(job_c job);
    lock_list_t want;
    if (setup_fails(job) || job.err inside {ERR_QUOTA, ERR_POOL}) begin
      want.push_back(LOCK_IDLE);
      return want;
    end
    if (job.written_ok && (!job.aborted || job.written_at < job.abort_at)) begin
      want.push_back(LOCK_READING);
    end
    // A job on a DRAINING sequence also offers its unlock, which the table drops
    if (job.aborted) want.push_back(LOCK_BUSY);
    want.push_back(LOCK_IDLE);
    return want;
  endfunction

  function automatic string lock_list_text(lock_list_t list);
    string text = "";
    foreach (list[i]) text = {text, " ", list[i].name()};
    return text;
  endfunction

  function automatic bit same_locks(lock_list_t a, lock_list_t b);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  // Command dispatch, as the ring front end would do it
  task automatic drive_dispatch();
    if (cmd_valid && cmd_ready) begin
      job_c job = to_dispatch.pop_front();
      if (by_tenant[job.tenant] != null) fail($sformatf("tenant %0d given two jobs", job.tenant));
      by_tenant[job.tenant] = job;
      job.dispatched = cycle;
      job.setup_open = 1;
      locks[job.seq] = LOCK_BUSY;
      expect_has_job[job.tenant] = 1'b1;
      expect_live[job.tenant] = 1'b1;
      last_progress = cycle;
      n_cmd_valid = 1'b0;
    end
    if (!n_cmd_valid) begin
      for (int i = 0; i < to_dispatch.size(); i++) begin
        job_c job = to_dispatch[i];
        if (by_tenant[job.tenant] == null && !has_job[job.tenant] && !job_live[job.tenant]) begin
          to_dispatch.delete(i);
          to_dispatch.push_front(job);
          n_cmd = '0;
          n_cmd.cmd.opcode = OP_TREE;
          n_cmd.cmd.tenant = job.tenant;
          n_cmd.cmd.index = job.index;
          n_cmd.cmd.seq = job.seq;
          n_cmd.cmd.count = len_t'(job.nodes);
          n_cmd.cmd.grp = NODE_CNT_W'(job.grp);
          n_cmd.cmd.addr0 = job.par;
          n_cmd.cmd.addr1 = job.q;
          n_cmd.cmd.addr2 = job.kn;
          n_cmd.cmd.addr3 = job.vn;
          n_cmd.cmd.addr4 = job.out;
          n_cmd.cmd.length = len_t'(job.length);
          n_cmd.entry.live = 1'b1;
          n_cmd.entry.lock = LOCK_IDLE;
          n_cmd.entry.tenant = job.tenant;
          n_cmd.entry.length = len_t'(job.length);
          n_cmd.entry.slot = job.slot;
          n_cmd.entry.list_offset = job.seq[LIST_W-1:0];
          n_cmd_valid = 1'b1;
          break;
        end
      end
    end
  endtask

  // Query burst of the job in setup or fill, at the next row address
  function automatic void query_read(addr_t addr, int beats);
    if (addr != setup_job.q_next)
      fail($sformatf("query read at %h, expected %h", addr, setup_job.q_next));
    if (beats % ROW_BEATS != 0) fail("query read not whole rows");
    setup_job.q_next += addr_t'(BEAT_BYTES * beats);
  endfunction

  // Setup reads: check the requests and return words from the memory model
  task automatic model_reads();
    if (rd_req_valid && rd_req_ready) begin
      addr_t addr = rd_req.addr;
      int beats = int'(rd_req.beats_m1) + 1;
      last_progress = cycle;
      if (addr[4:0] != '0) fail("setup read not beat aligned");
      if (int'(addr[11:0]) + BEAT_BYTES * beats > TABLE_BYTES) fail("setup read crosses 4 KiB");

      // The parent array is read once, at the job's setup
      foreach (all_jobs[i]) begin
        if (all_jobs[i].setup_started && !all_jobs[i].retired &&
            all_jobs[i].par < addr + addr_t'(BEAT_BYTES * beats) &&
            addr < all_jobs[i].par + addr_t'(all_jobs[i].nodes)) begin
          fail($sformatf("read at %h covers the parent array of job %0d after its setup (fills %0d)",
                         addr, all_jobs[i].id, all_jobs[i].fills));
        end
      end
      if (save_tenant(addr) >= 0) begin
        job_c job = setup_job;
        if (job == null || int'(job.tenant) != save_tenant(addr) || job.fills == 0) begin
          fail($sformatf("save-area read at %h outside a fill (setup job %0d, tenant %0d, fills %0d)", addr,
                         (job == null) ? -1 : job.id, (job == null) ? -1 : int'(job.tenant),
                         (job == null) ? -1 : job.fills));
        end else begin
          for (int b = 0; b < beats; b++) begin
            if (!save_mem.exists(addr + addr_t'(BEAT_BYTES * b)))
              fail($sformatf("fill reads %h, which no spill wrote", addr + addr_t'(BEAT_BYTES * b)));
          end
          // Fail the first clean fill with data if no planned fill-read error has been injected
          if (fill_err_owed && seen_fill_err == 0 && job.err == ERR_NONE && !job.drain) begin
            job.err = ERR_FILL_AXI;
          end
          if (job.err == ERR_FILL_AXI && !job.err_injected) begin
            err_beat[addr] = 1;
            job.err_injected = 1;
            job.want_status = ST_AXI_ERROR;
            mark_abort_at(job, cycle);
            seen_fill_err++;
          end
        end
      end else if (setup_job == null ||
                   setup_job.q_next == setup_job.q + addr_t'(ROW_BYTES * setup_job.rows)) begin
        // A new job starts with its parent array, and a spilled one with its query rows
        job_c found = null;
        foreach (all_jobs[i]) begin
          if (all_jobs[i].retired) continue;
          if (!all_jobs[i].setup_started && all_jobs[i].par == addr) found = all_jobs[i];
          if (all_jobs[i].reserved && all_jobs[i].q == addr) found = all_jobs[i];
        end
        if (found == null) begin
          fail($sformatf("setup read of %h names no waiting job", addr));
        end else if (found.setup_started) begin
          if (setup_job != null && (setup_job.q_rows != setup_job.rows ||
                                    setup_job.mask_rows != setup_job.rows)) begin
            fail("a fill began before the previous setup finished");
          end
          if (found.has_ctx) check_spilled(found, "fill");
          if (found.handed) begin
            if (spilling[found.ctx] == found) spill_read(found.ctx, "fill", null);
            if (found.pages_issued > 0 && !found.err_injected &&
                found.spill_beats != spill_beats_of(found)) begin
              fail($sformatf("job %0d filled after %0d of %0d spill beats", found.id,
                             found.spill_beats, spill_beats_of(found)));
            end
            found.handed = 0;
            found.spill_beats = 0;
          end
          if (found.spill_bursts_open != 0) fail($sformatf("job %0d filled before its spill ended", found.id));
          if (!found.away) fail($sformatf("job %0d filled without a spill", found.id));
          setup_job = found;
          stint_job[found.tenant] = found;
          visit_due[found.tenant] = 1;
          found.pages_at_fill = found.pages_issued;
          found.pages_at_start = found.pages_issued;
          found.fills++;
          seen_refills++;
          if (fills_unseen > 0) fills_unseen--;
          found.q_next = found.q;
          found.q_rows = 0;
          found.mask_rows = 0;
          foreach (found.q_done[r]) found.q_done[r] = 0;
          foreach (found.mask_done[r]) found.mask_done[r] = 0;
          if (found.pages_issued == 0) seen_empty_fills++;
          if (found.par_rewritten) seen_rewritten_fills++;
          query_read(addr, beats);

          // Check the mask rows that the fill wrote before its first read
          if (!fill_claimed) fail($sformatf("job %0d filled with no fill event", found.id));
          fill_claimed = 0;
          seen_early_masks += early_masks.size();
          foreach (early_masks[i]) load_mask(found, early_masks[i].ctx, early_masks[i].row, early_masks[i].mask);
          early_masks.delete();
        end else begin
          if (setup_job != null && (setup_job.q_rows != setup_job.rows ||
                                    setup_job.mask_rows != setup_job.rows)) begin
            fail("a setup began before the previous one finished");
          end
          if (fill_claimed) fail("a new job's setup read while a fill was claimed");
          setup_job = found;
          found.setup_started = 1;
          found.q_next = found.q;
          if (by_tenant[found.tenant] != found) fail("setup read for a job not dispatched");
          if (beats != (found.nodes + BEAT_BYTES - 1) / BEAT_BYTES) fail("parent read length");
        end
      end else begin
        query_read(addr, beats);
      end
      reads.push_back('{addr: addr, beats: beats, sent: 0, due: cycle + pick(read_lo, read_hi)});
    end

    if (rd_word_valid && rd_word_ready) begin
      n_rd_word_valid = 1'b0;
      last_progress   = cycle;
    end
    if (!n_rd_word_valid && reads.size() != 0 && reads[0].due <= cycle && chance(word_pct)) begin
      read_t head = reads[0];
      int count = head.beats - head.sent;
      if (count > ROB_BEATS_PER_WORD) count = ROB_BEATS_PER_WORD;
      n_rd_word = '0;
      for (int b = 0; b < count; b++) begin
        addr_t beat = head.addr + addr_t'(BEAT_BYTES * (head.sent + b));
        n_rd_word.data[AXI_DATA_W*b+:AXI_DATA_W] = beat_data(beat);
        if (err_beat.exists(beat)) begin
          n_rd_word.err = 1'b1;
          if (save_tenant(beat) >= 0) err_beat.delete(beat);
        end
      end
      n_rd_word.beats_m1 = 2'(count - 1);
      head.sent += count;
      n_rd_word.last = (head.sent == head.beats);
      if (n_rd_word.last) void'(reads.pop_front());
      else reads[0] = head;
      n_rd_word_valid = 1'b1;
    end
  endtask

  // Context loads of the job in setup
  task automatic model_loads();
    if (q_wr_valid && q_wr_ready) begin
      job_c job = setup_job;
      int   r = int'(q_wr.row);
      last_progress = cycle;
      if (job == null) begin
        fail("query row written with no setup");
      end else begin
        take_ctx(job, int'(q_wr.ctx));
        if (r >= job.rows || job.q_done[r]) fail($sformatf("query row %0d unexpected", r));
        else if (q_wr.data != row_data(job.q + addr_t'(ROW_BYTES * r)))
          fail($sformatf("query row %0d data", r));
        job.q_done[r] = 1;
        job.q_rows++;
        ctx_qword[q_wr.ctx][r] = q_wr.data[31:0];
      end
    end
    if (mask_wr_valid && mask_wr_ready) begin
      last_progress = cycle;
      if (fill_claimed) begin
        early_masks.push_back('{ctx: int'(mask_wr.ctx), row: int'(mask_wr.row), mask: mask_wr.mask});
      end else begin
        load_mask(setup_job, int'(mask_wr.ctx), int'(mask_wr.row), mask_wr.mask);
      end
    end
  endtask

  // The model's ancestor rows, at setup and at every fill alike
  function automatic void load_mask(job_c job, int ctx, int r, logic [MAX_NODES-1:0] mask);
    if (job == null) begin
      fail("mask row written with no setup");
      return;
    end
    take_ctx(job, ctx);
    if (r >= job.rows || job.mask_done[r]) begin
      fail($sformatf("mask row %0d unexpected", r));
    end else if (!malformed(job) && mask != job.ancestors[r/job.grp]) begin
      fail($sformatf("job %0d mask row %0d (fill %0d): %h, expected %h", job.id, r, job.fills,
                     mask, job.ancestors[r/job.grp]));
    end
    job.mask_done[r] = 1;
    job.mask_rows++;
    ctx_mask[ctx][r] = mask;
  endfunction

  // A new job may write its query rows into a context whose spill still runs. Its mask rows and
  // pages must wait until the spill has read the accumulator rows that the job uses, which the
  // callers check.
  function automatic void take_ctx(job_c job, int ctx);
    if (!job.has_ctx) begin
      if (spilling[ctx] != null && spill_acc_reads[ctx] == spilling[ctx].rows) spilling[ctx] = null;
      if (ctx_owner[ctx] != null && ctx_owner[ctx] != job && ctx_owner[ctx].reserved &&
          !ctx_owner[ctx].retired) begin
        if (job.fills == 0 && spilling[ctx] == null) begin
          hand_over(ctx_owner[ctx], ctx);
        end else begin
          check_spilled(ctx_owner[ctx], "context taken");
        end
      end
      if (ctx_owner[ctx] != null) fail($sformatf("context %0d given to a second job", ctx));
      ctx_owner[ctx] = job;
      job.ctx = ctx;
      job.has_ctx = 1;
    end else if (job.ctx != ctx) begin
      fail($sformatf("job %0d wrote contexts %0d and %0d (fills %0d, pages %0d)", job.id, job.ctx,
                     ctx, job.fills, job.pages_issued));
    end
  endfunction

  // KV write unit: reservations, draft-row writes and releases
  task automatic model_scratch();
    if (scratch_valid && scratch_ready) begin
      job_c job = job_of_seq(scratch.seq);
      last_progress = cycle;
      if (job == null) begin
        fail("scratch request names no job");
      end else begin
        if (job.scratch_seen || setup_fails(job)) fail("scratch request not expected");
        if (job.q_rows != job.rows || job.mask_rows != job.rows)
          fail("scratch request before setup finished");
        if (scratch.tenant != job.tenant || scratch.key_addr != job.kn || scratch.value_addr != job.vn ||
            int'(scratch.nodes) != job.nodes || scratch.entry.length != len_t'(job.length) ||
            scratch.entry.slot != job.slot) begin
          fail("scratch request fields");
        end
        job.scratch_seen = 1;
        scratch_events.push_back('{due: cycle + pick(3, 40), seq: job.seq,
                                 kind: SCRATCH_RESERVED,
                                 status:
                                 (
                                 job.err == ERR_QUOTA
                                 ) ?
                                 ST_QUOTA_EXCEEDED
                                 : (
                                 job.err == ERR_POOL
                                 ) ?
                                 ST_POOL_EMPTY
                                 :
                                 ST_OK
                                 });
      end
    end
    if (release_valid && release_ready) begin
      job_c job = job_of_seq(release_req.seq);
      last_progress = cycle;
      if (job == null) begin
        fail("release names no job");
      end else begin
        if (!job.aborted || job.release_seen || !job.busy_seen || job.drained_at_busy)
          fail("release not expected");
        if (release_req.tenant != job.tenant || release_req.key_addr != job.kn)
          fail("release fields");
        job.release_seen = 1;
        seen_release++;
        scratch_events.push_back('{due: cycle + pick(2, 30), seq: job.seq,
                                 kind: SCRATCH_RELEASED, status: ST_OK});
      end
    end

    // One event a cycle
    n_scratch_rsp_valid = 1'b0;
    for (int i = 0; i < scratch_events.size(); i++) begin
      if (scratch_events[i].due <= cycle) begin
        scratch_event_t ev = scratch_events[i];
        job_c job = job_of_seq(ev.seq);
        scratch_events.delete(i);
        // Fail the draft rows of the first clean job found spilled, if no planned draft-row error
        // has met a spilled job
        if (abort_away_owed && seen_away_abort == 0 && job != null && ev.kind == SCRATCH_WRITTEN &&
            ev.status == ST_OK && job.away && job.err == ERR_NONE && !job.drain) begin
          job.err = ERR_WRITTEN;
          job.want_status = ST_AXI_ERROR;
          ev.status = ST_AXI_ERROR;
        end
        n_scratch_rsp_valid = 1'b1;
        n_scratch_rsp = '{seq: ev.seq, event_kind: ev.kind, status: ev.status};
        if (job == null) begin
          fail("scratch event for a job that is gone");
        end else if (ev.kind == SCRATCH_RESERVED) begin
          job.reserve_closed  = 1;
          job.reserve_seen_at = cycle + ScratchDelay;
          if (ev.status == ST_OK) begin
            job.reserved = 1;
            rewrite_parents(job);
            scratch_events.push_back('{due: cycle + 1 + pick(written_lo, written_hi),
                                     seq: job.seq, kind: SCRATCH_WRITTEN,
                                     status: (job.err == ERR_WRITTEN) ? ST_AXI_ERROR : ST_OK});
          end
        end else if (ev.kind == SCRATCH_WRITTEN) begin
          job.written_at = cycle + ScratchDelay;
          if (ev.status == ST_OK) job.written_ok = 1;
          else mark_abort_at(job, cycle + ScratchDelay);
          if (ev.status != ST_OK && job.away) seen_away_abort++;
        end else begin
          job.released = 1;
        end
        break;
      end
    end
  endtask

  // Software may change par once the job is set up, and the job must not see it. Place a tree with
  // a second root, or another valid tree, so that a read of par at a fill gives other masks.
  function automatic void rewrite_parents(job_c job);
    logic [7:0] parents[MAX_NODES];
    bit changed = 0;
    parents = job.parents;
    if (job.nodes < 3 || chance(50)) begin
      if (job.nodes == 1) parents[0] = 8'h00;
      else parents[pick(1, job.nodes - 1)] = 8'hff;
    end else begin
      while (!changed) begin
        for (int n = 1; n < job.nodes; n++) begin
          parents[n] = 8'(pick(0, n - 1));
          if (parents[n] != job.parents[n]) changed = 1;
        end
      end
    end
    for (int b = 0; b < job.nodes; b++) par_mem[job.par+addr_t'(b)] = parents[b];
    job.par_rewritten = 1;
    seen_par_rewrites++;
  endfunction

  // Events are driven after this edge, and the design registers scratch events once more
  function automatic void mark_abort_at(job_c job, longint at);
    if (!job.aborted || at < job.abort_at) begin
      job.aborted  = 1;
      job.abort_at = at;
    end
  endfunction

  // KV fetch and arrays: refuse or retire pages in order
  // Note whether the page in the page register was loaded at its job's claim. A first page held
  // back by its tenant's debt is loaded in a visit instead, and counts as the job's progress.
  bit load_was_prime;

  task automatic model_stream();
    if (page_valid && page_ready) begin
      job_c job = by_tenant[page.tenant];
      page_req_t want;
      last_progress = cycle;
      if (job == null || job.pages_issued >= job.pages.size()) begin
        fail("page for no job");
      end else begin
        // A new job's first page goes out at its claim, before its setup and reservation. The
        // array stand-in holds it until the rows are written and the spill has read them.
        bit primed = (job.fills == 0 && job.pages_issued == 0);
        if (primed) begin
          take_ctx(job, int'(page.ctx));
          job.pages_at_start = load_was_prime ? 1 : 0;
          job.primed = 1;
          seen_primed++;
          if (job.q_rows != job.rows || job.mask_rows != job.rows) seen_primed_early++;
        end
        want = job.pages[job.pages_issued];
        want.ctx = ctx_t'(job.ctx);
        if (!job.reserved && !primed) fail("page before the reservation");
        if (!primed && (job.q_rows != job.rows || job.mask_rows != job.rows)) begin
          fail($sformatf("job %0d page %0d with %0d query and %0d mask rows of %0d loaded (fill %0d)",
                         job.id, job.pages_issued, job.q_rows, job.mask_rows, job.rows, job.fills));
        end
        if (page.tree == 1'b0) begin
          want.key_addr   = page.key_addr;
          want.value_addr = page.value_addr;
        end
        if (page != want) begin
          fail($sformatf("job %0d page %0d: %p, expected %p", job.id, job.pages_issued, page, want
               ));
        end
        if (job.fills != 0) spill_read(job.ctx, "page", job);
        count_run(job, page, job.primed && job.pages_issued == 1);
        visit_page(job, page);
        if (turn_tenant >= 0) watch_turn(job);
        if (job.first_page_at < 0) job.first_page_at = cycle;
        job.last_page_at = cycle;
        if (job.away && job.has_ctx) job.away = 0;
        job.cost_sum += page_cost(page);
        fetching.push_back('{job: job, ctx: job.ctx, page: job.pages_issued,
                           cost: page_cost(page), due: cycle + pick(fetch_lo, fetch_hi)});
        inflight[job.ctx]++;
        job.pages_issued++;
      end
    end

    n_page_fail_valid = 1'b0;
    if (fetching.size() != 0 && fetching[0].due <= cycle) begin
      flight_t f = fetching.pop_front();
      if (f.job.err inside {ERR_FOREIGN, ERR_PAGE_AXI} && f.page == f.job.err_page) begin
        n_page_fail_valid = 1'b1;
        n_page_fail = '{ctx: ctx_t'(f.ctx), status: expected_status(f.job.err)};
        inflight_drop[f.ctx]++;
        mark_abort_at(f.job, cycle + EventDelay);
      end else begin
        arraying.push_back(f);
      end
    end

    n_ticket_done_valid = 1'b0;
    if (arraying.size() != 0 && !walking && walks.size() == 0 &&
        (array_left >= 0 || !ctx_loading[arraying[0].ctx])) begin
      if (array_left < 0) array_left = (arraying[0].cost + array_div - 1) / array_div;
      array_left--;
      if (array_left <= 0) begin
        flight_t f = arraying.pop_front();
        bit err = (f.job.err == ERR_TICKET && f.page == f.job.err_page);
        walks.push_back('{fin: 0, job: f.job, ctx: f.ctx, page: f.page, due: 0, err: err});
        array_left = -1;
      end
    end
    model_walk();

    if (fin_valid && fin_ready) begin
      job_c job = ctx_owner[fin.ctx];
      last_progress = cycle;
      if (job == null) begin
        fail("finalize of a free context");
      end else begin
        if (job.pages_issued != job.pages.size()) fail("finalize before the last page");
        if (inflight[fin.ctx] != 0) fail("finalize with tickets in flight");
        if (job.fin_seen || job.aborted) fail("finalize not expected");
        if (fin.out != job.out || int'(fin.rows_m1) != job.rows - 1) fail("finalize fields");
        job.fin_seen = 1;
        walks.push_back('{fin: 1, job: job, ctx: int'(fin.ctx), page: 0, due: 0,
                          err: job.err == ERR_FIN});
      end
    end
    n_fin_done_valid = 1'b0;
    if (fin_events.size() != 0 && fin_events[0].due <= cycle) begin
      fin_event_t ev = fin_events.pop_front();
      n_fin_done_valid = 1'b1;
      n_fin_done = '{ctx: ctx_t'(ev.ctx), err: ev.err};
      ev.job.fin_finished = 1;
      if (ev.err) mark_abort_at(ev.job, cycle + EventDelay);
    end
  endtask

  // Array walk over the rows of one context: read a row, then write it two cycles later, so that a
  // read and a write never meet in one bank
  task automatic model_walk();
    n_arr_rd_valid = 1'b0;
    n_arr_wr_valid = 1'b0;
    if (!walking && walks.size() != 0) begin
      job_c job;
      walk = walks.pop_front();
      job = walk.job;
      walking = 1;
      walk_step = 0;
      walk_rows.delete();
      if (walk.fin || walk.page == 0) begin
        for (int r = 0; r < job.rows; r++) walk_rows.push_back(r);
      end else begin
        int a = walk.page % job.rows;
        int b = (7 * walk.page + 3) % job.rows;
        walk_rows.push_back(a);
        if (b != a) walk_rows.push_back(b);
      end
      walk_key = page_key(job, walk.page);
      if (!walk.fin) begin
        foreach (walk_rows[i]) begin
          int r = walk_rows[i];
          logic [ROW_BITS-1:0] qrow = row_data(job.q + addr_t'(ROW_BYTES * r));
          arr_update(walk.page == 0, walk_key, r, qrow[31:0], job.ancestors[r/job.grp],
                     job.exp_acc[r], job.exp_stat[r]);
        end
      end
    end
    // Hold a row of a page until the spill of its context has read that row
    if (walking && !walk.fin && walk_step % 3 == 0 && walk_step / 3 < walk_rows.size() &&
        walk.ctx == int'(release_ctx) && (!release_stat[walk_rows[walk_step/3]] ||
                                          !release_acc[walk_rows[walk_step/3]])) begin
      release_waits++;
    end else if (walking) begin
      int i = walk_step;
      if (i % 3 == 0 && i / 3 < walk_rows.size()) begin
        n_arr_rd_valid = 1'b1;
        n_arr_rd_ctx = ctx_t'(walk.ctx);
        n_arr_rd_row = row_idx_t'(walk_rows[i/3]);
      end
      if (i % 3 == 2) begin
        int r = walk_rows[i/3];
        logic [ACC_ROW_BITS-1:0] acc = arr_acc;
        row_stat_t stat = arr_stat;
        if (walk.fin) begin
          checked_rows++;
          if (acc !== walk.job.exp_acc[r] || stat !== walk.job.exp_stat[r]) begin
            fail($sformatf("job %0d row %0d of context %0d differs from the same job run alone",
                           walk.job.id, r, walk.ctx));
          end
        end else begin
          arr_update(walk.page == 0, walk_key, r, ctx_qword[walk.ctx][r], ctx_mask[walk.ctx][r],
                     acc, stat);
          n_arr_wr_valid = 1'b1;
          n_arr_wr_ctx = ctx_t'(walk.ctx);
          n_arr_wr_row = row_idx_t'(r);
          n_arr_wr_acc = acc;
          n_arr_wr_stat = stat;
        end
        if (i / 3 == walk_rows.size() - 1) begin
          walking = 0;
          if (walk.fin) begin
            fin_events.push_back('{due: cycle + pick(5, 60), ctx: walk.ctx, err: walk.err,
                                   job: walk.job});
          end else begin
            n_ticket_done_valid = 1'b1;
            n_ticket_done = '{ctx: ctx_t'(walk.ctx), err: walk.err};
            inflight_drop[walk.ctx]++;
            if (walk.err) mark_abort_at(walk.job, cycle + EventDelay);
          end
        end
      end
      walk_step++;
    end
  endtask

  // Spill writes into the save areas, with their write responses
  task automatic model_spill();
    if (spill_req_valid && spill_req_ready) begin
      int t = save_tenant(spill_req.addr);
      int beats = int'(spill_req.beats_m1) + 1;
      job_c job = (t < 0) ? null : by_tenant[t];
      last_progress = cycle;
      if (job == null) begin
        fail($sformatf("spill write at %h outside the save area of a job", spill_req.addr));
      end else begin
        if (spill_req.addr + addr_t'(BEAT_BYTES * beats) > save_base_of(t) + addr_t'(SAVE_BYTES))
          fail("spill write past the save area");
        if (int'(spill_req.addr[11:0]) + BEAT_BYTES * beats > 4096) fail("spill write crosses 4 KiB");
        if (spill_req.addr == save_base_of(t) + addr_t'(StatOffset)) begin
          if (!job.has_ctx && !job.handed) fail("spill of a job without a context");
          if (!job.handed && inflight[job.ctx] != 0) fail("spill started with tickets in flight");
          if (job.pages_issued >= job.pages.size()) fail("spill started after the last page");
          job.spill_beats = 0;
          job.spills++;
          seen_data_spills++;
        end
        job.spill_bursts_open++;
        spill_bursts.push_back('{addr: spill_req.addr, beats: beats, sent: 0, job: job});
      end
    end
    if (spill_beat_valid && spill_beat_ready) begin
      last_progress = cycle;
      if (spill_bursts.size() == 0) begin
        fail("spill beat with no burst");
      end else begin
        burst_t b = spill_bursts[0];
        save_mem[b.addr+addr_t'(BEAT_BYTES*b.sent)] = spill_beat.data;
        if (spill_beat.strb != '1) fail("spill beat strobes");
        b.sent++;
        b.job.spill_beats++;
        if (spill_beat.last != (b.sent == b.beats)) fail("spill last flag");
        if (b.sent == b.beats) begin
          bit err = 0;
          void'(spill_bursts.pop_front());
          if (b.job.err == ERR_SPILL_AXI && !b.job.err_injected) begin
            err = 1;
            b.job.err_injected = 1;
            b.job.want_status = ST_AXI_ERROR;
            mark_abort_at(b.job, cycle);
            seen_spill_err++;
          end
          spill_bresps.push_back('{due: cycle + pick(bresp_lo, bresp_hi), err: err, job: b.job});
        end else begin
          spill_bursts[0] = b;
        end
      end
    end
    n_spill_rsp_valid = 1'b0;
    if (spill_bresps.size() != 0 && spill_bresps[0].due <= cycle) begin
      bresp_t r = spill_bresps.pop_front();
      n_spill_rsp_valid = 1'b1;
      n_spill_rsp = '{cookie: '0, err: r.err};
      r.job.spill_bursts_open--;
    end
  endtask

  // Sequence table, allocator and completion unit
  task automatic model_tail();
    if (upd_valid && upd_ready) begin
      job_c  job = job_of_seq(upd.seq);
      lock_e lock_before = locks[upd.seq];
      last_progress = cycle;
      if (job == null) begin
        fail("lock update names no job");
      end else begin
        if (!upd.write_lock || upd.write_fields || upd.write_live || !upd.unless_draining)
          fail("lock update flags");
        job.upd_log.push_back(upd.entry.lock);
        // Check the unlock, after which the next job of the sequence may run and complete
        if (upd.entry.lock == LOCK_IDLE && job.has_ctx && inflight[job.ctx] != 0)
          fail($sformatf("job %0d unlocked with tickets in flight", job.id));
        if (upd.entry.lock == LOCK_IDLE && !job.completed)
          fail($sformatf("job %0d unlocked before its completion was taken", job.id));
        if (upd.entry.lock == LOCK_BUSY) begin
          job.busy_seen = 1;
          job.drained_at_busy = (lock_before == LOCK_DRAINING);
          if (job.drained_at_busy) seen_drain_abort++;
        end
        if (job.setup_open) job.setup_open = 0;
      end
      if (!(upd.unless_draining && lock_before == LOCK_DRAINING)) locks[upd.seq] = upd.entry.lock;
    end

    // A FREE takes over a READING sequence of a job planned to drain. Where a phase owes a FREE
    // of a spilled job and none has come by chance, the first spilled job without an error gets one.
    for (int t = 0; t < NUM_TENANTS; t++) begin
      job_c job = by_tenant[t];
      if (job != null && free_away_owed && seen_away_drain == 0 && job.away && job.err == ERR_NONE &&
          !job.aborted && locks[job.seq] == LOCK_READING) begin
        job.drain = 1;
      end
      if (job != null && job.drain && !job.drained && locks[job.seq] == LOCK_READING) begin
        locks[job.seq] = LOCK_DRAINING;
        job.drained = 1;
        if (job.away) seen_away_drain++;
      end
    end

    if (retire_valid && retire_ready) begin
      job_c job = by_tenant[retire.tenant];
      lock_list_t want;
      last_progress = cycle;
      if (job == null || job.retired) begin
        fail("retire of no job");
      end else if (!job.completed) begin
        fail($sformatf("job %0d retired before its completion was taken", job.id));
      end else begin
        want = expected_locks(job);
        if (retire.seq != job.seq) fail("retire sequence");
        if (!job_live[job.tenant]) fail("retire without a live job");
        if (job.err_injected && job.upd_log.size() == want.size() + 1 &&
            job.upd_log[0] == LOCK_READING) begin
          void'(want.push_front(LOCK_READING));
        end
        if (!same_locks(job.upd_log, want)) begin
          fail($sformatf(
               "job %0d (%s) lock updates%s, expected%s",
               job.id,
               job.err.name(),
               lock_list_text(
                   job.upd_log
               ),
               lock_list_text(
                   want
               )
               ));
        end
        if (job.aborted && !job.drained_at_busy && !job.released) fail("retire before the release");
        if (job.reserved && job.fin_seen == 0 && !job.aborted) fail("retire without finalize");
        if (job.reserved && !job.written_ok && job.written_at < 0)
          fail("retire before the draft rows are written");
        if (job.has_ctx && inflight[job.ctx] != 0) fail("retire with tickets in flight");
        if (job.fin_seen && !job.fin_finished) fail("retire during finalize");
        job.retired = 1;
        expect_live[job.tenant] = 1'b0;
        if (job.has_ctx && ctx_owner[job.ctx] == job) ctx_owner[job.ctx] = null;
        if (job.drained) locks[job.seq] = LOCK_IDLE;
        by_tenant[retire.tenant] = null;
        expect_has_job[retire.tenant] = 1'b0;
      end
    end

    if (done_valid && done_ready) begin
      job_c job = by_tenant[done.tenant];
      last_progress = cycle;
      if (job == null || job.retired || job.completed) begin
        fail("completion of no job, or after its retire");
      end else begin
        if (done.opcode != OP_TREE || done.seq != job.seq || done.index != job.index ||
            done.length != len_t'(job.length)) begin
          fail("completion fields");
        end
        if (done.status != job.want_status) begin
          fail($sformatf(
               "job %0d status %s, expected %s", job.id, done.status.name(), job.want_status.name()
               ));
        end
        if (locks[job.seq] == LOCK_IDLE) fail("sequence unlocked before the completion");
        if (!job_live[job.tenant]) fail("job no longer live at its completion");
        job.completed = 1;
        finished++;
      end
    end
  endtask

  // Checks of every cycle
  task automatic check_cycle();
    bit hold_must = 0;
    bit hold_may = 0;
    int total = 0;

    if (has_job != expect_has_job)
      fail($sformatf("has_job %h, expected %h", has_job, expect_has_job));
    if (job_live != expect_live) fail($sformatf("job_live %h, expected %h", job_live, expect_live));
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (by_tenant[t] != null && job_live[t] && job_seq[t] != by_tenant[t].seq) fail("job_seq");
    end

    choose_victim();
    if (u_dut.spill_start) check_victim();
    count_rounds();
    watch_visits();
    if (turn_tenant >= 0) watch_jumps();
    if (spill_event) spill_events++;
    if (fill_event) begin
      if (fill_claimed) fail("a fill claimed before the last one read");
      fill_claimed = 1;
      fill_events++;
      fills_unseen++;
    end

    // The stream is held while a tenant waits to dispatch or a job is set up
    if (hold_must_prev && !hold) fail("hold low while a new job is on its way");
    if (!hold_may_prev && hold) fail("hold high with no new job");
    hold_must = ((tree_pending & ~has_job) != '0);
    hold_may  = hold_must;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      job_c job = by_tenant[t];
      if (job != null && job.setup_started && !job.scratch_seen && !setup_fails(job)) hold_must = 1;
      if (job != null && job.setup_open && (!job.reserve_closed || cycle <= job.reserve_seen_at)) begin
        hold_may = 1;
      end
      if (job != null && job.away) hold_may = 1;
    end
    // The design counts a fill as it claims the context, a few cycles before its first read
    if (fills_unseen != 0) hold_may = 1;
    hold_must_prev = hold_must;
    hold_may_prev  = hold_may;

    // Pages loaded in the previous cycle met the limits
    // Count a ticket out in the cycle the design sees it go
    foreach (inflight_start[c]) begin
      inflight_prev[c]  = inflight_start[c];
      inflight_start[c] = inflight[c];
      inflight[c] -= inflight_drop[c];
      inflight_drop[c] = 0;
    end
    if (page_valid && !page_valid_prev) begin
      foreach (inflight_prev[c]) total += inflight_prev[c];
      if (total >= MaxPages) fail("page loaded with four in flight");
      if (hold_prev && inflight_prev[page.ctx] >= HoldPages)
        fail("page loaded over the hold limit");
      if (hold_prev && inflight_prev[page.ctx] == HoldPages - 1) seen_hold_limit++;
    end
    hold_prev = hold;
    page_valid_prev = page_valid;

    // Count each spill's accumulator reads from its first statistics read, and forget a spill of
    // the same context that has read all its rows
    if (stat_rd_valid && stat_rd_ready && stat_rd.row == '0) begin
      spill_read(int'(stat_rd.ctx), "next spill", null);
      spill_acc_reads[stat_rd.ctx] = 0;
    end
    if (acc_rd_valid && acc_rd_ready) spill_acc_reads[acc_rd.ctx]++;

    // No spill read or fill write meets a context with tickets in flight
    // A new job that took the context over may have pages in flight there, which the array
    // stand-in holds row by row until the spill has read the row
    if (stat_rd_valid && inflight[stat_rd.ctx] != 0 && spilling[stat_rd.ctx] == null)
      fail("spill reads a context in use");
    if (acc_rd_valid && inflight[acc_rd.ctx] != 0 && spilling[acc_rd.ctx] == null)
      fail("spill reads a row in use");
    if (stat_wr_valid && inflight[stat_wr.ctx] != 0) fail("fill writes a context in use");
    if (acc_wr_valid && inflight[acc_wr.ctx] != 0) fail("fill writes a context in use");
    if (q_wr_valid && inflight[q_wr.ctx] != 0 && !primed_only(q_wr.ctx))
      fail("query load into a context in use");
    if (mask_wr_valid && inflight[mask_wr.ctx] != 0 && !primed_only(mask_wr.ctx))
      fail("mask load into a context in use");

  endtask

  // Loading flags and the spill's release bitmap. A spill asks for its R statistics rows first,
  // so R is known once it asks for its first accumulator row.
  int release_ctx_seen = -1;
  int release_stat_reqs;
  int release_acc_reqs;
  int release_spills;

  task automatic check_release();
    if (q_wr_valid && q_wr_ready && !ctx_loading[q_wr.ctx])
      fail($sformatf("query row written into context %0d without its loading flag", q_wr.ctx));
    if (mask_wr_valid && mask_wr_ready && !ctx_loading[mask_wr.ctx])
      fail($sformatf("mask row written into context %0d without its loading flag", mask_wr.ctx));

    if (!u_dut.u_ctx.u_spill.busy_o) begin
      if (release_stat != '1 || release_acc != '1) fail("rows held with no spill running");
      release_ctx_seen = -1;
    end else if (release_ctx_seen >= 0) begin
      if (int'(release_ctx) != release_ctx_seen) fail("release bitmap names another context");
      for (int r = 0; r < MAX_ROWS; r++) begin
        if (release_acc_reqs == 0) begin
          if (r < release_stat_reqs && release_acc[r])
            fail($sformatf("accumulator row %0d released before the spill read it", r));
        end else if (r >= release_stat_reqs) begin
          if (!release_stat[r] || !release_acc[r])
            fail($sformatf("row %0d above the victim's rows held", r));
        end else begin
          if (!release_stat[r]) fail($sformatf("statistics row %0d held after the spill read it", r));
          if (release_acc[r] && r >= release_acc_reqs)
            fail($sformatf("accumulator row %0d released before the spill read it", r));
        end
      end
    end

    if (stat_rd_valid && stat_rd_ready) begin
      if (stat_rd.row == '0) begin
        release_ctx_seen = int'(stat_rd.ctx);
        release_stat_reqs = 0;
        release_acc_reqs = 0;
        release_spills++;
      end
      release_stat_reqs++;
    end
    if (acc_rd_valid && acc_rd_ready) release_acc_reqs++;
  endtask

  // Claims and spill bursts. A claim shows as a rise of its context's loading flag. A new job may
  // take a context over while its spill runs, but no other claim, and never a fill, meets the
  // context before the spill has asked for its last accumulator row.
  localparam int unsigned AccRowBeats = ACC_ROW_BITS / AXI_DATA_W;
  localparam longint ClaimBound = 8;
  int spill_rows[NUM_CONTEXTS];
  int spill_left[NUM_CONTEXTS];
  int spill_claims[NUM_CONTEXTS];
  longint spill_taken_at[NUM_CONTEXTS];
  job_c spill_victim[NUM_CONTEXTS];
  int spill_ctx_now;
  logic [NUM_CONTEXTS-1:0] loading_prev;
  int claims_in_spill;

  // A new job that waits while a context is free and the loader idle claims within ClaimBound
  // cycles. The free context reaches the claim through the busy flag or the read count (one
  // cycle) and the registered choice (one cycle), and the loading flag rises a cycle after the
  // claim. The rest is margin. Only the phase that sets claim_waiter arms this check.
  job_c claim_waiter;
  longint free_since;
  int claims_timed;
  longint claim_wait_most;

  longint req_since;
  bit req_waiting;
  int bursts_long;
  int bursts_short;

  task automatic check_claims();
    bit claimed = 0;

    // Note the victim's rows at the spill start and count them down as the spill asks for them
    if (u_dut.spill_start) begin
      int c = int'(u_dut.victim_ctx);
      spill_victim[c] = by_tenant[u_dut.victim_tenant];
      if (spill_victim[c] == null) fail($sformatf("spill of tenant %0d, which has no job", u_dut.victim_tenant));
      spill_rows[c] = (spill_victim[c] == null) ? 0 : spill_victim[c].rows;
      spill_left[c] = 0;
      spill_claims[c] = 0;
      spill_taken_at[c] = -1;
    end
    if (stat_rd_valid && stat_rd_ready && stat_rd.row == '0) begin
      spill_left[stat_rd.ctx] = spill_rows[stat_rd.ctx];
      spill_ctx_now = int'(stat_rd.ctx);
    end
    if (acc_rd_valid && acc_rd_ready && spill_left[acc_rd.ctx] > 0) spill_left[acc_rd.ctx]--;

    // Claims against the spill
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (ctx_loading[c] && !loading_prev[c]) begin
        claimed = 1;
        if (spill_left[c] > 0) begin
          if (fill_event) begin
            fail($sformatf("fill claimed context %0d while its spill had %0d rows to read", c,
                           spill_left[c]));
          end else if (spill_claims[c] > 0) begin
            fail($sformatf("context %0d claimed again while its spill had %0d rows to read", c,
                           spill_left[c]));
          end
          claims_in_spill++;
        end
        if (spill_claims[c] == 0) spill_taken_at[c] = cycle;
        spill_claims[c]++;
      end
    end
    loading_prev = ctx_loading;

    // Claim of the waiting job, timed from the first cycle a context is free
    if (claim_waiter != null && by_tenant[claim_waiter.tenant] == claim_waiter) begin
      if (claimed) begin
        if (free_since >= 0) begin
          claims_timed++;
          if (cycle - free_since > claim_wait_most) claim_wait_most = cycle - free_since;
        end
        claim_waiter = null;
        free_since = -1;
      end else begin
        bit ctx_free = 0;
        bit loader_idle = setup_job == null || setup_job.retired ||
                          (setup_job.q_rows == setup_job.rows && setup_job.mask_rows == setup_job.rows);
        for (int c = 0; c < NUM_CONTEXTS; c++) begin
          if (ctx_owner[c] == null && spill_left[c] == 0) ctx_free = 1;
        end
        if (!ctx_free || !loader_idle || fill_claimed) begin
          free_since = -1;
        end else if (free_since < 0) begin
          free_since = cycle;
        end else if (cycle - free_since > ClaimBound) begin
          fail($sformatf("job %0d waited %0d cycles with a context free and the loader idle",
                         claim_waiter.id, cycle - free_since));
          claim_waiter = null;
          free_since = -1;
        end
      end
    end

    // Before a takeover a spill burst is as long as the rules allow: 64 beats, cut at the end of
    // its region and at a 4 KiB boundary. A request first offered after the takeover also ends
    // an accumulator burst with the row in hand.
    if (spill_req_valid && !req_waiting) req_since = cycle;
    req_waiting = spill_req_valid && !spill_req_ready;
    if (spill_req_valid && spill_req_ready && spill_ctx_now >= 0) begin
      int t = save_tenant(spill_req.addr);
      job_c job = (t < 0) ? null : by_tenant[t];
      if (job != null) begin
        addr_t base = save_base_of(t);
        bit in_acc = spill_req.addr < base + addr_t'(StatOffset);
        addr_t region_end = in_acc ? base + addr_t'(job.rows * ACC_ROW_BITS / 8) :
                                     base + addr_t'(StatOffset + BEAT_BYTES * ((job.rows + 1) / 2));
        int beats = int'(spill_req.beats_m1) + 1;
        int want = MAX_BURST_BEATS;
        int left = int'((region_end - spill_req.addr) / BEAT_BYTES);
        int to_boundary = (4096 - int'(spill_req.addr[11:0])) / BEAT_BYTES;
        bit taken = spill_taken_at[spill_ctx_now] >= 0 && req_since > spill_taken_at[spill_ctx_now];
        if (left < want) want = left;
        if (to_boundary < want) want = to_boundary;
        if (in_acc && taken) begin
          int in_row = AccRowBeats - (int'((spill_req.addr - base) / BEAT_BYTES) % AccRowBeats);
          if (in_row < want) want = in_row;
          bursts_short++;
        end else if (in_acc) begin
          bursts_long++;
        end
        if (beats != want) begin
          fail($sformatf("spill burst of %0d beats at %h, expected %0d (%s region, %s)", beats,
                         spill_req.addr, want, in_acc ? "accumulator" : "statistics",
                         taken ? "after a takeover" : "no takeover yet"));
        end
      end
    end
  endtask

  // While a job is live, some job must change state or issue a page within the bound. The
  // handshake watchdog alone misses a livelock in which setup, spill or fill traffic goes on.
  logic [NUM_TENANTS-1:0][4:0] states_prev;

  task automatic check_moves();
    logic [NUM_TENANTS-1:0][4:0] states;
    for (int t = 0; t < NUM_TENANTS; t++) states[t] = 5'(u_dut.u_job.state_q[t]);
    if (states != states_prev || (page_valid && page_ready) || busy_jobs() == 0) last_move = cycle;
    states_prev = states;
    if (cycle - last_move > MoveLimit) begin
      fail($sformatf("no job changed state or issued a page for %0d cycles", MoveLimit));
      last_move = cycle;
    end
  endtask

  int unsigned hold_age = 0;
  int unsigned held_completions = 0;

  // Nothing of a job is unlocked or retired while its completion waits
  a_no_release_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid && !done_ready) |->
      !(retire_valid && retire.tenant == done.tenant) &&
      !(upd_valid && 16'(upd.seq) == done.seq && upd.entry.lock == LOCK_IDLE))
  else fail("unlock or retire offered while the completion waits");

  task automatic randomize_inputs();
    n_upd_ready = chance(ready_pct);
    n_rd_req_ready = chance(ready_pct);
    n_scratch_ready = chance(ready_pct);
    n_release_ready = chance(ready_pct);
    n_page_ready = chance(ready_pct);
    n_fin_ready = chance(ready_pct);
    n_q_wr_ready = chance(ready_pct);
    n_mask_wr_ready = chance(ready_pct);
    n_retire_ready = chance(ready_pct);
    n_done_ready = chance(ready_pct);

    // Hold every fifth completion for a while
    if (done_valid && done_ready) begin
      hold_age = 0;
    end else if (done_valid && (finished % 5 == 0) && (hold_age < HoldCycles)) begin
      n_done_ready = 0;
      hold_age++;
      if (hold_age == HoldCycles) held_completions++;
    end
    n_spill_req_ready = chance(ready_pct);
    n_spill_beat_ready = chance(ready_pct);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (chance(5)) n_tree_pending[t] = chance(pending_pct);
    end
  endtask

  task automatic apply_inputs();
    cmd_valid <= n_cmd_valid;
    cmd <= n_cmd;
    upd_ready <= n_upd_ready;
    rd_req_ready <= n_rd_req_ready;
    rd_word_valid <= n_rd_word_valid;
    rd_word <= n_rd_word;
    scratch_ready <= n_scratch_ready;
    release_ready <= n_release_ready;
    scratch_rsp_valid <= n_scratch_rsp_valid;
    scratch_rsp <= n_scratch_rsp;
    page_ready <= n_page_ready;
    page_fail_valid <= n_page_fail_valid;
    page_fail <= n_page_fail;
    ticket_done_valid <= n_ticket_done_valid;
    ticket_done <= n_ticket_done;
    fin_ready <= n_fin_ready;
    fin_done_valid <= n_fin_done_valid;
    fin_done <= n_fin_done;
    q_wr_ready <= n_q_wr_ready;
    mask_wr_ready <= n_mask_wr_ready;
    retire_ready <= n_retire_ready;
    done_ready <= n_done_ready;
    tree_pending <= n_tree_pending;
    spill_req_ready <= n_spill_req_ready;
    spill_beat_ready <= n_spill_beat_ready;
    spill_rsp_valid <= n_spill_rsp_valid;
    spill_rsp <= n_spill_rsp;
    arr_rd_valid <= n_arr_rd_valid;
    arr_rd_ctx <= n_arr_rd_ctx;
    arr_rd_row <= n_arr_rd_row;
    arr_wr_valid <= n_arr_wr_valid;
    arr_wr_ctx <= n_arr_wr_ctx;
    arr_wr_row <= n_arr_wr_row;
    arr_wr_acc <= n_arr_wr_acc;
    arr_wr_stat <= n_arr_wr_stat;
    for (int s = 0; s < NUM_SEQS; s++) n_seq_lock[s] = locks[s];
    seq_lock <= n_seq_lock;
  endtask

  task automatic step();
    cycle++;
    if (in_reset) begin
      if (cmd_ready || rd_word_ready || upd_valid || page_valid || fin_valid || retire_valid ||
          done_valid || scratch_valid || release_valid || rd_req_valid || q_wr_valid ||
          mask_wr_valid || tm_valid || spill_req_valid || spill_beat_valid || stat_rd_valid ||
          acc_rd_valid || stat_wr_valid || acc_wr_valid) begin
        fail("port active in reset");
      end
      return;
    end
    check_cycle();
    check_release();
    check_claims();
    drive_dispatch();
    model_reads();
    model_loads();
    model_scratch();
    model_stream();
    if (u_dut.u_issue.any_load) load_was_prime = u_dut.u_issue.prime_load;
    model_spill();
    model_tail();
    randomize_inputs();
    if (cycle - last_progress > StallLimit)
      $fatal(1, "FAIL: no progress for %0d cycles", StallLimit);
    check_moves();
    if (cycle > CycleLimit) $fatal(1, "FAIL: cycle limit reached");
  endtask

  // Run the models once per edge, in one place
  always @(posedge clk_i) begin
    if (running) begin
      step();
      apply_inputs();
    end
  end

  task automatic next_cycle();
    @(posedge clk_i);
  endtask

  task automatic clear_model();
    to_dispatch.delete();
    reads.delete();
    scratch_events.delete();
    fetching.delete();
    arraying.delete();
    fin_events.delete();
    spill_bursts.delete();
    spill_bresps.delete();
    walks.delete();
    walking = 0;
    fills_unseen = 0;
    fill_claimed = 0;
    early_masks.delete();
    clear_runs();
    n_spill_rsp_valid = 1'b0;
    n_arr_rd_valid = 1'b0;
    n_arr_wr_valid = 1'b0;
    array_left = -1;
    setup_job  = null;
    foreach (by_tenant[t]) by_tenant[t] = null;
    foreach (ctx_owner[c]) ctx_owner[c] = null;
    foreach (spilling[c]) spilling[c] = null;
    foreach (spill_acc_reads[c]) spill_acc_reads[c] = 0;
    foreach (spill_left[c]) begin
      spill_rows[c] = 0;
      spill_left[c] = 0;
      spill_claims[c] = 0;
      spill_taken_at[c] = -1;
      spill_victim[c] = null;
    end
    spill_ctx_now = -1;
    loading_prev = '0;
    claim_waiter = null;
    free_since = -1;
    req_since = -1;
    req_waiting = 0;
    foreach (inflight[c]) begin
      inflight[c] = 0;
      inflight_start[c] = 0;
      inflight_prev[c] = 0;
      inflight_drop[c] = 0;
    end
    foreach (locks[s]) locks[s] = LOCK_IDLE;
    foreach (all_jobs[i]) all_jobs[i].retired = 1;
    expect_has_job = '0;
    expect_live = '0;
    hold_must_prev = 0;
    hold_may_prev = 1;
    hold_prev = 0;
    page_valid_prev = 0;
    n_cmd_valid = 1'b0;
    n_rd_word_valid = 1'b0;
    n_scratch_rsp_valid = 1'b0;
    n_page_fail_valid = 1'b0;
    n_ticket_done_valid = 1'b0;
    n_fin_done_valid = 1'b0;
    n_tree_pending = '0;
  endtask

  task automatic set_knobs(int ready, int word, int f_lo, int f_hi, int w_lo, int w_hi,
                           int pending);
    array_div = 16;
    ready_pct = ready;
    word_pct = word;
    fetch_lo = f_lo;
    fetch_hi = f_hi;
    written_lo = w_lo;
    written_hi = w_hi;
    pending_pct = pending;
    read_lo = 0;
    read_hi = 0;
    bresp_lo = 2;
    bresp_hi = 80;
  endtask

  task automatic run_until_done(string phase);
    while (to_dispatch.size() != 0 || busy_jobs() != 0) next_cycle();
    repeat (4) next_cycle();
    $display("%s: %s, %0d jobs finished, %0d errors so far, cycle %0d",
             (errors == 0) ? "PASS" : "FAIL", phase, finished, errors, cycle);
  endtask

  function automatic int busy_jobs();
    int n = 0;
    foreach (by_tenant[t]) if (by_tenant[t] != null) n++;
    return n;
  endfunction

  function automatic void queue_job(job_c job);
    to_dispatch.push_back(job);
  endfunction

  // Random shape with nodes x grp <= 64
  function automatic void random_shape(output int nodes, output int grp);
    nodes = chance(30) ? pick(1, 16) : pick(1, MAX_NODES);
    grp   = pick(1, MAX_ROWS / nodes);
    if (chance(30)) grp = MAX_ROWS / nodes;
  endfunction

  task automatic phase_directed();
    set_knobs(100, 100, 4, 4, 30, 30, 0);
    queue_job(new_job(3, 100, 23, 2, ERR_NONE, 0));
    run_until_done("one job, 100 tokens, 23 nodes, 2 heads");
    queue_job(new_job(5, 0, 64, 1, ERR_NONE, 0));
    run_until_done("empty prefix, 64 nodes");
    queue_job(new_job(7, 32, 1, 64, ERR_NONE, 0));
    run_until_done("one node, 64 heads, full last page");
  endtask

  task automatic phase_shapes();
    int lengths[] = '{0, 1, 15, 16, 17, 31, 33, 255, 1000};
    set_knobs(70, 70, 2, 40, 0, 400, 0);
    foreach (lengths[i]) begin
      int nodes;
      int grp;
      random_shape(nodes, grp);
      queue_job(new_job(i % NUM_TENANTS, lengths[i], nodes, grp, ERR_NONE, 0));
    end
    run_until_done("prefix and tree shapes");
  endtask

  task automatic phase_errors();
    err_e kinds[] = '{
        ERR_TREE_SELF,
        ERR_TREE_ROOTS,
        ERR_TREE_ROOT0,
        ERR_PAR_AXI,
        ERR_Q_AXI,
        ERR_QUOTA,
        ERR_POOL,
        ERR_FOREIGN,
        ERR_PAGE_AXI,
        ERR_TICKET,
        ERR_FIN,
        ERR_WRITTEN
    };
    set_knobs(80, 80, 2, 30, 0, 300, 0);
    foreach (kinds[i]) begin
      int nodes = pick(2, 40);
      queue_job(new_job(i % NUM_TENANTS, pick(0, 300), nodes, 1, kinds[i], 0));
      run_until_done($sformatf("error %s", kinds[i].name()));
    end
  endtask

  task automatic phase_drain();
    set_knobs(90, 90, 20, 40, 5, 10, 0);
    queue_job(new_job(2, 600, 8, 4, ERR_NONE, 1));
    run_until_done("FREE of a READING job that completes");
    queue_job(new_job(2, 600, 8, 4, ERR_PAGE_AXI, 1));
    run_until_done("FREE of a READING job, then a read error");
    queue_job(new_job(4, 600, 8, 4, ERR_TICKET, 1));
    run_until_done("FREE of a READING job, then a ticket error");
    if (seen_drain_abort < 2) fail("the drained aborts did not find DRAINING");
  endtask

  task automatic phase_random(int jobs, int error_pct);
    set_knobs(60, 60, 2, 80, 0, 600, 40);
    for (int i = 0; i < jobs; i++) begin
      int   nodes;
      int   grp;
      err_e err = ERR_NONE;
      random_shape(nodes, grp);
      if (chance(error_pct)) begin
        err = err_e'(pick(int'(ERR_TREE_SELF), int'(ERR_WRITTEN)));
        if (nodes == 1 && err inside {ERR_TREE_SELF, ERR_TREE_ROOTS}) err = ERR_TREE_ROOT0;
      end
      queue_job(new_job(pick(0, 11), chance(20) ? pick(0, 40) : pick(0, 1500), nodes, grp, err, 0));
    end
    run_until_done($sformatf("%0d random jobs on 12 tenants", jobs));
    n_tree_pending = '0;
    if (seen_hold_limit == 0) fail("no page met the hold limit");
    if (seen_release == 0) fail("no abort released its rows");
  endtask

  // Array shares of three backlogged tenants at weights 1, 2 and 3
  task automatic phase_fair();
    job_c jobs[3];
    longint start;
    longint stop;
    longint cost[3];
    longint total = 0;
    set_knobs(100, 100, 10, 10, 10, 10, 0);
    weight[8]  = 8'd1;
    weight[9]  = 8'd2;
    weight[10] = 8'd3;
    for (int i = 0; i < 3; i++) begin
      jobs[i] = new_job(8 + i, 2048, 64, 1, ERR_NONE, 0);
      queue_job(jobs[i]);
    end
    while (!(jobs[0].first_page_at >= 0 && jobs[1].first_page_at >= 0 && jobs[2].first_page_at >= 0)) begin
      next_cycle();
    end
    start = cycle;
    foreach (cost[i]) cost[i] = jobs[i].cost_sum;
    while (jobs[0].pages_issued < jobs[0].pages.size() && jobs[1].pages_issued < jobs[1].pages.size() &&
           jobs[2].pages_issued < jobs[2].pages.size()) begin
      next_cycle();
    end
    stop = cycle;
    foreach (cost[i]) begin
      cost[i] = jobs[i].cost_sum - cost[i];
      total += cost[i];
    end
    for (int i = 0; i < 3; i++) begin
      real share = real'(cost[i]) / real'(total);
      real want = real'(i + 1) / 6.0;
      $display("fair: tenant %0d weight %0d, share %0.4f, weight share %0.4f, cycles %0d to %0d",
               8 + i, i + 1, share, want, start, stop);
      if (share < want * 0.95 || share > want * 1.05)
        fail("array share outside 5% of the weight share");
    end
    run_until_done("weighted shares");
    weight[8]  = 8'd1;
    weight[9]  = 8'd1;
    weight[10] = 8'd1;
  endtask

  // Back-to-back short jobs of one tenant must not take more than its share
  task automatic phase_short_jobs();
    job_c long_job;
    job_c first_short = null;
    longint long_base = -1;
    longint short_cost = 0;
    int short_jobs = 0;
    set_knobs(100, 100, 10, 10, 10, 10, 0);
    array_div = 1;
    long_job  = new_job(12, 1200, 64, 1, ERR_NONE, 0);
    queue_job(long_job);
    while (long_job.first_page_at < 0) next_cycle();
    while (long_job.pages_issued < long_job.pages.size() - 8) begin
      if (by_tenant[13] == null && to_dispatch.size() == 0) begin
        job_c job = new_job(13, 48, 16, 4, ERR_NONE, 0);
        if (first_short == null) first_short = job;
        queue_job(job);
        short_jobs++;
      end
      if (long_base < 0 && first_short != null && first_short.first_page_at >= 0) begin
        long_base = long_job.cost_sum;
      end
      next_cycle();
    end
    foreach (all_jobs[i]) if (all_jobs[i].tenant == 13) short_cost += all_jobs[i].cost_sum;
    $display("short jobs: %0d jobs of tenant 13 took %0d cost units, the long job %0d meanwhile",
             short_jobs, short_cost, long_job.cost_sum - long_base);
    if (real'(short_cost) > 1.1 * real'(long_job.cost_sum - long_base)) begin
      fail("short jobs took more than an equal share");
    end
    run_until_done("back-to-back short jobs");
  endtask

  // A newly backlogged tenant starts at the next page boundary
  task automatic phase_jump();
    job_c   a;
    job_c   b;
    job_c   c;
    longint reserved_at;
    set_knobs(100, 100, 10, 10, 10, 10, 0);
    array_div = 1;
    weight[0] = 8'd4;
    a = new_job(0, 4000, 64, 1, ERR_NONE, 0);
    b = new_job(1, 4000, 64, 1, ERR_NONE, 0);
    queue_job(a);
    queue_job(b);
    while (a.pages_issued < 200) next_cycle();
    c = new_job(6, 200, 8, 8, ERR_NONE, 0);
    queue_job(c);
    while (!c.reserved) next_cycle();
    reserved_at = cycle;
    while (c.first_page_at < 0) next_cycle();
    $display("jump: first page %0d cycles after the reservation", c.first_page_at - reserved_at);
    if (c.first_page_at - reserved_at > 400)
      fail("newly backlogged tenant waited past a page boundary");
    run_until_done("newly backlogged tenant");
    weight[0] = 8'd1;
  endtask

  // Jumps between visits. Tenant 13 streams one long job while tenants 12, 14 and 15 send short
  // jobs, each after an idle gap that mostly spans a whole round, so that they jump again and again.
  // Every page costs one credit except a job's last, which holds the job's one node.
  task automatic phase_turns();
    int others[3] = '{12, 14, 15};
    job_c jobs[3];
    longint back_at[3];
    job_c long_job;
    set_knobs(100, 100, 2, 6, 5, 20, 0);
    array_div = 64;
    long_job = new_job(13, 16 * 900, 1, 1, ERR_NONE, 0);
    queue_job(long_job);

    // Let every idle tenant sit out a round before the watch starts
    while (long_job.pages_issued < 16) next_cycle();
    clear_turn();
    foreach (turn_fresh_prev[t]) turn_fresh_prev[t] = u_dut.fresh[t];
    turn_cur_prev = int'(u_dut.u_issue.cur_q);
    turn_cur_jumped = 0;
    turn_armed = 0;
    turn_tenants = 4;
    turn_tenant = 13;
    foreach (back_at[i]) back_at[i] = cycle + pick(0, 100);

    // Send short jobs until the long one nears its end. Tenant 12 sends longer ones, so that it
    // often still has pages when a jump comes between its visit and the next of tenant 13.
    while (long_job.pages_issued < long_job.pages.size() - 16) begin
      foreach (others[i]) begin
        if (jobs[i] != null && jobs[i].dispatched != 0 && by_tenant[others[i]] != jobs[i]) begin
          jobs[i] = null;
          back_at[i] = cycle + pick(40, 160);
        end
        if (jobs[i] == null && cycle >= back_at[i]) begin
          jobs[i] = new_job(others[i], 16 * pick(1, (others[i] < 13) ? 8 : 3), 1, 1, ERR_NONE, 0);
          queue_job(jobs[i]);
        end
      end
      next_cycle();
    end
    turn_tenant = -1;

    $display("turns: %0d visits of tenant 13 checked, at most %0d visits of others between two (bound %0d)",
             turn_checked, turn_most, 2 * (turn_tenants - 1));
    $display("turns: largest count of one other tenant's visits between two, %0d (bound 2)",
             turn_most_one);
    $display("turns: %0d jumps between visits, %0d into a visit, %0d right after another jump",
             jumps_between, jumps_into_visit, jumps_after_jump);
    if (turn_checked == 0) fail("no visit of the long job was checked");
    if (jumps_between == 0) fail("no jump came between two visits");
    run_until_done("jumps between visits beside a long job");
  endtask

  // More tenants than contexts: jobs arrive at random, contexts are spilled and filled, and every
  // finalized context must equal the same job run alone
  task automatic phase_spill(int jobs, int tenants, string name);
    int queued = 0;
    set_knobs(75, 75, 5, 120, 200, 3000, 0);
    while (queued < jobs || to_dispatch.size() != 0 || busy_jobs() != 0) begin
      if (queued < jobs && to_dispatch.size() < 3 && chance(2)) begin
        int nodes;
        int grp;
        err_e err = ERR_NONE;
        bit drain = 0;
        random_shape(nodes, grp);
        case (pick(0, 19))
          0, 1: err = ERR_SPILL_AXI;
          2, 3: err = ERR_FILL_AXI;
          4, 5, 6: err = ERR_WRITTEN;
          7, 8: drain = 1;
          default: ;
        endcase
        queue_job(new_job(pick(0, tenants - 1), pick(100, 1200), nodes, grp, err, drain));
        queued++;
      end
      next_cycle();
    end
    repeat (4) next_cycle();
    $display("%s: %s, %0d jobs finished, %0d errors so far, cycle %0d",
             (errors == 0) ? "PASS" : "FAIL", name, finished, errors, cycle);
  endtask

  task automatic phase_spills();
    longint checked_before = checked_rows;
    report_rules("earlier phases");
    phase_spill(40, 10, "40 jobs arriving at random on 10 tenants");
    fill_err_owed = 1;
    free_away_owed = 1;
    abort_away_owed = 1;
    for (int t = 0; t < NUM_TENANTS; t++) weight[t] = 8'(pick(1, 4));
    phase_spill(30, 16, "30 jobs arriving at random on 16 tenants at weights 1 to 4");
    weight = '{default: 8'd1};
    fill_err_owed = 0;
    free_away_owed = 0;
    abort_away_owed = 0;
    if (victims_checked == 0 || newcomer_victims == 0) fail("no victim of either kind was checked");
    report_rules("spill phases");
    $display("spill: %0d spills (%0d with data), %0d fills, events %0d and %0d, %0d rows checked",
             seen_spills, seen_data_spills, seen_refills, spill_events, fill_events,
             checked_rows - checked_before);
    $display("spill: %0d spill-write errors, %0d fill-read errors, %0d aborts and %0d FREEs of a spilled job",
             seen_spill_err, seen_fill_err, seen_away_abort, seen_away_drain);
    $display("spill: %0d contexts taken over by a new job while their spill ran", seen_handovers);
    $display("spill: par changed after setup for %0d jobs, %0d fills of such jobs, %0d fills before any page",
             seen_par_rewrites, seen_rewritten_fills, seen_empty_fills);
    $display("spill: %0d mask rows written before the fill's first read", seen_early_masks);
    if (seen_rewritten_fills == 0) fail("no job was filled after its par changed");
    if (seen_data_spills == 0 || seen_refills == 0) fail("no context was spilled and filled");
    if (spill_events < seen_spills || fill_events != seen_refills)
      fail("spill or fill events do not match the spills and fills");
    if (seen_spill_err == 0 || seen_fill_err == 0) fail("no spill or fill error was injected");
    if (seen_away_abort == 0) fail("no job failed while spilled");
    if (seen_away_drain == 0) fail("no FREE met a spilled job");
    if (seen_handovers == 0) fail("no context was taken over while its spill ran");
  endtask

  // Six 64-row jobs over 512-token prefixes arrive together on four contexts, as in the top-level
  // case review_spill_six, then the same with random arrival times
  task automatic phase_spill_six();
    set_knobs(90, 90, 200, 300, 200, 300, 0);
    array_div = 1;
    read_lo  = 200;
    read_hi  = 300;
    bresp_lo = 200;
    bresp_hi = 300;
    for (int t = 3; t < 9; t++) queue_job(new_job(t, 512, 16, 4, ERR_NONE, 0));
    run_until_done("six 64-row jobs over 512 tokens at once");
    report_rules("six jobs at once");
    for (int round = 0; round < 4; round++) begin
      int queued = 0;
      while (queued < 6 || to_dispatch.size() != 0 || busy_jobs() != 0) begin
        if (queued < 6 && chance(1)) begin
          queue_job(new_job(3 + queued, pick(256, 640), 16, 4, ERR_NONE, 0));
          queued++;
        end
        next_cycle();
      end
    end
    repeat (4) next_cycle();
    report_rules("six jobs arriving at random");
    $display("%s: six 64-row jobs arriving at random, four rounds, %0d jobs finished, cycle %0d",
             (errors == 0) ? "PASS" : "FAIL", finished, cycle);
  endtask

  // A new job takes over a context being spilled and fails its reservation, so that it leaves the
  // context while the spill still runs, and a second new job waits meanwhile. With one-row victims
  // the first job leaves once the spill has read its rows, and with 64-row victims before that.
  task automatic phase_freed_takeover();
    int nodes[2] = '{1, 16};
    int grps[2] = '{1, 4};
    int bresp_low[2] = '{1500, 300};
    int bresp_high[2] = '{2000, 500};
    for (int i = 0; i < 2; i++) begin
      job_c residents[$];
      job_c taker;
      job_c waiter;
      job_c victim;
      longint since;
      int timed = claims_timed;
      int rows_left;
      bit left_running;
      set_knobs(100, 100, 5, 20, 10, 40, 0);
      bresp_lo = bresp_low[i];
      bresp_hi = bresp_high[i];

      // Long jobs on every context
      for (int t = 0; t < NUM_CONTEXTS; t++) begin
        residents.push_back(new_job(t, 3000, nodes[i], grps[i], ERR_NONE, 0));
        queue_job(residents[t]);
      end
      since = cycle;
      foreach (residents[r]) begin
        while (residents[r].pages_issued < 4 && cycle - since < 100_000) next_cycle();
      end

      // Let a job that fails its reservation take a context over, then send a second job
      taker = new_job(8, 100, 4, 1, ERR_QUOTA, 0);
      queue_job(taker);
      while (!taker.has_ctx && cycle - since < 200_000) next_cycle();
      victim = null;
      foreach (residents[r]) begin
        if (taker.has_ctx && residents[r] == spill_victim[taker.ctx] && residents[r].handed) victim = residents[r];
      end
      if (victim == null) fail("the new job took no context over");
      waiter = new_job(9, 100, 4, 1, ERR_NONE, 0);
      claim_waiter = waiter;
      queue_job(waiter);

      // Note how far the spill had come when the first job left the context
      while (!taker.retired && cycle - since < 300_000) next_cycle();
      if (!taker.retired) fail("the job that took the context over did not retire");
      rows_left = taker.has_ctx ? spill_left[taker.ctx] : 0;
      left_running = victim != null && (victim.spill_bursts_open != 0 ||
                                        victim.spill_beats != spill_beats_of(victim));
      run_until_done($sformatf("a taken-over context left during its spill, %0d-row victims",
                               nodes[i] * grps[i]));
      $display("freed takeover: first job left with %0d rows to read and the spill %s", rows_left,
               left_running ? "running" : "ended");
      if (i == 0 && (rows_left != 0 || !left_running))
        fail("the first job did not leave between the spill's last read and its end");
      if (i == 1 && rows_left == 0) fail("the first job did not leave before the spill's last read");
      if (claims_timed == timed) fail("the waiting job's claim was not timed");
    end
    $display("freed takeover: %0d claims timed, longest wait %0d cycles, bound %0d", claims_timed,
             claim_wait_most, ClaimBound);
  endtask

  // Three tenants send one-page jobs back to back beside a long job. Each first page goes out at
  // its claim only while its tenant's deficit is not below zero, so each short tenant's deficit
  // stays bounded and its share stays at most that of the long job.
  task automatic phase_one_page_jobs();
    int tenants[3] = '{13, 14, 15};
    job_c short_jobs[3];
    longint short_cost[3];
    longint long_base;
    longint since;
    job_c long_job;
    set_knobs(100, 100, 20, 20, 5, 10, 0);
    array_div = 64;
    long_job = new_job(12, 16 * 600, 1, 1, ERR_NONE, 0);
    queue_job(long_job);
    while (long_job.pages_issued < 20) next_cycle();
    long_base = long_job.cost_sum;
    since = cycle;

    // Send the next one-page job of a tenant once its last is done
    while (long_job.pages_issued < long_job.pages.size() - 20) begin
      foreach (tenants[i]) begin
        if (short_jobs[i] == null || (short_jobs[i].dispatched != 0 && by_tenant[tenants[i]] == null)) begin
          short_jobs[i] = new_job(tenants[i], 0, 16, 1, ERR_NONE, 0);
          queue_job(short_jobs[i]);
        end
      end
      next_cycle();
    end

    // Compare the shares over the window
    foreach (tenants[i]) begin
      short_cost[i] = 0;
      foreach (all_jobs[k]) begin
        if (all_jobs[k].tenant == tenants[i] && all_jobs[k].dispatched >= since)
          short_cost[i] += all_jobs[k].cost_sum;
      end
    end
    $display("one-page jobs: tenants 13 to 15 took %0d, %0d and %0d cost units, the long job %0d",
             short_cost[0], short_cost[1], short_cost[2], long_job.cost_sum - long_base);
    foreach (tenants[i]) begin
      if (real'(short_cost[i]) > 1.1 * real'(long_job.cost_sum - long_base))
        fail($sformatf("tenant %0d of one-page jobs took more than an equal share", tenants[i]));
    end
    run_until_done("one-page jobs beside a long job");
  endtask

  // Print the victim and stint counts since the last report, and clear them
  function automatic void report_rules(string name);
    $display("rules: %s, %0d victims spilled ahead checked, %0d for a new tenant, %0d stints met, %0d cut short",
             name, victims_checked, newcomer_victims, stints_met, stints_cut);
    $display("rules: %s, %0d fills in %0d rounds, %0.2f a round", name, round_fills, rounds_seen,
             (rounds_seen == 0) ? 0.0 : real'(round_fills) / real'(rounds_seen));
    $display("rules: %s, %0d pages checked against the deficit of their visit", name,
             visits_checked);
    visits_checked = 0;
    victims_checked = 0;
    newcomer_victims = 0;
    stints_met = 0;
    stints_cut = 0;
    round_fills = 0;
    rounds_seen = 0;
  endfunction

  // Six tenants at random weights on four contexts, with prefixes in proportion to the weights.
  // While all six stream, each one's charged service must stay within two stints, two pages, one
  // visit of its own and one visit at weight 4 of its weight share. The last term is credit kept
  // from the previous phase, which no round clears while nothing is backlogged.
  task automatic phase_stint_shares(int stint_value);
    int w[6];
    longint base[6];
    longint window_start = -1;
    longint window_end = -1;
    longint total = 0;
    job_c jobs[6];
    set_knobs(90, 90, 200, 300, 200, 300, 0);
    array_div = 1;
    read_lo  = 200;
    read_hi  = 300;
    bresp_lo = 200;
    bresp_hi = 300;
    stint = STINT_W'(stint_value);
    for (int i = 0; i < 6; i++) begin
      w[i] = pick(1, 4);
      weight[3+i] = 8'(w[i]);
      jobs[i] = new_job(3 + i, 512 * w[i], 16, 4, ERR_NONE, 0);
      queue_job(jobs[i]);
    end
    while (to_dispatch.size() != 0 || busy_jobs() != 0) begin
      bit all_on = 1;
      bit one_done = 0;
      foreach (jobs[i]) begin
        if (jobs[i].first_page_at < 0) all_on = 0;
        if (jobs[i].pages_issued >= jobs[i].pages.size()) one_done = 1;
      end
      if (all_on && window_start < 0) begin
        window_start = cycle;
        foreach (jobs[i]) base[i] = jobs[i].cost_sum;
      end
      if (one_done && window_start >= 0 && window_end < 0) begin
        window_end = cycle;
        foreach (jobs[i]) begin
          base[i] = jobs[i].cost_sum - base[i];
          total += base[i];
        end
      end
      next_cycle();
    end
    if (window_end < 0) begin
      fail("no window with all six tenants streaming");
    end else begin
      int wsum = 0;
      foreach (w[i]) wsum += w[i];
      foreach (w[i]) begin
        real want = real'(total) * real'(w[i]) / real'(wsum);
        real bound = real'(2 * (stint_value + 256) + (4 + w[i]) * int'(quantum));
        $display("stint %0d: tenant %0d weight %0d, %0d of %0d cost units, weight share %0.0f, bound %0.0f",
                 stint_value, 3 + i, w[i], base[i], total, want, bound);
        if (real'(base[i]) > want + bound || real'(base[i]) < want - bound)
          fail($sformatf("tenant %0d took %0d cost units against %0.0f", 3 + i, base[i], want));
      end
      $display("stint %0d: window of %0d cycles, %0.1f cycles a charged 256", stint_value,
               window_end - window_start, 256.0 * real'(window_end - window_start) / real'(total));
    end
    repeat (4) next_cycle();
    for (int i = 0; i < 6; i++) weight[3+i] = 8'd1;
    if (victims_checked == 0) fail("no context was spilled ahead");
    if (stint_value > 0 && stints_met == 0) fail("no visit after a fill streamed its stint");
    report_rules($sformatf("STINT %0d", stint_value));
    stint = 16'd1536;
    $display("%s: six tenants at random weights, STINT %0d, %0d jobs finished, cycle %0d",
             (errors == 0) ? "PASS" : "FAIL", stint_value, finished, cycle);
  endtask

  task automatic phase_stints();
    phase_stint_shares(1536);
    phase_stint_shares(0);
    phase_stint_shares(pick(256, 4096));
  endtask

  // Reset while a spill is being written or a fill is being read
  task automatic phase_reset_spill(bit during_fill);
    set_knobs(80, 80, 5, 60, 100, 400, 0);
    for (int i = 0; i < 8; i++) queue_job(new_job(i, pick(300, 800), 16, 4, ERR_NONE, 0));
    if (during_fill) begin
      while (!(setup_job != null && setup_job.fills != 0 && reads.size() != 0)) next_cycle();
    end else begin
      while (spill_bursts.size() == 0) next_cycle();
    end
    @(negedge clk_i);
    rst_ni   = 1'b0;
    in_reset = 1;
    clear_model();
    apply_inputs();
    repeat (3) next_cycle();
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 0;
    for (int i = 0; i < 6; i++) queue_job(new_job(i, pick(100, 400), 8, 8, ERR_NONE, 0));
    run_until_done(during_fill ? "reset during a fill, then six jobs" :
                                 "reset during a spill, then six jobs");
  endtask

  // Reset with jobs in every stage, then dispatch in the first cycle after it
  task automatic phase_reset();
    set_knobs(70, 70, 2, 60, 0, 300, 0);
    for (int i = 0; i < 8; i++) begin
      int nodes;
      int grp;
      random_shape(nodes, grp);
      queue_job(new_job(i, pick(0, 800), nodes, grp, ERR_NONE, 0));
    end
    repeat (pick(300, 1500)) next_cycle();
    @(negedge clk_i);
    rst_ni   = 1'b0;
    in_reset = 1;
    clear_model();
    apply_inputs();
    repeat (3) next_cycle();
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 0;
    set_knobs(70, 70, 2, 60, 0, 300, 0);
    for (int i = 0; i < 4; i++) queue_job(new_job(i, pick(0, 100), 4, 2, ERR_NONE, 0));
    run_until_done("reset in mid-traffic, then four jobs");
  endtask

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_sched: seed %0d", seed);
    errors = 0;
    cycle = 0;
    last_progress = 0;
    last_move = 0;
    job_count = 0;
    finished = 0;
    seq_next = 1;
    seen_hold_limit = 0;
    seen_drain_abort = 0;
    seen_release = 0;
    seen_spills = 0;
    seen_fills = 0;
    seen_data_spills = 0;
    seen_refills = 0;
    seen_away_abort = 0;
    seen_handovers = 0;
    seen_away_drain = 0;
    seen_spill_err = 0;
    seen_fill_err = 0;
    fill_err_owed = 0;
    free_away_owed = 0;
    abort_away_owed = 0;
    checked_rows = 0;
    spill_events = 0;
    fill_events = 0;
    seen_par_rewrites = 0;
    seen_rewritten_fills = 0;
    seen_empty_fills = 0;
    seen_early_masks = 0;
    quantum = 16'd256;
    stint = 16'd1536;
    weight = '{default: 8'd1};
    for (int t = 0; t < NUM_TENANTS; t++) save_base[t] = save_base_of(t);
    clear_model();
    set_knobs(100, 100, 4, 4, 30, 30, 0);
    randomize_inputs();
    in_reset = 1;
    apply_inputs();
    running = 1;

    // Assert reset with an edge, as the flops start from random state
    rst_ni  = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (5) next_cycle();
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 0;

    phase_directed();
    phase_shapes();
    phase_errors();
    phase_drain();
    phase_random(60, 35);
    phase_fair();
    phase_short_jobs();
    phase_jump();
    phase_turns();
    phase_reset();
    phase_spills();
    phase_spill_six();
    phase_stints();
    phase_reset_spill(0);
    phase_reset_spill(1);
    phase_freed_takeover();
    phase_one_page_jobs();

    $display("tb_sched: %0d claims met a spill with rows to read, %0d long and %0d short accumulator bursts checked",
             claims_in_spill, bursts_long, bursts_short);
    if (bursts_long == 0 || bursts_short == 0) fail("no spill burst was checked before or after a takeover");
    $display("tb_sched: release bitmap checked over %0d spills", release_spills);
    if (release_spills == 0) fail("no spill ran, so the release bitmap was not checked");
    $display("tb_sched: %0d pages checked against the deficit of their visit", visits_checked_total);
    if (visits_checked_total == 0) fail("no page was checked against the deficit of its visit");
    $display("tb_sched: %0d first pages loaded at the claim, %0d of them before the job's rows, %0d row waits for a spill read",
             seen_primed, seen_primed_early, release_waits);
    if (seen_primed_early == 0) fail("no first page went out before its job's rows, so the array holds were not used");
    $display("tb_sched: %0d completions held for %0d cycles", held_completions, HoldCycles);
    if (held_completions == 0) fail("no completion was held");
    if (errors == 0) begin
      $display("PASS: tb_sched seed %0d, %0d jobs finished", seed, finished);
    end else begin
      $fatal(1, "FAIL: tb_sched seed %0d, %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
