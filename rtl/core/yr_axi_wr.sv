// AXI4 write port

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_axi_wr
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        [NUM_WR_CLIENTS-1:0] req_valid_i,
    input  wr_req_t                          req_i       [NUM_WR_CLIENTS],
    input  access_sel_t [NUM_WR_CLIENTS-1:0] req_sel_i,
    output logic        [NUM_WR_CLIENTS-1:0] req_ready_o,
    input  logic        [NUM_WR_CLIENTS-1:0] beat_valid_i,
    input  wr_beat_t                         beat_i      [NUM_WR_CLIENTS],
    output logic        [NUM_WR_CLIENTS-1:0] beat_ready_o,
    output logic        [NUM_WR_CLIENTS-1:0] rsp_valid_o,
    output wr_rsp_t                          rsp_o,

    input axi_attr_cfg_t attr_cfg_i,

    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [  AXI_WID_W-1:0] m_axi_awid_o,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot_o,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache_o,
    output logic [  AXI_QOS_W-1:0] m_axi_awqos_o,

    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,

    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    input  logic [AXI_WID_W-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i
);
  `include "yr_assert.svh"

  localparam int unsigned ClientW = $clog2(NUM_WR_CLIENTS);
  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned PageBeatW = $clog2(BoundaryBytes / BEAT_BYTES);
  localparam int unsigned AddrLsbW = $clog2(BEAT_BYTES);

  typedef logic [NUM_WR_CLIENTS-1:0] client_set_t;
  typedef logic [AXI_WID_W-1:0] tag_t;

  typedef struct packed {
    tag_t                 id;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
    access_sel_t          sel;
  } aw_t;

  typedef struct packed {
    client_set_t        client;
    logic [BEATS_W-1:0] beats_m1;
  } order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_t;

  // Running flag, low in reset so that no port takes a transfer
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Tags in flight
  logic [NUM_WR_TAGS-1:0] tag_busy_q;
  client_set_t tag_client_q[NUM_WR_TAGS];
  logic [WR_COOKIE_W-1:0] tag_cookie_q[NUM_WR_TAGS];
  logic [NUM_WR_TAGS-1:0] tag_free_gnt;
  tag_t free_tag;
  logic tag_available;

  yr_arb_prio #(
      .N(NUM_WR_TAGS)
  ) u_tag_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(~tag_busy_q),
      .gnt_o(tag_free_gnt),
      .gnt_idx_o(free_tag),
      .any_o(tag_available)
  );

  // Fixed priority among clients, completions first
  client_set_t client_gnt;
  logic [ClientW-1:0] unused_client_idx;
  logic client_any;
  wr_req_t granted_req;
  access_sel_t granted_sel;
  logic grant;
  logic aw_ready;
  logic order_ready;

  yr_arb_prio #(
      .N(NUM_WR_CLIENTS)
  ) u_client_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_valid_i),
      .gnt_o(client_gnt),
      .gnt_idx_o(unused_client_idx),
      .any_o(client_any)
  );

  always_comb begin
    granted_req = '0;
    granted_sel = '0;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (client_gnt[c]) begin
        granted_req = granted_req | req_i[c];
        granted_sel = granted_sel | req_sel_i[c];
      end
    end
  end

  assign grant = run_q && client_any && tag_available && aw_ready && order_ready;
  assign req_ready_o = grant ? client_gnt : '0;

  // Register AW through a skid slice
  aw_t aw_in;
  aw_t aw_out;

  assign aw_in.id   = free_tag;
  assign aw_in.addr = granted_req.addr;
  assign aw_in.len  = AXI_LEN_W'(granted_req.beats_m1);
  assign aw_in.sel  = granted_sel;

  yr_skid #(
      .T(aw_t)
  ) u_aw_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(grant),
      .in_i(aw_in),
      .in_ready_o(aw_ready),
      .out_valid_o(m_axi_awvalid_o),
      .out_o(aw_out),
      .out_ready_i(m_axi_awready_i)
  );

  assign m_axi_awid_o = aw_out.id;
  assign m_axi_awaddr_o = aw_out.addr;
  assign m_axi_awlen_o = aw_out.len;
  assign m_axi_awsize_o = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  yr_axi_attr u_attr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (attr_cfg_i),
      .valid_i(m_axi_awvalid_o),
      .ready_i(m_axi_awready_i),
      .sel_i  (aw_out.sel),
      .prot_o (m_axi_awprot_o),
      .cache_o(m_axi_awcache_o),
      .qos_o  (m_axi_awqos_o)
  );

  // Queue the W bursts in AW order
  order_t order_in;
  order_t order_head;
  logic order_valid;
  logic order_pop;
  logic [$clog2(NUM_WR_TAGS+1)-1:0] order_count;

  assign order_in.client   = client_gnt;
  assign order_in.beats_m1 = granted_req.beats_m1;

  yr_fifo #(
      .T(order_t),
      .DEPTH(NUM_WR_TAGS)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(grant),
      .push_i(order_in),
      .push_ready_o(order_ready),
      .pop_valid_o(order_valid),
      .pop_o(order_head),
      .pop_ready_i(order_pop),
      .count_o(order_count)
  );

  // Stream the current burst
  logic w_active_q;
  client_set_t w_client_q;
  logic [BEATS_W-1:0] w_left_q;
  logic w_ready;
  logic w_client_valid;
  logic w_take;
  logic w_last;
  w_t w_in;
  w_t w_out;

  always_comb begin
    w_in = '0;
    w_client_valid = 1'b0;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (w_client_q[c]) begin
        w_in.data = w_in.data | beat_i[c].data;
        w_in.strb = w_in.strb | beat_i[c].strb;
        w_client_valid = w_client_valid | beat_valid_i[c];
      end
    end
    w_in.last = w_last;
  end

  assign w_last = (w_left_q == '0);
  assign w_take = w_active_q && w_client_valid && w_ready;
  assign beat_ready_o = (w_active_q && w_ready) ? w_client_q : '0;
  assign order_pop = order_valid && (!w_active_q || (w_take && w_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_active_q <= 1'b0;
      w_client_q <= '0;
      w_left_q   <= '0;
    end else if (order_pop) begin
      w_active_q <= 1'b1;
      w_client_q <= order_head.client;
      w_left_q   <= order_head.beats_m1;
    end else if (w_take) begin
      if (w_last) begin
        w_active_q <= 1'b0;
        w_client_q <= '0;
      end else begin
        w_left_q <= w_left_q - 1'b1;
      end
    end
  end

  yr_skid #(
      .T(w_t)
  ) u_w_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(w_active_q && w_client_valid),
      .in_i(w_in),
      .in_ready_o(w_ready),
      .out_valid_o(m_axi_wvalid_o),
      .out_o(w_out),
      .out_ready_i(m_axi_wready_i)
  );

  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = w_out.strb;
  assign m_axi_wlast_o = w_out.last;

  // Register B, then route it by tag
  logic b_valid_q;
  tag_t b_id_q;
  logic b_err_q;
  logic [NUM_WR_TAGS-1:0] b_free;
  client_set_t rsp_valid_q;
  wr_rsp_t rsp_q;

  assign m_axi_bready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i && m_axi_bready_o) begin
      b_id_q  <= m_axi_bid_i;
      b_err_q <= (m_axi_bresp_i != AXI_RESP_OKAY);
    end
  end

  assign b_free = b_valid_q ? (NUM_WR_TAGS'(1) << b_id_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= b_valid_q ? tag_client_q[b_id_q] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      rsp_q.cookie <= tag_cookie_q[b_id_q];
      rsp_q.err    <= b_err_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Claim a tag on grant, release it on its B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      tag_busy_q <= (tag_busy_q & ~b_free) | (grant ? tag_free_gnt : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      tag_client_q[free_tag] <= client_gnt;
      tag_cookie_q[free_tag] <= granted_req.cookie;
    end
  end

  // Assertion helpers
  logic [NUM_WR_TAGS-1:0] tag_outstanding;
  logic unused_order_count;

  assign tag_outstanding = tag_busy_q & ~b_free;
  assign unused_order_count = ^order_count;

  // Bound beats_m1 below 64 by its width
  if (MAX_BURST_BEATS != (1 << BEATS_W)) begin : g_bad_beats
    $fatal(1, "yr_axi_wr: beats_m1 must not reach MAX_BURST_BEATS");
  end

`ifndef SYNTHESIS
  // Count the granted bursts of each client whose W is not yet sent
  localparam int unsigned OwedW = $clog2(NUM_WR_TAGS + 1);

  logic [OwedW-1:0] owed_q[NUM_WR_CLIENTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        owed_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        owed_q[c] <= owed_q[c] + OwedW'(req_ready_o[c]) - OwedW'(w_take && w_last && w_client_q[c]);
      end
    end
  end

  // Copy the client payloads into module-level packed arrays, because $stable on a signal
  // declared inside a generate loop fails its later iterations in Verilator 5.052
  wr_req_t  [NUM_WR_CLIENTS-1:0] req_flat;
  wr_beat_t [NUM_WR_CLIENTS-1:0] beat_flat;

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client_checks
    assign req_flat[c]  = req_i[c];
    assign beat_flat[c] = beat_i[c];

    `YR_ASSERT_STABLE(req_stable_a, req_valid_i[c], req_ready_o[c], {req_flat[c], req_sel_i[c]})
    `YR_ASSERT_STABLE(beat_stable_a, beat_valid_i[c], beat_ready_o[c], beat_flat[c])
    `YR_ASSERT(beats_after_grant_a, (owed_q[c] != '0) |-> beat_valid_i[c])
    `YR_ASSERT(burst_in_page_a,
               req_valid_i[c] |->
                   (({1'b0, req_i[c].addr[AddrLsbW+:PageBeatW]} + (PageBeatW + 1)'(req_i[c].beats_m1))
                    < (PageBeatW + 1)'(1 << PageBeatW)))
    `YR_ASSERT(burst_aligned_a, req_valid_i[c] |-> (req_i[c].addr[AddrLsbW-1:0] == '0))
    `YR_ASSERT(last_flag_a, (beat_valid_i[c] && beat_ready_o[c]) |-> (beat_i[c].last == w_last))
  end

  // Follow the open W burst and the writes between grant and B
  localparam int unsigned WritesW = $clog2(NUM_WR_TAGS + 2);

  logic w_open_q;
  logic [WritesW-1:0] writes_q;
  logic [NUM_WR_TAGS-1:0] aw_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q  <= 1'b0;
      writes_q  <= '0;
      aw_open_q <= '0;
    end else begin
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        w_open_q <= !m_axi_wlast_o;
      end
      writes_q <= writes_q + WritesW'(grant) - WritesW'(m_axi_bvalid_i && m_axi_bready_o);
      aw_open_q <= (aw_open_q & ~((m_axi_bvalid_i && m_axi_bready_o)
                                  ? (NUM_WR_TAGS'(1) << m_axi_bid_i) : '0))
          | ((m_axi_awvalid_o && m_axi_awready_i) ? (NUM_WR_TAGS'(1) << m_axi_awid_o) : '0);
    end
  end

  `YR_ASSERT(w_no_stall_in_burst_a, w_open_q |-> m_axi_wvalid_o)
  `YR_ASSERT(aw_in_4k_a,
             m_axi_awvalid_o |-> (({1'b0, m_axi_awaddr_o[AddrLsbW+:PageBeatW]}
                                   + (PageBeatW + 1)'(m_axi_awlen_o)) < (PageBeatW + 1)'(1 << PageBeatW)))
  `YR_ASSERT(writes_outstanding_a, writes_q <= WritesW'(NUM_WR_TAGS))
  `YR_ASSERT(aw_tag_not_open_a, m_axi_awvalid_o |-> !aw_open_q[m_axi_awid_o])
`endif

  `YR_ASSERT_KNOWN(req_valid_known_a, req_valid_i)
  `YR_ASSERT_KNOWN(beat_valid_known_a, beat_valid_i)
  `YR_ASSERT_KNOWN(axi_ready_known_a, {m_axi_awready_i, m_axi_wready_i, m_axi_bvalid_i})
  `YR_ASSERT(grant_onehot_a, $onehot0(req_ready_o))
  `YR_ASSERT_NEVER(order_full_on_grant_a,
                   client_any && run_q && tag_available && aw_ready && !order_ready)
  `YR_ASSERT_STABLE(aw_stable_a, m_axi_awvalid_o, m_axi_awready_i, {
                    m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awprot_o, m_axi_awcache_o,
                    m_axi_awqos_o})
  `YR_ASSERT_STABLE(w_stable_a, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                 m_axi_wlast_o})
  `YR_ASSERT(b_id_outstanding_a, m_axi_bvalid_i |-> tag_outstanding[m_axi_bid_i])
  `YR_ASSERT_NEVER(beat_ready_without_burst_a, (beat_ready_o != '0) && !w_active_q)

endmodule
