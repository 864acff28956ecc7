// PV array

module yr_pv_array
  import yr_pkg::*;
  import yr_fp_pkg::*;
#(
    // Dimensions computed, one lane each. Fewer than HEAD_DIM only for layout at a reduced size.
    parameter int unsigned LANES = HEAD_DIM
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      prob_valid_i,
    input prob_row_t prob_i,

    input  logic    v_word_valid_i,
    input  v_word_t v_word_i,
    output logic    v_release_valid_o,
    output logic    v_release_slot_o,

    input  logic     fin_job_valid_i,
    input  fin_req_t fin_job_i,
    output logic     out_credit_o,

    output logic         ticket_done_valid_o,
    output stream_done_t ticket_done_o,

    output logic         fin_done_valid_o,
    output stream_done_t fin_done_o,

    output logic     out_req_valid_o,
    output wr_req_t  out_req_o,
    input  logic     out_req_ready_i,
    output logic     out_beat_valid_o,
    output wr_beat_t out_beat_o,
    input  logic     out_beat_ready_i,
    input  logic     out_rsp_valid_i,
    input  wr_rsp_t  out_rsp_i,

    input  logic     acc_rd_valid_i,
    input  ctx_row_t acc_rd_i,
    output logic     acc_rd_ready_o,

    output logic                    acc_rsp_valid_o,
    output logic [ACC_ROW_BITS-1:0] acc_rsp_o,
    input  logic                    acc_rsp_ready_i,

    input  logic    acc_wr_valid_i,
    input  acc_wr_t acc_wr_i,
    output logic    acc_wr_ready_o
);
  `include "yr_assert.svh"

  localparam pv_timing_t T = pv_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_BF16_MUL_LAT, TO_BF16_LAT
  );
  localparam int unsigned Last = (T.write > T.out) ? T.write : T.out;
  localparam int unsigned ProdDone = T.mul_start + FP32_BF16_MUL_LAT;
  localparam int unsigned ScaledDone = T.acc_ready + FP32_MUL_LAT;
  localparam int unsigned AddDone = T.add_start + FP32_ADD_LAT;
  localparam int unsigned DimsPerWord = ROB_WORD_W / BF16_W;
  localparam int unsigned DimShift = $clog2(DimsPerWord);
  localparam int unsigned ScaleGroups = 8;
  localparam int unsigned GroupLanes = LANES / ScaleGroups;
  localparam int unsigned AccBits = LANES * FP32_W;

  typedef struct packed {
    row_tag_t                 tag;
    logic [GROUP_TOKENS-1:0]  visible;
    logic                     acc_read;
    fp32_t                    alpha;
    fp32_t [GROUP_TOKENS-1:0] prob;
  } stage_t;

  stage_t [Last:1] stage_q;
  logic [Last:1] valid_q;
  ctx_t read_ctx;
  row_idx_t read_row;
  logic read_valid;

  logic [1:0][GROUP_WORDS-1:0][ROB_WORD_W-1:0] v_load_q;
  logic [GROUP_WORDS-1:0][ROB_WORD_W-1:0] v_lane_q;
  logic v_copy;

  logic [AccBits-1:0] acc_rdata;
  fp32_t [LANES-1:0] acc_old_q;
  fp32_t [LANES-1:0] acc_new;
  fp32_t [LANES-1:0] acc_write;
  bf16_t [LANES-1:0] lane_out;
  bf16_t [HEAD_DIM-1:0] out_row;
  logic [LANES-1:0] sum_valid;
  logic [LANES-1:0] scaled_valid;
  logic [LANES-1:0] new_valid;
  logic [LANES-1:0] out_valid;
  logic write_valid;
  logic [GROUP_TOKENS-1:0] mul_valid;
  fp32_t [ScaleGroups-1:0] group_alpha;
  logic [ScaleGroups-1:0] group_scale_valid;

  // Carry the row down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Last-1:1], prob_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[1].tag <= prob_i.tag;
    stage_q[1].visible <= prob_i.visible;
    stage_q[1].acc_read <= prob_i.acc_read;
    stage_q[1].alpha <= prob_i.alpha;
    stage_q[1].prob <= prob_i.prob;
    for (int k = 2; k <= Last; k++) begin
      stage_q[k] <= stage_q[k-1];
    end
  end

  // Load V words, and move a group's V rows to the lanes as its first row arrives
  assign v_copy = prob_valid_i && prob_i.tag.group_start;

  always_ff @(posedge clk_i) begin
    if (v_word_valid_i) begin
      v_load_q[v_word_i.slot][v_word_i.index] <= v_word_i.data;
    end
    if (v_copy) begin
      v_lane_q <= v_load_q[prob_i.tag.v_slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_release_valid_o <= 1'b0;
    end else begin
      v_release_valid_o <= v_copy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v_copy) begin
      v_release_slot_o <= prob_i.tag.v_slot;
    end
  end

  // Copy alpha and its valid for each group of lanes
  // Each copy is kept apart from its equals, so that no flop drives the rescale multipliers of all
  // 128 lanes, which missed the clock.
  for (genvar g = 0; g < ScaleGroups; g++) begin : g_scale
    (* keep *)logic  scale_valid_q;
    (* keep *)fp32_t alpha_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scale_valid_q <= 1'b0;
      end else begin
        scale_valid_q <= valid_q[T.acc_ready-1];
      end
    end

    always_ff @(posedge clk_i) begin
      alpha_q <= stage_q[T.acc_ready-1].alpha;
    end

    assign group_scale_valid[g] = scale_valid_q;
    assign group_alpha[g] = alpha_q;
  end

  // Add the weighted V rows to the rescaled accumulator, one lane per dimension
  for (genvar d = 0; d < LANES; d++) begin : g_dim
    bf16_t [GROUP_TOKENS-1:0] v;

    for (genvar j = 0; j < GROUP_TOKENS; j++) begin : g_token
      assign v[j] = v_lane_q[2*j+(d>>DimShift)][(d&(DimsPerWord-1))*BF16_W+:BF16_W];
    end

    yr_pv_array_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .mul_valid_i   (mul_valid),
        .prob_i        (stage_q[T.mul_start].prob),
        .v_i           (v),
        .sum_valid_i   (valid_q[ProdDone]),
        .keep_i        (stage_q[ProdDone].visible),
        .scale_valid_i (group_scale_valid[d/GroupLanes]),
        .acc_i         (acc_old_q[d]),
        .alpha_i       (group_alpha[d/GroupLanes]),
        .add_valid_i   (valid_q[T.add_start]),
        .round_valid_i (valid_q[AddDone] && stage_q[AddDone].tag.fin),
        .sum_valid_o   (sum_valid[d]),
        .scaled_valid_o(scaled_valid[d]),
        .new_valid_o   (new_valid[d]),
        .acc_o         (acc_new[d]),
        .out_valid_o   (out_valid[d]),
        .out_o         (lane_out[d])
    );
  end

  assign mul_valid = {GROUP_TOKENS{valid_q[T.mul_start]}} & stage_q[T.mul_start].visible;

  // Fill the dimensions above the lanes with zeros
  assign out_row   = (HEAD_DIM * BF16_W)'(lane_out);

  // Read the accumulator row when the row has history
  if (T.acc_read == 0) begin : g_read_at_entry
    assign read_ctx   = prob_i.tag.ctx;
    assign read_row   = prob_i.tag.row;
    assign read_valid = prob_valid_i && prob_i.acc_read;
  end else begin : g_read_later
    assign read_ctx   = stage_q[T.acc_read].tag.ctx;
    assign read_row   = stage_q[T.acc_read].tag.row;
    assign read_valid = valid_q[T.acc_read] && stage_q[T.acc_read].acc_read;
  end

  yr_ctx_acc_store #(
      .WIDTH(AccBits)
  ) u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (read_valid),
      .rd_ctx_i         (read_ctx),
      .rd_row_i         (read_row),
      .rd_data_o        (acc_rdata),
      .wr_valid_i       (write_valid),
      .wr_ctx_i         (stage_q[T.write].tag.ctx),
      .wr_row_i         (stage_q[T.write].tag.row),
      .wr_data_i        (acc_write),
      .sched_rd_valid_i (acc_rd_valid_i),
      .sched_rd_i       (acc_rd_i),
      .sched_rd_ready_o (acc_rd_ready_o),
      .sched_rsp_valid_o(acc_rsp_valid_o),
      .sched_rsp_o      (acc_rsp_o),
      .sched_rsp_ready_i(acc_rsp_ready_i),
      .sched_wr_valid_i (acc_wr_valid_i),
      .sched_wr_i       (acc_wr_i),
      .sched_wr_ready_o (acc_wr_ready_o)
  );

  // Start a row with no history from zero
  always_ff @(posedge clk_i) begin
    if (valid_q[T.acc_ready-1]) begin
      acc_old_q <= stage_q[T.acc_ready-1].acc_read ? acc_rdata : '0;
    end
  end

  // Write the new row back, one register later when that makes the distance odd
  assign write_valid = valid_q[T.write] && !stage_q[T.write].tag.fin;

  if (T.write > AddDone) begin : g_write_reg
    fp32_t [LANES-1:0] acc_new_q;
    always_ff @(posedge clk_i) begin
      if (valid_q[AddDone]) begin
        acc_new_q <= acc_new;
      end
    end
    assign acc_write = acc_new_q;
  end else begin : g_write_direct
    assign acc_write = acc_new;
  end

  // Report the page once its last row is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticket_done_valid_o <= 1'b0;
    end else begin
      ticket_done_valid_o <= write_valid && stage_q[T.write].tag.page_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid && stage_q[T.write].tag.page_end) begin
      ticket_done_o.ctx <= stage_q[T.write].tag.ctx;
      ticket_done_o.err <= stage_q[T.write].tag.err;
    end
  end

  // Write out the rows of the finalize pass
  yr_out_writer u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (fin_job_valid_i),
      .job_i       (fin_job_i),
      .row_valid_i (valid_q[T.out] && stage_q[T.out].tag.fin),
      .row_ctx_i   (stage_q[T.out].tag.ctx),
      .row_index_i (stage_q[T.out].tag.row),
      .row_data_i  (out_row),
      .credit_o    (out_credit_o),
      .req_valid_o (out_req_valid_o),
      .req_o       (out_req_o),
      .req_ready_i (out_req_ready_i),
      .beat_valid_o(out_beat_valid_o),
      .beat_o      (out_beat_o),
      .beat_ready_i(out_beat_ready_i),
      .rsp_valid_i (out_rsp_valid_i),
      .rsp_i       (out_rsp_i),
      .done_valid_o(fin_done_valid_o),
      .done_o      (fin_done_o)
  );

  if ((LANES < ScaleGroups) || (LANES > HEAD_DIM) || (LANES % ScaleGroups != 0)) begin : g_bad_lanes
    $error("yr_pv_array: LANES must be a multiple of ScaleGroups up to HEAD_DIM");
  end

  `YR_ASSERT_KNOWN(prob_valid_known_a, prob_valid_i)
  `YR_ASSERT_KNOWN(v_word_valid_known_a, v_word_valid_i)
  `YR_ASSERT(sum_timing_a, sum_valid == {LANES{valid_q[T.sum_done]}})
  `YR_ASSERT(scale_copies_a, group_scale_valid == {ScaleGroups{valid_q[T.acc_ready]}})
  `YR_ASSERT(scaled_timing_a, scaled_valid == {LANES{valid_q[ScaledDone]}})
  `YR_ASSERT(new_timing_a, new_valid == {LANES{valid_q[AddDone]}})
  `YR_ASSERT(out_timing_a, out_valid == {LANES{valid_q[T.out] && stage_q[T.out].tag.fin}})
  `YR_ASSERT_NEVER(v_copy_fin_a, v_copy && prob_i.tag.fin)

endmodule
