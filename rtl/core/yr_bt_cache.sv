// Block-table cache

`include "yr_assert.svh"

module yr_bt_cache
  import yr_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and the tenant of every sequence
    input addr_t                  table_base_i,
    input tenant_t [NUM_SEQS-1:0] seq_tenant_i,

    // Entry reads and writes, one in flight per client
    input  logic    [NUM_CLIENTS-1:0] req_valid_i,
    input  bt_req_t [NUM_CLIENTS-1:0] req_i,
    output logic    [NUM_CLIENTS-1:0] req_ready_o,
    output logic    [NUM_CLIENTS-1:0] rsp_valid_o,
    output bt_rsp_t                   rsp_o,
    input  logic    [NUM_CLIENTS-1:0] rsp_ready_i,

    // Line touches, dropped while one is held
    input  logic      touch_valid_i,
    input  bt_touch_t touch_i,
    output logic      touch_fault_o,

    // Table walks
    input  logic          probe_valid_i,
    input  bt_probe_req_t probe_i,
    output logic          probe_ready_o,
    output logic          probe_rsp_valid_o,
    output bt_probe_rsp_t probe_rsp_o,
    input  logic          walk_active_i,
    input  seq_t          walk_seq_i,
    input  seq_t          wb_query_seq_i,
    output logic          wb_pending_o,
    output logic          wb_fault_o,
    output seq_t          wb_fault_seq_o,

    // Table-line reads and write-backs in flight
    output logic busy_o,

    // Fills
    output logic     fill_req_valid_o,
    output rd_req_t  fill_req_o,
    input  logic     fill_req_ready_i,
    input  logic     fill_word_valid_i,
    input  rd_word_t fill_word_i,
    output logic     fill_word_ready_o,

    // Write-backs
    output logic     wb_req_valid_o,
    output wr_req_t  wb_req_o,
    input  logic     wb_req_ready_i,
    output logic     wb_beat_valid_o,
    output wr_beat_t wb_beat_o,
    input  logic     wb_beat_ready_i,
    input  logic     wb_rsp_valid_i,
    input  wr_rsp_t  wb_rsp_i
);

  localparam int unsigned ClientW = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam int unsigned Requesters = NUM_CLIENTS + 2;
  localparam int unsigned RequesterW = $clog2(Requesters);
  localparam int unsigned ProbePort = NUM_CLIENTS;
  localparam int unsigned TouchPort = NUM_CLIENTS + 1;
  localparam int unsigned WayW = $clog2(BT_WAYS);
  localparam int unsigned EntryW = $clog2(BT_LINE_ENTRIES);
  localparam int unsigned LineAddrW = $clog2(BT_LINES);
  localparam int unsigned OffsetW = $clog2(BEAT_BYTES);
  localparam int unsigned WbDepth = NUM_TENANTS;
  localparam int unsigned WbIndexW = TENANT_W;

  typedef logic [BT_LINE_IDX_W-1:0] line_t;
  typedef logic [BT_SET_W-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [BT_LINE_BITS-1:0] line_data_t;
  typedef logic [WbIndexW-1:0] wb_index_t;
  typedef logic [ClientW-1:0] client_t;

  typedef enum logic [1:0] {
    KIND_CLIENT,
    KIND_INSTALL,
    KIND_PROBE,
    KIND_TOUCH
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic     touch;
    client_t  client;
    logic     write;
    logic     no_fill;
    logic     invalidate;
    seq_t     seq;
    slot_t    slot;
    line_t    line;
    entry_t   entry;
    page_t    page;
  } op_t;

  typedef struct packed {
    seq_t    seq;
    logic    line_high;
    slot_t   slot;
    tenant_t tenant;
  } tag_t;

  // What the lookup decided, carried through the RAM stages
  typedef struct packed {
    op_t       op;
    set_t      set;
    way_t      way;
    logic      ram_read;
    logic      ram_write;
    logic      mark_dirty;
    logic      allocate;
    logic      drop;
    logic      drop_buffer;
    logic      evict;
    logic      around;
    wb_index_t evict_index;
    tag_t      victim_tag;
    logic      respond;
    logic      probe;
    logic      probe_hit;
    logic      from_buffer;
    wb_index_t buffer_index;
    logic      from_miss;
    logic      refuse;
    logic      start_miss;
    logic      park;
    logic      install_done;
    logic      install_blocked;
    logic      touch_done;
  } action_t;

  // What is left to do once the RAM has been read
  typedef struct packed {
    client_t   client;
    logic      write;
    entry_t    entry;
    page_t     page;
    set_t      set;
    way_t      way;
    logic      ram_read;
    logic      ram_write;
    logic      evict;
    logic      around;
    wb_index_t evict_index;
    logic      respond;
    logic      probe;
    logic      probe_hit;
    logic      from_buffer;
    wb_index_t buffer_index;
    logic      from_miss;
    logic      refuse;
  } finish_t;

  typedef enum logic [2:0] {
    MISS_IDLE,
    MISS_READ,
    MISS_WAIT,
    MISS_READY,
    MISS_ISSUED,
    MISS_BLOCKED
  } miss_state_e;

  function automatic line_data_t put_entry(line_data_t line, entry_t entry, page_t page);
    line_data_t result;
    result = line;
    result[entry*PAGE_W+:PAGE_W] = page;
    return result;
  endfunction

  // Refuse transfers until the first cycle after reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Hold the stages
  logic b_valid_q;
  op_t b_op_q;
  set_t b_set_q;
  logic c_valid_q;
  action_t c_q;
  logic d_valid_q;
  finish_t d_q;

  // Hold the miss
  miss_state_e miss_state_q;
  op_t miss_op_q;
  line_data_t miss_data_q;
  logic miss_err_q;
  logic miss_cancel_q;
  tenant_t miss_tenant_q;
  addr_t fill_addr_q;

  // Track the clients
  logic [NUM_CLIENTS-1:0] busy_q;
  logic [NUM_CLIENTS-1:0] parked_q;
  bt_req_t [NUM_CLIENTS-1:0] held_req_q;

  // Hold one touch until its lookup
  logic touch_pending_q;
  logic touch_issued_q;
  bt_touch_t touch_q;
  logic touch_drop;

  // Issue one operation every other cycle, so that its tag update and RAM write land before the
  // next lookup. Installs go first, then clients, probes and the touch take turns.
  logic issue_slot;
  logic install_request;
  logic install_grant;
  logic rr_accept;
  logic issue;
  logic [Requesters-1:0] rr_request;
  logic [Requesters-1:0] rr_grant;
  logic [RequesterW-1:0] rr_index;

  assign issue_slot = run_q && !b_valid_q;
  assign install_request = (miss_state_q == MISS_READY);

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      rr_request[c] = busy_q[c] ? (parked_q[c] && (miss_state_q == MISS_IDLE)) : req_valid_i[c];
    end
    rr_request[ProbePort] = probe_valid_i;
    rr_request[TouchPort] = touch_pending_q && !touch_issued_q && (miss_state_q == MISS_IDLE);
  end

  yr_arb_rr #(
      .N(Requesters)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rr_request),
      .accept_i (rr_accept),
      .gnt_o    (rr_grant),
      .gnt_idx_o(rr_index)
  );

  assign install_grant = issue_slot && install_request;
  assign rr_accept = issue_slot && !install_request && (|rr_request);
  assign issue = install_grant || rr_accept;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      req_ready_o[c] = rr_accept && rr_grant[c] && !busy_q[c];
    end
  end
  assign probe_ready_o = rr_accept && rr_grant[ProbePort];

  // Form the issued operation
  op_t issue_op;
  bt_req_t client_req;
  client_t client_index;

  assign client_index = client_t'(rr_index);
  assign client_req   = busy_q[client_index] ? held_req_q[client_index] : req_i[client_index];

  always_comb begin
    issue_op = '0;
    if (install_request) begin
      issue_op = miss_op_q;
      issue_op.kind = KIND_INSTALL;
    end else if (rr_index == RequesterW'(ProbePort)) begin
      issue_op.kind = KIND_PROBE;
      issue_op.invalidate = probe_i.invalidate;
      issue_op.seq = probe_i.seq;
      issue_op.line = probe_i.line;
    end else if (rr_index == RequesterW'(TouchPort)) begin
      issue_op.kind = KIND_TOUCH;
      issue_op.touch = 1'b1;
      issue_op.seq = touch_q.seq;
      issue_op.slot = touch_q.slot;
      issue_op.line = touch_q.line;
    end else begin
      issue_op.kind = KIND_CLIENT;
      issue_op.client = client_index;
      issue_op.write = client_req.write;
      issue_op.no_fill = client_req.no_fill;
      issue_op.seq = client_req.seq;
      issue_op.slot = client_req.slot;
      issue_op.line = client_req.block[BLOCK_W-1:EntryW];
      issue_op.entry = client_req.block[EntryW-1:0];
      issue_op.page = client_req.page;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      b_op_q  <= issue_op;
      b_set_q <= issue_op.line[BT_SET_W-1:0] ^ issue_op.seq[BT_SET_W-1:0];
    end
  end

  // Look up the set
  logic hit;
  way_t hit_way;
  way_t victim_way;
  logic victim_dirty;
  tag_t victim_tag;
  logic [LineAddrW-1:0] c_index;
  logic c_line_valid;

  yr_bt_cache_tags u_tags (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_set_i        (b_set_q),
      .lookup_seq_i        (b_op_q.seq),
      .lookup_line_high_i  (b_op_q.line[BT_LINE_IDX_W-1]),
      .hit_o               (hit),
      .hit_way_o           (hit_way),
      .victim_way_o        (victim_way),
      .victim_dirty_o      (victim_dirty),
      .victim_seq_o        (victim_tag.seq),
      .victim_line_high_o  (victim_tag.line_high),
      .victim_slot_o       (victim_tag.slot),
      .victim_tenant_o     (victim_tag.tenant),
      .update_i            (c_valid_q),
      .update_set_i        (c_q.set),
      .update_way_i        (c_q.way),
      .mark_dirty_i        (c_q.mark_dirty),
      .drop_i              (c_q.drop),
      .allocate_i          (c_q.allocate),
      .allocate_dirty_i    (c_q.op.write),
      .allocate_seq_i      (c_q.op.seq),
      .allocate_line_high_i(c_q.op.line[BT_LINE_IDX_W-1]),
      .allocate_slot_i     (c_q.op.slot),
      .allocate_tenant_i   (miss_tenant_q),
      .update_line_valid_o (c_line_valid)
  );

  assign c_index = {c_q.set, c_q.way};

  // Give an evicted line, or a written line that goes around the cache, to its tenant's entry
  seq_t  alloc_seq;
  line_t alloc_line;
  slot_t alloc_slot;

  always_comb begin
    if (c_q.around) begin
      alloc_seq  = c_q.op.seq;
      alloc_line = c_q.op.line;
      alloc_slot = c_q.op.slot;
    end else begin
      alloc_seq  = c_q.victim_tag.seq;
      alloc_line = {c_q.victim_tag.line_high, c_q.set ^ c_q.victim_tag.seq[BT_SET_W-1:0]};
      alloc_slot = c_q.victim_tag.slot;
    end
  end

  // Search the write-back buffer
  logic buffer_hit;
  wb_index_t buffer_index;
  line_data_t buffer_probe_data;
  line_data_t buffer_copy_data;
  logic [WbDepth-1:0] buffer_busy;
  logic [WbDepth-1:0] buffer_failed;
  logic buffer_writing;
  line_data_t ram_rdata;
  line_data_t line_new;

  yr_bt_cache_wb #(
      .DEPTH(WbDepth)
  ) u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .table_base_i   (table_base_i),
      .search_seq_i   (b_op_q.seq),
      .search_line_i  (b_op_q.line),
      .search_hit_o   (buffer_hit),
      .search_index_o (buffer_index),
      .probe_index_i  (d_q.buffer_index),
      .probe_data_o   (buffer_probe_data),
      .copy_index_i   (c_q.buffer_index),
      .copy_data_o    (buffer_copy_data),
      .busy_o         (buffer_busy),
      .failed_o       (buffer_failed),
      .writing_o      (buffer_writing),
      .alloc_valid_i  (c_valid_q && (c_q.evict || c_q.around)),
      .alloc_index_i  (c_q.evict_index),
      .alloc_seq_i    (alloc_seq),
      .alloc_line_i   (alloc_line),
      .alloc_slot_i   (alloc_slot),
      .load_valid_i   (d_valid_q && (d_q.evict || d_q.around)),
      .load_index_i   (d_q.evict_index),
      .load_data_i    (d_q.around ? line_new : ram_rdata),
      .drop_valid_i   (c_valid_q && c_q.drop_buffer),
      .drop_index_i   (c_q.buffer_index),
      .walk_active_i  (walk_active_i),
      .walk_seq_i     (walk_seq_i),
      .query_seq_i    (wb_query_seq_i),
      .pending_o      (wb_pending_o),
      .fault_o        (wb_fault_o),
      .fault_seq_o    (wb_fault_seq_o),
      .wb_req_valid_o (wb_req_valid_o),
      .wb_req_o       (wb_req_o),
      .wb_req_ready_i (wb_req_ready_i),
      .wb_beat_valid_o(wb_beat_valid_o),
      .wb_beat_o      (wb_beat_o),
      .wb_beat_ready_i(wb_beat_ready_i),
      .wb_rsp_valid_i (wb_rsp_valid_i),
      .wb_rsp_i       (wb_rsp_i)
  );

  // Decide what the operation does
  action_t action;
  logic victim_stuck;

  // A dirty victim can leave only through its own tenant's entry
  assign victim_stuck = victim_dirty && buffer_busy[victim_tag.tenant];

  always_comb begin
    action = '0;
    action.op = b_op_q;
    action.set = b_set_q;
    action.way = hit_way;
    action.buffer_index = buffer_index;
    action.evict_index = victim_tag.tenant;
    action.victim_tag = victim_tag;
    if (b_op_q.kind == KIND_PROBE) begin
      action.probe = 1'b1;
      if (b_op_q.invalidate) begin
        action.drop = hit;
        action.drop_buffer = buffer_hit;
        action.probe_hit = hit;
      end else if (hit) begin
        action.ram_read  = 1'b1;
        action.probe_hit = 1'b1;
      end else if (buffer_hit) begin
        action.from_buffer = 1'b1;
        action.probe_hit   = 1'b1;
      end
    end else if (b_op_q.kind == KIND_TOUCH) begin
      // Start a fill only when the line is missing and the miss register is free; a touch that
      // meets a running miss waits for it instead of parking like a client
      if (hit) begin
        action.touch_done = 1'b1;
      end else if (miss_state_q == MISS_IDLE) begin
        action.start_miss  = 1'b1;
        action.from_buffer = buffer_hit;
        action.touch_done  = 1'b1;
      end
    end else if (hit) begin
      action.ram_read = 1'b1;
      action.ram_write = b_op_q.write;
      action.mark_dirty = b_op_q.write;
      action.respond = 1'b1;
      action.install_done = (b_op_q.kind == KIND_INSTALL);
    end else if (b_op_q.kind == KIND_INSTALL) begin
      if (miss_err_q || miss_cancel_q) begin
        action.respond = 1'b1;
        action.from_miss = 1'b1;
        action.install_done = 1'b1;
      end else if (victim_stuck && !b_op_q.write) begin
        action.respond = 1'b1;
        action.from_miss = 1'b1;
        action.install_done = 1'b1;
      end else if (victim_stuck && buffer_failed[miss_tenant_q]) begin
        // Refuse the write rather than wait, because a failed line leaves only at a FREE that may
        // itself wait for this command
        action.respond = 1'b1;
        action.from_miss = 1'b1;
        action.refuse = 1'b1;
        action.install_done = 1'b1;
      end else if (victim_stuck && !buffer_busy[miss_tenant_q]) begin
        // Write the line around the cache through the writer's own entry, so that another
        // tenant's line in the buffer never holds up this write
        action.respond = 1'b1;
        action.from_miss = 1'b1;
        action.around = 1'b1;
        action.evict_index = miss_tenant_q;
        action.install_done = 1'b1;
      end else if (victim_stuck) begin
        action.install_blocked = 1'b1;
      end else begin
        action.way = victim_way;
        action.allocate = 1'b1;
        action.evict = victim_dirty;
        action.ram_read = victim_dirty;
        action.ram_write = 1'b1;
        action.respond = 1'b1;
        action.from_miss = 1'b1;
        action.install_done = 1'b1;
      end
    end else if (miss_state_q == MISS_IDLE) begin
      action.start_miss  = 1'b1;
      action.from_buffer = buffer_hit;
    end else begin
      action.park = 1'b1;
    end

    // Install a touched line without an answer
    if (b_op_q.touch) action.respond = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) c_q <= action;
    if (c_valid_q) begin
      d_q <= '{
          client: c_q.op.client,
          write: c_q.op.write,
          entry: c_q.op.entry,
          page: c_q.op.page,
          set: c_q.set,
          way: c_q.way,
          ram_read: c_q.ram_read,
          ram_write: c_q.ram_write,
          evict: c_q.evict,
          around: c_q.around,
          evict_index: c_q.evict_index,
          respond: c_q.respond,
          probe: c_q.probe,
          probe_hit: c_q.probe_hit,
          from_buffer: c_q.from_buffer,
          buffer_index: c_q.buffer_index,
          from_miss: c_q.from_miss,
          refuse: c_q.refuse
      };
    end
  end

  // Read line data after the lookup and write it one stage later
  line_data_t line_base;
  logic ram_req;
  logic ram_write;
  logic [LineAddrW-1:0] ram_addr;

  assign line_base = d_q.from_miss ? miss_data_q : ram_rdata;
  assign line_new  = d_q.write ? put_entry(line_base, d_q.entry, d_q.page) : line_base;
  assign ram_write = d_valid_q && d_q.ram_write;
  assign ram_req   = ram_write || (c_valid_q && c_q.ram_read);
  assign ram_addr  = ram_write ? {d_q.set, d_q.way} : c_index;

  yr_ram_1p #(
      .WIDTH(BT_LINE_BITS),
      .DEPTH(BT_LINES)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(line_new),
      .rdata_o(ram_rdata)
  );

  // Answer probes straight from the RAM or the buffer
  assign probe_rsp_valid_o = d_valid_q && d_q.probe;
  always_comb begin
    probe_rsp_o.hit = d_q.probe_hit;
    if (d_q.from_buffer) begin
      probe_rsp_o.data = buffer_probe_data;
    end else if (d_q.ram_read) begin
      probe_rsp_o.data = ram_rdata;
    end else begin
      probe_rsp_o.data = '0;
    end
  end

  // Keep one miss: read the line, or take it from the buffer, then install it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_state_q  <= MISS_IDLE;
      miss_err_q    <= 1'b0;
      miss_cancel_q <= 1'b0;
    end else begin
      unique case (miss_state_q)
        MISS_IDLE: begin
          if (c_valid_q && c_q.start_miss) begin
            miss_err_q <= 1'b0;
            miss_cancel_q <= 1'b0;
            miss_state_q <= (c_q.from_buffer || c_q.op.no_fill) ? MISS_READY : MISS_READ;
          end
        end
        MISS_READ: if (fill_req_ready_i) miss_state_q <= MISS_WAIT;
        MISS_WAIT: begin
          if (fill_word_valid_i) begin
            miss_err_q   <= fill_word_i.err;
            miss_state_q <= MISS_READY;
          end
        end
        MISS_READY: if (install_grant) miss_state_q <= MISS_ISSUED;
        MISS_ISSUED: begin
          if (c_valid_q && c_q.install_blocked) begin
            miss_state_q <= MISS_BLOCKED;
          end else if (c_valid_q && c_q.install_done) begin
            miss_state_q <= MISS_IDLE;
          end
        end
        MISS_BLOCKED: begin
          if (!buffer_busy[miss_tenant_q] || buffer_failed[miss_tenant_q]) begin
            miss_state_q <= MISS_READY;
          end
        end
        default: miss_state_q <= MISS_IDLE;
      endcase

      // An invalidation of the missing line keeps the fill out of the cache
      if (c_valid_q && c_q.probe && c_q.op.invalidate &&
          (miss_state_q != MISS_IDLE) && (miss_op_q.seq == c_q.op.seq) &&
          (miss_op_q.line == c_q.op.line)) begin
        miss_cancel_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((miss_state_q == MISS_IDLE) && c_valid_q && c_q.start_miss) begin
      miss_op_q <= c_q.op;
      miss_tenant_q <= seq_tenant_i[c_q.op.seq];
      fill_addr_q <= table_base_i + addr_t'({c_q.op.slot, c_q.op.line, OffsetW'(0)});
      if (c_q.from_buffer) begin
        miss_data_q <= buffer_copy_data;
      end else begin
        miss_data_q <= '0;
      end
    end
    if ((miss_state_q == MISS_WAIT) && fill_word_valid_i) begin
      miss_data_q <= fill_word_i.data[BT_LINE_BITS-1:0];
    end
  end

  assign fill_req_valid_o  = (miss_state_q == MISS_READ);
  assign fill_req_o        = '{addr: fill_addr_q, beats_m1: '0};
  assign fill_word_ready_o = run_q && (miss_state_q == MISS_WAIT);

  logic unused_fill_bits;
  assign unused_fill_bits = ^{fill_word_i.data[ROB_WORD_W-1:BT_LINE_BITS], fill_word_i.last,
                              fill_word_i.beats_m1};

  // Report a touch's failed fill, which no client answer carries
  logic touch_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_fault_q <= 1'b0;
    end else begin
      touch_fault_q <= fill_word_valid_i && fill_word_ready_o && fill_word_i.err && miss_op_q.touch;
    end
  end

  assign touch_fault_o = touch_fault_q;

  // Take a touch while none is held, and drop it when its sequence is invalidated
  assign touch_drop = probe_valid_i && probe_ready_o && probe_i.invalidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_pending_q <= 1'b0;
      touch_issued_q  <= 1'b0;
    end else if (touch_pending_q) begin
      if (touch_drop && (probe_i.seq == touch_q.seq)) begin
        touch_pending_q <= 1'b0;
        touch_issued_q  <= 1'b0;
      end else if (touch_issued_q && c_valid_q && (c_q.op.kind == KIND_TOUCH)) begin
        touch_pending_q <= !c_q.touch_done;
        touch_issued_q  <= 1'b0;
      end else if (rr_accept && rr_grant[TouchPort]) begin
        touch_issued_q <= 1'b1;
      end
    end else if (run_q && touch_valid_i && !(touch_drop && (probe_i.seq == touch_i.seq))) begin
      touch_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!touch_pending_q && touch_valid_i) touch_q <= touch_i;
  end

  // Report traffic that no client waits for
  assign busy_o = buffer_writing || touch_pending_q || (miss_state_q != MISS_IDLE);

  // Mark clients accepted, parked behind the miss, or answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      parked_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (req_valid_i[c] && req_ready_o[c]) begin
          busy_q[c] <= 1'b1;
        end else if (rsp_valid_o[c] && rsp_ready_i[c]) begin
          busy_q[c] <= 1'b0;
        end
        if (rr_accept && rr_grant[c] && busy_q[c]) begin
          parked_q[c] <= 1'b0;
        end else if (c_valid_q && c_q.park && (c_q.op.client == client_t'(c))) begin
          parked_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (req_valid_i[c] && req_ready_o[c]) begin
        held_req_q[c] <= req_i[c];
      end
    end
  end

  // Hold one response per client and share the bus
  logic [NUM_CLIENTS-1:0] rsp_pending_q;
  bt_rsp_t [NUM_CLIENTS-1:0] rsp_data_q;
  logic rsp_lock_q;
  client_t rsp_lock_index_q;
  client_t rsp_index;
  bt_rsp_t answer;

  assign answer.page = d_q.write ? d_q.page : line_base[d_q.entry*PAGE_W+:PAGE_W];
  assign answer.err  = d_q.from_miss && (miss_err_q || d_q.refuse);

  always_comb begin
    rsp_index = rsp_lock_index_q;
    if (!rsp_lock_q) begin
      for (int c = NUM_CLIENTS - 1; c >= 0; c--) begin
        if (rsp_pending_q[c]) rsp_index = client_t'(c);
      end
    end
  end

  always_comb begin
    rsp_valid_o = '0;
    rsp_valid_o[rsp_index] = rsp_pending_q[rsp_index];
  end
  assign rsp_o = rsp_data_q[rsp_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pending_q <= '0;
      rsp_lock_q <= 1'b0;
      rsp_lock_index_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (d_valid_q && d_q.respond && (d_q.client == client_t'(c))) begin
          rsp_pending_q[c] <= 1'b1;
        end else if (rsp_valid_o[c] && rsp_ready_i[c]) begin
          rsp_pending_q[c] <= 1'b0;
        end
      end
      rsp_lock_q <= |(rsp_valid_o & ~rsp_ready_i);
      rsp_lock_index_q <= rsp_index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q && d_q.respond) begin
      rsp_data_q[d_q.client] <= answer;
    end
  end

  // Check
  logic [1:0] probes_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probes_out_q <= '0;
    end else begin
      probes_out_q <= probes_out_q + 2'(probe_valid_i && probe_ready_o) - 2'(probe_rsp_valid_o);
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    `YR_ASSERT_STABLE(a_req_stable, req_valid_i[c], req_ready_o[c], req_i[c])
    `YR_ASSERT_STABLE(a_rsp_stable, rsp_valid_o[c], rsp_ready_i[c], rsp_o)
  end

  `YR_ASSERT_STABLE(a_probe_stable, probe_valid_i, probe_ready_o, probe_i)
  `YR_ASSERT_STABLE(a_fill_stable, fill_req_valid_o, fill_req_ready_i, fill_req_o)
  `YR_ASSERT_NEVER(a_accept_busy, |(req_ready_o & busy_q))
  `YR_ASSERT_NEVER(a_rsp_owed, |(rsp_valid_o & ~busy_q))
  `YR_ASSERT_NEVER(a_rsp_once, d_valid_q && d_q.respond && rsp_pending_q[d_q.client])
  `YR_ASSERT_NEVER(a_probe_rsp_owed, probe_rsp_valid_o && (probes_out_q == '0))
  `YR_ASSERT_NEVER(a_issue_spacing, b_valid_q && issue)
  `YR_ASSERT_NEVER(a_ram_port, ram_write && c_valid_q && c_q.ram_read)
  `YR_ASSERT_NEVER(a_read_valid_line, c_valid_q && c_q.ram_read && !c_line_valid)
  `YR_ASSERT_NEVER(a_around_write, c_valid_q && c_q.around && !c_q.op.write)
  `YR_ASSERT_NEVER(a_install_hit, b_valid_q && (b_op_q.kind == KIND_INSTALL) && hit)
  `YR_ASSERT_NEVER(a_fill_word_expected, fill_word_valid_i && (miss_state_q != MISS_WAIT))
  `YR_ASSERT_NEVER(a_fill_one_beat, fill_word_valid_i && (fill_word_i.beats_m1 != '0))
  `YR_ASSERT_KNOWN(a_req_known, req_valid_i)
  `YR_ASSERT_KNOWN(a_touch_known, touch_valid_i)
  `YR_ASSERT_NEVER(a_touch_answered, c_valid_q && c_q.respond && c_q.op.touch)
  `YR_ASSERT_NEVER(a_touch_parked, c_valid_q && c_q.park && c_q.op.touch)
  `YR_ASSERT_NEVER(a_touch_no_fill, c_valid_q && c_q.start_miss && c_q.op.touch && c_q.op.no_fill)
  `YR_ASSERT_NEVER(a_touch_busy_miss, rr_accept && rr_grant[TouchPort] && (miss_state_q != MISS_IDLE))
  `YR_ASSERT_KNOWN(a_probe_known, probe_valid_i)

  // Follow an install that leaves its stuck victim in place until the tags have been updated
  logic stuck_q;
  logic stuck_late_q;
  logic [LineAddrW-1:0] stuck_index_q;
  logic [LineAddrW-1:0] stuck_index_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q <= 1'b0;
      stuck_late_q <= 1'b0;
    end else begin
      stuck_q <= b_valid_q && (b_op_q.kind == KIND_INSTALL) && !hit && victim_stuck;
      stuck_late_q <= stuck_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stuck_index_q <= {b_set_q, victim_way};
    stuck_index_late_q <= stuck_index_q;
  end

  `YR_ASSERT_NEVER(a_dirty_evicted, c_valid_q && c_q.allocate && c_line_valid &&
                                    u_tags.line_dirty_q[c_index] && !c_q.evict)
  `YR_ASSERT_NEVER(a_drop_by_invalidate, c_valid_q && c_q.drop && !(c_q.probe && c_q.op.invalidate))
  `YR_ASSERT_NEVER(a_stuck_victim_dirty, stuck_late_q && !(u_tags.line_valid_q[stuck_index_late_q] &&
                                                           u_tags.line_dirty_q[stuck_index_late_q]))

endmodule
