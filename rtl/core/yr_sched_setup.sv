// Scheduler job setup

`include "yr_assert.svh"

module yr_sched_setup
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job to set up, or a spilled job to load again from its copy of the parent word
    input  logic                        start_i,
    input  logic                        resume_i,
    input  tenant_t                     job_i,
    input  ctx_t                        ctx_i,
    input  logic     [  NODE_CNT_W-1:0] nodes_i,
    input  logic     [  NODE_CNT_W-1:0] grp_i,
    input  row_idx_t                    rows_m1_i,
    input  addr_t                       par_i,
    input  addr_t                       q_i,
    output logic                        busy_o,
    output logic                        done_o,
    output status_e                     status_o,
    output logic                        reqs_done_o,
    output logic                        words_done_o,
    output logic     [NUM_CONTEXTS-1:0] loading_o,

    // Setup read client
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Tree-mask generator
    output logic                          tm_valid_o,
    output logic    [NODE_CNT_W-1:0]      tm_nodes_o,
    output logic    [ MAX_NODES-1:0][7:0] tm_parents_o,
    input  logic                          tm_ready_i,
    input  logic                          tm_node_valid_i,
    input  logic    [    NODE_W-1:0]      tm_node_i,
    input  logic    [ MAX_NODES-1:0]      tm_ancestors_i,
    input  logic                          tm_done_valid_i,
    input  status_e                       tm_done_status_i,
    output logic                          tm_done_ready_o,

    // Context loads
    output logic     q_wr_valid_o,
    output q_wr_t    q_wr_o,
    input  logic     q_wr_ready_i,
    output logic     mask_wr_valid_o,
    output mask_wr_t mask_wr_o,
    input  logic     mask_wr_ready_i
);

  localparam int unsigned RowCntW = ROW_W + 1;
  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned BoundaryRows = BoundaryBytes / ROW_BYTES;
  localparam int unsigned BoundaryW = $clog2(BoundaryRows + 1);
  localparam int unsigned RowShift = $clog2(ROW_BYTES);
  localparam int unsigned BeatRowShift = $clog2(ROW_BEATS);
  localparam int unsigned ParBeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned ParentBits = MAX_NODES * 8;

  logic active_q;
  logic resume_q;
  tenant_t job_q;
  ctx_t ctx_q;
  logic [NODE_CNT_W-1:0] nodes_q;
  logic [NODE_CNT_W-1:0] grp_q;
  logic [RowCntW-1:0] rows_q;

  // Issue the parent read of a new job, then the query bursts
  logic par_pending_q;
  addr_t par_q;
  addr_t q_addr_q;
  logic [RowCntW-1:0] req_rows_left_q;
  logic [BoundaryW-1:0] to_boundary;
  logic [RowCntW-1:0] burst_rows;
  logic req_load;

  assign to_boundary = BoundaryW'(BoundaryRows) - BoundaryW'(q_addr_q[RowShift+:BoundaryW-1]);

  always_comb begin
    burst_rows = req_rows_left_q;
    if (burst_rows > RowCntW'(BURST_ROWS)) burst_rows = RowCntW'(BURST_ROWS);
    if (burst_rows > RowCntW'(to_boundary)) burst_rows = RowCntW'(to_boundary);
  end

  assign req_load = active_q && (!rd_req_valid_o || rd_req_ready_i) &&
                    (par_pending_q || req_rows_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o  <= 1'b0;
      par_pending_q   <= 1'b0;
      req_rows_left_q <= '0;
    end else if (start_i) begin
      par_pending_q   <= !resume_i;
      req_rows_left_q <= RowCntW'(rows_m1_i) + RowCntW'(1);
    end else if (req_load) begin
      rd_req_valid_o <= 1'b1;
      if (par_pending_q) begin
        par_pending_q <= 1'b0;
      end else begin
        req_rows_left_q <= req_rows_left_q - burst_rows;
      end
    end else if (rd_req_ready_i) begin
      rd_req_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      par_q <= par_i;
      q_addr_q <= q_i;
    end else if (req_load) begin
      if (par_pending_q) begin
        rd_req_o.addr <= par_q;
        rd_req_o.beats_m1 <= BEATS_W'((nodes_q - NODE_CNT_W'(1)) >> ParBeatShift);
      end else begin
        rd_req_o.addr <= q_addr_q;
        rd_req_o.beats_m1 <= BEATS_W'((burst_rows << BeatRowShift) - RowCntW'(1));
        q_addr_q <= q_addr_q + (addr_t'(burst_rows) << RowShift);
      end
    end
  end

  // Take the parent word, then two words per query row
  logic par_seen_q;
  logic [RowCntW-1:0] rows_in_q;
  logic half_q;
  logic [ROB_WORD_W-1:0] low_q;
  logic err_q;
  logic word_take;
  logic q_wr_take;

  assign rd_word_ready_o = active_q &&
                           (!par_seen_q || (rows_in_q != rows_q && (!half_q || !q_wr_valid_o)));
  assign word_take = rd_word_valid_i && rd_word_ready_o;
  assign q_wr_take = q_wr_valid_o && q_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_seen_q   <= 1'b0;
      rows_in_q    <= '0;
      half_q       <= 1'b0;
      err_q        <= 1'b0;
      q_wr_valid_o <= 1'b0;
    end else if (start_i) begin
      par_seen_q <= resume_i;
      rows_in_q  <= '0;
      half_q     <= 1'b0;
      err_q      <= 1'b0;
    end else begin
      if (q_wr_take) begin
        q_wr_valid_o <= 1'b0;
      end
      if (word_take) begin
        err_q <= err_q || rd_word_i.err;
        if (!par_seen_q) begin
          par_seen_q <= 1'b1;
        end else if (!half_q) begin
          half_q <= 1'b1;
        end else begin
          half_q <= 1'b0;
          rows_in_q <= rows_in_q + RowCntW'(1);
          q_wr_valid_o <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_take && par_seen_q) begin
      if (!half_q) begin
        low_q <= rd_word_i.data;
      end else begin
        q_wr_o.ctx  <= ctx_q;
        q_wr_o.row  <= row_idx_t'(rows_in_q);
        q_wr_o.data <= {rd_word_i.data, low_q};
      end
    end
  end

  // Keep the parent word of every job, since a resumed job never reads par again
  logic par_take;
  logic copy_read;
  logic copy_valid_q;
  logic [ParentBits-1:0] copy_data;

  assign par_take  = word_take && !par_seen_q;
  assign copy_read = start_i && resume_i;

  yr_ram_1r1w #(
      .WIDTH(ParentBits),
      .DEPTH(NUM_TENANTS)
  ) u_parents (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(par_take),
      .waddr_i(job_q),
      .wdata_i(rd_word_i.data[ParentBits-1:0]),
      .read_i (copy_read),
      .raddr_i(job_i),
      .rdata_o(copy_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= copy_read;
    end
  end

  // Hand the parent array to the tree-mask generator
  logic tm_pending_q;
  logic tm_done_q;
  logic malformed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_pending_q <= 1'b0;
      tm_done_q    <= 1'b0;
      malformed_q  <= 1'b0;
    end else if (start_i) begin
      tm_pending_q <= 1'b0;
      tm_done_q    <= 1'b0;
      malformed_q  <= 1'b0;
    end else begin
      if (par_take || copy_valid_q) begin
        tm_pending_q <= 1'b1;
      end else if (tm_ready_i) begin
        tm_pending_q <= 1'b0;
      end
      if (tm_done_valid_i && tm_done_ready_o) begin
        tm_done_q   <= 1'b1;
        malformed_q <= (tm_done_status_i != ST_OK) && !resume_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_take) begin
      tm_parents_o <= rd_word_i.data[ParentBits-1:0];
    end else if (copy_valid_q) begin
      tm_parents_o <= copy_data;
    end
  end

  assign tm_valid_o = tm_pending_q;
  assign tm_nodes_o = nodes_q;
  assign tm_done_ready_o = active_q && !tm_done_q;

  // Keep each node's ancestors until its mask rows are written
  logic [NODE_CNT_W-1:0] nodes_in_q;
  logic [NODE_CNT_W-1:0] mask_node_q;
  logic [NODE_CNT_W-1:0] mask_head_q;
  logic [RowCntW-1:0] mask_rows_q;
  logic fetch_q;
  logic fetch;
  logic [MAX_NODES-1:0] fetch_data;
  logic mask_take;

  yr_ram_1r1w #(
      .WIDTH(MAX_NODES),
      .DEPTH(MAX_NODES)
  ) u_ancestors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(active_q && tm_node_valid_i),
      .waddr_i(tm_node_i),
      .wdata_i(tm_ancestors_i),
      .read_i (fetch),
      .raddr_i(NODE_W'(mask_node_q)),
      .rdata_o(fetch_data)
  );

  assign fetch = active_q && !mask_wr_valid_o && !fetch_q && (mask_node_q < nodes_in_q);
  assign mask_take = mask_wr_valid_o && mask_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nodes_in_q      <= '0;
      mask_node_q     <= '0;
      mask_head_q     <= '0;
      mask_rows_q     <= '0;
      fetch_q         <= 1'b0;
      mask_wr_valid_o <= 1'b0;
    end else if (start_i) begin
      nodes_in_q  <= '0;
      mask_node_q <= '0;
      mask_head_q <= '0;
      mask_rows_q <= '0;
    end else begin
      if (active_q && tm_node_valid_i) begin
        nodes_in_q <= NODE_CNT_W'(tm_node_i) + NODE_CNT_W'(1);
      end
      fetch_q <= fetch;
      if (fetch_q) begin
        mask_wr_valid_o <= 1'b1;
      end else if (mask_take) begin
        mask_rows_q <= mask_rows_q + RowCntW'(1);
        if (mask_head_q == grp_q - NODE_CNT_W'(1)) begin
          mask_head_q <= '0;
          mask_node_q <= mask_node_q + NODE_CNT_W'(1);
          mask_wr_valid_o <= 1'b0;
        end else begin
          mask_head_q <= mask_head_q + NODE_CNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      mask_wr_o.ctx  <= ctx_q;
      mask_wr_o.mask <= fetch_data;
    end
    if (fetch_q) begin
      mask_wr_o.row <= row_idx_t'(mask_rows_q);
    end else if (mask_take) begin
      mask_wr_o.row <= mask_wr_o.row + row_idx_t'(1);
    end
  end

  // Finish once every word is in, the tree is judged and every row is written
  logic finished;

  assign finished = active_q && !rd_req_valid_o && !par_pending_q && req_rows_left_q == '0 &&
                    par_seen_q && rows_in_q == rows_q && !q_wr_valid_o && tm_done_q &&
                    mask_rows_q == rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      resume_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      resume_q <= resume_i;
    end else if (finished) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q   <= job_i;
      ctx_q   <= ctx_i;
      nodes_q <= nodes_i;
      grp_q   <= grp_i;
      rows_q  <= RowCntW'(rows_m1_i) + RowCntW'(1);
    end
  end

  // Flag the context from the claim until its query and mask rows are all written
  logic rows_written;
  logic [NUM_CONTEXTS-1:0] loading_q;

  assign rows_written = rows_in_q == rows_q && !q_wr_valid_o && mask_rows_q == rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= '0;
    end else begin
      loading_q <= '0;
      if (start_i) begin
        loading_q[ctx_i] <= 1'b1;
      end else if (active_q && !rows_written) begin
        loading_q[ctx_q] <= 1'b1;
      end
    end
  end

  assign loading_o = loading_q;

  assign busy_o = active_q;
  assign done_o = finished;
  assign reqs_done_o = !active_q || (!rd_req_valid_o && !par_pending_q && req_rows_left_q == '0);
  assign words_done_o = !active_q || (par_seen_q && rows_in_q == rows_q);

  // A read error makes the parent array meaningless, so it wins over a malformed tree
  always_comb begin
    if (err_q) begin
      status_o = ST_AXI_ERROR;
    end else if (malformed_q) begin
      status_o = ST_MALFORMED_TREE;
    end else begin
      status_o = ST_OK;
    end
  end

  // Checks
  `YR_ASSERT_NEVER(a_start_busy, start_i && active_q)
  `YR_ASSERT_STABLE(a_rd_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `YR_ASSERT_STABLE(a_q_wr_stable, q_wr_valid_o, q_wr_ready_i, q_wr_o)
  `YR_ASSERT_STABLE(a_mask_wr_stable, mask_wr_valid_o, mask_wr_ready_i, mask_wr_o)
  `YR_ASSERT_STABLE(a_tm_stable, tm_valid_o, tm_ready_i, {tm_nodes_o, tm_parents_o})
  logic [BoundaryW+RowShift-1:0] burst_last;
  assign burst_last = (BoundaryW + RowShift)'(rd_req_o.addr[BoundaryW+RowShift-2:0]) +
                      ((BoundaryW + RowShift)'(rd_req_o.beats_m1) << ParBeatShift);
  `YR_ASSERT(a_rd_in_boundary,
             rd_req_valid_o |-> (burst_last < (BoundaryW + RowShift)'(BoundaryBytes)))
  `YR_ASSERT_NEVER(a_word_unexpected, rd_word_valid_i && !active_q)
  `YR_ASSERT_NEVER(a_node_unexpected, tm_node_valid_i && !active_q)
  `YR_ASSERT(a_par_one_word, par_take |-> rd_word_i.last)
  `YR_ASSERT_NEVER(a_par_resumed, par_take && resume_q)
  `YR_ASSERT(a_copy_valid_tree,
             (tm_done_valid_i && tm_done_ready_o && resume_q) |-> (tm_done_status_i == ST_OK))
  `YR_ASSERT(a_word_size,
             (word_take && par_seen_q) |-> (rd_word_i.beats_m1 == 2'(ROB_BEATS_PER_WORD - 1)))
  `YR_ASSERT(a_rows_in_range, active_q |-> (mask_rows_q <= rows_q && rows_in_q <= rows_q))

endmodule
