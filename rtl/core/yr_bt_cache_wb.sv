// Block-table write-back buffer

`include "yr_assert.svh"

module yr_bt_cache_wb
  import yr_pkg::*;
#(
    parameter  int unsigned DEPTH  = NUM_TENANTS,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t table_base_i,

    // Newest copy of a line
    input  seq_t                     search_seq_i,
    input  logic [BT_LINE_IDX_W-1:0] search_line_i,
    output logic                     search_hit_o,
    output logic [       IndexW-1:0] search_index_o,

    // Entry data for probes and fills
    input  logic [      IndexW-1:0] probe_index_i,
    output logic [BT_LINE_BITS-1:0] probe_data_o,
    input  logic [      IndexW-1:0] copy_index_i,
    output logic [BT_LINE_BITS-1:0] copy_data_o,

    // Entry of each tenant, taken by its evicted lines, tag first and data one cycle later
    output logic  [        DEPTH-1:0] busy_o,
    output logic  [        DEPTH-1:0] failed_o,
    output logic                      writing_o,
    input  logic                      alloc_valid_i,
    input  logic  [       IndexW-1:0] alloc_index_i,
    input  seq_t                      alloc_seq_i,
    input  logic  [BT_LINE_IDX_W-1:0] alloc_line_i,
    input  slot_t                     alloc_slot_i,
    input  logic                      load_valid_i,
    input  logic  [       IndexW-1:0] load_index_i,
    input  logic  [ BT_LINE_BITS-1:0] load_data_i,

    // Invalidation of the newest copy of a line
    input logic              drop_valid_i,
    input logic [IndexW-1:0] drop_index_i,

    // Walks and sequence release
    input  logic walk_active_i,
    input  seq_t walk_seq_i,
    input  seq_t query_seq_i,
    output logic pending_o,
    output logic fault_o,
    output seq_t fault_seq_o,

    // Write client
    output logic     wb_req_valid_o,
    output wr_req_t  wb_req_o,
    input  logic     wb_req_ready_i,
    output logic     wb_beat_valid_o,
    output wr_beat_t wb_beat_o,
    input  logic     wb_beat_ready_i,
    input  logic     wb_rsp_valid_i,
    input  wr_rsp_t  wb_rsp_i
);

  localparam int unsigned LineW = BT_LINE_IDX_W;
  localparam int unsigned OffsetW = $clog2(BEAT_BYTES);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [LineW-1:0] line_t;

  typedef enum logic [2:0] {
    ENTRY_FREE,
    ENTRY_LOAD,
    ENTRY_WAIT,
    ENTRY_SEND,
    ENTRY_HELD,
    ENTRY_FAILED
  } entry_state_e;

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_ADDR,
    SEND_REQ,
    SEND_BEAT
  } send_state_e;

  entry_state_e [DEPTH-1:0] state_q;
  logic [DEPTH-1:0] newest_q;
  seq_t [DEPTH-1:0] seq_q;
  line_t [DEPTH-1:0] line_q;
  slot_t [DEPTH-1:0] slot_q;
  logic [BT_LINE_BITS-1:0] data_q[DEPTH];

  send_state_e send_state_q;
  index_t send_index_q;
  addr_t send_addr_q;

  // Classify the entries
  logic [DEPTH-1:0] used;
  logic [DEPTH-1:0] walk_owned;
  logic [DEPTH-1:0] search_match;
  logic [DEPTH-1:0] alloc_match;
  logic [DEPTH-1:0] sendable;
  logic [DEPTH-1:0] responded;
  logic [DEPTH-1:0] query_match;
  index_t rsp_index;

  assign rsp_index = wb_rsp_i.cookie[IndexW-1:0];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      used[i] = (state_q[i] != ENTRY_FREE);
      walk_owned[i] = walk_active_i && (seq_q[i] == walk_seq_i);
      search_match[i] = used[i] && newest_q[i] && (seq_q[i] == search_seq_i) &&
                        (line_q[i] == search_line_i);
      alloc_match[i] = used[i] && (seq_q[i] == alloc_seq_i) && (line_q[i] == alloc_line_i);
      sendable[i] = (state_q[i] == ENTRY_WAIT);
      responded[i] = wb_rsp_valid_i && (rsp_index == index_t'(i));
      query_match[i] = used[i] && (seq_q[i] == query_seq_i);
    end
  end

  // Find the newest copy and the next entry to send
  logic   send_any;
  index_t send_pick;

  always_comb begin
    search_hit_o = 1'b0;
    search_index_o = '0;
    send_any = 1'b0;
    send_pick = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (search_match[i]) begin
        search_hit_o   = 1'b1;
        search_index_o = index_t'(i);
      end
      if (sendable[i]) begin
        send_any  = 1'b1;
        send_pick = index_t'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      busy_o[i]   = used[i];
      failed_o[i] = (state_q[i] == ENTRY_FAILED);
    end
  end

  // Count a line from its allocation until its B, but not one held or kept after a failed write
  logic [DEPTH-1:0] in_flight;
  logic writing_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      in_flight[i] = (state_q[i] == ENTRY_LOAD) || (state_q[i] == ENTRY_WAIT) ||
                     (state_q[i] == ENTRY_SEND);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
    end else begin
      writing_q <= alloc_valid_i || (|in_flight);
    end
  end

  assign writing_o = writing_q;

  assign probe_data_o = data_q[probe_index_i];
  assign copy_data_o = data_q[copy_index_i];

  logic send_start;
  assign send_start = (send_state_q == SEND_IDLE) && send_any;

  // Advance entry states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: ENTRY_FREE};
      newest_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (alloc_valid_i && (alloc_index_i == index_t'(i))) begin
          state_q[i]  <= ENTRY_LOAD;
          newest_q[i] <= 1'b1;
        end else begin
          if (drop_valid_i && (drop_index_i == index_t'(i))) begin
            newest_q[i] <= 1'b0;
          end
          if (load_valid_i && (load_index_i == index_t'(i))) begin
            state_q[i] <= ENTRY_WAIT;
          end
          if (send_start && (send_pick == index_t'(i))) begin
            state_q[i] <= ENTRY_SEND;
          end

          // Keep a line whose write failed, because memory now holds an older table line and FREE
          // must still walk this one. It leaves when FREE invalidates its line.
          if (responded[i]) begin
            if (wb_rsp_i.err && newest_q[i] &&
                !(drop_valid_i && (drop_index_i == index_t'(i)))) begin
              state_q[i] <= ENTRY_FAILED;
            end else begin
              state_q[i] <= walk_owned[i] ? ENTRY_HELD : ENTRY_FREE;
            end
          end
          if ((state_q[i] == ENTRY_HELD) && !walk_owned[i]) begin
            state_q[i] <= ENTRY_FREE;
          end
          if ((state_q[i] == ENTRY_FAILED) && !newest_q[i]) begin
            state_q[i] <= ENTRY_FREE;
          end
        end
      end
    end
  end

  // Store entry contents
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (alloc_valid_i && (alloc_index_i == index_t'(i))) begin
        seq_q[i]  <= alloc_seq_i;
        line_q[i] <= alloc_line_i;
        slot_q[i] <= alloc_slot_i;
      end
      if (load_valid_i && (load_index_i == index_t'(i))) begin
        data_q[i] <= load_data_i;
      end
    end
  end

  // Send one entry at a time: pick, form the address, request, beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_state_q <= SEND_IDLE;
      send_index_q <= '0;
    end else begin
      unique case (send_state_q)
        SEND_IDLE: begin
          if (send_any) begin
            send_index_q <= send_pick;
            send_state_q <= SEND_ADDR;
          end
        end
        SEND_ADDR: send_state_q <= SEND_REQ;
        SEND_REQ:  if (wb_req_ready_i) send_state_q <= SEND_BEAT;
        SEND_BEAT: if (wb_beat_ready_i) send_state_q <= SEND_IDLE;
        default:   send_state_q <= SEND_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_state_q == SEND_ADDR) begin
      send_addr_q <= table_base_i + addr_t'({slot_q[send_index_q], line_q[send_index_q],
                                             OffsetW'(0)});
    end
  end

  assign wb_req_valid_o = (send_state_q == SEND_REQ);
  assign wb_req_o = '{addr: send_addr_q, beats_m1: '0, cookie: WR_COOKIE_W'(send_index_q)};
  assign wb_beat_valid_o = (send_state_q == SEND_BEAT);
  assign wb_beat_o = '{data: data_q[send_index_q], strb: '1, last: 1'b1};

  // Report pending write-backs and failed ones
  logic pending_q;
  logic fault_q;
  seq_t fault_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      fault_q   <= 1'b0;
    end else begin
      pending_q <= |query_match;
      fault_q   <= wb_rsp_valid_i && wb_rsp_i.err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_rsp_valid_i) begin
      fault_seq_q <= seq_q[rsp_index];
    end
  end

  assign pending_o   = pending_q;
  assign fault_o     = fault_q;
  assign fault_seq_o = fault_seq_q;

  // Check
  logic [DEPTH-1:0] protected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      protected_q <= '0;
    end else begin
      protected_q <= used & walk_owned;
    end
  end

  `YR_ASSERT_NEVER(a_alloc_free, alloc_valid_i && used[alloc_index_i])
  `YR_ASSERT_NEVER(a_one_copy, alloc_valid_i && (|alloc_match))
  `YR_ASSERT_NEVER(a_load_allocated, load_valid_i && (state_q[load_index_i] != ENTRY_LOAD))
  `YR_ASSERT_NEVER(a_rsp_sent, wb_rsp_valid_i && (state_q[rsp_index] != ENTRY_SEND))
  `YR_ASSERT_NEVER(a_rsp_after_beat,
                   wb_rsp_valid_i && (send_state_q != SEND_IDLE) && (send_index_q == rsp_index))
  `YR_ASSERT_NEVER(a_rsp_cookie, wb_rsp_valid_i && (wb_rsp_i.cookie >= WR_COOKIE_W'(DEPTH)))
  `YR_ASSERT(a_one_newest, $onehot0(search_match))
  `YR_ASSERT_NEVER(a_held_kept, |(protected_q & ~used))
  `YR_ASSERT_STABLE(a_req_stable, wb_req_valid_o, wb_req_ready_i, wb_req_o)
  `YR_ASSERT_STABLE(a_beat_stable, wb_beat_valid_o, wb_beat_ready_i, wb_beat_o)
  `YR_ASSERT_KNOWN(a_rsp_known, wb_rsp_valid_i)
  `YR_ASSERT_NEVER(a_writing_shown,
                   (wb_req_valid_o || wb_beat_valid_o || wb_rsp_valid_i) && !writing_q)

`ifndef SYNTHESIS
  // Keep every line that memory does not yet hold until its B or a newer copy
  for (genvar i = 0; i < DEPTH; i++) begin : g_kept
    logic unwritten;
    logic kept_q;
    logic [BT_LINE_BITS-1:0] data_last_q;
    logic [SEQ_W+LineW+SLOT_W-1:0] tag_last_q;

    assign unwritten = (state_q[i] == ENTRY_WAIT || state_q[i] == ENTRY_SEND ||
                        state_q[i] == ENTRY_FAILED) && newest_q[i];

    // Compare with copies in flops, since Verilator cannot take $stable of an unpacked element
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kept_q <= 1'b0;
      end else begin
        kept_q <= unwritten && !(responded[i] && !wb_rsp_i.err) &&
            !(drop_valid_i && (drop_index_i == index_t'(i)));
      end
    end

    always_ff @(posedge clk_i) begin
      data_last_q <= data_q[i];
      tag_last_q  <= {seq_q[i], line_q[i], slot_q[i]};
    end

    `YR_ASSERT_NEVER(a_line_kept,
                     kept_q && !(unwritten && (data_q[i] == data_last_q) &&
                                 ({seq_q[i], line_q[i], slot_q[i]} == tag_last_q)))
    `YR_ASSERT_NEVER(a_line_found,
                     unwritten && (seq_q[i] == search_seq_i) && (line_q[i] == search_line_i) &&
                         !(search_hit_o && (search_index_o == index_t'(i))))
  end
`endif

endmodule
