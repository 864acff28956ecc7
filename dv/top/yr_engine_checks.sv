// Port handshake assertions of the engine

module yr_engine_checks (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         m_axi_awvalid_o,
  input logic         m_axi_awready_i,
  input logic [  2:0] m_axi_awid_o,
  input logic [ 39:0] m_axi_awaddr_o,
  input logic [  7:0] m_axi_awlen_o,
  input logic [  2:0] m_axi_awsize_o,
  input logic [  1:0] m_axi_awburst_o,
  input logic [  2:0] m_axi_awprot_o,
  input logic [  3:0] m_axi_awcache_o,
  input logic [  3:0] m_axi_awqos_o,
  input logic         m_axi_wvalid_o,
  input logic         m_axi_wready_i,
  input logic [255:0] m_axi_wdata_o,
  input logic [ 31:0] m_axi_wstrb_o,
  input logic         m_axi_wlast_o,
  input logic         m_axi_bvalid_i,
  input logic         m_axi_bready_o,
  input logic [  2:0] m_axi_bid_i,
  input logic [  1:0] m_axi_bresp_i,
  input logic         m_axi_arvalid_o,
  input logic         m_axi_arready_i,
  input logic [  3:0] m_axi_arid_o,
  input logic [ 39:0] m_axi_araddr_o,
  input logic [  7:0] m_axi_arlen_o,
  input logic [  2:0] m_axi_arsize_o,
  input logic [  1:0] m_axi_arburst_o,
  input logic [  2:0] m_axi_arprot_o,
  input logic [  3:0] m_axi_arcache_o,
  input logic [  3:0] m_axi_arqos_o,
  input logic         m_axi_rvalid_i,
  input logic         m_axi_rready_o,
  input logic [  3:0] m_axi_rid_i,
  input logic [255:0] m_axi_rdata_i,
  input logic [  1:0] m_axi_rresp_i,
  input logic         m_axi_rlast_i,
  input logic         s_axil_awvalid_i,
  input logic         s_axil_awready_o,
  input logic [ 16:0] s_axil_awaddr_i,
  input logic [  2:0] s_axil_awprot_i,
  input logic         s_axil_wvalid_i,
  input logic         s_axil_wready_o,
  input logic [ 31:0] s_axil_wdata_i,
  input logic [  3:0] s_axil_wstrb_i,
  input logic         s_axil_bvalid_o,
  input logic         s_axil_bready_i,
  input logic [  1:0] s_axil_bresp_o,
  input logic         s_axil_arvalid_i,
  input logic         s_axil_arready_o,
  input logic [ 16:0] s_axil_araddr_i,
  input logic [  2:0] s_axil_arprot_i,
  input logic         s_axil_rvalid_o,
  input logic         s_axil_rready_i,
  input logic [ 31:0] s_axil_rdata_o,
  input logic [  1:0] s_axil_rresp_o
);

  localparam int unsigned SyncCycles = 2;

  // Count the synchronizer cycles after reset rises
  logic [1:0] settle_q;
  logic       running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != SyncCycles[1:0]) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  assign running = rst_ni && settle_q == SyncCycles[1:0];

  // Outputs quiet in reset and in the synchronizer cycles
  logic quiet_outputs;
  assign quiet_outputs = !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o &&
                         !m_axi_bready_o && !m_axi_rready_o && !s_axil_awready_o &&
                         !s_axil_wready_o && !s_axil_arready_o && !s_axil_bvalid_o &&
                         !s_axil_rvalid_o;

  quiet_in_reset: assert property (@(posedge clk_i) !running |-> quiet_outputs)
    else $error("engine output valid or ready during reset");

  // Inputs quiet in reset, as the testbench must keep them
  quiet_inputs_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !m_axi_awready_i && !m_axi_wready_i && !m_axi_arready_i && !m_axi_bvalid_i &&
                !m_axi_rvalid_i && !s_axil_awvalid_i && !s_axil_wvalid_i && !s_axil_arvalid_i &&
                !s_axil_bready_i && !s_axil_rready_i)
    else $error("testbench drove a valid or ready during reset");

  // Manager channels hold valid and payload until ready
  aw_stable: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o &&
      $stable({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
               m_axi_awprot_o, m_axi_awcache_o, m_axi_awqos_o}))
    else $error("AW valid or payload changed before ready");

  w_stable: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o &&
      $stable({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
    else $error("W valid or payload changed before ready");

  ar_stable: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o &&
      $stable({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
               m_axi_arprot_o, m_axi_arcache_o, m_axi_arqos_o}))
    else $error("AR valid or payload changed before ready");

  // Memory responses are never back-pressured
  r_ready: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_rvalid_i |-> m_axi_rready_o)
    else $error("R beat offered while RREADY is low");

  b_ready: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_bvalid_i |-> m_axi_bready_o)
    else $error("B response offered while BREADY is low");

  // Memory side holds its responses too
  r_stable: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i &&
      $stable({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}))
    else $error("R payload changed before ready");

  b_stable: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable({m_axi_bid_i, m_axi_bresp_i}))
    else $error("B payload changed before ready");

  // Register port responses hold until taken
  lite_b_stable: assert property (@(posedge clk_i) disable iff (!running)
    s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(s_axil_bresp_o))
    else $error("AXI4-Lite B response changed before BREADY");

  lite_r_stable: assert property (@(posedge clk_i) disable iff (!running)
    s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o &&
      $stable({s_axil_rdata_o, s_axil_rresp_o}))
    else $error("AXI4-Lite R response changed before RREADY");

  // Register port requests from the testbench hold until taken
  lite_aw_stable: assert property (@(posedge clk_i) disable iff (!running)
    s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i &&
      $stable({s_axil_awaddr_i, s_axil_awprot_i}))
    else $error("AXI4-Lite AW changed before ready");

  lite_w_stable: assert property (@(posedge clk_i) disable iff (!running)
    s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i &&
      $stable({s_axil_wdata_i, s_axil_wstrb_i}))
    else $error("AXI4-Lite W changed before ready");

  lite_ar_stable: assert property (@(posedge clk_i) disable iff (!running)
    s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i &&
      $stable({s_axil_araddr_i, s_axil_arprot_i}))
    else $error("AXI4-Lite AR changed before ready");

  // Bursts keep to the port's rules
  ar_shape: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_arvalid_o |-> m_axi_arburst_o == 2'b01 && m_axi_arsize_o == 3'd5 && m_axi_arlen_o < 8'd64)
    else $error("AR burst is not INCR of 32-byte beats up to 64 long");

  aw_shape: assert property (@(posedge clk_i) disable iff (!running)
    m_axi_awvalid_o |-> m_axi_awburst_o == 2'b01 && m_axi_awsize_o == 3'd5 && m_axi_awlen_o < 8'd64)
    else $error("AW burst is not INCR of 32-byte beats up to 64 long");

  // The checks must see traffic
  cover_read: cover property (@(posedge clk_i) running && m_axi_rvalid_i && m_axi_rready_o);
  cover_write: cover property (@(posedge clk_i) running && m_axi_bvalid_i && m_axi_bready_o);

endmodule

bind yr_engine yr_engine_checks u_engine_checks (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .m_axi_awvalid_o(m_axi_awvalid_o),
  .m_axi_awready_i(m_axi_awready_i),
  .m_axi_awid_o(m_axi_awid_o),
  .m_axi_awaddr_o(m_axi_awaddr_o),
  .m_axi_awlen_o(m_axi_awlen_o),
  .m_axi_awsize_o(m_axi_awsize_o),
  .m_axi_awburst_o(m_axi_awburst_o),
  .m_axi_awprot_o(m_axi_awprot_o),
  .m_axi_awcache_o(m_axi_awcache_o),
  .m_axi_awqos_o(m_axi_awqos_o),
  .m_axi_wvalid_o(m_axi_wvalid_o),
  .m_axi_wready_i(m_axi_wready_i),
  .m_axi_wdata_o(m_axi_wdata_o),
  .m_axi_wstrb_o(m_axi_wstrb_o),
  .m_axi_wlast_o(m_axi_wlast_o),
  .m_axi_bvalid_i(m_axi_bvalid_i),
  .m_axi_bready_o(m_axi_bready_o),
  .m_axi_bid_i(m_axi_bid_i),
  .m_axi_bresp_i(m_axi_bresp_i),
  .m_axi_arvalid_o(m_axi_arvalid_o),
  .m_axi_arready_i(m_axi_arready_i),
  .m_axi_arid_o(m_axi_arid_o),
  .m_axi_araddr_o(m_axi_araddr_o),
  .m_axi_arlen_o(m_axi_arlen_o),
  .m_axi_arsize_o(m_axi_arsize_o),
  .m_axi_arburst_o(m_axi_arburst_o),
  .m_axi_arprot_o(m_axi_arprot_o),
  .m_axi_arcache_o(m_axi_arcache_o),
  .m_axi_arqos_o(m_axi_arqos_o),
  .m_axi_rvalid_i(m_axi_rvalid_i),
  .m_axi_rready_o(m_axi_rready_o),
  .m_axi_rid_i(m_axi_rid_i),
  .m_axi_rdata_i(m_axi_rdata_i),
  .m_axi_rresp_i(m_axi_rresp_i),
  .m_axi_rlast_i(m_axi_rlast_i),
  .s_axil_awvalid_i(s_axil_awvalid_i),
  .s_axil_awready_o(s_axil_awready_o),
  .s_axil_awaddr_i(s_axil_awaddr_i),
  .s_axil_awprot_i(s_axil_awprot_i),
  .s_axil_wvalid_i(s_axil_wvalid_i),
  .s_axil_wready_o(s_axil_wready_o),
  .s_axil_wdata_i(s_axil_wdata_i),
  .s_axil_wstrb_i(s_axil_wstrb_i),
  .s_axil_bvalid_o(s_axil_bvalid_o),
  .s_axil_bready_i(s_axil_bready_i),
  .s_axil_bresp_o(s_axil_bresp_o),
  .s_axil_arvalid_i(s_axil_arvalid_i),
  .s_axil_arready_o(s_axil_arready_o),
  .s_axil_araddr_i(s_axil_araddr_i),
  .s_axil_arprot_i(s_axil_arprot_i),
  .s_axil_rvalid_o(s_axil_rvalid_o),
  .s_axil_rready_i(s_axil_rready_i),
  .s_axil_rdata_o(s_axil_rdata_o),
  .s_axil_rresp_o(s_axil_rresp_o)
);
