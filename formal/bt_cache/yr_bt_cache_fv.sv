// Block-table cache proof

module yr_bt_cache_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t                  table_base_i,
    input tenant_t [NUM_SEQS-1:0] seq_tenant_i,

    input logic    req_valid_i,
    input bt_req_t req_i,
    input logic    rsp_ready_i,

    input logic          probe_valid_i,
    input bt_probe_req_t probe_i,
    input logic          walk_active_i,
    input seq_t          walk_seq_i,
    input seq_t          wb_query_seq_i,

    input logic     fill_req_ready_i,
    input logic     fill_word_valid_i,
    input rd_word_t fill_word_i,

    input logic    wb_req_ready_i,
    input logic    wb_beat_ready_i,
    input logic    wb_rsp_valid_i,
    input wr_rsp_t wb_rsp_i,

    input seq_t                     chosen_seq_i,
    input logic [BT_LINE_IDX_W-1:0] chosen_line_i,
    input slot_t                    chosen_slot_i,
    input logic [BT_LINE_BITS-1:0]  memory_i
);
  localparam int unsigned Depth = NUM_TENANTS;
  localparam int unsigned IndexW = TENANT_W;
  localparam int unsigned OffsetW = $clog2(BEAT_BYTES);
  localparam int unsigned EntryW = $clog2(BT_LINE_ENTRIES);
  localparam int unsigned LineAddrW = $clog2(BT_LINES);
  localparam int unsigned WayW = $clog2(BT_WAYS);

  // Entry states of the buffer, in its own encoding
  localparam logic [2:0] EntryFree = 3'd0;
  localparam logic [2:0] EntryLoad = 3'd1;
  localparam logic [2:0] EntrySend = 3'd3;

  logic [1:0] req_ready_both;
  logic [1:0] rsp_valid_both;
  logic req_ready;
  logic rsp_valid;
  bt_rsp_t rsp;
  logic probe_ready;
  logic probe_rsp_valid;
  bt_probe_rsp_t probe_rsp;
  logic wb_pending;
  logic wb_fault;
  seq_t wb_fault_seq;
  logic busy;
  logic fill_req_valid;
  rd_req_t fill_req;
  logic fill_word_ready;
  logic wb_req_valid;
  wr_req_t wb_req;
  logic wb_beat_valid;
  wr_beat_t wb_beat;

  // Drive one client and leave the second idle, since the cache's client index needs two
  assign req_ready = req_ready_both[0];
  assign rsp_valid = rsp_valid_both[0];

  yr_bt_cache #(
      .NUM_CLIENTS(2)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .table_base_i     (table_base_i),
      .seq_tenant_i     (seq_tenant_i),
      .req_valid_i      ({1'b0, req_valid_i}),
      .req_i            ({req_i, req_i}),
      .req_ready_o      (req_ready_both),
      .rsp_valid_o      (rsp_valid_both),
      .rsp_o            (rsp),
      .rsp_ready_i      ({1'b1, rsp_ready_i}),
      .probe_valid_i    (probe_valid_i),
      .probe_i          (probe_i),
      .probe_ready_o    (probe_ready),
      .probe_rsp_valid_o(probe_rsp_valid),
      .probe_rsp_o      (probe_rsp),
      .walk_active_i    (walk_active_i),
      .walk_seq_i       (walk_seq_i),
      .wb_query_seq_i   (wb_query_seq_i),
      .wb_pending_o     (wb_pending),
      .wb_fault_o       (wb_fault),
      .wb_fault_seq_o   (wb_fault_seq),
      .busy_o           (busy),
      .fill_req_valid_o (fill_req_valid),
      .fill_req_o       (fill_req),
      .fill_req_ready_i (fill_req_ready_i),
      .fill_word_valid_i(fill_word_valid_i),
      .fill_word_i      (fill_word_i),
      .fill_word_ready_o(fill_word_ready),
      .wb_req_valid_o   (wb_req_valid),
      .wb_req_o         (wb_req),
      .wb_req_ready_i   (wb_req_ready_i),
      .wb_beat_valid_o  (wb_beat_valid),
      .wb_beat_o        (wb_beat),
      .wb_beat_ready_i  (wb_beat_ready_i),
      .wb_rsp_valid_i   (wb_rsp_valid_i),
      .wb_rsp_i         (wb_rsp_i)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Keep the settings, the chosen line and every request offered but not taken
  addr_t base_q;
  tenant_t [NUM_SEQS-1:0] seq_tenant_q;
  seq_t seq_q;
  logic [BT_LINE_IDX_W-1:0] line_q;
  slot_t slot_q;
  logic req_wait_q;
  bt_req_t req_last_q;
  logic probe_wait_q;
  bt_probe_req_t probe_last_q;
  bt_req_t held_q;
  logic fill_open_q;
  addr_t line_addr;

  assign line_addr = base_q + addr_t'({slot_q, line_q, OffsetW'(0)});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q <= table_base_i;
      seq_tenant_q <= seq_tenant_i;
      seq_q <= chosen_seq_i;
      line_q <= chosen_line_i;
      slot_q <= chosen_slot_i;
      req_wait_q <= 1'b0;
      probe_wait_q <= 1'b0;
      fill_open_q <= 1'b0;
    end else begin
      req_wait_q <= req_valid_i && !req_ready;
      req_last_q <= req_i;
      probe_wait_q <= probe_valid_i && !probe_ready;
      probe_last_q <= probe_i;
      if (req_valid_i && req_ready) held_q <= req_i;
      if (fill_req_valid && fill_req_ready_i) fill_open_q <= 1'b1;
      if (fill_word_valid_i && fill_word_ready) fill_open_q <= 1'b0;
    end
  end

  // Model memory at the chosen line's address, and the writes on their way to it
  logic [BT_LINE_BITS-1:0] memory_q;
  logic [Depth-1:0] beat_done_q;
  addr_t write_addr_q[Depth];
  logic [BT_LINE_BITS-1:0] write_data_q[Depth];
  logic [IndexW-1:0] rsp_index;

  assign rsp_index = wb_rsp_i.cookie[IndexW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      memory_q <= memory_i;
      beat_done_q <= '0;
    end else begin
      if (wb_req_valid && wb_req_ready_i) write_addr_q[u_dut.u_wb.send_index_q] <= wb_req.addr;
      if (wb_beat_valid && wb_beat_ready_i) begin
        beat_done_q[u_dut.u_wb.send_index_q] <= 1'b1;
        write_data_q[u_dut.u_wb.send_index_q] <= wb_beat.data[BT_LINE_BITS-1:0];
      end
      if (u_dut.u_wb.send_start) beat_done_q[u_dut.u_wb.send_pick] <= 1'b0;
      if (wb_rsp_valid_i && !wb_rsp_i.err && write_addr_q[rsp_index] == line_addr) begin
        memory_q <= write_data_q[rsp_index];
      end
    end
  end

  // Follow the chosen line as the client has written it, until a probe invalidates it
  logic tracked_q;
  logic [BT_LINE_BITS-1:0] value_q;
  logic [BT_LINE_BITS-1:0] written_q;
  logic held_chosen;
  logic line_written;
  logic line_answered;
  logic line_dropped;

  assign held_chosen = held_q.seq == seq_q && held_q.block[BLOCK_W-1:EntryW] == line_q;
  assign line_written = u_dut.d_valid_q && u_dut.d_q.respond && u_dut.d_q.write
      && !u_dut.answer.err && held_chosen;
  assign line_answered = u_dut.d_valid_q && u_dut.d_q.respond && !u_dut.d_q.write
      && !u_dut.answer.err && held_chosen;
  assign line_dropped = probe_valid_i && probe_ready && probe_i.invalidate
      && probe_i.seq == seq_q && probe_i.line == line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_q <= 1'b1;
      value_q <= memory_i;
      written_q <= '0;
    end else begin
      if (line_written) begin
        value_q[u_dut.d_q.entry*PAGE_W+:PAGE_W] <= u_dut.d_q.page;
        written_q[u_dut.d_q.entry*PAGE_W+:PAGE_W] <= '1;
      end
      if (line_dropped) tracked_q <= 1'b0;
    end
  end

  // Constrain the clients, the walk, the read path and the write port: each sequence has one
  // table slot and no other sequence shares it, a line is claimed fresh only before its first
  // write, a fill answers its own request once with one
  // beat, and a B comes once per write after its beat
  always_comb begin
    if (rst_ni) begin
      assume (table_base_i == base_q && seq_tenant_i == seq_tenant_q);
      if (req_wait_q) assume (req_valid_i && req_i == req_last_q);
      if (probe_wait_q) assume (probe_valid_i && probe_i == probe_last_q);
      if (req_valid_i) begin
        assume ((req_i.seq == seq_q) == (req_i.slot == slot_q));
        if (req_i.no_fill && req_i.seq == seq_q && req_i.block[BLOCK_W-1:EntryW] == line_q) begin
          assume (written_q == '0);
        end
      end
      if (fill_word_valid_i) begin
        assume (fill_open_q && fill_word_i.beats_m1 == '0);
        if (u_dut.fill_addr_q == line_addr) begin
          assume (fill_word_i.data[BT_LINE_BITS-1:0] == memory_q);
        end
      end
      if (wb_rsp_valid_i) begin
        assume (wb_rsp_i.cookie < WR_COOKIE_W'(Depth)
                && 3'(u_dut.u_wb.state_q[rsp_index]) == EntrySend && beat_done_q[rsp_index]);
      end
    end
  end

  // Find the line in the cache and in the buffer
  logic [BT_SET_W-1:0] line_set;
  logic cached;
  logic dirty;
  logic [LineAddrW-1:0] cached_index;
  logic buffered;
  logic loading;
  logic [BT_LINE_BITS-1:0] buffer_data;
  logic installing;

  assign line_set = line_q[BT_SET_W-1:0] ^ seq_q[BT_SET_W-1:0];

  logic [BT_WAYS-1:0] way_match;

  for (genvar w = 0; w < BT_WAYS; w++) begin : g_way
    assign way_match[w] = u_dut.u_tags.line_valid_q[{line_set, WayW'(w)}]
        && u_dut.u_tags.g_way[w].tag_q[line_set].seq == seq_q
        && u_dut.u_tags.g_way[w].tag_q[line_set].line_high == line_q[BT_LINE_IDX_W-1];
  end

  always_comb begin
    cached = 1'b0;
    cached_index = '0;
    for (int w = 0; w < BT_WAYS; w++) begin
      if (way_match[w]) begin
        cached = 1'b1;
        cached_index = {line_set, WayW'(w)};
      end
    end
    dirty = u_dut.u_tags.line_dirty_q[cached_index];
    buffered = 1'b0;
    loading = 1'b0;
    buffer_data = '0;
    for (int i = 0; i < Depth; i++) begin
      if (3'(u_dut.u_wb.state_q[i]) != EntryFree && u_dut.u_wb.newest_q[i]
          && u_dut.u_wb.seq_q[i] == seq_q && u_dut.u_wb.line_q[i] == line_q) begin
        if (3'(u_dut.u_wb.state_q[i]) == EntryLoad) loading = 1'b1;
        buffered = 1'b1;
        buffer_data = u_dut.u_wb.data_q[i];
      end
    end
    installing = u_dut.d_valid_q && u_dut.d_q.from_miss && u_dut.d_q.ram_write
        && {u_dut.d_q.set, u_dut.d_q.way} == cached_index;
  end

  // Compare the entries written so far, since the others are undefined after a line claimed fresh
  function automatic logic same(logic [BT_LINE_BITS-1:0] data);
    return (data & written_q) == (value_q & written_q);
  endfunction

  // Check that the newest value is always in the cache, the buffer or memory, and that reads of
  // the line return it
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q && tracked_q) begin
      if (!loading && !installing) begin
        if (cached) begin
          line_cached : assert (same(u_dut.u_data.g_flops.storage_q[cached_index]));
          if (!dirty) begin
            line_clean : assert (buffered ? same(buffer_data) : same(memory_q));
          end
        end else begin
          line_below : assert (buffered ? same(buffer_data) : same(memory_q));
        end
      end
      if (line_answered) begin
        line_read : assert (written_q[u_dut.d_q.entry*PAGE_W] == 1'b0
                           || u_dut.answer.page == value_q[u_dut.d_q.entry*PAGE_W+:PAGE_W]);
      end
    end
  end

endmodule
