// AXI read path

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_rd_path
  import yr_pkg::*;
#(
    localparam int unsigned TagCountW = $clog2(NUM_RD_TAGS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    [NUM_RD_CLIENTS-1:0] req_valid_i,
    input  rd_req_t [NUM_RD_CLIENTS-1:0] req_i,
    input  access_sel_t [NUM_RD_CLIENTS-1:0] req_sel_i,
    output logic    [NUM_RD_CLIENTS-1:0] req_ready_o,

    output rd_word_t                      word_o,
    output logic                          stream_is_v_o,
    output logic     [NUM_RD_CLIENTS-1:0] word_valid_o,
    input  logic     [NUM_RD_CLIENTS-1:0] word_ready_i,

    input  logic                 hold_i,
    input  logic                 stream_held_i,
    input  ctx_t                 stream_ctx_i,
    input  logic [NUM_CONTEXTS-1:0] loading_i,
    output logic [TagCountW-1:0] stream_tags_o,

    input axi_attr_cfg_t attr_cfg_i,

    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic [  AXI_RID_W-1:0] m_axi_arid_o,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [ AXI_PROT_W-1:0] m_axi_arprot_o,
    output logic [AXI_CACHE_W-1:0] m_axi_arcache_o,
    output logic [  AXI_QOS_W-1:0] m_axi_arqos_o,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    input  logic [  AXI_RID_W-1:0] m_axi_rid_i,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i
);
  `include "yr_assert.svh"

  localparam int unsigned TagW = $clog2(NUM_RD_TAGS);
  localparam int unsigned ClientW = $clog2(NUM_RD_CLIENTS);
  localparam int unsigned WordW = $clog2(ROB_WORDS_PER_TAG);
  localparam int unsigned RobAddrW = $clog2(ROB_WORDS);

  logic grant_valid;
  logic [TagW-1:0] grant_tag;
  logic [ClientW-1:0] grant_client;
  logic [NUM_RD_TAGS-1:0] tag_busy;
  logic [BEATS_W-1:0] tag_beats_m1[NUM_RD_TAGS];
  logic [NUM_RD_TAGS-1:0] tag_held;
  logic free_valid;
  logic [TagW-1:0] free_tag;

  logic write_valid;
  logic [TagW-1:0] write_tag;
  logic [WordW-1:0] write_word;
  logic [ROB_WORD_W-1:0] write_data;
  logic write_err;

  logic read_valid;
  logic [RobAddrW-1:0] read_addr;
  logic [ROB_WORD_W-1:0] ram_rdata;
  logic ram_req;
  logic [RobAddrW-1:0] ram_addr;
  logic ram_req_q;
  logic ram_write_q;
  logic [RobAddrW-1:0] ram_addr_q;
  logic [ROB_WORD_W-1:0] ram_wdata_q;

  yr_rd_path_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_sel_i      (req_sel_i),
      .req_ready_o    (req_ready_o),
      .hold_i         (hold_i),
      .stream_held_i  (stream_held_i),
      .stream_ctx_i   (stream_ctx_i),
      .loading_i      (loading_i),
      .attr_cfg_i     (attr_cfg_i),
      .stream_tags_o  (stream_tags_o),
      .grant_valid_o  (grant_valid),
      .grant_tag_o    (grant_tag),
      .grant_client_o (grant_client),
      .tag_busy_o     (tag_busy),
      .tag_beats_m1_o (tag_beats_m1),
      .tag_held_o     (tag_held),
      .free_valid_i   (free_valid),
      .free_tag_i     (free_tag),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arqos_o  (m_axi_arqos_o)
  );

  yr_rd_path_gather u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid),
      .grant_tag_i   (grant_tag),
      .tag_busy_i    (tag_busy),
      .tag_beats_m1_i(tag_beats_m1),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .m_axi_rid_i   (m_axi_rid_i),
      .m_axi_rdata_i (m_axi_rdata_i),
      .m_axi_rresp_i (m_axi_rresp_i),
      .m_axi_rlast_i (m_axi_rlast_i),
      .write_valid_o (write_valid),
      .write_tag_o   (write_tag),
      .write_word_o  (write_word),
      .write_data_o  (write_data),
      .write_err_o   (write_err)
  );

  yr_rd_path_deliver u_deliver (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid),
      .grant_tag_i   (grant_tag),
      .grant_client_i(grant_client),
      .tag_beats_m1_i(tag_beats_m1),
      .tag_held_i    (tag_held),
      .write_valid_i (write_valid),
      .write_tag_i   (write_tag),
      .write_word_i  (write_word),
      .write_err_i   (write_err),
      .read_valid_o  (read_valid),
      .read_addr_o   (read_addr),
      .read_data_i   (ram_rdata),
      .word_o        (word_o),
      .stream_is_v_o (stream_is_v_o),
      .word_valid_o  (word_valid_o),
      .word_ready_i  (word_ready_i),
      .free_valid_o  (free_valid),
      .free_tag_o    (free_tag)
  );

  // Give the staged write the port, reads take the idle cycles
  assign ram_req  = write_valid || read_valid;
  assign ram_addr = write_valid ? {write_tag, write_word} : read_addr;

  // Drive the buffer from flops
  // The command is registered because the read pick into the address pins of the four macros
  // missed the clock. Writes pass the same register, so a read still never meets a write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q   <= 1'b0;
      ram_write_q <= 1'b0;
    end else begin
      ram_req_q   <= ram_req;
      ram_write_q <= write_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_req) begin
      ram_addr_q <= ram_addr;
    end
    if (write_valid) begin
      ram_wdata_q <= write_data;
    end
  end

  yr_ram_1p #(
      .WIDTH(ROB_WORD_W),
      .DEPTH(ROB_WORDS)
  ) u_rob (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req_q),
      .write_i(ram_write_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  `YR_ASSERT_NEVER(port_conflict_a, write_valid && read_valid)
  `YR_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)
  `YR_ASSERT_KNOWN(req_ready_known_a, req_ready_o)

`ifndef SYNTHESIS
  // Keep each client's granted bursts in issue order, the stream's K and V bursts apart, and
  // check every delivered word against the oldest burst
  localparam int unsigned NumQueues = NUM_RD_CLIENTS + 1;
  localparam int unsigned QueueW = $clog2(NumQueues);

  int unsigned burst_beats_q[NumQueues][$];
  int unsigned beats_seen_q[NumQueues];
  logic stream_v_next_q;
  logic [NUM_RD_TAGS-1:0] ar_open_q;
  logic [QueueW-1:0] word_queue;
  int unsigned word_head_beats;
  int unsigned word_seen;
  logic word_fire;

  assign word_fire = (word_valid_o & word_ready_i) != '0;

  always_comb begin
    word_queue = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (word_valid_o[c]) word_queue = QueueW'(c);
    end
    if (word_valid_o[RD_STREAM] && stream_is_v_o) word_queue = QueueW'(NUM_RD_CLIENTS);
    word_head_beats = (burst_beats_q[word_queue].size() != 0) ? burst_beats_q[word_queue][0] : 0;
    word_seen = beats_seen_q[word_queue] + int'(word_o.beats_m1) + 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQueues; q++) begin
        burst_beats_q[q].delete();
        beats_seen_q[q] <= 0;
      end
      stream_v_next_q <= 1'b0;
      ar_open_q <= '0;
    end else begin
      if (grant_valid) begin
        if (grant_client == ClientW'(RD_STREAM) && stream_v_next_q) begin
          burst_beats_q[NUM_RD_CLIENTS].push_back(int'(req_i[grant_client].beats_m1) + 1);
        end else begin
          burst_beats_q[grant_client].push_back(int'(req_i[grant_client].beats_m1) + 1);
        end
        if (grant_client == ClientW'(RD_STREAM)) stream_v_next_q <= !stream_v_next_q;
      end
      if (word_fire) begin
        if (word_o.last) begin
          beats_seen_q[word_queue] <= 0;
          if (burst_beats_q[word_queue].size() != 0) void'(burst_beats_q[word_queue].pop_front());
        end else begin
          beats_seen_q[word_queue] <= word_seen;
        end
      end
      ar_open_q <= (ar_open_q
          & ~((m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i)
              ? (NUM_RD_TAGS'(1) << m_axi_rid_i) : '0))
          | ((m_axi_arvalid_o && m_axi_arready_i) ? (NUM_RD_TAGS'(1) << m_axi_arid_o) : '0);
    end
  end

  `YR_ASSERT(a_word_of_issued_burst, word_fire |-> (word_head_beats != 0))
  `YR_ASSERT(a_burst_beats_in_order,
             word_fire |-> (word_o.last ? (word_seen == word_head_beats)
                                        : (word_seen < word_head_beats)))
  `YR_ASSERT(a_ar_tag_not_open, m_axi_arvalid_o |-> !ar_open_q[m_axi_arid_o])
`endif

endmodule
