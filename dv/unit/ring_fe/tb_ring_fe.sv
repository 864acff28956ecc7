// Ring front end unit test

module tb_ring_fe;
  import yr_pkg::*;

  localparam int unsigned Tenants = 4;
  localparam int unsigned Commands = 400;
  localparam int unsigned Watchdog = 300000;
  localparam int unsigned StallLimit = 3000;
  localparam int unsigned SeqsPerTenant = 8;
  localparam int unsigned SlotsPerTenant = 16;
  localparam int unsigned TableSlots = Tenants * SlotsPerTenant;
  localparam int unsigned SqEntries = 16;
  localparam addr_t SqRegion = 40'h10_0000_0000;
  localparam addr_t WinRegion = 40'h20_0000_0000;
  localparam addr_t WinBytes = 40'h0100_0000;
  localparam addr_t TableBase = 40'h00_8000_0000;
  localparam longint unsigned AddrTop = 64'd1 << AXI_ADDR_W;
  localparam longint unsigned TopWinBase = AddrTop - 64'h10_0000;
  localparam longint unsigned TopWinBytes = 64'd1 << 39;
  localparam int unsigned StepTenant = 2;
  localparam int unsigned StepCycles = 2000;

  typedef enum int {
    V_WAIT,
    V_FAIL,
    V_SEQ_NEW,
    V_DISPATCH
  } verdict_e;

  typedef struct {
    logic live[NUM_SEQS];
    lock_e lock[NUM_SEQS];
    logic fault[NUM_SEQS];
    tenant_t owner[NUM_SEQS];
    len_t length[NUM_SEQS];
    logic [NODE_CNT_W-1:0] draft[NUM_SEQS];
    slot_t slot[NUM_SEQS];
    logic [LIST_W-1:0] list_offset[NUM_SEQS];
    bit slot_held[MAX_TABLE_SLOTS];
    bit has_job[NUM_TENANTS];
  } world_t;

  typedef struct {
    int unsigned unit;
    tenant_t tenant;
    opcode_e opcode;
    seq_t seq;
    seq_t seq2;
    len_t count;
    logic [63:0] path;
    int unsigned due;
    int unsigned stage;
    bit held;
  } job_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned last_progress = 0;

  // Settings
  addr_t [NUM_TENANTS-1:0] sq_base;
  ring_idx_t [NUM_TENANTS-1:0] sq_mask;
  ring_idx_t [NUM_TENANTS-1:0] sq_tail = '0;
  ring_idx_t [NUM_TENANTS-1:0] cq_mask;
  ring_idx_t [NUM_TENANTS-1:0] cq_head = '0;
  ring_idx_t [NUM_TENANTS-1:0] cq_tail = '0;
  addr_t [NUM_TENANTS-1:0] win_base;
  logic [NUM_TENANTS-1:0][AXI_ADDR_W:0] win_size;
  logic [NUM_TENANTS-1:0] ring_enable;

  // Outputs and harness-driven inputs
  ring_idx_t [NUM_TENANTS-1:0] sq_head;
  logic [NUM_TENANTS-1:0][3:0] ring_status;
  fault_count_t fault_count;
  logic retire_valid = 1'b0;
  tenant_t retire_tenant = '0;
  logic desc_req_valid;
  rd_req_t desc_req;
  logic desc_req_ready = 1'b0;
  logic desc_word_valid = 1'b0;
  rd_word_t desc_word = '0;
  logic desc_word_ready;
  logic [NUM_SEQS-1:0] seq_live;
  lock_e [NUM_SEQS-1:0] seq_lock;
  logic [NUM_SEQS-1:0] seq_fault;
  tenant_t [NUM_SEQS-1:0] seq_tenant;
  logic lookup_valid;
  seq_t lookup_seq;
  logic lookup_ready = 1'b0;
  logic lookup_rsp_valid = 1'b0;
  seq_entry_t lookup_rsp = '0;
  logic upd_valid;
  seq_upd_t upd;
  logic [NUM_TENANTS-1:0] has_job;
  logic [NUM_TENANTS-1:0] tree_pending;
  logic kvw_valid;
  dispatch_t kvw;
  logic kvw_ready = 1'b0;
  logic fork_valid;
  dispatch_t fork_cmd;
  logic fork_ready = 1'b0;
  logic tree_valid;
  logic bt_touch_valid;
  bt_touch_t bt_touch;
  bit touch_held = 1'b0;
  bt_touch_t touch_seen;
  int unsigned touches_matched = 0;
  int unsigned trees_untouched = 0;
  dispatch_t tree_cmd;
  logic tree_ready = 1'b0;
  logic done_valid;
  done_t done;
  logic done_ready = 1'b0;
  logic slot_release_valid = 1'b0;
  slot_t slot_release = '0;
  logic engine_enable = 1'b1;
  logic [NUM_TENANTS-1:0] clear_halt = '0;
  logic [NUM_TENANTS-1:0] cpl_error = '0;
  logic busy;

  // Model state
  world_t world;
  world_t world_last;
  desc_t ring_mem[NUM_TENANTS][SqEntries];
  bit ring_bad[NUM_TENANTS][SqEntries];
  ring_idx_t next_index[NUM_TENANTS];
  int unsigned issued[NUM_TENANTS];
  int unsigned acted = 0;
  int unsigned dispatched = 0;
  int unsigned failed = 0;
  int unsigned created = 0;
  int unsigned status_seen[8];
  job_t jobs[$];
  tenant_t retires[$];
  slot_t releases[$];
  bit drained[NUM_SEQS];
  rd_req_t reads[$];
  int unsigned read_due[$];
  bit done_valid_last = 1'b0;
  int in_flight[NUM_TENANTS];
  int max_in_flight[NUM_TENANTS];
  bit done_valid_last_seen = 1'b0;
  int unsigned child_due = 0;
  seq_t child_seq;
  slot_t child_slot;
  tenant_t child_tenant;
  int unsigned lookup_due = 0;
  bit lookup_open = 1'b0;
  seq_t lookup_at;
  bit hold_armed = 1'b0;
  bit hold_hit = 1'b0;
  seq_t hold_seq;

  always #5 clk_i = ~clk_i;

  // Show the table to the front end as it stands after each edge
  task automatic show_table();
    logic [NUM_SEQS-1:0] live;
    lock_e [NUM_SEQS-1:0] lock;
    logic [NUM_SEQS-1:0] faulted;
    tenant_t [NUM_SEQS-1:0] owner;
    logic [NUM_TENANTS-1:0] job;
    for (int s = 0; s < NUM_SEQS; s++) begin
      live[s] = world.live[s];
      lock[s] = world.lock[s];
      faulted[s] = world.fault[s];
      owner[s] = world.owner[s];
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      job[t] = world.has_job[t];
    end
    seq_live <= live;
    seq_lock <= lock;
    seq_fault <= faulted;
    seq_tenant <= owner;
    has_job <= job;
  endtask

  yr_ring_fe u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(engine_enable),
      .table_base_i(TableBase),
      .table_slots_i((SLOT_W + 1)'(TableSlots)),
      .ring_enable_i(ring_enable),
      .sq_base_i(sq_base),
      .sq_mask_i(sq_mask),
      .sq_tail_i(sq_tail),
      .cq_mask_i(cq_mask),
      .cq_head_i(cq_head),
      .win_base_i(win_base),
      .win_size_i(win_size),
      .clear_halt_i(clear_halt),
      .sq_head_o(sq_head),
      .ring_status_o(ring_status),
      .fault_count_o(fault_count),
      .cq_tail_i(cq_tail),
      .cpl_retire_valid_i(retire_valid),
      .cpl_retire_tenant_i(retire_tenant),
      .cpl_error_i(cpl_error),
      .msi_error_i('0),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_o(desc_req),
      .desc_req_ready_i(desc_req_ready),
      .desc_word_valid_i(desc_word_valid),
      .desc_word_i(desc_word),
      .desc_word_ready_o(desc_word_ready),
      .seq_live_i(seq_live),
      .seq_lock_i(seq_lock),
      .seq_fault_i(seq_fault),
      .seq_tenant_i(seq_tenant),
      .lookup_valid_o(lookup_valid),
      .lookup_seq_o(lookup_seq),
      .lookup_ready_i(lookup_ready),
      .lookup_rsp_valid_i(lookup_rsp_valid),
      .lookup_rsp_i(lookup_rsp),
      .upd_valid_o(upd_valid),
      .upd_o(upd),
      .upd_ready_i(1'b1),
      .bt_touch_valid_o(bt_touch_valid),
      .bt_touch_o(bt_touch),
      .has_job_i(has_job),
      .tree_pending_o(tree_pending),
      .kvw_valid_o(kvw_valid),
      .kvw_o(kvw),
      .kvw_ready_i(kvw_ready),
      .fork_valid_o(fork_valid),
      .fork_o(fork_cmd),
      .fork_ready_i(fork_ready),
      .tree_valid_o(tree_valid),
      .tree_o(tree_cmd),
      .tree_ready_i(tree_ready),
      .done_valid_o(done_valid),
      .done_o(done),
      .done_ready_i(done_ready),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_i(slot_release),
      .busy_o(busy)
  );

  // Handshake checks
  a_one_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({kvw_valid, fork_valid, tree_valid}))
  else begin
    $error("ring_fe: more than one unit offered a command");
    errors++;
  end
  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid && !done_ready) |=> (done_valid && $stable(done)))
  else begin
    $error("ring_fe: completion dropped or changed before it was taken");
    errors++;
  end
  a_desc_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (desc_req_valid && !desc_req_ready) |=> (desc_req_valid && $stable(desc_req)))
  else begin
    $error("ring_fe: descriptor read dropped or changed before it was taken");
    errors++;
  end
  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  // Software's own view of its live sequences, used only to aim commands
  bit believed[NUM_TENANTS][SeqsPerTenant];
  int unsigned believed_draft[NUM_TENANTS][SeqsPerTenant];

  function automatic seq_t own_seq(int unsigned t);
    return seq_t'(t * 32 + $urandom_range(SeqsPerTenant - 1));
  endfunction

  function automatic seq_t pick_seq(int unsigned t, bit live);
    int unsigned start;
    start = $urandom_range(SeqsPerTenant - 1);
    for (int i = 0; i < SeqsPerTenant; i++) begin
      int unsigned k;
      k = (start + i) % SeqsPerTenant;
      if (believed[t][k] == live) return seq_t'(t * 32 + k);
    end
    return seq_t'(t * 32 + start);
  endfunction

  function automatic addr_t in_window(int unsigned t, int unsigned align);
    return win_base[t] + (addr_t'($urandom_range(32'h7f_ffff)) & ~addr_t'(align - 1));
  endfunction

  function automatic logic [63:0] table_slot(int unsigned t);
    return 64'(TableBase + addr_t'(t * SlotsPerTenant + $urandom_range(SlotsPerTenant - 1)) * 4096);
  endfunction

  // Write one descriptor, mostly well formed and on the tenant's own sequences
  function automatic void make_desc(int unsigned t, output desc_t d, output bit bad);
    int unsigned pick;
    d = '0;
    bad = 1'b0;
    pick = $urandom_range(99);
    if (believed[t].sum() with (int'(item)) == 0) pick = 0;
    d.seq = 16'(pick_seq(t, 1'b1));
    if ((believed_draft[t][d.seq%32] != 0) && (pick >= 12) && ($urandom_range(9) < 7)) pick = 80;
    if (pick < 12) begin
      d.opcode = OP_SEQ_NEW;
      d.seq = 16'(pick_seq(t, 1'b0));
      d.arg = 16'(t);
      d.addr0 = table_slot(t);
      if ($urandom_range(9) == 0) d.arg = 16'((t + 2) % Tenants);
      believed[t][d.seq%32] = 1'b1;
      believed_draft[t][d.seq%32] = 0;
    end else if (pick < 42) begin
      d.opcode = OP_APPEND;
      d.count = 16'($urandom_range(64, 1));
      d.addr0 = 64'(in_window(t, 256));
      d.addr1 = 64'(in_window(t, 256));
    end else if (pick < 54) begin
      d.opcode = OP_FORK;
      d.arg = 16'(($urandom_range(7) == 0) ? own_seq(t) : pick_seq(t, 1'b0));
      d.addr0 = table_slot(t);
      believed[t][d.arg%32] = 1'b1;
      believed_draft[t][d.arg%32] = 0;
    end else if (pick < 72) begin
      d.opcode = OP_TREE;
      d.count = 16'($urandom_range(8, 1));
      d.grp = 8'($urandom_range(4, 1));
      d.addr0 = 64'(in_window(t, 64));
      d.addr1 = 64'(in_window(t, 256));
      d.addr2 = 64'(in_window(t, 4096));
      d.addr3 = 64'(in_window(t, 4096));
      d.addr4 = 64'(in_window(t, 256));
      believed_draft[t][d.seq%32] = d.count;
    end else if (pick < 92) begin
      d.opcode = OP_ACCEPT;
      d.addr0 = 64'($urandom) & ((64'd1 << believed_draft[t][d.seq%32]) - 1);
      if ($urandom_range(9) == 0) d.addr0 = 64'd1 << believed_draft[t][d.seq%32];
      believed_draft[t][d.seq%32] = 0;
    end else begin
      d.opcode = OP_FREE;
      believed[t][d.seq%32] = 1'b0;
    end
    if ($urandom_range(19) == 0) begin
      d.seq = 16'(own_seq((t + 1) % Tenants));
    end

    // Break one field of a few descriptors
    if ($urandom_range(11) == 0) begin
      bad = 1'b1;
      unique case ($urandom_range(4))
        0: d.opcode = 8'($urandom_range(1) ? 0 : 9);
        1: d.reserved[$urandom_range(127)] = 1'b1;
        2: begin
          if (d.opcode == OP_FREE || d.opcode == OP_ACCEPT) d.addr1 = 64'h100;
          else d.addr0[63] = 1'b1;
        end
        3: d.seq = 16'(NUM_SEQS + d.seq);
        default: begin
          if (d.opcode == OP_APPEND) begin
            d.count = 16'($urandom_range(64, 2));
            d.addr1 = 64'(win_base[t] + WinBytes - 40'h100);
          end
          else if (d.opcode == OP_SEQ_NEW || d.opcode == OP_FORK) d.addr0 = 64'(TableBase + 40'h4_0000);
          else d.grp = 8'h1;
          if (d.opcode == OP_TREE) d.grp = 8'd65;
          if (d.opcode == OP_ACCEPT || d.opcode == OP_FREE) d.count = 16'h1;
        end
      endcase
    end
  endfunction

  // Tell whether an operand range leaves the tenant's window or passes the top of the address space
  function automatic bit range_outside(int unsigned t, logic [63:0] base, longint unsigned bytes);
    longint unsigned low;
    longint unsigned limit;
    longint unsigned finish;
    low = longint'(win_base[t]);
    limit = low + longint'(win_size[t]);
    finish = longint'(base) + bytes;
    return (longint'(base) < low) || (finish > limit) || (finish > AddrTop);
  endfunction

  function automatic bit window_bad(int unsigned t, desc_t d);
    longint unsigned node_bytes;
    longint unsigned row_bytes;
    node_bytes = 256 * longint'(d.count);
    row_bytes = node_bytes * longint'(d.grp);
    unique case (opcode_e'(d.opcode))
      OP_APPEND: begin
        return range_outside(t, d.addr0, node_bytes) || range_outside(t, d.addr1, node_bytes);
      end
      OP_TREE: begin
        return range_outside(t, d.addr0, longint'(d.count)) ||
               range_outside(t, d.addr1, row_bytes) || range_outside(t, d.addr2, node_bytes) ||
               range_outside(t, d.addr3, node_bytes) || range_outside(t, d.addr4, row_bytes);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Decide a descriptor from the specification's checks, in their order
  function automatic verdict_e judge_desc(input world_t w, int unsigned t, desc_t d, bit bad,
                                          output status_e status, output int unsigned unit);
    seq_t seq;
    seq_t child;
    slot_t slot;
    bit own;
    bit child_own;
    status = ST_OK;
    unit = 0;
    seq = d.seq[SEQ_W-1:0];
    child = d.arg[SEQ_W-1:0];
    slot = slot_t'((d.addr0[AXI_ADDR_W-1:0] - TableBase) >> 12);
    own = w.live[seq] && (w.owner[seq] == tenant_t'(t));
    child_own = w.live[child] && (w.owner[child] == tenant_t'(t));
    if (bad || window_bad(t, d)) begin
      status = ST_MALFORMED_COMMAND;
      return V_FAIL;
    end
    if (d.opcode == OP_SEQ_NEW) begin
      if ((d.arg != 16'(t)) || (w.live[seq] && !own)) begin
        status = ST_FOREIGN_SEQUENCE;
        return V_FAIL;
      end
      if (own && (w.lock[seq] != LOCK_IDLE)) return V_WAIT;
      if (own || w.slot_held[slot]) begin
        status = ST_MALFORMED_COMMAND;
        return V_FAIL;
      end
      return V_SEQ_NEW;
    end
    if (!own || ((d.opcode == OP_FORK) && w.live[child] && !child_own)) begin
      status = ST_FOREIGN_SEQUENCE;
      return V_FAIL;
    end
    if (((w.lock[seq] != LOCK_IDLE) && !((d.opcode == OP_FREE) && (w.lock[seq] == LOCK_READING))) ||
        ((d.opcode == OP_FORK) && child_own && (w.lock[child] != LOCK_IDLE)) ||
        ((d.opcode == OP_TREE) && w.has_job[t])) begin
      return V_WAIT;
    end
    status = ST_MALFORMED_COMMAND;
    unique case (d.opcode)
      OP_APPEND: begin
        unit = 0;
        if ((w.draft[seq] != 0) || (w.length[seq] + d.count > MAX_TOKENS)) return V_FAIL;
      end
      OP_FORK: begin
        unit = 1;
        if (child_own || (child == seq) || w.slot_held[slot] || (w.draft[seq] != 0)) return V_FAIL;
      end
      OP_TREE: begin
        unit = 2;
        if ((w.draft[seq] != 0) || (w.length[seq] + d.count > MAX_TOKENS)) return V_FAIL;
      end
      OP_ACCEPT: begin
        unit = 0;
        if ((d.addr0 >> w.draft[seq]) != 0) return V_FAIL;
      end
      default: unit = 1;
    endcase
    if (w.fault[seq] && (d.opcode != OP_FREE)) begin
      status = ST_AXI_ERROR;
      return V_FAIL;
    end
    status = ST_OK;
    return V_DISPATCH;
  endfunction

  // Take the head descriptor of a ring in order
  function automatic bit take_head(tenant_t t, ring_idx_t index, output desc_t d, output bit bad);
    if ((int'(t) >= Tenants) || (index != next_index[t])) begin
      $error("ring_fe: tenant %0d slot %0d acted on, expected slot %0d", t, index,
             (int'(t) < Tenants) ? next_index[t] : 0);
      errors++;
      return 1'b0;
    end
    d = ring_mem[t][index];
    bad = ring_bad[t][index];
    next_index[t] = (next_index[t] + 1'b1) & sq_mask[t];
    acted++;
    last_progress = cycle;
    return 1'b1;
  endfunction

  // Compare a dispatched command with its descriptor and the table
  function automatic void check_dispatch(int unsigned unit, dispatch_t cmd);
    desc_t d;
    bit bad;
    status_e status;
    int unsigned want_unit;
    verdict_e verdict;
    seq_t seq;
    if (!take_head(cmd.cmd.tenant, cmd.cmd.index, d, bad)) return;
    seq = d.seq[SEQ_W-1:0];
    verdict = judge_desc(world, cmd.cmd.tenant, d, bad, status, want_unit);
    if ((verdict != V_DISPATCH) || (want_unit != unit)) begin
      $error("ring_fe: tenant %0d slot %0d opcode %0d dispatched to unit %0d, expected verdict %s status %0d unit %0d",
             cmd.cmd.tenant, cmd.cmd.index, d.opcode, unit, verdict.name(), status, want_unit);
      errors++;
    end
    if ((cmd.cmd.opcode != opcode_e'(d.opcode)) || (cmd.cmd.seq != seq) ||
        (cmd.cmd.seq2 != d.arg[SEQ_W-1:0]) || (cmd.cmd.count != d.count) ||
        (cmd.cmd.grp != d.grp[NODE_CNT_W-1:0]) || (cmd.cmd.path != d.addr0) ||
        (cmd.cmd.addr0 != d.addr0[AXI_ADDR_W-1:0]) || (cmd.cmd.addr1 != d.addr1[AXI_ADDR_W-1:0]) ||
        (cmd.cmd.addr2 != d.addr2[AXI_ADDR_W-1:0]) || (cmd.cmd.addr3 != d.addr3[AXI_ADDR_W-1:0]) ||
        (cmd.cmd.addr4 != d.addr4[AXI_ADDR_W-1:0]) || (cmd.cmd.length != world.length[seq]) ||
        (cmd.entry.length != world.length[seq]) || (cmd.entry.draft != world.draft[seq])) begin
      $error("ring_fe: tenant %0d slot %0d dispatch fields differ from the descriptor", cmd.cmd.tenant,
             cmd.cmd.index);
      errors++;
    end
    if ((d.opcode == OP_FORK) &&
        (cmd.cmd.slot != slot_t'((d.addr0[AXI_ADDR_W-1:0] - TableBase) >> 12))) begin
      $error("ring_fe: FORK table slot %0d", cmd.cmd.slot);
      errors++;
    end
    if (!upd_valid || (upd.seq != seq) || !upd.write_lock ||
        (upd.entry.lock != ((world.lock[seq] == LOCK_READING) ? LOCK_DRAINING : LOCK_BUSY))) begin
      $error("ring_fe: dispatch of seq %0d without its lock update", seq);
      errors++;
    end
    dispatched++;
    jobs.push_back('{unit, cmd.cmd.tenant, opcode_e'(d.opcode), seq, d.arg[SEQ_W-1:0], d.count, d.addr0,
                     cycle + $urandom_range(40, 2), 0,
                     hold_armed && ((seq == hold_seq) ||
                                    ((d.opcode == OP_FORK) && (d.arg[SEQ_W-1:0] == hold_seq)))});
    if (d.opcode == OP_FORK) begin
      child_due = 2;
      child_seq = d.arg[SEQ_W-1:0];
      child_slot = cmd.cmd.slot;
      child_tenant = cmd.cmd.tenant;
      world.slot_held[child_slot] = 1'b1;
    end
    if (d.opcode == OP_TREE) begin
      world.has_job[cmd.cmd.tenant] = 1'b1;
    end
  endfunction

  // Compare a completion made by the front end, decided one cycle earlier
  function automatic void check_done(done_t value);
    desc_t d;
    bit bad;
    status_e status;
    int unsigned unit;
    verdict_e verdict;
    seq_t seq;
    len_t want_length;
    if (!take_head(value.tenant, value.index, d, bad)) return;
    seq = d.seq[SEQ_W-1:0];
    verdict = judge_desc(world_last, value.tenant, d, bad, status, unit);
    if (!(((verdict == V_FAIL) && (value.status == status)) ||
          ((verdict == V_SEQ_NEW) && (value.status == ST_OK)))) begin
      $error("ring_fe: tenant %0d slot %0d opcode %0d seq %0d completed with status %0d, expected verdict %s status %0d (live %0b owner %0d lock %0d)",
             value.tenant, value.index, d.opcode, seq, value.status, verdict.name(), status,
             world_last.live[seq], world_last.owner[seq], world_last.lock[seq]);
      errors++;
    end
    // A seq of 512 or more names no sequence, so it is never live
    want_length = ((d.seq < NUM_SEQS) && (verdict == V_FAIL) && world_last.live[seq] &&
                   (world_last.owner[seq] == value.tenant)) ? world_last.length[seq] : '0;
    if ((value.opcode != opcode_e'(d.opcode)) || (value.seq != d.seq) ||
        (value.length != want_length)) begin
      $error("ring_fe: tenant %0d slot %0d completion opcode %0d seq %0d length %0d, expected opcode %0d seq %0d length %0d (status %0d)",
             value.tenant, value.index, value.opcode, value.seq, value.length, d.opcode, d.seq,
             want_length, status);
      errors++;
    end
    if (verdict == V_FAIL) begin
      failed++;
      status_seen[status]++;
    end else begin
      created++;
      world.slot_held[slot_t'((d.addr0[AXI_ADDR_W-1:0] - TableBase) >> 12)] = 1'b1;
    end
    retires.push_back(value.tenant);
  endfunction

  // Apply a sequence table update as the table would
  function automatic void apply_update(seq_upd_t value);
    if (value.unless_draining && (world.lock[value.seq] == LOCK_DRAINING)) return;
    if (value.write_fields) begin
      world.owner[value.seq] = value.entry.tenant;
      world.length[value.seq] = value.entry.length;
      world.draft[value.seq] = value.entry.draft;
      world.slot[value.seq] = value.entry.slot;
      world.list_offset[value.seq] = value.entry.list_offset;
    end
    if (value.write_lock) world.lock[value.seq] = value.entry.lock;
    if (value.write_live) world.live[value.seq] = value.entry.live;
    if (value.write_fault) world.fault[value.seq] = value.entry.fault;
  endfunction

  // Finish the jobs of the executing units that are due
  function automatic void run_jobs();
    for (int i = 0; i < jobs.size(); i++) begin
      job_t job;
      job = jobs[i];
      if (job.held || (job.due > cycle)) continue;
      unique case (job.opcode)
        OP_APPEND: begin
          world.length[job.seq] += job.count;
          world.lock[job.seq] = LOCK_IDLE;
        end
        OP_ACCEPT: begin
          world.length[job.seq] += len_t'($countones(job.path));
          world.draft[job.seq] = '0;
          world.lock[job.seq] = LOCK_IDLE;
        end
        OP_FORK: begin
          world.length[job.seq2] = world.length[job.seq];
          world.lock[job.seq2] = LOCK_IDLE;
          world.lock[job.seq] = LOCK_IDLE;
        end
        OP_TREE: begin
          if (job.stage == 0) begin
            world.draft[job.seq] = job.count[NODE_CNT_W-1:0];
            if (world.lock[job.seq] == LOCK_BUSY) world.lock[job.seq] = LOCK_READING;
            jobs[i].stage = 1;
            jobs[i].due = cycle + $urandom_range(60, 2);
            continue;
          end
          if (world.lock[job.seq] == LOCK_READING) world.lock[job.seq] = LOCK_IDLE;
          if (world.lock[job.seq] == LOCK_DRAINING) drained[job.seq] = 1'b1;
          world.has_job[job.tenant] = 1'b0;
        end
        default: begin
          if ((world.lock[job.seq] == LOCK_DRAINING) && !drained[job.seq]) continue;
          drained[job.seq] = 1'b0;
          world.live[job.seq] = 1'b0;
          world.lock[job.seq] = LOCK_IDLE;
          world.draft[job.seq] = '0;
          world.length[job.seq] = '0;
          releases.push_back(world.slot[job.seq]);
        end
      endcase
      retires.push_back(job.tenant);
      jobs.delete(i);
      i--;
    end
  endfunction

  // Halts, ring and engine switches and slow reads. A flush (a halt, RING_CTRL.ENABLE or
  // CTRL.ENABLE at 0) must leave the command in decode unconsumed, drop the fetched descriptors
  // so that they are fetched again from SQ_HEAD, and never let a read from before it be used.
  typedef enum int {
    PHASE_CALM,
    PHASE_HALTS,
    PHASE_EPOCH,
    PHASE_SETTLE
  } phase_e;

  localparam int unsigned HaltCommands = 200;
  localparam int unsigned EpochCommands = 60;
  localparam int unsigned QuietCycles = 40;
  localparam int unsigned SettleCycles = 3;
  localparam logic [3:0] HaltFetch = 4'b0011;
  localparam logic [3:0] HaltCpl = 4'b0101;

  phase_e phase = PHASE_CALM;
  string phases_run;
  int unsigned commands_due = Commands;
  bit engine_on = 1'b1;
  int unsigned engine_off_until = 0;
  bit ring_on[NUM_TENANTS];
  int unsigned ring_off_until[NUM_TENANTS];
  bit halted_model[NUM_TENANTS];
  int unsigned halt_until[NUM_TENANTS];
  logic [3:0] status_want[NUM_TENANTS];
  int unsigned status_changed[NUM_TENANTS];
  bit blocked[NUM_TENANTS];
  int unsigned blocked_from[NUM_TENANTS];
  int unsigned flush_count[NUM_TENANTS];
  int unsigned last_change[NUM_TENANTS];
  bit head_check[NUM_TENANTS];
  int unsigned head_check_from[NUM_TENANTS];
  ring_idx_t head_check_index[NUM_TENANTS];
  desc_t read_data[$];
  tenant_t read_tenant[$];
  int unsigned read_seen[$];
  int unsigned read_flush[$];
  bit req_open = 1'b0;
  int unsigned req_seen_at = 0;
  int unsigned req_flush_at = 0;
  bit done_first = 1'b0;
  bit done_first_last = 1'b0;
  bit seq_new_due = 1'b0;
  seq_t seq_new_seq;
  bit work_last = 1'b0;
  int unsigned quiet_for = 0;
  int unsigned faults_want = 0;
  int unsigned faults_seen = 0;
  int unsigned fetch_errors = 0;
  int unsigned cpl_errors = 0;
  int unsigned ring_offs = 0;
  int unsigned engine_offs = 0;
  int unsigned flushed_decodes = 0;
  int unsigned heads_checked = 0;
  int unsigned idle_checks = 0;
  int unsigned idle_rung_checks = 0;
  int epoch_step[NUM_TENANTS];
  int unsigned epoch_until[NUM_TENANTS];
  int unsigned epoch_flush_at[NUM_TENANTS];
  int unsigned epoch_on_at[NUM_TENANTS];
  bit epoch_new_read[NUM_TENANTS];
  int unsigned stale_answers[NUM_TENANTS];
  int unsigned double_flushes = 0;
  int unsigned stale_total = 0;
  int unsigned lookup_taken_at = 0;
  seq_t lookup_taken_seq;

  function automatic bit phase_wanted(string name);
    for (int i = 0; i + name.len() <= phases_run.len(); i++) begin
      if (phases_run.substr(i, i + name.len() - 1) == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Follow whether a ring may fetch and dispatch. A command consumed in cycle blocked_from or
  // later is an error until the ring is free again, and the first read after that must be of
  // SQ_HEAD.
  function automatic void update_block(int unsigned t, int unsigned lag);
    bit now;
    now = !engine_on || !ring_on[t] || halted_model[t];
    if (now == blocked[t]) return;
    flush_count[t]++;
    last_change[t] = cycle;
    if (now) begin
      blocked_from[t] = cycle + lag;
      // Count a flush soon after the lookup of the ring's head command as one that met its decode
      if ((int'(t) < Tenants) && (sq_head[t] != sq_tail[t]) && (cycle <= lookup_taken_at + 8) &&
          (seq_t'(ring_mem[t][next_index[t]].seq) == lookup_taken_seq)) begin
        flushed_decodes++;
      end
    end else begin
      head_check[t] = 1'b1;
      head_check_from[t] = cycle + 2;
      head_check_index[t] = next_index[t];
    end
    blocked[t] = now;
  endfunction

  function automatic void start_halt(int unsigned t, logic [3:0] bits);
    halted_model[t] = 1'b1;
    halt_until[t] = cycle + (($urandom_range(3) == 0) ? $urandom_range(400, 100) :
                                                        $urandom_range(60, 8));
    status_want[t] = bits;
    status_changed[t] = cycle;
    faults_want++;
    update_block(t, 2);
  endfunction

  function automatic bit steady(int unsigned t);
    return !blocked[t] && (cycle >= last_change[t] + SettleCycles);
  endfunction

  function automatic void check_not_blocked(tenant_t t, int unsigned consumed_at, string what);
    if (blocked[t] && (consumed_at >= blocked_from[t])) begin
      $error("ring_fe: tenant %0d %s of slot %0d while its ring is halted or off (since cycle %0d, consumed in %0d)",
             t, what, next_index[t], blocked_from[t], consumed_at);
      errors++;
    end
  endfunction

  // Check that halted and switched-off rings act on nothing, and the status and fault outputs
  task automatic check_flushes();
    done_first = done_valid && !done_first_last;
    done_first_last = done_valid && !done_ready;
    if (kvw_valid && kvw_ready) check_not_blocked(kvw.cmd.tenant, cycle, "dispatch");
    if (fork_valid && fork_ready) check_not_blocked(fork_cmd.cmd.tenant, cycle, "dispatch");
    if (tree_valid && tree_ready) check_not_blocked(tree_cmd.cmd.tenant, cycle, "dispatch");
    if (done_first) check_not_blocked(done.tenant, cycle - 1, "completion");
    if (lookup_valid && lookup_ready) begin
      lookup_taken_at  = cycle;
      lookup_taken_seq = lookup_seq;
    end
    faults_seen += int'(fault_count);
    if (faults_seen > faults_want) begin
      $error("ring_fe: %0d faults counted for %0d failed transfers", faults_seen, faults_want);
      errors++;
      faults_want = faults_seen;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if ((cycle >= status_changed[t] + SettleCycles) && (ring_status[t] !== status_want[t])) begin
        $error("ring_fe: tenant %0d ring status %b, expected %b", t, ring_status[t], status_want[t]);
        errors++;
        status_want[t] = ring_status[t];
      end
    end
  endtask

  // A SEQ_NEW makes its sequence live only with its completion, and a lock comes only with a
  // dispatch
  task automatic check_update();
    if (seq_new_due) begin
      seq_new_due = 1'b0;
      if (!done_first || (done.opcode != OP_SEQ_NEW) || (done.seq != 16'(seq_new_seq)) ||
          (done.status != ST_OK)) begin
        $error("ring_fe: SEQ_NEW made seq %0d live without its completion", seq_new_seq);
        errors++;
      end
    end
    if (upd_valid && upd.write_live && (upd.entry.lock == LOCK_IDLE)) begin
      seq_new_due = 1'b1;
      seq_new_seq = upd.seq;
    end else if (upd_valid && upd.write_lock && !upd.write_live &&
                 !((kvw_valid && kvw_ready) || (fork_valid && fork_ready) ||
                   (tree_valid && tree_ready))) begin
      $error("ring_fe: seq %0d locked with no dispatch", upd.seq);
      errors++;
    end
  endtask

  // The front end is busy while a read or a command it has taken is in flight, and idle once
  // it holds nothing, whatever is still rung on rings that cannot fetch
  task automatic check_busy();
    if (work_last && !busy) begin
      $error("ring_fe: busy low with a descriptor read or a command in flight");
      errors++;
    end
    if (quiet_for >= QuietCycles) begin
      idle_checks++;
      for (int t = 0; t < Tenants; t++) begin
        if (sq_head[t] != sq_tail[t]) begin
          idle_rung_checks++;
          break;
        end
      end
      if (busy) begin
        $error("ring_fe: busy high %0d cycles after the last read and completion, with every ring empty or unable to fetch",
               quiet_for);
        errors++;
        quiet_for = 0;
      end
    end
  endtask

  function automatic void note_work();
    bit settled;
    work_last = desc_req_valid || (reads.size() != 0) || (in_flight.sum() != 0);
    settled = 1'b1;
    for (int t = 0; t < Tenants; t++) begin
      settled &= blocked[t] || (sq_head[t] == sq_tail[t]);
    end
    quiet_for = (work_last || !settled) ? 0 : quiet_for + 1;
  endfunction

  // Note a descriptor read when it is first offered, and check the first read after a flush
  function automatic void note_request(rd_req_t req);
    int unsigned t;
    ring_idx_t index;
    t = int'((req.addr - SqRegion) >> 16) % Tenants;
    index = ring_idx_t'(req.addr[15:6]);
    req_open = 1'b1;
    req_seen_at = cycle;
    req_flush_at = flush_count[t];
    if (head_check[t] && (cycle >= head_check_from[t])) begin
      head_check[t] = 1'b0;
      heads_checked++;
      if (index != head_check_index[t]) begin
        $error("ring_fe: tenant %0d fetched slot %0d first after a flush, expected SQ_HEAD %0d", t,
               index, head_check_index[t]);
        errors++;
      end
    end
  endfunction

  // Take a read with the descriptor that memory holds when it is taken
  function automatic void take_read(rd_req_t req);
    int unsigned t;
    int unsigned index;
    int unsigned latency;
    t = int'((req.addr - SqRegion) >> 16);
    index = int'(req.addr[15:6]);
    if ((t >= Tenants) || (index >= SqEntries) || (req.addr[5:0] != '0) ||
        (req.beats_m1 != 1)) begin
      $error("ring_fe: descriptor read at 0x%0h of %0d beats", req.addr, req.beats_m1 + 1);
      errors++;
    end
    unique case (phase)
      PHASE_EPOCH: latency = $urandom_range(360, 120);
      PHASE_HALTS, PHASE_SETTLE:
      latency = ($urandom_range(9) == 0) ? $urandom_range(120, 40) : $urandom_range(30, 2);
      default: latency = $urandom_range(12, 2);
    endcase
    reads.push_back(req);
    read_due.push_back(cycle + latency);
    read_data.push_back(ring_mem[t%Tenants][index%SqEntries]);
    read_tenant.push_back(tenant_t'(t % Tenants));
    read_seen.push_back(req_seen_at);
    read_flush.push_back(req_flush_at);
    if ((epoch_step[t%Tenants] == 2) && (req_seen_at >= epoch_on_at[t%Tenants] + 2)) begin
      epoch_new_read[t%Tenants] = 1'b1;
    end
    req_open = 1'b0;
  endfunction

  // Answer the oldest read, failing a few that no flush has overtaken
  task automatic answer_read();
    rd_word_t word;
    tenant_t t;
    int unsigned seen;
    int unsigned flushes;
    void'(reads.pop_front());
    void'(read_due.pop_front());
    t = read_tenant.pop_front();
    seen = read_seen.pop_front();
    flushes = read_flush.pop_front();
    word = '0;
    word.data[DESC_BYTES*8-1:0] = read_data.pop_front();
    word.beats_m1 = 2'd1;
    word.last = 1'b1;
    if ((phase == PHASE_HALTS) && steady(t) && (flushes == flush_count[t]) &&
        (seen >= last_change[t] + SettleCycles) && ($urandom_range(99) < 4)) begin
      word.err = 1'b1;
      fetch_errors++;
      start_halt(t, HaltFetch);
    end
    if ((epoch_step[t] == 3) && (seen <= epoch_flush_at[t] + 1)) begin
      stale_answers[t]++;
      stale_total++;
    end
    desc_word_valid <= 1'b1;
    desc_word <= word;
  endtask

  // Fail the completion write of a few retires, which halts the ring
  task automatic fail_completion(tenant_t t);
    if ((phase == PHASE_HALTS) && (int'(t) < Tenants) && steady(t) &&
        ($urandom_range(99) < 3)) begin
      cpl_error[t] <= 1'b1;
      cpl_errors++;
      start_halt(t, HaltCpl);
    end
  endtask

  function automatic bit stale_left(int unsigned t);
    foreach (read_tenant[i]) begin
      if ((read_tenant[i] == tenant_t'(t)) && (read_seen[i] <= epoch_flush_at[t] + 1)) return 1'b1;
    end
    return req_open && (req_seen_at <= epoch_flush_at[t] + 1) &&
           (((desc_req.addr - SqRegion) >> 16) == addr_t'(t));
  endfunction

  function automatic bit current_read(int unsigned t);
    foreach (read_tenant[i]) begin
      if ((read_tenant[i] == tenant_t'(t)) && (read_seen[i] >= last_change[t] + SettleCycles)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void set_ring(int unsigned t, bit on);
    ring_on[t] = on;
    ring_enable[t] <= on;
    update_block(t, 1);
  endfunction

  // Switch rings and the engine, clear halts, and flush rings twice over their slow reads
  task automatic disturb();
    bit engine_free;
    clear_halt <= '0;
    engine_free = 1'b1;
    for (int t = 0; t < Tenants; t++) begin
      bit free;
      free = (cycle >= last_change[t] + SettleCycles);
      engine_free &= free;
      if (!free) continue;
      if (halted_model[t] && ((cycle >= halt_until[t]) || (phase == PHASE_SETTLE))) begin
        clear_halt[t] <= 1'b1;
        halted_model[t] = 1'b0;
        status_want[t] = '0;
        status_changed[t] = cycle;
        update_block(t, 0);
      end else if (phase == PHASE_EPOCH) begin
        unique case (epoch_step[t])
          0: begin
            if (ring_on[t] && (cycle >= epoch_until[t]) && current_read(t)) begin
              set_ring(t, 1'b0);
              epoch_flush_at[t] = cycle;
              epoch_until[t] = cycle + $urandom_range(6, 2);
              epoch_step[t] = 1;
            end
          end
          1: begin
            if (cycle >= epoch_until[t]) begin
              set_ring(t, 1'b1);
              epoch_on_at[t] = cycle;
              epoch_new_read[t] = 1'b0;
              epoch_until[t] = cycle + 300;
              epoch_step[t] = 2;
            end
          end
          2: begin
            if (epoch_new_read[t]) begin
              set_ring(t, 1'b0);
              stale_answers[t] = 0;
              epoch_until[t] = 0;
              epoch_step[t] = 3;
            end else if (cycle >= epoch_until[t]) begin
              epoch_until[t] = cycle + 50;
              epoch_step[t] = 0;
            end
          end
          default: begin
            if (stale_left(t)) begin
              epoch_until[t] = 0;
            end else if (epoch_until[t] == 0) begin
              epoch_until[t] = cycle + $urandom_range(20, 2);
            end else if (cycle >= epoch_until[t]) begin
              set_ring(t, 1'b1);
              if (stale_answers[t] != 0) double_flushes++;
              epoch_until[t] = cycle + $urandom_range(900, 400);
              epoch_step[t] = 0;
            end
          end
        endcase
      end else if (!ring_on[t] && ((cycle >= ring_off_until[t]) || (phase != PHASE_HALTS))) begin
        set_ring(t, 1'b1);
      end else if (ring_on[t] && (phase == PHASE_HALTS) && ($urandom_range(399) == 0)) begin
        ring_off_until[t] = cycle + (($urandom_range(3) == 0) ? $urandom_range(500, 300) :
                                     $urandom_range(50, 1));
        ring_offs++;
        set_ring(t, 1'b0);
      end
    end
    if (!engine_free) return;
    if (!engine_on && ((cycle >= engine_off_until) || (phase != PHASE_HALTS))) begin
      engine_on = 1'b1;
      engine_enable <= 1'b1;
      for (int t = 0; t < Tenants; t++) update_block(t, 1);
    end else if (engine_on && (phase == PHASE_HALTS) && ($urandom_range(1499) == 0)) begin
      engine_on = 1'b0;
      engine_enable <= 1'b0;
      engine_off_until = cycle + $urandom_range(900, 20);
      engine_offs++;
      for (int t = 0; t < Tenants; t++) update_block(t, 1);
    end
  endtask

  function automatic bit all_free();
    for (int t = 0; t < Tenants; t++) begin
      if (blocked[t] || (epoch_step[t] != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run one disturbed phase, then free every ring
  task automatic run_disturbed(phase_e which, int unsigned per_tenant);
    phase = which;
    commands_due += per_tenant;
    $display("tb_ring_fe: cycle %0d, phase %s starts", cycle, which.name());
    wait (acted >= commands_due * Tenants);
    phase = PHASE_SETTLE;
    while (!all_free()) @(posedge clk_i);
    $display("tb_ring_fe: cycle %0d, phase %s done, %0d commands, %0d descriptor and %0d completion write failures, %0d ring and %0d engine switch-offs, %0d double flushes",
             cycle, which.name(), acted, fetch_errors, cpl_errors, ring_offs, engine_offs,
             double_flushes);
  endtask

  task automatic run_flush_phases();
    if (phase_wanted("halts")) run_disturbed(PHASE_HALTS, HaltCommands);
    if (phase_wanted("epoch")) run_disturbed(PHASE_EPOCH, EpochCommands);
  endtask

  task automatic judge_flushes();
    repeat (QuietCycles + 4) @(posedge clk_i);
    $display("tb_ring_fe: %0d decodes met a flush of their ring, %0d first reads after a flush checked, %0d idle checks (%0d with commands rung), %0d stale reads answered in %0d double flushes",
             flushed_decodes, heads_checked, idle_checks, idle_rung_checks, stale_total,
             double_flushes);
    if (busy || (quiet_for < QuietCycles)) begin
      $display("FAIL tb_ring_fe: busy %0b after the drain, quiet for %0d cycles", busy, quiet_for);
      errors++;
    end
    if (faults_seen != faults_want) begin
      $display("FAIL tb_ring_fe: %0d faults counted for %0d failed transfers", faults_seen,
               faults_want);
      errors++;
    end
    if (phase_wanted("halts") && ((fetch_errors < 5) || (cpl_errors < 5) || (ring_offs < 5) ||
                                  (engine_offs < 2) || (flushed_decodes < 10) ||
                                  (heads_checked < 10) || (idle_rung_checks == 0))) begin
      $display("FAIL tb_ring_fe: too few halts, switch-offs, flushed decodes or idle checks");
      errors++;
    end
    if (phase_wanted("epoch") && (double_flushes < 5)) begin
      $display("FAIL tb_ring_fe: too few double flushes over reads in flight");
      errors++;
    end
  endtask

  // Check actions against the model, then update the model and drive the next cycle
  initial begin
    void'($urandom(plusarg_seed()));
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;

      check_hint();
      check_flushes();
      check_update();
      check_busy();

      // Match every TREE with a prefix to a touch of line 0 of its table, seen at or before its
      // dispatch, and an empty one to no touch
      if (bt_touch_valid) begin
        touch_held = 1'b1;
        touch_seen = bt_touch;
      end
      if (tree_valid && tree_ready) begin
        if (tree_cmd.entry.length == '0) begin
          trees_untouched++;
          if (touch_held && touch_seen.seq == tree_cmd.cmd.seq) begin
            $error("ring_fe: TREE of seq %0d with an empty prefix touched its table", tree_cmd.cmd.seq);
            errors++;
          end
        end else if (!touch_held || touch_seen.seq != tree_cmd.cmd.seq ||
                     touch_seen.slot != tree_cmd.entry.slot || touch_seen.line != '0) begin
          $error("ring_fe: TREE of seq %0d slot %0d dispatched without a touch of its line 0 (held %0b, seq %0d, slot %0d, line %0d)",
                 tree_cmd.cmd.seq, tree_cmd.entry.slot, touch_held, touch_seen.seq,
                 touch_seen.slot, touch_seen.line);
          errors++;
        end else begin
          touches_matched++;
        end
        touch_held = 1'b0;
      end
      if (kvw_valid && kvw_ready) check_dispatch(0, kvw);
      if (fork_valid && fork_ready) check_dispatch(1, fork_cmd);
      if (tree_valid && tree_ready) check_dispatch(2, tree_cmd);
      if (done_valid && !done_valid_last) check_done(done);
      world_last = world;
      done_valid_last = done_valid && !done_ready;

      // Count commands that left the front end and have not retired, against the room that
      // each completion ring had. Rings 0 and 1 have room for one and three commands, so that
      // the front end must hold them back.
      if (kvw_valid && kvw_ready) in_flight[kvw.cmd.tenant]++;
      if (fork_valid && fork_ready) in_flight[fork_cmd.cmd.tenant]++;
      if (tree_valid && tree_ready) in_flight[tree_cmd.cmd.tenant]++;
      if (done_valid && !done_valid_last_seen) in_flight[done.tenant]++;
      done_valid_last_seen = done_valid && !done_ready;
      if (retire_valid) in_flight[retire_tenant]--;
      for (int t = 0; t < Tenants; t++) begin
        if (in_flight[t] > int'(cq_mask[t])) begin
          $error("ring_fe: tenant %0d has %0d commands in flight, its completion ring room is %0d",
                 t, in_flight[t], cq_mask[t]);
          errors++;
        end
        if (in_flight[t] > max_in_flight[t]) max_in_flight[t] = in_flight[t];
      end

      // Table updates of the front end
      if ((child_due == 1) && !upd_valid) begin
        $error("ring_fe: no child update after FORK");
        errors++;
      end
      if (upd_valid) begin
        if ((child_due == 1) && ((upd.seq != child_seq) || !upd.write_live || !upd.entry.live ||
                                 (upd.entry.lock != LOCK_BUSY) || (upd.entry.slot != child_slot) ||
                                 (upd.entry.tenant != child_tenant))) begin
          $error("ring_fe: FORK child update of seq %0d differs", upd.seq);
          errors++;
        end
        apply_update(upd);
      end
      if (child_due != 0) child_due--;
      if (slot_release_valid) world.slot_held[slot_release] = 1'b0;
      run_jobs();
      show_table();

      // Lookups answer from the table as it is when they answer
      lookup_rsp_valid <= 1'b0;
      if (lookup_valid && lookup_ready) begin
        lookup_open = 1'b1;
        lookup_at = lookup_seq;
        lookup_due = cycle + $urandom_range(4, 1);
      end
      if (lookup_open && (cycle >= lookup_due)) begin
        seq_entry_t entry;
        entry.live = world.live[lookup_at];
        entry.lock = world.lock[lookup_at];
        entry.fault = world.fault[lookup_at];
        entry.tenant = world.owner[lookup_at];
        entry.length = world.length[lookup_at];
        entry.draft = world.draft[lookup_at];
        entry.slot = world.slot[lookup_at];
        entry.list_offset = world.list_offset[lookup_at];
        lookup_rsp_valid <= 1'b1;
        lookup_rsp <= entry;
        lookup_open = 1'b0;
        // Release a held command once the lookup it waits for has answered
        if (hold_armed && (lookup_at == hold_seq) && (world.lock[hold_seq] == LOCK_BUSY)) begin
          release_hold();
          hold_hit = 1'b1;
        end
      end
      lookup_ready <= ($urandom_range(3) != 0);

      // Descriptor reads answer in order
      if (desc_req_valid && !req_open) note_request(desc_req);
      if (desc_req_valid && desc_req_ready) take_read(desc_req);
      desc_word_valid <= 1'b0;
      if ((reads.size() != 0) && (read_due[0] <= cycle)) answer_read();
      desc_req_ready <= ($urandom_range(3) != 0);

      // Completions, retires and slot releases
      retire_valid <= 1'b0;
      cpl_error <= '0;
      if (retires.size() != 0) begin
        tenant_t t;
        t = retires.pop_front();
        retire_valid  <= 1'b1;
        retire_tenant <= t;
        fail_completion(t);
      end
      slot_release_valid <= 1'b0;
      if (releases.size() != 0) begin
        slot_release_valid <= 1'b1;
        slot_release <= releases.pop_front();
      end
      done_ready <= ($urandom_range(2) != 0);
      kvw_ready <= ($urandom_range(3) != 0);
      fork_ready <= ($urandom_range(3) != 0);
      tree_ready <= ($urandom_range(3) != 0);

      // Software fills its rings
      for (int t = 0; t < Tenants; t++) begin
        ring_idx_t after;
        after = (sq_tail[t] + 1'b1) & sq_mask[t];
        if ((issued[t] < commands_due) && (after != sq_head[t]) && ($urandom_range(3) == 0)) begin
          make_desc(t, ring_mem[t][sq_tail[t]], ring_bad[t][sq_tail[t]]);
          issued[t]++;
          sq_tail[t] <= after;
        end
      end

      disturb();
      note_work();
    end
  end

  // Set up the rings, run, drain and judge
  initial begin
    $display("tb_ring_fe: seed %0d", plusarg_seed());
    for (int s = 0; s < NUM_SEQS; s++) begin
      world.live[s] = 1'b0;
      world.lock[s] = LOCK_IDLE;
      world.fault[s] = 1'b0;
      world.owner[s] = '0;
      world.length[s] = '0;
      world.draft[s] = '0;
      world.slot[s] = '0;
      world.list_offset[s] = '0;
      drained[s] = 1'b0;
    end
    foreach (world.slot_held[s]) world.slot_held[s] = 1'b0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      world.has_job[t] = 1'b0;
      sq_base[t] = SqRegion + addr_t'(t) * 40'h1_0000;
      sq_mask[t] = (t < Tenants) ? ring_idx_t'(SqEntries - 1) : '0;
      cq_mask[t] = (t == 0) ? ring_idx_t'(1) : (t == 1) ? ring_idx_t'(3) : ring_idx_t'(63);
      in_flight[t] = 0;
      max_in_flight[t] = 0;
      win_base[t] = WinRegion + addr_t'(t) * 40'h1000_0000;
      win_size[t] = (AXI_ADDR_W + 1)'(WinBytes);
      ring_enable[t] = (t < Tenants);
      next_index[t] = '0;
      issued[t] = 0;
      ring_on[t] = (t < Tenants);
      blocked[t] = (t >= Tenants);
      ring_off_until[t] = 0;
      halted_model[t] = 1'b0;
      halt_until[t] = 0;
      status_want[t] = '0;
      status_changed[t] = 0;
      flush_count[t] = 0;
      last_change[t] = 0;
      head_check[t] = 1'b0;
      epoch_step[t] = 0;
      epoch_until[t] = 0;
      epoch_new_read[t] = 1'b0;
      stale_answers[t] = 0;
    end
    if (!$value$plusargs("phases=%s", phases_run)) phases_run = "halts,epoch";
    world_last = world;
    show_table();
    repeat (4) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int p = 1; p <= 4; p++) begin
      wait (acted >= p * Commands * Tenants / 4);
      $display("tb_ring_fe: cycle %0d, %0d commands, %0d dispatched, %0d created, %0d failed", cycle,
               acted, dispatched, created, failed);
      if (p == 4) run_flush_phases();
    end
    wait_idle();
    step_window_top();
    step_stale_length();
    judge();
  end

  // Directed steps, run on idle rings after the random commands

  // Let the held command finish at the next edge
  function automatic void release_hold();
    foreach (jobs[i]) begin
      if (jobs[i].held) begin
        jobs[i].held = 1'b0;
        jobs[i].due  = cycle + 1;
      end
    end
    hold_armed = 1'b0;
  endfunction

  task automatic wait_idle();
    wait ((jobs.size() == 0) && (retires.size() == 0) && (releases.size() == 0));
    repeat (20) @(posedge clk_i);
  endtask

  // Write descriptors behind the tail of an idle ring, ring its doorbell once and wait for them
  task automatic ring_doorbell(int unsigned t, desc_t list[$]);
    ring_idx_t tail;
    int unsigned target;
    tail = sq_tail[t];
    target = acted + list.size();
    foreach (list[i]) begin
      ring_mem[t][(tail+ring_idx_t'(i))&sq_mask[t]] = list[i];
      ring_bad[t][(tail+ring_idx_t'(i))&sq_mask[t]] = 1'b0;
    end
    @(posedge clk_i);
    sq_tail[t] <= (tail + ring_idx_t'(list.size())) & sq_mask[t];
    for (int i = 0; (i < StepCycles) && (acted < target); i++) @(posedge clk_i);
    if (acted < target) begin
      $display("FAIL tb_ring_fe: tenant %0d acted on %0d of %0d step commands", t,
               list.size() - (target - acted), list.size());
      errors++;
    end
  endtask

  // Choose a table slot that no sequence holds, skipping the first few such slots
  function automatic logic [63:0] free_slot(int unsigned skip);
    for (int s = 0; s < TableSlots; s++) begin
      if (!world.slot_held[s]) begin
        if (skip == 0) return 64'(TableBase + addr_t'(s) * 4096);
        skip--;
      end
    end
    $fatal(1, "tb_ring_fe: no free table slot for a step");
    return '0;
  endfunction

  function automatic desc_t seq_new_desc(seq_t seq, int unsigned t, logic [63:0] slot);
    desc_t d;
    d = '0;
    d.opcode = OP_SEQ_NEW;
    d.seq = 16'(seq);
    d.arg = 16'(t);
    d.addr0 = slot;
    return d;
  endfunction

  function automatic desc_t append_desc(seq_t seq, int unsigned tokens, logic [63:0] k,
                                        logic [63:0] v);
    desc_t d;
    d = '0;
    d.opcode = OP_APPEND;
    d.seq = 16'(seq);
    d.count = 16'(tokens);
    d.addr0 = k;
    d.addr1 = v;
    return d;
  endfunction

  function automatic desc_t tree_desc(seq_t seq, int unsigned nodes, int unsigned heads,
                                      logic [63:0] par, logic [63:0] q, logic [63:0] kn,
                                      logic [63:0] vn, logic [63:0] out);
    desc_t d;
    d = '0;
    d.opcode = OP_TREE;
    d.seq = 16'(seq);
    d.count = 16'(nodes);
    d.grp = 8'(heads);
    d.addr0 = par;
    d.addr1 = q;
    d.addr2 = kn;
    d.addr3 = vn;
    d.addr4 = out;
    return d;
  endfunction

  function automatic desc_t fork_desc(seq_t parent, seq_t child, logic [63:0] slot);
    desc_t d;
    d = '0;
    d.opcode = OP_FORK;
    d.seq = 16'(parent);
    d.arg = 16'(child);
    d.addr0 = slot;
    return d;
  endfunction

  // Accept no draft row, which also clears the draft of a TREE that ran
  function automatic desc_t accept_desc(seq_t seq);
    desc_t d;
    d = '0;
    d.opcode = OP_ACCEPT;
    d.seq = 16'(seq);
    return d;
  endfunction

  function automatic desc_t free_desc(seq_t seq);
    desc_t d;
    d = '0;
    d.opcode = OP_FREE;
    d.seq = 16'(seq);
    return d;
  endfunction

  // A window that runs past 2^40 takes ranges that end at 2^40 and refuses every operand range
  // that passes it. Each TREE is followed by an ACCEPT, so that a TREE that ran by mistake leaves
  // no draft to fail the next one.
  task automatic step_window_top();
    localparam longint unsigned Base = TopWinBase;
    localparam longint unsigned Top = AddrTop;
    seq_t seq;
    desc_t list[$];
    int unsigned errors_before;
    errors_before = errors;
    seq = seq_t'(StepTenant * 32 + 16);
    $display("tb_ring_fe: step window_top, tenant %0d window 0x%0h of 0x%0h bytes", StepTenant,
             TopWinBase, TopWinBytes);
    @(posedge clk_i);
    win_base[StepTenant] = addr_t'(TopWinBase);
    win_size[StepTenant] = (AXI_ADDR_W + 1)'(TopWinBytes);
    list = '{
        seq_new_desc(seq, StepTenant, free_slot(0)),
        append_desc(seq, 2, Top - 256, Base),
        append_desc(seq, 2, Base, Top - 256),
        append_desc(seq, 2, Top - 512, Top - 1024),
        tree_desc(seq, 2, 1, Base, Base + 'h1000, Base + 'h2000, Base + 'h3000, Top - 256),
        accept_desc(seq),
        tree_desc(seq, 2, 1, Base, Top - 256, Base + 'h2000, Base + 'h3000, Base + 'h1000),
        accept_desc(seq),
        tree_desc(seq, 17, 1, Base, Base + 'h8000, Top - 'h1000, Base + 'h3000, Base + 'h1000),
        accept_desc(seq),
        tree_desc(seq, 17, 1, Base, Base + 'h8000, Base + 'h2000, Top - 'h1000, Base + 'h1000),
        accept_desc(seq),
        tree_desc(seq, 2, 1, Top - 64, Top - 1024, Top - 'h2000, Top - 'h1000, Top - 512),
        accept_desc(seq),
        free_desc(seq)
    };
    ring_doorbell(StepTenant, list);
    wait_idle();
    @(posedge clk_i);
    win_base[StepTenant] = WinRegion + addr_t'(StepTenant) * 40'h1000_0000;
    win_size[StepTenant] = (AXI_ADDR_W + 1)'(WinBytes);
    $display("tb_ring_fe: step window_top %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // Hold the command that locks a sequence until the next command's lookup of that sequence has
  // answered, and let it finish in the cycle before that command's verdict
  task automatic ring_held(int unsigned t, seq_t seq, desc_t list[$]);
    hold_seq = seq;
    hold_hit = 1'b0;
    hold_armed = 1'b1;
    ring_doorbell(t, list);
    if (!hold_hit) begin
      $display("FAIL tb_ring_fe: seq %0d was not looked up while its held command ran", seq);
      errors++;
      release_hold();
    end
    wait_idle();
  endtask

  // A command that fails at decode reports the length its sequence has at the verdict, also when
  // the sequence changed after the lookup
  task automatic step_stale_length();
    int unsigned lengths[3] = '{9, 12, 20};
    int unsigned foreign_tenant;
    seq_t parent;
    seq_t child;
    seq_t foreign;
    desc_t list[$];
    desc_t bad_append;
    int unsigned errors_before;
    errors_before = errors;
    foreign_tenant = (StepTenant + 1) % Tenants;
    parent = seq_t'(StepTenant * 32 + 20);
    child = seq_t'(StepTenant * 32 + 21);
    foreign = seq_t'(foreign_tenant * 32 + 22);

    // Show the report's case at three lengths
    foreach (lengths[n]) begin
      $display("tb_ring_fe: step stale_length, SEQ_NEW %0d after FORK of %0d at length %0d", child,
               parent, lengths[n]);
      list = '{
          seq_new_desc(parent, StepTenant, free_slot(0)),
          append_desc(parent, lengths[n], in_window(StepTenant, 256), in_window(StepTenant, 256))
      };
      ring_doorbell(StepTenant, list);
      wait_idle();
      ring_held(StepTenant, child, '{fork_desc(parent, child, free_slot(0)),
                                     seq_new_desc(child, StepTenant, free_slot(1))});
      ring_doorbell(StepTenant, '{free_desc(child), free_desc(parent)});
      wait_idle();
    end

    // Fail other commands behind an APPEND of their sequence
    list = '{
        seq_new_desc(parent, StepTenant, free_slot(0)),
        append_desc(parent, 12, in_window(StepTenant, 256), in_window(StepTenant, 256))
    };
    ring_doorbell(StepTenant, list);
    ring_doorbell(foreign_tenant, '{seq_new_desc(foreign, foreign_tenant, free_slot(1))});
    wait_idle();
    bad_append = append_desc(parent, 3, 64'(win_base[StepTenant]) - 256,
                             in_window(StepTenant, 256));
    $display("tb_ring_fe: step stale_length, malformed APPEND behind an APPEND of %0d", parent);
    ring_held(StepTenant, parent, '{append_desc(parent, 5, in_window(StepTenant, 256),
                                                in_window(StepTenant, 256)), bad_append});
    $display("tb_ring_fe: step stale_length, FORK to foreign %0d behind an APPEND of %0d", foreign,
             parent);
    ring_held(StepTenant, parent, '{append_desc(parent, 6, in_window(StepTenant, 256),
                                                in_window(StepTenant, 256)),
                                    fork_desc(parent, foreign, free_slot(0))});
    $display("tb_ring_fe: step stale_length, SEQ_NEW of live %0d for tenant %0d behind an APPEND",
             parent, foreign_tenant);
    ring_held(StepTenant, parent, '{append_desc(parent, 7, in_window(StepTenant, 256),
                                                in_window(StepTenant, 256)),
                                    seq_new_desc(parent, foreign_tenant, free_slot(0))});
    ring_doorbell(StepTenant, '{free_desc(parent)});
    ring_doorbell(foreign_tenant, '{free_desc(foreign)});
    wait_idle();
    $display("tb_ring_fe: step stale_length %s", (errors == errors_before) ? "passed" : "failed");
  endtask

  // The new-job hint is up only for a TREE at the ring head of a tenant without a job, and it drops
  // for such a TREE whose sequence has not been IDLE for HintDropCycles, by which time it has been
  // decoded
  localparam int unsigned HintDropCycles = 100;
  int hint_cycles = 0;
  int hint_dropped = 0;
  int busy_head_cycles[Tenants];
  int busy_head_most = 0;

  task automatic check_hint();
    for (int t = 0; t < Tenants; t++) begin
      desc_t head;
      seq_t s;
      head = ring_mem[t][sq_head[t]];
      s = seq_t'(head.seq);
      if (sq_head[t] != sq_tail[t] && opcode_e'(head.opcode) == OP_TREE &&
          world.lock[s] != LOCK_IDLE && world_last.lock[s] != LOCK_IDLE) begin
        busy_head_cycles[t]++;
        if (!world.has_job[t] && busy_head_cycles[t] > busy_head_most) busy_head_most = busy_head_cycles[t];
      end else begin
        busy_head_cycles[t] = 0;
      end
      if (tree_pending[t]) begin
        hint_cycles++;
        if (world.has_job[t]) begin
          $error("ring_fe: tenant %0d hints a new job while it has one", t);
          errors++;
        end
        if (sq_head[t] == sq_tail[t] || opcode_e'(head.opcode) != OP_TREE) begin
          $error("ring_fe: tenant %0d hints a new job without a TREE at its ring head", t);
          errors++;
        end
        if (busy_head_cycles[t] > HintDropCycles) begin
          $error("ring_fe: tenant %0d keeps its hint for a TREE whose sequence %0d is not IDLE", t, s);
          errors++;
        end
      end else if (busy_head_cycles[t] > HintDropCycles) begin
        hint_dropped++;
      end
    end
  endtask

  task automatic judge();
    judge_flushes();
    $display("tb_ring_fe: the new-job hint was up in %0d tenant cycles and down in %0d with a waiting TREE (longest wait %0d)",
             hint_cycles, hint_dropped, busy_head_most);
    $display("tb_ring_fe: %0d TREE dispatches matched to a touch, %0d with an empty prefix and none",
             touches_matched, trees_untouched);
    if (touches_matched == 0) begin
      $display("FAIL tb_ring_fe: no TREE with a prefix was dispatched, so the touch was not checked");
      errors++;
    end
    if (hint_cycles == 0) begin
      $display("FAIL tb_ring_fe: the new-job hint never rose, so it was not checked");
      errors++;
    end
    for (int t = 0; t < Tenants; t++) begin
      if (sq_head[t] != sq_tail[t]) begin
        $display("FAIL tb_ring_fe: tenant %0d head %0d, tail %0d", t, sq_head[t], sq_tail[t]);
        errors++;
      end
    end
    $display("tb_ring_fe: most commands in flight on rings 0 and 1: %0d of %0d, %0d of %0d",
             max_in_flight[0], cq_mask[0], max_in_flight[1], cq_mask[1]);
    if (max_in_flight[0] != int'(cq_mask[0])) begin
      $display("FAIL tb_ring_fe: completion ring 0 was never filled");
      errors++;
    end
    $display("tb_ring_fe: statuses: %0d foreign, %0d malformed, %0d AXI",
             status_seen[ST_FOREIGN_SEQUENCE], status_seen[ST_MALFORMED_COMMAND],
             status_seen[ST_AXI_ERROR]);
    if ((dispatched < Commands) || (created < 20) || (status_seen[ST_FOREIGN_SEQUENCE] == 0) ||
        (status_seen[ST_MALFORMED_COMMAND] == 0)) begin
      $display("FAIL tb_ring_fe: too few dispatches, creations or failures");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_ring_fe");
    end else begin
      $display("FAIL tb_ring_fe: %0d errors", errors);
      $fatal(1, "tb_ring_fe failed");
    end
    $finish;
  endtask

  // Count cycles and watch for a hang
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_ring_fe: watchdog expired");
    end
    if ((cycle - last_progress) > StallLimit) begin
      $fatal(1, "tb_ring_fe: no command acted on for %0d cycles", StallLimit);
    end
  end

endmodule
