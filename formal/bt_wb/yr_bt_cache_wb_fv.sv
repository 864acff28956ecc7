// Block-table write-back buffer proof

module yr_bt_cache_wb_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t                    table_base_i,
    input seq_t                     search_seq_i,
    input logic [BT_LINE_IDX_W-1:0] search_line_i,

    input logic                      alloc_valid_i,
    input logic  [     TENANT_W-1:0] alloc_index_i,
    input seq_t                      alloc_seq_i,
    input logic  [BT_LINE_IDX_W-1:0] alloc_line_i,
    input slot_t                     alloc_slot_i,
    input logic                      load_valid_i,
    input logic  [     TENANT_W-1:0] load_index_i,
    input logic  [ BT_LINE_BITS-1:0] load_data_i,
    input logic                      drop_valid_i,
    input logic  [     TENANT_W-1:0] drop_index_i,

    input logic walk_active_i,
    input seq_t walk_seq_i,
    input seq_t query_seq_i,

    input logic    wb_req_ready_i,
    input logic    wb_beat_ready_i,
    input logic    wb_rsp_valid_i,
    input wr_rsp_t wb_rsp_i,

    input logic [TENANT_W-1:0] chosen_i
);
  localparam int unsigned Depth = NUM_TENANTS;
  localparam int unsigned IndexW = TENANT_W;
  localparam int unsigned OffsetW = $clog2(BEAT_BYTES);

  // Entry states of the buffer, in its own encoding
  localparam logic [2:0] EntryLoad = 3'd1;
  localparam logic [2:0] EntrySend = 3'd3;
  localparam logic [2:0] EntryHeld = 3'd4;

  logic [IndexW-1:0] chosen_q;
  logic search_hit;
  logic [IndexW-1:0] search_index;
  logic [BT_LINE_BITS-1:0] probe_data;
  logic [BT_LINE_BITS-1:0] copy_data;
  logic [Depth-1:0] busy;
  logic [Depth-1:0] failed;
  logic writing;
  logic pending;
  logic fault;
  seq_t fault_seq;
  logic wb_req_valid;
  wr_req_t wb_req;
  logic wb_beat_valid;
  wr_beat_t wb_beat;

  yr_bt_cache_wb u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .table_base_i(table_base_i),
      .search_seq_i(search_seq_i),
      .search_line_i(search_line_i),
      .search_hit_o(search_hit),
      .search_index_o(search_index),
      .probe_index_i(chosen_q),
      .probe_data_o(probe_data),
      .copy_index_i(chosen_q),
      .copy_data_o(copy_data),
      .busy_o(busy),
      .failed_o(failed),
      .writing_o(writing),
      .alloc_valid_i(alloc_valid_i),
      .alloc_index_i(alloc_index_i),
      .alloc_seq_i(alloc_seq_i),
      .alloc_line_i(alloc_line_i),
      .alloc_slot_i(alloc_slot_i),
      .load_valid_i(load_valid_i),
      .load_index_i(load_index_i),
      .load_data_i(load_data_i),
      .drop_valid_i(drop_valid_i),
      .drop_index_i(drop_index_i),
      .walk_active_i(walk_active_i),
      .walk_seq_i(walk_seq_i),
      .query_seq_i(query_seq_i),
      .pending_o(pending),
      .fault_o(fault),
      .fault_seq_o(fault_seq),
      .wb_req_valid_o(wb_req_valid),
      .wb_req_o(wb_req),
      .wb_req_ready_i(wb_req_ready_i),
      .wb_beat_valid_o(wb_beat_valid),
      .wb_beat_o(wb_beat),
      .wb_beat_ready_i(wb_beat_ready_i),
      .wb_rsp_valid_i(wb_rsp_valid_i),
      .wb_rsp_i(wb_rsp_i)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Follow the line loaded into one entry chosen by the solver, until memory holds it or a newer
  // copy replaces it
  logic held_q;
  logic beat_sent_q;
  addr_t base_q;
  seq_t seq_q;
  logic [BT_LINE_IDX_W-1:0] line_q;
  slot_t slot_q;
  logic [BT_LINE_BITS-1:0] data_q;
  logic [Depth-1:0] load_due_q;
  logic [Depth-1:0] beat_done_q;
  logic chosen_rsp;
  logic chosen_drop;
  logic [IndexW-1:0] rsp_index;

  assign rsp_index = wb_rsp_i.cookie[IndexW-1:0];
  assign chosen_rsp = wb_rsp_valid_i && rsp_index == chosen_q;
  assign chosen_drop = drop_valid_i && drop_index_i == chosen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chosen_q <= chosen_i;
      base_q <= table_base_i;
      held_q <= 1'b0;
      beat_sent_q <= 1'b0;
      load_due_q <= '0;
      beat_done_q <= '0;
    end else begin
      load_due_q <= '0;
      if (alloc_valid_i) load_due_q[alloc_index_i] <= 1'b1;

      if (wb_beat_valid && wb_beat_ready_i) beat_done_q[u_dut.send_index_q] <= 1'b1;
      if (u_dut.send_start) beat_done_q[u_dut.send_pick] <= 1'b0;

      if (load_valid_i && load_index_i == chosen_q) begin
        held_q <= u_dut.newest_q[chosen_q] && !chosen_drop;
        seq_q <= u_dut.seq_q[chosen_q];
        line_q <= u_dut.line_q[chosen_q];
        slot_q <= u_dut.slot_q[chosen_q];
        data_q <= load_data_i;
      end
      if (held_q && ((chosen_rsp && !wb_rsp_i.err) || chosen_drop)) begin
        held_q <= 1'b0;
      end
    end
  end

  // Constrain the cache and the write port: an entry is taken only when free and with no copy of
  // its line left, its data follows the tag by one cycle, a drop names the newest copy, and a B
  // comes once per write after its beat
  always_comb begin
    if (rst_ni) begin
      assume (table_base_i == base_q);
      if (alloc_valid_i) begin
        assume (!busy[alloc_index_i] && !u_dut.alloc_match);
      end
      assume (load_valid_i == (load_due_q != '0));
      if (load_valid_i) assume (load_due_q[load_index_i]);
      if (drop_valid_i) begin
        assume (busy[drop_index_i] && u_dut.newest_q[drop_index_i]
                && !(alloc_valid_i && alloc_index_i == drop_index_i));
      end
      if (wb_rsp_valid_i) begin
        assume (wb_rsp_i.cookie < WR_COOKIE_W'(Depth)
                && 3'(u_dut.state_q[rsp_index]) == EntrySend && beat_done_q[rsp_index]);
      end
    end
  end

  // Check that the line stays, unchanged and found, and that its write-back carries it
  logic [AXI_ADDR_W-1:0] line_addr;

  logic [Depth-1:0] other_copy;

  assign line_addr = base_q + addr_t'({slot_q, line_q, OffsetW'(0)});

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      other_copy[i] = IndexW'(i) != chosen_q && busy[i] && u_dut.seq_q[i] == seq_q
          && u_dut.line_q[i] == line_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q && u_dut.send_state_q != '0) begin
      send_one : assert (3'(u_dut.state_q[u_dut.send_index_q]) == EntrySend
                         && !beat_done_q[u_dut.send_index_q]);
    end
    if (rst_ni && !init_q && held_q) begin
      line_kept : assert (busy[chosen_q] && u_dut.newest_q[chosen_q]
                          && 3'(u_dut.state_q[chosen_q]) != EntryLoad
                          && 3'(u_dut.state_q[chosen_q]) != EntryHeld
                          && u_dut.seq_q[chosen_q] == seq_q && u_dut.line_q[chosen_q] == line_q
                          && u_dut.slot_q[chosen_q] == slot_q && u_dut.data_q[chosen_q] == data_q);
      one_copy : assert (other_copy == '0);
      if (search_seq_i == seq_q && search_line_i == line_q) begin
        line_found : assert (search_hit && search_index == chosen_q && copy_data == data_q);
      end
      if (u_dut.send_state_q != '0 && u_dut.send_index_q == chosen_q) begin
        line_sending : assert (3'(u_dut.state_q[chosen_q]) == EntrySend
                               && (u_dut.send_state_q == 2'd1 || u_dut.send_addr_q == line_addr));
      end
      if (wb_req_valid && u_dut.send_index_q == chosen_q) begin
        line_address : assert (wb_req.addr == line_addr && wb_req.beats_m1 == '0
                               && wb_req.cookie == WR_COOKIE_W'(chosen_q));
      end
      if (wb_beat_valid && u_dut.send_index_q == chosen_q) begin
        line_data : assert (wb_beat.data == AXI_DATA_W'(data_q) && wb_beat.last);
      end
    end
  end

endmodule
