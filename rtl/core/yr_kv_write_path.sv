// KV write ACCEPT path walk

`include "yr_assert.svh"

module yr_kv_write_path
  import yr_pkg::*;
#(
    localparam int unsigned PosW  = NODE_CNT_W + 1,
    localparam int unsigned RowsW = SLOT_IN_PAGE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Path of the command and the slot of its first draft row
    input logic                      load_i,
    input logic [     MAX_NODES-1:0] path_i,
    input logic [SLOT_IN_PAGE_W-1:0] first_slot_i,

    // Walk one path bit per step, and close the run once it is issued
    input  logic step_i,
    input  logic close_i,
    output logic more_o,
    output logic issue_o,

    // Run of moved rows, positions counted from the start of the first draft page
    output logic [      PosW-1:0] src_pos_o,
    output logic [      PosW-1:0] dst_pos_o,
    output logic [     RowsW-1:0] rows_o,
    output logic [NODE_CNT_W-1:0] accepted_o
);

  localparam int unsigned SlotW = SLOT_IN_PAGE_W;
  localparam int unsigned PathIdxW = $clog2(MAX_NODES);

  logic [MAX_NODES-1:0] bits_q;
  logic [NODE_CNT_W-1:0] accepted_q;
  logic [SlotW-1:0] first_slot_q;
  logic open_q;
  logic [PosW-1:0] last_src_q;
  logic [MAX_NODES-1:0] bit_pick;
  logic [PathIdxW-1:0] bit_index;
  logic bit_any;
  logic [PosW-1:0] src_pos;
  logic [PosW-1:0] dst_pos;
  logic in_place;
  logic extend;
  logic take_bit;

  // Lowest path bit still to move
  yr_arb_prio #(
      .N(MAX_NODES)
  ) u_lowest (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (bits_q),
      .gnt_o    (bit_pick),
      .gnt_idx_o(bit_index),
      .any_o    (bit_any)
  );

  // A leading row already in place is skipped, and a row that follows the open run in both
  // source and destination without starting a page joins it
  assign src_pos = PosW'(first_slot_q) + PosW'(bit_index);
  assign dst_pos = PosW'(first_slot_q) + PosW'(accepted_q);
  assign in_place = !open_q && (PosW'(bit_index) == PosW'(accepted_q));
  assign extend = open_q && (src_pos == last_src_q + 1'b1) && (src_pos[SlotW-1:0] != '0) &&
                  (dst_pos[SlotW-1:0] != '0);
  assign take_bit = step_i && bit_any && (!open_q || extend);

  assign more_o = bit_any;
  assign issue_o = open_q && (!bit_any || !extend);
  assign accepted_o = accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      accepted_q <= '0;
      open_q <= 1'b0;
    end else if (load_i) begin
      bits_q <= path_i;
      accepted_q <= '0;
      open_q <= 1'b0;
    end else begin
      if (take_bit) begin
        bits_q <= bits_q & ~bit_pick;
        accepted_q <= accepted_q + 1'b1;
        if (!in_place) open_q <= 1'b1;
      end
      if (close_i) open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      first_slot_q <= first_slot_i;
    end
    if (take_bit && !open_q && !in_place) begin
      src_pos_o  <= src_pos;
      dst_pos_o  <= dst_pos;
      last_src_q <= src_pos;
      rows_o     <= RowsW'(1);
    end else if (take_bit && extend) begin
      last_src_q <= src_pos;
      rows_o     <= rows_o + 1'b1;
    end
  end

  // Checks
  `YR_ASSERT_NEVER(a_close_idle, close_i && !open_q)
  `YR_ASSERT_NEVER(a_step_and_close, step_i && close_i)
  `YR_ASSERT(a_moves_down, (take_bit && !in_place) |-> (PosW'(bit_index) > PosW'(accepted_q)))
  `YR_ASSERT(a_run_in_page,
             open_q |-> ((PosW'(src_pos_o[SlotW-1:0]) + PosW'(rows_o)) <= PosW'(PAGE_TOKENS)))

endmodule
