// Free loader for the context proof

module yr_sched_load
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job to set up, or spilled job to resume, with a fill when its save area holds rows
    input  logic                        start_i,
    input  logic                        resume_i,
    input  logic                        fill_i,
    input  tenant_t                     job_i,
    input  ctx_t                        ctx_i,
    input  logic     [  NODE_CNT_W-1:0] nodes_i,
    input  logic     [  NODE_CNT_W-1:0] grp_i,
    input  row_idx_t                    rows_m1_i,
    input  addr_t                       par_i,
    input  addr_t                       q_i,
    input  addr_t                       save_base_i,
    output logic                        busy_o,
    output status_e                     status_o,
    output logic     [NUM_CONTEXTS-1:0] loading_o,

    // Setup read client
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Access class of the read request
    output access_sel_t rd_req_sel_o,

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
    input  logic     mask_wr_ready_i,
    output logic     stat_wr_valid_o,
    output stat_wr_t stat_wr_o,
    input  logic     stat_wr_ready_i,
    output logic     acc_wr_valid_o,
    output acc_wr_t  acc_wr_o,
    input  logic     acc_wr_ready_i
);

  // Leave every output undriven, so that the proof takes any value in every cycle

endmodule
