// Reorder buffer read-out and per-client delivery

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_rd_path_deliver
  import yr_pkg::*;
#(
    localparam int unsigned TagW = $clog2(NUM_RD_TAGS),
    localparam int unsigned ClientW = $clog2(NUM_RD_CLIENTS),
    localparam int unsigned WordW = $clog2(ROB_WORDS_PER_TAG),
    localparam int unsigned LaneW = $clog2(ROB_BEATS_PER_WORD),
    localparam int unsigned RobAddrW = $clog2(ROB_WORDS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               grant_valid_i,
    input logic [   TagW-1:0] grant_tag_i,
    input logic [ClientW-1:0] grant_client_i,
    input logic [BEATS_W-1:0] tag_beats_m1_i[NUM_RD_TAGS],
    input logic [NUM_RD_TAGS-1:0] tag_held_i,

    input logic             write_valid_i,
    input logic [ TagW-1:0] write_tag_i,
    input logic [WordW-1:0] write_word_i,
    input logic             write_err_i,

    output logic                  read_valid_o,
    output logic [  RobAddrW-1:0] read_addr_o,
    input  logic [ROB_WORD_W-1:0] read_data_i,

    output rd_word_t                      word_o,
    output logic                          stream_is_v_o,
    output logic     [NUM_RD_CLIENTS-1:0] word_valid_o,
    input  logic     [NUM_RD_CLIENTS-1:0] word_ready_i,

    output logic            free_valid_o,
    output logic [TagW-1:0] free_tag_o
);
  `include "yr_assert.svh"

  localparam int unsigned QueuePtrW = TagW;
  localparam int unsigned QueueCountW = $clog2(NUM_RD_TAGS + 1);
  localparam int unsigned ChunkWords = 8;
  localparam int unsigned ChunkW = $clog2(ChunkWords);
  localparam int unsigned WrittenW = $clog2(ROB_WORDS_PER_TAG + 1);
  localparam int unsigned OutDepth = 2;

  // The stream gets each pair as K chunk 0, V chunk 0, K chunk 1, V chunk 1
  typedef enum logic [1:0] {
    PHASE_K0 = 2'd0,
    PHASE_V0 = 2'd1,
    PHASE_K1 = 2'd2,
    PHASE_V1 = 2'd3
  } phase_e;

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [TagW-1:0]    tag;
    logic               is_v;
    logic [1:0]         beats_m1;
    logic               last;
    logic               err;
  } meta_t;

  typedef struct packed {
    logic [ROB_WORD_W-1:0] data;
    meta_t                 meta;
  } out_t;

  // Per-tag state
  logic [WrittenW-1:0] written_q[NUM_RD_TAGS];
  logic [ROB_WORDS_PER_TAG-1:0] err_q[NUM_RD_TAGS];

  // Per-client queues of tags in issue order
  logic [TagW-1:0] queue_q[NUM_RD_CLIENTS][NUM_RD_TAGS];
  logic [QueuePtrW-1:0] head_q[NUM_RD_CLIENTS];
  logic [QueuePtrW-1:0] tail_q[NUM_RD_CLIENTS];
  logic [QueueCountW-1:0] count_q[NUM_RD_CLIENTS];
  logic [WordW-1:0] next_word_q[NUM_RD_CLIENTS];
  phase_e phase_q;
  logic [ChunkW-1:0] chunk_word_q;

  // Read pipeline and output buffer
  logic issued_q;
  meta_t issued_meta_q;
  logic pending_q;
  meta_t pending_meta_q;
  out_t out_q[OutDepth];
  logic out_head_q;
  logic out_tail_q;
  logic [1:0] out_count_q;
  logic [NUM_RD_CLIENTS-1:0] ready_hint_q;

  // Candidate word of every client
  logic [TagW-1:0] cand_tag[NUM_RD_CLIENTS];
  logic [WordW-1:0] cand_word[NUM_RD_CLIENTS];
  logic [WordW-1:0] cand_words_m1[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] cand_valid;
  logic [NUM_RD_CLIENTS-1:0] cand_last;
  logic [LaneW-1:0] cand_lanes_m1[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] cand_err;
  logic [QueuePtrW-1:0] stream_v_ptr;
  logic [TagW-1:0] stream_k_tag;
  logic [TagW-1:0] stream_v_tag;
  logic stream_have;
  logic [ChunkW-1:0] chunk_last;
  logic stream_chunk_end;

  logic can_read;
  logic [NUM_RD_CLIENTS-1:0] eligible;
  logic [NUM_RD_CLIENTS-1:0] preferred;
  logic [NUM_RD_CLIENTS-1:0] pick_request;
  logic [NUM_RD_CLIENTS-1:0] pick;
  logic picked;
  logic [ClientW-1:0] pick_client;
  logic [TagW-1:0] pick_tag;
  logic [WordW-1:0] pick_word;
  logic pick_last;
  logic [LaneW-1:0] pick_lanes_m1;
  logic pick_err;
  meta_t pick_meta;

  logic [NUM_RD_CLIENTS-1:0] push;
  logic [NUM_RD_CLIENTS-1:0] pop;
  logic [1:0] pop_count[NUM_RD_CLIENTS];
  out_t out_head;
  logic out_valid;
  logic out_fire;

  // Find the next word of each client
  assign stream_v_ptr = head_q[RD_STREAM] + 1'b1;
  assign stream_k_tag = queue_q[RD_STREAM][head_q[RD_STREAM]];
  assign stream_v_tag = queue_q[RD_STREAM][stream_v_ptr];
  assign stream_have = phase_q[0] ? count_q[RD_STREAM] >= QueueCountW'(2)
                                  : count_q[RD_STREAM] != '0;

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (c == int'(RD_STREAM)) begin
        cand_tag[c]  = phase_q[0] ? stream_v_tag : stream_k_tag;
        cand_word[c] = {phase_q[1], chunk_word_q};
      end else begin
        cand_tag[c]  = queue_q[c][head_q[c]];
        cand_word[c] = next_word_q[c];
      end
      cand_words_m1[c] = tag_beats_m1_i[cand_tag[c]][BEATS_W-1:LaneW];
      cand_lanes_m1[c] = tag_beats_m1_i[cand_tag[c]][LaneW-1:0];
      cand_err[c] = err_q[cand_tag[c]][cand_word[c]];
      cand_last[c] = cand_word[c] == cand_words_m1[c];
      cand_valid[c] = ((c == int'(RD_STREAM)) ? stream_have && !tag_held_i[cand_tag[c]]
                                              : count_q[c] != '0) &&
          (WrittenW'(cand_word[c]) < written_q[cand_tag[c]]);
    end
  end

  // Split each stream burst into chunks of up to eight words
  assign chunk_last = (phase_q[1] || !cand_words_m1[RD_STREAM][WordW-1])
                    ? cand_words_m1[RD_STREAM][ChunkW-1:0] : ChunkW'(ChunkWords - 1);
  assign stream_chunk_end = chunk_word_q == chunk_last;

  // Read first for clients that were ready last cycle. A word that waits at the shared output
  // blocks every client, so the others are read only when none of those has a word.
  assign can_read = !write_valid_i &&
      (3'(out_count_q) + 3'(issued_q) + 3'(pending_q) < 3'(OutDepth));
  assign eligible = can_read ? cand_valid : '0;
  assign preferred = eligible & ready_hint_q;

  assign pick_request = (preferred != '0) ? preferred : eligible;
  assign picked = pick_request != '0;

  yr_arb_rr #(
      .N(NUM_RD_CLIENTS)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pick_request),
      .accept_i (picked),
      .gnt_o    (pick),
      .gnt_idx_o(pick_client)
  );

  // Select the picked candidate with its one-hot grant. Each candidate looks up its burst length
  // and error flag by its own tag, so that no lookup follows the arbiter.
  always_comb begin
    pick_tag  = '0;
    pick_word = '0;
    pick_last = 1'b0;
    pick_lanes_m1 = '0;
    pick_err = 1'b0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      pick_tag |= pick[c] ? cand_tag[c] : '0;
      pick_word |= pick[c] ? cand_word[c] : '0;
      pick_last |= pick[c] && cand_last[c];
      pick_lanes_m1 |= pick[c] ? cand_lanes_m1[c] : '0;
      pick_err |= pick[c] && cand_err[c];
    end
  end

  always_comb begin
    pick_meta.client = pick_client;
    pick_meta.tag = pick_tag;
    pick_meta.is_v = pick[RD_STREAM] && phase_q[0];
    pick_meta.last = pick_last;
    pick_meta.beats_m1 = pick_last ? pick_lanes_m1 : LaneW'(ROB_BEATS_PER_WORD - 1);
    pick_meta.err = pick_err;
  end

  assign read_valid_o = picked;
  assign read_addr_o  = {pick_tag, pick_word};

  // Count written words and keep their error flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_RD_TAGS; t++) written_q[t] <= '0;
    end else begin
      if (grant_valid_i) written_q[grant_tag_i] <= '0;
      if (write_valid_i) written_q[write_tag_i] <= written_q[write_tag_i] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i) err_q[write_tag_i][write_word_i] <= write_err_i;
  end

  // Advance the client that was picked
  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      push[c] = grant_valid_i && grant_client_i == ClientW'(c);
    end
    pop = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      pop_count[c] = '0;
      if (pick[c]) begin
        if (c == int'(RD_STREAM)) begin
          pop[c] = stream_chunk_end &&
              (phase_q == PHASE_V1 || (phase_q == PHASE_V0 && !cand_words_m1[c][WordW-1]));
          pop_count[c] = pop[c] ? 2'd2 : 2'd0;
        end else begin
          pop[c] = cand_last[c];
          pop_count[c] = cand_last[c] ? 2'd1 : 2'd0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        head_q[c] <= '0;
        tail_q[c] <= '0;
        count_q[c] <= '0;
        next_word_q[c] <= '0;
      end
      phase_q <= PHASE_K0;
      chunk_word_q <= '0;
      ready_hint_q <= '0;
    end else begin
      ready_hint_q <= word_ready_i;

      // Form the sums ahead of the pick, which only selects one of them
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        logic [QueueCountW-1:0] count_kept;
        count_kept = count_q[c] + QueueCountW'(push[c]);
        if (push[c]) tail_q[c] <= tail_q[c] + 1'b1;
        unique case (pop_count[c])
          2'd1: begin
            head_q[c]  <= head_q[c] + QueuePtrW'(1);
            count_q[c] <= count_kept - QueueCountW'(1);
          end
          2'd2: begin
            head_q[c]  <= head_q[c] + QueuePtrW'(2);
            count_q[c] <= count_kept - QueueCountW'(2);
          end
          default: count_q[c] <= count_kept;
        endcase
        if (pick[c] && c != int'(RD_STREAM))
          next_word_q[c] <= cand_last[c] ? '0 : next_word_q[c] + 1'b1;
      end

      if (pick[RD_STREAM]) begin
        if (stream_chunk_end) begin
          chunk_word_q <= '0;
          phase_q <= pop[RD_STREAM] ? PHASE_K0 : phase_e'(phase_q + 1'b1);
        end else begin
          chunk_word_q <= chunk_word_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (push[c]) queue_q[c][tail_q[c]] <= grant_tag_i;
    end
  end

  // Carry the read through the command register and the buffer's one-cycle latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      issued_q  <= picked;
      pending_q <= issued_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (picked) issued_meta_q <= pick_meta;
    if (issued_q) pending_meta_q <= issued_meta_q;
  end

  // Hold up to two words for the shared output
  assign out_head  = out_q[out_head_q];
  assign out_valid = out_count_q != '0;
  assign out_fire  = (word_valid_o & word_ready_i) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= 1'b0;
      out_tail_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (pending_q) out_tail_q <= !out_tail_q;
      if (out_fire) out_head_q <= !out_head_q;
      out_count_q <= out_count_q + 2'(pending_q) - 2'(out_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_q) begin
      out_q[out_tail_q].data <= read_data_i;
      out_q[out_tail_q].meta <= pending_meta_q;
    end
  end

  always_comb begin
    word_valid_o = '0;
    if (out_valid) word_valid_o[out_head.meta.client] = 1'b1;
  end

  assign word_o.data = out_head.data;
  assign word_o.beats_m1 = out_head.meta.beats_m1;
  assign word_o.last = out_head.meta.last;
  assign word_o.err = out_head.meta.err;
  assign stream_is_v_o = out_head.meta.is_v;

  // Free a tag once its last word is taken
  assign free_valid_o = out_fire && out_head.meta.last;
  assign free_tag_o = out_head.meta.tag;

  // Queues and buffer
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_queue_check
    `YR_ASSERT_NEVER(queue_overflow_a, push[c] && count_q[c] == QueueCountW'(NUM_RD_TAGS))
    `YR_ASSERT_NEVER(queue_underflow_a, count_q[c] < QueueCountW'(pop_count[c]))
  end
  `YR_ASSERT_STABLE(word_stable_a, word_valid_o != '0, (word_valid_o & word_ready_i) != '0, {
                    word_valid_o, word_o, stream_is_v_o})
  `YR_ASSERT_NEVER(out_overflow_a, pending_q && !out_fire && out_count_q == 2'(OutDepth))
  `YR_ASSERT_NEVER(read_unwritten_a, picked && !cand_valid[pick_client])
  `YR_ASSERT_NEVER(read_during_write_a, picked && write_valid_i)
  `YR_ASSERT(written_in_range_a,
             write_valid_i |-> WrittenW'(write_word_i) == written_q[write_tag_i])
  `YR_ASSERT(written_within_burst_a,
             write_valid_i |-> write_word_i <= tag_beats_m1_i[write_tag_i][BEATS_W-1:LaneW])
  `YR_ASSERT(stream_pop_pair_a, pop_count[RD_STREAM] != '0 |-> count_q[RD_STREAM] >= 2)
  `YR_ASSERT_KNOWN(word_valid_known_a, word_valid_o)

endmodule
