// KV write copy mover

`include "yr_assert.svh"

module yr_kv_write_move
  import yr_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = 3,
    parameter  int unsigned RING_WORDS  = 64,
    parameter  int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned ChunkRowsW  = $clog2(BURST_ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Copy chunks from each source
    input  logic  [NUM_SOURCES-1:0]                 chunk_valid_i,
    input  addr_t [NUM_SOURCES-1:0]                 chunk_src_i,
    input  addr_t [NUM_SOURCES-1:0]                 chunk_dst_i,
    input  logic  [NUM_SOURCES-1:0][ChunkRowsW-1:0] chunk_rows_m1_i,
    output logic  [NUM_SOURCES-1:0]                 chunk_ready_o,
    output logic  [NUM_SOURCES-1:0]                 busy_o,
    output logic  [NUM_SOURCES-1:0]                 error_o,

    // Read client
    output logic     rd_req_valid_o,
    output rd_req_t  rd_req_o,
    input  logic     rd_req_ready_i,
    input  logic     rd_word_valid_i,
    input  rd_word_t rd_word_i,
    output logic     rd_word_ready_o,

    // Write client
    output logic     wr_req_valid_o,
    output wr_req_t  wr_req_o,
    input  logic     wr_req_ready_i,
    output logic     wr_beat_valid_o,
    output wr_beat_t wr_beat_o,
    input  logic     wr_beat_ready_i,
    input  logic     wr_rsp_valid_i,
    input  wr_rsp_t  wr_rsp_i
);

  localparam int unsigned SourceW = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;
  localparam int unsigned RingW = $clog2(RING_WORDS);
  localparam int unsigned SpaceW = $clog2(RING_WORDS + 1);
  localparam int unsigned BoundaryShift = 12;
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned RowShift = $clog2(ROW_BYTES);
  localparam int unsigned BoundaryBeatW = BoundaryShift - BeatShift;
  localparam int unsigned BurstBeatW = BEATS_W + 1;
  localparam int unsigned WordsW = $clog2(MAX_BURST_BEATS / ROB_BEATS_PER_WORD + 1);
  localparam int unsigned BeatSelW = $clog2(ROB_BEATS_PER_WORD);
  localparam int unsigned OutstandingW = $clog2(QUEUE_DEPTH + NUM_WR_TAGS + 1) + 1;

  typedef struct packed {
    addr_t                 src;
    addr_t                 dst;
    logic [ChunkRowsW-1:0] rows_m1;
  } chunk_t;

  typedef struct packed {
    logic [SourceW-1:0]    source;
    addr_t                 dst;
    logic [ChunkRowsW-1:0] rows_m1;
  } write_job_t;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Pick one source per chunk
  chunk_t [NUM_SOURCES-1:0] chunk_in;
  logic chunk_valid;
  chunk_t chunk;
  logic chunk_ready;
  logic [SourceW-1:0] chunk_source;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      chunk_in[s].src = chunk_src_i[s];
      chunk_in[s].dst = chunk_dst_i[s];
      chunk_in[s].rows_m1 = chunk_rows_m1_i[s];
    end
  end

  yr_kv_write_share #(
      .REQ_T   (chunk_t),
      .RSP_T   (logic),
      .N       (NUM_SOURCES),
      .RESPONSE(1'b0)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(chunk_valid_i),
      .req_i      (chunk_in),
      .req_ready_o(chunk_ready_o),
      .rsp_valid_o(),
      .rsp_o      (),
      .out_valid_o(chunk_valid),
      .out_o      (chunk),
      .out_ready_i(chunk_ready),
      .rsp_valid_i(1'b0),
      .rsp_i      (1'b0),
      .rsp_ready_o()
  );

  always_comb begin
    chunk_source = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (chunk_ready_o[s]) chunk_source = SourceW'(s);
    end
  end

  // Accept a chunk once the ring has room for all of its words
  logic [SpaceW-1:0] space_q;
  logic [WordsW-1:0] chunk_words;
  logic issue_valid_q;
  logic issue_second_q;
  logic issue_free;
  logic queue_ready;
  logic chunk_take;

  assign chunk_words = WordsW'({chunk.rows_m1, 1'b0}) + WordsW'(2);
  assign issue_free  = !issue_valid_q || (rd_req_ready_i && !issue_second_q);
  assign chunk_ready = issue_free && queue_ready && (space_q >= SpaceW'(chunk_words));
  assign chunk_take  = chunk_valid && chunk_ready;

  // Split the source read at a 4 KiB boundary
  logic [BurstBeatW-1:0] total_beats;
  logic [BoundaryBeatW:0] boundary_beats;
  logic split;
  addr_t issue_addr_q;
  logic [BEATS_W-1:0] issue_beats_m1_q;
  addr_t second_addr_q;
  logic [BEATS_W-1:0] second_beats_m1_q;

  assign total_beats = BurstBeatW'({chunk.rows_m1, 3'b000}) + BurstBeatW'(ROW_BEATS);
  assign boundary_beats = (BoundaryBeatW + 1)'(1 << BoundaryBeatW) -
                          (BoundaryBeatW + 1)'(chunk.src[BoundaryShift-1:BeatShift]);
  assign split = ((BoundaryBeatW + 1)'(total_beats) > boundary_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_second_q <= 1'b0;
    end else if (chunk_take) begin
      issue_valid_q  <= 1'b1;
      issue_second_q <= split;
    end else if (issue_valid_q && rd_req_ready_i) begin
      issue_valid_q  <= issue_second_q;
      issue_second_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_take) begin
      issue_addr_q  <= chunk.src;
      second_addr_q <= {chunk.src[AXI_ADDR_W-1:BoundaryShift] + 1'b1, BoundaryShift'(0)};
      if (split) begin
        issue_beats_m1_q  <= BEATS_W'(boundary_beats - 1'b1);
        second_beats_m1_q <= BEATS_W'((BoundaryBeatW + 1)'(total_beats) - boundary_beats - 1'b1);
      end else begin
        issue_beats_m1_q  <= BEATS_W'(total_beats - 1'b1);
        second_beats_m1_q <= '0;
      end
    end else if (issue_valid_q && rd_req_ready_i && issue_second_q) begin
      issue_addr_q <= second_addr_q;
      issue_beats_m1_q <= second_beats_m1_q;
    end
  end

  assign rd_req_valid_o = issue_valid_q;
  assign rd_req_o.addr = issue_addr_q;
  assign rd_req_o.beats_m1 = issue_beats_m1_q;

  // Queue the writes in read order
  write_job_t queue_in;
  write_job_t head;
  logic head_valid;
  logic head_pop;

  assign queue_in.source = chunk_source;
  assign queue_in.dst = chunk.dst;
  assign queue_in.rows_m1 = chunk.rows_m1;

  yr_fifo #(
      .T    (write_job_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(chunk_take),
      .push_i      (queue_in),
      .push_ready_o(queue_ready),
      .pop_valid_o (head_valid),
      .pop_o       (head),
      .pop_ready_i (head_pop),
      .count_o     ()
  );

  // Stage each arriving word, then write it when the ring port is free. Reads of the write side
  // win the port, because a granted write burst must present a beat in every cycle.
  logic stage_valid_q;
  logic [ROB_WORD_W-1:0] stage_data_q;
  logic stage_err_q;
  logic ram_read;
  logic stage_write;
  logic word_take;
  logic [RingW-1:0] write_ptr_q;
  logic [RingW-1:0] read_ptr_q;
  logic [SpaceW-1:0] filled_q;
  logic [RING_WORDS-1:0] word_err_q;
  logic [ROB_WORD_W-1:0] ram_rdata;

  assign stage_write = stage_valid_q && !ram_read;
  assign rd_word_ready_o = run_q && (!stage_valid_q || !ram_read);
  assign word_take = rd_word_valid_i && rd_word_ready_o;

  // Words are counted per chunk, so the burst end flag is not needed
  logic unused_word_last;

  assign unused_word_last = rd_word_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (word_take) begin
      stage_valid_q <= 1'b1;
    end else if (stage_write) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_take) begin
      stage_data_q <= rd_word_i.data;
      stage_err_q  <= rd_word_i.err;
    end
  end

  yr_ram_1p #(
      .WIDTH(ROB_WORD_W),
      .DEPTH(RING_WORDS)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_read || stage_write),
      .write_i(!ram_read),
      .addr_i (ram_read ? read_ptr_q : write_ptr_q),
      .wdata_i(stage_data_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      filled_q    <= '0;
      space_q     <= SpaceW'(RING_WORDS);
      word_err_q  <= '0;
    end else begin
      if (stage_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        word_err_q[write_ptr_q] <= stage_err_q;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      filled_q <= filled_q + SpaceW'(stage_write) - SpaceW'(ram_read);
      space_q  <= space_q + SpaceW'(ram_read) - (chunk_take ? SpaceW'(chunk_words) : '0);
    end
  end

  // Stream each chunk as one write burst once all of its words are in the ring
  typedef enum logic [1:0] {
    W_IDLE,
    W_LOAD,
    W_REQUEST,
    W_STREAM
  } w_state_e;

  w_state_e w_state_q;
  logic [SourceW-1:0] w_source_q;
  addr_t w_dst_q;
  logic [BEATS_W-1:0] w_beats_m1_q;
  logic [BEATS_W-1:0] w_beat_q;
  logic [WordsW-1:0] w_words_left_q;
  logic prefetch_q;
  logic [ROB_WORD_W-1:0] current_q;
  logic [WordsW-1:0] head_words;
  logic w_start;
  logic beat_take;
  logic word_done;
  logic last_beat;

  assign head_words = WordsW'({head.rows_m1, 1'b0}) + WordsW'(2);
  assign w_start = (w_state_q == W_IDLE) && head_valid && (filled_q >= SpaceW'(head_words));
  assign ram_read = w_start || (w_state_q == W_LOAD) || prefetch_q;
  assign beat_take = (w_state_q == W_STREAM) && wr_beat_ready_i;
  assign word_done = beat_take && (w_beat_q[BeatSelW-1:0] == '1);
  assign last_beat = (w_beat_q == w_beats_m1_q);
  assign head_pop = beat_take && last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_state_q <= W_IDLE;
      prefetch_q <= 1'b0;
      w_beat_q <= '0;
      w_words_left_q <= '0;
    end else begin
      prefetch_q <= 1'b0;
      unique case (w_state_q)
        W_IDLE: begin
          if (w_start) begin
            w_state_q <= W_LOAD;
            w_words_left_q <= head_words - WordsW'(1);
          end
        end
        W_LOAD: begin
          w_state_q <= W_REQUEST;
          w_words_left_q <= w_words_left_q - 1'b1;
        end
        W_REQUEST: begin
          w_beat_q <= '0;
          if (wr_req_ready_i) w_state_q <= W_STREAM;
        end
        W_STREAM: begin
          if (beat_take) begin
            w_beat_q <= w_beat_q + 1'b1;
            if (last_beat) w_state_q <= W_IDLE;
          end
          if (word_done && !last_beat && (w_words_left_q != '0)) begin
            prefetch_q <= 1'b1;
            w_words_left_q <= w_words_left_q - 1'b1;
          end
        end
        default: w_state_q <= W_IDLE;
      endcase
    end
  end

  // The ring output holds the next word, so a word is moved into the beat register as the
  // previous one finishes and the following read goes out in the next cycle
  always_ff @(posedge clk_i) begin
    if (w_start) begin
      w_source_q <= head.source;
      w_dst_q <= head.dst;
      w_beats_m1_q <= BEATS_W'({head.rows_m1, 3'b111});
    end
    if (w_state_q == W_LOAD || word_done) begin
      current_q <= ram_rdata;
    end
  end

  assign wr_req_valid_o = (w_state_q == W_REQUEST);
  assign wr_req_o.addr = w_dst_q;
  assign wr_req_o.beats_m1 = w_beats_m1_q;
  assign wr_req_o.cookie = WR_COOKIE_W'(w_source_q);

  assign wr_beat_valid_o = (w_state_q == W_STREAM);
  assign wr_beat_o.data = current_q[w_beat_q[BeatSelW-1:0]*AXI_DATA_W+:AXI_DATA_W];
  assign wr_beat_o.strb = '1;
  assign wr_beat_o.last = last_beat;

  // Count chunks per source from acceptance to their write response
  logic [NUM_SOURCES-1:0][OutstandingW-1:0] outstanding_q;
  logic [SourceW-1:0] read_source;
  logic read_err;
  logic [SourceW-1:0] rsp_source;

  assign read_source = w_start ? head.source : w_source_q;
  assign read_err = ram_read && word_err_q[read_ptr_q];
  assign rsp_source = SourceW'(wr_rsp_i.cookie);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        outstanding_q[s] <= outstanding_q[s] + OutstandingW'(chunk_ready_o[s] && chunk_valid_i[s]) -
            OutstandingW'(wr_rsp_valid_i && (rsp_source == SourceW'(s)));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      busy_o[s] = (outstanding_q[s] != '0);
      error_o[s] = (read_err && (read_source == SourceW'(s))) ||
                   (wr_rsp_valid_i && wr_rsp_i.err && (rsp_source == SourceW'(s)));
    end
  end

  // Checks
  logic [BoundaryBeatW:0] write_end;

  assign write_end = (BoundaryBeatW + 1)'(wr_req_o.addr[BoundaryShift-1:BeatShift]) +
                     (BoundaryBeatW + 1)'(wr_req_o.beats_m1);

  `YR_ASSERT_STABLE(a_rd_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `YR_ASSERT_STABLE(a_wr_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `YR_ASSERT_STABLE(a_wr_beat_stable, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `YR_ASSERT(a_write_in_4k,
             wr_req_valid_o |-> (write_end < (BoundaryBeatW + 1)'(1 << BoundaryBeatW)))
  `YR_ASSERT(
      a_read_in_4k,
      rd_req_valid_o |-> (((BoundaryBeatW + 1)'(rd_req_o.addr[BoundaryShift-1:BeatShift]) + (BoundaryBeatW + 1)'(rd_req_o.beats_m1)) < (BoundaryBeatW + 1)'(1 << BoundaryBeatW)))
  `YR_ASSERT(a_chunk_aligned,
             chunk_take |-> (chunk.src[RowShift-1:0] == '0 && chunk.dst[RowShift-1:0] == '0))
  `YR_ASSERT(a_full_words, word_take |-> (rd_word_i.beats_m1 == 2'(ROB_BEATS_PER_WORD - 1)))
  `YR_ASSERT_NEVER(a_stage_overrun, word_take && stage_valid_q && !stage_write)
  `YR_ASSERT_NEVER(a_ring_overrun, stage_write && (filled_q == SpaceW'(RING_WORDS)))
  `YR_ASSERT_NEVER(a_ring_underrun, ram_read && (filled_q == '0))
  `YR_ASSERT_NEVER(a_space_over, space_q > SpaceW'(RING_WORDS))
  `YR_ASSERT(a_rsp_owned, wr_rsp_valid_i |-> (outstanding_q[rsp_source] != '0))
  `YR_ASSERT_NEVER(a_read_past_chunk, prefetch_q && (w_state_q != W_STREAM))

`ifndef SYNTHESIS
  // Note the word count at the end of each accepted chunk, so that a write burst is seen to start
  // only after its own words and those of every earlier chunk have arrived
  longint unsigned words_accepted_q;
  longint unsigned words_arrived_q;
  longint unsigned chunk_end_q[$];
  longint unsigned head_end;
  logic head_known;

  always_comb begin
    head_known = chunk_end_q.size() != 0;
    head_end = head_known ? chunk_end_q[0] : 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_accepted_q <= 0;
      words_arrived_q <= 0;
      chunk_end_q.delete();
    end else begin
      if (chunk_take) begin
        words_accepted_q <= words_accepted_q + longint'(chunk_words);
        chunk_end_q.push_back(words_accepted_q + longint'(chunk_words));
      end
      if (word_take) words_arrived_q <= words_arrived_q + 1;
      if (head_pop && head_known) void'(chunk_end_q.pop_front());
    end
  end

  `YR_ASSERT(a_write_after_read, w_start |-> (head_known && words_arrived_q >= head_end))
`endif

endmodule
