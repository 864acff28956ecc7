// Single-port RAM

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_ram_1p
  import yr_ram_pkg::*;
#(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned LATENCY = 1,
    localparam int unsigned AddrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);
  `include "yr_assert.svh"

  logic read;
  logic [WIDTH-1:0] array_rdata;

  assign read = req_i && !write_i;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        storage_q[addr_i] <= wdata_i;
      end
      if (read) begin
        rdata_q <= storage_q[addr_i];
      end
    end

    assign array_rdata = rdata_q;

  end else begin : g_macros
    localparam ram_macro_e Kind = pick_ram(WIDTH, DEPTH);
    localparam macro_shape_t Shape = ram_shape(Kind);
    localparam int unsigned TileW = Shape.width;
    localparam int unsigned TileAddrW = $clog2(Shape.depth);
    localparam int unsigned Cols = ceil_div(WIDTH, TileW);
    localparam int unsigned Rows = ceil_div(DEPTH, Shape.depth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileW;

    logic [TileAddrW-1:0] tile_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row_q;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] row_rdata[2**RowW];
    logic [PadW-1:0] read_word;

    // Split the address into row and tile address
    if (AddrW > TileAddrW) begin : g_rows
      assign row = RowW'(addr_i[AddrW-1:TileAddrW]);
      assign tile_addr = addr_i[TileAddrW-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign tile_addr = TileAddrW'(addr_i);
    end

    assign wdata_pad = PadW'(wdata_i);

    // Place the tiles
    for (genvar r = 0; r < 2 ** RowW; r++) begin : g_row
      if (r < Rows) begin : g_used
        logic select;

        assign select = req_i && (row == RowW'(r));

        for (genvar c = 0; c < Cols; c++) begin : g_col
          yr_ram_1p_macro #(
              .KIND(Kind)
          ) u_tile (
              .clk_i(clk_i),
              .rst_ni(rst_ni),
              .ce_i(select),
              .we_i(write_i),
              .addr_i(tile_addr),
              .wdata_i(wdata_pad[c*TileW+:TileW]),
              .rdata_o(row_rdata[r][c*TileW+:TileW])
          );
        end
      end else begin : g_unused
        assign row_rdata[r] = '0;
      end
    end

    // Select the row that was read
    always_ff @(posedge clk_i) begin
      if (read) begin
        read_row_q <= row;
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
        read_q <= read;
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
    $fatal(1, "yr_ram_1p: LATENCY must be 1 or 2");
  end

  `YR_ASSERT_KNOWN(req_known_a, req_i)
  `YR_ASSERT(command_known_a, req_i |-> !$isunknown({write_i, addr_i}))

  if (DEPTH < 2 ** AddrW) begin : g_addr_check
    `YR_ASSERT_NEVER(addr_range_a, req_i && (addr_i >= AddrW'(DEPTH)))
  end

endmodule
