// Fork and free table walks

`include "yr_assert.svh"

module yr_fork_cow
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input addr_t table_base_i,

    // Commands
    input  logic      cmd_valid_i,
    input  dispatch_t cmd_i,
    output logic      cmd_ready_o,

    // Jobs that may still read a freed sequence
    input logic [NUM_TENANTS-1:0] job_live_i,
    input seq_t [NUM_TENANTS-1:0] job_seq_i,

    // Sequence table
    output logic     upd_valid_o,
    output seq_upd_t upd_o,
    input  logic     upd_ready_i,

    // Cache probes
    output logic          probe_valid_o,
    output bt_probe_req_t probe_o,
    input  logic          probe_ready_i,
    input  logic          probe_rsp_valid_i,
    input  bt_probe_rsp_t probe_rsp_i,
    output logic          walk_active_o,
    output seq_t          walk_seq_o,
    output seq_t          wb_query_seq_o,
    input  logic          wb_pending_i,

    // Table reads
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Burst ends are known from the line count, and the child writes need no cookie
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Child table writes
    output logic     wr_req_valid_o,
    output wr_req_t  wr_req_o,
    input  logic     wr_req_ready_i,
    output logic     wr_beat_valid_o,
    output wr_beat_t wr_beat_o,
    input  logic     wr_beat_ready_i,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Count updates
    output logic       [NUM_COUNT_LANES-1:0] cnt_valid_o,
    output count_req_t [NUM_COUNT_LANES-1:0] cnt_req_o,
    input  logic       [NUM_COUNT_LANES-1:0] cnt_ready_i,
    input  logic       [NUM_COUNT_LANES-1:0] cnt_rsp_valid_i,
    input  count_rsp_t [NUM_COUNT_LANES-1:0] cnt_rsp_i,
    output logic       [NUM_COUNT_LANES-1:0] cnt_rsp_ready_o,

    // Outcome
    output logic  done_valid_o,
    output done_t done_o,
    input  logic  done_ready_i,
    output logic  slot_release_valid_o,
    output slot_t slot_release_o
);

  localparam int unsigned LINES = MAX_SEQ_PAGES / BT_LINE_ENTRIES;
  localparam int unsigned LINE_W = BT_LINE_IDX_W;
  localparam int unsigned LINE_CNT_W = BT_LINE_IDX_W + 1;
  localparam int unsigned BLOCK_CNT_W = BLOCK_W + 1;
  localparam int unsigned LANES = NUM_COUNT_LANES;
  localparam int unsigned CHILD_BURST = 16;
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned PROBES = 2;
  localparam int unsigned PROBES_W = $clog2(PROBES + 1);

  typedef struct packed {
    logic [BT_LINE_BITS-1:0] data;
    logic                    err;
  } memory_line_t;

  typedef enum logic [3:0] {
    IDLE,
    WALK,
    UNDO,
    DRAIN,
    PARK,
    INVALIDATE,
    WB_WAIT,
    RELEASE,
    CHILD,
    PARENT,
    DONE
  } state_e;

  state_e state_q;
  dispatch_t cmd_q;
  logic is_fork_q;
  logic draining_q;
  logic [BLOCK_CNT_W-1:0] blocks_q;
  logic [LINE_CNT_W-1:0] lines_q;
  status_e status_q;
  addr_t table_q;
  addr_t child_table_q;

  // Parked FREEs wait for their job to retire
  logic [NUM_TENANTS-1:0] park_valid_q;
  logic [NUM_TENANTS-1:0] park_failed_q;
  dispatch_t [NUM_TENANTS-1:0] park_cmd_q;
  logic [NUM_TENANTS-1:0] park_ready;
  tenant_t park_tenant;
  logic take_park;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      park_ready[t] = park_valid_q[t] && !(job_live_i[t] && job_seq_i[t] == park_cmd_q[t].cmd.seq);
    end
  end

  yr_arb_prio #(
      .N(NUM_TENANTS)
  ) u_park_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (park_ready),
      .gnt_o    (),
      .gnt_idx_o(park_tenant),
      .any_o    ()
  );

  assign take_park   = (state_q == IDLE) && (|park_ready);
  assign cmd_ready_o = (state_q == IDLE) && !(|park_ready);

  // Sizes of the walk
  len_t total_tokens;
  logic [BLOCK_CNT_W-1:0] cmd_blocks;
  assign total_tokens = cmd_i.entry.length + len_t'(cmd_i.entry.draft);
  assign cmd_blocks   = BLOCK_CNT_W'((17'(total_tokens) + 17'(PAGE_TOKENS - 1)) >> 4);

  // Table reads, at most two bursts of 64 lines
  logic [LINE_CNT_W-1:0] read_line_q;
  logic rd_valid_q;
  rd_req_t rd_q;
  logic read_more;
  logic [LINE_CNT_W-1:0] read_left;

  assign read_left = lines_q - read_line_q;
  assign read_more = (state_q == WALK) && (read_line_q < lines_q) && !rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      read_line_q <= '0;
    end else begin
      if (state_q == IDLE) begin
        read_line_q <= '0;
      end
      if (read_more) begin
        rd_valid_q <= 1'b1;
        read_line_q <= read_line_q + ((read_left > LINE_CNT_W'(MAX_BURST_BEATS)) ?
                                      LINE_CNT_W'(MAX_BURST_BEATS) : read_left);
      end else if (rd_req_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_more) begin
      rd_q.addr <= table_q + (addr_t'(read_line_q) << 5);
      rd_q.beats_m1 <= (read_left > LINE_CNT_W'(MAX_BURST_BEATS)) ?
                       BEATS_W'(MAX_BURST_BEATS - 1) : BEATS_W'(read_left - LINE_CNT_W'(1));
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  assign rd_req_o = rd_q;

  // Split each word into lines and probe the cache for each
  logic [ROB_WORD_W-1:0] word_data_q;
  logic [1:0] word_beat_q;
  logic [1:0] word_last_q;
  logic word_err_q;
  logic word_held_q;
  logic [LINE_CNT_W-1:0] probe_line_q;
  logic [LINE_CNT_W-1:0] merged_q;
  logic probe_issue;
  logic probe_fire;
  logic [PROBES_W-1:0] probes_out_q;
  logic probe_room;
  memory_line_t memory_line;
  logic memory_line_valid;
  logic merge_now;
  logic walk_err_q;

  // Keep two probes in flight, which the cache answers in order
  assign rd_word_ready_o = !word_held_q;
  logic child_room;
  assign probe_room = (probes_out_q < PROBES_W'(PROBES));
  assign probe_issue = word_held_q && probe_room && probe_ready_i && (state_q != INVALIDATE) &&
                       child_room;
  assign probe_fire = probe_valid_o && probe_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_held_q  <= 1'b0;
      word_beat_q  <= '0;
      probes_out_q <= '0;
      probe_line_q <= '0;
    end else begin
      if (state_q == IDLE) begin
        probe_line_q <= '0;
      end
      if (rd_word_valid_i && rd_word_ready_o) begin
        word_held_q <= 1'b1;
        word_beat_q <= '0;
      end else if (probe_issue) begin
        word_beat_q  <= word_beat_q + 2'd1;
        probe_line_q <= probe_line_q + LINE_CNT_W'(1);
        if (word_beat_q == word_last_q) begin
          word_held_q <= 1'b0;
        end
      end
      probes_out_q <= probes_out_q + PROBES_W'(probe_fire) - PROBES_W'(probe_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_word_valid_i && rd_word_ready_o) begin
      word_data_q <= rd_word_i.data;
      word_last_q <= rd_word_i.beats_m1;
      word_err_q  <= rd_word_i.err;
    end
  end

  // Hold each probed line's memory copy until its answer
  yr_fifo #(
      .T    (memory_line_t),
      .DEPTH(PROBES)
  ) u_memory_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(probe_issue),
      .push_i      ('{data: word_data_q[word_beat_q*AXI_DATA_W+:AXI_DATA_W], err: word_err_q}),
      .push_ready_o(),
      .pop_valid_o (memory_line_valid),
      .pop_o       (memory_line),
      .pop_ready_i (merge_now),
      .count_o     ()
  );

  assign probe_valid_o = (state_q == INVALIDATE) ? (probes_out_q == '0) :
                         (word_held_q && probe_room && child_room);

  // Merge the line and keep it for the count updates
  logic [BT_LINE_BITS-1:0] merged_line;
  logic [LINE_W-1:0] merge_index;

  // Only walk probes hold a memory line, and invalidations start after the last of them
  assign merge_now   = probe_rsp_valid_i && memory_line_valid;
  assign merged_line = probe_rsp_i.hit ? probe_rsp_i.data : memory_line.data;
  assign merge_index = LINE_W'(merged_q);

  logic count_read;
  logic [LINE_W-1:0] count_read_line;
  logic [BT_LINE_BITS-1:0] count_line;

  yr_ram_1r1w #(
      .WIDTH(BT_LINE_BITS),
      .DEPTH(LINES)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(merge_now),
      .waddr_i(merge_index),
      .wdata_i(merged_line),
      .read_i (count_read),
      .raddr_i(count_read_line),
      .rdata_o(count_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q   <= '0;
      walk_err_q <= 1'b0;
    end else begin
      if (state_q == IDLE) begin
        merged_q   <= '0;
        walk_err_q <= 1'b0;
      end else if (merge_now) begin
        merged_q <= merged_q + LINE_CNT_W'(1);
        // A failed burst fails the walk even where the cache supplied the line
        if (memory_line.err) walk_err_q <= 1'b1;
      end
    end
  end

  // Write the child table in bursts of up to 16 lines
  wr_beat_t child_in;
  logic child_push;
  logic child_push_ready;
  logic child_pop_valid;
  wr_beat_t child_pop;
  logic child_pop_ready;
  logic [$clog2(CHILD_BURST+1)-1:0] child_count;

  assign child_in   = '{data: merged_line, strb: '1, last: 1'b0};
  assign child_room = !is_fork_q || (32'(child_count) + 32'(probes_out_q) < CHILD_BURST);
  assign child_push = merge_now && is_fork_q;

  yr_fifo #(
      .T    (wr_beat_t),
      .DEPTH(CHILD_BURST)
  ) u_child_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(child_push),
      .push_i      (child_in),
      .push_ready_o(child_push_ready),
      .pop_valid_o (child_pop_valid),
      .pop_o       (child_pop),
      .pop_ready_i (child_pop_ready),
      .count_o     (child_count)
  );

  logic [LINE_CNT_W-1:0] written_q;
  logic [4:0] burst_left_q;
  logic burst_active_q;
  logic wr_valid_q;
  wr_req_t wr_q;
  logic [LINE_CNT_W-1:0] write_left;
  logic [4:0] burst_len;
  logic start_burst;
  logic [OUTSTANDING_W-1:0] writes_out_q;
  logic write_err_q;

  assign write_left = lines_q - written_q;
  assign burst_len = (write_left > LINE_CNT_W'(CHILD_BURST)) ? 5'(CHILD_BURST) : 5'(write_left);
  assign start_burst = is_fork_q && (state_q != IDLE) && !burst_active_q && !wr_valid_q &&
                       (write_left != '0) && (5'(child_count) >= burst_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      burst_left_q <= '0;
      burst_active_q <= 1'b0;
      wr_valid_q <= 1'b0;
      writes_out_q <= '0;
      write_err_q <= 1'b0;
    end else begin
      if (state_q == IDLE) begin
        written_q   <= '0;
        write_err_q <= 1'b0;
      end
      if (start_burst) begin
        wr_valid_q <= 1'b1;
        burst_left_q <= burst_len;
        written_q <= written_q + LINE_CNT_W'(burst_len);
      end else if (wr_valid_q && wr_req_ready_i) begin
        wr_valid_q <= 1'b0;
        burst_active_q <= 1'b1;
      end
      if (child_pop_ready) begin
        burst_left_q <= burst_left_q - 5'd1;
        if (burst_left_q == 5'd1) burst_active_q <= 1'b0;
      end
      if ((wr_valid_q && wr_req_ready_i) && !wr_rsp_valid_i) begin
        writes_out_q <= writes_out_q + OUTSTANDING_W'(1);
      end else if (!(wr_valid_q && wr_req_ready_i) && wr_rsp_valid_i) begin
        writes_out_q <= writes_out_q - OUTSTANDING_W'(1);
      end
      if (wr_rsp_valid_i && wr_rsp_i.err) write_err_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_burst) begin
      wr_q.addr <= child_table_q + (addr_t'(written_q) << 5);
      wr_q.beats_m1 <= BEATS_W'(burst_len - 5'd1);
      wr_q.cookie <= '0;
    end
  end

  assign wr_req_valid_o = wr_valid_q;
  assign wr_req_o = wr_q;
  assign wr_beat_valid_o = burst_active_q && child_pop_valid;
  assign child_pop_ready = burst_active_q && child_pop_valid && wr_beat_ready_i;
  always_comb begin
    wr_beat_o = child_pop;
    wr_beat_o.last = (burst_left_q == 5'd1);
  end

  // Count updates, four entries a cycle
  logic [BLOCK_CNT_W-1:0] issue_block_q;
  logic [LANES-1:0] lane_sent_q;
  logic lanes_held_q;
  logic count_go;
  logic count_line_ready_q;
  logic start_undo;
  logic undo_q;
  logic [BLOCK_CNT_W-1:0] undo_limit_q;
  logic overflow_q;
  logic [MAX_SEQ_PAGES-1:0] raised_q;
  logic [LANES-1:0][BLOCK_W-1:0] rsp_block_q;
  logic [OUTSTANDING_W-1:0] counts_out_q;
  logic [LANES-1:0] lane_fire;
  logic [LANES-1:0] lane_rsp;
  logic [BLOCK_CNT_W-1:0] count_limit;

  // Count only merged lines, and for FREE only once the whole table has arrived. Stop at a failed
  // read, since the lines of its word carry no page IDs and the undo covers only what was raised.
  // An overflow or a failed read takes effect only between groups, because lanes already offered
  // must stay offered until the allocator takes them. The undo covers those increments too.
  assign count_limit = undo_q ? undo_limit_q : blocks_q;
  assign count_go = (state_q == WALK || state_q == UNDO) &&
                    (undo_q || lanes_held_q || (!overflow_q && !walk_err_q)) &&
                    (undo_q || is_fork_q || merged_q == lines_q) &&
                    (issue_block_q < count_limit);
  assign count_read = count_go && !count_line_ready_q &&
                      (undo_q || (LINE_CNT_W'(issue_block_q >> 4) < merged_q));
  assign count_read_line = LINE_W'(issue_block_q >> 4);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [BLOCK_CNT_W-1:0] block;
      block = issue_block_q + BLOCK_CNT_W'(l);
      cnt_valid_o[l] = count_go && count_line_ready_q && !lane_sent_q[l] &&
                       (block < blocks_q) && (!undo_q || raised_q[block[BLOCK_W-1:0]]);
      cnt_req_o[l].op = (is_fork_q && !undo_q) ? CNT_INC : CNT_DEC;
      cnt_req_o[l].page = count_line[block[3:0]*PAGE_W+:PAGE_W];
    end
  end

  assign lane_fire = cnt_valid_o & cnt_ready_i;
  assign lane_rsp = cnt_rsp_valid_i;

  assign cnt_rsp_ready_o = '1;

  logic group_done;
  always_comb begin
    group_done = count_go && count_line_ready_q;
    for (int l = 0; l < LANES; l++) begin
      if (cnt_valid_o[l] && !cnt_ready_i[l]) group_done = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_block_q <= '0;
      lane_sent_q <= '0;
      lanes_held_q <= 1'b0;
      count_line_ready_q <= 1'b0;
      counts_out_q <= '0;
      overflow_q <= 1'b0;
      raised_q <= '0;
      rsp_block_q <= '0;
    end else begin
      if (state_q == IDLE) begin
        issue_block_q <= '0;
        lane_sent_q <= '0;
        lanes_held_q <= 1'b0;
        count_line_ready_q <= 1'b0;
        overflow_q <= 1'b0;
        raised_q <= '0;
        for (int l = 0; l < LANES; l++) rsp_block_q[l] <= BLOCK_W'(l);
      end else if (start_undo) begin
        undo_limit_q <= issue_block_q + BLOCK_CNT_W'(LANES);
        issue_block_q <= '0;
        lane_sent_q <= '0;
        count_line_ready_q <= 1'b0;
      end else begin
        if (count_read) begin
          count_line_ready_q <= 1'b1;
        end
        lanes_held_q <= count_go && count_line_ready_q && !group_done;
        if (group_done) begin
          lane_sent_q   <= '0;
          issue_block_q <= issue_block_q + BLOCK_CNT_W'(LANES);
          if (issue_block_q[3:2] == 2'b11) count_line_ready_q <= 1'b0;
        end else begin
          lane_sent_q <= lane_sent_q | lane_fire;
        end
      end

      // Responses return in lane order
      for (int l = 0; l < LANES; l++) begin
        if (lane_rsp[l]) begin
          rsp_block_q[l] <= rsp_block_q[l] + BLOCK_W'(LANES);
          if (is_fork_q && !undo_q) begin
            if (cnt_rsp_i[l].overflow) overflow_q <= 1'b1;
            else raised_q[rsp_block_q[l]] <= 1'b1;
          end
        end
      end
      counts_out_q <= counts_out_q + OUTSTANDING_W'($countones(
          lane_fire
      )) - OUTSTANDING_W'($countones(
          lane_rsp
      ));
    end
  end

  // Undo a failed FORK once its child writes and increments have settled
  assign start_undo = (state_q == DRAIN) && (writes_out_q == '0) && !wr_valid_q &&
                      !burst_active_q && (counts_out_q == '0) && is_fork_q &&
                      (status_q != ST_OK || write_err_q);

  // Command sequencer
  logic walk_finished;
  logic counts_finished;
  logic [LINE_CNT_W-1:0] invalidate_q;

  assign walk_finished = (merged_q == lines_q);
  assign counts_finished = (counts_out_q == '0) && !lanes_held_q &&
                           (overflow_q || issue_block_q >= blocks_q || walk_err_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      is_fork_q <= 1'b0;
      draining_q <= 1'b0;
      undo_q <= 1'b0;
      status_q <= ST_OK;
      park_valid_q <= '0;
      park_failed_q <= '0;
      invalidate_q <= '0;
    end else begin
      unique case (state_q)
        IDLE: begin
          undo_q   <= 1'b0;
          status_q <= ST_OK;
          if (take_park) begin
            park_valid_q[park_tenant] <= 1'b0;
            cmd_q <= park_cmd_q[park_tenant];
            is_fork_q <= 1'b0;
            draining_q <= 1'b0;
            invalidate_q <= '0;
            if (park_failed_q[park_tenant]) begin
              status_q <= ST_AXI_ERROR;
              state_q  <= DONE;
            end else begin
              state_q <= INVALIDATE;
            end
          end else if (cmd_valid_i) begin
            cmd_q <= cmd_i;
            is_fork_q <= (cmd_i.cmd.opcode == OP_FORK);
            draining_q <= (cmd_i.entry.lock == LOCK_READING);
            blocks_q <= cmd_blocks;
            lines_q <= LINE_CNT_W'((cmd_blocks + BLOCK_CNT_W'(BT_LINE_ENTRIES - 1)) >> 4);
            table_q <= table_base_i + (addr_t'(cmd_i.entry.slot) << 12);
            child_table_q <= table_base_i + (addr_t'(cmd_i.cmd.slot) << 12);
            invalidate_q <= '0;
            state_q <= WALK;
          end
        end
        WALK: begin
          if (walk_finished && counts_finished && !wr_valid_q && !burst_active_q &&
              (!is_fork_q || written_q == lines_q)) begin
            if (walk_err_q) begin
              status_q <= ST_AXI_ERROR;
            end else if (overflow_q) begin
              status_q <= ST_COUNT_OVERFLOW;
            end
            state_q <= DRAIN;
          end
        end
        DRAIN: begin
          // Wait for child writes, then undo a failed FORK's increments
          if (writes_out_q == '0 && !wr_valid_q && !burst_active_q && counts_out_q == '0) begin
            if (is_fork_q && (status_q != ST_OK || write_err_q)) begin
              if (status_q == ST_OK) status_q <= ST_AXI_ERROR;
              undo_q  <= 1'b1;
              state_q <= UNDO;
            end else if (is_fork_q) begin
              state_q <= DONE;
            end else if (draining_q) begin
              state_q <= PARK;
            end else if (status_q != ST_OK) begin
              state_q <= DONE;
            end else begin
              state_q <= INVALIDATE;
            end
          end
        end
        UNDO: begin
          if (issue_block_q >= count_limit && counts_out_q == '0) begin
            state_q <= DONE;
          end
        end
        // A failed FREE of a DRAINING sequence also waits, and restores the lock only after the
        // job has retired, because the job's own unlock is dropped while the sequence is DRAINING
        PARK: begin
          park_valid_q[cmd_q.cmd.tenant] <= 1'b1;
          park_failed_q[cmd_q.cmd.tenant] <= (status_q != ST_OK);
          park_cmd_q[cmd_q.cmd.tenant] <= cmd_q;
          state_q <= IDLE;
        end
        INVALIDATE: begin
          if (probe_valid_o && probe_ready_i) begin
            invalidate_q <= invalidate_q + LINE_CNT_W'(1);
            if (invalidate_q == LINE_CNT_W'(LINES - 1)) state_q <= WB_WAIT;
          end
        end
        WB_WAIT: if (!wb_pending_i && (probes_out_q == '0)) state_q <= DONE;
        // Hand over the completion before any table update, so that no later command of the
        // tenant can find the sequence free and complete first
        DONE: begin
          if (done_ready_i) begin
            if (is_fork_q) state_q <= CHILD;
            else if (status_q == ST_OK) state_q <= RELEASE;
            else state_q <= PARENT;
          end
        end
        RELEASE: if (upd_ready_i) state_q <= IDLE;
        CHILD:   if (upd_ready_i) state_q <= PARENT;
        PARENT:  if (upd_ready_i) state_q <= IDLE;
        default: state_q <= IDLE;
      endcase
    end
  end

  // Probe each walked line, or every line index when invalidating
  always_comb begin
    probe_o.invalidate = (state_q == INVALIDATE);
    probe_o.seq = cmd_q.cmd.seq;
    probe_o.line = (state_q == INVALIDATE) ? LINE_W'(invalidate_q) : LINE_W'(probe_line_q);
  end

  // Sequence table updates at the end
  always_comb begin
    upd_valid_o = (state_q == RELEASE) || (state_q == CHILD) || (state_q == PARENT);
    upd_o = '0;
    upd_o.seq = cmd_q.cmd.seq;
    unique case (state_q)
      RELEASE: begin
        upd_o.write_live = 1'b1;
        upd_o.write_lock = 1'b1;
        upd_o.entry.live = 1'b0;
        upd_o.entry.lock = LOCK_IDLE;
      end
      CHILD: begin
        upd_o.seq = cmd_q.cmd.seq2;
        upd_o.write_live = 1'b1;
        upd_o.write_lock = 1'b1;
        upd_o.entry.lock = LOCK_IDLE;
        if (status_q == ST_OK && !write_err_q) begin
          upd_o.write_fields = 1'b1;
          upd_o.entry.live = 1'b1;
          upd_o.entry.tenant = cmd_q.entry.tenant;
          upd_o.entry.length = cmd_q.entry.length;
          upd_o.entry.draft = '0;
          upd_o.entry.slot = cmd_q.cmd.slot;
          upd_o.entry.list_offset = cmd_q.entry.list_offset;
        end else begin
          upd_o.entry.live = 1'b0;
        end
      end
      PARENT: begin
        upd_o.write_lock = 1'b1;
        upd_o.entry.lock = (!is_fork_q && job_live_i[cmd_q.cmd.tenant] &&
                            job_seq_i[cmd_q.cmd.tenant] == cmd_q.cmd.seq) ?
                           LOCK_READING : LOCK_IDLE;
      end
      default: ;
    endcase
  end

  // Completion
  logic fork_failed;
  assign fork_failed  = is_fork_q && (status_q != ST_OK || write_err_q);

  assign done_valid_o = (state_q == DONE);
  always_comb begin
    done_o.tenant = cmd_q.cmd.tenant;
    done_o.index = cmd_q.cmd.index;
    done_o.opcode = cmd_q.cmd.opcode;
    done_o.seq = 16'(cmd_q.cmd.seq);
    done_o.status = (is_fork_q && write_err_q && status_q == ST_OK) ? ST_AXI_ERROR : status_q;
    done_o.length = (!is_fork_q && status_q == ST_OK) ? '0 : cmd_q.entry.length;
  end

  // Free the table slot of a released sequence or a failed child
  assign slot_release_valid_o = (state_q == DONE) && done_ready_i &&
                                ((!is_fork_q && status_q == ST_OK) || fork_failed);
  assign slot_release_o = is_fork_q ? cmd_q.cmd.slot : cmd_q.entry.slot;

  // Hold write-backs of the walked sequence until its last line is merged
  assign walk_active_o = (state_q == WALK) && !walk_finished;
  assign walk_seq_o = cmd_q.cmd.seq;
  assign wb_query_seq_o = cmd_q.cmd.seq;

  // Checks
  `YR_ASSERT_STABLE(a_rd_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `YR_ASSERT_STABLE(a_wr_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `YR_ASSERT(a_child_fifo_room, child_push |-> child_push_ready)
  `YR_ASSERT(a_memory_line_held, (probe_rsp_valid_i && state_q == WALK) |-> memory_line_valid)
  `YR_ASSERT_NEVER(a_walk_probe_late, memory_line_valid && (state_q == INVALIDATE))
  `YR_ASSERT(a_rsp_expected, (|lane_rsp) |-> (counts_out_q != '0))
  for (genvar l = 0; l < LANES; l++) begin : g_cnt_check
    `YR_ASSERT_STABLE(a_cnt_stable, cnt_valid_o[l], cnt_ready_i[l], cnt_req_o[l])
  end
  `YR_ASSERT(a_beats_continuous, (burst_active_q && burst_left_q != '0) |-> child_pop_valid)
  `YR_ASSERT(
      a_cmd_kind,
      (cmd_valid_i && cmd_ready_o) |-> (cmd_i.cmd.opcode == OP_FORK || cmd_i.cmd.opcode == OP_FREE))

endmodule
