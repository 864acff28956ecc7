// QK array

module yr_qk_array
  import yr_pkg::*;
  import yr_fp_pkg::*;
#(
    // Dimensions computed, one lane each. Fewer than HEAD_DIM only for layout at a reduced size.
    parameter int unsigned LANES = HEAD_DIM
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [FP32_W-1:0] scale_i,

    input  logic    ticket_valid_i,
    input  ticket_t ticket_i,
    output logic    ticket_ready_o,

    input logic [NUM_CONTEXTS-1:0] loading_i,
    input ctx_t                    release_ctx_i,
    input logic [    MAX_ROWS-1:0] release_stat_i,
    input logic [    MAX_ROWS-1:0] release_acc_i,

    input  logic     word_valid_i,
    input  rd_word_t word_i,
    input  logic     word_is_v_i,
    output logic     word_ready_o,

    input  logic     fin_valid_i,
    input  fin_req_t fin_i,
    output logic     fin_ready_o,

    input  logic  q_wr_valid_i,
    input  q_wr_t q_wr_i,
    output logic  q_wr_ready_o,

    input  logic     mask_wr_valid_i,
    input  mask_wr_t mask_wr_i,
    output logic     mask_wr_ready_o,

    output logic    v_word_valid_o,
    output v_word_t v_word_o,
    input  logic    v_release_valid_i,
    input  logic    v_release_slot_i,

    output logic     fin_job_valid_o,
    output fin_req_t fin_job_o,
    input  logic     out_credit_i,

    output logic       score_valid_o,
    output score_row_t score_o,

    output logic    busy_valid_o,
    output tenant_t busy_tenant_o
);
  `include "yr_assert.svh"

  localparam int unsigned LaneBits = LANES * BF16_W;
  localparam int unsigned TreeLat = $clog2(LANES) * FP32_ADD_LAT;
  localparam int unsigned ReadStage = 1;
  localparam int unsigned MulStage = 2;
  localparam int unsigned TreeStage = MulStage + BF16_MUL_LAT;
  localparam int unsigned ScaleStage = TreeStage + TreeLat;
  localparam int unsigned MaskStage = ScaleStage + FP32_MUL_LAT;
  localparam int unsigned DimsPerWord = ROB_WORD_W / BF16_W;
  localparam int unsigned DimShift = $clog2(DimsPerWord);
  localparam softmax_timing_t SoftmaxT = softmax_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_MAX_LAT, EXP2_LAT, RECIP_LAT
  );
  localparam pv_timing_t PvT = pv_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_BF16_MUL_LAT, TO_BF16_LAT
  );
  localparam int unsigned GroupCycles = stream_group_cycles(
      SoftmaxT.write, PvT.acc_read, PvT.write
  );
  // log2(e) rounded to FP32
  localparam logic [FP32_W-1:0] Log2E = 32'h3fb8_aa3b;

  logic [MaskStage:0] valid_q;
  row_tag_t [MaskStage:0] tag_q;
  logic [ScaleStage:0][GROUP_TOKENS-1:0] tokens_q;
  logic [MaskStage:MulStage][GROUP_TOKENS-1:0] visible_q;
  qk_issue_t issue;
  logic issue_valid;

  logic k_word_valid;
  logic [GROUP_WORD_W-1:0] k_word_index;
  logic k_copy;
  logic [GROUP_WORDS-1:0][ROB_WORD_W-1:0] k_load_q;
  logic [GROUP_WORDS-1:0][ROB_WORD_W-1:0] k_lane_q;
  logic [LaneBits-1:0] q_rdata;
  logic [LaneBits-1:0] q_row_q;
  logic [MAX_NODES-1:0] mask_rdata;
  logic [NODE_W-1:0] read_node_q;
  logic read_tree_q;

  logic [GROUP_TOKENS-1:0] mul_valid;
  logic [LANES-1:0][GROUP_TOKENS-1:0] product_valid;
  fp32_t [LANES-1:0][GROUP_TOKENS-1:0] product;
  fp32_t scale;
  logic scale_valid;
  fp32_t [GROUP_TOKENS-1:0] dot;
  fp32_t [GROUP_TOKENS-1:0] scaled;
  logic [GROUP_TOKENS-1:0] dot_valid;
  logic [GROUP_TOKENS-1:0] scaled_valid;

  // Take in words and issue rows
  yr_qk_array_issue #(
      .GROUP_CYCLES(GroupCycles)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ticket_valid_i   (ticket_valid_i),
      .ticket_i         (ticket_i),
      .ticket_ready_o   (ticket_ready_o),
      .loading_i        (loading_i),
      .release_ctx_i    (release_ctx_i),
      .release_stat_i   (release_stat_i),
      .release_acc_i    (release_acc_i),
      .word_valid_i     (word_valid_i),
      .word_i           (word_i),
      .word_is_v_i      (word_is_v_i),
      .word_ready_o     (word_ready_o),
      .fin_valid_i      (fin_valid_i),
      .fin_i            (fin_i),
      .fin_ready_o      (fin_ready_o),
      .k_word_valid_o   (k_word_valid),
      .k_word_index_o   (k_word_index),
      .k_copy_i         (k_copy),
      .v_word_valid_o   (v_word_valid_o),
      .v_word_o         (v_word_o),
      .v_release_valid_i(v_release_valid_i),
      .v_release_slot_i (v_release_slot_i),
      .fin_job_valid_o  (fin_job_valid_o),
      .fin_job_o        (fin_job_o),
      .out_credit_i     (out_credit_i),
      .issue_valid_o    (issue_valid),
      .issue_o          (issue),
      .busy_valid_o     (busy_valid_o),
      .busy_tenant_o    (busy_tenant_o)
  );

  // Carry the row tag down the pipeline
  assign valid_q[0] = issue_valid;
  assign tag_q[0] = issue.tag;
  assign tokens_q[0] = issue.tokens;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[MaskStage:1] <= '0;
    end else begin
      valid_q[MaskStage:1] <= valid_q[MaskStage-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[MaskStage:1] <= tag_q[MaskStage-1:0];
    tokens_q[ScaleStage:1] <= tokens_q[ScaleStage-1:0];
    visible_q[MaskStage:MulStage+1] <= visible_q[MaskStage-1:MulStage];
  end

  // Read the Q row and the mask row of stream rows
  yr_ctx_ram #(
      .WIDTH(LaneBits)
  ) u_q_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(issue_valid && !issue.tag.fin),
      .rd_ctx_i  (issue.tag.ctx),
      .rd_row_i  (issue.tag.row),
      .rd_data_o (q_rdata),
      .wr_valid_i(q_wr_valid_i),
      .wr_ctx_i  (q_wr_i.ctx),
      .wr_row_i  (q_wr_i.row),
      .wr_data_i (q_wr_i.data[LaneBits-1:0]),
      .wr_ready_o(q_wr_ready_o)
  );

  yr_ctx_ram #(
      .WIDTH(MAX_NODES)
  ) u_mask_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(issue_valid && !issue.tag.fin && issue.tree),
      .rd_ctx_i  (issue.tag.ctx),
      .rd_row_i  (issue.tag.row),
      .rd_data_o (mask_rdata),
      .wr_valid_i(mask_wr_valid_i),
      .wr_ctx_i  (mask_wr_i.ctx),
      .wr_row_i  (mask_wr_i.row),
      .wr_data_i (mask_wr_i.mask),
      .wr_ready_o(mask_wr_ready_o)
  );

  always_ff @(posedge clk_i) begin
    read_node_q <= issue.node;
    read_tree_q <= issue.tree;
    if (valid_q[ReadStage] && !tag_q[ReadStage].fin) begin
      q_row_q <= q_rdata;
    end
  end

  // Apply the ancestor mask to the group's tokens
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < GROUP_TOKENS; j++) begin
      visible_q[MulStage][j] <= tokens_q[ReadStage][j] &&
          (!read_tree_q || mask_rdata[read_node_q+NODE_W'(j)]);
    end
  end

  // Load K words and move the group's K rows to the lanes as its first row is read
  assign k_copy = valid_q[ReadStage] && tag_q[ReadStage].group_start;

  always_ff @(posedge clk_i) begin
    if (k_word_valid) begin
      k_load_q[k_word_index] <= word_i.data;
    end
    if (k_copy) begin
      k_lane_q <= k_load_q;
    end
  end

  // Multiply the scale by log2(e) once, held in the multiplier's output register
  yr_fp32_mul #(
      .SATURATE(1'b1)
  ) u_scale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      (fp32_t'(scale_i)),
      .b_i      (fp32_t'(Log2E)),
      .valid_o  (scale_valid),
      .product_o(scale)
  );

  // Multiply each dimension with the four K rows
  assign mul_valid = {GROUP_TOKENS{valid_q[MulStage]}} & tokens_q[MulStage];

  for (genvar d = 0; d < LANES; d++) begin : g_dim
    bf16_t [GROUP_TOKENS-1:0] k;

    for (genvar j = 0; j < GROUP_TOKENS; j++) begin : g_token
      assign k[j] = k_lane_q[2*j+(d>>DimShift)][(d&(DimsPerWord-1))*BF16_W+:BF16_W];
    end

    yr_qk_array_lane u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (mul_valid),
        .q_i      (q_row_q[d*BF16_W+:BF16_W]),
        .k_i      (k),
        .valid_o  (product_valid[d]),
        .product_o(product[d])
    );
  end

  // Sum and scale each token's products
  for (genvar j = 0; j < GROUP_TOKENS; j++) begin : g_token
    fp32_t [LANES-1:0] operands;
    logic  [LANES-1:0] operands_valid;

    for (genvar d = 0; d < LANES; d++) begin : g_dim
      assign operands[d] = product[d][j];
      assign operands_valid[d] = product_valid[d][j];
    end

    yr_adder_tree #(
        .INPUTS  (LANES),
        .SATURATE(1'b1)
    ) u_tree (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (operands_valid[0]),
        .operands_i(operands),
        .valid_o   (dot_valid[j]),
        .sum_o     (dot[j])
    );

    yr_fp32_mul #(
        .SATURATE(1'b1)
    ) u_scale_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (dot_valid[j]),
        .a_i      (dot[j]),
        .b_i      (scale),
        .valid_o  (scaled_valid[j]),
        .product_o(scaled[j])
    );

    `YR_ASSERT(lanes_agree_a, (operands_valid == '0) || (operands_valid == '1))
    `YR_ASSERT(tree_timing_a, dot_valid[j] == (valid_q[ScaleStage] && tokens_q[ScaleStage][j]))
  end

  // Mask the scores and register them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_valid_o <= 1'b0;
    end else begin
      score_valid_o <= valid_q[MaskStage];
    end
  end

  always_ff @(posedge clk_i) begin
    score_o.tag <= tag_q[MaskStage];
    score_o.visible <= visible_q[MaskStage];
    for (int j = 0; j < GROUP_TOKENS; j++) begin
      score_o.score[j] <= visible_q[MaskStage][j] ? scaled[j] : FP32_NEG_INF;
    end
  end

  if ((LANES < 2) || (LANES > HEAD_DIM)) begin : g_bad_lanes
    $error("yr_qk_array: LANES must lie between 2 and HEAD_DIM");
  end

`ifndef SYNTHESIS
  // Track the query and mask rows written into each context since its last load started
  logic [NUM_CONTEXTS-1:0] loading_q;
  logic [NUM_CONTEXTS-1:0][MAX_ROWS-1:0] q_written_q;
  logic [NUM_CONTEXTS-1:0][MAX_ROWS-1:0] mask_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= '0;
      q_written_q <= '0;
      mask_written_q <= '0;
    end else begin
      loading_q <= loading_i;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (loading_i[c] && !loading_q[c]) begin
          q_written_q[c] <= '0;
          mask_written_q[c] <= '0;
        end
      end
      if (q_wr_valid_i && q_wr_ready_o) q_written_q[q_wr_i.ctx][q_wr_i.row] <= 1'b1;
      if (mask_wr_valid_i && mask_wr_ready_o) mask_written_q[mask_wr_i.ctx][mask_wr_i.row] <= 1'b1;
    end
  end

  // No row of a job may read a query or mask row that its own load has not written
  `YR_ASSERT(q_row_written_a,
             (issue_valid && !issue.tag.fin) |-> q_written_q[issue.tag.ctx][issue.tag.row])
  `YR_ASSERT(
      mask_row_written_a,
      (issue_valid && !issue.tag.fin && issue.tree) |-> mask_written_q[issue.tag.ctx][issue.tag.row])
`endif

  `YR_ASSERT_KNOWN(scale_known_a, scale_i)
  `YR_ASSERT(scale_ready_a, valid_q[MulStage] |-> scale_valid)
  `YR_ASSERT(visible_tokens_a,
             valid_q[MaskStage] |-> ((scaled_valid & visible_q[MaskStage]) == visible_q[MaskStage]))

endmodule
