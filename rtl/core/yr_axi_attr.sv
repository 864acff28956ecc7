// AXI access attributes

module yr_axi_attr
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input axi_attr_cfg_t cfg_i,

    input  logic                          valid_i,
    input  logic                          ready_i,
    input  access_sel_t                   sel_i,
    output logic        [ AXI_PROT_W-1:0] prot_o,
    output logic        [AXI_CACHE_W-1:0] cache_o,
    output logic        [  AXI_QOS_W-1:0] qos_o
);
  `include "yr_assert.svh"

  axi_attr_t fresh;
  axi_attr_t attr;
  logic shown_q;
  axi_attr_t held_q;

  // Look up the class; the codes above CPL never occur
  always_comb begin
    case (sel_i.kind)
      ACCESS_OPERAND: fresh = cfg_i.kind[ACCESS_OPERAND];
      ACCESS_TABLE:   fresh = cfg_i.kind[ACCESS_TABLE];
      ACCESS_SAVE:    fresh = cfg_i.kind[ACCESS_SAVE];
      ACCESS_RING:    fresh = cfg_i.kind[ACCESS_RING];
      default:        fresh = cfg_i.kind[ACCESS_CPL];
    endcase
    if (sel_i.urgent) fresh.qos = cfg_i.urgent_qos;
  end

  // Take the settings in the first cycle of valid and hold them until the handshake, because a
  // register write may land while the address waits for ready
  assign attr = shown_q ? held_q : fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= valid_i && !ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= attr;
  end

  assign prot_o  = attr.prot;
  assign cache_o = attr.cache;
  assign qos_o   = attr.qos;

  `YR_ASSERT(kind_known_a, valid_i |-> int'(sel_i.kind) < NUM_ACCESS_KINDS)
  `YR_ASSERT_STABLE(attr_stable_a, valid_i, ready_i, attr)

endmodule
