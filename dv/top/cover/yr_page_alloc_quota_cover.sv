// Reserve, limit and an empty pool

module yr_page_alloc_quota_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_grant_i,
    input logic limit_i,
    input logic pool_empty_i,
    input logic pool_reserved_i
);

  c_reserve_grant: cover property (@(posedge clk_i) disable iff (!rst_ni) reserve_grant_i);
  c_limit_refused: cover property (@(posedge clk_i) disable iff (!rst_ni) limit_i);
  c_pool_empty: cover property (@(posedge clk_i) disable iff (!rst_ni) pool_empty_i);
  c_pool_held_for_reserves: cover property (@(posedge clk_i) disable iff (!rst_ni)
    pool_reserved_i);

endmodule

bind yr_page_alloc_quota yr_page_alloc_quota_cover u_quota_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reserve_grant_i(grant_now && own_reserve_q != '0 && new_used_q <= WideW'(own_reserve_q)),
    .limit_i        (stage_q[NumStages-1] && status_q == ST_QUOTA_EXCEEDED),
    .pool_empty_i   (stage_q[NumStages-1] && status_q == ST_POOL_EMPTY),
    .pool_reserved_i(stage_q[NumStages-1] && status_q == ST_POOL_EMPTY && free_pages_q != '0)
);
