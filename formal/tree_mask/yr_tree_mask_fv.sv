// Tree-mask generator proof

module yr_tree_mask_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       tree_valid_i,
    input logic [NODE_CNT_W-1:0]      nodes_i,
    input logic [ MAX_NODES-1:0][7:0] parents_i,
    input logic                       done_ready_i
);
  logic tree_ready;
  logic node_valid;
  logic [NODE_W-1:0] node;
  logic [MAX_NODES-1:0] ancestors;
  logic done_valid;
  status_e done_status;

  yr_tree_mask u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tree_valid_i(tree_valid_i),
      .nodes_i(nodes_i),
      .parents_i(parents_i),
      .tree_ready_o(tree_ready),
      .node_valid_o(node_valid),
      .node_o(node),
      .ancestors_o(ancestors),
      .done_valid_o(done_valid),
      .done_status_o(done_status),
      .done_ready_i(done_ready_i)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Keep an own copy of the accepted tree
  logic [NODE_CNT_W-1:0] nodes_q;
  logic [MAX_NODES-1:0][7:0] parents_q;

  always_ff @(posedge clk_i) begin
    if (tree_valid_i && tree_ready) begin
      nodes_q <= nodes_i;
      parents_q <= parents_i;
    end
  end

  always_comb begin
    if (rst_ni && tree_valid_i) begin
      assume (nodes_i != '0 && nodes_i <= NODE_CNT_W'(MAX_NODES));
    end
  end

  // Build the reference by following parent links, not by the generator's recurrence
  logic [MAX_NODES-1:0] node_bad;
  logic [MAX_NODES-1:0] closure[MAX_NODES];
  logic tree_bad;

  always_comb begin
    for (int n = 0; n < MAX_NODES; n++) begin
      if (n == 0) begin
        node_bad[n] = (parents_q[n] != 8'hff);
      end else begin
        node_bad[n] = (parents_q[n] >= 8'(n));
      end
    end
  end

  always_comb begin
    for (int n = 0; n < MAX_NODES; n++) begin
      logic [7:0] at;
      closure[n] = '0;
      at = 8'(n);
      for (int step = 0; step < MAX_NODES; step++) begin
        if (at < 8'(MAX_NODES)) begin
          closure[n][at[NODE_W-1:0]] = 1'b1;
          at = (at == 8'd0) ? 8'hff : parents_q[at[NODE_W-1:0]];
        end
      end
    end
  end

  always_comb begin
    tree_bad = 1'b0;
    for (int n = 0; n < MAX_NODES; n++) begin
      if (NODE_CNT_W'(n) < nodes_q) begin
        tree_bad = tree_bad | node_bad[n];
      end
    end
  end

  // Check a node only when it and every node before it are well formed
  logic [MAX_NODES-1:0] good_upto;

  always_comb begin
    for (int n = 0; n < MAX_NODES; n++) begin
      good_upto[n] = 1'b1;
      for (int m = 0; m <= n; m++) begin
        good_upto[n] = good_upto[n] & !node_bad[m];
      end
    end
  end

  // Check every bitmap, the rows kept for later nodes and the verdict
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      if (!tree_ready) begin
        copy_matches : assert (u_dut.parents_q == parents_q && u_dut.nodes_q == nodes_q);
      end
      if (node_valid) begin
        node_in_tree : assert (NODE_CNT_W'(node) < nodes_q);
        flag_so_far : assert (u_dut.malformed_q == (node != '0 && !good_upto[node - 1'b1]));
        if (good_upto[node]) begin
          bitmap_is_closure : assert (ancestors == closure[node]);
        end
        for (int n = 0; n < MAX_NODES; n++) begin
          if (n < node && good_upto[n]) begin
            assert (u_dut.ancestors_q[n] == closure[n]);
          end
        end
      end
      if (done_valid) begin
        malformed_refused : assert (done_status == (tree_bad ? ST_MALFORMED_TREE : ST_OK));
      end
    end
  end

endmodule
