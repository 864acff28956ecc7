// AXI write port proof

module yr_axi_wr_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [NUM_WR_CLIENTS-1:0] req_valid_i,
    input wr_req_t [NUM_WR_CLIENTS-1:0] req_i,
    input logic    [NUM_WR_CLIENTS-1:0] beat_valid_i,
    input logic    [NUM_WR_CLIENTS-1:0] beat_last_i,
    input logic    [NUM_WR_CLIENTS-1:0] beat_data_i,

    input logic                 m_axi_awready_i,
    input logic                 m_axi_wready_i,
    input logic                 m_axi_bvalid_i,
    input logic [AXI_WID_W-1:0] m_axi_bid_i,
    input logic [          1:0] m_axi_bresp_i
);
  localparam int unsigned OwedW = $clog2(NUM_WR_TAGS + 1);
  localparam int unsigned CountW = $clog2(NUM_WR_TAGS + 2);

  wr_req_t req_array[NUM_WR_CLIENTS];
  wr_beat_t beat_array[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] req_ready;
  logic [NUM_WR_CLIENTS-1:0] beat_ready;
  logic [NUM_WR_CLIENTS-1:0] rsp_valid;
  wr_rsp_t rsp;

  logic awvalid;
  logic [AXI_WID_W-1:0] awid;
  addr_t awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;

  // Tie off the address bits above 4 KiB, the cookie and all but one data bit, which the port
  // only passes through, to keep the state small
  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client
    assign req_array[c].addr = {(AXI_ADDR_W - 12)'(0), req_i[c].addr[11:0]};
    assign req_array[c].beats_m1 = req_i[c].beats_m1;
    assign req_array[c].cookie = '0;
    assign beat_array[c].data = {(AXI_DATA_W - 1)'(0), beat_data_i[c]};
    assign beat_array[c].strb = '1;
    assign beat_array[c].last = beat_last_i[c];
  end

  yr_axi_wr u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_sel_i('0),
      .attr_cfg_i('0),
      .req_valid_i(req_valid_i),
      .req_i(req_array),
      .req_ready_o(req_ready),
      .beat_valid_i(beat_valid_i),
      .beat_i(beat_array),
      .beat_ready_o(beat_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(awid),
      .m_axi_awaddr_o(awaddr),
      .m_axi_awlen_o(awlen),
      .m_axi_awsize_o(awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o(wvalid),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(wdata),
      .m_axi_wstrb_o(wstrb),
      .m_axi_wlast_o(wlast),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(bready),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Track the environment
  logic [OwedW-1:0] owed_q[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] req_wait_q;
  wr_req_t req_last_q[NUM_WR_CLIENTS];
  logic [NUM_WR_TAGS-1:0] aw_open_q;
  logic [CountW-1:0] writes_q;
  logic w_open_q;
  logic aw_wait_q;
  logic [AXI_WID_W+AXI_ADDR_W+AXI_LEN_W-1:0] aw_last_q;
  logic w_wait_q;
  logic [1:0] w_last_q;
  logic w_done;
  logic aw_done;
  logic b_done;
  logic [NUM_WR_CLIENTS-1:0] burst_end;

  assign aw_done = awvalid && m_axi_awready_i;
  assign w_done = wvalid && m_axi_wready_i;
  assign b_done = m_axi_bvalid_i && bready;

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_end
    assign burst_end[c] = beat_valid_i[c] && beat_ready[c] && u_dut.w_last;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        owed_q[c] <= '0;
      end
      req_wait_q <= '0;
      aw_open_q <= '0;
      writes_q <= '0;
      w_open_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        owed_q[c] <= owed_q[c] + OwedW'(req_ready[c]) - OwedW'(burst_end[c]);
        req_last_q[c] <= req_i[c];
      end
      req_wait_q <= req_valid_i & ~req_ready;
      aw_open_q <= (aw_open_q & ~(b_done ? (NUM_WR_TAGS'(1) << m_axi_bid_i) : '0))
          | (aw_done ? (NUM_WR_TAGS'(1) << awid) : '0);
      writes_q <= writes_q + CountW'(|req_ready) - CountW'(b_done);
      if (w_done) begin
        w_open_q <= !wlast;
      end
      aw_wait_q <= awvalid && !m_axi_awready_i;
      aw_last_q <= {awid, awaddr, awlen};
      w_wait_q <= wvalid && !m_axi_wready_i;
      w_last_q <= {wdata[0], wlast};
    end
  end

  // Constrain the clients and the subordinate
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (req_wait_q[c]) begin
          assume (req_valid_i[c] && (req_i[c] == req_last_q[c]));
        end
        if (req_valid_i[c]) begin
          assume (req_i[c].addr[4:0] == '0);
          assume ({1'b0, req_i[c].addr[11:5]} + 8'(req_i[c].beats_m1) < 8'd128);
        end
        if (owed_q[c] != '0) begin
          assume (beat_valid_i[c]);
        end
      end
      if (m_axi_bvalid_i) begin
        assume (aw_open_q[m_axi_bid_i]);
      end
    end
  end

  function automatic logic in_4k(addr_t addr, logic [AXI_LEN_W-1:0] len);
    return ({1'b0, addr[11:5]} + 8'(len) < 8'd128) && (addr[4:0] == '0) && (len < 8'd64);
  endfunction

  // Check W, AW and the tags in flight
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      w_never_stalls_in_burst : assert (!w_open_q || wvalid);
      w_held : assert (!w_wait_q || (wvalid && ({wdata[0], wlast} == w_last_q)));
      aw_held : assert (!aw_wait_q || (awvalid && ({awid, awaddr, awlen} == aw_last_q)));
      aw_in_4k : assert (!awvalid || in_4k(awaddr, awlen));
      aw_attributes : assert (awsize == AXI_SIZE_32B && awburst == AXI_BURST_INCR);
      writes_at_most_8 : assert (writes_q <= CountW'(NUM_WR_TAGS));
      aw_tag_free : assert (!awvalid || !aw_open_q[awid]);
    end
  end

  function automatic logic onehot(logic [NUM_WR_CLIENTS-1:0] value);
    return (value != '0) && ((value & (value - 1'b1)) == '0);
  endfunction

  // Relate the shadow counts to the port's own state
  logic [OwedW-1:0] queued[NUM_WR_CLIENTS];
  logic [CountW-1:0] busy_count;
  logic [NUM_WR_TAGS-1:0] tags_held;
  logic [NUM_WR_TAGS-1:0] tags_in_slice;

  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      queued[c] = OwedW'(u_dut.w_active_q && u_dut.w_client_q[c]);
      for (int i = 0; i < NUM_WR_TAGS; i++) begin
        if (3'(i - u_dut.u_order.read_ptr_q) < u_dut.u_order.count_q
            && u_dut.u_order.storage_q[i].client[c]) begin
          queued[c] = queued[c] + 1'b1;
        end
      end
    end
    tags_held = u_dut.tag_busy_q & ~u_dut.b_free;
    busy_count = '0;
    for (int t = 0; t < NUM_WR_TAGS; t++) begin
      busy_count = busy_count + CountW'(tags_held[t]);
    end
    tags_in_slice = '0;
    if (u_dut.u_aw_slice.out_valid_q) begin
      tags_in_slice[u_dut.u_aw_slice.out_q.id] = 1'b1;
    end
    if (u_dut.u_aw_slice.skid_valid_q) begin
      tags_in_slice[u_dut.u_aw_slice.skid_q.id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        assert (owed_q[c] == queued[c]);
      end
      busy_matches_writes : assert (busy_count == writes_q);
      tags_accounted : assert (tags_held == (aw_open_q | tags_in_slice));
      open_not_in_slice : assert ((aw_open_q & tags_in_slice) == '0);
      slice_tags_differ : assert (!(u_dut.u_aw_slice.out_valid_q && u_dut.u_aw_slice.skid_valid_q)
                                  || u_dut.u_aw_slice.out_q.id != u_dut.u_aw_slice.skid_q.id);
      order_count_ok : assert (u_dut.u_order.count_q <= 4'(NUM_WR_TAGS)
                               && u_dut.u_order.write_ptr_q
                                  == 3'(u_dut.u_order.read_ptr_q + u_dut.u_order.count_q));
      for (int i = 0; i < NUM_WR_TAGS; i++) begin
        if (3'(i - u_dut.u_order.read_ptr_q) < u_dut.u_order.count_q) begin
          assert (onehot(u_dut.u_order.storage_q[i].client));
        end
      end
      w_client_onehot : assert (u_dut.w_active_q ? onehot(u_dut.w_client_q)
                                : (u_dut.w_client_q == '0));
      aw_skid_in_4k : assert (!u_dut.u_aw_slice.skid_valid_q
                              || in_4k(u_dut.u_aw_slice.skid_q.addr, u_dut.u_aw_slice.skid_q.len));
      w_skid_behind_out : assert (!u_dut.u_w_slice.skid_valid_q || u_dut.u_w_slice.out_valid_q);
      w_feed_open : assert (!(u_dut.u_w_slice.skid_valid_q ? !u_dut.u_w_slice.skid_q.last
                              : (u_dut.u_w_slice.out_valid_q && !u_dut.u_w_slice.out_q.last))
                            || u_dut.w_active_q);
      b_tag_busy : assert (!u_dut.b_valid_q || (u_dut.tag_busy_q[u_dut.b_id_q]
                                                && !aw_open_q[u_dut.b_id_q]));
    end
  end

endmodule
