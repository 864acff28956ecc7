// Ring front end: decode, checks, locks and dispatch

`include "yr_assert.svh"

module yr_ring_fe
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input logic                                      enable_i,
    input addr_t                                     table_base_i,
    input logic      [       SLOT_W:0]               table_slots_i,
    input logic      [NUM_TENANTS-1:0]               ring_enable_i,
    input addr_t     [NUM_TENANTS-1:0]               sq_base_i,
    input ring_idx_t [NUM_TENANTS-1:0]               sq_mask_i,
    input ring_idx_t [NUM_TENANTS-1:0]               sq_tail_i,
    input ring_idx_t [NUM_TENANTS-1:0]               cq_mask_i,
    input ring_idx_t [NUM_TENANTS-1:0]               cq_head_i,
    input addr_t     [NUM_TENANTS-1:0]               win_base_i,
    input logic      [NUM_TENANTS-1:0][AXI_ADDR_W:0] win_size_i,
    input logic      [NUM_TENANTS-1:0]               clear_halt_i,

    // Ring state
    output ring_idx_t    [NUM_TENANTS-1:0]      sq_head_o,
    output logic         [NUM_TENANTS-1:0][3:0] ring_status_o,
    output fault_count_t                        fault_count_o,
    input  ring_idx_t    [NUM_TENANTS-1:0]      cq_tail_i,
    input  logic                                cpl_retire_valid_i,
    input  tenant_t                             cpl_retire_tenant_i,
    input  logic         [NUM_TENANTS-1:0]      cpl_error_i,
    input  logic         [NUM_TENANTS-1:0]      msi_error_i,

    // Descriptor reads
    output logic     desc_req_valid_o,
    output rd_req_t  desc_req_o,
    input  logic     desc_req_ready_i,
    input  logic     desc_word_valid_i,
    input  rd_word_t desc_word_i,
    output logic     desc_word_ready_o,

    // Sequence table
    input  logic       [NUM_SEQS-1:0] seq_live_i,
    input  lock_e      [NUM_SEQS-1:0] seq_lock_i,
    input  logic       [NUM_SEQS-1:0] seq_fault_i,
    input  tenant_t    [NUM_SEQS-1:0] seq_tenant_i,
    output logic                      lookup_valid_o,
    output seq_t                      lookup_seq_o,
    input  logic                      lookup_ready_i,
    input  logic                      lookup_rsp_valid_i,
    input  seq_entry_t                lookup_rsp_i,
    output logic                      upd_valid_o,
    output seq_upd_t                  upd_o,
    input  logic                      upd_ready_i,

    // Block-table cache
    output logic      bt_touch_valid_o,
    output bt_touch_t bt_touch_o,

    // Scheduler
    input  logic [NUM_TENANTS-1:0] has_job_i,
    output logic [NUM_TENANTS-1:0] tree_pending_o,

    // Dispatch to the executing units
    output logic      kvw_valid_o,
    output dispatch_t kvw_o,
    input  logic      kvw_ready_i,
    output logic      fork_valid_o,
    output dispatch_t fork_o,
    input  logic      fork_ready_i,
    output logic      tree_valid_o,
    output dispatch_t tree_o,
    input  logic      tree_ready_i,
    output logic      done_valid_o,
    output done_t     done_o,
    input  logic      done_ready_i,

    // Table slots freed by FREE or a failed FORK
    input logic  slot_release_valid_i,
    input slot_t slot_release_i,

    // Commands fetched and not yet completed
    output logic busy_o
);

  localparam int unsigned PENDING_W = RING_IDX_W + 1;
  localparam int unsigned RANGE_W = AXI_ADDR_W + 1;

  typedef enum logic [3:0] {
    PICK,
    READ,
    TAKE,
    CHECK,
    LOOKUP,
    WAIT_LOOKUP,
    DECIDE,
    CHILD,
    FINISH
  } state_e;

  // Ring status bits
  localparam int unsigned RS_HALTED = 0;
  localparam int unsigned RS_FETCH = 1;
  localparam int unsigned RS_CPL = 2;
  localparam int unsigned RS_MSI = 3;

  state_e state_q;
  tenant_t tenant_q;
  logic [7:0] raw_opcode_q;
  logic [15:0] raw_seq_q;
  tenant_t named_tenant_q;
  cmd_t cmd_q;
  logic format_bad_q;
  seq_entry_t entry_q;
  logic entry_live_q;
  lock_e entry_lock_q;
  logic [NUM_TENANTS-1:0][3:0] status_q;
  logic [NUM_TENANTS-1:0][PENDING_W-1:0] pending_q;
  logic consume_q;
  tenant_t consume_tenant_q;
  logic [MAX_TABLE_SLOTS-1:0] slot_used_q;

  logic [NUM_TENANTS-1:0] halted;
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      halted[t] = status_q[t][RS_HALTED];
    end
  end

  // Descriptor fetch and buffer
  ring_idx_t [NUM_TENANTS-1:0] head;
  logic [NUM_TENANTS-1:0] head_valid;
  logic [NUM_TENANTS-1:0] head_is_tree;
  logic fetch_error;
  tenant_t fetch_error_tenant;
  logic buffer_read;
  desc_t buffer_desc;
  logic consume;
  logic fetch_busy;

  yr_ring_fetch u_fetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .ring_enable_i       (ring_enable_i),
      .sq_base_i           (sq_base_i),
      .sq_mask_i           (sq_mask_i),
      .sq_tail_i           (sq_tail_i),
      .halted_i            (halted),
      .fetch_error_o       (fetch_error),
      .fetch_error_tenant_o(fetch_error_tenant),
      .req_valid_o         (desc_req_valid_o),
      .req_o               (desc_req_o),
      .req_ready_i         (desc_req_ready_i),
      .word_valid_i        (desc_word_valid_i),
      .word_i              (desc_word_i),
      .word_ready_o        (desc_word_ready_o),
      .head_o              (head),
      .head_valid_o        (head_valid),
      .head_is_tree_o      (head_is_tree),
      .read_i              (buffer_read),
      .read_tenant_i       (tenant_q),
      .desc_o              (buffer_desc),
      .consume_i           (consume),
      .consume_tenant_i    (tenant_q),
      .busy_o              (fetch_busy)
  );

  assign sq_head_o = head;

  // Add back the command consumed last cycle, whose count has not yet reached pending_q
  logic [NUM_TENANTS-1:0][PENDING_W:0] pending;
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      pending[t] = (PENDING_W + 1)'(pending_q[t]) +
                   (PENDING_W + 1)'(consume_q && (consume_tenant_q == tenant_t'(t)));
    end
  end

  // Room in each completion ring beyond the commands in flight
  logic [NUM_TENANTS-1:0] cq_room;
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ring_idx_t used;
      ring_idx_t free_entries;
      used = (cq_tail_i[t] - cq_head_i[t]) & cq_mask_i[t];
      free_entries = cq_mask_i[t] - used;
      cq_room[t] = (cq_mask_i[t] != '0) && ((PENDING_W + 1)'(free_entries) > pending[t]);
    end
  end

  // Choose a ring whose head descriptor may be decoded
  logic [NUM_TENANTS-1:0] eligible;
  tenant_t pick_tenant;
  logic pick;

  assign eligible = head_valid & ~halted & ring_enable_i & cq_room & {NUM_TENANTS{enable_i}};
  assign pick = (state_q == PICK) && (|eligible);

  yr_arb_rr #(
      .N(NUM_TENANTS)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .accept_i (pick),
      .gnt_o    (),
      .gnt_idx_o(pick_tenant)
  );

  assign buffer_read = (state_q == READ) && head_valid[tenant_q];

  // Abandon a command whose head was flushed after the pick (a halt, a ring or the engine turned
  // off, a resize). The fetch unit has dropped it and fetches it again from SQ_HEAD, so it must
  // leave no trace here.
  logic head_lost_q;
  logic abandon;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_lost_q <= 1'b0;
    end else if (pick) begin
      head_lost_q <= 1'b0;
    end else if (!head_valid[tenant_q]) begin
      head_lost_q <= 1'b1;
    end
  end

  assign abandon = head_lost_q || !head_valid[tenant_q];

  // Decode the descriptor fields
  opcode_e opcode;
  logic opcode_known;
  logic [NODE_CNT_W:0] rows;
  logic fields_bad;
  logic bits_bad;
  logic align_bad;
  logic window_bad;
  logic slot_bad;
  logic [RANGE_W-1:0] key_bytes;
  logic [RANGE_W-1:0] node_bytes;
  logic [RANGE_W-1:0] row_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // The offset's low bits address inside one table
  addr_t table_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t slot;
  addr_t table_base_q;
  logic [SLOT_W:0] table_slots_q;

  assign opcode = opcode_e'(buffer_desc.opcode);
  assign rows = (NODE_CNT_W + 1)'(buffer_desc.grp[NODE_CNT_W-1:0] * buffer_desc.count[NODE_CNT_W-1:0]);
  assign key_bytes = RANGE_W'(buffer_desc.count) << 8;
  assign node_bytes = RANGE_W'(buffer_desc.count[NODE_CNT_W-1:0]) << 8;
  assign row_bytes = RANGE_W'(rows) << 8;
  assign table_offset = buffer_desc.addr0[AXI_ADDR_W-1:0] - table_base_q;
  assign slot = table_offset[12+:SLOT_W];

  // Take the picked ring's window and the table settings while its descriptor is read, so that
  // the checks start from flops
  logic [RANGE_W:0] win_low_q;
  logic [AXI_ADDR_W:0] win_size_q;
  logic [RANGE_W:0] win_end;
  logic [RANGE_W:0] win_limit_q;

  always_ff @(posedge clk_i) begin
    if (state_q == READ) begin
      win_low_q  <= (RANGE_W + 1)'(win_base_i[tenant_q]);
      win_size_q <= win_size_i[tenant_q];
      table_base_q <= table_base_i;
      table_slots_q <= table_slots_i;
    end
  end

  // Clip the window's end at 2^40 one cycle ahead of the checks, because a window may end above
  // it and addresses past it would wrap to 0
  assign win_end = win_low_q + (RANGE_W + 1)'(win_size_q);

  always_ff @(posedge clk_i) begin
    if (state_q == TAKE) begin
      win_limit_q <= (win_end > ((RANGE_W + 1)'(1) << AXI_ADDR_W)) ?
          ((RANGE_W + 1)'(1) << AXI_ADDR_W) : win_end;
    end
  end

  function automatic logic outside(input addr_t base, input logic [RANGE_W-1:0] bytes,
                                   input logic [RANGE_W:0] low, input logic [RANGE_W:0] limit);
    logic [RANGE_W:0] start;
    logic [RANGE_W:0] finish;
    start  = (RANGE_W + 1)'(base);
    finish = start + (RANGE_W + 1)'(bytes);
    return (start < low) || (finish > limit);
  endfunction

  always_comb begin
    fields_bad = (buffer_desc.reserved != '0) || (buffer_desc.seq[15:SEQ_W] != '0);
    bits_bad = 1'b0;
    align_bad = 1'b0;
    window_bad = 1'b0;
    slot_bad = 1'b0;
    opcode_known = 1'b1;
    unique case (opcode)
      OP_SEQ_NEW: begin
        fields_bad |= (buffer_desc.grp != '0) || (buffer_desc.count != '0) ||
                      (buffer_desc.arg[15:TENANT_W] != '0) || (buffer_desc.addr1 != '0) ||
                      (buffer_desc.addr2 != '0) || (buffer_desc.addr3 != '0) ||
                      (buffer_desc.addr4 != '0);
        bits_bad = (buffer_desc.addr0[63:AXI_ADDR_W] != '0);
        align_bad = (buffer_desc.addr0[11:0] != '0);
        slot_bad = (buffer_desc.addr0[AXI_ADDR_W-1:0] < table_base_q) ||
                   (table_offset[AXI_ADDR_W-1:12+SLOT_W] != '0) ||
                   ((SLOT_W + 1)'(slot) >= table_slots_q);
      end
      OP_APPEND: begin
        fields_bad |= (buffer_desc.grp != '0) || (buffer_desc.arg != '0) ||
                      (buffer_desc.count == '0) || (buffer_desc.count > 16'(MAX_TOKENS)) ||
                      (buffer_desc.addr2 != '0) || (buffer_desc.addr3 != '0) ||
                      (buffer_desc.addr4 != '0);
        bits_bad = (buffer_desc.addr0[63:AXI_ADDR_W] != '0) ||
                   (buffer_desc.addr1[63:AXI_ADDR_W] != '0);
        align_bad = (buffer_desc.addr0[7:0] != '0) || (buffer_desc.addr1[7:0] != '0);
        window_bad =
            outside(buffer_desc.addr0[AXI_ADDR_W-1:0], key_bytes, win_low_q, win_limit_q) ||
            outside(buffer_desc.addr1[AXI_ADDR_W-1:0], key_bytes, win_low_q, win_limit_q);
      end
      OP_FORK: begin
        fields_bad |= (buffer_desc.grp != '0) || (buffer_desc.count != '0) ||
                      (buffer_desc.arg[15:SEQ_W] != '0) || (buffer_desc.addr1 != '0) ||
                      (buffer_desc.addr2 != '0) || (buffer_desc.addr3 != '0) ||
                      (buffer_desc.addr4 != '0);
        bits_bad = (buffer_desc.addr0[63:AXI_ADDR_W] != '0);
        align_bad = (buffer_desc.addr0[11:0] != '0);
        slot_bad = (buffer_desc.addr0[AXI_ADDR_W-1:0] < table_base_q) ||
                   (table_offset[AXI_ADDR_W-1:12+SLOT_W] != '0) ||
                   ((SLOT_W + 1)'(slot) >= table_slots_q);
      end
      OP_TREE: begin
        fields_bad |= (buffer_desc.arg != '0) || (buffer_desc.grp == '0) ||
                      (buffer_desc.grp > 8'(MAX_ROWS)) || (buffer_desc.count == '0) ||
                      (buffer_desc.count > 16'(MAX_NODES)) || (rows > (NODE_CNT_W + 1)'(MAX_ROWS));
        bits_bad = (buffer_desc.addr0[63:AXI_ADDR_W] != '0) ||
                   (buffer_desc.addr1[63:AXI_ADDR_W] != '0) ||
                   (buffer_desc.addr2[63:AXI_ADDR_W] != '0) ||
                   (buffer_desc.addr3[63:AXI_ADDR_W] != '0) ||
                   (buffer_desc.addr4[63:AXI_ADDR_W] != '0);
        align_bad = (buffer_desc.addr0[5:0] != '0) || (buffer_desc.addr1[7:0] != '0) ||
                    (buffer_desc.addr2[11:0] != '0) || (buffer_desc.addr3[11:0] != '0) ||
                    (buffer_desc.addr4[7:0] != '0);
        window_bad =
            outside(buffer_desc.addr0[AXI_ADDR_W-1:0], RANGE_W'(buffer_desc.count[NODE_CNT_W-1:0]),
                    win_low_q, win_limit_q) ||
            outside(buffer_desc.addr1[AXI_ADDR_W-1:0], row_bytes, win_low_q, win_limit_q) ||
            outside(buffer_desc.addr2[AXI_ADDR_W-1:0], node_bytes, win_low_q, win_limit_q) ||
            outside(buffer_desc.addr3[AXI_ADDR_W-1:0], node_bytes, win_low_q, win_limit_q) ||
            outside(buffer_desc.addr4[AXI_ADDR_W-1:0], row_bytes, win_low_q, win_limit_q);
      end
      OP_ACCEPT: begin
        fields_bad |= (buffer_desc.grp != '0) || (buffer_desc.arg != '0) ||
                      (buffer_desc.count != '0) || (buffer_desc.addr1 != '0) ||
                      (buffer_desc.addr2 != '0) || (buffer_desc.addr3 != '0) ||
                      (buffer_desc.addr4 != '0);
      end
      OP_FREE: begin
        fields_bad |= (buffer_desc.grp != '0) || (buffer_desc.arg != '0) ||
                      (buffer_desc.count != '0) || (buffer_desc.addr0 != '0) ||
                      (buffer_desc.addr1 != '0) || (buffer_desc.addr2 != '0) ||
                      (buffer_desc.addr3 != '0) || (buffer_desc.addr4 != '0);
      end
      default: opcode_known = 1'b0;
    endcase
  end

  // Register the decoded command
  always_ff @(posedge clk_i) begin
    if (state_q == CHECK) begin
      raw_opcode_q <= buffer_desc.opcode;
      raw_seq_q <= buffer_desc.seq;
      named_tenant_q <= buffer_desc.arg[TENANT_W-1:0];
      format_bad_q <= !opcode_known || fields_bad || bits_bad || align_bad || window_bad ||
                      slot_bad;
      cmd_q.opcode <= opcode;
      cmd_q.tenant <= tenant_q;
      cmd_q.index <= head[tenant_q];
      cmd_q.seq <= buffer_desc.seq[SEQ_W-1:0];
      cmd_q.seq2 <= buffer_desc.arg[SEQ_W-1:0];
      cmd_q.count <= buffer_desc.count;
      cmd_q.grp <= buffer_desc.grp[NODE_CNT_W-1:0];
      cmd_q.slot <= slot;
      cmd_q.path <= buffer_desc.addr0;
      cmd_q.addr0 <= buffer_desc.addr0[AXI_ADDR_W-1:0];
      cmd_q.addr1 <= buffer_desc.addr1[AXI_ADDR_W-1:0];
      cmd_q.addr2 <= buffer_desc.addr2[AXI_ADDR_W-1:0];
      cmd_q.addr3 <= buffer_desc.addr3[AXI_ADDR_W-1:0];
      cmd_q.addr4 <= buffer_desc.addr4[AXI_ADDR_W-1:0];
      cmd_q.length <= '0;
    end
    if (lookup_rsp_valid_i && state_q == WAIT_LOOKUP) begin
      entry_q <= lookup_rsp_i;
    end
  end

  // Sequence state as of this cycle
  seq_t seq;
  seq_t child;
  logic own;
  logic child_own;
  lock_e lock;
  logic seq_moved;
  logic [NODE_CNT_W:0] draft;

  assign seq = cmd_q.seq;
  assign child = cmd_q.seq2;
  assign own = seq_live_i[seq] && (seq_tenant_i[seq] == tenant_q);
  assign child_own = seq_live_i[child] && (seq_tenant_i[child] == tenant_q);
  assign lock = seq_lock_i[seq];
  assign seq_moved = (seq_live_i[seq] != entry_live_q) || (lock != entry_lock_q);
  assign draft = (NODE_CNT_W + 1)'(entry_q.draft);

  typedef enum logic [2:0] {
    VERDICT_WAIT,
    VERDICT_RELOOK,
    VERDICT_FAIL,
    VERDICT_SEQ_NEW,
    VERDICT_DISPATCH
  } verdict_e;

  verdict_e verdict;
  status_e  fail_status;

  // Look the sequence up again when it changed after its lookup, ahead of every check, so that a
  // failed command reports the length of the decision cycle
  always_comb begin
    verdict = VERDICT_DISPATCH;
    fail_status = ST_OK;
    if (seq_moved) begin
      verdict = VERDICT_RELOOK;
    end else if (format_bad_q) begin
      verdict = VERDICT_FAIL;
      fail_status = ST_MALFORMED_COMMAND;
    end else if (cmd_q.opcode == OP_SEQ_NEW) begin
      if (named_tenant_q != tenant_q || (seq_live_i[seq] && seq_tenant_i[seq] != tenant_q)) begin
        verdict = VERDICT_FAIL;
        fail_status = ST_FOREIGN_SEQUENCE;
      end else if (own && lock != LOCK_IDLE) begin
        verdict = VERDICT_WAIT;
      end else if (own || slot_used_q[cmd_q.slot]) begin
        verdict = VERDICT_FAIL;
        fail_status = ST_MALFORMED_COMMAND;
      end else begin
        verdict = VERDICT_SEQ_NEW;
      end
    end else if (!own || (cmd_q.opcode == OP_FORK && seq_live_i[child] && !child_own)) begin
      verdict = VERDICT_FAIL;
      fail_status = ST_FOREIGN_SEQUENCE;
    end else if ((lock != LOCK_IDLE && !(cmd_q.opcode == OP_FREE && lock == LOCK_READING)) ||
                 (cmd_q.opcode == OP_FORK && child_own && seq_lock_i[child] != LOCK_IDLE) ||
                 (cmd_q.opcode == OP_TREE && has_job_i[tenant_q])) begin
      verdict = VERDICT_WAIT;
    end else begin
      unique case (cmd_q.opcode)
        OP_APPEND: begin
          if (draft != '0 || (17'(entry_q.length) + 17'(cmd_q.count) > 17'(MAX_TOKENS))) begin
            verdict = VERDICT_FAIL;
            fail_status = ST_MALFORMED_COMMAND;
          end
        end
        OP_FORK: begin
          if (child_own || child == seq || slot_used_q[cmd_q.slot] || draft != '0) begin
            verdict = VERDICT_FAIL;
            fail_status = ST_MALFORMED_COMMAND;
          end
        end
        OP_TREE: begin
          if (draft != '0 || (17'(entry_q.length) + 17'(cmd_q.count) > 17'(MAX_TOKENS))) begin
            verdict = VERDICT_FAIL;
            fail_status = ST_MALFORMED_COMMAND;
          end
        end
        OP_ACCEPT: begin
          if ((cmd_q.path >> draft) != '0) begin
            verdict = VERDICT_FAIL;
            fail_status = ST_MALFORMED_COMMAND;
          end
        end
        default: ;
      endcase
      if (verdict == VERDICT_DISPATCH && seq_fault_i[seq] && cmd_q.opcode != OP_FREE) begin
        verdict = VERDICT_FAIL;
        fail_status = ST_AXI_ERROR;
      end
    end
  end

  // Route the command to its unit
  logic unit_ready;
  always_comb begin
    unique case (cmd_q.opcode)
      OP_APPEND, OP_ACCEPT: unit_ready = kvw_ready_i;
      OP_FORK, OP_FREE: unit_ready = fork_ready_i;
      OP_TREE: unit_ready = tree_ready_i;
      default: unit_ready = 1'b1;
    endcase
  end

  logic decide;
  logic decide_fail;
  logic decide_seq_new;
  logic decide_dispatch;

  // The front end owns the first update port, so its updates are always taken
  assign decide = (state_q == DECIDE) && !abandon;
  assign decide_fail = decide && (verdict == VERDICT_FAIL);
  assign decide_seq_new = decide && (verdict == VERDICT_SEQ_NEW);
  assign decide_dispatch = decide && (verdict == VERDICT_DISPATCH) && unit_ready;
  assign consume = decide_fail || decide_seq_new || decide_dispatch;

  dispatch_t dispatch;
  always_comb begin
    dispatch.cmd = cmd_q;
    dispatch.cmd.length = entry_q.length;
    dispatch.entry = entry_q;
    dispatch.entry.live = seq_live_i[seq];
    dispatch.entry.lock = lock;
    dispatch.entry.fault = seq_fault_i[seq];
    dispatch.entry.tenant = tenant_q;
  end

  assign kvw_valid_o = decide_dispatch && (cmd_q.opcode == OP_APPEND || cmd_q.opcode == OP_ACCEPT);
  assign fork_valid_o = decide_dispatch && (cmd_q.opcode == OP_FORK || cmd_q.opcode == OP_FREE);
  assign tree_valid_o = decide_dispatch && (cmd_q.opcode == OP_TREE);
  assign kvw_o = dispatch;
  assign fork_o = dispatch;
  assign tree_o = dispatch;

  // Finish failed commands and SEQ_NEW here
  done_t done_q;

  always_ff @(posedge clk_i) begin
    if (decide_fail || decide_seq_new) begin
      done_q.tenant <= tenant_q;
      done_q.index <= cmd_q.index;
      done_q.opcode <= opcode_e'(raw_opcode_q);
      done_q.seq <= raw_seq_q;
      done_q.status <= decide_fail ? fail_status : ST_OK;
      done_q.length <= (decide_fail && own && raw_seq_q[15:SEQ_W] == '0) ? entry_q.length : '0;
    end
  end

  assign done_valid_o = (state_q == FINISH);
  assign done_o = done_q;

  // Lock the sequences of a dispatched command
  always_comb begin
    upd_o = '0;
    upd_o.seq = seq;
    upd_o.entry.tenant = tenant_q;
    upd_valid_o = 1'b0;
    if (decide_seq_new) begin
      upd_valid_o = 1'b1;
      upd_o.write_fields = 1'b1;
      upd_o.write_lock = 1'b1;
      upd_o.write_live = 1'b1;
      upd_o.write_fault = 1'b1;
      upd_o.entry.live = 1'b1;
      upd_o.entry.lock = LOCK_IDLE;
      upd_o.entry.slot = cmd_q.slot;
      upd_o.entry.list_offset = seq[LIST_W-1:0];
    end else if (decide_dispatch) begin
      upd_valid_o = 1'b1;
      upd_o.write_lock = 1'b1;
      upd_o.entry.lock = (lock == LOCK_READING) ? LOCK_DRAINING : LOCK_BUSY;
    end else if (state_q == CHILD) begin
      // Hold the child number so no other command takes it during FORK
      upd_valid_o = 1'b1;
      upd_o.seq = child;
      upd_o.write_fields = 1'b1;
      upd_o.write_lock = 1'b1;
      upd_o.write_live = 1'b1;
      upd_o.write_fault = 1'b1;
      upd_o.entry.live = 1'b1;
      upd_o.entry.lock = LOCK_BUSY;
      upd_o.entry.slot = cmd_q.slot;
      upd_o.entry.list_offset = entry_q.list_offset;
    end
  end

  assign lookup_valid_o = (state_q == LOOKUP);
  assign lookup_seq_o   = seq;

  // Decode sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PICK;
      tenant_q <= '0;
      entry_live_q <= 1'b0;
      entry_lock_q <= LOCK_IDLE;
    end else begin
      unique case (state_q)
        PICK: begin
          if (pick) begin
            tenant_q <= pick_tenant;
            state_q  <= READ;
          end
        end
        READ: state_q <= head_valid[tenant_q] ? TAKE : PICK;
        TAKE: state_q <= CHECK;
        CHECK: state_q <= LOOKUP;
        LOOKUP: begin
          if (lookup_ready_i) begin
            state_q <= WAIT_LOOKUP;
            entry_live_q <= seq_live_i[seq];
            entry_lock_q <= seq_lock_i[seq];
          end
        end
        WAIT_LOOKUP: if (lookup_rsp_valid_i) state_q <= DECIDE;
        DECIDE: begin
          if (abandon) begin
            state_q <= PICK;
          end else if (verdict == VERDICT_WAIT) begin
            state_q <= PICK;
          end else if (verdict == VERDICT_RELOOK) begin
            state_q <= LOOKUP;
          end else if (decide_fail || decide_seq_new) begin
            state_q <= FINISH;
          end else if (decide_dispatch) begin
            state_q <= (cmd_q.opcode == OP_FORK) ? CHILD : PICK;
          end
        end
        CHILD: state_q <= PICK;
        FINISH: if (done_ready_i) state_q <= PICK;
        default: state_q <= PICK;
      endcase
    end
  end

  // Count commands in flight per ring and track table slots. A consumed command is counted one
  // cycle late, so that the verdict does not run on into the 16 counters. The ring picker and the
  // hint add it back in the cycle between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consume_q        <= 1'b0;
      consume_tenant_q <= '0;
    end else begin
      consume_q <= consume;
      if (consume) consume_tenant_q <= tenant_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      slot_used_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic up;
        logic down;
        up   = consume_q && (consume_tenant_q == tenant_t'(t));
        down = cpl_retire_valid_i && (cpl_retire_tenant_i == tenant_t'(t));
        if (up && !down) begin
          pending_q[t] <= pending_q[t] + PENDING_W'(1);
        end else if (down && !up) begin
          pending_q[t] <= pending_q[t] - PENDING_W'(1);
        end
      end
      if (slot_release_valid_i) begin
        slot_used_q[slot_release_i] <= 1'b0;
      end
      if (decide_seq_new || (decide_dispatch && cmd_q.opcode == OP_FORK)) begin
        slot_used_q[cmd_q.slot] <= 1'b1;
      end
    end
  end

  // Hold the engine busy from the descriptor read to the retire of the completion
  assign busy_o = fetch_busy || (state_q != PICK) || consume_q || (pending_q != '0);

  // Count the faults of this cycle, one per failed transfer. The completion unit retires one
  // entry and takes one MSI response per cycle, so each error vector has at most one bit set.
  fault_count_t fault_count;

  assign fault_count = fault_count_t'(fetch_error) + fault_count_t'(|cpl_error_i) +
                       fault_count_t'(|msi_error_i);

  `YR_ASSERT(cpl_error_single_a, $onehot0(cpl_error_i))
  `YR_ASSERT(msi_error_single_a, $onehot0(msi_error_i))

  // Ring status and halts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      fault_count_o <= '0;
    end else begin
      fault_count_o <= fault_count;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (clear_halt_i[t]) begin
          status_q[t] <= '0;
        end
        if (fetch_error && fetch_error_tenant == tenant_t'(t)) begin
          status_q[t][RS_HALTED] <= 1'b1;
          status_q[t][RS_FETCH]  <= 1'b1;
        end
        if (cpl_error_i[t]) begin
          status_q[t][RS_HALTED] <= 1'b1;
          status_q[t][RS_CPL] <= 1'b1;
        end
        if (msi_error_i[t]) begin
          status_q[t][RS_MSI] <= 1'b1;
        end
      end
    end
  end

  assign ring_status_o = status_q;

  // Hint that a new job is on its way: a TREE at the ring head. A TREE found at decode to wait on
  // its sequence drops the hint until its head moves or it decodes again with another verdict, so
  // that a TREE that cannot dispatch holds no context drained and no stream.
  logic [NUM_TENANTS-1:0] tree_blocked_q;
  logic [NUM_TENANTS-1:0] tree_blocked_d;

  always_comb begin
    tree_blocked_d = tree_blocked_q & head_valid;
    if (decide && verdict != VERDICT_RELOOK) begin
      tree_blocked_d[tenant_q] = (cmd_q.opcode == OP_TREE) && (verdict == VERDICT_WAIT) && !consume;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_blocked_q <= '0;
    end else begin
      tree_blocked_q <= tree_blocked_d;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tree_pending_o[t] = enable_i && ring_enable_i[t] && !halted[t] && !has_job_i[t] &&
                          cq_room[t] && head_valid[t] && head_is_tree[t] && !tree_blocked_q[t];
    end
  end

  // Touch the table line of a new job's first page at its first verdict, so that a miss is filled
  // while the job's setup is read
  logic decide_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_seen_q <= 1'b0;
    end else begin
      decide_seen_q <= (state_q == DECIDE);
    end
  end

  assign bt_touch_valid_o = (state_q == DECIDE) && !decide_seen_q && (cmd_q.opcode == OP_TREE) &&
                            (verdict == VERDICT_DISPATCH) && (entry_q.length != '0) && !abandon;
  assign bt_touch_o = '{seq: seq, slot: entry_q.slot, line: '0};

  // Checks
  `YR_ASSERT(a_one_dispatch, $onehot0({kvw_valid_o, fork_valid_o, tree_valid_o}))
  `YR_ASSERT_NEVER(
      a_dispatch_dropped,
      (kvw_valid_o && !kvw_ready_i) || (fork_valid_o && !fork_ready_i) || (tree_valid_o && !tree_ready_i))
  `YR_ASSERT(a_update_taken, upd_valid_o |-> upd_ready_i)
  `YR_ASSERT_STABLE(a_done_stable, done_valid_o, done_ready_i, done_o)
  `YR_ASSERT(a_lock_with_dispatch,
             (kvw_valid_o || fork_valid_o || tree_valid_o) |-> (upd_valid_o && upd_ready_i))
  `YR_ASSERT(a_dispatch_idle, (kvw_valid_o || tree_valid_o) |-> (lock == LOCK_IDLE))
  `YR_ASSERT(a_pending_no_underflow, cpl_retire_valid_i |-> (pending[cpl_retire_tenant_i] != '0))
  `YR_ASSERT(a_slot_release_used, slot_release_valid_i |-> slot_used_q[slot_release_i])
  `YR_ASSERT_KNOWN(a_state_known, state_q)
  `YR_ASSERT(a_touch_one_cycle, bt_touch_valid_o |=> !bt_touch_valid_o)
  `YR_ASSERT(a_touch_own_tree, bt_touch_valid_o |-> (own && lock == LOCK_IDLE))

`ifndef SYNTHESIS
  // Recheck the room of the ring at consume, which follows the pick by several cycles. Software
  // takes an entry by its phase bit, which it can see before the entry's B response moves the
  // published tail, so the head may run ahead of the tail by up to the pending count. The room
  // is then larger than the tail shows.
  ring_idx_t consume_used;
  ring_idx_t consume_free;
  ring_idx_t consume_ahead;
  logic [PENDING_W:0] consume_room;
  logic head_ahead;

  assign consume_used = (cq_tail_i[tenant_q] - cq_head_i[tenant_q]) & cq_mask_i[tenant_q];
  assign consume_free = cq_mask_i[tenant_q] - consume_used;
  assign consume_room = (PENDING_W + 1)'(consume_free);
  assign consume_ahead = (cq_head_i[tenant_q] - cq_tail_i[tenant_q]) & cq_mask_i[tenant_q];
  assign head_ahead = (consume_ahead != '0) &&
                      ((PENDING_W + 1)'(consume_ahead) <= pending[tenant_q]);

  `YR_ASSERT(a_consume_within_room, consume |-> (consume_room > pending[tenant_q] || head_ahead))
`endif

endmodule
