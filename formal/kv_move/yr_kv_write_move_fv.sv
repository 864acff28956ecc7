// KV write copy mover proof

module yr_kv_write_move_fv
  import yr_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned ChunkRowsW = $clog2(BURST_ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_SOURCES-1:0]                 chunk_valid_i,
    input addr_t [NUM_SOURCES-1:0]                 chunk_src_i,
    input addr_t [NUM_SOURCES-1:0]                 chunk_dst_i,
    input logic  [NUM_SOURCES-1:0][ChunkRowsW-1:0] chunk_rows_m1_i,

    input logic rd_req_ready_i,
    input logic rd_word_valid_i,
    input logic wr_req_ready_i,
    input logic wr_beat_ready_i,

    input logic choose_i
);
  localparam int unsigned CountW = 10;
  localparam int unsigned SourceW = $clog2(NUM_SOURCES);

  logic [NUM_SOURCES-1:0] chunk_ready;
  logic [NUM_SOURCES-1:0] busy;
  logic [NUM_SOURCES-1:0] error;
  logic rd_req_valid;
  rd_req_t rd_req;
  rd_word_t rd_word;
  logic rd_word_ready;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_beat_valid;
  wr_beat_t wr_beat;

  assign rd_word.data = '0;
  assign rd_word.beats_m1 = 2'(ROB_BEATS_PER_WORD - 1);
  assign rd_word.last = 1'b0;
  assign rd_word.err = 1'b0;

  // Keep the addresses inside the first 8 KiB, since the mover only adds to them
  addr_t [NUM_SOURCES-1:0] chunk_src;
  addr_t [NUM_SOURCES-1:0] chunk_dst;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_addr
    assign chunk_src[s] = {(AXI_ADDR_W - 12)'(0), chunk_src_i[s][11:0]};
    assign chunk_dst[s] = {(AXI_ADDR_W - 12)'(0), chunk_dst_i[s][11:0]};
  end

  yr_kv_write_move #(
      .NUM_SOURCES(NUM_SOURCES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .chunk_valid_i(chunk_valid_i),
      .chunk_src_i(chunk_src),
      .chunk_dst_i(chunk_dst),
      .chunk_rows_m1_i(chunk_rows_m1_i),
      .chunk_ready_o(chunk_ready),
      .busy_o(busy),
      .error_o(error),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_word_valid_i(rd_word_valid_i),
      .rd_word_i(rd_word),
      .rd_word_ready_o(rd_word_ready),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o(wr_req),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_o(wr_beat),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_rsp_valid_i(1'b0),
      .wr_rsp_i('0)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Count words of accepted chunks, words requested from the read path and words arrived
  logic [CountW-1:0] accepted_words_q;
  logic [CountW-1:0] requested_words_q;
  logic [CountW-1:0] arrived_words_q;
  logic [CountW-1:0] accepted_chunks_q;
  logic [CountW-1:0] started_chunks_q;
  logic [NUM_SOURCES-1:0] chunk_wait_q;
  addr_t [NUM_SOURCES-1:0] src_last_q;
  addr_t [NUM_SOURCES-1:0] dst_last_q;
  logic [NUM_SOURCES-1:0][ChunkRowsW-1:0] rows_last_q;
  logic take;
  logic [SourceW-1:0] take_source;
  logic [CountW-1:0] take_words;
  logic w_start;
  logic wr_request_seen_q;

  always_comb begin
    take_source = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (chunk_ready[s]) take_source = SourceW'(s);
    end
  end

  assign take = (chunk_ready & chunk_valid_i) != '0;
  assign take_words = (CountW'(chunk_rows_m1_i[take_source]) << 1) + 2'd2;
  assign w_start = wr_req_valid && !wr_request_seen_q;

  // Choose one accepted chunk freely and follow it to its write
  logic chosen_q;
  logic chosen_done_q;
  logic [CountW-1:0] chosen_index_q;
  logic [CountW-1:0] chosen_end_q;
  logic [ChunkRowsW-1:0] chosen_rows_m1_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_words_q <= '0;
      requested_words_q <= '0;
      arrived_words_q <= '0;
      accepted_chunks_q <= '0;
      started_chunks_q <= '0;
      chunk_wait_q <= '0;
      chosen_q <= 1'b0;
      wr_request_seen_q <= 1'b0;
    end else begin
      chunk_wait_q <= chunk_valid_i & ~chunk_ready;
      src_last_q <= chunk_src_i;
      dst_last_q <= chunk_dst_i;
      rows_last_q <= chunk_rows_m1_i;
      if (take) begin
        accepted_words_q <= accepted_words_q + take_words;
        accepted_chunks_q <= accepted_chunks_q + 1'b1;
      end
      if (take && choose_i && !chosen_q) begin
        chosen_q <= 1'b1;
        chosen_index_q <= accepted_chunks_q;
        chosen_end_q <= accepted_words_q + take_words;
        chosen_rows_m1_q <= chunk_rows_m1_i[take_source];
      end
      if (rd_req_valid && rd_req_ready_i) begin
        requested_words_q <= requested_words_q + CountW'((rd_req.beats_m1 + 1'b1) >> 2);
      end
      if (rd_word_valid_i && rd_word_ready) begin
        arrived_words_q <= arrived_words_q + 1'b1;
      end
      if (w_start) begin
        started_chunks_q <= started_chunks_q + 1'b1;
      end
      wr_request_seen_q <= wr_req_valid && !wr_req_ready_i;
    end
  end

  // Constrain the chunk sources and the read path, which returns words in issue order
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (chunk_wait_q[s]) begin
          assume (chunk_valid_i[s] && chunk_src_i[s] == src_last_q[s]
                  && chunk_dst_i[s] == dst_last_q[s] && chunk_rows_m1_i[s] == rows_last_q[s]);
        end
        if (chunk_valid_i[s]) begin
          assume (chunk_src_i[s][7:0] == '0 && chunk_dst_i[s][7:0] == '0);
          assume (13'(chunk_dst_i[s][11:0]) + (13'(chunk_rows_m1_i[s]) << 8) + 13'd256
                  <= 13'd4096);
        end
      end
      if (rd_word_valid_i) begin
        assume (requested_words_q != arrived_words_q);
      end
    end
  end

  // Check that a chunk is written only after its words and those of every earlier chunk arrived
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (chosen_q && !chosen_done_q && w_start && started_chunks_q == chosen_index_q) begin
        written_after_read : assert (CountW'(arrived_words_q - chosen_end_q)
                                     < CountW'(1 << (CountW - 1)));
        chunk_length : assert (wr_req.beats_m1 == BEATS_W'({chosen_rows_m1_q, 3'b111}));
      end
      words_in_order : assert (CountW'(requested_words_q - arrived_words_q)
                               <= CountW'(accepted_words_q - arrived_words_q));
    end
  end

  // Relate the counts to the mover's own state
  localparam int unsigned QueueDepth = QUEUE_DEPTH;
  localparam int unsigned QueuePtrW = $clog2(QUEUE_DEPTH);

  logic [CountW-1:0] ring_reads_q;
  logic [CountW-1:0] popped_words_q;
  logic [CountW-1:0] popped_chunks_q;
  logic [CountW-1:0] queued_words;
  logic [CountW-1:0] head_words;
  logic [CountW-1:0] chosen_offset;
  logic [CountW-1:0] words_to_chosen;
  logic [QueuePtrW-1:0] chosen_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_reads_q <= '0;
      chosen_done_q <= 1'b0;
      popped_words_q <= '0;
      popped_chunks_q <= '0;
    end else begin
      ring_reads_q <= ring_reads_q + CountW'(u_dut.ram_read);
      if (u_dut.head_pop && chosen_q && popped_chunks_q == chosen_index_q) begin
        chosen_done_q <= 1'b1;
      end
      if (u_dut.head_pop) begin
        popped_words_q <= popped_words_q + head_words;
        popped_chunks_q <= popped_chunks_q + 1'b1;
      end
    end
  end

  assign head_words = (CountW'(u_dut.head.rows_m1) << 1) + 2'd2;
  assign chosen_offset = chosen_index_q - popped_chunks_q;
  assign chosen_slot = QueuePtrW'(u_dut.u_queue.read_ptr_q + QueuePtrW'(chosen_offset));

  always_comb begin
    queued_words = '0;
    words_to_chosen = popped_words_q;
    for (int i = 0; i < QueueDepth; i++) begin
      if ((QueuePtrW + 1)'(QueuePtrW'(i - u_dut.u_queue.read_ptr_q)) < u_dut.u_queue.count_q) begin
        queued_words = queued_words + (CountW'(u_dut.u_queue.storage_q[i].rows_m1) << 1) + 2'd2;
        if (CountW'(QueuePtrW'(i - u_dut.u_queue.read_ptr_q)) <= chosen_offset) begin
          words_to_chosen = words_to_chosen
              + (CountW'(u_dut.u_queue.storage_q[i].rows_m1) << 1) + 2'd2;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      queue_count : assert (u_dut.u_queue.count_q <= (QueuePtrW + 1)'(QueueDepth)
                            && u_dut.u_queue.write_ptr_q
                               == QueuePtrW'(u_dut.u_queue.read_ptr_q + u_dut.u_queue.count_q)
                            && CountW'(accepted_chunks_q - popped_chunks_q)
                               == CountW'(u_dut.u_queue.count_q));
      queue_words : assert (CountW'(accepted_words_q - popped_words_q) == queued_words);
      space_count : assert (CountW'(u_dut.space_q)
                            == CountW'(64) - CountW'(accepted_words_q - ring_reads_q));
      fill_count : assert (CountW'(u_dut.filled_q) + CountW'(u_dut.stage_valid_q)
                           == CountW'(arrived_words_q - ring_reads_q));
      words_bounded : assert (CountW'(arrived_words_q - ring_reads_q) <= CountW'(65)
                              && u_dut.filled_q <= 7'd64
                              && CountW'(requested_words_q - arrived_words_q) <= CountW'(64)
                              && CountW'(accepted_words_q - requested_words_q) <= CountW'(64)
                              && CountW'(requested_words_q - arrived_words_q)
                                 <= CountW'(accepted_words_q - arrived_words_q)
                              && CountW'(accepted_words_q - ring_reads_q) <= CountW'(64));
      requests_cover : assert (CountW'(accepted_words_q - requested_words_q)
                               == (u_dut.issue_valid_q
                                   ? CountW'((u_dut.issue_beats_m1_q + 1'b1) >> 2)
                                     + (u_dut.issue_second_q
                                        ? CountW'((u_dut.second_beats_m1_q + 1'b1) >> 2) : '0)
                                   : '0));
      if (u_dut.w_state_q == 2'd0) begin
        reads_idle : assert (ring_reads_q == popped_words_q && !u_dut.prefetch_q);
      end else begin
        reads_busy : assert (CountW'(ring_reads_q + CountW'(u_dut.prefetch_q))
                             == CountW'(popped_words_q + head_words
                                        - CountW'(u_dut.w_words_left_q)));
        head_present : assert (u_dut.u_queue.count_q != '0);
        head_arrived : assert (CountW'(ring_reads_q + CountW'(u_dut.filled_q) - popped_words_q)
                               >= head_words);
        head_loaded : assert (u_dut.w_beats_m1_q == BEATS_W'({u_dut.head.rows_m1, 3'b111}));
      end
      if (u_dut.w_state_q == 2'd1) begin
        left_load : assert (CountW'(u_dut.w_words_left_q) == head_words - 1'b1);
      end
      if (u_dut.w_state_q == 2'd2) begin
        left_request : assert (CountW'(u_dut.w_words_left_q) == head_words - 2'd2);
      end
      if (u_dut.w_state_q == 2'd3) begin
        left_stream : assert (u_dut.w_beat_q <= u_dut.w_beats_m1_q
                              && CountW'(u_dut.w_words_left_q)
                                 == head_words - ((CountW'(u_dut.w_beat_q >> 2) + 2'd2 > head_words)
                                                  ? head_words : CountW'(u_dut.w_beat_q >> 2) + 2'd2));
      end
      if (u_dut.u_pick.held_q) begin
        held_offer_waits : assert (chunk_wait_q[u_dut.u_pick.held_index_q]);
      end
      take_matches : assert (take == u_dut.chunk_take);
      prefetch_in_stream : assert (!u_dut.prefetch_q || u_dut.w_state_q == 2'd3);
      started_count : assert (started_chunks_q
                              == popped_chunks_q + CountW'(u_dut.w_state_q == 2'd3
                                                           || (u_dut.w_state_q == 2'd2
                                                               && wr_request_seen_q)));
      if (chosen_q && !chosen_done_q) begin
        chosen_queued : assert (chosen_offset < CountW'(u_dut.u_queue.count_q)
                                && u_dut.u_queue.storage_q[chosen_slot].rows_m1 == chosen_rows_m1_q
                                && words_to_chosen == chosen_end_q);
      end
    end
  end

endmodule
