// Online softmax

module yr_softmax
  import yr_pkg::*;
  import yr_fp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       score_valid_i,
    input score_row_t score_i,

    output logic      prob_valid_o,
    output prob_row_t prob_o,

    input  logic     stat_rd_valid_i,
    input  ctx_row_t stat_rd_i,
    output logic     stat_rd_ready_o,

    output logic      stat_rsp_valid_o,
    output row_stat_t stat_rsp_o,
    input  logic      stat_rsp_ready_i,

    input  logic     stat_wr_valid_i,
    input  stat_wr_t stat_wr_i,
    output logic     stat_wr_ready_o
);
  `include "yr_assert.svh"

  localparam softmax_timing_t T = softmax_timing(
      CTX_RAM_LAT, FP32_ADD_LAT, FP32_MUL_LAT, FP32_MAX_LAT, EXP2_LAT, RECIP_LAT
  );
  localparam int unsigned Last = T.write;
  localparam int unsigned ScoreMaxDone = 2 * FP32_MAX_LAT;
  localparam int unsigned SubDone = T.max_done + FP32_ADD_LAT;
  localparam int unsigned MulDone = T.out + FP32_MUL_LAT;
  localparam int unsigned SumDone = T.out + 2 * FP32_ADD_LAT;
  localparam int unsigned Alpha = GROUP_TOKENS;

  // Row record, each field valid from the stage that sets it
  typedef struct packed {
    row_tag_t                 tag;
    logic [GROUP_TOKENS-1:0]  visible;
    fp32_t [GROUP_TOKENS-1:0] score;
    logic                     read;
    fp32_t                    m_old;
    fp32_t                    l_old;
    logic                     seen_old;
    fp32_t                    score_max;
    fp32_t                    m_new;
    fp32_t [GROUP_TOKENS:0]   arg;
    fp32_t [GROUP_TOKENS:0]   power;
    fp32_t                    recip;
    fp32_t                    l_scaled;
    fp32_t                    prob_sum;
  } stage_t;

  stage_t entry;
  stage_t [Last:1] stage_q;
  logic [Last:1] valid_q;
  row_stat_t rd_stat;

  fp32_t [1:0] pair_max;
  logic [1:0] pair_valid;
  fp32_t score_max;
  logic score_max_valid;
  fp32_t m_old_join;
  fp32_t score_max_join;
  fp32_t m_new;
  logic m_new_valid;
  fp32_t neg_m_new;
  fp32_t [GROUP_TOKENS:0] diff;
  logic [GROUP_TOKENS:0] diff_valid;
  fp32_t [GROUP_TOKENS:0] power;
  logic [GROUP_TOKENS:0] power_valid;
  fp32_t recip;
  logic recip_valid;
  fp32_t [GROUP_TOKENS:0] power_out;
  fp32_t recip_out;
  fp32_t l_scaled;
  logic l_scaled_valid;
  fp32_t prob_sum;
  logic prob_sum_valid;
  fp32_t l_new;
  logic l_new_valid;
  logic [Last:1] stream;
  logic [Last:1] final_row;
  row_stat_t wr_stat;

  // Read statistics except in a job's first group
  always_comb begin
    entry = '0;
    entry.tag = score_i.tag;
    entry.visible = score_i.visible;
    entry.score = score_i.score;
    entry.read = score_valid_i && (score_i.tag.fin || !score_i.tag.first);
  end

  always_comb begin
    for (int k = 1; k <= Last; k++) begin
      stream[k] = valid_q[k] && !stage_q[k].tag.fin;
      final_row[k] = valid_q[k] && stage_q[k].tag.fin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Last-1:1], score_valid_i};
    end
  end

  // Move rows one stage on, then fill in what each stage produced
  always_ff @(posedge clk_i) begin
    stage_q[1] <= entry;
    for (int k = 2; k <= Last; k++) begin
      stage_q[k] <= stage_q[k-1];
    end

    // Take the old statistics, or those of an empty row
    stage_q[T.old_ready].seen_old <= stage_q[T.old_ready-1].read && rd_stat.seen;
    if (stage_q[T.old_ready-1].read && rd_stat.seen) begin
      stage_q[T.old_ready].m_old <= rd_stat.m;
      stage_q[T.old_ready].l_old <= rd_stat.l;
    end else begin
      stage_q[T.old_ready].m_old <= FP32_NEG_INF;
      stage_q[T.old_ready].l_old <= '0;
    end

    if (ScoreMaxDone < Last) begin
      stage_q[ScoreMaxDone+1].score_max <= score_max;
    end
    stage_q[T.max_done+1].m_new <= m_new;

    // Force exp2 to 0 for masked tokens and for rows with no history
    for (int j = 0; j < GROUP_TOKENS; j++) begin
      stage_q[SubDone+1].arg[j] <= stage_q[SubDone].visible[j] ? diff[j] : FP32_NEG_INF;
    end
    stage_q[SubDone+1].arg[Alpha] <= stage_q[SubDone].seen_old ? diff[Alpha] : FP32_NEG_INF;

    stage_q[T.exp_done+1].power   <= power;
    stage_q[T.recip_done+1].recip <= recip;
    stage_q[MulDone+1].l_scaled   <= l_scaled;
    stage_q[SumDone+1].prob_sum   <= prob_sum;
  end

  // Keep the statistics of all contexts
  assign wr_stat.m = stage_q[Last].m_new;
  assign wr_stat.l = l_new;
  assign wr_stat.seen = stage_q[Last].seen_old || (stage_q[Last].visible != '0);

  yr_ctx_stat_store u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (entry.read),
      .rd_ctx_i         (score_i.tag.ctx),
      .rd_row_i         (score_i.tag.row),
      .rd_stat_o        (rd_stat),
      .wr_valid_i       (l_new_valid),
      .wr_ctx_i         (stage_q[Last].tag.ctx),
      .wr_row_i         (stage_q[Last].tag.row),
      .wr_stat_i        (wr_stat),
      .sched_rd_valid_i (stat_rd_valid_i),
      .sched_rd_i       (stat_rd_i),
      .sched_rd_ready_o (stat_rd_ready_o),
      .sched_rsp_valid_o(stat_rsp_valid_o),
      .sched_rsp_o      (stat_rsp_o),
      .sched_rsp_ready_i(stat_rsp_ready_i),
      .sched_wr_valid_i (stat_wr_valid_i),
      .sched_wr_i       (stat_wr_i),
      .sched_wr_ready_o (stat_wr_ready_o)
  );

  // Take the maximum of the scores in pairs, then with the old one
  for (genvar i = 0; i < 2; i++) begin : g_pair
    yr_fp32_max u_max (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(score_valid_i && !score_i.tag.fin),
        .a_i    (score_i.score[2*i]),
        .b_i    (score_i.score[2*i+1]),
        .valid_o(pair_valid[i]),
        .max_o  (pair_max[i])
    );
  end

  yr_fp32_max u_score_max (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pair_valid[0]),
      .a_i    (pair_max[0]),
      .b_i    (pair_max[1]),
      .valid_o(score_max_valid),
      .max_o  (score_max)
  );

  assign m_old_join = stage_q[T.max_join].m_old;
  assign score_max_join = (T.max_join == ScoreMaxDone) ? score_max : stage_q[T.max_join].score_max;

  yr_fp32_max u_row_max (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stream[T.max_join]),
      .a_i    (m_old_join),
      .b_i    (score_max_join),
      .valid_o(m_new_valid),
      .max_o  (m_new)
  );

  // Subtract the new maximum and raise 2 to the result
  assign neg_m_new = '{sign: !m_new.sign, exp: m_new.exp, man: m_new.man};

  for (genvar j = 0; j <= GROUP_TOKENS; j++) begin : g_power
    fp32_t minuend;

    if (j == Alpha) begin : g_alpha
      assign minuend = stage_q[T.max_done].m_old;
    end else begin : g_score
      assign minuend = stage_q[T.max_done].score[j];
    end

    yr_fp32_add u_sub (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(m_new_valid),
        .a_i    (minuend),
        .b_i    (neg_m_new),
        .valid_o(diff_valid[j]),
        .sum_o  (diff[j])
    );

    yr_fp_exp2 u_exp2 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (stream[T.exp_start]),
        .x_i     (stage_q[T.exp_start].arg[j]),
        .valid_o (power_valid[j]),
        .result_o(power[j])
    );

    assign power_out[j] = (T.out - 1 == T.exp_done) ? power[j] : stage_q[T.out-1].power[j];
  end

  // Invert the sum for the finalize pass
  yr_fp_recip u_recip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(final_row[T.old_ready] && stage_q[T.old_ready].seen_old),
      .x_i(stage_q[T.old_ready].l_old),
      .valid_o(recip_valid),
      .result_o(recip)
  );

  assign recip_out = (T.out - 1 == T.recip_done) ? recip : stage_q[T.out-1].recip;

  // Hand the row to the PV array. A row that never saw a visible token finalizes to zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prob_valid_o <= 1'b0;
    end else begin
      prob_valid_o <= valid_q[T.out-1];
    end
  end

  always_ff @(posedge clk_i) begin
    prob_o.tag <= stage_q[T.out-1].tag;
    prob_o.acc_read <= stage_q[T.out-1].seen_old;
    if (stage_q[T.out-1].tag.fin) begin
      prob_o.visible <= '0;
      prob_o.alpha <= stage_q[T.out-1].seen_old ? recip_out : '0;
      prob_o.prob <= '0;
    end else begin
      prob_o.visible <= stage_q[T.out-1].visible;
      prob_o.alpha   <= power_out[Alpha];
      for (int j = 0; j < GROUP_TOKENS; j++) begin
        prob_o.prob[j] <= power_out[j];
      end
    end
  end

  // Update the sum to l * alpha plus the sum of p

  yr_fp32_mul u_l_scale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (stream[T.out]),
      .a_i      (stage_q[T.out].l_old),
      .b_i      (prob_o.alpha),
      .valid_o  (l_scaled_valid),
      .product_o(l_scaled)
  );

  yr_adder_tree #(
      .INPUTS(GROUP_TOKENS)
  ) u_prob_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (stream[T.out]),
      .operands_i(prob_o.prob),
      .valid_o   (prob_sum_valid),
      .sum_o     (prob_sum)
  );

  yr_fp32_add u_l_new (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stream[T.sum_join]),
      .a_i    ((MulDone == T.sum_join) ? l_scaled : stage_q[T.sum_join].l_scaled),
      .b_i    ((SumDone == T.sum_join) ? prob_sum : stage_q[T.sum_join].prob_sum),
      .valid_o(l_new_valid),
      .sum_o  (l_new)
  );

  `YR_ASSERT_KNOWN(score_valid_known_a, score_valid_i)
  `YR_ASSERT(pair_timing_a, score_max_valid == stream[ScoreMaxDone])
  `YR_ASSERT(sub_timing_a, diff_valid[0] == stream[SubDone])
  `YR_ASSERT(exp_timing_a, power_valid[0] == stream[T.exp_done])
  `YR_ASSERT(recip_timing_a,
             recip_valid == (final_row[T.recip_done] && stage_q[T.recip_done].seen_old))
  `YR_ASSERT(scale_timing_a, l_scaled_valid == stream[MulDone])
  `YR_ASSERT(sum_timing_a, prob_sum_valid == stream[SumDone])
  `YR_ASSERT(write_timing_a, l_new_valid == stream[Last])
  `YR_ASSERT(diff_lanes_a, (diff_valid == '0) || (diff_valid == '1))
  `YR_ASSERT(power_lanes_a, (power_valid == '0) || (power_valid == '1))
  `YR_ASSERT(pair_lanes_a, pair_valid[0] == pair_valid[1])

endmodule
