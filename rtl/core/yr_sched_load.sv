// Scheduler context loader

`include "yr_assert.svh"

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

  logic setup_busy;
  logic setup_done;
  status_e setup_status;
  logic setup_reqs_done;
  logic setup_words_done;
  logic setup_req_valid;
  rd_req_t setup_req;
  logic setup_word_ready;
  logic fill_busy;
  logic fill_err;
  logic fill_req_valid;
  rd_req_t fill_req;
  logic fill_word_ready;
  logic to_setup;

  // Give the read client to the setup until its last word, then to the fill
  assign to_setup = setup_busy && !setup_words_done;
  assign rd_req_valid_o = setup_req_valid || fill_req_valid;
  assign rd_req_o = setup_req_valid ? setup_req : fill_req;
  assign rd_word_ready_o = to_setup ? setup_word_ready : fill_word_ready;

  // Mark the setup reads of a new job urgent and the fill's reads as save-area reads
  logic new_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_job_q <= 1'b0;
    end else if (start_i) begin
      new_job_q <= !resume_i;
    end
  end

  assign rd_req_sel_o.kind   = setup_req_valid ? ACCESS_OPERAND : ACCESS_SAVE;
  assign rd_req_sel_o.urgent = setup_req_valid && new_job_q;

  yr_sched_setup u_setup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .resume_i        (resume_i),
      .job_i           (job_i),
      .ctx_i           (ctx_i),
      .nodes_i         (nodes_i),
      .grp_i           (grp_i),
      .rows_m1_i       (rows_m1_i),
      .par_i           (par_i),
      .q_i             (q_i),
      .busy_o          (setup_busy),
      .done_o          (setup_done),
      .status_o        (setup_status),
      .reqs_done_o     (setup_reqs_done),
      .words_done_o    (setup_words_done),
      .loading_o       (loading_o),
      .rd_req_valid_o  (setup_req_valid),
      .rd_req_o        (setup_req),
      .rd_req_ready_i  (rd_req_ready_i && setup_req_valid),
      .rd_word_valid_i (rd_word_valid_i && to_setup),
      .rd_word_i       (rd_word_i),
      .rd_word_ready_o (setup_word_ready),
      .tm_valid_o      (tm_valid_o),
      .tm_nodes_o      (tm_nodes_o),
      .tm_parents_o    (tm_parents_o),
      .tm_ready_i      (tm_ready_i),
      .tm_node_valid_i (tm_node_valid_i),
      .tm_node_i       (tm_node_i),
      .tm_ancestors_i  (tm_ancestors_i),
      .tm_done_valid_i (tm_done_valid_i),
      .tm_done_status_i(tm_done_status_i),
      .tm_done_ready_o (tm_done_ready_o),
      .q_wr_valid_o    (q_wr_valid_o),
      .q_wr_o          (q_wr_o),
      .q_wr_ready_i    (q_wr_ready_i),
      .mask_wr_valid_o (mask_wr_valid_o),
      .mask_wr_o       (mask_wr_o),
      .mask_wr_ready_i (mask_wr_ready_i)
  );

  yr_sched_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i && fill_i),
      .ctx_i            (ctx_i),
      .rows_m1_i        (rows_m1_i),
      .save_base_i      (save_base_i),
      .setup_reqs_done_i(setup_reqs_done),
      .busy_o           (fill_busy),
      .err_o            (fill_err),
      .rd_req_valid_o   (fill_req_valid),
      .rd_req_o         (fill_req),
      .rd_req_ready_i   (rd_req_ready_i && !setup_req_valid),
      .rd_word_valid_i  (rd_word_valid_i && !to_setup),
      .rd_word_i        (rd_word_i),
      .rd_word_ready_o  (fill_word_ready),
      .stat_wr_valid_o  (stat_wr_valid_o),
      .stat_wr_o        (stat_wr_o),
      .stat_wr_ready_i  (stat_wr_ready_i),
      .acc_wr_valid_o   (acc_wr_valid_o),
      .acc_wr_o         (acc_wr_o),
      .acc_wr_ready_i   (acc_wr_ready_i)
  );

  // A fill that ran into a read error fails like a setup read error
  logic fill_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_err_q <= 1'b0;
    end else if (start_i) begin
      fill_err_q <= 1'b0;
    end else if (fill_busy && fill_err) begin
      fill_err_q <= 1'b1;
    end
  end

  assign busy_o   = setup_busy || fill_busy;
  assign status_o = (setup_status == ST_OK && fill_err_q) ? ST_AXI_ERROR : setup_status;

  `YR_ASSERT_NEVER(a_two_requests, setup_req_valid && fill_req_valid)
  `YR_ASSERT(a_fill_resumes, (start_i && fill_i) |-> resume_i)
  `YR_ASSERT_NEVER(a_fill_word_idle, rd_word_valid_i && !to_setup && !fill_busy)

  logic unused_setup_done;
  assign unused_setup_done = setup_done;

endmodule
