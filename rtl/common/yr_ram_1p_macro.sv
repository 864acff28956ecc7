// One-port macro tile

module yr_ram_1p_macro
  import yr_ram_pkg::*;
#(
    parameter  ram_macro_e   KIND  = RAM_256X64,
    localparam macro_shape_t Shape = ram_shape(KIND),
    localparam int unsigned  AddrW = $clog2(Shape.depth),
    localparam int unsigned  DataW = Shape.width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [DataW-1:0] wdata_i,
    output logic [DataW-1:0] rdata_o
);
  `include "yr_assert.svh"

  case (KIND)
    RAM_2048X39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    RAM_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    RAM_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    RAM_256X128: begin : g_256x128
      fakeram_256x128 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    RAM_256X64: begin : g_256x64
      fakeram_256x64 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    RAM_256X32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    RAM_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    default:
    begin : g_512x8
      fakeram_512x8 u_macro (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
  endcase

  `YR_ASSERT_KNOWN(ce_known_a, ce_i)
  `YR_ASSERT(command_known_a, ce_i |-> !$isunknown({we_i, addr_i}))

endmodule
