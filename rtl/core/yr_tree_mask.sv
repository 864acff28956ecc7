// Tree-mask generator

`include "yr_assert.svh"

module yr_tree_mask
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Parent array of one tree
    input  logic                       tree_valid_i,
    input  logic [NODE_CNT_W-1:0]      nodes_i,
    input  logic [ MAX_NODES-1:0][7:0] parents_i,
    output logic                       tree_ready_o,

    // Ancestor bitmap, one node per cycle
    output logic                 node_valid_o,
    output logic [   NODE_W-1:0] node_o,
    output logic [MAX_NODES-1:0] ancestors_o,

    // Verdict after the last node
    output logic    done_valid_o,
    output status_e done_status_o,
    input  logic    done_ready_i
);

  typedef enum logic [1:0] {
    IDLE,
    WALK,
    DONE
  } state_e;

  state_e state_q, state_d;
  logic [NODE_W-1:0] node_q, node_d;
  logic [NODE_CNT_W-1:0] nodes_q;
  logic [MAX_NODES-1:0][7:0] parents_q;
  logic malformed_q, malformed_d;
  logic [MAX_NODES-1:0][MAX_NODES-1:0] ancestors_q;

  logic [7:0] parent;
  logic parent_negative;
  logic parent_is_root_mark;
  logic parent_below;
  logic node_bad;
  logic [MAX_NODES-1:0] node_ancestors;
  logic last_node;

  // Check the current node
  assign parent = parents_q[node_q];
  assign parent_negative = parent[7];
  assign parent_is_root_mark = (parent == 8'hff);
  assign parent_below = !parent_negative && (parent[NODE_W-1:0] < node_q) && (parent[7:NODE_W] == '0);
  assign last_node = ({1'b0, node_q} == nodes_q - NODE_CNT_W'(1));

  always_comb begin
    if (node_q == '0) begin
      node_bad = !parent_is_root_mark;
    end else begin
      node_bad = !parent_below;
    end
  end

  // Form the node's ancestor set from its parent's
  always_comb begin
    node_ancestors = '0;
    if (node_q != '0 && parent_below) begin
      node_ancestors = ancestors_q[parent[NODE_W-1:0]];
    end
    node_ancestors[node_q] = 1'b1;
  end

  // Sequence the walk
  always_comb begin
    state_d = state_q;
    node_d = node_q;
    malformed_d = malformed_q;
    unique case (state_q)
      IDLE: begin
        if (tree_valid_i) begin
          state_d = WALK;
          node_d = '0;
          malformed_d = 1'b0;
        end
      end
      WALK: begin
        malformed_d = malformed_q | node_bad;
        if (last_node) begin
          state_d = DONE;
        end else begin
          node_d = node_q + NODE_W'(1);
        end
      end
      DONE: begin
        if (done_ready_i) begin
          state_d = IDLE;
        end
      end
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      node_q <= '0;
      malformed_q <= 1'b0;
      nodes_q <= '0;
    end else begin
      state_q <= state_d;
      node_q <= node_d;
      malformed_q <= malformed_d;
      if (state_q == IDLE && tree_valid_i) begin
        nodes_q <= nodes_i;
      end
    end
  end

  // Hold the parent array and the bitmap rows built so far
  always_ff @(posedge clk_i) begin
    if (state_q == IDLE && tree_valid_i) begin
      parents_q <= parents_i;
    end
    if (state_q == WALK) begin
      ancestors_q[node_q] <= node_ancestors;
    end
  end

  assign tree_ready_o = (state_q == IDLE);
  assign node_valid_o = (state_q == WALK);
  assign node_o = node_q;
  assign ancestors_o = node_ancestors;
  assign done_valid_o = (state_q == DONE);
  assign done_status_o = malformed_q ? ST_MALFORMED_TREE : ST_OK;

  // Checks
  `YR_ASSERT(
      a_nodes_in_range,
      (state_q == IDLE && tree_valid_i) |-> (nodes_i != '0 && nodes_i <= NODE_CNT_W'(MAX_NODES)))
  `YR_ASSERT(a_self_in_set, node_valid_o |-> ancestors_o[node_o])
  `YR_ASSERT(a_no_later_ancestor, node_valid_o |-> ((ancestors_o >> node_o) == MAX_NODES'(1)))
  `YR_ASSERT_KNOWN(a_state_known, state_q)

`ifndef SYNTHESIS
  // Walk the parent links of the current node, apart from the row recurrence
  logic [MAX_NODES-1:0] walk_closure;
  logic [MAX_NODES-1:0] walk_bad;
  logic walk_good;
  logic walk_tree_bad;

  always_comb begin
    for (int n = 0; n < MAX_NODES; n++) begin
      walk_bad[n] = (n == 0) ? (parents_q[n] != 8'hff) : (parents_q[n] >= 8'(n));
    end
  end

  always_comb begin
    logic [7:0] at;
    walk_closure = '0;
    at = 8'(node_q);
    for (int step = 0; step < MAX_NODES; step++) begin
      if (at < 8'(MAX_NODES)) begin
        walk_closure[at[NODE_W-1:0]] = 1'b1;
        at = (at == 8'd0) ? 8'hff : parents_q[at[NODE_W-1:0]];
      end
    end
  end

  always_comb begin
    walk_good = 1'b1;
    walk_tree_bad = 1'b0;
    for (int n = 0; n < MAX_NODES; n++) begin
      if (n <= int'(node_q)) walk_good = walk_good && !walk_bad[n];
      if (NODE_CNT_W'(n) < nodes_q) walk_tree_bad = walk_tree_bad || walk_bad[n];
    end
  end

  `YR_ASSERT(a_bitmap_is_closure, (node_valid_o && walk_good) |-> (ancestors_o == walk_closure))
  `YR_ASSERT(a_malformed_refused,
             done_valid_o |-> (done_status_o == (walk_tree_bad ? ST_MALFORMED_TREE : ST_OK)))
`endif

endmodule
