// R channel capture and word gather

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_rd_path_gather
  import yr_pkg::*;
#(
    localparam int unsigned TagW  = $clog2(NUM_RD_TAGS),
    localparam int unsigned WordW = $clog2(ROB_WORDS_PER_TAG),
    localparam int unsigned LaneW = $clog2(ROB_BEATS_PER_WORD)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   grant_valid_i,
    input logic [       TagW-1:0] grant_tag_i,
    input logic [NUM_RD_TAGS-1:0] tag_busy_i,
    input logic [    BEATS_W-1:0] tag_beats_m1_i[NUM_RD_TAGS],

    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [ AXI_RID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

    output logic                  write_valid_o,
    output logic [      TagW-1:0] write_tag_o,
    output logic [     WordW-1:0] write_word_o,
    output logic [ROB_WORD_W-1:0] write_data_o,
    output logic                  write_err_o
);
  `include "yr_assert.svh"

  localparam int unsigned LastLane = ROB_BEATS_PER_WORD - 1;

  logic rready_q;
  logic beat_valid_q;
  logic [TagW-1:0] beat_tag_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic beat_err_q;
  logic beat_last_q;

  logic [BEATS_W-1:0] beat_count_q[NUM_RD_TAGS];
  logic [NUM_RD_TAGS-1:0] word_err_q;
  logic [LastLane-1:0][AXI_DATA_W-1:0] gather_q[NUM_RD_TAGS];

  logic stage_valid_q;
  logic [TagW-1:0] stage_tag_q;
  logic [WordW-1:0] stage_word_q;
  logic [ROB_WORD_W-1:0] stage_data_q;
  logic stage_err_q;

  logic [BEATS_W-1:0] beat_index;
  logic [LaneW-1:0] lane;
  logic word_done;
  logic word_err;
  logic [ROB_WORD_W-1:0] word_data;

  // Register the R channel, which is never back-pressured
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      beat_valid_q <= m_axi_rvalid_i && rready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      beat_tag_q  <= TagW'(m_axi_rid_i);
      beat_data_q <= m_axi_rdata_i;
      beat_err_q  <= m_axi_rresp_i != AXI_RESP_OKAY;
      beat_last_q <= m_axi_rlast_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  // Place the beat in its tag's gather register
  assign beat_index = beat_count_q[beat_tag_q];
  assign lane = beat_index[LaneW-1:0];
  assign word_done = beat_valid_q && (lane == LaneW'(LastLane) || beat_last_q);
  assign word_err = word_err_q[beat_tag_q] || beat_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_RD_TAGS; t++) beat_count_q[t] <= '0;
      word_err_q <= '0;
    end else begin
      if (grant_valid_i) begin
        beat_count_q[grant_tag_i] <= '0;
        word_err_q[grant_tag_i]   <= 1'b0;
      end
      if (beat_valid_q) begin
        beat_count_q[beat_tag_q] <= beat_index + 1'b1;
        word_err_q[beat_tag_q]   <= word_err && !word_done;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NUM_RD_TAGS; t++) begin
      for (int l = 0; l < LastLane; l++) begin
        if (beat_valid_q && beat_tag_q == TagW'(t) && lane == LaneW'(l)) begin
          gather_q[t][l] <= beat_data_q;
        end
      end
    end
  end

  // Complete the word with the current beat in its own lane
  always_comb begin
    for (int l = 0; l < LastLane; l++) begin
      word_data[l*AXI_DATA_W+:AXI_DATA_W] =
          (lane == LaneW'(l)) ? beat_data_q : gather_q[beat_tag_q][l];
    end
    word_data[LastLane*AXI_DATA_W+:AXI_DATA_W] = beat_data_q;
  end

  // Stage the finished word for the buffer write in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= word_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_done) begin
      stage_tag_q  <= beat_tag_q;
      stage_word_q <= beat_index[BEATS_W-1:LaneW];
      stage_data_q <= word_data;
      stage_err_q  <= word_err;
    end
  end

  assign write_valid_o = stage_valid_q;
  assign write_tag_o   = stage_tag_q;
  assign write_word_o  = stage_word_q;
  assign write_data_o  = stage_data_q;
  assign write_err_o   = stage_err_q;

  // R channel
  `YR_ASSERT_KNOWN(rvalid_known_a, m_axi_rvalid_i)
  `YR_ASSERT(rready_high_a, $past(rst_ni) |-> m_axi_rready_o)
  `YR_ASSERT(rid_outstanding_a, m_axi_rvalid_i && m_axi_rready_o |-> tag_busy_i[m_axi_rid_i])
  `YR_ASSERT(beat_count_a,
             beat_valid_q |-> beat_last_q == (beat_index == tag_beats_m1_i[beat_tag_q]))
  `YR_ASSERT_NEVER(beat_of_idle_tag_a, beat_valid_q && !tag_busy_i[beat_tag_q])
  `YR_ASSERT_NEVER(grant_during_beat_a, grant_valid_i && beat_valid_q && grant_tag_i == beat_tag_q)

`ifndef SYNTHESIS
  // Check that no gather lane is written twice before its word is staged
  logic [ROB_BEATS_PER_WORD-1:0] lanes_filled_q[NUM_RD_TAGS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_RD_TAGS; t++) lanes_filled_q[t] <= '0;
    end else if (beat_valid_q) begin
      lanes_filled_q[beat_tag_q] <= word_done ? '0 : lanes_filled_q[beat_tag_q] | (1 << lane);
    end
  end

  `YR_ASSERT_NEVER(gather_overwrite_a, beat_valid_q && lanes_filled_q[beat_tag_q][lane])
  `YR_ASSERT(gather_complete_a,
             word_done |-> lanes_filled_q[beat_tag_q] == ROB_BEATS_PER_WORD'((1 << lane) - 1))
`endif

endmodule
