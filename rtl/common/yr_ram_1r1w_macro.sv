// Register-file macro tile

module yr_ram_1r1w_macro
  import yr_ram_pkg::*;
#(
    parameter regfile_macro_e KIND = REGFILE_128X64,
    localparam macro_shape_t Shape = regfile_shape(KIND),
    localparam int unsigned AddrW = $clog2(Shape.depth),
    localparam int unsigned DataW = Shape.width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             write_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [DataW-1:0] wdata_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [DataW-1:0] rdata_o
);
  `include "yr_assert.svh"

  // The wrapper never masks a write
  localparam logic [DataW-1:0] AllBits = '1;

  case (KIND)
    REGFILE_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk(clk_i),
          .ren_in(read_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wclk(clk_i),
          .wen_in(write_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in(AllBits)
      );
    end
    REGFILE_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk_i),
          .ren_in(read_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wclk(clk_i),
          .wen_in(write_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in(AllBits)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk(clk_i),
          .ren_in(read_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wclk(clk_i),
          .wen_in(write_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in(AllBits)
      );
    end
  endcase

  `YR_ASSERT_KNOWN(read_known_a, read_i)
  `YR_ASSERT_KNOWN(write_known_a, write_i)
  `YR_ASSERT(read_addr_known_a, read_i |-> !$isunknown(raddr_i))
  `YR_ASSERT(write_addr_known_a, write_i |-> !$isunknown(waddr_i))

endmodule
