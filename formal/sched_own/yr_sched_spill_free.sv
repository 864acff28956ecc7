// Free spill engine for the context proof

module yr_sched_spill
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Context to spill
    input  logic     start_i,
    input  ctx_t     ctx_i,
    input  row_idx_t rows_m1_i,
    input  addr_t    save_base_i,
    input  logic     shared_i,
    output logic     busy_o,
    output logic     done_o,
    output logic     err_o,

    // Rows read so far, for a new job that took the context over
    output ctx_t                release_ctx_o,
    output logic [MAX_ROWS-1:0] release_stat_o,
    output logic [MAX_ROWS-1:0] release_acc_o,
    output logic                rows_read_o,

    // Row statistics
    output logic      stat_rd_valid_o,
    output ctx_row_t  stat_rd_o,
    input  logic      stat_rd_ready_i,
    input  logic      stat_rsp_valid_i,
    input  row_stat_t stat_rsp_i,
    output logic      stat_rsp_ready_o,

    // Accumulator rows
    output logic                        acc_rd_valid_o,
    output ctx_row_t                    acc_rd_o,
    input  logic                        acc_rd_ready_i,
    input  logic                        acc_rsp_valid_i,
    input  logic     [ACC_ROW_BITS-1:0] acc_rsp_i,
    output logic                        acc_rsp_ready_o,

    // Save-area writes
    output logic     wr_req_valid_o,
    output wr_req_t  wr_req_o,
    input  logic     wr_req_ready_i,
    output logic     wr_beat_valid_o,
    output wr_beat_t wr_beat_o,
    input  logic     wr_beat_ready_i,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i
);

  // Leave every output undriven, so that the proof takes any value in every cycle

endmodule
