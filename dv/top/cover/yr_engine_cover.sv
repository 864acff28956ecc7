// Cover points of the engine

module yr_engine_cover
  import yr_pkg::*;
#(
    parameter int unsigned NUM_DONE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_DONE-1:0] done_valid_i,
    input logic  [NUM_DONE-1:0] done_ready_i,
    input done_t [NUM_DONE-1:0] done_i,

    input logic     [NUM_RD_CLIENTS-1:0] rd_word_valid_i,
    input logic     [NUM_RD_CLIENTS-1:0] rd_word_ready_i,
    input rd_word_t                      rd_word_i,
    input logic                          stream_word_valid_i,
    input logic                          stream_word_ready_i,
    input rd_word_t                      stream_word_i,
    input logic     [NUM_WR_CLIENTS-1:0] wr_rsp_valid_i,
    input wr_rsp_t                       wr_rsp_i,

    input logic       [NUM_COUNT_LANES-1:0] lane_rsp_valid_i,
    input logic       [NUM_COUNT_LANES-1:0] lane_rsp_ready_i,
    input count_rsp_t [NUM_COUNT_LANES-1:0] lane_rsp_i
);

  // Collect the outcomes handed to the completion unit in each cycle
  logic [7:0][7:0] outcome;

  always_comb begin
    outcome = '0;
    for (int s = 0; s < NUM_DONE; s++) begin
      if (done_valid_i[s] && done_ready_i[s]) begin
        outcome[done_i[s].opcode[2:0]][done_i[s].status[2:0]] = 1'b1;
      end
    end
  end

  // Statuses of SEQ_NEW
  c_seq_new_ok: cover property (@(posedge clk_i) outcome[OP_SEQ_NEW][ST_OK]);
  c_seq_new_foreign: cover property (@(posedge clk_i) outcome[OP_SEQ_NEW][ST_FOREIGN_SEQUENCE]);
  c_seq_new_malformed: cover property (@(posedge clk_i) outcome[OP_SEQ_NEW][ST_MALFORMED_COMMAND]);

  // Statuses of APPEND
  c_append_ok: cover property (@(posedge clk_i) outcome[OP_APPEND][ST_OK]);
  c_append_quota: cover property (@(posedge clk_i) outcome[OP_APPEND][ST_QUOTA_EXCEEDED]);
  c_append_pool_empty: cover property (@(posedge clk_i) outcome[OP_APPEND][ST_POOL_EMPTY]);
  c_append_foreign: cover property (@(posedge clk_i) outcome[OP_APPEND][ST_FOREIGN_SEQUENCE]);
  c_append_axi_error: cover property (@(posedge clk_i) outcome[OP_APPEND][ST_AXI_ERROR]);
  c_append_malformed: cover property (@(posedge clk_i) outcome[OP_APPEND][ST_MALFORMED_COMMAND]);

  // Statuses of FORK
  c_fork_ok: cover property (@(posedge clk_i) outcome[OP_FORK][ST_OK]);
  c_fork_foreign: cover property (@(posedge clk_i) outcome[OP_FORK][ST_FOREIGN_SEQUENCE]);
  c_fork_overflow: cover property (@(posedge clk_i) outcome[OP_FORK][ST_COUNT_OVERFLOW]);
  c_fork_axi_error: cover property (@(posedge clk_i) outcome[OP_FORK][ST_AXI_ERROR]);
  c_fork_malformed: cover property (@(posedge clk_i) outcome[OP_FORK][ST_MALFORMED_COMMAND]);

  // Statuses of TREE
  c_tree_ok: cover property (@(posedge clk_i) outcome[OP_TREE][ST_OK]);
  c_tree_quota: cover property (@(posedge clk_i) outcome[OP_TREE][ST_QUOTA_EXCEEDED]);
  c_tree_pool_empty: cover property (@(posedge clk_i) outcome[OP_TREE][ST_POOL_EMPTY]);
  c_tree_foreign: cover property (@(posedge clk_i) outcome[OP_TREE][ST_FOREIGN_SEQUENCE]);
  c_tree_malformed_tree: cover property (@(posedge clk_i) outcome[OP_TREE][ST_MALFORMED_TREE]);
  c_tree_axi_error: cover property (@(posedge clk_i) outcome[OP_TREE][ST_AXI_ERROR]);
  c_tree_malformed: cover property (@(posedge clk_i) outcome[OP_TREE][ST_MALFORMED_COMMAND]);

  // Statuses of ACCEPT
  c_accept_ok: cover property (@(posedge clk_i) outcome[OP_ACCEPT][ST_OK]);
  c_accept_foreign: cover property (@(posedge clk_i) outcome[OP_ACCEPT][ST_FOREIGN_SEQUENCE]);
  c_accept_axi_error: cover property (@(posedge clk_i) outcome[OP_ACCEPT][ST_AXI_ERROR]);
  c_accept_malformed: cover property (@(posedge clk_i) outcome[OP_ACCEPT][ST_MALFORMED_COMMAND]);

  // Statuses of FREE
  c_free_ok: cover property (@(posedge clk_i) outcome[OP_FREE][ST_OK]);
  c_free_foreign: cover property (@(posedge clk_i) outcome[OP_FREE][ST_FOREIGN_SEQUENCE]);
  c_free_axi_error: cover property (@(posedge clk_i) outcome[OP_FREE][ST_AXI_ERROR]);
  c_free_malformed: cover property (@(posedge clk_i) outcome[OP_FREE][ST_MALFORMED_COMMAND]);

  // Find failed transfers per client
  logic [NUM_RD_CLIENTS-1:0] read_error;
  logic [NUM_WR_CLIENTS-1:0] write_error;

  always_comb begin
    read_error = rd_word_valid_i & rd_word_ready_i & {NUM_RD_CLIENTS{rd_word_i.err}};
    read_error[RD_STREAM] = stream_word_valid_i && stream_word_ready_i && stream_word_i.err;
    write_error = wr_rsp_valid_i & {NUM_WR_CLIENTS{wr_rsp_i.err}};
  end

  // Read errors
  c_read_error_stream: cover property (@(posedge clk_i) read_error[RD_STREAM]);
  c_read_error_setup: cover property (@(posedge clk_i) read_error[RD_SETUP]);
  c_read_error_desc: cover property (@(posedge clk_i) read_error[RD_DESC]);
  c_read_error_cache_fill: cover property (@(posedge clk_i) read_error[RD_CFILL]);
  c_read_error_walk: cover property (@(posedge clk_i) read_error[RD_WALK]);
  c_read_error_kv_write: cover property (@(posedge clk_i) read_error[RD_KVW]);

  // Write errors
  c_write_error_cpl: cover property (@(posedge clk_i) write_error[WR_CPL]);
  c_write_error_spill: cover property (@(posedge clk_i) write_error[WR_SPILL]);
  c_write_error_out: cover property (@(posedge clk_i) write_error[WR_OUT]);
  c_write_error_write_back: cover property (@(posedge clk_i) write_error[WR_WB]);
  c_write_error_walk: cover property (@(posedge clk_i) write_error[WR_WALK]);
  c_write_error_kv_write: cover property (@(posedge clk_i) write_error[WR_KVW]);

  // Find page counts at the limit
  logic count_at_max;
  logic count_overflow;

  always_comb begin
    count_at_max   = 1'b0;
    count_overflow = 1'b0;
    for (int l = 0; l < NUM_COUNT_LANES; l++) begin
      if (lane_rsp_valid_i[l] && lane_rsp_ready_i[l]) begin
        if (lane_rsp_i[l].overflow) begin
          count_overflow = 1'b1;
        end else if (lane_rsp_i[l].count == '1) begin
          count_at_max = 1'b1;
        end
      end
    end
  end

  c_count_255: cover property (@(posedge clk_i) count_at_max);
  c_count_overflow: cover property (@(posedge clk_i) count_overflow);

endmodule

bind yr_engine yr_engine_cover #(
    .NUM_DONE(NUM_DONE)
) u_engine_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .done_valid_i       (done_valid),
    .done_ready_i       (done_ready),
    .done_i             (done),
    .rd_word_valid_i    (rd_word_valid),
    .rd_word_ready_i    (rd_word_ready),
    .rd_word_i          (rd_word),
    .stream_word_valid_i(stream_word_valid),
    .stream_word_ready_i(stream_word_ready),
    .stream_word_i      (stream_word),
    .wr_rsp_valid_i     (wr_rsp_valid),
    .wr_rsp_i           (wr_rsp),
    .lane_rsp_valid_i   (lane_rsp_valid),
    .lane_rsp_ready_i   (lane_rsp_ready),
    .lane_rsp_i         (lane_rsp)
);
