// One-read one-write RAM

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_ram_1r1w
  import yr_ram_pkg::*;
#(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned LATENCY = 1,
    localparam int unsigned AddrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             write_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);
  `include "yr_assert.svh"

  logic [WIDTH-1:0] array_rdata;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (read_i) begin
        rdata_q <= storage_q[raddr_i];
      end
    end

    assign array_rdata = rdata_q;

  end else begin : g_macros
    localparam regfile_macro_e Kind = pick_regfile(WIDTH, DEPTH);
    localparam macro_shape_t Shape = regfile_shape(Kind);
    localparam int unsigned TileW = Shape.width;
    localparam int unsigned TileAddrW = $clog2(Shape.depth);
    localparam int unsigned Cols = ceil_div(WIDTH, TileW);
    localparam int unsigned Rows = ceil_div(DEPTH, Shape.depth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileW;

    logic [TileAddrW-1:0] write_tile_addr;
    logic [TileAddrW-1:0] read_tile_addr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] row_rdata[2**RowW];
    logic [PadW-1:0] read_word;

    // Split the addresses into row and tile address
    if (AddrW > TileAddrW) begin : g_rows
      assign write_row = RowW'(waddr_i[AddrW-1:TileAddrW]);
      assign read_row = RowW'(raddr_i[AddrW-1:TileAddrW]);
      assign write_tile_addr = waddr_i[TileAddrW-1:0];
      assign read_tile_addr = raddr_i[TileAddrW-1:0];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row = '0;
      assign write_tile_addr = TileAddrW'(waddr_i);
      assign read_tile_addr = TileAddrW'(raddr_i);
    end

    assign wdata_pad = PadW'(wdata_i);

    // Place the tiles
    for (genvar r = 0; r < 2 ** RowW; r++) begin : g_row
      if (r < Rows) begin : g_used
        logic write_select;
        logic read_select;

        assign write_select = write_i && (write_row == RowW'(r));
        assign read_select  = read_i && (read_row == RowW'(r));

        for (genvar c = 0; c < Cols; c++) begin : g_col
          yr_ram_1r1w_macro #(
              .KIND(Kind)
          ) u_tile (
              .clk_i  (clk_i),
              .rst_ni (rst_ni),
              .write_i(write_select),
              .waddr_i(write_tile_addr),
              .wdata_i(wdata_pad[c*TileW+:TileW]),
              .read_i (read_select),
              .raddr_i(read_tile_addr),
              .rdata_o(row_rdata[r][c*TileW+:TileW])
          );
        end
      end else begin : g_unused
        assign row_rdata[r] = '0;
      end
    end

    // Select the row that was read
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= read_row;
      end
    end

    assign read_word   = row_rdata[read_row_q];
    assign array_rdata = read_word[WIDTH-1:0];

    if (PadW > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_word[PadW-1:WIDTH];
    end
  end

  // Add the output register for a latency of two
  if (LATENCY == 1) begin : g_latency1
    assign rdata_o = array_rdata;
  end else begin : g_latency2
    logic read_q;
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= array_rdata;
      end
    end

    assign rdata_o = rdata_q;
  end

  if ((LATENCY < 1) || (LATENCY > 2)) begin : g_bad_latency
    $fatal(1, "yr_ram_1r1w: LATENCY must be 1 or 2");
  end

  `YR_ASSERT_KNOWN(write_known_a, write_i)
  `YR_ASSERT_KNOWN(read_known_a, read_i)
  `YR_ASSERT(write_addr_known_a, write_i |-> !$isunknown(waddr_i))
  `YR_ASSERT(read_addr_known_a, read_i |-> !$isunknown(raddr_i))

  if (DEPTH < 2 ** AddrW) begin : g_addr_check
    `YR_ASSERT_NEVER(write_addr_range_a, write_i && (waddr_i >= AddrW'(DEPTH)))
    `YR_ASSERT_NEVER(read_addr_range_a, read_i && (raddr_i >= AddrW'(DEPTH)))
  end

endmodule
