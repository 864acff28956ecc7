// Walk engine unit test

module tb_fork_cow;
  import yr_pkg::*;

  localparam int unsigned Commands = 160;
  localparam int unsigned StartSeqs = 14;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned Singles = 2;
  localparam int unsigned TableLines = MAX_SEQ_PAGES / BT_LINE_ENTRIES;
  localparam int unsigned SinglePageBase = 16'hf000;
  localparam addr_t TableBase = 40'h00_4000_0000;
  localparam int unsigned EmptyWalkLatency = 3;
  localparam int unsigned HoldCycles = 40;

  typedef logic [BT_LINE_BITS-1:0] line_t;

  typedef enum int {
    FAIL_NONE,
    FAIL_READ,
    FAIL_WRITE,
    FAIL_OVERFLOW
  } fail_e;

  typedef struct {
    bit live;
    bit busy;
    tenant_t tenant;
    len_t length;
    int unsigned draft;
    slot_t slot;
    logic [LIST_W-1:0] list_offset;
    page_t pages[$];
    bit cached[TableLines];
  } seq_model_t;

  typedef struct {
    dispatch_t cmd;
    int unsigned blocks;
    int unsigned lines;
    fail_e fail;
    int unsigned err_line;
    status_e status;
    bit reading;
    int unsigned job_end;
    int unsigned wb_clear;
    int unsigned start;
    int unsigned invalidated;
    bit child_upd;
    bit parent_upd;
    bit release_upd;
    bit done_taken;
  } active_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    bit err;
    int unsigned err_from;
  } burst_t;

  typedef struct {
    count_rsp_t rsp;
    int unsigned due;
  } lane_rsp_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned last_progress = 0;
  int unsigned lane_withdrawn = 0;
  bit overflow_returned = 1'b0;
  int unsigned taken_after_overflow = 0;
  int unsigned empty_due = 0;
  seq_t empty_seq;
  bit empty_fork;
  int unsigned empty_walks = 0;

  logic cmd_valid = 1'b0;
  dispatch_t cmd = '0;
  logic cmd_ready;
  logic [NUM_TENANTS-1:0] job_live = '0;
  seq_t [NUM_TENANTS-1:0] job_seq = '0;
  logic upd_valid;
  seq_upd_t upd;
  logic upd_ready = 1'b0;
  logic probe_valid;
  bt_probe_req_t probe;
  logic probe_ready = 1'b0;
  logic probe_rsp_valid = 1'b0;
  bt_probe_rsp_t probe_rsp = '0;
  logic walk_active;
  seq_t walk_seq;
  seq_t wb_query_seq;
  logic wb_pending = 1'b0;
  logic rd_req_valid;
  rd_req_t rd_req;
  logic rd_req_ready = 1'b0;
  logic rd_word_valid = 1'b0;
  rd_word_t rd_word = '0;
  logic rd_word_ready;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_req_ready = 1'b0;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic wr_beat_ready = 1'b0;
  logic wr_rsp_valid = 1'b0;
  wr_rsp_t wr_rsp = '0;
  logic done_valid;
  done_t done;
  logic done_ready = 1'b0;
  logic slot_release_valid;
  slot_t slot_release;

  logic [NUM_COUNT_LANES-1:0] walk_cnt_valid;
  count_req_t [NUM_COUNT_LANES-1:0] walk_cnt_req;
  logic [NUM_COUNT_LANES-1:0] walk_cnt_ready;
  logic [NUM_COUNT_LANES-1:0] walk_rsp_valid;
  count_rsp_t [NUM_COUNT_LANES-1:0] walk_rsp;
  logic [NUM_COUNT_LANES-1:0] walk_rsp_ready;
  logic [Singles-1:0] single_valid = '0;
  count_req_t [Singles-1:0] single_req = '0;
  logic [Singles-1:0] single_ready;
  logic [Singles-1:0] single_rsp_valid;
  count_rsp_t [Singles-1:0] single_rsp;
  logic [Singles-1:0] single_rsp_ready = '0;
  logic [NUM_COUNT_LANES-1:0] lane_valid;
  count_req_t [NUM_COUNT_LANES-1:0] lane_req;
  logic [NUM_COUNT_LANES-1:0] lane_ready = '0;
  logic [NUM_COUNT_LANES-1:0] lane_rsp_valid = '0;
  count_rsp_t [NUM_COUNT_LANES-1:0] lane_rsp = '0;
  logic [NUM_COUNT_LANES-1:0] lane_rsp_ready;

  // Model state
  seq_model_t seqs[NUM_SEQS];
  bit slot_held[MAX_TABLE_SLOTS];
  line_t mem[addr_t];
  int unsigned counts[page_t];
  int unsigned expected[page_t];
  int unsigned wb_until[NUM_SEQS];
  page_t next_page = 16'd1;
  active_t active[$];
  int unsigned issued = 0;
  int unsigned finished = 0;
  int unsigned hold_age = 0;
  int unsigned held_completions = 0;
  int unsigned status_seen[8];
  int unsigned parked_frees = 0;
  bit overflow_owed = 1'b0;
  int unsigned failed_parked_frees = 0;
  int unsigned long_walks = 0;
  int unsigned probe_hits = 0;
  burst_t reads[$];
  int unsigned read_sent = 0;
  burst_t writes[$];
  int unsigned write_beat = 0;
  burst_t write_rsps[$];
  int unsigned write_rsp_due[$];
  bt_probe_req_t probes[$];
  int unsigned probe_due[$];
  int unsigned probes_overlapped = 0;
  lane_rsp_t lane_queue[NUM_COUNT_LANES][$];
  count_req_t single_sent[Singles][$];
  int unsigned single_count[page_t];
  int unsigned single_done = 0;
  int unsigned inflight_counts = 0;
  bit job_model[NUM_TENANTS];
  seq_t job_model_seq[NUM_TENANTS];

  always #5 clk_i = ~clk_i;

  yr_fork_cow u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .table_base_i(TableBase),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .cmd_ready_o(cmd_ready),
      .job_live_i(job_live),
      .job_seq_i(job_seq),
      .upd_valid_o(upd_valid),
      .upd_o(upd),
      .upd_ready_i(upd_ready),
      .probe_valid_o(probe_valid),
      .probe_o(probe),
      .probe_ready_i(probe_ready),
      .probe_rsp_valid_i(probe_rsp_valid),
      .probe_rsp_i(probe_rsp),
      .walk_active_o(walk_active),
      .walk_seq_o(walk_seq),
      .wb_query_seq_o(wb_query_seq),
      .wb_pending_i(wb_pending),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_word_valid_i(rd_word_valid),
      .rd_word_i(rd_word),
      .rd_word_ready_o(rd_word_ready),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o(wr_req),
      .wr_req_ready_i(wr_req_ready),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_o(wr_beat),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i(wr_rsp),
      .cnt_valid_o(walk_cnt_valid),
      .cnt_req_o(walk_cnt_req),
      .cnt_ready_i(walk_cnt_ready),
      .cnt_rsp_valid_i(walk_rsp_valid),
      .cnt_rsp_i(walk_rsp),
      .cnt_rsp_ready_o(walk_rsp_ready),
      .done_valid_o(done_valid),
      .done_o(done),
      .done_ready_i(done_ready),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_o(slot_release)
  );

  yr_count_share #(
      .NUM_SINGLE(Singles)
  ) u_share (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .walk_valid_i(walk_cnt_valid),
      .walk_req_i(walk_cnt_req),
      .walk_ready_o(walk_cnt_ready),
      .walk_rsp_valid_o(walk_rsp_valid),
      .walk_rsp_o(walk_rsp),
      .walk_rsp_ready_i(walk_rsp_ready),
      .single_valid_i(single_valid),
      .single_req_i(single_req),
      .single_ready_o(single_ready),
      .single_rsp_valid_o(single_rsp_valid),
      .single_rsp_o(single_rsp),
      .single_rsp_ready_i(single_rsp_ready),
      .lane_valid_o(lane_valid),
      .lane_req_o(lane_req),
      .lane_ready_i(lane_ready),
      .lane_rsp_valid_i(lane_rsp_valid),
      .lane_rsp_i(lane_rsp),
      .lane_rsp_ready_o(lane_rsp_ready)
  );


  // Handshake checks
  a_no_update_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid && !done_ready) |-> !upd_valid)
  else begin
    $error("fork_cow: table update offered while the completion waits");
    errors++;
  end

  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid && !done_ready) |=> (done_valid && $stable(done)))
  else begin
    $error("fork_cow: completion dropped or changed before it was taken");
    errors++;
  end
  a_upd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (upd_valid && !upd_ready) |=> (upd_valid && $stable(upd)))
  else begin
    $error("fork_cow: table update dropped or changed before it was taken");
    errors++;
  end
  a_probe_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (probe_valid && !probe_ready) |=> (probe_valid && $stable(probe)))
  else begin
    $error("fork_cow: probe dropped or changed before it was taken");
    errors++;
  end
  // The write-back buffer keeps the walked sequence's lines only while walk_active is high, and
  // a walk holds each line's memory copy from its read until the probe answer, so the flag must
  // be high whenever a walk probe is offered or answered.
  a_walk_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (probe_valid && !probe.invalidate) |-> (walk_active && walk_seq == probe.seq))
  else begin
    $error("fork_cow: walk probe while walk_active is low or names another sequence");
    errors++;
  end

  // Count withdrawn lane requests and judge them at the end
  for (genvar l = 0; l < NUM_COUNT_LANES; l++) begin : g_lane_check
    a_lane_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_valid[l] && !lane_ready[l]) |=> (lane_valid[l] && $stable(lane_req[l])))
    else begin
      if (lane_withdrawn < 5) begin
        $display("tb_fork_cow: lane %0d request withdrawn before it was taken at cycle %0d", l, cycle);
      end
      lane_withdrawn++;
    end
  end
  a_rsp_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(lane_rsp_ready & lane_rsp_valid))
  else begin
    $error("fork_cow: unknown lane response ready");
    errors++;
  end

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  function automatic addr_t line_addr(slot_t slot, int unsigned line);
    return TableBase + (addr_t'(slot) << 12) + addr_t'(line) * BEAT_BYTES;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < BT_LINE_BITS / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // Table line of a sequence as its entries say
  function automatic line_t true_line(seq_t s, int unsigned line);
    line_t value;
    value = '0;
    for (int e = 0; e < BT_LINE_ENTRIES; e++) begin
      int unsigned block;
      block = line * BT_LINE_ENTRIES + e;
      if (block < seqs[s].pages.size()) value[e*PAGE_W+:PAGE_W] = seqs[s].pages[block];
    end
    return value;
  endfunction

  // Put a table in memory, with some lines only in the cache and stale in memory
  function automatic void place_table(seq_t s, int unsigned cached_percent);
    for (int line = 0; line < TableLines; line++) begin
      seqs[s].cached[line] = ($urandom_range(99) < cached_percent);
      mem[line_addr(seqs[s].slot, line)] = seqs[s].cached[line] ? random_line() : true_line(s, line);
    end
  endfunction

  function automatic int unsigned free_slot();
    int unsigned start;
    start = $urandom_range(MAX_TABLE_SLOTS - 1);
    for (int i = 0; i < MAX_TABLE_SLOTS; i++) begin
      if (!slot_held[(start + i) % MAX_TABLE_SLOTS]) return (start + i) % MAX_TABLE_SLOTS;
    end
    return MAX_TABLE_SLOTS;
  endfunction

  // A live pick is of an empty sequence only when asked for one
  function automatic int pick_seq(bit live, bit fork_parent, bit empty = 1'b0);
    int unsigned start;
    start = $urandom_range(NUM_SEQS - 1);
    for (int i = 0; i < NUM_SEQS; i++) begin
      int unsigned s;
      s = (start + i) % NUM_SEQS;
      if (seqs[s].busy || (seqs[s].live != live) || (wb_until[s] > cycle)) continue;
      if (fork_parent && (seqs[s].draft != 0)) continue;
      if (live && ((seqs[s].pages.size() == 0) != empty)) continue;
      return s;
    end
    return -1;
  endfunction

  // Make a live sequence with a fresh table
  function automatic void create_seq(seq_t s, int unsigned length, int unsigned draft);
    int unsigned blocks;
    seqs[s].live = 1'b1;
    seqs[s].busy = 1'b0;
    seqs[s].tenant = tenant_t'($urandom_range(NUM_TENANTS - 1));
    seqs[s].length = len_t'(length);
    seqs[s].draft = draft;
    seqs[s].slot = slot_t'(free_slot());
    seqs[s].list_offset = LIST_W'($urandom);
    slot_held[seqs[s].slot] = 1'b1;
    seqs[s].pages.delete();
    blocks = (length + draft + PAGE_TOKENS - 1) / PAGE_TOKENS;
    for (int b = 0; b < blocks; b++) begin
      seqs[s].pages.push_back(next_page);
      counts[next_page] = 1;
      expected[next_page] = 1;
      next_page++;
    end
    place_table(s, 30);
  endfunction

  function automatic int unsigned random_length();
    unique case ($urandom_range(9))
      0: return $urandom_range(32768, 20000);
      1, 2: return $urandom_range(16, 1);
      default: return $urandom_range(2000, 17);
    endcase
  endfunction

  // Choose the next command and its planted failure, and work out its outcome
  function automatic bit next_command(output active_t item);
    int ps;
    int cs;
    int unsigned child_slot;
    bit make_fork;
    int unsigned live;
    item.cmd = '0;
    item.blocks = 0;
    item.lines = 0;
    item.fail = FAIL_NONE;
    item.err_line = 0;
    item.status = ST_OK;
    item.reading = 1'b0;
    item.job_end = 0;
    item.wb_clear = 0;
    item.start = 0;
    item.invalidated = 0;
    item.child_upd = 1'b0;
    item.parent_upd = 1'b0;
    item.release_upd = 1'b0;
    item.done_taken = 1'b0;
    live = 0;
    foreach (seqs[s]) if (seqs[s].live && (seqs[s].pages.size() != 0)) live++;

    // Keep a few sequences alive, as SEQ_NEW and APPEND on other units would
    if ((live == 0) && (active.size() == 0)) begin
      create_seq(seq_t'(pick_seq(1'b0, 1'b0)), random_length(), 0);
    end

    // Give an owed overflow a table of more than two groups to land in
    if (overflow_owed && (taken_after_overflow == 0) && !long_parent_live()) begin
      int fresh;
      fresh = pick_seq(1'b0, 1'b0);
      if ((fresh >= 0) && (free_slot() != MAX_TABLE_SLOTS)) begin
        create_seq(seq_t'(fresh), $urandom_range(2000, 200), 0);
      end
    end
    make_fork = (live < 4) || ($urandom_range(99) < 55);

    // Now and then walk an empty sequence, as SEQ_NEW leaves it
    ps = -1;
    if ($urandom_range(11) == 0) begin
      ps = pick_seq(1'b1, 1'b0, 1'b1);
      if ((ps < 0) && (free_slot() != MAX_TABLE_SLOTS)) begin
        ps = pick_seq(1'b0, 1'b0);
        if (ps >= 0) create_seq(seq_t'(ps), 0, 0);
      end
    end
    if (ps < 0) ps = pick_seq(1'b1, make_fork);

    // Free a sequence instead where every live one holds draft rows and none can be forked
    if ((ps < 0) && make_fork) begin
      make_fork = 1'b0;
      ps = pick_seq(1'b1, 1'b0);
    end
    if (ps < 0) return 1'b0;

    // Mostly free a sequence that holds a page at 255, so that overflows stay occasional
    if (make_fork && ($urandom_range(3) != 0)) begin
      foreach (seqs[ps].pages[b]) begin
        if (counts[seqs[ps].pages[b]] == 255) make_fork = 1'b0;
      end
    end
    item.cmd = '0;
    item.cmd.cmd.tenant = seqs[ps].tenant;
    item.cmd.cmd.index = ring_idx_t'(issued);
    item.cmd.cmd.seq = seq_t'(ps);
    item.cmd.entry.live = 1'b1;
    item.cmd.entry.tenant = seqs[ps].tenant;
    item.cmd.entry.length = seqs[ps].length;
    item.cmd.entry.draft = NODE_CNT_W'(seqs[ps].draft);
    item.cmd.entry.slot = seqs[ps].slot;
    item.cmd.entry.list_offset = seqs[ps].list_offset;
    item.cmd.entry.lock = LOCK_BUSY;
    item.cmd.cmd.length = seqs[ps].length;
    item.blocks = seqs[ps].pages.size();
    item.lines = (item.blocks + BT_LINE_ENTRIES - 1) / BT_LINE_ENTRIES;
    item.start = cycle;
    item.fail = FAIL_NONE;
    // Fail the read from a random line on, so that a FORK has counted the lines before it
    if ((item.blocks != 0) && ($urandom_range(9) == 0)) begin
      item.fail = FAIL_READ;
      item.err_line = $urandom_range(item.lines - 1);
      seqs[ps].cached[item.err_line] = 1'b0;
      mem[line_addr(seqs[ps].slot, item.err_line)] = true_line(ps, item.err_line);
    end
    if (make_fork) begin
      cs = pick_seq(1'b0, 1'b0);
      child_slot = free_slot();
      if ((cs < 0) || (child_slot == MAX_TABLE_SLOTS)) return 1'b0;
      item.cmd.cmd.opcode = OP_FORK;
      item.cmd.cmd.seq2 = seq_t'(cs);
      item.cmd.cmd.slot = slot_t'(child_slot);
      slot_held[child_slot] = 1'b1;
      seqs[cs].busy = 1'b1;
      if ((item.fail == FAIL_NONE) && (item.blocks != 0)) begin
        unique case ($urandom_range(11))
          0: item.fail = FAIL_WRITE;
          1: overflow_owed = 1'b1;
          default: ;
        endcase
        // Set a count to 255 only while no FREE holds back its decrements from the model, and
        // keep an overflow that could not be planted for a later FORK. Until an increment has
        // been taken after an overflow, plant only in tables of more than two groups and leave
        // two groups behind the full page, so that lanes are still offered when it returns.
        if ((item.fail == FAIL_NONE) && overflow_owed && no_decrements_held() &&
            ((item.blocks > 2 * NUM_COUNT_LANES) || (taken_after_overflow != 0))) begin
          page_t full;
          item.fail = FAIL_OVERFLOW;
          full = seqs[ps].pages[$urandom_range((item.blocks > 2 * NUM_COUNT_LANES) ?
                                               item.blocks - 2 * NUM_COUNT_LANES : item.blocks - 1)];
          counts[full] = 255;
          expected[full] = 255;
          overflow_owed = 1'b0;
        end
      end
    end else begin
      item.cmd.cmd.opcode = OP_FREE;
      if (($urandom_range(3) == 0) && !job_model[seqs[ps].tenant]) begin
        item.reading = 1'b1;
        item.cmd.entry.lock = LOCK_READING;
        item.job_end = cycle + $urandom_range(3000, 200);
        job_model[seqs[ps].tenant] = 1'b1;
        job_model_seq[seqs[ps].tenant] = seq_t'(ps);
        parked_frees++;

        // Fail the walk of about a third of the FREEs of READING sequences
        if ((item.fail == FAIL_NONE) && (item.blocks != 0) && ($urandom_range(2) == 0)) begin
          item.fail = FAIL_READ;
          item.err_line = $urandom_range(item.lines - 1);
          seqs[ps].cached[item.err_line] = 1'b0;
          mem[line_addr(seqs[ps].slot, item.err_line)] = true_line(ps, item.err_line);
        end
        if (item.fail == FAIL_READ) failed_parked_frees++;
      end
      wb_until[ps] = cycle + $urandom_range(400, 10);
      item.wb_clear = wb_until[ps];
    end
    // A page already at 255 makes the FORK overflow whatever was planted
    if (make_fork) begin
      foreach (seqs[ps].pages[b]) begin
        if (counts[seqs[ps].pages[b]] == 255) item.fail = FAIL_OVERFLOW;
      end
    end
    unique case (item.fail)
      FAIL_READ, FAIL_WRITE: item.status = ST_AXI_ERROR;
      FAIL_OVERFLOW: item.status = ST_COUNT_OVERFLOW;
      default: item.status = ST_OK;
    endcase
    seqs[ps].busy = 1'b1;
    if (item.lines > 64) long_walks++;
    return 1'b1;
  endfunction

  function automatic bit long_parent_live();
    foreach (seqs[s]) begin
      if (seqs[s].live && !seqs[s].busy && (seqs[s].draft == 0) &&
          (seqs[s].pages.size() > 2 * NUM_COUNT_LANES)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit overflow_walk();
    foreach (active[i]) if (active[i].fail == FAIL_OVERFLOW) return 1'b1;
    return 1'b0;
  endfunction

  // A failed FREE of a READING sequence waits for its job too, but decrements nothing
  function automatic bit no_decrements_held();
    foreach (active[i]) if (active[i].status == ST_OK || active[i].cmd.cmd.opcode != OP_FREE) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit only_parked();
    foreach (active[i]) if (!active[i].reading) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int find_active(seq_t s, bit as_child);
    foreach (active[i]) begin
      if (as_child ? ((active[i].cmd.cmd.opcode == OP_FORK) && (active[i].cmd.cmd.seq2 == s)) :
                     (active[i].cmd.cmd.seq == s)) return i;
    end
    return -1;
  endfunction

  // Check a sequence table update against the command that owns its sequence
  function automatic void check_update(seq_upd_t value);
    int i;
    i = find_active(value.seq, 1'b1);
    if (i >= 0) begin
      active_t item;
      item = active[i];
      if (!item.done_taken) begin
        $error("fork_cow: child seq %0d updated before the FORK's completion was taken", value.seq);
        errors++;
      end
      if (item.status == ST_OK) begin
        if (!value.write_live || !value.entry.live || !value.write_lock ||
            (value.entry.lock != LOCK_IDLE) || !value.write_fields ||
            (value.entry.tenant != item.cmd.entry.tenant) ||
            (value.entry.length != item.cmd.entry.length) || (value.entry.draft != '0) ||
            (value.entry.slot != item.cmd.cmd.slot) ||
            (value.entry.list_offset != item.cmd.entry.list_offset)) begin
          $error("fork_cow: child update of seq %0d differs", value.seq);
          errors++;
        end
      end else if (!value.write_live || value.entry.live || !value.write_lock ||
                   (value.entry.lock != LOCK_IDLE)) begin
        $error("fork_cow: failed FORK leaves child seq %0d live or locked", value.seq);
        errors++;
      end
      active[i].child_upd = 1'b1;
      return;
    end
    i = find_active(value.seq, 1'b0);
    if (i < 0) begin
      $error("fork_cow: update of seq %0d with no command on it", value.seq);
      errors++;
      return;
    end
    if (!active[i].done_taken) begin
      $error("fork_cow: %s of seq %0d updated the table before its completion was taken",
             active[i].cmd.cmd.opcode.name(), value.seq);
      errors++;
    end
    if ((active[i].cmd.cmd.opcode == OP_FREE) && (active[i].status == ST_OK)) begin
      if (!value.write_live || value.entry.live || !value.write_lock ||
          (value.entry.lock != LOCK_IDLE) || value.write_fields) begin
        $error("fork_cow: release update of seq %0d differs", value.seq);
        errors++;
      end
      if (active[i].invalidated != TableLines) begin
        $error("fork_cow: seq %0d released after %0d of %0d lines invalidated", value.seq,
               active[i].invalidated, TableLines);
        errors++;
      end
      if (cycle < active[i].wb_clear) begin
        $error("fork_cow: seq %0d released while its write-backs are pending", value.seq);
        errors++;
      end
      active[i].release_upd = 1'b1;
    end else begin
      lock_e want;
      want = (job_live[active[i].cmd.cmd.tenant] && (job_seq[active[i].cmd.cmd.tenant] == value.seq) &&
              (active[i].cmd.cmd.opcode == OP_FREE)) ? LOCK_READING : LOCK_IDLE;
      if (!value.write_lock || (value.entry.lock != want) || value.write_live || value.write_fields) begin
        $error("fork_cow: parent update of seq %0d differs (lock %0d, expected %0d)", value.seq,
               value.entry.lock, want);
        errors++;
      end
      active[i].parent_upd = 1'b1;
    end

    // Retire the command at its last table update, which a FORK gives after its child's
    if (active[i].release_upd || active[i].parent_upd) begin
      if ((active[i].cmd.cmd.opcode == OP_FORK) && !active[i].child_upd) begin
        $error("fork_cow: FORK of seq %0d unlocked its parent without setting its child", value.seq);
        errors++;
      end
      active.delete(i);
    end
  endfunction

  // Judge a completion and apply the command to the model
  function automatic void check_done(done_t value);
    int i;
    active_t item;
    seq_t ps;
    len_t want_length;
    i = -1;
    foreach (active[k]) if (active[k].cmd.cmd.index == value.index && !active[k].done_taken) i = k;
    if (i < 0) begin
      $error("fork_cow: completion of slot %0d with no command", value.index);
      errors++;
      return;
    end
    item = active[i];
    active[i].done_taken = 1'b1;
    overflow_returned = 1'b0;
    ps = item.cmd.cmd.seq;
    want_length = ((item.cmd.cmd.opcode == OP_FREE) && (item.status == ST_OK)) ? '0 : item.cmd.entry.length;
    if ((value.tenant != item.cmd.cmd.tenant) || (value.opcode != item.cmd.cmd.opcode) ||
        (value.seq != 16'(ps)) || (value.status != item.status) || (value.length != want_length)) begin
      $error("fork_cow: %s of seq %0d completed status %0d length %0d, expected status %0d length %0d",
             item.cmd.cmd.opcode.name(), ps, value.status, value.length, item.status, want_length);
      errors++;
    end
    if (item.reading && (cycle <= item.job_end)) begin
      $error("fork_cow: FREE of READING seq %0d completed before its job retired", ps);
      errors++;
    end
    if (item.child_upd || item.parent_upd || item.release_upd) begin
      $error("fork_cow: %s of seq %0d updated the table before its completion was taken",
             item.cmd.cmd.opcode.name(), ps);
      errors++;
    end

    // Slot releases come with the completion
    if (slot_release_valid !== (item.status != ST_OK ? (item.cmd.cmd.opcode == OP_FORK) :
                                (item.cmd.cmd.opcode == OP_FREE))) begin
      $error("fork_cow: slot release %0b at completion of %s, status %0d", slot_release_valid,
             item.cmd.cmd.opcode.name(), item.status);
      errors++;
    end else if (slot_release_valid &&
                 (slot_release != ((item.cmd.cmd.opcode == OP_FORK) ? item.cmd.cmd.slot :
                                   item.cmd.entry.slot))) begin
      $error("fork_cow: released slot %0d", slot_release);
      errors++;
    end

    status_seen[item.status]++;
    finished++;
    last_progress = cycle;
    seqs[ps].busy = 1'b0;
    if (item.cmd.cmd.opcode == OP_FORK) begin
      seq_t cs;
      cs = item.cmd.cmd.seq2;
      seqs[cs].busy = 1'b0;
      if (item.status == ST_OK) begin
        for (int line = 0; line < item.lines; line++) begin
          line_t got;
          got = mem.exists(line_addr(item.cmd.cmd.slot, line)) ? mem[line_addr(item.cmd.cmd.slot, line)] : 'x;
          if (got !== true_line(ps, line)) begin
            $error("fork_cow: child seq %0d line %0d holds %h, expected %h", cs, line, got,
                   true_line(ps, line));
            errors++;
          end
        end
        seqs[cs] = seqs[ps];
        seqs[cs].slot = item.cmd.cmd.slot;
        seqs[cs].busy = 1'b0;
        foreach (seqs[cs].pages[b]) expected[seqs[cs].pages[b]]++;
        place_table(cs, 20);
      end else begin
        slot_held[item.cmd.cmd.slot] = 1'b0;
      end
    end else if (item.status == ST_OK) begin
      foreach (seqs[ps].pages[b]) expected[seqs[ps].pages[b]]--;
      seqs[ps].live = 1'b0;
      slot_held[seqs[ps].slot] = 1'b0;
    end
  endfunction

  // Compare every page count once nothing is in flight
  function automatic void check_counts();
    foreach (expected[page]) begin
      if (counts[page] != expected[page]) begin
        $error("fork_cow: page %0d count %0d, expected %0d", page, counts[page], expected[page]);
        errors++;
      end
    end
  endfunction

  // Take a lane request as the page allocator would
  function automatic count_rsp_t count_op(count_req_t req);
    count_rsp_t rsp;
    int unsigned value;
    rsp = '0;
    rsp.page = req.page;
    value = counts.exists(req.page) ? counts[req.page] : 0;
    if (req.op == CNT_INC) begin
      if (value == 255) rsp.overflow = 1'b1;
      else value++;
    end else if (req.op == CNT_DEC) begin
      if (value == 0) begin
        $error("fork_cow: page %0d decremented below zero", req.page);
        errors++;
      end else begin
        value--;
      end
      rsp.released = (value == 0);
    end
    counts[req.page] = value;
    rsp.count = count_t'(value);
    return rsp;
  endfunction

  // Drive the memory, cache, allocator, single clients and commands
  initial begin
    active_t pending;
    bit has_pending;
    int unsigned cached_percent;
    has_pending = 1'b0;
    void'($urandom(plusarg_seed()));
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;

      // Check the completion of a FORK, or the first probe of a FREE, of an empty sequence
      if (empty_due != 0) begin
        bit offered;
        offered = empty_fork ? (done_valid && (done.seq == 16'(empty_seq))) :
                               (probe_valid && probe.invalidate && (probe.seq == empty_seq));
        if (offered != (cycle == empty_due)) begin
          $error("fork_cow: %s of empty seq %0d %s its first %s at cycle %0d, expected at %0d",
                 empty_fork ? "FORK" : "FREE", empty_seq, offered ? "offered" : "had not offered",
                 empty_fork ? "completion" : "probe", cycle, empty_due);
          errors++;
        end
        if (offered || (cycle >= empty_due)) empty_due = 0;
      end

      // Commands
      if (cmd_valid && cmd_ready) begin
        active.push_back(pending);
        has_pending = 1'b0;
        issued++;
        if ((pending.blocks == 0) && !pending.reading) begin
          empty_fork = (pending.cmd.cmd.opcode == OP_FORK);
          empty_seq = pending.cmd.cmd.seq;
          empty_due = cycle + EmptyWalkLatency;
          empty_walks++;
        end
      end
      if (upd_valid && upd_ready) check_update(upd);
      if (done_valid && done_ready) check_done(done);

      // Table reads, split into words of up to four beats
      if (rd_req_valid && rd_req_ready) begin
        burst_t burst;
        burst.addr = rd_req.addr;
        burst.beats = rd_req.beats_m1 + 1;
        burst.err = 1'b0;
        burst.err_from = burst.beats;
        foreach (active[k]) begin
          addr_t failed;
          failed = line_addr(active[k].cmd.entry.slot, active[k].err_line);
          if ((active[k].fail == FAIL_READ) && (failed >= rd_req.addr) &&
              (failed < rd_req.addr + addr_t'(burst.beats * BEAT_BYTES))) begin
            burst.err = 1'b1;
            burst.err_from = (failed - rd_req.addr) / BEAT_BYTES;
          end
        end
        reads.push_back(burst);
      end
      if (rd_word_valid && rd_word_ready) begin
        read_sent += rd_word.beats_m1 + 1;
        if (read_sent == reads[0].beats) begin
          void'(reads.pop_front());
          read_sent = 0;
        end
      end
      if (!rd_word_valid || rd_word_ready) begin
        rd_word_valid <= 1'b0;
        if ((reads.size() != 0) && ($urandom_range(3) != 0)) begin
          rd_word_t word;
          int unsigned count;
          count = reads[0].beats - read_sent;
          if (count > 4) count = 4;
          word = '0;
          for (int b = 0; b < count; b++) begin
            addr_t at;
            at = reads[0].addr + addr_t'((read_sent + b) * BEAT_BYTES);
            word.data[b*AXI_DATA_W+:AXI_DATA_W] = mem.exists(at) ? mem[at] : random_line();
          end
          word.beats_m1 = 2'(count - 1);
          word.last = (read_sent + count == reads[0].beats);
          word.err = reads[0].err && (read_sent + count > reads[0].err_from);
          rd_word_valid <= 1'b1;
          rd_word <= word;
        end
      end
      rd_req_ready <= ($urandom_range(3) != 0);

      // Probes answer from the cache model, in order and once each, with several in flight
      probe_rsp_valid <= 1'b0;
      if (probe_valid && probe_ready) begin
        int unsigned due;
        due = cycle + $urandom_range(3, 1);
        if ((probe_due.size() != 0) && (due <= probe_due[$])) due = probe_due[$] + 1;
        if (probes.size() != 0) probes_overlapped++;
        probes.push_back(probe);
        probe_due.push_back(due);
      end
      if ((probes.size() != 0) && (cycle >= probe_due[0])) begin
        int i;
        bt_probe_req_t probe_at;
        bt_probe_rsp_t rsp;
        rsp = '0;
        probe_at = probes.pop_front();
        void'(probe_due.pop_front());
        i = find_active(probe_at.seq, 1'b0);
        if (i < 0) begin
          $error("fork_cow: probe of seq %0d with no command on it", probe_at.seq);
          errors++;
        end else if (probe_at.invalidate) begin
          if (active[i].cmd.cmd.opcode != OP_FREE) begin
            $error("fork_cow: invalidate during FORK of seq %0d", probe_at.seq);
            errors++;
          end
          if (probe_at.line != BT_LINE_IDX_W'(active[i].invalidated)) begin
            $error("fork_cow: invalidate of line %0d, expected %0d", probe_at.line, active[i].invalidated);
            errors++;
          end
          active[i].invalidated++;
        end else if (!walk_active || walk_seq != probe_at.seq) begin
          $error("fork_cow: walk probe of seq %0d answered while walk_active is low or names another sequence",
                 probe_at.seq);
          errors++;
        end else if (seqs[probe_at.seq].cached[probe_at.line]) begin
          rsp.hit = 1'b1;
          rsp.data = true_line(probe_at.seq, probe_at.line);
          probe_hits++;
        end
        probe_rsp_valid <= 1'b1;
        probe_rsp <= rsp;
      end
      probe_ready <= ($urandom_range(3) != 0);

      // Child table writes
      if (wr_req_valid && wr_req_ready) begin
        burst_t burst;
        int i;
        burst.addr = wr_req.addr;
        burst.beats = wr_req.beats_m1 + 1;
        burst.err = 1'b0;
        i = -1;
        foreach (active[k]) if (active[k].cmd.cmd.opcode == OP_FORK) i = k;
        if ((i >= 0) && (active[i].fail == FAIL_WRITE) &&
            (wr_req.addr == line_addr(active[i].cmd.cmd.slot, 0))) burst.err = 1'b1;
        if ((i < 0) || (wr_req.addr < line_addr(active[i].cmd.cmd.slot, 0)) ||
            (wr_req.addr + addr_t'(burst.beats * BEAT_BYTES) > line_addr(active[i].cmd.cmd.slot, active[i].lines))) begin
          $error("fork_cow: child write at 0x%0h of %0d beats outside the child table", wr_req.addr, burst.beats);
          errors++;
        end
        writes.push_back(burst);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        if (writes.size() == 0) begin
          $error("fork_cow: child write beat ahead of its request");
          errors++;
        end else begin
          addr_t at;
          at = writes[0].addr + addr_t'(write_beat * BEAT_BYTES);
          if ((wr_beat.strb !== '1) || (wr_beat.last !== (write_beat + 1 == writes[0].beats))) begin
            $error("fork_cow: child write beat strobes %h last %0b", wr_beat.strb, wr_beat.last);
            errors++;
          end
          mem[at] = wr_beat.data;
          write_beat++;
          if (write_beat == writes[0].beats) begin
            write_rsps.push_back(writes.pop_front());
            write_rsp_due.push_back(cycle + $urandom_range(30, 2));
            write_beat = 0;
          end
        end
      end
      wr_rsp_valid <= 1'b0;
      if ((write_rsps.size() != 0) && (write_rsp_due[0] <= cycle)) begin
        burst_t burst;
        burst = write_rsps.pop_front();
        void'(write_rsp_due.pop_front());
        wr_rsp_valid <= 1'b1;
        wr_rsp.cookie <= '0;
        wr_rsp.err <= burst.err;
      end
      wr_req_ready <= ($urandom_range(3) != 0);
      wr_beat_ready <= ($urandom_range(4) != 0);

      // Allocator lanes take requests in order and answer in order
      for (int l = 0; l < NUM_COUNT_LANES; l++) begin
        if (lane_rsp_valid[l] && (lane_rsp_ready[l] === 1'b1)) begin
          void'(lane_queue[l].pop_front());
          inflight_counts--;
        end
        if (lane_valid[l] && lane_ready[l]) begin
          lane_queue[l].push_back('{count_op(lane_req[l]), cycle + $urandom_range(6, 1)});
          inflight_counts++;
        end
        lane_rsp_valid[l] <= (lane_queue[l].size() != 0) && (lane_queue[l][0].due <= cycle);
        if (lane_queue[l].size() != 0) lane_rsp[l] <= lane_queue[l][0].rsp;
        // Refuse more often during a FORK that will overflow, so that lane requests are still
        // waiting when the overflow returns
        lane_ready[l] <= overflow_walk() ? ($urandom_range(3) == 0) : ($urandom_range(4) != 0);
      end

      // Count increments taken after an overflow has returned to the walk engine
      for (int l = 0; l < NUM_COUNT_LANES; l++) begin
        if (overflow_returned && walk_cnt_valid[l] && walk_cnt_ready[l] &&
            (walk_cnt_req[l].op == CNT_INC)) taken_after_overflow++;
      end
      for (int l = 0; l < NUM_COUNT_LANES; l++) begin
        if (walk_rsp_valid[l] && walk_rsp_ready[l] && walk_rsp[l].overflow) overflow_returned = 1'b1;
      end

      // Single-lane clients count their own pages
      for (int c = 0; c < Singles; c++) begin
        if (single_rsp_valid[c] && single_rsp_ready[c]) begin
          count_req_t sent;
          int unsigned want;
          sent = single_sent[c].pop_front();
          want = (sent.op == CNT_INC) ? single_count[sent.page] + 1 : single_count[sent.page] - 1;
          if ((single_rsp[c].page != sent.page) || (single_rsp[c].count != count_t'(want))) begin
            $error("fork_cow: client %0d response page %0d count %0d, expected page %0d count %0d", c,
                   single_rsp[c].page, single_rsp[c].count, sent.page, want);
            errors++;
          end
          single_count[sent.page] = want;
          single_done++;
        end
        if (single_valid[c] && single_ready[c]) begin
          single_sent[c].push_back(single_req[c]);
        end
        if (!single_valid[c] || single_ready[c]) begin
          single_valid[c] <= 1'b0;
          if ((single_sent[c].size() == 0) && (finished < Commands) && ($urandom_range(5) == 0)) begin
            page_t page;
            page = page_t'(SinglePageBase + c * 16 + $urandom_range(15));
            if (!single_count.exists(page)) single_count[page] = 0;
            single_valid[c] <= 1'b1;
            single_req[c].op <= (single_count[page] >= 200) ? CNT_DEC : CNT_INC;
            single_req[c].page <= page;
          end
        end
        single_rsp_ready[c] <= ($urandom_range(2) != 0);
      end

      // Jobs retire
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (job_model[t]) begin
          int i;
          i = find_active(job_model_seq[t], 1'b0);
          if ((i < 0) || (cycle >= active[i].job_end)) job_model[t] = 1'b0;
        end
        job_live[t] <= job_model[t];
        job_seq[t] <= job_model_seq[t];
      end
      wb_pending <= (wb_until[wb_query_seq] > cycle);

      // Next command, once the last one is quiet or parked
      if (!has_pending && (issued < Commands) && ($urandom_range(3) == 0)) begin
        if ((active.size() == 0) && (inflight_counts == 0) && (writes.size() == 0) &&
            (write_rsps.size() == 0)) begin
          check_counts();
        end
        // A parked FREE has made its count updates, so the counts are settled for the next walk
        if ((active.size() == 0) || (cmd_ready && !cmd_valid && only_parked())) begin
          has_pending = next_command(pending);
        end
      end
      cmd_valid <= has_pending;
      if (has_pending) cmd <= pending.cmd;
      upd_ready <= ($urandom_range(3) != 0);

      // Hold every fourth completion for a while, then answer at random
      if (done_valid && done_ready) begin
        hold_age <= 0;
        done_ready <= ($urandom_range(2) != 0);
      end else if (done_valid && (finished % 4 == 1) && (hold_age < HoldCycles)) begin
        done_ready <= 1'b0;
        hold_age <= hold_age + 1;
        if (hold_age == HoldCycles - 1) held_completions++;
      end else begin
        done_ready <= ($urandom_range(2) != 0);
      end
    end
  end

  // Start with a few live sequences, run, drain and judge
  initial begin
    $display("tb_fork_cow: seed %0d", plusarg_seed());
    for (int s = 0; s < NUM_SEQS; s++) begin
      seqs[s].live = 1'b0;
      seqs[s].busy = 1'b0;
      wb_until[s] = 0;
    end
    foreach (slot_held[i]) slot_held[i] = 1'b0;
    foreach (job_model[t]) begin
      job_model[t] = 1'b0;
      job_model_seq[t] = '0;
    end
    #1;
    void'($urandom(plusarg_seed()));
    for (int i = 0; i < StartSeqs; i++) begin
      create_seq(seq_t'($urandom_range(NUM_SEQS - 1)), (i == 0) ? $urandom_range(32768, 20000) : random_length(),
                 ($urandom_range(3) == 0) ? $urandom_range(9) : 0);
    end
    repeat (4) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int p = 1; p <= 4; p++) begin
      wait (finished >= p * Commands / 4);
      wait (active.size() == 0);
      $display("tb_fork_cow: cycle %0d, %0d commands done, %0d OK, %0d AXI errors, %0d overflows, %0d client counts",
               cycle, finished, status_seen[ST_OK], status_seen[ST_AXI_ERROR],
               status_seen[ST_COUNT_OVERFLOW], single_done);
    end
    wait ((inflight_counts == 0) && (writes.size() == 0) && (write_rsps.size() == 0));
    repeat (20) @(posedge clk_i);
    judge();
  end

  task automatic judge();
    check_counts();
    if (lane_withdrawn != 0) begin
      $display("FAIL tb_fork_cow: %0d lane requests withdrawn before they were taken", lane_withdrawn);
      errors++;
    end
    $display("tb_fork_cow: %0d walks over 64 lines, %0d FREEs of READING sequences (%0d with a failed read), %0d cache hits, %0d probes behind another",
             long_walks, parked_frees, failed_parked_frees, probe_hits, probes_overlapped);
    $display("tb_fork_cow: %0d increments taken after an overflow returned", taken_after_overflow);
    $display("tb_fork_cow: %0d walks of empty sequences timed", empty_walks);
    $display("tb_fork_cow: %0d completions held for %0d cycles", held_completions, HoldCycles);
    if (held_completions == 0) begin
      $display("FAIL tb_fork_cow: no completion was held");
      errors++;
    end
    if (empty_walks == 0) begin
      $display("FAIL tb_fork_cow: no walk of an empty sequence was timed");
      errors++;
    end
    if ((status_seen[ST_OK] < Commands / 2) || (status_seen[ST_AXI_ERROR] == 0) ||
        (status_seen[ST_COUNT_OVERFLOW] == 0) || (long_walks == 0) || (single_done < 100) ||
        (probes_overlapped == 0) || (failed_parked_frees == 0) || (taken_after_overflow == 0)) begin
      $display("FAIL tb_fork_cow: too few completions, failures, long walks, overlapped probes, failed FREEs of READING sequences, client counts or requests taken after an overflow");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_fork_cow");
    end else begin
      $display("FAIL tb_fork_cow: %0d errors", errors);
      $fatal(1, "tb_fork_cow failed");
    end
    $finish;
  endtask

  // Count cycles and watch for a hang
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_fork_cow: watchdog expired");
    end
    if ((cycle - last_progress) > StallLimit) begin
      foreach (active[i]) begin
        $display("tb_fork_cow: waiting on %s of seq %0d, slot %0d, READING %0b, planted %s",
                 active[i].cmd.cmd.opcode.name(), active[i].cmd.cmd.seq, active[i].cmd.cmd.index,
                 active[i].reading, active[i].fail.name());
      end
      $fatal(1, "tb_fork_cow: no command finished for %0d cycles", StallLimit);
    end
  end

endmodule
