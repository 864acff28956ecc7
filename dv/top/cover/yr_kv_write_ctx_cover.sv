// Copy-on-write by command

module yr_kv_write_ctx_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic cow_append_i,
    input logic cow_tree_i,
    input logic cow_accept_i
);

  c_cow_append: cover property (@(posedge clk_i) disable iff (!rst_ni) cow_append_i);
  c_cow_tree: cover property (@(posedge clk_i) disable iff (!rst_ni) cow_tree_i);
  c_cow_accept: cover property (@(posedge clk_i) disable iff (!rst_ni) cow_accept_i);

endmodule

bind yr_kv_write_ctx yr_kv_write_ctx_cover u_ctx_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cow_append_i(state_q == KV_COW_COPY && is_append),
    .cow_tree_i  (state_q == KV_COW_COPY && is_draft),
    .cow_accept_i(state_q == KV_COW_COPY && is_accept)
);
