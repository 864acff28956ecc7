// Count-lane sharing between the walk engine and single-lane clients

`include "yr_assert.svh"

module yr_count_share
  import yr_pkg::*;
#(
    parameter int unsigned NUM_SINGLE = 2,
    parameter int unsigned DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk engine, all lanes
    input  logic       [NUM_COUNT_LANES-1:0] walk_valid_i,
    input  count_req_t [NUM_COUNT_LANES-1:0] walk_req_i,
    output logic       [NUM_COUNT_LANES-1:0] walk_ready_o,
    output logic       [NUM_COUNT_LANES-1:0] walk_rsp_valid_o,
    output count_rsp_t [NUM_COUNT_LANES-1:0] walk_rsp_o,
    input  logic       [NUM_COUNT_LANES-1:0] walk_rsp_ready_i,

    // Single-lane clients, client c on lane c
    input  logic       [NUM_SINGLE-1:0] single_valid_i,
    input  count_req_t [NUM_SINGLE-1:0] single_req_i,
    output logic       [NUM_SINGLE-1:0] single_ready_o,
    output logic       [NUM_SINGLE-1:0] single_rsp_valid_o,
    output count_rsp_t [NUM_SINGLE-1:0] single_rsp_o,
    input  logic       [NUM_SINGLE-1:0] single_rsp_ready_i,

    // Allocator lanes
    output logic       [NUM_COUNT_LANES-1:0] lane_valid_o,
    output count_req_t [NUM_COUNT_LANES-1:0] lane_req_o,
    input  logic       [NUM_COUNT_LANES-1:0] lane_ready_i,
    input  logic       [NUM_COUNT_LANES-1:0] lane_rsp_valid_i,
    input  count_rsp_t [NUM_COUNT_LANES-1:0] lane_rsp_i,
    output logic       [NUM_COUNT_LANES-1:0] lane_rsp_ready_o
);

  for (genvar l = 0; l < NUM_COUNT_LANES; l++) begin : g_lane
    if (l < NUM_SINGLE) begin : g_shared
      logic [1:0] request;
      logic grant_single;
      logic accept;
      logic owner_valid;
      logic owner_single;
      logic owner_ready;

      // Alternate between the walk and the single client
      assign request = {single_valid_i[l], walk_valid_i[l]};

      yr_arb_rr #(
          .N(2)
      ) u_arb (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .req_i    (request),
          .accept_i (accept),
          .gnt_o    (),
          .gnt_idx_o(grant_single)
      );

      // Keep a granted request in place until the lane takes it
      logic held_q;
      logic held_single_q;
      logic pick_single;

      assign pick_single = held_q ? held_single_q : grant_single;
      assign lane_valid_o[l] = (|request) && owner_ready;
      assign accept = lane_valid_o[l] && lane_ready_i[l];
      assign lane_req_o[l] = pick_single ? single_req_i[l] : walk_req_i[l];
      assign walk_ready_o[l] = accept && !pick_single;
      assign single_ready_o[l] = accept && pick_single;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          held_q <= 1'b0;
          held_single_q <= 1'b0;
        end else begin
          held_q <= lane_valid_o[l] && !lane_ready_i[l];
          if (!held_q) held_single_q <= grant_single;
        end
      end

      // Remember who asked so the response goes back to it
      yr_fifo #(
          .T    (logic),
          .DEPTH(DEPTH)
      ) u_owner (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(accept),
          .push_i      (pick_single),
          .push_ready_o(owner_ready),
          .pop_valid_o (owner_valid),
          .pop_o       (owner_single),
          .pop_ready_i (lane_rsp_valid_i[l] && lane_rsp_ready_o[l]),
          .count_o     ()
      );

      assign walk_rsp_valid_o[l] = lane_rsp_valid_i[l] && !owner_single;
      assign single_rsp_valid_o[l] = lane_rsp_valid_i[l] && owner_single;
      assign walk_rsp_o[l] = lane_rsp_i[l];
      assign single_rsp_o[l] = lane_rsp_i[l];
      assign lane_rsp_ready_o[l] = owner_single ? single_rsp_ready_i[l] : walk_rsp_ready_i[l];

      `YR_ASSERT(a_rsp_owned, lane_rsp_valid_i[l] |-> owner_valid)
    end else begin : g_walk
      assign lane_valid_o[l] = walk_valid_i[l];
      assign lane_req_o[l] = walk_req_i[l];
      assign walk_ready_o[l] = lane_ready_i[l];
      assign walk_rsp_valid_o[l] = lane_rsp_valid_i[l];
      assign walk_rsp_o[l] = lane_rsp_i[l];
      assign lane_rsp_ready_o[l] = walk_rsp_ready_i[l];
    end
  end

endmodule
