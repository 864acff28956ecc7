// Read-only AXI4 memory model for unit testbenches

module yr_axi_rom #(
    parameter int unsigned ARID_W = 4,
    parameter int unsigned AWID_W = yr_pkg::AXI_WID_W,
    parameter logic [63:0] SEED_SALT = 64'h0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              m_axi_arvalid_i,
    output logic              m_axi_arready_o,
    input  logic [ARID_W-1:0] m_axi_arid_i,
    input  logic [      39:0] m_axi_araddr_i,
    input  logic [       7:0] m_axi_arlen_i,
    input  logic [       2:0] m_axi_arsize_i,
    input  logic [       1:0] m_axi_arburst_i,

    output logic              m_axi_rvalid_o,
    input  logic              m_axi_rready_i,
    output logic [ARID_W-1:0] m_axi_rid_o,
    output logic [     255:0] m_axi_rdata_o,
    output logic [       1:0] m_axi_rresp_o,
    output logic              m_axi_rlast_o
);

  logic awready;
  logic wready;
  logic bvalid;
  logic [AWID_W-1:0] bid;
  logic [1:0] bresp;
  logic unused_write;

  assign unused_write = ^{awready, wready, bvalid, bid, bresp};

  // Tie off the write channels
  yr_axi_mem #(
      .ARID_W   (ARID_W),
      .AWID_W   (AWID_W),
      .SEED_SALT(SEED_SALT)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_awvalid_i(1'b0),
      .m_axi_awready_o(awready),
      .m_axi_awid_i   ('0),
      .m_axi_awaddr_i ('0),
      .m_axi_awlen_i  ('0),
      .m_axi_awsize_i (yr_pkg::AXI_SIZE_32B),
      .m_axi_awburst_i(yr_pkg::AXI_BURST_INCR),
      .m_axi_wvalid_i (1'b0),
      .m_axi_wready_o (wready),
      .m_axi_wdata_i  ('0),
      .m_axi_wstrb_i  ('0),
      .m_axi_wlast_i  (1'b0),
      .m_axi_bvalid_o (bvalid),
      .m_axi_bready_i (1'b1),
      .m_axi_bid_o    (bid),
      .m_axi_bresp_o  (bresp),
      .m_axi_arvalid_i(m_axi_arvalid_i),
      .m_axi_arready_o(m_axi_arready_o),
      .m_axi_arid_i   (m_axi_arid_i),
      .m_axi_araddr_i (m_axi_araddr_i),
      .m_axi_arlen_i  (m_axi_arlen_i),
      .m_axi_arsize_i (m_axi_arsize_i),
      .m_axi_arburst_i(m_axi_arburst_i),
      .m_axi_rvalid_o (m_axi_rvalid_o),
      .m_axi_rready_i (m_axi_rready_i),
      .m_axi_rid_o    (m_axi_rid_o),
      .m_axi_rdata_o  (m_axi_rdata_o),
      .m_axi_rresp_o  (m_axi_rresp_o),
      .m_axi_rlast_o  (m_axi_rlast_o)
  );

endmodule
