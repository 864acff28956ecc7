// Read path and reorder buffer proof

module yr_rd_path_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [NUM_RD_CLIENTS-1:0] req_valid_i,
    input rd_req_t [NUM_RD_CLIENTS-1:0] req_i,
    input logic    [NUM_RD_CLIENTS-1:0] word_ready_i,
    input logic                         hold_i,

    input logic                 m_axi_arready_i,
    input logic                 m_axi_rvalid_i,
    input logic [AXI_RID_W-1:0] m_axi_rid_i,
    input logic [          1:0] m_axi_rresp_i,

    input logic                      choose_i,
    input logic [$clog2(NUM_RD_CLIENTS)-1:0] chosen_client_i,
    input logic [BEATS_W-1:0]        chosen_beat_i
);
  localparam int unsigned TagW = $clog2(NUM_RD_TAGS);
  localparam int unsigned ClientW = $clog2(NUM_RD_CLIENTS);
  localparam int unsigned LaneW = $clog2(ROB_BEATS_PER_WORD);
  localparam int unsigned WordW = BEATS_W - LaneW;
  localparam int unsigned SerialW = 4;

  rd_req_t [NUM_RD_CLIENTS-1:0] req;
  logic [NUM_RD_CLIENTS-1:0] req_ready;
  rd_word_t word;
  logic stream_is_v;
  logic [NUM_RD_CLIENTS-1:0] word_valid;
  logic [$clog2(NUM_RD_TAGS+1)-1:0] stream_tags;
  logic arvalid;
  logic [AXI_RID_W-1:0] arid;
  addr_t araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic rlast;

  // Keep the address bits inside 4 KiB, which the path only passes through
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_req
    assign req[c].addr = {(AXI_ADDR_W - 12)'(0), req_i[c].addr[11:0]};
    assign req[c].beats_m1 = req_i[c].beats_m1;
  end

  yr_rd_path u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_sel_i('0),
      .attr_cfg_i('0),
      .req_valid_i(req_valid_i),
      .req_i(req),
      .req_ready_o(req_ready),
      .word_o(word),
      .stream_is_v_o(stream_is_v),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready_i),
      .hold_i(hold_i),
      .stream_tags_o(stream_tags),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o(arid),
      .m_axi_araddr_o(araddr),
      .m_axi_arlen_o(arlen),
      .m_axi_arsize_o(arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(rready),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(rdata),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(rlast)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Number the bursts of each client in issue order, the stream by K and V pairs
  logic [SerialW-1:0] issued_q[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] req_wait_q;
  rd_req_t [NUM_RD_CLIENTS-1:0] req_last_q;
  logic [BEATS_W-1:0] stream_k_beats_m1_q;

  // Mark one beat of one burst, chosen freely at its grant
  logic chosen_q;
  logic chosen_r_done_q;
  logic chosen_delivered_q;
  logic [TagW-1:0] chosen_tag_q;
  logic [ClientW-1:0] chosen_client_q;
  logic [SerialW-1:0] chosen_serial_q;
  logic [BEATS_W-1:0] chosen_beat_q;
  logic [BEATS_W-1:0] chosen_beats_m1_q;
  logic choose;
  logic [ClientW-1:0] grant_client;
  logic granted;

  always_comb begin
    grant_client = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (req_ready[c]) grant_client = ClientW'(c);
    end
  end

  assign granted = req_ready != '0;
  assign choose = granted && !chosen_q && choose_i && (chosen_client_i == grant_client)
      && (chosen_beat_i <= req[grant_client].beats_m1);

  // Model the subordinate: AR ids in flight and the beats sent on each
  logic [NUM_RD_TAGS-1:0] ar_open_q;
  logic [BEATS_W-1:0] r_beat_q[NUM_RD_TAGS];
  logic [BEATS_W-1:0] ar_beats_m1_q[NUM_RD_TAGS];
  logic r_done;
  logic [TagW-1:0] r_tag;

  assign r_tag = TagW'(m_axi_rid_i);
  assign r_done = m_axi_rvalid_i && rready;
  assign rlast = (r_beat_q[r_tag] == ar_beats_m1_q[r_tag]);
  assign rdata = AXI_DATA_W'(chosen_q && !chosen_r_done_q && r_tag == chosen_tag_q
                             && r_beat_q[r_tag] == chosen_beat_q);

  // Follow the delivered words of each client
  logic [SerialW-1:0] delivered_q[NUM_RD_CLIENTS];
  logic [WordW-1:0] word_index_q[NUM_RD_CLIENTS];
  logic [WordW-1:0] v_word_index_q;
  logic fire;
  logic [ClientW-1:0] fire_client;
  logic [SerialW-1:0] fire_serial;
  logic [WordW-1:0] fire_word;

  always_comb begin
    fire_client = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (word_valid[c]) fire_client = ClientW'(c);
    end
  end

  assign fire = (word_valid & word_ready_i) != '0;

  always_comb begin
    if (fire_client == ClientW'(RD_STREAM)) begin
      fire_serial = SerialW'({delivered_q[fire_client][SerialW-2:0], stream_is_v});
      fire_word = stream_is_v ? v_word_index_q : word_index_q[fire_client];
    end else begin
      fire_serial = delivered_q[fire_client];
      fire_word = word_index_q[fire_client];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        issued_q[c] <= '0;
        delivered_q[c] <= '0;
        word_index_q[c] <= '0;
      end
      v_word_index_q <= '0;
      req_wait_q <= '0;
      chosen_q <= 1'b0;
      chosen_r_done_q <= 1'b0;
      ar_open_q <= '0;
    end else begin
      req_wait_q <= req_valid_i & ~req_ready;
      req_last_q <= req;
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (req_ready[c]) issued_q[c] <= issued_q[c] + 1'b1;
      end
      if (req_ready[RD_STREAM] && !issued_q[RD_STREAM][0]) begin
        stream_k_beats_m1_q <= req[RD_STREAM].beats_m1;
      end

      if (choose) begin
        chosen_q <= 1'b1;
        chosen_tag_q <= u_dut.grant_tag;
        chosen_client_q <= grant_client;
        chosen_serial_q <= issued_q[grant_client];
        chosen_beat_q <= chosen_beat_i;
        chosen_beats_m1_q <= req[grant_client].beats_m1;
      end

      if (arvalid && m_axi_arready_i) begin
        ar_open_q[TagW'(arid)] <= 1'b1;
        r_beat_q[TagW'(arid)] <= '0;
        ar_beats_m1_q[TagW'(arid)] <= BEATS_W'(arlen);
      end
      if (r_done) begin
        r_beat_q[r_tag] <= r_beat_q[r_tag] + 1'b1;
        if (rlast) ar_open_q[r_tag] <= 1'b0;
        if (chosen_q && r_tag == chosen_tag_q && r_beat_q[r_tag] == chosen_beat_q) begin
          chosen_r_done_q <= 1'b1;
        end
      end

      if (fire) begin
        if (fire_client == ClientW'(RD_STREAM) && stream_is_v) begin
          v_word_index_q <= word.last ? '0 : v_word_index_q + 1'b1;
          if (word.last) begin
            delivered_q[fire_client] <= delivered_q[fire_client] + 1'b1;
            word_index_q[fire_client] <= '0;
          end
        end else begin
          word_index_q[fire_client] <= word.last ? '0 : word_index_q[fire_client] + 1'b1;
          if (word.last && fire_client != ClientW'(RD_STREAM)) begin
            delivered_q[fire_client] <= delivered_q[fire_client] + 1'b1;
          end
        end
      end
    end
  end

  // Constrain the clients and the subordinate
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (req_wait_q[c]) begin
          assume (req_valid_i[c] && req_i[c] == req_last_q[c]);
        end
        if (req_valid_i[c]) begin
          assume (13'(req_i[c].addr[11:0]) + (13'(req_i[c].beats_m1) + 13'd1) * 13'(BEAT_BYTES)
                  <= 13'd4096);
        end
      end
      if (req_valid_i[RD_STREAM] && issued_q[RD_STREAM][0]) begin
        assume (req_i[RD_STREAM].beats_m1 == stream_k_beats_m1_q);
      end
      if (m_axi_rvalid_i) begin
        assume (m_axi_rid_i < AXI_RID_W'(NUM_RD_TAGS) && ar_open_q[r_tag]);
      end
    end
  end

  // Check issue order, tag use and every beat through the buffer
  logic [ROB_BEATS_PER_WORD-1:0] word_marks;
  logic at_chosen_word;

  always_comb begin
    for (int l = 0; l < ROB_BEATS_PER_WORD; l++) begin
      word_marks[l] = word.data[l*AXI_DATA_W] && (LaneW'(l) <= word.beats_m1);
    end
  end

  assign at_chosen_word = chosen_q && fire_client == chosen_client_q
      && fire_serial == chosen_serial_q && fire_word == chosen_beat_q[BEATS_W-1:LaneW];

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (granted) begin
        tag_not_reused : assert (!ar_open_q[u_dut.grant_tag]
                                 && !(chosen_q && u_dut.grant_tag == chosen_tag_q
                                      && !chosen_delivered_q));
      end
      if (arvalid) begin
        ar_id_free : assert (!ar_open_q[TagW'(arid)]);
      end
      if (fire) begin
        if (at_chosen_word) begin
          chosen_beat_delivered : assert (word_marks == ROB_BEATS_PER_WORD'(1 << chosen_beat_q[LaneW-1:0]));
          chosen_word_last : assert (word.last == (chosen_beat_q[BEATS_W-1:LaneW]
                                                   == chosen_beats_m1_q[BEATS_W-1:LaneW]));
        end else begin
          no_stray_beat : assert (word_marks == '0);
        end
        if (chosen_q && fire_client == chosen_client_q && fire_serial == chosen_serial_q
            && word.last) begin
          burst_not_cut : assert (fire_word == chosen_beats_m1_q[BEATS_W-1:LaneW]
                                  && word.beats_m1 == chosen_beats_m1_q[LaneW-1:0]);
        end
      end
    end
  end

  // Note when the chosen burst's last word leaves
  always_ff @(posedge clk_i) begin
    if (!rst_ni || choose) begin
      chosen_delivered_q <= 1'b0;
    end else if (fire && chosen_q && fire_client == chosen_client_q
                 && fire_serial == chosen_serial_q && word.last) begin
      chosen_delivered_q <= 1'b1;
    end
  end

endmodule
